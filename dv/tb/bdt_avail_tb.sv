// ============================================================================
// bdt_avail_tb.sv : unit testbench of the availability interface
// ============================================================================

module bdt_avail_tb
  import bdt_pkg::*;
#(
  parameter bit PROGRESSIVE_EN = 1'b1
);

  localparam int unsigned NumModules     = 12;
  localparam int unsigned NumProgressive = 5;
  localparam int unsigned CycleLimit     = 400000;
  localparam int unsigned RandomCycles   = 60000;

  // Counts of the default map on a small build, so that the bench compiles
  // in a minute: four rows of 6 and one of 4, with single modules between
  function automatic progressive_map_t bench_map();
    progressive_map_t map;
    map    = '0;
    map[0] = '{module_id: module_id_t'(2), sub_count: sub_count_t'(6)};
    map[1] = '{module_id: module_id_t'(3), sub_count: sub_count_t'(6)};
    map[2] = '{module_id: module_id_t'(6), sub_count: sub_count_t'(6)};
    map[3] = '{module_id: module_id_t'(9), sub_count: sub_count_t'(6)};
    map[4] = '{module_id: module_id_t'(11), sub_count: sub_count_t'(4)};
    return map;
  endfunction

  localparam progressive_map_t Map = bench_map();

  typedef logic [$bits(DefaultModuleCfg.settle)-1:0] settle_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                                                 clk;
  logic                                                 rst_n;
  module_cfg_t [    NumModules-1:0]                     cfg;
  logic        [    NumModules-1:0]                     demand;
  logic        [    NumModules-1:0]                     hint;
  logic        [    NumModules-1:0]                     idle;
  logic        [    NumModules-1:0]                     grant;
  logic        [    NumModules-1:0]                     grant_on;
  logic        [    NumModules-1:0]                     in_flight;
  sub_count_t  [NumProgressive-1:0]                     sub_count;
  request_t    [    NumModules-1:0]                     req;
  logic        [    NumModules-1:0]                     module_off;
  logic        [    NumModules-1:0]                     clk_en;
  logic        [    NumModules-1:0]                     available;
  logic        [NumProgressive-1:0][MaxSubEntries-1:0] sub_clk_en;
  prog_effective_t [NumProgressive-1:0]                 effective;

  bdt_avail #(
    .NUM_MODULES    (NumModules),
    .NUM_PROGRESSIVE(NumProgressive),
    .PROGRESSIVE_MAP(Map),
    .PROGRESSIVE_EN (PROGRESSIVE_EN)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .module_cfg_i(cfg),
    .demand_i    (demand),
    .hint_i      (hint),
    .idle_i      (idle),
    .grant_i     (grant),
    .grant_on_i  (grant_on),
    .in_flight_i (in_flight),
    .sub_count_i (sub_count),
    .weight_i    ('0),
    .enable_i    ('0),
    .req_o       (req),
    .module_off_o(module_off),
    .clk_en_o    (clk_en),
    .available_o (available),
    .sub_clk_en_o(sub_clk_en),
    .effective_o (effective)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Every row runs at the count it is wired for, except in the random test,
  // which also draws smaller counts.
  function automatic void wired_counts();
    for (int unsigned r = 0; r < NumProgressive; r++) sub_count[r] = Map[r].sub_count;
  endfunction

  function automatic void random_counts(input int unsigned per_mille);
    for (int unsigned r = 0; r < NumProgressive; r++) begin
      if ($urandom_range(999, 0) < per_mille) begin
        sub_count[r] = sub_count_t'($urandom_range(int'(Map[r].sub_count), 1));
      end
    end
  endfunction

  // ==========================================================================
  // Progressive map
  // ==========================================================================

  // Every row names a different module with a count of 2 or more. Without
  // the sequencer every module gates as one entry.
  int unsigned row_of   [NumModules];
  int unsigned count_of [NumModules];

  function automatic void read_map();
    for (int unsigned m = 0; m < NumModules; m++) begin
      row_of[m]   = MaxProgressive;
      count_of[m] = 1;
    end
    for (int unsigned r = 0; r < NumProgressive; r++) begin
      row_of[int'(Map[r].module_id)] = r;
      if (PROGRESSIVE_EN) count_of[int'(Map[r].module_id)] = int'(Map[r].sub_count);
    end
  endfunction

  // ==========================================================================
  // Admission stand-in
  // ==========================================================================

  // A module accepted in S1 in cycle t is in flight in t + 1 and granted
  // then in the accepted direction unless its domain is frozen. A lone hint
  // of an OFF module without a request is accepted as an ON step.
  bit          accepted_q      [NumModules];
  dir_e        accepted_dir_q  [NumModules];
  bit          accept_next     [NumModules];
  dir_e        accept_dir_next [NumModules];
  int unsigned accept_per_mille;
  int unsigned bypass_per_mille;
  int unsigned freeze_per_mille;

  function automatic void admission_inputs();
    bit frozen;
    for (int unsigned m = 0; m < NumModules; m++) begin
      frozen       = (freeze_per_mille != 0) && ($urandom_range(999, 0) < freeze_per_mille);
      in_flight[m] = accepted_q[m];
      grant[m]     = accepted_q[m] && !frozen;
      grant_on[m]  = accepted_q[m] && (accepted_dir_q[m] == DirOn);
    end
  endfunction

  function automatic void admission_decide();
    bit pending;
    bit lone_hint;
    for (int unsigned m = 0; m < NumModules; m++) begin
      pending            = req[m].valid && !in_flight[m];
      lone_hint          = hint[m] && module_off[m] && !req[m].valid && !in_flight[m];
      accept_next[m]     = 1'b0;
      accept_dir_next[m] = DirOff;
      if (pending && $urandom_range(999, 0) < accept_per_mille) begin
        accept_next[m]     = 1'b1;
        accept_dir_next[m] = req[m].dir;
      end else if (lone_hint && $urandom_range(999, 0) < bypass_per_mille) begin
        accept_next[m]     = 1'b1;
        accept_dir_next[m] = DirOn;
      end
    end
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Registered state, sequence position, settle count, wake latch and
  // request of every module after the last rising edge, from the gating
  // rules, the sequencer rules and the request formation of the interface
  // specification
  gate_state_e model_state    [NumModules];
  int unsigned model_position [NumModules];
  int unsigned model_settle   [NumModules];
  bit          model_latch    [NumModules];
  request_t    model_req      [NumModules];
  int unsigned model_count    [NumModules];

  int unsigned walks_completed;
  int unsigned wake_reversals;
  int unsigned park_reversals;
  int unsigned rest_count_changes;
  int unsigned on_count_changes;

  function automatic void model_reset();
    for (int unsigned m = 0; m < NumModules; m++) begin
      model_state[m]    = GateOff;
      model_position[m] = 0;
      model_settle[m]   = 0;
      model_latch[m]    = 1'b0;
      model_req[m]      = '0;
      model_count[m]    = count_of[m];
    end
  endfunction

  function automatic void model_step();
    gate_state_e next;
    int unsigned count;
    int unsigned load;
    bit          wake;
    bit          park;
    bit          granted_on;
    bit          granted_off;
    bit          off_registered;
    bit          at_rest;
    bit          on_idle;
    int unsigned next_count;
    for (int unsigned m = 0; m < NumModules; m++) begin
      count          = model_count[m];
      // The effective count loads at rest, and while ON with nothing
      // registered or in flight, where the position moves to the new count.
      at_rest        = model_state[m] == GateOff && !model_req[m].valid && !in_flight[m]
                    && !hint[m];
      on_idle        = model_state[m] == GateOn && !model_req[m].valid && !in_flight[m];
      next_count     = (PROGRESSIVE_EN && row_of[m] < MaxProgressive) ?
                       int'(sub_count[row_of[m]]) : count;
      load           = (cfg[m].settle == 0) ? 1 : int'(cfg[m].settle);
      wake           = demand[m] || hint[m];
      park           = idle[m] && !wake;
      granted_on     = grant[m] && grant_on[m];
      granted_off    = grant[m] && !grant_on[m];
      off_registered = model_req[m].valid && (model_req[m].dir == DirOff);
      next           = model_state[m];
      case (model_state[m])
        GateOff: begin
          if (granted_on) begin
            next              = GateWaking;
            model_position[m] = 1;
            if (count == 1) model_settle[m] = load;
          end
        end
        GateWaking: begin
          if (model_position[m] == count) begin
            if (model_settle[m] <= 1) begin
              next            = GateOn;
              model_settle[m] = 0;
              if (count > 1) walks_completed++;
            end else begin
              model_settle[m]--;
            end
          end else if (granted_on) begin
            model_position[m]++;
            if (model_position[m] == count) model_settle[m] = load;
          end else if (park && !model_req[m].valid && !in_flight[m]) begin
            next = GateParking;
            park_reversals++;
          end
        end
        GateOn: begin
          if (park) next = GateParking;
        end
        default: begin
          if (granted_off) begin
            model_position[m]--;
            if (model_position[m] == 0) next = GateOff;
          end else if ((wake || model_latch[m]) && !off_registered && !in_flight[m]) begin
            next = (model_position[m] == count) ? GateOn : GateWaking;
            if (next == GateWaking) wake_reversals++;
          end
        end
      endcase

      model_latch[m] = (next == GateOff || next == GateParking) && (model_latch[m] || wake);
      model_req[m]   = '0;
      if (next == GateOff && model_latch[m]) begin
        model_req[m] = '{valid: 1'b1, dir: DirOn};
      end else if (next == GateWaking && model_position[m] < count && !granted_on && !park) begin
        model_req[m] = '{valid: 1'b1, dir: DirOn};
      end else if (model_state[m] == GateParking && next == GateParking && !model_latch[m]
                   && !granted_off) begin
        model_req[m] = '{valid: 1'b1, dir: DirOff};
      end
      model_state[m] = next;
      if (at_rest || on_idle) begin
        if (next_count != count) begin
          if (at_rest) rest_count_changes++;
          else on_count_changes++;
        end
        model_count[m] = next_count;
        if (on_idle) model_position[m] = next_count;
      end
    end
  endfunction

  // Sub-clock enables from the position of a sequenced row, or from the
  // module clock of a row without a sequencer
  function automatic logic [MaxSubEntries-1:0] model_sub(input int unsigned r);
    int unsigned m;
    int unsigned count;
    logic [MaxSubEntries-1:0] bits;
    m     = int'(Map[r].module_id);
    count = model_count[m];
    bits  = '0;
    for (int unsigned k = 0; k < MaxSubEntries; k++) begin
      if (k < int'(Map[r].sub_count)) begin
        bits[k] = PROGRESSIVE_EN ? (model_position[m] > k
                                    || (model_position[m] == count && k + 1 >= count))
                                 : (model_state[m] != GateOff);
      end
    end
    return bits;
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
    logic [MaxSubEntries-1:0] bits;
    for (int unsigned m = 0; m < NumModules; m++) begin
      if (req[m] !== model_req[m]) begin
        fail($sformatf("module %0d: req_o %b, expected %b (model state %s, position %0d)", m,
                       req[m], model_req[m], model_state[m].name(), model_position[m]));
      end
      if (module_off[m] !== (model_state[m] == GateOff)) begin
        fail($sformatf("module %0d: module_off_o %b in model state %s", m, module_off[m],
                       model_state[m].name()));
      end
      if (clk_en[m] !== (model_state[m] != GateOff)) begin
        fail($sformatf("module %0d: clk_en_o %b in model state %s", m, clk_en[m],
                       model_state[m].name()));
      end
      if (available[m] !== (model_state[m] == GateOn)) begin
        fail($sformatf("module %0d: available_o %b in model state %s, position %0d", m,
                       available[m], model_state[m].name(), model_position[m]));
      end
    end
    for (int unsigned r = 0; r < NumProgressive; r++) begin
      if (PROGRESSIVE_EN && effective[r].count !== sub_count_t'(model_count[int'(Map[r].module_id)])) begin
        fail($sformatf("row %0d: effective count %0d, expected %0d", r, effective[r].count,
                       model_count[int'(Map[r].module_id)]));
      end
      bits = model_sub(r);
      if (sub_clk_en[r] !== bits) begin
        fail($sformatf("row %0d: sub_clk_en_o %b, expected %b", r, sub_clk_en[r], bits));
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
  // Directed walk timing
  // ==========================================================================

  // Every module is woken at once and parked at once with every step taken
  // at the earliest, and each edge is checked against the earliest walk
  // timing of the interface: the ON grant of sub-entry k in g + 3k, the
  // sub-clock enable of k in g + 3k + 1, available_o in g + 3(N - 1) + 1 + S,
  // and after idle expiry in t, available_o low in t + 1, sub-entry k off in
  // t + 4 + 3(N - 1 - k) and clk_en_o low in t + 1 + 3N.
  localparam int unsigned WalkLimit = 80;

  longint grant_at   [NumModules][MaxSubEntries];
  longint sub_rise   [NumModules][MaxSubEntries];
  longint sub_fall   [NumModules][MaxSubEntries];
  longint clk_rise   [NumModules];
  longint clk_fall   [NumModules];
  longint avail_rise [NumModules];
  longint avail_fall [NumModules];

  function automatic void expect_cycle(input int unsigned m, input string what, input longint seen,
                                       input longint expected);
    if (seen != expected) begin
      fail($sformatf("module %0d (N %0d): %s in cycle %0d, expected %0d", m, count_of[m], what,
                     seen, expected));
    end
  endfunction

  task automatic check_walks(input bit settle_spread);
    longint      woken;
    longint      expired;
    int unsigned grants [NumModules];
    int unsigned count;
    int unsigned span;
    int unsigned r;

    for (int unsigned m = 0; m < NumModules; m++) begin
      cfg[m] = DefaultModuleCfg;
      if (settle_spread) cfg[m].settle = settle_t'(m % 8);
    end
    accept_per_mille = 1000;
    bypass_per_mille = 0;
    freeze_per_mille = 0;
    reset_for(2);

    grant_at   = '{default: '{default: -1}};
    sub_rise   = '{default: '{default: -1}};
    sub_fall   = '{default: '{default: -1}};
    clk_rise   = '{default: -1};
    clk_fall   = '{default: -1};
    avail_rise = '{default: -1};
    avail_fall = '{default: -1};
    grants     = '{default: 0};

    // Walk up
    woken  = cycle;
    demand = '1;
    repeat (WalkLimit) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (grant[m] && grant_on[m]) begin
          if (grants[m] < MaxSubEntries) grant_at[m][grants[m]] = cycle;
          grants[m]++;
        end
      end
      tick();
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (clk_en[m] && clk_rise[m] < 0) clk_rise[m] = cycle;
        if (available[m] && avail_rise[m] < 0) avail_rise[m] = cycle;
      end
      for (int unsigned q = 0; q < NumProgressive; q++) begin
        for (int unsigned k = 0; k < MaxSubEntries; k++) begin
          if (sub_clk_en[q][k] && sub_rise[int'(Map[q].module_id)][k] < 0) begin
            sub_rise[int'(Map[q].module_id)][k] = cycle;
          end
        end
      end
    end

    for (int unsigned m = 0; m < NumModules; m++) begin
      count = count_of[m];
      span  = (cfg[m].settle == 0) ? 1 : int'(cfg[m].settle);
      if (grants[m] != count) begin
        fail($sformatf("module %0d: %0d ON grants, expected %0d", m, grants[m], count));
      end
      expect_cycle(m, "first ON grant", grant_at[m][0], woken + 2);
      for (int unsigned k = 1; k < count; k++) begin
        expect_cycle(m, $sformatf("ON grant of sub-entry %0d", k), grant_at[m][k],
                     grant_at[m][0] + 3 * k);
      end
      expect_cycle(m, "clk_en_o rise", clk_rise[m], grant_at[m][0] + 1);
      expect_cycle(m, "available_o rise", avail_rise[m], grant_at[m][0] + 3 * (count - 1) + 1 + span);
      r = row_of[m];
      if (r < MaxProgressive) begin
        for (int unsigned k = 0; k < MaxSubEntries; k++) begin
          if (k < int'(Map[r].sub_count)) begin
            expect_cycle(m, $sformatf("sub_clk_en_o bit %0d rise", k), sub_rise[m][k],
                         PROGRESSIVE_EN ? grant_at[m][0] + 3 * k + 1 : clk_rise[m]);
          end else if (sub_rise[m][k] >= 0) begin
            fail($sformatf("module %0d: sub_clk_en_o bit %0d above the count rose", m, k));
          end
        end
      end
    end

    // Walk down
    demand  = '0;
    idle    = '1;
    expired = cycle;
    repeat (WalkLimit) begin
      tick();
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (!clk_en[m] && clk_fall[m] < 0) clk_fall[m] = cycle;
        if (!available[m] && avail_fall[m] < 0) avail_fall[m] = cycle;
      end
      for (int unsigned q = 0; q < NumProgressive; q++) begin
        for (int unsigned k = 0; k < int'(Map[q].sub_count); k++) begin
          if (!sub_clk_en[q][k] && sub_fall[int'(Map[q].module_id)][k] < 0) begin
            sub_fall[int'(Map[q].module_id)][k] = cycle;
          end
        end
      end
    end
    idle = '0;

    for (int unsigned m = 0; m < NumModules; m++) begin
      count = count_of[m];
      expect_cycle(m, "available_o fall", avail_fall[m], expired + 1);
      expect_cycle(m, "clk_en_o fall", clk_fall[m], expired + 1 + 3 * count);
      r = row_of[m];
      if (r < MaxProgressive) begin
        for (int unsigned k = 0; k < int'(Map[r].sub_count); k++) begin
          expect_cycle(m, $sformatf("sub_clk_en_o bit %0d fall", k), sub_fall[m][k],
                       PROGRESSIVE_EN ? expired + 4 + 3 * (count - 1 - k) : clk_fall[m]);
        end
      end
    end
  endtask

  task automatic test_walk_timing();
    check_walks(1'b0);
    $display("FIGURE six_entry_available_after_first_grant %0d",
             avail_rise[int'(Map[0].module_id)] - grant_at[int'(Map[0].module_id)][0]);
    $display("FIGURE four_entry_available_after_first_grant %0d",
             avail_rise[int'(Map[4].module_id)] - grant_at[int'(Map[4].module_id)][0]);
    check_walks(1'b1);
  endtask

  // ==========================================================================
  // Random stimulus
  // ==========================================================================

  function automatic settle_t draw_settle();
    return ($urandom_range(3, 0) == 0) ? settle_t'($urandom_range(63, 0))
                                       : settle_t'($urandom_range(4, 0));
  endfunction

  function automatic void random_settle();
    for (int unsigned m = 0; m < NumModules; m++) begin
      cfg[m]        = DefaultModuleCfg;
      cfg[m].settle = draw_settle();
    end
  endfunction

  function automatic void random_admission();
    accept_per_mille = $urandom_range(1000, 200);
    bypass_per_mille = $urandom_range(1000, 0);
    freeze_per_mille = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(300, 0);
  endfunction

  // Demand in bursts, hints and idle expiry drawn per cycle
  int unsigned count_per_mille;

  task automatic random_phase(input int unsigned length);
    int unsigned demand_left [NumModules];
    int unsigned hint_per_mille;
    int unsigned idle_per_mille;
    hint_per_mille = $urandom_range(60, 0);
    idle_per_mille = $urandom_range(900, 50);
    demand_left    = '{default: 0};
    repeat (length) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (demand_left[m] == 0) begin
          demand[m]      = !demand[m];
          demand_left[m] = demand[m] ? $urandom_range(30, 1) : $urandom_range(60, 1);
        end
        demand_left[m]--;
        hint[m] = ($urandom_range(999, 0) < hint_per_mille);
        idle[m] = ($urandom_range(999, 0) < idle_per_mille);
        if ($urandom_range(99, 0) == 0) cfg[m].settle = draw_settle();
      end
      random_counts(count_per_mille);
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
      count_per_mille = ($urandom_range(1, 0) == 0) ? 0 : $urandom_range(20, 1);
      random_phase($urandom_range(800, 100));
    end
    $display("FIGURE count_changes_at_rest %0d", rest_count_changes);
    $display("FIGURE count_changes_while_on %0d", on_count_changes);
    if (PROGRESSIVE_EN && (rest_count_changes == 0 || on_count_changes == 0)) begin
      fail("no count change at rest, or none while ON");
    end
    $display("FIGURE progressive_walks_completed %0d", walks_completed);
    $display("FIGURE walks_reversed_down %0d", park_reversals);
    $display("FIGURE walks_reversed_up %0d", wake_reversals);
    if (PROGRESSIVE_EN && (walks_completed == 0 || park_reversals == 0 || wake_reversals == 0)) begin
      fail("no completed walk, or no reversal in one direction");
    end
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
    walks_completed  = 0;
    wake_reversals   = 0;
    park_reversals   = 0;
    rest_count_changes = 0;
    on_count_changes   = 0;
    count_per_mille  = 0;
    wired_counts();

    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("availability interface bench, test %s, seed %0d", test_name, seed);

    read_map();
    model_reset();
    @(negedge clk);
    reset_for(3);

    case (test_name)
      "walk_timing": test_walk_timing();
      "random":      test_random();
      default:       fail($sformatf("unknown test '%s'", test_name));
    endcase

    $display("  %0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
