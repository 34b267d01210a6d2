// ============================================================================
// bdt_tick.sv : free-running prescaler tick
// ============================================================================

module bdt_tick #(
  parameter int unsigned WIDTH  = 12,
  parameter int unsigned COPIES = 1
) (
  input  logic              clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  output logic [COPIES-1:0] tick_o
);

  `include "bdt_assert.svh"

  `BDT_ASSERT_INIT(WidthFits, WIDTH >= 1)
  `BDT_ASSERT_INIT(CopiesFit, COPIES >= 1)

  // ==========================================================================
  // Prescaler
  // ==========================================================================

  logic [WIDTH-1:0] count_d, count_q;
  logic             tick_d;

  // One cycle in every 2^WIDTH
  assign count_d = count_q + 1'b1;
  assign tick_d  = (count_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // ==========================================================================
  // Tick copies
  // ==========================================================================

  // Every copy takes the same next state and drives its own group of
  // monitors. The keep attribute stops synthesis from merging the copies
  // back into one register of full fanout.
  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    logic tick_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tick_q <= 1'b0;
      end else begin
        tick_q <= tick_d;
      end
    end

    assign tick_o[c] = tick_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT(TickAfterWrap, tick_o[0] |-> count_q == '0)
  `BDT_ASSERT(CopiesAgree, tick_o == {COPIES{tick_o[0]}})
  `BDT_COVER(Ticked, tick_o[0])

endmodule
