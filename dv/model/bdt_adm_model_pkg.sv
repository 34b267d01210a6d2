// ============================================================================
// bdt_adm_model_pkg.sv : cycle model of the admission engine
// ============================================================================

package bdt_adm_model_pkg;

  import bdt_pkg::*;

  localparam int unsigned HistoryDepth = 6;
  localparam int unsigned AgeLimit     = 255;

  // One entry visited by an S1 scan
  typedef struct {
    int unsigned position;
    int unsigned entry;
    bit          shared;
  } visit_t;

  class bdt_adm_model;

    // ========================================================================
    // Build-time view and active configuration
    // ========================================================================

    local int unsigned       num_modules;
    local int unsigned       num_domains;
    local int unsigned       num_entries;
    local floorplan_t        floorplan;
    // Entry of module m in domain d, or -1 where the floorplan has none
    local int                entry_of        [MaxModules][MaxDomains];

    local domain_cfg_array_t cfg;
    // Effective enables and weights that replace those of the active set
    local bit                effective_q     [MaxDomains][MaxEntries];
    local bit                effective_enable[MaxDomains][MaxEntries];
    local int                effective_weight[MaxDomains][MaxEntries];
    // Modules whose bypass uses the fit bits taken under the active set
    local bit                fit_select      [MaxModules];
    // Progressive modules whose steps are charged as a range, none unless the
    // bench names them
    local bit                progressive     [MaxModules];
    local age_t              aging_threshold;

    // ========================================================================
    // Registered state
    // ========================================================================

    local bit                accept_q        [MaxDomains][MaxEntries];
    local dir_e              accept_dir_q    [MaxDomains][MaxEntries];
    // Upper and lower steps, [d][0] is hU(t-1) and hL(t-1)
    local int                history_up_q    [MaxDomains][HistoryDepth];
    local int                history_low_q   [MaxDomains][HistoryDepth];
    local int unsigned       certain_head_q  [MaxDomains];
    local int unsigned       shared_head_q   [MaxDomains];
    local bit                freeze_q        [MaxDomains];
    local bit                fallback_q      [MaxDomains];
    local bit                charged_fallback_q[MaxDomains];
    local bit                fit_q           [MaxDomains][MaxEntries];
    local bit                fit_active_q    [MaxDomains][MaxEntries];
    local bit                urgent_q        [MaxModules];
    local request_t          last_req_q      [MaxModules];
    local int unsigned       last_age_q      [MaxModules];

    // Scan order reloaded after a swap, for the next clock() only
    local bit                reload_q        [MaxDomains];

    // Results of the last clock(), kept for checkers
    local int unsigned       denied_q        [MaxDomains];

    // ========================================================================
    // Construction and control
    // ========================================================================

    function new(int unsigned num_modules, int unsigned num_domains, int unsigned num_entries,
                 floorplan_t floorplan);
      this.num_modules = num_modules;
      this.num_domains = num_domains;
      this.num_entries = num_entries;
      this.floorplan   = floorplan;
      for (int m = 0; m < MaxModules; m++) begin
        for (int d = 0; d < MaxDomains; d++) entry_of[m][d] = -1;
      end
      for (int d = 0; d < int'(num_domains); d++) begin
        for (int e = 0; e < int'(num_entries); e++) begin
          if (floorplan[d][e].valid && int'(floorplan[d][e].module_id) < int'(num_modules)) begin
            entry_of[floorplan[d][e].module_id][d] = e;
          end
        end
      end
      cfg             = '0;
      aging_threshold = '0;
      for (int m = 0; m < MaxModules; m++) progressive[m] = 1'b0;
      reset();
    endfunction

    function void reset();
      for (int d = 0; d < MaxDomains; d++) begin
        for (int e = 0; e < MaxEntries; e++) begin
          accept_q[d][e]     = 1'b0;
          accept_dir_q[d][e] = DirOff;
          fit_q[d][e]        = 1'b0;
          fit_active_q[d][e] = 1'b0;
        end
        for (int i = 0; i < HistoryDepth; i++) begin
          history_up_q[d][i]  = 0;
          history_low_q[d][i] = 0;
        end
        certain_head_q[d]     = 0;
        shared_head_q[d]      = 0;
        freeze_q[d]           = 1'b0;
        fallback_q[d]         = 1'b0;
        charged_fallback_q[d] = 1'b0;
        denied_q[d]           = 0;
        reload_q[d]           = 1'b0;
      end
      for (int m = 0; m < MaxModules; m++) begin
        fit_select[m] = 1'b0;
        urgent_q[m]   = 1'b0;
        last_req_q[m] = '0;
        last_age_q[m] = 0;
      end
    endfunction

    // A domain whose order, classes or candidates changed in a swap accepts
    // nothing in the cycle after it.
    function void set_reload(logic [MaxDomains-1:0] mask);
      for (int d = 0; d < MaxDomains; d++) reload_q[d] = mask[d];
    endfunction

    function void set_config(domain_cfg_array_t cfg, age_t aging_threshold);
      this.cfg             = cfg;
      this.aging_threshold = aging_threshold;
    endfunction

    // ========================================================================
    // Floorplan and configuration queries
    // ========================================================================

    local function bit is_candidate(int d, int e);
      if (d >= int'(num_domains) || e < 0 || e >= int'(num_entries)) return 1'b0;
      if (!floorplan[d][e].valid) return 1'b0;
      if (int'(floorplan[d][e].module_id) >= int'(num_modules)) return 1'b0;
      if (effective_q[d][e]) return effective_enable[d][e];
      return cfg[d].entry[e].enable;
    endfunction

    local function bit is_active_candidate(int d, int e);
      if (d >= int'(num_domains) || e < 0 || e >= int'(num_entries)) return 1'b0;
      if (!floorplan[d][e].valid) return 1'b0;
      if (int'(floorplan[d][e].module_id) >= int'(num_modules)) return 1'b0;
      return cfg[d].entry[e].enable;
    endfunction

    local function int module_at(int d, int e);
      return int'(floorplan[d][e].module_id);
    endfunction

    local function int weight_at(int d, int e);
      if (effective_q[d][e]) return effective_weight[d][e];
      return int'(cfg[d].entry[e].weight);
    endfunction

    function void clear_effective();
      for (int d = 0; d < MaxDomains; d++) begin
        for (int e = 0; e < MaxEntries; e++) effective_q[d][e] = 1'b0;
      end
    endfunction

    function void set_effective(int unsigned d, int unsigned e, int unsigned weight,
                                bit enable = 1'b1);
      effective_q[d][e]      = 1'b1;
      effective_enable[d][e] = enable;
      effective_weight[d][e] = int'(weight);
    endfunction

    // Module of a used progressive row with two or more sub-entries in the full
    // build. Its entries are shared whatever their enabled domains, and its
    // steps are charged 0 to +w ON and -w to 0 OFF.
    function void set_progressive(int unsigned m, bit value);
      if (m < MaxModules) progressive[m] = value;
    endfunction

    // Set before clock() for the cycle after a module's pair changed
    function void set_fit_select(int unsigned m, bit select);
      fit_select[m] = select;
    endfunction

    local function bit fit_of(int m, int d);
      int e;
      e = entry_of[m][d];
      return fit_select[m] ? fit_active_q[d][e] : fit_q[d][e];
    endfunction

    local function bit enabled_in(int m, int d);
      if (entry_of[m][d] < 0) return 1'b0;
      return is_candidate(d, entry_of[m][d]);
    endfunction

    local function int enabled_count(int m);
      int count = 0;
      for (int d = 0; d < int'(num_domains); d++) if (enabled_in(m, d)) count++;
      return count;
    endfunction

    local function bit is_shared(int m);
      return progressive[m] || enabled_count(m) > 1;
    endfunction

    // Lower contribution of an ON step of an entry, for the bypass
    local function int on_lower(int d, int e);
      return progressive[module_at(d, e)] ? 0 : weight_at(d, e);
    endfunction

    local function budget_set_t budgets(int d);
      return fallback_q[d] ? cfg[d].fallback : cfg[d].normal;
    endfunction

    local function int urgent_module_in(int d);
      for (int m = 0; m < int'(num_modules); m++) begin
        if (urgent_q[m] && enabled_in(m, d)) return m;
      end
      return -1;
    endfunction

    local function bit accepted_any(int d);
      for (int e = 0; e < int'(num_entries); e++) if (accept_q[d][e]) return 1'b1;
      return 1'b0;
    endfunction

    // ========================================================================
    // Window suffixes
    // ========================================================================

    // SU from the upper steps and SL from the lower steps, the step of the
    // cycle first, over up to WindowLength - 1 steps
    local function int suffix_up(int d, int step_now);
      int sum  = step_now;
      int best = step_now > 0 ? step_now : 0;
      for (int i = 0; i < HistoryDepth; i++) begin
        sum += history_up_q[d][i];
        if (sum > best) best = sum;
      end
      return best;
    endfunction

    local function int suffix_low(int d, int step_now);
      int sum  = step_now;
      int best = step_now < 0 ? step_now : 0;
      for (int i = 0; i < HistoryDepth; i++) begin
        sum += history_low_q[d][i];
        if (sum < best) best = sum;
      end
      return best;
    endfunction

    // ========================================================================
    // S2
    // ========================================================================

    local function bit in_flight(int m);
      int count = 0;
      for (int d = 0; d < int'(num_domains); d++) begin
        if (enabled_in(m, d)) begin
          if (!accept_q[d][entry_of[m][d]]) return 1'b0;
          count++;
        end
      end
      return count > 0;
    endfunction

    local function bit granted(int m);
      if (!in_flight(m)) return 1'b0;
      for (int d = 0; d < int'(num_domains); d++) begin
        if (enabled_in(m, d) && freeze_q[d]) return 1'b0;
      end
      return 1'b1;
    endfunction

    local function dir_e accepted_dir(int m);
      for (int d = 0; d < int'(num_domains); d++) begin
        if (enabled_in(m, d)) return accept_dir_q[d][entry_of[m][d]];
      end
      return DirOff;
    endfunction

    // Upper and lower steps of the grants of this cycle. A progressive step
    // adds its weight to one bound only.
    local function void s2_steps(input int d, output int upper, output int lower);
      int m;
      int w;
      upper = 0;
      lower = 0;
      if (d >= int'(num_domains)) return;
      for (int e = 0; e < int'(num_entries); e++) begin
        if (!is_candidate(d, e)) continue;
        m = module_at(d, e);
        if (!granted(m)) continue;
        w = weight_at(d, e);
        if (accepted_dir(m) == DirOn) begin
          upper += w;
          if (!progressive[m]) lower += w;
        end else begin
          lower -= w;
          if (!progressive[m]) upper -= w;
        end
      end
    endfunction

    // step_up is hU, which equals the exact step where no progressive module
    // is granted; step_low is hL.
    function void get_s2(output logic [MaxModules-1:0] grant, output logic [MaxModules-1:0] grant_on,
                         output logic [MaxModules-1:0] in_flight, output int step_up[MaxDomains],
                         output int step_low[MaxDomains]);
      grant     = '0;
      grant_on  = '0;
      in_flight = '0;
      for (int m = 0; m < int'(num_modules); m++) begin
        in_flight[m] = this.in_flight(m);
        grant[m]     = granted(m);
        grant_on[m]  = grant[m] && accepted_dir(m) == DirOn;
      end
      for (int d = 0; d < MaxDomains; d++) s2_steps(d, step_up[d], step_low[d]);
    endfunction

    // ========================================================================
    // S1 scan of one domain
    // ========================================================================

    local function void scan_domain(input int d, input request_t [MaxModules-1:0] req,
                                    input bit flight[MaxModules], input bit hold,
                                    input int step_up, input int step_low,
                                    ref bit accept[MaxDomains][MaxEntries],
                                    ref dir_e accept_dir[MaxDomains][MaxEntries]);
      visit_t      visits[$];
      int          urgent;
      int          pending_count;
      int          accepted_count;
      int          upper;
      int          lower;
      int          stop;
      int          last_certain;
      int          last_shared;
      budget_set_t limit;
      int          su;
      int          sl;

      // pending entries
      pending_count = 0;
      for (int e = 0; e < int'(num_entries); e++) begin
        if (is_candidate(d, e) && req[module_at(d, e)].valid && !flight[module_at(d, e)]) begin
          pending_count++;
        end
      end

      if (freeze_q[d] || hold || reload_q[d]) begin
        denied_q[d] = pending_count;
        return;
      end

      // scan list
      urgent = urgent_module_in(d);
      if (urgent >= 0) begin
        if (req[urgent].valid && !flight[urgent]) begin
          visits.push_back('{position: 0, entry: entry_of[urgent][d],
                             shared: is_shared(urgent)});
        end
      end else begin
        for (int pass = 0; pass < 2; pass++) begin
          int unsigned head = pass == 0 ? certain_head_q[d] : shared_head_q[d];
          for (int k = 0; k < int'(num_entries); k++) begin
            int unsigned position = (head + k) % num_entries;
            int          e        = int'(cfg[d].order[position]);
            int          m;
            if (!is_candidate(d, e)) continue;
            m = module_at(d, e);
            if (!req[m].valid || flight[m]) continue;
            if (is_shared(m) != (pass == 1)) continue;
            visits.push_back('{position: position, entry: e, shared: pass == 1});
          end
        end
      end

      // checks, stopping at the first failure
      limit          = budgets(d);
      su             = suffix_up(d, step_up);
      sl             = suffix_low(d, step_low);
      upper          = 0;
      lower          = 0;
      stop           = -1;
      accepted_count = 0;
      last_certain   = -1;
      last_shared    = -1;
      foreach (visits[k]) begin
        int   e = int'(visits[k].entry);
        int   w = weight_at(d, e);
        dir_e dir = req[module_at(d, e)].dir;
        int   upper_next;
        int   lower_next;
        if (!visits[k].shared) begin
          upper_next = upper + (dir == DirOn ? w : -w);
          lower_next = lower + (dir == DirOn ? w : -w);
        end else begin
          upper_next = upper + (dir == DirOn ? w : 0);
          lower_next = lower + (dir == DirOn ? 0 : -w);
        end
        if (upper_next > int'(limit.up) || lower_next < -int'(limit.down) ||
            upper_next + su > int'(limit.window_up) ||
            lower_next + sl < -int'(limit.window_down)) begin
          stop = k;
          break;
        end
        upper             = upper_next;
        lower             = lower_next;
        accept[d][e]      = 1'b1;
        accept_dir[d][e]  = dir;
        accepted_count++;
        if (visits[k].shared) last_shared = k;
        else last_certain = k;
      end

      denied_q[d] = pending_count - accepted_count;

      // head pointers
      if (urgent < 0) begin
        if (stop >= 0 && !visits[stop].shared) begin
          certain_head_q[d] = visits[stop].position;
        end else if (last_certain >= 0) begin
          certain_head_q[d] = (visits[last_certain].position + 1) % num_entries;
        end
        if (stop >= 0 && visits[stop].shared) begin
          shared_head_q[d] = visits[stop].position;
        end else if (last_shared >= 0) begin
          shared_head_q[d] = (visits[last_shared].position + 1) % num_entries;
        end
      end
    endfunction

    // ========================================================================
    // Cycle
    // ========================================================================

    function void clock(input request_t [MaxModules-1:0] req, input logic [MaxModules-1:0] module_off,
                        input logic [MaxModules-1:0] bypass_hint, input logic [MaxDomains-1:0] freeze,
                        input logic [MaxDomains-1:0] fallback, input logic hold);
      bit          flight      [MaxModules];
      int          step_up     [MaxDomains];
      int          step_low    [MaxDomains];
      int unsigned age         [MaxModules];
      bit          accept      [MaxDomains][MaxEntries];
      dir_e        accept_dir  [MaxDomains][MaxEntries];
      bit          qualify     [MaxModules];
      int          qualify_count[MaxDomains];
      bit          fit         [MaxDomains][MaxEntries];
      bit          fit_active  [MaxDomains][MaxEntries];
      int          weight;
      bit          eligible    [MaxModules];
      int          candidate   [MaxDomains];
      bit          urgent      [MaxModules];

      // S2 of this cycle
      for (int m = 0; m < MaxModules; m++) flight[m] = m < int'(num_modules) && in_flight(m);
      for (int d = 0; d < MaxDomains; d++) s2_steps(d, step_up[d], step_low[d]);

      // ages of req(t)
      for (int m = 0; m < MaxModules; m++) begin
        age[m] = 0;
        if (m < int'(num_modules) && req[m].valid && last_req_q[m].valid &&
            last_req_q[m].dir == req[m].dir) begin
          age[m] = last_age_q[m] < AgeLimit ? last_age_q[m] + 1 : AgeLimit;
        end
      end

      // S1
      for (int d = 0; d < MaxDomains; d++) begin
        for (int e = 0; e < MaxEntries; e++) begin
          accept[d][e]     = 1'b0;
          accept_dir[d][e] = DirOff;
        end
        denied_q[d] = 0;
      end
      for (int d = 0; d < int'(num_domains); d++) begin
        scan_domain(d, req, flight, hold, step_up[d], step_low[d], accept, accept_dir);
      end

      // idle-domain bypass
      for (int d = 0; d < MaxDomains; d++) qualify_count[d] = 0;
      for (int m = 0; m < int'(num_modules); m++) begin
        qualify[m] = bypass_hint[m] && module_off[m] && !req[m].valid && !flight[m] &&
                     enabled_count(m) > 0;
        for (int d = 0; d < int'(num_domains); d++) begin
          if (!qualify[m] || !enabled_in(m, d)) continue;
          if (!fit_of(m, d) || freeze_q[d] || fallback_q[d] || hold ||
              urgent_module_in(d) >= 0 || accepted_any(d)) begin
            qualify[m] = 1'b0;
          end
          for (int other = 0; other < int'(num_modules); other++) begin
            if (enabled_in(other, d) && req[other].valid) qualify[m] = 1'b0;
          end
        end
        for (int d = 0; d < int'(num_domains); d++) begin
          if (qualify[m] && enabled_in(m, d)) qualify_count[d]++;
        end
      end
      for (int m = 0; m < int'(num_modules); m++) begin
        bit alone = qualify[m];
        for (int d = 0; d < int'(num_domains); d++) begin
          if (enabled_in(m, d) && qualify_count[d] != 1) alone = 1'b0;
        end
        if (!alone) continue;
        for (int d = 0; d < int'(num_domains); d++) begin
          if (!enabled_in(m, d)) continue;
          accept[d][entry_of[m][d]]     = 1'b1;
          accept_dir[d][entry_of[m][d]] = DirOn;
        end
      end

      // fit bits for the next cycle, under the pair in force and under the
      // active set; the lower side takes the lower contribution of an ON step
      for (int d = 0; d < MaxDomains; d++) begin
        int su = d < int'(num_domains) ? suffix_up(d, step_up[d]) : 0;
        int sl = d < int'(num_domains) ? suffix_low(d, step_low[d]) : 0;
        for (int e = 0; e < MaxEntries; e++) begin
          fit[d][e]        = 1'b0;
          fit_active[d][e] = 1'b0;
          if (freeze_q[d] || fallback_q[d] || hold) continue;
          if (is_candidate(d, e)) begin
            weight    = weight_at(d, e);
            fit[d][e] = weight <= int'(cfg[d].normal.up) &&
                        weight + su <= int'(cfg[d].normal.window_up) &&
                        on_lower(d, e) + sl >= -int'(cfg[d].normal.window_down);
          end
          if (is_active_candidate(d, e)) begin
            weight           = int'(cfg[d].entry[e].weight);
            fit_active[d][e] = weight <= int'(cfg[d].normal.up) &&
                               weight + su <= int'(cfg[d].normal.window_up) &&
                               (progressive[module_at(d, e)] ? 0 : weight) + sl >=
                               -int'(cfg[d].normal.window_down);
          end
        end
      end

      // urgency for the next cycle
      for (int m = 0; m < MaxModules; m++) begin
        eligible[m] = m < int'(num_modules) && req[m].valid && age[m] >= int'(aging_threshold) &&
                      !flight[m] && enabled_count(m) > 0;
        for (int d = 0; d < int'(num_domains); d++) begin
          if (eligible[m] && enabled_in(m, d) && freeze_q[d]) eligible[m] = 1'b0;
        end
      end
      for (int d = 0; d < MaxDomains; d++) begin
        candidate[d] = -1;
        for (int m = 0; m < int'(num_modules); m++) begin
          if (!eligible[m] || !enabled_in(m, d)) continue;
          if (candidate[d] < 0 || age[m] > age[candidate[d]]) candidate[d] = m;
        end
      end
      for (int m = 0; m < MaxModules; m++) begin
        urgent[m] = eligible[m];
        for (int d = 0; d < int'(num_domains); d++) begin
          if (enabled_in(m, d) && candidate[d] != m) urgent[m] = 1'b0;
        end
      end

      // rising edge
      for (int d = 0; d < MaxDomains; d++) begin
        for (int e = 0; e < MaxEntries; e++) begin
          accept_q[d][e]     = accept[d][e];
          accept_dir_q[d][e] = accept_dir[d][e];
          fit_q[d][e]        = fit[d][e];
          fit_active_q[d][e] = fit_active[d][e];
        end
        for (int i = HistoryDepth - 1; i > 0; i--) begin
          history_up_q[d][i]  = history_up_q[d][i-1];
          history_low_q[d][i] = history_low_q[d][i-1];
        end
        history_up_q[d][0]    = step_up[d];
        history_low_q[d][0]   = step_low[d];
        charged_fallback_q[d] = fallback_q[d];
        freeze_q[d]           = freeze[d];
        fallback_q[d]         = fallback[d];
        reload_q[d]           = 1'b0;
      end
      for (int m = 0; m < MaxModules; m++) begin
        urgent_q[m]   = urgent[m];
        last_req_q[m] = m < int'(num_modules) ? req[m] : '0;
        last_age_q[m] = age[m];
      end
    endfunction

    function bit charged_fallback(int unsigned d);
      return charged_fallback_q[d];
    endfunction

    // ========================================================================
    // Further views for checkers
    // ========================================================================

    // Some accept bit is set, so S2 is not empty
    function bit s2_busy();
      for (int d = 0; d < int'(num_domains); d++) if (accepted_any(d)) return 1'b1;
      return 1'b0;
    endfunction

    // Pending entries of domain d that S1 did not accept in the last clock()
    function int unsigned denied(int unsigned d);
      return denied_q[d];
    endfunction

    // Module m is urgent in the current cycle
    function bit urgent(int unsigned m);
      return urgent_q[m];
    endfunction

    // Accept bit of module m's entry in domain d, registered by the last clock()
    function bit accepted(int unsigned m, int unsigned d);
      if (m >= num_modules || d >= num_domains || entry_of[m][d] < 0) return 1'b0;
      return accept_q[d][entry_of[m][d]];
    endfunction

    // Fit bit of module m's entry in domain d, registered by the last clock()
    function bit fit(int unsigned m, int unsigned d);
      if (m >= num_modules || d >= num_domains || entry_of[m][d] < 0) return 1'b0;
      return fit_q[d][entry_of[m][d]];
    endfunction

    // Domain d passes every domain condition of the bypass in the current cycle
    // except the one on the request register.
    function bit bypass_open(int unsigned d);
      if (d >= num_domains) return 1'b0;
      return !freeze_q[d] && !fallback_q[d] && urgent_module_in(d) < 0 && !accepted_any(d);
    endfunction

    function bit enabled(int unsigned m, int unsigned d);
      if (m >= num_modules) return 1'b0;
      return enabled_in(m, d);
    endfunction

    // Registered state of every domain, for failure reports
    function string describe();
      string text = "";
      for (int d = 0; d < int'(num_domains); d++) begin
        string accepted = "";
        string history  = "";
        for (int e = 0; e < int'(num_entries); e++) begin
          if (accept_q[d][e]) accepted = {accepted, $sformatf(" %0d", module_at(d, e))};
        end
        for (int i = 0; i < int'(HistoryDepth); i++) begin
          history = {history, $sformatf(" %0d/%0d", history_up_q[d][i], history_low_q[d][i])};
        end
        text = {text, $sformatf("domain %0d: accepted [%s ] history up/low [%s ] heads %0d/%0d%s%s\n",
                                d, accepted, history,
                                certain_head_q[d], shared_head_q[d], freeze_q[d] ? " frozen" : "",
                                fallback_q[d] ? " fallback" : "")};
      end
      for (int m = 0; m < int'(num_modules); m++) begin
        if (urgent_q[m]) text = {text, $sformatf("module %0d urgent\n", m)};
      end
      return text;
    endfunction

  endclass

endpackage
