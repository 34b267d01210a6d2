// ============================================================================
// bdt_adm_scan.sv : S1 scan of one domain queue in position order
// ============================================================================

`include "bdt_assert.svh"

module bdt_adm_scan
  import bdt_pkg::*;
#(
    parameter int unsigned                  NUM_ENTRIES         = MaxEntries,
    // Entries of progressive modules, whose steps are charged as a range
    parameter logic        [MaxEntries-1:0] PROGRESSIVE_ENTRIES = '0
) (
    // Clock and reset serve the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Order and weights beyond NUM_ENTRIES are not used.
    input  domain_cfg_t                                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_ENTRIES-1:0]                  candidate_i,
    input  request_t    [NUM_ENTRIES-1:0]                  req_i,
    input  logic        [NUM_ENTRIES-1:0]                  in_flight_i,
    input  logic        [NUM_ENTRIES-1:0]                  shared_i,
    input  logic        [NUM_ENTRIES-1:0]                  urgent_i,
    input  logic                                           frozen_i,
    input  logic                                           fallback_i,
    input  logic                                           hold_i,
    input  sum_t                                           max_suffix_i,
    input  sum_t                                           min_suffix_i,
    input  logic        [NUM_ENTRIES-1:0]                  granted_i,
    input  logic        [NUM_ENTRIES-1:0]                  bypass_i,
    // Registered copies and state of the queue
    input  entry_id_t   [NUM_ENTRIES-1:0]                  order_i,
    input  logic        [NUM_ENTRIES-1:0]                  shared_copy_i,
    input  logic        [NUM_ENTRIES-1:0]                  candidate_copy_i,
    input  entry_id_t   [            1:0]                  head_i,
    input  entry_id_t   [            1:0][NUM_ENTRIES-1:0] slot_entry_i,
    input  dir_e        [NUM_ENTRIES-1:0]                  accept_dir_i,
    // Next state
    output logic        [NUM_ENTRIES-1:0]                  accept_o,
    output dir_e        [NUM_ENTRIES-1:0]                  accept_dir_o,
    output entry_id_t   [            1:0]                  head_o,
    output entry_id_t   [            1:0][NUM_ENTRIES-1:0] slot_entry_o,
    output logic        [NUM_ENTRIES-1:0]                  denied_o,
    output sum_t        [            1:0]                  step_upper_pair_o,
    output sum_t        [            1:0]                  step_lower_pair_o,
    output logic                                           urgent_o,
    output logic                                           requested_o
);

  // ==========================================================================
  // Types
  // ==========================================================================

  // A certain contribution is +w or -w, a shared one a magnitude; every sum
  // is kept as a carry-save pair at the width of a window sum, exact modulo
  // 2**SumWidth.
  localparam int unsigned ValueWidth = WeightWidth + 1;

  typedef logic signed [ValueWidth-1:0] value_t;
  typedef logic signed [WeightWidth+EntryIdWidth:0] scan_sum_t;
  typedef logic [NUM_ENTRIES-1:0] entry_mask_t;

  // The scan visits the certain group, then the shared group, each in
  // queue order from its own head; a slot is one position of one group.
  localparam int unsigned Groups       = 2;
  localparam int unsigned GroupCertain = 0;
  localparam int unsigned GroupShared  = 1;
  localparam int unsigned ScanSlots    = Groups * NUM_ENTRIES;

  localparam entry_mask_t Progressive = PROGRESSIVE_ENTRIES[NUM_ENTRIES-1:0];

  `BDT_ASSERT_INIT(ScanEntriesFit, NUM_ENTRIES >= 1 && NUM_ENTRIES <= MaxEntries)

  entry_mask_t                   accept_d;
  dir_e        [NUM_ENTRIES-1:0] accept_dir_d;
  entry_id_t   [     Groups-1:0] head_d;
  entry_id_t   [Groups-1:0][NUM_ENTRIES-1:0] slot_entry_d;
  entry_mask_t                   denied_d;

  // ==========================================================================
  // Pending entries
  // ==========================================================================

  entry_mask_t requested;
  entry_mask_t pending;
  entry_mask_t urgent_entry;
  logic        urgent;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      requested[e] = candidate_i[e] && req_i[e].valid;
      pending[e]   = requested[e] && !in_flight_i[e];
    end
  end

  assign urgent_entry = candidate_i & urgent_i;
  assign urgent       = |urgent_entry;

  // A cycle whose order, classes or candidates differ from the copies
  // accepts nothing, like a held cycle, so neither the copies nor an
  // urgency taken under an older set are ever used.
  logic order_changed;
  logic scan_enable;

  assign order_changed = (cfg_i.order[NUM_ENTRIES-1:0] != order_i) || (shared_i != shared_copy_i)
                      || (candidate_i != candidate_copy_i);
  assign scan_enable   = !frozen_i && !hold_i && !order_changed;


  // ==========================================================================
  // Entry contributions
  // ==========================================================================

  // -w comes from the configuration, ahead of the requests, so a masked
  // contribution is one AND-OR deep.
  value_t      [NUM_ENTRIES-1:0] weight;
  value_t      [NUM_ENTRIES-1:0] certain_value;
  weight_t     [NUM_ENTRIES-1:0] shared_weight;
  entry_mask_t                   pending_certain;
  entry_mask_t                   pending_shared;
  entry_mask_t                   shared_on;
  scan_sum_t   [NUM_ENTRIES-1:0] upper_step;
  scan_sum_t   [NUM_ENTRIES-1:0] lower_step;

  always_comb begin
    logic on;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      on                 = req_i[e].dir == DirOn;
      weight[e]          = value_t'({1'b0, cfg_i.entry[e].weight});
      pending_certain[e] = pending[e] && !shared_copy_i[e];
      pending_shared[e]  = pending[e] && shared_copy_i[e];
      shared_on[e]       = pending_shared[e] && on;

      certain_value[e]   = ({ValueWidth{pending_certain[e] && on}} & weight[e])
                         | ({ValueWidth{pending_certain[e] && !on}} & -weight[e]);
      shared_weight[e]   = {WeightWidth{pending_shared[e]}} & cfg_i.entry[e].weight;

      upper_step[e]      = scan_sum_t'(certain_value[e])
                         | (shared_on[e] ? scan_sum_t'(weight[e]) : '0);
      lower_step[e]      = scan_sum_t'(certain_value[e])
                         | ((pending_shared[e] && !on) ? -scan_sum_t'(weight[e]) : '0);
    end
  end

  // ==========================================================================
  // Upper and lower steps of S2 and certain total
  // ==========================================================================

  // The steps S2 makes in this cycle are fixed by registers: the grant comes
  // from the accept registers of every domain and the registered freeze,
  // and its sign from accept_dir_i. A progressive entry moves only the upper
  // step when ON and only the lower step when OFF.
  value_t    [NUM_ENTRIES-1:0] step_upper_operand;
  value_t    [NUM_ENTRIES-1:0] step_lower_operand;
  sum_pair_t                   step_upper_pair;
  sum_pair_t                   step_lower_pair;

  always_comb begin
    logic on;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      on                    = accept_dir_i[e] == DirOn;
      step_upper_operand[e] = {ValueWidth{granted_i[e] && (on || !Progressive[e])}}
                            & (on ? weight[e] : -weight[e]);
      step_lower_operand[e] = {ValueWidth{granted_i[e] && (!on || !Progressive[e])}}
                            & (on ? weight[e] : -weight[e]);
    end
  end

  bdt_adm_csa_tree #(
      .OPERANDS(NUM_ENTRIES),
      .WIDTH   (ValueWidth)
  ) u_step_upper_tree (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .operand_i(step_upper_operand),
      .pair_o   (step_upper_pair)
  );

  bdt_adm_csa_tree #(
      .OPERANDS(NUM_ENTRIES),
      .WIDTH   (ValueWidth)
  ) u_step_lower_tree (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .operand_i(step_lower_operand),
      .pair_o   (step_lower_pair)
  );

  // Total T of the pending certain entries, which every shared slot adds
  // because the certain group is scanned first
  sum_pair_t certain_total;

  bdt_adm_csa_tree #(
      .OPERANDS(NUM_ENTRIES),
      .WIDTH   (ValueWidth)
  ) u_certain_tree (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .operand_i(certain_value),
      .pair_o   (certain_total)
  );

  // ==========================================================================
  // Rooms
  // ==========================================================================

  // True when a + b + c + d is not negative; the only carry chain of a check
  function automatic logic fits(input sum_t a, input sum_t b, input sum_t c, input sum_t d);
    sum_pair_t pair;
    sum_t      total;
    pair  = compress(a, b, c, d);
    total = pair[0] + pair[1];
    return !total[SumWidth-1];
  endfunction

  // U + max(0, hU + maxE) <= window_up splits into U <= window_up and
  // U + hU + maxE <= window_up, because the windows that hold the new step
  // may leave hU out. The first joins the per-cycle budget in a room taken
  // from the configuration; the second keeps the step hU in carry-save form
  // into every compare. The lower side mirrors it with hL, and shared slots take
  // the rooms less the certain total T. A pair is negated as ~a + ~b + 2,
  // and each room carries the 2 that the negated sum of its slot needs.
  budget_set_t budget;
  sum_t        upper_cycle;
  sum_t        lower_margin;
  sum_t        upper_base;
  sum_t        lower_base;

  always_comb begin
    budget       = fallback_i ? cfg_i.fallback : cfg_i.normal;
    upper_cycle  = (budget.window_up < window_budget_t'(budget.up)) ? sum_t'(budget.window_up)
                                                                    : sum_t'(budget.up);
    lower_margin = (budget.window_down < window_budget_t'(budget.down)) ?
        sum_t'(budget.window_down) : sum_t'(budget.down);
    upper_base   = sum_t'(budget.window_up) - max_suffix_i;
    lower_base   = sum_t'(budget.window_down) + min_suffix_i;
  end

  // Certain rooms: window_up - maxE - hU + 2 and window_down + minE + hL.
  // Shared rooms: the per-cycle and window rooms less T, each + 2.
  sum_pair_t upper_window_room;
  sum_pair_t lower_window_room;
  sum_pair_t upper_cycle_shared;
  sum_pair_t upper_window_shared;
  sum_pair_t lower_cycle_shared;
  sum_pair_t lower_window_shared;

  always_comb begin
    sum_pair_t upper_step_room;
    sum_pair_t lower_step_room;
    upper_window_room   = carry_save(upper_base + sum_t'(4), ~step_upper_pair[0],
                                     ~step_upper_pair[1]);
    lower_window_room   = carry_save(lower_base, step_lower_pair[0], step_lower_pair[1]);
    upper_step_room     = carry_save(upper_base + sum_t'(6), ~step_upper_pair[0],
                                     ~step_upper_pair[1]);
    lower_step_room     = carry_save(lower_base + sum_t'(2), step_lower_pair[0],
                                     step_lower_pair[1]);
    upper_cycle_shared  = carry_save(upper_cycle + sum_t'(4), ~certain_total[0],
                                     ~certain_total[1]);
    upper_window_shared = compress(upper_step_room[0], upper_step_room[1], ~certain_total[0],
                                   ~certain_total[1]);
    lower_cycle_shared  = carry_save(lower_margin + sum_t'(2), certain_total[0],
                                     certain_total[1]);
    lower_window_shared = compress(lower_step_room[0], lower_step_room[1], certain_total[0],
                                   certain_total[1]);
  end

  // ==========================================================================
  // Gather
  // ==========================================================================

  typedef logic [EntryIdWidth:0] wide_position_t;

  localparam wide_position_t QueueLength = wide_position_t'(NUM_ENTRIES);

  function automatic entry_id_t wrap_position(input entry_id_t head, input wide_position_t offset);
    wide_position_t sum;
    sum = {1'b0, head} + offset;
    return (sum >= QueueLength) ? entry_id_t'(sum - QueueLength) : entry_id_t'(sum);
  endfunction

  // Slot s of a group is queue position head + s, wrapping once.
  entry_id_t   [Groups-1:0][NUM_ENTRIES-1:0] slot_position;
  entry_mask_t [Groups-1:0][NUM_ENTRIES-1:0] slot_select;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      for (int unsigned s = 0; s < NUM_ENTRIES; s++) begin
        slot_position[g][s] = wrap_position(head_i[g], wide_position_t'(s));
        for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
          slot_select[g][s][e] = slot_entry_i[g][s] == entry_id_t'(e);
        end
      end
    end
  end

  value_t      [NUM_ENTRIES-1:0] certain_slot_value;
  weight_t     [NUM_ENTRIES-1:0] shared_slot_weight;
  weight_t     [NUM_ENTRIES-1:0] shared_slot_up;
  weight_t     [NUM_ENTRIES-1:0] shared_slot_down;
  entry_mask_t                   certain_slot_pending;
  entry_mask_t                   shared_slot_pending;
  entry_mask_t                   shared_slot_on;

  always_comb begin
    for (int unsigned s = 0; s < NUM_ENTRIES; s++) begin
      certain_slot_value[s]   = '0;
      shared_slot_weight[s]   = '0;
      certain_slot_pending[s] = |(slot_select[GroupCertain][s] & pending_certain);
      shared_slot_pending[s]  = |(slot_select[GroupShared][s] & pending_shared);
      shared_slot_on[s]       = |(slot_select[GroupShared][s] & shared_on);
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        certain_slot_value[s] |= {ValueWidth{slot_select[GroupCertain][s][e]}} & certain_value[e];
        shared_slot_weight[s] |= {WeightWidth{slot_select[GroupShared][s][e]}} & shared_weight[e];
      end
      shared_slot_up[s]   = {WeightWidth{shared_slot_on[s]}} & shared_slot_weight[s];
      shared_slot_down[s] = {WeightWidth{!shared_slot_on[s]}} & shared_slot_weight[s];
    end
  end

  // ==========================================================================
  // Prefix sums
  // ==========================================================================

  sum_pair_t [NUM_ENTRIES-1:0] certain_sum;
  sum_pair_t [NUM_ENTRIES-1:0] shared_up_sum;
  sum_pair_t [NUM_ENTRIES-1:0] shared_down_sum;

  bdt_adm_prefix #(
      .COUNT (NUM_ENTRIES),
      .WIDTH (ValueWidth),
      .SIGNED(1'b1)
  ) u_certain_prefix (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (certain_slot_value),
      .prefix_o(certain_sum)
  );

  bdt_adm_prefix #(
      .COUNT (NUM_ENTRIES),
      .WIDTH (WeightWidth),
      .SIGNED(1'b0)
  ) u_shared_up_prefix (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (shared_slot_up),
      .prefix_o(shared_up_sum)
  );

  bdt_adm_prefix #(
      .COUNT (NUM_ENTRIES),
      .WIDTH (WeightWidth),
      .SIGNED(1'b0)
  ) u_shared_down_prefix (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (shared_slot_down),
      .prefix_o(shared_down_sum)
  );

  // ==========================================================================
  // Checks and first failure
  // ==========================================================================

  // Scan slot x is certain slot x below NUM_ENTRIES and shared slot
  // x - NUM_ENTRIES above.
  typedef logic [ScanSlots-1:0] scan_mask_t;

  // Inclusive OR over the slots up to each one, as a Sklansky network
  function automatic scan_mask_t running_or(input scan_mask_t bits);
    scan_mask_t result;
    result = bits;
    for (int unsigned l = 0; (1 << l) < ScanSlots; l++) begin
      for (int unsigned i = 0; i < ScanSlots; i++) begin
        if (((i >> l) & 1) == 1) result[i] = result[i] | result[((i>>l)<<l)-1];
      end
    end
    return result;
  endfunction

  logic [ScanSlots-1:0] slot_pending;
  logic [ScanSlots-1:0] slot_over;
  logic [ScanSlots-1:0] slot_fail;
  logic [ScanSlots-1:0] failed_before;
  logic [ScanSlots-1:0] slot_accept;
  logic [ScanSlots-1:0] slot_stop;

  always_comb begin
    sum_t [1:0] certain;
    sum_t [1:0] shared_up;
    sum_t [1:0] shared_down;
    for (int unsigned s = 0; s < NUM_ENTRIES; s++) begin
      certain     = certain_sum[s];
      shared_up   = shared_up_sum[s];
      shared_down = shared_down_sum[s];
      slot_over[s] = !fits(upper_cycle + sum_t'(2), ~certain[0], ~certain[1], '0)
                  || !fits(upper_window_room[0], upper_window_room[1], ~certain[0], ~certain[1])
                  || !fits(certain[0], certain[1], lower_margin, '0)
                  || !fits(certain[0], certain[1], lower_window_room[0], lower_window_room[1]);
      slot_over[NUM_ENTRIES+s] =
          !fits(upper_cycle_shared[0], upper_cycle_shared[1], ~shared_up[0], ~shared_up[1])
          || !fits(upper_window_shared[0], upper_window_shared[1], ~shared_up[0], ~shared_up[1])
          || !fits(lower_cycle_shared[0], lower_cycle_shared[1], ~shared_down[0], ~shared_down[1])
          || !fits(lower_window_shared[0], lower_window_shared[1], ~shared_down[0],
                   ~shared_down[1]);
    end
    slot_pending  = {shared_slot_pending, certain_slot_pending};
    slot_fail     = slot_pending & slot_over;
    failed_before = running_or(slot_fail) << 1;
    slot_accept   = slot_pending & ~slot_over & ~failed_before;
    slot_stop   = slot_fail & ~failed_before;
  end

  // ==========================================================================
  // Scatter
  // ==========================================================================

  entry_mask_t accept_normal;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      accept_normal[e] = 1'b0;
      for (int unsigned s = 0; s < NUM_ENTRIES; s++) begin
        accept_normal[e] |= (slot_select[GroupCertain][s][e] && slot_accept[s])
                         || (slot_select[GroupShared][s][e] && slot_accept[NUM_ENTRIES+s]);
      end
    end
  end

  // ==========================================================================
  // Urgent entry
  // ==========================================================================

  // The urgent entry is checked alone against the same rooms, in parallel
  // with the scan.
  scan_sum_t urgent_upper;
  scan_sum_t urgent_lower;
  logic      urgent_pass;

  always_comb begin
    sum_t upper;
    sum_t lower;
    urgent_upper = '0;
    urgent_lower = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      urgent_upper |= urgent_entry[e] ? upper_step[e] : '0;
      urgent_lower |= urgent_entry[e] ? lower_step[e] : '0;
    end
    upper       = sum_t'(urgent_upper);
    lower       = sum_t'(urgent_lower);
    urgent_pass = fits(upper_cycle, ~upper, sum_t'(1), '0)
               && fits(upper_window_room[0], upper_window_room[1], ~upper, '1)
               && fits(lower, lower_margin, '0, '0)
               && fits(lower, lower_window_room[0], lower_window_room[1], '0);
  end

  // ==========================================================================
  // Accept
  // ==========================================================================

  entry_mask_t accept_scan;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      accept_scan[e] = scan_enable && (urgent ? (urgent_entry[e] && pending[e] && urgent_pass)
                                              : accept_normal[e]);
      accept_dir_d[e] = bypass_i[e] ? DirOn : req_i[e].dir;
    end
  end

  assign accept_d = accept_scan | bypass_i;
  assign denied_d = pending & ~accept_scan;

  // ==========================================================================
  // Head update
  // ==========================================================================

  // A head moves to its group's stop slot, else past the group's last
  // pending slot when the whole group was accepted; the shared group is not
  // reached when the certain group stops. The move is a one-hot rotation,
  // which turns the rotated order as well, so slot_entry_i follows the head
  // without another decode.
  entry_mask_t [Groups-1:0] slot_last;
  logic        [Groups-1:0] group_stop;
  logic        [Groups-1:0] group_accepted;
  entry_mask_t [Groups-1:0] move;
  logic                     head_update;

  assign head_update = scan_enable && !urgent;

  always_comb begin
    entry_mask_t [Groups-1:0] group_pending;
    entry_mask_t [Groups-1:0] group_slot_stop;
    group_pending   = {shared_slot_pending, certain_slot_pending};
    group_slot_stop = {slot_stop[ScanSlots-1:NUM_ENTRIES], slot_stop[NUM_ENTRIES-1:0]};
    group_accepted[GroupCertain] = |pending_certain;
    group_accepted[GroupShared]  = |pending_shared && !(|group_slot_stop[GroupCertain]);
    for (int unsigned g = 0; g < Groups; g++) begin
      group_stop[g] = |group_slot_stop[g];
      for (int unsigned s = 0; s < NUM_ENTRIES; s++) begin
        slot_last[g][s] = group_pending[g][s] && ((group_pending[g] >> s) == entry_mask_t'(1));
      end
      // A move by k slots: to the stop slot k, or past the last slot k - 1
      move[g] = '0;
      if (!head_update) move[g][0] = 1'b1;
      else if (group_stop[g]) move[g] = group_slot_stop[g];
      else if (group_accepted[g]) begin
        for (int unsigned k = 0; k < NUM_ENTRIES; k++) begin
          move[g][k] = slot_last[g][(k+NUM_ENTRIES-1)%NUM_ENTRIES];
        end
      end else move[g][0] = 1'b1;
    end
  end

  // Order copy rotated to the heads of the next cycle. A changed order holds
  // the heads, so the new order is rotated by the present heads.
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      head_d[g] = '0;
      for (int unsigned k = 0; k < NUM_ENTRIES; k++) begin
        head_d[g] |= move[g][k] ? slot_position[g][k] : '0;
      end
      for (int unsigned s = 0; s < NUM_ENTRIES; s++) begin
        slot_entry_d[g][s] = '0;
        if (order_changed) begin
          for (int unsigned p = 0; p < NUM_ENTRIES; p++) begin
            slot_entry_d[g][s] |= (slot_position[g][s] == entry_id_t'(p)) ? cfg_i.order[p] : '0;
          end
        end else begin
          for (int unsigned k = 0; k < NUM_ENTRIES; k++) begin
            slot_entry_d[g][s] |= move[g][k] ? slot_entry_i[g][(s+k)%NUM_ENTRIES] : '0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign accept_o     = accept_d;
  assign accept_dir_o = accept_dir_d;
  assign head_o            = head_d;
  assign slot_entry_o      = slot_entry_d;
  assign denied_o          = denied_d;
  assign step_upper_pair_o = step_upper_pair;
  assign step_lower_pair_o = step_lower_pair;
  assign urgent_o          = urgent;
  assign requested_o       = |requested;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT(AcceptOnlyPending, (accept_scan & ~pending) == '0)
  `BDT_ASSERT(AcceptNotInFlight, (accept_d & in_flight_i) == '0)
  `BDT_ASSERT(NoAcceptWhileHold, !hold_i || accept_d == '0)
  `BDT_ASSERT(NoAcceptWhileFrozen, !frozen_i || accept_d == '0)
  `BDT_ASSERT(OneStop, $onehot0(slot_stop))
  `BDT_ASSERT(OneUrgent, !scan_enable || $onehot0(urgent_entry))
  `BDT_ASSERT(BypassAlone, !(|bypass_i) || ($onehot(bypass_i) && accept_scan == '0 && !(|requested)))
  `BDT_ASSERT(ProgressiveShared, (Progressive & ~(shared_i & shared_copy_i)) == '0)
  `BDT_ASSERT(HeadsInRange,
              head_i[GroupCertain] < entry_id_t'(NUM_ENTRIES)
              && head_i[GroupShared] < entry_id_t'(NUM_ENTRIES))

  // Each entry sits in exactly one slot of each group while the order copy
  // is a permutation, which the commit rules guarantee.
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_slot_check
    entry_mask_t certain_column;
    entry_mask_t shared_column;

    for (genvar s = 0; s < NUM_ENTRIES; s++) begin : g_column
      assign certain_column[s] = slot_select[GroupCertain][s][e];
      assign shared_column[s]  = slot_select[GroupShared][s][e];
    end

    `BDT_ASSERT(EntryInOneSlot, $onehot(certain_column) && $onehot(shared_column))
  end

  // The rotated copy holds the order copy read from each head
  for (genvar g = 0; g < Groups; g++) begin : g_rotation_check
    for (genvar s = 0; s < NUM_ENTRIES; s++) begin : g_slot
      `BDT_ASSERT(SlotEntryMatchesOrder, slot_entry_i[g][s] == order_i[slot_position[g][s]])
    end
  end

`ifndef SYNTHESIS
  // Reference scan, visiting the entries one at a time with plain sums as
  // the admission rules state them
  entry_mask_t            reference_accept;
  entry_id_t   [Groups-1:0] reference_head;

  always_comb begin
    sum_t        upper;
    sum_t        lower;
    sum_t        step_upper;
    sum_t        step_lower;
    sum_t        upper_suffix;
    sum_t        lower_suffix;
    logic        stopped;
    entry_id_t   position;
    entry_id_t   entry;
    logic        passes;
    entry_id_t   last_after;
    logic        visited;

    position = '0;
    entry    = '0;
    passes   = 1'b0;
    step_upper = '0;
    step_lower = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      if (granted_i[e] && accept_dir_i[e] == DirOn) begin
        step_upper += sum_t'(cfg_i.entry[e].weight);
        if (!Progressive[e]) step_lower += sum_t'(cfg_i.entry[e].weight);
      end else if (granted_i[e]) begin
        step_lower -= sum_t'(cfg_i.entry[e].weight);
        if (!Progressive[e]) step_upper -= sum_t'(cfg_i.entry[e].weight);
      end
    end
    upper_suffix = (step_upper + max_suffix_i > sum_t'(0)) ? step_upper + max_suffix_i : '0;
    lower_suffix = (step_lower + min_suffix_i < sum_t'(0)) ? step_lower + min_suffix_i : '0;

    reference_accept = '0;
    reference_head   = head_i;
    upper            = '0;
    lower            = '0;
    stopped          = 1'b0;
    for (int unsigned g = 0; g < Groups; g++) begin
      last_after = head_i[g];
      visited    = 1'b0;
      for (int unsigned s = 0; s < NUM_ENTRIES; s++) begin
        position = wrap_position(head_i[g], wide_position_t'(s));
        entry    = order_i[position];
        if (!stopped && pending[entry] && (shared_copy_i[entry] == (g == GroupShared))) begin
          upper = upper + sum_t'(upper_step[entry]);
          lower = lower + sum_t'(lower_step[entry]);
          passes  = upper <= sum_t'(budget.up) && lower >= -sum_t'(budget.down)
               && upper + upper_suffix <= sum_t'(budget.window_up)
               && lower + lower_suffix >= -sum_t'(budget.window_down);
          if (passes) begin
            reference_accept[entry] = 1'b1;
            last_after              = wrap_position(position, wide_position_t'(1));
            visited                 = 1'b1;
          end else begin
            stopped           = 1'b1;
            reference_head[g] = position;
            visited           = 1'b0;
          end
        end
      end
      if (visited) reference_head[g] = last_after;
    end

    if (!scan_enable) begin
      reference_accept = '0;
      reference_head   = head_i;
    end else if (urgent) begin
      upper = sum_t'(urgent_upper);
      lower = sum_t'(urgent_lower);
      passes  = upper <= sum_t'(budget.up) && lower >= -sum_t'(budget.down)
           && upper + upper_suffix <= sum_t'(budget.window_up)
           && lower + lower_suffix >= -sum_t'(budget.window_down);
      reference_accept = (passes ? urgent_entry & pending : '0);
      reference_head   = head_i;
    end
  end

  `BDT_ASSERT(ScanMatchesRules, accept_scan == reference_accept && head_d == reference_head)
`endif

endmodule
