// ============================================================================
// bdt_formal_sim.sv : random bench for the formal property checker
// ============================================================================

`include "bdt_assert.svh"

module bdt_formal_sim;
  import bdt_pkg::*;
  import bdt_formal_pkg::*;

  localparam int unsigned NumModules    = FormalModules;
  localparam int unsigned NumDomains    = FormalDomains;
  localparam int unsigned NumEntries    = FormalEntries;
  localparam int unsigned Episodes      = 60;
  localparam int unsigned EpisodeCycles = 400;
  localparam int unsigned ResetCycles   = 3;
  localparam int unsigned CaseCycles    = 60;
  localparam int unsigned AgingClassMax = 39;
  localparam int unsigned WatchdogLimit = Episodes * (EpisodeCycles + ResetCycles + 2) + 100;

  // ==========================================================================
  // Clock, reset and stimulus
  // ==========================================================================

  logic                         clk;
  logic                         rst_n;
  domain_cfg_t [NumDomains-1:0] domain_cfg;
  age_t                         aging_threshold;
  module_cfg_t [NumModules-1:0] module_cfg;
  logic        [NumModules-1:0] demand;
  logic        [NumModules-1:0] idle;
  logic        [NumModules-1:0] hint;
  logic        [NumDomains-1:0] freeze;
  logic        [NumDomains-1:0] fallback;
  sub_count_t                   sub_count;
  logic                         latency_class;
  logic                         protocol_class;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  request_t [NumModules-1:0]         req;
  logic     [NumModules-1:0]         grant;
  logic     [NumModules-1:0]         grant_on;
  logic     [NumModules-1:0]         in_flight;
  logic     [NumModules-1:0]         module_off;
  logic     [NumModules-1:0]         clk_en;
  logic     [NumModules-1:0]         available;
  logic     [0:0][MaxSubEntries-1:0] sub_clk_en;
  sum_t     [NumDomains-1:0]         step_report;
  logic                              s2_busy;

  bdt_formal_dut #(
    .PROGRESSIVE_MAP (formal_progressive_map(1'b1))
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .domain_cfg_i      (domain_cfg),
    .aging_threshold_i (aging_threshold),
    .module_cfg_i      (module_cfg),
    .demand_i          (demand),
    .idle_i            (idle),
    .hint_i            (hint),
    .freeze_i          (freeze),
    .fallback_i        (fallback),
    .sub_count_i       (sub_count),
    .req_o             (req),
    .grant_o           (grant),
    .grant_on_o        (grant_on),
    .in_flight_o       (in_flight),
    .module_off_o      (module_off),
    .clk_en_o          (clk_en),
    .available_o       (available),
    .sub_clk_en_o      (sub_clk_en),
    .step_o            (step_report),
    .s2_busy_o         (s2_busy)
  );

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

  // ==========================================================================
  // Random configuration within the commit rules
  // ==========================================================================

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic draw_config();
    int unsigned            cap;
    entry_id_t              swap;
    logic [NumModules-1:0]  covered;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      domain_cfg[d] = domain_cfg_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      domain_cfg[d].normal.up            = budget_t'(pick(1, 40));
      domain_cfg[d].normal.down          = budget_t'(pick(1, 40));
      domain_cfg[d].normal.window_up     = window_budget_t'(pick(1, 80));
      domain_cfg[d].normal.window_down   = window_budget_t'(pick(1, 80));
      domain_cfg[d].fallback.up          = budget_t'(pick(1, 40));
      domain_cfg[d].fallback.down        = budget_t'(pick(1, 40));
      domain_cfg[d].fallback.window_up   = window_budget_t'(pick(1, 80));
      domain_cfg[d].fallback.window_down = window_budget_t'(pick(1, 80));
      cap = 31;
      if (domain_cfg[d].normal.up < cap)            cap = domain_cfg[d].normal.up;
      if (domain_cfg[d].normal.down < cap)          cap = domain_cfg[d].normal.down;
      if (domain_cfg[d].normal.window_up < cap)     cap = domain_cfg[d].normal.window_up;
      if (domain_cfg[d].normal.window_down < cap)   cap = domain_cfg[d].normal.window_down;
      if (domain_cfg[d].fallback.up < cap)          cap = domain_cfg[d].fallback.up;
      if (domain_cfg[d].fallback.down < cap)        cap = domain_cfg[d].fallback.down;
      if (domain_cfg[d].fallback.window_up < cap)   cap = domain_cfg[d].fallback.window_up;
      if (domain_cfg[d].fallback.window_down < cap) cap = domain_cfg[d].fallback.window_down;
      // One weight in four sits exactly at the cap.
      for (int unsigned e = 0; e < NumEntries; e++) begin
        domain_cfg[d].entry[e].weight = weight_t'(($urandom % 4 == 0) ? cap : pick(0, cap));
        domain_cfg[d].entry[e].enable = ($urandom % 4) != 0;
      end
      for (int unsigned p = 0; p < NumEntries; p++) domain_cfg[d].order[p] = entry_id_t'(p);
      for (int unsigned p = NumEntries - 1; p > 0; p--) begin
        int unsigned q;
        q                       = pick(0, p);
        swap                    = domain_cfg[d].order[p];
        domain_cfg[d].order[p]  = domain_cfg[d].order[q];
        domain_cfg[d].order[q]  = swap;
      end
    end

    // Give every module at least one enabled entry
    covered = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (FormalFloorplan[d][e].valid && domain_cfg[d].entry[e].enable) begin
          covered[FormalFloorplan[d][e].module_id] = 1'b1;
        end
      end
    end
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (FormalFloorplan[d][e].valid && !covered[FormalFloorplan[d][e].module_id]) begin
          domain_cfg[d].entry[e].enable = 1'b1;
          covered[FormalFloorplan[d][e].module_id] = 1'b1;
        end
      end
    end

    // The latency class holds the aging threshold to at most 39.
    if (latency_class) aging_threshold = age_t'(pick(0, AgingClassMax));
    else               aging_threshold = age_t'(($urandom % 2 == 0) ? pick(0, 24) : pick(0, 255));
    for (int unsigned m = 0; m < NumModules; m++) begin
      module_cfg[m]        = module_cfg_t'($urandom);
      module_cfg[m].settle = 6'(($urandom % 4 == 0) ? pick(0, 63) : pick(0, 6));
    end
    sub_count = sub_count_t'(pick(1, FormalProgCount));
  endtask

  // ==========================================================================
  // Per-cycle stimulus
  // ==========================================================================

  // Rates are out of 16 and drawn per episode.
  int unsigned           demand_rate;
  int unsigned           idle_rate;
  int unsigned           hint_rate;
  int unsigned           freeze_rate;
  int unsigned           fallback_rate;
  logic [NumModules-1:0] requested;

  task automatic drive_cycle();
    for (int unsigned m = 0; m < NumModules; m++) begin
      demand[m] = ($urandom % 16) < demand_rate;
      idle[m]   = ($urandom % 16) < idle_rate;
      hint[m]   = ($urandom % 16) < hint_rate;
    end
    for (int unsigned d = 0; d < NumDomains; d++) begin
      freeze[d] = ($urandom % 16) < freeze_rate;
      // Fallback is held for runs of cycles, as the droop loop holds it.
      if (($urandom % 16) == 0) fallback[d] = ($urandom % 16) < fallback_rate;
    end

    // A commit of a new sub-entry count, which the module takes at rest or
    // idle on
    if (($urandom % 64) == 0) sub_count = sub_count_t'(pick(1, FormalProgCount));

    // The latency class: no freeze, one request per module, never withdrawn.
    // An ON request seen in the cycle of its own bypass grant does not count.
    // The protocol class is the same with fallback left free.
    if (latency_class || protocol_class) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (req[m].valid && !(req[m].dir == DirOn && grant[m] && grant_on[m])) requested[m] = 1'b1;
        if (requested[m]) begin
          demand[m] = 1'b0;
          idle[m]   = 1'b0;
          hint[m]   = 1'b0;
        end
      end
      freeze = '0;
      if (latency_class) fallback = '0;
    end
  endtask

  // ==========================================================================
  // Activity counts
  // ==========================================================================

  int unsigned on_grants;
  int unsigned off_grants;
  int unsigned class_requests;
  int unsigned walks;
  int unsigned short_walks;
  int unsigned count_loads_on;
  int unsigned fallback_grants;
  int unsigned cycles;
  logic        walked_q;

  always @(posedge clk) begin
    cycles   <= cycles + 1;
    walked_q <= available[FormalProgModule];
    if (rst_n) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (grant[m] && grant_on[m])  on_grants  <= on_grants + 1;
        if (grant[m] && !grant_on[m]) off_grants <= off_grants + 1;
      end
      if (available[FormalProgModule] && !walked_q) begin
        walks <= walks + 1;
        if (u_checker.count_q < sub_count_t'(FormalProgCount)) short_walks <= short_walks + 1;
      end
      if (u_checker.idle_on && sub_count != u_checker.count_q) begin
        count_loads_on <= count_loads_on + 1;
      end
      if (grant != '0 && fallback != '0) fallback_grants <= fallback_grants + 1;
    end
    if (cycles > WatchdogLimit) begin
      $display("TEST FAILED: watchdog");
      $fatal(1);
    end
  end

  // ==========================================================================
  // Engine lemmas and request protocol
  // ==========================================================================

  // The lemmas proved on the engine harness with the queue outputs cut free
  // are checked here on the engine's own signals, domain by domain. The
  // queue checks are bound into every queue below.
  logic    [NumModules-1:0][NumDomains-1:0] enabled;
  weight_t [NumModules-1:0][NumDomains-1:0] weight;
  logic    [NumModules-1:0]                 shared;
  logic    [NumDomains-1:0]                 engine_charged;

  bdt_formal_membership u_membership (
    .domain_cfg_i (domain_cfg),
    .enabled_o    (enabled),
    .weight_o     (weight),
    .shared_o     (shared)
  );

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      engine_charged[d] = 1'b0;
      for (int unsigned m = 0; m < NumModules; m++) begin
        engine_charged[d] |= enabled[m][d] && grant[m];
      end
    end
  end

  int unsigned urgent_cycles [NumDomains];
  int unsigned urgent_taken  [NumDomains];
  int unsigned busy_windows  [NumDomains];
  int unsigned deep_extrema  [NumDomains];
  int unsigned fit_cycles    [NumDomains];
  int unsigned stopped_scans [NumDomains];
  int unsigned bypass_cycles [NumDomains];

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    bdt_formal_engine_check u_engine_check (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (domain_cfg[d]),
      .fallback_i        (fallback[d]),
      .engine_fallback_i (u_dut.u_admission.fallback_q[d]),
      .charged_i         (engine_charged[d]),
      .engine_step_i     (step_report[d]),
      .queue_step_i      (u_dut.u_admission.step_upper[d]),
      .accept_i          (u_dut.u_admission.accept[d]),
      .candidate_i       (u_dut.u_admission.candidate[d]),
      .shared_i          (u_dut.u_admission.entry_shared[d]),
      .granted_i         (u_dut.u_admission.entry_granted[d]),
      .in_flight_i       (u_dut.u_admission.entry_in_flight[d]),
      .bypass_i          (u_dut.u_admission.bypass[d]),
      .req_i             (u_dut.u_admission.entry_req[d]),
      .urgent_i          (u_dut.u_admission.entry_urgent[d]),
      .frozen_i          (u_dut.u_admission.frozen_q[d]),
      .max_suffix_i      (u_dut.u_admission.max_suffix[d]),
      .min_suffix_i      (u_dut.u_admission.min_suffix[d]),
      .engine_max_i      (u_dut.u_admission.gen_domain[d].u_window.max_q),
      .engine_min_i      (u_dut.u_admission.gen_domain[d].u_window.min_q),
      .fit_i             (u_dut.u_admission.u_bypass.fit_in_force_q[d]),
      .order_copy_i      (u_dut.u_admission.gen_domain[d].u_queue.order_q)
    );

    assign urgent_cycles[d] = u_dut.u_admission.gen_domain[d].u_queue.u_queue_check.urgent_cycles;
    assign urgent_taken[d]  = u_dut.u_admission.gen_domain[d].u_queue.u_queue_check.urgent_taken;
    assign busy_windows[d]  = u_engine_check.busy_windows;
    assign deep_extrema[d]  = u_engine_check.deep_extrema;
    assign fit_cycles[d]    = u_engine_check.fit_cycles;
    assign bypass_cycles[d] = u_engine_check.bypass_cycles;
    assign stopped_scans[d] = u_dut.u_admission.gen_domain[d].u_queue.u_scan_check.gen_all.stopped_scans;
  end

  bdt_formal_protocol_check #(
    .NUM_MODULES (NumModules),
    .PROGRESSIVE (NumModules'(1) << FormalProgModule),
    .STEPS       (FormalProgCount)
  ) u_protocol_check (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .class_i      (latency_class || protocol_class),
    .req_i        (req),
    .grant_i      (grant),
    .grant_on_i   (grant_on),
    .in_flight_i  (in_flight),
    .module_off_i (module_off)
  );

  task automatic report_lemma_traffic();
    for (int unsigned d = 0; d < NumDomains; d++) begin
      $display("formal_sim: domain %0d: %0d urgent cycles, %0d with the urgent entry due",
               d, urgent_cycles[d], urgent_taken[d]);
      $display("formal_sim: domain %0d: %0d scans stopped after an accept, %0d bypass cycles", d,
               stopped_scans[d], bypass_cycles[d]);
      $display("formal_sim: domain %0d: %0d busy windows, %0d oldest extrema set, %0d fit cycles",
               d, busy_windows[d], deep_extrema[d], fit_cycles[d]);
    end
  endtask

  function automatic logic lemma_traffic_missing();
    int unsigned due;
    int unsigned extrema;
    int unsigned fits;
    int unsigned stops;
    int unsigned bypasses;
    due      = 0;
    extrema  = 0;
    fits     = 0;
    stops    = 0;
    bypasses = 0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      due      += urgent_taken[d];
      extrema  += deep_extrema[d];
      fits     += fit_cycles[d];
      stops    += stopped_scans[d];
      bypasses += bypass_cycles[d];
    end
    return due == 0 || extrema == 0 || fits == 0 || stops == 0 || bypasses == 0;
  endfunction

  // ==========================================================================
  // Gating states, availability model and charged domains
  // ==========================================================================

  for (genvar m = 0; m < NumModules; m++) begin : g_module
    localparam bit Progressive = m == FormalProgModule;

    logic settled_clock;

    assign settled_clock = Progressive ? sub_clk_en[0][FormalProgCount-1] : clk_en[m];

    bdt_formal_gate_check #(
      .PROGRESSIVE (Progressive)
    ) u_gate_check (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .module_cfg_i    (module_cfg[m]),
      .state_i         (u_dut.u_avail.g_module[m].u_gate.state_q),
      .settle_left_i   (u_dut.u_avail.g_module[m].u_gate.settle_q),
      .latch_i         (u_dut.u_avail.g_module[m].u_gate.latch_q),
      .full_i          (u_dut.u_avail.g_module[m].full),
      .clk_en_i        (clk_en[m]),
      .available_i     (available[m]),
      .settled_clock_i (settled_clock),
      .sub_clk_en_i    (sub_clk_en[0]),
      .req_i           (req[m])
    );
  end

  // The model count and position of the checker against the interface's
  // own effective count (task edges_avail), and the domains charged at the
  // clock enables against those charged by S2 one cycle before (task budget)
  logic [NumDomains-1:0] engine_charged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) engine_charged_q <= '0;
    else        engine_charged_q <= engine_charged;
  end

  `BDT_ASSERT(a_model_count_range,
              u_checker.count_q >= sub_count_t'(1)
              && u_checker.count_q <= sub_count_t'(FormalProgCount), clk, rst_n)
  `BDT_ASSERT(a_model_position, u_checker.position_q <= 4'(u_checker.count_q), clk, rst_n)
  `BDT_ASSERT(a_model_effective, u_dut.u_avail.effective_o[0].count == u_checker.count_q, clk,
              rst_n)
  `BDT_ASSERT(a_budget_charged, u_checker.charged == engine_charged_q, clk, rst_n)

  // A progressive step is requested ON only below the count and OFF only
  // above position 0 (task requests_kept)
  `BDT_ASSERT(a_request_within_walk,
              !(req[FormalProgModule].valid && req[FormalProgModule].dir == DirOn)
              || u_checker.position_q < 4'(u_checker.count_q), clk, rst_n)
  `BDT_ASSERT(a_request_above_zero,
              !(req[FormalProgModule].valid && req[FormalProgModule].dir == DirOff)
              || u_checker.position_q != '0, clk, rst_n)

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Random episodes. In props, odd episodes are in the latency class. In
  // protocol, every episode is in the protocol class, with fallback free
  // and no latency bound.
  task automatic run_props(input bit protocol);
    string class_name;
    for (int unsigned episode = 0; episode < Episodes; episode++) begin
      @(negedge clk);
      rst_n          = 1'b0;
      latency_class  = !protocol && episode % 2 == 1;
      protocol_class = protocol;
      requested      = '0;
      draw_config();
      demand_rate    = pick(1, 8);
      idle_rate      = pick(0, 8);
      hint_rate      = pick(0, 3);
      freeze_rate    = (latency_class || protocol_class) ? 0 : pick(0, 2);
      fallback_rate  = latency_class ? 0 : pick(0, 8);
      demand         = '0;
      idle           = '0;
      hint           = '0;
      freeze         = '0;
      fallback       = '0;
      #0;
      if (!cfg_valid) begin
        $display("TEST FAILED: drawn configuration breaks the commit rules");
        $fatal(1);
      end
      repeat (ResetCycles) @(negedge clk);
      rst_n = 1'b1;
      for (int unsigned c = 0; c < EpisodeCycles; c++) begin
        drive_cycle();
        @(negedge clk);
      end
      if (latency_class || protocol_class) class_requests += $countones(requested);
    end

    class_name = protocol ? "protocol" : "latency";
    $display("formal_sim: %0d ON grants, %0d OFF grants, %0d requests in the %s class",
             on_grants, off_grants, class_requests, class_name);
    $display("formal_sim: %0d progressive walks to ON, %0d grant cycles with a domain on fallback",
             walks, fallback_grants);
    $display("formal_sim: %0d walks at a count below %0d, %0d count changes taken idle on",
             short_walks, FormalProgCount, count_loads_on);
    report_lemma_traffic();
    if (on_grants == 0 || off_grants == 0 || class_requests == 0 || walks == 0
        || fallback_grants == 0 || short_walks == 0 || count_loads_on == 0
        || lemma_traffic_missing()) begin
      $display("TEST FAILED: no traffic through the checker");
      $fatal(1);
    end
  endtask

  // Module 6 is shared by domains 0 and 1 at weight 2 against a window
  // budget of 3, module 0 fills the window of domain 0 first. Cycle 1 is the
  // first cycle after reset.
  task automatic run_shared_case();
    logic granted;
    domain_cfg = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      domain_cfg[d].normal   = '{up: 8'd2, down: 8'd2, window_up: 10'd3, window_down: 10'd3};
      domain_cfg[d].fallback = domain_cfg[d].normal;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        domain_cfg[d].order[e]        = entry_id_t'(e);
        domain_cfg[d].entry[e].enable = FormalFloorplan[d][e].valid;
        if (FormalFloorplan[d][e].valid && d < 2
            && FormalFloorplan[d][e].module_id inside {module_id_t'(0), module_id_t'(2),
                                                       module_id_t'(6)}) begin
          domain_cfg[d].entry[e].weight = weight_t'(2);
        end
      end
    end
    aging_threshold = age_t'(4);
    module_cfg      = '0;
    latency_class   = 1'b1;
    granted         = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 1; c <= CaseCycles; c++) begin
      demand    = '0;
      demand[0] = c == 1;
      demand[6] = c == 2;
      @(posedge clk);
      $display("cycle %0d: grants %b, denied in domain 0: %0d, in domain 1: %0d", c, grant,
               u_dut.u_admission.denied_o[0], u_dut.u_admission.denied_o[1]);
      if (grant[6]) granted = 1'b1;
      @(negedge clk);
    end
    if (!granted) begin
      $display("TEST FAILED: module 6 not granted in %0d cycles", CaseCycles);
      $fatal(1);
    end
  endtask

  // Modules 0, 1 and 6 of domain 0 carry weight 4 against normal budgets of
  // 4 and fallback budgets of 12. The three are woken one window apart,
  // parked together while domain 0 is on fallback, and module 0 is hinted
  // awake through the bypass once fallback has dropped. Every window then
  // charged against the normal set must stay within -4.
  task automatic run_fallback_bypass();
    logic [NumModules-1:0] domain_modules;
    logic [NumModules-1:0] parking;
    logic                  off_seen;
    logic                  was_off;
    logic                  bypassed;
    logic                  woken;
    domain_modules = NumModules'(11'b000_0100_0011);
    domain_cfg     = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      domain_cfg[d].normal   = '{up: 8'd4, down: 8'd4, window_up: 10'd4, window_down: 10'd4};
      domain_cfg[d].fallback = '{up: 8'd12, down: 8'd12, window_up: 10'd12, window_down: 10'd12};
      for (int unsigned e = 0; e < NumEntries; e++) begin
        domain_cfg[d].order[e] = entry_id_t'(e);
        if (FormalFloorplan[d][e].valid) begin
          domain_cfg[d].entry[e].enable = (d == 0) == domain_modules[FormalFloorplan[d][e].module_id];
          if (d == 0 && domain_modules[FormalFloorplan[d][e].module_id]) begin
            domain_cfg[d].entry[e].weight = weight_t'(4);
          end
        end
      end
    end
    aging_threshold = age_t'(255);
    module_cfg      = '0;
    latency_class   = 1'b0;
    bypassed        = 1'b0;
    off_seen        = 1'b0;
    was_off         = 1'b0;
    woken           = 1'b0;
    #0;
    if (!cfg_valid) begin
      $display("TEST FAILED: directed configuration breaks the commit rules");
      $fatal(1);
    end
    repeat (ResetCycles) @(negedge clk);
    rst_n  = 1'b1;
    demand = domain_modules;
    repeat (CaseCycles / 2) @(negedge clk);
    if ((clk_en & domain_modules) != domain_modules) begin
      $display("TEST FAILED: modules of domain 0 not woken in %0d cycles", CaseCycles / 2);
      $fatal(1);
    end
    fallback[0] = 1'b1;
    repeat (2) @(negedge clk);
    demand = '0;
    idle   = domain_modules;
    // The OFF step of -12 taken under fallback leaves a window deeper than
    // the normal window_down of 4, so neither the bypass nor the scan may
    // wake module 0 until that step has left the window. The checker's
    // window assertions judge every step.
    for (int unsigned c = 0; c < CaseCycles / 2 && !woken; c++) begin
      @(posedge clk);
      $display("cycle %0d after parking: grants %b, OFF states %b, step of domain 0: %0d", c,
               grant, module_off, step_report[0]);
      if (u_dut.u_admission.u_bypass.module_bypass_o[0]) bypassed = 1'b1;
      if (was_off && clk_en[0]) woken = 1'b1;
      if (module_off[0]) was_off = 1'b1;
      for (int unsigned m = 0; m < NumModules; m++) begin
        parking[m] = req[m].valid && req[m].dir == DirOff;
      end
      @(negedge clk);
      // Fallback drops once the three OFF requests are registered, so S1
      // still takes them under it. Module 0 is hinted one cycle after it is
      // OFF, when the fit bits taken without fallback are ready.
      if ((parking & domain_modules) == domain_modules) fallback[0] = 1'b0;
      hint[0] = off_seen && !woken;
      off_seen = module_off[0];
      if (module_off[0]) idle[0] = 1'b0;
    end
    if (!woken) begin
      $display("TEST FAILED: module 0 not woken again in %0d cycles", CaseCycles / 2);
      $fatal(1);
    end
    $display("module 0 woken %s", bypassed ? "through the bypass" : "through the request register");
    // S2 grants the bypass in the next cycle and the checker charges the
    // step at the clock enable, one cycle after the grant.
    repeat (4) @(negedge clk);
  endtask

  // Modules 6 and 8 are shared by domains 0 and 1, modules 0, 1 and 9 are
  // certain in domain 0 and 2, 3 and 10 in domain 1, all at weight 1
  // against budgets of 1, so every grant closes its domains for a window.
  // The certain modules of domain 0 and then those of domain 1 keep the two
  // shared modules out until module 6 is urgent. Module 8, registered in
  // the same cycle, is urgent only once module 6 is in flight, and then
  // waits for the step of module 6 to leave the window.
  localparam int unsigned PairSecondCycle = 23;

  task automatic run_starved_pair();
    logic [NumModules-1:0] first_modules;
    logic [NumModules-1:0] second_modules;
    module_id_t            id;
    int unsigned           registered;
    int unsigned           granted;
    first_modules  = NumModules'(11'b011_0100_0011);
    second_modules = NumModules'(11'b100_0000_1100);
    domain_cfg     = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      domain_cfg[d].normal   = '{up: 8'd1, down: 8'd1, window_up: 10'd1, window_down: 10'd1};
      domain_cfg[d].fallback = domain_cfg[d].normal;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        id                            = FormalFloorplan[d][e].module_id;
        domain_cfg[d].order[e]        = entry_id_t'(e);
        domain_cfg[d].entry[e].enable = FormalFloorplan[d][e].valid
                                     && !(d >= 1 && id == module_id_t'(9))
                                     && !(d == 2 && id == module_id_t'(8))
                                     && !(d == 3 && id == module_id_t'(10));
        if (FormalFloorplan[d][e].valid && d < 2
            && !(id inside {module_id_t'(4), module_id_t'(5), module_id_t'(7)})) begin
          domain_cfg[d].entry[e].weight = weight_t'(1);
        end
      end
    end
    aging_threshold = age_t'(AgingClassMax);
    module_cfg      = '0;
    latency_class   = 1'b1;
    requested       = '0;
    registered      = 0;
    granted         = 0;
    #0;
    if (!cfg_valid) begin
      $display("TEST FAILED: directed configuration breaks the commit rules");
      $fatal(1);
    end
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 1; c <= 2 * CaseCycles && granted == 0; c++) begin
      demand = '0;
      if (c == 1) demand = first_modules;
      if (c == PairSecondCycle) demand = second_modules;
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (req[m].valid) requested[m] = 1'b1;
        if (requested[m]) demand[m] = 1'b0;
      end
      @(posedge clk);
      if (req[8].valid && registered == 0) registered = c;
      if (grant != '0) $display("cycle %0d: grants %b", c, grant);
      if (grant[8]) granted = c;
      @(negedge clk);
    end
    if (registered == 0 || granted == 0) begin
      $display("TEST FAILED: module 8 not registered and granted in %0d cycles", 2 * CaseCycles);
      $fatal(1);
    end
    $display("module 8 registered in cycle %0d and granted in cycle %0d, %0d cycles later",
             registered, granted, granted - registered);
  endtask

  string       test_name;
  int unsigned seed;

  initial begin
    cycles          = 0;
    on_grants       = 0;
    off_grants      = 0;
    class_requests  = 0;
    walks           = 0;
    short_walks     = 0;
    count_loads_on  = 0;
    fallback_grants = 0;
    rst_n           = 1'b0;
    demand          = '0;
    idle            = '0;
    hint            = '0;
    freeze          = '0;
    fallback        = '0;
    sub_count       = sub_count_t'(FormalProgCount);
    latency_class   = 1'b0;
    protocol_class  = 1'b0;
    domain_cfg      = '0;
    module_cfg      = '0;
    aging_threshold = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    case (test_name)
      "props":           run_props(1'b0);
      "protocol":        run_props(1'b1);
      "shared_case":     run_shared_case();
      "fallback_bypass": run_fallback_bypass();
      "starved_pair":    run_starved_pair();
      default: begin
        $display("TEST FAILED: unknown test '%s'", test_name);
        $fatal(1);
      end
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule

// ============================================================================
// Checker
// ============================================================================

bind bdt_formal_sim bdt_formal_checker u_checker (
  .clk_i           (clk),
  .rst_ni          (rst_n),
  .domain_cfg_i    (domain_cfg),
  .module_cfg_i    (module_cfg),
  .latency_class_i (latency_class),
  .demand_i        (demand),
  .hint_i          (hint),
  .idle_i          (idle),
  .freeze_i        (freeze),
  .fallback_i      (fallback),
  .req_i           (req),
  .grant_i         (grant),
  .grant_on_i      (grant_on),
  .in_flight_i     (in_flight),
  .module_off_i    (module_off),
  .clk_en_i        (clk_en),
  .available_i     (available),
  .sub_clk_en_i    (sub_clk_en),
  .sub_count_i     (sub_count),
  .step_i          (step_report)
);

// ============================================================================
// Port contract and urgent lemma of every queue
// ============================================================================

bind bdt_adm_queue bdt_formal_queue_check #(
  .NUM_ENTRIES         (NUM_ENTRIES),
  .PROGRESSIVE_ENTRIES (PROGRESSIVE_ENTRIES)
) u_queue_check (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .cfg_i             (cfg_i),
  .candidate_i       (candidate_i),
  .req_i             (req_i),
  .in_flight_i       (in_flight_i),
  .shared_i          (shared_i),
  .urgent_i          (urgent_i),
  .frozen_i          (frozen_i),
  .hold_i            (hold_i),
  .max_suffix_i      (max_suffix_i),
  .min_suffix_i      (min_suffix_i),
  .granted_i         (granted_i),
  .bypass_i          (bypass_i),
  .accept_i          (accept_o),
  .step_upper_pair_i (step_upper_pair_o),
  .step_lower_pair_i (step_lower_pair_o),
  .step_upper_i      (step_upper_o),
  .step_lower_i      (step_lower_o),
  .queue_urgent_i    (urgent_o),
  .requested_i       (requested_o),
  .accepted_i        (accepted_o),
  .accept_next_i     (accept_d),
  .order_copy_i      (order_q),
  .shared_copy_i     (shared_q),
  .candidate_copy_i  (candidate_q),
  .accept_dir_copy_i (accept_dir_q)
);

// ============================================================================
// Scan lemmas of every queue
// ============================================================================

bind bdt_adm_queue bdt_formal_scan_check #(
  .NUM_ENTRIES         (NUM_ENTRIES),
  .PROGRESSIVE_ENTRIES (PROGRESSIVE_ENTRIES)
) u_scan_check (
  .clk_i                 (clk_i),
  .rst_ni                (rst_ni),
  .cfg_i                 (cfg_i),
  .req_i                 (req_i),
  .max_suffix_i          (max_suffix_i),
  .min_suffix_i          (min_suffix_i),
  .granted_i             (granted_i),
  .bypass_i              (bypass_i),
  .order_q_i             (order_q),
  .head_q_i              (head_q),
  .head_d_i              (head_d),
  .slot_entry_q_i        (slot_entry_q),
  .slot_entry_d_i        (slot_entry_d),
  .shared_q_i            (shared_q),
  .accept_d_i            (accept_d),
  .accept_dir_d_i        (accept_dir_d),
  .accept_dir_q_i        (accept_dir_q),
  .pending_i             (u_scan.pending),
  .urgent_entry_i        (u_scan.urgent_entry),
  .accept_scan_i         (u_scan.accept_scan),
  .urgent_i              (u_scan.urgent),
  .scan_enable_i         (u_scan.scan_enable),
  .urgent_pass_i         (u_scan.urgent_pass),
  .budget_i              (u_scan.budget),
  .slot_select_i         (u_scan.slot_select),
  .slot_over_i           (u_scan.slot_over),
  .slot_pending_i        (u_scan.slot_pending),
  .certain_slot_value_i  (u_scan.certain_slot_value),
  .shared_slot_up_i      (u_scan.shared_slot_up),
  .shared_slot_down_i    (u_scan.shared_slot_down),
  .certain_sum_i         (u_scan.certain_sum),
  .shared_up_sum_i       (u_scan.shared_up_sum),
  .shared_down_sum_i     (u_scan.shared_down_sum),
  .certain_total_i       (u_scan.certain_total),
  .step_upper_pair_i     (u_scan.step_upper_pair),
  .step_lower_pair_i     (u_scan.step_lower_pair),
  .upper_cycle_i         (u_scan.upper_cycle),
  .lower_margin_i        (u_scan.lower_margin),
  .upper_window_room_i   (u_scan.upper_window_room),
  .lower_window_room_i   (u_scan.lower_window_room),
  .upper_cycle_shared_i  (u_scan.upper_cycle_shared),
  .upper_window_shared_i (u_scan.upper_window_shared),
  .lower_cycle_shared_i  (u_scan.lower_cycle_shared),
  .lower_window_shared_i (u_scan.lower_window_shared)
);
