// ============================================================================
// bdt_regs_pkg.sv : register map and word layouts
// ============================================================================

package bdt_regs_pkg;

  import bdt_pkg::*;

  // Every part of the register unit uses only some of the map
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Address map
  // ==========================================================================

  typedef logic [ApbDataWidth-1:0] word_t;

  localparam int unsigned LowIndexWidth    = 6;
  localparam int unsigned ShadowIndexWidth = 4;

  typedef logic [LowIndexWidth-1:0]    low_index_t;
  typedef logic [ShadowIndexWidth-1:0] shadow_index_t;

  // Word indices of the first page
  localparam int unsigned WordId            = 'h000 / 4;
  localparam int unsigned WordCtrl          = 'h004 / 4;
  localparam int unsigned WordStatus        = 'h008 / 4;
  localparam int unsigned WordResult        = 'h00C / 4;
  localparam int unsigned WordIrqStatus     = 'h010 / 4;
  localparam int unsigned WordIrqEnable     = 'h014 / 4;
  localparam int unsigned WordAging         = 'h018 / 4;
  localparam int unsigned WordMonitor       = 'h01C / 4;
  localparam int unsigned WordAccessFlag0   = 'h020 / 4;
  localparam int unsigned WordAccessFlag1   = 'h024 / 4;
  localparam int unsigned WordHintFlag0     = 'h028 / 4;
  localparam int unsigned WordHintFlag1     = 'h02C / 4;
  localparam int unsigned WordSensorFault   = 'h030 / 4;
  localparam int unsigned WordSensorThresh  = 'h040 / 4;
  localparam int unsigned WordSensorRange   = 'h044 / 4;
  localparam int unsigned WordSensorRun     = 'h048 / 4;
  localparam int unsigned WordSensorStuck   = 'h04C / 4;
  localparam int unsigned WordSensorMissing = 'h050 / 4;
  localparam int unsigned WordSensorKind0   = 'h060 / 4;
  localparam int unsigned SensorKindWords   = 4;
  localparam int unsigned WordSubCount      = 'h070 / 4;
  localparam int unsigned WordEffective0    = 'h080 / 4;
  localparam int unsigned EffectiveWords    = MaxProgressive;

  // Words of a domain shadow block
  localparam int unsigned ShadowOrder0         = 0;
  localparam int unsigned ShadowOrder1         = 1;
  localparam int unsigned ShadowEntry0         = 2;
  localparam int unsigned ShadowBudget         = 5;
  localparam int unsigned ShadowWindow         = 6;
  localparam int unsigned ShadowFallbackBudget = 7;
  localparam int unsigned ShadowFallbackWindow = 8;
  localparam int unsigned ShadowWords          = 9;

  localparam int unsigned OrdersPerWord  = ApbDataWidth / EntryIdWidth;
  localparam int unsigned EntriesPerWord = ApbDataWidth / 8;

  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Identification
  // ==========================================================================

  localparam logic [7:0] IdMagic        = 8'hBD;
  localparam logic [3:0] IdVersionMajor = 4'd1;
  localparam logic [3:0] IdVersionMinor = 4'd0;

  typedef struct packed {
    logic [7:0] magic;
    logic [3:0] major;
    logic [3:0] minor;
    logic [7:0] domains;
    logic [4:0] reserved;
    logic       droop;
    logic       progressive;
    logic       preempt;
  } id_word_t;

  // ==========================================================================
  // Word layouts
  // ==========================================================================

  function automatic logic low_hit(input low_index_t index, input int unsigned target);
    return int'(index) == target;
  endfunction

  function automatic word_t merge(input word_t old_word, input word_t new_word, input word_t mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  function automatic word_t shadow_word(input domain_cfg_t cfg, input int unsigned index);
    word_t word;
    word = '0;
    case (index)
      ShadowOrder0, ShadowOrder1: begin
        for (int unsigned k = 0; k < OrdersPerWord; k++) begin
          if ((index - ShadowOrder0) * OrdersPerWord + k < MaxEntries) begin
            word[k*EntryIdWidth+:EntryIdWidth] = cfg.order[(index-ShadowOrder0)*OrdersPerWord+k];
          end
        end
      end
      ShadowEntry0, ShadowEntry0 + 1, ShadowEntry0 + 2: begin
        for (int unsigned k = 0; k < EntriesPerWord; k++) begin
          word[8*k+7]            = cfg.entry[(index-ShadowEntry0)*EntriesPerWord+k].enable;
          word[8*k+:WeightWidth] = cfg.entry[(index-ShadowEntry0)*EntriesPerWord+k].weight;
        end
      end
      ShadowBudget:         word = {16'd0, cfg.normal.down, cfg.normal.up};
      ShadowWindow:         word = {6'd0, cfg.normal.window_down, 6'd0, cfg.normal.window_up};
      ShadowFallbackBudget: word = {16'd0, cfg.fallback.down, cfg.fallback.up};
      ShadowFallbackWindow: word = {6'd0, cfg.fallback.window_down, 6'd0, cfg.fallback.window_up};
      default:              word = '0;
    endcase
    return word;
  endfunction

  // Reserved bits of the word are dropped by the field layout.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic domain_cfg_t shadow_update(input domain_cfg_t cfg, input int unsigned index,
                                                input word_t word);
    domain_cfg_t result;
    result = cfg;
    case (index)
      ShadowOrder0, ShadowOrder1: begin
        for (int unsigned k = 0; k < OrdersPerWord; k++) begin
          if ((index - ShadowOrder0) * OrdersPerWord + k < MaxEntries) begin
            result.order[(index-ShadowOrder0)*OrdersPerWord+k] = word[k*EntryIdWidth+:EntryIdWidth];
          end
        end
      end
      ShadowEntry0, ShadowEntry0 + 1, ShadowEntry0 + 2: begin
        for (int unsigned k = 0; k < EntriesPerWord; k++) begin
          result.entry[(index-ShadowEntry0)*EntriesPerWord+k].enable = word[8*k+7];
          result.entry[(index-ShadowEntry0)*EntriesPerWord+k].weight = word[8*k+:WeightWidth];
        end
      end
      ShadowBudget: begin
        result.normal.up   = word[7:0];
        result.normal.down = word[15:8];
      end
      ShadowWindow: begin
        result.normal.window_up   = word[9:0];
        result.normal.window_down = word[25:16];
      end
      ShadowFallbackBudget: begin
        result.fallback.up   = word[7:0];
        result.fallback.down = word[15:8];
      end
      ShadowFallbackWindow: begin
        result.fallback.window_up   = word[9:0];
        result.fallback.window_down = word[25:16];
      end
      default: result = cfg;
    endcase
    return result;
  endfunction

  function automatic module_cfg_t module_fields(input word_t word);
    return '{
      idle_threshold: word[9:0],
      residency:      word[15:10],
      settle:         word[21:16],
      deglitch:       word[23:22]
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic word_t module_word(input module_cfg_t cfg);
    return {8'd0, cfg.deglitch, cfg.settle, cfg.residency, cfg.idle_threshold};
  endfunction

endpackage
