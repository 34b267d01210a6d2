// ============================================================================
// bdt_formal_dut.sv : admission and availability wired as at the top
// ============================================================================

module bdt_formal_dut
  import bdt_pkg::*;
#(
  parameter int unsigned       NUM_MODULES      = FormalModules,
  parameter int unsigned       NUM_DOMAINS      = FormalDomains,
  parameter int unsigned       NUM_ENTRIES      = FormalEntries,
  parameter floorplan_t        FLOORPLAN        = FormalFloorplan,
  parameter int unsigned       NUM_PROGRESSIVE  = 1,
  parameter progressive_map_t  PROGRESSIVE_MAP  = '0,
  parameter domain_cfg_array_t RESET_DOMAIN_CFG = DefaultConfig.domain
) (
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  domain_cfg_t  [NUM_DOMAINS-1:0]                       domain_cfg_i,
  input  age_t                                                 aging_threshold_i,
  input  module_cfg_t  [NUM_MODULES-1:0]                       module_cfg_i,
  input  logic         [NUM_MODULES-1:0]                       demand_i,
  input  logic         [NUM_MODULES-1:0]                       idle_i,
  input  logic         [NUM_MODULES-1:0]                       hint_i,
  input  logic         [NUM_DOMAINS-1:0]                       freeze_i,
  input  logic         [NUM_DOMAINS-1:0]                       fallback_i,
  // Active sub-entry count of each row, loaded by the availability
  // interface into the effective pair at rest or idle on
  input  sub_count_t   [NUM_PROGRESSIVE-1:0]                   sub_count_i,
  output request_t     [NUM_MODULES-1:0]                       req_o,
  output logic         [NUM_MODULES-1:0]                       grant_o,
  output logic         [NUM_MODULES-1:0]                       grant_on_o,
  output logic         [NUM_MODULES-1:0]                       in_flight_o,
  output logic         [NUM_MODULES-1:0]                       module_off_o,
  output logic         [NUM_MODULES-1:0]                       clk_en_o,
  output logic         [NUM_MODULES-1:0]                       available_o,
  output logic         [NUM_PROGRESSIVE-1:0][MaxSubEntries-1:0] sub_clk_en_o,
  output sum_t         [NUM_DOMAINS-1:0]                       step_o,
  output logic                                                 s2_busy_o
);

  // ==========================================================================
  // Admission engine
  // ==========================================================================

  bdt_admission #(
    .NUM_MODULES      (NUM_MODULES),
    .NUM_DOMAINS      (NUM_DOMAINS),
    .NUM_ENTRIES      (NUM_ENTRIES),
    .FLOORPLAN        (FLOORPLAN),
    .RESET_DOMAIN_CFG (RESET_DOMAIN_CFG)
  ) u_admission (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .domain_cfg_i      (domain_cfg_i),
    .active_cfg_i      (domain_cfg_i),
    .pair_changed_i    ('0),
    .aging_threshold_i (aging_threshold_i),
    .req_i             (req_o),
    .module_off_i      (module_off_o),
    .bypass_hint_i     (hint_i),
    .freeze_i          (freeze_i),
    .fallback_i        (fallback_i),
    .hold_i            (1'b0),
    .grant_o           (grant_o),
    .grant_on_o        (grant_on_o),
    .in_flight_o       (in_flight_o),
    .s2_busy_o         (s2_busy_o),
    .step_upper_o      (step_o),
    .step_lower_o      (),
    .denied_o          ()
  );

  // ==========================================================================
  // Availability interface
  // ==========================================================================

  bdt_avail #(
    .NUM_MODULES     (NUM_MODULES),
    .NUM_PROGRESSIVE (NUM_PROGRESSIVE),
    .PROGRESSIVE_MAP (PROGRESSIVE_MAP)
  ) u_avail (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .module_cfg_i (module_cfg_i),
    .demand_i     (demand_i),
    .hint_i       (hint_i),
    .idle_i       (idle_i),
    .grant_i      (grant_o),
    .grant_on_i   (grant_on_o),
    .in_flight_i  (in_flight_o),
    .sub_count_i  (sub_count_i),
    .weight_i     ('0),
    .enable_i     ('0),
    .req_o        (req_o),
    .module_off_o (module_off_o),
    .clk_en_o     (clk_en_o),
    .available_o  (available_o),
    .sub_clk_en_o (sub_clk_en_o)
  );

endmodule
