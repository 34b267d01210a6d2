// ============================================================================
// bdt_model_pkg.sv : cycle model of the governor block
// ============================================================================

package bdt_model_pkg;

  import bdt_pkg::*;
  import bdt_adm_model_pkg::*;
  import bdt_droop_model_pkg::*;
  import bdt_prog_model_pkg::*;

  // ==========================================================================
  // Block model
  // ==========================================================================

  class bdt_model;

    int unsigned      num_modules;
    int unsigned      num_domains;
    int unsigned      num_entries;
    int unsigned      num_progressive;
    bit               preempt_en;
    bit               progressive_en;
    floorplan_t       floorplan;
    progressive_map_t progressive_map;
    config_t          active_cfg;
    bdt_adm_model     adm;

    // Droop loops, one per domain, and the sensor samples of the cycle
    bit                                     droop_en;
    bdt_droop_model                         droop [MaxDomains];
    logic [MaxDomains-1:0][SensorWidth-1:0] sensor_code;
    logic [MaxDomains-1:0]                  sensor_valid;
    logic [MaxDomains-1:0]                  sensor_parity;
    // Sequencer of each module that steps per sub-entry, null for the others
    bdt_prog_model    sequencer    [MaxModules];
    int               sequencer_row[MaxModules];
    // Domain and entry of each slot of a module, in ascending domain order
    int unsigned      slot_count   [MaxModules];
    int unsigned      slot_domain  [MaxModules][MaxModuleDomains];
    int unsigned      slot_entry   [MaxModules][MaxModuleDomains];
    // Domains whose candidates or classes changed with a pair load at the end
    // of the last cycle
    logic [MaxDomains-1:0] pair_reload;

    // Gating state, wake latches and request register
    gate_state_e               state        [MaxModules];
    int unsigned               settle_count [MaxModules];
    bit                        wake_latch   [MaxModules];
    request_t [MaxModules-1:0] req;

    // Activity monitors
    int unsigned run_length    [MaxModules];
    bit          access_last   [MaxModules];
    int unsigned decay         [MaxModules];
    int unsigned residency     [MaxModules];
    int unsigned chatter_count [MaxModules];
    int unsigned stuck_count   [MaxModules];
    bit          chatter_flag  [MaxModules];
    bit          stuck_flag    [MaxModules];

    // Preemptive wake path
    int unsigned hint_run      [MaxModules];
    bit          hint_flag     [MaxModules];

    // Results of the last step
    logic [MaxModules-1:0] grant;
    logic [MaxModules-1:0] grant_on;
    logic [MaxModules-1:0] in_flight;
    logic [MaxModules-1:0] demand;
    logic [MaxModules-1:0] hint_q;
    logic [MaxModules-1:0] idle;
    int                    step_up      [MaxDomains];
    int                    step_low     [MaxDomains];
    longint unsigned       cycle;

    // Inputs from the configuration unit for the next step: commit hold and the
    // flag clears of the cycle
    bit                    hold;
    logic [MaxModules-1:0] access_clear;
    logic [MaxModules-1:0] hint_clear;
    logic [MaxDomains-1:0] fault_clear;

    // Inconsistencies between the admission model and the gating state
    int unsigned errors;
    string       first_error;

    function new(input int unsigned      num_modules,
                 input int unsigned      num_domains,
                 input int unsigned      num_entries,
                 input int unsigned      num_progressive,
                 input floorplan_t       floorplan,
                 input progressive_map_t progressive_map,
                 input config_t          reset_config,
                 input bit               preempt_en,
                 input bit               progressive_en);
      int unsigned module_id;
      int unsigned count;
      this.num_modules     = num_modules;
      this.num_domains     = num_domains;
      this.num_entries     = num_entries;
      this.num_progressive = num_progressive;
      this.preempt_en      = preempt_en;
      this.progressive_en  = progressive_en;
      this.floorplan       = floorplan;
      this.progressive_map = progressive_map;
      this.active_cfg      = reset_config;
      adm = new(num_modules, num_domains, num_entries, floorplan);
      droop_en = 1'b1;
      for (int unsigned d = 0; d < MaxDomains; d++) droop[d] = new();
      for (int unsigned m = 0; m < MaxModules; m++) begin
        sequencer[m]     = null;
        sequencer_row[m] = -1;
        slot_count[m]    = 0;
      end
      for (int unsigned d = 0; d < num_domains; d++) begin
        for (int unsigned e = 0; e < num_entries; e++) begin
          if (!floorplan[d][e].valid) continue;
          module_id = int'(floorplan[d][e].module_id);
          if (slot_count[module_id] >= MaxModuleDomains) continue;
          slot_domain[module_id][slot_count[module_id]] = d;
          slot_entry[module_id][slot_count[module_id]]  = e;
          slot_count[module_id]++;
        end
      end
      for (int unsigned p = 0; p < num_progressive; p++) begin
        module_id = int'(progressive_map[p].module_id);
        count     = int'(progressive_map[p].sub_count);
        if (progressive_en && count >= 2 && module_id < num_modules) begin
          sequencer[module_id]     = new(module_id, count);
          sequencer_row[module_id] = p;
          adm.set_progressive(module_id, 1'b1);
        end
      end
      errors       = 0;
      first_error  = "";
      hold         = 1'b0;
      access_clear = '0;
      hint_clear   = '0;
      fault_clear  = '0;
      reset();
    endfunction

    // ========================================================================
    // Reset
    // ========================================================================

    function void reset();
      for (int unsigned m = 0; m < MaxModules; m++) begin
        state[m]         = GateOff;
        settle_count[m]  = 0;
        wake_latch[m]    = 1'b0;
        run_length[m]    = 0;
        access_last[m]   = 1'b0;
        decay[m]         = 0;
        residency[m]     = 0;
        chatter_count[m] = 0;
        stuck_count[m]   = 0;
        chatter_flag[m]  = 1'b0;
        stuck_flag[m]    = 1'b0;
        hint_run[m]      = 0;
        hint_flag[m]     = 1'b0;
      end
      req       = '0;
      grant     = '0;
      grant_on  = '0;
      in_flight = '0;
      demand    = '0;
      hint_q    = '0;
      idle      = '0;
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        step_up[d]  = 0;
        step_low[d] = 0;
      end
      cycle = 0;
      for (int unsigned d = 0; d < MaxDomains; d++) droop[d].reset();
      sensor_code   = '0;
      sensor_valid  = '0;
      sensor_parity = '0;
      for (int unsigned m = 0; m < MaxModules; m++) begin
        if (sequencer[m] == null) continue;
        sequencer[m].reset();
        if (active_cfg.sub_count[sequencer_row[m]] >= 1 &&
            int'(active_cfg.sub_count[sequencer_row[m]]) <= sequencer[m].wired_count) begin
          sequencer[m].sub_count  = int'(active_cfg.sub_count[sequencer_row[m]]);
          sequencer[m].next_count = sequencer[m].sub_count;
        end
        for (int unsigned k = 0; k < MaxModuleDomains; k++) begin
          sequencer[m].weight[k]      = slot_weight(m, k);
          sequencer[m].enable[k]      = slot_enable(m, k);
          sequencer[m].enable_last[k] = sequencer[m].enable[k];
        end
      end
      pair_reload = '0;
      adm.reset();
      adm.set_config(active_cfg.domain, active_cfg.global_cfg.aging_threshold);
      charge_effective();
    endfunction

    // ========================================================================
    // Effective pairs
    // ========================================================================

    // Weight of a module's entry in its slot-th domain in the active set,
    // enabled or not; 0 above its number of domains
    function int unsigned slot_weight(input int unsigned m, input int unsigned slot);
      if (slot >= slot_count[m]) return 0;
      return int'(active_cfg.domain[slot_domain[m][slot]].entry[slot_entry[m][slot]].weight);
    endfunction

    function bit slot_enable(input int unsigned m, input int unsigned slot);
      if (slot >= slot_count[m]) return 1'b0;
      return active_cfg.domain[slot_domain[m][slot]].entry[slot_entry[m][slot]].enable;
    endfunction

    // The admission engine takes the enables and weights of the entries of
    // sequenced modules from their effective pairs.
    function void charge_effective();
      adm.clear_effective();
      for (int unsigned m = 0; m < num_modules; m++) begin
        if (sequencer[m] == null) continue;
        for (int unsigned k = 0; k < slot_count[m]; k++) begin
          adm.set_effective(slot_domain[m][k], slot_entry[m][k], sequencer[m].weight[k],
                            sequencer[m].enable[k]);
        end
      end
    endfunction

    // Domain set as the admission engine sees it, with the entry enables of
    // sequenced modules taken from their pairs
    function domain_cfg_array_t effective_view(input domain_cfg_array_t cfg);
      for (int unsigned m = 0; m < num_modules; m++) begin
        if (sequencer[m] == null) continue;
        for (int unsigned k = 0; k < slot_count[m]; k++) begin
          cfg[slot_domain[m][k]].entry[slot_entry[m][k]].enable = sequencer[m].enable[k];
        end
      end
      return cfg;
    endfunction

    // Domains in which a pair load changed a candidate. The entries of a
    // sequenced module are shared whatever their enables, so no class changes.
    function logic [MaxDomains-1:0] pair_reload_mask();
      logic [MaxDomains-1:0] mask;
      mask = '0;
      for (int unsigned m = 0; m < num_modules; m++) begin
        if (sequencer[m] == null || !sequencer[m].pair_changed) continue;
        for (int unsigned k = 0; k < slot_count[m]; k++) begin
          if (sequencer[m].enable_last[k] != sequencer[m].enable[k]) mask[slot_domain[m][k]] = 1'b1;
        end
      end
      return mask;
    endfunction

    function bit is_progressive(input int unsigned m);
      return m < MaxModules && sequencer[m] != null;
    endfunction

    // Effective pair of a row as the register unit reports it
    function prog_effective_t effective_of(input int unsigned row);
      prog_effective_t pair;
      int unsigned     module_id;
      pair = '0;
      if (!progressive_en || row >= num_progressive) return pair;
      module_id = int'(progressive_map[row].module_id);
      if (progressive_map[row].sub_count == '0 || module_id >= num_modules) return pair;
      if (sequencer[module_id] != null) begin
        pair.count = sub_count_t'(sequencer[module_id].sub_count);
        for (int unsigned k = 0; k < MaxModuleDomains; k++) begin
          pair.weight[k] = weight_t'(sequencer[module_id].weight[k]);
          pair.enable[k] = sequencer[module_id].enable[k];
        end
      end else begin
        pair.count = sub_count_t'(1);
        for (int unsigned k = 0; k < MaxModuleDomains; k++) begin
          pair.weight[k] = weight_t'(slot_weight(module_id, k));
          pair.enable[k] = slot_enable(module_id, k);
        end
      end
      return pair;
    endfunction

    // ========================================================================
    // Registered outputs of the current cycle
    // ========================================================================

    function logic [MaxModules-1:0] clk_en_o();
      logic [MaxModules-1:0] value;
      value = '0;
      for (int unsigned m = 0; m < num_modules; m++) value[m] = (state[m] != GateOff);
      return value;
    endfunction

    function logic [MaxModules-1:0] available_o();
      logic [MaxModules-1:0] value;
      value = '0;
      for (int unsigned m = 0; m < num_modules; m++) value[m] = (state[m] == GateOn);
      return value;
    endfunction

    // A row with a sequencer shows its position; any other row follows its module
    // below the count.
    function logic [MaxProgressive-1:0][MaxSubEntries-1:0] sub_clk_en_o();
      logic [MaxProgressive-1:0][MaxSubEntries-1:0] value;
      int unsigned                                  module_id;
      value = '0;
      for (int unsigned p = 0; p < num_progressive; p++) begin
        module_id = int'(progressive_map[p].module_id);
        for (int unsigned s = 0; s < MaxSubEntries; s++) begin
          if (s < int'(progressive_map[p].sub_count) && module_id < num_modules) begin
            value[p][s] = (state[module_id] != GateOff);
          end
        end
        if (module_id < num_modules && sequencer[module_id] != null) begin
          value[p] = sequencer[module_id].sub_clk_en();
        end
      end
      return value;
    endfunction

    function throttle_e throttle_o(input int unsigned domain);
      if (!droop_en || domain >= num_domains) return ThrottleNone;
      return droop[domain].throttle();
    endfunction

    // Domains whose scan order is reloaded in the next step, after a swap
    function void set_reload(input logic [MaxDomains-1:0] mask);
      adm.set_reload(mask | pair_reload);
    endfunction

    // Without the droop loop the sensor inputs are ignored.
    function void set_droop(input bit enable);
      droop_en = enable;
    endfunction

    // Sensor samples of the cycle, taken by the next step()
    function void sense(input logic [MaxDomains-1:0][SensorWidth-1:0] code,
                        input logic [MaxDomains-1:0]                  valid,
                        input logic [MaxDomains-1:0]                  parity);
      sensor_code   = code;
      sensor_valid  = valid;
      sensor_parity = parity;
    endfunction

    function bit fallback_of(input int unsigned domain);
      return droop_en && domain < num_domains && droop[domain].fallback();
    endfunction

    function bit freeze_of(input int unsigned domain);
      return droop_en && domain < num_domains && droop[domain].freeze();
    endfunction

    function bit flagged(input int unsigned m);
      return chatter_flag[m] || stuck_flag[m];
    endfunction

    // ========================================================================
    // Activity monitor terms of the current cycle
    // ========================================================================

    function bit demand_of(input int unsigned m, input bit access);
      return access && (run_length[m] >= int'(active_cfg.module_cfg[m].deglitch));
    endfunction

    function bit idle_of(input int unsigned m);
      return (decay[m] == 0) && (residency[m] == 0) && !flagged(m);
    endfunction

    function int unsigned decay_reload(input int unsigned m);
      int unsigned threshold;
      threshold = int'(active_cfg.module_cfg[m].idle_threshold);
      if (threshold < 4) threshold = 4;
      return threshold - 1;
    endfunction

    function void note_error(input string text);
      if (errors == 0) first_error = text;
      errors++;
    endfunction

    // ========================================================================
    // One clock cycle with the inputs of the cycle
    // ========================================================================

    // Without the preemptive path the hint input is ignored.
    function void step(input logic [MaxModules-1:0] access, input logic [MaxModules-1:0] hint);
      gate_state_e               next_state  [MaxModules];
      int unsigned               next_settle [MaxModules];
      bit                        next_latch  [MaxModules];
      request_t [MaxModules-1:0] next_req;
      logic [MaxModules-1:0]     module_off;
      logic [MaxModules-1:0]     bypass_hint;
      logic [MaxDomains-1:0]     freeze;
      logic [MaxDomains-1:0]     fallback;
      bit                        wake;
      bit                        available;
      bit                        withdrawn;
      bit                        off_registered;
      int unsigned               settle;
      int unsigned               limit;
      bit                        stuck_tick;

      // S2 of this cycle
      charge_effective();
      adm.get_s2(grant, grant_on, in_flight, step_up, step_low);

      // Gating state, wake latch and next request
      next_req = '0;
      for (int unsigned m = 0; m < MaxModules; m++) begin
        next_state[m]  = state[m];
        next_settle[m] = settle_count[m];
        next_latch[m]  = wake_latch[m];
        if (m >= num_modules) begin
          if (grant[m]) note_error($sformatf("cycle %0d: grant of module %0d outside the build",
                                             cycle, m));
          continue;
        end

        demand[m] = demand_of(m, access[m]);
        hint_q[m] = preempt_en && hint[m] && !hint_flag[m];
        wake      = demand[m] || hint_q[m];
        idle[m]   = idle_of(m);
        off_registered = req[m].valid && (req[m].dir == DirOff);

        if (sequencer[m] != null) begin
          sequencer[m].count_input = int'(active_cfg.sub_count[sequencer_row[m]]);
          sequencer[m].hint_input  = hint_q[m];
          for (int unsigned k = 0; k < MaxModuleDomains; k++) begin
            sequencer[m].weight_input[k] = slot_weight(m, k);
            sequencer[m].enable_input[k] = slot_enable(m, k);
          end
          next_req[m] = sequencer[m].evaluate(cycle, grant[m], grant_on[m], in_flight[m], req[m],
                                              wake, idle[m],
                                              int'(active_cfg.module_cfg[m].settle));
          next_state[m]  = sequencer[m].next_state;
          next_settle[m] = sequencer[m].next_settle;
          next_latch[m]  = sequencer[m].next_latch;
          if (sequencer[m].errors != 0 && errors == 0) note_error(sequencer[m].first_error);
          continue;
        end

        if (grant[m] && grant_on[m] && state[m] != GateOff) begin
          note_error($sformatf("cycle %0d: ON grant of module %0d in state %s",
                               cycle, m, state[m].name()));
        end
        if (grant[m] && !grant_on[m] && state[m] != GateParking) begin
          note_error($sformatf("cycle %0d: OFF grant of module %0d in state %s",
                               cycle, m, state[m].name()));
        end

        unique case (state[m])
          GateOff: begin
            if (grant[m] && grant_on[m]) begin
              settle = int'(active_cfg.module_cfg[m].settle);
              next_state[m]  = GateWaking;
              next_settle[m] = (settle == 0) ? 1 : settle;
            end
          end
          GateWaking: begin
            if (settle_count[m] <= 1) begin
              next_state[m]  = GateOn;
              next_settle[m] = 0;
            end else begin
              next_settle[m] = settle_count[m] - 1;
            end
          end
          GateOn: begin
            if (idle[m] && !wake) next_state[m] = GateParking;
          end
          GateParking: begin
            if (grant[m] && !grant_on[m]) begin
              next_state[m] = GateOff;
            end else if ((wake || wake_latch[m]) && !off_registered && !in_flight[m]) begin
              next_state[m] = GateOn;
            end
          end
          default: ;
        endcase

        if (next_state[m] == GateWaking || next_state[m] == GateOn) begin
          next_latch[m] = 1'b0;
        end else if (wake) begin
          next_latch[m] = 1'b1;
        end

        // The OFF request waits one cycle in PARKING, so available is low for three
        // cycles before the clock stops.
        if (next_state[m] == GateOff && next_latch[m]) begin
          next_req[m] = '{valid: 1'b1, dir: DirOn};
        end else if (next_state[m] == GateParking && state[m] == GateParking && !next_latch[m]) begin
          next_req[m] = '{valid: 1'b1, dir: DirOff};
        end
      end

      // S1 with the registered request and gating state. The freeze and fallback
      // outputs of the droop loops come from their registers and are registered
      // again by the admission engine.
      for (int unsigned m = 0; m < MaxModules; m++) begin
        module_off[m] = (m < num_modules) && (state[m] == GateOff);
      end
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        freeze[d]   = freeze_of(d);
        fallback[d] = fallback_of(d);
      end
      // A module whose pair changed at the end of the last cycle uses the fit
      // bits taken under the active set of that cycle.
      bypass_hint = hint_q;
      for (int unsigned m = 0; m < MaxModules; m++) begin
        adm.set_fit_select(m, m < num_modules && sequencer[m] != null &&
                              sequencer[m].pair_changed);
      end
      adm.clock(req, module_off, bypass_hint, freeze, fallback, hold);

      // Droop loops
      if (droop_en) begin
        for (int unsigned d = 0; d < num_domains; d++) begin
          droop[d].step(active_cfg.droop_cfg, sensor_valid[d], sensor_code[d], sensor_parity[d],
                        fault_clear[d], longint'(cycle));
        end
      end

      // Monitor counters and flags. The stuck tick is high in every cycle
      // 4096 x k after the reset release, k at least 1.
      stuck_tick = (cycle != 0) && (cycle % (longint'(1) << StuckTickWidth) == 0);
      for (int unsigned m = 0; m < num_modules; m++) begin
        available = (state[m] == GateOn);

        if (access[m] || hint_q[m]) begin
          decay[m] = decay_reload(m);
        end else if (!flagged(m) && decay[m] > 0) begin
          decay[m] = decay[m] - 1;
        end

        if (!available) begin
          residency[m] = int'(active_cfg.module_cfg[m].residency);
        end else if (residency[m] > 0) begin
          residency[m] = residency[m] - 1;
        end

        withdrawn = !available && access_last[m] && !access[m];
        if (available) begin
          chatter_count[m] = 0;
        end else if (withdrawn && chatter_count[m] < 15) begin
          chatter_count[m] = chatter_count[m] + 1;
        end
        // A flag clear loses against a set condition of the same cycle. The
        // chatter flag is set only by a withdrawn demand, so neither a lowered
        // limit nor a clear sets it again while the count stays where it is.
        if (access_clear[m]) begin
          chatter_flag[m] = 1'b0;
          stuck_flag[m]   = 1'b0;
        end
        limit = int'(active_cfg.global_cfg.chatter_limit);
        if (withdrawn && limit != 0 && chatter_count[m] >= limit) chatter_flag[m] = 1'b1;

        if (!access[m]) begin
          stuck_count[m] = 0;
        end else if (stuck_tick && stuck_count[m] < (1 << StuckLimitWidth) - 1) begin
          stuck_count[m] = stuck_count[m] + 1;
        end
        limit = int'(active_cfg.global_cfg.stuck_limit);
        if (access[m] && limit != 0 && stuck_count[m] >= limit) stuck_flag[m] = 1'b1;

        if (!access[m]) begin
          run_length[m] = 0;
        end else if (run_length[m] < 3) begin
          run_length[m] = run_length[m] + 1;
        end
        access_last[m] = access[m];

        // A hint high for more than 256 cycles is masked from the next cycle on.
        if (!hint[m]) begin
          hint_run[m] = 0;
        end else if (hint_run[m] < 257) begin
          hint_run[m] = hint_run[m] + 1;
        end
        if (hint_clear[m]) hint_flag[m] = 1'b0;
        if (preempt_en && hint_run[m] >= 257) hint_flag[m] = 1'b1;
      end

      // Registers
      for (int unsigned m = 0; m < MaxModules; m++) begin
        state[m]        = next_state[m];
        settle_count[m] = next_settle[m];
        wake_latch[m]   = next_latch[m];
        if (sequencer[m] != null) sequencer[m].commit();
      end
      pair_reload = pair_reload_mask();
      adm.set_reload(pair_reload);
      req = next_req;
      cycle++;
    endfunction

  endclass

endpackage
