// Invariant 4 on hm_sdq in the modulator chain: residue, runt carry bound and conservation.
module inv4_requant
  import hm_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        run_i,
    input mod_cfg_t                                    cfg_i,
    input logic                                        boost_i,
    input logic                                        duty_valid_i,
    input comp_duty_t                                  duty_i,
    input logic        [NUM_PHASES-1:0][TRIM_BITS-1:0] trim_i,
    input phase_mask_t                                 hold_i
);

  localparam int unsigned ON_BITS = PERIOD_BITS + 1;
  localparam int unsigned ERROR_BITS = COMP_BITS + 2;  // signed, 1/16 fine step
  localparam int unsigned AMOUNT_BITS = DUTY_BITS + 3;  // signed, fine steps
  localparam int unsigned PULSE_BITS = SLOT_BITS + FINE_BITS;

  typedef logic [ON_BITS-1:0] on_count_t;
  typedef logic [FINE_BITS-1:0] fine_t;
  typedef logic signed [ERROR_BITS-1:0] error_t;
  typedef logic signed [AMOUNT_BITS-1:0] amount_t;
  typedef logic [PULSE_BITS-1:0] pulse_t;

  logic steady;

  mod_env u_env (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run_i),
      .cfg_i       (cfg_i),
      .boost_i     (boost_i),
      .duty_valid_i(duty_valid_i),
      .duty_i      (duty_i),
      .trim_i      (trim_i),
      .hold_i      (hold_i),
      .steady_o    (steady)
  );

  timebase_t                    tb;
  phase_mask_t                  pwm;
  duty_t                        cmd_duty;
  carry_t                       cmd_served;
  phase_idx_t                   des_phase_early;
  logic                         report_valid;
  carry_slot_t                  report_slot;
  carry_slot_t                  cmd_slot;
  carry_t                       report_served;
  carry_t                       report_adjust;
  logic                         fine_strobe;
  phase_idx_t                   fine_phase;
  fine_t                        fine_code;
  duty_t                        duty_lsb;
  logic        [PHASE_BITS-1:0] k_lsb;

  assign tb              = u_env.tb;
  assign pwm             = u_env.pwm;
  assign cmd_duty        = u_env.cmd_duty;
  assign cmd_served      = u_env.cmd_served;
  assign des_phase_early = u_env.des_phase_early;
  assign report_valid    = u_env.report_valid;
  assign report_slot     = u_env.report_slot;
  assign cmd_slot        = u_env.cmd_slot;
  assign report_served   = u_env.report_served;
  assign report_adjust   = u_env.report_adjust;
  assign fine_strobe     = u_env.fine_strobe;
  assign fine_phase      = u_env.fine_phase;
  assign fine_code       = u_env.fine_code;
  assign duty_lsb        = u_env.duty_lsb;
  assign k_lsb           = u_env.k_lsb;

  // HELD INPUT
  // The first duty of a slot while running is taken, any later one in the slot is dropped.
  logic       taken_q;
  logic       accept;
  comp_duty_t held_q;

  assign accept = run_i && duty_valid_i && (tb.slot_start || !taken_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
      held_q  <= '0;
    end else begin
      taken_q <= run_i && (accept || (taken_q && !tb.slot_start));
      held_q  <= !run_i ? '0 : (accept ? duty_i : held_q);
    end
  end

  // CARRY SLOTS
  // A window at two or more phases uses the slot of its designated phase. At one phase it
  // uses slot NUM_PHASES in even periods and NUM_PHASES + 1 in odd ones, counted from reset.
  // The command is built three cycles ahead of its window, at the count and in the period of
  // that cycle.
  function automatic phase_idx_t window_mask(nph_t nph);
    return phase_idx_t'((1 << (PHASE_BITS - int'(nph))) - 1);
  endfunction

  logic        odd_period_q;
  logic        crossing;
  nph_t        nph_ahead;
  carry_slot_t slot_ahead;
  carry_slot_t slot_expect_q;
  carry_slot_t slot_now;
  phase_idx_t  report_phase;

  assign crossing = tb.slot == phase_idx_t'(NUM_PHASES - 1) && int'(tb.cycle) >= SLOT_CYCLES - 3;
  assign nph_ahead = (crossing && cfg_i.apply_armed) ? cfg_i.nph_next : cfg_i.nph;
  assign slot_ahead = (nph_ahead == '0) ?
      carry_slot_t'(NUM_PHASES + int'(odd_period_q ^ crossing)) : carry_slot_t'(des_phase_early);
  assign report_phase = tb.slot & ~window_mask(cfg_i.nph);
  // A runt window at four or more phases is the pulse of the head, one position after D.
  phase_idx_t runt_phase;

  assign runt_phase = report_phase + ((int'(cfg_i.nph) >= 2) ?
      phase_idx_t'(1) << (PHASE_BITS - int'(cfg_i.nph)) : '0);
  assign slot_now = (cfg_i.nph == '0) ? carry_slot_t'(NUM_PHASES + int'(odd_period_q)) :
      carry_slot_t'(report_phase);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_period_q  <= 1'b0;
      slot_expect_q <= '0;
    end else begin
      odd_period_q  <= odd_period_q ^ (tb.slot == phase_idx_t'(NUM_PHASES - 1) &&
                                       tb.cycle == SLOT_BITS'(SLOT_CYCLES - 1));
      slot_expect_q <= slot_ahead;
    end
  end

  // RUNT CARRY
  // Each carry slot has its carry, settled by the reports that name it. The bound is the
  // largest minimum pulse since that carry was last zero, over the last three cycles too,
  // because hm_lsb prepares the pulse ahead of its report.
  min_time_t                   pulse_cycles;
  pulse_t                      pulse;
  pulse_t    [            2:0] pulse_past_q;
  pulse_t                      pulse_recent;
  amount_t   [CARRY_SLOTS-1:0] carry_q;
  pulse_t    [CARRY_SLOTS-1:0] pulse_max_q;
  amount_t                     carry_des_q;
  amount_t                     window_carry;
  amount_t                     limit_q;
  amount_t                     top_k0_q;
  amount_t                     clipped;
  amount_t                     top;
  amount_t                     contained;
  amount_t                     expected_cmd;
  amount_t                     expected_served;
  logic                        ran_q;

  always_comb begin
    pulse_cycles = (cfg_i.min_on == '0) ? min_time_t'(1) : cfg_i.min_on;
    if (max_on_t'(pulse_cycles) > cfg_i.max_on) begin
      pulse_cycles = min_time_t'(cfg_i.max_on);
    end
  end
  assign pulse = pulse_t'(pulse_cycles) << FINE_BITS;

  always_comb begin
    pulse_recent = pulse;
    for (int unsigned i = 0; i < 3; i++) begin
      if (pulse_past_q[i] > pulse_recent) begin
        pulse_recent = pulse_past_q[i];
      end
    end
  end

  // The commands of one window hold the carry that its slot had when the first of them was
  // built. Consecutive commands with the same slot belong to one window.
  assign window_carry = (slot_ahead != slot_expect_q) ? carry_q[slot_ahead] : carry_des_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q      <= '0;
      pulse_max_q  <= '0;
      pulse_past_q <= '0;
      carry_des_q  <= '0;
      limit_q      <= '0;
      top_k0_q     <= '0;
      ran_q        <= 1'b0;
    end else begin
      ran_q        <= run_i;
      carry_des_q  <= run_i ? window_carry : '0;
      limit_q      <= amount_t'(cfg_i.duty_limit >> DUTY_FRAC_BITS);
      top_k0_q     <= amount_t'((1 << (DUTY_BITS - int'(nph_ahead))) - 1);
      pulse_past_q <= {pulse_past_q[1:0], pulse};
      for (int unsigned j = 0; j < CARRY_SLOTS; j++) begin
        if (carry_q[j] == '0 || pulse_recent > pulse_max_q[j]) begin
          pulse_max_q[j] <= pulse_recent;
        end
      end
      if (!run_i) begin
        carry_q <= '0;
      end else if (report_valid) begin
        carry_q[report_slot] <= carry_q[report_slot] - amount_t'(report_served)
                                - amount_t'(report_adjust);
      end
    end
  end

  // REQUANTIZER ERROR
  // The residue steps in the cycle in which J changes, by u - 16 * base of the command in force
  // then, with the input held before that cycle.
  function automatic amount_t command_of(amount_t base_in, amount_t limit_in, amount_t carry_in,
                                         amount_t pulse_in, amount_t top_k0_in);
    amount_t clip_base;
    amount_t ceiling;
    amount_t sum;
    clip_base = (base_in > limit_in) ? limit_in : base_in;
    ceiling = (clip_base < pulse_in && top_k0_in < limit_in) ? top_k0_in : limit_in;
    sum = clip_base + carry_in;
    if (sum < 0) begin
      return '0;
    end else if (sum > ceiling) begin
      return ceiling;
    end
    return sum;
  endfunction

  amount_t base;
  error_t  error_q;
  error_t  share;
  amount_t base_kept;
  logic    step_due;

  assign base = amount_t'({1'b0, u_env.u_sdq.base_q});
  assign share = error_t'({1'b0, held_q}) - (error_t'(base) <<< DUTY_FRAC_BITS);
  assign base_kept = amount_t'((error_t'({1'b0, held_q}) + error_q) >>> DUTY_FRAC_BITS);
  assign step_due = slot_ahead != slot_expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else if (!run_i) begin
      error_q <= '0;
    end else if (step_due) begin
      error_q <= error_q + share;
    end
  end

  // FIRST COMMAND OF A WINDOW
  // At four or more phases the command of the cycle in which J changes keeps the base before
  // the step when the step would take it from k >= 1 to k = 0. The residue and base still step.
  comp_duty_t input_now;
  error_t     residue_stepped;
  amount_t    base_with;
  amount_t    base_without;
  amount_t    base_without_q;
  amount_t    top_k0;
  amount_t    limit_now;
  amount_t    cmd_with;
  amount_t    cmd_without;
  logic       unstepped;
  logic       unstepped_q;
  amount_t    cmd_base;

  assign input_now = accept ? duty_i : held_q;
  assign residue_stepped = step_due ? error_q + share : error_q;
  assign base_with = amount_t'((error_t'({1'b0, input_now}) + residue_stepped) >>> DUTY_FRAC_BITS);
  assign base_without = amount_t'((error_t'({1'b0, input_now}) + error_q) >>> DUTY_FRAC_BITS);
  assign top_k0 = amount_t'((1 << (DUTY_BITS - int'(nph_ahead))) - 1);
  assign limit_now = amount_t'(cfg_i.duty_limit >> DUTY_FRAC_BITS);
  assign cmd_with = command_of(base_with, limit_now, window_carry, amount_t'(pulse), top_k0);
  assign cmd_without = command_of(base_without, limit_now, window_carry, amount_t'(pulse), top_k0);
  assign unstepped = step_due && int'(nph_ahead) >= 2 && cmd_without > top_k0 && cmd_with <= top_k0;
  assign cmd_base = unstepped_q ? base_without_q : base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unstepped_q    <= 1'b0;
      base_without_q <= '0;
    end else begin
      unstepped_q    <= run_i && unstepped;
      base_without_q <= base_without;
    end
  end

  // COMMAND
  // The command holds the base clipped to the limit plus the carry of the window it will be
  // judged in, clamped, and the carry it serves is what it holds beyond the clipped base. A
  // runt base is also kept at k = 0 for the count of that window.
  always_comb begin
    clipped = (cmd_base > limit_q) ? limit_q : cmd_base;
    top = limit_q;
    if (clipped < amount_t'(pulse_past_q[0]) && top_k0_q < limit_q) begin
      top = top_k0_q;
    end
    contained = clipped + carry_des_q;
    if (contained < 0) begin
      expected_cmd = '0;
    end else if (contained > top) begin
      expected_cmd = top;
    end else begin
      expected_cmd = contained;
    end
    expected_served = expected_cmd - clipped;
  end

  // DELIVERED ON-TIME
  // A window is judged in the cycle before its report, against the minimum pulse that hm_lsb
  // took one cycle earlier still. A runt report finds its phase fallen in the report cycle,
  // still high for a fall committed to the next window start, or never risen (skipped). Only
  // runt windows are measured, because a tail at k = N - 1 falls later in the next window.
  on_count_t   [NUM_PHASES-1:0] on_cycles_q;
  fine_t       [NUM_PHASES-1:0] code_pending_q;
  fine_t       [NUM_PHASES-1:0] code_now;
  phase_mask_t                  pwm_q;
  duty_t                        judged_duty_q;
  logic        [PHASE_BITS-1:0] judged_k_q;
  pulse_t                       judged_pulse_q;
  logic                         judged_runt;
  amount_t                      delivered;
  logic                         measured;
  logic                         deferred_q;
  phase_idx_t                   deferred_phase_q;
  amount_t                      deferred_adjust_q;
  amount_t                      deferred_duty_q;
  logic                         deferred_runt_q;
  amount_t                      deferred_pulse_q;
  phase_idx_t                   judged_phase;
  amount_t                      judged_adjust;
  amount_t                      judged_duty;
  logic                         judged_is_runt;
  amount_t                      judged_pulse;
  logic                         runt_exact;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      code_now[p] = code_pending_q[p];
      if (fine_strobe && fine_phase == phase_idx_t'(p)) begin
        code_now[p] = fine_code;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_cycles_q    <= '0;
      code_pending_q <= '0;
      pwm_q          <= '0;
      judged_duty_q  <= '0;
      judged_k_q     <= '0;
      judged_pulse_q <= '0;
    end else begin
      pwm_q          <= pwm;
      judged_duty_q  <= duty_lsb;
      judged_k_q     <= k_lsb;
      judged_pulse_q <= pulse_past_q[0];
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        if (!pwm[p]) begin
          on_cycles_q[p] <= '0;
        end else if (on_cycles_q[p] != '1) begin
          on_cycles_q[p] <= on_cycles_q[p] + 1'b1;
        end
        code_pending_q[p] <= (pwm_q[p] && !pwm[p]) ? '0 : code_now[p];
      end
    end
  end

  assign judged_runt = judged_k_q == '0 && judged_duty_q != '0 &&
      judged_duty_q < duty_t'(judged_pulse_q);

  // Which report is measured this cycle, and what its phase delivered.
  always_comb begin
    measured = 1'b0;
    judged_phase = runt_phase;
    judged_adjust = amount_t'(report_adjust);
    judged_duty = amount_t'({1'b0, judged_duty_q});
    judged_is_runt = judged_runt;
    judged_pulse = amount_t'(judged_pulse_q);
    if (deferred_q) begin
      measured = 1'b1;
      judged_phase = deferred_phase_q;
      judged_adjust = deferred_adjust_q;
      judged_duty = deferred_duty_q;
      judged_is_runt = deferred_runt_q;
      judged_pulse = deferred_pulse_q;
    end else if (run_i && report_valid && !pwm[runt_phase]) begin
      measured = 1'b1;
    end
    delivered = '0;
    if (pwm_q[judged_phase] && !pwm[judged_phase]) begin
      delivered = amount_t'((on_cycles_q[judged_phase] << FINE_BITS) + code_now[judged_phase]);
    end
    // A runt window is skipped or ends at exactly P, or else it is a clip.
    runt_exact = (delivered == '0) || (delivered == judged_pulse);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_q        <= 1'b0;
      deferred_phase_q  <= '0;
      deferred_adjust_q <= '0;
      deferred_duty_q   <= '0;
      deferred_runt_q   <= 1'b0;
      deferred_pulse_q  <= '0;
    end else begin
      deferred_q        <= run_i && report_valid && pwm[runt_phase] && judged_runt;
      deferred_phase_q  <= runt_phase;
      deferred_adjust_q <= amount_t'(report_adjust);
      deferred_duty_q   <= amount_t'({1'b0, judged_duty_q});
      deferred_runt_q   <= judged_runt;
      deferred_pulse_q  <= amount_t'(judged_pulse_q);
    end
  end

  // FRESH JUDGEMENTS
  // A judgement is decided on a command that holds the settlement of the last judgement of its
  // slot only when their reports are at least four cycles apart.
  logic        [2:0] report_recent_q;
  carry_slot_t [2:0] slot_recent_q;
  logic              stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_recent_q <= '0;
      slot_recent_q   <= '0;
    end else begin
      report_recent_q <= {report_recent_q[1:0], report_valid && run_i};
      slot_recent_q   <= {slot_recent_q[1:0], report_slot};
    end
  end

  always_comb begin
    stale = 1'b0;
    for (int unsigned i = 0; i < 3; i++) begin
      if (report_recent_q[i] && slot_recent_q[i] == report_slot) begin
        stale = 1'b1;
      end
    end
  end

  // INVARIANT 4
  always_comb begin
    if (steady) begin
      assert (error_q >= 0 && error_q < error_t'(2 ** DUTY_FRAC_BITS));
      assert (error_q == error_t'({1'b0, u_env.u_sdq.residue_q}));
      for (int unsigned j = 0; j < CARRY_SLOTS; j++) begin
        assert (amount_t'(u_env.u_sdq.carry_q[j]) == carry_q[j]);
        assert (carry_q[j] <= amount_t'(pulse_max_q[j]) || carry_q[j] <= amount_t'(pulse_recent));
        assert (-carry_q[j] <= amount_t'(pulse_max_q[j]) || -carry_q[j] <= amount_t'(pulse_recent));
      end
      if (ran_q) begin
        assert (base == base_kept);
        assert (amount_t'({1'b0, cmd_duty}) == expected_cmd);
        assert (amount_t'(cmd_served) == expected_served);
        assert (cmd_slot == slot_expect_q);
      end
      if (report_valid && ran_q) begin
        assert (report_slot == slot_now);
      end
      if (report_valid && run_i) begin
        assert (!stale);
      end
      if (measured && ran_q) begin
        if (judged_is_runt) begin
          assert (judged_adjust == (runt_exact ? delivered - judged_duty : '0));
        end
      end
      if (report_valid && ran_q && !judged_runt) begin
        assert (report_adjust == '0);
      end
      if (deferred_q && ran_q) begin
        assert (pwm_q[deferred_phase_q] && !pwm[deferred_phase_q]);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (steady) begin
      cover (run_i && unstepped && accept);
      cover (run_i && unstepped && !accept);
      cover (run_i && step_due && accept && base_kept != base_with);
      cover (measured && judged_is_runt && delivered == '0);
      cover (measured && judged_is_runt && delivered != '0);
      cover (measured && judged_is_runt && !runt_exact);
      cover (carry_q[0] < 0);
      cover (carry_q[0] > 0 && carry_q[1] > 0);
      cover (run_i && cmd_duty == duty_t'(limit_q) && carry_des_q > 0);
      cover (ran_q && top < limit_q && contained > top);
      cover (ran_q && carry_des_q != carry_q[slot_expect_q]);
      cover (report_valid && report_slot == carry_slot_t'(NUM_PHASES) &&
             carry_q[NUM_PHASES+1] != '0);
    end
  end

endmodule
