// ============================================================================
// bdt_formal_urgent.sv : urgent scan of one queue, latency lemma
// ============================================================================

module bdt_formal_urgent
  import bdt_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  domain_cfg_t                     cfg_i,
  input  logic        [FormalEntries-1:0] candidate_i,
  input  request_t    [FormalEntries-1:0] req_i,
  input  logic        [FormalEntries-1:0] in_flight_i,
  input  logic        [FormalEntries-1:0] shared_i,
  input  logic        [FormalEntries-1:0] urgent_i,
  input  logic                            frozen_i,
  input  logic                            fallback_i,
  input  logic                            hold_i,
  input  sum_t                            max_suffix_i,
  input  sum_t                            min_suffix_i,
  input  logic        [FormalEntries-1:0] granted_i,
  input  logic        [FormalEntries-1:0] bypass_i
);

  localparam int unsigned NumEntries = FormalEntries;

  // ==========================================================================
  // Queue with every input and register free
  // ==========================================================================

  logic [NumEntries-1:0] accept;
  sum_t [           1:0] step_upper_pair;
  sum_t [           1:0] step_lower_pair;
  sum_t                  step_upper;
  sum_t                  step_lower;
  logic                  urgent;
  logic                  requested;
  logic                  accepted;

  bdt_adm_queue #(
    .NUM_ENTRIES (NumEntries)
  ) u_queue (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .candidate_i       (candidate_i),
    .req_i             (req_i),
    .in_flight_i       (in_flight_i),
    .shared_i          (shared_i),
    .urgent_i          (urgent_i),
    .frozen_i          (frozen_i),
    .fallback_i        (fallback_i),
    .hold_i            (hold_i),
    .max_suffix_i      (max_suffix_i),
    .min_suffix_i      (min_suffix_i),
    .granted_i         (granted_i),
    .bypass_i          (bypass_i),
    .accept_o          (accept),
    .step_upper_pair_o (step_upper_pair),
    .step_lower_pair_o (step_lower_pair),
    .step_upper_o      (step_upper),
    .step_lower_o      (step_lower),
    .urgent_o          (urgent),
    .requested_o       (requested),
    .accepted_o        (accepted),
    .denied_o          ()
  );

  // ==========================================================================
  // Lemma
  // ==========================================================================

  // Each weight fits every budget of both sets, at most one entry is urgent
  // and the bypass is idle in a domain with an urgent entry, as in the
  // engine. Then an urgent domain accepts at most its urgent entry, and a
  // pending urgent entry is accepted once the window history and the step
  // of S2 are zero.
  logic [NumEntries-1:0] accept_next;
  logic [NumEntries-1:0] urgent_entry;
  logic [NumEntries-1:0] pending;
  logic                  weights_fit;
  logic                  scan_enable;
  logic                  clear;

  assign accept_next  = u_queue.accept_d;
  assign urgent_entry = candidate_i & urgent_i;

  always_comb begin
    weights_fit = 1'b1;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      pending[e] = candidate_i[e] && req_i[e].valid && !in_flight_i[e];
      if (over_budget(cfg_i.entry[e].weight, cfg_i.normal)
          || over_budget(cfg_i.entry[e].weight, cfg_i.fallback)) begin
        weights_fit = 1'b0;
      end
    end
  end

  assign scan_enable = !frozen_i && !hold_i
                    && cfg_i.order[NumEntries-1:0] == u_queue.order_q
                    && shared_i == u_queue.shared_q
                    && candidate_i == u_queue.candidate_q;
  assign clear       = max_suffix_i == '0 && min_suffix_i == '0 && step_upper == '0
                    && step_lower == '0;

  always_comb begin
    if (rst_ni) begin
      assume (weights_fit);
      assume ((urgent_entry & (urgent_entry - 1'b1)) == '0);
      assume (!urgent || bypass_i == '0);
      assert (!urgent || (accept_next & ~(urgent_entry & pending)) == '0);
      assert (!(urgent && scan_enable && clear) || (accept_next & urgent_entry) == (urgent_entry & pending));
    end
  end

endmodule
