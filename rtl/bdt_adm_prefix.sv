// ============================================================================
// bdt_adm_prefix.sv : inclusive prefix sums in carry-save form
// ============================================================================

`include "bdt_assert.svh"

module bdt_adm_prefix
  import bdt_pkg::*;
#(
    parameter int unsigned COUNT  = MaxEntries,
    parameter int unsigned WIDTH  = WeightWidth + 1,
    parameter bit          SIGNED = 1'b1
) (
    // Clock and reset serve the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        clk_i,
    input  logic                        rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [COUNT-1:0][WIDTH-1:0] value_i,
    output sum_t [COUNT-1:0][      1:0] prefix_o
);

  localparam int unsigned Levels = (COUNT < 2) ? 1 : $clog2(COUNT);

  `BDT_ASSERT_INIT(PrefixHasSlots, COUNT >= 1)
  `BDT_ASSERT_INIT(PrefixFitsSum, WIDTH < SumWidth)

  // ==========================================================================
  // Sklansky network
  // ==========================================================================

  // After level l every slot holds, as a pair, the sum from the start of its
  // aligned block of 2**(l + 1) slots. The first level only pairs two
  // values, and every later level is one 4:2 compression, so no carry
  // propagates before the compare that reads the pair.
  sum_pair_t [Levels:0][COUNT-1:0] level;

  for (genvar i = 0; i < COUNT; i++) begin : g_input
    assign level[0][i] = {sum_t'(0), SIGNED ? sum_t'($signed(value_i[i])) : sum_t'(value_i[i])};
  end

  for (genvar i = 0; i < COUNT; i++) begin : g_first
    if ((i & 1) == 1) begin : g_pair
      assign level[1][i] = {level[0][i-1][0], level[0][i][0]};
    end else begin : g_pass
      assign level[1][i] = level[0][i];
    end
  end

  for (genvar l = 1; l < Levels; l++) begin : g_level
    for (genvar i = 0; i < COUNT; i++) begin : g_slot
      if (((i >> l) & 1) == 1) begin : g_add
        assign level[l+1][i] = compress(level[l][i][0], level[l][i][1],
                                        level[l][((i>>l)<<l)-1][0], level[l][((i>>l)<<l)-1][1]);
      end else begin : g_pass
        assign level[l+1][i] = level[l][i];
      end
    end
  end

  assign prefix_o = level[Levels];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  sum_t [COUNT-1:0] running;

  always_comb begin
    sum_t sum;
    sum = '0;
    for (int unsigned i = 0; i < COUNT; i++) begin
      sum        = sum + level[0][i][0];
      running[i] = sum;
    end
  end

  for (genvar i = 0; i < COUNT; i++) begin : g_check
    `BDT_ASSERT(PrefixMatchesRunningSum, prefix_o[i][0] + prefix_o[i][1] == running[i])
  end
`endif

endmodule
