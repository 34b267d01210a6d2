// ============================================================================
// bdt_formal_membership.sv : enabled domains and weights of each module
// ============================================================================

module bdt_formal_membership
  import bdt_pkg::*;
#(
  parameter int unsigned NUM_MODULES = FormalModules,
  parameter int unsigned NUM_DOMAINS = FormalDomains,
  parameter int unsigned NUM_ENTRIES = FormalEntries,
  parameter floorplan_t  FLOORPLAN   = FormalFloorplan
) (
  input  domain_cfg_t [NUM_DOMAINS-1:0]                  domain_cfg_i,
  output logic        [NUM_MODULES-1:0][NUM_DOMAINS-1:0] enabled_o,
  output weight_t     [NUM_MODULES-1:0][NUM_DOMAINS-1:0] weight_o,
  output logic        [NUM_MODULES-1:0]                  shared_o
);

  // ==========================================================================
  // Entry of each module per domain
  // ==========================================================================

  always_comb begin
    enabled_o = '0;
    weight_o  = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < int'(NUM_MODULES)) begin
          enabled_o[FLOORPLAN[d][e].module_id][d] = domain_cfg_i[d].entry[e].enable;
          weight_o[FLOORPLAN[d][e].module_id][d]  = domain_cfg_i[d].entry[e].weight;
        end
      end
    end
  end

  // ==========================================================================
  // Shared modules
  // ==========================================================================

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      shared_o[m] = (enabled_o[m] & (enabled_o[m] - 1'b1)) != '0;
    end
  end

endmodule
