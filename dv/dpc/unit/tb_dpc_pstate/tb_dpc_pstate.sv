// Unit testbench of hm_dpc_pstate against a cycle model written from the power notes.

module tb_dpc_pstate;
  import hm_dpc_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int LOCK_BLANK = 8;
  localparam int LOCK_DROP_MAX = 4;
  localparam int NEVER = -1;

  typedef enum int {
    M_OFF,
    M_ENTRY_LOCK,
    M_ENTRY_VOLT,
    M_ENTRY_SETTLE,
    M_IDLE,
    M_UP_VOLT,
    M_UP_SETTLE,
    M_UP_LOCK,
    M_DOWN_LOCK,
    M_DOWN_VOLT,
    M_DOWN_SETTLE,
    M_ERROR
  } model_state_e;

  // DUT SIGNALS
  logic                 clk;
  logic                 rst_n;
  pstate_cfg_t          cfg;
  policy_t              policy;
  logic                 error_clear;
  logic           [2:0] counter_clear;
  logic                 tgt_valid;
  logic                 tgt_ready;
  vcode_t               tgt_code;
  slew_t                tgt_slew;
  ratio_t               ratio;
  logic                 ratio_valid;
  logic                 pll_lock;
  scale_t               scale;
  logic                 done_event;
  logic                 error_event;
  pstate_status_t       status;

  hm_dpc_pstate dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .policy_i       (policy),
      .error_clear_i  (error_clear),
      .counter_clear_i(counter_clear),
      .tgt_valid_o    (tgt_valid),
      .tgt_ready_i    (tgt_ready),
      .tgt_code_o     (tgt_code),
      .tgt_slew_o     (tgt_slew),
      .ratio_o        (ratio),
      .ratio_valid_o  (ratio_valid),
      .pll_lock_i     (pll_lock),
      .scale_o        (scale),
      .done_event_o   (done_event),
      .error_event_o  (error_event),
      .status_o       (status)
  );

  // CLOCK AND WATCHDOG
  int errors;
  int cycles;

  hm_tb_clock #(
      .HALF_PERIOD    (CLK_HALF),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .errors_i(errors),
      .clk_o   (clk),
      .cycles_o(cycles)
  );

  task automatic check(logic cond, string what);
    if (!cond) begin
      errors++;
      $error("cycle %0d: %s", cycles, what);
    end
  endtask

  // REGULATOR
  // Ready comes ready_delay cycles after the valid rises (0: in its first
  // cycle), never when ready_delay is NEVER, plus random ready pulses when
  // ready_random is set.
  int   ready_delay;
  logic ready_random;
  int   valid_cycles;

  always @(posedge clk) begin
    #1;
    valid_cycles = tgt_valid ? valid_cycles + 1 : 0;
    tgt_ready = tgt_valid && (ready_delay != NEVER) && (valid_cycles > ready_delay);
    if (ready_random && ($urandom_range(0, 3) == 0)) tgt_ready = ~tgt_ready;
  end

  // PLL
  // The lock falls 1 to LOCK_DROP_MAX cycles after a ratio pulse and rises
  // relock_cycles later, or never when relock_cycles is NEVER.
  int   relock_cycles;
  int   drop_in;
  int   rise_in;
  logic pll_dead;

  always @(posedge clk) begin
    #1;
    if (ratio_valid) begin
      // a drop still owed to an earlier pulse keeps its time
      automatic int drop_new = $urandom_range(1, LOCK_DROP_MAX);
      if (drop_in == 0 || drop_new < drop_in - 1) drop_in = drop_new;
      else drop_in--;
      if (drop_in == 0) begin
        pll_lock = 1'b0;
        rise_in  = relock_cycles;
      end else begin
        rise_in = -1;
      end
    end else if (drop_in > 0) begin
      drop_in--;
      if (drop_in == 0) begin
        pll_lock = 1'b0;
        rise_in  = relock_cycles;
      end
    end else if (rise_in > 0) begin
      rise_in--;
      if (rise_in == 0 && !pll_dead) pll_lock = 1'b1;
    end else if (rise_in == 0 && !pll_dead && drop_in == 0) begin
      pll_lock = 1'b1;
    end
  end

  // RAIL AND PLL MONITOR FOR RULE 5
  // Kept through resets of the unit, as the regulator and the PLL are.
  int   rail_low;
  logic rise;
  int   rise_target;
  int   rise_left;
  int   ratio_high;
  int   ratio_last;
  logic relock;
  logic dropped;
  int   relock_age;

  function automatic int allowed(int code);
    int result = 0;
    for (int i = 0; i < NUM_PSTATES; i++) begin
      if (int'(cfg.table_entry[i].vcode) <= code && int'(cfg.table_entry[i].ratio) > result)
        result = int'(cfg.table_entry[i].ratio);
    end
    return result;
  endfunction

  always @(posedge clk) begin
    if (tgt_valid && tgt_ready) begin
      if (int'(tgt_code) <= rail_low) begin
        rail_low = int'(tgt_code);
        rise = 1'b0;
      end else begin
        rise = 1'b1;
        rise_target = int'(tgt_code);
        rise_left = (rise_target - rail_low) * int'(cfg.settle_per_code);
      end
    end else if (rise) begin
      if (rise_left == 0) begin
        rail_low = rise_target;
        rise = 1'b0;
      end else begin
        rise_left--;
      end
    end
    if (ratio_valid) begin
      if (int'(ratio) > ratio_high) ratio_high = int'(ratio);
      ratio_last = int'(ratio);
      relock = 1'b1;
      dropped = 1'b0;
      relock_age = 1;
    end else if (relock) begin
      if (dropped && pll_lock) begin
        relock = 1'b0;
        ratio_high = ratio_last;
      end
      if (!pll_lock) dropped = 1'b1;
      relock_age++;
    end
  end

  rule5_vf_order :
  assert property (@(posedge clk) ratio_high <= allowed(rail_low))
  else begin
    errors++;
    $error("rule 5: ratio %0d above %0d allowed at code %0d", ratio_high, allowed(rail_low),
           rail_low);
  end

  pll_drops_in_time :
  assert property (@(posedge clk) !(relock && !dropped && relock_age >= LOCK_DROP_MAX && pll_lock))
  else begin
    errors++;
    $error("testbench PLL kept its lock past the drop time");
  end

  // REFERENCE MODEL
  model_state_e m_state;
  int m_in_force, m_target, m_low, m_code, m_slew, m_ratio, m_scale;
  logic m_entry_done, m_clear_pending, m_locked, m_valid, m_ratio_valid, m_done, m_error;
  int m_new_code, m_new_ratio, m_new_scale, m_old_scale, m_old_ratio, m_old_code;
  int m_codes, m_spc, m_settle_left, m_wait, m_down_run, m_up_run;
  int m_count[3];
  logic m_meta, m_sync;

  function automatic int table_code(int i);
    return int'(cfg.table_entry[i].vcode);
  endfunction

  function automatic int table_ratio(int i);
    return int'(cfg.table_entry[i].ratio);
  endfunction

  function automatic int table_scale(int i);
    return int'(cfg.table_entry[i].scale);
  endfunction

  function automatic int largest_scale();
    int result = 0;
    for (int i = 0; i < NUM_PSTATES; i++) if (table_scale(i) > result) result = table_scale(i);
    return result;
  endfunction

  function automatic int distance(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic int higher(int a, int b);
    return (a > b) ? a : b;
  endfunction

  task automatic model_reset();
    m_state = M_OFF;
    m_in_force = 0;
    m_target = 0;
    m_low = 0;
    m_code = 0;
    m_slew = 0;
    m_ratio = 0;
    m_scale = 256;
    m_entry_done = 0;
    m_clear_pending = 0;
    m_locked = 0;
    m_valid = 0;
    m_ratio_valid = 0;
    m_done = 0;
    m_error = 0;
    m_new_code = 0;
    m_new_ratio = 0;
    m_new_scale = 0;
    m_old_scale = 0;
    m_old_ratio = 0;
    m_old_code = 0;
    m_codes = 0;
    m_spc = 0;
    m_settle_left = 0;
    m_wait = 0;
    m_down_run = 0;
    m_up_run = 0;
    m_count = '{0, 0, 0};
    m_meta = 0;
    m_sync = 0;
  endtask

  // One clock edge of the model, from the inputs of the cycle that ends.
  task automatic model_edge();
    model_state_e state;
    int in_force, target, low, code, slew, ratio_n, scale_n;
    logic entry_done, clear_pending, locked, valid, pulse, done, error_n;
    int new_code, new_ratio, new_scale, old_scale, old_ratio, old_code, codes, spc;
    int settle_left, wait_n, down_run, up_run;
    logic accepted, lock_ok, ready_out, lock_out, settled, count_up, count_down, count_to;
    logic start_entry;

    state = m_state;
    in_force = m_in_force;
    target = m_target;
    low = m_low;
    code = m_code;
    slew = m_slew;
    ratio_n = m_ratio;
    scale_n = m_scale;
    entry_done = m_entry_done;
    clear_pending = m_clear_pending;
    locked = m_locked;
    valid = m_valid;
    new_code = m_new_code;
    new_ratio = m_new_ratio;
    new_scale = m_new_scale;
    old_scale = m_old_scale;
    old_ratio = m_old_ratio;
    old_code = m_old_code;
    codes = m_codes;
    spc = m_spc;
    settle_left = m_settle_left;
    pulse = 0;
    done = 0;
    error_n = 0;
    wait_n = (m_wait == 65535) ? m_wait : m_wait + 1;
    down_run = 0;
    up_run = 0;
    count_up = 0;
    count_down = 0;
    count_to = 0;
    start_entry = 0;

    accepted = m_valid && tgt_ready;
    lock_ok = (m_wait >= LOCK_BLANK) && m_sync;
    ready_out = (cfg.ready_timeout != 0) && (m_wait + 1 >= int'(cfg.ready_timeout));
    lock_out = (cfg.lock_timeout != 0) && (m_wait + 1 >= int'(cfg.lock_timeout));
    settled = m_settle_left == 0;

    if (accepted) begin
      valid = 0;
      if (m_code <= m_low) low = m_code;
    end

    case (m_state)
      M_OFF: if (cfg.enable) start_entry = 1;

      M_ENTRY_LOCK, M_DOWN_LOCK: begin
        if (lock_ok) begin
          state  = (m_state == M_ENTRY_LOCK) ? M_ENTRY_VOLT : M_DOWN_VOLT;
          valid  = 1;
          code   = m_new_code;
          slew   = int'(cfg.slew);
          wait_n = 0;
        end else if (lock_out) begin
          state = M_ERROR;
          error_n = 1;
          count_to = 1;
          if (m_state == M_DOWN_LOCK) begin
            target  = m_in_force;
            scale_n = higher(m_old_scale, m_new_scale);
          end
        end
      end

      M_ENTRY_VOLT, M_DOWN_VOLT: begin
        if (accepted) begin
          state = (m_state == M_ENTRY_VOLT) ? M_ENTRY_SETTLE : M_DOWN_SETTLE;
          settle_left = m_codes * m_spc;
        end else if (ready_out) begin
          state = M_ERROR;
          error_n = 1;
          count_to = 1;
          if (m_state == M_DOWN_VOLT) begin
            target  = m_in_force;
            scale_n = higher(m_old_scale, m_new_scale);
          end
        end
      end

      M_ENTRY_SETTLE: begin
        if (settled) begin
          state = M_IDLE;
          in_force = 0;
          target = 0;
          low = m_new_code;
          scale_n = m_new_scale;
          entry_done = 1;
          done = 1;
        end else settle_left--;
      end

      M_IDLE: begin
        if (cfg.enable) begin
          logic go_down, go_up;
          int next_down, next_up;
          next_down = !policy.valid ? m_down_run :
              !policy.throttled ? 0 : higher(m_down_run, m_down_run + 1);
          next_up = !policy.valid ? m_up_run : !policy.headroom ? 0 : m_up_run + 1;
          if (next_down > 255) next_down = 255;
          if (next_up > 255) next_up = 255;
          go_down = (m_in_force > int'(cfg.max_entry)) || (policy.valid && policy.throttled
              && next_down >= int'(cfg.down_blocks) && m_in_force > 0);
          go_up = !go_down && policy.valid && policy.headroom && next_up >= int'(cfg.up_blocks)
              && m_in_force < int'(cfg.max_entry);
          down_run = next_down;
          up_run = next_up;
          if (go_down || go_up) begin
            down_run = 0;
            up_run = 0;
            target = go_down ? m_in_force - 1 : m_in_force + 1;
            new_code = table_code(target);
            new_ratio = table_ratio(target);
            new_scale = table_scale(target);
            old_scale = m_scale;
            old_ratio = m_ratio;
            old_code = table_code(m_in_force);
            spc = int'(cfg.settle_per_code);
            wait_n = 0;
          end
          if (go_down) begin
            state   = M_DOWN_LOCK;
            codes   = distance(m_code, new_code);
            ratio_n = new_ratio;
            pulse   = 1;
          end else if (go_up) begin
            state = M_UP_VOLT;
            codes = (new_code > m_low) ? new_code - m_low : 0;
            valid = 1;
            code = new_code;
            slew = int'(cfg.slew);
            scale_n = new_scale;
          end
        end
      end

      M_UP_VOLT, M_UP_SETTLE: begin
        logic turn_back;
        turn_back = (m_target > int'(cfg.max_entry)) && m_locked
            && (m_state == M_UP_SETTLE || accepted);
        if (turn_back) begin
          state = M_DOWN_VOLT;
          target = m_in_force;
          valid = 1;
          code = m_old_code;
          slew = int'(cfg.slew);
          new_code = m_old_code;
          new_ratio = m_old_ratio;
          new_scale = m_old_scale;
          codes = distance(m_code, m_old_code);
          wait_n = 0;
        end else if (m_state == M_UP_VOLT) begin
          if (accepted) begin
            state = M_UP_SETTLE;
            settle_left = m_codes * m_spc;
          end else if (ready_out) begin
            state = M_ERROR;
            target = m_in_force;
            scale_n = higher(m_old_scale, m_new_scale);
            error_n = 1;
            count_to = 1;
          end
        end else if (settled) begin
          state = M_UP_LOCK;
          low = m_new_code;
          ratio_n = m_new_ratio;
          pulse = 1;
          wait_n = 0;
        end else settle_left--;
      end

      M_UP_LOCK: begin
        if (lock_ok) begin
          state = M_IDLE;
          in_force = m_target;
          done = 1;
          count_up = 1;
        end else if (lock_out) begin
          state = M_ERROR;
          target = m_in_force;
          ratio_n = m_old_ratio;
          pulse = 1;
          scale_n = higher(m_old_scale, m_new_scale);
          error_n = 1;
          count_to = 1;
        end
      end

      M_DOWN_SETTLE: begin
        if (settled) begin
          state = M_IDLE;
          scale_n = m_new_scale;
          count_down = m_target < m_in_force;
          in_force = m_target;
          done = 1;
        end else settle_left--;
      end

      M_ERROR: begin
        if ((error_clear || m_clear_pending) && (!m_valid || tgt_ready)) begin
          clear_pending = 0;
          if (m_entry_done) state = M_IDLE;
          else if (cfg.enable) start_entry = 1;
          else state = M_OFF;
        end else if (error_clear) clear_pending = 1;
      end

      default: state = M_OFF;
    endcase

    if (start_entry) begin
      state = M_ENTRY_LOCK;
      target = 0;
      new_code = table_code(0);
      new_ratio = table_ratio(0);
      new_scale = table_scale(0);
      codes = distance(table_code(NUM_PSTATES - 1), table_code(0));
      spc = int'(cfg.settle_per_code);
      ratio_n = table_ratio(0);
      pulse = 1;
      wait_n = 0;
    end

    if (pulse) locked = 0;
    else if (lock_ok && (m_state inside {M_ENTRY_LOCK, M_UP_LOCK, M_DOWN_LOCK})) locked = 1;
    if (!entry_done) scale_n = largest_scale();

    for (int i = 0; i < 3; i++) begin
      logic event_now;
      event_now = (i == 0) ? count_up : (i == 1) ? count_down : count_to;
      if (counter_clear[i]) m_count[i] = event_now ? 1 : 0;
      else if (event_now && m_count[i] != 65535) m_count[i]++;
    end

    m_sync = m_meta;
    m_meta = pll_lock;
    m_state = state;
    m_in_force = in_force;
    m_target = target;
    m_low = low;
    m_code = code;
    m_slew = slew;
    m_ratio = ratio_n;
    m_scale = scale_n;
    m_entry_done = entry_done;
    m_clear_pending = clear_pending;
    m_locked = locked;
    m_valid = valid;
    m_ratio_valid = pulse;
    m_done = done;
    m_error = error_n;
    m_new_code = new_code;
    m_new_ratio = new_ratio;
    m_new_scale = new_scale;
    m_old_scale = old_scale;
    m_old_ratio = old_ratio;
    m_old_code = old_code;
    m_codes = codes;
    m_spc = spc;
    m_settle_left = settle_left;
    m_wait = wait_n;
    m_down_run = down_run;
    m_up_run = up_run;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_edge();
  end

  // COMPARISON
  logic compare_on;

  always @(negedge clk) begin
    if (compare_on) begin
      logic busy;
      busy = !(m_state inside {M_OFF, M_IDLE, M_ERROR});
      if (tgt_valid !== m_valid || (m_valid && (int'(tgt_code) != m_code
          || int'(tgt_slew) != m_slew))) begin
        errors++;
        $error("cycle %0d: target valid %b code %0d slew %0d, model %b %0d %0d", cycles, tgt_valid,
               tgt_code, tgt_slew, m_valid, m_code, m_slew);
      end
      if (ratio_valid !== m_ratio_valid || int'(ratio) != m_ratio) begin
        errors++;
        $error("cycle %0d: ratio valid %b ratio %0d, model %b %0d", cycles, ratio_valid, ratio,
               m_ratio_valid, m_ratio);
      end
      if (int'(scale) != m_scale || int'(status.scale) != m_scale) begin
        errors++;
        $error("cycle %0d: scale %0d, model %0d (state %s)", cycles, scale, m_scale,
               m_state.name());
      end
      if (done_event !== m_done || error_event !== m_error) begin
        errors++;
        $error("cycle %0d: done %b error %b, model %b %b", cycles, done_event, error_event, m_done,
               m_error);
      end
      if (int'(status.in_force) != m_in_force || int'(status.target) != m_target
          || status.busy !== busy || status.error !== (m_state == M_ERROR)
          || status.entry_done !== m_entry_done) begin
        errors++;
        $error(
            "cycle %0d: status in force %0d target %0d busy %b error %b entry %b, model %0d %0d %b %b %b (state %s)",
            cycles, status.in_force, status.target, status.busy, status.error, status.entry_done,
            m_in_force, m_target, busy, m_state == M_ERROR, m_entry_done, m_state.name());
      end
      if (int'(status.up_count) != m_count[0] || int'(status.down_count) != m_count[1]
          || int'(status.timeout_count) != m_count[2]) begin
        errors++;
        $error("cycle %0d: counts %0d %0d %0d, model %0d %0d %0d", cycles, status.up_count,
               status.down_count, status.timeout_count, m_count[0], m_count[1], m_count[2]);
      end
    end
  end

  // ORDER LOG
  // Every ratio pulse and every target taken, to check the order of a step.
  int log_accept_cycle[$];
  int log_accept_code [$];
  int log_ratio_cycle [$];
  int log_ratio_value [$];

  always @(posedge clk) begin
    if (tgt_valid && tgt_ready) begin
      log_accept_cycle.push_back(cycles);
      log_accept_code.push_back(int'(tgt_code));
    end
    if (ratio_valid) begin
      log_ratio_cycle.push_back(cycles);
      log_ratio_value.push_back(int'(ratio));
    end
  end

  // +trace_from=N prints every handshake, ratio and state change from cycle N.
  int trace_from;
  model_state_e trace_state;

  initial if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;

  always @(negedge clk) begin
    if (trace_from >= 0 && cycles >= trace_from && cycles < trace_from + 3000) begin
      if (m_state != trace_state || (tgt_valid && tgt_ready) || ratio_valid || !rst_n)
        $display(
            "%0d: %s rst %b in force %0d target %0d valid %b ready %b code %0d ratio %0d/%b lock %b max %0d low %0d rail %0d high %0d",
            cycles,
            m_state.name(),
            rst_n,
            m_in_force,
            m_target,
            tgt_valid,
            tgt_ready,
            tgt_code,
            ratio,
            ratio_valid,
            pll_lock,
            cfg.max_entry,
            m_low,
            rail_low,
            ratio_high
        );
      trace_state = m_state;
    end
  end

  task automatic clear_log();
    log_accept_cycle.delete();
    log_accept_code.delete();
    log_ratio_cycle.delete();
    log_ratio_value.delete();
  endtask

  // STIMULUS
  task automatic step(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #2;
      policy = '0;
      error_clear = 1'b0;
      counter_clear = '0;
    end
  endtask

  // A monotone table, with scales that grow with the voltage.
  task automatic load_table();
    int code_now;
    int ratio_now;
    code_now  = 2600 + $urandom_range(0, 40);
    ratio_now = 20 + $urandom_range(0, 4);
    for (int i = 0; i < NUM_PSTATES; i++) begin
      cfg.table_entry[i].vcode = vcode_t'(code_now);
      cfg.table_entry[i].ratio = ratio_t'(ratio_now);
      cfg.table_entry[i].scale = scale_t'(180 + 30 * i);
      code_now += $urandom_range(0, 6) == 0 ? 0 : $urandom_range(10, 60);
      ratio_now += $urandom_range(1, 5);
    end
  endtask

  task automatic set_defaults();
    cfg = '0;
    cfg.max_entry = pstate_t'(NUM_PSTATES - 1);
    cfg.slew = 3'd2;
    cfg.settle_per_code = 8'd3;
    cfg.ready_timeout = 16'd400;
    cfg.lock_timeout = 16'd300;
    cfg.down_blocks = 8'd2;
    cfg.up_blocks = 8'd2;
    load_table();
    policy = '0;
    error_clear = 1'b0;
    counter_clear = '0;
    ready_delay = 2;
    ready_random = 1'b0;
    relock_cycles = 20;
    pll_dead = 1'b0;
  endtask

  task automatic do_reset(int cycles_low = 3);
    #1 rst_n = 1'b0;
    step(cycles_low);
    rst_n = 1'b1;
  endtask

  task automatic wait_state(model_state_e state, int limit = 20000);
    int n = 0;
    while (m_state != state && n < limit) begin
      step();
      n++;
    end
    check(m_state == state, $sformatf("state %s not reached", state.name()));
  endtask

  task automatic wait_idle(int limit = 20000);
    wait_state(M_IDLE, limit);
  endtask

  task automatic send_policy(logic throttled, logic headroom);
    policy.valid = 1'b1;
    policy.throttled = throttled;
    policy.headroom = headroom;
    step();
  endtask

  // Policy blocks until a step starts, with a few idle cycles between.
  task automatic request_step(logic up);
    int n = 0;
    while (m_state == M_IDLE && n < 300) begin
      send_policy(!up, up);
      step($urandom_range(0, 3));
      n++;
    end
  endtask

  task automatic enter();
    cfg.enable = 1'b1;
    wait_idle();
    check(status.entry_done, "entry done");
  endtask

  // Check the order of the last step from the log.
  task automatic check_step_order(logic up, int from, int to);
    int spc = int'(cfg.settle_per_code);
    if (up) begin
      check(log_accept_cycle.size() == 1 && log_ratio_cycle.size() == 1, $sformatf(
            "step up %0d to %0d: one target and one ratio", from, to));
      if (log_accept_cycle.size() == 1 && log_ratio_cycle.size() == 1) begin
        int settle = distance(table_code(to), table_code(from)) * spc;
        check(log_accept_code[0] == table_code(to) && log_ratio_value[0] == table_ratio(to),
              "step up values");
        check(log_ratio_cycle[0] == log_accept_cycle[0] + settle + 2, $sformatf(
              "step up ratio %0d cycles after the target, settle %0d",
              log_ratio_cycle[0] - log_accept_cycle[0],
              settle
              ));
      end
    end else begin
      check(log_accept_cycle.size() == 1 && log_ratio_cycle.size() == 1, $sformatf(
            "step down %0d to %0d: one ratio and one target", from, to));
      if (log_accept_cycle.size() == 1 && log_ratio_cycle.size() == 1) begin
        check(log_accept_code[0] == table_code(to) && log_ratio_value[0] == table_ratio(to),
              "step down values");
        check(log_accept_cycle[0] > log_ratio_cycle[0] + LOCK_BLANK,
              "step down target after the ratio lock");
      end
    end
    clear_log();
  endtask

  // TESTS
  task automatic test_steps();
    enter();
    clear_log();
    for (int i = 0; i < NUM_PSTATES - 1; i++) begin
      ready_delay   = $urandom_range(0, 5);
      relock_cycles = $urandom_range(1, 60);
      request_step(1'b1);
      wait_idle();
      check(int'(status.in_force) == i + 1, $sformatf("in force %0d after a step up", i + 1));
      check_step_order(1'b1, i, i + 1);
    end
    request_step(1'b1);
    check(m_state == M_IDLE && int'(status.in_force) == NUM_PSTATES - 1, "no step above 7");
    for (int i = NUM_PSTATES - 1; i > 0; i--) begin
      ready_delay   = $urandom_range(0, 5);
      relock_cycles = $urandom_range(1, 60);
      request_step(1'b0);
      wait_idle();
      check(int'(status.in_force) == i - 1, $sformatf("in force %0d after a step down", i - 1));
      check_step_order(1'b0, i, i - 1);
    end
    check(status.up_count == 16'(NUM_PSTATES - 1) && status.down_count == 16'(NUM_PSTATES - 1),
          "step counts");
  endtask

  // Dwell: a step waits for down_blocks or up_blocks policy blocks in a row.
  task automatic test_dwell();
    cfg.down_blocks = 8'd3;
    cfg.up_blocks   = 8'd4;
    enter();
    send_policy(1'b0, 1'b1);
    send_policy(1'b0, 1'b1);
    send_policy(1'b0, 1'b0);
    send_policy(1'b0, 1'b1);
    send_policy(1'b0, 1'b1);
    send_policy(1'b0, 1'b1);
    step(3);
    check(m_state == M_IDLE, "no step before four headroom blocks in a row");
    send_policy(1'b0, 1'b1);
    check(m_state == M_UP_VOLT, "step up on the fourth headroom block");
    wait_idle();
    send_policy(1'b1, 1'b0);
    send_policy(1'b1, 1'b0);
    check(m_state == M_IDLE, "no step down before three throttled blocks");
    send_policy(1'b1, 1'b0);
    check(m_state == M_DOWN_LOCK, "step down on the third throttled block");
    wait_idle();
  endtask

  task automatic test_up_ready_timeout();
    enter();
    request_step(1'b1);
    wait_idle();
    clear_log();
    ready_delay = NEVER;
    cfg.ready_timeout = 16'd50;
    request_step(1'b1);
    check(m_state == M_UP_VOLT, "step up started");
    wait_state(M_ERROR);
    check(status.error && status.timeout_count == 16'd1, "ready timeout sets the error");
    check(tgt_valid, "the target stays pending after the timeout");
    check(int'(status.in_force) == 1 && int'(ratio) == table_ratio(1), "old ratio kept");
    check(int'(scale) == higher(table_scale(1), table_scale(2)), "higher scale after a timeout");
    step(20);
    send_policy(1'b0, 1'b1);
    send_policy(1'b1, 1'b0);
    check(m_state == M_ERROR, "no transition in error");
    error_clear = 1'b1;
    step();
    step(5);
    check(m_state == M_ERROR, "a clear waits for the pending target");
    ready_delay = 0;
    step(3);
    check(m_state == M_IDLE, "error left once the target was taken");
    check(log_ratio_cycle.size() == 0, "no ratio sent after a ready timeout");
    // the late higher target leaves the lowest voltage low: the next step up
    // waits the whole settle time
    clear_log();
    ready_delay = 1;
    request_step(1'b1);
    wait_idle();
    check_step_order(1'b1, 1, 2);
  endtask

  task automatic test_down_lock_timeout();
    enter();
    repeat (3) begin
      request_step(1'b1);
      wait_idle();
    end
    clear_log();
    cfg.lock_timeout = 16'd60;
    pll_dead = 1'b1;
    request_step(1'b0);
    check(m_state == M_DOWN_LOCK, "step down started");
    wait_state(M_ERROR);
    check(int'(status.in_force) == 3 && int'(ratio) == table_ratio(2),
          "old entry in force and the lower ratio after a lock timeout");
    check(log_accept_cycle.size() == 0, "no voltage sent after a lock timeout");
    check(int'(scale) == higher(table_scale(3), table_scale(2)), "higher scale kept");
    step(30);
    check(!tgt_valid && m_state == M_ERROR, "held in error");
    pll_dead = 1'b0;
    step(40);
    error_clear = 1'b1;
    step();
    check(m_state == M_IDLE, "error cleared");
    clear_log();
    // step up again: the ratio of the step down was never confirmed
    request_step(1'b1);
    wait_idle();
    check(int'(status.in_force) == 4, "up at entry 4");
    request_step(1'b0);
    wait_idle();
    request_step(1'b0);
    wait_idle();
    request_step(1'b0);
    wait_idle();
    check(int'(status.in_force) == 1, "down to entry 1");
    check(status.down_count == 16'd3 && status.timeout_count == 16'd1, "counts after the recovery");
  endtask

  task automatic test_up_lock_timeout();
    enter();
    request_step(1'b1);
    wait_idle();
    cfg.lock_timeout = 16'd40;
    pll_dead = 1'b1;
    request_step(1'b1);
    wait_state(M_ERROR);
    check(int'(status.in_force) == 1 && int'(ratio) == table_ratio(1),
          "old ratio sent again after a lock timeout of a step up");
    pll_dead = 1'b0;
    error_clear = 1'b1;
    step();
    // the PLL is still relocking, so a step up is not turned back
    request_step(1'b1);
    cfg.max_entry = 3'd1;
    wait_idle();
    check(int'(status.in_force) == 2 && status.up_count == 16'd2, "the step up completes");
    step();
    check(m_state == M_DOWN_LOCK, "the lowered maximum steps down at once");
    wait_idle();
    check(int'(status.in_force) == 1, "back down to the maximum");
    check(status.up_count == 16'd2 && status.down_count == 16'd1,
          "a completed step and a step down");
  endtask

  // The maximum is lowered in every phase of a step up.
  task automatic test_max_lowered();
    enter();
    request_step(1'b1);
    wait_idle();
    // in UP_VOLT, the target still pending
    ready_delay = 12;
    request_step(1'b1);
    step(3);
    check(m_state == M_UP_VOLT, "target pending");
    cfg.max_entry = 3'd1;
    wait_idle();
    check(int'(status.in_force) == 1 && int'(ratio) == table_ratio(1), "turned back from UP_VOLT");
    check(status.up_count == 16'd1, "a turned-back step is not counted");
    // in UP_SETTLE
    cfg.max_entry = 3'd7;
    ready_delay = 1;
    cfg.settle_per_code = 8'd20;
    request_step(1'b1);
    wait_state(M_UP_SETTLE);
    step(15);
    cfg.max_entry = 3'd1;
    wait_idle();
    check(int'(status.in_force) == 1 && int'(ratio) == table_ratio(1),
          "turned back from UP_SETTLE");
    check(int'(tgt_code) == table_code(1), "old voltage sent again");
    // in UP_LOCK: completes and then steps down
    cfg.max_entry = 3'd7;
    cfg.settle_per_code = 8'd3;
    relock_cycles = 40;
    request_step(1'b1);
    wait_state(M_UP_LOCK);
    cfg.max_entry = 3'd1;
    wait_idle();
    check(int'(status.in_force) == 2, "the step up completes after its ratio was sent");
    step();
    check(m_state == M_DOWN_LOCK, "the step down starts at once");
    wait_idle();
    check(int'(status.in_force) == 1, "down at the maximum");
    // far below the entry in force: one step after another
    cfg.max_entry = 3'd7;
    repeat (5) begin
      request_step(1'b1);
      wait_idle();
    end
    check(int'(status.in_force) == 6, "at entry 6");
    cfg.max_entry = 3'd2;
    for (int n = 0; n < 20000 && !(m_state == M_IDLE && int'(status.in_force) == 2); n++) step();
    check(int'(status.in_force) == 2, "stepped down to the lowered maximum");
    step(40);
    check(m_state == M_IDLE, "no step below the maximum without a policy");
  endtask

  // Reset in every phase of both steps, then at the highest entry.
  task automatic test_reset_mid();
    model_state_e phases[] = '{
        M_UP_VOLT,
        M_UP_SETTLE,
        M_UP_LOCK,
        M_DOWN_LOCK,
        M_DOWN_VOLT,
        M_DOWN_SETTLE,
        M_ENTRY_LOCK,
        M_ENTRY_VOLT,
        M_ENTRY_SETTLE
    };
    cfg.settle_per_code = 8'd6;
    ready_delay = 4;
    relock_cycles = 30;
    foreach (phases[p]) begin
      enter();
      if (phases[p] inside {M_ENTRY_LOCK, M_ENTRY_VOLT, M_ENTRY_SETTLE}) begin
        do_reset();
        cfg.enable = 1'b1;
      end else begin
        repeat (3) begin
          request_step(1'b1);
          wait_idle();
        end
        request_step(phases[p] inside {M_UP_VOLT, M_UP_SETTLE, M_UP_LOCK});
      end
      wait_state(phases[p]);
      step($urandom_range(0, 4));
      do_reset($urandom_range(1, 4));
      check(!tgt_valid && !ratio_valid, "outputs idle after reset");
      step(5);
      check(m_state == M_ENTRY_LOCK || !cfg.enable, "entry sequence after reset");
      wait_idle();
      check(int'(status.in_force) == 0 && int'(ratio) == table_ratio(0), "entry 0 in force");
      cfg.enable = 1'b0;
      do_reset();
    end
    // highest entry
    enter();
    for (int i = 0; i < NUM_PSTATES - 1; i++) begin
      request_step(1'b1);
      wait_idle();
    end
    check(int'(status.in_force) == NUM_PSTATES - 1, "at the highest entry");
    do_reset();
    check(int'(scale) == 256, "scale 1.0 in the first cycle after reset");
    step();
    check(int'(scale) == largest_scale(), "largest scale of the table until the entry is done");
    step(10);
    check(m_state == M_ENTRY_LOCK || m_state == M_ENTRY_VOLT, "entry runs");
    wait_idle();
    check(int'(scale) == table_scale(0), "entry 0 scale once the entry is done");
  endtask

  // Scales in no order, so that the higher of two is not always the new one.
  task automatic test_scale();
    for (int i = 0; i < NUM_PSTATES; i++)
      cfg.table_entry[i].scale = scale_t'($urandom_range(100, 1023));
    cfg.settle_per_code = 8'd4;
    cfg.enable = 1'b1;
    step(2);
    check(int'(scale) == largest_scale(), "largest scale during the entry");
    wait_idle();
    for (int i = 0; i < 4; i++) begin
      check(int'(scale) == table_scale(i), "old scale before the step");
      send_policy(1'b0, 1'b1);
      send_policy(1'b0, 1'b1);
      check(m_state == M_UP_VOLT && tgt_valid, "step up sends its target");
      while (m_state != M_IDLE) begin
        check(int'(scale) == table_scale(i + 1),
              "new scale from the first target cycle of a step up");
        step();
      end
    end
    for (int i = 4; i > 1; i--) begin
      request_step(1'b0);
      while (m_state != M_IDLE) begin
        check(int'(scale) == table_scale(i), "old scale kept through a step down");
        step();
      end
      check(int'(scale) == table_scale(i - 1), "new scale at the end of the down settle");
    end
  endtask

  // Entry errors, the clear and its pending target, disable during the entry.
  task automatic test_entry();
    cfg.lock_timeout = 16'd30;
    pll_dead = 1'b1;
    cfg.enable = 1'b1;
    wait_state(M_ERROR);
    check(!status.entry_done && status.timeout_count == 16'd1, "entry lock timeout");
    pll_dead = 1'b0;
    step(30);
    error_clear = 1'b1;
    step();
    check(m_state == M_ENTRY_LOCK, "entry restarts after the clear");
    ready_delay = NEVER;
    cfg.ready_timeout = 16'd25;
    wait_state(M_ERROR);
    check(tgt_valid, "entry target pending");
    cfg.enable  = 1'b0;
    error_clear = 1'b1;
    step();
    ready_delay = 3;
    step(8);
    check(m_state == M_OFF, "clear taken after the target, disabled, so off");
    cfg.enable = 1'b1;
    step(3);
    cfg.enable = 1'b0;
    wait_idle();
    check(status.entry_done, "entry completes when disabled meanwhile");
    send_policy(1'b0, 1'b1);
    send_policy(1'b0, 1'b1);
    send_policy(1'b0, 1'b1);
    step(3);
    check(m_state == M_IDLE && status.in_force == '0, "no policy while disabled");
    cfg.max_entry = 3'd0;
    step(3);
    cfg.enable = 1'b1;
    cfg.max_entry = 3'd7;
    // a clear outside the error is ignored, a clear in the timeout cycle too
    error_clear = 1'b1;
    step();
    check(m_state == M_IDLE, "clear outside error");
  endtask

  task automatic test_counters();
    enter();
    repeat (2) begin
      request_step(1'b1);
      wait_idle();
    end
    request_step(1'b1);
    wait_state(M_UP_LOCK);
    while (m_state == M_UP_LOCK) step();
    // the step completes in the cycle that ended, its count shows now
    counter_clear = 3'b111;
    step();
    check(status.up_count == 16'd0 && status.down_count == 16'd0, "counters cleared");
    request_step(1'b0);
    wait_state(M_DOWN_SETTLE);
    while (!(m_state == M_DOWN_SETTLE && m_settle_left == 0)) step();
    counter_clear = 3'b010;
    step();
    check(status.down_count == 16'd1, "a clear meeting an increment leaves 1");
  endtask

  // Everything at random, with resets. The policy runs in phases that mostly
  // step up or mostly step down.
  int stat_done;
  int stat_error;
  int stat_turned_back;
  int stat_reset;
  int stat_highest;

  always @(negedge clk) begin
    if (rst_n) begin
      if (done_event) stat_done++;
      if (error_event) stat_error++;
      if (m_state inside {M_UP_VOLT, M_UP_SETTLE} && m_locked && m_target > int'(cfg.max_entry)
          && (m_state == M_UP_SETTLE || (tgt_valid && tgt_ready)))
        stat_turned_back++;
      if (m_in_force == NUM_PSTATES - 1 && m_state == M_IDLE) stat_highest++;
    end
  end

  task automatic test_random(int length, logic with_resets);
    int up_share = 50;
    cfg.settle_per_code = 8'($urandom_range(0, 8));
    cfg.ready_timeout = 16'd300;
    cfg.lock_timeout = 16'd300;
    cfg.down_blocks = 8'd1;
    cfg.up_blocks = 8'd1;
    cfg.enable = 1'b1;
    for (int n = 0; n < length; n++) begin
      if ($urandom_range(0, 3000) == 0) up_share = $urandom_range(0, 100);
      if ($urandom_range(0, 30) == 0) begin
        policy.valid = 1'b1;
        policy.throttled = $urandom_range(1, 100) > up_share;
        policy.headroom = !policy.throttled && ($urandom_range(0, 5) != 0);
      end
      if ($urandom_range(0, 4000) == 0) cfg.max_entry = pstate_t'($urandom_range(0, 7));
      if ($urandom_range(0, 1500) == 0) cfg.max_entry = pstate_t'(NUM_PSTATES - 1);
      if ($urandom_range(0, 600) == 0)
        ready_delay = ($urandom_range(0, 15) == 0) ? NEVER : $urandom_range(0, 8);
      if ($urandom_range(0, 600) == 0) relock_cycles = $urandom_range(1, 120);
      if ($urandom_range(0, 8000) == 0) pll_dead = 1'b1;
      if (pll_dead && $urandom_range(0, 300) == 0) pll_dead = 1'b0;
      if ($urandom_range(0, 900) == 0) ready_random = ~ready_random;
      if ($urandom_range(0, 300) == 0) error_clear = 1'b1;
      if ($urandom_range(0, 2000) == 0) counter_clear = 3'($urandom);
      if ($urandom_range(0, 10000) == 0) cfg.enable = ~cfg.enable;
      if (!cfg.enable && $urandom_range(0, 500) == 0) cfg.enable = 1'b1;
      if ($urandom_range(0, 3000) == 0) begin
        cfg.ready_timeout = 16'($urandom_range(0, 9) == 0 ? 0 : $urandom_range(1, 300));
        cfg.lock_timeout  = 16'($urandom_range(0, 9) == 0 ? 0 : $urandom_range(1, 300));
      end
      if ($urandom_range(0, 3000) == 0) cfg.down_blocks = 8'($urandom_range(0, 3));
      if ($urandom_range(0, 3000) == 0) cfg.up_blocks = 8'($urandom_range(0, 3));
      if (with_resets && $urandom_range(0, 8000) == 0) begin
        #1 rst_n = 1'b0;
        step($urandom_range(1, 3));
        rst_n = 1'b1;
        stat_reset++;
      end
      step();
    end
    $display("traffic: done %0d, timeouts %0d, turned back %0d, resets %0d, idle at the top %0d",
             stat_done, stat_error, stat_turned_back, stat_reset, stat_highest);
  endtask

  // TEST SELECTION
  string test_name;

  initial begin
    errors = 0;
    cycles = 0;
    compare_on = 1'b0;
    valid_cycles = 0;
    tgt_ready = 1'b0;
    stat_done = 0;
    stat_error = 0;
    stat_turned_back = 0;
    stat_reset = 0;
    stat_highest = 0;
    drop_in = 0;
    rise_in = 0;
    set_defaults();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";

    // The rail and the PLL start at the highest entry, as after a reset of
    // this block alone.
    pll_lock = 1'b1;
    rail_low = table_code(NUM_PSTATES - 1);
    rise = 1'b0;
    rise_target = 0;
    rise_left = 0;
    ratio_high = table_ratio(NUM_PSTATES - 1);
    ratio_last = ratio_high;
    relock = 1'b0;
    dropped = 1'b0;
    relock_age = 0;

    // The unit starts from random values, so the reset needs an edge before
    // the first clock.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #(3 * CLK_HALF);
    compare_on = 1'b1;
    step(3);
    rst_n = 1'b1;

    case (test_name)
      "steps": test_steps();
      "dwell": test_dwell();
      "up_ready_timeout": test_up_ready_timeout();
      "down_lock_timeout": test_down_lock_timeout();
      "up_lock_timeout": test_up_lock_timeout();
      "max_lowered": test_max_lowered();
      "reset_mid": test_reset_mid();
      "scale": test_scale();
      "entry": test_entry();
      "counters": test_counters();
      "random": test_random(150000, 1'b0);
      "reset": test_random(150000, 1'b1);
      default: begin
        errors++;
        $error("unknown test %s", test_name);
      end
    endcase

    step(4);
    if (errors == 0) $display("TB_RESULT: PASS");
    else $display("TB_RESULT: FAIL %0d errors", errors);
    $finish;
  end

endmodule
