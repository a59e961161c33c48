// Invariant 2 on the modulator chain: one designation a rotation for every active phase.
module inv2_designation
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

  typedef logic [PERIOD_BITS-1:0] time_t;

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

  timebase_t                   tb;
  phase_mask_t                 pwm;
  mod_cfg_t                    cfg_q;
  logic                        boost_q;
  logic                        fine_strobe;
  phase_idx_t                  fine_phase;
  logic        [FINE_BITS-1:0] fine_code;

  assign tb          = u_env.tb;
  assign pwm         = u_env.pwm;
  assign cfg_q       = u_env.cfg_q;
  assign boost_q     = u_env.boost_q;
  assign fine_strobe = u_env.fine_strobe;
  assign fine_phase  = u_env.fine_phase;
  assign fine_code   = u_env.fine_code;

  // REFERENCE TIME BASE
  // The cycle in the period counts from reset. The designated phase of a cycle is its slot with
  // the low shed bits cleared, so every active phase owns exactly one window of the period.
  time_t      time_q;
  phase_idx_t slot_ref;
  phase_idx_t window_mask;
  phase_idx_t des_ref;
  phase_idx_t des_q;
  logic       slot_start_ref;
  logic       window_start_ref;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
      des_q  <= '0;
    end else begin
      time_q <= time_q + 1'b1;
      des_q  <= u_env.des_phase;
    end
  end

  assign slot_ref = phase_idx_t'(time_q >> SLOT_BITS);
  assign window_mask = phase_idx_t'((1 << (PHASE_BITS - int'(cfg_i.nph))) - 1);
  assign des_ref = slot_ref & ~window_mask;
  assign slot_start_ref = time_q[SLOT_BITS-1:0] == '0;
  assign window_start_ref = slot_start_ref && (slot_ref & window_mask) == '0;

  // DESIGNATIONS, STROBES AND JUDGEMENTS
  phase_mask_t designated_q;
  logic        whole_q;  // a whole period since reset
  phase_mask_t active_before;
  phase_idx_t  des_last_q;  // designated phase of the cycle before
  phase_idx_t  des_prev_q;  // designated phase of the window before
  phase_idx_t  des_prev;
  logic        own_strobe;
  logic        tail_strobe;
  logic        strobed_q;
  logic        tail_strobed_q;
  logic        boosted_q;  // a boost cycle in this window
  phase_mask_t pending_q;
  phase_mask_t pwm_q;
  logic        judge;
  logic        judged_q;

  assign active_before = active_mask(cfg_q.nph);
  assign judge = u_env.u_lsb.report;
  assign des_prev = tb.window_start ? des_last_q : des_prev_q;
  assign own_strobe = fine_strobe && fine_phase == des_q;
  assign tail_strobe = fine_strobe && fine_phase != des_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      designated_q   <= '0;
      whole_q        <= 1'b0;
      des_last_q     <= '0;
      des_prev_q     <= '0;
      strobed_q      <= 1'b0;
      tail_strobed_q <= 1'b0;
      boosted_q      <= 1'b0;
      pending_q      <= '0;
      pwm_q          <= '0;
      judged_q       <= 1'b0;
    end else begin
      pwm_q   <= pwm;
      whole_q <= whole_q || time_q == '1;
      if (tb.period_start) begin
        designated_q <= phase_mask_t'(1) << des_q;
      end else if (tb.window_start) begin
        designated_q <= designated_q | (phase_mask_t'(1) << des_q);
      end
      des_last_q <= des_q;
      des_prev_q <= des_prev;
      strobed_q <= own_strobe || (strobed_q && !tb.window_start);
      tail_strobed_q <= tail_strobe || (tail_strobed_q && !tb.window_start);
      boosted_q <= boost_i || (boosted_q && !tb.window_start);
      pending_q <= '0;
      if (fine_strobe && pwm[fine_phase]) begin
        pending_q <= phase_mask_t'(1) << fine_phase;
      end
      judged_q <= (u_env.window_start_next ? 1'b0 : judged_q) || judge;
    end
  end

  // INVARIANT 2
  // des_phase is the designated phase of the next cycle, so des_q is that of this cycle. A
  // phase raised again by a boost can fall twice in its window, so the single fine edge is
  // checked in windows without boost. The judgement decided for the first cycle of a window
  // belongs to that window. At k = N-1 the fine edge of a window can come in the next one, as
  // the tail's, so a strobe names the designated phase of its window or of the one before, and
  // each of the two has at most one strobe a window.
  always_comb begin
    if (steady) begin
      assert (tb.slot == slot_ref && tb.cycle == time_q[SLOT_BITS-1:0]);
      assert (tb.slot_start == slot_start_ref);
      assert (tb.window_start == window_start_ref);
      assert (tb.period_start == (time_q == '0));
      assert (des_q == des_ref);
      if (tb.window_start && !tb.period_start) begin
        assert (!designated_q[des_q]);
      end
      if (tb.period_start && whole_q) begin
        assert (designated_q == active_before);
      end
      if (fine_strobe) begin
        assert (fine_phase == des_q || fine_phase == des_prev);
        if (!boosted_q && !boost_q) begin
          assert (!(own_strobe && strobed_q && !tb.window_start));
          assert (!(tail_strobe && tail_strobed_q && !tb.window_start));
        end
        assert (fine_code != '0);
        assert (pwm_q[fine_phase]);
      end
      assert ((pending_q & pwm) == '0);
      assert (!judge || u_env.window_start_next || !judged_q);
    end
  end

  // REACHABILITY
  always_comb begin
    if (steady) begin
      cover (fine_strobe && pwm[fine_phase]);
      cover (fine_strobe && tb.window_start);
      cover (tail_strobe && !tb.window_start);
      cover (fine_strobe && fine_phase == phase_idx_t'(NUM_PHASES - 1));
      cover (tb.period_start && cfg_i.nph != cfg_q.nph && designated_q == active_before);
      cover (fine_strobe && cfg_i.nph == '0);
      cover (judge && u_env.u_lsb.commit);
      cover (judge && u_env.u_lsb.judge_start);
    end
  end

endmodule
