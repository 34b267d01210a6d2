// ============================================================================
// bdt_tick.sv : free-running prescaler tick
// ============================================================================

module bdt_tick #(
  parameter int unsigned WIDTH = 12
) (
  input  logic clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  output logic tick_o
);

  `include "bdt_assert.svh"

  `BDT_ASSERT_INIT(WidthFits, WIDTH >= 1)

  logic [WIDTH-1:0] count_d, count_q;
  logic             tick_d, tick_q;

  // One cycle in every 2^WIDTH, registered for the fan-out to every monitor
  assign count_d = count_q + 1'b1;
  assign tick_d  = (count_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      tick_q  <= 1'b0;
    end else begin
      count_q <= count_d;
      tick_q  <= tick_d;
    end
  end

  assign tick_o = tick_q;

  `BDT_ASSERT(TickAfterWrap, tick_o |-> count_q == '0)
  `BDT_COVER(Ticked, tick_o)

endmodule
