// ============================================================================
// bdt_tb_tests.svh : test sequences of the top-level testbench
// ============================================================================

// Included inside module bdt_tb_top.

// ============================================================================
// Tests
// ============================================================================

// ----------------------------------------------------------------------------
// random
// ----------------------------------------------------------------------------

task automatic test_random();
  /*verilator no_inline_task*/
  int unsigned cycles;
  int unsigned phases;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  if (!$value$plusargs("hint_per_mille=%d", hint_per_mille)) hint_per_mille = 60;
  cycle_limit = cycles + 30000;
  random_traffic(10);
  reset_for(3);
  phases = cycles / 2500 + 1;
  for (int unsigned phase = 0; phase < phases; phase++) begin
    ticks((phase + 1 == phases) ? cycles % 2500 : 2500);
    if (phase + 1 != phases) random_traffic(10);
  end
  drain(20000);
  $display("  modules left on by a sticky flag: %0d", flagged_on());
  expect_no_stuck_flag("random");
  report_figures();
endtask

// ----------------------------------------------------------------------------
// reset_mid_traffic
// ----------------------------------------------------------------------------

// Probe module 22 is alone in domain 0 once the other modules of that domain are
// held low, so its first wake after reset has a fixed timing.
task automatic test_reset_mid_traffic();
  /*verilator no_inline_task*/
  int unsigned probe;
  int unsigned hold;
  longint      first;
  bit          quiet [MaxModules];
  cycle_limit = 60000;
  probe = ModBr0;
  for (int unsigned m = 0; m < NumModules; m++) begin
    quiet[m] = 1'b0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (Floorplan[0][e].valid && int'(Floorplan[0][e].module_id) == m) quiet[m] = 1'b1;
    end
  end

  random_traffic(10);
  reset_for(3);
  for (int unsigned round = 0; round < 6; round++) begin
    ticks($urandom_range(1500, 300));

    // Reset under traffic, with an APB access phase held through it
    reset_request = 1'b1;
    apb_random    = 1'b0;
    apb_select    = 1'b1;
    apb_enable    = 1'b1;
    hold = $urandom_range(4, 1);
    for (int unsigned m = 0; m < NumModules; m++) begin
      if (quiet[m]) begin
        cores[m].clear();
        set_access(m, 1'b0);
      end
    end
    ticks(hold);
    #1;
    if (pready_o !== 1'b0) fail("pready_o high in reset");

    // First cycle after reset: the probe raises its demand. In even rounds an APB
    // setup phase starts there; in odd rounds the access phase held through reset
    // completes there.
    reset_request = 1'b0;
    set_access(probe, 1'b1);
    apb_select = 1'b1;
    apb_enable = round[0];
    tick();
    first = cycle;
    #1;
    if (round[0] == 1'b0) begin
      if (pready_o !== 1'b0) fail("pready_o high in a setup phase");
      apb_enable = 1'b1;
      tick();
      #1;
    end
    // The response itself is compared with the register model every cycle.
    if (pready_o !== 1'b1) begin
      fail($sformatf("APB access phase in cycle %0d after reset: pready %b pslverr %b prdata %h",
                     cycle - first + 1, pready_o, pslverr_o, prdata_o));
    end
    apb_select = 1'b0;
    apb_enable = 1'b0;
    apb_random = 1'b1;

    // Demand in cycles first and first + 1, request in first + 2, clock in first + 4
    while (cycle < first + 4) begin
      if (clk_en_o[probe]) fail($sformatf("probe clock rose in cycle %0d, expected %0d", cycle,
                                          first + 4));
      tick();
    end
    if (clk_en_o[probe] !== 1'b1) begin
      fail($sformatf("probe clock low in cycle %0d, expected to rise there (access from the first cycle after reset)",
                     cycle));
    end
    wait_available(probe, 100);
    ticks(2);
    free_access(probe);
    for (int unsigned m = 0; m < NumModules; m++) begin
      if (quiet[m]) free_access(m);
    end
    apply_setup();
    random_traffic(10);
    $display("  reset round %0d: held %0d cycles, first cycle after release %0d", round, hold,
             first);
  end
  ticks(1000);
  drain(20000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// shared_one_side
// ----------------------------------------------------------------------------

// Module 45 lies in domains 0, 1, 4 and 5. Domain 5 is kept busy by its other
// modules while domains 0 and 1 stay quiet.
task automatic test_shared_one_side();
  /*verilator no_inline_task*/
  int unsigned shared_module;
  int unsigned busy_modules [6];
  longint      registered;
  longint      granted;
  int unsigned other_grants;
  int unsigned waited;
  int unsigned rounds_waited;
  logic [MaxModules-1:0] last_clk;
  cycle_limit = 40000;
  shared_module = ModIrf0;
  busy_modules = '{1, 9, 4, 5, 47, 49};

  reset_for(3);
  ticks(40);
  rounds_waited = 0;
  for (int unsigned round = 0; round < 6; round++) begin
    foreach (busy_modules[i]) cores[busy_modules[i]].set_random(round % 3, 2, 0);
    foreach (busy_modules[i]) cores[busy_modules[i]].gap_left = 0;
    ticks(1 + round);
    cores[shared_module].add_job(4);

    registered   = -1;
    other_grants = 0;
    last_clk     = '0;
    last_clk[NumModules-1:0] = clk_en_o;
    while (clk_en_o[shared_module] !== 1'b1) begin
      tick();
      if (registered < 0 && monitor.open_record[shared_module] >= 0) registered = cycle;
      if (registered >= 0) begin
        foreach (busy_modules[i]) begin
          if (clk_en_o[busy_modules[i]] != last_clk[busy_modules[i]]) other_grants++;
        end
      end
      last_clk[NumModules-1:0] = clk_en_o;
    end
    granted = cycle - 1;
    waited  = granted - registered;
    $display("  round %0d: module %0d registered %0d, granted %0d (waited %0d), domain 5 changed %0d clocks meanwhile",
             round, shared_module, registered, granted, waited, other_grants);
    if (waited > 1) rounds_waited++;
    if (waited > 1 && other_grants == 0) begin
      fail($sformatf("round %0d: domain 5 admitted nothing while module %0d waited", round,
                     shared_module));
    end

    foreach (busy_modules[i]) cores[busy_modules[i]].random_on = 1'b0;
    wait_off(shared_module, 400);
    ticks(60);
  end
  figure("rounds_refused", rounds_waited, "of 6");
  if (rounds_waited == 0) fail("module 45 was never refused in domain 5: the case was not exercised");
  drain(4000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// on_off_cancel
// ----------------------------------------------------------------------------

// Modules 36 and 37 are certain in domain 0 of the test configuration, weight 10
// against budgets of 10. Offset is the cycle of the ON request minus the cycle of
// the OFF request.
task automatic on_off_case(input int offset, input int unsigned on_module,
                           input int unsigned off_module);
  /*verilator no_inline_task*/
  longint last_high;
  longint expiry;
  longint on_access;
  longint expected_fall;
  longint expected_rise;
  longint fall_cycle;
  longint rise_cycle;

  hold_until_available(off_module, 10, last_high);
  expiry = last_high + 16;
  // The OFF request is registered in expiry + 2, the ON request in its demand + 1.
  on_access = expiry + offset;
  if (on_access <= cycle) fail("on_off_cancel: schedule in the past");
  while (cycle + 1 < on_access) tick();
  set_access(on_module, 1'b1);

  fall_cycle = -1;
  rise_cycle = -1;
  while (fall_cycle < 0 || rise_cycle < 0) begin
    tick();
    if (fall_cycle < 0 && !clk_en_o[off_module]) fall_cycle = cycle;
    if (rise_cycle < 0 && clk_en_o[on_module]) rise_cycle = cycle;
    if (available_o[on_module]) set_access(on_module, 1'b0);
    if (cycle > expiry + 60) fail("on_off_cancel: no grant within 60 cycles");
  end

  // Both are admitted at once whenever every window holds: an OFF removes what an
  // ON adds, and no other step is in the window.
  expected_fall = expiry + 4;
  expected_rise = expiry + 4 + offset;
  $display("  offset %0d: OFF of %0d clock fell %0d (expected %0d), ON of %0d clock rose %0d (expected %0d)",
           offset, off_module, fall_cycle, expected_fall, on_module, rise_cycle, expected_rise);
  if (fall_cycle != expected_fall || rise_cycle != expected_rise) begin
    fail($sformatf("on_off_cancel offset %0d: fall %0d rise %0d, expected %0d and %0d", offset,
                   fall_cycle, rise_cycle, expected_fall, expected_rise));
  end
  wait_available(on_module, 50);
  free_access(on_module);
  free_access(off_module);
  ticks(2);
  wait_off(on_module, 200);
  ticks(20);
endtask

task automatic test_on_off_cancel();
  /*verilator no_inline_task*/
  if (setup != SetupTest) fail("on_off_cancel needs the test configuration");
  cycle_limit = 20000;
  reset_for(3);
  ticks(30);
  on_off_case(0, ModItlb, ModL1i0);
  on_off_case(-3, ModItlb, ModL1i0);
  on_off_case(3, ModItlb, ModL1i0);
  on_off_case(0, ModL1i0, ModItlb);
  on_off_case(1, ModL1i0, ModItlb);
  drain(2000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// l1_off_then_two_on
// ----------------------------------------------------------------------------

// Modules 22, 36 and 37 are certain in domain 0 with weight 10 and budgets of 10.
// 22 parks; 36 and 37 ask to wake right after, so no window may hold both ONs.
task automatic l1_case(input int first_offset, input int second_offset);
  /*verilator no_inline_task*/
  longint last_high;
  longint expiry;
  longint first_rise;
  longint second_rise;
  longint fall_cycle;
  int unsigned first_module;
  int unsigned second_module;
  first_module  = ModItlb;
  second_module = ModL1i0;

  hold_until_available(ModBr0, 10, last_high);
  expiry = last_high + 16;
  // ON requests registered in expiry + 2 + offset, the OFF in expiry + 2
  while (cycle < expiry + first_offset || cycle < expiry + second_offset) begin
    if (cycle + 1 == expiry + first_offset) set_access(first_module, 1'b1);
    if (cycle + 1 == expiry + second_offset) set_access(second_module, 1'b1);
    tick();
  end
  fall_cycle  = -1;
  first_rise  = -1;
  second_rise = -1;
  while (fall_cycle < 0 || first_rise < 0 || second_rise < 0) begin
    tick();
    if (fall_cycle < 0 && !clk_en_o[ModBr0]) fall_cycle = cycle;
    if (first_rise < 0 && clk_en_o[first_module]) first_rise = cycle;
    if (second_rise < 0 && clk_en_o[second_module]) second_rise = cycle;
    if (available_o[first_module]) set_access(first_module, 1'b0);
    if (available_o[second_module]) set_access(second_module, 1'b0);
    if (cycle > expiry + 100) fail("l1: no grant within 100 cycles");
  end
  $display("  ON offsets %0d and %0d: OFF of 22 at %0d, ON of 36 at %0d, ON of 37 at %0d (cycles of clk_en_o)",
           first_offset, second_offset, fall_cycle, first_rise, second_rise);
  // Two ONs may share a window only if every such window also holds the OFF.
  if (first_rise - second_rise < longint'(WindowLength) &&
      second_rise - first_rise < longint'(WindowLength) &&
      !(fall_cycle >= first_rise && fall_cycle <= second_rise) &&
      !(fall_cycle >= second_rise && fall_cycle <= first_rise)) begin
    fail($sformatf("l1: a window holds both ONs (%0d and %0d) without the OFF (%0d)",
                   first_rise, second_rise, fall_cycle));
  end
  free_access(first_module);
  free_access(second_module);
  free_access(ModBr0);
  wait_off(first_module, 300);
  wait_off(second_module, 300);
  ticks(20);
endtask

task automatic test_l1_off_then_two_on();
  /*verilator no_inline_task*/
  if (setup != SetupTest) fail("l1_off_then_two_on needs the test configuration");
  cycle_limit = 20000;
  reset_for(3);
  ticks(30);
  l1_case(1, 2);
  l1_case(0, 1);
  l1_case(1, 1);
  l1_case(2, 3);
  l1_case(0, 0);
  drain(2000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// wake_all_64
// ----------------------------------------------------------------------------

task automatic test_wake_all();
  /*verilator no_inline_task*/
  longint start;
  longint rise  [MaxModules];
  longint last_rise;
  int     last_module;
  int unsigned woken;
  cycle_limit = 20000;
  reset_for(3);
  ticks(200);

  for (int unsigned m = 0; m < NumModules; m++) begin
    cores[m].add_job(4);
    rise[m] = -1;
  end
  tick();
  start = cycle;  // access rises here, demand in start + 1
  woken = 0;
  while (woken < NumModules) begin
    tick();
    for (int unsigned m = 0; m < NumModules; m++) begin
      if (rise[m] < 0 && clk_en_o[m]) begin
        rise[m] = cycle;
        woken++;
      end
    end
    if (cycle - start > 2000) fail($sformatf("only %0d of %0d modules woke", woken,
                                             NumModules));
  end
  last_rise   = -1;
  last_module = -1;
  for (int unsigned m = 0; m < NumModules; m++) begin
    if (rise[m] > last_rise) begin
      last_rise   = rise[m];
      last_module = m;
    end
  end
  $display("  every module woke; last clock enable was module %0d in cycle %0d", last_module,
           last_rise);
  figure("last_wake_latency", last_rise - (start + 1), "cycles from demand to clk_en_o");
  figure("last_wake_module", last_module, "");
  drain(4000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// o3_parking_race
// ----------------------------------------------------------------------------

// Demand first holds in expiry + offset, with expiry the cycle idle first holds.
task automatic o3_case(input int unsigned m, input int offset);
  /*verilator no_inline_task*/
  longint last_high;
  longint expiry;
  longint demand_cycle;
  longint raise_cycle;
  longint fall_cycle;
  longint rise_cycle;
  longint expected_fall;
  longint expected_rise;
  bit     parked;
  bit     back_on;
  int unsigned deglitch;
  deglitch = int'(setup_cfg.module_cfg[m].deglitch);

  hold_until_available(m, 10, last_high);
  expiry       = last_high + 16;
  demand_cycle = expiry + offset;
  raise_cycle  = demand_cycle - deglitch;

  fall_cycle   = -1;
  rise_cycle   = -1;
  parked       = 1'b0;
  back_on      = 1'b0;
  while (cycle < expiry + offset + 12) begin
    if (cycle + 1 == raise_cycle) set_access(m, 1'b1);
    tick();
    if (cycle == expiry && available_o[m] !== 1'b1) fail("o3: module parked before expiry");
    if (cycle == expiry + 1 && !available_o[m]) parked = 1'b1;
    if (cycle == expiry + 2 && available_o[m]) back_on = 1'b1;
    if (fall_cycle < 0 && !clk_en_o[m]) fall_cycle = cycle;
    if (fall_cycle >= 0 && rise_cycle < 0 && clk_en_o[m]) rise_cycle = cycle;
    if (available_o[m] && cycle > expiry + 1) set_access(m, 1'b0);
  end

  // Idle domain: the OFF is registered in expiry + 2, accepted there and granted in
  // expiry + 3. A demand in expiry + 1 finds no OFF registered and returns the
  // module to ON; a later one is latched and asks for ON once the module is OFF.
  if (offset <= 1) begin
    expected_fall = -1;
    expected_rise = -1;
  end else begin
    expected_fall = expiry + 4;
    expected_rise = (offset <= 3) ? expiry + 6 : expiry + offset + 3;
  end
  $display("  module %0d demand at expiry %s%0d: parked %b, clock fell %0d (expected %0d), rose %0d (expected %0d)",
           m, (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset, parked, fall_cycle, expected_fall, rise_cycle, expected_rise);
  if (offset > 0 && !parked) fail("o3: module did not park at idle expiry");
  if (offset <= 0 && parked) fail("o3: a demand at or before idle expiry did not keep the module on");
  if (offset == 1 && !back_on) fail("o3: a demand in the first cycle of PARKING did not return the module to ON");
  if ((fall_cycle != expected_fall || rise_cycle != expected_rise)) begin
    fail($sformatf("o3 offset %0d: clock fell %0d rose %0d, expected %0d and %0d", offset,
                   fall_cycle, rise_cycle, expected_fall, expected_rise));
  end
  free_access(m);
  wait_off(m, 300);
  ticks(10);
endtask

task automatic test_o3_parking_race();
  /*verilator no_inline_task*/
  int unsigned modules [2];
  cycle_limit = 30000;
  if (setup != SetupTest) fail("o3_parking_race needs the test configuration");
  modules = '{ModFpu0, ModAlu0};
  reset_for(3);
  ticks(30);
  foreach (modules[i]) begin
    for (int offset = -1; offset <= 6; offset++) o3_case(modules[i], offset);
  end
  drain(2000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// o4_back_to_back
// ----------------------------------------------------------------------------

// Domain 4 under DefaultConfig: up 16, window 32.
task automatic test_o4_back_to_back();
  /*verilator no_inline_task*/
  int unsigned wave [5];
  longint      start;
  longint      rise [5];
  longint      fall [5];
  longint      last_high;
  longint      expiry;
  cycle_limit = 30000;
  wave = '{0, 8, 4, 7, 12};
  reset_for(3);
  ticks(30);

  // ON requests in five consecutive cycles: 6 + 8 + 6 + 6 + 5 fits one window.
  tick();
  start = cycle;
  for (int unsigned i = 0; i < 5; i++) begin
    set_access(wave[i], 1'b1);
    rise[i] = -1;
    fall[i] = -1;
    tick();
  end
  while (cycle < start + 30) begin
    for (int unsigned i = 0; i < 5; i++) begin
      if (rise[i] < 0 && clk_en_o[wave[i]]) rise[i] = cycle;
    end
    tick();
  end
  for (int unsigned i = 0; i < 5; i++) begin
    $display("  module %0d: access from %0d, clock rose %0d (expected %0d)", wave[i],
             start + 1 + i, rise[i], start + i + 5);
    if (rise[i] != start + i + 5) fail($sformatf("o4: module %0d rose in %0d, expected %0d",
                                                  wave[i], rise[i], start + i + 5));
  end

  // OFF requests in five consecutive cycles: -31 fits one window.
  for (int unsigned i = 0; i < 5; i++) begin
    set_access(wave[i], 1'b0);
    if (i == 0) start = cycle;
    tick();
  end
  while (cycle < start + 40) begin
    for (int unsigned i = 0; i < 5; i++) begin
      if (fall[i] < 0 && !clk_en_o[wave[i]]) fall[i] = cycle;
    end
    tick();
  end
  for (int unsigned i = 0; i < 5; i++) begin
    $display("  module %0d: last access %0d, clock fell %0d (expected %0d)", wave[i],
             start + i, fall[i], start + i + 20);
    if (fall[i] != start + i + 20) fail($sformatf("o4: module %0d fell in %0d, expected %0d",
                                                   wave[i], fall[i], start + i + 20));
  end
  for (int unsigned i = 0; i < 5; i++) free_access(wave[i]);
  ticks(20);

  // A certain OFF, then ON requests right behind it that fit only once its
  // credit is spent: 8 falls, 0 and 37 rise a cycle later, 41 after them.
  hold_until_available(8, 10, last_high);
  expiry = last_high + 16;
  while (cycle < expiry) tick();
  set_access(0, 1'b1);
  set_access(37, 1'b1);
  set_access(41, 1'b1);
  for (int unsigned i = 0; i < 4; i++) begin
    rise[i] = -1;
  end
  fall[0] = -1;
  while (cycle < expiry + 30) begin
    tick();
    if (fall[0] < 0 && !clk_en_o[8]) fall[0] = cycle;
    if (rise[0] < 0 && clk_en_o[0]) rise[0] = cycle;
    if (rise[1] < 0 && clk_en_o[37]) rise[1] = cycle;
    if (rise[2] < 0 && clk_en_o[41]) rise[2] = cycle;
  end
  $display("  certain OFF of 8 fell %0d (expected %0d); 0 rose %0d, 37 rose %0d (expected %0d); 41 rose %0d (expected %0d)",
           fall[0], expiry + 4, rise[0], rise[1], expiry + 5, rise[2], expiry + 6);
  if (fall[0] != expiry + 4 || rise[0] != expiry + 5 || rise[1] != expiry + 5 ||
      rise[2] != expiry + 6) begin
    fail("o4: OFF followed by ONs in domain 4 admitted at other cycles than the admission rules give");
  end
  free_access(0);
  free_access(37);
  free_access(41);
  ticks(40);

  // Continuous back-to-back traffic in domain 4
  free_access(8);
  foreach (wave[i]) cores[wave[i]].set_random(40, 1, 0);
  cores[36].set_random(40, 1, 0);
  cores[41].set_random(30, 2, 0);
  cores[48].set_random(20, 1, 0);
  ticks(2000);
  drain(3000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// sub_clk_follow
// ----------------------------------------------------------------------------

task automatic test_sub_clk_follow();
  /*verilator no_inline_task*/
  bit          seen_high [MaxProgressive];
  bit          seen_low  [MaxProgressive];
  int unsigned module_id;
  cycle_limit = 20000;
  reset_for(3);
  for (int unsigned p = 0; p < NumProgressive; p++) begin
    seen_high[p] = 1'b0;
    seen_low[p]  = 1'b0;
  end
  random_traffic(0);
  for (int unsigned p = 0; p < NumProgressive; p++) begin
    cores[int'(ProgressiveMap[p].module_id)].set_random(30, 6, 0);
  end
  for (int unsigned i = 0; i < 4000; i++) begin
    tick();
    for (int unsigned p = 0; p < NumProgressive; p++) begin
      module_id = int'(ProgressiveMap[p].module_id);
      if (clk_en_o[module_id] && sub_clk_en_o[p][0]) seen_high[p] = 1'b1;
      if (!clk_en_o[module_id] && !sub_clk_en_o[p][0]) seen_low[p] = 1'b1;
    end
  end
  for (int unsigned p = 0; p < NumProgressive; p++) begin
    $display("  row %0d (module %0d, %0d sub-entries): seen on %b, seen off %b", p,
             ProgressiveMap[p].module_id, ProgressiveMap[p].sub_count, seen_high[p],
             seen_low[p]);
    if (!seen_high[p] || !seen_low[p]) fail($sformatf("row %0d never toggled", p));
  end
  drain(4000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// demand_level
// ----------------------------------------------------------------------------

task automatic pulse(input int unsigned m);
  /*verilator no_inline_task*/
  set_access(m, 1'b1);
  tick();
  set_access(m, 1'b0);
  tick();
endtask

// Check that a module with no demand stays available (flagged) or gates off.
task automatic expect_stays_on(input int unsigned m, input bit stays, input string what);
  /*verilator no_inline_task*/
  longint start;
  bit     went_off;
  start = cycle;
  went_off = 1'b0;
  while (cycle < start + 300) begin
    tick();
    if (!clk_en_o[m]) went_off = 1'b1;
  end
  $display("  %s: module %0d %s", what, m, went_off ? "gated off" : "stayed on");
  if (stays && went_off) fail($sformatf("%s: module %0d gated off", what, m));
  if (!stays && !went_off) fail($sformatf("%s: module %0d never gated off", what, m));
endtask

task automatic test_demand_level();
  /*verilator no_inline_task*/
  longint start;
  longint last_high;
  longint rise_cycle;
  int unsigned level_module;
  int unsigned pulse_module;
  int unsigned glitch_module;
  int unsigned chatter_module;
  int unsigned calm_module;
  int unsigned stuck_module;
  int unsigned held_module;
  if (setup != SetupTest) fail("demand_level needs the test configuration");
  cycle_limit = 40000;
  level_module   = 1;           // deglitch 1, domain 5
  pulse_module   = ModFpu0 + 1; // deglitch 0, domain 9
  glitch_module  = 2;           // deglitch 1, domain 6
  chatter_module = 3;           // deglitch 1, domain 7
  calm_module    = 11;          // deglitch 1, domain 7
  stuck_module   = 9;           // deglitch 1, domain 5
  held_module    = 10;          // deglitch 1, domain 6
  reset_for(3);
  ticks(30);

  // A level held from OFF until available: demand a cycle after it rises
  set_access(level_module, 1'b1);
  tick();
  start = cycle;
  while (!clk_en_o[level_module]) begin
    tick();
    if (cycle > start + 50) fail("level demand never woke the module");
  end
  rise_cycle = cycle;
  wait_available(level_module, 50);
  $display("  level on module %0d from %0d: clock %0d (expected %0d), available %0d", level_module,
           start, rise_cycle, start + 4, cycle);
  if (rise_cycle != start + 4) fail("level demand: clock did not rise four cycles after access");
  ticks(3);
  set_access(level_module, 1'b0);
  wait_off(level_module, 100);

  // One-cycle pulses: deglitch 0 wakes, deglitch 1 does not
  pulse(pulse_module);
  start = cycle - 1;
  while (!clk_en_o[pulse_module]) begin
    tick();
    if (cycle > start + 50) fail("a one-cycle pulse with deglitch 0 did not wake the module");
  end
  $display("  pulse on module %0d (deglitch 0) in %0d: clock %0d (expected %0d)", pulse_module,
           start, cycle, start + 3);
  if (cycle != start + 3) fail("pulse with deglitch 0: clock did not rise three cycles later");
  pulse(glitch_module);
  for (int unsigned i = 0; i < 100; i++) begin
    tick();
    if (clk_en_o[glitch_module]) fail("a one-cycle pulse with deglitch 1 woke the module");
  end
  $display("  pulse on module %0d (deglitch 1): no wake in 100 cycles", glitch_module);
  wait_off(pulse_module, 200);

  // Chatter: four withdrawn demands flag the module, three do not
  for (int unsigned i = 0; i < 4; i++) begin
    pulse(chatter_module);
    ticks(2);
  end
  for (int unsigned i = 0; i < 3; i++) begin
    pulse(calm_module);
    ticks(2);
  end
  if (clk_en_o[chatter_module] || clk_en_o[calm_module]) fail("chatter pulses woke a module");
  hold_until_available(chatter_module, 3, last_high);
  expect_stays_on(chatter_module, 1'b1, "chatter limit reached");
  hold_until_available(calm_module, 3, last_high);
  expect_stays_on(calm_module, 1'b0, "one withdrawal below the chatter limit");

  // Stuck, at a limit of two ticks: the flag comes between 4097 and 8192
  // cycles after the rise, so 8208 cycles high flag the module and 4000 do
  // not, whatever the tick phase.
  apb_write_word(RegMonitor, {8'd0, 8'd2, 12'd0, 4'(setup_cfg.global_cfg.chatter_limit)});
  set_access(stuck_module, 1'b1);
  set_access(held_module, 1'b1);
  tick();
  start = cycle;
  while (cycle < start + 2 * (1 << StuckTickWidth) + 16) begin
    if (cycle == start + 4000) set_access(held_module, 1'b0);
    tick();
  end
  set_access(stuck_module, 1'b0);
  expect_stays_on(stuck_module, 1'b1, "stuck limit reached");
  if (clk_en_o[held_module]) fail("a demand held 4000 cycles, below the stuck limit, kept the module on");
  $display("  held 4000 cycles: module %0d gated off", held_module);

  for (int unsigned m = 0; m < NumModules; m++) free_access(m);
  drain(4000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// b2_shared_latency
// ----------------------------------------------------------------------------

task automatic test_b2_shared_latency();
  /*verilator no_inline_task*/
  longint start;
  longint registered;
  longint rise [MaxModules];
  longint grant_cycle;
  longint last_grant;
  longint worst_latency;
  int     last_module;
  int unsigned woken;
  if (setup != SetupB2) fail("b2_shared_latency needs the B2 bench");
  cycle_limit = 10000;
  reset_for(3);
  ticks(40);

  for (int unsigned m = 0; m < NumModules; m++) begin
    cores[m].add_job(2);
    rise[m] = -1;
  end
  tick();
  start      = cycle;
  registered = start + 2;  // demand in start + 1, request registered a cycle later
  woken = 0;
  while (woken < NumModules) begin
    tick();
    for (int unsigned m = 0; m < NumModules; m++) begin
      if (rise[m] < 0 && clk_en_o[m]) begin
        rise[m] = cycle;
        woken++;
      end
    end
    if (cycle - start > 1000) fail($sformatf("only %0d of %0d modules granted", woken,
                                             NumModules));
  end

  last_grant    = -1;
  last_module   = -1;
  worst_latency = -1;
  for (int unsigned m = 0; m < NumModules; m++) begin
    grant_cycle = rise[m] - 1;
    $display("  module %0d: request %0d, grant %0d, %0d cycles", m, registered, grant_cycle,
             grant_cycle - registered);
    if (grant_cycle > last_grant) begin
      last_grant  = grant_cycle;
      last_module = m;
    end
  end
  worst_latency = last_grant - registered;
  figure("b2_last_grant_latency", worst_latency, "cycles from request to grant");
  figure("b2_last_module", last_module, "");
  if (worst_latency <= TargetLatency) begin
    $display("  last grant %0d cycles after the request: the 48-cycle target is met", worst_latency);
  end else begin
    $display("  last grant %0d cycles after the request: the 48-cycle target is MISSED",
             worst_latency);
  end
  drain(2000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// o1_held_hint
// ----------------------------------------------------------------------------

// Module 58 is alone in domain 3 while the test runs. A hint held in two cycles on
// the OFF module is granted once through the bypass; a hint on a module that is
// already on asks for nothing. Without the preemptive path hints do nothing.
task automatic test_o1_held_hint();
  /*verilator no_inline_task*/
  int unsigned m;
  longint      start;
  longint      rise_cycle;
  longint      fall_cycle;
  int unsigned rises;
  bit          last_clk;
  cycle_limit = 5000;
  m = ModCrypto;
  reset_for(3);
  ticks(30);

  hint_value[m] = 1'b1;
  tick();
  start = cycle;
  tick();
  hint_value[m] = 1'b0;
  rise_cycle = -1;
  fall_cycle = -1;
  rises      = 0;
  last_clk   = 1'b0;
  while (cycle < start + 40) begin
    tick();
    if (clk_en_o[m] && !last_clk) begin
      rises++;
      if (rise_cycle < 0) rise_cycle = cycle;
    end
    if (!clk_en_o[m] && last_clk && fall_cycle < 0) fall_cycle = cycle;
    last_clk = clk_en_o[m];
  end
  if (PREEMPT_EN) begin
    // Bypass in start, grant in start + 1. The hint of start + 1 reloads the decay
    // counter, so idle holds in start + 17 and the clock stops in start + 21.
    $display("  hint in %0d and %0d: clock rose %0d (expected %0d) %0d time(s), fell %0d (expected %0d)",
             start, start + 1, rise_cycle, start + 2, rises, fall_cycle, start + 21);
    if (rise_cycle != start + 2 || rises != 1 || fall_cycle != start + 21) begin
      fail("o1: a held hint was not granted exactly once through the bypass");
    end
  end else begin
    $display("  hint in %0d and %0d without the preemptive path: %0d rises", start, start + 1,
             rises);
    if (rises != 0) fail("o1: a hint woke a module without the preemptive path");
  end

  // A hint on a module that is on
  hold_until_available(m, 2, start);
  set_access(m, 1'b1);
  hint_value[m] = 1'b1;
  ticks(3);
  hint_value[m] = 1'b0;
  set_access(m, 1'b0);
  for (int unsigned i = 0; i < 6; i++) begin
    tick();
    if (!available_o[m]) fail("o1: a hint on an available module changed its state");
  end
  drain(400);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// hint_stuck
// ----------------------------------------------------------------------------

// A hint held for 300 cycles on module 58 wakes it and keeps it on until the
// 257th cycle; the hint is masked from then on, so the module parks although the
// line stays high, and a later hint is still masked. Access still wakes it.
task automatic test_hint_stuck();
  /*verilator no_inline_task*/
  int unsigned m;
  longint      start;
  longint      fall_cycle;
  bit          woke;
  bit          was_on;
  cycle_limit = 5000;
  m = ModCrypto;
  reset_for(3);
  ticks(30);

  hint_value[m] = 1'b1;
  tick();
  start      = cycle;
  fall_cycle = -1;
  was_on     = 1'b0;
  while (cycle < start + 299) begin
    tick();
    if (clk_en_o[m]) was_on = 1'b1;
    if (fall_cycle < 0 && was_on && !clk_en_o[m]) fall_cycle = cycle;
    if (PREEMPT_EN && cycle == start + 272 && available_o[m] !== 1'b1) begin
      fail("hint_stuck: module parked while its hint still acted");
    end
  end
  hint_value[m] = 1'b0;
  if (PREEMPT_EN) begin
    // Last acting hint in start + 256, idle in start + 272, OFF registered in
    // start + 274, clock off in start + 276.
    $display("  hint high from %0d for 300 cycles: clock fell %0d (expected %0d)", start,
             fall_cycle, start + 276);
    if (fall_cycle != start + 276) fail("hint_stuck: the stuck hint was not masked after 257 cycles");
  end else if (was_on) begin
    fail("hint_stuck: a hint woke a module without the preemptive path");
  end

  ticks(20);
  hint_value[m] = 1'b1;
  ticks(2);
  hint_value[m] = 1'b0;
  woke = 1'b0;
  for (int unsigned i = 0; i < 30; i++) begin
    tick();
    if (clk_en_o[m]) woke = 1'b1;
  end
  if (woke) fail("hint_stuck: the later hint woke the module");
  $display("  later hint: no wake");

  cores[m].add_job(2);
  wait_available(m, 50);
  $display("  access still wakes module %0d", m);
  drain(400);
  report_figures();
endtask


// ----------------------------------------------------------------------------
// v1_alternate_acceptance
// ----------------------------------------------------------------------------

// Module 28 is shared by domains 12 and 13, whose windows have room for its weight
// once but not twice. Three certain neighbours in each domain wake seven cycles
// apart, so both windows stay busy until 28 is urgent. Offset A and offset B delay
// the neighbours of each domain, which sets how many cycles apart the two windows
// clear. The grant must come within the bound of the grant-latency rule.
task automatic v1_round(input int unsigned offset_a, input int unsigned offset_b,
                        output longint waited, output longint margin);
  /*verilator no_inline_task*/
  int unsigned target;
  longint      start;
  longint      raise_a [V1Neighbours];
  longint      raise_b [V1Neighbours];
  longint      registered;
  longint      granted;
  longint      bound;
  longint      threshold;
  int unsigned ahead;
  int unsigned rises_a;
  int unsigned rises_b;
  bit          counted;
  request_record_t record;

  target    = V1Module;
  threshold = longint'(setup_cfg.global_cfg.aging_threshold);

  // Module 28 raises its demand in start and is registered in start + 2. A
  // neighbour raised in r is granted in r + 3 when it fits.
  start = cycle + 8;
  for (int unsigned i = 0; i < V1Neighbours; i++) begin
    raise_a[i] = start - 2 + longint'(offset_a) + 7 * longint'(i);
    raise_b[i] = start - 2 + longint'(offset_b) + 7 * longint'(i);
  end

  registered = -1;
  granted    = -1;
  bound      = -1;
  counted    = 1'b0;
  ahead      = 0;
  rises_a    = 0;
  rises_b    = 0;
  while (granted < 0) begin
    for (int unsigned i = 0; i < V1Neighbours; i++) begin
      if (cycle + 1 == raise_a[i]) set_access(V1NeighboursA[i], 1'b1);
      if (cycle + 1 == raise_b[i]) set_access(V1NeighboursB[i], 1'b1);
    end
    if (cycle + 1 == start) set_access(target, 1'b1);
    tick();

    for (int unsigned i = 0; i < V1Neighbours; i++) begin
      if (clk_en_o[V1NeighboursA[i]] && !history_clk_en[1][V1NeighboursA[i]]) rises_a++;
      if (clk_en_o[V1NeighboursB[i]] && !history_clk_en[1][V1NeighboursB[i]]) rises_b++;
    end
    if (registered < 0 && monitor.open_record[target] >= 0) registered = cycle;

    // Requests ahead of 28 in the aging order, still pending when its age reaches T
    if (registered >= 0 && !counted && cycle == registered + threshold) begin
      counted = 1'b1;
      foreach (monitor.records[i]) begin
        record = monitor.records[i];
        if (record.done || record.module_id == target) continue;
        if (record.registered < registered ||
            (record.registered == registered && record.module_id < target)) begin
          ahead++;
        end
      end
      bound = registered + threshold + 9 + 9 * longint'(ahead);
    end
    if (registered >= 0) begin
      fail_context = $sformatf("v1 offsets %0d/%0d: module %0d registered in %0d, waiting %0d cycles, bound %0d",
                               offset_a, offset_b, target, registered, cycle - registered,
                               bound);
    end

    if (clk_en_o[target]) granted = cycle - 1;
    if (bound >= 0 && granted < 0 && cycle - 1 >= bound) begin
      fail($sformatf("v1 offsets %0d/%0d: module %0d registered in %0d not granted by cycle %0d, bound %0d (Q = %0d)",
                     offset_a, offset_b, target, registered, cycle - 1, bound, ahead));
    end
    if (cycle > start + 400) fail("v1: the request of module 28 was never registered");
  end
  fail_context = "";

  if (!counted) begin
    fail($sformatf("v1 offsets %0d/%0d: module %0d granted in %0d, before it could become urgent; the case was not exercised",
                   offset_a, offset_b, target, granted));
  end
  waited = granted - registered;
  margin = bound - granted;
  $display("  offsets %0d/%0d: module %0d registered %0d, granted %0d, waited %0d cycles, bound %0d (T %0d, Q %0d), neighbours woken %0d and %0d",
           offset_a, offset_b, target, registered, granted, waited, bound, threshold, ahead,
           rises_a, rises_b);
  if (waited <= threshold) begin
    fail($sformatf("v1 offsets %0d/%0d: module %0d waited only %0d cycles, so it never became urgent",
                   offset_a, offset_b, target, waited));
  end
  if (rises_a < 2 || rises_b < 2) begin
    fail($sformatf("v1 offsets %0d/%0d: only %0d and %0d neighbours woke while module %0d waited",
                   offset_a, offset_b, rises_a, rises_b, target));
  end

  wait_available(target, 100);
  set_access(target, 1'b0);
  for (int unsigned i = 0; i < V1Neighbours; i++) begin
    set_access(V1NeighboursA[i], 1'b0);
    set_access(V1NeighboursB[i], 1'b0);
  end
  drain(2000);
  ticks(20);
endtask

task automatic test_v1_alternate_acceptance();
  /*verilator no_inline_task*/
  int unsigned offsets_a [$];
  int unsigned offsets_b [$];
  longint      waited;
  longint      margin;
  longint      worst_wait;
  longint      worst_margin;
  if (setup != SetupTest) fail("v1_alternate_acceptance needs the test configuration");
  if (V1Budget < V1Weight || V1Budget >= 2 * V1Weight) begin
    fail("v1: the window budget must hold the shared weight once but not twice");
  end
  cycle_limit = 20000;
  // Queues, so that Verilator does not unroll the rounds
  offsets_a = '{0, 0, 1, 3, 0, 0, 2, 0, 0};
  offsets_b = '{1, 3, 0, 0, 0, 2, 0, 4, 5};
  reset_for(3);
  ticks(30);
  worst_wait   = -1;
  worst_margin = -1;
  foreach (offsets_a[i]) begin
    v1_round(offsets_a[i], offsets_b[i], waited, margin);
    if (waited > worst_wait) worst_wait = waited;
    if (worst_margin < 0 || margin < worst_margin) worst_margin = margin;
  end
  figure("v1_worst_wait", worst_wait, "cycles from request to grant");
  figure("v1_bound_margin_min", worst_margin, "cycles below the grant bound");
  drain(2000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// idle_thresholds
// ----------------------------------------------------------------------------

// Case i of the idle table: demand held until the module is available and then
// for extra cycles. A one-cycle pulse after pulse_after cycles reloads the decay
// counter (0 for none). With access last high in a and the module available
// from v, idle first holds in max(a + T, v + R) and available_o falls a cycle
// later.
task automatic idle_case(input int unsigned index, input int unsigned extra,
                         input int unsigned pulse_after);
  /*verilator no_inline_task*/
  int unsigned m;
  int unsigned threshold;
  int unsigned acting;
  int unsigned residency;
  longint      available_from;
  longint      last_high;
  longint      expected_idle;
  longint      park_cycle;
  longint      off_cycle;

  m         = int'(IdleCaseTable[index].module_id);
  threshold = int'(IdleCaseTable[index].threshold);
  residency = int'(IdleCaseTable[index].residency);
  acting    = (threshold < IdleMin) ? IdleMin : threshold;
  if (int'(setup_cfg.module_cfg[m].idle_threshold) != threshold) begin
    fail($sformatf("idle: module %0d does not carry the threshold of the table", m));
  end
  if (pulse_after != 0 && pulse_after >= acting) fail("idle: a pulse must come before expiry");

  set_access(m, 1'b1);
  tick();
  wait_available(m, 400);
  available_from = cycle;
  ticks(extra);
  last_high = cycle;
  set_access(m, 1'b0);
  if (pulse_after != 0) begin
    ticks(pulse_after - 1);
    set_access(m, 1'b1);
    tick();
    last_high = cycle;
    set_access(m, 1'b0);
  end

  expected_idle = last_high + longint'(acting);
  if (available_from + longint'(residency) > expected_idle) begin
    expected_idle = available_from + longint'(residency);
  end
  park_cycle = -1;
  while (park_cycle < 0) begin
    tick();
    if (!available_o[m]) park_cycle = cycle;
    if (cycle > expected_idle + 10) break;
  end
  off_cycle = -1;
  if (park_cycle >= 0) begin
    while (clk_en_o[m]) begin
      tick();
      if (cycle > park_cycle + 100) fail($sformatf("idle: module %0d never stopped its clock", m));
    end
    off_cycle = cycle;
  end
  $display("  module %0d, threshold field %0d (acts as %0d), residency %0d: available from %0d, access last high %0d, parked %0d (expected %0d), clock stopped %0d",
           m, threshold, acting, residency, available_from, last_high, park_cycle,
           expected_idle + 1, off_cycle);
  if (park_cycle != expected_idle + 1) begin
    fail($sformatf("idle: module %0d parked in cycle %0d, expected %0d", m, park_cycle,
                   expected_idle + 1));
  end
endtask

task automatic test_idle_thresholds();
  /*verilator no_inline_task*/
  if (setup != SetupTest) fail("idle_thresholds needs the test configuration");
  cycle_limit = 10000;
  reset_for(3);
  ticks(30);

  // Every case runs at once; each module is checked on its own schedule.
  fork
    idle_case(0, 10, 0);
    idle_case(1, 3, 0);
    idle_case(2, 0, 60);
    idle_case(3, 0, 0);
    idle_case(4, 5, 0);
    idle_case(5, 3, 0);
    idle_case(6, 2, 0);
    idle_case(7, 0, 0);
    idle_case(8, 10, 0);
    idle_case(9, 1, 3);
    idle_case(10, 70, 0);
  join

  // Some modules again, staggered, with other holds and pulses
  fork
    begin
      ticks(7);
      idle_case(0, 0, 2);
    end
    begin
      ticks(3);
      idle_case(1, 0, 22);
    end
    idle_case(4, 0, 0);
    idle_case(7, 45, 0);
    idle_case(8, 0, 0);
    idle_case(10, 0, 0);
  join
  drain(4000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// hint_wake_latency
// ----------------------------------------------------------------------------

// Enabled domains of a module, from the checker's table. The loops of the hint
// tests run to the checker's module count, because Verilator unrolls a loop with
// a constant bound at every call and the bench then takes hours to compile.
function automatic logic [MaxDomains-1:0] domains_of(input int unsigned m);
  /*verilator no_inline_task*/
  logic [MaxDomains-1:0] mask;
  mask = '0;
  for (int unsigned k = 0; k < monitor.member_count[m]; k++) begin
    mask[monitor.member_domain[m][k]] = 1'b1;
  end
  return mask;
endfunction

// The domains of the hinted modules hold no request and have seen no clock edge
// for ten cycles, so they are idle and their windows hold no step.
function automatic void expect_idle_domains(input logic [MaxDomains-1:0] domains,
                                            input string what);
  /*verilator no_inline_task*/
  int busy_module;
  int edge_age;
  busy_module = -1;
  edge_age    = 0;
  for (int unsigned x = 0; x < monitor.num_modules; x++) begin
    if ((domains_of(x) & domains) == '0) continue;
    if (monitor.open_record[x] >= 0 && busy_module < 0) busy_module = x;
    for (int unsigned i = 1; i < 10; i++) begin
      if (history_clk_en[i][x] != history_clk_en[0][x] && edge_age == 0) begin
        busy_module = x;
        edge_age    = i;
      end
    end
  end
  if (busy_module >= 0) begin
    fail($sformatf("%s: module %0d %s, so the domain is not idle", what, busy_module,
                   (edge_age != 0) ? $sformatf("changed its clock %0d cycles ago", edge_age)
                                   : "holds a request"));
  end
endfunction

// Hints the modules in one cycle t and returns the cycle of each clk_en_o rise,
// or -1 where none follows within 40 cycles.
task automatic hint_and_watch(input bit [MaxModules-1:0] hinted, input string what,
                              output longint hint_cycle, output longint rise [MaxModules]);
  /*verilator no_inline_task*/
  logic [MaxDomains-1:0] domains;
  int                    not_off;
  domains = '0;
  not_off = -1;
  for (int unsigned m = 0; m < monitor.num_modules; m++) begin
    rise[m] = -1;
    if (!hinted[m]) continue;
    domains |= domains_of(m);
    if (clk_en_o[m] && not_off < 0) not_off = m;
  end
  expect_idle_domains(domains, what);
  if (not_off >= 0) fail($sformatf("%s: module %0d is not OFF before its hint", what, not_off));
  hint_value = hinted[NumModules-1:0];
  tick();
  hint_cycle = cycle;
  hint_value = '0;
  expect_idle_domains(domains, what);
  while (cycle < hint_cycle + 40) begin
    tick();
    for (int unsigned m = 0; m < monitor.num_modules; m++) begin
      if (hinted[m] && rise[m] < 0 && clk_en_o[m]) rise[m] = cycle;
    end
  end
endtask

// Full build: every rise within 2 cycles of the hint. Without the preemptive path
// no hinted module may rise.
function automatic void score_hints(input bit [MaxModules-1:0] hinted, input longint hint_cycle,
                                    input longint rise [MaxModules], input string what,
                                    inout longint worst, inout int unsigned cases);
  /*verilator no_inline_task*/
  longint latency;
  int     late;
  int     silent;
  late   = -1;
  silent = -1;
  for (int unsigned m = 0; m < monitor.num_modules; m++) begin
    if (!hinted[m]) continue;
    cases++;
    if (PREEMPT_EN && rise[m] < 0 && silent < 0) silent = m;
    if (!PREEMPT_EN && rise[m] >= 0 && late < 0) late = m;
    if (PREEMPT_EN && rise[m] >= 0) begin
      latency = rise[m] - hint_cycle;
      if (latency > worst) worst = latency;
      if (latency > 2 && late < 0) late = m;
    end
  end
  if (!PREEMPT_EN && late >= 0) begin
    fail($sformatf("%s: hint on module %0d in cycle %0d raised its clock in %0d without the preemptive path",
                   what, late, hint_cycle, rise[late]));
  end
  if (silent >= 0) begin
    fail($sformatf("%s: hint on module %0d in cycle %0d raised no clock within 40 cycles", what,
                   silent, hint_cycle));
  end
  if (late >= 0) begin
    fail($sformatf("%s: hint on module %0d in cycle %0d, clk_en_o rose in %0d: %0d cycles, target 2",
                   what, late, hint_cycle, rise[late], rise[late] - hint_cycle));
  end
endfunction

task automatic hint_release();
  /*verilator no_inline_task*/
  for (int unsigned m = 0; m < monitor.num_modules; m++) begin
    if (force_enable[m]) set_access(m, 1'b0);
  end
  hint_noise = '0;
  drain(4000);
  ticks(10);
endtask

// A hint on a module that is ON reloads its decay counter, and a hint in the first
// cycle of PARKING returns it to ON. Without the preemptive path neither happens.
task automatic hint_on_parking(input int unsigned m);
  /*verilator no_inline_task*/
  longint last_high;
  longint park_cycle;
  longint expected_park;
  longint threshold;
  threshold = longint'(setup_cfg.module_cfg[m].idle_threshold);
  if (threshold < longint'(IdleMin)) threshold = longint'(IdleMin);

  hold_until_available(m, 10, last_high);
  ticks(4);
  hint_value[m] = 1'b1;
  tick();
  hint_value[m] = 1'b0;
  expected_park = PREEMPT_EN ? last_high + 5 + threshold + 1 : last_high + threshold + 1;
  park_cycle = -1;
  while (park_cycle < 0) begin
    tick();
    if (!available_o[m]) park_cycle = cycle;
    if (cycle > last_high + 2 * threshold + 20) fail($sformatf("hint: module %0d never parked", m));
  end
  $display("  module %0d: access last high %0d, hint in %0d while ON: parked %0d (expected %0d)", m,
           last_high, last_high + 5, park_cycle, expected_park);
  if (park_cycle != expected_park) begin
    fail($sformatf("hint: module %0d parked in %0d, expected %0d", m, park_cycle, expected_park));
  end
  wait_off(m, 100);
  ticks(10);

  // Idle holds in a + T, so the first cycle of PARKING is a + T + 1.
  hold_until_available(m, 10, last_high);
  while (cycle + 1 < last_high + threshold + 1) tick();
  hint_value[m] = 1'b1;
  tick();
  hint_value[m] = 1'b0;
  if (available_o[m]) fail($sformatf("hint: module %0d not PARKING in cycle %0d", m, cycle));
  tick();
  $display("  module %0d: hint in the first cycle of PARKING (%0d): available_o %b in %0d (expected %b)",
           m, cycle - 1, available_o[m], cycle, PREEMPT_EN);
  if (available_o[m] !== PREEMPT_EN) begin
    fail($sformatf("hint: module %0d after a hint in the first cycle of PARKING: available_o %b, expected %b",
                   m, available_o[m], PREEMPT_EN));
  end
  wait_off(m, 200);
  ticks(10);
endtask

task automatic test_hint_wake_latency();
  /*verilator no_inline_task*/
  bit [MaxModules-1:0]   hinted;
  logic [MaxDomains-1:0] taken;
  logic [MaxDomains-1:0] domains;
  longint                hint_cycle;
  longint                rise [MaxModules];
  longint                worst;
  int unsigned           cases;
  int unsigned           quiet_cases;
  int unsigned           busy_cases;
  int unsigned           parallel_cases;
  int unsigned           probes [$];
  int unsigned           first;
  if (setup != SetupDefault) fail("hint_wake_latency needs the default configuration");
  cycle_limit = 80000;
  worst = -1;
  cases = 0;
  reset_for(3);
  ticks(30);

  // Quiet: the hinted module alone
  for (int unsigned m = 0; m < monitor.num_modules; m++) begin
    hinted    = '0;
    hinted[m] = 1'b1;
    hint_and_watch(hinted, $sformatf("quiet, module %0d", m), hint_cycle, rise);
    score_hints(hinted, hint_cycle, rise, $sformatf("quiet, module %0d", m), worst, cases);
    hint_release();
  end
  quiet_cases = cases;

  // Busy: every module that shares a domain with the hinted one is held ON, and
  // every other module runs random traffic with random hints.
  hint_per_mille = 50;
  for (int unsigned m = 0; m < monitor.num_modules; m++) begin
    domains = domains_of(m);
    for (int unsigned x = 0; x < monitor.num_modules; x++) begin
      if (x == m) continue;
      if ((domains_of(x) & domains) != '0) begin
        set_access(x, 1'b1);
      end else begin
        cores[x].set_random(6, 4, 0);
        cores[x].gap_left = 0;
        hint_noise[x] = 1'b1;
      end
    end
    for (int unsigned x = 0; x < monitor.num_modules; x++) begin
      if (x != m && (domains_of(x) & domains) != '0) wait_available(x, 600);
    end
    ticks(12);
    hinted    = '0;
    hinted[m] = 1'b1;
    hint_and_watch(hinted, $sformatf("busy, module %0d", m), hint_cycle, rise);
    score_hints(hinted, hint_cycle, rise, $sformatf("busy, module %0d", m), worst, cases);
    hint_release();
  end
  busy_cases = cases - quiet_cases;

  // Parallel: modules in pairwise disjoint domains hinted in the same cycle
  for (int unsigned round = 0; round < monitor.num_modules / 8; round++) begin
    hinted = '0;
    taken  = '0;
    first  = (round * 8) % monitor.num_modules;
    for (int unsigned k = 0; k < monitor.num_modules; k++) begin
      int unsigned m;
      m = (first + k) % monitor.num_modules;
      if ((domains_of(m) & taken) == '0) begin
        hinted[m] = 1'b1;
        taken |= domains_of(m);
      end
    end
    hint_and_watch(hinted, $sformatf("parallel round %0d", round), hint_cycle, rise);
    score_hints(hinted, hint_cycle, rise, $sformatf("parallel round %0d", round), worst, cases);
    hint_release();
  end
  parallel_cases = cases - quiet_cases - busy_cases;

  $display("  hinted OFF modules in idle domains: %0d quiet, %0d busy, %0d parallel", quiet_cases,
           busy_cases, parallel_cases);
  if (PREEMPT_EN) begin
    figure("hint_wake_worst", worst, "cycles from hint_i to clk_en_o in an idle domain (target 2)");
    figure("hint_wake_cases", cases, "hints on OFF modules in idle domains");
  end else begin
    figure("hint_ignored_cases", cases, "hints on OFF modules, none raised a clock");
  end

  // Hints on a module that is ON and on one that is PARKING
  probes = '{ModAlu0, ModBr0, ModIrf0, ModL2Bank0 + 3};
  foreach (probes[i]) hint_on_parking(probes[i]);
  drain(2000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// o2_bypass_and_request
// ----------------------------------------------------------------------------

// Review case O2 in domain 4 of the default weights (up 16, window 32). Module 9
// is hinted in t - 2 and bypassed alone in domain 5, so the hint of register-file
// slice 45 in t - 1 finds domain 5 busy and its ON is registered for S1 in t. In
// t, A is hinted in domain 4 with its fit bit set and nothing accepted there in
// t - 1: every bypass condition holds except the empty request register, and S1
// accepts 45. A must wait for its own registered request.
//
// Per-cycle variant: A is multiplier 8, and 8 + 10 is above the up budget.
// Window variant: branch ALU 0 (6) with 41 (12) and 8 (8) granted in t - 5 and
// t - 3, so 6 + 10 fits the up budget but the window would hold 36.
localparam int unsigned O2Domain      = 4;
localparam int unsigned O2BusyDomain  = 5;
localparam int unsigned O2Registered  = ModIrf0;
localparam int unsigned O2Busy        = ModMul0 + 1;

task automatic o2_case(input bit window_variant);
  /*verilator no_inline_task*/
  int unsigned a;
  int unsigned history_module [$];
  int          history_offset [$];
  int          first_offset;
  int          blocker;
  longint      t;
  longint      rise_a;
  longint      rise_b;
  longint      expected_a;
  string       name;
  string       reason;
  bit [MaxModules-1:0]   hinted;
  logic [MaxDomains-1:0] domains;

  name = window_variant ? "window" : "per_cycle";
  if (window_variant) begin
    a              = ModAlu0;
    history_module = '{ModL1d0 + 2, ModMul0};
    history_offset = '{-6, -4};
    first_offset   = -6;
    expected_a     = 4;
  end else begin
    a              = ModMul0;
    first_offset   = -2;
    expected_a     = 3;
  end
  if (monitor.member_count[a] != 1 || monitor.member_domain[a][0] != O2Domain) begin
    fail($sformatf("o2 %s: module %0d is not certain in domain %0d", name, a, O2Domain));
  end
  hinted = '0;
  hinted[a] = 1'b1;
  hinted[O2Registered] = 1'b1;
  hinted[O2Busy] = 1'b1;
  foreach (history_module[i]) hinted[history_module[i]] = 1'b1;
  domains = '0;
  for (int unsigned x = 0; x < monitor.num_modules; x++) begin
    if (hinted[x]) domains |= domains_of(x);
  end
  expect_idle_domains(domains, $sformatf("o2 %s", name));

  // Hints from t + first_offset to t
  for (int offset = first_offset; offset <= 0; offset++) begin
    hint_value = '0;
    foreach (history_module[i]) begin
      if (history_offset[i] == offset) hint_value[history_module[i]] = 1'b1;
    end
    if (offset == -2) hint_value[O2Busy] = 1'b1;
    if (offset == -1) hint_value[O2Registered] = 1'b1;
    if (offset == 0) hint_value[a] = 1'b1;

    // The model now holds the registered state of the cycle about to run.
    if (PREEMPT_EN && offset == -1 && !model.adm.accepted(O2Busy, O2BusyDomain)) begin
      fail($sformatf("o2 %s: module %0d was not bypassed in domain %0d in t - 2", name, O2Busy,
                     O2BusyDomain));
    end
    if (PREEMPT_EN && offset == 0) begin
      reason = "";
      blocker = -1;
      for (int unsigned x = 0; x < monitor.num_modules; x++) begin
        if (x != O2Registered && model.adm.enabled(x, O2Domain) && model.req[x].valid) blocker = x;
      end
      if (!(model.req[O2Registered].valid && model.req[O2Registered].dir == DirOn)) begin
        reason = $sformatf("no ON request of module %0d in the request register", O2Registered);
      end else if (model.adm.accepted(O2Registered, O2Domain)) begin
        reason = $sformatf("module %0d already accepted in t - 1", O2Registered);
      end else if (blocker >= 0) begin
        reason = $sformatf("module %0d also holds a request in domain %0d", blocker, O2Domain);
      end else if (model.state[a] != GateOff || model.req[a].valid || model.hint_flag[a]) begin
        reason = $sformatf("module %0d is not OFF without a request", a);
      end else if (!model.adm.fit(a, O2Domain)) begin
        reason = $sformatf("the fit bit of module %0d is clear", a);
      end else if (!model.adm.bypass_open(O2Domain)) begin
        reason = $sformatf("domain %0d is frozen, on fallback, urgent or accepted in t - 1",
                           O2Domain);
      end
      if (reason != "") fail($sformatf("o2 %s: the review case was not reached: %s", name, reason));
    end
    tick();
  end
  hint_value = '0;
  t = cycle;

  if (PREEMPT_EN) begin
    for (int unsigned k = 0; k < monitor.member_count[O2Registered]; k++) begin
      if (!model.adm.accepted(O2Registered, monitor.member_domain[O2Registered][k])) begin
        fail($sformatf("o2 %s: S1 did not accept module %0d in domain %0d in %0d", name,
                       O2Registered, monitor.member_domain[O2Registered][k], t));
      end
    end
    if (model.adm.accepted(a, O2Domain)) begin
      fail($sformatf("o2 %s: the model bypassed module %0d in %0d", name, a, t));
    end
    figure($sformatf("o2_%s_bypass_cycle", name), t,
           $sformatf("hint of module %0d meeting every bypass condition but the empty request register",
                     a));
    figure($sformatf("o2_%s_accept_cycle", name), t,
           $sformatf("S1 accepts the registered ON of module %0d", O2Registered));
  end

  rise_a = -1;
  rise_b = -1;
  while (cycle < t + 40) begin
    tick();
    if (rise_a < 0 && clk_en_o[a]) rise_a = cycle;
    if (rise_b < 0 && clk_en_o[O2Registered]) rise_b = cycle;
    for (int unsigned x = 0; x < monitor.num_modules; x++) begin
      if (!PREEMPT_EN && hinted[x] && clk_en_o[x]) begin
        fail($sformatf("o2 %s: hint raised the clock of module %0d without the preemptive path",
                       name, x));
      end
    end
  end

  if (PREEMPT_EN) begin
    $display("  o2 %s: hints in %0d to %0d, module %0d rose %0d (expected %0d), module %0d rose %0d (expected %0d)",
             name, t + first_offset, t, O2Registered, rise_b, t + 2, a, rise_a, t + expected_a);
    figure($sformatf("o2_%s_rise_registered", name), rise_b - t, "cycles after t");
    figure($sformatf("o2_%s_rise_hinted", name), rise_a - t, "cycles after t");
    if (rise_b != t + 2) fail($sformatf("o2 %s: module %0d rose in %0d, expected %0d", name,
                                        O2Registered, rise_b, t + 2));
    if (rise_a != t + expected_a) fail($sformatf("o2 %s: module %0d rose in %0d, expected %0d",
                                                 name, a, rise_a, t + expected_a));
  end else begin
    $display("  o2 %s without the preemptive path: hints in %0d to %0d raised no clock", name,
             t + first_offset, t);
    figure($sformatf("o2_%s_hints_ignored", name), $countones(hinted), "hinted modules, none woke");
  end
  figure($sformatf("o2_%s_domain_step_worst", name), monitor.worst_step_up[O2Domain],
         "largest step up in the domain so far");
  figure($sformatf("o2_%s_domain_window_worst", name), monitor.worst_window_up[O2Domain],
         "largest window up in the domain so far");
  drain(400);
  ticks(20);
endtask

task automatic test_o2_bypass_and_request();
  /*verilator no_inline_task*/
  if (setup != SetupDefault && setup != SetupTest) begin
    fail("o2_bypass_and_request needs the default weights in domains 4 and 5");
  end
  cycle_limit = 5000;
  reset_for(3);
  ticks(30);
  o2_case(1'b0);
  o2_case(1'b1);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// stuck_access_limit
// ----------------------------------------------------------------------------

// Flag of module m, read in an access phase of its own in the next cycle
task automatic read_access_flag(input int unsigned m, output bit flag);
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit          error;
  apb_access(1'b0, RegAccessFlag0 + 4 * (m / 32), '0, '0, value, error);
  if (error) fail($sformatf("read of the access flag of module %0d ended with pslverr_o", m));
  flag = value[m % 32];
endtask

// Random traces withdraw some demands on purpose, so chatter flags are
// expected there. No module may be flagged stuck, and the flag registers must
// hold exactly the model's chatter flags.
task automatic expect_no_stuck_flag(input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  int unsigned chattering;
  chattering = 0;
  for (int unsigned word = 0; word < (monitor.num_modules + 31) / 32; word++) begin
    apb_read_word(RegAccessFlag0 + 4 * word, value);
    for (int unsigned k = 0; k < 32; k++) begin
      if (32 * word + k >= monitor.num_modules) break;
      if (model.stuck_flag[32 * word + k]) begin
        fail($sformatf("%s: module %0d flagged stuck at the default limit", what, 32 * word + k));
      end
      if (value[k] !== model.chatter_flag[32 * word + k]) begin
        fail($sformatf("%s: access flag of module %0d reads %b, chatter flag %b", what,
                       32 * word + k, value[k], model.chatter_flag[32 * word + k]));
      end
      if (value[k]) chattering++;
    end
  end
  $display("  %s: no stuck flag, %0d modules flagged for chatter by withdrawn demands", what,
           chattering);
endtask

// A line held past a small programmed limit is flagged when the rule of the
// stuck check says, raises irq_o and holds the module on until the flag is
// cleared. A line busy for 4095 cycles at the default limit is not flagged.
task automatic test_stuck_access_limit();
  /*verilator no_inline_task*/
  localparam int unsigned TickPeriod = 1 << StuckTickWidth;
  localparam int unsigned Limit      = 2;
  localparam int unsigned BusyLoop   = 4095;
  int unsigned m;
  longint      release_cycle;
  longint      rise;
  longint      first_tick;
  longint      expected;
  longint      flagged_at;
  bit          flag;
  logic [31:0] value;

  m           = ModAlu0;
  cycle_limit = 40000;
  stop_random_traffic();
  reset_for(3);
  release_cycle = cycle + 1;
  ticks(20);

  // Small limit over APB, interrupt of the access flags enabled
  apb_write_word(RegMonitor, {8'd0, 8'(Limit), 12'd0, 4'(DefaultGlobalCfg.chatter_limit)});
  apb_write_word(RegIrqEnable, 32'(1 << IrqAccess));
  expect_read(RegMonitor, {8'd0, 8'(Limit), 12'd0, 4'(DefaultGlobalCfg.chatter_limit)},
              "MONITOR with the small stuck limit");

  // Line held high from cycle rise; ticks fall 4096 x k cycles after the release
  set_access(m, 1'b1);
  tick();
  rise       = cycle;
  first_tick = release_cycle + TickPeriod * ((rise - release_cycle + TickPeriod - 1) / TickPeriod);
  expected   = first_tick + longint'(Limit - 1) * TickPeriod + 1;
  flagged_at = -1;
  while (flagged_at < 0) begin
    read_access_flag(m, flag);
    if (flag) flagged_at = cycle;
    if (cycle > rise + longint'(Limit) * TickPeriod + 2) begin
      fail($sformatf("stuck_access_limit: module %0d not flagged %0d cycles after its rise", m,
                     cycle - rise));
    end
  end
  $display("  module %0d high from cycle %0d, first tick %0d: flagged in %0d (expected %0d)", m,
           rise, first_tick, flagged_at, expected);
  if (flagged_at != expected) begin
    fail($sformatf("stuck_access_limit: flagged in cycle %0d, expected %0d", flagged_at, expected));
  end
  if (flagged_at < rise + longint'(Limit - 1) * TickPeriod + 1 ||
      flagged_at > rise + longint'(Limit) * TickPeriod) begin
    fail("stuck_access_limit: flag outside the range of the limit");
  end
  ticks(2);
  if (irq_o !== 1'b1) fail("stuck_access_limit: irq_o low with the access flag enabled");

  // Decay counter held: the module stays on long after the line falls
  set_access(m, 1'b0);
  ticks(300);
  if (clk_en_o[m] !== 1'b1 || available_o[m] !== 1'b1) begin
    fail($sformatf("stuck_access_limit: flagged module %0d gated off", m));
  end
  apb_write_word(RegAccessFlag0 + 4 * (m / 32), 32'(1) << (m % 32));
  apb_write_word(RegIrqStatus, 32'(1 << IrqAccess));
  ticks(1);
  if (irq_o !== 1'b0) fail("stuck_access_limit: irq_o still high after the clears");
  wait_off(m, 200);
  free_access(m);
  $display("  module %0d flagged, irq_o raised, held on for 300 cycles, off after the clear", m);

  // Busy loop at the default configuration, across a tick
  reset_for(3);
  release_cycle = cycle + 1;
  ticks(TickPeriod - 100);
  set_access(m, 1'b1);
  ticks(BusyLoop);
  set_access(m, 1'b0);
  if (clk_en_o[m] !== 1'b1) fail("stuck_access_limit: busy module not on");
  wait_off(m, 200);
  free_access(m);
  read_access_flag(m, flag);
  if (flag) fail("stuck_access_limit: busy loop flagged at the default limit");
  expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS after the busy loop");
  $display("  busy loop of %0d cycles across a tick: not flagged, gated off", BusyLoop);
  drain(400);
  report_figures();
endtask
