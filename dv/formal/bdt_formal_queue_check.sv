// ============================================================================
// bdt_formal_queue_check.sv : queue port contract and urgent scan lemma
// ============================================================================

`include "bdt_assert.svh"

module bdt_formal_queue_check
  import bdt_pkg::*;
  import bdt_formal_pkg::*;
#(
  parameter int unsigned                  NUM_ENTRIES         = FormalEntries,
  parameter int unsigned                  CHECK               = 0,
  // Entries of progressive modules, charged as a range
  parameter logic        [MaxEntries-1:0] PROGRESSIVE_ENTRIES = '0
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  domain_cfg_t                              cfg_i,
  input  logic        [NUM_ENTRIES-1:0]            candidate_i,
  input  request_t    [NUM_ENTRIES-1:0]            req_i,
  input  logic        [NUM_ENTRIES-1:0]            in_flight_i,
  input  logic        [NUM_ENTRIES-1:0]            shared_i,
  input  logic        [NUM_ENTRIES-1:0]            urgent_i,
  input  logic                                     frozen_i,
  input  logic                                     hold_i,
  input  sum_t                                     max_suffix_i,
  input  sum_t                                     min_suffix_i,
  input  logic        [NUM_ENTRIES-1:0]            granted_i,
  input  logic        [NUM_ENTRIES-1:0]            bypass_i,
  input  logic        [NUM_ENTRIES-1:0]            accept_i,
  input  sum_t        [1:0]                        step_upper_pair_i,
  input  sum_t        [1:0]                        step_lower_pair_i,
  input  sum_t                                     step_upper_i,
  input  sum_t                                     step_lower_i,
  input  logic                                     queue_urgent_i,
  input  logic                                     requested_i,
  input  logic                                     accepted_i,
  input  logic        [NUM_ENTRIES-1:0]            accept_next_i,
  input  entry_id_t   [NUM_ENTRIES-1:0]            order_copy_i,
  input  logic        [NUM_ENTRIES-1:0]            shared_copy_i,
  input  logic        [NUM_ENTRIES-1:0]            candidate_copy_i,
  input  dir_e        [NUM_ENTRIES-1:0]            accept_dir_copy_i
);

  localparam int unsigned StepMax = NUM_ENTRIES * ((1 << WeightWidth) - 1);

  // ==========================================================================
  // Inputs of the cycle before
  // ==========================================================================

  logic [NUM_ENTRIES-1:0] requesting;
  logic [NUM_ENTRIES-1:0] pending;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      requesting[e] = candidate_i[e] && req_i[e].valid;
      pending[e]    = requesting[e] && !in_flight_i[e];
    end
  end

  logic [NUM_ENTRIES-1:0] allowed_q;
  logic [NUM_ENTRIES-1:0] bypass_q;
  dir_e [NUM_ENTRIES-1:0] dir_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allowed_q <= '0;
      bypass_q  <= '0;
      dir_q     <= {NUM_ENTRIES{DirOff}};
    end else begin
      allowed_q <= pending | bypass_i;
      bypass_q  <= bypass_i;
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        dir_q[e] <= bypass_i[e] ? DirOn : req_i[e].dir;
      end
    end
  end

  // ==========================================================================
  // Port contract (task budget_ports)
  // ==========================================================================

  sum_t step_upper_plain;
  sum_t step_lower_plain;

  always_comb begin
    step_bounds_t bounds;
    step_upper_plain = '0;
    step_lower_plain = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      bounds = granted_step(granted_i[e], dir_q[e] == DirOn, PROGRESSIVE_ENTRIES[e],
                            cfg_i.entry[e].weight);
      step_upper_plain = step_upper_plain + bounds.upper;
      step_lower_plain = step_lower_plain + bounds.lower;
    end
  end

  // CHECK selects what is checked:
  //   0   every item, asserted concurrently (simulation)
  //   1   contract items as task budget_ports proves them, from the second
  //       cycle on
  //   2   nothing; the port harness reads the registers above
  localparam int unsigned CheckAll      = 0;
  localparam int unsigned CheckContract = 1;

  logic [7:0] contract;

  assign contract[0] = (accept_i & ~allowed_q) == '0;
  assign contract[1] = (bypass_q & ~accept_i) == '0;
  assign contract[2] = requested_i == (requesting != '0);
  assign contract[3] = accepted_i == (accept_i != '0);
  assign contract[4] = queue_urgent_i == ((candidate_i & urgent_i) != '0);
  assign contract[5] = step_upper_pair_i[0] + step_upper_pair_i[1] == step_upper_i
                    && step_lower_pair_i[0] + step_lower_pair_i[1] == step_lower_i;
  assign contract[6] = step_upper_i == step_upper_plain && step_lower_i == step_lower_plain;
  assign contract[7] = step_upper_i <= sum_t'(StepMax) && step_upper_i >= -sum_t'(StepMax)
                    && step_lower_i <= sum_t'(StepMax) && step_lower_i >= -sum_t'(StepMax);

  if (CHECK == CheckContract) begin : gen_contract
    // The harness starts the queue from a reset and checks from the cycle
    // after it.
    logic first_q = 1'b1;

    always @(posedge clk_i) first_q <= 1'b0;

    always_comb begin
      if (!first_q) begin
        for (int unsigned i = 0; i < 8; i++) assert (contract[i]);
      end
    end
  end

  if (CHECK == CheckAll) begin : gen_all
    `BDT_ASSERT(a_port_accept_allowed, contract[0])
    `BDT_ASSERT(a_port_bypass_accepted, contract[1])
    `BDT_ASSERT(a_port_requested, contract[2])
    `BDT_ASSERT(a_port_accepted, contract[3])
    `BDT_ASSERT(a_port_urgent, contract[4])
    `BDT_ASSERT(a_port_step_pair, contract[5])
    `BDT_ASSERT(a_port_step, contract[6])
    `BDT_ASSERT(a_port_step_range, contract[7])

    // The queue's own registered directions are those kept above, which the
    // scan lemma at the ports reads (task budget_ports_scan)
    `BDT_ASSERT(a_port_accept_dir, accept_dir_copy_i == dir_q)
  end

  // ==========================================================================
  // Urgent scan lemma (task latency_urgent)
  // ==========================================================================

  // The lemma holds under three side conditions, which the checks below
  // take as their antecedent: every weight fits both budget sets, at most
  // one entry is urgent, and the bypass is idle while a candidate is urgent.
  // The last one is a rule of the engine that no task proves, so it is
  // asserted here as well.
  logic [NUM_ENTRIES-1:0] urgent_entry;
  logic                   weights_fit;
  logic                   one_urgent;
  logic                   bypass_idle;
  logic                   side_ok;
  logic                   scan_enable;
  logic                   clear;

  assign urgent_entry = candidate_i & urgent_i;
  assign one_urgent   = (urgent_entry & (urgent_entry - 1'b1)) == '0;
  assign bypass_idle  = !queue_urgent_i || bypass_i == '0;

  always_comb begin
    weights_fit = 1'b1;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      if (over_budget(cfg_i.entry[e].weight, cfg_i.normal)
          || over_budget(cfg_i.entry[e].weight, cfg_i.fallback)) begin
        weights_fit = 1'b0;
      end
    end
  end

  assign side_ok     = weights_fit && one_urgent && bypass_idle;
  assign scan_enable = !frozen_i && !hold_i
                    && cfg_i.order[NUM_ENTRIES-1:0] == order_copy_i
                    && shared_i == shared_copy_i
                    && candidate_i == candidate_copy_i;
  assign clear       = max_suffix_i == '0 && min_suffix_i == '0 && step_upper_i == '0
                    && step_lower_i == '0;

  `BDT_ASSERT(a_urgent_bypass_idle, bypass_idle)
  `BDT_ASSERT(a_urgent_alone,
              side_ok && queue_urgent_i |-> (accept_next_i & ~(urgent_entry & pending)) == '0)
  `BDT_ASSERT(a_urgent_taken,
              side_ok && queue_urgent_i && scan_enable && clear
              |-> (accept_next_i & urgent_entry) == (urgent_entry & pending))

  // ==========================================================================
  // Traffic
  // ==========================================================================

  // Cycles in which each urgent check had something to judge
  int unsigned urgent_cycles;
  int unsigned urgent_taken;

  always @(posedge clk_i) begin
    if (rst_ni && side_ok && queue_urgent_i) urgent_cycles <= urgent_cycles + 1;
    if (rst_ni && side_ok && queue_urgent_i && scan_enable && clear
        && (urgent_entry & pending) != '0) begin
      urgent_taken <= urgent_taken + 1;
    end
  end

  initial begin
    urgent_cycles = 0;
    urgent_taken  = 0;
  end

endmodule
