// ============================================================================
// bdt_formal_pkg.sv : progressive row and B2 floorplan of the harnesses
// ============================================================================

package bdt_formal_pkg;
  import bdt_pkg::*;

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

endpackage
