// ============================================================================
// bdt_formal_engine.sv : admission steps against budgets on free requests
// ============================================================================

module bdt_formal_engine
  import bdt_pkg::*;
#(
  parameter int unsigned LEMMA  = 0,
  parameter int unsigned DOMAIN = FormalDomains
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  domain_cfg_t [FormalDomains-1:0]     domain_cfg_i,
  input  age_t                                aging_threshold_i,
  input  request_t    [FormalModules-1:0]     req_i,
  input  logic        [FormalModules-1:0]     module_off_i,
  input  logic        [FormalModules-1:0]     hint_i,
  input  logic        [FormalDomains-1:0]     freeze_i,
  input  logic        [FormalDomains-1:0]     fallback_i
);

  localparam int unsigned NumModules = FormalModules;
  localparam int unsigned NumDomains = FormalDomains;

  // ==========================================================================
  // Free configuration
  // ==========================================================================

  // The availability interface is replaced by free requests and OFF states,
  // a superset of what it can drive, so the steps proved here bound the
  // steps of the full harness.
  logic first_q = 1'b1;
  logic rst_n;

  always @(posedge clk_i) first_q <= 1'b0;

  assign rst_n = !first_q && rst_ni;

  domain_cfg_t [NumDomains-1:0] domain_cfg;
  age_t                         aging_threshold;

  always @(posedge clk_i) begin
    domain_cfg      <= domain_cfg_i;
    aging_threshold <= aging_threshold_i;
  end

  always @(posedge clk_i) begin
    if (!first_q) begin
      assume (domain_cfg_i == domain_cfg);
      assume (aging_threshold_i == aging_threshold);
    end
  end

  logic cfg_valid;
  logic weights_ok;
  logic modules_ok;
  logic orders_ok;

  bdt_formal_cfg_check u_cfg_check (
    .domain_cfg_i (domain_cfg),
    .weights_ok_o (weights_ok),
    .modules_ok_o (modules_ok),
    .orders_ok_o  (orders_ok),
    .valid_o      (cfg_valid)
  );

  always @(posedge clk_i) assume (cfg_valid);

  // ==========================================================================
  // Admission engine
  // ==========================================================================

  logic [NumModules-1:0] grant;
  logic [NumModules-1:0] grant_on;
  logic [NumModules-1:0] in_flight;
  logic                  s2_busy;
  sum_t [NumDomains-1:0] step;

  bdt_admission #(
    .NUM_MODULES (NumModules),
    .NUM_DOMAINS (NumDomains),
    .NUM_ENTRIES (FormalEntries),
    .FLOORPLAN   (FormalFloorplan)
  ) u_admission (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .domain_cfg_i      (domain_cfg),
    .active_cfg_i      (domain_cfg),
    .pair_changed_i    ('0),
    .aging_threshold_i (aging_threshold),
    .req_i             (req_i),
    .module_off_i      (module_off_i),
    .bypass_hint_i     (hint_i),
    .freeze_i          (freeze_i),
    .fallback_i        (fallback_i),
    .hold_i            (1'b0),
    .grant_o           (grant),
    .grant_on_o        (grant_on),
    .in_flight_o       (in_flight),
    .s2_busy_o         (s2_busy),
    .step_o            (step),
    .denied_o          ()
  );

  // ==========================================================================
  // Budgets of the engine's own steps
  // ==========================================================================

  sum_t [NumDomains-1:0]                   window;
  sum_t [NumDomains-1:0][WindowLength-2:0] history;
  logic [NumDomains-1:0]                   step_ok;
  logic [NumDomains-1:0]                   window_ok;
  logic [NumDomains-1:0]                   charged;
  logic [NumDomains-1:0]                   fallback_q;
  logic [NumDomains-1:0]                   fallback_s1_q;

  // A step of S2 in cycle t was accepted by S1 in t - 1, under the
  // fallback input of t - 2. A domain is charged when S2 grants any module
  // with an enabled entry in it.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fallback_q    <= '0;
      fallback_s1_q <= '0;
    end else begin
      fallback_q    <= fallback_i;
      fallback_s1_q <= fallback_q;
    end
  end

  always_comb begin
    charged = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned e = 0; e < FormalEntries; e++) begin
        if (FormalFloorplan[d][e].valid && domain_cfg[d].entry[e].enable
            && grant[int'(FormalFloorplan[d][e].module_id)]) begin
          charged[d] = 1'b1;
        end
      end
    end
  end

  bdt_formal_window u_window (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .domain_cfg_i (domain_cfg),
    .step_i       (step),
    .charged_i    (charged),
    .fallback_i   (fallback_s1_q),
    .window_o     (window),
    .history_o    (history),
    .step_ok_o    (step_ok),
    .window_ok_o  (window_ok)
  );

  // ==========================================================================
  // Lemma groups
  // ==========================================================================

  // The budget proof is split in groups, each proved by its own tasks and
  // assumed by the others. DOMAIN selects one domain to assert; its default
  // asserts every domain.
  //   queue    the scan lemmas of one queue with free inputs and registers
  //            (bdt_formal_queue): what a queue accepts fits the room of the
  //            set in use while its order copy is a permutation, its heads
  //            are positions, its rotated copy reads the order copy from
  //            each head and at most one entry is urgent
  //   LEMMA 3  side conditions of the queue lemmas: at most one urgent entry
  //            per domain while it scans, and every order copy is a
  //            permutation
  //   LEMMA 0  budgets: every suffix of the step history stays within the
  //            budgets (assumes the step tree, LEMMA 3 and the scan lemma)
  localparam int unsigned LemmaBudget = 0;
  localparam int unsigned LemmaOrder  = 3;

  localparam int unsigned NumEntries = FormalEntries;
  localparam int unsigned Older      = WindowLength - 2;

  // High from the second cycle after a reset, when the scan-order copies
  // hold the active configuration
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) settled_q <= 1'b0;
    else        settled_q <= 1'b1;
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain

    // ------------------------------------------------------------------------
    // Engine views
    // ------------------------------------------------------------------------

    budget_set_t                      budget;
    sum_t                             max_suffix;
    sum_t                             min_suffix;
    logic        [NumEntries-1:0]     accept_d;
    logic        [NumEntries-1:0]     accept_scan;
    logic        [NumEntries-1:0]     bypass;
    dir_e        [NumEntries-1:0]     accept_dir_d;
    logic        [NumEntries-1:0]     shared_q;
    logic        [NumEntries-1:0]     pending;
    logic        [NumEntries-1:0]     granted;
    dir_e        [NumEntries-1:0]     accept_dir_q;
    logic        [NumEntries-1:0]     urgent_entry;
    logic                             urgent;
    logic                             scan_enable;
    entry_id_t   [NumEntries-1:0]     order_q;
    entry_id_t   [1:0]                head_q;
    entry_id_t   [1:0][NumEntries-1:0] slot_entry_q;
    sum_t        [1:0]                step_pair;
    sum_t        [NumEntries-1:0]     weight;
    sum_t        [Older-1:0]          engine_history;
    sum_t        [Older-1:0]          engine_max;
    sum_t        [Older-1:0]          engine_min;
    logic        [NumEntries-1:0]     fit_q;
    logic        [NumEntries-1:0]     shared_i;
    logic        [NumEntries-1:0]     candidate_q;
    logic        [NumEntries-1:0]     candidate_i;
    logic                             frozen_q;

    assign budget         = u_admission.gen_domain[d].u_queue.u_scan.budget;
    assign max_suffix     = u_admission.gen_domain[d].u_queue.max_suffix_i;
    assign min_suffix     = u_admission.gen_domain[d].u_queue.min_suffix_i;
    assign accept_d       = u_admission.gen_domain[d].u_queue.accept_d;
    assign accept_scan    = u_admission.gen_domain[d].u_queue.u_scan.accept_scan;
    assign bypass         = u_admission.gen_domain[d].u_queue.bypass_i;
    assign accept_dir_d   = u_admission.gen_domain[d].u_queue.accept_dir_d;
    assign shared_q       = u_admission.gen_domain[d].u_queue.shared_q;
    assign pending        = u_admission.gen_domain[d].u_queue.u_scan.pending;
    assign granted        = u_admission.gen_domain[d].u_queue.granted_i;
    assign accept_dir_q   = u_admission.gen_domain[d].u_queue.accept_dir_q;
    assign urgent_entry   = u_admission.gen_domain[d].u_queue.u_scan.urgent_entry;
    assign urgent         = u_admission.gen_domain[d].u_queue.u_scan.urgent;
    assign scan_enable    = u_admission.gen_domain[d].u_queue.u_scan.scan_enable;
    assign order_q        = u_admission.gen_domain[d].u_queue.order_q;
    assign head_q         = u_admission.gen_domain[d].u_queue.head_q;
    assign slot_entry_q   = u_admission.gen_domain[d].u_queue.slot_entry_q;
    assign step_pair      = u_admission.gen_domain[d].u_queue.step_pair;
    assign engine_history = u_admission.gen_domain[d].u_window.history_q;
    assign engine_max     = u_admission.gen_domain[d].u_window.max_q;
    assign engine_min     = u_admission.gen_domain[d].u_window.min_q;
    assign fit_q          = u_admission.u_bypass.fit_in_force_q[d];
    assign shared_i       = u_admission.gen_domain[d].u_queue.shared_i;
    assign candidate_q    = u_admission.gen_domain[d].u_queue.candidate_q;
    assign candidate_i    = u_admission.gen_domain[d].u_queue.candidate_i;
    assign frozen_q       = u_admission.frozen_q[d];

    for (genvar e = 0; e < NumEntries; e++) begin : g_entry
      assign weight[e]     = sum_t'(domain_cfg[d].entry[e].weight);
    end

    // ------------------------------------------------------------------------
    // Plain sums
    // ------------------------------------------------------------------------

    // The exact step, and the bounds of what the domain accepts this cycle
    // (shared entries may or may not be granted)
    sum_t                  step_plain;
    sum_t                  upper_accepted;
    sum_t                  lower_accepted;

    always_comb begin
      sum_t upper_part;
      sum_t lower_part;
      step_plain     = '0;
      upper_accepted = '0;
      lower_accepted = '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        step_plain = step_plain + (!granted[e]                ? '0
                                 : accept_dir_q[e] == DirOn ? weight[e]
                                 :                            -weight[e]);
        upper_part = !accept_d[e]                ? '0
                   : accept_dir_d[e] == DirOn    ? weight[e]
                   : shared_q[e]                 ? '0
                   :                               -weight[e];
        lower_part = !accept_d[e]                ? '0
                   : accept_dir_d[e] == DirOff   ? -weight[e]
                   : shared_q[e]                 ? '0
                   :                               weight[e];
        upper_accepted = upper_accepted + upper_part;
        lower_accepted = lower_accepted + lower_part;
      end
    end

    // ------------------------------------------------------------------------
    // History extrema and suffix sums
    // ------------------------------------------------------------------------

    // history[d][0] is the step of the previous cycle. Prefix k of the older
    // history is the sum of its newest k steps.
    sum_t [Older:0]          older_prefix;
    sum_t [Older-1:0]        older_max;
    sum_t [Older-1:0]        older_min;
    sum_t [WindowLength:1]   suffix;
    sum_t [WindowLength-1:1] past_suffix;

    always_comb begin
      older_prefix[0] = '0;
      for (int unsigned k = 0; k < Older; k++) begin
        older_prefix[k+1] = older_prefix[k] + engine_history[k];
      end
      for (int unsigned k = 0; k < Older; k++) begin
        older_max[k] = '0;
        older_min[k] = '0;
        for (int unsigned j = 1; j <= k + 1; j++) begin
          if (older_prefix[j] > older_max[k]) older_max[k] = older_prefix[j];
          if (older_prefix[j] < older_min[k]) older_min[k] = older_prefix[j];
        end
      end
      suffix[1] = step[d];
      for (int unsigned j = 2; j <= WindowLength; j++) begin
        suffix[j] = suffix[j-1] + history[d][j-2];
      end
      past_suffix[1] = history[d][0];
      for (int unsigned j = 2; j < WindowLength; j++) begin
        past_suffix[j] = past_suffix[j-1] + history[d][j-1];
      end
    end

    // Every suffix of every cycle ends in a charged cycle or sums to zero,
    // so it lies within the looser of the two window budgets.
    sum_t loose_up;
    sum_t loose_down;

    assign loose_up   = (domain_cfg[d].normal.window_up > domain_cfg[d].fallback.window_up)
                      ? sum_t'(domain_cfg[d].normal.window_up)
                      : sum_t'(domain_cfg[d].fallback.window_up);
    assign loose_down = (domain_cfg[d].normal.window_down > domain_cfg[d].fallback.window_down)
                      ? sum_t'(domain_cfg[d].normal.window_down)
                      : sum_t'(domain_cfg[d].fallback.window_down);

    // ------------------------------------------------------------------------
    // Registered bounds and fit checks
    // ------------------------------------------------------------------------

    // The lower window term of fit_bound_q is missing from the design's fit
    // bit, so the fit check fails on the design as it stands. It is what P1
    // needs from a bypass after a fallback set with a larger window_down.
    sum_t                  upper_accepted_q;
    sum_t                  lower_accepted_q;
    logic [NumEntries-1:0] fit_bound_q;
    logic                  bypass_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        upper_accepted_q <= '0;
        lower_accepted_q <= '0;
        fit_bound_q      <= '0;
        bypass_q         <= 1'b0;
      end else begin
        upper_accepted_q <= upper_accepted;
        lower_accepted_q <= lower_accepted;
        bypass_q         <= bypass != '0;
        for (int unsigned e = 0; e < NumEntries; e++) begin
          fit_bound_q[e] <= weight[e] <= sum_t'(domain_cfg[d].normal.up)
                         && weight[e] <= sum_t'(domain_cfg[d].normal.window_up)
                         && weight[e] + step[d] + max_suffix
                            <= sum_t'(domain_cfg[d].normal.window_up)
                         && weight[e] + step[d] + min_suffix
                            >= -sum_t'(domain_cfg[d].normal.window_down);
        end
      end
    end

    // ------------------------------------------------------------------------
    // Lemma conditions
    // ------------------------------------------------------------------------

    // Ranges that rule out wrap-around in the engine's modular checks; the
    // budget group proves them.
    logic in_range;

    assign in_range = max_suffix >= sum_t'(0) && max_suffix <= sum_t'(1023)
                   && min_suffix <= sum_t'(0) && min_suffix >= -sum_t'(1023)
                   && step[d] <= sum_t'(255) && step[d] >= -sum_t'(255);

    // Side conditions of the queue lemmas
    logic urgent_one;
    logic order_ok;
    logic heads_ok;
    logic slot_entry_ok;

    always_comb begin
      int unsigned offset;
      urgent_one = (urgent_entry & (urgent_entry - 1'b1)) == '0;
      order_ok   = 1'b1;
      for (int unsigned p = 0; p < NumEntries; p++) begin
        if (order_q[p] >= entry_id_t'(NumEntries)) order_ok = 1'b0;
        for (int unsigned q = p + 1; q < NumEntries; q++) begin
          if (order_q[p] == order_q[q]) order_ok = 1'b0;
        end
      end
      heads_ok = head_q[0] < entry_id_t'(NumEntries) && head_q[1] < entry_id_t'(NumEntries);
      slot_entry_ok = 1'b1;
      for (int unsigned g = 0; g < 2; g++) begin
        for (int unsigned s = 0; s < NumEntries; s++) begin
          offset = (int'(head_q[g]) + s) % NumEntries;
          if (slot_entry_q[g][s] != order_q[offset]) slot_entry_ok = 1'b0;
        end
      end
    end

    logic step_tree_ok;
    logic fits;
    logic scan_ok;

    always_comb begin
      step_tree_ok = step_pair[0] + step_pair[1] == step_plain;
      fits = upper_accepted <= sum_t'(budget.up)
                 && upper_accepted <= sum_t'(budget.window_up)
                 && upper_accepted + step[d] + max_suffix <= sum_t'(budget.window_up)
                 && lower_accepted >= -sum_t'(budget.down)
                 && lower_accepted >= -sum_t'(budget.window_down)
                 && lower_accepted + step[d] + min_suffix >= -sum_t'(budget.window_down);
      scan_ok = !in_range || bypass != '0 || accept_scan == '0 || !urgent_one || !heads_ok
             || !slot_entry_ok || !order_ok || fits;
    end

    // ------------------------------------------------------------------------
    // Assertions and assumptions
    // ------------------------------------------------------------------------

    always @(posedge clk_i) begin
      if (rst_n) begin
        assume (step_tree_ok);

        // Heads stay positions and the rotated order copy matches the order
        // copy (budget_rotation, on any queue while its order copy is a
        // permutation)
        assume (heads_ok);
        assume (slot_entry_ok);

        // Side conditions of the queue lemmas
        if (LEMMA == LemmaOrder) begin
          assert (!scan_enable || urgent_one);
          assert (order_ok);
        end else begin
          assume (!scan_enable || urgent_one);
          assume (order_ok);
        end

        // Scan lemma of each queue (budget_scan_certain, _shared, _none and
        // _urgent)
        if (LEMMA == LemmaBudget) assume (scan_ok);

        // Budgets, with the history, the bypass and the grant bound
        if (LEMMA == LemmaBudget && (d == DOMAIN || DOMAIN == NumDomains)) begin
          assert (fallback_q[d] == u_admission.fallback_q[d]);
          assert (settled_q ? shared_q == shared_i && candidate_q == candidate_i : fit_q == '0);
          assert (step_ok[d]);
          assert (window_ok[d]);
          for (int unsigned j = 1; j <= WindowLength; j++) begin
            assert (suffix[j] <= loose_up && suffix[j] >= -loose_down);
          end
          for (int unsigned j = 1; j < WindowLength; j++) begin
            assert (past_suffix[j] <= loose_up && past_suffix[j] >= -loose_down);
          end
          for (int unsigned k = 0; k < Older; k++) begin
            assert (engine_history[k] == history[d][k]);
            assert (engine_max[k] == older_max[k]);
            assert (engine_min[k] == older_min[k]);
          end
          assert (frozen_q ? step[d] == '0
                           : (step[d] <= upper_accepted_q && step[d] >= lower_accepted_q));
          for (int unsigned e = 0; e < NumEntries; e++) assert (!fit_q[e] || fit_bound_q[e]);
          assert (bypass == '0
                  || (upper_accepted <= sum_t'(domain_cfg[d].normal.up)
                      && upper_accepted <= sum_t'(domain_cfg[d].normal.window_up)
                      && upper_accepted + step[d] + max_suffix
                         <= sum_t'(domain_cfg[d].normal.window_up)
                      && upper_accepted + step[d] + min_suffix
                         >= -sum_t'(domain_cfg[d].normal.window_down)
                      && lower_accepted >= '0
                      && lower_accepted <= upper_accepted));
          assert (!bypass_q || !charged[d] || step[d] == upper_accepted_q);
        end
      end
    end

  end

endmodule
