// Unit testbench of hm_dpc_grant against a cycle model written from the grant notes.

module tb_dpc_grant;
  import hm_dpc_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int N = NUM_ENGINES;
  localparam int FULL = BUDGET_MAX;
  localparam int RAMP_FULL = BUDGET_MAX << RAMP_FRAC_BITS;
  localparam int WAIT_BOUND = N + 2;  // cycles an engine may wait in the fairness rule
  localparam int STREAM_LEVEL = 5;  // a streaming engine keeps this many queued

  // DUT SIGNALS
  logic                                  clk;
  logic                                  rst_n;
  grant_cfg_t                            cfg;
  logic          [N-1:0][READY_BITS-1:0] ready;
  budget_t                               power_budget;
  droop_cap_t                            droop_cap;
  engine_mask_t                          grant;
  count_t                                demand;
  grant_status_t                         status;

  hm_dpc_grant dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .ready_i       (ready),
      .power_budget_i(power_budget),
      .droop_cap_i   (droop_cap),
      .grant_o       (grant),
      .demand_o      (demand),
      .status_o      (status)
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

  task automatic check(logic condition, string what);
    if (!condition) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s", cycles, what);
    end
  endtask

  // ENGINES
  // Each engine keeps a queue of operations. It reports the queue less the
  // operation it issues in the same cycle, saturated at 3. A streaming engine
  // tops its queue up at the start of every cycle, and one that stops
  // streaming drains what it has.
  int queue[N];
  engine_mask_t streaming;

  always_comb begin
    for (int e = 0; e < N; e++) begin
      int left;
      left = queue[e] - int'(grant[e]);
      if (left < 0) left = 0;
      if (left > 3) left = 3;
      ready[e] = READY_BITS'(left);
    end
  end

  // REFERENCE MODEL
  // Expected outputs of the current cycle
  engine_mask_t e_decision;
  int e_demand, e_budget, e_allowance, e_ramp;

  // State and history
  engine_mask_t m_decision_prev;  // D(t-1)
  engine_mask_t m_enable_prev;  // enable of t-1
  int m_ready_prev[N];  // ready of t-1
  int m_ready_prev2[N];  // ready of t-2
  int m_allowance_prev;  // allowance formed in t-1, that of D(t+1)
  int m_pointer;  // pointer of D(t+1)
  int m_fraction;
  int m_ramp;
  int m_granted_prev;  // G(t-1)

  // Run statistics
  longint sum_budget, sum_allowance;
  int max_step;

  function automatic int popcount(engine_mask_t vector);
    int total;
    total = 0;
    for (int e = 0; e < N; e++) total += int'(vector[e]);
    return total;
  endfunction

  function automatic int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  task automatic model_reset();
    e_decision = '0;
    e_demand = 0;
    e_budget = 0;
    e_allowance = 0;
    e_ramp = 0;
    m_decision_prev = '0;
    m_enable_prev = '0;
    for (int e = 0; e < N; e++) begin
      m_ready_prev[e]  = 0;
      m_ready_prev2[e] = 0;
    end
    m_allowance_prev = 0;
    m_pointer = 0;
    m_fraction = 0;
    m_ramp = 0;
    m_granted_prev = 0;
  endtask

  // One cycle of the model: check the outputs of cycle t, then form those of t+1.
  task automatic model_step();
    engine_mask_t expected_grant;
    engine_mask_t eligible;
    engine_mask_t decision;
    int granted, taken, last, budget, sum, allowance, target, ramp_next, demand_next;

    expected_grant = e_decision & cfg.enable;
    check(grant == expected_grant, $sformatf("grant %h, expected %h", grant, expected_grant));
    check(int'(demand) == e_demand, $sformatf("demand %0d, expected %0d", demand, e_demand));
    check(int'(status.budget) == e_budget, $sformatf(
          "budget %0d, expected %0d", status.budget, e_budget));
    check(int'(status.allowance) == e_allowance, $sformatf(
          "allowance %0d, expected %0d", status.allowance, e_allowance));
    check(int'(status.ramp_cap) == e_ramp, $sformatf(
          "ramp cap %0d, expected %0d", status.ramp_cap, e_ramp));
    for (int e = 0; e < N; e++) begin
      check(!grant[e] || queue[e] > 0, $sformatf("engine %0d granted with nothing to issue", e));
    end
    granted = popcount(grant);

    // Next decision: enable of t-1, ready of t-2, D(t-1) and D(t) in flight
    for (int e = 0; e < N; e++) begin
      eligible[e] = m_enable_prev[e]
          && m_ready_prev2[e] > int'(m_decision_prev[e]) + int'(e_decision[e]);
    end
    decision = '0;
    taken = 0;
    last = -1;
    for (int k = 0; k < N; k++) begin
      int e;
      e = (m_pointer + k) % N;
      if (eligible[e] && taken < m_allowance_prev) begin
        decision[e] = 1'b1;
        taken++;
        last = e;
      end
    end
    if (last >= 0) m_pointer = (last + 1) % N;

    // Budget in force and allowance
    budget = min2(int'(power_budget), FULL);
    if (droop_cap.active) budget = min2(budget, int'(droop_cap.cap));
    budget = min2(budget, m_ramp >> RAMP_FRAC_BITS);
    sum = m_fraction + budget;
    allowance = sum >> BUDGET_FRAC_BITS;
    m_fraction = sum % (1 << BUDGET_FRAC_BITS);
    sum_budget += budget;
    sum_allowance += allowance;

    // Ramp cap
    target = min2(16 * m_granted_prev + int'(cfg.headroom), FULL) << RAMP_FRAC_BITS;
    if (m_ramp < target) ramp_next = min2(m_ramp + int'(cfg.ramp_step), target);
    else if (m_ramp > target)
      ramp_next = m_ramp - int'(cfg.ramp_fall) > target ? m_ramp - int'(cfg.ramp_fall) : target;
    else ramp_next = m_ramp;
    if (droop_cap.active) ramp_next = min2(ramp_next, int'(droop_cap.cap) << RAMP_FRAC_BITS);
    if (ramp_next - m_ramp > max_step) max_step = ramp_next - m_ramp;

    // Demand: enable of t, ready of t-1
    demand_next = 0;
    for (int e = 0; e < N; e++) begin
      if (cfg.enable[e] && m_ready_prev[e] != 0) demand_next++;
    end

    // Advance
    for (int e = 0; e < N; e++) begin
      m_ready_prev2[e] = m_ready_prev[e];
      m_ready_prev[e]  = int'(ready[e]);
    end
    m_enable_prev = cfg.enable;
    m_decision_prev = e_decision;
    e_decision = decision;
    m_allowance_prev = allowance;
    m_granted_prev = granted;
    e_demand = demand_next;
    e_budget = budget;
    e_allowance = allowance;
    e_ramp = ramp_next;
    m_ramp = ramp_next;
  endtask

  // CYCLE
  // The engines take out the grants of the cycle before, 1 after the rising
  // edge. Tests change inputs 2 after it, and the model checks and steps at
  // the falling edge.
  engine_mask_t granted_last;

  always @(posedge clk) begin
    #1;
    for (int e = 0; e < N; e++) begin
      queue[e] -= int'(granted_last[e]);
      if (streaming[e] && queue[e] < STREAM_LEVEL) queue[e] = STREAM_LEVEL;
    end
    granted_last = '0;
  end

  // The first edge at time 0 comes before the reset has reached the flops.
  always @(negedge clk) begin
    if (!rst_n) begin
      check($time == 0 || grant == '0, "grant in reset");
      model_reset();
    end else begin
      model_step();
    end
    granted_last = grant;
  end

  task automatic next_cycle();
    @(posedge clk);
    #2;
  endtask

  task automatic settle();
    @(negedge clk);
    #1;
  endtask

  task automatic run(int count);
    repeat (count) @(posedge clk);
    settle();
  endtask

  task automatic default_config();
    cfg.enable = '1;
    cfg.ramp_step = budget_t'(hm_dpc_reg_pkg::RAMP_STEP_RESET);
    cfg.headroom = budget_t'(hm_dpc_reg_pkg::HEADROOM_RESET);
    cfg.ramp_fall = ramp_fall_t'(hm_dpc_reg_pkg::RAMP_FALL_RESET);
    power_budget = budget_t'(FULL);
    droop_cap = '0;
    droop_cap.cap = budget_t'(hm_dpc_reg_pkg::DROOP_CAP_RESET);
  endtask

  // Reset asserted just after a rising edge, released after the next one.
  task automatic do_reset();
    next_cycle();
    rst_n = 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    #2;
    rst_n = 1'b1;
    settle();
  endtask


  // Ramp straight to the full budget with every engine busy.
  task automatic warm_up();
    next_cycle();
    cfg.ramp_step = budget_t'(FULL);
    cfg.headroom = budget_t'(FULL);
    streaming = '1;
    settle();
    run(80);
  endtask

  // TESTS
  // Engine e gets batches of 1 + e % 3 operations, each one a gap of
  // (e / 3) % 6 cycles after its queue ran empty.
  task automatic test_single();
    int gap_left[N];
    int budgets [4] = '{32, 128, 16 * N, 8};
    for (int e = 0; e < N; e++) gap_left[e] = 0;
    foreach (budgets[phase]) begin
      next_cycle();
      cfg.ramp_step = budget_t'(FULL);
      power_budget  = budget_t'(budgets[phase]);
      settle();
      repeat (600) begin
        next_cycle();
        for (int e = 0; e < N; e++) begin
          if (queue[e] == 0) begin
            if (gap_left[e] == 0) begin
              queue[e] = 1 + e % 3;
              gap_left[e] = (e / 3) % 6;
            end else begin
              gap_left[e]--;
            end
          end
        end
        settle();
      end
    end
  endtask

  // Every fraction of the budget, then a random budget in every cycle.
  task automatic test_fraction();
    int fraction_start;
    longint difference;
    warm_up();
    sum_budget = 0;
    sum_allowance = 0;
    fraction_start = m_fraction;
    for (int fraction = 0; fraction < 16; fraction++) begin
      next_cycle();
      power_budget = budget_t'(16 * (fraction % 7 + 1) + fraction);
      settle();
      run(63);
    end
    repeat (4000) begin
      next_cycle();
      power_budget = budget_t'($urandom_range(FULL + 40, 0));
      queue[$urandom_range(N-1, 0)] += 3;
      settle();
    end
    difference = sum_budget - 16 * sum_allowance;
    check(
        difference == longint'(m_fraction - fraction_start) && difference > -16 && difference < 16,
        $sformatf("allowances %0d against budgets %0d", sum_allowance, sum_budget));
    $display("TB_METRIC: budget_sum %0d allowance_sum %0d", sum_budget, sum_allowance);
  endtask

  // The enable mask changes while every engine requests.
  task automatic test_enable();
    warm_up();
    repeat (6000) begin
      next_cycle();
      if ($urandom_range(3, 0) == 0) cfg.enable = engine_mask_t'({$urandom(), $urandom()});
      if ($urandom_range(50, 0) == 0) cfg.enable = '0;
      if ($urandom_range(50, 0) == 0) cfg.enable = '1;
      for (int e = 0; e < N; e++) begin
        if ($urandom_range(7, 0) == 0) queue[e] += $urandom_range(2, 0);
      end
      power_budget = budget_t'($urandom_range(FULL, 64));
      settle();
      check((grant & ~cfg.enable) == '0, "disabled engine granted");
    end
  endtask

  // All engines stop at a barrier for 31 cycles and restart together.
  task automatic barrier(int fall);
    int restart_allowance;
    warm_up();
    next_cycle();
    cfg.ramp_step = budget_t'(8);
    cfg.headroom  = budget_t'(32);
    cfg.ramp_fall = ramp_fall_t'(fall);
    settle();
    run(200);
    check(popcount(grant) == N, "full activity before the barrier");
    next_cycle();
    streaming = '0;
    settle();
    run(30);
    next_cycle();
    streaming = '1;
    settle();
    run(2);
    restart_allowance = int'(status.allowance);
    $display("TB_METRIC: barrier_fall_%0d restart_allowance %0d", fall, restart_allowance);
    if (fall >= RAMP_FULL) check(restart_allowance <= 3, "activity restarts at the headroom");
    run(600);
  endtask

  task automatic test_barrier();
    barrier(65535);
    barrier(hm_dpc_reg_pkg::RAMP_FALL_RESET);
  endtask

  // Droop caps raised and released with every engine busy.
  task automatic test_droop();
    int ramp_at_release;
    warm_up();
    next_cycle();
    cfg.ramp_step = budget_t'(16);
    cfg.headroom  = budget_t'(32);
    settle();
    for (int round = 0; round < 6; round++) begin
      next_cycle();
      droop_cap.active = 1'b1;
      droop_cap.cap = budget_t'(round == 0 ? 64 : $urandom_range(FULL, 0));
      settle();
      run(2);
      check(int'(status.allowance) <= (int'(droop_cap.cap) + 15) / 16, "allowance capped");
      run(40);
      next_cycle();
      droop_cap.active = 1'b0;
      settle();
      ramp_at_release = int'(status.ramp_cap);
      run(64);
      if (round == 0) begin
        check(int'(status.ramp_cap) == ramp_at_release + 64 * 16, "climb at the ramp step");
      end
      run($urandom_range(300, 0));
    end
  endtask

  // An idle spell of 300 cycles and the restart.
  task automatic test_idle();
    warm_up();
    next_cycle();
    cfg.ramp_fall = ramp_fall_t'(1024);
    cfg.headroom = budget_t'(32);
    cfg.ramp_step = budget_t'(16);
    streaming = '0;
    settle();
    run(300);
    check(int'(status.ramp_cap) == 32 << RAMP_FRAC_BITS, "cap down at the headroom");
    next_cycle();
    streaming = '1;
    settle();
    run(1000);
  endtask

  // One engine among 31 busy ones at an allowance of 1.
  task automatic test_fair();
    int watched = 17;
    int waited = 0;
    int longest = 0;
    warm_up();
    next_cycle();
    power_budget = budget_t'(16);
    streaming[watched] = 1'b0;
    settle();
    while (queue[watched] != 0) run(1);
    repeat (6000) begin
      next_cycle();
      if (queue[watched] == 0 && $urandom_range(20, 0) == 0) queue[watched] = 1;
      settle();
      check(int'(status.allowance) == 1, "allowance of one");
      if (queue[watched] > 0 && !grant[watched]) begin
        waited++;
        check(waited <= WAIT_BOUND, $sformatf("engine %0d waited %0d cycles", watched, waited));
      end else begin
        if (waited > longest) longest = waited;
        waited = 0;
      end
    end
    $display("TB_METRIC: fair_longest_wait %0d bound %0d", longest, WAIT_BOUND);
  endtask

  // Every engine granted in every cycle at the full budget.
  task automatic test_full();
    warm_up();
    repeat (1000) begin
      next_cycle();
      settle();
      check(grant == '1, "all engines granted");
    end
  endtask

  // A budget of 0 with every engine ready, then the ramp.
  task automatic test_zero();
    next_cycle();
    power_budget = '0;
    streaming = '1;
    settle();
    repeat (300) begin
      next_cycle();
      settle();
      check(grant == '0, "no grant at a budget of 0");
    end
    next_cycle();
    power_budget = budget_t'(FULL);
    settle();
    run(3000);
    check(grant == '1, "full activity after the ramp");
  endtask

  // Random queues, budgets, caps, enables and ramp settings.
  task automatic random_traffic(int count, logic with_reset);
    for (int c = 0; c < count; c++) begin
      next_cycle();
      if ($urandom_range(199, 0) == 0) begin
        cfg.ramp_step = budget_t'($urandom_range(FULL, 0));
        cfg.headroom  = budget_t'($urandom_range(FULL, 0));
        cfg.ramp_fall = ramp_fall_t'($urandom_range(1 << 12, 0));
      end
      if ($urandom_range(99, 0) == 0) cfg.enable = engine_mask_t'({$urandom(), $urandom()});
      if ($urandom_range(9, 0) == 0) power_budget = budget_t'($urandom_range(1023, 0));
      if ($urandom_range(49, 0) == 0) begin
        droop_cap.active = !droop_cap.active;
        droop_cap.cap = budget_t'($urandom_range(FULL, 0));
      end
      for (int e = 0; e < N; e++) begin
        if ($urandom_range(5, 0) == 0) queue[e] += $urandom_range(3, 0);
      end
      if (with_reset && $urandom_range(999, 0) == 0) begin
        // Reset in mid-cycle, with requests present from the first cycle after it.
        #1;
        rst_n = 1'b0;
        #1;
        check(grant == '0, "grant in reset");
        granted_last = '0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #2;
        for (int e = 0; e < N; e++) queue[e] = $urandom_range(4, 0);
        rst_n = 1'b1;
      end
      settle();
    end
  endtask

  // MAIN
  string test_name;

  initial begin
    errors = 0;
    max_step = 0;
    sum_budget = 0;
    sum_allowance = 0;
    granted_last = '0;
    rst_n = 1'b0;
    streaming = '0;
    for (int e = 0; e < N; e++) queue[e] = 0;
    default_config();
    model_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    do_reset();

    case (test_name)
      "single": test_single();
      "fraction": test_fraction();
      "enable": test_enable();
      "barrier": test_barrier();
      "droop": test_droop();
      "idle": test_idle();
      "fair": test_fair();
      "full": test_full();
      "zero": test_zero();
      "random": random_traffic(40000, 1'b0);
      "reset": random_traffic(40000, 1'b1);
      default: begin
        errors++;
        $error("unknown test %s", test_name);
      end
    endcase

    run(4);
    $display("TB_METRIC: largest_ramp_rise %0d", max_step);
    if (errors == 0) $display("TB_RESULT: PASS");
    else $display("TB_RESULT: FAIL %0d errors", errors);
    $finish;
  end

endmodule
