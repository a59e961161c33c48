// Unit testbench of hm_prot against a cycle model written from the protection notes.

module tb_prot;
  import hm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int ACC_LIMIT_SCALE = 1 << TRIM_FRAC_BITS;
  localparam int EXTRA_FRAC_BITS = 8;  // integrator bits below the telemetry
  localparam int FULL_SCALE = ACC_LIMIT_SCALE << EXTRA_FRAC_BITS;
  localparam int PROP_RATIO = 1 << 7;  // proportional gain over integral gain
  localparam longint DELTA_MAX = (64'sd1 << (TRIM_ACC_BITS + EXTRA_FRAC_BITS)) - 1;

  // DUT SIGNALS
  logic                                        clk;
  logic                                        rst_n;
  timebase_t                                   tb;
  prot_cfg_t                                   cfg;
  mod_cfg_t                                    mcfg;
  logic                                        enable;
  phase_mask_t                                 active;
  phase_mask_t                                 pwm;
  logic                                        boost;
  vsample_t                                    vs;
  isample_t                                    is;
  itot_t                                       i_total;
  logic                                        vmiss;
  logic                                        istale;
  phase_mask_t                                 stage_fault;
  phase_mask_t                                 phase_pwm;
  phase_mask_t                                 phase_en;
  phase_mask_t                                 hold;
  logic        [NUM_PHASES-1:0][TRIM_BITS-1:0] trim;
  logic                                        run;
  prot_sts_t                                   sts;

  hm_prot dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tb_i         (tb),
      .cfg_i        (cfg),
      .mod_cfg_i    (mcfg),
      .enable_i     (enable),
      .active_i     (active),
      .pwm_i        (pwm),
      .boost_i      (boost),
      .vs_i         (vs),
      .is_i         (is),
      .i_total_i    (i_total),
      .vmiss_i      (vmiss),
      .istale_i     (istale),
      .stage_fault_i(stage_fault),
      .phase_pwm_o  (phase_pwm),
      .phase_en_o   (phase_en),
      .hold_o       (hold),
      .trim_o       (trim),
      .run_o        (run),
      .sts_o        (sts)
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
      .nph_i (mcfg.nph),
      .tb_o  (tb)
  );

  assign tb_cycle = tb.cycle;
  assign tb_slot  = tb.slot;

  // ARITHMETIC HELPERS
  function automatic int floor_div(int num, int den);
    int q;
    q = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) q = q - 1;
    return q;
  endfunction

  function automatic longint floor_div_long(longint num, longint den);
    longint q;
    q = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) q = q - 1;
    return q;
  endfunction

  function automatic int clamp(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // REFERENCE MODEL STATE
  phase_mask_t m_meta, m_sync;
  int   m_vheld;
  logic m_vseen;
  phase_mask_t m_cut, m_sup, m_seen;
  int m_count[NUM_PHASES];
  fault_vec_t m_latch;
  phase_mask_t m_stage_latch, m_oc_latch;
  logic m_fault_pins;
  phase_mask_t m_pwm, m_en;
  int m_nph_prev;
  logic m_oc_trunc;
  int m_acc[NUM_PHASES];
  int m_full[NUM_PHASES];
  int m_cmd[NUM_PHASES];
  logic m_s3_valid;
  int m_s3_phase, m_s3_acc, m_s3_prop, m_s2_prop, m_s2_limit, m_s3_limit;
  int m_trim[NUM_PHASES];
  int m_res [NUM_PHASES];
  logic m_s1_valid, m_s2_valid;
  int m_s1_phase, m_s2_phase, m_s1_diff, m_s1_shift, m_s2_delta;

  // Combinational view of the model
  fault_vec_t c_raw, c_in_force;
  logic c_run, c_fault_now, c_tristate, c_latched;
  phase_mask_t c_over, c_reached, c_cut_n, c_sup_n, c_hold;

  function automatic void model_comb();
    int   v_now;
    logic seen_now;
    logic is_over;
    int   periods;
    v_now = vs.valid ? int'(vs.v) : m_vheld;
    seen_now = vs.valid || m_vseen;
    c_latched = (cfg.fault_en & m_latch) != '0;
    c_run = enable && !c_latched;
    is_over = is.valid && (int'(is.current) > int'(cfg.oc_thr));
    periods = (cfg.oc_periods == 0) ? 1 : int'(cfg.oc_periods);
    for (int p = 0; p < NUM_PHASES; p++) begin
      c_over[p] = c_run && active[p] && is_over && (int'(is.phase) == p);
      c_reached[p] = m_count[p] >= periods;
    end
    c_raw = '0;
    c_raw[FLT_OV] = seen_now && (v_now > int'(cfg.ov_thr));
    c_raw[FLT_UV] = seen_now && (v_now < int'(cfg.uv_thr));
    c_raw[FLT_OC] = c_reached != '0;
    c_raw[FLT_STAGE] = m_sync != '0;
    c_raw[FLT_VMISS] = vmiss;
    c_raw[FLT_ISTALE] = istale;
    c_in_force = cfg.fault_en & (c_raw | m_latch);
    c_fault_now = c_in_force != '0;
    c_tristate = (c_in_force & cfg.fault_act) != '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      logic on;
      on = c_run && active[p];
      c_cut_n[p] = on && pwm[p] && (m_cut[p] || m_sup[p] || c_over[p]);
      c_sup_n[p] = on && !pwm[p] && (m_sup[p] || c_over[p]);
    end
    // hold of the pin state that the next edge loads
    if (!enable) c_hold = '0;
    else if (c_fault_now) c_hold = '1;
    else c_hold = c_cut_n | c_sup_n;
  endfunction

  task automatic model_reset();
    m_meta = '0;
    m_sync = '0;
    m_vheld = 0;
    m_vseen = 0;
    m_cut = '0;
    m_sup = '0;
    m_seen = '0;
    m_latch = '0;
    m_stage_latch = '0;
    m_oc_latch = '0;
    m_fault_pins = 0;
    m_pwm = '0;
    m_en = '0;
    m_nph_prev = 0;
    m_oc_trunc = 0;
    m_s1_valid = 0;
    m_s2_valid = 0;
    m_s1_phase = 0;
    m_s2_phase = 0;
    m_s1_diff = 0;
    m_s1_shift = 0;
    m_s2_delta = 0;
    m_s2_prop = 0;
    m_s3_valid = 0;
    m_s3_phase = 0;
    m_s3_acc = 0;
    m_s3_prop = 0;
    m_s2_limit = 0;
    m_s3_limit = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      m_count[p] = 0;
      m_acc[p]   = 0;
      m_full[p]  = 0;
      m_cmd[p]   = 0;
      m_trim[p]  = 0;
      m_res[p]   = 0;
    end
  endtask

  task automatic model_step();
    phase_mask_t cut_n, sup_n;
    int count_n[NUM_PHASES];
    phase_mask_t seen_n;
    int limit;
    logic clear_all;
    logic freeze;
    logic period_last;
    int acc_n[NUM_PHASES];
    int cmd_n[NUM_PHASES];
    int acc_step;
    int cmd_step;
    model_comb();

    // overcurrent
    cut_n = c_cut_n;
    sup_n = c_sup_n;
    for (int p = 0; p < NUM_PHASES; p++) begin
      logic on;
      on = c_run && active[p];
      count_n[p] = m_count[p];
      seen_n[p] = m_seen[p];
      if (!on) begin
        count_n[p] = 0;
        seen_n[p]  = 0;
      end else if (tb.period_start) begin
        seen_n[p] = c_over[p];
        if (!m_seen[p]) count_n[p] = c_over[p] ? 1 : 0;
        else if (c_over[p]) count_n[p] = (m_count[p] < 255) ? m_count[p] + 1 : 255;
      end else if (c_over[p] && !m_seen[p]) begin
        seen_n[p]  = 1;
        count_n[p] = (m_count[p] < 255) ? m_count[p] + 1 : 255;
      end
    end
    m_oc_trunc = (c_over & ~m_cut & ~m_sup) != '0;

    // pins
    if (!enable) begin
      m_en  = '0;
      m_pwm = '0;
    end else if (c_fault_now) begin
      m_en  = (!m_fault_pins || c_tristate) ? '0 : active;
      m_pwm = '0;
    end else begin
      m_en  = active;
      m_pwm = pwm & active & ~cut_n;
    end
    m_fault_pins = enable && c_fault_now;

    // latches
    m_stage_latch = {NUM_PHASES{cfg.fault_en[FLT_STAGE]}} &
        (m_sync | (m_stage_latch & ~{NUM_PHASES{cfg.fault_clear[FLT_STAGE]}}));
    m_oc_latch = {NUM_PHASES{cfg.fault_en[FLT_OC]}} &
        (c_reached | (m_oc_latch & ~{NUM_PHASES{cfg.fault_clear[FLT_OC]}}));
    m_latch = cfg.fault_en & (c_raw | (m_latch & ~cfg.fault_clear));
    m_cut = cut_n;
    m_sup = sup_n;
    m_seen = seen_n;
    for (int p = 0; p < NUM_PHASES; p++) m_count[p] = count_n[p];

    // voltage hold and stage synchronizer
    if (vs.valid) begin
      m_vheld = int'(vs.v);
      m_vseen = 1;
    end
    m_sync = m_meta;
    m_meta = stage_fault;

    // balance
    limit = int'(cfg.trim_limit) * FULL_SCALE;
    clear_all = !enable || !cfg.bal_en;
    freeze = boost || c_latched || (mcfg.apply_armed && (mcfg.nph_next != mcfg.nph));
    period_last = (int'(tb.slot) == NUM_PHASES - 1) && (int'(tb.cycle) == SLOT_CYCLES - 1);
    acc_step = clamp(m_full[m_s2_phase] + m_s2_delta, m_s2_limit);
    cmd_step = floor_div(clamp(m_s3_acc + m_s3_prop, m_s3_limit), FULL_SCALE / ACC_LIMIT_SCALE);
    for (int p = 0; p < NUM_PHASES; p++) begin
      acc_n[p] = m_full[p];
      cmd_n[p] = m_cmd[p];
      if (m_s3_valid && (m_s3_phase == p)) cmd_n[p] = cmd_step;
      if (clear_all || !active[p]) cmd_n[p] = 0;
      if (m_s2_valid && !freeze && (m_s2_phase == p)) acc_n[p] = acc_step;
      if (clear_all || !active[p]) acc_n[p] = 0;
      if (clear_all || !active[p]) begin
        m_trim[p] = 0;
        m_res[p]  = 0;
      end else if (period_last) begin
        int x;
        x = m_cmd[p] + m_res[p];
        m_trim[p] = floor_div(x, ACC_LIMIT_SCALE);
        m_res[p] = x - m_trim[p] * ACC_LIMIT_SCALE;
      end
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      m_full[p] = acc_n[p];
      m_acc[p]  = floor_div(acc_n[p], FULL_SCALE / ACC_LIMIT_SCALE);
      m_cmd[p]  = cmd_n[p];
    end
    m_s3_valid = m_s2_valid && !freeze && !clear_all && active[m_s2_phase];
    m_s3_phase = m_s2_phase;
    m_s3_acc   = acc_step;
    m_s3_prop  = m_s2_prop;
    m_s3_limit = m_s2_limit;
    m_s2_limit = limit;
    m_s2_valid = m_s1_valid;
    m_s2_phase = m_s1_phase;
    begin
      longint wide;
      longint prop;
      wide = floor_div_long(longint'(m_s1_diff) * FULL_SCALE, 64'sd1 << m_s1_shift);
      prop = wide * PROP_RATIO;
      if (wide > DELTA_MAX) wide = DELTA_MAX;
      if (wide < -DELTA_MAX - 1) wide = -DELTA_MAX - 1;
      m_s2_delta = int'(wide);
      if (prop > DELTA_MAX) prop = DELTA_MAX;
      if (prop < -DELTA_MAX - 1) prop = -DELTA_MAX - 1;
      m_s2_prop = int'(prop);
    end
    // a sample in the first cycle of a new phase count is dropped
    m_s1_valid = is.valid && active[is.phase] && !clear_all && (int'(mcfg.nph) == m_nph_prev);
    m_nph_prev = int'(mcfg.nph);
    m_s1_phase = int'(is.phase);
    m_s1_diff  = int'(i_total) - int'(is.current) * (1 << mcfg.nph);
    m_s1_shift = int'(cfg.bal_shift) + int'(mcfg.nph);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  // COMPARISON AT THE FALLING EDGE
  logic compare_on;

  always @(negedge clk) begin
    if (compare_on) begin
      if (!rst_n) begin
        model_comb();
        if (phase_pwm !== '0 || phase_en !== '0 || hold !== c_hold) begin
          errors++;
          $error("pins not idle in reset: pwm %h en %h hold %h/%h", phase_pwm, phase_en, hold,
                 c_hold);
        end
      end else begin
        model_comb();
        if (phase_pwm !== m_pwm || phase_en !== m_en || hold !== c_hold) begin
          errors++;
          $error("cycle %0d pins: pwm %h/%h en %h/%h hold %h/%h (dut/model)", cycles, phase_pwm,
                 m_pwm, phase_en, m_en, hold, c_hold);
        end
        if (run !== c_run) begin
          errors++;
          $error("cycle %0d run %b, model %b", cycles, run, c_run);
        end
        if (sts.fault_raw !== c_raw || sts.fault_latch !== m_latch ||
            sts.stage_latch !== m_stage_latch || sts.oc_latch !== m_oc_latch ||
            sts.oc_trunc !== m_oc_trunc) begin
          errors++;
          $error("cycle %0d status: raw %h/%h latch %h/%h stage %h/%h oc %h/%h trunc %b/%b",
                 cycles, sts.fault_raw, c_raw, sts.fault_latch, m_latch, sts.stage_latch,
                 m_stage_latch, sts.oc_latch, m_oc_latch, sts.oc_trunc, m_oc_trunc);
        end
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (int'($signed(
                  sts.trim_acc[p]
              )) != m_acc[p] || int'($signed(
                  trim[p]
              )) != m_trim[p]) begin
            errors++;
            $error("cycle %0d phase %0d acc %0d/%0d trim %0d/%0d", cycles, p, int'($signed
                   (sts.trim_acc[p])), m_acc[p], int'($signed(trim[p])), m_trim[p]);
          end
        end
      end
    end
  end

  // TRAFFIC STATISTICS
  int stat_driven_high, stat_fault_cycles, stat_first_fault, stat_cut, stat_suppress;
  int stat_oc_latch, stat_trim_nonzero, stat_clear_live;

  always @(negedge clk) begin
    if (rst_n) begin
      if ((phase_pwm & phase_en) != '0) stat_driven_high++;
      if (hold == '1) stat_fault_cycles++;
      if (hold == '1 && phase_en == '0 && (cfg.fault_act & sts.fault_latch) == '0)
        stat_first_fault++;
      if (sts.oc_trunc) stat_cut++;
      if ((m_sup & pwm) != '0) stat_suppress++;
      if (sts.oc_latch != '0) stat_oc_latch++;
      if (trim != '0) stat_trim_nonzero++;
      if ((cfg.fault_clear & sts.fault_latch & sts.fault_raw & cfg.fault_en) != '0)
        stat_clear_live++;
    end
  end

  // STIMULUS HELPERS
  task automatic step(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
      cfg.fault_clear = '0;
      vs.valid = 1'b0;
      is.valid = 1'b0;
    end
  endtask

  task automatic check(logic cond, string what);
    if (!cond) begin
      errors++;
      $error("cycle %0d: %s", cycles, what);
    end
  endtask

  // Compare a directed expectation in the middle of the current cycle.
  task automatic check_mid(logic cond, string what);
    #(CLK_HALF);
    check(cond, what);
    #(CLK_HALF - 2);
  endtask

  function automatic logic pins_safe();
    return (phase_pwm & phase_en) == '0;
  endfunction

  task automatic set_defaults();
    cfg = '0;
    cfg.ov_thr = 12'd3600;
    cfg.uv_thr = 12'd0;
    cfg.oc_thr = 11'd800;
    cfg.oc_periods = 8'd4;
    cfg.bal_shift = 4'd6;
    cfg.trim_limit = 6'd16;
    mcfg = '0;
    mcfg.nph = nph_t'(PHASE_BITS);
    mcfg.nph_next = nph_t'(PHASE_BITS);
    enable = 1'b0;
    active = active_mask(nph_t'(PHASE_BITS));
    pwm = '0;
    boost = 1'b0;
    vs = '0;
    is = '0;
    i_total = '0;
    vmiss = 1'b0;
    istale = 1'b0;
    stage_fault = '0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
  endtask

  // Sample a voltage for one cycle.
  task automatic send_v(int v, logic early = 1'b0);
    vs.valid = 1'b1;
    vs.v = vrail_t'(v);
    vs.early = early;
  endtask

  task automatic send_i(int phase, int current);
    is.valid   = 1'b1;
    is.phase   = phase_idx_t'(phase);
    is.current = icur_t'(current);
  endtask

  task automatic wait_period_start();
    while (!(tb_cycle == '0 && tb_slot == '0)) step();
  endtask

  // DIRECTED: ONE FAULT SOURCE FROM ITS FIRST SAMPLING EDGE
  // Raises a source, checks the first cycle, the action, the hold, a clear
  // meeting the live source, and the release.
  task automatic fault_source(fault_src_e src, logic tristate);
    int edges_to_safe;
    string name;
    name = src.name();
    set_defaults();
    cfg.fault_en[src] = 1'b1;
    cfg.fault_act[src] = tristate;
    cfg.oc_periods = 8'd1;
    enable = 1'b1;
    pwm = '1;
    step(4);
    check(phase_en == active && phase_pwm == active, {name, ": pins not running before the fault"});

    // raise the source
    case (src)
      FLT_STAGE: begin
        // The pin changes away from the clock edge; the first sampling edge is the next one.
        #2 stage_fault[1] = 1'b1;
        edges_to_safe = 2;
      end
      FLT_OV: begin
        send_v(3700, 1'b1);
        edges_to_safe = 1;
      end
      FLT_UV: begin
        cfg.uv_thr = 12'd600;
        send_v(500);
        edges_to_safe = 1;
      end
      FLT_VMISS: begin
        vmiss = 1'b1;
        edges_to_safe = 1;
      end
      FLT_ISTALE: begin
        istale = 1'b1;
        edges_to_safe = 1;
      end
      default: begin
        send_i(2, 900);
        edges_to_safe = 2;
      end
    endcase

    // For the stage fault the first sampling edge is the next one, so the
    // step below ends on it; the others were sampled at the edge before.
    if (src == FLT_STAGE) begin
      step();
    end
    for (int e = 1; e <= edges_to_safe + 1; e++) begin
      step();
      if (e < edges_to_safe) begin
        check_mid(phase_en == active, {name, ": pins safe earlier than the design says"});
      end else if (e == edges_to_safe) begin
        check_mid(phase_en == '0 && phase_pwm == '0, {name, ": first fault cycle not tri-stated"});
      end else begin
        check_mid(pins_safe(), {name, ": pins not safe"});
        check(phase_en == (tristate ? '0 : active), {name, ": action state wrong"});
      end
    end
    check(sts.fault_latch[src], {name, ": not latched"});
    check(!run, {name, ": run still high"});

    // clear while the source is live
    if (src == FLT_OC) begin
      // The count clears once run is low, so the source is no longer live.
      check(!sts.fault_raw[FLT_OC], "oc: source still live after the latch");
    end else begin
      cfg.fault_clear[src] = 1'b1;
      step(2);
      check(sts.fault_latch[src], {name, ": a clear meeting the live source released it"});
    end

    // remove the source and hold
    stage_fault = '0;
    vmiss = 1'b0;
    istale = 1'b0;
    cfg.uv_thr = 12'd0;
    send_v(3000);
    step(40);
    check(sts.fault_latch[src] && !run && pins_safe(), {name, ": fault not held"});

    // clear
    cfg.fault_clear[src] = 1'b1;
    step();
    check_mid(!sts.fault_latch[src] && run, {name, ": clear did not release"});
    step();
    check_mid(phase_en == active && phase_pwm == active, {name, ": pins did not resume"});
  endtask

  // DIRECTED: TRI-STATE WINS AND A DISABLED SOURCE
  task automatic test_actions();
    set_defaults();
    cfg.fault_en[FLT_VMISS] = 1'b1;
    cfg.fault_en[FLT_ISTALE] = 1'b1;
    cfg.fault_act[FLT_ISTALE] = 1'b1;
    enable = 1'b1;
    pwm = active;
    step(4);

    vmiss = 1'b1;
    step(3);
    check_mid(phase_en == active && phase_pwm == '0, "low action not in force");
    istale = 1'b1;
    step(2);
    check_mid(phase_en == '0, "tri-state did not win over low");
    istale = 1'b0;
    cfg.fault_clear[FLT_ISTALE] = 1'b1;
    step(3);
    check_mid(phase_en == active && phase_pwm == '0, "low action did not return");
    vmiss = 1'b0;
    cfg.fault_clear[FLT_VMISS] = 1'b1;
    step(3);
    check_mid(run && phase_pwm == active, "pins did not resume after both clears");

    // disabled source
    cfg.fault_en = '0;
    cfg.fault_en[FLT_OV] = 1'b1;
    vmiss = 1'b1;
    stage_fault = 16'h0004;
    step(6);
    check_mid(run && phase_pwm == active && sts.fault_latch == '0, "a disabled source acted");
    check(sts.fault_raw[FLT_VMISS] && sts.fault_raw[FLT_STAGE],
          "raw vector misses a disabled source");

    // disabling a latched source releases it
    cfg.fault_en[FLT_VMISS] = 1'b1;
    step(3);
    check_mid(!run && sts.fault_latch[FLT_VMISS], "enabled source did not latch");
    vmiss = 1'b0;
    cfg.fault_en[FLT_VMISS] = 1'b0;
    step(2);
    check_mid(run && sts.fault_latch == '0, "disabling did not release the latch");
    stage_fault = '0;
    step(4);
  endtask

  // DIRECTED: OVERCURRENT CUT OF A PULSE WITH A FINE EDGE PENDING
  task automatic test_oc_cut();
    int phase;
    phase = 3;
    set_defaults();
    cfg.oc_periods = 8'd200;
    enable = 1'b1;
    step(4);
    // A pulse whose fine edge would fall late in the window: the strobe goes
    // out while pwm is high, and the sample arrives between strobe and fall.
    pwm[phase] = 1'b1;
    step(5);
    check_mid(phase_pwm[phase], "pulse not at the pin");
    send_i(phase, 801);
    step();
    check_mid(!phase_pwm[phase] && hold[phase] && sts.oc_trunc, "pin not cut at the next update");
    for (int c = 0; c < 12; c++) begin
      step();
      check_mid(!phase_pwm[phase] && hold[phase], "cut pin rose before the modulator fell");
    end
    pwm[phase] = 1'b0;
    step();
    check_mid(!phase_pwm[phase], "pin high after the modulator fell");
    step();
    check_mid(!hold[phase], "hold outlived the pulse");
    step(10);
    pwm[phase] = 1'b1;
    step();
    check_mid(phase_pwm[phase], "next pulse not normal");
    // a sample at the threshold does not cut
    send_i(phase, 800);
    step(2);
    check_mid(phase_pwm[phase], "a sample at the threshold cut the pulse");
    pwm[phase] = 1'b0;
    step(3);
  endtask

  // DIRECTED: A SAMPLE WHILE THE PHASE IS LOW SUPPRESSES THE NEXT PULSE
  task automatic test_oc_suppress();
    int phase;
    phase = 6;
    set_defaults();
    cfg.oc_periods = 8'd200;
    enable = 1'b1;
    step(4);
    send_i(phase, 1200);
    step();
    check_mid(hold[phase] && !phase_pwm[phase], "suppression not held");
    step(7);
    pwm[phase] = 1'b1;
    for (int c = 0; c < 20; c++) begin
      step();
      check_mid(!phase_pwm[phase] && hold[phase], "suppressed pulse reached the pin");
    end
    pwm[phase] = 1'b0;
    step(2);
    check_mid(!hold[phase], "hold outlived the suppressed pulse");
    step(4);
    pwm[phase] = 1'b1;
    step();
    check_mid(phase_pwm[phase], "pulse after the suppressed one not normal");
    pwm[phase] = 1'b0;
    step(3);
  endtask

  // DIRECTED: NO FINE CODE LEFT WITHOUT A FALL
  // The edge generator decides a strobe in cycle t from hold_o, puts it on the port in t+1,
  // and the modulator falls in t+1. The delay line spends a code only on a pin fall after the
  // strobe cycle, so a phase strobed from cycle t must still be high at the pin in t+1.
  // Kinds: 0 overcurrent, 1 fault level and 2 over-voltage sample in the decision cycle,
  // 3 overcurrent in the strobe cycle, 4 overcurrent one cycle before the decision.
  task automatic strobe_case(int kind);
    int phase;
    logic strobe;
    string what;
    phase = 9;
    what  = $sformatf("strobe case %0d", kind);
    set_defaults();
    cfg.oc_periods = 8'd200;
    cfg.fault_en[FLT_VMISS] = 1'b1;
    cfg.fault_en[FLT_OV] = 1'b1;
    enable = 1'b1;
    do_reset();
    step(4);
    pwm[phase] = 1'b1;
    step(6);
    check(phase_pwm[phase] && phase_en[phase], {what, ": pulse not at the pin"});
    if (kind == 4) begin
      send_i(phase, 900);
      step();
    end

    // decision cycle t
    case (kind)
      0: send_i(phase, 900);
      1: vmiss = 1'b1;
      2: send_v(3700);
      default: ;
    endcase
    #1;
    strobe = !hold[phase];
    step();

    // strobe cycle t+1, in which the modulator falls
    pwm[phase] = 1'b0;
    if (kind == 3) send_i(phase, 900);
    #1;
    if (strobe) begin
      check(phase_pwm[phase] && phase_en[phase], {
            what, ": code strobed for a phase whose pin falls in the strobe cycle"});
    end
    step();
    vmiss = 1'b0;
    send_v(3000);
    step();
    cfg.fault_clear = '1;
    step(4);
  endtask

  // DIRECTED: A SAMPLE IN THE FIRST CYCLE OF A SHED
  // The sensing unit drops the leaving phases from the total one cycle after the new count is
  // in force. Every phase carries the same current here, so any update must leave the
  // integrator where it was.
  task automatic test_shed_mean();
    int acc_before;
    set_defaults();
    cfg.bal_en = 1'b1;
    cfg.bal_shift = 4'd2;
    cfg.trim_limit = 6'd63;
    enable = 1'b1;
    i_total = itot_t'(NUM_PHASES * 150);
    step(4);
    while (!tb.last_window_start) step();
    mcfg.apply_armed = 1'b1;
    mcfg.nph_next = nph_t'(PHASE_BITS - 1);
    step();
    wait_period_start();

    // first cycle at half the phases, with the total of the cycle before
    mcfg.apply_armed = 1'b0;
    mcfg.nph = nph_t'(PHASE_BITS - 1);
    active = active_mask(mcfg.nph);
    acc_before = int'($signed(sts.trim_acc[4]));
    send_i(4, 150);
    step();
    i_total = itot_t'(NUM_PHASES / 2 * 150);
    step(4);
    check(int'($signed(sts.trim_acc[4])) == acc_before,
          "a sample in the first cycle of a shed was judged against the old total");

    // the next sample of the same phase is taken as usual
    send_i(4, 100);
    step(4);
    check(int'($signed(sts.trim_acc[4])) == acc_before + 50 * ACC_LIMIT_SCALE / 4,
          "a sample after the shed was not taken");
  endtask

  // DIRECTED: CONSECUTIVE TRUNCATED PERIODS
  // With at_start set, each sample falls in the period_start cycle itself.
  task automatic oc_periods_run(int periods, int pattern_length, logic [15:0] pattern,
                                logic expect_fault, logic at_start = 1'b0);
    int phase;
    int latched_after;
    phase = 5;
    set_defaults();
    cfg.fault_en[FLT_OC] = 1'b1;
    cfg.oc_periods = 8'(periods);
    enable = 1'b1;
    do_reset();
    step(2);
    latched_after = -1;
    for (int n = 0; n < pattern_length; n++) begin
      wait_period_start();
      if (!at_start) step(5 * SLOT_CYCLES);
      if (pattern[n]) begin
        pwm[phase] = 1'b1;
        if (!at_start) step(3);
        send_i(phase, 1000);
        step();
        step();
        if (sts.oc_latch[phase] && latched_after < 0) latched_after = n;
        pwm[phase] = 1'b0;
      end
      step(3);
      if (sts.oc_latch[phase] && latched_after < 0) latched_after = n;
    end
    if (expect_fault) begin
      check(sts.fault_latch[FLT_OC] && !run, "overcurrent fault not latched");
      check(latched_after == pattern_length - 1, "overcurrent fault latched in the wrong period");
    end else begin
      check(!sts.fault_latch[FLT_OC] && run, "overcurrent fault latched early");
    end
    $display("oc run: periods %0d pattern %b latched after %0d", periods, pattern, latched_after);
    cfg.fault_clear[FLT_OC] = 1'b1;
    step(3);
  endtask

  // DIRECTED: BALANCE INTEGRATOR AND DITHER
  // The model checks every cycle; here we also check the average trim of a
  // settled phase against its command.
  task automatic test_balance();
    int currents [NUM_PHASES];
    int sum_trim;
    int periods;
    int acc_seen;
    int cmd_seen;
    set_defaults();
    cfg.bal_en = 1'b1;
    cfg.bal_shift = 4'd9;
    cfg.trim_limit = 6'd20;
    enable = 1'b1;
    step(4);
    for (int p = 0; p < NUM_PHASES; p++) currents[p] = 100 + 6 * p - ((p % 3) * 17);
    // samples, one per slot in round robin
    for (int n = 0; n < 12 * NUM_PHASES; n++) begin
      int total;
      total = 0;
      for (int p = 0; p < NUM_PHASES; p++) total += currents[p];
      i_total = itot_t'(total);
      while (tb_cycle != 5) step();
      send_i(int'(tb_slot), currents[tb_slot] + $urandom_range(0, 4));
      step();
    end
    // freeze during boost
    acc_seen = int'($signed(sts.trim_acc[0]));
    boost = 1'b1;
    while (tb_cycle != 5) step();
    send_i(0, 500);
    step(SLOT_CYCLES);
    check(int'($signed(sts.trim_acc[0])) == acc_seen, "integrator moved during boost");
    boost = 1'b0;

    // average of the dithered trim with the command still
    wait_period_start();
    sum_trim = 0;
    periods  = 64;
    acc_seen = int'($signed(sts.trim_acc[7]));
    cmd_seen = m_cmd[7];
    check(
        cmd_seen != acc_seen && cmd_seen > -20 * ACC_LIMIT_SCALE && cmd_seen < 20 * ACC_LIMIT_SCALE,
        "command of phase 7 not set by both terms");
    for (int n = 0; n < periods; n++) begin
      step();
      sum_trim += int'($signed(trim[7]));
      step(PERIOD_CYCLES - 1);
    end
    check(int'($signed(sts.trim_acc[7])) == acc_seen, "accumulator moved without samples");
    check(
        (sum_trim * ACC_LIMIT_SCALE - cmd_seen * periods) < 2 * ACC_LIMIT_SCALE &&
          (sum_trim * ACC_LIMIT_SCALE - cmd_seen * periods) > -2 * ACC_LIMIT_SCALE,
        "dithered trim does not average to the command");
    $display("balance: acc[7] %0d, command %0d, trim sum over %0d periods %0d", acc_seen, cmd_seen,
             periods, sum_trim);

    // frozen while a phase count change is armed, then shed clears
    mcfg.apply_armed = 1'b1;
    mcfg.nph_next = nph_t'(PHASE_BITS - 1);
    acc_seen = int'($signed(sts.trim_acc[2]));
    while (tb_cycle != 5 || tb_slot != 2) step();
    send_i(2, 0);
    step(8);
    check(int'($signed(sts.trim_acc[2])) == acc_seen, "integrator moved with a shed armed");
    wait_period_start();
    mcfg.apply_armed = 1'b0;
    mcfg.nph = nph_t'(PHASE_BITS - 1);
    active = active_mask(mcfg.nph);
    step(2);
    check(sts.trim_acc[1] == '0 && trim[1] == '0, "shed phase kept its trim");
    step(4 * PERIOD_CYCLES);
    cfg.bal_en = 1'b0;
    step(2);
    check(sts.trim_acc == '0 && trim == '0, "trims not cleared with balance off");
  endtask

  // DIRECTED: NO COMMON DRIFT
  // Fifteen phases read 100 and one reads 101, so the mean is not a whole LSB.
  // The integrators must keep a zero sum, round after round.
  task automatic test_balance_mean();
    int sum_acc;
    int worst;
    set_defaults();
    cfg.bal_en = 1'b1;
    cfg.bal_shift = 4'd6;
    cfg.trim_limit = 6'd63;
    enable = 1'b1;
    i_total = itot_t'(NUM_PHASES * 100 + 1);
    step(4);
    worst = 0;
    for (int n = 0; n < 64 * NUM_PHASES; n++) begin
      while (tb_cycle != 5) step();
      send_i(int'(tb_slot), (tb_slot == 3) ? 101 : 100);
      step(4);
      sum_acc = 0;
      for (int p = 0; p < NUM_PHASES; p++) sum_acc += int'($signed(sts.trim_acc[p]));
      if (sum_acc > worst) worst = sum_acc;
      if (-sum_acc > worst) worst = -sum_acc;
    end
    // each telemetry value is floored, so the sum may read up to one LSB low a phase
    check(worst < NUM_PHASES, "integrators drift together");
    check(int'($signed(sts.trim_acc[3])) < -ACC_LIMIT_SCALE / 2,
          "the phase above the mean was not trimmed down");
    $display("balance_mean: worst integrator sum %0d, phase 3 at %0d", worst, int'($signed
             (sts.trim_acc[3])));
  endtask

  // DIRECTED: LIMIT CHANGE AROUND A SAMPLE
  // The limit drops from 40 to 10 steps in each cycle from the sample to the
  // command stage in turn. Both clamps take the limit of the second stage, and
  // the model checks every cycle.
  task automatic test_balance_limit();
    set_defaults();
    cfg.bal_en = 1'b1;
    cfg.bal_shift = 4'd0;
    cfg.trim_limit = 6'd40;
    enable = 1'b1;
    i_total = itot_t'(NUM_PHASES * 100);
    step(4);
    for (int offset = 0; offset < 5; offset++) begin
      for (int sign = 0; sign < 2; sign++) begin
        int phase;
        while (tb_cycle != 5) step();
        phase = int'(tb_slot);
        send_i(phase, sign ? 70 : 130);
        for (int n = 0; n < 6; n++) begin
          if (n == offset) cfg.trim_limit = 6'd10;
          step();
        end
        check(int'($signed(sts.trim_acc[phase])) != 0, "sample did not reach the integrator");
        cfg.trim_limit = 6'd40;
        step(2);
      end
    end

    // the commands reach the trims at the period end
    step();
    wait_period_start();
    step();
  endtask

  // RANDOM TRAFFIC
  // Every feature at once, with occasional asynchronous resets when asked.
  task automatic random_traffic(int length, logic with_resets);
    int pulse_len[NUM_PHASES];
    set_defaults();
    cfg.fault_en = fault_vec_t'($urandom);
    cfg.fault_act = fault_vec_t'($urandom);
    cfg.oc_thr = 11'(600 + $urandom_range(0, 300));
    cfg.oc_periods = 8'($urandom_range(0, 3));
    cfg.bal_en = 1'b1;
    cfg.bal_shift = 4'($urandom_range(0, 8));
    cfg.trim_limit = 6'($urandom_range(1, 63));
    cfg.ov_thr = 12'd3400;
    cfg.uv_thr = 12'd2600;
    enable = 1'b1;
    for (int p = 0; p < NUM_PHASES; p++) pulse_len[p] = 0;
    for (int n = 0; n < length; n++) begin
      // modulator-like pulses
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (pulse_len[p] > 0) begin
          pulse_len[p]--;
          if (pulse_len[p] == 0) pwm[p] = ~pwm[p];
        end else begin
          pulse_len[p] = $urandom_range(1, 60);
        end
      end
      pwm = pwm & active;
      if (tb_cycle == 3) begin
        int total;
        int current;
        total   = $urandom_range(0, 16000) - 2000;
        i_total = itot_t'(total);
        current = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 1200) : $urandom_range(0, 700);
        send_i(int'(tb_slot), current - 100);
      end
      if (tb_cycle == 9 || $urandom_range(0, 200) == 0) begin
        int v;
        v = ($urandom_range(0, 40) == 0) ? $urandom_range(2400, 3700) : $urandom_range(2700, 3300);
        send_v(v, tb_cycle != 9);
      end
      if (!vmiss && $urandom_range(0, 3000) == 0) vmiss = 1'b1;
      if (vmiss && $urandom_range(0, 20) == 0) vmiss = 1'b0;
      if (!istale && $urandom_range(0, 3000) == 0) istale = 1'b1;
      if (istale && $urandom_range(0, 20) == 0) istale = 1'b0;
      if ($urandom_range(0, 2000) == 0) begin
        stage_fault = phase_mask_t'(1 << $urandom_range(0, NUM_PHASES - 1));
      end
      if ($urandom_range(0, 30) == 0) stage_fault = '0;
      if ($urandom_range(0, 40) == 0) cfg.fault_clear = fault_vec_t'($urandom);
      if ($urandom_range(0, 2000) == 0) cfg.fault_en = fault_vec_t'($urandom);
      if ($urandom_range(0, 1500) == 0) cfg.fault_act = fault_vec_t'($urandom);
      if (enable && $urandom_range(0, 5000) == 0) enable = 1'b0;
      if (!enable && $urandom_range(0, 100) == 0) enable = 1'b1;
      if ($urandom_range(0, 700) == 0) boost = ~boost;
      if ($urandom_range(0, 500) == 0) cfg.trim_limit = 6'($urandom_range(0, 63));
      if ($urandom_range(0, 4000) == 0) cfg.bal_shift = 4'($urandom_range(0, 15));
      if (cfg.bal_en && $urandom_range(0, 8000) == 0) cfg.bal_en = 1'b0;
      if (!cfg.bal_en && $urandom_range(0, 200) == 0) cfg.bal_en = 1'b1;
      if (tb.period_start && $urandom_range(0, 20) == 0) begin
        mcfg.nph = nph_t'($urandom_range(0, PHASE_BITS));
        mcfg.nph_next = mcfg.nph;
        active = active_mask(mcfg.nph);
      end
      if (tb.last_window_start && $urandom_range(0, 10) == 0) begin
        mcfg.apply_armed = 1'b1;
        mcfg.nph_next = nph_t'($urandom_range(0, PHASE_BITS));
      end
      if (tb.period_start && mcfg.apply_armed) mcfg.apply_armed = 1'b0;
      if (with_resets && $urandom_range(0, 5000) == 0) begin
        // reset away from the clock edge, held across a few edges
        #2 rst_n = 1'b0;
        step($urandom_range(1, 4));
        #1 rst_n = 1'b1;
      end
      step();
    end
  endtask

  // TEST SELECTION
  string test_name;

  initial begin
    errors = 0;
    cycles = 0;
    compare_on = 1'b0;
    set_defaults();
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    #(3 * CLK_HALF);
    compare_on = 1'b1;
    step(3);
    rst_n = 1'b1;
    // an access in the first cycle after reset
    send_i(0, 1500);
    send_v(3000);
    step();

    case (test_name)
      "sources": begin
        fault_source(FLT_STAGE, 1'b0);
        fault_source(FLT_STAGE, 1'b1);
        fault_source(FLT_OV, 1'b0);
        fault_source(FLT_OV, 1'b1);
        fault_source(FLT_UV, 1'b1);
        fault_source(FLT_VMISS, 1'b0);
        fault_source(FLT_ISTALE, 1'b1);
        fault_source(FLT_OC, 1'b0);
      end
      "actions": test_actions();
      "oc_cut": begin
        test_oc_cut();
        test_oc_suppress();
      end
      "oc_count": begin
        oc_periods_run(3, 3, 16'b111, 1'b1);
        oc_periods_run(3, 6, 16'b11011, 1'b0);
        oc_periods_run(0, 1, 16'b1, 1'b1);
        oc_periods_run(2, 4, 16'b1010, 1'b0);
        oc_periods_run(3, 3, 16'b111, 1'b1, 1'b1);
        oc_periods_run(2, 3, 16'b101, 1'b0, 1'b1);
      end
      "balance": test_balance();
      "strobe": for (int kind = 0; kind < 5; kind++) strobe_case(kind);
      "shed_mean": test_shed_mean();
      "balance_mean": test_balance_mean();
      "balance_limit": test_balance_limit();
      "random": random_traffic(60000, 1'b0);
      "reset": random_traffic(60000, 1'b1);
      // Enable and phase states already high when reset ends: the pins follow
      // the modulator from the first cycle, with no phase cut.
      "reset_enabled": begin
        enable = 1'b1;
        pwm = active;
        do_reset();
        step(8);
        check(phase_pwm == active, "pins follow the modulator after a reset with enable high");
        pwm = '0;
        step(4);
      end
      default: begin
        errors++;
        $error("unknown test %s", test_name);
      end
    endcase

    step(4);
    $display(
        "traffic: driven %0d, fault %0d, tri-stated low-action %0d, cuts %0d, suppressed rises %0d",
        stat_driven_high, stat_fault_cycles, stat_first_fault, stat_cut, stat_suppress);
    $display("traffic: oc latch %0d, trim nonzero %0d, clear meeting live source %0d",
             stat_oc_latch, stat_trim_nonzero, stat_clear_live);
    if (errors == 0) $display("TB_RESULT: PASS");
    else $display("TB_RESULT: FAIL %0d errors", errors);
    $finish;
  end

endmodule
