// ============================================================================
// bdt_regs_apb.sv : APB4 slave, address decode and read data
// ============================================================================

module bdt_regs_apb
  import bdt_pkg::*;
  import bdt_regs_pkg::*;
#(
  parameter int unsigned NUM_MODULES    = MaxModules,
  parameter int unsigned NUM_DOMAINS    = MaxDomains,
  parameter bit          PREEMPT_EN     = 1'b1,
  parameter bit          PROGRESSIVE_EN = 1'b1,
  parameter bit          DROOP_EN       = 1'b1
) (
  input  logic                                                clk_i,
  // Gates the ready and samples the reset in assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // APB4 slave
  // The byte offset inside a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                  [  ApbAddrWidth-1:0]          paddr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                                psel_i,
  input  logic                                                penable_i,
  input  logic                                                pwrite_i,
  input  logic                  [  ApbDataWidth-1:0]          pwdata_i,
  input  logic                  [ApbDataWidth/8-1:0]          pstrb_i,
  output logic                  [  ApbDataWidth-1:0]          prdata_o,
  output logic                                                pready_o,
  output logic                                                pslverr_o,

  // Decoded writes
  output logic                                                low_write_o,
  output low_index_t                                          low_index_o,
  output word_t                                               low_merged_o,
  output logic                                                shadow_write_o,
  output domain_id_t                                          shadow_domain_o,
  output shadow_index_t                                       shadow_index_o,
  output logic                                                module_write_o,
  output module_id_t                                          module_index_o,
  output word_t                                               write_data_o,
  output word_t                                               lane_mask_o,

  // Commit state
  input  logic                                                busy_i,
  input  logic                                                hold_i,
  input  commit_result_t                                      result_i,

  // Read sources
  input  word_t                                               shadow_data_i,
  input  word_t                                               module_data_i,
  input  sub_count_array_t                                    sub_count_i,
  input  global_cfg_t                                         global_cfg_i,
  input  droop_cfg_t                                          droop_cfg_i,
  input  irq_t                                                irq_status_i,
  input  irq_t                                                irq_enable_i,
  input  logic                  [    MaxModules-1:0]          access_flags_i,
  input  logic                  [    MaxModules-1:0]          hint_flags_i,
  input  logic                  [    MaxDomains-1:0]          fault_flags_i,
  input  sensor_fault_t         [   NUM_DOMAINS-1:0]          sensor_fault_i,
  input  prog_effective_array_t                               effective_i,
  input  logic                  [   NUM_DOMAINS-1:0][ApbDataWidth-1:0] denied_count_i,
  input  logic                  [   NUM_DOMAINS-1:0][ApbDataWidth-1:0] throttle_count_i,
  input  logic                  [   NUM_DOMAINS-1:0][    SumWidth-1:0] ramp_up_i,
  input  logic                  [   NUM_DOMAINS-1:0][    SumWidth-1:0] ramp_down_i
);

  `include "bdt_assert.svh"

  // ==========================================================================
  // Transfer and strobes
  // ==========================================================================

  logic  access;
  logic  write;
  word_t lane_mask;

  // The ready is gated by the reset, so no transfer completes in reset.
  assign access = rst_ni && psel_i && penable_i;

  always_comb begin
    for (int unsigned b = 0; b < ApbDataWidth / 8; b++) begin
      lane_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  // ==========================================================================
  // Pages
  // ==========================================================================

  logic          page_low;
  logic          page_shadow;
  logic          page_module;
  logic          page_telemetry;
  low_index_t    low_index;
  domain_id_t    shadow_domain;
  shadow_index_t shadow_index;
  module_id_t    module_index;
  domain_id_t    telemetry_domain;
  logic [1:0]    telemetry_index;

  assign page_low         = paddr_i[11:8] == 4'h0;
  assign page_shadow      = paddr_i[11:10] == 2'b01;
  assign page_module      = paddr_i[11:8] == 4'h8;
  assign page_telemetry   = paddr_i[11:8] == 4'hA;
  assign low_index        = paddr_i[7:2];
  assign shadow_domain    = paddr_i[9:6];
  assign shadow_index     = paddr_i[5:2];
  assign module_index     = paddr_i[7:2];
  assign telemetry_domain = paddr_i[7:4];
  assign telemetry_index  = paddr_i[3:2];

  // ==========================================================================
  // Decode and response
  // ==========================================================================

  logic low_mapped;
  logic low_read_only;
  logic shadow_mapped;
  logic module_mapped;
  logic telemetry_mapped;
  logic mapped;
  logic read_only;
  logic shadow_refused;
  logic page_sub_count;
  logic error;

  always_comb begin
    low_read_only = 1'b0;
    case (int'(low_index))
      WordId, WordStatus, WordResult: begin
        low_mapped    = 1'b1;
        low_read_only = 1'b1;
      end
      WordCtrl, WordIrqStatus, WordIrqEnable, WordAging, WordMonitor, WordAccessFlag0,
      WordAccessFlag1, WordHintFlag0, WordHintFlag1, WordSensorFault, WordSensorThresh,
      WordSensorRange, WordSensorRun, WordSensorStuck, WordSensorMissing, WordSubCount: begin
        low_mapped = 1'b1;
      end
      WordSensorKind0, WordSensorKind0 + 1, WordSensorKind0 + 2, WordSensorKind0 + 3: begin
        low_mapped    = 1'b1;
        low_read_only = 1'b1;
      end
      default: begin
        low_mapped    = (int'(low_index) >= WordEffective0)
                     && (int'(low_index) < WordEffective0 + EffectiveWords);
        low_read_only = low_mapped;
      end
    endcase
  end

  assign shadow_mapped    = (int'(shadow_domain) < NUM_DOMAINS) && (int'(shadow_index) < ShadowWords);
  assign module_mapped    = int'(module_index) < NUM_MODULES;
  assign telemetry_mapped = int'(telemetry_domain) < NUM_DOMAINS;

  assign mapped = (page_low && low_mapped) || (page_shadow && shadow_mapped)
               || (page_module && module_mapped) || (page_telemetry && telemetry_mapped);
  assign read_only      = (page_low && low_read_only) || page_telemetry;
  assign page_sub_count = page_low && (int'(low_index) == WordSubCount);
  // Without the sequencer SUB_COUNT is a removed register and is never refused.
  assign shadow_refused = (page_shadow || (page_sub_count && PROGRESSIVE_EN)) && busy_i;
  assign error          = !mapped || (pwrite_i && (read_only || shadow_refused));

  logic write_ok;
  logic low_write;

  assign write     = access && pwrite_i;
  assign write_ok  = write && !error;
  assign low_write = write_ok && page_low;

  // ==========================================================================
  // First page read data
  // ==========================================================================

  localparam id_word_t IdWord = '{
    magic:       IdMagic,
    major:       IdVersionMajor,
    minor:       IdVersionMinor,
    domains:     8'(NUM_DOMAINS),
    reserved:    '0,
    droop:       DROOP_EN,
    progressive: PROGRESSIVE_EN,
    preempt:     PREEMPT_EN
  };

  word_t low_data;

  always_comb begin
    low_data = '0;
    case (int'(low_index))
      WordId:            low_data = IdWord;
      WordStatus:        low_data = word_t'({hold_i, busy_i});
      WordResult: begin
        low_data = {10'd0, result_i.module_id, 4'd0, result_i.entry, result_i.domain,
                    result_i.code};
      end
      WordIrqStatus:     low_data = word_t'(irq_status_i);
      WordIrqEnable:     low_data = word_t'(irq_enable_i);
      WordAging:         low_data = word_t'(global_cfg_i.aging_threshold);
      WordMonitor: begin
        low_data = {8'd0, global_cfg_i.stuck_limit, 12'd0, global_cfg_i.chatter_limit};
      end
      WordAccessFlag0:   low_data = access_flags_i[31:0];
      WordAccessFlag1:   low_data = access_flags_i[63:32];
      WordHintFlag0:     low_data = hint_flags_i[31:0];
      WordHintFlag1:     low_data = hint_flags_i[63:32];
      WordSensorFault:   low_data = word_t'(fault_flags_i);
      WordSensorThresh: begin
        low_data = {8'd0, droop_cfg_i.hysteresis, droop_cfg_i.heavy_threshold,
                    droop_cfg_i.light_threshold};
      end
      WordSensorRange:   low_data = {16'd0, droop_cfg_i.range_high, droop_cfg_i.range_low};
      WordSensorRun:     low_data = {16'd0, droop_cfg_i.release_count, 5'd0,
                                     droop_cfg_i.persistence};
      WordSensorStuck:   low_data = word_t'(droop_cfg_i.stuck_count);
      WordSensorMissing: low_data = word_t'(droop_cfg_i.missing_count);
      WordSubCount:      low_data = word_t'(sub_count_i);
      default: begin
        for (int unsigned i = 0; i < SensorKindWords; i++) begin
          if (int'(low_index) == WordSensorKind0 + i) begin
            for (int unsigned k = 0; k < EntriesPerWord; k++) begin
              if (EntriesPerWord * i + k < NUM_DOMAINS) begin
                low_data[8*k+:$bits(sensor_fault_t)] = sensor_fault_i[EntriesPerWord*i+k];
              end
            end
          end
        end
        for (int unsigned r = 0; r < EffectiveWords; r++) begin
          if (int'(low_index) == WordEffective0 + r) low_data = word_t'(effective_i[r]);
        end
      end
    endcase
    // Sensor registers of a build without the droop loop read as zero
    if (!DROOP_EN && (int'(low_index) >= WordSensorThresh)
        && (int'(low_index) < WordSensorKind0 + SensorKindWords)) begin
      low_data = '0;
    end
  end

  // A write merges its strobed lanes into the word as it reads now.
  assign low_merged_o = merge(low_data, pwdata_i, lane_mask);

  // ==========================================================================
  // Telemetry read data
  // ==========================================================================

  word_t telemetry_data;

  always_comb begin
    telemetry_data = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      if (telemetry_domain == domain_id_t'(d)) begin
        case (telemetry_index)
          2'd0:    telemetry_data = denied_count_i[d];
          2'd1:    telemetry_data = throttle_count_i[d];
          2'd2:    telemetry_data = word_t'(ramp_up_i[d]);
          default: telemetry_data = word_t'(ramp_down_i[d]);
        endcase
      end
    end
  end

  // ==========================================================================
  // Read mux and outputs
  // ==========================================================================

  word_t read_data;

  always_comb begin
    read_data = '0;
    if (page_low) read_data = low_data;
    if (page_shadow) read_data = shadow_data_i;
    if (page_module) read_data = module_data_i;
    if (page_telemetry) read_data = telemetry_data;
  end

  assign pready_o  = access;
  assign pslverr_o = access && error;
  assign prdata_o  = (access && !pwrite_i && !error) ? read_data : '0;

  assign low_write_o     = low_write;
  assign low_index_o     = low_index;
  assign shadow_write_o  = write_ok && page_shadow;
  assign shadow_domain_o = shadow_domain;
  assign shadow_index_o  = shadow_index;
  assign module_write_o  = write_ok && page_module;
  assign module_index_o  = module_index;
  assign write_data_o    = pwdata_i;
  assign lane_mask_o     = lane_mask;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // APB handshake
  `BDT_ASSERT(ReadyOnlyInAccess, pready_o |-> psel_i && penable_i)
  `BDT_ASSERT(ReadyInEveryAccess, psel_i && penable_i |-> pready_o)
  `BDT_ASSERT(ErrorOnlyWithReady, pslverr_o |-> pready_o)
  `BDT_ASSERT(DataOnlyOnRead, prdata_o != '0 |-> pready_o && !pwrite_i && !pslverr_o)

  // Refusals and decoded writes
  `BDT_ASSERT(RefusedWhileBusy,
              busy_i && write && (page_shadow || (page_sub_count && PROGRESSIVE_EN)) |-> pslverr_o)
  `BDT_ASSERT(ReadOnlyRefused, write && read_only |-> pslverr_o)
  `BDT_ASSERT(UnmappedRefused, access && !mapped |-> pslverr_o)
  `BDT_ASSERT(WriteOnlyWhenAccepted, low_write_o || shadow_write_o || module_write_o
                                     |-> pready_o && pwrite_i && !pslverr_o)
  `BDT_ASSERT(OnePageWritten, $onehot0({low_write_o, shadow_write_o, module_write_o}))

endmodule
