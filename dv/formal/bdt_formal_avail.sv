// ============================================================================
// bdt_formal_avail.sv : clock-enable edges on free grants
// ============================================================================

module bdt_formal_avail
  import bdt_pkg::*;
  import bdt_formal_pkg::*;
#(
  // Hold the grants to the rules that requests_grant proves of the engine,
  // and the count input to the range of a commit
  parameter bit ENGINE_RULES = 1'b1,
  parameter bit COUNT_RANGE  = 1'b1,
  parameter bit COVER        = 1'b0
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  module_cfg_t [FormalModules-1:0] module_cfg_i,
  input  logic        [FormalModules-1:0] demand_i,
  input  logic        [FormalModules-1:0] idle_i,
  input  logic        [FormalModules-1:0] hint_i,
  input  logic        [FormalModules-1:0] grant_i,
  input  logic        [FormalModules-1:0] grant_on_i,
  input  logic        [FormalModules-1:0] in_flight_i,
  input  sub_count_t                      sub_count_i,
  input  prog_weights_t                   weight_i,
  input  prog_enables_t                   enable_i
);

  localparam int unsigned NumModules    = FormalModules;
  localparam int unsigned ProgModule    = FormalProgModule;
  localparam int unsigned ProgCount     = FormalProgCount;
  localparam int unsigned PositionWidth = 4;
  localparam bit          Ruled         = ENGINE_RULES && COUNT_RANGE;

  localparam progressive_map_t  ProgressiveMap = formal_progressive_map(1'b1);
  localparam sub_count_array_t  ResetCount     = progressive_counts(ProgressiveMap);

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Reset is low in the first cycle and free afterwards. Every other input,
  // the configuration included, is free in every cycle, which covers any
  // commit swap at the top level.
  logic first_q = 1'b1;
  logic rst_n;

  always @(posedge clk_i) first_q <= 1'b0;

  assign rst_n = !first_q && rst_ni;

  // ==========================================================================
  // Availability interface
  // ==========================================================================

  request_t        [NumModules-1:0]         req;
  logic            [NumModules-1:0]         module_off;
  logic            [NumModules-1:0]         clk_en;
  logic            [NumModules-1:0]         available;
  logic            [0:0][MaxSubEntries-1:0] sub_clk_en;
  prog_effective_t [0:0]                    effective;
  logic            [NumModules-1:0]         pair_changed;

  bdt_avail #(
    .NUM_MODULES     (NumModules),
    .NUM_PROGRESSIVE (1),
    .PROGRESSIVE_MAP (ProgressiveMap),
    .RESET_COUNT     (ResetCount)
  ) u_avail (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .module_cfg_i   (module_cfg_i),
    .demand_i       (demand_i),
    .hint_i         (hint_i),
    .idle_i         (idle_i),
    .grant_i        (grant_i),
    .grant_on_i     (grant_on_i),
    .in_flight_i    (in_flight_i),
    .sub_count_i    (sub_count_i),
    .weight_i       (weight_i),
    .enable_i       (enable_i),
    .req_o          (req),
    .module_off_o   (module_off),
    .clk_en_o       (clk_en),
    .available_o    (available),
    .sub_clk_en_o   (sub_clk_en),
    .effective_o    (effective),
    .pair_changed_o (pair_changed)
  );

  // ==========================================================================
  // Previous-cycle observations
  // ==========================================================================

  logic     [NumModules-1:0]    bypass;
  request_t [NumModules-1:0]    req_q;
  logic     [NumModules-1:0]    in_flight_q;
  logic     [NumModules-1:0]    bypass_q;
  logic     [NumModules-1:0]    grant_up_q;
  logic     [NumModules-1:0]    grant_down_q;
  logic     [NumModules-1:0]    clk_en_q;
  logic     [MaxSubEntries-1:0] sub_clk_en_q;

  always_comb begin
    for (int unsigned m = 0; m < NumModules; m++) begin
      bypass[m] = hint_i[m] && module_off[m] && !req[m].valid && !in_flight_i[m];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_q        <= '0;
      in_flight_q  <= '0;
      bypass_q     <= '0;
      grant_up_q   <= '0;
      grant_down_q <= '0;
      clk_en_q     <= '0;
      sub_clk_en_q <= '0;
    end else begin
      req_q        <= req;
      in_flight_q  <= in_flight_i;
      bypass_q     <= bypass;
      grant_up_q   <= grant_i & grant_on_i;
      grant_down_q <= grant_i & ~grant_on_i;
      clk_en_q     <= clk_en;
      sub_clk_en_q <= sub_clk_en[0];
    end
  end

  // ==========================================================================
  // Engine rules
  // ==========================================================================

  // What the engine guarantees at its ports, asserted for every module by
  // requests_grant in the full harness: a grant goes only to an in-flight
  // module, no module is in flight two cycles running, and a grant follows
  // the registered request of the cycle before in its direction, or for ON
  // a bypass acceptance. The count input lies in 1 to the wired count,
  // which count_range asserts of the register unit.
  always @(posedge clk_i) begin
    if (rst_n && ENGINE_RULES) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        assume (!grant_i[m] || in_flight_i[m]);
        assume (!(in_flight_i[m] && in_flight_q[m]));
        assume (!grant_i[m]
                || (req_q[m].valid && req_q[m].dir == dir_e'(grant_on_i[m]))
                || (grant_on_i[m] && bypass_q[m]));
      end
    end
    if (rst_n && COUNT_RANGE) begin
      assume (sub_count_i >= sub_count_t'(1));
      assume (sub_count_i <= sub_count_t'(ProgCount));
    end
  end

  // ==========================================================================
  // Effective count and sequence position
  // ==========================================================================

  // The count is taken from the input at rest or idle on, and a load while
  // idle on also moves the position to the new count. Otherwise the
  // position counts ON grants less OFF grants.
  logic                     at_rest;
  logic                     idle_on;
  sub_count_t               count_q;
  logic [PositionWidth-1:0] position_q;
  logic [PositionWidth-1:0] last;

  assign at_rest = module_off[ProgModule] && !req[ProgModule].valid
                && !in_flight_i[ProgModule] && !hint_i[ProgModule];
  assign idle_on = available[ProgModule] && !req[ProgModule].valid && !in_flight_i[ProgModule];
  assign last    = PositionWidth'(count_q) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= ResetCount[0];
      position_q <= '0;
    end else begin
      if (at_rest || idle_on) begin
        count_q <= sub_count_i;
      end
      if (idle_on) begin
        position_q <= PositionWidth'(sub_count_i);
      end else if (grant_i[ProgModule] && grant_on_i[ProgModule]) begin
        position_q <= position_q + 1'b1;
      end else if (grant_i[ProgModule]) begin
        position_q <= position_q - 1'b1;
      end
    end
  end

  // Step that switches each sub-clock: step k for sub-clock k below
  // count - 1, the last step for every wired sub-clock above
  logic [MaxSubEntries-1:0][PositionWidth-1:0] step_of;
  logic [MaxSubEntries-1:0]                    wired;
  logic [MaxSubEntries-1:0]                    sub_expected;
  logic [PositionWidth-1:0]                    position_before_q;
  logic [MaxSubEntries-1:0][PositionWidth-1:0] step_before_q;

  always_comb begin
    for (int unsigned k = 0; k < MaxSubEntries; k++) begin
      wired[k]        = k < ProgCount;
      step_of[k]      = (PositionWidth'(k) < last) ? PositionWidth'(k) : last;
      sub_expected[k] = wired[k] && (PositionWidth'(k) < last ? position_q > PositionWidth'(k)
                                                              : position_q == PositionWidth'(count_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      position_before_q <= '0;
      step_before_q     <= '0;
    end else begin
      position_before_q <= position_q;
      step_before_q     <= step_of;
    end
  end

  // ==========================================================================
  // Edges
  // ==========================================================================

  logic [MaxSubEntries-1:0] sub_rise;
  logic [MaxSubEntries-1:0] sub_fall;
  logic [MaxSubEntries-1:0] sub_on_step;
  logic [MaxSubEntries-1:0] sub_off_step;
  logic [NumModules-1:0]    rise;
  logic [NumModules-1:0]    fall;

  assign sub_rise = sub_clk_en[0] & ~sub_clk_en_q;
  assign sub_fall = ~sub_clk_en[0] & sub_clk_en_q;

  // An ON grant at position p switches the sub-clocks of step p, and an OFF
  // grant those of step p - 1.
  always_comb begin
    for (int unsigned k = 0; k < MaxSubEntries; k++) begin
      sub_on_step[k]  = wired[k] && grant_up_q[ProgModule]
                     && step_before_q[k] == position_before_q;
      sub_off_step[k] = wired[k] && grant_down_q[ProgModule]
                     && step_before_q[k] + 1'b1 == position_before_q;
    end
    for (int unsigned m = 0; m < NumModules; m++) begin
      rise[m] = (m == ProgModule) ? sub_rise != '0 : clk_en[m] && !clk_en_q[m];
      fall[m] = (m == ProgModule) ? sub_fall != '0 : !clk_en[m] && clk_en_q[m];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Without the engine rules only the direction of the single-entry modules
  // is asserted, because a free OFF grant to an ON progressive module steps
  // its sequencer down and the next idle-on load raises the sub-clock again.
  always @(posedge clk_i) begin
    if (rst_n && !COVER) begin
      for (int unsigned m = 0; m < NumModules; m++) begin
        if (m != ProgModule || Ruled) begin
          assert (!rise[m] || grant_up_q[m]);
          assert (!fall[m] || grant_down_q[m]);
        end
        if (ENGINE_RULES && (m != ProgModule || COUNT_RANGE)) begin
          assert (!grant_up_q[m] || rise[m]);
          assert (!grant_down_q[m] || fall[m]);
        end
      end

      if (Ruled) begin
        // Every sub-clock edge is exactly the step of the grant before it.
        assert (sub_rise == sub_on_step);
        assert (sub_fall == sub_off_step);

        // The sub-clocks are the position as a thermometer within the count.
        assert (sub_clk_en[0] == sub_expected);
        assert (clk_en[ProgModule] == sub_clk_en[0][0]);
        assert (count_q >= sub_count_t'(1) && count_q <= sub_count_t'(ProgCount));
        assert (position_q <= PositionWidth'(count_q));
        assert (!(grant_i[ProgModule] && grant_on_i[ProgModule])
                || position_q < PositionWidth'(count_q));
        assert (!(grant_i[ProgModule] && !grant_on_i[ProgModule]) || position_q != '0);

        // A load while idle on leaves the position unless the count changes.
        assert (!idle_on || position_q == PositionWidth'(count_q));

        // The count and the pair are those of the model.
        assert (effective[0].count == count_q);
      end
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================

  // Direction of the progressive module's last grant, for the reversals
  logic last_up_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n)                   last_up_q <= 1'b0;
    else if (grant_i[ProgModule]) last_up_q <= grant_on_i[ProgModule];
  end

  always @(posedge clk_i) begin
    if (rst_n && COVER) begin
      cover (available[ProgModule] && count_q == sub_count_t'(ProgCount));
      cover (available[ProgModule] && count_q == sub_count_t'(1));
      cover (sub_rise == 8'b0000_0110);
      cover (sub_rise == 8'b0000_0111);
      cover (sub_fall == 8'b0000_0110);
      cover (idle_on && sub_count_i != count_q);
      cover (grant_i[ProgModule] && !grant_on_i[ProgModule] && last_up_q
             && position_q < PositionWidth'(count_q));
      cover (grant_i[ProgModule] && grant_on_i[ProgModule] && !last_up_q && position_q != '0);
      cover (grant_i[ProgModule] && grant_on_i[ProgModule] && bypass_q[ProgModule]);
      cover (rise[0] && clk_en[1] && fall[2]);
    end
  end

endmodule
