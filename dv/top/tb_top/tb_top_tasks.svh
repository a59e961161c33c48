// Stimulus and measurement tasks of tb_top.

// DEFAULTS AND RESET
// rst_ni is high from time zero across two rising edges, so the reset
// synchronizer lets go, and then falls just after an edge. The fall then
// reaches every flop behind the synchronizer as an edge, whatever value it
// powered up with. A reset held low from time zero is no edge, and flops
// started from random values would keep them until the first clock edge.
// The block's own assertions stay off until the fall, since the powered-up
// state is not one that the design can reach.
task automatic drive_defaults();
  $assertoff(0, dut);
  rst_n = 1'b1;
  tgt_valid = 1'b0;
  tgt_code = '0;
  tgt_slew = '0;
  vadc_valid = 1'b0;
  vadc_data = '0;
  iadc_valid = 1'b0;
  iadc_phase = '0;
  iadc_data = '0;
  stage_fault = '0;
  repeat (2) @(posedge clk);
  #(ClockPeriod / 8);
  rst_n = 1'b0;
  powered_up = 1'b1;
  $asserton(0, dut);
endtask

// Reset for some cycles, released just after a rising edge. Returns at the
// rising edge that starts the first cycle after reset.
task automatic do_reset(input int unsigned cycles = 4);
  @(posedge clk);
  #(ClockPeriod / 8);
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  #(ClockPeriod / 8);
  rst_n = 1'b1;
  repeat (2) @(posedge clk);
endtask

task automatic wait_cycles(input int unsigned cycles);
  repeat (cycles) @(posedge clk);
endtask

// Returns at the rising edge that starts the named cycle of the time base.
task automatic wait_slot_cycle(input int unsigned slot, input int unsigned cycle);
  do @(posedge clk); while (!(model.s.slot == slot && model.s.cycle == cycle));
endtask

task automatic wait_period_start();
  wait_slot_cycle(0, 0);
endtask

// REGISTER ACCESS
task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hF);
  logic slverr;
  apb.apb_write_err(addr, data, strb, slverr);
  if (slverr) tb_error($sformatf("write of %s refused", hm_reg_name(addr)));
endtask

task automatic reg_write_refused(input logic [11:0] addr, input logic [31:0] data);
  logic slverr;
  apb.apb_write_err(addr, data, 4'hF, slverr);
  if (!slverr) tb_error($sformatf("write of %s accepted, PSLVERR expected", hm_reg_name(addr)));
endtask

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  logic slverr;
  apb.apb_read(addr, data, slverr);
  if (slverr) tb_error($sformatf("read of %s refused", hm_reg_name(addr)));
endtask

task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (expected & mask))
    tb_error(
        $sformatf(
        "%s: expected 0x%08h, read 0x%08h (mask 0x%08h)", hm_reg_name(addr), expected, data, mask));
endtask

