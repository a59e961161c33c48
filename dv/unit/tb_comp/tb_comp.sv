// Unit testbench of hm_comp against a cycle model written from the compensator notes.
module tb_comp;
  import hm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam longint ERR_HIGH = 131071;
  localparam longint ERR_LOW = -131072;
  localparam longint INTEG_HIGH = (64'sd1 <<< 34) - 1;
  localparam longint INTEG_LOW = -(64'sd1 <<< 34);
  localparam longint DUTY_FULL = (64'sd1 <<< COMP_BITS) - 1;
  localparam int MANUAL_CYCLE = 3;
  localparam longint SLOT_LENGTH = longint'(SLOT_CYCLES);
  localparam longint FILTER_SHIFT_MAX = 4;

  // DUT SIGNALS
  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  timebase_t  tb;
  comp_cfg_t  cfg;
  logic       run;
  comp_duty_t duty_limit;
  vref_t      ref_ll;
  logic       vloop_valid;
  vrail_t     vloop;
  logic       duty_valid;
  comp_duty_t duty;
  logic       boost;
  comp_evt_t  evt;

  hm_comp dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tb_i         (tb),
      .cfg_i        (cfg),
      .run_i        (run),
      .duty_limit_i (duty_limit),
      .ref_ll_i     (ref_ll),
      .vloop_valid_i(vloop_valid),
      .vloop_i      (vloop),
      .duty_valid_o (duty_valid),
      .duty_o       (duty),
      .boost_o      (boost),
      .evt_o        (evt)
  );

  // CLOCK AND WATCHDOG
  int errors;
  longint cycles;
  string test_name;

  initial begin
    forever #(CLK_HALF) clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("watchdog expired after %0d cycles", cycles);
      $display("TB_RESULT: FAIL %0d errors", errors + 1);
      $finish;
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycles, what);
    end
  endtask

  // STIMULUS KNOBS
  bit          run_knob;
  bit          manual_knob;
  longint      manual_duty_knob;
  longint      limit_knob;
  longint      ref_knob;
  int          v_mode;  // 0 noise, 1 fixed, 2 any value, 3 ramp, 4 alternating
  longint      v_fixed;
  longint      v_slope;  // codes per sample in the ramp
  longint      v_other;  // second level of the alternating mode
  longint      ramp_samples;  // samples since the ramp started
  int          sample_offset;  // sample in this cycle of every slot, -1 uses the gaps
  bit          bank_toggle;  // banks A and B swap at every period start
  int          bank_next;
  int          v_noise;
  bit          sample_en;
  int          gap_min;
  int          gap_max;
  bit          coef_swap;  // new random bank at some period starts
  bit          churn;  // every setting changes in every cycle
  int          coef_scale;  // 0 realistic, 1 full range
  longint      kp_knob;
  longint      ki_knob;
  longint      kd_knob;
  longint      dfilt_knob;
  int          dfilt_mode;  // 0 shift held, 1 random 0 to 4, 2 random 0 to 7
  longint      thr_knob;
  longint      boost_cycles_knob;
  longint      holdoff_knob;
  int          gap_count;
  int          gap_next;
  bit          force_sample;  // one sample in the next cycle

  // Banks A and B of the toggled pair
  longint      bank_kp                                                                [2];
  longint      bank_ki                                                                [2];
  longint      bank_kd                                                                [2];
  longint      bank_dfilt                                                             [2];

  // TIME BASE AND INPUT DRIVE
  // Inputs of a cycle are driven at the falling edge inside it and sampled at
  // the rising edge that ends it.
  int unsigned tb_cycle;
  int unsigned tb_slot;
  longint      slot_index;

  function automatic longint rand_range(longint low, longint high);
    longint span;
    span = high - low + 1;
    return low + longint'({$urandom, $urandom} % span);
  endfunction

  task automatic random_bank();
    if (coef_scale == 0) begin
      kp_knob = rand_range(0, 6000);
      ki_knob = rand_range(0, 1500);
      kd_knob = rand_range(0, 12000);
    end else begin
      kp_knob = rand_range(0, 65535);
      ki_knob = rand_range(0, 65535);
      kd_knob = rand_range(0, 65535);
    end
    if (dfilt_mode == 1) dfilt_knob = rand_range(0, FILTER_SHIFT_MAX);
    if (dfilt_mode == 2) dfilt_knob = rand_range(0, 7);
  endtask

  function automatic longint next_v();
    longint v;
    case (v_mode)
      0: v = (ref_knob >>> 4) + rand_range(-longint'(v_noise), longint'(v_noise));
      1: v = v_fixed;
      3: begin
        v_fixed += v_slope;
        v = v_fixed;
        ramp_samples++;
      end
      4: begin
        v = v_fixed;
        v_fixed = v_other;
        v_other = v;
      end
      default: v = rand_range(-8192, 8191);
    endcase
    if (v > 8191) v = 8191;
    if (v < -8192) v = -8192;
    return v;
  endfunction

  task automatic drive_inputs();
    tb.cycle = SLOT_BITS'(tb_cycle);
    tb.slot = PHASE_BITS'(tb_slot);
    tb.slot_start = tb_cycle == 0;
    tb.period_start = tb_cycle == 0 && tb_slot == 0;
    tb.window_start = tb_cycle == 0;
    tb.last_window_start = tb_cycle == 0 && tb_slot == NUM_PHASES - 1;

    if (tb.period_start && coef_swap && $urandom_range(0, 1) == 1) begin
      random_bank();
    end
    if (tb.period_start && bank_toggle) begin
      kp_knob = bank_kp[bank_next];
      ki_knob = bank_ki[bank_next];
      kd_knob = bank_kd[bank_next];
      dfilt_knob = bank_dfilt[bank_next];
      bank_next = 1 - bank_next;
    end
    if (churn) begin
      random_bank();
      thr_knob = rand_range(0, 300);
      boost_cycles_knob = rand_range(0, 120);
      holdoff_knob = rand_range(0, 150);
      limit_knob = rand_range(0, 262128);
      manual_duty_knob = rand_range(0, DUTY_FULL);
    end

    run = run_knob;
    cfg.manual = manual_knob;
    cfg.manual_duty = COMP_BITS'(manual_duty_knob);
    cfg.kp = COEF_BITS'(kp_knob);
    cfg.ki = COEF_BITS'(ki_knob);
    cfg.kd = COEF_BITS'(kd_knob);
    cfg.dfilt_shift = 3'(dfilt_knob);
    cfg.boost_thr = 12'(thr_knob);
    cfg.boost_cycles = 10'(boost_cycles_knob);
    cfg.holdoff_cycles = 10'(holdoff_knob);
    duty_limit = COMP_BITS'(limit_knob);
    ref_ll = REF_BITS'(ref_knob);

    vloop_valid = 1'b0;
    gap_count++;
    if (force_sample || (sample_offset >= 0 && tb_cycle == sample_offset) ||
        (sample_offset < 0 && sample_en && gap_count >= gap_next)) begin
      force_sample = 1'b0;
      vloop_valid = 1'b1;
      vloop = VRAIL_BITS'(next_v());
      gap_count = 0;
      gap_next = $urandom_range(gap_min, gap_max);
    end
  endtask

  // REFERENCE MODEL
  // Bit-exact model of the compensator notes, one call per rising edge. The
  // m_* variables hold the model state seen in the cycle that the edge ends.
  typedef struct {
    bit     valid;
    longint e;
    longint de;
    longint kp;
    longint ki;
    longint kd;
    longint shift;
    longint filter_prev;       // filter state read in the multiply stage
    real    filter_prev_real;
    longint shift_max;         // largest shift since the filter state was cleared
    longint sum;
    longint cand;
    real    u_real;
    real    cand_real;
  } comp_rec_t;

  comp_rec_t m_pipe[3];
  bit m_manual_q;
  longint m_manual_duty_q;
  bit m_slot_duty;  // a duty in an earlier cycle of this slot
  longint m_integ;
  real m_integ_real;
  longint m_filter;
  real m_filter_real;
  longint m_filter_shift_max;
  bit m_hist;
  longint m_err_prev;
  longint m_boost_left;
  longint m_holdoff_left;
  bit m_boost_start;
  bit m_valid;
  longint m_duty;
  bit m_from_pid;
  real m_real_expect;
  real m_real_bound;
  longint m_duty_shift_max;
  bit m_seen_duty;

  task automatic model_reset();
    foreach (m_pipe[a]) m_pipe[a].valid = 1'b0;
    m_manual_q = 1'b0;
    m_manual_duty_q = 0;
    m_slot_duty = 1'b0;
    m_integ = 0;
    m_integ_real = 0.0;
    m_filter = 0;
    m_filter_real = 0.0;
    m_filter_shift_max = 0;
    m_hist = 1'b0;
    m_err_prev = 0;
    m_boost_left = 0;
    m_holdoff_left = 0;
    m_boost_start = 1'b0;
    m_valid = 1'b0;
    m_duty = 0;
    m_real_bound = 0.0;
    m_duty_shift_max = 0;
    m_from_pid = 1'b0;
    m_seen_duty = 1'b0;
  endtask

  function automatic longint sat(longint x, longint low, longint high);
    if (x > high) return high;
    if (x < low) return low;
    return x;
  endfunction

  function automatic real sat_real(real x, real low, real high);
    if (x > high) return high;
    if (x < low) return low;
    return x;
  endfunction

  task automatic model_step();
    bit manual_slot;
    bit accept;
    bit issue;
    bit boost_now;
    bit start;
    longint limit;
    longint err;
    longint raw;
    longint y;
    longint pid_duty;
    bit hold;
    comp_rec_t rec;
    comp_rec_t next_pipe[3];
    bit next_valid;
    longint next_duty;
    bit next_from_pid;
    real next_real;
    longint next_integ;
    real next_integ_real;
    longint next_filter;
    real next_filter_real;
    longint next_filter_shift_max;
    real bound;
    longint shift_max;

    manual_slot = tb.slot_start ? cfg.manual : m_manual_q;
    accept = vloop_valid && run && !manual_slot;
    limit = longint'(duty_limit);
    boost_now = m_boost_left > 0;

    // manual issue, skipped when this slot already had a duty
    issue = run && manual_slot && tb_cycle == MANUAL_CYCLE &&
        !((m_slot_duty && !tb.slot_start) || m_valid);

    // slot mode and manual duty
    m_slot_duty = m_valid || (m_slot_duty && !tb.slot_start);
    if (tb.slot_start) m_manual_duty_q = longint'(cfg.manual_duty);
    m_manual_q = manual_slot;

    if (!run) begin
      foreach (m_pipe[a]) m_pipe[a].valid = 1'b0;
      m_integ = 0;
      m_integ_real = 0.0;
      m_filter = 0;
      m_filter_real = 0.0;
      m_filter_shift_max = 0;
      m_hist = 1'b0;
      m_err_prev = 0;
      m_boost_left = 0;
      m_holdoff_left = 0;
      m_boost_start = 1'b0;
      m_valid = 1'b0;
      m_from_pid = 1'b0;
      return;
    end

    next_integ = m_integ;
    next_integ_real = m_integ_real;
    next_filter = m_filter;
    next_filter_real = m_filter_real;
    next_filter_shift_max = m_filter_shift_max;
    next_valid = 1'b0;
    next_duty = m_duty;
    next_from_pid = 1'b0;
    next_real = 0.0;
    bound = 0.0;
    shift_max = 0;

    // clamp stage, sample accepted three cycles ago
    if (m_pipe[2].valid) begin
      rec = m_pipe[2];
      y   = rec.sum >>> 10;
      if (y < 0) pid_duty = 0;
      else if (y > limit) pid_duty = limit;
      else pid_duty = y;
      hold = boost_now || (y > limit && rec.e > 0) || (y < 0 && rec.e < 0);
      if (!hold) begin
        next_integ = rec.cand;
        next_integ_real = rec.cand_real;
      end
      next_valid = 1'b1;
      next_duty = pid_duty;
      next_from_pid = 1'b1;
      next_real = sat_real(rec.u_real, 0.0, real'(limit));
      bound = 0.5 + real'(64'd1 << rec.shift_max) / 1024.0;
      shift_max = rec.shift_max;
    end

    // manual issue
    if (issue) begin
      next_valid = 1'b1;
      next_duty = longint'(m_manual_duty_q) > limit ? limit : m_manual_duty_q;
      next_from_pid = 1'b0;
      next_integ = next_duty <<< 16;
      next_integ_real = real'(next_duty);
    end

    // sum stage with the derivative filter, which a manual issue clears
    if (m_pipe[1].valid) begin
      longint derivative;
      longint filtered;
      real filtered_real;
      rec = m_pipe[1];
      derivative = 16 * rec.kd * rec.de;
      filtered = rec.filter_prev + ((derivative - rec.filter_prev) >>> rec.shift);
      filtered_real = rec.filter_prev_real + (real'(rec.kd) / 64.0 * real'(rec.de) -
          rec.filter_prev_real) / real'(64'd1 << rec.shift);
      m_pipe[1].shift_max = rec.shift > m_filter_shift_max ? rec.shift : m_filter_shift_max;
      if (!issue) begin
        next_filter = filtered;
        next_filter_real = filtered_real;
        next_filter_shift_max = m_pipe[1].shift_max;
      end
      m_pipe[1].sum = rec.kp * rec.e + filtered + (m_integ >>> 6) + 512;
      m_pipe[1].cand = sat(m_integ + rec.ki * rec.e, INTEG_LOW, INTEG_HIGH);
      m_pipe[1].u_real = real'(rec.kp) / 1024.0 * real'(rec.e) + filtered_real + m_integ_real;
      m_pipe[1].cand_real = sat_real(
          m_integ_real + real'(rec.ki) / 65536.0 * real'(rec.e),
          real'(INTEG_LOW) / 65536.0,
          real'(INTEG_HIGH) / 65536.0
      );
    end

    if (issue) begin
      next_filter = 0;
      next_filter_real = 0.0;
      next_filter_shift_max = 0;
    end

    // filter state read by the sample in the multiply stage
    if (m_pipe[0].valid) begin
      m_pipe[0].filter_prev = m_filter;
      m_pipe[0].filter_prev_real = m_filter_real;
    end

    // boost check, sample accepted one cycle ago
    start = m_pipe[0].valid && m_boost_left == 0 && m_holdoff_left == 0 &&
        m_pipe[0].e > 16 * longint'(cfg.boost_thr);
    if (m_boost_left > 0) begin
      m_boost_left--;
      if (m_boost_left == 0) m_holdoff_left = longint'(cfg.holdoff_cycles);
    end else if (m_holdoff_left > 0) begin
      m_holdoff_left--;
    end else if (start) begin
      m_boost_left = longint'(cfg.boost_cycles) < SLOT_LENGTH ? SLOT_LENGTH : longint'(cfg.boost_cycles);
    end
    m_boost_start = start;

    // error stage
    next_pipe[0].valid = 1'b0;
    if (accept) begin
      raw = longint'(ref_ll) - 16 * longint'(vloop);
      err = sat(raw, ERR_LOW, ERR_HIGH);
      rec.valid = 1'b1;
      rec.e = err;
      rec.de = m_hist ? err - m_err_prev : 0;
      rec.kp = longint'(cfg.kp);
      rec.ki = longint'(cfg.ki);
      rec.kd = longint'(cfg.kd);
      rec.shift = longint'(cfg.dfilt_shift) > FILTER_SHIFT_MAX ? FILTER_SHIFT_MAX :
          longint'(cfg.dfilt_shift);
      next_pipe[0] = rec;
    end

    // history
    if (issue) begin
      m_hist = 1'b0;
      m_err_prev = 0;
    end else if (accept) begin
      m_hist = 1'b1;
      m_err_prev = err;
    end

    next_pipe[1] = m_pipe[0];
    next_pipe[2] = m_pipe[1];
    m_pipe = next_pipe;

    m_integ = next_integ;
    m_integ_real = next_integ_real;
    m_filter = next_filter;
    m_filter_real = next_filter_real;
    m_filter_shift_max = next_filter_shift_max;
    m_valid = next_valid;
    m_duty = next_duty;
    m_from_pid = next_from_pid;
    m_real_expect = next_real;
    m_real_bound = bound;
    m_duty_shift_max = shift_max;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_step();
    end
  end

  // CHECKS
  // Outputs are compared in the middle of every cycle.
  bit check_en;
  int duties_after_reset;
  int slot_duties;
  longint last_sample_cycle;
  longint boost_run;
  longint boost_lengths[$];
  longint pid_duties;
  longint manual_duties;
  longint clamped_duties;
  longint filtered_duties;  // PID duties after a sample with the filter on
  real worst_real;
  bit latency_check;
  longint sample_cycles[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      check_en = 1'b1;
      slot_duties = 0;
    end
    if (rst_n && check_en) begin
      if (duty_valid !== m_valid) begin
        fail($sformatf("duty_valid_o %b, model %b", duty_valid, m_valid));
      end
      if (m_valid && duty !== COMP_BITS'(m_duty)) begin
        fail($sformatf("duty_o %0d, model %0d", duty, m_duty));
      end
      if (!m_seen_duty && !m_valid && duty !== '0) begin
        fail($sformatf("duty_o %0d before the first duty", duty));
      end
      if (boost !== (m_boost_left > 0)) begin
        fail($sformatf("boost_o %b, model %0d cycles left", boost, m_boost_left));
      end
      if (evt.boost_active !== boost || evt.boost_start !== m_boost_start) begin
        fail($sformatf(
             "evt_o %b%b, model start %b", evt.boost_start, evt.boost_active, m_boost_start));
      end

      // double-precision bound
      if (m_valid && m_from_pid) begin
        real diff;
        diff = real'(duty) - m_real_expect;
        if (diff < 0.0) diff = -diff;
        if (diff > worst_real) worst_real = diff;
        if (diff > m_real_bound) begin
          fail($sformatf(
               "duty %0d is %f from the real model %f, bound %f",
               duty,
               diff,
               m_real_expect,
               m_real_bound
               ));
        end
        pid_duties++;
        if (m_duty_shift_max != 0) filtered_duties++;
        if (m_duty == longint'(duty_limit) || m_duty == 0) clamped_duties++;
      end else if (m_valid) begin
        manual_duties++;
      end
      if (m_valid) m_seen_duty = 1'b1;

      // one duty per slot
      if (tb_cycle == 0) slot_duties = 0;
      if (duty_valid) slot_duties++;
      if (slot_duties > 1) fail("two duties in one slot");

      // boost length
      if (boost) begin
        boost_run++;
      end else if (boost_run != 0) begin
        boost_lengths.push_back(boost_run);
        boost_run = 0;
      end

      // latency, measured on the ports only
      if (latency_check) begin
        if (sample_cycles.size() != 0 && cycles - sample_cycles[0] > 4) begin
          fail($sformatf("no duty four cycles after the sample of cycle %0d", sample_cycles[0]));
          void'(sample_cycles.pop_front());
        end
        if (duty_valid) begin
          if (sample_cycles.size() == 0) begin
            fail("duty without a sample");
          end else begin
            if (cycles - sample_cycles[0] != 4) begin
              fail($sformatf("duty %0d cycles after its sample", cycles - sample_cycles[0]));
            end
            void'(sample_cycles.pop_front());
          end
        end
      end
    end else if (!rst_n) begin
      if (duty_valid !== 1'b0 || duty !== '0 || boost !== 1'b0 || evt !== '0) begin
        fail($sformatf("outputs not zero in reset: %b %0d %b %b", duty_valid, duty, boost, evt));
      end
    end

    tb_cycle = (tb_cycle + 1) % SLOT_CYCLES;
    if (tb_cycle == 0) begin
      tb_slot = (tb_slot + 1) % NUM_PHASES;
      slot_index++;
    end
    drive_inputs();
    if (latency_check && vloop_valid) sample_cycles.push_back(cycles);
  end

  // SEQUENCE HELPERS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_slots(int n);
    repeat (n * SLOT_CYCLES) @(posedge clk);
  endtask

  task automatic defaults();
    run_knob = 1'b1;
    manual_knob = 1'b0;
    manual_duty_knob = 0;
    limit_knob = 261120;
    ref_knob = 48000;
    v_mode = 0;
    v_fixed = 3000;
    v_noise = 8;
    sample_en = 1'b1;
    gap_min = SLOT_CYCLES;
    gap_max = SLOT_CYCLES + 6;
    coef_swap = 1'b0;
    churn = 1'b0;
    coef_scale = 0;
    kp_knob = 2560;
    ki_knob = 650;
    kd_knob = 9600;
    thr_knob = 4095;
    boost_cycles_knob = 64;
    holdoff_knob = 512;
    dfilt_knob = 0;
    v_slope = 0;
    v_other = 0;
    sample_offset = -1;
    bank_toggle = 1'b0;
    bank_next = 0;
  endtask

  task automatic apply_reset(int n);
    rst_n = 1'b0;
    wait_cycles(n);
    @(negedge clk);
    #1 rst_n = 1'b1;
  endtask

  // A reset in the middle of a cycle, between the clock edges.
  task automatic async_reset(int n);
    @(posedge clk);
    #2 rst_n = 1'b0;
    wait_cycles(n);
    #2 rst_n = 1'b1;
  endtask

  // TESTS
  task automatic test_pid_random();
    coef_swap = 1'b1;
    random_bank();
    v_noise = 3;
    thr_knob = 160;
    boost_cycles_knob = 40;
    holdoff_knob = 200;
    for (int step = 0; step < 400; step++) begin
      limit_knob = $urandom_range(0, 3) == 0 ? rand_range(512, 262128) : 261120;
      ref_knob = rand_range(40000, 56000);
      v_mode = $urandom_range(0, 9) == 0 ? 2 : 0;
      gap_max = SLOT_CYCLES + $urandom_range(0, 20);
      wait_cycles($urandom_range(40, 200));
    end
  endtask

  task automatic test_coef_extremes();
    longint values[4] = '{0, 1, 65535, 32768};
    limit_knob = 262128;
    thr_knob   = 4095;
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < 4; i++) begin
        for (int d = 0; d < 4; d++) begin
          kp_knob = values[p];
          ki_knob = values[i];
          kd_knob = values[d];
          // positive saturation, large negative error, alternating extremes
          for (int pattern = 0; pattern < 4; pattern++) begin
            case (pattern)
              0: begin
                ref_knob = 65535;
                v_mode   = 1;
                v_fixed  = -8192;
              end
              1: begin
                ref_knob = 0;
                v_mode   = 1;
                v_fixed  = 8191;
              end
              2: begin
                ref_knob = rand_range(0, 65535);
                v_mode   = 2;
              end
              default: begin
                ref_knob = 48000;
                v_mode   = 0;
                v_noise  = 2000;
              end
            endcase
            wait_slots(6);
          end
          // restart so each combination starts from a clear integrator
          run_knob = 1'b0;
          wait_cycles(3);
          run_knob = 1'b1;
        end
      end
    end
  endtask

  task automatic test_limit();
    longint limits[6] = '{0, 512, 16384, 261120, 262128, 262143};
    kp_knob = 8192;
    ki_knob = 4000;
    kd_knob = 0;
    foreach (limits[l]) begin
      limit_knob = limits[l];
      ref_knob = 60000;
      v_mode = 1;
      v_fixed = 0;
      wait_slots(40);
      // a duty at the limit in the 18-bit format, not in fine steps
      @(negedge clk);
      if (longint'(duty) != limits[l]) begin
        fail($sformatf("duty %0d at a full error, limit %0d", duty, limits[l]));
      end
      ref_knob = 0;
      v_fixed  = 4000;
      wait_slots(40);
      @(negedge clk);
      if (duty != '0) fail($sformatf("duty %0d at a full negative error", duty));
      run_knob = 1'b0;
      wait_cycles(2);
      run_knob = 1'b1;
    end
    // the limit at the largest settings lets the duty pass the 16-phase operating point
    limit_knob = 262128;
    ref_knob = 60000;
    v_fixed = 0;
    wait_slots(40);
    @(negedge clk);
    if (longint'(duty) <= 16384) fail($sformatf("duty %0d held below the operating point", duty));
  endtask

  task automatic test_windup();
    kp_knob = 512;
    ki_knob = 20000;
    kd_knob = 64;
    v_mode  = 1;
    for (int round = 0; round < 4; round++) begin
      limit_knob = round[0] ? 20000 : 261120;
      ref_knob = round[1] ? 20000 : 50000;
      // clamp at the limit or at zero for many samples
      v_fixed = round[1] ? (ref_knob + 20000) / 16 : (ref_knob - 40000) / 16;
      wait_slots(100);
      // a small reversed error must take the output out of the clamp
      v_fixed = round[1] ? (ref_knob - 2000) / 16 : (ref_knob + 2000) / 16;
      wait_slots(4);
      @(negedge clk);
      if (longint'(duty) == limit_knob || duty == '0) begin
        fail($sformatf("duty %0d still clamped after the error reversed", duty));
      end
      wait_slots(60);
      run_knob = 1'b0;
      wait_cycles(2);
      run_knob = 1'b1;
    end
  endtask

  task automatic test_boost();
    longint lengths [6] = '{0, 5, 31, 32, 33, 300};
    longint holdoffs[4] = '{0, 1, 40, 700};
    foreach (lengths[b]) begin
      foreach (holdoffs[h]) begin
        boost_cycles_knob = lengths[b];
        holdoff_knob = holdoffs[h];
        thr_knob = 100;
        ref_knob = 48000;
        v_mode = 1;
        v_fixed = 2000;  // 250 mV undershoot
        boost_lengths.delete();
        wait_slots(60);
        foreach (boost_lengths[k]) begin
          if (boost_lengths[k] != (lengths[b] < SLOT_LENGTH ? SLOT_LENGTH : lengths[b])) begin
            fail($sformatf("boost of %0d cycles for a setting of %0d", boost_lengths[k], lengths[b]
                 ));
          end
        end
        if (boost_lengths.size() == 0) fail("no boost at a large undershoot");
        // target step while boosting
        v_fixed  = 3000;
        ref_knob = 48000;
        wait_slots(4);
        v_fixed = 1500;
        wait_cycles(SLOT_CYCLES + 10);
        ref_knob = 40000;
        wait_slots(8);
        v_mode = 0;
        wait_slots(20);
      end
    end
    // threshold at both ends
    thr_knob = 0;
    v_mode   = 0;
    v_noise  = 4;
    wait_slots(40);
    thr_knob = 4095;
    ref_knob = 65535;
    v_mode   = 1;
    v_fixed  = -8192;
    wait_slots(40);
  endtask

  task automatic test_manual();
    ki_knob = 2000;
    for (int step = 0; step < 300; step++) begin
      manual_duty_knob = $urandom_range(0, 7) == 0 ? rand_range(0, DUTY_FULL) :
          rand_range(0, 40000);
      limit_knob = $urandom_range(0, 3) == 0 ? rand_range(0, 262128) : 261120;
      if ($urandom_range(0, 3) == 0) manual_knob = !manual_knob;
      wait_cycles($urandom_range(1, 4) * SLOT_CYCLES + $urandom_range(0, SLOT_CYCLES - 1));
    end
    // a mode change close to the slot start, with samples at the end of the slot
    for (int step = 0; step < 200; step++) begin
      manual_knob = !manual_knob;
      gap_min = SLOT_CYCLES;
      gap_max = SLOT_CYCLES + 3;
      wait_cycles(SLOT_CYCLES * $urandom_range(1, 3) + $urandom_range(0, 2));
    end
  endtask

  task automatic test_run();
    coef_swap = 1'b1;
    thr_knob = 200;
    boost_cycles_knob = 100;
    holdoff_knob = 50;
    for (int step = 0; step < 300; step++) begin
      run_knob = $urandom_range(0, 3) != 0;
      v_mode   = $urandom_range(0, 4) == 0 ? 2 : 0;
      v_noise  = 1200;
      if ($urandom_range(0, 5) == 0) manual_knob = !manual_knob;
      manual_duty_knob = rand_range(0, 30000);
      wait_cycles($urandom_range(1, 150));
    end

    // run low for one cycle at each stage of a computation in flight
    run_knob = 1'b1;
    manual_knob = 1'b0;
    v_mode = 0;
    v_noise = 100;
    thr_knob = 0;
    for (int round = 0; round < 40; round++) begin
      int offset;
      offset = round % 6;
      wait_slots(3);
      @(negedge clk);
      if (offset == 0) begin
        force_sample = 1'b1;
        run_knob = 1'b0;
        wait_cycles(1);
      end else begin
        @(posedge clk iff vloop_valid);
        wait_cycles(offset - 1);
        run_knob = 1'b0;
        wait_cycles(1);
      end
      run_knob = 1'b1;
    end
  endtask

  task automatic test_reset();
    coef_swap = 1'b1;
    thr_knob = 200;
    holdoff_knob = 10;
    v_noise = 1500;
    for (int step = 0; step < 60; step++) begin
      wait_cycles($urandom_range(5, 400));
      if ($urandom_range(0, 3) == 0) manual_knob = !manual_knob;
      async_reset($urandom_range(1, 5));
    end
    // a sample in the first cycle after reset
    manual_knob = 1'b0;
    for (int step = 0; step < 20; step++) begin
      wait_cycles($urandom_range(50, 100));
      @(posedge clk);
      #2 rst_n = 1'b0;
      @(posedge clk);
      #2 rst_n = 1'b1;
      force_sample = 1'b1;
      duties_after_reset = 0;
      wait_cycles(6);
      if (duties_after_reset != 1) fail("sample in the first cycle after reset not taken");
    end
  endtask

  always @(posedge clk) begin
    if (duty_valid) duties_after_reset++;
  end

  // Every setting changes in every cycle, so a value used later than the
  // cycle the notes give is seen as a mismatch.
  task automatic test_churn();
    churn   = 1'b1;
    v_noise = 400;
    for (int step = 0; step < 200; step++) begin
      if ($urandom_range(0, 3) == 0) manual_knob = !manual_knob;
      gap_max = SLOT_CYCLES + $urandom_range(0, 8);
      wait_cycles($urandom_range(20, 200));
    end
    churn = 1'b0;
  endtask

  task automatic test_latency();
    latency_check = 1'b1;
    coef_swap = 1'b1;
    v_noise = 500;
    for (int step = 0; step < 100; step++) begin
      gap_min = SLOT_CYCLES;
      gap_max = SLOT_CYCLES + $urandom_range(0, 40);
      wait_cycles($urandom_range(50, 300));
    end
    latency_check = 1'b0;
  endtask

  // DERIVATIVE FILTER TESTS
  bit filter_expected;  // the test must check duties with the filter on

  // One manual slot loads the integrator, so the PID starts mid-range.
  task automatic load_integrator(longint value);
    manual_knob = 1'b1;
    manual_duty_knob = value;
    wait_slots(3);
    manual_knob = 1'b0;
    wait_slots(1);
  endtask

  task automatic test_dfilt_step();
    longint steps [6] = '{10, -10, 200, -400, 1, -1};
    longint shifts[5] = '{1, 2, 3, 4, 0};
    filter_expected = 1'b1;
    limit_knob = 262128;
    ki_knob = 0;
    foreach (shifts[f]) begin
      for (int gain = 0; gain < 2; gain++) begin
        dfilt_knob = shifts[f];
        kp_knob = gain == 0 ? 0 : 2560;
        kd_knob = gain == 0 ? 4096 : 9600;
        v_mode = 1;
        v_fixed = ref_knob / 16;
        load_integrator(131072);
        wait_slots(4);
        foreach (steps[k]) begin
          v_fixed += steps[k];
          wait_slots(64);
        end
        v_mode  = 0;
        v_noise = 20;
        wait_slots(32);
      end
    end
  endtask

  // With kp and ki at zero a ramp settles at the unfiltered derivative term,
  // which is checked at the end of every ramp against a hand calculation.
  task automatic test_dfilt_ramp();
    longint slopes[4] = '{1, -5, 37, -2};
    longint shifts[5] = '{1, 2, 3, 4, 0};
    filter_expected = 1'b1;
    limit_knob = 262128;
    kp_knob = 0;
    ki_knob = 0;
    kd_knob = 512;
    foreach (shifts[f]) begin
      foreach (slopes[r]) begin
        real settled;
        real residue;
        real tolerance;
        real gap;
        dfilt_knob = shifts[f];
        v_mode = 1;
        v_fixed = ref_knob / 16 - 40 * slopes[r];
        load_integrator(131072);
        wait_slots(2);
        ramp_samples = 0;
        v_slope = slopes[r];
        v_mode = 3;
        wait_slots(80);

        do @(negedge clk); while (!duty_valid);
        settled = 131072.0 + real'(kd_knob) / 64.0 * real'(-16 * slopes[r]);
        residue = settled - 131072.0;
        if (residue < 0.0) residue = -residue;
        tolerance = 0.5 + real'(64'd1 << shifts[f]) / 512.0 +
            residue * ((1.0 - 1.0 / real'(64'd1 << shifts[f])) ** real'(ramp_samples));
        gap = real'(duty) - settled;
        if (gap < 0.0) gap = -gap;
        if (gap > tolerance) begin
          fail($sformatf(
               "ramp of %0d codes, shift %0d: duty %0d, settled term %f",
               slopes[r],
               shifts[f],
               duty,
               settled
               ));
        end
        v_mode = 1;
        wait_slots(40);
      end
    end
  endtask

  // Shift 0 in both banks, then one bank filtered and the other off.
  task automatic test_dfilt_off();
    filter_expected = 1'b1;
    limit_knob = 262128;
    v_noise = 60;
    bank_toggle = 1'b1;
    for (int round = 0; round < 8; round++) begin
      foreach (bank_kp[b]) begin
        bank_kp[b] = rand_range(0, 6000);
        bank_ki[b] = rand_range(0, 1500);
        bank_kd[b] = rand_range(0, 12000);
      end
      bank_dfilt[0] = 0;
      bank_dfilt[1] = round < 3 ? 0 : rand_range(1, FILTER_SHIFT_MAX);
      load_integrator(rand_range(60000, 200000));
      wait_slots(96);
    end
  endtask

  task automatic test_dfilt_extremes();
    longint gains [4] = '{0, 1, 32768, 65535};
    longint shifts[5] = '{1, 4, 5, 7, 0};
    filter_expected = 1'b1;
    limit_knob = 262128;
    foreach (shifts[f]) begin
      foreach (gains[d]) begin
        dfilt_knob = shifts[f];
        kd_knob = gains[d];
        kp_knob = d == 3 ? 65535 : 0;
        ki_knob = 0;
        ref_knob = 48000;
        v_mode = 1;
        v_fixed = 3000;
        load_integrator(131072);

        // full-scale samples alternating, the largest differences
        ref_knob = 0;
        v_mode   = 4;
        v_fixed  = -8192;
        v_other  = 8191;
        wait_slots(24);

        // held, so the state decays from its largest value
        v_mode  = 1;
        v_fixed = 0;
        wait_slots(40);

        // one-code differences, where the floor matters most
        ref_knob = 48000;
        v_mode   = 4;
        v_fixed  = 3000;
        v_other  = 3001;
        wait_slots(24);
        v_mode  = 0;
        v_noise = 3;
        wait_slots(24);

        // error at positive saturation
        ref_knob = 65535;
        v_mode   = 1;
        v_fixed  = -8192;
        wait_slots(8);
      end
    end
  endtask

  // Two banks swapped at every period start, with the samples placed around
  // the swap so that a computation of the old bank is in flight across it.
  task automatic test_dfilt_swap();
    int offsets[8] = '{31, 30, 29, 0, 1, 2, 3, 16};
    longint pairs[6][4] = '{
        '{9600, 4, 9600, 1},
        '{9600, 1, 9600, 4},
        '{12000, 3, 2000, 3},
        '{9600, 0, 9600, 4},
        '{9600, 4, 0, 0},
        '{65535, 4, 1, 7}
    };
    filter_expected = 1'b1;
    limit_knob = 262128;
    v_noise = 60;
    bank_toggle = 1'b1;
    foreach (offsets[o]) begin
      // a slot without samples, so the move keeps samples a slot apart
      sample_en = 1'b0;
      sample_offset = -1;
      wait_slots(2);
      sample_en = 1'b1;
      foreach (pairs[q]) begin
        bank_kp = '{2560, 1800};
        bank_ki = '{650, 300};
        bank_kd = '{pairs[q][0], pairs[q][2]};
        bank_dfilt = '{pairs[q][1], pairs[q][3]};
        sample_offset = offsets[o];
        wait_slots(48);
      end
    end
  endtask

  // Reset at every stage of a computation in flight, then at random cycles
  // of a slot with a sample in the first cycle after it.
  task automatic test_dfilt_reset();
    filter_expected = 1'b1;
    dfilt_mode = 1;
    coef_swap = 1'b1;
    dfilt_knob = 3;
    v_noise = 200;
    limit_knob = 262128;
    for (int round = 0; round < 60; round++) begin
      wait_slots(6);
      @(posedge clk iff vloop_valid);
      wait_cycles(round % 5);
      #2 rst_n = 1'b0;
      wait_cycles(1 + round % 3);
      #2 rst_n = 1'b1;
    end

    for (int step = 0; step < 30; step++) begin
      wait_slots(6);
      wait_cycles($urandom_range(0, SLOT_CYCLES - 1));
      #2 rst_n = 1'b0;
      @(posedge clk);
      #2 rst_n = 1'b1;
      force_sample = 1'b1;
      duties_after_reset = 0;
      wait_cycles(6);
      if (duties_after_reset != 1) fail("sample in the first cycle after reset not taken");
    end
  endtask

  // MAIN
  initial begin
    int seed;
    errors = 0;
    cycles = 0;
    tb_cycle = 0;
    tb_slot = 0;
    gap_count = 0;
    gap_next = SLOT_CYCLES;
    force_sample = 1'b0;
    check_en = 1'b0;
    worst_real = 0.0;
    model_reset();
    latency_check = 1'b0;
    filter_expected = 1'b0;
    rst_n = 1'b0;
    defaults();
    dfilt_mode = 0;
    drive_inputs();
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "pid_random";

    // Any test can run with the filter on, random shifts with every new bank
    if ($value$plusargs("dfilt=%d", dfilt_mode)) begin
      dfilt_knob = rand_range(1, FILTER_SHIFT_MAX);
      filter_expected = 1'b1;
    end

    if (test_name == "random_init") begin
      // The flops keep their start state until the first clock edge in reset.
      apply_reset($urandom_range(1, 40));
      test_pid_random();
    end else begin
      apply_reset(4);
      case (test_name)
        "pid_random": test_pid_random();
        "coef_extremes": test_coef_extremes();
        "limit": test_limit();
        "windup": test_windup();
        "boost": test_boost();
        "manual": test_manual();
        "run": test_run();
        "reset": test_reset();
        "latency": test_latency();
        "churn": test_churn();
        "dfilt_step": test_dfilt_step();
        "dfilt_ramp": test_dfilt_ramp();
        "dfilt_off": test_dfilt_off();
        "dfilt_extremes": test_dfilt_extremes();
        "dfilt_swap": test_dfilt_swap();
        "dfilt_reset": test_dfilt_reset();
        default: fail($sformatf("unknown test %s", test_name));
      endcase
    end
    wait_slots(4);

    $display(
        "%s: %0d PID duties (%0d clamped, %0d filtered), %0d manual duties, worst real-model gap %f LSB",
        test_name, pid_duties, clamped_duties, filtered_duties, manual_duties, worst_real);
    if (pid_duties + manual_duties == 0) fail("no duty checked");
    if (filter_expected && filtered_duties == 0) fail("no duty checked with the filter on");
    if (errors == 0) $display("TB_RESULT: PASS");
    else $display("TB_RESULT: FAIL %0d errors", errors);
    $finish;
  end

endmodule
