// Unit testbench of the modulator with a pin register and a model of the external delay line.
`timescale 1ns / 1ps

module tb_mod;
  import hm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam longint FINE = FINE_STEPS;
  localparam longint SLOT = SLOT_CYCLES;
  localparam longint PERIOD = PERIOD_CYCLES;
  localparam int COUNT_BITS = PHASE_BITS + 1;
  localparam int PIPE = 3;  // duty_valid_i to pwm_o

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run;
  mod_cfg_t cfg;
  logic boost;
  logic duty_valid;
  comp_duty_t duty;
  logic [NUM_PHASES-1:0][TRIM_BITS-1:0] trim;
  phase_mask_t hold;

  duty_t cmd_duty;
  carry_t cmd_served;
  carry_slot_t cmd_slot;
  logic report_valid;
  carry_t report_served;
  carry_t report_adjust;
  timebase_t tb;
  logic [SLOT_BITS-1:0] cycle;
  phase_idx_t des_phase;
  phase_idx_t des_phase_ahead;
  phase_mask_t des_select_ahead;
  phase_idx_t des_phase_early;
  carry_slot_t report_slot;
  nph_t nph_next;
  nph_t nph_ahead;
  logic des_high;
  max_on_t des_on;
  logic des_at_min_on;
  logic des_at_max_on;
  logic des_can_rise;
  logic [SLOT_BITS:0] des_rem;
  logic window_start_next;
  logic window_last_next;
  logic rise_block;
  logic edge_head_next;
  logic [PHASE_BITS-1:0] k_next;
  logic des_rise;
  logic des_fall;
  logic des_drop;
  logic des_fine;
  logic des_commit;
  logic des_commit_fine;
  phase_idx_t des_commit_phase;
  logic tail_hold;
  phase_idx_t tail_phase;
  logic [PHASE_BITS-1:0] k_lsb;
  logic none_lsb;
  logic [PERIOD_BITS-1:0] lsb_cycles;
  phase_idx_t head_phase;
  logic head_ok;
  logic crowd;
  logic short;
  duty_t duty_lsb;
  logic clip;
  logic runt;
  logic fine_strobe;
  phase_idx_t fine_phase;
  logic [FINE_BITS-1:0] fine_code;
  phase_mask_t pwm;
  phase_mask_t active;
  mod_evt_t evt;

  hm_sdq u_sdq (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .cfg_i          (cfg),
      .tb_i           (tb),
      .duty_valid_i   (duty_valid),
      .duty_i         (duty),
      .des_phase_i    (des_phase_early),
      .report_valid_i (report_valid),
      .report_slot_i  (report_slot),
      .report_served_i(report_served),
      .report_adjust_i(report_adjust),
      .cmd_duty_o     (cmd_duty),
      .cmd_served_o   (cmd_served),
      .cmd_slot_o     (cmd_slot)
  );

  hm_lsb u_lsb (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .run_i              (run),
      .cfg_i              (cfg),
      .tb_i               (tb),
      .cmd_duty_i         (cmd_duty),
      .cmd_served_i       (cmd_served),
      .cmd_slot_i         (cmd_slot),
      .trim_i             (trim),
      .hold_i             (hold),
      .boost_i            (boost),
      .des_phase_i        (des_phase),
      .des_phase_ahead_i  (des_phase_ahead),
      .des_select_ahead_i (des_select_ahead),
      .nph_next_i         (nph_next),
      .nph_ahead_i        (nph_ahead),
      .des_high_i         (des_high),
      .des_on_i           (des_on),
      .des_at_min_on_i    (des_at_min_on),
      .des_at_max_on_i    (des_at_max_on),
      .des_can_rise_i     (des_can_rise),
      .des_rem_i          (des_rem),
      .window_start_next_i(window_start_next),
      .window_last_next_i (window_last_next),
      .rise_block_i       (rise_block),
      .head_ok_i          (head_ok),
      .crowd_i            (crowd),
      .short_i            (short),
      .cycle_o            (cycle),
      .edge_head_next_o   (edge_head_next),
      .k_next_o           (k_next),
      .des_rise_o         (des_rise),
      .des_fall_o         (des_fall),
      .des_drop_o         (des_drop),
      .des_fine_o         (des_fine),
      .des_commit_o       (des_commit),
      .des_commit_fine_o  (des_commit_fine),
      .des_commit_phase_o (des_commit_phase),
      .tail_hold_o        (tail_hold),
      .tail_phase_o       (tail_phase),
      .k_o                (k_lsb),
      .none_o             (none_lsb),
      .lsb_cycles_o       (lsb_cycles),
      .head_phase_o       (head_phase),
      .duty_o             (duty_lsb),
      .clip_o             (clip),
      .runt_o             (runt),
      .fine_strobe_o      (fine_strobe),
      .fine_phase_o       (fine_phase),
      .fine_code_o        (fine_code),
      .report_valid_o     (report_valid),
      .report_slot_o      (report_slot),
      .report_served_o    (report_served),
      .report_adjust_o    (report_adjust)
  );

  hm_mpm u_mpm (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .run_i              (run),
      .cfg_i              (cfg),
      .boost_i            (boost),
      .cycle_i            (cycle),
      .edge_head_next_i   (edge_head_next),
      .k_next_i           (k_next),
      .des_rise_i         (des_rise),
      .des_fall_i         (des_fall),
      .des_drop_i         (des_drop),
      .des_fine_i         (des_fine),
      .des_commit_i       (des_commit),
      .des_commit_fine_i  (des_commit_fine),
      .des_commit_phase_i (des_commit_phase),
      .tail_hold_i        (tail_hold),
      .tail_phase_i       (tail_phase),
      .k_i                (k_lsb),
      .duty_i             (duty_lsb),
      .clip_i             (clip),
      .runt_i             (runt),
      .none_i             (none_lsb),
      .lsb_cycles_i       (lsb_cycles),
      .head_phase_i       (head_phase),
      .tb_o               (tb),
      .des_phase_o        (des_phase),
      .des_phase_ahead_o  (des_phase_ahead),
      .des_select_ahead_o (des_select_ahead),
      .des_phase_early_o  (des_phase_early),
      .nph_next_o         (nph_next),
      .nph_ahead_o        (nph_ahead),
      .des_high_o         (des_high),
      .des_on_o           (des_on),
      .des_at_min_on_o    (des_at_min_on),
      .des_at_max_on_o    (des_at_max_on),
      .des_can_rise_o     (des_can_rise),
      .des_rem_o          (des_rem),
      .window_start_next_o(window_start_next),
      .window_last_next_o (window_last_next),
      .rise_block_o       (rise_block),
      .head_ok_o          (head_ok),
      .crowd_o            (crowd),
      .short_o            (short),
      .pwm_o              (pwm),
      .active_o           (active),
      .evt_o              (evt)
  );

  // CLOCK, WATCHDOG AND ERRORS
  int errors;
  longint now;
  string test_name;
  longint watchdog_cycles = WATCHDOG_CYCLES;

  initial begin
    forever #(CLK_HALF) clk = ~clk;
  end

  always @(posedge clk) begin
    if (now > watchdog_cycles) begin
      $display("watchdog expired after %0d cycles", now);
      $display("TB_RESULT: FAIL %0d errors", errors + 1);
      $finish;
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 30) begin
      $display("ERROR cycle %0d: %s", now, what);
    end
  endtask

  // REGISTER MODEL
  // Shadow timing and phase count, armed at the next last window and copied at the next period.
  typedef struct {
    int nph;
    int min_on;
    int min_off;
    int max_on;
  } timing_t;

  timing_t in_force;
  timing_t shadow;
  timing_t pending;
  bit apply_req;
  bit armed;

  function automatic longint duty_limit_of(timing_t t);
    longint limit;
    limit = (t.max_on < PERIOD - t.min_off) ? t.max_on : PERIOD - t.min_off;
    limit = limit * FINE;
    if (limit > DUTY_MAX) limit = DUTY_MAX;
    return limit * 16;
  endfunction

  function automatic int window_slots(int nph);
    return 1 << (PHASE_BITS - nph);
  endfunction

  // The limits of the next cycle are those of the pending set in the last cycle of a period with
  // an apply armed, as the register file gives them.
  timing_t ahead;

  always @* begin
    ahead = (armed && (tb.cycle == SLOT - 1) && (tb.slot == NUM_PHASES - 1)) ? pending : in_force;
    cfg = '0;
    cfg.nph = nph_t'(in_force.nph);
    cfg.nph_next = nph_t'(armed ? pending.nph : in_force.nph);
    cfg.apply_armed = armed;
    cfg.min_on = min_time_t'(in_force.min_on);
    cfg.min_off = min_time_t'(in_force.min_off);
    cfg.max_on = max_on_t'(in_force.max_on);
    cfg.min_on_ahead = min_time_t'(ahead.min_on);
    cfg.min_off_ahead = min_time_t'(ahead.min_off);
    cfg.max_on_ahead = max_on_t'(ahead.max_on);
    cfg.duty_limit = comp_duty_t'(duty_limit_of(in_force));
  end

  always @(posedge clk) begin
    bit to_period;
    bit to_last_window;
    int last_slot;
    last_slot = NUM_PHASES - window_slots(in_force.nph);
    to_period = (tb.cycle == SLOT - 1) && (tb.slot == NUM_PHASES - 1);
    to_last_window = (tb.cycle == SLOT - 1) && (((int'(tb.slot) + 1) % NUM_PHASES) == last_slot);
    if (to_period && armed) begin
      in_force <= pending;
      armed <= 1'b0;
    end
    if (apply_req && to_last_window && (!armed || to_period)) begin
      pending <= shadow;
      armed <= 1'b1;
      apply_req <= 1'b0;
    end
  end

  // DUTY SOURCE
  // One duty a slot at cycle duty_at, or a single shot in the next cycle.
  bit auto_duty;
  int duty_at;
  longint duty_knob;
  bit shot_req;
  longint shot_value;

  always @(posedge clk) begin
    duty_valid <= 1'b0;
    if (shot_req) begin
      duty_valid <= 1'b1;
      duty <= comp_duty_t'(shot_value);
      shot_req <= 1'b0;
    end else if (auto_duty && (int'(tb.cycle) == (duty_at + SLOT - 1) % SLOT)) begin
      duty_valid <= 1'b1;
      duty <= comp_duty_t'(duty_knob);
    end
  end

  // PIN REGISTER
  // Stands for the last register of the protection unit.
  phase_mask_t pin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin <= '0;
    end else begin
      pin <= pwm;
    end
  end

  // LIMITS AS THE PIN SEES THEM
  // A pin edge was decided two cycles earlier, so a limit is checked at its smallest value over
  // those cycles. A max_on below min_on wins over it and is the bound for the minimum on-time.
  int min_on_hist[3];
  int min_off_hist[3];
  int min_on_now;
  int min_on_recent;
  int min_off_recent;

  assign min_on_now = (in_force.max_on < in_force.min_on) ? in_force.max_on : in_force.min_on;

  always @(posedge clk) begin
    min_on_hist[2] <= min_on_hist[1];
    min_on_hist[1] <= min_on_hist[0];
    min_on_hist[0] <= min_on_now;
    min_off_hist[2] <= min_off_hist[1];
    min_off_hist[1] <= min_off_hist[0];
    min_off_hist[0] <= in_force.min_off;
  end

  always @* begin
    min_on_recent = min_on_now;
    min_off_recent = in_force.min_off;
    for (int i = 0; i < 3; i++) begin
      if (min_on_hist[i] < min_on_recent) min_on_recent = min_on_hist[i];
      if (min_off_hist[i] < min_off_recent) min_off_recent = min_off_hist[i];
    end
  end

  // DELAY-LINE MODEL
  // A strobe in cycle t loads the code; the first fall of that pin after t is retarded by
  // code/32 of a cycle and spends the code. Times below are in fine steps.
  typedef struct {
    longint rise;
    longint fall;
  } pulse_rec_t;

  phase_mask_t pin_seen;
  bit code_loaded[NUM_PHASES];
  int code_value[NUM_PHASES];
  longint code_cycle[NUM_PHASES];
  longint rise_at[NUM_PHASES];
  int max_on_at_rise[NUM_PHASES];  // the largest max_on in force over the pulse
  longint over_max_on_at[NUM_PHASES];  // first cycle high beyond the max_on in force
  longint fall_at[NUM_PHASES];
  pulse_rec_t pulses[NUM_PHASES][$];
  bit excuse_fall[NUM_PHASES];
  bit check_limits;
  int strobes;
  int min_off_checked;
  longint run_quiet;  // cycles since run last low or boost last high

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        code_loaded[p] = 1'b0;
        fall_at[p] = -1_000_000;
        rise_at[p] = 0;
        over_max_on_at[p] = -1;
      end
      pin_seen = '0;
    end else begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        // edges at the pin in cycle now
        if (pin[p] && !pulses_high(p)) begin
          rise_at[p] = now * FINE;
          max_on_at_rise[p] = in_force.max_on;
          over_max_on_at[p] = -1;
          if (check_limits && (rise_at[p] - fall_at[p] < longint'(min_off_recent) * FINE)) begin
            fail($sformatf("phase %0d off %0d fine steps after the delay line, below min_off %0d",
                           p, rise_at[p] - fall_at[p], in_force.min_off));
          end
          min_off_checked++;
        end
        // A pulse may outlive a max_on lowered at a period start while no limit was in force
        // before it, and must then be cut at once, which reaches the pin two cycles later.
        if (pin[p] && pulses_high(p)) begin
          if (in_force.max_on > max_on_at_rise[p]) max_on_at_rise[p] = in_force.max_on;
          if ((in_force.max_on < PERIOD) &&
              (now * FINE - rise_at[p] > longint'(in_force.max_on) * FINE)) begin
            if (over_max_on_at[p] < 0) over_max_on_at[p] = now;
            if (check_limits && (now - over_max_on_at[p] > 2)) begin
              fail($sformatf("phase %0d high %0d cycles past max_on %0d", p,
                             now - over_max_on_at[p], in_force.max_on));
              over_max_on_at[p] = now;
            end
          end else begin
            over_max_on_at[p] = -1;
          end
        end
        if (!pin[p] && pulses_high(p)) begin
          pulse_rec_t rec;
          fall_at[p] = now * FINE + (code_loaded[p] ? code_value[p] : 0);
          code_loaded[p] = 1'b0;
          rec.rise = rise_at[p];
          rec.fall = fall_at[p];
          pulses[p].push_back(rec);
          if (check_limits && !excuse_fall[p] && (run_quiet > 2) &&
              (rec.fall - rec.rise < longint'(min_on_recent) * FINE)) begin
            fail($sformatf("phase %0d on for %0d fine steps, below min_on %0d", p,
                           rec.fall - rec.rise, in_force.min_on));
          end
          if (check_limits && (in_force.max_on < PERIOD) && (max_on_at_rise[p] < PERIOD) &&
              (rec.fall - rec.rise > longint'(max_on_at_rise[p]) * FINE) &&
              (rec.fall - rec.rise > longint'(in_force.max_on) * FINE)) begin
            fail($sformatf("phase %0d on for %0d fine steps, above max_on", p, rec.fall - rec.rise));
          end
        end
        if (code_loaded[p] && (now > code_cycle[p] + 2)) begin
          fail($sformatf("strobe for phase %0d in cycle %0d not followed by a fall", p,
                         code_cycle[p]));
          code_loaded[p] = 1'b0;
        end
      end
      if (fine_strobe) begin
        strobes++;
        if (code_loaded[fine_phase]) fail($sformatf("second strobe for phase %0d", fine_phase));
        if (!pin[fine_phase]) fail($sformatf("strobe for low phase %0d", fine_phase));
        code_loaded[fine_phase] = 1'b1;
        code_value[fine_phase] = int'(fine_code);
        code_cycle[fine_phase] = now;
      end
      pin_seen = pin;
    end
    now++;
  end

  function automatic bit pulses_high(int p);
    return pin_seen[p];
  endfunction

  // Delivered on-time of phase p inside [from, to), in fine steps.
  function automatic longint on_time(int p, longint from, longint to);
    longint sum = 0;
    for (int i = 0; i < pulses[p].size(); i++) begin
      longint a = (pulses[p][i].rise > from) ? pulses[p][i].rise : from;
      longint b = (pulses[p][i].fall < to) ? pulses[p][i].fall : to;
      if (b > a) sum += b - a;
    end
    if (pin_seen[p] && (to > rise_at[p])) begin
      longint a = (rise_at[p] > from) ? rise_at[p] : from;
      longint b = (now * FINE < to) ? now * FINE : to;
      if (b > a) sum += b - a;
    end
    return sum;
  endfunction

  // TRACE
  longint trace_from;
  longint trace_to;

  always @(negedge clk) begin
    if ((now >= trace_from) && (now < trace_to)) begin
      $display("%0d s%0d c%0d pwm %b cmd %0d k %0d lsb %0d strobe %b %0d/%0d lim %b", now, tb.slot,
               tb.cycle, pwm, cmd_duty, k_lsb, lsb_cycles, fine_strobe, fine_phase, fine_code,
               evt.limit);
      if (report_valid) begin
        $display("  report slot %0d served %0d adjust %0d carry %0d", report_slot, report_served,
                 report_adjust, u_sdq.carry_q[report_slot]);
      end
    end
  end

  // INVARIANT CHECKS
  // Invariant 1 against k of the command that hm_lsb held in the decision cycle, split at the
  // phase count in force. Only the wait for the first window start after run rises and the
  // timing exceptions are excused.
  duty_t cmd_d1;
  duty_t cmd_d2;
  logic boost_d1;
  logic run_d1;
  logic blocked;
  int limits;
  int clips;
  int runts;
  int high_count;
  int k_expect;

  always_ff @(posedge clk) begin
    cmd_d1 <= cmd_duty;
    cmd_d2 <= cmd_d1;
    boost_d1 <= boost;
    run_d1 <= run && rst_n;
    if (!run || boost) run_quiet <= 0;
    else run_quiet <= run_quiet + 1;
    if (evt.limit) limits <= limits + 1;
    if (evt.clip) clips <= clips + 1;
    if (evt.runt) runts <= runts + 1;
    if (!run || !rst_n) blocked <= 1'b1;
    else if (tb.window_start && run_d1) blocked <= 1'b0;
  end

  always_comb begin
    high_count = 0;
    for (int p = 0; p < NUM_PHASES; p++) high_count += int'(pwm[p]);
    k_expect = int'(cmd_d2 >> (DUTY_BITS - int'(cfg.nph)));
  end

  // PIN HISTORY
  // The pin register holds the phase states of the decision cycle. Per phase, the cycles it was
  // high or low up to the cycle before, whether a code waits for its fall, and whether its last
  // fall carried one. The limits are those in force in the decision cycle.
  int pin_high_before[NUM_PHASES];
  int pin_low_before[NUM_PHASES];
  bit code_waiting[NUM_PHASES];
  bit fine_fall_before[NUM_PHASES];
  phase_mask_t pin_d1;
  timing_t decision_limits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        pin_high_before[p] <= 0;
        pin_low_before[p] <= int'(PERIOD);
        code_waiting[p] <= 1'b0;
        fine_fall_before[p] <= 1'b0;
      end
      pin_d1 <= '0;
    end else begin
      pin_d1 <= pin;
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (pin[p]) begin
          pin_high_before[p] <= pin_high_before[p] + 1;
          pin_low_before[p] <= 0;
        end else begin
          pin_high_before[p] <= 0;
          pin_low_before[p] <= pin_low_before[p] + 1;
        end
        if (pin_d1[p] && !pin[p]) fine_fall_before[p] <= code_waiting[p];
        if (fine_strobe && (int'(fine_phase) == p)) code_waiting[p] <= 1'b1;
        else if (pin_d1[p] && !pin[p]) code_waiting[p] <= 1'b0;
      end
    end
  end

  logic shed_armed_d1;
  int staying_nph_d1;
  phase_mask_t committed_d1;
  phase_mask_t committed_d2;
  logic tail_hold_d1;  // extended fall pending in the decision cycle
  phase_idx_t tail_phase_d1;

  always_ff @(posedge clk) begin
    decision_limits <= in_force;
    shed_armed_d1 <= cfg.apply_armed && (cfg.nph_next < cfg.nph);
    staying_nph_d1 <= int'(cfg.nph_next);
    committed_d1 <= (run && des_commit) ? (phase_mask_t'(1) << des_commit_phase) : '0;
    committed_d2 <= committed_d1;
    tail_hold_d1 <= tail_hold;
    tail_phase_d1 <= tail_phase;
  end

  function automatic bit in_active_set(int p, int nph);
    return (p % window_slots(nph)) == 0;
  endfunction

  // TIMING EXCEPTIONS
  // A high phase must stay high inside its minimum on-time and below the maximum on-time, and may
  // stay high below the maximum on-time. A low phase may rise after min_off low cycles, one more
  // when its last fall carried a code. No legal count exists when more than k+1 phases must stay
  // high or fewer than k may be high. A phase that leaves at an armed shed may not rise in the
  // last window, which tb_no_leaving_rise checks, so it is not counted as free to rise there.
  // Nor is a high phase whose fall was committed in the cycle before the decision. A low E that
  // is free counts, because hm_lsb raises it by a count rise when the others cannot make k.
  int must_count;
  int can_count;
  phase_mask_t can_mask;
  int cut_count;  // high at max_on in the decision cycle
  int off_held_count;  // low inside min_off in the decision cycle

  always_comb begin
    must_count = 0;
    can_count = 0;
    can_mask = '0;
    cut_count = 0;
    off_held_count = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      int on_cycles;
      int off_cycles;
      bit fine_fall;
      bit at_max_on;
      on_cycles = pin[p] ? pin_high_before[p] + 1 : 0;
      off_cycles = pin[p] ? 0 : pin_low_before[p] + 1;
      fine_fall = (pin_d1[p] && !pin[p]) ? code_waiting[p] : fine_fall_before[p];
      at_max_on = (decision_limits.max_on < PERIOD) && (on_cycles >= decision_limits.max_on);
      if (in_active_set(p, int'(cfg.nph))) begin
        if (pin[p]) begin
          if (!at_max_on && !committed_d2[p]) can_mask[p] = 1'b1;
          if (!at_max_on && (on_cycles < decision_limits.min_on)) must_count++;
          if (at_max_on) cut_count++;
        end else if (off_cycles < decision_limits.min_off + int'(fine_fall)) begin
          off_held_count++;
        end else if (!shed_armed_d1 || in_active_set(p, staying_nph_d1)) begin
          can_mask[p] = 1'b1;
        end
      end
      can_count += int'(can_mask[p]);
    end
  end

  logic inv1_scope;
  logic inv1_start_wait;
  logic inv1_timing;
  logic inv1_ok;
  int inv1_checked;
  int inv1_start_excused;
  int inv1_timing_excused;

  assign inv1_scope = run && run_d1 && !boost && !boost_d1;
  // A rise at a window start is decided in the cycle before it, so a window start counts for the
  // wait only when run was high in that cycle. The first rises are checked in it.
  assign inv1_start_wait = blocked && !(tb.window_start && run_d1);
  assign inv1_timing = (must_count > k_expect + 1) || (can_count < k_expect);
  assign inv1_ok = !inv1_scope || inv1_start_wait || inv1_timing ||
                   (high_count == k_expect) || (high_count == k_expect + 1);

  always @(posedge clk) begin
    if (rst_n && check_limits && inv1_scope) begin
      if (inv1_start_wait) inv1_start_excused++;
      else if (inv1_timing) inv1_timing_excused++;
      else inv1_checked++;
    end
  end

  tb_inv1 :
  assert property (@(posedge clk) disable iff (!rst_n || !check_limits) inv1_ok)
  else begin
    errors++;
    if (errors <= 30) begin
      $write("ERROR cycle %0d (slot %0d cycle %0d): %0d phases high with k = %0d, pwm %b",
             $sampled(now), $sampled(tb.slot), $sampled(tb.cycle), $sampled(high_count),
             $sampled(k_expect), $sampled(pwm));
      $display(", %0d must stay high, %0d may be high", $sampled(must_count),
               $sampled(can_count));
    end
  end

  // Invariant 2: a strobe names the edge phase of its decision cycle, which is the designated
  // phase or at k = 0 the head after it, or for an extended fall at k = N-1 the tail of the
  // previous window.
  phase_idx_t designated;
  phase_idx_t window_step;
  logic strobe_named_ok;
  assign window_step = phase_idx_t'(1 << (PHASE_BITS - int'(cfg.nph)));
  assign designated = phase_idx_t'(tb.slot & ~(window_step - 1'b1));
  assign strobe_named_ok = (fine_phase == designated) ||
                           (fine_phase == phase_idx_t'(designated + window_step)) ||
                           (fine_phase == phase_idx_t'(designated - window_step));

  tb_inv2 :
  assert property (@(posedge clk) disable iff (!rst_n) !fine_strobe || strobe_named_ok)
  else fail($sformatf("strobe names phase %0d, designated %0d", fine_phase, designated));

  // In the last window before an armed shed, no leaving phase rises.
  phase_mask_t staying_mask;
  logic shed_pending;
  assign staying_mask = active_mask(cfg.nph_next);
  assign shed_pending = cfg.apply_armed && (cfg.nph_next < cfg.nph) && !tb.period_start;

  tb_no_leaving_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !check_limits)
                   shed_pending |=> ((pwm & ~$past(pwm) & ~staying_mask) == '0) || tb.period_start)
  else fail("a leaving phase rose in the last window before a shed");

  // Shed phases stay low.
  tb_shed_low :
  assert property (@(posedge clk) disable iff (!rst_n) (pwm & ~active) == '0)
  else fail("a shed phase is high");

  // RUNT CARRY
  // hm_sdq's carries are read directly. Every carry must stay within the largest minimum pulse
  // since all of them were last 0, and the bases of the judged windows must add up to the on-time
  // at the pins plus the change of the carries.
  bit check_carry;
  longint carry_pulse;
  int carry_breaks;
  longint base_now;
  bit duty_taken;
  longint base_d1;
  longint base_d2;

  typedef struct {
    longint cycle;
    longint base;
  } report_rec_t;

  report_rec_t reports[$];
  longint carry_total_at[longint];

  function automatic longint min_pulse_of(timing_t t);
    longint pulse;
    pulse = (t.min_on == 0) ? 1 : t.min_on;
    if (pulse > t.max_on) pulse = t.max_on;
    return pulse * FINE;
  endfunction

  // Requantizer input for whole-LSB duties, the only ones that the carry accounting is used with.
  // The residue then stays 0, so the base is the first duty of a slot over 16 from its cycle on.
  always @(posedge clk) begin
    bit taken;
    taken = duty_taken && (tb.cycle != 0);
    if (!rst_n || !run) begin
      base_now <= 0;
      duty_taken <= 1'b0;
    end else begin
      if (duty_valid && !taken) begin
        base_now <= longint'(duty) >> 4;
        if (check_carry && (duty[3:0] != '0)) fail("carry accounting with a fractional duty");
      end
      duty_taken <= taken || duty_valid;
    end
    base_d1 <= base_now;
    base_d2 <= base_d1;
  end

  always @(negedge clk) begin
    if (rst_n && check_carry) begin
      longint total;
      longint pulse;
      longint limit;
      bit all_zero;
      total = 0;
      all_zero = 1'b1;
      for (int r = 0; r < $size(u_sdq.carry_q); r++) begin
        total += longint'(u_sdq.carry_q[r]);
        if (u_sdq.carry_q[r] != 0) all_zero = 1'b0;
      end
      pulse = min_pulse_of(in_force);
      if (all_zero || (pulse > carry_pulse)) carry_pulse = pulse;
      for (int r = 0; r < $size(u_sdq.carry_q); r++) begin
        longint c;
        c = longint'(u_sdq.carry_q[r]);
        if ((c > carry_pulse) || (-c > carry_pulse)) begin
          carry_breaks++;
          if (carry_breaks <= 10) begin
            $display("cycle %0d: carry %0d is %0d, bound %0d", now, r, c,
                     carry_pulse);
          end
        end
      end
      carry_total_at[now] = total;
      if (report_valid) begin
        report_rec_t rec;
        limit = longint'(cfg.duty_limit) >> 4;
        rec.cycle = now;
        rec.base = (base_d2 > limit) ? limit : base_d2;
        reports.push_back(rec);
      end
    end
  end

  // STIMULUS HELPERS
  task automatic set_timing(int nph, int min_on, int min_off, int max_on);
    in_force.nph = nph;
    in_force.min_on = min_on;
    in_force.min_off = min_off;
    in_force.max_on = max_on;
    shadow = in_force;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    run = 1'b0;
    boost = 1'b0;
    hold = '0;
    trim = '0;
    auto_duty = 1'b0;
    shot_req = 1'b0;
    apply_req = 1'b0;
    armed = 1'b0;
    duty_at = 6;
    duty_knob = 0;
    check_limits = 1'b1;
    check_carry = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int p = 0; p < NUM_PHASES; p++) pulses[p].delete();
    @(negedge clk);
  endtask

  task automatic wait_cycles(longint n);
    repeat (n) @(negedge clk);
  endtask

  // Wait until the negedge inside cycle c of slot s (the next such cycle).
  task automatic wait_at(int s, int c);
    do @(negedge clk); while (!((int'(tb.slot) == s) && (int'(tb.cycle) == c)));
  endtask

  // Queue a shot so that its duty reaches pwm_o in cycle c of slot s.
  task automatic shot_for(longint value, int s, int c);
    int at;
    int slot_at;
    at = c - PIPE - 1;
    slot_at = s;
    while (at < 0) begin
      at += SLOT;
      slot_at = (slot_at + NUM_PHASES - 1) % NUM_PHASES;
    end
    wait_at(slot_at, at);
    shot_req = 1'b1;
    shot_value = value;
    @(negedge clk);
  endtask

  task automatic request_apply(int nph);
    shadow.nph = nph;
    apply_req = 1'b1;
  endtask

  task automatic wait_applied();
    do @(negedge clk); while (apply_req || armed);
  endtask

  task automatic start_run(longint duty18);
    duty_knob = duty18;
    auto_duty = 1'b1;
    run = 1'b1;
  endtask

  // EXPECTED ON-TIME
  // Steady-state on-time of phase p for command d and trim t, from the fall-time rules.
  function automatic longint expect_on(longint d, longint t, int nph);
    longint window;
    longint k;
    longint pulse;
    longint value;
    longint high;
    longint low;
    int need;
    window = (PERIOD >> nph) * FINE;
    k = d / window;
    pulse = ((in_force.min_on == 0) ? 1 : in_force.min_on) * FINE;
    if (pulse > longint'(in_force.max_on) * FINE) pulse = longint'(in_force.max_on) * FINE;
    need = (in_force.min_off == 0) ? 1 : in_force.min_off;
    if (d == 0) return 0;
    value = d + t;
    if ((k == 0) && (value < pulse)) value = pulse;
    if (value > longint'(in_force.max_on) * FINE) value = longint'(in_force.max_on) * FINE;
    low = k * window;
    // At k = N-1 with no minimum off-time, D may fall with a code in its last cycle.
    if ((k == (1 << nph) - 1) && (in_force.min_off == 0)) high = (k + 1) * window - 1;
    else if (k == (1 << nph) - 1) high = (k + 1) * window - need * FINE;
    else high = (k + 1) * window + FINE - 1;
    if (value < low) value = low;
    if (value > high) value = high;
    return value;
  endfunction

  function automatic longint limited_duty(longint d);
    longint limit = duty_limit_of(in_force) / 16;
    return (d > limit) ? limit : d;
  endfunction

  // Per-phase on-time over one period starting now, after settling. A phase whose fall is due
  // before its window start delivers from d + t up to the time from its rise to that start.
  longint steady_got[NUM_PHASES];
  bit steady_by_pulse;  // the last pulse of the period instead of the on-time in it

  function automatic longint last_pulse(int p, longint to);
    longint width = 0;
    for (int i = 0; i < pulses[p].size(); i++) begin
      if (pulses[p][i].fall <= to) width = pulses[p][i].fall - pulses[p][i].rise;
    end
    return width;
  endfunction

  task automatic check_steady(longint d, string label, bit check_total);
    longint from;
    longint total;
    longint expect_total;
    int nph;
    nph = in_force.nph;
    wait_cycles(3 * PERIOD);
    from = now * FINE;
    wait_cycles(PERIOD + 2);
    total = 0;
    expect_total = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (active[p]) begin
        longint got;
        longint want;
        got = steady_by_pulse ? last_pulse(p, from + PERIOD * FINE) :
                                on_time(p, from, from + PERIOD * FINE);
        want = expect_on(d, longint'($signed(trim[p])), nph);
        steady_got[p] = got;
        if (early_clip(d, longint'($signed(trim[p])), nph) &&
            (got >= d + longint'($signed(trim[p])) - 1) && (got <= want + 1)) begin
          want = got;
        end
        total += got;
        expect_total += want;
        if ((got - want > 1) || (want - got > 1)) begin
          fail($sformatf("%s: phase %0d on %0d, expected %0d (d %0d)", label, p, got, want, d));
        end
      end
    end
    if (check_total && ((total - expect_total > 1) || (expect_total - total > 1))) begin
      fail($sformatf("%s: total on-time %0d, expected %0d", label, total, expect_total));
    end
  endtask

  // TESTS
  task automatic test_steady();
    longint commands[$] = '{64, 100, 500, 1000, 1023, 1024, 1025, 1056, 2047, 2048, 3000, 4096,
                            8192, 12000, 15000, 15360, 16000, 16320};
    set_timing(PHASE_BITS, 2, 2, PERIOD);
    do_reset();
    start_run(0);
    foreach (commands[i]) begin
      int strobes_before;
      duty_knob = commands[i] * 16;
      check_steady(limited_duty(commands[i]), "steady", 1'b1);
      strobes_before = strobes;
      wait_cycles(PERIOD);
      if ((commands[i] % (SLOT * FINE) == 0) && (strobes != strobes_before)) begin
        fail($sformatf("strobes on the MSB boundary d = %0d", commands[i]));
      end
    end
  endtask

  task automatic test_edge();
    int count = 0;
    set_timing(PHASE_BITS, 1, 1, PERIOD);
    do_reset();
    start_run(0);
    for (longint d = 32; d <= DUTY_MAX; d += 97 + $urandom_range(0, 300)) begin
      duty_knob = d * 16;
      check_steady(limited_duty(d), "edge", 1'b1);
      count++;
    end
    $display("edge accuracy: %0d commands checked", count);
  endtask

  // Total on-time over one period from the cycle a new command reaches the pins, stepping the
  // command by one from a settled neighbour as the edge-accuracy sweep does.
  task automatic test_edge_apply();
    int count = 0;
    int worst = 0;
    set_timing(PHASE_BITS, 1, 1, PERIOD);
    do_reset();
    start_run(0);
    for (longint d = 33; d <= DUTY_MAX; d += 113 + $urandom_range(0, 400)) begin
      longint from;
      longint total;
      longint want;
      duty_knob = (d - 1) * 16;
      wait_cycles(2 * PERIOD);
      wait_at($urandom_range(0, NUM_PHASES - 1), duty_at - 1);
      duty_knob = d * 16;
      wait_cycles(PIPE + 2);
      from = now * FINE;
      wait_cycles(PERIOD + 2);
      total = 0;
      for (int p = 0; p < NUM_PHASES; p++) total += on_time(p, from, from + PERIOD * FINE);
      want = NUM_PHASES * limited_duty(d);
      if ((total - want > 1) || (want - total > 1)) begin
        fail($sformatf("edge apply: d = %0d gave %0d over the first period, expected %0d", d,
                       total, want));
      end
      if (total - want > worst) worst = int'(total - want);
      if (want - total > worst) worst = int'(want - total);
      count++;
    end
    $display("edge apply: %0d commands, worst error %0d fine steps", count, worst);
  endtask

  task automatic test_trims();
    longint commands[$] = '{100, 1000, 1024, 1030, 2000, 2048, 5000, 16320};
    set_timing(PHASE_BITS, 2, 2, PERIOD);
    do_reset();
    for (int p = 0; p < NUM_PHASES; p++) begin
      trim[p] = TRIM_BITS'((p % 2 == 0) ? 63 : -64);
    end
    start_run(0);
    foreach (commands[i]) begin
      longint d;
      d = commands[i];
      duty_knob = d * 16;
      check_steady(limited_duty(d), "trims", 1'b0);
    end
    for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_BITS'($urandom_range(0, 127));
    duty_knob = 3000 * 16;
    check_steady(3000, "random trims", 1'b0);
  endtask

  // Every phase within one fine step of the duty in each of 16 periods, and the delivered duty
  // monotonic over the list.
  task automatic dither_at(int nph, longint duties[$]);
    longint delivered[$];
    set_timing(nph, 2, 2, PERIOD);
    do_reset();
    start_run(0);
    foreach (duties[i]) begin
      longint from;
      longint total;
      longint lo;
      longint hi;
      duty_knob = duties[i];
      wait_cycles(3 * PERIOD);
      from = now * FINE;
      wait_cycles(16 * PERIOD + 2);
      total = 0;
      lo = duties[i] / 16;
      hi = (duties[i] + 15) / 16;
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (active[p]) begin
          for (int m = 0; m < 16; m++) begin
            longint got;
            got = on_time(p, from + m * PERIOD * FINE, from + (m + 1) * PERIOD * FINE);
            if ((got < lo - 1) || (got > hi + 1)) begin
              fail($sformatf("dither %0d: phase %0d period %0d on %0d", duties[i], p, m, got));
            end
            total += got;
          end
        end
      end
      delivered.push_back(total);
      if ((i > 0) && (total < delivered[i-1])) begin
        fail($sformatf("delivered duty not monotonic at %0d: %0d after %0d", duties[i], total,
                       delivered[i-1]));
      end
    end
  endtask

  task automatic test_dither();
    longint duty18;
    int nph;
    if ($value$plusargs("duty=%d", duty18)) begin
      nph = PHASE_BITS;
      void'($value$plusargs("nph=%d", nph));
      dither_at(nph, '{duty18});
    end else begin
      dither_at(PHASE_BITS, '{16360, 16368, 16372, 16376, 16380, 16384, 16388, 16392});
      dither_at(PHASE_BITS - 1, '{32752, 32760, 32764, 32768, 32776});
    end
  endtask

  task automatic test_runt();
    for (int pass = 0; pass < 2; pass++) begin
      int nph;
      int phases;
      longint from;
      longint got;
      longint lo;
      longint hi;
      longint total;
      longint pulse;
      nph = PHASE_BITS - pass;
      phases = 1 << nph;
      set_timing(nph, 12, 2, PERIOD);
      do_reset();
      start_run(300 * 16);
      pulse = 12 * FINE;
      wait_cycles(4 * PERIOD);
      from = now * FINE;
      wait_cycles(2 * phases * PERIOD + 2);
      lo = 1 << 30;
      hi = 0;
      total = 0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (active[p]) begin
          got = on_time(p, from, from + 2 * phases * PERIOD * FINE);
          if (got == 0) fail($sformatf("runt N=%0d: phase %0d never pulsed", phases, p));
          if (got < lo) lo = got;
          if (got > hi) hi = got;
          total += got;
        end
      end
      $display("runt N=%0d: per-phase on-time %0d to %0d over %0d periods, total %0d, ideal %0d",
               phases, lo, hi, 2 * phases, total, 300 * phases * 2 * phases);
      if (hi - lo > pulse) fail($sformatf("runt N=%0d: spread %0d above one minimum pulse", phases,
                                          hi - lo));
      if ((total - 300 * phases * 2 * phases > pulse) || (300 * phases * 2 * phases - total > pulse))
        fail($sformatf("runt N=%0d: delivered %0d", phases, total));
    end
  endtask

  task automatic test_full_to_zero();
    longint rise_cycle[NUM_PHASES];
    phase_mask_t high_before;
    set_timing(PHASE_BITS, 10, 2, PERIOD);
    do_reset();
    start_run(16320 * 16);
    wait_cycles(3 * PERIOD);
    auto_duty = 1'b0;
    wait_cycles(SLOT);
    // Zero reaches pwm_o in cycle 5 of slot 3, five cycles after a head rose.
    shot_for(0, 3, 5);
    wait_at(3, 4);
    high_before = pwm;
    for (int p = 0; p < NUM_PHASES; p++) begin
      rise_cycle[p] = rise_at[p] / FINE - 1;
    end
    @(negedge clk);
    for (int i = 0; i < 12; i++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        bit want;
        want = high_before[p] && ((now - rise_cycle[p]) < 10);
        if (pwm[p] != want) begin
          fail($sformatf("full to zero: phase %0d is %0b in step %0d, expected %0b", p, pwm[p], i,
                         want));
        end
      end
      @(negedge clk);
    end
    if (pwm != '0) fail("full to zero: phases still high");
  endtask

  task automatic test_random(bit with_reset);
    set_timing(PHASE_BITS, 2, 2, PERIOD);
    do_reset();
    start_run($urandom_range(0, 16320 * 16));
    for (int step = 0; step < 400; step++) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 50) begin
        duty_knob = $urandom_range(0, duty_limit_of(in_force));
      end else if (choice < 60) begin
        duty_knob = $urandom_range(0, 40 * 16);
      end else if (choice < 70) begin
        for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_BITS'($urandom_range(0, 127));
      end else if (choice < 78) begin
        if (!apply_req && !armed) begin
          shadow.min_on = $urandom_range(0, SLOT - 1);
          shadow.min_off = $urandom_range(0, SLOT - 1);
          shadow.max_on = $urandom_range(0, 3) == 0 ? $urandom_range(64, PERIOD) : PERIOD;
          request_apply($urandom_range(0, PHASE_BITS));
        end
      end else if (choice < 84) begin
        boost = 1'b1;
        wait_cycles(SLOT + $urandom_range(0, 3 * SLOT));
        boost = 1'b0;
      end else if (choice < 88) begin
        run = 1'b0;
        wait_cycles($urandom_range(1, 2 * SLOT));
        run = 1'b1;
      end else if ((choice < 90) && with_reset) begin
        rst_n = 1'b0;
        wait_cycles($urandom_range(1, 4));
        rst_n = 1'b1;
        armed = 1'b0;
        apply_req = 1'b0;
        in_force = shadow;
        for (int p = 0; p < NUM_PHASES; p++) pulses[p].delete();
      end
      wait_cycles($urandom_range(1, 3 * SLOT));
    end
  endtask

  task automatic test_shed();
    int order[$] = '{PHASE_BITS - 1, PHASE_BITS - 2, PHASE_BITS - 3, PHASE_BITS - 4, PHASE_BITS - 3,
                     PHASE_BITS - 2, PHASE_BITS - 1, PHASE_BITS, PHASE_BITS - 2, PHASE_BITS - 4,
                     PHASE_BITS};
    set_timing(PHASE_BITS, 4, 4, PERIOD);
    do_reset();
    for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_BITS'((p * 37) % 41 - 20);

    // After a shed or add the rises move towards rem_w = h for many periods, with every pulse
    // at its T, so each phase's last pulse is checked.
    steady_by_pulse = 1'b1;
    start_run(3000 * 16);
    wait_cycles(2 * PERIOD);
    foreach (order[i]) begin
      int n;
      n = order[i];
      if (n < 0) continue;
      duty_knob = $urandom_range(200, 16000) * 16;
      request_apply(n);
      wait_applied();
      check_steady(limited_duty(duty_knob / 16), "shed", 1'b0);
    end
  endtask

  task automatic test_shed_pending_fine();
    // Shed while a trimmed fine edge is pending in the last window.
    set_timing(PHASE_BITS, 2, 2, PERIOD);
    do_reset();
    for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_BITS'(p == NUM_PHASES - 1 ? 40 : 5);
    start_run(1020 * 16);
    wait_cycles(2 * PERIOD);
    request_apply(PHASE_BITS - 1);
    wait_applied();
    wait_cycles(2 * PERIOD);
    request_apply(PHASE_BITS);
    wait_applied();
    wait_cycles(2 * PERIOD);
  endtask

  task automatic test_shed_increase();
    // Shed 16 to 8 pending, min_on = 20, an increase in the last window.
    set_timing(PHASE_BITS, 20, 2, PERIOD);
    do_reset();
    start_run(1500 * 16);
    wait_cycles(2 * PERIOD);
    request_apply(PHASE_BITS - 1);
    auto_duty = 1'b0;
    wait_at(NUM_PHASES - 1, 10);
    limits = 0;
    shot_for(6000 * 16, NUM_PHASES - 1, 20);
    wait_cycles(5);
    if (limits == 0) fail("increase in the last window before a shed was not limited");
    wait_applied();
    auto_duty = 1'b1;
    duty_knob = 6000 * 16;
    wait_cycles(3 * PERIOD);
  endtask

  task automatic test_late_apply();
    // An apply set after the last window began waits one more period.
    longint applied_at;
    set_timing(PHASE_BITS, 2, 2, PERIOD);
    do_reset();
    start_run(2500 * 16);
    wait_cycles(PERIOD);
    wait_at(NUM_PHASES - 1, 3);
    request_apply(PHASE_BITS - 2);
    wait_applied();
    applied_at = now;
    if (tb.slot != 0) fail("late apply not at a period start");
    check_steady(2500, "late apply", 1'b0);
  endtask

  task automatic test_boost_end();
    // min_off = 8, boost ends at cycle 30 of a slot with k = 5.
    set_timing(PHASE_BITS, 2, 8, PERIOD);
    do_reset();
    start_run(5 * 1024 * 16 + 300 * 16);
    wait_cycles(2 * PERIOD);
    wait_at(4, 0);
    boost = 1'b1;
    wait_at(5, 29);
    boost = 1'b0;
    wait_cycles(2 * PERIOD);
    boost = 1'b1;
    wait_cycles(2 * SLOT + 7);
    boost = 1'b0;
    check_steady(5 * 1024 + 300, "after boost", 1'b0);
  endtask

  task automatic test_k_to_top();
    // k from 3 to 15 at cycle 16 after D fell at cycle 15, min_off = 20. The run at k = N-1 keeps
    // the rises of k = N-2, so the step is not one of the limited cases.
    set_timing(PHASE_BITS, 2, 20, PERIOD);
    do_reset();
    start_run((3 * 1024 + 480) * 16);
    wait_cycles(2 * PERIOD);
    auto_duty = 1'b0;
    limits = 0;
    shot_for(15 * 1024 * 16 + 200 * 16, 6, 16);
    wait_cycles(SLOT);
    if (limits != 0) fail("k to N-1 after a late fall was limited");
    shot_for(15 * 1024 * 16 + 200 * 16, 7, 16);
    wait_cycles(2 * PERIOD);
    shot_for(15 * 1024 * 16 + 300 * 16, 2, 16);
    wait_cycles(3 * PERIOD);
    shot_for(3 * 1024 * 16 + 480 * 16, 2, 16);
    wait_cycles(PERIOD);
  endtask

  task automatic test_decrease_window();
    // Decreases just before and just after a window start, an increase to N-1 after a late fall.
    set_timing(PHASE_BITS, 4, 4, PERIOD);
    do_reset();
    for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_BITS'(20);
    start_run(4 * 1024 * 16 + 1020 * 16);
    wait_cycles(2 * PERIOD);
    auto_duty = 1'b0;
    shot_for(2 * 1024 * 16 + 100 * 16, 5, 31);
    wait_cycles(PERIOD);
    shot_for(4 * 1024 * 16 + 1020 * 16, 5, 10);
    wait_cycles(PERIOD);
    shot_for(2 * 1024 * 16 + 100 * 16, 6, 1);
    wait_cycles(PERIOD);
    shot_for(1020 * 16, 8, 20);
    shot_for(15 * 1024 * 16 + 100 * 16, 9, 2);
    wait_cycles(2 * PERIOD);
  endtask

  task automatic test_add_then_zero();
    // Adding 8 to 16 phases, then a zero command inside the minimum on-time.
    longint from;
    longint total;
    set_timing(PHASE_BITS - 1, 10, 2, PERIOD);
    do_reset();
    start_run(7000 * 16);
    wait_cycles(2 * PERIOD);
    request_apply(PHASE_BITS);
    do @(negedge clk); while (!armed);
    auto_duty = 1'b0;
    limits = 0;
    shot_for(0, 0, 4);
    wait_cycles(SLOT);
    if (limits == 0) fail("zero command inside min_on after an add was not limited");
    wait_cycles(2 * PERIOD);

    // min_on = 10: D rises with d = 400, a runt command arrives at cycle 6 of its window.
    shot_for(400 * 16, 3, 20);
    runts = 0;
    shot_for(100 * 16, 4, 6);
    duty_knob = 100 * 16;
    auto_duty = 1'b1;
    wait_cycles(SLOT);
    if (runts == 0) fail("runt extension not reported");
    wait_cycles(2 * PERIOD);
    from = now * FINE;
    wait_cycles(16 * PERIOD + 2);
    total = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      longint got;
      got = on_time(p, from, from + 16 * PERIOD * FINE);
      total += got;
      if ((got > 1600 + 10 * FINE) || (got < 1600 - 10 * FINE)) begin
        fail($sformatf("runt d = 100: phase %0d delivered %0d over 16 periods", p, got));
      end
    end
    if ((total > 25600 + NUM_PHASES * 10 * FINE) || (total < 25600 - NUM_PHASES * 10 * FINE)) begin
      fail($sformatf("runt d = 100: delivered %0d over 16 periods, expected 25600", total));
    end
  endtask

  task automatic test_top_edge();
    // Commands at k = N-1 with no minimum off-time are delivered up to the duty limit, 16383.
    longint commands[$] = '{15360, 15361, 16320, 16351, 16352, 16353, 16354, 16370, 16382, 16383};
    longint steps[$] = '{15361, 16352, 16353, 16383};
    set_timing(PHASE_BITS, 1, 0, PERIOD);
    do_reset();
    start_run(0);
    foreach (commands[i]) begin
      duty_knob = commands[i] * 16;
      check_steady(limited_duty(commands[i]), "top edge", 1'b1);
    end
    // First period after a step of one LSB inside k = N-1.
    foreach (steps[i]) check_step(steps[i], "top edge step");
    for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_BITS'((p % 2 == 0) ? 40 : -40);
    duty_knob = 16370 * 16;
    check_steady(16370, "top edge trimmed", 1'b0);
  endtask

  // Total on-time over the first period after a step of one LSB, settled at d - 1 before.
  task automatic check_step(longint d, string label);
    longint from;
    longint total;
    longint want;
    duty_knob = (d - 1) * 16;
    wait_cycles(3 * PERIOD);
    wait_at($urandom_range(0, NUM_PHASES - 1), duty_at - 1);
    duty_knob = d * 16;
    wait_cycles(PIPE + 2);
    from = now * FINE;
    wait_cycles(PERIOD + 2);
    total = 0;
    for (int p = 0; p < NUM_PHASES; p++) total += on_time(p, from, from + PERIOD * FINE);
    want = NUM_PHASES * d;
    if ((total - want > 1) || (want - total > 1)) begin
      fail($sformatf("%s: d = %0d gave %0d over the first period, expected %0d", label, d, total,
                     want));
    end
  endtask

  task automatic test_top_step();
    // A step from k = N-2 to N-1 with no minimum off-time, 15359 to 15360.
    set_timing(PHASE_BITS, 1, 0, PERIOD);
    do_reset();
    start_run(15359 * 16);
    for (int i = 0; i < 4; i++) check_step(15360, "step into k = N-1");
  endtask

  task automatic test_top_head();
    // A step into k = N-1 while D is high, at 8, 4 and 2 phases. The phase behind D stays low
    // until the next window start, where it rises as the head while D stays high as the tail.
    // Before the step, the head of k = N-2 two windows behind D waits until the cycles left in
    // the window are at most h = (L >> 5) + 1, and the step raises it at once.
    for (int nph = PHASE_BITS - 1; nph >= 1; nph--) begin
      longint window;
      longint d_below;
      longint d_top;
      longint h;
      int start_slot;
      int head;
      int lazy_head;
      phase_mask_t want_before;
      phase_mask_t want_step;
      window = (PERIOD >> nph) * FINE;
      d_below = ((1 << nph) - 2) * window + window / 2;
      d_top = ((1 << nph) - 1) * window + 200;
      start_slot = window_slots(nph);
      head = (start_slot + NUM_PHASES - window_slots(nph)) % NUM_PHASES;
      set_timing(nph, 2, 2, PERIOD);
      do_reset();
      start_run(d_below * 16);
      wait_cycles(3 * PERIOD);
      auto_duty = 1'b0;
      shot_for(d_top * 16, start_slot, 10);

      // D falls past the middle of its window at either command, so it is high in both cycles.
      wait_at(start_slot, 9);
      want_step = active & ~(phase_mask_t'(1) << head);
      want_before = want_step;
      lazy_head = (start_slot + NUM_PHASES - 2 * window_slots(nph)) % NUM_PHASES;
      h = (d_below % window) / FINE + 1;
      if ((nph >= 2) && (window / FINE - 9 > h)) begin
        want_before &= ~(phase_mask_t'(1) << lazy_head);
      end
      if (pwm != want_before) begin
        fail($sformatf("top head N=%0d: %b high before the step, expected %b", 1 << nph, pwm,
                       want_before));
      end
      @(negedge clk);
      if (pwm != want_step) begin
        fail($sformatf("top head N=%0d: %b high at the step, expected %b", 1 << nph, pwm,
                       want_step));
      end
      wait_at((start_slot + window_slots(nph)) % NUM_PHASES, 0);
      if (pwm != active) begin
        fail($sformatf("top head N=%0d: %b high at the next window start, expected %b", 1 << nph,
                       pwm, active));
      end
      wait_cycles(2 * PERIOD);
    end
  endtask

  // Clip events and fine codes over one period, against the fall-time rules.
  task automatic check_clips(longint d, string label);
    int want_clips;
    int want_strobes;
    int got_clips;
    int got_strobes;
    longint want_on[NUM_PHASES];
    check_steady(d, label, 1'b0);
    want_clips = 0;
    want_strobes = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (active[p]) begin
        longint t;
        t = longint'($signed(trim[p]));
        want_on[p] = expect_on(d, t, in_force.nph);
        if (early_clip(d, t, in_force.nph)) want_on[p] = steady_got[p];
        if (want_on[p] != d + t) want_clips++;
        if (want_on[p] % FINE != 0) want_strobes++;
      end
    end
    got_clips = 0;
    got_strobes = 0;
    repeat (PERIOD) begin
      @(negedge clk);
      if (evt.clip) got_clips++;
      if (fine_strobe) begin
        got_strobes++;
        if (longint'(fine_code) != want_on[fine_phase] % FINE) begin
          fail($sformatf("%s: d = %0d, phase %0d strobed with code %0d, expected %0d", label, d,
                         fine_phase, fine_code, want_on[fine_phase] % FINE));
        end
      end
    end
    if (got_clips != want_clips) begin
      fail($sformatf("%s: d = %0d gave %0d clip events in a period, expected %0d", label, d,
                     got_clips, want_clips));
    end
    if (got_strobes != want_strobes) begin
      fail($sformatf("%s: d = %0d gave %0d strobes in a period, expected %0d", label, d,
                     got_strobes, want_strobes));
    end
  endtask

  task automatic test_clip();
    // Zero trim, then trims of +63 and -64 that push falls past the window end (code 31) or
    // before the window start, and random trims.
    longint plain[$] = '{200, 1000, 1023, 1024, 1500, 3000, 8192, 12000};
    longint trimmed[$] = '{1000, 1024, 1030, 2000, 2048, 2100, 5000};
    set_timing(PHASE_BITS, 2, 2, PERIOD);
    do_reset();
    start_run(0);
    foreach (plain[i]) begin
      duty_knob = plain[i] * 16;
      check_clips(plain[i], "clip, no trim");
    end
    for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_BITS'((p % 2 == 0) ? 63 : -64);
    foreach (trimmed[i]) begin
      duty_knob = trimmed[i] * 16;
      check_clips(trimmed[i], "clip, trims");
    end
    for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_BITS'($urandom_range(0, 127));
    duty_knob = 4090 * 16;
    check_clips(4090, "clip, random trims");
  endtask

  task automatic check_count_after(int cycles, string label);
    int bad = 0;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      if ((high_count != k_expect) && (high_count != k_expect + 1)) begin
        bad++;
        if (bad <= 5) fail($sformatf("%s: %0d phases high with k = %0d", label, high_count,
                                     k_expect));
      end
    end
  endtask

  task automatic test_boost_enable();
    // min_on = 31, max_on = 40, a 32-cycle boost in the slot in which run rises (before the
    // first window start), at that window start and inside the first window.
    int starts[3] = '{20, 32, 42};
    foreach (starts[i]) begin
      set_timing(PHASE_BITS, 31, 2, 40);
      do_reset();
      wait_at(3, 4);
      duty_knob = 1000 * 16;
      auto_duty = 1'b1;
      run = 1'b1;
      wait_cycles(starts[i] - 5);
      boost = 1'b1;
      wait_cycles(32);
      boost = 1'b0;
      @(negedge clk);
      check_count_after(2 * int'(PERIOD), $sformatf("boost %0d cycles after enable", starts[i]));
      check_steady(1000, "after the boost at enable", 1'b1);
    end
  endtask

  task automatic test_two_phase();
    // 2 phases, min_off = 16, d = 8159, then k = 1 applied at cycle 14 of the next window.
    set_timing(1, 2, 16, PERIOD);
    do_reset();
    start_run(8159 * 16);
    wait_cycles(2 * PERIOD);
    auto_duty = 1'b0;
    shot_for(9000 * 16, 8, 14);
    wait_cycles(2 * PERIOD);
    shot_for(8159 * 16, 0, 14);
    wait_cycles(SLOT);
    shot_for(9000 * 16, 8, 14);
    wait_cycles(2 * PERIOD);
  endtask

  task automatic test_hold();
    // Held phases get no strobe.
    set_timing(PHASE_BITS, 2, 2, PERIOD);
    do_reset();
    for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_BITS'(p);
    start_run(1500 * 16);
    for (int step = 0; step < 64; step++) begin
      hold = phase_mask_t'($urandom());
      duty_knob = $urandom_range(100, 16000) * 16;
      wait_cycles(SLOT);
    end
    hold = '0;
    wait_cycles(PERIOD);
  endtask

  phase_mask_t hold_d1;
  always_ff @(posedge clk) hold_d1 <= hold;

  tb_no_strobe_held :
  assert property (@(posedge clk) disable iff (!rst_n) !fine_strobe || !hold_d1[fine_phase])
  else fail($sformatf("strobe for held phase %0d", fine_phase));

  task automatic test_random_init();
    set_timing(PHASE_BITS, 3, 3, PERIOD);
    do_reset();
    start_run(5000 * 16);
    wait_cycles(3 * PERIOD);
    test_random(1'b0);
  endtask

  // TWO JUDGEMENTS IN A ROW
  // At one phase every window designates phase 0. Runt windows leave carries, window w starts at
  // a command near the duty limit, and a runt command is first held by hm_lsb in cycle
  // W - 1 + offset of w. That judges w in its last cycles and the next window of phase 0 right
  // after it, also when the count goes to two phases at the end of w (to_two).
  task automatic carry_trial(bit shed_first, bit to_two, int min_on, int min_off, longint lead,
                             int lead_windows, longint below_limit, longint runt, int offset,
                             output bit failed);
    int breaks_before;
    int target;
    longint w_start;
    longint w_report;
    longint judged;
    longint delivered;
    longint carry_change;
    longint end_cycle;
    longint from;
    longint to;

    set_timing(shed_first ? 1 : 0, min_on, min_off, PERIOD);
    do_reset();
    reports.delete();
    carry_total_at.delete();
    check_carry = 1'b1;
    breaks_before = carry_breaks;
    start_run(lead * 16);
    if (shed_first) begin
      request_apply(0);
      wait_applied();
    end
    wait_cycles(lead_windows * PERIOD);

    // Near the duty limit from the start of w
    auto_duty = 1'b0;
    shot_for(duty_limit_of(in_force) - below_limit * 16, 0, 0);
    if (to_two) request_apply(1);
    wait_at(0, 0);
    w_start = now;

    // Runt command for three windows. The sums end in the last cycle of a period, when every
    // runt pulse is over and the next window is not yet judged.
    target = int'(PERIOD) + offset;
    shot_for(runt * 16, (target / int'(SLOT)) % NUM_PHASES, target % int'(SLOT));
    duty_knob = runt * 16;
    auto_duty = 1'b1;
    wait_cycles(3 * PERIOD);
    wait_at(NUM_PHASES - 1, int'(SLOT) - 1);
    end_cycle = now;
    wait_cycles(2);
    check_carry = 1'b0;
    failed = (carry_breaks != breaks_before);

    // Conservation after the judgement of w
    w_report = -1;
    foreach (reports[i]) begin
      if ((reports[i].cycle > w_start) && (reports[i].cycle < w_start + PERIOD)) begin
        w_report = reports[i].cycle;
      end
    end
    if (w_report < 0) begin
      fail("carry trial: window w was not judged");
      failed = 1'b1;
      return;
    end
    judged = 0;
    foreach (reports[i]) begin
      if ((reports[i].cycle > w_report) && (reports[i].cycle <= end_cycle)) begin
        judged += reports[i].base;
      end
    end
    from = (w_report + 1) * FINE;
    to = end_cycle * FINE;
    delivered = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int i = 0; i < pulses[p].size(); i++) begin
        if ((pulses[p][i].rise >= from) && (pulses[p][i].rise <= to)) begin
          delivered += pulses[p][i].fall - pulses[p][i].rise;
          if (pulses[p][i].fall > to) fail("carry trial: a pulse is open at the end");
        end
      end
      if (pin_seen[p] && (rise_at[p] <= to)) fail("carry trial: a pulse is open at the end");
    end
    carry_change = carry_total_at[end_cycle+1] - carry_total_at[w_report+1];
    if (judged != delivered + carry_change) begin
      fail($sformatf("carry trial: judged bases %0d, delivered %0d, change of carry %0d after w",
                     judged, delivered, carry_change));
      failed = 1'b1;
    end
  endtask

  task automatic test_carry_twice();
    int trials;
    int failed_trials;
    trials = (NUM_PHASES == 4) ? 2000 : 400;
    void'($value$plusargs("trials=%d", trials));
    watchdog_cycles = longint'(trials) * 14 * PERIOD + WATCHDOG_CYCLES;
    failed_trials = 0;
    carry_breaks = 0;
    for (int i = 0; i < trials; i++) begin
      bit shed_first;
      bit to_two;
      int min_on;
      int min_off;
      longint pulse;
      longint lead;
      int lead_windows;
      longint below_limit;
      longint runt;
      int offset;
      bit failed;
      shed_first = 1'($urandom_range(0, 1));
      to_two = 1'($urandom_range(0, 2) == 0);
      min_on = $urandom_range(0, 3);
      min_off = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 2) : 0;
      pulse = ((min_on == 0) ? 1 : min_on) * FINE;
      lead = $urandom_range(1, pulse - 1);
      lead_windows = $urandom_range(1, 3);
      below_limit = $urandom_range(0, 3 * FINE);
      runt = $urandom_range(1, pulse - 1);
      offset = $urandom_range(0, 4) - 4;
      carry_trial(shed_first, to_two, min_on, min_off, lead, lead_windows, below_limit, runt,
                  offset, failed);
      if (failed) begin
        failed_trials++;
        if (failed_trials <= 10) begin
          $write("carry trial %0d fails: shed %0b, two %0b, min_on %0d, min_off %0d, ", i,
                 shed_first, to_two, min_on, min_off);
          $display("lead %0d x %0d, %0d below the limit, runt %0d, offset %0d", lead,
                   lead_windows, below_limit, runt, offset);
        end
      end
    end
    $display("carry twice: %0d trials, %0d failed, %0d cycles with a carry out of bound", trials,
             failed_trials, carry_breaks);
    if (carry_breaks != 0) fail($sformatf("carry out of bound in %0d cycles", carry_breaks));
  endtask

  // STEP INTO THE TOP COUNT
  // Every active phase's first pulse that falls at the pins from the cycle the command reaches
  // them, and its first 16 pulses.
  task automatic pulses_from(int p, longint from, int count, output longint sum, output int found);
    sum = 0;
    found = 0;
    for (int i = 0; i < pulses[p].size(); i++) begin
      if ((pulses[p][i].fall >= from) && (found < count)) begin
        sum += pulses[p][i].fall - pulses[p][i].rise;
        found++;
      end
    end
  endtask

  // Steps of one LSB between k = N-2 and k = N-1, up and down, applied at three points of every
  // window, with no minimum off-time and with two cycles of it.
  task automatic test_top_boundary();
    int nph;
    int phases;
    longint window;
    longint top;
    int min_offs[2] = '{0, 2};
    int points[3];
    int count;
    int worst;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    phases = 1 << nph;
    window = PERIOD >> nph;
    top = (phases - 1) * window * FINE;
    points = '{1, int'(window / 2), int'(window - 2)};
    watchdog_cycles = WATCHDOG_CYCLES + 2 * 2 * phases * 3 * 21 * PERIOD;
    count = 0;
    worst = 0;
    foreach (min_offs[m]) begin
      set_timing(nph, 1, min_offs[m], PERIOD);
      do_reset();
      start_run((top - 1) * 16);
      auto_duty = 1'b0;
      wait_cycles(3 * PERIOD);
      for (int up = 0; up < 2; up++) begin
        longint settled;
        longint stepped;
        int failing;
        int group_worst;
        string step;
        settled = up ? top - 1 : top;
        stepped = up ? top : top - 1;
        step = $sformatf("top boundary N=%0d min_off %0d, %0d to %0d", phases, min_offs[m],
                         settled, stepped);
        failing = 0;
        group_worst = 0;
        for (int q = 0; q < phases; q++) begin
          foreach (points[j]) begin
            int at;
            longint applied;
            longint total;
            longint error;

            // Settle, then step so that the new command reaches pwm_o in cycle `at`
            shot_for(settled * 16, $urandom_range(0, NUM_PHASES - 1), 2);
            wait_cycles(2 * PERIOD);
            at = q * int'(window) + points[j];
            shot_for(stepped * 16, at / int'(SLOT), at % int'(SLOT));
            applied = (now + 4) * FINE;
            wait_cycles(17 * PERIOD + 4);

            // First pulse and first 16 pulses of every phase
            total = 0;
            for (int p = 0; p < NUM_PHASES; p++) begin
              if (active[p]) begin
                longint first;
                longint sixteen;
                int found;
                pulses_from(p, applied, 1, first, found);
                total += first;
                pulses_from(p, applied, 16, sixteen, found);
                error = sixteen - 16 * stepped;
                if ((found != 16) || (error > 1) || (error < -1)) begin
                  fail($sformatf("%s at cycle %0d: phase %0d gave %0d in %0d pulses, expected %0d",
                                 step, at, p, sixteen, found, 16 * stepped));
                end
              end
            end
            error = total - phases * stepped;
            if ((error > 1) || (error < -1)) begin
              fail($sformatf("%s at cycle %0d: %0d over the first period, expected %0d", step, at,
                             total, phases * stepped));
              failing++;
            end
            if (error < 0) error = -error;
            if (error > group_worst) group_worst = int'(error);
            count++;
          end
        end
        $display("%s: %0d of %0d steps off in the first period, worst %0d fine steps", step,
                 failing, 3 * phases, group_worst);
        if (group_worst > worst) worst = group_worst;
      end
    end
    $display("top boundary N=%0d: %0d steps, worst first-period error %0d fine steps", phases,
             count, worst);
  endtask

  // NEGATIVE TRIMS AT THE WINDOW BOUNDARY
  // Commands from eight below to eight above one window, every trim from -8 to +8, summed over
  // 16 periods. Each phase delivers its command plus its trim, except at k of 1 or more where
  // L + t < 0. That fall is clipped at the window start, because counting a phase low in the
  // cycle of its coarse fall leaves too few whole high cycles for invariant 1 in every period,
  // as the modulator document shows (Designated fall time, Trims).
  task automatic test_trim_window();
    int nph;
    longint window;
    int worst;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    window = (PERIOD >> nph) * FINE;
    watchdog_cycles = WATCHDOG_CYCLES + 3 * 17 * 20 * PERIOD;
    set_timing(nph, 2, 2, PERIOD);
    do_reset();
    start_run((window - 8) * 16);
    worst = 0;
    for (int pattern = 0; pattern < 3; pattern++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        int t;
        case (pattern)
          0: t = p % 17 - 8;
          1: t = (p + 1) % 17 - 8;
          default: t = 8 - p % 17;
        endcase
        trim[p] = TRIM_BITS'(t);
      end
      for (longint d = window - 8; d <= window + 8; d++) begin
        longint from;
        duty_knob = d * 16;
        wait_cycles(3 * PERIOD);
        from = now * FINE;
        wait_cycles(16 * PERIOD + 2);
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (active[p]) begin
            longint got;
            longint want;
            got = on_time(p, from, from + 16 * PERIOD * FINE);
            want = d + longint'($signed(trim[p]));
            if ((d >= window) && (want < d - d % window)) want = d - d % window;
            want *= 16;
            if ((got - want > 1) || (want - got > 1)) begin
              fail($sformatf("trim window: d = %0d, phase %0d trim %0d gave %0d, expected %0d", d,
                             p, $signed(trim[p]), got, want));
            end
            if (got - want > worst) worst = int'(got - want);
            if (want - got > worst) worst = int'(want - got);
          end
        end
      end
    end
    $display("trim window N=%0d: worst error over 16 periods %0d fine steps", 1 << nph, worst);
  endtask

  task automatic test_top_trim();
    // Trims at k = N-1 with min_off 0 and 31: a fall due before D's window end is placed there
    // with no code, and every other trim acts in full.
    int nph;
    longint window;
    longint top;
    int min_offs[2] = '{0, 31};
    int worst;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    window = (PERIOD >> nph) * FINE;
    top = ((1 << nph) - 1) * window;
    worst = 0;
    watchdog_cycles = WATCHDOG_CYCLES + 2 * 3 * 20 * PERIOD;
    foreach (min_offs[m]) begin
      set_timing(nph, 1, min_offs[m], PERIOD);
      do_reset();
      for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_BITS'(p % 17 - 8);
      start_run(top * 16);
      for (longint d = top; d <= top + 16; d += 8) begin
        longint from;
        duty_knob = d * 16;
        wait_cycles(3 * PERIOD);
        from = now * FINE;
        wait_cycles(16 * PERIOD + 2);
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (active[p]) begin
            longint got;
            longint want;
            got = on_time(p, from, from + 16 * PERIOD * FINE);
            want = d + longint'($signed(trim[p]));
            if (want < top) want = top;
            want *= 16;
            if ((got - want > 1) || (want - got > 1)) begin
              fail($sformatf("top trim: min_off %0d d = %0d, phase %0d trim %0d gave %0d, %s %0d",
                             min_offs[m], d, p, $signed(trim[p]), got, "expected", want));
            end
            if (got - want > worst) worst = int'(got - want);
            if (want - got > worst) worst = int'(want - got);
          end
        end
      end
    end
    $display("top trim N=%0d: worst error over 16 periods %0d fine steps", 1 << nph, worst);
  endtask

  task automatic test_tail_drop();
    // A step from k = N-1 to N-2 while a tail is pending late in its window: the tail falls at
    // once and no cycle is limited.
    int nph;
    int phases;
    longint window;
    longint top;
    longint high;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    phases = 1 << nph;
    window = (PERIOD >> nph) * FINE;
    top = (phases - 1) * window;
    high = top + window - 2 * FINE;
    watchdog_cycles = WATCHDOG_CYCLES + phases * 4 * PERIOD;
    set_timing(nph, 1, 0, PERIOD);
    do_reset();
    start_run(high * 16);
    auto_duty = 1'b0;
    wait_cycles(3 * PERIOD);
    for (int q = 0; q < phases; q++) begin
      int slot_at;
      slot_at = (q << (PHASE_BITS - nph)) % NUM_PHASES;
      limits = 0;
      shot_for((top - 1) * 16, slot_at, 4);
      wait_cycles(PERIOD >> nph);
      if (limits != 0) fail($sformatf("tail drop N=%0d: %0d limited stretches", phases, limits));
      shot_for(high * 16, slot_at, 4);
      wait_cycles(2 * PERIOD);
    end
  endtask

  // PULSE AUDIT
  // Every pulse on pwm_o, with its fine code, against the T of the command that hm_lsb held in
  // the cycle of its fall decision (one cycle before the fall, two for a committed fall) and the
  // phase's trim. A pulse off that T, or at a T that differs from d + t, is a clip. The audit also
  // counts each phase's falls in its rotation, which starts at the window two after its own. A
  // pulse that started with a count rise is left out of that count, because at four or more
  // phases, the only counts where rotations are counted, it has no designated fall.
  bit audit_on;
  bit audit_rotation;
  int audit_pulses;
  int audit_clipped;
  int audit_off;
  int audit_clip_events;
  int audit_worst_fall_count;
  longint audit_rise[NUM_PHASES];
  int audit_code[NUM_PHASES];
  longint audit_code_cycle[NUM_PHASES];
  int audit_falls[NUM_PHASES];
  bit audit_rotation_seen[NUM_PHASES];
  bit pulse_count_risen[NUM_PHASES];  // set by the count rise check
  duty_t duty_hist[3];
  phase_mask_t pwm_last;

  function automatic longint time_of(longint d, longint t, int nph);
    longint window;
    longint pulse;
    window = (PERIOD >> nph) * FINE;
    pulse = ((in_force.min_on == 0) ? 1 : in_force.min_on) * FINE;
    if (pulse > longint'(in_force.max_on) * FINE) pulse = longint'(in_force.max_on) * FINE;
    if ((d < window) && (d > 0) && (d < pulse)) return pulse;
    return expect_on(d, t, nph);
  endfunction

  // At k from 1 to N - 2 a fall due before D's window start happens there, so with L + t < 0
  // the pulse lasts from its rise to that start, or T when it rose later than T before it.
  function automatic bit early_clip(longint d, longint t, int nph);
    longint window;
    longint k;
    window = (PERIOD >> nph) * FINE;
    k = d / window;
    return (k >= 1) && (k <= (1 << nph) - 2) && (d + t < k * window);
  endfunction

  // At k from 1 to N - 2 a pulse falls at T, at its own window start when T is due before it,
  // and at the latest with code 31 in the cycle that starts the next window.
  function automatic longint inner_on(longint d, longint t, int nph, longint to_start);
    longint window;
    longint k;
    longint value;
    window = (PERIOD >> nph) * FINE;
    k = d / window;
    value = d + t;
    if (value > longint'(in_force.max_on) * FINE) value = longint'(in_force.max_on) * FINE;
    if ((k < 1) || (k > (1 << nph) - 2)) return time_of(d, t, nph);
    if (value < to_start * FINE) return to_start * FINE;
    if (value > (to_start + (PERIOD >> nph)) * FINE + FINE - 1) begin
      return (to_start + (PERIOD >> nph)) * FINE + FINE - 1;
    end
    return value;
  endfunction

  always @(negedge clk) begin
    duty_hist[2] = duty_hist[1];
    duty_hist[1] = duty_hist[0];
    duty_hist[0] = duty_lsb;
    if (fine_strobe) begin
      audit_code[fine_phase] = int'(fine_code);
      audit_code_cycle[fine_phase] = now;
    end
    if (audit_on && evt.clip) audit_clip_events++;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (pwm[p] && !pwm_last[p]) audit_rise[p] = now;
      if (!pwm[p] && pwm_last[p] && audit_on) begin
        longint on;
        longint t;
        longint want1;
        longint want2;
        longint to_start;
        t = longint'($signed(trim[p]));
        on = (now - audit_rise[p]) * FINE;
        to_start = (p * SLOT - (longint'(tb.slot) * SLOT + longint'(tb.cycle) - (now - audit_rise[p]))
                    ) % PERIOD;
        if (to_start <= 0) to_start += PERIOD;
        if ((audit_code_cycle[p] == now) || (audit_code_cycle[p] == now - 1)) begin
          on += audit_code[p];
        end
        want1 = inner_on(longint'(duty_hist[1]), t, in_force.nph, to_start);
        want2 = inner_on(longint'(duty_hist[2]), t, in_force.nph, to_start);
        audit_pulses++;
        if (!pulse_count_risen[p]) audit_falls[p]++;
        if ((on - want1 <= 1) && (want1 - on <= 1)) begin
          if (want1 != longint'(duty_hist[1]) + t) audit_clipped++;
        end else if ((on - want2 <= 1) && (want2 - on <= 1)) begin
          if (want2 != longint'(duty_hist[2]) + t) audit_clipped++;
        end else begin
          audit_clipped++;
          audit_off++;
          if (audit_off <= 10) begin
            $display("cycle %0d: phase %0d on %0d, T %0d or %0d", now, p, on, want1, want2);
          end
        end
      end
      // rotation of phase p: from the start of the window two after its own
      if (audit_on && audit_rotation && tb.window_start && active[p] && (in_force.nph >= 2) &&
          (phase_idx_t'(tb.slot) == phase_idx_t'(p + 2 * window_slots(in_force.nph)))) begin
        if (audit_rotation_seen[p] && (audit_falls[p] > audit_worst_fall_count)) begin
          audit_worst_fall_count = audit_falls[p];
        end
        if (audit_rotation_seen[p] && (audit_falls[p] > 1)) begin
          fail($sformatf("phase %0d fell %0d times in its rotation", p, audit_falls[p]));
        end
        audit_falls[p] = 0;
        audit_rotation_seen[p] = 1'b1;
      end
    end
    pwm_last = pwm;
  end

  task automatic audit_start(bit rotation);
    audit_rotation = rotation;
    audit_pulses = 0;
    audit_clipped = 0;
    audit_off = 0;
    audit_clip_events = 0;
    audit_worst_fall_count = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      audit_falls[p] = 0;
      audit_rotation_seen[p] = 1'b0;
    end
    audit_on = 1'b1;
  endtask

  // Stops the audit once every clip has been signalled.
  task automatic audit_stop(string label, bit off_allowed);
    wait_cycles(2 * PERIOD);
    audit_on = 1'b0;
    $display("%s: %0d pulses, %0d clipped (%0d off their T), %0d clip events", label,
             audit_pulses, audit_clipped, audit_off, audit_clip_events);
    if (audit_clip_events != audit_clipped) begin
      fail($sformatf("%s: %0d clip events for %0d clipped pulses", label, audit_clip_events,
                     audit_clipped));
    end
    if (!off_allowed && (audit_off != 0)) begin
      fail($sformatf("%s: %0d pulses off the T of their fall decision", label, audit_off));
    end
  endtask

  // STEPS ACROSS K = 0 AND K = 1
  // Steps of one LSB between 32 * W - 1 and 32 * W at every cycle of one window, up and down,
  // with no minimum off-time and with 8 cycles of it. Only a step down whose first decision is
  // the last cycle of a window may clip, once.
  task automatic test_zero_step();
    int nph;
    int phases;
    longint window;
    longint step_edge;
    int min_offs[2] = '{0, 8};
    int count;
    int worst;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    phases = 1 << nph;
    window = PERIOD >> nph;
    step_edge = window * FINE;
    watchdog_cycles = WATCHDOG_CYCLES + 2 * 2 * window * 6 * PERIOD;
    count = 0;
    worst = 0;
    foreach (min_offs[m]) begin
      set_timing(nph, 1, min_offs[m], PERIOD);
      do_reset();
      start_run((step_edge - 1) * 16);
      wait_cycles(SLOT + 2);
      auto_duty = 1'b0;
      wait_cycles(3 * PERIOD);
      for (int up = 0; up < 2; up++) begin
        longint settled;
        longint stepped;
        settled = up ? step_edge - 1 : step_edge;
        stepped = up ? step_edge : step_edge - 1;
        for (int point = 0; point < int'(window); point++) begin
          int at;
          int q;
          int clips_before;
          int clips_want;
          longint applied;
          longint total;
          longint error;
          string step;
          step = $sformatf("zero step N=%0d min_off %0d, %0d to %0d at cycle %0d", phases,
                           min_offs[m], settled, stepped, point);

          // Settle, then step so that the first decision on the new command is in cycle point-1
          shot_for(settled * 16, $urandom_range(0, NUM_PHASES - 1), 2);
          wait_cycles(2 * PERIOD);
          q = $urandom_range(0, phases - 1);
          at = q * int'(window) + point;
          clips_before = clips;
          shot_for(stepped * 16, at / int'(SLOT), at % int'(SLOT));
          applied = (now + 4) * FINE;
          wait_cycles(2 * PERIOD + 4);
          clips_want = (!up && (point == 0)) ? 1 : 0;
          if (clips - clips_before != clips_want) begin
            fail($sformatf("%s: %0d clip events, expected %0d", step, clips - clips_before,
                           clips_want));
          end

          // First pulse of every phase
          total = 0;
          for (int p = 0; p < NUM_PHASES; p++) begin
            if (active[p]) begin
              longint first;
              int found;
              pulses_from(p, applied, 1, first, found);
              error = first - stepped;
              if ((found != 1) || (error > 1) || (error < -1)) begin
                fail($sformatf("%s: phase %0d first pulse %0d, expected %0d", step, p, first,
                               stepped));
              end
              total += first;
            end
          end
          error = total - phases * stepped;
          if ((error > 1) || (error < -1)) begin
            fail($sformatf("%s: %0d over the first pulses, expected %0d", step, total,
                           phases * stepped));
          end
          if (error < 0) error = -error;
          if (error > worst) worst = int'(error);
          count++;
        end
      end
    end
    $display("zero step N=%0d: %0d steps, worst sum error %0d fine steps", phases, count, worst);
  endtask

  // DITHER ACROSS K = 0 AND K = 1
  // A new command at cycle 8 of every slot within 8 fine steps of 32 * W - 3, and trims from -20
  // to +20, at 16 and 8 phases.
  task automatic test_zero_dither();
    for (int pass = 0; pass < 2; pass++) begin
      int nph;
      longint centre;
      string label;
      nph = PHASE_BITS - pass;
      centre = (PERIOD >> nph) * FINE - 3;
      label = $sformatf("zero dither N=%0d", 1 << nph);
      set_timing(nph, 2, 2, PERIOD);
      do_reset();
      for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_BITS'($urandom_range(0, 40) - 20);
      start_run(centre * 16);
      wait_cycles(3 * PERIOD);
      audit_start(1'b1);
      repeat (40 * NUM_PHASES) begin
        wait_cycles(SLOT);
        duty_knob = (centre + $urandom_range(0, 16) - 8) * 16 + $urandom_range(0, 15);
      end
      duty_knob = centre * 16;
      audit_stop(label, 1'b0);
      if (audit_worst_fall_count != 1) begin
        fail($sformatf("%s: at most %0d falls of a phase in a rotation", label,
                       audit_worst_fall_count));
      end
    end
  endtask

  // COMMIT AND THEN K = 1
  // Phase 5 is the head of window 4 at 1019 with a trim of +10, so its fall is committed with
  // x = 0 and code 5 in cycle 30. The command of cycle 31 is 1024, whose edge phase is phase 5
  // again. Then the same commit with a boost from cycle 31.
  task automatic test_zero_commit();
    for (int pass = 0; pass < 2; pass++) begin
      int strobes_seen;
      int code_seen;
      bit done_seen;
      bit high_before;
      set_timing(PHASE_BITS, 2, 4, PERIOD);
      do_reset();
      trim[5] = TRIM_BITS'(10);
      start_run(1019 * 16);
      wait_cycles(SLOT + 2);
      auto_duty = 1'b0;
      wait_cycles(3 * PERIOD);
      wait_at(4, 0);
      if (!pwm[5]) fail("zero commit: phase 5 is not high at the start of window 4");
      high_before = 1'b1;
      strobes_seen = 0;
      code_seen = 0;
      done_seen = 1'b0;
      while (!((int'(tb.slot) == 5) && (int'(tb.cycle) == 3))) begin
        // 1024 reaches hm_lsb in cycle 31, or a boost comes into force there
        if ((pass == 0) && (int'(tb.slot) == 4) && (int'(tb.cycle) == 28)) begin
          shot_req = 1'b1;
          shot_value = 1024 * 16;
        end
        if ((pass == 1) && (int'(tb.cycle) == 31)) boost = 1'b1;
        if (fine_strobe && (fine_phase == 5)) begin
          strobes_seen++;
          code_seen = int'(fine_code);
        end
        if (u_lsb.des_done) done_seen = 1'b1;
        if ((int'(tb.slot) == 5) && (int'(tb.cycle) == 0) && pwm[5]) begin
          fail($sformatf("zero commit pass %0d: phase 5 high at the start of window 5", pass));
        end
        if ((int'(tb.slot) == 4) && high_before && !pwm[5]) begin
          fail($sformatf("zero commit pass %0d: phase 5 fell in cycle %0d of window 4", pass,
                         tb.cycle));
        end
        high_before = pwm[5];
        @(negedge clk);
      end
      if ((strobes_seen != 1) || (code_seen != 5)) begin
        fail($sformatf("zero commit pass %0d: %0d strobes for phase 5, last code %0d", pass,
                       strobes_seen, code_seen));
      end
      if ((pass == 0) && !done_seen) fail("zero commit: the committed edge phase was not seen");
      wait_cycles(SLOT);
      boost = 1'b0;
      wait_cycles(2 * PERIOD);
      trim[5] = '0;
    end
  endtask

  // NO SECOND PULSE IN A WINDOW
  // 300 with the head of window 3 (phase 4) falling at cycle 9, then 1100 from decision 10. The
  // fallen head stays E and low to the end of its window, because phase 5 is free to make k and
  // so no count rise is due. Phase 5 rises as the new head on the first decision on 1100 with no
  // limited cycle, the one phase high until window 5. Its T is then due before its own window
  // start, so it falls there as the one clipped pulse.
  task automatic test_zero_refall();
    int min_offs[2] = '{0, 8};
    foreach (min_offs[m]) begin
      int limits_before;
      int low_cycles;
      low_cycles = 0;
      set_timing(PHASE_BITS, 0, min_offs[m], PERIOD);
      do_reset();
      start_run(300 * 16);
      wait_cycles(SLOT + 2);
      auto_duty = 1'b0;
      wait_cycles(3 * PERIOD);
      audit_start(1'b1);
      limits_before = limits;
      shot_for(1100 * 16, 3, 11);
      while (!((int'(tb.slot) == 4) && (int'(tb.cycle) == 2))) begin
        if ((int'(tb.slot) == 3) && (int'(tb.cycle) >= 10) && pwm[4]) begin
          fail($sformatf("zero refall min_off %0d: phase 4 high again in cycle %0d of window 3",
                         min_offs[m], tb.cycle));
        end
        if (((int'(tb.slot) == 3) && (int'(tb.cycle) >= 11)) || (int'(tb.slot) == 4)) begin
          if (!pwm[5] || ($countones(pwm) != 1)) low_cycles++;
        end
        @(negedge clk);
      end
      if (low_cycles != 0) begin
        fail($sformatf("zero refall min_off %0d: %0d cycles from the step to window 4 %s",
                       min_offs[m], low_cycles, "without phase 5 alone high"));
      end
      if (!pwm[5] || pwm[4]) begin
        fail($sformatf("zero refall min_off %0d: %b at the start of window 4", min_offs[m],
                       pwm));
      end
      audit_stop($sformatf("zero refall min_off %0d", min_offs[m]), 1'b0);
      if (audit_clipped != 1) begin
        fail($sformatf("zero refall: %0d clipped pulses, expected phase 5 alone", audit_clipped));
      end
      if (limits != limits_before) begin
        fail($sformatf("zero refall: %0d limited stretches", limits - limits_before));
      end
      if (audit_worst_fall_count > 1) fail("zero refall: a phase fell twice in its rotation");
    end
  endtask

  // STEP TO K = N-1 AFTER A FALL IN THE WINDOW
  // At four or more phases a head pulse of 4 cycles (128) and then k = N-1 from decision 10 of
  // the window of slot 8. At four and two phases, k = N-1 with the tail falling in the middle of
  // that window, then 0 at decision 10 of the next slot and k = N-1 again one slot later. The
  // invariant 1 assertion checks k or k+1 in every cycle, and no cycle may be limited.
  task automatic test_head_top();
    int nph;
    int shed;
    longint window;
    longint top;
    int middle;
    int limits_before;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    shed = PHASE_BITS - nph;
    window = PERIOD >> nph;
    top = ((1 << nph) - 1) * window * FINE + window * FINE / 2;
    middle = 8 + (1 << shed) / 2;

    if (nph >= 2) begin
      set_timing(nph, 2, 2, PERIOD);
      do_reset();
      start_run(128 * 16);
      wait_cycles(SLOT + 2);
      auto_duty = 1'b0;
      wait_cycles(3 * PERIOD);
      limits_before = limits;
      shot_for(top * 16, 8, 11);
      wait_at(8, 12);
      if ((high_count != (1 << nph) - 1) && (high_count != (1 << nph))) begin
        fail($sformatf("head top nph %0d: %0d phases high after the step", nph, high_count));
      end
      wait_cycles(2 * PERIOD);
      if (limits != limits_before) begin
        fail($sformatf("head top nph %0d: %0d limited stretches", nph, limits - limits_before));
      end
    end

    if (nph <= 2) begin
      set_timing(nph, 2, 2, PERIOD);
      do_reset();
      start_run(top * 16);
      wait_cycles(SLOT + 2);
      auto_duty = 1'b0;
      wait_cycles(3 * PERIOD);
      limits_before = limits;
      shot_for(0, middle, 11);
      shot_for(top * 16, middle + 1, 11);
      wait_at(middle + 1, 12);
      if ((high_count != (1 << nph) - 1) && (high_count != (1 << nph))) begin
        fail($sformatf("tail top nph %0d: %0d phases high after the step", nph, high_count));
      end
      wait_cycles(2 * PERIOD);
      if (limits != limits_before) begin
        fail($sformatf("tail top nph %0d: %0d limited stretches", nph, limits - limits_before));
      end
    end
  endtask

  // HEAD FALLEN IN THE FIRST CYCLE OF ITS WINDOW
  // k = 2, then k = 0 from the last decision of the window before slot 8, so the head of that
  // window, high since an earlier window, falls in its first cycle. k = 1 follows from decision
  // 10. The head stays low through its window and its own, because the phase after it carries
  // the count from cycle 11 and so no count rise is due, and no phase has two designated falls in
  // its rotation.
  task automatic test_head_carry();
    int nph;
    int step;
    longint window;
    int head;
    int next;
    int limits_before;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    step = 1 << (PHASE_BITS - nph);
    window = PERIOD >> nph;
    head = 8 + step;
    next = 8 + 2 * step;
    set_timing(nph, 2, 2, PERIOD);
    do_reset();
    start_run((2 * 32 + 30) * window * 16);
    wait_cycles(SLOT + 2);
    auto_duty = 1'b0;
    wait_cycles(3 * PERIOD);
    audit_start(1'b1);
    limits_before = limits;
    shot_for(500 * window / 32 * 16, 8, 0);
    fork
      shot_for(1500 * window / 32 * 16, 8, 11);
    join_none
    wait_at(8, 1);
    for (longint c = 1; c < 2 * window; c++) begin
      if (pwm[head]) begin
        fail($sformatf("head carry nph %0d: phase %0d high in cycle %0d after its fall", nph,
                       head, c));
      end
      if ((c >= 11) && (c < window) && (!pwm[next] || ($countones(pwm) != 1))) begin
        fail($sformatf("head carry nph %0d: %b in cycle %0d of the window, k = 1", nph, pwm, c));
      end
      @(negedge clk);
    end
    if (limits != limits_before) fail($sformatf("head carry nph %0d: limited", nph));
    audit_stop($sformatf("head carry nph %0d", nph), 1'b1);
    if (audit_worst_fall_count > 1) begin
      fail($sformatf("head carry nph %0d: a phase fell twice in its rotation", nph));
    end
  endtask

  // RUNT FALL IN A JUDGED WINDOW
  // 1040 with min_on = 12 after 1020, so the rises stay at the window starts (L < 32) and D = 4
  // falls at cycle 0, and then 300 or 100 from decision 10 of window 4. The head, phase 5, high
  // since the window start, falls after exactly P with a clip.
  task automatic test_zero_runt();
    longint runts_to[2] = '{300, 100};
    foreach (runts_to[i]) begin
      int clips_before;
      set_timing(PHASE_BITS, 12, 2, PERIOD);
      do_reset();
      start_run(1020 * 16);
      wait_cycles(2 * PERIOD);
      duty_knob = 1040 * 16;
      wait_cycles(SLOT + 2);
      auto_duty = 1'b0;
      wait_cycles(3 * PERIOD);
      shot_for(runts_to[i] * 16, 4, 11);
      clips_before = clips;
      wait_at(4, 11);
      if (!pwm[5]) fail("zero runt: phase 5 is not high at the step");
      wait_at(4, 13);
      if (pwm[5]) fail("zero runt: phase 5 did not fall after the minimum pulse");
      wait_cycles(4);
      if (clips - clips_before != 1) begin
        fail($sformatf("zero runt to %0d: %0d clip events, expected 1", runts_to[i],
                       clips - clips_before));
      end
      wait_cycles(PERIOD);
    end
  endtask

  // EVERY CLIPPED FALL COUNTED
  // A step from 5000 to 1100 while D is high, a boost that ends at 500, and full scale to zero.
  // Every pulse that falls after the step at another on-time than the new command is a clip.
  task automatic test_clip_count();
    set_timing(PHASE_BITS, 2, 2, PERIOD);
    do_reset();
    begin
      int clips_at_reset;
      clips_at_reset = clips;
      wait_cycles(4);
      if (clips != clips_at_reset) begin
        fail($sformatf("clip count: %0d clip events after reset", clips - clips_at_reset));
      end
    end
    start_run(5000 * 16);
    wait_cycles(SLOT + 2);
    auto_duty = 1'b0;
    wait_cycles(3 * PERIOD);
    audit_start(1'b0);
    shot_for(1100 * 16, 4, 11);
    audit_stop("clip count, 5000 to 1100", 1'b1);
    shot_for(500 * 16, 6, 11);
    wait_cycles(2 * PERIOD);
    audit_start(1'b0);
    wait_at(7, 3);
    boost = 1'b1;
    wait_cycles(SLOT + 5);
    boost = 1'b0;
    audit_stop("clip count, boost end at 500", 1'b1);
    shot_for(16320 * 16, 2, 2);
    wait_cycles(3 * PERIOD);
    audit_start(1'b0);
    shot_for(0, 3, 5);
    audit_stop("clip count, full scale to zero", 1'b1);
  endtask

  // LAZY HEAD
  // 1500 (k = 1, L = 476) and then 2148 (k = 2, L = 100) from decision 8 of window 4 while D = 4
  // is high. The new head, phase 6, waits until the cycles left in the window are at most
  // h = (L >> 5) + 1 = 4, so it rises at cycle 28.
  task automatic test_lazy_head();
    set_timing(PHASE_BITS, 2, 2, PERIOD);
    do_reset();
    start_run(1500 * 16);
    wait_cycles(SLOT + 2);
    auto_duty = 1'b0;
    wait_cycles(3 * PERIOD);
    shot_for(2148 * 16, 4, 9);
    while (!((int'(tb.slot) == 4) && (int'(tb.cycle) == 28))) begin
      if (int'(tb.slot) == 4 && int'(tb.cycle) >= 9 && pwm[6]) begin
        fail($sformatf("lazy head: phase 6 high in cycle %0d of window 4", tb.cycle));
      end
      if (int'(tb.slot) == 4 && int'(tb.cycle) >= 9 && !pwm[4]) begin
        fail($sformatf("lazy head: D = 4 low in cycle %0d of window 4", tb.cycle));
      end
      @(negedge clk);
    end
    if (!pwm[6]) fail("lazy head: phase 6 did not rise at cycle 28 of window 4");
    wait_cycles(2 * PERIOD);
  endtask

  // DITHER ACROSS THE INNER BOUNDARIES OF K
  // Every boundary between k and k + 1 for k from 1 to N - 3. First the command just below the
  // boundary, and then a constant duty half an LSB below it, which the requantizer turns into
  // the two commands in alternate windows, with zero trim and the duty at one of four cycles of
  // the slot. Then a new command every slot at a random cycle, alternately up to 6 below and up
  // to 6 above the boundary, with random trims from -8 to +8. No phase may fall twice in its
  // rotation, every pulse off the T of its fall decision must be a counted clip, and the constant
  // duty must give N (b - 1/2) a period.
  task automatic test_cross();
    int nph;
    int phases;
    longint window;
    int min_offs[2] = '{0, 8};
    int starts[4] = '{1, 4, 17, 31};
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    phases = 1 << nph;
    window = (PERIOD >> nph) * FINE;
    watchdog_cycles = WATCHDOG_CYCLES + longint'(phases) * 2 * 40 * PERIOD;
    foreach (min_offs[m]) begin
      for (int k = 1; k <= phases - 3; k++) begin
        longint boundary;
        longint total;
        string label;
        boundary = longint'(k + 1) * window;
        label = $sformatf("cross N=%0d min_off %0d at %0d", phases, min_offs[m], boundary);

        // Constant duty of boundary - 1/2, after the command below the boundary
        set_timing(nph, 2, min_offs[m], PERIOD);
        do_reset();
        trim = '0;
        duty_at = starts[k % 4];
        start_run((boundary - 1) * 16);
        wait_cycles(4 * PERIOD);
        duty_knob = boundary * 16 - 8;
        wait_cycles(3 * PERIOD);
        audit_start(1'b1);
        wait_cycles(16 * PERIOD);
        total = 0;
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (active[p]) total += on_time(p, (now - 16 * PERIOD) * FINE, now * FINE);
        end
        if ((total - phases * 8 * (2 * boundary - 1) > 16) ||
            (phases * 8 * (2 * boundary - 1) - total > 16)) begin
          fail($sformatf("%s: %0d over 16 periods, expected %0d", label, total,
                         phases * 8 * (2 * boundary - 1)));
          for (int p = 0; p < NUM_PHASES; p++) begin
            if (active[p]) begin
              $display("  phase %0d: %0d", p, on_time(p, (now - 16 * PERIOD) * FINE, now * FINE));
            end
          end
        end
        audit_stop({label, ", constant"}, 1'b0);
        if (audit_clipped != 0) fail($sformatf("%s: %0d clipped pulses", label, audit_clipped));
        if (audit_worst_fall_count != 1) begin
          fail($sformatf("%s: up to %0d falls of a phase in a rotation", label,
                         audit_worst_fall_count));
        end

        // Walk across it
        for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_BITS'($urandom_range(0, 16) - 8);
        auto_duty = 1'b0;
        wait_cycles(PERIOD);
        audit_start(1'b1);
        for (int i = 0; i < 8 * NUM_PHASES; i++) begin
          longint command;
          command = (i % 2 == 0) ? boundary - 1 - $urandom_range(0, 5) :
                                   boundary + $urandom_range(0, 5);
          wait_at(i % NUM_PHASES, $urandom_range(0, SLOT - 1));
          shot_req = 1'b1;
          shot_value = command * 16;
          @(negedge clk);
        end
        // A clip of one fine step passes the audit's tolerance, so only the clips are bounded.
        wait_cycles(2 * PERIOD);
        audit_on = 1'b0;
        $display("%s, walk: %0d pulses, %0d clipped, %0d clip events", label, audit_pulses,
                 audit_clipped, audit_clip_events);
        if (audit_clip_events < audit_clipped) begin
          fail($sformatf("%s, walk: %0d clip events for %0d clipped pulses", label,
                         audit_clip_events, audit_clipped));
        end
        if (audit_worst_fall_count != 1) begin
          fail($sformatf("%s, walk: up to %0d falls of a phase in a rotation", label,
                         audit_worst_fall_count));
        end
        auto_duty = 1'b1;
      end
    end
  endtask

  // HEAD WITH A NEGATIVE L + T AT K = 1
  // The phase before D has a trim of +50 and the head after D one of -48. After 32 W + 76 the
  // rises have moved late, 32 W + 20 follows, and 32 W + 40 from decision 11 of window 4 makes D
  // commit its fall to the next window start. The head must still rise in window 4 and pulse
  // once by the end of its own window, at 16, 8 and 4 phases.
  task automatic test_head_trim();
    for (int nph = PHASE_BITS; nph >= PHASE_BITS - 2; nph--) begin
      int step;
      int behind;
      int head;
      int found;
      longint window;
      longint mark;
      step = window_slots(nph);
      window = (PERIOD >> nph) * FINE;
      behind = 4 - step;
      head = 4 + step;
      set_timing(nph, 2, 2, PERIOD);
      do_reset();
      trim = '0;
      trim[behind] = TRIM_BITS'(50);
      trim[head] = TRIM_BITS'(-48);
      start_run((window + 76) * 16);
      wait_cycles(8 * PERIOD);
      duty_knob = (window + 20) * 16;
      wait_cycles(2 * PERIOD);
      auto_duty = 1'b0;
      shot_for((window + 40) * 16, 4, 11);
      mark = now * FINE;
      wait_at((head + step) % NUM_PHASES, 2);
      found = 0;
      foreach (pulses[head][i]) begin
        if (pulses[head][i].fall > mark) found++;
      end
      if (found != 1) begin
        fail($sformatf("head trim N=%0d: phase %0d has %0d pulses in its rotation", 1 << nph,
                       head, found));
      end
      wait_cycles(2 * PERIOD);
    end
  endtask

  // CARRIES ACROSS K = 1
  // Runt commands leave carries in every slot, then the command goes to 1019, where a carry of 5
  // or more lifts its window to k = 1. Every carry must be settled within a period, and the
  // steady state after it has no clip.
  task automatic test_zero_carry();
    for (int trial = 0; trial < 8; trial++) begin
      int clips_before;
      set_timing(PHASE_BITS, 1, 0, PERIOD);
      do_reset();
      start_run((20 + trial) * 16 + $urandom_range(0, 15));
      wait_cycles(3 * PERIOD + $urandom_range(0, PERIOD));
      duty_knob = 1019 * 16;
      wait_cycles(2 * PERIOD);
      for (int j = 0; j < NUM_PHASES; j++) begin
        if (u_sdq.carry_q[j] != 0) begin
          fail($sformatf("zero carry trial %0d: carry %0d is %0d two periods after the step",
                         trial, j, u_sdq.carry_q[j]));
        end
      end
      clips_before = clips;
      wait_cycles(2 * PERIOD);
      if (clips != clips_before) begin
        fail($sformatf("zero carry trial %0d: %0d clips at a steady 1019", trial,
                       clips - clips_before));
      end
    end
  endtask

  // FALL AT THE MAXIMUM ON-TIME
  // k = N-1 with max_on half a window past the N-1 windows that a phase is high for up to the end
  // of its own window, and the command at the duty limit. Every tail's extended fall then lands on
  // its maximum on-time with code 0. Nothing is limited and nothing is clipped.
  task automatic test_tail_limit();
    int nph;
    int phases;
    longint window;
    int max_on;
    longint d;
    longint from;
    longint to;
    int limits_before;
    int clips_before;
    string label;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    phases = 1 << nph;
    window = PERIOD >> nph;
    max_on = int'((phases - 1) * window + window / 2);
    d = longint'(max_on) * FINE;
    label = $sformatf("tail limit N=%0d max_on %0d", phases, max_on);
    set_timing(nph, 2, 2, max_on);
    do_reset();
    if ((duty_limit_of(in_force) / 16 != d) || ((d >> (DUTY_BITS - nph)) != phases - 1)) begin
      fail($sformatf("%s: d = %0d is not the duty limit at k = N-1", label, d));
    end
    start_run(d * 16);
    wait_cycles(3 * PERIOD);

    limits_before = limits;
    clips_before = clips;
    from = (now + 1) * FINE;
    wait_cycles(2 * PERIOD);
    to = (now + 1) * FINE;
    if (limits != limits_before) begin
      fail($sformatf("%s: %0d limit events in two periods, expected 0", label,
                     limits - limits_before));
    end
    if (clips != clips_before) begin
      fail($sformatf("%s: %0d clip events in two periods, expected 0", label,
                     clips - clips_before));
    end

    // One pulse of d per phase and period
    wait_cycles(4);
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (active[p]) begin
        int found;
        found = 0;
        for (int i = 0; i < pulses[p].size(); i++) begin
          if ((pulses[p][i].fall >= from) && (pulses[p][i].fall < to)) begin
            longint on;
            on = pulses[p][i].fall - pulses[p][i].rise;
            found++;
            if (on != d) fail($sformatf("%s: phase %0d on %0d, expected %0d", label, p, on, d));
          end
        end
        if (found != 2) begin
          fail($sformatf("%s: phase %0d fell %0d times in two periods", label, p, found));
        end
      end
    end
  endtask

  // DITHER ACROSS AN MSB BOUNDARY ABOVE K = 1
  // run_i rises on a constant duty half a step below the centre, which the requantizer turns into
  // centre - 1 and centre in alternate windows, once from every 32nd cycle of the first window.
  // With +walk the command moves every slot within 6 of the centre instead, after one start. Every
  // pulse must have the T of the command at its fall decision or be a counted clip, and every
  // phase falls once in each rotation. The alternation gives half the windows each value, so the
  // period total is N times the duty at every count.
  task automatic test_cross_run();
    int nph;
    int phases;
    int window;
    int step;
    int trials;
    int starts_off;
    longint centre;
    longint duty18;
    longint low;
    longint high;
    bit walk;
    string label;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    phases = 1 << nph;
    window = int'(PERIOD >> nph);
    centre = 2 * window * FINE;
    void'($value$plusargs("centre=%d", centre));
    walk = $test$plusargs("walk");
    duty18 = centre * 16 - 8;
    step = (window >= 32) ? window / 32 : 1;
    trials = walk ? 1 : window / step;
    low = phases * duty18 / 16 - 1;
    high = phases * duty18 / 16 + 1;
    watchdog_cycles = WATCHDOG_CYCLES + longint'(trials) * 8 * PERIOD;
    starts_off = 0;

    for (int trial = 0; trial < trials; trial++) begin
      int at;
      at = trial * step;
      label = $sformatf("cross N=%0d at %0d%s, run from cycle %0d", phases, centre,
                        walk ? ", walk" : "", at);
      set_timing(nph, 2, 2, PERIOD);
      do_reset();
      wait_at(at / int'(SLOT), at % int'(SLOT));
      start_run(duty18);
      wait_cycles(3 * PERIOD);
      audit_start(1'b1);

      if (walk) begin
        repeat (8 * NUM_PHASES) begin
          duty_knob = (centre + $urandom_range(0, 12) - 6) * 16;
          wait_cycles(SLOT);
        end
        duty_knob = duty18;

        // A step down that lands on the fall decision of a pulse already past its new T makes
        // that fall at once with no code. It is a counted clip, off its T or within the audit's
        // one fine step of it, so the walk bounds the clipped pulses by the clip events.
        wait_cycles(2 * PERIOD);
        audit_on = 1'b0;
        $display("%s: %0d pulses, %0d clipped (%0d off their T), %0d clip events", label,
                 audit_pulses, audit_clipped, audit_off, audit_clip_events);
        if (audit_clip_events < audit_clipped) begin
          fail($sformatf("%s: %0d clip events for %0d clipped pulses", label, audit_clip_events,
                         audit_clipped));
        end
      end else begin
        longint from;
        longint totals[2];
        from = (now + 1) * FINE;
        wait_cycles(2 * PERIOD + 2);
        foreach (totals[m]) begin
          totals[m] = 0;
          for (int p = 0; p < NUM_PHASES; p++) begin
            if (active[p]) begin
              totals[m] += on_time(p, from + m * PERIOD * FINE, from + (m + 1) * PERIOD * FINE);
            end
          end
        end
        if ((totals[0] < low) || (totals[0] > high) || (totals[1] < low) ||
            (totals[1] > high)) begin
          starts_off++;
          fail($sformatf("%s: periods delivered %0d and %0d, expected %0d to %0d", label,
                         totals[0], totals[1], low, high));
        end
        audit_stop(label, 1'b0);
      end
      if (audit_worst_fall_count != 1) begin
        fail($sformatf("%s: at most %0d falls of a phase in a rotation", label,
                       audit_worst_fall_count));
      end
    end
    if (!walk) begin
      $display("cross N=%0d at %0d: %0d of %0d run starts off the duty", phases, centre,
               starts_off, trials);
    end
  endtask

  // RUNT WINDOWS
  // Every window from the next period start, for a steady requantized input b with every carry 0
  // at that start, against the runt carry rules. Each window must give E (the head at k = 0) the
  // pulse of its judgement and no other phase a pulse, carry one report with its slot, served
  // carry and adjustment, and show its command on evt_o.duty in every cycle. A runt input is held
  // below k = 1, so every window stays at k = 0.
  longint model_carry[NUM_PHASES];
  int window_fails;

  // Only the first few window mismatches are printed, so that the totals below stay visible.
  task automatic window_fail(string what);
    window_fails++;
    if (window_fails <= 8) fail(what);
  endtask

  task automatic check_runt_windows(longint b, int periods, string label, output longint start);
    int nph;
    int phases;
    int step;
    longint window;
    longint pulse;
    longint limit;
    longint base;
    longint top;
    int runts_before;
    int clips_before;
    int limits_before;
    int runts_want;
    phase_mask_t last;
    nph = in_force.nph;
    phases = 1 << nph;
    step = window_slots(nph);
    window = PERIOD >> nph;
    pulse = min_pulse_of(in_force);
    limit = duty_limit_of(in_force) / 16;
    base = (b > limit) ? limit : b;
    top = limit;
    if ((base < pulse) && (window * FINE - 1 < top)) top = window * FINE - 1;
    runts_want = 0;
    window_fails = 0;

    last = pwm;
    @(negedge clk);
    while (!tb.period_start) begin
      last = pwm;
      @(negedge clk);
    end
    start = now;
    runts_before = runts;
    clips_before = clips;
    limits_before = limits;

    for (int w = 0; w < periods * phases; w++) begin
      int des;
      int edge_phase;
      int reports_seen;
      longint duty_off_at;
      longint duty_seen;
      longint c;
      longint cmd;
      longint served;
      longint adjust;
      longint deliver;
      int high[NUM_PHASES];
      int rises[NUM_PHASES];
      int code[NUM_PHASES];
      des = (w % phases) * step;
      edge_phase = (phases >= 4) ? (des + step) % NUM_PHASES : des;

      // Judgement by the rules
      c = model_carry[des];
      cmd = base + c;
      if (cmd < 0) cmd = 0;
      if (cmd > top) cmd = top;
      served = cmd - base;
      adjust = 0;
      deliver = 0;
      if (cmd >= window * FINE) begin
        window_fail($sformatf("%s: window %0d command %0d leaves k = 0", label, w, cmd));
      end else if ((cmd > 0) && (cmd < pulse)) begin
        if (cmd >= (pulse >> 1)) begin
          deliver = pulse;
          adjust = pulse - cmd;
        end else begin
          adjust = -cmd;
        end
      end else if (cmd > 0) begin
        deliver = cmd;
        if (deliver > longint'(in_force.max_on) * FINE) deliver = longint'(in_force.max_on) * FINE;
      end
      model_carry[des] = c - served - adjust;
      if (adjust != 0) runts_want++;

      // The window on pwm_o
      reports_seen = 0;
      duty_off_at = -1;
      for (int p = 0; p < NUM_PHASES; p++) begin
        high[p] = 0;
        rises[p] = 0;
        code[p] = 0;
      end
      for (longint i = 0; i < window; i++) begin
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (pwm[p]) high[p]++;
          if (pwm[p] && !last[p]) rises[p]++;
        end
        if (fine_strobe) code[fine_phase] += int'(fine_code);
        if ((longint'(evt.duty) != cmd) && (duty_off_at < 0)) begin
          duty_off_at = i;
          duty_seen = longint'(evt.duty);
        end
        if (report_valid) begin
          reports_seen++;
          if ((int'(report_slot) != des) || (longint'(report_served) != served) ||
              (longint'(report_adjust) != adjust)) begin
            window_fail($sformatf("%s: window %0d report slot %0d served %0d adjust %0d, %s",
                                  label, w, report_slot, report_served, report_adjust,
                                  $sformatf("expected %0d, %0d, %0d", des, served, adjust)));
          end
        end
        last = pwm;
        @(negedge clk);
      end

      for (int p = 0; p < NUM_PHASES; p++) begin
        longint got;
        longint want;
        got = longint'(high[p]) * FINE + code[p];
        want = (p == edge_phase) ? deliver : 0;
        if ((got != want) || (rises[p] != ((want > 0) ? 1 : 0))) begin
          window_fail($sformatf("%s: window %0d (D = %0d, command %0d): phase %0d on %0d in %s",
                                label, w, des, cmd, p, got,
                                $sformatf("%0d pulses, expected %0d", rises[p], want)));
        end
      end
      if (duty_off_at >= 0) begin
        window_fail($sformatf("%s: window %0d (D = %0d) shows command %0d from cycle %0d, %s %0d",
                              label, w, des, duty_seen, duty_off_at, "expected", cmd));
      end
      if (reports_seen != 1) begin
        window_fail($sformatf("%s: window %0d (D = %0d) carried %0d reports", label, w, des,
                              reports_seen));
      end
    end

    if (window_fails > 8) begin
      fail($sformatf("%s: %0d more mismatches in the windows", label, window_fails - 8));
    end
    if (runts - runts_before != runts_want) begin
      fail($sformatf("%s: %0d runt events, expected %0d", label, runts - runts_before, runts_want));
    end
    if (clips != clips_before) begin
      fail($sformatf("%s: %0d clip events, expected 0", label, clips - clips_before));
    end
    if (limits != limits_before) begin
      fail($sformatf("%s: %0d limit events, expected 0", label, limits - limits_before));
    end
  endtask

  // Start the run so that the duty reaches hm_lsb before the last decision of the period and every
  // carry is 0 at the next period start.
  task automatic start_runt(longint b);
    for (int p = 0; p < NUM_PHASES; p++) model_carry[p] = 0;
    duty_at = 0;
    duty_knob = b * 16;
    wait_at(NUM_PHASES - 2, int'(SLOT) - 1);
    auto_duty = 1'b1;
    run = 1'b1;
  endtask

  // MAXIMUM ON-TIME BELOW THE MINIMUM ON-TIME
  // 4 phases, max_on below min_on, so P = 32 * max_on and the duty limit is P. A runt command
  // pulses P, skips or runs in normal mode at the limit as its carry gives.
  task automatic test_runt_max_on();
    longint start;
    longint b;
    if (NUM_PHASES == 4) begin
      set_timing(2, 3, 2, 2);
      b = 6;
    end else begin
      set_timing(2, 13, 2, 8);
      b = 189;
    end
    do_reset();
    start_runt(b);
    check_runt_windows(b, 12, $sformatf("runt max_on %0d, command %0d", in_force.max_on, b),
                       start);
  endtask

  // RUNT CARRY THAT LIFTS ITS OWN WINDOW TO K = 1
  // 16 phases, min_on = 31 (P = 992) and 754. Every slot runs 754 and 516 as pulses and 278 as a
  // skip, and the skip's carry would lift the command to 1032 in its own window and in the next
  // window of the slot. Every window must follow the runt carry rules for 16 periods, and the
  // phases must deliver 754 a window within one minimum pulse.
  task automatic test_runt_lift();
    longint start;
    longint total;
    longint want;
    string label;
    label = "runt lift, command 754";
    set_timing(PHASE_BITS, 31, 2, PERIOD);
    do_reset();
    start_runt(754);
    check_runt_windows(754, 16, label, start);

    wait_cycles(4);
    total = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      total += on_time(p, (start + 1) * FINE, (start + 1 + 16 * PERIOD) * FINE);
    end
    want = 16 * NUM_PHASES * 754;
    if ((total - want > min_pulse_of(in_force)) || (want - total > min_pulse_of(in_force))) begin
      fail($sformatf("%s: %0d delivered in 16 periods, expected %0d", label, total, want));
    end
  endtask

  // STEP UP AFTER THE DESIGNATED FALL
  // The count of high phases from the cycle the command reaches pwm_o, with no cycle excused.
  task automatic check_count_from(longint cycles, string label);
    int bad;
    bad = 0;
    for (longint i = 0; i < cycles; i++) begin
      if ((high_count != k_expect) && (high_count != k_expect + 1)) begin
        bad++;
        if (bad <= 3) begin
          fail($sformatf("%s: %0d phases high with k = %0d, %0d cycles after the command", label,
                         high_count, k_expect, i));
        end
      end
      @(negedge clk);
    end
    if (bad > 3) fail($sformatf("%s: %0d cycles with the count off k", label, bad));
  endtask

  // 128 gives the head a 4-cycle pulse at k = 0, and a command at k = N-1 then reaches pwm_o in
  // cycle 8, W/2 or W-6 of the window. At 4 phases also a step from 14336 to 0 and back inside one
  // window, and run rising with a duty dithered across k = 2 and k = 3.
  task automatic test_step_after_fall();
    int nph;
    int phases;
    longint window;
    longint top;
    int points[3];
    string label;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    phases = 1 << nph;
    window = PERIOD >> nph;
    top = (phases - 1) * window * FINE + window * FINE / 2;
    points = '{8, int'(window / 2), int'(window) - 6};
    set_timing(nph, 2, 2, PERIOD);
    do_reset();
    start_run(128 * 16);
    auto_duty = 1'b0;
    wait_cycles(3 * PERIOD);

    foreach (points[j]) begin
      int at;
      at = $urandom_range(0, phases - 1) * int'(window) + points[j];
      label = $sformatf("step after fall N=%0d, 128 to %0d at cycle %0d", phases, top, points[j]);
      shot_for(top * 16, at / int'(SLOT), at % int'(SLOT));
      wait_cycles(PIPE);
      check_count_from(2 * window, label);
      shot_for(128 * 16, $urandom_range(0, NUM_PHASES - 1), 2);
      wait_cycles(2 * PERIOD);
    end

    if (phases == 4) begin
      int at;

      // Down to 0 and back to the top inside one window
      shot_for(top * 16, 0, 2);
      wait_cycles(2 * PERIOD);
      at = $urandom_range(0, phases - 1) * int'(window);
      label = $sformatf("step after fall N=4, %0d to 0 to %0d", top, top);
      shot_for(0, (at + int'(window) / 4) / int'(SLOT), 0);
      shot_for(top * 16, (at + int'(window) / 2) / int'(SLOT), 0);
      wait_cycles(PIPE);
      check_count_from(2 * window, label);

      // Run rising with the duty between 12287 and 12288
      for (int trial = 0; trial < 8; trial++) begin
        label = $sformatf("step after fall N=4, run rising in trial %0d", trial);
        run = 1'b0;
        wait_cycles(SLOT + trial * (PERIOD / 8) + $urandom_range(0, 7));
        duty_knob = 12287 * 16 + 8;
        auto_duty = 1'b1;
        run = 1'b1;
        do @(negedge clk); while (blocked);
        check_count_from(2 * PERIOD, label);
      end
    end
  endtask

  // MAXIMUM ON-TIME CUT OF E AT K = N-1
  // 300 and then 15400 (k = N-1, Tc = 481) from the last decision of window 1, with max_on = 500
  // and min_off = 0. The step raises the designated phase of window 1 at the start of window 2
  // with the whole run, so as D of its own window, N - 1 windows later, it reaches max_on before
  // that window ends. hm_lsb must decide the cut as E's fall, which judges the window once there
  // with adjust 0, gives one clip event and no limit event.
  task automatic test_cut_top();
    int nph;
    int phases;
    int step;
    int edge_phase;
    longint window;
    longint rise;
    longint fall;
    longint own_start;
    int reports_seen;
    int clips_seen;
    int limits_seen;
    string label;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    phases = 1 << nph;
    step = window_slots(nph);
    window = PERIOD >> nph;
    edge_phase = step;
    label = $sformatf("cut at k = N-1, N=%0d", phases);
    set_timing(nph, 2, 0, 500);
    do_reset();
    start_run(300 * 16);
    wait_cycles(SLOT + 2);
    auto_duty = 1'b0;
    wait_cycles(3 * PERIOD);
    shot_for(15400 * 16, 2 * step, 0);
    wait_at(2 * step, 0);
    if (!pwm[edge_phase]) fail($sformatf("%s: phase %0d low at the step", label, edge_phase));
    rise = now;
    own_start = rise + (phases - 1) * window;

    // Events from the start of its own window to a few cycles after its fall
    fall = -1;
    reports_seen = 0;
    clips_seen = 0;
    limits_seen = 0;
    while ((fall < 0) ? (now < rise + PERIOD + window) : (now < fall + 4)) begin
      @(negedge clk);
      if ((fall < 0) && !pwm[edge_phase]) fall = now;
      if (now >= own_start) begin
        if (report_valid) begin
          reports_seen++;
          if ((now != fall) || (int'(report_slot) != edge_phase) || (report_adjust != 0) ||
              (report_served != 0)) begin
            fail($sformatf("%s: report in cycle %0d (fall %0d), slot %0d, served %0d, adjust %0d",
                           label, now, fall, report_slot, report_served, report_adjust));
          end
        end
        if (evt.clip && (fall >= 0)) clips_seen++;
        if (evt.limit && (fall >= 0)) limits_seen++;
      end
    end
    if (fall - rise != 500) begin
      fail($sformatf("%s: phase %0d high for %0d cycles, expected 500", label, edge_phase,
                     fall - rise));
    end
    if (reports_seen != 1) begin
      fail($sformatf("%s: %0d reports in the window of phase %0d", label, reports_seen,
                     edge_phase));
    end
    if (clips_seen != 1) fail($sformatf("%s: %0d clip events after the cut", label, clips_seen));
    if (limits_seen != 0) begin
      fail($sformatf("%s: %0d limit events after the cut", label, limits_seen));
    end
  endtask

  // RUN START ON AN INNER COMMAND
  // run_i rises on a constant command, once from every cycle of one window. After four periods
  // every phase must deliver d within one fine step in each of two periods. Heads that rise early
  // after the start are held, so no chain keeps a phase's period off 512 cycles.
  task automatic test_run_start();
    int nph;
    int window;
    int starts_off;
    longint d;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    d = 3103;
    void'($value$plusargs("duty=%d", d));
    window = int'(PERIOD >> nph);
    watchdog_cycles = WATCHDOG_CYCLES + longint'(window) * 8 * PERIOD;
    starts_off = 0;
    for (int at = 0; at < window; at++) begin
      longint from;
      string label;
      bit off;
      label = $sformatf("run start N=%0d at %0d, cycle %0d", 1 << nph, d, at);
      set_timing(nph, 2, 2, PERIOD);
      do_reset();
      wait_at(at / int'(SLOT), at % int'(SLOT));
      start_run(d * 16);
      wait_cycles(4 * PERIOD);
      from = now * FINE;
      wait_cycles(2 * PERIOD + 2);
      off = 1'b0;
      for (int m = 0; m < 2; m++) begin
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (active[p]) begin
            longint got;
            got = on_time(p, from + m * PERIOD * FINE, from + (m + 1) * PERIOD * FINE);
            if ((got - d > 1) || (d - got > 1)) begin
              off = 1'b1;
              fail($sformatf("%s: phase %0d on %0d in period %0d", label, p, got, m));
            end
          end
        end
      end
      if (off) starts_off++;
    end
    $display("run start N=%0d at %0d: %0d of %0d starts off the command", 1 << nph, d,
             starts_off, window);
  endtask

  // HEAD HOLD AFTER A STEP DOWN
  // 7200 (k = 7) and then 2100 (k = 2, L = 52) at a random cycle. The falls of the decrease come
  // in the first decision on 2100, and the heads that were already high are held past T until the
  // next head may rise. Each such pulse is a counted clip, and from the second period after the
  // step every phase delivers 2100 exactly.
  task automatic test_head_hold();
    longint d;
    longint first_decision;
    longint from;
    int held;
    d = 2100;
    set_timing(PHASE_BITS, 2, 2, PERIOD);
    for (int trial = 0; trial < 8; trial++) begin
      string label;
      do_reset();
      start_run(7200 * 16);
      wait_cycles(4 * PERIOD);
      audit_start(1'b0);
      wait_at($urandom_range(0, NUM_PHASES - 1), $urandom_range(0, SLOT - 1));
      duty_knob = d * 16;
      while (longint'(duty_lsb) != d) @(negedge clk);
      first_decision = now;
      label = $sformatf("head hold, 7200 to 2100 from cycle %0d", first_decision);
      wait_cycles(PERIOD);
      from = now * FINE;
      wait_cycles(2 * PERIOD + 2);
      for (int m = 0; m < 2; m++) begin
        for (int p = 0; p < NUM_PHASES; p++) begin
          longint got;
          got = on_time(p, from + m * PERIOD * FINE, from + (m + 1) * PERIOD * FINE);
          if (got != d) fail($sformatf("%s: phase %0d on %0d in period %0d", label, p, got, m + 2));
        end
      end

      // Pulses past T that fell at the pins after the falls of the first decision on 2100
      held = 0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        foreach (pulses[p][i]) begin
          if ((pulses[p][i].fall >= (first_decision + 3) * FINE) &&
              (pulses[p][i].fall - pulses[p][i].rise > d + 1)) begin
            held++;
            $display("%s: phase %0d held from cycle %0d to %0d", label, p,
                     pulses[p][i].rise / FINE, pulses[p][i].fall / FINE);
          end
        end
      end
      audit_stop(label, 1'b1);
      $display("%s: %0d pulses held past T", label, held);
      if (held == 0) fail($sformatf("%s: no pulse held past its T", label));
    end
  endtask

  // DITHER ACROSS K = 0 AND K = 1 BY THE REQUANTIZER
  // The duty 32 W - 1/2 (1023.5 at 16 phases, 2047.5 at 8) with the duty valid at one of five
  // cycles of the slot, among them the cycle in which the carry slot changes and the one after.
  // Every pulse must have the T of its fall decision with no clip event, and each period must
  // deliver N (32 W - 1/2) within one fine step.
  task automatic test_zero_requant();
    int starts[5] = '{1, 6, 17, SLOT - 3, SLOT - 2};
    for (int pass = 0; pass < 2; pass++) begin
      int nph;
      int phases;
      longint duty18;
      nph = PHASE_BITS - pass;
      phases = 1 << nph;
      duty18 = (PERIOD >> nph) * FINE * 16 - 8;
      foreach (starts[i]) begin
        string label;
        longint from;
        int clips_before;
        label = $sformatf("zero requant N=%0d, duty at cycle %0d", phases, starts[i]);
        set_timing(nph, 2, 2, PERIOD);
        do_reset();
        duty_at = starts[i];
        start_run(duty18);
        wait_cycles(4 * PERIOD);
        clips_before = clips;
        audit_start(1'b1);
        from = (now + 1) * FINE;
        wait_cycles(2 * PERIOD + 2);
        for (int m = 0; m < 2; m++) begin
          longint total;
          total = 0;
          for (int p = 0; p < NUM_PHASES; p++) begin
            if (active[p]) begin
              total += on_time(p, from + m * PERIOD * FINE, from + (m + 1) * PERIOD * FINE);
            end
          end
          if ((total - phases * duty18 / 16 > 1) || (phases * duty18 / 16 - total > 1)) begin
            fail($sformatf("%s: period %0d delivered %0d, expected %0d", label, m, total,
                           phases * duty18 / 16));
          end
        end
        audit_stop(label, 1'b0);
        if (clips != clips_before) begin
          fail($sformatf("%s: %0d clip events", label, clips - clips_before));
        end
        if (audit_worst_fall_count != 1) begin
          fail($sformatf("%s: up to %0d falls of a phase in a rotation", label,
                         audit_worst_fall_count));
        end
      end
    end
  endtask

  // DRIFT OF THE REQUANTIZED DUTY
  // One duty a slot at cycle +duty_at, either +centre plus +step in every +every-th slot or, with
  // +spread, drawn within the spread of +centre. After four periods the run is measured from a
  // period start over three segments of 64 periods. Between the end of the first and the end of
  // the third, the on-time of all phases must follow the duties given within one fine step a
  // period.
  task automatic test_requant_noise();
    int nph;
    int every;
    longint centre;
    longint step;
    longint spread;
    longint from;
    longint given;
    longint delivered[3];
    longint inputs[3];
    longint drift;
    int slots;
    nph = PHASE_BITS;
    centre = 16384;
    step = 0;
    every = 2;
    spread = 0;
    void'($value$plusargs("nph=%d", nph));
    void'($value$plusargs("centre=%d", centre));
    void'($value$plusargs("step=%d", step));
    void'($value$plusargs("every=%d", every));
    void'($value$plusargs("spread=%d", spread));
    set_timing(nph, 2, 2, PERIOD);
    do_reset();
    void'($value$plusargs("duty_at=%d", duty_at));
    start_run(centre);
    wait_cycles(4 * PERIOD);
    wait_at(0, 0);
    from = now * FINE;
    given = 0;
    slots = 0;
    for (int segment = 0; segment < 3; segment++) begin
      repeat (64 * NUM_PHASES) begin
        longint d;
        if (spread > 0) d = centre + longint'($urandom_range(0, 2 * spread)) - spread;
        else d = centre + ((slots % every == 0) ? step : 0);
        duty_knob = d;
        slots++;
        wait_at((int'(tb.slot) + 1) % NUM_PHASES, 0);
        given += d;
      end
      inputs[segment] = given;
      delivered[segment] = 0;
      for (int p = 0; p < NUM_PHASES; p++) delivered[segment] += on_time(p, from, now * FINE);
    end
    drift = (delivered[2] - delivered[0]) -
        ((inputs[2] - inputs[0]) * (1 << nph)) / (16 * NUM_PHASES);
    $display("requant noise N=%0d at %0d: drift %0d fine steps over 128 periods", 1 << nph, centre,
             drift);
    if ((drift > 128) || (drift < -128)) begin
      fail($sformatf("requant noise N=%0d at %0d: delivered %0d for inputs worth %0d", 1 << nph,
                     centre, delivered[2] - delivered[0],
                     ((inputs[2] - inputs[0]) * (1 << nph)) / (16 * NUM_PHASES)));
    end
  endtask

  // COUNT WHERE A LIMIT HOLDS A PHASE
  // In each test below a phase that the run needs is held by a timing limit or by an armed shed,
  // while other active phases are free to rise. tb_inv1 checks the count in every cycle, and each
  // test checks that its stimulus reached the condition.

  // LAST WINDOW BEFORE AN ARMED SHED
  // Command 0 for two periods, a shed to +to requested in slot 9, and 2520 scaled to the window
  // (+duty) held by hm_lsb from cycle 6 of the window two before the last. D of the last window
  // rose with the step and reaches its T there, and its head leaves at the shed, so the phases
  // that stay must carry the count to the period start.
  task automatic test_shed_last();
    int nph;
    int to;
    int step;
    int target;
    longint d;
    string label;
    nph = PHASE_BITS;
    to = PHASE_BITS - 1;
    d = 2520;
    void'($value$plusargs("nph=%d", nph));
    void'($value$plusargs("to=%d", to));
    void'($value$plusargs("duty=%d", d));
    step = window_slots(nph);
    d = d * step;
    target = NUM_PHASES - 3 * step;
    label = $sformatf("shed last N=%0d to %0d, %0d", 1 << nph, 1 << to, d);
    set_timing(nph, 2, 2, PERIOD);
    do_reset();
    duty_at = 4;
    start_run(0);
    wait_cycles(2 * PERIOD);
    wait_at(9, 10);
    request_apply(to);
    wait_at(target - 1, 20);
    duty_knob = d * 16;

    wait_at(target, 7);
    check_count_from(3 * step * SLOT - 7, label);
    if (!tb.period_start || (in_force.nph != to)) begin
      fail($sformatf("%s: the shed is not in force at the period start", label));
    end
    wait_cycles(2 * PERIOD);
  endtask

  // PHASES THAT ROSE TOGETHER REACH A LOWERED MAXIMUM ON-TIME
  // 8 phases at 1828, then 13551 (k = 6) held by hm_lsb from cycle 2 of slot 10, so phases 0, 2,
  // 4 and 6 rise together with the run. TIMING of min_on 31, min_off 8 and max_on 247 is
  // applied at the next period start, and 7904 (k = 3) is held from cycle 2 of it. Those four
  // phases are cut together after 247 cycles, and the phases low since the decrease must carry
  // the count.
  task automatic test_max_on_together();
    int together[4] = '{0, 2, 4, 6};
    longint rise;
    string label;
    label = "max_on together N=8";
    set_timing(PHASE_BITS - 1, 2, 2, PERIOD);
    do_reset();
    duty_at = 0;
    start_run(1828 * 16);
    wait_cycles(3 * PERIOD);
    wait_at(9, 10);
    duty_knob = 13551 * 16;

    wait_at(10, 3);
    rise = now;
    foreach (together[i]) begin
      if (!pwm[together[i]] || pin[together[i]]) begin
        fail($sformatf("%s: phase %0d did not rise in cycle 3 of slot 10", label, together[i]));
      end
    end
    shadow.min_on = 31;
    shadow.min_off = 8;
    shadow.max_on = 247;
    request_apply(PHASE_BITS - 1);
    wait_at(15, 10);
    duty_knob = 7904 * 16;

    wait_at(0, 0);
    if (in_force.max_on != 247) fail($sformatf("%s: max_on 247 not in force", label));
    while (now < rise + 247) begin
      foreach (together[i]) begin
        if (!pwm[together[i]]) begin
          fail($sformatf("%s: phase %0d fell %0d cycles after its rise", label, together[i],
                         now - rise));
        end
      end
      @(negedge clk);
    end
    foreach (together[i]) begin
      if (pwm[together[i]]) begin
        fail($sformatf("%s: phase %0d high for more than 247 cycles", label, together[i]));
      end
    end
    wait_cycles(2 * PERIOD);
  endtask

  // N * d within one fine step in every period from the second whole period after origin
  task automatic check_period_totals(string label, longint origin, int periods, int phases,
                                     longint d, int step);
    for (int period = 2; period < periods; period++) begin
      longint from;
      longint total;
      from = (origin + period * PERIOD + 1) * FINE;
      total = 0;
      for (int p = 0; p < NUM_PHASES; p += step) total += on_time(p, from, from + PERIOD * FINE);
      if ((total - phases * d > 1) || (phases * d - total > 1)) begin
        fail($sformatf("%s: period %0d after the step delivers %0d fine steps, expected %0d",
                       label, period, total, phases * d));
      end
    end
  endtask

  // PHASES CUT AT MAX_ON BEFORE THEIR OWN WINDOW
  // 4 phases, min_on 3, min_off 0 and max_on 256, so the duty limit is 8192 (k = 2, L = 0). A
  // step from 134 after the head of window 0 fell raises phases 8 and 12 together in slot 1. Both
  // reach max_on together, phase 12 before its own window, and must not pulse again in that
  // rotation. From then on every pulse is 256 cycles, each phase rises once in each of its
  // rotations, two or three phases are high, and from the second whole period after the step
  // every period delivers 4 * 8192 fine steps.
  task automatic test_maxon_spent();
    localparam int Nph = 2;
    localparam int Phases = 1 << Nph;
    localparam int Periods = 10;
    localparam longint D = 8192;
    int window;
    int step;
    longint origin;
    longint first_rise;
    longint rises[NUM_PHASES][$];
    int cut_before;
    string label;
    label = "max_on spent N=4, 134 to 8192";
    window = int'(PERIOD) >> Nph;
    step = window_slots(Nph);
    set_timing(Nph, 3, 0, 256);
    do_reset();
    duty_at = 4;
    start_run(134 * 16);
    wait_cycles(3 * PERIOD);
    wait_at(0, 0);
    origin = now;
    wait_at(0, 10);
    duty_knob = D * 16;

    // Phases 8 and 12 rise together on the first decision on 8192
    wait_at(1, 6);
    if (pwm[2 * step] || pwm[3 * step]) begin
      fail($sformatf("%s: phase %0d or %0d high before the step", label, 2 * step, 3 * step));
    end
    @(negedge clk);
    if (!pwm[2 * step] || !pwm[3 * step]) begin
      fail($sformatf("%s: phases %0d and %0d did not rise in cycle 7 of slot 1", label, 2 * step,
                     3 * step));
    end
    first_rise = now;

    // Two or three phases high in every cycle, and the rises of each phase
    for (longint c = 0; c < Periods * PERIOD; c++) begin
      int high;
      high = 0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        high += int'(pwm[p]);
        if (pwm[p] && !pin[p]) rises[p].push_back(now);
      end
      if ((high < 2) || (high > 3)) begin
        fail($sformatf("%s: %0d phases high %0d cycles after the step", label, high, c));
      end
      @(negedge clk);
    end
    wait_cycles(2);

    // Every pulse that rose from the step on is 256 cycles
    for (int p = 0; p < NUM_PHASES; p += step) begin
      foreach (pulses[p][i]) begin
        longint width;
        if (pulses[p][i].rise <= first_rise * FINE) continue;
        width = pulses[p][i].fall - pulses[p][i].rise;
        if ((width - 256 * FINE > 1) || (256 * FINE - width > 1)) begin
          fail($sformatf("%s: phase %0d on %0d fine steps from cycle %0d, expected %0d", label, p,
                         width, pulses[p][i].rise / FINE - 1 - origin, 256 * FINE));
        end
      end
    end

    // One rise in each rotation, which starts at the window two after the phase's own. Rotations
    // that start from the second whole period after the step on must hold exactly one.
    for (int p = 0; p < NUM_PHASES; p += step) begin
      longint start;
      int count[int];
      count.delete();
      start = origin + longint'(((p / step + 2) % Phases) * window);
      foreach (rises[p][i]) begin
        int rotation;
        rotation = int'((rises[p][i] - start + 4 * PERIOD) / PERIOD) - 4;
        if (count.exists(rotation)) count[rotation]++;
        else count[rotation] = 1;
      end
      for (int rotation = -1; rotation < Periods; rotation++) begin
        int got;
        got = count.exists(rotation) ? count[rotation] : 0;
        if (got > 1) begin
          fail($sformatf("%s: phase %0d rose %0d times in its rotation from cycle %0d", label, p,
                         got, start + rotation * PERIOD - origin));
        end
        if ((got == 0) && (rotation >= 2) && (start + (rotation + 1) * PERIOD <= now - 2)) begin
          fail($sformatf("%s: phase %0d did not rise in its rotation from cycle %0d", label, p,
                         start + rotation * PERIOD - origin));
        end
      end
    end

    // N * d in every period from the second whole period after the step
    check_period_totals(label, origin, Periods, Phases, D, step);

    // The case must have been reached: a cut before the phase's own window
    cut_before = 0;
    for (int p = 0; p < NUM_PHASES; p += step) begin
      foreach (pulses[p][i]) begin
        longint fall_cycle;
        int fall_window;
        if (pulses[p][i].rise <= first_rise * FINE) continue;
        fall_cycle = pulses[p][i].fall / FINE - 1 - origin;
        fall_window = int'((fall_cycle % PERIOD) / window);
        if (fall_window != p / step) cut_before++;
      end
    end
    if (cut_before == 0) fail($sformatf("%s: no phase cut before its own window", label));
    $display("%s: %0d pulses cut before their own window", label, cut_before);
  endtask

  // PASSED PHASE AT K = N-1
  // 4 phases, min_on 4, min_off 0 and max_on 384, so the duty limit is 12288 (k = 3, L = 0). A
  // step from 134 after the head of window 12 fell raises phases 4, 8 and 12 together in slot 13.
  // At the start of slot 0 phase 12 has passed its own window and falls, and phase 0 rises. No
  // phase may then reach max_on before its own window. From the second whole period after the
  // step every pulse is 384 cycles, three or four phases are high, each phase falls once in each
  // of its rotations, and every period delivers 4 * 12288 fine steps.
  task automatic test_maxon_passed();
    localparam int Nph = 2;
    localparam int Phases = 1 << Nph;
    localparam int Periods = 10;
    localparam longint D = 12288;
    localparam longint Width = 384;
    int window;
    int step;
    longint origin;
    longint first_rise;
    string label;
    label = "max_on passed N=4, 134 to 12288";
    window = int'(PERIOD) >> Nph;
    step = window_slots(Nph);
    set_timing(Nph, 4, 0, int'(Width));
    do_reset();
    duty_at = 4;
    start_run(134 * 16);
    wait_cycles(3 * PERIOD);
    wait_at(0, 0);
    origin = now;
    wait_at(12, 10);
    duty_knob = D * 16;

    // Phases 4, 8 and 12 rise together on the first decision on 12288, after phase 0 fell
    wait_at(13, 6);
    if (pwm != '0) fail($sformatf("%s: phases %h high before the step", label, pwm));
    @(negedge clk);
    if (pwm != phase_mask_t'((1 << step) | (1 << (2 * step)) | (1 << (3 * step)))) begin
      fail($sformatf("%s: phases %h high in cycle 7 of slot 13", label, pwm));
    end
    first_rise = now;

    // The passed phase gives way to D at the next window start
    wait_at(0, 0);
    if (pwm[3 * step] || !pwm[0]) begin
      fail($sformatf("%s: phases %h high at the start of slot 0", label, pwm));
    end

    // Three or four phases high from the second whole period after the step
    for (longint c = 0; c < Periods * PERIOD; c++) begin
      int high;
      high = 0;
      for (int p = 0; p < NUM_PHASES; p++) high += int'(pwm[p]);
      if ((now >= origin + 2 * PERIOD) && ((high < 3) || (high > 4))) begin
        fail($sformatf("%s: %0d phases high in cycle %0d", label, high, now - origin));
      end
      @(negedge clk);
    end
    wait_cycles(2);

    // No pulse of max_on that ends 1 to N-2 positions before the phase's own window, and every
    // pulse from the second whole period is 384 cycles
    for (int p = 0; p < NUM_PHASES; p += step) begin
      foreach (pulses[p][i]) begin
        longint width;
        longint fall_cycle;
        int fall_window;
        int distance;
        if (pulses[p][i].rise <= first_rise * FINE) continue;
        width = pulses[p][i].fall - pulses[p][i].rise;
        fall_cycle = pulses[p][i].fall / FINE - 1 - origin;
        fall_window = int'((fall_cycle % PERIOD) / window);
        distance = (p / step - fall_window + Phases) % Phases;
        if ((width >= Width * FINE) && (distance >= 1) && (distance <= Phases - 2)) begin
          fail($sformatf("%s: phase %0d cut at max_on in window %0d, cycle %0d", label, p,
                         fall_window, fall_cycle));
        end
        if ((pulses[p][i].rise >= (origin + 2 * PERIOD) * FINE) &&
            ((width - Width * FINE > 1) || (Width * FINE - width > 1))) begin
          fail($sformatf("%s: phase %0d on %0d fine steps from cycle %0d, expected %0d", label, p,
                         width, pulses[p][i].rise / FINE - 1 - origin, Width * FINE));
        end
      end
    end

    // One fall in each rotation from the second whole period, a rotation starting at the window
    // two after the phase's own
    for (int p = 0; p < NUM_PHASES; p += step) begin
      longint start;
      int count[int];
      count.delete();
      start = origin + longint'(((p / step + 2) % Phases) * window);
      foreach (pulses[p][i]) begin
        int rotation;
        rotation = int'((pulses[p][i].fall / FINE - 1 - start + 4 * PERIOD) / PERIOD) - 4;
        if (count.exists(rotation)) count[rotation]++;
        else count[rotation] = 1;
      end
      for (int rotation = 2; rotation < Periods; rotation++) begin
        int got;
        got = count.exists(rotation) ? count[rotation] : 0;
        if ((got > 1) || ((got == 0) && (start + (rotation + 1) * PERIOD <= now - 2))) begin
          fail($sformatf("%s: phase %0d fell %0d times in its rotation from cycle %0d", label, p,
                         got, start + rotation * PERIOD - origin));
        end
      end
    end

    // N * d in every period from the second whole period after the step
    check_period_totals(label, origin, Periods, Phases, D, step);
  endtask

  // NEEDED PHASE INSIDE ITS MINIMUM OFF-TIME
  // min_off 20 and k = 3 (3520 scaled to the window), then k = 0 from cycle 20 of the last slot
  // of window 4 and k = 3 again from cycle 4 of window 5. The decrease takes the run down, so the
  // first phases that the step back needs fell 16 cycles earlier, while the phases further on
  // have been low for a window or more.
  task automatic test_off_recent();
    int nph;
    int step;
    string label;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    step = window_slots(nph);
    label = $sformatf("off recent N=%0d", 1 << nph);
    set_timing(nph, 2, 20, PERIOD);
    do_reset();
    start_run(3520 * step * 16);
    wait_cycles(3 * PERIOD);
    auto_duty = 1'b0;
    shot_for(320 * step * 16, 5 * step - 1, 20);
    shot_for(3520 * step * 16, 5 * step, 4);
    wait_at(5 * step, 4);
    if (off_held_count < 2) begin
      fail($sformatf("%s: %0d phases inside min_off at the step", label, off_held_count));
    end
    check_count_from(step * SLOT, label);
    wait_cycles(2 * PERIOD);
  endtask

  // MAXIMUM ON-TIME AFTER A BOOST
  // The command +duty with +max_on a little above its T, and a boost of 40 cycles from 24 cycles
  // before the end of window 2, which raises every low phase at once. The head that the run
  // keeps at the end of the boost reaches max_on before its own window starts, while the phases
  // after it have been low since the boost ended.
  task automatic test_boost_max_on();
    int nph;
    int step;
    int window;
    int max_on;
    int cut;
    longint d;
    longint from;
    string label;
    nph = PHASE_BITS;
    d = 6500;
    max_on = 210;
    void'($value$plusargs("nph=%d", nph));
    void'($value$plusargs("duty=%d", d));
    void'($value$plusargs("max_on=%d", max_on));
    step = window_slots(nph);
    window = int'(PERIOD >> nph);
    label = $sformatf("boost max_on N=%0d, %0d with max_on %0d", 1 << nph, d, max_on);
    set_timing(nph, 2, 2, max_on);
    do_reset();
    start_run(d * 16);
    wait_cycles(3 * PERIOD);
    wait_at(2 * step + (window - 24) / int'(SLOT), (window - 24) % int'(SLOT));
    boost = 1'b1;
    wait_cycles(40);
    boost = 1'b0;
    @(negedge clk);
    from = now * FINE;
    check_count_from(max_on + 2 * window, label);

    // Phases cut at max_on in the stretch
    cut = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      foreach (pulses[p][i]) begin
        if ((pulses[p][i].fall >= from) &&
            (pulses[p][i].fall - pulses[p][i].rise == longint'(max_on) * FINE)) begin
          cut++;
        end
      end
    end
    if (cut == 0) fail($sformatf("%s: no phase cut at max_on after the boost", label));
    wait_cycles(2 * PERIOD);
  endtask

  // BOOST AT THE TOP INSIDE THE MINIMUM ON-TIME
  // 8 phases at k = N-1 with min_on 31 and min_off 20. The tail of window 2 falls at x, and a
  // boost of one slot from cycle x + 7 raises it again at x + min_off, so at the end of the boost
  // it is the phase at rel = N-1, high and inside its minimum on-time to the end of the window.
  // The run set holds it as a stuck phase and is taken in every cycle, so nothing is limited.
  task automatic test_boost_top_min_on();
    int window;
    int tail;
    int tail_fall;
    int limits_before;
    longint lsb;
    longint d;
    longint start;
    string label;
    window = int'(PERIOD >> 3);
    lsb = 600;
    d = 7 * longint'(window) * FINE + lsb;
    tail_fall = int'(lsb / FINE);
    tail = window_slots(3);
    label = "boost top min_on N=8";
    set_timing(3, 31, 20, PERIOD);
    do_reset();
    start_run(d * 16);
    wait_cycles(3 * PERIOD);
    wait_at(2 * window_slots(3), 0);
    start = now;

    // Tail down before the boost
    wait_cycles(tail_fall + 2);
    if (pin[tail]) begin
      fail($sformatf("%s: tail %0d high after its fall at %0d", label, tail, tail_fall));
    end
    wait_cycles(5);
    limits_before = limits;
    boost = 1'b1;
    wait_cycles(SLOT);
    boost = 1'b0;

    // Raised again in the boost and inside min_on to the window end
    if (!pin[tail] ||
        (rise_at[tail] + longint'(in_force.min_on) * FINE <= (start + window) * FINE)) begin
      fail($sformatf("%s: tail %0d not inside min_on at the window end", label, tail));
    end
    check_count_from(2 * PERIOD, label);
    if (limits != limits_before) begin
      fail($sformatf("%s: %0d limit events after the boost", label, limits - limits_before));
    end
  endtask

  // BOOST AT K = 0 INSIDE THE MINIMUM ON-TIME
  // 2 phases at k = 0 with min_on 30. A boost of 8 cycles while E is low raises both phases, so
  // at its end both stay high inside their minimum on-time. The run set then counts two phases
  // against k + 1 = 1 and is refused until the other phase may fall, which is one stretch of
  // limited cycles and one limit event. E stays high to its T, timed from the boost rise.
  task automatic test_boost_k0_min_on();
    int boost_cycles;
    int limits_before;
    longint d;
    string label;
    boost_cycles = 8;
    d = 2000;
    label = "boost k = 0 min_on N=2";
    set_timing(1, 30, 2, PERIOD);
    do_reset();
    start_run(d * 16);
    wait_cycles(3 * PERIOD);

    // Boost in the second half of window 0, after the fall of E
    wait_at(window_slots(1) / 2, 0);
    if (pin != '0) fail($sformatf("%s: a phase is high before the boost", label));
    limits_before = limits;
    boost = 1'b1;
    wait_cycles(boost_cycles);
    boost = 1'b0;
    @(negedge clk);
    if ($countones(pin) != 2) fail($sformatf("%s: both phases not high after the boost", label));

    // One limited stretch, then only E high
    wait_cycles(in_force.min_on - boost_cycles + 4);
    if (limits - limits_before != 1) begin
      fail($sformatf("%s: %0d limit events after the boost, expected 1", label,
                     limits - limits_before));
    end
    if ($countones(pin) != 1) fail($sformatf("%s: %0d phases high past min_on", label,
                                             $countones(pin)));
    check_count_from(2 * PERIOD, label);
  endtask

  // LOOK-AHEAD TO THE NEXT WINDOW START
  // min_off 24 and k = 1, then k = 6 from cycle 10 of window 3 and k = 4 from cycle 12 of the
  // last slot of window 4, fewer than min_off cycles before the next window start. The edge phase
  // rose at the start of window 3 and is still short of its T, so the decrease must take the
  // phase after the new head down.
  task automatic test_look_ahead();
    int nph;
    int step;
    string label;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    step = window_slots(nph);
    label = $sformatf("look-ahead N=%0d", 1 << nph);
    set_timing(nph, 2, 24, PERIOD);
    do_reset();
    start_run(1500 * step * 16);
    wait_cycles(3 * PERIOD);
    auto_duty = 1'b0;
    shot_for(6464 * step * 16, 3 * step, 10);
    shot_for(4480 * step * 16, 5 * step - 1, 12);
    wait_at(5 * step - 1, 12);
    if (!pin[4 * step]) fail($sformatf("%s: phase %0d low at the decrease", label, 4 * step));
    check_count_from(SLOT, label);
    wait_cycles(2 * PERIOD);
  endtask

  // NEW HEAD INSIDE ITS MINIMUM ON-TIME
  // min_on 8 and k = 1, then k = 5 with h = W - 8 from cycle 10 of window 3, so the head of
  // window 4 rises at its cycle 8 while the edge phase is short of its T. k = 3 (4092 at 16
  // phases) is held by hm_lsb in that cycle. The new head must stay high and the run must drop
  // to four phases.
  task automatic test_on_recent();
    int nph;
    int step;
    longint window;
    string label;
    nph = PHASE_BITS;
    void'($value$plusargs("nph=%d", nph));
    step = window_slots(nph);
    window = (PERIOD >> nph) * FINE;
    label = $sformatf("on recent N=%0d", 1 << nph);
    set_timing(nph, 8, 2, PERIOD);
    do_reset();
    start_run(1500 * step * 16);
    wait_cycles(3 * PERIOD);
    auto_duty = 1'b0;
    shot_for((6 * window - 9 * FINE + 10) * 16, 3 * step, 10);
    shot_for((4 * window - 4) * 16, 4 * step, 9);
    wait_at(4 * step, 9);
    if (must_count == 0) fail($sformatf("%s: no phase inside min_on at the decrease", label));
    check_count_from(SLOT, label);
    wait_cycles(2 * PERIOD);
  endtask

  // FALL COMMITTED IN THE CYCLE BEFORE
  // The example of the modulator document at the formal size: 4 phases, min_off 3, max_on 12,
  // k = 1 and then a boost of 6 cycles with k = 3 from its start. Each D is past its T at its
  // window end, so its fall is committed with x = 0, while the next D can reach max_on at the
  // same window start. The committed phase is below max_on and may stay high, so the count must
  // not drop to k-1 there. The boost start is swept over two windows, and a trial reaches the
  // case when a phase is cut at max_on at k = N-1 while exactly k phases may be high. The values
  // hold at the formal size only, so the test is listed for tb_mod_small.
  int tight_cuts;

  always @(negedge clk) begin
    if (inv1_scope && !inv1_start_wait && (cut_count > 0) && (can_count == k_expect) &&
        (k_expect == (1 << int'(cfg.nph)) - 1)) begin
      tight_cuts++;
    end
  end

  task automatic test_commit_count();
    int window;
    int trials;
    int found;
    window = int'(PERIOD >> PHASE_BITS);
    trials = 2 * window;
    watchdog_cycles = WATCHDOG_CYCLES + longint'(trials) * 6 * PERIOD;
    found = 0;
    for (int at = 0; at < trials; at++) begin
      int cuts_before;
      set_timing(PHASE_BITS, 2, 3, 12);
      do_reset();
      start_run(20 * 16);
      wait_cycles(3 * PERIOD + at);
      cuts_before = tight_cuts;
      boost = 1'b1;
      duty_knob = 50 * 16;
      wait_cycles(6);
      boost = 1'b0;
      wait_cycles(2 * PERIOD);
      if (tight_cuts != cuts_before) found++;
    end
    $display("commit count: %0d of %0d boost starts cut a phase at max_on at k = N-1 %s", found,
             trials, "with exactly k phases free");
    if (found == 0) fail("commit count: no boost start reached the case");
  endtask

  // COUNT RISE BEFORE A SHED
  // +nph phases at +low (k = 0) with a shed to +to armed, and +high (k of 1 or more) from cycle 10
  // of the last slot, after phase 0, the head of the last window, fell at its T. The phases that
  // the run needs leave at the shed and those that stay are fewer than k, so hm_lsb raises phase 0
  // by a count rise. Every staying phase is then high to the period start, and phase 0 gets no
  // strobe and no judgement there. As E of the first window after the shed it falls at the T of
  // +high from the count rise, with its code at one phase, and at two phases (k = N-1) at the end
  // of that window with no code, because that T lies inside it.
  task automatic test_count_rise();
    int nph;
    int to;
    int step;
    int head_start;
    int head_fall;
    int head_code;
    int rise;
    int fall;
    int fall_code;
    int head_strobes;
    int fall_strobes;
    int head_reports;
    int fall_reports;
    int clips_before;
    longint low;
    longint high;
    longint period_at;
    phase_mask_t staying;
    string label;
    nph = PHASE_BITS;
    to = 0;
    low = 80;
    high = 1365;
    void'($value$plusargs("nph=%d", nph));
    void'($value$plusargs("to=%d", to));
    void'($value$plusargs("low=%d", low));
    void'($value$plusargs("high=%d", high));
    label = $sformatf("count rise N=%0d to %0d, %0d then %0d", 1 << nph, 1 << to, low, high);
    set_timing(nph, 2, 2, PERIOD);
    step = window_slots(nph);
    staying = active_mask(nph_t'(to));

    // Cycles from the start of the last period at +nph phases
    head_start = (NUM_PHASES - step) * int'(SLOT);
    head_fall = head_start + int'(time_of(low, 0, nph) / FINE);
    head_code = int'(time_of(low, 0, nph) % FINE);
    rise = (NUM_PHASES - 1) * int'(SLOT) + 10;
    if (to == 0) begin
      fall = rise + int'(high / FINE);
      fall_code = int'(high % FINE);
    end else begin
      fall = int'(PERIOD) + int'(PERIOD >> to);
      fall_code = 0;
    end

    // Set-up against the rules
    if (((low >> (DUTY_BITS - nph)) != 0) || ((high >> (DUTY_BITS - nph)) < 1) ||
        ($countones(staying) - 1 >= (high >> (DUTY_BITS - nph))) ||
        (rise < head_fall + in_force.min_off + int'(head_code != 0)) ||
        (high > duty_limit_of(in_force) / 16) || (to > 1) ||
        ((to == 1) && (((high >> (DUTY_BITS - 1)) != 1) || (high / FINE >= fall - rise)))) begin
      fail($sformatf("%s: the set-up does not give a count rise", label));
      return;
    end

    do_reset();
    start_run(low * 16);
    wait_cycles(3 * PERIOD);
    wait_at(8, 0);
    request_apply(to);
    auto_duty = 1'b0;
    wait_at(NUM_PHASES - step, 0);
    period_at = now - head_start;
    clips_before = clips;
    head_strobes = 0;
    fall_strobes = 0;
    head_reports = 0;
    fall_reports = 0;
    while (now - period_at <= fall + 2) begin
      int at;
      at = int'(now - period_at);
      if (at == rise - PIPE - 1) begin
        shot_req = 1'b1;
        shot_value = high * 16;
      end

      // Phase states
      if (at < int'(PERIOD)) begin
        phase_mask_t want;
        if (at < head_fall) want = phase_mask_t'(1);
        else if (at < rise) want = '0;
        else want = staying;
        if (pwm != want) begin
          fail($sformatf("%s: %b high in cycle %0d of the last period, expected %b", label, pwm,
                         at, want));
        end
      end else begin
        if ((at == int'(PERIOD)) && (in_force.nph != to)) begin
          fail($sformatf("%s: the shed is not in force at the period start", label));
        end
        if (pwm[0] != (at < fall)) begin
          fail($sformatf("%s: phase 0 is %0b in cycle %0d of the new period, falls at %0d", label,
                         pwm[0], at - int'(PERIOD), fall - int'(PERIOD)));
        end
      end

      // Strobes of phase 0
      if (fine_strobe && (fine_phase == 0)) begin
        if ((at == head_fall) && (int'(fine_code) == head_code)) begin
          head_strobes++;
        end else if ((at == fall) && (int'(fine_code) == fall_code)) begin
          fall_strobes++;
        end else begin
          fail($sformatf("%s: strobe for phase 0 with code %0d in cycle %0d", label, fine_code,
                         at));
        end
      end

      // Judgements
      if (report_valid && (at < int'(PERIOD))) begin
        if (at == head_fall) head_reports++;
        else if (at > head_fall) fail($sformatf("%s: report in cycle %0d", label, at));
      end
      if (report_valid && (at >= int'(PERIOD)) && (to == 0)) begin
        if ((at == fall) && (report_slot >= NUM_PHASES) && (report_served == 0) &&
            (report_adjust == 0)) begin
          fall_reports++;
        end else begin
          fail($sformatf("%s: report in cycle %0d, slot %0d, served %0d, adjust %0d", label, at,
                         report_slot, report_served, report_adjust));
        end
      end
      @(negedge clk);
    end

    if ((head_strobes != int'(head_code != 0)) || (head_reports != 1)) begin
      fail($sformatf("%s: %0d strobes and %0d reports at the head's fall", label, head_strobes,
                     head_reports));
    end
    if (fall_strobes != int'(fall_code != 0)) begin
      fail($sformatf("%s: %0d strobes at the fall of phase 0 after the shed", label,
                     fall_strobes));
    end
    if ((to == 0) && ((fall_reports != 1) || (clips != clips_before))) begin
      fail($sformatf("%s: %0d reports at the fall after the shed and %0d clip events", label,
                     fall_reports, clips - clips_before));
    end
    wait_cycles(PERIOD);
  endtask

  // COUNT RISE OF A FALLEN HEAD
  // 4 phases, min_on 20 and min_off 24, and 650 (k = 0), so the head of the window falls 20 cycles
  // after its start with code 10. 12800 (k = 3) from cycle 24 of the window raises the three other
  // phases, and 0 from cycle 62 takes them down. From cycle 67 they are inside min_off and the
  // head is free, so the next command raises the head by a count rise. The requantizer takes one
  // duty a slot, so each command arrives in a slot of its own.
  // - held: 4200 (k = 1, h = 4), so the phase after the head rises at cycle 124 as the head of E.
  //   The fallen head is D of the next window, at four phases again, and has no designated fall
  //   there either. That window is judged at its start with no clip, because D fell at its T in
  //   the window before and its carry is 0. At the start of the window after it the run drops the
  //   head, and the phase after it, D there, falls with its T already past, two clips.
  // - max_on: the same in the last window of a period, with max_on 150 applied at the period
  //   start. The head is cut after 150 cycles in the next window, a run fall with one clip event
  //   and no limit event.
  // - crowd: 12800 again. Two of the others rise when min_off allows, and 4608 (k = 1) from cycle
  //   100 finds them inside min_on. They fill k + 1, so the head gives way, a run fall with one
  //   clip event.
  // - boost: 4200 and a boost from cycle 72 to 79, which raises nothing because every other
  //   phase is inside min_off. The boost ends the count rise and the hold of E, so E is D again
  //   and the fallen head is the head of D, high already. As D of the next window it falls at its
  //   T counted from the count rise, in cycle 198 with code 8, and is judged there.
  // The head gets no strobe and its windows no judgement other than those named.
  task automatic test_count_rise_head();
    localparam int HEAD_FALL = 20;
    localparam int RAISE_AT = 24;
    localparam int DROP_AT = 62;
    localparam int RISE_AT = 67;
    localparam int FREE_AT = DROP_AT + 24;
    localparam int CROWD_AT = 100;
    localparam int BOOST_AT = 72;
    localparam int BOOST_END = 80;
    localparam int NEXT_RISE = 124;  // rem_w = h at 4200
    localparam int T_CYCLES = 131;  // 4200 is 131 cycles and 8 fine steps
    string mode;
    string label;
    int window;
    int first_slot;
    int head;
    int next;
    int head_end;
    int last;
    int max_on;
    int clips_want;
    int clips_seen;
    int limits_seen;
    int step_at[$];
    longint steps[$];
    int strobe_at[$];
    int strobe_code[$];
    int strobes_seen;
    int report_at[$];
    int report_phase[$];
    int reports_seen;
    longint start;
    phase_mask_t head_mask;
    phase_mask_t next_mask;
    phase_mask_t others_mask;
    mode = "held";
    void'($value$plusargs("case=%s", mode));
    label = {"count rise of a fallen head, ", mode};
    window = int'(PERIOD >> 2);
    max_on = 150;
    first_slot = (mode == "max_on") ? NUM_PHASES - 4 : 4;
    head = (first_slot + 4) % NUM_PHASES;
    next = (head + 4) % NUM_PHASES;
    head_mask = phase_mask_t'(1) << head;
    next_mask = phase_mask_t'(1) << next;
    others_mask = next_mask | (phase_mask_t'(1) << ((head + 8) % NUM_PHASES));
    step_at = '{RAISE_AT, DROP_AT, RISE_AT};
    steps = '{12800, 0, (mode == "crowd") ? 12800 : 4200};
    strobe_at = '{HEAD_FALL};
    strobe_code = '{10};
    if (mode == "crowd") begin
      step_at.push_back(CROWD_AT);
      steps.push_back(4608);
      head_end = CROWD_AT;
      last = window - 1;
      clips_want = 1;
    end else if (mode == "max_on") begin
      head_end = RISE_AT + max_on;
      last = 2 * window;
      clips_want = 1;
      report_at = '{window, 2 * window};
      report_phase = '{head, next};
    end else if (mode == "held") begin
      head_end = 2 * window;
      last = 2 * window + 10;
      clips_want = 2;
      report_at = '{window, 2 * window};
      report_phase = '{head, next};
    end else if (mode == "boost") begin
      head_end = RISE_AT + T_CYCLES;
      last = 2 * window - 1;
      clips_want = 0;
      strobe_at.push_back(head_end);
      strobe_code.push_back(8);
      report_at = '{head_end};
      report_phase = '{head};
    end else begin
      fail({"unknown case ", mode});
      return;
    end

    set_timing(2, 20, 24, PERIOD);
    do_reset();
    start_run(650 * 16);
    wait_cycles(3 * PERIOD);
    auto_duty = 1'b0;
    if (mode == "max_on") begin
      wait_at(8, 0);
      shadow.max_on = max_on;
      request_apply(2);
    end
    wait_at(first_slot, 0);
    start = now;
    clips_seen = 0;
    limits_seen = 0;
    strobes_seen = 0;
    reports_seen = 0;
    while (now - start <= last) begin
      int at;
      bit known;
      bit expected;
      phase_mask_t want;
      at = int'(now - start);
      foreach (step_at[i]) begin
        if (at == step_at[i] - PIPE - 1) begin
          shot_req = 1'b1;
          shot_value = steps[i] * 16;
        end
      end
      if (mode == "boost") begin
        if (at == BOOST_AT) boost = 1'b1;
        if (at == BOOST_END) boost = 1'b0;
      end

      // Phase states
      known = 1'b1;
      if (at < HEAD_FALL) want = head_mask;
      else if (at < RAISE_AT) want = '0;
      else if (at < DROP_AT) want = active_mask(nph_t'(2)) & ~head_mask;
      else if (at < RISE_AT) want = '0;
      else if (at < FREE_AT) want = head_mask;
      else if (mode == "crowd") begin
        if (at < CROWD_AT) want = head_mask | others_mask;
        else if (at == CROWD_AT) want = others_mask;
        else known = 1'b0;
      end else if (mode == "boost") begin
        if (at < window) want = head_mask;
        else if (at < head_end) want = head_mask | next_mask;
        else want = next_mask;
      end else begin
        if (at < NEXT_RISE) want = head_mask;
        else if (at < head_end) want = head_mask | next_mask;
        else if (at > head_end) known = 1'b0;
        else if (mode == "held") want = phase_mask_t'(1) << ((head + 8) % NUM_PHASES);
        else want = next_mask;
      end
      if (known && (pwm != want)) begin
        fail($sformatf("%s: %b high in cycle %0d of the window, expected %b", label, pwm, at,
                       want));
      end
      if (!known && pwm[head]) begin
        fail($sformatf("%s: phase %0d high in cycle %0d of the window, fell at %0d", label, head,
                       at, head_end));
      end

      // Strobes of the head and judgements from its fall on
      if (fine_strobe && (fine_phase == head)) begin
        expected = 1'b0;
        foreach (strobe_at[i]) begin
          if ((at == strobe_at[i]) && (int'(fine_code) == strobe_code[i])) expected = 1'b1;
        end
        if (expected) begin
          strobes_seen++;
        end else begin
          fail($sformatf("%s: strobe for phase %0d with code %0d in cycle %0d", label, head,
                         fine_code, at));
        end
      end
      if (report_valid && (at > HEAD_FALL)) begin
        expected = 1'b0;
        foreach (report_at[i]) begin
          if ((at == report_at[i]) && (int'(report_slot) == report_phase[i]) &&
              (report_served == 0) && (report_adjust == 0)) begin
            expected = 1'b1;
          end
        end
        if (expected) begin
          reports_seen++;
        end else begin
          fail($sformatf("%s: report in cycle %0d, slot %0d, served %0d, adjust %0d", label, at,
                         report_slot, report_served, report_adjust));
        end
      end

      // Events from the count rise on
      if (evt.clip && (at >= RISE_AT)) clips_seen++;
      if (evt.limit && (at >= RISE_AT)) limits_seen++;
      if ((mode == "max_on") && (at == window) && (in_force.max_on != max_on)) begin
        fail($sformatf("%s: max_on %0d not in force at the period start", label, max_on));
      end
      @(negedge clk);
    end

    if (strobes_seen != strobe_at.size()) begin
      fail($sformatf("%s: %0d strobes for phase %0d, expected %0d", label, strobes_seen, head,
                     strobe_at.size()));
    end
    if (reports_seen != report_at.size()) begin
      fail($sformatf("%s: %0d reports after the head's fall, expected %0d", label, reports_seen,
                     report_at.size()));
    end
    if (clips_seen != clips_want) begin
      fail($sformatf("%s: %0d clip events from the count rise, expected %0d", label, clips_seen,
                     clips_want));
    end
    if (((mode == "held") || (mode == "max_on")) && (limits_seen != 0)) begin
      fail($sformatf("%s: %0d limit events from the count rise", label, limits_seen));
    end
    wait_cycles(PERIOD);
  endtask

  // COUNT RISE OF D AND THEN K = 0
  // 4 phases, min_on 20 and min_off 31, and 650 (k = 0), so phase 4, the head of window 0, falls
  // 20 cycles after its start with code 10 and the window is judged there. 12800 (k = 3) from
  // cycle 24 raises the three other phases, and 0 from cycle 98 takes them down, so they are
  // inside min_off at the start of window 1. 4200 (k = 1) from that start finds phase 4, D of
  // window 1, low and free, and raises it by a count rise. That window is judged at its start
  // with no clip, because D fell at its T in the window before and its carry is 0. 650 (k = 0)
  // from cycle 168 moves E to the head, phase 8, so D is dropped at once as a run fall with one
  // clip event. The head stays low to the window end, because at k = 0 E rises only at a window
  // start, and phase 12 rises at the start of window 2 as its head.
  task automatic test_count_rise_k0();
    localparam int HEAD_FALL = 20;
    localparam int RAISE_AT = 24;
    localparam int DROP_AT = 98;
    localparam int DROP_K_AT = 168;
    string label;
    int window;
    int last;
    int clips_seen;
    int reports_seen;
    int step_at[$];
    longint steps[$];
    longint start;
    phase_mask_t d_mask;
    label = "count rise of D, then k = 0";
    window = int'(PERIOD >> 2);
    last = 2 * window;
    d_mask = phase_mask_t'(1) << 4;
    step_at = '{RAISE_AT, DROP_AT, window, DROP_K_AT};
    steps = '{12800, 0, 4200, 650};

    set_timing(2, 20, 31, PERIOD);
    do_reset();
    start_run(650 * 16);
    wait_cycles(3 * PERIOD);
    auto_duty = 1'b0;
    wait_at(0, 0);
    start = now;
    clips_seen = 0;
    reports_seen = 0;
    while (now - start <= last) begin
      int at;
      phase_mask_t want;
      at = int'(now - start);
      foreach (step_at[i]) begin
        if (at == step_at[i] - PIPE - 1) begin
          shot_req = 1'b1;
          shot_value = steps[i] * 16;
        end
      end

      // Phase states
      if (at < HEAD_FALL) want = d_mask;
      else if (at < RAISE_AT) want = '0;
      else if (at < DROP_AT) want = active_mask(nph_t'(2)) & ~d_mask;
      else if (at < window) want = '0;
      else if (at < DROP_K_AT) want = d_mask;
      else if (at < 2 * window) want = '0;
      else want = phase_mask_t'(1) << 12;
      if (pwm != want) begin
        fail($sformatf("%s: %b high in cycle %0d, expected %b", label, pwm, at, want));
      end

      // Strobes, judgements and clips
      if (fine_strobe && !((at == HEAD_FALL) && (fine_phase == 4) && (fine_code == 10))) begin
        fail($sformatf("%s: strobe for phase %0d with code %0d in cycle %0d", label, fine_phase,
                       fine_code, at));
      end
      if (report_valid && (at > HEAD_FALL)) begin
        if ((at == window) && (report_slot == 4) && (report_served == 0) &&
            (report_adjust == 0)) begin
          reports_seen++;
        end else begin
          fail($sformatf("%s: report in cycle %0d, slot %0d, served %0d, adjust %0d", label, at,
                         report_slot, report_served, report_adjust));
        end
      end
      if (evt.clip && (at >= window)) clips_seen++;
      @(negedge clk);
    end

    if (reports_seen != 1) fail($sformatf("%s: window 1 was not judged at its start", label));
    if (clips_seen != 1) begin
      fail($sformatf("%s: %0d clip events from the count rise, expected 1", label, clips_seen));
    end
    wait_cycles(PERIOD);
  endtask

  // COUNT RISE BEFORE A SHED TO FOUR PHASES
  // 8 phases at 1030 (k = 0) with a shed to 4 phases armed, so phase 0, the head of the last
  // window, rises at its start and falls after 32 cycles with code 6, which judges that window.
  // 8292 (k = 4 at 8 phases, k = 2 and h = 4 at 4) from cycle 10 of slot 15 asks for four
  // phases, and the three other phases that stay (4, 8 and 12) cannot make it, so hm_lsb raises
  // phase 0 by a count rise and the repaired set raises the three others. At the period start
  // phase 0 is D of its own window at four phases, where it has no designated fall either. That
  // window is judged at its start with no clip, because phase 0 fell at its T in the window before
  // and its carry is 0. Phase 12, at rel 3 there, falls as a run fall, and phase 0 falls as a run
  // fall at the start of window 1, where it is at rel 3 and E = 4 stays high.
  task automatic test_count_rise_8_to_4();
    localparam int LOW = 1030;
    localparam int HIGH = 8292;
    string label;
    int head_start;
    int head_fall;
    int rise;
    int next_start;
    int last;
    int clips_shed;
    int clips_drop;
    int reports_seen;
    longint period_at;
    phase_mask_t staying;
    label = "count rise before a shed from 8 to 4 phases";
    head_start = (NUM_PHASES - 2) * int'(SLOT);
    head_fall = head_start + LOW / int'(FINE);
    rise = (NUM_PHASES - 1) * int'(SLOT) + 10;
    next_start = int'(PERIOD) + int'(PERIOD >> 2);
    last = next_start + 8;
    staying = active_mask(nph_t'(2));

    set_timing(3, 2, 2, PERIOD);
    do_reset();
    start_run(LOW * 16);
    wait_cycles(3 * PERIOD);
    wait_at(8, 0);
    request_apply(2);
    auto_duty = 1'b0;
    wait_at(NUM_PHASES - 2, 0);
    period_at = now - head_start;
    clips_shed = 0;
    clips_drop = 0;
    reports_seen = 0;
    while (now - period_at <= last) begin
      int at;
      phase_mask_t want;
      at = int'(now - period_at);
      if (at == rise - PIPE - 1) begin
        shot_req = 1'b1;
        shot_value = HIGH * 16;
      end

      // Phase states
      if (at < head_fall) want = phase_mask_t'(1);
      else if (at < rise) want = '0;
      else if (at < int'(PERIOD)) want = staying;
      else if (at < next_start) want = staying & ~(phase_mask_t'(1) << 12);
      else want = (phase_mask_t'(1) << 4) | (phase_mask_t'(1) << 8);
      if ((at <= next_start) && (pwm != want)) begin
        fail($sformatf("%s: %b high in cycle %0d, expected %b", label, pwm, at, want));
      end
      if ((at > next_start) && pwm[0]) begin
        fail($sformatf("%s: phase 0 high in cycle %0d after its run fall", label, at));
      end
      if ((at == int'(PERIOD)) && (in_force.nph != 2)) begin
        fail($sformatf("%s: the shed is not in force at the period start", label));
      end

      // Strobes, judgements and clips
      if (fine_strobe && (at <= next_start) &&
          !((at == head_fall) && (fine_phase == 0) && (fine_code == LOW % FINE))) begin
        fail($sformatf("%s: strobe for phase %0d with code %0d in cycle %0d", label, fine_phase,
                       fine_code, at));
      end
      if (report_valid && (at > head_fall) && (at <= next_start)) begin
        if ((at == int'(PERIOD)) && (report_slot == 0) && (report_served == 0) &&
            (report_adjust == 0)) begin
          reports_seen++;
        end else begin
          fail($sformatf("%s: report in cycle %0d, slot %0d, served %0d, adjust %0d", label, at,
                         report_slot, report_served, report_adjust));
        end
      end
      if (evt.clip && (at > head_fall) && (at < next_start)) clips_shed++;
      if (evt.clip && (at >= next_start)) clips_drop++;
      @(negedge clk);
    end

    if (reports_seen != 1) begin
      fail($sformatf("%s: the first window at four phases was not judged at its start", label));
    end
    if (clips_shed != 1) begin
      fail($sformatf("%s: %0d clip events up to the start of window 1, expected 1", label,
                     clips_shed));
    end
    if (clips_drop != 1) begin
      fail($sformatf("%s: %0d clip events from the start of window 1, expected 1", label,
                     clips_drop));
    end
    wait_cycles(PERIOD);
  endtask

  // TWO PHASES AT K = 1
  // 2 phases at 8200 (k = 1 = N - 1, Tc = 256, Tf = 8). D rises at its window start by the
  // window-start rule, where the fall of the other phase was committed in the cycle before, so
  // that rise is not a count rise. D stays high through its window, its fall is committed with
  // x = 0 and code 8, and it falls at the next window start with 8200 fine steps. In the last
  // cycle of every window the port carries D's strobe with code 8 and the report of D's window
  // with nothing served or adjusted, for eight windows with no clip or limit event.
  task automatic test_count_rise_2_steady();
    localparam int COMMAND = 8200;
    string label;
    int window;
    int windows;
    int strobes_seen;
    int reports_seen;
    int clips_before;
    int limits_before;
    int count_rises_before;
    longint start;
    label = "two phases at 8200";
    window = int'(PERIOD >> 1);
    windows = 8;

    set_timing(1, 2, 2, PERIOD);
    do_reset();
    start_run(COMMAND * 16);
    wait_cycles(3 * PERIOD);
    wait_at(0, 0);
    start = now;
    strobes_seen = 0;
    reports_seen = 0;
    clips_before = clips;
    limits_before = limits;
    count_rises_before = count_rises;
    while (now - start < windows * window) begin
      int at;
      int des;
      bit last_cycle;
      at = int'(now - start);
      des = ((at / window) % 2) * 8;
      last_cycle = (at % window) == window - 1;
      if (pwm != (phase_mask_t'(1) << des)) begin
        fail($sformatf("%s: %b high in cycle %0d of window %0d", label, pwm, at % window,
                       at / window));
      end
      if (fine_strobe) begin
        if (last_cycle && (int'(fine_phase) == des) &&
            (longint'(fine_code) == COMMAND % FINE)) begin
          strobes_seen++;
        end else begin
          fail($sformatf("%s: strobe for phase %0d with code %0d in cycle %0d of window %0d",
                         label, fine_phase, fine_code, at % window, at / window));
        end
      end
      if (report_valid) begin
        if (last_cycle && (int'(report_slot) == des) && (report_served == 0) &&
            (report_adjust == 0)) begin
          reports_seen++;
        end else begin
          fail($sformatf("%s: report in cycle %0d of window %0d, slot %0d, %s %0d, adjust %0d",
                         label, at % window, at / window, report_slot, "served", report_served,
                         report_adjust));
        end
      end
      @(negedge clk);
    end

    // Every pulse that rose in the stretch, after the delay line
    wait_cycles(4);
    for (int p = 0; p < NUM_PHASES; p++) begin
      foreach (pulses[p][i]) begin
        if ((pulses[p][i].rise > start * FINE) &&
            (pulses[p][i].rise <= (start + windows * window) * FINE) &&
            (pulses[p][i].fall - pulses[p][i].rise != COMMAND)) begin
          fail($sformatf("%s: phase %0d on %0d fine steps from cycle %0d, expected %0d", label, p,
                         pulses[p][i].fall - pulses[p][i].rise, pulses[p][i].rise / FINE,
                         COMMAND));
        end
      end
    end
    if ((strobes_seen != windows) || (reports_seen != windows)) begin
      fail($sformatf("%s: %0d strobes and %0d reports in %0d windows", label, strobes_seen,
                     reports_seen, windows));
    end
    if ((clips != clips_before) || (limits != limits_before)) begin
      fail($sformatf("%s: %0d clip and %0d limit events", label, clips - clips_before,
                     limits - limits_before));
    end
    if (count_rises != count_rises_before) begin
      fail($sformatf("%s: %0d rises taken as count rises", label,
                     count_rises - count_rises_before));
    end
  endtask

  // COUNT RISE AND THEN K = 0
  // 2^+nph phases (8 or 4), min_on 4 and min_off 2, and 160 (k = 0, T of 5 cycles) with a shed
  // to one phase armed, so phase 0, the head of the last window, rises at its start and falls
  // after 5 cycles with no code, which judges that window. The duty limit (k = N - 1), valid in
  // the last cycle of the first slot of the window, reaches pwm_o in cycle 2 of the next slot,
  // and +last (0, or 160 again), valid in its first cycle, in cycle 3. The other phases leave at
  // the shed, so phase 0 is raised by a count rise and is the one phase high, and it stays E to
  // the window end because it fell as the head. The command at k = 0 drops it as a run fall as
  // soon as it has been high for min_on, in cycle 6 of that slot. With +late the limit reaches
  // pwm_o in cycle 20 of the first slot and +last in cycle 10 of the next, where phase 0 falls
  // at once. Up to the period start no other phase
  // rises, and phase 0 gets no strobe and its pulse no judgement, and its fall is one clip
  // event. At one phase +last 0 keeps every phase low, and its first window is judged at its
  // start. 160 raises phase 0 for 5 cycles at every period start, with the judgement at its
  // fall, and neither gives a clip.
  task automatic test_count_rise_zero();
    localparam longint LOW = 160;
    localparam int MIN_ON = 4;
    int nph;
    int step;
    int head_start;
    int head_fall;
    int rise;
    int drop_at;
    int fall;
    int last_cycle;
    int clips_window;
    int clips_after;
    int head_reports;
    int start_reports;
    int fall_reports;
    longint last;
    longint high;
    longint period_at;
    timing_t one_phase;
    string label;
    nph = 3;
    last = 0;
    void'($value$plusargs("nph=%d", nph));
    void'($value$plusargs("last=%d", last));
    set_timing(nph, MIN_ON, 2, PERIOD);
    one_phase = in_force;
    one_phase.nph = 0;
    step = window_slots(nph);
    high = duty_limit_of(in_force) / 16;
    head_start = (NUM_PHASES - step) * int'(SLOT);
    head_fall = head_start + int'(LOW / FINE);
    if ($test$plusargs("late")) begin
      rise = head_start + 20;
      drop_at = head_start + int'(SLOT) + 10;
    end else begin
      rise = head_start + int'(SLOT) + PIPE - 1;
      drop_at = head_start + int'(SLOT) + PIPE;
    end
    fall = (drop_at > rise + MIN_ON) ? drop_at : rise + MIN_ON;
    last_cycle = 3 * int'(PERIOD) - 1;
    label = $sformatf("count rise and then %0d at %0d phases%s", last, 1 << nph,
                      $test$plusargs("late") ? ", late" : "");

    // Set-up against the rules
    if ((nph < 2) || (nph > 3) || ((high >> (DUTY_BITS - nph)) != (1 << nph) - 1) ||
        ((last >> (DUTY_BITS - nph)) != 0) || (last > duty_limit_of(one_phase) / 16) ||
        (rise - 1 < head_fall) || (rise < head_fall + in_force.min_off) ||
        ((rise - PIPE) / int'(SLOT) == (drop_at - PIPE) / int'(SLOT)) ||
        (fall >= int'(PERIOD)) || (min_pulse_of(in_force) > LOW)) begin
      fail($sformatf("%s: the set-up does not give the case", label));
      return;
    end

    do_reset();
    start_run(LOW * 16);
    wait_cycles(3 * PERIOD);
    wait_at(8, 0);
    request_apply(0);
    auto_duty = 1'b0;
    wait_at(NUM_PHASES - step, 0);
    period_at = now - head_start;
    clips_window = 0;
    clips_after = 0;
    head_reports = 0;
    start_reports = 0;
    fall_reports = 0;
    while (now - period_at <= last_cycle) begin
      int at;
      int in_period;
      phase_mask_t want;
      at = int'(now - period_at);
      in_period = at % int'(PERIOD);
      if (at == rise - PIPE - 1) begin
        shot_req = 1'b1;
        shot_value = high * 16;
      end
      if (at == drop_at - PIPE - 1) begin
        shot_req = 1'b1;
        shot_value = last * 16;
      end

      // Phase states
      if (at < head_fall) want = phase_mask_t'(1);
      else if (at < rise) want = '0;
      else if (at < fall) want = phase_mask_t'(1);
      else if ((at < int'(PERIOD)) || (last == 0)) want = '0;
      else if (in_period < int'(LOW / FINE)) want = phase_mask_t'(1);
      else want = '0;
      if (pwm != want) begin
        fail($sformatf("%s: %b high in cycle %0d, expected %b", label, pwm, at, want));
      end
      if ((at == int'(PERIOD)) && (in_force.nph != 0)) begin
        fail($sformatf("%s: the shed is not in force at the period start", label));
      end

      // Strobes, judgements and clips
      if (fine_strobe) begin
        fail($sformatf("%s: strobe for phase %0d with code %0d in cycle %0d", label, fine_phase,
                       fine_code, at));
      end
      if (report_valid) begin
        if ((at == head_fall) && (report_slot == NUM_PHASES - step) && (report_served == 0) &&
            (report_adjust == 0)) begin
          head_reports++;
        end else if ((at >= int'(PERIOD)) && (in_period == 0) && (last == 0) &&
                     (report_slot >= NUM_PHASES) && (report_served == 0) &&
                     (report_adjust == 0)) begin
          start_reports++;
        end else if ((at >= int'(PERIOD)) && (in_period == int'(LOW / FINE)) && (last != 0) &&
                     (report_slot >= NUM_PHASES) && (report_served == 0) &&
                     (report_adjust == 0)) begin
          fall_reports++;
        end else begin
          fail($sformatf("%s: report in cycle %0d, slot %0d, served %0d, adjust %0d", label, at,
                         report_slot, report_served, report_adjust));
        end
      end
      if (evt.clip && (at > head_fall) && (at < int'(PERIOD))) clips_window++;
      if (evt.clip && (at >= int'(PERIOD))) clips_after++;
      @(negedge clk);
    end

    if (head_reports != 1) begin
      fail($sformatf("%s: %0d reports at the head's fall, expected 1", label, head_reports));
    end
    if ((start_reports + fall_reports) != 2) begin
      fail($sformatf("%s: %0d reports at one phase in two periods, expected 2", label,
                     start_reports + fall_reports));
    end
    if (clips_window != 1) begin
      fail($sformatf("%s: %0d clip events from the head's fall to the period start, expected 1",
                     label, clips_window));
    end
    if (clips_after != 0) begin
      fail($sformatf("%s: %0d clip events at one phase", label, clips_after));
    end
    wait_cycles(PERIOD);
  endtask

  // COUNT RISE CARRIED AT K = 0
  // 8 phases, min_on 31, min_off 11, and 992 (k = 0, T of 31 cycles) with a shed to 4 phases
  // armed, so phase 0, the head of the last window, rises at its start (cycle 448 of the period)
  // and falls in cycle 479, which judges that window. 8300 (k = 4) from cycle 480 wants phases 2
  // and 6, which leave at the shed, so the repaired set raises 4, 8 and 12, and hm_lsb raises
  // phase 0 by a count rise in cycle 490, once its off time allows. 1500 (k = 0 at 8 phases and
  // at 4) from cycle 492 keeps phase 0 high as E inside its minimum on-time, and the run drops 4,
  // 8 and 12 in cycle 511, once theirs has passed. At the period start phase 0 is D of window 0
  // at 4 phases and still inside min_on, so the head, phase 4, cannot rise and the window is
  // judged there with no clip. 4200 (k = 1, h = 4) from cycle 3 of window 0 makes phase 0 E
  // again, with no designated fall in that window, so it stays high with no strobe to the end of
  // the window, and phase 4 rises as the head at rem_w = 4. At the start of window 1 phase 0
  // falls as a run fall and phase 8 rises as the head.
  task automatic test_count_rise_carried();
    localparam int HEAD_START = 448;
    localparam int HEAD_FALL = 479;
    localparam int OTHERS_RISE = 480;
    localparam int RISE = 490;
    localparam int MID_AT = 492;
    localparam int OTHERS_FALL = 511;
    localparam int K1_AT = 515;
    localparam int HEAD_RISE = 636;
    localparam int NEXT_START = 640;
    localparam int LAST = 700;
    string label;
    int clips_seen;
    int reports_seen;
    longint period_at;
    phase_mask_t others;
    label = "count rise carried into its own window at k = 0";
    others = (phase_mask_t'(1) << 4) | (phase_mask_t'(1) << 8) | (phase_mask_t'(1) << 12);

    set_timing(3, 31, 11, PERIOD);
    do_reset();
    start_run(992 * 16);
    wait_cycles(3 * PERIOD);
    wait_at(8, 0);
    request_apply(2);
    auto_duty = 1'b0;
    wait_at(NUM_PHASES - 2, 0);
    period_at = now - HEAD_START;
    clips_seen = 0;
    reports_seen = 0;
    while (now - period_at <= LAST) begin
      int at;
      phase_mask_t want;
      at = int'(now - period_at);
      if (at == OTHERS_RISE - PIPE - 1) begin
        shot_req = 1'b1;
        shot_value = 8300 * 16;
      end
      if (at == MID_AT - PIPE - 1) begin
        shot_req = 1'b1;
        shot_value = 1500 * 16;
      end
      if (at == K1_AT - PIPE - 1) begin
        shot_req = 1'b1;
        shot_value = 4200 * 16;
      end

      // Phase states
      if (at < HEAD_FALL) want = phase_mask_t'(1);
      else if (at < OTHERS_RISE) want = '0;
      else if (at < RISE) want = others;
      else if (at < OTHERS_FALL) want = others | phase_mask_t'(1);
      else if (at < HEAD_RISE) want = phase_mask_t'(1);
      else if (at < NEXT_START) want = phase_mask_t'(1) | (phase_mask_t'(1) << 4);
      else want = (phase_mask_t'(1) << 4) | (phase_mask_t'(1) << 8);
      if (pwm != want) begin
        fail($sformatf("%s: %b high in cycle %0d, expected %b", label, pwm, at, want));
      end
      if ((at == int'(PERIOD)) && (in_force.nph != 2)) begin
        fail($sformatf("%s: the shed is not in force at the period start", label));
      end

      // Strobes, judgements and clips
      if (fine_strobe) begin
        fail($sformatf("%s: strobe for phase %0d with code %0d in cycle %0d", label, fine_phase,
                       fine_code, at));
      end
      if (report_valid) begin
        if ((((at == HEAD_FALL) && (report_slot == NUM_PHASES - 2)) ||
             ((at == int'(PERIOD)) && (report_slot == 0))) && (report_served == 0) &&
            (report_adjust == 0)) begin
          reports_seen++;
        end else begin
          fail($sformatf("%s: report in cycle %0d, slot %0d, served %0d, adjust %0d", label, at,
                         report_slot, report_served, report_adjust));
        end
      end
      if (evt.clip && (at > HEAD_FALL)) clips_seen++;
      @(negedge clk);
    end

    if (reports_seen != 2) begin
      fail($sformatf("%s: %0d reports, expected one at the head's fall and one at the period start",
                     label, reports_seen));
    end
    if (clips_seen != 4) begin
      fail($sformatf("%s: %0d clip events for the four run falls", label, clips_seen));
    end
    wait_cycles(PERIOD);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "steady";
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
    errors = 0;
    now = 0;
    strobes = 0;
    run = 1'b0;
    boost = 1'b0;
    hold = '0;
    trim = '0;
    set_timing(PHASE_BITS, 2, 2, PERIOD);
    case (test_name)
      "steady": test_steady();
      "edge": test_edge();
      "edge_apply": test_edge_apply();
      "trims": test_trims();
      "dither": test_dither();
      "runt": test_runt();
      "full_to_zero": test_full_to_zero();
      "random": test_random(1'b0);
      "random_reset": test_random(1'b1);
      "random_init": test_random_init();
      "shed": test_shed();
      "shed_fine": test_shed_pending_fine();
      "shed_increase": test_shed_increase();
      "late_apply": test_late_apply();
      "boost_end": test_boost_end();
      "k_to_top": test_k_to_top();
      "decrease_window": test_decrease_window();
      "add_then_zero": test_add_then_zero();
      "two_phase": test_two_phase();
      "top_edge": test_top_edge();
      "top_step": test_top_step();
      "top_head": test_top_head();
      "clip": test_clip();
      "boost_enable": test_boost_enable();
      "hold": test_hold();
      "carry_twice": test_carry_twice();
      "top_boundary": test_top_boundary();
      "trim_window": test_trim_window();
      "top_trim": test_top_trim();
      "tail_drop": test_tail_drop();
      "zero_step": test_zero_step();
      "zero_dither": test_zero_dither();
      "zero_commit": test_zero_commit();
      "zero_refall": test_zero_refall();
      "head_top": test_head_top();
      "head_carry": test_head_carry();
      "zero_runt": test_zero_runt();
      "clip_count": test_clip_count();
      "zero_carry": test_zero_carry();
      "lazy_head": test_lazy_head();
      "tail_limit": test_tail_limit();
      "cross_run": test_cross_run();
      "runt_max_on": test_runt_max_on();
      "runt_lift": test_runt_lift();
      "step_after_fall": test_step_after_fall();
      "cut_top": test_cut_top();
      "cross": test_cross();
      "head_trim": test_head_trim();
      "run_start": test_run_start();
      "head_hold": test_head_hold();
      "zero_requant": test_zero_requant();
      "requant_noise": test_requant_noise();
      "shed_last": test_shed_last();
      "max_on_together": test_max_on_together();
      "maxon_spent": test_maxon_spent();
      "maxon_passed": test_maxon_passed();
      "off_recent": test_off_recent();
      "boost_max_on": test_boost_max_on();
      "boost_top_min_on": test_boost_top_min_on();
      "boost_k0_min_on": test_boost_k0_min_on();
      "look_ahead": test_look_ahead();
      "on_recent": test_on_recent();
      "commit_count": test_commit_count();
      "count_rise": test_count_rise();
      "count_rise_head": test_count_rise_head();
      "count_rise_k0": test_count_rise_k0();
      "count_rise_8_to_4": test_count_rise_8_to_4();
      "count_rise_2_steady": test_count_rise_2_steady();
      "count_rise_zero": test_count_rise_zero();
      "count_rise_carried": test_count_rise_carried();
      default: fail({"unknown test ", test_name});
    endcase
    $display("%s: %0d strobes, %0d rises checked, %0d count rises", test_name, strobes,
             min_off_checked, count_rises);
    $display("%s: invariant 1 checked in %0d cycles, excused in %0d of the start wait and %0d %s",
             test_name, inv1_checked, inv1_start_excused, inv1_timing_excused,
             "timing exceptions");
    $display("%s: %0d limit, %0d clip and %0d runt events", test_name, limits, clips, runts);
    if (inv1_checked == 0) fail("invariant 1 never checked");
    if (errors == 0) $display("TB_RESULT: PASS");
    else $display("TB_RESULT: FAIL %0d errors", errors);
    $finish;
  end

  // COUNT RISE
  // E is the head after D at four or more phases while k = 0 or after the head fell at k = 0 in
  // the window, and D otherwise. A rise of E at k of 1 or more is a count rise, except for D at
  // its own window start at one and two phases, where the window-start rule raises it, and it
  // needs the other phases unable to make k. The pulse has no designated fall up to the end of
  // its window. A fallen head raised so is carried into its own next window when that window is
  // at four or more phases, whatever the count before and also at k = 0 there, and has no
  // designated fall there either. In those windows the pulse gets no strobe, and while it is E
  // it falls only at max_on, when k + 1 other phases must stay high, or at k = 0, the last two
  // once it has met min_on. A count-risen D stops being E when k drops to 0, and a fallen head
  // stays E to the window end at any k. A count rise at a window start, and the start of a
  // carried window at k of 1 or more, must be judged there. A boost ends all of this. The block
  // stands after the test sequence, so that adding it left the random values of the tests
  // unchanged.
  bit head_fell;
  int count_rises;
  bit rise_open[NUM_PHASES];  // count-risen, no designated fall in this window
  bit rise_head[NUM_PHASES];  // raised as a fallen head
  bit rise_carried[NUM_PHASES];  // in the own window of that head
  longint rise_until[NUM_PHASES];

  always @(negedge clk) begin
    int step;
    int des;
    int head;
    int edge_phase;
    int window_left;
    step = window_slots(int'(cfg.nph));
    des = int'(designated);
    head = (des + step) % NUM_PHASES;
    window_left = (des + step - int'(tb.slot)) * int'(SLOT) - int'(tb.cycle) - 1;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (pwm[p] && !pin[p]) pulse_count_risen[p] = 1'b0;
    end
    if (!rst_n || !inv1_scope || inv1_start_wait) begin
      head_fell = 1'b0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        rise_open[p] = 1'b0;
        pulse_count_risen[p] = 1'b0;
      end
    end else begin
      if (tb.window_start) head_fell = 1'b0;
      edge_phase = ((cfg.nph >= 2) && ((k_expect == 0) || head_fell)) ? head : des;

      // Window ends, and the own window of a fallen head
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (rise_open[p] && (now > rise_until[p])) begin
          if (rise_head[p] && !rise_carried[p] && tb.window_start && (p == des) && pin[p] &&
              (cfg.nph >= 2)) begin
            rise_until[p] = now + window_left;
            rise_carried[p] = 1'b1;
            if ((k_expect >= 1) && (!report_valid || (int'(report_slot) != des))) begin
              fail($sformatf("window of phase %0d, high from a count rise, not judged at its start",
                             des));
            end
          end else begin
            rise_open[p] = 1'b0;
          end
        end
      end

      // Strobes and falls of a count-risen pulse
      if (fine_strobe && rise_open[fine_phase]) begin
        fail($sformatf("strobe for phase %0d in a window of its count rise", fine_phase));
      end
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (rise_open[p] && pin[p] && !pwm[p]) begin
          int on_cycles;
          bit cut;
          bit dropped;
          on_cycles = pin_high_before[p] + 1;
          cut = (decision_limits.max_on < PERIOD) && (on_cycles >= decision_limits.max_on);
          dropped = ((must_count >= k_expect + 1) || (k_expect == 0)) &&
                    (on_cycles >= decision_limits.min_on);
          if ((p == edge_phase) && !cut && !dropped) begin
            fail($sformatf("count-risen phase %0d fell as E after %0d cycles with k = %0d, %s", p,
                           on_cycles, k_expect,
                           "neither at max_on, nor at k = 0 or for the stuck phases past min_on"));
          end
          rise_open[p] = 1'b0;
        end
      end

      // Rise of E. At k = N-1 and a window start the phase N-1 positions before D, high with no
      // extended fall pending, has passed its own window and does not count.
      if (pwm[edge_phase] && !pin[edge_phase] && (k_expect >= 1) &&
          ((cfg.nph >= 2) || !tb.window_start)) begin
        int others;
        int passed;
        count_rises++;
        others = can_count - int'(can_mask[edge_phase]);
        passed = (des + NUM_PHASES - step) % NUM_PHASES;
        if ((cfg.nph >= 2) && tb.window_start && (k_expect == (1 << int'(cfg.nph)) - 1) &&
            pin[passed] && can_mask[passed] &&
            !(tail_hold_d1 && (int'(tail_phase_d1) == passed))) begin
          others--;
        end
        if (others >= k_expect) begin
          fail($sformatf("E = %0d rose with k = %0d while %0d other phases could be high",
                         edge_phase, k_expect, others));
        end
        if (tb.window_start && (!report_valid || (int'(report_slot) != des))) begin
          fail($sformatf("window of phase %0d, raised by a count rise at its start, %s", des,
                         "not judged there"));
        end
        rise_open[edge_phase] = 1'b1;
        pulse_count_risen[edge_phase] = 1'b1;
        rise_head[edge_phase] = (cfg.nph >= 2) && (edge_phase == head);
        rise_carried[edge_phase] = 1'b0;
        rise_until[edge_phase] = now + window_left;
      end

      if ((cfg.nph >= 2) && pin[head] && !pwm[head] && (k_expect == 0)) head_fell = 1'b1;
    end
  end

endmodule
