// Time-shared edge generator: in-slot counter, designated fall, fine-delay port and runt reports.
`include "hm_assert.svh"

module hm_lsb
  import hm_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         run_i,
    input  mod_cfg_t                                     cfg_i,
    input  timebase_t                                    tb_i,
    input  duty_t                                        cmd_duty_i,
    input  carry_t                                       cmd_served_i,
    input  carry_slot_t                                  cmd_slot_i,
    input  logic        [ NUM_PHASES-1:0][TRIM_BITS-1:0] trim_i,
    input  phase_mask_t                                  hold_i,
    input  logic                                         boost_i,
    input  phase_idx_t                                   des_phase_i,
    input  phase_idx_t                                   des_phase_ahead_i,
    input  phase_mask_t                                  des_select_ahead_i,
    input  nph_t                                         nph_next_i,
    input  nph_t                                         nph_ahead_i,
    input  logic                                         des_high_i,
    input  max_on_t                                      des_on_i,
    input  logic                                         des_at_min_on_i,
    input  logic                                         des_at_max_on_i,
    input  logic                                         des_can_rise_i,
    input  logic        [    SLOT_BITS:0]                des_rem_i,
    input  logic                                         window_start_next_i,
    input  logic                                         window_last_next_i,
    input  logic                                         rise_block_i,
    input  logic                                         head_ok_i,
    input  logic                                         crowd_i,
    input  logic                                         short_i,
    output logic        [  SLOT_BITS-1:0]                cycle_o,
    output logic                                         edge_head_next_o,
    output logic        [ PHASE_BITS-1:0]                k_next_o,
    output logic                                         des_rise_o,
    output logic                                         des_fall_o,
    output logic                                         des_drop_o,
    output logic                                         des_fine_o,
    output logic                                         des_commit_o,
    output logic                                         des_commit_fine_o,
    output phase_idx_t                                   des_commit_phase_o,
    output logic                                         tail_hold_o,
    output phase_idx_t                                   tail_phase_o,
    output logic        [ PHASE_BITS-1:0]                k_o,
    output logic                                         none_o,
    output logic        [PERIOD_BITS-1:0]                lsb_cycles_o,
    output phase_idx_t                                   head_phase_o,
    output duty_t                                        duty_o,
    output logic                                         clip_o,
    output logic                                         runt_o,
    output logic                                         fine_strobe_o,
    output phase_idx_t                                   fine_phase_o,
    output logic        [  FINE_BITS-1:0]                fine_code_o,
    output logic                                         report_valid_o,
    output carry_slot_t                                  report_slot_o,
    output carry_t                                       report_served_o,
    output carry_t                                       report_adjust_o
);

  localparam int unsigned TIME_BITS = DUTY_BITS + 2;  // signed fine steps, d + trim
  localparam int unsigned PULSE_BITS = SLOT_BITS + FINE_BITS;

  typedef logic signed [TIME_BITS-1:0] time_t;
  typedef logic [PULSE_BITS-1:0] pulse_t;
  typedef logic [FINE_BITS-1:0] fine_t;

  // IN-SLOT COUNTER
  logic [SLOT_BITS-1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign cycle_o = cycle_q;

  // MINIMUM PULSE
  min_time_t pulse_cycles;
  pulse_t pulse;
  pulse_t pulse_half;

  // The minimum pulse never exceeds the maximum on-time, which wins when both are set.
  always_comb begin
    pulse_cycles = (cfg_i.min_on == '0) ? min_time_t'(1) : cfg_i.min_on;
    if (max_on_t'(pulse_cycles) > cfg_i.max_on) begin
      pulse_cycles = min_time_t'(cfg_i.max_on);
    end
  end
  assign pulse = {{(PULSE_BITS - SLOT_BITS) {1'b0}}, pulse_cycles} << FINE_BITS;
  assign pulse_half = pulse >> 1;

  // FALL TIME STAGE
  // Prepared for the phase designated two cycles later, so the add and the clamps are
  // registered before the compare with the on timer.
  logic [PHASE_BITS-1:0] k_ahead;
  logic [PHASE_BITS-1:0] k_next;
  logic head_next;
  time_t duty_signed;
  time_t time_sum;
  time_t time_low;
  time_t time_high;
  time_t time_legal;
  logic is_none;
  logic is_runt;

  time_t time_q;
  time_t time_sum_q;  // T before its clamps, for the clip at the decision
  logic time_clip;
  logic none_q;
  logic runt_q;
  logic skip_q;
  logic [PHASE_BITS-1:0] k_q;
  logic at_top_q;  // k_q at N-1
  logic [PERIOD_BITS-1:0] lsb_cycles_q;
  phase_idx_t head_phase_q;
  duty_t lsb_ahead;
  phase_idx_t head_ahead;
  logic [TRIM_BITS-1:0] head_trim;
  time_t head_sum;
  logic [PERIOD_BITS-1:0] head_cycles;
  duty_t duty_q;
  carry_t served_q;
  carry_slot_t slot_q;
  carry_t adjust_skip_q;
  carry_t adjust_extend_q;

  // COUNT SPLITS
  // The phase count two cycles ahead arrives late from the time base, so every split of the
  // command that it sets is formed for each count beforehand, with the low part of the sum d + t,
  // and the count only selects among them. T and h are loaded only while run_i is high, so their trims are
  // selected for the command's own k.
  localparam int unsigned NPH_COUNTS = 1 << NPH_BITS;

  // The trims are picked with one-hot selects. hm_mpm registers the select of D, and the select
  // of a phase a fixed step from D is a rotation of it, so E's trim is not decoded from a phase
  // index. k = 0 only picks one of the two trims, which keeps the command's load off the selects.
  function automatic logic [TRIM_BITS-1:0] trim_of(logic [NUM_PHASES-1:0][TRIM_BITS-1:0] trims,
                                                   phase_mask_t select);
    logic [TRIM_BITS-1:0] trim;
    trim = '0;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      trim = trim | (select[p] ? trims[p] : '0);
    end
    return trim;
  endfunction

  phase_mask_t des_select;
  logic [NPH_COUNTS-1:0][PHASE_BITS-1:0] k_split;
  logic [NPH_COUNTS-1:0] k_zero_split;
  logic [NPH_COUNTS-1:0] head_split;
  phase_idx_t [NPH_COUNTS-1:0] step_split;  // one position at each count
  phase_idx_t [NPH_COUNTS-1:0] head_phase_split;
  phase_idx_t [NPH_COUNTS-1:0] head_run_split;  // head at the command's k
  logic [NPH_COUNTS-1:0][TRIM_BITS-1:0] edge_trim_split;
  logic [NPH_COUNTS-1:0][TRIM_BITS:0] edge_sum_split;  // low bits of d + t and their carry
  logic [NPH_COUNTS-1:0][TRIM_BITS-1:0] head_trim_split;
  logic [NPH_COUNTS-1:0] top_split;  // k at N-1
  logic k_zero;

  assign des_select = des_select_ahead_i;

  always_comb begin
    for (int unsigned n = 0; n < NPH_COUNTS; n++) begin
      k_split[n] = PHASE_BITS'(cmd_duty_i >> (DUTY_BITS - n));
      k_zero_split[n] = k_split[n] == '0;
      top_split[n] = k_split[n] == PHASE_BITS'((1 << n) - 1);
      head_split[n] = (!run_i || k_zero_split[n]) && (n >= 2);
      step_split[n] = phase_idx_t'(1) << (PHASE_BITS - n);
      head_phase_split[n] = des_phase_ahead_i + (head_split[n] ? step_split[n] : '0) +
                            (phase_idx_t'(run_i ? k_split[n] : '0) << (PHASE_BITS - n));
      edge_trim_split[n] = trim_of(trim_i, des_select);
      head_run_split[n] = des_phase_ahead_i + (phase_idx_t'(k_split[n]) << (PHASE_BITS - n));
      if (k_zero_split[n] && (n >= 2)) begin
        edge_trim_split[n] = trim_of(
            trim_i, phase_mask_t'({des_select, des_select} >> (NUM_PHASES - int'(step_split[n]))));
        head_run_split[n] = des_phase_ahead_i + step_split[n];
      end
      head_trim_split[n] = trim_of(trim_i, phase_mask_t'(1) << head_run_split[n]);
      edge_sum_split[n]  = {1'b0, TRIM_BITS'(cmd_duty_i)} + {1'b0, edge_trim_split[n]};
    end
  end

  assign k_ahead = k_split[nph_ahead_i];
  assign k_zero = k_zero_split[nph_ahead_i];
  assign duty_signed = time_t'({2'b00, cmd_duty_i});
  assign lsb_ahead = cmd_duty_i & duty_t'((1 << (DUTY_BITS - int'(nph_ahead_i))) - 1);

  // CARRY-SELECT SUMS
  // A trim reaches only the low TRIM_BITS bits of its sum. The high part is the other operand's
  // own less one, as is or plus one, and the low carry and the trim's sign pick one, so the high
  // adds are made from the registered command. The clamps of T compare each high part with the
  // limits beforehand as well, and the low bits only settle a tie.
  localparam int unsigned LOW_BITS = TRIM_BITS;
  localparam int unsigned HIGH_BITS = TIME_BITS - LOW_BITS;

  typedef logic [LOW_BITS-1:0] low_t;
  typedef logic signed [HIGH_BITS-1:0] high_t;
  typedef high_t [2:0] highs_t;  // less one, as is, plus one
  typedef logic [2:0] pick_t;

  function automatic highs_t highs_of(time_t base);
    high_t high;
    high = high_t'(base >>> LOW_BITS);
    return {high + 1'b1, high, high - 1'b1};
  endfunction

  // The high part moves by the low carry less the trim's sign.
  function automatic pick_t pick_of(logic carry, logic sign);
    if (carry == sign) begin
      return 3'b010;
    end
    return carry ? 3'b100 : 3'b001;
  endfunction

  function automatic high_t high_of(highs_t highs, pick_t pick);
    high_t high;
    high = '0;
    for (int unsigned m = 0; m < 3; m++) begin
      high = high | (pick[m] ? highs[m] : '0);
    end
    return high;
  endfunction

  // Each high part against the high part of a bound: below, level with it or above.
  function automatic pick_t highs_below(highs_t highs, time_t bound);
    pick_t below;
    for (int unsigned m = 0; m < 3; m++) begin
      below[m] = $signed(highs[m]) < high_t'(bound >>> LOW_BITS);
    end
    return below;
  endfunction

  function automatic pick_t highs_level(highs_t highs, time_t bound);
    pick_t level;
    for (int unsigned m = 0; m < 3; m++) begin
      level[m] = $signed(highs[m]) == high_t'(bound >>> LOW_BITS);
    end
    return level;
  endfunction

  function automatic pick_t highs_above(highs_t highs, time_t bound);
    pick_t above;
    for (int unsigned m = 0; m < 3; m++) begin
      above[m] = $signed(highs[m]) > high_t'(bound >>> LOW_BITS);
    end
    return above;
  endfunction

  function automatic logic sum_beyond(pick_t beyond, pick_t level, pick_t pick, logic low_beyond);
    return |(beyond & pick) || (|(level & pick) && low_beyond);
  endfunction

  logic [TRIM_BITS-1:0] edge_trim;
  highs_t duty_highs;
  highs_t lsb_highs;
  logic [LOW_BITS:0] time_low_sum;
  logic [LOW_BITS:0] head_low_sum;
  pick_t time_pick;
  pick_t head_pick;
  low_t time_low_bits;
  pick_t pulse_below;
  pick_t pulse_level;
  pick_t zero_below;
  pick_t high_above;
  pick_t high_level;
  logic low_below;
  logic low_above;
  logic under_pulse;
  logic time_below;
  logic time_above;

  assign edge_trim = edge_trim_split[nph_ahead_i];
  assign duty_highs = highs_of(duty_signed);
  assign time_low_sum = edge_sum_split[nph_ahead_i];
  assign time_low_bits = low_t'(time_low_sum);
  assign time_pick = pick_of(time_low_sum[LOW_BITS], edge_trim[TRIM_BITS-1]);
  assign time_sum = time_t'({high_of(duty_highs, time_pick), time_low_bits});

  assign pulse_below = highs_below(duty_highs, time_t'({2'b00, pulse}));
  assign pulse_level = highs_level(duty_highs, time_t'({2'b00, pulse}));
  assign zero_below = highs_below(duty_highs, '0);
  assign high_above = highs_above(duty_highs, time_high);
  assign high_level = highs_level(duty_highs, time_high);

  // Below zero is below in the high part alone.
  assign low_below = time_low_bits < low_t'(pulse);
  assign low_above = time_low_bits > low_t'(time_high);
  assign under_pulse = sum_beyond(pulse_below, pulse_level, time_pick, low_below);
  assign time_below = k_zero ? under_pulse : |(zero_below & time_pick);
  assign time_above = sum_beyond(high_above, high_level, time_pick, low_above);

  // EDGE PHASE
  // At k = 0 with four or more phases the pulse of a window is its head's, one position after
  // the designated phase, so k = 0 and k = 1 share their rises. The choice follows the k that
  // k_q takes, and hm_mpm registers its phase, timers and positions from the same bit.
  assign k_next = run_i ? k_ahead : '0;
  assign head_next = head_split[nph_ahead_i];
  assign edge_head_next_o = head_next;
  assign k_next_o = k_next;

  // LAZY HEAD
  // hm_mpm raises the head, k positions after E, once rem_w is at most h, one more than the
  // whole cycles of L + t for the head's own trim and at least 1. This carries h - 1, and hm_mpm
  // compares it with rem_w - 1.
  assign head_ahead = head_phase_split[nph_ahead_i];
  assign head_trim = head_trim_split[nph_ahead_i];
  assign lsb_highs = highs_of(time_t'({2'b00, lsb_ahead}));
  assign head_low_sum = {1'b0, low_t'(lsb_ahead)} + {1'b0, head_trim};
  assign head_pick = pick_of(head_low_sum[LOW_BITS], head_trim[TRIM_BITS-1]);
  assign head_sum = time_t'({high_of(lsb_highs, head_pick), low_t'(head_low_sum)});

  always_comb begin
    if (head_sum[TIME_BITS-1]) begin
      head_cycles = '0;
    end else if ((head_sum >> FINE_BITS) > time_t'({PERIOD_BITS{1'b1}})) begin
      head_cycles = '1;
    end else begin
      head_cycles = PERIOD_BITS'(head_sum >> FINE_BITS);
    end
  end

  assign is_none   = k_zero && (cmd_duty_i == '0);
  assign is_runt   = k_zero && !is_none && (duty_signed < time_t'({2'b00, pulse}));
  assign time_low  = k_zero ? time_t'({2'b00, pulse}) : '0;
  assign time_high = time_t'({1'b0, cfg_i.max_on, {FINE_BITS{1'b0}}});

  always_comb begin
    if (is_none) begin
      time_legal = '0;
    end else if (is_runt) begin
      time_legal = time_t'({2'b00, pulse});
    end else if (time_below) begin
      time_legal = time_low;
    end else if (time_above) begin
      time_legal = time_high;
    end else begin
      time_legal = time_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
      time_sum_q <= '0;
      none_q <= 1'b1;
      runt_q <= 1'b0;
      skip_q <= 1'b0;
      k_q <= '0;
      at_top_q <= 1'b0;
      lsb_cycles_q <= '0;
      head_phase_q <= '0;
      duty_q <= '0;
      served_q <= '0;
      slot_q <= '0;
      adjust_skip_q <= '0;
      adjust_extend_q <= '0;
    end else if (!run_i) begin
      time_q <= '0;
      time_sum_q <= '0;
      none_q <= 1'b1;
      runt_q <= 1'b0;
      skip_q <= 1'b0;
      k_q <= '0;
      at_top_q <= (nph_ahead_i == '0);
      lsb_cycles_q <= '0;
      head_phase_q <= head_ahead;
      duty_q <= '0;
      served_q <= '0;
      slot_q <= cmd_slot_i;
      adjust_skip_q <= '0;
      adjust_extend_q <= '0;
    end else begin
      time_q <= time_legal;
      time_sum_q <= time_sum;
      none_q <= is_none;
      runt_q <= is_runt;
      skip_q <= is_runt && (cmd_duty_i < duty_t'(pulse_half));
      k_q <= k_ahead;
      at_top_q <= top_split[nph_ahead_i];
      lsb_cycles_q <= head_cycles;
      head_phase_q <= head_ahead;
      duty_q <= cmd_duty_i;
      served_q <= cmd_served_i;
      slot_q <= cmd_slot_i;
      adjust_skip_q <= -carry_t'(cmd_duty_i);
      adjust_extend_q <= carry_t'(pulse) - carry_t'(cmd_duty_i);
    end
  end

  assign k_o = k_q;
  assign none_o = none_q;
  assign lsb_cycles_o = lsb_cycles_q;
  assign head_phase_o = head_phase_q;
  assign duty_o = duty_q;

  // DESIGNATED FALL
  max_on_t time_cycles;
  fine_t time_fine;
  max_on_t on_next;
  max_on_t on_after;
  logic at_top;
  logic single;
  logic top_one;
  logic tail_mode;
  logic [SLOT_BITS:0] need;
  logic top_force;
  logic top_code_ok;
  logic live;
  logic start_rise;
  logic count_rise;
  logic count_live;
  logic due;
  logic exact;
  logic at_max_on;
  logic head_wait;
  logic fall;
  logic commit;
  logic commit_open;  // a commit unless E falls
  logic judge_start;
  fine_t code_fall;
  fine_t code_commit;
  fine_t code;
  logic strobe;
  logic report;
  logic judged_q;
  carry_t adjust;

  assign time_cycles = max_on_t'(time_q >>> FINE_BITS);
  assign time_fine = fine_t'(time_q);
  assign on_next = des_on_i;  // hm_mpm counts 1 in the rise cycle
  assign on_after = (on_next == '1) ? on_next : on_next + 1'b1;
  assign need = (cfg_i.min_off == '0) ? (SLOT_BITS + 1)'(1) : {1'b0, cfg_i.min_off};
  // hm_mpm registers nph_ahead_i as nph_next_i, so the compare of k with N-1 is registered beside
  // k_q. This keeps it off the tail hold into the counts of hm_mpm. Out of reset the count is the
  // full one, where k_q = 0 is not at the top.
  assign at_top = at_top_q;
  assign single = (nph_next_i == '0);
  // At one phase D is also the next window's head, so it must be low at least max(min_off, 1)
  // cycles before its window ends. At k = N-1 with more phases D stays high through its window
  // and its fall is extended into the next one, where it is the tail.
  assign top_one = at_top && single;
  assign tail_mode = at_top && !single;
  assign top_force = top_one && (des_rem_i <= need);
  assign top_code_ok = des_rem_i > {1'b0, cfg_i.min_off};

  // ON TIMER COMPARES
  // on2 is compared as on1 against each limit less one, which keeps the increment off the path
  // from the on timer to the fine port.
  logic on2_min_on;
  logic on2_max_on;
  logic on2_reached;
  logic on2_exact;

  function automatic logic on2_reaches(max_on_t on1, max_on_t limit);
    return (limit == '0) || (on1 >= limit - 1'b1);
  endfunction

  assign on2_min_on  = on2_reaches(on_next, max_on_t'(cfg_i.min_on));
  assign on2_max_on  = on2_reaches(on_next, cfg_i.max_on);
  assign on2_reached = on2_reaches(on_next, time_cycles);
  assign on2_exact   = on2_reached && ((time_cycles == '1) || !due);

  // BOOST GATE
  // The same gate as in hm_mpm: a boost already high while the first rise waits for a window
  // start is ignored until it ends.
  logic boost_skip_q;
  logic boost;

  assign boost = boost_i && run_i && !boost_skip_q && !rise_block_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boost_skip_q <= 1'b0;
    end else begin
      boost_skip_q <= boost_i && (boost_skip_q || !run_i || rise_block_i);
    end
  end

  // COMMITTED FALL
  // A fall committed in the cycle before is in force on the phase states of the next cycle.
  // When k leaves 0 in between, that phase is E again and must not be decided a second time.
  logic committed_q;
  phase_idx_t committed_phase_q;
  logic des_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
      committed_phase_q <= '0;
    end else begin
      committed_q <= run_i && des_commit_o;
      committed_phase_q <= des_commit_phase_o;
    end
  end

  assign des_done = committed_q && (committed_phase_q == des_phase_i);

  // COUNT RISE
  // A pulse that starts with a count rise has no designated fall in the window of its rise. The
  // flag carries into the next window when its phase is D there, a fallen head raised again,
  // except at one and two phases, where that window starts a new rotation of the phase and the
  // pulse falls at T from the count rise. At k = 0 that D is not E at the window start, and the
  // flag must still hold once k rises and E moves to it, or it gets a second designated fall in
  // its rotation.
  logic count_pulse_q;
  phase_idx_t count_phase_q;
  phase_idx_t step_next;
  phase_idx_t des_next;  // D of the window that starts next, in its decision cycle
  logic count_carry;
  logic count_judge;
  logic count_kept;

  assign step_next = phase_idx_t'(1) << (PHASE_BITS - int'(nph_next_i));
  assign des_next = des_phase_i - (((k_q == '0) && (int'(nph_next_i) >= 2)) ? step_next : '0);
  assign count_carry = count_pulse_q && (count_phase_q == des_next) && (int'(nph_next_i) >= 2);
  assign count_judge = count_carry && (count_phase_q == des_phase_i) && des_high_i;
  assign count_kept = window_start_next_i ? count_carry : count_pulse_q;
  assign count_live = count_kept && (count_phase_q == des_phase_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_pulse_q <= 1'b0;
      count_phase_q <= '0;
    end else begin
      count_pulse_q <= run_i && !boost && (count_rise || count_kept);
      if (count_rise) begin
        count_phase_q <= des_phase_i;
      end
    end
  end

  assign live = run_i && !boost && des_high_i && !des_done && !count_live;
  assign due = on_next >= time_cycles;
  assign exact = on_next == time_cycles;
  // The fall time was prepared before a period start that may lower max_on, so a fall that
  // reaches the maximum on-time carries no code. Every maximum on-time cut of E is decided here
  // as its fall, also below min_on, before T and at k = N-1, so that its window is judged. The
  // cut is ORed into each term rather than after the product, which keeps it off the path from
  // the on timer to the phase states.
  // hm_mpm compares the on timer with min_on and max_on a cycle ahead.
  assign at_max_on = des_at_max_on_i;
  // HEAD HOLD
  // At k from 2 to N-2 E waits at its T for the head, which rises at rem_w = h at the latest,
  // so an early chain of heads is brought back there instead of pulling the next head early.
  assign head_wait = (k_q >= PHASE_BITS'(2)) && !at_top && !head_ok_i;

  // COUNT HOLDS
  // E gives way when the phases that cannot fall already fill k+1, as after a drop of k while
  // the phases raised by the step before are inside their minimum on-time, and it stays past
  // its T while the other phases that may be high cannot make k without it.
  assign fall = live && (!tail_mode || at_max_on) &&
                (des_at_min_on_i || at_max_on) &&
                ((due && !head_wait && !short_i) || top_force || at_max_on || crowd_i);

  // A pulse of a count rise falls only for the stuck phases, at k = 0, where the count no
  // longer needs it, or at the maximum on-time, and hm_mpm counts that fall as a run fall.
  assign des_drop_o = run_i && !boost && des_high_i && count_live &&
                      ((des_at_min_on_i && (crowd_i || (k_q == '0))) || at_max_on);

  // With no minimum off-time D may fall with a code in the last cycle of its window and rise
  // again at the window start, so a fall due later is placed 31 steps into that cycle.
  always_comb begin
    if (at_max_on) begin
      code_fall = '0;
    end else if (exact && (!top_one || top_code_ok)) begin
      code_fall = time_fine;
    end else if (top_force && !due && (cfg_i.min_off == '0)) begin
      code_fall = '1;
    end else begin
      code_fall = '0;
    end
  end

  assign commit_open = live && window_last_next_i && !top_one && on2_min_on;
  assign commit = commit_open && !fall;

  // EXTENDED FALL
  // At k = N-1 the fall goes up to the point where the tail can still rise again at the next
  // window start. It is not deferred past a period start with an apply armed, because the count
  // and the limits may change there.
  max_on_t window_cycles;
  max_on_t x_plain;
  max_on_t x_want;
  max_on_t x_commit;
  logic defer;

  assign window_cycles = max_on_t'(SLOT_CYCLES) << (PHASE_BITS - int'(nph_next_i));
  assign x_plain = window_cycles - max_on_t'(need);
  assign x_want = time_cycles - on_after;
  assign defer = tail_mode && !cfg_i.apply_armed && !on2_reached;

  // A deferred fall fits when x_want is at most the limit, that is when on1 reaches Tc less the
  // limit less one, which is Tc plus the limit's complement. A deferred x_want is never 0. The
  // limits are formed for every phase count from the registered configuration, and the count of
  // the next cycle only picks one, which keeps its decode off the adds.
  max_on_t [NPH_COUNTS-1:0] plain_split;
  max_on_t [NPH_COUNTS-1:0] coded_split;
  logic [NPH_COUNTS-1:0] plain_zero_split;
  max_on_t x_limit;
  logic x_fits;
  logic x_zero;

  always_comb begin
    for (int unsigned n = 0; n < NPH_COUNTS; n++) begin
      plain_split[n] = (max_on_t'(SLOT_CYCLES) << (PHASE_BITS - n)) - max_on_t'(need);
      coded_split[n] = (max_on_t'(SLOT_CYCLES) << (PHASE_BITS - n)) - max_on_t'(cfg_i.min_off) -
                       max_on_t'(1);
      plain_zero_split[n] = plain_split[n] == '0;
    end
  end

  assign x_limit = (time_fine == '0) ? plain_split[nph_next_i] : coded_split[nph_next_i];
  assign x_fits  = (x_limit >= time_cycles) || (on_next >= time_cycles + ~x_limit);
  assign x_zero  = !defer || (!x_fits && plain_zero_split[nph_next_i]);

  // A deferred fall never reaches max_on with a code: T stops at 32 * max_on, so a fall at Tc
  // equal to max_on has no fine part, and a placed fall is earlier than Tc.
  always_comb begin
    x_commit = '0;
    if (defer) begin
      if (x_fits) begin
        x_commit = x_want;
        code_commit = time_fine;
      end else begin
        x_commit = x_plain;
        code_commit = (cfg_i.min_off == '0) ? '1 : '0;
      end
    end else if ((cfg_i.max_on != max_on_t'(PERIOD_CYCLES)) && on2_max_on) begin
      code_commit = '0;
    end else if (on2_exact) begin
      code_commit = time_fine;
    end else if (!on2_reached) begin
      code_commit = '1;
    end else begin
      code_commit = '0;
    end
  end

  // TAIL
  // A fall committed past the next window start waits in a down counter. Its strobe is decided
  // one cycle before the coarse fall, as for a fall at the window start. The tail is held only
  // while the command stays at k = N-1, and a boost or a stop drops it.
  logic commit_now;
  logic commit_later;
  logic tail_valid_q;
  max_on_t tail_left_q;
  fine_t tail_code_q;
  phase_idx_t tail_phase_q;
  logic tail_keep;
  logic tail_due;
  logic tail_fire;
  logic tail_strobe;

  assign commit_now = commit && x_zero;
  assign commit_later = commit && !x_zero;
  assign tail_keep = run_i && !boost && at_top;
  assign tail_due = tail_valid_q && (tail_left_q == max_on_t'(1));
  assign tail_fire = tail_due && tail_keep;
  assign tail_strobe = tail_fire && (tail_code_q != '0) && !hold_i[tail_phase_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
      tail_left_q  <= '0;
      tail_code_q  <= '0;
      tail_phase_q <= '0;
    end else if (commit_later) begin
      tail_valid_q <= 1'b1;
      tail_left_q  <= x_commit;
      tail_code_q  <= code_commit;
      tail_phase_q <= des_phase_i;
    end else if (tail_valid_q) begin
      tail_valid_q <= tail_keep && !tail_due;
      tail_left_q  <= tail_left_q - 1'b1;
    end
  end

  assign tail_hold_o  = tail_valid_q && at_top;
  assign tail_phase_o = tail_phase_q;

  // E rises where its pulse starts. At k of 1 or more with four or more phases D rose as an
  // earlier window's head, and a D low at its own window start has pulsed already.
  logic start_pulse;

  assign start_pulse = (k_q == '0) || (int'(nph_next_i) < 2);
  assign start_rise = run_i && !boost && !rise_block_i && window_start_next_i && !des_high_i &&
                      des_can_rise_i && !none_q && !(runt_q && skip_q) && start_pulse && !crowd_i;

  // E also rises in any cycle when the other phases that may be high cannot make k. This count
  // rise is never the rise of the window's pulse, so a window start without a start rise is
  // judged there, as is a carried count pulse.
  logic count_free;

  assign count_free = run_i && !boost && !rise_block_i && !des_high_i && des_can_rise_i &&
                      (k_q != '0);
  assign count_rise = count_free && short_i && !start_rise;
  assign des_rise_o = start_rise || (count_free && short_i);
  assign judge_start = run_i && !boost && !rise_block_i && window_start_next_i &&
                       ((!des_high_i && !start_rise) || count_judge);

  // The fall arrives late from the counts of hm_mpm, so the strobes of a fall and of a commit are
  // formed apart and the fall only picks one.
  logic fall_strobe;
  logic commit_strobe;

  assign code = fall ? code_fall : code_commit;
  assign fall_strobe = (code_fall != '0) && !hold_i[des_phase_i];
  assign commit_strobe = commit_open && x_zero && (code_commit != '0) && !hold_i[des_phase_i];
  assign strobe = fall ? fall_strobe : commit_strobe;
  assign des_fall_o = fall;
  // The fall's own code, so that the commit's place and code stay off the path into hm_mpm.
  assign des_fine_o = fall && (code_fall != '0) && !hold_i[des_phase_i];
  assign des_commit_o = commit_now || tail_fire;
  assign des_commit_fine_o = (commit_now && strobe) || tail_strobe;
  assign des_commit_phase_o = tail_fire ? tail_phase_q : des_phase_i;

  // LAST DESIGNATED FALL
  // The phase of the last designated fall decided for the current window. A D that is low at its
  // own window start at k of 1 or more has pulsed when it fell as the edge phase before it.
  logic fell_q;
  phase_idx_t fell_phase_q;
  logic pulsed_before;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fell_q <= 1'b0;
      fell_phase_q <= '0;
    end else begin
      fell_q <= (fall || commit) || (fell_q && !window_start_next_i);
      if (fall || commit) begin
        fell_phase_q <= des_phase_i;
      end
    end
  end

  assign pulsed_before = fell_q && (fell_phase_q == des_phase_i);

  // A dropped tail is counted when it falls, by hm_mpm. A runt pulse that falls in a window
  // already judged is not carried. A D left low at its own window start is a clip when its pulse
  // is missing or when the judgement settles a carry that nothing delivered.
  // The clamp is compared with the sum in the decision cycle, which keeps the compare off the
  // path through the trim select into the fall time register.
  assign time_clip = !none_q && !runt_q && (time_q != time_sum_q);
  assign clip_o = (fall && (time_clip || !exact || (code_fall != time_fine))) ||
                  (commit && (time_clip || (code_commit != time_fine) ||
                              (defer ? (x_commit != x_want) : !on2_exact))) ||
                  ((fall || commit) && !report && runt_q) ||
                  (judge_start && !start_pulse && (!pulsed_before || (served_q != '0)));

  // WINDOW REPORT
  // A window is judged once. A boost can raise D after a start without a rise, and its later
  // fall is then not judged again.
  assign report = (fall || commit || judge_start) && (window_start_next_i || !judged_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      judged_q <= 1'b0;
    end else begin
      judged_q <= (window_start_next_i ? 1'b0 : judged_q) || report;
    end
  end
  // A runt pulse ends after exactly P at a fall or a maximum on-time cut with on1 = Tc, or at a
  // commit with on2 = Tc. Any other end is a clip and adjusts nothing.
  logic runt_at_pulse;

  assign runt_at_pulse = (fall || at_max_on) ? exact : on2_exact;

  always_comb begin
    adjust = '0;
    if (runt_q) begin
      adjust = judge_start ? adjust_skip_q : (runt_at_pulse ? adjust_extend_q : '0);
    end
  end
  assign runt_o = report && (adjust != '0);

  // FINE PORT AND REPORT REGISTERS
  logic strobe_q;
  phase_idx_t strobe_phase_q;
  fine_t strobe_code_q;
  logic report_q;
  carry_slot_t report_slot_q;
  carry_t report_served_q;
  carry_t report_adjust_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= 1'b0;
      strobe_phase_q <= '0;
      strobe_code_q <= '0;
      report_q <= 1'b0;
      report_slot_q <= '0;
      report_served_q <= '0;
      report_adjust_q <= '0;
    end else begin
      strobe_q <= strobe || tail_strobe;
      if (tail_strobe) begin
        strobe_phase_q <= tail_phase_q;
        strobe_code_q  <= tail_code_q;
      end else if (strobe) begin
        strobe_phase_q <= des_phase_i;
        strobe_code_q  <= code;
      end
      report_q <= report;
      if (report) begin
        report_slot_q   <= slot_q;
        report_served_q <= served_q;
        report_adjust_q <= adjust;
      end
    end
  end

  assign fine_strobe_o = strobe_q;
  assign fine_phase_o = strobe_phase_q;
  assign fine_code_o = strobe_code_q;
  assign report_valid_o = report_q;
  assign report_slot_o = report_slot_q;
  assign report_served_o = report_served_q;
  assign report_adjust_o = report_adjust_q;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.nph, cfg_i.nph_next, cfg_i.min_on_ahead, cfg_i.min_off_ahead,
                           cfg_i.max_on_ahead, cfg_i.duty_limit, tb_i, time_q[TIME_BITS-1]};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic tail_code_ok;

  assign tail_code_ok = (code_commit == '0) || (cfg_i.max_on == max_on_t'(PERIOD_CYCLES)) ||
                        (on_after + x_commit < cfg_i.max_on);
`endif

  `HM_ASSERT(lsb_tail_code_below_max_on, !commit || !defer || tail_code_ok)
  `HM_ASSERT(lsb_one_judgement, !(fall && commit))
  `HM_ASSERT(lsb_strobe_code_nonzero, !fine_strobe_o || fine_code_o != '0)
  `HM_ASSERT(lsb_no_strobe_held, !strobe || !hold_i[des_phase_i])
  `HM_ASSERT(lsb_no_commit_at_top, !commit || !top_one)
  `HM_ASSERT(lsb_no_fall_in_tail_mode, !fall || !tail_mode || at_max_on)
  `HM_ASSERT(lsb_one_pending, !commit_later || !tail_valid_q)
  `HM_ASSERT(lsb_tail_counting, !tail_valid_q || tail_left_q != '0)
  `HM_ASSERT(lsb_tail_in_next_window, !commit_later || x_commit < window_cycles)
  `HM_ASSERT(lsb_one_strobe, !strobe || !tail_strobe)
  `HM_ASSERT(lsb_committed_once, !des_done || !(fall || commit || strobe))
  `HM_ASSERT(lsb_time_in_range, time_q >= 0)
  `HM_ASSERT(lsb_at_top, at_top == (k_q == PHASE_BITS'((1 << int'(nph_next_i)) - 1)))
  `HM_ASSERT(lsb_fine_is_strobe, des_fine_o == (fall && strobe))
  `HM_ASSERT(lsb_head_hold,
             !fall || at_max_on || crowd_i || (k_q < PHASE_BITS'(2)) || at_top || head_ok_i)
  `HM_COVER(lsb_commit_strobe, commit && strobe)
  `HM_COVER(lsb_runt_skip, judge_start && runt_q)
  `HM_COVER(lsb_runt_extend, fall && runt_q)
  `HM_COVER(lsb_top_force, fall && top_force && !due)
  `HM_COVER(lsb_tail_commit, commit_later)
  `HM_COVER(lsb_tail_strobe, tail_strobe)
  `HM_COVER(lsb_tail_dropped, tail_valid_q && run_i && !boost && !at_top)
  `HM_COVER(lsb_committed_edge, des_done && run_i && !boost)
  `HM_COVER(lsb_head_wait, live && due && head_wait && !at_max_on)

  // COUNT RISE CHECKS
  `HM_ASSERT(lsb_count_no_fall, !count_live || !(fall || commit || strobe))
  `HM_ASSERT(lsb_count_carry_fallen,
             !(run_i && !boost && window_start_next_i && count_carry) ||
             (fell_q && (fell_phase_q == count_phase_q)))
  `HM_COVER(lsb_count_rise, count_rise)
  `HM_COVER(lsb_count_rise_fallen, count_rise && pulsed_before)
  `HM_COVER(lsb_count_carried, run_i && !boost && window_start_next_i && count_carry)
  `HM_COVER(lsb_count_drop, des_drop_o && !at_max_on)

endmodule
