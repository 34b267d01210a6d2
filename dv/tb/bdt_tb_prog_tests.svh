// ============================================================================
// bdt_tb_prog_tests.svh : progressive sequencer tests of the top-level testbench
// ============================================================================

// Included inside module bdt_tb_top, after the other tests.

// ============================================================================
// Helpers
// ============================================================================

// Steps of one walk: the sub-entry count with the sequencer, 1 without it
function automatic int unsigned prog_steps(input int unsigned row);
  /*verilator no_inline_task*/
  int unsigned count;
  count = int'(ProgressiveMap[row].sub_count);
  return (PROGRESSIVE_EN && count >= 2) ? count : 1;
endfunction

function automatic int unsigned prog_module(input int unsigned row);
  /*verilator no_inline_task*/
  return int'(ProgressiveMap[row].module_id);
endfunction

// Position from the ports: sub-entries on, or the clock enable of a whole module
function automatic int unsigned prog_position(input int unsigned row);
  /*verilator no_inline_task*/
  int unsigned position;
  if (prog_steps(row) == 1) return clk_en_o[prog_module(row)] ? 1 : 0;
  position = 0;
  for (int unsigned k = 0; k < prog_steps(row); k++) if (sub_clk_en_o[row][k]) position++;
  return position;
endfunction

function automatic int unsigned prog_settle(input int unsigned m);
  /*verilator no_inline_task*/
  return (setup_cfg.module_cfg[m].settle == 0) ? 1 : int'(setup_cfg.module_cfg[m].settle);
endfunction

function automatic int unsigned prog_threshold(input int unsigned m);
  /*verilator no_inline_task*/
  int unsigned threshold;
  threshold = int'(setup_cfg.module_cfg[m].idle_threshold);
  return (threshold < IdleMin) ? IdleMin : threshold;
endfunction

function automatic string prog_wake_name(input bit use_hint);
  /*verilator no_inline_task*/
  if (use_hint) return "hint";
  return "demand";
endfunction

function automatic longint prog_max(input longint a, input longint b);
  /*verilator no_inline_task*/
  return (a > b) ? a : b;
endfunction

// ============================================================================
// Step log of one watched row
// ============================================================================

int unsigned prog_row_watched;
int unsigned prog_last_position;
bit          prog_last_available;
longint      prog_up      [$];
longint      prog_down    [$];
longint      prog_avail_up[$];
longint      prog_avail_dn[$];

function automatic void prog_watch(input int unsigned row);
  /*verilator no_inline_task*/
  prog_row_watched    = row;
  prog_last_position  = prog_position(row);
  prog_last_available = available_o[prog_module(row)];
  prog_up.delete();
  prog_down.delete();
  prog_avail_up.delete();
  prog_avail_dn.delete();
endfunction

task automatic prog_tick();
  /*verilator no_inline_task*/
  int unsigned position;
  bit          available;
  tick();
  position  = prog_position(prog_row_watched);
  available = available_o[prog_module(prog_row_watched)];
  if (position > prog_last_position) prog_up.push_back(cycle);
  if (position < prog_last_position) prog_down.push_back(cycle);
  if (available && !prog_last_available) prog_avail_up.push_back(cycle);
  if (!available && prog_last_available) prog_avail_dn.push_back(cycle);
  prog_last_position  = position;
  prog_last_available = available;
endtask

function automatic int unsigned prog_count_after(input longint edges[$], input longint from);
  /*verilator no_inline_task*/
  int unsigned count;
  count = 0;
  foreach (edges[i]) if (edges[i] > from) count++;
  return count;
endfunction

// Situation of the old step in cycle t, from the model: 0 registered in req(t) and
// not in flight, 1 in flight, 2 neither while walking, 3 no walk in progress.
localparam int unsigned ProgRegistered = 0;
localparam int unsigned ProgInFlight   = 1;
localparam int unsigned ProgBetween    = 2;
localparam int unsigned ProgNoWalk     = 3;

function automatic int unsigned prog_situation(input bit walking, input bit registered,
                                               input bit in_flight);
  /*verilator no_inline_task*/
  if (!walking) return ProgNoWalk;
  if (in_flight) return ProgInFlight;
  if (registered) return ProgRegistered;
  return ProgBetween;
endfunction

// The model's registered state of the coming cycle: walking up with a sub-entry off
function automatic bit prog_walking_up(input int unsigned m);
  /*verilator no_inline_task*/
  if (model.sequencer[m] == null) return 1'b0;
  return model.sequencer[m].state == GateWaking &&
         model.sequencer[m].position < model.sequencer[m].sub_count;
endfunction

function automatic bit prog_walking_down(input int unsigned m);
  /*verilator no_inline_task*/
  if (model.sequencer[m] == null) return model.state[m] == GateParking;
  return model.sequencer[m].state == GateParking;
endfunction

task automatic prog_wait_off(input int unsigned row, input int unsigned limit);
  /*verilator no_inline_task*/
  longint start;
  start = cycle;
  while (prog_position(row) != 0 || available_o[prog_module(row)]) begin
    if (cycle - start > limit) begin
      fail($sformatf("module %0d still has %0d sub-entries on after %0d cycles", prog_module(row),
                     prog_position(row), limit));
    end
    prog_tick();
  end
endtask

