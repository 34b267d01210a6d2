// ============================================================================
// bdt_adm_source_pkg.sv : gating states and request formation
// ============================================================================

package bdt_adm_source_pkg;

  import bdt_pkg::*;

  class bdt_adm_source;

    local int unsigned num_modules;

    gate_state_e       state      [MaxModules];
    int unsigned       settle_left[MaxModules];
    bit                wake_latch [MaxModules];
    request_t          req        [MaxModules];
    // settle field of each module
    int unsigned       settle     [MaxModules];

    string             errors[$];

    function new(int unsigned num_modules);
      this.num_modules = num_modules;
      for (int m = 0; m < MaxModules; m++) settle[m] = 4;
      reset();
    endfunction

    function void reset();
      for (int m = 0; m < MaxModules; m++) begin
        state[m]       = GateOff;
        settle_left[m] = 0;
        wake_latch[m]  = 1'b0;
        req[m]         = '0;
      end
    endfunction

    // ========================================================================
    // Registered outputs of cycle t
    // ========================================================================

    function logic [MaxModules-1:0] off_vector();
      logic [MaxModules-1:0] off = '0;
      for (int m = 0; m < int'(num_modules); m++) off[m] = state[m] == GateOff;
      return off;
    endfunction

    function request_t [MaxModules-1:0] request_vector();
      request_t [MaxModules-1:0] vector = '0;
      for (int m = 0; m < int'(num_modules); m++) vector[m] = req[m];
      return vector;
    endfunction

    function int unsigned pending_count();
      int unsigned count = 0;
      for (int m = 0; m < int'(num_modules); m++) if (req[m].valid) count++;
      return count;
    endfunction

    // ========================================================================
    // End of cycle t: next state, wake latch and request
    // ========================================================================

    function void clock(input int cycle, input logic [MaxModules-1:0] wake,
                        input logic [MaxModules-1:0] idle, input logic [MaxModules-1:0] grant,
                        input logic [MaxModules-1:0] grant_on,
                        input logic [MaxModules-1:0] in_flight);
      for (int m = 0; m < int'(num_modules); m++) begin
        gate_state_e next_state = state[m];
        bit          next_latch = wake_latch[m];

        // grants must match the state they act on
        if (grant[m]) begin
          if (state[m] == GateOff && !grant_on[m]) begin
            errors.push_back($sformatf("cycle %0d: module %0d granted OFF while OFF", cycle, m));
          end else if (state[m] == GateParking && grant_on[m]) begin
            errors.push_back($sformatf("cycle %0d: module %0d granted ON while PARKING", cycle, m));
          end else if (state[m] == GateWaking || state[m] == GateOn) begin
            errors.push_back($sformatf("cycle %0d: module %0d granted %s while %s", cycle, m,
                                       grant_on[m] ? "ON" : "OFF", state[m].name()));
          end
        end

        case (state[m])
          GateOff: begin
            if (grant[m] && grant_on[m]) begin
              next_state     = GateWaking;
              settle_left[m] = settle[m] == 0 ? 1 : settle[m];
            end
          end
          GateWaking: begin
            if (settle_left[m] <= 1) next_state = GateOn;
            else settle_left[m]--;
          end
          GateOn: begin
            if (idle[m] && !wake[m]) next_state = GateParking;
          end
          default: begin
            if (grant[m] && !grant_on[m]) begin
              next_state = GateOff;
            end else if ((wake[m] || wake_latch[m]) && !(req[m].valid && req[m].dir == DirOff) &&
                         !in_flight[m]) begin
              next_state = GateOn;
            end
          end
        endcase

        if (next_state == GateWaking || next_state == GateOn) next_latch = 1'b0;
        else if (wake[m]) next_latch = 1'b1;

        // the OFF request waits for the first cycle spent in PARKING
        if (next_state == GateOff && next_latch) req[m] = '{valid: 1'b1, dir: DirOn};
        else if (state[m] == GateParking && next_state == GateParking && !next_latch) begin
          req[m] = '{valid: 1'b1, dir: DirOff};
        end else begin
          req[m] = '0;
        end
        state[m]      = next_state;
        wake_latch[m] = next_latch;
      end
    endfunction

  endclass

endpackage
