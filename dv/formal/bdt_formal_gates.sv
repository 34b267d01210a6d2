// ============================================================================
// bdt_formal_gates.sv : availability proof on free grants
// ============================================================================

module bdt_formal_gates
  import bdt_pkg::*;
(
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

  // ==========================================================================
  // Free configuration
  // ==========================================================================

  // The engine is replaced by free grant, direction and in-flight inputs, a
  // superset of what it can drive, so a proof here holds for every module of
  // the full harness.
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

  bdt_avail #(
    .NUM_MODULES     (NumModules),
    .NUM_PROGRESSIVE (1),
    .PROGRESSIVE_MAP ('0)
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
    .req_o        (req),
    .module_off_o (module_off),
    .clk_en_o     (clk_en),
    .available_o  (available),
    .sub_clk_en_o (sub_clk_en)
  );

  // ==========================================================================
  // Cycles since the clock enable rose
  // ==========================================================================

  logic [NumModules-1:0][RiseWidth-1:0] rise_age_q;
  logic [NumModules-1:0][5:0]           settle_time;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rise_age_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        rise_age_q[m] <= !clk_en[m]       ? '0
                       : (&rise_age_q[m]) ? rise_age_q[m]
                       :                    rise_age_q[m] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      settle_time[m] = (module_cfg[m].settle == '0) ? 6'd1 : module_cfg[m].settle;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Gating state of each module, read through the hierarchy for the
  // induction invariants below
  gate_state_e [NumModules-1:0] state;
  logic        [NumModules-1:0][5:0] settle_left;

  for (genvar m = 0; m < NumModules; m++) begin : g_state
    assign state[m]       = u_avail.g_module[m].u_gate.state_q;
    assign settle_left[m] = u_avail.g_module[m].u_gate.settle_q;
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        assert (!available[m] || clk_en[m]);
        assert (!available[m] || rise_age_q[m] >= RiseWidth'(settle_time[m]));

        // Invariants: the settle count and the harness counter add up to the
        // settle time while waking, and every state after it has settled.
        assert (clk_en[m] == (state[m] != GateOff));
        assert (available[m] == (state[m] == GateOn));
        assert (state[m] != GateWaking
                || (settle_left[m] != '0
                    && 8'(settle_left[m]) + 8'(rise_age_q[m]) == 8'(settle_time[m])));
        assert (!(state[m] inside {GateOn, GateParking})
                || rise_age_q[m] >= RiseWidth'(settle_time[m]));
      end
    end
  end

endmodule
