// ============================================================================
// bdt_tb_core_pkg.sv : core models that drive demand levels
// ============================================================================

package bdt_tb_core_pkg;

  // ==========================================================================
  // Core model of one module
  // ==========================================================================

  // The core raises its demand when work needs the module and holds it until the
  // module is available and the work has run for its busy cycles.
  class bdt_tb_core;

    int unsigned module_id;

    // Demand in progress
    bit          level;
    int unsigned busy_left;
    int unsigned pulse_left;

    // Directed work
    int unsigned jobs;
    int unsigned job_busy;

    // Seeded random traffic
    bit          random_on;
    int unsigned gap_left;
    int unsigned gap_max;
    int unsigned busy_max;
    int unsigned pulse_per_mille;

    function new(input int unsigned module_id);
      this.module_id = module_id;
      clear();
    endfunction

    function void clear();
      level           = 1'b0;
      busy_left       = 0;
      pulse_left      = 0;
      jobs            = 0;
      job_busy        = 1;
      random_on       = 1'b0;
      gap_left        = 0;
      gap_max         = 16;
      busy_max        = 8;
      pulse_per_mille = 0;
    endfunction

    function void add_job(input int unsigned busy);
      jobs++;
      job_busy = (busy == 0) ? 1 : busy;
    endfunction

    function void set_random(input int unsigned gap_max, input int unsigned busy_max,
                             input int unsigned pulse_per_mille);
      this.random_on       = 1'b1;
      this.gap_max         = gap_max;
      this.busy_max        = (busy_max == 0) ? 1 : busy_max;
      this.pulse_per_mille = pulse_per_mille;
      this.gap_left        = $urandom_range(gap_max, 0);
    endfunction

    function bit busy();
      return level || (pulse_left != 0) || (jobs != 0);
    endfunction

    // Demand level of this cycle, given available_o of this cycle
    function bit next_access(input bit available);
      if (pulse_left != 0) begin
        pulse_left--;
        return 1'b1;
      end

      if (level) begin
        if (available) begin
          if (busy_left > 0) busy_left--;
          if (busy_left == 0) begin
            level = 1'b0;
            if (random_on) gap_left = $urandom_range(gap_max, 0);
          end
        end
        return 1'b1;
      end

      if (jobs != 0) begin
        jobs--;
        start(job_busy);
        return 1'b1;
      end

      if (random_on) begin
        if (gap_left != 0) begin
          gap_left--;
          return 1'b0;
        end
        // A rare withdrawn demand that never waits for the module
        if (pulse_per_mille != 0 && $urandom_range(999, 0) < pulse_per_mille) begin
          pulse_left = $urandom_range(1, 0);
          gap_left   = $urandom_range(gap_max, 0);
          return 1'b1;
        end
        start($urandom_range(busy_max, 1));
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void start(input int unsigned busy);
      level     = 1'b1;
      busy_left = busy;
    endfunction

  endclass

endpackage
