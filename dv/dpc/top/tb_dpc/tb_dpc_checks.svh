// Checks of the architecture's rules 1 to 4 and 6 at the pins, independent of the reference model.

// SOFTWARE VIEW OF THE CONFIGURATION
// Kept from the writes that the test makes, in force from the cycle after
// each access cycle, or from the block copy for the ramp shadows.
bit                   soft_droop_en;
int unsigned          soft_low;
int unsigned          soft_high;
bit [NUM_SENSORS-1:0] soft_mask;
int                   soft_offset                                 [NUM_SENSORS];
int unsigned          soft_emergency;
int unsigned          soft_warning;
int unsigned          soft_cap;
bit [NUM_ENGINES-1:0] soft_engine_en;
int unsigned          soft_step_shadow;
int unsigned          soft_headroom_shadow;
int unsigned          soft_fall_shadow;
int unsigned          soft_step;
int unsigned          soft_headroom;
int unsigned          soft_fall;
bit                   soft_apply;
bit                   soft_limit_en;
int unsigned          soft_budget_max_shadow;
int unsigned          soft_budget_max;
longint unsigned      soft_droop_write;  // cycle of the last write that changes the droop compares

// Cycles from a ready sample to grant_o
int unsigned          grant_latency = 3;

// Test controls
bit                   expect_full_grant;  // rule 6 window: every enabled engine granted in every cycle
bit                   rules_on = 1'b1;

function automatic void soft_reset();
  soft_droop_en = CTRL_RESET[CTRL_DROOP_EN_BIT];
  soft_limit_en = CTRL_RESET[CTRL_LIMIT_EN_BIT];
  soft_low = VALID_LOW_RESET;
  soft_high = VALID_HIGH_RESET;
  soft_mask = '0;
  foreach (soft_offset[s]) soft_offset[s] = 0;
  soft_emergency = 0;
  soft_warning = 0;
  soft_cap = DROOP_CAP_RESET;
  soft_engine_en = '1;
  soft_step_shadow = RAMP_STEP_RESET;
  soft_headroom_shadow = HEADROOM_RESET;
  soft_fall_shadow = RAMP_FALL_RESET;
  soft_step = RAMP_STEP_RESET;
  soft_headroom = HEADROOM_RESET;
  soft_fall = RAMP_FALL_RESET;
  soft_budget_max_shadow = BUDGET_MAX;
  soft_budget_max = BUDGET_MAX;
  soft_apply = 1'b0;
endfunction

function automatic int unsigned limit_budget(input int unsigned value);
  return (value > BUDGET_MAX) ? BUDGET_MAX : value;
endfunction

