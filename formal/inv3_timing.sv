// Invariant 3 on the modulator chain: minimum on-time, minimum off-time and maximum on-time.
module inv3_timing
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
  localparam int unsigned OFF_BITS = SLOT_BITS + 1;
  localparam int unsigned FINE_ON_BITS = ON_BITS + FINE_BITS;

  typedef logic [ON_BITS-1:0] on_count_t;
  typedef logic [OFF_BITS-1:0] off_count_t;
  typedef logic [FINE_BITS-1:0] fine_t;
  typedef logic [FINE_ON_BITS-1:0] fine_on_t;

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

  timebase_t   tb;
  phase_mask_t pwm;
  mod_cfg_t    cfg_q;
  logic        run_q;
  logic        boost_q;
  logic        fine_strobe;
  phase_idx_t  fine_phase;
  fine_t       fine_code;

  assign tb          = u_env.tb;
  assign pwm         = u_env.pwm;
  assign cfg_q       = u_env.cfg_q;
  assign run_q       = u_env.run_q;
  assign boost_q     = u_env.boost_q;
  assign fine_strobe = u_env.fine_strobe;
  assign fine_phase  = u_env.fine_phase;
  assign fine_code   = u_env.fine_code;

  // PHASE HISTORY
  // Cycles high and low up to the previous cycle, and the fine code that retards the next or
  // the last fall. A strobe goes out in the cycle of its fall or, for a fall committed at a
  // window end, one cycle before it.
  on_count_t   [NUM_PHASES-1:0] on_cycles_q;
  off_count_t  [NUM_PHASES-1:0] off_cycles_q;
  fine_t       [NUM_PHASES-1:0] code_pending_q;
  phase_mask_t                  fine_fall_q;
  phase_mask_t                  pwm_q;
  fine_t       [NUM_PHASES-1:0] code_now;
  phase_mask_t                  rise;
  phase_mask_t                  fall;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      code_now[p] = code_pending_q[p];
      if (fine_strobe && fine_phase == phase_idx_t'(p)) begin
        code_now[p] = fine_code;
      end
      rise[p] = !pwm_q[p] && pwm[p];
      fall[p] = pwm_q[p] && !pwm[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_cycles_q    <= '0;
      off_cycles_q   <= '1;
      code_pending_q <= '0;
      fine_fall_q    <= '0;
      pwm_q          <= '0;
    end else begin
      pwm_q <= pwm;
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        if (pwm[p]) begin
          off_cycles_q[p] <= '0;
          if (on_cycles_q[p] != '1) begin
            on_cycles_q[p] <= on_cycles_q[p] + 1'b1;
          end
        end else begin
          on_cycles_q[p] <= '0;
          if (off_cycles_q[p] != '1) begin
            off_cycles_q[p] <= off_cycles_q[p] + 1'b1;
          end
        end
        if (fall[p]) begin
          fine_fall_q[p] <= code_now[p] != '0;
          code_pending_q[p] <= '0;
        end else begin
          code_pending_q[p] <= code_now[p];
        end
      end
    end
  end

  // INVARIANT 3
  // Limits are those of the decision cycle, one cycle before pwm. Falls of a phase leaving the
  // active set and falls while run is low are protection or shedding, not modulator falls.
  phase_mask_t active_now;
  logic        limits_ok;

  assign active_now = active_mask(cfg_i.nph);

  always_comb begin
    limits_ok = 1'b1;
    if (steady) begin
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        if (rise[p]) begin
          limits_ok &= off_cycles_q[p] >=
              off_count_t'(cfg_q.min_off) + off_count_t'(fine_fall_q[p]);
        end
        if (fall[p] && run_q && active_now[p] && on_cycles_q[p] < on_count_t'(cfg_q.max_on)) begin
          limits_ok &= on_cycles_q[p] >= on_count_t'(cfg_q.min_on);
        end
        if (pwm[p] && cfg_q.max_on != max_on_t'(PERIOD_CYCLES)) begin
          limits_ok &= on_cycles_q[p] < on_count_t'(cfg_q.max_on);
        end
        if (fall[p] && code_now[p] != '0 && cfg_q.max_on != max_on_t'(PERIOD_CYCLES) &&
            on_cycles_q[p] <= on_count_t'(cfg_q.max_on)) begin
          limits_ok &= (fine_on_t'(on_cycles_q[p]) << FINE_BITS) + fine_on_t'(code_now[p]) <=
              (fine_on_t'(cfg_q.max_on) << FINE_BITS);
        end
      end
    end
  end

  // HELPERS
  // Lemmas for the engine: the history above against the timers of hm_mpm, the commit and tail
  // registers of hm_lsb against those of hm_mpm, and each fine code against the on-time at its
  // fall. They are asserted with the invariant as one property, because PDR takes a property
  // as its induction hypothesis, so every lemma then serves the limits.
  localparam int unsigned OFF_MAX = (1 << SLOT_BITS) - 1;

  logic       helpers_ok;
  max_on_t    tail_on;
  phase_idx_t tail_phase;
  logic       max_on_set;

  assign tail_phase = u_env.u_lsb.tail_phase_q;
  assign tail_on = u_env.u_mpm.on_q[tail_phase] + u_env.u_lsb.tail_left_q;
  assign max_on_set = cfg_i.max_on != max_on_t'(PERIOD_CYCLES);

  always_comb begin
    helpers_ok = 1'b1;
    if (steady) begin
      // edge phase timer and commits
      helpers_ok &= u_env.u_mpm.des_on_q == u_env.u_mpm.on_q[u_env.u_mpm.edge_phase];
      helpers_ok &= u_env.u_mpm.commit_q == (u_env.u_mpm.commit_mask_q != '0);
      helpers_ok &= (u_env.u_mpm.commit_mask_q & (u_env.u_mpm.commit_mask_q - 1'b1)) == '0;
      helpers_ok &= !u_env.u_mpm.commit_fine_q || u_env.u_mpm.commit_q;
      helpers_ok &= u_env.u_lsb.committed_q == u_env.u_mpm.commit_q;
      helpers_ok &= !u_env.u_lsb.committed_q ||
          u_env.u_mpm.commit_mask_q == (phase_mask_t'(1) << u_env.u_lsb.committed_phase_q);

      // pending tail
      if (u_env.u_lsb.tail_valid_q) begin
        helpers_ok &= u_env.u_lsb.tail_left_q != '0;
        helpers_ok &= !run_i || !u_env.u_lsb.at_top || pwm[tail_phase];
        helpers_ok &= u_env.u_lsb.tail_code_q == '0 || !max_on_set || tail_on < cfg_i.max_on;
      end

      // timers and fine codes of every phase
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        helpers_ok &= u_env.u_mpm.on_q[p] == ((on_cycles_q[p] == '1) ?
            max_on_t'(on_cycles_q[p]) : max_on_t'(on_cycles_q[p]) + 1'b1);
        if (pwm_q[p]) begin
          helpers_ok &= u_env.u_mpm.off_q[p] == '0;
        end else begin
          helpers_ok &= off_cycles_q[p] >= off_count_t'(fine_fall_q[p]);
          helpers_ok &= int'(u_env.u_mpm.off_q[p]) ==
              ((int'(off_cycles_q[p]) - int'(fine_fall_q[p]) > OFF_MAX) ? OFF_MAX :
               int'(off_cycles_q[p]) - int'(fine_fall_q[p]));
        end
        helpers_ok &= u_env.u_mpm.off_delay_q[p] == (fall[p] && code_now[p] != '0);
        helpers_ok &= code_pending_q[p] == '0 || fall[p];
        if (u_env.u_mpm.commit_mask_q[p] && run_i) begin
          helpers_ok &= u_env.u_mpm.on_q[p] >= max_on_t'(cfg_i.min_on) ||
              (max_on_set && u_env.u_mpm.on_q[p] >= cfg_i.max_on);
        end
        if (code_now[p] != '0 && cfg_q.max_on != max_on_t'(PERIOD_CYCLES) && fall[p]) begin
          helpers_ok &= on_cycles_q[p] < on_count_t'(cfg_q.max_on);
        end
        if (code_pending_q[p] != '0 && cfg_q.max_on != max_on_t'(PERIOD_CYCLES)) begin
          helpers_ok &= on_cycles_q[p] < on_count_t'(cfg_q.max_on);
        end
        if (fine_strobe && fine_phase == phase_idx_t'(p)) begin
          helpers_ok &= fall[p] ||
              (pwm[p] && u_env.u_mpm.commit_mask_q[p] && u_env.u_mpm.commit_fine_q);
        end
      end
    end
  end

  always_comb begin
    assert (limits_ok && helpers_ok);
  end

  // REACHABILITY
  always_comb begin
    if (steady) begin
      cover (rise != '0 && fine_fall_q != '0 && cfg_q.min_off != '0);
      cover (fall != '0 && run_q && cfg_q.min_on == min_time_t'(SLOT_CYCLES - 1));
      cover (fall != '0 && run_q && code_now != '0 && !boost_q);
      cover (tb.period_start && cfg_i.min_off != cfg_q.min_off && pwm != '0);
      cover (tb.period_start && cfg_i.nph < cfg_q.nph && (pwm_q & ~active_now) != '0);
      cover (boost_q && !boost_i && run_i && pwm != '0);
    end
  end

endmodule
