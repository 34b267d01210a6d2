// ============================================================================
// bdt_admission_tb.sv : directed tests of the admission engine
// ============================================================================

module bdt_admission_tb
  import bdt_pkg::*;
  import bdt_adm_directed_pkg::*;
;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                                            clk = 1'b0;
  logic                                            rst_n;
  domain_cfg_t [NumDomains-1:0]                    domain_cfg;
  age_t                                            aging_threshold;
  request_t    [NumModules-1:0]                    req;
  logic        [NumModules-1:0]                    module_off;
  logic        [NumModules-1:0]                    hint;
  logic        [NumDomains-1:0]                    freeze;
  logic        [NumDomains-1:0]                    fallback;
  logic                                            hold;
  logic        [NumModules-1:0]                    grant;
  logic        [NumModules-1:0]                    grant_on;
  logic        [NumModules-1:0]                    in_flight;
  logic                                            s2_busy;
  sum_t        [NumDomains-1:0]                    step_upper;
  sum_t        [NumDomains-1:0]                    step_lower;
  logic        [NumDomains-1:0][EntryIdWidth:0]    denied;

  bdt_admission #(
    .NUM_MODULES(NumModules),
    .NUM_DOMAINS(NumDomains),
    .NUM_ENTRIES(NumEntries),
    .FLOORPLAN  (Floorplan)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .domain_cfg_i     (domain_cfg),
    .active_cfg_i     (domain_cfg),
    .pair_changed_i   ('0),
    .aging_threshold_i(aging_threshold),
    .req_i            (req),
    .module_off_i     (module_off),
    .bypass_hint_i    (hint),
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
  // Test process
  // ==========================================================================

  bdt_adm_directed test = new();

  // The test process only sets the pins of its object. Inputs written by it
  // directly would make Verilator evaluate the whole engine once more in the
  // active region.
  always @(test.apply) begin
    rst_n           = test.rst_n;
    domain_cfg      = test.domain_cfg;
    aging_threshold = test.aging_threshold;
    req             = test.req;
    module_off      = test.module_off;
    hint            = test.hint;
    freeze          = test.freeze;
    fallback        = test.fallback;
    hold            = test.hold;
  end

  always @(posedge clk) ->test.rising;
  always @(negedge clk) ->test.falling;

  // Outputs one time unit after each change of the inputs
  always begin
    @(test.apply);
    #1;
    test.grant      = grant;
    test.grant_on   = grant_on;
    test.in_flight  = in_flight;
    test.s2_busy    = s2_busy;
    test.step_upper = step_upper;
    test.step_lower = step_lower;
    test.denied     = denied;
    ->test.settled;
  end

  initial test.run();

endmodule
