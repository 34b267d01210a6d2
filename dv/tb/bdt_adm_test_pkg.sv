// ============================================================================
// bdt_adm_test_pkg.sv : test sequences of the admission bench
// ============================================================================

package bdt_adm_test_pkg;

  import bdt_pkg::*;
  import bdt_adm_check_pkg::*;
  import bdt_adm_tb_pkg::*;
  import bdt_adm_bench_pkg::*;

  // Modules and domains of the directed tests on the formal floorplan
  localparam int DomainF = 0;
  localparam int DomainA = 1;
  localparam int ModuleU = 6;
  localparam int ModuleX = 10;
  localparam int ModuleY = 7;
  localparam int ModuleZ = 8;
  localparam int ModuleA = 0;
  localparam int ModuleB = 1;
  localparam int ModuleH = 4;
  localparam int ModuleS = 7;

  // Each test is a method of its own, so that it compiles as a function of
  // its own rather than inlined into one initial process.
  class bdt_adm_test;

    bdt_adm_bench bench;
    int unsigned  num_modules;
    int unsigned  num_domains;
    int unsigned  num_entries;
    int unsigned  floorplan_sel;
    floorplan_t   floorplan;
    bit           verdict;

    function new(bdt_adm_bench bench, int unsigned floorplan_sel);
      this.bench         = bench;
      this.num_modules   = bench.num_modules;
      this.num_domains   = bench.num_domains;
      this.num_entries   = bench.num_entries;
      this.floorplan     = bench.floorplan;
      this.floorplan_sel = floorplan_sel;
      this.verdict       = 1'b0;
    endfunction

    // ========================================================================
    // Reporting
    // ========================================================================

    // Ternaries of string literals are padded to the longest one, so words go through here
    function string pick_word(input bit condition, input string yes, input string no);
      if (condition) return yes;
      return no;
    endfunction

    function void figure(input string name, input string value);
      $display("FIGURE %s %s", name, value);
    endfunction

    function void end_failed(input string reason);
      if (verdict) return;
      verdict = 1'b1;
      print_figures();
      $display("TEST FAILED: %s", reason);
      $fatal(1, "%s failed", bench.test_name);
    endfunction

    function void check_stop();
      if (bench.stop) end_failed(bench.first_error);
    endfunction

    function void fail(input string message);
      bench.fail(message);
      check_stop();
    endfunction

    function void expect_that(input bit condition, input string message);
      bench.expect_that(condition, message);
      check_stop();
    endfunction

    function void print_figures();
      bench.latency.report("grant latency:");
      figure("cycles", $sformatf("%0d", bench.total_cycles));
      figure("grants", $sformatf("%0d", bench.grant_total));
      figure("bypass_grants", $sformatf("%0d", bench.bypass_total));
      figure("latency_checked", $sformatf("%0d", bench.latency.checked));
      figure("latency_unchecked", $sformatf("%0d", bench.latency.unchecked));
      figure("latency_excused_commit", $sformatf("%0d", bench.latency.excused[ExcuseCommit]));
      figure("latency_excused_own_freeze", $sformatf("%0d", bench.latency.excused[ExcuseOwnFreeze]));
      figure("latency_excused_ahead_freeze", $sformatf("%0d", bench.latency.excused[ExcuseAheadFreeze]));
      figure("latency_withdrawn", $sformatf("%0d", bench.latency.withdrawn));
      figure("worst_latency", $sformatf("%0d", bench.latency.worst_latency));
      figure("worst_checked_latency", $sformatf("%0d", bench.latency.worst_checked_latency));
      figure("charged_steps", $sformatf("%0d", bench.budget.charged_steps));
      figure("bound_violations", $sformatf("%0d", bench.late_count));
    endfunction

    // The engine still sees the rising edge that registers the inputs of
    // the last cycle, so its assertions check that cycle too.
    task end_test();
      if (bench.error_count > 0) end_failed(bench.first_error);
      if (bench.compare_cycles == 0 || bench.budget.charged_steps == 0) end_failed("no grant was checked");
      if (verdict) return;
      @(bench.sampled);
      verdict = 1'b1;
      print_figures();
      $display("TEST PASSED");
      $finish;
    endtask

    // ========================================================================
    // One clock cycle
    // ========================================================================

    // The inputs prepared here are loaded at the next rising edge, and the
    // outputs of that cycle are sampled at the falling edge after it.
    task run_cycle();
      bench.prepare();
      @(bench.sampled);
      bench.evaluate(bench.out_grant, bench.out_grant_on, bench.out_flight, bench.out_busy,
                     bench.out_step, bench.out_step_lower, bench.out_denied);
      check_stop();
      bench.advance();
      if (bench.total_cycles > bench.max_cycles) end_failed("watchdog");
    endtask

    task run_cycles(input int count);
      repeat (count) run_cycle();
    endtask

    // ========================================================================
    // Reset and configuration
    // ========================================================================

    function domain_cfg_array_t start_config();
      case (floorplan_sel)
        FloorplanDefault: return DefaultConfig.domain;
        default:          return default_domain_cfg(floorplan, 1'b0);
      endcase
    endfunction

    function domain_cfg_array_t uniform_set(input int unsigned weight, input budget_set_t budgets);
      return uniform_config(floorplan, weight, budgets);
    endfunction

    function domain_cfg_array_t random_set(input int unsigned style);
      return random_config(floorplan, num_modules, num_domains, num_entries, style);
    endfunction

    // The reset is asserted at the next rising edge and released at the
    // fourth, so three rising edges see it low.
    task do_reset(input domain_cfg_array_t cfg, input age_t threshold);
      bench.begin_reset(cfg, threshold);
      repeat (3) @(bench.sampled);
      bench.end_reset();
    endtask

    // Swaps the set the way a commit does: hold, wait for an empty S2, swap
    // under the hold, then release.
    task commit_config(input domain_cfg_array_t cfg, input age_t threshold);
      bench.hold_in = 1'b1;
      do run_cycle(); while (bench.model.s2_busy());
      bench.swap_config(cfg, threshold);
      check_stop();
      run_cycle();
      bench.hold_in = 1'b0;
    endtask

    // Runs until every module of the mask has been granted once more
    task run_until_granted(input logic [MaxModules-1:0] mask, input int limit, input string what);
      int unsigned baseline[MaxModules];
      bit          done;
      for (int m = 0; m < MaxModules; m++) baseline[m] = bench.grant_count[m];
      for (int waited = 0; waited < limit; waited++) begin
        done = 1'b1;
        for (int m = 0; m < int'(num_modules); m++) begin
          if (mask[m] && bench.grant_count[m] == baseline[m]) done = 1'b0;
        end
        if (done) return;
        run_cycle();
      end
      for (int m = 0; m < int'(num_modules); m++) begin
        if (mask[m] && bench.grant_count[m] == baseline[m]) begin
          fail($sformatf("%s: module %0d not granted within %0d cycles", what, m, limit));
        end
      end
      check_stop();
    endtask

    // Runs until every module of the mask has been granted since mark_grants
    task await_grants(input logic [MaxModules-1:0] mask, input int limit, input string what);
      bit done;
      for (int waited = 0; waited < limit; waited++) begin
        done = 1'b1;
        for (int m = 0; m < int'(num_modules); m++) begin
          if (mask[m] && bench.grant_count[m] == bench.grant_mark[m]) done = 1'b0;
        end
        if (done) return;
        run_cycle();
      end
      for (int m = 0; m < int'(num_modules); m++) begin
        if (mask[m] && bench.grant_count[m] == bench.grant_mark[m]) begin
          fail($sformatf("%s: module %0d not granted within %0d cycles", what, m, limit));
        end
      end
    endtask

    // Runs until no request is left and S2 is empty
    task drain(input int limit, input string what);
      bench.quiet_traffic();
      bench.freeze_in   = '0;
      bench.fallback_in = '0;
      bench.hold_in     = 1'b0;
      for (int waited = 0; waited < limit; waited++) begin
        if (bench.source.pending_count() == 0 && !bench.model.s2_busy() && waited > 2) return;
        run_cycle();
      end
      fail($sformatf("%s: %0d requests still pending after %0d cycles", what,
                     bench.source.pending_count(), limit));
      check_stop();
    endtask

    // ========================================================================
    // Test: random
    // ========================================================================

    function age_t random_threshold();
      int unsigned choices[12] = '{0, 1, 2, 3, 5, 8, 12, 16, 24, 32, 64, 255};
      return age_t'(choices[$urandom % 12]);
    endfunction

    // With +disturb=allowed no phase freezes or holds, so that every grant but
    // those next to a configuration swap is checked against the bound. Fallbacks
    // and withdrawals stay in, because the bound holds through them.
    task test_random();
      int    phases       = 8;
      int    phase_cycles = floorplan_sel == FloorplanDefault ? 1500 : 2500;
      string disturb      = "all";
      bit    allowed_only;
      int unsigned swaps  = 0;
      void'($value$plusargs("phases=%d", phases));
      void'($value$plusargs("phase_cycles=%d", phase_cycles));
      void'($value$plusargs("disturb=%s", disturb));
      if (disturb != "all" && disturb != "allowed") end_failed($sformatf("unknown +disturb=%s", disturb));
      allowed_only = disturb == "allowed";
      do_reset(start_config(), DefaultGlobalCfg.aging_threshold);
      for (int phase = 0; phase < phases; phase++) begin
        int unsigned mode = phase % 4;
        if (phase > 0) begin
          int unsigned style = $urandom % StyleCount;
          age_t        threshold = random_threshold();
          commit_config(random_set(style), threshold);
          swaps++;
          $display("phase %0d: style %0d, aging threshold %0d, mode %0d", phase, style, threshold,
                   mode);
        end
        bench.rate_wake_off     = pick(20, 800);
        bench.rate_wake_on      = pick(0, 300);
        bench.rate_wake_parking = mode == 0 ? 0 : pick(0, 400);
        bench.rate_idle         = pick(20, 500);
        bench.rate_hint         = pick(0, 150);
        bench.hint_off_only     = mode == 0;
        bench.rate_freeze       = (mode == 1 || mode == 3) && !allowed_only ? pick(5, 80) : 0;
        bench.rate_fallback     = mode == 2 || mode == 3 ? pick(5, 80) : 0;
        bench.rate_hold         = mode == 3 && !allowed_only ? pick(5, 40) : 0;
        run_cycles(phase_cycles);
        bench.rate_freeze   = 0;
        bench.rate_fallback = 0;
        bench.rate_hold     = 0;
        bench.freeze_in     = '0;
        bench.fallback_in   = '0;
        bench.hold_in       = 1'b0;
      end
      drain(3000, "final drain");
      figure("configuration_swaps", $sformatf("%0d", swaps));
      end_test();
    endtask

    // ========================================================================
    // Test: freeze_fallback
    // ========================================================================

    task test_freeze_fallback();
      domain_cfg_array_t cfg;
      int                frozen_domain;
      int                accepted_cycle;
      int                on_cycles[2];
      if (floorplan_sel != FloorplanDefault) end_failed("freeze_fallback needs the default floorplan");
      do_reset(start_config(), DefaultGlobalCfg.aging_threshold);
      bench.quiet_traffic();
      commit_config(start_config(), DefaultGlobalCfg.aging_threshold);
      run_cycles(10);

      // a frozen domain grants nothing; the others go on
      bench.freeze_in[4] = 1'b1;
      run_cycles(2);
      bench.wake_once = module_mask('{ModAlu0, ModMul0, ModBr0, ModIrf0});
      run_cycles(40);
      expect_that(bench.grant_count[ModBr0] == 1, "branch unit in an unfrozen domain not granted");
      expect_that(bench.grant_count[ModAlu0] == 0 && bench.grant_count[ModMul0] == 0 && bench.grant_count[ModIrf0] == 0,
                  "module of frozen domain 4 granted");
      bench.freeze_in[4] = 1'b0;
      run_until_granted(module_mask('{ModAlu0, ModMul0, ModIrf0}), 60, "after the freeze of domain 4");
      figure("freeze_release_grant_cycle", $sformatf("%0d", bench.last_grant_cycle[ModIrf0]));
      run_cycles(12);

      // a freeze that arrives with the acceptance blocks the grant
      frozen_domain = 6;
      bench.wake_once[ModAlu0 + 2] = 1'b1;
      run_cycle();
      bench.freeze_in[frozen_domain] = 1'b1;
      accepted_cycle = bench.cycle;
      run_cycle();
      run_cycle();
      expect_that(bench.seen_flight[ModAlu0 + 2] && !bench.seen_grant[ModAlu0 + 2],
                  "module accepted in the cycle its domain froze was not held back");
      run_cycles(5);
      expect_that(bench.grant_count[ModAlu0 + 2] == 0, "module granted while its domain is frozen");
      bench.freeze_in[frozen_domain] = 1'b0;
      run_until_granted(module_mask('{ModAlu0 + 2}), 30, "after the freeze of domain 6");
      figure("frozen_accept_cycle", $sformatf("%0d", accepted_cycle));
      run_cycles(12);

      // fallback arriving while a step is in flight: the step is charged to the normal set
      cfg = start_config();
      bench.set_entry(cfg, ModAlu0, 4, 1'b1, 8);
      bench.set_entry(cfg, ModMul0, 4, 1'b1, 8);
      cfg[4].normal   = budget_set(16, 16, 32, 32);
      cfg[4].fallback = budget_set(12, 12, 24, 24);
      commit_config(cfg, DefaultGlobalCfg.aging_threshold);
      run_cycles(12);
      bench.idle_once = module_mask('{ModAlu0, ModMul0});
      run_cycle();
      while (!bench.source.req[ModAlu0].valid || !bench.source.req[ModMul0].valid) run_cycle();
      bench.fallback_in[4] = 1'b1;
      run_cycle();
      run_cycle();
      expect_that(bench.seen_grant[ModAlu0] && bench.seen_grant[ModMul0] && bench.seen_step[4] == -16,
                  $sformatf("two OFF steps accepted under the normal set not granted together (step %0d)",
                            bench.seen_step[4]));
      expect_that(!bench.seen_charged_fallback[4], "step accepted before the fallback charged to the fallback set");
      figure("fallback_inflight_step", $sformatf("%0d", bench.seen_step[4]));
      run_cycles(12);
      bench.wake_once = module_mask('{ModAlu0, ModMul0});
      run_until_granted(module_mask('{ModAlu0, ModMul0}), 40, "ON steps under fallback");
      on_cycles[0] = bench.last_grant_cycle[ModAlu0];
      on_cycles[1] = bench.last_grant_cycle[ModMul0];
      expect_that(on_cycles[0] != on_cycles[1],
                  "two ON steps of 8 granted in one cycle under a fallback up budget of 12");
      figure("fallback_on_grant_cycles", $sformatf("%0d,%0d", on_cycles[0], on_cycles[1]));
      bench.fallback_in[4] = 1'b0;
      run_cycles(12);

      // a freeze in one domain of a shared module leaves partial acceptances only
      bench.freeze_in[5] = 1'b1;
      run_cycles(2);
      bench.idle_once = module_mask('{ModIrf0});
      run_cycles(3);
      bench.wake_once = module_mask('{ModBr0 + 1});
      run_cycles(40);
      expect_that(bench.grant_count[ModIrf0] == 1, "register-file slice granted OFF while domain 5 is frozen");
      expect_that(bench.grant_count[ModBr0 + 1] == 1, "branch unit 23 not granted next to a frozen domain");
      bench.freeze_in[5] = 1'b0;
      run_until_granted(module_mask('{ModIrf0}), 40, "after the freeze of domain 5");

      // random freezes and fallbacks
      bench.rate_wake_off     = 400;
      bench.rate_wake_on      = 100;
      bench.rate_wake_parking = 100;
      bench.rate_idle         = 200;
      bench.rate_hint         = 50;
      bench.rate_freeze       = 60;
      bench.rate_fallback     = 60;
      run_cycles(3000);
      drain(2000, "freeze and fallback drain");
      end_test();
    endtask

    // ========================================================================
    // Test: l2_frozen_neighbour
    // ========================================================================

    // Formal floorplan with domains A = 1, B = 3, C = 2 and F = 0:
    // U = 6 in {F, A}, X = 10 in {A, B}, Y = 7 in {C, B}, Z = 8 in {A, C}.
    task l2_phase(input logic [MaxModules-1:0] mask, input int requested[MaxModules],
                  input string what, inout int worst);
      string line = "";
      run_until_granted(mask, 400, what);
      foreach (requested[m]) begin
        int waited;
        if (!mask[m]) continue;
        waited = bench.last_grant_cycle[m] - requested[m];
        line   = {line, $sformatf(" %0d:%0d", m, waited)};
        if (waited > worst) worst = waited;
      end
      $display("L2 %s: request-to-grant cycles per module%s", what, line);
    endtask

    task test_l2_frozen_neighbour();
      int unsigned thresholds[4] = '{0, 3, 8, 20};
      int          worst = 0;
      if (floorplan_sel != FloorplanFormal) end_failed("l2_frozen_neighbour needs the formal floorplan");
      foreach (thresholds[t]) begin
        for (int variant = 0; variant < 2; variant++) begin
          domain_cfg_array_t     cfg = uniform_set(10, budget_set(10, 10, 10, 10));
          logic [MaxModules-1:0] xyz = module_mask('{ModuleX, ModuleY, ModuleZ});
          int unsigned           u_grants;
          int                    requested[MaxModules];
          string                 label = $sformatf("T %0d order %0d", thresholds[t], variant);
          bench.set_entry(cfg, ModuleZ, DomainF, 1'b0, 10);
          if (variant == 1) bench.move_first(cfg, ModuleU, DomainA);
          do_reset(start_config(), DefaultGlobalCfg.aging_threshold);
          bench.quiet_traffic();
          commit_config(cfg, age_t'(thresholds[t]));
          bench.freeze_in[DomainF] = 1'b1;
          run_cycles(3);
          u_grants = bench.grant_count[ModuleU];

          // all four at once
          bench.wake_once = module_mask('{ModuleU, ModuleX, ModuleY, ModuleZ});
          foreach (requested[m]) requested[m] = bench.cycle + 1;
          l2_phase(xyz, requested, {label, ", ON together"}, worst);
          run_cycles(8);

          // OFF requests of X, Y and Z, registered after one cycle in PARKING
          bench.idle_once = xyz;
          foreach (requested[m]) requested[m] = bench.cycle + 2;
          l2_phase(xyz, requested, {label, ", OFF together"}, worst);
          run_cycles(3);

          // staggered ON requests
          bench.wake_once[ModuleX] = 1'b1;
          requested[ModuleX] = bench.cycle + 1;
          run_cycle();
          bench.wake_once[ModuleY] = 1'b1;
          requested[ModuleY] = bench.cycle + 1;
          run_cycle();
          bench.wake_once[ModuleZ] = 1'b1;
          requested[ModuleZ] = bench.cycle + 1;
          l2_phase(xyz, requested, {label, ", ON staggered"}, worst);
          expect_that(bench.grant_count[ModuleU] == u_grants, "U granted while domain F is frozen");

          // release F
          bench.freeze_in[DomainF] = 1'b0;
          run_until_granted(module_mask('{ModuleU}), 200, "U after the release of F");
        end
      end
      figure("l2_worst_latency", $sformatf("%0d", worst));
      end_test();
    endtask

    // ========================================================================
    // Test: b2_shared
    // ========================================================================

    task test_b2_shared();
      int unsigned thresholds[5] = '{0, 4, 8, 16, 32};
      int          worst = 0;
      int          worst_bound_slack = 1 << 30;
      if (floorplan_sel != FloorplanShared) end_failed("b2_shared needs the shared-module floorplan");
      foreach (thresholds[t]) begin
        for (int variant = 0; variant < 4; variant++) begin
          domain_cfg_array_t cfg = uniform_set(10, budget_set(10, 10, 10, 10));
          int                grant_at[MaxModules];
          int                first;
          int                last = 0;
          string             line;
          case (variant)
            1: begin
              bench.move_first(cfg, SharedModule, 0);
              bench.move_first(cfg, SharedModule, 1);
            end
            2: bench.move_first(cfg, SharedModule, 0);
            3: begin
              bench.move_first(cfg, SharedModule, 0);
              bench.move_last(cfg, 0, 0);
              cfg[1].order[0] = 2;
              cfg[1].order[1] = 5;
              cfg[1].order[2] = 0;
              cfg[1].order[3] = 1;
              cfg[1].order[4] = 3;
              cfg[1].order[5] = 4;
            end
            default: ;
          endcase
          do_reset(start_config(), DefaultGlobalCfg.aging_threshold);
          bench.quiet_traffic();
          commit_config(cfg, age_t'(thresholds[t]));
          run_cycles(2);
          for (int m = 0; m < MaxModules; m++) grant_at[m] = -1;
          bench.wake_once = module_mask('{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10});
          run_cycle();
          first = bench.cycle;
          while (bench.cycle < first + 400) begin
            bit all = 1'b1;
            run_cycle();
            foreach (bench.latency.granted_module[i]) begin
              grant_at[bench.latency.granted_module[i]] = bench.latency.granted_latency[i];
            end
            for (int m = 0; m < int'(num_modules); m++) if (grant_at[m] < 0) all = 1'b0;
            if (all) break;
          end
          line = "";
          for (int m = 0; m < int'(num_modules); m++) begin
            line = {line, $sformatf(" %0d:%0d", m, grant_at[m])};
            if (grant_at[m] < 0) fail($sformatf("B2: module %0d not granted in 400 cycles", m));
            if (grant_at[m] > last) last = grant_at[m];
          end
          $display("B2 T %0d order %0d: grant latency per module%s; last %0d", thresholds[t], variant,
                   line, last);
          if (last > worst) worst = last;
        end
      end
      figure("b2_worst_latency", $sformatf("%0d", worst));
      figure("b2_formal_target", "48");
      $display("B2 worst request-to-grant latency %0d cycles against the 48-cycle target: %s", worst,
               pick_word(worst <= 48, "within", "above"));
      end_test();
    endtask

    // ========================================================================
    // Test: l1_window
    // ========================================================================

    task test_l1_window();
      int offsets[8] = '{-3, -2, -1, 0, 1, 2, 3, 5};
      if (floorplan_sel != FloorplanFormal) end_failed("l1_window needs the formal floorplan");
      foreach (offsets[k]) begin
        for (int variant = 0; variant < 2; variant++) begin
          domain_cfg_array_t cfg = uniform_set(5, budget_set(16, 16, 32, 32));
          int                c;
          int                grants[3];
          cfg[0].normal   = budget_set(10, 10, 10, 10);
          cfg[0].fallback = budget_set(10, 10, 10, 10);
          bench.set_entry(cfg, 0, 0, 1'b1, 10);
          bench.set_entry(cfg, 1, 0, 1'b1, 10);
          bench.set_entry(cfg, 6, 0, 1'b1, 10);
          bench.set_entry(cfg, 6, 1, 1'b0, 5);
          bench.set_entry(cfg, 8, 0, 1'b0, 5);
          bench.set_entry(cfg, 9, 0, 1'b0, 5);
          if (variant == 1) bench.move_first(cfg, 6, 0);
          do_reset(start_config(), DefaultGlobalCfg.aging_threshold);
          bench.quiet_traffic();
          commit_config(cfg, DefaultGlobalCfg.aging_threshold);
          bench.wake_once[0] = 1'b1;
          run_until_granted(module_mask('{0}), 20, "L1 first ON");
          run_cycles(20);
          c = bench.cycle + 4;
          bench.mark_grants();
          while (bench.cycle < c + 6) begin
            if (bench.cycle == c) bench.idle_once[0] = 1'b1;
            if (bench.cycle == c + offsets[k]) begin
              bench.wake_once[1] = 1'b1;
              bench.wake_once[6] = 1'b1;
            end
            run_cycle();
          end
          await_grants(module_mask('{0, 1, 6}), 80, "L1 OFF then two ONs");
          grants[0] = bench.last_grant_cycle[0] - c;
          grants[1] = bench.last_grant_cycle[1] - c;
          grants[2] = bench.last_grant_cycle[6] - c;
          $display("L1 offset %0d order %0d: OFF grant %0d, ON grants %0d and %0d (cycles after the idle)",
                   offsets[k], variant, grants[0], grants[1], grants[2]);
          expect_that(grants[1] - grants[2] >= 8 || grants[2] - grants[1] >= 8,
                      "two ON steps of the window budget granted less than 8 cycles apart");
          run_cycles(10);
        end
      end
      figure("l1_peak_window_up", $sformatf("%0d", bench.budget.peak_window_up[0]));
      figure("l1_peak_window_down", $sformatf("%0d", bench.budget.peak_window_down[0]));
      end_test();
    endtask

    // ========================================================================
    // Test: o2_bypass_and_request
    // ========================================================================

    task test_o2_bypass_and_request();
      if (floorplan_sel != FloorplanFormal) end_failed("o2_bypass_and_request needs the formal floorplan");
      for (int budget_kind = 0; budget_kind < 2; budget_kind++) begin
        // request of A registered at hint bench.cycle + offset
        for (int offset = -2; offset <= 2; offset++) begin
          domain_cfg_array_t cfg = uniform_set(5, budget_set(16, 16, 32, 32));
          budget_set_t       set = budget_kind == 0 ? budget_set(12, 12, 40, 40) : budget_set(16, 16, 12, 12);
          int                hint_cycle;
          bit                slice_busy;
          cfg[0].normal   = set;
          cfg[0].fallback = set;
          bench.set_entry(cfg, ModuleA, 0, 1'b1, 8);
          bench.set_entry(cfg, ModuleB, 0, 1'b1, 8);
          bench.set_entry(cfg, 6, 0, 1'b0, 5);
          bench.set_entry(cfg, 8, 0, 1'b0, 5);
          bench.set_entry(cfg, 9, 0, 1'b0, 5);
          do_reset(start_config(), DefaultGlobalCfg.aging_threshold);
          bench.quiet_traffic();
          commit_config(cfg, DefaultGlobalCfg.aging_threshold);
          run_cycles(10);
          hint_cycle = bench.cycle + 3;
          slice_busy = 1'b0;
          bench.mark_grants();
          while (bench.cycle <= hint_cycle + 2) begin
            if (bench.cycle == hint_cycle + offset - 1) bench.wake_once[ModuleA] = 1'b1;
            bench.hint_in[ModuleB] = bench.cycle == hint_cycle;
            if (bench.cycle == hint_cycle) slice_busy = bench.source.req[ModuleA].valid;
            run_cycle();
          end
          bench.hint_in = '0;
          await_grants(module_mask('{ModuleA, ModuleB}), 60, "O2 request and hint");
          $display("O2 %s budget, request offset %0d: A granted %0d, B granted %0d by %s",
                   pick_word(budget_kind == 0, "per-cycle", "window"), offset,
                   bench.last_grant_cycle[ModuleA] - hint_cycle, bench.last_grant_cycle[ModuleB] - hint_cycle,
                   pick_word(bench.last_grant_bypass[ModuleB], "bypass", "request"));
          if (slice_busy) begin
            expect_that(!bench.last_grant_bypass[ModuleB],
                        "hinted module bypassed while the domain's request slice was not empty");
          end
          if (offset > 0) begin
            expect_that(bench.last_grant_bypass[ModuleB],
                        "hint in an idle domain with a clear window did not take the bypass");
          end
          if (budget_kind == 1) begin
            int apart = bench.last_grant_cycle[ModuleA] - bench.last_grant_cycle[ModuleB];
            expect_that(apart >= 8 || apart <= -8, "window budget of 12 holds two steps of 8");
          end else begin
            expect_that(bench.last_grant_cycle[ModuleA] != bench.last_grant_cycle[ModuleB],
                        "per-cycle budget of 12 holds two steps of 8");
          end
          run_cycles(5);
        end
      end
      end_test();
    endtask

    // ========================================================================
    // Test: o1_held_hint
    // ========================================================================

    task hint_episode(input logic [MaxModules-1:0] mask, input int length,
                      input int expected, input string what);
      int unsigned baseline[MaxModules];
      for (int m = 0; m < MaxModules; m++) baseline[m] = bench.grant_count[m];
      bench.hint_in = mask;
      run_cycles(length);
      bench.hint_in = '0;
      run_cycles(20);
      for (int m = 0; m < int'(num_modules); m++) begin
        if (!mask[m]) continue;
        if (int'(bench.grant_count[m] - baseline[m]) != expected) begin
          fail($sformatf("%s: module %0d granted %0d times, expected %0d", what, m,
                         bench.grant_count[m] - baseline[m], expected));
        end
      end
    endtask

    task test_o1_held_hint();
      int lengths[4] = '{1, 2, 5, 12};
      if (floorplan_sel != FloorplanDefault) end_failed("o1_held_hint needs the default floorplan");
      do_reset(start_config(), DefaultGlobalCfg.aging_threshold);
      bench.quiet_traffic();
      commit_config(start_config(), DefaultGlobalCfg.aging_threshold);
      run_cycles(10);
      foreach (lengths[k]) begin
        hint_episode(module_mask('{ModBr0}), lengths[k], 1, "held hint on an idle OFF module");
        expect_that(bench.last_grant_bypass[ModBr0], "held hint in an idle domain did not take the bypass");
        expect_that(bench.source.state[ModBr0] == GateOn, "hinted module did not reach ON");
        hint_episode(module_mask('{ModBr0}), 10, 0, "hint on an ON module");
        bench.idle_once[ModBr0] = 1'b1;
        run_until_granted(module_mask('{ModBr0}), 30, "OFF after a hint");
        run_cycles(10);
      end

      // shared module in four domains
      hint_episode(module_mask('{ModIrf0}), 6, 1, "held hint on a module in four domains");
      expect_that(bench.last_grant_bypass[ModIrf0], "hint on an idle four-domain module did not take the bypass");

      // busy domain: the hint turns into a request
      bench.wake_once[ModMul0] = 1'b1;
      run_cycle();
      hint_episode(module_mask('{ModAlu0}), 6, 1, "held hint in a busy domain");
      expect_that(!bench.last_grant_bypass[ModAlu0], "hint bypassed while its domain had a request");

      // two hints in one domain: neither is alone
      hint_episode(module_mask('{ModAlu0 + 1, ModMul0 + 1}), 4, 1, "two hints in one domain");
      expect_that(!bench.last_grant_bypass[ModAlu0 + 1] && !bench.last_grant_bypass[ModMul0 + 1],
                  "one of two hints in a domain took the bypass");

      // hints on every module that is already ON
      begin
        logic [MaxModules-1:0] on_mask = '0;
        for (int m = 0; m < int'(num_modules); m++) on_mask[m] = bench.source.state[m] == GateOn;
        hint_episode(on_mask, 10, 0, "hints on ON modules");
      end
      end_test();
    endtask

    // ========================================================================
    // Test: bypass_commit_swap
    // ========================================================================

    // Domain 2 holds H = 4 and S = 7 only. The swap raises the weight of H
    // from 2 to 20 under a window bench.budget of 20.
    task test_bypass_commit_swap();
      domain_cfg_array_t cfg_old;
      domain_cfg_array_t cfg_new;
      if (floorplan_sel != FloorplanFormal) end_failed("bypass_commit_swap needs the formal floorplan");
      cfg_old = uniform_set(2, budget_set(20, 20, 20, 20));
      bench.set_entry(cfg_old, ModuleS, 2, 1'b1, 5);
      bench.set_entry(cfg_old, ModuleS, 3, 1'b0, 2);
      bench.set_entry(cfg_old, 8, 2, 1'b0, 2);
      bench.set_entry(cfg_old, 9, 2, 1'b0, 2);
      cfg_new = cfg_old;
      bench.set_entry(cfg_new, ModuleH, 2, 1'b1, 20);
      // recent: the step of S is still in the window at the swap
      for (int age = 0; age < 2; age++) begin
        bit recent = age == 0;
        for (int offset = 0; offset <= 2; offset++) begin
          int step_cycle;
          int swap_cycle;
          int hint_cycle;
          do_reset(start_config(), DefaultGlobalCfg.aging_threshold);
          bench.quiet_traffic();
          commit_config(cfg_old, DefaultGlobalCfg.aging_threshold);
          run_cycles(10);
          bench.wake_once[ModuleS] = 1'b1;
          run_until_granted(module_mask('{ModuleS}), 10, "step of S");
          step_cycle = bench.last_grant_cycle[ModuleS];
          if (!recent) run_cycles(10);

          // commit with the hint placed around the swap cycle
          bench.hold_in = 1'b1;
          do run_cycle(); while (bench.model.s2_busy());
          bench.swap_config(cfg_new, bench.threshold_active);
          check_stop();
          swap_cycle = bench.cycle;
          hint_cycle = swap_cycle + offset;
          for (int k = 0; k < 8; k++) begin
            bench.hint_in[ModuleH] = bench.cycle >= hint_cycle;
            run_cycle();
            bench.hold_in  = 1'b0;
          end
          bench.hint_in = '0;
          await_grants(module_mask('{ModuleH}), 40, "hinted module after the swap");
          $display("swap %s step, hint at swap + %0d: S stepped %0d, swap %0d, H granted %0d by %s",
                   pick_word(recent, "recent", "old"), offset, step_cycle, swap_cycle,
                   bench.last_grant_cycle[ModuleH], pick_word(bench.last_grant_bypass[ModuleH], "bypass", "request"));
          expect_that(!bench.last_grant_bypass[ModuleH] || bench.last_grant_cycle[ModuleH] >= swap_cycle + 3,
                      "hinted module bypassed before the fit bits were recomputed under the new set");
          if (recent) begin
            expect_that(bench.last_grant_cycle[ModuleH] >= step_cycle + 8,
                        "weight 20 admitted while a step of 5 is in the window of 20");
          end
          if (!recent && offset == 2) begin
            expect_that(bench.last_grant_bypass[ModuleH],
                        "hint after the fit bits were recomputed did not take the bypass");
          end
        end
      end
      end_test();
    endtask

    // ========================================================================
    // Test: hold_quiescent
    // ========================================================================

    task test_hold_quiescent();
      int unsigned most_held = 0;
      if (floorplan_sel != FloorplanDefault) end_failed("hold_quiescent needs the default floorplan");
      do_reset(start_config(), DefaultGlobalCfg.aging_threshold);
      bench.quiet_traffic();
      commit_config(start_config(), DefaultGlobalCfg.aging_threshold);
      for (int round = 0; round < 4; round++) begin
        logic [MaxModules-1:0] held = '0;
        int                    hold_cycle;
        bench.rate_wake_off = 600;
        bench.rate_idle     = 300;
        bench.rate_wake_on  = 50;
        run_cycles(150);
        bench.quiet_traffic();
        bench.hold_in    = 1'b1;
        hold_cycle = bench.cycle;
        run_cycle();
        for (int m = 0; m < int'(num_modules); m++) held[m] = bench.source.req[m].valid;
        for (int k = 0; k < 25; k++) begin
          if (round == 2 && k == 10) begin
            bench.swap_config(random_set(StyleMixed), bench.threshold_active);
            check_stop();
          end
          run_cycle();
          expect_that(bench.seen_grant == '0 && bench.seen_flight == '0 && bench.seen_busy === 1'b0,
                      "grant or acceptance under the commit hold");
          for (int m = 0; m < int'(num_modules); m++) begin
            if (held[m] && !bench.source.req[m].valid) fail($sformatf("request of module %0d lost under the hold", m));
          end
        end
        $display("hold round %0d: %0d requests held from cycle %0d", round, $countones(held),
                 hold_cycle);
        if ($countones(held) > most_held) most_held = $countones(held);
        bench.hold_in = 1'b0;
        run_until_granted(held, 600, "requests after the hold");
      end
      expect_that(most_held > 0, "no request was pending under the hold");
      figure("hold_most_requests", $sformatf("%0d", most_held));
      drain(2000, "hold drain");
      end_test();
    endtask

    // ========================================================================
    // Test selection
    // ========================================================================

    task run();
      string       test_name;
      int unsigned seed;
      test_name = "";
      seed      = 1;
      void'($value$plusargs("test=%s", test_name));
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("max_cycles=%d", bench.max_cycles));
      void'($value$plusargs("max_errors=%d", bench.max_errors));
      bench.verbose = $test$plusargs("verbose");
      void'($urandom(seed));
      bench.test_name = test_name;
      $display("bdt_adm_tb: test %s, seed %0d, %0d modules, %0d domains, %0d entries, floorplan %0d",
               test_name, seed, num_modules, num_domains, num_entries, floorplan_sel);
      case (test_name)
        "random":                test_random();
        "freeze_fallback":       test_freeze_fallback();
        "l2_frozen_neighbour":   test_l2_frozen_neighbour();
        "b2_shared":             test_b2_shared();
        "l1_window":             test_l1_window();
        "o2_bypass_and_request": test_o2_bypass_and_request();
        "o1_held_hint":          test_o1_held_hint();
        "bypass_commit_swap":    test_bypass_commit_swap();
        "hold_quiescent":        test_hold_quiescent();
        default:                 end_failed($sformatf("unknown test '%s'", test_name));
      endcase
      if (!verdict) end_failed("test returned without a verdict");
    endtask

  endclass

endpackage
