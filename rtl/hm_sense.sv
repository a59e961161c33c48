// Voltage and current sample intake, calibration, total current, averages and validity.
module hm_sense
  import hm_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  timebase_t  tb_i,
    input  sense_cfg_t cfg_i,
    input  nph_t       nph_i,
    input  logic       run_i,
    input  logic       vadc_valid_i,
    input  vadc_t      vadc_data_i,
    input  logic       iadc_valid_i,
    input  phase_idx_t iadc_phase_i,
    input  iadc_t      iadc_data_i,
    output vsample_t   vs_o,
    output logic       vloop_valid_o,
    output vrail_t     vloop_o,
    output vrail_t     vrail_o,
    output isample_t   is_o,
    output itot_t      i_total_o,
    output sense_evt_t evt_o,
    output logic       vmiss_o,
    output logic       istale_o,
    output sense_tlm_t tlm_o
);

  `include "hm_assert.svh"

  // WIDTHS AND CONSTANTS
  localparam int unsigned GAP_BITS = SLOT_BITS + 1;
  localparam int unsigned MISS_BITS = 9;
  localparam int unsigned AGE_BITS = 2;
  localparam int unsigned DEPTH_BITS = $clog2(PHASE_BITS + 1);
  localparam int unsigned DIFF_BITS = IADC_BITS + 1;
  localparam int unsigned PROD_BITS = DIFF_BITS + GAIN_BITS + 1;
  localparam int unsigned AVG_FRAC_BITS = 15;
  localparam int unsigned V_ACC_BITS = VRAIL_BITS + AVG_FRAC_BITS;
  localparam int unsigned I_ACC_BITS = ICAL_BITS + AVG_FRAC_BITS;
  localparam int unsigned T_ACC_BITS = ITOT_BITS + AVG_FRAC_BITS;
  localparam int unsigned AVG_WIDE_BITS = T_ACC_BITS + 1;  // widest difference
  localparam int unsigned STEP_LOW_BITS = 15;  // per-phase step, lower part
  localparam int unsigned STEP_HIGH_BITS = I_ACC_BITS - STEP_LOW_BITS;

  localparam logic [GAP_BITS-1:0] GAP_SLOT = GAP_BITS'(SLOT_CYCLES);
  localparam logic [MISS_BITS-1:0] MISS_MAX = '1;
  localparam logic [AGE_BITS-1:0] AGE_STALE = '1;
  localparam vadc_t VADC_TOP = {1'b0, {(VADC_BITS - 1) {1'b1}}};
  localparam vadc_t VADC_BOTTOM = {1'b1, {(VADC_BITS - 1) {1'b0}}};

  typedef logic [DEPTH_BITS-1:0] depth_t;
  typedef logic signed [DIFF_BITS-1:0] idiff_t;
  typedef logic signed [PROD_BITS-1:0] iprod_t;
  typedef logic signed [AVG_WIDE_BITS-1:0] avg_wide_t;
  typedef logic signed [V_ACC_BITS-1:0] v_acc_t;
  typedef logic signed [I_ACC_BITS-1:0] i_acc_t;
  typedef logic signed [T_ACC_BITS-1:0] t_acc_t;
  typedef logic signed [V_ACC_BITS:0] v_diff_t;  // accumulator less input, one bit wider
  typedef logic signed [I_ACC_BITS:0] i_diff_t;
  typedef logic signed [T_ACC_BITS:0] t_diff_t;

  // Phase p takes part at shed depth s when its trailing-zero count is at least s.
  function automatic depth_t phase_class(int unsigned phase);
    depth_t zeros;
    zeros = depth_t'(PHASE_BITS);
    for (int bit_index = PHASE_BITS - 1; bit_index >= 0; bit_index--) begin
      if (phase[bit_index]) begin
        zeros = depth_t'(bit_index);
      end
    end
    return zeros;
  endfunction

  // ACTIVE SET IN FORCE
  depth_t      depth_now;
  phase_mask_t active_now;

  always_comb begin
    if (nph_i >= nph_t'(PHASE_BITS)) begin
      depth_now = '0;
    end else begin
      depth_now = depth_t'(PHASE_BITS) - depth_t'(nph_i);
    end
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      active_now[p] = phase_class(p) >= depth_now;
    end
  end

  // VOLTAGE INTAKE
  vrail_t                v_conv;
  logic                  v_full;
  logic                  v_early;
  logic                  v_accept;
  logic   [GAP_BITS-1:0] gap_d;
  logic   [GAP_BITS-1:0] gap_q;  // cycles since the last accepted sample, saturating

  logic                  vs_valid_q;
  logic                  vs_early_q;
  logic                  vs_full_q;
  vrail_t                vs_v_q;
  logic                  vloop_valid_q;
  vrail_t                vrail_q;

  assign v_conv = vrail_t'({{(VRAIL_BITS - VCODE_BITS) {1'b0}}, cfg_i.vadc_center})
      + vrail_t'({{(VRAIL_BITS - VADC_BITS - 1) {vadc_data_i[VADC_BITS-1]}}, vadc_data_i, 1'b0});
  assign v_full = (vadc_data_i == VADC_TOP) || (vadc_data_i == VADC_BOTTOM);
  assign v_early = gap_q < GAP_SLOT;
  assign v_accept = vadc_valid_i && !v_early;

  always_comb begin
    gap_d = gap_q;
    if (v_accept) begin
      gap_d = GAP_BITS'(1);
    end else if (gap_q < GAP_SLOT) begin
      gap_d = gap_q + GAP_BITS'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q         <= GAP_SLOT;
      vs_valid_q    <= 1'b0;
      vs_early_q    <= 1'b0;
      vs_full_q     <= 1'b0;
      vs_v_q        <= '0;
      vloop_valid_q <= 1'b0;
      vrail_q       <= '0;
    end else begin
      gap_q         <= gap_d;
      vs_valid_q    <= vadc_valid_i;
      vs_early_q    <= vadc_valid_i && v_early;
      vs_full_q     <= vadc_valid_i && v_full;
      vloop_valid_q <= v_accept;
      if (vadc_valid_i) begin
        vs_v_q <= v_conv;
      end
      if (v_accept) begin
        vrail_q <= v_conv;
      end
    end
  end

  assign vs_o.valid = vs_valid_q;
  assign vs_o.v = vs_v_q;
  assign vs_o.early = vs_early_q;
  assign vs_o.full = vs_full_q;
  assign vloop_valid_o = vloop_valid_q;
  assign vloop_o = vrail_q;
  assign vrail_o = vrail_q;
  assign evt_o.vdrop = vs_early_q;
  assign evt_o.vfull = vs_full_q;

  // MISSING VOLTAGE SAMPLE
  logic [MISS_BITS-1:0] miss_d;
  logic [MISS_BITS-1:0] miss_q;  // slot starts since the last accepted sample
  logic                 vmiss_d;
  logic                 vmiss_q;

  always_comb begin
    miss_d = miss_q;
    if (!run_i || v_accept) begin
      miss_d = '0;
    end else if (tb_i.slot_start && (miss_q != MISS_MAX)) begin
      miss_d = miss_q + MISS_BITS'(1);
    end
    vmiss_d = run_i && (cfg_i.vmiss_slots != '0)
        && (miss_d > {{(MISS_BITS - 8) {1'b0}}, cfg_i.vmiss_slots});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_q  <= '0;
      vmiss_q <= 1'b0;
    end else begin
      miss_q  <= miss_d;
      vmiss_q <= vmiss_d;
    end
  end

  assign vmiss_o = vmiss_q;

  // CURRENT INPUT REGISTER
  logic       in_valid_q;
  phase_idx_t in_phase_q;
  iadc_t      in_raw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_phase_q <= '0;
      in_raw_q   <= '0;
    end else begin
      in_valid_q <= iadc_valid_i;
      if (iadc_valid_i) begin
        in_phase_q <= iadc_phase_i;
        in_raw_q   <= iadc_data_i;
      end
    end
  end

  // OFFSET AND GAIN SELECT
  logic       cal_valid_q;
  phase_idx_t cal_phase_q;
  idiff_t     cal_diff_q;
  gain_t      cal_gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_valid_q <= 1'b0;
      cal_phase_q <= '0;
      cal_diff_q  <= '0;
      cal_gain_q  <= '0;
    end else begin
      cal_valid_q <= in_valid_q;
      if (in_valid_q) begin
        cal_phase_q <= in_phase_q;
        cal_diff_q  <= idiff_t'({1'b0, in_raw_q}) - idiff_t'({1'b0, cfg_i.offset[in_phase_q]});
        cal_gain_q  <= cfg_i.gain[in_phase_q];
      end
    end
  end

  // MULTIPLY AND TABLE WRITE
  iprod_t                                 cal_product;
  icur_t                                  cal_current;
  logic                                   cal_keep;
  logic   [NUM_PHASES-1:0][ICAL_BITS-1:0] table_d;
  logic   [NUM_PHASES-1:0][ICAL_BITS-1:0] table_q;  // latest calibrated current per phase

  assign cal_product = cal_diff_q * iprod_t'({1'b0, cal_gain_q});
  assign cal_current = icur_t'(cal_product >>> GAIN_FRAC_BITS);
  assign cal_keep = cal_valid_q && active_now[cal_phase_q];

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      if (!active_now[p]) begin
        table_d[p] = '0;
      end else if (cal_keep && (cal_phase_q == phase_idx_t'(p))) begin
        table_d[p] = cal_current;
      end else begin
        table_d[p] = table_q[p];
      end
    end
  end

  logic       upd_valid_q;
  phase_idx_t upd_phase_q;
  icur_t      upd_new_q;
  icur_t      upd_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q     <= '0;
      upd_valid_q <= 1'b0;
      upd_phase_q <= '0;
      upd_new_q   <= '0;
      upd_old_q   <= '0;
    end else begin
      table_q     <= table_d;
      upd_valid_q <= cal_keep;
      if (cal_keep) begin
        upd_phase_q <= cal_phase_q;
        upd_new_q   <= cal_current;
        upd_old_q   <= icur_t'(table_q[cal_phase_q]);
      end
    end
  end

  assign is_o.valid   = upd_valid_q;
  assign is_o.phase   = upd_phase_q;
  assign is_o.current = upd_new_q;

  // RUNNING SUMS PER SHED DEPTH
  // Sum s covers the phases active at depth s. Inactive table entries are zero, so at a shed
  // every shallower sum is simply reloaded from the sum of the new depth.
  typedef logic signed [ITOT_BITS-1:0] isum_t;

  depth_t                               upd_class;
  depth_t [PHASE_BITS:0]                sum_source;
  logic   [PHASE_BITS:0][ITOT_BITS-1:0] sum_base;
  logic   [PHASE_BITS:0][ITOT_BITS-1:0] depth_sum_d;
  logic   [PHASE_BITS:0][ITOT_BITS-1:0] depth_sum_q;
  isum_t                                i_total_now;

  assign upd_class = phase_class(int'(upd_phase_q));

  always_comb begin
    for (int unsigned s = 0; s <= PHASE_BITS; s++) begin
      sum_source[s] = (depth_t'(s) > depth_now) ? depth_t'(s) : depth_now;
      sum_base[s]   = depth_sum_q[s];
      for (int unsigned d = s + 1; d <= PHASE_BITS; d++) begin
        if (depth_t'(d) == depth_now) begin
          sum_base[s] = depth_sum_q[d];
        end
      end
      if (upd_valid_q && (upd_class >= sum_source[s])) begin
        depth_sum_d[s] = isum_t'(sum_base[s]) + isum_t'(upd_new_q) - isum_t'(upd_old_q);
      end else begin
        depth_sum_d[s] = sum_base[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_sum_q <= '0;
    end else begin
      depth_sum_q <= depth_sum_d;
    end
  end

  assign i_total_now = isum_t'(depth_sum_q[0]);
  assign i_total_o   = i_total_now;

  // CURRENT AGE
  logic [NUM_PHASES-1:0][AGE_BITS-1:0] age_d;
  logic [NUM_PHASES-1:0][AGE_BITS-1:0] age_q;  // period starts since the last sample
  logic                                istale_d;
  logic                                istale_q;

  always_comb begin
    istale_d = 1'b0;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      if (!run_i || !active_now[p]) begin
        age_d[p] = '0;
      end else if (cal_keep && (cal_phase_q == phase_idx_t'(p))) begin
        age_d[p] = '0;
      end else if (tb_i.period_start && (age_q[p] != AGE_STALE)) begin
        age_d[p] = age_q[p] + AGE_BITS'(1);
      end else begin
        age_d[p] = age_q[p];
      end
      istale_d = istale_d || (age_d[p] == AGE_STALE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q    <= '0;
      istale_q <= 1'b0;
    end else begin
      age_q    <= age_d;
      istale_q <= istale_d;
    end
  end

  assign istale_o = istale_q;

  // CURRENT AVERAGE SHIFT
  // The register file also gives the shift of the next cycle, so the shift is registered here
  // and does not come from the register file in the cycle of an update. The reset value is
  // never seen in a result, because every average input is zero in the first cycle after reset.
  logic [3:0] i_avg_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i_avg_shift_q <= '0;
    end else begin
      i_avg_shift_q <= cfg_i.i_avg_shift_next;
    end
  end

  // PER-PHASE SHIFT SELECT
  // The per-phase shifter has its own one-hot copies of the two halves of the shift, so that its
  // selects do not share a driver with the total shifter and the register read. They are all
  // zero in the first cycle after reset, which is never seen, for the reason above.
  logic [3:0] shift_coarse_q;  // one-hot, shift / 4
  logic [3:0] shift_fine_q;  // one-hot, shift % 4

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_coarse_q <= '0;
      shift_fine_q   <= '0;
    end else begin
      shift_coarse_q <= 4'b0001 << cfg_i.i_avg_shift_next[3:2];
      shift_fine_q   <= 4'b0001 << cfg_i.i_avg_shift_next[1:0];
    end
  end

  // AVERAGES
  v_acc_t v_avg_d;
  v_acc_t v_avg_q;
  t_acc_t i_total_avg_d;
  t_acc_t i_total_avg_q;
  avg_wide_t v_scaled;  // input << 15
  v_diff_t v_diff;
  v_acc_t v_shifted_d;
  v_acc_t v_shifted_q;
  avg_wide_t t_scaled;
  t_diff_t t_diff;
  t_acc_t t_shifted_d;
  t_acc_t t_shifted_q;
  avg_wide_t phase_avg_scaled;
  i_diff_t phase_avg_diff;
  i_diff_t phase_avg_coarse;  // shifted by a multiple of 4
  i_acc_t phase_avg_delta;
  logic [STEP_LOW_BITS:0] phase_avg_low;
  logic [STEP_HIGH_BITS-1:0] phase_avg_high;
  logic [STEP_HIGH_BITS-1:0] phase_avg_high_borrow;
  i_acc_t phase_avg_step;
  logic [NUM_PHASES-1:0][I_ACC_BITS-1:0] phase_avg_d;
  logic [NUM_PHASES-1:0][I_ACC_BITS-1:0] phase_avg_q;
  logic [NUM_PHASES-1:0][I_ACC_BITS-1:0] phase_avg_view;  // entries with the pending write
  i_acc_t phase_avg_old_q;  // entry of the sample in cal stage, or the bypassed update
  i_acc_t phase_avg_last_q;  // last computed update
  logic phase_avg_bypass;
  logic pending_valid_q;
  phase_idx_t pending_phase_q;

  // acc - (acc >>> k) + (x << (15 - k)) is computed as acc - ((acc - (x << 15)) >>> k). The two
  // are equal because x << 15 is a multiple of 2^k, and the second form puts a single shifter
  // and a single subtraction after the shift amount. The difference is one bit wider than the
  // accumulator, so it is exact, and the final truncation drops no significant bit.
  // The final subtraction is split after its lower part, and the upper part is formed for both
  // borrows, so the carry chain behind the shifter ends at the split. A back-to-back sample of
  // the same phase takes the result in the next cycle, so the step cannot be pipelined.
  always_comb begin
    // Voltage and total averages
    v_scaled = avg_wide_t'(vrail_q) <<< AVG_FRAC_BITS;
    v_diff = v_diff_t'(avg_wide_t'(v_avg_q) - v_scaled);
    v_shifted_d = v_acc_t'(v_diff >>> cfg_i.v_avg_shift);
    v_avg_d = v_avg_q - v_shifted_q;

    t_scaled = avg_wide_t'(i_total_now) <<< AVG_FRAC_BITS;
    t_diff = t_diff_t'(avg_wide_t'(i_total_avg_q) - t_scaled);
    t_shifted_d = t_acc_t'(t_diff >>> i_avg_shift_q);
    i_total_avg_d = i_total_avg_q - t_shifted_q;
  end

  always_comb begin
    // Per-phase averages
    phase_avg_scaled = avg_wide_t'(upd_new_q) <<< AVG_FRAC_BITS;
    phase_avg_diff   = i_diff_t'(avg_wide_t'(phase_avg_old_q) - phase_avg_scaled);
    phase_avg_coarse = '0;
    phase_avg_delta  = '0;
    for (int unsigned j = 0; j < 4; j++) begin
      if (shift_coarse_q[j]) phase_avg_coarse = phase_avg_coarse | (phase_avg_diff >>> (4 * j));
    end
    for (int unsigned j = 0; j < 4; j++) begin
      if (shift_fine_q[j]) phase_avg_delta = phase_avg_delta | i_acc_t'(phase_avg_coarse >>> j);
    end
    phase_avg_low = {1'b0, phase_avg_old_q[STEP_LOW_BITS-1:0]}
        - {1'b0, phase_avg_delta[STEP_LOW_BITS-1:0]};
    phase_avg_high = phase_avg_old_q[I_ACC_BITS-1:STEP_LOW_BITS]
        - phase_avg_delta[I_ACC_BITS-1:STEP_LOW_BITS];
    phase_avg_high_borrow = phase_avg_old_q[I_ACC_BITS-1:STEP_LOW_BITS]
        + ~phase_avg_delta[I_ACC_BITS-1:STEP_LOW_BITS];
    phase_avg_step = {
      phase_avg_low[STEP_LOW_BITS] ? phase_avg_high_borrow : phase_avg_high,
      phase_avg_low[STEP_LOW_BITS-1:0]
    };
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      if (pending_valid_q && (pending_phase_q == phase_idx_t'(p))) begin
        phase_avg_view[p] = phase_avg_last_q;
      end else begin
        phase_avg_view[p] = phase_avg_q[p];
      end

      if (!active_now[p]) begin
        phase_avg_d[p] = '0;
      end else begin
        phase_avg_d[p] = phase_avg_view[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_avg_q       <= '0;
      i_total_avg_q <= '0;
      phase_avg_q   <= '0;
    end else begin
      v_avg_q       <= v_avg_d;
      i_total_avg_q <= i_total_avg_d;
      phase_avg_q   <= phase_avg_d;
    end
  end

  // VOLTAGE AND TOTAL AVERAGE PIPELINE
  // Both averages register the shifted difference at the update edge and subtract it at the
  // next one. The accumulators cannot change between the two edges, since voltage updates are
  // a slot apart and total updates come once a slot. In every other cycle the register holds
  // zero, so the subtraction needs no update select behind its carry chain.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_shifted_q <= '0;
      t_shifted_q <= '0;
    end else begin
      v_shifted_q <= vloop_valid_q ? v_shifted_d : '0;
      t_shifted_q <= tb_i.slot_start ? t_shifted_d : '0;
    end
  end

  // PER-PHASE AVERAGE READ AND WRITE
  // The entry is read one stage early, from the phase in the calibration stage, and the update
  // is written one cycle late, from a register, to keep the 16-way select and the 16-way write
  // off the update path. Until the write, the view of the entries carries the pending value,
  // so reads and telemetry see the update at the edge given in the notes. A sample of the phase
  // updated at the same edge takes the new value from the bypass. The bypass selects ahead of
  // the register, which keeps the select and its fanout out of the update path.
  assign phase_avg_bypass = upd_valid_q && (upd_phase_q == cal_phase_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_avg_old_q  <= '0;
      phase_avg_last_q <= '0;
      pending_valid_q  <= 1'b0;
      pending_phase_q  <= '0;
    end else begin
      phase_avg_old_q  <= phase_avg_bypass ? phase_avg_step : i_acc_t'(phase_avg_view[cal_phase_q]);
      phase_avg_last_q <= phase_avg_step;
      pending_valid_q  <= upd_valid_q && active_now[upd_phase_q];
      pending_phase_q  <= upd_phase_q;
    end
  end

  // TELEMETRY
  always_comb begin
    tlm_o.v_avg = v_avg_q[AVG_FRAC_BITS+:VRAIL_BITS];
    tlm_o.i_total = i_total_now;
    tlm_o.i_total_avg = i_total_avg_q[AVG_FRAC_BITS+:ITOT_BITS];
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      tlm_o.i_phase_avg[p] = phase_avg_view[p][AVG_FRAC_BITS+:ICAL_BITS];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic  inactive_clear;
  logic  shed_drops_current;
  isum_t table_sum;
  isum_t pending_delta;

  always_comb begin
    inactive_clear = 1'b1;
    shed_drops_current = 1'b0;
    table_sum = '0;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      inactive_clear = inactive_clear && (active_now[p] || (table_d[p] == '0));
      shed_drops_current = shed_drops_current || (!active_now[p] && (table_q[p] != '0));
      table_sum = table_sum + isum_t'(icur_t'(table_q[p]));
    end
    pending_delta = upd_valid_q ? isum_t'(upd_new_q) - isum_t'(upd_old_q) : '0;
  end
`endif

  `HM_ASSERT(nph_in_range, nph_i <= nph_t'(PHASE_BITS))
  // The sampled reset skips the cycle after the release, which holds the reset value.
  `HM_ASSERT_NEXT(shift_taken_ahead, rst_ni, i_avg_shift_q == cfg_i.i_avg_shift)
  `HM_ASSERT(slot_start_at_cycle_zero, tb_i.slot_start == (tb_i.cycle == '0))
  `HM_ASSERT(period_start_at_slot_zero, tb_i.period_start == (tb_i.slot_start && tb_i.slot == '0))
  `HM_ASSERT(window_start_on_slot, !tb_i.window_start || tb_i.slot_start)
  `HM_ASSERT(last_window_is_window, !tb_i.last_window_start || tb_i.window_start)
  `HM_ASSERT(total_matches_table, table_sum == i_total_now + pending_delta)
  `HM_ASSERT(shed_entries_cleared, inactive_clear)
  `HM_ASSERT(early_is_valid, !vs_early_q || vs_valid_q)
  `HM_ASSERT(loop_sample_not_early, !vloop_valid_q || (vs_valid_q && !vs_early_q))
  `HM_ASSERT_NEXT(loop_samples_spaced, vloop_valid_q, !vloop_valid_q [* (SLOT_CYCLES - 1)])
  `HM_ASSERT_NEXT(vmiss_needs_run, !run_i, !vmiss_q && !istale_q)
  `HM_ASSERT(phase_avg_read_current,
             !upd_valid_q || (phase_avg_old_q == i_acc_t'(phase_avg_view[upd_phase_q])))
  `HM_ASSERT_NEXT(inactive_sample_ignored, cal_valid_q && !active_now[cal_phase_q], !upd_valid_q)

  `HM_COVER(cover_early_sample, vs_early_q)
  `HM_COVER(cover_full_scale, vs_full_q && vloop_valid_q)
  `HM_COVER(cover_shed_with_current, shed_drops_current)
  `HM_COVER(cover_vmiss, vmiss_q)
  `HM_COVER(cover_istale, istale_q)

endmodule
