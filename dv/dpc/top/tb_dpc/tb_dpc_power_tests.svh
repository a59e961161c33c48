// Tests of the power path: energy, averages, limit loops, closed loop in the die model, P-state sequences.
`define HM_DPC_POWER_TESTS

// SETTINGS OF THE POWER TESTS
localparam int unsigned PowerWeights[NUM_CLASSES] = '{48, 64, 80, 96};
localparam int unsigned PowerStatic = 1024;
localparam real CodeVolts = 0.25e-3;
localparam real ScaleVolts = 0.75;  // rail voltage of an energy scale of 1.0

// Table: 0.600 to 0.900 V, ratios 24 to 48, scale 256 (V / 0.75 V)^2
localparam int unsigned TableCode[NUM_PSTATES] = '{2400, 2500, 2600, 2700, 3000, 3200, 3400, 3600};
localparam int unsigned TableRatio[NUM_PSTATES] = '{24, 26, 28, 30, 36, 40, 44, 48};
localparam int unsigned TableScale[NUM_PSTATES] = '{164, 178, 192, 207, 256, 291, 329, 369};

// The regulator model slews 0.625 mV/us times 2^slew. At slew code 7 one
// code takes 1.5625 cycles, so 2 settle cycles per code cover it.
localparam int unsigned PowerSlew = 7;
localparam int unsigned PowerSettle = 2;
localparam realtime PowerLockTime = 150.5ns;  // 75 cycles, away from the clock edges

// Full activity (32 operations a cycle, mean weight 72) at scale 1.0
localparam int unsigned FullEnergy = 256 * (PowerStatic + 32 * 72);

// RULE 5 FROM THE PINS AND THE DIE MODEL
// The table in force as software wrote and applied it, the highest ratio the
// PLL may run at from ratio_o, ratio_valid_o and pll_lock_i, and the rail
// voltage of the regulator model. Independent of the reference model, and
// kept through a reset of the block, as the PLL and the regulator are.
int unsigned     vf_code_shadow [NUM_PSTATES];
int unsigned     vf_ratio_shadow[NUM_PSTATES];
int unsigned     vf_code        [NUM_PSTATES];
int unsigned     vf_ratio       [NUM_PSTATES];
int unsigned     ratio_high;
int unsigned     ratio_sent;
bit              lock_fell;
longint unsigned vf_checked;
int unsigned     vf_errors;

initial begin
  foreach (vf_code[p]) begin
    vf_code_shadow[p] = 0;
    vf_ratio_shadow[p] = 0;
    vf_code[p] = 0;
    vf_ratio[p] = 0;
  end
  ratio_high = 0;
  ratio_sent = 0;
  lock_fell = 1'b0;
  vf_checked = 0;
  vf_errors = 0;
end

// Largest table ratio whose voltage is at or below the rail
function automatic int unsigned allowed_ratio(input real volts);
  int unsigned best;
  best = 0;
  for (int p = 0; p < NUM_PSTATES; p++)
    if (real'(vf_code[p]) * CodeVolts <= volts + 1.0e-7 && vf_ratio[p] > best) best = vf_ratio[p];
  return best;
endfunction

always @(negedge clk) begin
  if (powered_up) begin
    vf_checked++;
    if (ratio_high > allowed_ratio(v_reg)) begin
      vf_errors++;
      if (vf_errors <= 5)
        tb_error($sformatf("rule 5, cycle %0d: PLL may run at ratio %0d, rail %0.4f V allows %0d",
                           cycle_count, ratio_high, v_reg, allowed_ratio(v_reg)));
    end
  end
  // The pins are random until reset first falls, and those cycles are not counted
  if (!powered_up) begin
    ratio_high = 0;
    ratio_sent = 0;
    lock_fell = 1'b0;
  end else if (ratio_valid === 1'b1) begin
    ratio_sent = ratio;
    if (ratio > ratio_high) ratio_high = ratio;
    lock_fell = 1'b0;
  end else if (pll_lock !== 1'b1) begin
    lock_fell = 1'b1;
  end else if (lock_fell) begin
    ratio_high = ratio_sent;
    lock_fell = 1'b0;
  end
end

// POWER PIN EVENTS
// Targets taken and ratio pulses in the order the pins show them, one word
// each: "V3" is entry 3's code taken, "F3" a pulse with entry 3's ratio.
string pin_events[$];

function automatic string pin_word(input string kind, input int unsigned value,
                                   input int unsigned table_value[NUM_PSTATES]);
  for (int p = 0; p < NUM_PSTATES; p++) if (table_value[p] == value) return $sformatf("%s%0d", kind, p);
  return $sformatf("%s?%0d", kind, value);
endfunction

always @(negedge clk) begin
  if (powered_up && rst_n === 1'b1) begin
    if (ratio_valid === 1'b1) pin_events.push_back(pin_word("F", ratio, TableRatio));
    if (tgt_valid === 1'b1 && tgt_ready === 1'b1) pin_events.push_back(pin_word("V", tgt_code, TableCode));
  end
end

function automatic void clear_pin_events();
  pin_events = {};
endfunction

// Compares the events since the last check with a list such as "V3 F3", then
// starts a new list.
function automatic void expect_pin_events(input string expected, input string what);
  string seen;
  seen = "";
  foreach (pin_events[k]) seen = (k == 0) ? pin_events[k] : {seen, " ", pin_events[k]};
  if (seen != expected) tb_error($sformatf("%s: pins showed \"%s\", expected \"%s\"", what, seen, expected));
  pin_events = {};
endfunction

// DIE ENERGY METER
// Energy of every block as the die spends it: each operation and the static
// term weighed as the estimate does, times (V_rail / 0.75 V)^2 in its cycle.
// Blocks follow the block counter, which starts with the first cycle after
// reset.
bit              meter_meta;
bit              meter_sync;
int unsigned     meter_cycle;
longint unsigned meter_blocks;  // blocks closed since reset
real             meter_sum;
real             meter_block[$];  // energy of block k, from the last reset

always @(negedge clk) begin
  bit out_of_reset;
  real e;
  out_of_reset = meter_sync;
  meter_sync = meter_meta && rst_n;
  meter_meta = rst_n;
  if (!out_of_reset) begin
    meter_cycle = 0;
    meter_blocks = 0;
    meter_sum = 0.0;
    meter_block = {};
  end else begin
    if (meter_cycle == 0 && meter_blocks != 0) begin
      meter_block.push_back(meter_sum);
      meter_sum = 0.0;
    end
    if (meter_cycle == 0) meter_blocks++;
    e = real'(PowerStatic);
    for (int j = 0; j < NUM_ENGINES; j++) if (grant[j] === 1'b1) e += real'(PowerWeights[issue_class[j]]);
    meter_sum += e * (v_reg / ScaleVolts) * (v_reg / ScaleVolts);
    meter_cycle = (meter_cycle + 1) % BLOCK_CYCLES;
  end
end

// TRACE
// +power_trace_from=N +power_trace_to=M print the power pins and the P-state
// model of those cycles.
longint unsigned power_trace_from;
longint unsigned power_trace_to;

initial begin
  if (!$value$plusargs("power_trace_from=%d", power_trace_from)) power_trace_from = 0;
  if (!$value$plusargs("power_trace_to=%d", power_trace_to)) power_trace_to = 0;
end

always @(negedge clk) begin
  hm_dpc_power_model full;
  if (cycle_count >= power_trace_from && cycle_count < power_trace_to && $cast(full, model.power))
    $display("cycle %0d blk %0d | tgt %b%b %0d ratio %b %0d lock %b | model %s in %0d tgt %0d wait %0d settle %0d low %0d scale %0d budget %0d | rail %0.4f",
             cycle_count, model.block_cycle, tgt_valid, tgt_ready, tgt_code, ratio_valid, ratio, pll_lock,
             full.state.name(), full.in_force, full.target, full.wait_count, full.settle_left, full.low_code,
             full.scale, full.budget_q, v_reg);
end

// Block number of the reference model's counter, for the tests
function automatic longint unsigned block_number();
  return meter_blocks - 1;
endfunction

// POWER MODEL HANDLE
function automatic hm_dpc_power_model power_model();
  hm_dpc_power_model full;
  if (!$cast(full, model.power)) tb_error("the reference model runs without the full power path");
  return full;
endfunction

// REGISTER ACCESS
// The power tests reach the APB through one process that serves a queue of
// requests. Verilator copies a task into every caller, so the APB tasks are
// called from one place only, which keeps the testbench quick to compile.
// A request returns when reg_write or reg_read would have returned.
typedef struct {
  bit          write;
  logic [11:0] addr;
  logic [31:0] data;
} power_access_t;

power_access_t   power_requests[$];
logic [31:0]     power_read_data;
longint unsigned power_issued;
longint unsigned power_served;

initial begin
  power_access_t request;
  power_issued = 0;
  power_served = 0;
  forever begin
    wait (power_requests.size() != 0);
    request = power_requests.pop_front();
    if (request.write) reg_write(request.addr, request.data);
    else reg_read(request.addr, power_read_data);
    power_served++;
  end
end

task automatic power_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] read_data);
  longint unsigned ticket;
  power_issued++;
  ticket = power_issued;
  power_requests.push_back('{write, addr, data});
  wait (power_served == ticket);
  read_data = power_read_data;
endtask

task automatic pwrite(input logic [11:0] addr, input logic [31:0] data);
  logic [31:0] unused;
  power_access(1'b1, addr, data, unused);
endtask

task automatic pread(input logic [11:0] addr, output logic [31:0] data);
  power_access(1'b0, addr, '0, data);
endtask

task automatic pexpect(input logic [11:0] addr, input logic [31:0] expected, input logic [31:0] mask = '1);
  logic [31:0] data;
  pread(addr, data);
  if ((data & mask) !== (expected & mask))
    tb_error($sformatf("%s: expected 0x%08h, read 0x%08h (mask 0x%08h)", reg_name(addr), expected, data, mask));
endtask

// CONFIGURATION
task automatic set_energy(input int unsigned weight[NUM_CLASSES], input int unsigned static_energy,
                          input int unsigned fast_shift, input int unsigned medium_shift,
                          input int unsigned slow_shift);
  pwrite(ADDR_WEIGHT, (weight[3] << 24) | (weight[2] << 16) | (weight[1] << 8) | weight[0]);
  pwrite(ADDR_STATIC, static_energy);
  pwrite(ADDR_SHIFT, (slow_shift << SHIFT_SLOW_LSB) | (medium_shift << SHIFT_MEDIUM_LSB) |
            (fast_shift << SHIFT_FAST_LSB));
endtask

task automatic set_loop(input int unsigned w, input longint unsigned limit, input int unsigned kp,
                        input int unsigned ki);
  pwrite(ADDR_LIMIT0 + 12'(4 * w), 32'(limit));
  pwrite(ADDR_PI0 + 12'(4 * w), (ki << PI_KI_LSB) | (kp << PI_KP_LSB));
endtask

task automatic set_margins(input int unsigned windup, input int unsigned up);
  pwrite(ADDR_MARGIN, (up << MARGIN_UP_LSB) | (windup << MARGIN_WINDUP_LSB));
endtask

task automatic set_ctrl(input bit limit_en, input bit pstate_en, input bit droop_en = 1'b1);
  pwrite(ADDR_CTRL, {29'b0, pstate_en, limit_en, droop_en});
endtask

task automatic set_pstate_max(input int unsigned max_entry);
  pwrite(ADDR_PSTATE_CTRL, (PowerSlew << PSTATE_SLEW_LSB) | (max_entry << PSTATE_MAX_LSB));
endtask

task automatic set_policy(input int unsigned down, input int unsigned up,
                          input int unsigned settle = PowerSettle);
  pwrite(ADDR_PSTATE_POLICY, (settle << POLICY_SETTLE_LSB) | (up << POLICY_UP_LSB) | (down << POLICY_DOWN_LSB));
endtask

task automatic set_timeouts(input int unsigned ready_cycles, input int unsigned lock_cycles);
  pwrite(ADDR_PSTATE_TIMEOUT, (lock_cycles << TIMEOUT_LOCK_LSB) | (ready_cycles << TIMEOUT_READY_LSB));
endtask

task automatic set_table_entry(input int unsigned p, input int unsigned code, input int unsigned ratio_value,
                               input int unsigned scale_value);
  pwrite(ADDR_PSTATE_TABLE0 + 12'(4 * p),
            (scale_value << ENTRY_SCALE_LSB) | (ratio_value << ENTRY_RATIO_LSB) | (code << ENTRY_VCODE_LSB));
  vf_code_shadow[p] = code;
  vf_ratio_shadow[p] = ratio_value;
endtask

task automatic set_power_table();
  for (int p = 0; p < NUM_PSTATES; p++) set_table_entry(p, TableCode[p], TableRatio[p], TableScale[p]);
endtask

// Apply, and the table the rule 5 check uses
task automatic power_apply();
  pwrite(ADDR_APPLY, 32'h1);
  do wait_cycles(1); while (model.regs.apply_pending);
  vf_code = vf_code_shadow;
  vf_ratio = vf_ratio_shadow;
endtask

// Every telemetry word of the power path, compared by the scoreboard
task automatic read_power_telemetry();
  logic [31:0] data;
  pread(ADDR_STATUS, data);
  for (int w = 0; w < NUM_WINDOWS; w++) pread(ADDR_AVERAGE0 + 12'(4 * w), data);
  pread(ADDR_BLOCK_ENERGY, data);
  pread(ADDR_PI_OUT01, data);
  pread(ADDR_PI_OUT2, data);
  pread(ADDR_THROTTLE, data);
  pread(ADDR_PSTATE, data);
  pread(ADDR_POWER_BUDGET, data);
  for (int i = CNT_PSTATE_UP; i <= CNT_TIMEOUT; i++) pread(ADDR_CNT0 + 12'(4 * i), data);
endtask

task automatic read_field(input logic [11:0] addr, input int unsigned lsb, input int unsigned width,
                          output int unsigned value);
  logic [31:0] data;
  pread(addr, data);
  value = (data >> lsb) & ((1 << width) - 1);
endtask

// Common start: die at 0.75 V, PLL lock off the clock edges, ramp open,
// weights and static term, the P-state table and its policy, all applied.
// Until the entry sequence has run, the energy scale is the largest of the
// table, so a test with the P-state unit off keeps the reset table (every
// scale 1.0).
task automatic power_start(input int unsigned fast_shift = 2, input int unsigned medium_shift = 4,
                           input int unsigned slow_shift = 5, input bit with_table = 1'b1);
  pll.set_lock(PowerLockTime, 1'b0);
  pdn.set_ready(3, 1'b0);
  start();
  pwrite(ADDR_RAMP, (BUDGET_MAX << RAMP_HEADROOM_LSB) | (BUDGET_MAX << RAMP_STEP_LSB));
  pwrite(ADDR_RAMP_FALL, 32'hFFFF);
  set_energy(PowerWeights, PowerStatic, fast_shift, medium_shift, slow_shift);
  if (with_table) set_power_table();
  set_policy(1, 1);
  set_timeouts(4000, 4000);
  set_pstate_max(0);
  all_class_random();
  power_apply();
endtask

// Waits until the entry in force is the one given and no transition runs,
// reading PSTATE every 64 cycles.
task automatic wait_pstate(input int unsigned entry, input int unsigned max_cycles = 60000);
  logic [31:0] data;
  longint unsigned start_cycle;
  start_cycle = cycle_count;
  forever begin
    pread(ADDR_PSTATE, data);
    if (data[PSTATE_IN_FORCE_LSB+:PSTATE_BITS] == entry && !data[PSTATE_BUSY_BIT] && data[PSTATE_ENTRY_DONE_BIT])
      break;
    if (cycle_count - start_cycle > max_cycles) begin
      tb_error($sformatf("P-state %0d not reached in %0d cycles (PSTATE 0x%08h)", entry, max_cycles, data));
      break;
    end
    wait_cycles(64);
  end
endtask

// Enables the P-state unit, waits for the entry sequence, then steps up with
// light traffic until entry top is in force.
task automatic pstate_bring_up(input int unsigned top);
  all_random(40);
  set_ctrl(1'b0, 1'b1);
  wait_pstate(0);
  set_pstate_max(top);
  if (top != 0) wait_pstate(top);
endtask

// Rail and PLL at an entry, from the die models alone
task automatic expect_rail(input int unsigned entry);
  if (v_reg < real'(TableCode[entry]) * CodeVolts - 1.0e-6 || v_reg > real'(TableCode[entry]) * CodeVolts + 1.0e-6)
    tb_error($sformatf("rail at %0.4f V, entry %0d is %0.4f V", v_reg, entry, real'(TableCode[entry]) * CodeVolts));
endtask

task automatic expect_pll(input int unsigned entry);
  if (pll.ratio_in_force != TableRatio[entry])
    tb_error($sformatf("PLL at ratio %0d, entry %0d has %0d", pll.ratio_in_force, entry, TableRatio[entry]));
endtask

task automatic expect_operating_point(input int unsigned entry);
  expect_rail(entry);
  expect_pll(entry);
endtask

task automatic wait_pin_ratio_pulse(input int unsigned max_cycles);
  for (int k = 0; k < int'(max_cycles) && ratio_valid !== 1'b1; k++) wait_cycles(1);
  if (ratio_valid !== 1'b1) tb_error("no ratio pulse");
endtask

task automatic wait_target_taken(input int unsigned max_cycles);
  for (int k = 0; k < int'(max_cycles) && !(tgt_valid === 1'b1 && tgt_ready === 1'b1); k++) wait_cycles(1);
  if (!(tgt_valid === 1'b1 && tgt_ready === 1'b1)) tb_error("no voltage target taken");
  wait_cycles(1);
endtask

// PSTATE with the error bit and the entry done, busy clear
function automatic logic [31:0] pstate_error_word(input int unsigned entry, input int unsigned scale_value);
  return (32'(scale_value) << PSTATE_SCALE_LSB) | (32'h1 << PSTATE_ENTRY_DONE_BIT) | (32'h1 << PSTATE_ERROR_BIT) |
      (32'(entry) << PSTATE_TARGET_LSB) | 32'(entry);
endfunction

localparam logic [31:0] PstateMask = 32'h03FF_07F7;

task automatic clear_pstate_error(input int unsigned max_entry);
  pwrite(ADDR_PSTATE_CTRL, (32'h1 << PSTATE_ERROR_CLEAR_BIT) | (PowerSlew << PSTATE_SLEW_LSB) | max_entry);
endtask

task automatic expect_count(input int unsigned counter, input int unsigned value);
  pexpect(ADDR_CNT0 + 12'(4 * counter), value);
endtask

// With the limit off the software maximum is the budget. A budget of a
// sixteenth under a full backlog throttles every block, and the full budget
// under light traffic gives headroom in every block.
task automatic power_throttle(input bit throttled);
  if (throttled) begin
    all_backlog(4);
    pwrite(ADDR_BUDGET_MAX, BUDGET_MAX / 16);
  end else begin
    all_random(40);
    pwrite(ADDR_BUDGET_MAX, BUDGET_MAX);
  end
  power_apply();
endtask

// +power_verbose prints the closed-loop tests block by block
task automatic print_block(input int b, input int unsigned average, input int unsigned limit);
  hm_dpc_power_model full;
  full = power_model();
  $display("block %0d: average %0d (%0.2f %%), energy %0d, outputs %0d %0d %0d, budget %0d, requested %0d",
           b, average, 100.0 * (real'(average) - real'(limit)) / real'(limit), full.energy_q, full.u_q[0],
           full.u_q[1], full.u_q[2], full.budget_q, full.requested_q);
endtask

task automatic metric(input string name, input real value);
  $display("TB_METRIC: %s %0.4f", name, value);
endtask

task automatic power_summary();
  hm_dpc_power_model full;
  full = power_model();
  $display("rule 5: %0d cycles checked, %0d errors", vf_checked, vf_errors);
  $display("PI loops: %0d updates within the double-precision bound, %0d with another anti-windup decision, worst %0.3f of the bound",
           full.pi_double.compared, full.pi_double.skipped, full.pi_double.worst_low);
  $display("P-state: %0d steps up, %0d steps down, %0d turned back", full.steps_up, full.steps_down,
           full.turned_back);
endtask

// ENERGY AND AVERAGES
// Weights, static term, shifts (0 and 24 among them) and energy scales at
// random, with every workload, telemetry read in every block at a random
// cycle. The scale is the largest table scale until the entry sequence.
task automatic test_power_energy();
  int unsigned weight[NUM_CLASSES];
  int unsigned shift[NUM_WINDOWS];
  int unsigned scale_value;
  power_start();
  for (int phase = 0; phase < 12; phase++) begin
    foreach (weight[k]) weight[k] = (phase == 0) ? 255 : $urandom % 256;
    foreach (shift[w]) shift[w] = (phase == 0) ? 0 : (phase == 1) ? 24 + $urandom % 8 : $urandom % 12;
    scale_value = (phase == 0) ? 1023 : (phase % 3 == 0) ? 1 + $urandom % 1023 : 128 + $urandom % 300;
    set_energy(weight, (phase == 0) ? 4095 : $urandom % 4096, shift[0], shift[1], shift[2]);
    set_table_entry($urandom % NUM_PSTATES, 2400, 24, scale_value);
    case (phase % 4)
      0: all_backlog(4);
      1: all_random(200 + $urandom % 800);
      2: begin
        all_idle();
        for (int e = 0; e < NUM_ENGINES; e += 3) engines.set_backlog(e, 2);
      end
      default: all_random($urandom % 200);
    endcase
    if (phase % 2 == 1) all_class_random();
    else for (int e = 0; e < NUM_ENGINES; e++) engines.set_class(e, $urandom % 4);
    if (phase % 5 == 4) pwrite(ADDR_APPLY, 32'h1);
    else power_apply();
    repeat (6) begin
      wait_block_cycle($urandom % 40);
      read_power_telemetry();
    end
  end
  power_summary();
endtask

// LIMIT LOOPS
// Limits around the energy of the workload, gains at random (0 and the
// largest among them), margins, software maximum and enable changes, with the
// telemetry read in every block. The double-precision check runs on every
// update.
task automatic test_power_limit();
  int unsigned energy;
  power_start(1, 3, 4, 1'b0);
  set_ctrl(1'b1, 1'b0);
  for (int phase = 0; phase < 16; phase++) begin
    energy = FullEnergy * (40 + $urandom % 70) / 100;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      int unsigned kp;
      int unsigned ki;
      kp = (phase == 3) ? 65535 : ($urandom % 4 == 0) ? 0 : $urandom % 12000;
      ki = (phase == 3) ? 65535 : ($urandom % 4 == 0) ? 0 : $urandom % 3000;
      set_loop(w, (phase == 5) ? 0 : energy + $urandom % (FullEnergy / 4), kp, ki);
    end
    set_margins(($urandom % 2) ? 0 : $urandom % 200, $urandom % 100);
    pwrite(ADDR_BUDGET_MAX, ($urandom % 4 == 0) ? $urandom % BUDGET_MAX : BUDGET_MAX);
    case (phase % 3)
      0: all_backlog(4);
      1: all_random(300 + $urandom % 700);
      default: begin
        all_idle();
        for (int e = 0; e < NUM_ENGINES; e += 1 + $urandom % 3) engines.set_backlog(e, 3);
      end
    endcase
    power_apply();
    if (phase % 6 == 5) begin
      set_ctrl(1'b0, 1'b0);
      wait_cycles(600 + $urandom % 300);
      set_ctrl(1'b1, 1'b0);
    end
    repeat (10) begin
      wait_block_cycle($urandom % 60);
      read_power_telemetry();
    end
  end
  power_summary();
endtask

// CLOSED LOOP, SLOW WINDOW
// Every engine backlogged asks for 130 % of the slow-window limit from the
// first block after reset, where every average starts at 0. The slow average
// is read in every block. Its time constant is 2^5 blocks, 32 times shorter
// than the reset value of 2^10.
localparam int unsigned SlowShift = 5;
localparam int unsigned SlowKp = 7281;
localparam int unsigned SlowKi = 227;

task automatic test_power_slow_loop();
  int unsigned     limit;
  int unsigned     average;
  int unsigned     tau;
  int unsigned     blocks;
  longint unsigned first_block;
  longint unsigned last_outside;
  real             worst_after;
  real             peak;
  real             error;

  tau = 1 << SlowShift;
  blocks = 16 * tau;
  limit = FullEnergy * 10 / 13;
  power_start(2, 4, SlowShift, 1'b0);
  set_loop(WIN_FAST, FullEnergy * 6 / 5, 2730, 341);
  set_loop(WIN_MEDIUM, FullEnergy * 11 / 10, 3640, 227);
  set_loop(WIN_SLOW, limit, SlowKp, SlowKi);
  set_margins(64, 0);
  power_apply();

  // Idle die so far, the averages at the static energy
  wait_block_cycle(0);
  all_backlog(8);
  set_ctrl(1'b1, 1'b0);
  first_block = block_number() + 1;
  last_outside = first_block;
  peak = 0.0;
  for (int b = 0; b < int'(blocks); b++) begin
    wait_block_cycle(16);
    read_field(ADDR_AVERAGE0 + 12'(4 * WIN_SLOW), 0, ENERGY_BITS, average);
    error = (real'(average) - real'(limit)) / real'(limit);
    if ($test$plusargs("power_verbose")) print_block(b, average, limit);
    if (error > peak) peak = error;
    if (error > 0.02 || error < -0.02) last_outside = block_number();
    if (b % 16 == 0) read_power_telemetry();
  end

  // The average read in block k holds the energy up to block k-1
  worst_after = real'(last_outside - first_block) / real'(tau);
  metric("slow_settle_tau", worst_after);
  metric("slow_peak_percent", 100.0 * peak);
  metric("slow_final_error_percent", 100.0 * error);
  metric("slow_shift", real'(SlowShift));
  if (worst_after > 10.0)
    tb_error($sformatf("slow average outside 2 %% of its limit until %0.2f time constants", worst_after));
  if (error > 0.02 || error < -0.02) tb_error("slow average outside 2 % of its limit at the end");
  power_summary();
endtask

// CLOSED LOOP, FAST WINDOW
// A quarter of the engines run until the averages settle, then every engine
// asks for 130 % of the fast-window limit. The fast shift is the reset
// value, 2 (4 blocks), unscaled.
localparam int unsigned FastShift = 2;
localparam int unsigned FastKp = 2730;
localparam int unsigned FastKi = 341;

task automatic test_power_fast_step();
  int unsigned     limit;
  int unsigned     average;
  int unsigned     tau;
  int unsigned     run;
  int unsigned     longest;
  int unsigned     total;
  int unsigned     settled;
  real             peak;
  real             error;

  tau = 1 << FastShift;
  limit = FullEnergy * 10 / 13;
  power_start(FastShift, 4, 6, 1'b0);
  set_loop(WIN_FAST, limit, FastKp, FastKi);
  set_loop(WIN_MEDIUM, FullEnergy * 11 / 10, 3640, 227);
  set_loop(WIN_SLOW, FullEnergy * 6 / 5, 7281, 113);
  set_margins(64, 0);
  power_apply();
  set_ctrl(1'b1, 1'b0);
  all_idle();
  for (int e = 0; e < NUM_ENGINES; e += 4) engines.set_backlog(e, 8);
  repeat (40) begin
    wait_block_cycle(16);
    read_power_telemetry();
  end

  // Step at a block start
  wait_block_cycle(0);
  all_backlog(8);
  run = 0;
  longest = 0;
  total = 0;
  settled = 0;
  peak = 0.0;
  for (int b = 1; b <= int'(30 * tau); b++) begin
    wait_block_cycle(16);
    read_field(ADDR_AVERAGE0 + 12'(4 * WIN_FAST), 0, ENERGY_BITS, average);
    error = (real'(average) - real'(limit)) / real'(limit);
    if ($test$plusargs("power_verbose")) print_block(b, average, limit);
    if (error > peak) peak = error;
    if (error > 0.05) begin
      run++;
      total++;
      if (run > longest) longest = run;
    end else begin
      run = 0;
    end
    if (error > 0.02 || error < -0.02) settled = b;
    if (b % 8 == 0) read_power_telemetry();
  end
  metric("fast_over5_tau", real'(longest) / real'(tau));
  metric("fast_over5_blocks_total", real'(total));
  metric("fast_peak_percent", 100.0 * peak);
  metric("fast_settle_tau", real'(settled) / real'(tau));
  if (longest > 4 * tau)
    tb_error($sformatf("fast average more than 5 %% over its limit for %0d blocks, %0d allowed", longest, 4 * tau));
  power_summary();
endtask

// P-STATE WALK
// Light traffic with the limit off steps up through every entry, then a
// software maximum of the budget below the demand steps down through every
// one. Rule 5 is checked in every cycle.
task automatic test_pstate_walk();
  power_start();
  pwrite(ADDR_IRQ_EN, 32'h30);
  pstate_bring_up(0);
  expect_operating_point(0);
  for (int p = 1; p < NUM_PSTATES; p++) begin
    set_pstate_max(p);
    wait_pstate(p);
    expect_operating_point(p);
    read_power_telemetry();
  end

  // Two throttled blocks a step, so that every entry stays in force for a block
  all_backlog(4);
  pwrite(ADDR_BUDGET_MAX, BUDGET_MAX / 16);
  set_policy(2, 1);
  power_apply();
  for (int p = NUM_PSTATES - 2; p >= 0; p--) begin
    wait_pstate(p);
    expect_operating_point(p);
    read_power_telemetry();
  end
  pexpect(ADDR_CNT0 + 12'(4 * CNT_PSTATE_UP), NUM_PSTATES - 1);
  pexpect(ADDR_CNT0 + 12'(4 * CNT_PSTATE_DOWN), NUM_PSTATES - 1);
  pexpect(ADDR_CNT0 + 12'(4 * CNT_TIMEOUT), 0);
  pwrite(ADDR_CNT_CLEAR, 32'h70);
  read_power_telemetry();
  power_summary();
endtask

// EMERGENCY DROOP DURING A STEP DOWN
// Deep codes on every sensor while the ratio is lowered, while lock is
// awaited, while the target is pending and while the rail settles.
task automatic droop_pulse(input int unsigned cycles);
  force_all_sensors(5);
  wait_cycles(cycles);
  force_all_sensors(SafeCode);
endtask

task automatic test_pstate_droop_down();
  power_start();
  pwrite(ADDR_DROOP_THRESH, (60 << THRESH_WARNING_RELEASE_LSB) | (50 << THRESH_EMERGENCY_RELEASE_LSB) |
         (45 << THRESH_WARNING_LSB) | (30 << THRESH_EMERGENCY_LSB));
  pwrite(ADDR_DROOP_TIME, (4 << TIME_CAP_RELEASE_LSB) | (8 << TIME_CAP_HOLD_LSB) | (4 << TIME_STRETCH_RELEASE_LSB) |
         (8 << TIME_STRETCH_HOLD_LSB));
  pwrite(ADDR_IRQ_EN, 32'h33);
  pstate_bring_up(5);
  all_backlog(4);

  set_pstate_max(4);
  wait_pin_ratio_pulse(20);
  droop_pulse(1);
  wait_cycles(20);
  droop_pulse(40);
  wait_target_taken(400);
  droop_pulse(30);
  wait_cycles(100);
  droop_pulse(60);
  wait_pstate(4);
  expect_operating_point(4);

  // Droop held across the whole step
  set_pstate_max(3);
  force_all_sensors(5);
  wait_target_taken(600);
  wait_cycles(300);
  force_all_sensors(SafeCode);
  wait_pstate(3);
  expect_operating_point(3);
  read_power_telemetry();
  power_summary();
endtask

// SOFTWARE LOWERS THE MAXIMUM DURING A STEP UP
// While the target waits for ready, while the rail settles, in the last
// settle cycle, and after the new ratio was sent.
task automatic test_pstate_max_up();
  power_start();
  pwrite(ADDR_IRQ_EN, 32'h30);
  pstate_bring_up(2);

  // Target pending: turned back once it is taken
  pdn.set_ready(40, 1'b0);
  set_pstate_max(5);
  for (int k = 0; k < 600 && tgt_valid !== 1'b1; k++) wait_cycles(1);
  wait_cycles(10);
  set_pstate_max(2);
  pdn.set_ready(3, 1'b0);
  wait_cycles(100);
  wait_pstate(2);
  expect_operating_point(2);
  read_power_telemetry();

  // Rail settling: turned back
  set_pstate_max(5);
  wait_target_taken(600);
  wait_cycles(60);
  set_pstate_max(2);
  wait_cycles(20);
  wait_pstate(2);
  expect_operating_point(2);

  // Last settle cycle (3 to 2 is 100 codes, 201 settle cycles)
  set_pstate_max(3);
  wait_target_taken(600);
  wait_cycles(199);
  set_pstate_max(2);
  wait_cycles(20);
  wait_pstate(2);
  expect_operating_point(2);

  // Ratio sent: the step completes and two steps down follow
  set_pstate_max(3);
  wait_pin_ratio_pulse(1200);
  wait_cycles(2);
  set_pstate_max(1);
  wait_cycles(50);
  wait_pstate(1);
  expect_operating_point(1);

  // Maximum lowered by three below the entry in force
  set_pstate_max(4);
  wait_pstate(4);
  set_pstate_max(1);
  wait_pstate(1);
  expect_operating_point(1);
  read_power_telemetry();
  power_summary();
endtask

// NO READY IN A STEP UP, AND IN A STEP DOWN
task automatic test_pstate_ready_timeout();
  logic [31:0] data;
  power_start();
  set_timeouts(300, 4000);
  pwrite(ADDR_IRQ_EN, 32'h30);
  power_apply();
  pstate_bring_up(1);

  // Step up with the regulator silent
  pdn.set_ready(3, 1'b1);
  set_pstate_max(2);
  wait_cycles(700);
  pexpect(ADDR_STATUS, 32'h60, 32'h70);
  pexpect(ADDR_PSTATE, pstate_error_word(1, TableScale[2]), PstateMask);
  expect_operating_point(1);
  if (tgt_valid !== 1'b1) tb_error("target withdrawn after a ready timeout");

  // Clear while the target is pending, then ready
  clear_pstate_error(2);
  wait_cycles(20);
  pexpect(ADDR_STATUS, 32'h60, 32'h70);
  pdn.set_ready(3, 1'b0);
  wait_cycles(20);
  pexpect(ADDR_STATUS, 32'h40, 32'h70);
  pwrite(ADDR_IRQ_STS, 32'h30);

  // The next step up waits the whole settle time from the old voltage
  wait_pstate(2, 8000);
  expect_operating_point(2);
  read_power_telemetry();

  // Step down with the regulator silent: the ratio is already low, entry 2
  // stays in force and entry 1's code stays pending
  pdn.set_ready(3, 1'b1);
  set_pstate_max(1);
  wait_cycles(800);
  pexpect(ADDR_STATUS, 32'h60, 32'h70);
  pexpect(ADDR_PSTATE, pstate_error_word(2, TableScale[2]), PstateMask);
  expect_pll(1);
  expect_rail(2);
  if (tgt_valid !== 1'b1 || tgt_code !== VCODE_BITS'(TableCode[1]))
    tb_error("entry 1's code not held after a ready timeout");

  // The late target lowers the rail under entry 2. The clear then lets the
  // maximum step down again at once, ratio first and with no settle time.
  pdn.set_ready(3, 1'b0);
  wait_cycles(300);
  expect_rail(1);
  clear_pin_events();
  clear_pstate_error(1);
  wait_cycles(10);
  pexpect(ADDR_STATUS, 32'h50, 32'h70);
  wait_pstate(1);
  expect_pin_events("F1 V1", "step down after the clear");
  expect_operating_point(1);
  expect_count(CNT_TIMEOUT, 2);
  expect_count(CNT_PSTATE_DOWN, 1);
  pread(ADDR_IRQ_STS, data);
  read_power_telemetry();
  power_summary();
endtask

// NO LOCK IN THE ENTRY SEQUENCE, IN A STEP DOWN AND IN A STEP UP
task automatic test_pstate_lock_timeout();
  power_start();
  set_timeouts(4000, 300);
  pwrite(ADDR_IRQ_EN, 32'h30);
  power_apply();

  // Entry sequence: no lock at entry 0's ratio, then a clear restarts it
  pll.set_lock(PowerLockTime, 1'b1);
  set_ctrl(1'b0, 1'b1);
  wait_cycles(400);
  pexpect(ADDR_STATUS, 32'h20, 32'h70);
  pll.set_lock(PowerLockTime, 1'b0);
  clear_pstate_error(0);
  wait_pstate(0);
  pstate_bring_up(3);

  // Step down: the PLL never locks at the lower ratio, the voltage and the
  // entry in force stay
  pll.set_lock(PowerLockTime, 1'b1);
  clear_pin_events();
  set_pstate_max(2);
  wait_cycles(500);
  pexpect(ADDR_STATUS, 32'h60, 32'h70);
  pexpect(ADDR_PSTATE, pstate_error_word(3, TableScale[3]), PstateMask);
  expect_pin_events("F2", "step down with no lock");
  expect_rail(3);

  // The clear lets the maximum step down again at once
  pll.set_lock(PowerLockTime, 1'b0);
  clear_pstate_error(2);
  wait_cycles(10);
  pexpect(ADDR_STATUS, 32'h50, 32'h70);
  wait_pstate(2);
  expect_pin_events("F2 V2", "step down after the clear");
  expect_operating_point(2);

  // Step up: the PLL never locks at the higher ratio, the old one is sent
  // again. The maximum goes back to 2 before the clear, so no step follows.
  set_pstate_max(3);
  wait_target_taken(600);
  pll.set_lock(PowerLockTime, 1'b1);
  wait_cycles(900);
  pexpect(ADDR_STATUS, 32'h60, 32'h70);
  pexpect(ADDR_PSTATE, pstate_error_word(2, TableScale[3]), PstateMask);
  expect_pin_events("V3 F3 F2", "step up with no lock");
  expect_rail(3);
  pll.set_lock(PowerLockTime, 1'b0);
  clear_pstate_error(2);
  wait_cycles(600);
  pexpect(ADDR_STATUS, 32'h40, 32'h70);
  expect_pin_events("", "after the clear at the maximum");
  expect_count(CNT_TIMEOUT, 3);
  read_power_telemetry();
  power_summary();
endtask

// TIMEOUTS IN A POLICY STEP DOWN AND THE POLICY STEP AFTER THE CLEAR
// The entry in force stays the one the step started from. A step up that
// follows an unconfirmed lower ratio is not turned back by a lowered maximum.
task automatic test_pstate_down_timeout();
  power_start();
  set_timeouts(300, 300);
  pwrite(ADDR_IRQ_EN, 32'h30);
  power_apply();
  pstate_bring_up(3);
  pwrite(ADDR_CNT_CLEAR, 32'h70);

  // Throttled from entry 3, no lock at entry 2's ratio
  pll.set_lock(PowerLockTime, 1'b1);
  clear_pin_events();
  power_throttle(1'b1);
  wait_pin_ratio_pulse(1200);
  set_pstate_max(4);
  wait_cycles(400);
  pexpect(ADDR_STATUS, 32'h60, 32'h70);
  pexpect(ADDR_PSTATE, pstate_error_word(3, TableScale[3]), PstateMask);
  expect_pin_events("F2", "policy step down with no lock");
  expect_pll(2);
  expect_rail(3);

  // Headroom in the blocks before the clear, so the next policy step goes up
  // from entry 3. The maximum lowered while the rail rises does not turn it
  // back, and it steps down again once the step is done.
  pll.set_lock(PowerLockTime, 1'b0);
  power_throttle(1'b0);
  wait_cycles(3 * BLOCK_CYCLES);
  pexpect(ADDR_STATUS, 32'h60, 32'h70);
  clear_pstate_error(4);
  wait_target_taken(1200);
  expect_pin_events("V4", "policy step up after the clear");
  wait_cycles(100);
  set_pstate_max(3);
  wait_pstate(3);
  expect_pin_events("F4 F3 V3", "step up with an unconfirmed ratio and the maximum lowered");
  expect_operating_point(3);
  expect_count(CNT_PSTATE_UP, 1);
  expect_count(CNT_PSTATE_DOWN, 1);
  expect_count(CNT_TIMEOUT, 1);
  read_power_telemetry();

  // Throttled from entry 3 with the regulator silent: entry 2's ratio locks,
  // its code stays pending and entry 3 stays in force
  pdn.set_ready(3, 1'b1);
  power_throttle(1'b1);
  wait_pin_ratio_pulse(1200);
  wait_cycles(500);
  pexpect(ADDR_STATUS, 32'h60, 32'h70);
  pexpect(ADDR_PSTATE, pstate_error_word(3, TableScale[3]), PstateMask);
  expect_pin_events("F2", "policy step down with no ready");
  if (tgt_valid !== 1'b1 || tgt_code !== VCODE_BITS'(TableCode[2]))
    tb_error("entry 2's code not held after a ready timeout");
  expect_pll(2);

  // The late target lowers the rail under entry 3. After the clear the next
  // throttled block steps down again with entry 2's ratio and no settle time.
  pdn.set_ready(3, 1'b0);
  wait_cycles(600);
  expect_pin_events("V2", "target taken in the error state");
  expect_rail(2);
  pexpect(ADDR_PSTATE, pstate_error_word(3, TableScale[3]), PstateMask);
  clear_pstate_error(3);
  wait_pstate(2);
  expect_pin_events("F2 V2", "policy step down after the clear");
  expect_operating_point(2);
  expect_count(CNT_PSTATE_DOWN, 2);
  expect_count(CNT_TIMEOUT, 2);
  read_power_telemetry();
  power_summary();
endtask

// SOFTWARE LOWERS THE MAXIMUM DURING A STEP UP, WITH AND WITHOUT A CONFIRMED LOCK
task automatic test_pstate_max_up_lock();
  power_start();
  set_timeouts(4000, 300);
  pwrite(ADDR_IRQ_EN, 32'h30);
  power_apply();
  pstate_bring_up(2);
  pwrite(ADDR_CNT_CLEAR, 32'h70);

  // Lock confirmed: turned back while the rail rises, no ratio sent
  clear_pin_events();
  set_pstate_max(3);
  wait_target_taken(600);
  wait_cycles(60);
  set_pstate_max(2);
  wait_pstate(2);
  expect_pin_events("V3 V2", "step up turned back");
  expect_operating_point(2);
  pexpect(ADDR_PSTATE, (32'(TableScale[2]) << PSTATE_SCALE_LSB) | (32'h1 << PSTATE_ENTRY_DONE_BIT) | 32'h22,
          PstateMask);
  expect_count(CNT_PSTATE_UP, 0);
  expect_count(CNT_PSTATE_DOWN, 0);

  // No lock at entry 3's ratio: entry 2's ratio is sent again, unconfirmed,
  // while the PLL may still run at entry 3's
  set_pstate_max(3);
  wait_target_taken(600);
  pll.set_lock(PowerLockTime, 1'b1);
  wait_cycles(700);
  pexpect(ADDR_STATUS, 32'h60, 32'h70);
  pexpect(ADDR_PSTATE, pstate_error_word(2, TableScale[3]), PstateMask);
  expect_pin_events("V3 F3 F2", "step up with no lock");
  expect_rail(3);

  // The step up after the clear starts with no confirmed lock, so the
  // maximum lowered while its target is pending does not turn it back.
  // Turning back would lower the rail under entry 3's ratio.
  pll.set_lock(PowerLockTime, 1'b0);
  pdn.set_ready(60, 1'b0);
  clear_pstate_error(3);
  for (int k = 0; k < 1200 && tgt_valid !== 1'b1; k++) wait_cycles(1);
  wait_cycles(10);
  set_pstate_max(2);
  pdn.set_ready(3, 1'b0);
  wait_pstate(2);
  expect_pin_events("V3 F3 F2 V2", "step up with no confirmed lock and the maximum lowered");
  expect_operating_point(2);
  expect_count(CNT_PSTATE_UP, 1);
  expect_count(CNT_PSTATE_DOWN, 1);
  expect_count(CNT_TIMEOUT, 1);
  read_power_telemetry();
  power_summary();
endtask

// RESET IN THE MIDDLE OF A TRANSITION
// The block alone is reset, so the die models keep the rail and the ratio.
task automatic restart_pstate(input int unsigned top);
  power_start();
  pstate_bring_up(top);
endtask

task automatic test_pstate_reset_mid();
  restart_pstate(2);

  // Rail rising, old ratio
  set_pstate_max(5);
  wait_target_taken(600);
  wait_cycles(100);
  do_reset(3);
  restart_pstate(3);
  expect_operating_point(3);

  // Ratio lowered, lock pending
  set_pstate_max(2);
  wait_pin_ratio_pulse(100);
  wait_cycles(20);
  do_reset(2);
  restart_pstate(4);

  // New ratio sent on a step up
  set_pstate_max(5);
  wait_pin_ratio_pulse(2000);
  wait_cycles(3);
  do_reset(1);
  restart_pstate(1);

  // Target pending on a step down
  pdn.set_ready(50, 1'b0);
  set_pstate_max(0);
  for (int k = 0; k < 400 && tgt_valid !== 1'b1; k++) wait_cycles(1);
  wait_cycles(10);
  do_reset(2);
  restart_pstate(2);

  // Entry sequence itself
  do_reset(2);
  power_start();
  set_ctrl(1'b0, 1'b1);
  wait_pin_ratio_pulse(20);
  wait_cycles(200);
  do_reset(2);
  restart_pstate(1);
  expect_operating_point(1);
  read_power_telemetry();
  power_summary();
endtask

// RESET AT THE HIGHEST ENTRY
task automatic test_pstate_reset_top();
  restart_pstate(NUM_PSTATES - 1);
  all_backlog(4);
  wait_cycles(500);
  do_reset(4);
  power_start();
  all_backlog(4);
  set_ctrl(1'b0, 1'b1);
  wait_pstate(0);
  expect_operating_point(0);
  set_pstate_max(5);
  all_random(40);
  wait_pstate(5);
  do_reset(1);
  power_start();
  set_ctrl(1'b0, 1'b1);
  wait_pstate(0);
  expect_operating_point(0);
  read_power_telemetry();
  power_summary();
endtask

// ENERGY SCALE DURING A STEP DOWN UNDER A FAST-WINDOW LIMIT
// Entry 5 (0.80 V) in force, then every engine asks for 130 %
// of the fast limit at that voltage, and the policy steps down while the
// fast loop limits. In every block the estimate is compared with the die
// meter's energy, and the meter's own fast average with the limit.
task automatic test_pstate_scale_down();
  hm_dpc_power_model full;
  int unsigned     limit;
  int unsigned     tau;
  int unsigned     entry;
  int unsigned     run;
  int unsigned     longest;
  int unsigned     low_blocks;
  longint unsigned first_block;
  real             die_average;
  real             estimate;
  real             worst_low;
  real             worst_high;
  real             ratio_error;
  logic [31:0]     data;

  full = power_model();
  tau = 1 << FastShift;
  limit = FullEnergy * TableScale[5] / 256 * 10 / 13;
  power_start(FastShift, 4, 6);
  set_loop(WIN_FAST, limit, FastKp, FastKi);
  set_loop(WIN_MEDIUM, FullEnergy * 2, 3640, 227);
  set_loop(WIN_SLOW, FullEnergy * 2, 7281, 113);
  set_margins(64, 16);
  set_policy(4, 8);
  power_apply();
  pwrite(ADDR_IRQ_EN, 32'h30);
  all_random(40);
  set_ctrl(1'b1, 1'b1);
  wait_pstate(0);
  set_pstate_max(5);
  wait_pstate(5);
  expect_operating_point(5);
  repeat (8) wait_block_cycle(16);

  // Step of the workload, then one block in every block
  wait_block_cycle(0);
  all_backlog(8);
  first_block = block_number() + 1;
  die_average = real'(limit) * 0.5;
  run = 0;
  longest = 0;
  low_blocks = 0;
  worst_low = 0.0;
  worst_high = 0.0;
  for (int b = 0; b < 120; b++) begin
    // BLOCK_ENERGY of the block before is read in cycle 4 or later
    wait_block_cycle(8);
    pread(ADDR_BLOCK_ENERGY, data);
    estimate = real'(data[ENERGY_BITS-1:0]);
    if (meter_block.size() >= 1) begin
      real die_energy;
      die_energy = meter_block[meter_block.size()-1];
      ratio_error = (estimate - die_energy) / die_energy;
      if (-ratio_error > worst_low) worst_low = -ratio_error;
      if (ratio_error > worst_high) worst_high = ratio_error;
      if (ratio_error < -0.005) begin
        low_blocks++;
        tb_error($sformatf("block %0d: estimate %0.0f is %0.2f %% below the die energy %0.0f",
                           meter_block.size() - 1, estimate, -100.0 * ratio_error, die_energy));
      end
      die_average += (die_energy - die_average) / real'(tau);
      if (die_average > 1.05 * real'(limit)) begin
        run++;
        if (run > longest) longest = run;
      end else begin
        run = 0;
      end
    end
    if (b % 8 == 0) read_power_telemetry();
  end
  read_field(ADDR_PSTATE, PSTATE_IN_FORCE_LSB, PSTATE_BITS, entry);
  metric("scale_down_estimate_low_percent", 100.0 * worst_low);
  metric("scale_down_estimate_high_percent", 100.0 * worst_high);
  metric("scale_down_die_over5_tau", real'(longest) / real'(tau));
  metric("scale_down_final_entry", real'(entry));
  if (full.steps_down == 0) tb_error("no step down under the fast limit");
  if (longest > 4 * tau)
    tb_error($sformatf("die fast average more than 5 %% over the limit for %0d blocks", longest));
  power_summary();
endtask

// RANDOM POWER PATH
// Limit and P-state unit on together, with random limits, gains, margins,
// dwells, maxima, timeouts, workloads, silent regulator and PLL spells,
// error and counter clears, spells with either unit off and, with +resets,
// a reset every fourth phase.
task automatic power_random_setup();
  power_start(1 + $urandom % 3, 3 + $urandom % 3, 4 + $urandom % 3);
  pwrite(ADDR_IRQ_EN, 32'h70);
  set_timeouts(200 + $urandom % 600, 200 + $urandom % 600);
  power_apply();
  set_ctrl(1'b1, 1'b1);
endtask

task automatic power_random_phase();
  int unsigned energy;
  energy = FullEnergy * (50 + $urandom % 80) / 100;
  for (int w = 0; w < NUM_WINDOWS; w++)
    set_loop(w, energy + ($urandom % 3) * (FullEnergy / 8), 500 + $urandom % 6000, $urandom % 800);
  set_margins($urandom % 100, $urandom % 64);
  set_policy(1 + $urandom % 4, 1 + $urandom % 4);
  if ($urandom % 4 == 0) pwrite(ADDR_BUDGET_MAX, 64 + $urandom % (BUDGET_MAX - 63));
  pwrite(ADDR_APPLY, 32'h1);
  set_pstate_max($urandom % NUM_PSTATES);
  case ($urandom % 4)
    0: all_backlog(4);
    1: all_random(100 + $urandom % 900);
    2: all_random($urandom % 60);
    default: begin
      all_idle();
      for (int e = 0; e < NUM_ENGINES; e += 1 + $urandom % 4) engines.set_backlog(e, 4);
    end
  endcase
  if ($urandom % 5 == 0) pdn.set_ready(3 + $urandom % 30, 1'b1);
  else pdn.set_ready(1 + $urandom % 30, 1'b0);
  if ($urandom % 5 == 0) pll.set_lock(PowerLockTime, 1'b1);
  else pll.set_lock(PowerLockTime + 2ns * ($urandom % 40), 1'b0);
  repeat (6) begin
    wait_cycles(100 + $urandom % 400);
    case ($urandom % 7)
      0: pwrite(ADDR_PSTATE_CTRL, (32'h1 << PSTATE_ERROR_CLEAR_BIT) | (PowerSlew << PSTATE_SLEW_LSB) |
                   ($urandom % NUM_PSTATES));
      1: pwrite(ADDR_CNT_CLEAR, 32'h70);
      2: pwrite(ADDR_IRQ_STS, 32'h70);
      3: set_pstate_max($urandom % NUM_PSTATES);
      4: begin
        set_ctrl(1'($urandom % 2), 1'b0);
        wait_cycles($urandom % 600);
        set_ctrl(1'b1, 1'b1);
      end
      default: read_power_telemetry();
    endcase
  end
  pdn.set_ready(3, 1'b0);
  pll.set_lock(PowerLockTime, 1'b0);
endtask

task automatic test_power_random();
  int unsigned phases;
  if (!$value$plusargs("phases=%d", phases)) phases = 16;
  power_random_setup();
  for (int phase = 0; phase < int'(phases); phase++) begin
    power_random_phase();
    if ($test$plusargs("resets") && phase % 4 == 3) begin
      do_reset(1 + $urandom % 4);
      power_random_setup();
    end
  end
  read_power_telemetry();
  power_summary();
endtask

// TEST LIST
task automatic run_power_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "power_energy": test_power_energy();
    "power_limit": test_power_limit();
    "power_slow_loop": test_power_slow_loop();
    "power_fast_step": test_power_fast_step();
    "pstate_walk": test_pstate_walk();
    "pstate_droop_down": test_pstate_droop_down();
    "pstate_max_up": test_pstate_max_up();
    "pstate_ready_timeout": test_pstate_ready_timeout();
    "pstate_lock_timeout": test_pstate_lock_timeout();
    "pstate_down_timeout": test_pstate_down_timeout();
    "pstate_max_up_lock": test_pstate_max_up_lock();
    "pstate_reset_mid": test_pstate_reset_mid();
    "pstate_reset_top": test_pstate_reset_top();
    "pstate_scale_down": test_pstate_scale_down();
    "power_random": test_power_random();
    default: found = 1'b0;
  endcase
endtask
