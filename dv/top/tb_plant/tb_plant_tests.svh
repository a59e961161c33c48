// Target and corner tests of tb_plant, included inside the module.

// REGULATION
// Average rail voltage against the load-line reference at full load.
task automatic test_regulation();
  config_t cfg = default_config();
  real load = 600.0;
  real settle_us = 100.0;
  real measure_us = 500.0;
  real reference;
  real average;
  real error_mv;

  void'($value$plusargs("load=%f", load));
  void'($value$plusargs("settle_us=%f", settle_us));
  void'($value$plusargs("measure_us=%f", measure_us));
  reference = TargetV - LoadLineOhm * load;

  u_plant.preset(reference, load);
  reset_block();
  configure(cfg);
  start_loop(cfg.nph);
  wait_us(settle_us);
  u_plant.clear_averages();
  wait_us(measure_us);

  average  = u_plant.mean_vout();
  error_mv = (average - reference) * 1000.0;
  $display("regulation: load %0.1f A, reference %0.4f mV, average %0.4f mV", u_plant.mean_load(),
           reference * 1000.0, average * 1000.0);
  metric("regulation_error", error_mv < 0.0 ? -error_mv : error_mv, "mV", "<=", 0.5);
  if (error_mv > 0.5 || error_mv < -0.5) fail($sformatf("regulation error %0.4f mV", error_mv));
endtask

