// Protection, fault latch, pin register and current balance.
module hm_prot
  import hm_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  timebase_t                                   tb_i,
    input  prot_cfg_t                                   cfg_i,
    input  mod_cfg_t                                    mod_cfg_i,
    input  logic                                        enable_i,
    input  phase_mask_t                                 active_i,
    input  phase_mask_t                                 pwm_i,
    input  logic                                        boost_i,
    input  vsample_t                                    vs_i,
    input  isample_t                                    is_i,
    input  itot_t                                       i_total_i,
    input  logic                                        vmiss_i,
    input  logic                                        istale_i,
    input  phase_mask_t                                 stage_fault_i,
    output phase_mask_t                                 phase_pwm_o,
    output phase_mask_t                                 phase_en_o,
    output phase_mask_t                                 hold_o,
    output logic        [NUM_PHASES-1:0][TRIM_BITS-1:0] trim_o,
    output logic                                        run_o,
    output prot_sts_t                                   sts_o
);

  `include "hm_assert.svh"

  localparam int unsigned OC_COUNT_BITS = 8;
  typedef logic [OC_COUNT_BITS-1:0] oc_count_t;

  // STAGE FAULT SYNCHRONIZER
  phase_mask_t stage_sync;

  hm_sync #(
      .WIDTH(NUM_PHASES)
  ) u_stage_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (stage_fault_i),
      .q_o   (stage_sync)
  );

  // VOLTAGE LIMITS
  // The last sample is kept so that OV and UV stay live between samples.
  vrail_t v_held_q;
  logic   v_seen_q;
  vrail_t v_now;
  logic   v_seen_now;
  logic   ov_live;
  logic   uv_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_held_q <= '0;
      v_seen_q <= 1'b0;
    end else if (vs_i.valid) begin
      v_held_q <= vs_i.v;
      v_seen_q <= 1'b1;
    end
  end

  assign v_now = vs_i.valid ? vs_i.v : v_held_q;
  assign v_seen_now = vs_i.valid || v_seen_q;
  assign ov_live = v_seen_now && (v_now > vrail_t'(cfg_i.ov_thr));
  assign uv_live = v_seen_now && (v_now < vrail_t'(cfg_i.uv_thr));

  // OVERCURRENT TRUNCATION
  logic        run;
  logic        is_over;
  phase_mask_t over;
  phase_mask_t cut_q;
  phase_mask_t cut_d;
  phase_mask_t suppress_q;
  phase_mask_t suppress_d;
  phase_mask_t running;
  logic        oc_trunc_d;
  logic        oc_trunc_q;

  assign is_over = is_i.valid && (is_i.current > icur_t'(cfg_i.oc_thr));
  assign running = {NUM_PHASES{run}} & active_i;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      over[p] = running[p] && is_over && (is_i.phase == PHASE_BITS'(p));
    end
  end

  assign cut_d = running & pwm_i & (cut_q | suppress_q | over);
  assign suppress_d = running & ~pwm_i & (suppress_q | over);
  assign oc_trunc_d = |(over & ~cut_q & ~suppress_q);

  // OVERCURRENT PERIOD COUNT
  oc_count_t   oc_count_q [NUM_PHASES];
  oc_count_t   oc_count_d [NUM_PHASES];
  phase_mask_t oc_seen_q;
  phase_mask_t oc_seen_d;
  oc_count_t   oc_periods;
  phase_mask_t oc_reached;

  assign oc_periods = (cfg_i.oc_periods == '0) ? oc_count_t'(1) : cfg_i.oc_periods;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      oc_reached[p] = oc_count_q[p] >= oc_periods;
      oc_count_d[p] = oc_count_q[p];
      oc_seen_d[p]  = oc_seen_q[p];
      if (!running[p]) begin
        oc_count_d[p] = '0;
        oc_seen_d[p]  = 1'b0;
      end else if (tb_i.period_start) begin
        oc_seen_d[p] = over[p];
        if (!oc_seen_q[p]) begin
          oc_count_d[p] = oc_count_t'(over[p]);
        end else if (over[p] && (oc_count_q[p] != '1)) begin
          oc_count_d[p] = oc_count_q[p] + 1'b1;
        end
      end else if (over[p] && !oc_seen_q[p]) begin
        oc_seen_d[p] = 1'b1;
        if (oc_count_q[p] != '1) begin
          oc_count_d[p] = oc_count_q[p] + 1'b1;
        end
      end
    end
  end

  // FAULT SOURCES AND LATCH
  fault_vec_t  raw;
  fault_vec_t  latch_q;
  fault_vec_t  latch_d;
  fault_vec_t  in_force;
  phase_mask_t stage_latch_q;
  phase_mask_t oc_latch_q;
  logic        fault_now;
  logic        tristate_now;
  logic        fault_latched;

  always_comb begin
    raw             = '0;
    raw[FLT_OV]     = ov_live;
    raw[FLT_UV]     = uv_live;
    raw[FLT_OC]     = |oc_reached;
    raw[FLT_STAGE]  = |stage_sync;
    raw[FLT_VMISS]  = vmiss_i;
    raw[FLT_ISTALE] = istale_i;
  end

  assign latch_d = cfg_i.fault_en & (raw | (latch_q & ~cfg_i.fault_clear));
  assign in_force = cfg_i.fault_en & (raw | latch_q);
  assign fault_now = |in_force;
  assign tristate_now = |(in_force & cfg_i.fault_act);
  assign fault_latched = |(cfg_i.fault_en & latch_q);
  assign run = enable_i && !fault_latched;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_q       <= '0;
      stage_latch_q <= '0;
      oc_latch_q    <= '0;
    end else begin
      latch_q <= latch_d;
      stage_latch_q <= {NUM_PHASES{cfg_i.fault_en[FLT_STAGE]}}
          & (stage_sync | (stage_latch_q & ~{NUM_PHASES{cfg_i.fault_clear[FLT_STAGE]}}));
      oc_latch_q <= {NUM_PHASES{cfg_i.fault_en[FLT_OC]}}
          & (oc_reached | (oc_latch_q & ~{NUM_PHASES{cfg_i.fault_clear[FLT_OC]}}));
    end
  end

  // PIN REGISTER
  // The first fault cycle is tri-stated whatever the action, because a fine
  // code already loaded would retard a fall of the pwm pin by up to a cycle.
  // The hold goes out ahead of the pins. A strobe decided in this cycle reaches
  // the delay line in the next one, and a pin that falls in that same cycle
  // would leave its code loaded for a later pulse.
  phase_mask_t pwm_d;
  phase_mask_t pwm_q;
  phase_mask_t en_d;
  phase_mask_t en_q;
  phase_mask_t hold_d;
  logic        fault_pins_d;
  logic        fault_pins_q;

  assign fault_pins_d = enable_i && fault_now;

  always_comb begin
    if (!enable_i) begin
      en_d   = '0;
      pwm_d  = '0;
      hold_d = '0;
    end else if (fault_now) begin
      en_d   = (!fault_pins_q || tristate_now) ? '0 : active_i;
      pwm_d  = '0;
      hold_d = '1;
    end else begin
      en_d   = active_i;
      pwm_d  = pwm_i & active_i & ~cut_d;
      hold_d = cut_d | suppress_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwm_q        <= '0;
      en_q         <= '0;
      fault_pins_q <= 1'b0;
      cut_q        <= '0;
      suppress_q   <= '0;
      oc_seen_q    <= '0;
      oc_trunc_q   <= 1'b0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        oc_count_q[p] <= '0;
      end
    end else begin
      pwm_q        <= pwm_d;
      en_q         <= en_d;
      fault_pins_q <= fault_pins_d;
      cut_q        <= cut_d;
      suppress_q   <= suppress_d;
      oc_seen_q    <= oc_seen_d;
      oc_trunc_q   <= oc_trunc_d;
      for (int p = 0; p < NUM_PHASES; p++) begin
        oc_count_q[p] <= oc_count_d[p];
      end
    end
  end

  // CURRENT BALANCE
  logic period_last;
  logic balance_freeze;
  logic [NUM_PHASES-1:0][TRIM_ACC_BITS-1:0] trim_acc;

  assign period_last = (tb_i.slot == PHASE_BITS'(NUM_PHASES - 1))
      && (tb_i.cycle == SLOT_BITS'(SLOT_CYCLES - 1));
  assign balance_freeze = boost_i || fault_latched
      || (mod_cfg_i.apply_armed && (mod_cfg_i.nph_next != mod_cfg_i.nph));

  hm_prot_balance u_balance (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .period_last_i(period_last),
      .enable_i     (enable_i),
      .bal_en_i     (cfg_i.bal_en),
      .bal_shift_i  (cfg_i.bal_shift),
      .trim_limit_i (cfg_i.trim_limit),
      .nph_i        (mod_cfg_i.nph),
      .freeze_i     (balance_freeze),
      .active_i     (active_i),
      .is_i         (is_i),
      .i_total_i    (i_total_i),
      .trim_o       (trim_o),
      .acc_o        (trim_acc)
  );

  // OUTPUTS
  assign phase_pwm_o = pwm_q;
  assign phase_en_o = en_q;
  assign hold_o = hold_d;
  assign run_o = run;

  always_comb begin
    sts_o             = '0;
    sts_o.oc_trunc    = oc_trunc_q;
    sts_o.fault_raw   = raw;
    sts_o.fault_latch = latch_q;
    sts_o.stage_latch = stage_latch_q;
    sts_o.oc_latch    = oc_latch_q;
    sts_o.trim_acc    = trim_acc;
  end

  // UNUSED FIELDS
  logic unused_inputs;
  assign unused_inputs = ^{
      tb_i.slot_start,
      tb_i.window_start,
      tb_i.last_window_start,
      mod_cfg_i.min_on,
      mod_cfg_i.min_off,
      mod_cfg_i.max_on,
      mod_cfg_i.min_on_ahead,
      mod_cfg_i.min_off_ahead,
      mod_cfg_i.max_on_ahead,
      mod_cfg_i.duty_limit,
      vs_i.early,
      vs_i.full
  };

  // ASSERTIONS
  logic pins_safe;
  logic ov_sample;
  logic uv_sample;
  logic sense_fault;

  assign pins_safe = (phase_pwm_o & phase_en_o) == '0;
  assign ov_sample = vs_i.valid && cfg_i.fault_en[FLT_OV] && (vs_i.v > vrail_t'(cfg_i.ov_thr));
  assign uv_sample = vs_i.valid && cfg_i.fault_en[FLT_UV] && (vs_i.v < vrail_t'(cfg_i.uv_thr));
  assign sense_fault = (cfg_i.fault_en[FLT_VMISS] && vmiss_i)
      || (cfg_i.fault_en[FLT_ISTALE] && istale_i);

  // Invariant 5
  `HM_ASSERT(inv5_stage, (|stage_fault_i) ##2 cfg_i.fault_en[FLT_STAGE] |=> pins_safe)
  `HM_ASSERT_NEXT(inv5_voltage, ov_sample || uv_sample, pins_safe)
  `HM_ASSERT_NEXT(inv5_sense, sense_fault, pins_safe)
  `HM_ASSERT_NEXT(inv5_in_force, fault_now, pins_safe)
  `HM_ASSERT_NEXT(inv5_held, |(cfg_i.fault_en & sts_o.fault_latch), pins_safe)
  `HM_ASSERT(inv5_first_tristate, fault_pins_q && !$past(fault_pins_q) |-> phase_en_o == '0)
  `HM_ASSERT(latch_sticky, ($past(latch_q & cfg_i.fault_en & ~cfg_i.fault_clear) & ~latch_q) == '0)
  `HM_ASSERT(cut_pin_low, (phase_pwm_o & cut_q) == '0)
  `HM_ASSERT(suppress_pin_low, (phase_pwm_o & suppress_q) == '0)
  `HM_ASSERT(shed_tristated, (phase_en_o & ~$past(active_i)) == '0)
  `HM_ASSERT_NEXT(disabled_tristated, !enable_i, phase_en_o == '0)
  `HM_ASSERT(cut_exclusive, (cut_q & suppress_q) == '0)
  `HM_ASSERT(hold_ahead_of_pins, !enable_i || (pwm_i & active_i & ~pwm_d & ~hold_d) == '0)

  `HM_COVER(first_fault_cycle, fault_pins_d && !fault_pins_q)
  `HM_COVER(fault_action_low, fault_pins_q && phase_en_o != '0)
  `HM_COVER(oc_cut_started, |(over & pwm_i & ~cut_q))
  `HM_COVER(oc_suppress_started, |(over & ~pwm_i & ~suppress_q))
  `HM_COVER(oc_fault_reached, |oc_reached && cfg_i.fault_en[FLT_OC])
  `HM_COVER(clear_meets_source, |(cfg_i.fault_clear & latch_q & raw & cfg_i.fault_en))

endmodule
