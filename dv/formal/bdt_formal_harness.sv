// ============================================================================
// bdt_formal_harness.sv : admission and availability proofs, formal size
// ============================================================================

module bdt_formal_harness
  import bdt_pkg::*;
  import bdt_formal_pkg::*;
#(
  parameter int unsigned PROPERTY       = 1,
  parameter bit          COVER          = 1'b0,
  parameter bit          PROGRESSIVE    = 1'b1,
  parameter bit          FREE_SUB_COUNT = 1'b0,
  parameter bit          SHARED_CASE    = 1'b0,
  parameter bit          STARVE_CASE    = 1'b0,
  parameter bit          ASSUME_EDGES   = 1'b0,
  parameter bit          ASSUME_STEP    = 1'b0,
  parameter bit          ASSUME_ENGINE  = 1'b0,
  parameter logic [7:0]  REQUESTS       = 8'hff,
  parameter int unsigned AGING_MIN      = 0,
  parameter int unsigned AGING_MAX      = 255
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  domain_cfg_t [FormalDomains-1:0]     domain_cfg_i,
  input  age_t                                aging_threshold_i,
  input  module_cfg_t [FormalModules-1:0]     module_cfg_i,
  input  logic        [FormalModules-1:0]     demand_i,
  input  logic        [FormalModules-1:0]     idle_i,
  input  logic        [FormalModules-1:0]     hint_i,
  input  logic        [FormalDomains-1:0]     freeze_i,
  input  logic        [FormalDomains-1:0]     fallback_i,
  input  sub_count_t                          sub_count_i
);

  localparam int unsigned NumModules   = FormalModules;
  localparam int unsigned NumDomains   = FormalDomains;
  localparam int unsigned NumEntries   = FormalEntries;
  localparam int unsigned LatencyBound = 48;
  localparam int unsigned WaitWidth    = 7;
  localparam int unsigned RiseWidth    = 7;

  // Property groups, one per proof task
  localparam int unsigned PropBudget    = 1;
  localparam int unsigned PropEdges     = 2;
  localparam int unsigned PropAvailable = 3;
  localparam int unsigned PropRequests  = 4;
  localparam int unsigned PropLatency   = 5;
  localparam int unsigned PropStep      = 6;
  localparam int unsigned PropProtocol  = 7;

  // The protocol task runs in the latency class with fallback free, the
  // class of bdt_formal_latency.
  localparam bit LatencyClass = PROPERTY == PropLatency || PROPERTY == PropProtocol;

  // ==========================================================================
  // Progressive row
  // ==========================================================================

  localparam int unsigned ProgModule    = FormalProgModule;
  localparam int unsigned ProgCount     = FormalProgCount;
  localparam int unsigned PositionWidth = 4;

  localparam logic [NumModules-1:0] Progressive = PROGRESSIVE ? NumModules'(1) << ProgModule : '0;

  localparam progressive_map_t ProgressiveMap = formal_progressive_map(PROGRESSIVE);

  // ==========================================================================
  // Directed and reset configurations
  // ==========================================================================

  // Directed case: module 6 is shared by domains 0 and 1 at weight 2 against
  // a window budget of 3, and modules 0 and 2 carry weight 2 in one domain
  // each. Every other weight is 0 and every candidate is enabled.
  typedef domain_cfg_t [NumDomains-1:0] formal_domain_cfg_t;

  function automatic formal_domain_cfg_t shared_case_cfg();
    formal_domain_cfg_t cfg;
    cfg = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      cfg[d].normal   = '{up: 8'd2, down: 8'd2, window_up: 10'd3, window_down: 10'd3};
      cfg[d].fallback = cfg[d].normal;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        cfg[d].order[e]        = entry_id_t'(e);
        cfg[d].entry[e].enable = FormalFloorplan[d][e].valid;
        if (FormalFloorplan[d][e].valid && d < 2
            && FormalFloorplan[d][e].module_id inside {module_id_t'(0), module_id_t'(2),
                                                       module_id_t'(6)}) begin
          cfg[d].entry[e].weight = weight_t'(2);
        end
      end
    end
    return cfg;
  endfunction

  localparam formal_domain_cfg_t SharedCaseCfg = shared_case_cfg();

  // Two-request case: modules 6 and 8 are shared by domains 0 and 1, and
  // modules 0, 1 and 9 in domain 0 and 2, 3 and 10 in domain 1 are certain.
  // Every one of them carries weight 1 against budgets of 1, so each grant
  // closes its domains for a whole window. Modules 4, 5 and 7 weigh 0.
  function automatic formal_domain_cfg_t starve_case_cfg();
    formal_domain_cfg_t cfg;
    module_id_t         id;
    cfg = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      cfg[d].normal   = '{up: 8'd1, down: 8'd1, window_up: 10'd1, window_down: 10'd1};
      cfg[d].fallback = cfg[d].normal;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        id                     = FormalFloorplan[d][e].module_id;
        cfg[d].order[e]        = entry_id_t'(e);
        cfg[d].entry[e].enable = FormalFloorplan[d][e].valid
                              && !(d >= 1 && id == module_id_t'(9))
                              && !(d == 2 && id == module_id_t'(8))
                              && !(d == 3 && id == module_id_t'(10));
        if (FormalFloorplan[d][e].valid && d < 2
            && !(id inside {module_id_t'(4), module_id_t'(5), module_id_t'(7)})) begin
          cfg[d].entry[e].weight = weight_t'(1);
        end
      end
    end
    return cfg;
  endfunction

  localparam formal_domain_cfg_t StarveCaseCfg = starve_case_cfg();

  // Reset values of the scan-order copies: the directed case, or identity
  // orders with every entry enabled. A free configuration that differs from
  // it makes the first cycle after reset a changed-order cycle, as a commit
  // does at the top level.
  function automatic domain_cfg_array_t reset_domain_cfg();
    domain_cfg_array_t cfg;
    cfg = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (SHARED_CASE) begin
        cfg[d] = SharedCaseCfg[d];
      end else begin
        for (int unsigned e = 0; e < MaxEntries; e++) begin
          cfg[d].order[e]        = entry_id_t'(e % NumEntries);
          cfg[d].entry[e].enable = e < NumEntries && FormalFloorplan[d][e].valid;
        end
      end
    end
    return cfg;
  endfunction

  localparam domain_cfg_array_t ResetDomainCfg = reset_domain_cfg();

  // ==========================================================================
  // Free configuration and inputs
  // ==========================================================================

  // Every input of this top level is free in each cycle. The configuration
  // inputs are held to their first value, which makes them free constants.
  logic first_q = 1'b1;
  logic rst_n;

  always @(posedge clk_i) first_q <= 1'b0;

  // Reset is low in the first cycle. The safety runs may reset again at any
  // time.
  assign rst_n = !first_q && (LatencyClass || rst_ni);

  domain_cfg_t [NumDomains-1:0] domain_cfg;
  age_t                         aging_threshold;
  module_cfg_t [NumModules-1:0] module_cfg;
  sub_count_t                   sub_count_free;

  always @(posedge clk_i) begin
    domain_cfg      <= domain_cfg_i;
    aging_threshold <= aging_threshold_i;
    module_cfg      <= module_cfg_i;
    sub_count_free  <= sub_count_i;
  end

  always @(posedge clk_i) begin
    if (!first_q) begin
      assume (domain_cfg_i == domain_cfg);
      assume (aging_threshold_i == aging_threshold);
      assume (module_cfg_i == module_cfg);
    end
  end

  // The programmable count is free in every cycle, from 2 to the largest
  // count; the build-time count is a constant.
  sub_count_t sub_count;

  assign sub_count = !PROGRESSIVE   ? '0
                   : FREE_SUB_COUNT ? sub_count_free
                   :                  sub_count_t'(ProgCount);

  always @(posedge clk_i) begin
    if (FREE_SUB_COUNT) begin
      assume (sub_count_free >= sub_count_t'(2));
      assume (sub_count_free <= sub_count_t'(MaxSubEntries));
    end
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================

  request_t [NumModules-1:0]                  req;
  logic     [NumModules-1:0]                  grant;
  logic     [NumModules-1:0]                  grant_on;
  logic     [NumModules-1:0]                  in_flight;
  logic     [NumModules-1:0]                  module_off;
  logic     [NumModules-1:0]                  clk_en;
  logic     [NumModules-1:0]                  available;
  logic     [0:0][MaxSubEntries-1:0]          sub_clk_en;
  sum_t     [NumDomains-1:0]                  step_report;
  logic                                       s2_busy;
  logic     [NumModules-1:0]                  demand;
  logic     [NumModules-1:0]                  idle;
  logic     [NumModules-1:0]                  hint;
  logic     [NumDomains-1:0]                  freeze;
  logic     [NumDomains-1:0]                  fallback;

  bdt_formal_dut #(
    .NUM_PROGRESSIVE  (1),
    .PROGRESSIVE_MAP  (ProgressiveMap),
    .RESET_DOMAIN_CFG (ResetDomainCfg)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .domain_cfg_i      (domain_cfg),
    .aging_threshold_i (aging_threshold),
    .module_cfg_i      (module_cfg),
    .demand_i          (demand),
    .idle_i            (idle),
    .hint_i            (hint),
    .freeze_i          (freeze),
    .fallback_i        (fallback),
    .sub_count_i       (sub_count),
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

  // ==========================================================================
  // Latency class
  // ==========================================================================

  // Once a module's request has been registered, its demand, hint and idle
  // stay low: it requests at most once and never withdraws. An ON request
  // that appears in the cycle of its own bypass grant does not count, so a
  // module woken by the bypass can still make an OFF request.
  logic [NumModules-1:0] requested_q;
  logic [NumModules-1:0] quiet;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      quiet[m] = requested_q[m]
              || (req[m].valid && !(req[m].dir == DirOn && grant[m] && grant_on[m]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) requested_q <= '0;
    else         requested_q <= quiet;
  end

  // In the directed case only modules 0, 2 and 6 demand, within the first
  // eight cycles after reset, and nothing is hinted or idle.
  localparam logic [NumModules-1:0] CaseModules = NumModules'(11'b000_0100_0101);

  logic [3:0]            cycle_q;
  logic [NumModules-1:0] case_mask;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n)           cycle_q <= '0;
    else if (!cycle_q[3]) cycle_q <= cycle_q + 1'b1;
  end

  // In the two-request case the shared modules and the certain modules of
  // domain 0 may demand in the first cycle after reset, and those of domain
  // 1 in cycles 23 to 25. A freer schedule left the solver at the frame of
  // the counterexample for minutes.
  localparam logic [NumModules-1:0] FirstModules  = NumModules'(11'b011_0100_0011);
  localparam logic [NumModules-1:0] SecondModules = NumModules'(11'b100_0000_1100);

  logic [5:0] case_cycle_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n)                case_cycle_q <= '0;
    else if (!case_cycle_q[5]) case_cycle_q <= case_cycle_q + 1'b1;
  end

  logic second_window;

  assign second_window = case_cycle_q >= 6'd22 && case_cycle_q <= 6'd24;

  assign case_mask = (SHARED_CASE && cycle_q[3])           ? '0
                   : SHARED_CASE                           ? CaseModules
                   : (STARVE_CASE && case_cycle_q == 6'd0) ? FirstModules
                   : (STARVE_CASE && second_window)        ? SecondModules
                   : STARVE_CASE                           ? '0
                   :                                         '1;

  localparam bit Directed = SHARED_CASE || STARVE_CASE;

  assign demand = (LatencyClass ? demand_i & ~quiet : demand_i) & case_mask;
  assign idle   = (LatencyClass ? idle_i & ~quiet   : idle_i) & {NumModules{!Directed}};
  assign hint   = (LatencyClass ? hint_i & ~quiet   : hint_i) & {NumModules{!Directed}};
  assign freeze   = LatencyClass ? '0 : freeze_i;
  assign fallback = (PROPERTY == PropLatency) ? '0 : fallback_i;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  logic                                     cfg_valid;
  logic                                     weights_ok;
  logic                                     modules_ok;
  logic                                     orders_ok;
  logic    [NumModules-1:0][NumDomains-1:0] enabled;
  weight_t [NumModules-1:0][NumDomains-1:0] weight;
  logic    [NumModules-1:0]                 shared;

  bdt_formal_cfg_check u_cfg_check (
    .domain_cfg_i (domain_cfg),
    .weights_ok_o (weights_ok),
    .modules_ok_o (modules_ok),
    .orders_ok_o  (orders_ok),
    .valid_o      (cfg_valid)
  );

  bdt_formal_membership u_membership (
    .domain_cfg_i (domain_cfg),
    .enabled_o    (enabled),
    .weight_o     (weight),
    .shared_o     (shared)
  );


  // The latency class bounds the aging threshold (interface, Section 7.12).
  always @(posedge clk_i) begin
    assume (cfg_valid);
    if (SHARED_CASE) assume (domain_cfg == SharedCaseCfg);
    if (STARVE_CASE) assume (domain_cfg == StarveCaseCfg);
    if (LatencyClass) begin
      assume (aging_threshold >= age_t'(AGING_MIN));
      assume (aging_threshold <= age_t'(AGING_MAX));
    end
  end

  // ==========================================================================
  // Previous-cycle observations
  // ==========================================================================

  request_t [NumModules-1:0]                 req_q;
  logic     [NumModules-1:0]                 clk_en_q;
  logic     [MaxSubEntries-1:0]              sub_clk_en_q;
  logic     [NumModules-1:0]                 grant_q;
  logic     [NumModules-1:0]                 grant_on_q;
  logic     [NumModules-1:0]                 wake_q;
  logic     [NumModules-1:0]                 park_q;
  logic     [NumModules-1:0]                 bypass_q;
  logic     [NumModules-1:0]                 in_flight_q;
  logic     [NumDomains-1:0]                 freeze_q;
  logic     [NumDomains-1:0]                 fallback_q;
  logic     [NumDomains-1:0]                 fallback_s1_q;
  logic     [NumDomains-1:0]                 fallback_s2_q;
  sum_t     [NumDomains-1:0]                 step_report_q;
  logic     [NumModules-1:0][RiseWidth-1:0]  rise_age_q;
  logic     [NumModules-1:0]                 settled_clock;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_q         <= '0;
      clk_en_q      <= '0;
      sub_clk_en_q  <= '0;
      grant_q       <= '0;
      grant_on_q    <= '0;
      wake_q        <= '0;
      park_q        <= '0;
      bypass_q      <= '0;
      in_flight_q   <= '0;
      freeze_q      <= '0;
      fallback_q    <= '0;
      fallback_s1_q <= '0;
      fallback_s2_q <= '0;
      step_report_q <= '0;
      rise_age_q    <= '0;
    end else begin
      req_q         <= req;
      clk_en_q      <= clk_en;
      sub_clk_en_q  <= sub_clk_en[0];
      grant_q       <= grant;
      grant_on_q    <= grant_on;
      wake_q        <= demand | hint;
      park_q        <= idle & ~(demand | hint);
      in_flight_q   <= in_flight;
      freeze_q      <= freeze;
      fallback_q    <= fallback;
      fallback_s1_q <= fallback_q;
      fallback_s2_q <= fallback_s1_q;
      step_report_q <= step_report;
      for (int unsigned m = 0; m < NumModules; m++) begin
        bypass_q[m]   <= hint[m] && module_off[m] && !req[m].valid && !in_flight[m];
        rise_age_q[m] <= !settled_clock[m]   ? '0
                       : (&rise_age_q[m])    ? rise_age_q[m]
                       : rise_age_q[m] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sequence position
  // ==========================================================================

  // The position counts the progressive module's ON grants less its OFF
  // grants. A programmable count is taken only while the position is 0.
  logic [PositionWidth-1:0] position_q;
  logic [PositionWidth-1:0] position_before_q;
  sub_count_t               count_q;
  sub_count_t               count;
  logic [MaxSubEntries-1:0] sub_expected;
  logic [MaxSubEntries-1:0] sub_rise;
  logic [MaxSubEntries-1:0] sub_fall;

  assign count = (position_q == '0) ? sub_count : count_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      position_q        <= '0;
      position_before_q <= '0;
      count_q           <= '0;
    end else begin
      position_before_q <= position_q;
      count_q           <= count;
      if (grant[ProgModule] && grant_on[ProgModule]) begin
        position_q <= position_q + 1'b1;
      end else if (grant[ProgModule]) begin
        position_q <= position_q - 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < MaxSubEntries; k++) begin
      sub_expected[k] = PositionWidth'(k) < position_q && k < int'(count);
    end
  end

  assign sub_rise = sub_clk_en[0] & ~sub_clk_en_q;
  assign sub_fall = ~sub_clk_en[0] & sub_clk_en_q;

  // A step of a module is a clock-enable edge, or for the progressive
  // module a sub-clock edge, and it clocks in once the last sub-entry is on.
  logic [NumModules-1:0] rise;
  logic [NumModules-1:0] fall;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      rise[m]          = Progressive[m] ? sub_rise != '0 : clk_en[m] && !clk_en_q[m];
      fall[m]          = Progressive[m] ? sub_fall != '0 : !clk_en[m] && clk_en_q[m];
      settled_clock[m] = Progressive[m] ? count != '0 && sub_clk_en[0][count-1'b1] : clk_en[m];
    end
  end

  // ==========================================================================
  // Domain steps from the clock enables
  // ==========================================================================

  sum_t [NumDomains-1:0] step;
  sum_t [NumDomains-1:0] window;
  logic [NumDomains-1:0] step_ok;
  logic [NumDomains-1:0] window_ok;
  logic [NumDomains-1:0] charged;
  logic [NumDomains-1:0] engine_charged;

  // One signed weight per module, summed in module order. The engine sums
  // the same operands in entry order, which is module order in every
  // floorplan, so the solvers only have to match the adder trees. The edge
  // checks prove that a progressive module changes one sub-clock per cycle.
  always_comb begin
    sum_t operand;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      step[d]           = '0;
      charged[d]        = 1'b0;
      engine_charged[d] = 1'b0;
      for (int unsigned m = 0; m < NumModules; m++) begin
        operand = !enabled[m][d] ? '0
                : rise[m]        ? sum_t'(weight[m][d])
                : fall[m]        ? -sum_t'(weight[m][d])
                :                  '0;
        step[d]           = step[d] + operand;
        charged[d]        = charged[d] || (enabled[m][d] && (rise[m] || fall[m]));
        engine_charged[d] = engine_charged[d] || (enabled[m][d] && grant[m]);
      end
    end
  end

  // A step at the clock enables in cycle t was accepted by S1 in t - 2,
  // under the fallback input of t - 3.
  sum_t [NumDomains-1:0][WindowLength-2:0] step_history;

  bdt_formal_window u_step_window (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .domain_cfg_i (domain_cfg),
    .step_i       (step),
    .charged_i    (charged),
    .fallback_i   (fallback_s2_q),
    .window_o     (window),
    .history_o    (step_history),
    .step_ok_o    (step_ok),
    .window_ok_o  (window_ok)
  );

  // The engine's own steps against the same budgets, the lemma proved on
  // the engine alone by bdt_formal_engine
  sum_t [NumDomains-1:0] engine_window;
  logic [NumDomains-1:0] engine_step_ok;
  logic [NumDomains-1:0] engine_window_ok;
  logic [NumDomains-1:0] engine_charged_q;

  sum_t [NumDomains-1:0][WindowLength-2:0] engine_history;
  sum_t [NumDomains-1:0][WindowLength-2:0] engine_history_q;

  bdt_formal_window u_engine_window (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .domain_cfg_i (domain_cfg),
    .step_i       (step_report),
    .charged_i    (engine_charged),
    .fallback_i   (fallback_s1_q),
    .window_o     (engine_window),
    .history_o    (engine_history),
    .step_ok_o    (engine_step_ok),
    .window_ok_o  (engine_window_ok)
  );

  // The clock-enable window of cycle t is the engine's window of t - 1.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      engine_history_q <= '0;
      engine_charged_q <= '0;
    end else begin
      engine_history_q <= engine_history;
      engine_charged_q <= engine_charged;
    end
  end

  // ==========================================================================
  // Request shadow
  // ==========================================================================

  logic [NumModules-1:0]                new_req;
  logic [NumModules-1:0]                open;
  logic [NumModules-1:0]                open_on;
  logic [NumModules-1:0]                dropped;
  logic [NumModules-1:0][WaitWidth-1:0] wait_cycles;
  logic [NumModules-1:0]                frozen;

  bdt_formal_shadow #(
    .NUM_MODULES (NumModules),
    .WAIT_WIDTH  (WaitWidth)
  ) u_shadow (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .req_i       (req),
    .grant_i     (grant),
    .grant_on_i  (grant_on),
    .in_flight_i (in_flight),
    .new_o       (new_req),
    .open_o      (open),
    .open_on_o   (open_on),
    .dropped_o   (dropped),
    .wait_o      (wait_cycles)
  );

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      frozen[m] = (enabled[m] & freeze_q) != '0;
    end
  end

  // Settle time of each module, 0 counting as 1
  logic [NumModules-1:0][5:0] settle_time;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      settle_time[m] = (module_cfg[m].settle == '0) ? 6'd1 : module_cfg[m].settle;
    end
  end

  // ==========================================================================
  // Request protocol of the latency class
  // ==========================================================================

  // The rules that bdt_formal_latency assumes in place of the gating state
  // machines. A module makes one request, or one per step of the
  // progressive walk, and a request that appears while its module is in
  // flight is the one of a bypass wake and does not count.
  localparam int unsigned CountWidth = 2;

  logic [NumModules-1:0][CountWidth-1:0] protocol_count_q;
  logic [NumModules-1:0]                 protocol_off_q;
  logic [NumModules-1:0][CountWidth-1:0] quota;
  logic [NumModules-1:0]                 counted;
  logic [NumModules-1:0][4:0]            protocol_ok;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      quota[m]   = Progressive[m] ? CountWidth'(ProgCount) : CountWidth'(1);
      counted[m] = req[m].valid && !req_q[m].valid && !in_flight[m];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      protocol_count_q <= '0;
      protocol_off_q   <= '1;
    end else begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (counted[m] && protocol_count_q[m] != '1) begin
          protocol_count_q[m] <= protocol_count_q[m] + 1'b1;
        end
        if (grant[m]) protocol_off_q[m] <= !grant_on[m];
      end
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      protocol_ok[m][0] = !(req_q[m].valid && !grant_q[m])
                       || (req[m].valid && req[m].dir == req_q[m].dir);
      protocol_ok[m][1] = !grant_q[m] || !req[m].valid;
      protocol_ok[m][2] = !counted[m] || protocol_count_q[m] < quota[m];
      protocol_ok[m][3] = !req[m].valid || Progressive[m]
                       || ((req[m].dir == DirOn) == protocol_off_q[m]);
      protocol_ok[m][4] = module_off[m] == protocol_off_q[m]
                       || (Progressive[m] && protocol_count_q[m] != '0);
    end
  end

  // ==========================================================================
  // Property checks
  // ==========================================================================

  logic [NumModules-1:0][3:0] edges_ok;
  logic [6:0]                 sequence_ok;
  logic [NumModules-1:0][1:0] available_ok;
  logic [NumModules-1:0][7:0] requests_ok;
  logic [NumModules-1:0][1:0] latency_ok;
  logic [NumDomains-1:0]      step_match;
  logic [MaxSubEntries-1:0]   wired;

  // Sub-clock edges of the progressive module against its grants
  always_comb begin
    logic                     grant_up;
    logic                     grant_down;
    logic [MaxSubEntries-1:0] edge_ok;
    grant_up   = grant[ProgModule] && grant_on[ProgModule];
    grant_down = grant[ProgModule] && !grant_on[ProgModule];
    for (int unsigned k = 0; k < MaxSubEntries; k++) begin
      wired[k]   = k < int'(count);
      edge_ok[k] = (!sub_rise[k] || (grant_q[ProgModule] && grant_on_q[ProgModule]
                                     && position_before_q == PositionWidth'(k)))
                && (!sub_fall[k] || (grant_q[ProgModule] && !grant_on_q[ProgModule]
                                     && position_before_q == PositionWidth'(k + 1)));
    end
    sequence_ok[0] = sub_clk_en[0] == sub_expected;
    sequence_ok[1] = !PROGRESSIVE || position_q <= PositionWidth'(count);
    sequence_ok[2] = !PROGRESSIVE || !grant_up || position_q < PositionWidth'(count);
    sequence_ok[3] = !PROGRESSIVE || !grant_down || position_q != '0;
    sequence_ok[4] = !PROGRESSIVE || clk_en[ProgModule] == sub_clk_en[0][0];
    sequence_ok[5] = !PROGRESSIVE || &edge_ok;
    sequence_ok[6] = !PROGRESSIVE
                  || (!(grant_q[ProgModule] && grant_on_q[ProgModule])
                      || sub_rise[position_before_q[2:0]])
                  && (!(grant_q[ProgModule] && !grant_on_q[ProgModule])
                      || sub_fall[3'(position_before_q - 1'b1)]);
  end

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      edges_ok[m][0] = !rise[m] || (grant_q[m] && grant_on_q[m]);
      edges_ok[m][1] = !fall[m] || (grant_q[m] && !grant_on_q[m]);
      edges_ok[m][2] = !(grant_q[m] && grant_on_q[m]) || rise[m];
      edges_ok[m][3] = !(grant_q[m] && !grant_on_q[m]) || fall[m];

      available_ok[m][0] = !available[m]
                        || (clk_en[m] && (!Progressive[m] || (sub_clk_en[0] & wired) == wired));
      available_ok[m][1] = !available[m] || rise_age_q[m] >= RiseWidth'(settle_time[m]);

      requests_ok[m][0] = !grant[m] || in_flight[m];
      requests_ok[m][1] = !in_flight[m] || frozen[m] || grant[m];
      requests_ok[m][2] = !grant[m] || (open[m] && open_on[m] == grant_on[m])
                       || (grant_on[m] && bypass_q[m]);
      requests_ok[m][3] = !(req_q[m].valid && req_q[m].dir == DirOn)
                       || (grant_q[m] && grant_on_q[m]) || (req[m].valid && req[m].dir == DirOn)
                       || (Progressive[m] && park_q[m]);
      requests_ok[m][4] = !(req_q[m].valid && req_q[m].dir == DirOff) || grant_q[m]
                       || (req[m].valid && req[m].dir == DirOff) || wake_q[m];
      requests_ok[m][5] = !grant[m] || (req_q[m].valid && req_q[m].dir == dir_e'(grant_on[m]))
                       || (grant_on[m] && bypass_q[m]);
      requests_ok[m][6] = !(in_flight[m] && in_flight_q[m]);
      requests_ok[m][7] = !Progressive[m]
                       || (!(req[m].valid && req[m].dir == DirOn)
                           || position_q < PositionWidth'(count))
                       && (!(req[m].valid && req[m].dir == DirOff) || position_q != '0);

      latency_ok[m][0] = !((new_req[m] || open[m]) && !grant[m]
                           && wait_cycles[m] >= WaitWidth'(LatencyBound));
      latency_ok[m][1] = !dropped[m];
    end
    for (int unsigned d = 0; d < NumDomains; d++) begin
      step_match[d] = step_report_q[d] == step[d];
    end
  end

  // ==========================================================================
  // Assertions and lemmas
  // ==========================================================================

  // A task asserts one group. Lemmas proved by other tasks are assumed: the
  // edges for the step task, and the step match with the engine's own
  // budgets for the budget task.
  always @(posedge clk_i) begin
    if (rst_n && !COVER) begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (PROPERTY == PropBudget) begin
          assert (step_ok[d]);
          assert (window_ok[d]);
          assert (step_history[d] == engine_history_q[d]);
          assert (engine_history[d][0] == step_report_q[d]);
          for (int unsigned i = 1; i < WindowLength - 1; i++) begin
            assert (engine_history[d][i] == engine_history_q[d][i-1]);
          end
          assert (charged[d] == engine_charged_q[d]);
        end
        if (PROPERTY == PropStep) assert (step_match[d]);
        if (ASSUME_STEP) assume (step_match[d]);
        if (ASSUME_ENGINE) assume (engine_step_ok[d] && engine_window_ok[d]);
      end
      for (int unsigned i = 0; i < 7; i++) begin
        if (PROPERTY == PropEdges) assert (sequence_ok[i]);
        if (ASSUME_EDGES) assume (sequence_ok[i]);
      end
      for (int unsigned m = 0; m < NumModules; m++) begin
        for (int unsigned i = 0; i < 4; i++) begin
          if (PROPERTY == PropEdges) assert (edges_ok[m][i]);
          if (ASSUME_EDGES) assume (edges_ok[m][i]);
        end
        for (int unsigned i = 0; i < 2; i++) begin
          if (PROPERTY == PropAvailable) assert (available_ok[m][i]);
          if (PROPERTY == PropLatency) assert (latency_ok[m][i]);
        end
        for (int unsigned i = 0; i < 8; i++) begin
          if (PROPERTY == PropRequests && REQUESTS[i]) assert (requests_ok[m][i]);
        end
        for (int unsigned i = 0; i < 5; i++) begin
          if (PROPERTY == PropProtocol) assert (protocol_ok[m][i]);
        end
      end
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================

  // Shared modules whose weight equals the per-cycle budget in every enabled
  // domain, and those that also fill the window budget
  logic [NumModules-1:0] at_up_budget;
  logic [NumModules-1:0] at_all_up_budgets;
  logic [NumModules-1:0] wide;
  logic [NumModules-1:0] granted_q;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      at_up_budget[m]      = shared[m];
      at_all_up_budgets[m] = shared[m];
      wide[m]              = $countones(enabled[m]) >= 3;
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (enabled[m][d]) begin
          if (weight[m][d] == '0 || 8'(weight[m][d]) != domain_cfg[d].normal.up) begin
            at_up_budget[m]      = 1'b0;
            at_all_up_budgets[m] = 1'b0;
          end
          if (10'(weight[m][d]) != domain_cfg[d].normal.window_up) at_all_up_budgets[m] = 1'b0;
        end
      end
    end
  end

  // Modules available exactly at the end of a settle time of 3 or more, and
  // OFF requests withdrawn by a wake
  logic [NumModules-1:0] settled_late;
  logic [NumModules-1:0] off_withdrawn;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      settled_late[m]  = module_cfg[m].settle >= 6'd3
                      && rise_age_q[m] == RiseWidth'(module_cfg[m].settle);
      off_withdrawn[m] = req_q[m].valid && req_q[m].dir == DirOff && !grant_q[m] && !req[m].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) granted_q <= '0;
    else         granted_q <= granted_q | grant;
  end

  // Direction of the progressive module's last grant, for the reversals
  logic last_up_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n)                 last_up_q <= 1'b0;
    else if (grant[ProgModule]) last_up_q <= grant_on[ProgModule];
  end

  logic reversed_up;
  logic reversed_down;
  logic fallback_step;

  assign reversed_up   = grant[ProgModule] && !grant_on[ProgModule] && last_up_q;
  assign reversed_down = grant[ProgModule] && grant_on[ProgModule] && !last_up_q
                      && position_q != '0;
  // A step charged under a fallback set tighter than the normal one
  always_comb begin
    fallback_step = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      fallback_step |= charged[d] && fallback_s2_q[d] && step[d] != '0
                    && domain_cfg[d].fallback.up < domain_cfg[d].normal.up;
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && COVER) begin
      if (!LatencyClass) begin
        cover ((grant & grant_on & at_up_budget) != '0);
        cover ((grant & grant_on & at_all_up_budgets & wide) != '0);
        cover ((grant & ~grant_on) != '0);
        cover ((grant & grant_on & bypass_q & ~open) != '0);
        cover ((in_flight & frozen & ~grant) != '0);
        cover ((available & settled_late) != '0);
        cover (off_withdrawn != '0);
        if (PROGRESSIVE) begin
          cover (available[ProgModule]);
          cover (reversed_up);
          cover (reversed_down);
        end
        cover (fallback_step);
      end else if (STARVE_CASE) begin
        // Module 6, with no eligible request ahead of it, still open 48
        // cycles after it was registered
        cover (open[6] && !grant[6] && wait_cycles[6] >= WaitWidth'(LatencyBound));
      end else begin
        cover (&granted_q);
        cover ((grant & grant_on & at_all_up_budgets & wide) != '0);
        cover ((grant & ~grant_on & open & ~open_on) != '0);
      end
    end
  end

endmodule
