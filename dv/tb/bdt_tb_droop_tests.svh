// ============================================================================
// bdt_tb_droop_tests.svh : droop loop tests of the top-level testbench
// ============================================================================

// Included inside module bdt_tb_top, after the other tests.

// ============================================================================
// Sensor drive
// ============================================================================

typedef enum int unsigned {
  SensorHealthy,
  SensorLevel,
  SensorFixed,
  SensorTrace,
  SensorRandom
} sensor_mode_e;

localparam int unsigned SensorTraceLength = 5000;
localparam string       SensorTraceFile   = "dv/tests/cases/droop_step_sensor_codes.hex";
localparam int          LightCode         = 118;
localparam int          HeavyCode         = 88;
localparam int          StuckCode         = 80;
localparam int          MidScaleCode      = 128;

sensor_mode_e sensor_mode        [MaxDomains];
int           sensor_level       [MaxDomains];
int unsigned  sensor_trace_index [MaxDomains];
bit           sensor_gap         [MaxDomains];
bit           sensor_bad_parity  [MaxDomains];
logic [SensorWidth-1:0] sensor_trace [SensorTraceLength];

// Random sensor events: droops, one-sample spikes and faults, rates per 1000 cycles
int unsigned  random_kind        [MaxDomains];
int unsigned  random_left        [MaxDomains];
int           random_center      [MaxDomains];
int unsigned  droop_per_mille;
int unsigned  spike_per_mille;
int unsigned  fault_per_mille;

localparam int unsigned EventNone    = 0;
localparam int unsigned EventDroop   = 1;
localparam int unsigned EventGap     = 2;
localparam int unsigned EventStuck   = 3;

initial begin
  for (int unsigned d = 0; d < MaxDomains; d++) begin
    sensor_mode[d]        = SensorHealthy;
    sensor_level[d]       = SensorNominal;
    sensor_trace_index[d] = 0;
    sensor_gap[d]         = 1'b0;
    sensor_bad_parity[d]  = 1'b0;
    random_kind[d]        = EventNone;
    random_left[d]        = 0;
    random_center[d]      = SensorNominal;
  end
  droop_per_mille = 0;
  spike_per_mille = 0;
  fault_per_mille = 0;
end

function automatic int clamp_code(input int code);
  /*verilator no_inline_task*/
  if (code < 0) return 0;
  if (code > 255) return 255;
  return code;
endfunction

// One sample of the random scenario. Events start only between events.
function automatic int random_sample(input int unsigned d, output bit valid, output bit bad_parity);
  int unsigned draw;
  int          code;
  valid      = 1'b1;
  bad_parity = 1'b0;
  if (random_left[d] == 0) random_kind[d] = EventNone;
  if (random_kind[d] == EventNone) begin
    draw = $urandom_range(999, 0);
    if (draw < droop_per_mille) begin
      random_kind[d] = EventDroop;
      random_left[d] = $urandom_range(40, 1);
      draw = $urandom_range(9, 0);
      if (draw < 5) random_center[d] = $urandom_range(125, 108);
      else if (draw < 9) random_center[d] = $urandom_range(100, 70);
      else random_center[d] = $urandom_range(60, 20);
    end else if (draw < droop_per_mille + fault_per_mille) begin
      draw = $urandom_range(4, 0);
      case (draw)
        0: bad_parity = 1'b1;
        1: begin
          random_kind[d]   = EventStuck;
          random_left[d]   = ($urandom_range(1, 0) != 0) ? 1 : $urandom_range(80, 40);
          random_center[d] = $urandom_range(255, 241);
        end
        2: begin
          random_kind[d]   = EventStuck;
          random_left[d]   = ($urandom_range(1, 0) != 0) ? 1 : $urandom_range(80, 40);
          random_center[d] = $urandom_range(15, 0);
        end
        3: begin
          random_kind[d] = EventGap;
          random_left[d] = $urandom_range(90, 1);
        end
        default: begin
          random_kind[d]   = EventStuck;
          random_left[d]   = $urandom_range(80, 40);
          random_center[d] = $urandom_range(200, 60);
        end
      endcase
    end
  end

  case (random_kind[d])
    EventDroop: code = random_center[d] + int'($urandom_range(6, 0)) - 3;
    EventStuck: code = random_center[d];
    default:    code = SensorNominal + int'($urandom_range(6, 0)) - 3;
  endcase
  if (random_kind[d] == EventGap) valid = 1'b0;
  if (random_kind[d] != EventStuck && $urandom_range(999, 0) < spike_per_mille) begin
    draw = $urandom_range(80, 40);
    code = ($urandom_range(1, 0) != 0) ? code + int'(draw) : code - int'(draw);
  end
  if (random_left[d] != 0) random_left[d]--;
  return clamp_code(code);
