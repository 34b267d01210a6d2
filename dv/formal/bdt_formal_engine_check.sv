// ============================================================================
// bdt_formal_engine_check.sv : engine step lemmas of one domain
// ============================================================================

`include "bdt_assert.svh"

module bdt_formal_engine_check
  import bdt_pkg::*;
#(
  parameter int unsigned NUM_ENTRIES = FormalEntries
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  domain_cfg_t                               cfg_i,
  input  logic                                      fallback_i,
  input  logic                                      engine_fallback_i,
  input  logic                                      charged_i,
  input  sum_t                                      engine_step_i,
  input  sum_t                                      queue_step_i,
  input  logic        [NUM_ENTRIES-1:0]             accept_i,
  input  logic        [NUM_ENTRIES-1:0]             candidate_i,
  input  logic        [NUM_ENTRIES-1:0]             shared_i,
  input  logic        [NUM_ENTRIES-1:0]             granted_i,
  input  logic        [NUM_ENTRIES-1:0]             in_flight_i,
  input  logic        [NUM_ENTRIES-1:0]             bypass_i,
  input  request_t    [NUM_ENTRIES-1:0]             req_i,
  input  logic        [NUM_ENTRIES-1:0]             urgent_i,
  input  logic                                      frozen_i,
  input  sum_t                                      max_suffix_i,
  input  sum_t                                      min_suffix_i,
  input  sum_t        [WindowLength-3:0]            engine_max_i,
  input  sum_t        [WindowLength-3:0]            engine_min_i,
  input  logic        [NUM_ENTRIES-1:0]             fit_i,
  input  entry_id_t   [NUM_ENTRIES-1:0]             order_copy_i
);

  // Steps held by the engine's window unit (six) and by the checker (seven)
  localparam int unsigned Older   = WindowLength - 2;
  localparam int unsigned Past    = WindowLength - 1;
  localparam int unsigned StepMax = NUM_ENTRIES * ((1 << WeightWidth) - 1);

  // ==========================================================================
  // Charged budgets of the engine step
  // ==========================================================================

  // A step of S2 in cycle t was accepted by S1 in t - 1, under the fallback
  // input of t - 2.
  logic fallback_q;
  logic fallback_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fallback_q    <= 1'b0;
      fallback_s1_q <= 1'b0;
    end else begin
      fallback_q    <= fallback_i;
      fallback_s1_q <= fallback_q;
    end
  end

  sum_t [0:0]                   window;
  sum_t [0:0][WindowLength-2:0] history;
  logic [0:0]                   step_ok;
  logic [0:0]                   window_ok;

  bdt_formal_window #(
    .NUM_DOMAINS (1)
  ) u_window (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .domain_cfg_i (cfg_i),
    .step_i       (engine_step_i),
    .charged_i    (charged_i),
    .fallback_i   (fallback_s1_q),
    .window_o     (window),
    .history_o    (history),
    .step_ok_o    (step_ok),
    .window_ok_o  (window_ok)
  );

  // ==========================================================================
  // Queue inputs of the cycle before
  // ==========================================================================

  logic [NUM_ENTRIES-1:0] pending;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      pending[e] = candidate_i[e] && req_i[e].valid && !in_flight_i[e];
    end
  end

  dir_e [NUM_ENTRIES-1:0] dir_q;
  logic [NUM_ENTRIES-1:0] shared_q;
  logic [NUM_ENTRIES-1:0] bypass_q;
  logic                   engine_fallback_q;
  sum_t                   step_q;
  sum_t                   max_suffix_q;
  sum_t                   min_suffix_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_q             <= {NUM_ENTRIES{DirOff}};
      shared_q          <= '0;
      bypass_q          <= '0;
      engine_fallback_q <= 1'b0;
      step_q            <= '0;
      max_suffix_q      <= '0;
      min_suffix_q      <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        dir_q[e] <= bypass_i[e] ? DirOn : req_i[e].dir;
      end
      shared_q          <= shared_i;
      bypass_q          <= bypass_i;
      engine_fallback_q <= engine_fallback_i;
      step_q            <= queue_step_i;
      max_suffix_q      <= max_suffix_i;
      min_suffix_q      <= min_suffix_i;
    end
  end

  // ==========================================================================
  // Plain sums
  // ==========================================================================

  sum_t [NUM_ENTRIES-1:0] weight;
  sum_t                   upper_accepted;
  sum_t                   lower_accepted;

  always_comb begin
    upper_accepted = '0;
    lower_accepted = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      weight[e]      = sum_t'(cfg_i.entry[e].weight);
      upper_accepted = upper_accepted + (!accept_i[e]        ? '0
                                        : dir_q[e] == DirOn ? weight[e]
                                        : shared_q[e]       ? '0
                                        :                     -weight[e]);
      lower_accepted = lower_accepted + (!accept_i[e]         ? '0
                                        : dir_q[e] == DirOff ? -weight[e]
                                        : shared_q[e]        ? '0
                                        :                      weight[e]);
    end
  end

  // Sums of the newest 1 to 7 queue steps, each the new step plus the sum
  // one shorter of the cycle before
  sum_t [Past:1] recent_sum_q;
  sum_t [Past:0] recent_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_sum_q <= '0;
    end else begin
      for (int unsigned j = 1; j <= Past; j++) begin
        recent_sum_q[j] <= queue_step_i + recent_sum[j-1];
      end
    end
  end

  assign recent_sum = {recent_sum_q, sum_t'(0)};

  // The same sums from the history of the window unit, and the window sums
  // of its charged check
  sum_t [Past:0][Past:0]  tail_sum;
  sum_t [WindowLength:1]  window_sum;

  always_comb begin
    for (int unsigned i = 0; i <= Past; i++) begin
      for (int unsigned j = 0; j <= Past; j++) tail_sum[i][j] = '0;
    end
    for (int i = Past - 1; i >= 0; i--) begin
      for (int unsigned j = 1; j <= Past - i; j++) begin
        tail_sum[i][j] = history[0][i] + tail_sum[i+1][j-1];
      end
    end
  end

  always_comb begin
    sum_t running;
    running       = queue_step_i;
    window_sum[1] = running;
    for (int unsigned j = 2; j <= WindowLength; j++) begin
      running       = running + history[0][j-2];
      window_sum[j] = running;
    end
  end

  sum_t loose_up;
  sum_t loose_down;

  assign loose_up   = (cfg_i.normal.window_up > cfg_i.fallback.window_up)
                    ? sum_t'(cfg_i.normal.window_up)
                    : sum_t'(cfg_i.fallback.window_up);
  assign loose_down = (cfg_i.normal.window_down > cfg_i.fallback.window_down)
                    ? sum_t'(cfg_i.normal.window_down)
                    : sum_t'(cfg_i.fallback.window_down);

  // ==========================================================================
  // Scan lemma at the queue ports (task budget_ports_scan)
  // ==========================================================================

  // The item of the port contract that the budget group assumes: what the
  // queue accepted in the cycle before fits the rooms of that cycle, unless
  // it bypassed or the ranges fail
  budget_set_t budget_q;
  sum_t        upper_suffix_q;
  sum_t        lower_suffix_q;
  logic        range_q;
  logic        scan_fits;

  always_comb begin
    budget_q       = engine_fallback_q ? cfg_i.fallback : cfg_i.normal;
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

  `BDT_ASSERT(a_contract_scan, accept_i == '0 || bypass_q != '0 || !range_q || scan_fits)

  // ==========================================================================
  // Window group (tasks budget_window_0 to _3)
  // ==========================================================================

  logic [Past:1]             sum_match;
  logic [Past:1]             sum_range;
  logic [WindowLength:2]     window_match;
  logic [Older-1:0]          extrema_range;
  logic [Older-1:0][Older:0] max_cover;
  logic [Older-1:0][Older:0] min_cover;
  logic [Older-1:0]          max_attained;
  logic [Older-1:0]          min_attained;

  always_comb begin
    for (int unsigned j = 1; j <= Past; j++) begin
      sum_match[j] = recent_sum_q[j] == tail_sum[0][j];
      sum_range[j] = recent_sum_q[j] <= sum_t'(j * StepMax)
                  && recent_sum_q[j] >= -sum_t'(j * StepMax);
    end
    for (int unsigned j = 2; j <= WindowLength; j++) begin
      window_match[j] = window_sum[j] == queue_step_i + recent_sum[j-1];
    end
    for (int unsigned k = 0; k < Older; k++) begin
      extrema_range[k] = engine_max_i[k] >= sum_t'(0)
                      && engine_max_i[k] <= sum_t'((k + 1) * StepMax)
                      && engine_min_i[k] <= sum_t'(0)
                      && engine_min_i[k] >= -sum_t'((k + 1) * StepMax);
      max_attained[k]  = engine_max_i[k] == '0;
      min_attained[k]  = engine_min_i[k] == '0;
      for (int unsigned j = 0; j <= Older; j++) begin
        max_cover[k][j] = j > k + 1 || engine_max_i[k] >= recent_sum[j];
        min_cover[k][j] = j > k + 1 || engine_min_i[k] <= recent_sum[j];
        if (j >= 1 && j <= k + 1) begin
          max_attained[k] |= engine_max_i[k] == recent_sum_q[j];
          min_attained[k] |= engine_min_i[k] == recent_sum_q[j];
        end
      end
    end
  end

  `BDT_ASSERT(a_window_sums, sum_match == '1)
  `BDT_ASSERT(a_window_sum_range, sum_range == '1)
  `BDT_ASSERT(a_window_match, window_match == '1)
  `BDT_ASSERT(a_window_extrema_range, extrema_range == '1)
  `BDT_ASSERT(a_window_max_cover, max_cover == '1)
  `BDT_ASSERT(a_window_min_cover, min_cover == '1)
  `BDT_ASSERT(a_window_max_attained, max_attained == '1)
  `BDT_ASSERT(a_window_min_attained, min_attained == '1)
  `BDT_ASSERT(a_window_fallback, fallback_q == engine_fallback_i)

  // ==========================================================================
  // Grant group (tasks budget_grant_0 to _3)
  // ==========================================================================

  `BDT_ASSERT(a_grant_charged, charged_i || queue_step_i == '0)
  `BDT_ASSERT(a_grant_bound,
              frozen_i ? queue_step_i == '0
                       : queue_step_i <= upper_accepted && queue_step_i >= lower_accepted)

  // ==========================================================================
  // Budget group (tasks budget_engine_0 to _3)
  // ==========================================================================

  logic [Past:1] past_loose;

  always_comb begin
    for (int unsigned j = 1; j <= Past; j++) begin
      past_loose[j] = recent_sum_q[j] <= loose_up && recent_sum_q[j] >= -loose_down;
    end
  end

  `BDT_ASSERT(a_engine_step, step_ok[0])
  `BDT_ASSERT(a_engine_window, window_ok[0])
  `BDT_ASSERT(a_engine_past_loose, past_loose == '1)
  `BDT_ASSERT(a_engine_suffix_range,
              max_suffix_i >= sum_t'(0) && max_suffix_i <= sum_t'(1023)
              && min_suffix_i <= sum_t'(0) && min_suffix_i >= -sum_t'(1023))

  // ==========================================================================
  // Fit, room and cover groups (tasks budget_fit_*)
  // ==========================================================================

  // A set fit bit bounds every window the bypassed step joins against the
  // normal set, with the step of the bypass cycle still ahead.
  logic [NUM_ENTRIES-1:0] fit_bound;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      fit_bound[e] = weight[e] <= sum_t'(cfg_i.normal.up)
                  && weight[e] <= sum_t'(cfg_i.normal.window_up);
      for (int unsigned j = 1; j <= Past; j++) begin
        if (weight[e] + recent_sum_q[j] > sum_t'(cfg_i.normal.window_up)
            || weight[e] + recent_sum_q[j] < -sum_t'(cfg_i.normal.window_down)) begin
          fit_bound[e] = 1'b0;
        end
      end
    end
  end

  `BDT_ASSERT(a_fit_bound, (fit_i & ~fit_bound) == '0)

  // Peak and floor of the suffixes that end with the step of the cycle
  // before, which the fit bits of that cycle were formed from
  sum_t peak_q;
  sum_t floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q  <= '0;
      floor_q <= '0;
    end else begin
      peak_q  <= queue_step_i + max_suffix_i;
      floor_q <= queue_step_i + min_suffix_i;
    end
  end

  // Room group: a set fit bit bounds the weight plus the peak and the floor
  logic [NUM_ENTRIES-1:0] room_upper;
  logic [NUM_ENTRIES-1:0] room_lower;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      room_upper[e] = weight[e] <= sum_t'(cfg_i.normal.up)
                   && weight[e] <= sum_t'(cfg_i.normal.window_up)
                   && weight[e] + peak_q <= sum_t'(cfg_i.normal.window_up);
      room_lower[e] = weight[e] + floor_q >= -sum_t'(cfg_i.normal.window_down);
    end
  end

  `BDT_ASSERT(a_room_upper, (fit_i & ~room_upper) == '0)
  `BDT_ASSERT(a_room_lower, (fit_i & ~room_lower) == '0)

  // Cover group: the peak and the floor lie in range and bound every ghost
  // sum
  logic [Past:1] peak_cover;

  always_comb begin
    for (int unsigned j = 1; j <= Past; j++) begin
      peak_cover[j] = recent_sum_q[j] <= peak_q && recent_sum_q[j] >= floor_q;
    end
  end

  `BDT_ASSERT(a_peak_cover, peak_cover == '1)
  `BDT_ASSERT(a_peak_range,
              peak_q >= -sum_t'(StepMax) && peak_q <= sum_t'(Past * StepMax)
              && floor_q <= sum_t'(StepMax) && floor_q >= -sum_t'(Past * StepMax))

  // ==========================================================================
  // Order group (task budget_order)
  // ==========================================================================

  logic [NUM_ENTRIES-1:0] urgent_entry;
  logic                   order_ok;

  assign urgent_entry = candidate_i & urgent_i;

  always_comb begin
    order_ok = 1'b1;
    for (int unsigned p = 0; p < NUM_ENTRIES; p++) begin
      if (order_copy_i[p] >= entry_id_t'(NUM_ENTRIES)) order_ok = 1'b0;
      for (int unsigned q = p + 1; q < NUM_ENTRIES; q++) begin
        if (order_copy_i[p] == order_copy_i[q]) order_ok = 1'b0;
      end
    end
  end

  `BDT_ASSERT(a_order_one_urgent, (urgent_entry & (urgent_entry - 1'b1)) == '0)
  `BDT_ASSERT(a_order_permutation, order_ok)

  // ==========================================================================
  // Traffic
  // ==========================================================================

  // Cycles with a ghost sum away from zero, with an extremum of the oldest
  // register away from zero, with a set fit bit and with a bypass
  int unsigned busy_windows;
  int unsigned deep_extrema;
  int unsigned fit_cycles;
  int unsigned bypass_cycles;

  always @(posedge clk_i) begin
    if (rst_ni && recent_sum_q[Past] != '0) busy_windows <= busy_windows + 1;
    if (rst_ni && (engine_max_i[Older-1] != '0 || engine_min_i[Older-1] != '0)) begin
      deep_extrema <= deep_extrema + 1;
    end
    if (rst_ni && fit_i != '0) fit_cycles <= fit_cycles + 1;
    if (rst_ni && bypass_i != '0) bypass_cycles <= bypass_cycles + 1;
  end

  initial begin
    busy_windows  = 0;
    deep_extrema  = 0;
    fit_cycles    = 0;
    bypass_cycles = 0;
  end

endmodule
