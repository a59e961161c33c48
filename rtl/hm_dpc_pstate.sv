// P-state table, dwell policy and the voltage and PLL ratio sequencer.
module hm_dpc_pstate
  import hm_dpc_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  pstate_cfg_t          cfg_i,
    input  policy_t              policy_i,
    input  logic                 error_clear_i,
    input  logic           [2:0] counter_clear_i,
    output logic                 tgt_valid_o,
    input  logic                 tgt_ready_i,
    output vcode_t               tgt_code_o,
    output slew_t                tgt_slew_o,
    output ratio_t               ratio_o,
    output logic                 ratio_valid_o,
    input  logic                 pll_lock_i,
    output scale_t               scale_o,
    output logic                 done_event_o,
    output logic                 error_event_o,
    output pstate_status_t       status_o
);

  `include "hm_assert.svh"

  // The PLL drops its lock within 4 cycles of a ratio pulse and the lock
  // takes 2 more through the synchronizer, so the lock is ignored for the
  // first 8 cycles of a lock wait.
  localparam int unsigned LOCK_BLANK = 8;
  localparam pstate_t TOP_ENTRY = pstate_t'(NUM_PSTATES - 1);
  localparam int unsigned COUNTER_UP = 0;
  localparam int unsigned COUNTER_DOWN = 1;
  localparam int unsigned COUNTER_TIMEOUT = 2;

  typedef enum logic [3:0] {
    ST_OFF          = 4'd0,
    ST_ENTRY_LOCK   = 4'd1,
    ST_ENTRY_VOLT   = 4'd2,
    ST_ENTRY_SETTLE = 4'd3,
    ST_IDLE         = 4'd4,
    ST_UP_VOLT      = 4'd5,
    ST_UP_SETTLE    = 4'd6,
    ST_UP_LOCK      = 4'd7,
    ST_DOWN_LOCK    = 4'd8,
    ST_DOWN_VOLT    = 4'd9,
    ST_DOWN_SETTLE  = 4'd10,
    ST_ERROR        = 4'd11
  } state_e;

  function automatic vcode_t code_distance(vcode_t a, vcode_t b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic scale_t scale_max(scale_t a, scale_t b);
    return (a > b) ? a : b;
  endfunction

  // LOCK SYNCHRONIZER
  logic lock_sync;

  hm_sync #(
      .WIDTH(1)
  ) u_lock_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pll_lock_i),
      .q_o   (lock_sync)
  );

  // LARGEST SCALE OF THE TABLE
  // A tree of pairs, three compares deep.
  scale_t [NUM_PSTATES/2-1:0] scale_pair;
  scale_t [NUM_PSTATES/4-1:0] scale_quad;
  scale_t                     table_scale;

  always_comb begin
    for (int i = 0; i < NUM_PSTATES / 2; i++) begin
      scale_pair[i] = scale_max(cfg_i.table_entry[2*i].scale, cfg_i.table_entry[2*i+1].scale);
    end
    for (int i = 0; i < NUM_PSTATES / 4; i++) begin
      scale_quad[i] = scale_max(scale_pair[2*i], scale_pair[2*i+1]);
    end
    table_scale = scale_max(scale_quad[0], scale_quad[1]);
  end

  // STATE
  state_e        state_q;
  state_e        state_d;
  pstate_t       in_force_q;
  pstate_t       in_force_d;
  pstate_t       target_q;
  pstate_t       target_d;
  vcode_t        low_code_q;
  vcode_t        low_code_d;
  logic          entry_done_q;
  logic          entry_done_d;
  logic          clear_pending_q;
  logic          clear_pending_d;
  logic          ratio_locked_q;  // the last ratio sent was confirmed by a lock
  logic          ratio_locked_d;

  // Outputs
  logic          tgt_valid_q;
  logic          tgt_valid_d;
  vcode_t        tgt_code_q;
  vcode_t        tgt_code_d;
  slew_t         tgt_slew_q;
  slew_t         tgt_slew_d;
  ratio_t        ratio_q;
  ratio_t        ratio_d;
  logic          ratio_valid_d;
  logic          ratio_valid_q;
  scale_t        scale_q;
  scale_t        scale_d;
  logic          done_d;
  logic          done_q;
  logic          error_d;
  logic          error_q;

  // Latched at the start of a transition
  vcode_t        new_code_q;
  vcode_t        new_code_d;
  ratio_t        new_ratio_q;
  ratio_t        new_ratio_d;
  scale_t        new_scale_q;
  scale_t        new_scale_d;
  scale_t        old_scale_q;
  scale_t        old_scale_d;
  ratio_t        old_ratio_q;
  ratio_t        old_ratio_d;
  vcode_t        old_code_q;
  vcode_t        old_code_d;
  vcode_t        from_code_q;  // settle codes count from here to the new code
  vcode_t        from_code_d;
  logic          rise_only_q;  // no settle time for a lower new code
  logic          rise_only_d;
  settle_t       per_code_q;
  settle_t       per_code_d;

  // Waits
  vcode_t        code_left_q;
  vcode_t        code_left_d;
  settle_t       code_cycle_q;
  settle_t       code_cycle_d;
  timeout_t      wait_q;  // cycle of a wait, 1 in its first cycle
  timeout_t      wait_d;

  // Policy
  dwell_t        down_run_q;
  dwell_t        down_run_d;
  dwell_t        up_run_q;
  dwell_t        up_run_d;

  // CONDITIONS
  logic          accepted;
  logic          lock_done;
  logic          ready_expired;
  logic          lock_expired;
  logic          settle_done;
  logic          target_above_max;
  logic          turn_back;
  vcode_t        settle_codes;
  pstate_entry_t up_entry;
  pstate_entry_t down_entry;
  pstate_entry_t next_entry;
  dwell_t        down_run_next;
  dwell_t        up_run_next;
  logic          want_down;
  logic          want_up;
  logic          clear_seen;
  logic          count_up;
  logic          count_down;
  logic          count_timeout;

  assign accepted = tgt_valid_q && tgt_ready_i;
  assign lock_done = (wait_q > timeout_t'(LOCK_BLANK)) && lock_sync;
  assign ready_expired = (cfg_i.ready_timeout != '0) && (wait_q >= cfg_i.ready_timeout);
  assign lock_expired = (cfg_i.lock_timeout != '0) && (wait_q >= cfg_i.lock_timeout);
  assign settle_done = (code_left_q == '0) || (per_code_q == '0);
  assign settle_codes = (rise_only_q && (new_code_q <= from_code_q)) ? '0 : code_distance(
      new_code_q, from_code_q
  );
  assign target_above_max = target_q > cfg_i.max_entry;

  // Turn back a step up whose target went above the maximum before its
  // ratio was sent. After a lock timeout the PLL may still run at a higher
  // ratio than the one last sent, so the step then completes instead.
  assign turn_back = target_above_max && ratio_locked_q
      && (((state_q == ST_UP_VOLT) && accepted) || (state_q == ST_UP_SETTLE));
  assign clear_seen = error_clear_i || clear_pending_q;

  assign down_run_next = !policy_i.valid ? down_run_q
      : !policy_i.throttled ? '0 : (down_run_q == '1) ? down_run_q : down_run_q + 1'b1;
  assign up_run_next = !policy_i.valid ? up_run_q
      : !policy_i.headroom ? '0 : (up_run_q == '1) ? up_run_q : up_run_q + 1'b1;

  // A lowered maximum steps down at once, ahead of the policy.
  assign want_down = (in_force_q > cfg_i.max_entry) || (policy_i.valid && policy_i.throttled
      && (down_run_next >= cfg_i.down_blocks) && (in_force_q != '0));
  assign want_up = policy_i.valid && policy_i.headroom && (up_run_next >= cfg_i.up_blocks)
      && (in_force_q < cfg_i.max_entry);

  // Both neighbours are looked up while the policy decides.
  assign up_entry = cfg_i.table_entry[in_force_q+1'b1];
  assign down_entry = cfg_i.table_entry[in_force_q-1'b1];
  assign next_entry = want_down ? down_entry : up_entry;

  // NEXT STATE
  always_comb begin
    state_d         = state_q;
    in_force_d      = in_force_q;
    target_d        = target_q;
    low_code_d      = low_code_q;
    entry_done_d    = entry_done_q;
    clear_pending_d = clear_pending_q;
    ratio_locked_d  = ratio_locked_q;
    tgt_valid_d     = tgt_valid_q;
    tgt_code_d      = tgt_code_q;
    tgt_slew_d      = tgt_slew_q;
    ratio_d         = ratio_q;
    ratio_valid_d   = 1'b0;
    scale_d         = scale_q;
    done_d          = 1'b0;
    error_d         = 1'b0;
    new_code_d      = new_code_q;
    new_ratio_d     = new_ratio_q;
    new_scale_d     = new_scale_q;
    old_scale_d     = old_scale_q;
    old_ratio_d     = old_ratio_q;
    old_code_d      = old_code_q;
    from_code_d     = from_code_q;
    rise_only_d     = rise_only_q;
    per_code_d      = per_code_q;
    code_left_d     = code_left_q;
    code_cycle_d    = code_cycle_q;
    wait_d          = (wait_q == '1) ? wait_q : wait_q + 1'b1;
    down_run_d      = '0;
    up_run_d        = '0;
    count_up        = 1'b0;
    count_down      = 1'b0;
    count_timeout   = 1'b0;

    // Settle count: per_code_q cycles for every code left. It is loaded in
    // every cycle of a voltage state, so that the ready input does not reach it.
    if (state_q inside {ST_ENTRY_VOLT, ST_UP_VOLT, ST_DOWN_VOLT}) begin
      code_left_d  = settle_codes;
      code_cycle_d = '0;
    end else if (!settle_done) begin
      if (code_cycle_q == per_code_q - 1'b1) begin
        code_cycle_d = '0;
        code_left_d  = code_left_q - 1'b1;
      end else begin
        code_cycle_d = code_cycle_q + 1'b1;
      end
    end

    // A target at or below the lowest voltage the rail may have lowers it at
    // once, in any state.
    if (accepted) begin
      tgt_valid_d = 1'b0;
      if (tgt_code_q <= low_code_q) begin
        low_code_d = tgt_code_q;
      end
    end

    case (state_q)
      ST_OFF: begin
        if (cfg_i.enable) begin
          state_d = ST_ENTRY_LOCK;
        end
      end

      ST_ENTRY_LOCK: begin
        if (lock_done) begin
          state_d     = ST_ENTRY_VOLT;
          tgt_valid_d = 1'b1;
          tgt_code_d  = new_code_q;
          tgt_slew_d  = cfg_i.slew;
          wait_d      = timeout_t'(1);
        end else if (lock_expired) begin
          state_d       = ST_ERROR;
          error_d       = 1'b1;
          count_timeout = 1'b1;
        end
      end

      ST_ENTRY_VOLT: begin
        if (accepted) begin
          state_d = ST_ENTRY_SETTLE;
        end else if (ready_expired) begin
          state_d       = ST_ERROR;
          error_d       = 1'b1;
          count_timeout = 1'b1;
        end
      end

      ST_ENTRY_SETTLE: begin
        if (settle_done) begin
          state_d      = ST_IDLE;
          in_force_d   = '0;
          target_d     = '0;
          low_code_d   = new_code_q;
          scale_d      = new_scale_q;
          entry_done_d = 1'b1;
          done_d       = 1'b1;
        end
      end

      ST_IDLE: begin
        if (cfg_i.enable) begin
          down_run_d = down_run_next;
          up_run_d   = up_run_next;
          if (want_down || want_up) begin
            down_run_d  = '0;
            up_run_d    = '0;
            target_d    = want_down ? in_force_q - 1'b1 : in_force_q + 1'b1;
            new_code_d  = next_entry.vcode;
            new_ratio_d = next_entry.ratio;
            new_scale_d = next_entry.scale;
            old_scale_d = scale_q;
            old_ratio_d = ratio_q;
            old_code_d  = cfg_i.table_entry[in_force_q].vcode;
            per_code_d  = cfg_i.settle_per_code;
            wait_d      = timeout_t'(1);
          end
          if (want_down) begin
            state_d       = ST_DOWN_LOCK;
            from_code_d   = tgt_code_q;
            rise_only_d   = 1'b0;
            ratio_d       = new_ratio_d;
            ratio_valid_d = 1'b1;
          end else if (want_up) begin
            state_d     = ST_UP_VOLT;
            from_code_d = low_code_q;
            rise_only_d = 1'b1;
            tgt_valid_d = 1'b1;
            tgt_code_d  = new_code_d;
            tgt_slew_d  = cfg_i.slew;
            scale_d     = new_scale_d;
          end
        end
      end

      ST_UP_VOLT: begin
        if (turn_back) begin
          state_d = ST_DOWN_VOLT;
        end else if (accepted) begin
          state_d = ST_UP_SETTLE;
        end else if (ready_expired) begin
          state_d       = ST_ERROR;
          target_d      = in_force_q;
          scale_d       = scale_max(old_scale_q, new_scale_q);
          error_d       = 1'b1;
          count_timeout = 1'b1;
        end
      end

      ST_UP_SETTLE: begin
        if (turn_back) begin
          state_d = ST_DOWN_VOLT;
        end else if (settle_done) begin
          state_d       = ST_UP_LOCK;
          low_code_d    = new_code_q;
          ratio_d       = new_ratio_q;
          ratio_valid_d = 1'b1;
          wait_d        = timeout_t'(1);
        end
      end

      ST_UP_LOCK: begin
        if (lock_done) begin
          state_d    = ST_IDLE;
          in_force_d = target_q;
          done_d     = 1'b1;
          count_up   = 1'b1;
        end else if (lock_expired) begin
          state_d       = ST_ERROR;
          target_d      = in_force_q;
          ratio_d       = old_ratio_q;
          ratio_valid_d = 1'b1;
          scale_d       = scale_max(old_scale_q, new_scale_q);
          error_d       = 1'b1;
          count_timeout = 1'b1;
        end
      end

      ST_DOWN_LOCK: begin
        if (lock_done) begin
          state_d     = ST_DOWN_VOLT;
          tgt_valid_d = 1'b1;
          tgt_code_d  = new_code_q;
          tgt_slew_d  = cfg_i.slew;
          wait_d      = timeout_t'(1);
        end else if (lock_expired) begin
          state_d       = ST_ERROR;
          target_d      = in_force_q;
          scale_d       = scale_max(old_scale_q, new_scale_q);
          error_d       = 1'b1;
          count_timeout = 1'b1;
        end
      end

      ST_DOWN_VOLT: begin
        if (accepted) begin
          state_d = ST_DOWN_SETTLE;
        end else if (ready_expired) begin
          state_d       = ST_ERROR;
          target_d      = in_force_q;
          scale_d       = scale_max(old_scale_q, new_scale_q);
          error_d       = 1'b1;
          count_timeout = 1'b1;
        end
      end

      ST_DOWN_SETTLE: begin
        if (settle_done) begin
          state_d    = ST_IDLE;
          in_force_d = target_q;
          scale_d    = new_scale_q;
          done_d     = 1'b1;
          count_down = target_q < in_force_q;
        end
      end

      ST_ERROR: begin
        if (clear_seen && (!tgt_valid_q || tgt_ready_i)) begin
          clear_pending_d = 1'b0;
          if (entry_done_q) begin
            state_d = ST_IDLE;
          end else if (cfg_i.enable) begin
            state_d = ST_ENTRY_LOCK;
          end else begin
            state_d = ST_OFF;
          end
        end else if (error_clear_i) begin
          clear_pending_d = 1'b1;
        end
      end

      default: begin
        state_d = ST_OFF;
      end
    endcase

    // The old entry's voltage goes out again.
    if (turn_back) begin
      state_d     = ST_DOWN_VOLT;
      target_d    = in_force_q;
      tgt_valid_d = 1'b1;
      tgt_code_d  = old_code_q;
      tgt_slew_d  = cfg_i.slew;
      new_code_d  = old_code_q;
      new_ratio_d = old_ratio_q;
      new_scale_d = old_scale_q;
      from_code_d = tgt_code_q;
      rise_only_d = 1'b0;
      wait_d      = timeout_t'(1);
    end

    // Entry sequence, from reset or after an error before it was done
    if (state_d == ST_ENTRY_LOCK && state_q != ST_ENTRY_LOCK) begin
      target_d = '0;
      new_code_d = cfg_i.table_entry[0].vcode;
      new_ratio_d = cfg_i.table_entry[0].ratio;
      new_scale_d = cfg_i.table_entry[0].scale;
      from_code_d    = cfg_i.table_entry[TOP_ENTRY].vcode;
      rise_only_d    = 1'b0;
      per_code_d = cfg_i.settle_per_code;
      ratio_d = cfg_i.table_entry[0].ratio;
      ratio_valid_d = 1'b1;
      wait_d = timeout_t'(1);
    end

    if (ratio_valid_d) begin
      ratio_locked_d = 1'b0;
    end else if (lock_done && (state_q inside {ST_ENTRY_LOCK, ST_UP_LOCK, ST_DOWN_LOCK})) begin
      ratio_locked_d = 1'b1;
    end

    // The largest scale of the table stands until the entry is done.
    if (!entry_done_d) begin
      scale_d = table_scale;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_OFF;
      in_force_q      <= '0;
      target_q        <= '0;
      low_code_q      <= '0;
      entry_done_q    <= 1'b0;
      clear_pending_q <= 1'b0;
      ratio_locked_q  <= 1'b0;
      tgt_valid_q     <= 1'b0;
      tgt_code_q      <= '0;
      tgt_slew_q      <= '0;
      ratio_q         <= '0;
      ratio_valid_q   <= 1'b0;
      scale_q         <= scale_t'(1 << SCALE_FRAC_BITS);
      done_q          <= 1'b0;
      error_q         <= 1'b0;
      new_code_q      <= '0;
      new_ratio_q     <= '0;
      new_scale_q     <= '0;
      old_scale_q     <= '0;
      old_ratio_q     <= '0;
      old_code_q      <= '0;
      from_code_q     <= '0;
      rise_only_q     <= 1'b0;
      per_code_q      <= '0;
      code_left_q     <= '0;
      code_cycle_q    <= '0;
      wait_q          <= '0;
      down_run_q      <= '0;
      up_run_q        <= '0;
    end else begin
      state_q         <= state_d;
      in_force_q      <= in_force_d;
      target_q        <= target_d;
      low_code_q      <= low_code_d;
      entry_done_q    <= entry_done_d;
      clear_pending_q <= clear_pending_d;
      ratio_locked_q  <= ratio_locked_d;
      tgt_valid_q     <= tgt_valid_d;
      tgt_code_q      <= tgt_code_d;
      tgt_slew_q      <= tgt_slew_d;
      ratio_q         <= ratio_d;
      ratio_valid_q   <= ratio_valid_d;
      scale_q         <= scale_d;
      done_q          <= done_d;
      error_q         <= error_d;
      new_code_q      <= new_code_d;
      new_ratio_q     <= new_ratio_d;
      new_scale_q     <= new_scale_d;
      old_scale_q     <= old_scale_d;
      old_ratio_q     <= old_ratio_d;
      old_code_q      <= old_code_d;
      from_code_q     <= from_code_d;
      rise_only_q     <= rise_only_d;
      per_code_q      <= per_code_d;
      code_left_q     <= code_left_d;
      code_cycle_q    <= code_cycle_d;
      wait_q          <= wait_d;
      down_run_q      <= down_run_d;
      up_run_q        <= up_run_d;
    end
  end

  // EVENT COUNTERS
  // A clear that meets an increment leaves the count at 1.
  event_count_t [2:0] count_q;
  logic         [2:0] count_event;

  assign count_event[COUNTER_UP] = count_up;
  assign count_event[COUNTER_DOWN] = count_down;
  assign count_event[COUNTER_TIMEOUT] = count_timeout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int i = 0; i < 3; i++) begin
        if (counter_clear_i[i]) begin
          count_q[i] <= event_count_t'(count_event[i]);
        end else if (count_event[i] && (count_q[i] != '1)) begin
          count_q[i] <= count_q[i] + 1'b1;
        end
      end
    end
  end

  // OUTPUTS
  assign tgt_valid_o = tgt_valid_q;
  assign tgt_code_o = tgt_code_q;
  assign tgt_slew_o = tgt_slew_q;
  assign ratio_o = ratio_q;
  assign ratio_valid_o = ratio_valid_q;
  assign scale_o = scale_q;
  assign done_event_o = done_q;
  assign error_event_o = error_q;

  assign status_o.in_force = in_force_q;
  assign status_o.target = target_q;
  assign status_o.busy = !(state_q inside {ST_OFF, ST_IDLE, ST_ERROR});
  assign status_o.error = state_q == ST_ERROR;
  assign status_o.entry_done = entry_done_q;
  assign status_o.scale = scale_q;
  assign status_o.up_count = count_q[COUNTER_UP];
  assign status_o.down_count = count_q[COUNTER_DOWN];
  assign status_o.timeout_count = count_q[COUNTER_TIMEOUT];

  // ASSERTIONS
  `HM_ASSERT_NEXT(target_held, tgt_valid_q && !tgt_ready_i, tgt_valid_q && $stable(tgt_code_q)
                  && $stable(tgt_slew_q))
  `HM_ASSERT(one_handshake_at_a_time, !(tgt_valid_q && ratio_valid_q))
  `HM_ASSERT(valid_only_when_sending,
             !tgt_valid_q || (state_q inside {ST_ENTRY_VOLT, ST_UP_VOLT, ST_DOWN_VOLT, ST_ERROR}))
  `HM_ASSERT(ratio_only_up_after_settle,
             !(ratio_valid_q && (state_q == ST_UP_LOCK)) || (low_code_q == new_code_q))
  `HM_ASSERT(no_step_before_entry, entry_done_q || (in_force_q == '0))
  `HM_ASSERT(lower_target_after_lock,
             !tgt_valid_q || ratio_locked_q || (state_q inside {ST_UP_VOLT, ST_ERROR}))
  `HM_COVER(turned_back_in_settle, turn_back && (state_q == ST_UP_SETTLE))
  `HM_COVER(turned_back_at_ready, turn_back && (state_q == ST_UP_VOLT))
  `HM_COVER(not_turned_back, (state_q == ST_UP_SETTLE) && target_above_max && !ratio_locked_q)
  `HM_COVER(up_lock_timeout, (state_q == ST_UP_LOCK) && !lock_done && lock_expired)
  `HM_COVER(late_target_in_error, (state_q == ST_ERROR) && accepted)

endmodule
