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
      des_q  <= u_env.u_mpm.des_phase;
    end
  end

  assign slot_ref = phase_idx_t'(time_q >> SLOT_BITS);
  assign window_mask = phase_idx_t'((1 << (PHASE_BITS - int'(cfg_i.nph))) - 1);
  assign des_ref = slot_ref & ~window_mask;
  assign slot_start_ref = time_q[SLOT_BITS-1:0] == '0;
  assign window_start_ref = slot_start_ref && (slot_ref & window_mask) == '0;

  // DESIGNATIONS, STROBES AND JUDGEMENTS
  // The edge phase of a decision cycle is D of the next cycle, or the phase one position after
  // it at k = 0 with four or more phases and for the rest of a window in which that head fell.
  // A strobe was decided in the cycle before, so edge_q is the edge phase of its decision.
  phase_mask_t designated_q;
  logic        whole_q;  // a whole period since reset
  phase_mask_t active_before;
  phase_idx_t  des_last_q;  // designated phase of the cycle before
  phase_idx_t  des_prev_q;  // designated phase of the window before
  phase_idx_t  des_prev;
  phase_idx_t  edge_q;
  phase_idx_t  edge_want;
  phase_mask_t strobed_q;  // phases strobed since their last rise
  phase_mask_t pending_q;
  phase_mask_t pwm_q;
  logic        judge;
  logic        judged_q;
  logic        head_held_q;  // the head fell earlier in this window
  logic        head_held;

  assign active_before = active_mask(cfg_q.nph);
  assign judge = u_env.u_lsb.report;
  assign head_held = head_held_q && !u_env.window_start_next;
  assign des_prev = tb.window_start ? des_last_q : des_prev_q;
  assign edge_want = u_env.u_mpm.des_phase +
      (((u_env.k_lsb == '0) || head_held) && int'(u_env.nph_next) >= 2 ?
      phase_idx_t'(1) << (PHASE_BITS - int'(u_env.nph_next)) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      designated_q   <= '0;
      whole_q        <= 1'b0;
      des_last_q     <= '0;
      des_prev_q     <= '0;
      edge_q         <= '0;
      strobed_q      <= '0;
      pending_q      <= '0;
      pwm_q          <= '0;
      judged_q       <= 1'b0;
      head_held_q    <= 1'b0;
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
      edge_q <= u_env.des_phase;
      strobed_q <= strobed_q & ~(pwm & ~pwm_q);
      if (fine_strobe) begin
        strobed_q[fine_phase] <= 1'b1;
      end
      pending_q <= '0;
      if (fine_strobe && pwm[fine_phase]) begin
        pending_q <= phase_mask_t'(1) << fine_phase;
      end
      judged_q <= (u_env.window_start_next ? 1'b0 : judged_q) || judge;
      // Once the head has had its designated fall, it stays the edge phase to the window end.
      head_held_q <= run_i && !u_env.u_mpm.boost &&
          (head_held || (u_env.u_lsb.fall && u_env.des_phase != u_env.u_mpm.des_phase));
    end
  end

  // INVARIANT 2
  // u_mpm.des_phase is the designated phase of the next cycle, so des_q is that of this cycle.
  // The judgement decided for the first cycle of a window belongs to that window. A strobe names
  // the edge phase of its decision or, at k = N-1, the tail of the window before, and a phase
  // gets at most one strobe between two of its rises. Every part is asserted as one property, so
  // that PDR takes all of them as its induction hypothesis.
  logic designation_ok;
  logic rotation_ok;

  always_comb begin
    designation_ok = 1'b1;
    if (steady) begin
      designation_ok &= tb.slot == slot_ref && tb.cycle == time_q[SLOT_BITS-1:0];
      designation_ok &= tb.slot_start == slot_start_ref;
      designation_ok &= tb.window_start == window_start_ref;
      designation_ok &= tb.period_start == (time_q == '0);
      designation_ok &= des_q == des_ref;
      if (tb.window_start && !tb.period_start) begin
        designation_ok &= !designated_q[des_q];
      end
      if (tb.period_start && whole_q) begin
        designation_ok &= designated_q == active_before;
      end
      designation_ok &= u_env.des_phase == edge_want;
      if (fine_strobe) begin
        designation_ok &= fine_phase == edge_q || fine_phase == des_prev;
        designation_ok &= !strobed_q[fine_phase];
        designation_ok &= fine_code != '0;
        designation_ok &= pwm_q[fine_phase];
      end
      designation_ok &= (pending_q & pwm) == '0;
      designation_ok &= !judge || u_env.window_start_next || !judged_q;
    end
  end

  // ROTATIONS
  // Phase p's rotation starts at the window two after its own. hm_lsb decides at most one
  // designated fall of p, a fall or a commit of the edge phase, in every rotation that runs
  // without a boost, a stop or a change of the phase count. A decision belongs to the rotation
  // of the cycle it decides, the next one, so a fall in the first cycle of a rotation is that
  // rotation's.
  phase_idx_t                  two_windows;
  phase_mask_t                 fall_now;
  phase_mask_t                 rotation_start;
  phase_mask_t                 fallen_q;
  phase_mask_t                 clean_q;
  logic                        quiet;

  assign two_windows = phase_idx_t'(2 << (PHASE_BITS - int'(u_env.nph_next)));
  assign quiet = run_i && !boost_i && cfg_i.nph == cfg_q.nph && u_env.nph_next == cfg_i.nph;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      fall_now[p] = (u_env.u_lsb.fall || u_env.u_lsb.commit) && u_env.des_phase == phase_idx_t'(p);
      rotation_start[p] = u_env.window_start_next &&
          u_env.u_mpm.des_phase == phase_idx_t'(p) + two_windows;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fallen_q <= '0;
      clean_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        if (rotation_start[p]) begin
          fallen_q[p] <= fall_now[p];
          clean_q[p]  <= quiet;
        end else begin
          fallen_q[p] <= fallen_q[p] || fall_now[p];
          clean_q[p]  <= clean_q[p] && quiet;
        end
      end
    end
  end

  always_comb begin
    rotation_ok = 1'b1;
    if (steady) begin
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        if (clean_q[p] && quiet && !rotation_start[p]) begin
          rotation_ok &= !(fallen_q[p] && fall_now[p]);
        end
      end
    end
  end

  // PDR does not converge on the rotations in CI time, so they are checked by a bounded task.
  always_comb begin
`ifdef ROTATIONS
    assert (designation_ok && rotation_ok);
`else
    assert (designation_ok);
`endif
  end

  // REACHABILITY
  always_comb begin
    if (steady) begin
      cover (fine_strobe && pwm[fine_phase]);
      cover (fine_strobe && tb.window_start);
      cover (fine_strobe && fine_phase == des_prev && !tb.window_start);
      cover (fine_strobe && fine_phase != des_q && fine_phase != des_prev);
      cover (fine_strobe && fine_phase == phase_idx_t'(NUM_PHASES - 1));
      cover (tb.period_start && cfg_i.nph != cfg_q.nph && designated_q == active_before);
      cover (fine_strobe && cfg_i.nph == '0);
      cover (judge && u_env.u_lsb.commit);
      cover (judge && u_env.u_lsb.judge_start);
      cover (head_held && u_env.k_lsb != '0 && pwm != '0);
    end
  end

endmodule
