// ============================================================================
// bdt_tb_current_pkg.sv : real current step checker at the ports
// ============================================================================

package bdt_tb_current_pkg;

  import bdt_pkg::*;
  import bdt_tb_check_pkg::*;

  // ==========================================================================
  // Current checker
  // ==========================================================================

  // The current model is the testbench's assumption about the silicon: the
  // current of one sub-entry of a sequenced module, or of a whole module, in
  // each domain. It is taken from the reset set of the bench, whose weights
  // are exact, and does not follow later commits. The real step of a domain is
  // counted from the enables that switched, never from a weight charged by the
  // block, and is checked against the budgets that the port checker finds in
  // force. The entry enables are taken as the floorplan of the silicon, so a
  // module draws current only in its enabled domains. Tests keep software's
  // weights at or above the real current of each step, so a real step above
  // budget is a fault of the block.
  class bdt_tb_current;

    int unsigned      num_modules;
    int unsigned      num_domains;
    int unsigned      num_entries;
    int unsigned      num_progressive;
    floorplan_t       floorplan;
    progressive_map_t progressive_map;
    bdt_tb_checker    ports;

    // Current per sub-entry of a sequenced row, or per module, by domain
    int          unit_current [MaxModules][MaxDomains];
    int          row_of       [MaxModules];
    int unsigned wired        [MaxModules];

    // Enables of the last cycle and the real steps, newest first
    bit          clk_last     [MaxModules];
    int unsigned on_last      [MaxModules];
    int          history      [MaxDomains][WindowLength];

    // Figures
    int          worst_up     [MaxDomains];
    int          worst_down   [MaxDomains];
    longint      steps_checked;

    int unsigned errors;
    string       first_error;

    function new(input int unsigned      num_modules,
                 input int unsigned      num_domains,
                 input int unsigned      num_entries,
                 input int unsigned      num_progressive,
                 input floorplan_t       floorplan,
                 input progressive_map_t progressive_map,
                 input config_t          reset_cfg,
                 input bdt_tb_checker    ports);
      int unsigned module_id;
      this.num_modules     = num_modules;
      this.num_domains     = num_domains;
      this.num_entries     = num_entries;
      this.num_progressive = num_progressive;
      this.floorplan       = floorplan;
      this.progressive_map = progressive_map;
      this.ports           = ports;

      // Sequenced rows are those the port checker follows per sub-entry
      for (int unsigned m = 0; m < MaxModules; m++) begin
        row_of[m] = ports.prog_row[m];
        wired[m]  = ports.prog_count[m];
        for (int unsigned d = 0; d < MaxDomains; d++) unit_current[m][d] = 0;
      end

      // Exact currents of the reset set, enabled or not
      for (int unsigned d = 0; d < num_domains; d++) begin
        for (int unsigned e = 0; e < num_entries; e++) begin
          if (!floorplan[d][e].valid) continue;
          module_id = int'(floorplan[d][e].module_id);
          if (module_id >= num_modules) continue;
          unit_current[module_id][d] = int'(reset_cfg.domain[d].entry[e].weight);
        end
      end

      errors        = 0;
      first_error   = "";
      steps_checked = 0;
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        worst_up[d]   = 0;
        worst_down[d] = 0;
      end
      restart();
    endfunction

    // Reset drops every enable outside the budget guarantee
    function void restart();
      for (int unsigned m = 0; m < MaxModules; m++) begin
        clk_last[m] = 1'b0;
        on_last[m]  = 0;
      end
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        for (int unsigned i = 0; i < WindowLength; i++) history[d][i] = 0;
      end
    endfunction

    function void fail(input longint now, input string text);
      if (errors == 0) first_error = $sformatf("cycle %0d: %s", now, text);
      errors++;
    endfunction

    // Real current of the sub-entries, or the whole module, a step switches
    function int unsigned unit_of(input int unsigned m, input int unsigned d);
      return unit_current[m][d];
    endfunction

    // Scales the model for the self-test of the check
    function void scale(input int unsigned factor);
      for (int unsigned m = 0; m < MaxModules; m++) begin
        for (int unsigned d = 0; d < MaxDomains; d++) unit_current[m][d] *= factor;
      end
    endfunction

    // Smallest weight that covers every step of a module at a sub-entry count,
    // in one domain. The last step switches the wired count less the count
    // plus one sub-entries.
    function int unsigned weight_floor(input int unsigned m, input int unsigned d,
                                       input int unsigned count);
      if (row_of[m] < 0) return unit_current[m][d];
      if (count < 1 || count > wired[m]) count = wired[m];
      return unit_current[m][d] * (wired[m] - count + 1);
    endfunction

    // ========================================================================
    // One cycle, after the port checker has observed it
    // ========================================================================

    function void observe(input longint                                       now,
                          input logic [MaxModules-1:0]                        clk_en,
                          input logic [MaxProgressive-1:0][MaxSubEntries-1:0] sub_clk_en);
      int          step    [MaxDomains];
      bit          touched [MaxDomains];
      int          switched;
      int unsigned on_now;
      int unsigned d;
      int          window;
      budget_set_t budget;
      string       set_name;

      for (int unsigned k = 0; k < MaxDomains; k++) begin
        step[k]    = 0;
        touched[k] = 1'b0;
      end

      // Sub-entries or modules switched, times their current
      for (int unsigned m = 0; m < num_modules; m++) begin
        if (row_of[m] >= 0) begin
          on_now = 0;
          for (int unsigned k = 0; k < wired[m]; k++) begin
            if (sub_clk_en[row_of[m]][k]) on_now++;
          end
          switched = int'(on_now) - int'(on_last[m]);
          on_last[m] = on_now;
        end else begin
          switched = int'(clk_en[m]) - int'(clk_last[m]);
        end
        clk_last[m] = clk_en[m];
        if (switched == 0) continue;
        for (int unsigned k = 0; k < ports.member_count[m]; k++) begin
          d = ports.member_domain[m][k];
          step[d]    += switched * unit_current[m][d];
          touched[d] = 1'b1;
        end
      end

      // Every window that ends with a step, 1 to 8 cycles long
      for (int unsigned k = 0; k < num_domains; k++) begin
        for (int i = WindowLength - 1; i > 0; i--) history[k][i] = history[k][i-1];
        history[k][0] = step[k];
        if (step[k] > worst_up[k]) worst_up[k] = step[k];
        if (step[k] < worst_down[k]) worst_down[k] = step[k];
        if (!touched[k]) continue;

        steps_checked++;
        budget   = ports.budget_in_force(k);
        set_name = ports.fallback_in_force(k) ? "fallback" : "normal";
        if (step[k] > int'(budget.up)) begin
          fail(now, $sformatf("domain %0d real step %0d above the %s up budget %0d", k, step[k],
                              set_name, budget.up));
        end
        if (-step[k] > int'(budget.down)) begin
          fail(now, $sformatf("domain %0d real step %0d below the %s down budget -%0d", k, step[k],
                              set_name, budget.down));
        end
        window = 0;
        for (int unsigned i = 0; i < WindowLength; i++) begin
          window += history[k][i];
          if (window > int'(budget.window_up)) begin
            fail(now, $sformatf("domain %0d real current over %0d cycles rose by %0d, above the %s window up budget %0d",
                                k, i + 1, window, set_name, budget.window_up));
          end
          if (-window > int'(budget.window_down)) begin
            fail(now, $sformatf("domain %0d real current over %0d cycles fell by %0d, above the %s window down budget %0d",
                                k, i + 1, -window, set_name, budget.window_down));
          end
        end
      end
    endfunction

    function void report(input string prefix);
      $display("%s real current: %0d domain steps checked", prefix, steps_checked);
      $display("%s domain  real step up  real step down", prefix);
      for (int unsigned k = 0; k < num_domains; k++) begin
        $display("%s %6d  %12d  %14d", prefix, k, worst_up[k], worst_down[k]);
      end
    endfunction

  endclass

endpackage
