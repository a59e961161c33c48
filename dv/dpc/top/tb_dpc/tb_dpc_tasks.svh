// Stimulus and measurement tasks of tb_dpc.

// RESET
// rst_ni is high from time zero across two rising edges and then falls just
// after an edge, so the fall reaches every flop behind the synchronizer as an
// edge, whatever value it powered up with. The block's own assertions stay
// off until the fall, since the powered-up state is not one the design can
// reach.
task automatic drive_defaults();
  $assertoff(0, dut);
  rst_n = 1'b1;
  repeat (2) @(posedge clk);
  #(ClockPeriod / 8);
  rst_n = 1'b0;
  powered_up = 1'b1;
  $asserton(0, dut);
endtask

// Holds reset for some cycles and releases it just after a rising edge. The
// task returns a quarter cycle after the next edge, in the last cycle of the
// internal reset, so that a transfer or a workload change started on return
// lands in the first cycle after reset.
task automatic do_reset(input int unsigned cycles = 4);
  @(posedge clk);
  #(ClockPeriod / 8);
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  #(ClockPeriod / 8);
  rst_n = 1'b1;
  @(posedge clk);
  #(ClockPeriod / 4);
endtask

// Asserts reset just after the next rising edge and returns at once.
task automatic assert_reset();
  @(posedge clk);
  #(ClockPeriod / 8);
  rst_n = 1'b0;
endtask

task automatic release_reset();
  @(posedge clk);
  #(ClockPeriod / 8);
  rst_n = 1'b1;
  @(posedge clk);
  #(ClockPeriod / 4);
endtask

// Returns a quarter cycle after the n-th rising edge, away from every edge.
task automatic wait_cycles(input int unsigned cycles);
  repeat (cycles) @(posedge clk);
  #(ClockPeriod / 4);
endtask

task automatic wait_block_cycle(input int unsigned block_cycle);
  do wait_cycles(1); while (model.block_cycle != block_cycle || model.in_reset());
endtask

// REGISTER ACCESS
// Each task returns a quarter cycle into the first cycle after its access
// cycle, away from the edge, so that the next stimulus lands in a known
// cycle. A write is in force from that cycle, and the rule checkers take it
// from there.
function automatic string reg_name(input logic [11:0] addr);
  return $sformatf("register 0x%03h", addr);
endfunction

task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hF);
  logic slverr;
  apb.apb_write_err(addr, data, strb, slverr);
  if (slverr) tb_error($sformatf("write of %s refused", reg_name(addr)));
  if (!apb.last_aborted) note_write(addr, data, strb);
  #(ClockPeriod / 4);
endtask

