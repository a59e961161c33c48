// Directed tests of tb_dpc.

localparam int unsigned SafeCode = 100;  // forced sensor code far above every threshold
localparam int unsigned Emergency = 40;
localparam int unsigned Warning = 60;
localparam int unsigned EmergencyRelease = 70;
localparam int unsigned WarningRelease = 80;

// COMMON SET-UPS
// Returns in the first cycle after reset plus a few, with the sensors forced
// to a safe code so that the die model does not decide the droop path.
task automatic start(input int unsigned sensor_code = SafeCode);
  force_all_sensors(sensor_code);
  do_reset();
  wait_cycles(2);
endtask

task automatic droop_setup(input int unsigned hold = 4, input int unsigned release_count = 4);
  set_thresholds(Emergency, Warning, EmergencyRelease, WarningRelease);
  set_droop_time(hold, release_count, hold, release_count);
endtask

// Every engine backlogged, and a ramp cap at full scale.
task automatic full_traffic();
  all_backlog(4);
  open_ramp();
endtask

function automatic int unsigned grants_now();
  int unsigned total;
  total = 0;
  for (int e = 0; e < NUM_ENGINES; e++) total += grant[e];
  return total;
endfunction

// One sample of code on sensor s, then the safe code again. Returns in the
// cycle after the sample.
task automatic pulse_sensor(input int unsigned s, input int code);
  force_sensor(s, code);
  wait_cycles(1);
  force_sensor(s, SafeCode);
  wait_cycles(1);
endtask

// REGISTERS
typedef struct {
  logic [11:0] addr;
  logic [31:0] value;
} reg_value_t;

