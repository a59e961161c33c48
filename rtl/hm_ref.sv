// Target port, slew-limited reference ramp and load-line positioning.
module hm_ref
  import hm_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  timebase_t tb_i,
    input  ref_cfg_t  cfg_i,
    input  logic      enable_i,
    input  logic      run_i,
    input  logic      tgt_valid_i,
    input  vcode_t    tgt_code_i,
    input  slew_t     tgt_slew_i,
    input  vrail_t    vrail_i,
    input  itot_t     i_total_i,
    output logic      tgt_ready_o,
    output vref_t     ref_ll_o,
    output vcode_t    target_o,
    output ramp_t     ramp_o,
    output logic      ramp_busy_o,
    output ref_evt_t  evt_o
);

  `include "hm_assert.svh"

  // WIDTHS
  localparam int unsigned STEP_BITS = 21;
  localparam int unsigned HIGH_BITS = VCODE_BITS + 2;
  localparam int unsigned PROD_BITS = RLL_BITS + ITOT_BITS;
  localparam int unsigned RLL_PART_BITS = RLL_BITS / 4;
  localparam int unsigned RLL_PARTS = RLL_BITS / RLL_PART_BITS;
  localparam int unsigned PART_BITS = RLL_PART_BITS + ITOT_BITS;
  localparam int unsigned ALIGN_SHIFT = RAMP_FRAC_BITS - RLL_FRAC_BITS;
  localparam int unsigned ALIGN_BITS = RAMP_BITS - ALIGN_SHIFT;
  localparam int unsigned LL_SHIFT = RLL_FRAC_BITS - REF_FRAC_BITS;
  localparam int unsigned LL_BITS = PROD_BITS + 2;
  localparam int unsigned LL_RAW_BITS = LL_BITS - LL_SHIFT;

  typedef logic [STEP_BITS-1:0] step_t;
  typedef logic [RAMP_FRAC_BITS:0] frac_sum_t;
  typedef logic signed [HIGH_BITS-1:0] high_t;
  typedef logic signed [PART_BITS-1:0] part_t;
  typedef logic [ALIGN_BITS-1:0] ramp_align_t;
  typedef logic signed [LL_BITS-1:0] ll_t;
  typedef logic signed [LL_RAW_BITS-1:0] ll_raw_t;

  localparam ll_t LL_ROUND = ll_t'(1) <<< (LL_SHIFT - 1);
  localparam ll_t LL_TOP = ll_t'({REF_BITS{1'b1}});


  // TARGET PORT
  logic   alive_q;  // low in the first cycle after reset
  logic   tgt_accept;
  vcode_t tgt_clamped;
  logic   tgt_was_clamped;
  vcode_t target_q;
  slew_t  slew_q;
  logic   clamp_evt_q;

  assign tgt_ready_o = alive_q && enable_i;
  assign tgt_accept  = tgt_valid_i && tgt_ready_o;

  always_comb begin
    tgt_clamped = tgt_code_i;
    if (tgt_code_i > cfg_i.vmax) begin
      tgt_clamped = cfg_i.vmax;
    end else if (tgt_code_i < cfg_i.vmin) begin
      tgt_clamped = cfg_i.vmin;
    end
    tgt_was_clamped = tgt_clamped != tgt_code_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q     <= 1'b0;
      target_q    <= '0;
      slew_q      <= '0;
      clamp_evt_q <= 1'b0;
    end else begin
      alive_q     <= 1'b1;
      clamp_evt_q <= tgt_accept && tgt_was_clamped;
      if (tgt_accept) begin
        target_q <= tgt_clamped;
        slew_q   <= tgt_slew_i;
      end
    end
  end

  assign target_o = target_q;

  // PRE-BIASED START
  logic   run_q;
  logic   ramp_load;
  vcode_t rail_clamped;

  assign ramp_load = run_i && !run_q;

  always_comb begin
    if (vrail_i > vrail_t'({2'b00, cfg_i.vmax})) begin
      rail_clamped = cfg_i.vmax;
    end else if (vrail_i < vrail_t'({2'b00, cfg_i.vmin})) begin
      rail_clamped = cfg_i.vmin;
    end else begin
      rail_clamped = vcode_t'(vrail_i);
    end
  end

  // SLEW STEP TABLE
  // Step per slot in 2^-16 target codes: 0.625 mV/us * 2^code over 32 cycles at 480 MHz is
  // 10922.67 * 2^code, rounded to nearest.
  step_t slew_step;

  always_comb begin
    unique case (slew_q)
      3'd0: slew_step = step_t'(10923);
      3'd1: slew_step = step_t'(21845);
      3'd2: slew_step = step_t'(43691);
      3'd3: slew_step = step_t'(87381);
      3'd4: slew_step = step_t'(174763);
      3'd5: slew_step = step_t'(349525);
      3'd6: slew_step = step_t'(699051);
      3'd7: slew_step = step_t'(1398101);
    endcase
  end

  // RAMP STEP
  // No full-width carry chain fits this stage at the slow corner. The integer part of the stepped
  // ramp is formed for both values of the carry out of the fraction add, in parallel with it.
  // The goal has no fraction bits, so an overshoot is decided on the integer part alone, again
  // for both carries.
  ramp_t     ramp_q;
  ramp_t     ramp_d;
  ramp_t     goal;
  ramp_t     rise;
  ramp_t     fall;
  frac_sum_t rise_frac;
  frac_sum_t fall_frac;  // fraction of ramp - step - 1
  frac_sum_t fall_low;
  vcode_t    rise_int;
  vcode_t    rise_int_carry;
  vcode_t    fall_int;
  vcode_t    fall_int_borrow;
  high_t     ramp_high;
  high_t     step_high;
  high_t     target_high;
  high_t     rise_margin;
  high_t     fall_margin;
  logic      rise_over;
  logic      fall_under;
  logic      ramp_step;
  logic      ramp_rising;
  logic      ramp_falling;
  logic      reached;
  logic      done_q;

  assign goal = {target_q, {RAMP_FRAC_BITS{1'b0}}};
  assign ramp_step = run_i && tb_i.slot_start && !ramp_load;
  assign ramp_rising = ramp_step && (ramp_q < goal);
  assign ramp_falling = ramp_step && (ramp_q > goal);

  always_comb begin
    // Stepped values, with the integer part selected by the fraction carry
    rise_frac = {1'b0, ramp_q[RAMP_FRAC_BITS-1:0]} + {1'b0, slew_step[RAMP_FRAC_BITS-1:0]};
    fall_frac = {1'b0, ramp_q[RAMP_FRAC_BITS-1:0]} + {1'b0, ~slew_step[RAMP_FRAC_BITS-1:0]};
    fall_low = {1'b0, ramp_q[RAMP_FRAC_BITS-1:0]} - {1'b0, slew_step[RAMP_FRAC_BITS-1:0]};
    rise_int = ramp_q[RAMP_BITS-1:RAMP_FRAC_BITS] + vcode_t'(slew_step[STEP_BITS-1:RAMP_FRAC_BITS]);
    rise_int_carry = rise_int + 1'b1;
    fall_int = ramp_q[RAMP_BITS-1:RAMP_FRAC_BITS] - vcode_t'(slew_step[STEP_BITS-1:RAMP_FRAC_BITS]);
    fall_int_borrow = fall_int - 1'b1;
    if (rise_frac[RAMP_FRAC_BITS]) begin
      rise = {rise_int_carry, rise_frac[RAMP_FRAC_BITS-1:0]};
    end else begin
      rise = {rise_int, rise_frac[RAMP_FRAC_BITS-1:0]};
    end
    if (fall_low[RAMP_FRAC_BITS]) begin
      fall = {fall_int_borrow, fall_low[RAMP_FRAC_BITS-1:0]};
    end else begin
      fall = {fall_int, fall_low[RAMP_FRAC_BITS-1:0]};
    end

    // Overshoot tests
    ramp_high   = high_t'({2'b00, ramp_q[RAMP_BITS-1:RAMP_FRAC_BITS]});
    step_high   = high_t'({1'b0, slew_step[STEP_BITS-1:RAMP_FRAC_BITS]});
    target_high = high_t'({2'b00, target_q});
    rise_margin = ramp_high + step_high - target_high;
    fall_margin = ramp_high - step_high - target_high;
    if (rise_frac[RAMP_FRAC_BITS]) begin
      rise_over = rise_margin >= -1;
    end else begin
      rise_over = rise_margin >= 0;
    end
    if (fall_frac[RAMP_FRAC_BITS]) begin
      fall_under = fall_margin < 0;
    end else begin
      fall_under = fall_margin < 1;
    end

    reached = 1'b0;
    ramp_d  = ramp_q;
    if (ramp_load) begin
      ramp_d = {rail_clamped, {RAMP_FRAC_BITS{1'b0}}};
    end else if (ramp_rising) begin
      reached = rise_over;
      ramp_d  = rise_over ? goal : rise;
    end else if (ramp_falling) begin
      reached = fall_under;
      ramp_d  = fall_under ? goal : fall;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      ramp_q <= '0;
      done_q <= 1'b0;
    end else begin
      run_q  <= run_i;
      ramp_q <= ramp_d;
      done_q <= reached;
    end
  end

  assign ramp_o = ramp_q;
  assign ramp_busy_o = ramp_q != goal;
  assign evt_o.ramp_done = done_q;
  assign evt_o.tgt_clamp = clamp_evt_q;

  // LOAD LINE
  // Stage one forms the products of the four resistance nibbles, stage two adds them into the
  // ramp and rounds half up. The ramp's low fraction bits lie below the rounding point, so
  // dropping them changes nothing.
  // While the loop is stopped, and at the edge that restarts it, the load line takes the value
  // a restart loads into the ramp. Otherwise the first samples after a restart would be judged
  // against the ramp held from before the stop.
  ramp_align_t                 ramp_term;
  part_t       [RLL_PARTS-1:0] drop_d;
  part_t       [RLL_PARTS-1:0] drop_q;
  ramp_align_t                 ramp_align_q;
  ll_t                         ll_sum;
  ll_raw_t                     ll_raw_q;

  always_comb begin
    if (run_i && run_q) begin
      ramp_term = ramp_q[RAMP_BITS-1:ALIGN_SHIFT];
    end else begin
      ramp_term = {rail_clamped, {(RAMP_FRAC_BITS - ALIGN_SHIFT) {1'b0}}};
    end

    ll_sum = ll_t'({1'b0, ramp_align_q}) + LL_ROUND;
    for (int part = 0; part < RLL_PARTS; part++) begin
      drop_d[part] = $signed({1'b0, cfg_i.r_ll[part*RLL_PART_BITS+:RLL_PART_BITS]}) * i_total_i;
      ll_sum = ll_sum - (ll_t'(drop_q[part]) <<< (part * RLL_PART_BITS));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q       <= '0;
      ramp_align_q <= '0;
      ll_raw_q     <= '0;
    end else begin
      drop_q       <= drop_d;
      ramp_align_q <= ramp_term;
      ll_raw_q     <= ll_raw_t'(ll_sum >>> LL_SHIFT);
    end
  end

  // OUTPUT CLAMP
  // The clamp follows the register. Its select lines come from the top of the carry chain and
  // fan out over the word, which does not fit stage two, and the error stage of hm_comp that
  // reads this port has the time to spare.
  ll_t   ll_shifted;
  vref_t ref_clamped;

  always_comb begin
    ll_shifted = ll_t'(ll_raw_q);
    if (ll_shifted < 0) begin
      ref_clamped = '0;
    end else if (ll_shifted > LL_TOP) begin
      ref_clamped = '1;
    end else begin
      ref_clamped = vref_t'(ll_shifted);
    end
  end

  assign ref_ll_o = ref_clamped;

  // ASSERTIONS
  `HM_ASSERT(ready_only_enabled, !tgt_ready_o || enable_i)
  `HM_ASSERT_NEXT(accept_loads_target, tgt_accept, target_q == $past(tgt_clamped))
  `HM_ASSERT_NEXT(target_holds, !tgt_accept, $stable(target_q) && $stable(slew_q))
  `HM_ASSERT(slot_start_at_cycle_zero, tb_i.slot_start == (tb_i.cycle == '0))
  `HM_ASSERT(period_start_at_slot_zero, tb_i.period_start == (tb_i.slot_start && tb_i.slot == '0))
  `HM_ASSERT(window_start_on_slot, !tb_i.window_start || tb_i.slot_start)
  `HM_ASSERT(last_window_is_window, !tb_i.last_window_start || tb_i.window_start)
  `HM_ASSERT(ramp_moves_only_on_step, ramp_load || ramp_rising || ramp_falling || ramp_d == ramp_q)
  `HM_ASSERT(rise_no_overshoot, !ramp_rising || (ramp_d > ramp_q && ramp_d <= goal))
  `HM_ASSERT(fall_no_overshoot, !ramp_falling || (ramp_d < ramp_q && ramp_d >= goal))
  `HM_ASSERT(done_means_arrived, !reached || ramp_d == goal)
  `HM_ASSERT(
      target_in_limits,
      !tgt_accept || cfg_i.vmin > cfg_i.vmax || (tgt_clamped >= cfg_i.vmin && tgt_clamped <= cfg_i.vmax))

  `HM_COVER(cover_ramp_done, done_q)
  `HM_COVER(cover_target_clamped, clamp_evt_q)
  `HM_COVER(cover_target_during_ramp, tgt_accept && ramp_busy_o && run_i)
  `HM_COVER(cover_prebiased_start, ramp_load && (vrail_i != '0))
  `HM_COVER(cover_ref_clamped_low, ref_clamped == '0 && ramp_q != '0)

endmodule
