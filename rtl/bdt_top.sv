// ============================================================================
// bdt_top.sv : di/dt governor top level
// ============================================================================

module bdt_top
  import bdt_pkg::*;
#(
  parameter int unsigned      NUM_MODULES     = MaxModules,
  parameter int unsigned      NUM_DOMAINS     = MaxDomains,
  parameter int unsigned      NUM_ENTRIES     = MaxEntries,
  parameter int unsigned      NUM_PROGRESSIVE = DefaultNumProgressive,
  parameter floorplan_t       FLOORPLAN       = DefaultFloorplan,
  parameter progressive_map_t PROGRESSIVE_MAP = DefaultProgressiveMap,
  parameter bit               PREEMPT_EN      = 1'b1,
  parameter bit               PROGRESSIVE_EN  = 1'b1,
  parameter config_t          RESET_CONFIG    = default_config(
      FLOORPLAN, PROGRESSIVE_EN, PROGRESSIVE_MAP
  ),
  parameter bit               DROOP_EN        = 1'b1
) (
  input  logic                                                  clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic         [    NUM_MODULES-1:0]                    access_i,
  // Ignored in a build without the preemptive path
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic         [    NUM_MODULES-1:0]                    hint_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic         [    NUM_MODULES-1:0]                    clk_en_o,
  output logic         [NUM_PROGRESSIVE-1:0][MaxSubEntries-1:0] sub_clk_en_o,
  output logic         [    NUM_MODULES-1:0]                    available_o,
  // Ignored in a build without the droop loop
  /* verilator lint_off UNUSEDSIGNAL */
  input  sensor_code_t [    NUM_DOMAINS-1:0]                    sensor_code_i,
  input  logic         [    NUM_DOMAINS-1:0]                    sensor_valid_i,
  input  logic         [    NUM_DOMAINS-1:0]                    sensor_parity_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output throttle_e    [    NUM_DOMAINS-1:0]                    throttle_o,
  input  logic         [   ApbAddrWidth-1:0]                    paddr_i,
  input  logic                                                  psel_i,
  input  logic                                                  penable_i,
  input  logic                                                  pwrite_i,
  input  logic         [   ApbDataWidth-1:0]                    pwdata_i,
  input  logic         [ ApbDataWidth/8-1:0]                    pstrb_i,
  // Every transfer is treated alike, whatever its protection
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic         [                2:0]                    pprot_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic         [   ApbDataWidth-1:0]                    prdata_o,
  output logic                                                  pready_o,
  output logic                                                  pslverr_o,
  output logic                                                  irq_o
);

  `include "bdt_assert.svh"

  // ==========================================================================
  // Progressive entries
  // ==========================================================================

  localparam prog_slot_table_t ProgSlot = progressive_slots(
      FLOORPLAN, NUM_DOMAINS, NUM_ENTRIES, NUM_MODULES, PROGRESSIVE_MAP, NUM_PROGRESSIVE,
      PROGRESSIVE_EN
  );

  localparam logic [MaxModules-1:0] ProgressiveModules = progressive_modules(
      NUM_MODULES, PROGRESSIVE_MAP, NUM_PROGRESSIVE, PROGRESSIVE_EN
  );

  // Weights and enables of each row's module in the reset set, lowest
  // domain first
  function automatic prog_weights_array_t reset_weights();
    prog_weights_array_t weights;
    weights = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (ProgSlot[d][e].valid) begin
          weights[ProgSlot[d][e].row][ProgSlot[d][e].slot] = RESET_CONFIG.domain[d].entry[e].weight;
        end
      end
    end
    return weights;
  endfunction

  function automatic prog_enables_array_t reset_enables();
    prog_enables_array_t enables;
    enables = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (ProgSlot[d][e].valid) begin
          enables[ProgSlot[d][e].row][ProgSlot[d][e].slot] = RESET_CONFIG.domain[d].entry[e].enable;
        end
      end
    end
    return enables;
  endfunction

  localparam prog_weights_array_t ResetWeight = reset_weights();
  localparam prog_enables_array_t ResetEnable = reset_enables();

  // ==========================================================================
  // Configuration, flags and telemetry
  // ==========================================================================

  module_cfg_t   [NUM_MODULES-1:0]                   module_cfg;
  domain_cfg_t   [NUM_DOMAINS-1:0]                   domain_cfg;
  global_cfg_t                                       global_cfg;
  // The reduced build has no droop loop to configure
  /* verilator lint_off UNUSEDSIGNAL */
  droop_cfg_t                                        droop_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  sub_count_t    [NUM_PROGRESSIVE-1:0]               sub_count;
  logic                                              hold;
  logic          [NUM_MODULES-1:0]                   access_flag;
  logic          [NUM_MODULES-1:0]                   access_clear;
  // The reduced build has no hint flag to clear
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [NUM_MODULES-1:0]                   hint_clear;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              telemetry_clear;
  logic          [NUM_DOMAINS-1:0][ApbDataWidth-1:0] denied_count;
  logic          [NUM_DOMAINS-1:0][ApbDataWidth-1:0] throttle_count;
  logic          [NUM_DOMAINS-1:0][    SumWidth-1:0] ramp_up;
  logic          [NUM_DOMAINS-1:0][    SumWidth-1:0] ramp_down;

  // ==========================================================================
  // Preemptive wake path
  // ==========================================================================

  logic [NUM_MODULES-1:0] hint;
  logic [NUM_MODULES-1:0] hint_flag;

  if (PREEMPT_EN) begin : g_preempt
    bdt_preempt #(
      .NUM_MODULES(NUM_MODULES)
    ) u_preempt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hint_i      (hint_i),
      .flag_clear_i(hint_clear),
      .hint_o      (hint),
      .flag_o      (hint_flag)
    );
  end else begin : g_no_preempt
    assign hint      = '0;
    assign hint_flag = '0;
  end

  // ==========================================================================
  // Activity monitors
  // ==========================================================================

  logic [NUM_MODULES-1:0] demand;
  logic [NUM_MODULES-1:0] idle;
  logic [NUM_MODULES-1:0] chatter;
  logic [NUM_MODULES-1:0] stuck;

  // One tick copy for every group of eight monitors
  localparam int unsigned TickGroup  = 8;
  localparam int unsigned TickCopies = (NUM_MODULES + TickGroup - 1) / TickGroup;

  logic [TickCopies-1:0] stuck_tick;

  bdt_tick #(
    .WIDTH (StuckTickWidth),
    .COPIES(TickCopies)
  ) u_stuck_tick (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .tick_o(stuck_tick)
  );

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_monitor
    bdt_activity_monitor u_monitor (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .access_i       (access_i[m]),
      .reload_i       (hint[m]),
      .available_i    (available_o[m]),
      .cfg_i          (module_cfg[m]),
      .chatter_limit_i(global_cfg.chatter_limit),
      .stuck_limit_i  (global_cfg.stuck_limit),
      .stuck_tick_i   (stuck_tick[m/TickGroup]),
      .flag_clear_i   (access_clear[m]),
      .demand_o       (demand[m]),
      .idle_o         (idle[m]),
      .chatter_o      (chatter[m]),
      .stuck_o        (stuck[m])
    );
  end

  // ==========================================================================
  // Availability interface
  // ==========================================================================

  request_t [NUM_MODULES-1:0] req;
  logic     [NUM_MODULES-1:0] module_off;
  logic     [NUM_MODULES-1:0] grant;
  logic     [NUM_MODULES-1:0] grant_on;
  logic     [NUM_MODULES-1:0] in_flight;

  prog_weights_t   [NUM_PROGRESSIVE-1:0] active_weight;
  prog_enables_t   [NUM_PROGRESSIVE-1:0] active_enable;
  prog_effective_t [NUM_PROGRESSIVE-1:0] effective;
  logic            [    NUM_MODULES-1:0] pair_changed;

  // Active weights and enables of each progressive row
  always_comb begin
    active_weight = '0;
    active_enable = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (ProgSlot[d][e].valid) begin
          active_weight[ProgSlot[d][e].row][ProgSlot[d][e].slot] = domain_cfg[d].entry[e].weight;
          active_enable[ProgSlot[d][e].row][ProgSlot[d][e].slot] = domain_cfg[d].entry[e].enable;
        end
      end
    end
  end

  bdt_avail #(
    .NUM_MODULES    (NUM_MODULES),
    .NUM_PROGRESSIVE(NUM_PROGRESSIVE),
    .PROGRESSIVE_MAP(PROGRESSIVE_MAP),
    .PROGRESSIVE_EN (PROGRESSIVE_EN),
    .RESET_COUNT    (RESET_CONFIG.sub_count),
    .RESET_WEIGHT   (ResetWeight),
    .RESET_ENABLE   (ResetEnable)
  ) u_avail (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .module_cfg_i  (module_cfg),
    .demand_i      (demand),
    .hint_i        (hint),
    .idle_i        (idle),
    .grant_i       (grant),
    .grant_on_i    (grant_on),
    .in_flight_i   (in_flight),
    .sub_count_i   (sub_count),
    .weight_i      (active_weight),
    .enable_i      (active_enable),
    .req_o         (req),
    .module_off_o  (module_off),
    .clk_en_o      (clk_en_o),
    .available_o   (available_o),
    .sub_clk_en_o  (sub_clk_en_o),
    .effective_o   (effective),
    .pair_changed_o(pair_changed)
  );

  // ==========================================================================
  // Droop loop
  // ==========================================================================

  logic          [NUM_DOMAINS-1:0] freeze;
  logic          [NUM_DOMAINS-1:0] fallback;

  sensor_fault_t [NUM_DOMAINS-1:0] sensor_fault;

  // The reduced build has no fault to clear
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [NUM_DOMAINS-1:0] sensor_fault_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  if (DROOP_EN) begin : g_droop
    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
      bdt_droop u_droop (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cfg_i        (droop_cfg),
        .code_i       (sensor_code_i[d]),
        .valid_i      (sensor_valid_i[d]),
        .parity_i     (sensor_parity_i[d]),
        .fault_clear_i(sensor_fault_clear[d]),
        .throttle_o   (throttle_o[d]),
        .freeze_o     (freeze[d]),
        .fallback_o   (fallback[d]),
        .fault_o      (sensor_fault[d])
      );
    end
  end else begin : g_no_droop
    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
      assign throttle_o[d] = ThrottleNone;
    end
    assign freeze       = '0;
    assign fallback     = '0;
    assign sensor_fault = '0;
  end

  // ==========================================================================
  // Admission engine
  // ==========================================================================

  logic                                          s2_busy;
  sum_t        [NUM_DOMAINS-1:0]                 step_upper;
  sum_t        [NUM_DOMAINS-1:0]                 step_lower;
  logic        [NUM_DOMAINS-1:0][EntryIdWidth:0] denied;
  domain_cfg_t [NUM_DOMAINS-1:0]                 charged_cfg;

  // The engine sees every entry of a progressive module with its effective
  // enable and weight. The table is constant, so this is wiring. An enable
  // that changes here outside a commit makes the domain's queue skip one
  // cycle, as a swap does, and the module is then neither registered nor in
  // flight.
  always_comb begin
    charged_cfg = domain_cfg;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (ProgSlot[d][e].valid) begin
          charged_cfg[d].entry[e].enable = effective[ProgSlot[d][e].row].enable[ProgSlot[d][e].slot];
          charged_cfg[d].entry[e].weight = effective[ProgSlot[d][e].row].weight[ProgSlot[d][e].slot];
        end
      end
    end
  end

  bdt_admission #(
    .NUM_MODULES        (NUM_MODULES),
    .NUM_DOMAINS        (NUM_DOMAINS),
    .NUM_ENTRIES        (NUM_ENTRIES),
    .FLOORPLAN          (FLOORPLAN),
    .RESET_DOMAIN_CFG   (RESET_CONFIG.domain),
    .PROGRESSIVE_MODULES(ProgressiveModules)
  ) u_admission (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .domain_cfg_i     (charged_cfg),
    .active_cfg_i     (domain_cfg),
    .pair_changed_i   (pair_changed),
    .aging_threshold_i(global_cfg.aging_threshold),
    .req_i            (req),
    .module_off_i     (module_off),
    .bypass_hint_i    (hint),
    .freeze_i         (freeze),
    .fallback_i       (fallback),
    .hold_i           (hold),
    .grant_o          (grant),
    .grant_on_o       (grant_on),
    .in_flight_o      (in_flight),
    .s2_busy_o        (s2_busy),
    .step_upper_o     (step_upper),
    .step_lower_o     (step_lower),
    .denied_o         (denied)
  );

  // ==========================================================================
  // Telemetry
  // ==========================================================================

  bdt_telemetry #(
    .NUM_DOMAINS(NUM_DOMAINS),
    .COUNT_WIDTH(ApbDataWidth)
  ) u_telemetry (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .denied_i        (denied),
    .step_upper_i    (step_upper),
    .step_lower_i    (step_lower),
    .throttle_i      (throttle_o),
    .clear_i         (telemetry_clear),
    .denied_count_o  (denied_count),
    .throttle_count_o(throttle_count),
    .ramp_up_o       (ramp_up),
    .ramp_down_o     (ramp_down)
  );

  // ==========================================================================
  // APB4 slave and registers
  // ==========================================================================

  assign access_flag = chatter | stuck;

  bdt_regs #(
    .NUM_MODULES    (NUM_MODULES),
    .NUM_DOMAINS    (NUM_DOMAINS),
    .NUM_ENTRIES    (NUM_ENTRIES),
    .NUM_PROGRESSIVE(NUM_PROGRESSIVE),
    .FLOORPLAN      (FLOORPLAN),
    .PROGRESSIVE_MAP(PROGRESSIVE_MAP),
    .RESET_CONFIG   (RESET_CONFIG),
    .PREEMPT_EN     (PREEMPT_EN),
    .PROGRESSIVE_EN (PROGRESSIVE_EN),
    .DROOP_EN       (DROOP_EN)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .paddr_i          (paddr_i),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .prdata_o         (prdata_o),
    .pready_o         (pready_o),
    .pslverr_o        (pslverr_o),
    .irq_o            (irq_o),
    .domain_cfg_o     (domain_cfg),
    .module_cfg_o     (module_cfg),
    .global_cfg_o     (global_cfg),
    .droop_cfg_o      (droop_cfg),
    .sub_count_o      (sub_count),
    .effective_i      (effective),
    .s2_busy_i        (s2_busy),
    .hold_o           (hold),
    .access_flag_i    (access_flag),
    .hint_flag_i      (hint_flag),
    .sensor_fault_i   (sensor_fault),
    .access_clear_o   (access_clear),
    .hint_clear_o     (hint_clear),
    .fault_clear_o    (sensor_fault_clear),
    .telemetry_clear_o(telemetry_clear),
    .denied_count_i   (denied_count),
    .throttle_count_i (throttle_count),
    .ramp_up_i        (ramp_up),
    .ramp_down_i      (ramp_down)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_check
    `BDT_ASSERT(ClockRisesOnGrant, $rose(clk_en_o[m]) |-> $past(grant[m] && grant_on[m]))
    `BDT_ASSERT(AvailableNeedsClock, available_o[m] |-> clk_en_o[m])
  end

  // Every walk in progress can still be admitted under the active budgets.
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_charge_check
    for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
      if (ProgSlot[d][e].valid) begin : g_progressive
        `BDT_ASSERT(EffectiveWeightWithinBudgets,
                    !charged_cfg[d].entry[e].enable
                    || (!over_budget(charged_cfg[d].entry[e].weight, domain_cfg[d].normal)
                        && !over_budget(charged_cfg[d].entry[e].weight, domain_cfg[d].fallback)))
      end
    end
  end

  `BDT_ASSERT(ReadyOnlyInAccess, pready_o |-> psel_i && penable_i)
  `BDT_ASSERT(NoAcceptUnderHold, hold |=> !s2_busy)

endmodule
