// ============================================================================
// bdt_activity_monitor.sv : demand, idle expiry and access flags of one module
// ============================================================================

module bdt_activity_monitor
  import bdt_pkg::*;
(
  input  logic               clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic               access_i,
  input  logic               reload_i,
  input  logic               available_i,
  // The settle field is used by the availability interface
  /* verilator lint_off UNUSEDSIGNAL */
  input  module_cfg_t        cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        [ 3:0] chatter_limit_i,
  input  stuck_limit_t       stuck_limit_i,
  input  logic               stuck_tick_i,
  input  logic               flag_clear_i,
  output logic               demand_o,
  output logic               idle_o,
  output logic               chatter_o,
  output logic               stuck_o
);

  `include "bdt_assert.svh"

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned RunWidth = 2;
  localparam int unsigned DecayWidth = IdleWidth;
  localparam int unsigned ChatterWidth = 4;
  localparam int unsigned StuckWidth = StuckLimitWidth;

  typedef logic [RunWidth-1:0] run_t;
  typedef logic [DecayWidth-1:0] decay_t;
  typedef logic [ChatterWidth-1:0] chatter_t;
  typedef logic [StuckWidth-1:0] stuck_t;
  typedef logic [$bits(cfg_i.residency)-1:0] residency_t;

  // Reloaded with T - 1, so idle first holds T cycles after the last access.
  // Thresholds below the minimum act as the minimum.
  function automatic decay_t decay_reload(input idle_threshold_t threshold);
    if (threshold < idle_threshold_t'(IdleMin)) return decay_t'(IdleMin - 1);
    return threshold - 1'b1;
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================

  run_t run_d, run_q;
  decay_t decay_d, decay_q;
  residency_t residency_d, residency_q;
  chatter_t chatter_count_d, chatter_count_q;
  stuck_t stuck_count_d, stuck_count_q;
  logic chatter_d, chatter_q;
  logic stuck_d, stuck_q;

  logic access_prev;
  logic flagged;
  logic withdrawn;
  logic chatter_hit;
  logic stuck_hit;

  // ==========================================================================
  // Demand
  // ==========================================================================

  // run_q counts the earlier consecutive cycles with access high, saturating
  assign demand_o    = access_i && (run_q >= cfg_i.deglitch);
  assign access_prev = (run_q != '0);

  always_comb begin
    run_d = '0;
    if (access_i) begin
      run_d = (run_q == '1) ? run_q : run_q + 1'b1;
    end
  end

  // ==========================================================================
  // Decay and residency counters
  // ==========================================================================

  assign flagged = chatter_q || stuck_q;

  always_comb begin
    decay_d = decay_q;
    if (access_i || reload_i) begin
      decay_d = decay_reload(cfg_i.idle_threshold);
    end else if (!flagged && (decay_q != '0)) begin
      decay_d = decay_q - 1'b1;
    end
  end

  always_comb begin
    residency_d = cfg_i.residency;
    if (available_i) begin
      residency_d = (residency_q == '0) ? residency_q : residency_q - 1'b1;
    end
  end

  assign idle_o    = (decay_q == '0) && (residency_q == '0) && !flagged;

  // ==========================================================================
  // Chatter and stuck detection
  // ==========================================================================

  assign withdrawn = access_prev && !access_i && !available_i;

  always_comb begin
    chatter_count_d = chatter_count_q;
    if (available_i) begin
      chatter_count_d = '0;
    end else if (withdrawn && (chatter_count_q != '1)) begin
      chatter_count_d = chatter_count_q + 1'b1;
    end
  end

  // Ticks seen while the line stays high, the tick of the rising cycle included
  always_comb begin
    stuck_count_d = '0;
    if (access_i) begin
      stuck_count_d = (stuck_tick_i && stuck_count_q != '1) ? stuck_count_q + 1'b1 : stuck_count_q;
    end
  end

  // Setting wins over a clear in the same cycle, so no event is lost. The
  // stuck check compares with at least rather than equal, so a limit lowered
  // below a running count flags the line at once.
  assign chatter_hit = withdrawn && (chatter_limit_i != '0) && (chatter_count_d >= chatter_limit_i);
  assign stuck_hit = access_i && (stuck_limit_i != '0) && (stuck_count_d >= stuck_limit_i);

  assign chatter_d = chatter_hit || (chatter_q && !flag_clear_i);
  assign stuck_d = stuck_hit || (stuck_q && !flag_clear_i);

  assign chatter_o = chatter_q;
  assign stuck_o = stuck_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q           <= '0;
      decay_q         <= '0;
      residency_q     <= '0;
      chatter_count_q <= '0;
      stuck_count_q   <= '0;
      chatter_q       <= 1'b0;
      stuck_q         <= 1'b0;
    end else begin
      run_q           <= run_d;
      decay_q         <= decay_d;
      residency_q     <= residency_d;
      chatter_count_q <= chatter_count_d;
      stuck_count_q   <= stuck_count_d;
      chatter_q       <= chatter_d;
      stuck_q         <= stuck_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT(IdleNeverFlagged, idle_o |-> !chatter_o && !stuck_o)
  `BDT_ASSERT(IdleNeverAccessed, access_i |=> !idle_o)
  `BDT_ASSERT(ChatterSticky, chatter_o && !flag_clear_i |=> chatter_o)
  `BDT_ASSERT(StuckSticky, stuck_o && !flag_clear_i |=> stuck_o)
  `BDT_ASSERT(DecayHeldWhileFlagged, flagged && !access_i && !reload_i |=> $stable(decay_q))
  `BDT_ASSERT(ChatterClearedWhileAvailable, available_i |=> chatter_count_q == '0)
  `BDT_ASSERT(DemandNeedsAccess, demand_o |-> access_i)
  `BDT_ASSERT(StuckCountNeedsAccess, !access_i |=> stuck_count_q == '0)
  `BDT_ASSERT(StuckCountOnTick, !stuck_tick_i |=> $stable(stuck_count_q) || stuck_count_q == '0)

endmodule
