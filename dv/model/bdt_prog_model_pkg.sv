// ============================================================================
// bdt_prog_model_pkg.sv : cycle model of one progressive module
// ============================================================================

package bdt_prog_model_pkg;

  import bdt_pkg::*;

  // ==========================================================================
  // Progressive module
  // ==========================================================================

  // Gating state, sequence position, effective pair, settle count and wake latch
  // of one module that steps per sub-entry. The wired count is the number of
  // sub-clocks of its row; the effective count is the number of steps of a walk,
  // and its last step switches every upper sub-clock. A count of 1 reduces to a
  // module that gates whole. The effective enables and weights, one per domain
  // slot, are loaded with the count and charged to every step.
  class bdt_prog_model;

    int unsigned module_id;
    int unsigned wired_count;

    // Count, enables, weights and qualified hint of the current cycle; the
    // count, enables and weights come from the active configuration
    int unsigned count_input;
    bit          enable_input [MaxModuleDomains];
    int unsigned weight_input [MaxModuleDomains];
    bit          hint_input;

    // Registered state
    gate_state_e state;
    int unsigned position;
    int unsigned sub_count;
    bit          enable [MaxModuleDomains];
    int unsigned weight [MaxModuleDomains];
    int unsigned settle_count;
    bit          wake_latch;
    // The pair changed at the end of the last cycle
    bit          pair_changed;
    // Enables before the last load, for the queue reload
    bit          enable_last [MaxModuleDomains];

    // Next state of the last evaluated cycle
    gate_state_e next_state;
    int unsigned next_position;
    int unsigned next_count;
    bit          next_enable [MaxModuleDomains];
    int unsigned next_weight [MaxModuleDomains];
    int unsigned next_settle;
    bit          next_latch;
    request_t    next_req;
    bit          at_rest;
    bit          idle_on;

    // Steps seen since reset, for tests
    int unsigned on_steps;
    int unsigned off_steps;
    int unsigned reversals_up;
    int unsigned reversals_down;
    int unsigned count_loads;

    int unsigned errors;
    string       first_error;

    function new(input int unsigned module_id, input int unsigned wired_count);
      this.module_id   = module_id;
      this.wired_count = wired_count;
      count_input      = wired_count;
      hint_input       = 1'b0;
      for (int unsigned k = 0; k < MaxModuleDomains; k++) begin
        weight_input[k] = 0;
        enable_input[k] = 1'b0;
      end
      errors           = 0;
      first_error    = "";
      reset();
    endfunction

    // The pair after reset is that of the reset set, given by the caller.
    function void reset();
      state          = GateOff;
      position       = 0;
      sub_count      = wired_count;
      next_count     = wired_count;
      pair_changed   = 1'b0;
      for (int unsigned k = 0; k < MaxModuleDomains; k++) begin
        weight[k]      = 0;
        next_weight[k] = 0;
        enable[k]      = 1'b0;
        next_enable[k] = 1'b0;
        enable_last[k] = 1'b0;
      end
      at_rest        = 1'b1;
      idle_on        = 1'b0;
      count_loads    = 0;
      settle_count   = 0;
      wake_latch     = 1'b0;
      next_state     = GateOff;
      next_position  = 0;
      next_settle    = 0;
      next_latch     = 1'b0;
      next_req       = '0;
      on_steps       = 0;
      off_steps      = 0;
      reversals_up   = 0;
      reversals_down = 0;
    endfunction

    function void note_error(input string text);
      if (errors == 0) first_error = text;
      errors++;
    endfunction

    // ========================================================================
    // Registered outputs of the current cycle
    // ========================================================================

    function bit clk_en();
      return position != 0;
    endfunction

    function bit available();
      return state == GateOn;
    endfunction

    // Steps below the last switch one sub-clock each; the last step switches the
    // sub-clocks from count - 1 to the wired count together.
    function logic [MaxSubEntries-1:0] sub_clk_en();
      logic [MaxSubEntries-1:0] value;
      value = '0;
      for (int unsigned k = 0; k < MaxSubEntries; k++) begin
        if (k >= wired_count) continue;
        if (k + 1 < sub_count) value[k] = (position > k);
        else value[k] = (position == sub_count) && (position != 0);
      end
      return value;
    endfunction

    // ========================================================================
    // One cycle
    // ========================================================================

    // Evaluates cycle t from the registered state, req(t), the in-flight bit and
    // the S2 grant of t, wake(t) and idle(t). The result is written by commit().
    function request_t evaluate(input longint      cycle,
                                input bit          grant,
                                input bit          grant_on,
                                input bit          in_flight,
                                input request_t    req,
                                input bit          wake,
                                input bit          idle,
                                input int unsigned settle_field);
      bit park;
      bit on_grant;
      bit off_grant;
      bit off_registered;

      park           = idle && !wake;
      on_grant       = grant && grant_on;
      off_grant      = grant && !grant_on;
      off_registered = req.valid && (req.dir == DirOff);

      next_state    = state;
      next_position = position;
      next_count    = sub_count;
      next_enable   = enable;
      next_weight   = weight;
      next_settle   = settle_count;
      next_latch    = wake_latch;

      // Effective pair, loaded at rest or idle on: no cycle that S1 or the
      // bypass could accept the module in
      if (count_input < 1 || count_input > wired_count) begin
        note_error($sformatf("cycle %0d: count input %0d of module %0d outside 1 to %0d", cycle,
                             count_input, module_id, wired_count));
      end
      at_rest = (state == GateOff) && !req.valid && !in_flight && !hint_input;
      idle_on = (state == GateOn) && !req.valid && !in_flight;
      if ((at_rest || idle_on) && count_input >= 1 && count_input <= wired_count) begin
        if (count_input != sub_count) count_loads++;
        next_count  = count_input;
        next_enable = enable_input;
        next_weight = weight_input;
      end

      // Grants that the admission engine may give
      if (on_grant && !(state == GateOff || (state == GateWaking && position < sub_count))) begin
        note_error($sformatf("cycle %0d: ON grant of module %0d in state %s at position %0d",
                             cycle, module_id, state.name(), position));
      end
      if (off_grant && state != GateParking) begin
        note_error($sformatf("cycle %0d: OFF grant of module %0d in state %s at position %0d",
                             cycle, module_id, state.name(), position));
      end

      // Gating state and position
      unique case (state)
        GateOff: begin
          if (on_grant) begin
            next_state    = GateWaking;
            next_position = 1;
          end
        end
        GateWaking: begin
          if (on_grant) begin
            next_position = position + 1;
          end else if (position >= sub_count) begin
            if (settle_count <= 1) begin
              next_state  = GateOn;
              next_settle = 0;
            end else begin
              next_settle = settle_count - 1;
            end
          end else if (park && !req.valid && !in_flight) begin
            next_state = GateParking;
            reversals_down++;
          end
        end
        GateOn: begin
          if (park) next_state = GateParking;
          next_position = next_count;
        end
        GateParking: begin
          if (off_grant) begin
            next_position = position - 1;
            if (next_position == 0) next_state = GateOff;
          end else if ((wake || wake_latch) && !off_registered && !in_flight) begin
            if (position >= sub_count) begin
              next_state = GateOn;
            end else begin
              next_state = GateWaking;
              reversals_up++;
            end
          end
        end
        default: ;
      endcase

      // The grant that completes the walk up starts the settle count.
      if (on_grant && next_position == sub_count) begin
        next_settle = (settle_field == 0) ? 1 : settle_field;
      end
      if (on_grant) on_steps++;
      if (off_grant) off_steps++;

      // Wake latch
      if (next_state == GateWaking || next_state == GateOn) begin
        next_latch = 1'b0;
      end else if (wake) begin
        next_latch = 1'b1;
      end

      // Next request
      next_req = '0;
      if (next_state == GateOff && next_latch) begin
        next_req = '{valid: 1'b1, dir: DirOn};
      end else if (next_state == GateWaking && next_position < sub_count && !on_grant && !park) begin
        next_req = '{valid: 1'b1, dir: DirOn};
      end else if (state == GateParking && next_state == GateParking && !next_latch &&
                   !off_grant) begin
        next_req = '{valid: 1'b1, dir: DirOff};
      end
      return next_req;
    endfunction

    function void commit();
      state        = next_state;
      position     = next_position;
      pair_changed = (next_count != sub_count);
      sub_count    = next_count;
      for (int unsigned k = 0; k < MaxModuleDomains; k++) begin
        if (next_weight[k] != weight[k] || next_enable[k] != enable[k]) pair_changed = 1'b1;
        enable_last[k] = enable[k];
        weight[k]      = next_weight[k];
        enable[k]      = next_enable[k];
      end
      settle_count = next_settle;
      wake_latch   = next_latch;
    endfunction

  endclass

endpackage
