// ============================================================================
// bdt_prog_seq.sv : sequence position of one progressive module
// ============================================================================

module bdt_prog_seq
  import bdt_pkg::*;
#(
  parameter int unsigned SUB_COUNT   = 2,
  // Effective count after reset
  parameter int unsigned RESET_COUNT = SUB_COUNT
) (
  input  logic                     clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  sub_count_t               count_i,
  input  logic                     load_i,
  input  logic                     load_full_i,
  input  logic                     step_up_i,
  input  logic                     step_down_i,
  output logic [MaxSubEntries-1:0] sub_clk_en_o,
  output logic                     full_o,
  output logic                     last_o,
  output logic                     completes_o,
  output sub_count_t               count_o
);

  `include "bdt_assert.svh"

  `BDT_ASSERT_INIT(SubCountFits, SUB_COUNT >= 2 && SUB_COUNT <= MaxSubEntries)
  `BDT_ASSERT_INIT(ResetCountFits, RESET_COUNT >= 1 && RESET_COUNT <= SUB_COUNT)

  typedef logic [SUB_COUNT-1:0] sub_mask_t;

  sub_count_t count_d, count_q;
  sub_mask_t  on_d, on_q;
  sub_mask_t  sub_clk_en_d, sub_clk_en_q;

  sub_mask_t  last_step;
  sub_mask_t  upper;
  sub_mask_t  next_last_step;
  sub_mask_t  next_upper;
  sub_mask_t  next_steps;
  logic       full_d;

  // ==========================================================================
  // Effective count
  // ==========================================================================

  // The count is loaded at rest, with the position at 0, or on a full
  // module with no step pending, which moves the position to the new count.
  // Every wired sub-clock is on in both positions, so no output changes.
  assign count_d = (load_i || load_full_i) ? count_i : count_q;

  // Last step of the walk, and the sub-clocks it switches
  always_comb begin
    for (int unsigned k = 0; k < SUB_COUNT; k++) begin
      last_step[k]      = (count_q == sub_count_t'(k + 1));
      upper[k]          = (count_q <= sub_count_t'(k + 1));
      next_last_step[k] = (count_d == sub_count_t'(k + 1));
      next_upper[k]     = (count_d <= sub_count_t'(k + 1));
      next_steps[k]     = (count_d > sub_count_t'(k));
    end
  end

  // ==========================================================================
  // Position
  // ==========================================================================

  // The position is kept as a thermometer of the steps that are on, so one
  // step is a shift and the flags are single bits.
  always_comb begin
    on_d = on_q;
    if (load_full_i) begin
      on_d = next_steps;
    end else if (step_up_i) begin
      on_d = {on_q[SUB_COUNT-2:0], 1'b1};
    end else if (step_down_i) begin
      on_d = {1'b0, on_q[SUB_COUNT-1:1]};
    end
  end

  // The last step switches every sub-clock from count - 1 upward.
  assign full_d       = |(on_d & next_last_step);
  assign sub_clk_en_d = on_d | (next_upper & {SUB_COUNT{full_d}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= sub_count_t'(RESET_COUNT);
      on_q         <= '0;
      sub_clk_en_q <= '0;
    end else begin
      count_q      <= count_d;
      on_q         <= on_d;
      sub_clk_en_q <= sub_clk_en_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign sub_clk_en_o = MaxSubEntries'(sub_clk_en_q);
  assign full_o       = |(on_q & last_step);
  assign last_o       = !on_q[1];
  assign completes_o  = |({on_q[SUB_COUNT-2:0], 1'b1} & last_step);
  assign count_o      = count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT(CountInRange, count_q >= sub_count_t'(1) && count_q <= sub_count_t'(SUB_COUNT))
  `BDT_ASSERT(CountLoadsOnlyWhenEmpty, load_i |-> on_q == '0 && !step_up_i && !step_down_i)
  `BDT_ASSERT(FullLoadOnlyWhenFull,
              load_full_i |-> full_o && !load_i && !step_up_i && !step_down_i)
  `BDT_ASSERT(FullLoadKeepsSubClocks, load_full_i |=> full_o && &sub_clk_en_q)
  `BDT_ASSERT(CountHeldUnlessLoaded, !load_i && !load_full_i |=> count_q == $past(count_q))
  `BDT_ASSERT(PositionWithinCount, (on_q & upper & ~last_step) == '0)
  `BDT_ASSERT(StepsContiguous, ((on_q + 1'b1) & on_q) == '0)
  `BDT_ASSERT(SubClocksContiguous, ((sub_clk_en_q + 1'b1) & sub_clk_en_q) == '0)
  `BDT_ASSERT(UpperSubClocksTogether,
              (sub_clk_en_q & upper) == '0 || (sub_clk_en_q & upper) == upper)
  `BDT_ASSERT(SubClocksFollowPosition, sub_clk_en_q == (on_q | (upper & {SUB_COUNT{full_o}})))
  `BDT_ASSERT(FullMeansEverySubClock, full_o == (&sub_clk_en_q))
  `BDT_ASSERT(OneStepAtATime, !(step_up_i && step_down_i))
  `BDT_ASSERT(NoStepUpWhenFull, step_up_i |-> !full_o)
  `BDT_ASSERT(NoStepDownWhenEmpty, step_down_i |-> on_q[0])
  `BDT_ASSERT(OneStepPerGrant, !load_full_i |=> $countones(on_q ^ $past(on_q)) <= 1)
  `BDT_ASSERT(StepUpAddsOne, step_up_i |=> $countones(on_q) == $countones($past(on_q)) + 1)
  `BDT_ASSERT(StepDownRemovesOne, step_down_i |=> $countones(on_q) + 1 == $countones($past(on_q)))
  `BDT_ASSERT(HoldWithoutStep,
              !step_up_i && !step_down_i && !load_full_i |=> on_q == $past(on_q))

  `BDT_COVER(WalkedUp, step_up_i && completes_o)
  `BDT_COVER(WalkedDown, step_down_i && last_o)
  `BDT_COVER(StepDownMidway, step_down_i && !full_o && !last_o)
  `BDT_COVER(WalkedUpShort, step_up_i && completes_o && count_q < sub_count_t'(SUB_COUNT))
  `BDT_COVER(CountChanged, load_i && count_i != count_q)
  `BDT_COVER(CountChangedWhileFull, load_full_i && count_i != count_q)

endmodule
