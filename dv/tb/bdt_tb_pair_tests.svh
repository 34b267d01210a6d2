// ============================================================================
// bdt_tb_pair_tests.svh : effective progressive pair tests
// ============================================================================

// Included inside module bdt_tb_top, after the register tests.

// ============================================================================
// Bank, neighbour and weights
// ============================================================================

// L2 bank 61 (row 1, domains 2, 3, 14 and 15) with default budgets in its
// domains. It is set to take a one-cycle demand and to park four cycles after
// its demand ends. The crypto unit is the only certain module of domain 3 and
// is set to park as fast, so its OFF step lands in the same windows as the
// bank's.
localparam int unsigned PairRow       = 1;
localparam int unsigned PairDomain    = 3;
localparam int unsigned PairNeighbour = ModCrypto;
localparam int unsigned PairTightBudget = 12;
localparam int unsigned PairLowBudget   = 8;

// A count of 2 leaves a last step of five sub-entries of 2 each, covered by a
// weight of 10. Without the sequencer the bank gates whole and draws 12.
function automatic int unsigned pair_high();
  /*verilator no_inline_task*/
  return PROGRESSIVE_EN ? 10 : 14;
endfunction

function automatic int unsigned pair_low();
  /*verilator no_inline_task*/
  return PROGRESSIVE_EN ? 2 : 12;
endfunction

function automatic int unsigned pair_steps(input int unsigned count);
  /*verilator no_inline_task*/
  return PROGRESSIVE_EN ? count : 1;
endfunction

function automatic int unsigned pair_bank();
  /*verilator no_inline_task*/
  return prog_module(PairRow);
endfunction

// ============================================================================
// Shadow writes and commits
// ============================================================================

function automatic budget_set_t pair_budgets(input int unsigned per_cycle,
                                             input int unsigned window);
  /*verilator no_inline_task*/
  return '{up:          budget_t'(per_cycle),
           down:        budget_t'(per_cycle),
           window_up:   window_budget_t'(window),
           window_down: window_budget_t'(window)};
endfunction

// Shadow set with the bank at one weight in each of its domains and the
// budgets of domain 3 given. The bank's other domains take the normal budgets
// as fallback budgets too, so that a whole-bank weight of 14 fits them.
function automatic domain_cfg_array_t pair_set(input int unsigned weight,
                                               input budget_set_t normal,
                                               input budget_set_t fallback,
                                               input bit          domain_enabled = 1'b1);
  /*verilator no_inline_task*/
  domain_cfg_array_t cfg;
  cfg = reset_domains();
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == pair_bank()) begin
        cfg[d].entry[e].weight = weight_t'(weight);
        cfg[d].fallback        = DefaultBudgets;
        if (d == PairDomain) cfg[d].entry[e].enable = domain_enabled;
      end
    end
  end
  cfg[PairDomain].normal   = normal;
  cfg[PairDomain].fallback = fallback;
  return cfg;
endfunction

task automatic pair_write(input domain_cfg_array_t cfg, input int unsigned count);
  /*verilator no_inline_task*/
  sub_count_array_t counts;
  counts          = ResetConfig.sub_count;
  counts[PairRow] = sub_count_t'(count);
  apb_write_word(RegSubCount, count_word(counts));
  write_shadow_changes(cfg);
endtask

// Commit with the result expected; returns the swap cycle, or the decision
// cycle of a rejection.
task automatic pair_commit(input logic [31:0] expected, input string what, output longint when);
  /*verilator no_inline_task*/
  longint request;
  longint decision;
  longint swap;
  bit     accepted;
  commit_and_follow(request, decision, swap, accepted);
  when = accepted ? swap : decision;
  expect_read(RegCommitResult, expected, what);
  $display("  %s: commit requested %0d, %s %0d", what, request,
           accepted ? "swapped" : "rejected", when);
endtask

function automatic logic [31:0] pair_done();
  /*verilator no_inline_task*/
  return result_word(1, 0, 0, 0);
endfunction

task automatic pair_commit_set(input domain_cfg_array_t cfg, input int unsigned count,
                               input string what);
  /*verilator no_inline_task*/
  longint when;
  pair_write(cfg, count);
  pair_commit(pair_done(), what, when);
endtask

// ============================================================================
// Walks and charges
// ============================================================================

