// ============================================================================
// bdt_formal_queue.sv : sum trees of one domain queue on free inputs
// ============================================================================

module bdt_formal_queue
  import bdt_pkg::*;
#(
  parameter int unsigned CHECK = 0
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  domain_cfg_t                    cfg_i,
  input  logic        [FormalEntries-1:0] candidate_i,
  input  request_t    [FormalEntries-1:0] req_i,
  input  logic        [FormalEntries-1:0] in_flight_i,
  input  logic        [FormalEntries-1:0] shared_i,
  input  logic        [FormalEntries-1:0] urgent_i,
  input  logic                           frozen_i,
  input  logic                           fallback_i,
  input  logic                           hold_i,
  input  sum_t                           max_suffix_i,
  input  sum_t                           min_suffix_i,
  input  logic        [FormalEntries-1:0] granted_i,
  input  logic        [FormalEntries-1:0] bypass_i
);

  localparam int unsigned NumEntries = FormalEntries;

  // ==========================================================================
  // Queue
  // ==========================================================================

  // Every input and every register is free, so the sums proved equal here
  // are equal in each queue of the engine, whatever drives it.
  bdt_adm_queue #(
    .NUM_ENTRIES (NumEntries)
  ) u_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg_i),
    .candidate_i  (candidate_i),
    .req_i        (req_i),
    .in_flight_i  (in_flight_i),
    .shared_i     (shared_i),
    .urgent_i     (urgent_i),
    .frozen_i     (frozen_i),
    .fallback_i   (fallback_i),
    .hold_i       (hold_i),
    .max_suffix_i (max_suffix_i),
    .min_suffix_i (min_suffix_i),
    .granted_i    (granted_i),
    .bypass_i     (bypass_i),
    .accept_o     (),
    .step_pair_o  (),
    .step_o       (),
    .urgent_o     (),
    .requested_o  (),
    .accepted_o   (),
    .denied_o     ()
  );

  // ==========================================================================
  // Plain sums of the same operands
  // ==========================================================================

  logic [NumEntries-1:0][NumEntries-1:0] ahead_of;
  sum_t [NumEntries-1:0]                 upper_step;
  sum_t [NumEntries-1:0]                 lower_step;
  sum_t [NumEntries-1:0]                 weight;
  dir_e [NumEntries-1:0]                 accept_dir_q;
  sum_t [NumEntries-1:0][1:0]            upper_pair;
  sum_t [NumEntries-1:0][1:0]            lower_pair;
  sum_t [1:0]                            step_pair;

  assign ahead_of     = u_queue.ahead_of;
  assign accept_dir_q = u_queue.accept_dir_q;
  assign upper_pair   = u_queue.upper_pair;
  assign lower_pair   = u_queue.lower_pair;
  assign step_pair    = u_queue.step_pair;

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry
    assign upper_step[e] = sum_t'(u_queue.upper_step[e]);
    assign lower_step[e] = sum_t'(u_queue.lower_step[e]);
    assign weight[e]     = sum_t'(cfg_i.entry[e].weight);
  end

  sum_t [NumEntries-1:0] upper_prefix;
  sum_t [NumEntries-1:0] lower_prefix;
  sum_t                  step_plain;

  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      upper_prefix[i] = '0;
      lower_prefix[i] = '0;
      for (int unsigned j = 0; j < NumEntries; j++) begin
        upper_prefix[i] = upper_prefix[i] + (ahead_of[i][j] ? upper_step[j] : '0);
        lower_prefix[i] = lower_prefix[i] + (ahead_of[i][j] ? lower_step[j] : '0);
      end
    end
    step_plain = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      step_plain = step_plain + (!granted_i[e]              ? '0
                               : accept_dir_q[e] == DirOn ? weight[e]
                               :                            -weight[e]);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // One tree per task: CHECK 0 to 5 are the upper scan sums, 6 to 11 the
  // lower ones and 12 the step. The solvers prove one tree in seconds but
  // stall on a conjunction of them.
  always @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      if (CHECK == i) assert (upper_pair[i][0] + upper_pair[i][1] == upper_prefix[i]);
      if (CHECK == NumEntries + i) assert (lower_pair[i][0] + lower_pair[i][1] == lower_prefix[i]);
    end
    if (CHECK == 2 * NumEntries) assert (step_pair[0] + step_pair[1] == step_plain);
  end

endmodule
