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

  assign active_now = active_mask(cfg_i.nph);

  always_comb begin
    if (steady) begin
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        if (rise[p]) begin
          assert (off_cycles_q[p] >= off_count_t'(cfg_q.min_off) + off_count_t'(fine_fall_q[p]));
        end
        if (fall[p] && run_q && active_now[p] && on_cycles_q[p] < on_count_t'(cfg_q.max_on)) begin
          assert (on_cycles_q[p] >= on_count_t'(cfg_q.min_on));
        end
        if (pwm[p] && cfg_q.max_on != max_on_t'(PERIOD_CYCLES)) begin
          assert (on_cycles_q[p] < on_count_t'(cfg_q.max_on));
        end
        if (fall[p] && code_now[p] != '0 && cfg_q.max_on != max_on_t'(PERIOD_CYCLES) &&
            on_cycles_q[p] <= on_count_t'(cfg_q.max_on)) begin
          assert ((fine_on_t'(on_cycles_q[p]) << FINE_BITS) + fine_on_t'(code_now[p]) <=
                  (fine_on_t'(cfg_q.max_on) << FINE_BITS));
        end
      end
    end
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
