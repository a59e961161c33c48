// Current-balance integrator and per-phase trim dither.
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

  localparam int unsigned DIFF_BITS = ITOT_BITS + 1;
  localparam int unsigned DELTA_BITS = DIFF_BITS + TRIM_FRAC_BITS;
  localparam int unsigned SUM_BITS = DELTA_BITS + 1;
  localparam int unsigned LIMIT_BITS = TRIM_BITS - 1 + TRIM_FRAC_BITS;
  localparam int unsigned DITHER_BITS = TRIM_ACC_BITS + 1;

  typedef logic signed [DIFF_BITS-1:0] diff_t;
  typedef logic signed [DELTA_BITS-1:0] delta_t;
  typedef logic signed [SUM_BITS-1:0] sum_t;
  typedef logic signed [DITHER_BITS-1:0] dither_t;
  typedef logic [TRIM_FRAC_BITS-1:0] residue_t;

  logic        clear_all;
  phase_mask_t clear;

  assign clear_all = !enable_i || !bal_en_i;
  assign clear = {NUM_PHASES{clear_all}} | ~active_i;

  // STAGE 1: DIFFERENCE TO THE MEAN
  // A sample in the first cycle of a new phase count is dropped. The total
  // still holds the phases that left in that cycle, and shifting it by the new
  // count would double the mean at a shed.
  itot_t      mean;
  diff_t      diff_d;
  diff_t      diff_q;
  logic       s1_valid_d;
  logic       s1_valid_q;
  phase_idx_t s1_phase_q;
  nph_t       nph_q;

  assign mean = i_total_i >>> nph_i;
  assign diff_d = diff_t'(mean) - diff_t'(is_i.current);
  assign s1_valid_d = is_i.valid && active_i[is_i.phase] && !clear_all && (nph_i == nph_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_phase_q <= '0;
      diff_q     <= '0;
      nph_q      <= '0;
    end else begin
      s1_valid_q <= s1_valid_d;
      s1_phase_q <= is_i.phase;
      diff_q     <= diff_d;
      nph_q      <= nph_i;
    end
  end

  // STAGE 2: GAIN SHIFT
  delta_t     delta_d;
  delta_t     delta_q;
  logic       s2_valid_q;
  phase_idx_t s2_phase_q;

  assign delta_d = delta_t'({diff_q, {TRIM_FRAC_BITS{1'b0}}}) >>> bal_shift_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_phase_q <= '0;
      delta_q    <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_phase_q <= s1_phase_q;
      delta_q    <= delta_d;
    end
  end

  // STAGE 3: ACCUMULATE AND CLAMP
  // The bound checks are three-input sums of their own so that they do not
  // wait for the carry of the plain sum.
  trim_acc_t                  acc_q        [NUM_PHASES];
  trim_acc_t                  acc_d        [NUM_PHASES];
  trim_acc_t                  acc_selected;
  logic      [LIMIT_BITS-1:0] limit;
  trim_acc_t                  sum;
  sum_t                       above_high;
  sum_t                       above_low;
  trim_acc_t                  acc_clamped;
  logic                       update;

  assign limit = {trim_limit_i, {TRIM_FRAC_BITS{1'b0}}};
  assign acc_selected = acc_q[s2_phase_q];
  assign sum = trim_acc_t'(sum_t'(acc_selected) + sum_t'(delta_q));
  assign above_high = sum_t'(acc_selected) + sum_t'(delta_q) - sum_t'(limit);
  assign above_low = sum_t'(acc_selected) + sum_t'(delta_q) + sum_t'(limit);
  assign update = s2_valid_q && !freeze_i;

  always_comb begin
    if (above_high > 0) begin
      acc_clamped = trim_acc_t'(limit);
    end else if (above_low < 0) begin
      acc_clamped = -trim_acc_t'(limit);
    end else begin
      acc_clamped = sum;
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

  // DITHER
  trim_t    trim_q  [NUM_PHASES];
  trim_t    trim_d  [NUM_PHASES];
  residue_t residue_q [NUM_PHASES];
  residue_t residue_d [NUM_PHASES];
  dither_t  dither_sum[NUM_PHASES];

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      dither_sum[p] = dither_t'(acc_q[p]) + dither_t'({1'b0, residue_q[p]});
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
        trim_q[p]    <= '0;
        residue_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        acc_q[p]     <= acc_d[p];
        trim_q[p]    <= trim_d[p];
        residue_q[p] <= residue_d[p];
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      trim_o[p] = trim_q[p];
      acc_o[p]  = acc_q[p];
    end
  end

  // ASSERTIONS
  logic        acc_in_limit;
  logic        trim_in_limit;
  phase_mask_t trim_nonzero;

  always_comb begin
    acc_in_limit  = 1'b1;
    trim_in_limit = 1'b1;
    for (int p = 0; p < NUM_PHASES; p++) begin
      trim_nonzero[p] = trim_q[p] != '0;
      if (acc_q[p] > trim_acc_t'(limit) || acc_q[p] < -trim_acc_t'(limit)) begin
        acc_in_limit = 1'b0;
      end
      if (trim_q[p] > trim_t'(trim_limit_i) || trim_q[p] < -trim_t'(trim_limit_i)) begin
        trim_in_limit = 1'b0;
      end
    end
  end

  // A lower limit takes hold at each phase's next sample, so the bounds are
  // checked only while the limit stays put.
  `HM_ASSERT(acc_within_limit, $stable(trim_limit_i) && $past(acc_in_limit) |-> acc_in_limit)
  `HM_ASSERT(trim_within_limit, $stable(trim_limit_i) && $past(acc_in_limit) && $past
                                (trim_in_limit) |-> trim_in_limit)
  `HM_ASSERT(shed_trim_cleared, (trim_nonzero & $past(clear)) == '0)
  `HM_ASSERT_NEXT(new_count_sample_dropped, nph_i != nph_q, !s1_valid_q)
  `HM_COVER(acc_at_high_limit, update && (above_high > 0))
  `HM_COVER(acc_at_low_limit, update && (above_low < 0))
  `HM_COVER(trim_negative, trim_q[0] < 0)

endmodule
