// ============================================================================
// bdt_tb_setup_pkg.sv : bench sizes, floorplans and configurations
// ============================================================================

package bdt_tb_setup_pkg;

  import bdt_pkg::*;

  // ==========================================================================
  // Bench setups
  // ==========================================================================

  localparam int unsigned SetupDefault = 0;  // full size, DefaultConfig
  localparam int unsigned SetupTest    = 1;  // full size, test configuration below
  localparam int unsigned SetupB2      = 2;  // formal size, shared-module case B2
  localparam int unsigned SetupDroop   = 3;  // full size, refusal cycle of review case L2
  localparam int unsigned SetupProg    = 4;  // full size, progressive configuration below
  localparam int unsigned SetupCount   = 5;

  // ==========================================================================
  // Test configuration
  // ==========================================================================

  // Domain 0 holds three certain modules (22, 36, 37) with every weight at budgets of 10,
  // and the floating-point units take a one-cycle pulse as a demand.
  localparam int unsigned TestTightDomain   = 0;
  localparam int unsigned TestTightBudget   = 10;
  localparam int unsigned TestFirstNoGlitch = ModFpu0;
  localparam int unsigned TestLastNoGlitch  = ModFpu0 + 7;

  // Case V1: module 28 is shared by domains 12 and 13 with a weight of 8 against window
  // budgets of 12, so each window has room for it once but not twice. Three modules
  // of weight 5 are made certain in each domain to keep the windows busy.
  localparam int unsigned V1Module          = ModAgu0 + 4;
  localparam int unsigned V1DomainA         = 12;
  localparam int unsigned V1DomainB         = 13;
  localparam int unsigned V1Weight          = 8;
  localparam int unsigned V1NeighbourWeight = 5;
  localparam int unsigned V1Budget          = 12;
  localparam int unsigned V1Neighbours      = 3;

  typedef int unsigned v1_group_t [V1Neighbours];

  localparam v1_group_t V1NeighboursA = '{ModAgu0, ModLsu0, ModVec0 + 4};
  localparam v1_group_t V1NeighboursB = '{ModAgu0 + 1, ModLsu0 + 1, ModVec0 + 2};

  // Idle thresholds and residencies of the idle-threshold test. Thresholds below 4
  // are legal field values that act as 4.
  localparam int unsigned IdleCases = 11;

  typedef struct packed {
    logic [7:0] module_id;
    logic [9:0] threshold;
    logic [5:0] residency;
  } idle_case_t;

  localparam idle_case_t IdleCaseTable [IdleCases] = '{
    '{module_id: 8'(ModAgu0 + 2),  threshold: 10'd4,    residency: 6'd0},
    '{module_id: 8'(ModAgu0 + 3),  threshold: 10'd23,   residency: 6'd8},
    '{module_id: 8'(ModAgu0 + 5),  threshold: 10'd100,  residency: 6'd8},
    '{module_id: 8'(ModLsu0 + 2),  threshold: 10'd1000, residency: 6'd8},
    '{module_id: 8'(ModLsu0 + 3),  threshold: 10'd2,    residency: 6'd0},
    '{module_id: 8'(ModBr0 + 1),   threshold: 10'd0,    residency: 6'd1},
    '{module_id: 8'(ModCrypto),    threshold: 10'd1023, residency: 6'd8},
    '{module_id: 8'(ModBtb),       threshold: 10'd4,    residency: 6'd40},
    '{module_id: 8'(ModBpred),     threshold: 10'd23,   residency: 6'd50},
    '{module_id: 8'(ModDtlb0 + 1), threshold: 10'd5,    residency: 6'd0},
    '{module_id: 8'(ModL1d0 + 1),  threshold: 10'd3,    residency: 6'd63}
  };

  function automatic config_t test_config(input bit progressive);
    config_t     cfg;
    int unsigned module_id;
    bit          v1_neighbour;
    cfg = default_config(DefaultFloorplan, progressive);

    for (int unsigned i = 0; i < IdleCases; i++) begin
      module_id = int'(IdleCaseTable[i].module_id);
      cfg.module_cfg[module_id].idle_threshold = idle_threshold_t'(IdleCaseTable[i].threshold);
      cfg.module_cfg[module_id].residency      = IdleCaseTable[i].residency;
    end

    for (int unsigned m = TestFirstNoGlitch; m <= TestLastNoGlitch; m++) begin
      cfg.module_cfg[m].deglitch = 2'd0;
    end

    // Modules 36 and 37 keep only their entry in the tight domain.
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      for (int unsigned e = 0; e < MaxEntries; e++) begin
        module_id = int'(DefaultFloorplan[d][e].module_id);
        if (DefaultFloorplan[d][e].valid && d != TestTightDomain &&
            (module_id == ModItlb || module_id == ModL1i0)) begin
          cfg.domain[d].entry[e].enable = 1'b0;
        end
      end
    end

    for (int unsigned e = 0; e < MaxEntries; e++) begin
      if (DefaultFloorplan[TestTightDomain][e].valid) begin
        cfg.domain[TestTightDomain].entry[e].weight = weight_t'(TestTightBudget);
      end
    end
    cfg.domain[TestTightDomain].normal = '{
      up:          budget_t'(TestTightBudget),
      down:        budget_t'(TestTightBudget),
      window_up:   window_budget_t'(TestTightBudget),
      window_down: window_budget_t'(TestTightBudget)
    };
    cfg.domain[TestTightDomain].fallback = cfg.domain[TestTightDomain].normal;

    // Case V1: the neighbours keep only their entry in domain 12 or 13.
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      for (int unsigned e = 0; e < MaxEntries; e++) begin
        module_id    = int'(DefaultFloorplan[d][e].module_id);
        v1_neighbour = 1'b0;
        for (int unsigned i = 0; i < V1Neighbours; i++) begin
          if (module_id == V1NeighboursA[i] || module_id == V1NeighboursB[i]) v1_neighbour = 1'b1;
        end
        if (!DefaultFloorplan[d][e].valid) continue;
        if (v1_neighbour && d != V1DomainA && d != V1DomainB) cfg.domain[d].entry[e].enable = 1'b0;
        if (d != V1DomainA && d != V1DomainB) continue;
        if (module_id == V1Module) begin
          cfg.domain[d].entry[e].weight = weight_t'(V1Weight);
        end else if (v1_neighbour) begin
          cfg.domain[d].entry[e].weight = weight_t'(V1NeighbourWeight);
        end
      end
    end
    for (int unsigned d = V1DomainA; d <= V1DomainB; d++) begin
      cfg.domain[d].normal = '{
        up:          budget_t'(V1Budget),
        down:        budget_t'(V1Budget),
        window_up:   window_budget_t'(V1Budget),
        window_down: window_budget_t'(V1Budget)
      };
      cfg.domain[d].fallback = cfg.domain[d].normal;
    end
    return cfg;
  endfunction

  // ==========================================================================
  // Case B2: D0 = {R, A1..A5}, D1 = {R, B1..B5}
  // ==========================================================================

  // R is module 0, A1 to A5 are modules 1 to 5 and B1 to B5 are modules 6 to 10.
  localparam int unsigned B2Modules  = FormalModules;
  localparam int unsigned B2Domains  = FormalDomains;
  localparam int unsigned B2Entries  = FormalEntries;
  localparam int unsigned B2Weight   = 16;

  function automatic module_map_t b2_module_map();
    module_map_t map;
    map = '0;
    map[0] = in_domains(2, 0, 1);
    for (int unsigned m = 1; m <= 5; m++) map[m] = in_domains(1, 0);
    for (int unsigned m = 6; m <= 10; m++) map[m] = in_domains(1, 1);
    return map;
  endfunction

  localparam floorplan_t B2Floorplan = build_floorplan(b2_module_map(), B2Modules);

  // Module 0 with no sub-entry: the single row of sub-clock enables stays low.
  localparam progressive_map_t B2ProgressiveMap = '0;

  function automatic config_t b2_config();
    config_t     cfg;
    budget_set_t tight;
    cfg   = default_config(B2Floorplan, 1'b0);
    tight = '{
      up:          budget_t'(B2Weight),
      down:        budget_t'(B2Weight),
      window_up:   window_budget_t'(B2Weight),
      window_down: window_budget_t'(B2Weight)
    };
    for (int unsigned d = 0; d < 2; d++) begin
      cfg.domain[d].normal   = tight;
      cfg.domain[d].fallback = tight;
      for (int unsigned e = 0; e < MaxEntries; e++) begin
        if (B2Floorplan[d][e].valid) cfg.domain[d].entry[e].weight = weight_t'(B2Weight);
      end
    end
    return cfg;
  endfunction

  // ==========================================================================
  // Case L2: U in {A, F}, X in {A, B}, Y in {B, C}, Z in {C, A}
  // ==========================================================================

  // A = 2, B = 3, C = 7 and F = 1. U is the branch predictor 43, X the BTB 44, Y the
  // register-file slice 46 kept in 3 and 7, Z the instruction-cache bank 38 kept in
  // 7 and 2. Every weight of the four domains is at their budgets, so each domain
  // admits one of them per window.
  localparam int unsigned L2DomainA = 2;
  localparam int unsigned L2DomainB = 3;
  localparam int unsigned L2DomainC = 7;
  localparam int unsigned L2DomainF = 1;
  localparam int unsigned L2ModuleU = ModBpred;
  localparam int unsigned L2ModuleX = ModBtb;
  localparam int unsigned L2ModuleY = ModIrf0 + 1;
  localparam int unsigned L2ModuleZ = ModL1i0 + 1;
  localparam int unsigned L2Weight  = 12;

  function automatic config_t droop_test_config(input bit progressive);
    config_t     cfg;
    budget_set_t tight;
    int unsigned module_id;
    int unsigned domains [4];
    cfg     = default_config(DefaultFloorplan, progressive);
    domains = '{L2DomainA, L2DomainB, L2DomainC, L2DomainF};
    tight   = '{
      up:          budget_t'(L2Weight),
      down:        budget_t'(L2Weight),
      window_up:   window_budget_t'(L2Weight),
      window_down: window_budget_t'(L2Weight)
    };
    foreach (domains[i]) begin
      cfg.domain[domains[i]].normal   = tight;
      cfg.domain[domains[i]].fallback = tight;
    end
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      for (int unsigned e = 0; e < MaxEntries; e++) begin
        if (!DefaultFloorplan[d][e].valid) continue;
        module_id = int'(DefaultFloorplan[d][e].module_id);
        if (module_id == L2ModuleY && d != L2DomainB && d != L2DomainC) begin
          cfg.domain[d].entry[e].enable = 1'b0;
        end
        if (module_id == L2ModuleZ && d != L2DomainC && d != L2DomainA) begin
          cfg.domain[d].entry[e].enable = 1'b0;
        end
        if (module_id == L2ModuleU || module_id == L2ModuleX || module_id == L2ModuleY ||
            module_id == L2ModuleZ) begin
          cfg.domain[d].entry[e].weight = weight_t'(L2Weight);
        end
      end
    end
    return cfg;
  endfunction

  // ==========================================================================
  // Progressive configuration
  // ==========================================================================

  // The progressive modules take a one-cycle demand, park after four idle cycles
  // and can park while still walking up (residency 0). Domains 9 and 1 admit one
  // OFF step per window, so a walk down of the vector register file or of L2
  // banks 60 and 63 is refused between its steps. Withdrawn demands are the
  // stimulus of the reversal tests, so the chatter check is off.
  localparam int unsigned ProgTightVrfDomain = 9;
  localparam int unsigned ProgTightVrfWeight = 3;
  localparam int unsigned ProgTightL2Domain  = 1;
  localparam int unsigned ProgTightL2Weight  = 2;

  function automatic config_t prog_config(input bit progressive);
    config_t     cfg;
    int unsigned domain;
    int unsigned weight;
    cfg = default_config(DefaultFloorplan, progressive);
    cfg.global_cfg.chatter_limit = 4'd0;

    // Idle threshold 2 acts as 4; settle 0 counts as 1.
    cfg.module_cfg[ModVrf]         = '{idle_threshold: idle_threshold_t'(2), residency: 6'd0,
                                       settle: 6'd0, deglitch: 2'd0};
    cfg.module_cfg[ModL2Bank0]     = '{idle_threshold: idle_threshold_t'(4), residency: 6'd0,
                                       settle: 6'd4, deglitch: 2'd0};
    cfg.module_cfg[ModL2Bank0 + 1] = '{idle_threshold: idle_threshold_t'(4), residency: 6'd0,
                                       settle: 6'd3, deglitch: 2'd0};
    cfg.module_cfg[ModL2Bank0 + 2] = '{idle_threshold: idle_threshold_t'(4), residency: 6'd0,
                                       settle: 6'd6, deglitch: 2'd0};
    cfg.module_cfg[ModL2Bank0 + 3] = '{idle_threshold: idle_threshold_t'(4), residency: 6'd0,
                                       settle: 6'd2, deglitch: 2'd0};

    for (int unsigned i = 0; i < 2; i++) begin
      domain = (i == 0) ? ProgTightVrfDomain : ProgTightL2Domain;
      weight = (i == 0) ? ProgTightVrfWeight : ProgTightL2Weight;
      for (int unsigned e = 0; e < MaxEntries; e++) begin
        if (DefaultFloorplan[domain][e].valid) cfg.domain[domain].entry[e].weight = weight_t'(weight);
      end
      cfg.domain[domain].normal.down        = budget_t'(weight);
      cfg.domain[domain].normal.window_down = window_budget_t'(weight);
      cfg.domain[domain].fallback           = cfg.domain[domain].normal;
    end
    return cfg;
  endfunction

  // ==========================================================================
  // Selection by setup
  // ==========================================================================

  function automatic int unsigned setup_num_modules(input int unsigned setup);
    return (setup == SetupB2) ? B2Modules : MaxModules;
  endfunction

  function automatic int unsigned setup_num_domains(input int unsigned setup);
    return (setup == SetupB2) ? B2Domains : MaxDomains;
  endfunction

  function automatic int unsigned setup_num_entries(input int unsigned setup);
    return (setup == SetupB2) ? B2Entries : MaxEntries;
  endfunction

  function automatic int unsigned setup_num_progressive(input int unsigned setup);
    return (setup == SetupB2) ? 1 : DefaultNumProgressive;
  endfunction

  function automatic floorplan_t setup_floorplan(input int unsigned setup);
    return (setup == SetupB2) ? B2Floorplan : DefaultFloorplan;
  endfunction

  function automatic progressive_map_t setup_progressive_map(input int unsigned setup);
    return (setup == SetupB2) ? B2ProgressiveMap : DefaultProgressiveMap;
  endfunction

  // The default set of the package steps progressive modules per sub-entry only
  // where the sequencer is present.
  function automatic config_t setup_config(input int unsigned setup, input bit progressive);
    if (setup == SetupB2) return b2_config();
    if (setup == SetupTest) return test_config(progressive);
    if (setup == SetupDroop) return droop_test_config(progressive);
    if (setup == SetupProg) return prog_config(progressive);
    return default_config(DefaultFloorplan, progressive);
  endfunction

  function automatic string setup_name(input int unsigned setup);
    if (setup == SetupB2) return "b2";
    if (setup == SetupTest) return "test";
    if (setup == SetupDroop) return "droop";
    if (setup == SetupProg) return "prog";
    return "default";
  endfunction

endpackage
