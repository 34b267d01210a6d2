// ============================================================================
// bdt_cfg_validate.sv : commit check of the shadow set
// ============================================================================

module bdt_cfg_validate
  import bdt_pkg::*;
#(
  parameter int unsigned      NUM_MODULES     = MaxModules,
  parameter int unsigned      NUM_DOMAINS     = MaxDomains,
  parameter int unsigned      NUM_ENTRIES     = MaxEntries,
  parameter int unsigned      NUM_PROGRESSIVE = DefaultNumProgressive,
  parameter floorplan_t       FLOORPLAN       = DefaultFloorplan,
  parameter progressive_map_t PROGRESSIVE_MAP = DefaultProgressiveMap,
  parameter bit               PROGRESSIVE_EN  = 1'b1
) (
  input  logic                                   clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                   start_i,
  // Order fields and entries past NUM_ENTRIES are zero and not read
  /* verilator lint_off UNUSEDSIGNAL */
  input  domain_cfg_t      [    NUM_DOMAINS-1:0] shadow_i,
  // Unused progressive rows are zero and not read
  input  sub_count_array_t                       sub_count_i,
  // Only the entries of progressive modules are read
  input  prog_effective_t  [NUM_PROGRESSIVE-1:0] effective_i,
  input  domain_cfg_t      [    NUM_DOMAINS-1:0] active_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                   decide_o,
  output commit_result_t                         result_o
);

  `include "bdt_assert.svh"

  // ==========================================================================
  // Floorplan tables
  // ==========================================================================

  typedef logic [NUM_ENTRIES-1:0] entry_mask_t;

  typedef struct packed {
    logic       present;
    domain_id_t domain;
    entry_id_t  entry;
  } location_t;

  typedef location_t [NUM_MODULES-1:0] location_table_t;

  // First floorplan entry of each module, lowest domain first
  function automatic location_table_t first_locations();
    location_table_t table_out;
    table_out = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES
            && !table_out[int'(FLOORPLAN[d][e].module_id)].present) begin
          table_out[int'(FLOORPLAN[d][e].module_id)] = '{
            present: 1'b1,
            domain:  domain_id_t'(d),
            entry:   entry_id_t'(e)
          };
        end
      end
    end
    return table_out;
  endfunction

  localparam location_table_t FirstLocation = first_locations();

  localparam domain_id_t LastDomain = domain_id_t'(NUM_DOMAINS - 1);

  typedef logic [MaxProgressive-1:0] row_mask_t;

  // A used row has a count in the map and a module of this build.
  function automatic row_mask_t used_rows();
    row_mask_t used;
    used = '0;
    for (int unsigned r = 0; r < NUM_PROGRESSIVE && r < MaxProgressive; r++) begin
      used[r] = PROGRESSIVE_EN && (PROGRESSIVE_MAP[r].sub_count != '0)
             && (int'(PROGRESSIVE_MAP[r].module_id) < NUM_MODULES);
    end
    return used;
  endfunction

  localparam row_mask_t UsedRow = used_rows();

  localparam prog_slot_table_t ProgSlot = progressive_slots(
      FLOORPLAN, NUM_DOMAINS, NUM_ENTRIES, NUM_MODULES, PROGRESSIVE_MAP, NUM_PROGRESSIVE,
      PROGRESSIVE_EN
  );

  // ==========================================================================
  // Priority encoder
  // ==========================================================================

  function automatic entry_id_t first_set(input entry_mask_t mask);
    entry_mask_t below;
    entry_id_t   index;
    below = mask << 1;
    for (int unsigned span = 1; span < NUM_ENTRIES; span = span * 2) below |= below << span;
    index = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      index |= {EntryIdWidth{mask[e] && !below[e]}} & entry_id_t'(e);
    end
    return index;
  endfunction

  // ==========================================================================
  // Stage 1: per-position and per-entry failures of one domain
  // ==========================================================================

  logic        run_q;
  domain_id_t  index_q;
  domain_cfg_t selected;
  entry_mask_t progressive_selected;
  weight_t     [NUM_ENTRIES-1:0] effective_selected;
  weight_t     [NUM_ENTRIES-1:0] active_selected;
  entry_mask_t effective_enabled;
  entry_mask_t active_enabled;
  entry_mask_t order_fail_d, order_fail_q;
  entry_mask_t normal_fail_d, normal_fail_q;
  entry_mask_t fallback_fail_d, fallback_fail_q;
  entry_mask_t in_use_fail_d, in_use_fail_q;
  entry_mask_t enabled_d, enabled_q;

  // The effective weights are read live. Between this stage and the swap a
  // module can only load them from the active set, which is checked too.
  always_comb begin
    selected             = '0;
    progressive_selected = '0;
    effective_selected   = '0;
    active_selected      = '0;
    effective_enabled    = '0;
    active_enabled       = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      if (index_q == domain_id_t'(d)) begin
        selected = shadow_i[d];
        for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
          if (ProgSlot[d][e].valid) begin
            progressive_selected[e] = 1'b1;
            effective_selected[e]   = effective_i[ProgSlot[d][e].row].weight[ProgSlot[d][e].slot];
            active_selected[e]      = active_i[d].entry[e].weight;
            effective_enabled[e]    = effective_i[ProgSlot[d][e].row].enable[ProgSlot[d][e].slot];
            active_enabled[e]       = active_i[d].entry[e].enable;
          end
        end
      end
    end
  end

  // The shadow holds zero at entries without a module, so the enable bit
  // alone marks an enabled entry.
  always_comb begin
    for (int unsigned p = 0; p < NUM_ENTRIES; p++) begin
      order_fail_d[p] = selected.order[p] >= entry_id_t'(NUM_ENTRIES);
      for (int unsigned q = 0; q < p; q++) begin
        order_fail_d[p] |= selected.order[q] == selected.order[p];
      end
    end
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      enabled_d[e]       = selected.entry[e].enable;
      normal_fail_d[e]   = enabled_d[e] && over_budget(selected.entry[e].weight, selected.normal);
      fallback_fail_d[e] = enabled_d[e] && over_budget(selected.entry[e].weight, selected.fallback);
      in_use_fail_d[e]   = progressive_selected[e]
                        && ((effective_enabled[e]
                             && (over_budget(effective_selected[e], selected.normal)
                                 || over_budget(effective_selected[e], selected.fallback)))
                            || (active_enabled[e]
                                && (over_budget(active_selected[e], selected.normal)
                                    || over_budget(active_selected[e], selected.fallback))));
    end
  end

  // ==========================================================================
  // Stage 2: first failure and enabled modules
  // ==========================================================================

  logic                   check_q;
  domain_id_t             check_index_q;
  logic                   decide_q;
  logic                   failed_q;
  commit_result_t         first_q;
  logic [NUM_MODULES-1:0] covered_q;
  logic [NUM_MODULES-1:0] covered_d;
  logic                   domain_failed;
  commit_result_t         domain_result;

  always_comb begin
    domain_failed = |{order_fail_q, normal_fail_q, fallback_fail_q, in_use_fail_q};
    domain_result = '{
      module_id: '0,
      entry:     '0,
      domain:    check_index_q,
      code:      CommitNone
    };
    if (|order_fail_q) begin
      domain_result.code  = CommitOrder;
      domain_result.entry = first_set(order_fail_q);
    end else if (|normal_fail_q) begin
      domain_result.code  = CommitWeightNormal;
      domain_result.entry = first_set(normal_fail_q);
    end else if (|fallback_fail_q) begin
      domain_result.code  = CommitWeightFallback;
      domain_result.entry = first_set(fallback_fail_q);
    end else if (|in_use_fail_q) begin
      domain_result.code  = CommitWeightInUse;
      domain_result.entry = first_set(in_use_fail_q);
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
          if (ProgSlot[d][e].valid && (check_index_q == domain_id_t'(d))
              && (domain_result.entry == entry_id_t'(e))) begin
            domain_result.module_id = FLOORPLAN[d][e].module_id;
          end
        end
      end
    end
  end

  always_comb begin
    covered_d = covered_q;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES) begin
          covered_d[int'(FLOORPLAN[d][e].module_id)] |=
            check_q && (check_index_q == domain_id_t'(d)) && enabled_q[e];
        end
      end
    end
  end

  // ==========================================================================
  // Sub-entry counts
  // ==========================================================================

  // The shadow is stable from the cycle after the request, so the registered
  // failures are final well before the decision.
  row_mask_t sub_fail_d, sub_fail_q;

  always_comb begin
    for (int unsigned r = 0; r < MaxProgressive; r++) begin
      sub_fail_d[r] = UsedRow[r]
                   && ((sub_count_i[r] == '0) || (sub_count_i[r] > PROGRESSIVE_MAP[r].sub_count));
    end
  end

  // ==========================================================================
  // Decision: modules without an enabled entry, then sub-entry counts
  // ==========================================================================

  logic [NUM_MODULES-1:0] uncovered;
  logic [NUM_MODULES-1:0] uncovered_below;
  logic [NUM_MODULES-1:0] uncovered_first;
  row_mask_t              row_below;
  row_mask_t              row_first;
  commit_result_t         module_result;
  commit_result_t         row_result;

  // The lowest set bit is found with a prefix OR and the result is an AND-OR
  // of one-hot terms, so the decision path stays logarithmic in the module
  // count instead of becoming a 64-deep priority chain.
  always_comb begin
    row_below = sub_fail_q << 1;
    for (int unsigned span = 1; span < MaxProgressive; span = span * 2) begin
      row_below |= row_below << span;
    end
    row_first  = sub_fail_q & ~row_below;
    row_result = '{module_id: '0, entry: '0, domain: '0, code: CommitDone};
    if (sub_fail_q != '0) row_result.code = CommitSubCount;
    for (int unsigned r = 0; r < MaxProgressive; r++) begin
      row_result.module_id |= {ModuleIdWidth{row_first[r]}} & PROGRESSIVE_MAP[r].module_id;
      row_result.entry     |= {EntryIdWidth{row_first[r]}} & entry_id_t'(r);
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      uncovered[m] = FirstLocation[m].present && !covered_q[m];
    end
    uncovered_below = uncovered << 1;
    for (int unsigned span = 1; span < NUM_MODULES; span = span * 2) begin
      uncovered_below |= uncovered_below << span;
    end
    uncovered_first = uncovered & ~uncovered_below;
    if (uncovered != '0) begin
      module_result = '{module_id: '0, entry: '0, domain: '0, code: CommitNoDomain};
      for (int unsigned m = 0; m < NUM_MODULES; m++) begin
        module_result.module_id |= {ModuleIdWidth{uncovered_first[m]}} & module_id_t'(m);
        module_result.entry     |= {EntryIdWidth{uncovered_first[m]}} & FirstLocation[m].entry;
        module_result.domain    |= {DomainIdWidth{uncovered_first[m]}} & FirstLocation[m].domain;
      end
    end else begin
      module_result = row_result;
    end
  end

  assign decide_o = decide_q;
  assign result_o = failed_q ? first_q : module_result;

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q           <= 1'b0;
      index_q         <= '0;
      order_fail_q    <= '0;
      normal_fail_q   <= '0;
      fallback_fail_q <= '0;
      in_use_fail_q   <= '0;
      enabled_q       <= '0;
      sub_fail_q      <= '0;
      check_q         <= 1'b0;
      check_index_q   <= '0;
      decide_q        <= 1'b0;
      failed_q        <= 1'b0;
      first_q         <= '{module_id: '0, entry: '0, domain: '0, code: CommitNone};
      covered_q       <= '0;
    end else begin
      order_fail_q    <= order_fail_d;
      normal_fail_q   <= normal_fail_d;
      fallback_fail_q <= fallback_fail_d;
      in_use_fail_q   <= in_use_fail_d;
      enabled_q       <= enabled_d;
      sub_fail_q      <= sub_fail_d;
      check_q         <= run_q;
      check_index_q   <= index_q;
      decide_q        <= check_q && (check_index_q == LastDomain);
      if (start_i) begin
        run_q     <= 1'b1;
        index_q   <= '0;
        failed_q  <= 1'b0;
        covered_q <= '0;
      end else begin
        if (run_q) begin
          run_q   <= index_q != LastDomain;
          index_q <= index_q + 1'b1;
        end
        covered_q <= covered_d;
        if (check_q && domain_failed && !failed_q) begin
          failed_q <= 1'b1;
          first_q  <= domain_result;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT_INIT(ValidateDomainsFit, NUM_DOMAINS >= 1 && NUM_DOMAINS <= MaxDomains)
  `BDT_ASSERT_INIT(ValidateEntriesFit, NUM_ENTRIES >= 1 && NUM_ENTRIES <= MaxEntries)
  `BDT_ASSERT_INIT(ValidateRowsFit, NUM_PROGRESSIVE <= MaxProgressive)

  `BDT_ASSERT(StartOnlyWhenIdle, start_i |-> !run_q && !check_q && !decide_q)
  `BDT_ASSERT(DecideAfterLastDomain, decide_o |-> $past(check_q && check_index_q == LastDomain))
  `BDT_ASSERT(ResultCodeLegal, decide_o |-> result_o.code inside {CommitDone, CommitOrder,
                                                                 CommitWeightNormal,
                                                                 CommitWeightFallback,
                                                                 CommitNoDomain,
                                                                 CommitSubCount,
                                                                 CommitWeightInUse})
  `BDT_ASSERT(SubCountStableWhileChecking, run_q |-> $stable(sub_count_i))
  `BDT_ASSERT(OneFirstModule, $onehot0(uncovered_first) && ((uncovered != '0) == (uncovered_first != '0)))
  `BDT_ASSERT(OneFirstRow, $onehot0(row_first) && ((sub_fail_q != '0) == (row_first != '0)))

endmodule
