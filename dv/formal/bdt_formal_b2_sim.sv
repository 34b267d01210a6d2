// ============================================================================
// bdt_formal_b2_sim.sv : review case B2 over every queue order
// ============================================================================

`include "bdt_assert.svh"

module bdt_formal_b2_sim;
  import bdt_pkg::*;
  import bdt_formal_pkg::*;

  localparam int unsigned NumModules   = FormalModules;
  localparam int unsigned NumDomains   = FormalDomains;
  localparam int unsigned NumEntries   = FormalEntries;
  localparam int unsigned Orders       = 720;
  localparam int unsigned LatencyBound = 48;
  localparam int unsigned RunCycles    = 120;
  localparam int unsigned Shared       = 0;

  // A threshold at or above the bound makes no request urgent before its
  // wait has reached the bound, so every such threshold runs as this one.
  localparam int unsigned AgingLast    = LatencyBound;

  localparam floorplan_t B2Floorplan = formal_b2_floorplan(Shared);

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                         clk;
  logic                         rst_n;
  domain_cfg_t [NumDomains-1:0] domain_cfg;
  age_t                         aging_threshold;

  request_t [NumModules-1:0]         req;
  logic     [NumModules-1:0]         grant;
  logic     [NumModules-1:0]         grant_on;
  logic     [NumModules-1:0]         in_flight;
  logic     [NumModules-1:0]         module_off;
  logic     [NumModules-1:0]         clk_en;
  logic     [NumModules-1:0]         available;
  logic     [0:0][MaxSubEntries-1:0] sub_clk_en;
  sum_t     [NumDomains-1:0]         step_report;
  logic                              s2_busy;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Every module demands from the first cycle after reset and is never
  // idle, hinted or frozen, as in the formal top of the case.
  bdt_formal_dut #(
    .FLOORPLAN (B2Floorplan)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .domain_cfg_i      (domain_cfg),
    .aging_threshold_i (aging_threshold),
    .module_cfg_i      ('0),
    .demand_i          ('1),
    .idle_i            ('0),
    .hint_i            ('0),
    .freeze_i          ('0),
    .fallback_i        ('0),
    .sub_count_i       ('0),
    .req_o             (req),
    .grant_o           (grant),
    .grant_on_o        (grant_on),
    .in_flight_o       (in_flight),
    .module_off_o      (module_off),
    .clk_en_o          (clk_en),
    .available_o       (available),
    .sub_clk_en_o      (sub_clk_en),
    .step_o            (step_report),
    .s2_busy_o         (s2_busy)
  );

  logic cfg_valid;
  logic weights_ok;
  logic modules_ok;
  logic orders_ok;

  bdt_formal_cfg_check #(
    .FLOORPLAN (B2Floorplan)
  ) u_cfg_check (
    .domain_cfg_i (domain_cfg),
    .weights_ok_o (weights_ok),
    .modules_ok_o (modules_ok),
    .orders_ok_o  (orders_ok),
    .valid_o      (cfg_valid)
  );

  // ==========================================================================
  // Request protocol and grant schedule of the case
  // ==========================================================================

  // Every module holds an ON request from the request cycle until its grant
  // and none afterwards, and is OFF until its grant (task b2_protocol). Every
  // window from the first grant serves exactly one module of each domain
  // (the grant schedule of task b2_free).
  localparam int unsigned CycleWidth    = 7;
  localparam int unsigned RequestCycle  = 1;
  localparam int unsigned FirstGrant    = RequestCycle + 1;
  localparam int unsigned SlotShift     = $clog2(WindowLength);
  localparam int unsigned CountWidth    = 3;

  localparam logic [1:0][NumModules-1:0] DomainModules = b2_domain_modules(B2Floorplan);

  logic [CycleWidth-1:0]      cycle_q;
  logic [NumModules-1:0]      granted_q;
  logic [NumModules-1:0]      served;
  logic [CycleWidth-1:0]      since_first;
  logic [CountWidth-1:0]      slots;
  logic [1:0][CountWidth-1:0] served_count;
  logic [1:0]                 schedule_ok;
  int unsigned                schedule_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q   <= '0;
      granted_q <= '0;
    end else begin
      cycle_q   <= (&cycle_q) ? cycle_q : cycle_q + 1'b1;
      granted_q <= granted_q | grant;
    end
  end

  always_comb begin
    served      = granted_q | grant;
    since_first = cycle_q - CycleWidth'(FirstGrant);
    if (cycle_q < CycleWidth'(FirstGrant)) begin
      slots = '0;
    end else if ((since_first >> SlotShift) >= CycleWidth'(NumEntries - 1)) begin
      slots = CountWidth'(NumEntries);
    end else begin
      slots = CountWidth'(since_first >> SlotShift) + 1'b1;
    end
    for (int unsigned d = 0; d < 2; d++) begin
      served_count[d] = '0;
      for (int unsigned m = 0; m < NumModules; m++) begin
        served_count[d] += CountWidth'(served[m] && DomainModules[d][m]);
      end
      schedule_ok[d] = served_count[d] == slots;
    end
  end

  for (genvar m = 0; m < NumModules; m++) begin : g_module
    request_t expected;

    assign expected = (cycle_q >= CycleWidth'(RequestCycle) && !granted_q[m])
                    ? '{valid: 1'b1, dir: DirOn} : '0;

    `BDT_ASSERT(a_b2_request, req[m] == expected, clk, rst_n)
    `BDT_ASSERT(a_b2_off, module_off[m] == !granted_q[m], clk, rst_n)
  end

  `BDT_ASSERT(a_b2_schedule, schedule_ok == '1, clk, rst_n)

  always @(posedge clk) begin
    if (rst_n && cycle_q >= CycleWidth'(FirstGrant) && served != '1) begin
      schedule_cycles <= schedule_cycles + 1;
    end
  end

  // ==========================================================================
  // Queue orders
  // ==========================================================================

  entry_id_t [Orders-1:0][NumEntries-1:0] permutation;

  // Every permutation of the six entries, in lexicographic order
  task automatic list_permutations();
    entry_id_t [NumEntries-1:0] order;
    entry_id_t                  swap;
    int                         i;
    int                         j;
    for (int unsigned p = 0; p < NumEntries; p++) order[p] = entry_id_t'(p);
    for (int unsigned n = 0; n < Orders; n++) begin
      permutation[n] = order;
      i = NumEntries - 2;
      while (i >= 0 && order[i] >= order[i+1]) i--;
      if (i >= 0) begin
        j = NumEntries - 1;
        while (order[j] <= order[i]) j--;
        swap     = order[i];
        order[i] = order[j];
        order[j] = swap;
        for (int unsigned k = 0; k < (NumEntries - 1 - i) / 2; k++) begin
          swap                  = order[i+1+k];
          order[i+1+k]          = order[NumEntries-1-k];
          order[NumEntries-1-k] = swap;
        end
      end
    end
  endtask

  // ==========================================================================
  // One configuration
  // ==========================================================================

  function automatic domain_cfg_t b2_domain(input weight_t level,
                                            input entry_id_t [NumEntries-1:0] order);
    domain_cfg_t cfg;
    cfg          = '0;
    cfg.normal   = '{up: 8'(level), down: 8'(level), window_up: 10'(level),
                     window_down: 10'(level)};
    cfg.fallback = cfg.normal;
    for (int unsigned p = 0; p < NumEntries; p++) begin
      cfg.order[p]        = order[p];
      cfg.entry[p].enable = 1'b1;
      cfg.entry[p].weight = level;
    end
    return cfg;
  endfunction

  int unsigned worst;
  int unsigned runs;

  // Returns the longest wait from registration to grant, or a value above
  // the bound when a request is lost or the requests are not registered in
  // one cycle.
  task automatic run_case(input weight_t level, input int unsigned order0,
                          input int unsigned order1, input int unsigned threshold,
                          output int unsigned longest);
    int                    registered;
    logic [NumModules-1:0] granted;
    domain_cfg = '0;
    domain_cfg[0] = b2_domain(level, permutation[order0]);
    domain_cfg[1] = b2_domain(level, permutation[order1]);
    for (int unsigned d = 2; d < NumDomains; d++) begin
      for (int unsigned p = 0; p < NumEntries; p++) domain_cfg[d].order[p] = entry_id_t'(p);
    end
    aging_threshold = age_t'(threshold);
    registered      = -1;
    granted         = '0;
    longest         = 0;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 1; c <= RunCycles && granted != '1; c++) begin
      @(posedge clk);
      if (registered < 0 && req != '0) begin
        registered = c;
        for (int unsigned m = 0; m < NumModules; m++) begin
          if (!req[m].valid || req[m].dir != DirOn) longest = RunCycles;
        end
      end
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (grant[m] && !granted[m]) begin
          granted[m] = 1'b1;
          if (registered < 0 || !grant_on[m]) longest = RunCycles;
          else if (c - registered > longest) longest = c - registered;
        end
      end
      @(negedge clk);
    end
    if (granted != '1) longest = RunCycles;
    runs++;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  // The orders of domain 0 from +first to +last - 1 against the orders of
  // domain 1 from +first1 to +last1 - 1 and every threshold from 0 to the
  // bound, at weight +level. Orders 0 to 119 are those with entry 0, the
  // shared module, at position 0.
  task automatic run_orders();
    int unsigned first;
    int unsigned last;
    int unsigned first1;
    int unsigned last1;
    int unsigned level;
    int unsigned longest;
    int unsigned failures;
    if (!$value$plusargs("first=%d", first)) first = 0;
    if (!$value$plusargs("last=%d", last)) last = Orders;
    if (!$value$plusargs("first1=%d", first1)) first1 = 0;
    if (!$value$plusargs("last1=%d", last1)) last1 = Orders;
    if (!$value$plusargs("level=%d", level)) level = 1;
    failures = 0;
    list_permutations();
    for (int unsigned order0 = first; order0 < last; order0++) begin
      for (int unsigned order1 = first1; order1 < last1; order1++) begin
        for (int unsigned threshold = 0; threshold <= AgingLast; threshold++) begin
          run_case(weight_t'(level), order0, order1, threshold, longest);
          if (!cfg_valid) begin
            $display("TEST FAILED: configuration breaks the commit rules");
            $fatal(1);
          end
          if (longest > worst) worst = longest;
          if (longest > LatencyBound) begin
            failures++;
            if (failures <= 10) begin
              $display("order %0d of domain 0, order %0d of domain 1, threshold %0d: wait %0d",
                       order0, order1, threshold, longest);
            end
          end
        end
      end
    end
    $display("b2_orders: grant schedule checked in %0d cycles", schedule_cycles);
    $display("FIGURE b2_orders_runs %0d", runs);
    $display("FIGURE b2_orders_worst_wait %0d", worst);
    $display("b2_orders: %0d configurations at level %0d, longest wait %0d cycles, %0d above %0d",
             runs, level, worst, failures, LatencyBound);
    if (failures != 0) begin
      $display("TEST FAILED: %0d configurations wait past %0d cycles", failures, LatencyBound);
      $fatal(1);
    end
  endtask

  // Random configurations over every order of both domains, every threshold
  // from 0 to the bound and every level, +samples of them
  task automatic run_sample();
    int unsigned samples;
    int unsigned order0;
    int unsigned order1;
    int unsigned threshold;
    int unsigned level;
    int unsigned longest;
    int unsigned failures;
    if (!$value$plusargs("samples=%d", samples)) samples = 1000;
    failures = 0;
    list_permutations();
    for (int unsigned n = 0; n < samples; n++) begin
      order0    = $urandom % Orders;
      order1    = $urandom % Orders;
      threshold = $urandom % (AgingLast + 1);
      level     = 1 + $urandom % ((1 << WeightWidth) - 1);
      run_case(weight_t'(level), order0, order1, threshold, longest);
      if (!cfg_valid) begin
        $display("TEST FAILED: configuration breaks the commit rules");
        $fatal(1);
      end
      if (longest > worst) worst = longest;
      if (longest > LatencyBound) begin
        failures++;
        if (failures <= 10) begin
          $display("orders %0d and %0d, threshold %0d, level %0d: wait %0d", order0, order1,
                   threshold, level, longest);
        end
      end
    end
    $display("FIGURE b2_sample_runs %0d", runs);
    $display("FIGURE b2_sample_worst_wait %0d", worst);
    $display("b2_sample: grant schedule checked in %0d cycles", schedule_cycles);
    $display("b2_sample: %0d configurations, longest wait %0d cycles, %0d above %0d", runs, worst,
             failures, LatencyBound);
    if (failures != 0) begin
      $display("TEST FAILED: %0d configurations wait past %0d cycles", failures, LatencyBound);
      $fatal(1);
    end
  endtask

  string       test_name;
  int unsigned seed;

  initial begin
    rst_n           = 1'b0;
    domain_cfg      = '0;
    aging_threshold = '0;
    worst           = 0;
    runs            = 0;
    schedule_cycles = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    case (test_name)
      "orders": run_orders();
      "sample": run_sample();
      default: begin
        $display("TEST FAILED: unknown test '%s'", test_name);
        $fatal(1);
      end
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
