// ============================================================================
// bdt_monitor_tb.sv : unit testbench of one activity monitor
// ============================================================================

module bdt_monitor_tb
  import bdt_pkg::*;
;

  localparam int unsigned RunMax       = 3;
  localparam int unsigned ChatterMax   = 15;
  localparam int unsigned StuckMax     = (1 << StuckLimitWidth) - 1;
  localparam int unsigned TickPeriod   = 1 << StuckTickWidth;
  localparam int unsigned CycleLimit   = 8000000;
  localparam int unsigned RandomCycles = 60000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic               clk;
  logic               rst_n;
  logic               access;
  logic               reload;
  logic               available;
  module_cfg_t        cfg;
  logic        [ 3:0] chatter_limit;
  stuck_limit_t       stuck_limit;
  logic               stuck_tick;
  logic               flag_clear;
  logic               demand;
  logic               idle;
  logic               chatter;
  logic               stuck;

  bdt_activity_monitor u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .access_i       (access),
    .reload_i       (reload),
    .available_i    (available),
    .cfg_i          (cfg),
    .chatter_limit_i(chatter_limit),
    .stuck_limit_i  (stuck_limit),
    .stuck_tick_i   (stuck_tick),
    .flag_clear_i   (flag_clear),
    .demand_o       (demand),
    .idle_o         (idle),
    .chatter_o      (chatter),
    .stuck_o        (stuck)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // State after the last rising edge, written from the rules of the
  // activity monitor in the interface specification
  int unsigned model_run;
  int unsigned model_decay;
  int unsigned model_residency;
  int unsigned model_chatter_count;
  int unsigned model_stuck_count;
  bit          model_chatter;
  bit          model_stuck;

  function automatic void model_reset();
    model_run           = 0;
    model_decay         = 0;
    model_residency     = 0;
    model_chatter_count = 0;
    model_stuck_count   = 0;
    model_chatter       = 1'b0;
    model_stuck         = 1'b0;
  endfunction

  function automatic bit model_flagged();
    return model_chatter || model_stuck;
  endfunction

  function automatic bit model_demand();
    return access && (model_run >= int'(cfg.deglitch));
  endfunction

  function automatic bit model_idle();
    return (model_decay == 0) && (model_residency == 0) && !model_flagged();
  endfunction

  // Thresholds below the minimum act as the minimum
  function automatic int unsigned threshold_of(input int unsigned value);
    return (value < IdleMin) ? IdleMin : value;
  endfunction

  function automatic void model_step();
    bit withdrawn;
    withdrawn = (model_run != 0) && !access && !available;

    if (access || reload) begin
      model_decay = threshold_of(int'(cfg.idle_threshold)) - 1;
    end else if (!model_flagged() && model_decay != 0) begin
      model_decay--;
    end

    if (!available) model_residency = int'(cfg.residency);
    else if (model_residency != 0) model_residency--;

    if (available) model_chatter_count = 0;
    else if (withdrawn && model_chatter_count < ChatterMax) model_chatter_count++;

    // Ticks seen while the line stays high, saturating
    if (!access) model_stuck_count = 0;
    else if (stuck_tick && model_stuck_count < StuckMax) model_stuck_count++;

    // A flag is set by the event that reaches the limit and wins over a clear
    model_chatter = (withdrawn && chatter_limit != 0 && model_chatter_count >= int'(chatter_limit))
                 || (model_chatter && !flag_clear);
    model_stuck   = (access && stuck_limit != 0 && model_stuck_count >= int'(stuck_limit))
                 || (model_stuck && !flag_clear);

    model_run = access ? ((model_run < RunMax) ? model_run + 1 : RunMax) : 0;
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================

  string       test_name;
  int unsigned seed;
  longint      cycle;

  function automatic void fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1, "test %s seed %0d failed", test_name, seed);
  endfunction

  function automatic void compare();
    if (demand !== model_demand()) fail($sformatf("demand_o %b, expected %b", demand, model_demand()));
    if (idle !== model_idle()) fail($sformatf("idle_o %b, expected %b", idle, model_idle()));
    if (chatter !== model_chatter) fail($sformatf("chatter_o %b, expected %b", chatter, model_chatter));
    if (stuck !== model_stuck) fail($sformatf("stuck_o %b, expected %b", stuck, model_stuck));
  endfunction

  // Inputs change after the falling edge; the outputs are compared once
  // they settle, then the model takes the rising edge. The reset is
  // asynchronous, so the model also clears as soon as it is asserted.
  task automatic tick();
    #1;
    if (!rst_n) model_reset();
    compare();
    @(posedge clk);
    if (!rst_n) model_reset();
    else model_step();
    @(negedge clk);
    cycle++;
    if (cycle > CycleLimit) fail("watchdog");
  endtask

  task automatic reset_for(input int unsigned count);
    rst_n = 1'b0;
    repeat (count) tick();
    rst_n = 1'b1;
  endtask

  function automatic void quiet_inputs();
    access     = 1'b0;
    reload     = 1'b0;
    available  = 1'b0;
    flag_clear = 1'b0;
    stuck_tick = 1'b0;
  endfunction

  // ==========================================================================
  // Stuck tick
  // ==========================================================================

  // The bench drives the tick itself. Random phases use a short period so that
  // every limit is reached, and the directed bounds use the prescaler's period
  // with a chosen phase.
  int unsigned tick_period;
  longint      tick_origin;

  function automatic void drive_tick();
    stuck_tick = ((cycle - tick_origin) % longint'(tick_period)) == 0;
  endfunction

  function automatic stuck_limit_t random_stuck_limit();
    case ($urandom_range(5, 0))
      0:       return '0;
      1:       return stuck_limit_t'(1);
      2:       return stuck_limit_t'(2);
      3:       return stuck_limit_t'(StuckMax);
      default: return stuck_limit_t'($urandom_range(20, 3));
    endcase
  endfunction

  // ==========================================================================
  // Random stimulus
  // ==========================================================================

  function automatic void random_config();
    case ($urandom_range(5, 0))
      0:       cfg.idle_threshold = idle_threshold_t'($urandom_range(IdleMin - 1, 0));
      1:       cfg.idle_threshold = idle_threshold_t'(IdleMin);
      2:       cfg.idle_threshold = '1;
      3:       cfg.idle_threshold = idle_threshold_t'($urandom_range(80, 20));
      default: cfg.idle_threshold = idle_threshold_t'($urandom_range(12, IdleMin + 1));
    endcase
    cfg.residency = ($urandom_range(7, 0) == 0) ? '1 : 6'($urandom_range(10, 0));
    cfg.settle    = 6'($urandom_range(63, 0));
    cfg.deglitch  = 2'($urandom_range(3, 0));
    chatter_limit = ($urandom_range(3, 0) == 0) ? 4'($urandom_range(15, 0))
                                                : 4'($urandom_range(4, 0));
    stuck_limit = random_stuck_limit();
    tick_period = ($urandom_range(3, 0) == 0) ? 1 : $urandom_range(8, 2);
    tick_origin = longint'($urandom_range(7, 0));
  endfunction

  // One phase of traffic: access in bursts, availability in runs, rare
  // reloads and flag clears
  task automatic random_phase(input int unsigned length);
    int unsigned access_left;
    int unsigned available_left;
    int unsigned burst_long;
    burst_long     = ($urandom_range(3, 0) == 0) ? $urandom_range(600, 100) : $urandom_range(60, 2);
    access_left    = 0;
    available_left = 0;
    repeat (length) begin
      if (access_left == 0) begin
        access      = !access;
        access_left = access ? $urandom_range(burst_long, 1) : $urandom_range(30, 1);
      end
      access_left--;
      if (available_left == 0) begin
        available      = !available;
        available_left = $urandom_range(40, 1);
      end
      available_left--;
      reload     = ($urandom_range(49, 0) == 0);
      flag_clear = ($urandom_range(99, 0) == 0);
      // Limit changed under a running count, lowered or raised
      if ($urandom_range(299, 0) == 0) stuck_limit = random_stuck_limit();
      drive_tick();
      tick();
    end
  endtask

  task automatic test_random();
    while (cycle < RandomCycles) begin
      random_config();
      if ($urandom_range(9, 0) == 0) begin
        reset_for($urandom_range(3, 1));
      end
      random_phase($urandom_range(600, 100));
    end
  endtask

  // ==========================================================================
  // Directed idle timing
  // ==========================================================================

  // With access last high in cycle a and available_o high from cycle v, idle
  // first holds in cycle a + T or v + R, whichever is later.
  task automatic check_idle_timing(input int unsigned threshold, input int unsigned residency);
    longint available_from;
    longint last_access;
    longint expected;
    quiet_inputs();
    cfg.idle_threshold = idle_threshold_t'(threshold);
    cfg.residency      = 6'(residency);
    repeat (2) tick();

    available      = 1'b1;
    access         = 1'b1;
    available_from = cycle;
    repeat (2) tick();
    last_access = cycle;
    tick();
    access = 1'b0;

    expected = last_access + threshold_of(threshold);
    if (available_from + residency > expected) expected = available_from + residency;
    while (idle !== 1'b1) begin
      if (cycle > expected) break;
      tick();
    end
    if (cycle != expected) begin
      fail($sformatf("idle first held in cycle %0d, expected %0d (T %0d, R %0d)", cycle, expected,
                     threshold, residency));
    end

    // Access or a reload restarts the count
    reload = 1'b1;
    tick();
    reload = 1'b0;
    if (idle !== 1'b0) fail("idle still held after a reload");
  endtask

  task automatic test_idle_timing();
    int unsigned thresholds[8] = '{0, 1, 3, 4, 5, 16, 100, 1023};
    int unsigned residencies[4] = '{0, 3, 20, 63};
    chatter_limit = '0;
    stuck_limit   = '0;
    cfg.deglitch  = 2'd1;
    cfg.settle    = 6'd4;
    foreach (thresholds[i]) begin
      foreach (residencies[j]) begin
        reset_for(2);
        check_idle_timing(thresholds[i], residencies[j]);
      end
    end
  endtask

  // ==========================================================================
  // Directed stuck bounds
  // ==========================================================================

  // Access rises in cycle r and the first tick comes p cycles later, so the
  // flag must first show in cycle r + (L - 1) x 4096 + p + 1. A line that falls
  // one cycle before that hit is never flagged; with p = 0 that line is high
  // for exactly (L - 1) x 4096 cycles, the lower bound.
  task automatic start_stuck_case(input int unsigned limit, input int unsigned phase,
                                  output longint rise);
    reset_for(2);
    quiet_inputs();
    chatter_limit = '0;
    stuck_limit   = stuck_limit_t'(limit);
    tick_period   = TickPeriod;
    rise          = cycle + 3;
    tick_origin   = rise + longint'(phase);
    while (cycle < rise) begin
      drive_tick();
      tick();
    end
  endtask

  task automatic hold_access(input longint length, input string what);
    access = 1'b1;
    repeat (length) begin
      drive_tick();
      tick();
      if (stuck !== 1'b0) fail($sformatf("%s: flagged after %0d cycles high", what, length));
    end
    access = 1'b0;
    repeat (2 * TickPeriod) begin
      drive_tick();
      tick();
      if (stuck !== 1'b0) fail($sformatf("%s: flagged after the line fell", what));
    end
  endtask

  task automatic check_stuck_bound(input int unsigned limit, input int unsigned phase);
    longint rise;
    longint expected;
    longint short_length;
    string  what;
    what         = $sformatf("stuck limit %0d, tick %0d cycles after the rise", limit, phase);
    expected     = longint'(limit - 1) * TickPeriod + phase + 1;
    short_length = expected - 1;

    // One cycle short of the hit
    if (short_length > 0) begin
      start_stuck_case(limit, phase, rise);
      hold_access(short_length, what);
    end

    // Held until flagged
    start_stuck_case(limit, phase, rise);
    expected += rise;
    access = 1'b1;
    do begin
      drive_tick();
      tick();
      if (cycle > expected) fail($sformatf("%s: not flagged by cycle %0d", what, expected));
    end while (stuck !== 1'b1);
    if (cycle != expected) begin
      fail($sformatf("%s: flagged in cycle %0d, expected %0d", what, cycle, expected));
    end

    // Sticky after the fall, cleared by software
    access = 1'b0;
    drive_tick();
    tick();
    if (stuck !== 1'b1) fail($sformatf("%s: flag dropped with the line", what));
    flag_clear = 1'b1;
    tick();
    flag_clear = 1'b0;
    if (stuck !== 1'b0) fail($sformatf("%s: flag not cleared", what));
    $display("  %s: flagged %0d cycles after the rise", what, expected - rise);
  endtask

  // A limit of 0 never flags. The count saturates, so a limit of 255 set under a
  // long line flags it in the next cycle, a clear while the line stays high
  // loses, and a limit lowered below a running count flags at once.
  task automatic check_stuck_limit_changes();
    longint rise;
    start_stuck_case(0, 0, rise);
    access = 1'b1;
    repeat ((StuckMax + 2) * TickPeriod) begin
      drive_tick();
      tick();
      if (stuck !== 1'b0) fail("stuck limit 0: flagged");
    end
    stuck_limit = stuck_limit_t'(StuckMax);
    drive_tick();
    tick();
    stuck_limit = '0;
    if (stuck !== 1'b1) fail("stuck limit 255 set under a saturated count: not flagged");
    flag_clear = 1'b1;
    drive_tick();
    tick();
    flag_clear = 1'b0;
    if (stuck !== 1'b0) fail("stuck limit back to 0: flag not cleared");

    start_stuck_case(200, 0, rise);
    access = 1'b1;
    repeat (4 * TickPeriod + 1) begin
      drive_tick();
      tick();
    end
    if (stuck !== 1'b0) fail("stuck limit 200: flagged after five ticks");
    stuck_limit = stuck_limit_t'(5);
    drive_tick();
    tick();
    if (stuck !== 1'b1) fail("stuck limit lowered to the count: not flagged in the next cycle");
    stuck_limit = stuck_limit_t'(3);
    flag_clear  = 1'b1;
    drive_tick();
    tick();
    flag_clear = 1'b0;
    if (stuck !== 1'b1) fail("stuck limit below the count: a clear won over the line");
    stuck_limit = stuck_limit_t'(6);
    flag_clear  = 1'b1;
    drive_tick();
    tick();
    flag_clear = 1'b0;
    if (stuck !== 1'b0) fail("stuck limit raised above the count: flag not cleared");
    access = 1'b0;
    tick();
    $display("  limit 0, saturation at 255 and changed limits as specified");
  endtask

  task automatic test_stuck_bounds();
    int unsigned moderate;
    int unsigned phases[4];
    moderate = $urandom_range(20, 3);
    phases = '{0, 1, $urandom_range(TickPeriod - 2, 2), TickPeriod - 1};
    foreach (phases[i]) begin
      check_stuck_bound(1, phases[i]);
      check_stuck_bound(2, phases[i]);
      check_stuck_bound(moderate, phases[i]);
    end
    check_stuck_bound(StuckMax, 0);
    check_stuck_bound(StuckMax, TickPeriod - 1);
    check_stuck_limit_changes();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_n         = 1'b0;
    cfg           = DefaultModuleCfg;
    chatter_limit = DefaultGlobalCfg.chatter_limit;
    stuck_limit   = DefaultGlobalCfg.stuck_limit;
    tick_period   = TickPeriod;
    tick_origin   = 0;
    cycle         = 0;
    quiet_inputs();

    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("activity monitor bench, test %s, seed %0d", test_name, seed);

    model_reset();
    @(negedge clk);
    reset_for(3);

    case (test_name)
      "random":      test_random();
      "idle_timing": test_idle_timing();
      "stuck_bounds": test_stuck_bounds();
      default:       fail($sformatf("unknown test '%s'", test_name));
    endcase

    $display("  %0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
