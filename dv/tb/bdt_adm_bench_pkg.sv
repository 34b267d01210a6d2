// ============================================================================
// bdt_adm_bench_pkg.sv : per-cycle stimulus and checks of the admission bench
// ============================================================================

package bdt_adm_bench_pkg;

  import bdt_pkg::*;
  import bdt_adm_model_pkg::*;
  import bdt_adm_source_pkg::*;
  import bdt_adm_check_pkg::*;
  import bdt_adm_tb_pkg::*;

  localparam int unsigned TraceDepth    = 12;
  localparam int unsigned RatePrecision = 10000;
  localparam int unsigned DeniedWidth   = EntryIdWidth + 1;

  typedef logic [MaxModules-1:0]             module_vector_t;
  typedef logic [MaxDomains*SumWidth-1:0]    step_vector_t;
  typedef logic [MaxDomains*DeniedWidth-1:0] denied_vector_t;

  // The bench logic lives in a class so that it is compiled once and not
  // copied into every call site of the cycle task.
  class bdt_adm_bench;

    // ========================================================================
    // Sizes and lookups
    // ========================================================================

    int unsigned            num_modules;
    int unsigned            num_domains;
    int unsigned            num_entries;
    floorplan_t             floorplan;
    int                     fp_entry[MaxModules][MaxDomains];

    bdt_adm_model           model;
    bdt_adm_source          source;
    bdt_adm_budget_checker  budget;
    bdt_adm_latency_checker latency;

    string                  test_name;
    int                     cycle;
    int                     total_cycles;
    int                     max_cycles;
    int unsigned            error_count;
    int unsigned            late_count;
    int unsigned            max_errors;
    string                  first_error;
    bit                     stop;
    string                  trace[$];
    bit                     verbose;

    // ========================================================================
    // Stimulus of the next cycle
    // ========================================================================

    domain_cfg_array_t      cfg_active;
    domain_cfg_array_t      cfg_last;
    age_t                   threshold_active;
    logic [MaxModules-1:0]  hint_in;
    logic [MaxModules-1:0]  wake_once;
    logic [MaxModules-1:0]  idle_once;
    logic [MaxDomains-1:0]  freeze_in;
    logic [MaxDomains-1:0]  fallback_in;
    logic                   hold_in;
    bit                     swap_now;
    request_t [MaxModules-1:0] drive_req;
    logic [MaxModules-1:0]  drive_off;
    logic                   drive_rst_n;

    // random traffic, in parts of RatePrecision per module and cycle
    int unsigned            rate_wake_off;
    int unsigned            rate_wake_on;
    int unsigned            rate_wake_parking;
    int unsigned            rate_idle;
    int unsigned            rate_hint;
    bit                     hint_off_only;
    int unsigned            rate_freeze;
    int unsigned            rate_fallback;
    int unsigned            rate_hold;

    // ========================================================================
    // Registered inputs as the engine sees them
    // ========================================================================

    request_t [MaxModules-1:0] req_last;
    logic [MaxModules-1:0]  hint_last;
    logic [MaxModules-1:0]  off_last;
    logic [MaxModules-1:0]  flight_last;
    logic                   hold_last;
    logic                   hold_before;
    logic [MaxDomains-1:0]  freeze_q;
    logic [MaxDomains-1:0]  freeze_q_last;
    logic [MaxDomains-1:0]  freeze_q_before;
    logic [MaxDomains-1:0]  fallback_q;
    logic [MaxDomains-1:0]  fallback_q_last;
    // Denied count of the scan before, which denied_o shows one cycle late
    int unsigned            denied_last[MaxDomains];
    logic [MaxDomains-1:0]  fallback_q_before;

    // ========================================================================
    // Observations
    // ========================================================================

    logic [MaxModules-1:0]  seen_grant;
    logic [MaxModules-1:0]  seen_grant_on;
    logic [MaxModules-1:0]  seen_flight;
    logic                   seen_busy;
    // Upper and lower steps, equal in this bench, which has no progressive
    // module
    int                     seen_step[MaxDomains];
    int                     seen_step_lower[MaxDomains];
    bit                     seen_charged_fallback[MaxDomains];
    int unsigned            grant_total;
    int unsigned            bypass_total;
    int unsigned            compare_cycles;
    int unsigned            grant_count[MaxModules];
    int unsigned            grant_mark[MaxModules];
    int                     last_grant_cycle[MaxModules];
    bit                     last_grant_bypass[MaxModules];

    // ========================================================================
    // Outputs sampled at the falling edge
    // ========================================================================

    module_vector_t         out_grant;
    module_vector_t         out_grant_on;
    module_vector_t         out_flight;
    logic                   out_busy;
    step_vector_t           out_step;
    step_vector_t           out_step_lower;
    denied_vector_t         out_denied;
    event                   sampled;

    function new(int unsigned num_modules, int unsigned num_domains, int unsigned num_entries,
                 floorplan_t floorplan);
      this.num_modules = num_modules;
      this.num_domains = num_domains;
      this.num_entries = num_entries;
      this.floorplan   = floorplan;
      for (int m = 0; m < MaxModules; m++) begin
        grant_count[m]       = 0;
        last_grant_cycle[m]  = -1;
        last_grant_bypass[m] = 1'b0;
        for (int d = 0; d < MaxDomains; d++) fp_entry[m][d] = -1;
      end
      for (int d = 0; d < int'(num_domains); d++) begin
        for (int e = 0; e < int'(num_entries); e++) begin
          if (floorplan[d][e].valid && int'(floorplan[d][e].module_id) < num_modules) begin
            fp_entry[floorplan[d][e].module_id][d] = e;
          end
        end
      end
      model          = new(num_modules, num_domains, num_entries, floorplan);
      source         = new(num_modules);
      budget         = new(num_modules, num_domains, num_entries, floorplan);
      latency        = new(num_modules);
      max_cycles     = 400000;
      max_errors     = 1;
      error_count    = 0;
      late_count     = 0;
      stop           = 1'b0;
      total_cycles   = 0;
      cycle          = 0;
      grant_total    = 0;
      bypass_total   = 0;
      compare_cycles = 0;
      verbose        = 1'b0;
      drive_rst_n    = 1'b0;
      quiet_traffic();
    endfunction

    // ========================================================================
    // Reporting
    // ========================================================================

    function void fail(input string message);
      error_count++;
      $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
      if (error_count == 1) begin
        first_error = $sformatf("cycle %0d: %s", cycle, message);
        $display("Last cycles, oldest first:");
        foreach (trace[i]) $display("  %s", trace[i]);
      end
      if (error_count >= max_errors) stop = 1'b1;
    endfunction

    // A bound violation does not end the run, so that the other checks keep
    // running; the test still fails at its end.
    function void fail_late(input string message);
      error_count++;
      late_count++;
      if (late_count <= 20) $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
      if (error_count == 1) begin
        first_error = $sformatf("cycle %0d: %s", cycle, message);
        $display("Last cycles, oldest first:");
        foreach (trace[i]) $display("  %s", trace[i]);
      end
    endfunction

    function void expect_that(input bit condition, input string message);
      if (!condition) fail(message);
    endfunction

    function string hex_modules(input logic [MaxModules-1:0] vector);
      logic [MaxModules-1:0] mask = '0;
      for (int m = 0; m < int'(num_modules); m++) mask[m] = 1'b1;
      return $sformatf("%0h", vector & mask);
    endfunction

    // ========================================================================
    // Floorplan lookups and configuration edits
    // ========================================================================

    function bit enabled_in(input domain_cfg_array_t cfg, input int m, input int d);
      if (fp_entry[m][d] < 0) return 1'b0;
      return cfg[d].entry[fp_entry[m][d]].enable;
    endfunction

    function bit chance(input int unsigned rate);
      return ($urandom % RatePrecision) < rate;
    endfunction

    function void set_entry(ref domain_cfg_array_t cfg, input int m, input int d, input bit enable,
                            input int unsigned weight);
      if (fp_entry[m][d] < 0) begin
        fail($sformatf("bench error: module %0d has no entry in domain %0d", m, d));
        return;
      end
      cfg[d].entry[fp_entry[m][d]].enable = enable;
      cfg[d].entry[fp_entry[m][d]].weight = weight_t'(weight);
    endfunction

    // Puts module m at queue position 0 of domain d, keeping the others in order
    function void move_first(ref domain_cfg_array_t cfg, input int m, input int d);
      int        position = 0;
      entry_id_t target   = entry_id_t'(fp_entry[m][d]);
      for (int p = 0; p < int'(num_entries); p++) if (cfg[d].order[p] == target) position = p;
      for (int p = position; p > 0; p--) cfg[d].order[p] = cfg[d].order[p-1];
      cfg[d].order[0] = target;
    endfunction

    function void move_last(ref domain_cfg_array_t cfg, input int m, input int d);
      int        position = 0;
      entry_id_t target   = entry_id_t'(fp_entry[m][d]);
      for (int p = 0; p < int'(num_entries); p++) if (cfg[d].order[p] == target) position = p;
      for (int p = position; p < int'(num_entries) - 1; p++) cfg[d].order[p] = cfg[d].order[p+1];
      cfg[d].order[num_entries-1] = target;
    endfunction

    function void quiet_traffic();
      rate_wake_off     = 0;
      rate_wake_on      = 0;
      rate_wake_parking = 0;
      rate_idle         = 0;
      rate_hint         = 0;
      hint_off_only     = 1'b1;
      rate_freeze       = 0;
      rate_fallback     = 0;
      rate_hold         = 0;
      hint_in           = '0;
    endfunction

    // ========================================================================
    // Reset and configuration
    // ========================================================================

    function void begin_reset(input domain_cfg_array_t cfg, input age_t threshold);
      cfg_active       = cfg;
      cfg_last         = cfg;
      threshold_active = threshold;
      hint_in          = '0;
      wake_once        = '0;
      idle_once        = '0;
      freeze_in        = '0;
      fallback_in      = '0;
      hold_in          = 1'b0;
      swap_now         = 1'b0;
      drive_req        = '0;
      drive_off        = '1;
      drive_rst_n      = 1'b0;
    endfunction

    function void end_reset();
      drive_rst_n       = 1'b1;
      req_last          = '0;
      hint_last         = '0;
      off_last          = '0;
      flight_last       = '0;
      hold_last         = 1'b0;
      hold_before       = 1'b0;
      freeze_q          = '0;
      freeze_q_last     = '0;
      freeze_q_before   = '0;
      fallback_q        = '0;
      fallback_q_last   = '0;
      fallback_q_before = '0;
      cycle             = 0;
      for (int d = 0; d < MaxDomains; d++) denied_last[d] = 0;
      trace.delete();
      model.reset();
      model.set_config(cfg_active, threshold_active);
      source.reset();
      budget.reset();
      latency.reset();
    endfunction

    // New active set from the next cycle on; the caller holds and waits for an empty S2
    function void swap_config(input domain_cfg_array_t cfg, input age_t threshold);
      string problem = validate_config(cfg, floorplan, num_modules, num_domains, num_entries);
      if (problem != "") fail({"bench built an invalid configuration: ", problem});
      if (!hold_in || model.s2_busy()) fail("bench swapped the configuration outside a quiescent hold");
      cfg_active       = cfg;
      threshold_active = threshold;
      model.set_config(cfg, threshold);
      swap_now = 1'b1;
    endfunction

    // ========================================================================
    // Cycle: stimulus
    // ========================================================================

    function void prepare();
      for (int m = 0; m < int'(num_modules); m++) begin
        if (rate_hint == 0) break;
        hint_in[m] = chance(rate_hint) && (!hint_off_only || source.state[m] == GateOff);
      end
      for (int d = 0; d < int'(num_domains); d++) begin
        if (rate_freeze > 0 && chance(rate_freeze)) freeze_in[d] = !freeze_in[d];
        if (rate_fallback > 0 && chance(rate_fallback)) fallback_in[d] = !fallback_in[d];
      end
      if (rate_hold > 0 && chance(hold_in ? RatePrecision / 4 : rate_hold)) hold_in = !hold_in;
      drive_req = source.request_vector();
      drive_off = source.off_vector();
    endfunction

    // ========================================================================
    // Cycle: checks against the model
    // ========================================================================

    local function void compare_with_model(input logic [MaxModules-1:0] dut_grant,
                                           input logic [MaxModules-1:0] dut_grant_on,
                                           input logic [MaxModules-1:0] dut_flight,
                                           input logic dut_busy, input step_vector_t dut_step,
                                           input step_vector_t dut_step_lower);
      logic [MaxModules-1:0] model_grant;
      logic [MaxModules-1:0] model_grant_on;
      logic [MaxModules-1:0] model_flight;
      int                    model_step[MaxDomains];
      int                    model_step_low[MaxDomains];
      model.get_s2(model_grant, model_grant_on, model_flight, model_step, model_step_low);
      compare_cycles++;
      if (dut_grant !== model_grant) begin
        fail($sformatf("grant_o %s, model expects %s (interface specification, Section 7.7)", hex_modules(dut_grant),
                       hex_modules(model_grant)));
      end
      if ((dut_grant_on & model_grant) !== (model_grant_on & model_grant)) begin
        fail($sformatf("grant_on_o %s, model expects %s on granted modules %s (interface specification, Section 7.7)",
                       hex_modules(dut_grant_on), hex_modules(model_grant_on),
                       hex_modules(model_grant)));
      end
      if (dut_flight !== model_flight) begin
        fail($sformatf("in_flight_o %s, model expects %s (interface specification, Section 7.7)",
                       hex_modules(dut_flight), hex_modules(model_flight)));
      end
      for (int d = 0; d < int'(num_domains); d++) begin
        logic [SumWidth-1:0] value = dut_step[d*SumWidth+:SumWidth];
        logic [SumWidth-1:0] lower = dut_step_lower[d*SumWidth+:SumWidth];
        if (value !== SumWidth'(model_step[d])) begin
          fail($sformatf("step_upper_o[%0d] %0d, model expects %0d (interface specification, Section 7.6)", d,
                         $signed(value), model_step[d]));
        end
        if (lower !== SumWidth'(model_step[d])) begin
          fail($sformatf("step_lower_o[%0d] %0d, model expects %0d (interface specification, Section 7.6)", d,
                         $signed(lower), model_step[d]));
        end
      end
      if (dut_busy !== model.s2_busy()) begin
        fail($sformatf("s2_busy_o %b, model expects %b", dut_busy, model.s2_busy()));
      end
    endfunction

    // ========================================================================
    // Cycle: checks that do not use the model
    // ========================================================================

    local function void check_grants(input logic [MaxModules-1:0] dut_grant,
                                     input logic [MaxModules-1:0] dut_grant_on,
                                     input logic [MaxModules-1:0] dut_flight,
                                     input logic dut_busy);
      if (hold_last && (dut_flight != '0 || dut_busy !== 1'b0)) begin
        fail($sformatf("S2 not empty after a held cycle: in_flight_o %s, s2_busy_o %b",
                       hex_modules(dut_flight), dut_busy));
      end
      for (int m = 0; m < int'(num_modules); m++) begin
        if (dut_flight[m]) begin
          for (int d = 0; d < int'(num_domains); d++) begin
            if (enabled_in(cfg_last, m, d) && freeze_q_last[d]) begin
              fail($sformatf("module %0d accepted by frozen domain %0d", m, d));
            end
          end
        end
        if (!dut_grant[m]) continue;
        grant_total++;
        grant_count[m]++;
        last_grant_cycle[m]  = cycle;
        last_grant_bypass[m] = !req_last[m].valid;
        if (!dut_flight[m]) fail($sformatf("module %0d granted without being in flight", m));
        for (int d = 0; d < int'(num_domains); d++) begin
          if (enabled_in(cfg_active, m, d) && freeze_q[d]) begin
            fail($sformatf("module %0d granted while its domain %0d is frozen", m, d));
          end
        end
        if (req_last[m].valid) begin
          if ((dut_grant_on[m] ? DirOn : DirOff) != req_last[m].dir) begin
            fail($sformatf("module %0d granted %s against its request %s", m,
                           dut_grant_on[m] ? "ON" : "OFF", req_last[m].dir.name()));
          end
          continue;
        end

        // bypass grant
        bypass_total++;
        if (!dut_grant_on[m]) fail($sformatf("module %0d granted OFF without a request", m));
        if (!hint_last[m] || !off_last[m] || flight_last[m]) begin
          fail($sformatf(
              "module %0d bypassed without a hint on an idle OFF module (hint %b off %b in flight %b)",
              m, hint_last[m], off_last[m], flight_last[m]));
        end
        if (hold_last || hold_before) fail($sformatf("module %0d bypassed next to a commit hold", m));
        for (int d = 0; d < int'(num_domains); d++) begin
          if (!enabled_in(cfg_last, m, d)) continue;
          if (freeze_q_last[d] || fallback_q_last[d] || freeze_q_before[d] || fallback_q_before[d]) begin
            fail($sformatf("module %0d bypassed in frozen or fallback domain %0d", m, d));
          end
          for (int other = 0; other < int'(num_modules); other++) begin
            if (!enabled_in(cfg_last, other, d)) continue;
            if (req_last[other].valid) begin
              fail($sformatf("module %0d bypassed while module %0d of domain %0d has a request", m,
                             other, d));
            end
            if (flight_last[other]) begin
              fail($sformatf("module %0d bypassed while module %0d of domain %0d was in flight", m,
                             other, d));
            end
          end
        end
      end
    endfunction

    local function void record_trace();
      logic [MaxModules-1:0] valid_mask = '0;
      logic [MaxModules-1:0] on_mask    = '0;
      for (int m = 0; m < MaxModules; m++) begin
        valid_mask[m] = drive_req[m].valid;
        on_mask[m]    = drive_req[m].valid && drive_req[m].dir == DirOn;
      end
      if (verbose) $display("cycle %0d: req %s (ON %s) grant_o %s", cycle, hex_modules(valid_mask),
                            hex_modules(on_mask), hex_modules(seen_grant));
      trace.push_back($sformatf(
          "cycle %0d: req %s (ON %s) off %s hint %s freeze_i %0h fallback_i %0h hold_i %b | grant_o %s grant_on_o %s in_flight_o %s s2_busy_o %b",
          cycle, hex_modules(valid_mask), hex_modules(on_mask), hex_modules(drive_off),
          hex_modules(hint_in), freeze_in, fallback_in, hold_in, hex_modules(seen_grant),
          hex_modules(seen_grant_on & seen_grant), hex_modules(seen_flight), seen_busy));
      while (trace.size() > TraceDepth) void'(trace.pop_front());
    endfunction

    // ========================================================================
    // Cycle: evaluation of the sampled outputs
    // ========================================================================

    function void evaluate(input logic [MaxModules-1:0] dut_grant,
                           input logic [MaxModules-1:0] dut_grant_on,
                           input logic [MaxModules-1:0] dut_flight, input logic dut_busy,
                           input step_vector_t dut_step, input step_vector_t dut_step_lower,
                           input denied_vector_t dut_denied);
      logic [MaxModules-1:0] wake;
      logic [MaxModules-1:0] idle;
      int                    rebuilt_step[MaxDomains];
      budget_set_t           charged[MaxDomains];
      bit                    member[MaxModules][MaxDomains];

      seen_grant    = dut_grant;
      seen_grant_on = dut_grant_on;
      seen_flight   = dut_flight;
      seen_busy     = dut_busy;
      for (int d = 0; d < MaxDomains; d++) begin
        seen_step[d] = d < int'(num_domains) ? int'($signed(dut_step[d*SumWidth+:SumWidth])) : 0;
        seen_step_lower[d] = d < int'(num_domains) ?
            int'($signed(dut_step_lower[d*SumWidth+:SumWidth])) : 0;
      end
      for (int d = 0; d < MaxDomains; d++) seen_charged_fallback[d] = fallback_q_last[d];
      record_trace();
      if (verbose) $write("%s", model.describe());

      // model
      compare_with_model(dut_grant, dut_grant_on, dut_flight, dut_busy, dut_step, dut_step_lower);
      for (int d = 0; d < int'(num_domains); d++) begin
        if (model.charged_fallback(d) != fallback_q_last[d]) begin
          fail($sformatf("model charges domain %0d to the %s set, the bench to the %s set", d,
                         model.charged_fallback(d) ? "fallback" : "normal",
                         fallback_q_last[d] ? "fallback" : "normal"));
        end
      end
      model.clock(drive_req, drive_off, hint_in, freeze_in, fallback_in, hold_in);
      for (int d = 0; d < int'(num_domains); d++) begin
        logic [DeniedWidth-1:0] value = dut_denied[d*DeniedWidth+:DeniedWidth];
        if (value !== DeniedWidth'(denied_last[d])) begin
          fail($sformatf("denied_o[%0d] %0d, model expects %0d from the scan before", d, value,
                         denied_last[d]));
        end
        denied_last[d] = model.denied(d);
      end

      // grants, acceptance and budgets
      check_grants(dut_grant, dut_grant_on, dut_flight, dut_busy);
      for (int d = 0; d < MaxDomains; d++) begin
        charged[d] = fallback_q_last[d] ? cfg_last[d].fallback : cfg_last[d].normal;
      end
      budget.check(cycle, dut_grant, dut_grant_on, cfg_active, charged, rebuilt_step);
      for (int d = 0; d < int'(num_domains); d++) begin
        if (rebuilt_step[d] != seen_step[d]) begin
          fail($sformatf("step_upper_o[%0d] %0d differs from the step %0d rebuilt from the grants", d,
                         seen_step[d], rebuilt_step[d]));
        end
        if (rebuilt_step[d] != seen_step_lower[d]) begin
          fail($sformatf("step_lower_o[%0d] %0d differs from the step %0d rebuilt from the grants", d,
                         seen_step_lower[d], rebuilt_step[d]));
        end
      end
      while (budget.errors.size() > 0) fail({budget.errors.pop_front(), " (interface specification, Section 7.5)"});

      // grant latency
      for (int m = 0; m < MaxModules; m++) begin
        for (int d = 0; d < MaxDomains; d++) begin
          member[m][d] = m < int'(num_modules) && d < int'(num_domains) && enabled_in(cfg_active, m, d);
        end
      end
      latency.cycle(cycle, drive_req, dut_flight, dut_grant, dut_grant_on, int'(threshold_active),
                    hold_in || swap_now, freeze_q, fallback_q, member);
      while (latency.errors.size() > 0) fail_late({latency.errors.pop_front(), " (interface specification, Section 7.12)"});

      // availability side
      for (int m = 0; m < MaxModules; m++) begin
        int unsigned rate;
        wake[m] = 1'b0;
        idle[m] = 1'b0;
        if (m >= int'(num_modules)) continue;
        case (source.state[m])
          GateOff:     rate = rate_wake_off;
          GateParking: rate = rate_wake_parking;
          default:     rate = rate_wake_on;
        endcase
        wake[m] = wake_once[m] || hint_in[m] || (rate > 0 && chance(rate));
        idle[m] = idle_once[m] || (source.state[m] == GateOn && rate_idle > 0 && chance(rate_idle));
      end
      wake_once = '0;
      idle_once = '0;
      source.clock(cycle, wake, idle, dut_grant, dut_grant_on, dut_flight);
      while (source.errors.size() > 0) begin
        fail({source.errors.pop_front(), " (interface specification, Sections 5.2 and 7.7)"});
      end

      // registered inputs for the next cycle
      req_last          = drive_req;
      hint_last         = hint_in;
      off_last          = drive_off;
      flight_last       = dut_flight;
      hold_before       = hold_last;
      hold_last         = hold_in;
      freeze_q_before   = freeze_q_last;
      freeze_q_last     = freeze_q;
      freeze_q          = freeze_in;
      fallback_q_before = fallback_q_last;
      fallback_q_last   = fallback_q;
      fallback_q        = fallback_in;
      cfg_last          = cfg_active;
      swap_now          = 1'b0;
    endfunction

    function void capture(input module_vector_t dut_grant, input module_vector_t dut_grant_on,
                          input module_vector_t dut_flight, input logic dut_busy,
                          input step_vector_t dut_step, input step_vector_t dut_step_lower,
                          input denied_vector_t dut_denied);
      out_grant      = dut_grant;
      out_grant_on   = dut_grant_on;
      out_flight     = dut_flight;
      out_busy       = dut_busy;
      out_step       = dut_step;
      out_step_lower = dut_step_lower;
      out_denied     = dut_denied;
    endfunction

    // Snapshot of the grant counts for await_grants
    function void mark_grants();
      for (int m = 0; m < MaxModules; m++) grant_mark[m] = grant_count[m];
    endfunction

    // After the rising edge
    function void advance();
      cycle++;
      total_cycles++;
    endfunction

  endclass

endpackage
