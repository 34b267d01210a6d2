// ============================================================================
// bdt_telemetry.sv : per-domain denial, throttle and ramp counters
// ============================================================================

module bdt_telemetry
  import bdt_pkg::*;
#(
  parameter int unsigned NUM_DOMAINS = MaxDomains,
  parameter int unsigned COUNT_WIDTH = ApbDataWidth
) (
  input  logic                                          clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                          rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic      [NUM_DOMAINS-1:0][EntryIdWidth:0]   denied_i,
  input  sum_t      [NUM_DOMAINS-1:0]                   step_upper_i,
  input  sum_t      [NUM_DOMAINS-1:0]                   step_lower_i,
  input  throttle_e [NUM_DOMAINS-1:0]                   throttle_i,
  input  logic                                          clear_i,
  output logic      [NUM_DOMAINS-1:0][ COUNT_WIDTH-1:0] denied_count_o,
  output logic      [NUM_DOMAINS-1:0][ COUNT_WIDTH-1:0] throttle_count_o,
  output logic      [NUM_DOMAINS-1:0][ SumWidth-1:0]    ramp_up_o,
  output logic      [NUM_DOMAINS-1:0][ SumWidth-1:0]    ramp_down_o
);

  `include "bdt_assert.svh"

  `BDT_ASSERT_INIT(CountHoldsDenials, COUNT_WIDTH >= EntryIdWidth + 1)
  `BDT_ASSERT_INIT(CountFitsWord, COUNT_WIDTH <= ApbDataWidth)

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic [COUNT_WIDTH-1:0]  count_t;
  typedef logic [EntryIdWidth:0]   denied_t;
  // Magnitude of a step; -2**(SumWidth-1) needs every bit
  typedef logic [SumWidth-1:0]     ramp_t;

  localparam count_t CountFull = '1;

  function automatic count_t saturating_add(input count_t count, input denied_t amount);
    logic [COUNT_WIDTH:0] sum;
    sum = {1'b0, count} + (COUNT_WIDTH + 1)'(amount);
    return sum[COUNT_WIDTH] ? CountFull : sum[COUNT_WIDTH-1:0];
  endfunction

  // ==========================================================================
  // Input registers
  // ==========================================================================

  // Steps come late in the admission cycle, so each event is registered
  // before it reaches a counter and lands one cycle later. The admission
  // queues register their denied entries themselves, so denied counts
  // arrive a cycle after their scan and go straight to the counters.
  sum_t    [NUM_DOMAINS-1:0] step_upper_q;
  sum_t    [NUM_DOMAINS-1:0] step_lower_q;
  logic    [NUM_DOMAINS-1:0] throttled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_upper_q <= '0;
      step_lower_q <= '0;
      throttled_q  <= '0;
    end else begin
      step_upper_q <= step_upper_i;
      step_lower_q <= step_lower_i;
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        throttled_q[d] <= throttle_i[d] != ThrottleNone;
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  count_t [NUM_DOMAINS-1:0] denied_count_d, denied_count_q;
  count_t [NUM_DOMAINS-1:0] throttle_count_d, throttle_count_q;
  ramp_t  [NUM_DOMAINS-1:0] ramp_up_d, ramp_up_q;
  ramp_t  [NUM_DOMAINS-1:0] ramp_down_d, ramp_down_q;

  always_comb begin
    ramp_t rise;
    ramp_t fall;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      rise = step_upper_q[d][SumWidth-1] ? '0 : ramp_t'(step_upper_q[d]);
      fall = step_lower_q[d][SumWidth-1] ? ramp_t'(-step_lower_q[d]) : '0;

      denied_count_d[d]   = saturating_add(denied_count_q[d], denied_i[d]);
      throttle_count_d[d] = saturating_add(throttle_count_q[d], denied_t'(throttled_q[d]));
      ramp_up_d[d]        = (rise > ramp_up_q[d]) ? rise : ramp_up_q[d];
      ramp_down_d[d]      = (fall > ramp_down_q[d]) ? fall : ramp_down_q[d];

      if (clear_i) begin
        denied_count_d[d]   = '0;
        throttle_count_d[d] = '0;
        ramp_up_d[d]        = '0;
        ramp_down_d[d]      = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      denied_count_q   <= '0;
      throttle_count_q <= '0;
      ramp_up_q        <= '0;
      ramp_down_q      <= '0;
    end else begin
      denied_count_q   <= denied_count_d;
      throttle_count_q <= throttle_count_d;
      ramp_up_q        <= ramp_up_d;
      ramp_down_q      <= ramp_down_d;
    end
  end

  assign denied_count_o   = denied_count_q;
  assign throttle_count_o = throttle_count_q;
  assign ramp_up_o        = ramp_up_q;
  assign ramp_down_o      = ramp_down_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_check
    `BDT_ASSERT(DeniedNeverFalls, !$past(clear_i) |-> denied_count_q[d] >= $past(denied_count_q[d]))
    `BDT_ASSERT(ThrottleNeverFalls,
                !$past(clear_i) |-> throttle_count_q[d] >= $past(throttle_count_q[d]))
    `BDT_ASSERT(RampUpNeverFalls, !$past(clear_i) |-> ramp_up_q[d] >= $past(ramp_up_q[d]))
    `BDT_ASSERT(RampDownNeverFalls, !$past(clear_i) |-> ramp_down_q[d] >= $past(ramp_down_q[d]))
    `BDT_ASSERT(ClearEmptiesCounters, $past(clear_i) |-> denied_count_q[d] == '0
                                                      && throttle_count_q[d] == '0
                                                      && ramp_up_q[d] == '0
                                                      && ramp_down_q[d] == '0)
  end

endmodule
