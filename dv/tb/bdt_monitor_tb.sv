// ============================================================================
// bdt_monitor_tb.sv : unit testbench of one activity monitor
// ============================================================================

module bdt_monitor_tb
  import bdt_pkg::*;
;

  localparam int unsigned RunMax      = 3;
  localparam int unsigned ChatterMax  = 15;
  localparam int unsigned StuckMax    = 4095;
  localparam int unsigned CycleLimit  = 200000;
  localparam int unsigned RandomCycles = 40000;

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
  logic        [11:0] stuck_limit;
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

    if (!access) model_stuck_count = 0;
    else if (model_stuck_count < StuckMax) model_stuck_count++;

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
    case ($urandom_range(3, 0))
      0:       stuck_limit = '0;
      1:       stuck_limit = 12'($urandom_range(4095, 0));
      default: stuck_limit = 12'($urandom_range(40, 1));
    endcase
  endfunction

  // One phase of traffic: access in bursts, availability in runs, rare
  // reloads and flag clears
  task automatic random_phase(input int unsigned length);
    int unsigned access_left;
    int unsigned available_left;
    int unsigned burst_long;
    burst_long     = $urandom_range(60, 2);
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
  // Main
  // ==========================================================================

  initial begin
    rst_n         = 1'b0;
    cfg           = DefaultModuleCfg;
    chatter_limit = 4'd4;
    stuck_limit   = 12'd4095;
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
      default:       fail($sformatf("unknown test '%s'", test_name));
    endcase

    $display("  %0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
