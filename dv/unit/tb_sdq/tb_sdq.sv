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
  carry_slot_t report_slot;
  carry_t report_served;
  carry_t report_adjust;
  duty_t cmd_duty;
  carry_t cmd_served;
  carry_slot_t cmd_slot;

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
      .report_slot_i  (report_slot),
      .report_served_i(report_served),
      .report_adjust_i(report_adjust),
      .cmd_duty_o     (cmd_duty),
      .cmd_served_o   (cmd_served),
      .cmd_slot_o     (cmd_slot)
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

  // TIME BASE AND PHASE COUNT
  // Restarts with reset, as the modulator's own does. A requested count is armed at the last
  // window start and copied at the next period start, as the register file does.
  typedef struct {
    int cycle;
    int slot;
    longint period;
    int nph;
  } position_t;

  int cycle_count;
  int slot_count;
  longint period_count;
  int nph;
  int nph_next;
  bit apply_armed;
  int nph_request;

  function automatic int window_mask(int count);
    return (1 << (PHASE_BITS - count)) - 1;
  endfunction

  // Position n cycles ahead, with the count that will be in force there.
  function automatic position_t ahead(int n);
    position_t at;
    at.cycle = cycle_count + n;
    at.slot = slot_count;
    at.period = period_count;
    at.nph = nph;
    if (at.cycle >= SLOT_CYCLES) begin
      at.cycle -= SLOT_CYCLES;
      at.slot++;
      if (at.slot == NUM_PHASES) begin
        at.slot = 0;
        at.period++;
        if (apply_armed) at.nph = nph_next;
      end
    end
    return at;
  endfunction

  // Carry slot of the window at a position.
  function automatic int slot_of(position_t at);
    if (at.nph == 0) return NUM_PHASES + int'(at.period % 2);
    return at.slot & ~window_mask(at.nph);
  endfunction

  function automatic int window_offset(position_t at);
    return ((at.slot & window_mask(at.nph)) * SLOT_CYCLES) + at.cycle;
  endfunction

  function automatic int window_cycles(int count);
    return SLOT_CYCLES << (PHASE_BITS - count);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
      slot_count <= 0;
      period_count <= 0;
      nph <= PHASE_BITS;
      nph_next <= PHASE_BITS;
      apply_armed <= 1'b0;
    end else begin
      position_t next;
      next = ahead(1);
      cycle_count <= next.cycle;
      slot_count <= next.slot;
      period_count <= next.period;
      nph <= next.nph;
      if (next.period != period_count) apply_armed <= 1'b0;
      if ((next.cycle == 0) && (next.slot == (~window_mask(next.nph) & (NUM_PHASES - 1))) &&
          (nph_request != next.nph)) begin
        apply_armed <= 1'b1;
        nph_next <= nph_request;
      end
    end
  end

  always @* begin
    tb = '0;
    tb.cycle = SLOT_BITS'(cycle_count);
    tb.slot = PHASE_BITS'(slot_count);
    tb.slot_start = (cycle_count == 0);
    tb.period_start = (cycle_count == 0) && (slot_count == 0);
    tb.window_start = (cycle_count == 0) && ((slot_count & window_mask(nph)) == 0);
    tb.last_window_start = (cycle_count == 0) &&
        (slot_count == (~window_mask(nph) & (NUM_PHASES - 1)));
  end

  // Phase designated three cycles later, as hm_mpm gives it.
  always_comb begin
    position_t at;
    at = ahead(3);
    des_phase = phase_idx_t'(at.slot & ~window_mask(at.nph));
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
    cfg.nph = nph_t'(nph);
    cfg.nph_next = nph_t'(apply_armed ? nph_next : nph);
    cfg.apply_armed = apply_armed;
    cfg.min_on = min_time_t'(min_on);
    cfg.min_off = min_time_t'(min_off);
    cfg.max_on = max_on_t'(max_on);
    cfg.duty_limit = comp_duty_t'(limit_of(max_on, min_off) * 16);
  end

  // REFERENCE MODEL
  // Residue, one carry per carry slot and the stored requantized input, as specified. The window
  // carry is the carry of J in the cycle in which J took its value, so a judgement never changes
  // the commands of its own window.
  longint m_residue;
  longint m_carry[CARRY_SLOTS];
  int m_window_slot;
  longint m_window_carry;
  longint m_base;
  longint m_cmd;
  longint m_served;
  int m_slot;
  bit m_taken;
  longint m_pulse_max;
  int accepted;
  int dropped;
  int reports;
  int clamped;
  int held_apart;  // cycles in which the window carry differs from the carry of its slot
  int ceiled;  // commands of a runt input held below k = 1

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
      m_slot <= 0;
      m_taken <= 1'b0;
      m_window_slot <= 0;
      m_window_carry <= 0;
    end else if (!run) begin
      m_residue <= 0;
      foreach (m_carry[p]) m_carry[p] <= 0;
      m_base <= 0;
      m_cmd <= 0;
      m_served <= 0;
      m_slot <= slot_of(ahead(3));
      m_taken <= 1'b0;
      m_window_slot <= slot_of(ahead(3));
      m_window_carry <= 0;
    end else begin
      position_t at;
      int slot;
      bit accept;
      longint base;
      longint residue;
      longint clipped;
      longint window_carry;
      longint top;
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
      slot = slot_of(ahead(3));
      window_carry = (slot == m_window_slot) ? m_window_carry : m_carry[slot];
      if (window_carry != m_carry[slot]) held_apart++;

      // A runt input stays below k = 1 at the window length of J
      at = ahead(3);
      clipped = (base > limit) ? limit : base;
      top = limit;
      if ((clipped < pulse_of(min_on)) && (window_cycles(at.nph) * FINE_STEPS - 1 < top)) begin
        top = window_cycles(at.nph) * FINE_STEPS - 1;
      end
      q = clipped + window_carry;
      cmd = (q < 0) ? 0 : ((q > top) ? top : q);
      if (accept && ((base + window_carry) > limit)) clamped++;
      if ((q > top) && (top < limit)) ceiled++;
      m_base <= base;
      m_residue <= residue;
      m_cmd <= cmd;
      m_served <= cmd - clipped;
      m_slot <= slot;
      m_taken <= (cycle_count == 0) ? accept : (m_taken || accept);
      m_window_slot <= slot;
      m_window_carry <= window_carry;
      if (report_valid) begin
        m_carry[report_slot] <= m_carry[report_slot] - longint'(report_served) -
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
      if (int'(cmd_slot) != m_slot) begin
        fail($sformatf("carry slot %0d, model %0d", cmd_slot, m_slot));
      end
      foreach (m_carry[j]) begin
        if ((m_carry[j] > m_pulse_max) || (-m_carry[j] > m_pulse_max)) begin
          fail($sformatf("carry %0d of slot %0d beyond one minimum pulse %0d", m_carry[j], j,
                         m_pulse_max));
        end
      end
      if (longint'(cmd_duty) > limit_before) begin
        fail($sformatf("command %0d above the limit", cmd_duty));
      end
    end
  end

  // REPORT SOURCE
  // Acts as the edge generator. The command on the port in cycle a is judged in cycle a+1 for
  // the window of cycle a+2 and reported in cycle a+2 with its slot and served carry. Each
  // window is judged once, at a random offset or at the offsets that a directed test queues.
  typedef enum {
    JUDGE_BY_COMMAND,  // skip below half the pulse, pulse otherwise
    JUDGE_PULSE        // D already high, so a runt falls at once
  } judge_mode_e;

  bit reports_on;
  bit pulse_mode_random;
  int judge_offset;
  int forced_offset[$];
  judge_mode_e forced_mode[$];
  judge_mode_e judge_mode;
  bit stage_valid;
  duty_t stage_duty;
  carry_t stage_served;
  carry_slot_t stage_slot;
  judge_mode_e stage_mode;
  longint stage_pulse;
  longint judged_at[$];
  int judged_slot[$];

  always @(posedge clk) begin
    position_t at;
    at = ahead(2);
    if (window_offset(at) == 0) begin
      judge_mode = JUDGE_BY_COMMAND;
      if (forced_offset.size() > 0) begin
        judge_offset = forced_offset.pop_front();
        judge_mode = forced_mode.pop_front();
      end else begin
        judge_offset = $urandom_range(0, window_cycles(at.nph) - 1);
        if (pulse_mode_random && ($urandom_range(0, 1) == 0)) judge_mode = JUDGE_PULSE;
      end
    end
    stage_valid <= reports_on && run && rst_n && (window_offset(at) == judge_offset);
    stage_duty <= cmd_duty;
    stage_served <= cmd_served;
    stage_slot <= cmd_slot;
    stage_mode <= judge_mode;
    stage_pulse <= pulse_of(min_on);

    report_valid <= 1'b0;
    if (stage_valid && run) begin
      longint d;
      d = stage_duty;
      report_valid <= 1'b1;
      report_slot <= stage_slot;
      report_served <= stage_served;
      report_adjust <= '0;
      if ((d > 0) && (d < stage_pulse)) begin
        if ((stage_mode == JUDGE_BY_COMMAND) && (d < stage_pulse / 2)) begin
          report_adjust <= carry_t'(-d);
        end else begin
          report_adjust <= carry_t'(stage_pulse - d);
        end
      end
      judged_at.push_back(now + 1);
      judged_slot.push_back(int'(stage_slot));
    end
  end

  // Largest minimum pulse since the model carries were last all zero.
  always @(posedge clk) begin
    bit all_zero;
    all_zero = 1'b1;
    foreach (m_carry[j]) if (m_carry[j] != 0) all_zero = 1'b0;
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
    nph_request = PHASE_BITS;
    forced_offset.delete();
    forced_mode.delete();
    repeat ($urandom_range(1, 20)) @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_count(int count);
    while (nph != count) @(negedge clk);
  endtask

  task automatic wait_offset(int offset);
    @(negedge clk);
    while (window_offset(ahead(0)) != offset) @(negedge clk);
  endtask

  // The last two judgements: earlier slot, later slot and the cycles between them.
  task automatic last_pair(output int first_slot, output int second_slot, output longint gap);
    int n;
    n = judged_at.size();
    if (n < 2) begin
      fail("fewer than two judgements");
      first_slot = -1;
      second_slot = -1;
      gap = 0;
      return;
    end
    first_slot = judged_slot[n-2];
    second_slot = judged_slot[n-1];
    gap = judged_at[n-1] - judged_at[n-2];
  endtask

  function automatic int extra_slot_carries();
    int count;
    count = 0;
    for (int j = NUM_PHASES; j < CARRY_SLOTS; j++) if (m_carry[j] != 0) count++;
    return count;
  endfunction

  // Runt input at the smallest minimum pulse, judged as pulses.
  task automatic runt_setup();
    min_on = 0;
    min_off = 0;
    max_on = PERIOD_CYCLES;
    run = 1'b1;
    reports_on = 1'b1;
    auto_duty = 1'b1;
    duty_gap = 0;
    duty_low = 5 * 16 + 3;
    duty_high = duty_low;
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

  // Random inputs, limits, phase counts and judgement offsets, with runts judged as pulses or
  // skips.
  task automatic test_random_shed();
    pulse_mode_random = 1'b1;
    for (int round = 0; round < 40; round++) begin
      min_on = $urandom_range(0, SLOT_CYCLES - 1);
      min_off = $urandom_range(0, SLOT_CYCLES - 1);
      max_on = ($urandom_range(0, 2) == 0) ? $urandom_range(1, PERIOD_CYCLES) : PERIOD_CYCLES;
      duty_low = 0;
      duty_high = ($urandom_range(0, 1) == 0) ? limit_of(max_on, min_off) * 16 :
          pulse_of(min_on) * 16;
      duty_gap = $urandom_range(0, 40);
      nph_request = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(0, PHASE_BITS);
      auto_duty = 1'b1;
      reports_on = 1'b1;
      run = ($urandom_range(0, 19) != 0);
      wait_cycles($urandom_range(PERIOD_CYCLES, 4 * PERIOD_CYCLES));
    end
    pulse_mode_random = 1'b0;
  endtask

  // At one phase, a window judged in its last cycle and the next one 1 to 3 cycles later, both
  // as runt pulses. Without the two alternating slots the second would be judged on a command
  // without the first settlement, and the carry would leave its bound.
  task automatic test_one_phase_double();
    runt_setup();
    nph_request = 0;
    wait_count(0);
    wait_cycles(2 * PERIOD_CYCLES);
    for (int gap = 1; gap <= 3; gap++) begin
      for (int pair = 0; pair < 3; pair++) begin
        int first_slot;
        int second_slot;
        longint judged_gap;
        wait_offset(PERIOD_CYCLES / 2);
        forced_offset.push_back(PERIOD_CYCLES - 1);
        forced_mode.push_back(JUDGE_PULSE);
        forced_offset.push_back(gap - 1);
        forced_mode.push_back(JUDGE_PULSE);
        wait_cycles(PERIOD_CYCLES);
        wait_offset(PERIOD_CYCLES / 2);
        last_pair(first_slot, second_slot, judged_gap);
        if (judged_gap != gap) begin
          fail($sformatf("judgements %0d cycles apart, wanted %0d", judged_gap, gap));
        end
        if ((first_slot < NUM_PHASES) || (second_slot < NUM_PHASES) ||
            (first_slot == second_slot)) begin
          fail($sformatf("consecutive windows at one phase judged on slots %0d and %0d",
                         first_slot, second_slot));
        end
      end
    end
    if (extra_slot_carries() == 0) fail("no carry left in the extra slots");
  endtask

  // The last window at one phase judged in its last cycle and the first window at the full
  // count 1 to 3 cycles later. The extra slots keep their carries at the full count and are
  // judged again when the count returns to one phase.
  task automatic test_leave_one_phase();
    runt_setup();
    for (int gap = 1; gap <= 3; gap++) begin
      int first_slot;
      int second_slot;
      longint judged_gap;
      longint kept[CARRY_SLOTS];
      nph_request = 0;
      wait_count(0);
      wait_cycles(2 * PERIOD_CYCLES);
      wait_offset(PERIOD_CYCLES / 2);
      nph_request = PHASE_BITS;
      forced_offset.push_back(PERIOD_CYCLES - 1);
      forced_mode.push_back(JUDGE_PULSE);
      forced_offset.push_back(gap - 1);
      forced_mode.push_back(JUDGE_PULSE);
      wait_count(PHASE_BITS);
      wait_cycles(SLOT_CYCLES / 2);
      last_pair(first_slot, second_slot, judged_gap);
      if ((judged_gap != gap) || (first_slot < NUM_PHASES) || (second_slot != 0)) begin
        fail($sformatf("count change judged on slots %0d and %0d, %0d cycles apart",
                       first_slot, second_slot, judged_gap));
      end
      if (extra_slot_carries() == 0) fail("no carry left in the extra slots");
      kept = m_carry;
      wait_cycles(2 * PERIOD_CYCLES);
      for (int j = NUM_PHASES; j < CARRY_SLOTS; j++) begin
        if ((m_carry[j] != kept[j]) || (longint'(dut.carry_q[j]) != kept[j])) begin
          fail($sformatf("slot %0d changed from %0d to %0d at the full count", j, kept[j],
                         dut.carry_q[j]));
        end
      end
    end
    nph_request = 0;
    wait_count(0);
    wait_cycles(3 * PERIOD_CYCLES);
  endtask

  // Negative and positive carries, then the limit lowered below the base with no new duty, so
  // the command must add the carry to the input clipped to the limit.
  task automatic test_limit_drop();
    for (int round = 0; round < 6; round++) begin
      longint base;
      runt_setup();
      min_on = 8;
      duty_low = (round % 2 == 0) ? pulse_of(min_on) * 16 / 3 : pulse_of(min_on) * 16 * 2 / 3;
      duty_high = duty_low;
      wait_cycles(3 * PERIOD_CYCLES);
      duty_low = pulse_of(min_on) * 16 * 3;
      duty_high = duty_low;
      wait_cycles(2 * SLOT_CYCLES);
      auto_duty = 1'b0;
      base = pulse_of(min_on) * 3;
      max_on = int'(base / FINE_STEPS) - 1 - (round / 2);
      min_on = 2;
      wait_cycles(2 * PERIOD_CYCLES);
      if (limit_of(max_on, min_off) >= base) fail("limit not below the base");
      max_on = PERIOD_CYCLES;
    end
  endtask

  // 16 phases, min_on = 31 and 754, judged at random offsets by the command. Skips leave carries
  // that the window carry keeps out of their own windows, and the next window of the slot lifts
  // the runt input to the ceiling below k = 1.
  task automatic test_window_carry();
    runt_setup();
    min_on = SLOT_CYCLES - 1;
    duty_low = 754 * 16;
    duty_high = duty_low;
    wait_cycles(12 * PERIOD_CYCLES);
    if (held_apart == 0) fail("the window carry never differed from the carry of its slot");
    if (ceiled == 0) fail("no runt command reached the ceiling below k = 1");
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
    pulse_mode_random = 1'b0;
    nph_request = PHASE_BITS;
    do_reset();
    case (test_name)
      "random": test_random();
      "random_shed": test_random_shed();
      "one_phase_double": test_one_phase_double();
      "leave_one_phase": test_leave_one_phase();
      "limit_drop": test_limit_drop();
      "window_carry": test_window_carry();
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
    $display("%s: %0d cycles with the window carry apart from its slot, %0d commands at the %s",
             test_name, held_apart, ceiled, "ceiling below k = 1");
    if (accepted == 0) fail("no duty accepted");
    if (errors == 0) $display("TB_RESULT: PASS");
    else $display("TB_RESULT: FAIL %0d errors", errors);
    $finish;
  end

endmodule
