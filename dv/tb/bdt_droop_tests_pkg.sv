// ============================================================================
// bdt_droop_tests_pkg.sv : tests of the droop unit testbench
// ============================================================================

package bdt_droop_tests_pkg;

  import bdt_pkg::*;
  import bdt_droop_model_pkg::*;
  import bdt_droop_stim_pkg::*;
  import bdt_droop_tb_pkg::*;

  // Unit that carries the directed sequences; the others see plain noise
  localparam int unsigned Directed = 0;

  // Latency requirement from the sample to throttle_o
  localparam int LatencyLimit = 3;

  // Work that the testbench module does for a test
  typedef enum int unsigned {
    CommandCycle       = 0,
    CommandReset       = 1,
    CommandAssertReset = 2
  } command_e;

  typedef enum int unsigned {
    KindParity  = 0,
    KindAbove   = 1,
    KindBelow   = 2,
    KindStuck   = 3,
    KindMissing = 4
  } fault_kind_e;

  class bdt_droop_tests;

    int unsigned    num_units;
    bdt_droop_bench bench;
    bit             verdict;
    // a lower cycle limit from the command line caps every test's own
    longint         watchdog_cap;

    event           request;
    event           done;
    command_e       command;
    int             command_argument;
    // outputs one time step after a mid-cycle reset
    droop_out_t     captured[MaxUnits];

    function new(input int unsigned num_units);
      this.num_units = num_units;
      bench          = new(num_units);
      verdict        = 1'b0;
      watchdog_cap   = -1;
      void'($value$plusargs("max_cycles=%d", watchdog_cap));
    endfunction

    // ------------------------------------------------------------------------
    // Verdict and figures
    // ------------------------------------------------------------------------

    function void figure(input string name, input string value);
      $display("FIGURE %s %s", name, value);
    endfunction

    function longint unsigned total(input longint unsigned values[MaxUnits]);
      longint unsigned sum = 0;
      for (int u = 0; u < int'(num_units); u++) sum += values[u];
      return sum;
    endfunction

    function void print_figures();
      figure("cycles", $sformatf("%0d", bench.cycle));
      figure("unit_cycles_checked", $sformatf("%0d", bench.unit_cycles));
      figure("throttle_rises", $sformatf("%0d", total(bench.rises_seen)));
      if (bench.latency_count[ThrottleLight] > 0) begin
        figure("worst_latency_light", $sformatf("%0d", bench.latency_worst[ThrottleLight]));
      end
      if (bench.latency_count[ThrottleHeavy] > 0) begin
        figure("worst_latency_heavy", $sformatf("%0d", bench.latency_worst[ThrottleHeavy]));
      end
      figure("mismatches", $sformatf("%0d", bench.error_count));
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

    function void end_test();
      if (bench.error_count > 0) end_failed(bench.first_error);
      if (bench.compare_cycles == 0) end_failed("no cycle was checked");
      if (verdict) return;
      verdict = 1'b1;
      print_figures();
      $display("TEST PASSED");
      $finish;
    endfunction

    // ------------------------------------------------------------------------
    // Cycles and reset, served by the testbench module
    // ------------------------------------------------------------------------

    task serve(input command_e what, input int argument);
      command          = what;
      command_argument = argument;
      -> request;
      @(done);
      check_stop();
    endtask

    task run_cycle();
      serve(CommandCycle, 1);
      if (bench.cycle > bench.max_cycles || (watchdog_cap >= 0 && bench.cycle > watchdog_cap)) begin
        end_failed($sformatf("cycle watchdog at cycle %0d", bench.cycle));
      end
    endtask

    task run_cycles(input longint count);
      for (longint k = 0; k < count; k++) run_cycle();
    endtask

    // Reset is asserted at once and released just after a rising edge
    task do_reset(input int edges);
      for (int u = 0; u < int'(num_units); u++) bench.source[u].clear();
      serve(CommandReset, edges);
    endtask

    // ------------------------------------------------------------------------
    // Directed sequences on one unit
    // ------------------------------------------------------------------------

    function void quiet_sources(input int unsigned noise);
      for (int u = 0; u < int'(num_units); u++) begin
        bench.source[u].clear();
        bench.source[u].noise             = noise;
        bench.source[u].nominal           = 160;
        bench.source[u].spike_per_million = 0;
        bench.source[u].valid_per_thousand = 1000;
      end
    endfunction

    // Sends one sample on the directed unit; returns its cycle
    task send(input bit sample_valid, input int unsigned sample_code,
                        input bit bad_parity, output longint at);
      bench.source[Directed].push_sample(sample_valid, sample_code, bad_parity);
      at = bench.cycle;
      run_cycle();
    endtask

    task send_code(input int unsigned sample_code);
      longint at;
      send(1'b1, sample_code, 1'b0, at);
    endtask

    task send_codes(input int unsigned sample_code, input int count);
      repeat (count) send_code(sample_code);
    endtask

    // Noisy nominal samples on the directed unit
    task send_nominal(input int count);
      bench.source[Directed].plan_nominal(count);
      run_cycles(count);
    endtask

    task pulse_clear(input int unsigned unit);
      bench.clear_in[unit] = 1'b1;
    endtask

    // Runs until the directed unit shows the level, at most `limit` cycles
    task await_level(input throttle_e level, input int limit, input string what);
      for (int waited = 0; waited < limit; waited++) begin
        if (bench.seen[Directed].throttle == level) return;
        run_cycle();
      end
      fail($sformatf("%s: throttle %0d not reached within %0d cycles (seen %0d)", what, int'(level),
                     limit, int'(bench.seen[Directed].throttle)));
    endtask

    // ------------------------------------------------------------------------
    // Test: noise
    // ------------------------------------------------------------------------

    // The trace of the requirement: nominal code with uniform noise of plus or
    // minus 3 and one-sample spikes at one in 1,000 that cross both thresholds.
    // With mixed spikes, out-of-range and bad-parity spikes raise faults that
    // software clears again.
    task test_noise(input bit mixed);
      longint cycles = 1_000_000;
      longint unsigned spikes = 0;
      longint unsigned clears = 0;
      void'($value$plusargs("cycles=%d", cycles));
      bench.max_cycles = cycles + 1000;
      do_reset(2);
      quiet_sources(3);
      for (int u = 0; u < int'(num_units); u++) begin
        bench.source[u].spike_per_million = 1000;
        if (mixed) bench.source[u].spike_kinds = '{1'b1, 1'b1, 1'b1, 1'b1};
        else bench.source[u].spike_kinds = '{1'b1, 1'b0, 1'b0, 1'b0};
      end
      for (longint c = 0; c < cycles; c++) begin
        run_cycle();
        if (mixed && c % 512 == 511) begin
          for (int u = 0; u < int'(num_units); u++) begin
            if (bench.seen[u].fallback) begin
              pulse_clear(u);
              clears++;
            end
          end
        end
      end
      for (int u = 0; u < int'(num_units); u++) spikes += bench.source[u].spikes;
      figure("noise_cycles_per_unit", $sformatf("%0d", cycles));
      figure("units", $sformatf("%0d", num_units));
      figure("spikes", $sformatf("%0d", spikes));
      figure("false_throttles", $sformatf("%0d in %0d unit-cycles", total(bench.rises_seen),
                                          bench.unit_cycles));
      if (mixed) begin
        figure("fault_flag_rises", $sformatf("%0d", total(bench.fault_rises)));
        figure("fault_clears", $sformatf("%0d", clears));
        expect_that(total(bench.fault_rises) > 0, "no spike raised a fault");
      end
      expect_that(spikes > longint'(cycles) * num_units / 2000, "too few spikes were sent");
      expect_that(total(bench.rises_seen) == 0,
                  $sformatf("%0d false throttles under noise", total(bench.rises_seen)));
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Test: droops
    // ------------------------------------------------------------------------

    // A droop's delivered samples lie deeper than its threshold by more than
    // the noise, so every delivered sample crosses.
    function int unsigned droop_level(input bit heavy);
      int unsigned margin = bench.source[0].noise + 1;
      if (heavy) return $urandom_range(int'(bench.cfg.heavy_threshold) - margin,
                                       int'(bench.cfg.range_low) + margin);
      return $urandom_range(int'(bench.cfg.light_threshold) - margin,
                            int'(bench.cfg.heavy_threshold) + margin + 1);
    endfunction

    function int unsigned droop_length();
      int unsigned pick = $urandom_range(99, 0);
      if (pick < 20) return 2;
      if (pick < 40) return 3;
      if (pick < 55) return 4;
      if (pick < 70) return 5;
      return $urandom_range(12, 6);
    endfunction

    task test_droops();
      longint      cycles = 200_000;
      int unsigned caught      [2] = '{0, 0};
      int unsigned caught_total[2] = '{0, 0};
      int unsigned two_caught  = 0;
      int unsigned two_total   = 0;
      int unsigned disturbed   = 0;
      int unsigned unclean     = 0;
      int unsigned by_length   [13];
      int unsigned caught_by_length[13];
      void'($value$plusargs("cycles=%d", cycles));
      bench.max_cycles = cycles + 1000;
      for (int i = 0; i < 13; i++) begin
        by_length[i]        = 0;
        caught_by_length[i] = 0;
      end
      do_reset(2);
      quiet_sources(3);
      for (int u = 0; u < int'(num_units); u++) begin
        bench.source[u].spike_per_million = 1000;
        bench.source[u].spike_kinds       = '{1'b1, 1'b0, 1'b0, 1'b0};
      end
      for (longint c = 0; c < cycles; c++) begin
        for (int u = 0; u < int'(num_units); u++) begin
          if (bench.source[u].idle()) begin
            bit heavy = 1'($urandom);
            bench.source[u].plan_nominal($urandom_range(90, 40));
            void'(bench.source[u].plan_droop_at(droop_length(), droop_level(heavy), heavy));
          end
        end
        run_cycle();

        // judge each droop once its window has passed
        for (int u = 0; u < int'(num_units); u++) begin
          while (bench.source[u].droops.size() > 0) begin
            droop_t    droop = bench.source[u].droops[0];
            throttle_e need  = droop.heavy ? ThrottleHeavy : ThrottleLight;
            throttle_e peak;
            if (droop.last_cycle < 0 || bench.cycle - 1 < droop.last_cycle + 12) break;
            void'(bench.source[u].droops.pop_front());
            if (bench.throttle_at(u, droop.first_cycle - 1) != ThrottleNone) begin
              unclean++;
              continue;
            end
            peak = bench.peak_between(u, droop.first_cycle, droop.last_cycle + 1 + longint'(LatencyLimit));
            if (droop.delivered >= 3) begin
              int index = droop.delivered > 12 ? 12 : int'(droop.delivered);
              caught_total[droop.heavy]++;
              by_length[index]++;
              if (peak >= need) begin
                caught[droop.heavy]++;
                caught_by_length[index]++;
              end else begin
                fail($sformatf("unit %0d: %s droop of %0d delivered samples at level %0d from cycle %0d missed (peak throttle %0d by cycle %0d)",
                               u, word(droop.heavy, "heavy", "light"), droop.delivered, droop.level,
                               droop.first_cycle, int'(peak), droop.last_cycle + 1 + longint'(LatencyLimit)));
              end
            end else if (droop.delivered == 2 && droop.length == 2) begin
              if (bench.source[u].spike_between(droop.first_cycle - 3, droop.last_cycle + 3)) begin
                disturbed++;
                continue;
              end
              two_total++;
              peak = bench.peak_between(u, droop.first_cycle, droop.last_cycle + 8);
              if (peak != ThrottleNone) begin
                two_caught++;
                fail($sformatf("unit %0d: droop of 2 samples from cycle %0d throttled to %0d",
                               u, droop.first_cycle, int'(peak)));
              end
            end
          end
        end
      end
      figure("droops_caught", $sformatf("%0d/%0d", caught[0] + caught[1],
                                        caught_total[0] + caught_total[1]));
      figure("light_droops_caught", $sformatf("%0d/%0d", caught[0], caught_total[0]));
      figure("heavy_droops_caught", $sformatf("%0d/%0d", caught[1], caught_total[1]));
      for (int i = 3; i < 13; i++) begin
        if (by_length[i] > 0) begin
          string name = $sformatf("droops_caught_length_%0d", i);
          if (i == 12) name = {name, "_or_more"};
          figure(name, $sformatf("%0d/%0d", caught_by_length[i], by_length[i]));
        end
      end
      figure("two_sample_droops_throttled", $sformatf("%0d/%0d", two_caught, two_total));
      figure("two_sample_droops_next_to_a_spike", $sformatf("%0d", disturbed));
      figure("droops_not_starting_from_none", $sformatf("%0d", unclean));
      expect_that(caught_total[0] > 100 && caught_total[1] > 100, "too few droops were judged");
      expect_that(two_total > 50, "too few two-sample droops were judged");
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Test: latency
    // ------------------------------------------------------------------------

    // A rectangular droop after a full filter of nominal codes gives its first
    // crossing median with its second sample, so the sample at first + P - 1
    // completes a persistence of P.
    task latency_case(input bit heavy, input int unsigned persistence, input bit noisy,
                                inout int worst);
      droop_cfg_t  value = DefaultDroopCfg;
      int unsigned level = heavy ? 60 : 116;
      throttle_e   need  = heavy ? ThrottleHeavy : ThrottleLight;
      longint      first;
      longint      complete;
      int          latency = -1;
      value.persistence = 3'(persistence);
      // noise-free codes would otherwise raise the stuck fault
      value.stuck_count = '0;
      bench.set_config(value);
      bench.source[Directed].noise = noisy ? 3 : 0;
      send_nominal(20);
      expect_that(bench.seen[Directed].throttle == ThrottleNone, "latency case does not start from none");
      first    = bench.cycle;
      complete = first + longint'(persistence == 0 ? 1 : int'(persistence));
      void'(bench.source[Directed].plan_droop_at(persistence + 6, level, heavy));
      for (int k = 0; k < int'(persistence) + 12; k++) begin
        run_cycle();
        if (latency < 0 && bench.seen[Directed].throttle >= need) begin
          latency = int'(bench.cycle - 1 - complete);
        end
      end
      $display("latency %s persistence %0d%s: droop from cycle %0d, completed by the sample of cycle %0d, %0d cycles",
               word(heavy, "heavy", "light"), persistence, word(noisy, " noisy", ""), first, complete, latency);
      if (latency < 0) fail($sformatf("%s droop with persistence %0d never throttled",
                                      word(heavy, "heavy", "light"), persistence));
      else if (latency > LatencyLimit) begin
        fail($sformatf("%s latency %0d cycles with persistence %0d is above the requirement of %0d",
                       word(heavy, "heavy", "light"), latency, persistence, LatencyLimit));
      end
      if (latency > worst) worst = latency;
      bench.source[Directed].noise = 0;
      send_nominal(60);
      await_level(ThrottleNone, 40, "release after a latency case");
    endtask

    task test_latency();
      int worst[2] = '{-1, -1};
      do_reset(2);
      quiet_sources(3);
      for (int heavy = 0; heavy < 2; heavy++) begin
        latency_case(heavy[0], 3, 1'b0, worst[heavy]);
        latency_case(heavy[0], 3, 1'b1, worst[heavy]);
        for (int p = 1; p <= 7; p++) latency_case(heavy[0], p, 1'b0, worst[heavy]);
      end

      // light then heavy from the same droop
      begin
        droop_cfg_t  value = DefaultDroopCfg;
        int unsigned stairs[$];
        longint      first;
        int          latency = -1;
        value.stuck_count = '0;
        bench.set_config(value);
        send_nominal(20);
        for (int k = 0; k < 6; k++) stairs.push_back(116);
        for (int k = 0; k < 6; k++) stairs.push_back(60);
        first = bench.cycle;
        void'(bench.source[Directed].plan_shape(stairs, 1'b1));
        for (int k = 0; k < 16; k++) begin
          run_cycle();
          if (latency < 0 && bench.seen[Directed].throttle == ThrottleHeavy) begin
            latency = int'(bench.cycle - 1 - (first + 6 + 3));
          end
        end
        $display("latency light to heavy: %0d cycles", latency);
        expect_that(latency >= 0 && latency <= LatencyLimit,
                    $sformatf("light to heavy latency %0d is above %0d", latency, LatencyLimit));
        if (latency > worst[1]) worst[1] = latency;
        send_nominal(60);
      end

      // samples every other cycle, completing sample taken from the model
      begin
        bench.source[Directed].valid_per_thousand = 500;
        bench.source[Directed].noise              = 3;
        for (int k = 0; k < 20; k++) begin
          bit heavy = k[0];
          send_nominal(80);
          void'(bench.source[Directed].plan_droop_at(8, heavy ? 60 : 116, heavy));
          run_cycles(30);
        end
        bench.source[Directed].valid_per_thousand = 1000;
      end

      figure("latency_light_cycles", $sformatf("%0d", worst[0]));
      figure("latency_heavy_cycles", $sformatf("%0d", worst[1]));
      figure("latency_requirement_cycles", $sformatf("%0d", LatencyLimit));
      expect_that(bench.latency_worst[ThrottleLight] <= LatencyLimit &&
                  bench.latency_worst[ThrottleHeavy] <= LatencyLimit,
                  "a rise with gapped samples was later than the requirement");
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Tests: faults
    // ------------------------------------------------------------------------


    function sensor_fault_t kind_mask(input fault_kind_e kind);
      sensor_fault_t mask = '0;
      case (kind)
        KindParity: mask.parity  = 1'b1;
        KindAbove:  mask.above   = 1'b1;
        KindBelow:  mask.below   = 1'b1;
        KindStuck:  mask.stuck   = 1'b1;
        default:    mask.missing = 1'b1;
      endcase
      return mask;
    endfunction

    // Raises one fault on the directed unit while the sensor stands at `level`;
    // returns the cycle in which the flag is set
    task raise_fault(input fault_kind_e kind, input int unsigned level, output longint set_at);
      longint at;
      case (kind)
        KindParity: send(1'b1, level, 1'b1, at);
        KindAbove:  send(1'b1, 250, 1'b0, at);
        KindBelow:  send(1'b1, 5, 1'b0, at);
        KindStuck: begin
          // a code the noise left behind cannot extend the run
          send(1'b1, level + 1, 1'b0, at);
          for (int k = 0; k < int'(DefaultDroopCfg.stuck_count); k++) send(1'b1, level, 1'b0, at);
        end
        default: begin
          for (int k = 0; k < int'(DefaultDroopCfg.missing_count); k++) send(1'b0, level, 1'b0, at);
        end
      endcase
      set_at = at;
    endtask

    // Runs the cycle after the fault was set and checks its flags and outputs
    task check_fault_set(input fault_kind_e kind, input longint set_at, input string what);
      droop_out_t now;
      run_cycle();
      now = bench.seen[Directed];
      expect_that(bench.cycle - 1 == set_at + 1, $sformatf("%s: check is not in the cycle after the fault", what));
      expect_that((now.fault & kind_mask(kind)) != '0,
                  $sformatf("%s: flag %s not shown in the cycle after the fault sample of cycle %0d (fault %05b)",
                            what, kind.name(), set_at, now.fault));
      expect_that(now.fallback && !now.freeze,
                  $sformatf("%s: fallback %0d freeze %0d in the cycle after the fault", what,
                            now.fallback, now.freeze));
    endtask

    // Sends nominal samples and checks that the level holds and no freeze is shown
    task hold_while_faulty(input throttle_e level, input int count, input string what);
      for (int k = 0; k < count; k++) begin
        run_cycle();
        expect_that(bench.seen[Directed].throttle == level,
                    $sformatf("%s: throttle fell to %0d while faulty", what,
                              int'(bench.seen[Directed].throttle)));
        expect_that(bench.seen[Directed].fallback && !bench.seen[Directed].freeze,
                    $sformatf("%s: fallback %0d freeze %0d while faulty", what,
                              bench.seen[Directed].fallback, bench.seen[Directed].freeze));
      end
    endtask

    task clear_and_release(input string what);
      pulse_clear(Directed);
      send_nominal(2);
      expect_that(bench.seen[Directed].fault == '0 && !bench.seen[Directed].fallback,
                  $sformatf("%s: flags %05b still set after the clear", what, bench.seen[Directed].fault));
      if (bench.seen[Directed].throttle != ThrottleNone) begin
        expect_that(bench.seen[Directed].freeze, $sformatf("%s: no freeze after the clear", what));
      end
      send_nominal(50);
      expect_that(bench.seen[Directed].throttle == ThrottleNone,
                  $sformatf("%s: level %0d did not release after the clear", what,
                            int'(bench.seen[Directed].throttle)));
    endtask

    task test_fault(input fault_kind_e kind);
      longint set_at;
      string  what;

      // the fault alone, then a droop while faulty
      what = $sformatf("%s alone", kind.name());
      do_reset(2);
      quiet_sources(3);
      send_nominal(20);
      bench.source[Directed].noise = 0;
      raise_fault(kind, 160, set_at);
      check_fault_set(kind, set_at, what);
      expect_that(bench.seen[Directed].fault == kind_mask(kind),
                  $sformatf("%s: flags %05b, expected only %s", what, bench.seen[Directed].fault,
                            kind.name()));
      expect_that(bench.seen[Directed].throttle == ThrottleNone, $sformatf("%s: throttle rose", what));
      bench.source[Directed].noise = 3;
      send_nominal(10);
      expect_that(bench.seen[Directed].throttle == ThrottleNone, $sformatf("%s: throttle rose", what));
      void'(bench.source[Directed].plan_droop_at(8, 60, 1'b1));
      run_cycles(12);
      expect_that(bench.seen[Directed].throttle == ThrottleHeavy,
                  $sformatf("%s: a heavy droop while faulty did not throttle", what));
      hold_while_faulty(ThrottleHeavy, 80, what);
      if (kind == KindStuck || kind == KindMissing) begin
        // noisy valid samples end both runs before the clear
        send_nominal(4);
      end
      clear_and_release(what);

      // the fault raised during a heavy throttle
      what = $sformatf("%s during heavy throttle", kind.name());
      do_reset(2);
      quiet_sources(3);
      send_nominal(20);
      void'(bench.source[Directed].plan_droop_at(10, 60, 1'b1));
      run_cycles(10);
      expect_that(bench.seen[Directed].throttle == ThrottleHeavy && bench.seen[Directed].freeze,
                  $sformatf("%s: heavy throttle with freeze not reached", what));
      bench.source[Directed].noise = 0;
      raise_fault(kind, 60, set_at);
      check_fault_set(kind, set_at, what);
      expect_that(bench.seen[Directed].throttle == ThrottleHeavy,
                  $sformatf("%s: level fell when the fault was raised", what));
      // the droop ends while the flag is still set
      bench.source[Directed].noise = 3;
      hold_while_faulty(ThrottleHeavy, 80, what);
      send_nominal(4);
      clear_and_release(what);

      // a sensor that pins at zero during a heavy throttle: below range at
      // once, then stuck
      if (kind == KindStuck) begin
        what = "pinned at zero during heavy throttle";
        do_reset(2);
        quiet_sources(3);
        send_nominal(20);
        void'(bench.source[Directed].plan_droop_at(10, 60, 1'b1));
        run_cycles(10);
        expect_that(bench.seen[Directed].throttle == ThrottleHeavy, "pinned at zero: heavy not reached");
        raise_fault(KindStuck, 0, set_at);
        check_fault_set(KindStuck, set_at, what);
        expect_that(bench.seen[Directed].fault == (kind_mask(KindStuck) | kind_mask(KindBelow)),
                    $sformatf("%s: flags %05b, expected stuck and below", what,
                              bench.seen[Directed].fault));
        hold_while_faulty(ThrottleHeavy, 80, what);
        send_nominal(4);
        clear_and_release(what);

        // the stuck run counts valid samples of every class
        for (int round = 0; round < 2; round++) begin
          longint at;
          what = word(round == 0, "stuck above range", "stuck with bad parity");
          do_reset(2);
          quiet_sources(3);
          send_nominal(20);
          for (int k = 0; k < int'(DefaultDroopCfg.stuck_count); k++) begin
            send(1'b1, round == 0 ? 250 : 160, round == 1, at);
          end
          check_fault_set(KindStuck, at, what);
          expect_that(bench.seen[Directed].fault ==
                      (kind_mask(KindStuck) | kind_mask(round == 0 ? KindAbove : KindParity)),
                      $sformatf("%s: flags %05b", what, bench.seen[Directed].fault));
          send_nominal(4);
          clear_and_release(what);
        end
      end
      end_test();
    endtask

    // A real heavy droop that the sensor shows stuck at mid-scale. With the
    // default thresholds mid-scale is a light crossing; with a light threshold
    // below it the droop is not seen and only the fallback budgets remain.
    task test_stuck_mid_droop();
      droop_cfg_t value;
      longint     first;
      longint     at;
      int         fallback_cycle;
      for (int round = 0; round < 2; round++) begin
        value = DefaultDroopCfg;
        if (round == 1) value.light_threshold = 120;
        do_reset(2);
        quiet_sources(3);
        bench.set_config(value);
        send_nominal(30);
        first          = bench.cycle;
        fallback_cycle = -1;
        for (int k = 0; k < 100; k++) begin
          send(1'b1, 128, 1'b0, at);
          if (fallback_cycle < 0 && bench.seen[Directed].fallback) fallback_cycle = int'(at - first);
          if (round == 0 && k >= 6) begin
            expect_that(bench.seen[Directed].throttle == ThrottleLight,
                        $sformatf("stuck at mid-scale, round 0: throttle %0d at sample %0d",
                                  int'(bench.seen[Directed].throttle), k));
          end
          if (round == 1) begin
            expect_that(bench.seen[Directed].throttle == ThrottleNone,
                        "stuck at mid-scale, round 1: throttle rose");
          end
        end
        $display("stuck at mid-scale, round %0d: fallback shown %0d cycles after the first stuck sample",
                 round, fallback_cycle);
        // the 64th equal sample sets the flag and the next cycle shows it
        expect_that(fallback_cycle == int'(value.stuck_count),
                    $sformatf("stuck at mid-scale, round %0d: fallback %0d cycles after the first stuck sample, expected %0d",
                              round, fallback_cycle, value.stuck_count));
        expect_that(bench.seen[Directed].fault == kind_mask(KindStuck),
                    $sformatf("stuck at mid-scale: flags %05b", bench.seen[Directed].fault));
        if (round == 0) begin
          // the droop deepens and the sensor recovers while the stuck flag is set
          void'(bench.source[Directed].plan_droop_at(8, 60, 1'b1));
          run_cycles(12);
          expect_that(bench.seen[Directed].throttle == ThrottleHeavy,
                      "stuck at mid-scale: the recovered sensor did not reach heavy");
          hold_while_faulty(ThrottleHeavy, 60, "stuck at mid-scale");
        end
        clear_and_release($sformatf("stuck at mid-scale, round %0d", round));
      end
      end_test();
    endtask

    // Clears while the droop goes on. Setting wins over clearing, so a stuck
    // or missing flag whose count is still at its limit and a parity flag set
    // in the clear cycle stay set.
    task test_fault_clear_in_droop();
      longint at;
      do_reset(2);
      quiet_sources(3);
      send_nominal(20);
      bench.source[Directed].plan_level.delete();
      void'(bench.source[Directed].plan_droop_at(400, 60, 1'b1));
      run_cycles(8);
      expect_that(bench.seen[Directed].throttle == ThrottleHeavy, "droop did not reach heavy");

      // parity flag cleared while the droop persists
      send(1'b1, 61, 1'b1, at);
      run_cycles(5);
      expect_that(bench.seen[Directed].fault.parity && !bench.seen[Directed].freeze, "parity flag not set");
      pulse_clear(Directed);
      run_cycle();
      run_cycle();
      expect_that(bench.seen[Directed].fault == '0 && bench.seen[Directed].freeze &&
                  bench.seen[Directed].throttle == ThrottleHeavy,
                  "clear during the droop: flags not cleared or freeze not back");

      // clear in the cycle of a new parity failure
      run_cycles(3);
      pulse_clear(Directed);
      send(1'b1, 61, 1'b1, at);
      run_cycle();
      expect_that(bench.seen[Directed].fault == kind_mask(KindParity),
                  $sformatf("parity in the clear cycle: flags %05b", bench.seen[Directed].fault));
      pulse_clear(Directed);
      run_cycles(2);
      expect_that(bench.seen[Directed].fault == '0, "parity flag not cleared");

      // missing: a clear while the gap is still at its limit
      for (int k = 0; k < int'(DefaultDroopCfg.missing_count) + 5; k++) send(1'b0, 0, 1'b0, at);
      expect_that(bench.seen[Directed].fault.missing, "missing flag not set");
      pulse_clear(Directed);
      send(1'b0, 0, 1'b0, at);
      run_cycle();
      expect_that(bench.seen[Directed].fault.missing,
                  "missing flag cleared while the gap is still at its limit");
      run_cycles(3);
      pulse_clear(Directed);
      run_cycles(2);
      expect_that(bench.seen[Directed].fault == '0, "missing flag not cleared once samples returned");

      // stuck: a clear while the run is still at its limit
      for (int k = 0; k < int'(DefaultDroopCfg.stuck_count) + 5; k++) send(1'b1, 58, 1'b0, at);
      expect_that(bench.seen[Directed].fault.stuck, "stuck flag not set");
      pulse_clear(Directed);
      send(1'b1, 58, 1'b0, at);
      send(1'b1, 58, 1'b0, at);
      expect_that(bench.seen[Directed].fault.stuck, "stuck flag cleared while the run is at its limit");
      // the run holds through cycles without a valid sample
      pulse_clear(Directed);
      send(1'b0, 58, 1'b0, at);
      send(1'b1, 58, 1'b0, at);
      expect_that(bench.seen[Directed].fault.stuck, "stuck flag cleared in a cycle without a sample");
      run_cycles(3);
      pulse_clear(Directed);
      run_cycles(2);
      expect_that(bench.seen[Directed].fault == '0, "stuck flag not cleared once the code moved");
      expect_that(bench.seen[Directed].throttle == ThrottleHeavy, "level fell during the droop");

      // the droop ends
      bench.source[Directed].clear();
      send_nominal(50);
      expect_that(bench.seen[Directed].throttle == ThrottleNone, "no release after the droop");
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Test: release
    // ------------------------------------------------------------------------

    // Medians exactly at the release point hold the level. A burst of k codes
    // one above the point, between codes at the point, gives exactly k medians
    // above it, the last one formed from the first code after the burst.
    // Cycles without a valid sample inside a burst hold the release run.
    task release_burst(input int unsigned point, input int unsigned length);
      longint at;
      for (int k = 0; k < int'(length); k++) begin
        send_code(point + 1);
        if (k % 3 == 1) send(1'b0, 0, 1'b0, at);
      end
    endtask

    // The last median above the point is formed from the first code at the
    // point after a burst of two or more, and from the second code of a
    // burst of two for a count of 1. The fall shows two cycles after that.
    task release_fall(input int unsigned point, input int unsigned count, input throttle_e from,
                      input throttle_e to);
      if (count == 1) begin
        send_code(point + 1);
        send_code(point + 1);
      end else begin
        release_burst(point, count);
        send_code(point);
      end
      send_code(point);
      expect_that(bench.seen[Directed].throttle == from,
                  $sformatf("release: level %0d fell early with a count of %0d", int'(from), count));
      send_code(point);
      expect_that(bench.seen[Directed].throttle == to,
                  $sformatf("release: level %0d did not fall after %0d medians above %0d (throttle %0d)",
                            int'(from), count, point, int'(bench.seen[Directed].throttle)));
    endtask

    task release_case(input int unsigned hysteresis, input int unsigned release_count);
      droop_cfg_t  value = DefaultDroopCfg;
      int unsigned heavy_point;
      int unsigned light_point;
      int unsigned count = release_count == 0 ? 1 : release_count;
      value.hysteresis    = 8'(hysteresis);
      value.release_count = 8'(release_count);
      // noise-free codes would otherwise raise the stuck fault
      value.stuck_count   = '0;
      bench.set_config(value);
      heavy_point = int'(value.heavy_threshold) + hysteresis;
      light_point = int'(value.light_threshold) + hysteresis;
      send_codes(160, 4);
      send_codes(60, 6);
      expect_that(bench.seen[Directed].throttle == ThrottleHeavy, "release: heavy not reached");

      // the filter settles on the release point of heavy
      send_codes(heavy_point, count + 20);
      expect_that(bench.seen[Directed].throttle == ThrottleHeavy,
                  $sformatf("release: heavy fell at its release point %0d", heavy_point));

      // one median short of the count
      if (count > 1) begin
        release_burst(heavy_point, count - 1);
        send_codes(heavy_point, 4);
        expect_that(bench.seen[Directed].throttle == ThrottleHeavy,
                    $sformatf("release: heavy fell after %0d medians above %0d with a count of %0d",
                              count - 1, heavy_point, count));
      end

      // the full count
      release_fall(heavy_point, count, ThrottleHeavy, ThrottleLight);

      // light at and above its own release point
      send_codes(light_point, count + 4);
      expect_that(bench.seen[Directed].throttle == ThrottleLight, "release: light fell at its point");
      release_fall(light_point, count, ThrottleLight, ThrottleNone);
      send_codes(160, 8);
    endtask

    task test_release();
      do_reset(2);
      quiet_sources(3);
      bench.source[Directed].noise = 0;
      release_case(8, 8);
      release_case(1, 8);
      release_case(8, 1);
      release_case(8, 0);
      release_case(20, 3);
      release_case(8, 255);
      release_never();
      end_test();
    endtask

    // A release point of 256 or more is never exceeded, so light holds even
    // at the top of the range while heavy still falls.
    task release_never();
      droop_cfg_t value = DefaultDroopCfg;
      value.light_threshold = 200;
      value.hysteresis      = 60;
      value.stuck_count     = '0;
      bench.set_config(value);
      send_codes(230, 4);
      send_codes(60, 6);
      expect_that(bench.seen[Directed].throttle == ThrottleHeavy, "release point 260: heavy not reached");
      send_codes(230, 20);
      expect_that(bench.seen[Directed].throttle == ThrottleLight,
                  "release point 260: heavy did not fall above its point of 164");
      send_codes(240, 300);
      expect_that(bench.seen[Directed].throttle == ThrottleLight,
                  "release point 260: light fell although no median can exceed it");
      do_reset(2);
    endtask

    // ------------------------------------------------------------------------
    // Test: thresholds and settings at their edges
    // ------------------------------------------------------------------------

    // Runs `count` codes and returns the highest throttle seen meanwhile and
    // in the two cycles after
    task send_and_peak(input int unsigned sample_code, input int count, output throttle_e peak);
      peak = ThrottleNone;
      for (int k = 0; k < count + 2; k++) begin
        if (k < count) send_code(sample_code);
        else run_cycle();
        if (bench.seen[Directed].throttle > peak) peak = bench.seen[Directed].throttle;
      end
    endtask

    task test_thresholds();
      droop_cfg_t value;
      throttle_e  peak;
      longint     at;
      do_reset(2);
      quiet_sources(0);
      value             = DefaultDroopCfg;
      value.stuck_count = '0;
      bench.set_config(value);

      // a median at a threshold crosses it, one above does not
      send_codes(160, 6);
      send_and_peak(128, 6, peak);
      expect_that(peak == ThrottleLight, $sformatf("codes at the light threshold: peak %0d", int'(peak)));
      send_codes(160, 30);
      send_and_peak(129, 12, peak);
      expect_that(peak == ThrottleNone, $sformatf("codes one above the light threshold: peak %0d", int'(peak)));
      send_codes(160, 6);
      send_and_peak(104, 6, peak);
      expect_that(peak == ThrottleHeavy, $sformatf("codes at the heavy threshold: peak %0d", int'(peak)));
      send_codes(160, 30);
      send_and_peak(105, 12, peak);
      expect_that(peak == ThrottleLight, $sformatf("codes one above the heavy threshold: peak %0d", int'(peak)));
      send_codes(160, 30);

      // equal thresholds go from none to heavy in one step
      value.heavy_threshold = value.light_threshold;
      bench.set_config(value);
      for (int k = 0; k < 8; k++) begin
        send_code(128);
        expect_that(bench.seen[Directed].throttle != ThrottleLight, "equal thresholds: light shown");
      end
      run_cycles(2);
      expect_that(bench.seen[Directed].throttle == ThrottleHeavy, "equal thresholds: heavy not reached");
      send_codes(160, 30);

      // a persistence of 0 acts as 1, so a droop of two samples throttles
      value             = DefaultDroopCfg;
      value.stuck_count = '0;
      value.persistence = '0;
      bench.set_config(value);
      send_codes(160, 6);
      send_and_peak(60, 2, peak);
      send_codes(160, 2);
      expect_that(bench.seen[Directed].throttle == ThrottleHeavy || peak == ThrottleHeavy,
                  "persistence 0: a two-sample droop did not throttle");
      send_codes(160, 30);

      // a lower range above the upper one: the upper limit is tested first
      value.persistence = 3'd3;
      value.range_low   = 200;
      value.range_high  = 100;
      bench.set_config(value);
      send_code(150);
      send_code(50);
      expect_that(bench.seen[Directed].fault == kind_mask(KindAbove),
                  $sformatf("crossed range, code above the upper limit: flags %05b", bench.seen[Directed].fault));
      run_cycle();
      expect_that(bench.seen[Directed].fault == (kind_mask(KindAbove) | kind_mask(KindBelow)),
                  $sformatf("crossed range, code below the lower limit: flags %05b", bench.seen[Directed].fault));

      // counts of 0 disable stuck and missing; a stuck count of 1 sets the
      // flag while the run is at least 1, with or without a sample
      value               = DefaultDroopCfg;
      value.stuck_count   = '0;
      value.missing_count = '0;
      bench.set_config(value);
      pulse_clear(Directed);
      run_cycles(2);
      send_codes(160, 200);
      for (int k = 0; k < 200; k++) send(1'b0, 0, 1'b0, at);
      send_codes(160, 2);
      expect_that(bench.seen[Directed].fault == '0,
                  $sformatf("stuck and missing counts of 0: flags %05b", bench.seen[Directed].fault));
      value.stuck_count = sensor_count_t'(1);
      bench.set_config(value);
      send(1'b0, 0, 1'b0, at);
      run_cycle();
      send_code(161);
      expect_that(bench.seen[Directed].fault == kind_mask(KindStuck),
                  $sformatf("stuck count of 1: flags %05b", bench.seen[Directed].fault));
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Random traffic and configurations
    // ------------------------------------------------------------------------

    function droop_cfg_t random_droop_cfg();
      droop_cfg_t value = DefaultDroopCfg;
      int unsigned pick = $urandom_range(9, 0);
      if (pick < 3) return value;
      value.heavy_threshold = sensor_code_t'($urandom_range(130, 30));
      value.light_threshold = sensor_code_t'(int'(value.heavy_threshold) + $urandom_range(40, 1));
      value.hysteresis      = sensor_code_t'($urandom_range(16, 0));
      value.range_low       = sensor_code_t'($urandom_range(40, 0));
      value.range_high      = sensor_code_t'($urandom_range(255, 200));
      value.persistence     = 3'($urandom_range(7, 1));
      value.release_count   = 8'($urandom_range(12, 1));
      value.stuck_count     = sensor_count_t'($urandom_range(20, 2));
      value.missing_count   = sensor_count_t'($urandom_range(20, 0));
      // values outside the legal set act by the same rules
      if (pick == 9) begin
        case ($urandom_range(7, 0))
          0: value.persistence = 3'd0;
          1: value.release_count = 8'd0;
          2: value.heavy_threshold = value.light_threshold;
          3: value.hysteresis = sensor_code_t'(255 - int'(value.light_threshold) + $urandom_range(5, 0));
          4: value.range_low = sensor_code_t'(int'(value.range_high) + 1 > 255 ? 255 : int'(value.range_high) + 1);
          5: value.stuck_count = sensor_count_t'(1);
          6: value.stuck_count = sensor_count_t'(0);
          default: value.light_threshold = sensor_code_t'(255);
        endcase
      end
      return value;
    endfunction

    // Plans one burst of traffic on a unit
    function void plan_burst(input int unsigned unit);
      bdt_droop_source source = bench.source[unit];
      int unsigned     pick = $urandom_range(99, 0);
      bit              heavy = 1'($urandom);
      int unsigned     low  = int'(bench.cfg.range_low) > 4 ? int'(bench.cfg.range_low) - 4 : 0;
      if (pick < 40) begin
        source.plan_nominal($urandom_range(40, 1));
      end else if (pick < 70) begin
        void'(source.plan_droop_at($urandom_range(10, 1), $urandom_range(200, low), heavy));
      end else if (pick < 80) begin
        repeat ($urandom_range(30, 1)) source.push_sample(1'($urandom_range(3, 0) != 0),
                                                          $urandom_range(255, 0),
                                                          $urandom_range(9, 0) == 0);
      end else if (pick < 88) begin
        source.push_samples($urandom_range(40, 1), 1'($urandom_range(3, 0) != 0),
                            $urandom_range(255, 0));
      end else if (pick < 94) begin
        source.push_samples($urandom_range(30, 1), 1'b0, 0);
      end else begin
        // codes around the thresholds and the release points
        int unsigned centre = $urandom_range(1, 0) != 0 ? int'(bench.cfg.light_threshold)
                                                   : int'(bench.cfg.heavy_threshold);
        repeat ($urandom_range(40, 4)) begin
          int value = int'(centre) + int'($urandom_range(int'(bench.cfg.hysteresis) + 4, 0)) - 2;
          source.push_sample(1'b1, clamp_code(value), 1'b0);
        end
      end
    endfunction

    task run_random_traffic(input longint cycles, input int unsigned clear_per_thousand,
                                      input int unsigned config_per_million);
      for (longint c = 0; c < cycles; c++) begin
        for (int u = 0; u < int'(num_units); u++) begin
          if (bench.source[u].idle()) plan_burst(u);
          if ($urandom_range(999, 0) < clear_per_thousand) pulse_clear(u);
        end
        if ($urandom_range(999_999, 0) < config_per_million) bench.set_config(random_droop_cfg());
        run_cycle();
      end
    endtask

    task test_random();
      int     phases = 10;
      longint phase_cycles = 20_000;
      void'($value$plusargs("phases=%d", phases));
      void'($value$plusargs("phase_cycles=%d", phase_cycles));
      bench.max_cycles = longint'(phases) * (phase_cycles + 100) + 1000;
      do_reset(2);
      quiet_sources(3);
      for (int phase = 0; phase < phases; phase++) begin
        droop_cfg_t value = random_droop_cfg();
        bench.set_config(value);
        $display("phase %0d: light %0d heavy %0d hysteresis %0d range %0d to %0d persistence %0d release %0d stuck %0d missing %0d",
                 phase, value.light_threshold, value.heavy_threshold, value.hysteresis,
                 value.range_low, value.range_high, value.persistence, value.release_count,
                 value.stuck_count, value.missing_count);
        for (int u = 0; u < int'(num_units); u++) begin
          bench.source[u].noise             = $urandom_range(3, 0);
          bench.source[u].spike_per_million = $urandom_range(1, 0) != 0 ? 1000 : 20_000;
          bench.source[u].spike_kinds       = '{1'b1, 1'b1, 1'b1, 1'b1};
          bench.source[u].valid_per_thousand = $urandom_range(1, 0) != 0 ? 1000 : $urandom_range(999, 300);
        end
        run_random_traffic(phase_cycles, phase % 3 == 2 ? 0 : 5, phase % 2 == 1 ? 200 : 0);
        if (phase % 4 == 3) do_reset($urandom_range(3, 1));
      end
      figure("heavy_rises", $sformatf("%0d", total(bench.rises_heavy)));
      figure("fault_flag_rises", $sformatf("%0d", total(bench.fault_rises)));
      expect_that(total(bench.rises_heavy) > 0 && total(bench.fault_rises) > 0,
                  "random traffic raised no heavy throttle or no fault");
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Test: reset in mid-traffic
    // ------------------------------------------------------------------------

    // Reset is asserted in the middle of a cycle and must clear the outputs at
    // once. The sample of the first cycle after release is acted on.
    task test_reset_mid_traffic();
      int unsigned rounds = 40;
      longint      at;
      bench.max_cycles = 200_000;
      do_reset(2);
      quiet_sources(3);
      for (int u = 1; u < int'(num_units); u++) begin
        bench.source[u].spike_per_million = 20_000;
        bench.source[u].spike_kinds       = '{1'b1, 1'b1, 1'b1, 1'b1};
      end
      for (int unsigned round = 0; round < rounds; round++) begin
        int unsigned kind = round % 5;
        run_random_traffic($urandom_range(400, 20), 3, 0);

        // mid-cycle assertion, outputs at their reset values straight away
        serve(CommandAssertReset, $urandom_range(7, 1));
        for (int u = 0; u < int'(num_units); u++) begin
          expect_that(captured[u].throttle == ThrottleNone && !captured[u].freeze &&
                      !captured[u].fallback && captured[u].fault == '0,
                      $sformatf("unit %0d: outputs not at reset values within the cycle of the reset",
                                u));
        end
        do_reset($urandom_range(3, 1));

        // first cycle after reset
        for (int u = 0; u < int'(num_units); u++) bench.source[u].clear();
        case (kind)
          0: begin
            send(1'b1, 5, 1'b0, at);
            expect_that(bench.seen[Directed].throttle == ThrottleNone && bench.seen[Directed].fault == '0,
                        "outputs not at reset values in the first cycle after reset");
            send_nominal(1);
            expect_that(bench.seen[Directed].fault == kind_mask(KindBelow),
                        $sformatf("below-range sample in the first cycle after reset: flags %05b",
                                  bench.seen[Directed].fault));
          end
          1: begin
            // the filter starts from codes of 255, so the first sample is the
            // first of a droop like any other
            send_codes(60, 5);
            run_cycle();
            expect_that(bench.seen[Directed].throttle == ThrottleHeavy,
                        "droop from the first cycle after reset not throttled");
          end
          2: begin
            send(1'b1, 250, 1'b0, at);
            send_nominal(1);
            expect_that(bench.seen[Directed].fault == kind_mask(KindAbove),
                        "above-range sample in the first cycle after reset not flagged");
          end
          3: begin
            send(1'b1, 160, 1'b1, at);
            send_nominal(1);
            expect_that(bench.seen[Directed].fault == kind_mask(KindParity),
                        "parity failure in the first cycle after reset not flagged");
          end
          default: begin
            // the first cycle counts towards a missing fault
            for (int k = 0; k < int'(bench.cfg.missing_count); k++) send(1'b0, 0, 1'b0, at);
            send_nominal(1);
            expect_that(bench.seen[Directed].fault == kind_mask(KindMissing),
                        "missing fault not counted from the first cycle after reset");
          end
        endcase
      end
      figure("resets", $sformatf("%0d", rounds));
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Test: range droop of the second reading (R1)
    // ------------------------------------------------------------------------

    // Light 100, heavy 80, lower range 40, persistence 3. A droop delivers
    // 120, 30, 25, 20, 20; the codes below range enter as 0 and reach heavy.
    // After a clear and release, one below-range spike does not hide the next
    // droop.
    task test_r1_range_droop();
      droop_cfg_t  value = DefaultDroopCfg;
      int unsigned codes[5] = '{120, 30, 25, 20, 20};
      longint      at;
      value.light_threshold = 100;
      value.heavy_threshold = 80;
      value.range_low       = 40;
      do_reset(2);
      quiet_sources(0);
      bench.set_config(value);
      send_codes(160, 10);
      foreach (codes[i]) send_code(codes[i]);
      run_cycle();
      expect_that(bench.seen[Directed].fault == kind_mask(KindBelow),
                  $sformatf("range droop: flags %05b, expected below", bench.seen[Directed].fault));
      run_cycle();
      expect_that(bench.seen[Directed].throttle == ThrottleHeavy,
                  $sformatf("range droop: throttle %0d two cycles after the last sample",
                            int'(bench.seen[Directed].throttle)));
      send_codes(160, 40);
      expect_that(bench.seen[Directed].throttle == ThrottleHeavy, "range droop: level fell while faulty");
      pulse_clear(Directed);
      send_codes(160, 40);
      expect_that(bench.seen[Directed].throttle == ThrottleNone, "range droop: no release after clear");

      // one spike below range, then a later light droop
      send_codes(160, 5);
      send(1'b1, 10, 1'b0, at);
      send_codes(160, 30);
      expect_that(bench.seen[Directed].fault.below && bench.seen[Directed].throttle == ThrottleNone,
                  "spike below range: flag not set or throttle rose");
      send_codes(90, 5);
      send_codes(160, 2);
      expect_that(bench.seen[Directed].throttle == ThrottleLight,
                  "a droop after a below-range spike was hidden");
      end_test();
    endtask

    // ------------------------------------------------------------------------
    // Test selection
    // ------------------------------------------------------------------------

    task run(input string test_name);
      bench.test_name = test_name;
      case (test_name)
        "noise":                test_noise(1'b0);
        "noise_mixed_spikes":   test_noise(1'b1);
        "droops":               test_droops();
        "latency":              test_latency();
        "fault_parity":         test_fault(KindParity);
        "fault_above":          test_fault(KindAbove);
        "fault_below":          test_fault(KindBelow);
        "fault_stuck":          test_fault(KindStuck);
        "fault_missing":        test_fault(KindMissing);
        "stuck_mid_droop":      test_stuck_mid_droop();
        "fault_clear_in_droop": test_fault_clear_in_droop();
        "release":              test_release();
        "thresholds":           test_thresholds();
        "reset_mid_traffic":    test_reset_mid_traffic();
        "r1_range_droop":       test_r1_range_droop();
        "random":               test_random();
        default:                end_failed($sformatf("unknown test '%s'", test_name));
      endcase
      if (!verdict) end_failed("test returned without a verdict");
    endtask

  endclass

endpackage
