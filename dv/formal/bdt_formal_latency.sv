// ============================================================================
// bdt_formal_latency.sv : admission engine on the request protocol, P5
// ============================================================================

module bdt_formal_latency
  import bdt_pkg::*;
  import bdt_formal_pkg::*;
#(
  parameter int unsigned AGING_MIN   = 0,
  parameter int unsigned AGING_MAX   = 255,
  parameter int unsigned BOUND       = 48,
  parameter bit          PROGRESSIVE = 1'b1,
  parameter bit          FALLBACK    = 1'b1,
  parameter bit          UNIT        = 1'b0,
  parameter bit          CHAIN_CASE  = 1'b0,
  parameter bit          ZERO_CASE   = 1'b0,
  parameter bit          RESTATED    = 1'b0,
  parameter bit          INVARIANTS  = 1'b0,
  parameter bit          SCAN_LEMMA  = 1'b0,
  parameter bit          COVER       = 1'b0
) (
  input  logic                            clk_i,
  input  domain_cfg_t [FormalDomains-1:0] domain_cfg_i,
  input  age_t                            aging_threshold_i,
  input  request_t    [FormalModules-1:0] req_i,
  input  logic        [FormalModules-1:0] hint_i,
  input  logic        [FormalDomains-1:0] fallback_i
);

  localparam int unsigned NumModules = FormalModules;
  localparam int unsigned NumDomains = FormalDomains;
  localparam int unsigned NumEntries = FormalEntries;
  localparam int unsigned WaitWidth  = 7;
  localparam int unsigned CountWidth = 2;

  // Requests each module may make: one, or one per step for the walk of
  // the progressive module
  localparam int unsigned ProgModule = FormalProgModule;

  function automatic logic [NumModules-1:0][CountWidth-1:0] request_quota();
    logic [NumModules-1:0][CountWidth-1:0] quota;
    for (int unsigned m = 0; m < NumModules; m++) begin
      quota[m] = (PROGRESSIVE && m == ProgModule) ? CountWidth'(FormalProgCount) : CountWidth'(1);
    end
    return quota;
  endfunction

  localparam logic [NumModules-1:0][CountWidth-1:0] Quota = request_quota();

  // ==========================================================================
  // Chain configuration
  // ==========================================================================

  // Chain case: modules 6, 8, 9 and 10 are shared and lie together in
  // domain 1, 6, 8 and 9 with domain 0 and 10 with domain 3. Modules 0 and
  // 1 of domain 0, 2 and 3 of domain 1 and 5 and 7 of domain 3 are certain.
  // Every one of them weighs 1 against budgets of 1; module 4 weighs 0.
  typedef domain_cfg_t [NumDomains-1:0] formal_domain_cfg_t;

  function automatic formal_domain_cfg_t chain_case_cfg();
    formal_domain_cfg_t cfg;
    module_id_t         id;
    cfg = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      cfg[d].normal   = '{up: 8'd1, down: 8'd1, window_up: 10'd1, window_down: 10'd1};
      cfg[d].fallback = cfg[d].normal;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        id                     = FormalFloorplan[d][e].module_id;
        cfg[d].order[e]        = entry_id_t'(e);
        cfg[d].entry[e].enable = FormalFloorplan[d][e].valid
                              && !(d == 2 && id inside {module_id_t'(7), module_id_t'(8),
                                                        module_id_t'(9)})
                              && !(d == 3 && id == module_id_t'(9));
        if (FormalFloorplan[d][e].valid && id != module_id_t'(4)) begin
          cfg[d].entry[e].weight = weight_t'(1);
        end
      end
    end
    return cfg;
  endfunction

  localparam formal_domain_cfg_t ChainCaseCfg = chain_case_cfg();

  // Zero-threshold case: every budget is 1 and every weight 1, except the
  // entries of modules 7 and 9 in domain 2, which weigh 0. Every entry is
  // enabled, and the queue orders are the ones below.
  localparam int unsigned ZeroOrder [NumDomains][NumEntries] = '{
    '{2, 0, 1, 3, 4, 5},
    '{4, 0, 5, 1, 3, 2},
    '{1, 5, 0, 4, 3, 2},
    '{3, 4, 0, 5, 1, 2}
  };

  function automatic formal_domain_cfg_t zero_case_cfg();
    formal_domain_cfg_t cfg;
    module_id_t         id;
    cfg = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      cfg[d].normal   = '{up: 8'd1, down: 8'd1, window_up: 10'd1, window_down: 10'd1};
      cfg[d].fallback = cfg[d].normal;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        id                     = FormalFloorplan[d][e].module_id;
        cfg[d].order[e]        = entry_id_t'(ZeroOrder[d][e]);
        cfg[d].entry[e].enable = FormalFloorplan[d][e].valid;
        if (FormalFloorplan[d][e].valid
            && !(d == 2 && id inside {module_id_t'(7), module_id_t'(9)})) begin
          cfg[d].entry[e].weight = weight_t'(1);
        end
      end
    end
    return cfg;
  endfunction

  localparam formal_domain_cfg_t ZeroCaseCfg = zero_case_cfg();

  // Cycle after reset in which each module of the zero-threshold case
  // registers its request. Modules 1, 5 and 7 are left to the solver.
  localparam int unsigned ZeroCycle [NumModules] = '{2, 0, 5, 4, 3, 0, 5, 0, 2, 2, 4};
  localparam logic [NumModules-1:0] ZeroFree = NumModules'(11'b000_1010_0010);

  // Reset values of the scan-order copies: identity orders with every entry
  // enabled
  function automatic domain_cfg_array_t reset_domain_cfg();
    domain_cfg_array_t cfg;
    cfg = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned e = 0; e < MaxEntries; e++) begin
        cfg[d].order[e]        = entry_id_t'(e % NumEntries);
        cfg[d].entry[e].enable = e < NumEntries && FormalFloorplan[d][e].valid;
      end
    end
    return cfg;
  endfunction

  localparam domain_cfg_array_t ResetDomainCfg = reset_domain_cfg();

  // ==========================================================================
  // Free configuration
  // ==========================================================================

  logic initial_q = 1'b1;
  logic rst_n;

  always @(posedge clk_i) initial_q <= 1'b0;

  assign rst_n = !initial_q;

  domain_cfg_t [NumDomains-1:0] domain_cfg_free;
  age_t                         aging_threshold_free;
  domain_cfg_t [NumDomains-1:0] domain_cfg;
  age_t                         aging_threshold;

  always @(posedge clk_i) begin
    domain_cfg_free      <= domain_cfg_i;
    aging_threshold_free <= aging_threshold_i;
  end

  // A fixed case or a single threshold is a constant, so the solver sees
  // no configuration arithmetic for it.
  assign domain_cfg      = CHAIN_CASE ? ChainCaseCfg
                         : ZERO_CASE  ? ZeroCaseCfg
                         :              domain_cfg_free;
  assign aging_threshold = (AGING_MIN == AGING_MAX) ? age_t'(AGING_MIN) : aging_threshold_free;

  always @(posedge clk_i) begin
    if (!initial_q) begin
      assume (domain_cfg_i == domain_cfg_free);
      assume (aging_threshold_i == aging_threshold_free);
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

  // Unit configuration: every budget 1 and every weight 0 or 1
  localparam budget_set_t UnitBudgets = '{up: 8'd1, down: 8'd1, window_up: 10'd1,
                                          window_down: 10'd1};

  logic unit_cfg;

  always_comb begin
    unit_cfg = 1'b1;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (domain_cfg[d].normal != UnitBudgets || domain_cfg[d].fallback != UnitBudgets) begin
        unit_cfg = 1'b0;
      end
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (domain_cfg[d].entry[e].weight > weight_t'(1)) unit_cfg = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    assume (cfg_valid);
    assume (aging_threshold >= age_t'(AGING_MIN));
    assume (aging_threshold <= age_t'(AGING_MAX));
    if (UNIT) assume (unit_cfg);
  end

  // ==========================================================================
  // Admission engine
  // ==========================================================================

  request_t [NumModules-1:0] req;
  logic     [NumModules-1:0] module_off;
  logic     [NumModules-1:0] hint;
  logic     [NumDomains-1:0] fallback;
  logic     [NumModules-1:0] grant;
  logic     [NumModules-1:0] grant_on;
  logic     [NumModules-1:0] in_flight;
  logic                      s2_busy;
  sum_t     [NumDomains-1:0] step;
  sum_t     [NumDomains-1:0] step_lower;

  assign req      = req_i;
  assign fallback = FALLBACK ? fallback_i : '0;

  bdt_admission #(
    .NUM_MODULES      (NumModules),
    .NUM_DOMAINS      (NumDomains),
    .NUM_ENTRIES      (NumEntries),
    .FLOORPLAN        (FormalFloorplan),
    .RESET_DOMAIN_CFG (ResetDomainCfg)
  ) u_admission (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .domain_cfg_i      (domain_cfg),
    .active_cfg_i      (domain_cfg),
    .pair_changed_i    ('0),
    .aging_threshold_i (aging_threshold),
    .req_i             (req),
    .module_off_i      (module_off),
    .bypass_hint_i     (hint),
    .freeze_i          ('0),
    .fallback_i        (fallback),
    .hold_i            (1'b0),
    .grant_o           (grant),
    .grant_on_o        (grant_on),
    .in_flight_o       (in_flight),
    .s2_busy_o         (s2_busy),
    .step_upper_o      (step),
    .step_lower_o      (step_lower),
    .denied_o          ()
  );

  // ==========================================================================
  // Request protocol
  // ==========================================================================

  // The gating state machines are replaced by the rules they obey in the
  // latency class, which bdt_formal_harness proves on the full wiring
  // (PROPERTY=7): a request is held with its direction until its grant,
  // the register is empty in the cycle after a grant, an ON request comes
  // only from an OFF module and an OFF request only from one that is not
  // OFF, and a module requests at most its quota. A hint acts only before
  // the module's first request. A request that appears while its module is
  // in flight is the one of a bypass wake, closed by that grant, and does
  // not count.
  request_t [NumModules-1:0]                 req_q;
  logic     [NumModules-1:0]                 grant_q;
  logic     [NumModules-1:0]                 off_q;
  logic     [NumModules-1:0][CountWidth-1:0] count_q;
  logic     [NumModules-1:0]                 new_req;
  logic     [NumModules-1:0]                 counted;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      new_req[m] = req[m].valid && !req_q[m].valid;
      counted[m] = new_req[m] && !in_flight[m];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_q   <= '0;
      grant_q <= '0;
      off_q   <= '1;
      count_q <= '0;
    end else begin
      req_q   <= req;
      grant_q <= grant;
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (grant[m]) off_q[m] <= !grant_on[m];
        if (counted[m]) count_q[m] <= count_q[m] + 1'b1;
      end
    end
  end

  assign module_off = off_q;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      hint[m] = hint_i[m] && count_q[m] == '0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (req_q[m].valid && !grant_q[m]) begin
          assume (req[m].valid && req[m].dir == req_q[m].dir);
        end
        if (grant_q[m]) assume (!req[m].valid);
        if (counted[m]) assume (count_q[m] < Quota[m]);
        if (req[m].valid && !(PROGRESSIVE && m == ProgModule)) begin
          assume ((req[m].dir == DirOn) == off_q[m]);
        end
      end
    end else begin
      assume (req == '0);
    end
  end

  // ==========================================================================
  // Waiting time
  // ==========================================================================

  // A request is open from the cycle it appears until its grant, and its
  // waiting time is the number of cycles since it appeared.
  logic [NumModules-1:0][WaitWidth-1:0] wait_q;
  logic [NumModules-1:0][WaitWidth-1:0] wait_cycles;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      wait_cycles[m] = new_req[m] ? '0 : wait_q[m];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (!req[m].valid || grant[m]) wait_q[m] <= '0;
        else if (!(&wait_cycles[m])) wait_q[m] <= wait_cycles[m] + 1'b1;
        else wait_q[m] <= wait_cycles[m];
      end
    end
  end

  // ==========================================================================
  // Aging order of the open requests
  // ==========================================================================

  // The harness orders the open requests by waiting time, which equals the
  // age in the aging unit (asserted below). A request is waiting once it
  // has reached the threshold and is not in flight. Q counts the waiting
  // requests ahead of a request, and the run counts the cycles for which
  // the globally first waiting request has been first.
  localparam int unsigned RunWidth   = 4;
  localparam int unsigned QueueWidth = 4;
  localparam int unsigned SlotCycles = 9;

  logic [NumModules-1:0]                 waiting;
  logic [NumModules-1:0][NumModules-1:0] ahead;
  logic [NumModules-1:0]                 first;
  logic [NumModules-1:0][QueueWidth-1:0] queue_ahead;
  logic [NumModules-1:0]                 first_q;
  logic [RunWidth-1:0]                   run_q;
  logic [RunWidth-1:0]                   run;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      waiting[m] = req[m].valid && !in_flight[m] && 8'(wait_cycles[m]) >= aging_threshold;
    end
    for (int unsigned m = 0; m < NumModules; m++) begin
      queue_ahead[m] = '0;
      for (int unsigned n = 0; n < NumModules; n++) begin
        ahead[m][n] = n != m && waiting[n]
                   && (wait_cycles[n] > wait_cycles[m]
                       || (wait_cycles[n] == wait_cycles[m] && n < m));
        queue_ahead[m] += QueueWidth'(ahead[m][n]);
      end
      first[m] = waiting[m] && ahead[m] == '0;
    end
    run = (first != '0 && first == first_q) ? run_q + 1'b1 : '0;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
      run_q   <= '0;
    end else begin
      first_q <= first;
      run_q   <= run;
    end
  end

  // Restated class: a request with Q waiting requests ahead of it when it
  // reaches the threshold needs T + 9 + 9 x Q <= 48.
  logic [NumModules-1:0]      reaching;
  logic [NumModules-1:0][7:0] slot_bound;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      reaching[m]   = waiting[m] && 8'(wait_cycles[m]) == aging_threshold;
      slot_bound[m] = 8'(wait_cycles[m]) + 8'(SlotCycles) * 8'(queue_ahead[m]) + 8'(SlotCycles);
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && RESTATED) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (reaching[m]) assume (slot_bound[m] <= 8'(BOUND));
      end
    end
  end

  // Fixed registrations of the zero-threshold case
  logic [5:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n)           cycle_q <= 6'd1;
    else if (!(&cycle_q)) cycle_q <= cycle_q + 1'b1;
  end

  always @(posedge clk_i) begin
    if (rst_n && ZERO_CASE) begin
      assume (hint_i == '0);
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (!ZeroFree[m]) assume (new_req[m] == (cycle_q == 6'(ZeroCycle[m])));
      end
    end
  end

  logic [NumModules-1:0] late;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      late[m] = req[m].valid && !grant[m] && wait_cycles[m] >= WaitWidth'(BOUND);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // Engine state read by name: ages and urgency in the aging unit, and per
  // domain the accept register, the scan-order copies and the window history.
  localparam int unsigned HistoryLength = WindowLength - 2;

  request_t [NumModules-1:0] aging_prev_req;
  age_t     [NumModules-1:0] aging_age_next;
  logic     [NumModules-1:0] aging_eligible;
  logic     [NumModules-1:0] urgent_q;
  logic     [NumDomains-1:0] frozen_q;

  assign aging_prev_req = u_admission.u_aging.prev_req_q;
  assign aging_age_next = u_admission.u_aging.age_next_q;
  assign aging_eligible = u_admission.u_aging.eligible;
  assign urgent_q       = u_admission.u_aging.urgent_q;
  assign frozen_q       = u_admission.frozen_q;

  logic      [NumDomains-1:0][NumEntries-1:0]    accept_q;
  entry_id_t [NumDomains-1:0][NumEntries-1:0]    order_copy;
  logic      [NumDomains-1:0][NumEntries-1:0]    shared_copy;
  logic      [NumDomains-1:0][NumEntries-1:0]    shared_live;
  logic      [NumDomains-1:0][NumEntries-1:0]    candidate_copy;
  logic      [NumDomains-1:0][NumEntries-1:0]    candidate_live;
  sum_t      [NumDomains-1:0][HistoryLength-1:0] history_upper_q;
  sum_t      [NumDomains-1:0][HistoryLength-1:0] history_lower_q;
  sum_t      [NumDomains-1:0][HistoryLength-1:0] max_q;
  sum_t      [NumDomains-1:0][HistoryLength-1:0] min_q;

  for (genvar d = 0; d < NumDomains; d++) begin : gen_domain_state
    assign accept_q[d]       = u_admission.gen_domain[d].u_queue.accept_q;
    assign order_copy[d]     = u_admission.gen_domain[d].u_queue.order_q;
    assign shared_copy[d]    = u_admission.gen_domain[d].u_queue.shared_q;
    assign shared_live[d]    = u_admission.gen_domain[d].u_queue.shared_i;
    assign candidate_copy[d] = u_admission.gen_domain[d].u_queue.candidate_q;
    assign candidate_live[d] = u_admission.gen_domain[d].u_queue.candidate_i;
    assign history_upper_q[d] = u_admission.gen_domain[d].u_window.history_upper_q;
    assign history_lower_q[d] = u_admission.gen_domain[d].u_window.history_lower_q;
    assign max_q[d]          = u_admission.gen_domain[d].u_window.max_q;
    assign min_q[d]          = u_admission.gen_domain[d].u_window.min_q;
  end

  logic    [NumModules-1:0][NumDomains-1:0] enabled;
  weight_t [NumModules-1:0][NumDomains-1:0] weight;
  logic    [NumModules-1:0]                 shared;

  bdt_formal_membership u_membership (
    .domain_cfg_i (domain_cfg),
    .enabled_o    (enabled),
    .weight_o     (weight),
    .shared_o     (shared)
  );

  // Domains of the first waiting request, and entries that belong to it
  logic [NumDomains-1:0]                 first_domain;
  logic [NumDomains-1:0][NumEntries-1:0] first_entry;

  always_comb begin
    first_domain = '0;
    first_entry  = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        first_domain[d] |= first[m] && enabled[m][d];
      end
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (FormalFloorplan[d][e].valid) begin
          first_entry[d][e] = first[FormalFloorplan[d][e].module_id];
        end
      end
    end
  end

  // Urgent modules per domain
  logic [NumDomains-1:0][NumModules-1:0] domain_urgent;

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        domain_urgent[d][m] = urgent_q[m] && enabled[m][d];
      end
    end
  end

  // The urgent scan lemma of bdt_formal_urgent, assumed where the script
  // cuts the accept decision of each queue free
  logic [NumDomains-1:0][NumEntries-1:0] accept_next;
  logic [NumDomains-1:0][NumEntries-1:0] bypass_entry;
  logic [NumDomains-1:0]                 queue_urgent;
  sum_t [NumDomains-1:0]                 max_suffix;
  sum_t [NumDomains-1:0]                 min_suffix;

  for (genvar d = 0; d < NumDomains; d++) begin : gen_scan_state
    assign accept_next[d]  = u_admission.gen_domain[d].u_queue.accept_d;
    assign bypass_entry[d] = u_admission.gen_domain[d].u_queue.bypass_i;
    assign queue_urgent[d] = u_admission.gen_domain[d].u_queue.urgent_o;
    assign max_suffix[d]   = u_admission.gen_domain[d].u_queue.max_suffix_i;
    assign min_suffix[d]   = u_admission.gen_domain[d].u_queue.min_suffix_i;
  end

  logic [NumDomains-1:0][NumEntries-1:0] entry_pending;
  logic [NumDomains-1:0][NumEntries-1:0] entry_urgent;
  logic [NumDomains-1:0]                 scan_enable;
  logic [NumDomains-1:0]                 scan_clear;
  logic [NumDomains-1:0]                 one_urgent;

  always_comb begin
    module_id_t id;
    entry_pending = '0;
    entry_urgent  = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (FormalFloorplan[d][e].valid) begin
          id                  = FormalFloorplan[d][e].module_id;
          entry_pending[d][e] = candidate_live[d][e] && req[id].valid && !in_flight[id];
          entry_urgent[d][e]  = candidate_live[d][e] && urgent_q[id];
        end
      end
      scan_enable[d] = !frozen_q[d] && order_copy[d] == domain_cfg[d].order[NumEntries-1:0]
                    && shared_copy[d] == shared_live[d] && candidate_copy[d] == candidate_live[d];
      scan_clear[d]  = max_suffix[d] == '0 && min_suffix[d] == '0 && step[d] == '0
                    && step_lower[d] == '0;
      one_urgent[d]  = (entry_urgent[d] & (entry_urgent[d] - 1'b1)) == '0;
    end
  end

  always @* begin
    if (rst_n && SCAN_LEMMA) begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (one_urgent[d] && (!queue_urgent[d] || bypass_entry[d] == '0)) begin
          assume (!queue_urgent[d]
                  || (accept_next[d] & ~(entry_urgent[d] & entry_pending[d])) == '0);
          assume (!(queue_urgent[d] && scan_enable[d] && scan_clear[d])
                  || (accept_next[d] & entry_urgent[d]) == (entry_urgent[d] & entry_pending[d]));
        end
      end
    end
  end

  logic started_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) started_q <= 1'b0;
    else         started_q <= 1'b1;
  end

  logic [NumModules-1:0] wait_ok;
  logic [NumModules-1:0] age_ok;
  logic [NumModules-1:0] slot_ok;
  logic [NumDomains-1:0] window_ok;
  logic [NumDomains-1:0] copy_ok;
  logic [NumDomains-1:0] urgent_ok;
  logic                  run_ok;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      wait_ok[m] = !req_q[m].valid || grant_q[m] || wait_q[m] <= WaitWidth'(BOUND);
      age_ok[m]  = aging_prev_req[m] == req_q[m]
                && (!req_q[m].valid || grant_q[m] || aging_age_next[m] == 8'(wait_q[m]))
                && aging_eligible[m] == waiting[m]
                && (!first_q[m] || urgent_q[m]);
      slot_ok[m] = !waiting[m] || slot_bound[m] <= 8'(BOUND) + 8'(run);
    end
    for (int unsigned d = 0; d < NumDomains; d++) begin
      // From the second urgent cycle of the first request its domains
      // accept nothing else, so their steps are zero and leave the window.
      window_ok[d] = 1'b1;
      if (first_domain[d] && run >= RunWidth'(2)) begin
        window_ok[d] &= step[d] == '0 && step_lower[d] == '0
                     && (accept_q[d] & ~first_entry[d]) == '0;
        for (int unsigned k = 0; k < HistoryLength; k++) begin
          if (run >= RunWidth'(k + 3)) begin
            window_ok[d] &= history_upper_q[d][k] == '0 && history_lower_q[d][k] == '0
                         && max_q[d][k] == '0 && min_q[d][k] == '0;
          end
        end
      end
      copy_ok[d]   = !started_q
                  || (order_copy[d] == domain_cfg[d].order[NumEntries-1:0]
                      && shared_copy[d] == shared_live[d]
                      && candidate_copy[d] == candidate_live[d]);
      urgent_ok[d] = (domain_urgent[d] & (domain_urgent[d] - 1'b1)) == '0;
    end
    run_ok = run <= RunWidth'(SlotCycles - 1) && frozen_q == '0
          && (started_q || (first_q == '0 && run_q == '0));
  end

  always @(posedge clk_i) begin
    if (rst_n && INVARIANTS && !COVER) begin
      assert (run_ok);
      for (int unsigned m = 0; m < NumModules; m++) begin
        assert (wait_ok[m]);
        assert (age_ok[m]);
        assert (slot_ok[m]);
      end
      for (int unsigned d = 0; d < NumDomains; d++) begin
        assert (window_ok[d]);
        assert (copy_ok[d]);
        assert (urgent_ok[d]);
      end
    end
  end

  // ==========================================================================
  // Assertions and covers
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n && !COVER) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        assert (!late[m]);
      end
    end
    if (rst_n && COVER) begin
      cover (late != '0);
    end
  end

endmodule
