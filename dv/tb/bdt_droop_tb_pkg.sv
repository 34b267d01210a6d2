// ============================================================================
// bdt_droop_tb_pkg.sv : droop unit bench, sources, models and checks
// ============================================================================

package bdt_droop_tb_pkg;

  import bdt_pkg::*;
  import bdt_droop_model_pkg::*;
  import bdt_droop_stim_pkg::*;

  localparam int unsigned MaxUnits     = 16;
  localparam int unsigned HistoryDepth = 12;
  localparam int unsigned TraceDepth   = 64;

  // Outputs of one unit in one cycle
  typedef struct {
    throttle_e     throttle;
    bit            freeze;
    bit            fallback;
    sensor_fault_t fault;
  } droop_out_t;

  // One driven cycle, kept for the case reports
  typedef struct {
    longint       cycle;
    bit           valid;
    sensor_code_t code;
    bit           parity;
    bit           clear;
  } history_t;

  // Rise that the model made and the sample that completed it
  typedef struct {
    throttle_e level;
    longint    sample_cycle;
    longint    visible_cycle;
  } rise_t;

  // Ternaries of string literals are padded to the longer one, so words go through here
  function automatic string word(input bit condition, input string yes, input string no);
    if (condition) return yes;
    return no;
  endfunction

  function automatic string out_text(input droop_out_t value);
    return $sformatf("throttle %0d freeze %0d fallback %0d fault %05b (missing stuck below above parity)",
                     int'(value.throttle), value.freeze, value.fallback, value.fault);
  endfunction

  function automatic bit out_equal(input droop_out_t a, input droop_out_t b);
    return a.throttle == b.throttle && a.freeze == b.freeze && a.fallback == b.fallback &&
           a.fault == b.fault;
  endfunction

  // ==========================================================================
  // Bench
  // ==========================================================================

  class bdt_droop_bench;

    int unsigned     num_units;
    string           test_name;
    droop_cfg_t      cfg;
    bdt_droop_source source[MaxUnits];
    bdt_droop_model  model [MaxUnits];

    // Inputs of the current cycle
    bit              drive_valid [MaxUnits];
    sensor_code_t    drive_code  [MaxUnits];
    bit              drive_parity[MaxUnits];
    bit              clear_in    [MaxUnits];

    // Cycle count from the first cycle after the first reset
    longint          cycle;
    longint          max_cycles;

    // Outputs seen in the current and the previous cycle
    droop_out_t      seen      [MaxUnits];
    droop_out_t      seen_last [MaxUnits];
    throttle_e       trace     [MaxUnits][TraceDepth];

    // Errors and cases
    int unsigned     error_count;
    int unsigned     max_errors;
    string           first_error;
    bit              stop;
    history_t        history[MaxUnits][HistoryDepth];

    // Figures
    longint unsigned compare_cycles;
    longint unsigned unit_cycles;
    longint unsigned rises_seen    [MaxUnits];
    longint unsigned rises_heavy   [MaxUnits];
    longint unsigned throttle_cycles[MaxUnits];
    longint unsigned fault_rises   [MaxUnits];
    rise_t           pending_rise  [MaxUnits][$];
    int              latency_worst [3];
    longint unsigned latency_count [3];

    function new(input int unsigned num_units);
      this.num_units = num_units;
      cfg            = DefaultDroopCfg;
      max_cycles     = 2_000_000;
      max_errors     = 8;
      error_count    = 0;
      first_error    = "";
      stop           = 1'b0;
      cycle          = 0;
      compare_cycles = 0;
      unit_cycles    = 0;
      for (int l = 0; l < 3; l++) begin
        latency_worst[l] = -1;
        latency_count[l] = 0;
      end
      for (int u = 0; u < MaxUnits; u++) begin
        source[u]          = new(cfg);
        model[u]           = new();
        rises_seen[u]      = 0;
        rises_heavy[u]     = 0;
        throttle_cycles[u] = 0;
        fault_rises[u]     = 0;
      end
      reset_units();
    endfunction

    function void set_config(input droop_cfg_t value);
      cfg = value;
      for (int u = 0; u < MaxUnits; u++) source[u].cfg = value;
    endfunction

    // ------------------------------------------------------------------------
    // Errors
    // ------------------------------------------------------------------------

    function void fail(input string message);
      error_count++;
      if (error_count == 1) first_error = message;
      $display("ERROR cycle %0d: %s", cycle, message);
      if (error_count >= max_errors) stop = 1'b1;
    endfunction

    function void expect_that(input bit condition, input string message);
      if (!condition) fail(message);
    endfunction

    // The driven cycles before the current one, oldest first
    function string history_text(input int unsigned unit);
      string text = "";
      for (longint at = cycle - HistoryDepth; at < cycle; at++) begin
        history_t h;
        if (at < 0) continue;
        h = history[unit][int'(at % longint'(HistoryDepth))];
        if (h.cycle != at) continue;
        text = {text, $sformatf("\n      cycle %0d: valid %0d code %0d parity %0d%s%s", h.cycle,
                                h.valid, h.code, h.parity,
                                word(h.valid && ((^h.code) ^ h.parity), " (bad parity)", ""),
                                word(h.clear, " clear", ""))};
      end
      return text;
    endfunction

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------

    function void reset_units();
      for (int u = 0; u < MaxUnits; u++) begin
        model[u].reset();
        seen_last[u] = '{throttle: ThrottleNone, freeze: 1'b0, fallback: 1'b0, fault: '0};
        for (int i = 0; i < TraceDepth; i++) trace[u][i] = ThrottleNone;
        pending_rise[u].delete();
        for (int i = 0; i < HistoryDepth; i++) history[u][i].cycle = -1;
        drive_valid[u]  = 1'b0;
        drive_code[u]   = '0;
        drive_parity[u] = 1'b0;
        clear_in[u]     = 1'b0;
      end
    endfunction

    function void begin_reset();
      reset_units();
    endfunction

    // ------------------------------------------------------------------------
    // Cycle
    // ------------------------------------------------------------------------

    // Inputs of the current cycle from each unit's source
    function void prepare();
      for (int u = 0; u < int'(num_units); u++) begin
        sensor_sample_t sample = source[u].next(cycle);
        drive_valid[u]  = sample.valid;
        drive_code[u]   = sample.code;
        drive_parity[u] = sample.parity;
      end
    endfunction

    function droop_out_t expected(input int unsigned unit);
      droop_out_t value;
      value.throttle = model[unit].throttle();
      value.freeze   = model[unit].freeze();
      value.fallback = model[unit].fallback();
      value.fault    = model[unit].fault();
      return value;
    endfunction

    // Registered outputs of the current cycle against the models
    function void evaluate(input droop_out_t outputs[MaxUnits]);
      compare_cycles++;
      for (int u = 0; u < int'(num_units); u++) begin
        droop_out_t want = expected(u);
        seen[u] = outputs[u];
        unit_cycles++;
        if (!out_equal(want, outputs[u])) begin
          fail($sformatf("unit %0d cycle %0d: expected %s, seen %s\n    model: %s\n    samples:%s",
                         u, cycle, out_text(want), out_text(outputs[u]), model[u].describe(),
                         history_text(u)));
        end
        note_outputs(u);
      end
    endfunction

    // Rises, latency and throttle cycles of the outputs seen
    function void note_outputs(input int unsigned unit);
      droop_out_t now = seen[unit];
      trace[unit][int'(cycle % longint'(TraceDepth))] = now.throttle;
      if (now.throttle != ThrottleNone) throttle_cycles[unit]++;
      if ((seen_last[unit].fault | now.fault) != seen_last[unit].fault) fault_rises[unit]++;
      if (now.throttle > seen_last[unit].throttle) begin
        rises_seen[unit]++;
        if (now.throttle == ThrottleHeavy) rises_heavy[unit]++;
        while (pending_rise[unit].size() > 0 && pending_rise[unit][0].level != now.throttle) begin
          void'(pending_rise[unit].pop_front());
        end
        if (pending_rise[unit].size() > 0) begin
          rise_t rise = pending_rise[unit].pop_front();
          int    latency = int'(cycle - rise.sample_cycle);
          int    index = int'(now.throttle);
          latency_count[index]++;
          if (latency > latency_worst[index]) latency_worst[index] = latency;
        end
      end
      // a model rise that the outputs never showed stays pending only briefly
      while (pending_rise[unit].size() > 0 && pending_rise[unit][0].visible_cycle + 8 < cycle) begin
        void'(pending_rise[unit].pop_front());
      end
      seen_last[unit] = now;
    endfunction

    // Clock edge at the end of the current cycle
    function void advance();
      for (int u = 0; u < int'(num_units); u++) begin
        history_t h;
        h.cycle  = cycle;
        h.valid  = drive_valid[u];
        h.code   = drive_code[u];
        h.parity = drive_parity[u];
        h.clear  = clear_in[u];
        history[u][int'(cycle % longint'(HistoryDepth))] = h;
        model[u].step(cfg, drive_valid[u], drive_code[u], drive_parity[u], clear_in[u], cycle);
        if (model[u].rose) begin
          pending_rise[u].push_back('{level: model[u].rose_to,
                                      sample_cycle: model[u].rose_sample_cycle,
                                      visible_cycle: cycle + 1});
        end
        clear_in[u] = 1'b0;
      end
      cycle++;
    endfunction

    // Throttle seen in one of the last 64 cycles; call it after advance()
    function throttle_e throttle_at(input int unsigned unit, input longint at);
      longint age = (cycle - 1) - at;
      if (age < 0 || age >= longint'(TraceDepth)) begin
        fail($sformatf("unit %0d: cycle %0d is outside the throttle trace", unit, at));
        return ThrottleNone;
      end
      return trace[unit][int'(at % longint'(TraceDepth))];
    endfunction

    function throttle_e peak_between(input int unsigned unit, input longint from, input longint to);
      throttle_e peak = ThrottleNone;
      for (longint at = from; at <= to; at++) begin
        throttle_e value = throttle_at(unit, at);
        if (value > peak) peak = value;
      end
      return peak;
    endfunction

  endclass

endpackage
