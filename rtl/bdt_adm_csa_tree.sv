// ============================================================================
// bdt_adm_csa_tree.sv : carry-save reduction of signed sums to a pair
// ============================================================================

`include "bdt_assert.svh"

module bdt_adm_csa_tree
  import bdt_pkg::*;
#(
    parameter int unsigned OPERANDS = MaxEntries,
    parameter int unsigned WIDTH    = WeightWidth + 1
) (
    // Clock and reset serve the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                           clk_i,
    input  logic                           rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [OPERANDS-1:0][WIDTH-1:0] operand_i,
    output sum_t [         1:0]            pair_o
);

  localparam int unsigned Slots = (OPERANDS < 2) ? 2 : OPERANDS;

  `BDT_ASSERT_INIT(TreeHasOperands, OPERANDS >= 1)
  `BDT_ASSERT_INIT(TreeFitsSum, WIDTH <= SumWidth)

  // ==========================================================================
  // Wallace reduction
  // ==========================================================================

  // Operands are signed and extended inside, so the reduction sees their
  // copied sign bits. Each pass replaces every group of three by a sum and
  // a shifted carry, so the pair is exact modulo 2**SumWidth.
  always_comb begin
    sum_t        [Slots-1:0] level;
    sum_t        [Slots-1:0] reduced;
    int unsigned             count;
    level = '0;
    for (int unsigned j = 0; j < OPERANDS; j++) level[j] = sum_t'($signed(operand_i[j]));
    count = OPERANDS;
    while (count > 2) begin
      reduced = '0;
      for (int unsigned g = 0; g < Slots / 3; g++) begin
        if (3 * g + 2 < count) begin
          {reduced[2*g+1], reduced[2*g]} = carry_save(level[3*g], level[3*g+1], level[3*g+2]);
        end
      end
      for (int unsigned r = 0; r < 2; r++) begin
        if (3 * (count / 3) + r < count) reduced[2*(count/3)+r] = level[3*(count/3)+r];
      end
      level = reduced;
      count = 2 * (count / 3) + count % 3;
    end
    pair_o = {level[1], level[0]};
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  sum_t plain;

  always_comb begin
    plain = '0;
    for (int unsigned j = 0; j < OPERANDS; j++) plain += sum_t'($signed(operand_i[j]));
  end

  `BDT_ASSERT(PairMatchesSum, pair_o[0] + pair_o[1] == plain)
`endif

endmodule
