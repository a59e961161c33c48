// Error-feedback requantizer from the 18-bit duty to the 14-bit command, with the runt carry.
`include "hm_assert.svh"

module hm_sdq
  import hm_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        run_i,
    input  mod_cfg_t    cfg_i,
    input  timebase_t   tb_i,
    input  logic        duty_valid_i,
    input  comp_duty_t  duty_i,
    input  phase_idx_t  des_phase_i,
    input  logic        report_valid_i,
    input  carry_slot_t report_slot_i,
    input  carry_t      report_served_i,
    input  carry_t      report_adjust_i,
    output duty_t       cmd_duty_o,
    output carry_t      cmd_served_o,
    output carry_slot_t cmd_slot_o
);

  localparam int unsigned SUM_BITS = COMP_BITS + 2;  // u + res + 16 * carry, signed
  localparam int unsigned BASE_BITS = DUTY_BITS + 1;  // (u + res) >> 4
  localparam int unsigned Q_BITS = DUTY_BITS + 2;  // base + carry, signed
  localparam int unsigned PULSE_BITS = SLOT_BITS + FINE_BITS;
  localparam int unsigned SLOT_AHEAD = 4;  // cycles from the slot look-up to the judged window

  typedef logic [DUTY_FRAC_BITS-1:0] residue_t;
  typedef logic [BASE_BITS-1:0] base_t;
  typedef logic signed [SUM_BITS-1:0] sum_t;
  typedef logic signed [Q_BITS-1:0] q_t;
  typedef logic [PULSE_BITS-1:0] pulse_t;

  comp_duty_t input_q, input_d;  // last accepted duty
  residue_t residue_q, residue_d;  // residue of the window of J
  carry_t [CARRY_SLOTS-1:0] carry_q, carry_d;
  carry_t carry;
  base_t base_q, base_d;
  duty_t cmd_q, cmd_d;
  carry_t clipped_base_q, clipped_base_d;  // low bits of the base clipped to the limit
  carry_slot_t cmd_slot_q;
  logic open_q, open_d;  // a duty can still be accepted in this slot

  logic accept;
  sum_t sum_new;
  sum_t sum_held;
  q_t   q_new;
  q_t   q_held;
  q_t   q_refresh;
  q_t   limit;

  // ACCEPT ONE DUTY A SLOT
  // The slot start is prepared a cycle ahead to keep the counter off the path into the carry.
  // The loop-stopped clear below takes priority, so run_i stays off this path.
  assign accept = duty_valid_i && open_q;
  assign open_d = (tb_i.cycle == SLOT_BITS'(SLOT_CYCLES - 1)) || (open_q && !accept);

  // CARRY SLOT
  // At one phase the window alternates between the two extra slots by period, so no carry is
  // judged in two consecutive windows. Where the judged window lies in the next period, its
  // count and parity are looked up a cycle early and registered, to keep the look-ahead off
  // the carry mux. Otherwise the count in force is used, which is also right in the first
  // cycle after reset.
  logic period_end;
  logic crossing;
  nph_t nph_then;
  logic odd_period_q;
  logic odd_next;
  logic crossed_q;
  logic one_phase_then_q;
  logic few_then_q;  // one or two phases in the judged window
  logic odd_then_q;
  duty_t k0_top_then_q;  // largest command at k = 0, for the count of the judged window
  logic one_phase;
  logic few;
  duty_t k0_top;
  carry_slot_t slot;

  assign period_end = (tb_i.slot == '1) && (tb_i.cycle == '1);
  assign crossing   = (tb_i.slot == '1) && (int'(tb_i.cycle) >= int'(SLOT_CYCLES - SLOT_AHEAD));
  assign nph_then   = (crossing && cfg_i.apply_armed) ? cfg_i.nph_next : cfg_i.nph;
  assign odd_next   = odd_period_q ^ crossing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_period_q <= 1'b0;
      crossed_q <= 1'b0;
      one_phase_then_q <= 1'b0;
      few_then_q <= 1'b0;
      odd_then_q <= 1'b0;
      k0_top_then_q <= duty_t'((1 << (DUTY_BITS - PHASE_BITS)) - 1);
    end else begin
      odd_period_q <= odd_period_q ^ period_end;
      crossed_q <= crossing;
      one_phase_then_q <= (nph_then == '0);
      few_then_q <= (int'(nph_then) < 2);
      odd_then_q <= odd_next;
      k0_top_then_q <= duty_t'((1 << (DUTY_BITS - int'(nph_then))) - 1);
    end
  end

  assign one_phase = crossed_q ? one_phase_then_q : (cfg_i.nph == '0);
  assign few = crossed_q ? few_then_q : (int'(cfg_i.nph) < 2);
  assign k0_top = crossed_q ? k0_top_then_q : duty_t'((1 << (DUTY_BITS - int'(cfg_i.nph))) - 1);
  assign slot = one_phase ? carry_slot_t'(NUM_PHASES) + carry_slot_t'(odd_then_q) :
                carry_slot_t'(des_phase_i);

  // WINDOW CARRY
  // Every command of a window holds the carry that its slot had when the first of them was built,
  // so a report reaches the next window of its slot and never the rest of its own window, where
  // it could lift k after the judgement. The slot of the next cycle is worked out from the time
  // base, and its carry is read a cycle early into a register, which keeps the bank read and the
  // slot logic off the adder. Two consecutive windows never share a slot.
  logic        slot_crossing;
  phase_idx_t  des_phase_next;
  carry_slot_t slot_next;
  carry_t      carry_next;
  carry_t      window_carry_q;

  assign slot_crossing = int'(tb_i.cycle) >= int'(SLOT_CYCLES - SLOT_AHEAD);
  assign des_phase_next = (tb_i.slot + phase_idx_t'(slot_crossing)) &
                          ~phase_idx_t'((1 << (PHASE_BITS - int'(nph_then))) - 1);
  assign slot_next = (nph_then == '0) ? carry_slot_t'(NUM_PHASES) +
                     carry_slot_t'(odd_next) : carry_slot_t'(des_phase_next);

  // The read is split so that no index can pass the end of the bank.
  always_comb begin
    if (slot_next == slot) begin
      carry_next = window_carry_q;
    end else if (nph_then == '0) begin
      carry_next = carry_q[NUM_PHASES+int'(odd_next)];
    end else begin
      carry_next = carry_q[des_phase_next];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_carry_q <= '0;
    end else if (!run_i) begin
      window_carry_q <= '0;
    end else begin
      window_carry_q <= carry_next;
    end
  end

  // RESIDUE STEP
  // The residue steps once a window, in the cycle in which J takes the next window's slot, to
  // the residue of the command in force, formed from the input held before that cycle, so every
  // command of a window holds that window's base. The residue of each cycle and whether it steps
  // are prepared a cycle ahead, so the adders start from registers.
  logic step_q;  // J took a new value in this cycle
  logic step_next;
  residue_t residue_now_q, residue_now_d;
  residue_t cmd_residue_next;  // residue of the command in force in the next cycle
  residue_t residue_now;

  assign step_next = slot_next != slot;
  assign residue_now = residue_now_q;

  // REQUANTIZE AND ADD THE CARRY
  // The command carries the carry of the window it will be judged in. The held sum forms an
  // accepted duty with the residue before a step, for the one cycle in which a step into k = 0
  // is not shown.
  assign carry = window_carry_q;

  assign sum_new = sum_t'({2'b00, duty_i}) + sum_t'({1'b0, residue_now})
                   + (sum_t'(carry) <<< DUTY_FRAC_BITS);
  assign sum_held = sum_t'({2'b00, duty_i}) + sum_t'({1'b0, residue_q})
                    + (sum_t'(carry) <<< DUTY_FRAC_BITS);
  assign q_new = q_t'(sum_new >>> DUTY_FRAC_BITS);
  assign q_held = q_t'(sum_held >>> DUTY_FRAC_BITS);
  assign q_refresh = q_t'({1'b0, base_q}) + q_t'(carry);
  assign limit = q_t'({2'b00, cfg_i.duty_limit[COMP_BITS-1:DUTY_FRAC_BITS]});

  // MINIMUM PULSE
  min_time_t pulse_cycles;
  pulse_t pulse;

  always_comb begin
    pulse_cycles = (cfg_i.min_on == '0) ? min_time_t'(1) : cfg_i.min_on;
    if (max_on_t'(pulse_cycles) > cfg_i.max_on) begin
      pulse_cycles = min_time_t'(cfg_i.max_on);
    end
  end
  assign pulse = {{(PULSE_BITS - SLOT_BITS) {1'b0}}, pulse_cycles} << FINE_BITS;

  // BASE AND RESIDUE
  // The base is the held input over the residue of the window. The residue that a step would
  // take from the command in force is kept beside it.
  base_t base_new;
  base_t base_step_q;
  base_t base_step_d;
  base_t base_held;

  assign base_new = base_t'(({1'b0, duty_i} + {{COMP_BITS - DUTY_FRAC_BITS + 1{1'b0}}, residue_now})
                            >> DUTY_FRAC_BITS);
  assign base_held = base_t'(({1'b0, duty_i} + {{COMP_BITS - DUTY_FRAC_BITS + 1{1'b0}}, residue_q})
                             >> DUTY_FRAC_BITS);

  always_comb begin
    input_d   = accept ? duty_i : input_q;
    residue_d = residue_now;
    if (accept) begin
      base_d = base_new;
    end else if (step_q) begin
      base_d = base_step_q;
    end else begin
      base_d = base_q;
    end
  end

  assign cmd_residue_next = residue_t'(input_d + {{COMP_BITS - DUTY_FRAC_BITS{1'b0}}, residue_d});

  // The residue that a step takes is the one of the command in force. The stepped base is formed
  // a cycle ahead from the next register values. It is read only in the cycle after a step, so
  // it takes the stepped residue whether a step comes or not, which keeps the slot logic off it.
  assign residue_now_d = step_next ? cmd_residue_next : residue_d;
  assign base_step_d = base_t'(({1'b0, input_d} +
                                {{COMP_BITS - DUTY_FRAC_BITS + 1{1'b0}}, cmd_residue_next})
                               >> DUTY_FRAC_BITS);

  // CLAMP
  // The kept base, the accepted one, the stepped one and the accepted one before the step all go
  // through the clamp, and the accept and the step pick one at the end, to keep the duty
  // handshake off the adders. An input above the limit is clipped before the carry is added, so
  // its excess is dropped and never pays the carry. The clipped candidate does not depend on the
  // duty and is formed beside the sum.
  localparam int unsigned SOURCES = 4;

  q_t     [SOURCES-1:0] q_source;
  base_t  [SOURCES-1:0] base_source;
  duty_t  [SOURCES-1:0] cmd_source;
  carry_t [SOURCES-1:0] clipped_base_source;
  logic   [SOURCES-1:0] source_k0;  // the clamped command has k = 0
  q_t                   q_clip;
  duty_t                cmd_clip;

  assign q_source[0] = q_refresh;
  assign q_source[1] = q_new;
  assign q_source[2] = q_t'({1'b0, base_step_q}) + q_t'(carry);
  assign q_source[3] = q_held;
  assign base_source[0] = base_q;
  assign base_source[1] = base_new;
  assign base_source[2] = base_step_q;
  assign base_source[3] = base_held;
  assign q_clip = limit + q_t'(carry);

  always_comb begin
    if (q_clip[Q_BITS-1]) begin
      cmd_clip = '0;
    end else if (carry > 0) begin
      cmd_clip = duty_t'(limit);
    end else begin
      cmd_clip = duty_t'(q_clip);
    end
  end

  // A runt input is also clamped to the largest command at k = 0, so that its carry never
  // lifts it to k = 1, where D has already pulsed with the window before. Each sum is clamped
  // at both ceilings, and the runt test, which waits on the minimum pulse, picks one at the end.
  q_t top_wide;
  q_t pulse_wide;
  logic top_below_limit;
  logic [COMP_BITS:0] runt_bound;  // 16 P - res, the first duty whose base is not a runt
  logic [COMP_BITS:0] runt_bound_held;
  logic [SOURCES-1:0] runt_source;

  assign top_wide = q_t'({2'b00, k0_top});
  assign pulse_wide = q_t'({{(Q_BITS - PULSE_BITS) {1'b0}}, pulse});
  assign runt_bound = ((COMP_BITS + 1)'(pulse) << DUTY_FRAC_BITS) - (COMP_BITS + 1)'(residue_now);
  assign runt_bound_held = ((COMP_BITS + 1)'(pulse) << DUTY_FRAC_BITS) -
                           (COMP_BITS + 1)'(residue_q);

  // The accepted duty is compared with the bound directly, so its runt test does not wait for the
  // base adder.
  assign runt_source[0] = q_t'({1'b0, base_q}) < pulse_wide;
  assign runt_source[1] = {1'b0, duty_i} < runt_bound;
  assign runt_source[2] = q_t'({1'b0, base_step_q}) < pulse_wide;
  assign runt_source[3] = {1'b0, duty_i} < runt_bound_held;
  assign top_below_limit = top_wide < limit;

  // Whether a clamped command has k = 0 is worked out beside its clamp, from the same compares.
  logic clip_k0;

  assign clip_k0 = q_clip[Q_BITS-1] || ((carry > 0) ? (limit <= top_wide) : (q_clip <= top_wide));

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    q_t    base_wide;
    logic  base_over;
    logic  runt_top;  // the ceiling is the top at k = 0
    logic  over_limit;
    logic  over_top;
    duty_t cmd_limit;
    logic  limit_k0;
    duty_t cmd_top;
    duty_t cmd_base;
    logic  base_k0;

    assign base_wide  = q_t'({1'b0, base_source[source]});
    assign base_over  = base_wide > limit;
    assign runt_top   = runt_source[source] && top_below_limit;
    assign over_limit = q_source[source] > limit;
    assign over_top   = q_source[source] > top_wide;

    // Clamp at the limit
    always_comb begin
      if (q_source[source][Q_BITS-1]) begin
        cmd_limit = '0;
        limit_k0  = 1'b1;
      end else if (over_limit) begin
        cmd_limit = duty_t'(limit);
        limit_k0  = !top_below_limit;
      end else begin
        cmd_limit = duty_t'(q_source[source]);
        limit_k0  = !over_top;
      end
    end

    // Clamp at the top, where every command has k = 0
    always_comb begin
      if (q_source[source][Q_BITS-1]) begin
        cmd_top = '0;
      end else if (over_top) begin
        cmd_top = k0_top;
      end else begin
        cmd_top = duty_t'(q_source[source]);
      end
    end

    assign cmd_base = runt_top ? cmd_top : cmd_limit;
    assign base_k0 = runt_top || limit_k0;

    assign cmd_source[source] = base_over ? cmd_clip : cmd_base;
    assign clipped_base_source[source] = carry_t'(base_over ? limit : base_wide);
    assign source_k0[source] = base_over ? clip_k0 : base_k0;
  end

  // At four or more phases the command of a step cycle is shown without the step when the step
  // would take it from k = 1 to k = 0, so the D that k = 0 and k = 1 share still falls at the
  // window start on the command it rose under. The step itself is kept in the base.
  logic step_shown_late;
  logic [1:0] pick;

  always_comb begin
    if (accept) begin
      step_shown_late = step_q && !few && source_k0[1] && !source_k0[3];
      pick = step_shown_late ? 2'd3 : 2'd1;
    end else begin
      step_shown_late = step_q && !few && source_k0[2] && !source_k0[0];
      pick = step_q && !step_shown_late ? 2'd2 : 2'd0;
    end
  end

  assign cmd_d = cmd_source[pick];
  assign clipped_base_d = clipped_base_source[pick];

  // CARRY BANK
  // A report settles the slot that its judged command contained. A command does not consume
  // the carry, because a window at fewer than 16 phases holds several commands and delivers
  // one pulse.
  always_comb begin
    carry_d = carry_q;
    for (int unsigned j = 0; j < CARRY_SLOTS; j++) begin
      if (report_valid_i && (report_slot_i == carry_slot_t'(j))) begin
        carry_d[j] = carry_q[j] - report_served_i - report_adjust_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_q <= '0;
      residue_q <= '0;
      step_q <= 1'b0;
      residue_now_q <= '0;
      base_step_q <= '0;
      carry_q <= '0;
      base_q <= '0;
      cmd_q <= '0;
      clipped_base_q <= '0;
      cmd_slot_q <= '0;
      open_q <= 1'b1;
    end else if (!run_i) begin
      input_q <= '0;
      residue_q <= '0;
      step_q <= 1'b0;
      residue_now_q <= '0;
      base_step_q <= '0;
      carry_q <= '0;
      base_q <= '0;
      cmd_q <= '0;
      clipped_base_q <= '0;
      cmd_slot_q <= slot;
      open_q <= 1'b1;
    end else begin
      input_q <= input_d;
      residue_q <= residue_d;
      step_q <= step_next;
      residue_now_q <= residue_now_d;
      base_step_q <= base_step_d;
      carry_q <= carry_d;
      base_q <= base_d;
      cmd_q <= cmd_d;
      clipped_base_q <= clipped_base_d;
      cmd_slot_q <= slot;
      open_q <= open_d;
    end
  end

  // SERVED CARRY
  // Every clamp leaves the command as the base clipped to the limit plus the carry that it
  // contains, so the served carry is taken after the registers as the command minus the clipped
  // base registered beside it. The difference is formed in the width of the carry, so only the
  // low bits of the clipped base are kept. hm_lsb registers it with no logic in between.
  assign cmd_duty_o   = cmd_q;
  assign cmd_served_o = carry_t'(cmd_q) - clipped_base_q;
  assign cmd_slot_o   = cmd_slot_q;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.min_off, cfg_i.max_on, cfg_i.min_on_ahead, cfg_i.min_off_ahead,
                           cfg_i.max_on_ahead, cfg_i.duty_limit[DUTY_FRAC_BITS-1:0],
                           tb_i.slot_start, tb_i.period_start, tb_i.window_start,
                           tb_i.last_window_start};

  // ASSERTIONS
`ifndef SYNTHESIS
  pulse_t pulse_max_q;
  logic [SUM_BITS-1:0] requant_sum;

  assign requant_sum = SUM_BITS'(input_q) + SUM_BITS'(residue_q);

  // Carry expected after the last report, for the conservation check.
  carry_slot_t report_slot_q;
  carry_t carry_expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_slot_q  <= '0;
      carry_expect_q <= '0;
    end else begin
      report_slot_q  <= report_slot_i;
      carry_expect_q <= carry_q[report_slot_i] - report_served_i - report_adjust_i;
    end
  end

  // Last extra slot reported, for the alternation cover.
  logic extra_reported_q;
  carry_slot_t extra_slot_q;
  logic report_extra;

  assign report_extra = report_valid_i && (report_slot_i >= carry_slot_t'(NUM_PHASES));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      extra_reported_q <= 1'b0;
      extra_slot_q <= '0;
    end else if (report_extra) begin
      extra_reported_q <= 1'b1;
      extra_slot_q <= report_slot_i;
    end
  end

  // Largest minimum pulse since every carry was last zero. A report can still use the minimum
  // pulse of up to three cycles before, because the edge generator prepares it in advance.
  pulse_t pulse_d1_q;
  pulse_t pulse_d2_q;
  pulse_t pulse_recent;

  assign pulse_recent = (pulse_d1_q > pulse_d2_q) ? ((pulse > pulse_d1_q) ? pulse : pulse_d1_q) :
                        ((pulse > pulse_d2_q) ? pulse : pulse_d2_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_d1_q  <= '0;
      pulse_d2_q  <= '0;
      pulse_max_q <= '0;
    end else begin
      pulse_d1_q <= pulse;
      pulse_d2_q <= pulse_d1_q;
      if (carry_q == '0) begin
        pulse_max_q <= pulse_recent;
      end else if (pulse_recent > pulse_max_q) begin
        pulse_max_q <= pulse_recent;
      end
    end
  end

  `HM_ASSERT(sdq_residue_bound, {1'b0, residue_q} < (DUTY_FRAC_BITS + 1)'(2 ** DUTY_FRAC_BITS))
  `HM_ASSERT(sdq_requant_exact, !run_i || !$past(run_i)
             || (requant_sum >> DUTY_FRAC_BITS) == SUM_BITS'(base_q))
  `HM_ASSERT_NEXT(sdq_residue_steps, run_i && !step_q, !run_i || residue_q == $past(residue_q))
  for (genvar j = 0; j < CARRY_SLOTS; j++) begin : g_carry
    `HM_ASSERT(sdq_carry_bound, (carry_q[j] >= 0 ? carry_q[j] : -carry_q[j]) <= $signed(
               {2'b00, pulse_max_q}))
  end
  `HM_ASSERT(
      sdq_slot_range,
      cmd_slot_q < carry_slot_t'(CARRY_SLOTS) && (!report_valid_i || report_slot_i < carry_slot_t'(CARRY_SLOTS)))
  `HM_ASSERT_NEXT(sdq_conservation, run_i && report_valid_i,
                  !run_i || carry_q[report_slot_q] == carry_expect_q)
  // The command in force was clamped to the limit of the cycle before.
  `HM_ASSERT(sdq_command_limit, !run_i || !$past(run_i) || q_t'({2'b00, cmd_q}) <= $past(limit))
  // The carry of a window does not move while its commands are built.
  carry_t carry_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_prev_q <= '0;
    end else begin
      carry_prev_q <= carry;
    end
  end

  `HM_ASSERT(sdq_window_carry_held, !run_i || !$past(run_i)
             || (slot != cmd_slot_q) || (carry == carry_prev_q))
  `HM_ASSERT_NEXT(sdq_slot_next, 1'b1, slot == $past(slot_next))
  `HM_COVER(sdq_window_carry_kept, run_i && (slot_next == slot) && (carry_next != carry_q[slot]))
  `HM_COVER(sdq_second_duty_dropped, run_i && duty_valid_i && !accept)
  for (genvar source = 0; source < SOURCES; source++) begin : g_source_k0
    `HM_ASSERT(sdq_source_k0, source_k0[source] == (cmd_source[source] <= k0_top))
  end
  `HM_COVER(sdq_step_shown_late, run_i && step_shown_late)
  `HM_COVER(sdq_step_shown_late_duty, run_i && step_shown_late && accept)
  `HM_COVER(sdq_clamped_high, accept && !q_new[Q_BITS-1] && q_new > limit)
  `HM_COVER(sdq_one_phase_alternation,
            report_extra && extra_reported_q && (report_slot_i != extra_slot_q))
`endif

endmodule