task automatic reg_write_refused(input logic [11:0] addr, input logic [31:0] data);
  logic slverr;
  apb.apb_write_err(addr, data, 4'hF, slverr);
  if (!slverr) tb_error($sformatf("write of %s accepted, PSLVERR expected", reg_name(addr)));
  #(ClockPeriod / 4);
endtask

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  logic slverr;
  apb.apb_read(addr, data, slverr);
  if (slverr) tb_error($sformatf("read of %s refused", reg_name(addr)));
  #(ClockPeriod / 4);
endtask

task automatic reg_read_refused(input logic [11:0] addr);
  logic [31:0] data;
  logic        slverr;
  apb.apb_read(addr, data, slverr);
  if (!slverr) tb_error($sformatf("read of %s accepted, PSLVERR expected", reg_name(addr)));
  if (data !== '0) tb_error($sformatf("refused read of %s returned 0x%08h", reg_name(addr), data));
  #(ClockPeriod / 4);
endtask

task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (expected & mask))
    tb_error($sformatf("%s: expected 0x%08h, read 0x%08h (mask 0x%08h)", reg_name(addr), expected,
                       data, mask));
endtask

// Requests an apply and returns in cycle 1 of the block that copied it.
task automatic apply_and_wait();
  reg_write(ADDR_APPLY, 32'h1);
  do wait_cycles(1); while (model.regs.apply_pending);
endtask

// CONFIGURATION
task automatic set_thresholds(input int unsigned emergency, input int unsigned warning,
                              input int unsigned emergency_release,
                              input int unsigned warning_release);
  reg_write(ADDR_DROOP_THRESH, (warning_release << THRESH_WARNING_RELEASE_LSB) |
            (emergency_release << THRESH_EMERGENCY_RELEASE_LSB) |
            (warning << THRESH_WARNING_LSB) | (emergency << THRESH_EMERGENCY_LSB));
endtask

task automatic set_droop_time(input int unsigned stretch_hold, input int unsigned stretch_release,
                              input int unsigned cap_hold, input int unsigned cap_release);
  reg_write(ADDR_DROOP_TIME, (cap_release << TIME_CAP_RELEASE_LSB) |
            (cap_hold << TIME_CAP_HOLD_LSB) | (stretch_release << TIME_STRETCH_RELEASE_LSB) |
            (stretch_hold << TIME_STRETCH_HOLD_LSB));
endtask

// Ramp settings are shadowed: they take effect with the next apply.
task automatic set_ramp(input int unsigned step, input int unsigned headroom,
                        input int unsigned fall);
  reg_write(ADDR_RAMP, (headroom << RAMP_HEADROOM_LSB) | (step << RAMP_STEP_LSB));
  reg_write(ADDR_RAMP_FALL, fall);
endtask

task automatic set_budget_max(input int unsigned budget);
  reg_write(ADDR_BUDGET_MAX, budget);
endtask

// Fastest ramp the registers allow, applied, and a wait until the ramp cap
// has reached full scale.
task automatic open_ramp();
  set_ramp(BUDGET_MAX, BUDGET_MAX, 16'hFFFF);
  apply_and_wait();
  wait_cycles(80);
endtask

// ENGINE WORKLOAD
task automatic all_backlog(input int unsigned depth = 8);
  for (int e = 0; e < NUM_ENGINES; e++) engines.set_backlog(e, depth);
endtask

task automatic all_idle();
  for (int e = 0; e < NUM_ENGINES; e++) engines.set_idle(e);
endtask

task automatic all_random(input int unsigned permil);
  for (int e = 0; e < NUM_ENGINES; e++) engines.set_random(e, permil);
endtask

task automatic all_class_random();
  for (int e = 0; e < NUM_ENGINES; e++) engines.set_class(e, -1);
endtask

// DIE MODEL
// The sensors follow the die voltage unless a test forces their codes.
task automatic die_preset(input real volts, input real amps);
  pdn.preset(volts, amps);
endtask

task automatic force_sensor(input int unsigned s, input int code);
  sensors.force_code_of(s, code);
endtask

task automatic force_all_sensors(input int code);
  sensors.force_all(code);
endtask

task automatic sensors_follow();
  sensors.follow_all();
endtask

// TELEMETRY
// Reads BUDGET and compares the allowance against the grants of the cycle
// before the access cycle, which the model also checks bit for bit.
task automatic read_budget(output int unsigned budget, output int unsigned allowance);
  logic [31:0] data;
  reg_read(ADDR_BUDGET, data);
  budget = data[9:0];
  allowance = data[21:16];
endtask

// END OF TEST
task automatic finish_test();
  board.summary("tb_dpc");
  checks_summary();
  tb_report(board.mismatches + apb.protocol_errors + unknown_errors);
  $finish;
endtask

// TRACE
// +trace_from=N +trace_to=M print the pins and the model's view of each cycle.
function automatic void trace_cycle();
  $display(
      "cycle %0d blk %0d rst %b | grant %h model %h | stretch %b/%b | ready %h | codes0 %0d | budget %0d allow %0d ramp %0d | apb %b%b%b %h %h %h",
      cycle_count, model.block_cycle, rst_n, grant, model_out.grant, clk_stretch, model_out.clk_stretch,
      ready, sensor_code[0], model.grant.budget_q, model.grant.allowance_q, model.grant.ramp_cap,
      apb.psel, apb.penable, apb.pwrite, apb.paddr, apb.pwdata, apb.prdata);
endfunction
