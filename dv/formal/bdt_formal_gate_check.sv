// ============================================================================
// bdt_formal_gate_check.sv : gating state invariants of one module
// ============================================================================

`include "bdt_assert.svh"

module bdt_formal_gate_check
  import bdt_pkg::*;
#(
  parameter bit PROGRESSIVE = 1'b0
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  module_cfg_t              module_cfg_i,
  input  gate_state_e              state_i,
  input  logic        [5:0]        settle_left_i,
  input  logic                     latch_i,
  input  logic                     full_i,
  input  logic                     clk_en_i,
  input  logic                     available_i,
  input  logic                     settled_clock_i,
  input  logic [MaxSubEntries-1:0] sub_clk_en_i,
  input  request_t                 req_i
);

  localparam int unsigned RiseWidth = 7;

  // ==========================================================================
  // Cycles since the clock, or the last sub-clock, rose
  // ==========================================================================

  logic [RiseWidth-1:0] rise_age_q;
  logic [5:0]           settle_time;

  assign settle_time = (module_cfg_i.settle == '0) ? 6'd1 : module_cfg_i.settle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rise_age_q <= '0;
    end else begin
      rise_age_q <= !settled_clock_i ? '0
                  : (&rise_age_q)    ? rise_age_q
                  :                    rise_age_q + 1'b1;
    end
  end

  // ==========================================================================
  // Invariants of task available
  // ==========================================================================

  `BDT_ASSERT(a_gate_clock, clk_en_i == (state_i != GateOff))
  `BDT_ASSERT(a_gate_available, available_i == (state_i == GateOn))
  `BDT_ASSERT(a_gate_waking_settle,
              state_i != GateWaking || !full_i
              || (settle_left_i != '0
                  && 8'(settle_left_i) + 8'(rise_age_q) == 8'(settle_time)))
  `BDT_ASSERT(a_gate_settled,
              !(state_i inside {GateOn, GateParking}) || !full_i
              || rise_age_q >= RiseWidth'(settle_time))
  `BDT_ASSERT(a_gate_on_full, state_i != GateOn || full_i)
  `BDT_ASSERT(a_gate_settle_idle, state_i == GateWaking || settle_left_i == '0)

  if (PROGRESSIVE) begin : g_progressive
    `BDT_ASSERT(a_gate_thermometer,
                sub_clk_en_i inside {8'b0000_0000, 8'b0000_0001, 8'b0000_0011, 8'b0000_0111})
    `BDT_ASSERT(a_gate_full, full_i == settled_clock_i)
    `BDT_ASSERT(a_gate_off, (state_i == GateOff) == (sub_clk_en_i == '0))
    `BDT_ASSERT(a_gate_walk_waking,
                state_i != GateWaking || full_i || (settle_left_i == '0 && rise_age_q == '0))
    `BDT_ASSERT(a_gate_on_request,
                req_i.valid && req_i.dir == DirOn
                |-> (state_i == GateOff && latch_i) || (state_i == GateWaking && !full_i))
    `BDT_ASSERT(a_gate_off_request,
                req_i.valid && req_i.dir == DirOff |-> state_i == GateParking && !latch_i)
  end

endmodule
