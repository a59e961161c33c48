// Sense and droop path of the reference model: calibration, faulty sensors, minimum tree, stretch and cap.
class hm_dpc_sense_model;

  // SENSE
  bit [NUM_SENSORS-1:0] faulty;
  int unsigned          run[NUM_SENSORS];  // above-range run, 0 to 15
  int unsigned          min_hold[NUM_SENSORS];
  int unsigned          stage_code[NUM_SENSORS];  // first tree register, the sample of the last cycle
  bit [NUM_SENSORS-1:0] stage_valid;
  int unsigned          tree_code[2];  // later tree registers, oldest last
  bit                   tree_valid[2];
  bit                   fail_safe_q;
  bit                   fault_event_q;

  // DROOP
  bit                   stretch;
  int unsigned          left;
  int unsigned          run_stretch;
  bit                   cap;
  int unsigned          cap_left;
  int unsigned          cap_run;
  int unsigned          cap_value_q;
  bit                   emergency_event_q;
  bit                   warning_event_q;
  bit                   fail_safe_event_q;
  bit                   fail_safe_prev_q;
  longint unsigned      count[4];  // emergency, warning, fail-safe, stretch cycles

  function new();
    reset();
  endfunction

  function void reset();
    faulty = '0;
    stage_valid = '0;
    for (int s = 0; s < NUM_SENSORS; s++) begin
      run[s] = 0;
      min_hold[s] = 127;
      stage_code[s] = 0;
    end
    tree_code = '{127, 127};
    tree_valid = '{1'b0, 1'b0};
    fail_safe_q = 1'b0;
    fault_event_q = 1'b0;
    stretch = 1'b0;
    left = 0;
    run_stretch = 0;
    cap = 1'b0;
    cap_left = 0;
    cap_run = 0;
    cap_value_q = 0;
    emergency_event_q = 1'b0;
    warning_event_q = 1'b0;
    fail_safe_event_q = 1'b0;
    fail_safe_prev_q = 1'b0;
    count = '{0, 0, 0, 0};
  endfunction

  // VIEWS
  function int unsigned min_code();
    return tree_code[1];
  endfunction

  function bit min_valid();
    return tree_valid[1];
  endfunction

  // COMBINATIONAL VALUES OF THE CYCLE
  function void comb(hm_dpc_in_t in, ref hm_dpc_cycle_t c);
    c.above = '0;
    c.code_valid = '0;
    for (int s = 0; s < NUM_SENSORS; s++) begin
      int sum;
      int unsigned cal;
      bit below;
      sum = int'(in.sensor_code[s]) + c.cfg.offset[s];
      cal = (sum < 0) ? 0 : (sum > 127) ? 127 : sum;
      below = cal < c.cfg.valid_low;
      c.above[s] = !below && cal > c.cfg.valid_high;
      c.code[s] = below ? 0 : cal;
      c.code_valid[s] = !c.cfg.mask[s] && !faulty[s] && !c.above[s];
    end

    c.emergency = 1'b0;
    c.warning = 1'b0;
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if (c.code_valid[s] && c.code[s] < c.cfg.emergency) c.emergency = 1'b1;
      if (c.code_valid[s] && c.code[s] < c.cfg.warning) c.warning = 1'b1;
    end
    c.emergency &= c.cfg.droop_en;
    c.warning &= c.cfg.droop_en;
    c.fail_safe = c.cfg.droop_en && fail_safe_q;
    c.cap_trigger = c.emergency || c.warning || c.fail_safe;

    c.droop_active = cap;
    c.droop_cap = cap_value_q;

    c.irq_event[IRQ_EMERGENCY] = emergency_event_q;
    c.irq_event[IRQ_WARNING] = warning_event_q;
    c.irq_event[IRQ_FAIL_SAFE] = fail_safe_event_q;
    c.irq_event[IRQ_SENSOR_FAULT] = fault_event_q;
  endfunction

  // One hold-and-release machine, as the stretch and the cap share their rules.
  static function void hold_release(input bit en, input bit trigger, input bit clear,
                                    input int unsigned hold, input int unsigned release_count,
                                    inout bit active, inout int unsigned remaining,
                                    inout int unsigned release_run);
    int unsigned run_next;
    run_next = (trigger || !clear) ? 0 : ((release_run + 1 > 255) ? 255 : release_run + 1);
    if (!en) begin
      active = 1'b0;
      remaining = 0;
      release_run = 0;
    end else if (trigger && !active) begin
      active = 1'b1;
      remaining = ((hold > 1) ? hold : 1) - 1;
      release_run = run_next;
    end else if (trigger && active) begin
      remaining = (remaining > 0) ? remaining - 1 : 0;
      release_run = run_next;
    end else if (active && remaining > 0) begin
      remaining = remaining - 1;
      release_run = run_next;
    end else if (active && run_next < release_count) begin
      remaining = 0;
      release_run = run_next;
    end else begin
      active = 1'b0;
      remaining = 0;
      release_run = run_next;
    end
  endfunction

  static function longint unsigned counter_next(longint unsigned value, bit increment, bit clear,
                                                longint unsigned maximum);
    if (clear) return increment ? 1 : 0;
    if (increment && value < maximum) return value + 1;
    return value;
  endfunction

  // REGISTER UPDATES AT THE END OF THE CYCLE
  function void update(hm_dpc_cycle_t c);
    bit                   stretch_clear;
    bit                   cap_clear;
    bit                   stretch_next;
    bit                   cap_next;
    bit [NUM_SENSORS-1:0] faulty_next;
    bit                   none_usable;
    int unsigned          tree_min;
    bit                   tree_any;

    // Release decisions from the tree output of this cycle
    stretch_clear = min_valid() && min_code() > c.cfg.emergency_release;
    cap_clear = min_valid() && min_code() > c.cfg.warning_release;

    // Droop events and counters from the registers of this cycle
    count[0] = counter_next(count[0], emergency_event_q, c.counter_clear[CNT_EMERGENCY], 16'hFFFF);
    count[1] = counter_next(count[1], warning_event_q, c.counter_clear[CNT_WARNING], 16'hFFFF);
    count[2] = counter_next(count[2], fail_safe_event_q, c.counter_clear[CNT_FAIL_SAFE], 16'hFFFF);
    count[3] = counter_next(count[3], stretch, c.counter_clear[CNT_STRETCH], 32'hFFFFFFFF);

    // Stretch and cap
    stretch_next = stretch;
    hold_release(c.cfg.droop_en, c.emergency, stretch_clear, c.cfg.stretch_hold,
                 c.cfg.stretch_release, stretch_next, left, run_stretch);
    cap_next = cap;
    hold_release(c.cfg.droop_en, c.cap_trigger, cap_clear, c.cfg.cap_hold, c.cfg.cap_release,
                 cap_next, cap_left, cap_run);
    emergency_event_q = !stretch && stretch_next;
    warning_event_q = !cap && cap_next;
    fail_safe_event_q = c.fail_safe && !fail_safe_prev_q;
    fail_safe_prev_q = c.fail_safe;
    stretch = stretch_next;
    cap = cap_next;
    cap_value_q = c.cfg.droop_cap;

    // Faulty sensors
    faulty_next = faulty;
    for (int s = 0; s < NUM_SENSORS; s++) begin
      bit counting;
      counting = c.above[s] && !c.cfg.mask[s] && !faulty[s];
      if (c.fault_clear[s]) faulty_next[s] = 1'b0;
      if (counting && run[s] == 15) begin
        faulty_next[s] = 1'b1;
        run[s] = 0;
      end else begin
        run[s] = counting ? run[s] + 1 : 0;
      end
    end
    fault_event_q = |(faulty_next & ~faulty);

    // Fail-safe flag from the mask and faulty bits of this cycle
    none_usable = 1'b1;
    for (int s = 0; s < NUM_SENSORS; s++) if (!c.cfg.mask[s] && !faulty[s]) none_usable = 1'b0;
    fail_safe_q = none_usable;
    faulty = faulty_next;

    // Minimum hold from the first tree register
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if (c.min_hold_clear[s]) min_hold[s] = stage_valid[s] ? stage_code[s] : 127;
      else if (stage_valid[s] && stage_code[s] < min_hold[s]) min_hold[s] = stage_code[s];
    end

    // Minimum tree
    tree_min = 127;
    tree_any = 1'b0;
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if (stage_valid[s]) begin
        tree_any = 1'b1;
        if (stage_code[s] < tree_min) tree_min = stage_code[s];
      end
    end
    tree_code[1] = tree_code[0];
    tree_valid[1] = tree_valid[0];
    tree_code[0] = tree_min;
    tree_valid[0] = tree_any;
    for (int s = 0; s < NUM_SENSORS; s++) stage_code[s] = c.code[s];
    stage_valid = c.code_valid;
  endfunction

  // TELEMETRY WORDS
  function bit read_word(int unsigned addr, output bit [31:0] word);
    word = '0;
    case (addr)
      'h028: word = 32'(faulty);
      'h100: begin
        word[6:0] = 7'(min_code());
        word[8] = min_valid();
      end
      'h104, 'h108, 'h10C, 'h110:
      for (int j = 0; j < 4; j++)
        if ((addr - 'h104) + j < NUM_SENSORS) word[8*j+:7] = 7'(min_hold[(addr-'h104)+j]);
      'h180: word = 32'(count[0]);
      'h184: word = 32'(count[1]);
      'h188: word = 32'(count[2]);
      'h18C: word = 32'(count[3]);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

endclass
