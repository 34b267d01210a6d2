// ============================================================================
// bdt_formal_queue.sv : scan lemmas of one domain queue on free inputs
// ============================================================================

module bdt_formal_queue
  import bdt_pkg::*;
#(
  parameter int unsigned                     CHECK       = 0,
  parameter int unsigned                     SLOT        = 0,
  parameter int unsigned                     CASE        = 4,
  // Entries charged as a range, as those of a progressive module
  parameter logic        [FormalEntries-1:0] PROGRESSIVE = '0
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

  // Every input and every register is free, so a lemma proved here holds in
  // each queue of the engine, whatever drives it.
  bdt_adm_queue #(
    .NUM_ENTRIES         (NumEntries),
    .PROGRESSIVE_ENTRIES (MaxEntries'(PROGRESSIVE))
  ) u_queue (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .candidate_i       (candidate_i),
    .req_i             (req_i),
    .in_flight_i       (in_flight_i),
    .shared_i          (shared_i),
    .urgent_i          (urgent_i),
    .frozen_i          (frozen_i),
    .fallback_i        (fallback_i),
    .hold_i            (hold_i),
    .max_suffix_i      (max_suffix_i),
    .min_suffix_i      (min_suffix_i),
    .granted_i         (granted_i),
    .bypass_i          (bypass_i),
    .accept_o          (),
    .step_upper_pair_o (),
    .step_lower_pair_o (),
    .step_upper_o      (),
    .step_lower_o      (),
    .urgent_o          (),
    .requested_o       (),
    .accepted_o        (),
    .denied_o          ()
  );

  // ==========================================================================
  // Lemmas
  // ==========================================================================

  bdt_formal_scan_check #(
    .NUM_ENTRIES         (NumEntries),
    .CHECK               (CHECK),
    .SLOT                (SLOT),
    .CASE                (CASE),
    .PROGRESSIVE_ENTRIES (MaxEntries'(PROGRESSIVE))
  ) u_scan_check (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .cfg_i                 (cfg_i),
    .req_i                 (req_i),
    .max_suffix_i          (max_suffix_i),
    .min_suffix_i          (min_suffix_i),
    .granted_i             (granted_i),
    .bypass_i              (bypass_i),
    .order_q_i             (u_queue.order_q),
    .head_q_i              (u_queue.head_q),
    .head_d_i              (u_queue.head_d),
    .slot_entry_q_i        (u_queue.slot_entry_q),
    .slot_entry_d_i        (u_queue.slot_entry_d),
    .shared_q_i            (u_queue.shared_q),
    .accept_d_i            (u_queue.accept_d),
    .accept_dir_d_i        (u_queue.accept_dir_d),
    .accept_dir_q_i        (u_queue.accept_dir_q),
    .pending_i             (u_queue.u_scan.pending),
    .urgent_entry_i        (u_queue.u_scan.urgent_entry),
    .accept_scan_i         (u_queue.u_scan.accept_scan),
    .urgent_i              (u_queue.u_scan.urgent),
    .scan_enable_i         (u_queue.u_scan.scan_enable),
    .urgent_pass_i         (u_queue.u_scan.urgent_pass),
    .budget_i              (u_queue.u_scan.budget),
    .slot_select_i         (u_queue.u_scan.slot_select),
    .slot_over_i           (u_queue.u_scan.slot_over),
    .slot_pending_i        (u_queue.u_scan.slot_pending),
    .certain_slot_value_i  (u_queue.u_scan.certain_slot_value),
    .shared_slot_up_i      (u_queue.u_scan.shared_slot_up),
    .shared_slot_down_i    (u_queue.u_scan.shared_slot_down),
    .certain_sum_i         (u_queue.u_scan.certain_sum),
    .shared_up_sum_i       (u_queue.u_scan.shared_up_sum),
    .shared_down_sum_i     (u_queue.u_scan.shared_down_sum),
    .certain_total_i       (u_queue.u_scan.certain_total),
    .step_upper_pair_i     (u_queue.u_scan.step_upper_pair),
    .step_lower_pair_i     (u_queue.u_scan.step_lower_pair),
    .upper_cycle_i         (u_queue.u_scan.upper_cycle),
    .lower_margin_i        (u_queue.u_scan.lower_margin),
    .upper_window_room_i   (u_queue.u_scan.upper_window_room),
    .lower_window_room_i   (u_queue.u_scan.lower_window_room),
    .upper_cycle_shared_i  (u_queue.u_scan.upper_cycle_shared),
    .upper_window_shared_i (u_queue.u_scan.upper_window_shared),
    .lower_cycle_shared_i  (u_queue.u_scan.lower_cycle_shared),
    .lower_window_shared_i (u_queue.u_scan.lower_window_shared)
  );

endmodule
