// ============================================================================
// bdt_adm_directed_pkg.sv : directed tests of the admission engine
// ============================================================================

package bdt_adm_directed_pkg;

  import bdt_pkg::*;

  localparam int unsigned NumModules = FormalModules;
  localparam int unsigned NumDomains = FormalDomains;
  localparam int unsigned NumEntries = FormalEntries;
  localparam floorplan_t  Floorplan  = FormalFloorplan;
  localparam int unsigned CycleLimit = 2000;

  // Modules of the formal floorplan used below
  localparam int unsigned ModuleA     = 0;  // domain 0 only
  localparam int unsigned ModuleB     = 1;  // domain 0 only
  localparam int unsigned ModuleC     = 2;  // domain 1 only
  localparam int unsigned ModuleD     = 3;  // domain 1 only
  localparam int unsigned ModuleE     = 4;  // domain 2 only
  localparam int unsigned ModuleShare = 7;  // domains 2 and 3

  localparam int unsigned BaseWeight = 4;

  // Domain 0 holds five certain modules at the positions below; modules 6,
  // 8 and 9 have their entries in the other domains disabled. Position 1
  // holds entry 5, which has no module.
  localparam int unsigned RoomStep  = 0;  // position 2, weight 15
  localparam int unsigned RoomFirst = 1;  // position 3, weight 12
  localparam int unsigned RoomLast  = 8;  // position 4, weight 10
  localparam int unsigned RoomProbe = 9;  // position 5, weight 13
  localparam int unsigned RoomSpare = 6;  // position 0, weight 11

  // The tests are methods, each compiled as a function of its own. The
  // testbench applies the inputs below to the engine on the apply event and
  // copies the outputs back one time unit later.
  class bdt_adm_directed;

    // ========================================================================
    // Engine pins
    // ========================================================================

    logic                                 rst_n;
    domain_cfg_t [NumDomains-1:0]         domain_cfg;
    age_t                                 aging_threshold;
    request_t    [NumModules-1:0]         req;
    logic        [NumModules-1:0]         module_off;
    logic        [NumModules-1:0]         hint;
    logic        [NumDomains-1:0]         freeze;
    logic        [NumDomains-1:0]         fallback;
    logic                                 hold;
    logic        [NumModules-1:0]         grant;
    logic        [NumModules-1:0]         grant_on;
    logic        [NumModules-1:0]         in_flight;
    logic                                 s2_busy;
    sum_t        [NumDomains-1:0]         step_upper;
    sum_t        [NumDomains-1:0]         step_lower;
    logic        [NumDomains-1:0][EntryIdWidth:0] denied;

    event                                 apply;
    event                                 settled;
    event                                 rising;
    event                                 falling;

    // ========================================================================
    // Test state
    // ========================================================================

    string                                test_name;
    int unsigned                          seed;
    longint                               cycle;
    // Exact steps of the last cycles of S2, newest first, summed from the
    // grants and the weights of the configuration
    sum_t                                 history [NumDomains][WindowLength];
    // Entries of domain 0 that the scan of the cycle before left pending
    int unsigned                          denied_before;

    // ========================================================================
    // Cycle loop
    // ========================================================================

    function void fail(input string reason);
      $display("TEST FAILED: cycle %0d: %s", cycle, reason);
      $fatal(1, "test %s seed %0d failed", test_name, seed);
    endfunction

    // Inputs change after the falling edge; outputs are read once they settle
    task tick();
      ->apply;
      @(rising);
      @(falling);
      cycle++;
      if (cycle > CycleLimit) fail("watchdog");
    endtask

    task settle();
      ->apply;
      @(settled);
    endtask

    // Every domain enabled with the same weight and roomy budgets, identity
    // order and no urgency
    function void base_config();
      for (int unsigned d = 0; d < NumDomains; d++) begin
        domain_cfg[d]                    = '0;
        domain_cfg[d].normal.up          = budget_t'(16);
        domain_cfg[d].normal.down        = budget_t'(16);
        domain_cfg[d].normal.window_up   = window_budget_t'(32);
        domain_cfg[d].normal.window_down = window_budget_t'(32);
        domain_cfg[d].fallback           = domain_cfg[d].normal;
        for (int unsigned e = 0; e < NumEntries; e++) begin
          domain_cfg[d].order[e]        = entry_id_t'(e);
          domain_cfg[d].entry[e].enable = Floorplan[d][e].valid;
          domain_cfg[d].entry[e].weight = Floorplan[d][e].valid ? weight_t'(BaseWeight) : '0;
        end
      end
      aging_threshold = '1;
    endfunction

    function int entry_of(input int unsigned d, input int unsigned m);
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == m) return e;
      end
      return -1;
    endfunction

    // Every module off, nothing requested or hinted
    task restart();
      rst_n      = 1'b0;
      req        = '0;
      module_off = '1;
      hint       = '0;
      freeze     = '0;
      fallback   = '0;
      hold       = 1'b0;
      repeat (2) tick();
      rst_n = 1'b1;
      repeat (3) tick();
    endtask

    function void expect_grants(input logic [NumModules-1:0] modules,
                                input logic [NumModules-1:0] on, input string what);
      if (grant !== modules) fail($sformatf("%s: grant_o %b, expected %b", what, grant, modules));
      if ((grant_on & modules) !== on) begin
        fail($sformatf("%s: grant_on_o %b, expected %b", what, grant_on & modules, on));
      end
    endfunction

    // ========================================================================
    // Idle-domain bypass
    // ========================================================================

    // A lone hint in idle domains is accepted in its cycle and granted ON in
    // the next one; a hint that shares a domain with another hint or with a
    // request is not.
    task hint_alone(input int unsigned m, input string what);
      logic [NumModules-1:0] one;
      one     = '0;
      one[m]  = 1'b1;
      hint[m] = 1'b1;
      settle();
      expect_grants('0, '0, {what, ", hint cycle"});
      tick();
      hint[m] = 1'b0;
      settle();
      expect_grants(one, one, {what, ", cycle after the hint"});
      tick();
      module_off[m] = 1'b0;
      repeat (10) tick();
    endtask

    task test_bypass_lone_hint();
      logic [NumModules-1:0] pair;
      base_config();
      restart();

      hint_alone(ModuleE, "hint of a module in one domain");
      hint_alone(ModuleShare, "hint of a module in two domains");

      // Two hints in domain 0 crowd each other out
      pair          = '0;
      pair[ModuleA] = 1'b1;
      pair[ModuleB] = 1'b1;
      hint          = pair;
      tick();
      hint = '0;
      settle();
      expect_grants('0, '0, "two hints in one domain");
      if (in_flight !== '0) fail($sformatf("in_flight_o %b after crowded hints", in_flight));
      repeat (4) tick();

      // A request in domain 1 keeps a hint there out of the bypass
      req[ModuleD]   = '{valid: 1'b1, dir: DirOn};
      hint[ModuleC]  = 1'b1;
      tick();
      hint[ModuleC] = 1'b0;
      settle();
      if (grant[ModuleC] !== 1'b0) fail("hint bypassed beside a request in its domain");
      if (grant[ModuleD] !== 1'b1) fail("request not granted in an otherwise idle domain");
      tick();
      req[ModuleD]        = '0;
      module_off[ModuleD] = 1'b0;
      repeat (4) tick();
    endtask

    // ========================================================================
    // Denied entry-cycles
    // ========================================================================

    // Every pending entry that the scan does not accept in a cycle is one
    // denied entry-cycle of its domain. The queue registers its denied
    // entries, so denied_o gives the scan of the cycle before.
    function void expect_denied(input int unsigned domain, input int unsigned count,
                                input string what);
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (denied[d] !== ((d == domain) ? (EntryIdWidth + 1)'(count) : '0)) begin
          fail($sformatf("%s: denied_o[%0d] %0d, expected %0d", what, d, denied[d],
                         (d == domain) ? count : 0));
        end
      end
    endfunction

    task test_denied_count();
      base_config();
      // Only one of the two heavy modules fits the per-cycle budget of domain 0
      domain_cfg[0].normal.up                          = budget_t'(8);
      domain_cfg[0].entry[entry_of(0, ModuleA)].weight = weight_t'(6);
      domain_cfg[0].entry[entry_of(0, ModuleB)].weight = weight_t'(6);
      restart();

      repeat (3) begin
        settle();
        expect_denied(0, 0, "idle cycle");
        tick();
      end

      req[ModuleA] = '{valid: 1'b1, dir: DirOn};
      req[ModuleB] = '{valid: 1'b1, dir: DirOn};
      settle();
      expect_denied(0, 0, "scan of two requests not yet counted");
      tick();
      settle();
      expect_grants(1 << ModuleA, 1 << ModuleA, "first grant");
      expect_denied(0, 1, "two requests, one fits");
      tick();
      req[ModuleA]        = '0;
      module_off[ModuleA] = 1'b0;
      settle();
      expect_grants(1 << ModuleB, 1 << ModuleB, "second grant");
      expect_denied(0, 0, "second request alone");
      tick();
      req[ModuleB]        = '0;
      module_off[ModuleB] = 1'b0;

      repeat (3) begin
        settle();
        expect_denied(0, 0, "idle cycle after the grants");
        tick();
      end
    endtask

    // ========================================================================
    // Budgets under aging and shared modules
    // ========================================================================

    function void clear_history();
      foreach (history[d, i]) history[d][i] = '0;
    endfunction

    function void check_step();
      sum_t grant_step;
      sum_t window;
      for (int unsigned d = 0; d < NumDomains; d++) begin
        grant_step = '0;
        for (int unsigned e = 0; e < NumEntries; e++) begin
          if (Floorplan[d][e].valid && domain_cfg[d].entry[e].enable
              && grant[int'(Floorplan[d][e].module_id)]) begin
            grant_step += grant_on[int'(Floorplan[d][e].module_id)]
                              ? sum_t'(domain_cfg[d].entry[e].weight)
                              : -sum_t'(domain_cfg[d].entry[e].weight);
          end
        end
        // No module of this bench is progressive, so both steps are exact.
        if (step_upper[d] !== grant_step) begin
          fail($sformatf("step_upper_o[%0d] %0d, grants give %0d", d, step_upper[d], grant_step));
        end
        if (step_lower[d] !== grant_step) begin
          fail($sformatf("step_lower_o[%0d] %0d, grants give %0d", d, step_lower[d], grant_step));
        end
        for (int i = WindowLength - 1; i > 0; i--) history[d][i] = history[d][i-1];
        history[d][0] = grant_step;
        window = '0;
        for (int unsigned i = 0; i < WindowLength; i++) window += history[d][i];
        if (grant_step > sum_t'(domain_cfg[d].normal.up)
            || grant_step < -sum_t'(domain_cfg[d].normal.down)) begin
          fail($sformatf("domain %0d steps by %0d, budgets %0d and %0d", d, grant_step,
                         domain_cfg[d].normal.up, domain_cfg[d].normal.down));
        end
        if (window > sum_t'(domain_cfg[d].normal.window_up)
            || window < -sum_t'(domain_cfg[d].normal.window_down)) begin
          fail($sformatf("domain %0d window sum %0d, budgets %0d and %0d", d, window,
                         domain_cfg[d].normal.window_up, domain_cfg[d].normal.window_down));
        end
      end
    endfunction

    // Requests every listed module in one direction and acts as the request
    // register: a transition granted in cycle g leaves req_i in g + 1.
    task serve(input logic [NumModules-1:0] modules, input dir_e dir,
               input int unsigned limit, input string what);
      logic [NumModules-1:0] waiting;
      logic [NumModules-1:0] granted;
      longint                start;
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (modules[m]) req[m] = '{valid: 1'b1, dir: dir};
      end
      waiting = modules;
      start   = cycle;
      while (waiting != '0) begin
        settle();
        check_step();
        granted = grant;
        for (int unsigned m = 0; m < NumModules; m++) begin
          if (granted[m] && (!waiting[m] || grant_on[m] !== (dir == DirOn))) begin
            fail($sformatf("%s: module %0d granted %s without that request", what, m,
                           grant_on[m] ? "ON" : "OFF"));
          end
        end
        tick();
        for (int unsigned m = 0; m < NumModules; m++) begin
          if (granted[m]) begin
            req[m]        = '0;
            module_off[m] = (dir == DirOff);
          end
        end
        waiting &= ~granted;
        if (cycle - start > limit) begin
          fail($sformatf("%s: modules %b still waiting after %0d cycles", what, waiting, limit));
        end
      end
      repeat (WindowLength) begin
        settle();
        check_step();
        tick();
      end
    endtask

    task test_aging_shared();
      logic [NumModules-1:0] shared_modules;
      logic [NumModules-1:0] every_module;
      base_config();
      restart();
      clear_history();

      // Shared modules alone all fit, so each scan ends without a stop
      shared_modules = '0;
      for (int unsigned m = 6; m < NumModules; m++) shared_modules[m] = 1'b1;
      serve(shared_modules, DirOn, 100, "shared modules on");
      serve(shared_modules, DirOff, 100, "shared modules off");

      // One weight per cycle and two per window: most requests wait, age
      // together and become urgent in turn
      for (int unsigned d = 0; d < NumDomains; d++) begin
        domain_cfg[d].normal.up          = budget_t'(BaseWeight);
        domain_cfg[d].normal.down        = budget_t'(BaseWeight);
        domain_cfg[d].normal.window_up   = window_budget_t'(2 * BaseWeight);
        domain_cfg[d].normal.window_down = window_budget_t'(2 * BaseWeight);
      end
      aging_threshold = age_t'(2);
      every_module    = '1;
      serve(every_module, DirOn, 400, "every module on");
      serve(every_module, DirOff, 400, "every module off");
    endtask

    // ========================================================================
    // Window rooms with the empty suffix
    // ========================================================================

    function void room_config(input int unsigned window_up,
                              input int unsigned window_down);
      base_config();
      for (int unsigned d = 1; d < NumDomains; d++) begin
        for (int unsigned e = 0; e < NumEntries; e++) begin
          if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) inside
              {RoomLast, RoomProbe, RoomSpare}) begin
            domain_cfg[d].entry[e].enable = 1'b0;
          end
        end
      end
      domain_cfg[0].normal.up                            = budget_t'(40);
      domain_cfg[0].normal.down                          = budget_t'(40);
      domain_cfg[0].normal.window_up                     = window_budget_t'(window_up);
      domain_cfg[0].normal.window_down                   = window_budget_t'(window_down);
      domain_cfg[0].fallback                             = domain_cfg[0].normal;
      domain_cfg[0].entry[entry_of(0, RoomStep)].weight  = weight_t'(15);
      domain_cfg[0].entry[entry_of(0, RoomFirst)].weight = weight_t'(12);
      domain_cfg[0].entry[entry_of(0, RoomLast)].weight  = weight_t'(10);
      domain_cfg[0].entry[entry_of(0, RoomProbe)].weight = weight_t'(13);
      domain_cfg[0].entry[entry_of(0, RoomSpare)].weight = weight_t'(11);
      domain_cfg[0].order[0] = entry_id_t'(entry_of(0, RoomSpare));
      domain_cfg[0].order[1] = entry_id_t'(5);
      domain_cfg[0].order[2] = entry_id_t'(entry_of(0, RoomStep));
      domain_cfg[0].order[3] = entry_id_t'(entry_of(0, RoomFirst));
      domain_cfg[0].order[4] = entry_id_t'(entry_of(0, RoomLast));
      domain_cfg[0].order[5] = entry_id_t'(entry_of(0, RoomProbe));
    endfunction

    function logic [NumModules-1:0] modules_of(input int unsigned first,
                                               input int second = -1);
      logic [NumModules-1:0] mask;
      mask        = '0;
      mask[first] = 1'b1;
      if (second >= 0) mask[second] = 1'b1;
      return mask;
    endfunction

    // One cycle of a directed sequence: S2 grants and the in-flight set of the
    // cycle, the entries of domain 0 that its S1 leaves pending, then the
    // budget checks. The denied count of the scan is seen on denied_o one
    // cycle later. Granted modules leave req_i in the next cycle, as they
    // leave the request register.
    task expect_cycle(input logic [NumModules-1:0] granted,
                      input logic [NumModules-1:0] granted_on,
                      input int unsigned left_pending, input string what);
      settle();
      expect_grants(granted, granted_on, what);
      if (in_flight !== granted) begin
        fail($sformatf("%s: in_flight_o %b, expected %b", what, in_flight, granted));
      end
      expect_denied(0, denied_before, {what, ", denied by the scan before"});
      denied_before = left_pending;
      check_step();
      tick();
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (granted[m]) begin
          req[m]        = '0;
          module_off[m] = !granted_on[m];
        end
      end
    endtask

    task request(input logic [NumModules-1:0] modules, input dir_e dir);
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (modules[m]) req[m] = '{valid: 1'b1, dir: dir};
      end
    endtask

    task quiet_cycles(input int unsigned count, input string what);
      repeat (count) expect_cycle('0, '0, 0, what);
    endtask

    // The certain head of domain 0 is read through a scan: of two ON requests
    // at positions 4 and 5 whose weights exceed the window budget together,
    // only the one the scan visits first is accepted. Position 5 goes first
    // only from a head at 5.
    task probe_head_at_last(input dir_e dir, input string what);
      logic [NumModules-1:0] pair;
      pair = modules_of(RoomLast, RoomProbe);
      request(pair, dir);
      expect_cycle('0, '0, 1, {what, ", both pending"});
      expect_cycle(modules_of(RoomProbe), (dir == DirOn) ? modules_of(RoomProbe) : '0, 1,
                   {what, ", position 5 granted first"});
    endtask

    // S2 steps h = +sign x 15 in cycle t while two certain requests of the
    // opposite direction wait at positions 3 and 4, with the certain head at
    // 3. The window that holds the new step may leave h out, so the scan
    // accepts position 3 and stops at position 4, which waits until the step
    // of position 3 leaves the suffixes after cycle t + 7.
    task run_window_room(input dir_e wait_dir, input string side);
      dir_e step_dir;
      logic [NumModules-1:0] both;
      logic [NumModules-1:0] on_if_waiting;
      step_dir      = (wait_dir == DirOn) ? DirOff : DirOn;
      both          = modules_of(RoomFirst, RoomLast);
      on_if_waiting = (wait_dir == DirOn) ? '1 : '0;
      restart();
      clear_history();
      denied_before = 0;

      // Modules start in the state their requests need
      if (step_dir == DirOff) begin
        request(modules_of(RoomStep), DirOn);
        expect_cycle('0, '0, 0, {side, ": setup, step module accepted"});
        expect_cycle(modules_of(RoomStep), modules_of(RoomStep), 0, {side, ": setup grant"});
      end else begin
        request(both, DirOn);
        expect_cycle('0, '0, 0, {side, ": setup, waiting modules accepted"});
        expect_cycle(both, both, 0, {side, ": setup grant"});
      end
      quiet_cycles(WindowLength, {side, ": setup history clears"});

      // t - 1: the step module at position 2 is accepted and the head moves to 3
      request(modules_of(RoomStep), step_dir);
      expect_cycle('0, '0, 0, {side, ": t - 1, step accepted"});

      // t: h(t) = -+15; position 3 accepted, position 4 stopped
      request(both, wait_dir);
      expect_cycle(modules_of(RoomStep), (step_dir == DirOn) ? modules_of(RoomStep) : '0, 1,
                   {side, ": t, position 3 accepted and position 4 stopped"});

      // t + 1: position 3 granted; the head stays at 4
      expect_cycle(modules_of(RoomFirst), on_if_waiting & modules_of(RoomFirst), 1,
                   {side, ": t + 1, position 3 granted"});
      for (int unsigned k = 2; k <= 7; k++) begin
        expect_cycle('0, '0, 1, $sformatf("%s: t + %0d, position 4 still outside the window", side, k));
      end

      // t + 8: the step of position 3 has left every suffix
      expect_cycle('0, '0, 0, {side, ": t + 8, position 4 accepted"});
      expect_cycle(modules_of(RoomLast), on_if_waiting & modules_of(RoomLast), 0,
                   {side, ": t + 9, position 4 granted"});

      // Head after position 4 was accepted without a stop: 5
      if (wait_dir == DirOn) begin
        request(both, DirOff);
        expect_cycle('0, '0, 0, {side, ": probe setup, positions 3 and 4 accepted OFF"});
        expect_cycle(both, '0, 0, {side, ": probe setup grant"});
        probe_head_at_last(DirOn, {side, ": head probe"});
      end else begin
        request(modules_of(RoomLast, RoomProbe), DirOn);
        expect_cycle('0, '0, 0, {side, ": probe setup, positions 4 and 5 accepted ON"});
        expect_cycle(modules_of(RoomLast, RoomProbe), modules_of(RoomLast, RoomProbe), 0,
                     {side, ": probe setup grant"});
        probe_head_at_last(DirOff, {side, ": head probe"});
      end

      // The stopped entry follows once the window allows it
      serve(modules_of(RoomLast), (wait_dir == DirOn) ? DirOn : DirOff, 20, {side, ": probe drain"});
    endtask

    task test_q1_window_room_up();
      room_config(20, 40);
      run_window_room(DirOn, "up");
    endtask

    task test_q1_window_room_down();
      room_config(40, 20);
      run_window_room(DirOff, "down");
    endtask

    // ========================================================================
    // Test selection
    // ========================================================================

    task run();
      rst_n = 1'b0;
      cycle = 0;
      base_config();
      req        = '0;
      module_off = '1;
      hint       = '0;
      freeze     = '0;
      fallback   = '0;
      hold       = 1'b0;

      if (!$value$plusargs("test=%s", test_name)) test_name = "";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      $display("admission directed bench, test %s, seed %0d", test_name, seed);
      ->apply;
      @(falling);

      case (test_name)
        "bypass_lone_hint": test_bypass_lone_hint();
        "denied_count":     test_denied_count();
        "aging_shared":     test_aging_shared();
        "q1_window_room_up":   test_q1_window_room_up();
        "q1_window_room_down": test_q1_window_room_down();
        default:            fail($sformatf("unknown test '%s'", test_name));
      endcase

      $display("  %0d cycles", cycle);
      $display("TEST PASSED");
      $finish;
    endtask

  endclass

endpackage
