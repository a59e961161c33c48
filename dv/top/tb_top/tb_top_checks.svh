// Invariant checks at the pins of hm_top, included in tb_top.

// FAULT SAFETY
// A stage fault line or a voltage sample outside OV or UV, sampled at edge E
// with its source enabled, leaves every phase low or tri-stated from the cycle
// that edge E+2 starts, at the pins and through the delay-line model.
bit check_fault_safety = 1'b1;
int fault_due;  // cycles until the pins must be safe, -1 when none is pending
int fault_safety_errors;
int strobe_errors;

initial begin
  fault_due = -1;
  fault_safety_errors = 0;
  strobe_errors = 0;
end

function automatic bit fault_sampled(hm_in_t in);
  int v;
  bit [5:0] enables;
  enables = model.s.fault_en;
  if (!in.rst_n || !model.s.reset_sync2) return 1'b0;
  if (enables[3] && in.stage_fault != 0) return 1'b1;
  if (in.vadc_valid) begin
    v = int'(model.s.vadc_center) + 2 * int'(signed'(in.vadc_data));
    if (enables[0] && v > int'(model.s.ov_thr)) return 1'b1;
    if (enables[1] && v < int'(model.s.uv_thr)) return 1'b1;
  end
  return 1'b0;
endfunction

// Runs on the falling edge after the model compare, before the model step.
task automatic check_pins_safe();
  if (!check_fault_safety || !rst_n) begin
    fault_due = -1;
    return;
  end
  if (fault_due == 0) begin
    if ((phase_en & phase_pwm) != 0) begin
      fault_safety_errors++;
      tb_error($sformatf(
               "cycle %0d: phases %h still driven high two edges after a fault",
               cycle_count,
               phase_en & phase_pwm
               ));
    end
  end
  if (fault_due >= 0) fault_due--;
  if (fault_sampled(model_in) && fault_due < 0) fault_due = 2;
endtask

// While the pins are in a fault state, no phase is driven high.
task automatic check_latched_safe();
  if (!rst_n || !model.s.reset_sync2) return;
  if (model.s.pin_fault_state && (phase_en & phase_pwm) != 0) begin
    fault_safety_errors++;
    tb_error($sformatf("cycle %0d: phase driven high while a fault is latched", cycle_count));
  end
endtask

// DESIGNATION
// A strobe on the port in cycle c was decided in cycle c-1, whose edge phase is
// the designated phase D of cycle c or, at k = 0 with four or more phases, the
// head of that window (the active phase after D). A strobe may also name the
// tail, the designated phase of the window before, at k = N-1. A window can
// hold two strobes or none, but a phase takes at most one strobe between two
// of its rises, and never one with code 0.
bit [15:0] strobed_since_rise;
bit [15:0] strobe_pwm_previous;
int unsigned tail_strobes;  // strobes of a tail in the window after its own
int unsigned tail_strobes_wrapped;  // the same in window 0, for the tail of the last window

initial begin
  strobed_since_rise = '0;
  strobe_pwm_previous = '0;
  tail_strobes = 0;
  tail_strobes_wrapped = 0;
end

task automatic check_strobe();
  hm_time_t now;
  int unsigned tail;
  int unsigned head;
  bit names_tail;
  bit names_edge;
  now  = hm_time(model.s.cycle, model.s.slot, model.s.nph);
  tail = (now.designated + NumPhases - now.window_slots) % NumPhases;
  head = (now.designated + now.window_slots) % NumPhases;
  if (!rst_n) begin
    strobed_since_rise  = '0;
    strobe_pwm_previous = '0;
    return;
  end
  strobed_since_rise &= ~(phase_pwm & ~strobe_pwm_previous);
  strobe_pwm_previous = phase_pwm;
  if (fine_strobe !== 1'b1) return;
  names_edge = fine_phase == now.designated || (now.window_slots <= 4 && fine_phase == head);
  names_tail = !names_edge && fine_phase == tail;
  if (!names_edge && !names_tail) begin
    strobe_errors++;
    tb_error($sformatf(
             "cycle %0d: strobe for phase %0d in the window of phase %0d",
             cycle_count,
             fine_phase,
             now.designated
             ));
  end
  if (fine_code == 0) begin
    strobe_errors++;
    tb_error($sformatf("cycle %0d: strobe with code 0", cycle_count));
  end
  if (names_tail) begin
    tail_strobes++;
    if (now.slot < now.window_slots) tail_strobes_wrapped++;
  end
  if (strobed_since_rise[fine_phase]) begin
    strobe_errors++;
    tb_error($sformatf(
             "cycle %0d: second strobe for phase %0d in one pulse", cycle_count, fine_phase));
  end
  strobed_since_rise[fine_phase] = 1'b1;
endtask

// PULSE TIMING THROUGH THE DELAY LINE
// Widths in fine steps from the pins and the codes the line would spend. The
// pins of cycle c carry the decision of cycle c-2, which takes the limits of
// that cycle, so an edge in the first two cycles after an apply is held to
// the old limits.
bit check_timing = 1'b1;
int unsigned limit_history[2][3];  // min_on, min_off and max_on one and two cycles back
bit [15:0] pin_high_previous;
bit [15:0] pwm_previous;
bit [15:0] code_loaded;
int unsigned code_value[16];
longint rise_fine[16];
longint fall_fine[16];
bit [15:0] have_fall;
bit [15:0] exempt_pulse;
int timing_errors;
longint on_fine_total[16];
int unsigned max_on_at_rise[16];

initial begin
  pin_high_previous = '0;
  pwm_previous = '0;
  code_loaded = '0;
  have_fall = '0;
  exempt_pulse = '0;
  timing_errors = 0;
  limit_history = '{default: 0};
  foreach (code_value[q]) begin
    code_value[q] = 0;
    rise_fine[q] = 0;
    fall_fine[q] = 0;
    on_fine_total[q] = 0;
  end
end

task automatic check_timing_cycle();
  bit [15:0] high;
  longint    now_fine;
  longint    width;
  int unsigned min_on;
  int unsigned min_off;
  int unsigned max_on;
  int unsigned limit_on;
  if (!rst_n) begin
    pin_high_previous = '0;
    pwm_previous = '0;
    code_loaded = '0;
    have_fall = '0;
    limit_history[0] = '{model.s.min_on, model.s.min_off, model.s.max_on};
    limit_history[1] = limit_history[0];
    return;
  end
  high = phase_en & phase_pwm;
  now_fine = longint'(cycle_count) * 32;
  min_on = limit_history[1][0];
  min_off = limit_history[1][1];
  max_on = limit_history[1][2];
  // A maximum on-time below the minimum on-time wins
  if (max_on < min_on) min_on = max_on;
  limit_history[1] = limit_history[0];
  limit_history[0] = '{model.s.min_on, model.s.min_off, model.s.max_on};
  for (int q = 0; q < 16; q++) begin
    // Protection or a stopped loop excuses the pulse that it ends
    if (model.s.hold[q] || !model.s.ctrl_en || !phase_en[q]) exempt_pulse[q] = 1'b1;
    if (high[q] && !pin_high_previous[q]) begin
      if (have_fall[q] && check_timing && now_fine - fall_fine[q] < min_off * 32) begin
        timing_errors++;
        tb_error($sformatf(
                 "cycle %0d: phase %0d off for %0d fine steps, minimum %0d",
                 cycle_count,
                 q,
                 now_fine - fall_fine[q],
                 min_off * 32
                 ));
      end
      rise_fine[q] = now_fine;
      max_on_at_rise[q] = max_on;
      exempt_pulse[q] = 1'b0;
    end
    if (!high[q] && pin_high_previous[q]) begin
      fall_fine[q] = now_fine;
      // Any fall of phase_pwm_o spends the code, and a tri-stated phase is not retarded
      if (pwm_previous[q] && !phase_pwm[q] && code_loaded[q]) begin
        if (phase_en[q]) fall_fine[q] = now_fine + code_value[q];
        code_loaded[q] = 1'b0;
      end
      have_fall[q] = 1'b1;
      width = fall_fine[q] - rise_fine[q];
      on_fine_total[q] += width;
      if (check_timing && !exempt_pulse[q] && width < longint'(min_on) * 32 && min_on > 0) begin
        timing_errors++;
        tb_error($sformatf(
                 "cycle %0d: phase %0d on for %0d fine steps, minimum %0d",
                 cycle_count,
                 q,
                 width,
                 min_on * 32
                 ));
      end
      // A limit lowered by an apply while the phase is high binds from its copy on
      limit_on = (max_on_at_rise[q] > max_on) ? max_on_at_rise[q] : max_on;
      if (check_timing && limit_on < 512 && width > longint'(limit_on) * 32) begin
        timing_errors++;
        tb_error($sformatf(
                 "cycle %0d: phase %0d on for %0d fine steps, maximum %0d",
                 cycle_count,
                 q,
                 width,
                 limit_on * 32
                 ));
      end
    end else if (pwm_previous[q] && !phase_pwm[q] && code_loaded[q]) begin
      code_loaded[q] = 1'b0;
    end
  end
  // A strobe in this cycle loads a code for a later fall
  if (fine_strobe === 1'b1) begin
    code_loaded[fine_phase] = 1'b1;
    code_value[fine_phase]  = fine_code;
  end
  pin_high_previous = high;
  pwm_previous = phase_pwm;
endtask

// HIGH-PHASE COUNT
// The pins of cycle c carry the phase states decided in cycle c-2, so the
// count of phases driven high must be k or k+1 for the command that hm_lsb
// held there. The decision is left out when the loop is stopped or waits for
// its first window start, when a boost is in force, and where its limits leave
// no legal count. Protection or a stop in the cycles after the decision also
// leaves the pins out.
int unsigned count_k[3];  // newest first, one entry per decision cycle
bit count_excused[3];
bit count_stopped[3];
int unsigned count_checked;
int count_errors;

initial begin
  count_checked = 0;
  count_errors  = 0;
  foreach (count_k[i]) begin
    count_k[i] = 0;
    count_excused[i] = 1'b1;
    count_stopped[i] = 1'b1;
  end
  check_count_on = !$test$plusargs("invariants_only");
end

bit check_count_on;  // off with the scoreboard under +invariants_only

// Whether the limits of the decision in the current cycle leave no legal
// count. A phase must stay high inside its minimum on-time below the maximum
// on-time. A high phase can stay high without a maximum on-time cut or a fall
// committed for the next cycle, and a low one, E included, can rise once its
// off time meets min_off and, in the last window before an armed shed, when it
// stays in the active set.
function automatic bit count_limits_excuse(int unsigned k);
  hm_time_t next;
  bit [15:0] active;
  bit [15:0] leaving;
  bit [15:0] committed;
  int unsigned on1;
  int unsigned off;
  int unsigned must_stay;
  int unsigned can_be_high;
  bit cut;
  next = model.time_ahead(model.s, 1);
  active = hm_active(model.nph_ahead(model.s, 1));
  leaving = '0;
  if (model.s.apply_armed && model.s.pend_nph < model.s.nph && !next.period_start)
    leaving = active & ~hm_active(model.s.pend_nph);
  committed = '0;
  if (model.s.extended && model.s.extended_left <= 1) committed[model.s.extended_phase] = 1'b1;

  must_stay = 0;
  can_be_high = 0;
  for (int q = 0; q < 16; q++) begin
    if (!active[q]) continue;
    on1 = model.s.on_timer[q] + 1;
    cut = model.s.max_on < 512 && on1 >= model.s.max_on;
    if (model.s.pwm[q]) begin
      if (on1 < model.s.min_on && !cut) must_stay++;
      if (!cut && !committed[q]) can_be_high++;
    end else begin
      off = model.s.off_delay[q] ? 0 : (model.s.off_timer[q] >= 31) ? 31 : model.s.off_timer[q] + 1;
      if (off >= model.s.min_off && !leaving[q]) can_be_high++;
    end
  end
  return must_stay > k + 1 || can_be_high < k;
endfunction

task automatic check_count();
  int unsigned high;
  bit          in_logic;
  bit          run;
  bit          boost_on;
  bit          waiting;
  bit          pins_exempt;
  in_logic = rst_n && model.s.reset_sync2;
  run = in_logic && model.run_of(model.s);
  boost_on = model.s.boost && !model.s.boost_ignore && !model.s.start_wait;
  waiting = model.s.start_wait && !model.time_ahead(model.s, 1).window_start;

  for (int i = 2; i > 0; i--) begin
    count_k[i] = count_k[i-1];
    count_excused[i] = count_excused[i-1];
    count_stopped[i] = count_stopped[i-1];
  end
  count_k[0] = model.s.lsb_k;
  count_stopped[0] = !run;
  count_excused[0] = !run || waiting || boost_on;
  if (!count_excused[0]) count_excused[0] = count_limits_excuse(count_k[0]);
  if (!check_count_on) return;

  pins_exempt = !in_logic || model.s.hold != 0 || model.s.pin_fault_state;
  if (count_excused[2] || count_stopped[1] || pins_exempt) return;
  high = $countones(phase_en & phase_pwm);
  count_checked++;
  if (high != count_k[2] && high != count_k[2] + 1) begin
    count_errors++;
    if (count_errors <= 10)
      tb_error($sformatf(
               "cycle %0d: %0d phases high, the command held two cycles earlier has k = %0d",
               cycle_count,
               high,
               count_k[2]
               ));
  end
endtask

// SENSE AND OVERCURRENT FAULT TIMING
// The testbench counts missing voltage slots, current sample ages and
// truncated periods itself, from the port values. Register settings, the time
// base and the run state are read from the model's registers. A VMISS or
// ISTALE level in cycle c, or an overcurrent count at its limit in cycle c,
// with its source enabled, leaves every phase safe in cycle c+1. An
// overcurrent sample shown to protection in cycle v is therefore safe in v+2.
typedef struct {
  bit          valid;
  int unsigned phase;
  int unsigned raw;
  int          current;
} tb_isample_t;

int unsigned vadc_spacing;  // cycles since the last accepted voltage sample, up to a slot
int unsigned miss_count;
bit miss_level;
int unsigned sample_age[16];
bit stale_level;
int unsigned trunc_count[16];
bit [15:0] trunc_seen;
bit trunc_live;
tb_isample_t iadc_stage[3];  // registered, calibrated, shown to protection
bit sense_due;
int sense_errors;
int unsigned sense_checked;  // cycles in which the rule above applied

function automatic void clear_sense_tracker();
  vadc_spacing = SlotCycles;
  miss_count = 0;
  miss_level = 1'b0;
  stale_level = 1'b0;
  trunc_seen = '0;
  trunc_live = 1'b0;
  sense_due = 1'b0;
  foreach (sample_age[q]) begin
    sample_age[q]  = 0;
    trunc_count[q] = 0;
  end
  foreach (iadc_stage[i]) iadc_stage[i] = '{default: 0};
endfunction

initial begin
  clear_sense_tracker();
  sense_errors  = 0;
  sense_checked = 0;
end

task automatic check_sense_faults();
  bit                 run;
  bit          [15:0] active;
  bit                 slot_start;
  bit                 period_start;
  bit                 accepted;
  bit                 written;
  bit                 over;
  int unsigned        limit;
  int                 difference;
  tb_isample_t        shown;

  // Pins of this cycle
  if (sense_due) sense_checked++;
  if (sense_due && (phase_en & phase_pwm) != 0) begin
    sense_errors++;
    tb_error($sformatf(
             "cycle %0d: phases %h driven high a cycle after a sense or overcurrent fault",
             cycle_count,
             phase_en & phase_pwm
             ));
  end
  if (!rst_n || !model.s.reset_sync2) begin
    clear_sense_tracker();
    return;
  end
  sense_due = (model.s.fault_en[4] && miss_level) || (model.s.fault_en[5] && stale_level) ||
      (model.s.fault_en[2] && trunc_live);

  run = model.run_of(model.s);
  active = hm_active(model.s.nph);
  slot_start = model.s.cycle == 0;
  period_start = slot_start && model.s.slot == 0;

  // Missing voltage samples
  accepted = model_in.vadc_valid && vadc_spacing >= SlotCycles;
  if (accepted) vadc_spacing = 1;
  else if (vadc_spacing < SlotCycles) vadc_spacing++;
  if (!run || accepted) miss_count = 0;
  else if (slot_start && miss_count < 511) miss_count++;
  miss_level = run && model.s.vmiss_slots != 0 && miss_count > model.s.vmiss_slots;

  // Overcurrent on the sample shown to protection in this cycle
  shown = iadc_stage[2];
  limit = (model.s.oc_periods == 0) ? 1 : model.s.oc_periods;
  trunc_live = 1'b0;
  for (int q = 0; q < 16; q++) begin
    over = run && shown.valid && shown.phase == q && active[q] &&
        shown.current > int'(model.s.oc_thr);
    if (!run || !active[q]) begin
      trunc_count[q] = 0;
      trunc_seen[q]  = 1'b0;
    end else if (period_start) begin
      trunc_count[q] = trunc_seen[q] ? trunc_count[q] + over : over;
      trunc_seen[q]  = over;
    end else if (over && !trunc_seen[q]) begin
      trunc_count[q]++;
      trunc_seen[q] = 1'b1;
    end
    if (trunc_count[q] > 255) trunc_count[q] = 255;
    if (trunc_count[q] >= limit) trunc_live = 1'b1;
  end

  // Current samples: written at the edge two after the input edge when the
  // phase is active, with the calibration in force one cycle after the input
  written = iadc_stage[1].valid && active[iadc_stage[1].phase];
  iadc_stage[2] = iadc_stage[1];
  iadc_stage[2].valid = written;
  iadc_stage[1] = iadc_stage[0];
  if (iadc_stage[1].valid) begin
    difference = int'(iadc_stage[1].raw) - int'(model.s.cal_offset[iadc_stage[1].phase]);
    iadc_stage[1].current = (difference * int'(model.s.cal_gain[iadc_stage[1].phase])) >>> 8;
  end
  iadc_stage[0].valid = model_in.iadc_valid;
  iadc_stage[0].phase = model_in.iadc_phase;
  iadc_stage[0].raw = model_in.iadc_data;
  iadc_stage[0].current = 0;

  // Stale current
  stale_level = 1'b0;
  for (int q = 0; q < 16; q++) begin
    if (!run || !active[q]) sample_age[q] = 0;
    else if (written && iadc_stage[2].phase == q) sample_age[q] = 0;
    else if (period_start && sample_age[q] < 3) sample_age[q]++;
    if (run && active[q] && sample_age[q] == 3) stale_level = 1'b1;
  end
endtask

// HIGH-PHASE COUNT FROM THE EXPECTED COMMAND
// In manual mode the command follows from MANUAL_DUTY alone: the duty clipped
// to the duty limit and requantized, so the 14-bit command is the duty over 16
// rounded either way. Once the duty and the settings in force have been
// steady for a period and a slot, every runt carry has been paid, and the count
// of phases driven high must be k or k+1 for one of the two commands. Faults,
// overcurrent holds, boost and a pending apply are left out.
localparam int unsigned CommandSettleCycles = PeriodCycles + SlotCycles;

bit check_command_on = 1'b1;
bit [17:0] manual_written;
longint command_stable_from;
int unsigned command_key_previous[7];
int command_errors;
int unsigned command_checked;

initial begin
  manual_written = '0;
  command_stable_from = 0;
  command_errors = 0;
  command_checked = 0;
  foreach (command_key_previous[i]) command_key_previous[i] = 0;
end

task automatic check_command_count();
  bit [31:0] lanes;
  int unsigned key[7];
  int unsigned duty18;
  int unsigned limit14;
  int unsigned low;
  int unsigned high;
  int unsigned depth;
  int unsigned count;

  if (!rst_n || !model.s.reset_sync2) begin
    manual_written = '0;
    command_stable_from = cycle_count;
    return;
  end

  // MANUAL_DUTY as written, from the bus
  if (model_in.psel && model_in.penable && apb.pready === 1'b1 && apb.pslverr !== 1'b1 &&
      model_in.pwrite && (model_in.paddr & 12'hFFC) == ADDR_MANUAL_DUTY) begin
    for (int b = 0; b < 4; b++) lanes[8*b+:8] = model_in.pstrb[b] ? 8'hFF : 8'h00;
    manual_written = 18'(({14'b0, manual_written} & ~lanes) | (model_in.pwdata & lanes));
  end

  key[0] = manual_written;
  key[1] = model.s.nph;
  key[2] = model.s.min_on;
  key[3] = model.s.min_off;
  key[4] = model.s.max_on;
  key[5] = {model.s.ctrl_manual, model.run_of(model.s), model.s.apply_armed};
  key[6] = (model.s.pin_fault_state || model.s.hold != 0 || model.s.boost) ? 1 : 0;
  if (key != command_key_previous || key[6] != 0 || model.s.apply_armed || !model.s.ctrl_manual ||
      !model.run_of(
          model.s
      ))
    command_stable_from = cycle_count;
  command_key_previous = key;
  if (!check_command_on || cycle_count < command_stable_from + CommandSettleCycles) return;

  limit14 = hm_duty_limit(model.s.max_on, model.s.min_off) >> 4;
  duty18 = (manual_written > limit14 * 16) ? limit14 * 16 : manual_written;
  low = duty18 >> 4;
  high = (duty18 + 15) >> 4;
  if (high > limit14) high = limit14;
  depth = 4 - model.s.nph;
  low   = low >> (10 + depth);
  high  = high >> (10 + depth);
  count = $countones(phase_en & phase_pwm);
  command_checked++;
  if (count < low || count > high + 1) begin
    command_errors++;
    tb_error($sformatf(
             "cycle %0d: %0d phases high with a manual duty of %0d, k from %0d to %0d",
             cycle_count,
             count,
             manual_written,
             low,
             high
             ));
  end
endtask

// PULSES AGAINST THE COMMAND AT THE FALL DECISION
// While the audit runs, every pulse through the delay-line model must last the
// command that hm_lsb held in the cycle of its fall decision, within one fine
// step, or be a clip, and every active phase pulses once a rotation. Trims are
// either zero or held at their limits (audit_trim), and every command lies well
// above the minimum pulse and below the maximum on-time, so the expected
// on-time is the command plus the phase's trim. The command is
// followed from the stimulus alone: a MANUAL_DUTY write whose access cycle is
// in slot n reaches the hm_lsb registers in cycle 6 of slot n+1, and an
// accepted voltage sample in cycle v reaches them in cycle v+7 when the loop
// runs on the proportional term alone (see the walk tests).
typedef struct {
  longint from;        // first decision cycle that sees the command
  int unsigned  duty;
} command_change_t;

bit command_follow_on;
bit command_from_samples;
int unsigned command_sample_base;  // command for a voltage sample of 0
longint command_sample_accepted;
command_change_t command_changes[$];

bit audit_on;
int audit_trim[16];
bit audit_origin_set;
longint audit_origin;  // a period start of the time base, in cycle_count
int unsigned audit_pulses;
int unsigned audit_mismatches;
int unsigned audit_rotation_errors;
longint audit_frame[16];
int unsigned audit_frame_pulses[16];
bit [15:0] audit_seen;

initial begin
  command_follow_on = 1'b0;
  command_from_samples = 1'b0;
  audit_on = 1'b0;
  foreach (audit_trim[q]) audit_trim[q] = 0;
end

function automatic void follow_command(int unsigned duty, longint from);
  command_change_t change;
  change.from = from;
  change.duty = duty;
  command_changes.push_back(change);
  while (command_changes.size() > 1 && command_changes[1].from + 64 <= longint'(cycle_count))
  void'(command_changes.pop_front());
endfunction

function automatic int unsigned command_at(longint decision);
  for (int i = command_changes.size() - 1; i >= 0; i--)
  if (command_changes[i].from <= decision) return command_changes[i].duty;
  tb_error($sformatf("cycle %0d: no command known for decision cycle %0d", cycle_count, decision));
  return 0;
endfunction

function automatic void start_pulse_audit();
  audit_on = 1'b1;
  audit_origin_set = 1'b0;
  audit_pulses = 0;
  audit_mismatches = 0;
  audit_rotation_errors = 0;
  audit_seen = '0;
endfunction

// Floor of a / 512 for either sign
function automatic longint period_index(longint a);
  return (a >= 0) ? a / PeriodCycles : -((-a + PeriodCycles - 1) / PeriodCycles);
endfunction

task automatic check_pulses();
  int unsigned        depth;
  int unsigned        window;
  int unsigned        position;
  int unsigned        fall_position;
  longint             fall;
  longint             decision;
  longint             frame;
  longint             width;
  longint             expected;
  int unsigned        duty;
  int unsigned        offset;
  bit          [15:0] active;

  if (!command_follow_on) return;
  position = model.s.slot * SlotCycles + model.s.cycle;

  // Commands entering the modulator
  if (!command_from_samples && model_in.psel && model_in.penable && apb.pready === 1'b1 &&
      apb.pslverr !== 1'b1 && model_in.pwrite && (model_in.paddr & 12'hFFC) == ADDR_MANUAL_DUTY)
    follow_command(int'(model_in.pwdata[17:0]) >> 4,
                   longint'(cycle_count) + SlotCycles - model.s.cycle + 6);
  if (command_from_samples && model_in.vadc_valid &&
      longint'(cycle_count) - command_sample_accepted >= SlotCycles) begin
    command_sample_accepted = cycle_count;
    follow_command(int'(command_sample_base) - int'(signed'(model_in.vadc_data)),
                   longint'(cycle_count) + 7);
  end
  if (!audit_on) return;

  // The delay line shows the pins of the cycle before, which carry the phase
  // states of pwm_o two cycles back. A fall is decided one cycle before it
  // reaches pwm_o, or two for an extended fall with x = 0, which reaches it
  // at a window start. A fall there is checked against both commands.
  depth  = 4 - model.s.nph;
  window = SlotCycles << depth;
  active = hm_active(model.s.nph);
  fall   = longint'(cycle_count) - 2;
  if (!audit_origin_set) audit_origin = longint'(cycle_count) - position;
  audit_origin_set = 1'b1;
  fall_position = (position + PeriodCycles - 2) % PeriodCycles;
  for (int q = 0; q < 16; q++) begin
    if (!line_fall[q] || !active[q]) continue;
    decision = fall - 1;
    duty = command_at(decision);
    width = longint'(line_fall_time[q]) - longint'(line_rise_time[q]);
    audit_pulses++;
    expected = longint'(duty) + audit_trim[q];
    if (fall_position % window == 0 && (width > expected + 1 || width < expected - 1)) begin
      decision = fall - 2;
      duty = command_at(decision);
      expected = longint'(duty) + audit_trim[q];
    end
    if (width > expected + 1 || width < expected - 1) begin
      audit_mismatches++;
      if (audit_mismatches <= 10)
        $display(
            "cycle %0d: phase %0d on for %0d fine steps, command %0d and trim %0d at its fall decision",
            cycle_count,
            q,
            width,
            duty,
            audit_trim[q]
        );
    end

    // Phase p's rotation starts with the window two after its own, or its own
    // at two phases and the period at one (modulator notes, Invariants checked)
    if (depth <= 2) offset = ((q + (2 << depth)) * SlotCycles) % PeriodCycles;
    else if (depth == 3) offset = q * SlotCycles;
    else offset = 0;
    frame  = period_index(fall - audit_origin - offset);
    if (!audit_seen[q] || frame != audit_frame[q]) begin
      if (audit_seen[q] && frame != audit_frame[q] + 1) begin
        audit_rotation_errors++;
        tb_error($sformatf(
                 "cycle %0d: phase %0d did not pulse in %0d rotations",
                 cycle_count,
                 q,
                 frame - audit_frame[q] - 1
                 ));
      end
      audit_seen[q] = 1'b1;
      audit_frame[q] = frame;
      audit_frame_pulses[q] = 0;
    end
    audit_frame_pulses[q]++;
    if ($test$plusargs("audit_trace"))
      $display(
          "audit: cycle %0d phase %0d width %0d command %0d decision %0d frame %0d pulses %0d",
          cycle_count,
          q,
          width,
          duty,
          decision,
          frame,
          audit_frame_pulses[q]
      );
    if (audit_frame_pulses[q] == 2) begin
      audit_rotation_errors++;
      tb_error($sformatf("cycle %0d: phase %0d pulsed twice in one rotation", cycle_count, q));
    end
  end
endtask

// Ends the audit. Every pulse off its command must be a clip, so CNT_CLIP
// must have counted at least as many since the audit started.
task automatic finish_pulse_audit(input int unsigned clips_before, input string what);
  logic [31:0] clips;
  bit   [15:0] active;
  audit_on = 1'b0;
  active   = hm_active(model.s.nph);
  reg_read(ADDR_CNT_CLIP, clips);
  $display("%s: %0d pulses, %0d off the command at their fall decision, %0d clips counted", what,
           audit_pulses, audit_mismatches, clips - clips_before);
  if (audit_mismatches > clips - clips_before)
    tb_error($sformatf(
             "%s: %0d pulses off the command at their fall decision, %0d clips counted",
             what,
             audit_mismatches,
             clips - clips_before
             ));
  if ((audit_seen & active) != active)
    tb_error($sformatf("%s: phases %h never pulsed", what, active & ~audit_seen));
  if (audit_rotation_errors != 0)
    tb_error($sformatf("%s: %0d rotations without exactly one pulse", what, audit_rotation_errors));
endtask

// RUNS AT THE MAXIMUM ON-TIME
// Pulses, counts and period totals of a run whose command is held at or near
// the duty limit that MAX_ON sets, from the pins through the delay-line model.
// Times are in cycles of the time base: the pins of cycle c show pwm_o of
// cycle c-1, and a fall seen by the line in cycle c is the first low cycle
// c-2 of pwm_o. From limit_cut_from on, a phase cut at MAX_ON before its own
// window (a pulse of exactly MAX_ON that falls at a rotation distance from 1
// to N - 2 from the designated phase) may not fall again in the same
// rotation nor rise again before its own window has ended, and no pulse may
// exceed MAX_ON. From limit_from on, which is a period start, every period
// total is compared with limit_total, exactly or as an upper bound, and with
// limit_count the count must be k or k + 1 in every cycle. With limit_exact
// every pulse must also last limit_pulse, the fall time T of the command at
// zero trim, and every active phase must fall exactly once in each of its
// rotations. A rotation of phase p starts with the window two after its own
// (modulator notes, Invariants checked).
//
// The rise is checked as well as the fall, because a second pulse that ends
// with code 31 at the end of the rotation reaches the line in the first
// cycle of the next one.
bit limit_audit_on;
bit limit_on_model;  // audit the model's pins and line instead of the block's
bit limit_exact;
bit limit_count;
bit limit_total_exact;
int unsigned limit_k;
int unsigned limit_max_on;
longint limit_pulse;
longint limit_cut_width;  // MAX_ON in fine steps
longint limit_total;
longint limit_cut_from;
longint limit_from;
longint limit_origin;  // a period start of the time base, in cycle_count
longint limit_period_start;  // first cycle of the period whose total is being summed
longint limit_sum_start;
bit limit_sum_open;
longint limit_last_fall_frame[16];
bit [15:0] limit_fell;
longint limit_cut_frame[16];
bit [15:0] limit_cut_seen;
bit [15:0] limit_high_before;
int unsigned limit_periods;
int unsigned limit_period_errors;
int unsigned limit_pulses;
int unsigned limit_pulse_errors;
int unsigned limit_wide;
int unsigned limit_cuts;
int unsigned limit_second_after_cut;
int unsigned limit_rotation_errors;
int unsigned limit_count_errors;
int unsigned limit_count_cycles;
longint limit_total_low;
longint limit_total_high;
longint limit_pulse_low;
longint limit_pulse_high;

function automatic void start_limit_audit(
    input int unsigned k, input int unsigned max_on, input longint pulse, input longint total,
    input bit total_exact, input bit exact, input bit count, input longint cut_from,
    input longint from);
  limit_audit_on = 1'b1;
  limit_count = count;
  limit_high_before = limit_on_model ? (model_out.pwm & model_out.en) : (phase_en & phase_pwm);
  limit_k = k;
  limit_max_on = max_on;
  limit_cut_width = longint'(max_on) * 32;
  limit_pulse = pulse;
  limit_total = total;
  limit_total_exact = total_exact;
  limit_exact = exact;
  limit_cut_from = cut_from;
  limit_from = from;
  limit_origin = longint'(cycle_count) - (model.s.slot * SlotCycles + model.s.cycle);
  limit_sum_open = 1'b0;
  limit_fell = '0;
  limit_cut_seen = '0;
  limit_periods = 0;
  limit_period_errors = 0;
  limit_pulses = 0;
  limit_pulse_errors = 0;
  limit_wide = 0;
  limit_cuts = 0;
  limit_second_after_cut = 0;
  limit_rotation_errors = 0;
  limit_count_errors = 0;
  limit_count_cycles = 0;
  limit_total_low = 0;
  limit_total_high = 0;
  limit_pulse_low = 0;
  limit_pulse_high = 0;
endfunction

function automatic longint limit_floor_div(longint a, longint b);
  return (a >= 0) ? a / b : -((-a + b - 1) / b);
endfunction

task automatic check_limit_run();
  bit          [15:0] high;
  bit          [15:0] fall;
  bit          [15:0] active;
  int unsigned        depth;
  int unsigned        n;
  int unsigned        designated;
  int unsigned        distance;
  longint             now;
  longint             fall_cycle;
  longint             offset;
  longint             frame;
  longint             width;
  longint             total;
  longint             start;
  longint             own_end;
  if (!limit_audit_on) return;
  depth  = 4 - model.s.nph;
  n      = NumPhases >> depth;
  active = hm_active(model.s.nph);
  now    = longint'(cycle_count);
  high   = limit_on_model ? (model_out.pwm & model_out.en) : (phase_en & phase_pwm);
  fall   = limit_on_model ? model_line_fall : line_fall;

  // Count of the pins of this cycle, pwm_o of the cycle before
  if (limit_count && now - 1 >= limit_from) begin
    limit_count_cycles++;
    if ($countones(high) < limit_k || $countones(high) > limit_k + 1) begin
      limit_count_errors++;
      if (limit_count_errors <= 5)
        tb_error($sformatf(
                 "cycle %0d: %0d phases driven high at k = %0d", now, $countones(high), limit_k));
    end
  end

  // Period totals. The line has taken the pins up to the cycle before, so a
  // read in cycle 1 of a period closes the period before it on pwm_o.
  if ((now - limit_origin) % PeriodCycles == 1) begin
    total = 0;
    for (int q = 0; q < 16; q++)
    if (active[q]) total += limit_on_model ? model_line_on_total[q] : line_on_total[q];
    if (limit_sum_open) begin
      start = limit_period_start;
      limit_periods++;
      if (limit_periods == 1 || total - limit_sum_start < limit_total_low)
        limit_total_low = total - limit_sum_start;
      if (limit_periods == 1 || total - limit_sum_start > limit_total_high)
        limit_total_high = total - limit_sum_start;
      if ((limit_total_exact && total - limit_sum_start != limit_total) ||
          (!limit_total_exact && total - limit_sum_start > limit_total)) begin
        limit_period_errors++;
        if (limit_period_errors <= 5)
          tb_error($sformatf(
                   "period from cycle %0d: %0d fine steps, %s %0d",
                   start,
                   total - limit_sum_start,
                   limit_total_exact ? "expected" : "at most",
                   limit_total
                   ));
      end
    end
    limit_period_start = now - 1;
    limit_sum_start = total;
    limit_sum_open = now - 1 >= limit_from;
  end

  // Pulses that end in this cycle of the line
  fall_cycle = now - 2;
  designated = ((fall_cycle - limit_origin -
                 limit_floor_div(fall_cycle - limit_origin, PeriodCycles) * PeriodCycles) /
                SlotCycles >> depth) << depth;
  for (int q = 0; q < 16; q++) begin
    if (!fall[q] || !active[q] || fall_cycle < limit_cut_from) continue;
    width = limit_on_model ? longint'(model_line_fall_time[q]) - longint'(model_line_rise_time[q]) :
        longint'(line_fall_time[q]) - longint'(line_rise_time[q]);
    offset = ((q + (2 << depth)) * SlotCycles) % PeriodCycles;
    frame = limit_floor_div(fall_cycle - limit_origin - offset, PeriodCycles);
    distance = ((q + NumPhases - designated) % NumPhases) >> depth;
    if ($test$plusargs("limit_trace"))
      $display(
          "limit: cycle %0d phase %0d width %0d distance %0d rotation %0d",
          fall_cycle,
          q,
          width,
          distance,
          frame
      );

    if (limit_max_on < 512 && width > limit_cut_width) begin
      limit_wide++;
      tb_error($sformatf(
               "cycle %0d: phase %0d on for %0d fine steps, above MAX_ON %0d",
               fall_cycle,
               q,
               width,
               limit_cut_width
               ));
    end
    if (limit_cut_seen[q] && limit_cut_frame[q] == frame) begin
      limit_second_after_cut++;
      tb_error($sformatf(
               "cycle %0d: phase %0d falls again in the rotation in which it was cut at MAX_ON before its own window",
               fall_cycle,
               q
               ));
    end
    if (width == limit_cut_width && distance >= 1 && distance + 2 <= n) begin
      limit_cuts++;
      limit_cut_seen[q]  = 1'b1;
      limit_cut_frame[q] = frame;
    end

    if (fall_cycle < limit_from) begin
      limit_fell[q] = 1'b1;
      limit_last_fall_frame[q] = frame;
      continue;
    end
    limit_pulses++;
    if (limit_pulses == 1 || width < limit_pulse_low) limit_pulse_low = width;
    if (limit_pulses == 1 || width > limit_pulse_high) limit_pulse_high = width;
    if (limit_exact && width != limit_pulse) begin
      limit_pulse_errors++;
      if (limit_pulse_errors <= 5)
        tb_error($sformatf(
                 "cycle %0d: phase %0d on for %0d fine steps, expected %0d",
                 fall_cycle,
                 q,
                 width,
                 limit_pulse
                 ));
    end

    // One fall in every rotation that starts from limit_from on
    if (limit_exact && limit_fell[q]) begin
      if (frame == limit_last_fall_frame[q] &&
          limit_origin + offset + frame * PeriodCycles >= limit_from) begin
        limit_rotation_errors++;
        tb_error($sformatf("cycle %0d: phase %0d falls twice in one rotation", fall_cycle, q));
      end
      if (frame > limit_last_fall_frame[q] + 1 &&
          limit_origin + offset + frame * PeriodCycles - PeriodCycles >= limit_from) begin
        limit_rotation_errors++;
        tb_error($sformatf("cycle %0d: phase %0d did not fall in the rotation before", fall_cycle, q
                 ));
      end
    end
    limit_fell[q] = 1'b1;
    limit_last_fall_frame[q] = frame;
  end

  // Rises of pwm_o in the cycle before. The own window of phase q ends
  // N - 1 windows after the start of its rotation.
  for (int q = 0; q < 16; q++) begin
    if (!high[q] || limit_high_before[q] || !active[q] || !limit_cut_seen[q]) continue;
    offset  = ((q + (2 << depth)) * SlotCycles) % PeriodCycles;
    own_end = limit_origin + offset + limit_cut_frame[q] * PeriodCycles +
        (n - 1) * (SlotCycles << depth);
    if (now - 1 < own_end) begin
      limit_second_after_cut++;
      tb_error($sformatf(
               "cycle %0d: phase %0d rises again before its own window has ended, in the rotation in which it was cut at MAX_ON",
               now - 1,
               q
               ));
    end
  end
  limit_high_before = high;
endtask

// Ends the audit. Every active phase must have fallen in the last whole
// rotation. Returns the errors that the audit found.
function automatic int unsigned finish_limit_audit(input string what);
  bit          [15:0] active;
  int unsigned        depth;
  int unsigned        missing;
  longint             offset;
  longint             frame;
  limit_audit_on = 1'b0;
  depth = 4 - model.s.nph;
  active = hm_active(model.s.nph);
  missing = 0;
  if (limit_exact)
    for (int q = 0; q < 16; q++) begin
      if (!active[q]) continue;
      offset = ((q + (2 << depth)) * SlotCycles) % PeriodCycles;
      frame  = limit_floor_div(longint'(cycle_count) - 2 - limit_origin - offset, PeriodCycles);
      if (!limit_fell[q] || limit_last_fall_frame[q] < frame - 1) missing++;
    end
  if (missing != 0) begin
    limit_rotation_errors += missing;
    tb_error($sformatf("%s: %0d phases without a fall in the last whole rotation", what, missing));
  end
  $display(
      "%s: %0d periods of %0d to %0d fine steps (%s %0d), %0d pulses of %0d to %0d fine steps, %0d above MAX_ON, %0d cuts before the own window, %0d rises or falls again in that rotation",
      what, limit_periods, limit_total_low, limit_total_high,
      limit_total_exact ? "expected" : "at most", limit_total, limit_pulses, limit_pulse_low,
      limit_pulse_high, limit_wide, limit_cuts, limit_second_after_cut);
  if (limit_exact)
    $display(
        "%s: %0d pulses off %0d fine steps, %0d rotations without exactly one fall, %0d of %0d cycles with a count off k = %0d or k + 1",
        what,
        limit_pulse_errors,
        limit_pulse,
        limit_rotation_errors,
        limit_count_errors,
        limit_count_cycles,
        limit_k
    );
  else if (limit_count)
    $display("%s: %0d of %0d cycles with a count off k = %0d or k + 1", what, limit_count_errors,
             limit_count_cycles, limit_k);
  if (limit_periods == 0) tb_error($sformatf("%s: no whole period measured", what));
  return limit_period_errors + limit_pulse_errors + limit_wide + limit_second_after_cut +
      limit_rotation_errors + limit_count_errors;
endfunction

// Called on the falling edge between the model compare and the model step
task automatic run_checks();
  check_pins_safe();
  check_latched_safe();
  check_strobe();
  check_timing_cycle();
  check_count();
  check_sense_faults();
  check_command_count();
  check_pulses();
  check_limit_run();
endtask

function automatic int unsigned check_errors();
  return fault_safety_errors + strobe_errors + timing_errors + count_errors + sense_errors +
      command_errors;
endfunction
