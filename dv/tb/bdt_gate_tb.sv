// ============================================================================
// bdt_gate_tb.sv : unit testbench of the gating state machine
// ============================================================================

module bdt_gate_tb
  import bdt_pkg::*;
;

  localparam int unsigned NumGates     = 4;
  localparam int unsigned CycleLimit   = 200000;
  localparam int unsigned RandomCycles = 40000;

  typedef logic [$bits(DefaultModuleCfg.settle)-1:0] settle_t;

  // ==========================================================================
  // Devices under test
  // ==========================================================================

  logic                       clk;
  logic                       rst_n;
  module_cfg_t [NumGates-1:0] cfg;
  logic        [NumGates-1:0] demand;
  logic        [NumGates-1:0] hint;
  logic        [NumGates-1:0] idle;
  logic        [NumGates-1:0] grant;
  logic        [NumGates-1:0] grant_on;
  logic        [NumGates-1:0] in_flight;
  request_t    [NumGates-1:0] req;
  logic        [NumGates-1:0] module_off;
  logic        [NumGates-1:0] clk_en;
  logic        [NumGates-1:0] available;

  for (genvar g = 0; g < NumGates; g++) begin : g_gate
    bdt_gate_fsm u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg[g]),
      .demand_i    (demand[g]),
      .hint_i      (hint[g]),
      .idle_i      (idle[g]),
      .grant_i     (grant[g]),
      .grant_on_i  (grant_on[g]),
      .in_flight_i (in_flight[g]),
      .full_i      (1'b1),
      .last_i      (1'b1),
      .completes_i (1'b1),
      .req_o       (req[g]),
      .module_off_o(module_off[g]),
      .clk_en_o    (clk_en[g]),
      .available_o (available[g])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Admission stand-in
  // ==========================================================================

  // A module accepted in S1 in cycle t is in flight in t + 1 and granted
  // then in the accepted direction unless its domain is frozen. A lone hint
  // of an OFF module without a request is accepted as an ON step.
  bit          accepted_q     [NumGates];
  dir_e        accepted_dir_q [NumGates];
  bit          frozen         [NumGates];
  int unsigned accept_per_mille;
  int unsigned bypass_per_mille;
  int unsigned freeze_per_mille;

  function automatic void admission_inputs();
    for (int unsigned g = 0; g < NumGates; g++) begin
      frozen[g]    = (freeze_per_mille != 0) && ($urandom_range(999, 0) < freeze_per_mille);
      in_flight[g] = accepted_q[g];
      grant[g]     = accepted_q[g] && !frozen[g];
      grant_on[g]  = accepted_q[g] && (accepted_dir_q[g] == DirOn);
    end
  endfunction

  // Acceptance is drawn from the outputs before the rising edge and takes
  // effect with it.
  bit   accept_next     [NumGates];
  dir_e accept_dir_next [NumGates];

  function automatic void admission_decide();
    bit pending;
    bit lone_hint;
    for (int unsigned g = 0; g < NumGates; g++) begin
      pending            = req[g].valid && !in_flight[g];
      lone_hint          = hint[g] && module_off[g] && !req[g].valid && !in_flight[g];
      accept_next[g]     = 1'b0;
      accept_dir_next[g] = DirOff;
      if (pending && $urandom_range(999, 0) < accept_per_mille) begin
        accept_next[g]     = 1'b1;
        accept_dir_next[g] = req[g].dir;
      end else if (lone_hint && $urandom_range(999, 0) < bypass_per_mille) begin
        accept_next[g]     = 1'b1;
        accept_dir_next[g] = DirOn;
      end
    end
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Registered state of every module after the last rising edge, from the
  // gating rules and the request formation of the interface specification
  gate_state_e model_state     [NumGates];
  int unsigned model_settle    [NumGates];
  bit          model_latch     [NumGates];
  request_t    model_req       [NumGates];
  bit          model_clk_en    [NumGates];
  bit          model_available [NumGates];

  function automatic void model_reset();
    for (int unsigned g = 0; g < NumGates; g++) begin
      model_state[g]     = GateOff;
      model_settle[g]    = 0;
      model_latch[g]     = 1'b0;
      model_req[g]       = '0;
      model_clk_en[g]    = 1'b0;
      model_available[g] = 1'b0;
    end
  endfunction

  function automatic void model_step();
    gate_state_e next;
    bit          wake;
    bit          off_registered;
    for (int unsigned g = 0; g < NumGates; g++) begin
      wake           = demand[g] || hint[g];
      off_registered = model_req[g].valid && (model_req[g].dir == DirOff);
      next           = model_state[g];
      case (model_state[g])
        GateOff: begin
          if (grant[g] && grant_on[g]) begin
            next            = GateWaking;
            model_settle[g] = (cfg[g].settle == 0) ? 1 : int'(cfg[g].settle);
          end
        end
        GateWaking: begin
          if (model_settle[g] == 1) next = GateOn;
          model_settle[g]--;
        end
        GateOn: begin
          if (idle[g] && !wake) next = GateParking;
        end
        default: begin
          if (grant[g] && !grant_on[g]) next = GateOff;
          else if ((wake || model_latch[g]) && !off_registered && !in_flight[g]) next = GateOn;
        end
      endcase

      model_latch[g] = (next == GateOff || next == GateParking) && (model_latch[g] || wake);
      model_req[g]   = '0;
      if (next == GateOff && model_latch[g]) begin
        model_req[g] = '{valid: 1'b1, dir: DirOn};
      end else if (model_state[g] == GateParking && next == GateParking && !model_latch[g]) begin
        model_req[g] = '{valid: 1'b1, dir: DirOff};
      end
      model_clk_en[g]    = (next != GateOff);
      model_available[g] = (next == GateOn);
      model_state[g]     = next;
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
    for (int unsigned g = 0; g < NumGates; g++) begin
      if (req[g] !== model_req[g]) begin
        fail($sformatf("module %0d: req_o %b, expected %b (model state %s)", g, req[g],
                       model_req[g], model_state[g].name()));
      end
      if (module_off[g] !== (model_state[g] == GateOff)) begin
        fail($sformatf("module %0d: module_off_o %b in model state %s", g, module_off[g],
                       model_state[g].name()));
      end
      if (clk_en[g] !== model_clk_en[g]) begin
        fail($sformatf("module %0d: clk_en_o %b, expected %b (model state %s)", g, clk_en[g],
                       model_clk_en[g], model_state[g].name()));
      end
      if (available[g] !== model_available[g]) begin
        fail($sformatf("module %0d: available_o %b, expected %b (model state %s)", g,
                       available[g], model_available[g], model_state[g].name()));
      end
    end
  endfunction

  // The caller sets demand, hint and idle after the falling edge, where the
  // admission inputs of the cycle are already set. The outputs are compared,
  // and the model and the stand-in take the rising edge. The reset is
  // asynchronous, so the model also clears as soon as it is asserted.
  task automatic tick();
    #1;
    if (!rst_n) begin
      model_reset();
      accepted_q = '{default: 1'b0};
      admission_inputs();
    end
    compare();
    admission_decide();
    @(posedge clk);
    if (rst_n) begin
      model_step();
      accepted_q     = accept_next;
      accepted_dir_q = accept_dir_next;
    end
    @(negedge clk);
    cycle++;
    admission_inputs();
    if (cycle > CycleLimit) fail("watchdog");
  endtask

  task automatic reset_for(input int unsigned count);
    rst_n = 1'b0;
    repeat (count) tick();
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Random stimulus
  // ==========================================================================

  function automatic settle_t draw_settle();
    return ($urandom_range(3, 0) == 0) ? settle_t'($urandom_range(63, 0))
                                       : settle_t'($urandom_range(3, 0));
  endfunction

  function automatic void random_settle();
    for (int unsigned g = 0; g < NumGates; g++) begin
      cfg[g]        = DefaultModuleCfg;
      cfg[g].settle = draw_settle();
    end
  endfunction

  function automatic void random_admission();
    accept_per_mille = $urandom_range(1000, 200);
    bypass_per_mille = $urandom_range(1000, 0);
    freeze_per_mille = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(300, 0);
  endfunction

  // Demand in bursts, hints and idle expiry drawn per cycle
  task automatic random_phase(input int unsigned length);
    int unsigned demand_left [NumGates];
    int unsigned hint_per_mille;
    int unsigned idle_per_mille;
    hint_per_mille = $urandom_range(100, 0);
    idle_per_mille = $urandom_range(900, 50);
    demand_left    = '{default: 0};
    repeat (length) begin
      for (int unsigned g = 0; g < NumGates; g++) begin
        if (demand_left[g] == 0) begin
          demand[g]      = !demand[g];
          demand_left[g] = demand[g] ? $urandom_range(20, 1) : $urandom_range(60, 1);
        end
        demand_left[g]--;
        hint[g] = ($urandom_range(999, 0) < hint_per_mille);
        idle[g] = ($urandom_range(999, 0) < idle_per_mille);
        if ($urandom_range(99, 0) == 0) cfg[g].settle = draw_settle();
      end
      tick();
    end
  endtask

  // The settle field is also redrawn in random cycles, as software may write
  // it while a module settles.
  task automatic test_random();
    while (cycle < RandomCycles) begin
      random_admission();
      if (cycle < 10 || $urandom_range(4, 0) == 0) begin
        rst_n = 1'b0;
        random_settle();
        reset_for($urandom_range(3, 1));
      end
      random_phase($urandom_range(800, 100));
    end
  endtask

  // ==========================================================================
  // Directed settle and parking timing
  // ==========================================================================

  // An ON grant in cycle g raises clk_en_o in g + 1 and available_o in
  // g + 1 + S. Idle expiry in cycle t lowers available_o in t + 1, and
  // clk_en_o falls in t + 4 when every step is taken at once.
  task automatic check_settle(input int unsigned settle);
    longint start;
    longint granted;
    longint expired;
    int unsigned span;

    cfg                = '{default: DefaultModuleCfg};
    cfg[0].settle      = settle_t'(settle);
    span               = (settle == 0) ? 1 : settle;
    accept_per_mille   = 1000;
    bypass_per_mille   = 0;
    freeze_per_mille   = 0;
    reset_for(2);

    start     = cycle;
    demand[0] = 1'b1;
    while (grant[0] !== 1'b1) begin
      if (cycle > start + 10) fail("no ON grant");
      tick();
    end
    granted = cycle;
    tick();
    if (clk_en[0] !== 1'b1) fail($sformatf("clk_en_o low in the cycle after the grant (S %0d)", settle));
    while (available[0] !== 1'b1) begin
      if (cycle > granted + 1 + span) break;
      tick();
    end
    if (cycle != granted + 1 + span) begin
      fail($sformatf("available_o rose in cycle %0d, expected %0d (S %0d)", cycle,
                     granted + 1 + span, settle));
    end

    repeat (3) tick();
    demand[0] = 1'b0;
    idle[0]   = 1'b1;
    expired   = cycle;
    tick();
    if (available[0] !== 1'b0) fail("available_o high in the cycle after idle expiry");
    while (clk_en[0] !== 1'b0) begin
      if (cycle > expired + 4) break;
      if (available[0] !== 1'b0) fail("available_o returned high while parking");
      tick();
    end
    if (cycle != expired + 4) begin
      fail($sformatf("clk_en_o fell in cycle %0d, expected %0d", cycle, expired + 4));
    end
    idle[0] = 1'b0;
  endtask

  task automatic test_settle_timing();
    int unsigned settles[7] = '{0, 1, 2, 3, 4, 17, 63};
    foreach (settles[i]) check_settle(settles[i]);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_n            = 1'b0;
    cfg              = '{default: DefaultModuleCfg};
    demand           = '0;
    hint             = '0;
    idle             = '0;
    accepted_q       = '{default: 1'b0};
    accepted_dir_q   = '{default: DirOff};
    accept_per_mille = 1000;
    bypass_per_mille = 0;
    freeze_per_mille = 0;
    cycle            = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("gating state machine bench, test %s, seed %0d", test_name, seed);

    model_reset();
    @(negedge clk);
    reset_for(3);

    case (test_name)
      "random":        test_random();
      "settle_timing": test_settle_timing();
      default:         fail($sformatf("unknown test '%s'", test_name));
    endcase

    $display("  %0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
