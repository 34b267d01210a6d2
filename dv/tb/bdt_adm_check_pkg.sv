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

  typedef enum int {
    ExcuseNone,
    ExcuseCommit,
    ExcuseOwnFreeze,
    ExcuseAheadFreeze
  } latency_excuse_e;

  localparam int unsigned ExcuseCount = 4;
  localparam int unsigned LongestKept = 6;

  // A request lives from the first cycle it is in the request register to its
  // grant. Its bound a + T + 9 + 9 x Q is fixed in cycle a + T, with Q the
  // eligible requests ahead of it in the aging order. The bound is checked
  // unless the interval holds a hold or a swap, a freeze of one of the
  // module's own domains, or a freeze that starts or ends in a domain of a
  // request ahead of it. Fallbacks and the withdrawals of other modules are
  // checked through, and a later request that passes it at the age limit
  // adds a slot.
  class bdt_adm_latency_checker;

    local int unsigned num_modules;
    local int          start       [MaxModules];
    local dir_e        direction   [MaxModules];
    local int          deadline    [MaxModules];
    local int          ahead       [MaxModules];
    local bit          overdue     [MaxModules];
    local bit          touched_last[MaxModules];

    // Disturbances seen by each open request
    local latency_excuse_e excuse        [MaxModules];
    local string           excuse_note   [MaxModules];
    local bit              saw_fallback  [MaxModules];
    local bit              saw_withdrawal[MaxModules];
    local int              hold_start    [MaxModules];
    local int              hold_cycles   [MaxModules];
    local int              own_domain    [MaxModules];
    local int              own_start     [MaxModules];
    local int              own_cycles    [MaxModules];
    local int              run_domain    [MaxModules];
    local int              run_start     [MaxModules];
    local int              run_cycles    [MaxModules];

    // Freeze and hold runs, for the reports
    local int          freeze_from [MaxDomains];
    local int          hold_from;
    local int          ended_domain[$];
    local int          ended_start [$];
    local int          ended_end   [$];

    int unsigned       checked;
    int unsigned       unchecked;
    int unsigned       excused     [ExcuseCount];
    int unsigned       withdrawn;
    int unsigned       checked_with_fallback;
    int unsigned       checked_with_withdrawal;
    int                worst_latency;
    int                worst_checked_latency;
    int                worst_excused_latency[ExcuseCount];
    int                least_slack;
    string             errors[$];
    // grants of the last cycle, for reports
    int                granted_module[$];
    int                granted_latency[$];
    int                granted_deadline[$];
    // longest waits, longest first
    int                longest_latency[$];
    string             longest_text[$];

    function new(int unsigned num_modules);
      this.num_modules      = num_modules;
      checked               = 0;
      unchecked             = 0;
      withdrawn             = 0;
      checked_with_fallback   = 0;
      checked_with_withdrawal = 0;
      worst_latency         = 0;
      worst_checked_latency = 0;
      least_slack           = 1 << 30;
      for (int k = 0; k < ExcuseCount; k++) begin
        excused[k]               = 0;
        worst_excused_latency[k] = 0;
      end
      reset();
    endfunction

    function void reset();
      for (int m = 0; m < MaxModules; m++) begin
        start[m]        = -1;
        deadline[m]     = -1;
        ahead[m]        = 0;
        overdue[m]      = 1'b0;
        touched_last[m] = 1'b0;
      end
      for (int d = 0; d < MaxDomains; d++) begin
        freeze_from[d] = -1;
      end
      hold_from = -1;
      ended_domain.delete();
      ended_start.delete();
      ended_end.delete();
    endfunction

    function bit is_open(int m);
      return start[m] >= 0;
    endfunction

    function int request_start(int m);
      return start[m];
    endfunction

    static function string excuse_name(int kind);
      case (kind)
        ExcuseCommit:      return "commit hold or swap in the interval";
        ExcuseOwnFreeze:   return "freeze of an own domain";
        ExcuseAheadFreeze: return "freeze starting or ending in a domain of a request ahead";
        default:           return "none";
      endcase
    endfunction

    local function int age_at(int m, int cycle);
      int age = cycle - start[m];
      return age > int'(AgeSaturation) ? int'(AgeSaturation) : age;
    endfunction

    // Order of Section 7.9 in cycle t: larger age first, then smaller module
    local function bit is_ahead(int other, int m, int t);
      if (age_at(other, t) != age_at(m, t)) return age_at(other, t) > age_at(m, t);
      return other < m;
    endfunction

    local function void open_request(int m, int t, dir_e dir);
      start[m]          = t;
      direction[m]      = dir;
      deadline[m]       = -1;
      ahead[m]          = 0;
      overdue[m]        = 1'b0;
      excuse[m]         = ExcuseNone;
      excuse_note[m]    = "";
      saw_fallback[m]   = 1'b0;
      saw_withdrawal[m] = 1'b0;
      hold_start[m]     = -1;
      hold_cycles[m]    = 0;
      own_domain[m]     = -1;
      own_start[m]      = -1;
      own_cycles[m]     = 0;
      run_domain[m]     = -1;
      run_start[m]      = -1;
      run_cycles[m]     = 0;
    endfunction

    // The first excuse found is kept; a commit outranks a freeze
    local function void note_excuse(int m, latency_excuse_e kind, string note);
      if (excuse[m] != ExcuseNone && !(kind == ExcuseCommit && excuse[m] != ExcuseCommit)) return;
      excuse[m]      = kind;
      excuse_note[m] = note;
    endfunction

    local function string run_text(int d, int from, int t);
      int last = -1;
      if (from == freeze_from[d]) return $sformatf("domain %0d frozen from cycle %0d, still frozen in cycle %0d",
                                                   d, from, t);
      foreach (ended_start[i]) begin
        if (ended_domain[i] == d && ended_start[i] == from) last = ended_end[i];
      end
      return $sformatf("domain %0d frozen from cycle %0d for %0d cycles", d, from, last - from + 1);
    endfunction

    local function string describe(int m, int t);
      string text = excuse[m] == ExcuseNone ? "checked" : excuse_note[m];
      if (own_domain[m] >= 0) begin
        text = {text, $sformatf("; held %0d cycles by %s", own_cycles[m],
                                run_text(own_domain[m], own_start[m], t))};
      end
      if (hold_start[m] >= 0) begin
        text = {text, $sformatf("; %0d cycles under the commit hold from cycle %0d", hold_cycles[m],
                                hold_start[m])};
      end
      if (saw_fallback[m]) text = {text, "; a fallback in the interval"};
      if (saw_withdrawal[m]) text = {text, "; a withdrawal ahead"};
      return text;
    endfunction

    local function void keep_longest(int latency, string text);
      int position = longest_latency.size();
      for (int i = 0; i < longest_latency.size(); i++) begin
        if (latency > longest_latency[i]) begin
          position = i;
          break;
        end
      end
      if (position >= int'(LongestKept)) return;
      longest_latency.insert(position, latency);
      longest_text.insert(position, text);
      if (longest_latency.size() > LongestKept) begin
        void'(longest_latency.pop_back());
        void'(longest_text.pop_back());
      end
    endfunction

    local function void close_grant(int m, int t, int threshold);
      int latency = t - start[m];
      if (latency > worst_latency) worst_latency = latency;
      granted_module.push_back(m);
      granted_latency.push_back(latency);
      granted_deadline.push_back(excuse[m] == ExcuseNone ? deadline[m] : -1);
      keep_longest(latency, $sformatf("module %0d %s request of cycle %0d granted in cycle %0d after %0d cycles, bound %s: %s",
                                      m, direction[m] == DirOn ? "ON" : "OFF", start[m], t, latency,
                                      deadline[m] >= 0 ? $sformatf("cycle %0d", deadline[m]) : "not fixed",
                                      describe(m, t)));
      if (excuse[m] == ExcuseNone) begin
        checked++;
        if (saw_fallback[m]) checked_with_fallback++;
        if (saw_withdrawal[m]) checked_with_withdrawal++;
        if (latency > worst_checked_latency) worst_checked_latency = latency;
        if (deadline[m] >= 0) begin
          if (deadline[m] - t < least_slack) least_slack = deadline[m] - t;
          if (t > deadline[m]) begin
            errors.push_back($sformatf(
                "cycle %0d: module %0d granted %0d cycles after its request of cycle %0d, bound cycle %0d (T %0d, Q %0d): %s",
                t, m, latency, start[m], deadline[m], threshold, ahead[m], describe(m, t)));
          end
        end
      end else begin
        unchecked++;
        excused[excuse[m]]++;
        if (latency > worst_excused_latency[excuse[m]]) worst_excused_latency[excuse[m]] = latency;
      end
      start[m] = -1;
    endfunction

    // Call once per cycle with req(t), the S2 outputs of t and the state of t:
    // commit is the hold or swap of t, frozen and fallback the registered
    // inputs, and member the enabled domains of each module.
    function void cycle(input int t, input request_t [MaxModules-1:0] req,
                        input logic [MaxModules-1:0] in_flight, input logic [MaxModules-1:0] grant,
                        input logic [MaxModules-1:0] grant_on, input int threshold,
                        input bit commit, input logic [MaxDomains-1:0] frozen,
                        input logic [MaxDomains-1:0] fallback,
                        input bit member[MaxModules][MaxDomains]);
      bit touched[MaxModules];
      int changed[$];
      granted_module.delete();
      granted_latency.delete();
      granted_deadline.delete();

      // freeze and hold runs
      for (int d = 0; d < MaxDomains; d++) begin
        if (frozen[d] && freeze_from[d] < 0) freeze_from[d] = t;
        if (!frozen[d] && freeze_from[d] >= 0) begin
          ended_domain.push_back(d);
          ended_start.push_back(freeze_from[d]);
          ended_end.push_back(t - 1);
          freeze_from[d] = -1;
        end
      end
      if (commit && hold_from < 0) hold_from = t;
      if (!commit) hold_from = -1;
      for (int m = 0; m < int'(num_modules); m++) begin
        touched[m] = 1'b0;
        for (int d = 0; d < MaxDomains; d++) if (member[m][d] && frozen[d]) touched[m] = 1'b1;
      end

      // grants of requests registered before t; a request that disappears
      // after S1 accepted it is still granted (Section 7.7)
      for (int m = 0; m < int'(num_modules); m++) begin
        if (!grant[m] || !is_open(m)) continue;
        if ((grant_on[m] ? DirOn : DirOff) != direction[m]) continue;
        close_grant(m, t, threshold);
      end

      // withdrawn requests
      for (int m = 0; m < int'(num_modules); m++) begin
        if (!is_open(m)) continue;
        if (req[m].valid && req[m].dir == direction[m]) continue;
        withdrawn++;
        for (int other = 0; other < int'(num_modules); other++) begin
          if (other != m && is_open(other) && is_ahead(m, other, t - 1)) saw_withdrawal[other] = 1'b1;
        end
        start[m] = -1;
      end

      // new requests; req(t) of a module granted in t is the granted request,
      // or the wake of a bypass grant
      for (int m = 0; m < int'(num_modules); m++) begin
        if (is_open(m) || !req[m].valid || grant[m]) continue;
        open_request(m, t, req[m].dir);
      end

      // disturbances of each open request
      for (int m = 0; m < int'(num_modules); m++) begin
        if (is_open(m) && start[m] < t && touched[m] != touched_last[m]) changed.push_back(m);
      end
      for (int m = 0; m < int'(num_modules); m++) begin
        if (!is_open(m)) continue;
        if (fallback != '0) saw_fallback[m] = 1'b1;
        if (commit) begin
          if (hold_start[m] < 0) hold_start[m] = hold_from;
          hold_cycles[m]++;
          note_excuse(m, ExcuseCommit, $sformatf("commit hold or swap in cycle %0d", t));
        end
        if (touched[m]) begin
          int d_first = -1;
          for (int d = 0; d < MaxDomains; d++) begin
            if (member[m][d] && frozen[d] && (d_first < 0 || freeze_from[d] < freeze_from[d_first])) d_first = d;
          end
          if (run_domain[m] == d_first && run_start[m] == freeze_from[d_first]) begin
            run_cycles[m]++;
          end else begin
            run_domain[m] = d_first;
            run_start[m]  = freeze_from[d_first];
            run_cycles[m] = 1;
          end
          if (run_cycles[m] > own_cycles[m]) begin
            own_domain[m] = run_domain[m];
            own_start[m]  = run_start[m];
            own_cycles[m] = run_cycles[m];
          end
          note_excuse(m, ExcuseOwnFreeze, $sformatf("freeze of own domain %0d from cycle %0d", d_first,
                                                    freeze_from[d_first]));
        end
        foreach (changed[i]) begin
          int other = changed[i];
          if (other == m || !is_ahead(other, m, t)) continue;
          note_excuse(m, ExcuseAheadFreeze, $sformatf(
              "freeze %s in cycle %0d in a domain of module %0d, ahead in the aging order",
              touched[other] ? "started" : "ended", t, other));
        end
      end

      // bound fixed at a + T, counting the eligible requests ahead
      for (int m = 0; m < int'(num_modules); m++) begin
        if (!is_open(m) || deadline[m] >= 0) continue;
        if (t - start[m] < threshold) continue;
        ahead[m] = 0;
        for (int other = 0; other < int'(num_modules); other++) begin
          if (other == m || !is_open(other) || in_flight[other] || touched[other]) continue;
          if (is_ahead(other, m, t)) ahead[m]++;
        end
        deadline[m] = start[m] + threshold + int'(LatencySlots) + int'(LatencySlots) * ahead[m];
      end

      // Ages saturate, so a later request of a smaller module that reaches
      // the limit comes ahead of every waiting request of its age. It takes
      // its own slot and can cut short the slot of the urgent module.
      for (int other = 0; other < int'(num_modules); other++) begin
        if (!is_open(other) || t - start[other] != int'(AgeSaturation)) continue;
        for (int m = other + 1; m < int'(num_modules); m++) begin
          if (!is_open(m) || deadline[m] < 0 || start[m] >= start[other]) continue;
          ahead[m] += 2;
          deadline[m] += 2 * int'(LatencySlots);
        end
      end

      // still waiting past the bound
      for (int m = 0; m < int'(num_modules); m++) begin
        if (!is_open(m) || excuse[m] != ExcuseNone || deadline[m] < 0 || overdue[m]) continue;
        if (t > deadline[m]) begin
          overdue[m] = 1'b1;
          errors.push_back($sformatf(
              "cycle %0d: module %0d requested in cycle %0d is not granted by bound cycle %0d (Q %0d): %s",
              t, m, start[m], deadline[m], ahead[m], describe(m, t)));
        end
      end

      for (int m = 0; m < MaxModules; m++) touched_last[m] = m < int'(num_modules) && touched[m];
    endfunction

    // One line per outcome, then the longest waits and what held them
    function void report(input string prefix);
      $display("%s checked %0d grants, worst wait %0d cycles, least slack %0d cycles", prefix,
               checked, worst_checked_latency, least_slack);
      $display("%s checked through a fallback %0d, through a withdrawal ahead %0d", prefix,
               checked_with_fallback, checked_with_withdrawal);
      for (int k = 1; k < int'(ExcuseCount); k++) begin
        $display("%s excused %0d grants, worst wait %0d cycles: %s", prefix, excused[k],
                 worst_excused_latency[k], excuse_name(k));
      end
      $display("%s withdrawn by their own module %0d requests", prefix, withdrawn);
      foreach (longest_text[i]) $display("%s longest wait %0d: %s", prefix, i + 1, longest_text[i]);
    endfunction

  endclass

endpackage
