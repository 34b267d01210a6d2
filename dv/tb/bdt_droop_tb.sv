// ============================================================================
// bdt_droop_tb.sv : unit testbench of the droop loop
// ============================================================================

module bdt_droop_tb;

  import bdt_pkg::*;
  import bdt_droop_tb_pkg::*;
  import bdt_droop_tests_pkg::*;

  parameter int unsigned NUM_UNITS = 4;

  // ==========================================================================
  // Devices under test
  // ==========================================================================

  logic          clk;
  logic          rst_n;
  droop_cfg_t    cfg;
  sensor_code_t  code        [NUM_UNITS];
  logic          valid       [NUM_UNITS];
  logic          parity      [NUM_UNITS];
  logic          fault_clear [NUM_UNITS];
  throttle_e     throttle    [NUM_UNITS];
  logic          freeze      [NUM_UNITS];
  logic          fallback    [NUM_UNITS];
  sensor_fault_t fault       [NUM_UNITS];

  for (genvar u = 0; u < NUM_UNITS; u++) begin : gen_unit
    bdt_droop u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .code_i       (code[u]),
      .valid_i      (valid[u]),
      .parity_i     (parity[u]),
      .fault_clear_i(fault_clear[u]),
      .throttle_o   (throttle[u]),
      .freeze_o     (freeze[u]),
      .fallback_o   (fallback[u]),
      .fault_o      (fault[u])
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Cycle server
  // ==========================================================================

  // The tests run in a class and ask for each cycle here, so that their
  // tasks stay separate functions in the simulator instead of being inlined.
  bdt_droop_tests tests;

  function automatic void read_outputs(output droop_out_t outputs[MaxUnits]);
    for (int u = 0; u < MaxUnits; u++) begin
      outputs[u] = '{throttle: ThrottleNone, freeze: 1'b0, fallback: 1'b0, fault: '0};
    end
    for (int u = 0; u < int'(NUM_UNITS); u++) begin
      outputs[u].throttle = throttle[u];
      outputs[u].freeze   = freeze[u];
      outputs[u].fallback = fallback[u];
      outputs[u].fault    = fault[u];
    end
  endfunction

  function automatic void drive_inputs();
    bdt_droop_bench bench = tests.bench;
    cfg = bench.cfg;
    for (int u = 0; u < int'(NUM_UNITS); u++) begin
      valid[u]       = bench.drive_valid[u];
      code[u]        = bench.drive_code[u];
      parity[u]      = bench.drive_parity[u];
      fault_clear[u] = bench.clear_in[u];
    end
  endfunction

  // Inputs are driven 1 time unit after the rising edge and outputs are
  // compared 2 units later.
  task automatic serve_cycle();
    droop_out_t outputs[MaxUnits];
    tests.bench.prepare();
    drive_inputs();
    #2;
    read_outputs(outputs);
    tests.bench.evaluate(outputs);
    @(posedge clk);
    #1;
    tests.bench.advance();
  endtask

  // Inputs are random while reset is low, and the outputs are compared with
  // the reset models in every cycle of it.
  task automatic serve_reset(input int edges);
    droop_out_t outputs[MaxUnits];
    rst_n = 1'b0;
    tests.bench.begin_reset();
    for (int u = 0; u < int'(NUM_UNITS); u++) begin
      valid[u]       = 1'($urandom);
      code[u]        = sensor_code_t'($urandom);
      parity[u]      = 1'($urandom);
      fault_clear[u] = 1'($urandom);
    end
    #1;
    read_outputs(outputs);
    tests.bench.evaluate(outputs);
    repeat (edges) begin
      @(posedge clk);
      #1;
      read_outputs(outputs);
      tests.bench.evaluate(outputs);
      tests.bench.cycle++;
    end
    rst_n = 1'b1;
  endtask

  // Asserts reset part-way through the current cycle and captures the
  // outputs one unit later, then waits for the next edge.
  task automatic serve_assert_reset(input int delay);
    #(delay);
    rst_n = 1'b0;
    #1;
    read_outputs(tests.captured);
    @(posedge clk);
    #1;
  endtask

  initial begin
    string       test_name;
    int unsigned seed;
    test_name = "";
    seed      = 1;
    rst_n     = 1'b0;
    cfg       = DefaultDroopCfg;
    for (int u = 0; u < int'(NUM_UNITS); u++) begin
      code[u]        = '0;
      valid[u]       = 1'b0;
      parity[u]      = 1'b0;
      fault_clear[u] = 1'b0;
    end
    tests = new(NUM_UNITS);
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_errors=%d", tests.bench.max_errors));
    void'($urandom(seed));
    $display("bdt_droop_tb: test %s, seed %0d, %0d units", test_name, seed, NUM_UNITS);
    fork
      forever begin
        @(tests.request);
        case (tests.command)
          CommandReset:       serve_reset(tests.command_argument);
          CommandAssertReset: serve_assert_reset(tests.command_argument);
          default:            serve_cycle();
        endcase
        -> tests.done;
      end
    join_none
    @(posedge clk);
    #1;
    tests.run(test_name);
  end

endmodule
