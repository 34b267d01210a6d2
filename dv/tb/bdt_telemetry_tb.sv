// ============================================================================
// bdt_telemetry_tb.sv : unit testbench of the telemetry counters
// ============================================================================

module bdt_telemetry_tb
  import bdt_pkg::*;
#(
  parameter int unsigned COUNT_WIDTH = 6
);

  localparam int unsigned NumDomains   = MaxDomains;
  localparam int unsigned CountFull    = (1 << COUNT_WIDTH) - 1;
  localparam int unsigned RampLimit    = MaxEntries * 31;
  localparam int unsigned CycleLimit   = 200000;
  localparam int unsigned RandomCycles = 40000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                                               clk;
  logic                                               rst_n;
  logic      [NumDomains-1:0][EntryIdWidth:0]         denied;
  sum_t      [NumDomains-1:0]                         step_upper;
  sum_t      [NumDomains-1:0]                         step_lower;
  throttle_e [NumDomains-1:0]                         throttle;
  logic                                               clear;
  logic      [NumDomains-1:0][COUNT_WIDTH-1:0]        denied_count;
  logic      [NumDomains-1:0][COUNT_WIDTH-1:0]        throttle_count;
  logic      [NumDomains-1:0][SumWidth-1:0]           ramp_up;
  logic      [NumDomains-1:0][SumWidth-1:0]           ramp_down;

  bdt_telemetry #(
    .NUM_DOMAINS(NumDomains),
    .COUNT_WIDTH(COUNT_WIDTH)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .denied_i        (denied),
    .step_upper_i    (step_upper),
    .step_lower_i    (step_lower),
    .throttle_i      (throttle),
    .clear_i         (clear),
    .denied_count_o  (denied_count),
    .throttle_count_o(throttle_count),
    .ramp_up_o       (ramp_up),
    .ramp_down_o     (ramp_down)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // A throttle or step event of cycle t is taken into its counter at the end
  // of t + 1. Denied counts come registered from the admission queues and
  // are taken in at the end of the cycle they are presented. A clear in
  // cycle a empties every counter at the end of a and drops the events not
  // yet taken in.
  int unsigned model_denied       [NumDomains];
  int unsigned model_throttle     [NumDomains];
  int unsigned model_up           [NumDomains];
  int unsigned model_down         [NumDomains];
  bit          last_throttled     [NumDomains];
  int          last_upper         [NumDomains];
  int          last_lower         [NumDomains];

  // Saturation events seen by the model: a sum landing exactly on all ones,
  // a sum past it, and an event while already full
  int unsigned hits_exact;
  int unsigned hits_over;
  int unsigned hits_held;
  int unsigned clears_at_saturation;

  function automatic void model_reset();
    for (int unsigned d = 0; d < NumDomains; d++) begin
      model_denied[d]   = 0;
      model_throttle[d] = 0;
      model_up[d]       = 0;
      model_down[d]     = 0;
      last_throttled[d] = 1'b0;
      last_upper[d]     = 0;
      last_lower[d]     = 0;
    end
  endfunction

  function automatic int unsigned saturating(input int unsigned count, input int unsigned amount);
    if (amount == 0) return count;
    if (count == CountFull) begin
      hits_held++;
      return count;
    end
    if (count + amount == CountFull) hits_exact++;
    if (count + amount > CountFull) begin
      hits_over++;
      return CountFull;
    end
    return count + amount;
  endfunction

  // True when some counter would reach all ones at the end of this cycle
  function automatic bit saturates_now();
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (model_denied[d] != CountFull && model_denied[d] + int'(denied[d]) >= CountFull) begin
        return 1'b1;
      end
      if (model_throttle[d] != CountFull && last_throttled[d] &&
          model_throttle[d] + 1 == CountFull) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void model_step();
    if (clear && saturates_now()) clears_at_saturation++;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (clear) begin
        model_denied[d]   = 0;
        model_throttle[d] = 0;
        model_up[d]       = 0;
        model_down[d]     = 0;
      end else begin
        model_denied[d]   = saturating(model_denied[d], int'(denied[d]));
        model_throttle[d] = saturating(model_throttle[d], last_throttled[d] ? 1 : 0);
        if (last_upper[d] > 0 && last_upper[d] > int'(model_up[d])) model_up[d] = last_upper[d];
        if (last_lower[d] < 0 && -last_lower[d] > int'(model_down[d])) begin
          model_down[d] = -last_lower[d];
        end
      end
      last_throttled[d] = (throttle[d] != ThrottleNone);
      last_upper[d]     = int'(step_upper[d]);
      last_lower[d]     = int'(step_lower[d]);
    end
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
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (denied_count[d] !== COUNT_WIDTH'(model_denied[d])) begin
        fail($sformatf("DENIED of domain %0d is %0d, expected %0d", d, denied_count[d],
                       model_denied[d]));
      end
      if (throttle_count[d] !== COUNT_WIDTH'(model_throttle[d])) begin
        fail($sformatf("THROTTLE of domain %0d is %0d, expected %0d", d, throttle_count[d],
                       model_throttle[d]));
      end
      if (ramp_up[d] !== SumWidth'(model_up[d])) begin
        fail($sformatf("RAMP_UP of domain %0d is %0d, expected %0d", d, ramp_up[d], model_up[d]));
      end
      if (ramp_down[d] !== SumWidth'(model_down[d])) begin
        fail($sformatf("RAMP_DOWN of domain %0d is %0d, expected %0d", d, ramp_down[d],
                       model_down[d]));
      end
    end
  endfunction

  // Inputs change after the falling edge; the outputs are compared once they
  // settle, then the model takes the rising edge.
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
    denied     = '0;
    step_upper = '0;
    step_lower = '0;
    clear      = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) throttle[d] = ThrottleNone;
  endfunction

  function automatic throttle_e random_throttle();
    case ($urandom_range(2, 0))
      0:       return ThrottleNone;
      1:       return ThrottleLight;
      default: return ThrottleHeavy;
    endcase
  endfunction

  function automatic sum_t random_step();
    return sum_t'(int'($urandom_range(2 * RampLimit, 0)) - int'(RampLimit));
  endfunction

  // Steps of one domain: none in three cycles of four, otherwise an exact
  // step or a range with the lower step below the upper one
  function automatic void random_steps(output sum_t upper, output sum_t lower);
    sum_t first;
    sum_t second;
    upper = '0;
    lower = '0;
    if ($urandom_range(3, 0) == 0) begin
      first  = random_step();
      second = ($urandom_range(1, 0) == 0) ? first : random_step();
      upper  = (first > second) ? first : second;
      lower  = (first > second) ? second : first;
    end
  endfunction

  // Every counter of every domain equals its expected value, read directly
  function automatic void expect_counts(input int unsigned denied_value,
                                        input int unsigned throttle_value, input string what);
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (denied_count[d] !== COUNT_WIDTH'(denied_value)) begin
        fail($sformatf("%s: DENIED of domain %0d is %0d, expected %0d", what, d, denied_count[d],
                       denied_value));
      end
      if (throttle_count[d] !== COUNT_WIDTH'(throttle_value)) begin
        fail($sformatf("%s: THROTTLE of domain %0d is %0d, expected %0d", what, d,
                       throttle_count[d], throttle_value));
      end
    end
  endfunction

  // ==========================================================================
  // saturation
  // ==========================================================================

  // Domain d is denied (d mod 12) + 1 entries in every cycle, so some counts
  // land exactly on all ones and others step past it. Every domain is
  // throttled in every cycle, and the ramp inputs swing to the largest legal
  // step both ways.
  task automatic test_saturation();
    longint first;
    quiet_inputs();
    first = cycle;
    while (cycle < first + 2 * CountFull + 8) begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        denied[d]   = (EntryIdWidth + 1)'((d % MaxEntries) + 1);
        throttle[d] = (d % 2 == 0) ? ThrottleHeavy : ThrottleLight;
        step_upper[d] = (cycle % 2 == 0) ? sum_t'(RampLimit) : -sum_t'(RampLimit);
        step_lower[d] = step_upper[d];
      end
      tick();
    end
    expect_counts(CountFull, CountFull, "after saturation");
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (ramp_up[d] !== SumWidth'(RampLimit) || ramp_down[d] !== SumWidth'(RampLimit)) begin
        fail($sformatf("ramp peaks of domain %0d are %0d and %0d, expected %0d", d, ramp_up[d],
                       ramp_down[d], RampLimit));
      end
    end

    // Held at all ones with events still arriving, then with none
    repeat (100) begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        denied[d]   = (EntryIdWidth + 1)'($urandom_range(MaxEntries, 0));
        throttle[d] = random_throttle();
      end
      tick();
      expect_counts(CountFull, CountFull, "held at saturation");
    end
    quiet_inputs();
    repeat (10) tick();
    expect_counts(CountFull, CountFull, "held without events");
    if (hits_exact == 0 || hits_over == 0 || hits_held == 0) begin
      fail($sformatf("saturation cases not reached: exact %0d, past %0d, held %0d", hits_exact,
                     hits_over, hits_held));
    end
    $display("  every counter of %0d domains held at %0d: %0d exact landings, %0d past, %0d held",
             NumDomains, CountFull, hits_exact, hits_over, hits_held);
  endtask

  // ==========================================================================
  // clear_at_saturation
  // ==========================================================================

  // A clear in cycle a reads zero in a + 1 and the events of a in a + 2,
  // whether the counters were about to saturate, already full, or taking an
  // ordinary increment in a. The denied count of the scan in a arrives from
  // the queue's register in a + 1.
  task automatic clear_case(input int unsigned amount, input int unsigned run,
                            input string what);
    quiet_inputs();
    clear = 1'b1;
    tick();
    clear = 1'b0;
    tick();
    for (int unsigned d = 0; d < NumDomains; d++) throttle[d] = ThrottleHeavy;
    for (int unsigned i = 0; i < run; i++) begin
      tick();
      for (int unsigned d = 0; d < NumDomains; d++) denied[d] = (EntryIdWidth + 1)'(amount);
    end
    clear = 1'b1;
    tick();
    clear = 1'b0;
    quiet_inputs();
    for (int unsigned d = 0; d < NumDomains; d++) denied[d] = (EntryIdWidth + 1)'(1);
    expect_counts(0, 0, {what, ", cycle after the clear"});
    tick();
    quiet_inputs();
    expect_counts(1, 1, {what, ", events of the clear cycle"});
    tick();
    expect_counts(1, 1, {what, ", no later events"});
    $display("  clear %s: zero, then the events of the clear cycle", what);
  endtask

  task automatic test_clear_at_saturation();
    int unsigned clears_so_far;

    // Throttle counts reach all ones at the end of cycle first + CountFull, so
    // the clear lands on the saturating edge of every throttle counter.
    clears_so_far = clears_at_saturation;
    clear_case(0, CountFull, "on the saturating edge of THROTTLE");
    if (clears_at_saturation == clears_so_far) begin
      fail("the clear missed the saturating edge of THROTTLE");
    end

    // One entry denied per cycle: DENIED saturates with THROTTLE
    clears_so_far = clears_at_saturation;
    clear_case(1, CountFull, "on the saturating edge of DENIED and THROTTLE");
    if (clears_at_saturation == clears_so_far) begin
      fail("the clear missed the saturating edge of DENIED");
    end

    // Twelve entries per cycle: DENIED steps past all ones on the edge of the
    // clear
    clears_so_far = clears_at_saturation;
    clear_case(MaxEntries, (CountFull + MaxEntries - 1) / MaxEntries, "on an edge past all ones");
    if (clears_at_saturation == clears_so_far) begin
      fail("the clear missed the edge past all ones");
    end

    clear_case(MaxEntries, CountFull + 20, "when already full");
    clear_case(3, 4, "with an increment in flight");
    clear_case(0, 0, "with nothing counted");
  endtask

  // ==========================================================================
  // random
  // ==========================================================================

  task automatic test_random();
    int unsigned denied_max [NumDomains];
    int unsigned throttle_share [NumDomains];
    while (cycle < RandomCycles) begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        denied_max[d]     = ($urandom_range(3, 0) == 0) ? MaxEntries : $urandom_range(3, 0);
        throttle_share[d] = $urandom_range(100, 0);
      end
      if ($urandom_range(9, 0) == 0) reset_for($urandom_range(3, 1));
      repeat ($urandom_range(400, 50)) begin
        for (int unsigned d = 0; d < NumDomains; d++) begin
          denied[d]   = (EntryIdWidth + 1)'($urandom_range(denied_max[d], 0));
          throttle[d] = ($urandom_range(99, 0) < throttle_share[d]) ? random_throttle()
                                                                     : ThrottleNone;
          random_steps(step_upper[d], step_lower[d]);
        end
        clear = ($urandom_range(199, 0) == 0);
        tick();
      end
    end
    if (hits_exact == 0 || hits_over == 0 || hits_held == 0 || clears_at_saturation == 0) begin
      fail($sformatf("cases not reached: exact %0d, past %0d, held %0d, clears at saturation %0d",
                     hits_exact, hits_over, hits_held, clears_at_saturation));
    end
    $display("  %0d exact landings on all ones, %0d past, %0d held, %0d clears at saturation",
             hits_exact, hits_over, hits_held, clears_at_saturation);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_n                = 1'b0;
    cycle                = 0;
    hits_exact           = 0;
    hits_over            = 0;
    hits_held            = 0;
    clears_at_saturation = 0;
    quiet_inputs();

    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("telemetry bench, COUNT_WIDTH %0d, test %s, seed %0d", COUNT_WIDTH, test_name, seed);

    model_reset();
    @(negedge clk);
    reset_for(3);

    case (test_name)
      "saturation":          test_saturation();
      "clear_at_saturation": test_clear_at_saturation();
      "random":              test_random();
      default:               fail($sformatf("unknown test '%s'", test_name));
    endcase

    $display("  %0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
