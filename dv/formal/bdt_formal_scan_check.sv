// ============================================================================
// bdt_formal_scan_check.sv : scan lemmas of one domain queue
// ============================================================================

`include "bdt_assert.svh"

module bdt_formal_scan_check
  import bdt_pkg::*;
  import bdt_formal_pkg::*;
#(
  parameter int unsigned                  NUM_ENTRIES         = FormalEntries,
  parameter int unsigned                  SCAN_SLOTS          = 2 * NUM_ENTRIES,
  parameter int unsigned                  CHECK               = 12,
  parameter int unsigned                  SLOT                = 0,
  parameter int unsigned                  CASE                = 4,
  // Entries of progressive modules, charged as a range
  parameter logic        [MaxEntries-1:0] PROGRESSIVE_ENTRIES = '0
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  domain_cfg_t                                         cfg_i,
  input  request_t    [NUM_ENTRIES-1:0]                       req_i,
  input  sum_t                                                max_suffix_i,
  input  sum_t                                                min_suffix_i,
  input  logic        [NUM_ENTRIES-1:0]                       granted_i,
  input  logic        [NUM_ENTRIES-1:0]                       bypass_i,
  input  entry_id_t   [NUM_ENTRIES-1:0]                       order_q_i,
  input  entry_id_t   [1:0]                                   head_q_i,
  input  entry_id_t   [1:0]                                   head_d_i,
  input  entry_id_t   [1:0][NUM_ENTRIES-1:0]                  slot_entry_q_i,
  input  entry_id_t   [1:0][NUM_ENTRIES-1:0]                  slot_entry_d_i,
  input  logic        [NUM_ENTRIES-1:0]                       shared_q_i,
  input  logic        [NUM_ENTRIES-1:0]                       accept_d_i,
  input  dir_e        [NUM_ENTRIES-1:0]                       accept_dir_d_i,
  input  dir_e        [NUM_ENTRIES-1:0]                       accept_dir_q_i,
  input  logic        [NUM_ENTRIES-1:0]                       pending_i,
  input  logic        [NUM_ENTRIES-1:0]                       urgent_entry_i,
  input  logic        [NUM_ENTRIES-1:0]                       accept_scan_i,
  input  logic                                                urgent_i,
  input  logic                                                scan_enable_i,
  input  logic                                                urgent_pass_i,
  input  budget_set_t                                         budget_i,
  input  logic        [1:0][NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] slot_select_i,
  input  logic        [SCAN_SLOTS-1:0]                        slot_over_i,
  input  logic        [SCAN_SLOTS-1:0]                        slot_pending_i,
  input  logic signed [NUM_ENTRIES-1:0][WeightWidth:0]        certain_slot_value_i,
  input  weight_t     [NUM_ENTRIES-1:0]                       shared_slot_up_i,
  input  weight_t     [NUM_ENTRIES-1:0]                       shared_slot_down_i,
  input  sum_t        [NUM_ENTRIES-1:0][1:0]                  certain_sum_i,
  input  sum_t        [NUM_ENTRIES-1:0][1:0]                  shared_up_sum_i,
  input  sum_t        [NUM_ENTRIES-1:0][1:0]                  shared_down_sum_i,
  input  sum_t        [1:0]                                   certain_total_i,
  input  sum_t        [1:0]                                   step_upper_pair_i,
  input  sum_t        [1:0]                                   step_lower_pair_i,
  input  sum_t                                                upper_cycle_i,
  input  sum_t                                                lower_margin_i,
  input  sum_t        [1:0]                                   upper_window_room_i,
  input  sum_t        [1:0]                                   lower_window_room_i,
  input  sum_t        [1:0]                                   upper_cycle_shared_i,
  input  sum_t        [1:0]                                   upper_window_shared_i,
  input  sum_t        [1:0]                                   lower_cycle_shared_i,
  input  sum_t        [1:0]                                   lower_window_shared_i
);

  localparam int unsigned NumEntries = NUM_ENTRIES;
  localparam int unsigned ScanSlots  = SCAN_SLOTS;

  typedef logic [NumEntries-1:0] entry_mask_t;

  localparam entry_mask_t Progressive = PROGRESSIVE_ENTRIES[NumEntries-1:0];
  typedef logic [$clog2(ScanSlots+1)-1:0] scan_index_t;
  typedef logic signed [WeightWidth:0] value_t;
  typedef sum_t [1:0] sum_pair_t;

  // ==========================================================================
  // Queue views
  // ==========================================================================

  // Port values under the names used by the rules below
  entry_id_t   [NumEntries-1:0]      order_q;
  entry_id_t   [1:0]                 head_q;
  entry_id_t   [1:0]                 head_d;
  entry_id_t   [1:0][NumEntries-1:0] slot_entry_q;
  entry_id_t   [1:0][NumEntries-1:0] slot_entry_d;
  entry_mask_t                       shared_q;
  entry_mask_t                       pending;
  entry_mask_t                       urgent_entry;
  entry_mask_t                       accept_scan;
  entry_mask_t                       accept_d;
  dir_e        [NumEntries-1:0]      accept_dir_d;
  dir_e        [NumEntries-1:0]      accept_dir_q;
  logic                              urgent;
  logic                              scan_enable;
  logic                              urgent_pass;
  budget_set_t                       budget;
  entry_mask_t [1:0][NumEntries-1:0] slot_select;
  logic        [ScanSlots-1:0]       slot_over;
  logic        [ScanSlots-1:0]       slot_pending;
  value_t      [NumEntries-1:0]      certain_slot_value;
  weight_t     [NumEntries-1:0]      shared_slot_up;
  weight_t     [NumEntries-1:0]      shared_slot_down;
  sum_pair_t   [NumEntries-1:0]      certain_sum;
  sum_pair_t   [NumEntries-1:0]      shared_up_sum;
  sum_pair_t   [NumEntries-1:0]      shared_down_sum;
  sum_pair_t                         certain_total;
  sum_pair_t                         step_upper_pair;
  sum_pair_t                         step_lower_pair;
  sum_t                              upper_cycle;
  sum_t                              lower_margin;
  sum_pair_t                         upper_window_room;
  sum_pair_t                         lower_window_room;
  sum_pair_t                         upper_cycle_shared;
  sum_pair_t                         upper_window_shared;
  sum_pair_t                         lower_cycle_shared;
  sum_pair_t                         lower_window_shared;

  assign order_q             = order_q_i;
  assign head_q              = head_q_i;
  assign head_d              = head_d_i;
  assign slot_entry_q        = slot_entry_q_i;
  assign slot_entry_d        = slot_entry_d_i;
  assign shared_q            = shared_q_i;
  assign accept_d            = accept_d_i;
  assign accept_dir_d        = accept_dir_d_i;
  assign accept_dir_q        = accept_dir_q_i;
  assign pending             = pending_i;
  assign urgent_entry        = urgent_entry_i;
  assign accept_scan         = accept_scan_i;
  assign urgent              = urgent_i;
  assign scan_enable         = scan_enable_i;
  assign urgent_pass         = urgent_pass_i;
  assign budget              = budget_i;
  assign slot_select         = slot_select_i;
  assign slot_over           = slot_over_i;
  assign slot_pending        = slot_pending_i;
  assign certain_slot_value  = certain_slot_value_i;
  assign shared_slot_up      = shared_slot_up_i;
  assign shared_slot_down    = shared_slot_down_i;
  assign certain_sum         = certain_sum_i;
  assign shared_up_sum       = shared_up_sum_i;
  assign shared_down_sum     = shared_down_sum_i;
  assign certain_total       = certain_total_i;
  assign step_upper_pair     = step_upper_pair_i;
  assign step_lower_pair     = step_lower_pair_i;
  assign upper_cycle         = upper_cycle_i;
  assign lower_margin        = lower_margin_i;
  assign upper_window_room   = upper_window_room_i;
  assign lower_window_room   = lower_window_room_i;
  assign upper_cycle_shared  = upper_cycle_shared_i;
  assign upper_window_shared = upper_window_shared_i;
  assign lower_cycle_shared  = lower_cycle_shared_i;
  assign lower_window_shared = lower_window_shared_i;

  // ==========================================================================
  // Side conditions
  // ==========================================================================

  // The order copy is a permutation (budget_order) and the heads are
  // positions (budget_rotation). Every progressive entry is shared, which
  // the engine's class rule sets.
  logic order_ok;
  logic heads_ok;
  logic progressive_ok;

  assign progressive_ok = (Progressive & ~shared_q) == '0;

  always_comb begin
    order_ok = 1'b1;
    for (int unsigned p = 0; p < NumEntries; p++) begin
      if (order_q[p] >= entry_id_t'(NumEntries)) order_ok = 1'b0;
      for (int unsigned q = p + 1; q < NumEntries; q++) begin
        if (order_q[p] == order_q[q]) order_ok = 1'b0;
      end
    end
    heads_ok = head_q[0] < entry_id_t'(NumEntries) && head_q[1] < entry_id_t'(NumEntries);
  end

  // ==========================================================================
  // Scan order of the rules
  // ==========================================================================

  // Scan slot x is position head + x of the certain group below NumEntries
  // and position head + x - NumEntries of the shared group above.
  entry_id_t   [NumEntries-1:0]      position;
  entry_id_t   [1:0][NumEntries-1:0] slot_of;
  entry_id_t   [1:0][NumEntries-1:0] entry_at;
  scan_index_t [NumEntries-1:0]      visit;

  always_comb begin
    int unsigned offset;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      position[e] = '0;
      for (int unsigned p = 0; p < NumEntries; p++) begin
        if (order_q[p] == entry_id_t'(e)) position[e] = entry_id_t'(p);
      end
    end
    for (int unsigned g = 0; g < 2; g++) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        offset        = (int'(position[e]) + NumEntries - int'(head_q[g])) % NumEntries;
        slot_of[g][e] = entry_id_t'(offset);
      end
      for (int unsigned s = 0; s < NumEntries; s++) begin
        offset         = (int'(head_q[g]) + s) % NumEntries;
        entry_at[g][s] = order_q[offset];
      end
    end
    for (int unsigned e = 0; e < NumEntries; e++) begin
      visit[e] = shared_q[e] ? scan_index_t'(NumEntries + slot_of[1][e])
                             : scan_index_t'(slot_of[0][e]);
    end
  end

  // ==========================================================================
  // Contributions of the rules
  // ==========================================================================

  // A certain entry moves both bounds by its signed weight, a shared entry
  // one bound by its weight.
  sum_t [NumEntries-1:0] weight;
  sum_t [NumEntries-1:0] certain_step;
  sum_t [NumEntries-1:0] shared_up_step;
  sum_t [NumEntries-1:0] shared_down_step;
  sum_t [NumEntries-1:0] upper_step;
  sum_t [NumEntries-1:0] lower_step;
  sum_t [NumEntries-1:0] certain_visit;
  sum_t [NumEntries-1:0] shared_up_visit;
  sum_t [NumEntries-1:0] shared_down_visit;

  always_comb begin
    logic on;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      on                  = req_i[e].dir == DirOn;
      weight[e]           = sum_t'(cfg_i.entry[e].weight);
      certain_step[e]     = !pending[e] || shared_q[e] ? '0 : on ? weight[e] : -weight[e];
      shared_up_step[e]   = pending[e] && shared_q[e] && on ? weight[e] : '0;
      shared_down_step[e] = pending[e] && shared_q[e] && !on ? weight[e] : '0;
      upper_step[e]       = certain_step[e] + shared_up_step[e];
      lower_step[e]       = certain_step[e] - shared_down_step[e];
    end
    for (int unsigned s = 0; s < NumEntries; s++) begin
      certain_visit[s]     = certain_step[entry_at[0][s]];
      shared_up_visit[s]   = shared_up_step[entry_at[1][s]];
      shared_down_visit[s] = shared_down_step[entry_at[1][s]];
    end
  end

  // Sums of each group up to a slot in scan order (running) and over the
  // entries visited up to the slot in entry order (masked)
  sum_t [NumEntries-1:0] certain_running;
  sum_t [NumEntries-1:0] shared_up_running;
  sum_t [NumEntries-1:0] shared_down_running;
  sum_t [NumEntries-1:0] certain_masked;
  sum_t [NumEntries-1:0] shared_up_masked;
  sum_t [NumEntries-1:0] shared_down_masked;
  sum_t                  total_plain;
  sum_t                  step_upper_plain;
  sum_t                  step_lower_plain;

  always_comb begin
    step_bounds_t bounds;
    for (int unsigned s = 0; s < NumEntries; s++) begin
      certain_running[s]     = ((s == 0) ? sum_t'(0) : certain_running[s-1]) + certain_visit[s];
      shared_up_running[s]   = ((s == 0) ? sum_t'(0) : shared_up_running[s-1])
                             + shared_up_visit[s];
      shared_down_running[s] = ((s == 0) ? sum_t'(0) : shared_down_running[s-1])
                             + shared_down_visit[s];
      certain_masked[s]      = '0;
      shared_up_masked[s]    = '0;
      shared_down_masked[s]  = '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        certain_masked[s]     = certain_masked[s]
                              + ((slot_of[0][e] <= entry_id_t'(s)) ? certain_step[e] : '0);
        shared_up_masked[s]   = shared_up_masked[s]
                              + ((slot_of[1][e] <= entry_id_t'(s)) ? shared_up_step[e] : '0);
        shared_down_masked[s] = shared_down_masked[s]
                              + ((slot_of[1][e] <= entry_id_t'(s)) ? shared_down_step[e] : '0);
      end
    end
    total_plain      = '0;
    step_upper_plain = '0;
    step_lower_plain = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      bounds           = granted_step(granted_i[e], accept_dir_q[e] == DirOn, Progressive[e],
                                      cfg_i.entry[e].weight);
      total_plain      = total_plain + certain_step[e];
      step_upper_plain = step_upper_plain + bounds.upper;
      step_lower_plain = step_lower_plain + bounds.lower;
    end
  end

  // U and L of each scan slot. Every certain entry is visited before the
  // shared group, so a shared slot starts from the certain total.
  sum_t [ScanSlots-1:0] upper_running;
  sum_t [ScanSlots-1:0] lower_running;

  always_comb begin
    for (int unsigned s = 0; s < NumEntries; s++) begin
      upper_running[s]            = certain_running[s];
      lower_running[s]            = certain_running[s];
      upper_running[NumEntries+s] = total_plain + shared_up_running[s];
      lower_running[NumEntries+s] = total_plain - shared_down_running[s];
    end
  end

  // Ranges of the history extrema and the step; the engine lemmas prove them.
  logic in_range;

  assign in_range = max_suffix_i >= sum_t'(0) && max_suffix_i <= sum_t'(1023)
                 && min_suffix_i <= sum_t'(0) && min_suffix_i >= -sum_t'(1023)
                 && step_upper_plain <= sum_t'(255) && step_upper_plain >= -sum_t'(255)
                 && step_lower_plain <= sum_t'(255) && step_lower_plain >= -sum_t'(255);

  // ==========================================================================
  // Checks of the rules
  // ==========================================================================

  // SU takes the upper step hU and SL the lower step hL, each with the
  // extremum of its older history.
  sum_t upper_suffix;
  sum_t lower_suffix;

  assign upper_suffix = (step_upper_plain + max_suffix_i > sum_t'(0)) ?
      step_upper_plain + max_suffix_i : '0;
  assign lower_suffix = (step_lower_plain + min_suffix_i < sum_t'(0)) ?
      step_lower_plain + min_suffix_i : '0;

  function automatic logic fits(input sum_t upper, input sum_t lower);
    return upper <= sum_t'(budget.up) && lower >= -sum_t'(budget.down)
        && upper + upper_suffix <= sum_t'(budget.window_up)
        && lower + lower_suffix >= -sum_t'(budget.window_down);
  endfunction

  // Acceptance and heads as the rules state them, from the queue's slot
  // checks
  logic        [NumEntries-1:0] failing;
  entry_mask_t                  accept_rule;
  entry_id_t   [1:0]            head_rule;

  always_comb begin
    logic            found;
    logic            stop_shared;
    entry_id_t       stop_at;
    scan_index_t     first_visit;
    logic      [1:0] any_accepted;
    entry_id_t [1:0] after_last;
    scan_index_t     last_visit;
    for (int unsigned e = 0; e < NumEntries; e++) failing[e] = pending[e] && slot_over[visit[e]];
    for (int unsigned e = 0; e < NumEntries; e++) begin
      accept_rule[e] = pending[e] && !failing[e];
      for (int unsigned f = 0; f < NumEntries; f++) begin
        if (failing[f] && visit[f] < visit[e]) accept_rule[e] = 1'b0;
      end
    end

    // Stop entry: the first failing entry of the scan
    found       = 1'b0;
    stop_shared = 1'b0;
    stop_at     = '0;
    first_visit = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (failing[e] && (!found || visit[e] < first_visit)) begin
        found       = 1'b1;
        stop_shared = shared_q[e];
        stop_at     = position[e];
        first_visit = visit[e];
      end
    end

    // Position after the last accepted entry of each group
    any_accepted = '0;
    after_last   = '0;
    for (int unsigned g = 0; g < 2; g++) begin
      last_visit = '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (shared_q[e] == (g == 1) && accept_rule[e]
            && (!any_accepted[g] || visit[e] > last_visit)) begin
          any_accepted[g] = 1'b1;
          after_last[g]   = entry_id_t'((int'(position[e]) + 1) % NumEntries);
          last_visit      = visit[e];
        end
      end
      head_rule[g] = !scan_enable || urgent        ? head_q[g]
                   : found && stop_shared == (g == 1) ? stop_at
                   : any_accepted[g]               ? after_last[g]
                   :                                 head_q[g];
    end
  end

  // ==========================================================================
  // Scan lemma
  // ==========================================================================

  // What the queue accepts, bounded from both sides, with the certain and
  // shared parts summed apart. A shared entry may not be granted, so its
  // step counts only on the side it moves.
  sum_t certain_accepted;
  sum_t shared_up_accepted;
  sum_t shared_down_accepted;
  sum_t upper_accepted;
  sum_t lower_accepted;

  always_comb begin
    logic on;
    certain_accepted     = '0;
    shared_up_accepted   = '0;
    shared_down_accepted = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      on                   = accept_dir_d[e] == DirOn;
      certain_accepted     = certain_accepted
                           + (!accept_d[e] || shared_q[e] ? '0 : on ? weight[e] : -weight[e]);
      shared_up_accepted   = shared_up_accepted + (accept_d[e] && shared_q[e] && on ? weight[e] : '0);
      shared_down_accepted = shared_down_accepted
                           + (accept_d[e] && shared_q[e] && !on ? weight[e] : '0);
    end
    upper_accepted = certain_accepted + shared_up_accepted;
    lower_accepted = certain_accepted - shared_down_accepted;
  end

  // Cases of the scan lemma: the first failing entry is certain, shared,
  // or there is none, or the domain has an urgent entry
  logic urgent_one;
  logic [3:0] scan_case;

  always_comb begin
    scan_case[3] = urgent;
    scan_case[0] = !urgent && (failing & ~shared_q) != '0;
    scan_case[1] = !urgent && (failing & ~shared_q) == '0 && (failing & shared_q) != '0;
    scan_case[2] = !urgent && failing == '0;
  end


  assign urgent_one = (urgent_entry & (urgent_entry - 1'b1)) == '0;

  sum_t urgent_upper_rule;
  sum_t urgent_lower_rule;

  always_comb begin
    urgent_upper_rule = '0;
    urgent_lower_rule = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (urgent_entry[e]) begin
        urgent_upper_rule = upper_step[e];
        urgent_lower_rule = lower_step[e];
      end
    end
  end

  function automatic sum_t pair_sum(input sum_pair_t pair);
    return pair[0] + pair[1];
  endfunction

  // Running sums of the slot values, sign-extended in the certain group
  sum_t [NumEntries-1:0] certain_prefix_plain;
  sum_t [NumEntries-1:0] shared_up_plain;
  sum_t [NumEntries-1:0] shared_down_plain;

  always_comb begin
    for (int unsigned s = 0; s < NumEntries; s++) begin
      certain_prefix_plain[s] = ((s == 0) ? sum_t'(0) : certain_prefix_plain[s-1])
                              + sum_t'(certain_slot_value[s]);
      shared_up_plain[s]      = ((s == 0) ? sum_t'(0) : shared_up_plain[s-1])
                              + sum_t'({1'b0, shared_slot_up[s]});
      shared_down_plain[s]    = ((s == 0) ? sum_t'(0) : shared_down_plain[s-1])
                              + sum_t'({1'b0, shared_slot_down[s]});
    end
  end

  // Rotated order copy, now and in the next cycle
  logic slot_entry_ok;
  logic slot_entry_next_ok;
  logic heads_next_ok;

  always_comb begin
    int unsigned offset;
    slot_entry_ok      = 1'b1;
    slot_entry_next_ok = 1'b1;
    for (int unsigned g = 0; g < 2; g++) begin
      for (int unsigned s = 0; s < NumEntries; s++) begin
        if (slot_entry_q[g][s] != entry_at[g][s]) slot_entry_ok = 1'b0;
        offset = (int'(head_d[g]) + s) % NumEntries;
        if (slot_entry_d[g][s] != cfg_i.order[offset]) slot_entry_next_ok = 1'b0;
      end
    end
    heads_next_ok = head_d[0] < entry_id_t'(NumEntries) && head_d[1] < entry_id_t'(NumEntries);
  end

  logic prefix_ok;
  logic trees_ok;
  logic gather_ok;
  logic rooms_ok;
  logic [ScanSlots-1:0] check_ok;
  logic urgent_ok;
  logic first_ok;
  logic [ScanSlots-1:0] masked_ok;
  logic sums_ok;

  always_comb begin
    entry_mask_t column;
    entry_id_t   e;
    prefix_ok = 1'b1;
    for (int unsigned s = 0; s < NumEntries; s++) begin
      if (pair_sum(certain_sum[s]) != certain_prefix_plain[s]
          || pair_sum(shared_up_sum[s]) != shared_up_plain[s]
          || pair_sum(shared_down_sum[s]) != shared_down_plain[s]) begin
        prefix_ok = 1'b0;
      end
    end

    trees_ok = pair_sum(certain_total) == total_plain
            && pair_sum(step_upper_pair) == step_upper_plain
            && pair_sum(step_lower_pair) == step_lower_plain;

    sums_ok = 1'b1;
    for (int unsigned s = 0; s < NumEntries; s++) begin
      if (pair_sum(certain_sum[s]) != certain_running[s]
          || pair_sum(shared_up_sum[s]) != shared_up_running[s]
          || pair_sum(shared_down_sum[s]) != shared_down_running[s]) begin
        sums_ok = 1'b0;
      end
    end

    gather_ok = 1'b1;
    for (int unsigned g = 0; g < 2; g++) begin
      for (int unsigned s = 0; s < NumEntries; s++) begin
        for (int unsigned i = 0; i < NumEntries; i++) begin
          if (slot_select[g][s][i] != (entry_at[g][s] == entry_id_t'(i))) gather_ok = 1'b0;
        end
      end
      for (int unsigned i = 0; i < NumEntries; i++) begin
        for (int unsigned s = 0; s < NumEntries; s++) column[s] = slot_select[g][s][i];
        if (column == '0 || (column & (column - 1'b1)) != '0) gather_ok = 1'b0;
      end
    end
    for (int unsigned s = 0; s < NumEntries; s++) begin
      e = entry_at[0][s];
      if (sum_t'(certain_slot_value[s]) != certain_visit[s]) gather_ok = 1'b0;
      if (slot_pending[s] != (pending[e] && !shared_q[e])) gather_ok = 1'b0;
      e = entry_at[1][s];
      if (sum_t'({1'b0, shared_slot_up[s]}) != shared_up_visit[s]) gather_ok = 1'b0;
      if (sum_t'({1'b0, shared_slot_down[s]}) != shared_down_visit[s]) gather_ok = 1'b0;
      if (slot_pending[NumEntries+s] != (pending[e] && shared_q[e])) gather_ok = 1'b0;
    end

    // A negated pair costs 2 in a check, so the rooms read by negated
    // pairs carry + 2.
    rooms_ok = upper_cycle == ((sum_t'(budget.up) < sum_t'(budget.window_up)) ? sum_t'(budget.up)
                                                                         : sum_t'(budget.window_up))
            && lower_margin == ((sum_t'(budget.down) < sum_t'(budget.window_down))
                                ? sum_t'(budget.down) : sum_t'(budget.window_down))
            && pair_sum(upper_window_room)
               == sum_t'(budget.window_up) - max_suffix_i - step_upper_plain + sum_t'(2)
            && pair_sum(lower_window_room)
               == sum_t'(budget.window_down) + min_suffix_i + step_lower_plain
            && pair_sum(upper_cycle_shared) == upper_cycle - total_plain + sum_t'(2)
            && pair_sum(upper_window_shared)
               == sum_t'(budget.window_up) - max_suffix_i - step_upper_plain - total_plain
                  + sum_t'(2)
            && pair_sum(lower_cycle_shared) == lower_margin + total_plain + sum_t'(2)
            && pair_sum(lower_window_shared)
               == sum_t'(budget.window_down) + min_suffix_i + step_lower_plain + total_plain
                  + sum_t'(2);

    for (int unsigned x = 0; x < ScanSlots; x++) begin
      check_ok[x] = slot_over[x] != fits(upper_running[x], lower_running[x]);
    end

    urgent_ok = urgent_pass == fits(urgent_upper_rule, urgent_lower_rule);

    first_ok = accept_scan == (!scan_enable ? '0
                             : urgent       ? (urgent_entry & pending & {NumEntries{urgent_pass}})
                             :                accept_rule);

    for (int unsigned s = 0; s < NumEntries; s++) begin
      masked_ok[s]            = certain_masked[s] == certain_running[s];
      masked_ok[NumEntries+s] = shared_up_masked[s] == shared_up_running[s]
                             && shared_down_masked[s] == shared_down_running[s];
    end
  end


  // ==========================================================================
  // Lemmas
  // ==========================================================================

  // CHECK selects the lemma of a task:
  //   0   prefix networks: each carry-save pair sums to the running sum of
  //       its slot values
  //   1   certain total and step trees equal plain sums
  //   2   gather: slot s of a group holds the entry at position head + s,
  //       each entry sits in one slot of each group, slot values and
  //       pending bits are those of that entry
  //   3   rooms: the per-cycle rooms and the pair sums of the window and
  //       shared rooms are the rules' rooms with their folded constants
  //   4   check of scan slot SLOT is the rules' check of its U and L, from
  //       the prefix and, in the shared group, the certain total T
  //   5   urgent check is the rules' check of the urgent entry
  //   6   first failure and scatter: the queue accepts the pending entries
  //       visited before the first failing visited entry
  //   7   head rule, and the rotated order of the next cycle
  //   8   masked sums of scan slot SLOT: the sums of the group's entries
  //       visited up to the slot, in entry order, equal the running sums
  //   9   scan lemma: what the queue accepts fits the set in use, in case
  //       CASE (first failure certain, shared, none, urgent; 4 for all)
  //   10  rotation: from reset the heads stay positions and slot_entry_q
  //       holds the order copy read from each head
  //   11  slot sums: the prefix pairs of each slot sum to the running sums
  //       of the rules
  //   12  every lemma, asserted concurrently (simulation)
  localparam int unsigned CheckPrefix   = 0;
  localparam int unsigned CheckTrees    = 1;
  localparam int unsigned CheckGather   = 2;
  localparam int unsigned CheckRooms    = 3;
  localparam int unsigned CheckSlot     = 4;
  localparam int unsigned CheckUrgent   = 5;
  localparam int unsigned CheckFirst    = 6;
  localparam int unsigned CheckHead     = 7;
  localparam int unsigned CheckMasked   = 8;
  localparam int unsigned CheckScan     = 9;
  localparam int unsigned CheckRotation = 10;
  localparam int unsigned CheckSums     = 11;
  localparam int unsigned CheckAll      = 12;

  // The side conditions on the queue inputs (the ranges of the extrema and
  // the step, at most one urgent entry) are the antecedent of the lemmas
  // that the simulation asserts under them. The engine checker asserts them
  // on the engine.
  logic scan_fits;
  logic ranged;

  assign scan_fits = !in_range || bypass_i != '0 || accept_scan == '0 || !urgent_one
                  || fits(upper_accepted, lower_accepted);
  assign ranged    = in_range && urgent_one;

  // Every lemma at once, for simulation
  if (CHECK == CheckAll) begin : gen_all
    `BDT_ASSERT(a_scan_order, order_ok)
    `BDT_ASSERT(a_scan_progressive_shared, progressive_ok)
    `BDT_ASSERT(a_scan_heads, heads_ok)
    `BDT_ASSERT(a_scan_rotated, slot_entry_ok)
    `BDT_ASSERT(a_scan_prefix, prefix_ok)
    `BDT_ASSERT(a_scan_trees, trees_ok)
    `BDT_ASSERT(a_scan_gather, gather_ok)
    `BDT_ASSERT(a_scan_sums, sums_ok)
    `BDT_ASSERT(a_scan_rooms, in_range |-> rooms_ok)
    `BDT_ASSERT(a_scan_checks, in_range |-> check_ok == '1)
    `BDT_ASSERT(a_scan_urgent_check, in_range && urgent_one |-> urgent_ok)
    `BDT_ASSERT(a_scan_first, first_ok)
    `BDT_ASSERT(a_scan_head_rule, head_d == head_rule)
    `BDT_ASSERT(a_scan_heads_next, heads_next_ok)
    `BDT_ASSERT(a_scan_rotated_next, slot_entry_next_ok)
    `BDT_ASSERT(a_scan_masked, masked_ok == '1)
    `BDT_ASSERT(a_scan_fits, scan_fits)

    // Cycles in which the scan stopped at a failing entry with an entry
    // accepted before it
    int unsigned stopped_scans;

    always @(posedge clk_i) begin
      if (rst_ni && ranged && !urgent && failing != '0 && accept_scan != '0) begin
        stopped_scans <= stopped_scans + 1;
      end
    end

    initial stopped_scans = 0;
  end else begin : gen_task
    // Lemma CHECK of a task, asserted under the others. The rotation lemma starts from a reset; every other lemma holds in any
    // state.
    logic first_q = 1'b1;

    always @(posedge clk_i) first_q <= 1'b0;

    always_comb begin
      if (CHECK == CheckRotation && first_q) assume (!rst_ni);
    end

    always @(posedge clk_i) begin
      // Side conditions: the order copy is a permutation (budget_order), and
      // the heads and the rotated order hold (budget_rotation, which proves
      // them)
      assume (order_ok);
      assume (progressive_ok);
      if (CHECK != CheckRotation) begin
        assume (heads_ok);
        assume (slot_entry_ok);
      end

      // Assumed lemmas, each proved by its own task
      if (CHECK == CheckRooms || CHECK == CheckSlot || CHECK == CheckUrgent
          || CHECK == CheckScan) begin
        assume (in_range);
        assume (trees_ok);
      end
      if (CHECK == CheckSlot || CHECK == CheckUrgent) begin
        assume (rooms_ok);
      end
      if (CHECK == CheckSlot) assume (sums_ok);
      if (CHECK == CheckSums) begin
        assume (prefix_ok);
        assume (gather_ok);
      end
      if (CHECK == CheckMasked && SLOT % NumEntries != 0) assume (masked_ok[SLOT-1]);
      if (CHECK == CheckScan) begin
        assume (check_ok == '1);
        assume (!urgent_one || urgent_ok);
        assume (first_ok);
        assume (masked_ok == '1);
      end
      if (CHECK == CheckRotation && rst_ni) begin
        assume (!heads_ok || !slot_entry_ok || (heads_next_ok && slot_entry_next_ok));
      end

      if (CHECK == CheckPrefix) assert (prefix_ok);
      if (CHECK == CheckTrees) assert (trees_ok);
      if (CHECK == CheckGather) assert (gather_ok);
      if (CHECK == CheckRooms) assert (rooms_ok);
      if (CHECK == CheckSlot) assert (check_ok[SLOT]);
      if (CHECK == CheckUrgent) assert (!urgent_one || urgent_ok);
      if (CHECK == CheckFirst) assert (first_ok);
      if (CHECK == CheckHead) begin
        assert (head_d == head_rule);
        assert (heads_next_ok);
        assert (slot_entry_next_ok);
      end
      if (CHECK == CheckMasked) assert (masked_ok[SLOT]);
      if (CHECK == CheckScan && (CASE == 4 || scan_case[CASE])) begin
        assert (scan_fits);
      end
      if (CHECK == CheckRotation) begin
        assert (heads_ok);
        assert (slot_entry_ok);
      end
      if (CHECK == CheckSums) assert (sums_ok);
    end
  end

endmodule
