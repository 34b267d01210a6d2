// ============================================================================
// bdt_preempt.sv : qualified wake hints and stuck hint flags
// ============================================================================

module bdt_preempt
  import bdt_pkg::*;
#(
  parameter int unsigned NUM_MODULES = MaxModules
) (
  input  logic                   clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [NUM_MODULES-1:0] hint_i,
  input  logic [NUM_MODULES-1:0] flag_clear_i,
  output logic [NUM_MODULES-1:0] hint_o,
  output logic [NUM_MODULES-1:0] flag_o
);

  `include "bdt_assert.svh"

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // High cycles in a row that mark a hint stuck
  localparam int unsigned StuckRun = 257;
  localparam int unsigned RunWidth = $clog2(StuckRun);

  typedef logic [RunWidth-1:0] run_t;

  localparam run_t RunFull = run_t'(StuckRun - 1);

  // ==========================================================================
  // Run counters
  // ==========================================================================

  // run_q counts the earlier consecutive cycles with the hint high and
  // saturates one short of a stuck run.
  run_t [NUM_MODULES-1:0] run_d, run_q;
  logic [NUM_MODULES-1:0] flag_d, flag_q;

  logic [NUM_MODULES-1:0] run_full;
  logic [NUM_MODULES-1:0] stuck_hit;

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_run
    assign run_full[m] = (run_q[m] == RunFull);

    always_comb begin
      run_d[m] = '0;
      if (hint_i[m]) begin
        run_d[m] = run_full[m] ? run_q[m] : run_q[m] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Stuck flags and qualified hints
  // ==========================================================================

  // A hint still high at a full run sets the flag again in every cycle, and
  // setting wins over a clear, so a hint that stays stuck is never let
  // through. A clear during a new, shorter run takes effect at once.
  assign stuck_hit = hint_i & run_full;
  assign flag_d    = stuck_hit | (flag_q & ~flag_clear_i);

  assign hint_o    = hint_i & ~flag_q;
  assign flag_o    = flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= '0;
      flag_q <= '0;
    end else begin
      run_q  <= run_d;
      flag_q <= flag_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Consecutive high cycles seen by the checks, wider than a stuck run
  localparam int unsigned SeenWidth = RunWidth + 1;

  logic [NUM_MODULES-1:0][SeenWidth-1:0] seen_q;
  logic [NUM_MODULES-1:0]                run_ends;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MODULES; m++) begin
        if (!hint_i[m]) begin
          seen_q[m] <= '0;
        end else if (seen_q[m] != '1) begin
          seen_q[m] <= seen_q[m] + 1'b1;
        end
      end
    end
  end

  // The high cycle that completes a stuck run
  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_seen
    assign run_ends[m] = hint_i[m] && (seen_q[m] == SeenWidth'(StuckRun - 1));
  end
`endif

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_check
    `BDT_ASSERT(FlaggedHintMasked, flag_o[m] |-> !hint_o[m])
    `BDT_ASSERT(UnflaggedHintPasses, !flag_o[m] |-> hint_o[m] == hint_i[m])
    `BDT_ASSERT(FlagSetsAfterRun, run_ends[m] |=> flag_o[m])
    `BDT_ASSERT(FlagRisesOnlyAfterRun, !flag_o[m] && !run_ends[m] |=> !flag_o[m])
    `BDT_ASSERT(FlagSticky, flag_o[m] && !flag_clear_i[m] |=> flag_o[m])

    `BDT_COVER(HintFlagged, !flag_o[m] ##1 flag_o[m])
    `BDT_COVER(FlagCleared, flag_o[m] ##1 !flag_o[m])
  end

endmodule
