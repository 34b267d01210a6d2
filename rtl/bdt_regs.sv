// ============================================================================
// bdt_regs.sv : APB4 registers, shadow set, commit and interrupt
// ============================================================================

module bdt_regs
  import bdt_pkg::*;
#(
  parameter int unsigned      NUM_MODULES     = MaxModules,
  parameter int unsigned      NUM_DOMAINS     = MaxDomains,
  parameter int unsigned      NUM_ENTRIES     = MaxEntries,
  parameter int unsigned      NUM_PROGRESSIVE = DefaultNumProgressive,
  parameter floorplan_t       FLOORPLAN       = DefaultFloorplan,
  parameter progressive_map_t PROGRESSIVE_MAP = DefaultProgressiveMap,
  parameter config_t          RESET_CONFIG    = DefaultConfig,
  parameter bit               PREEMPT_EN      = 1'b1,
  parameter bit               PROGRESSIVE_EN  = 1'b1,
  parameter bit               DROOP_EN        = 1'b1
) (
  input  logic                                              clk_i,
  // Gates the ready and samples the reset in assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                              rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // APB4 slave
  // The byte offset inside a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic          [ ApbAddrWidth-1:0]                 paddr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                              psel_i,
  input  logic                                              penable_i,
  input  logic                                              pwrite_i,
  input  logic          [ ApbDataWidth-1:0]                 pwdata_i,
  input  logic          [ApbDataWidth/8-1:0]                pstrb_i,
  output logic          [ ApbDataWidth-1:0]                 prdata_o,
  output logic                                              pready_o,
  output logic                                              pslverr_o,
  output logic                                              irq_o,

  // Configuration
  output domain_cfg_t   [  NUM_DOMAINS-1:0]                 domain_cfg_o,
  output module_cfg_t   [  NUM_MODULES-1:0]                 module_cfg_o,
  output global_cfg_t                                       global_cfg_o,
  output droop_cfg_t                                        droop_cfg_o,
  output sub_count_t    [NUM_PROGRESSIVE-1:0]               sub_count_o,
  input  prog_effective_t [NUM_PROGRESSIVE-1:0]             effective_i,

  // Commit hold
  input  logic                                              s2_busy_i,
  output logic                                              hold_o,

  // Flags and their clears
  input  logic          [  NUM_MODULES-1:0]                 access_flag_i,
  input  logic          [  NUM_MODULES-1:0]                 hint_flag_i,
  input  sensor_fault_t [  NUM_DOMAINS-1:0]                 sensor_fault_i,
  output logic          [  NUM_MODULES-1:0]                 access_clear_o,
  output logic          [  NUM_MODULES-1:0]                 hint_clear_o,
  output logic          [  NUM_DOMAINS-1:0]                 fault_clear_o,

  // Telemetry
  output logic                                              telemetry_clear_o,
  input  logic          [  NUM_DOMAINS-1:0][ApbDataWidth-1:0] denied_count_i,
  input  logic          [  NUM_DOMAINS-1:0][ApbDataWidth-1:0] throttle_count_i,
  input  logic          [  NUM_DOMAINS-1:0][    SumWidth-1:0] ramp_up_i,
  input  logic          [  NUM_DOMAINS-1:0][    SumWidth-1:0] ramp_down_i
);

  `include "bdt_assert.svh"

  // ==========================================================================
  // Address map
  // ==========================================================================

  typedef logic [ApbDataWidth-1:0] word_t;

  // Word indices of the first page
  localparam int unsigned WordId            = 'h000 / 4;
  localparam int unsigned WordCtrl          = 'h004 / 4;
  localparam int unsigned WordStatus        = 'h008 / 4;
  localparam int unsigned WordResult        = 'h00C / 4;
  localparam int unsigned WordIrqStatus     = 'h010 / 4;
  localparam int unsigned WordIrqEnable     = 'h014 / 4;
  localparam int unsigned WordAging         = 'h018 / 4;
  localparam int unsigned WordMonitor       = 'h01C / 4;
  localparam int unsigned WordAccessFlag0   = 'h020 / 4;
  localparam int unsigned WordAccessFlag1   = 'h024 / 4;
  localparam int unsigned WordHintFlag0     = 'h028 / 4;
  localparam int unsigned WordHintFlag1     = 'h02C / 4;
  localparam int unsigned WordSensorFault   = 'h030 / 4;
  localparam int unsigned WordSensorThresh  = 'h040 / 4;
  localparam int unsigned WordSensorRange   = 'h044 / 4;
  localparam int unsigned WordSensorRun     = 'h048 / 4;
  localparam int unsigned WordSensorStuck   = 'h04C / 4;
  localparam int unsigned WordSensorMissing = 'h050 / 4;
  localparam int unsigned WordSensorKind0   = 'h060 / 4;
  localparam int unsigned SensorKindWords   = 4;
  localparam int unsigned WordSubCount      = 'h070 / 4;

  // Words of a domain shadow block
  localparam int unsigned ShadowOrder0         = 0;
  localparam int unsigned ShadowOrder1         = 1;
  localparam int unsigned ShadowEntry0         = 2;
  localparam int unsigned ShadowBudget         = 5;
  localparam int unsigned ShadowWindow         = 6;
  localparam int unsigned ShadowFallbackBudget = 7;
  localparam int unsigned ShadowFallbackWindow = 8;
  localparam int unsigned ShadowWords          = 9;

  localparam int unsigned OrdersPerWord  = ApbDataWidth / EntryIdWidth;
  localparam int unsigned EntriesPerWord = ApbDataWidth / 8;

  localparam logic [15:0] IdMagic = 16'hBD70;

  // Interrupt bits of the units in this build
  localparam irq_t IrqLegal = '{
    done:           1'b1,
    rejected:       1'b1,
    hint_stuck:     PREEMPT_EN,
    access_flagged: 1'b1,
    sensor_fault:   DROOP_EN
  };

  // ==========================================================================
  // Legal fields and reset values of the domain sets
  // ==========================================================================

  // Fields outside NUM_ENTRIES or without a floorplan module are held at zero.
  function automatic domain_cfg_array_t domain_legal();
    domain_cfg_array_t mask;
    mask = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      mask[d].normal   = '1;
      mask[d].fallback = '1;
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        mask[d].order[e] = '1;
        if (FLOORPLAN[d][e].valid) mask[d].entry[e] = '1;
      end
    end
    return mask;
  endfunction

  localparam domain_cfg_array_t DomainLegal = domain_legal();
  localparam domain_cfg_array_t DomainReset = RESET_CONFIG.domain & DomainLegal;

  // Only used rows hold a count: a map row with a count and a module of
  // this build, in a build with the sequencer.
  function automatic sub_count_array_t sub_count_legal();
    sub_count_array_t mask;
    mask = '0;
    for (int unsigned r = 0; r < NUM_PROGRESSIVE && r < MaxProgressive; r++) begin
      if (PROGRESSIVE_EN && (PROGRESSIVE_MAP[r].sub_count != '0)
          && (int'(PROGRESSIVE_MAP[r].module_id) < NUM_MODULES)) begin
        mask[r] = '1;
      end
    end
    return mask;
  endfunction

  localparam sub_count_array_t SubCountLegal = sub_count_legal();
  localparam sub_count_array_t SubCountReset = RESET_CONFIG.sub_count & SubCountLegal;

  // Same rules as the commit check, applied once to the reset set
  function automatic bit reset_set_valid();
    logic [MaxModules-1:0] present;
    logic [MaxModules-1:0] covered;
    budget_set_t           normal;
    budget_set_t           fallback;
    entry_id_t             order;
    weight_t               weight;
    present = '0;
    covered = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      normal   = DomainReset[d].normal;
      fallback = DomainReset[d].fallback;
      for (int unsigned p = 0; p < NUM_ENTRIES; p++) begin
        order = DomainReset[d].order[p];
        if (int'(order) >= NUM_ENTRIES) return 1'b0;
        for (int unsigned q = 0; q < p; q++) begin
          if (DomainReset[d].order[q] == order) return 1'b0;
        end
      end
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid) begin
          present[FLOORPLAN[d][e].module_id] = 1'b1;
          if (DomainReset[d].entry[e].enable) begin
            weight = DomainReset[d].entry[e].weight;
            covered[FLOORPLAN[d][e].module_id] = 1'b1;
            if (int'(weight) > int'(normal.up) || int'(weight) > int'(normal.down)
                || int'(weight) > int'(normal.window_up) || int'(weight) > int'(normal.window_down)
                || int'(weight) > int'(fallback.up) || int'(weight) > int'(fallback.down)
                || int'(weight) > int'(fallback.window_up)
                || int'(weight) > int'(fallback.window_down)) begin
              return 1'b0;
            end
          end
        end
      end
    end
    for (int unsigned r = 0; r < MaxProgressive; r++) begin
      if (SubCountLegal[r] != '0) begin
        if (SubCountReset[r] == '0 || SubCountReset[r] > PROGRESSIVE_MAP[r].sub_count) return 1'b0;
      end
    end
    return (present & ~covered) == '0;
  endfunction

  // Every used row of the map must fit the sub-clock enables.
  function automatic bit progressive_map_valid();
    for (int unsigned r = 0; r < MaxProgressive; r++) begin
      if (SubCountLegal[r] != '0) begin
        if (int'(PROGRESSIVE_MAP[r].sub_count) > MaxSubEntries) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  `BDT_ASSERT_INIT(ResetConfigValid, reset_set_valid())
  `BDT_ASSERT_INIT(RegsModulesFit, NUM_MODULES >= 1 && NUM_MODULES <= MaxModules)
  `BDT_ASSERT_INIT(RegsDomainsFit, NUM_DOMAINS >= 1 && NUM_DOMAINS <= MaxDomains)
  `BDT_ASSERT_INIT(RegsRowsFit, NUM_PROGRESSIVE >= 1 && NUM_PROGRESSIVE <= MaxProgressive)
  `BDT_ASSERT_INIT(RegsProgressiveMapValid, progressive_map_valid())

  // ==========================================================================
  // Register layouts
  // ==========================================================================

  function automatic word_t shadow_word(input domain_cfg_t cfg, input int unsigned index);
    word_t word;
    word = '0;
    case (index)
      ShadowOrder0, ShadowOrder1: begin
        for (int unsigned k = 0; k < OrdersPerWord; k++) begin
          if ((index - ShadowOrder0) * OrdersPerWord + k < MaxEntries) begin
            word[k*EntryIdWidth+:EntryIdWidth] = cfg.order[(index-ShadowOrder0)*OrdersPerWord+k];
          end
        end
      end
      ShadowEntry0, ShadowEntry0 + 1, ShadowEntry0 + 2: begin
        for (int unsigned k = 0; k < EntriesPerWord; k++) begin
          word[8*k+7]            = cfg.entry[(index-ShadowEntry0)*EntriesPerWord+k].enable;
          word[8*k+:WeightWidth] = cfg.entry[(index-ShadowEntry0)*EntriesPerWord+k].weight;
        end
      end
      ShadowBudget:         word = {16'd0, cfg.normal.down, cfg.normal.up};
      ShadowWindow:         word = {6'd0, cfg.normal.window_down, 6'd0, cfg.normal.window_up};
      ShadowFallbackBudget: word = {16'd0, cfg.fallback.down, cfg.fallback.up};
      ShadowFallbackWindow: word = {6'd0, cfg.fallback.window_down, 6'd0, cfg.fallback.window_up};
      default:              word = '0;
    endcase
    return word;
  endfunction

  // Reserved bits of the word are dropped by the field layout.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic domain_cfg_t shadow_write(input domain_cfg_t cfg, input int unsigned index,
                                               input word_t word);
    domain_cfg_t result;
    result = cfg;
    case (index)
      ShadowOrder0, ShadowOrder1: begin
        for (int unsigned k = 0; k < OrdersPerWord; k++) begin
          if ((index - ShadowOrder0) * OrdersPerWord + k < MaxEntries) begin
            result.order[(index-ShadowOrder0)*OrdersPerWord+k] = word[k*EntryIdWidth+:EntryIdWidth];
          end
        end
      end
      ShadowEntry0, ShadowEntry0 + 1, ShadowEntry0 + 2: begin
        for (int unsigned k = 0; k < EntriesPerWord; k++) begin
          result.entry[(index-ShadowEntry0)*EntriesPerWord+k].enable = word[8*k+7];
          result.entry[(index-ShadowEntry0)*EntriesPerWord+k].weight = word[8*k+:WeightWidth];
        end
      end
      ShadowBudget: begin
        result.normal.up   = word[7:0];
        result.normal.down = word[15:8];
      end
      ShadowWindow: begin
        result.normal.window_up   = word[9:0];
        result.normal.window_down = word[25:16];
      end
      ShadowFallbackBudget: begin
        result.fallback.up   = word[7:0];
        result.fallback.down = word[15:8];
      end
      ShadowFallbackWindow: begin
        result.fallback.window_up   = word[9:0];
        result.fallback.window_down = word[25:16];
      end
      default: result = cfg;
    endcase
    return result;
  endfunction

  function automatic module_cfg_t module_write(input word_t word);
    return '{
      idle_threshold: word[9:0],
      residency:      word[15:10],
      settle:         word[21:16],
      deglitch:       word[23:22]
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic word_t module_word(input module_cfg_t cfg);
    return {8'd0, cfg.deglitch, cfg.settle, cfg.residency, cfg.idle_threshold};
  endfunction

  // ==========================================================================
  // APB decode
  // ==========================================================================

  logic        access;
  logic        write;
  word_t       lane_mask;
  word_t       write_data;

  // The ready is gated by the reset, so no transfer completes in reset.
  assign access     = rst_ni && psel_i && penable_i;
  assign write_data = pwdata_i;

  always_comb begin
    for (int unsigned b = 0; b < ApbDataWidth / 8; b++) begin
      lane_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  function automatic word_t merge(input word_t old_word, input word_t new_word, input word_t mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // Register pages
  logic       page_low;
  logic       page_shadow;
  logic       page_module;
  logic       page_telemetry;
  logic [5:0] low_index;
  domain_id_t shadow_domain;
  logic [3:0] shadow_index;
  module_id_t module_index;
  domain_id_t telemetry_domain;
  logic [1:0] telemetry_index;

  assign page_low         = paddr_i[11:8] == 4'h0;
  assign page_shadow      = paddr_i[11:10] == 2'b01;
  assign page_module      = paddr_i[11:8] == 4'h8;
  assign page_telemetry   = paddr_i[11:8] == 4'hA;
  assign low_index        = paddr_i[7:2];
  assign shadow_domain    = paddr_i[9:6];
  assign shadow_index     = paddr_i[5:2];
  assign module_index     = paddr_i[7:2];
  assign telemetry_domain = paddr_i[7:4];
  assign telemetry_index  = paddr_i[3:2];

  logic low_mapped;
  logic low_read_only;
  logic shadow_mapped;
  logic module_mapped;
  logic telemetry_mapped;
  logic mapped;
  logic read_only;
  logic shadow_refused;
  logic page_sub_count;
  logic error;
  logic busy;

  always_comb begin
    low_read_only = 1'b0;
    case (int'(low_index))
      WordId, WordStatus, WordResult: begin
        low_mapped    = 1'b1;
        low_read_only = 1'b1;
      end
      WordCtrl, WordIrqStatus, WordIrqEnable, WordAging, WordMonitor, WordAccessFlag0,
      WordAccessFlag1, WordHintFlag0, WordHintFlag1, WordSensorFault, WordSensorThresh,
      WordSensorRange, WordSensorRun, WordSensorStuck, WordSensorMissing, WordSubCount: begin
        low_mapped = 1'b1;
      end
      WordSensorKind0, WordSensorKind0 + 1, WordSensorKind0 + 2, WordSensorKind0 + 3: begin
        low_mapped    = 1'b1;
        low_read_only = 1'b1;
      end
      default: low_mapped = 1'b0;
    endcase
  end

  assign shadow_mapped    = (int'(shadow_domain) < NUM_DOMAINS) && (int'(shadow_index) < ShadowWords);
  assign module_mapped    = int'(module_index) < NUM_MODULES;
  assign telemetry_mapped = int'(telemetry_domain) < NUM_DOMAINS;

  assign mapped = (page_low && low_mapped) || (page_shadow && shadow_mapped)
               || (page_module && module_mapped) || (page_telemetry && telemetry_mapped);
  assign read_only      = (page_low && low_read_only) || page_telemetry;
  assign page_sub_count = page_low && (int'(low_index) == WordSubCount);
  // Without the sequencer SUB_COUNT is a removed register and is never refused.
  assign shadow_refused = (page_shadow || (page_sub_count && PROGRESSIVE_EN)) && busy;
  assign error          = !mapped || (pwrite_i && (read_only || shadow_refused));

  logic write_ok;
  logic low_write;

  assign write     = access && pwrite_i;
  assign write_ok  = write && !error;
  assign low_write = write_ok && page_low;

  function automatic logic low_hit(input logic [5:0] index, input int unsigned target);
    return int'(index) == target;
  endfunction

  // ==========================================================================
  // Direct registers
  // ==========================================================================

  module_cfg_t [NUM_MODULES-1:0] module_cfg_d, module_cfg_q;
  global_cfg_t                   global_cfg_d, global_cfg_q;
  droop_cfg_t                    droop_cfg_d, droop_cfg_q;
  irq_t                          irq_enable_d, irq_enable_q;
  word_t                         low_data;
  // The top bits of every first-page word are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                         low_merged;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t                         module_merged;

  // A write merges its strobed lanes into the word as it reads now.
  assign low_merged = merge(low_data, write_data, lane_mask);

  always_comb begin
    module_cfg_d  = module_cfg_q;
    module_merged = '0;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      if (write_ok && page_module && (module_index == module_id_t'(m))) begin
        module_merged   = merge(module_word(module_cfg_q[m]), write_data, lane_mask);
        module_cfg_d[m] = module_write(module_merged);
      end
    end
  end

  always_comb begin
    global_cfg_d = global_cfg_q;
    droop_cfg_d  = droop_cfg_q;
    irq_enable_d = irq_enable_q;
    if (low_write) begin
      case (int'(low_index))
        WordIrqEnable: irq_enable_d = irq_t'(low_merged[$bits(irq_t)-1:0]) & IrqLegal;
        WordAging:     global_cfg_d.aging_threshold = low_merged[AgeWidth-1:0];
        WordMonitor: begin
          global_cfg_d.chatter_limit = low_merged[3:0];
          global_cfg_d.stuck_limit   = low_merged[16+:StuckLimitWidth];
        end
        default: ;
      endcase
    end
    if (low_write && DROOP_EN) begin
      case (int'(low_index))
        WordSensorThresh: begin
          droop_cfg_d.light_threshold = low_merged[7:0];
          droop_cfg_d.heavy_threshold = low_merged[15:8];
          droop_cfg_d.hysteresis      = low_merged[23:16];
        end
        WordSensorRange: begin
          droop_cfg_d.range_low  = low_merged[7:0];
          droop_cfg_d.range_high = low_merged[15:8];
        end
        WordSensorRun: begin
          droop_cfg_d.persistence   = low_merged[2:0];
          droop_cfg_d.release_count = low_merged[15:8];
        end
        WordSensorStuck:   droop_cfg_d.stuck_count = low_merged[SensorCountWidth-1:0];
        WordSensorMissing: droop_cfg_d.missing_count = low_merged[SensorCountWidth-1:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      module_cfg_q <= RESET_CONFIG.module_cfg[NUM_MODULES-1:0];
      global_cfg_q <= RESET_CONFIG.global_cfg;
      droop_cfg_q  <= RESET_CONFIG.droop_cfg;
      irq_enable_q <= '0;
    end else begin
      module_cfg_q <= module_cfg_d;
      global_cfg_q <= global_cfg_d;
      droop_cfg_q  <= droop_cfg_d;
      irq_enable_q <= irq_enable_d;
    end
  end

  assign module_cfg_o = module_cfg_q;
  assign global_cfg_o = global_cfg_q;
  assign droop_cfg_o  = droop_cfg_q;

  // ==========================================================================
  // Shadow and active sets
  // ==========================================================================

  domain_cfg_t [NUM_DOMAINS-1:0] shadow_d, shadow_q;
  domain_cfg_t [NUM_DOMAINS-1:0] active_q;
  logic        [NUM_DOMAINS-1:0] shadow_write_enable;
  logic                          swap;

  always_comb begin
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      shadow_write_enable[d] = write_ok && page_shadow && (shadow_domain == domain_id_t'(d));
      shadow_d[d] = shadow_q[d];
      if (shadow_write_enable[d]) begin
        shadow_d[d] = shadow_write(shadow_q[d], int'(shadow_index),
                                   merge(shadow_word(shadow_q[d], int'(shadow_index)), write_data,
                                         lane_mask)) & DomainLegal[d];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= DomainReset[NUM_DOMAINS-1:0];
      active_q <= DomainReset[NUM_DOMAINS-1:0];
    end else begin
      shadow_q <= shadow_d;
      if (swap) active_q <= shadow_q;
    end
  end

  assign domain_cfg_o = active_q;

  // Sub-entry counts, one 4-bit field per map row
  sub_count_array_t sub_shadow_d, sub_shadow_q;
  sub_count_array_t sub_active_q;
  logic             sub_write_enable;

  assign sub_write_enable = low_write && page_sub_count && PROGRESSIVE_EN;

  always_comb begin
    sub_shadow_d = sub_shadow_q;
    if (sub_write_enable) sub_shadow_d = sub_count_array_t'(low_merged) & SubCountLegal;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_shadow_q <= SubCountReset;
      sub_active_q <= SubCountReset;
    end else begin
      sub_shadow_q <= sub_shadow_d;
      if (swap) sub_active_q <= sub_shadow_q;
    end
  end

  assign sub_count_o = sub_active_q[NUM_PROGRESSIVE-1:0];

  // ==========================================================================
  // Commit
  // ==========================================================================

  commit_state_e  state_d, state_q;
  commit_result_t result_d, result_q;
  logic           commit_request;
  logic           start;
  logic           decide;
  logic           rejected;
  commit_result_t check_result;

  assign commit_request = low_write && low_hit(low_index, WordCtrl) && pstrb_i[0] && write_data[0];
  assign start          = commit_request && (state_q == CommitIdle);
  assign busy           = state_q != CommitIdle;
  assign hold_o         = state_q == CommitHold;
  assign swap           = (state_q == CommitHold) && !s2_busy_i;
  assign rejected       = decide && (check_result.code != CommitDone);

  bdt_cfg_validate #(
    .NUM_MODULES    (NUM_MODULES),
    .NUM_DOMAINS    (NUM_DOMAINS),
    .NUM_ENTRIES    (NUM_ENTRIES),
    .NUM_PROGRESSIVE(NUM_PROGRESSIVE),
    .FLOORPLAN      (FLOORPLAN),
    .PROGRESSIVE_MAP(PROGRESSIVE_MAP),
    .PROGRESSIVE_EN (PROGRESSIVE_EN)
  ) u_validate (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (start),
    .shadow_i   (shadow_q),
    .sub_count_i(sub_shadow_q),
    .effective_i(effective_i),
    .active_i   (active_q),
    .decide_o   (decide),
    .result_o   (check_result)
  );

  always_comb begin
    state_d  = state_q;
    result_d = result_q;
    case (state_q)
      CommitIdle: begin
        if (start) state_d = CommitCheck;
      end
      CommitCheck: begin
        if (decide) begin
          state_d = rejected ? CommitIdle : CommitHold;
          if (rejected) result_d = check_result;
        end
      end
      CommitHold: begin
        if (swap) begin
          state_d  = CommitIdle;
          result_d = '{module_id: '0, entry: '0, domain: '0, code: CommitDone};
        end
      end
      default: state_d = CommitIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= CommitIdle;
      result_q <= '{module_id: '0, entry: '0, domain: '0, code: CommitNone};
    end else begin
      state_q  <= state_d;
      result_q <= result_d;
    end
  end

  // ==========================================================================
  // Flags and clears
  // ==========================================================================

  logic [MaxModules-1:0] access_flags;
  logic [MaxModules-1:0] hint_flags;
  logic [MaxDomains-1:0] fault_flags;
  word_t                 clear_bits;

  always_comb begin
    access_flags = '0;
    hint_flags   = '0;
    fault_flags  = '0;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      access_flags[m] = access_flag_i[m];
      hint_flags[m]   = PREEMPT_EN && hint_flag_i[m];
    end
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      fault_flags[d] = DROOP_EN && (sensor_fault_i[d] != '0);
    end
  end

  assign clear_bits = write_data & lane_mask;

  // Clears are registered, so each unit sees them in the cycle after the
  // access phase.
  logic [NUM_MODULES-1:0] access_clear_d, access_clear_q;
  logic [NUM_MODULES-1:0] hint_clear_d, hint_clear_q;
  logic [NUM_DOMAINS-1:0] fault_clear_d, fault_clear_q;

  always_comb begin
    logic [2*ApbDataWidth-1:0] access_word;
    logic [2*ApbDataWidth-1:0] hint_word;
    access_word = '0;
    hint_word   = '0;
    if (low_write && low_hit(low_index, WordAccessFlag0)) access_word[31:0] = clear_bits;
    if (low_write && low_hit(low_index, WordAccessFlag1)) access_word[63:32] = clear_bits;
    if (low_write && low_hit(low_index, WordHintFlag0)) hint_word[31:0] = clear_bits;
    if (low_write && low_hit(low_index, WordHintFlag1)) hint_word[63:32] = clear_bits;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      access_clear_d[m] = access_word[m];
      hint_clear_d[m]   = PREEMPT_EN && hint_word[m];
    end
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      fault_clear_d[d] = DROOP_EN && low_write && low_hit(low_index, WordSensorFault)
                      && clear_bits[d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_clear_q <= '0;
      hint_clear_q   <= '0;
      fault_clear_q  <= '0;
    end else begin
      access_clear_q <= access_clear_d;
      hint_clear_q   <= hint_clear_d;
      fault_clear_q  <= fault_clear_d;
    end
  end

  assign access_clear_o = access_clear_q;
  assign hint_clear_o   = hint_clear_q;
  assign fault_clear_o  = fault_clear_q;

  assign telemetry_clear_o = low_write && low_hit(low_index, WordCtrl) && pstrb_i[0]
                          && write_data[1];

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  irq_t irq_status_d, irq_status_q;
  irq_t irq_set;
  irq_t irq_clear;
  logic irq_q;

  always_comb begin
    irq_set = '{
      done:           swap,
      rejected:       rejected,
      hint_stuck:     |hint_flags,
      access_flagged: |access_flags,
      sensor_fault:   |fault_flags
    };
    irq_clear = '0;
    if (low_write && low_hit(low_index, WordIrqStatus)) begin
      irq_clear = irq_t'(clear_bits);
    end
    // Setting wins over clearing
    irq_status_d = ((irq_status_q & ~irq_clear) | irq_set) & IrqLegal;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Read data
  // ==========================================================================

  word_t shadow_data;
  word_t module_data;
  word_t telemetry_data;
  word_t read_data;

  always_comb begin
    low_data = '0;
    case (int'(low_index))
      WordId: begin
        low_data = {IdMagic, 8'(NUM_DOMAINS), 5'd0, DROOP_EN, PROGRESSIVE_EN, PREEMPT_EN};
      end
      WordStatus:        low_data = word_t'({hold_o, busy});
      WordResult: begin
        low_data = {10'd0, result_q.module_id, 4'd0, result_q.entry, result_q.domain,
                    result_q.code};
      end
      WordIrqStatus:     low_data = word_t'(irq_status_q);
      WordIrqEnable:     low_data = word_t'(irq_enable_q);
      WordAging:         low_data = word_t'(global_cfg_q.aging_threshold);
      WordMonitor: begin
        low_data = {8'd0, global_cfg_q.stuck_limit, 12'd0, global_cfg_q.chatter_limit};
      end
      WordAccessFlag0:   low_data = access_flags[31:0];
      WordAccessFlag1:   low_data = access_flags[63:32];
      WordHintFlag0:     low_data = hint_flags[31:0];
      WordHintFlag1:     low_data = hint_flags[63:32];
      WordSensorFault:   low_data = word_t'(fault_flags);
      WordSensorThresh: begin
        low_data = {8'd0, droop_cfg_q.hysteresis, droop_cfg_q.heavy_threshold,
                    droop_cfg_q.light_threshold};
      end
      WordSensorRange:   low_data = {16'd0, droop_cfg_q.range_high, droop_cfg_q.range_low};
      WordSensorRun:     low_data = {16'd0, droop_cfg_q.release_count, 5'd0,
                                     droop_cfg_q.persistence};
      WordSensorStuck:   low_data = word_t'(droop_cfg_q.stuck_count);
      WordSensorMissing: low_data = word_t'(droop_cfg_q.missing_count);
      WordSubCount:      low_data = word_t'(sub_shadow_q);
      default: begin
        for (int unsigned i = 0; i < SensorKindWords; i++) begin
          if (int'(low_index) == WordSensorKind0 + i) begin
            for (int unsigned k = 0; k < EntriesPerWord; k++) begin
              if (EntriesPerWord * i + k < NUM_DOMAINS) begin
                low_data[8*k+:$bits(sensor_fault_t)] = sensor_fault_i[EntriesPerWord*i+k];
              end
            end
          end
        end
      end
    endcase
    // Sensor registers of a build without the droop loop read as zero
    if (!DROOP_EN && (int'(low_index) >= WordSensorThresh)
        && (int'(low_index) < WordSensorKind0 + SensorKindWords)) begin
      low_data = '0;
    end
  end

  always_comb begin
    domain_cfg_t selected;
    selected = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      if (shadow_domain == domain_id_t'(d)) selected = shadow_q[d];
    end
    shadow_data = shadow_word(selected, int'(shadow_index));
  end

  always_comb begin
    module_data = '0;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      if (module_index == module_id_t'(m)) module_data = module_word(module_cfg_q[m]);
    end
  end

  always_comb begin
    telemetry_data = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      if (telemetry_domain == domain_id_t'(d)) begin
        case (telemetry_index)
          2'd0:    telemetry_data = denied_count_i[d];
          2'd1:    telemetry_data = throttle_count_i[d];
          2'd2:    telemetry_data = word_t'(ramp_up_i[d]);
          default: telemetry_data = word_t'(ramp_down_i[d]);
        endcase
      end
    end
  end

  always_comb begin
    read_data = '0;
    if (page_low) read_data = low_data;
    if (page_shadow) read_data = shadow_data;
    if (page_module) read_data = module_data;
    if (page_telemetry) read_data = telemetry_data;
  end

  assign pready_o  = access;
  assign pslverr_o = access && error;
  assign prdata_o  = (access && !pwrite_i && !error) ? read_data : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // APB handshake
  `BDT_ASSERT(ReadyOnlyInAccess, pready_o |-> psel_i && penable_i)
  `BDT_ASSERT(ReadyInEveryAccess, psel_i && penable_i |-> pready_o)
  `BDT_ASSERT(ErrorOnlyWithReady, pslverr_o |-> pready_o)
  `BDT_ASSERT(DataOnlyOnRead, prdata_o != '0 |-> pready_o && !pwrite_i && !pslverr_o)

  // Commit
  `BDT_ASSERT(NoShadowWriteWhileBusy, shadow_write_enable != '0 |-> !busy)
  `BDT_ASSERT(NoSubCountWriteWhileBusy, sub_write_enable |-> !busy)
  `BDT_ASSERT(RefusedWhileBusy,
              busy && write && (page_shadow || (page_sub_count && PROGRESSIVE_EN)) |-> pslverr_o)
  `BDT_ASSERT(ShadowStableWhileBusy, busy |=> $stable(shadow_q))
  `BDT_ASSERT(SubCountStableWhileBusy, busy |=> $stable(sub_shadow_q))
  `BDT_ASSERT(SwapOnlyWhenQuiet, swap |-> hold_o && !s2_busy_i)
  `BDT_ASSERT(ActiveChangesOnlyInSwap, active_q != $past(active_q) |-> $past(swap))
  `BDT_ASSERT(SubCountChangesOnlyInSwap, sub_active_q != $past(sub_active_q) |-> $past(swap))
  `BDT_ASSERT(SubCountLegalOnly, (sub_shadow_q & ~SubCountLegal) == '0)
  `BDT_ASSERT(BusyFromRequest, start |=> busy)
  `BDT_ASSERT(RejectEndsCommit, rejected |=> !busy && result_q.code == $past(check_result.code))
  `BDT_ASSERT(SwapEndsCommit, swap |=> !busy && !hold_o && result_q.code == CommitDone)
  `BDT_ASSERT(HoldOnlyWhileBusy, hold_o |-> busy)
  `BDT_ASSERT(DecideOnlyWhileChecking, decide |-> state_q == CommitCheck)
  `BDT_ASSERT(ShadowFieldsLegal, (shadow_q & ~DomainLegal[NUM_DOMAINS-1:0]) == '0)

  // Interrupt
  `BDT_ASSERT(IrqLevelSet, (irq_set & IrqLegal) != '0 |=> (irq_status_q & $past(irq_set & IrqLegal))
                                                         == $past(irq_set & IrqLegal))
  `BDT_ASSERT(IrqMatchesStatus, irq_o == |(irq_status_q & irq_enable_q))

  `BDT_COVER(CommitSwapped, swap)
  `BDT_COVER(CommitRejected, rejected)
  `BDT_COVER(SwapWaitsForS2, hold_o && s2_busy_i)

endmodule
