// ============================================================================
// bdt_formal_gates.sv : availability proof on free grants
// ============================================================================

module bdt_formal_gates
  import bdt_pkg::*;
  import bdt_formal_pkg::*;
#(
  parameter bit PROGRESSIVE = 1'b1
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  module_cfg_t [FormalModules-1:0]     module_cfg_i,
  input  logic        [FormalModules-1:0]     demand_i,
  input  logic        [FormalModules-1:0]     idle_i,
  input  logic        [FormalModules-1:0]     hint_i,
  input  logic        [FormalModules-1:0]     grant_i,
  input  logic        [FormalModules-1:0]     grant_on_i,
  input  logic        [FormalModules-1:0]     in_flight_i
);

  localparam int unsigned NumModules = FormalModules;
  localparam int unsigned RiseWidth  = 7;
  localparam int unsigned ProgModule = FormalProgModule;
  localparam int unsigned ProgCount  = FormalProgCount;

  localparam logic [NumModules-1:0] Progressive = PROGRESSIVE ? NumModules'(1) << ProgModule : '0;

  // ==========================================================================
  // Free configuration
  // ==========================================================================

  // The engine is replaced by free grant, direction and in-flight inputs, a
  // superset of what it can drive, so a proof here holds for every module of
  // the full harness. The progressive module's grants are held to the rules
  // that the requests task proves of the engine.
  logic first_q = 1'b1;
  logic rst_n;

  always @(posedge clk_i) first_q <= 1'b0;

  assign rst_n = !first_q && rst_ni;

  module_cfg_t [NumModules-1:0] module_cfg;

  always @(posedge clk_i) module_cfg <= module_cfg_i;

  always @(posedge clk_i) begin
    if (!first_q) assume (module_cfg_i == module_cfg);
  end

  // ==========================================================================
  // Availability interface
  // ==========================================================================

  request_t [NumModules-1:0]         req;
  logic     [NumModules-1:0]         module_off;
  logic     [NumModules-1:0]         clk_en;
  logic     [NumModules-1:0]         available;
  logic     [0:0][MaxSubEntries-1:0] sub_clk_en;

  localparam progressive_map_t GatesMap = formal_progressive_map(PROGRESSIVE);

  bdt_avail #(
    .NUM_MODULES     (NumModules),
    .NUM_PROGRESSIVE (1),
    .PROGRESSIVE_MAP (GatesMap)
  ) u_avail (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .module_cfg_i (module_cfg),
    .demand_i     (demand_i),
    .hint_i       (hint_i),
    .idle_i       (idle_i),
    .grant_i      (grant_i),
    .grant_on_i   (grant_on_i),
    .in_flight_i  (in_flight_i),
    .sub_count_i  (GatesMap[0].sub_count),
    .weight_i     ('0),
    .enable_i     ('0),
    .req_o        (req),
    .module_off_o (module_off),
    .clk_en_o     (clk_en),
    .available_o  (available),
    .sub_clk_en_o (sub_clk_en)
  );

  // ==========================================================================
  // Grants of the progressive module
  // ==========================================================================

  // Requests task: a grant is in flight, in flight never lasts two cycles,
  // and a grant follows the request of the previous cycle in its direction
  // or a bypass acceptance.
  request_t req_q;
  logic     in_flight_q;
  logic     bypass_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_q       <= '0;
      in_flight_q <= 1'b0;
      bypass_q    <= 1'b0;
    end else begin
      req_q       <= req[ProgModule];
      in_flight_q <= in_flight_i[ProgModule];
      bypass_q    <= hint_i[ProgModule] && module_off[ProgModule] && !req[ProgModule].valid
                  && !in_flight_i[ProgModule];
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && PROGRESSIVE) begin
      assume (!grant_i[ProgModule] || in_flight_i[ProgModule]);
      assume (!(in_flight_i[ProgModule] && in_flight_q));
      assume (!grant_i[ProgModule]
              || (req_q.valid && req_q.dir == dir_e'(grant_on_i[ProgModule]))
              || (grant_on_i[ProgModule] && bypass_q));
    end
  end

  // ==========================================================================
  // Cycles since the clock, or the last sub-clock, rose
  // ==========================================================================

  logic [NumModules-1:0][RiseWidth-1:0] rise_age_q;
  logic [NumModules-1:0][5:0]           settle_time;
  logic [NumModules-1:0]                settled_clock;
  logic [MaxSubEntries-1:0]             wired;

  always_comb begin
    for (int unsigned k = 0; k < MaxSubEntries; k++) begin
      wired[k] = PROGRESSIVE && k < ProgCount;
    end
    for (int unsigned m = 0; m < NumModules; m++) begin
      settled_clock[m] = Progressive[m] ? sub_clk_en[0][ProgCount-1] : clk_en[m];
      settle_time[m]   = (module_cfg[m].settle == '0) ? 6'd1 : module_cfg[m].settle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rise_age_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        rise_age_q[m] <= !settled_clock[m] ? '0
                       : (&rise_age_q[m])  ? rise_age_q[m]
                       :                     rise_age_q[m] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Gating state and sequence position of each module, read through the
  // hierarchy for the induction invariants below
  gate_state_e [NumModules-1:0]      state;
  logic        [NumModules-1:0][5:0] settle_left;
  logic        [NumModules-1:0]      latch;
  logic        [NumModules-1:0]      full;

  for (genvar m = 0; m < NumModules; m++) begin : g_state
    assign state[m]       = u_avail.g_module[m].u_gate.state_q;
    assign settle_left[m] = u_avail.g_module[m].u_gate.settle_q;
    assign latch[m]       = u_avail.g_module[m].u_gate.latch_q;
    assign full[m]        = u_avail.g_module[m].full;
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        assert (!available[m] || clk_en[m]);
        assert (!available[m] || !Progressive[m] || (sub_clk_en[0] & wired) == wired);
        assert (!available[m] || rise_age_q[m] >= RiseWidth'(settle_time[m]));

        // Invariants: the settle count and the harness counter add up to the
        // settle time while waking with every sub-entry on, and every state
        // after it has settled.
        assert (clk_en[m] == (state[m] != GateOff));
        assert (available[m] == (state[m] == GateOn));
        assert (state[m] != GateWaking || !full[m]
                || (settle_left[m] != '0
                    && 8'(settle_left[m]) + 8'(rise_age_q[m]) == 8'(settle_time[m])));
        assert (!(state[m] inside {GateOn, GateParking}) || !full[m]
                || rise_age_q[m] >= RiseWidth'(settle_time[m]));
        assert (state[m] != GateOn || full[m]);
        assert (state[m] == GateWaking || settle_left[m] == '0);
      end

      // Invariants of the progressive module: the sub-clocks are the
      // position as a thermometer, OFF is position 0, and a request matches
      // the state that formed it.
      if (PROGRESSIVE) begin
        assert (sub_clk_en[0] inside {8'b0000_0000, 8'b0000_0001, 8'b0000_0011, 8'b0000_0111});
        assert (u_avail.g_module[ProgModule].g_sequenced.u_sequencer.count_q
                == sub_count_t'(ProgCount));
        assert (full[ProgModule] == sub_clk_en[0][ProgCount-1]);
        assert ((state[ProgModule] == GateOff) == (sub_clk_en[0] == '0));
        assert (clk_en[ProgModule] == sub_clk_en[0][0]);
        assert (state[ProgModule] != GateWaking || full[ProgModule]
                || (settle_left[ProgModule] == '0 && rise_age_q[ProgModule] == '0));
        assert (!(req[ProgModule].valid && req[ProgModule].dir == DirOn)
                || (state[ProgModule] == GateOff && latch[ProgModule])
                || (state[ProgModule] == GateWaking && !full[ProgModule]));
        assert (!(req[ProgModule].valid && req[ProgModule].dir == DirOff)
                || (state[ProgModule] == GateParking && !latch[ProgModule]));
      end else begin
        assert (sub_clk_en[0] == '0);
      end
    end
  end

endmodule
