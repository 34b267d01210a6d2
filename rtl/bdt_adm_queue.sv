// ============================================================================
// bdt_adm_queue.sv : per-domain S1 scan, budget checks and heads
// ============================================================================

`include "bdt_assert.svh"

module bdt_adm_queue
  import bdt_pkg::*;
#(
    parameter int unsigned                  NUM_ENTRIES         = MaxEntries,
    // Entries of progressive modules, whose steps are charged as a range
    parameter logic        [MaxEntries-1:0] PROGRESSIVE_ENTRIES = '0,
    // Scan-order copies after reset; bdt_admission derives them from its
    // reset configuration.
    parameter entry_id_t   [MaxEntries-1:0] RESET_ORDER         = DefaultConfig.domain[0].order,
    parameter logic        [MaxEntries-1:0] RESET_CANDIDATE     = '0,
    parameter logic        [MaxEntries-1:0] RESET_SHARED        = '0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Order and weights beyond NUM_ENTRIES are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  domain_cfg_t                   cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_ENTRIES-1:0] candidate_i,
    input  request_t    [NUM_ENTRIES-1:0] req_i,
    input  logic        [NUM_ENTRIES-1:0] in_flight_i,
    input  logic        [NUM_ENTRIES-1:0] shared_i,
    input  logic        [NUM_ENTRIES-1:0] urgent_i,
    input  logic                          frozen_i,
    input  logic                          fallback_i,
    input  logic                          hold_i,
    input  sum_t                          max_suffix_i,
    input  sum_t                          min_suffix_i,
    input  logic        [NUM_ENTRIES-1:0] granted_i,
    input  logic        [NUM_ENTRIES-1:0] bypass_i,
    output logic        [NUM_ENTRIES-1:0] accept_o,
    output sum_t        [            1:0] step_upper_pair_o,
    output sum_t        [            1:0] step_lower_pair_o,
    output sum_t                          step_upper_o,
    output sum_t                          step_lower_o,
    output logic                          urgent_o,
    output logic                          requested_o,
    output logic                          accepted_o,
    output logic        [ EntryIdWidth:0] denied_o
);

  localparam int unsigned Groups = 2;

  typedef logic [NUM_ENTRIES-1:0] entry_mask_t;

  // ==========================================================================
  // Registers
  // ==========================================================================

  // accept_dir_q keeps the direction each entry was accepted in, which is
  // the sign of the entry's step if S2 grants it. The copies of the queue
  // order and entry classes are loaded every cycle, and slot_entry_q holds
  // the order already rotated to each head, so the scan selects come from
  // registers. Only these copies reset to the configuration, which keeps
  // the scan itself one module for every domain.
  entry_mask_t                               accept_q, accept_d;
  dir_e        [NUM_ENTRIES-1:0]             accept_dir_q, accept_dir_d;
  entry_id_t   [     Groups-1:0]             head_q, head_d;
  entry_id_t   [Groups-1:0][NUM_ENTRIES-1:0] slot_entry_q, slot_entry_d;
  entry_mask_t                               denied_q, denied_d;
  entry_id_t   [NUM_ENTRIES-1:0]             order_q;
  entry_mask_t                               shared_q;
  entry_mask_t                               candidate_q;
  sum_t        [            1:0]             step_upper_pair;
  sum_t        [            1:0]             step_lower_pair;

  // ==========================================================================
  // Scan
  // ==========================================================================

  bdt_adm_scan #(
      .NUM_ENTRIES        (NUM_ENTRIES),
      .PROGRESSIVE_ENTRIES(PROGRESSIVE_ENTRIES)
  ) u_scan (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .candidate_i      (candidate_i),
      .req_i            (req_i),
      .in_flight_i      (in_flight_i),
      .shared_i         (shared_i),
      .urgent_i         (urgent_i),
      .frozen_i         (frozen_i),
      .fallback_i       (fallback_i),
      .hold_i           (hold_i),
      .max_suffix_i     (max_suffix_i),
      .min_suffix_i     (min_suffix_i),
      .granted_i        (granted_i),
      .bypass_i         (bypass_i),
      .order_i          (order_q),
      .shared_copy_i    (shared_q),
      .candidate_copy_i (candidate_q),
      .head_i           (head_q),
      .slot_entry_i     (slot_entry_q),
      .accept_dir_i     (accept_dir_q),
      .accept_o         (accept_d),
      .accept_dir_o     (accept_dir_d),
      .head_o           (head_d),
      .slot_entry_o     (slot_entry_d),
      .denied_o         (denied_d),
      .step_upper_pair_o(step_upper_pair),
      .step_lower_pair_o(step_lower_pair),
      .urgent_o         (urgent_o),
      .requested_o      (requested_o)
  );

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q     <= '0;
      accept_dir_q <= {NUM_ENTRIES{DirOff}};
      head_q       <= '0;
      slot_entry_q <= {Groups{RESET_ORDER[NUM_ENTRIES-1:0]}};
      denied_q     <= '0;
      order_q      <= RESET_ORDER[NUM_ENTRIES-1:0];
      shared_q     <= RESET_SHARED[NUM_ENTRIES-1:0];
      candidate_q  <= RESET_CANDIDATE[NUM_ENTRIES-1:0];
    end else begin
      accept_q     <= accept_d;
      accept_dir_q <= accept_dir_d;
      head_q       <= head_d;
      slot_entry_q <= slot_entry_d;
      denied_q     <= denied_d;
      order_q      <= cfg_i.order[NUM_ENTRIES-1:0];
      shared_q     <= shared_i;
      candidate_q  <= candidate_i;
    end
  end

  // The denied entries are registered before they are counted, so no adder
  // sits at the end of the scan; the telemetry takes the count unregistered.
  always_comb begin
    denied_o = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      denied_o = denied_o + (EntryIdWidth + 1)'(denied_q[e]);
    end
  end

  assign accept_o          = accept_q;
  assign step_upper_pair_o = step_upper_pair;
  assign step_lower_pair_o = step_lower_pair;
  assign step_upper_o      = step_upper_pair[0] + step_upper_pair[1];
  assign step_lower_o      = step_lower_pair[0] + step_lower_pair[1];
  assign accepted_o        = |accept_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT_INIT(QueueEntriesFit, NUM_ENTRIES >= 1 && NUM_ENTRIES <= MaxEntries)

  `BDT_ASSERT(GrantedWasAccepted, (granted_i & ~accept_q) == '0)

endmodule
