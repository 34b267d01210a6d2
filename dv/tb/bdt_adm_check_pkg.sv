// ============================================================================
// bdt_adm_check_pkg.sv : budget and grant latency checkers
// ============================================================================

package bdt_adm_check_pkg;

  import bdt_pkg::*;

  localparam int unsigned LatencySlots  = 9;
  localparam int unsigned AgeSaturation = 255;

  // ==========================================================================
  // Budget checker
  // ==========================================================================

  // Steps are rebuilt from the grants and the active weights. A cycle with a
  // grant in the domain charges its step, and every window ending there, to
  // the set S1 used one cycle earlier. Windows that end in cycles without a
  // grant equal a shorter window ending at the last charged step, so checking
  // every suffix of up to eight steps at a charged step covers all windows.
  class bdt_adm_budget_checker;

    local int unsigned num_modules;
    local int unsigned num_domains;
    local int unsigned num_entries;
    local floorplan_t  floorplan;
    // steps[d][0] is the newest step
    local int          steps[MaxDomains][WindowLength];

    int                peak_step_up      [MaxDomains];
    int                peak_step_down    [MaxDomains];
    int                peak_window_up    [MaxDomains];
    int                peak_window_down  [MaxDomains];
    int unsigned       charged_steps;
    int unsigned       window_checks;
    string             errors[$];

    function new(int unsigned num_modules, int unsigned num_domains, int unsigned num_entries,
                 floorplan_t floorplan);
      this.num_modules = num_modules;
      this.num_domains = num_domains;
      this.num_entries = num_entries;
      this.floorplan   = floorplan;
      for (int d = 0; d < MaxDomains; d++) begin
        peak_step_up[d]     = 0;
        peak_step_down[d]   = 0;
        peak_window_up[d]   = 0;
        peak_window_down[d] = 0;
      end
      charged_steps = 0;
      window_checks = 0;
      reset();
    endfunction

    // History restarts empty when reset is released
    function void reset();
      for (int d = 0; d < MaxDomains; d++) begin
        for (int i = 0; i < WindowLength; i++) steps[d][i] = 0;
      end
    endfunction

    function void check(input int cycle, input logic [MaxModules-1:0] grant,
                        input logic [MaxModules-1:0] grant_on, input domain_cfg_array_t cfg,
                        input budget_set_t charged[MaxDomains], output int step[MaxDomains]);
      for (int d = 0; d < MaxDomains; d++) step[d] = 0;
      for (int d = 0; d < int'(num_domains); d++) begin
        bit touched = 1'b0;
        int sum;
        for (int e = 0; e < int'(num_entries); e++) begin
          int m = int'(floorplan[d][e].module_id);
          if (!floorplan[d][e].valid || m >= int'(num_modules)) continue;
          if (!cfg[d].entry[e].enable || !grant[m]) continue;
          touched = 1'b1;
          if (grant_on[m]) step[d] += int'(cfg[d].entry[e].weight);
          else step[d] -= int'(cfg[d].entry[e].weight);
        end
        for (int i = WindowLength - 1; i > 0; i--) steps[d][i] = steps[d][i-1];
        steps[d][0] = step[d];
        if (!touched) continue;

        // per-cycle budgets
        charged_steps++;
        if (step[d] > peak_step_up[d]) peak_step_up[d] = step[d];
        if (-step[d] > peak_step_down[d]) peak_step_down[d] = -step[d];
        if (step[d] > int'(charged[d].up)) begin
          errors.push_back($sformatf("cycle %0d: domain %0d step %0d above up budget %0d",
                                     cycle, d, step[d], charged[d].up));
        end
        if (step[d] < -int'(charged[d].down)) begin
          errors.push_back($sformatf("cycle %0d: domain %0d step %0d below down budget -%0d",
                                     cycle, d, step[d], charged[d].down));
        end

        // window budgets
        sum = 0;
        for (int i = 0; i < WindowLength; i++) begin
          sum += steps[d][i];
          window_checks++;
          if (sum > peak_window_up[d]) peak_window_up[d] = sum;
          if (-sum > peak_window_down[d]) peak_window_down[d] = -sum;
          if (sum > int'(charged[d].window_up)) begin
            errors.push_back($sformatf(
                "cycle %0d: domain %0d window of %0d steps sums to %0d, above window budget %0d",
                cycle, d, i + 1, sum, charged[d].window_up));
          end
          if (sum < -int'(charged[d].window_down)) begin
            errors.push_back($sformatf(
                "cycle %0d: domain %0d window of %0d steps sums to %0d, below window budget -%0d",
                cycle, d, i + 1, sum, charged[d].window_down));
          end
        end
      end
    endfunction

  endclass

  // ==========================================================================
  // Grant latency checker
  // ==========================================================================

  // One request lives from the first cycle it is in the request register to
  // its grant. Its bound a + T + 9 + 9 x Q is fixed in cycle a + T, with Q the
  // pending requests ahead of it in the aging order. A request is checked
  // only if its interval has no disturbance: a freeze, a fallback, a hold, a
  // configuration swap or a withdrawn request. With remote freezes allowed, a
  // freeze that stays constant and does not touch the request's own domains
  // is not a disturbance, and requests that touch a frozen domain are left
  // out of Q because they can never be eligible.
  class bdt_adm_latency_checker;

    local int unsigned num_modules;
    local int          start       [MaxModules];
    local dir_e        direction   [MaxModules];
    local bit          clean       [MaxModules];
    local int          deadline    [MaxModules];
    local int          ahead       [MaxModules];
    local bit          overdue     [MaxModules];

    int unsigned       checked;
    int unsigned       unchecked;
    int unsigned       withdrawn;
    int                worst_latency;
    int                worst_checked_latency;
    int                least_slack;
    string             errors[$];
    // grants of the last cycle, for reports
    int                granted_module[$];
    int                granted_latency[$];
    int                granted_deadline[$];

    function new(int unsigned num_modules);
      this.num_modules      = num_modules;
      checked               = 0;
      unchecked             = 0;
      withdrawn             = 0;
      worst_latency         = 0;
      worst_checked_latency = 0;
      least_slack           = 1 << 30;
      reset();
    endfunction

    function void reset();
      for (int m = 0; m < MaxModules; m++) begin
        start[m]    = -1;
        clean[m]    = 1'b0;
        deadline[m] = -1;
        ahead[m]    = 0;
        overdue[m]  = 1'b0;
      end
    endfunction

    function bit is_open(int m);
      return start[m] >= 0;
    endfunction

    function int request_start(int m);
      return start[m];
    endfunction

    local function int age_at(int m, int cycle);
      int age = cycle - start[m];
      return age > int'(AgeSaturation) ? int'(AgeSaturation) : age;
    endfunction

    // Call once per cycle with req(t), the S2 outputs of t and the state of t
    function void cycle(input int t, input request_t [MaxModules-1:0] req,
                        input logic [MaxModules-1:0] in_flight, input logic [MaxModules-1:0] grant,
                        input logic [MaxModules-1:0] grant_on, input int threshold,
                        input bit disturbed, input bit remote_freeze,
                        input bit touches_frozen[MaxModules]);
      granted_module.delete();
      granted_latency.delete();
      granted_deadline.delete();

      // withdrawn requests
      for (int m = 0; m < int'(num_modules); m++) begin
        if (!is_open(m)) continue;
        if (req[m].valid && req[m].dir == direction[m]) continue;
        withdrawn++;
        if (clean[m]) unchecked++;
        start[m] = -1;
        for (int other = 0; other < int'(num_modules); other++) clean[other] = 1'b0;
      end

      // new requests
      for (int m = 0; m < int'(num_modules); m++) begin
        if (is_open(m) || !req[m].valid) continue;
        start[m]     = t;
        direction[m] = req[m].dir;
        clean[m]     = 1'b1;
        deadline[m]  = -1;
        ahead[m]     = 0;
        overdue[m]   = 1'b0;
      end

      // disturbances
      for (int m = 0; m < int'(num_modules); m++) begin
        if (disturbed || (remote_freeze && touches_frozen[m])) clean[m] = 1'b0;
      end

      // bound fixed at a + T
      for (int m = 0; m < int'(num_modules); m++) begin
        if (!is_open(m) || !clean[m] || deadline[m] >= 0) continue;
        if (t - start[m] < threshold) continue;
        ahead[m] = 0;
        for (int other = 0; other < int'(num_modules); other++) begin
          if (other == m || !is_open(other) || in_flight[other]) continue;
          if (remote_freeze && touches_frozen[other]) continue;
          if (age_at(other, t) > age_at(m, t) || (age_at(other, t) == age_at(m, t) && other < m)) begin
            ahead[m]++;
          end
        end
        deadline[m] = start[m] + threshold + int'(LatencySlots) + int'(LatencySlots) * ahead[m];
      end

      // grants
      for (int m = 0; m < int'(num_modules); m++) begin
        int latency;
        if (!grant[m] || !is_open(m)) continue;
        if ((grant_on[m] ? DirOn : DirOff) != direction[m]) continue;
        latency = t - start[m];
        if (latency > worst_latency) worst_latency = latency;
        granted_module.push_back(m);
        granted_latency.push_back(latency);
        granted_deadline.push_back(clean[m] ? deadline[m] : -1);
        if (clean[m]) begin
          checked++;
          if (latency > worst_checked_latency) worst_checked_latency = latency;
          if (deadline[m] >= 0) begin
            if (deadline[m] - t < least_slack) least_slack = deadline[m] - t;
            if (t > deadline[m]) begin
              errors.push_back($sformatf(
                  "cycle %0d: module %0d granted %0d cycles after its request of cycle %0d, bound cycle %0d (T %0d, Q %0d)",
                  t, m, latency, start[m], deadline[m], threshold, ahead[m]));
            end
          end
        end else begin
          unchecked++;
        end
        start[m] = -1;
      end

      // still waiting past the bound
      for (int m = 0; m < int'(num_modules); m++) begin
        if (!is_open(m) || !clean[m] || deadline[m] < 0 || overdue[m]) continue;
        if (t > deadline[m]) begin
          overdue[m] = 1'b1;
          errors.push_back($sformatf(
              "cycle %0d: module %0d requested in cycle %0d is not granted by bound cycle %0d (T %0d, Q %0d)",
              t, m, start[m], deadline[m], threshold, ahead[m]));
        end
      end
    endfunction

  endclass

endpackage
