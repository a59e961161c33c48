// Current-balance controller and per-phase trim dither.
module hm_prot_balance
  import hm_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            period_last_i,
    input  logic                                            enable_i,
    input  logic                                            bal_en_i,
    input  logic        [           3:0]                    bal_shift_i,
    input  logic        [ TRIM_BITS-2:0]                    trim_limit_i,
    input  nph_t                                            nph_i,
    input  logic                                            freeze_i,
    input  phase_mask_t                                     active_i,
    input  isample_t                                        is_i,
    input  itot_t                                           i_total_i,
    output logic        [NUM_PHASES-1:0][    TRIM_BITS-1:0] trim_o,
    output logic        [NUM_PHASES-1:0][TRIM_ACC_BITS-1:0] acc_o
);

  `include "hm_assert.svh"

  localparam int unsigned EXTRA_FRAC_BITS = 8;  // integrator bits below the telemetry
  localparam int unsigned PROP_RATIO_BITS = 7;  // proportional gain over integral gain
  localparam int unsigned FULL_FRAC_BITS = TRIM_FRAC_BITS + EXTRA_FRAC_BITS;
  localparam int unsigned FULL_BITS = TRIM_ACC_BITS + EXTRA_FRAC_BITS;
  localparam int unsigned DIFF_BITS = ITOT_BITS + 1;
  localparam int unsigned SHIFT_BITS = 5;
  localparam int unsigned WIDE_BITS = DIFF_BITS + FULL_FRAC_BITS;
  localparam int unsigned PROP_WIDE_BITS = WIDE_BITS + PROP_RATIO_BITS;
  localparam int unsigned STEP_BITS = FULL_BITS + 1;
  localparam int unsigned SUM_BITS = STEP_BITS + 1;
  localparam int unsigned LIMIT_BITS = TRIM_BITS - 1 + FULL_FRAC_BITS;
  localparam int unsigned DITHER_BITS = TRIM_ACC_BITS + 1;

  typedef logic signed [DIFF_BITS-1:0] diff_t;
  typedef logic signed [WIDE_BITS-1:0] wide_t;
  typedef logic signed [PROP_WIDE_BITS-1:0] prop_wide_t;
  typedef logic signed [STEP_BITS-1:0] step_t;
  typedef logic signed [SUM_BITS-1:0] sum_t;
  typedef logic signed [FULL_BITS-1:0] full_t;
  typedef logic signed [DITHER_BITS-1:0] dither_t;
  typedef logic [TRIM_FRAC_BITS-1:0] residue_t;
  typedef logic [SHIFT_BITS-1:0] shift_t;

  localparam step_t STEP_MAX = {1'b0, {(STEP_BITS - 1) {1'b1}}};
  localparam step_t STEP_MIN = {1'b1, {(STEP_BITS - 1) {1'b0}}};

  // Both terms are saturated to one bit beyond the integrator. They then clamp
  // exactly as the full value would, and the adders after them stay narrow.
  function automatic step_t saturate(prop_wide_t value);
    if (value > prop_wide_t'(STEP_MAX)) begin
      return STEP_MAX;
    end else if (value < prop_wide_t'(STEP_MIN)) begin
      return STEP_MIN;
    end
    return step_t'(value);
  endfunction

  // Sum of an in-range value and a step, clamped to plus or minus the bound.
  // The bound checks are three-input sums of their own so that they do not
  // wait for the carry of the plain sum.
  function automatic full_t clamp_sum(full_t base, step_t step, logic [LIMIT_BITS-1:0] bound);
    sum_t over_high;
    sum_t under_low;
    over_high = sum_t'(base) + sum_t'(step) - sum_t'(bound);
    under_low = sum_t'(base) + sum_t'(step) + sum_t'(bound);
    if (over_high > 0) begin
      return full_t'(bound);
    end else if (under_low < 0) begin
      return -full_t'(bound);
    end
    return full_t'(sum_t'(base) + sum_t'(step));
  endfunction

  logic                         clear_all;
  phase_mask_t                  clear;
  logic        [LIMIT_BITS-1:0] limit;

  assign clear_all = !enable_i || !bal_en_i;
  assign clear = {NUM_PHASES{clear_all}} | ~active_i;
  assign limit = {trim_limit_i, {FULL_FRAC_BITS{1'b0}}};

  // STAGE 1: DIFFERENCE TO THE MEAN
  // The difference is taken as N times (mean - current), so no bit of the total
  // is dropped. A floored mean would pull every integrator down by up to one
  // current LSB a sample, until all of them sat on the negative limit.
  // A sample in the first cycle of a new phase count is dropped. The total
  // still holds the phases that left in that cycle, and comparing it with the
  // new count would double the mean at a shed.
  diff_t      diff_d;
  diff_t      diff_q;
  shift_t     shift_q;
  logic       s1_valid_d;
  logic       s1_valid_q;
  phase_idx_t s1_phase_q;
  nph_t       nph_q;

  assign diff_d = diff_t'(i_total_i) - (diff_t'(is_i.current) <<< nph_i);
  assign s1_valid_d = is_i.valid && active_i[is_i.phase] && !clear_all && (nph_i == nph_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_phase_q <= '0;
      diff_q     <= '0;
      shift_q    <= '0;
      nph_q      <= '0;
    end else begin
      s1_valid_q <= s1_valid_d;
      s1_phase_q <= is_i.phase;
      diff_q     <= diff_d;
      shift_q    <= shift_t'(bal_shift_i) + shift_t'(nph_i);
      nph_q      <= nph_i;
    end
  end

  // STAGE 2: GAIN SHIFT
  // The step is also registered with the limit taken off and added, so the
  // bound checks of stage 3 are two-input sums behind the phase select.
  wide_t                       wide;
  step_t                       delta_d;
  step_t                       delta_q;
  sum_t                        delta_high_q;
  sum_t                        delta_low_q;
  logic       [LIMIT_BITS-1:0] s2_limit_q;
  step_t                       prop_d;
  step_t                       prop_q;
  logic                        s2_valid_q;
  phase_idx_t                  s2_phase_q;

  assign wide = wide_t'({diff_q, {FULL_FRAC_BITS{1'b0}}}) >>> shift_q;
  assign delta_d = saturate(prop_wide_t'(wide));
  assign prop_d = saturate(prop_wide_t'(wide) <<< PROP_RATIO_BITS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      s2_phase_q   <= '0;
      delta_q      <= '0;
      delta_high_q <= '0;
      delta_low_q  <= '0;
      s2_limit_q   <= '0;
      prop_q       <= '0;
    end else begin
      s2_valid_q   <= s1_valid_q;
      s2_phase_q   <= s1_phase_q;
      delta_q      <= delta_d;
      delta_high_q <= sum_t'(delta_d) - sum_t'(limit);
      delta_low_q  <= sum_t'(delta_d) + sum_t'(limit);
      s2_limit_q   <= limit;
      prop_q       <= prop_d;
    end
  end

  // STAGE 3: INTEGRATE AND CLAMP
  full_t                       acc_q       [NUM_PHASES];
  full_t                       acc_d       [NUM_PHASES];
  full_t                       s2_acc_d;
  full_t                       s2_acc_q;
  sum_t                        above_high;
  sum_t                        above_low;
  full_t                       acc_clamped;
  logic                        update;
  logic                        s3_valid_q;
  phase_idx_t                  s3_phase_q;
  full_t                       s3_acc_q;
  step_t                       s3_prop_q;
  logic       [LIMIT_BITS-1:0] s3_limit_q;

  assign above_high = sum_t'(s2_acc_q) + delta_high_q;
  assign above_low = sum_t'(s2_acc_q) + delta_low_q;
  assign update = s2_valid_q && !freeze_i;

  always_comb begin
    if (above_high > 0) begin
      acc_clamped = full_t'(s2_limit_q);
    end else if (above_low < 0) begin
      acc_clamped = -full_t'(s2_limit_q);
    end else begin
      acc_clamped = full_t'(sum_t'(s2_acc_q) + sum_t'(delta_q));
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (clear[p]) begin
        acc_d[p] = '0;
      end else if (update && (s2_phase_q == PHASE_BITS'(p))) begin
        acc_d[p] = acc_clamped;
      end else begin
        acc_d[p] = acc_q[p];
      end
    end
  end

  // The entry is read a cycle early, for the phase in stage 2, to keep the 16-way select off the
  // adders. The read takes the clear and the update of its own cycle, so it holds the entry as
  // it stands when the sample reaches stage 3.
  always_comb begin
    if (clear[s1_phase_q]) begin
      s2_acc_d = '0;
    end else if (update && (s2_phase_q == s1_phase_q)) begin
      s2_acc_d = acc_clamped;
    end else begin
      s2_acc_d = acc_q[s1_phase_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_acc_q   <= '0;
      s3_valid_q <= 1'b0;
      s3_phase_q <= '0;
      s3_acc_q   <= '0;
      s3_prop_q  <= '0;
      s3_limit_q <= '0;
    end else begin
      s2_acc_q   <= s2_acc_d;
      s3_valid_q <= update && !clear[s2_phase_q];
      s3_phase_q <= s2_phase_q;
      s3_acc_q   <= acc_clamped;
      s3_prop_q  <= prop_q;
      s3_limit_q <= s2_limit_q;
    end
  end

  // STAGE 4: PROPORTIONAL TERM
  // The command keeps TRIM_FRAC_BITS. The bits dropped here are not
  // integrated, so their floor costs under 1/256 of a fine step.
  full_t     cmd_full;
  trim_acc_t cmd_q    [NUM_PHASES];
  trim_acc_t cmd_d    [NUM_PHASES];

  assign cmd_full = clamp_sum(s3_acc_q, s3_prop_q, s3_limit_q);

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (clear[p]) begin
        cmd_d[p] = '0;
      end else if (s3_valid_q && (s3_phase_q == PHASE_BITS'(p))) begin
        cmd_d[p] = cmd_full[FULL_BITS-1-:TRIM_ACC_BITS];
      end else begin
        cmd_d[p] = cmd_q[p];
      end
    end
  end

  // DITHER
  trim_t    trim_q    [NUM_PHASES];
  trim_t    trim_d    [NUM_PHASES];
  residue_t residue_q [NUM_PHASES];
  residue_t residue_d [NUM_PHASES];
  dither_t  dither_sum[NUM_PHASES];

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      dither_sum[p] = dither_t'(cmd_q[p]) + dither_t'({1'b0, residue_q[p]});
      if (clear[p]) begin
        trim_d[p]    = '0;
        residue_d[p] = '0;
      end else if (period_last_i) begin
        trim_d[p]    = dither_sum[p][DITHER_BITS-2-:TRIM_BITS];
        residue_d[p] = dither_sum[p][TRIM_FRAC_BITS-1:0];
      end else begin
        trim_d[p]    = trim_q[p];
        residue_d[p] = residue_q[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        acc_q[p]     <= '0;
        cmd_q[p]     <= '0;
        trim_q[p]    <= '0;
        residue_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        acc_q[p]     <= acc_d[p];
        cmd_q[p]     <= cmd_d[p];
        trim_q[p]    <= trim_d[p];
        residue_q[p] <= residue_d[p];
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      trim_o[p] = trim_q[p];
      acc_o[p]  = acc_q[p][FULL_BITS-1-:TRIM_ACC_BITS];
    end
  end

  // ASSERTIONS
  logic        acc_in_limit;
  logic        cmd_in_limit;
  logic        trim_in_limit;
  phase_mask_t trim_nonzero;

  // Each bound is the registered limit that its clamp used.
  always_comb begin
    acc_in_limit  = 1'b1;
    cmd_in_limit  = 1'b1;
    trim_in_limit = 1'b1;
    for (int p = 0; p < NUM_PHASES; p++) begin
      trim_nonzero[p] = trim_q[p] != '0;
      if (acc_q[p] > full_t'(s2_limit_q) || acc_q[p] < -full_t'(s2_limit_q)) begin
        acc_in_limit = 1'b0;
      end
      if (cmd_q[p] > trim_acc_t'(s3_limit_q >> EXTRA_FRAC_BITS)
          || cmd_q[p] < -trim_acc_t'(s3_limit_q >> EXTRA_FRAC_BITS)) begin
        cmd_in_limit = 1'b0;
      end
      if (trim_q[p] > trim_t'(s3_limit_q >> FULL_FRAC_BITS)
          || trim_q[p] < -trim_t'(s3_limit_q >> FULL_FRAC_BITS)) begin
        trim_in_limit = 1'b0;
      end
    end
  end

  // A lower limit takes hold at each phase's next sample, so the bounds are
  // checked only while the limit stays put.
  `HM_ASSERT(acc_within_limit, $stable(s2_limit_q) && $past(acc_in_limit) |-> acc_in_limit)
  `HM_ASSERT(cmd_within_limit, $stable(s3_limit_q) && $past(cmd_in_limit) |-> cmd_in_limit)
  `HM_ASSERT(trim_within_limit, $stable(s3_limit_q) && $past(cmd_in_limit) && $past(trim_in_limit)
                                |-> trim_in_limit)
  `HM_ASSERT(shed_trim_cleared, (trim_nonzero & $past(clear)) == '0)
  `HM_ASSERT_NEXT(new_count_sample_dropped, nph_i != nph_q, !s1_valid_q)
  `HM_ASSERT(acc_read_current, s2_acc_q == acc_q[s2_phase_q])
  `HM_COVER(acc_at_high_limit, update && (above_high > 0) && (s2_limit_q != '0))
  `HM_COVER(acc_at_low_limit, update && (above_low < 0) && (s2_limit_q != '0))
  `HM_COVER(cmd_beyond_acc, s3_valid_q && (s3_prop_q != '0) && (cmd_full != s3_acc_q))
  `HM_COVER(trim_negative, trim_q[0] < 0)

endmodule
