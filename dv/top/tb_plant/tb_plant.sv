// Closed-loop testbench of hm_top in the sixteen-phase buck plant, with the target tests.
`timescale 1ns / 1ps

module tb_plant;
  import hm_reg_pkg::*;
  import hm_rand_pkg::*;
  import hm_loop_model_pkg::*;

  // PLANT AND LOOP SETTINGS
  localparam int unsigned NumPhases = 16;
  localparam real ClockNs = 1000.0 / 480.0;
  localparam real TargetV = 0.75;
  localparam int unsigned TargetCode = 3000;  // 0.25 mV codes
  localparam int unsigned LoadLineCode = 205;  // 2^-12 mOhm, about 0.05 mOhm
  localparam real LoadLineOhm = real'(LoadLineCode) / 4096.0 * 1.0e-3;
  localparam real SwitchOhm = 0.5e-3;
  localparam int unsigned PeriodCycles = 512;
  localparam int unsigned SlotCycles = 32;
  localparam int unsigned FineSteps = 32;

  // The current ADC reads 0.5 A per code, so that a phase at 8 phases and
  // 600 A (75 A) stays inside its 8-bit range. The calibration gains bring
  // every phase to the block's 0.25 A unit.
  localparam real IadcAmpsPerCode = 0.5;
  localparam real CurrentUnitA = 0.25;

  // PID coefficients in the compensator formats (derivation in the verification notes)
  localparam int unsigned KpCode = 1552;  // 1.516 duty LSB per error LSB
  localparam int unsigned KiCode = 416;  // 0.00635 duty LSB per error LSB and sample
  localparam int unsigned KdCode = 5790;  // 90.47 duty LSB per error LSB
  localparam int unsigned DfiltShift = 4;  // derivative filter corner near 154 kHz

  // Low-gain set: integral loop near 750 Hz, derivative only to damp the LC
  // resonance, little command noise (+loop=low_gain)
  localparam int unsigned KpLowCode = 51;  // 0.0498
  localparam int unsigned KiLowCode = 7;  // 0.000107
  localparam int unsigned KdLowCode = 160;  // 2.5

  // CLOCK, RESET AND CYCLE COUNT
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #(ClockNs / 2.0) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // DUT PORTS
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic tgt_valid;
  logic tgt_ready;
  logic [11:0] tgt_code;
  logic [2:0] tgt_slew;
  logic vadc_valid;
  logic [9:0] vadc_data;
  logic iadc_valid;
  logic [3:0] iadc_phase;
  logic [7:0] iadc_data;
  logic [NumPhases-1:0] stage_fault;
  logic [NumPhases-1:0] phase_pwm;
  logic [NumPhases-1:0] phase_en;
  logic fine_strobe;
  logic [3:0] fine_phase;
  logic [4:0] fine_code;
  logic irq;

  hm_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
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

  // TWIN FOR THE LATENCY TEST
  // A second block sees the same inputs except one voltage sample. Its clock
  // runs only in the latency test, so other tests pay nothing for it.
  logic twin_on;
  logic twin_clk;
  logic twin_perturb;
  int twin_bias;
  logic [9:0] twin_vadc_data;
  logic [31:0] twin_prdata;
  logic twin_pready;
  logic twin_pslverr;
  logic twin_tgt_ready;
  logic [NumPhases-1:0] twin_pwm;
  logic [NumPhases-1:0] twin_en;
  logic twin_strobe;
  logic [3:0] twin_phase;
  logic [4:0] twin_code;
  logic twin_irq;

  assign twin_clk = clk & twin_on;

  always_comb begin
    int value;
    value = $signed(vadc_data) + (twin_perturb ? twin_bias : 0);
    if (value > 511) value = 511;
    if (value < -512) value = -512;
    twin_vadc_data = 10'(value);
  end

  hm_top u_twin (
      .clk_i        (twin_clk),
      .rst_ni       (rst_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (twin_prdata),
      .pready_o     (twin_pready),
      .pslverr_o    (twin_pslverr),
      .tgt_valid_i  (tgt_valid),
      .tgt_ready_o  (twin_tgt_ready),
      .tgt_code_i   (tgt_code),
      .tgt_slew_i   (tgt_slew),
      .vadc_valid_i (vadc_valid),
      .vadc_data_i  (twin_vadc_data),
      .iadc_valid_i (iadc_valid),
      .iadc_phase_i (iadc_phase),
      .iadc_data_i  (iadc_data),
      .stage_fault_i(stage_fault),
      .phase_pwm_o  (twin_pwm),
      .phase_en_o   (twin_en),
      .fine_strobe_o(twin_strobe),
      .fine_phase_o (twin_phase),
      .fine_code_o  (twin_code),
      .irq_o        (twin_irq)
  );

  // DELAY LINE
  longint unsigned dl_cycle;
  logic [NumPhases-1:0][5:0] dl_high_steps;
  logic [NumPhases-1:0] dl_drive;
  logic [NumPhases-1:0] dl_rise;
  logic [NumPhases-1:0] dl_fall;
  longint unsigned dl_rise_time[NumPhases];
  longint unsigned dl_fall_time[NumPhases];
  longint unsigned dl_on_total[NumPhases];
  int unsigned dl_low_strobes;
  int unsigned dl_lost_codes;

  hm_delay_line #(
      .NUM_PHASES(NumPhases)
  ) u_delay_line (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pwm_i        (phase_pwm),
      .en_i         (phase_en),
      .strobe_i     (fine_strobe),
      .phase_i      (fine_phase),
      .code_i       (fine_code),
      .cycle_o      (dl_cycle),
      .high_steps_o (dl_high_steps),
      .drive_o      (dl_drive),
      .rise_o       (dl_rise),
      .fall_o       (dl_fall),
      .rise_time_o  (dl_rise_time),
      .fall_time_o  (dl_fall_time),
      .on_total_o   (dl_on_total),
      .low_strobes_o(dl_low_strobes),
      .lost_codes_o (dl_lost_codes)
  );

  // PLANT AND ADCS
  real vout;
  real phase_current [NumPhases];
  real total_current;
  real load_current;

  hm_plant #(
      .NUM_PHASES(NumPhases),
      .RON_OHM   (SwitchOhm)
  ) u_plant (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .high_steps_i   (dl_high_steps),
      .drive_i        (dl_drive),
      .vout_o         (vout),
      .current_o      (phase_current),
      .total_current_o(total_current),
      .load_o         (load_current)
  );

  hm_vadc_model u_vadc (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .vout_i (vout),
      .valid_o(vadc_valid),
      .data_o (vadc_data)
  );

  hm_iadc_model #(
      .NUM_PHASES  (NumPhases),
      .AMPS_PER_LSB(IadcAmpsPerCode)
  ) u_iadc (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .current_i(phase_current),
      .valid_o  (iadc_valid),
      .phase_o  (iadc_phase),
      .data_o   (iadc_data)
  );

  // RESULT BOOKKEEPING
  int errors;
  string test_name;
  longint unsigned noise_stream;  // +noise_stream selects the ADC noise sequences
  longint unsigned max_cycles;

  // Failures are counted and reported at the end, so one run lists all of them
  function automatic void fail(input string message);
    errors++;
    $display("ERROR: %0t %s", $time, message);
  endfunction

  function automatic void metric(input string name, input real value, input string unit,
                                 input string op, input real target);
    $display("TB_METRIC: %s %0.4f %s target %s %0.4f", name, value, unit, op, target);
  endfunction

  task automatic finish();
    if (dl_lost_codes != 0) fail($sformatf("%0d fine codes lost in the delay line", dl_lost_codes));
    $display("delay line: %0d strobes for a phase not driven high", dl_low_strobes);
    if (errors == 0) begin
      $display("TB_RESULT: PASS");
    end else begin
      $display("TB_RESULT: FAIL %0d errors", errors);
      $error("%s failed", test_name);
    end
    $finish;
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (max_cycles != 0 && cycle > max_cycles) begin
      fail($sformatf("watchdog: %s still running after %0d cycles", test_name, max_cycles));
      finish();
    end
  end

  // APB MASTER
  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic expect_error = 1'b0);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    if (pslverr != expect_error) begin
      fail($sformatf("APB write 0x%03h: pslverr %0b, expected %0b", addr, pslverr, expect_error));
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= addr;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    data = prdata;
    if (pslverr) fail($sformatf("APB read 0x%03h: pslverr", addr));
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // TARGET PORT
  task automatic send_target(input int unsigned code, input int unsigned slew);
    @(posedge clk);
    tgt_valid <= 1'b1;
    tgt_code  <= 12'(code);
    tgt_slew  <= 3'(slew);
    @(posedge clk);
    while (!tgt_ready) @(posedge clk);
    tgt_valid <= 1'b0;
  endtask

  task automatic wait_cycles(input longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_us(input real us);
    wait_cycles(longint'(us * 1000.0 / ClockNs));
  endtask

  // CONFIGURATION
  typedef struct {
    int unsigned nph;            // log2 of the phase count
    int unsigned min_on;
    int unsigned min_off;
    int unsigned max_on;
    int unsigned r_ll;
    logic        balance;
    int unsigned balance_shift;
    int unsigned trim_limit;
    int unsigned kp;
    int unsigned ki;
    int unsigned kd;
    int unsigned dfilt;
    logic        calibrate;
  } config_t;

  function automatic config_t default_config();
    config_t cfg;
    cfg.nph           = 4;
    cfg.min_on        = 2;
    cfg.min_off       = 2;
    cfg.max_on        = 512;
    cfg.r_ll          = LoadLineCode;
    cfg.balance       = 1'b1;
    cfg.balance_shift = 6;
    cfg.trim_limit    = 63;
    cfg.kp            = KpCode;
    cfg.ki            = KiCode;
    cfg.kd            = KdCode;
    cfg.dfilt         = DfiltShift;
    if ($test$plusargs("balance=0")) cfg.balance = 1'b0;
    void'($value$plusargs("balance_shift=%d", cfg.balance_shift));
    void'($value$plusargs("trim_limit=%d", cfg.trim_limit));
    if ($test$plusargs("loop=low_gain")) begin
      cfg.kp = KpLowCode;
      cfg.ki = KiLowCode;
      cfg.kd = KdLowCode;
      cfg.dfilt = 0;
    end
    void'($value$plusargs("kp=%d", cfg.kp));
    void'($value$plusargs("ki=%d", cfg.ki));
    void'($value$plusargs("kd=%d", cfg.kd));
    void'($value$plusargs("dfilt=%d", cfg.dfilt));
    cfg.calibrate = 1'b1;
    return cfg;
  endfunction

  // Calibration gain of a phase in the CALp format, 8 fraction bits
  function automatic int unsigned cal_gain_code(input int unsigned phase, input real scale = 1.0);
    return int'(256.0 * scale * IadcAmpsPerCode / CurrentUnitA / u_iadc.gain[phase] + 0.5);
  endfunction

  function automatic logic [NumPhases-1:0] active_mask(input int unsigned nph);
    logic [NumPhases-1:0] mask;
    int unsigned shed = 4 - nph;
    for (int p = 0; p < NumPhases; p++) mask[p] = ((p >> shed) << shed) == p;
    return mask;
  endfunction

  task automatic configure(input config_t cfg);
    logic [31:0] status;
    int unsigned polls = 0;

    apb_write(ADDR_VADC_CENTER, TargetCode);
    for (int p = 0; p < NumPhases; p++) begin
      if (cfg.calibrate) begin
        apb_write(ADDR_CAL0 + 12'(4 * p), (cal_gain_code(p) << CAL_GAIN_LSB) | (u_iadc.cal_offset(p
                  ) << CAL_OFFSET_LSB));
      end
    end

    // Bank 0 is in force out of reset, so the coefficients go to bank 1
    apb_write(ADDR_KP1, cfg.kp);
    apb_write(ADDR_KI1, cfg.ki);
    apb_write(ADDR_KD1, cfg.kd);
    apb_write(ADDR_DFILT1, cfg.dfilt);
    apb_write(ADDR_BANK, 1);
    apb_write(ADDR_PHASES, cfg.nph);
    apb_write(ADDR_TIMING,
              (cfg.max_on << TIMING_MAX_ON_LSB) | (cfg.min_off << TIMING_MIN_OFF_LSB) |
              (cfg.min_on << TIMING_MIN_ON_LSB));
    apb_write(ADDR_LOADLINE, cfg.r_ll);
    apb_write(ADDR_BALANCE,
              (cfg.trim_limit << BALANCE_LIMIT_LSB) |
              (cfg.balance_shift << BALANCE_SHIFT_LSB) | (32'(cfg.balance) << BALANCE_EN_BIT));
    apb_write(ADDR_APPLY, 1);

    // The copy comes at the next period start after the last window
    do begin
      wait_cycles(64);
      apb_read(ADDR_STATUS, status);
      polls++;
    end while ((status[STATUS_APPLY_PENDING_BIT] || status[STATUS_APPLY_ARMED_BIT]) && polls < 100);
    if (!status[STATUS_BANK_BIT] || status[2:0] != 3'(cfg.nph)) begin
      fail($sformatf("apply did not take effect, STATUS 0x%08h", status));
    end
  endtask

  // Starts the block in manual mode at the plant's preset duty, lets the ramp
  // reach the target, then hands over to the PID without a bump.
  task automatic start_loop(input int unsigned nph, input int unsigned code = TargetCode);
    real duty;
    real noise = 1.0;
    duty = u_plant.preset_duty(active_mask(nph));
    void'($value$plusargs("vadc_noise=%f", noise));
    u_vadc.start(TargetCode, noise, noise_stream);
    u_iadc.start(0.5, noise_stream);
    wait_cycles(2 * PeriodCycles);
    apb_write(ADDR_MANUAL_DUTY, 32'(longint'(duty * 262144.0 + 0.5)));
    apb_write(ADDR_CTRL, (1 << CTRL_EN_BIT) | (1 << CTRL_MANUAL_BIT));
    u_plant.set_hold(1'b0);
    send_target(code, 7);
    wait_us(3.0);
    apb_write(ADDR_CTRL, 1 << CTRL_EN_BIT);
  endtask

  // The delay line numbers cycles from the first falling edge after reset,
  // and the block's time base starts two rising edges after the release.
  longint unsigned release_cycle;

  task automatic reset_block();
    rst_n <= 1'b0;
    wait_cycles(4);
    @(negedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
    wait_cycles(4);
  endtask

  function automatic longint unsigned to_dl_cycle(input longint unsigned tb_cycle);
    return tb_cycle - release_cycle - 1;
  endfunction

  function automatic longint unsigned slot_of(input longint unsigned tb_cycle);
    return (tb_cycle - release_cycle - 2) / SlotCycles;
  endfunction

  function automatic int unsigned slot_position(input longint unsigned tb_cycle);
    return int'((tb_cycle - release_cycle - 2) % SlotCycles);
  endfunction

  // ON-TIME MEASUREMENTS
  // Time each phase was driven high through the delay line in the cycles
  // [start, start + count) of the delay-line numbering, in fine steps.
  task automatic measure_on_time(input longint unsigned start, input longint unsigned count,
                                 output longint unsigned on_time[NumPhases]);
    longint unsigned start_total[NumPhases];
    if (dl_cycle + 1 > start) begin
      fail($sformatf("on-time window at cycle %0d opened late, delay line at %0d", start, dl_cycle
           ));
    end
    while (dl_cycle + 1 < start) @(posedge clk);
    start_total = dl_on_total;
    while (dl_cycle + 1 < start + count) @(posedge clk);
    for (int p = 0; p < NumPhases; p++) on_time[p] = dl_on_total[p] - start_total[p];
  endtask

  // Widths of the first `count` pulses of every phase whose retarded fall is
  // in cycle start or later, in fine steps. Gives up after `limit` cycles.
  task automatic measure_pulses(
      input longint unsigned start, input int unsigned count, input longint unsigned limit,
      output longint unsigned width_sum[NumPhases], output int unsigned pulses[NumPhases]);
    int unsigned done;
    if (dl_cycle + 1 > start) begin
      fail($sformatf("pulse count at cycle %0d started late, delay line at %0d", start, dl_cycle));
    end
    for (int p = 0; p < NumPhases; p++) begin
      width_sum[p] = 0;
      pulses[p]    = 0;
    end
    while (dl_cycle + 1 < start) @(posedge clk);
    done = 0;
    while (done < NumPhases && dl_cycle + 1 < start + limit) begin
      @(posedge clk);
      for (int p = 0; p < NumPhases; p++) begin
        if (dl_fall[p] && pulses[p] < count) begin
          width_sum[p] += dl_fall_time[p] - dl_rise_time[p];
          pulses[p] += 1;
          if (pulses[p] == count) done++;
        end
      end
    end
  endtask

  // COMMON MEASUREMENTS
  // Largest deviation of an active phase's mean current from the mean of the
  // active phases, as a fraction of that mean.
  function automatic real current_spread(input logic [NumPhases-1:0] active);
    real mean = 0.0;
    real worst = 0.0;
    int  count = 0;
    for (int p = 0; p < NumPhases; p++) begin
      if (active[p]) begin
        mean += u_plant.mean_current(p);
        count++;
      end
    end
    mean = mean / real'(count);
    for (int p = 0; p < NumPhases; p++) begin
      if (active[p]) begin
        real deviation = u_plant.mean_current(p) / mean - 1.0;
        if (deviation < 0.0) deviation = -deviation;
        if (deviation > worst) worst = deviation;
      end
    end
    return worst;
  endfunction

  // Spread that equal duties give, from the phase resistances alone
  function automatic real resistive_spread(input logic [NumPhases-1:0] active);
    real mean = 0.0;
    real worst = 0.0;
    int  count = 0;
    for (int p = 0; p < NumPhases; p++) begin
      if (active[p]) begin
        mean += 1.0 / (SwitchOhm + u_plant.resistance[p]);
        count++;
      end
    end
    mean = mean / real'(count);
    for (int p = 0; p < NumPhases; p++) begin
      if (active[p]) begin
        real deviation = 1.0 / (SwitchOhm + u_plant.resistance[p]) / mean - 1.0;
        if (deviation < 0.0) deviation = -deviation;
        if (deviation > worst) worst = deviation;
      end
    end
    return worst;
  endfunction

  // Plant currents beside the block's own view of them
  task automatic print_currents(input logic [NumPhases-1:0] active);
    logic [31:0] sensed;
    logic [31:0] trim;
    for (int p = 0; p < NumPhases; p++) begin
      if (active[p]) begin
        apb_read(ADDR_I_PHASE_AVG0 + 12'(4 * p), sensed);
        apb_read(ADDR_TRIM0 + 12'(4 * p), trim);
        $display(
            "  phase %2d  L %6.1f nH  DCR %6.4f mOhm  mean %8.3f A  sensed %8.3f A  trim %8.3f", p,
            u_plant.inductance[p] * 1.0e9, u_plant.resistance[p] * 1.0e3, u_plant.mean_current(p),
            0.25 * real'($signed(sensed)), real'($signed(trim)) / 256.0);
      end
    end
  endtask

  // Optional trace of the plant, one line every +trace_cycles, and of the
  // pins from +pins_from for +pins_count cycles
  longint unsigned trace_cycles;
  longint unsigned pins_from;
  longint unsigned pins_count;

  initial begin
    trace_cycles = 0;
    pins_from = 0;
    pins_count = 0;
    void'($value$plusargs("trace_cycles=%d", trace_cycles));
    void'($value$plusargs("pins_from=%d", pins_from));
    void'($value$plusargs("pins_count=%d", pins_count));
  end

  always @(negedge clk) begin
    if (cycle >= pins_from && cycle < pins_from + pins_count) begin
      $display("pins: cycle %0d slot %0d.%02d  pwm %016b  en %04h  strobe %0b phase %2d code %2d",
               cycle, slot_of(cycle) % 16, slot_position(cycle), phase_pwm, phase_en, fine_strobe,
               fine_phase, fine_code);
    end
  end

  always @(posedge clk) begin
    if (trace_cycles != 0 && cycle % trace_cycles == 0) begin
      $display("trace: %8.3f us  vout %8.4f mV  total %8.2f A  load %8.2f A  i0 %7.3f A  high %0d",
               real'(cycle) * ClockNs / 1000.0, vout * 1.0e3, total_current, load_current,
               phase_current[0], $countones(phase_pwm & phase_en));
      if ($test$plusargs("trace_phases")) begin
        automatic string line = "trace phases:";
        for (int p = 0; p < NumPhases; p++) line = {line, $sformatf(" %6.2f", phase_current[p])};
        $display("%s", line);
      end
    end
  end

  `include "tb_plant_tests.svh"

  // MAIN
  initial begin
    rst_n        = 1'b0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    pprot        = '0;
    tgt_valid    = 1'b0;
    tgt_code     = '0;
    tgt_slew     = '0;
    stage_fault  = '0;
    twin_on      = 1'b0;
    twin_perturb = 1'b0;
    twin_bias    = 0;
    errors       = 0;
    max_cycles   = 2_000_000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regulation";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    noise_stream = 0;
    void'($value$plusargs("noise_stream=%d", noise_stream));
    #1;
    run_test(test_name);
    finish();
  end

endmodule
