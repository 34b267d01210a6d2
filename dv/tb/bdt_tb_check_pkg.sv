// ============================================================================
// bdt_tb_check_pkg.sv : port checkers of the governor block
// ============================================================================

package bdt_tb_check_pkg;

  import bdt_pkg::*;

  // ==========================================================================
  // Records
  // ==========================================================================

  // One registered request as seen from the ports
  typedef struct {
    int unsigned     module_id;
    bit              on;
    longint          registered;   // first cycle in the request register
    longint          demand;       // cycle of the demand that set the wake (ON only)
    longint          finished;     // grant cycle, or the cycle the request was dropped
    bit              done;
    bit              granted;
  } request_record_t;

  // ==========================================================================
  // Checker
  // ==========================================================================

  // Works from the ports and the reset configuration only. The gating state is
  // decoded from clk_en_o and available_o, and the request register is rebuilt
  // from the rules of request formation.
  class bdt_tb_checker;

    localparam int unsigned DroopHistory = 4;

    int unsigned      num_modules;
    int unsigned      num_domains;
    int unsigned      num_progressive;
    bit               preempt_en;
    bit               progressive_en;
    progressive_map_t progressive_map;
    config_t          cfg;
    config_t          reset_cfg;
    floorplan_t       floorplan;
    int unsigned      num_entries;

    // Active set after a commit, charged from the first step it accepts
    bit                pending_valid;
    longint            pending_from;
    domain_cfg_array_t pending_domains;

    // Flag clears of the cycle from the configuration unit
    logic [MaxModules-1:0] access_clear;
    logic [MaxModules-1:0] hint_clear;
    logic [MaxDomains-1:0] fault_clear;

    // Weight of each module in each of its enabled domains
    int unsigned member_count  [MaxModules];
    int unsigned member_domain [MaxModules][MaxModuleDomains];
    int          member_weight [MaxModules][MaxModuleDomains];

    // Row and wired sub-entry count of each module that steps per sub-entry, or
    // -1; its effective count, and the count input of each row
    int          prog_row      [MaxModules];
    int unsigned prog_count    [MaxModules];
    int unsigned prog_effective[MaxModules];
    int unsigned prog_input    [MaxProgressive];
    // Effective enable and weight of each sequenced module by domain, loaded
    // with its count from the active set, which changes at the swap
    int          prog_weight   [MaxModules][MaxDomains];
    bit          prog_enable   [MaxModules][MaxDomains];
    // A pair load changed enables at the end of the last cycle, so the member
    // lists are rebuilt at the start of the next
    bit          members_stale;
    domain_cfg_array_t active_domains;

    // Port history since the last reset release
    longint      cycle;
    longint      restart_cycle;
    longint      since_restart;
    bit          stuck_tick;
    bit          clk_last      [MaxModules];
    bit          avail_last    [MaxModules];
    bit          avail_last2   [MaxModules];
    bit          avail_last3   [MaxModules];
    gate_state_e state_last    [MaxModules];
    bit          latch         [MaxModules];
    bit          demand_last   [MaxModules];
    bit          bypass_last   [MaxModules];
    bit          bypass_last2  [MaxModules];
    int unsigned hint_run      [MaxModules];
    bit          hint_masked   [MaxModules];
    longint      demand_cycle  [MaxModules];
    bit          on_req_last   [MaxModules];
    bit          on_req_last2  [MaxModules];
    bit          off_req_last  [MaxModules];
    bit          off_req_last2 [MaxModules];
    int unsigned run_length    [MaxModules];
    int unsigned clk_run       [MaxModules];

    // Settle field of the cycle before, and the count loaded at the last ON
    // grant that completed a wake
    int unsigned settle_before [MaxModules];
    int unsigned settle_loaded [MaxModules];
    int          open_record   [MaxModules];

    // Progressive modules: position, settle run of the last sub-entry, last step,
    // and the activity monitor terms that decide a reversal of a walk up
    int unsigned pos_last      [MaxModules];
    int unsigned top_run       [MaxModules];
    longint      last_step     [MaxModules];
    bit          last_step_up  [MaxModules];
    int unsigned decay         [MaxModules];
    int unsigned residency     [MaxModules];
    int unsigned chatter_count [MaxModules];
    int unsigned stuck_count   [MaxModules];
    bit          flagged       [MaxModules];
    bit          access_last   [MaxModules];
    bit          park_last     [MaxModules];

    request_record_t records[$];

    // Requests withdrawn without a grant: cycle, module and registration
    longint          withdrawals[$];
    int unsigned     withdrawn_module[$];
    longint          withdrawn_registered[$];

    // Charged upper and lower steps, newest first
    int          up_history   [MaxDomains][WindowLength];
    int          low_history  [MaxDomains][WindowLength];

    // Droop loop from the sensor ports and throttle_o: fault flags, and the faulty,
    // frozen and throttle values of the last cycles, newest first
    bit            droop_en;
    sensor_fault_t fault           [MaxDomains];
    int unsigned   sensor_run      [MaxDomains];
    sensor_code_t  sensor_last     [MaxDomains];
    int unsigned   sensor_gap      [MaxDomains];
    bit            faulty_history  [MaxDomains][DroopHistory];
    bit            frozen_history  [MaxDomains][DroopHistory];
    int            throttle_history[MaxDomains][DroopHistory];
    longint        commit_start    [$];
    longint        commit_end      [$];
    longint        freeze_start    [MaxDomains][$];
    longint        freeze_end      [MaxDomains][$];
    longint        fault_start     [$];
    longint        fault_end       [$];
    int unsigned   fallback_steps  [MaxDomains];
    int unsigned   frozen_cycles   [MaxDomains];

    // Figures
    int          worst_step_up     [MaxDomains];
    int          worst_step_down   [MaxDomains];
    int          worst_window_up   [MaxDomains];
    int          worst_window_down [MaxDomains];
    longint      worst_grant_latency;
    int          worst_grant_module;
    longint      worst_wake_latency;
    int          worst_wake_module;
    int unsigned rises;
    int unsigned falls;
    int unsigned bound_checked;
    int unsigned bound_not_applicable;
    int unsigned excused_commit;
    int unsigned excused_own_freeze;
    int unsigned excused_ahead_freeze;
    int unsigned withdrawn_requests;
    int unsigned checked_with_fault;
    int unsigned checked_with_withdrawal;
    longint      worst_checked_latency;
    longint      worst_excused_latency;
    longint      worst_bound_margin;
    longint      longest_latency[$];
    string       longest_text[$];

    // Failures
    int unsigned errors;
    string       first_error;

    function new(input int unsigned      num_modules,
                 input int unsigned      num_domains,
                 input int unsigned      num_entries,
                 input int unsigned      num_progressive,
                 input floorplan_t       floorplan,
                 input progressive_map_t progressive_map,
                 input config_t          cfg,
                 input bit               preempt_en,
                 input bit               progressive_en);
      int unsigned module_id;
      this.num_modules     = num_modules;
      this.num_domains     = num_domains;
      this.num_progressive = num_progressive;
      this.preempt_en      = preempt_en;
      this.progressive_en  = progressive_en;
      this.progressive_map = progressive_map;
      this.cfg             = cfg;
      this.reset_cfg       = cfg;
      this.floorplan       = floorplan;
      this.num_entries     = num_entries;
      access_clear         = '0;
      hint_clear           = '0;
      fault_clear          = '0;

      for (int unsigned m = 0; m < MaxModules; m++) begin
        prog_row[m]   = -1;
        prog_count[m] = 1;
      end
      for (int unsigned p = 0; p < num_progressive; p++) begin
        module_id = int'(progressive_map[p].module_id);
        if (progressive_en && progressive_map[p].sub_count >= 2 && module_id < num_modules) begin
          prog_row[module_id]   = p;
          prog_count[module_id] = int'(progressive_map[p].sub_count);
        end
      end

      errors              = 0;
      first_error         = "";
      cycle               = 0;
      worst_grant_latency = -1;
      worst_grant_module  = -1;
      worst_wake_latency  = -1;
      worst_wake_module   = -1;
      rises               = 0;
      falls               = 0;
      bound_checked       = 0;
      bound_not_applicable = 0;
      excused_commit      = 0;
      excused_own_freeze  = 0;
      excused_ahead_freeze = 0;
      withdrawn_requests  = 0;
      checked_with_fault  = 0;
      checked_with_withdrawal = 0;
      worst_checked_latency = -1;
      worst_excused_latency = -1;
      worst_bound_margin  = -1000000;
      droop_en            = 1'b1;
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        fallback_steps[d]    = 0;
        frozen_cycles[d]     = 0;
        worst_step_up[d]     = 0;
        worst_step_down[d]   = 0;
        worst_window_up[d]   = 0;
        worst_window_down[d] = 0;
      end
      restart();
    endfunction

    // Enabled domains and weights of each module under the active set; a
    // sequenced module's enables are those of its effective pair
    function void set_members();
      int unsigned module_id;
      int unsigned k;
      bit          enabled;
      for (int unsigned m = 0; m < MaxModules; m++) member_count[m] = 0;
      for (int unsigned d = 0; d < num_domains; d++) begin
        for (int unsigned e = 0; e < num_entries; e++) begin
          if (!floorplan[d][e].valid) continue;
          module_id = int'(floorplan[d][e].module_id);
          enabled   = cfg.domain[d].entry[e].enable;
          if (module_id < MaxModules && prog_row[module_id] >= 0) enabled = prog_enable[module_id][d];
          if (enabled) begin
            k = member_count[module_id];
            member_domain[module_id][k] = d;
            member_weight[module_id][k] = int'(cfg.domain[d].entry[e].weight);
            member_count[module_id]++;
          end
        end
      end
    endfunction

    // A set swapped in at the end of cycle swap is used by S1 from swap + 1, so
    // its first steps reach clk_en_o in swap + 3. Commits break the latency
    // bound, so the cycles from the request to the swap count as disturbed.
    function void commit_domains(input domain_cfg_array_t domains, input longint request,
                                 input longint swap);
      active_domains  = domains;
      pending_valid   = 1'b1;
      pending_from    = swap + 3;
      pending_domains = domains;
      note_disturbed(request, swap + 1);
    endfunction

    // Committed sub-entry counts, the count input of each sequenced row from
    // the swap on; each module takes it once it is fully off
    function void commit_counts(input sub_count_array_t counts);
      int unsigned module_id;
      for (int unsigned p = 0; p < num_progressive; p++) begin
        module_id = int'(progressive_map[p].module_id);
        if (module_id >= num_modules || prog_row[module_id] != int'(p)) continue;
        prog_input[p] = int'(counts[p]);
      end
    endfunction

    // Effective enables and weights of a module from the active set; returns
    // whether an enable changed
    function bit load_weights(input int unsigned m);
      bit changed;
      bit enable;
      changed = 1'b0;
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        prog_weight[m][d] = 0;
        enable            = 1'b0;
        if (d < num_domains) begin
          for (int unsigned e = 0; e < num_entries; e++) begin
            if (floorplan[d][e].valid && int'(floorplan[d][e].module_id) == int'(m)) begin
              prog_weight[m][d] = int'(active_domains[d].entry[e].weight);
              enable            = active_domains[d].entry[e].enable;
            end
          end
        end
        if (enable != prog_enable[m][d]) changed = 1'b1;
        prog_enable[m][d] = enable;
      end
      return changed;
    endfunction

    function void note_disturbed(input longint first, input longint last);
      commit_start.push_back(first);
      commit_end.push_back(last);
    endfunction

    function void fail(input string text);
      if (errors == 0) first_error = $sformatf("cycle %0d: %s", cycle, text);
      errors++;
    endfunction

    // Active sub-entry count of a row from the swap of a commit on. A module
    // takes it at the end of a cycle in which it is fully off.
    function void set_sub_count(input int unsigned row, input int unsigned count);
      if (row < MaxProgressive) prog_input[row] = count;
    endfunction

    // Budgets of a step that reaches clk_en_o in the cycle last observed: S1
    // accepted it two cycles before under the set in force then, and used the
    // fallback set when the domain was faulty in the cycle before that.
    function budget_set_t budget_in_force(input int unsigned d);
      return faulty_history[d][3] ? cfg.domain[d].fallback : cfg.domain[d].normal;
    endfunction

    function bit fallback_in_force(input int unsigned d);
      return faulty_history[d][3];
    endfunction

    function int unsigned settle_of(input int unsigned m);
      int unsigned settle;
      settle = int'(cfg.module_cfg[m].settle);
      return (settle == 0) ? 1 : settle;
    endfunction

    // The grant of cycle g shows at the ports in g + 1 and loads the field in
    // force in g. A later write does not change the settle under way.
    function void load_settle(input int unsigned m);
      settle_loaded[m] = settle_before[m];
    endfunction

    // ========================================================================
    // Restart at reset: empty history, every module OFF
    // ========================================================================

    function void restart();
      cfg            = reset_cfg;
      active_domains = reset_cfg.domain;
      pending_valid  = 1'b0;
      members_stale  = 1'b0;
      for (int unsigned m = 0; m < MaxModules; m++) void'(load_weights(m));
      set_members();
      for (int unsigned m = 0; m < MaxModules; m++) begin
        clk_last[m]      = 1'b0;
        avail_last[m]    = 1'b0;
        avail_last2[m]   = 1'b0;
        avail_last3[m]   = 1'b0;
        state_last[m]    = GateOff;
        latch[m]         = 1'b0;
        demand_last[m]   = 1'b0;
        bypass_last[m]   = 1'b0;
        bypass_last2[m]  = 1'b0;
        hint_run[m]      = 0;
        hint_masked[m]   = 1'b0;
        demand_cycle[m]  = -1;
        on_req_last[m]   = 1'b0;
        on_req_last2[m]  = 1'b0;
        off_req_last[m]  = 1'b0;
        off_req_last2[m] = 1'b0;
        run_length[m]    = 0;
        clk_run[m]       = 0;
        settle_before[m] = settle_of(m);
        settle_loaded[m] = settle_of(m);
        open_record[m]   = -1;
        pos_last[m]      = 0;
        top_run[m]       = 0;
        last_step[m]     = -1;
        last_step_up[m]  = 1'b0;
        decay[m]         = 0;
        residency[m]     = 0;
        chatter_count[m] = 0;
        stuck_count[m]   = 0;
        flagged[m]       = 1'b0;
        access_last[m]   = 1'b0;
        park_last[m]     = 1'b0;
      end
      for (int unsigned p = 0; p < MaxProgressive; p++) begin
        prog_input[p] = (p < num_progressive) ? int'(progressive_map[p].sub_count) : 0;
        if (p < num_progressive && reset_cfg.sub_count[p] != '0) begin
          prog_input[p] = int'(reset_cfg.sub_count[p]);
        end
      end
      for (int unsigned m = 0; m < MaxModules; m++) begin
        prog_effective[m] = (prog_row[m] >= 0) ? prog_input[prog_row[m]] : prog_count[m];
        void'(load_weights(m));
      end
      records.delete();
      withdrawals.delete();
      withdrawn_module.delete();
      withdrawn_registered.delete();
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        freeze_start[d].delete();
        freeze_end[d].delete();
      end
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        for (int unsigned i = 0; i < WindowLength; i++) begin
          up_history[d][i]  = 0;
          low_history[d][i] = 0;
        end
        fault[d]       = '0;
        sensor_run[d]  = 0;
        sensor_last[d] = '0;
        sensor_gap[d]  = 0;
        for (int unsigned i = 0; i < DroopHistory; i++) begin
          faulty_history[d][i]   = 1'b0;
          frozen_history[d][i]   = 1'b0;
          throttle_history[d][i] = 0;
        end
      end
      restart_cycle = cycle;
      since_restart = 0;
    endfunction

    // ========================================================================
    // One cycle out of reset: outputs of the cycle and access_i of the cycle
    // ========================================================================

    function void observe(input longint                                       now,
                          input logic [MaxModules-1:0]                        access,
                          input logic [MaxModules-1:0]                        hint,
                          input logic [MaxModules-1:0]                        clk_en,
                          input logic [MaxModules-1:0]                        available,
                          input logic [MaxProgressive-1:0][MaxSubEntries-1:0] sub_clk_en,
                          input logic [MaxDomains-1:0][1:0]                   throttle);
      gate_state_e state;
      bit          rise;
      bit          fall;
      bit          on_req;
      bit          off_req;
      bit          demand;
      bit          hinted;
      int          step_up  [MaxDomains];
      int          step_low [MaxDomains];
      bit          touched  [MaxDomains];
      int          window;
      budget_set_t budget;
      string       set_name;
      int unsigned module_id;
      bit          expected;

      cycle = now;
      // Shared stuck tick, in every cycle 4096 x k after the reset release
      stuck_tick = (since_restart != 0) && (since_restart % (longint'(1) << StuckTickWidth) == 0);
      since_restart++;
      if (pending_valid && now >= pending_from) begin
        pending_valid = 1'b0;
        cfg.domain    = pending_domains;
        members_stale = 1'b1;
      end
      if (members_stale) begin
        members_stale = 1'b0;
        set_members();
      end
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        step_up[d]  = 0;
        step_low[d] = 0;
        touched[d]  = 1'b0;
      end
      observe_droop(throttle);

      for (int unsigned m = 0; m < num_modules; m++) begin
        if (prog_row[m] >= 0) begin
          observe_progressive(m, now, access[m], hint[m], clk_en[m], available[m],
                              sub_clk_en[prog_row[m]], step_up, step_low, touched);
          continue;
        end
        rise = clk_en[m] && !clk_last[m];
        fall = !clk_en[m] && clk_last[m];
        if (rise) load_settle(m);

        // Gating state from the ports
        if (!clk_en[m]) begin
          state = GateOff;
          if (available[m]) fail($sformatf("available_o[%0d] high while clk_en_o is low", m));
        end else if (available[m]) begin
          state = GateOn;
          if (state_last[m] == GateOff) begin
            fail($sformatf("available_o[%0d] rose with clk_en_o", m));
          end else if (state_last[m] == GateWaking && clk_run[m] + 1 != settle_loaded[m] + 1) begin
            fail($sformatf("available_o[%0d] rose after %0d cycles of clk_en_o, settle is %0d",
                           m, clk_run[m], settle_loaded[m]));
          end
        end else if (state_last[m] == GateOff || state_last[m] == GateWaking) begin
          state = GateWaking;
          if (clk_run[m] + 1 > settle_loaded[m]) begin
            fail($sformatf("available_o[%0d] still low %0d cycles after clk_en_o rose, settle %0d",
                           m, clk_run[m] + 1, settle_loaded[m]));
          end
        end else begin
          state = GateParking;
        end
        clk_run[m] = clk_en[m] ? clk_run[m] + 1 : 0;

        // Wake latch and request register (request formation from the next state)
        if (state == GateWaking || state == GateOn) begin
          latch[m] = 1'b0;
        end else if (demand_last[m] && !latch[m]) begin
          latch[m]        = 1'b1;
          demand_cycle[m] = now - 1;
        end
        on_req  = (state == GateOff) && latch[m];
        off_req = (state == GateParking) && (state_last[m] == GateParking) && !latch[m];

        // Every edge of clk_en_o answers one request. A hint on an OFF module can
        // skip the request register through the idle-domain bypass.
        if (rise) begin
          rises++;
          if (!(on_req_last[m] && (on_req_last2[m] || bypass_last2[m]))) begin
            fail($sformatf("clk_en_o[%0d] rose without an ON request or a hint two cycles before",
                           m));
          end
          close_record(m, 1'b1, now - 1, 1'b1);
        end
        if (fall) begin
          falls++;
          if (avail_last[m] || avail_last2[m] || avail_last3[m]) begin
            fail($sformatf("clk_en_o[%0d] fell less than three cycles after available_o", m));
          end
          if (!off_req_last2[m]) begin
            fail($sformatf("clk_en_o[%0d] fell without an OFF request registered two cycles before",
                           m));
          end
          close_record(m, 1'b0, now - 1, 1'b1);
        end

        // A wake in PARKING that returns the module to ON drops its OFF request.
        if (state_last[m] == GateParking && state == GateOn && open_record[m] >= 0) begin
          close_record(m, 1'b0, now, 1'b0);
        end

        if (on_req && !on_req_last[m]) open(m, 1'b1, now);
        if (off_req && !off_req_last[m]) open(m, 1'b0, now);

        // Wake of this cycle: demand after deglitch, or a hint that is not masked
        demand = access[m] && (run_length[m] >= int'(cfg.module_cfg[m].deglitch));
        run_length[m] = access[m] ? ((run_length[m] < 3) ? run_length[m] + 1 : 3) : 0;
        hinted = preempt_en && hint[m] && !hint_masked[m];
        hint_run[m] = hint[m] ? ((hint_run[m] < 257) ? hint_run[m] + 1 : 257) : 0;
        if (hint_clear[m]) hint_masked[m] = 1'b0;
        if (preempt_en && hint_run[m] >= 257) hint_masked[m] = 1'b1;

        // Exact step of each enabled domain, in both bounds
        if (rise || fall) begin
          for (int unsigned k = 0; k < member_count[m]; k++) begin
            step_up[member_domain[m][k]]  += rise ? member_weight[m][k] : -member_weight[m][k];
            step_low[member_domain[m][k]] += rise ? member_weight[m][k] : -member_weight[m][k];
            touched[member_domain[m][k]] = 1'b1;
          end
        end

        state_last[m]    = state;
        demand_last[m]   = demand || hinted;
        bypass_last2[m]  = bypass_last[m];
        bypass_last[m]   = hinted && (state == GateOff) && !on_req && !off_req;
        on_req_last2[m]  = on_req_last[m];
        on_req_last[m]   = on_req;
        off_req_last2[m] = off_req_last[m];
        off_req_last[m]  = off_req;
        avail_last3[m]   = avail_last2[m];
        avail_last2[m]   = avail_last[m];
        avail_last[m]    = available[m];
        clk_last[m]      = clk_en[m];
        settle_before[m] = settle_of(m);
      end

      // Budgets. A step changes clk_en_o two cycles after S1 accepted it, and S1
      // used the fallback set when the domain was faulty in the cycle before. Every
      // window that ends with a step, 1 to 8 cycles long, must fit that set, the
      // upper steps on the upper side and the lower steps on the lower side.
      for (int unsigned d = 0; d < num_domains; d++) begin
        for (int i = WindowLength - 1; i > 0; i--) begin
          up_history[d][i]  = up_history[d][i-1];
          low_history[d][i] = low_history[d][i-1];
        end
        up_history[d][0]  = step_up[d];
        low_history[d][0] = step_low[d];
        window = 0;
        for (int unsigned i = 0; i < WindowLength; i++) window += up_history[d][i];
        if (window > worst_window_up[d]) worst_window_up[d] = window;
        window = 0;
        for (int unsigned i = 0; i < WindowLength; i++) window += low_history[d][i];
        if (window < worst_window_down[d]) worst_window_down[d] = window;
        if (step_up[d] > worst_step_up[d]) worst_step_up[d] = step_up[d];
        if (step_low[d] < worst_step_down[d]) worst_step_down[d] = step_low[d];
        if (!touched[d]) continue;

        budget   = budget_in_force(d);
        set_name = fallback_in_force(d) ? "fallback" : "normal";
        if (faulty_history[d][3]) fallback_steps[d]++;
        if (frozen_history[d][2] || frozen_history[d][3]) begin
          fail($sformatf("domain %0d changed a clock while frozen (throttle_o two and three cycles before: %0d and %0d)",
                         d, throttle_history[d][2], throttle_history[d][3]));
        end
        if (step_up[d] > int'(budget.up)) begin
          fail($sformatf("domain %0d upper step %0d above the %s up budget %0d", d, step_up[d],
                         set_name, budget.up));
        end
        if (-step_low[d] > int'(budget.down)) begin
          fail($sformatf("domain %0d lower step %0d below the %s down budget -%0d", d, step_low[d],
                         set_name, budget.down));
        end
        window = 0;
        for (int unsigned i = 0; i < WindowLength; i++) begin
          window += up_history[d][i];
          if (window > int'(budget.window_up)) begin
            fail($sformatf("domain %0d upper steps of %0d cycles sum to %0d, above the %s window up budget %0d",
                           d, i + 1, window, set_name,
                           budget.window_up));
          end
        end
        window = 0;
        for (int unsigned i = 0; i < WindowLength; i++) begin
          window += low_history[d][i];
          if (-window > int'(budget.window_down)) begin
            fail($sformatf("domain %0d lower steps of %0d cycles sum to %0d, below the %s window down budget -%0d",
                           d, i + 1, window, set_name,
                           budget.window_down));
          end
        end
      end

      // Sub-clock enables follow their module below the sub-entry count
      for (int unsigned p = 0; p < num_progressive; p++) begin
        module_id = int'(progressive_map[p].module_id);
        if (module_id < num_modules && prog_row[module_id] == int'(p)) continue;
        for (int unsigned s = 0; s < MaxSubEntries; s++) begin
          expected = (s < int'(progressive_map[p].sub_count)) && (module_id < num_modules) &&
                     clk_en[module_id];
          if (sub_clk_en[p][s] !== expected) begin
            fail($sformatf("sub_clk_en_o[%0d][%0d] is %b, module %0d clk_en_o is %b", p, s,
                           sub_clk_en[p][s], module_id, clk_en[module_id]));
          end
        end
      end

      prune();
    endfunction

    // ========================================================================
    // Droop loop at the ports
    // ========================================================================

    // Outputs of the cycle, before its sample: the flags are those set by the
    // samples of earlier cycles.
    function void observe_droop(input logic [MaxDomains-1:0][1:0] throttle);
      bit faulty;
      bit frozen;
      bit any_fault;
      any_fault = 1'b0;
      for (int unsigned d = 0; d < num_domains; d++) begin
        faulty = (fault[d] != '0);
        frozen = (throttle[d] != 2'(ThrottleNone)) && !faulty;
        if (!droop_en && throttle[d] !== 2'(ThrottleNone)) begin
          fail($sformatf("throttle_o[%0d] is %0d without a droop loop", d, throttle[d]));
        end
        if (throttle[d] === 2'd3 || $isunknown(throttle[d])) begin
          fail($sformatf("throttle_o[%0d] is %b, not a throttle level", d, throttle[d]));
        end
        // The level falls one step at a time, and never with a flag set in the
        // cycle of the update.
        if (int'(throttle[d]) < throttle_history[d][0]) begin
          if (throttle_history[d][0] - int'(throttle[d]) > 1) begin
            fail($sformatf("throttle_o[%0d] fell from %0d to %0d in one cycle", d,
                           throttle_history[d][0], throttle[d]));
          end
          if (faulty_history[d][0]) begin
            fail($sformatf("throttle_o[%0d] fell from %0d to %0d with a fault flag set", d,
                           throttle_history[d][0], throttle[d]));
          end
        end
        for (int i = DroopHistory - 1; i > 0; i--) begin
          faulty_history[d][i]   = faulty_history[d][i-1];
          frozen_history[d][i]   = frozen_history[d][i-1];
          throttle_history[d][i] = throttle_history[d][i-1];
        end
        faulty_history[d][0]   = faulty;
        frozen_history[d][0]   = frozen;
        throttle_history[d][0] = int'(throttle[d]);
        if (frozen) frozen_cycles[d]++;
        if (faulty) any_fault = 1'b1;

        // Freeze runs of each domain, for the latency bound
        if (frozen) begin
          if (freeze_end[d].size() > 0 && freeze_end[d][$] == cycle - 1) begin
            freeze_end[d][$] = cycle;
          end else begin
            freeze_start[d].push_back(cycle);
            freeze_end[d].push_back(cycle);
          end
        end
      end

      // Runs with a fault in any domain, reported with the checked requests
      if (any_fault) begin
        if (fault_end.size() > 0 && fault_end[$] == cycle - 1) begin
          fault_end[$] = cycle;
        end else begin
          fault_start.push_back(cycle);
          fault_end.push_back(cycle);
        end
      end
    endfunction

    // Sample of the cycle: fault flags at the end of the cycle (Section 9.3).
    function void observe_sensors(input logic [MaxDomains-1:0][SensorWidth-1:0] code,
                                  input logic [MaxDomains-1:0]                  valid,
                                  input logic [MaxDomains-1:0]                  parity);
      droop_cfg_t droop;
      droop = cfg.droop_cfg;
      if (!droop_en) return;
      for (int unsigned d = 0; d < num_domains; d++) begin
        if (fault_clear[d]) fault[d] = '0;
        if (valid[d]) begin
          if (^{code[d], parity[d]}) begin
            fault[d].parity = 1'b1;
          end else if (code[d] > droop.range_high) begin
            fault[d].above = 1'b1;
          end else if (code[d] < droop.range_low) begin
            fault[d].below = 1'b1;
          end
          if (sensor_run[d] != 0 && code[d] == sensor_last[d]) begin
            if (sensor_run[d] < 4095) sensor_run[d]++;
          end else begin
            sensor_run[d] = 1;
          end
          sensor_last[d] = code[d];
          sensor_gap[d]  = 0;
        end else if (sensor_gap[d] < 4095) begin
          sensor_gap[d]++;
        end
        if (droop.stuck_count != 0 && sensor_run[d] >= int'(droop.stuck_count)) begin
          fault[d].stuck = 1'b1;
        end
        if (droop.missing_count != 0 && sensor_gap[d] >= int'(droop.missing_count)) begin
          fault[d].missing = 1'b1;
        end
      end
    endfunction

    function bit faulty(input int unsigned d);
      return fault[d] != '0;
    endfunction

    // ========================================================================
    // Progressive module, one cycle
    // ========================================================================

    // A step registered two cycles before may have been accepted by S1 in the
    // cycle before and dropped by S2 in the last cycle: some domain of the module
    // was frozen for S2 and none for S1.
    function bit off_dropped(input int unsigned m);
      bit s2_frozen;
      s2_frozen = 1'b0;
      for (int unsigned k = 0; k < member_count[m]; k++) begin
        if (frozen_history[member_domain[m][k]][3]) return 1'b0;
        if (frozen_history[member_domain[m][k]][2]) s2_frozen = 1'b1;
      end
      return s2_frozen;
    endfunction

    // The gating state is decoded from the position and available_o. A walk up
    // that parks leaves the ports unchanged, so the activity monitor terms of
    // Section 6 are tracked to tell WAKING from PARKING. Each step is charged
    // as a range of its effective weight in every enabled domain, 0 to +w ON
    // and -w to 0 OFF.
    function void observe_progressive(input int unsigned              m,
                                      input longint                   now,
                                      input bit                       access,
                                      input bit                       hint,
                                      input bit                       clk_en,
                                      input bit                       available,
                                      input logic [MaxSubEntries-1:0] sub,
                                      inout int                       step_up [MaxDomains],
                                      inout int                       step_low [MaxDomains],
                                      inout bit                       touched [MaxDomains]);
      gate_state_e state;
      int unsigned count;
      int unsigned wired;
      int unsigned last;
      int unsigned position;
      int unsigned threshold;
      int unsigned limit;
      int          index;
      bit          up;
      bit          down;
      bit          wake_last;
      bit          on_req;
      bit          off_req;
      bit          demand;
      bit          hinted;
      bit          idle;
      bit          present;
      bit          reissued;
      bit          withdrawn;

      count = prog_effective[m];
      wired = prog_count[m];
      last  = pos_last[m];

      // Position: steps on from 0 upward. The last step holds the sub-entries from
      // count - 1 to the wired count, and nothing is on above the wired count.
      position = 0;
      for (int unsigned k = 0; k + 1 < count; k++) if (sub[k]) position++;
      if (sub[count-1]) position++;
      for (int unsigned k = 0; k < MaxSubEntries; k++) begin
        if (sub[k] !== ((k < wired) && ((k + 1 < count) ? (k < position) : (position == count))))
        begin
          fail($sformatf("sub_clk_en_o[%0d] of module %0d is %b, not %0d of %0d steps on from 0",
                         prog_row[m], m, sub, position, count));
          break;
        end
      end
      if (clk_en !== sub[0]) begin
        fail($sformatf("clk_en_o[%0d] is %b, sub-entry 0 is %b", m, clk_en, sub[0]));
      end
      if (available && !clk_en) fail($sformatf("available_o[%0d] high while clk_en_o is low", m));

      up   = (position == last + 1);
      down = (position + 1 == last);
      if (position > last + 1 || position + 1 < last) begin
        fail($sformatf("module %0d went from %0d to %0d sub-entries on in one cycle", m, last,
                       position));
      end
      // Steps in one direction are three cycles apart. An OFF step that completes
      // under a wake is followed by the ON request of the wake latch in the next
      // cycle, so a reversal can come two cycles after the step.
      if (up || down) begin
        if (last_step[m] >= 0 && now - last_step[m] < ((up == last_step_up[m]) ? 3 : 2)) begin
          fail($sformatf("module %0d stepped %s in %0d and %s in %0d, too close", m,
                         last_step_up[m] ? "up" : "down", last_step[m], up ? "up" : "down", now));
        end
        last_step[m]    = now;
        last_step_up[m] = up;
      end
      if (up && position == count) load_settle(m);

      // Gating state
      wake_last = demand_last[m];
      state     = state_last[m];
      if (position == 0) begin
        state = GateOff;
        if (down && state_last[m] != GateParking) begin
          fail($sformatf("module %0d switched its last sub-entry off from %s", m,
                         state_last[m].name()));
        end
      end else if (available) begin
        if (position != count) begin
          fail($sformatf("available_o[%0d] high with %0d of %0d sub-entries on", m, position,
                         count));
        end
        unique case (state_last[m])
          GateOff: fail($sformatf("available_o[%0d] rose with the first sub-entry", m));
          GateWaking: begin
            if (top_run[m] != settle_loaded[m]) begin
              fail($sformatf("available_o[%0d] rose %0d cycles after the last sub-entry, settle is %0d",
                             m, top_run[m], settle_loaded[m]));
            end
          end
          GateParking: begin
            if (up || down || last != count) begin
              fail($sformatf("module %0d returned to ON from PARKING with a sub-entry off", m));
            end
            if (!(wake_last || latch[m]) || off_req_last[m]) begin
              fail($sformatf("module %0d returned to ON without a wake or with its OFF registered",
                             m));
            end
          end
          default: ;
        endcase
        state = GateOn;
      end else begin
        unique case (state_last[m])
          GateOff: state = GateWaking;
          GateOn: begin
            state = GateParking;
            if (up || down) fail($sformatf("module %0d stepped while ON", m));
          end
          GateWaking: begin
            state = GateWaking;
            if (down) fail($sformatf("module %0d switched sub-entry %0d off while walking up", m,
                                     position));
            if (!up && position < count && park_last[m] && !on_req_last[m]) state = GateParking;
            if (!up && position == count && top_run[m] + 1 > settle_loaded[m]) begin
              fail($sformatf("available_o[%0d] still low %0d cycles after the last sub-entry, settle %0d",
                             m, top_run[m] + 1, settle_loaded[m]));
            end
          end
          default: begin
            state = GateParking;
            if (up) fail($sformatf("module %0d switched sub-entry %0d on while walking down", m,
                                   last));
            // An OFF that S1 accepted and S2 dropped under a freeze was in flight,
            // which holds the module in PARKING for that cycle.
            if (!down && (wake_last || latch[m]) && !off_req_last[m]) begin
              if (position < count) begin
                state = GateWaking;
              end else if (!(off_req_last2[m] && off_dropped(m))) begin
                fail($sformatf("module %0d woke in PARKING with every sub-entry on and did not return to ON",
                               m));
              end
            end
          end
        endcase
      end

      // Wake latch and request register
      if (state == GateWaking || state == GateOn) begin
        latch[m] = 1'b0;
      end else if (wake_last && !latch[m]) begin
        latch[m]        = 1'b1;
        demand_cycle[m] = now - 1;
      end
      on_req  = (state == GateOff && latch[m]) ||
                (state == GateWaking && position < count && !up && !park_last[m]);
      off_req = (state == GateParking) && (state_last[m] == GateParking) && !latch[m] && !down;

      // Every step answers a request that S1 accepted two cycles before. Park can
      // drop an ON step from the register once S1 has accepted it.
      if (up) begin
        if (position == 1) rises++;
        if (!(on_req_last2[m] || (position == 1 && bypass_last2[m]))) begin
          fail($sformatf("sub-entry %0d of module %0d rose without an ON request registered",
                         position - 1, m));
        end
        close_record(m, 1'b1, now - 1, 1'b1);
      end
      if (down) begin
        if (position == 0) falls++;
        if (!off_req_last2[m]) begin
          fail($sformatf("sub-entry %0d of module %0d fell without an OFF request registered two cycles before",
                         position, m));
        end
        if (last == count && (avail_last[m] || avail_last2[m] || avail_last3[m])) begin
          fail($sformatf("sub-entry %0d of module %0d fell less than three cycles after available_o",
                         position, m));
        end
        close_record(m, 1'b0, now - 1, 1'b1);
      end
      if (up || down) begin
        for (int unsigned k = 0; k < member_count[m]; k++) begin
          if (up) step_up[member_domain[m][k]] += prog_weight[m][member_domain[m][k]];
          else step_low[member_domain[m][k]] -= prog_weight[m][member_domain[m][k]];
          touched[member_domain[m][k]] = 1'b1;
        end
      end

      // A request that left the register without a grant was withdrawn. A
      // step dropped for one cycle and registered again is a new request.
      index = open_record[m];
      if (index >= 0 && !records[index].done) begin
        present  = records[index].on ? (on_req || on_req_last[m]) : (off_req || off_req_last[m]);
        reissued = records[index].on ? (on_req && !on_req_last[m])
                                     : (off_req && !off_req_last[m]);
        if (!present || reissued) begin
          close_record(m, records[index].on, now, 1'b0);
        end
      end
      if (on_req && !on_req_last[m]) begin
        open(m, 1'b1, now);
        if (position != 0) records[records.size() - 1].demand = -1;
      end
      if (off_req && !off_req_last[m]) open(m, 1'b0, now);

      // Wake and idle of this cycle (Sections 6.1 to 6.3 and 8)
      demand = access && (run_length[m] >= int'(cfg.module_cfg[m].deglitch));
      run_length[m] = access ? ((run_length[m] < 3) ? run_length[m] + 1 : 3) : 0;
      hinted = preempt_en && hint && !hint_masked[m];
      hint_run[m] = hint ? ((hint_run[m] < 257) ? hint_run[m] + 1 : 257) : 0;
      if (hint_clear[m]) hint_masked[m] = 1'b0;
      if (preempt_en && hint_run[m] >= 257) hint_masked[m] = 1'b1;

      idle = (decay[m] == 0) && (residency[m] == 0) && !flagged[m];
      threshold = int'(cfg.module_cfg[m].idle_threshold);
      if (threshold < IdleMin) threshold = IdleMin;
      if (access || hinted) begin
        decay[m] = threshold - 1;
      end else if (!flagged[m] && decay[m] > 0) begin
        decay[m]--;
      end
      if (!available) begin
        residency[m] = int'(cfg.module_cfg[m].residency);
      end else if (residency[m] > 0) begin
        residency[m]--;
      end
      withdrawn = !available && access_last[m] && !access;
      if (available) begin
        chatter_count[m] = 0;
      end else if (withdrawn && chatter_count[m] < 15) begin
        chatter_count[m]++;
      end
      if (access_clear[m]) flagged[m] = 1'b0;
      limit = int'(cfg.global_cfg.chatter_limit);
      if (withdrawn && limit != 0 && chatter_count[m] >= limit) flagged[m] = 1'b1;
      if (!access) begin
        stuck_count[m] = 0;
      end else if (stuck_tick && stuck_count[m] < (1 << StuckLimitWidth) - 1) begin
        stuck_count[m]++;
      end
      limit = int'(cfg.global_cfg.stuck_limit);
      if (access && limit != 0 && stuck_count[m] >= limit) flagged[m] = 1'b1;
      access_last[m] = access;

      // Effective pair of the next cycle, loaded at rest or idle on. An OFF
      // module without a registered request is not in flight either, because an
      // ON in flight keeps its wake latch. An ON module has neither, and a load
      // there moves the position to the new count with every sub-entry still on.
      if ((state == GateOff && !on_req && !hinted) || state == GateOn) begin
        if (prog_input[prog_row[m]] < 1 || prog_input[prog_row[m]] > wired) begin
          fail($sformatf("count %0d of module %0d outside 1 to %0d", prog_input[prog_row[m]], m,
                         wired));
        end else begin
          prog_effective[m] = prog_input[prog_row[m]];
          if (load_weights(m)) members_stale = 1'b1;
          if (state == GateOn) position = prog_effective[m];
        end
      end

      // Registers of the next cycle
      park_last[m]     = idle && !(demand || hinted);
      pos_last[m]      = position;
      top_run[m]       = sub[count-1] ? top_run[m] + 1 : 0;
      state_last[m]    = state;
      demand_last[m]   = demand || hinted;
      bypass_last2[m]  = bypass_last[m];
      bypass_last[m]   = hinted && (state == GateOff) && !on_req && !off_req;
      on_req_last2[m]  = on_req_last[m];
      on_req_last[m]   = on_req;
      off_req_last2[m] = off_req_last[m];
      off_req_last[m]  = off_req;
      avail_last3[m]   = avail_last2[m];
      avail_last2[m]   = avail_last[m];
      avail_last[m]    = available;
      clk_run[m]       = clk_en ? clk_run[m] + 1 : 0;
      clk_last[m]      = clk_en;
      settle_before[m] = settle_of(m);
    endfunction

    // ========================================================================
    // APB4 response against the register model
    // ========================================================================

    function void check_apb(input bit                      reset_n,
                            input logic                    psel,
                            input logic                    penable,
                            input logic                    pready,
                            input logic                    pslverr,
                            input logic [ApbDataWidth-1:0] prdata,
                            input bit                      expect_error,
                            input logic [ApbDataWidth-1:0] expect_data,
                            input string                   access);
      bit access_phase;
      access_phase = reset_n && psel === 1'b1 && penable === 1'b1;
      if (pready !== access_phase) begin
        fail($sformatf("pready_o is %b with rst_ni %b, psel_i %b, penable_i %b", pready, reset_n,
                       psel, penable));
      end
      if (pslverr !== (access_phase && expect_error)) begin
        fail($sformatf("pslverr_o is %b, expected %b, %s", pslverr, access_phase && expect_error,
                       access));
      end
      if (prdata !== (access_phase ? expect_data : '0)) begin
        fail($sformatf("prdata_o is %h, expected %h, %s", prdata,
                       access_phase ? expect_data : '0, access));
      end
    endfunction

    // ========================================================================
    // Requests and the latency bound
    // ========================================================================

    function void open(input int unsigned m, input bit on, input longint now);
      request_record_t record;
      record.module_id  = m;
      record.on         = on;
      record.registered = now;
      record.demand     = on ? demand_cycle[m] : now;
      record.finished   = -1;
      record.done       = 1'b0;
      record.granted    = 1'b0;
      records.push_back(record);
      open_record[m] = records.size() - 1;
    endfunction

    function void close_record(input int unsigned m, input bit on, input longint when,
                               input bit granted);
      int index;
      index = open_record[m];
      if (index < 0 || records[index].done || records[index].on != on) begin
        if (granted) begin
          fail($sformatf("module %0d granted %s with no open request of that direction", m,
                         on ? "ON" : "OFF"));
        end
        return;
      end
      records[index].done     = 1'b1;
      records[index].granted  = granted;
      records[index].finished = when;
      open_record[m] = -1;
      if (granted) begin
        check_bound(index);
      end else begin
        withdrawn_requests++;
        withdrawals.push_back(when);
        withdrawn_module.push_back(m);
        withdrawn_registered.push_back(records[index].registered);
      end
    endfunction

    // Grant bound a + T + 9 + 9 Q, with Q the eligible requests in a + T that
    // come first in the age order (older, or as old with a smaller module
    // number). Every grant is checked unless its interval holds a commit, a
    // freeze of one of its module's domains, or a freeze that starts or ends in
    // a domain of a request ahead of it while that request is open. A domain
    // of a request ahead that stays frozen through the interval takes that
    // request out of Q. The freeze reaches S1 a cycle after throttle_o, and the
    // intervals start three cycles early to cover the pipeline.
    local function bit run_overlaps(input longint run_first, input longint run_last,
                                    input longint first, input longint last);
      return run_first <= last && run_last >= first;
    endfunction

    local function string freeze_text(input int unsigned d, input int i);
      return $sformatf("domain %0d frozen from cycle %0d for %0d cycles", d, freeze_start[d][i],
                       freeze_end[d][i] - freeze_start[d][i] + 1);
    endfunction

    local function void keep_longest(input longint latency, input string text);
      int position;
      position = longest_latency.size();
      for (int i = 0; i < longest_latency.size(); i++) begin
        if (latency > longest_latency[i]) begin
          position = i;
          break;
        end
      end
      if (position >= 6) return;
      longest_latency.insert(position, latency);
      longest_text.insert(position, text);
      if (longest_latency.size() > 6) begin
        void'(longest_latency.pop_back());
        void'(longest_text.pop_back());
      end
    endfunction

    function void check_bound(input int index);
      request_record_t record;
      request_record_t other;
      longint          threshold;
      longint          probe;
      longint          bound;
      longint          latency;
      longint          first;
      longint          last;
      int unsigned     older;
      int unsigned     module_id;
      int unsigned     d;
      bit              ahead;
      bit              constant;
      bit              faulted;
      bit              overtaken;
      string           excuse;
      string           held;
      string           through;

      record    = records[index];
      module_id = record.module_id;
      threshold = longint'(cfg.global_cfg.aging_threshold);
      latency   = record.finished - record.registered;
      first     = record.registered - 3;
      if (latency > worst_grant_latency) begin
        worst_grant_latency = latency;
        worst_grant_module  = int'(record.module_id);
      end
      if (record.on && record.demand >= 0 && record.finished + 1 - record.demand >
          worst_wake_latency) begin
        worst_wake_latency = record.finished + 1 - record.demand;
        worst_wake_module  = int'(record.module_id);
      end

      // commit
      excuse = "";
      held   = "";
      foreach (commit_start[i]) begin
        if (excuse == "" && run_overlaps(commit_start[i], commit_end[i], first, record.finished)) begin
          excuse = $sformatf("commit from cycle %0d to its swap in cycle %0d", commit_start[i],
                             commit_end[i] - 1);
          excused_commit++;
        end
      end

      // freeze of an own domain
      for (int unsigned k = 0; k < member_count[module_id]; k++) begin
        d = member_domain[module_id][k];
        foreach (freeze_start[d][i]) begin
          if (!run_overlaps(freeze_start[d][i], freeze_end[d][i], first, record.finished)) continue;
          if (held == "") held = freeze_text(d, i);
          if (excuse == "") begin
            excuse = $sformatf("freeze of own %s", freeze_text(d, i));
            excused_own_freeze++;
          end
        end
      end

      // requests ahead: a freeze that changes excuses, one that holds takes
      // the request out of Q
      probe = record.registered + threshold;
      older = 0;
      foreach (records[j]) begin
        other = records[j];
        if (j == index) continue;
        ahead = other.registered < record.registered ||
                (other.registered == record.registered && other.module_id < record.module_id);
        if (!ahead || (other.done && other.finished < record.registered)) continue;
        last     = (other.done && other.finished < record.finished) ? other.finished : record.finished;
        constant = 1'b0;
        for (int unsigned k = 0; k < member_count[other.module_id]; k++) begin
          d = member_domain[other.module_id][k];
          foreach (freeze_start[d][i]) begin
            if (!run_overlaps(freeze_start[d][i], freeze_end[d][i], first, last)) continue;
            if (freeze_start[d][i] < first && freeze_end[d][i] >= last) begin
              constant = 1'b1;
            end else if (excuse == "") begin
              excuse = $sformatf("freeze of %s, of module %0d ahead", freeze_text(d, i),
                                 other.module_id);
              excused_ahead_freeze++;
            end
          end
        end
        if (other.registered > probe || (other.done && other.finished <= probe) || constant) continue;
        older++;
      end

      // Ages saturate at 255, so a later request of a smaller module that
      // reaches 255 before the grant comes ahead. It takes its own slot and
      // can cut short the slot of the urgent module.
      foreach (records[j]) begin
        other = records[j];
        if (other.registered <= record.registered || other.module_id >= module_id) continue;
        if (other.registered + 255 > record.finished) continue;
        if (other.done && other.finished < other.registered + 255) continue;
        older += 2;
      end
      bound = probe + 9 + 9 * longint'(older);

      through   = "";
      faulted   = 1'b0;
      overtaken = 1'b0;
      foreach (fault_start[i]) begin
        if (!faulted && run_overlaps(fault_start[i], fault_end[i], first, record.finished)) begin
          faulted = 1'b1;
          through = $sformatf("; a sensor fault from cycle %0d", fault_start[i]);
        end
      end
      foreach (withdrawals[i]) begin
        if (withdrawals[i] < record.registered || withdrawals[i] > record.finished) continue;
        if (withdrawn_registered[i] < record.registered ||
            (withdrawn_registered[i] == record.registered && withdrawn_module[i] < module_id)) begin
          overtaken = 1'b1;
          through   = {through, $sformatf("; module %0d ahead withdrew in cycle %0d",
                                          withdrawn_module[i], withdrawals[i])};
          break;
        end
      end
      keep_longest(latency, $sformatf("module %0d %s request registered in %0d granted in %0d after %0d cycles, bound %0d (Q = %0d): %s%s%s",
                                      module_id, record.on ? "ON" : "OFF", record.registered,
                                      record.finished, latency, bound, older,
                                      (excuse == "") ? "checked" : excuse,
                                      (held == "" || held == excuse) ? "" : {"; held by ", held},
                                      through));

      if (excuse != "") begin
        bound_not_applicable++;
        if (latency > worst_excused_latency) worst_excused_latency = latency;
        if (record.finished > bound) begin
          $display("NOTE: module %0d %s request registered in %0d granted in %0d, past the bound %0d; the bound does not apply: %s",
                   module_id, record.on ? "ON" : "OFF", record.registered, record.finished, bound,
                   excuse);
        end
        return;
      end
      bound_checked++;
      if (faulted) checked_with_fault++;
      if (overtaken) checked_with_withdrawal++;
      if (latency > worst_checked_latency) worst_checked_latency = latency;
      if (bound - record.finished < worst_bound_margin || worst_bound_margin == -1000000) begin
        worst_bound_margin = bound - record.finished;
      end
      if (record.finished <= bound) return;
      fail($sformatf("module %0d %s request registered in %0d granted in %0d, bound %0d (Q = %0d)%s",
                     module_id, record.on ? "ON" : "OFF", record.registered,
                     record.finished, bound, older, through));
    endfunction

    // Keep records that a later bound can still count.
    function void prune();
      longint oldest_open;
      oldest_open = cycle;
      foreach (records[i]) begin
        if (!records[i].done && records[i].registered < oldest_open) begin
          oldest_open = records[i].registered;
        end
      end
      while (records.size() > 0 && records[0].done && records[0].finished < oldest_open - 8) begin
        void'(records.pop_front());
        for (int unsigned m = 0; m < num_modules; m++) begin
          if (open_record[m] >= 0) open_record[m]--;
        end
      end
      while (withdrawals.size() > 0 && withdrawals[0] < oldest_open - 8) begin
        void'(withdrawals.pop_front());
        void'(withdrawn_module.pop_front());
        void'(withdrawn_registered.pop_front());
      end
      while (commit_end.size() > 0 && commit_end[0] < oldest_open - 8) begin
        void'(commit_start.pop_front());
        void'(commit_end.pop_front());
      end
      while (fault_end.size() > 1 && fault_end[0] < oldest_open - 8) begin
        void'(fault_start.pop_front());
        void'(fault_end.pop_front());
      end
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        while (freeze_end[d].size() > 1 && freeze_end[d][0] < oldest_open - 8) begin
          void'(freeze_start[d].pop_front());
          void'(freeze_end[d].pop_front());
        end
      end
    endfunction

    // ========================================================================
    // Queries for tests
    // ========================================================================

    function int unsigned open_requests();
      int unsigned count;
      count = 0;
      foreach (records[i]) if (!records[i].done) count++;
      return count;
    endfunction

    function void report(input string prefix);
      $display("%s checked requests %0d, bound not applicable %0d, clock rises %0d, falls %0d",
               prefix, bound_checked, bound_not_applicable, rises, falls);
      $display("%s grant latency: checked %0d grants, worst wait %0d cycles, least margin %0d cycles",
               prefix, bound_checked, worst_checked_latency, worst_bound_margin);
      $display("%s grant latency: checked through a sensor fault %0d, through a withdrawal ahead %0d",
               prefix, checked_with_fault, checked_with_withdrawal);
      $display("%s grant latency: excused %0d grants: commit in the interval", prefix,
               excused_commit);
      $display("%s grant latency: excused %0d grants: freeze of an own domain", prefix,
               excused_own_freeze);
      $display("%s grant latency: excused %0d grants: freeze starting or ending in a domain of a request ahead",
               prefix, excused_ahead_freeze);
      $display("%s grant latency: withdrawn by their own module %0d requests", prefix,
               withdrawn_requests);
      foreach (longest_text[i]) begin
        $display("%s grant latency: longest wait %0d: %s", prefix, i + 1, longest_text[i]);
      end
      $display("%s domain  step up  step down  window up  window down", prefix);
      for (int unsigned d = 0; d < num_domains; d++) begin
        $display("%s %6d  %7d  %9d  %9d  %11d", prefix, d, worst_step_up[d], worst_step_down[d],
                 worst_window_up[d], worst_window_down[d]);
      end
    endfunction

  endclass

endpackage
