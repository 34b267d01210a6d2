// ============================================================================
// bdt_avail.sv : gating states, requests and clock enables of all modules
// ============================================================================

module bdt_avail
  import bdt_pkg::*;
#(
  parameter int unsigned      NUM_MODULES     = MaxModules,
  parameter int unsigned      NUM_PROGRESSIVE = DefaultNumProgressive,
  parameter progressive_map_t PROGRESSIVE_MAP = DefaultProgressiveMap,
  parameter bit               PROGRESSIVE_EN  = 1'b1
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
  // Progressive map
  // ==========================================================================

  // A row is used when it names a module of this build with a count. It is
  // sequenced when the sequencer is built and the count is 2 or more.
  function automatic bit row_used(input int unsigned r);
    return (PROGRESSIVE_MAP[r].sub_count != '0)
        && (int'(PROGRESSIVE_MAP[r].module_id) < NUM_MODULES);
  endfunction

  function automatic bit row_sequenced(input int unsigned r);
    return PROGRESSIVE_EN && row_used(r) && (int'(PROGRESSIVE_MAP[r].sub_count) >= 2);
  endfunction

  // Sequenced row of a module, or MaxProgressive for none
  function automatic int unsigned sequenced_row(input int unsigned m);
    for (int unsigned r = 0; r < NUM_PROGRESSIVE; r++) begin
      if (row_sequenced(r) && (int'(PROGRESSIVE_MAP[r].module_id) == m)) return r;
    end
    return MaxProgressive;
  endfunction

  function automatic bit map_fits();
    for (int unsigned r = 0; r < NUM_PROGRESSIVE; r++) begin
      if (row_used(r)) begin
        if (int'(PROGRESSIVE_MAP[r].sub_count) > MaxSubEntries) return 1'b0;
        for (int unsigned q = 0; q < r; q++) begin
          if (row_used(q) && (PROGRESSIVE_MAP[q].module_id == PROGRESSIVE_MAP[r].module_id)) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  `BDT_ASSERT_INIT(ProgressiveRowsFit, NUM_PROGRESSIVE >= 1 && NUM_PROGRESSIVE <= MaxProgressive)
  `BDT_ASSERT_INIT(ProgressiveMapFits, map_fits())

  // ==========================================================================
  // Gating state machines and sequencers
  // ==========================================================================

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_module
    localparam int unsigned Row = sequenced_row(m);

    logic full;
    logic last;
    logic completes;

    if (Row < MaxProgressive) begin : g_sequenced
      localparam int unsigned SubCount = int'(PROGRESSIVE_MAP[Row].sub_count);

      bdt_prog_seq #(
        .SUB_COUNT(SubCount)
      ) u_sequencer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .step_up_i   (grant_i[m] && grant_on_i[m]),
        .step_down_i (grant_i[m] && !grant_on_i[m]),
        .sub_clk_en_o(sub_clk_en_o[Row]),
        .full_o      (full),
        .last_o      (last),
        .completes_o (completes)
      );

      `BDT_ASSERT(ClockFollowsFirstSubEntry, clk_en_o[m] == sub_clk_en_o[Row][0])
      `BDT_ASSERT(AvailableNeedsLastSubEntry, available_o[m] |-> sub_clk_en_o[Row][SubCount-1])
    end else begin : g_single
      assign full      = 1'b1;
      assign last      = 1'b1;
      assign completes = 1'b1;
    end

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
      .full_i      (full),
      .last_i      (last),
      .completes_i (completes),
      .req_o       (req_o[m]),
      .module_off_o(module_off_o[m]),
      .clk_en_o    (clk_en_o[m]),
      .available_o (available_o[m])
    );
  end

  // ==========================================================================
  // Sub-clock enables of rows without a sequencer
  // ==========================================================================

  // Every sub-clock below the count follows the module clock. An unused row
  // stays low.
  for (genvar r = 0; r < NUM_PROGRESSIVE; r++) begin : g_row
    localparam int unsigned ModuleId = int'(PROGRESSIVE_MAP[r].module_id);
    localparam int unsigned SubCount = int'(PROGRESSIVE_MAP[r].sub_count);

    if (!row_sequenced(r)) begin : g_follow
      for (genvar s = 0; s < MaxSubEntries; s++) begin : g_sub
        if (row_used(r) && (s < SubCount)) begin : g_on
          assign sub_clk_en_o[r][s] = clk_en_o[ModuleId];
        end else begin : g_low
          assign sub_clk_en_o[r][s] = 1'b0;
        end
      end
    end
  end

endmodule
