// ============================================================================
// bdt_regs_shadow.sv : shadow and active sets, commit control
// ============================================================================

module bdt_regs_shadow
  import bdt_pkg::*;
  import bdt_regs_pkg::*;
#(
  parameter int unsigned       NUM_MODULES     = MaxModules,
  parameter int unsigned       NUM_DOMAINS     = MaxDomains,
  parameter int unsigned       NUM_ENTRIES     = MaxEntries,
  parameter int unsigned       NUM_PROGRESSIVE = DefaultNumProgressive,
  parameter floorplan_t        FLOORPLAN       = DefaultFloorplan,
  parameter progressive_map_t  PROGRESSIVE_MAP = DefaultProgressiveMap,
  parameter bit                PROGRESSIVE_EN  = 1'b1,
  parameter domain_cfg_array_t DOMAIN_LEGAL    = '1,
  parameter domain_cfg_array_t DOMAIN_RESET    = DefaultConfig.domain,
  parameter sub_count_array_t  SUB_COUNT_LEGAL = '1,
  parameter sub_count_array_t  SUB_COUNT_RESET = DefaultConfig.sub_count
) (
  input  logic                                   clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Decoded writes
  input  logic                                   low_write_i,
  input  low_index_t                             low_index_i,
  input  word_t                                  low_merged_i,
  input  logic                                   shadow_write_i,
  input  domain_id_t                             shadow_domain_i,
  input  shadow_index_t                          shadow_index_i,
  input  word_t                                  write_data_i,
  input  word_t                                  lane_mask_i,

  // Active set
  output domain_cfg_t     [    NUM_DOMAINS-1:0] domain_cfg_o,
  output sub_count_t      [NUM_PROGRESSIVE-1:0] sub_count_o,
  input  prog_effective_t [NUM_PROGRESSIVE-1:0] effective_i,

  // Commit
  input  logic                                   s2_busy_i,
  output logic                                   hold_o,
  output logic                                   busy_o,
  output logic                                   swap_o,
  output logic                                   rejected_o,
  output commit_result_t                         result_o,

  // Read data
  output word_t                                  shadow_data_o,
  output sub_count_array_t                       sub_shadow_o
);

  `include "bdt_assert.svh"

  // ==========================================================================
  // Shadow and active sets
  // ==========================================================================

  domain_cfg_t [NUM_DOMAINS-1:0] shadow_d, shadow_q;
  domain_cfg_t [NUM_DOMAINS-1:0] active_q;
  logic        [NUM_DOMAINS-1:0] shadow_write_enable;
  logic                          busy;
  logic                          swap;

  always_comb begin
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      shadow_write_enable[d] = shadow_write_i && (shadow_domain_i == domain_id_t'(d));
      shadow_d[d] = shadow_q[d];
      if (shadow_write_enable[d]) begin
        shadow_d[d] = shadow_update(shadow_q[d], int'(shadow_index_i),
                                    merge(shadow_word(shadow_q[d], int'(shadow_index_i)),
                                          write_data_i, lane_mask_i)) & DOMAIN_LEGAL[d];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= DOMAIN_RESET[NUM_DOMAINS-1:0];
      active_q <= DOMAIN_RESET[NUM_DOMAINS-1:0];
    end else begin
      shadow_q <= shadow_d;
      if (swap) active_q <= shadow_q;
    end
  end

  assign domain_cfg_o = active_q;

  // Sub-entry counts, one 4-bit field per map row
  sub_count_array_t sub_shadow_d, sub_shadow_q;
  sub_count_array_t sub_active_q;
  logic             sub_write_enable;

  assign sub_write_enable = low_write_i && low_hit(low_index_i, WordSubCount) && PROGRESSIVE_EN;

  always_comb begin
    sub_shadow_d = sub_shadow_q;
    if (sub_write_enable) sub_shadow_d = sub_count_array_t'(low_merged_i) & SUB_COUNT_LEGAL;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_shadow_q <= SUB_COUNT_RESET;
      sub_active_q <= SUB_COUNT_RESET;
    end else begin
      sub_shadow_q <= sub_shadow_d;
      if (swap) sub_active_q <= sub_shadow_q;
    end
  end

  assign sub_count_o  = sub_active_q[NUM_PROGRESSIVE-1:0];
  assign sub_shadow_o = sub_shadow_q;

  // Read data of the addressed shadow word
  always_comb begin
    domain_cfg_t selected;
    selected = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      if (shadow_domain_i == domain_id_t'(d)) selected = shadow_q[d];
    end
    shadow_data_o = shadow_word(selected, int'(shadow_index_i));
  end

  // ==========================================================================
  // Commit
  // ==========================================================================

  commit_state_e  state_d, state_q;
  commit_result_t result_d, result_q;
  logic           commit_request;
  logic           start;
  logic           decide;
  logic           rejected;
  commit_result_t check_result;

  assign commit_request = low_write_i && low_hit(low_index_i, WordCtrl) && lane_mask_i[0]
                       && write_data_i[0];
  assign start          = commit_request && (state_q == CommitIdle);
  assign busy           = state_q != CommitIdle;
  assign hold_o         = state_q == CommitHold;
  assign swap           = (state_q == CommitHold) && !s2_busy_i;
  assign rejected       = decide && (check_result.code != CommitDone);

  bdt_cfg_validate #(
    .NUM_MODULES    (NUM_MODULES),
    .NUM_DOMAINS    (NUM_DOMAINS),
    .NUM_ENTRIES    (NUM_ENTRIES),
    .NUM_PROGRESSIVE(NUM_PROGRESSIVE),
    .FLOORPLAN      (FLOORPLAN),
    .PROGRESSIVE_MAP(PROGRESSIVE_MAP),
    .PROGRESSIVE_EN (PROGRESSIVE_EN)
  ) u_validate (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (start),
    .shadow_i   (shadow_q),
    .sub_count_i(sub_shadow_q),
    .active_i   (active_q),
    .effective_i(effective_i),
    .decide_o   (decide),
    .result_o   (check_result)
  );

  always_comb begin
    state_d  = state_q;
    result_d = result_q;
    case (state_q)
      CommitIdle: begin
        if (start) state_d = CommitCheck;
      end
      CommitCheck: begin
        if (decide) begin
          state_d = rejected ? CommitIdle : CommitHold;
          if (rejected) result_d = check_result;
        end
      end
      CommitHold: begin
        if (swap) begin
          state_d  = CommitIdle;
          result_d = '{module_id: '0, entry: '0, domain: '0, code: CommitDone};
        end
      end
      default: state_d = CommitIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= CommitIdle;
      result_q <= '{module_id: '0, entry: '0, domain: '0, code: CommitNone};
    end else begin
      state_q  <= state_d;
      result_q <= result_d;
    end
  end

  assign busy_o     = busy;
  assign swap_o     = swap;
  assign rejected_o = rejected;
  assign result_o   = result_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Busy and refusal
  `BDT_ASSERT(NoShadowWriteWhileBusy, shadow_write_enable != '0 |-> !busy)
  `BDT_ASSERT(NoSubCountWriteWhileBusy, sub_write_enable |-> !busy)
  `BDT_ASSERT(ShadowStableWhileBusy, busy |=> $stable(shadow_q))
  `BDT_ASSERT(SubCountStableWhileBusy, busy |=> $stable(sub_shadow_q))
  `BDT_ASSERT(BusyFromRequest, start |=> busy)

  // Swap only when quiescent
  `BDT_ASSERT(SwapOnlyWhenQuiet, swap |-> hold_o && !s2_busy_i)
  `BDT_ASSERT(ActiveChangesOnlyInSwap, active_q != $past(active_q) |-> $past(swap))
  `BDT_ASSERT(SubCountChangesOnlyInSwap, sub_active_q != $past(sub_active_q) |-> $past(swap))
  `BDT_ASSERT(SwapEndsCommit, swap |=> !busy && !hold_o && result_q.code == CommitDone)
  `BDT_ASSERT(HoldOnlyWhileBusy, hold_o |-> busy)

  // Decision
  `BDT_ASSERT(RejectEndsCommit, rejected |=> !busy && result_q.code == $past(check_result.code))
  `BDT_ASSERT(DecideOnlyWhileChecking, decide |-> state_q == CommitCheck)
  `BDT_ASSERT(ResultOnlyAtEnd, result_q != $past(result_q) |-> $past(rejected || swap))

  // Legal fields
  `BDT_ASSERT(SubCountLegalOnly, (sub_shadow_q & ~SUB_COUNT_LEGAL) == '0)
  `BDT_ASSERT(ShadowFieldsLegal, (shadow_q & ~DOMAIN_LEGAL[NUM_DOMAINS-1:0]) == '0)

  `BDT_COVER(CommitSwapped, swap)
  `BDT_COVER(CommitRejected, rejected)
  `BDT_COVER(SwapWaitsForS2, hold_o && s2_busy_i)

endmodule
