// ============================================================================
// bdt_adm_tb_pkg.sv : floorplans and configurations of the admission bench
// ============================================================================

package bdt_adm_tb_pkg;

  import bdt_pkg::*;

  // ==========================================================================
  // Floorplans
  // ==========================================================================

  localparam int unsigned FloorplanDefault = 0;
  localparam int unsigned FloorplanFormal  = 1;
  localparam int unsigned FloorplanShared  = 2;

  // Shared-module case: domain 0 holds modules 0 to 4, domain 1 holds
  // modules 5 to 9, and module 10 sits in both.
  localparam int unsigned SharedModule = 10;

  function automatic module_map_t shared_module_map();
    module_map_t map;
    map = '0;
    for (int unsigned m = 0; m < 5; m++) map[m] = in_domains(1, 0);
    for (int unsigned m = 5; m < 10; m++) map[m] = in_domains(1, 1);
    map[SharedModule] = in_domains(2, 0, 1);
    return map;
  endfunction

  localparam floorplan_t SharedFloorplan = build_floorplan(shared_module_map(), FormalModules);

  function automatic floorplan_t select_floorplan(input int unsigned selection);
    case (selection)
      FloorplanFormal: return FormalFloorplan;
      FloorplanShared: return SharedFloorplan;
      default:         return DefaultFloorplan;
    endcase
  endfunction

  // ==========================================================================
  // Configuration builders
  // ==========================================================================

  function automatic budget_set_t budget_set(input int unsigned up, input int unsigned down,
                                             input int unsigned window_up,
                                             input int unsigned window_down);
    budget_set_t set;
    set.up          = budget_t'(up);
    set.down        = budget_t'(down);
    set.window_up   = window_budget_t'(window_up);
    set.window_down = window_budget_t'(window_down);
    return set;
  endfunction

  function automatic int unsigned smallest_budget(input budget_set_t set);
    int unsigned least = int'(set.up);
    if (int'(set.down) < least) least = int'(set.down);
    if (int'(set.window_up) < least) least = int'(set.window_up);
    if (int'(set.window_down) < least) least = int'(set.window_down);
    return least;
  endfunction

  // Every candidate enabled, identity order, one weight and one budget set
  function automatic domain_cfg_array_t uniform_config(input floorplan_t fp,
                                                       input int unsigned weight,
                                                       input budget_set_t budgets);
    domain_cfg_array_t cfg;
    cfg = '0;
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      cfg[d].normal   = budgets;
      cfg[d].fallback = budgets;
      for (int unsigned e = 0; e < MaxEntries; e++) begin
        cfg[d].order[e]        = entry_id_t'(e);
        cfg[d].entry[e].enable = fp[d][e].valid;
        cfg[d].entry[e].weight = weight_t'(weight);
      end
    end
    return cfg;
  endfunction

  function automatic int entry_of(input floorplan_t fp, input int unsigned module_id,
                                  input int unsigned domain, input int unsigned num_entries);
    for (int unsigned e = 0; e < num_entries; e++) begin
      if (fp[domain][e].valid && fp[domain][e].module_id == module_id_t'(module_id)) return e;
    end
    return -1;
  endfunction

  function automatic logic [MaxModules-1:0] module_mask(input int list[$]);
    logic [MaxModules-1:0] mask = '0;
    foreach (list[i]) mask[list[i]] = 1'b1;
    return mask;
  endfunction

  // ==========================================================================
  // Random valid configuration
  // ==========================================================================

  localparam int unsigned StyleSpread   = 0;
  localparam int unsigned StyleAtBudget = 1;
  localparam int unsigned StyleDefault  = 2;
  localparam int unsigned StyleMixed    = 3;
  localparam int unsigned StyleCount    = 4;

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + $urandom % (high - low + 1);
  endfunction

  function automatic budget_set_t random_budgets(input int unsigned style);
    int unsigned up;
    int unsigned down;
    case (style)
      StyleAtBudget: begin
        up = pick(4, 31);
        if (pick(0, 3) == 0) return budget_set(up, up, 2 * up, 2 * up);
        return budget_set(up, up, up, up);
      end
      StyleDefault: begin
        return pick(0, 1) == 1 ? DefaultBudgets : DefaultFallbackBudgets;
      end
      default: begin
        up   = pick(2, 40);
        down = pick(2, 40);
        if (pick(0, 9) == 0) return budget_set(up, down, pick(1, up), pick(1, down));
        return budget_set(up, down, pick(up, 3 * up), pick(down, 3 * down));
      end
    endcase
  endfunction

  // Validation rules of the commit: every weight within every budget of its
  // domain, every module with an enabled entry, every order a permutation.
  function automatic domain_cfg_array_t random_config(input floorplan_t fp,
                                                      input int unsigned num_modules,
                                                      input int unsigned num_domains,
                                                      input int unsigned num_entries,
                                                      input int unsigned style);
    domain_cfg_array_t cfg;
    int unsigned       enabled[MaxModules];
    cfg = '0;
    for (int unsigned m = 0; m < MaxModules; m++) enabled[m] = 0;

    for (int unsigned d = 0; d < MaxDomains; d++) begin
      int unsigned domain_style = style == StyleMixed ? pick(0, StyleMixed - 1) : style;
      int unsigned cap;
      int unsigned enable_rate = pick(0, 3) == 0 ? 100 : 80;

      // queue order
      for (int unsigned p = 0; p < MaxEntries; p++) cfg[d].order[p] = entry_id_t'(p);
      for (int unsigned p = num_entries - 1; p > 0; p--) begin
        int unsigned     other = pick(0, p);
        entry_id_t       swap  = cfg[d].order[p];
        cfg[d].order[p]     = cfg[d].order[other];
        cfg[d].order[other] = swap;
      end

      // budgets
      cfg[d].normal = random_budgets(domain_style);
      if (domain_style == StyleAtBudget) cfg[d].fallback = cfg[d].normal;
      else cfg[d].fallback = random_budgets(domain_style);
      cap = smallest_budget(cfg[d].normal);
      if (smallest_budget(cfg[d].fallback) < cap) cap = smallest_budget(cfg[d].fallback);
      if (cap > 31) cap = 31;

      // entries
      for (int unsigned e = 0; e < MaxEntries; e++) begin
        bit candidate = e < num_entries && fp[d][e].valid && int'(fp[d][e].module_id) < num_modules;
        int unsigned weight;
        if (domain_style == StyleAtBudget) weight = pick(0, 9) < 7 ? cap : pick(0, cap);
        else weight = pick(0, 4) == 0 ? cap : pick(cap > 0 ? 1 : 0, cap);
        if (pick(0, 49) == 0) weight = 0;
        cfg[d].entry[e].weight = weight_t'(weight);
        cfg[d].entry[e].enable = candidate ? pick(1, 100) <= enable_rate : pick(0, 7) == 0;
        if (candidate && cfg[d].entry[e].enable && d < num_domains) begin
          enabled[fp[d][e].module_id]++;
        end
      end
    end

    // every module keeps an enabled entry
    for (int unsigned m = 0; m < num_modules; m++) begin
      int unsigned choices = 0;
      int unsigned chosen;
      if (enabled[m] > 0) continue;
      for (int unsigned d = 0; d < num_domains; d++) begin
        if (entry_of(fp, m, d, num_entries) >= 0) choices++;
      end
      if (choices == 0) continue;
      chosen = pick(0, choices - 1);
      for (int unsigned d = 0; d < num_domains; d++) begin
        int e = entry_of(fp, m, d, num_entries);
        if (e < 0) continue;
        if (chosen == 0) cfg[d].entry[e].enable = 1'b1;
        if (chosen == 0) break;
        chosen--;
      end
    end
    return cfg;
  endfunction

  // Mirrors the commit's validation; returns an empty string for a valid set
  function automatic string validate_config(input domain_cfg_array_t cfg, input floorplan_t fp,
                                            input int unsigned num_modules,
                                            input int unsigned num_domains,
                                            input int unsigned num_entries);
    int unsigned enabled[MaxModules];
    for (int unsigned m = 0; m < MaxModules; m++) enabled[m] = 0;
    for (int unsigned d = 0; d < num_domains; d++) begin
      bit seen[MaxEntries];
      for (int unsigned p = 0; p < MaxEntries; p++) seen[p] = 1'b0;
      for (int unsigned p = 0; p < num_entries; p++) begin
        if (int'(cfg[d].order[p]) >= num_entries || seen[cfg[d].order[p]]) begin
          return $sformatf("domain %0d order is not a permutation", d);
        end
        seen[cfg[d].order[p]] = 1'b1;
      end
      for (int unsigned e = 0; e < num_entries; e++) begin
        int unsigned weight = int'(cfg[d].entry[e].weight);
        if (weight > smallest_budget(cfg[d].normal) || weight > smallest_budget(cfg[d].fallback)) begin
          return $sformatf("domain %0d entry %0d weight %0d above a budget", d, e, weight);
        end
        if (fp[d][e].valid && int'(fp[d][e].module_id) < num_modules && cfg[d].entry[e].enable) begin
          enabled[fp[d][e].module_id]++;
        end
      end
    end
    for (int unsigned m = 0; m < num_modules; m++) begin
      bit placed = 1'b0;
      for (int unsigned d = 0; d < num_domains; d++) begin
        if (entry_of(fp, m, d, num_entries) >= 0) placed = 1'b1;
      end
      if (placed && enabled[m] == 0) return $sformatf("module %0d has no enabled entry", m);
    end
    return "";
  endfunction

endpackage
