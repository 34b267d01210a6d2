// ============================================================================
// bdt_regs_irq.sv : flags, flag clears and interrupt
// ============================================================================

module bdt_regs_irq
  import bdt_pkg::*;
  import bdt_regs_pkg::*;
#(
  parameter int unsigned NUM_MODULES = MaxModules,
  parameter int unsigned NUM_DOMAINS = MaxDomains,
  parameter bit          PREEMPT_EN  = 1'b1,
  parameter bit          DROOP_EN    = 1'b1
) (
  input  logic                                  clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Decoded writes
  input  logic                                  low_write_i,
  input  low_index_t                            low_index_i,
  // Only the interrupt bits of the merged word are kept
  /* verilator lint_off UNUSEDSIGNAL */
  input  word_t                                 low_merged_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  word_t                                 write_data_i,
  input  word_t                                 lane_mask_i,

  // Commit events
  input  logic                                  swap_i,
  input  logic                                  rejected_i,

  // Flags and their clears
  input  logic          [NUM_MODULES-1:0]       access_flag_i,
  input  logic          [NUM_MODULES-1:0]       hint_flag_i,
  input  sensor_fault_t [NUM_DOMAINS-1:0]       sensor_fault_i,
  output logic          [NUM_MODULES-1:0]       access_clear_o,
  output logic          [NUM_MODULES-1:0]       hint_clear_o,
  output logic          [NUM_DOMAINS-1:0]       fault_clear_o,
  output logic                                  telemetry_clear_o,

  // Read data and interrupt
  output logic          [ MaxModules-1:0]       access_flags_o,
  output logic          [ MaxModules-1:0]       hint_flags_o,
  output logic          [ MaxDomains-1:0]       fault_flags_o,
  output irq_t                                  irq_status_o,
  output irq_t                                  irq_enable_o,
  output logic                                  irq_o
);

  `include "bdt_assert.svh"

  // Interrupt bits of the units in this build
  localparam irq_t IrqLegal = '{
    done:           1'b1,
    rejected:       1'b1,
    hint_stuck:     PREEMPT_EN,
    access_flagged: 1'b1,
    sensor_fault:   DROOP_EN
  };

  // ==========================================================================
  // Flags and clears
  // ==========================================================================

  logic [MaxModules-1:0] access_flags;
  logic [MaxModules-1:0] hint_flags;
  logic [MaxDomains-1:0] fault_flags;
  word_t                 clear_bits;

  always_comb begin
    access_flags = '0;
    hint_flags   = '0;
    fault_flags  = '0;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      access_flags[m] = access_flag_i[m];
      hint_flags[m]   = PREEMPT_EN && hint_flag_i[m];
    end
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      fault_flags[d] = DROOP_EN && (sensor_fault_i[d] != '0);
    end
  end

  assign access_flags_o = access_flags;
  assign hint_flags_o   = hint_flags;
  assign fault_flags_o  = fault_flags;

  assign clear_bits = write_data_i & lane_mask_i;

  // Clears are registered, so each unit sees them in the cycle after the
  // access phase.
  logic [NUM_MODULES-1:0] access_clear_d, access_clear_q;
  logic [NUM_MODULES-1:0] hint_clear_d, hint_clear_q;
  logic [NUM_DOMAINS-1:0] fault_clear_d, fault_clear_q;

  always_comb begin
    logic [2*ApbDataWidth-1:0] access_word;
    logic [2*ApbDataWidth-1:0] hint_word;
    access_word = '0;
    hint_word   = '0;
    if (low_write_i && low_hit(low_index_i, WordAccessFlag0)) access_word[31:0] = clear_bits;
    if (low_write_i && low_hit(low_index_i, WordAccessFlag1)) access_word[63:32] = clear_bits;
    if (low_write_i && low_hit(low_index_i, WordHintFlag0)) hint_word[31:0] = clear_bits;
    if (low_write_i && low_hit(low_index_i, WordHintFlag1)) hint_word[63:32] = clear_bits;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      access_clear_d[m] = access_word[m];
      hint_clear_d[m]   = PREEMPT_EN && hint_word[m];
    end
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      fault_clear_d[d] = DROOP_EN && low_write_i && low_hit(low_index_i, WordSensorFault)
                      && clear_bits[d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_clear_q <= '0;
      hint_clear_q   <= '0;
      fault_clear_q  <= '0;
    end else begin
      access_clear_q <= access_clear_d;
      hint_clear_q   <= hint_clear_d;
      fault_clear_q  <= fault_clear_d;
    end
  end

  assign access_clear_o = access_clear_q;
  assign hint_clear_o   = hint_clear_q;
  assign fault_clear_o  = fault_clear_q;

  assign telemetry_clear_o = low_write_i && low_hit(low_index_i, WordCtrl) && lane_mask_i[0]
                          && write_data_i[1];

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  irq_t irq_enable_d, irq_enable_q;
  irq_t irq_status_d, irq_status_q;
  irq_t irq_set;
  irq_t irq_clear;
  logic irq_q;

  always_comb begin
    irq_enable_d = irq_enable_q;
    if (low_write_i && low_hit(low_index_i, WordIrqEnable)) begin
      irq_enable_d = irq_t'(low_merged_i[$bits(irq_t)-1:0]) & IrqLegal;
    end
  end

  always_comb begin
    irq_set = '{
      done:           swap_i,
      rejected:       rejected_i,
      hint_stuck:     |hint_flags,
      access_flagged: |access_flags,
      sensor_fault:   |fault_flags
    };
    irq_clear = '0;
    if (low_write_i && low_hit(low_index_i, WordIrqStatus)) begin
      irq_clear = irq_t'(clear_bits);
    end
    // Setting wins over clearing
    irq_status_d = ((irq_status_q & ~irq_clear) | irq_set) & IrqLegal;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_enable_q <= irq_enable_d;
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_status_o = irq_status_q;
  assign irq_enable_o = irq_enable_q;
  assign irq_o        = irq_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Write one to clear
  `BDT_ASSERT(IrqLevelSet, (irq_set & IrqLegal) != '0 |=> (irq_status_q & $past(irq_set & IrqLegal))
                                                         == $past(irq_set & IrqLegal))
  `BDT_ASSERT(IrqClearedUnlessSet, 1'b1 |=> (irq_status_q & $past(irq_clear & ~irq_set)) == '0)
  `BDT_ASSERT(IrqHeldUnlessCleared, 1'b1 |=> ($past(irq_status_q & ~irq_clear) & ~irq_status_q)
                                              == '0)
  `BDT_ASSERT(ClearsFollowWrite, (access_clear_o != '0 || hint_clear_o != '0 || fault_clear_o != '0)
                                 |-> $past(low_write_i))

  // Interrupt
  `BDT_ASSERT(IrqMatchesStatus, irq_o == |(irq_status_q & irq_enable_q))
  `BDT_ASSERT(IrqLegalOnly, ((irq_status_q | irq_enable_q) & ~IrqLegal) == '0)

endmodule