function automatic void note_write(input logic [11:0] addr, input logic [31:0] data,
                                   input logic [3:0] strb);
  logic [31:0] mask;
  mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  if (mask != '1 && addr != ADDR_APPLY) begin
    // A partial write makes the view unreliable, so the droop checks pause.
    soft_droop_write = cycle_count;
    return;
  end
  case (addr)
    ADDR_CTRL: begin
      soft_droop_en = data[CTRL_DROOP_EN_BIT];
      soft_limit_en = data[CTRL_LIMIT_EN_BIT];
      soft_droop_write = cycle_count;
    end
    ADDR_SENSE_RANGE: begin
      soft_low = data[6:0];
      soft_high = data[14:8];
      soft_droop_write = cycle_count;
    end
    ADDR_SENSE_MASK: begin
      soft_mask = NUM_SENSORS'(data);
      soft_droop_write = cycle_count;
    end
    ADDR_SENSOR_FAULT: soft_droop_write = cycle_count;
    ADDR_DROOP_THRESH: begin
      soft_emergency = data[6:0];
      soft_warning = data[14:8];
      soft_droop_write = cycle_count;
    end
    ADDR_DROOP_CAP: begin
      soft_cap = limit_budget(data[9:0]);
      soft_droop_write = cycle_count;
    end
    ADDR_ENGINE_EN: soft_engine_en = NUM_ENGINES'(data);
    ADDR_RAMP: begin
      soft_step_shadow = limit_budget(data[9:0]);
      soft_headroom_shadow = limit_budget(data[25:16]);
    end
    ADDR_RAMP_FALL: soft_fall_shadow = data[15:0];
    ADDR_BUDGET_MAX: soft_budget_max_shadow = limit_budget(data[9:0]);
    ADDR_APPLY: if (strb[0] && data[0]) soft_apply = 1'b1;
    default: begin
      if (addr >= ADDR_SENSOR_OFFSET0 && addr < ADDR_SENSOR_OFFSET0 + 16) begin
        for (int j = 0; j < 4; j++)
          if ((addr - ADDR_SENSOR_OFFSET0) + j < NUM_SENSORS)
            soft_offset[(addr-ADDR_SENSOR_OFFSET0)+j] = int'($signed(data[8*j+:8]));
        soft_droop_write = cycle_count;
      end
    end
  endcase
endfunction

// STATE OF THE CHECKS
bit                   chk_meta;
bit                   chk_sync;
int unsigned          chk_block_cycle;
longint unsigned      chk_out_of_reset;  // cycles since the internal reset ended
int unsigned          above_run[NUM_SENSORS];
bit [NUM_SENSORS-1:0] maybe_faulty;
bit                   emergency_seen[4];  // emergency sample, by age in cycles
bit                   warning_seen[4];
int unsigned          cap_seen[4];
int unsigned          envelope[4];  // upper bound of the ramp cap, by age, in 1/1024 operation
int unsigned          granted_last;
int unsigned          engine_wait[NUM_ENGINES];
int unsigned          empty_grants_seen;
longint unsigned      rule_checked[7];
int unsigned          rule_errors[7];

initial begin
  soft_reset();
  soft_droop_write = 0;
  chk_meta = 1'b0;
  chk_sync = 1'b0;
  chk_block_cycle = 0;
  chk_out_of_reset = 0;
  maybe_faulty = '0;
  foreach (above_run[s]) above_run[s] = 0;
  foreach (emergency_seen[k]) begin
    emergency_seen[k] = 1'b0;
    warning_seen[k] = 1'b0;
    cap_seen[k] = 0;
    envelope[k] = 0;
  end
  foreach (engine_wait[e]) engine_wait[e] = 0;
  empty_grants_seen = 0;
  foreach (rule_checked[k]) begin
    rule_checked[k] = 0;
    rule_errors[k] = 0;
  end
end

function automatic void rule_error(input int unsigned rule, input string message);
  rule_errors[rule]++;
  tb_error($sformatf("rule %0d, cycle %0d: %s", rule, cycle_count, message));
endfunction

// Most operations that a budget in 1/16 operation lets through in one cycle:
// the fraction accumulator holds less than one operation.
function automatic int unsigned grants_of_budget(input int unsigned budget);
  return (budget + 15) / 16;
endfunction

// DROOP SAMPLES
// Emergency and warning samples of this cycle as the pins and the software
// view give them. A sensor that may have been marked faulty is left out, so
// a sample is only claimed where every reading of the rules agrees.
function automatic void droop_samples(output bit emergency, output bit warning, output bit known);
  emergency = 1'b0;
  warning = 1'b0;
  known = soft_droop_en && cycle_count > soft_droop_write + 3;
  for (int s = 0; s < NUM_SENSORS; s++) begin
    int          sum;
    int unsigned cal;
    bit          below;
    bit          above;
    sum = int'(sensor_code[s]) + soft_offset[s];
    cal = (sum < 0) ? 0 : (sum > 127) ? 127 : sum;
    below = cal < soft_low;
    above = !below && cal > soft_high;
    if (above && !soft_mask[s]) above_run[s]++;
    else above_run[s] = 0;
    if (above_run[s] >= FAULT_RUN_CYCLES - 1) maybe_faulty[s] = 1'b1;
    if (soft_mask[s] || maybe_faulty[s] || above) continue;
    if ((below ? 0 : cal) < soft_emergency) emergency = 1'b1;
    if ((below ? 0 : cal) < soft_warning) warning = 1'b1;
  end
endfunction

// EVERY CYCLE
function automatic void run_checks();
  bit          out_of_reset;
  bit          emergency;
  bit          warning;
  bit          known;
  int unsigned granted;
  int unsigned bound;

  out_of_reset = chk_sync;
  chk_sync = chk_meta && rst_n;
  chk_meta = rst_n;
  granted = 0;
  for (int e = 0; e < NUM_ENGINES; e++) granted += grant[e];

  if (!rst_n || !out_of_reset) begin
    if (!rst_n) begin
      soft_reset();
      maybe_faulty = '0;
    end
    if (grant != '0) rule_error(2, "grant while the block is in reset");
    if (clk_stretch) rule_error(1, "clock stretch while the block is in reset");
    chk_out_of_reset = 0;
    chk_block_cycle = 0;
    foreach (envelope[k]) envelope[k] = 0;
    granted_last = 0;
    foreach (emergency_seen[k]) begin
      emergency_seen[k] = 1'b0;
      warning_seen[k] = 1'b0;
    end
    foreach (engine_wait[e]) engine_wait[e] = 0;
    empty_grants_seen = engines.empty_grants;
    return;
  end
  if (!rules_on) return;

  // Rule 1: emergency sample in t, stretch in t+1; warning in t, capped grants from t+3
  droop_samples(emergency, warning, known);
  if (emergency_seen[0]) begin
    rule_checked[1]++;
    if (!clk_stretch) rule_error(1, "emergency sample in the last cycle and no clock stretch");
  end
  if (warning_seen[2]) begin
    rule_checked[1]++;
    if (granted > grants_of_budget(cap_seen[2]))
      rule_error(1, $sformatf("%0d grants three cycles after a warning sample, droop cap %0d",
                              granted, cap_seen[2]));
  end
  for (int k = 3; k > 0; k--) begin
    emergency_seen[k] = emergency_seen[k-1];
    warning_seen[k] = warning_seen[k-1];
    cap_seen[k] = cap_seen[k-1];
  end
  emergency_seen[0] = known && emergency;
  warning_seen[0] = known && (warning || emergency);
  cap_seen[0] = soft_cap;

  // Rule 2: enabled engines only, never an engine without an operation
  rule_checked[2]++;
  if ((grant & ~soft_engine_en) != '0)
    rule_error(2, $sformatf("grant 0x%0h to disabled engines (enable 0x%0h)", grant, soft_engine_en));
  if (engines.empty_grants != empty_grants_seen) begin
    rule_error(2, $sformatf("%0d grants to engines with no operation ready",
                            engines.empty_grants - empty_grants_seen));
    empty_grants_seen = engines.empty_grants;
  end

  // Rule 3: the ramp cap rises by at most the ramp step a cycle and falls
  // toward the granted rate plus the headroom. The envelope follows that rule
  // from 0 at reset with the grants seen at the pins, so it bounds the ramp
  // cap from above (a droop cap and the power budget only lower it). While an
  // apply is pending it takes the larger step and headroom and the smaller
  // fall. The allowance shown in cycle t was formed in cycle t-2.
  bound = grants_of_budget(envelope[2] / 64);
  rule_checked[3]++;
  if (granted > bound)
    rule_error(3, $sformatf("%0d grants, the ramp cap allows at most %0d", granted, bound));
  for (int k = 3; k > 0; k--) envelope[k] = envelope[k-1];
  begin
    int unsigned step;
    int unsigned headroom;
    int unsigned fall;
    int unsigned target;
    step = soft_step;
    headroom = soft_headroom;
    fall = soft_fall;
    if (soft_apply) begin
      if (soft_step_shadow > step) step = soft_step_shadow;
      if (soft_headroom_shadow > headroom) headroom = soft_headroom_shadow;
      if (soft_fall_shadow < fall) fall = soft_fall_shadow;
    end
    target = 64 * limit_budget(16 * granted_last + headroom);
    if (envelope[0] < target) envelope[0] = (envelope[0] + step < target) ? envelope[0] + step : target;
    else if (envelope[0] > target) envelope[0] = (envelope[0] > target + fall) ? envelope[0] - fall : target;
    granted_last = granted;
  end

  // Rule 4: an engine ready in every cycle, in cycles with at least one grant,
  // waits at most 32 cycles plus the grant latency less one
  for (int e = 0; e < NUM_ENGINES; e++) begin
    if (grant[e] || !soft_engine_en[e] || ready[e] == 0 || granted == 0) begin
      engine_wait[e] = 0;
    end else begin
      engine_wait[e]++;
      if (engine_wait[e] == NUM_ENGINES + grant_latency)
        rule_error(4, $sformatf("engine %0d ready and not granted for %0d cycles", e, engine_wait[e]));
    end
  end
  rule_checked[4]++;

  // Rule 6: every enabled engine granted in every cycle of a throughput window
  if (expect_full_grant) begin
    rule_checked[6]++;
    if (grant != soft_engine_en)
      rule_error(6, $sformatf("grant 0x%0h in a full-budget cycle, enable 0x%0h", grant, soft_engine_en));
  end

  // Block counter and the copy of the ramp shadows
  if (chk_block_cycle == 0 && soft_apply) begin
    soft_step = soft_step_shadow;
    soft_headroom = soft_headroom_shadow;
    soft_fall = soft_fall_shadow;
    soft_budget_max = soft_budget_max_shadow;
    soft_apply = 1'b0;
  end
  chk_block_cycle = (chk_block_cycle + 1) % BLOCK_CYCLES;
  chk_out_of_reset++;
endfunction

function automatic void checks_summary();
  $display("rule checks: rule 1 %0d, rule 2 %0d, rule 3 %0d, rule 4 %0d, rule 6 %0d cycles",
           rule_checked[1], rule_checked[2], rule_checked[3], rule_checked[4], rule_checked[6]);
  foreach (rule_errors[k])
    if (rule_errors[k] != 0) $display("rule %0d: %0d errors", k, rule_errors[k]);
  if (engines.lost_arrivals != 0) $display("engines: %0d arrivals refused by full queues", engines.lost_arrivals);
endfunction
