// ============================================================================
// bdt_preempt_tb.sv : unit testbench of the preemptive wake path
// ============================================================================

module bdt_preempt_tb
  import bdt_pkg::*;
;

  localparam int unsigned NumModules   = 8;
  localparam int unsigned StuckRun     = 257;
  localparam int unsigned CycleLimit   = 400000;
  localparam int unsigned RandomCycles = 100000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                  clk;
  logic                  rst_n;
  logic [NumModules-1:0] hint_in;
  logic [NumModules-1:0] flag_clear;
  logic [NumModules-1:0] hint_out;
  logic [NumModules-1:0] flag;

  bdt_preempt #(
    .NUM_MODULES(NumModules)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .hint_i      (hint_in),
    .flag_clear_i(flag_clear),
    .hint_o      (hint_out),
    .flag_o      (flag)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // A hint high for more than 256 consecutive cycles is stuck. The flag is
  // set at the end of the 257th high cycle, masks the hint from the next
  // cycle and stays set until a clear in a cycle where the hint is not stuck.
  int unsigned model_run  [NumModules];
  bit          model_flag [NumModules];
  int unsigned flags_set;
  int unsigned flags_cleared;
  int unsigned clears_refused;

  function automatic void model_reset();
    for (int unsigned m = 0; m < NumModules; m++) begin
      model_run[m]  = 0;
      model_flag[m] = 1'b0;
    end
  endfunction

  function automatic void model_step();
    bit stuck;
    for (int unsigned m = 0; m < NumModules; m++) begin
      model_run[m] = hint_in[m] ? model_run[m] + 1 : 0;
      stuck        = (model_run[m] >= StuckRun);
      if (stuck && !model_flag[m]) flags_set++;
      if (model_flag[m] && flag_clear[m]) begin
        if (stuck) clears_refused++;
        else flags_cleared++;
      end
      model_flag[m] = stuck || (model_flag[m] && !flag_clear[m]);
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
    bit expected_hint;
    for (int unsigned m = 0; m < NumModules; m++) begin
      expected_hint = hint_in[m] && !model_flag[m];
      if (flag[m] !== model_flag[m]) begin
        fail($sformatf("module %0d: flag_o %b, expected %b (hint high for %0d cycles)", m,
                       flag[m], model_flag[m], model_run[m] + (hint_in[m] ? 1 : 0)));
      end
      if (hint_out[m] !== expected_hint) begin
        fail($sformatf("module %0d: hint_o %b, expected %b (hint_i %b, flag %b)", m, hint_out[m],
                       expected_hint, hint_in[m], model_flag[m]));
      end
    end
  endfunction

  // The caller sets hint_i and flag_clear_i after the falling edge. The
  // outputs are compared, and the model takes the rising edge. The reset is
  // asynchronous, so the model also clears as soon as it is asserted.
  task automatic tick();
    #1;
    if (!rst_n) model_reset();
    compare();
    @(posedge clk);
    if (rst_n) model_step();
    @(negedge clk);
    cycle++;
    if (cycle > CycleLimit) fail("watchdog");
  endtask

  task automatic reset_for(input int unsigned count);
    rst_n = 1'b0;
    repeat (count) tick();
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Directed runs
  // ==========================================================================

  // One module holds its hint high for length cycles and then drops it.
  // The flag must rise exactly after the 257th high cycle and never before.
  task automatic run_of(input int unsigned m, input int unsigned length, input int unsigned gap);
    hint_in[m] = 1'b1;
    for (int unsigned i = 1; i <= length; i++) begin
      #1;
      if (flag[m] !== 1'b0 && i <= StuckRun) fail($sformatf("module %0d: flag before the 257th cycle", m));
      if (hint_out[m] !== 1'b1 && i <= StuckRun) fail($sformatf("module %0d: hint masked in high cycle %0d", m, i));
      if (i == StuckRun + 1 && flag[m] !== 1'b1) fail($sformatf("module %0d: no flag after 257 high cycles", m));
      tick();
    end
    hint_in[m] = 1'b0;
    repeat (gap) tick();
    if (flag[m] !== (length >= StuckRun)) begin
      fail($sformatf("module %0d: flag %b after a run of %0d cycles", m, flag[m], length));
    end
  endtask

  task automatic clear_flag(input int unsigned m);
    flag_clear[m] = 1'b1;
    tick();
    flag_clear[m] = 1'b0;
  endtask

  task automatic test_stuck_run();
    int unsigned lengths[8] = '{1, 255, 256, 257, 258, 300, 256, 257};
    int unsigned gaps[8]    = '{1, 1, 3, 1, 2, 5, 1, 1};

    // Runs from the first cycle after reset and after low gaps of one cycle
    // and more, each followed by a clear
    for (int unsigned m = 0; m < NumModules; m++) begin
      reset_for(2);
      if (m % 2 == 1) repeat (m) tick();
      foreach (lengths[i]) begin
        run_of(m, lengths[i], gaps[i]);
        if (flag[m]) clear_flag(m);
        tick();
        if (flag[m] !== 1'b0) fail($sformatf("module %0d: flag not cleared", m));
      end
    end

    // A clear while the hint is still stuck is refused, and a clear after
    // it drops is taken
    reset_for(2);
    hint_in[0] = 1'b1;
    repeat (StuckRun + 10) tick();
    clear_flag(0);
    if (flag[0] !== 1'b1) fail("flag cleared while the hint was still stuck");
    hint_in[0] = 1'b0;
    tick();
    clear_flag(0);
    if (flag[0] !== 1'b0) fail("flag not cleared after the hint dropped");

    // Every module stuck at once, with their runs offset by one cycle
    reset_for(2);
    for (int unsigned m = 0; m < NumModules; m++) begin
      hint_in[m] = 1'b1;
      tick();
    end
    repeat (StuckRun) tick();
    if (flag !== '1) fail($sformatf("flags %b after every hint stuck", flag));
    hint_in = '0;
    tick();
    flag_clear = '1;
    tick();
    flag_clear = '0;
    tick();
    if (flag !== '0) fail($sformatf("flags %b after a clear of all", flag));
  endtask

  // ==========================================================================
  // Random stimulus
  // ==========================================================================

  // Hints in bursts whose lengths straddle a stuck run, clears at random
  task automatic test_random();
    int unsigned left [NumModules];
    int unsigned clear_per_mille;
    left = '{default: 0};
    while (cycle < RandomCycles) begin
      if ($urandom_range(199, 0) == 0) reset_for($urandom_range(3, 1));
      clear_per_mille = ($urandom_range(3, 0) == 0) ? 300 : 5;
      repeat ($urandom_range(2000, 200)) begin
        for (int unsigned m = 0; m < NumModules; m++) begin
          if (left[m] == 0) begin
            hint_in[m] = !hint_in[m];
            if (!hint_in[m]) left[m] = $urandom_range(8, 1);
            else if ($urandom_range(2, 0) == 0) left[m] = $urandom_range(StuckRun + 2, StuckRun - 2);
            else left[m] = $urandom_range(400, 1);
          end
          left[m]--;
          flag_clear[m] = ($urandom_range(999, 0) < clear_per_mille);
        end
        tick();
      end
    end
    $display("FIGURE flags_set %0d", flags_set);
    $display("FIGURE flags_cleared %0d", flags_cleared);
    $display("FIGURE clears_refused %0d", clears_refused);
    if (flags_set == 0 || flags_cleared == 0 || clears_refused == 0) begin
      fail("a flag was never set, cleared or kept by a refused clear");
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_n          = 1'b0;
    hint_in        = '0;
    flag_clear     = '0;
    cycle          = 0;
    flags_set      = 0;
    flags_cleared  = 0;
    clears_refused = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("preemptive wake path bench, test %s, seed %0d", test_name, seed);

    model_reset();
    @(negedge clk);
    reset_for(3);

    case (test_name)
      "stuck_run": test_stuck_run();
      "random":    test_random();
      default:     fail($sformatf("unknown test '%s'", test_name));
    endcase

    $display("  %0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
