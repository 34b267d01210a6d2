// ============================================================================
// bdt_adm_tb.sv : unit testbench of the admission engine
// ============================================================================

module bdt_adm_tb;

  import bdt_pkg::*;
  import bdt_adm_tb_pkg::*;
  import bdt_adm_bench_pkg::*;
  import bdt_adm_test_pkg::*;

  parameter int unsigned NUM_MODULES   = MaxModules;
  parameter int unsigned NUM_DOMAINS   = MaxDomains;
  parameter int unsigned NUM_ENTRIES   = MaxEntries;
  parameter int unsigned FLOORPLAN_SEL = FloorplanDefault;

  localparam floorplan_t FLOORPLAN = select_floorplan(FLOORPLAN_SEL);

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  domain_cfg_t [NUM_DOMAINS-1:0]          domain_cfg;
  age_t                                   aging_threshold;
  request_t    [NUM_MODULES-1:0]          req;
  logic        [NUM_MODULES-1:0]          module_off;
  logic        [NUM_MODULES-1:0]          bypass_hint;
  logic        [NUM_DOMAINS-1:0]          freeze;
  logic        [NUM_DOMAINS-1:0]          fallback;
  logic                                   hold;
  logic        [NUM_MODULES-1:0]          grant;
  logic        [NUM_MODULES-1:0]          grant_on;
  logic        [NUM_MODULES-1:0]          in_flight;
  logic                                   s2_busy;
  sum_t        [NUM_DOMAINS-1:0]          step_upper;
  sum_t        [NUM_DOMAINS-1:0]          step_lower;
  logic        [NUM_DOMAINS-1:0][EntryIdWidth:0] denied;

  bdt_admission #(
    .NUM_MODULES(NUM_MODULES),
    .NUM_DOMAINS(NUM_DOMAINS),
    .NUM_ENTRIES(NUM_ENTRIES),
    .FLOORPLAN  (FLOORPLAN)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .domain_cfg_i     (domain_cfg),
    .active_cfg_i     (domain_cfg),
    .pair_changed_i   ('0),
    .aging_threshold_i(aging_threshold),
    .req_i            (req),
    .module_off_i     (module_off),
    .bypass_hint_i    (bypass_hint),
    .freeze_i         (freeze),
    .fallback_i       (fallback),
    .hold_i           (hold),
    .grant_o          (grant),
    .grant_on_o       (grant_on),
    .in_flight_o      (in_flight),
    .s2_busy_o        (s2_busy),
    .step_upper_o     (step_upper),
    .step_lower_o     (step_lower),
    .denied_o         (denied)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Bench
  // ==========================================================================

  bdt_adm_bench bench;
  bdt_adm_test  test;

  // Inputs change only at the rising edge. Inputs written by the test
  // process between edges would make Verilator evaluate the whole engine
  // once more in the active region.
  always @(posedge clk) begin
    if (bench != null) begin
      rst_n           <= bench.drive_rst_n;
      req             <= bench.drive_req[NUM_MODULES-1:0];
      module_off      <= bench.drive_off[NUM_MODULES-1:0];
      bypass_hint     <= bench.hint_in[NUM_MODULES-1:0];
      freeze          <= bench.freeze_in[NUM_DOMAINS-1:0];
      fallback        <= bench.fallback_in[NUM_DOMAINS-1:0];
      hold            <= bench.hold_in;
      domain_cfg      <= bench.cfg_active[NUM_DOMAINS-1:0];
      aging_threshold <= bench.threshold_active;
    end
  end

  // Outputs settle by the falling edge
  always @(negedge clk) begin
    if (bench != null) begin
      bench.capture(module_vector_t'(grant), module_vector_t'(grant_on), module_vector_t'(in_flight),
                    s2_busy, step_vector_t'(step_upper), step_vector_t'(step_lower),
                    denied_vector_t'(denied));
      ->bench.sampled;
    end
  end

  initial begin
    bench = new(NUM_MODULES, NUM_DOMAINS, NUM_ENTRIES, FLOORPLAN);
    test  = new(bench, FLOORPLAN_SEL);
    test.run();
  end

endmodule
