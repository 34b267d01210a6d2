// ============================================================================
// bdt_tb_top.sv : top-level testbench of the governor block
// ============================================================================

module bdt_tb_top
  import bdt_pkg::*;
  import bdt_model_pkg::*;
  import bdt_reg_model_pkg::*;
  import bdt_tb_setup_pkg::*;
  import bdt_tb_core_pkg::*;
  import bdt_tb_check_pkg::*;
  import bdt_tb_current_pkg::*;
#(
  parameter bit          PREEMPT_EN     = 1'b1,
  parameter bit          PROGRESSIVE_EN = 1'b1,
  parameter bit          DROOP_EN       = 1'b1,
  parameter int unsigned SETUP          = SetupDefault
);

  // ==========================================================================
  // Bench
  // ==========================================================================

  localparam int unsigned      NumModules     = setup_num_modules(SETUP);
  localparam int unsigned      NumDomains     = setup_num_domains(SETUP);
  localparam int unsigned      NumEntries     = setup_num_entries(SETUP);
  localparam int unsigned      NumProgressive = setup_num_progressive(SETUP);
  localparam floorplan_t       Floorplan      = setup_floorplan(SETUP);
  localparam progressive_map_t ProgressiveMap = setup_progressive_map(SETUP);
  localparam config_t          ResetConfig    = setup_config(SETUP, PROGRESSIVE_EN);

  localparam int unsigned HistoryDepth  = 16;
  localparam int unsigned TargetLatency = 48;
  localparam int          SensorNominal = 160;
  localparam int          SensorNoise   = 3;

  logic                                           clk_i;
  logic                                           rst_ni;
  logic         [NumModules-1:0]                  access_i;
  logic         [NumModules-1:0]                  hint_i;
  logic         [NumModules-1:0]                  clk_en_o;
  logic         [NumProgressive-1:0][MaxSubEntries-1:0] sub_clk_en_o;
  logic         [NumModules-1:0]                  available_o;
  sensor_code_t [NumDomains-1:0]                  sensor_code_i;
  logic         [NumDomains-1:0]                  sensor_valid_i;
  logic         [NumDomains-1:0]                  sensor_parity_i;
  throttle_e    [NumDomains-1:0]                  throttle_o;
  logic         [ApbAddrWidth-1:0]                paddr_i;
  logic                                           psel_i;
  logic                                           penable_i;
  logic                                           pwrite_i;
  logic         [ApbDataWidth-1:0]                pwdata_i;
  logic         [ApbDataWidth/8-1:0]              pstrb_i;
  logic         [2:0]                             pprot_i;
  logic         [ApbDataWidth-1:0]                prdata_o;
  logic                                           pready_o;
  logic                                           pslverr_o;
  logic                                           irq_o;

  bdt_top #(
    .NUM_MODULES     (NumModules),
    .NUM_DOMAINS     (NumDomains),
    .NUM_ENTRIES     (NumEntries),
    .NUM_PROGRESSIVE (NumProgressive),
    .FLOORPLAN       (Floorplan),
    .PROGRESSIVE_MAP (ProgressiveMap),
    .RESET_CONFIG    (ResetConfig),
    .PREEMPT_EN      (PREEMPT_EN),
    .PROGRESSIVE_EN  (PROGRESSIVE_EN),
    .DROOP_EN        (DROOP_EN)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .access_i        (access_i),
    .hint_i          (hint_i),
    .clk_en_o        (clk_en_o),
    .sub_clk_en_o    (sub_clk_en_o),
    .available_o     (available_o),
    .sensor_code_i   (sensor_code_i),
    .sensor_valid_i  (sensor_valid_i),
    .sensor_parity_i (sensor_parity_i),
    .throttle_o      (throttle_o),
    .paddr_i         (paddr_i),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pprot_i         (pprot_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .irq_o           (irq_o)
  );

  // ==========================================================================
  // Clock
  // ==========================================================================

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  bdt_model      model;
  bdt_reg_model  regs;
  bdt_tb_checker monitor;
  bdt_tb_current real_current;
  bdt_tb_core    cores [NumModules];

  string       test_name;
  bit          test_names[string];
  string       setup_text;
  int unsigned setup;
  config_t     setup_cfg;
  bit          test_started;
  int unsigned seed;
  longint      cycle;
  longint      cycle_limit;
  bit          trace;
  longint      trace_from;
  bit          mismatch_continue;
  int unsigned mismatches;
  int unsigned throttle_mismatches;
  string       first_mismatch;
  string       fail_context;

  // Inputs of the next tick
  bit                    running;
  bit                    reset_request;
  bit [NumModules-1:0]   force_enable;
  bit [NumModules-1:0]   force_value;
  bit [NumModules-1:0]   hint_value;
  bit [NumModules-1:0]   hint_noise;
  bit                    random_side_inputs;
  bit                    apb_random;
  bit                    apb_plausible;
  int unsigned           hint_per_mille;
  int unsigned           apb_phase;
  bit                    apb_select;
  bit                    apb_enable;
  int                    sensor_offset_last [MaxDomains];
  logic [MaxModules-1:0] hint_allowed;

  // Directed APB transfer of the next cycles, and the response expected in this one
  bit                      apb_directed;
  logic [ApbAddrWidth-1:0] apb_addr;
  bit                      apb_write;
  logic [ApbDataWidth-1:0] apb_wdata;
  logic [3:0]              apb_strobe;
  logic [2:0]              apb_prot;
  apb_response_t           apb_expected;
  string                   apb_described;
  int unsigned             apb_checked;
  bit                      apb_selftest;

  // Last cycles of the module ports, newest first
  logic [MaxModules-1:0] history_access [HistoryDepth];
  logic [MaxModules-1:0] history_clk_en [HistoryDepth];
  logic [MaxModules-1:0] history_avail  [HistoryDepth];

  // ==========================================================================
  // Failure and messages
  // ==========================================================================

  // The no_inline_task metacomment keeps a task out of the coroutine of each
  // caller, so the bench compiles in reasonable time. Such a task may use the
  // bench state, but the scheduler does not see those references, so every
  // write to a port of the governor stays in code inlined into its process.
  /* verilator lint_off IMPURE */

  function automatic string module_history(input int unsigned m);
    /*verilator no_inline_task*/
    string text;
    text = $sformatf("module %0d, newest first, access/clk_en/available:", m);
    for (int unsigned i = 0; i < HistoryDepth; i++) begin
      text = {text, $sformatf(" %b%b%b", history_access[i][m], history_clk_en[i][m],
                              history_avail[i][m])};
    end
    return text;
  endfunction

  function automatic void fail(input string reason);
    /*verilator no_inline_task*/
    $display("TEST FAILED: %s", reason);
    if (fail_context != "") $display("  while %s", fail_context);
    $fatal(1, "test %s seed %0d failed", test_name, seed);
  endfunction

  // With +mismatch_continue a difference from the model is counted and the run goes
  // on, so that the checks of a test can still report; the test fails at its end.
  function automatic void mismatch(input string reason);
    /*verilator no_inline_task*/
    if (!mismatch_continue) fail(reason);
    if (mismatches == 0) first_mismatch = reason;
    mismatches++;
  endfunction

  function automatic void figure(input string name, input longint value, input string unit);
    /*verilator no_inline_task*/
    $display("FIGURE %s %0d %s", name, value, unit);
  endfunction

  // ==========================================================================
  // One cycle: compare, drive, step the model and the checkers
  // ==========================================================================

  function automatic void compare_outputs();
    logic [MaxModules-1:0]                        expected_clk_en;
    logic [MaxModules-1:0]                        expected_available;
    logic [MaxProgressive-1:0][MaxSubEntries-1:0] expected_sub;

    expected_clk_en    = model.clk_en_o();
    expected_available = model.available_o();
    expected_sub       = model.sub_clk_en_o();

    for (int unsigned m = 0; m < NumModules; m++) begin
      if (clk_en_o[m] !== expected_clk_en[m]) begin
        mismatch($sformatf("cycle %0d: clk_en_o[%0d] expected %b seen %b (model state %s); %s", cycle,
                       m, expected_clk_en[m], clk_en_o[m], model.state[m].name(),
                       module_history(m)));
      end
      if (available_o[m] !== expected_available[m]) begin
        mismatch($sformatf("cycle %0d: available_o[%0d] expected %b seen %b (model state %s); %s",
                       cycle, m, expected_available[m], available_o[m], model.state[m].name(),
                       module_history(m)));
      end
    end
    for (int unsigned p = 0; p < NumProgressive; p++) begin
      for (int unsigned s = 0; s < MaxSubEntries; s++) begin
        if (sub_clk_en_o[p][s] !== expected_sub[p][s]) begin
          mismatch($sformatf("cycle %0d: sub_clk_en_o[%0d][%0d] expected %b seen %b", cycle, p, s,
                         expected_sub[p][s], sub_clk_en_o[p][s]));
        end
      end
    end
    if (irq_o !== regs.irq_o()) begin
      mismatch($sformatf("cycle %0d: irq_o expected %b seen %b (IRQ_STATUS %b, IRQ_ENABLE %b)", cycle,
                         regs.irq_o(), irq_o, regs.irq_status, regs.irq_enable));
    end
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (throttle_o[d] !== model.throttle_o(d)) begin
        throttle_mismatches++;
        mismatch($sformatf("cycle %0d: throttle_o[%0d] expected %0d seen %0d", cycle, d,
                       model.throttle_o(d), throttle_o[d]));
      end
    end
  endfunction

  // Healthy sensor: valid every cycle, even parity, a code with noise of 1 to 3 LSB.
  // The offset always differs from the last one, so no stuck fault can arise.
  function automatic void drive_noisy_sensor(input int unsigned d, input int center);
    int offset;
    int code;
    do begin
      offset = int'($urandom_range(2 * SensorNoise, 0)) - SensorNoise;
    end while (offset == 0 || offset == sensor_offset_last[d]);
    sensor_offset_last[d] = offset;
    code                  = center + offset;
    if (code < 0) code = 0;
    if (code > 255) code = 255;
    sensor_code_i[d]      = SensorWidth'(code);
    sensor_valid_i[d]     = 1'b1;
    sensor_parity_i[d]    = ^sensor_code_i[d];
  endfunction

  function automatic void drive_side_inputs();
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (!drive_test_sensor(d)) drive_noisy_sensor(d, SensorNominal);
    end
    // Directed hints, with random pulses on the modules of hint_noise
    if (!random_side_inputs) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        hint_i[m] = hint_value[m] ||
                    (hint_noise[m] && ($urandom_range(999, 0) < hint_per_mille));
      end
      return;
    end
    for (int unsigned m = 0; m < NumModules; m++) begin
      hint_i[m] = (hint_per_mille != 0) && ($urandom_range(999, 0) < hint_per_mille) &&
                  hint_allowed[m];
    end
  endfunction

  // Registers that act directly or clear flags; random traffic writes them with
  // every strobe low, so the port checker keeps its configuration.
  function automatic bit acts_directly(input logic [ApbAddrWidth-1:0] address);
    reg_class_e kind;
    kind = regs.decode(address).kind;
    return kind inside {ClassAging, ClassMonitor, ClassAccessFlag, ClassHintFlag,
                        ClassSensorFault, ClassSensor, ClassModule, ClassSubCount};
  endfunction

  // Shadow word that mostly keeps the set valid
  function automatic logic [31:0] plausible_shadow_word(input int unsigned d,
                                                        input int unsigned offset);
    logic [31:0]       value;
    domain_cfg_t       shadow;
    domain_cfg_array_t one;
    int unsigned     first;
    int unsigned     last;
    int unsigned     a;
    int unsigned     b;
    entry_id_t       swap;
    shadow = regs.shadow[d];
    value  = '0;
    case (offset)
      ShadowOrder0, ShadowOrder1: begin
        first = (offset == ShadowOrder0) ? 0 : 8;
        last  = (offset == ShadowOrder0) ? 7 : 11;
        if (last >= NumEntries) last = NumEntries - 1;
        if (first <= last) begin
          a = $urandom_range(last, first);
          b = $urandom_range(last, first);
          swap = shadow.order[a];
          shadow.order[a] = shadow.order[b];
          shadow.order[b] = swap;
        end
        one    = '0;
        one[0] = shadow;
        value  = regs.shadow_word(one, 0, offset);
      end
      ShadowBudget:   value = {16'd0, 8'($urandom_range(40, 12)), 8'($urandom_range(40, 12))};
      ShadowFbBudget: value = {16'd0, 8'($urandom_range(30, 12)), 8'($urandom_range(30, 12))};
      ShadowWindow: value = {6'd0, 10'($urandom_range(100, 24)), 6'd0, 10'($urandom_range(100, 24))};
      ShadowFbWindow: value = {6'd0, 10'($urandom_range(60, 24)), 6'd0, 10'($urandom_range(60, 24))};
      default: begin
        for (int unsigned k = 0; k < 4; k++) begin
          value[8*k+7]  = apb_plausible || ($urandom_range(19, 0) != 0);
          value[8*k+:5] = 5'($urandom_range(12, 0));
        end
      end
    endcase
    return value;
  endfunction

  // Random entry words keep a weight that covers the real current of every
  // step at the shadow count, so that a commit never makes the current model
  // untrue.
  function automatic logic [31:0] truthful_shadow_word(input int unsigned d,
                                                       input int unsigned offset,
                                                       input logic [31:0] value);
    int unsigned entry;
    int unsigned module_id;
    int unsigned count;
    int unsigned floor;
    if (offset < ShadowEntry0 || offset >= ShadowBudget || d >= NumDomains) return value;
    for (int unsigned k = 0; k < 4; k++) begin
      entry = 4 * ((offset - ShadowEntry0) / 4) + k;
      if (!regs.entry_holds_module(d, entry)) continue;
      module_id = int'(Floorplan[d][entry].module_id);
      count     = 0;
      if (real_current.row_of[module_id] >= 0) begin
        count = int'(regs.shadow_sub[real_current.row_of[module_id]]);
      end
      floor = real_current.weight_floor(module_id, d, count);
      if (int'(value[8*k+:5]) < floor) value[8*k+:5] = 5'(floor);
    end
    return value;
  endfunction

  // Random sub-entry counts that the shadow weights of each row still cover
  function automatic logic [31:0] plausible_counts();
    logic [31:0] value;
    int unsigned module_id;
    int unsigned wired;
    int unsigned count;
    bit          covered;
    value = '0;
    for (int unsigned r = 0; r < NumProgressive; r++) begin
      if (!regs.row_used(r)) continue;
      module_id = int'(ProgressiveMap[r].module_id);
      wired     = int'(ProgressiveMap[r].sub_count);
      count     = $urandom_range(wired, 1);
      do begin
        covered = 1'b1;
        for (int unsigned d = 0; d < NumDomains; d++) begin
          for (int unsigned e = 0; e < NumEntries; e++) begin
            if (regs.entry_holds_module(d, e) && int'(Floorplan[d][e].module_id) == module_id &&
                int'(regs.shadow[d].entry[e].weight) <
                real_current.weight_floor(module_id, d, count)) begin
              covered = 1'b0;
            end
          end
        end
        if (!covered) count++;
      end while (!covered && count < wired);
      value[4*r+:4] = 4'(count);
    end
    return value;
  endfunction

  // With +apb_plausible every shadow and count write keeps the set valid, so
  // that commits swap under traffic.
  function automatic void random_apb_transfer();
    int unsigned pick;
    int unsigned offset;
    pwrite_i = $urandom_range(1, 0);
    pwdata_i = $urandom();
    pstrb_i  = 4'($urandom_range(15, 0));
    pprot_i  = 3'($urandom_range(7, 0));
    pick     = $urandom_range(99, 0);
    if (apb_plausible && pick < 10) begin
      paddr_i  = ApbAddrWidth'(RegSubCount);
      pwrite_i = 1'b1;
      pwdata_i = plausible_counts();
      pstrb_i  = 4'hF;
      return;
    end
    if (pick < 35) begin
      paddr_i = ApbAddrWidth'($urandom_range(4095, 0));
      if (apb_plausible && regs.decode(paddr_i).kind inside {ClassShadow, ClassSubCount}) begin
        paddr_i = ApbAddrWidth'(RegIrqEnable);
      end
    end else if (pick < 70) begin
      offset   = 4 * $urandom_range(8, 0);
      paddr_i  = ApbAddrWidth'(RegShadowBase + RegShadowStride * $urandom_range(NumDomains - 1, 0) +
                               offset) | ApbAddrWidth'($urandom_range(3, 0));
      pwrite_i = ($urandom_range(3, 0) != 0);
      if (apb_plausible || $urandom_range(9, 0) != 0) begin
        pwdata_i = plausible_shadow_word(int'(paddr_i - RegShadowBase) / RegShadowStride, offset);
        pstrb_i  = 4'hF;
      end
    end else if (pick < 78) begin
      paddr_i  = ApbAddrWidth'(RegCtrl);
      pwdata_i = {30'd0, $urandom_range(7, 0) == 0, $urandom_range(2, 0) == 0};
    end else if (pick < 90) begin
      paddr_i = ApbAddrWidth'(($urandom_range(1, 0) != 0) ? RegIrqEnable : RegIrqStatus);
    end else begin
      paddr_i = ApbAddrWidth'(RegTelemBase + 4 * $urandom_range(4 * NumDomains - 1, 0));
    end
    if (pwrite_i && acts_directly(paddr_i)) pstrb_i = '0;
    if (pwrite_i && regs.decode(paddr_i).kind == ClassShadow) begin
      pwdata_i = truthful_shadow_word(regs.decode(paddr_i).index, regs.decode(paddr_i).offset,
                                      pwdata_i);
    end
  endfunction

  function automatic void drive_apb();
    if (apb_directed && !apb_random) begin
      paddr_i  = apb_addr;
      pwrite_i = apb_write;
      pwdata_i = apb_wdata;
      pstrb_i  = apb_strobe;
      pprot_i  = apb_prot;
    end
    if (!apb_random) begin
      psel_i    = apb_select;
      penable_i = apb_enable;
      apb_phase = 0;
      return;
    end
    // Setup phase, access phase, then an idle cycle or the next setup phase
    if (apb_phase == 1) begin
      penable_i = 1'b1;
      apb_phase = 2;
    end else if (apb_phase == 2 || $urandom_range(3, 0) != 0) begin
      psel_i    = 1'b0;
      penable_i = 1'b0;
      apb_phase = 0;
    end else begin
      psel_i    = 1'b1;
      penable_i = 1'b0;
      random_apb_transfer();
      apb_phase = 1;
    end
  endfunction

  // The work of one cycle runs in a single process, so that it is generated once
  // however many tests wait for cycles.
  event cycle_done;

  function automatic void cycle_work();
    logic [MaxModules-1:0] access;
    logic [MaxModules-1:0] hint;
    logic [MaxModules-1:0] available;
    logic [MaxModules-1:0] clk_en;
    logic [MaxProgressive-1:0][MaxSubEntries-1:0] sub;
    logic [MaxDomains-1:0][1:0] throttle;
    logic [MaxDomains-1:0][SensorWidth-1:0] code;
    logic [MaxDomains-1:0]      valid;
    logic [MaxDomains-1:0]      parity;

    cycle++;
    if (cycle > cycle_limit) fail($sformatf("watchdog at cycle %0d", cycle));

    // Outputs of this cycle against the model
    compare_outputs();

    // Inputs of this cycle
    access    = '0;
    hint      = '0;
    available = '0;
    clk_en    = '0;
    sub       = '0;
    throttle  = '0;
    for (int unsigned m = 0; m < NumModules; m++) begin
      available[m] = available_o[m];
      clk_en[m]    = clk_en_o[m];
      access[m]    = cores[m].next_access(available_o[m]);
      if (force_enable[m]) access[m] = force_value[m];
    end
    for (int unsigned p = 0; p < NumProgressive; p++) sub[p] = sub_clk_en_o[p];
    for (int unsigned d = 0; d < NumDomains; d++) throttle[d] = throttle_o[d];
    access_i = access[NumModules-1:0];
    drive_side_inputs();
    drive_apb();
    hint[NumModules-1:0] = hint_i;
    code   = '0;
    valid  = '0;
    parity = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      code[d]   = sensor_code_i[d];
      valid[d]  = sensor_valid_i[d];
      parity[d] = sensor_parity_i[d];
    end
    rst_ni = !reset_request;
    apb_expected  = regs.respond(rst_ni, psel_i, penable_i, pwrite_i, paddr_i, pwdata_i, pstrb_i);
    apb_described = $sformatf("cycle %0d, %s of %h data %h strobes %b", cycle,
                              pwrite_i ? "write" : "read", paddr_i, pwdata_i, pstrb_i);

    for (int i = HistoryDepth - 1; i > 0; i--) begin
      history_access[i] = history_access[i-1];
      history_clk_en[i] = history_clk_en[i-1];
      history_avail[i]  = history_avail[i-1];
    end
    history_access[0] = access;
    history_clk_en[0] = clk_en;
    history_avail[0]  = available;

    // The rising edge that ends this cycle
    if (reset_request) begin
      regs.reset();
      model.reset();
      monitor.restart();
      real_current.restart();
    end else begin
      regs.before_step();
      monitor.cfg.module_cfg = model.active_cfg.module_cfg;
      monitor.cfg.global_cfg = model.active_cfg.global_cfg;
      monitor.cfg.droop_cfg  = model.active_cfg.droop_cfg;
      monitor.access_clear   = model.access_clear;
      monitor.hint_clear     = model.hint_clear;
      monitor.fault_clear    = model.fault_clear;
      monitor.observe(cycle, access, hint, clk_en, available, sub, throttle);
      real_current.observe(cycle, clk_en, sub);
      monitor.observe_sensors(code, valid, parity);
      model.sense(code, valid, parity);
      if (trace && cycle >= trace_from) begin
        for (int unsigned d = 0; d < NumDomains; d++) begin
          $display("TRACE cycle %0d domain %0d sample %b %0d %b, throttle_o %0d, model %s", cycle, d,
                   valid[d], code[d], parity[d], throttle[d], model.droop[d].describe());
        end
        $write("TRACE cycle %0d admission before the edge\n%s", cycle, model.adm.describe());
      end
      model.step(access, hint);
      regs.after_step(cycle);
      if (regs.swapped) begin
        monitor.commit_domains(model.active_cfg.domain, regs.commit_cycle, cycle);
        monitor.commit_counts(model.active_cfg.sub_count);
      end
      if (trace && (regs.commit_started || regs.decided || regs.swapped)) begin
        $display("TRACE cycle %0d commit: started %b decided %b swapped %b result %p", cycle,
                 regs.commit_started, regs.decided, regs.swapped, regs.result);
      end
      if (trace) begin
        for (int unsigned m = 0; m < NumModules; m++) begin
          if (model.grant[m]) begin
            $display("TRACE cycle %0d grant module %0d %s", cycle, m,
                     model.grant_on[m] ? "ON" : "OFF");
          end
        end
      end
    end
    // Both checkers can fail in one cycle, and the real current tells more.
    if (monitor.errors != 0 && real_current.errors != 0) begin
      fail($sformatf("%s; port checker, %s", real_current.first_error, monitor.first_error));
    end
    if (monitor.errors != 0) fail(monitor.first_error);
    if (real_current.errors != 0) fail(real_current.first_error);
    if (model.errors != 0) fail($sformatf("model: %s", model.first_error));
  endfunction

  // The APB outputs are combinational from the inputs of the cycle, so they are
  // compared just after the inputs settle.
  // With +apb_check_selftest the first expected read value is corrupted, so the
  // run must fail; it shows that the comparison is live.
  function automatic void check_apb_response();
    if (apb_selftest && apb_expected.ready && apb_checked == 0) apb_expected.data[0] ^= 1'b1;
    monitor.check_apb(rst_ni, psel_i, penable_i, pready_o, pslverr_o, prdata_o,
                      apb_expected.error, apb_expected.data, apb_described);
    if (apb_expected.ready) apb_checked++;
    if (monitor.errors != 0) fail(monitor.first_error);
  endfunction

  always @(negedge clk_i) begin
    if (running) begin
      cycle_work();
      ->cycle_done;
      #1;
      check_apb_response();
    end
  end

  task automatic tick();
    /*verilator no_inline_task*/
    @(cycle_done);
  endtask

  task automatic ticks(input int unsigned count);
    /*verilator no_inline_task*/
    repeat (count) tick();
  endtask

  // Reset held for a number of cycles, released at the start of the next tick,
  // then the run-time setup written
  task automatic reset_for(input int unsigned count);
    /*verilator no_inline_task*/
    reset_request = 1'b1;
    ticks(count);
    reset_request = 1'b0;
    apply_setup();
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic void set_access(input int unsigned m, input bit value);
    /*verilator no_inline_task*/
    force_enable[m] = 1'b1;
    force_value[m]  = value;
  endfunction

  function automatic void free_access(input int unsigned m);
    /*verilator no_inline_task*/
    force_enable[m] = 1'b0;
  endfunction

  function automatic void stop_random_traffic();
    /*verilator no_inline_task*/
    for (int unsigned m = 0; m < NumModules; m++) cores[m].random_on = 1'b0;
    random_side_inputs = 1'b0;
    apb_random         = 1'b0;
  endfunction

  // Per-module profiles drawn from the seed; a third of the modules start at once.
  function automatic void random_traffic(input int unsigned pulse_share);
    /*verilator no_inline_task*/
    int unsigned profile;
    for (int unsigned m = 0; m < NumModules; m++) begin
      profile = $urandom_range(4, 0);
      case (profile)
        0:       cores[m].set_random(400, 24, 0);
        1:       cores[m].set_random(60, 8, 0);
        2:       cores[m].set_random(10, 40, 0);
        3:       cores[m].set_random(24, 1, 0);
        default: cores[m].set_random(4, 3, 0);
      endcase
      if ($urandom_range(99, 0) < pulse_share) cores[m].pulse_per_mille = 30;
      if ($urandom_range(2, 0) == 0) cores[m].gap_left = 0;
    end
    random_side_inputs = 1'b1;
    apb_random         = 1'b1;
  endfunction

  function automatic bit cores_busy();
    /*verilator no_inline_task*/
    for (int unsigned m = 0; m < NumModules; m++) begin
      if (cores[m].busy() || (force_enable[m] && force_value[m])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Traffic stops, every request is served and every module that is not flagged
  // gates off.
  task automatic drain(input int unsigned limit);
    /*verilator no_inline_task*/
    longint start;
    bit     settled;
    stop_random_traffic();
    for (int unsigned m = 0; m < NumModules; m++) begin
      if (!force_value[m]) free_access(m);
    end
    start = cycle;
    while (cores_busy()) begin
      if (cycle - start > limit) fail($sformatf("drain: cores still busy after %0d cycles",
                                                limit));
      tick();
    end
    do begin
      if (cycle - start > limit) begin
        fail($sformatf("drain: %0d requests still open after %0d cycles",
                       monitor.open_requests(), limit));
      end
      tick();
      settled = (monitor.open_requests() == 0);
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (clk_en_o[m] && !model.flagged(m)) settled = 1'b0;
      end
    end while (!settled);
  endtask

  function automatic int unsigned flagged_on();
    /*verilator no_inline_task*/
    int unsigned count;
    count = 0;
    for (int unsigned m = 0; m < NumModules; m++) if (clk_en_o[m]) count++;
    return count;
  endfunction

  task automatic wait_available(input int unsigned m, input int unsigned limit);
    /*verilator no_inline_task*/
    longint start;
    start = cycle;
    while (available_o[m] !== 1'b1) begin
      if (cycle - start > limit) fail($sformatf("module %0d not available after %0d cycles", m,
                                                limit));
      tick();
    end
  endtask

  task automatic wait_off(input int unsigned m, input int unsigned limit);
    /*verilator no_inline_task*/
    longint start;
    start = cycle;
    while (clk_en_o[m] !== 1'b0) begin
      if (cycle - start > limit) fail($sformatf("module %0d clock still on after %0d cycles", m,
                                                limit));
      tick();
    end
  endtask

  // Demand held until the module is available, then for extra cycles; returns the
  // last cycle with access high.
  task automatic hold_until_available(input int unsigned m, input int unsigned extra,
                                      output longint last_high);
    /*verilator no_inline_task*/
    set_access(m, 1'b1);
    tick();
    wait_available(m, 400);
    ticks(extra);
    last_high = cycle;
    set_access(m, 1'b0);
  endtask

  function automatic void report_figures();
    /*verilator no_inline_task*/
    monitor.report("  ");
    real_current.report("  ");
    figure("worst_wake_latency", monitor.worst_wake_latency, "cycles from demand to clk_en_o");
    figure("worst_wake_module", monitor.worst_wake_module, "");
    figure("worst_request_to_grant", monitor.worst_grant_latency, "cycles");
    figure("bound_margin_min", monitor.worst_bound_margin, "cycles below the grant bound");
    figure("requests_checked", monitor.bound_checked, "");
    figure("bound_not_applicable", monitor.bound_not_applicable, "");
    begin
      int worst_up;
      int worst_down;
      int worst_window_up;
      int worst_window_down;
      worst_up = 0;
      worst_down = 0;
      worst_window_up = 0;
      worst_window_down = 0;
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (monitor.worst_step_up[d] > worst_up) worst_up = monitor.worst_step_up[d];
        if (monitor.worst_step_down[d] < worst_down) worst_down = monitor.worst_step_down[d];
        if (monitor.worst_window_up[d] > worst_window_up) begin
          worst_window_up = monitor.worst_window_up[d];
        end
        if (monitor.worst_window_down[d] < worst_window_down) begin
          worst_window_down = monitor.worst_window_down[d];
        end
      end
      figure("worst_step_up", worst_up, "");
      figure("worst_step_down", worst_down, "");
      figure("worst_window_up", worst_window_up, "");
      figure("worst_window_down", worst_window_down, "");
      worst_up   = 0;
      worst_down = 0;
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (real_current.worst_up[d] > worst_up) worst_up = real_current.worst_up[d];
        if (real_current.worst_down[d] < worst_down) worst_down = real_current.worst_down[d];
      end
      figure("worst_real_step_up", worst_up, "");
      figure("worst_real_step_down", worst_down, "");
      figure("real_steps_checked", real_current.steps_checked, "");
    end
  endfunction

  `include "bdt_tb_tests.svh"
  `include "bdt_tb_droop_tests.svh"
  `include "bdt_tb_prog_tests.svh"
  `include "bdt_tb_cfg_tests.svh"
  `include "bdt_tb_pair_tests.svh"
  `include "bdt_tb_queue_tests.svh"
  `include "bdt_tb_settle_tests.svh"

  // ==========================================================================
  // Run-time setup
  // ==========================================================================

  // The full-size setups share one build whose reset set is the default one, so
  // after a reset the set of the selected setup is written through the APB slave
  // and committed. Demands and hints are held low meanwhile and given back after.
  task automatic apply_setup();
    /*verilator no_inline_task*/
    bit                  saved_side_inputs;
    bit                  saved_apb_random;
    bit                  saved_apb_directed;
    bit [NumModules-1:0] saved_force_enable;
    bit [NumModules-1:0] saved_force_value;
    bit [NumModules-1:0] saved_hint_value;
    bit [NumModules-1:0] saved_hint_noise;
    domain_cfg_array_t   domains;
    module_cfg_t         module_cfg;
    global_cfg_t         global_cfg;
    logic [31:0]         word;
    longint              request;
    longint              decision;
    longint              swap;
    bit                  accepted;

    if (setup_cfg == ResetConfig) return;
    if (setup_cfg.droop_cfg != ResetConfig.droop_cfg || setup_cfg.sub_count != ResetConfig.sub_count) begin
      fail($sformatf("setup %s changes sensor settings or sub-entry counts, which are not written",
                     setup_name(setup)));
    end

    // Quiet inputs
    saved_side_inputs  = random_side_inputs;
    saved_apb_random   = apb_random;
    saved_apb_directed = apb_directed;
    saved_force_enable = force_enable;
    saved_force_value  = force_value;
    saved_hint_value   = hint_value;
    saved_hint_noise   = hint_noise;
    force_enable       = '1;
    force_value        = '0;
    random_side_inputs = 1'b0;
    hint_value         = '0;
    hint_noise         = '0;

    // Module and global settings, which act at once
    for (int unsigned m = 0; m < NumModules; m++) begin
      module_cfg = setup_cfg.module_cfg[m];
      if (module_cfg != model.active_cfg.module_cfg[m]) begin
        apb_write_word(RegModuleBase + 4 * m, {8'd0, module_cfg.deglitch, module_cfg.settle,
                                               module_cfg.residency, module_cfg.idle_threshold});
      end
    end
    global_cfg = setup_cfg.global_cfg;
    if (global_cfg.aging_threshold != model.active_cfg.global_cfg.aging_threshold) begin
      apb_write_word(RegAging, 32'(global_cfg.aging_threshold));
    end
    if (global_cfg != model.active_cfg.global_cfg) begin
      apb_write_word(RegMonitor, {8'd0, global_cfg.stuck_limit, 12'd0, global_cfg.chatter_limit});
    end

    // Domain set through the shadow registers and a commit
    domains = regs.clean_domains(setup_cfg.domain);
    if (domains != model.active_cfg.domain) begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        for (int unsigned index = 0; index < ShadowWords; index++) begin
          word = domain_word(domains, d, shadow_offset(index));
          if (word != domain_word(regs.shadow, d, shadow_offset(index))) begin
            apb_write_word(shadow_address(d, shadow_offset(index)), word);
          end
        end
      end
      commit_and_follow(request, decision, swap, accepted);
      if (!accepted) fail($sformatf("setup %s: commit rejected with %h", setup_name(setup),
                                    regs.result));
    end
    if (model.active_cfg.module_cfg != setup_cfg.module_cfg ||
        model.active_cfg.global_cfg != setup_cfg.global_cfg || model.active_cfg.domain != domains) begin
      fail($sformatf("setup %s: the register model does not hold the written set",
                     setup_name(setup)));
    end
    $display("  setup %s written by cycle %0d", setup_name(setup), cycle);

    random_side_inputs = saved_side_inputs;
    apb_random         = saved_apb_random;
    apb_directed       = saved_apb_directed;
    force_enable       = saved_force_enable;
    force_value        = saved_force_value;
    hint_value         = saved_hint_value;
    hint_noise         = saved_hint_noise;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_ni             = 1'b0;
    access_i           = '0;
    hint_i             = '0;
    sensor_code_i      = '0;
    sensor_valid_i     = '0;
    sensor_parity_i    = '0;
    paddr_i            = '0;
    psel_i             = 1'b0;
    penable_i          = 1'b0;
    pwrite_i           = 1'b0;
    pwdata_i           = '0;
    pstrb_i            = '0;
    pprot_i            = '0;
    reset_request      = 1'b1;
    force_enable       = '0;
    force_value        = '0;
    hint_value         = '0;
    hint_allowed       = '1;
    hint_noise         = '0;
    fail_context       = "";
    random_side_inputs = 1'b0;
    apb_random         = 1'b0;
    apb_phase          = 0;
    apb_select         = 1'b0;
    apb_enable         = 1'b0;
    apb_directed       = 1'b0;
    apb_addr           = '0;
    apb_write          = 1'b0;
    apb_wdata          = '0;
    apb_strobe         = '0;
    apb_prot           = '0;
    apb_checked        = 0;
    apb_expected       = '{ready: 1'b0, error: 1'b0, data: '0};
    apb_described      = "";
    cycle              = 0;
    cycle_limit        = 10000;
    for (int unsigned d = 0; d < MaxDomains; d++) sensor_offset_last[d] = 0;
    for (int i = 0; i < HistoryDepth; i++) begin
      history_access[i] = '0;
      history_clk_en[i] = '0;
      history_avail[i]  = '0;
    end

    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 1 << 30;
    mismatch_continue = $test$plusargs("mismatch_continue");
    apb_selftest      = $test$plusargs("apb_check_selftest");
    apb_plausible     = $test$plusargs("apb_plausible");
    mismatches        = 0;
    throttle_mismatches = 0;
    first_mismatch    = "";
    hint_per_mille = 0;
    void'($urandom(seed));

    // Run-time setup; the B2 size is a build of its own.
    setup = SETUP;
    if ($value$plusargs("setup=%s", setup_text)) begin
      setup = SetupCount;
      for (int unsigned i = 0; i < SetupCount; i++) if (setup_name(i) == setup_text) setup = i;
      if (setup == SetupCount) fail($sformatf("unknown setup '%s'", setup_text));
      if ((setup == SetupB2) != (SETUP == SetupB2)) begin
        fail($sformatf("setup '%s' needs a build of another size", setup_text));
      end
    end
    setup_cfg = setup_config(setup, PROGRESSIVE_EN);

    model   = new(NumModules, NumDomains, NumEntries, NumProgressive, Floorplan, ProgressiveMap,
                  ResetConfig, PREEMPT_EN, PROGRESSIVE_EN);
    monitor = new(NumModules, NumDomains, NumEntries, NumProgressive, Floorplan, ProgressiveMap,
                  ResetConfig, PREEMPT_EN, PROGRESSIVE_EN);
    regs    = new(NumModules, NumDomains, NumEntries, NumProgressive, Floorplan, ProgressiveMap,
                  ResetConfig, PREEMPT_EN, PROGRESSIVE_EN, DROOP_EN, model);
    // The setup's weights are the silicon's currents, because each setup
    // programs the weights it wants charged truthfully.
    real_current = new(NumModules, NumDomains, NumEntries, NumProgressive, Floorplan,
                       ProgressiveMap, setup_cfg, monitor);
    // With +current_check_selftest every current is raised eightfold, so the
    // real-current check must fail; it shows that the check is live.
    if ($test$plusargs("current_check_selftest")) real_current.scale(8);
    model.reset();
    monitor.droop_en = DROOP_EN;
    model.set_droop(DROOP_EN);
    for (int unsigned m = 0; m < NumModules; m++) cores[m] = new(m);

    // The clock may start with a falling edge at time 0, before any rising edge
    // has applied the reset, so cycles are counted from the first rising edge.
    @(posedge clk_i);
    running = 1'b1;
    $display("bench setup %s, PREEMPT_EN %0d PROGRESSIVE_EN %0d DROOP_EN %0d, test %s, seed %0d",
             setup_name(setup), PREEMPT_EN, PROGRESSIVE_EN, DROOP_EN, test_name, seed);

    test_started = 1'b1;
    if (!test_names.exists(test_name)) fail($sformatf("unknown test '%s'", test_name));
  end

  function automatic void finish_test();
    /*verilator no_inline_task*/
    $display("  %0d cycles, %0d APB access phases checked, commits swapped %0d, rejected %0d",
             cycle, apb_checked, regs.commits_done, regs.commits_rejected);
    $display("  real current checked in %0d domain steps", real_current.steps_checked);
    if (mismatch_continue) $display("  differences from the model: %0d, of them on throttle_o: %0d",
                                    mismatches, throttle_mismatches);
    if (mismatches != 0) fail($sformatf("%0d differences from the model, the first: %s", mismatches,
                                        first_mismatch));
    $display("TEST PASSED");
    $finish;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  // One process per test, so each compiles as a function of its own rather
  // than all of them inlined into one.
  `define BDT_TEST(NAME, TASK) \
  initial begin \
    test_names[NAME] = 1'b1; \
    wait (test_started); \
    if (test_name == NAME) begin \
      TASK(); \
      finish_test(); \
    end \
  end

  `BDT_TEST("droop_throttle_latency", test_droop_throttle_latency)
  `BDT_TEST("droop_l4_fault_kinds", test_droop_l4_fault_kinds)
  `BDT_TEST("droop_l6_fallback_mid_window", test_droop_l6_fallback_mid_window)
  `BDT_TEST("droop_stuck_mid_scale", test_droop_stuck_mid_scale)
  `BDT_TEST("droop_l2_frozen_refusal", test_droop_l2_frozen_refusal)
  `BDT_TEST("droop_random", test_droop_random)
  `BDT_TEST("random", test_random)
  `BDT_TEST("reset_mid_traffic", test_reset_mid_traffic)
  `BDT_TEST("shared_one_side", test_shared_one_side)
  `BDT_TEST("on_off_cancel", test_on_off_cancel)
  `BDT_TEST("l1_off_then_two_on", test_l1_off_then_two_on)
  `BDT_TEST("wake_all_64", test_wake_all)
  `BDT_TEST("o3_parking_race", test_o3_parking_race)
  `BDT_TEST("o4_back_to_back", test_o4_back_to_back)
  `BDT_TEST("sub_clk_follow", test_sub_clk_follow)
  `BDT_TEST("demand_level", test_demand_level)
  `BDT_TEST("b2_shared_latency", test_b2_shared_latency)
  `BDT_TEST("o1_held_hint", test_o1_held_hint)
  `BDT_TEST("hint_stuck", test_hint_stuck)
  `BDT_TEST("stuck_access_limit", test_stuck_access_limit)
  `BDT_TEST("v1_alternate_acceptance", test_v1_alternate_acceptance)
  `BDT_TEST("idle_thresholds", test_idle_thresholds)
  `BDT_TEST("hint_wake_latency", test_hint_wake_latency)
  `BDT_TEST("o2_bypass_and_request", test_o2_bypass_and_request)
  `BDT_TEST("prog_walk", test_prog_walk)
  `BDT_TEST("l5_walk_back", test_l5_walk_back)
  `BDT_TEST("prog_reversal_on", test_prog_reversal_on)
  `BDT_TEST("prog_reversal_off", test_prog_reversal_off)
  `BDT_TEST("l5_commit_count", test_l5_commit_count)
  `BDT_TEST("prog_off_dropped_by_freeze", test_prog_off_dropped_by_freeze)
  `BDT_TEST("settle_waking", test_settle_waking)
  `BDT_TEST("settle_progressive", test_settle_progressive)
  `BDT_TEST("cfg_o5_commit_pending", test_cfg_o5_commit_pending)
  `BDT_TEST("cfg_l3_busy_refusal", test_cfg_l3_busy_refusal)
  `BDT_TEST("cfg_reject_order", test_cfg_reject_order)
  `BDT_TEST("cfg_reject_weight_normal", test_cfg_reject_weight_normal)
  `BDT_TEST("cfg_reject_weight_fallback", test_cfg_reject_weight_fallback)
  `BDT_TEST("cfg_reject_no_domain", test_cfg_reject_no_domain)
  `BDT_TEST("cfg_telemetry", test_cfg_telemetry)
  `BDT_TEST("apb_map", test_apb_map)
  `BDT_TEST("apb_strobes_prot", test_apb_strobes_prot)
  `BDT_TEST("apb_irq_flags", test_apb_irq_flags)
  `BDT_TEST("apb_reset", test_apb_reset)
  `BDT_TEST("chatter_lowered_limit", test_chatter_lowered_limit)
  `BDT_TEST("chatter_clear_unavailable", test_chatter_clear_unavailable)
  `BDT_TEST("q2_commit_permutes_order", test_q2_commit_permutes_order)
  `BDT_TEST("q2_effective_enable_load", test_q2_effective_enable_load)
  `BDT_TEST("cfg_reject_sub_count", test_cfg_reject_sub_count)
  `BDT_TEST("cfg_sub_count_commit", test_cfg_sub_count_commit)
  `BDT_TEST("r2_commit_during_walk", test_r2_commit_during_walk)
  `BDT_TEST("r2_registered_request", test_r2_registered_request)
  `BDT_TEST("r2_reject_weight_in_use", test_r2_reject_weight_in_use)
  `BDT_TEST("r2_reject_held_pair", test_r2_reject_held_pair)
  `BDT_TEST("r2_reversal_across_commit", test_r2_reversal_across_commit)
  `BDT_TEST("r2_enable_across_commit", test_r2_enable_across_commit)
  `BDT_TEST("r2_busy_on_load", test_r2_busy_on_load)
  `BDT_TEST("r2_hint_after_load", test_r2_hint_after_load)
  `BDT_TEST("prog_charge_cycle", test_prog_charge_cycle)
  `BDT_TEST("prog_charge_window", test_prog_charge_window)

  `undef BDT_TEST

endmodule
