// ============================================================================
// bdt_gate_fsm.sv : gating state and request register of one module
// ============================================================================

module bdt_gate_fsm
  import bdt_pkg::*;
(
  input  logic        clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // Only the settle field is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  module_cfg_t cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        demand_i,
  input  logic        hint_i,
  input  logic        idle_i,
  input  logic        grant_i,
  input  logic        grant_on_i,
  input  logic        in_flight_i,
  // Sequence position, tied high for a module that gates as one entry
  input  logic        full_i,
  input  logic        last_i,
  input  logic        completes_i,
  output request_t    req_o,
  output logic        module_off_o,
  output logic        clk_en_o,
  output logic        available_o
);

  `include "bdt_assert.svh"

  typedef logic [$bits(cfg_i.settle)-1:0] settle_t;

  gate_state_e state_d, state_q;
  settle_t settle_d, settle_q;
  logic latch_d, latch_q;
  request_t req_d, req_q;
  logic clk_en_d, clk_en_q;
  logic available_d, available_q;

  settle_t settle_load;
  logic wake;
  logic park;
  logic grant_on;
  logic grant_off;
  logic on_registered;
  logic off_registered;
  logic next_idle;

  assign settle_load    = (cfg_i.settle == '0) ? settle_t'(1) : cfg_i.settle;
  assign wake           = demand_i || hint_i;
  assign park           = idle_i && !wake;
  assign grant_on       = grant_i && grant_on_i;
  assign grant_off      = grant_i && !grant_on_i;
  assign on_registered  = req_q.valid && (req_q.dir == DirOn);
  assign off_registered = req_q.valid && (req_q.dir == DirOff);

  // ==========================================================================
  // Next state
  // ==========================================================================

  // A progressive module walks up in WAKING and down in PARKING. A reversal
  // waits until the step of the old direction is neither registered nor in
  // flight, so a grant never arrives against the walk.
  always_comb begin
    state_d  = state_q;
    settle_d = settle_q;
    unique case (state_q)
      GateOff: begin
        if (grant_on) begin
          state_d = GateWaking;
          if (completes_i) begin
            settle_d = settle_load;
          end
        end
      end
      GateWaking: begin
        if (full_i) begin
          if (settle_q <= settle_t'(1)) begin
            state_d  = GateOn;
            settle_d = '0;
          end else begin
            settle_d = settle_q - 1'b1;
          end
        end else if (grant_on) begin
          if (completes_i) begin
            settle_d = settle_load;
          end
        end else if (park && !on_registered && !in_flight_i) begin
          state_d = GateParking;
        end
      end
      GateOn: begin
        if (park) begin
          state_d = GateParking;
        end
      end
      GateParking: begin
        if (grant_off) begin
          if (last_i) begin
            state_d = GateOff;
          end
        end else if ((wake || latch_q) && !off_registered && !in_flight_i) begin
          state_d = full_i ? GateOn : GateWaking;
        end
      end
      default: begin
        state_d = GateOff;
      end
    endcase
  end

  // ==========================================================================
  // Wake latch and request formation
  // ==========================================================================

  assign next_idle = (state_d == GateOff) || (state_d == GateParking);
  assign latch_d   = next_idle && (latch_q || wake);

  // The OFF request waits one cycle in PARKING, so available is low for at
  // least three cycles before the clock stops. A step is never requested in
  // the cycle after a grant in its direction, so every step of a walk starts
  // at age 0.
  always_comb begin
    req_d = '0;
    if ((state_d == GateOff) && latch_d) begin
      req_d = '{valid: 1'b1, dir: DirOn};
    end else if ((state_d == GateWaking) && !full_i && !grant_on && !park) begin
      req_d = '{valid: 1'b1, dir: DirOn};
    end else if ((state_q == GateParking) && (state_d == GateParking) && !latch_d && !grant_off) begin
      req_d = '{valid: 1'b1, dir: DirOff};
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign clk_en_d     = (state_d != GateOff);
  assign available_d  = (state_d == GateOn);

  assign req_o        = req_q;
  assign module_off_o = (state_q == GateOff);
  assign clk_en_o     = clk_en_q;
  assign available_o  = available_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= GateOff;
      settle_q    <= '0;
      latch_q     <= 1'b0;
      req_q       <= '0;
      clk_en_q    <= 1'b0;
      available_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      settle_q    <= settle_d;
      latch_q     <= latch_d;
      req_q       <= req_d;
      clk_en_q    <= clk_en_d;
      available_q <= available_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Cycles every sub-entry has been on, for the settle check
  localparam int unsigned FullWidth = $bits(settle_t) + 1;

  logic     [FullWidth-1:0] full_cycles_q;
  settle_t                  settle_granted_q;
  request_t                 granted;

  assign granted = '{valid: 1'b1, dir: dir_e'(grant_on_i)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_cycles_q <= '0;
    end else if (!(clk_en_q && full_i)) begin
      full_cycles_q <= '0;
    end else if (full_cycles_q != '1) begin
      full_cycles_q <= full_cycles_q + 1'b1;
    end
  end

  // The settle check uses the count loaded at the grant, not the field. The
  // field can be rewritten while the module settles and does not change the
  // settle under way.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_granted_q <= '0;
    end else if (grant_on && completes_i) begin
      settle_granted_q <= settle_load;
    end
  end
`endif

  `BDT_ASSERT(LeaveOffOnlyOnGrant, state_q == GateOff && !grant_on |=> state_q == GateOff)
  `BDT_ASSERT(EnterOffOnlyOnGrant, state_q != GateOff && !grant_off |=> state_q != GateOff)
  `BDT_ASSERT(OnGrantOnlyWalkingUp,
              grant_on |-> state_q == GateOff || (state_q == GateWaking && !full_i))
  `BDT_ASSERT(OffGrantOnlyWhenParking, grant_off |-> state_q == GateParking)
  `BDT_ASSERT(GrantOnlyInFlight, grant_i |-> in_flight_i)
  `BDT_ASSERT(GrantMatchesRequest, grant_i |-> $past(hint_i) || ($past(req_q) == granted))
  `BDT_ASSERT(GrantedOnNotRequested, grant_on |=> !on_registered)
  `BDT_ASSERT(GrantedOffNotRequested, grant_off |=> !off_registered)
  `BDT_ASSERT(ReverseOnlyWhenQuiet,
              (state_q == GateWaking && state_d == GateParking)
              || (state_q == GateParking && state_d == GateWaking)
              |-> !req_q.valid && !in_flight_i)
  `BDT_ASSERT(ReturnOnOnlyWhenFull, state_d == GateOn |-> full_i)
  `BDT_ASSERT(AvailableNeedsClock, available_o |-> clk_en_o)
  `BDT_ASSERT(AvailableOnlyWhenFull, available_o |-> full_i)
  `BDT_ASSERT(AvailableAfterSettle,
              $rose(available_o) |-> full_cycles_q >= FullWidth'(settle_granted_q))
  `BDT_ASSERT(AvailableFallsBeforeClock,
              available_o |=> (clk_en_o && full_i) ##1 (clk_en_o && full_i) ##1 (clk_en_o && full_i))
  `BDT_ASSERT(SettleOnlyWhenFull,
              state_q == GateWaking |-> (settle_q != '0) == full_i)
  `BDT_ASSERT(LatchOnlyWhileIdle, latch_q |-> state_q == GateOff || state_q == GateParking)
  `BDT_ASSERT(OnRequestOnlyWalkingUp,
              req_q.valid && req_q.dir == DirOn
              |-> (state_q == GateOff && latch_q) || (state_q == GateWaking && !full_i))
  `BDT_ASSERT(OffRequestOnlyWhenParking,
              req_q.valid && req_q.dir == DirOff |-> state_q == GateParking && !latch_q)
  `BDT_ASSERT(OutputsFollowState,
              clk_en_o == (state_q != GateOff) && available_o == (state_q == GateOn))

  `BDT_COVER(WakeFromOff, state_q == GateOff && grant_on)
  `BDT_COVER(ParkingReturnsOn, state_q == GateParking && state_d == GateOn)
  `BDT_COVER(ParkingWakeLatched, state_q == GateParking && grant_off && latch_d)
  `BDT_COVER(WalkReversedDown, state_q == GateWaking && state_d == GateParking)
  `BDT_COVER(WalkReversedUp, state_q == GateParking && state_d == GateWaking)

endmodule
