// ============================================================================
// bdt_formal_checker.sv : admission properties as concurrent assertions
// ============================================================================

`include "bdt_assert.svh"

module bdt_formal_checker
  import bdt_pkg::*;
#(
  parameter int unsigned NUM_MODULES     = FormalModules,
  parameter int unsigned NUM_DOMAINS     = FormalDomains,
  parameter int unsigned NUM_ENTRIES     = FormalEntries,
  parameter floorplan_t  FLOORPLAN       = FormalFloorplan,
  parameter int unsigned NUM_PROGRESSIVE = 1,
  parameter int unsigned LATENCY_BOUND   = 48
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  domain_cfg_t [NUM_DOMAINS-1:0]                       domain_cfg_i,
  input  module_cfg_t [NUM_MODULES-1:0]                       module_cfg_i,
  input  logic                                                latency_class_i,
  input  logic        [NUM_MODULES-1:0]                       demand_i,
  input  logic        [NUM_MODULES-1:0]                       hint_i,
  input  logic        [NUM_DOMAINS-1:0]                       freeze_i,
  input  request_t    [NUM_MODULES-1:0]                       req_i,
  input  logic        [NUM_MODULES-1:0]                       grant_i,
  input  logic        [NUM_MODULES-1:0]                       grant_on_i,
  input  logic        [NUM_MODULES-1:0]                       in_flight_i,
  input  logic        [NUM_MODULES-1:0]                       module_off_i,
  input  logic        [NUM_MODULES-1:0]                       clk_en_i,
  input  logic        [NUM_MODULES-1:0]                       available_i,
  input  logic        [NUM_PROGRESSIVE-1:0][MaxSubEntries-1:0] sub_clk_en_i,
  input  sum_t        [NUM_DOMAINS-1:0]                       step_i
);

  localparam int unsigned WaitWidth = 7;
  localparam int unsigned RiseWidth = 7;

  // ==========================================================================
  // Configuration view
  // ==========================================================================

  logic    [NUM_MODULES-1:0][NUM_DOMAINS-1:0] enabled;
  weight_t [NUM_MODULES-1:0][NUM_DOMAINS-1:0] weight;
  logic    [NUM_MODULES-1:0]                  shared;

  bdt_formal_membership #(
    .NUM_MODULES (NUM_MODULES),
    .NUM_DOMAINS (NUM_DOMAINS),
    .NUM_ENTRIES (NUM_ENTRIES),
    .FLOORPLAN   (FLOORPLAN)
  ) u_membership (
    .domain_cfg_i (domain_cfg_i),
    .enabled_o    (enabled),
    .weight_o     (weight),
    .shared_o     (shared)
  );

  // ==========================================================================
  // Clock-enable steps and windows
  // ==========================================================================

  logic [NUM_MODULES-1:0]                      clk_en_q;
  logic [NUM_DOMAINS-1:0]                      freeze_q;
  sum_t [NUM_DOMAINS-1:0]                      step_report_q;
  sum_t [NUM_DOMAINS-1:0]                      step;
  sum_t [NUM_DOMAINS-1:0]                      window;
  sum_t [NUM_DOMAINS-1:0][WindowLength-2:0]    history_q;
  logic [NUM_MODULES-1:0][RiseWidth-1:0]       rise_age_q;

  always_comb begin
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      step[d] = '0;
      for (int unsigned m = 0; m < NUM_MODULES; m++) begin
        if (enabled[m][d] && clk_en_i[m] && !clk_en_q[m]) step[d] = step[d] + sum_t'(weight[m][d]);
        if (enabled[m][d] && !clk_en_i[m] && clk_en_q[m]) step[d] = step[d] - sum_t'(weight[m][d]);
      end
      window[d] = step[d];
      for (int unsigned i = 0; i < WindowLength - 1; i++) window[d] = window[d] + history_q[d][i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q      <= '0;
      freeze_q      <= '0;
      step_report_q <= '0;
      history_q     <= '0;
      rise_age_q    <= '0;
    end else begin
      clk_en_q      <= clk_en_i;
      freeze_q      <= freeze_i;
      step_report_q <= step_i;
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        history_q[d] <= {history_q[d][WindowLength-3:0], step[d]};
      end
      for (int unsigned m = 0; m < NUM_MODULES; m++) begin
        rise_age_q[m] <= !clk_en_i[m]       ? '0
                       : (&rise_age_q[m])   ? rise_age_q[m]
                       : rise_age_q[m] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Request shadow
  // ==========================================================================

  logic [NUM_MODULES-1:0]                new_req;
  logic [NUM_MODULES-1:0]                open;
  logic [NUM_MODULES-1:0]                open_on;
  logic [NUM_MODULES-1:0]                dropped;
  logic [NUM_MODULES-1:0][WaitWidth-1:0] wait_cycles;

  bdt_formal_shadow #(
    .NUM_MODULES (NUM_MODULES),
    .WAIT_WIDTH  (WaitWidth)
  ) u_shadow (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (req_i),
    .grant_i     (grant_i),
    .grant_on_i  (grant_on_i),
    .in_flight_i (in_flight_i),
    .new_o       (new_req),
    .open_o      (open),
    .open_on_o   (open_on),
    .dropped_o   (dropped),
    .wait_o      (wait_cycles)
  );

  // ==========================================================================
  // Budget and step report
  // ==========================================================================

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    `BDT_ASSERT(a_step_up,     step[d] <= sum_t'(domain_cfg_i[d].normal.up))
    `BDT_ASSERT(a_step_down,   step[d] >= -sum_t'(domain_cfg_i[d].normal.down))
    `BDT_ASSERT(a_window_up,   window[d] <= sum_t'(domain_cfg_i[d].normal.window_up))
    `BDT_ASSERT(a_window_down, window[d] >= -sum_t'(domain_cfg_i[d].normal.window_down))
    `BDT_ASSERT(a_step_report, step[d] == step_report_q[d])
  end

  // ==========================================================================
  // Clock enables, availability and requests
  // ==========================================================================

  `BDT_ASSERT(a_sub_clk_low, sub_clk_en_i == '0)

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_module
    logic       frozen;
    logic [5:0] settle;
    logic       on_req;
    logic       off_req;
    logic       bypass;
    logic       bypass_q;

    assign frozen  = (enabled[m] & freeze_q) != '0;
    assign settle  = (module_cfg_i[m].settle == '0) ? 6'd1 : module_cfg_i[m].settle;
    assign on_req  = req_i[m].valid && req_i[m].dir == DirOn;
    assign off_req = req_i[m].valid && req_i[m].dir == DirOff;
    assign bypass  = hint_i[m] && module_off_i[m] && !req_i[m].valid && !in_flight_i[m];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) bypass_q <= 1'b0;
      else         bypass_q <= bypass;
    end

    // Clock enables move only on grants, and every grant moves one
    `BDT_ASSERT(a_rise_on_grant,  $rose(clk_en_i[m]) |-> $past(grant_i[m] && grant_on_i[m]))
    `BDT_ASSERT(a_fall_on_grant,  $fell(clk_en_i[m]) |-> $past(grant_i[m] && !grant_on_i[m]))
    `BDT_ASSERT(a_on_grant_rises, grant_i[m] && grant_on_i[m] |=> $rose(clk_en_i[m]))
    `BDT_ASSERT(a_off_grant_falls, grant_i[m] && !grant_on_i[m] |=> $fell(clk_en_i[m]))

    // Available only with the clock settled
    `BDT_ASSERT(a_available_clock,  available_i[m] |-> clk_en_i[m])
    `BDT_ASSERT(a_available_settle, available_i[m] |-> rise_age_q[m] >= RiseWidth'(settle))

    // Requests neither lost nor granted twice
    `BDT_ASSERT(a_grant_in_flight, grant_i[m] |-> in_flight_i[m])
    `BDT_ASSERT(a_in_flight_grant, in_flight_i[m] && !frozen |-> grant_i[m])
    `BDT_ASSERT(a_grant_matches,
                grant_i[m] |-> (open[m] && open_on[m] == grant_on_i[m])
                               || (grant_on_i[m] && bypass_q))
    `BDT_ASSERT(a_on_kept,  on_req && !(grant_i[m] && grant_on_i[m]) |=> on_req)
    `BDT_ASSERT(a_off_kept, off_req && !grant_i[m] && !demand_i[m] && !hint_i[m] |=> off_req)

    // Grant latency over the class of the specification
    `BDT_ASSERT(a_latency,
                latency_class_i && (new_req[m] || open[m]) && !grant_i[m]
                |-> wait_cycles[m] < WaitWidth'(LATENCY_BOUND))
    `BDT_ASSERT(a_not_dropped, latency_class_i |-> !dropped[m])
  end

endmodule
