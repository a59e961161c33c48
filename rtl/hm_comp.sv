// PID compensator with the large-undershoot boost and manual duty.
`include "hm_assert.svh"

module hm_comp
  import hm_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  timebase_t  tb_i,
    input  comp_cfg_t  cfg_i,
    input  logic       run_i,
    input  comp_duty_t duty_limit_i,
    input  vref_t      ref_ll_i,
    input  logic       vloop_valid_i,
    input  vrail_t     vloop_i,
    output logic       duty_valid_o,
    output comp_duty_t duty_o,
    output logic       boost_o,
    output comp_evt_t  evt_o
);

  // WIDTHS AND CONSTANTS
  localparam int unsigned RAW_BITS = ERR_BITS + 2;  // unsaturated error
  localparam int unsigned DIFF_BITS = ERR_BITS + 1;  // error difference
  localparam int unsigned HALF_BITS = COEF_BITS / 2;  // coefficient half
  localparam int unsigned BLOCK_BITS = 8;  // carry-select block of the sum stage
  localparam int unsigned PROD_BITS = DIFF_BITS + COEF_BITS;  // full product
  localparam int unsigned KD_ALIGN = 4;  // kd has 6 fraction bits, the sum 10
  localparam int unsigned SHIFT_BITS = $bits(cfg_i.dfilt_shift);
  localparam int unsigned SHIFT_MAX = KD_ALIGN;  // D / 2^s stays whole up to here
  localparam int unsigned ALIGNED_BITS = DIFF_BITS + KD_ALIGN;  // difference after the shift
  localparam int unsigned INT_ALIGN = 6;  // integrator has 16, the sum 10
  localparam int unsigned SUM_FRAC_BITS = 10;
  localparam int unsigned SUM_BITS = 40;
  localparam int unsigned INT_FRAC_BITS = 16;
  localparam int unsigned INT_BITS = COMP_BITS + 1 + INT_FRAC_BITS;
  localparam int unsigned INT_SUM_BITS = ((INT_BITS > PROD_BITS) ? INT_BITS : PROD_BITS) + 1;
  localparam int unsigned Y_BITS = SUM_BITS - SUM_FRAC_BITS;
  localparam int unsigned COUNT_BITS = $bits(cfg_i.boost_cycles);
  localparam int unsigned MANUAL_LOAD_CYCLE = 3;

  localparam logic signed [RAW_BITS-1:0] ErrMax = RAW_BITS'((1 << (ERR_BITS - 1)) - 1);
  localparam logic signed [INT_SUM_BITS-1:0] IntMax = INT_SUM_BITS'((64'd1 << (INT_BITS - 1)) - 1);
  localparam logic signed [INT_SUM_BITS-1:0] IntMin = -INT_SUM_BITS'(64'd1 << (INT_BITS - 1));
  localparam logic signed [SUM_BITS-1:0] SumRound = SUM_BITS'(1 << (SUM_FRAC_BITS - 1));

  typedef logic signed [INT_SUM_BITS-1:0] integ_sum_t;
  typedef logic signed [INT_BITS-1:0] integ_t;
  typedef logic signed [SUM_BITS-1:0] sum_t;
  typedef sum_t [1:0] sum_saved_t;  // carry-save pair, sum in 0 and carry in 1
  typedef integ_sum_t [1:0] integ_saved_t;
  typedef logic [BLOCK_BITS:0] block_t;
  typedef logic signed [ALIGNED_BITS-1:0] aligned_t;
  typedef logic [SHIFT_BITS-1:0] shift_t;

  typedef enum logic [1:0] {
    BOOST_IDLE    = 2'd0,
    BOOST_ON      = 2'd1,
    BOOST_HOLDOFF = 2'd2
  } boost_state_e;

  // STATE
  logic manual_q;
  comp_duty_t manual_duty_q;
  logic slot_issued_q;
  integ_t integ_q;
  integ_t integ_d;
  logic hist_valid_q;
  logic hist_valid_d;
  verr_t err_prev_q;
  verr_t err_prev_d;
  sum_t filter_q;  // derivative filter state Z
  sum_t filter_d;

  logic s1_valid_q;
  verr_t s1_err_q;
  aligned_t s1_diff_q;  // de shifted left by SHIFT_MAX - s
  coef_t s1_kp_q;
  coef_t s1_ki_q;
  coef_t s1_kd_q;
  logic [SHIFT_MAX:0] s1_shift_sel_q;  // one-hot filter shift

  logic s2_valid_q;
  logic s2_err_pos_q;
  logic s2_err_neg_q;
  sum_saved_t s2_kp_q;
  sum_saved_t s2_kd_q;
  sum_t s2_state_q;  // Z of the multiply stage
  sum_t s2_floor_q;  // ~floor(Z / 2^s)
  logic s2_round_up_q;  // no dropped bit set, so ceil(Z / 2^s) is the floor
  integ_saved_t s2_ki_q;

  logic s3_valid_q;
  logic s3_err_pos_q;
  logic s3_err_neg_q;
  sum_t s3_sum_q;
  integ_sum_t s3_integ_sum_q;  // integrator candidate before saturation

  logic duty_valid_q;
  logic duty_valid_d;
  comp_duty_t duty_q;
  comp_duty_t duty_d;

  boost_state_e boost_state_q;
  boost_state_e boost_state_d;
  logic [COUNT_BITS-1:0] boost_count_q;
  logic [COUNT_BITS-1:0] boost_count_d;
  logic boost_start_q;

  // SLOT MODE
  logic manual_slot;
  logic accept;
  logic manual_issue;

  assign manual_slot = tb_i.slot_start ? cfg_i.manual : manual_q;
  assign accept = vloop_valid_i && run_i && !manual_slot;
  assign manual_issue = run_i && manual_slot && !slot_issued_q && !duty_valid_q &&
      (tb_i.cycle == SLOT_BITS'(MANUAL_LOAD_CYCLE));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      manual_q <= 1'b0;
      manual_duty_q <= '0;
      slot_issued_q <= 1'b0;
    end else begin
      manual_q <= manual_slot;
      if (tb_i.slot_start) begin
        manual_duty_q <= cfg_i.manual_duty;
      end
      slot_issued_q <= duty_valid_q || (slot_issued_q && !tb_i.slot_start);
    end
  end

  // ERROR STAGE
  // The difference is formed beside the saturating subtract, not after it,
  // so the stage holds one adder depth. The reference is never negative and
  // the rail is below 2^13 codes, so the error can saturate only at the top.
  logic signed [RAW_BITS-1:0] err_raw;
  logic signed [DIFF_BITS-1:0] diff_raw;
  logic err_high;
  verr_t err_new;
  logic signed [DIFF_BITS-1:0] diff_new;
  shift_t shift_new;
  aligned_t diff_aligned;

  always_comb begin
    err_raw = RAW_BITS'($signed({1'b0, ref_ll_i})) -
        RAW_BITS'($signed({vloop_i, REF_FRAC_BITS'(0)}));
    diff_raw = DIFF_BITS'(err_raw) - DIFF_BITS'(err_prev_q);
    err_high = err_raw > ErrMax;

    if (err_high) begin
      err_new = ERR_BITS'(ErrMax);
    end else begin
      err_new = ERR_BITS'(err_raw);
    end

    if (!hist_valid_q) begin
      diff_new = '0;
    end else if (err_high) begin
      diff_new = DIFF_BITS'(ErrMax) - DIFF_BITS'(err_prev_q);
    end else begin
      diff_new = diff_raw;
    end

    if (cfg_i.dfilt_shift > shift_t'(SHIFT_MAX)) begin
      shift_new = shift_t'(SHIFT_MAX);
    end else begin
      shift_new = cfg_i.dfilt_shift;
    end
    diff_aligned = aligned_t'(diff_new) <<< (shift_t'(SHIFT_MAX) - shift_new);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_err_q <= '0;
      s1_diff_q <= '0;
      s1_kp_q <= '0;
      s1_ki_q <= '0;
      s1_kd_q <= '0;
      s1_shift_sel_q <= '0;
    end else begin
      s1_valid_q <= accept;
      if (accept) begin
        s1_err_q   <= err_new;
        s1_diff_q  <= diff_aligned;
        s1_kp_q    <= cfg_i.kp;
        s1_ki_q    <= cfg_i.ki;
        s1_kd_q    <= cfg_i.kd;
        s1_shift_sel_q <= (SHIFT_MAX + 1)'(1) << shift_new;
      end
    end
  end

  // MULTIPLY STAGE
  // Each product is kept in carry-save form, one row per coefficient bit folded by 3:2
  // compressors, so the stage holds no carry chain. Sum and carry add up to the product modulo
  // 2^40, which is exact for every sum that the sum stage forms. The pairs load in every cycle,
  // so no enable select sits on the multiply path. This is safe because the stage 1 registers
  // change only with an accepted sample.
  function automatic sum_saved_t compress(sum_t a, sum_t b, sum_t c);
    sum_saved_t pair;
    pair[0] = a ^ b ^ c;
    pair[1] = ((a & b) | (a & c) | (b & c)) <<< 1;
    return pair;
  endfunction

  // Blocks of 8 bits are formed for both carries in, so only the carry selects run in series. A
  // single carry chain over 40 bits does not fit the cycle.
  function automatic sum_t add_select(sum_t a, sum_t b);
    sum_t   result;
    block_t plain;
    block_t carried;
    logic   carry;

    carry = 1'b0;
    for (int block = 0; block < SUM_BITS / BLOCK_BITS; block++) begin
      plain   = {1'b0, a[block*BLOCK_BITS+:BLOCK_BITS]} + {1'b0, b[block*BLOCK_BITS+:BLOCK_BITS]};
      carried = plain + block_t'(1);
      if (carry) begin
        result[block*BLOCK_BITS+:BLOCK_BITS] = carried[BLOCK_BITS-1:0];
        carry = carried[BLOCK_BITS];
      end else begin
        result[block*BLOCK_BITS+:BLOCK_BITS] = plain[BLOCK_BITS-1:0];
        carry = plain[BLOCK_BITS];
      end
    end
    return result;
  endfunction

  function automatic sum_saved_t fold_rows(logic [HALF_BITS-1:0] half, sum_t x);
    sum_saved_t pair;
    pair[0] = half[0] ? x : '0;
    pair[1] = half[1] ? (x <<< 1) : '0;
    for (int row = 2; row < HALF_BITS; row++) begin
      pair = compress(pair[0], pair[1], half[row] ? (x <<< row) : '0);
    end
    return pair;
  endfunction

  function automatic sum_saved_t mul_saved(coef_t coef, aligned_t x);
    sum_t       wide_x;
    sum_saved_t low;
    sum_saved_t high;
    sum_saved_t pair;
    wide_x = SUM_BITS'(x);
    low = fold_rows(coef[HALF_BITS-1:0], wide_x);
    high = fold_rows(coef[COEF_BITS-1:HALF_BITS], wide_x <<< HALF_BITS);
    pair = compress(low[0], low[1], high[0]);
    return compress(pair[0], pair[1], high[1]);
  endfunction

  aligned_t   s1_err_wide;
  sum_saved_t ki_saved;

  assign s1_err_wide = aligned_t'(s1_err_q);
  assign ki_saved = mul_saved(s1_ki_q, s1_err_wide);

  // H = Z - ceil(Z / 2^s) enters the sum stage as Z + ~floor(Z / 2^s) + 1 - sticky, in three
  // parts. Forming H here in binary missed the cycle, because the shift select fans out ahead
  // of a 40-bit carry chain.
  sum_t filter_floor;
  logic filter_sticky;

  always_comb begin
    filter_floor  = '0;
    filter_sticky = 1'b0;
    for (int k = 0; k <= SHIFT_MAX; k++) begin
      if (s1_shift_sel_q[k]) begin
        filter_floor  = filter_floor | (filter_q >>> k);
        filter_sticky = filter_sticky | ((filter_q & ((sum_t'(1) << k) - sum_t'(1))) != '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q    <= 1'b0;
      s2_err_pos_q  <= 1'b0;
      s2_err_neg_q  <= 1'b0;
      s2_kp_q       <= '0;
      s2_kd_q       <= '0;
      s2_state_q    <= '0;
      s2_floor_q    <= '0;
      s2_round_up_q <= 1'b0;
      s2_ki_q       <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && run_i;
      if (s1_valid_q) begin
        s2_err_pos_q <= s1_err_q > 0;
        s2_err_neg_q <= s1_err_q < 0;
      end
      s2_kp_q    <= mul_saved(s1_kp_q, s1_err_wide);
      s2_kd_q    <= mul_saved(s1_kd_q, s1_diff_q);
      s2_state_q <= filter_q;
      s2_floor_q <= ~filter_floor;
      s2_round_up_q <= !filter_sticky;
      s2_ki_q[0] <= INT_SUM_BITS'(ki_saved[0]);
      s2_ki_q[1] <= INT_SUM_BITS'(ki_saved[1]);
    end
  end

  // SUM STAGE
  // Both sums are reduced to two words by 3:2 compressors and added in carry-select blocks. The
  // integrator candidate is saturated in the clamp stage. The filter pair is shared by the new
  // state and the sum, and the rounding constant joins the proportional pair beside it, so the
  // sum tree stays at four levels.
  sum_saved_t state_pair;
  sum_saved_t filter_pair;
  sum_saved_t prop_pair;
  sum_saved_t sum_pair;
  sum_saved_t integ_pair;
  sum_t       filter_new;
  sum_t       sum_new;
  integ_sum_t integ_sum;

  always_comb begin
    state_pair = compress(s2_kd_q[0], s2_kd_q[1], s2_state_q);
    filter_pair = compress(state_pair[0], state_pair[1], s2_floor_q);
    filter_pair[1][0] = s2_round_up_q;  // the carry word has bit 0 clear
    prop_pair = compress(s2_kp_q[0], s2_kp_q[1], SUM_BITS'(integ_q >>> INT_ALIGN));
    prop_pair = compress(prop_pair[0], prop_pair[1], SumRound);
    sum_pair = compress(filter_pair[0], filter_pair[1], prop_pair[0]);
    sum_pair = compress(sum_pair[0], sum_pair[1], prop_pair[1]);
    sum_new = add_select(sum_pair[0], sum_pair[1]);
    filter_new = add_select(filter_pair[0], filter_pair[1]);

    integ_pair = compress(SUM_BITS'(integ_q), SUM_BITS'(s2_ki_q[0]), SUM_BITS'(s2_ki_q[1]));
    integ_sum = INT_SUM_BITS'(add_select(integ_pair[0], integ_pair[1]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_err_pos_q <= 1'b0;
      s3_err_neg_q <= 1'b0;
      s3_sum_q <= '0;
      s3_integ_sum_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q && run_i;
      if (s2_valid_q) begin
        s3_err_pos_q <= s2_err_pos_q;
        s3_err_neg_q <= s2_err_neg_q;
        s3_sum_q <= sum_new;
        s3_integ_sum_q <= integ_sum;
      end
    end
  end

  // CLAMP STAGE
  logic pid_done;
  logic signed [Y_BITS-1:0] y_value;
  logic y_negative;
  logic y_over;
  comp_duty_t pid_duty;
  comp_duty_t manual_duty;
  logic integ_hold;
  integ_t integ_next;

  always_comb begin
    pid_done = s3_valid_q && run_i;
    y_value = Y_BITS'(s3_sum_q >>> SUM_FRAC_BITS);
    y_negative = y_value < 0;
    y_over = !y_negative && (y_value > Y_BITS'($signed({1'b0, duty_limit_i})));

    if (y_negative) begin
      pid_duty = '0;
    end else if (y_over) begin
      pid_duty = duty_limit_i;
    end else begin
      pid_duty = COMP_BITS'(y_value);
    end

    manual_duty = (manual_duty_q > duty_limit_i) ? duty_limit_i : manual_duty_q;
    integ_hold  = boost_o || (y_over && s3_err_pos_q) || (y_negative && s3_err_neg_q);

    if (s3_integ_sum_q > IntMax) begin
      integ_next = INT_BITS'(IntMax);
    end else if (s3_integ_sum_q < IntMin) begin
      integ_next = INT_BITS'(IntMin);
    end else begin
      integ_next = INT_BITS'(s3_integ_sum_q);
    end
  end

  // OUTPUT REGISTER
  always_comb begin
    duty_valid_d = run_i && (manual_issue || pid_done);
    duty_d = duty_q;
    if (manual_issue) begin
      duty_d = manual_duty;
    end else if (pid_done) begin
      duty_d = pid_duty;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duty_valid_q <= 1'b0;
      duty_q <= '0;
    end else begin
      duty_valid_q <= duty_valid_d;
      duty_q <= duty_d;
    end
  end

  assign duty_valid_o = duty_valid_q;
  assign duty_o = duty_q;

  // INTEGRATOR, FILTER AND HISTORY
  always_comb begin
    integ_d = integ_q;
    filter_d = filter_q;
    hist_valid_d = hist_valid_q;
    err_prev_d = err_prev_q;

    if (!run_i) begin
      integ_d = '0;
      filter_d = '0;
      hist_valid_d = 1'b0;
      err_prev_d = '0;
    end else if (manual_issue) begin
      integ_d = {1'b0, manual_duty, INT_FRAC_BITS'(0)};
      filter_d = '0;
      hist_valid_d = 1'b0;
      err_prev_d = '0;
    end else begin
      if (pid_done && !integ_hold) begin
        integ_d = integ_next;
      end
      if (s2_valid_q) begin
        filter_d = filter_new;
      end
      if (accept) begin
        hist_valid_d = 1'b1;
        err_prev_d   = err_new;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      filter_q <= '0;
      hist_valid_q <= 1'b0;
      err_prev_q <= '0;
    end else begin
      integ_q <= integ_d;
      filter_q <= filter_d;
      hist_valid_q <= hist_valid_d;
      err_prev_q <= err_prev_d;
    end
  end

  // BOOST DETECTOR
  logic boost_start;
  logic [COUNT_BITS-1:0] boost_length;
  logic signed [ERR_BITS-1:0] boost_level;

  always_comb begin
    boost_level = ERR_BITS'($signed({1'b0, cfg_i.boost_thr, REF_FRAC_BITS'(0)}));
    boost_start = run_i && s1_valid_q && (boost_state_q == BOOST_IDLE) && (s1_err_q > boost_level);
    if (cfg_i.boost_cycles < COUNT_BITS'(SLOT_CYCLES)) begin
      boost_length = COUNT_BITS'(SLOT_CYCLES);
    end else begin
      boost_length = cfg_i.boost_cycles;
    end

    boost_state_d = boost_state_q;
    boost_count_d = boost_count_q;
    case (boost_state_q)
      BOOST_ON: begin
        if (boost_count_q != '0) begin
          boost_count_d = boost_count_q - 1'b1;
        end else if (cfg_i.holdoff_cycles != '0) begin
          boost_state_d = BOOST_HOLDOFF;
          boost_count_d = cfg_i.holdoff_cycles - 1'b1;
        end else begin
          boost_state_d = BOOST_IDLE;
        end
      end
      BOOST_HOLDOFF: begin
        if (boost_count_q != '0) begin
          boost_count_d = boost_count_q - 1'b1;
        end else begin
          boost_state_d = BOOST_IDLE;
        end
      end
      default: begin
        boost_state_d = BOOST_IDLE;
        if (boost_start) begin
          boost_state_d = BOOST_ON;
          boost_count_d = boost_length - 1'b1;
        end
      end
    endcase

    if (!run_i) begin
      boost_state_d = BOOST_IDLE;
      boost_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boost_state_q <= BOOST_IDLE;
      boost_count_q <= '0;
      boost_start_q <= 1'b0;
    end else begin
      boost_state_q <= boost_state_d;
      boost_count_q <= boost_count_d;
      boost_start_q <= boost_start;
    end
  end

  assign boost_o = boost_state_q == BOOST_ON;
  assign evt_o.boost_start = boost_start_q;
  assign evt_o.boost_active = boost_o;

  // UNUSED TIME BASE FIELDS
  logic unused_tb;
  assign unused_tb = ^{tb_i.slot, tb_i.period_start, tb_i.window_start, tb_i.last_window_start};

  // ASSERTIONS
  `HM_ASSERT(duty_within_limit, duty_valid_o |-> duty_o <= $past(duty_limit_i))
  `HM_ASSERT(samples_apart, accept |-> !s1_valid_q)
  `HM_ASSERT(one_duty_per_slot, (duty_valid_o && !tb_i.slot_start) |-> !slot_issued_q)
  `HM_ASSERT_NEXT(boost_stops_with_run, !run_i, !boost_o)
  `HM_ASSERT_NEXT(duty_stops_with_run, !run_i, !duty_valid_o)
  `HM_ASSERT(boost_start_first_cycle, evt_o.boost_start |-> boost_o && !$past(boost_o))
  `HM_ASSERT(boost_state_legal, boost_state_q != 2'd3)
  `HM_ASSERT(filter_empty_without_history, !hist_valid_q |-> filter_q == '0)

  `HM_COVER(boost_started, evt_o.boost_start)
  `HM_COVER(filter_on, accept && shift_new != '0)
  `HM_COVER(clamped_high, pid_done && y_over)
  `HM_COVER(clamped_low, pid_done && y_negative)
  `HM_COVER(
      manual_skipped,
      run_i && manual_slot && tb_i.cycle == SLOT_BITS'(MANUAL_LOAD_CYCLE) && (slot_issued_q || duty_valid_q))
  `HM_COVER(boost_blocked,
            run_i && s1_valid_q && boost_state_q != BOOST_IDLE && s1_err_q > boost_level)

endmodule
