// ============================================================================
// bdt_formal_pkg.sv : progressive row, B2 floorplan and step rule
// ============================================================================

package bdt_formal_pkg;
  import bdt_pkg::*;

  // Share of one granted entry in the upper and lower S2 steps. A sequenced
  // entry moves the upper bound when ON and the lower when OFF.
  typedef struct packed {
    sum_t upper;
    sum_t lower;
  } step_bounds_t;

  function automatic step_bounds_t granted_step(input logic granted, input logic on,
                                                input logic sequenced, input weight_t weight);
    sum_t signed_weight;
    signed_weight = on ? sum_t'(weight) : -sum_t'(weight);
    return '{upper: (granted && (on || !sequenced)) ? signed_weight : '0,
             lower: (granted && (!on || !sequenced)) ? signed_weight : '0};
  endfunction

  // Module 7, shared by domains 2 and 3, walks through three sub-entries.
  localparam int unsigned FormalProgModule = 7;
  localparam int unsigned FormalProgCount  = 3;

  function automatic progressive_map_t formal_progressive_map(input bit used);
    progressive_map_t map;
    map = '0;
    if (used) begin
      map[0] = '{module_id: module_id_t'(FormalProgModule),
                 sub_count: sub_count_t'(FormalProgCount)};
    end
    return map;
  endfunction

  // Review case B2: module shared lies in domains 0 and 1, and the other
  // ten, in ascending number, are five certain modules of domain 0 and five
  // of domain 1. Domains 2 and 3 hold no module.
  function automatic floorplan_t formal_b2_floorplan(input int unsigned shared);
    module_map_t map;
    int unsigned placed;
    map    = '0;
    placed = 0;
    for (int unsigned m = 0; m < FormalModules; m++) begin
      if (m == shared) begin
        map[m] = in_domains(2, 0, 1);
      end else begin
        map[m] = in_domains(1, (placed < 5) ? 0 : 1);
        placed++;
      end
    end
    return build_floorplan(map, FormalModules);
  endfunction

  // Every candidate of domains 0 and 1 enabled, and every weight and budget
  // of both at one common nonzero level
  function automatic logic b2_at_budget(input domain_cfg_t [FormalDomains-1:0] cfg,
                                        input weight_t level);
    logic ok;
    ok = level != '0;
    for (int unsigned d = 0; d < 2; d++) begin
      for (int unsigned e = 0; e < FormalEntries; e++) begin
        if (!cfg[d].entry[e].enable || cfg[d].entry[e].weight != level) ok = 1'b0;
      end
      if (cfg[d].normal.up != 8'(level)
          || cfg[d].normal.down != 8'(level)
          || cfg[d].normal.window_up != 10'(level)
          || cfg[d].normal.window_down != 10'(level)
          || cfg[d].fallback.up != 8'(level)
          || cfg[d].fallback.down != 8'(level)
          || cfg[d].fallback.window_up != 10'(level)
          || cfg[d].fallback.window_down != 10'(level)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Every queue in identity order
  function automatic logic b2_identity_order(input domain_cfg_t [FormalDomains-1:0] cfg);
    logic ok;
    ok = 1'b1;
    for (int unsigned d = 0; d < FormalDomains; d++) begin
      for (int unsigned p = 0; p < FormalEntries; p++) begin
        if (cfg[d].order[p] != entry_id_t'(p)) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // The modules of domains 0 and 1
  function automatic logic [1:0][FormalModules-1:0] b2_domain_modules(input floorplan_t floorplan);
    logic [1:0][FormalModules-1:0] modules;
    modules = '0;
    for (int unsigned d = 0; d < 2; d++) begin
      for (int unsigned e = 0; e < FormalEntries; e++) begin
        if (floorplan[d][e].valid) modules[d][floorplan[d][e].module_id] = 1'b1;
      end
    end
    return modules;
  endfunction

endpackage
