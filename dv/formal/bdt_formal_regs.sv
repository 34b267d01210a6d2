// ============================================================================
// bdt_formal_regs.sv : active sub-entry count on free register traffic
// ============================================================================

module bdt_formal_regs
  import bdt_pkg::*;
  import bdt_regs_pkg::*;
  import bdt_formal_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic          [ ApbAddrWidth-1:0]   paddr_i,
  input  logic                                psel_i,
  input  logic                                penable_i,
  input  logic                                pwrite_i,
  input  logic          [ ApbDataWidth-1:0]   pwdata_i,
  input  logic          [ApbDataWidth/8-1:0]  pstrb_i,
  input  prog_effective_t [0:0]               effective_i,
  input  logic                                s2_busy_i,
  input  logic          [FormalModules-1:0]   access_flag_i,
  input  logic          [FormalModules-1:0]   hint_flag_i,
  input  sensor_fault_t [FormalDomains-1:0]   sensor_fault_i,
  input  sum_t          [FormalDomains-1:0]   ramp_up_i,
  input  sum_t          [FormalDomains-1:0]   ramp_down_i
);

  localparam progressive_map_t ProgressiveMap = formal_progressive_map(1'b1);
  localparam config_t          ResetConfig    = default_config(FormalFloorplan, 1'b1, ProgressiveMap);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic first_q = 1'b1;
  logic rst_n;

  always @(posedge clk_i) first_q <= 1'b0;

  assign rst_n = !first_q && rst_ni;

  // ==========================================================================
  // Register unit
  // ==========================================================================

  sub_count_t [0:0] sub_count;

  bdt_regs #(
    .NUM_MODULES     (FormalModules),
    .NUM_DOMAINS     (FormalDomains),
    .NUM_ENTRIES     (FormalEntries),
    .NUM_PROGRESSIVE (1),
    .FLOORPLAN       (FormalFloorplan),
    .PROGRESSIVE_MAP (ProgressiveMap),
    .RESET_CONFIG    (ResetConfig)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .paddr_i           (paddr_i),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .pwdata_i          (pwdata_i),
    .pstrb_i           (pstrb_i),
    .prdata_o          (),
    .pready_o          (),
    .pslverr_o         (),
    .irq_o             (),
    .domain_cfg_o      (),
    .module_cfg_o      (),
    .global_cfg_o      (),
    .droop_cfg_o       (),
    .sub_count_o       (sub_count),
    .effective_i       (effective_i),
    .s2_busy_i         (s2_busy_i),
    .hold_o            (),
    .access_flag_i     (access_flag_i),
    .hint_flag_i       (hint_flag_i),
    .sensor_fault_i    (sensor_fault_i),
    .access_clear_o    (),
    .hint_clear_o      (),
    .fault_clear_o     (),
    .telemetry_clear_o (),
    .denied_count_i    ('0),
    .throttle_count_i  ('0),
    .ramp_up_i         (ramp_up_i),
    .ramp_down_i       (ramp_down_i)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n) begin
      assert (sub_count[0] >= sub_count_t'(1) && sub_count[0] <= sub_count_t'(FormalProgCount));
    end
  end

endmodule
