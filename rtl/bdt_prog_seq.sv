// ============================================================================
// bdt_prog_seq.sv : sequence position of one progressive module
// ============================================================================

module bdt_prog_seq
  import bdt_pkg::*;
#(
  parameter int unsigned SUB_COUNT = 2
) (
  input  logic                     clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                     step_up_i,
  input  logic                     step_down_i,
  output logic [MaxSubEntries-1:0] sub_clk_en_o,
  output logic                     full_o,
  output logic                     last_o,
  output logic                     completes_o
);

  `include "bdt_assert.svh"

  `BDT_ASSERT_INIT(SubCountFits, SUB_COUNT >= 2 && SUB_COUNT <= MaxSubEntries)

  // ==========================================================================
  // Position
  // ==========================================================================

  // The position is kept as a thermometer of the sub-entries that are on, so
  // one step is a shift and the flags are single bits.
  logic [SUB_COUNT-1:0] on_d, on_q;

  always_comb begin
    on_d = on_q;
    if (step_up_i) begin
      on_d = {on_q[SUB_COUNT-2:0], 1'b1};
    end else if (step_down_i) begin
      on_d = {1'b0, on_q[SUB_COUNT-1:1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_q <= '0;
    end else begin
      on_q <= on_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign sub_clk_en_o = MaxSubEntries'(on_q);
  assign full_o       = on_q[SUB_COUNT-1];
  assign last_o       = !on_q[1];
  assign completes_o  = on_q[SUB_COUNT-2];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT(OnSubEntriesContiguous, ((on_q + 1'b1) & on_q) == '0)
  `BDT_ASSERT(OneStepAtATime, !(step_up_i && step_down_i))
  `BDT_ASSERT(NoStepUpWhenFull, step_up_i |-> !full_o)
  `BDT_ASSERT(NoStepDownWhenEmpty, step_down_i |-> on_q[0])
  `BDT_ASSERT(OneSubEntryPerStep, $countones(on_q ^ $past(on_q)) <= 1)
  `BDT_ASSERT(StepUpAddsOne, step_up_i |=> $countones(on_q) == $countones($past(on_q)) + 1)
  `BDT_ASSERT(StepDownRemovesOne, step_down_i |=> $countones(on_q) + 1 == $countones($past(on_q)))
  `BDT_ASSERT(HoldWithoutStep, !step_up_i && !step_down_i |=> on_q == $past(on_q))

  `BDT_COVER(WalkedUp, step_up_i && completes_o)
  `BDT_COVER(WalkedDown, step_down_i && last_o)
  `BDT_COVER(StepDownMidway, step_down_i && !full_o && !last_o)

endmodule