// Event counters of the modulator over a measurement, per period
task automatic report_counters(input longint unsigned cycles);
  logic [31:0] clips;
  logic [31:0] limits;
  logic [31:0] runts;
  real periods = real'(cycles) / real'(PeriodCycles);
  apb_read(ADDR_CNT_CLIP, clips);
  apb_read(ADDR_CNT_LIMIT, limits);
  apb_read(ADDR_CNT_RUNT, runts);
  $display("counters: %0.2f clips, %0.2f limited commands, %0.2f runts a period",
           real'(clips[15:0]) / periods, real'(limits[15:0]) / periods,
           real'(runts[15:0]) / periods);
endtask

// CURRENT BALANCE
// Peak-to-peak of every active phase's trim while the balance window runs,
// from TRIMp read every TrimSamplePeriods periods. The worst phase is reported.
localparam int unsigned TrimSamplePeriods = 2;

task automatic measure_trim_wander(input logic [NumPhases-1:0] active, ref bit done,
                                   output real worst);
  real low[NumPhases];
  real high[NumPhases];
  real trim;
  logic [31:0] value;
  int samples = 0;
  string line = "";

  for (int p = 0; p < NumPhases; p++) begin
    low[p]  = 1.0e9;
    high[p] = -1.0e9;
  end
  while (!done) begin
    for (int p = 0; p < NumPhases; p++) begin
      if (!active[p]) continue;
      apb_read(ADDR_TRIM0 + 12'(4 * p), value);
      trim = real'($signed(value)) / 256.0;
      if (trim < low[p]) low[p] = trim;
      if (trim > high[p]) high[p] = trim;
    end
    samples++;
    wait_cycles(TrimSamplePeriods * PeriodCycles - 3 * NumPhases);
  end
  worst = 0.0;
  for (int p = 0; p < NumPhases; p++) begin
    if (!active[p]) continue;
    line = {line, $sformatf(" %0.1f", high[p] - low[p])};
    if (high[p] - low[p] > worst) worst = high[p] - low[p];
  end
  $display("trim wander over %0d samples, peak to peak per phase in fine steps:%s", samples, line);
endtask

// Spread of the per-phase mean currents over a window, against the target
task automatic measure_balance(input logic [NumPhases-1:0] active, input real measure_us,
                               input string name);
  longint unsigned start_cycle;
  real spread;
  real wander;
  bit done;

  apb_write(ADDR_CNT_CLEAR, 32'h3F);
  u_plant.clear_averages();
  start_cycle = cycle;
  done = 1'b0;
  fork
    begin
      wait_us(measure_us);
      done = 1'b1;
    end
    measure_trim_wander(active, done, wander);
  join
  report_counters(cycle - start_cycle);
  $display("TB_METRIC: %s_trim_wander %0.4f fine_steps reported", name, wander);

  spread = current_spread(active);
  print_currents(active);
  $display("%s: spread %0.3f %%, equal duties would give %0.3f %%, rail %0.4f mV at %0.1f A", name,
           100.0 * spread, 100.0 * resistive_spread(active), u_plant.mean_vout() * 1.0e3,
           u_plant.mean_load());
  metric(name, 100.0 * spread, "%", "<=", 3.0);
  if (spread > 0.03) fail($sformatf("%s: spread %0.3f %%", name, 100.0 * spread));
endtask

// Spread with the mismatch of the plant, at the regulation load and noise
task automatic test_balance(input int unsigned nph);
  config_t cfg = default_config();
  logic [NumPhases-1:0] active;
  real load = 600.0;
  real settle_us = 300.0;
  real measure_us = 1000.0;
  real reference;

  void'($value$plusargs("load=%f", load));
  void'($value$plusargs("settle_us=%f", settle_us));
  void'($value$plusargs("measure_us=%f", measure_us));
  cfg.nph   = nph;
  active    = active_mask(nph);
  reference = TargetV - LoadLineOhm * load;

  u_plant.preset(reference, load, active);
  reset_block();
  configure(cfg);
  start_loop(cfg.nph);
  wait_us(settle_us);
  measure_balance(
      active, measure_us, $sformatf(
      "balance_%0d_phases%s", 1 << nph, $test$plusargs("loop=low_gain") ? "_low_gain" : ""));
endtask

// SHED AND ADD
// Changes the phase count with an apply and waits until it is in force
task automatic apply_phases(input int unsigned nph);
  logic [31:0] status;
  int unsigned polls = 0;

  apb_write(ADDR_PHASES, nph);
  apb_write(ADDR_APPLY, 1);
  do begin
    wait_cycles(64);
    apb_read(ADDR_STATUS, status);
    polls++;
  end while ((status[STATUS_APPLY_PENDING_BIT] || status[STATUS_APPLY_ARMED_BIT]) && polls < 100);
  if (status[2:0] != 3'(nph))
    fail($sformatf("shed: %0d phases not in force, STATUS 0x%08h", 1 << nph, status));
endtask

// A fault latched during a shed or an add stops the loop, and the current sink
// then holds the rail below zero with every phase current near its share.
task automatic check_no_fault(input string step);
  logic [31:0] value;
  apb_read(ADDR_FAULT_STS, value);
  if (value != 0) fail($sformatf("shed: fault 0x%02h latched after the %s", value, step));
endtask

// Sheds from 16 to 8 phases and adds back at full load. The added phases start
// with no current and a zero trim, so the kept phases run at the negative trim
// limit and the added ones at the positive limit until their currents meet.
// After the add the trims are read every TrimRecordPeriods periods. The mean
// trim of the added phases less that of the kept phases has settled at the
// first record from which it stays within 20 % of the span between the trim
// limits of its final value, the mean of the last quarter of the records.
// The band is that wide because the difference keeps wandering by about 15
// fine steps over hundreds of periods under one LSB of voltage noise.
localparam int unsigned TrimRecordPeriods = 8;
localparam int unsigned TrimRecords = 256;

task automatic test_shed_balance();
  config_t cfg = default_config();
  logic [NumPhases-1:0] active;
  logic [NumPhases-1:0] kept = active_mask(3);
  real load = 600.0;
  real settle_us = 300.0;
  real measure_us = 1000.0;
  real trims[NumPhases];
  real difference[TrimRecords];
  real final_difference;
  real band;
  logic [31:0] value;
  int settled;
  string line;

  void'($value$plusargs("load=%f", load));
  void'($value$plusargs("settle_us=%f", settle_us));
  void'($value$plusargs("measure_us=%f", measure_us));
  if (!$test$plusargs("max_cycles=")) max_cycles = 4_000_000;
  active = active_mask(4);
  u_plant.preset(TargetV - LoadLineOhm * load, load, active);
  reset_block();
  configure(cfg);
  start_loop(cfg.nph);
  wait_us(settle_us);

  // Shed to 8 phases
  apply_phases(3);
  active = kept;
  wait_us(settle_us);
  measure_balance(active, measure_us, "shed_balance_8_phases");
  check_no_fault("shed");

  // Add back and record the trims
  apply_phases(4);
  active = active_mask(4);
  for (int record = 0; record < TrimRecords; record++) begin
    wait_cycles(TrimRecordPeriods * PeriodCycles - 16 * 4);
    difference[record] = 0.0;
    for (int p = 0; p < NumPhases; p++) begin
      apb_read(ADDR_TRIM0 + 12'(4 * p), value);
      trims[p] = real'($signed(value)) / 256.0;
      difference[record] += (kept[p] ? -trims[p] : trims[p]) / 8.0;
    end
    if (record % 16 == 15) begin
      line = $sformatf(
          "shed: %4d periods after the add, difference %7.2f, trims",
          (record + 1) * TrimRecordPeriods,
          difference[record]
      );
      for (int p = 0; p < NumPhases; p++) line = {line, $sformatf(" %6.2f", trims[p])};
      $display("%s", line);
    end
  end

  final_difference = 0.0;
  for (int record = 3 * TrimRecords / 4; record < TrimRecords; record++) begin
    final_difference += difference[record] / real'(TrimRecords / 4);
  end
  band = 0.2 * 2.0 * real'(cfg.trim_limit);
  settled = 0;
  for (int record = 0; record < TrimRecords; record++) begin
    if (difference[record] > final_difference + band || difference[record] < final_difference - band)
      settled = record + 1;
  end
  $display("shed: final difference %0.2f fine steps, band %0.2f", final_difference, band);
  metric("shed_settle_periods", real'(settled * TrimRecordPeriods), "periods", "<=",
         real'(3 * TrimRecords / 4 * TrimRecordPeriods));
  if (settled > 3 * TrimRecords / 4) begin
    fail($sformatf(
         "shed: trims not settled within %0d periods of the add",
         3 * TrimRecords / 4 * TrimRecordPeriods
         ));
  end

  // Balance again at 16 phases
  measure_balance(active, measure_us, "shed_balance_16_phases");
  check_no_fault("add");
endtask

// BALANCE DIRECTION
// A calibration gain 25 % high makes one phase read about 9 A above the
// others. Its trim must go negative and shorten that phase's own on-time at
// the pins, and every trim must point towards the mean.
task automatic test_balance_map();
  config_t cfg = default_config();
  int unsigned target_phase = 5;
  int unsigned periods = 80;
  int unsigned d = 1536;
  longint unsigned applied;
  longint unsigned on_time[NumPhases];
  logic [31:0] value;
  real trim[NumPhases];
  real sensed[NumPhases];
  int unsigned noise = 0;
  longint unsigned state = 64'd5;
  real mean;
  real deviation;
  int unsigned shortest;

  void'($value$plusargs("map_phase=%d", target_phase));
  void'($value$plusargs("map_periods=%d", periods));
  void'($value$plusargs("map_d=%d", d));
  void'($value$plusargs("map_noise=%d", noise));
  u_plant.preset(TargetV - LoadLineOhm * 600.0, 600.0);
  reset_block();
  configure(cfg);
  apb_write(ADDR_FAULT_EN, 0);
  apb_write(ADDR_CAL0 + 12'(4 * target_phase), (cal_gain_code(target_phase, 1.25
            ) << CAL_GAIN_LSB) | (u_iadc.cal_offset(target_phase) << CAL_OFFSET_LSB));
  u_iadc.start(0.5);
  apply_manual(d, applied);
  apb_write(ADDR_CTRL, (1 << CTRL_EN_BIT) | (1 << CTRL_MANUAL_BIT));
  wait_cycles(periods * PeriodCycles);

  // The plant stays held, so the sensed currents stay put. With +map_noise
  // the manual command moves by up to that many fine steps every slot.
  fork
    measure_on_time(to_dl_cycle(cycle + 2 * SlotCycles), 16 * PeriodCycles, on_time);
    if (noise != 0) begin
      for (int slot = 0; slot < 16 * 16 + 4; slot++) begin
        apb_write(ADDR_MANUAL_DUTY, 32'(d + next_random(state) % (2 * noise + 1) - noise) << 4);
        wait_cycles(SlotCycles - 4);
      end
    end
  join
  shortest = 0;
  for (int p = 0; p < NumPhases; p++) begin
    apb_read(ADDR_TRIM0 + 12'(4 * p), value);
    trim[p] = real'($signed(value)) / 256.0;
    apb_read(ADDR_I_PHASE_AVG0 + 12'(4 * p), value);
    sensed[p] = 0.25 * real'($signed(value));
    deviation = real'(on_time[p]) / 16.0 - real'(d);
    $display("balance_map: phase %2d  sensed %7.2f A  trim %7.3f  on-time %8.3f beyond the command",
             p, sensed[p], trim[p], deviation);
    if (on_time[p] < on_time[shortest]) shortest = p;
  end
  // Every phase that reads clearly off the mean is trimmed towards it
  mean = 0.0;
  for (int p = 0; p < NumPhases; p++) mean += sensed[p] / real'(NumPhases);
  for (int p = 0; p < NumPhases; p++) begin
    if ((sensed[p] > mean + 1.0 && trim[p] > 0.0) || (sensed[p] < mean - 1.0 && trim[p] < 0.0)) begin
      fail($sformatf(
           "balance_map: phase %0d reads %0.2f A against a mean of %0.2f A, trim %0.3f",
           p,
           sensed[p],
           mean,
           trim[p]
           ));
    end
  end
  if (trim[target_phase] > -8.0) begin
    fail($sformatf(
         "balance_map: trim of phase %0d is %0.3f, expected below -8",
         target_phase,
         trim[target_phase]
         ));
  end
  if (shortest != target_phase) begin
    fail($sformatf(
         "balance_map: phase %0d has the shortest on-time, expected phase %0d",
         shortest,
         target_phase
         ));
  end
endtask

// LATENCY
// The twin gets one voltage sample moved by bias LSBs. The first cycle in
// which the two blocks' pins differ gives the latency from the sample.
task automatic test_latency();
  config_t cfg = default_config();
  int bias = -200;
  real load = 100.0;
  longint unsigned sample_cycle;
  longint unsigned change_cycle;
  longint unsigned count_cycle;
  int reference_high;
  int twin_high;
  int latency;
  int slots;

  void'($value$plusargs("bias=%d", bias));
  void'($value$plusargs("load=%f", load));
  twin_on = 1'b1;
  u_plant.preset(TargetV - LoadLineOhm * load, load);
  reset_block();
  configure(cfg);
  start_loop(cfg.nph);
  wait_us(10.0);

  // The two blocks must agree before the perturbation
  for (int step = 0; step < PeriodCycles; step++) begin
    @(negedge clk);
    if (phase_pwm != twin_pwm || phase_en != twin_en || fine_strobe != twin_strobe) begin
      fail($sformatf("latency: the twin differs in cycle %0d before the perturbation", cycle));
      return;
    end
  end

  // Arm the twin for the next sample
  while (!vadc_valid) @(negedge clk);
  @(negedge clk);
  while (!vadc_valid) @(negedge clk);
  sample_cycle = cycle;
  twin_bias    = bias;
  twin_perturb = 1'b1;
  @(negedge clk);
  twin_perturb = 1'b0;

  // Compare the pins cycle by cycle
  change_cycle = 0;
  count_cycle  = 0;
  for (int step = 0; step < 4 * SlotCycles && count_cycle == 0; step++) begin
    if (change_cycle == 0 && (phase_pwm != twin_pwm || phase_en != twin_en ||
                              fine_strobe != twin_strobe ||
                              (fine_strobe && (fine_phase != twin_phase || fine_code != twin_code))))
        begin
      change_cycle = cycle;
    end
    reference_high = $countones(phase_pwm & phase_en);
    twin_high = $countones(twin_pwm & twin_en);
    if (reference_high != twin_high) count_cycle = cycle;
    @(negedge clk);
  end
  if (change_cycle == 0) begin
    fail("latency: the perturbed sample changed no pin within four slots");
    return;
  end

  latency = int'(change_cycle - sample_cycle);
  $display("latency: sample in cycle %0d (slot position %0d), pins differ in cycle %0d",
           sample_cycle, slot_position(sample_cycle), change_cycle);
  metric("latency_edge", real'(latency), "cycles", "<=", 10.0);
  if (latency > 10) fail($sformatf("latency %0d cycles", latency));
  if (count_cycle == 0) begin
    fail("latency: the perturbation did not change the on-phase count");
    return;
  end
  slots = int'(slot_of(count_cycle) - slot_of(sample_cycle));
  $display("latency: %0d phases high in the block and %0d in the twin in cycle %0d",
           reference_high, twin_high, count_cycle);
  metric("latency_k_change_slot", real'(slots), "slots", "==", 0.0);
  if (slots != 0) fail($sformatf("on-phase count changed %0d slots after the sample", slots));
endtask

// LATENCY SWEEP
// Proportional gain only, so every sample sets its own command. The twin takes
// the step at one sample and keeps it, the block stays at the first level.
// Every command pair is at least two k apart at 16 and at 8 phases, so the
// count of high phases must differ once the step reaches the pins.
localparam int unsigned SweepKp = 32768;  // 32.0, 64 fine steps of command per sample LSB
localparam int unsigned SamplePipeline = 9;  // sample to pins, microarchitecture Latency table

function automatic logic twins_differ();
  return phase_pwm != twin_pwm || phase_en != twin_en || fine_strobe != twin_strobe ||
      (fine_strobe && (fine_phase != twin_phase || fine_code != twin_code));
endfunction

// Sample that the double-precision model turns into the command nearest to level
function automatic int sample_for(input hm_loop_model model, input int unsigned level);
  int  best = 0;
  real best_error = 1.0e9;
  for (int sample = -512; sample < 512; sample += 1) begin
    real rail = real'(TargetCode + 2 * sample);
    real error = model.step(real'(TargetCode), rail) / 16.0 - real'(level);
    if (error < 0.0) error = -error;
    if (error < best_error) begin
      best_error = error;
      best = sample;
    end
  end
  return best;
endfunction

function automatic int unsigned window_position(input longint unsigned tb_cycle,
                                                input int unsigned window_slots);
  return int'(slot_of(tb_cycle) % window_slots) * SlotCycles + slot_position(tb_cycle);
endfunction

task automatic test_latency_sweep();
  config_t cfg = default_config();
  hm_loop_model model;
  int unsigned levels[5][2] = '{
      '{128, 15424},
      '{256, 11520},
      '{256, 4352},
      '{3008, 9024},
      '{9024, 256}
  };
  int unsigned window_slots;
  int unsigned model_offset;
  int worst_edge = 0;
  int worst_slots = 0;

  void'($value$plusargs("phases=%d", cfg.nph));
  window_slots = 1 << (4 - cfg.nph);
  cfg.r_ll = 0;
  cfg.balance = 1'b0;
  cfg.calibrate = 1'b0;
  cfg.kp = SweepKp;
  cfg.ki = 0;
  cfg.kd = 0;
  cfg.dfilt = 0;
  model = new(cfg.kp, 0, 0, 16.0 * 32.0 * real'(512 - cfg.min_off));
  twin_on = 1'b1;
  u_plant.preset(TargetV, 0.0);
  reset_block();
  configure(cfg);
  apb_write(ADDR_FAULT_EN, 0);
  u_vadc.set_override(1'b1, sample_for(model, levels[0][0]));
  u_vadc.start(TargetCode, 0.0);
  apb_write(ADDR_CTRL, 1 << CTRL_EN_BIT);
  send_target(TargetCode, 7);
  begin
    logic [31:0] ramp;
    do begin
      wait_cycles(SlotCycles);
      apb_read(ADDR_RAMP, ramp);
    end while (ramp[RAMP_BUSY_BIT]);
  end

  // Model cycle that puts a sample at slot position 0
  @(negedge clk);
  while (!vadc_valid) @(negedge clk);
  model_offset = (u_vadc.sample_cycle + SlotCycles - slot_position(cycle)) % SlotCycles;

  foreach (levels[level]) begin
    int from_sample = sample_for(model, levels[level][0]);
    int to_sample = sample_for(model, levels[level][1]);
    int case_edge = 0;
    int case_slots = 0;
    int edge_position = 0;
    int first_late = -1;
    int unsigned late = 0;

    for (int unsigned position = 0; position < window_slots * SlotCycles; position++) begin
      longint unsigned sample_cycle;
      longint unsigned edge_cycle = 0;
      longint unsigned count_cycle = 0;
      int agreed = 0;
      int slots;

      // Both blocks at the first level for a whole period
      u_vadc.set_override(1'b1, from_sample);
      u_vadc.move_samples(model_offset + position);
      for (int step = 0; step < 8 * PeriodCycles && agreed < PeriodCycles; step++) begin
        @(negedge clk);
        agreed = twins_differ() ? 0 : agreed + 1;
      end
      if (agreed < PeriodCycles) begin
        fail($sformatf("latency_sweep: the twin differs at %0d", levels[level][0]));
        return;
      end

      // Step the twin at the sample in this window position
      while (!vadc_valid || window_position(cycle, window_slots) != position) @(negedge clk);
      sample_cycle = cycle;
      twin_bias    = to_sample - from_sample;
      twin_perturb = 1'b1;
      for (int step = 0; step < 4 * window_slots * SlotCycles && count_cycle == 0; step++) begin
        logic port_differs = fine_strobe != twin_strobe ||
            (fine_strobe && (fine_phase != twin_phase || fine_code != twin_code));
        @(negedge clk);
        if (edge_cycle == 0 && (port_differs || phase_pwm != twin_pwm || phase_en != twin_en)) begin
          edge_cycle = cycle;
        end
        if ($countones(phase_pwm & phase_en) != $countones(twin_pwm & twin_en)) begin
          count_cycle = cycle;
        end
      end
      twin_perturb = 1'b0;

      if (edge_cycle == 0 || count_cycle == 0) begin
        fail($sformatf(
             "latency_sweep: %0d to %0d at window cycle %0d moved no %s",
             levels[level][0],
             levels[level][1],
             position,
             edge_cycle == 0 ? "edge" : "count"
             ));
        continue;
      end
      if (int'(edge_cycle - sample_cycle) > case_edge) begin
        case_edge = int'(edge_cycle - sample_cycle);
        edge_position = position;
      end
      slots = int'(slot_of(count_cycle) - slot_of(sample_cycle + SamplePipeline));
      if (slots > case_slots) case_slots = slots;
      if (slots != 0) begin
        late++;
        if (first_late < 0) first_late = position;
      end
    end

    $display("latency_sweep: %0d phases, %0d to %0d (samples %0d to %0d)", 1 << cfg.nph,
             levels[level][0], levels[level][1], from_sample, to_sample);
    $display("latency_sweep:   edge at most %0d cycles after the sample (window cycle %0d)",
             case_edge, edge_position);
    $display("latency_sweep:   count late by up to %0d slots for %0d of %0d sample cycles",
             case_slots, late, window_slots * SlotCycles);
    if (first_late >= 0) $display("latency_sweep:   first late at window cycle %0d", first_late);
    if (case_edge > 10) begin
      fail($sformatf(
           "latency_sweep: %0d to %0d moves an edge %0d cycles after the sample",
           levels[level][0],
           levels[level][1],
           case_edge
           ));
    end
    if (late != 0) begin
      fail($sformatf(
           "latency_sweep: %0d to %0d changes the count after the slot the sample reaches",
           levels[level][0],
           levels[level][1]
           ));
    end
    if (case_edge > worst_edge) worst_edge = case_edge;
    if (case_slots > worst_slots) worst_slots = case_slots;
  end

  metric("latency_sweep_edge", real'(worst_edge), "cycles", "<=", 10.0);
  metric("latency_sweep_count_slot", real'(worst_slots), "slots", "==", 0.0);
endtask

// EDGE ACCURACY
// Manual duty, 16 phases, zero trim, balance off. Each command is measured
// over the period that starts where it is applied at the pins.
localparam int unsigned ApplyOffset = 8;  // pins follow cycle 4 of the slot by four cycles

int unsigned edge_worst;
int unsigned edge_checked;
int unsigned edge_phase_checked;
int unsigned edge_phase_worst;
int unsigned runt_periods = 512;
int unsigned edge_pulse;  // minimum pulse P of the edge settings, fine steps
logic runt_carry_left;  // a runt command ran since the carries were last known to be 0

// Periods after a runt command until every carry is 0 at command d, from the
// modulator document (Delivery of a runt carry). A carry lies in [-P/2, P/2),
// and at P < d < 3P/2 a slot needs up to n + 1 windows, with
// n = ceil((3P/2 - d) / (d - P)), before its carry is 0. At d = P a negative
// carry stays, but every window then delivers exactly P.
function automatic int unsigned carry_settle_periods(input int unsigned d);
  if (d > edge_pulse && 2 * d < 3 * edge_pulse) begin
    return (3 * edge_pulse / 2 - d + (d - edge_pulse) - 1) / (d - edge_pulse) + 1;
  end
  return 1;
endfunction

// Fixed random sample of distinct commands off the MSB boundaries for the
// per-phase check. A larger sample starts with the same commands.
int unsigned sample_size = 48;
int unsigned random_commands[$];

function automatic void draw_random_commands();
  longint unsigned state = 64'd16384;
  random_commands.delete();
  while (random_commands.size() < sample_size) begin
    int unsigned d = int'(next_random(state) % 16352) + 32;
    if (d % 1024 != 0 && !in_random_sample(d)) random_commands.push_back(d);
  end
endfunction

function automatic logic in_random_sample(input int unsigned d);
  foreach (random_commands[i]) begin
    if (random_commands[i] == d) return 1'b1;
  end
  return 1'b0;
endfunction

// Writes the manual duty and returns the cycle in which it reaches the pins
task automatic apply_manual(input int unsigned d, output longint unsigned applied);
  longint unsigned access;
  apb_write(ADDR_MANUAL_DUTY, 32'(d) << 4);
  access  = cycle - 1;
  applied = release_cycle + 2 + SlotCycles * (slot_of(access) + 1) + ApplyOffset;
  if (slot_position(access) == SlotCycles - 1) applied += SlotCycles;
endtask

function automatic string phase_list(input longint unsigned values[NumPhases]);
  string line = "";
  for (int p = 0; p < NumPhases; p++) line = {line, $sformatf(" %0d", values[p])};
  return line;
endfunction

// From the cycle a command reaches the pins, every phase's next pulse must
// have the commanded width, so the total over one period is 16 d. We take
// each phase's first pulse that falls from that cycle on, and not the time
// driven high in the next 512 cycles: after a change of k the rises move by a
// window, and 15 or 17 pulses fall in those cycles. A runt command skips
// pulses, and its total is the time driven high over 512 periods. Every phase
// keeps its own carry within half a minimum pulse, so the carries can move the
// total by at most 16 x 32 fine steps, one step a period over 512 periods.
// After a runt command the period measured is the first in which no carry
// from it remains, which at d = 33 is the seventeenth.
task automatic check_command(input int unsigned d);
  longint unsigned applied;
  longint unsigned width_sum[NumPhases];
  int unsigned pulses[NumPhases];
  longint unsigned total;
  int unsigned periods;
  int unsigned deviation;
  int unsigned settle;
  longint signed difference;

  apply_manual(d, applied);
  if (d >= FineSteps) begin
    periods = 1;
    settle  = 0;
    if (runt_carry_left && d >= edge_pulse) begin
      settle = carry_settle_periods(d);
      if (d > edge_pulse) runt_carry_left = 1'b0;
    end
    measure_pulses(to_dl_cycle(applied + settle * PeriodCycles), 1, 2 * PeriodCycles, width_sum,
                   pulses);
  end else begin
    periods = (d == 0) ? 1 : runt_periods;
    measure_on_time(to_dl_cycle(applied), periods * PeriodCycles, width_sum);
    for (int p = 0; p < NumPhases; p++) pulses[p] = 1;
  end
  total = 0;
  for (int p = 0; p < NumPhases; p++) begin
    total += width_sum[p];
    if (pulses[p] != 1) fail($sformatf("edge: d %0d, no pulse on phase %0d", d, p));
  end
  difference = longint'(total) - longint'(periods) * 16 * longint'(d);
  if (difference < 0) difference = -difference;
  deviation = int'((difference + periods - 1) / periods);
  if (deviation > edge_worst) edge_worst = deviation;
  edge_checked++;
  if (difference > longint'(periods)) begin
    fail($sformatf(
         "edge: d %0d, on-time %0d fine steps over %0d periods, expected %0d",
         d,
         total,
         periods,
         periods * 16 * d
         ));
    $display(
        "edge: command at the pins in cycle %0d (slot %0d.%02d), measured from %0d periods later",
        applied, slot_of(applied) % 16, slot_position(applied), settle);
    $display("edge: per phase%s", phase_list(width_sum));
  end

  // Per-phase check over the next 16 pulses
  if (d >= FineSteps && (d % 1024 == 0 || in_random_sample(d))) begin
    measure_pulses(to_dl_cycle(cycle + 1), 16, 17 * PeriodCycles, width_sum, pulses);
    for (int p = 0; p < NumPhases; p++) begin
      difference = longint'(width_sum[p]) - 16 * longint'(d);
      if (difference < 0) difference = -difference;
      if (difference > edge_phase_worst) edge_phase_worst = int'(difference);
      if (difference > 1 || pulses[p] != 16) begin
        fail($sformatf(
             "edge: d %0d phase %0d, %0d pulses, on-time %0d over 16 periods, expected %0d",
             d,
             p,
             pulses[p],
             width_sum[p],
             16 * d
             ));
      end
    end
    edge_phase_checked++;
  end
endtask

task automatic step_to_command(input int unsigned d, input logic settle_before);
  longint unsigned applied;
  if (settle_before && d > 0) begin
    apply_manual(d - 1, applied);
    if (d - 1 > 0 && d - 1 < edge_pulse) runt_carry_left = 1'b1;
    while (cycle < applied + PeriodCycles) @(posedge clk);
  end
  check_command(d);
  if (d > 0 && d < edge_pulse) runt_carry_left = 1'b1;
endtask

task automatic test_edge();
  config_t cfg = default_config();
  int unsigned first = 0;
  int unsigned last = 16383;
  int unsigned stride = 1;

  void'($value$plusargs("d_first=%d", first));
  void'($value$plusargs("d_last=%d", last));
  void'($value$plusargs("d_stride=%d", stride));
  void'($value$plusargs("runt_periods=%d", runt_periods));
  void'($value$plusargs("sample_size=%d", sample_size));

  // The watchdog scales with the range unless it is given
  if (!$test$plusargs("max_cycles=")) begin
    longint unsigned commands = (last - first) / stride + 1;
    max_cycles = 200_000 + commands * 3 * PeriodCycles + 32 * (runt_periods + 4) * PeriodCycles +
        (16 + sample_size) * 18 * PeriodCycles + 64 * PeriodCycles;
  end
  cfg.min_on  = 0;
  cfg.min_off = 0;
  cfg.max_on  = 512;
  cfg.balance = 1'b0;
  cfg.r_ll    = 0;
  edge_pulse = (cfg.min_on == 0 ? 1 : cfg.min_on) * FineSteps;
  runt_carry_left = 1'b0;
  draw_random_commands();
  edge_worst         = 0;
  edge_checked       = 0;
  edge_phase_checked = 0;
  edge_phase_worst   = 0;

  // The plant stays held, only the delay line matters here
  u_plant.preset(0.0, 0.0);
  reset_block();
  configure(cfg);
  apb_write(ADDR_FAULT_EN, 0);
  apb_write(ADDR_OC_CFG, 32'h0004_07FF);
  apb_write(ADDR_MANUAL_DUTY, 0);
  apb_write(ADDR_CTRL, (1 << CTRL_EN_BIT) | (1 << CTRL_MANUAL_BIT));
  wait_cycles(PeriodCycles);

  // Each measured command follows its lower neighbour, which is applied for a
  // period first unless the sweep just measured it, so every step is one LSB.
  if ($test$plusargs("random_sample")) begin
    for (int unsigned i = 0; i < sample_size; i++) begin
      step_to_command(random_commands[i], 1'b1);
    end
  end else begin
    for (int unsigned d = first; d <= last; d += stride) begin
      step_to_command(d, stride > 1 || d == first);
      if (d % 1024 == 0) $display("edge: d %0d, worst deviation so far %0d", d, edge_worst);
    end
  end
  $display("edge: %0d commands, %0d with the per-phase check", edge_checked, edge_phase_checked);
  metric("edge_accuracy_worst", real'(edge_worst), "fine_steps", "<=", 1.0);
  if (edge_phase_checked != 0) begin
    metric("edge_phase_worst", real'(edge_phase_worst), "fine_steps", "<=", 1.0);
  end
endtask

// VOLTAGE STEP DURING BOOST
// A load step starts a boost, and a target step arrives while it runs.
task automatic test_boost_step();
  config_t cfg = default_config();
  int unsigned boost_threshold = 120;  // 30 mV
  int unsigned boost_cycles = 96;
  int unsigned new_target = 3120;  // 0.78 V
  longint unsigned boost_seen;
  longint unsigned taken;
  longint unsigned boost_end;
  logic [31:0] value;
  real reference;
  real average;

  u_plant.preset(TargetV - LoadLineOhm * 100.0, 100.0);
  reset_block();
  configure(cfg);
  apb_write(ADDR_BOOST_CFG, boost_threshold);
  apb_write(ADDR_BOOST_TIME, (512 << BOOST_HOLDOFF_LSB) | boost_cycles);

  // OV at 1.0 V, since the step response overshoots the new target
  apb_write(ADDR_OVUV, 4000 << OVUV_OV_LSB);
  start_loop(cfg.nph);
  wait_us(20.0);

  // Load step, then wait for every phase high at the pins
  u_plant.set_load(600.0);
  boost_seen = 0;
  for (int step = 0; step < 4 * PeriodCycles && boost_seen == 0; step++) begin
    @(negedge clk);
    if ((phase_pwm & phase_en) == '1) boost_seen = cycle;
  end
  if (boost_seen == 0) begin
    fail("boost_step: no boost after a 500 A step");
    return;
  end

  // Target step while the boost runs, then follow the boost to its end
  send_target(new_target, 5);
  taken = cycle - 1;
  apb_read(ADDR_TARGET, value);
  if (value[11:0] != 12'(new_target)) fail($sformatf("boost_step: TARGET reads %0d", value[11:0]));
  do begin
    apb_read(ADDR_STATUS, value);
    boost_end = cycle;
  end while (value[STATUS_BOOST_BIT] && boost_end < boost_seen + 4 * boost_cycles);
  $display(
      "boost_step: every phase high from cycle %0d, target taken in cycle %0d, boost over by %0d",
      boost_seen, taken, boost_end);
  if (taken >= boost_seen + boost_cycles) fail("boost_step: target not taken during the boost");
  if (boost_end < boost_seen + boost_cycles - 8)
    fail("boost_step: the target step cut the boost short");
  if (boost_end > boost_seen + boost_cycles + 16) fail("boost_step: boost longer than its count");
  apb_read(ADDR_CNT_BOOST, value);
  if (value[15:0] == 0) fail("boost_step: boost counter is zero");
  apb_read(ADDR_FAULT_STS, value);
  if (value != 0) fail($sformatf("boost_step: fault latched 0x%02h", value));

  // The rail settles on the new load-line reference
  wait_us(80.0);
  u_plant.clear_averages();
  wait_us(20.0);
  reference = real'(new_target) * 0.25e-3 - LoadLineOhm * 600.0;
  average   = u_plant.mean_vout();
  $display("boost_step: reference %0.3f mV, average %0.3f mV", reference * 1.0e3, average * 1.0e3);
  if (average - reference > 2.0e-3 || reference - average > 2.0e-3) begin
    fail("boost_step: rail not within 2 mV of the new reference");
  end
  apb_read(ADDR_FAULT_STS, value);
  if (value != 0) fail($sformatf("boost_step: fault latched 0x%02h after the step", value));
endtask

// FULL SCALE TO ZERO MID-SLOT
// Every high phase falls in the same cycle when the command drops to zero.
task automatic test_full_to_zero();
  config_t cfg = default_config();
  longint unsigned applied;
  int unsigned high[24];
  int first_zero;
  int unsigned rises;

  cfg.min_on  = 0;
  cfg.min_off = 0;
  cfg.balance = 1'b0;
  u_plant.preset(TargetV - LoadLineOhm * 600.0, 600.0);
  reset_block();
  configure(cfg);
  apb_write(ADDR_FAULT_EN, 0);
  apb_write(ADDR_MANUAL_DUTY, 32'(longint'(u_plant.preset_duty() * 262144.0)));
  apb_write(ADDR_CTRL, (1 << CTRL_EN_BIT) | (1 << CTRL_MANUAL_BIT));
  u_plant.set_hold(1'b0);
  wait_cycles(2 * PeriodCycles);

  // Full scale for two slots, then zero
  apb_write(ADDR_MANUAL_DUTY, 32'h3_FFFF);
  wait_cycles(2 * SlotCycles);
  apply_manual(0, applied);
  while (cycle < applied - 8) @(negedge clk);
  first_zero = -1;
  for (int step = 0; step < 24; step++) begin
    high[step] = $countones(phase_pwm & phase_en);
    if (first_zero < 0 && high[step] == 0) first_zero = step;
    @(negedge clk);
  end
  if (first_zero <= 0) begin
    fail("full_to_zero: the phases did not all fall near the zero command");
    return;
  end
  $display("full_to_zero: %0d phases high, none from cycle %0d (command expected at %0d)",
           high[first_zero-1], applied - 8 + longint'(first_zero), applied);
  if (high[first_zero-1] < NumPhases - 1) begin
    fail($sformatf(
         "full_to_zero: %0d phases high in the cycle before all were low", high[first_zero-1]));
  end
  for (int step = first_zero; step < 24; step++) begin
    if (high[step] != 0) fail("full_to_zero: a phase high again after the zero command");
  end

  rises = 0;
  for (int step = 0; step < 2 * PeriodCycles; step++) begin
    @(negedge clk);
    rises += $countones(phase_pwm & phase_en);
  end
  if (rises != 0) fail("full_to_zero: a phase rose under a zero command");
endtask

// COMPENSATOR AND LOAD LINE AGAINST THE DOUBLE-PRECISION MODEL
// Open loop: the ADC samples come from a seeded sequence, the current samples
// are constant, and every compensator duty is read back and compared.
task automatic test_comp_model();
  config_t cfg = default_config();
  hm_loop_model model;
  longint unsigned state = 64'd99;
  int unsigned samples = 200;
  int unsigned raw = 100;
  int unsigned manual_duty = 131072;
  int unsigned dfilt_shift = 0;
  int center_sample;
  logic [31:0] value;
  real current_total;
  real reference;
  real worst = 0.0;

  void'($value$plusargs("samples=%d", samples));
  void'($value$plusargs("dfilt=%d", dfilt_shift));
  cfg.balance = 1'b0;
  cfg.calibrate = 1'b0;
  model = new(cfg.kp, cfg.ki, cfg.kd, 16.0 * 32.0 * real'(512 - cfg.min_off), dfilt_shift);
  // Open loop, the plant stays held
  u_plant.preset(TargetV, 0.0);
  reset_block();
  // Bank 1 comes into force in the configuration, so its filter shift goes first
  apb_write(ADDR_DFILT1, dfilt_shift);
  configure(cfg);
  apb_write(ADDR_FAULT_EN, 0);
  u_iadc.set_override(1'b1, raw);
  u_iadc.start(0.0);
  u_vadc.set_override(1'b1, 0);
  u_vadc.start(TargetCode, 0.0);
  wait_cycles(2 * PeriodCycles);

  // Manual first, so the integrator starts from a known duty
  apb_write(ADDR_MANUAL_DUTY, manual_duty);
  apb_write(ADDR_CTRL, (1 << CTRL_EN_BIT) | (1 << CTRL_MANUAL_BIT));
  send_target(TargetCode, 7);
  do begin
    wait_cycles(SlotCycles);
    apb_read(ADDR_RAMP, value);
  end while (value[RAMP_BUSY_BIT]);
  apb_read(ADDR_I_TOTAL, value);
  current_total = real'($signed(value));
  if (current_total != real'(NumPhases * raw)) begin
    fail($sformatf("comp_model: I_TOTAL %0d, expected %0d", $signed(value), NumPhases * raw));
  end
  reference = model.reference(real'(TargetCode), cfg.r_ll, current_total);
  center_sample = int'($floor((reference - real'(TargetCode)) / 2.0 + 0.5));
  model.load(real'(manual_duty));

  // Leave manual mode inside a slot, so the next slot's sample is the first
  @(negedge clk);
  while (!vadc_valid) @(negedge clk);
  apb_write(ADDR_CTRL, 1 << CTRL_EN_BIT);

  // Samples within 7 LSB of the reference keep the duty clear of both clamps
  for (int unsigned n = 0; n < samples; n++) begin
    int  sample;
    real expected;
    real seen;

    sample = center_sample + int'(next_random(state) % 15) - 7;
    u_vadc.set_override(1'b1, sample);
    @(negedge clk);
    while (!vadc_valid) @(negedge clk);
    wait_cycles(12);
    apb_read(ADDR_COMP_DUTY, value);
    seen = real'(value[17:0]);
    expected = model.step(reference, real'(TargetCode + 2 * sample));
    if (seen - expected > worst) worst = seen - expected;
    if (expected - seen > worst) worst = expected - seen;
    if (seen - expected > model.bound() || expected - seen > model.bound()) begin
      fail($sformatf(
           "comp_model: sample %0d, duty %0d, model %0.3f, bound %0.3f",
           n,
           value[17:0],
           expected,
           model.bound()
           ));
    end
  end
  $display("comp_model: %0d samples, worst difference %0.4f duty LSB, final bound %0.4f", samples,
           worst, model.bound());
endtask

task automatic run_test(input string name);
  case (name)
    "regulation": test_regulation();
    "balance16": test_balance(4);
    "balance8": test_balance(3);
    "shed_balance": test_shed_balance();
    "latency": test_latency();
    "latency_sweep": test_latency_sweep();
    "balance_map": test_balance_map();
    "edge": test_edge();
    "boost_step": test_boost_step();
    "full_to_zero": test_full_to_zero();
    "comp_model": test_comp_model();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
