// Top-level testbench of hm_top, checked cycle by cycle against the reference model.
module tb_top;

  timeunit 1ns; timeprecision 1ps;

  import hm_tb_pkg::*;
  import hm_model_pkg::*;
  import hm_reg_pkg::*;

  localparam realtime ClockPeriod = 2.083ns;
  localparam int unsigned Phases = 16;

  // CLOCK AND RESET
  logic            clk = 1'b0;
  logic            rst_n;
  longint unsigned cycle_count;

  // The clock starts low without an edge at time zero.
  initial begin
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // STIMULUS
  logic        tgt_valid;
  logic        tgt_ready;
  logic [11:0] tgt_code;
  logic [ 2:0] tgt_slew;
  logic        vadc_valid;
  logic [ 9:0] vadc_data;
  logic        iadc_valid;
  logic [ 3:0] iadc_phase;
  logic [ 7:0] iadc_data;
  logic [15:0] stage_fault;

  // DUT OUTPUTS
  logic [15:0] phase_pwm;
  logic [15:0] phase_en;
  logic        fine_strobe;
  logic [ 3:0] fine_phase;
  logic [ 4:0] fine_code;
  logic        irq;

  hm_apb_if apb (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  hm_top dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .psel_i       (apb.psel),
      .penable_i    (apb.penable),
      .pwrite_i     (apb.pwrite),
      .paddr_i      (apb.paddr),
      .pwdata_i     (apb.pwdata),
      .pstrb_i      (apb.pstrb),
      .pprot_i      (apb.pprot),
      .prdata_o     (apb.prdata),
      .pready_o     (apb.pready),
      .pslverr_o    (apb.pslverr),
      .tgt_valid_i  (tgt_valid),
      .tgt_ready_o  (tgt_ready),
      .tgt_code_i   (tgt_code),
      .tgt_slew_i   (tgt_slew),
      .vadc_valid_i (vadc_valid),
      .vadc_data_i  (vadc_data),
      .iadc_valid_i (iadc_valid),
      .iadc_phase_i (iadc_phase),
      .iadc_data_i  (iadc_data),
      .stage_fault_i(stage_fault),
      .phase_pwm_o  (phase_pwm),
      .phase_en_o   (phase_en),
      .fine_strobe_o(fine_strobe),
      .fine_phase_o (fine_phase),
      .fine_code_o  (fine_code),
      .irq_o        (irq)
  );

  // DELAY LINE
  longint unsigned                   line_cycle;
  logic            [Phases-1:0][5:0] line_high_steps;
  logic            [Phases-1:0]      line_drive;
  logic            [Phases-1:0]      line_rise;
  logic            [Phases-1:0]      line_fall;
  longint unsigned                   line_rise_time   [Phases];
  longint unsigned                   line_fall_time   [Phases];
  longint unsigned                   line_on_total    [Phases];
  int unsigned                       line_low_strobes;
  int unsigned                       line_lost_codes;

  hm_delay_line #(
      .NUM_PHASES(Phases),
      .PHASE_BITS(4),
      .FINE_BITS (5)
  ) delay_line (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pwm_i        (phase_pwm),
      .en_i         (phase_en),
      .strobe_i     (fine_strobe),
      .phase_i      (fine_phase),
      .code_i       (fine_code),
      .cycle_o      (line_cycle),
      .high_steps_o (line_high_steps),
      .drive_o      (line_drive),
      .rise_o       (line_rise),
      .fall_o       (line_fall),
      .rise_time_o  (line_rise_time),
      .fall_time_o  (line_fall_time),
      .on_total_o   (line_on_total),
      .low_strobes_o(line_low_strobes),
      .lost_codes_o (line_lost_codes)
  );

  // DELAY LINE ON THE MODEL'S PINS
  // At a rising edge the model already holds the state of the cycle that the
  // edge starts, so its pins registered there change with those of hm_top.
  // The maximum on-time audit can read this line to check itself against the
  // schedule of the specification while the block differs from it.
  logic            [Phases-1:0]      model_pin_pwm;
  logic            [Phases-1:0]      model_pin_en;
  logic                              model_pin_strobe;
  logic            [       3:0]      model_pin_phase;
  logic            [       4:0]      model_pin_code;
  longint unsigned                   model_line_cycle;
  logic            [Phases-1:0][5:0] model_line_high_steps;
  logic            [Phases-1:0]      model_line_drive;
  logic            [Phases-1:0]      model_line_rise;
  logic            [Phases-1:0]      model_line_fall;
  longint unsigned                   model_line_rise_time   [Phases];
  longint unsigned                   model_line_fall_time   [Phases];
  longint unsigned                   model_line_on_total    [Phases];
  int unsigned                       model_line_low_strobes;
  int unsigned                       model_line_lost_codes;

  // REFERENCE MODEL AND SCOREBOARD
  hm_model         model;
  hm_scoreboard    board;
  bit              compare_on;
  hm_in_t          model_in;
  hm_out_t         model_out;
  hm_out_t         dut_out;
  int unsigned     unknown_errors;
  bit              powered_up;  // rst_ni has fallen once, so every flop holds its reset value
  int unsigned     model_read_data;  // the model's prdata_o in the last access cycle

  longint unsigned trace_from;
  longint unsigned trace_to;

  initial begin
    model = new();
    board = new();
    compare_on = 1'b1;
    unknown_errors = 0;
    powered_up = 1'b0;
    // Pins and fine port left to the invariant checks, for runs past a known mismatch
    if ($test$plusargs("invariants_only")) begin
      board.check_pins = 1'b0;
      board.check_fine = 1'b0;
      board.check_irq  = 1'b0;
      board.check_apb  = 1'b0;
    end
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
  end

  function automatic hm_in_t sample_inputs();
    hm_in_t in;
    in.rst_n = rst_n;
    in.psel = apb.psel;
    in.penable = apb.penable;
    in.pwrite = apb.pwrite;
    in.paddr = apb.paddr;
    in.pwdata = apb.pwdata;
    in.pstrb = apb.pstrb;
    in.tgt_valid = tgt_valid;
    in.tgt_code = tgt_code;
    in.tgt_slew = tgt_slew;
    in.vadc_valid = vadc_valid;
    in.vadc_data = vadc_data;
    in.iadc_valid = iadc_valid;
    in.iadc_phase = iadc_phase;
    in.iadc_data = iadc_data;
    in.stage_fault = stage_fault;
    return in;
  endfunction

  // Every input changes just after a rising edge, so the values on the falling
  // edge are those the next rising edge samples. The model is stepped there.
  always @(negedge clk) begin
    model_in = sample_inputs();
    if (!rst_n) model.async_reset();
    model_out = model.outputs(model_in);
    if (apb.psel && apb.penable) model_read_data = model_out.prdata;
    dut_out.prdata = apb.prdata;
    dut_out.pready = apb.pready;
    dut_out.pslverr = apb.pslverr;
    dut_out.tgt_ready = tgt_ready;
    dut_out.pwm = phase_pwm;
    dut_out.en = phase_en;
    dut_out.fine_strobe = fine_strobe;
    dut_out.fine_phase = fine_phase;
    dut_out.fine_code = fine_code;
    dut_out.irq = irq;
    if (powered_up && $isunknown(
            {
              apb.prdata,
              apb.pready,
              apb.pslverr,
              tgt_ready,
              phase_pwm,
              phase_en,
              fine_strobe,
              fine_phase,
              fine_code,
              irq
            }
        )) begin
      unknown_errors++;
      if (unknown_errors <= 5)
        $error(
            "unknown value on an hm_top output in cycle %0d: prdata %h pready %b pslverr %b ready %b pwm %h en %h fine %b %h %h irq %b",
            cycle_count,
            apb.prdata,
            apb.pready,
            apb.pslverr,
            tgt_ready,
            phase_pwm,
            phase_en,
            fine_strobe,
            fine_phase,
            fine_code,
            irq
        );
    end
    if (cycle_count >= trace_from && cycle_count < trace_to)
      $display(
          "cycle %0d slot %0d.%0d pwm %h en %h fine %b %0d.%0d | model pwm %h en %h | apb %b%b%b %h %b %h %h | d %0d k %0d limited %b spent %h T %0d mode %0d carry %0d",
          cycle_count,
          model.s.slot,
          model.s.cycle,
          phase_pwm,
          phase_en,
          fine_strobe,
          fine_phase,
          fine_code,
          model_out.pwm,
          model_out.en,
          apb.psel,
          apb.penable,
          apb.pwrite,
          apb.paddr,
          apb.pready,
          apb.pwdata,
          apb.pstrb,
          model.s.lsb_d,
          model.s.lsb_k,
          model.s.limited,
          model.s.spent,
          model.s.lsb_fall,
          model.s.lsb_mode,
          model.s.carry[hm_time(
              model.s.cycle, model.s.slot, model.s.nph
          ).designated]
      );
    if (powered_up) begin
      if (compare_on) board.compare(cycle_count, model_out, dut_out);
      run_checks();
    end
    model.step(model_in);
  end

  `include "tb_top_checks.svh"
  `include "tb_top_tasks.svh"
  `include "tb_top_tests.svh"

  // WATCHDOG
  longint unsigned watchdog_cycles;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400000;
    wait (cycle_count >= watchdog_cycles);
    tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog_cycles));
    finish_test();
  end

  // TEST SELECTION
  initial begin
    string name;
    cycle_count = 0;
    drive_defaults();
    if (!$value$plusargs("test=%s", name)) name = "reg_reset";
    $display("tb_top: test %s", name);
    run_test(name);
    finish_test();
  end

  // MODEL'S DELAY LINE
  // Its processes come after every other one of the module, so those keep
  // the random seeds that the fixed test seeds give them.
  hm_delay_line #(
      .NUM_PHASES(Phases),
      .PHASE_BITS(4),
      .FINE_BITS (5)
  ) model_delay_line (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pwm_i        (model_pin_pwm),
      .en_i         (model_pin_en),
      .strobe_i     (model_pin_strobe),
      .phase_i      (model_pin_phase),
      .code_i       (model_pin_code),
      .cycle_o      (model_line_cycle),
      .high_steps_o (model_line_high_steps),
      .drive_o      (model_line_drive),
      .rise_o       (model_line_rise),
      .fall_o       (model_line_fall),
      .rise_time_o  (model_line_rise_time),
      .fall_time_o  (model_line_fall_time),
      .on_total_o   (model_line_on_total),
      .low_strobes_o(model_line_low_strobes),
      .lost_codes_o (model_line_lost_codes)
  );

  always @(posedge clk) begin
    model_pin_pwm    <= model.s.pin_pwm;
    model_pin_en     <= model.s.pin_en;
    model_pin_strobe <= model.s.fine_strobe;
    model_pin_phase  <= 4'(model.s.fine_phase);
    model_pin_code   <= 5'(model.s.fine_code);
  end

endmodule
