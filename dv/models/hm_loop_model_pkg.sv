// Double-precision model of the load line and the PID compensator.
package hm_loop_model_pkg;

  class hm_loop_model;
    real kp;  // duty LSB per error LSB
    real ki;  // duty LSB per error LSB and sample
    real kd;  // duty LSB per error LSB
    real limit;  // duty limit, duty LSB
    real integrator;  // duty LSB
    real filter;  // filtered derivative term, duty LSB
    int unsigned shift;  // filter coefficient 2^-shift
    int unsigned shift_max;  // largest shift since the filter was cleared
    real previous;  // last error, error LSB
    bit has_history;
    int unsigned samples;  // samples since the integrator was loaded

    function new(input int unsigned kp_code, input int unsigned ki_code, input int unsigned kd_code,
                 input real duty_limit, input int unsigned dfilt_shift = 0);
      kp          = real'(kp_code) / 1024.0;
      ki          = real'(ki_code) / 65536.0;
      kd          = real'(kd_code) / 64.0;
      shift       = dfilt_shift > 4 ? 4 : dfilt_shift;
      limit       = duty_limit;
      integrator  = 0.0;
      filter      = 0.0;
      shift_max   = 0;
      previous    = 0.0;
      has_history = 1'b0;
      samples     = 0;
    endfunction

    // Manual duty or restart: the integrator holds the duty, no history or filter
    function void load(input real duty);
      integrator  = duty;
      filter      = 0.0;
      shift_max   = 0;
      has_history = 1'b0;
      samples     = 0;
    endfunction

    // Load-line reference in target codes, without rounding
    function real reference(input real ramp_code, input int unsigned r_ll,
                            input real total_current_lsb);
      return ramp_code - real'(r_ll) * total_current_lsb / 4096.0;
    endfunction

    // One accepted sample: rail voltage in target codes, returns the duty
    function real step(input real reference_code, input real rail_code);
      real error;
      real difference;
      real value;
      error = 16.0 * (reference_code - rail_code);
      if (error > 131071.0) error = 131071.0;
      if (error < -131072.0) error = -131072.0;
      difference = has_history ? error - previous : 0.0;
      filter = filter + (kd * difference - filter) / real'(1 << shift);
      if (shift > shift_max) shift_max = shift;
      value = kp * error + filter + integrator;

      // Anti-windup: hold while clamped and pushed further out
      if (!((value > limit && error > 0.0) || (value < 0.0 && error < 0.0))) begin
        integrator = integrator + ki * error;
      end
      previous    = error;
      has_history = 1'b1;
      samples++;
      if (value < 0.0) value = 0.0;
      if (value > limit) value = limit;
      return value;
    endfunction

    // Bound on the fixed-point duty: output rounding, integrator truncation and
    // the floor of the derivative filter, plus the load-line rounding (half an
    // error LSB) through kp and through every integrator update since the load.
    // The rounding is constant, so it never reaches the difference.
    function real bound();
      return 0.5 + real'(1 << shift_max) / 1024.0 + 0.5 * kp + 0.5 * ki * real'(samples);
    endfunction
  endclass

endpackage
