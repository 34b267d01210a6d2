// ============================================================================
// bdt_admission.sv : domain admission engine, S1 and S2
// ============================================================================

`include "bdt_assert.svh"

module bdt_admission
  import bdt_pkg::*;
#(
    parameter int unsigned           NUM_MODULES         = MaxModules,
    parameter int unsigned           NUM_DOMAINS         = MaxDomains,
    parameter int unsigned           NUM_ENTRIES         = MaxEntries,
    parameter floorplan_t            FLOORPLAN           = DefaultFloorplan,
    parameter domain_cfg_array_t     RESET_DOMAIN_CFG    = DefaultConfig.domain,
    // Modules whose every step is charged as a range and whose entries are
    // always shared; bdt_top takes them from progressive_modules.
    parameter logic [MaxModules-1:0] PROGRESSIVE_MODULES = '0
) (
    input  logic                                          clk_i,
    // Assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  domain_cfg_t [NUM_DOMAINS-1:0]                 domain_cfg_i,
    // Active set and the modules whose weights or enables in domain_cfg_i
    // were loaded from it at the end of the last cycle, for the bypass
    input  domain_cfg_t [NUM_DOMAINS-1:0]                 active_cfg_i,
    input  logic        [NUM_MODULES-1:0]                 pair_changed_i,
    input  age_t                                          aging_threshold_i,
    input  request_t    [NUM_MODULES-1:0]                 req_i,
    input  logic        [NUM_MODULES-1:0]                 module_off_i,
    input  logic        [NUM_MODULES-1:0]                 bypass_hint_i,
    input  logic        [NUM_DOMAINS-1:0]                 freeze_i,
    input  logic        [NUM_DOMAINS-1:0]                 fallback_i,
    input  logic                                          hold_i,
    output logic        [NUM_MODULES-1:0]                 grant_o,
    output logic        [NUM_MODULES-1:0]                 grant_on_o,
    output logic        [NUM_MODULES-1:0]                 in_flight_o,
    output logic                                          s2_busy_o,
    output sum_t        [NUM_DOMAINS-1:0]                 step_upper_o,
    output sum_t        [NUM_DOMAINS-1:0]                 step_lower_o,
    output logic        [NUM_DOMAINS-1:0][EntryIdWidth:0] denied_o
);

  // ==========================================================================
  // Elaboration checks
  // ==========================================================================

  // Every valid floorplan entry must lie inside the built sizes, and a
  // module may appear at most once per domain.
  function automatic bit floorplan_fits(input floorplan_t fp);
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      for (int unsigned e = 0; e < MaxEntries; e++) begin
        if (fp[d][e].valid) begin
          if (d >= NUM_DOMAINS || e >= NUM_ENTRIES || int'(fp[d][e].module_id) >= NUM_MODULES) begin
            return 1'b0;
          end
          for (int unsigned f = 0; f < e; f++) begin
            if (fp[d][f].valid && fp[d][f].module_id == fp[d][e].module_id) return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  `BDT_ASSERT_INIT(ModulesFit, NUM_MODULES >= 1 && NUM_MODULES <= MaxModules)
  `BDT_ASSERT_INIT(DomainsFit, NUM_DOMAINS >= 1 && NUM_DOMAINS <= MaxDomains)
  `BDT_ASSERT_INIT(EntriesFit, NUM_ENTRIES >= 1 && NUM_ENTRIES <= MaxEntries)
  `BDT_ASSERT_INIT(FloorplanFits, floorplan_fits(FLOORPLAN))

  // ==========================================================================
  // Freeze and fallback
  // ==========================================================================

  logic [NUM_DOMAINS-1:0] frozen_q;
  logic [NUM_DOMAINS-1:0] fallback_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q   <= '0;
      fallback_q <= '0;
    end else begin
      frozen_q   <= freeze_i;
      fallback_q <= fallback_i;
    end
  end

  // ==========================================================================
  // Candidates and module classes
  // ==========================================================================

  logic [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] candidate;
  logic [NUM_MODULES-1:0]                  active;
  logic [NUM_MODULES-1:0]                  shared;
  logic [NUM_MODULES-1:0]                  module_frozen;

  always_comb begin
    candidate     = '0;
    active        = '0;
    shared        = '0;
    module_frozen = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES) begin
          candidate[d][e] = domain_cfg_i[d].entry[e].enable;
          shared[int'(FLOORPLAN[d][e].module_id)] |= active[int'(FLOORPLAN[d][e].module_id)] && candidate[d][e];
          active[int'(FLOORPLAN[d][e].module_id)] |= candidate[d][e];
          module_frozen[int'(FLOORPLAN[d][e].module_id)] |= candidate[d][e] && frozen_q[d];
        end
      end
    end
    shared |= PROGRESSIVE_MODULES[NUM_MODULES-1:0];
  end

  // Candidates and classes of the reset configuration, the reset values of
  // the scan-order copies in each queue
  typedef logic [MaxDomains-1:0][MaxEntries-1:0] entry_map_t;

  function automatic entry_map_t reset_candidates();
    entry_map_t result;
    result = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES) begin
          result[d][e] = RESET_DOMAIN_CFG[d].entry[e].enable;
        end
      end
    end
    return result;
  endfunction

  // Entries that hold the given modules
  function automatic entry_map_t module_entries(input logic [MaxModules-1:0] modules);
    entry_map_t result;
    result = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES) begin
          result[d][e] = modules[FLOORPLAN[d][e].module_id];
        end
      end
    end
    return result;
  endfunction

  function automatic entry_map_t reset_shared(input entry_map_t candidates);
    logic [MaxModules-1:0] seen;
    logic [MaxModules-1:0] twice;
    seen  = '0;
    twice = '0;
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      for (int unsigned e = 0; e < MaxEntries; e++) begin
        if (candidates[d][e]) begin
          twice[FLOORPLAN[d][e].module_id] |= seen[FLOORPLAN[d][e].module_id];
          seen[FLOORPLAN[d][e].module_id] = 1'b1;
        end
      end
    end
    return module_entries(twice | PROGRESSIVE_MODULES);
  endfunction

  localparam entry_map_t ResetCandidate   = reset_candidates();
  localparam entry_map_t ResetShared      = reset_shared(ResetCandidate);
  localparam entry_map_t ProgressiveEntry = module_entries(PROGRESSIVE_MODULES);

  // ==========================================================================
  // Per-entry views of module state
  // ==========================================================================

  logic     [NUM_MODULES-1:0]                  in_flight;
  logic     [NUM_MODULES-1:0]                  grant;
  logic     [NUM_MODULES-1:0]                  urgent;
  request_t [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] entry_req;
  logic     [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] entry_in_flight;
  logic     [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] entry_granted;
  logic     [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] entry_shared;
  logic     [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] entry_urgent;

  always_comb begin
    entry_req       = '0;
    entry_in_flight = '0;
    entry_granted   = '0;
    entry_shared    = '0;
    entry_urgent    = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES) begin
          entry_req[d][e]       = req_i[int'(FLOORPLAN[d][e].module_id)];
          entry_in_flight[d][e] = in_flight[int'(FLOORPLAN[d][e].module_id)];
          entry_granted[d][e]   = candidate[d][e] && grant[int'(FLOORPLAN[d][e].module_id)];
          entry_shared[d][e]    = shared[int'(FLOORPLAN[d][e].module_id)];
          entry_urgent[d][e]    = urgent[int'(FLOORPLAN[d][e].module_id)];
        end
      end
    end
  end

  // ==========================================================================
  // S1 per domain and window history
  // ==========================================================================

  logic [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] accept;
  logic [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] bypass;
  sum_t [NUM_DOMAINS-1:0]                  max_suffix;
  sum_t [NUM_DOMAINS-1:0]                  min_suffix;
  sum_t [NUM_DOMAINS-1:0][            1:0] step_upper_pair;
  sum_t [NUM_DOMAINS-1:0][            1:0] step_lower_pair;
  logic [NUM_DOMAINS-1:0]                  domain_urgent;
  logic [NUM_DOMAINS-1:0]                  domain_requested;
  logic [NUM_DOMAINS-1:0]                  domain_accepted;
  sum_t [NUM_DOMAINS-1:0]                  step_upper;
  sum_t [NUM_DOMAINS-1:0]                  step_lower;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : gen_domain
    bdt_adm_queue #(
        .NUM_ENTRIES        (NUM_ENTRIES),
        .PROGRESSIVE_ENTRIES(ProgressiveEntry[d]),
        .RESET_ORDER        (RESET_DOMAIN_CFG[d].order),
        .RESET_CANDIDATE    (ResetCandidate[d]),
        .RESET_SHARED       (ResetShared[d])
    ) u_queue (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .cfg_i            (domain_cfg_i[d]),
        .candidate_i      (candidate[d]),
        .req_i            (entry_req[d]),
        .in_flight_i      (entry_in_flight[d]),
        .shared_i         (entry_shared[d]),
        .urgent_i         (entry_urgent[d]),
        .frozen_i         (frozen_q[d]),
        .fallback_i       (fallback_q[d]),
        .hold_i           (hold_i),
        .max_suffix_i     (max_suffix[d]),
        .min_suffix_i     (min_suffix[d]),
        .granted_i        (entry_granted[d]),
        .bypass_i         (bypass[d]),
        .accept_o         (accept[d]),
        .step_upper_pair_o(step_upper_pair[d]),
        .step_lower_pair_o(step_lower_pair[d]),
        .step_upper_o     (step_upper[d]),
        .step_lower_o     (step_lower[d]),
        .urgent_o         (domain_urgent[d]),
        .requested_o      (domain_requested[d]),
        .accepted_o       (domain_accepted[d]),
        .denied_o         (denied_o[d])
    );

    bdt_adm_window u_window (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .step_upper_i(step_upper[d]),
        .step_lower_i(step_lower[d]),
        .max_suffix_o(max_suffix[d]),
        .min_suffix_o(min_suffix[d])
    );
  end

  // ==========================================================================
  // S2 grant
  // ==========================================================================

  logic [NUM_MODULES-1:0] module_bypass;
  dir_e [NUM_MODULES-1:0] next_dir;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      next_dir[m] = module_bypass[m] ? DirOn : req_i[m].dir;
    end
  end

  bdt_adm_grant #(
      .NUM_MODULES(NUM_MODULES),
      .NUM_DOMAINS(NUM_DOMAINS),
      .NUM_ENTRIES(NUM_ENTRIES),
      .FLOORPLAN  (FLOORPLAN)
  ) u_grant (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .candidate_i(candidate),
      .accept_i   (accept),
      .active_i   (active),
      .frozen_i   (module_frozen),
      .dir_i      (next_dir),
      .grant_o    (grant),
      .grant_on_o (grant_on_o),
      .in_flight_o(in_flight),
      .busy_o     (s2_busy_o)
  );

  assign grant_o      = grant;
  assign in_flight_o  = in_flight;
  assign step_upper_o = step_upper;
  assign step_lower_o = step_lower;

  // ==========================================================================
  // Aging and urgency
  // ==========================================================================

  bdt_adm_aging #(
      .NUM_MODULES(NUM_MODULES),
      .NUM_DOMAINS(NUM_DOMAINS),
      .NUM_ENTRIES(NUM_ENTRIES),
      .FLOORPLAN  (FLOORPLAN)
  ) u_aging (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .candidate_i(candidate),
      .threshold_i(aging_threshold_i),
      .req_i      (req_i),
      .in_flight_i(in_flight),
      .active_i   (active),
      .frozen_i   (module_frozen),
      .urgent_o   (urgent)
  );

  // ==========================================================================
  // Idle-domain bypass
  // ==========================================================================

  bdt_adm_bypass #(
      .NUM_MODULES        (NUM_MODULES),
      .NUM_DOMAINS        (NUM_DOMAINS),
      .NUM_ENTRIES        (NUM_ENTRIES),
      .FLOORPLAN          (FLOORPLAN),
      .PROGRESSIVE_ENTRIES(ProgressiveEntry)
  ) u_bypass (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .domain_cfg_i      (domain_cfg_i),
      .active_cfg_i      (active_cfg_i),
      .pair_changed_i    (pair_changed_i),
      .candidate_i       (candidate),
      .frozen_i          (frozen_q),
      .fallback_i        (fallback_q),
      .hold_i            (hold_i),
      .max_suffix_i      (max_suffix),
      .min_suffix_i      (min_suffix),
      .step_upper_pair_i (step_upper_pair),
      .step_lower_pair_i (step_lower_pair),
      .domain_urgent_i   (domain_urgent),
      .domain_requested_i(domain_requested),
      .domain_accepted_i (domain_accepted),
      .hint_i            (bypass_hint_i),
      .module_off_i      (module_off_i),
      .req_i             (req_i),
      .in_flight_i       (in_flight),
      .active_i          (active),
      .bypass_o          (bypass),
      .module_bypass_o   (module_bypass)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT(InFlightNotAcceptedAgain, (in_flight & $past(in_flight)) == '0)
  `BDT_ASSERT(GrantInFlight, (grant_o & ~in_flight) == '0)
  `BDT_ASSERT(BusyMatchesAccept, s2_busy_o == (accept != '0))

  // Under the reset configuration the live classes equal the reset values
  // of the copies, so the first cycle after reset scans normally.
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : gen_reset_check
    `BDT_ASSERT(ResetClassesMatch,
                domain_cfg_i != RESET_DOMAIN_CFG[NUM_DOMAINS-1:0]
                || (candidate[d] == ResetCandidate[d][NUM_ENTRIES-1:0]
                    && entry_shared[d] == ResetShared[d][NUM_ENTRIES-1:0]))
  end

  // A domain without an entry of a progressive module has one exact step.
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : gen_step_check
    if (ProgressiveEntry[d][NUM_ENTRIES-1:0] == '0) begin : gen_exact
      `BDT_ASSERT(StepsEqualWithoutProgressive, step_upper[d] == step_lower[d])
    end
  end

`ifndef SYNTHESIS
  // Steps summed again from the grant and the module directions, which S2
  // keeps apart from the accepted directions of each queue
  sum_t [NUM_DOMAINS-1:0] step_upper_check;
  sum_t [NUM_DOMAINS-1:0] step_lower_check;

  always_comb begin
    int unsigned m;
    sum_t        weight;
    step_upper_check = '0;
    step_lower_check = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        m      = int'(FLOORPLAN[d][e].module_id);
        weight = sum_t'(domain_cfg_i[d].entry[e].weight);
        if (FLOORPLAN[d][e].valid && m < NUM_MODULES && candidate[d][e] && grant[m]) begin
          if (grant_on_o[m]) begin
            step_upper_check[d] += weight;
            if (!PROGRESSIVE_MODULES[m]) step_lower_check[d] += weight;
          end else begin
            step_lower_check[d] -= weight;
            if (!PROGRESSIVE_MODULES[m]) step_upper_check[d] -= weight;
          end
        end
      end
    end
  end

  `BDT_ASSERT(StepMatchesGrant, step_upper == step_upper_check && step_lower == step_lower_check)
`endif

endmodule
