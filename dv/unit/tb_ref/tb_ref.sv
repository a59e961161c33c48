// Unit testbench of hm_ref against a cycle model written from the sensing notes.
`timescale 1ns / 1ps

module tb_ref;
  import hm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam longint FRAC_ONE = 64'd1 << RAMP_FRAC_BITS;
  localparam real CLOCK_MHZ = 480.0;
  localparam real CODE_MV = 0.25;
  localparam real LL_BOUND = 1.0 / 32.0;

  // DUT SIGNALS
  logic      clk;
  logic      rst_n;
  timebase_t tb;
  ref_cfg_t  cfg;
  logic      enable;
  logic      run;
  logic      tgt_valid;
  vcode_t    tgt_code;
  slew_t     tgt_slew;
  vrail_t    vrail;
  itot_t     i_total;
  logic      tgt_ready;
  vref_t     ref_ll;
  vcode_t    target;
  ramp_t     ramp;
  logic      ramp_busy;
  ref_evt_t  evt;

  hm_ref dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tb_i       (tb),
      .cfg_i      (cfg),
      .enable_i   (enable),
      .run_i      (run),
      .tgt_valid_i(tgt_valid),
      .tgt_code_i (tgt_code),
      .tgt_slew_i (tgt_slew),
      .vrail_i    (vrail),
      .i_total_i  (i_total),
      .tgt_ready_o(tgt_ready),
      .ref_ll_o   (ref_ll),
      .target_o   (target),
      .ramp_o     (ramp),
      .ramp_busy_o(ramp_busy),
      .evt_o      (evt)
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
      .nph_i (nph_t'(PHASE_BITS)),
      .tb_o  (tb)
  );

  assign tb_cycle = tb.cycle;
  assign tb_slot  = tb.slot;

  // INDEPENDENT SLEW STEPS
  // 0.625 mV/us times 2^code over one slot, in 2^-16 target codes, rounded to nearest.
  longint step_table[8];

  initial begin
    for (int code = 0; code < 8; code++) begin
      real per_slot;
      per_slot = 0.625 * (2.0 ** code) * (real'(SLOT_CYCLES) / CLOCK_MHZ) / CODE_MV;
      step_table[code] = longint'($floor(per_slot * real'(FRAC_ONE) + 0.5));
    end
  end

  function automatic int clamp_code(int value, int low, int high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // REFERENCE MODEL
  logic   m_alive;
  logic   m_run_prev;
  int     m_target;
  int     m_slew;
  longint m_ramp;
  logic   e_clamp;
  logic   e_done;
  longint m_stage_ramp;
  longint m_stage_drop;
  int     e_ref;
  real    e_exact;
  int     accepted;
  int     clamped;
  int     done_count;

  task automatic model_reset();
    m_alive = 0;
    m_run_prev = 0;
    m_target = 0;
    m_slew = 0;
    m_ramp = 0;
    e_clamp = 0;
    e_done = 0;
    m_stage_ramp = 0;
    m_stage_drop = 0;
    e_ref = 0;
    e_exact = 0.0;
  endtask

  task automatic model_step();
    longint goal;
    longint ramp_before;
    real scaled;

    // Load line: second stage from the values registered one edge earlier
    e_exact = real'(m_stage_ramp) / real'(FRAC_ONE) - real'(m_stage_drop) / 4096.0;
    scaled  = $floor(e_exact * 16.0 + 0.5);
    if (scaled < 0.0) e_ref = 0;
    else if (scaled > 65535.0) e_ref = 65535;
    else e_ref = int'(scaled);
    // Stopped, or restarting at this edge: the load line takes the value a restart loads
    if (run && m_run_prev) m_stage_ramp = m_ramp;
    else
      m_stage_ramp = longint'(clamp_code(int'(vrail), int'(cfg.vmin), int'(cfg.vmax))) * FRAC_ONE;
    m_stage_drop = longint'(cfg.r_ll) * longint'(i_total);

    // Ramp, using the target in force before this edge
    goal = longint'(m_target) * FRAC_ONE;
    ramp_before = m_ramp;
    e_done = 0;
    if (run && !m_run_prev) begin
      m_ramp = longint'(clamp_code(int'(vrail), int'(cfg.vmin), int'(cfg.vmax))) * FRAC_ONE;
    end else if (run && tb.slot_start && m_ramp != goal) begin
      if (m_ramp < goal)
        m_ramp = (m_ramp + step_table[m_slew] > goal) ? goal : m_ramp + step_table[m_slew];
      else m_ramp = (m_ramp - step_table[m_slew] < goal) ? goal : m_ramp - step_table[m_slew];
      e_done = m_ramp == goal;
    end
    m_run_prev = run;

    // Target port
    e_clamp = 0;
    if (tgt_valid && m_alive && enable) begin
      m_target = clamp_code(int'(tgt_code), int'(cfg.vmin), int'(cfg.vmax));
      m_slew   = int'(tgt_slew);
      e_clamp  = m_target != int'(tgt_code);
      accepted++;
      if (e_clamp) clamped++;
    end
    if (e_done) done_count++;
    m_alive = 1;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  // CHECKER
  int   checks;
  logic started;

  task automatic expect_int(string what, longint got, longint want);
    if (got != want) begin
      errors++;
      if (errors < 20) $display("%0t %s: got %0d, expected %0d", $time, what, got, want);
    end
  endtask

  task automatic check_true(string what, logic condition);
    if (!condition) begin
      errors++;
      $display("%0t check failed: %s", $time, what);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && started) begin
      checks++;
      expect_int("tgt_ready", tgt_ready, m_alive && enable);
      expect_int("target", target, m_target);
      expect_int("ramp", ramp, m_ramp);
      expect_int("ramp_busy", ramp_busy, m_ramp != longint'(m_target) * FRAC_ONE);
      expect_int("evt.tgt_clamp", evt.tgt_clamp, e_clamp);
      expect_int("evt.ramp_done", evt.ramp_done, e_done);
      expect_int("ref_ll", ref_ll, e_ref);
      if (e_exact >= 0.0 && e_exact < 4095.9) begin
        real error;
        error = real'(ref_ll) / 16.0 - e_exact;
        if (error > LL_BOUND || error < -LL_BOUND) begin
          errors++;
          $display("%0t ref_ll %0d is %f codes from %f", $time, ref_ll, error, e_exact);
        end
      end
    end else if (!rst_n) begin
      expect_int("outputs in reset", {tgt_ready, ref_ll, target, ramp, ramp_busy, evt}, 0);
    end
  end

  // SEQUENCE HELPERS
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_slot_cycle(int cycle);
    do @(negedge clk); while (int'(tb_cycle) != cycle);
  endtask

  task automatic apply_reset(int hold_cycles);
    #(CLK_HALF / 2) rst_n = 1'b0;
    wait_cycles(hold_cycles);
    #(CLK_HALF / 2) rst_n = 1'b1;
  endtask

  // Send one target, holding valid until ready; returns at the negedge after acceptance.
  task automatic send_target(int code, int slew);
    @(negedge clk);
    tgt_valid <= 1'b1;
    tgt_code  <= vcode_t'(code);
    tgt_slew  <= slew_t'(slew);
    do @(posedge clk); while (!tgt_ready);
    @(negedge clk);
    tgt_valid <= 1'b0;
  endtask

  task automatic wait_ramp_done(int limit);
    int waited;
    waited = 0;
    while (ramp != {target, 16'h0000} && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check_true("ramp reached the target", ramp == {target, 16'h0000});
  endtask

  // DIRECTED TESTS
  task automatic test_slew();
    for (int code = 0; code < 8; code++) begin
      int start;
      int goal;
      int dones;
      int slots;
      longint distance;
      int cycle_count;

      // Valid held while the port is disabled
      enable <= 1'b0;
      run <= 1'b0;
      start = 1000 + code * 100;
      goal  = (code % 2 == 0) ? start + 60 + code * 20 : start - 60 - code * 20;
      vrail <= vrail_t'(start);
      @(negedge clk);
      tgt_valid <= 1'b1;
      tgt_code  <= vcode_t'(goal);
      tgt_slew  <= slew_t'(code);
      wait_cycles(7);
      check_true("no transfer while disabled", int'(target) != goal && !tgt_ready);
      enable <= 1'b1;
      run <= 1'b1;
      do @(posedge clk); while (!tgt_ready);
      @(negedge clk);
      tgt_valid <= 1'b0;
      check_true("target taken once ready", int'(target) == goal);
      check_true("ramp starts at the rail", ramp == ramp_t'(longint'(start) * FRAC_ONE));

      // Ramp time in slots against the independent step
      dones = done_count;
      distance = longint'(goal > start ? goal - start : start - goal) * FRAC_ONE;
      slots = int'((distance + step_table[code] - 1) / step_table[code]);
      cycle_count = 0;
      while (ramp != {target, 16'h0000} && cycle_count < (slots + 2) * SLOT_CYCLES) begin
        @(negedge clk);
        cycle_count++;
      end
      check_true($sformatf("code %0d ramp finished", code), ramp == {target, 16'h0000});
      check_true($sformatf("code %0d ramp took %0d slots", code, slots),
                 cycle_count > (slots - 1) * SLOT_CYCLES && cycle_count <= slots * SLOT_CYCLES);
      wait_cycles(2);
      check_true("one ramp_done", done_count == dones + 1);
      wait_cycles(SLOT_CYCLES);
    end
  endtask

  task automatic test_clamp();
    enable <= 1'b1;
    run <= 1'b1;
    cfg.vmin <= 12'd2000;
    cfg.vmax <= 12'd3200;
    send_target(100, 7);
    wait_cycles(1);
    check_true("low code clamped", target == 12'd2000);
    send_target(4095, 7);
    check_true("high code clamped", target == 12'd3200);
    send_target(2000, 7);
    send_target(3200, 7);
    send_target(2500, 7);
    check_true("in-range code kept", target == 12'd2500);
    wait_cycles(2);
    check_true("two clamps flagged", clamped == 2 && evt.tgt_clamp == 1'b0);

    // Crossed limits: vmax is tested first
    cfg.vmin <= 12'd3000;
    cfg.vmax <= 12'd2000;
    send_target(1500, 3);
    check_true("crossed limits give vmin below vmax", target == 12'd3000);
    send_target(2500, 3);
    check_true("crossed limits give vmax above it", target == 12'd2000);
    cfg.vmin <= 12'd0;
    cfg.vmax <= 12'd4000;
    send_target(3500, 5);
    wait_ramp_done(1000 * SLOT_CYCLES);
  endtask

  task automatic test_prebias();
    int rails[5] = '{-300, 0, 1500, 3999, 5000};
    cfg.vmin <= 12'd200;
    cfg.vmax <= 12'd4000;
    enable   <= 1'b1;
    send_target(1000, 5);
    foreach (rails[k]) begin
      run   <= 1'b0;
      vrail <= vrail_t'(rails[k]);
      wait_cycles(40);
      check_true("ramp held while stopped", !evt.ramp_done);
      // Start in a slot-start cycle on alternate rounds
      if (k % 2 == 0) wait_slot_cycle(0);
      else wait_slot_cycle(9);
      run <= 1'b1;
      @(negedge clk);
      check_true($sformatf("pre-biased start from %0d", rails[k]),
                 ramp == ramp_t'(longint'(clamp_code(rails[k], 200, 4000)) * FRAC_ONE));
      wait_cycles(3 * SLOT_CYCLES);
    end
    wait_ramp_done(1000 * SLOT_CYCLES);
  endtask

  task automatic test_loadline();
    int values[6] = '{0, 1, 2400, 16303, -16304, -32768};
    int at_zero;
    int at_top;
    int in_range;
    at_zero  = 0;
    at_top   = 0;
    in_range = 0;
    enable <= 1'b1;
    run <= 1'b1;
    send_target(3000, 7);
    wait_ramp_done(400 * SLOT_CYCLES);
    for (int round = 0; round < 4000; round++) begin
      @(negedge clk);
      if (round < 36) begin
        cfg.r_ll <= (round % 6 == 5) ? 16'hffff : rll_t'(round * 977);
        i_total  <= itot_t'(values[round%6]);
      end else begin
        cfg.r_ll <= rll_t'($urandom_range(65535) >> $urandom_range(8));
        i_total  <= itot_t'($urandom_range(65535));
      end
      if (ref_ll == '0) at_zero++;
      else if (ref_ll == '1) at_top++;
      else in_range++;
      if (round % 500 == 0) begin
        tgt_valid <= 1'b1;
        tgt_code  <= vcode_t'($urandom_range(4095));
        tgt_slew  <= slew_t'($urandom_range(7));
      end else begin
        tgt_valid <= 1'b0;
      end
    end
    tgt_valid <= 1'b0;
    cfg.r_ll  <= 16'd0;
    i_total   <= '0;
    check_true("load line clamped at zero, at the top and in_range",
               at_zero > 10 && at_top > 10 && in_range > 1000);
  endtask

  task automatic test_during_ramp();
    enable <= 1'b1;
    run <= 1'b1;
    cfg.vmin <= 12'd0;
    cfg.vmax <= 12'd4000;
    send_target(1000, 7);
    wait_ramp_done(400 * SLOT_CYCLES);

    // Up a long way, then reverse part way
    send_target(3000, 2);
    wait_cycles(10 * SLOT_CYCLES);
    check_true("ramp under way", ramp_busy && ramp > {12'd1000, 16'h0000});
    send_target(1100, 4);
    wait_ramp_done(400 * SLOT_CYCLES);

    // A new target taken in a slot-start cycle
    send_target(2000, 6);
    wait_cycles(5 * SLOT_CYCLES);
    wait_slot_cycle(31);
    tgt_valid <= 1'b1;
    tgt_code  <= vcode_t'(1500);
    tgt_slew  <= slew_t'(0);
    @(negedge clk);
    tgt_valid <= 1'b0;
    wait_ramp_done(4000 * SLOT_CYCLES);

    // A new target just within the ramp's reach
    send_target(1600, 7);
    wait_cycles(2 * SLOT_CYCLES);
    send_target(int'(ramp >> 16) + 1, 7);
    wait_ramp_done(40 * SLOT_CYCLES);

    // Exact landings: one step of code 3 above an integer is one step of code 1 above the
    // next code and one step of code 2 below the one after
    for (int direction = 0; direction < 2; direction++) begin
      int base;
      int dones;
      base = int'(target);
      wait_slot_cycle(1);
      send_target(base + 10, 3);
      wait_slot_cycle(1);
      check_true("one step taken", ramp == ramp_t'(longint'(base) * FRAC_ONE + 87381));
      dones = done_count;
      if (direction == 0) send_target(base + 1, 1);
      else send_target(base + 2, 2);
      wait_slot_cycle(3);
      check_true("exact landing", ramp == {target, 16'h0000} && done_count == dones + 1);
    end
  endtask

  // A stop with the rail discharged, then a restart: the first samples the compensator takes
  // must meet the pre-biased reference, not the ramp held from before the stop.
  task automatic test_restart();
    int rails[4] = '{0, 1400, 3600, 5000};
    cfg.vmin <= 12'd200;
    cfg.vmax <= 12'd4000;
    cfg.r_ll <= 16'd0;
    i_total <= '0;
    enable <= 1'b1;
    run <= 1'b1;
    send_target(3000, 7);
    wait_ramp_done(400 * SLOT_CYCLES);
    foreach (rails[k]) begin
      int want;
      run   <= 1'b0;
      vrail <= vrail_t'(rails[k]);
      wait_cycles(2 * SLOT_CYCLES);
      // Restart in a slot-start cycle on alternate rounds
      if (k % 2 == 0) wait_slot_cycle(0);
      else wait_slot_cycle(17);
      run <= 1'b1;
      want = clamp_code(rails[k], 200, 4000) * 16;
      for (int c = 0; c < 4; c++) begin
        if (c > 0) @(negedge clk);
        check_true($sformatf(
                   "restart from %0d: ref_ll %0d in cycle %0d of the run, expected %0d",
                   rails[k],
                   ref_ll,
                   c,
                   want
                   ), int'(ref_ll) == want);
      end
      wait_cycles(10 * SLOT_CYCLES);
    end
  endtask

  task automatic test_random(int length);
    int reset_at;
    reset_at = length / 2 + int'($urandom_range(1000));
    for (int t = 0; t < length; t++) begin
      @(negedge clk);
      if ($urandom_range(99) < 3) begin
        tgt_valid <= 1'b1;
        tgt_code  <= vcode_t'($urandom_range(4095));
        tgt_slew  <= slew_t'($urandom_range(7));
      end else if (tgt_valid && tgt_ready) begin
        tgt_valid <= $urandom_range(9) == 0;
      end
      if ($urandom_range(1499) == 0) enable <= !enable;
      if ($urandom_range(999) == 0) run <= !run;
      if ($urandom_range(99) == 0) vrail <= vrail_t'($urandom_range(6000) - 500);
      if ($urandom_range(9) == 0) i_total <= itot_t'($urandom_range(40000) - 20000);
      if ($urandom_range(2999) == 0) begin
        cfg.vmin <= vcode_t'($urandom_range(1500));
        cfg.vmax <= vcode_t'(2000 + $urandom_range(2095));
        cfg.r_ll <= rll_t'($urandom_range(65535));
      end
      if (t == reset_at) apply_reset(1 + int'($urandom_range(4)));
    end
    tgt_valid <= 1'b0;
  endtask

  // MAIN
  string test_name;
  int    length;

  initial begin
    errors = 0;
    cycles = 0;
    checks = 0;
    accepted = 0;
    clamped = 0;
    done_count = 0;
    enable = 1'b0;
    run = 1'b0;
    tgt_valid = 1'b0;
    tgt_code = '0;
    tgt_slew = '0;
    vrail = '0;
    i_total = '0;
    cfg.vmin = 12'd0;
    cfg.vmax = 12'd4000;
    cfg.r_ll = 16'd0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", length)) length = 60000;

    // Give the asynchronous reset an edge, since a random start state may begin out of reset
    started = 1'b0;
    rst_n   = 1'b1;
    #1 rst_n = 1'b0;
    started = 1'b1;
    wait_cycles(3);

    // Valid held through reset and the first cycle after it
    tgt_valid <= 1'b1;
    tgt_code <= 12'd1200;
    tgt_slew <= 3'd7;
    enable <= 1'b1;
    #(CLK_HALF / 2) rst_n = 1'b1;
    @(posedge clk);
    #1;
    check_true("no transfer in the first cycle after reset", target == '0 && tgt_ready);
    @(posedge clk);
    #1;
    check_true("transfer in the second cycle", target == 12'd1200);
    @(negedge clk);
    tgt_valid <= 1'b0;

    case (test_name)
      "slew": test_slew();
      "clamp": test_clamp();
      "prebias": test_prebias();
      "loadline": test_loadline();
      "during_ramp": test_during_ramp();
      "restart": test_restart();
      "random": test_random(length);
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase
    wait_cycles(4);

    check_true("targets were taken", accepted > 1);
    check_true("checker ran", checks > 1000);
    $display("%0d cycles checked, %0d targets, %0d clamped, %0d ramps done", checks, accepted,
             clamped, done_count);
    if (errors == 0) $display("TB_RESULT: PASS");
    else $display("TB_RESULT: FAIL %0d errors", errors);
    $finish;
  end

endmodule
