// ============================================================================
// bdt_formal_checker.sv : admission properties as concurrent assertions
// ============================================================================

`include "bdt_assert.svh"

module bdt_formal_checker
  import bdt_pkg::*;
  import bdt_formal_pkg::*;
#(
  parameter int unsigned NUM_MODULES     = FormalModules,
  parameter int unsigned NUM_DOMAINS     = FormalDomains,
  parameter int unsigned NUM_ENTRIES     = FormalEntries,
  parameter floorplan_t  FLOORPLAN       = FormalFloorplan,
  parameter int unsigned NUM_PROGRESSIVE = 1,
  parameter bit          PROGRESSIVE     = 1'b1,
  parameter int unsigned LATENCY_BOUND   = 48
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  domain_cfg_t [NUM_DOMAINS-1:0]                       domain_cfg_i,
  input  module_cfg_t [NUM_MODULES-1:0]                       module_cfg_i,
  input  logic                                                latency_class_i,
  input  logic        [NUM_MODULES-1:0]                       demand_i,
  input  logic        [NUM_MODULES-1:0]                       hint_i,
  input  logic        [NUM_MODULES-1:0]                       idle_i,
  input  logic        [NUM_DOMAINS-1:0]                       freeze_i,
  input  logic        [NUM_DOMAINS-1:0]                       fallback_i,
  input  request_t    [NUM_MODULES-1:0]                       req_i,
  input  logic        [NUM_MODULES-1:0]                       grant_i,
  input  logic        [NUM_MODULES-1:0]                       grant_on_i,
  input  logic        [NUM_MODULES-1:0]                       in_flight_i,
  input  logic        [NUM_MODULES-1:0]                       module_off_i,
  input  logic        [NUM_MODULES-1:0]                       clk_en_i,
  input  logic        [NUM_MODULES-1:0]                       available_i,
  input  logic        [NUM_PROGRESSIVE-1:0][MaxSubEntries-1:0] sub_clk_en_i,
  input  sub_count_t                                          sub_count_i,
  input  sum_t        [NUM_DOMAINS-1:0]                       step_i
);

  localparam int unsigned WaitWidth     = 7;
  localparam int unsigned RiseWidth     = 7;
  localparam int unsigned PositionWidth = 4;
  localparam int unsigned ProgModule    = FormalProgModule;
  localparam int unsigned ProgCount     = PROGRESSIVE ? FormalProgCount : 0;

  localparam int unsigned LastSub       = PROGRESSIVE ? FormalProgCount - 1 : 0;

  localparam logic [NUM_MODULES-1:0]   Progressive = PROGRESSIVE ? NUM_MODULES'(1) << ProgModule : '0;
  localparam logic [MaxSubEntries-1:0] Wired       = MaxSubEntries'((1 << ProgCount) - 1);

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
  // Effective count and sequence position
  // ==========================================================================

  // The count is taken at rest or idle on, and a load while idle on moves
  // the position to the new count. Otherwise the position counts ON grants
  // less OFF grants.
  logic                                        at_rest;
  logic                                        idle_on;
  sub_count_t                                  count_q;
  logic [PositionWidth-1:0]                    last;
  logic [MaxSubEntries-1:0]                    sub_clk_en_q;
  logic [MaxSubEntries-1:0]                    sub_expected;
  logic [MaxSubEntries-1:0]                    sub_rise;
  logic [MaxSubEntries-1:0]                    sub_fall;
  logic [MaxSubEntries-1:0]                    sub_on_step;
  logic [MaxSubEntries-1:0]                    sub_off_step;
  logic [MaxSubEntries-1:0][PositionWidth-1:0] step_of;
  logic [MaxSubEntries-1:0][PositionWidth-1:0] step_before_q;
  logic [PositionWidth-1:0]                    position_q;
  logic [PositionWidth-1:0]                    position_before_q;
  logic                                        grant_up_q;
  logic                                        grant_down_q;

  assign at_rest = PROGRESSIVE && module_off_i[ProgModule] && !req_i[ProgModule].valid
                && !in_flight_i[ProgModule] && !hint_i[ProgModule];
  assign idle_on = PROGRESSIVE && available_i[ProgModule] && !req_i[ProgModule].valid
                && !in_flight_i[ProgModule];
  assign last    = PositionWidth'(count_q) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q           <= sub_count_t'(ProgCount);
      position_q        <= '0;
      position_before_q <= '0;
      step_before_q     <= '0;
      grant_up_q        <= 1'b0;
      grant_down_q      <= 1'b0;
      sub_clk_en_q      <= '0;
    end else begin
      if (at_rest || idle_on) begin
        count_q <= sub_count_i;
      end
      if (idle_on) begin
        position_q <= PositionWidth'(sub_count_i);
      end else if (grant_i[ProgModule] && grant_on_i[ProgModule]) begin
        position_q <= position_q + 1'b1;
      end else if (grant_i[ProgModule]) begin
        position_q <= position_q - 1'b1;
      end
      position_before_q <= position_q;
      step_before_q     <= step_of;
      grant_up_q        <= grant_i[ProgModule] && grant_on_i[ProgModule];
      grant_down_q      <= grant_i[ProgModule] && !grant_on_i[ProgModule];
      sub_clk_en_q      <= sub_clk_en_i[0];
    end
  end

  // Sub-clock k is switched by step k, or by the last step from count - 1 up
  always_comb begin
    for (int unsigned k = 0; k < MaxSubEntries; k++) begin
      step_of[k]      = (PositionWidth'(k) < last) ? PositionWidth'(k) : last;
      sub_expected[k] = k < ProgCount && (PositionWidth'(k) < last ? position_q > PositionWidth'(k)
                                                                  : position_q == PositionWidth'(count_q));
      sub_on_step[k]  = k < ProgCount && grant_up_q && step_before_q[k] == position_before_q;
      sub_off_step[k] = k < ProgCount && grant_down_q && step_before_q[k] + 1'b1 == position_before_q;
    end
  end

  assign sub_rise = sub_clk_en_i[0] & ~sub_clk_en_q;
  assign sub_fall = ~sub_clk_en_i[0] & sub_clk_en_q;

  // ==========================================================================
  // Clock-enable steps and windows
  // ==========================================================================

  // A step is a clock-enable edge, or a sub-clock edge of the progressive
  // module, and it is charged against the budget set that S1 used, which
  // follows the fallback input of three cycles before.
  logic [NUM_MODULES-1:0]                      clk_en_q;
  logic [NUM_MODULES-1:0]                      rise;
  logic [NUM_MODULES-1:0]                      fall;
  logic [NUM_MODULES-1:0]                      settled_clock;
  logic [NUM_DOMAINS-1:0]                      freeze_q;
  logic [NUM_DOMAINS-1:0][2:0]                 fallback_q;
  sum_t [NUM_DOMAINS-1:0]                      step_report_q;
  sum_t [NUM_DOMAINS-1:0]                      step;
  logic [NUM_DOMAINS-1:0]                      charged;
  budget_set_t [NUM_DOMAINS-1:0]               budget;
  logic [NUM_DOMAINS-1:0]                      window_ok;
  sum_t [NUM_DOMAINS-1:0][WindowLength-2:0]    history_q;
  logic [NUM_MODULES-1:0][RiseWidth-1:0]       rise_age_q;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      rise[m]          = Progressive[m] ? sub_rise != '0 : clk_en_i[m] && !clk_en_q[m];
      fall[m]          = Progressive[m] ? sub_fall != '0 : !clk_en_i[m] && clk_en_q[m];
      settled_clock[m] = Progressive[m] ? sub_clk_en_i[0][LastSub] : clk_en_i[m];
    end
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      sum_t suffix;
      step[d]    = '0;
      charged[d] = 1'b0;
      for (int unsigned m = 0; m < NUM_MODULES; m++) begin
        if (enabled[m][d] && rise[m]) step[d] = step[d] + sum_t'(weight[m][d]);
        if (enabled[m][d] && fall[m]) step[d] = step[d] - sum_t'(weight[m][d]);
        charged[d] |= enabled[m][d] && (rise[m] || fall[m]);
      end
      budget[d]    = fallback_q[d][2] ? domain_cfg_i[d].fallback : domain_cfg_i[d].normal;
      suffix       = step[d];
      window_ok[d] = 1'b1;
      for (int unsigned i = 0; i < WindowLength; i++) begin
        if (i > 0) suffix = suffix + history_q[d][i-1];
        if (suffix > sum_t'(budget[d].window_up) || suffix < -sum_t'(budget[d].window_down)) begin
          window_ok[d] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q      <= '0;
      freeze_q      <= '0;
      fallback_q    <= '0;
      step_report_q <= '0;
      history_q     <= '0;
      rise_age_q    <= '0;
    end else begin
      clk_en_q      <= clk_en_i;
      freeze_q      <= freeze_i;
      step_report_q <= step_i;
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        fallback_q[d] <= {fallback_q[d][1:0], fallback_i[d]};
        history_q[d]  <= {history_q[d][WindowLength-3:0], step[d]};
      end
      for (int unsigned m = 0; m < NUM_MODULES; m++) begin
        rise_age_q[m] <= !settled_clock[m]  ? '0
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
    `BDT_ASSERT(a_step_up,     charged[d] |-> step[d] <= sum_t'(budget[d].up))
    `BDT_ASSERT(a_step_down,   charged[d] |-> step[d] >= -sum_t'(budget[d].down))
    `BDT_ASSERT(a_windows,     charged[d] |-> window_ok[d])
    `BDT_ASSERT(a_step_report, step[d] == step_report_q[d])
  end

  // ==========================================================================
  // Clock enables, availability and requests
  // ==========================================================================

  // Sub-clocks are the position as a thermometer within the count, and
  // every sub-clock edge is the step of the grant before it
  `BDT_ASSERT(a_sub_clk_position, sub_clk_en_i[0] == sub_expected)
  `BDT_ASSERT(a_sub_clk_rows, NUM_PROGRESSIVE == 1 || sub_clk_en_i[NUM_PROGRESSIVE-1:1] == '0)
  `BDT_ASSERT(a_sub_rise_step, sub_rise == sub_on_step)
  `BDT_ASSERT(a_sub_fall_step, sub_fall == sub_off_step)
  `BDT_ASSERT(a_step_within_walk,
              !PROGRESSIVE || !grant_i[ProgModule]
              || (grant_on_i[ProgModule] ? position_q < PositionWidth'(count_q) : position_q != '0))
  `BDT_ASSERT(a_idle_on_full, !idle_on || position_q == PositionWidth'(count_q))
  `BDT_ASSERT(a_clock_first_sub, !PROGRESSIVE || clk_en_i[ProgModule] == sub_clk_en_i[0][0])

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_module
    logic       frozen;
    logic [5:0] settle;
    logic       on_req;
    logic       off_req;
    logic       bypass;
    logic       bypass_q;
    logic       park;
    logic       walked_up;

    assign frozen  = (enabled[m] & freeze_q) != '0;
    assign settle  = (module_cfg_i[m].settle == '0) ? 6'd1 : module_cfg_i[m].settle;
    assign on_req  = req_i[m].valid && req_i[m].dir == DirOn;
    assign off_req = req_i[m].valid && req_i[m].dir == DirOff;
    assign bypass  = hint_i[m] && module_off_i[m] && !req_i[m].valid && !in_flight_i[m];
    assign park    = idle_i[m] && !demand_i[m] && !hint_i[m];
    assign walked_up = !Progressive[m] || (sub_clk_en_i[0] & Wired) == Wired;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) bypass_q <= 1'b0;
      else         bypass_q <= bypass;
    end

    // Clock enables move only on grants, and every grant moves one
    `BDT_ASSERT(a_rise_on_grant,  rise[m] |-> $past(grant_i[m] && grant_on_i[m]))
    `BDT_ASSERT(a_fall_on_grant,  fall[m] |-> $past(grant_i[m] && !grant_on_i[m]))
    `BDT_ASSERT(a_on_grant_rises, grant_i[m] && grant_on_i[m] |=> rise[m])
    `BDT_ASSERT(a_off_grant_falls, grant_i[m] && !grant_on_i[m] |=> fall[m])

    // Available only with the clock, and every sub-clock, settled
    `BDT_ASSERT(a_available_clock,  available_i[m] |-> clk_en_i[m] && walked_up)
    `BDT_ASSERT(a_available_settle, available_i[m] |-> rise_age_q[m] >= RiseWidth'(settle))

    // Requests neither lost nor granted twice
    `BDT_ASSERT(a_grant_in_flight, grant_i[m] |-> in_flight_i[m])
    `BDT_ASSERT(a_in_flight_grant, in_flight_i[m] && !frozen |-> grant_i[m])
    `BDT_ASSERT(a_grant_matches,
                grant_i[m] |-> (open[m] && open_on[m] == grant_on_i[m])
                               || (grant_on_i[m] && bypass_q))
    `BDT_ASSERT(a_grant_follows_request,
                grant_i[m] |-> ($past(req_i[m].valid) && $past(req_i[m].dir) == dir_e'(grant_on_i[m]))
                               || (grant_on_i[m] && bypass_q))
    `BDT_ASSERT(a_in_flight_once, in_flight_i[m] |=> !in_flight_i[m])
    `BDT_ASSERT(a_on_kept,
                on_req && !(grant_i[m] && grant_on_i[m]) && !(Progressive[m] && park) |=> on_req)
    `BDT_ASSERT(a_off_kept, off_req && !grant_i[m] && !demand_i[m] && !hint_i[m] |=> off_req)

    // Grant latency over the class of the specification
    `BDT_ASSERT(a_latency,
                latency_class_i && (new_req[m] || open[m]) && !grant_i[m]
                |-> wait_cycles[m] < WaitWidth'(LATENCY_BOUND))
    `BDT_ASSERT(a_not_dropped, latency_class_i |-> !dropped[m])
  end

endmodule
