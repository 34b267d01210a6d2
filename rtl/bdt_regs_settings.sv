// ============================================================================
// bdt_regs_settings.sv : direct module, monitor and sensor settings
// ============================================================================

module bdt_regs_settings
  import bdt_pkg::*;
  import bdt_regs_pkg::*;
#(
  parameter int unsigned NUM_MODULES  = MaxModules,
  parameter config_t     RESET_CONFIG = DefaultConfig,
  parameter bit          DROOP_EN     = 1'b1
) (
  input  logic                          clk_i,
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input  logic                          rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Decoded writes
  input  logic                          low_write_i,
  input  low_index_t                    low_index_i,
  // The top bits of every first-page word are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  input  word_t                         low_merged_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          module_write_i,
  input  module_id_t                    module_index_i,
  input  word_t                         write_data_i,
  input  word_t                         lane_mask_i,

  // Settings and read data
  output module_cfg_t [NUM_MODULES-1:0] module_cfg_o,
  output global_cfg_t                   global_cfg_o,
  output droop_cfg_t                    droop_cfg_o,
  output global_cfg_t                   global_read_o,
  output droop_cfg_t                    droop_read_o,
  output word_t                         module_data_o
);

  `include "bdt_assert.svh"

  // ==========================================================================
  // Next values
  // ==========================================================================

  module_cfg_t [NUM_MODULES-1:0] module_cfg_d, module_cfg_q;
  global_cfg_t                   global_cfg_d, global_cfg_q;
  droop_cfg_t                    droop_cfg_d, droop_cfg_q;
  word_t                         module_merged;

  always_comb begin
    module_cfg_d  = module_cfg_q;
    module_merged = '0;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      if (module_write_i && (module_index_i == module_id_t'(m))) begin
        module_merged   = merge(module_word(module_cfg_q[m]), write_data_i, lane_mask_i);
        module_cfg_d[m] = module_fields(module_merged);
      end
    end
  end

  always_comb begin
    global_cfg_d = global_cfg_q;
    droop_cfg_d  = droop_cfg_q;
    if (low_write_i) begin
      case (int'(low_index_i))
        WordAging: global_cfg_d.aging_threshold = low_merged_i[AgeWidth-1:0];
        WordMonitor: begin
          global_cfg_d.chatter_limit = low_merged_i[3:0];
          global_cfg_d.stuck_limit   = low_merged_i[16+:StuckLimitWidth];
        end
        default: ;
      endcase
    end
    if (low_write_i && DROOP_EN) begin
      case (int'(low_index_i))
        WordSensorThresh: begin
          droop_cfg_d.light_threshold = low_merged_i[7:0];
          droop_cfg_d.heavy_threshold = low_merged_i[15:8];
          droop_cfg_d.hysteresis      = low_merged_i[23:16];
        end
        WordSensorRange: begin
          droop_cfg_d.range_low  = low_merged_i[7:0];
          droop_cfg_d.range_high = low_merged_i[15:8];
        end
        WordSensorRun: begin
          droop_cfg_d.persistence   = low_merged_i[2:0];
          droop_cfg_d.release_count = low_merged_i[15:8];
        end
        WordSensorStuck:   droop_cfg_d.stuck_count = low_merged_i[SensorCountWidth-1:0];
        WordSensorMissing: droop_cfg_d.missing_count = low_merged_i[SensorCountWidth-1:0];
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      module_cfg_q <= RESET_CONFIG.module_cfg[NUM_MODULES-1:0];
      global_cfg_q <= RESET_CONFIG.global_cfg;
      droop_cfg_q  <= RESET_CONFIG.droop_cfg;
    end else begin
      module_cfg_q <= module_cfg_d;
      global_cfg_q <= global_cfg_d;
      droop_cfg_q  <= droop_cfg_d;
    end
  end

  assign module_cfg_o = module_cfg_q;
  assign global_cfg_o = global_cfg_q;
  assign droop_cfg_o  = droop_cfg_q;

  // ==========================================================================
  // Read copies
  // ==========================================================================

  // The monitor, aging and droop settings fan out across the whole block, so
  // the read multiplexer takes copies that load the same next values. The
  // keep attribute stops synthesis from merging them with the settings.
  global_cfg_t global_read_q;
  droop_cfg_t  droop_read_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_read_q <= RESET_CONFIG.global_cfg;
      droop_read_q  <= RESET_CONFIG.droop_cfg;
    end else begin
      global_read_q <= global_cfg_d;
      droop_read_q  <= droop_cfg_d;
    end
  end

  assign global_read_o = global_read_q;
  assign droop_read_o  = droop_read_q;

  // Read data of the addressed module
  always_comb begin
    module_data_o = '0;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      if (module_index_i == module_id_t'(m)) module_data_o = module_word(module_cfg_q[m]);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BDT_ASSERT(ModuleChangesOnlyOnWrite, module_cfg_q != $past(module_cfg_q) |-> $past(module_write_i))
  `BDT_ASSERT(GlobalChangesOnlyOnWrite, global_cfg_q != $past(global_cfg_q) |-> $past(low_write_i))
  `BDT_ASSERT(DroopChangesOnlyOnWrite,
              droop_cfg_q != $past(droop_cfg_q) |-> $past(low_write_i && DROOP_EN))
  `BDT_ASSERT(GlobalCopyAgrees, global_read_q == global_cfg_q)
  `BDT_ASSERT(DroopCopyAgrees, droop_read_q == droop_cfg_q)

endmodule
