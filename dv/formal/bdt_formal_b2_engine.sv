// ============================================================================
// bdt_formal_b2_engine.sv : review case B2 on the admission engine alone
// ============================================================================

module bdt_formal_b2_engine
  import bdt_pkg::*;
  import bdt_formal_pkg::*;
#(
  parameter int unsigned SHARED     = 0,
  parameter int unsigned LEVEL      = 16,
  parameter bit          FREE_ORDER = 1'b0,
  parameter int unsigned AGING      = 16,
  parameter bit          FREE_AGING = 1'b0,
  parameter bit          SCHEDULE   = 1'b0
) (
  input  logic                            clk_i,
  input  domain_cfg_t [FormalDomains-1:0] domain_cfg_i,
  input  age_t                            aging_threshold_i,
  input  weight_t                         level_i
);

  localparam int unsigned NumModules   = FormalModules;
  localparam int unsigned NumDomains   = FormalDomains;
  localparam int unsigned NumEntries   = FormalEntries;
  localparam int unsigned LatencyBound = 48;
  localparam int unsigned CycleWidth   = 7;

  // Value of the cycle counter in the cycle the eleven requests are
  // registered, as bdt_formal_b2 asserts it (PROTOCOL=1)
  localparam int unsigned RequestCycle = 1;

  localparam floorplan_t B2Floorplan = formal_b2_floorplan(SHARED);

  // ==========================================================================
  // Free configuration
  // ==========================================================================

  logic first_q = 1'b1;
  logic rst_n;

  always @(posedge clk_i) first_q <= 1'b0;

  assign rst_n = !first_q;

  domain_cfg_t [NumDomains-1:0] domain_cfg;
  age_t                         aging_threshold;
  weight_t                      level;

  always @(posedge clk_i) begin
    domain_cfg      <= domain_cfg_i;
    aging_threshold <= aging_threshold_i;
    level           <= level_i;
  end

  always @(posedge clk_i) begin
    if (!first_q) begin
      assume (domain_cfg_i == domain_cfg);
      assume (aging_threshold_i == aging_threshold);
      assume (level_i == level);
    end
  end

  logic cfg_valid;
  logic weights_ok;
  logic modules_ok;
  logic orders_ok;
  logic at_budget;
  logic identity_order;

  bdt_formal_cfg_check #(
    .FLOORPLAN (B2Floorplan)
  ) u_cfg_check (
    .domain_cfg_i (domain_cfg),
    .weights_ok_o (weights_ok),
    .modules_ok_o (modules_ok),
    .orders_ok_o  (orders_ok),
    .valid_o      (cfg_valid)
  );

  assign at_budget      = b2_at_budget(domain_cfg, level);
  assign identity_order = b2_identity_order(domain_cfg);

  always @(posedge clk_i) begin
    assume (cfg_valid);
    assume (at_budget);
    if (LEVEL != 0) assume (level == weight_t'(LEVEL));
    if (!FREE_ORDER) assume (identity_order);
    if (!FREE_AGING) assume (aging_threshold == age_t'(AGING));
  end

  // ==========================================================================
  // Request protocol of the case
  // ==========================================================================

  // The availability interface is replaced by the requests it registers in
  // the case: every module holds an ON request from the request cycle until
  // its grant and none afterwards, and is OFF until its grant. An empty
  // register entry is all zeros, as the gating state machine drives it.
  logic [CycleWidth-1:0] cycle_q;
  logic [NumModules-1:0] granted_q;

  request_t [NumModules-1:0] req;
  logic     [NumModules-1:0] module_off;
  logic     [NumModules-1:0] grant;
  logic     [NumModules-1:0] grant_on;
  logic     [NumModules-1:0] in_flight;
  logic                      s2_busy;
  sum_t     [NumDomains-1:0] step;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q   <= '0;
      granted_q <= '0;
    end else begin
      cycle_q   <= (&cycle_q) ? cycle_q : cycle_q + 1'b1;
      granted_q <= granted_q | grant;
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      req[m]        = '0;
      module_off[m] = !granted_q[m];
      if (cycle_q >= CycleWidth'(RequestCycle) && !granted_q[m]) begin
        req[m] = '{valid: 1'b1, dir: DirOn};
      end
    end
  end

  // ==========================================================================
  // Admission engine
  // ==========================================================================

  bdt_admission #(
    .NUM_MODULES      (NumModules),
    .NUM_DOMAINS      (NumDomains),
    .NUM_ENTRIES      (NumEntries),
    .FLOORPLAN        (B2Floorplan),
    .RESET_DOMAIN_CFG (DefaultConfig.domain)
  ) u_admission (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .domain_cfg_i      (domain_cfg),
    .active_cfg_i      (domain_cfg),
    .pair_changed_i    ('0),
    .aging_threshold_i (aging_threshold),
    .req_i             (req),
    .module_off_i      (module_off),
    .bypass_hint_i     ('0),
    .freeze_i          ('0),
    .fallback_i        ('0),
    .hold_i            (1'b0),
    .grant_o           (grant),
    .grant_on_o        (grant_on),
    .in_flight_o       (in_flight),
    .s2_busy_o         (s2_busy),
    .step_upper_o      (step),
    .step_lower_o      (),
    .denied_o          ()
  );

  // ==========================================================================
  // Waiting time
  // ==========================================================================

  // Every request is registered in the request cycle, so its waiting time
  // is the number of cycles since then.
  logic [NumModules-1:0] late;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      late[m] = req[m].valid && !grant[m]
             && cycle_q >= CycleWidth'(RequestCycle + LatencyBound);
    end
  end

  // ==========================================================================
  // Grant schedule
  // ==========================================================================

  // Each grant closes its domains for a window, and domains 0 and 1 grant in
  // the same cycles, so every window from the first grant serves exactly
  // one module of each domain. The schedule is asserted in every cycle so
  // that the bounded run proves it slot by slot before the latency bound.
  localparam int unsigned FirstGrant = RequestCycle + 1;
  localparam int unsigned SlotShift  = $clog2(WindowLength);
  localparam int unsigned DomainSize = NumEntries;
  localparam int unsigned CountWidth = 3;

  localparam logic [1:0][NumModules-1:0] DomainModules = b2_domain_modules(B2Floorplan);

  logic [NumModules-1:0]      served;
  logic [CycleWidth-1:0]      since_first;
  logic [CountWidth-1:0]      slots;
  logic [1:0][CountWidth-1:0] served_count;
  logic [1:0]                 schedule_ok;

  always_comb begin
    served      = granted_q | grant;
    since_first = cycle_q - CycleWidth'(FirstGrant);
    if (cycle_q < CycleWidth'(FirstGrant)) begin
      slots = '0;
    end else if ((since_first >> SlotShift) >= CycleWidth'(DomainSize - 1)) begin
      slots = CountWidth'(DomainSize);
    end else begin
      slots = CountWidth'(since_first >> SlotShift) + 1'b1;
    end
    for (int unsigned d = 0; d < 2; d++) begin
      served_count[d] = '0;
      for (int unsigned m = 0; m < NumModules; m++) begin
        served_count[d] += CountWidth'(served[m] && DomainModules[d][m]);
      end
      schedule_ok[d] = served_count[d] == slots;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n && SCHEDULE) begin
      assert (schedule_ok[0]);
      assert (schedule_ok[1]);
    end
    if (rst_n) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        assert (!late[m]);
        assert (!grant[m] || (grant_on[m] && req[m].valid));
      end
    end
  end

endmodule
