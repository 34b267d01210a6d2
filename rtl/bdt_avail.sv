// ============================================================================
// bdt_avail.sv : gating states, requests and clock enables of all modules
// ============================================================================

module bdt_avail
  import bdt_pkg::*;
#(
  parameter int unsigned         NUM_MODULES     = MaxModules,
  parameter int unsigned         NUM_PROGRESSIVE = DefaultNumProgressive,
  parameter progressive_map_t    PROGRESSIVE_MAP = DefaultProgressiveMap,
  parameter bit                  PROGRESSIVE_EN  = 1'b1,
  // Effective pair of each row after reset
  parameter sub_count_array_t    RESET_COUNT     = progressive_counts(PROGRESSIVE_MAP),
  parameter prog_weights_array_t RESET_WEIGHT    = '0,
  parameter prog_enables_array_t RESET_ENABLE    = '0
) (
  input  logic                                                     clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  module_cfg_t     [    NUM_MODULES-1:0]                    module_cfg_i,
  input  logic            [    NUM_MODULES-1:0]                    demand_i,
  input  logic            [    NUM_MODULES-1:0]                    hint_i,
  input  logic            [    NUM_MODULES-1:0]                    idle_i,
  input  logic            [    NUM_MODULES-1:0]                    grant_i,
  input  logic            [    NUM_MODULES-1:0]                    grant_on_i,
  input  logic            [    NUM_MODULES-1:0]                    in_flight_i,
  // Read only by the sequencers and the range check
  /* verilator lint_off UNUSEDSIGNAL */
  input  sub_count_t      [NUM_PROGRESSIVE-1:0]                    sub_count_i,
  input  prog_weights_t   [NUM_PROGRESSIVE-1:0]                    weight_i,
  input  prog_enables_t   [NUM_PROGRESSIVE-1:0]                    enable_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output request_t        [    NUM_MODULES-1:0]                    req_o,
  output logic            [    NUM_MODULES-1:0]                    module_off_o,
  output logic            [    NUM_MODULES-1:0]                    clk_en_o,
  output logic            [    NUM_MODULES-1:0]                    available_o,
  output logic            [NUM_PROGRESSIVE-1:0][MaxSubEntries-1:0] sub_clk_en_o,
  output prog_effective_t [NUM_PROGRESSIVE-1:0]                    effective_o,
  output logic            [    NUM_MODULES-1:0]                    pair_changed_o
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
      localparam int unsigned SubCount   = int'(PROGRESSIVE_MAP[Row].sub_count);
      localparam int unsigned ResetCount = int'(RESET_COUNT[Row]);

      logic          at_rest;
      logic          on_idle;
      logic          load;
      sub_count_t    count;
      prog_weights_t weight_q;
      prog_enables_t enable_q;
      logic          changed_q;

      // The pair is loaded only while neither S1 nor the bypass can accept
      // the module: OFF, nothing registered or in flight, and no hint.
      assign at_rest = module_off_o[m] && !req_o[m].valid && !in_flight_i[m] && !hint_i[m];

      // It is also loaded while ON with nothing registered or in flight, so
      // a module that never comes to rest cannot hold an old pair. A hint
      // needs no exclusion here, because the bypass takes only OFF modules.
      assign on_idle = available_o[m] && !req_o[m].valid && !in_flight_i[m];
      assign load    = at_rest || on_idle;

      bdt_prog_seq #(
        .SUB_COUNT  (SubCount),
        .RESET_COUNT(ResetCount)
      ) u_sequencer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .count_i     (sub_count_i[Row]),
        .load_i      (at_rest),
        .load_full_i (on_idle),
        .step_up_i   (grant_i[m] && grant_on_i[m]),
        .step_down_i (grant_i[m] && !grant_on_i[m]),
        .sub_clk_en_o(sub_clk_en_o[Row]),
        .full_o      (full),
        .last_o      (last),
        .completes_o (completes),
        .count_o     (count)
      );

      // Effective weights and enables, loaded with the count. A change is
      // flagged for one cycle, in which the bypass uses its fit bits taken
      // under the active set.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          weight_q  <= RESET_WEIGHT[Row];
          enable_q  <= RESET_ENABLE[Row];
          changed_q <= 1'b0;
        end else begin
          if (load) begin
            weight_q <= weight_i[Row];
            enable_q <= enable_i[Row];
          end
          changed_q <= load && (weight_i[Row] != weight_q || enable_i[Row] != enable_q);
        end
      end

      assign effective_o[Row]  = '{enable: enable_q, count: count, weight: weight_q};
      assign pair_changed_o[m] = changed_q;