// Writes the shadows, requests an apply and waits until it is copied.
task automatic apply_and_wait();
  reg_write(ADDR_APPLY, 32'h1);
  do @(posedge clk); while (model.s.apply_pending || model.s.apply_armed);
endtask

task automatic set_phases(input int unsigned nph);
  reg_write(ADDR_PHASES, nph);
  apply_and_wait();
endtask

task automatic set_timing(input int unsigned min_on, input int unsigned min_off,
                          input int unsigned max_on);
  reg_write(ADDR_TIMING,
            (max_on << TIMING_MAX_ON_LSB) | (min_off << TIMING_MIN_OFF_LSB) |
            (min_on << TIMING_MIN_ON_LSB));
endtask

task automatic start_manual(input int unsigned duty18);
  reg_write(ADDR_MANUAL_DUTY, duty18);
  reg_write(ADDR_CTRL, 32'h3);
endtask

// The access cycle is kept away from the last cycle of a slot, where the
// write meets the slot boundary; test_manual_late_write covers that case.
task automatic set_manual_duty(input int unsigned duty18);
  do @(posedge clk); while (model.s.cycle >= 27);
  reg_write(ADDR_MANUAL_DUTY, duty18);
endtask

// ADC STREAMS
// Samples go out once a slot at a fixed cycle of the time base. A one-shot
// sample is requested on a falling edge and goes out at the next rising edge.
bit                 vadc_auto;
bit                 vadc_every_cycle;  // a sample in every cycle, most of them early
int unsigned        vadc_offset;
logic        [ 9:0] vadc_value;
bit                 vadc_shot;
logic        [ 9:0] vadc_shot_data;
bit                 iadc_auto;
int unsigned        iadc_offset;
int unsigned        iadc_next;
logic        [ 7:0] iadc_raw                                                         [16];
bit                 iadc_shot;
logic        [ 3:0] iadc_shot_phase;
logic        [ 7:0] iadc_shot_data;
bit          [15:0] iadc_skip;  // phases whose samples the ADC stops sending

initial begin
  vadc_auto   = 1'b0;
  vadc_offset = 2;
  vadc_value  = '0;
  vadc_shot   = 1'b0;
  iadc_auto   = 1'b0;
  iadc_offset = 9;
  iadc_next   = 0;
  iadc_shot   = 1'b0;
  iadc_skip   = '0;
  foreach (iadc_raw[q]) iadc_raw[q] = 8'd40;
end

always @(posedge clk) begin
  if (vadc_shot) begin
    vadc_valid <= 1'b1;
    vadc_data  <= vadc_shot_data;
    vadc_shot = 1'b0;
  end else if (vadc_auto && rst_n && (vadc_every_cycle || model.s.cycle == vadc_offset)) begin
    vadc_valid <= 1'b1;
    vadc_data  <= vadc_value;
  end else begin
    vadc_valid <= 1'b0;
  end

  if (iadc_shot) begin
    iadc_valid <= 1'b1;
    iadc_phase <= iadc_shot_phase;
    iadc_data  <= iadc_shot_data;
    iadc_shot = 1'b0;
  end else if (iadc_auto && rst_n && model.s.cycle == iadc_offset) begin
    iadc_valid <= !iadc_skip[iadc_next];
    iadc_phase <= iadc_next;
    iadc_data  <= iadc_raw[iadc_next];
    iadc_next = (iadc_next + 1) % 16;
  end else begin
    iadc_valid <= 1'b0;
  end
end

task automatic send_vadc(input logic [9:0] data);
  @(negedge clk);
  vadc_shot = 1'b1;
  vadc_shot_data = data;
  @(posedge clk);
endtask

task automatic send_iadc(input int unsigned phase, input logic [7:0] data);
  @(negedge clk);
  iadc_shot = 1'b1;
  iadc_shot_phase = phase;
  iadc_shot_data = data;
  @(posedge clk);
endtask

// Stage fault lines change a quarter cycle after a rising edge.
task automatic set_stage_fault(input logic [15:0] value);
  @(posedge clk);
  #(ClockPeriod / 4);
  stage_fault = value;
endtask

// TARGET PORT
// Valid is held until a rising edge sees ready; returns the cycles it waited.
task automatic send_target(input logic [11:0] code, input logic [2:0] slew,
                           output int unsigned waited);
  waited = 0;
  @(posedge clk);
  tgt_valid <= 1'b1;
  tgt_code  <= code;
  tgt_slew  <= slew;
  forever begin
    @(posedge clk);
    if (tgt_ready === 1'b1) break;
    waited++;
    if (waited > 100000) begin
      tb_error("target never taken");
      break;
    end
  end
  tgt_valid <= 1'b0;
  tgt_code  <= 12'($urandom);
  tgt_slew  <= 3'($urandom);
endtask

// MEASUREMENT
// On-time of each phase in fine steps over whole periods, from the delay-line model.
task automatic measure_on(input int unsigned periods, output longint on_steps[16]);
  longint start[16];
  wait_period_start();
  foreach (start[q]) start[q] = line_on_total[q];
  repeat (periods * 512) @(posedge clk);
  foreach (on_steps[q]) on_steps[q] = line_on_total[q] - start[q];
endtask

// MODULATOR EVENT COUNTERS
// CNT_RUNT, CNT_LIMIT and CNT_CLIP read against the model's counts in the
// access cycle. Under +invariants_only the model is not compared.
task automatic check_modulator_counters();
  logic [11:0] addresses[3] = '{ADDR_CNT_RUNT, ADDR_CNT_LIMIT, ADDR_CNT_CLIP};
  logic [31:0] data;
  foreach (addresses[i]) begin
    reg_read(addresses[i], data);
    $display("%s: read %0d, model %0d", hm_reg_name(addresses[i]), data, model_read_data);
    if (!$test$plusargs("invariants_only") && data !== model_read_data)
      tb_error(
          $sformatf(
          "%s: read %0d, the model counts %0d", hm_reg_name(addresses[i]), data, model_read_data));
  end
endtask

// END OF TEST
task automatic finish_test();
  board.summary("tb_top");
  $display(
      "model: %0d limited cycles, %0d count rises (%0d at a window start, %0d in place of a passed phase, %0d passed phases kept), %0d windows judged at the start with E high from one, %0d count-risen pulses met by a boost, %0d dropped at k = 0",
      model.limited_cycles, model.count_rises, model.count_rises_at_start, model.passed_phases,
      model.passed_kept, model.count_rise_starts, model.count_rise_boosts,
      model.count_rise_zero_drops);
  $display(
      "pin checks: %0d counts against the command's k, %0d cycles after a sense or overcurrent fault, %0d counts against the manual command",
      count_checked, sense_checked, command_checked);
  if (line_lost_codes != 0)
    tb_error($sformatf("%0d fine codes replaced before they were spent", line_lost_codes));
  tb_report(board.mismatches + apb.protocol_errors + unknown_errors);
  $finish;
endtask
