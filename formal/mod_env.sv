// Formal environment of the modulator chain: hm_sdq, hm_lsb and hm_mpm with legal inputs.
module mod_env
  import hm_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        run_i,
    input  mod_cfg_t                                    cfg_i,
    input  logic                                        boost_i,
    input  logic                                        duty_valid_i,
    input  comp_duty_t                                  duty_i,
    input  logic        [NUM_PHASES-1:0][TRIM_BITS-1:0] trim_i,
    input  phase_mask_t                                 hold_i,
    output logic                                        steady_o
);

  localparam int unsigned BOOST_BITS = SLOT_BITS + 1;

  // MODULATOR CHAIN
  duty_t                         cmd_duty;
  carry_t                        cmd_served;
  carry_slot_t                   cmd_slot;
  logic                          report_valid;
  carry_slot_t                   report_slot;
  carry_t                        report_served;
  carry_t                        report_adjust;
  timebase_t                     tb;
  logic        [  SLOT_BITS-1:0] cycle;
  phase_idx_t                    des_phase;
  phase_idx_t                    des_phase_ahead;
  phase_mask_t                   des_select_ahead;
  phase_idx_t                    des_phase_early;
  nph_t                          nph_next;
  nph_t                          nph_ahead;
  logic                          des_high;
  max_on_t                       des_on;
  logic                          des_at_min_on;
  logic                          des_at_max_on;
  logic                          des_can_rise;
  logic        [    SLOT_BITS:0] des_rem;
  logic                          window_start_next;
  logic                          window_last_next;
  logic                          rise_block;
  logic                          edge_head_next;
  logic        [ PHASE_BITS-1:0] k_next;
  logic                          des_rise;
  logic                          des_fall;
  logic                          des_drop;
  logic                          des_fine;
  logic                          des_commit;
  logic                          des_commit_fine;
  phase_idx_t                    des_commit_phase;
  logic                          tail_hold;
  phase_idx_t                    tail_phase;
  logic        [ PHASE_BITS-1:0] k_lsb;
  logic                          none_lsb;
  logic        [PERIOD_BITS-1:0] lsb_cycles;
  phase_idx_t                    head_phase;
  logic                          head_ok;
  logic                          crowd;
  logic                          short;
  duty_t                         duty_lsb;
  logic                          clip;
  logic                          runt;
  logic                          fine_strobe;
  phase_idx_t                    fine_phase;
  logic        [  FINE_BITS-1:0] fine_code;
  phase_mask_t                   pwm;
  phase_mask_t                   active;
  mod_evt_t                      evt;

  hm_sdq u_sdq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (run_i),
      .cfg_i          (cfg_i),
      .tb_i           (tb),
      .duty_valid_i   (duty_valid_i),
      .duty_i         (duty_i),
      .des_phase_i    (des_phase_early),
      .report_valid_i (report_valid),
      .report_slot_i  (report_slot),
      .report_served_i(report_served),
      .report_adjust_i(report_adjust),
      .cmd_duty_o     (cmd_duty),
      .cmd_served_o   (cmd_served),
      .cmd_slot_o     (cmd_slot)
  );

  hm_lsb u_lsb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .run_i              (run_i),
      .cfg_i              (cfg_i),
      .tb_i               (tb),
      .cmd_duty_i         (cmd_duty),
      .cmd_served_i       (cmd_served),
      .cmd_slot_i         (cmd_slot),
      .trim_i             (trim_i),
      .hold_i             (hold_i),
      .boost_i            (boost_i),
      .des_phase_i        (des_phase),
      .des_phase_ahead_i  (des_phase_ahead),
      .des_select_ahead_i (des_select_ahead),
      .nph_next_i         (nph_next),
      .nph_ahead_i        (nph_ahead),
      .des_high_i         (des_high),
      .des_on_i           (des_on),
      .des_at_min_on_i    (des_at_min_on),
      .des_at_max_on_i    (des_at_max_on),
      .des_can_rise_i     (des_can_rise),
      .des_rem_i          (des_rem),
      .window_start_next_i(window_start_next),
      .window_last_next_i (window_last_next),
      .rise_block_i       (rise_block),
      .head_ok_i          (head_ok),
      .crowd_i            (crowd),
      .short_i            (short),
      .cycle_o            (cycle),
      .edge_head_next_o   (edge_head_next),
      .k_next_o           (k_next),
      .des_rise_o         (des_rise),
      .des_fall_o         (des_fall),
      .des_drop_o         (des_drop),
      .des_fine_o         (des_fine),
      .des_commit_o       (des_commit),
      .des_commit_fine_o  (des_commit_fine),
      .des_commit_phase_o (des_commit_phase),
      .tail_hold_o        (tail_hold),
      .tail_phase_o       (tail_phase),
      .k_o                (k_lsb),
      .none_o             (none_lsb),
      .lsb_cycles_o       (lsb_cycles),
      .head_phase_o       (head_phase),
      .duty_o             (duty_lsb),
      .clip_o             (clip),
      .runt_o             (runt),
      .fine_strobe_o      (fine_strobe),
      .fine_phase_o       (fine_phase),
      .fine_code_o        (fine_code),
      .report_valid_o     (report_valid),
      .report_slot_o      (report_slot),
      .report_served_o    (report_served),
      .report_adjust_o    (report_adjust)
  );

  hm_mpm u_mpm (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .run_i              (run_i),
      .cfg_i              (cfg_i),
      .boost_i            (boost_i),
      .cycle_i            (cycle),
      .edge_head_next_i   (edge_head_next),
      .k_next_i           (k_next),
      .des_rise_i         (des_rise),
      .des_fall_i         (des_fall),
      .des_drop_i         (des_drop),
      .des_fine_i         (des_fine),
      .des_commit_i       (des_commit),
      .des_commit_fine_i  (des_commit_fine),
      .des_commit_phase_i (des_commit_phase),
      .tail_hold_i        (tail_hold),
      .tail_phase_i       (tail_phase),
      .k_i                (k_lsb),
      .duty_i             (duty_lsb),
      .clip_i             (clip),
      .runt_i             (runt),
      .none_i             (none_lsb),
      .lsb_cycles_i       (lsb_cycles),
      .head_phase_i       (head_phase),
      .tb_o               (tb),
      .des_phase_o        (des_phase),
      .des_phase_ahead_o  (des_phase_ahead),
      .des_select_ahead_o (des_select_ahead),
      .des_phase_early_o  (des_phase_early),
      .nph_next_o         (nph_next),
      .nph_ahead_o        (nph_ahead),
      .des_high_o         (des_high),
      .des_on_o           (des_on),
      .des_at_min_on_o    (des_at_min_on),
      .des_at_max_on_o    (des_at_max_on),
      .des_can_rise_o     (des_can_rise),
      .des_rem_o          (des_rem),
      .window_start_next_o(window_start_next),
      .window_last_next_o (window_last_next),
      .rise_block_o       (rise_block),
      .head_ok_o          (head_ok),
      .crowd_o            (crowd),
      .short_o            (short),
      .pwm_o              (pwm),
      .active_o           (active),
      .evt_o              (evt)
  );

  // START IN RESET
  // The proof starts from any state, so the first step is held in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // PREVIOUS CYCLE
  logic     rst_q;
  logic     run_q;
  logic     boost_q;
  mod_cfg_t cfg_q;

  always_ff @(posedge clk_i) begin
    rst_q   <= rst_ni;
    run_q   <= run_i;
    boost_q <= boost_i;
    cfg_q   <= cfg_i;
  end

  // CONFIGURATION
  // Limits over their full range, the duty limit as the register file derives it, the set in
  // force copied only at a period start from an apply armed since the last window start, and
  // the limits given a cycle ahead equal to those of the next cycle.
  function automatic comp_duty_t duty_limit_of(max_on_t max_on, min_time_t min_off);
    int unsigned cycles;
    int unsigned fine;
    cycles = PERIOD_CYCLES - int'(min_off);
    if (int'(max_on) < cycles) begin
      cycles = int'(max_on);
    end
    fine = cycles * FINE_STEPS;
    if (fine > DUTY_MAX) begin
      fine = DUTY_MAX;
    end
    return comp_duty_t'(fine << DUTY_FRAC_BITS);
  endfunction

  logic cfg_steady;
  logic in_force_same;

  assign cfg_steady = started_q && rst_ni && rst_q;
  assign in_force_same = cfg_i.nph == cfg_q.nph && cfg_i.min_on == cfg_q.min_on &&
      cfg_i.min_off == cfg_q.min_off && cfg_i.max_on == cfg_q.max_on &&
      cfg_i.duty_limit == cfg_q.duty_limit;

  always_comb begin
    assume (int'(cfg_i.nph) <= PHASE_BITS);
    assume (int'(cfg_i.nph_next) <= PHASE_BITS);
    assume (cfg_i.max_on >= max_on_t'(1));
    assume (cfg_i.max_on <= max_on_t'(PERIOD_CYCLES));
    assume (cfg_i.duty_limit == duty_limit_of(cfg_i.max_on, cfg_i.min_off));
    assume (cfg_i.apply_armed || cfg_i.nph_next == cfg_i.nph);
    if (started_q && !rst_q) begin
      assume (!cfg_i.apply_armed);
    end
    if (cfg_steady) begin
      assume (cfg_q.min_on_ahead == cfg_i.min_on);
      assume (cfg_q.min_off_ahead == cfg_i.min_off);
      assume (cfg_q.max_on_ahead == cfg_i.max_on);
      if (!tb.period_start || !cfg_q.apply_armed) begin
        assume (in_force_same);
      end
      if (tb.period_start && cfg_q.apply_armed) begin
        assume (cfg_i.nph == cfg_q.nph_next);
      end
      if (cfg_i.apply_armed && !cfg_q.apply_armed) begin
        assume (tb.last_window_start);
      end
      if (cfg_q.apply_armed && !tb.period_start) begin
        assume (cfg_i.apply_armed && cfg_i.nph_next == cfg_q.nph_next);
      end
      if (cfg_q.apply_armed && tb.period_start && !tb.last_window_start) begin
        assume (!cfg_i.apply_armed);
      end
    end
  end

  // COMPENSATOR
  // Boost starts only while running and lasts at least one slot unless run falls. A duty is
  // issued only while running and never above the duty limit.
  logic [BOOST_BITS-1:0] boost_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boost_cycles_q <= '0;
    end else if (!boost_i) begin
      boost_cycles_q <= '0;
    end else if (boost_cycles_q != '1) begin
      boost_cycles_q <= boost_cycles_q + 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      if (!rst_q || !run_q) begin
        assume (!boost_i && !duty_valid_i);
      end
      if (boost_q && !boost_i && run_q) begin
        assume (boost_cycles_q >= BOOST_BITS'(SLOT_CYCLES));
      end
      if (duty_valid_i) begin
        assume (duty_i <= cfg_q.duty_limit);
      end
    end
  end

  // TRIMS
  // Clamped by the balance integrator to a 6-bit limit.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      assume ($signed(trim_i[p]) >= -trim_t'(2 ** (TRIM_BITS - 1) - 1));
    end
  end

  assign steady_o = cfg_steady;

  logic unused_outputs;
  assign unused_outputs = ^{active, evt, des_fine, runt};

endmodule
