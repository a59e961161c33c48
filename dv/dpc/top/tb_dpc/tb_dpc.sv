// Top-level testbench of hm_dpc_top, checked cycle by cycle against the reference model.
module tb_dpc;

  timeunit 1ns; timeprecision 1ps;

  import hm_tb_pkg::*;
  import hm_dpc_pkg::*;
  import hm_dpc_reg_pkg::*;
  import hm_dpc_model_pkg::*;

  localparam realtime ClockPeriod = 2.0ns;

  // CLOCK AND RESET
  logic            clk = 1'b0;
  logic            rst_n;
  longint unsigned cycle_count;

  initial begin
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // PORTS
  logic [NUM_ENGINES-1:0][READY_BITS-1:0]  ready;
  logic [NUM_ENGINES-1:0]                  grant;
  logic [NUM_ENGINES-1:0][CLASS_BITS-1:0]  issue_class;
  logic [NUM_SENSORS-1:0][SENSOR_BITS-1:0] sensor_code;
  logic                                    clk_stretch;
  logic                                    tgt_valid;
  logic                                    tgt_ready;
  logic [VCODE_BITS-1:0]                   tgt_code;
  logic [SLEW_BITS-1:0]                    tgt_slew;
  logic [RATIO_BITS-1:0]                   ratio;
  logic                                    ratio_valid;
  logic                                    pll_lock;
  logic                                    irq;

  hm_apb_if apb (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  hm_dpc_top dut (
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
      .ready_i      (ready),
      .grant_o      (grant),
      .issue_class_i(issue_class),
      .sensor_code_i(sensor_code),
      .clk_stretch_o(clk_stretch),
      .tgt_valid_o  (tgt_valid),
      .tgt_ready_i  (tgt_ready),
      .tgt_code_o   (tgt_code),
      .tgt_slew_o   (tgt_slew),
      .ratio_o      (ratio),
      .ratio_valid_o(ratio_valid),
      .pll_lock_i   (pll_lock),
      .irq_o        (irq)
  );

  // DIE MODELS
  real load_a;
  real v_die;
  real v_reg;
  real i_pkg;

  hm_dpc_engines #(
      .NUM_ENGINES(NUM_ENGINES),
      .READY_BITS (READY_BITS),
      .CLASS_BITS (CLASS_BITS),
      .OP_CYCLES  (1)
  ) engines (
      .clk_i   (clk),
      .grant_i (grant),
      .ready_o (ready),
      .class_o (issue_class),
      .load_a_o(load_a)
  );

  hm_dpc_pdn pdn (
      .clk_i      (clk),
      .tgt_valid_i(tgt_valid),
      .tgt_ready_o(tgt_ready),
      .tgt_code_i (tgt_code),
      .tgt_slew_i (tgt_slew),
      .load_a_i   (load_a),
      .v_die_o    (v_die),
      .v_reg_o    (v_reg),
      .i_pkg_o    (i_pkg)
  );

  hm_dpc_sensors #(
      .NUM_SENSORS(NUM_SENSORS),
      .SENSOR_BITS(SENSOR_BITS)
  ) sensors (
      .clk_i  (clk),
      .v_die_i(v_die),
      .code_o (sensor_code)
  );

  hm_dpc_pll #(
      .RATIO_BITS(RATIO_BITS)
  ) pll (
      .clk_i        (clk),
      .ratio_i      (ratio),
      .ratio_valid_i(ratio_valid),
      .pll_lock_o   (pll_lock)
  );

  // REFERENCE MODEL AND SCOREBOARD
  hm_dpc_model      model;
  hm_dpc_scoreboard board;
  hm_dpc_in_t       model_in;
  hm_dpc_out_t      model_out;
  hm_dpc_out_t      dut_out;
  bit               compare_on;
  bit               powered_up;  // rst_ni has fallen once, so every flop holds its reset value
  int unsigned      unknown_errors;
  longint unsigned  trace_from;
  longint unsigned  trace_to;

  initial begin
    model = new();
    board = new();
    compare_on = 1'b1;
    powered_up = 1'b0;
    unknown_errors = 0;
    if ($test$plusargs("rules_only")) compare_on = 1'b0;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
  end

  function automatic hm_dpc_in_t sample_inputs();
    hm_dpc_in_t in;
    in.rst_n = rst_n;
    in.psel = apb.psel;
    in.penable = apb.penable;
    in.pwrite = apb.pwrite;
    in.paddr = apb.paddr;
    in.pwdata = apb.pwdata;
    in.pstrb = apb.pstrb;
    in.ready = ready;
    in.issue_class = issue_class;
    in.sensor_code = sensor_code;
    in.tgt_ready = tgt_ready;
    in.pll_lock = pll_lock;
    return in;
  endfunction

  function automatic hm_dpc_out_t sample_outputs();
    hm_dpc_out_t out;
    out = '{default: '0};
    out.prdata = apb.prdata;
    out.pready = apb.pready;
    out.pslverr = apb.pslverr;
    out.grant = grant;
    out.clk_stretch = clk_stretch;
    out.tgt_valid = tgt_valid;
    out.tgt_code = tgt_code;
    out.tgt_slew = tgt_slew;
    out.ratio = ratio;
    out.ratio_valid = ratio_valid;
    out.irq = irq;
    return out;
  endfunction

  // Inputs change on or just after a rising edge, so the values on the
  // falling edge are those that the next rising edge samples. The model is
  // stepped there, and the checkers of the rules run from the same samples.
  always @(negedge clk) begin
    model_in = sample_inputs();
    if (!rst_n) model.async_reset();
    model_out = model.outputs(model_in);
    dut_out = sample_outputs();
    if (powered_up && $isunknown(
            {
              apb.prdata, apb.pready, apb.pslverr, grant, clk_stretch, tgt_valid, tgt_code, tgt_slew,
              ratio, ratio_valid, irq
            }
        )) begin
      unknown_errors++;
      if (unknown_errors <= 5)
        $error(
            "unknown value on an hm_dpc_top output in cycle %0d: grant %h stretch %b pready %b tgt %b ratio %b irq %b",
            cycle_count, grant, clk_stretch, apb.pready, tgt_valid, ratio_valid, irq);
    end
    if (cycle_count >= trace_from && cycle_count < trace_to) trace_cycle();
    if (powered_up) begin
      if (compare_on) board.compare(cycle_count, model_in, model_out, dut_out, model.irq_known());
      run_checks();
    end
    model.step(model_in);
  end

  `include "tb_dpc_checks.svh"
  `include "tb_dpc_tasks.svh"
  `include "tb_dpc_tests.svh"
  `include "tb_dpc_power_tests.svh"

  // WATCHDOG
  longint unsigned watchdog_cycles;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 200000;
    wait (cycle_count >= watchdog_cycles);
    tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog_cycles));
    finish_test();
  end

  // TEST SELECTION
  // A test of the power path is found in tb_dpc_power_tests.svh, which
  // defines HM_DPC_POWER_TESTS and run_power_test once it holds tests.
  initial begin
    string name;
    bit    found;
    cycle_count = 0;
    drive_defaults();
    if (!$value$plusargs("test=%s", name)) name = "reg_reset";
    $display("tb_dpc: test %s", name);
    run_test(name, found);
`ifdef HM_DPC_POWER_TESTS
    if (!found) run_power_test(name, found);
`endif
    if (!found) tb_error($sformatf("unknown test %s", name));
    finish_test();
  end

endmodule
