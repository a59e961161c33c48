// Invariant 1 on the modulator chain: k or k+1 phases high for the MSB field of the command.
module inv1_count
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

  localparam int unsigned COUNT_BITS = PHASE_BITS + 1;
  localparam int unsigned ON_BITS = PERIOD_BITS + 1;
  localparam int unsigned OFF_BITS = SLOT_BITS + 1;

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [ON_BITS-1:0] on_count_t;
  typedef logic [OFF_BITS-1:0] off_count_t;
  typedef logic [FINE_BITS-1:0] fine_t;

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
  duty_t       command;
  logic        fine_strobe;
  phase_idx_t  fine_phase;
  fine_t       fine_code;

  assign tb          = u_env.tb;
  assign pwm         = u_env.pwm;
  assign cfg_q       = u_env.cfg_q;
  assign run_q       = u_env.run_q;
  assign boost_q     = u_env.boost_q;
  assign command     = u_env.evt.duty;
  assign fine_strobe = u_env.fine_strobe;
  assign fine_phase  = u_env.fine_phase;
  assign fine_code   = u_env.fine_code;

  // PHASE HISTORY
  // Cycles high and low up to the previous cycle, and whether the last fall carried a fine code.
  on_count_t   [NUM_PHASES-1:0] on_cycles_q;
  off_count_t  [NUM_PHASES-1:0] off_cycles_q;
  fine_t       [NUM_PHASES-1:0] code_pending_q;
  phase_mask_t                  fine_fall_q;
  phase_mask_t                  pwm_q;
  fine_t       [NUM_PHASES-1:0] code_now;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      code_now[p] = code_pending_q[p];
      if (fine_strobe && fine_phase == phase_idx_t'(p)) begin
        code_now[p] = fine_code;
      end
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
        if (pwm_q[p] && !pwm[p]) begin
          fine_fall_q[p] <= code_now[p] != '0;
          code_pending_q[p] <= '0;
        end else begin
          code_pending_q[p] <= code_now[p];
        end
      end
    end
  end

  // TIMING EXCEPTIONS
  // With the limits of the decision cycle, a phase must stay high while it is inside its
  // minimum on-time and below the maximum on-time, and it can be high only if it stays below the
  // maximum on-time or, when low, has been low for the minimum off-time (one cycle more after a
  // fine fall). The count cannot be k or k+1 when more than k+1 phases must stay high or fewer
  // than k can be high.
  phase_mask_t active_now;
  phase_mask_t leaving_q;
  phase_mask_t committed_q;
  phase_mask_t must_high;
  phase_mask_t can_high;
  count_t      must_count;
  count_t      can_count;
  logic        max_on_set;

  assign active_now = active_mask(cfg_i.nph);

  // In the last window before an armed shed a phase that leaves may not rise, because it falls
  // at the period start, and a fall committed in the cycle before the decision happens whatever
  // the command. A low E that is free counts, because hm_lsb raises it by a count rise when the
  // other phases cannot make k.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaving_q   <= '0;
      committed_q <= '0;
    end else begin
      leaving_q   <= u_env.u_mpm.leaving;
      committed_q <= u_env.u_mpm.commit_mask_q;
    end
  end
  assign max_on_set = cfg_q.max_on != max_on_t'(PERIOD_CYCLES);

  always_comb begin
    must_count = '0;
    can_count  = '0;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      logic at_max_on;
      at_max_on = max_on_set && on_cycles_q[p] >= on_count_t'(cfg_q.max_on);
      must_high[p] = active_now[p] && pwm_q[p] && !at_max_on &&
          on_cycles_q[p] < on_count_t'(cfg_q.min_on);
      if (pwm_q[p]) begin
        can_high[p] = active_now[p] && !at_max_on && !committed_q[p];
      end else begin
        can_high[p] = active_now[p] && !leaving_q[p] &&
            off_cycles_q[p] >= off_count_t'(cfg_q.min_off) + off_count_t'(fine_fall_q[p]);
      end
      must_count = must_count + count_t'(must_high[p]);
      can_count  = can_count + count_t'(can_high[p]);
    end
  end

  // INVARIANT 1
  // Phases are decided one cycle ahead of pwm, so the command is the one hm_lsb held in the
  // decision cycle (evt.duty), split at the phase count in force in the cycle of pwm.
  count_t high_count;
  count_t k_command;
  logic   in_scope;
  logic   on_time_bound;
  logic   off_time_bound;

  always_comb begin
    high_count = '0;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      high_count = high_count + count_t'(pwm[p]);
    end
  end

  assign k_command      = count_t'(command >> (DUTY_BITS - int'(cfg_i.nph)));
  assign in_scope       = steady && run_q && !boost_q;
  assign on_time_bound  = must_count > k_command + 1'b1;
  assign off_time_bound = can_count < k_command;

  // START WAIT
  // Every phase stays low until the first window start after run rises, whatever the command.
  logic start_wait_q;
  logic limited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_wait_q <= 1'b0;
      limited_q    <= 1'b0;
    end else begin
      start_wait_q <= u_env.u_mpm.rise_block;
      limited_q    <= u_env.u_mpm.limited;
    end
  end

  always_comb begin
    if (in_scope && !start_wait_q && !on_time_bound && !off_time_bound) begin
      assert (high_count == k_command || high_count == k_command + 1'b1);
    end
  end

  // REACHABILITY
  always_comb begin
    if (in_scope) begin
      cover (on_time_bound);
      cover (off_time_bound);
      cover (on_time_bound && high_count == must_count);
      cover (off_time_bound && high_count == can_count);
      cover (high_count == k_command + 1'b1 && k_command == count_t'(NUM_PHASES - 1));
      cover (limited_q && !start_wait_q && k_command >= count_t'(2) && high_count != '0);
      cover (tb.period_start && cfg_i.nph < cfg_q.nph && high_count != '0);
      cover (tb.period_start && cfg_i.nph > cfg_q.nph && high_count != '0);
      cover (tb.period_start && cfg_i.min_on != cfg_q.min_on && high_count != '0);
    end
  end

endmodule
