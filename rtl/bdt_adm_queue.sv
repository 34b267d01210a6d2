// ============================================================================
// bdt_adm_queue.sv : per-domain S1 scan, budget checks and heads
// ============================================================================

`include "bdt_assert.svh"

module bdt_adm_queue
  import bdt_pkg::*;
#(
    parameter int unsigned                  NUM_ENTRIES     = MaxEntries,
    // Scan-order copies after reset; bdt_admission derives them from its
    // reset configuration.
    parameter entry_id_t   [MaxEntries-1:0] RESET_ORDER     = DefaultConfig.domain[0].order,
    parameter logic        [MaxEntries-1:0] RESET_CANDIDATE = '0,
    parameter logic        [MaxEntries-1:0] RESET_SHARED    = '0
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
    input  logic        [NUM_ENTRIES-1:0] granted_i,
    input  logic        [NUM_ENTRIES-1:0] bypass_i,
    output logic        [NUM_ENTRIES-1:0] accept_o,
    output sum_t        [            1:0] step_pair_o,
    output sum_t                          step_o,
    output logic                          urgent_o,
    output logic                          requested_o,
    output logic                          accepted_o,
    output logic        [ EntryIdWidth:0] denied_o
);

  // ==========================================================================
  // Types
  // ==========================================================================

  // A certain sum holds at most NUM_ENTRIES weights of either sign, a shared
  // sum at most NUM_ENTRIES weights of one sign, kept as a magnitude.
  localparam int unsigned ScanWidth  = WeightWidth + EntryIdWidth + 1;
  localparam int unsigned ShareWidth = WeightWidth + EntryIdWidth;

  typedef logic signed [ScanWidth-1:0] scan_sum_t;
  typedef logic [ShareWidth-1:0] share_sum_t;
  typedef logic [NUM_ENTRIES-1:0] entry_mask_t;
  typedef sum_t [1:0] sum_pair_t;

  // The scan visits the certain group, then the shared group, each in
  // queue order from its own head; a slot is one position of one group.
  localparam int unsigned Groups       = 2;
  localparam int unsigned GroupCertain = 0;
  localparam int unsigned GroupShared  = 1;
  localparam int unsigned ScanSlots    = Groups * NUM_ENTRIES;

  `BDT_ASSERT_INIT(QueueEntriesFit, NUM_ENTRIES >= 1 && NUM_ENTRIES <= MaxEntries)

  // ==========================================================================
  // Registers
  // ==========================================================================

  // accept_dir_q keeps the direction each entry was accepted in, which is
  // the sign of the entry's step if S2 grants it.
  entry_mask_t accept_q, accept_d;
  dir_e        [NUM_ENTRIES-1:0] accept_dir_q, accept_dir_d;
  entry_id_t   [     Groups-1:0] head_q, head_d;
  entry_mask_t denied_q, denied_d;

  // Copies of the queue order and entry classes, loaded every cycle, keep
  // the configuration decode off the scan path.
  entry_id_t   [NUM_ENTRIES-1:0] order_q;
  entry_mask_t                   shared_q;
  entry_mask_t                   candidate_q;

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

  assign order_changed = (cfg_i.order[NUM_ENTRIES-1:0] != order_q) || (shared_i != shared_q)
                      || (candidate_i != candidate_q);
  assign scan_enable   = !frozen_i && !hold_i && !order_changed;

  // ==========================================================================
  // Entry contributions
  // ==========================================================================

  // -w comes from the configuration, ahead of the requests, so a masked
  // contribution is one AND-OR deep.
  scan_sum_t  [NUM_ENTRIES-1:0] weight;
  scan_sum_t  [NUM_ENTRIES-1:0] negative_weight;
  scan_sum_t  [NUM_ENTRIES-1:0] upper_step;
  scan_sum_t  [NUM_ENTRIES-1:0] lower_step;
  scan_sum_t  [NUM_ENTRIES-1:0] certain_value;
  share_sum_t [NUM_ENTRIES-1:0] shared_up_value;
  share_sum_t [NUM_ENTRIES-1:0] shared_down_value;
  entry_mask_t                  pending_certain;
  entry_mask_t                  pending_shared;

  always_comb begin
    logic on;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      on                   = req_i[e].dir == DirOn;
      weight[e]            = scan_sum_t'(cfg_i.entry[e].weight);
      negative_weight[e]   = -weight[e];
      pending_certain[e]   = pending[e] && !shared_q[e];
      pending_shared[e]    = pending[e] && shared_q[e];

      certain_value[e]     = ({ScanWidth{pending_certain[e] && on}} & weight[e])
                           | ({ScanWidth{pending_certain[e] && !on}} & negative_weight[e]);
      shared_up_value[e]   = {ShareWidth{pending_shared[e] && on}}
                           & share_sum_t'(cfg_i.entry[e].weight);
      shared_down_value[e] = {ShareWidth{pending_shared[e] && !on}}
                           & share_sum_t'(cfg_i.entry[e].weight);

      upper_step[e]        = certain_value[e] | scan_sum_t'(shared_up_value[e]);
      lower_step[e]        = certain_value[e] | -scan_sum_t'(shared_down_value[e]);
    end
  end

  // ==========================================================================
  // Exact step of S2
  // ==========================================================================

  // The step S2 makes in this cycle is fixed by registers: the grant comes
  // from the accept registers of every domain and the registered freeze,
  // and its sign from accept_dir_q.
  sum_t      [NUM_ENTRIES-1:0] step_operand;
  sum_pair_t                   step_pair;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      step_operand[e] = {SumWidth{granted_i[e]}}
                      & ((accept_dir_q[e] == DirOn) ? sum_t'(weight[e])
                                                    : sum_t'(negative_weight[e]));
    end
  end

  bdt_adm_csa_tree #(
      .OPERANDS(NUM_ENTRIES)
  ) u_step_tree (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .operand_i(step_operand),
      .pair_o   (step_pair)
  );

  // Total of the pending certain entries, which a shared slot adds because
  // every certain entry is scanned first
  sum_t      [NUM_ENTRIES-1:0] certain_operand;
  sum_pair_t                   certain_total;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) certain_operand[e] = sum_t'(certain_value[e]);
  end

  bdt_adm_csa_tree #(
      .OPERANDS(NUM_ENTRIES)
  ) u_certain_tree (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .operand_i(certain_operand),
      .pair_o   (certain_total)
  );

  // ==========================================================================
  // Rooms
  // ==========================================================================

  // U + max(0, h + maxE) <= window_up splits into U <= window_up and
  // U + h + maxE <= window_up, because the windows that hold the new step
  // may leave h out. The first joins the per-cycle budget, the second takes
  // the step h. The lower side mirrors it. Shared slots compare their own
  // prefix with the rooms less the certain total T. Pairs are negated as
  // ~a + ~b + 2, the constant folded into the early operand.
  budget_set_t budget;
  sum_t        upper_cycle;
  sum_t        lower_cycle;
  sum_t        upper_base;
  sum_t        lower_base;
  sum_t        lower_cycle_margin;
  sum_t        upper_cycle_base;

  always_comb begin
    budget             = fallback_i ? cfg_i.fallback : cfg_i.normal;
    upper_cycle        = (budget.window_up < window_budget_t'(budget.up)) ?
        sum_t'(budget.window_up) : sum_t'(budget.up);
    lower_cycle_margin = (budget.window_down < window_budget_t'(budget.down)) ?
        sum_t'(budget.window_down) : sum_t'(budget.down);
    lower_cycle        = -lower_cycle_margin;
    upper_cycle_base   = upper_cycle + sum_t'(2);
    upper_base         = sum_t'(budget.window_up) - max_suffix_i;
    lower_base         = sum_t'(budget.window_down) + min_suffix_i;
  end

  // Window rooms: window_up - maxE - h, -window_down - minE - h, and the
  // shared rooms of both sides
  localparam int unsigned RoomUpperWindow       = 0;
  localparam int unsigned RoomUpperCycleShared  = 1;
  localparam int unsigned RoomUpperWindowShared = 2;
  localparam int unsigned RoomLowerWindow       = 3;
  localparam int unsigned RoomLowerCycleShared  = 4;
  localparam int unsigned RoomLowerWindowShared = 5;
  localparam int unsigned Rooms                 = 6;

  sum_t [Rooms-1:0][4:0] room_operand;
  sum_t [Rooms-1:0]      room;

  always_comb begin
    room_operand = '0;
    room_operand[RoomUpperWindow] = {
      sum_t'(0), sum_t'(0), ~step_pair[1], ~step_pair[0], upper_base + sum_t'(2)
    };
    room_operand[RoomUpperCycleShared] = {
      sum_t'(0), sum_t'(0), ~certain_total[1], ~certain_total[0], upper_cycle_base
    };
    room_operand[RoomUpperWindowShared] = {
      ~certain_total[1], ~certain_total[0], ~step_pair[1], ~step_pair[0], upper_base + sum_t'(4)
    };
    room_operand[RoomLowerWindow] = {
      sum_t'(0), sum_t'(0), ~step_pair[1], ~step_pair[0], sum_t'(2) - lower_base
    };
    room_operand[RoomLowerCycleShared] = {
      sum_t'(0), sum_t'(0), certain_total[1], certain_total[0], lower_cycle_margin
    };
    room_operand[RoomLowerWindowShared] = {
      certain_total[1], certain_total[0], step_pair[1], step_pair[0], lower_base
    };
  end

  for (genvar r = 0; r < Rooms; r++) begin : g_room
    sum_pair_t room_pair;

    bdt_adm_csa_tree #(
        .OPERANDS(5)
    ) u_room_tree (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .operand_i(room_operand[r]),
        .pair_o   (room_pair)
    );

    assign room[r] = room_pair[0] + room_pair[1];
  end

  // Tighter of the per-cycle and window rooms. Certain slots compare their
  // sum s with upper_room >= s >= lower_room; shared slots compare their
  // magnitudes with shared_upper_room and shared_lower_room.
  sum_t upper_room;
  sum_t lower_room;
  sum_t shared_upper_room;
  sum_t shared_lower_room;

  always_comb begin
    upper_room = (room[RoomUpperWindow] < upper_cycle) ? room[RoomUpperWindow] : upper_cycle;
    lower_room = (room[RoomLowerWindow] > lower_cycle) ? room[RoomLowerWindow] : lower_cycle;
    shared_upper_room = (room[RoomUpperWindowShared] < room[RoomUpperCycleShared]) ?
        room[RoomUpperWindowShared] : room[RoomUpperCycleShared];
    shared_lower_room = (room[RoomLowerWindowShared] < room[RoomLowerCycleShared]) ?
        room[RoomLowerWindowShared] : room[RoomLowerCycleShared];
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

  // Slot s of a group is queue position head + s, wrapping once. Every
  // select comes from registers, ahead of the requests.
  entry_id_t   [Groups-1:0][NUM_ENTRIES-1:0] slot_position;
  entry_id_t   [Groups-1:0][NUM_ENTRIES-1:0] slot_next;
  entry_id_t   [Groups-1:0][NUM_ENTRIES-1:0] slot_entry;
  entry_mask_t [Groups-1:0][NUM_ENTRIES-1:0] slot_select;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      for (int unsigned s = 0; s < NUM_ENTRIES; s++) begin
        slot_position[g][s] = wrap_position(head_q[g], wide_position_t'(s));
        slot_next[g][s]     = wrap_position(head_q[g], wide_position_t'(s + 1));
        slot_entry[g][s]    = '0;
        for (int unsigned p = 0; p < NUM_ENTRIES; p++) begin
          slot_entry[g][s] |= (slot_position[g][s] == entry_id_t'(p)) ? order_q[p] : '0;
        end
        for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
          slot_select[g][s][e] = slot_entry[g][s] == entry_id_t'(e);
        end
      end
    end
  end

  scan_sum_t  [NUM_ENTRIES-1:0] certain_slot_value;
  share_sum_t [NUM_ENTRIES-1:0] shared_slot_up;
  share_sum_t [NUM_ENTRIES-1:0] shared_slot_down;
  entry_mask_t                  certain_slot_pending;
  entry_mask_t                  shared_slot_pending;

  always_comb begin
    for (int unsigned s = 0; s < NUM_ENTRIES; s++) begin
      certain_slot_value[s]   = '0;
      shared_slot_up[s]       = '0;
      shared_slot_down[s]     = '0;
      certain_slot_pending[s] = |(slot_select[GroupCertain][s] & pending_certain);
      shared_slot_pending[s]  = |(slot_select[GroupShared][s] & pending_shared);
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        certain_slot_value[s] |= {ScanWidth{slot_select[GroupCertain][s][e]}} & certain_value[e];
        shared_slot_up[s]     |= {ShareWidth{slot_select[GroupShared][s][e]}} & shared_up_value[e];
        shared_slot_down[s] |= {ShareWidth{slot_select[GroupShared][s][e]}} & shared_down_value[e];
      end
    end
  end

  // ==========================================================================
  // Prefix sums
  // ==========================================================================

  scan_sum_t  [NUM_ENTRIES-1:0] certain_sum;
  share_sum_t [NUM_ENTRIES-1:0] shared_up_sum;
  share_sum_t [NUM_ENTRIES-1:0] shared_down_sum;

  bdt_adm_prefix #(
      .COUNT(NUM_ENTRIES),
      .WIDTH(ScanWidth)
  ) u_certain_prefix (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (certain_slot_value),
      .prefix_o(certain_sum)
  );

  bdt_adm_prefix #(
      .COUNT(NUM_ENTRIES),
      .WIDTH(ShareWidth)
  ) u_shared_up_prefix (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (shared_slot_up),
      .prefix_o(shared_up_sum)
  );

  bdt_adm_prefix #(
      .COUNT(NUM_ENTRIES),
      .WIDTH(ShareWidth)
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
  logic [ScanSlots-1:0] slot_pending;
  logic [ScanSlots-1:0] slot_over;
  logic [ScanSlots-1:0] slot_fail;
  logic [ScanSlots-1:0] failed_before;
  logic [ScanSlots-1:0] slot_accept;
  logic [ScanSlots-1:0] slot_stop;

  always_comb begin
    for (int unsigned s = 0; s < NUM_ENTRIES; s++) begin
      slot_over[s]             = (sum_t'(certain_sum[s]) > upper_room)
                              || (sum_t'(certain_sum[s]) < lower_room);
      slot_over[NUM_ENTRIES+s] = (sum_t'({1'b0, shared_up_sum[s]}) > shared_upper_room)
                              || (sum_t'({1'b0, shared_down_sum[s]}) > shared_lower_room);
    end
    slot_pending = {shared_slot_pending, certain_slot_pending};
    slot_fail    = slot_pending & slot_over;
    for (int unsigned x = 0; x < ScanSlots; x++) begin
      failed_before[x] = |(slot_fail & ((ScanSlots)'(1) << x) - (ScanSlots)'(1));
    end
    slot_accept = slot_pending & ~slot_over & ~failed_before;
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
    urgent_upper = '0;
    urgent_lower = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      urgent_upper |= urgent_entry[e] ? upper_step[e] : '0;
      urgent_lower |= urgent_entry[e] ? lower_step[e] : '0;
    end
    urgent_pass = (sum_t'(urgent_upper) <= upper_room) && (sum_t'(urgent_lower) >= lower_room);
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
  // pending slot when the whole group was accepted. The shared group is
  // not reached when the certain group stops.
  entry_mask_t [Groups-1:0] slot_last;
  logic        [Groups-1:0] group_stop;
  logic        [Groups-1:0] group_accepted;
  entry_id_t   [Groups-1:0] stop_position;
  entry_id_t   [Groups-1:0] after_position;

  always_comb begin
    entry_mask_t [Groups-1:0] group_pending;
    entry_mask_t [Groups-1:0] group_slot_stop;
    group_pending   = {shared_slot_pending, certain_slot_pending};
    group_slot_stop = {slot_stop[ScanSlots-1:NUM_ENTRIES], slot_stop[NUM_ENTRIES-1:0]};
    for (int unsigned g = 0; g < Groups; g++) begin
      group_stop[g]     = |group_slot_stop[g];
      stop_position[g]  = '0;
      after_position[g] = '0;
      for (int unsigned s = 0; s < NUM_ENTRIES; s++) begin
        slot_last[g][s] = group_pending[g][s] && ((group_pending[g] >> s) == entry_mask_t'(1));
        stop_position[g] |= group_slot_stop[g][s] ? slot_position[g][s] : '0;
        after_position[g] |= slot_last[g][s] ? slot_next[g][s] : '0;
      end
    end
    group_accepted[GroupCertain] = |pending_certain;
    group_accepted[GroupShared]  = |pending_shared && !group_stop[GroupCertain];
  end

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      head_d[g] = head_q[g];
      if (scan_enable && !urgent) begin
        if (group_stop[g]) head_d[g] = stop_position[g];
        else if (group_accepted[g]) head_d[g] = after_position[g];
      end
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q     <= '0;
      accept_dir_q <= {NUM_ENTRIES{DirOff}};
      head_q       <= '0;
      denied_q     <= '0;
      order_q      <= RESET_ORDER[NUM_ENTRIES-1:0];
      shared_q     <= RESET_SHARED[NUM_ENTRIES-1:0];
      candidate_q  <= RESET_CANDIDATE[NUM_ENTRIES-1:0];
    end else begin
      accept_q     <= accept_d;
      accept_dir_q <= accept_dir_d;
      head_q       <= head_d;
      denied_q     <= denied_d;
      order_q      <= cfg_i.order[NUM_ENTRIES-1:0];
      shared_q     <= shared_i;
      candidate_q  <= candidate_i;
    end
  end

  // The denied entries are registered before they are counted, so no adder
  // sits at the end of the scan; the telemetry takes the count unregistered.
  always_comb begin
    denied_o = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      denied_o = denied_o + (EntryIdWidth + 1)'(denied_q[e]);
    end
  end

  assign accept_o    = accept_q;
  assign step_pair_o = step_pair;
  assign step_o      = step_pair[0] + step_pair[1];
  assign urgent_o    = urgent;
  assign requested_o = |requested;
  assign accepted_o  = |accept_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT(AcceptOnlyPending, (accept_scan & ~pending) == '0)
  `BDT_ASSERT(AcceptNotInFlight, (accept_d & in_flight_i) == '0)
  `BDT_ASSERT(NoAcceptWhileHold, !hold_i || accept_d == '0)
  `BDT_ASSERT(NoAcceptWhileFrozen, !frozen_i || accept_d == '0)
  `BDT_ASSERT(OneStop, $onehot0(slot_stop))
  `BDT_ASSERT(OneUrgent, !scan_enable || $onehot0(urgent_entry))
  `BDT_ASSERT(GrantedWasAccepted, (granted_i & ~accept_q) == '0)
  `BDT_ASSERT(BypassAlone, !(|bypass_i) || ($onehot(bypass_i) && accept_scan == '0 && !requested_o))
  `BDT_ASSERT(HeadsInRange,
              head_q[GroupCertain] < entry_id_t'(NUM_ENTRIES)
              && head_q[GroupShared] < entry_id_t'(NUM_ENTRIES))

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

`ifndef SYNTHESIS
  // Reference scan, visiting the entries one at a time with plain sums as
  // the admission rules state them
  entry_mask_t            reference_accept;
  entry_id_t   [Groups-1:0] reference_head;

  always_comb begin
    sum_t        upper;
    sum_t        lower;
    sum_t        step;
    sum_t        upper_suffix;
    sum_t        lower_suffix;
    logic        stopped;
    entry_id_t   position;
    entry_id_t   entry;
    logic        fits;
    entry_id_t   last_after;
    logic        visited;

    position = '0;
    entry    = '0;
    fits     = 1'b0;
    step     = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) step += step_operand[e];
    upper_suffix = (step + max_suffix_i > sum_t'(0)) ? step + max_suffix_i : '0;
    lower_suffix = (step + min_suffix_i < sum_t'(0)) ? step + min_suffix_i : '0;

    reference_accept = '0;
    reference_head   = head_q;
    upper            = '0;
    lower            = '0;
    stopped          = 1'b0;
    for (int unsigned g = 0; g < Groups; g++) begin
      last_after = head_q[g];
      visited    = 1'b0;
      for (int unsigned s = 0; s < NUM_ENTRIES; s++) begin
        position = wrap_position(head_q[g], wide_position_t'(s));
        entry    = order_q[position];
        if (!stopped && pending[entry] && (shared_q[entry] == (g == GroupShared))) begin
          upper = upper + sum_t'(upper_step[entry]);
          lower = lower + sum_t'(lower_step[entry]);
          fits  = upper <= sum_t'(budget.up) && lower >= -sum_t'(budget.down)
               && upper + upper_suffix <= sum_t'(budget.window_up)
               && lower + lower_suffix >= -sum_t'(budget.window_down);
          if (fits) begin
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
      reference_head   = head_q;
    end else if (urgent) begin
      upper = sum_t'(urgent_upper);
      lower = sum_t'(urgent_lower);
      fits  = upper <= sum_t'(budget.up) && lower >= -sum_t'(budget.down)
           && upper + upper_suffix <= sum_t'(budget.window_up)
           && lower + lower_suffix >= -sum_t'(budget.window_down);
      reference_accept = (fits ? urgent_entry & pending : '0);
      reference_head   = head_q;
    end
  end

  `BDT_ASSERT(ScanMatchesRules, accept_scan == reference_accept && head_d == reference_head)
`endif

endmodule
