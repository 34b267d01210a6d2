// ============================================================================
// bdt_pkg.sv : types, sizes and floorplan tables of the governor
// ============================================================================

package bdt_pkg;

  // Every build uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned MaxModules       = 64;
  localparam int unsigned MaxDomains       = 16;
  localparam int unsigned MaxEntries       = 12;
  localparam int unsigned MaxModuleDomains = 4;
  localparam int unsigned MaxProgressive   = 8;
  localparam int unsigned MaxSubEntries    = 8;
  localparam int unsigned WindowLength     = 8;

  localparam int unsigned ModuleIdWidth    = $clog2(MaxModules);
  localparam int unsigned DomainIdWidth    = $clog2(MaxDomains);
  localparam int unsigned EntryIdWidth     = $clog2(MaxEntries);
  localparam int unsigned WeightWidth      = 5;
  localparam int unsigned BudgetWidth      = 8;
  localparam int unsigned WindowBudgetWidth = 10;
  // Signed sums of steps and window suffixes (8 steps of at most 255).
  localparam int unsigned SumWidth         = 13;
  localparam int unsigned AgeWidth         = 8;
  localparam int unsigned SensorWidth      = 8;
  localparam int unsigned SubCountWidth    = 4;
  localparam int unsigned IdleWidth        = 10;
  localparam int unsigned IdleMin          = 4;
  localparam int unsigned SensorCountWidth = 12;
  // Stuck access lines are timed in ticks of 2^StuckTickWidth cycles.
  localparam int unsigned StuckLimitWidth  = 8;
  localparam int unsigned StuckTickWidth   = 12;

  localparam int unsigned ApbAddrWidth     = 12;
  localparam int unsigned ApbDataWidth     = 32;

  // Formal build
  localparam int unsigned FormalModules    = 11;
  localparam int unsigned FormalDomains    = 4;
  localparam int unsigned FormalEntries    = 6;

  // Layout build: full queues and modules in up to four domains
  localparam int unsigned LayoutModules     = 19;
  localparam int unsigned LayoutDomains     = 4;
  localparam int unsigned LayoutEntries     = 12;
  localparam int unsigned LayoutProgressive = 2;

  // ==========================================================================
  // Basic types
  // ==========================================================================

  typedef logic [ModuleIdWidth-1:0]     module_id_t;
  typedef logic [DomainIdWidth-1:0]     domain_id_t;
  typedef logic [EntryIdWidth-1:0]      entry_id_t;
  typedef logic [WeightWidth-1:0]       weight_t;
  typedef logic [BudgetWidth-1:0]       budget_t;
  typedef logic [WindowBudgetWidth-1:0] window_budget_t;
  typedef logic signed [SumWidth-1:0]   sum_t;
  typedef logic [AgeWidth-1:0]          age_t;
  typedef logic [SensorWidth-1:0]       sensor_code_t;
  typedef logic [SubCountWidth-1:0]     sub_count_t;
  typedef logic [IdleWidth-1:0]         idle_threshold_t;
  typedef logic [SensorCountWidth-1:0]  sensor_count_t;
  typedef logic [StuckLimitWidth-1:0]   stuck_limit_t;

  typedef enum logic {
    DirOff = 1'b0,
    DirOn  = 1'b1
  } dir_e;

  typedef enum logic [1:0] {
    GateOff     = 2'd0,
    GateWaking  = 2'd1,
    GateOn      = 2'd2,
    GateParking = 2'd3
  } gate_state_e;

  typedef enum logic [1:0] {
    ThrottleNone  = 2'd0,
    ThrottleLight = 2'd1,
    ThrottleHeavy = 2'd2
  } throttle_e;

  // Sticky sensor faults of one domain
  typedef struct packed {
    logic missing;
    logic stuck;
    logic below;
    logic above;
    logic parity;
  } sensor_fault_t;

  // Pending transition of one module
  typedef struct packed {
    logic valid;
    dir_e dir;
  } request_t;

  // ==========================================================================
  // Floorplan
  // ==========================================================================

  // Domains of one module, in ascending domain order
  typedef struct packed {
    logic [2:0]                             count;
    domain_id_t [MaxModuleDomains-1:0]      domain;
  } module_domains_t;

  typedef module_domains_t [MaxModules-1:0] module_map_t;

  // One candidate entry of a domain queue
  typedef struct packed {
    logic       valid;
    module_id_t module_id;
  } fp_entry_t;

  typedef fp_entry_t [MaxEntries-1:0] fp_row_t;
  typedef fp_row_t [MaxDomains-1:0]   floorplan_t;

  // Progressive module and its number of sub-clocks, the largest count in use
  typedef struct packed {
    module_id_t module_id;
    sub_count_t sub_count;
  } progressive_t;

  typedef progressive_t [MaxProgressive-1:0] progressive_map_t;

  // Integer arguments keep the table readable; only their low bits are used.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic module_domains_t in_domains(input int unsigned count, input int unsigned d0,
                                                 input int unsigned d1 = 0,
                                                 input int unsigned d2 = 0,
                                                 input int unsigned d3 = 0);
    module_domains_t md;
    md.count     = 3'(count);
    md.domain[0] = domain_id_t'(d0);
    md.domain[1] = domain_id_t'(d1);
    md.domain[2] = domain_id_t'(d2);
    md.domain[3] = domain_id_t'(d3);
    return md;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A domain's candidates are its modules in ascending module number, entry 0 first.
  function automatic floorplan_t build_floorplan(input module_map_t map,
                                                 input int unsigned num_modules);
    floorplan_t  fp;
    int unsigned fill [MaxDomains];
    fp = '0;
    for (int unsigned d = 0; d < MaxDomains; d++) fill[d] = 0;
    for (int unsigned m = 0; m < num_modules; m++) begin
      for (int unsigned k = 0; k < MaxModuleDomains; k++) begin
        if (k < int'(map[m].count)) begin
          fp[map[m].domain[k]][fill[map[m].domain[k]]] = '{valid: 1'b1, module_id: module_id_t'(m)};
          fill[map[m].domain[k]]++;
        end
      end
    end
    return fp;
  endfunction

  // --------------------------------------------------------------------------
  // Default floorplan: 4x4 pin grid, domain = 4 * row + column
  //   row 0 front end, row 1 integer, row 2 floating point and vector,
  //   row 3 load/store; L2 banks sit on the cache die below rows 0 and 3
  // --------------------------------------------------------------------------

  localparam int unsigned ModAlu0     = 0;
  localparam int unsigned ModMul0     = 8;
  localparam int unsigned ModDiv0     = 12;
  localparam int unsigned ModFpu0     = 14;
  localparam int unsigned ModBr0      = 22;
  localparam int unsigned ModAgu0     = 24;
  localparam int unsigned ModLsu0     = 30;
  localparam int unsigned ModDtlb0    = 34;
  localparam int unsigned ModItlb     = 36;
  localparam int unsigned ModL1i0     = 37;
  localparam int unsigned ModL1d0     = 39;
  localparam int unsigned ModBpred    = 43;
  localparam int unsigned ModBtb      = 44;
  localparam int unsigned ModIrf0     = 45;
  localparam int unsigned ModFrf0     = 49;
  localparam int unsigned ModVrf      = 51;
  localparam int unsigned ModVec0     = 52;
  localparam int unsigned ModCrypto   = 58;
  localparam int unsigned ModPrefetch = 59;
  localparam int unsigned ModL2Bank0  = 60;

  function automatic module_map_t default_module_map();
    module_map_t map;
    map = '0;
    // integer ALUs, multipliers, dividers
    map[0]  = in_domains(1, 4);
    map[1]  = in_domains(1, 5);
    map[2]  = in_domains(1, 6);
    map[3]  = in_domains(1, 7);
    map[4]  = in_domains(2, 4, 5);
    map[5]  = in_domains(2, 5, 6);
    map[6]  = in_domains(2, 6, 7);
    map[7]  = in_domains(2, 4, 7);
    map[8]  = in_domains(1, 4);
    map[9]  = in_domains(1, 5);
    map[10] = in_domains(1, 6);
    map[11] = in_domains(1, 7);
    map[12] = in_domains(2, 4, 8);
    map[13] = in_domains(2, 7, 11);
    // floating-point units
    map[14] = in_domains(1, 8);
    map[15] = in_domains(1, 9);
    map[16] = in_domains(1, 10);
    map[17] = in_domains(1, 11);
    map[18] = in_domains(2, 8, 9);
    map[19] = in_domains(2, 9, 10);
    map[20] = in_domains(2, 10, 11);
    map[21] = in_domains(2, 8, 11);
    // branch units
    map[22] = in_domains(1, 0);
    map[23] = in_domains(1, 1);
    // address generation
    map[24] = in_domains(1, 12);
    map[25] = in_domains(1, 13);
    map[26] = in_domains(1, 14);
    map[27] = in_domains(1, 15);
    map[28] = in_domains(2, 12, 13);
    map[29] = in_domains(2, 14, 15);
    // load/store units and data TLBs
    map[30] = in_domains(2, 8, 12);
    map[31] = in_domains(2, 9, 13);
    map[32] = in_domains(2, 10, 14);
    map[33] = in_domains(2, 11, 15);
    map[34] = in_domains(3, 8, 12, 13);
    map[35] = in_domains(3, 11, 14, 15);
    // front end
    map[36] = in_domains(3, 0, 1, 4);
    map[37] = in_domains(3, 0, 1, 4);
    map[38] = in_domains(3, 2, 3, 7);
    // L1 data banks
    map[39] = in_domains(4, 8, 9, 12, 13);
    map[40] = in_domains(4, 10, 11, 14, 15);
    map[41] = in_domains(3, 4, 8, 12);
    map[42] = in_domains(3, 7, 11, 15);
    // branch prediction
    map[43] = in_domains(2, 1, 2);
    map[44] = in_domains(2, 2, 3);
    // integer and floating-point register files
    map[45] = in_domains(4, 0, 1, 4, 5);
    map[46] = in_domains(4, 2, 3, 6, 7);
    map[47] = in_domains(4, 1, 2, 5, 6);
    map[48] = in_domains(4, 0, 3, 4, 7);
    map[49] = in_domains(4, 4, 5, 8, 9);
    map[50] = in_domains(4, 6, 7, 10, 11);
    // vector register file and lanes
    map[51] = in_domains(4, 9, 10, 13, 14);
    map[52] = in_domains(1, 9);
    map[53] = in_domains(1, 10);
    map[54] = in_domains(2, 9, 13);
    map[55] = in_domains(2, 10, 14);
    map[56] = in_domains(2, 8, 12);
    map[57] = in_domains(2, 11, 15);
    // crypto and prefetch
    map[58] = in_domains(1, 3);
    map[59] = in_domains(2, 0, 3);
    // L2 banks
    map[60] = in_domains(4, 0, 1, 12, 13);
    map[61] = in_domains(4, 2, 3, 14, 15);
    map[62] = in_domains(4, 0, 3, 12, 15);
    map[63] = in_domains(4, 1, 2, 13, 14);
    return map;
  endfunction

  localparam module_map_t DefaultModuleMap = default_module_map();
  localparam floorplan_t  DefaultFloorplan = build_floorplan(DefaultModuleMap, MaxModules);

  localparam int unsigned DefaultNumProgressive = 5;

  function automatic progressive_map_t default_progressive_map();
    progressive_map_t map;
    map = '0;
    map[0] = '{module_id: module_id_t'(ModL2Bank0),     sub_count: sub_count_t'(6)};
    map[1] = '{module_id: module_id_t'(ModL2Bank0 + 1), sub_count: sub_count_t'(6)};
    map[2] = '{module_id: module_id_t'(ModL2Bank0 + 2), sub_count: sub_count_t'(6)};
    map[3] = '{module_id: module_id_t'(ModL2Bank0 + 3), sub_count: sub_count_t'(6)};
    map[4] = '{module_id: module_id_t'(ModVrf),         sub_count: sub_count_t'(4)};
    return map;
  endfunction

  localparam progressive_map_t DefaultProgressiveMap = default_progressive_map();

  // --------------------------------------------------------------------------
  // Formal floorplan: 4 domains, 6 entries, 11 modules in 1 to 4 domains
  // --------------------------------------------------------------------------

  function automatic module_map_t formal_module_map();
    module_map_t map;
    map = '0;
    map[0]  = in_domains(1, 0);
    map[1]  = in_domains(1, 0);
    map[2]  = in_domains(1, 1);
    map[3]  = in_domains(1, 1);
    map[4]  = in_domains(1, 2);
    map[5]  = in_domains(1, 3);
    map[6]  = in_domains(2, 0, 1);
    map[7]  = in_domains(2, 2, 3);
    map[8]  = in_domains(3, 0, 1, 2);
    map[9]  = in_domains(4, 0, 1, 2, 3);
    map[10] = in_domains(2, 1, 3);
    return map;
  endfunction

  localparam module_map_t FormalModuleMap = formal_module_map();
  localparam floorplan_t  FormalFloorplan = build_floorplan(FormalModuleMap, FormalModules);

  // --------------------------------------------------------------------------
  // Layout floorplan: 4 domains of 12 entries, 19 modules in 1 to 4 domains
  // --------------------------------------------------------------------------

  function automatic module_map_t layout_module_map();
    module_map_t map;
    map = '0;
    map[0]  = in_domains(1, 0);
    map[1]  = in_domains(1, 1);
    map[2]  = in_domains(1, 2);
    map[3]  = in_domains(1, 3);
    map[4]  = in_domains(2, 0, 1);
    map[5]  = in_domains(2, 1, 2);
    map[6]  = in_domains(2, 2, 3);
    map[7]  = in_domains(2, 0, 3);
    map[8]  = in_domains(3, 0, 1, 2);
    map[9]  = in_domains(3, 1, 2, 3);
    map[10] = in_domains(3, 0, 2, 3);
    map[11] = in_domains(3, 0, 1, 3);
    map[12] = in_domains(4, 0, 1, 2, 3);
    map[13] = in_domains(4, 0, 1, 2, 3);
    map[14] = in_domains(4, 0, 1, 2, 3);
    map[15] = in_domains(4, 0, 1, 2, 3);
    map[16] = in_domains(2, 0, 2);
    map[17] = in_domains(2, 1, 3);
    map[18] = in_domains(4, 0, 1, 2, 3);
    return map;
  endfunction

  localparam module_map_t LayoutModuleMap = layout_module_map();
  localparam floorplan_t  LayoutFloorplan = build_floorplan(LayoutModuleMap, LayoutModules);

  function automatic progressive_map_t layout_progressive_map();
    progressive_map_t map;
    map = '0;
    map[0] = '{module_id: module_id_t'(15), sub_count: sub_count_t'(6)};
    map[1] = '{module_id: module_id_t'(18), sub_count: sub_count_t'(4)};
    return map;
  endfunction

  localparam progressive_map_t LayoutProgressiveMap = layout_progressive_map();

  // ==========================================================================
  // Carry-save arithmetic
  // ==========================================================================

  // A sum kept as two words, [0] the sum bits and [1] the carries
  typedef sum_t [1:0] sum_pair_t;

  // One full adder per bit; the pair is exact modulo 2**SumWidth
  function automatic sum_pair_t carry_save(input sum_t a, input sum_t b, input sum_t c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  // Two full adders per bit (4:2), d entering at the second
  function automatic sum_pair_t compress(input sum_t a, input sum_t b, input sum_t c,
                                         input sum_t d);
    sum_pair_t first;
    first = carry_save(a, b, c);
    return carry_save(first[0], first[1], d);
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    budget_t        up;
    budget_t        down;
    window_budget_t window_up;
    window_budget_t window_down;
  } budget_set_t;

  // A weight that no step of this budget set could ever admit
  function automatic logic over_budget(input weight_t weight, input budget_set_t budgets);
    return (budget_t'(weight) > budgets.up) || (budget_t'(weight) > budgets.down)
        || (window_budget_t'(weight) > budgets.window_up)
        || (window_budget_t'(weight) > budgets.window_down);
  endfunction

  typedef struct packed {
    logic    enable;
    weight_t weight;
  } entry_cfg_t;

  // order[p] is the entry scanned at queue position p
  typedef struct packed {
    entry_id_t  [MaxEntries-1:0] order;
    entry_cfg_t [MaxEntries-1:0] entry;
    budget_set_t                 normal;
    budget_set_t                 fallback;
  } domain_cfg_t;

  typedef struct packed {
    idle_threshold_t idle_threshold;  // idle cycles before expiry, IdleMin to 1023
    logic [5:0] residency;  // minimum cycles available before idle expiry
    logic [5:0] settle;     // cycles from clock enable to available, 0 counts as 1
    logic [1:0] deglitch;   // demand recognised after deglitch + 1 cycles high
  } module_cfg_t;

  typedef struct packed {
    age_t         aging_threshold;
    logic [3:0]   chatter_limit;
    stuck_limit_t stuck_limit;  // ticks of access held high before a stuck flag, 0 off
  } global_cfg_t;

  // Sensor settings, shared by every domain. Lower codes mean lower supply.
  typedef struct packed {
    sensor_code_t  light_threshold;  // median at or below: light crossing
    sensor_code_t  heavy_threshold;  // median at or below: heavy crossing
    sensor_code_t  hysteresis;       // release above threshold + hysteresis
    sensor_code_t  range_low;        // usable code below: heavy sample and fault
    sensor_code_t  range_high;       // code above: discarded and fault
    logic [2:0]    persistence;      // crossing medians to raise a level, 1 to 7
    logic [7:0]    release_count;    // released medians to lower a level, 1 to 255
    sensor_count_t stuck_count;      // unchanged valid samples for a stuck fault, 0 off
    sensor_count_t missing_count;    // cycles without a valid sample for a fault, 0 off
  } droop_cfg_t;

  // Weight of a progressive module in each of its domains, lowest domain first
  typedef weight_t [MaxModuleDomains-1:0] prog_weights_t;

  // Enable of a progressive module's entry in each of its domains
  typedef logic [MaxModuleDomains-1:0] prog_enables_t;

  // Enables, count and per-domain weights that a progressive module walks
  // at, in the order of its domains in the module map
  typedef struct packed {
    prog_enables_t enable;
    sub_count_t    count;
    prog_weights_t weight;
  } prog_effective_t;

  typedef prog_effective_t [MaxProgressive-1:0] prog_effective_array_t;
  typedef prog_weights_t   [MaxProgressive-1:0] prog_weights_array_t;
  typedef prog_enables_t   [MaxProgressive-1:0] prog_enables_array_t;

  // Progressive row and domain slot of each floorplan entry
  localparam int unsigned ProgRowWidth = $clog2(MaxProgressive);
  localparam int unsigned SlotWidth    = $clog2(MaxModuleDomains);

  typedef struct packed {
    logic                    valid;
    logic [ProgRowWidth-1:0] row;
    logic [SlotWidth-1:0]    slot;
  } prog_slot_t;

  typedef prog_slot_t [MaxEntries-1:0]  prog_slot_row_t;
  typedef prog_slot_row_t [MaxDomains-1:0] prog_slot_table_t;

  typedef domain_cfg_t [MaxDomains-1:0]     domain_cfg_array_t;
  typedef module_cfg_t [MaxModules-1:0]     module_cfg_array_t;
  // Sub-entry counts in use, in progressive-map row order
  typedef sub_count_t  [MaxProgressive-1:0] sub_count_array_t;

  typedef struct packed {
    domain_cfg_array_t domain;
    module_cfg_array_t module_cfg;
    global_cfg_t       global_cfg;
    droop_cfg_t        droop_cfg;
    sub_count_array_t  sub_count;
  } config_t;

  // --------------------------------------------------------------------------
  // Commit and interrupt
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    CommitIdle  = 2'd0,
    CommitCheck = 2'd1,
    CommitHold  = 2'd2
  } commit_state_e;

  typedef enum logic [3:0] {
    CommitNone           = 4'd0,
    CommitDone           = 4'd1,
    CommitOrder          = 4'd2,
    CommitWeightNormal   = 4'd3,
    CommitWeightFallback = 4'd4,
    CommitNoDomain       = 4'd5,
    CommitSubCount       = 4'd6,
    CommitWeightInUse    = 4'd7
  } commit_code_e;

  // Entry is a queue position for CommitOrder, a progressive row for
  // CommitSubCount and an entry otherwise.
  typedef struct packed {
    module_id_t   module_id;
    entry_id_t    entry;
    domain_id_t   domain;
    commit_code_e code;
  } commit_result_t;

  // Interrupt flags, bit 0 first
  typedef struct packed {
    logic sensor_fault;
    logic access_flagged;
    logic hint_stuck;
    logic rejected;
    logic done;
  } irq_t;

  // --------------------------------------------------------------------------
  // Default configuration
  // --------------------------------------------------------------------------

  localparam budget_set_t DefaultBudgets = '{
    up:          budget_t'(16),
    down:        budget_t'(16),
    window_up:   window_budget_t'(32),
    window_down: window_budget_t'(32)
  };

  localparam budget_set_t DefaultFallbackBudgets = '{
    up:          budget_t'(12),
    down:        budget_t'(12),
    window_up:   window_budget_t'(24),
    window_down: window_budget_t'(24)
  };

  // Weight of one admission step of each module. A progressive module is stepped
  // per sub-entry only where the sequencer is present; otherwise one step
  // switches the whole module.
  function automatic weight_t default_weight(input int unsigned m, input bit progressive);
    if (m < ModMul0)     return weight_t'(6);
    if (m < ModDiv0)     return weight_t'(8);
    if (m < ModFpu0)     return weight_t'(5);
    if (m < ModBr0)      return weight_t'(8);
    if (m < ModAgu0)     return weight_t'(4);
    if (m < ModLsu0)     return weight_t'(5);
    if (m < ModDtlb0)    return weight_t'(7);
    if (m < ModL1i0)     return weight_t'(6);
    if (m < ModL1d0)     return weight_t'(10);
    if (m < ModBpred)    return weight_t'(12);
    if (m < ModIrf0)     return weight_t'(8);
    if (m < ModVrf)      return weight_t'(10);
    if (m < ModVec0)     return progressive ? weight_t'(3) : weight_t'(12);
    if (m < ModCrypto)   return weight_t'(9);
    if (m < ModPrefetch) return weight_t'(7);
    if (m < ModL2Bank0)  return weight_t'(5);
    return progressive ? weight_t'(2) : weight_t'(12);
  endfunction

  function automatic domain_cfg_array_t default_domain_cfg(input floorplan_t fp,
                                                           input bit progressive);
    domain_cfg_array_t cfg;
    cfg = '0;
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      cfg[d].normal   = DefaultBudgets;
      cfg[d].fallback = DefaultFallbackBudgets;
      for (int unsigned e = 0; e < MaxEntries; e++) begin
        cfg[d].order[e]        = entry_id_t'(e);
        cfg[d].entry[e].enable = fp[d][e].valid;
        cfg[d].entry[e].weight = fp[d][e].valid ? default_weight(int'(fp[d][e].module_id), progressive)
                                                  : '0;
      end
    end
    return cfg;
  endfunction

  localparam module_cfg_t DefaultModuleCfg = '{
    idle_threshold: idle_threshold_t'(16),
    residency:      6'd8,
    settle:         6'd4,
    deglitch:       2'd1
  };

  localparam global_cfg_t DefaultGlobalCfg = '{
    aging_threshold: age_t'(16),
    chatter_limit:   4'd4,
    stuck_limit:     stuck_limit_t'(128)
  };

  // Nominal code near 160; one LSB is about 5 mV in the testbench's sensor model.
  localparam droop_cfg_t DefaultDroopCfg = '{
    light_threshold: sensor_code_t'(128),
    heavy_threshold: sensor_code_t'(104),
    hysteresis:      sensor_code_t'(8),
    range_low:       sensor_code_t'(16),
    range_high:      sensor_code_t'(240),
    persistence:     3'd3,
    release_count:   8'd8,
    stuck_count:     sensor_count_t'(64),
    missing_count:   sensor_count_t'(64)
  };

  function automatic config_t default_config(
      input floorplan_t fp, input bit progressive,
      input progressive_map_t progressive_map = DefaultProgressiveMap);
    config_t cfg;
    cfg.domain     = default_domain_cfg(fp, progressive);
    cfg.global_cfg = DefaultGlobalCfg;
    cfg.droop_cfg  = DefaultDroopCfg;
    for (int unsigned m = 0; m < MaxModules; m++) cfg.module_cfg[m] = DefaultModuleCfg;
    for (int unsigned r = 0; r < MaxProgressive; r++) begin
      cfg.sub_count[r] = progressive_map[r].sub_count;
    end
    return cfg;
  endfunction

  // Wired count of each row of a progressive map
  function automatic sub_count_array_t progressive_counts(input progressive_map_t progressive_map);
    sub_count_array_t counts;
    for (int unsigned r = 0; r < MaxProgressive; r++) counts[r] = progressive_map[r].sub_count;
    return counts;
  endfunction

  // Entries whose weight is the effective weight of a used progressive row.
  // A module's slots number its domains in ascending order.
  function automatic prog_slot_table_t progressive_slots(
      input floorplan_t fp, input int unsigned num_domains, input int unsigned num_entries,
      input int unsigned num_modules, input progressive_map_t progressive_map,
      input int unsigned num_progressive, input bit progressive);
    prog_slot_table_t table_out;
    int unsigned      slot;
    table_out = '0;
    for (int unsigned r = 0; r < num_progressive && r < MaxProgressive; r++) begin
      if (progressive && (progressive_map[r].sub_count != '0)
          && (int'(progressive_map[r].module_id) < num_modules)) begin
        slot = 0;
        for (int unsigned d = 0; d < num_domains; d++) begin
          for (int unsigned e = 0; e < num_entries; e++) begin
            if (fp[d][e].valid && (fp[d][e].module_id == progressive_map[r].module_id)) begin
              table_out[d][e] = '{
                valid: 1'b1,
                row:   ProgRowWidth'(r),
                slot:  SlotWidth'(slot)
              };
              slot++;
            end
          end
        end
      end
    end
    return table_out;
  endfunction

  // Modules whose every step is charged as a range: used rows with two or
  // more wired sub-entries, in a build with the sequencer
  function automatic logic [MaxModules-1:0] progressive_modules(
      input int unsigned num_modules, input progressive_map_t progressive_map,
      input int unsigned num_progressive, input bit progressive);
    logic [MaxModules-1:0] modules;
    modules = '0;
    for (int unsigned r = 0; r < num_progressive && r < MaxProgressive; r++) begin
      if (progressive && (progressive_map[r].sub_count >= sub_count_t'(2))
          && (int'(progressive_map[r].module_id) < num_modules)) begin
        modules[progressive_map[r].module_id] = 1'b1;
      end
    end
    return modules;
  endfunction

  // Whole-module weights, as in a build without the sequencer. The top level's
  // reset set takes the per-sub-entry weights when the sequencer is built.
  // Every argument is given, because the simulator cannot evaluate the
  // default one in a constant.
  localparam config_t DefaultConfig = default_config(DefaultFloorplan, 1'b0,
                                                     DefaultProgressiveMap);

  /* verilator lint_on UNUSEDPARAM */

endpackage
