// ============================================================================
// bdt_formal_queue_port.sv : port contract of one domain queue
// ============================================================================

module bdt_formal_queue_port
  import bdt_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  domain_cfg_t                     cfg_i,
  input  logic        [FormalEntries-1:0] candidate_i,
  input  request_t    [FormalEntries-1:0] req_i,
  input  logic        [FormalEntries-1:0] in_flight_i,
  input  logic        [FormalEntries-1:0] shared_i,
  input  logic        [FormalEntries-1:0] urgent_i,
  input  logic                            frozen_i,
  input  logic                            fallback_i,
  input  logic                            hold_i,
  input  sum_t                            max_suffix_i,
  input  sum_t                            min_suffix_i,
  input  logic        [FormalEntries-1:0] granted_i,
  input  logic        [FormalEntries-1:0] bypass_i
);

  localparam int unsigned NumEntries = FormalEntries;
  localparam int unsigned StepMax    = NumEntries * ((1 << WeightWidth) - 1);

  // ==========================================================================
  // Queue
  // ==========================================================================

  // Every input is free and only ports are read, so the contract holds for
  // each queue of the engine whatever its scan does inside.
  logic        [NumEntries-1:0] accept;
  sum_t        [           1:0] step_pair;
  sum_t                         step;
  logic                         urgent;
  logic                         requested;
  logic                         accepted;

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
    .accept_o     (accept),
    .step_pair_o  (step_pair),
    .step_o       (step),
    .urgent_o     (urgent),
    .requested_o  (requested),
    .accepted_o   (accepted),
    .denied_o     ()
  );

  // ==========================================================================
  // Inputs of the cycle before
  // ==========================================================================

  // The queue starts from a reset; from then on every register it holds is
  // a function of its inputs, so no internal name is needed.
  logic first_q = 1'b1;

  always @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  logic [NumEntries-1:0] requesting;
  logic [NumEntries-1:0] pending;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      requesting[e] = candidate_i[e] && req_i[e].valid;
      pending[e]    = requesting[e] && !in_flight_i[e];
    end
  end

  logic [NumEntries-1:0] allowed_q;
  logic [NumEntries-1:0] bypass_q;
  dir_e [NumEntries-1:0] dir_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allowed_q <= '0;
      bypass_q  <= '0;
      dir_q     <= {NumEntries{DirOff}};
    end else begin
      allowed_q <= pending | bypass_i;
      bypass_q  <= bypass_i;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        dir_q[e] <= bypass_i[e] ? DirOn : req_i[e].dir;
      end
    end
  end

  // ==========================================================================
  // Contract
  // ==========================================================================

  // Signed sum of the granted weights, each in the direction it was accepted
  sum_t step_plain;

  always_comb begin
    sum_t weight;
    step_plain = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      weight     = sum_t'(cfg_i.entry[e].weight);
      step_plain = step_plain + (!granted_i[e]      ? '0
                                : dir_q[e] == DirOn ? weight
                                :                     -weight);
    end
  end

  always_comb begin
    if (!first_q) begin
      assert ((accept & ~allowed_q) == '0);
      assert ((bypass_q & ~accept) == '0);
      assert (requested == (requesting != '0));
      assert (accepted == (accept != '0));
      assert (urgent == ((candidate_i & urgent_i) != '0));
      assert (step_pair[0] + step_pair[1] == step);
      assert (step == step_plain);
      assert (step <= sum_t'(StepMax) && step >= -sum_t'(StepMax));
    end
  end

endmodule
