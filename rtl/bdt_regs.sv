// ============================================================================
// bdt_regs.sv : configuration and telemetry register unit
// ============================================================================

module bdt_regs
  import bdt_pkg::*;
  import bdt_regs_pkg::*;
#(
  parameter int unsigned      NUM_MODULES     = MaxModules,
  parameter int unsigned      NUM_DOMAINS     = MaxDomains,
  parameter int unsigned      NUM_ENTRIES     = MaxEntries,
  parameter int unsigned      NUM_PROGRESSIVE = DefaultNumProgressive,
  parameter floorplan_t       FLOORPLAN       = DefaultFloorplan,
  parameter progressive_map_t PROGRESSIVE_MAP = DefaultProgressiveMap,
  parameter config_t          RESET_CONFIG    = DefaultConfig,
  parameter bit               PREEMPT_EN      = 1'b1,
  parameter bit               PROGRESSIVE_EN  = 1'b1,
  parameter bit               DROOP_EN        = 1'b1
) (
  input  logic                                              clk_i,
  // Gates the ready and samples the reset in assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                              rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // APB4 slave
  // The byte offset inside a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic          [ ApbAddrWidth-1:0]                 paddr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                              psel_i,
  input  logic                                              penable_i,
  input  logic                                              pwrite_i,
  input  logic          [ ApbDataWidth-1:0]                 pwdata_i,
  input  logic          [ApbDataWidth/8-1:0]                pstrb_i,
  output logic          [ ApbDataWidth-1:0]                 prdata_o,
  output logic                                              pready_o,
  output logic                                              pslverr_o,
  output logic                                              irq_o,

  // Configuration
  output domain_cfg_t   [  NUM_DOMAINS-1:0]                 domain_cfg_o,
  output module_cfg_t   [  NUM_MODULES-1:0]                 module_cfg_o,
  output global_cfg_t                                       global_cfg_o,
  output droop_cfg_t                                        droop_cfg_o,
  output sub_count_t    [NUM_PROGRESSIVE-1:0]               sub_count_o,

  // Count and weights each progressive module walks at
  input  prog_effective_t [NUM_PROGRESSIVE-1:0]             effective_i,

  // Commit hold
  input  logic                                              s2_busy_i,
  output logic                                              hold_o,

  // Flags and their clears
  input  logic          [  NUM_MODULES-1:0]                 access_flag_i,
  input  logic          [  NUM_MODULES-1:0]                 hint_flag_i,
  input  sensor_fault_t [  NUM_DOMAINS-1:0]                 sensor_fault_i,
  output logic          [  NUM_MODULES-1:0]                 access_clear_o,
  output logic          [  NUM_MODULES-1:0]                 hint_clear_o,
  output logic          [  NUM_DOMAINS-1:0]                 fault_clear_o,

  // Telemetry
  output logic                                              telemetry_clear_o,
  input  logic          [  NUM_DOMAINS-1:0][ApbDataWidth-1:0] denied_count_i,
  input  logic          [  NUM_DOMAINS-1:0][ApbDataWidth-1:0] throttle_count_i,
  input  logic          [  NUM_DOMAINS-1:0][    SumWidth-1:0] ramp_up_i,
  input  logic          [  NUM_DOMAINS-1:0][    SumWidth-1:0] ramp_down_i
);

  `include "bdt_assert.svh"

  // ==========================================================================
  // Legal fields and reset values of the domain sets
  // ==========================================================================

  // Fields outside NUM_ENTRIES or without a floorplan module are held at zero.
  function automatic domain_cfg_array_t domain_legal();
    domain_cfg_array_t mask;
    mask = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      mask[d].normal   = '1;
      mask[d].fallback = '1;
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        mask[d].order[e] = '1;
        if (FLOORPLAN[d][e].valid) mask[d].entry[e] = '1;
      end
    end
    return mask;
  endfunction

  localparam domain_cfg_array_t DomainLegal = domain_legal();
  localparam domain_cfg_array_t DomainReset = RESET_CONFIG.domain & DomainLegal;

  // Only used rows hold a count: a map row with a count and a module of
  // this build, in a build with the sequencer.
  function automatic sub_count_array_t sub_count_legal();
    sub_count_array_t mask;
    mask = '0;
    for (int unsigned r = 0; r < NUM_PROGRESSIVE && r < MaxProgressive; r++) begin
      if (PROGRESSIVE_EN && (PROGRESSIVE_MAP[r].sub_count != '0)
          && (int'(PROGRESSIVE_MAP[r].module_id) < NUM_MODULES)) begin
        mask[r] = '1;
      end
    end
    return mask;
  endfunction

  localparam sub_count_array_t SubCountLegal = sub_count_legal();
  localparam sub_count_array_t SubCountReset = RESET_CONFIG.sub_count & SubCountLegal;

  // Same rules as the commit check, applied once to the reset set
  function automatic bit reset_set_valid();
    logic [MaxModules-1:0] present;
    logic [MaxModules-1:0] covered;
    budget_set_t           normal;
    budget_set_t           fallback;
    entry_id_t             order;
    weight_t               weight;
    present = '0;
    covered = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      normal   = DomainReset[d].normal;
      fallback = DomainReset[d].fallback;
      for (int unsigned p = 0; p < NUM_ENTRIES; p++) begin
        order = DomainReset[d].order[p];
        if (int'(order) >= NUM_ENTRIES) return 1'b0;
        for (int unsigned q = 0; q < p; q++) begin
          if (DomainReset[d].order[q] == order) return 1'b0;
        end
      end
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid) begin
          present[FLOORPLAN[d][e].module_id] = 1'b1;
          if (DomainReset[d].entry[e].enable) begin
            weight = DomainReset[d].entry[e].weight;
            covered[FLOORPLAN[d][e].module_id] = 1'b1;
            if (int'(weight) > int'(normal.up) || int'(weight) > int'(normal.down)
                || int'(weight) > int'(normal.window_up) || int'(weight) > int'(normal.window_down)
                || int'(weight) > int'(fallback.up) || int'(weight) > int'(fallback.down)
                || int'(weight) > int'(fallback.window_up)
                || int'(weight) > int'(fallback.window_down)) begin
              return 1'b0;
            end
          end
        end
      end
    end
    for (int unsigned r = 0; r < MaxProgressive; r++) begin
      if (SubCountLegal[r] != '0) begin
        if (SubCountReset[r] == '0 || SubCountReset[r] > PROGRESSIVE_MAP[r].sub_count) return 1'b0;
      end
    end
    return (present & ~covered) == '0;
  endfunction

  // Every used row of the map must fit the sub-clock enables.
  function automatic bit progressive_map_valid();
    for (int unsigned r = 0; r < MaxProgressive; r++) begin
      if (SubCountLegal[r] != '0) begin
        if (int'(PROGRESSIVE_MAP[r].sub_count) > MaxSubEntries) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  `BDT_ASSERT_INIT(ResetConfigValid, reset_set_valid())
  `BDT_ASSERT_INIT(RegsModulesFit, NUM_MODULES >= 1 && NUM_MODULES <= MaxModules)
  `BDT_ASSERT_INIT(RegsDomainsFit, NUM_DOMAINS >= 1 && NUM_DOMAINS <= MaxDomains)
  `BDT_ASSERT_INIT(RegsRowsFit, NUM_PROGRESSIVE >= 1 && NUM_PROGRESSIVE <= MaxProgressive)
  `BDT_ASSERT_INIT(RegsProgressiveMapValid, progressive_map_valid())

  // ==========================================================================
  // Effective pairs
  // ==========================================================================

  // Unused rows read as zero whatever the sequencer drives.
  prog_effective_array_t effective_read;

  always_comb begin
    effective_read = '0;
    for (int unsigned r = 0; r < NUM_PROGRESSIVE && r < MaxProgressive; r++) begin
      if (SubCountLegal[r] != '0) effective_read[r] = effective_i[r];
    end
  end

  // ==========================================================================
  // APB4 slave
  // ==========================================================================

  logic                              low_write;
  low_index_t                        low_index;
  word_t                             low_merged;
  logic                              shadow_write;
  domain_id_t                        shadow_domain;
  shadow_index_t                     shadow_index;
  logic                              module_write;
  module_id_t                        module_index;
  word_t                             write_data;
  word_t                             lane_mask;
  logic                              busy;
  logic                              swap;
  logic                              rejected;
  commit_result_t                    result;
  word_t                             shadow_data;
  word_t                             module_data;
  global_cfg_t                       global_read;
  droop_cfg_t                        droop_read;
  sub_count_array_t                  sub_shadow;
  irq_t                              irq_status;
  irq_t                              irq_enable;
  logic             [MaxModules-1:0] access_flags;
  logic             [MaxModules-1:0] hint_flags;
  logic             [MaxDomains-1:0] fault_flags;

  bdt_regs_apb #(
    .NUM_MODULES   (NUM_MODULES),
    .NUM_DOMAINS   (NUM_DOMAINS),
    .PREEMPT_EN    (PREEMPT_EN),
    .PROGRESSIVE_EN(PROGRESSIVE_EN),
    .DROOP_EN      (DROOP_EN)
  ) u_apb (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .paddr_i         (paddr_i),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .low_write_o     (low_write),
    .low_index_o     (low_index),
    .low_merged_o    (low_merged),
    .shadow_write_o  (shadow_write),
    .shadow_domain_o (shadow_domain),
    .shadow_index_o  (shadow_index),
    .module_write_o  (module_write),
    .module_index_o  (module_index),
    .write_data_o    (write_data),
    .lane_mask_o     (lane_mask),
    .busy_i          (busy),
    .hold_i          (hold_o),
    .result_i        (result),
    .shadow_data_i   (shadow_data),
    .module_data_i   (module_data),
    .sub_count_i     (sub_shadow),
    .global_cfg_i    (global_read),
    .droop_cfg_i     (droop_read),
    .irq_status_i    (irq_status),
    .irq_enable_i    (irq_enable),
    .access_flags_i  (access_flags),
    .hint_flags_i    (hint_flags),
    .fault_flags_i   (fault_flags),
    .sensor_fault_i  (sensor_fault_i),
    .effective_i     (effective_read),
    .denied_count_i  (denied_count_i),
    .throttle_count_i(throttle_count_i),
    .ramp_up_i       (ramp_up_i),
    .ramp_down_i     (ramp_down_i)
  );

  // ==========================================================================
  // Direct settings
  // ==========================================================================

  bdt_regs_settings #(
    .NUM_MODULES (NUM_MODULES),
    .RESET_CONFIG(RESET_CONFIG),
    .DROOP_EN    (DROOP_EN)
  ) u_settings (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .low_write_i   (low_write),
    .low_index_i   (low_index),
    .low_merged_i  (low_merged),
    .module_write_i(module_write),
    .module_index_i(module_index),
    .write_data_i  (write_data),
    .lane_mask_i   (lane_mask),
    .module_cfg_o  (module_cfg_o),
    .global_cfg_o  (global_cfg_o),
    .droop_cfg_o   (droop_cfg_o),
    .global_read_o (global_read),
    .droop_read_o  (droop_read),
    .module_data_o (module_data)
  );

  // ==========================================================================
  // Shadow set and commit
  // ==========================================================================

  bdt_regs_shadow #(
    .NUM_MODULES    (NUM_MODULES),
    .NUM_DOMAINS    (NUM_DOMAINS),
    .NUM_ENTRIES    (NUM_ENTRIES),
    .NUM_PROGRESSIVE(NUM_PROGRESSIVE),
    .FLOORPLAN      (FLOORPLAN),
    .PROGRESSIVE_MAP(PROGRESSIVE_MAP),
    .PROGRESSIVE_EN (PROGRESSIVE_EN),
    .DOMAIN_LEGAL   (DomainLegal),
    .DOMAIN_RESET   (DomainReset),
    .SUB_COUNT_LEGAL(SubCountLegal),
    .SUB_COUNT_RESET(SubCountReset)
  ) u_shadow (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .low_write_i    (low_write),
    .low_index_i    (low_index),
    .low_merged_i   (low_merged),
    .shadow_write_i (shadow_write),
    .shadow_domain_i(shadow_domain),
    .shadow_index_i (shadow_index),
    .write_data_i   (write_data),
    .lane_mask_i    (lane_mask),
    .domain_cfg_o   (domain_cfg_o),
    .sub_count_o    (sub_count_o),
    .effective_i    (effective_i),
    .s2_busy_i      (s2_busy_i),
    .hold_o         (hold_o),
    .busy_o         (busy),
    .swap_o         (swap),
    .rejected_o     (rejected),
    .result_o       (result),
    .shadow_data_o  (shadow_data),
    .sub_shadow_o   (sub_shadow)
  );

  // ==========================================================================
  // Flags and interrupt
  // ==========================================================================

  bdt_regs_irq #(
    .NUM_MODULES(NUM_MODULES),
    .NUM_DOMAINS(NUM_DOMAINS),
    .PREEMPT_EN (PREEMPT_EN),
    .DROOP_EN   (DROOP_EN)
  ) u_irq (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .low_write_i      (low_write),
    .low_index_i      (low_index),
    .low_merged_i     (low_merged),
    .write_data_i     (write_data),
    .lane_mask_i      (lane_mask),
    .swap_i           (swap),
    .rejected_i       (rejected),
    .access_flag_i    (access_flag_i),
    .hint_flag_i      (hint_flag_i),
    .sensor_fault_i   (sensor_fault_i),
    .access_clear_o   (access_clear_o),
    .hint_clear_o     (hint_clear_o),
    .fault_clear_o    (fault_clear_o),
    .telemetry_clear_o(telemetry_clear_o),
    .access_flags_o   (access_flags),
    .hint_flags_o     (hint_flags),
    .fault_flags_o    (fault_flags),
    .irq_status_o     (irq_status),
    .irq_enable_o     (irq_enable),
    .irq_o            (irq_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_COVER(EffectiveRead, pready_o && !pwrite_i && !pslverr_o && (paddr_i[11:8] == 4'h0)
                           && (int'(low_index) >= WordEffective0))

endmodule
