// ============================================================================
// bdt_virus_tb.sv : power-virus current traces of the governor
// ============================================================================

module bdt_virus_tb
  import bdt_pkg::*;
#(
  parameter bit PREEMPT_EN     = 1'b1,
  parameter bit PROGRESSIVE_EN = 1'b1,
  parameter bit DROOP_EN       = 1'b1
);

  `include "bdt_assert.svh"

  // ==========================================================================
  // Bench
  // ==========================================================================

  localparam int unsigned      NumModules     = MaxModules;
  localparam int unsigned      NumDomains     = MaxDomains;
  localparam int unsigned      NumEntries     = MaxEntries;
  localparam int unsigned      NumProgressive = DefaultNumProgressive;
  localparam floorplan_t       Floorplan      = DefaultFloorplan;
  localparam progressive_map_t ProgressiveMap = DefaultProgressiveMap;
  localparam config_t          ResetConfig    = default_config(Floorplan, PROGRESSIVE_EN);

  // A progressive module draws per sub-entry only where the sequencer is built
  // and the configuration carries sub-entry weights.
  localparam bit SubEntryWeights =
      PROGRESSIVE_EN && (ResetConfig.domain == default_domain_cfg(Floorplan, 1'b1));

  // Half of the 1876 ps cycle at the default unit of 1 ps
  localparam int unsigned HalfPeriod    = 938;
  localparam int unsigned ResetCycles   = 4;
  localparam int unsigned MaxPhases     = 256;
  localparam int unsigned CycleLimit    = 100000;
  localparam int unsigned SensorNominal = 160;
  localparam int unsigned SensorNoise   = 3;
  localparam int unsigned SensorLow     = 16;
  localparam int unsigned SensorHigh    = 240;

  // ACCESS_FLAG0 and ACCESS_FLAG1 of the register map
  localparam logic [ApbAddrWidth-1:0] AccessFlagAddress [2] = '{'h020, 'h024};

  localparam string DefaultTrace = "dv/tests/cases/power_virus_access.hex";
  localparam string ModelScript  = "dv/model/bdt_rlc.py";

  typedef logic [NumModules-1:0]                          module_mask_t;
  typedef logic [NumProgressive-1:0][MaxSubEntries-1:0]   sub_mask_t;
  typedef int unsigned                                    current_t [NumDomains];

  logic                                           clk_i;
  logic                                           rst_ni;
  logic         [NumModules-1:0]                  access_i;
  logic         [NumModules-1:0]                  hint_i;
  logic         [NumModules-1:0]                  clk_en_o;
  logic         [NumProgressive-1:0][MaxSubEntries-1:0] sub_clk_en_o;
  logic         [NumModules-1:0]                  available_o;
  sensor_code_t [NumDomains-1:0]                  sensor_code_i;
  logic         [NumDomains-1:0]                  sensor_valid_i;
  logic         [NumDomains-1:0]                  sensor_parity_i;
  throttle_e    [NumDomains-1:0]                  throttle_o;
  logic         [ApbAddrWidth-1:0]                paddr_i;
  logic                                           psel_i;
  logic                                           penable_i;
  logic                                           pwrite_i;
  logic         [ApbDataWidth-1:0]                pwdata_i;
  logic         [ApbDataWidth/8-1:0]              pstrb_i;
  logic         [2:0]                             pprot_i;
  logic         [ApbDataWidth-1:0]                prdata_o;
  logic                                           pready_o;
  logic                                           pslverr_o;
  // The interrupt is not enabled in this bench
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           irq_o;
  /* verilator lint_on UNUSEDSIGNAL */

  bdt_top #(
    .NUM_MODULES     (NumModules),
    .NUM_DOMAINS     (NumDomains),
    .NUM_ENTRIES     (NumEntries),
    .NUM_PROGRESSIVE (NumProgressive),
    .FLOORPLAN       (Floorplan),
    .PROGRESSIVE_MAP (ProgressiveMap),
    .RESET_CONFIG    (ResetConfig),
    .PREEMPT_EN      (PREEMPT_EN),
    .PROGRESSIVE_EN  (PROGRESSIVE_EN),
    .DROOP_EN        (DROOP_EN)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .access_i        (access_i),
    .hint_i          (hint_i),
    .clk_en_o        (clk_en_o),
    .sub_clk_en_o    (sub_clk_en_o),
    .available_o     (available_o),
    .sensor_code_i   (sensor_code_i),
    .sensor_valid_i  (sensor_valid_i),
    .sensor_parity_i (sensor_parity_i),
    .throttle_o      (throttle_o),
    .paddr_i         (paddr_i),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pprot_i         (pprot_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .irq_o           (irq_o)
  );

  // ==========================================================================
  // Clock
  // ==========================================================================

  initial begin
    clk_i = 1'b0;
    forever #(HalfPeriod) clk_i = ~clk_i;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  function automatic logic [NumDomains-1:0] even_parity(input sensor_code_t [NumDomains-1:0] code);
    logic [NumDomains-1:0] parity;
    for (int unsigned d = 0; d < NumDomains; d++) parity[d] = ^code[d];
    return parity;
  endfunction

  function automatic bit codes_in_range(input sensor_code_t [NumDomains-1:0] code);
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (code[d] < sensor_code_t'(SensorLow) || code[d] > sensor_code_t'(SensorHigh)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Driven sensors
  `BDT_ASSERT(SensorParityEven, sensor_parity_i == even_parity(sensor_code_i))
  `BDT_ASSERT(SensorCodeInRange, codes_in_range(sensor_code_i))
  `BDT_ASSERT(SensorValid, &sensor_valid_i)

  // Quiet sensors never throttle
  `BDT_ASSERT(QuietSensorsNoThrottle, throttle_o == '0)

  // Never available while the clock is off
  `BDT_ASSERT(AvailableNeedsClock, (available_o & ~clk_en_o) == '0)

  // ==========================================================================
  // Domain currents
  // ==========================================================================

  function automatic int unsigned sub_entries_on(input logic [MaxSubEntries-1:0] enable,
                                                 input int unsigned count);
    int unsigned on;
    on = 0;
    for (int unsigned s = 0; s < MaxSubEntries; s++) begin
      if (s < count && enable[s]) on++;
    end
    return on;
  endfunction

  // Sum of the enabled entry weights of each domain whose clocks run
  function automatic current_t domain_currents(input module_mask_t enable, input sub_mask_t sub);
    current_t    current;
    int unsigned m;
    int unsigned weight;
    int unsigned units;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      current[d] = 0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (Floorplan[d][e].valid && ResetConfig.domain[d].entry[e].enable) begin
          m      = int'(Floorplan[d][e].module_id);
          weight = int'(ResetConfig.domain[d].entry[e].weight);
          units  = enable[m] ? 1 : 0;
          if (SubEntryWeights) begin
            for (int unsigned p = 0; p < NumProgressive; p++) begin
              if (int'(ProgressiveMap[p].module_id) == m) begin
                units = sub_entries_on(sub[p], int'(ProgressiveMap[p].sub_count));
              end
            end
          end
          current[d] += weight * units;
        end
      end
    end
    return current;
  endfunction

  // Every sub-clock follows its module's raw access level
  function automatic sub_mask_t raw_sub_enables(input module_mask_t access);
    sub_mask_t sub;
    for (int unsigned p = 0; p < NumProgressive; p++) begin
      sub[p] = access[ProgressiveMap[p].module_id] ? '1 : '0;
    end
    return sub;
  endfunction

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  logic [63:0] phases [3*MaxPhases];

  string       trace_file;
  string       out_stem;
  string       csv_file;
  int unsigned seed;
  int          csv;
  longint      cycle;
  bit          running;

  function automatic void fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "power-virus bench failed");
  endfunction

  function automatic string csv_header();
    string text;
    text = "cycle";
    for (int unsigned d = 0; d < NumDomains; d++) text = {text, $sformatf(",governed_%0d", d)};
    for (int unsigned d = 0; d < NumDomains; d++) text = {text, $sformatf(",ungoverned_%0d", d)};
    return text;
  endfunction

  function automatic string csv_row(input longint at, input current_t governed,
                                    input current_t ungoverned);
    string text;
    text = $sformatf("%0d", at);
    for (int unsigned d = 0; d < NumDomains; d++) text = {text, $sformatf(",%0d", governed[d])};
    for (int unsigned d = 0; d < NumDomains; d++) text = {text, $sformatf(",%0d", ungoverned[d])};
    return text;
  endfunction

  // Quiet sensors: nominal code with a little noise, so no code sticks
  task automatic drive_sensors();
    sensor_code_t [NumDomains-1:0] code;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      code[d] = sensor_code_t'(SensorNominal - SensorNoise + $urandom_range(2 * SensorNoise));
    end
    sensor_code_i   = code;
    sensor_parity_i = even_parity(code);
    sensor_valid_i  = '1;
  endtask

  // One read transfer after the trace, with the sensors still driven
  task automatic apb_read(input logic [ApbAddrWidth-1:0] address,
                          output logic [ApbDataWidth-1:0] value);
    @(negedge clk_i);
    drive_sensors();
    paddr_i   = address;
    pwrite_i  = 1'b0;
    pstrb_i   = '0;
    psel_i    = 1'b1;
    penable_i = 1'b0;
    @(negedge clk_i);
    drive_sensors();
    penable_i = 1'b1;
    #1;
    if (pready_o !== 1'b1 || pslverr_o !== 1'b0) begin
      fail($sformatf("read of %h: pready_o %b, pslverr_o %b", address, pready_o, pslverr_o));
    end
    value = prdata_o;
    @(negedge clk_i);
    drive_sensors();
    psel_i    = 1'b0;
    penable_i = 1'b0;
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  always @(posedge clk_i) begin
    if (running && cycle > longint'(CycleLimit)) begin
      fail($sformatf("watchdog: trace still running after %0d cycles", CycleLimit));
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int          probe;
    int          status;
    int unsigned phase;
    int unsigned length;
    current_t    governed;
    current_t    ungoverned;

    if (!$value$plusargs("access_trace=%s", trace_file)) trace_file = DefaultTrace;
    if (!$value$plusargs("out_stem=%s", out_stem)) out_stem = "power_virus";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    running = 1'b0;
    cycle   = 0;

    // Access trace
    probe = $fopen(trace_file, "r");
    if (probe == 0) fail($sformatf("cannot open the access trace %s", trace_file));
    $fclose(probe);
    for (int unsigned i = 0; i < 3 * MaxPhases; i++) phases[i] = '0;
    $readmemh(trace_file, phases);
    if (phases[0] == '0) fail($sformatf("access trace %s holds no phase", trace_file));

    csv_file = {out_stem, ".current.csv"};
    csv = $fopen(csv_file, "w");
    if (csv == 0) fail($sformatf("cannot write %s", csv_file));
    $fdisplay(csv, "%s", csv_header());

    // Reset
    rst_ni    = 1'b0;
    access_i  = '0;
    hint_i    = '0;
    paddr_i   = '0;
    psel_i    = 1'b0;
    penable_i = 1'b0;
    pwrite_i  = 1'b0;
    pwdata_i  = '0;
    pstrb_i   = '0;
    pprot_i   = '0;
    drive_sensors();
    repeat (ResetCycles) @(negedge clk_i);
    rst_ni  = 1'b1;
    running = 1'b1;

    // Phases. Outputs are sampled before the inputs of the same cycle are driven.
    phase = 0;
    while (phases[3*phase] != '0) begin
      if (phase == MaxPhases - 1) fail($sformatf("access trace has no end within %0d phases", MaxPhases));
      length = int'(phases[3*phase]);
      for (int unsigned i = 0; i < length; i++) begin
        @(negedge clk_i);
        governed = domain_currents(clk_en_o, sub_clk_en_o);
        access_i = phases[3*phase+1][NumModules-1:0];
        hint_i   = phases[3*phase+2][NumModules-1:0];
        drive_sensors();
        ungoverned = domain_currents(access_i, raw_sub_enables(access_i));
        $fdisplay(csv, "%s", csv_row(cycle, governed, ungoverned));
        cycle++;
      end
      phase++;
    end
    $fclose(csv);
    $display("power-virus trace: %0d phases, %0d cycles, currents in %s", phase, cycle, csv_file);

    // The trace lets every module wake before its demand falls and holds no
    // line near the default stuck limit, so no access flag may be set.
    for (int unsigned word = 0; word < 2; word++) begin
      logic [ApbDataWidth-1:0] flags;
      apb_read(AccessFlagAddress[word], flags);
      if (flags != '0) begin
        fail($sformatf("access flags %h set by the trace (ACCESS_FLAG%0d)", flags, word));
      end
    end
    $display("no access flag set at the default configuration");
    running = 1'b0;

    // Package-and-die model
    $fflush();
    status = $system({"python3 ", ModelScript, " virus ", csv_file});
    $fflush();
    if (status != 0) fail($sformatf("%s returned status %0d", ModelScript, status));
    $display("TEST PASSED");
    $finish;
  end

endmodule
