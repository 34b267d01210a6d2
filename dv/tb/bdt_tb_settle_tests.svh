// ============================================================================
// bdt_tb_settle_tests.svh : settle writes while a module wakes
// ============================================================================

// Included inside module bdt_tb_top, after the queue tests.

// ============================================================================
// Helpers
// ============================================================================

typedef enum int {
  SettleActsInGrant,
  SettleActsWhileWaking
} settle_landing_e;

function automatic logic [31:0] settle_cfg_word(input int unsigned idle_threshold,
                                                input int unsigned residency,
                                                input int unsigned settle,
                                                input int unsigned deglitch);
  /*verilator no_inline_task*/
  return {8'd0, 2'(deglitch), 6'(settle), 6'(residency), 10'(idle_threshold)};
endfunction

function automatic int unsigned settle_cycles(input int unsigned settle);
  /*verilator no_inline_task*/
  return (settle == 0) ? 1 : settle;
endfunction

function automatic int settle_row_of(input int unsigned m);
  /*verilator no_inline_task*/
  if (!PROGRESSIVE_EN) return -1;
  for (int unsigned r = 0; r < NumProgressive; r++) begin
    if (int'(ProgressiveMap[r].module_id) == m && ProgressiveMap[r].sub_count >= 2) return r;
  end
  return -1;
endfunction

// Clock of a whole module, or every wired sub-clock of a progressive row
function automatic bit settle_clock_full(input int unsigned m, input int row);
  /*verilator no_inline_task*/
  if (row < 0) return clk_en_o[m] === 1'b1;
  for (int unsigned k = 0; k < int'(ProgressiveMap[row].sub_count); k++) begin
    if (sub_clk_en_o[row][k] !== 1'b1) return 1'b0;
  end
  return 1'b1;
endfunction

// First cycle with the clock full and the cycle in which available_o rises
task automatic settle_watch(input int unsigned m, input int row, input int unsigned limit,
                            output longint clock_on, output longint available_rise);
  /*verilator no_inline_task*/
  longint start;
  start    = cycle;
  clock_on = -1;
  while (available_o[m] !== 1'b1) begin
    if (cycle - start > limit) begin
      fail($sformatf("settle: module %0d not available %0d cycles after its wake", m, limit));
    end
    if (!settle_clock_full(m, row)) begin
      clock_on = -1;
    end else if (clock_on < 0) begin
      clock_on = cycle;
    end
    tick();
  end
  available_rise = cycle;
  if (clock_on < 0) fail($sformatf("settle: available_o[%0d] rose with the clock not full", m));
endtask

// Expected rise from the grant seen at the ports and the field in force in the
// grant cycle. The write acts from the cycle after its access phase.
task automatic settle_expect(input int unsigned m, input longint clock_on,
                             input longint available_rise, input longint write_access,
                             input int unsigned old_settle, input int unsigned new_settle,
                             input settle_landing_e landing, input string what);
  /*verilator no_inline_task*/
  longint      grant;
  longint      acts;
  longint      expected;
  int unsigned loaded;
  grant = clock_on - 1;
  acts  = write_access + 1;

  // The case means nothing if the write landed elsewhere
  if (landing == SettleActsInGrant && acts != grant) begin
    fail($sformatf("%s: the write acts from %0d, not in the grant cycle %0d", what, acts, grant));
  end
  if (landing == SettleActsWhileWaking &&
      (acts < grant + 1 || acts > grant + settle_cycles(old_settle))) begin
    fail($sformatf("%s: the write acts from %0d, outside WAKING %0d to %0d", what, acts,
                   grant + 1, grant + settle_cycles(old_settle)));
  end

  loaded   = settle_cycles((acts <= grant) ? new_settle : old_settle);
  expected = grant + 1 + loaded;
  $display("  %s: grant %0d, settle %0d to %0d acting from %0d, available_o[%0d] in %0d, expected %0d",
           what, grant, old_settle, new_settle, acts, m, available_rise, expected);
  if (available_rise != expected) begin
    fail($sformatf("%s: available_o[%0d] rose in %0d, expected %0d = %0d + 1 + %0d", what, m,
                   available_rise, expected, grant, loaded));
  end
endtask

// Module back to OFF, then the settle of the case written and in force
task automatic settle_prepare(input int unsigned m, input int unsigned settle);
  /*verilator no_inline_task*/
  set_access(m, 1'b0);
  wait_off(m, 600);
  apb_write_word(RegModuleBase + 4 * m, settle_cfg_word(8, 0, settle, 0));
  ticks(4);
  if (clk_en_o[m] !== 1'b0) fail($sformatf("settle: module %0d woke before its case", m));
endtask

// ============================================================================
// settle_waking
// ============================================================================

// A whole module wakes from a quiet block, so S2 grants it in a + 2 after
// access_i rises in a. The write's access phase is placed at a + 2 + offset,
// so it acts in the grant cycle (offset -1) or while WAKING (offset 0 or 1).
task automatic settle_whole_case(input int unsigned m, input int unsigned old_settle,
                                 input int unsigned new_settle, input int offset,
                                 input settle_landing_e landing, input string what);
  /*verilator no_inline_task*/
  longint clock_on;
  longint available_rise;
  longint write_access;
  settle_prepare(m, old_settle);

  set_access(m, 1'b1);
  fork
    begin
      tick();
      settle_watch(m, -1, 200, clock_on, available_rise);
    end
    begin
      ticks(1 + offset);
      apb_write_word(RegModuleBase + 4 * m, settle_cfg_word(8, 0, new_settle, 0));
      write_access = cycle;
    end
  join

  settle_expect(m, clock_on, available_rise, write_access, old_settle, new_settle, landing, what);
  ticks(3);
  set_access(m, 1'b0);
endtask

task automatic test_settle_waking();
  /*verilator no_inline_task*/
  int unsigned m;
  m           = 4;
  cycle_limit = 20000;
  reset_for(3);
  ticks(30);

  settle_whole_case(m, 3, 20, 1, SettleActsWhileWaking, "raised while WAKING");
  settle_whole_case(m, 20, 2, 1, SettleActsWhileWaking, "lowered while WAKING");
  settle_whole_case(m, 0, 20, 0, SettleActsWhileWaking, "raised from 0 while WAKING");
  settle_whole_case(m, 2, 6, -1, SettleActsInGrant, "raised in the grant cycle");

  drain(2000);
  report_figures();
endtask

// ============================================================================
// settle_progressive
// ============================================================================

// The write follows the grant of the last step, seen as every wired sub-clock
// high in g + 1, so its access phase is g + 3.
task automatic settle_progressive_case(input int unsigned m, input int row,
                                       input int unsigned old_settle,
                                       input int unsigned new_settle, input string what);
  /*verilator no_inline_task*/
  longint clock_on;
  longint available_rise;
  longint write_access;
  longint start;
  settle_prepare(m, old_settle);

  set_access(m, 1'b1);
  tick();
  start = cycle;
  while (!settle_clock_full(m, row)) begin
    if (cycle - start > 200) fail($sformatf("%s: module %0d did not walk up", what, m));
    if (available_o[m] === 1'b1) fail($sformatf("%s: module %0d available mid-walk", what, m));
    tick();
  end
  fork
    settle_watch(m, row, 200, clock_on, available_rise);
    begin
      apb_write_word(RegModuleBase + 4 * m, settle_cfg_word(8, 0, new_settle, 0));
      write_access = cycle;
    end
  join

  settle_expect(m, clock_on, available_rise, write_access, old_settle, new_settle,
                SettleActsWhileWaking, what);
  ticks(3);
  set_access(m, 1'b0);
endtask

task automatic test_settle_progressive();
  /*verilator no_inline_task*/
  int unsigned m;
  int          row;
  m   = ModL2Bank0;
  row = settle_row_of(m);
  if (row < 0) fail($sformatf("settle_progressive needs module %0d sequenced", m));
  cycle_limit = 20000;
  reset_for(3);
  ticks(30);

  settle_progressive_case(m, row, 5, 20, "raised after the last step");
  settle_progressive_case(m, row, 20, 2, "lowered after the last step");

  drain(2000);
  report_figures();
endtask