endfunction

// Returns 0 where the domain keeps the healthy default drive.
function automatic bit drive_test_sensor(input int unsigned d);
  int code;
  bit valid;
  bit bad_parity;
  if (sensor_mode[d] == SensorHealthy && !sensor_gap[d] && !sensor_bad_parity[d]) return 1'b0;
  valid      = 1'b1;
  bad_parity = 1'b0;
  case (sensor_mode[d])
    SensorLevel: begin
      drive_noisy_sensor(d, sensor_level[d]);
      code = int'(sensor_code_i[d]);
    end
    SensorFixed: code = sensor_level[d];
    SensorTrace: begin
      code = int'(sensor_trace[sensor_trace_index[d]]);
      if (sensor_trace_index[d] + 1 < SensorTraceLength) sensor_trace_index[d]++;
    end
    SensorRandom: code = random_sample(d, valid, bad_parity);
    default: begin
      drive_noisy_sensor(d, SensorNominal);
      code = int'(sensor_code_i[d]);
    end
  endcase
  sensor_code_i[d]   = SensorWidth'(clamp_code(code));
  sensor_valid_i[d]  = valid && !sensor_gap[d];
  sensor_parity_i[d] = (^sensor_code_i[d]) ^ bad_parity ^ sensor_bad_parity[d];
  return 1'b1;
endfunction

function automatic void sensors_healthy();
  /*verilator no_inline_task*/
  for (int unsigned d = 0; d < MaxDomains; d++) begin
    sensor_mode[d]       = SensorHealthy;
    sensor_gap[d]        = 1'b0;
    sensor_bad_parity[d] = 1'b0;
    random_kind[d]       = EventNone;
    random_left[d]       = 0;
  end
endfunction

function automatic void sensor_at(input int unsigned d, input sensor_mode_e mode,
                                  input int level);
  /*verilator no_inline_task*/
  sensor_mode[d]  = mode;
  sensor_level[d] = level;
endfunction

function automatic void load_sensor_trace();
  /*verilator no_inline_task*/
  for (int unsigned i = 0; i < SensorTraceLength; i++) sensor_trace[i] = 'x;
  $readmemh(SensorTraceFile, sensor_trace);
  for (int unsigned i = 0; i < SensorTraceLength; i++) begin
    if ($isunknown(sensor_trace[i])) begin
      fail($sformatf("sensor trace %s: code %0d is missing", SensorTraceFile, i));
    end
  end
endfunction

// ============================================================================
// Helpers
// ============================================================================

function automatic bit module_in_domain(input int unsigned m, input int unsigned d);
  /*verilator no_inline_task*/
  for (int unsigned e = 0; e < NumEntries; e++) begin
    if (Floorplan[d][e].valid && int'(Floorplan[d][e].module_id) == m &&
        setup_cfg.domain[d].entry[e].enable) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Clock enables of the domain's modules that changed since the last call
function automatic int unsigned domain_changes(input int unsigned d,
                                               inout logic [MaxModules-1:0] last);
  /*verilator no_inline_task*/
  int unsigned count;
  count = 0;
  for (int unsigned m = 0; m < NumModules; m++) begin
    if (module_in_domain(m, d) && clk_en_o[m] !== last[m]) count++;
  end
  last = '0;
  last[NumModules-1:0] = clk_en_o;
  return count;
endfunction

function automatic int unsigned enabled_domains(input int unsigned m);
  /*verilator no_inline_task*/
  int unsigned count;
  count = 0;
  for (int unsigned d = 0; d < NumDomains; d++) if (module_in_domain(m, d)) count++;
  return count;
endfunction

// Dense random traffic on the certain modules of the domain. Shared modules stay
// quiet, so the steps of the domain are exactly its accepted entries.
function automatic void busy_domain(input int unsigned d);
  /*verilator no_inline_task*/
  for (int unsigned m = 0; m < NumModules; m++) begin
    if (module_in_domain(m, d) && enabled_domains(m) == 1) begin
      cores[m].set_random(48, 3, 0);
      cores[m].gap_left = 0;
    end
  end
endfunction

