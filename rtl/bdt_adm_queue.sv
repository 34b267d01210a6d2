// ============================================================================
// bdt_adm_queue.sv : per-domain S1 scan, budget checks and heads
// ============================================================================

`include "bdt_assert.svh"

module bdt_adm_queue
  import bdt_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = MaxEntries
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Order and weights beyond NUM_ENTRIES are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  domain_cfg_t                   cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_ENTRIES-1:0] candidate_i,
    input  request_t    [NUM_ENTRIES-1:0] req_i,
    input  logic        [NUM_ENTRIES-1:0] in_flight_i,
    input  logic        [NUM_ENTRIES-1:0] shared_i,
    input  logic        [NUM_ENTRIES-1:0] urgent_i,
    input  logic                          frozen_i,
    input  logic                          fallback_i,
    input  logic                          hold_i,
    input  sum_t                          max_suffix_i,
    input  sum_t                          min_suffix_i,
    input  logic        [NUM_ENTRIES-1:0] bypass_i,
    output logic        [NUM_ENTRIES-1:0] accept_o,
    output sum_t                          upper_suffix_o,
    output logic                          urgent_o,
    output logic                          requested_o,
    output logic                          accepted_o,
    output logic        [ EntryIdWidth:0] denied_o
);

  // ==========================================================================
  // Types
  // ==========================================================================

  // A scan sum holds at most NUM_ENTRIES weights of either sign.
  localparam int unsigned ScanWidth = WeightWidth + EntryIdWidth + 1;

  typedef logic signed [ScanWidth-1:0] scan_sum_t;

  localparam scan_sum_t ScanZero = '0;

  `BDT_ASSERT_INIT(QueueEntriesFit, NUM_ENTRIES >= 1 && NUM_ENTRIES <= MaxEntries)

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic [NUM_ENTRIES-1:0] accept_q, accept_d;
  scan_sum_t upper_bound_q, upper_bound_d;
  scan_sum_t lower_bound_q, lower_bound_d;
  entry_id_t head_certain_q, head_certain_d;
  entry_id_t head_shared_q, head_shared_d;

  // ==========================================================================
  // Pending and visited entries
  // ==========================================================================

  logic [NUM_ENTRIES-1:0] requested;
  logic [NUM_ENTRIES-1:0] pending;
  logic [NUM_ENTRIES-1:0] visit;
  logic                   urgent;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      requested[e] = candidate_i[e] && req_i[e].valid;
      pending[e]   = requested[e] && !in_flight_i[e];
    end
  end

  // An urgent module's domain scans that entry alone.
  assign urgent = |(candidate_i & urgent_i);
  assign visit  = urgent ? (pending & urgent_i) : pending;

  // ==========================================================================
  // Scan order
  // ==========================================================================

  entry_id_t [NUM_ENTRIES-1:0] position;
  entry_id_t [NUM_ENTRIES-1:0] next_position;

  // Inverse of the queue order
  always_comb begin
    for (int unsigned x = 0; x < NUM_ENTRIES; x++) begin
      position[x] = '0;
      for (int unsigned p = 0; p < NUM_ENTRIES; p++) begin
        position[x] |= (cfg_i.order[p] == entry_id_t'(x)) ? entry_id_t'(p) : '0;
      end
      next_position[x] = (position[x] == entry_id_t'(NUM_ENTRIES - 1)) ? '0 : position[x] + 1'b1;
    end
  end

  // certain_le[a][b]: entry a is scanned no later than entry b within the
  // certain group; positions below the head are wrapped behind the others.
  logic [NUM_ENTRIES-1:0] wrap_certain;
  logic [NUM_ENTRIES-1:0] wrap_shared;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] certain_le;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] shared_le;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] ahead_of;

  always_comb begin
    for (int unsigned x = 0; x < NUM_ENTRIES; x++) begin
      wrap_certain[x] = position[x] < head_certain_q;
      wrap_shared[x]  = position[x] < head_shared_q;
    end
    for (int unsigned a = 0; a < NUM_ENTRIES; a++) begin
      for (int unsigned b = 0; b < NUM_ENTRIES; b++) begin
        certain_le[a][b] = (wrap_certain[a] == wrap_certain[b]) ? (position[a] <= position[b])
                                                                : wrap_certain[b];
        shared_le[a][b]  = (wrap_shared[a] == wrap_shared[b]) ? (position[a] <= position[b])
                                                              : wrap_shared[b];
      end
    end
    // ahead_of[i][j]: entry j is scanned no later than entry i
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        ahead_of[i][j] = shared_i[i] ? (!shared_i[j] || shared_le[j][i])
                                     : (!shared_i[j] && certain_le[j][i]);
      end
    end
  end

  // ==========================================================================
  // Contributions and scan sums
  // ==========================================================================

  scan_sum_t [NUM_ENTRIES-1:0] weight;
  scan_sum_t [NUM_ENTRIES-1:0] upper_step;
  scan_sum_t [NUM_ENTRIES-1:0] lower_step;
  scan_sum_t [NUM_ENTRIES-1:0] upper_sum;
  scan_sum_t [NUM_ENTRIES-1:0] lower_sum;
  scan_sum_t                   upper_total;
  scan_sum_t                   lower_total;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      weight[e] = scan_sum_t'(cfg_i.entry[e].weight);
      if (!visit[e]) begin
        upper_step[e] = ScanZero;
        lower_step[e] = ScanZero;
      end else if (req_i[e].dir == DirOn) begin
        upper_step[e] = weight[e];
        lower_step[e] = shared_i[e] ? ScanZero : weight[e];
      end else begin
        upper_step[e] = shared_i[e] ? ScanZero : -weight[e];
        lower_step[e] = -weight[e];
      end
    end
  end

  // Every sum is one masked multi-operand addition, so the adders form a
  // single carry-save tree per entry rather than a chain across entries.
  // Entries outside the floorplan have no candidate and add zero.
  always_comb begin
    upper_total = ScanZero;
    lower_total = ScanZero;
    for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
      upper_total = upper_total + upper_step[j];
      lower_total = lower_total + lower_step[j];
    end
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      upper_sum[i] = ScanZero;
      lower_sum[i] = ScanZero;
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        upper_sum[i] = upper_sum[i] + (ahead_of[i][j] ? upper_step[j] : ScanZero);
        lower_sum[i] = lower_sum[i] + (ahead_of[i][j] ? lower_step[j] : ScanZero);
      end
    end
  end

  // ==========================================================================
  // Headroom
  // ==========================================================================

  budget_set_t budget;
  sum_t        upper_suffix;
  sum_t        lower_suffix;
  sum_t        step_up_limit;
  sum_t        step_down_limit;
  sum_t        window_up_limit;
  sum_t        window_down_limit;

  always_comb begin
    budget            = fallback_i ? cfg_i.fallback : cfg_i.normal;
    upper_suffix      = sum_t'(upper_bound_q) + max_suffix_i;
    lower_suffix      = sum_t'(lower_bound_q) + min_suffix_i;
    step_up_limit     = sum_t'(budget.up);
    step_down_limit   = -sum_t'(budget.down);
    window_up_limit   = sum_t'(budget.window_up) - upper_suffix;
    window_down_limit = -sum_t'(budget.window_down) - lower_suffix;
  end

  // ==========================================================================
  // Checks and first failure
  // ==========================================================================

  logic [NUM_ENTRIES-1:0] pass;
  logic [NUM_ENTRIES-1:0] fail;
  logic [NUM_ENTRIES-1:0] blocked;
  logic [NUM_ENTRIES-1:0] stop;
  logic [NUM_ENTRIES-1:0] accept_scan;
  logic                   scan_enable;

  assign scan_enable = !frozen_i && !hold_i;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      pass[i] = (sum_t'(upper_sum[i]) <= step_up_limit)
             && (sum_t'(upper_sum[i]) <= window_up_limit)
             && (sum_t'(lower_sum[i]) >= step_down_limit)
             && (sum_t'(lower_sum[i]) >= window_down_limit);
      fail[i] = visit[i] && !pass[i];
    end
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      blocked[i] = 1'b0;
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i) blocked[i] |= ahead_of[i][j] && fail[j];
      end
      stop[i]        = fail[i] && !blocked[i];
      accept_scan[i] = scan_enable && visit[i] && pass[i] && !blocked[i];
    end
  end

  // ==========================================================================
  // Accepted bounds
  // ==========================================================================

  scan_sum_t upper_stop;
  scan_sum_t lower_stop;
  scan_sum_t upper_accepted;
  scan_sum_t lower_accepted;
  scan_sum_t bypass_weight;
  logic      any_stop;
  logic      any_bypass;

  // Everything scanned before the stop entry was accepted.
  always_comb begin
    upper_stop    = ScanZero;
    lower_stop    = ScanZero;
    bypass_weight = ScanZero;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      upper_stop |= stop[i] ? (upper_sum[i] - upper_step[i]) : ScanZero;
      lower_stop |= stop[i] ? (lower_sum[i] - lower_step[i]) : ScanZero;
      bypass_weight |= bypass_i[i] ? weight[i] : ScanZero;
    end
  end

  assign any_stop   = |stop;
  assign any_bypass = |bypass_i;

  always_comb begin
    if (!scan_enable) begin
      upper_accepted = ScanZero;
      lower_accepted = ScanZero;
    end else if (any_stop) begin
      upper_accepted = upper_stop;
      lower_accepted = lower_stop;
    end else begin
      upper_accepted = upper_total;
      lower_accepted = lower_total;
    end
  end

  // Bounds widened to contain zero; a bypass entry is alone in its domain.
  always_comb begin
    if (any_bypass) begin
      upper_bound_d = bypass_weight;
      lower_bound_d = ScanZero;
    end else begin
      upper_bound_d = (upper_accepted < ScanZero) ? ScanZero : upper_accepted;
      lower_bound_d = (lower_accepted > ScanZero) ? ScanZero : lower_accepted;
    end
  end

  assign accept_d = accept_scan | bypass_i;

  // ==========================================================================
  // Head update
  // ==========================================================================

  logic      [NUM_ENTRIES-1:0] last_certain;
  logic      [NUM_ENTRIES-1:0] last_shared;
  entry_id_t                   stop_position;
  entry_id_t                   certain_after;
  entry_id_t                   shared_after;
  logic                        stop_certain;
  logic                        stop_shared;
  logic                        any_certain;
  logic                        any_shared;
  logic                        head_update;

  // Last visited entry of each group, known before the checks settle
  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      last_certain[i] = visit[i] && !shared_i[i];
      last_shared[i]  = visit[i] && shared_i[i];
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i) begin
          last_certain[i] &= !(visit[j] && !shared_i[j] && certain_le[i][j]);
          last_shared[i] &= !(visit[j] && shared_i[j] && shared_le[i][j]);
        end
      end
    end
  end

  always_comb begin
    stop_position = '0;
    certain_after = '0;
    shared_after  = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      stop_position |= stop[i] ? position[i] : '0;
      certain_after |= last_certain[i] ? next_position[i] : '0;
      shared_after |= last_shared[i] ? next_position[i] : '0;
    end
  end

  assign stop_certain = |(stop & ~shared_i);
  assign stop_shared  = |(stop & shared_i);
  assign any_certain  = |(visit & ~shared_i);
  assign any_shared   = |(visit & shared_i);
  assign head_update  = scan_enable && !urgent;

  always_comb begin
    head_certain_d = head_certain_q;
    head_shared_d  = head_shared_q;
    if (head_update) begin
      if (stop_certain) begin
        head_certain_d = stop_position;
      end else if (any_certain) begin
        head_certain_d = certain_after;
      end
      if (stop_shared) begin
        head_shared_d = stop_position;
      end else if (!stop_certain && any_shared) begin
        head_shared_d = shared_after;
      end
    end
  end

  // ==========================================================================
  // Denied count
  // ==========================================================================

  always_comb begin
    denied_o = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      denied_o = denied_o + (EntryIdWidth + 1)'(pending[e] && !accept_scan[e]);
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q       <= '0;
      upper_bound_q  <= ScanZero;
      lower_bound_q  <= ScanZero;
      head_certain_q <= '0;
      head_shared_q  <= '0;
    end else begin
      accept_q       <= accept_d;
      upper_bound_q  <= upper_bound_d;
      lower_bound_q  <= lower_bound_d;
      head_certain_q <= head_certain_d;
      head_shared_q  <= head_shared_d;
    end
  end

  assign accept_o       = accept_q;
  assign upper_suffix_o = upper_suffix;
  assign urgent_o       = urgent;
  assign requested_o    = |requested;
  assign accepted_o     = |accept_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT(AcceptOnlyPending, (accept_scan & ~pending) == '0)
  `BDT_ASSERT(AcceptNotInFlight, (accept_d & in_flight_i) == '0)
  `BDT_ASSERT(NoAcceptWhileHold, !hold_i || accept_d == '0)
  `BDT_ASSERT(NoAcceptWhileFrozen, !frozen_i || accept_d == '0)
  `BDT_ASSERT(OneStop, $onehot0(stop))
  `BDT_ASSERT(OneUrgent, $onehot0(candidate_i & urgent_i))
  `BDT_ASSERT(BypassAlone, !any_bypass || ($onehot(bypass_i) && accept_scan == '0 && !requested_o))
  `BDT_ASSERT(HeadsInRange,
              head_certain_q < entry_id_t'(NUM_ENTRIES) && head_shared_q < entry_id_t'(NUM_ENTRIES))
  `BDT_ASSERT(BoundsContainZero, upper_bound_q >= ScanZero && lower_bound_q <= ScanZero)
  `BDT_ASSERT(
      AcceptedWithinBudget,
      accept_scan == '0 || (sum_t'(upper_accepted) <= step_up_limit && sum_t'(upper_accepted) <= window_up_limit && sum_t'(lower_accepted) >= step_down_limit && sum_t'(lower_accepted) >= window_down_limit))

endmodule
