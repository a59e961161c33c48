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
  localparam int unsigned DIST_BITS = RAMP_BITS + 2;
  localparam int unsigned PROD_BITS = RLL_BITS + ITOT_BITS;
  localparam int unsigned ALIGN_SHIFT = RAMP_FRAC_BITS - RLL_FRAC_BITS;
  localparam int unsigned ALIGN_BITS = RAMP_BITS - ALIGN_SHIFT;
  localparam int unsigned LL_SHIFT = RLL_FRAC_BITS - REF_FRAC_BITS;
  localparam int unsigned LL_BITS = PROD_BITS + 2;

  typedef logic [STEP_BITS-1:0] step_t;
  typedef logic signed [DIST_BITS-1:0] dist_t;
  typedef logic signed [PROD_BITS-1:0] prod_t;
  typedef logic [ALIGN_BITS-1:0] ramp_align_t;
  typedef logic signed [LL_BITS-1:0] ll_t;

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
  // Overshoot is judged from the sign of goal - ramp - step (and its mirror), one three-input
  // add, so the step fits a single cycle without comparing the stepped value afterwards.
  ramp_t ramp_q;
  ramp_t ramp_d;
  ramp_t goal;
  dist_t step;
  ramp_t rise;
  ramp_t fall;
  dist_t rise_left;
  dist_t fall_left;
  logic  ramp_step;
  logic  ramp_rising;
  logic  ramp_falling;
  logic  reached;
  logic  done_q;

  assign goal = {target_q, {RAMP_FRAC_BITS{1'b0}}};
  assign step = dist_t'(slew_step);
  assign ramp_step = run_i && tb_i.slot_start && !ramp_load;
  assign ramp_rising = ramp_step && (ramp_q < goal);
  assign ramp_falling = ramp_step && (ramp_q > goal);

  always_comb begin
    rise = ramp_q + ramp_t'(step);
    fall = ramp_q - ramp_t'(step);
    rise_left = dist_t'(goal) - dist_t'(ramp_q) - step;
    fall_left = dist_t'(ramp_q) - step - dist_t'(goal);
    reached = 1'b0;
    ramp_d = ramp_q;
    if (ramp_load) begin
      ramp_d = {rail_clamped, {RAMP_FRAC_BITS{1'b0}}};
    end else if (ramp_rising) begin
      reached = rise_left <= 0;
      ramp_d  = rise_left[DIST_BITS-1] ? goal : rise;
    end else if (ramp_falling) begin
      reached = fall_left <= 0;
      ramp_d  = fall_left[DIST_BITS-1] ? goal : fall;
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
  // Stage one multiplies, stage two subtracts, rounds half up and saturates. The ramp's low
  // fraction bits lie below the rounding point, so dropping them changes nothing.
  // While the loop is stopped, and at the edge that restarts it, the load line takes the value
  // a restart loads into the ramp. Otherwise the first samples after a restart would be judged
  // against the ramp held from before the stop.
  ramp_align_t ramp_term;
  prod_t       drop_d;
  prod_t       drop_q;
  ramp_align_t ramp_align_q;
  ll_t         ll_sum;
  ll_t         ll_shifted;
  vref_t       ref_d;
  vref_t       ref_q;

  always_comb begin
    if (run_i && run_q) begin
      ramp_term = ramp_q[RAMP_BITS-1:ALIGN_SHIFT];
    end else begin
      ramp_term = {rail_clamped, {(RAMP_FRAC_BITS - ALIGN_SHIFT) {1'b0}}};
    end
    drop_d = $signed({1'b0, cfg_i.r_ll}) * i_total_i;
    ll_sum = ll_t'({1'b0, ramp_align_q}) - ll_t'(drop_q) + LL_ROUND;
    ll_shifted = ll_sum >>> LL_SHIFT;
    if (ll_shifted < 0) begin
      ref_d = '0;
    end else if (ll_shifted > LL_TOP) begin
      ref_d = '1;
    end else begin
      ref_d = vref_t'(ll_shifted);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q       <= '0;
      ramp_align_q <= '0;
      ref_q        <= '0;
    end else begin
      drop_q       <= drop_d;
      ramp_align_q <= ramp_term;
      ref_q        <= ref_d;
    end
  end

  assign ref_ll_o = ref_q;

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
  `HM_COVER(cover_ref_clamped_low, ref_q == '0 && ramp_q != '0)

endmodule
