// ============================================================================
// bdt_formal_shadow.sv : open requests and their waiting time
// ============================================================================

module bdt_formal_shadow
  import bdt_pkg::*;
#(
  parameter int unsigned NUM_MODULES = FormalModules,
  parameter int unsigned WAIT_WIDTH  = 7
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  request_t [NUM_MODULES-1:0]             req_i,
  input  logic     [NUM_MODULES-1:0]             grant_i,
  input  logic     [NUM_MODULES-1:0]             grant_on_i,
  input  logic     [NUM_MODULES-1:0]             in_flight_i,
  output logic     [NUM_MODULES-1:0]             new_o,
  output logic     [NUM_MODULES-1:0]             open_o,
  output logic     [NUM_MODULES-1:0]             open_on_o,
  output logic     [NUM_MODULES-1:0]             dropped_o,
  output logic     [NUM_MODULES-1:0][WAIT_WIDTH-1:0] wait_o
);

  localparam logic [WAIT_WIDTH-1:0] WaitMax = '1;

  request_t [NUM_MODULES-1:0]                 req_q;
  logic     [NUM_MODULES-1:0]                 grant_q;
  logic     [NUM_MODULES-1:0]                 open_d;
  logic     [NUM_MODULES-1:0]                 open_q;
  logic     [NUM_MODULES-1:0]                 open_on_d;
  logic     [NUM_MODULES-1:0]                 open_on_q;
  logic     [NUM_MODULES-1:0][WAIT_WIDTH-1:0] wait_d;
  logic     [NUM_MODULES-1:0][WAIT_WIDTH-1:0] wait_q;

  // ==========================================================================
  // New requests
  // ==========================================================================

  // A register entry is new when it appears, changes direction, or follows a
  // grant: the request register is formed from the next state, so an entry
  // seen after a grant cannot be the request that was granted.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      new_o[m] = req_i[m].valid
              && (!req_q[m].valid || req_q[m].dir != req_i[m].dir || grant_q[m]);
    end
  end

  // ==========================================================================
  // Open requests
  // ==========================================================================

  // A request closes on its grant, or once it has left the register while
  // not in flight (a withdrawn OFF). A hint can wake a module through the
  // bypass and through its request in the same cycle: the ON request then
  // appears in the cycle of the bypass grant and is closed by that grant.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      dropped_o[m] = open_q[m] && !req_i[m].valid && !in_flight_i[m] && !grant_i[m];
      open_d[m]    = open_q[m];
      open_on_d[m] = open_on_q[m];
      wait_d[m]    = (wait_q[m] == WaitMax) ? wait_q[m] : wait_q[m] + 1'b1;
      if (new_o[m] && grant_i[m] && grant_on_i[m] && req_i[m].dir == DirOn) begin
        open_d[m] = 1'b0;
        wait_d[m] = '0;
      end else if (new_o[m]) begin
        open_d[m]    = 1'b1;
        open_on_d[m] = req_i[m].dir == DirOn;
        wait_d[m]    = WAIT_WIDTH'(1);
      end else if (grant_i[m] || dropped_o[m]) begin
        open_d[m] = 1'b0;
        wait_d[m] = '0;
      end else if (!open_q[m]) begin
        wait_d[m] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q     <= '0;
      grant_q   <= '0;
      open_q    <= '0;
      open_on_q <= '0;
      wait_q    <= '0;
    end else begin
      req_q     <= req_i;
      grant_q   <= grant_i;
      open_q    <= open_d;
      open_on_q <= open_on_d;
      wait_q    <= wait_d;
    end
  end

  assign open_o    = open_q;
  assign open_on_o = open_on_q;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      wait_o[m] = new_o[m] ? '0 : wait_q[m];
    end
  end

endmodule
