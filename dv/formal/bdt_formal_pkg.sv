// ============================================================================
// bdt_formal_pkg.sv : progressive row of the formal harnesses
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

endpackage