task automatic prog_wait_available(input int unsigned row, input int unsigned limit);
  /*verilator no_inline_task*/
  longint start;
  start = cycle;
  while (available_o[prog_module(row)] !== 1'b1) begin
    if (cycle - start > limit) begin
      fail($sformatf("module %0d not available after %0d cycles (%0d sub-entries on)",
                     prog_module(row), limit, prog_position(row)));
    end
    prog_tick();
  end
endtask

// ============================================================================
// Tests
// ============================================================================

// ----------------------------------------------------------------------------
// prog_walk
// ----------------------------------------------------------------------------

// Rows in the mask wake together, by demand or by a one-cycle hint, stay available
// two cycles past available_o and then park. Every edge is compared with the
// earliest walk timing, which holds because nothing else is switching.
task automatic prog_walk_rows(input bit [MaxProgressive-1:0] rows, input bit use_hint);
  /*verilator no_inline_task*/
  longint      start;
  longint      first_grant [MaxProgressive];
  longint      rise        [MaxProgressive][MaxSubEntries];
  longint      fall        [MaxProgressive][MaxSubEntries];
  longint      avail_rise  [MaxProgressive];
  longint      avail_fall  [MaxProgressive];
  longint      last_wake   [MaxProgressive];
  longint      expiry;
  longint      expected;
  bit          released    [MaxProgressive];
  bit          busy;
  int unsigned m;
  int unsigned n;
  int unsigned index;

  for (int unsigned r = 0; r < NumProgressive; r++) begin
    released[r]   = 1'b0;
    avail_rise[r] = -1;
    avail_fall[r] = -1;
    for (int unsigned k = 0; k < MaxSubEntries; k++) begin
      rise[r][k] = -1;
      fall[r][k] = -1;
    end
  end

  // Wake
  for (int unsigned r = 0; r < NumProgressive; r++) begin
    if (!rows[r]) continue;
    m = prog_module(r);
    if (clk_en_o[m]) fail($sformatf("prog_walk: module %0d is not OFF at the start", m));
    if (use_hint) hint_value[m] = 1'b1;
    else set_access(m, 1'b1);
  end
  tick();
  start = cycle;
  for (int unsigned r = 0; r < NumProgressive; r++) begin
    if (!rows[r]) continue;
    m = prog_module(r);
    hint_value[m]  = 1'b0;
    last_wake[r]   = start;
    // A hint on a lone OFF module takes the bypass; demand passes deglitch and
    // the request register.
    first_grant[r] = use_hint ? start + 1 : start + int'(setup_cfg.module_cfg[m].deglitch) + 2;
  end

  // Walk up, release two cycles after available_o, walk down
  busy = 1'b1;
  while (busy) begin
    tick();
    if (cycle > start + 400) fail("prog_walk: the walks did not finish within 400 cycles");
    busy = 1'b0;
    for (int unsigned r = 0; r < NumProgressive; r++) begin
      if (!rows[r]) continue;
      m = prog_module(r);
      for (int unsigned k = 0; k < MaxSubEntries; k++) begin
        if (rise[r][k] < 0 && sub_clk_en_o[r][k]) rise[r][k] = cycle;
        if (rise[r][k] >= 0 && fall[r][k] < 0 && !sub_clk_en_o[r][k]) fall[r][k] = cycle;
      end
      if (avail_rise[r] < 0 && available_o[m]) avail_rise[r] = cycle;
      if (avail_rise[r] >= 0 && avail_fall[r] < 0 && !available_o[m]) avail_fall[r] = cycle;
      if (!use_hint && !released[r] && avail_rise[r] >= 0 && cycle >= avail_rise[r] + 2) begin
        set_access(m, 1'b0);
        free_access(m);
        released[r]  = 1'b1;
        last_wake[r] = cycle;
      end
      if (avail_fall[r] < 0 || clk_en_o[m]) busy = 1'b1;
    end
  end

  // Earliest walk timing
  for (int unsigned r = 0; r < NumProgressive; r++) begin
    if (!rows[r]) continue;
    m = prog_module(r);
    n = prog_steps(r);
    expiry = prog_max(last_wake[r] + prog_threshold(m),
                      avail_rise[r] + int'(setup_cfg.module_cfg[m].residency));
    $display("  row %0d module %0d (%0d steps, %s): first grant %0d, available %0d to %0d, idle expiry %0d",
             r, m, n, prog_wake_name(use_hint), first_grant[r], avail_rise[r],
             avail_fall[r], expiry);
    for (int unsigned k = 0; k < MaxSubEntries; k++) begin
      if (k >= int'(ProgressiveMap[r].sub_count)) begin
        if (rise[r][k] >= 0) fail($sformatf("prog_walk: sub_clk_en_o[%0d][%0d] above the count rose",
                                            r, k));
        continue;
      end
      index = (n == 1) ? 0 : k;
      expected = first_grant[r] + 1 + 3 * index;
      if (rise[r][k] != expected) begin
        fail($sformatf("prog_walk: sub_clk_en_o[%0d][%0d] rose in %0d, expected %0d", r, k,
                       rise[r][k], expected));
      end
      expected = expiry + 4 + 3 * (n - 1 - index);
      if (fall[r][k] != expected) begin
        fail($sformatf("prog_walk: sub_clk_en_o[%0d][%0d] fell in %0d, expected %0d", r, k,
                       fall[r][k], expected));
      end
    end
    expected = first_grant[r] + 3 * (n - 1) + 1 + prog_settle(m);
    if (avail_rise[r] != expected) begin
      fail($sformatf("prog_walk: available_o[%0d] rose in %0d, expected %0d", m, avail_rise[r],
                     expected));
    end
    if (avail_fall[r] != expiry + 1) begin
      fail($sformatf("prog_walk: available_o[%0d] fell in %0d, expected %0d", m, avail_fall[r],
                     expiry + 1));
    end
    if (rows == (1 << r) && !use_hint) begin
      figure($sformatf("walk_available_after_first_grant_row%0d", r),
             avail_rise[r] - first_grant[r], "cycles");
      figure($sformatf("walk_clock_off_after_idle_row%0d", r), fall[r][0] - expiry, "cycles");
    end
  end
endtask

task automatic test_prog_walk();
  /*verilator no_inline_task*/
  bit [MaxProgressive-1:0] all_rows;
  cycle_limit = 30000;
  reset_for(3);
  ticks(30);
  all_rows = '0;
  for (int unsigned r = 0; r < NumProgressive; r++) begin
    prog_walk_rows(MaxProgressive'(1) << r, 1'b0);
    ticks(20);
    all_rows[r] = 1'b1;
  end
  if (PREEMPT_EN) begin
    for (int unsigned r = 0; r < NumProgressive; r++) begin
      prog_walk_rows(MaxProgressive'(1) << r, 1'b1);
      ticks(20);
    end
  end
  // Whole-module weights of 12 do not let three walks share domain 13 at once.
  if (PROGRESSIVE_EN) begin
    prog_walk_rows(all_rows, 1'b0);
    ticks(20);
  end
  drain(2000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// l5_walk_back
// ----------------------------------------------------------------------------

// Design review case L5. The module parks from ON; its top sub-entry is switched
// off at the earliest cycle, and the next OFF is refused by the window-down budget
// of the tight domain for five S1 cycles. A wake in the middle of the refusal
// drops that OFF. The module then walks back up through WAKING: the top
// sub-entry returns in w + 4 and available_o rises S cycles later. Without the
// sequencer the module is OFF when the wake comes and wakes through its latch.
task automatic l5_case(input int unsigned row, input bit use_hint);
  /*verilator no_inline_task*/
  int unsigned m;
  int unsigned n;
  int unsigned settle;
  longint      last_high;
  longint      expiry;
  longint      first_off;
  longint      wake;
  longint      top_back;
  longint      expected_available;
  m      = prog_module(row);
  n      = prog_steps(row);
  settle = prog_settle(m);

  set_access(m, 1'b1);
  tick();
  wait_available(m, 200);
  tick();
  set_access(m, 1'b0);
  last_high = cycle;
  expiry    = last_high + prog_threshold(m);
  prog_watch(row);

  while (prog_down.size() == 0) begin
    if (cycle > expiry + 20) fail("l5: the first OFF step did not come");
    prog_tick();
  end
  first_off = prog_down[0];
  if (first_off != expiry + 4) begin
    fail($sformatf("l5: module %0d switched sub-entry %0d off in %0d, expected %0d", m, n - 1,
                   first_off, expiry + 4));
  end

  // The next OFF is registered in first_off + 1 and would switch in first_off + 3
  // if S1 accepted it at once.
  wake = first_off + 4;
  while (cycle < wake - 1) prog_tick();
  if (n > 1 && prog_position(row) != n - 1) begin
    fail($sformatf("l5: module %0d has %0d sub-entries on in %0d; the second OFF was not refused",
                   m, prog_position(row), cycle));
  end
  if (use_hint) hint_value[m] = 1'b1;
  else set_access(m, 1'b1);
  prog_tick();
  hint_value[m] = 1'b0;
  prog_wait_available(row, 200);

  if (n > 1) begin
    top_back           = wake + 4;
    expected_available = top_back + settle;
  end else begin
    top_back           = wake + 3;
    expected_available = top_back + settle;
  end
  $display("  module %0d (%0d steps, %s): first OFF %0d, wake %0d, OFF steps %0d, ON steps %0d (last %0d, expected %0d), available %0d (expected %0d)",
           m, n, prog_wake_name(use_hint), first_off, wake, prog_down.size(), prog_up.size(),
           prog_up[$], top_back, prog_avail_up[$], expected_available);
  if (prog_down.size() != 1) begin
    fail($sformatf("l5: module %0d stepped down %0d times; only the first OFF may complete", m,
                   prog_down.size()));
  end
  if (prog_up.size() != 1 || prog_up[0] != top_back) begin
    fail($sformatf("l5: module %0d did not switch its top sub-entry back on in %0d", m,
                   top_back));
  end
  if (prog_avail_up.size() != 1 || prog_avail_up[0] != expected_available) begin
    fail($sformatf("l5: available_o[%0d] rose in %0d, expected %0d, the settle time after the last sub-entry",
                   m, prog_avail_up[$], expected_available));
  end
  if (prog_position(row) != n) fail("l5: module available with a sub-entry off");

  ticks(2);
  set_access(m, 1'b0);
  prog_wait_off(row, 400);
  ticks(12);
endtask

task automatic test_l5_walk_back();
  /*verilator no_inline_task*/
  int unsigned rows [2];
  if (setup != SetupProg) fail("l5_walk_back needs the progressive configuration");
  cycle_limit = 20000;
  reset_for(3);
  ticks(30);
  // Vector register file (four sub-entries, domain 9) and L2 bank 60 (six, domain 1)
  rows = '{4, 0};
  foreach (rows[i]) begin
    l5_case(rows[i], 1'b0);
    if (PREEMPT_EN) l5_case(rows[i], 1'b1);
  end
  drain(2000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// prog_reversal_on
// ----------------------------------------------------------------------------

// A one-cycle or longer demand wakes the module, and idle expiry comes in cycle
// t = a0 + j + T while it walks up, for every j until the walk is complete. Once
// park holds in t, at most one more sub-entry may switch on, in t + 1 or t + 2
// (the step in flight or registered and accepted in t), and none after that. The
// first OFF step comes in t + 4 at the earliest. Every sub-entry that was
// switched on is switched off again, and available_o is high only with every
// sub-entry on.
task automatic reversal_on_case(input int unsigned row, input int unsigned j,
                                inout int unsigned situations [4]);
  /*verilator no_inline_task*/
  int unsigned m;
  int unsigned n;
  int unsigned reached;
  int unsigned situation;
  longint      start;
  longint      expiry;
  longint      first_step;
  bit          walking;
  bit          registered;
  m = prog_module(row);
  n = prog_steps(row);

  prog_watch(row);
  set_access(m, 1'b1);
  prog_tick();
  start = cycle;
  while (cycle < start + j) prog_tick();
  set_access(m, 1'b0);
  expiry     = start + j + prog_threshold(m);
  first_step = start + int'(setup_cfg.module_cfg[m].deglitch) + 3;
  while (cycle < expiry - 1) prog_tick();

  // Model view of the coming cycle t: walking up, step registered, step in flight
  walking    = prog_walking_up(m);
  registered = model.req[m].valid && model.req[m].dir == DirOn;
  prog_tick();
  situation = prog_situation(walking, registered, model.in_flight[m]);
  situations[situation]++;

  prog_wait_off(row, 600);
  for (int unsigned i = 0; i < 12; i++) prog_tick();

  reached = prog_up.size();
  if (prog_up.size() == 0 || prog_up[0] != first_step) begin
    fail($sformatf("reversal_on: module %0d first step in %0d, expected %0d", m,
                   (prog_up.size() == 0) ? -1 : prog_up[0], first_step));
  end
  if (prog_count_after(prog_up, expiry) > 1 ||
      (prog_count_after(prog_up, expiry) == 1 && prog_up[$] > expiry + 2)) begin
    fail($sformatf("reversal_on: module %0d switched a sub-entry on in %0d, idle expiry was %0d",
                   m, prog_up[$], expiry));
  end
  if (prog_down.size() != reached) begin
    fail($sformatf("reversal_on: module %0d switched %0d sub-entries on and %0d off", m,
                   reached, prog_down.size()));
  end
  if (prog_down.size() != 0 && prog_down[0] < expiry + 4) begin
    fail($sformatf("reversal_on: module %0d first OFF step in %0d, idle expiry was %0d", m,
                   prog_down[0], expiry));
  end
  if (reached == n) begin
    if (prog_avail_up.size() != 1 || prog_avail_up[0] != prog_up[$] + prog_settle(m) ||
        prog_avail_dn.size() != 1 || prog_avail_dn[0] != prog_max(prog_avail_up[0], expiry) + 1) begin
      fail($sformatf("reversal_on: module %0d walk completed in %0d but available_o rose %0d times",
                     m, prog_up[$], prog_avail_up.size()));
    end
  end else if (prog_avail_up.size() != 0) begin
    fail($sformatf("reversal_on: available_o[%0d] rose with %0d of %0d sub-entries on", m,
                   reached, n));
  end
  if (trace) begin
    $display("  module %0d j %0d: idle expiry %0d, situation %0d, reached %0d of %0d", m, j,
             expiry, situation, reached, n);
  end
endtask

task automatic test_prog_reversal_on();
  /*verilator no_inline_task*/
  int unsigned situations [4];
  int unsigned m;
  int unsigned last_j;
  if (setup != SetupProg) fail("prog_reversal_on needs the progressive configuration");
  cycle_limit = 100000;
  reset_for(3);
  ticks(30);
  for (int unsigned r = 0; r < NumProgressive; r++) begin
    m = prog_module(r);
    if (setup_cfg.module_cfg[m].residency != 0) fail("prog_reversal_on needs a residency of 0");
    situations = '{0, 0, 0, 0};
    last_j = 3 * (prog_steps(r) - 1) + prog_settle(m) + 3;
    for (int unsigned j = 0; j <= last_j; j++) reversal_on_case(r, j, situations);
    $display("  row %0d module %0d: %0d cases, idle expiry with the ON step registered %0d, in flight %0d, between steps %0d, no walk %0d",
             r, m, last_j + 1, situations[ProgRegistered], situations[ProgInFlight],
             situations[ProgBetween], situations[ProgNoWalk]);
    figure($sformatf("reversal_on_cases_row%0d", r), last_j + 1, "");
    if (PROGRESSIVE_EN && (situations[ProgRegistered] == 0 || situations[ProgInFlight] == 0 ||
                           situations[ProgBetween] == 0)) begin
      fail($sformatf("prog_reversal_on: row %0d missed a situation of the old step", r));
    end
  end
  drain(2000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// prog_reversal_off
// ----------------------------------------------------------------------------

// The module is available and parks at idle expiry t; a wake (demand held until
// available, or a one-cycle hint) comes in w = t + j, for every j until the
// module was already OFF when the wake came. After w at most one more sub-entry
// may switch off, in w + 1 or w + 2, and the next step is an ON step. A held
// demand brings the module back to available with every sub-entry on. A
// one-cycle hint reloads the decay counter once, so the module may park again
// before its walk back up is complete and then ends OFF.
task automatic reversal_off_case(input int unsigned row, input int unsigned j,
                                 input bit use_hint, inout int unsigned situations [4],
                                 output bit off_at_wake);
  /*verilator no_inline_task*/
  int unsigned m;
  int unsigned n;
  int unsigned situation;
  int unsigned position;
  longint      last_high;
  longint      expiry;
  longint      wake;
  int unsigned quiet;
  int unsigned edges;
  longint      next_step;
  bit          next_up;
  bit          walking;
  bit          registered;
  m = prog_module(row);
  n = prog_steps(row);

  set_access(m, 1'b1);
  tick();
  wait_available(m, 300);
  tick();
  set_access(m, 1'b0);
  last_high = cycle;
  expiry    = last_high + prog_threshold(m);
  wake      = expiry + j;
  prog_watch(row);
  while (cycle < wake - 1) prog_tick();

  walking    = prog_walking_down(m);
  registered = model.req[m].valid && model.req[m].dir == DirOff;
  if (use_hint) hint_value[m] = 1'b1;
  else set_access(m, 1'b1);
  prog_tick();
  hint_value[m] = 1'b0;
  situation = prog_situation(walking, registered, model.in_flight[m]);
  situations[situation]++;
  position    = prog_position(row);
  off_at_wake = (position == 0);

  // Until available, or OFF and quiet for 16 cycles
  quiet = 0;
  while (!available_o[m] && quiet < 16) begin
    if (cycle > wake + 600) begin
      fail($sformatf("reversal_off: module %0d neither available nor OFF 600 cycles after the wake",
                     m));
    end
    edges = prog_up.size() + prog_down.size();
    prog_tick();
    if (prog_position(row) == 0 && prog_up.size() + prog_down.size() == edges) quiet++;
    else quiet = 0;
  end
  if (!use_hint && !available_o[m]) begin
    fail($sformatf("reversal_off: module %0d went OFF under a held demand", m));
  end

  // At most one step down completes after the wake, and the walk then turns.
  next_step = -1;
  next_up   = 1'b0;
  foreach (prog_up[i]) begin
    if (prog_up[i] > wake + 2 && (next_step < 0 || prog_up[i] < next_step)) begin
      next_step = prog_up[i];
      next_up   = 1'b1;
    end
  end
  foreach (prog_down[i]) begin
    if (prog_down[i] > wake + 2 && (next_step < 0 || prog_down[i] < next_step)) begin
      next_step = prog_down[i];
      next_up   = 1'b0;
    end
  end
  if (prog_count_after(prog_down, wake) - prog_count_after(prog_down, wake + 2) > 1 ||
      (next_step >= 0 && !next_up)) begin
    fail($sformatf("reversal_off: module %0d kept stepping down after the wake in %0d", m, wake));
  end
  if (!available_o[m]) begin
    if (trace) begin
      $display("  module %0d j %0d hint: wake %0d, parked again and ended OFF after %0d ON steps",
               m, j, wake, prog_up.size());
    end
  end else if (prog_up.size() != prog_down.size() || prog_position(row) != n) begin
    fail($sformatf("reversal_off: module %0d available after %0d OFF and %0d ON steps", m,
                   prog_down.size(), prog_up.size()));
  end
  if (j == 0 && prog_avail_dn.size() != 0) begin
    fail($sformatf("reversal_off: module %0d parked although the wake came with idle expiry", m));
  end
  if (j > 0 && prog_down.size() == 0 &&
      (prog_avail_up.size() != 1 || prog_avail_up[0] > wake + 2)) begin
    fail($sformatf("reversal_off: module %0d with every sub-entry on was not back to ON by %0d",
                   m, wake + 2));
  end
  if (available_o[m] && prog_up.size() != 0 &&
      prog_avail_up[$] != prog_up[$] + prog_settle(m)) begin
    fail($sformatf("reversal_off: available_o[%0d] rose in %0d, the last sub-entry in %0d", m,
                   prog_avail_up[$], prog_up[$]));
  end
  if (trace) begin
    $display("  module %0d j %0d %s: wake %0d, situation %0d, %0d on at the wake, %0d steps back",
             m, j, prog_wake_name(use_hint), wake, situation, position, prog_up.size());
  end

  tick();
  set_access(m, 1'b0);
  prog_wait_off(row, 600);
  ticks(12);
endtask

task automatic test_prog_reversal_off();
  /*verilator no_inline_task*/
  int unsigned situations [4];
  int unsigned m;
  int unsigned cases;
  bit          off_at_wake;
  if (setup != SetupProg) fail("prog_reversal_off needs the progressive configuration");
  cycle_limit = 200000;
  reset_for(3);
  ticks(30);
  for (int unsigned r = 0; r < NumProgressive; r++) begin
    m = prog_module(r);
    for (int unsigned kind = 0; kind < 2; kind++) begin
      if (kind == 1 && !PREEMPT_EN) continue;
      situations = '{0, 0, 0, 0};
      cases = 0;
      off_at_wake = 1'b0;
      for (int unsigned j = 0; !off_at_wake; j++) begin
        if (j > 8 * prog_steps(r) + 24) fail("prog_reversal_off: the module never reached OFF");
        reversal_off_case(r, j, kind == 1, situations, off_at_wake);
        cases++;
      end
      $display("  row %0d module %0d %s: %0d cases, wake with the OFF step registered %0d, in flight %0d, between steps %0d, no walk %0d",
               r, m, prog_wake_name(kind == 1), cases, situations[ProgRegistered],
               situations[ProgInFlight], situations[ProgBetween], situations[ProgNoWalk]);
      figure($sformatf("reversal_off_cases_row%0d_%s", r, prog_wake_name(kind == 1)), cases,
             "");
      if (situations[ProgRegistered] == 0 || situations[ProgInFlight] == 0 ||
          situations[ProgBetween] == 0) begin
        fail($sformatf("prog_reversal_off: row %0d missed a situation of the old step", r));
      end
    end
  end
  drain(2000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// l5_commit_count
// ----------------------------------------------------------------------------

// Design review case L5, second part. L2 bank 61 (row 1, six sub-clocks, domains
// that admit every step at once) is ON when a commit lowers its count to 3. It
// is idle on after the swap, takes the new count with every sub-clock still
// on, and walks down in three steps, the last switching sub-clocks 2 to 5
// together, and up again in three. A count of 1 committed in ON likewise
// leaves a walk down of a single step. A count of 6 committed while OFF acts
// on the next walk. In every cycle available_o is high only with every wired sub-clock
// on, and no sub-clock is on while clk_en_o is low. Without the sequencer the
// row is unused, its field reads zero and the bank gates whole. The commits
// come while nothing else requests, because the model does not hold admission.
localparam int unsigned ProgRegCtrl         = 'h004;
localparam int unsigned ProgRegStatus       = 'h008;
localparam int unsigned ProgRegCommitResult = 'h00C;
localparam int unsigned ProgRegSubCount     = 'h070;
localparam int unsigned ProgCommitRow       = 1;

// One transfer with every strobe set; read data and error are sampled in the
// access phase.
task automatic prog_apb(input bit write, input int unsigned address, input logic [31:0] data,
                        output logic [31:0] read_data, output bit error,
                        output longint access_cycle);
  paddr_i    = ApbAddrWidth'(address);
  pwrite_i   = write;
  pwdata_i   = write ? data : '0;
  pstrb_i    = '1;
  pprot_i    = '0;
  apb_select = 1'b1;
  apb_enable = 1'b0;
  tick();
  apb_enable = 1'b1;
  tick();
  access_cycle = cycle;
  #1;
  read_data  = prdata_o;
  error      = pslverr_o;
  apb_select = 1'b0;
  apb_enable = 1'b0;
  // The pins of this transfer must hold through the edge that ends its access
  // phase, so the next transfer starts in the following cycle.
  tick();
endtask

// Invariants of the watched row in the current cycle
function automatic void commit_row_check(input int unsigned row, input string what);
  /*verilator no_inline_task*/
  int unsigned m;
  int unsigned wired;
  m     = prog_module(row);
  wired = int'(ProgressiveMap[row].sub_count);
  for (int unsigned k = 0; k < wired; k++) begin
    if (available_o[m] && !sub_clk_en_o[row][k]) begin
      fail($sformatf("%s: available_o[%0d] high with sub-clock %0d off in %0d", what, m, k, cycle));
    end
    if (!clk_en_o[m] && sub_clk_en_o[row][k]) begin
      fail($sformatf("%s: sub-clock %0d of module %0d on with clk_en_o low in %0d", what, k, m,
                     cycle));
    end
  end
endfunction

// Writes the count of one row, keeping the reset counts of the others, and
// commits. Nothing may be pending from the commit request to the swap, because
// the model does not hold admission. Returns the swap cycle.
task automatic commit_count(input int unsigned row, input int unsigned count, output longint swap);
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [31:0] read_data;
  bit          error;
  longint      access_cycle;
  longint      decision;
  value = '0;
  for (int unsigned r = 0; r < NumProgressive; r++) begin
    value[4*r +: 4] = (r == row) ? 4'(count) : 4'(ProgressiveMap[r].sub_count);
  end
  prog_apb(1'b1, ProgRegSubCount, value, read_data, error, access_cycle);
  if (error) fail($sformatf("l5_commit: SUB_COUNT write refused in %0d", access_cycle));
  prog_apb(1'b0, ProgRegSubCount, '0, read_data, error, access_cycle);
  if (PROGRESSIVE_EN && read_data[4*row +: 4] != 4'(count)) begin
    fail($sformatf("l5_commit: SUB_COUNT reads %h after writing %h", read_data, value));
  end
  if (!PROGRESSIVE_EN && read_data != '0) begin
    fail($sformatf("l5_commit: SUB_COUNT reads %h without the sequencer", read_data));
  end

  prog_apb(1'b1, ProgRegCtrl, 32'h1, read_data, error, access_cycle);
  if (error) fail($sformatf("l5_commit: commit request refused in %0d", access_cycle));
  decision = access_cycle + NumDomains + 2;
  while (cycle < decision + 1) begin
    if (model.req != '0 || model.adm.s2_busy()) begin
      fail($sformatf("l5_commit: a request is pending in %0d during the commit", cycle + 1));
    end
    commit_row_check(row, "l5_commit");
    tick();
  end
  // Nothing was accepted in the decision cycle, so the swap is its next cycle
  // and the sequencer sees the new count from the cycle after it.
  swap = decision + 1;
  if (PROGRESSIVE_EN) begin
    monitor.set_sub_count(row, count);
  end
  prog_apb(1'b0, ProgRegStatus, '0, read_data, error, access_cycle);
  if (read_data[1:0] != 2'b00) fail($sformatf("l5_commit: STATUS reads %h in %0d", read_data,
                                              access_cycle));
  prog_apb(1'b0, ProgRegCommitResult, '0, read_data, error, access_cycle);
  if (read_data[3:0] != 4'd1) fail($sformatf("l5_commit: COMMIT_RESULT reads %h in %0d",
                                             read_data, access_cycle));
  $display("  count %0d committed for row %0d: request %0d, swap %0d", count, row,
           decision - NumDomains - 2, swap);
endtask

// Cycles of the sub-clock edges of a row and of available_o
longint commit_rise [MaxSubEntries][$];
longint commit_fall [MaxSubEntries][$];
longint commit_avail[$];
bit     commit_sub_last [MaxSubEntries];
bit     commit_avail_last;

function automatic void commit_watch_clear(input int unsigned row);
  /*verilator no_inline_task*/
  for (int unsigned k = 0; k < MaxSubEntries; k++) begin
    commit_rise[k].delete();
    commit_fall[k].delete();
    commit_sub_last[k] = sub_clk_en_o[row][k];
  end
  commit_avail.delete();
  commit_avail_last = available_o[prog_module(row)];
endfunction

task automatic commit_tick(input int unsigned row);
  /*verilator no_inline_task*/
  tick();
  commit_row_check(row, "l5_commit");
  for (int unsigned k = 0; k < MaxSubEntries; k++) begin
    if (sub_clk_en_o[row][k] && !commit_sub_last[k]) commit_rise[k].push_back(cycle);
    if (!sub_clk_en_o[row][k] && commit_sub_last[k]) commit_fall[k].push_back(cycle);
    commit_sub_last[k] = sub_clk_en_o[row][k];
  end
  if (available_o[prog_module(row)] && !commit_avail_last) commit_avail.push_back(cycle);
  commit_avail_last = available_o[prog_module(row)];
endtask

// Step of each sub-clock in a walk of the given count
function automatic int unsigned commit_step_of(input int unsigned k, input int unsigned count);
  /*verilator no_inline_task*/
  return (k + 1 < count) ? k : count - 1;
endfunction

// Every wired sub-clock fell exactly once, at the earliest walk-down timing of
// the count from idle expiry; returns the number of distinct fall cycles.
function automatic int unsigned commit_check_falls(input int unsigned row, input int unsigned steps,
                                                   input longint expiry, input string what);
  /*verilator no_inline_task*/
  longint      expected;
  longint      cycles [$];
  int unsigned step;
  for (int unsigned k = 0; k < int'(ProgressiveMap[row].sub_count); k++) begin
    step     = commit_step_of(k, steps);
    expected = expiry + 4 + 3 * (steps - 1 - step);
    if (commit_fall[k].size() != 1 || commit_fall[k][0] != expected) begin
      fail($sformatf("%s: sub-clock %0d of module %0d fell %0d times, first in %0d, expected once in %0d (%0d steps)",
                     what, k, prog_module(row), commit_fall[k].size(),
                     (commit_fall[k].size() == 0) ? -1 : commit_fall[k][0], expected, steps));
    end
    if (commit_fall[k].size() != 0) begin
      bit known;
      known = 1'b0;
      foreach (cycles[i]) if (cycles[i] == commit_fall[k][0]) known = 1'b1;
      if (!known) cycles.push_back(commit_fall[k][0]);
    end
  end
  return cycles.size();
endfunction

// A demand wakes the row, is held to two cycles past available_o, and the row
// walks down. Every edge is compared with the earliest walk timing of the count
// in use. With a new count given, it is committed while the module is ON under
// the held demand, and the walk down uses the new count, which the module
// loads while idle on.
task automatic commit_walk(input int unsigned row, input int unsigned count,
                           input int unsigned new_count, input string what);
  /*verilator no_inline_task*/
  int unsigned m;
  int unsigned wired;
  int unsigned steps;
  int unsigned down_steps;
  longint      start;
  longint      first_grant;
  longint      release_cycle;
  longint      expiry;
  longint      expected;
  longint      swap;
  longint      avail_rise;
  m     = prog_module(row);
  wired = int'(ProgressiveMap[row].sub_count);
  steps = PROGRESSIVE_EN ? count : 1;

  commit_watch_clear(row);
  set_access(m, 1'b1);
  commit_tick(row);
  start       = cycle;
  first_grant = start + int'(setup_cfg.module_cfg[m].deglitch) + 2;
  while (!available_o[m]) begin
    commit_tick(row);
    if (cycle > start + 200) fail($sformatf("%s: module %0d not available", what, m));
  end
  commit_tick(row);
  commit_tick(row);

  for (int unsigned k = 0; k < wired; k++) begin
    expected = first_grant + 1 + 3 * commit_step_of(k, steps);
    if (commit_rise[k].size() != 1 || commit_rise[k][0] != expected) begin
      fail($sformatf("%s: sub-clock %0d of module %0d rose %0d times, first in %0d, expected once in %0d (%0d steps)",
                     what, k, m, commit_rise[k].size(),
                     (commit_rise[k].size() == 0) ? -1 : commit_rise[k][0], expected, steps));
    end
  end
  expected = first_grant + 3 * (steps - 1) + 1 + prog_settle(m);
  if (commit_avail.size() != 1 || commit_avail[0] != expected) begin
    fail($sformatf("%s: available_o[%0d] rose in %0d, expected %0d", what, m,
                   (commit_avail.size() == 0) ? -1 : commit_avail[0], expected));
  end
  avail_rise = commit_avail[0];

  if (new_count != 0) begin
    commit_count(row, new_count, swap);
    commit_tick(row);
    commit_tick(row);
    if (!available_o[m]) fail($sformatf("%s: module %0d left ON after the commit", what, m));
  end

  commit_watch_clear(row);
  release_cycle = cycle;
  set_access(m, 1'b0);
  free_access(m);
  while (clk_en_o[m] || available_o[m]) begin
    commit_tick(row);
    if (cycle > release_cycle + 200) fail($sformatf("%s: module %0d did not walk down", what, m));
  end
  expiry = prog_max(release_cycle + prog_threshold(m),
                    avail_rise + int'(setup_cfg.module_cfg[m].residency));
  down_steps = commit_check_falls(row, (PROGRESSIVE_EN && new_count != 0) ? new_count : steps,
                                  expiry, what);
  $display("  %s: %0d steps up, first grant %0d, available %0d, idle expiry %0d, %0d steps down, clock off %0d",
           what, steps, first_grant, avail_rise, expiry, down_steps, commit_fall[0][0]);
  if (new_count != 0) begin
    figure($sformatf("l5_commit_steps_down_after_count_%0d", new_count), down_steps,
           $sformatf("steps of the walk down after a count of %0d was committed in ON", new_count));
  end
  for (int unsigned i = 0; i < 8; i++) commit_tick(row);
endtask

task automatic test_l5_commit_count();
  /*verilator no_inline_task*/
  longint swap;
  if (setup != SetupProg) fail("l5_commit_count needs the progressive configuration");
  cycle_limit = 20000;
  reset_for(3);
  ticks(30);
  commit_walk(ProgCommitRow, 6, 3, "reset count 6, count 3 committed in ON");
  commit_walk(ProgCommitRow, 3, 1, "count 3, count 1 committed in ON");
  commit_walk(ProgCommitRow, 1, 0, "count 1");
  commit_count(ProgCommitRow, 6, swap);
  for (int unsigned i = 0; i < 4; i++) commit_tick(ProgCommitRow);
  commit_walk(ProgCommitRow, 6, 0, "count 6 committed while OFF");
  drain(2000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// prog_off_dropped_by_freeze
// ----------------------------------------------------------------------------

// L2 bank 63 parks from ON with every sub-entry on. S1 accepts its first OFF
// in t0, a hint wakes it in t0, and a heavy droop in domain 13 freezes S2 in
// t0 + 1, so the OFF is dropped. The module is in flight in t0 + 1 and stays in
// PARKING, then returns to ON in t0 + 3 with no sub-entry switched off.
localparam int unsigned FreezeModule = ModL2Bank0 + 3;
localparam int unsigned FreezeDomain = 13;

task automatic test_prog_off_dropped_by_freeze();
  /*verilator no_inline_task*/
  int unsigned m;
  int unsigned row;
  longint      start;
  longint      latency;
  longint      last_high;
  longint      t0;
  longint      back_on;
  if (setup != SetupDefault || !PROGRESSIVE_EN || !DROOP_EN || !PREEMPT_EN) begin
    fail("prog_off_dropped_by_freeze needs the full build and the default configuration");
  end
  cycle_limit = 5000;
  m   = FreezeModule;
  row = 3;
  if (prog_module(row) != m) fail("prog_off_dropped_by_freeze: row 3 is not L2 bank 63");
  reset_for(3);
  ticks(30);

  // Cycles from a heavy sensor level to throttle_o
  sensor_at(FreezeDomain, SensorFixed, HeavyCode);
  start = cycle + 1;
  while (throttle_o[FreezeDomain] == ThrottleNone) begin
    tick();
    if (cycle > start + 20) fail("prog_off_dropped_by_freeze: no throttle from the heavy level");
  end
  latency = cycle - start;
  sensor_at(FreezeDomain, SensorHealthy, SensorNominal);
  while (throttle_o[FreezeDomain] != ThrottleNone) begin
    tick();
    if (cycle > start + 400) fail("prog_off_dropped_by_freeze: the throttle was not released");
  end
  ticks(20);

  // Walk up and park: S1 scans the first OFF in t0 = idle expiry + 2.
  hold_until_available(m, 2, last_high);
  t0 = last_high + prog_threshold(m) + 2;
  while (cycle < t0 - latency - 1) tick();
  sensor_at(FreezeDomain, SensorFixed, HeavyCode);
  while (cycle < t0 - 1) tick();

  // The model holds the registered state of t0: the engine's freeze is still
  // clear for S1, and the droop loop's freeze output of t0 reaches S2 in t0 + 1.
  if (!(model.sequencer[m].state == GateParking && model.sequencer[m].position == 6 &&
        model.req[m].valid && model.req[m].dir == DirOff && model.freeze_of(FreezeDomain) &&
        model.adm.bypass_open(FreezeDomain))) begin
    fail($sformatf("prog_off_dropped_by_freeze: cycle %0d is not a first OFF scan with the freeze arriving for S2 (state %s, position %0d, freeze %b)",
                   t0, model.sequencer[m].state.name(), model.sequencer[m].position,
                   model.freeze_of(FreezeDomain)));
  end
  hint_value[m] = 1'b1;
  tick();
  hint_value[m] = 1'b0;
  for (int unsigned k = 0; k < monitor.member_count[m]; k++) begin
    if (!model.adm.accepted(m, monitor.member_domain[m][k])) begin
      fail($sformatf("prog_off_dropped_by_freeze: domain %0d did not accept the OFF in %0d",
                     monitor.member_domain[m][k], t0));
    end
  end
  sensor_at(FreezeDomain, SensorHealthy, SensorNominal);

  back_on = -1;
  while (cycle < t0 + 12) begin
    tick();
    if (prog_position(row) != 6) begin
      fail($sformatf("prog_off_dropped_by_freeze: %0d sub-entries on in %0d", prog_position(row),
                     cycle));
    end
    if (back_on < 0 && available_o[m]) back_on = cycle;
  end
  $display("  OFF accepted and hint in %0d, S2 frozen in %0d (throttle latency %0d): available again in %0d (expected %0d)",
           t0, t0 + 1, latency, back_on, t0 + 3);
  figure("off_dropped_back_on", back_on - t0, "cycles from the accepted OFF to available_o");
  if (back_on != t0 + 3) fail($sformatf("prog_off_dropped_by_freeze: available_o[%0d] rose in %0d, expected %0d",
                                        m, back_on, t0 + 3));
  sensors_healthy();
  drain(2000);
  report_figures();
endtask
