// ============================================================================
// bdt_adm_prefix.sv : inclusive prefix sums in log depth
// ============================================================================

`include "bdt_assert.svh"

module bdt_adm_prefix #(
    parameter int unsigned COUNT = 12,
    parameter int unsigned WIDTH = 10
) (
    // Clock and reset serve the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        clk_i,
    input  logic                        rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [COUNT-1:0][WIDTH-1:0] value_i,
    output logic [COUNT-1:0][WIDTH-1:0] prefix_o
);

  localparam int unsigned Levels = (COUNT < 2) ? 1 : $clog2(COUNT);

  `BDT_ASSERT_INIT(PrefixHasSlots, COUNT >= 1)

  // ==========================================================================
  // Sklansky network
  // ==========================================================================

  // After level l every slot holds the sum from the start of its aligned
  // block of 2**(l + 1) slots. Sums wrap at WIDTH bits, so callers extend
  // signed and unsigned values alike to the width of the largest sum.
  logic [Levels:0][COUNT-1:0][WIDTH-1:0] level;

  assign level[0] = value_i;

  for (genvar l = 0; l < Levels; l++) begin : g_level
    for (genvar i = 0; i < COUNT; i++) begin : g_slot
      if (((i >> l) & 1) == 1) begin : g_add
        assign level[l+1][i] = level[l][i] + level[l][((i>>l)<<l)-1];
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
  logic [COUNT-1:0][WIDTH-1:0] running;

  always_comb begin
    logic [WIDTH-1:0] sum;
    sum = '0;
    for (int unsigned i = 0; i < COUNT; i++) begin
      sum        = sum + value_i[i];
      running[i] = sum;
    end
  end

  `BDT_ASSERT(PrefixMatchesRunningSum, prefix_o == running)
`endif

endmodule