// Random traffic and hints of the random test on the certain modules only
function automatic void certain_traffic();
  /*verilator no_inline_task*/
  random_traffic(10);
  hint_allowed = '0;
  for (int unsigned m = 0; m < NumModules; m++) begin
    if (enabled_domains(m) != 1) cores[m].random_on = 1'b0;
    else hint_allowed[m] = 1'b1;
  end
endfunction

function automatic int unsigned droop_persistence();
  /*verilator no_inline_task*/
  return (setup_cfg.droop_cfg.persistence == 0) ? 1 : int'(setup_cfg.droop_cfg.persistence);
endfunction

// ============================================================================
// Tests
// ============================================================================

// ----------------------------------------------------------------------------
// droop_throttle_latency
// ----------------------------------------------------------------------------

// Domain d steps from the nominal code to a light (even d) or heavy (odd d) level
// in cycle start[d]. The first median that crosses is formed from the samples of
// start and start + 1, so the persistence condition is completed by the sample of
// start + persistence, and throttle_o must show the level at most 3 cycles later
// (2 by the pipeline of the droop loop).
task automatic test_droop_throttle_latency();
  /*verilator no_inline_task*/
  longint    start    [MaxDomains];
  longint    complete [MaxDomains];
  longint    rise     [MaxDomains];
  longint    clear    [MaxDomains];
  throttle_e level    [MaxDomains];
  longint    base;
  longint    latency;
  longint    worst;
  longint    worst_release;
  bit        busy;
  cycle_limit = 20000;
  certain_traffic();
  reset_for(3);
  ticks(200);

  base = cycle + 1;
  for (int unsigned d = 0; d < NumDomains; d++) begin
    start[d]    = base + 5 * d;
    complete[d] = start[d] + droop_persistence();
    rise[d]     = -1;
    clear[d]    = -1;
    level[d]    = d[0] ? ThrottleHeavy : ThrottleLight;
  end
  while (cycle < base + 5 * NumDomains + 40) begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (cycle + 1 == start[d]) sensor_at(d, SensorLevel, d[0] ? HeavyCode : LightCode);
      if (cycle + 1 == start[d] + 30) sensor_mode[d] = SensorHealthy;
    end
    tick();
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (rise[d] < 0 && throttle_o[d] != ThrottleNone) begin
        rise[d] = cycle;
        if (throttle_o[d] != level[d]) begin
          fail($sformatf("domain %0d: throttle_o rose to %0d in cycle %0d, expected %0d", d,
                         throttle_o[d], cycle, level[d]));
        end
      end
      if (rise[d] >= 0 && clear[d] < 0 && throttle_o[d] == ThrottleNone) clear[d] = cycle;
    end
  end

  // Back to none once the droops are over
  busy = 1'b1;
  while (busy) begin
    if (cycle > base + 5 * NumDomains + 400) fail("a throttle did not return to none");
    tick();
    busy = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (rise[d] >= 0 && clear[d] < 0 && throttle_o[d] == ThrottleNone) clear[d] = cycle;
      if (throttle_o[d] != ThrottleNone) busy = 1'b1;
    end
  end

  worst         = -1;
  worst_release = -1;
  for (int unsigned d = 0; d < NumDomains; d++) begin
    if (!DROOP_EN) begin
      if (rise[d] >= 0) fail($sformatf("domain %0d throttled without a droop loop", d));
      continue;
    end
    if (rise[d] < 0) fail($sformatf("domain %0d: no throttle for a droop from cycle %0d", d,
                                    start[d]));
    latency = rise[d] - complete[d];
    $display("  domain %0d: %s droop from %0d, condition complete %0d, throttle_o %0d (latency %0d), none again %0d (%0d cycles after the droop)",
             d, d[0] ? "heavy" : "light", start[d], complete[d], rise[d], latency, clear[d],
             clear[d] - (start[d] + 30));
    if (latency < 0 || latency > 3) begin
      fail($sformatf("domain %0d: throttle_o %0d cycles after the sample that completed the condition, at most 3 allowed",
                     d, latency));
    end
    if (latency != 2) begin
      fail($sformatf("domain %0d: throttle_o %0d cycles after the sample that completed the condition, the loop pipeline gives 2",
                     d, latency));
    end
    if (latency > worst) worst = latency;
    if (clear[d] - (start[d] + 30) > worst_release) worst_release = clear[d] - (start[d] + 30);
  end
  if (DROOP_EN) begin
    figure("droop_throttle_latency", worst, "cycles from the completing sample to throttle_o");
    figure("droop_release", worst_release, "cycles from the last droop sample to none");
  end else begin
    $display("  no throttle in any domain without the droop loop");
  end
  drain(20000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// droop_l4_fault_kinds
// ----------------------------------------------------------------------------

// Domains 4 to 10 droop to heavy throttle under dense traffic. While they are
// frozen, each of 4 to 10 but 9 meets one fault: a bad-parity sample, an
// above-range sample, a below-range sample, a code stuck at 80, a gap in the
// valid samples, and a code pinned at 0. The droop then ends. A fault never
// lowers the level, and fallback budgets replace the freeze, so admission
// resumes in the faulty domains. Domain 9 has no fault and returns to none.
task automatic test_droop_l4_fault_kinds();
  /*verilator no_inline_task*/
  int unsigned           fault_domain [6];
  string                 fault_name   [6];
  longint                flag_cycle   [6];
  int unsigned           control;
  longint                heavy_cycle;
  longint                fault_start;
  longint                control_clear;
  int unsigned           frozen_changes  [6];
  int unsigned           fallback_changes[6];
  logic [MaxModules-1:0] last [6];
  int unsigned           changes;
  bit                    all_heavy;
  int unsigned           d;
  cycle_limit   = 20000;
  fault_domain  = '{4, 5, 6, 7, 8, 10};
  fault_name    = '{"parity", "above", "below", "stuck", "missing", "pinned at zero"};
  control       = 9;
  control_clear = -1;

  reset_for(3);
  for (int unsigned k = 0; k < 6; k++) busy_domain(fault_domain[k]);
  busy_domain(control);
  ticks(200);

  for (int unsigned k = 0; k < 6; k++) sensor_at(fault_domain[k], SensorLevel, HeavyCode);
  sensor_at(control, SensorLevel, HeavyCode);
  heavy_cycle = -1;
  while (heavy_cycle < 0) begin
    tick();
    all_heavy = 1'b1;
    for (int unsigned k = 0; k < 6; k++) begin
      if (throttle_o[fault_domain[k]] != ThrottleHeavy) all_heavy = 1'b0;
    end
    if (all_heavy) heavy_cycle = cycle;
    if (cycle > 20000) break;
    if (!DROOP_EN && cycle > 400) break;
  end
  if (!DROOP_EN) begin
    if (heavy_cycle >= 0) fail("throttle without the droop loop");
    $display("  no throttle without the droop loop");
    sensors_healthy();
    drain(20000);
    report_figures();
    return;
  end
  if (heavy_cycle < 0) fail("the droop did not reach heavy throttle");

  // Frozen from heavy_cycle + 1 in S1; from heavy_cycle + 3 no clock may change.
  ticks(3);
  for (int unsigned k = 0; k < 6; k++) begin
    last[k] = '0;
    void'(domain_changes(fault_domain[k], last[k]));
    frozen_changes[k]   = 0;
    fallback_changes[k] = 0;
  end
  ticks(40);

  // Faults, each raised by the sample of fault_start or by a run from it
  fault_start = cycle + 1;
  sensor_bad_parity[fault_domain[0]] = 1'b1;
  sensor_at(fault_domain[1], SensorFixed, 250);
  sensor_at(fault_domain[2], SensorFixed, 8);
  sensor_at(fault_domain[3], SensorFixed, StuckCode);
  sensor_gap[fault_domain[4]] = 1'b1;
  sensor_at(fault_domain[5], SensorFixed, 0);
  flag_cycle[0] = fault_start + 1;
  flag_cycle[1] = fault_start + 1;
  flag_cycle[2] = fault_start + 1;
  flag_cycle[3] = fault_start + longint'(setup_cfg.droop_cfg.stuck_count);
  flag_cycle[4] = fault_start + longint'(setup_cfg.droop_cfg.missing_count);
  flag_cycle[5] = fault_start + 1;

  while (cycle < fault_start + 400) begin
    tick();
    if (cycle == fault_start) begin
      sensor_bad_parity[fault_domain[0]] = 1'b0;
      sensor_at(fault_domain[1], SensorLevel, HeavyCode);
      sensor_at(fault_domain[2], SensorLevel, HeavyCode);
    end
    if (cycle == fault_start + 69) begin
      sensor_at(fault_domain[3], SensorLevel, HeavyCode);
      sensor_gap[fault_domain[4]] = 1'b0;
    end
    if (cycle == fault_start + 120) begin
      for (int unsigned k = 0; k < 6; k++) sensor_mode[fault_domain[k]] = SensorHealthy;
      sensor_mode[control] = SensorHealthy;
    end

    for (int unsigned k = 0; k < 6; k++) begin
      d = fault_domain[k];
      if (throttle_o[d] != ThrottleHeavy) begin
        fail($sformatf("domain %0d (%s fault): throttle_o fell to %0d in cycle %0d", d,
                       fault_name[k], throttle_o[d], cycle));
      end
      changes = domain_changes(d, last[k]);
      if (cycle < flag_cycle[k] + 3) frozen_changes[k] += changes;
      else fallback_changes[k] += changes;
    end
    if (control_clear < 0 && throttle_o[control] == ThrottleNone) control_clear = cycle;
  end

  for (int unsigned k = 0; k < 6; k++) begin
    d = fault_domain[k];
    $display("  domain %0d, %s fault from %0d: flag expected in %0d; clock changes %0d while frozen, %0d after, %0d steps checked on fallback budgets",
             d, fault_name[k], fault_start, flag_cycle[k], frozen_changes[k], fallback_changes[k],
             monitor.fallback_steps[d]);
    if (frozen_changes[k] != 0) begin
      fail($sformatf("domain %0d changed %0d clocks before its %s fault could lift the freeze", d,
                     frozen_changes[k], fault_name[k]));
    end
    if (fallback_changes[k] == 0 || monitor.fallback_steps[d] == 0) begin
      fail($sformatf("domain %0d admitted nothing after its %s fault: fallback did not replace the freeze",
                     d, fault_name[k]));
    end
  end
  $display("  domain %0d without a fault: throttle_o none again in %0d", control, control_clear);
  if (control_clear < 0) fail("the domain without a fault stayed throttled after its droop");
  figure("l4_fault_kinds", 6, "faults raised in heavy throttle, level held in each");
  drain(20000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// droop_l6_fallback_mid_window
// ----------------------------------------------------------------------------

// Domain 5: the certain modules 1 and 9 (6 + 8) wake in cycle a + 4. The shared
// modules 4 and 5 (6 each in domain 5) are accepted by S1 in a + 5 and change in
// a + 7, so the window of a + 4 to a + 7 holds 26: inside the normal window of
// 32 and above the fallback window of 24. A parity fault in a + 4 turns fallback
// on for S1 from a + 6, after the step was accepted, and the step is charged
// to the normal set. A fault in a + 3 applies to S1 in a + 5: module 5 no longer
// fits and waits until the step of a + 4 leaves the suffix, so it is accepted in
// a + 10 and its clock rises in a + 12.
task automatic l6_case(input int fault_offset, input longint expected_second);
  /*verilator no_inline_task*/
  longint a;
  longint rise [4];
  int unsigned modules [4];
  modules = '{1, 9, 4, 5};
  for (int unsigned i = 0; i < 4; i++) rise[i] = -1;

  set_access(1, 1'b1);
  set_access(9, 1'b1);
  tick();
  a = cycle;
  while (cycle < a + 40) begin
    if (cycle + 1 == a + 3) begin
      set_access(4, 1'b1);
      set_access(5, 1'b1);
    end
    if (cycle + 1 == a + fault_offset) sensor_bad_parity[5] = 1'b1;
    tick();
    sensor_bad_parity[5] = 1'b0;
    for (int unsigned i = 0; i < 4; i++) begin
      if (rise[i] < 0 && clk_en_o[modules[i]]) rise[i] = cycle;
      if (available_o[modules[i]]) set_access(modules[i], 1'b0);
    end
  end
  $display("  parity fault in a + %0d: clocks of 1 and 9 rose in a + %0d and a + %0d, of 4 in a + %0d, of 5 in a + %0d; steps on fallback in domain 5: %0d",
           fault_offset, rise[0] - a, rise[1] - a, rise[2] - a, rise[3] - a,
           monitor.fallback_steps[5]);
  if (rise[0] != a + 4 || rise[1] != a + 4) fail("l6: modules 1 and 9 did not wake in a + 4");
  if (rise[2] != a + 7) fail("l6: module 4 did not wake in a + 7");
  if (DROOP_EN && rise[3] != a + expected_second) begin
    fail($sformatf("l6: module 5 woke in a + %0d, expected a + %0d", rise[3] - a,
                   expected_second));
  end
  if (!DROOP_EN && rise[3] != a + 7) fail("l6: module 5 did not wake in a + 7 without the droop loop");
  for (int unsigned i = 0; i < 4; i++) free_access(modules[i]);
  drain(2000);
endtask

task automatic test_droop_l6_fallback_mid_window();
  /*verilator no_inline_task*/
  if (setup != SetupDefault) fail("droop_l6_fallback_mid_window needs the default configuration");
  cycle_limit = 20000;
  reset_for(3);
  ticks(30);
  l6_case(4, 7);
  report_figures();
  reset_for(3);
  ticks(30);
  l6_case(3, 12);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// droop_stuck_mid_scale
// ----------------------------------------------------------------------------

// Domain 4 plays the sensor trace of the RLC model from code 2900, through its
// deep droop at code 3001. From code 3004 the sensor sticks at mid-scale, a light
// crossing, and the stuck fault is raised by the 64th equal sample. Until then the
// domain is frozen, and from then on it admits on fallback budgets. Domain 12
// plays the whole trace unchanged as a reference.
task automatic test_droop_stuck_mid_scale();
  /*verilator no_inline_task*/
  int unsigned           stuck_domain;
  int unsigned           reference;
  longint                trace_start;
  longint                stick_cycle;
  longint                flag_cycle;
  longint                rise;
  longint                reference_rise;
  int unsigned           reference_heavy;
  throttle_e             reference_seen;
  string                 reference_levels;
  longint                first_fallback_change;
  int unsigned           frozen_changes;
  int unsigned           changes;
  logic [MaxModules-1:0] last;
  throttle_e             seen;
  string                 levels;
  if (setup != SetupDefault) fail("droop_stuck_mid_scale needs the default configuration");
  cycle_limit  = 40000;
  stuck_domain = 4;
  reference    = 12;
  load_sensor_trace();
  reset_for(3);
  busy_domain(stuck_domain);
  busy_domain(reference);
  ticks(100);

  sensor_trace_index[stuck_domain] = 2900;
  sensor_at(stuck_domain, SensorTrace, 0);
  sensor_trace_index[reference] = 0;
  sensor_at(reference, SensorTrace, 0);
  trace_start = cycle + 1;
  stick_cycle = trace_start + 104;
  flag_cycle  = stick_cycle + longint'(setup_cfg.droop_cfg.stuck_count);
  rise                  = -1;
  reference_rise        = -1;
  reference_heavy       = 0;
  reference_seen        = ThrottleNone;
  reference_levels      = "";
  first_fallback_change = -1;
  frozen_changes        = 0;
  last                  = '0;
  seen                  = ThrottleNone;
  levels                = "";
  while (cycle < trace_start + longint'(SensorTraceLength) + 100) begin
    if (cycle + 1 == stick_cycle) sensor_at(stuck_domain, SensorFixed, MidScaleCode);
    tick();
    if (cycle == trace_start + longint'(SensorTraceLength)) sensor_mode[reference] = SensorHealthy;
    if (throttle_o[stuck_domain] != seen) begin
      levels = {levels, $sformatf(" %0d in %0d;", throttle_o[stuck_domain], cycle - stick_cycle)};
      seen   = throttle_o[stuck_domain];
    end
    if (rise < 0 && throttle_o[stuck_domain] != ThrottleNone) begin
      rise = cycle;
      void'(domain_changes(stuck_domain, last));
    end
    if (rise >= 0) begin
      if (throttle_o[stuck_domain] == ThrottleNone) begin
        fail($sformatf("domain %0d: throttle_o fell to none in cycle %0d with a stuck sensor",
                       stuck_domain, cycle));
      end
      changes = domain_changes(stuck_domain, last);
      if (cycle >= rise + 3 && cycle < flag_cycle + 3) frozen_changes += changes;
      if (cycle >= flag_cycle + 3 && changes != 0 && first_fallback_change < 0) begin
        first_fallback_change = cycle;
      end
    end
    if (throttle_o[reference] != reference_seen) begin
      reference_levels = {reference_levels, $sformatf(" %0d at code %0d;", throttle_o[reference],
                                                      cycle - trace_start)};
      reference_seen   = throttle_o[reference];
      if (reference_rise < 0) reference_rise = cycle;
      if (throttle_o[reference] == ThrottleHeavy) reference_heavy++;
    end
  end

  if (!DROOP_EN) begin
    if (rise >= 0 || reference_rise >= 0) fail("throttle without the droop loop");
    $display("  no throttle without the droop loop");
  end else begin
    $display("  domain %0d: throttle levels (cycles from the stuck start):%s", stuck_domain,
             levels);
    $display("  stuck from %0d (trace code 3004), fault flag expected in %0d, %0d clock changes while frozen, first change on fallback %0d, %0d steps checked on fallback budgets",
             stick_cycle, flag_cycle, frozen_changes, first_fallback_change,
             monitor.fallback_steps[stuck_domain]);
    $display("  reference domain %0d, whole trace: throttle levels (trace code of the change):%s",
             reference, reference_levels);
    if (rise != stick_cycle + 2) begin
      fail($sformatf("the real droop throttled domain 4 in %0d, expected %0d (sample of trace code 3004 completes the persistence)",
                     rise, stick_cycle + 2));
    end
    if (frozen_changes != 0) fail("domain 4 changed clocks while frozen");
    if (first_fallback_change < 0 || monitor.fallback_steps[stuck_domain] == 0) begin
      fail("domain 4 admitted nothing on fallback after the stuck fault");
    end
    if (reference_heavy == 0) fail("the deep droop of the trace did not reach heavy throttle in the reference domain");
    figure("stuck_fallback_steps", monitor.fallback_steps[stuck_domain], "steps on fallback budgets");
  end
  sensors_healthy();
  drain(20000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// droop_l2_frozen_refusal
// ----------------------------------------------------------------------------

// Case L2 of the review in the droop bench: U in {A, F}, X in {A, B}, Y in {B, C},
// Z in {C, A}, every weight at the budgets. F is frozen by a long droop while the
// four request at once. U is never eligible while F is frozen, so X, Y and Z are
// granted within the bound a + T + 9 + 9 Q of the grant latency. U is granted once
// F has recovered.
task automatic test_droop_l2_frozen_refusal();
  /*verilator no_inline_task*/
  int unsigned modules [4];
  string       names   [4];
  longint      rise    [4];
  longint      bound   [4];
  longint      registered;
  longint      threshold;
  longint      frozen_until;
  longint      thaw;
  longint      margin;
  int unsigned older;
  int unsigned freeze_cycles;
  if (setup != SetupDroop) fail("droop_l2_frozen_refusal needs the droop bench");
  if (!$value$plusargs("freeze_cycles=%d", freeze_cycles)) freeze_cycles = 600;
  cycle_limit = 20000;
  modules   = '{L2ModuleU, L2ModuleX, L2ModuleY, L2ModuleZ};
  names     = '{"U", "X", "Y", "Z"};
  threshold = longint'(setup_cfg.global_cfg.aging_threshold);
  reset_for(3);
  ticks(30);

  sensor_at(L2DomainF, SensorLevel, HeavyCode);
  ticks(10);
  if (DROOP_EN && throttle_o[L2DomainF] != ThrottleHeavy) fail("domain F is not in heavy throttle");

  for (int unsigned i = 0; i < 4; i++) begin
    set_access(modules[i], 1'b1);
    rise[i] = -1;
  end
  tick();
  registered   = cycle + 2;
  frozen_until = cycle + longint'(freeze_cycles);
  thaw         = -1;
  while (rise[0] < 0) begin
    if (cycle + 1 == frozen_until) sensor_mode[L2DomainF] = SensorHealthy;
    tick();
    for (int unsigned i = 0; i < 4; i++) begin
      if (rise[i] < 0 && clk_en_o[modules[i]]) begin
        rise[i] = cycle;
        $display("  %s (module %0d): clock rose in %0d", names[i], modules[i], cycle);
      end
      if (i != 0 && available_o[modules[i]]) set_access(modules[i], 1'b0);
    end
    if (thaw < 0 && throttle_o[L2DomainF] == ThrottleNone) begin
      thaw = cycle;
      $display("  domain F: throttle_o none from %0d", cycle);
    end
    if (DROOP_EN && rise[0] >= 0 && thaw < 0) fail("U was granted while domain F was frozen");
    if (cycle > frozen_until + 400) begin
      fail($sformatf("U was not granted by %0d; domain F %s; X, Y and Z rose in %0d, %0d and %0d",
                     cycle, (thaw < 0) ? "still throttled" : $sformatf("thawed in %0d", thaw),
                     rise[1], rise[2], rise[3]));
    end
  end
  set_access(modules[0], 1'b0);

  // Q counts every request ahead in the aging order, U included.
  for (int unsigned i = 1; i < 4; i++) begin
    older = 0;
    for (int unsigned j = 0; j < 4; j++) begin
      if (j != i && modules[j] < modules[i] && (rise[j] < 0 || rise[j] - 1 > registered + threshold)) begin
        older++;
      end
    end
    bound[i] = registered + threshold + 9 + 9 * longint'(older);
    margin   = bound[i] - (rise[i] - 1);
    $display("  %s (module %0d): registered %0d, granted %0d (%0d cycles), bound %0d with Q = %0d",
             names[i], modules[i], registered, rise[i] - 1, rise[i] - 1 - registered, bound[i],
             older);
    if (rise[i] < 0 || rise[i] - 1 > bound[i]) begin
      fail($sformatf("%s was granted in %0d, past the bound %0d", names[i], rise[i] - 1,
                     bound[i]));
    end
    figure($sformatf("l2_%s_grant_latency", names[i]), rise[i] - 1 - registered,
           "cycles from request to grant");
  end
  if (DROOP_EN) begin
    $display("  U (module %0d): granted %0d, domain F throttle none from %0d; grant expected by %0d",
             modules[0], rise[0] - 1, thaw, thaw + 10);
    if (rise[0] - 1 > thaw + 10) fail("U was granted more than 10 cycles after domain F thawed");
    figure("l2_U_after_thaw", rise[0] - 1 - thaw, "cycles from throttle none to grant");
  end
  drain(4000);
  report_figures();
endtask

// ----------------------------------------------------------------------------
// droop_random
// ----------------------------------------------------------------------------

// Random traffic and random sensors in every domain: droops of every depth,
// spikes and, in some rounds, faults. Rounds end in a reset, which clears the
// fault flags. The model predicts throttle_o and every clock. With
// +traffic=certain only the modules with one enabled domain are driven. With
// +disturb=allowed the sensors carry no droop and every round has faults, so
// the grant bound is checked through fallbacks on nearly every grant.
task automatic test_droop_random();
  /*verilator no_inline_task*/
  int unsigned cycles;
  int unsigned rounds;
  int unsigned throttle_cycles;
  int unsigned faulty_domains;
  int unsigned fallback_steps;
  string       traffic;
  string       disturb;
  bit          certain_only;
  bit          allowed_only;
  if (!$value$plusargs("traffic=%s", traffic)) traffic = "all";
  certain_only = (traffic == "certain");
  if (!$value$plusargs("disturb=%s", disturb)) disturb = "all";
  if (disturb != "all" && disturb != "allowed") fail($sformatf("unknown +disturb=%s", disturb));
  allowed_only = (disturb == "allowed");
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  if (!$value$plusargs("hint_per_mille=%d", hint_per_mille)) hint_per_mille = 30;
  cycle_limit     = cycles + 40000;
  rounds          = cycles / 2500 + 1;
  throttle_cycles = 0;
  faulty_domains  = 0;
  fallback_steps  = 0;
  if (certain_only) certain_traffic();
  else random_traffic(10);
  reset_for(3);
  for (int unsigned round = 0; round < rounds; round++) begin
    droop_per_mille = $urandom_range(8, 1);
    spike_per_mille = $urandom_range(3, 0);
    fault_per_mille = (round % 2 == 1) ? $urandom_range(2, 1) : 0;
    if (allowed_only) begin
      droop_per_mille = 0;
      fault_per_mille = $urandom_range(2, 1);
    end
    for (int unsigned d = 0; d < NumDomains; d++) sensor_mode[d] = SensorRandom;
    for (int unsigned i = 0; i < 2500 && cycle < cycles; i++) begin
      tick();
      for (int unsigned d = 0; d < NumDomains; d++) begin
        if (throttle_o[d] != ThrottleNone) throttle_cycles++;
      end
    end
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (monitor.faulty(d)) faulty_domains++;
    end
    $display("  round %0d to cycle %0d: droops %0d, spikes %0d, faults %0d per 1000 cycles",
             round, cycle, droop_per_mille, spike_per_mille, fault_per_mille);
    if (round + 1 != rounds) begin
      reset_for(3);
      if (certain_only) certain_traffic();
      else random_traffic(10);
    end
  end
  sensors_healthy();
  drain(20000);
  for (int unsigned d = 0; d < NumDomains; d++) fallback_steps += monitor.fallback_steps[d];
  figure("throttle_domain_cycles", throttle_cycles, "");
  figure("faulty_domain_rounds", faulty_domains, "");
  figure("fallback_steps_checked", fallback_steps, "");
  if (DROOP_EN && !allowed_only && throttle_cycles == 0) fail("no throttle in the whole run");
  if (!DROOP_EN && throttle_cycles != 0) fail("throttle without the droop loop");
  report_figures();
endtask
