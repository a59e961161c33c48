// Unit testbench of hm_sdq against a cycle model written from the modulator notes.
`timescale 1ns / 1ps

module tb_sdq;
  import hm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam longint FULL_SCALE = (64'sd1 <<< COMP_BITS) - 1;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run;
  mod_cfg_t cfg;
  timebase_t tb;
  logic duty_valid;
  comp_duty_t duty;
  phase_idx_t des_phase;
  logic report_valid;
  phase_idx_t report_phase;
  carry_t report_served;
  carry_t report_adjust;
  duty_t cmd_duty;
  carry_t cmd_served;

  hm_sdq dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .cfg_i          (cfg),
      .tb_i           (tb),
      .duty_valid_i   (duty_valid),
      .duty_i         (duty),
      .des_phase_i    (des_phase),
      .report_valid_i (report_valid),
      .report_phase_i (report_phase),
      .report_served_i(report_served),
      .report_adjust_i(report_adjust),
      .cmd_duty_o     (cmd_duty),
      .cmd_served_o   (cmd_served)
  );

  // CLOCK, WATCHDOG AND ERRORS
  int errors;
  longint now;
  string test_name;

  initial begin
    forever #(CLK_HALF) clk = ~clk;
  end

  always @(posedge clk) begin
    now <= now + 1;
    if (now > WATCHDOG_CYCLES) begin
      $display("watchdog expired after %0d cycles", now);
      $display("TB_RESULT: FAIL %0d errors", errors + 1);
      $finish;
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 30) begin
      $display("ERROR cycle %0d: %s", now, what);
    end
  endtask

  // TIME BASE
  int cycle_count;
  int slot_count;

  always @(posedge clk) begin
    if (cycle_count == SLOT_CYCLES - 1) begin
      cycle_count <= 0;
      slot_count <= (slot_count + 1) % NUM_PHASES;
    end else begin
      cycle_count <= cycle_count + 1;
    end
  end

  always @* begin
    tb = '0;
    tb.cycle = SLOT_BITS'(cycle_count);
    tb.slot = PHASE_BITS'(slot_count);
    tb.slot_start = (cycle_count == 0);
    tb.period_start = (cycle_count == 0) && (slot_count == 0);
  end

  // CONFIGURATION
  int min_on;
  int min_off;
  int max_on;

  function automatic longint limit_of(int on_max, int off_min);
    longint limit;
    limit = (on_max < PERIOD_CYCLES - off_min) ? on_max : PERIOD_CYCLES - off_min;
    limit = limit * FINE_STEPS;
    if (limit > DUTY_MAX) limit = DUTY_MAX;
    return limit;
  endfunction

  always @* begin
    cfg = '0;
    cfg.nph = nph_t'(PHASE_BITS);
    cfg.nph_next = nph_t'(PHASE_BITS);
    cfg.min_on = min_time_t'(min_on);
    cfg.min_off = min_time_t'(min_off);
    cfg.max_on = max_on_t'(max_on);
    cfg.duty_limit = comp_duty_t'(limit_of(max_on, min_off) * 16);
  end

  // REFERENCE MODEL
  // Residue, one carry per rotation position and the stored requantized input, as specified.
  longint m_residue;
  longint m_carry[NUM_PHASES];
  longint m_base;
  longint m_cmd;
  longint m_served;
  bit m_taken;
  longint m_pulse_max;
  int accepted;
  int dropped;
  int reports;
  int clamped;

  function automatic longint pulse_of(int on_min);
    int cycles;
    cycles = (on_min == 0) ? 1 : on_min;
    if (cycles > max_on) cycles = max_on;
    return cycles * FINE_STEPS;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_residue <= 0;
      foreach (m_carry[p]) m_carry[p] <= 0;
      m_base <= 0;
      m_cmd <= 0;
      m_served <= 0;
      m_taken <= 1'b0;
    end else if (!run) begin
      m_residue <= 0;
      foreach (m_carry[p]) m_carry[p] <= 0;
      m_base <= 0;
      m_cmd <= 0;
      m_served <= 0;
      m_taken <= 1'b0;
    end else begin
      bit accept;
      longint base;
      longint residue;
      longint q;
      longint cmd;
      longint limit;
      accept = duty_valid && ((cycle_count == 0) || !m_taken);
      limit = limit_of(max_on, min_off);
      base = m_base;
      residue = m_residue;
      if (accept) begin
        base = (longint'(duty) + m_residue) / 16;
        residue = (longint'(duty) + m_residue) % 16;
        accepted++;
      end else if (duty_valid) begin
        dropped++;
      end
      q = base + m_carry[des_phase];
      cmd = (q < 0) ? 0 : ((q > limit) ? limit : q);
      if (accept && (q > limit)) clamped++;
      m_base <= base;
      m_residue <= residue;
      m_cmd <= cmd;
      m_served <= cmd - ((base > limit) ? limit : base);
      m_taken <= (cycle_count == 0) ? accept : (m_taken || accept);
      if (report_valid) begin
        m_carry[report_phase] <= m_carry[report_phase] - longint'(report_served) -
            longint'(report_adjust);
        reports++;
      end
    end
  end

  // COMPARE
  // The command in force was clamped with the limit of the cycle before.
  longint limit_before;

  always @(posedge clk) limit_before <= limit_of(max_on, min_off);

  always @(negedge clk) begin
    if (rst_n) begin
      if (longint'(cmd_duty) != m_cmd) begin
        fail($sformatf("command %0d, model %0d", cmd_duty, m_cmd));
      end
      if (longint'(cmd_served) != m_served) begin
        fail($sformatf("served %0d, model %0d", cmd_served, m_served));
      end
      foreach (m_carry[p]) begin
        if ((m_carry[p] > m_pulse_max) || (-m_carry[p] > m_pulse_max)) begin
          fail($sformatf("carry %0d of phase %0d beyond one minimum pulse %0d", m_carry[p], p,
                         m_pulse_max));
        end
      end
      if (longint'(cmd_duty) > limit_before) begin
        fail($sformatf("command %0d above the limit", cmd_duty));
      end
    end
  end

  // REPORT SOURCE
  // Acts as the edge generator at 16 phases: the designated phase is the slot index, the
  // command is built with its carry three cycles ahead, and each slot's window is judged once,
  // two cycles after the command it saw, with the runt adjustment for that command.
  bit reports_on;
  int judge_at;
  bit judge_pending;
  int judge_delay;
  duty_t judged_duty;
  carry_t judged_served;
  phase_idx_t judged_phase;

  always @* begin
    des_phase = phase_idx_t'((cycle_count >= SLOT_CYCLES - 3) ? slot_count + 1 : slot_count);
  end

  always @(posedge clk) begin
    report_valid <= 1'b0;
    if (cycle_count == 0) judge_at <= $urandom_range(3, SLOT_CYCLES - 3);
    if (reports_on && run && (cycle_count == judge_at) && !judge_pending) begin
      judged_duty <= cmd_duty;
      judged_served <= cmd_served;
      judged_phase <= phase_idx_t'(slot_count);
      judge_pending <= 1'b1;
      judge_delay <= 1;
    end else if (judge_pending) begin
      if (judge_delay == 0) begin
        longint d;
        longint pulse;
        d = judged_duty;
        pulse = pulse_of(min_on);
        report_valid <= 1'b1;
        report_phase <= judged_phase;
        report_served <= judged_served;
        if ((d > 0) && (d < pulse)) begin
          report_adjust <= (d < pulse / 2) ? carry_t'(-d) : carry_t'(pulse - d);
        end else begin
          report_adjust <= '0;
        end
        judge_pending <= 1'b0;
      end else begin
        judge_delay <= judge_delay - 1;
      end
    end
    if (!run) judge_pending <= 1'b0;
  end

  // Largest minimum pulse since the model carries were last all zero.
  always @(posedge clk) begin
    bit all_zero;
    all_zero = 1'b1;
    foreach (m_carry[p]) if (m_carry[p] != 0) all_zero = 1'b0;
    if (all_zero || (pulse_of(min_on) > m_pulse_max)) m_pulse_max <= pulse_of(min_on);
  end

  // STIMULUS
  bit auto_duty;
  bit pair_req;
  int duty_gap;
  longint duty_low;
  longint duty_high;

  always @(posedge clk) begin
    duty_valid <= 1'b0;
    if (pair_req && ((cycle_count == 2) || (cycle_count == 3))) begin
      duty_valid <= 1'b1;
      duty <= comp_duty_t'($urandom_range(0, 200000));
    end else if (auto_duty && ($urandom_range(0, duty_gap) == 0)) begin
      duty_valid <= 1'b1;
      duty <= comp_duty_t'($urandom_range(duty_low, duty_high));
    end
  end

  task automatic do_reset();
    rst_n = 1'b0;
    run = 1'b0;
    auto_duty = 1'b0;
    reports_on = 1'b0;
    repeat ($urandom_range(1, 20)) @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic test_random();
    for (int round = 0; round < 40; round++) begin
      min_on = $urandom_range(0, SLOT_CYCLES - 1);
      min_off = $urandom_range(0, SLOT_CYCLES - 1);
      max_on = ($urandom_range(0, 2) == 0) ? $urandom_range(1, PERIOD_CYCLES) : PERIOD_CYCLES;
      duty_low = 0;
      duty_high = ($urandom_range(0, 1) == 0) ? limit_of(max_on, min_off) * 16 :
          pulse_of(min_on) * 16;
      duty_gap = $urandom_range(0, 40);
        auto_duty = 1'b1;
      reports_on = 1'b1;
      run = ($urandom_range(0, 9) != 0);
      wait_cycles($urandom_range(50, 600));
    end
  endtask

  // A runt carry followed by a full-scale input, at small and at the largest limits.
  task automatic test_runt_full(int on_min, int off_min);
    min_on = on_min;
    min_off = off_min;
    max_on = PERIOD_CYCLES;
    run = 1'b1;
    reports_on = 1'b1;
    auto_duty = 1'b1;
    duty_gap = 0;
    duty_low = pulse_of(min_on) * 16 / 3;
    duty_high = duty_low;
    wait_cycles(8 * SLOT_CYCLES);
    duty_low = FULL_SCALE;
    duty_high = FULL_SCALE;
    wait_cycles(8 * SLOT_CYCLES);
    duty_low = pulse_of(min_on) * 16 - 1;
    duty_high = duty_low;
    wait_cycles(8 * SLOT_CYCLES);
    duty_low = limit_of(max_on, min_off) * 16;
    duty_high = duty_low;
    wait_cycles(8 * SLOT_CYCLES);
    if (clamped == 0) fail("full scale never clamped");
  endtask

  task automatic test_second_duty();
    min_on = 2;
    min_off = 2;
    max_on = PERIOD_CYCLES;
    run = 1'b1;
    pair_req = 1'b1;
    wait_cycles(20 * SLOT_CYCLES);
    pair_req = 1'b0;
    if (dropped < 20) fail($sformatf("only %0d second duties dropped", dropped));
  endtask

  task automatic test_reset();
    test_random();
    for (int i = 0; i < 10; i++) begin
      auto_duty = 1'b1;
      reports_on = 1'b1;
      run = 1'b1;
      wait_cycles($urandom_range(10, 300));
      do_reset();
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    errors = 0;
    now = 0;
    min_on = 2;
    min_off = 2;
    max_on = PERIOD_CYCLES;
    m_pulse_max = 0;
    pair_req = 1'b0;
    judge_pending = 1'b0;
    do_reset();
    case (test_name)
      "random": test_random();
      "runt_full": begin
        test_runt_full(0, 0);
        test_runt_full(1, 1);
        test_runt_full(SLOT_CYCLES - 1, SLOT_CYCLES - 1);
      end
      "second_duty": test_second_duty();
      "reset": test_reset();
      default: fail({"unknown test ", test_name});
    endcase
    wait_cycles(10);
    $display("%s: %0d duties accepted, %0d dropped, %0d reports, %0d clamped", test_name, accepted,
             dropped, reports, clamped);
    if (accepted == 0) fail("no duty accepted");
    if (errors == 0) $display("TB_RESULT: PASS");
    else $display("TB_RESULT: FAIL %0d errors", errors);
    $finish;
  end

endmodule
