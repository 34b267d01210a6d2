// ============================================================================
// bdt_formal_b2.sv : shared-module latency case B2 of the design review
// ============================================================================

module bdt_formal_b2
  import bdt_pkg::*;
  import bdt_formal_pkg::*;
#(
  parameter int unsigned SHARED     = 0,
  parameter bit          COVER      = 1'b0,
  parameter int unsigned LEVEL      = 16,
  parameter bit          FREE_ORDER = 1'b0,
  parameter int unsigned AGING      = 16,
  parameter bit          FREE_AGING = 1'b0,
  parameter bit          PROTOCOL   = 1'b0
) (
  input  logic                            clk_i,
  input  domain_cfg_t [FormalDomains-1:0] domain_cfg_i,
  input  age_t                            aging_threshold_i,
  input  module_cfg_t [FormalModules-1:0] module_cfg_i,
  input  weight_t                         level_i
);

  localparam int unsigned NumModules   = FormalModules;
  localparam int unsigned NumDomains   = FormalDomains;
  localparam int unsigned NumEntries   = FormalEntries;
  localparam int unsigned LatencyBound = 48;
  localparam int unsigned WaitWidth    = 7;

  // Value of the cycle counter in the cycle the eleven requests are
  // registered
  localparam int unsigned RequestCycle = 1;

  // ==========================================================================
  // Floorplan
  // ==========================================================================

  localparam floorplan_t B2Floorplan = formal_b2_floorplan(SHARED);

  // ==========================================================================
  // Free configuration
  // ==========================================================================

  // Every input of this top level is free in each cycle. The configuration
  // inputs are held to their first value, which makes them free constants.
  logic first_q = 1'b1;
  logic rst_n;

  always @(posedge clk_i) first_q <= 1'b0;

  assign rst_n = !first_q;

  domain_cfg_t [NumDomains-1:0] domain_cfg;
  age_t                         aging_threshold;
  module_cfg_t [NumModules-1:0] module_cfg;
  weight_t                      level;

  always @(posedge clk_i) begin
    domain_cfg      <= domain_cfg_i;
    aging_threshold <= aging_threshold_i;
    module_cfg      <= module_cfg_i;
    level           <= level_i;
  end

  always @(posedge clk_i) begin
    if (!first_q) begin
      assume (domain_cfg_i == domain_cfg);
      assume (aging_threshold_i == aging_threshold);
      assume (module_cfg_i == module_cfg);
      assume (level_i == level);
    end
  end

  logic cfg_valid;
  logic weights_ok;
  logic modules_ok;
  logic orders_ok;
  logic at_budget;

  bdt_formal_cfg_check #(
    .FLOORPLAN (B2Floorplan)
  ) u_cfg_check (
    .domain_cfg_i (domain_cfg),
    .weights_ok_o (weights_ok),
    .modules_ok_o (modules_ok),
    .orders_ok_o  (orders_ok),
    .valid_o      (cfg_valid)
  );

  assign at_budget = b2_at_budget(domain_cfg, level);

  // Level 0 leaves the common level free. Without FREE_ORDER every queue is
  // in identity order; without FREE_AGING the threshold is AGING.
  logic identity_order;

  assign identity_order = b2_identity_order(domain_cfg);

  always @(posedge clk_i) begin
    assume (cfg_valid);
    assume (at_budget);
    if (LEVEL != 0) assume (level == weight_t'(LEVEL));
    if (!FREE_ORDER) assume (identity_order);
    if (!FREE_AGING) assume (aging_threshold == age_t'(AGING));
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================

  request_t [NumModules-1:0]         req;
  logic     [NumModules-1:0]         grant;
  logic     [NumModules-1:0]         grant_on;
  logic     [NumModules-1:0]         in_flight;
  logic     [NumModules-1:0]         module_off;
  logic     [NumModules-1:0]         clk_en;
  logic     [NumModules-1:0]         available;
  logic     [0:0][MaxSubEntries-1:0] sub_clk_en;
  sum_t     [NumDomains-1:0]         step_report;
  logic                              s2_busy;

  // All eleven demand from the first cycle after reset and never idle.
  bdt_formal_dut #(
    .FLOORPLAN (B2Floorplan)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .domain_cfg_i      (domain_cfg),
    .aging_threshold_i (aging_threshold),
    .module_cfg_i      (module_cfg),
    .demand_i          ('1),
    .idle_i            ('0),
    .hint_i            ('0),
    .freeze_i          ('0),
    .fallback_i        ('0),
    .sub_count_i       ('0),
    .req_o             (req),
    .grant_o           (grant),
    .grant_on_o        (grant_on),
    .in_flight_o       (in_flight),
    .module_off_o      (module_off),
    .clk_en_o          (clk_en),
    .available_o       (available),
    .sub_clk_en_o      (sub_clk_en),
    .step_o            (step_report),
    .s2_busy_o         (s2_busy)
  );

  // ==========================================================================
  // Request shadow
  // ==========================================================================

  logic [NumModules-1:0]                new_req;
  logic [NumModules-1:0]                open;
  logic [NumModules-1:0]                open_on;
  logic [NumModules-1:0]                dropped;
  logic [NumModules-1:0][WaitWidth-1:0] wait_cycles;
  logic [NumModules-1:0]                requested_q;
  logic [NumModules-1:0]                granted_q;
  logic [WaitWidth-1:0]                 cycle_q;

  bdt_formal_shadow #(
    .NUM_MODULES (NumModules),
    .WAIT_WIDTH  (WaitWidth)
  ) u_shadow (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .req_i       (req),
    .grant_i     (grant),
    .grant_on_i  (grant_on),
    .in_flight_i (in_flight),
    .new_o       (new_req),
    .open_o      (open),
    .open_on_o   (open_on),
    .dropped_o   (dropped),
    .wait_o      (wait_cycles)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      requested_q <= '0;
      granted_q   <= '0;
      cycle_q     <= '0;
    end else begin
      requested_q <= requested_q | new_req;
      granted_q   <= granted_q | grant;
      cycle_q     <= (&cycle_q) ? cycle_q : cycle_q + 1'b1;
    end
  end

  // ==========================================================================
  // Request protocol of the case
  // ==========================================================================

  // The requests and OFF states that bdt_formal_b2_engine drives in place
  // of the availability interface
  request_t [NumModules-1:0]      protocol_req;
  logic     [NumModules-1:0][1:0] protocol_ok;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      protocol_req[m] = '0;
      if (cycle_q >= WaitWidth'(RequestCycle) && !granted_q[m]) begin
        protocol_req[m] = '{valid: 1'b1, dir: DirOn};
      end
      protocol_ok[m][0] = req[m] == protocol_req[m];
      protocol_ok[m][1] = module_off[m] == !granted_q[m];
    end
  end

  // ==========================================================================
  // Assertions and covers
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n && PROTOCOL) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        assert (protocol_ok[m][0]);
        assert (protocol_ok[m][1]);
      end
    end
    if (rst_n && !COVER && !PROTOCOL) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        assert (!((new_req[m] || open[m]) && !grant[m]
                  && wait_cycles[m] >= WaitWidth'(LatencyBound)));
        assert (!dropped[m]);
        assert (!grant[m] || grant_on[m]);
      end
      // The eleven requests are registered in one cycle.
      assert (new_req == '0 || new_req == '1 || requested_q != '0);
    end
    if (rst_n && COVER) begin
      cover (&granted_q);
    end
  end

endmodule
