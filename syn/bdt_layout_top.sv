// ============================================================================
// bdt_layout_top.sv : governor at the reduced layout size
// ============================================================================

module bdt_layout_top
  import bdt_pkg::*;
#(
  parameter bit PREEMPT_EN     = 1'b1,
  parameter bit PROGRESSIVE_EN = 1'b1,
  parameter bit DROOP_EN       = 1'b1
) (
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,
  input  logic         [    LayoutModules-1:0]                    access_i,
  input  logic         [    LayoutModules-1:0]                    hint_i,
  output logic         [    LayoutModules-1:0]                    clk_en_o,
  output logic         [LayoutProgressive-1:0][MaxSubEntries-1:0] sub_clk_en_o,
  output logic         [    LayoutModules-1:0]                    available_o,
  input  sensor_code_t [    LayoutDomains-1:0]                    sensor_code_i,
  input  logic         [    LayoutDomains-1:0]                    sensor_valid_i,
  input  logic         [    LayoutDomains-1:0]                    sensor_parity_i,
  output throttle_e    [    LayoutDomains-1:0]                    throttle_o,
  input  logic         [     ApbAddrWidth-1:0]                    paddr_i,
  input  logic                                                    psel_i,
  input  logic                                                    penable_i,
  input  logic                                                    pwrite_i,
  input  logic         [     ApbDataWidth-1:0]                    pwdata_i,
  input  logic         [   ApbDataWidth/8-1:0]                    pstrb_i,
  input  logic         [                  2:0]                    pprot_i,
  output logic         [     ApbDataWidth-1:0]                    prdata_o,
  output logic                                                    pready_o,
  output logic                                                    pslverr_o,
  output logic                                                    irq_o
);

  bdt_top #(
    .NUM_MODULES    (LayoutModules),
    .NUM_DOMAINS    (LayoutDomains),
    .NUM_ENTRIES    (LayoutEntries),
    .NUM_PROGRESSIVE(LayoutProgressive),
    .FLOORPLAN      (LayoutFloorplan),
    .PROGRESSIVE_MAP(LayoutProgressiveMap),
    .PREEMPT_EN     (PREEMPT_EN),
    .PROGRESSIVE_EN (PROGRESSIVE_EN),
    .DROOP_EN       (DROOP_EN)
  ) u_top (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .access_i       (access_i),
    .hint_i         (hint_i),
    .clk_en_o       (clk_en_o),
    .sub_clk_en_o   (sub_clk_en_o),
    .available_o    (available_o),
    .sensor_code_i  (sensor_code_i),
    .sensor_valid_i (sensor_valid_i),
    .sensor_parity_i(sensor_parity_i),
    .throttle_o     (throttle_o),
    .paddr_i        (paddr_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .irq_o          (irq_o)
  );

endmodule
