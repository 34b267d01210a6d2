// ============================================================================
// bdt_formal_queue_port.sv : port contract of one domain queue
// ============================================================================

module bdt_formal_queue_port
  import bdt_pkg::*;
#(
  parameter int unsigned SCAN = 0
) (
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
  // Queue
  // ==========================================================================

  // Every input is free and only ports are read, so the contract holds for
  // each queue of the engine whatever its scan does inside.
  logic        [NumEntries-1:0] accept;
  // No entry is progressive here, so the upper step is the exact step.
  sum_t        [           1:0] step_pair;
  sum_t        [           1:0] step_lower_pair;
  sum_t                         step;
  sum_t                         step_lower;
  logic                         urgent;
  logic                         requested;
  logic                         accepted;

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
    .step_upper_pair_o (step_pair),
    .step_lower_pair_o (step_lower_pair),
    .step_upper_o      (step),
    .step_lower_o      (step_lower),
    .urgent_o          (urgent),
    .requested_o       (requested),
    .accepted_o        (accepted),
    .denied_o          ()
  );

  // ==========================================================================
  // Reset
  // ==========================================================================

  // The queue starts from a reset; from then on every register it holds is
  // a function of its inputs, so no internal name is needed.
  logic first_q = 1'b1;

  always @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // ==========================================================================
  // Contract
  // ==========================================================================

  bdt_formal_queue_check #(
    .NUM_ENTRIES (NumEntries),
    .CHECK       ((SCAN == 0) ? 1 : 2)
  ) u_contract (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .candidate_i       (candidate_i),
    .req_i             (req_i),
    .in_flight_i       (in_flight_i),
    .shared_i          (shared_i),
    .urgent_i          (urgent_i),
    .frozen_i          (frozen_i),
    .hold_i            (hold_i),
    .max_suffix_i      (max_suffix_i),
    .min_suffix_i      (min_suffix_i),
    .granted_i         (granted_i),
    .bypass_i          (bypass_i),
    .accept_i          (accept),
    .step_upper_pair_i (step_pair),
    .step_lower_pair_i (step_lower_pair),
    .step_upper_i      (step),
    .step_lower_i      (step_lower),
    .queue_urgent_i    (urgent),
    .requested_i       (requested),
    .accepted_i        (accepted),
    .accept_next_i     (u_queue.accept_d),
    .order_copy_i      (u_queue.order_q),
    .shared_copy_i     (u_queue.shared_q),
    .candidate_copy_i  (u_queue.candidate_q),
    .accept_dir_copy_i (u_queue.accept_dir_q)
  );

  // Bypass and directions of the cycle before and the signed step, kept by
  // the checker
  logic [NumEntries-1:0] bypass_q;
  dir_e [NumEntries-1:0] dir_q;
  sum_t                  step_plain;

  assign bypass_q   = u_contract.bypass_q;
  assign dir_q      = u_contract.dir_q;
  assign step_plain = u_contract.step_upper_plain;

  // ==========================================================================
  // Scan lemma at the ports
  // ==========================================================================

  // SCAN = 1 assumes the scan lemma on the next accept vector inside the
  // queue, as the budget_scan tasks prove it, and asserts it on accept_o
  // against the inputs of the cycle before, as the engine harness states it.
  typedef logic [NumEntries-1:0] entry_mask_t;

  entry_id_t   [NumEntries-1:0]            order_copy;
  entry_id_t   [1:0]                       head;
  entry_id_t   [1:0][NumEntries-1:0]       slot_entry;
  entry_mask_t                             shared_copy;
  entry_mask_t                             accept_next;
  entry_mask_t                             accept_scan;
  entry_mask_t                             urgent_entry;
  dir_e        [NumEntries-1:0]            accept_dir_next;
  dir_e        [NumEntries-1:0]            accept_dir;
  budget_set_t                             scan_budget;

  assign order_copy      = u_queue.order_q;
  assign head            = u_queue.head_q;
  assign slot_entry      = u_queue.slot_entry_q;
  assign shared_copy     = u_queue.shared_q;
  assign accept_next     = u_queue.accept_d;
  assign accept_dir_next = u_queue.accept_dir_d;
  assign accept_dir      = u_queue.accept_dir_q;
  assign accept_scan     = u_queue.u_scan.accept_scan;
  assign urgent_entry    = u_queue.u_scan.urgent_entry;
  assign scan_budget     = u_queue.u_scan.budget;

  // Side conditions of the scan lemmas
  logic order_ok;
  logic heads_ok;
  logic slot_entry_ok;
  logic urgent_one;

  always_comb begin
    int unsigned offset;
    order_ok = 1'b1;
    for (int unsigned p = 0; p < NumEntries; p++) begin
      if (order_copy[p] >= entry_id_t'(NumEntries)) order_ok = 1'b0;
      for (int unsigned q = p + 1; q < NumEntries; q++) begin
        if (order_copy[p] == order_copy[q]) order_ok = 1'b0;
      end
    end
    heads_ok = head[0] < entry_id_t'(NumEntries) && head[1] < entry_id_t'(NumEntries);
    slot_entry_ok = 1'b1;
    for (int unsigned g = 0; g < 2; g++) begin
      for (int unsigned s = 0; s < NumEntries; s++) begin
        offset = (int'(head[g]) + s) % NumEntries;
        if (slot_entry[g][s] != order_copy[offset]) slot_entry_ok = 1'b0;
      end
    end
  end

  assign urgent_one = (urgent_entry & (urgent_entry - 1'b1)) == '0;

  // Scan lemma as bdt_formal_queue states it, on the next accept vector,
  // its directions and the class copy
  sum_t step_exact;
  sum_t scan_upper;
  sum_t scan_lower;
  logic scan_range;
  logic scan_fits;
  logic scan_lemma;

  always_comb begin
    sum_t weight;
    sum_t certain;
    sum_t shared_up;
    sum_t shared_down;
    sum_t upper_suffix;
    sum_t lower_suffix;
    step_exact  = '0;
    certain     = '0;
    shared_up   = '0;
    shared_down = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      weight      = sum_t'(cfg_i.entry[e].weight);
      step_exact  = step_exact + (!granted_i[e]            ? '0
                                 : accept_dir[e] == DirOn ? weight
                                 :                          -weight);
      certain     = certain + (!accept_next[e] || shared_copy[e] ? '0
                               : accept_dir_next[e] == DirOn     ? weight
                               :                                   -weight);
      shared_up   = shared_up + (accept_next[e] && shared_copy[e]
                                 && accept_dir_next[e] == DirOn ? weight : '0);
      shared_down = shared_down + (accept_next[e] && shared_copy[e]
                                   && accept_dir_next[e] == DirOff ? weight : '0);
    end
    scan_upper   = certain + shared_up;
    scan_lower   = certain - shared_down;
    upper_suffix = (step_exact + max_suffix_i > sum_t'(0)) ? step_exact + max_suffix_i : '0;
    lower_suffix = (step_exact + min_suffix_i < sum_t'(0)) ? step_exact + min_suffix_i : '0;
    scan_range   = max_suffix_i >= sum_t'(0) && max_suffix_i <= sum_t'(1023)
                && min_suffix_i <= sum_t'(0) && min_suffix_i >= -sum_t'(1023)
                && step_exact <= sum_t'(255) && step_exact >= -sum_t'(255);
    scan_fits    = scan_upper <= sum_t'(scan_budget.up)
                && scan_lower >= -sum_t'(scan_budget.down)
                && scan_upper + upper_suffix <= sum_t'(scan_budget.window_up)
                && scan_lower + lower_suffix >= -sum_t'(scan_budget.window_down);
    scan_lemma   = !scan_range || bypass_i != '0 || accept_scan == '0 || !urgent_one
                || scan_fits;
  end

  // Inputs and outputs of the cycle before, as the engine harness keeps them
  domain_cfg_t cfg_q;
  logic        fallback_q;
  entry_mask_t shared_q;
  sum_t        step_q;
  sum_t        max_suffix_q;
  sum_t        min_suffix_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= '0;
      fallback_q   <= 1'b0;
      shared_q     <= '0;
      step_q       <= '0;
      max_suffix_q <= '0;
      min_suffix_q <= '0;
    end else begin
      cfg_q        <= cfg_i;
      fallback_q   <= fallback_i;
      shared_q     <= shared_i;
      step_q       <= step;
      max_suffix_q <= max_suffix_i;
      min_suffix_q <= min_suffix_i;
    end
  end

  // Port item of the engine harness. It reads the configuration of the
  // cycle before, which the engine harness holds constant.
  budget_set_t port_budget;
  sum_t        port_upper;
  sum_t        port_lower;
  logic        port_range;
  logic        port_fits;
  logic        port_lemma;

  always_comb begin
    sum_t weight;
    sum_t upper_suffix;
    sum_t lower_suffix;
    port_budget = fallback_q ? cfg_q.fallback : cfg_q.normal;
    port_upper  = '0;
    port_lower  = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      weight     = sum_t'(cfg_q.entry[e].weight);
      port_upper = port_upper + (!accept[e]          ? '0
                                 : dir_q[e] == DirOn ? weight
                                 : shared_q[e]       ? '0
                                 :                     -weight);
      port_lower = port_lower + (!accept[e]           ? '0
                                 : dir_q[e] == DirOff ? -weight
                                 : shared_q[e]        ? '0
                                 :                      weight);
    end
    upper_suffix = (step_q + max_suffix_q > sum_t'(0)) ? step_q + max_suffix_q : '0;
    lower_suffix = (step_q + min_suffix_q < sum_t'(0)) ? step_q + min_suffix_q : '0;
    port_range   = max_suffix_q >= sum_t'(0) && max_suffix_q <= sum_t'(1023)
                && min_suffix_q <= sum_t'(0) && min_suffix_q >= -sum_t'(1023)
                && step_q <= sum_t'(255) && step_q >= -sum_t'(255);
    port_fits    = port_upper <= sum_t'(port_budget.up)
                && port_lower >= -sum_t'(port_budget.down)
                && port_upper + upper_suffix <= sum_t'(port_budget.window_up)
                && port_lower + lower_suffix >= -sum_t'(port_budget.window_down);
    port_lemma   = accept == '0 || bypass_q != '0 || !port_range || port_fits;
  end

  always_comb begin
    if (SCAN == 1) begin
      // Inputs as the engine drives them (budget_order)
      assume (urgent_one);
      assume (order_ok);

      // The scan lemma holds in every state that meets its side conditions
      // (budget_scan_*), and the heads and rotated copy meet them from a
      // reset (budget_rotation). The step item is proved by budget_ports.
      assume (heads_ok);
      assume (slot_entry_ok);
      assume (!(order_ok && heads_ok && slot_entry_ok) || scan_lemma);
      if (!first_q) assume (step == step_plain);

      if (!first_q) begin
        assert (dir_q == accept_dir);
        assert (port_lemma);
      end
    end
  end

endmodule
