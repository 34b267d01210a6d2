// ============================================================================
// bdt_gate_fsm_eq.sv : gating state machine held in reset at step 0
// ============================================================================

// Equivalence is only claimed from reset, because a mutant may change what
// a register holds in states that never read it. The first step of every
// proof is therefore a reset step; first_q is the one register that relies
// on an initial value, and it exists only in this proof harness. The state
// machine gates a whole module here, so the sequence inputs are tied high.
module bdt_gate_fsm_eq
  import bdt_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  module_cfg_t cfg_i,
  input  logic        demand_i,
  input  logic        hint_i,
  input  logic        idle_i,
  input  logic        grant_i,
  input  logic        grant_on_i,
  input  logic        in_flight_i,
  output request_t    req_o,
  output logic        module_off_o,
  output logic        clk_en_o,
  output logic        available_o
);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  bdt_gate_fsm u_fsm (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni && !first_q),
    .cfg_i       (cfg_i),
    .demand_i    (demand_i),
    .hint_i      (hint_i),
    .idle_i      (idle_i),
    .grant_i     (grant_i),
    .grant_on_i  (grant_on_i),
    .in_flight_i (in_flight_i),
    .full_i      (1'b1),
    .last_i      (1'b1),
    .completes_i (1'b1),
    .req_o       (req_o),
    .module_off_o(module_off_o),
    .clk_en_o    (clk_en_o),
    .available_o (available_o)
  );

endmodule
