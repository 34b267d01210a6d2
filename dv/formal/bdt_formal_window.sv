// ============================================================================
// bdt_formal_window.sv : domain steps checked against the charged budgets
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
  input  logic        [NUM_DOMAINS-1:0] charged_i,
  input  logic        [NUM_DOMAINS-1:0] fallback_i,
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
  // Suffix sums and budget checks
  // ==========================================================================

  // A cycle with a step in the domain is charged against the budget set
  // that S1 used for it, over every suffix of 1 to 8 steps that ends there.
  // A window that ends in a cycle without a step is a suffix of the last
  // charged cycle inside it, or sums to zero, so it is covered too.
  always_comb begin
    budget_set_t budget;
    sum_t        suffix;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      budget         = fallback_i[d] ? domain_cfg_i[d].fallback : domain_cfg_i[d].normal;
      suffix         = step_i[d];
      window_ok_o[d] = suffix <= sum_t'(budget.window_up)
                    && suffix >= -sum_t'(budget.window_down);
      for (int unsigned i = 0; i < WindowLength - 1; i++) begin
        suffix = suffix + history_q[d][i];
        if (suffix > sum_t'(budget.window_up) || suffix < -sum_t'(budget.window_down)) begin
          window_ok_o[d] = 1'b0;
        end
      end
      window_o[d]    = suffix;
      window_ok_o[d] = window_ok_o[d] || !charged_i[d];
      step_ok_o[d]   = !charged_i[d]
                    || (step_i[d] <= sum_t'(budget.up) && step_i[d] >= -sum_t'(budget.down));
    end
  end

endmodule
