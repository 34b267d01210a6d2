// ============================================================================
// bdt_regs_tb.sv : unit testbench of the APB4 registers and commit
// ============================================================================

module bdt_regs_tb
  import bdt_pkg::*;
#(
  // 0: the full build; 1: 11 modules, 4 domains and 6 entries without the
  // droop loop and the sequencer
  parameter int unsigned BUILD = 0
);

  localparam bit               Small          = (BUILD == 1);
  localparam int unsigned      NumModules     = Small ? FormalModules : MaxModules;
  localparam int unsigned      NumDomains     = Small ? FormalDomains : MaxDomains;
  localparam int unsigned      NumEntries     = Small ? FormalEntries : MaxEntries;
  localparam int unsigned      NumProgressive = Small ? 1 : DefaultNumProgressive;
  localparam floorplan_t       Floorplan      = Small ? FormalFloorplan : DefaultFloorplan;
  localparam progressive_map_t Map            = Small ? '0 : DefaultProgressiveMap;
  localparam bit               PreemptEn      = 1'b1;
  localparam bit               ProgressiveEn  = !Small;
  localparam bit               DroopEn        = !Small;
  localparam config_t          ResetConfig    = default_config(Floorplan, ProgressiveEn, Map);
  localparam int unsigned      RandomAccesses = 20000;
  localparam int unsigned      CycleLimit     = 400000;

  typedef logic [ApbAddrWidth-1:0] addr_t;
  typedef logic [31:0] word_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                                         clk;
  logic                                         rst_n;
  addr_t                                        paddr;
  logic                                         psel;
  logic                                         penable;
  logic                                         pwrite;
  word_t                                        pwdata;
  logic          [                       3:0]   pstrb;
  word_t                                        prdata;
  logic                                         pready;
  logic                                         pslverr;
  logic                                         irq;
  domain_cfg_t   [  NumDomains-1:0]             domain_cfg;
  module_cfg_t   [  NumModules-1:0]             module_cfg;
  global_cfg_t                                  global_cfg;
  droop_cfg_t                                   droop_cfg;
  sub_count_t    [NumProgressive-1:0]           sub_count;
  prog_effective_t [NumProgressive-1:0]         effective;
  logic                                         s2_busy;
  logic                                         hold;
  logic          [  NumModules-1:0]             access_flag;
  logic          [  NumModules-1:0]             hint_flag;
  sensor_fault_t [  NumDomains-1:0]             sensor_fault;
  logic          [  NumModules-1:0]             access_clear;
  logic          [  NumModules-1:0]             hint_clear;
  logic          [  NumDomains-1:0]             fault_clear;
  logic                                         telemetry_clear;
  logic          [  NumDomains-1:0][      31:0] denied_count;
  logic          [  NumDomains-1:0][      31:0] throttle_count;
  logic          [  NumDomains-1:0][SumWidth-1:0] ramp_up;
  logic          [  NumDomains-1:0][SumWidth-1:0] ramp_down;

  bdt_regs #(
    .NUM_MODULES    (NumModules),
    .NUM_DOMAINS    (NumDomains),
    .NUM_ENTRIES    (NumEntries),
    .NUM_PROGRESSIVE(NumProgressive),
    .FLOORPLAN      (Floorplan),
    .PROGRESSIVE_MAP(Map),
    .RESET_CONFIG   (ResetConfig),
    .PREEMPT_EN     (PreemptEn),
    .PROGRESSIVE_EN (ProgressiveEn),
    .DROOP_EN       (DroopEn)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .paddr_i          (paddr),
    .psel_i           (psel),
    .penable_i        (penable),
    .pwrite_i         (pwrite),
    .pwdata_i         (pwdata),
    .pstrb_i          (pstrb),
    .prdata_o         (prdata),
    .pready_o         (pready),
    .pslverr_o        (pslverr),
    .irq_o            (irq),
    .domain_cfg_o     (domain_cfg),
    .module_cfg_o     (module_cfg),
    .global_cfg_o     (global_cfg),
    .droop_cfg_o      (droop_cfg),
    .sub_count_o      (sub_count),
    .effective_i      (effective),
    .s2_busy_i        (s2_busy),
    .hold_o           (hold),
    .access_flag_i    (access_flag),
    .hint_flag_i      (hint_flag),
    .sensor_fault_i   (sensor_fault),
    .access_clear_o   (access_clear),
    .hint_clear_o     (hint_clear),
    .fault_clear_o    (fault_clear),
    .telemetry_clear_o(telemetry_clear),
    .denied_count_i   (denied_count),
    .throttle_count_i (throttle_count),
    .ramp_up_i        (ramp_up),
    .ramp_down_i      (ramp_down)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Register map
  // ==========================================================================

  typedef enum int {
    KindUnmapped,
    KindReadOnly,
    KindWriteOnly,
    KindReadWrite,
    KindFlag
  } kind_e;

  localparam addr_t AddrId             = 'h000;
  localparam addr_t AddrCtrl           = 'h004;
  localparam addr_t AddrStatus         = 'h008;
  localparam addr_t AddrResult         = 'h00C;
  localparam addr_t AddrIrqStatus      = 'h010;
  localparam addr_t AddrIrqEnable      = 'h014;
  localparam addr_t AddrAging          = 'h018;
  localparam addr_t AddrMonitor        = 'h01C;
  localparam addr_t AddrAccessFlag0    = 'h020;
  localparam addr_t AddrAccessFlag1    = 'h024;
  localparam addr_t AddrHintFlag0      = 'h028;
  localparam addr_t AddrHintFlag1      = 'h02C;
  localparam addr_t AddrSensorFault    = 'h030;
  localparam addr_t AddrSensorThresh   = 'h040;
  localparam addr_t AddrSensorRange    = 'h044;
  localparam addr_t AddrSensorRun      = 'h048;
  localparam addr_t AddrSensorStuck    = 'h04C;
  localparam addr_t AddrSensorMissing  = 'h050;
  localparam addr_t AddrSensorKind0    = 'h060;
  localparam addr_t AddrSubCount       = 'h070;
  localparam addr_t AddrEffective0     = 'h080;
  localparam int unsigned EffectiveWords = 8;
  localparam addr_t AddrShadow         = 'h400;
  localparam addr_t AddrModule         = 'h800;
  localparam addr_t AddrTelemetry      = 'hA00;

  localparam int unsigned ShadowWords = 9;

  function automatic bit entry_holds_module(input int unsigned d, input int unsigned e);
    return d < NumDomains && e < NumEntries && Floorplan[d][e].valid
        && int'(Floorplan[d][e].module_id) < NumModules;
  endfunction

  function automatic bit row_used(input int unsigned r);
    return ProgressiveEn && r < NumProgressive && Map[r].sub_count != '0
        && int'(Map[r].module_id) < NumModules;
  endfunction

  // Access type of a word, from the register map
  function automatic kind_e kind_of(input addr_t address);
    int unsigned word;
    word = int'(address) / 4 * 4;
    if (word >= AddrShadow && word < AddrModule) begin
      if ((word - AddrShadow) / 'h40 >= NumDomains) return KindUnmapped;
      if ((word - AddrShadow) % 'h40 / 4 >= ShadowWords) return KindUnmapped;
      return KindReadWrite;
    end
    if (word >= AddrModule && word < AddrTelemetry) begin
      return ((word - AddrModule) / 4 < NumModules) ? KindReadWrite : KindUnmapped;
    end
    if (word >= AddrTelemetry) begin
      return ((word - AddrTelemetry) / 'h10 < NumDomains) ? KindReadOnly : KindUnmapped;
    end
    case (word)
      AddrId, AddrStatus, AddrResult: return KindReadOnly;
      AddrCtrl: return KindWriteOnly;
      AddrIrqEnable, AddrAging, AddrMonitor, AddrSensorThresh, AddrSensorRange, AddrSensorRun,
      AddrSensorStuck, AddrSensorMissing, AddrSubCount: return KindReadWrite;
      AddrIrqStatus, AddrAccessFlag0, AddrAccessFlag1, AddrHintFlag0, AddrHintFlag1,
      AddrSensorFault: return KindFlag;
      AddrSensorKind0, AddrSensorKind0 + 4, AddrSensorKind0 + 8, AddrSensorKind0 + 12: begin
        return KindReadOnly;
      end
      default: begin
        if (word >= AddrEffective0 && word < AddrEffective0 + 4 * EffectiveWords) begin
          return KindReadOnly;
        end
        return KindUnmapped;
      end
    endcase
  endfunction

  function automatic bit shadow_word(input addr_t address);
    return kind_of(address) == KindReadWrite && address >= AddrShadow && address < AddrModule;
  endfunction

  // Bits of a read-write word that hold a field in this build
  function automatic word_t field_mask(input addr_t address);
    int unsigned word;
    int unsigned d;
    int unsigned offset;
    word_t       mask;
    word = int'(address) / 4 * 4;
    mask = '0;
    if (word >= AddrShadow && word < AddrModule) begin
      d      = (word - AddrShadow) / 'h40;
      offset = (word - AddrShadow) % 'h40;
      case (offset)
        'h00: for (int unsigned p = 0; p < 8; p++) if (p < NumEntries) mask[4*p+:4] = '1;
        'h04: for (int unsigned p = 8; p < 12; p++) if (p < NumEntries) mask[4*(p-8)+:4] = '1;
        'h08, 'h0C, 'h10: begin
          for (int unsigned k = 0; k < 4; k++) begin
            if (entry_holds_module(d, (offset - 'h08) + k)) mask[8*k+:8] = 8'h9F;
          end
        end
        'h14, 'h1C: mask = 32'h0000_FFFF;
        'h18, 'h20: mask = 32'h03FF_03FF;
        default: mask = '0;
      endcase
      return mask;
    end
    if (word >= AddrModule && word < AddrTelemetry) return 32'h00FF_FFFF;
    case (word)
      AddrIrqEnable: mask = {27'b0, DroopEn, 1'b1, PreemptEn, 2'b11};
      AddrAging: mask = 32'h0000_00FF;
      AddrMonitor: mask = 32'h00FF_000F;
      AddrSensorThresh: mask = DroopEn ? 32'h00FF_FFFF : '0;
      AddrSensorRange: mask = DroopEn ? 32'h0000_FFFF : '0;
      AddrSensorRun: mask = DroopEn ? 32'h0000_FF07 : '0;
      AddrSensorStuck, AddrSensorMissing: mask = DroopEn ? 32'h0000_0FFF : '0;
      AddrSubCount: for (int unsigned r = 0; r < 8; r++) if (row_used(r)) mask[4*r+:4] = '1;
      default: mask = '0;
    endcase
    return mask;
  endfunction

  // Reset value of a read-write word, packed from RESET_CONFIG as the
  // register tables lay it out
  function automatic word_t reset_word(input addr_t address);
    int unsigned word;
    int unsigned d;
    int unsigned e;
    int unsigned offset;
    word_t       value;
    domain_cfg_t cfg;
    droop_cfg_t  droop;
    module_cfg_t module_setting;
    word  = int'(address) / 4 * 4;
    value = '0;
    droop = ResetConfig.droop_cfg;
    if (word >= AddrShadow && word < AddrModule) begin
      d      = (word - AddrShadow) / 'h40;
      offset = (word - AddrShadow) % 'h40;
      cfg    = ResetConfig.domain[d];
      case (offset)
        'h00: for (int unsigned p = 0; p < 8; p++) value[4*p+:4] = cfg.order[p];
        'h04: for (int unsigned p = 8; p < 12; p++) value[4*(p-8)+:4] = cfg.order[p];
        'h08, 'h0C, 'h10: begin
          for (int unsigned k = 0; k < 4; k++) begin
            e                = (offset - 'h08) + k;
            value[8*k+7]     = cfg.entry[e].enable;
            value[8*k+:5]    = cfg.entry[e].weight;
          end
        end
        'h14: value = {16'b0, cfg.normal.down, cfg.normal.up};
        'h18: value = {6'b0, cfg.normal.window_down, 6'b0, cfg.normal.window_up};
        'h1C: value = {16'b0, cfg.fallback.down, cfg.fallback.up};
        'h20: value = {6'b0, cfg.fallback.window_down, 6'b0, cfg.fallback.window_up};
        default: value = '0;
      endcase
    end else if (word >= AddrModule && word < AddrTelemetry) begin
      module_setting = ResetConfig.module_cfg[(word - AddrModule) / 4];
      value = {8'b0, module_setting.deglitch, module_setting.settle, module_setting.residency,
               module_setting.idle_threshold};
    end else begin
      case (word)
        AddrAging: value = word_t'(ResetConfig.global_cfg.aging_threshold);
        AddrMonitor: begin
          value = {8'b0, ResetConfig.global_cfg.stuck_limit, 12'b0,
                   ResetConfig.global_cfg.chatter_limit};
        end
        AddrSensorThresh: value = {8'b0, droop.hysteresis, droop.heavy_threshold, droop.light_threshold};
        AddrSensorRange: value = {16'b0, droop.range_high, droop.range_low};
        AddrSensorRun: value = {16'b0, droop.release_count, 5'b0, droop.persistence};
        AddrSensorStuck: value = word_t'(droop.stuck_count);
        AddrSensorMissing: value = word_t'(droop.missing_count);
        AddrSubCount: for (int unsigned r = 0; r < 8; r++) value[4*r+:4] = ResetConfig.sub_count[r];
        default: value = '0;
      endcase
    end
    return value & field_mask(address);
  endfunction

  // ==========================================================================
  // Reference store of the read-write words
  // ==========================================================================

  word_t store [addr_t];

  function automatic void store_reset();
    store.delete();
    for (int unsigned a = 0; a < 4096; a += 4) begin
      if (kind_of(addr_t'(a)) == KindReadWrite) store[addr_t'(a)] = reset_word(addr_t'(a));
    end
  endfunction

  function automatic word_t lanes(input logic [3:0] strobe);
    word_t mask;
    for (int unsigned k = 0; k < 4; k++) mask[8*k+:8] = {8{strobe[k]}};
    return mask;
  endfunction

  // Shadow set as the active set must hold it after a swap
  function automatic domain_cfg_t shadow_domain(input int unsigned d);
    domain_cfg_t cfg;
    word_t       value;
    addr_t       base;
    cfg  = '0;
    base = addr_t'(AddrShadow + 'h40 * d);
    value = store[base];
    for (int unsigned p = 0; p < 8; p++) cfg.order[p] = value[4*p+:4];
    value = store[base + 'h04];
    for (int unsigned p = 8; p < 12; p++) cfg.order[p] = value[4*(p-8)+:4];
    for (int unsigned i = 0; i < 3; i++) begin
      value = store[base + 'h08 + 4 * i];
      for (int unsigned k = 0; k < 4; k++) begin
        cfg.entry[4*i+k].enable = value[8*k+7];
        cfg.entry[4*i+k].weight = value[8*k+:5];
      end
    end
    value                    = store[base + 'h14];
    cfg.normal.up            = value[7:0];
    cfg.normal.down          = value[15:8];
    value                    = store[base + 'h18];
    cfg.normal.window_up     = value[9:0];
    cfg.normal.window_down   = value[25:16];
    value                    = store[base + 'h1C];
    cfg.fallback.up          = value[7:0];
    cfg.fallback.down        = value[15:8];
    value                    = store[base + 'h20];
    cfg.fallback.window_up   = value[9:0];
    cfg.fallback.window_down = value[25:16];
    return cfg;
  endfunction

  // ==========================================================================
  // Cycle loop and APB transfers
  // ==========================================================================

  string       test_name;
  int unsigned seed;
  longint      cycle;
  int unsigned reads_checked;
  int unsigned writes_checked;
  int unsigned errors_checked;

  function automatic void fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1, "test %s seed %0d failed", test_name, seed);
  endfunction

  // Inputs change after the falling edge; outputs are read just before the
  // rising edge.
  task automatic tick();
    @(posedge clk);
    @(negedge clk);
    cycle++;
    if (cycle > CycleLimit) fail("watchdog");
  endtask

  task automatic reset_for(input int unsigned count);
    rst_n = 1'b0;
    repeat (count) tick();
    rst_n = 1'b1;
    store_reset();
  endtask

  // One transfer: a setup phase and an access phase, with the responses of
  // both checked against the slave rules
  task automatic transfer(input addr_t address, input bit write, input word_t data,
                          input logic [3:0] strobe, output word_t read_data, output bit error);
    paddr   = address;
    pwrite  = write;
    pwdata  = data;
    pstrb   = write ? strobe : 4'b0;
    psel    = 1'b1;
    penable = 1'b0;
    #2;
    if (pslverr !== 1'b0 || prdata !== '0) begin
      fail($sformatf("setup phase at 0x%03h: pslverr_o %b, prdata_o 0x%08h", address, pslverr, prdata));
    end
    tick();
    penable = 1'b1;
    #2;
    if (pready !== 1'b1) fail($sformatf("pready_o low in the access phase at 0x%03h", address));
    read_data = prdata;
    error     = pslverr;
    if (write && read_data !== '0) fail($sformatf("prdata_o 0x%08h in a write", read_data));
    if (error && read_data !== '0) fail($sformatf("prdata_o 0x%08h with pslverr_o", read_data));
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    pwdata  = $urandom();
    #2;
    if (pslverr !== 1'b0 || prdata !== '0) fail("pslverr_o or prdata_o high outside an access phase");
  endtask

  // Expected response of a read of a word that has no store entry
  function automatic word_t live_word(input addr_t address);
    int unsigned word;
    word_t       value;
    word  = int'(address) / 4 * 4;
    value = '0;
    case (word)
      AddrId: value = {8'hBD, 4'd1, 4'd0, 8'(NumDomains), 5'b0, DroopEn, ProgressiveEn, PreemptEn};
      AddrAccessFlag0: for (int unsigned m = 0; m < 32; m++) if (m < NumModules) value[m] = access_flag[m];
      AddrAccessFlag1: for (int unsigned m = 32; m < 64; m++) if (m < NumModules) value[m-32] = access_flag[m];
      AddrHintFlag0: begin
        for (int unsigned m = 0; m < 32; m++) if (m < NumModules) value[m] = PreemptEn && hint_flag[m];
      end
      AddrHintFlag1: begin
        for (int unsigned m = 32; m < 64; m++) if (m < NumModules) value[m-32] = PreemptEn && hint_flag[m];
      end
      AddrSensorFault: begin
        for (int unsigned d = 0; d < 16; d++) if (d < NumDomains) value[d] = DroopEn && (sensor_fault[d] != '0);
      end
      AddrSensorKind0, AddrSensorKind0 + 4, AddrSensorKind0 + 8, AddrSensorKind0 + 12: begin
        for (int unsigned k = 0; k < 4; k++) begin
          if (DroopEn && (word - AddrSensorKind0) + k < NumDomains) begin
            value[8*k+:5] = sensor_fault[(word-AddrSensorKind0)+k];
          end
        end
      end
      default: begin
        // Count and weights of a used row, as the sequencer drives them
        for (int unsigned r = 0; r < EffectiveWords; r++) begin
          if (word == AddrEffective0 + 4 * r && row_used(r)) value = word_t'(effective[r]);
        end
      end
    endcase
    return value;
  endfunction

  // Read with junk on pwdata and check the value against the reference.
  // Telemetry words are only checked for their response, because their
  // values come from the telemetry unit.
  task automatic check_read(input addr_t address);
    word_t data;
    bit    error;
    word_t expected;
    kind_e kind;
    kind = kind_of(address);
    transfer(address, 1'b0, $urandom(), 4'b0, data, error);
    reads_checked++;
    if (error !== (kind == KindUnmapped)) begin
      fail($sformatf("read of 0x%03h: pslverr_o %b", address, error));
    end
    if (kind == KindUnmapped || (kind == KindReadOnly && address >= AddrTelemetry)) return;
    if (kind == KindReadWrite) expected = store[addr_t'(address / 4 * 4)];
    else expected = live_word(address);
    if (data !== expected) begin
      fail($sformatf("read of 0x%03h: 0x%08h, expected 0x%08h", address, data, expected));
    end
  endtask

  // Write and check the response; the reference store takes the write
  task automatic check_write(input addr_t address, input word_t value, input logic [3:0] strobe,
                             input bit refused = 1'b0);
    word_t data;
    bit    error;
    kind_e kind;
    bit    expect_error;
    addr_t word;
    kind         = kind_of(address);
    word         = addr_t'(address / 4 * 4);
    expect_error = (kind == KindUnmapped) || (kind == KindReadOnly) || refused;
    transfer(address, 1'b1, value, strobe, data, error);
    writes_checked++;
    if (error !== expect_error) begin
      fail($sformatf("write of 0x%08h to 0x%03h (strobes %b): pslverr_o %b, expected %b", value,
                     address, strobe, error, expect_error));
    end
    if (expect_error) errors_checked++;
    if (!expect_error && kind == KindReadWrite) begin
      store[word] = (store[word] & ~(lanes(strobe) & field_mask(word)))
                  | (value & lanes(strobe) & field_mask(word));
    end
  endtask

  function automatic addr_t random_address();
    case ($urandom_range(9, 0))
      0, 1, 2: return addr_t'($urandom_range('h0FF, 0));
      3, 4, 5: return addr_t'(AddrShadow + $urandom_range('h3FF, 0));
      6, 7:    return addr_t'(AddrModule + $urandom_range('h1FF, 0));
      default: return addr_t'(AddrTelemetry + $urandom_range('h5FF, 0));
    endcase
  endfunction

  // Writes that start nothing: CTRL, the flag registers and IRQ_STATUS are
  // left to the directed tests.
  function automatic bit plain_write(input addr_t address);
    kind_e kind;
    kind = kind_of(address);
    return kind != KindFlag && kind != KindWriteOnly;
  endfunction

  // Every direct setting must show at the configuration outputs
  function automatic void check_outputs();
    module_cfg_t module_setting;
    word_t       value;
    for (int unsigned m = 0; m < NumModules; m++) begin
      value          = store[addr_t'(AddrModule + 4 * m)];
      module_setting = '{idle_threshold: value[9:0], residency: value[15:10], settle: value[21:16],
                         deglitch: value[23:22]};
      if (module_cfg[m] !== module_setting) fail($sformatf("module_cfg_o of module %0d", m));
    end
    value = store[AddrAging];
    if (global_cfg.aging_threshold !== value[7:0]) fail("aging threshold at global_cfg_o");
    value = store[AddrMonitor];
    if (global_cfg.chatter_limit !== value[3:0] || global_cfg.stuck_limit !== value[23:16]) begin
      fail("monitor limits at global_cfg_o");
    end
    if (DroopEn) begin
      value = store[AddrSensorThresh];
      if (droop_cfg.light_threshold !== value[7:0] || droop_cfg.heavy_threshold !== value[15:8]
          || droop_cfg.hysteresis !== value[23:16]) fail("thresholds at droop_cfg_o");
      value = store[AddrSensorRange];
      if (droop_cfg.range_low !== value[7:0] || droop_cfg.range_high !== value[15:8]) begin
        fail("range at droop_cfg_o");
      end
      value = store[AddrSensorRun];
      if (droop_cfg.persistence !== value[2:0] || droop_cfg.release_count !== value[15:8]) begin
        fail("runs at droop_cfg_o");
      end
      value = store[AddrSensorStuck];
      if (droop_cfg.stuck_count !== value[11:0]) fail("stuck count at droop_cfg_o");
      value = store[AddrSensorMissing];
      if (droop_cfg.missing_count !== value[11:0]) fail("missing count at droop_cfg_o");
    end
  endfunction


  // ==========================================================================
  // Tests
  // ==========================================================================

  // Every word of the map after reset, then writes of ones and zeros to
  // every read-write word with each strobe alone, and a read of each
  task automatic test_reset_values();
    for (int unsigned a = 0; a < 4096; a += 4) check_read(addr_t'(a));
    check_outputs();
    check_active("after reset");
    for (int unsigned a = 0; a < 4096; a += 4) begin
      if (kind_of(addr_t'(a)) == KindReadWrite) begin
        for (int unsigned k = 0; k < 4; k++) begin
          check_write(addr_t'(a), '1, 4'(1 << k));
          check_read(addr_t'(a));
        end
        check_write(addr_t'(a), '0, 4'b0101);
        check_read(addr_t'(a));
        check_write(addr_t'(a + 2), $urandom(), 4'b0);
        check_read(addr_t'(a));
      end else if (plain_write(addr_t'(a))) begin
        check_write(addr_t'(a), $urandom(), 4'hF);
      end
    end
    check_outputs();
  endtask

  // Random reads and writes over the whole map, with the byte offset and
  // pwdata of reads random too
  task automatic test_random_access();
    addr_t address;
    for (int unsigned i = 0; i < RandomAccesses; i++) begin
      address = random_address();
      if ($urandom_range(1, 0) == 0 && plain_write(address)) begin
        check_write(address, $urandom(), 4'($urandom_range(15, 0)));
      end else begin
        check_read(address);
      end
      if (i % 64 == 0) check_outputs();
    end
    check_outputs();
    check_active("after random accesses without a commit");
  endtask

  // Random count and weights at every row, unused rows included
  function automatic void random_effective();
    for (int unsigned r = 0; r < NumProgressive; r++) effective[r] = prog_effective_t'($urandom());
  endfunction

  // Flags follow their inputs and reserved bits read zero. A write of 1
  // asserts the clear of exactly those flags in the next cycle, for one
  // cycle.
  task automatic test_flags();
    word_t data;
    bit    error;
    addr_t address;
    word_t bits;
    repeat (50) begin
      access_flag  = {$urandom(), $urandom()};
      hint_flag    = {$urandom(), $urandom()};
      for (int unsigned d = 0; d < NumDomains; d++) begin
        sensor_fault[d] = ($urandom_range(3, 0) == 0) ? '0 : sensor_fault_t'($urandom());
      end
      for (int unsigned a = AddrAccessFlag0; a <= AddrSensorFault; a += 4) check_read(addr_t'(a));
      for (int unsigned a = AddrSensorKind0; a < AddrSensorKind0 + 16; a += 4) check_read(addr_t'(a));
      random_effective();
      for (int unsigned r = 0; r < EffectiveWords; r++) check_read(addr_t'(AddrEffective0 + 4 * r));

      address = addr_t'(AddrAccessFlag0 + 4 * $urandom_range(4, 0));
      bits    = $urandom();
      paddr   = address;
      pwrite  = 1'b1;
      pwdata  = bits;
      pstrb   = 4'hF;
      psel    = 1'b1;
      penable = 1'b0;
      tick();
      penable = 1'b1;
      #2;
      if (pslverr !== 1'b0) fail($sformatf("W1C write to 0x%03h refused", address));
      if (access_clear !== '0 || hint_clear !== '0 || fault_clear !== '0) begin
        fail("flag clear asserted in the access phase of its write");
      end
      tick();
      psel    = 1'b0;
      penable = 1'b0;
      #2;
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (access_clear[m] !== (address == AddrAccessFlag0 + 4 * (m / 32) && bits[m%32])) begin
          fail($sformatf("access_clear_o of module %0d after a write of 0x%08h to 0x%03h", m, bits, address));
        end
        if (hint_clear[m] !== (PreemptEn && address == AddrHintFlag0 + 4 * (m / 32) && bits[m%32])) begin
          fail($sformatf("hint_clear_o of module %0d after a write of 0x%08h to 0x%03h", m, bits, address));
        end
      end
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (fault_clear[d] !== (DroopEn && address == AddrSensorFault && bits[d])) begin
          fail($sformatf("fault_clear_o of domain %0d after a write of 0x%08h", d, bits));
        end
      end
      tick();
      #2;
      if (access_clear !== '0 || hint_clear !== '0 || fault_clear !== '0) begin
        fail("flag clear asserted for more than one cycle");
      end
    end
  endtask

  // Active set expected at domain_cfg_o and sub_count_o
  domain_cfg_t active_domain [NumDomains];
  word_t       active_counts;

  function automatic void take_active();
    for (int unsigned d = 0; d < NumDomains; d++) active_domain[d] = shadow_domain(d);
    active_counts = store[AddrSubCount];
  endfunction

  function automatic void check_active(input string when);
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (domain_cfg[d] !== active_domain[d]) fail($sformatf("domain_cfg_o of domain %0d %s", d, when));
    end
    for (int unsigned r = 0; r < NumProgressive; r++) begin
      if (sub_count[r] !== active_counts[4*r+:4]) fail($sformatf("sub_count_o of row %0d %s", r, when));
    end
  endfunction

  task automatic read_word(input addr_t address, output word_t data);
    bit error;
    transfer(address, 1'b0, $urandom(), 4'b0, data, error);
    if (error) fail($sformatf("read of 0x%03h refused", address));
  endtask

  // Write CTRL.COMMIT, check BUSY in the next access phase, try the given
  // shadow writes while busy, then wait for BUSY to clear and return the
  // result word
  task automatic commit(input int unsigned refused_writes, output word_t result);
    word_t  data;
    longint start;
    addr_t  address;
    check_write(AddrCtrl, 32'h1, 4'h1);
    start = cycle;
    read_word(AddrStatus, data);
    if (data[0] !== 1'b1) fail("BUSY clear in the access phase after a commit request");
    for (int unsigned i = 0; i < refused_writes; i++) begin
      if (ProgressiveEn && i % 3 == 2) address = AddrSubCount;
      else address = addr_t'(AddrShadow + 'h40 * $urandom_range(NumDomains - 1, 0) + 4 * $urandom_range(8, 0));
      check_write(address, $urandom(), 4'($urandom_range(15, 1)), 1'b1);
    end
    do begin
      read_word(AddrStatus, data);
      if (cycle > start + NumDomains + 20) fail("commit still busy");
    end while (data[0] !== 1'b0);
    if (data !== '0) fail($sformatf("STATUS 0x%08h after a commit", data));
    read_word(AddrResult, result);
  endtask

  task automatic test_commit();
    word_t       result;
    word_t       data;
    word_t       order;
    addr_t       base;
    int unsigned d;

    // Random pairs would hold weights above the budgets below, which code 7
    // rejects, so no progressive entry is in use here.
    effective = '0;
    take_active();
    check_active("after reset");
    read_word(AddrResult, result);
    if (result !== '0) fail($sformatf("COMMIT_RESULT 0x%08h after reset", result));

    // A valid set with new budgets is swapped in
    for (int unsigned i = 0; i < NumDomains; i++) begin
      base = addr_t'(AddrShadow + 'h40 * i);
      check_write(base + 'h14, 32'h0000_1413, 4'h3);
      check_write(base + 'h1C, 32'h0000_1211, 4'h3);
    end
    check_active("before the commit");
    commit(0, result);
    if (result !== 32'h1) fail($sformatf("COMMIT_RESULT 0x%08h after a valid commit", result));
    read_word(AddrIrqStatus, data);
    if (data[0] !== 1'b1) fail("IRQ_STATUS.DONE clear after a swap");
    take_active();
    check_active("after a valid commit");

    // A repeated queue position is rejected at that position
    d     = NumDomains - 1;
    base  = addr_t'(AddrShadow + 'h40 * d);
    order = store[base];
    check_write(base, {order[31:8], order[3:0], order[3:0]}, 4'h1);
    commit(0, result);
    if (result !== (32'(d) << 4 | 32'h0000_0102)) begin
      fail($sformatf("COMMIT_RESULT 0x%08h after a repeated order position in domain %0d", result, d));
    end
    check_active("after a rejected commit");
    check_read(base);

    // Shadow writes during a commit are refused and change nothing. The
    // small build is busy for fewer cycles, so it takes fewer writes.
    check_write(base, order, 4'h1);
    commit(Small ? 2 : 6, result);
    if (result !== 32'h1) fail($sformatf("COMMIT_RESULT 0x%08h after a commit with refused writes", result));
    take_active();
    check_active("after a commit with refused writes");
    for (int unsigned a = AddrShadow; a < AddrModule; a += 4) check_read(addr_t'(a));
    check_read(AddrSubCount);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_n          = 1'b0;
    paddr          = '0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    pwdata         = '0;
    pstrb          = '0;
    s2_busy        = 1'b0;
    access_flag    = '0;
    hint_flag      = '0;
    sensor_fault   = '0;
    effective      = '0;
    denied_count   = '0;
    throttle_count = '0;
    ramp_up        = '0;
    ramp_down      = '0;
    cycle          = 0;
    reads_checked  = 0;
    writes_checked = 0;
    errors_checked = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("register bench, build %0d, test %s, seed %0d", BUILD, test_name, seed);

    @(negedge clk);
    reset_for(3);
    take_active();
    random_effective();

    case (test_name)
      "reset_values":  test_reset_values();
      "random_access": test_random_access();
      "flags":         test_flags();
      "commit":        test_commit();
      default:         fail($sformatf("unknown test '%s'", test_name));
    endcase

    $display("FIGURE reads_checked %0d", reads_checked);
    $display("FIGURE writes_checked %0d", writes_checked);
    $display("FIGURE error_responses_checked %0d", errors_checked);
    $display("  %0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
