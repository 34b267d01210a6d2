// ============================================================================
// bdt_formal_window.sv : domain steps checked against the normal budgets
// ============================================================================

module bdt_formal_window
  import bdt_pkg::*;
#(
  parameter int unsigned NUM_DOMAINS = FormalDomains
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  domain_cfg_t [NUM_DOMAINS-1:0] domain_cfg_i,
  input  sum_t        [NUM_DOMAINS-1:0] step_i,
  output sum_t        [NUM_DOMAINS-1:0] window_o,
  output sum_t        [NUM_DOMAINS-1:0][WindowLength-2:0] history_o,
  output logic        [NUM_DOMAINS-1:0] step_ok_o,
  output logic        [NUM_DOMAINS-1:0] window_ok_o
);

  // ==========================================================================
  // History of the last seven steps
  // ==========================================================================

  sum_t [NUM_DOMAINS-1:0][WindowLength-2:0] history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        history_q[d] <= {history_q[d][WindowLength-3:0], step_i[d]};
      end
    end
  end

  assign history_o = history_q;

  // ==========================================================================
  // Window sums and budget checks
  // ==========================================================================

  always_comb begin
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      window_o[d] = step_i[d];
      for (int unsigned i = 0; i < WindowLength - 1; i++) begin
        window_o[d] = window_o[d] + history_q[d][i];
      end
      step_ok_o[d]   = step_i[d] <= sum_t'(domain_cfg_i[d].normal.up)
                    && step_i[d] >= -sum_t'(domain_cfg_i[d].normal.down);
      window_ok_o[d] = window_o[d] <= sum_t'(domain_cfg_i[d].normal.window_up)
                    && window_o[d] >= -sum_t'(domain_cfg_i[d].normal.window_down);
    end
  end

endmodule
