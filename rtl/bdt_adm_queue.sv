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

  // A scan sum holds at most NUM_ENTRIES weights of either sign.
  localparam int unsigned ScanWidth = WeightWidth + EntryIdWidth + 1;

  typedef logic signed [ScanWidth-1:0] scan_sum_t;

  localparam scan_sum_t ScanZero = '0;

  // Carry-save pairs are kept at the width of a window sum, so every check
  // is exact modulo 2**SumWidth without clamping the rooms.
  typedef sum_t [1:0] sum_pair_t;

  localparam int unsigned CsaSlots = (NUM_ENTRIES < 2) ? 2 : NUM_ENTRIES;

  // Bit [a][b] is set when entry a is at or before entry b in the order
  typedef logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] order_t;

  `BDT_ASSERT_INIT(QueueEntriesFit, NUM_ENTRIES >= 1 && NUM_ENTRIES <= MaxEntries)

  // ==========================================================================
  // Registers
  // ==========================================================================

  // accept_dir_q keeps the direction each entry was accepted in, which is
  // the sign of the entry's step if S2 grants it.
  logic [NUM_ENTRIES-1:0] accept_q, accept_d;
  dir_e [NUM_ENTRIES-1:0] accept_dir_q, accept_dir_d;
  entry_id_t head_certain_q, head_certain_d;
  entry_id_t head_shared_q, head_shared_d;

  // Copies of the queue positions and entry classes, loaded every cycle,
  // keep the configuration decode off the scan path.
  entry_id_t [NUM_ENTRIES-1:0] position_q;
  order_t                      position_le_q;
  logic      [NUM_ENTRIES-1:0] shared_q;
  logic      [NUM_ENTRIES-1:0] candidate_q;

  // ==========================================================================
  // Pending entries
  // ==========================================================================

  logic      [NUM_ENTRIES-1:0] requested;
  logic      [NUM_ENTRIES-1:0] pending;
  logic      [NUM_ENTRIES-1:0] urgent_entry;
  logic                        urgent;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      requested[e] = candidate_i[e] && req_i[e].valid;
      pending[e]   = requested[e] && !in_flight_i[e];
    end
  end

  assign urgent_entry = candidate_i & urgent_i;
  assign urgent       = |urgent_entry;

  // ==========================================================================
  // Scan order
  // ==========================================================================

  // Positions decoded from the live configuration only load the copies and
  // detect a change. A cycle whose order, classes or candidates differ from
  // the copies accepts nothing, like a held cycle, so neither the copies nor
  // an urgency taken under an older set are ever used.
  function automatic entry_id_t [NUM_ENTRIES-1:0] decode_positions(
      input entry_id_t [MaxEntries-1:0] order);
    entry_id_t [NUM_ENTRIES-1:0] result;
    for (int unsigned x = 0; x < NUM_ENTRIES; x++) begin
      result[x] = '0;
      for (int unsigned p = 0; p < NUM_ENTRIES; p++) begin
        result[x] |= (order[p] == entry_id_t'(x)) ? entry_id_t'(p) : '0;
      end
    end
    return result;
  endfunction

  function automatic order_t compare_positions(input entry_id_t [NUM_ENTRIES-1:0] positions);
    order_t result;
    for (int unsigned a = 0; a < NUM_ENTRIES; a++) begin
      for (int unsigned b = 0; b < NUM_ENTRIES; b++) begin
        result[a][b] = positions[a] <= positions[b];
      end
    end
    return result;
  endfunction

  localparam entry_id_t [NUM_ENTRIES-1:0] ResetPosition = decode_positions(RESET_ORDER);
  localparam order_t ResetPositionLe = compare_positions(ResetPosition);

  entry_id_t [NUM_ENTRIES-1:0] position;
  order_t                      position_le;
  entry_id_t [NUM_ENTRIES-1:0] next_position;
  logic      [NUM_ENTRIES-1:0] wrap_certain;
  logic      [NUM_ENTRIES-1:0] wrap_shared;
  logic                        order_changed;

  assign position    = decode_positions(cfg_i.order);
  assign position_le = compare_positions(position);

  always_comb begin
    for (int unsigned x = 0; x < NUM_ENTRIES; x++) begin
      next_position[x] = (position_q[x] == entry_id_t'(NUM_ENTRIES - 1)) ? '0
                                                                         : position_q[x] + 1'b1;
      wrap_certain[x] = position_q[x] < head_certain_q;
      wrap_shared[x] = position_q[x] < head_shared_q;
    end
  end

  assign order_changed = (position != position_q) || (shared_i != shared_q)
                      || (candidate_i != candidate_q);

  // ahead_of[i][j]: entry j is scanned no later than entry i. Within a group,
  // positions below the head are wrapped behind the others.
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] certain_le;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] shared_le;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] ahead_of;

  always_comb begin
    for (int unsigned a = 0; a < NUM_ENTRIES; a++) begin
      for (int unsigned b = 0; b < NUM_ENTRIES; b++) begin
        certain_le[a][b] = (wrap_certain[a] == wrap_certain[b]) ? position_le_q[a][b]
                                                                : wrap_certain[b];
        shared_le[a][b] = (wrap_shared[a] == wrap_shared[b]) ? position_le_q[a][b] : wrap_shared[b];
      end
    end
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        ahead_of[i][j] = shared_q[i] ? (!shared_q[j] || shared_le[j][i])
                                     : (!shared_q[j] && certain_le[j][i]);
      end
    end
  end

  // ==========================================================================
  // Contributions
  // ==========================================================================

  scan_sum_t [NUM_ENTRIES-1:0] weight;
  scan_sum_t [NUM_ENTRIES-1:0] negative_weight;
  logic      [NUM_ENTRIES-1:0] upper_plus;
  logic      [NUM_ENTRIES-1:0] upper_minus;
  logic      [NUM_ENTRIES-1:0] lower_plus;
  logic      [NUM_ENTRIES-1:0] lower_minus;
  scan_sum_t [NUM_ENTRIES-1:0] upper_step;
  scan_sum_t [NUM_ENTRIES-1:0] lower_step;

  // Each step is +w, -w or zero; the selects are one-hot and -w comes from
  // the configuration, so a masked step is one AND-OR deep.
  always_comb begin
    logic on;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      on = req_i[e].dir == DirOn;
      weight[e] = scan_sum_t'(cfg_i.entry[e].weight);
      negative_weight[e] = -weight[e];
      upper_plus[e] = pending[e] && on;
      upper_minus[e] = pending[e] && !on && !shared_q[e];
      lower_plus[e] = pending[e] && on && !shared_q[e];
      lower_minus[e] = pending[e] && !on;
      upper_step[e]      = ({ScanWidth{upper_plus[e]}} & weight[e])
                         | ({ScanWidth{upper_minus[e]}} & negative_weight[e]);
      lower_step[e]      = ({ScanWidth{lower_plus[e]}} & weight[e])
                         | ({ScanWidth{lower_minus[e]}} & negative_weight[e]);
    end
  end

  // ==========================================================================
  // Carry-save reduction
  // ==========================================================================

  function automatic sum_pair_t reduce(input sum_t [NUM_ENTRIES-1:0] operand);
    sum_t        [CsaSlots-1:0] level;
    sum_t        [CsaSlots-1:0] reduced;
    int unsigned                count;
    level = '0;
    for (int unsigned j = 0; j < NUM_ENTRIES; j++) level[j] = operand[j];
    count = NUM_ENTRIES;
    while (count > 2) begin
      reduced = '0;
      for (int unsigned g = 0; g < CsaSlots / 3; g++) begin
        if (3 * g + 2 < count) begin
          reduced[2*g] = level[3*g] ^ level[3*g+1] ^ level[3*g+2];
          reduced[2*g+1] = ((level[3*g] & level[3*g+1]) | (level[3*g] & level[3*g+2])
                           | (level[3*g+1] & level[3*g+2])) << 1;
        end
      end
      for (int unsigned r = 0; r < 2; r++) begin
        if (3 * (count / 3) + r < count) reduced[2*(count/3)+r] = level[3*(count/3)+r];
      end
      level = reduced;
      count = 2 * (count / 3) + count % 3;
    end
    return {level[1], level[0]};
  endfunction

  // ==========================================================================
  // Exact step of S2
  // ==========================================================================

  // The step S2 makes in this cycle is fixed by registers: the grant comes
  // from the accept registers of every domain and the registered freeze,
  // and its sign from accept_dir_q. The signed weights are selected ahead
  // of the grant, so the grant only masks them.
  sum_t      [NUM_ENTRIES-1:0] signed_weight;
  sum_pair_t                   step_pair;

  always_comb begin
    sum_t [NUM_ENTRIES-1:0] step_operand;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      signed_weight[e] = (accept_dir_q[e] == DirOn) ? sum_t'(weight[e])
                                                    : sum_t'(negative_weight[e]);
      step_operand[e] = {SumWidth{granted_i[e]}} & signed_weight[e];
    end
    step_pair = reduce(step_operand);
  end

  // ==========================================================================
  // Rooms
  // ==========================================================================

  // U + max(0, h + maxE) <= window_up splits into U <= window_up and
  // U + h + maxE <= window_up. The first joins the per-cycle budget in one
  // room taken from the configuration alone; in the second the step h
  // joins the final adder as a carry-save pair. The lower side mirrors it.
  budget_set_t budget;
  sum_t        upper_window;
  sum_t        lower_window;
  sum_t        upper_room;
  sum_t        lower_room;

  always_comb begin
    budget = fallback_i ? cfg_i.fallback : cfg_i.normal;
    upper_window = sum_t'(budget.window_up) - max_suffix_i;
    lower_window = -sum_t'(budget.window_down) - min_suffix_i;
    upper_room   = (budget.window_up < window_budget_t'(budget.up)) ? sum_t'(budget.window_up)
                                                                    : sum_t'(budget.up);
    lower_room   = (budget.window_down < window_budget_t'(budget.down)) ?
        -sum_t'(budget.window_down) : -sum_t'(budget.down);
  end

  // ==========================================================================
  // Scan sums
  // ==========================================================================

  // The rooms and the step pair join only the final adder of each check,
  // after the tree of the entry's own masked steps.
  sum_pair_t [NUM_ENTRIES-1:0] upper_pair;
  sum_pair_t [NUM_ENTRIES-1:0] lower_pair;
  logic      [NUM_ENTRIES-1:0] over;

  always_comb begin
    sum_t      [NUM_ENTRIES-1:0] upper_operand;
    sum_t      [NUM_ENTRIES-1:0] lower_operand;
    scan_sum_t                   upper_masked;
    scan_sum_t                   lower_masked;
    sum_t                        upper_slack;
    sum_t                        upper_slack_window;
    sum_t                        lower_slack;
    sum_t                        lower_slack_window;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        upper_masked     = ({ScanWidth{ahead_of[i][j] && upper_plus[j]}} & weight[j])
                         | ({ScanWidth{ahead_of[i][j] && upper_minus[j]}} & negative_weight[j]);
        lower_masked     = ({ScanWidth{ahead_of[i][j] && lower_plus[j]}} & weight[j])
                         | ({ScanWidth{ahead_of[i][j] && lower_minus[j]}} & negative_weight[j]);
        upper_operand[j] = sum_t'(upper_masked);
        lower_operand[j] = sum_t'(lower_masked);
      end
      upper_pair[i] = reduce(upper_operand);
      lower_pair[i] = reduce(lower_operand);
      upper_slack = upper_room - upper_pair[i][0] - upper_pair[i][1];
      upper_slack_window = upper_window - upper_pair[i][0] - upper_pair[i][1]
                         - step_pair[0] - step_pair[1];
      lower_slack = lower_pair[i][0] + lower_pair[i][1] - lower_room;
      lower_slack_window = lower_pair[i][0] + lower_pair[i][1]
                         + step_pair[0] + step_pair[1] - lower_window;
      over[i]            = upper_slack[SumWidth-1] || upper_slack_window[SumWidth-1]
                        || lower_slack[SumWidth-1] || lower_slack_window[SumWidth-1];
    end
  end

  // ==========================================================================
  // First failure
  // ==========================================================================

  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] pending_ahead;
  logic [NUM_ENTRIES-1:0]                  failed_ahead;
  logic [NUM_ENTRIES-1:0]                  stop;
  logic [NUM_ENTRIES-1:0]                  accept_normal;
  logic [NUM_ENTRIES-1:0]                  accept_scan;
  logic                                    scan_enable;

  assign scan_enable = !frozen_i && !hold_i && !order_changed;

  // The masks come from the order and the pending bits, ahead of the sums.
  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        pending_ahead[i][j] = (j != i) && ahead_of[i][j] && pending[j];
      end
      failed_ahead[i]  = |(pending_ahead[i] & over);
      stop[i]          = pending[i] && over[i] && !failed_ahead[i];
      accept_normal[i] = pending[i] && !over[i] && !failed_ahead[i];
    end
  end

  // ==========================================================================
  // Urgent scan
  // ==========================================================================

  // The urgent entry is checked alone, in parallel with the full scan.
  scan_sum_t urgent_upper;
  scan_sum_t urgent_lower;
  logic      urgent_pass;

  always_comb begin
    urgent_upper = ScanZero;
    urgent_lower = ScanZero;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      urgent_upper |= urgent_entry[e] ? upper_step[e] : ScanZero;
      urgent_lower |= urgent_entry[e] ? lower_step[e] : ScanZero;
    end
    urgent_pass = (sum_t'(urgent_upper) <= upper_room)
               && (sum_t'(urgent_upper) + step_pair[0] + step_pair[1] <= upper_window)
               && (sum_t'(urgent_lower) >= lower_room)
               && (sum_t'(urgent_lower) + step_pair[0] + step_pair[1] >= lower_window);
  end

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      accept_scan[e] = scan_enable && (urgent ? (urgent_entry[e] && pending[e] && urgent_pass)
                                              : accept_normal[e]);
      accept_dir_d[e] = bypass_i[e] ? DirOn : req_i[e].dir;
    end
  end

  assign accept_d = accept_scan | bypass_i;

  // ==========================================================================
  // Head update
  // ==========================================================================

  logic      [NUM_ENTRIES-1:0] last_certain;
  logic      [NUM_ENTRIES-1:0] last_shared;
  entry_id_t                   certain_after;
  entry_id_t                   shared_after;
  logic                        any_certain;
  logic                        any_shared;
  logic                        head_update;

  // Last pending entry of each group, known before the checks settle
  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      last_certain[i] = pending[i] && !shared_q[i];
      last_shared[i]  = pending[i] && shared_q[i];
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i) begin
          last_certain[i] &= !(pending[j] && !shared_q[j] && certain_le[i][j]);
          last_shared[i] &= !(pending[j] && shared_q[j] && shared_le[i][j]);
        end
      end
    end
  end

  // Each head is a one-hot select over the stop entry, with the no-stop
  // case as one more term; every candidate value is ready before the stop.
  entry_id_t certain_rest;
  entry_id_t shared_rest;
  logic      no_stop;

  always_comb begin
    certain_after = '0;
    shared_after  = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      certain_after |= last_certain[i] ? next_position[i] : '0;
      shared_after |= last_shared[i] ? next_position[i] : '0;
    end
    certain_rest = any_certain ? certain_after : head_certain_q;
    shared_rest  = any_shared ? shared_after : head_shared_q;
  end

  assign any_certain = |(pending & ~shared_q);
  assign any_shared  = |(pending & shared_q);
  assign no_stop     = !(|stop);
  assign head_update = scan_enable && !urgent;

  always_comb begin
    head_certain_d = no_stop ? certain_rest : '0;
    head_shared_d  = no_stop ? shared_rest : '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      head_certain_d |= stop[i] ? (shared_q[i] ? certain_rest : position_q[i]) : '0;
      head_shared_d |= stop[i] ? (shared_q[i] ? position_q[i] : head_shared_q) : '0;
    end
    if (!head_update) begin
      head_certain_d = head_certain_q;
      head_shared_d  = head_shared_q;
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
      accept_dir_q   <= {NUM_ENTRIES{DirOff}};
      head_certain_q <= '0;
      head_shared_q  <= '0;
      position_q     <= ResetPosition;
      position_le_q  <= ResetPositionLe;
      shared_q       <= RESET_SHARED[NUM_ENTRIES-1:0];
      candidate_q    <= RESET_CANDIDATE[NUM_ENTRIES-1:0];
    end else begin
      accept_q       <= accept_d;
      accept_dir_q   <= accept_dir_d;
      head_certain_q <= head_certain_d;
      head_shared_q  <= head_shared_d;
      position_q     <= position;
      position_le_q  <= position_le;
      shared_q       <= shared_i;
      candidate_q    <= candidate_i;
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
  `BDT_ASSERT(OneStop, $onehot0(stop))
  `BDT_ASSERT(OneUrgent, !scan_enable || $onehot0(urgent_entry))
  `BDT_ASSERT(GrantedWasAccepted, (granted_i & ~accept_q) == '0)
  `BDT_ASSERT(BypassAlone, !(|bypass_i) || ($onehot(bypass_i) && accept_scan == '0 && !requested_o))
  `BDT_ASSERT(HeadsInRange,
              head_certain_q < entry_id_t'(NUM_ENTRIES) && head_shared_q < entry_id_t'(NUM_ENTRIES))

`ifndef SYNTHESIS
  // Reference check of the split window condition against plain sums
  sum_t upper_scanned;
  sum_t lower_scanned;
  sum_t upper_suffix;
  sum_t lower_suffix;

  always_comb begin
    upper_scanned = '0;
    lower_scanned = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      upper_scanned += accept_scan[e] ? sum_t'(upper_step[e]) : '0;
      lower_scanned += accept_scan[e] ? sum_t'(lower_step[e]) : '0;
    end
    upper_suffix = (step_o + max_suffix_i > sum_t'(0)) ? step_o + max_suffix_i : '0;
    lower_suffix = (step_o + min_suffix_i < sum_t'(0)) ? step_o + min_suffix_i : '0;
  end

  `BDT_ASSERT(
      AcceptedWithinBudget,
      accept_scan == '0 || (upper_scanned <= sum_t'(budget.up) && upper_scanned + upper_suffix <= sum_t'(budget.window_up) && lower_scanned >= -sum_t'(budget.down) && lower_scanned + lower_suffix >= -sum_t'(budget.window_down)))
`endif

endmodule
