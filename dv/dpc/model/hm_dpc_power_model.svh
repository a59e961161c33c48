// Power path of the reference model: energy estimate, averages, limit loops and P-state sequencer.
`define HM_DPC_POWER_MODEL

// DOUBLE-PRECISION PI LOOPS
// The three loops of the power document without quantization: the error is
// taken as (limit - average) / 256 with no floor, and the integrator and the
// output are real. The integrator is copied from the integer loop every
// SyncUpdates updates and whenever the two take different anti-windup
// decisions, so that the bound below holds between copies:
//   u_int <= u_double < u_int + 1 + (kp + K) / 4096
// where K is the sum of ki over the updates since the last copy in which
// the integrator was not held.
class hm_dpc_pi_double;

  localparam int unsigned SyncUpdates = 32;

  real         integ[NUM_WINDOWS];  // budget units
  real         out[NUM_WINDOWS];
  int unsigned selected;
  int unsigned since_sync[NUM_WINDOWS];
  real         drift[NUM_WINDOWS];  // sum of ki since the copy, over updates that moved the integrator

  // Statistics
  longint unsigned compared;
  longint unsigned skipped;  // updates with a different anti-windup decision
  longint unsigned violations;
  real             worst_low;  // largest u_double - u_int seen, in units of the bound
  real             worst_high;  // largest u_int - u_double seen, budget units

  function new();
    compared = 0;
    skipped = 0;
    violations = 0;
    worst_low = 0.0;
    worst_high = 0.0;
    reset();
  endfunction

  function void reset();
    foreach (integ[w]) begin
      integ[w] = real'(BUDGET_MAX);
      out[w] = real'(BUDGET_MAX);
      since_sync[w] = 0;
      drift[w] = 0.0;
    end
    selected = 0;
  endfunction

  static function real clamp_real(real value, real low, real high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // One update. held_int, u_int and integ_int are the integer loop's
  // decisions and results of the same update, integ_int in Q12.
  function void step(hm_dpc_cfg_t cfg, longint average[NUM_WINDOWS], bit held_int[NUM_WINDOWS],
                     int unsigned u_int[NUM_WINDOWS], longint integ_int[NUM_WINDOWS]);
    real x;
    real p;
    real bound;
    bit  clamped;
    bit  margin;
    bit  held;
    real out_prev[NUM_WINDOWS];
    out_prev = out;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      x = clamp_real(real'(longint'(cfg.limit[w]) - average[w]) / 256.0, -32768.0, 32767.0);
      p = real'(cfg.kp[w]) * x / 4096.0;
      clamped = (p + integ[w] < 0.0) || (p + integ[w] > real'(BUDGET_MAX));
      margin = (w != selected) && (out_prev[w] > out_prev[selected] + real'(cfg.windup_margin));
      held = clamped || margin;
      if (!held) begin
        integ[w] = clamp_real(integ[w] + real'(cfg.ki[w]) * x / 4096.0, 0.0, real'(BUDGET_MAX));
        drift[w] += real'(cfg.ki[w]);
      end
      out[w] = clamp_real(p + integ[w], 0.0, real'(BUDGET_MAX));
      since_sync[w]++;

      if (held != held_int[w]) begin
        skipped++;
        since_sync[w] = SyncUpdates;
      end else begin
        compared++;
        bound = 1.0 + (real'(cfg.kp[w]) + drift[w]) / 4096.0;
        if (real'(u_int[w]) - out[w] > worst_high) worst_high = real'(u_int[w]) - out[w];
        if ((out[w] - real'(u_int[w])) / bound > worst_low) worst_low = (out[w] - real'(u_int[w])) / bound;
        if (real'(u_int[w]) > out[w] + 1.0e-9 || out[w] >= real'(u_int[w]) + bound) begin
          violations++;
          hm_tb_pkg::tb_error($sformatf(
                              "PI loop %0d: integer output %0d, double-precision %0.4f, bound %0.4f after %0d updates",
                              w, u_int[w], out[w], bound, since_sync[w]));
        end
      end

      // Copy of the integer loop
      if (since_sync[w] >= SyncUpdates) begin
        integ[w] = real'(integ_int[w]) / 4096.0;
        out[w] = real'(u_int[w]);
        since_sync[w] = 0;
        drift[w] = 0.0;
      end
    end
    selected = 0;
    for (int w = 1; w < NUM_WINDOWS; w++) if (out[w] < out[selected]) selected = w;
  endfunction

  // The limit was off: both loops restart from the full budget.
  function void restart();
    reset();
  endfunction

endclass

class hm_dpc_power_model extends hm_dpc_power_path;

  // BLOCK CYCLES OF THE ONCE-A-BLOCK WORK
  localparam int unsigned EnergyCycle = 3;  // E set
  localparam int unsigned AverageCycle[NUM_WINDOWS] = '{6, 9, 12};  // A[w] written
  localparam int unsigned ValidCycle = 13;  // average_valid, update cycle j = 0
  localparam int unsigned OutputCycle[NUM_WINDOWS] = '{20, 24, 28};  // u[w] written
  localparam int unsigned PolicyCycle = 29;  // budget, selected, flags written
  localparam longint IntegMax = longint'(BUDGET_MAX) * 4096;
  localparam int unsigned LockBlank = 8;

  // ENERGY
  longint unsigned raw_sum;  // block under way
  int unsigned     scale_block;
  longint unsigned raw_done;  // block k, from cycle 1 of block k+1
  int unsigned     scale_done;
  bit              work_due;  // the once-a-block work runs in this block
  longint unsigned energy_q;  // status_o.block_energy
  longint          acc[NUM_WINDOWS];
  longint          average_q[NUM_WINDOWS];

  // LIMIT
  longint          integ[NUM_WINDOWS];  // Q12
  int unsigned     u_q[NUM_WINDOWS];
  int unsigned     u_next[NUM_WINDOWS];
  longint          integ_next[NUM_WINDOWS];
  bit              held_next[NUM_WINDOWS];
  bit              enable_sampled;
  int unsigned     selected_q;
  int unsigned     requested_q;
  int unsigned     demand_sum;
  int unsigned     throttle_acc;
  int unsigned     throttle_level;
  bit              policy_valid_q;
  bit              policy_throttled_q;
  bit              policy_headroom_q;
  hm_dpc_pi_double pi_double;
  longint          sampled_average[NUM_WINDOWS];

  // P-STATE
  typedef enum int {
    PS_OFF,
    PS_ENTRY_LOCK,
    PS_ENTRY_VOLT,
    PS_ENTRY_SETTLE,
    PS_IDLE,
    PS_UP_VOLT,
    PS_UP_SETTLE,
    PS_UP_LOCK,
    PS_DOWN_LOCK,
    PS_DOWN_VOLT,
    PS_DOWN_SETTLE,
    PS_ERROR
  } pstate_e;

  pstate_e         state;
  int unsigned     in_force;
  int unsigned     target;
  int unsigned     low_code;
  int unsigned     tgt_code;
  int unsigned     tgt_slew;
  int unsigned     ratio;
  bit              ratio_valid;
  int unsigned     scale;
  int unsigned     new_code;
  int unsigned     new_ratio;
  int unsigned     new_scale;
  int unsigned     old_code;
  int unsigned     old_ratio;
  int unsigned     old_scale;
  int unsigned     settle_codes;
  int unsigned     settle_per_code;
  int unsigned     settle_left;
  bit              ratio_locked;
  bit              turning;  // a turned-back step up runs in the down states
  int unsigned     wait_count;
  int unsigned     down_run;
  int unsigned     up_run;
  bit              pending;
  bit              clear_seen;
  bit              entry_done;
  bit              done_event;
  bit              error_event;
  int unsigned     up_count;
  int unsigned     down_count;
  int unsigned     timeout_count;
  bit              lock_meta;
  bit              lock_sync;

  // Statistics for the tests
  longint unsigned block_updates;
  longint unsigned steps_up;
  longint unsigned steps_down;
  longint unsigned turned_back;

  // The base constructor runs reset() before pi_double exists.
  function new();
    super.new();
    pi_double = new();
    block_updates = 0;
    steps_up = 0;
    steps_down = 0;
    turned_back = 0;
  endfunction

  virtual function void reset();
    super.reset();
    raw_sum = 0;
    scale_block = 0;
    raw_done = 0;
    scale_done = 0;
    work_due = 1'b0;
    energy_q = 0;
    foreach (acc[w]) begin
      acc[w] = 0;
      average_q[w] = 0;
      integ[w] = IntegMax;
      u_q[w] = BUDGET_MAX;
      u_next[w] = BUDGET_MAX;
      integ_next[w] = IntegMax;
      held_next[w] = 1'b0;
      sampled_average[w] = 0;
    end
    enable_sampled = 1'b0;
    selected_q = 0;
    requested_q = 0;
    demand_sum = 0;
    throttle_acc = 0;
    throttle_level = 0;
    policy_valid_q = 1'b0;
    policy_throttled_q = 1'b0;
    policy_headroom_q = 1'b0;
    if (pi_double != null) pi_double.reset();

    state = PS_OFF;
    in_force = 0;
    target = 0;
    low_code = 0;
    tgt_code = 0;
    tgt_slew = 0;
    ratio = 0;
    ratio_valid = 1'b0;
    scale = SCALE_RESET;
    new_code = 0;
    new_ratio = 0;
    new_scale = 0;
    old_code = 0;
    old_ratio = 0;
    old_scale = 0;
    settle_codes = 0;
    settle_per_code = 0;
    settle_left = 0;
    ratio_locked = 1'b0;
    turning = 1'b0;
    wait_count = 0;
    down_run = 0;
    up_run = 0;
    pending = 1'b0;
    clear_seen = 1'b0;
    entry_done = 1'b0;
    done_event = 1'b0;
    error_event = 1'b0;
    up_count = 0;
    down_count = 0;
    timeout_count = 0;
    lock_meta = 1'b0;
    lock_sync = 1'b0;
  endfunction

  // COMBINATIONAL VALUES OF THE CYCLE
  virtual function void comb(hm_dpc_in_t in, ref hm_dpc_cycle_t c);
    c.power_budget = budget_q;
    c.irq_event[IRQ_PSTATE_DONE] = done_event;
    c.irq_event[IRQ_PSTATE_ERROR] = error_event;
  endfunction

  function bit target_valid();
    return state inside {PS_ENTRY_VOLT, PS_UP_VOLT, PS_DOWN_VOLT} || (state == PS_ERROR && pending);
  endfunction

  function bit busy();
    return !(state inside {PS_OFF, PS_IDLE, PS_ERROR});
  endfunction

  virtual function void pins(ref hm_dpc_out_t out);
    out.power_pins_known = 1'b1;
    out.tgt_valid = target_valid();
    out.tgt_code = VCODE_BITS'(tgt_code);
    out.tgt_slew = SLEW_BITS'(tgt_slew);
    out.ratio = RATIO_BITS'(ratio);
    out.ratio_valid = ratio_valid;
  endfunction

  virtual function bit pstate_events_known();
    return 1'b1;
  endfunction

  virtual function bit budget_known();
    return 1'b1;
  endfunction

  // HELPERS
  static function int unsigned table_max_scale(hm_dpc_cfg_t cfg);
    int unsigned m;
    m = 0;
    for (int p = 0; p < NUM_PSTATES; p++) if (cfg.table_scale[p] > m) m = cfg.table_scale[p];
    return m;
  endfunction

  static function int unsigned distance(int unsigned a, int unsigned b);
    return (a > b) ? a - b : b - a;
  endfunction

  static function int unsigned saturate(int unsigned value, int unsigned maximum);
    return (value > maximum) ? maximum : value;
  endfunction

  static function int unsigned count_step(int unsigned count, bit clear, bit increment);
    if (clear) return increment ? 1 : 0;
    return saturate(count + increment, 16'hFFFF);
  endfunction

  // REGISTER UPDATES AT THE END OF THE CYCLE
  virtual function void update(hm_dpc_in_t in, hm_dpc_cycle_t c);
    int unsigned scale_now;
    bit          valid_now;
    bit          throttled_now;
    bit          headroom_now;
    scale_now = scale;
    valid_now = policy_valid_q;
    throttled_now = policy_throttled_q;
    headroom_now = policy_headroom_q;
    if (c.block_start) blocks++;
    update_pstate(in, c, valid_now, throttled_now, headroom_now);
    update_limit(c);
    update_energy(c, scale_now);
  endfunction

  // ENERGY
  function void update_energy(hm_dpc_cycle_t c, int unsigned scale_now);
    longint unsigned cycle_energy;
    longint          diff;
    int unsigned     shift;

    cycle_energy = c.cfg.static_energy;
    for (int e = 0; e < NUM_ENGINES; e++) if (c.grant[e]) cycle_energy += c.cfg.weight[c.issue_class[e]];

    if (c.block_start) begin
      raw_done = raw_sum;
      scale_done = scale_block;
      work_due = blocks >= 2;
      raw_sum = cycle_energy;
      scale_block = scale_now;
    end else begin
      raw_sum += cycle_energy;
      if (scale_now > scale_block) scale_block = scale_now;
    end

    if (!work_due) return;
    if (c.block_cycle == EnergyCycle) energy_q = (raw_done * scale_done) >> SCALE_FRAC_BITS;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (c.block_cycle != AverageCycle[w]) continue;
      shift = saturate(c.cfg.shift[w], SHIFT_MAX);
      diff = longint'(energy_q << SHIFT_MAX) - acc[w];
      acc[w] += diff >>> shift;
      average_q[w] = acc[w] >>> SHIFT_MAX;
    end
    if (c.block_cycle == AverageCycle[NUM_WINDOWS-1]) block_updates++;
  endfunction

  // LIMIT
  function void update_limit(hm_dpc_cycle_t c);
    int unsigned budget_max;
    int unsigned best;

    // Requested activity over the block
    if (c.block_start) begin
      requested_q = demand_sum >> BUDGET_FRAC_BITS;
      demand_sum = c.demand;
    end else begin
      demand_sum += c.demand;
    end

    policy_valid_q = 1'b0;
    if (!work_due) return;

    if (c.block_cycle == ValidCycle) begin
      enable_sampled = c.cfg.limit_en;
      foreach (sampled_average[w]) sampled_average[w] = average_q[w];
      if (enable_sampled) loops(c.cfg);
    end

    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (c.block_cycle == OutputCycle[w] && enable_sampled) begin
        integ[w] = integ_next[w];
        u_q[w] = u_next[w];
      end
    end

    if (c.block_cycle == PolicyCycle) begin
      budget_max = saturate(c.cfg.budget_max, BUDGET_MAX);
      policy_throttled_q = budget_q < requested_q;
      policy_headroom_q = budget_q > requested_q + c.cfg.up_margin;
      throttle_acc = int'(int'(throttle_acc) + ((int'(policy_throttled_q ? 4096 : 0) - int'(throttle_acc)) >>> 4));
      throttle_level = throttle_acc >> 4;
      if (enable_sampled) begin
        best = 0;
        for (int w = 1; w < NUM_WINDOWS; w++) if (u_q[w] < u_q[best]) best = w;
        selected_q = best;
        budget_q = (u_q[best] < budget_max) ? u_q[best] : budget_max;
      end else begin
        foreach (integ[w]) begin
          integ[w] = IntegMax;
          u_q[w] = BUDGET_MAX;
        end
        selected_q = 0;
        budget_q = budget_max;
        pi_double.restart();
      end
      policy_valid_q = 1'b1;
    end
  endfunction

  // The three PI loops of one update, from the averages of update cycle 0.
  function void loops(hm_dpc_cfg_t cfg);
    longint e;
    longint x;
    longint p;
    longint d;
    longint sum;
    bit     clamped;
    bit     margin;
    longint out;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      e = longint'(cfg.limit[w]) - average_q[w];
      x = e >>> 8;
      if (x > 32767) x = 32767;
      if (x < -32768) x = -32768;
      p = longint'(cfg.kp[w]) * x;
      d = longint'(cfg.ki[w]) * x;
      clamped = (p + integ[w] < 0) || (p + integ[w] > IntegMax);
      margin = (w != selected_q) && (u_q[w] > u_q[selected_q] + cfg.windup_margin);
      held_next[w] = clamped || margin;
      integ_next[w] = integ[w];
      if (!held_next[w]) begin
        sum = integ[w] + d;
        integ_next[w] = (sum < 0) ? 0 : (sum > IntegMax) ? IntegMax : sum;
      end
      out = (p + integ_next[w]) >>> 12;
      u_next[w] = (out < 0) ? 0 : (out > BUDGET_MAX) ? BUDGET_MAX : int'(out);
    end
    pi_double.step(cfg, average_q, held_next, u_next, integ_next);
  endfunction

  // P-STATE
  function void start_entry(hm_dpc_cfg_t cfg);
    new_code = cfg.table_vcode[0];
    new_ratio = cfg.table_ratio[0];
    new_scale = cfg.table_scale[0];
    settle_per_code = cfg.settle_per_code;
    settle_codes = distance(cfg.table_vcode[NUM_PSTATES-1], cfg.table_vcode[0]);
    in_force = 0;
    target = 0;
    send_ratio(new_ratio);
    state = PS_ENTRY_LOCK;
  endfunction

  function void send_ratio(int unsigned value);
    ratio = value;
    ratio_valid = 1'b1;
    ratio_locked = 1'b0;
    wait_count = 0;
  endfunction

  function void send_target(int unsigned code, hm_dpc_cfg_t cfg);
    tgt_code = code;
    tgt_slew = cfg.slew;
    wait_count = 0;
  endfunction

  function void latch_step(hm_dpc_cfg_t cfg, int unsigned next_entry);
    new_code = cfg.table_vcode[next_entry];
    new_ratio = cfg.table_ratio[next_entry];
    new_scale = cfg.table_scale[next_entry];
    old_code = cfg.table_vcode[in_force];
    old_ratio = ratio;
    old_scale = scale;
    settle_per_code = cfg.settle_per_code;
    target = next_entry;
    down_run = 0;
    up_run = 0;
  endfunction

  function void start_up(hm_dpc_cfg_t cfg);
    latch_step(cfg, in_force + 1);
    settle_codes = (new_code > low_code) ? new_code - low_code : 0;
    send_target(new_code, cfg);
    scale = new_scale;
    state = PS_UP_VOLT;
  endfunction

  function void start_down(hm_dpc_cfg_t cfg);
    latch_step(cfg, in_force - 1);
    settle_codes = distance(tgt_code, new_code);
    send_ratio(new_ratio);
    state = PS_DOWN_LOCK;
  endfunction

  // A step up above the maximum goes back to the old entry's voltage and
  // ends with the old entry's scale.
  function void turn_back(hm_dpc_cfg_t cfg);
    settle_codes = distance(tgt_code, old_code);
    turning = 1'b1;
    target = in_force;
    send_target(old_code, cfg);
    state = PS_DOWN_VOLT;
    turned_back++;
  endfunction

  function void timeout_to_error(bit with_target);
    turning = 1'b0;
    pending = with_target;
    clear_seen = 1'b0;
    if (entry_done) scale = (old_scale > new_scale) ? old_scale : new_scale;
    target = in_force;
    error_event = 1'b1;
    state = PS_ERROR;
  endfunction

  function void take_target();
    if (tgt_code <= low_code) low_code = tgt_code;
  endfunction

  function void update_pstate(hm_dpc_in_t in, hm_dpc_cycle_t c, bit policy_valid,
                              bit policy_throttled, bit policy_headroom);
    bit          lock_seen;
    bit          ready_seen;
    bit          lock_accept;
    bit          lock_timeout;
    bit          ready_timeout;
    bit          counted_up;
    bit          counted_down;
    bit          counted_timeout;
    int unsigned dwell_down;
    int unsigned dwell_up;
    hm_dpc_cfg_t cfg;

    cfg = c.cfg;
    lock_seen = lock_sync;
    ready_seen = in.tgt_ready;
    lock_accept = wait_count >= LockBlank && lock_seen;
    lock_timeout = !lock_accept && cfg.lock_timeout != 0 && wait_count >= cfg.lock_timeout - 1;
    ready_timeout = !ready_seen && cfg.ready_timeout != 0 && wait_count >= cfg.ready_timeout - 1;
    counted_up = 1'b0;
    counted_down = 1'b0;
    counted_timeout = 1'b0;
    ratio_valid = 1'b0;
    done_event = 1'b0;
    error_event = 1'b0;

    case (state)
      PS_OFF: if (cfg.pstate_en) start_entry(cfg);

      PS_ENTRY_LOCK, PS_UP_LOCK, PS_DOWN_LOCK: begin
        if (lock_accept) begin
          ratio_locked = 1'b1;
          if (state == PS_ENTRY_LOCK) begin
            send_target(new_code, cfg);
            state = PS_ENTRY_VOLT;
          end else if (state == PS_DOWN_LOCK) begin
            send_target(new_code, cfg);
            state = PS_DOWN_VOLT;
          end else begin
            in_force = target;
            counted_up = 1'b1;
            steps_up++;
            done_event = 1'b1;
            state = PS_IDLE;
          end
        end else if (lock_timeout) begin
          counted_timeout = 1'b1;
          if (state == PS_UP_LOCK) send_ratio(old_ratio);
          timeout_to_error(1'b0);
        end else begin
          wait_count = saturate(wait_count + 1, 16'hFFFF);
        end
      end

      PS_ENTRY_VOLT, PS_UP_VOLT, PS_DOWN_VOLT: begin
        if (ready_seen) begin
          take_target();
          if (state == PS_UP_VOLT && target > cfg.pstate_max && ratio_locked) begin
            turn_back(cfg);
          end else begin
            settle_left = settle_codes * settle_per_code;
            state = (state == PS_ENTRY_VOLT) ? PS_ENTRY_SETTLE :
                (state == PS_UP_VOLT) ? PS_UP_SETTLE : PS_DOWN_SETTLE;
          end
        end else if (ready_timeout) begin
          counted_timeout = 1'b1;
          timeout_to_error(1'b1);
        end else begin
          wait_count = saturate(wait_count + 1, 16'hFFFF);
        end
      end

      PS_ENTRY_SETTLE: begin
        if (settle_left == 0) begin
          in_force = 0;
          target = 0;
          scale = new_scale;
          low_code = new_code;
          entry_done = 1'b1;
          done_event = 1'b1;
          state = PS_IDLE;
        end else begin
          settle_left--;
        end
      end

      PS_UP_SETTLE: begin
        if (target > cfg.pstate_max && ratio_locked) begin
          turn_back(cfg);
        end else if (settle_left == 0) begin
          low_code = new_code;
          send_ratio(new_ratio);
          state = PS_UP_LOCK;
        end else begin
          settle_left--;
        end
      end

      PS_DOWN_SETTLE: begin
        if (settle_left == 0) begin
          if (target < in_force) begin
            counted_down = 1'b1;
            steps_down++;
          end
          in_force = target;
          scale = turning ? old_scale : new_scale;
          turning = 1'b0;
          done_event = 1'b1;
          state = PS_IDLE;
        end else begin
          settle_left--;
        end
      end

      PS_IDLE: begin
        if (!cfg.pstate_en) begin
          down_run = 0;
          up_run = 0;
        end else begin
          dwell_down = down_run;
          dwell_up = up_run;
          if (policy_valid) begin
            dwell_down = policy_throttled ? saturate(dwell_down + 1, 255) : 0;
            dwell_up = policy_headroom ? saturate(dwell_up + 1, 255) : 0;
          end
          down_run = dwell_down;
          up_run = dwell_up;
          if (in_force > cfg.pstate_max) start_down(cfg);
          else if (policy_valid && policy_throttled && dwell_down >= cfg.down_blocks && in_force > 0)
            start_down(cfg);
          else if (policy_valid && policy_headroom && dwell_up >= cfg.up_blocks && in_force < cfg.pstate_max)
            start_up(cfg);
        end
      end

      PS_ERROR: begin
        if (pending && ready_seen) begin
          take_target();
          pending = 1'b0;
        end
        if (c.pstate_error_clear) clear_seen = 1'b1;
        if (clear_seen && !pending) begin
          clear_seen = 1'b0;
          if (entry_done) state = PS_IDLE;
          else if (cfg.pstate_en) start_entry(cfg);
          else state = PS_OFF;
        end
      end

      default: ;
    endcase

    if (!entry_done) scale = table_max_scale(cfg);

    up_count = count_step(up_count, c.counter_clear[CNT_PSTATE_UP], counted_up);
    down_count = count_step(down_count, c.counter_clear[CNT_PSTATE_DOWN], counted_down);
    timeout_count = count_step(timeout_count, c.counter_clear[CNT_TIMEOUT], counted_timeout);

    lock_sync = lock_meta;
    lock_meta = in.pll_lock;
  endfunction

  // TELEMETRY
  virtual function bit read_word(int unsigned addr, output bit [31:0] word, output bit [31:0] mask);
    word = '0;
    mask = '1;
    case (addr)
      'h00C: begin
        word[STATUS_PSTATE_BUSY_BIT] = busy();
        word[STATUS_PSTATE_ERROR_BIT] = state == PS_ERROR;
        word[STATUS_ENTRY_DONE_BIT] = entry_done;
        mask = 32'h70;
      end
      'h120, 'h124, 'h128: word = 32'(average_q[(addr-'h120)/4]);
      'h12C: word = 32'(energy_q);
      'h138: word = (32'(u_q[WIN_MEDIUM]) << PI_OUT_MEDIUM_LSB) | 32'(u_q[WIN_FAST]);
      'h13C: word = 32'(u_q[WIN_SLOW]);
      'h140:
      word = (32'(requested_q) << THROTTLE_REQUESTED_LSB) | (32'(selected_q) << THROTTLE_SELECTED_LSB) |
          32'(throttle_level);
      'h144: begin
        word[PSTATE_IN_FORCE_LSB+:PSTATE_BITS] = PSTATE_BITS'(in_force);
        word[PSTATE_TARGET_LSB+:PSTATE_BITS] = PSTATE_BITS'(target);
        word[PSTATE_BUSY_BIT] = busy();
        word[PSTATE_ERROR_BIT] = state == PS_ERROR;
        word[PSTATE_ENTRY_DONE_BIT] = entry_done;
        word[PSTATE_SCALE_LSB+:SCALE_BITS] = SCALE_BITS'(scale);
      end
      'h148: word = 32'(budget_q);
      'h190: word = 32'(up_count);
      'h194: word = 32'(down_count);
      'h198: word = 32'(timeout_count);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

endclass
