// Invariant 1 on the modulator chain: k or k+1 phases high for the MSB field in force.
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

  typedef logic [COUNT_BITS-1:0] count_t;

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

  assign tb      = u_env.tb;
  assign pwm     = u_env.pwm;
  assign cfg_q   = u_env.cfg_q;
  assign run_q   = u_env.run_q;
  assign boost_q = u_env.boost_q;

  // SCOPE
  // Phases are decided one cycle ahead of pwm. After run rises the first rise waits for a window
  // start, so the count is checked from that window start on.
  logic settled;
  logic settled_q;

  assign settled = run_q && (tb.window_start || settled_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= settled;
    end
  end

  // INVARIANT 1
  // The MSB field in force is the one hm_mpm applied after its limit check. No cycle is exempt
  // apart from boost, a stopped loop and the wait for the first window start.
  count_t high_count;
  count_t k_applied;
  logic   in_scope;

  always_comb begin
    high_count = '0;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      high_count = high_count + count_t'(pwm[p]);
    end
  end

  assign k_applied = count_t'(u_env.u_mpm.k_applied_q);
  assign in_scope  = steady && settled && !boost_q;

  always_comb begin
    if (in_scope) begin
      assert (high_count == k_applied || high_count == k_applied + 1'b1);
    end
  end

  // REACHABILITY
  count_t k_command;
  logic   boost_before_q;  // boost two cycles ago

  always_ff @(posedge clk_i) begin
    boost_before_q <= boost_q;
  end

  assign k_command = count_t'(u_env.evt.duty >> (DUTY_BITS - int'(cfg_i.nph)));

  always_comb begin
    if (in_scope) begin
      cover (high_count == k_applied + 1'b1 && k_applied == count_t'(NUM_PHASES - 1));
      cover (k_applied != k_command);
      cover (tb.period_start && cfg_i.nph != cfg_q.nph);
      cover (tb.period_start && cfg_i.nph < cfg_q.nph && high_count != '0);
      cover (tb.period_start && cfg_i.nph > cfg_q.nph && high_count != '0);
      cover (tb.period_start && cfg_i.min_on != cfg_q.min_on && high_count != '0);
    end
    if (in_scope && boost_before_q) begin
      cover (high_count != count_t'(NUM_PHASES));
    end
    if (in_scope && cfg_i.apply_armed) begin
      cover (cfg_i.nph_next < cfg_i.nph && high_count > k_command + 1'b1);
      cover (cfg_i.nph_next > cfg_i.nph && high_count != '0);
    end
  end

endmodule
