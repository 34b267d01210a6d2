// ============================================================================
// bdt_formal_cfg_check.sv : commit validation rules of a domain set
// ============================================================================

module bdt_formal_cfg_check
  import bdt_pkg::*;
#(
  parameter int unsigned NUM_MODULES = FormalModules,
  parameter int unsigned NUM_DOMAINS = FormalDomains,
  parameter int unsigned NUM_ENTRIES = FormalEntries,
  parameter floorplan_t  FLOORPLAN   = FormalFloorplan
) (
  input  domain_cfg_t [NUM_DOMAINS-1:0] domain_cfg_i,
  output logic                          weights_ok_o,
  output logic                          modules_ok_o,
  output logic                          orders_ok_o,
  output logic                          valid_o
);

  // ==========================================================================
  // Weights within every budget
  // ==========================================================================

  // Only entries that hold a module are checked; an empty slot carries no step.
  function automatic logic weight_fits(input weight_t weight, input budget_set_t budgets);
    return 10'(weight) <= 10'(budgets.up)
        && 10'(weight) <= 10'(budgets.down)
        && 10'(weight) <= budgets.window_up
        && 10'(weight) <= budgets.window_down;
  endfunction

  always_comb begin
    weights_ok_o = 1'b1;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid) begin
          if (!weight_fits(domain_cfg_i[d].entry[e].weight, domain_cfg_i[d].normal)
              || !weight_fits(domain_cfg_i[d].entry[e].weight, domain_cfg_i[d].fallback)) begin
            weights_ok_o = 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Every module enabled somewhere
  // ==========================================================================

  logic [NUM_MODULES-1:0] module_enabled;

  always_comb begin
    module_enabled = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (FLOORPLAN[d][e].valid && int'(FLOORPLAN[d][e].module_id) < int'(NUM_MODULES)
            && domain_cfg_i[d].entry[e].enable) begin
          module_enabled[FLOORPLAN[d][e].module_id] = 1'b1;
        end
      end
    end
  end

  assign modules_ok_o = &module_enabled;

  // ==========================================================================
  // Queue orders are permutations
  // ==========================================================================

  // Positions from NUM_ENTRIES upward are outside the build and left unchecked.
  always_comb begin
    orders_ok_o = 1'b1;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned p = 0; p < NUM_ENTRIES; p++) begin
        if (int'(domain_cfg_i[d].order[p]) >= int'(NUM_ENTRIES)) orders_ok_o = 1'b0;
        for (int unsigned q = p + 1; q < NUM_ENTRIES; q++) begin
          if (domain_cfg_i[d].order[p] == domain_cfg_i[d].order[q]) orders_ok_o = 1'b0;
        end
      end
    end
  end

  assign valid_o = weights_ok_o && modules_ok_o && orders_ok_o;

endmodule
