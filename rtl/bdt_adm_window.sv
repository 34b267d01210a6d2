// ============================================================================
// bdt_adm_window.sv : per-domain step history and window suffix extrema
// ============================================================================

`include "bdt_assert.svh"

module bdt_adm_window
  import bdt_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  sum_t step_upper_i,
    input  sum_t step_lower_i,
    output sum_t max_suffix_o,
    output sum_t min_suffix_o
);

  // S1 adds the step S2 makes in the cycle of a check itself, so a window
  // of eight steps leaves six older steps to remember.
  localparam int unsigned HistoryLength = WindowLength - 2;

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Index 0 of each history is the newest step. max_q[k] is the largest sum
  // of the newest 0 to k + 1 upper steps, min_q[k] the smallest of the lower.
  sum_t [HistoryLength-1:0] history_upper_q, history_upper_d;
  sum_t [HistoryLength-1:0] history_lower_q, history_lower_d;
  sum_t [HistoryLength-1:0] max_q, max_d;
  sum_t [HistoryLength-1:0] min_q, min_d;

  // ==========================================================================
  // Suffix extrema
  // ==========================================================================

  // Each extremum over the suffixes ending with the new step is the older
  // extremum one step shorter plus that step, clamped at the empty sum.
  always_comb begin
    sum_t upper;
    sum_t lower;
    history_upper_d = {history_upper_q[HistoryLength-2:0], step_upper_i};
    history_lower_d = {history_lower_q[HistoryLength-2:0], step_lower_i};
    for (int unsigned k = 0; k < HistoryLength; k++) begin
      upper    = step_upper_i + ((k == 0) ? sum_t'(0) : max_q[k-1]);
      lower    = step_lower_i + ((k == 0) ? sum_t'(0) : min_q[k-1]);
      max_d[k] = (upper > sum_t'(0)) ? upper : sum_t'(0);
      min_d[k] = (lower < sum_t'(0)) ? lower : sum_t'(0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_upper_q <= '0;
      history_lower_q <= '0;
      max_q           <= '0;
      min_q           <= '0;
    end else begin
      history_upper_q <= history_upper_d;
      history_lower_q <= history_lower_d;
      max_q           <= max_d;
      min_q           <= min_d;
    end
  end

  assign max_suffix_o = max_q[HistoryLength-1];
  assign min_suffix_o = min_q[HistoryLength-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Reference extrema summed straight from the histories
  sum_t history_max;
  sum_t history_min;

  always_comb begin
    sum_t upper_suffix;
    sum_t lower_suffix;
    upper_suffix = '0;
    lower_suffix = '0;
    history_max  = '0;
    history_min  = '0;
    for (int unsigned i = 0; i < HistoryLength; i++) begin
      upper_suffix = upper_suffix + history_upper_q[i];
      lower_suffix = lower_suffix + history_lower_q[i];
      if (upper_suffix > history_max) history_max = upper_suffix;
      if (lower_suffix < history_min) history_min = lower_suffix;
    end
  end

  `BDT_ASSERT(SuffixMaxMatchesHistory, max_suffix_o == history_max)
  `BDT_ASSERT(SuffixMinMatchesHistory, min_suffix_o == history_min)
  `BDT_ASSERT(LowerStepNotAboveUpper, step_lower_i <= step_upper_i)
`endif

  `BDT_ASSERT_INIT(WindowHasHistory, WindowLength >= 3)

endmodule