// Reset values of the interface document's register map
function automatic void reset_table(ref reg_value_t table_out[$]);
  table_out = {};
  table_out.push_back('{ADDR_ID, ID_VALUE});
  table_out.push_back('{ADDR_CTRL, 32'h1});
  table_out.push_back('{ADDR_APPLY, 32'h0});
  table_out.push_back('{ADDR_STATUS, 32'h0});
  table_out.push_back('{ADDR_IRQ_STS, 32'h0});
  table_out.push_back('{ADDR_IRQ_EN, 32'h0});
  table_out.push_back('{ADDR_CNT_CLEAR, 32'h0});
  table_out.push_back('{ADDR_SENSE_RANGE, 32'h7F00});
  table_out.push_back('{ADDR_SENSE_MASK, 32'h0});
  table_out.push_back('{ADDR_SENSOR_FAULT, 32'h0});
  table_out.push_back('{ADDR_DROOP_THRESH, 32'h0});
  table_out.push_back('{ADDR_DROOP_TIME, 32'h10101010});
  table_out.push_back('{ADDR_DROOP_CAP, 32'h40});
  for (int k = 0; k < 4; k++) table_out.push_back('{ADDR_SENSOR_OFFSET0 + 12'(4 * k), 32'h0});
  table_out.push_back('{ADDR_ENGINE_EN, 32'((64'(1) << NUM_ENGINES) - 1)});
  table_out.push_back('{ADDR_RAMP, 32'h00200010});
  table_out.push_back('{ADDR_RAMP_FALL, 32'h40});
  table_out.push_back('{ADDR_WEIGHT, 32'h0});
  table_out.push_back('{ADDR_STATIC, 32'h0});
  table_out.push_back('{ADDR_SHIFT, 32'h000A0602});
  for (int w = 0; w < 3; w++) table_out.push_back('{ADDR_LIMIT0 + 12'(4 * w), 32'((64'(1) << ENERGY_BITS) - 1)});
  for (int w = 0; w < 3; w++) table_out.push_back('{ADDR_PI0 + 12'(4 * w), 32'h0});
  table_out.push_back('{ADDR_BUDGET_MAX, 32'(BUDGET_MAX)});
  table_out.push_back('{ADDR_MARGIN, 32'h0});
  table_out.push_back('{ADDR_PSTATE_CTRL, 32'h0});
  table_out.push_back('{ADDR_PSTATE_POLICY, 32'h00FF0808});
  table_out.push_back('{ADDR_PSTATE_TIMEOUT, 32'hFFFFFFFF});
  for (int p = 0; p < 8; p++) table_out.push_back('{ADDR_PSTATE_TABLE0 + 12'(4 * p), 32'h10000000});
  for (int w = 0; w < 4; w++) table_out.push_back('{ADDR_AVERAGE0 + 12'(4 * w), 32'h0});
  table_out.push_back('{ADDR_PI_OUT01, 32'(BUDGET_MAX << 16) | 32'(BUDGET_MAX)});
  table_out.push_back('{ADDR_PI_OUT2, 32'(BUDGET_MAX)});
  table_out.push_back('{ADDR_THROTTLE, 32'h0});
  table_out.push_back('{ADDR_PSTATE, 32'h01000000});
  table_out.push_back('{ADDR_POWER_BUDGET, 32'(BUDGET_MAX)});
  for (int i = 0; i < NUM_CNT; i++) table_out.push_back('{ADDR_CNT0 + 12'(4 * i), 32'h0});
endfunction

// Every register after reset, the first read in the first cycle after reset,
// and again after more than a block with no traffic.
task automatic test_reg_reset();
  reg_value_t values[$];
  reset_table(values);
  force_all_sensors(SafeCode);
  do_reset();
  reg_expect(ADDR_ID, ID_VALUE);
  foreach (values[i]) reg_expect(values[i].addr, values[i].value);
  wait_cycles(300);
  foreach (values[i]) reg_expect(values[i].addr, values[i].value);
endtask

// Patterns, byte strobes and clamps on every writable register. CTRL keeps
// LIMIT_EN and PSTATE_EN low, since the power path is not modelled here.
task automatic test_reg_access();
  reg_value_t  values[$];
  logic [31:0] patterns[4] = '{32'hFFFFFFFF, 32'h00000000, 32'hA5A5A5A5, 32'h5A5A5A5A};
  start();
  reset_table(values);
  foreach (values[i]) begin
    logic [11:0] addr;
    addr = values[i].addr;
    if (addr inside {ADDR_ID, ADDR_APPLY, ADDR_STATUS, ADDR_IRQ_STS, ADDR_CNT_CLEAR, ADDR_SENSOR_FAULT,
                     ADDR_CTRL} || addr >= 12'h100)
      continue;
    foreach (patterns[k]) begin
      reg_write(addr, patterns[k]);
      reg_read(addr, values[i].value);
    end
    for (int b = 0; b < 4; b++) begin
      reg_write(addr, 32'h0);
      reg_write(addr, 32'hFFFFFFFF, 4'(1 << b));
      reg_read(addr, values[i].value);
    end
  end

  // Clamps of the interface document
  reg_write(ADDR_DROOP_CAP, 32'h3FF);
  reg_expect(ADDR_DROOP_CAP, 32'(BUDGET_MAX));
  reg_write(ADDR_RAMP, 32'h03FF03FF);
  reg_expect(ADDR_RAMP, 32'(BUDGET_MAX << 16) | 32'(BUDGET_MAX));
  reg_write(ADDR_SHIFT, 32'h001F1F1F);
  reg_expect(ADDR_SHIFT, 32'h00181818);
  reg_write(ADDR_BUDGET_MAX, 32'h3FF);
  reg_expect(ADDR_BUDGET_MAX, 32'(BUDGET_MAX));
  reg_write(ADDR_MARGIN, 32'h03FF03FF);
  reg_expect(ADDR_MARGIN, 32'(BUDGET_MAX << 16) | 32'(BUDGET_MAX));
  reg_write(ADDR_PSTATE_CTRL, 32'hFFFFFFFF);
  reg_expect(ADDR_PSTATE_CTRL, 32'h77);

  // CTRL with the droop enable only
  reg_write(ADDR_CTRL, 32'h0);
  reg_expect(ADDR_CTRL, 32'h0);
  reg_write(ADDR_CTRL, 32'hFFFFFFF9);
  reg_expect(ADDR_CTRL, 32'h1);
endtask

// PSLVERR on unmapped addresses and on writes to read-only registers, which
// change nothing.
task automatic test_reg_errors();
  logic [11:0] unmapped[] = '{12'h01C, 12'h02C, 12'h03C, 12'h050, 12'h05C, 12'h06C, 12'h07C, 12'h08C,
                              12'h09C, 12'h0A8, 12'h0AC, 12'h0BC, 12'h0E0, 12'h0FC, 12'h114,
                              12'h11C, 12'h14C, 12'h17C, 12'h19C, 12'h800, 12'hFFC};
  logic [11:0] read_only[] = '{ADDR_ID, ADDR_STATUS, ADDR_MIN_CODE, ADDR_MIN_HOLD0, ADDR_AVERAGE0,
                               ADDR_BLOCK_ENERGY, ADDR_BUDGET, ADDR_RAMP_CAP, ADDR_PI_OUT01,
                               ADDR_PI_OUT2, ADDR_THROTTLE, ADDR_PSTATE, ADDR_POWER_BUDGET, ADDR_CNT0,
                               ADDR_CNT0 + 12'h18};
  start();
  foreach (unmapped[i]) begin
    reg_read_refused(unmapped[i]);
    reg_write_refused(unmapped[i], 32'hFFFFFFFF);
  end
  foreach (read_only[i]) reg_write_refused(read_only[i], 32'hFFFFFFFF);
  reg_expect(ADDR_ID, ID_VALUE);

  // Byte address bits 1:0 are ignored
  reg_expect(ADDR_ID | 12'h3, ID_VALUE);
  reg_write(ADDR_DROOP_CAP | 12'h2, 32'h11);
  reg_expect(ADDR_DROOP_CAP, 32'h11);

  // Back-to-back transfers, refused and taken alternately
  for (int k = 0; k < 8; k++) begin
    reg_write_refused(12'h01C, 32'h1);
    reg_write(ADDR_DROOP_CAP, 32'(k));
  end
  reg_expect(ADDR_DROOP_CAP, 32'h7);
endtask

// Interrupt status: events, enables, write-one-to-clear and irq_o.
task automatic test_reg_irq();
  logic [31:0] data;
  start();
  droop_setup();
  reg_write(ADDR_IRQ_EN, 32'h7F);

  // Emergency: status bits 0 and 1, and irq_o two cycles after the event
  pulse_sensor(3, 10);
  wait_cycles(30);
  reg_expect(ADDR_IRQ_STS, 32'h3);
  if (irq !== 1'b1) tb_error("irq_o low with emergency and warning status set");

  // Clear one bit at a time
  reg_write(ADDR_IRQ_STS, 32'h1);
  reg_expect(ADDR_IRQ_STS, 32'h2);
  reg_write(ADDR_IRQ_STS, 32'h2, 4'h0);
  reg_expect(ADDR_IRQ_STS, 32'h2);
  reg_write(ADDR_IRQ_STS, 32'h2);
  reg_expect(ADDR_IRQ_STS, 32'h0);
  wait_cycles(2);
  if (irq !== 1'b0) tb_error("irq_o high with no status set");

  // Enable masks irq_o but not the status
  reg_write(ADDR_IRQ_EN, 32'h0);
  pulse_sensor(5, 50);
  wait_cycles(30);
  reg_expect(ADDR_IRQ_STS, 32'h2);
  if (irq !== 1'b0) tb_error("irq_o high with every enable clear");
  reg_write(ADDR_IRQ_EN, 32'h2);
  wait_cycles(2);
  if (irq !== 1'b1) tb_error("irq_o low after the enable of a set status bit");

  // A clear in every cycle while warnings arrive: the events win
  fork
    begin
      for (int k = 0; k < 20; k++) reg_write(ADDR_IRQ_STS, 32'h7F);
    end
    begin
      for (int k = 0; k < 6; k++) begin
        pulse_sensor(k, 50);
        wait_cycles(k + 5);
      end
    end
  join
  wait_cycles(30);
  reg_read(ADDR_IRQ_STS, data);
endtask

// Shadows copied at the block start: an apply in an ordinary cycle, an apply
// and a shadow write whose access cycles are the block start and the cycle
// before it.
task automatic test_apply();
  logic [31:0] data;
  start();

  // An ordinary apply
  reg_write(ADDR_RAMP, 32'h00400020);
  reg_expect(ADDR_RAMP, 32'h00400020);
  reg_expect(ADDR_STATUS, 32'h0, 32'h1);
  wait_block_cycle(100);
  reg_write(ADDR_APPLY, 32'h1);
  reg_expect(ADDR_STATUS, 32'h1, 32'h1);
  wait_block_cycle(2);
  reg_expect(ADDR_STATUS, 32'h0, 32'h1);
  reg_expect(ADDR_IRQ_STS, 32'h40, 32'h40);
  reg_write(ADDR_IRQ_STS, 32'h40);

  // APPLY with its access cycle at the block start, nothing pending: copied
  // one block later
  reg_write(ADDR_RAMP, 32'h00400030);
  wait_block_cycle(BLOCK_CYCLES - 2);
  reg_write(ADDR_APPLY, 32'h1);
  wait_cycles(3);
  reg_expect(ADDR_STATUS, 32'h1, 32'h1);
  wait_block_cycle(2);
  reg_expect(ADDR_STATUS, 32'h0, 32'h1);

  // Pending apply and a shadow write whose access cycle is the last of the
  // block: the write is copied
  reg_write(ADDR_APPLY, 32'h1);
  wait_block_cycle(BLOCK_CYCLES - 3);
  reg_write(ADDR_RAMP, 32'h00400011);
  wait_block_cycle(2);
  reg_expect(ADDR_STATUS, 32'h0, 32'h1);
  poll_budget(60);

  // Pending apply and APPLY at the block start: a new request stays pending
  reg_write(ADDR_APPLY, 32'h1);
  reg_write(ADDR_RAMP_FALL, 32'h100);
  wait_block_cycle(BLOCK_CYCLES - 2);
  reg_write(ADDR_APPLY, 32'h1);
  reg_expect(ADDR_STATUS, 32'h1, 32'h1);
  wait_block_cycle(2);
  reg_expect(ADDR_STATUS, 32'h0, 32'h1);

  // Shadow write at the block start with an apply pending: in the shadow
  // after the copy, in force one block later
  reg_write(ADDR_APPLY, 32'h1);
  wait_block_cycle(BLOCK_CYCLES - 2);
  reg_write(ADDR_RAMP, 32'h00400012);
  reg_expect(ADDR_RAMP, 32'h00400012);
  reg_expect(ADDR_STATUS, 32'h0, 32'h1);
  poll_budget(60);
  reg_write(ADDR_APPLY, 32'h1);
  wait_block_cycle(2);
  reg_read(ADDR_STATUS, data);

  // A repeated APPLY while pending changes nothing
  reg_write(ADDR_APPLY, 32'h1);
  reg_write(ADDR_APPLY, 32'h1);
  wait_block_cycle(2);
  reg_expect(ADDR_STATUS, 32'h0, 32'h1);

  // The new ramp settings act on the grants from cycle 1 of the block
  all_backlog(4);
  wait_cycles(600);
endtask

// Event counters: counting, clear, clear against an increment, saturation of
// the stretch count is left to its width.
task automatic test_counters();
  logic [31:0] data;
  start();
  droop_setup(20, 4);
  for (int k = 0; k < 3; k++) begin
    pulse_sensor(k, 20);
    wait_cycles(40);
  end
  for (int i = 0; i < 4; i++) reg_read(ADDR_CNT0 + 12'(4 * i), data);
  reg_expect(ADDR_CNT0, 32'd3);
  reg_expect(ADDR_CNT0 + 12'h4, 32'd3);
  reg_write(ADDR_CNT_CLEAR, 32'h1);
  reg_expect(ADDR_CNT0, 32'd0);
  reg_expect(ADDR_CNT0 + 12'h4, 32'd3);

  // Clear of the stretch counter while the stretch is high
  pulse_sensor(7, 20);
  wait_cycles(3);
  reg_write(ADDR_CNT_CLEAR, 32'h8);
  reg_read(ADDR_CNT0 + 12'hC, data);
  wait_cycles(40);
  reg_write(ADDR_CNT_CLEAR, 32'h7F);
  for (int i = 0; i < NUM_CNT; i++) reg_expect(ADDR_CNT0 + 12'(4 * i), 32'd0);
endtask

// Minimum holds and the minimum tree while the codes move, with reads back to
// back and reads meeting a new low code.
task automatic test_min_hold();
  logic [31:0] data;
  start();
  reg_write(ADDR_SENSE_RANGE, (32'd110 << 8) | 32'd10);
  for (int k = 0; k < 4; k++) reg_read(ADDR_MIN_HOLD0 + 12'(4 * k), data);
  for (int round = 0; round < 40; round++) begin
    for (int s = 0; s < NUM_SENSORS; s++) force_sensor(s, 60 + int'($urandom % 60));
    if (round % 5 == 0) force_sensor(round % NUM_SENSORS, int'($urandom % 20));
    reg_read(ADDR_MIN_CODE, data);
    reg_read(ADDR_MIN_HOLD0 + 12'(4 * (round % 4)), data);
    reg_read(ADDR_MIN_HOLD0 + 12'(4 * ((round + 1) % 4)), data);
  end
  reg_write(ADDR_SENSE_MASK, 32'hFFFF);
  wait_cycles(5);
  for (int k = 0; k < 4; k++) reg_read(ADDR_MIN_HOLD0 + 12'(4 * k), data);
  for (int k = 0; k < 4; k++) reg_expect(ADDR_MIN_HOLD0 + 12'(4 * k), 32'h7F7F7F7F);
endtask

// RULE 1
// One emergency sample on each sensor in turn, each with its own offset: the
// stretch is high in the next cycle.
task automatic test_emergency_latency();
  start();
  droop_setup(4, 4);
  for (int k = 0; k < 4; k++) reg_write(ADDR_SENSOR_OFFSET0 + 12'(4 * k), 32'hFD02_01FF);
  for (int s = 0; s < NUM_SENSORS; s++) begin
    int offset;
    offset = int'($signed(8'(32'hFD02_01FF >> (8 * (s % 4)))));
    force_sensor(s, Emergency - 1 - offset);
    wait_cycles(1);
    force_sensor(s, SafeCode);
    if (clk_stretch !== 1'b0) tb_error($sformatf("sensor %0d: stretch high in the sample cycle", s));
    wait_cycles(1);
    if (clk_stretch !== 1'b1) tb_error($sformatf("sensor %0d: no stretch after an emergency sample", s));
    wait_cycles(20);
    if (clk_stretch !== 1'b0) tb_error($sformatf("sensor %0d: stretch not released", s));
  end

  // A sample exactly at the threshold is no emergency
  force_sensor(0, Emergency + 1);
  wait_cycles(1);
  force_sensor(0, SafeCode);
  wait_cycles(2);
  if (clk_stretch !== 1'b0) tb_error("stretch from a code at the threshold");
endtask

// One warning sample on each sensor in turn, with every engine granted: the
// grants are capped three cycles after the sample.
task automatic test_warning_latency();
  start();
  droop_setup(4, 4);
  reg_write(ADDR_DROOP_CAP, 32'd64);
  full_traffic();
  for (int s = 0; s < NUM_SENSORS; s++) begin
    force_sensor(s, Warning - 1);
    wait_cycles(1);
    force_sensor(s, SafeCode);
    wait_cycles(3);
    if (grants_now() > 4)
      tb_error($sformatf("sensor %0d: %0d grants three cycles after a warning", s, grants_now()));
    wait_cycles(200);
  end
endtask

// RULE 2
// Single operations at every ready count and gap, on several engines at once.
task automatic test_single_ops();
  start();
  open_ramp();
  for (int count = 1; count <= 3; count++) begin
    for (int gap = 0; gap <= 5; gap++) begin
      for (int e = 0; e < NUM_ENGINES; e += 3) engines.add_ops(e, count);
      wait_cycles(6 + gap);
      for (int e = 1; e < NUM_ENGINES; e += 5) engines.add_ops(e, count);
      wait_cycles(1 + gap);
    end
  end
  wait_cycles(20);
  for (int e = 0; e < NUM_ENGINES; e++)
    if (engines.queue_depth(e) != 0) tb_error($sformatf("engine %0d left with operations", e));
endtask

// Power budgets with every fraction: over a run with every engine ready the
// grants sum to the budget sum over 16 within one operation.
task automatic test_budget_fraction();
  int unsigned budgets[] = '{200, 17, 31, 100, 255, 1, 15, 333, 496, 511};
  start();
  all_backlog(4);
  open_ramp();
  foreach (budgets[i]) begin
    longint unsigned total;
    int unsigned     cycles;
    int unsigned     budget;
    budget = (budgets[i] > BUDGET_MAX) ? BUDGET_MAX - 1 : budgets[i];
    set_budget_max(budget);
    apply_and_wait();
    wait_block_cycle(40);
    total = 0;
    cycles = 500 + budget % 7;
    repeat (cycles) begin
      wait_cycles(1);
      total += grants_now();
    end
    if (total * 16 > longint'(cycles) * budget + 16 || total * 16 + 16 < longint'(cycles) * budget)
      tb_error($sformatf("budget %0d: %0d grants in %0d cycles, %0.2f expected", budget, total, cycles,
                         real'(cycles) * budget / 16.0));
    $display("TB_METRIC: budget %0d grants %0d cycles %0d", budget, total, cycles);
  end
endtask

// The enable mask changed while every engine requests.
task automatic test_enable_mask();
  start();
  all_backlog(4);
  open_ramp();
  for (int k = 0; k < 60; k++) begin
    reg_write(ADDR_ENGINE_EN, $urandom);
    wait_cycles($urandom % 6);
    if (k % 10 == 0) for (int e = 0; e < NUM_ENGINES; e++) engines.set_backlog(e, 1 + $urandom % 3);
  end
  reg_write(ADDR_ENGINE_EN, '1);
  wait_cycles(40);
endtask

// RULE 3
// Reads BUDGET and RAMP_CAP back to back for a number of cycles; the model
// checks every read.
task automatic poll_budget(input int unsigned cycles);
  logic [31:0] data;
  logic        slverr;
  longint unsigned stop;
  stop = cycle_count + cycles;
  while (cycle_count < stop) begin
    apb.apb_read(ADDR_BUDGET, data, slverr);
    apb.apb_read(ADDR_RAMP_CAP, data, slverr);
  end
  #(ClockPeriod / 4);
endtask

// Stops every engine and returns once every queue is empty, the first cycle
// of a barrier or an idle spell.
task automatic drain();
  bit busy;
  all_idle();
  do begin
    wait_cycles(1);
    busy = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) if (engines.queue_depth(e) != 0) busy = 1'b1;
  end while (busy);
endtask

// Barrier of the design review: every engine busy, a stop of 31 cycles and
// every engine ready again, with the fast fall and with the reset fall.
task automatic test_barrier();
  start();
  all_backlog(4);
  for (int pass = 0; pass < 2; pass++) begin
    set_ramp(8, 32, pass == 0 ? 65535 : 64);
    reg_write(ADDR_BUDGET_MAX, BUDGET_MAX);
    apply_and_wait();
    wait_cycles(4200);
    drain();
    wait_cycles(30);
    all_backlog(4);
    poll_budget(400);
  end
endtask

// Droop cap of 4 operations released under full traffic: the allowance climbs
// back one operation per 64 cycles.
task automatic test_droop_release();
  start();
  droop_setup(8, 4);
  reg_write(ADDR_DROOP_CAP, 32'd64);
  set_ramp(16, 32, 65535);
  apply_and_wait();
  all_backlog(4);
  wait_cycles(2200);
  force_sensor(2, Warning - 5);
  wait_cycles(40);
  force_sensor(2, SafeCode);
  poll_budget(300);
  wait_cycles(200);
endtask

// An idle spell of 300 cycles and the restart.
task automatic test_idle_spell();
  start();
  set_ramp(32, 32, 256);
  apply_and_wait();
  all_backlog(4);
  wait_cycles(1200);
  drain();
  poll_budget(300);
  all_backlog(4);
  poll_budget(400);
endtask

// Budget of 0 with every engine ready, then the ramp from it: once with the
// reset headroom, where activity restarts at 2 operations and climbs, and
// once with a headroom of 1, where the ramp cap falls to 1/16 operation. With
// a fall faster than the step, the second case stays at one grant in 16
// cycles, since every cycle without a grant pulls the cap back down.
task automatic test_budget_zero();
  start();
  all_backlog(4);
  for (int pass = 0; pass < 2; pass++) begin
    set_ramp(64, pass == 0 ? 32 : 1, 1024);
    set_budget_max(0);
    apply_and_wait();
    wait_block_cycle(40);
    repeat (300) begin
      wait_cycles(1);
      if (grants_now() != 0) tb_error($sformatf("%0d grants with a power budget of 0", grants_now()));
    end
    set_budget_max(BUDGET_MAX);
    apply_and_wait();
    poll_budget(600);
  end
endtask

// RULE 4
// One engine with a single operation ready among 31 busy ones, at an
// allowance of one operation per cycle.
task automatic test_fairness();
  int unsigned lone;
  start();
  set_budget_max(16);
  apply_and_wait();
  all_backlog(4);
  wait_block_cycle(40);
  for (int round = 0; round < 8; round++) begin
    longint unsigned granted_before;
    longint unsigned since;
    lone = (round * 5 + 3) % NUM_ENGINES;
    engines.set_idle(lone);
    wait_cycles(40);
    granted_before = engines.grants[lone];
    since = cycle_count;
    engines.add_ops(lone, 1);
    while (engines.grants[lone] == granted_before && cycle_count < since + 200) wait_cycles(1);
    $display("TB_METRIC: fairness engine %0d waited %0d cycles", lone, cycle_count - since);
    if (cycle_count - since > NUM_ENGINES + 4)
      tb_error($sformatf("engine %0d waited %0d cycles", lone, cycle_count - since));
    engines.set_backlog(lone, 4);
  end
endtask

// RULE 6
// Every engine granted in every cycle at the full budget.
task automatic test_throughput();
  start();
  full_traffic();
  wait_cycles(100);
  expect_full_grant = 1'b1;
  wait_cycles(1000);
  expect_full_grant = 1'b0;
  reg_write(ADDR_ENGINE_EN, 32'h0F0F_F0F0);
  wait_cycles(4);
  expect_full_grant = 1'b1;
  wait_cycles(300);
  expect_full_grant = 1'b0;
endtask

// SENSOR CORNERS
// Every sensor above the range: all become faulty, the fail-safe flag caps
// the grants, and the sensors recover after a clear.
task automatic test_all_faulty();
  logic [31:0] data;
  start();
  droop_setup(4, 4);
  reg_write(ADDR_IRQ_EN, 32'h7F);
  reg_write(ADDR_SENSE_RANGE, (32'd110 << 8) | 32'd10);
  full_traffic();
  force_all_sensors(120);
  wait_cycles(30);
  reg_expect(ADDR_SENSOR_FAULT, 32'((64'(1) << NUM_SENSORS) - 1));
  reg_expect(ADDR_STATUS, 32'h0A, 32'h0A);
  wait_cycles(100);
  if (grants_now() > 4) tb_error($sformatf("%0d grants in fail-safe", grants_now()));
  force_all_sensors(SafeCode);
  reg_write(ADDR_SENSOR_FAULT, 32'hFFFF);
  wait_cycles(60);
  reg_expect(ADDR_SENSOR_FAULT, 32'h0);
  reg_expect(ADDR_STATUS, 32'h0, 32'h0A);
  reg_read(ADDR_IRQ_STS, data);
  reg_read(ADDR_CNT0 + 12'h8, data);

  // A clear while a sensor is still above the range
  force_sensor(0, 127);
  wait_cycles(20);
  reg_write(ADDR_SENSOR_FAULT, 32'h1);
  reg_expect(ADDR_SENSOR_FAULT, 32'h0, 32'h1);
  wait_cycles(16);
  reg_expect(ADDR_SENSOR_FAULT, 32'h1, 32'h1);
  force_sensor(0, SafeCode);
  reg_write(ADDR_SENSOR_FAULT, 32'h1);
  wait_cycles(200);
endtask

// A deep droop of 300 cycles with every code below the valid range: no
// sensor turns faulty and the stretch holds until the codes recover.
task automatic test_deep_droop();
  start();
  droop_setup(4, 8);
  reg_write(ADDR_SENSE_RANGE, (32'd120 << 8) | 32'd10);
  full_traffic();
  for (int k = 0; k < 300; k++) begin
    for (int s = 0; s < NUM_SENSORS; s++) force_sensor(s, int'($urandom % 3));
    wait_cycles(1);
    if (k > 1 && clk_stretch !== 1'b1) tb_error($sformatf("stretch low in cycle %0d of the droop", k));
  end
  force_all_sensors(SafeCode);
  reg_expect(ADDR_SENSOR_FAULT, 32'h0);
  wait_cycles(4);
  if (clk_stretch !== 1'b1) tb_error("stretch released before the minimum recovered");
  wait_cycles(30);
  if (clk_stretch !== 1'b0) tb_error("stretch held after the codes recovered");
  wait_cycles(300);
endtask

// One sensor stuck at the top code: it turns faulty, is left out of the
// minimum, and the others keep the droop response.
task automatic test_stuck_high();
  start();
  droop_setup(4, 4);
  reg_write(ADDR_SENSE_RANGE, (32'd110 << 8) | 32'd10);
  sensors.stick_high(5);
  wait_cycles(20);
  reg_expect(ADDR_SENSOR_FAULT, 32'h20);
  reg_expect(ADDR_MIN_CODE, 32'h100 | SafeCode);
  for (int s = 0; s < NUM_SENSORS; s++) begin
    if (s == 5) continue;
    pulse_sensor(s, 20);
    if (clk_stretch !== 1'b1) tb_error($sformatf("sensor %0d: no stretch with sensor 5 stuck", s));
    wait_cycles(20);
  end
  sensors.follow(5);
  force_sensor(5, SafeCode);
  wait_cycles(20);
  reg_expect(ADDR_SENSOR_FAULT, 32'h20);
endtask

// Die model in the loop: a step from idle to full activity on the real rail,
// with the sensors following the die voltage with offsets and noise.
task automatic test_droop_pdn();
  real v_min;
  logic [31:0] data;
  start();
  die_preset(0.75, 100.0);
  for (int s = 0; s < NUM_SENSORS; s++) sensors.set_offset(s, int'(s % 5) - 2);
  for (int k = 0; k < 4; k++) begin
    logic [31:0] word;
    for (int j = 0; j < 4; j++) word[8*j+:8] = 8'(-(int'((4 * k + j) % 5) - 2));
    reg_write(ADDR_SENSOR_OFFSET0 + 12'(4 * k), word);
  end
  sensors.set_noise(1);
  sensors_follow();
  set_thresholds(60, 64, 66, 68);
  set_droop_time(8, 8, 16, 16);
  reg_write(ADDR_DROOP_CAP, 32'd256);
  set_ramp(BUDGET_MAX, BUDGET_MAX, 65535);
  apply_and_wait();
  wait_cycles(200);
  pdn.clear_min();
  all_backlog(4);
  all_class_random();
  wait_cycles(3000);
  v_min = pdn.min_voltage();
  reg_read(ADDR_CNT0, data);
  $display("TB_METRIC: droop_pdn minimum die voltage %0.4f V, %0d stretches", v_min, data[15:0]);
  all_idle();
  wait_cycles(500);
endtask

// RESETS
// Reset alone, with no traffic: outputs in reset and after it.
task automatic test_reset_idle();
  start();
  for (int k = 0; k < 4; k++) begin
    assert_reset();
    wait_cycles(1 + k);
    if (grant !== '0 || clk_stretch !== 1'b0 || apb.pready !== 1'b0 || irq !== 1'b0)
      tb_error("outputs not at their reset values in reset");
    release_reset();
    wait_cycles(20 + 7 * k);
  end
endtask

// Reset in mid-traffic: every engine granted, a droop handled and transfers
// under way, then a transfer and an engine request in the first cycle after
// each reset.
task automatic test_reset_traffic();
  logic [31:0] data;
  start();
  for (int round = 0; round < 6; round++) begin
    droop_setup(6, 6);
    reg_write(ADDR_IRQ_EN, 32'h7F);
    all_backlog(round % 3 + 1);
    open_ramp();
    wait_cycles(50 + 13 * round);
    force_sensor(round, 30);
    wait_cycles(round);
    fork
      begin
        for (int k = 0; k < 3; k++) reg_read(ADDR_BUDGET, data);
      end
      begin
        wait_cycles(3);
        force_sensor(round, SafeCode);
        apb.zero_wait_check = 1'b0;
        do_reset(1 + round % 3);
      end
    join
    apb.zero_wait_check = 1'b1;
    // First cycle after reset: a transfer starts and one engine gets work
    all_idle();
    engines.add_ops(round, 1);
    case (round % 3)
      0: reg_read(ADDR_RAMP_CAP, data);
      1: reg_write(ADDR_DROOP_CAP, 32'd32);
      default: reg_expect(ADDR_ID, ID_VALUE);
    endcase
    wait_cycles(60);
  end
endtask

// A transfer and a request whose first cycle is the first after reset, and a
// transfer whose access phase straddles the end of reset.
task automatic test_reset_first_cycle();
  logic [31:0] data;
  start();
  for (int round = 0; round < 4; round++) begin
    assert_reset();
    wait_cycles(3);
    apb.zero_wait_check = 1'b0;
    if (round % 2 == 0) begin
      release_reset();
      for (int e = 0; e < NUM_ENGINES; e += 4) engines.add_ops(e + round % 4, 2);
      reg_write(ADDR_ENGINE_EN, 32'hFFFF_FFFF >> round);
    end else begin
      // rst_ni rises, the setup cycle is the last of the internal reset and
      // the access phase waits through the first cycle after it
      @(posedge clk);
      #(ClockPeriod / 8);
      rst_n = 1'b1;
      for (int e = 0; e < NUM_ENGINES; e += 4) engines.add_ops(e + round % 4, 2);
      reg_read(ADDR_ID, data);
      if (data !== ID_VALUE) tb_error($sformatf("read across the end of reset returned 0x%08h", data));
    end
    apb.zero_wait_check = 1'b1;
    wait_cycles(40);
  end
endtask

// RANDOM TRAFFIC
// Phases of random workloads, enables, ramp settings, budgets, droops, sensor
// faults and telemetry reads, with a reset between phases under +resets.
task automatic random_phase(input int unsigned phase);
  logic [31:0] data;
  int unsigned kind;

  // Workload
  for (int e = 0; e < NUM_ENGINES; e++) begin
    kind = $urandom % 8;
    if (kind < 3) engines.set_backlog(e, 1 + $urandom % 4);
    else if (kind < 6) engines.set_random(e, 100 + $urandom % 900);
    else engines.set_idle(e);
    engines.set_class(e, (kind == 7) ? -1 : int'($urandom % 4));
  end
  if ($urandom % 3 == 0) reg_write(ADDR_ENGINE_EN, $urandom | $urandom);

  // Ramp and budget, shadowed
  if ($urandom % 2 == 0) begin
    set_ramp(1 + $urandom % 64, $urandom % 200, ($urandom % 2) ? 65535 : 16 + $urandom % 2000);
    set_budget_max(($urandom % 4 == 0) ? $urandom % 64 : 128 + $urandom % (BUDGET_MAX - 127));
    reg_write(ADDR_APPLY, 32'h1);
  end

  // Droop settings, in force at once
  if ($urandom % 3 == 0) begin
    set_thresholds(20 + $urandom % 30, 40 + $urandom % 30, 60 + $urandom % 20, 70 + $urandom % 20);
    set_droop_time($urandom % 12, $urandom % 12, $urandom % 12, $urandom % 12);
    reg_write(ADDR_DROOP_CAP, $urandom % (BUDGET_MAX / 2));
  end
  if ($urandom % 8 == 0) reg_write(ADDR_CTRL, {31'b0, 1'($urandom % 4 != 0)});

  // Droops and sensor faults over the phase
  repeat (20) begin
    kind = $urandom % 10;
    case (kind)
      0, 1, 2: pulse_sensor($urandom % NUM_SENSORS, $urandom % 90);
      3: begin
        for (int s = 0; s < NUM_SENSORS; s++) force_sensor(s, $urandom % 4);
        wait_cycles(1 + $urandom % 40);
        force_all_sensors(SafeCode);
      end
      4: begin
        force_sensor($urandom % NUM_SENSORS, 127);
        wait_cycles($urandom % 30);
        force_all_sensors(SafeCode);
      end
      5: reg_write(ADDR_SENSOR_FAULT, $urandom);
      6: reg_read(ADDR_BUDGET + 12'(4 * ($urandom % 2)), data);
      7: reg_read(ADDR_MIN_HOLD0 + 12'(4 * ($urandom % 4)), data);
      8: reg_read(ADDR_CNT0 + 12'(4 * ($urandom % 4)), data);
      default: reg_write(ADDR_IRQ_STS, $urandom);
    endcase
    wait_cycles($urandom % 25);
  end
endtask

task automatic test_random_traffic();
  int unsigned phases;
  logic [31:0] data;
  if (!$value$plusargs("phases=%d", phases)) phases = 24;
  start();
  reg_write(ADDR_IRQ_EN, 32'h4F);
  reg_write(ADDR_SENSE_RANGE, (32'd120 << 8) | 32'd5);
  droop_setup(4, 4);
  for (int phase = 0; phase < int'(phases); phase++) begin
    random_phase(phase);
    if ($test$plusargs("resets") && phase % 4 == 3) begin
      apb.zero_wait_check = 1'b0;
      fork
        reg_read(ADDR_STATUS, data);
        do_reset(1 + $urandom % 4);
      join
      apb.zero_wait_check = 1'b1;
      reg_write(ADDR_IRQ_EN, 32'h4F);
      reg_write(ADDR_SENSE_RANGE, (32'd120 << 8) | 32'd5);
      droop_setup(4, 4);
    end
  end
  all_idle();
  force_all_sensors(SafeCode);
  wait_cycles(200);
endtask

// STROBES AGAINST EVENTS
// A register access called in cycle c has its access cycle in c+2, and a
// forced code called in cycle c is sampled in c+1. The tests below line the
// two up from these offsets.

// CNT_CLEAR strobes (access cycle + 1) one cycle after, in the cycle of and
// one cycle before the emergency and warning events of a droop sample. The
// counter keeps the event unless the event came first.
task automatic test_clear_meets_event();
  logic [31:0] expected;
  start();
  droop_setup(4, 4);
  for (int counter = 0; counter < 2; counter++) begin
    for (int delay = 0; delay < 3; delay++) begin
      pulse_sensor(delay, counter == 0 ? 20 : 50);
      wait_cycles(30);
      fork
        reg_write(ADDR_CNT_CLEAR, 32'(1) << counter);
        begin
          wait_cycles(delay);
          pulse_sensor(4 + delay, counter == 0 ? 20 : 50);
        end
      join
      wait_cycles(30);
      expected = (delay == 0) ? 32'd0 : 32'd1;
      reg_expect(ADDR_CNT0 + 12'(4 * counter), expected);
    end
  end
  reg_write(ADDR_CNT_CLEAR, 32'h7F);
  wait_cycles(10);
endtask

// SENSOR_FAULT clears whose strobe meets the 16th above-range cycle of the
// sensor, first from a fresh run and then twice 16 cycles after a clear that
// took effect. The fault wins every time.
task automatic test_fault_clear_meets_set();
  logic [31:0] data;
  start();
  reg_write(ADDR_IRQ_EN, 32'h7F);
  reg_write(ADDR_SENSE_RANGE, (32'd110 << 8) | 32'd10);
  for (int s = 2; s < NUM_SENSORS; s += 5) begin
    force_sensor(s, 120);
    wait_cycles(13);
    reg_write(ADDR_SENSOR_FAULT, 32'(1) << s);
    reg_expect(ADDR_SENSOR_FAULT, 32'(1) << s);
    for (int k = 0; k < 2; k++) begin
      reg_write(ADDR_SENSOR_FAULT, 32'(1) << s);
      wait_cycles(13);
      reg_write(ADDR_SENSOR_FAULT, 32'(1) << s);
      reg_expect(ADDR_SENSOR_FAULT, 32'(1) << s);
    end
    force_sensor(s, SafeCode);
    reg_write(ADDR_SENSOR_FAULT, 32'(1) << s);
    reg_expect(ADDR_SENSOR_FAULT, 32'h0);
    reg_read(ADDR_IRQ_STS, data);
    reg_write(ADDR_IRQ_STS, 32'h7F);
  end
  reg_read(ADDR_CNT0 + 12'h8, data);
  wait_cycles(10);
endtask

// MIN_HOLD reads whose access cycle follows a single lower sample. The read
// returns the hold without it and the next read returns it.
task automatic test_min_hold_meets_lower();
  logic [31:0] data;
  logic [31:0] expected;
  int unsigned lane;
  start();
  reg_write(ADDR_SENSE_RANGE, (32'd110 << 8) | 32'd10);
  for (int k = 0; k < 4; k++) reg_read(ADDR_MIN_HOLD0 + 12'(4 * k), data);
  wait_cycles(4);
  for (int s = 0; s < NUM_SENSORS; s++) begin
    lane = s % 4;
    fork
      reg_read(ADDR_MIN_HOLD0 + 12'(4 * (s / 4)), data);
      pulse_sensor(s, 30 + s);
    join
    if (data !== {4{8'(SafeCode)}})
      tb_error($sformatf("sensor %0d: hold 0x%08h read with the lower sample", s, data));
    expected = {4{8'(SafeCode)}};
    expected[8*lane+:8] = 8'(30 + s);
    reg_expect(ADDR_MIN_HOLD0 + 12'(4 * (s / 4)), expected);
  end
  wait_cycles(10);
endtask

// Window shifts of 25 to 31 are written as 24. The averages run a few blocks
// under random traffic with each, the fast window at shift 0 so that one
// average moves.
task automatic test_shift_above_max();
  logic [31:0] data;
  start();
  reg_write(ADDR_WEIGHT, 32'h60504030);
  reg_write(ADDR_STATIC, 32'd1024);
  all_class_random();
  all_random(600);
  open_ramp();
  for (int shift = 25; shift < 32; shift += 3) begin
    reg_write(ADDR_SHIFT, (32'(shift) << SHIFT_SLOW_LSB) | (32'(shift - 1) << SHIFT_MEDIUM_LSB));
    reg_expect(ADDR_SHIFT, (32'd24 << SHIFT_SLOW_LSB) | (32'd24 << SHIFT_MEDIUM_LSB));
    apply_and_wait();
    for (int block = 0; block < 4; block++) begin
      wait_block_cycle(14);
      for (int w = 0; w < 3; w++) reg_read(ADDR_AVERAGE0 + 12'(4 * w), data);
      reg_read(ADDR_BLOCK_ENERGY, data);
    end
  end
  reg_write(ADDR_SHIFT, 32'h001F1F1F, 4'b0100);
  reg_expect(ADDR_SHIFT, 32'h00180000, 32'h00FF0000);
  apply_and_wait();
  wait_cycles(200);
endtask

// MIN_CODE read in the second, third and fourth cycle after reset, while the
// tree still holds its reset value and when the first sample comes out.
task automatic test_min_code_after_reset();
  start();
  for (int delay = 0; delay < 3; delay++) begin
    do_reset();
    wait_cycles(delay);
    reg_expect(ADDR_MIN_CODE, (delay < 2) ? 32'h7F : (32'h100 | SafeCode));
  end
  wait_cycles(10);
endtask

// Fail-safe from the mask alone, and from masked and faulty sensors together.
task automatic test_fail_safe_mask();
  logic [31:0] data;
  start();
  droop_setup(4, 4);
  reg_write(ADDR_SENSE_RANGE, (32'd110 << 8) | 32'd10);
  full_traffic();
  reg_write(ADDR_SENSE_MASK, 32'hFFFF);
  wait_cycles(20);
  reg_expect(ADDR_STATUS, 32'(1) << STATUS_FAIL_SAFE_BIT, 32'(1) << STATUS_FAIL_SAFE_BIT);
  reg_write(ADDR_SENSE_MASK, 32'h0);
  wait_cycles(40);
  reg_expect(ADDR_STATUS, 32'h0, 32'(1) << STATUS_FAIL_SAFE_BIT);
  reg_write(ADDR_SENSE_MASK, 32'h00FF);
  for (int s = 8; s < NUM_SENSORS; s++) force_sensor(s, 120);
  wait_cycles(30);
  reg_expect(ADDR_SENSOR_FAULT, 32'hFF00);
  reg_expect(ADDR_STATUS, 32'(1) << STATUS_FAIL_SAFE_BIT, 32'(1) << STATUS_FAIL_SAFE_BIT);
  force_all_sensors(SafeCode);
  reg_write(ADDR_SENSOR_FAULT, 32'hFF00);
  reg_write(ADDR_SENSE_MASK, 32'h0);
  wait_cycles(40);
  reg_expect(ADDR_STATUS, 32'h0, 32'(1) << STATUS_FAIL_SAFE_BIT);
  for (int i = 0; i < 3; i++) reg_read(ADDR_CNT0 + 12'(4 * i), data);
endtask

// Warning samples on each side of the threshold with a signed offset on
// every sensor. A calibrated code at the threshold gives no warning and one
// below it gives one.
task automatic test_warning_offsets();
  logic [31:0] offsets[4];
  int          offset;
  start();
  droop_setup(4, 4);
  offsets = '{default: '0};
  for (int s = 0; s < NUM_SENSORS; s++) begin
    offset = (s % 2 == 1) ? 4 + s : -(4 + s);
    offsets[s/4][8*(s%4)+:8] = 8'(offset);
  end
  for (int k = 0; k < 4; k++) reg_write(ADDR_SENSOR_OFFSET0 + 12'(4 * k), offsets[k]);
  reg_write(ADDR_CNT_CLEAR, 32'h7F);
  wait_cycles(10);
  for (int s = 0; s < NUM_SENSORS; s++) begin
    offset = (s % 2 == 1) ? 4 + s : -(4 + s);
    pulse_sensor(s, int'(Warning) - offset);
    wait_cycles(20);
    pulse_sensor(s, int'(Warning) - offset - 1);
    wait_cycles(20);
  end
  reg_expect(ADDR_CNT0, 32'd0);
  reg_expect(ADDR_CNT0 + 12'h4, 32'(NUM_SENSORS));
endtask

// TEST LIST
task automatic run_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reg_reset": test_reg_reset();
    "reg_access": test_reg_access();
    "reg_errors": test_reg_errors();
    "reg_irq": test_reg_irq();
    "apply": test_apply();
    "counters": test_counters();
    "min_hold": test_min_hold();
    "emergency_latency": test_emergency_latency();
    "warning_latency": test_warning_latency();
    "single_ops": test_single_ops();
    "budget_fraction": test_budget_fraction();
    "enable_mask": test_enable_mask();
    "barrier": test_barrier();
    "droop_release": test_droop_release();
    "idle_spell": test_idle_spell();
    "budget_zero": test_budget_zero();
    "fairness": test_fairness();
    "throughput": test_throughput();
    "all_faulty": test_all_faulty();
    "deep_droop": test_deep_droop();
    "stuck_high": test_stuck_high();
    "droop_pdn": test_droop_pdn();
    "reset_idle": test_reset_idle();
    "reset_traffic": test_reset_traffic();
    "reset_first_cycle": test_reset_first_cycle();
    "random_traffic": test_random_traffic();
    "clear_meets_event": test_clear_meets_event();
    "fault_clear_meets_set": test_fault_clear_meets_set();
    "min_hold_meets_lower": test_min_hold_meets_lower();
    "shift_above_max": test_shift_above_max();
    "min_code_after_reset": test_min_code_after_reset();
    "fail_safe_mask": test_fail_safe_mask();
    "warning_offsets": test_warning_offsets();
    default: found = 1'b0;
  endcase
endtask
