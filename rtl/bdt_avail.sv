// ============================================================================
// bdt_avail.sv : gating states, requests and clock enables of all modules
// ============================================================================

module bdt_avail
  import bdt_pkg::*;
#(
  parameter int unsigned      NUM_MODULES     = MaxModules,
  parameter int unsigned      NUM_PROGRESSIVE = DefaultNumProgressive,
  parameter progressive_map_t PROGRESSIVE_MAP = DefaultProgressiveMap
) (
  input  logic                                                 clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                 rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  module_cfg_t [    NUM_MODULES-1:0]                    module_cfg_i,
  input  logic        [    NUM_MODULES-1:0]                    demand_i,
  input  logic        [    NUM_MODULES-1:0]                    hint_i,
  input  logic        [    NUM_MODULES-1:0]                    idle_i,
  input  logic        [    NUM_MODULES-1:0]                    grant_i,
  input  logic        [    NUM_MODULES-1:0]                    grant_on_i,
  input  logic        [    NUM_MODULES-1:0]                    in_flight_i,
  output request_t    [    NUM_MODULES-1:0]                    req_o,
  output logic        [    NUM_MODULES-1:0]                    module_off_o,
  output logic        [    NUM_MODULES-1:0]                    clk_en_o,
  output logic        [    NUM_MODULES-1:0]                    available_o,
  output logic        [NUM_PROGRESSIVE-1:0][MaxSubEntries-1:0] sub_clk_en_o
);

  `include "bdt_assert.svh"

  // ==========================================================================
  // Gating state machines
  // ==========================================================================

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_module
    bdt_gate_fsm u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (module_cfg_i[m]),
      .demand_i    (demand_i[m]),
      .hint_i      (hint_i[m]),
      .idle_i      (idle_i[m]),
      .grant_i     (grant_i[m]),
      .grant_on_i  (grant_on_i[m]),
      .in_flight_i (in_flight_i[m]),
      .req_o       (req_o[m]),
      .module_off_o(module_off_o[m]),
      .clk_en_o    (clk_en_o[m]),
      .available_o (available_o[m])
    );
  end

  // ==========================================================================
  // Sub-clock enables
  // ==========================================================================

  // Without the sequencer every sub-clock below the count follows the module
  // clock. A row naming a module outside this build stays low.
  for (genvar r = 0; r < NUM_PROGRESSIVE; r++) begin : g_progressive
    localparam int unsigned ModuleId = int'(PROGRESSIVE_MAP[r].module_id);
    localparam int unsigned SubCount = int'(PROGRESSIVE_MAP[r].sub_count);

    for (genvar s = 0; s < MaxSubEntries; s++) begin : g_sub
      if ((ModuleId < NUM_MODULES) && (s < SubCount)) begin : g_follow
        assign sub_clk_en_o[r][s] = clk_en_o[ModuleId];
      end else begin : g_low
        assign sub_clk_en_o[r][s] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `BDT_ASSERT_INIT(ProgressiveRowsFit, NUM_PROGRESSIVE <= MaxProgressive)

endmodule
