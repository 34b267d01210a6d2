// ============================================================================
// bdt_droop_stim_pkg.sv : droop sensor traces with noise, spikes and droops
// ============================================================================

package bdt_droop_stim_pkg;

  import bdt_pkg::*;

  localparam int unsigned CodeMax = (1 << SensorWidth) - 1;

  // Kinds of one-sample spike
  typedef enum int unsigned {
    SpikeDeep   = 0,  // in range, at or below the heavy threshold
    SpikeBelow  = 1,  // below the range
    SpikeAbove  = 2,  // above the range
    SpikeParity = 3   // nominal code with bad parity
  } spike_e;

  // One sample on the sensor port and how it was made
  typedef struct {
    bit           valid;
    sensor_code_t code;
    bit           parity;
    bit           spike;
    int           droop_id;
  } sensor_sample_t;

  // One planned droop
  typedef struct {
    int          id;
    int unsigned length;
    int unsigned level;
    bit          heavy;
    longint      first_cycle;
    longint      last_cycle;
    int unsigned delivered;
    bit          hit_by_spike;
  } droop_t;

  function automatic bit even_parity(input sensor_code_t code);
    return ^code;
  endfunction

  function automatic int clamp_code(input int value);
    if (value < 0) return 0;
    if (value > int'(CodeMax)) return int'(CodeMax);
    return value;
  endfunction

  // ==========================================================================
  // Sensor source of one domain
  // ==========================================================================

  // Without a plan the source sends the nominal code plus uniform noise. A
  // planned level replaces the nominal code for one sample and keeps the
  // noise, and a directed sample replaces everything for one cycle.
  class bdt_droop_source;

    int unsigned    nominal;
    int unsigned    noise;
    int unsigned    spike_per_million;
    bit             spike_kinds[4];
    int unsigned    valid_per_thousand;
    droop_cfg_t     cfg;

    // planned levels, with the droop each belongs to (-1 for none)
    int unsigned    plan_level[$];
    int             plan_droop[$];
    sensor_sample_t directed[$];
    droop_t         droops[$];
    int             next_droop_id;

    longint         spike_cycles[$];
    longint unsigned spikes;
    longint unsigned samples;

    function new(input droop_cfg_t cfg);
      this.cfg           = cfg;
      nominal            = 160;
      noise              = 3;
      spike_per_million  = 0;
      valid_per_thousand = 1000;
      spike_kinds        = '{1'b1, 1'b0, 1'b0, 1'b0};
      next_droop_id      = 0;
      spikes             = 0;
      samples            = 0;
      clear();
    endfunction

    function void clear();
      plan_level.delete();
      plan_droop.delete();
      directed.delete();
    endfunction

    function bit idle();
      return plan_level.size() == 0 && directed.size() == 0;
    endfunction

    // ------------------------------------------------------------------------
    // Plans
    // ------------------------------------------------------------------------

    function void plan_nominal(input int unsigned count);
      repeat (count) begin
        plan_level.push_back(nominal);
        plan_droop.push_back(-1);
      end
    endfunction

    // A rectangular droop of the given length at a level; returns its id
    function int plan_droop_at(input int unsigned length, input int unsigned level,
                               input bit heavy);
      droop_t droop;
      droop.id           = next_droop_id++;
      droop.length       = length;
      droop.level        = level;
      droop.heavy        = heavy;
      droop.first_cycle  = -1;
      droop.last_cycle   = -1;
      droop.delivered    = 0;
      droop.hit_by_spike = 1'b0;
      droops.push_back(droop);
      repeat (length) begin
        plan_level.push_back(level);
        plan_droop.push_back(droop.id);
      end
      return droop.id;
    endfunction

    // A droop with a given sequence of levels (for a ramp)
    function int plan_shape(input int unsigned levels[$], input bit heavy);
      droop_t droop;
      droop.id           = next_droop_id++;
      droop.length       = levels.size();
      droop.level        = levels[levels.size() - 1];
      droop.heavy        = heavy;
      droop.first_cycle  = -1;
      droop.last_cycle   = -1;
      droop.delivered    = 0;
      droop.hit_by_spike = 1'b0;
      droops.push_back(droop);
      foreach (levels[i]) begin
        plan_level.push_back(levels[i]);
        plan_droop.push_back(droop.id);
      end
      return droop.id;
    endfunction

    function void push_sample(input bit valid, input int unsigned code, input bit parity_error);
      sensor_sample_t sample;
      sample.valid    = valid;
      sample.code     = sensor_code_t'(code);
      sample.parity   = even_parity(sample.code) ^ parity_error;
      sample.spike    = 1'b0;
      sample.droop_id = -1;
      directed.push_back(sample);
    endfunction

    function void push_samples(input int unsigned count, input bit valid, input int unsigned code);
      repeat (count) push_sample(valid, code, 1'b0);
    endfunction

    // ------------------------------------------------------------------------
    // Next sample
    // ------------------------------------------------------------------------

    function int noisy(input int unsigned level);
      int offset = int'($urandom_range(2 * noise, 0)) - int'(noise);
      return clamp_code(int'(level) + offset);
    endfunction

    function sensor_sample_t spike_sample();
      sensor_sample_t sample;
      spike_e         kinds[$];
      spike_e         kind;
      for (int k = 0; k < 4; k++) if (spike_kinds[k]) kinds.push_back(spike_e'(k));
      kind            = kinds[$urandom % kinds.size()];
      sample.valid    = 1'b1;
      sample.spike    = 1'b1;
      sample.droop_id = -1;
      case (kind)
        SpikeDeep: begin
          sample.code = sensor_code_t'($urandom_range(int'(cfg.heavy_threshold),
                                                      int'(cfg.range_low)));
        end
        SpikeBelow: begin
          sample.code = cfg.range_low == 0 ? sensor_code_t'(0)
                                           : sensor_code_t'($urandom_range(int'(cfg.range_low) - 1, 0));
        end
        SpikeAbove: begin
          sample.code = cfg.range_high == sensor_code_t'(CodeMax) ? sensor_code_t'(CodeMax)
                      : sensor_code_t'($urandom_range(CodeMax, int'(cfg.range_high) + 1));
        end
        default: sample.code = sensor_code_t'(noisy(nominal));
      endcase
      sample.parity = even_parity(sample.code) ^ (kind == SpikeParity);
      return sample;
    endfunction

    function sensor_sample_t next(input longint cycle);
      sensor_sample_t sample;
      int unsigned    level = nominal;
      int             droop_id = -1;

      if (directed.size() > 0) begin
        return directed.pop_front();
      end

      // a cycle without a valid sample delays the plan
      if (valid_per_thousand < 1000 && $urandom_range(999, 0) >= valid_per_thousand) begin
        sample = '{valid: 1'b0, code: sensor_code_t'(noisy(nominal)), parity: 1'b0, spike: 1'b0,
                   droop_id: -1};
        return sample;
      end

      if (plan_level.size() > 0) begin
        level    = plan_level.pop_front();
        droop_id = plan_droop.pop_front();
      end

      if (spike_per_million > 0 && $urandom_range(999_999, 0) < spike_per_million) begin
        sample = spike_sample();
        spikes++;
        spike_cycles.push_back(cycle);
        if (spike_cycles.size() > 32) void'(spike_cycles.pop_front());
      end else begin
        sample.valid  = 1'b1;
        sample.code   = sensor_code_t'(noisy(level));
        sample.parity = even_parity(sample.code);
        sample.spike  = 1'b0;
      end
      sample.droop_id = droop_id;
      samples++;
      if (droop_id >= 0) note_droop_sample(droop_id, sample, cycle);
      return sample;
    endfunction

    // A droop sample counts as delivered when it is usable and crosses the
    // droop's level; a spike that is discarded shortens the droop.
    function void note_droop_sample(input int id, input sensor_sample_t sample, input longint cycle);
      foreach (droops[i]) begin
        if (droops[i].id != id) continue;
        if (droops[i].first_cycle < 0) droops[i].first_cycle = cycle;
        droops[i].last_cycle = cycle;
        if (sample.spike) droops[i].hit_by_spike = 1'b1;
        if (usable(sample) && filter_code(sample.code) <=
            int'(droops[i].heavy ? cfg.heavy_threshold : cfg.light_threshold)) begin
          droops[i].delivered++;
        end
      end
    endfunction

    function bit spike_between(input longint from, input longint to);
      foreach (spike_cycles[i]) if (spike_cycles[i] >= from && spike_cycles[i] <= to) return 1'b1;
      return 1'b0;
    endfunction

    function bit usable(input sensor_sample_t sample);
      return sample.valid && (even_parity(sample.code) == sample.parity) &&
             sample.code <= cfg.range_high;
    endfunction

    function int filter_code(input sensor_code_t code);
      return code < cfg.range_low ? 0 : int'(code);
    endfunction

  endclass

endpackage
