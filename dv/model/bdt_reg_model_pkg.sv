// ============================================================================
// bdt_reg_model_pkg.sv : register, commit and telemetry model
// ============================================================================

package bdt_reg_model_pkg;

  import bdt_pkg::*;
  import bdt_model_pkg::*;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam int unsigned RegId           = 12'h000;
  localparam int unsigned RegCtrl         = 12'h004;
  localparam int unsigned RegStatus       = 12'h008;
  localparam int unsigned RegCommitResult = 12'h00C;
  localparam int unsigned RegIrqStatus    = 12'h010;
  localparam int unsigned RegIrqEnable    = 12'h014;
  localparam int unsigned RegAging        = 12'h018;
  localparam int unsigned RegMonitor      = 12'h01C;
  localparam int unsigned RegAccessFlag0  = 12'h020;
  localparam int unsigned RegAccessFlag1  = 12'h024;
  localparam int unsigned RegHintFlag0    = 12'h028;
  localparam int unsigned RegHintFlag1    = 12'h02C;
  localparam int unsigned RegSensorFault  = 12'h030;
  localparam int unsigned RegSensorThresh = 12'h040;
  localparam int unsigned RegSensorRange  = 12'h044;
  localparam int unsigned RegSensorRun    = 12'h048;
  localparam int unsigned RegSensorStuck  = 12'h04C;
  localparam int unsigned RegSensorMiss   = 12'h050;
  localparam int unsigned RegSensorKind0  = 12'h060;
  localparam int unsigned RegSubCount     = 12'h070;
  localparam int unsigned RegEffective0   = 12'h080;
  localparam int unsigned RegShadowBase   = 12'h400;
  localparam int unsigned RegShadowStride = 12'h040;
  localparam int unsigned RegModuleBase   = 12'h800;
  localparam int unsigned RegTelemBase    = 12'hA00;
  localparam int unsigned RegTelemStride  = 12'h010;

  // Words of a shadow block
  localparam int unsigned ShadowOrder0    = 12'h00;
  localparam int unsigned ShadowOrder1    = 12'h04;
  localparam int unsigned ShadowEntry0    = 12'h08;
  localparam int unsigned ShadowBudget    = 12'h14;
  localparam int unsigned ShadowWindow    = 12'h18;
  localparam int unsigned ShadowFbBudget  = 12'h1C;
  localparam int unsigned ShadowFbWindow  = 12'h20;

  localparam logic [7:0]  IdMagic         = 8'hBD;
  localparam logic [3:0]  IdMajor         = 4'd1;
  localparam logic [3:0]  IdMinor         = 4'd0;

  localparam int unsigned IrqDone         = 0;
  localparam int unsigned IrqRejected     = 1;
  localparam int unsigned IrqHintStuck    = 2;
  localparam int unsigned IrqAccess       = 3;
  localparam int unsigned IrqSensorFault  = 4;
  localparam int unsigned IrqBits         = 5;

  typedef enum int unsigned {
    RegUnmapped,
    RegReadOnly,
    RegWriteOnly,
    RegReadWrite,
    RegClearOnOne
  } reg_access_e;

  typedef enum int unsigned {
    ClassNone,
    ClassId,
    ClassCtrl,
    ClassStatus,
    ClassResult,
    ClassIrqStatus,
    ClassIrqEnable,
    ClassAging,
    ClassMonitor,
    ClassAccessFlag,
    ClassHintFlag,
    ClassSensorFault,
    ClassSensor,
    ClassSensorKind,
    ClassSubCount,
    ClassEffective,
    ClassShadow,
    ClassModule,
    ClassTelemetry
  } reg_class_e;

  typedef struct {
    reg_class_e  kind;
    reg_access_e access;
    int unsigned index;    // word of a group, domain or module
    int unsigned offset;   // byte offset in a shadow or telemetry block
  } reg_decode_t;

  // Response of one cycle at the APB ports
  typedef struct {
    bit                      ready;
    bit                      error;
    logic [ApbDataWidth-1:0] data;
  } apb_response_t;

  function automatic logic [31:0] lane_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int unsigned k = 0; k < 4; k++) mask[8*k+:8] = {8{strobe[k]}};
    return mask;
  endfunction

  // ==========================================================================
  // Model
  // ==========================================================================

  class bdt_reg_model;

    int unsigned num_modules;
    int unsigned num_domains;
    int unsigned num_entries;
    int unsigned num_progressive;
    floorplan_t  floorplan;
    progressive_map_t progressive_map;
    bit          preempt_en;
    bit          progressive_en;
    bit          droop_en;
    config_t     reset_cfg;
    bdt_model    model;

    // Configuration registers. The direct registers live in model.active_cfg.
    domain_cfg_array_t shadow;
    sub_count_array_t  shadow_sub;

    // Commit
    bit             busy;
    bit             hold;
    int unsigned    check_count;
    commit_result_t result;
    commit_result_t verdict;
    domain_cfg_array_t validated;
    sub_count_array_t  validated_sub;
    // Effective weight of each progressive entry, read in its domain's first
    // check stage
    bit                effective_read  [MaxDomains][MaxEntries];
    bit                effective_enable[MaxDomains][MaxEntries];
    int unsigned       effective_sample[MaxDomains][MaxEntries];

    // Interrupt
    logic [IrqBits-1:0] irq_status;
    logic [IrqBits-1:0] irq_enable;

    // Telemetry and the events of the last cycle not yet taken in
    longint unsigned denied_count   [MaxDomains];
    longint unsigned throttle_count [MaxDomains];
    int unsigned     ramp_up        [MaxDomains];
    int unsigned     ramp_down      [MaxDomains];
    int unsigned     event_denied   [MaxDomains];
    bit              event_throttle [MaxDomains];
    int              event_up       [MaxDomains];
    int              event_low      [MaxDomains];

    // Flag clears of the next cycle
    logic [MaxModules-1:0] access_clear_next;
    logic [MaxModules-1:0] hint_clear_next;
    logic [MaxDomains-1:0] fault_clear_next;

    // Access of the current cycle, decided before the clock edge
    bit                      access_valid;
    bit                      access_write;
    bit                      access_error;
    reg_decode_t             access_decode;
    logic [ApbDataWidth-1:0] access_wdata;
    logic [3:0]              access_strobe;

    // Observed inputs of the cycle before the clock edge
    bit          swap_now;
    bit          any_hint_flag;
    bit          any_access_flag;
    bit          any_fault;
    bit          throttle_now [MaxDomains];

    // Events of the last clock edge, for tests and checkers
    bit          commit_started;
    bit          swapped;
    bit          rejected;
    bit          decided;
    longint      cycle;
    longint      commit_cycle;
    longint      decision_cycle;
    longint      swap_cycle;
    int unsigned commits_done;
    int unsigned commits_rejected;

    function new(input int unsigned num_modules,
                 input int unsigned num_domains,
                 input int unsigned num_entries,
                 input int unsigned num_progressive,
                 input floorplan_t  floorplan,
                 input progressive_map_t progressive_map,
                 input config_t     reset_cfg,
                 input bit          preempt_en,
                 input bit          progressive_en,
                 input bit          droop_en,
                 input bdt_model    model);
      this.num_modules    = num_modules;
      this.num_domains    = num_domains;
      this.num_entries    = num_entries;
      this.num_progressive = num_progressive;
      this.floorplan      = floorplan;
      this.progressive_map = progressive_map;
      this.preempt_en     = preempt_en;
      this.progressive_en = progressive_en;
      this.droop_en       = droop_en;
      this.model          = model;
      this.reset_cfg      = reset_cfg;
      this.reset_cfg.domain    = clean_domains(reset_cfg.domain);
      this.reset_cfg.sub_count = clean_counts(reset_cfg.sub_count);
      commits_done     = 0;
      commits_rejected = 0;
      reset();
    endfunction

    // ========================================================================
    // Reserved fields and floorplan
    // ========================================================================

    function bit entry_holds_module(input int unsigned d, input int unsigned e);
      return d < num_domains && e < num_entries && floorplan[d][e].valid &&
             int'(floorplan[d][e].module_id) < int'(num_modules);
    endfunction

    // Order fields above the entry count and entries without a module hold zero.
    function domain_cfg_array_t clean_domains(input domain_cfg_array_t cfg);
      domain_cfg_array_t clean;
      clean = cfg;
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        if (d >= num_domains) begin
          clean[d] = '0;
          continue;
        end
        for (int unsigned e = 0; e < MaxEntries; e++) begin
          if (e >= num_entries) clean[d].order[e] = '0;
          if (!entry_holds_module(d, e)) clean[d].entry[e] = '0;
        end
      end
      return clean;
    endfunction

    function bit row_used(input int unsigned r);
      return progressive_en && r < num_progressive && progressive_map[r].sub_count != '0 &&
             int'(progressive_map[r].module_id) < int'(num_modules);
    endfunction

    function sub_count_array_t clean_counts(input sub_count_array_t counts);
      sub_count_array_t clean;
      clean = counts;
      for (int unsigned r = 0; r < MaxProgressive; r++) if (!row_used(r)) clean[r] = '0;
      return clean;
    endfunction

    // ========================================================================
    // Reset
    // ========================================================================

    // Puts the reset configuration into the block model as well; call before
    // model.reset().
    function void reset();
      model.active_cfg = reset_cfg;
      shadow           = reset_cfg.domain;
      validated        = reset_cfg.domain;
      shadow_sub       = reset_cfg.sub_count;
      validated_sub    = reset_cfg.sub_count;
      busy             = 1'b0;
      hold             = 1'b0;
      check_count      = 0;
      result           = '0;
      verdict          = '0;
      irq_status       = '0;
      irq_enable       = '0;
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        denied_count[d]   = 0;
        throttle_count[d] = 0;
        ramp_up[d]        = 0;
        ramp_down[d]      = 0;
        event_denied[d]   = 0;
        event_throttle[d] = 1'b0;
        event_up[d]       = 0;
        event_low[d]      = 0;
        throttle_now[d]   = 1'b0;
      end
      access_clear_next = '0;
      hint_clear_next   = '0;
      fault_clear_next  = '0;
      clear_effective_samples();
      access_valid      = 1'b0;
      swap_now          = 1'b0;
      commit_started    = 1'b0;
      swapped           = 1'b0;
      rejected          = 1'b0;
      decided           = 1'b0;
      commit_cycle      = -1;
      decision_cycle    = -1;
      swap_cycle        = -1;
      model.hold         = 1'b0;
      model.access_clear = '0;
      model.hint_clear   = '0;
      model.fault_clear  = '0;
    endfunction

    // ========================================================================
    // Address decode
    // ========================================================================

    function reg_decode_t decode(input logic [ApbAddrWidth-1:0] paddr);
      reg_decode_t result_decode;
      int unsigned address;
      address = int'({paddr[ApbAddrWidth-1:2], 2'b00});
      result_decode = '{kind: ClassNone, access: RegUnmapped, index: 0, offset: 0};
      if (address >= RegShadowBase && address < RegModuleBase) begin
        result_decode.index  = (address - RegShadowBase) / RegShadowStride;
        result_decode.offset = (address - RegShadowBase) % RegShadowStride;
        if (result_decode.index < num_domains && result_decode.offset <= ShadowFbWindow) begin
          result_decode.kind   = ClassShadow;
          result_decode.access = RegReadWrite;
        end
        return result_decode;
      end
      if (address >= RegModuleBase && address < RegModuleBase + 4 * MaxModules) begin
        result_decode.index = (address - RegModuleBase) / 4;
        if (result_decode.index < num_modules) begin
          result_decode.kind   = ClassModule;
          result_decode.access = RegReadWrite;
        end
        return result_decode;
      end
      if (address >= RegTelemBase && address < RegTelemBase + RegTelemStride * MaxDomains) begin
        result_decode.index  = (address - RegTelemBase) / RegTelemStride;
        result_decode.offset = (address - RegTelemBase) % RegTelemStride;
        if (result_decode.index < num_domains) begin
          result_decode.kind   = ClassTelemetry;
          result_decode.access = RegReadOnly;
        end
        return result_decode;
      end
      if (address >= RegSensorKind0 && address < RegSensorKind0 + 16) begin
        result_decode.kind   = ClassSensorKind;
        result_decode.access = RegReadOnly;
        result_decode.index  = (address - RegSensorKind0) / 4;
        return result_decode;
      end
      if (address >= RegEffective0 && address < RegEffective0 + 4 * MaxProgressive) begin
        result_decode.kind   = ClassEffective;
        result_decode.access = RegReadOnly;
        result_decode.index  = (address - RegEffective0) / 4;
        return result_decode;
      end
      if (address >= RegSensorThresh && address <= RegSensorMiss) begin
        result_decode.kind   = ClassSensor;
        result_decode.access = RegReadWrite;
        result_decode.index  = (address - RegSensorThresh) / 4;
        return result_decode;
      end
      case (address)
        RegId:           result_decode = '{ClassId, RegReadOnly, 0, 0};
        RegCtrl:         result_decode = '{ClassCtrl, RegWriteOnly, 0, 0};
        RegStatus:       result_decode = '{ClassStatus, RegReadOnly, 0, 0};
        RegCommitResult: result_decode = '{ClassResult, RegReadOnly, 0, 0};
        RegIrqStatus:    result_decode = '{ClassIrqStatus, RegClearOnOne, 0, 0};
        RegIrqEnable:    result_decode = '{ClassIrqEnable, RegReadWrite, 0, 0};
        RegAging:        result_decode = '{ClassAging, RegReadWrite, 0, 0};
        RegMonitor:      result_decode = '{ClassMonitor, RegReadWrite, 0, 0};
        RegAccessFlag0:  result_decode = '{ClassAccessFlag, RegClearOnOne, 0, 0};
        RegAccessFlag1:  result_decode = '{ClassAccessFlag, RegClearOnOne, 1, 0};
        RegHintFlag0:    result_decode = '{ClassHintFlag, RegClearOnOne, 0, 0};
        RegHintFlag1:    result_decode = '{ClassHintFlag, RegClearOnOne, 1, 0};
        RegSensorFault:  result_decode = '{ClassSensorFault, RegClearOnOne, 0, 0};
        RegSubCount:     result_decode = '{ClassSubCount, RegReadWrite, 0, 0};
        default: ;
      endcase
      return result_decode;
    endfunction

    // ========================================================================
    // Register images
    // ========================================================================

    function logic [31:0] id_value();
      return {IdMagic, IdMajor, IdMinor, 8'(num_domains), 5'd0, droop_en, progressive_en, preempt_en};
    endfunction

    function logic [31:0] shadow_word(input domain_cfg_array_t cfg, input int unsigned d,
                                      input int unsigned offset);
      logic [31:0] value;
      budget_set_t budget;
      value = '0;
      case (offset)
        ShadowOrder0: for (int unsigned p = 0; p < 8; p++) value[4*p+:4] = cfg[d].order[p];
        ShadowOrder1: for (int unsigned p = 8; p < 12; p++) value[4*(p-8)+:4] = cfg[d].order[p];
        ShadowBudget, ShadowFbBudget: begin
          budget = (offset == ShadowBudget) ? cfg[d].normal : cfg[d].fallback;
          value[7:0]  = budget.up;
          value[15:8] = budget.down;
        end
        ShadowWindow, ShadowFbWindow: begin
          budget = (offset == ShadowWindow) ? cfg[d].normal : cfg[d].fallback;
          value[9:0]   = budget.window_up;
          value[25:16] = budget.window_down;
        end
        default: begin
          for (int unsigned k = 0; k < 4; k++) begin
            int unsigned e;
            e = 4 * ((offset - ShadowEntry0) / 4) + k;
            value[8*k+7]   = cfg[d].entry[e].enable;
            value[8*k+:5]  = cfg[d].entry[e].weight;
          end
        end
      endcase
      return value;
    endfunction

    function void set_shadow_word(input int unsigned d, input int unsigned offset,
                                  input logic [31:0] value);
      case (offset)
        ShadowOrder0: for (int unsigned p = 0; p < 8; p++) shadow[d].order[p] = value[4*p+:4];
        ShadowOrder1: for (int unsigned p = 8; p < 12; p++) shadow[d].order[p] = value[4*(p-8)+:4];
        ShadowBudget: begin
          shadow[d].normal.up   = value[7:0];
          shadow[d].normal.down = value[15:8];
        end
        ShadowFbBudget: begin
          shadow[d].fallback.up   = value[7:0];
          shadow[d].fallback.down = value[15:8];
        end
        ShadowWindow: begin
          shadow[d].normal.window_up   = value[9:0];
          shadow[d].normal.window_down = value[25:16];
        end
        ShadowFbWindow: begin
          shadow[d].fallback.window_up   = value[9:0];
          shadow[d].fallback.window_down = value[25:16];
        end
        default: begin
          for (int unsigned k = 0; k < 4; k++) begin
            int unsigned e;
            e = 4 * ((offset - ShadowEntry0) / 4) + k;
            shadow[d].entry[e].enable = value[8*k+7];
            shadow[d].entry[e].weight = value[8*k+:5];
          end
        end
      endcase
      shadow = clean_domains(shadow);
    endfunction

    function logic [31:0] module_word(input int unsigned m);
      module_cfg_t cfg;
      cfg = model.active_cfg.module_cfg[m];
      return {8'd0, cfg.deglitch, cfg.settle, cfg.residency, cfg.idle_threshold};
    endfunction

    function logic [31:0] sensor_word(input int unsigned index);
      droop_cfg_t cfg;
      logic [31:0] value;
      cfg   = model.active_cfg.droop_cfg;
      value = '0;
      if (!droop_en) return value;
      case (index)
        0: value = {8'd0, cfg.hysteresis, cfg.heavy_threshold, cfg.light_threshold};
        1: value = {16'd0, cfg.range_high, cfg.range_low};
        2: value = {16'd0, cfg.release_count, 5'd0, cfg.persistence};
        3: value = {20'd0, cfg.stuck_count};
        4: value = {20'd0, cfg.missing_count};
        default: ;
      endcase
      return value;
    endfunction

    function void set_sensor_word(input int unsigned index, input logic [31:0] value);
      if (!droop_en) return;
      case (index)
        0: begin
          model.active_cfg.droop_cfg.light_threshold = value[7:0];
          model.active_cfg.droop_cfg.heavy_threshold = value[15:8];
          model.active_cfg.droop_cfg.hysteresis      = value[23:16];
        end
        1: begin
          model.active_cfg.droop_cfg.range_low  = value[7:0];
          model.active_cfg.droop_cfg.range_high = value[15:8];
        end
        2: begin
          model.active_cfg.droop_cfg.persistence   = value[2:0];
          model.active_cfg.droop_cfg.release_count = value[15:8];
        end
        3: model.active_cfg.droop_cfg.stuck_count   = value[11:0];
        4: model.active_cfg.droop_cfg.missing_count = value[11:0];
        default: ;
      endcase
    endfunction

    function bit access_flag(input int unsigned m);
      return m < num_modules && model.flagged(m);
    endfunction

    function bit hint_flag(input int unsigned m);
      return preempt_en && m < num_modules && model.hint_flag[m];
    endfunction

    function sensor_fault_t fault_of(input int unsigned d);
      if (!droop_en || d >= num_domains) return '0;
      return model.droop[d].fault();
    endfunction

    function logic [31:0] telemetry_word(input int unsigned d, input int unsigned offset);
      case (offset)
        0:  return denied_count[d][31:0];
        4:  return throttle_count[d][31:0];
        8:  return {16'd0, 16'(ramp_up[d])};
        default: return {16'd0, 16'(ramp_down[d])};
      endcase
    endfunction

    // EFFECTIVE word of a progressive row: weights of slots 0 to 3, the count and
    // the enables
    function logic [31:0] effective_word(input int unsigned row);
      logic [31:0]     value;
      prog_effective_t pair;
      value = '0;
      pair  = model.effective_of(row);
      for (int unsigned k = 0; k < MaxModuleDomains; k++) value[5*k+:5] = pair.weight[k];
      value[23:20] = pair.count;
      for (int unsigned k = 0; k < MaxModuleDomains; k++) value[24+k] = pair.enable[k];
      return value;
    endfunction

    // Value of a register in the current cycle, as a read returns it
    function logic [31:0] read_value(input reg_decode_t where);
      logic [31:0] value;
      value = '0;
      case (where.kind)
        ClassId:        value = id_value();
        ClassStatus:    value = {30'd0, hold, busy};
        ClassResult:    value = {10'd0, result.module_id, 4'd0, result.entry, result.domain,
                                 result.code};
        ClassIrqStatus: value = {27'd0, irq_status};
        ClassIrqEnable: value = {27'd0, irq_enable};
        ClassAging:     value = {24'd0, model.active_cfg.global_cfg.aging_threshold};
        ClassMonitor: begin
          value[23:16] = model.active_cfg.global_cfg.stuck_limit;
          value[3:0]   = model.active_cfg.global_cfg.chatter_limit;
        end
        ClassAccessFlag: begin
          for (int unsigned k = 0; k < 32; k++) value[k] = access_flag(32 * where.index + k);
        end
        ClassHintFlag: begin
          for (int unsigned k = 0; k < 32; k++) value[k] = hint_flag(32 * where.index + k);
        end
        ClassSensorFault: begin
          for (int unsigned d = 0; d < MaxDomains; d++) value[d] = (fault_of(d) != '0);
        end
        ClassSensor:    value = sensor_word(where.index);
        ClassSensorKind: begin
          for (int unsigned k = 0; k < 4; k++) value[8*k+:5] = fault_of(4 * where.index + k);
        end
        ClassShadow:    value = shadow_word(shadow, where.index, where.offset);
        ClassSubCount: begin
          for (int unsigned r = 0; r < MaxProgressive; r++) value[4*r+:4] = shadow_sub[r];
        end
        ClassEffective: value = effective_word(where.index);
        ClassModule:    value = module_word(where.index);
        ClassTelemetry: value = telemetry_word(where.index, where.offset);
        default: ;
      endcase
      return value;
    endfunction

    // Register value for tests, with the decode of the address
    function logic [31:0] peek(input logic [ApbAddrWidth-1:0] paddr);
      return read_value(decode(paddr));
    endfunction

    // ========================================================================
    // APB response of the current cycle, before the clock edge
    // ========================================================================

    function apb_response_t respond(input bit                      reset_n,
                                    input logic                    psel,
                                    input logic                    penable,
                                    input logic                    pwrite,
                                    input logic [ApbAddrWidth-1:0] paddr,
                                    input logic [ApbDataWidth-1:0] pwdata,
                                    input logic [3:0]              pstrb);
      apb_response_t response;
      reg_decode_t   where;
      bit            error;
      response     = '{ready: 1'b0, error: 1'b0, data: '0};
      access_valid = 1'b0;
      if (!(reset_n && psel === 1'b1 && penable === 1'b1)) return response;

      where = decode(paddr);
      error = (where.access == RegUnmapped) ||
              (pwrite && where.access == RegReadOnly) ||
              (pwrite && busy && (where.kind == ClassShadow ||
                                  (where.kind == ClassSubCount && progressive_en)));
      response.ready = 1'b1;
      response.error = error;
      if (!pwrite && !error) response.data = read_value(where);

      access_valid  = 1'b1;
      access_write  = pwrite;
      access_error  = error;
      access_decode = where;
      access_wdata  = pwdata;
      access_strobe = pstrb;
      return response;
    endfunction

    // ========================================================================
    // Before the block model's clock edge
    // ========================================================================

    function void clear_effective_samples();
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        for (int unsigned e = 0; e < MaxEntries; e++) begin
          effective_read[d][e]   = 1'b0;
          effective_enable[d][e] = 1'b0;
          effective_sample[d][e] = 0;
        end
      end
    endfunction

    // Progressive row of a module whose entries code 7 checks, or -1
    function int progressive_row_of(input int unsigned m);
      for (int unsigned r = 0; r < MaxProgressive; r++) begin
        if (row_used(r) && int'(progressive_map[r].module_id) == int'(m)) return r;
      end
      return -1;
    endfunction

    // Effective enables and weights of domain d as its first check stage reads
    // them. A row without a sequencer walks at those of the active set.
    function void sample_effective(input int unsigned d);
      int unsigned m;
      prog_effective_t pair;
      for (int unsigned e = 0; e < MaxEntries; e++) begin
        effective_read[d][e] = 1'b0;
        if (!entry_holds_module(d, e)) continue;
        m = int'(floorplan[d][e].module_id);
        if (progressive_row_of(m) < 0) continue;
        pair = model.effective_of(progressive_row_of(m));
        for (int unsigned k = 0; k < model.slot_count[m]; k++) begin
          if (model.slot_domain[m][k] == d) begin
            effective_read[d][e]   = 1'b1;
            effective_enable[d][e] = pair.enable[k];
            effective_sample[d][e] = int'(pair.weight[k]);
          end
        end
      end
    endfunction

    function void before_step();
      if (busy && !hold && check_count < num_domains) sample_effective(check_count);
      swap_now = hold && !model.adm.s2_busy();
      model.hold         = hold;
      model.access_clear = access_clear_next;
      model.hint_clear   = hint_clear_next;
      model.fault_clear  = fault_clear_next;
      any_access_flag = 1'b0;
      any_hint_flag   = 1'b0;
      any_fault       = 1'b0;
      for (int unsigned m = 0; m < num_modules; m++) begin
        if (access_flag(m)) any_access_flag = 1'b1;
        if (hint_flag(m)) any_hint_flag = 1'b1;
      end
      for (int unsigned d = 0; d < num_domains; d++) begin
        if (fault_of(d) != '0) any_fault = 1'b1;
        throttle_now[d] = (model.throttle_o(d) != ThrottleNone);
      end
    endfunction

    // ========================================================================
    // Validation of a shadow set (Section on the commit)
    // ========================================================================

    function commit_result_t validate(input domain_cfg_array_t cfg,
                                      input sub_count_array_t  counts);
      commit_result_t verdict_value;
      bit             seen    [MaxEntries];
      bit             covered [MaxModules];
      budget_set_t    budget;
      int unsigned    e;
      int unsigned    w;
      verdict_value = '0;
      for (int unsigned m = 0; m < MaxModules; m++) covered[m] = 1'b0;
      for (int unsigned d = 0; d < num_domains; d++) begin
        for (int unsigned k = 0; k < MaxEntries; k++) seen[k] = 1'b0;
        for (int unsigned p = 0; p < num_entries; p++) begin
          e = int'(cfg[d].order[p]);
          if (e >= num_entries || seen[e]) begin
            return '{module_id: '0, entry: entry_id_t'(p), domain: domain_id_t'(d),
                     code: CommitOrder};
          end
          seen[e] = 1'b1;
        end
        for (int unsigned pass = 0; pass < 2; pass++) begin
          budget = (pass == 0) ? cfg[d].normal : cfg[d].fallback;
          for (e = 0; e < num_entries; e++) begin
            if (!entry_holds_module(d, e) || !cfg[d].entry[e].enable) continue;
            w = int'(cfg[d].entry[e].weight);
            if (w > int'(budget.up) || w > int'(budget.down) || w > int'(budget.window_up) ||
                w > int'(budget.window_down)) begin
              return '{module_id: '0, entry: entry_id_t'(e), domain: domain_id_t'(d),
                       code: (pass == 0) ? CommitWeightNormal : CommitWeightFallback};
            end
          end
        end
        // Code 7: weights a progressive module can still walk at, whatever
        // the shadow enable
        for (e = 0; e < num_entries; e++) begin
          if (!entry_holds_module(d, e) || !effective_read[d][e]) continue;
          for (int unsigned pass = 0; pass < 4; pass++) begin
            if (pass < 2 && !effective_enable[d][e]) continue;
            if (pass >= 2 && !model.active_cfg.domain[d].entry[e].enable) continue;
            budget = (pass % 2 == 0) ? cfg[d].normal : cfg[d].fallback;
            w = (pass < 2) ? effective_sample[d][e] : int'(model.active_cfg.domain[d].entry[e].weight);
            if (w > int'(budget.up) || w > int'(budget.down) || w > int'(budget.window_up) ||
                w > int'(budget.window_down)) begin
              return '{module_id: floorplan[d][e].module_id, entry: entry_id_t'(e),
                       domain: domain_id_t'(d), code: CommitWeightInUse};
            end
          end
        end
        for (e = 0; e < num_entries; e++) begin
          if (entry_holds_module(d, e) && cfg[d].entry[e].enable) begin
            covered[floorplan[d][e].module_id] = 1'b1;
          end
        end
      end
      for (int unsigned m = 0; m < num_modules; m++) begin
        if (covered[m]) continue;
        for (int unsigned d = 0; d < num_domains; d++) begin
          for (e = 0; e < num_entries; e++) begin
            if (entry_holds_module(d, e) && int'(floorplan[d][e].module_id) == m) begin
              return '{module_id: module_id_t'(m), entry: entry_id_t'(e),
                       domain: domain_id_t'(d), code: CommitNoDomain};
            end
          end
        end
      end
      for (int unsigned r = 0; r < MaxProgressive; r++) begin
        if (!row_used(r)) continue;
        if (counts[r] == '0 || counts[r] > progressive_map[r].sub_count) begin
          return '{module_id: progressive_map[r].module_id, entry: entry_id_t'(r),
                   domain: '0, code: CommitSubCount};
        end
      end
      verdict_value.code = CommitDone;
      return verdict_value;
    endfunction

    // Domains whose order, classes or candidates change with a swap. The
    // entries of a sequenced module are shared whatever their enables.
    function logic [MaxDomains-1:0] reload_mask(input domain_cfg_array_t old_cfg,
                                                input domain_cfg_array_t new_cfg);
      logic [MaxDomains-1:0] mask;
      int unsigned           old_count [MaxModules];
      int unsigned           new_count [MaxModules];
      int unsigned           module_id;
      mask = '0;
      for (int unsigned m = 0; m < MaxModules; m++) begin
        old_count[m] = 0;
        new_count[m] = 0;
      end
      for (int unsigned d = 0; d < num_domains; d++) begin
        for (int unsigned e = 0; e < num_entries; e++) begin
          if (!entry_holds_module(d, e)) continue;
          module_id = int'(floorplan[d][e].module_id);
          if (old_cfg[d].entry[e].enable) old_count[module_id]++;
          if (new_cfg[d].entry[e].enable) new_count[module_id]++;
        end
      end
      for (int unsigned d = 0; d < num_domains; d++) begin
        for (int unsigned p = 0; p < num_entries; p++) begin
          if (old_cfg[d].order[p] != new_cfg[d].order[p]) mask[d] = 1'b1;
        end
        for (int unsigned e = 0; e < num_entries; e++) begin
          if (!entry_holds_module(d, e)) continue;
          module_id = int'(floorplan[d][e].module_id);
          if (old_cfg[d].entry[e].enable != new_cfg[d].entry[e].enable) mask[d] = 1'b1;
          if (new_cfg[d].entry[e].enable && old_cfg[d].entry[e].enable &&
              !model.is_progressive(module_id) &&
              ((old_count[module_id] > 1) != (new_count[module_id] > 1))) begin
            mask[d] = 1'b1;
          end
        end
      end
      return mask;
    endfunction

    // ========================================================================
    // After the block model's clock edge: registers at the end of the cycle
    // ========================================================================

    function void after_step(input longint now);
      logic [31:0]        mask;
      logic [31:0]        value;
      logic [IrqBits-1:0] irq_set;
      logic [IrqBits-1:0] irq_clear;
      bit                 clear_counters;
      bit                 start_commit;
      int unsigned        base;
      domain_cfg_array_t  old_cfg;
      bit                 busy_before;

      cycle             = now;
      busy_before       = busy;
      commit_started    = 1'b0;
      swapped           = 1'b0;
      rejected          = 1'b0;
      decided           = 1'b0;
      access_clear_next = '0;
      hint_clear_next   = '0;
      fault_clear_next  = '0;
      irq_set           = '0;
      irq_clear         = '0;
      clear_counters    = 1'b0;
      start_commit      = 1'b0;
      model.set_reload('0);

      // Interrupt sources of the cycle
      irq_set[IrqHintStuck]   = any_hint_flag;
      irq_set[IrqAccess]      = any_access_flag;
      irq_set[IrqSensorFault] = any_fault;

      // Commit sequence
      if (busy && !hold) begin
        check_count++;
        if (check_count == num_domains + 2) begin
          decided        = 1'b1;
          decision_cycle = now;
          verdict        = validate(shadow, shadow_sub);
          if (verdict.code == CommitDone) begin
            hold          = 1'b1;
            validated     = shadow;
            validated_sub = shadow_sub;
          end else begin
            busy     = 1'b0;
            result   = verdict;
            rejected = 1'b1;
            irq_set[IrqRejected] = 1'b1;
            commits_rejected++;
          end
        end
      end else if (hold && swap_now) begin
        old_cfg = model.active_cfg.domain;
        model.active_cfg.domain    = validated;
        model.active_cfg.sub_count = validated_sub;
        model.adm.set_config(validated, model.active_cfg.global_cfg.aging_threshold);
        model.set_reload(reload_mask(model.effective_view(old_cfg), model.effective_view(validated)));
        hold       = 1'b0;
        busy       = 1'b0;
        result     = '0;
        result.code = CommitDone;
        swapped    = 1'b1;
        swap_cycle = now;
        irq_set[IrqDone] = 1'b1;
        commits_done++;
      end

      // Write of the cycle
      if (access_valid && access_write && !access_error) begin
        mask  = lane_mask(access_strobe);
        value = (read_value(access_decode) & ~mask) | (access_wdata & mask);
        case (access_decode.kind)
          ClassCtrl: begin
            if (access_strobe[0] && access_wdata[0] && !busy_before) start_commit = 1'b1;
            if (access_strobe[0] && access_wdata[1]) clear_counters = 1'b1;
          end
          ClassIrqStatus: irq_clear = IrqBits'(access_wdata & mask);
          ClassIrqEnable: begin
            irq_enable = value[IrqBits-1:0];
            if (!preempt_en) irq_enable[IrqHintStuck] = 1'b0;
            if (!droop_en) irq_enable[IrqSensorFault] = 1'b0;
          end
          ClassAging: begin
            model.active_cfg.global_cfg.aging_threshold = value[7:0];
            model.adm.set_config(model.active_cfg.domain, value[7:0]);
          end
          ClassMonitor: begin
            model.active_cfg.global_cfg.chatter_limit = value[3:0];
            model.active_cfg.global_cfg.stuck_limit   = value[23:16];
          end
          ClassAccessFlag: begin
            base = 32 * access_decode.index;
            for (int unsigned k = 0; k < 32; k++) begin
              if (base + k < num_modules && access_wdata[k] && mask[k]) begin
                access_clear_next[base+k] = 1'b1;
              end
            end
          end
          ClassHintFlag: begin
            base = 32 * access_decode.index;
            for (int unsigned k = 0; k < 32; k++) begin
              if (preempt_en && base + k < num_modules && access_wdata[k] && mask[k]) begin
                hint_clear_next[base+k] = 1'b1;
              end
            end
          end
          ClassSensorFault: begin
            for (int unsigned d = 0; d < num_domains; d++) begin
              if (droop_en && access_wdata[d] && mask[d]) fault_clear_next[d] = 1'b1;
            end
          end
          ClassSensor: set_sensor_word(access_decode.index, value);
          ClassShadow: set_shadow_word(access_decode.index, access_decode.offset, value);
          ClassSubCount: begin
            for (int unsigned r = 0; r < MaxProgressive; r++) shadow_sub[r] = value[4*r+:4];
            shadow_sub = clean_counts(shadow_sub);
          end
          ClassModule: begin
            model.active_cfg.module_cfg[access_decode.index] = '{
              idle_threshold: value[9:0],
              residency:      value[15:10],
              settle:         value[21:16],
              deglitch:       value[23:22]
            };
          end
          default: ;
        endcase
      end
      if (start_commit) begin
        busy           = 1'b1;
        check_count    = 0;
        commit_started = 1'b1;
        commit_cycle   = now;
      end

      // Interrupt flags: setting wins over clearing
      if (!preempt_en) irq_set[IrqHintStuck] = 1'b0;
      if (!droop_en) irq_set[IrqSensorFault] = 1'b0;
      irq_status = (irq_status & ~irq_clear) | irq_set;

      // Telemetry: the events of the last cycle are taken in, those of this one wait
      for (int unsigned d = 0; d < num_domains; d++) begin
        if (clear_counters) begin
          denied_count[d]   = 0;
          throttle_count[d] = 0;
          ramp_up[d]        = 0;
          ramp_down[d]      = 0;
        end else begin
          denied_count[d] += event_denied[d];
          if (denied_count[d] > 64'hFFFF_FFFF) denied_count[d] = 64'hFFFF_FFFF;
          if (event_throttle[d] && throttle_count[d] < 64'hFFFF_FFFF) throttle_count[d]++;
          if (event_up[d] > int'(ramp_up[d])) ramp_up[d] = event_up[d];
          if (-event_low[d] > int'(ramp_down[d])) ramp_down[d] = -event_low[d];
        end
        event_denied[d]   = model.adm.denied(d);
        event_throttle[d] = droop_en && throttle_now[d];
        event_up[d]       = model.step_up[d];
        event_low[d]      = model.step_low[d];
      end
    endfunction

    // ========================================================================
    // Registered outputs
    // ========================================================================

    function bit irq_o();
      return (irq_status & irq_enable) != '0;
    endfunction

  endclass

endpackage
