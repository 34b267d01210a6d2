// ============================================================================
// bdt_formal_engine.sv : engine steps against budgets, queues at their ports
// ============================================================================

module bdt_formal_engine
  import bdt_pkg::*;
#(
  parameter int unsigned LEMMA  = 0,
  parameter int unsigned DOMAIN = 0,
  // Side of the room group a task asserts: 0 upper, 1 lower, 2 both
  parameter int unsigned SIDE   = 2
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
  localparam int unsigned NumEntries = FormalEntries;

  // Steps held by the engine's window unit (six) and by the harness (seven)
  localparam int unsigned Older = WindowLength - 2;
  localparam int unsigned Past  = WindowLength - 1;

  // Largest step magnitude: every entry at the largest weight
  localparam int unsigned StepMax = NumEntries * ((1 << WeightWidth) - 1);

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
    .NUM_ENTRIES (NumEntries),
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
    .step_upper_o      (step),
    .step_lower_o      (),
    .denied_o          ()
  );

  // ==========================================================================
  // Charged budgets of the engine's own steps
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
      for (int unsigned e = 0; e < NumEntries; e++) begin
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

  // LEMMA selects the group a task proves; every other group it uses is
  // assumed. DOMAIN selects the one domain whose queue contract is assumed
  // and whose lemmas are checked (the order group checks every domain).
  localparam int unsigned LemmaBudget = 0;
  localparam int unsigned LemmaWindow = 1;
  localparam int unsigned LemmaFit    = 2;
  localparam int unsigned LemmaOrder  = 3;
  localparam int unsigned LemmaGrant  = 4;
  localparam int unsigned LemmaRoom   = 5;
  localparam int unsigned LemmaCover  = 6;

  // ==========================================================================
  // Side conditions of the scan lemmas
  // ==========================================================================

  // At most one urgent entry per domain, and every order copy is a
  // permutation. The order copy is the queue's copy of the live order; the
  // urgent entries are read at the queue's inputs.
  for (genvar d = 0; d < NumDomains; d++) begin : g_order
    entry_id_t [NumEntries-1:0] order_q;
    logic      [NumEntries-1:0] urgent_entry;
    logic                       urgent_one;
    logic                       order_ok;

    assign order_q      = u_admission.gen_domain[d].u_queue.order_q;
    assign urgent_entry = u_admission.candidate[d] & u_admission.entry_urgent[d];
    assign urgent_one   = (urgent_entry & (urgent_entry - 1'b1)) == '0;

    always_comb begin
      order_ok = 1'b1;
      for (int unsigned p = 0; p < NumEntries; p++) begin
        if (order_q[p] >= entry_id_t'(NumEntries)) order_ok = 1'b0;
        for (int unsigned q = p + 1; q < NumEntries; q++) begin
          if (order_q[p] == order_q[q]) order_ok = 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n && LEMMA == LemmaOrder) begin
        assert (urgent_one);
        assert (order_ok);
      end
    end
  end

  // ==========================================================================
  // Checked domain
  // ==========================================================================

  if (DOMAIN < NumDomains) begin : g_check
    localparam int unsigned D = DOMAIN;

    // ------------------------------------------------------------------------
    // Queue ports and engine views
    // ------------------------------------------------------------------------

    // The queue's outputs are cut free in the budget tasks; the contract
    // below is all the engine gets of them.
    logic        [NumEntries-1:0] accept;
    sum_t                         queue_step;
    sum_t                         queue_step_lower;
    sum_t        [1:0]            step_pair;
    sum_t        [1:0]            step_lower_pair;
    logic                         requested;
    logic                         accepted;
    logic        [NumEntries-1:0] candidate;
    logic        [NumEntries-1:0] shared;
    logic        [NumEntries-1:0] granted;
    logic        [NumEntries-1:0] entry_in_flight;
    logic        [NumEntries-1:0] bypass;
    request_t    [NumEntries-1:0] req;
    logic                         frozen;
    logic                         s1_fallback;
    sum_t                         max_suffix;
    sum_t                         min_suffix;
    sum_t        [Older-1:0]      engine_max;
    sum_t        [Older-1:0]      engine_min;
    logic        [NumEntries-1:0] fit;
    sum_t        [NumEntries-1:0] weight;
    budget_set_t                  normal;

    assign accept           = u_admission.accept[D];
    assign queue_step       = u_admission.step_upper[D];
    assign queue_step_lower = u_admission.step_lower[D];
    assign step_pair        = u_admission.step_upper_pair[D];
    assign step_lower_pair  = u_admission.step_lower_pair[D];
    assign requested        = u_admission.domain_requested[D];
    assign accepted         = u_admission.domain_accepted[D];
    assign candidate        = u_admission.candidate[D];
    assign shared           = u_admission.entry_shared[D];
    assign granted          = u_admission.entry_granted[D];
    assign entry_in_flight  = u_admission.entry_in_flight[D];
    assign bypass           = u_admission.bypass[D];
    assign req              = u_admission.entry_req[D];
    assign frozen           = u_admission.frozen_q[D];
    assign s1_fallback      = u_admission.fallback_q[D];
    assign max_suffix       = u_admission.max_suffix[D];
    assign min_suffix       = u_admission.min_suffix[D];
    assign engine_max       = u_admission.gen_domain[D].u_window.max_q;
    assign engine_min       = u_admission.gen_domain[D].u_window.min_q;
    assign fit              = u_admission.u_bypass.fit_in_force_q[D];
    assign normal           = domain_cfg[D].normal;

    for (genvar e = 0; e < NumEntries; e++) begin : g_weight
      assign weight[e] = sum_t'(domain_cfg[D].entry[e].weight);
    end

    // ------------------------------------------------------------------------
    // Queue inputs of the cycle before
    // ------------------------------------------------------------------------

    logic [NumEntries-1:0] pending;
    logic [NumEntries-1:0] requesting;

    always_comb begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        requesting[e] = candidate[e] && req[e].valid;
        pending[e]    = requesting[e] && !entry_in_flight[e];
      end
    end

    logic [NumEntries-1:0] allowed_q;
    logic [NumEntries-1:0] bypass_q;
    dir_e [NumEntries-1:0] dir_q;
    logic [NumEntries-1:0] shared_q;
    logic                  s1_fallback_q;
    sum_t                  step_q;
    sum_t                  max_suffix_q;
    sum_t                  min_suffix_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        allowed_q     <= '0;
        bypass_q      <= '0;
        dir_q         <= {NumEntries{DirOff}};
        shared_q      <= '0;
        s1_fallback_q <= 1'b0;
        step_q        <= '0;
        max_suffix_q  <= '0;
        min_suffix_q  <= '0;
      end else begin
        allowed_q     <= pending | bypass;
        bypass_q      <= bypass;
        for (int unsigned e = 0; e < NumEntries; e++) begin
          dir_q[e] <= bypass[e] ? DirOn : req[e].dir;
        end
        shared_q      <= shared;
        s1_fallback_q <= s1_fallback;
        step_q        <= queue_step;
        max_suffix_q  <= max_suffix;
        min_suffix_q  <= min_suffix;
      end
    end

    // ------------------------------------------------------------------------
    // Plain sums
    // ------------------------------------------------------------------------

    // Step of the granted entries, and the bounds of what the queue accepted
    // in the cycle before (a shared entry may or may not be granted)
    sum_t step_plain;
    sum_t upper_accepted;
    sum_t lower_accepted;

    always_comb begin
      step_plain     = '0;
      upper_accepted = '0;
      lower_accepted = '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        step_plain     = step_plain + (!granted[e]          ? '0
                                      : dir_q[e] == DirOn ? weight[e]
                                      :                     -weight[e]);
        upper_accepted = upper_accepted + (!accept[e]          ? '0
                                          : dir_q[e] == DirOn ? weight[e]
                                          : shared_q[e]       ? '0
                                          :                     -weight[e]);
        lower_accepted = lower_accepted + (!accept[e]           ? '0
                                          : dir_q[e] == DirOff ? -weight[e]
                                          : shared_q[e]        ? '0
                                          :                      weight[e]);
      end
    end

    // Sums of the newest 1 to 7 steps, kept in registers beside the history.
    // Each is the new step plus the sum one shorter of the cycle before, so
    // the solver reasons over them as values rather than as adder chains.
    sum_t [Past:1] recent_sum_q;
    sum_t [Past:0] recent_sum;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        recent_sum_q <= '0;
      end else begin
        for (int unsigned j = 1; j <= Past; j++) begin
          recent_sum_q[j] <= queue_step + recent_sum[j-1];
        end
      end
    end

    assign recent_sum = {recent_sum_q, sum_t'(0)};

    // The same sums straight from the history, nested from the oldest step
    // inward, and the window sums of the charged checks as bdt_formal_window
    // forms them
    sum_t [Past:0][Past:0]       tail_sum;
    sum_t [WindowLength:1]       window_sum;

    always_comb begin
      for (int unsigned i = 0; i <= Past; i++) begin
        for (int unsigned j = 0; j <= Past; j++) tail_sum[i][j] = '0;
      end
      for (int i = Past - 1; i >= 0; i--) begin
        for (int unsigned j = 1; j <= Past - i; j++) begin
          tail_sum[i][j] = history[D][i] + tail_sum[i+1][j-1];
        end
      end
      window_sum[1] = queue_step;
      for (int unsigned j = 2; j <= WindowLength; j++) begin
        window_sum[j] = window_sum[j-1] + history[D][j-2];
      end
    end

    // Every suffix ends in a charged cycle or sums to zero, so it lies within
    // the looser of the two window budgets.
    sum_t loose_up;
    sum_t loose_down;

    assign loose_up   = (domain_cfg[D].normal.window_up > domain_cfg[D].fallback.window_up)
                      ? sum_t'(domain_cfg[D].normal.window_up)
                      : sum_t'(domain_cfg[D].fallback.window_up);
    assign loose_down = (domain_cfg[D].normal.window_down > domain_cfg[D].fallback.window_down)
                      ? sum_t'(domain_cfg[D].normal.window_down)
                      : sum_t'(domain_cfg[D].fallback.window_down);

    // ------------------------------------------------------------------------
    // Queue contract
    // ------------------------------------------------------------------------

    // Scan lemma at the ports: what the queue accepted in the cycle before
    // fits the rooms of that cycle, unless it bypassed or the ranges fail.
    budget_set_t budget_q;
    sum_t        upper_suffix_q;
    sum_t        lower_suffix_q;
    logic        range_q;
    logic        scan_fits;

    always_comb begin
      budget_q       = s1_fallback_q ? domain_cfg[D].fallback : domain_cfg[D].normal;
      upper_suffix_q = (step_q + max_suffix_q > sum_t'(0)) ? step_q + max_suffix_q : '0;
      lower_suffix_q = (step_q + min_suffix_q < sum_t'(0)) ? step_q + min_suffix_q : '0;
      range_q        = max_suffix_q >= sum_t'(0) && max_suffix_q <= sum_t'(1023)
                    && min_suffix_q <= sum_t'(0) && min_suffix_q >= -sum_t'(1023)
                    && step_q <= sum_t'(255) && step_q >= -sum_t'(255);
      scan_fits      = upper_accepted <= sum_t'(budget_q.up)
                    && lower_accepted >= -sum_t'(budget_q.down)
                    && upper_accepted + upper_suffix_q <= sum_t'(budget_q.window_up)
                    && lower_accepted + lower_suffix_q >= -sum_t'(budget_q.window_down);
    end

    logic contract_accept;
    logic contract_scan;
    logic contract_flags;
    logic contract_step;
    logic contract_range;
    logic contract_exact;

    assign contract_accept = (accept & ~allowed_q) == '0 && (bypass_q & ~accept) == '0;
    assign contract_scan   = accept == '0 || bypass_q != '0 || !range_q || scan_fits;
    assign contract_flags  = requested == (requesting != '0) && accepted == (accept != '0)
                          && step_pair[0] + step_pair[1] == queue_step
                          && step_lower_pair[0] + step_lower_pair[1] == queue_step_lower;
    assign contract_step   = queue_step == step_plain && queue_step_lower == step_plain;
    assign contract_range  = queue_step <= sum_t'(StepMax) && queue_step >= -sum_t'(StepMax)
                          && queue_step_lower <= sum_t'(StepMax)
                          && queue_step_lower >= -sum_t'(StepMax);
    // No entry of this harness is progressive, so the lower step equals the
    // upper one (budget_ports, step item).
    assign contract_exact  = queue_step_lower == queue_step;

    // ------------------------------------------------------------------------
    // Lemmas
    // ------------------------------------------------------------------------

    // Window group: the recent sums match the history and the window sums,
    // lie in range, and bound the extrema, which equal one of them (so each
    // extremum is the maximum or minimum over the newest 0 to k + 1 steps);
    // the harness fallback register matches the engine's.
    logic [Past:1]             sum_match;
    logic [Past:1]             sum_range;
    logic [WindowLength:2]     window_match;
    logic [Older-1:0]          extrema_range;
    logic [Older-1:0][Older:0] max_cover;
    logic [Older-1:0][Older:0] min_cover;
    logic [Older-1:0]          max_attained;
    logic [Older-1:0]          min_attained;
    logic                      fallback_match;

    always_comb begin
      for (int unsigned j = 1; j <= Past; j++) begin
        sum_match[j] = recent_sum_q[j] == tail_sum[0][j];
        sum_range[j] = recent_sum_q[j] <= sum_t'(j * StepMax)
                    && recent_sum_q[j] >= -sum_t'(j * StepMax);
      end
      for (int unsigned j = 2; j <= WindowLength; j++) begin
        window_match[j] = window_sum[j] == queue_step + recent_sum[j-1];
      end
      for (int unsigned k = 0; k < Older; k++) begin
        extrema_range[k] = engine_max[k] >= sum_t'(0)
                        && engine_max[k] <= sum_t'((k + 1) * StepMax)
                        && engine_min[k] <= sum_t'(0)
                        && engine_min[k] >= -sum_t'((k + 1) * StepMax);
        max_attained[k]  = engine_max[k] == '0;
        min_attained[k]  = engine_min[k] == '0;
        for (int unsigned j = 0; j <= Older; j++) begin
          max_cover[k][j] = j > k + 1 || engine_max[k] >= recent_sum[j];
          min_cover[k][j] = j > k + 1 || engine_min[k] <= recent_sum[j];
          if (j >= 1 && j <= k + 1) begin
            max_attained[k] |= engine_max[k] == recent_sum_q[j];
            min_attained[k] |= engine_min[k] == recent_sum_q[j];
          end
        end
      end
    end

    assign fallback_match = fallback_q[D] == s1_fallback;

    // Fit group: a set fit bit bounds every window the bypassed step joins
    // against the normal set, with the step of the bypass cycle still ahead.
    logic [NumEntries-1:0] fit_bound;

    always_comb begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        fit_bound[e] = weight[e] <= sum_t'(normal.up) && weight[e] <= sum_t'(normal.window_up);
        for (int unsigned j = 1; j <= Past; j++) begin
          if (weight[e] + recent_sum_q[j] > sum_t'(normal.window_up)
              || weight[e] + recent_sum_q[j] < -sum_t'(normal.window_down)) begin
            fit_bound[e] = 1'b0;
          end
        end
      end
    end

    // Peak and floor of the suffixes that end with the step of the cycle
    // before. The fit bits of that cycle compared exactly these with the
    // normal window budgets, so the fit proof goes through them rather than
    // through each ghost sum.
    sum_t peak_q;
    sum_t floor_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        peak_q  <= '0;
        floor_q <= '0;
      end else begin
        peak_q  <= queue_step + max_suffix;
        floor_q <= queue_step + min_suffix;
      end
    end

    // Room group: a set fit bit bounds the weight plus the peak and floor
    logic [NumEntries-1:0] room_upper;
    logic [NumEntries-1:0] room_lower;

    always_comb begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        room_upper[e] = weight[e] <= sum_t'(normal.up) && weight[e] <= sum_t'(normal.window_up)
                     && weight[e] + peak_q <= sum_t'(normal.window_up);
        room_lower[e] = weight[e] + floor_q >= -sum_t'(normal.window_down);
      end
    end

    // Cover group: the peak and floor lie in range and bound every ghost sum
    logic [Past:1] peak_cover;
    logic          peak_range;

    always_comb begin
      for (int unsigned j = 1; j <= Past; j++) begin
        peak_cover[j] = recent_sum_q[j] <= peak_q && recent_sum_q[j] >= floor_q;
      end
    end

    assign peak_range = peak_q >= -sum_t'(StepMax) && peak_q <= sum_t'(Past * StepMax)
                     && floor_q <= sum_t'(StepMax) && floor_q >= -sum_t'(Past * StepMax);

    // Grant group: the step lies between the bounds accepted in the cycle
    // before, and is zero without a grant in the domain.
    logic grant_bound;

    assign grant_bound = (charged[D] || queue_step == '0)
                      && (frozen ? queue_step == '0
                                 : queue_step <= upper_accepted && queue_step >= lower_accepted);

    // Budget group: P1, the suffix bounds the next cycle needs, and the
    // ranges of the scan lemma
    logic [Past:1] past_loose;
    logic          in_range;

    always_comb begin
      for (int unsigned j = 1; j <= Past; j++) begin
        past_loose[j] = recent_sum_q[j] <= loose_up && recent_sum_q[j] >= -loose_down;
      end
    end

    assign in_range = max_suffix >= sum_t'(0) && max_suffix <= sum_t'(1023)
                   && min_suffix <= sum_t'(0) && min_suffix >= -sum_t'(1023);

    // ------------------------------------------------------------------------
    // Assertions and assumptions
    // ------------------------------------------------------------------------

    always_comb begin
      if (rst_n && LEMMA != LemmaOrder) begin
        // Queue contract: accepts, flags, step and its range (budget_ports),
        // scan lemma (budget_ports_scan). Each group takes only what it needs, so
        // the rest of the engine stays out of its cone.
        assume (contract_range);
        assume (contract_exact);
        if (LEMMA == LemmaRoom || LEMMA == LemmaFit || LEMMA == LemmaBudget) begin
          assume (contract_flags);
        end
        if (LEMMA == LemmaGrant || LEMMA == LemmaBudget) assume (contract_step);
        if (LEMMA == LemmaGrant || LEMMA == LemmaBudget) assume (contract_accept);
        if (LEMMA == LemmaBudget) assume (contract_scan);

        if (LEMMA == LemmaWindow) begin
          assert (sum_match == '1);
          assert (sum_range == '1);
          assert (window_match == '1);
          assert (extrema_range == '1);
          assert (max_cover == '1);
          assert (min_cover == '1);
          assert (max_attained == '1);
          assert (min_attained == '1);
          assert (fallback_match);
        end else begin
          assume (sum_match == '1);
          assume (sum_range == '1);
          assume (window_match == '1);
          assume (extrema_range == '1);
          assume (max_cover == '1);
          assume (min_cover == '1);
          assume (max_attained == '1);
          assume (min_attained == '1);
          assume (fallback_match);
        end

        if (LEMMA == LemmaRoom) begin
          for (int unsigned e = 0; e < NumEntries; e++) begin
            if (SIDE != 1) assert (!fit[e] || room_upper[e]);
            if (SIDE != 0) assert (!fit[e] || room_lower[e]);
          end
        end else if (LEMMA == LemmaFit) begin
          for (int unsigned e = 0; e < NumEntries; e++) begin
            assume (!fit[e] || room_upper[e]);
            assume (!fit[e] || room_lower[e]);
          end
        end

        if (LEMMA == LemmaCover) begin
          assert (peak_cover == '1);
          assert (peak_range);
        end else if (LEMMA == LemmaFit) begin
          assume (peak_cover == '1);
          assume (peak_range);
        end

        if (LEMMA == LemmaFit) begin
          for (int unsigned e = 0; e < NumEntries; e++) assert (!fit[e] || fit_bound[e]);
        end else if (LEMMA == LemmaBudget) begin
          for (int unsigned e = 0; e < NumEntries; e++) assume (!fit[e] || fit_bound[e]);
        end

        if (LEMMA == LemmaGrant) assert (grant_bound);
        if (LEMMA == LemmaBudget) assume (grant_bound);

        if (LEMMA == LemmaBudget) begin
          assert (step_ok[D]);
          assert (window_ok[D]);
          assert (past_loose == '1);
          assert (in_range);
        end
      end
    end
  end

endmodule