`ifndef SYNTHESIS
      // Cycles every wired sub-clock has been on, for the settle check
      localparam int unsigned SettleWidth = $bits(module_cfg_i[m].settle);

      logic [SettleWidth:0] settled_q;
      logic [SettleWidth:0] settle_load;
      logic [SettleWidth:0] settle_min_q;

      assign settle_load = (module_cfg_i[m].settle == '0) ? (SettleWidth + 1)'(1)
                                                          : (SettleWidth + 1)'(module_cfg_i[m].settle);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          settled_q <= '0;
        end else if (!(&sub_clk_en_o[Row][SubCount-1:0])) begin
          settled_q <= '0;
        end else if (settled_q != '1) begin
          settled_q <= settled_q + 1'b1;
        end
      end

      // Settle taken at the grant of the last step, because a later write of
      // the field does not change the settle under way
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          settle_min_q <= '0;
        end else if (grant_i[m] && grant_on_i[m] && completes) begin
          settle_min_q <= settle_load;
        end
      end

      // The pair and load flag of the cycle before, kept in registers because
      // $past read a wrong value in the first cycle after reset here.
      prog_effective_t pair_before_q;
      logic            load_before_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pair_before_q <= '{
            enable: RESET_ENABLE[Row],
            count:  sub_count_t'(ResetCount),
            weight: RESET_WEIGHT[Row]
          };
          load_before_q <= 1'b0;
        end else begin
          pair_before_q <= effective_o[Row];
          load_before_q <= load;
        end
      end
`endif

      `BDT_ASSERT(ClockFollowsFirstSubEntry, clk_en_o[m] == sub_clk_en_o[Row][0])
      `BDT_ASSERT(AvailableNeedsEverySubClock,
                  available_o[m] |-> &sub_clk_en_o[Row][SubCount-1:0])
      `BDT_ASSERT(AvailableAfterSettle, $rose(available_o[m]) |-> settled_q >= settle_min_q)
      `BDT_ASSERT(PairLoadsOnlyWhenIdle, effective_o[Row] == pair_before_q || load_before_q)
      `BDT_ASSERT(PairHeldThroughStep, !grant_i[m] || effective_o[Row] == pair_before_q)
      `BDT_ASSERT(PairChangeFlagged,
                  pair_changed_o[m] == (effective_o[Row].weight != pair_before_q.weight
                                        || effective_o[Row].enable != pair_before_q.enable))
      `BDT_COVER(PairChangedAtRest, pair_changed_o[m])
      `BDT_COVER(HintedAtRestWithNewPair,
                 module_off_o[m] && hint_i[m] && !req_o[m].valid && weight_i[Row] != weight_q)
    end else begin : g_single
      assign full      = 1'b1;
      assign last      = 1'b1;
      assign completes = 1'b1;

      assign pair_changed_o[m] = 1'b0;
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
  // Sub-clock enables of rows without a sequencer, and count range
  // ==========================================================================

  // Every wired sub-clock follows the module clock. An unused row stays low.
  // The configuration unit rejects a commit with a count outside 1 to the
  // wired count, so a count out of range here is a fault upstream. Without
  // the sequencer the counts read as zero and are not used.
  for (genvar r = 0; r < NUM_PROGRESSIVE; r++) begin : g_row
    localparam int unsigned ModuleId = int'(PROGRESSIVE_MAP[r].module_id);
    localparam int unsigned SubCount = int'(PROGRESSIVE_MAP[r].sub_count);

    if (PROGRESSIVE_EN && row_used(r)) begin : g_count_check
      `BDT_ASSERT(SubCountInRange,
                  sub_count_i[r] >= sub_count_t'(1) && sub_count_i[r] <= sub_count_t'(SubCount))
    end

    // A row gating as one entry uses the weights of the active set.
    if (!row_sequenced(r)) begin : g_follow
      if (PROGRESSIVE_EN && row_used(r)) begin : g_single_pair
        assign effective_o[r] = '{enable: enable_i[r], count: sub_count_t'(1), weight: weight_i[r]};
      end else begin : g_no_pair
        assign effective_o[r] = '0;
      end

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
