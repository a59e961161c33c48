// Unit testbench of hm_sense against a cycle model written from the sensing notes.
`timescale 1ns / 1ps

module tb_sense;
  import hm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int AVG_FRAC = 15;
  localparam int VADC_TOP = (1 << (VADC_BITS - 1)) - 1;
  localparam int VADC_BOTTOM = -(1 << (VADC_BITS - 1));

  // DUT SIGNALS
  logic       clk;
  logic       rst_n;
  timebase_t  tb;
  sense_cfg_t cfg;
  nph_t       nph;
  logic       run;
  logic       vadc_valid;
  vadc_t      vadc_data;
  logic       iadc_valid;
  phase_idx_t iadc_phase;
  iadc_t      iadc_data;
  vsample_t   vs;
  logic       vloop_valid;
  vrail_t     vloop;
  vrail_t     vrail;
  isample_t   is;
  itot_t      i_total;
  sense_evt_t evt;
  logic       vmiss;
  logic       istale;
  sense_tlm_t tlm;

  hm_sense dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tb_i         (tb),
      .cfg_i        (cfg),
      .nph_i        (nph),
      .run_i        (run),
      .vadc_valid_i (vadc_valid),
      .vadc_data_i  (vadc_data),
      .iadc_valid_i (iadc_valid),
      .iadc_phase_i (iadc_phase),
      .iadc_data_i  (iadc_data),
      .vs_o         (vs),
      .vloop_valid_o(vloop_valid),
      .vloop_o      (vloop),
      .vrail_o      (vrail),
      .is_o         (is),
      .i_total_o    (i_total),
      .evt_o        (evt),
      .vmiss_o      (vmiss),
      .istale_o     (istale),
      .tlm_o        (tlm)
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

  // TIME BASE
  logic [ SLOT_BITS-1:0] tb_cycle;
  logic [PHASE_BITS-1:0] tb_slot;

  hm_tb_timebase u_timebase (
      .clk_i (clk),
      .rst_ni(rst_n),
      .nph_i (nph),
      .tb_o  (tb)
  );

  assign tb_cycle = tb.cycle;
  assign tb_slot  = tb.slot;

  // ARITHMETIC HELPERS
  function automatic longint floor_div(longint num, longint den);
    longint q;
    q = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) q = q - 1;
    return q;
  endfunction

  function automatic longint iir(longint acc, longint x, int shift);
    return acc - floor_div(acc, longint'(1) << shift) + x * (longint'(1) << (AVG_FRAC - shift));
  endfunction

  function automatic int calibrate(int raw, int offset, int gain);
    return int'(floor_div(longint'((raw - offset) * gain), 256));
  endfunction

  function automatic logic is_active(int phase, int count_log2);
    int depth;
    depth = PHASE_BITS - count_log2;
    return (phase % (1 << depth)) == 0;
  endfunction

  // REFERENCE MODEL STATE
  longint m_cycle;
  longint m_last_accept;
  logic m_have_accept;
  int m_miss;
  logic m_prev_loop_valid;
  int m_prev_vrail;
  longint m_vacc;
  longint m_tacc;
  longint m_vacc_next;  // voltage and total updates land one edge after they are decided
  longint m_tacc_next;
  logic m_vacc_due;
  logic m_tacc_due;
  longint m_pacc[NUM_PHASES];
  int m_table[NUM_PHASES];
  int m_total_table[NUM_PHASES];
  int m_age[NUM_PHASES];
  logic m_s0_valid, m_s1_valid, m_s2_valid;
  int m_s0_phase, m_s1_phase, m_s2_phase;
  int m_s0_raw, m_s1_diff, m_s1_gain, m_s2_cur;

  // Expected outputs after the last edge
  logic e_vs_valid, e_vs_early, e_vs_full, e_vloop_valid, e_vmiss, e_istale;
  int e_vs_v, e_vrail, e_itotal;
  logic e_is_valid;
  int e_is_phase, e_is_cur;

  task automatic model_reset();
    m_cycle = 0;
    m_last_accept = 0;
    m_have_accept = 0;
    m_miss = 0;
    m_prev_loop_valid = 0;
    m_prev_vrail = 0;
    m_vacc = 0;
    m_tacc = 0;
    m_vacc_next = 0;
    m_tacc_next = 0;
    m_vacc_due = 0;
    m_tacc_due = 0;
    m_s0_valid = 0;
    m_s1_valid = 0;
    m_s2_valid = 0;
    m_s0_phase = 0;
    m_s1_phase = 0;
    m_s2_phase = 0;
    m_s0_raw = 0;
    m_s1_diff = 0;
    m_s1_gain = 0;
    m_s2_cur = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      m_pacc[p] = 0;
      m_table[p] = 0;
      m_total_table[p] = 0;
      m_age[p] = 0;
    end
    e_vs_valid = 0;
    e_vs_early = 0;
    e_vs_full = 0;
    e_vloop_valid = 0;
    e_vmiss = 0;
    e_istale = 0;
    e_vs_v = 0;
    e_vrail = 0;
    e_itotal = 0;
    e_is_valid = 0;
    e_is_phase = 0;
    e_is_cur = 0;
  endtask

  task automatic model_step();
    logic accept;
    logic write;
    int   cur;
    int   vmiss_limit;

    // Voltage intake
    accept = 0;
    e_vs_early = 0;
    e_vs_full = 0;
    if (vadc_valid) begin
      e_vs_v = int'(cfg.vadc_center) + 2 * int'(vadc_data);
      e_vs_early = m_have_accept && (m_cycle - m_last_accept < SLOT_CYCLES);
      e_vs_full = (int'(vadc_data) == VADC_TOP) || (int'(vadc_data) == VADC_BOTTOM);
      accept = !e_vs_early;
    end
    e_vs_valid = vadc_valid;

    // Voltage average, decided one edge after the accepted sample and written at the next
    if (m_vacc_due) m_vacc = m_vacc_next;
    m_vacc_due = m_prev_loop_valid;
    if (m_prev_loop_valid) m_vacc_next = iir(m_vacc, m_prev_vrail, int'(cfg.v_avg_shift));
    if (accept) begin
      m_have_accept = 1;
      m_last_accept = m_cycle;
      e_vrail = e_vs_v;
    end
    e_vloop_valid = accept;
    m_prev_loop_valid = accept;
    m_prev_vrail = e_vrail;

    // Missing sample
    if (!run || accept) m_miss = 0;
    else if (tb.slot_start && m_miss < 511) m_miss++;
    vmiss_limit = int'(cfg.vmiss_slots);
    e_vmiss = run && vmiss_limit != 0 && m_miss > vmiss_limit;

    // Total-current average takes the total and shift shown in this cycle, written one edge
    // later
    if (m_tacc_due) m_tacc = m_tacc_next;
    m_tacc_due = tb.slot_start;
    if (tb.slot_start) m_tacc_next = iir(m_tacc, e_itotal, int'(cfg.i_avg_shift));

    // Total and per-phase average, one edge after the table write
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!is_active(p, int'(nph))) begin
        m_total_table[p] = 0;
        m_pacc[p] = 0;
      end else if (m_s2_valid && m_s2_phase == p) begin
        m_total_table[p] = m_s2_cur;
        m_pacc[p] = iir(m_pacc[p], m_s2_cur, int'(cfg.i_avg_shift));
      end
    end
    e_itotal = 0;
    for (int p = 0; p < NUM_PHASES; p++) e_itotal += m_total_table[p];

    // Calibrated sample and the table write
    write = m_s1_valid && is_active(m_s1_phase, int'(nph));
    cur   = floor_div(longint'(m_s1_diff) * m_s1_gain, 256);
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!is_active(p, int'(nph))) m_table[p] = 0;
      else if (write && m_s1_phase == p) m_table[p] = cur;
    end
    e_is_valid = write;
    if (write) begin
      e_is_phase = m_s1_phase;
      e_is_cur   = cur;
    end
    m_s2_valid = write;
    m_s2_phase = m_s1_phase;
    m_s2_cur   = cur;

    // Ages
    e_istale   = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!run || !is_active(p, int'(nph))) m_age[p] = 0;
      else if (write && m_s1_phase == p) m_age[p] = 0;
      else if (tb.period_start && m_age[p] < 3) m_age[p]++;
      if (m_age[p] == 3) e_istale = 1;
    end

    // Offset and gain select, then the input register
    if (m_s0_valid) begin
      m_s1_phase = m_s0_phase;
      m_s1_diff  = m_s0_raw - int'(cfg.offset[m_s0_phase]);
      m_s1_gain  = int'(cfg.gain[m_s0_phase]);
    end
    m_s1_valid = m_s0_valid;
    m_s0_valid = iadc_valid;
    if (iadc_valid) begin
      m_s0_phase = int'(iadc_phase);
      m_s0_raw   = int'(iadc_data);
    end

    m_cycle++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  // CHECKER
  int   checks;
  logic started;  // set once the first reset has been applied

  task automatic expect_int(string what, longint got, longint want);
    if (got != want) begin
      errors++;
      if (errors < 20) $display("%0t %s: got %0d, expected %0d", $time, what, got, want);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && started) begin
      checks++;
      expect_int("vs.valid", vs.valid, e_vs_valid);
      expect_int("vs.v", vs.v, e_vs_v);
      expect_int("vs.early", vs.early, e_vs_early);
      expect_int("vs.full", vs.full, e_vs_full);
      expect_int("vloop_valid", vloop_valid, e_vloop_valid);
      expect_int("vloop", vloop, e_vrail);
      expect_int("vrail", vrail, e_vrail);
      expect_int("evt.vdrop", evt.vdrop, e_vs_early);
      expect_int("evt.vfull", evt.vfull, e_vs_full);
      expect_int("vmiss", vmiss, e_vmiss);
      expect_int("istale", istale, e_istale);
      expect_int("is.valid", is.valid, e_is_valid);
      if (e_is_valid) begin
        expect_int("is.phase", is.phase, e_is_phase);
        expect_int("is.current", is.current, e_is_cur);
      end
      expect_int("i_total", i_total, e_itotal);
      expect_int("tlm.i_total", tlm.i_total, e_itotal);
      expect_int("tlm.v_avg", tlm.v_avg, floor_div(m_vacc, 1 << AVG_FRAC));
      expect_int("tlm.i_total_avg", tlm.i_total_avg, floor_div(m_tacc, 1 << AVG_FRAC));
      for (int p = 0; p < NUM_PHASES; p++) begin
        expect_int($sformatf("tlm.i_phase_avg[%0d]", p), icur_t'(tlm.i_phase_avg[p]), floor_div(
                   m_pacc[p], 1 << AVG_FRAC));
      end
    end else if (!rst_n) begin
      expect_int("vs in reset", vs, 0);
      expect_int("is in reset", is, 0);
      expect_int("i_total in reset", i_total, 0);
      expect_int("levels in reset", {vloop_valid, vmiss, istale, evt}, 0);
      expect_int("tlm in reset", tlm != '0, 0);
    end
  end

  // CURRENT AVERAGE SHIFT
  // The stimulus writes the shift as software writes the register, and it is in force from the
  // next edge, so the DUT sees each value a cycle ahead as it does from the register file.
  always @(posedge clk) cfg.i_avg_shift <= cfg.i_avg_shift_next;

  // STIMULUS STATE
  // The stimulus keeps its own record of the last raw sample per phase, for checks
  // that do not go through the model.
  int   last_raw         [NUM_PHASES];
  logic raw_seen         [NUM_PHASES];
  int   early_sent;
  int   vdrop_seen;
  int   vfull_seen;
  int   vmiss_seen;
  int   istale_seen;
  int   inactive_is_seen;
  logic v_enable;
  int   v_offset;
  int   v_level;
  logic i_enable;
  int   i_offset;
  int   i_skip_phase;
  int   i_base;
  int   nph_pending;
  logic random_traffic;

  always @(negedge clk) begin
    if (rst_n && started) begin
      if (evt.vdrop) vdrop_seen++;
      if (evt.vfull) vfull_seen++;
      if (vmiss) vmiss_seen++;
      if (istale) istale_seen++;
      if (is.valid && !is_active(int'(is.phase), int'(nph))) inactive_is_seen++;
    end
  end

  // Default traffic: one voltage sample a slot and a round-robin current sample a slot.
  // Each input is driven here only while its enable is set.
  always @(negedge clk) begin
    if (!random_traffic) begin
      if (v_enable) begin
        vadc_valid <= 1'b0;
      end
      if (i_enable) begin
        iadc_valid <= 1'b0;
      end
      if (v_enable && int'(tb_cycle) == v_offset) begin
        vadc_valid <= 1'b1;
        vadc_data  <= vadc_t'(v_level + $signed($urandom_range(2)) - 1);
      end
      if (i_enable && int'(tb_cycle) == i_offset && int'(tb_slot) != i_skip_phase) begin
        int raw;
        raw = i_base + int'($urandom_range(40));
        if (raw > 255) raw = 255;
        iadc_valid <= 1'b1;
        iadc_phase <= tb_slot;
        iadc_data  <= iadc_t'(raw);
        last_raw[tb_slot] = raw;
        raw_seen[tb_slot] = 1;
      end
      if (nph_pending >= 0 && tb_cycle == 5'd1 && tb_slot == '0) begin
        nph <= nph_t'(nph_pending);
        nph_pending = -1;
      end
    end
  end

  // SEQUENCE HELPERS
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_period_start();
    do @(negedge clk); while (!(tb_cycle == '0 && tb_slot == '0));
  endtask

  task automatic apply_reset(int hold_cycles);
    #(CLK_HALF / 2) rst_n = 1'b0;
    wait_cycles(hold_cycles);
    #(CLK_HALF / 2) rst_n = 1'b1;
  endtask

  task automatic default_config();
    cfg.vadc_center = 12'd3000;
    cfg.v_avg_shift = 4'd3;
    cfg.i_avg_shift_next = 4'd2;
    cfg.vmiss_slots = 8'd0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      cfg.offset[p] = iadc_t'(8 + $urandom_range(16));
      cfg.gain[p]   = gain_t'(230 + $urandom_range(52));
    end
  endtask

  function automatic int expected_sum_of_active();
    int sum;
    sum = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (is_active(p, int'(nph)) && raw_seen[p]) begin
        sum += calibrate(last_raw[p], int'(cfg.offset[p]), int'(cfg.gain[p]));
      end
    end
    return sum;
  endfunction

  task automatic check_true(string what, logic condition);
    if (!condition) begin
      errors++;
      $display("%0t check failed: %s", $time, what);
    end
  endtask

  task automatic send_voltage(int data);
    @(negedge clk);
    vadc_valid <= 1'b1;
    vadc_data  <= vadc_t'(data);
    @(negedge clk);
    vadc_valid <= 1'b0;
  endtask

  // DIRECTED SEQUENCE
  task automatic run_directed();
    int drops_before;
    int total_before;

    // Steady traffic at 16 phases
    wait_cycles(20 * SLOT_CYCLES);
    check_true("no drop in steady traffic", vdrop_seen == 0);

    // Early sample carries an over-voltage value to the checks
    v_enable = 0;
    vadc_valid <= 1'b0;
    wait_cycles(SLOT_CYCLES);
    send_voltage(20);
    wait_cycles(6);
    drops_before = vdrop_seen;
    @(negedge clk);
    vadc_valid <= 1'b1;
    vadc_data  <= vadc_t'(300);
    early_sent++;
    @(posedge clk);
    #1;
    check_true("early sample on vs_o", vs.valid && vs.early && int'(vs.v) == 3600);
    check_true("early sample kept from the loop", !vloop_valid);
    @(negedge clk);
    vadc_valid <= 1'b0;
    wait_cycles(2);
    check_true("early sample counted", vdrop_seen == drops_before + 1);

    // Full scale at both ends, accepted by the loop
    wait_cycles(SLOT_CYCLES);
    send_voltage(VADC_TOP);
    check_true("top full scale in the loop", vrail == vrail_t'(3000 + 2 * VADC_TOP));
    wait_cycles(SLOT_CYCLES);
    send_voltage(VADC_BOTTOM);
    check_true("bottom full scale in the loop", vrail == vrail_t'(3000 + 2 * VADC_BOTTOM));
    wait_cycles(2);
    check_true("full scale flagged twice", vfull_seen == 2);
    wait_cycles(SLOT_CYCLES);
    v_enable = 1;

    // Averages settle on a constant
    v_level  = 100;
    wait_cycles(4 * PERIOD_CYCLES);

    // Shed at load: the odd phases leave with their current
    i_base = 200;
    wait_cycles(2 * PERIOD_CYCLES);
    total_before = int'(i_total);
    check_true("total at 16 phases", int'(i_total) == expected_sum_of_active());
    nph_pending = PHASE_BITS - 1;
    wait_period_start();
    wait_cycles(SLOT_CYCLES + 1);
    check_true("shed applied", int'(nph) == PHASE_BITS - 1);
    check_true("total one slot after the shed", int'(i_total) == expected_sum_of_active());
    check_true("total dropped at the shed", int'(i_total) < total_before);
    wait_cycles(2 * PERIOD_CYCLES);
    check_true("total at 8 phases", int'(i_total) == expected_sum_of_active());
    check_true("round robin not counted as drops", vdrop_seen == early_sent);
    check_true("no sample of an inactive phase", inactive_is_seen == 0);

    // Add back to 16 phases
    nph_pending = PHASE_BITS;
    wait_period_start();
    wait_cycles(PERIOD_CYCLES + SLOT_CYCLES);
    check_true("total after the add", int'(i_total) == expected_sum_of_active());

    // Samples of one phase in consecutive cycles, so each average update reads the entry that
    // the update before it is still writing
    i_enable = 0;
    iadc_valid <= 1'b0;
    wait_cycles(2);
    for (int k = 0; k < 7; k++) begin
      int phase;
      int raw;
      phase = (k == 4) ? 9 : 5;
      raw   = 40 + 31 * k;
      @(negedge clk);
      iadc_valid <= 1'b1;
      iadc_phase <= phase_idx_t'(phase);
      iadc_data  <= iadc_t'(raw);
      last_raw[phase] = raw;
      raw_seen[phase] = 1;
    end
    @(negedge clk);
    iadc_valid <= 1'b0;
    wait_cycles(SLOT_CYCLES);
    i_enable = 1;

    // Missing voltage samples
    cfg.vmiss_slots = 8'd3;
    wait_cycles(2 * SLOT_CYCLES);
    check_true("no miss with samples", vmiss_seen == 0);
    v_enable = 0;
    vadc_valid <= 1'b0;
    wait_cycles(5 * SLOT_CYCLES);
    check_true("missing samples detected", vmiss);
    v_enable = 1;
    wait_cycles(2 * SLOT_CYCLES);
    check_true("missing level clears", !vmiss);

    // Stale current of one phase
    i_skip_phase = 4;
    wait_cycles(4 * PERIOD_CYCLES);
    check_true("stale current detected", istale);
    i_skip_phase = -1;
    wait_cycles(PERIOD_CYCLES);
    check_true("stale level clears", !istale);

    // Run low holds both levels low
    run = 0;
    v_enable = 0;
    i_enable = 0;
    vadc_valid <= 1'b0;
    iadc_valid <= 1'b0;
    wait_cycles(4 * PERIOD_CYCLES);
    check_true("levels low while not running", !vmiss && !istale);
    run = 1;
    v_enable = 1;
    i_enable = 1;
    wait_cycles(PERIOD_CYCLES);
  endtask

  // RANDOM TRAFFIC
  task automatic run_random(int length);
    int next_v;
    int next_i;
    int rr_phase;
    int reset_at [2];

    v_enable = 0;
    i_enable = 0;
    random_traffic = 1;
    next_v = 3;
    next_i = 7;
    rr_phase = 0;
    reset_at[0] = length / 3 + int'($urandom_range(1000));
    reset_at[1] = 2 * length / 3 + int'($urandom_range(1000));
    for (int t = 0; t < length; t++) begin
      @(negedge clk);
      vadc_valid <= 1'b0;
      iadc_valid <= 1'b0;

      // Voltage: mostly once a slot, with early, late and full-scale samples
      if (t >= next_v) begin
        int roll;
        roll = int'($urandom_range(99));
        vadc_valid <= 1'b1;
        if (roll < 3) vadc_data <= vadc_t'(VADC_TOP);
        else if (roll < 5) vadc_data <= vadc_t'(VADC_BOTTOM);
        else vadc_data <= vadc_t'($urandom_range(400) - 200);
        roll = int'($urandom_range(99));
        if (roll < 8) next_v = t + 1 + int'($urandom_range(30));
        else if (roll < 12) next_v = t + SLOT_CYCLES * (2 + int'($urandom_range(4)));
        else next_v = t + SLOT_CYCLES + int'($urandom_range(2)) - 1;
      end

      // Current: round robin, some missing, some back to back, some out of order
      if (t >= next_i) begin
        int roll;
        roll = int'($urandom_range(99));
        iadc_valid <= roll >= 4;
        iadc_phase <= (roll < 7) ? phase_idx_t'($urandom_range(
            NUM_PHASES - 1
        )) : phase_idx_t'(rr_phase);
        iadc_data <= iadc_t'($urandom_range(255));
        rr_phase = (rr_phase + 1) % NUM_PHASES;
        roll = int'($urandom_range(99));
        next_i = t + ((roll < 6) ? 1 : SLOT_CYCLES);
      end

      // Phase count at period boundaries, run and configuration changes
      if (tb_cycle == 5'd1 && tb_slot == '0 && $urandom_range(99) < 20) begin
        nph <= nph_t'($urandom_range(PHASE_BITS));
      end
      if ($urandom_range(2999) == 0) run <= !run;
      if ($urandom_range(1999) == 0) begin
        cfg.v_avg_shift <= 4'($urandom_range(15));
        cfg.i_avg_shift_next <= 4'($urandom_range(15));
        cfg.vmiss_slots <= 8'($urandom_range(4));
        cfg.vadc_center <= 12'($urandom_range(4095));
        cfg.offset[$urandom_range(NUM_PHASES-1)] <= iadc_t'($urandom_range(255));
        cfg.gain[$urandom_range(NUM_PHASES-1)] <= gain_t'($urandom_range(1023));
      end

      // Reset in mid-traffic
      if (t == reset_at[0] || t == reset_at[1]) begin
        apply_reset(1 + int'($urandom_range(5)));
      end
    end
    vadc_valid <= 1'b0;
    iadc_valid <= 1'b0;
    wait_cycles(20);
    random_traffic = 0;
  endtask

  // MAIN
  string test_name;
  int    length;

  initial begin
    errors = 0;
    cycles = 0;
    checks = 0;
    early_sent = 0;
    vdrop_seen = 0;
    vfull_seen = 0;
    vmiss_seen = 0;
    istale_seen = 0;
    inactive_is_seen = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      last_raw[p] = 0;
      raw_seen[p] = 0;
    end
    random_traffic = 0;
    v_enable = 0;
    i_enable = 0;
    v_offset = 5;
    v_level = 40;
    i_offset = 11;
    i_skip_phase = -1;
    i_base = 20;
    nph_pending = -1;
    // Give the asynchronous reset an edge, since a random start state may begin out of reset
    started = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    started = 1'b1;
    run = 1'b1;
    nph = nph_t'(PHASE_BITS);
    vadc_valid = 1'b0;
    vadc_data = '0;
    iadc_valid = 1'b0;
    iadc_phase = '0;
    iadc_data = '0;
    default_config();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", length)) length = 60000;

    wait_cycles(3);
    #(CLK_HALF / 2) rst_n = 1'b1;

    // A sample in the first cycle after reset is accepted
    vadc_valid <= 1'b1;
    vadc_data  <= vadc_t'(10);
    @(posedge clk);
    #1;
    check_true("first sample after reset accepted", vloop_valid && vrail == vrail_t'(3020));
    @(negedge clk);
    vadc_valid <= 1'b0;
    wait_cycles(SLOT_CYCLES);
    v_enable = 1;
    i_enable = 1;

    case (test_name)
      "directed": begin
        run_directed();
        check_true("vmiss seen", vmiss_seen > 0);
        check_true("istale seen", istale_seen > 0);
      end
      "random": begin
        run_random(length);
        check_true("drops seen", vdrop_seen > 0);
        check_true("full scale seen", vfull_seen > 0);
      end
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    check_true("checker ran", checks > 1000);
    $display("%0d cycles checked", checks);
    if (errors == 0) $display("TB_RESULT: PASS");
    else $display("TB_RESULT: FAIL %0d errors", errors);
    $finish;
  end

endmodule
