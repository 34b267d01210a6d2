// ============================================================================
// bdt_formal_protocol_check.sv : request protocol of the latency class
// ============================================================================

`include "bdt_assert.svh"

module bdt_formal_protocol_check
  import bdt_pkg::*;
#(
  parameter int unsigned           NUM_MODULES = FormalModules,
  parameter logic [NUM_MODULES-1:0] PROGRESSIVE = '0,
  parameter int unsigned           STEPS       = 1
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              class_i,
  input  request_t [NUM_MODULES-1:0]        req_i,
  input  logic     [NUM_MODULES-1:0]        grant_i,
  input  logic     [NUM_MODULES-1:0]        grant_on_i,
  input  logic     [NUM_MODULES-1:0]        in_flight_i,
  input  logic     [NUM_MODULES-1:0]        module_off_i
);

  localparam int unsigned CountWidth = 2;

  // ==========================================================================
  // Requests counted per module
  // ==========================================================================

  // A module makes one request, or one per step of the progressive walk. A
  // request that appears while its module is in flight is the one of a
  // bypass wake and does not count.
  request_t [NUM_MODULES-1:0]                 req_q;
  logic     [NUM_MODULES-1:0]                 grant_q;
  logic     [NUM_MODULES-1:0][CountWidth-1:0] count_q;
  logic     [NUM_MODULES-1:0]                 off_q;
  logic     [NUM_MODULES-1:0][CountWidth-1:0] quota;
  logic     [NUM_MODULES-1:0]                 counted;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      quota[m]   = PROGRESSIVE[m] ? CountWidth'(STEPS) : CountWidth'(1);
      counted[m] = req_i[m].valid && !req_q[m].valid && !in_flight_i[m];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q   <= '0;
      grant_q <= '0;
      count_q <= '0;
      off_q   <= '1;
    end else begin
      req_q   <= req_i;
      grant_q <= grant_i;
      for (int unsigned m = 0; m < NUM_MODULES; m++) begin
        if (counted[m] && count_q[m] != '1) count_q[m] <= count_q[m] + 1'b1;
        if (grant_i[m]) off_q[m] <= !grant_on_i[m];
      end
    end
  end

  // ==========================================================================
  // Rules (task latency_protocol)
  // ==========================================================================

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_module
    `BDT_ASSERT(a_protocol_kept,
                class_i && req_q[m].valid && !grant_q[m]
                |-> req_i[m].valid && req_i[m].dir == req_q[m].dir)
    `BDT_ASSERT(a_protocol_cleared, class_i && grant_q[m] |-> !req_i[m].valid)
    `BDT_ASSERT(a_protocol_quota, class_i && counted[m] |-> count_q[m] < quota[m])
    `BDT_ASSERT(a_protocol_direction,
                class_i && req_i[m].valid && !PROGRESSIVE[m]
                |-> (req_i[m].dir == DirOn) == off_q[m])
    `BDT_ASSERT(a_protocol_off_state,
                class_i |-> module_off_i[m] == off_q[m] || (PROGRESSIVE[m] && count_q[m] != '0))
  end

endmodule
