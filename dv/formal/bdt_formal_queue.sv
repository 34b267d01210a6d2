// ============================================================================
// bdt_formal_queue.sv : sum trees of one domain queue on free inputs
// ============================================================================

module bdt_formal_queue
  import bdt_pkg::*;
#(
  parameter int unsigned CHECK = 0,
  parameter int unsigned SIDE  = 0
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  domain_cfg_t                    cfg_i,
  input  logic        [FormalEntries-1:0] candidate_i,
  input  request_t    [FormalEntries-1:0] req_i,
  input  logic        [FormalEntries-1:0] in_flight_i,
  input  logic        [FormalEntries-1:0] shared_i,
  input  logic        [FormalEntries-1:0] urgent_i,
  input  logic                           frozen_i,
  input  logic                           fallback_i,
  input  logic                           hold_i,
  input  sum_t                           max_suffix_i,
  input  sum_t                           min_suffix_i,
  input  logic        [FormalEntries-1:0] granted_i,
  input  logic        [FormalEntries-1:0] bypass_i
);

  localparam int unsigned NumEntries = FormalEntries;

  // ==========================================================================
  // Queue
  // ==========================================================================

  // Every input and every register is free, so the sums proved equal here
  // are equal in each queue of the engine, whatever drives it.
  bdt_adm_queue #(
    .NUM_ENTRIES (NumEntries)
  ) u_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg_i),
    .candidate_i  (candidate_i),
    .req_i        (req_i),
    .in_flight_i  (in_flight_i),
    .shared_i     (shared_i),
    .urgent_i     (urgent_i),
    .frozen_i     (frozen_i),
    .fallback_i   (fallback_i),
    .hold_i       (hold_i),
    .max_suffix_i (max_suffix_i),
    .min_suffix_i (min_suffix_i),
    .granted_i    (granted_i),
    .bypass_i     (bypass_i),
    .accept_o     (),
    .step_pair_o  (),
    .step_o       (),
    .urgent_o     (),
    .requested_o  (),
    .accepted_o   (),
    .denied_o     ()
  );

  // ==========================================================================
  // Plain sums of the same operands
  // ==========================================================================

  logic [NumEntries-1:0][NumEntries-1:0] ahead_of;
  sum_t [NumEntries-1:0]                 upper_step;
  sum_t [NumEntries-1:0]                 lower_step;
  sum_t [NumEntries-1:0]                 weight;
  dir_e [NumEntries-1:0]                 accept_dir_q;
  sum_t [NumEntries-1:0][1:0]            upper_pair;
  sum_t [NumEntries-1:0][1:0]            lower_pair;
  sum_t [1:0]                            step_pair;

  assign ahead_of     = u_queue.ahead_of;
  assign accept_dir_q = u_queue.accept_dir_q;
  assign upper_pair   = u_queue.upper_pair;
  assign lower_pair   = u_queue.lower_pair;
  assign step_pair    = u_queue.step_pair;

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry
    assign upper_step[e] = sum_t'(u_queue.upper_step[e]);
    assign lower_step[e] = sum_t'(u_queue.lower_step[e]);
    assign weight[e]     = sum_t'(cfg_i.entry[e].weight);
  end

  sum_t [NumEntries-1:0] upper_prefix;
  sum_t [NumEntries-1:0] lower_prefix;
  sum_t                  step_plain;

  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      upper_prefix[i] = '0;
      lower_prefix[i] = '0;
      for (int unsigned j = 0; j < NumEntries; j++) begin
        upper_prefix[i] = upper_prefix[i] + (ahead_of[i][j] ? upper_step[j] : '0);
        lower_prefix[i] = lower_prefix[i] + (ahead_of[i][j] ? lower_step[j] : '0);
      end
    end
    step_plain = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      step_plain = step_plain + (!granted_i[e]              ? '0
                               : accept_dir_q[e] == DirOn ? weight[e]
                               :                            -weight[e]);
    end
  end

  // ==========================================================================
  // Scan lemma
  // ==========================================================================

  // What the queue accepts in a cycle, bounded from both sides. A shared
  // entry may not be granted, so its step counts only on the side it moves.
  logic [NumEntries-1:0] accept_d;
  logic [NumEntries-1:0] accept_scan;
  dir_e [NumEntries-1:0] accept_dir_d;
  logic [NumEntries-1:0] shared_q;
  logic [NumEntries-1:0] pending;
  logic [NumEntries-1:0] urgent_entry;
  logic                  urgent;
  logic                  scan_enable;
  budget_set_t           budget;
  sum_t                  step;

  assign accept_d     = u_queue.accept_d;
  assign accept_scan  = u_queue.accept_scan;
  assign accept_dir_d = u_queue.accept_dir_d;
  assign shared_q     = u_queue.shared_q;
  assign pending      = u_queue.pending;
  assign urgent_entry = u_queue.urgent_entry;
  assign urgent       = u_queue.urgent;
  assign scan_enable  = u_queue.scan_enable;
  assign budget       = u_queue.budget;
  assign step         = u_queue.step_o;

  sum_t upper_accepted;
  sum_t lower_accepted;

  always_comb begin
    sum_t upper_part;
    sum_t lower_part;
    upper_accepted = '0;
    lower_accepted = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      upper_part = !accept_d[e]             ? '0
                 : accept_dir_d[e] == DirOn ? weight[e]
                 : shared_q[e]              ? '0
                 :                            -weight[e];
      lower_part = !accept_d[e]              ? '0
                 : accept_dir_d[e] == DirOff ? -weight[e]
                 : shared_q[e]               ? '0
                 :                             weight[e];
      upper_accepted = upper_accepted + upper_part;
      lower_accepted = lower_accepted + lower_part;
    end
  end

  // Ranges of the history extrema and the step; the engine lemmas prove them.
  logic in_range;

  assign in_range = max_suffix_i >= sum_t'(0) && max_suffix_i <= sum_t'(1023)
                 && min_suffix_i <= sum_t'(0) && min_suffix_i >= -sum_t'(1023)
                 && step <= sum_t'(255) && step >= -sum_t'(255);

  // Scan order as budget_order proves it
  logic [NumEntries-1:0] last;
  logic [NumEntries-1:0] order_ok;
  logic                  order_holds;

  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      last[i] = accept_scan[i];
      for (int unsigned j = 0; j < NumEntries; j++) begin
        if (accept_scan[j] && !ahead_of[i][j]) last[i] = 1'b0;
      end
      order_ok[i] = 1'b1;
      for (int unsigned j = 0; j < NumEntries; j++) begin
        if (!urgent && last[i] && accept_scan[j] != (pending[j] && ahead_of[i][j])) begin
          order_ok[i] = 1'b0;
        end
      end
    end
    order_holds = (order_ok == '1) && (urgent || accept_scan == '0 || last != '0)
               && (!scan_enable || (urgent_entry & (urgent_entry - 1'b1)) == '0);
  end

  // Entry checked alone when urgent
  sum_t upper_urgent;
  sum_t lower_urgent;

  assign upper_urgent = sum_t'(u_queue.urgent_upper);
  assign lower_urgent = sum_t'(u_queue.urgent_lower);

  // Fit of a sum against the set in use, on each side
  function automatic logic upper_fit(input sum_t sum);
    return sum <= sum_t'(budget.up) && sum <= sum_t'(budget.window_up)
        && sum + step + max_suffix_i <= sum_t'(budget.window_up);
  endfunction

  function automatic logic lower_fit(input sum_t sum);
    return sum >= -sum_t'(budget.down) && sum >= -sum_t'(budget.window_down)
        && sum + step + min_suffix_i >= -sum_t'(budget.window_down);
  endfunction

  logic                upper_fits;
  logic                lower_fits;
  logic [NumEntries:0] scan_case;
  logic [NumEntries:0] upper_same;
  logic [NumEntries:0] lower_same;
  logic [NumEntries:0] upper_room_ok;
  logic [NumEntries:0] lower_room_ok;
  logic [NumEntries:0] room_case;

  always_comb begin
    upper_fits = upper_fit(upper_accepted);
    lower_fits = lower_fit(lower_accepted);
    for (int unsigned c = 0; c <= NumEntries; c++) begin
      scan_case[c] = in_range && bypass_i == '0 && accept_scan != '0
                  && ((c < NumEntries) ? !urgent && last[c] : urgent);
    end
    for (int unsigned i = 0; i < NumEntries; i++) begin
      upper_same[i]    = upper_accepted == upper_prefix[i];
      lower_same[i]    = lower_accepted == lower_prefix[i];
      room_case[i]     = in_range && pending[i] && !u_queue.over[i];
      upper_room_ok[i] = upper_fit(upper_prefix[i]);
      lower_room_ok[i] = lower_fit(lower_prefix[i]);
    end
    upper_same[NumEntries]    = upper_accepted == upper_urgent;
    lower_same[NumEntries]    = lower_accepted == lower_urgent;
    room_case[NumEntries]     = in_range && u_queue.urgent_pass;
    upper_room_ok[NumEntries] = upper_fit(upper_urgent);
    lower_room_ok[NumEntries] = lower_fit(lower_urgent);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // CHECK selects one check per task:
  //   0 to 5    upper scan tree of entry CHECK
  //   6 to 11   lower scan tree of entry CHECK - 6
  //   12        step tree
  //   13 to 19  scan sum of case CHECK - 13: what the queue accepts equals
  //             the prefix of the last entry accepted (cases 0 to 5) or the
  //             urgent entry (case 6), assuming the scan order
  //   20 to 26  room of case CHECK - 20: a prefix, or the urgent entry,
  //             that passes its check fits the set in use, assuming the trees
  //   27        scan lemma: what the queue accepts fits the set in use,
  //             assuming the scan sums and rooms of every case
  // SIDE selects the upper (0) or the lower (1) side of checks 13 to 27,
  // or both (2).
  // The solvers prove one tree in seconds but stall on a conjunction of
  // them, and the same holds for the scan lemma taken whole.
  localparam int unsigned SumFirst  = 2 * NumEntries + 1;
  localparam int unsigned RoomFirst = SumFirst + NumEntries + 1;
  localparam int unsigned ScanCheck = RoomFirst + NumEntries + 1;

  always @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      if (CHECK == i) assert (upper_pair[i][0] + upper_pair[i][1] == upper_prefix[i]);
      if (CHECK == NumEntries + i) assert (lower_pair[i][0] + lower_pair[i][1] == lower_prefix[i]);
    end
    if (CHECK == 2 * NumEntries) assert (step_pair[0] + step_pair[1] == step_plain);

    if (CHECK >= SumFirst) begin
      assume (order_holds);
    end
    if (CHECK >= RoomFirst) begin
      for (int unsigned i = 0; i < NumEntries; i++) begin
        assume (upper_pair[i][0] + upper_pair[i][1] == upper_prefix[i]);
        assume (lower_pair[i][0] + lower_pair[i][1] == lower_prefix[i]);
      end
    end
    if (CHECK == ScanCheck) begin
      for (int unsigned c = 0; c <= NumEntries; c++) begin
        assume (!scan_case[c] || (upper_same[c] && lower_same[c]));
        assume (!room_case[c] || (upper_room_ok[c] && lower_room_ok[c]));
      end
    end

    for (int unsigned c = 0; c <= NumEntries; c++) begin
      if (CHECK == SumFirst + c && SIDE != 1) assert (!scan_case[c] || upper_same[c]);
      if (CHECK == SumFirst + c && SIDE != 0) assert (!scan_case[c] || lower_same[c]);
      if (CHECK == RoomFirst + c && SIDE != 1) assert (!room_case[c] || upper_room_ok[c]);
      if (CHECK == RoomFirst + c && SIDE != 0) assert (!room_case[c] || lower_room_ok[c]);
    end
    if (CHECK == ScanCheck) begin
      for (int unsigned c = 0; c <= NumEntries; c++) begin
        if (SIDE != 1) assert (!scan_case[c] || upper_fits);
        if (SIDE != 0) assert (!scan_case[c] || lower_fits);
      end
    end
  end

endmodule
