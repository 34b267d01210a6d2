// ============================================================================
// bdt_adm_bypass.sv : fit bits and the idle-domain bypass
// ============================================================================

`include "bdt_assert.svh"

module bdt_adm_bypass
  import bdt_pkg::*;
#(
    parameter int unsigned                            NUM_MODULES         = MaxModules,
    parameter int unsigned                            NUM_DOMAINS         = MaxDomains,
    parameter int unsigned                            NUM_ENTRIES         = MaxEntries,
    parameter floorplan_t                             FLOORPLAN           = DefaultFloorplan,
    // Entries of modules whose steps are charged as a range
    parameter logic [MaxDomains-1:0][MaxEntries-1:0]  PROGRESSIVE_ENTRIES = '0
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Only the weights and the normal budgets are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  domain_cfg_t [NUM_DOMAINS-1:0]                  domain_cfg_i,
    input  domain_cfg_t [NUM_DOMAINS-1:0]                  active_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_MODULES-1:0]                  pair_changed_i,
    input  logic        [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] candidate_i,
    input  logic        [NUM_DOMAINS-1:0]                  frozen_i,
    input  logic        [NUM_DOMAINS-1:0]                  fallback_i,
    input  logic                                           hold_i,
    input  sum_t        [NUM_DOMAINS-1:0]                  max_suffix_i,
    input  sum_t        [NUM_DOMAINS-1:0]                  min_suffix_i,
    input  sum_t        [NUM_DOMAINS-1:0][            1:0] step_upper_pair_i,
    input  sum_t        [NUM_DOMAINS-1:0][            1:0] step_lower_pair_i,
    input  logic        [NUM_DOMAINS-1:0]                  domain_urgent_i,
    input  logic        [NUM_DOMAINS-1:0]                  domain_requested_i,
    input  logic        [NUM_DOMAINS-1:0]                  domain_accepted_i,
    input  logic        [NUM_MODULES-1:0]                  hint_i,
    input  logic        [NUM_MODULES-1:0]                  module_off_i,
    input  request_t    [NUM_MODULES-1:0]                  req_i,
    input  logic        [NUM_MODULES-1:0]                  in_flight_i,
    input  logic        [NUM_MODULES-1:0]                  active_i,
    output logic        [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] bypass_o,
    output logic        [NUM_MODULES-1:0]                  module_bypass_o
);

  // ==========================================================================
  // Fit bits
  // ==========================================================================

  // Computed one cycle ahead and cleared under the hold, so after a swap
  // the bypass waits for bits taken under the new set. A second bit is taken
  // under the active enables and weights, which a module at rest loads into
  // its effective pair at the end of the cycle. It is used in the cycle
  // after a load that changed the pair, selected by a registered flag, so
  // the bypass is never refused for a stale bit and the hint path is
  // unchanged.
  logic [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] fit_in_force_q, fit_in_force_d;
  logic [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] fit_active_q, fit_active_d;
  logic [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] active_candidate;
  logic [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] fit;

  // w + SU <= window_up with SU = max(0, hU + maxE) splits into
  // w <= window_up and w + hU + maxE <= window_up, the second taking the
  // upper step hU of this cycle as its carry-save pair. The lower side needs
  // only l + hL + minE >= -window_down, with l the lower contribution of the
  // ON step (w, or 0 for a progressive entry), because l >= 0 covers the
  // empty suffix. It can fail after a fallback set with a larger window_down
  // has left a deep history, which the scan refuses as well.
  function automatic logic entry_fits(input logic candidate, input weight_t entry_weight,
                                      input logic progressive, input int unsigned d);
    sum_t weight;
    sum_t lower_weight;
    sum_t window_room;
    sum_t window_floor;
    weight       = sum_t'(entry_weight);
    lower_weight = progressive ? sum_t'(0) : weight;
    window_room  = sum_t'(domain_cfg_i[d].normal.window_up) - max_suffix_i[d] - weight;
    window_floor = sum_t'(domain_cfg_i[d].normal.window_down) + min_suffix_i[d] + lower_weight;
    return candidate && !frozen_i[d] && !fallback_i[d] && !hold_i
        && (weight <= sum_t'(domain_cfg_i[d].normal.up))
        && (weight <= sum_t'(domain_cfg_i[d].normal.window_up))
        && (window_room - step_upper_pair_i[d][0] - step_upper_pair_i[d][1] >= sum_t'(0))
        && (window_floor + step_lower_pair_i[d][0] + step_lower_pair_i[d][1] >= sum_t'(0));
  endfunction

  always_comb begin
    active_candidate = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES) begin
          active_candidate[d][e] = active_cfg_i[d].entry[e].enable;
        end
        fit_in_force_d[d][e] = entry_fits(candidate_i[d][e], domain_cfg_i[d].entry[e].weight,
                                          PROGRESSIVE_ENTRIES[d][e], d);
        fit_active_d[d][e] = entry_fits(active_candidate[d][e], active_cfg_i[d].entry[e].weight,
                                        PROGRESSIVE_ENTRIES[d][e], d);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_in_force_q <= '0;
      fit_active_q   <= '0;
    end else begin
      fit_in_force_q <= fit_in_force_d;
      fit_active_q   <= fit_active_d;
    end
  end

  // Bit taken under the pair in force in this cycle
  always_comb begin
    fit = fit_in_force_q;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES
            && pair_changed_i[int'(FLOORPLAN[d][e].module_id)]) begin
          fit[d][e] = fit_active_q[d][e];
        end
      end
    end
  end

  // ==========================================================================
  // Qualification
  // ==========================================================================

  logic [NUM_DOMAINS-1:0] domain_open;
  logic [NUM_MODULES-1:0] closed;
  logic [NUM_MODULES-1:0] ready;
  logic [NUM_MODULES-1:0] qualify;

  assign domain_open = ~frozen_i & ~fallback_i & ~domain_urgent_i & ~domain_requested_i
                     & ~domain_accepted_i & {NUM_DOMAINS{!hold_i}};

  // Everything but the hint comes from registers.
  always_comb begin
    closed = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES) begin
          closed[int'(FLOORPLAN[d][e].module_id)] |= candidate_i[d][e] && !(fit[d][e] && domain_open[d]);
        end
      end
    end
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      ready[m] = active_i[m] && module_off_i[m] && !req_i[m].valid && !in_flight_i[m] && !closed[m];
    end
  end

  assign qualify = ready & hint_i;

  // ==========================================================================
  // Sole qualifier per domain
  // ==========================================================================

  logic [NUM_DOMAINS-1:0][NUM_ENTRIES-1:0] qualify_entry;
  logic [NUM_MODULES-1:0]                  crowded;
  logic [NUM_MODULES-1:0]                  module_bypass;

  always_comb begin
    logic others;
    qualify_entry = '0;
    crowded       = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES) begin
          qualify_entry[d][e] = candidate_i[d][e] && qualify[int'(FLOORPLAN[d][e].module_id)];
        end
      end
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES) begin
          others = 1'b0;
          for (int unsigned f = 0; f < NUM_ENTRIES; f++) begin
            if (f != e) others |= qualify_entry[d][f];
          end
          crowded[int'(FLOORPLAN[d][e].module_id)] |= candidate_i[d][e] && others;
        end
      end
    end
    module_bypass = qualify & ~crowded;
  end

  always_comb begin
    bypass_o = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < NUM_MODULES) begin
          bypass_o[d][e] = candidate_i[d][e] && module_bypass[int'(FLOORPLAN[d][e].module_id)];
        end
      end
    end
  end

  assign module_bypass_o = module_bypass;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT(NoBypassWhileHold, !hold_i || module_bypass == '0)
  `BDT_ASSERT(BypassOnlyOff, (module_bypass & ~(module_off_i & hint_i)) == '0)
  `BDT_ASSERT(FitClearedUnderHold,
              !$past(hold_i) || (fit_in_force_q == '0 && fit_active_q == '0))

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : gen_domain_check
    `BDT_ASSERT(OneBypassPerDomain, $onehot0(bypass_o[d]))
    `BDT_ASSERT(BypassInOpenDomain, bypass_o[d] == '0 || domain_open[d])
  end

endmodule