task automatic pair_clear_telemetry();
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit          error;
  apb_access(1'b1, RegCtrl, 32'h2, 4'h1, value, error);
  if (error) fail("telemetry clear ended with pslverr_o");
endtask

// Largest ON or OFF step charged to a domain since the last clear, as
// RAMP_UP or RAMP_DOWN reports it
task automatic pair_expect_ramp(input int unsigned d, input bit up, input int unsigned expected,
                                input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  apb_read_word(RegTelemBase + RegTelemStride * d + (up ? 8 : 12), value);
  $display("  %s: %s of domain %0d reads %0d, expected %0d", what, up ? "RAMP_UP" : "RAMP_DOWN",
           d, value, expected);
  if (value !== 32'(expected)) begin
    fail($sformatf("%s: %s of domain %0d reads %0d, the steps are charged %0d", what,
                   up ? "RAMP_UP" : "RAMP_DOWN", d, value, expected));
  end
endtask

// Every domain of the bank saw the same largest step, or every domain but
// domain 3
task automatic pair_expect_ramps(input bit up, input int unsigned expected, input string what,
                                 input bit with_pair_domain = 1'b1);
  /*verilator no_inline_task*/
  for (int unsigned d = 0; d < NumDomains; d++) begin
    if (d == PairDomain && !with_pair_domain) continue;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == pair_bank()) begin
        pair_expect_ramp(d, up, expected, what);
      end
    end
  end
endtask

// Steps of the bank's row until it is available, or until it and the
// neighbour are off
task automatic pair_walk(input bit wake, input bit with_neighbour, output int unsigned steps);
  /*verilator no_inline_task*/
  int unsigned last;
  longint      start;
  int unsigned m;
  m     = pair_bank();
  steps = 0;
  last  = sub_clocks_on(PairRow);
  set_access(m, wake);
  if (with_neighbour) set_access(PairNeighbour, wake);
  start = cycle;
  forever begin
    tick();
    if (sub_clocks_on(PairRow) != last) steps++;
    last = sub_clocks_on(PairRow);
    if (wake && available_o[m] && (!with_neighbour || available_o[PairNeighbour])) break;
    if (!wake && !clk_en_o[m] && (!with_neighbour || !clk_en_o[PairNeighbour])) break;
    if (cycle > start + 400) fail($sformatf("bank %0d did not finish its walk %s", m,
                                            wake ? "up" : "down"));
  end
  ticks(2);
endtask

// EFFECTIVE word of the bank's row with the bank at one weight in each of its
// domains and its entry in domain 3 enabled or not. The row reads zero in a
// build without the sequencer.
function automatic logic [31:0] pair_effective_word(input int unsigned count,
                                                    input int unsigned weight,
                                                    input bit          domain_enabled);
  /*verilator no_inline_task*/
  logic [31:0] value;
  int unsigned slot;
  value = '0;
  if (!PROGRESSIVE_EN) return value;
  slot = 0;
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == pair_bank() && slot < 4)
      begin
        value[5*slot+:5] = 5'(weight);
        value[24+slot]   = (d != PairDomain) || domain_enabled;
        slot++;
      end
    end
  end
  value[23:20] = 4'(count);
  return value;
endfunction

task automatic pair_expect_effective(input int unsigned count, input int unsigned weight,
                                     input string what, input bit domain_enabled = 1'b1);
  /*verilator no_inline_task*/
  logic [31:0] expected;
  expected = pair_effective_word(count, weight, domain_enabled);
  $display("  %s: EFFECTIVE%0d expected %h", what, PairRow, expected);
  expect_read(RegEffective0 + 4 * PairRow, expected, $sformatf("%s: EFFECTIVE%0d", what, PairRow));
endtask

task automatic pair_expect_steps(input int unsigned steps, input int unsigned expected,
                                 input string what);
  /*verilator no_inline_task*/
  $display("  %s: %0d steps, expected %0d", what, steps, expected);
  if (steps != expected) fail($sformatf("%s: the bank walked in %0d steps, expected %0d", what,
                                        steps, expected));
endtask

task automatic pair_start(input string name);
  /*verilator no_inline_task*/
  if (SETUP != SetupDefault && SETUP != SetupProg) begin
    fail($sformatf("%s needs the default or the progressive configuration", name));
  end
  cycle_limit = 20000;
  stop_random_traffic();
  reset_for(3);
  ticks(20);
  // Deglitch 0, settle 4, residency 0 and idle threshold 4
  apb_write_word(RegModuleBase + 4 * pair_bank(), {8'd0, 2'd0, 6'd4, 6'd0, 10'd4});
  apb_write_word(RegModuleBase + 4 * PairNeighbour, {8'd0, 2'd0, 6'd4, 6'd0, 10'd4});
  // The bank's demand is held across several commits, longer than the stuck
  // limit, so the stuck check is turned off.
  apb_write_word(RegMonitor, {28'd0, ResetConfig.global_cfg.chatter_limit});
endtask

// The bank is ON, and the neighbour too when asked, when a commit of the
// shadow set already written is requested. Their demand ends so that the
// bank's first OFF step is granted just before the hold, and its second is
// registered in the first held cycle and granted after the swap. Returns the
// bank's steps down before and after the swap, counted by the cycle in which
// its sub-clock enables fall, and the swap cycle.
task automatic pair_park_across_commit(input bit with_neighbour, output int unsigned early,
                                       output int unsigned late, output longint swap,
                                       output longint last_fall);
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit          error;
  longint      request;
  longint      decision;
  longint      start;
  int unsigned last;
  int unsigned m;
  m = pair_bank();
  apb_access(1'b1, RegCtrl, 32'h1, 4'h1, value, error);
  if (error) fail("commit request ended with pslverr_o");
  request   = cycle;
  decision  = request + NumDomains + 2;
  swap      = -1;
  early    = 0;
  late     = 0;
  last_fall = -1;
  last      = sub_clocks_on(PairRow);
  start     = cycle;
  while (swap < 0 || clk_en_o[m] || (with_neighbour && clk_en_o[PairNeighbour])) begin
    if (cycle == decision - 8) begin
      set_access(m, 1'b0);
      if (with_neighbour) set_access(PairNeighbour, 1'b0);
    end
    tick();
    if (sub_clocks_on(PairRow) > last) fail($sformatf("the bank stepped up in %0d", cycle));
    if (sub_clocks_on(PairRow) < last) begin
      // A step seen in s + 1 was granted in s, under the old set
      if (swap < 0 || cycle == swap + 1) early++;
      else late++;
      last_fall = cycle;
    end
    last = sub_clocks_on(PairRow);
    if (regs.swapped) swap = cycle;
    if (cycle > start + 400) fail("the commit did not swap or the bank did not park");
  end
  $display("  commit requested %0d, swapped %0d; %0d steps down before the swap, %0d after",
           request, swap, early, late);
  expect_read(RegCommitResult, pair_done(), "commit while the bank parks");
  ticks(2);
endtask

// ============================================================================
// r2_commit_during_walk
// ============================================================================

// Design review case R2. The bank walks up at a count of 2 and a weight of 10,
// and a commit of count 6 and weight 2, with domain 3 tightened to 12 per
// cycle and per window, lands while it walks down with the neighbour. The walk
// down keeps the pair (2, 10): two steps, each charged 10, one of them after
// the swap, and the neighbour's OFF step of 7 must wait for a window of its
// own. Once at rest the bank takes (6, 2) and walks up in six steps of 2.
// Without the sequencer the bank parks in one step, charged the weight of the
// set in force in its S2 cycle.
task automatic test_r2_commit_during_walk();
  /*verilator no_inline_task*/
  int unsigned       steps;
  int unsigned       early;
  int unsigned       late;
  longint            swap;
  longint            fall;
  domain_cfg_array_t tight;
  pair_start("r2_commit_during_walk");

  pair_expect_effective(6, pair_low(), "reset pair");
  pair_commit_set(pair_set(pair_high(), DefaultBudgets, DefaultBudgets), 2,
                  "pair (2, high) at rest");
  ticks(4);
  pair_expect_effective(2, pair_high(), "pair (2, high) loaded at rest");
  pair_clear_telemetry();
  pair_walk(1'b1, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(2), "walk up at count 2");
  pair_expect_ramps(1'b1, pair_high(), "walk up at count 2");

  set_access(PairNeighbour, 1'b1);
  wait_available(PairNeighbour, 200);
  tight = pair_set(pair_low(), pair_budgets(PairTightBudget, PairTightBudget),
                   pair_budgets(PairTightBudget, PairTightBudget));
  pair_write(tight, 6);
  pair_clear_telemetry();
  pair_park_across_commit(1'b1, early, late, swap, fall);
  pair_expect_steps(early + late, pair_steps(2), "walk down across the commit");
  if (PROGRESSIVE_EN && late == 0) begin
    fail("r2_commit_during_walk: no step of the walk down came after the swap");
  end
  pair_expect_ramps(1'b0, (PROGRESSIVE_EN || fall <= swap + 1) ? pair_high() : pair_low(),
                    "walk down across the commit");

  ticks(6);
  pair_expect_effective(6, pair_low(), "bank at rest after the walk down");
  pair_clear_telemetry();
  pair_walk(1'b1, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(6), "walk up once at rest");
  pair_expect_ramps(1'b1, pair_low(), "walk up once at rest");
  pair_clear_telemetry();
  pair_walk(1'b0, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(6), "walk down at the new pair");
  pair_expect_ramps(1'b0, pair_low(), "walk down at the new pair");

  free_access(pair_bank());
  free_access(PairNeighbour);
  drain(2000);
  report_figures();
endtask

// ============================================================================
// r2_registered_request
// ============================================================================

// The bank is OFF at (2, 10) when its ON request registers in the first held
// cycle of a commit of (6, 2). It is not at rest in s + 1, so it walks up at
// the old pair, two steps charged 10. Once ON with nothing registered or in
// flight it is idle on and takes (6, 2), so it walks down in six steps of 2.
// Without the sequencer the step is charged the new weight.
task automatic test_r2_registered_request();
  /*verilator no_inline_task*/
  int unsigned       steps;
  logic [31:0]       value;
  bit                error;
  longint            request;
  longint            decision;
  longint            swap;
  int unsigned       m;
  pair_start("r2_registered_request");
  m = pair_bank();

  pair_commit_set(pair_set(pair_high(), DefaultBudgets, DefaultBudgets), 2,
                  "pair (2, high) at rest");
  ticks(4);
  pair_write(pair_set(pair_low(), DefaultBudgets, DefaultBudgets), 6);

  // Demand in the decision cycle r registers the ON in r + 1, the first held cycle
  apb_access(1'b1, RegCtrl, 32'h1, 4'h1, value, error);
  if (error) fail("r2_registered_request: commit request ended with pslverr_o");
  request  = cycle;
  decision = request + NumDomains + 2;
  swap     = -1;
  while (cycle < decision - 1) tick();
  set_access(m, 1'b1);
  while (swap < 0) begin
    tick();
    if (regs.swapped) swap = cycle;
    if (cycle > decision + 4) fail("r2_registered_request: the commit did not swap");
  end
  if (!(model.state[m] == GateOff && model.req[m].valid && model.req[m].dir == DirOn)) begin
    fail($sformatf("r2_registered_request: the bank has no ON request registered in %0d, the cycle after the swap",
                   cycle + 1));
  end
  $display("  commit requested %0d, decided %0d, swapped %0d, ON registered across the swap",
           request, decision, swap);

  // The clear acts in s + 1, before the first step is charged in s + 2
  pair_clear_telemetry();
  pair_walk(1'b1, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(2), "walk up of the registered request");
  pair_expect_ramps(1'b1, PROGRESSIVE_EN ? pair_high() : pair_low(),
                    "walk up of the registered request");
  expect_read(RegCommitResult, pair_done(), "commit of (6, low)");
  pair_expect_effective(6, pair_low(), "bank idle on after the walk up");
  pair_clear_telemetry();
  pair_walk(1'b0, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(6), "walk down at the pair loaded idle on");
  // The neighbour parks with the bank in domain 3, so its ramp there sums both
  // steps; the real-current checker covers that domain.
  pair_expect_ramps(1'b0, pair_low(), "walk down at the pair loaded idle on", 1'b0);

  ticks(6);
  pair_expect_effective(6, pair_low(), "bank at rest after the walk down");
  pair_clear_telemetry();
  pair_walk(1'b1, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(6), "walk up once at rest");
  pair_expect_ramps(1'b1, pair_low(), "walk up once at rest");

  free_access(m);
  drain(2000);
  report_figures();
endtask

// ============================================================================
// r2_reject_weight_in_use
// ============================================================================

// Design review case R6. Budgets of 8 in domain 3, with every shadow weight of
// the domain at 8 or less, are rejected with code 7 while the bank can still
// walk at a weight above 8: at rest at (2, 10), and ON after (2, 10) was
// committed, which it loads while idle on. An ON bank that was at (2, 10)
// when (6, 2) was committed has loaded (6, 2) while idle on, so the budgets
// are accepted. With every weight of the bank at 2 the same budgets are
// accepted, although the active weights of other modules of the domain lie
// above them, because the rule concerns progressive entries only. Without the
// sequencer no commit ends with code 7. The accepted low budgets are undone
// before anything switches in domain 3.
function automatic domain_cfg_array_t pair_low_set(input int unsigned bank_weight);
  /*verilator no_inline_task*/
  domain_cfg_array_t cfg;
  cfg = pair_set(bank_weight, pair_budgets(PairLowBudget, PairLowBudget),
                 pair_budgets(PairLowBudget, PairLowBudget));
  for (int unsigned e = 0; e < NumEntries; e++) begin
    if (Floorplan[PairDomain][e].valid && int'(cfg[PairDomain].entry[e].weight) > PairLowBudget) begin
      cfg[PairDomain].entry[e].weight = weight_t'(PairLowBudget);
    end
  end
  return cfg;
endfunction

task automatic pair_expect_in_use(input string what);
  /*verilator no_inline_task*/
  logic [31:0] expected;
  longint      when;
  expected = PROGRESSIVE_EN ? result_word(7, PairDomain, module_entry(PairDomain, pair_bank()),
                                          pair_bank())
                            : pair_done();
  pair_write(pair_low_set(pair_low()), 6);
  pair_commit(expected, what, when);
endtask

task automatic test_r2_reject_weight_in_use();
  /*verilator no_inline_task*/
  int unsigned       steps;
  longint            when;
  domain_cfg_array_t restore;
  pair_start("r2_reject_weight_in_use");
  restore = pair_set(pair_low(), DefaultBudgets, DefaultBudgets);

  // Bank at its reset pair: accepted in both builds
  pair_write(pair_low_set(PROGRESSIVE_EN ? pair_low() : PairLowBudget), 6);
  pair_commit(pair_done(), "budgets of 8 with the bank at (6, 2)", when);
  pair_commit_set(restore, 6, "budgets restored");

  // At rest at (2, 10): effective and active weight 10
  pair_commit_set(pair_set(pair_high(), DefaultBudgets, DefaultBudgets), 2,
                  "pair (2, high) at rest");
  ticks(4);
  pair_expect_effective(2, pair_high(), "pair (2, high) loaded at rest");
  if (PROGRESSIVE_EN) pair_expect_in_use("budgets of 8 with the bank at rest at (2, 10)");

  // ON at (2, 10) when (6, 2) is committed: loaded while idle on
  pair_walk(1'b1, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(2), "walk up at count 2");
  pair_commit_set(restore, 6, "pair (6, low) while ON");
  pair_expect_effective(6, pair_low(), "bank ON after (6, low) was committed");
  pair_write(pair_low_set(pair_low()), 6);
  pair_commit(pair_done(), "budgets of 8 with the bank ON at (6, 2) loaded idle on", when);
  pair_commit_set(restore, 6, "budgets restored");
  pair_walk(1'b0, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(6), "walk down at (6, low)");
  ticks(6);
  pair_expect_effective(6, pair_low(), "bank at rest after the walk down");

  // ON at (6, 2) when (2, 10) is committed: loaded while idle on
  pair_walk(1'b1, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(6), "walk up at count 6");
  pair_commit_set(pair_set(pair_high(), DefaultBudgets, DefaultBudgets), 2,
                  "pair (2, high) while ON");
  pair_expect_effective(2, pair_high(), "bank ON after (2, high) was committed");
  pair_expect_in_use("budgets of 8 with the bank ON at (2, 10) loaded idle on");
  pair_commit_set(restore, 6, "budgets restored");
  pair_expect_effective(6, pair_low(), "bank ON after the budgets were restored");
  pair_walk(1'b0, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(6), "walk down at (6, low)");

  free_access(pair_bank());
  drain(2000);
  report_figures();
endtask

// ============================================================================
// r2_reject_held_pair
// ============================================================================

// Code 7 while the bank walks at a pair that differs from the active set. A
// window up budget of 10 in domain 3 lets only one step of 8 or 10 into each
// window, so a walk up of six steps takes about 40 cycles. A commit of the
// bank at another weight is swapped during the walk and the bank keeps its
// old pair. The budgets of 8 committed next must then be rejected at the
// bank's entry in domain 3, first for an effective weight of 10 with an
// active weight of 2, then for an active weight of 10 with an effective
// weight of 8. The first case is accepted once the bank has loaded (6, 2)
// idle on. The reduced build has no sequencer and no effective pair, so the
// test runs in the full build only.
localparam int unsigned HeldCount    = 6;
localparam int unsigned HeldWindowUp = 10;
localparam int unsigned HeldWeight   = 8;

// The demand starts after the first commit request, so that the first step
// is granted before the hold and the rest of the walk spans both commits. The
// second commit is decided just after the last step, so the bank's settle is
// raised to keep it WAKING until the rejection has been read.
localparam int unsigned HeldDemandDelay = 14;
localparam int unsigned HeldSettle      = 24;

function automatic budget_set_t held_budgets();
  /*verilator no_inline_task*/
  budget_set_t budgets;
  budgets           = DefaultBudgets;
  budgets.window_up = window_budget_t'(HeldWindowUp);
  return budgets;
endfunction

task automatic held_case(input int unsigned held_weight, input int unsigned active_weight,
                         input string name);
  /*verilator no_inline_task*/
  domain_cfg_array_t active;
  int unsigned       m;
  int unsigned       word;
  int unsigned       last;
  int unsigned       steps;
  int unsigned       steps_after_swap;
  int unsigned       steps_after_check;
  longint            step_cycle [$];
  longint            start;
  longint            swap;
  longint            decision;
  longint            check;
  longint            read_done;
  longint            available;
  bit                watching;
  string             text;
  m      = pair_bank();
  word   = 2 + module_entry(PairDomain, m) / 4;
  active = pair_set(active_weight, held_budgets(), DefaultBudgets);

  // Bank at rest loads the pair it will walk at
  pair_commit_set(pair_set(held_weight, held_budgets(), DefaultBudgets), HeldCount,
                  $sformatf("%s: pair (%0d, %0d) at rest", name, HeldCount, held_weight));
  ticks(4);
  pair_expect_effective(HeldCount, held_weight, $sformatf("%s: pair loaded at rest", name));
  pair_write(active, HeldCount);

  // Walk up across both commits
  swap      = -1;
  available = -1;
  watching  = 1'b1;
  fork
    begin
      ticks(HeldDemandDelay);
      last  = sub_clocks_on(PairRow);
      start = cycle;
      set_access(m, 1'b1);
      while (watching) begin
        tick();
        if (sub_clocks_on(PairRow) != last) step_cycle.push_back(cycle);
        last = sub_clocks_on(PairRow);
        if (available_o[m] && available < 0) available = cycle;
        if (cycle > start + 400) fail($sformatf("%s: the commits did not end", name));
      end
    end
    begin
      pair_commit(pair_done(), $sformatf("%s: bank at weight %0d during the walk", name,
                                         active_weight), swap);
      pair_expect_effective(HeldCount, held_weight, $sformatf("%s: pair held through the swap",
                                                              name));
      // After a swap the shadow reads the active set
      expect_read(shadow_address(PairDomain, shadow_offset(word)),
                  domain_word(active, PairDomain, shadow_offset(word)),
                  $sformatf("%s: active weight %0d after the swap", name, active_weight));
      pair_expect_in_use($sformatf("%s: budgets of 8 during the walk", name));
      decision = regs.decision_cycle;
      pair_expect_effective(HeldCount, held_weight, $sformatf("%s: pair held after the rejection",
                                                              name));
      read_done = cycle;
      watching  = 1'b0;
    end
  join

  // Timing of the commits against the steps
  check             = decision - (NumDomains + 2) + 1 + PairDomain;
  steps             = step_cycle.size();
  steps_after_swap  = 0;
  steps_after_check = 0;
  text              = "";
  foreach (step_cycle[i]) begin
    if (step_cycle[i] > swap) steps_after_swap++;
    if (step_cycle[i] > check) steps_after_check++;
    text = {text, $sformatf(" %0d", step_cycle[i])};
  end
  $display("  %s: sub-clocks stepped in%s; swap %0d, domain %0d checked %0d, rejected %0d",
           name, text, swap, PairDomain, check, decision);
  $display("  %s: %0d steps after the swap, %0d after the check of domain %0d", name,
           steps_after_swap, steps_after_check, PairDomain);
  if (steps == 0 || step_cycle[0] > swap || steps_after_swap == 0) begin
    fail($sformatf("%s: the commit swapped in %0d, outside the walk", name, swap));
  end
  if (steps_after_check == 0) begin
    fail($sformatf("%s: domain %0d was checked in %0d, after the last step", name, PairDomain,
                   check));
  end
  if (available >= 0) begin
    fail($sformatf("%s: the bank was available in %0d, before the check ended in %0d", name,
                   available, read_done));
  end

  // Idle on after the walk: the active pair is loaded
  last  = sub_clocks_on(PairRow);
  start = cycle;
  while (!available_o[m]) begin
    tick();
    if (sub_clocks_on(PairRow) != last) steps++;
    last = sub_clocks_on(PairRow);
    if (cycle > start + 400) fail($sformatf("%s: the bank did not finish its walk up", name));
  end
  ticks(2);
  pair_expect_steps(steps, HeldCount, $sformatf("%s: walk up at the held pair", name));
  pair_expect_effective(HeldCount, active_weight, $sformatf("%s: pair loaded idle on", name));
endtask

task automatic test_r2_reject_held_pair();
  /*verilator no_inline_task*/
  int unsigned       steps;
  longint            when;
  domain_cfg_array_t restore;
  pair_start("r2_reject_held_pair");
  if (!PROGRESSIVE_EN) fail("r2_reject_held_pair needs the progressive sequencer");
  restore = pair_set(pair_low(), DefaultBudgets, DefaultBudgets);
  apb_write_word(RegModuleBase + 4 * pair_bank(), settle_cfg_word(4, 0, HeldSettle, 0));

  // Effective weight 10 above the budgets, active weight 2 within them
  held_case(pair_high(), pair_low(), "effective weight above");
  pair_write(pair_low_set(pair_low()), HeldCount);
  pair_commit(pair_done(), "budgets of 8 with the bank ON at (6, 2) loaded idle on", when);
  pair_commit_set(restore, HeldCount, "budgets restored");
  pair_walk(1'b0, 1'b0, steps);
  pair_expect_steps(steps, HeldCount, "walk down at (6, low)");
  ticks(6);
  pair_expect_effective(HeldCount, pair_low(), "bank at rest after the walk down");

  // Active weight 10 above the budgets, effective weight 8 within them
  held_case(HeldWeight, pair_high(), "active weight above");
  pair_commit_set(restore, HeldCount, "pair (6, low) and budgets restored");
  pair_expect_effective(HeldCount, pair_low(), "bank ON after the restore");
  pair_walk(1'b0, 1'b0, steps);
  pair_expect_steps(steps, HeldCount, "walk down at (6, low)");

  free_access(pair_bank());
  drain(2000);
  report_figures();
endtask

// ============================================================================
// r2_reversal_across_commit
// ============================================================================

// The bank is ON at (2, 10) when a commit of (6, 2) is requested, and its
// demand ends so that its first OFF step, sub-entries 1 to 5, is granted just
// before the hold. A demand in the first held cycle drops its second OFF step,
// and after the swap it walks back up at the old pair: one step of five
// sub-entries charged 10. Back in ON it is idle on and loads (6, 2), so its
// next walk down makes six steps of 2. Without the sequencer the bank is OFF
// before the hold and its ON step after the swap is charged the new weight.
task automatic test_r2_reversal_across_commit();
  /*verilator no_inline_task*/
  int unsigned       steps;
  int unsigned       ups;
  int unsigned       downs;
  int unsigned       last;
  logic [31:0]       value;
  bit                error;
  longint            request;
  longint            decision;
  longint            swap;
  longint            start;
  int unsigned       m;
  pair_start("r2_reversal_across_commit");
  m = pair_bank();

  pair_commit_set(pair_set(pair_high(), DefaultBudgets, DefaultBudgets), 2,
                  "pair (2, high) at rest");
  ticks(4);
  pair_walk(1'b1, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(2), "walk up at count 2");
  pair_write(pair_set(pair_low(), DefaultBudgets, DefaultBudgets), 6);
  pair_clear_telemetry();

  // Last demand in r - 8: idle expiry in r - 4, first OFF accepted in r - 2 and
  // granted in r - 1. The demand of r + 1 meets the second OFF in the request
  // register.
  apb_access(1'b1, RegCtrl, 32'h1, 4'h1, value, error);
  if (error) fail("r2_reversal_across_commit: commit request ended with pslverr_o");
  request  = cycle;
  decision = request + NumDomains + 2;
  swap     = -1;
  ups      = 0;
  downs    = 0;
  last     = sub_clocks_on(PairRow);
  start    = cycle;
  while (swap < 0 || cycle < swap + 40) begin
    if (cycle == decision - 8) set_access(m, 1'b0);
    if (cycle == decision) set_access(m, 1'b1);
    tick();
    if (regs.swapped) swap = cycle;
    if (sub_clocks_on(PairRow) > last) ups++;
    if (sub_clocks_on(PairRow) < last) begin
      downs++;
      if (swap >= 0) fail($sformatf("r2_reversal_across_commit: the bank stepped down in %0d, after the swap",
                                    cycle));
    end
    last = sub_clocks_on(PairRow);
    if (cycle > start + 200) fail("r2_reversal_across_commit: the commit did not swap");
  end
  $display("  commit requested %0d, decided %0d, swapped %0d; %0d steps down, %0d up", request,
           decision, swap, downs, ups);
  expect_read(RegCommitResult, pair_done(), "commit of (6, low)");
  if (downs != 1 || ups != 1) begin
    fail($sformatf("r2_reversal_across_commit: %0d steps down and %0d up around the swap, expected one of each",
                   downs, ups));
  end
  if (!available_o[m]) fail("r2_reversal_across_commit: the bank is not back ON");
  pair_expect_effective(6, pair_low(), "bank back ON after the reversal, idle on");
  pair_expect_ramps(1'b0, pair_high(), "first OFF step before the hold");
  pair_expect_ramps(1'b1, PROGRESSIVE_EN ? pair_high() : pair_low(),
                    "reversal step after the swap");

  pair_clear_telemetry();
  pair_walk(1'b0, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(6), "walk down after the reversal");
  pair_expect_ramps(1'b0, pair_low(), "walk down after the reversal");
  ticks(6);
  pair_expect_effective(6, pair_low(), "bank at rest after the walk down");
  pair_clear_telemetry();
  pair_walk(1'b1, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(6), "walk up once at rest");
  pair_expect_ramps(1'b1, pair_low(), "walk up once at rest");

  free_access(m);
  drain(2000);
  report_figures();
endtask

// ============================================================================
// r2_enable_across_commit
// ============================================================================

// Design review finding F1. The bank walks up at (2, 10) with its entry in
// domain 3 disabled, and a commit that enables it lands while the bank walks
// down. The walk down is charged under the old enables, so domain 3 sees no
// step of the bank, and the real-current checker, which counts the bank only
// in the domains its pair enables, stays within budget. Once at rest the bank
// loads the enable and its next walk up is charged 10 in domain 3 too.
task automatic test_r2_enable_across_commit();
  /*verilator no_inline_task*/
  int unsigned steps;
  int unsigned early;
  int unsigned late;
  longint      swap;
  longint      fall;
  pair_start("r2_enable_across_commit");
  if (!PROGRESSIVE_EN) fail("r2_enable_across_commit needs the progressive sequencer");

  pair_commit_set(pair_set(pair_high(), DefaultBudgets, DefaultBudgets, 1'b0), 2,
                  "pair (2, high) with domain 3 disabled, at rest");
  ticks(4);
  pair_expect_effective(2, pair_high(), "domain 3 disabled in the pair", 1'b0);
  pair_clear_telemetry();
  pair_walk(1'b1, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(2), "walk up with domain 3 disabled");
  pair_expect_ramps(1'b1, pair_high(), "walk up with domain 3 disabled", 1'b0);
  pair_expect_ramp(PairDomain, 1'b1, 0, "walk up with domain 3 disabled");

  pair_write(pair_set(pair_high(), DefaultBudgets, DefaultBudgets, 1'b1), 2);
  pair_clear_telemetry();
  pair_park_across_commit(1'b0, early, late, swap, fall);
  pair_expect_steps(early + late, pair_steps(2), "walk down across the enabling commit");
  if (late == 0) fail("r2_enable_across_commit: no step of the walk down came after the swap");
  pair_expect_ramps(1'b0, pair_high(), "walk down across the enabling commit", 1'b0);
  pair_expect_ramp(PairDomain, 1'b0, 0, "walk down under the old enables");

  ticks(6);
  pair_expect_effective(2, pair_high(), "domain 3 enabled once at rest", 1'b1);
  pair_clear_telemetry();
  pair_walk(1'b1, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(2), "walk up with domain 3 enabled");
  pair_expect_ramps(1'b1, pair_high(), "walk up with domain 3 enabled");
  pair_walk(1'b0, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(2), "walk down with domain 3 enabled");

  free_access(pair_bank());
  drain(2000);
  report_figures();
endtask

// ============================================================================
// r2_busy_on_load
// ============================================================================

// Design review finding F2. The bank is ON at (2, 10) and its demand is held
// through a commit of (6, 2) with domain 3 tightened to 12. With nothing
// registered or in flight it is idle on in s + 1 and loads (6, 2) there, with
// every sub-entry still on. Its walk down with the neighbour then makes six
// steps of 2.
task automatic test_r2_busy_on_load();
  /*verilator no_inline_task*/
  int unsigned       steps;
  int unsigned       m;
  longint            when;
  domain_cfg_array_t tight;
  pair_start("r2_busy_on_load");
  if (!PROGRESSIVE_EN) fail("r2_busy_on_load needs the progressive sequencer");
  m = pair_bank();

  pair_commit_set(pair_set(pair_high(), DefaultBudgets, DefaultBudgets), 2,
                  "pair (2, high) at rest");
  ticks(4);
  pair_walk(1'b1, 1'b0, steps);
  pair_expect_steps(steps, pair_steps(2), "walk up at count 2");
  pair_expect_effective(2, pair_high(), "bank ON at (2, high)");

  tight = pair_set(pair_low(), pair_budgets(PairTightBudget, PairTightBudget),
                   pair_budgets(PairTightBudget, PairTightBudget));
  pair_write(tight, 6);
  pair_commit(pair_done(), "pair (6, low) with the bank held ON", when);
  if (!available_o[m]) fail("r2_busy_on_load: the bank left ON at the commit");
  if (sub_clocks_on(PairRow) != ProgressiveMap[PairRow].sub_count) begin
    fail($sformatf("r2_busy_on_load: %0d sub-clocks on after the load, expected every one",
                   sub_clocks_on(PairRow)));
  end
  pair_expect_effective(6, pair_low(), "pair loaded idle on under constant demand");
  if (model.sequencer[m].position != 6) begin
    fail($sformatf("r2_busy_on_load: the model holds position %0d after the load",
                   model.sequencer[m].position));
  end

  set_access(PairNeighbour, 1'b1);
  wait_available(PairNeighbour, 200);
  pair_clear_telemetry();
  pair_walk(1'b0, 1'b1, steps);
  pair_expect_steps(steps, pair_steps(6), "walk down at the pair loaded idle on");
  // The neighbour parks with the bank in domain 3, so its ramp there sums both
  // steps; the real-current checker covers that domain.
  pair_expect_ramps(1'b0, pair_low(), "walk down at the pair loaded idle on", 1'b0);
  ticks(6);
  pair_expect_effective(6, pair_low(), "bank at rest after the walk down");

  free_access(m);
  free_access(PairNeighbour);
  drain(2000);
  report_figures();
endtask

// ============================================================================
// r2_hint_after_load
// ============================================================================

// Design review finding F4. A commit of (2, 10) swaps in s with the bank at
// rest, so the bank loads the new pair at the end of s + 1. A hint in s + 2
// meets the cycle after the pair changed, and the bypass still takes it under
// the fit bit of the new pair: clk_en_o rises two cycles after the hint.
task automatic test_r2_hint_after_load();
  /*verilator no_inline_task*/
  bit [MaxModules-1:0] hinted;
  longint              request;
  longint              decision;
  longint              swap;
  longint              hint_cycle;
  longint              rise [MaxModules];
  bit                  accepted;
  int unsigned         m;
  pair_start("r2_hint_after_load");
  if (!PROGRESSIVE_EN || !PREEMPT_EN) begin
    fail("r2_hint_after_load needs the progressive sequencer and the preemptive path");
  end
  m = pair_bank();
  ticks(20);

  pair_write(pair_set(pair_high(), DefaultBudgets, DefaultBudgets), 2);
  commit_and_follow(request, decision, swap, accepted);
  if (!accepted) fail("r2_hint_after_load: the commit was rejected");
  if (cycle != swap + 1) begin
    fail($sformatf("r2_hint_after_load: commit followed to %0d, swap in %0d", cycle, swap));
  end
  if (!model.sequencer[m].pair_changed) begin
    fail($sformatf("r2_hint_after_load: the bank's pair did not change at the end of %0d",
                   cycle));
  end
  hinted    = '0;
  hinted[m] = 1'b1;
  hint_and_watch(hinted, "hint after a pair load", hint_cycle, rise);
  $display("  swap %0d, hint %0d, clk_en_o rise %0d", swap, hint_cycle, rise[m]);
  if (hint_cycle != swap + 2) begin
    fail($sformatf("r2_hint_after_load: hint in %0d, expected %0d", hint_cycle, swap + 2));
  end
  if (rise[m] != hint_cycle + 2) begin
    fail($sformatf("r2_hint_after_load: clk_en_o of bank %0d rose in %0d after a hint in %0d, expected %0d",
                   m, rise[m], hint_cycle, hint_cycle + 2));
  end
  pair_expect_effective(2, pair_high(), "pair loaded at rest before the hint");

  drain(2000);
  report_figures();
endtask

// ============================================================================
// prog_charge_cycle and prog_charge_window
// ============================================================================

// Design review cases C1 and C2. L2 bank 60 walks at a count of 2 with a
// weight of 10 in each of its domains, covering its last step of five
// sub-entries of 2. Domain 0 keeps its default budgets, or a window up budget
// of 20, and every other domain is opened to the field maxima so that only
// domain 0 decides. The bank's second OFF step switches sub-entry 0 alone,
// a real step of -2, while ONs of domain-0 modules are asked for around it.
localparam int unsigned ChargeRow      = 0;
localparam int unsigned ChargeDomain   = 0;
localparam int unsigned ChargeCount    = 2;
localparam int unsigned ChargeWeight   = 10;
localparam int unsigned ChargeUnit     = 2;
localparam int unsigned ChargeOpenStep = 255;
localparam int unsigned ChargeOpenSpan = 1023;

function automatic int unsigned charge_bank();
  /*verilator no_inline_task*/
  return prog_module(ChargeRow);
endfunction

// Bank at the case weight in all its domains, enabled in domain 0 and, when
// shared, in domain 1 too
function automatic domain_cfg_array_t charge_set(input int unsigned window_up, input bit shared);
  /*verilator no_inline_task*/
  domain_cfg_array_t cfg;
  cfg = reset_domains();
  for (int unsigned d = 0; d < NumDomains; d++) begin
    if (d != ChargeDomain) begin
      cfg[d].normal   = pair_budgets(ChargeOpenStep, ChargeOpenSpan);
      cfg[d].fallback = pair_budgets(ChargeOpenStep, ChargeOpenSpan);
    end
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == charge_bank()) begin
        cfg[d].entry[e].weight = weight_t'(ChargeWeight);
        cfg[d].entry[e].enable = (d == ChargeDomain) || (shared && d == 1);
      end
    end
  end
  cfg[ChargeDomain].normal.window_up = window_budget_t'(window_up);
  return cfg;
endfunction

// EFFECTIVE word of the bank once it has loaded the case pair
function automatic logic [31:0] charge_effective_word(input bit shared);
  /*verilator no_inline_task*/
  logic [31:0] value;
  int unsigned slot;
  value = '0;
  slot  = 0;
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == charge_bank() && slot < 4)
      begin
        value[5*slot+:5] = 5'(ChargeWeight);
        value[24+slot]   = (d == ChargeDomain) || (shared && d == 1);
        slot++;
      end
    end
  end
  value[23:20] = 4'(ChargeCount);
  return value;
endfunction

// Reset, case set committed, every module on the fast settings, and the bank
// at rest with the case pair
task automatic charge_setup(input string name, input int unsigned window_up, input bit shared);
  /*verilator no_inline_task*/
  sub_count_array_t counts;
  longint           when;
  if (SETUP != SetupDefault || !PROGRESSIVE_EN) begin
    fail($sformatf("%s needs the default configuration of the full build", name));
  end
  cycle_limit = cycle + 20000;
  stop_random_traffic();
  reset_for(3);
  ticks(20);

  counts            = ResetConfig.sub_count;
  counts[ChargeRow] = sub_count_t'(ChargeCount);
  apb_write_word(RegSubCount, count_word(counts));
  write_shadow_changes(charge_set(window_up, shared));
  pair_commit(pair_done(), name, when);

  // Idle threshold 4, residency 0, settle 1 and deglitch 0
  for (int unsigned m = 0; m < NumModules; m++) begin
    apb_write_word(RegModuleBase + 4 * m, {8'd0, 2'd0, 6'd1, 6'd0, 10'd4});
  end
  ticks(4);
  expect_read(RegEffective0 + 4 * ChargeRow, charge_effective_word(shared),
              $sformatf("%s: EFFECTIVE%0d", name, ChargeRow));

  // The checker must count each sub-entry of the bank at the default
  // per-sub-entry weight of the reset set.
  for (int unsigned d = 0; d < NumDomains; d++) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == charge_bank() &&
          real_current.unit_of(charge_bank(), d) != ChargeUnit) begin
        fail($sformatf("%s: real-current checker counts %0d per sub-entry of bank %0d in domain %0d, expected %0d",
                       name, real_current.unit_of(charge_bank(), d), charge_bank(), d,
                       ChargeUnit));
      end
    end
  end
endtask

// Walks the bank up, lets it park and returns once its first OFF step has
// lowered sub-entries 1 to 5. The return is just after the rising edge of
// that cycle, g + 1, before its inputs are driven, so demands set now start
// in g + 1. Returns g.
task automatic charge_first_off(input string name, output longint grant);
  /*verilator no_inline_task*/
  int unsigned m;
  int unsigned last;
  int unsigned now;
  longint      start;
  m = charge_bank();
  set_access(m, 1'b1);
  tick();
  wait_available(m, 200);
  set_access(m, 1'b0);
  if (sub_clocks_on(ChargeRow) != int'(ProgressiveMap[ChargeRow].sub_count)) begin
    fail($sformatf("%s: bank available with %0d sub-entries on", name, sub_clocks_on(ChargeRow)));
  end
  last  = sub_clocks_on(ChargeRow);
  start = cycle;
  forever begin
    @(posedge clk_i);
    #1;
    now = sub_clocks_on(ChargeRow);
    if (now != last) break;
    if (cycle > start + 200) fail($sformatf("%s: the bank did not step down", name));
  end
  if (now != 1 || !sub_clk_en_o[ChargeRow][0]) begin
    fail($sformatf("%s: first OFF step left %0d sub-entries on, expected sub-entry 0 alone", name,
                   now));
  end
  grant = cycle;
  $display("  %s: first OFF step granted in %0d, sub-entries 1 to 5 fell in %0d", name, grant,
           grant + 1);
endtask

// Runs until the bank is off and every demanded module has been available,
// dropping each demand once its module is available. Prints the real steps of
// domain 0 and returns the largest step and the largest rise over 1 to 8
// cycles.
task automatic charge_follow(input string name, input bit [MaxModules-1:0] demanded,
                             input longint grant, output int worst_step, output int worst_window);
  /*verilator no_inline_task*/
  bit [MaxModules-1:0] seen;
  longint              bank_off;
  int                  window;
  string               text;
  seen         = '0;
  bank_off     = -1;
  worst_step   = 0;
  worst_window = 0;
  while (bank_off < 0 || seen != demanded) begin
    tick();
    window = 0;
    for (int unsigned i = 0; i < WindowLength; i++) begin
      window += real_current.history[ChargeDomain][i];
      if (window > worst_window) worst_window = window;
    end
    if (real_current.history[ChargeDomain][0] > worst_step) begin
      worst_step = real_current.history[ChargeDomain][0];
    end
    text = "";
    for (int unsigned m = 0; m < NumModules; m++) begin
      if (demanded[m] && clk_en_o[m] && history_clk_en[1][m] == 1'b0) begin
        text = {text, $sformatf(" %0d on", m)};
      end
    end
    if (sub_clocks_on(ChargeRow) == 0 && bank_off < 0) begin
      bank_off = cycle;
      text     = {text, " sub-entry 0 off"};
    end
    if (text != "") begin
      $display("  %s: g + %0d:%s, real step of domain %0d is %0d", name, cycle - grant, text,
               ChargeDomain, real_current.history[ChargeDomain][0]);
    end
    for (int unsigned m = 0; m < NumModules; m++) begin
      if (demanded[m] && available_o[m]) begin
        seen[m] = 1'b1;
        set_access(m, 1'b0);
      end
    end
    if (cycle > grant + 300) fail($sformatf("%s: the demands or the bank did not finish", name));
  end
  $display("  %s: largest real step of domain %0d %0d, largest window %0d", name, ChargeDomain,
           worst_step, worst_window);
endtask

task automatic charge_finish(input bit [MaxModules-1:0] demanded);
  /*verilator no_inline_task*/
  for (int unsigned m = 0; m < NumModules; m++) if (demanded[m]) free_access(m);
  free_access(charge_bank());
  drain(2000);
endtask

// Case C1: ONs of 36, 37, 45, 48 and 59 (weights 6, 10, 10, 10 and 5) asked
// for in g + 1, beside the bank's second OFF step. A charge of -10 for that
// step would let S1 take 36, 37 and 45 with it, a real step of +24.
task automatic test_prog_charge_cycle();
  /*verilator no_inline_task*/
  bit [MaxModules-1:0] demanded;
  longint              grant;
  int                  worst_step;
  int                  worst_window;
  domain_cfg_array_t   cfg;
  budget_set_t         budget;
  charge_setup("prog_charge_cycle", DefaultBudgets.window_up, 1'b0);
  demanded = '0;
  demanded[ModItlb]     = 1'b1;
  demanded[ModL1i0]     = 1'b1;
  demanded[ModIrf0]     = 1'b1;
  demanded[ModIrf0 + 3] = 1'b1;
  demanded[ModPrefetch] = 1'b1;

  charge_first_off("prog_charge_cycle", grant);
  for (int unsigned m = 0; m < NumModules; m++) if (demanded[m]) set_access(m, 1'b1);
  charge_follow("prog_charge_cycle", demanded, grant, worst_step, worst_window);
  cfg    = charge_set(DefaultBudgets.window_up, 1'b0);
  budget = cfg[ChargeDomain].normal;
  if (worst_step > int'(budget.up)) begin
    fail($sformatf("prog_charge_cycle: real step %0d in domain %0d above the up budget %0d",
                   worst_step, ChargeDomain, budget.up));
  end
  charge_finish(demanded);
  report_figures();
endtask

// Case C2: ONs of 37, 45 and 48 asked for in g + 1, g + 2 and g + 3 with a
// window up budget of 20 in domain 0, first with the bank certain there and
// then with it also enabled in domain 1. Exact charges of -10, 0, +10 and +10
// keep every charged window at 20 while the real steps +8, +10 and +10 sum
// to 28.
task automatic charge_window_case(input bit shared);
  /*verilator no_inline_task*/
  bit [MaxModules-1:0] demanded;
  longint              grant;
  int                  worst_step;
  int                  worst_window;
  int unsigned         order [3];
  string               name;
  domain_cfg_array_t   cfg;
  budget_set_t         budget;
  name = shared ? "prog_charge_window, bank shared" : "prog_charge_window, bank certain";
  charge_setup(name, 20, shared);
  order    = '{ModL1i0, ModIrf0, ModIrf0 + 3};
  demanded = '0;
  for (int unsigned k = 0; k < 3; k++) demanded[order[k]] = 1'b1;

  charge_first_off(name, grant);
  set_access(order[0], 1'b1);
  tick();
  set_access(order[1], 1'b1);
  tick();
  set_access(order[2], 1'b1);
  charge_follow(name, demanded, grant, worst_step, worst_window);
  cfg    = charge_set(20, shared);
  budget = cfg[ChargeDomain].normal;
  if (worst_window > int'(budget.window_up)) begin
    fail($sformatf("%s: real current of domain %0d rose by %0d in one window, above the window up budget %0d",
                   name, ChargeDomain, worst_window, budget.window_up));
  end
  charge_finish(demanded);
endtask

task automatic test_prog_charge_window();
  /*verilator no_inline_task*/
  charge_window_case(1'b0);
  charge_window_case(1'b1);
  report_figures();
endtask
