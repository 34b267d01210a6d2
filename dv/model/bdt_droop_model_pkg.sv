// ============================================================================
// bdt_droop_model_pkg.sv : cycle model of the droop loop of one domain
// ============================================================================

package bdt_droop_model_pkg;

  import bdt_pkg::*;

  localparam int unsigned DroopRunMax   = 7;
  localparam int unsigned DroopCountMax = 4095;
  localparam int unsigned FilterDepth   = 3;

  // Class of a valid sample, in the order the loop tests them
  typedef enum int unsigned {
    SampleNone    = 0,
    SampleParity  = 1,
    SampleAbove   = 2,
    SampleBelow   = 3,
    SampleInRange = 4
  } sample_class_e;

  function automatic sample_class_e classify_sample(input droop_cfg_t cfg, input bit valid,
                                                    input sensor_code_t code, input bit parity);
    if (!valid) return SampleNone;
    if ((^code) ^ parity) return SampleParity;
    if (code > cfg.range_high) return SampleAbove;
    if (code < cfg.range_low) return SampleBelow;
    return SampleInRange;
  endfunction

  function automatic int unsigned median3(input int unsigned a, input int unsigned b,
                                          input int unsigned c);
    int unsigned low  = a < b ? a : b;
    int unsigned high = a < b ? b : a;
    if (c <= low) return low;
    if (c >= high) return high;
    return c;
  endfunction

  // ==========================================================================
  // Droop loop of one domain
  // ==========================================================================

  // The registers are those of the specification. step() is the clock edge
  // at the end of a cycle and takes the inputs of that cycle; the output
  // functions give the registered outputs of the cycle that follows.
  class bdt_droop_model;

    // Filter, newest code first
    int unsigned   filter[FilterDepth];
    bit            median_due;
    longint        median_sample_cycle;

    int unsigned   light_run;
    int unsigned   heavy_run;
    int unsigned   release_run;
    throttle_e     level;
    sensor_fault_t faults;
    int unsigned   stuck_run;
    sensor_code_t  previous_code;
    int unsigned   gap_count;

    // What the last step did
    sample_class_e last_class;
    bit            last_median_formed;
    int unsigned   last_median;
    bit            rose;
    throttle_e     rose_to;
    longint        rose_sample_cycle;
    bit            fell;
    throttle_e     fell_to;

    function new();
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < FilterDepth; i++) filter[i] = 255;
      median_due          = 1'b0;
      median_sample_cycle = -1;
      light_run           = 0;
      heavy_run           = 0;
      release_run         = 0;
      level               = ThrottleNone;
      faults              = '0;
      stuck_run           = 0;
      previous_code       = '0;
      gap_count           = 0;
      last_class          = SampleNone;
      last_median_formed  = 1'b0;
      last_median         = 0;
      rose                = 1'b0;
      rose_to             = ThrottleNone;
      rose_sample_cycle   = -1;
      fell                = 1'b0;
      fell_to             = ThrottleNone;
    endfunction

    // ------------------------------------------------------------------------
    // Registered outputs
    // ------------------------------------------------------------------------

    function throttle_e throttle();
      return level;
    endfunction

    function bit fallback();
      return faults != '0;
    endfunction

    function bit freeze();
      return level != ThrottleNone && faults == '0;
    endfunction

    function sensor_fault_t fault();
      return faults;
    endfunction

    // ------------------------------------------------------------------------
    // Clock edge at the end of cycle `cycle`
    // ------------------------------------------------------------------------

    function void step(input droop_cfg_t cfg, input bit valid, input sensor_code_t code,
                       input bit parity, input bit fault_clear, input longint cycle);
      int unsigned   next_filter[FilterDepth];
      bit            next_median_due;
      longint        next_sample_cycle;
      int unsigned   next_light_run   = light_run;
      int unsigned   next_heavy_run   = heavy_run;
      int unsigned   next_release_run = release_run;
      throttle_e     next_level       = level;
      sensor_fault_t set_flags        = '0;
      sensor_fault_t next_faults;
      int unsigned   next_stuck_run   = stuck_run;
      sensor_code_t  next_previous    = previous_code;
      int unsigned   next_gap         = gap_count;
      int unsigned   persistence      = cfg.persistence == 0 ? 1 : int'(cfg.persistence);
      int unsigned   release_count    = cfg.release_count == 0 ? 1 : int'(cfg.release_count);
      sample_class_e sample_class;

      rose               = 1'b0;
      fell               = 1'b0;
      last_median_formed = 1'b0;

      // median of the sample that entered the filter last cycle
      if (median_due) begin
        int unsigned median = median3(filter[0], filter[1], filter[2]);
        bit          heavy_crossing = median <= int'(cfg.heavy_threshold);
        bit          light_crossing = median <= int'(cfg.light_threshold) || heavy_crossing;
        throttle_e   target;
        last_median_formed = 1'b1;
        last_median        = median;

        next_heavy_run = heavy_crossing ? (heavy_run < DroopRunMax ? heavy_run + 1 : heavy_run) : 0;
        next_light_run = light_crossing ? (light_run < DroopRunMax ? light_run + 1 : light_run) : 0;

        if (next_heavy_run >= persistence) target = ThrottleHeavy;
        else if (next_light_run >= persistence) target = ThrottleLight;
        else target = ThrottleNone;

        if (target > level) begin
          next_level        = target;
          next_release_run  = 0;
          rose              = 1'b1;
          rose_to           = target;
          rose_sample_cycle = median_sample_cycle;
        end else if (level != ThrottleNone && faults == '0 &&
                     median > release_point(cfg, level)) begin
          next_release_run = release_run + 1;
          if (next_release_run >= release_count) begin
            next_level       = level == ThrottleHeavy ? ThrottleLight : ThrottleNone;
            next_release_run = 0;
            fell             = 1'b1;
            fell_to          = next_level;
          end
        end else begin
          next_release_run = 0;
        end
      end
      if (faults != '0) next_release_run = 0;

      // sample classes, filter, counts and flags
      sample_class      = classify_sample(cfg, valid, code, parity);
      last_class        = sample_class;
      next_filter       = filter;
      next_median_due   = 1'b0;
      next_sample_cycle = median_sample_cycle;
      if (sample_class == SampleBelow || sample_class == SampleInRange) begin
        next_filter[2]    = filter[1];
        next_filter[1]    = filter[0];
        next_filter[0]    = sample_class == SampleBelow ? 0 : int'(code);
        next_median_due   = 1'b1;
        next_sample_cycle = cycle;
      end

      if (valid) begin
        if (stuck_run != 0 && code == previous_code) begin
          next_stuck_run = stuck_run < DroopCountMax ? stuck_run + 1 : stuck_run;
        end else begin
          next_stuck_run = 1;
        end
        next_previous = code;
        next_gap      = 0;
      end else begin
        next_gap = gap_count < DroopCountMax ? gap_count + 1 : gap_count;
      end

      set_flags.parity  = sample_class == SampleParity;
      set_flags.above   = sample_class == SampleAbove;
      set_flags.below   = sample_class == SampleBelow;
      set_flags.stuck   = cfg.stuck_count != 0 && next_stuck_run >= int'(cfg.stuck_count);
      set_flags.missing = cfg.missing_count != 0 && next_gap >= int'(cfg.missing_count);
      next_faults       = (fault_clear ? sensor_fault_t'('0) : faults) | set_flags;

      filter              = next_filter;
      median_due          = next_median_due;
      median_sample_cycle = next_sample_cycle;
      light_run           = next_light_run;
      heavy_run           = next_heavy_run;
      release_run         = next_release_run;
      level               = next_level;
      faults              = next_faults;
      stuck_run           = next_stuck_run;
      previous_code       = next_previous;
      gap_count           = next_gap;
    endfunction

    // Threshold plus hysteresis, a 9-bit sum
    static function int unsigned release_point(input droop_cfg_t cfg, input throttle_e at);
      int unsigned threshold = at == ThrottleHeavy ? int'(cfg.heavy_threshold)
                                                   : int'(cfg.light_threshold);
      return threshold + int'(cfg.hysteresis);
    endfunction

    function string describe();
      return $sformatf("filter %0d %0d %0d, runs light %0d heavy %0d release %0d, level %s, faults %05b, stuck run %0d, gap %0d",
                       filter[0], filter[1], filter[2], light_run, heavy_run, release_run,
                       level.name(), faults, stuck_run, gap_count);
    endfunction

  endclass

endpackage
