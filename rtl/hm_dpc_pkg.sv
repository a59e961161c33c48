// Shared sizes, number formats and inter-unit types of the Harmattan-DPC block.
package hm_dpc_pkg;

  // SIZE
  // The formal proofs build the block with 4 engines in 2 groups and 2 sensors.
`ifdef HM_DPC_SMALL
  localparam int unsigned NUM_ENGINES = 4;
  localparam int unsigned NUM_GROUPS = 2;
  localparam int unsigned NUM_SENSORS = 2;
`else
  localparam int unsigned NUM_ENGINES = 32;
  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned NUM_SENSORS = 16;
`endif

  localparam int unsigned GROUP_ENGINES = NUM_ENGINES / NUM_GROUPS;
  localparam int unsigned ENGINE_BITS = $clog2(NUM_ENGINES);

  typedef logic [NUM_ENGINES-1:0] engine_mask_t;
  typedef logic [ENGINE_BITS-1:0] engine_idx_t;
  typedef logic [NUM_SENSORS-1:0] sensor_mask_t;

  // TIME BASE
  localparam int unsigned BLOCK_BITS = 8;
  localparam int unsigned BLOCK_CYCLES = 1 << BLOCK_BITS;  // 256 cycles, 0.512 us
  localparam int unsigned RAMP_WINDOW_BITS = 6;  // ramp step is per 64 cycles
  typedef logic [BLOCK_BITS-1:0] block_cycle_t;

  // ENGINE ISSUE
  // Ready count 0 to 3, saturating, not counting the operation issued in the
  // same cycle. Four operation classes.
  localparam int unsigned READY_BITS = 2;
  localparam int unsigned CLASS_BITS = 2;
  localparam int unsigned NUM_CLASSES = 1 << CLASS_BITS;
  typedef logic [READY_BITS-1:0] ready_t;
  typedef logic [CLASS_BITS-1:0] op_class_t;

  // Number of engines or operations in one cycle, 0 to NUM_ENGINES.
  localparam int unsigned COUNT_BITS = $clog2(NUM_ENGINES + 1);
  typedef logic [COUNT_BITS-1:0] count_t;

  // BUDGET
  // A budget is in 1/16 operation per cycle, 0 to 16 per engine (512 at full size).
  localparam int unsigned BUDGET_FRAC_BITS = 4;
  localparam int unsigned BUDGET_MAX = NUM_ENGINES << BUDGET_FRAC_BITS;
  localparam int unsigned BUDGET_BITS = $clog2(BUDGET_MAX + 1);
  typedef logic [BUDGET_BITS-1:0] budget_t;

  // The ramp cap carries 6 more fraction bits, so a ramp step per 64 cycles
  // rises by step/64 every cycle.
  localparam int unsigned RAMP_FRAC_BITS = RAMP_WINDOW_BITS;
  localparam int unsigned RAMP_CAP_BITS = BUDGET_BITS + RAMP_FRAC_BITS;
  typedef logic [RAMP_CAP_BITS-1:0] ramp_cap_t;

  // Fall rate of the ramp cap per cycle, in the ramp cap's own format.
  localparam int unsigned RAMP_FALL_BITS = 16;
  typedef logic [RAMP_FALL_BITS-1:0] ramp_fall_t;

  // DROOP SENSORS
  // A higher code means more timing margin. Offsets are signed, added with saturation.
  localparam int unsigned SENSOR_BITS = 7;
  localparam int unsigned OFFSET_BITS = 8;
  localparam int unsigned FAULT_RUN_CYCLES = 16;  // above range this long marks a sensor faulty
  typedef logic [SENSOR_BITS-1:0] code_t;
  typedef logic signed [OFFSET_BITS-1:0] offset_t;

  // Droop timers (minimum hold and release count), in cycles.
  localparam int unsigned HOLD_BITS = 8;
  typedef logic [HOLD_BITS-1:0] hold_t;

  // ENERGY
  // Energy is in arbitrary units: a class weight per operation and a static
  // term per cycle. The block sum is scaled by the P-state energy scale, which
  // is unsigned with 8 fraction bits (256 is unity).
  localparam int unsigned WEIGHT_BITS = 8;
  localparam int unsigned STATIC_BITS = 12;
  localparam int unsigned CYCLE_ENERGY_MAX = NUM_ENGINES * ((1 << WEIGHT_BITS) - 1) + (1 << STATIC_BITS) - 1;
  localparam int unsigned CYCLE_ENERGY_BITS = $clog2(CYCLE_ENERGY_MAX + 1);
  localparam int unsigned BLOCK_RAW_BITS = CYCLE_ENERGY_BITS + BLOCK_BITS;
  localparam int unsigned SCALE_BITS = 10;
  localparam int unsigned SCALE_FRAC_BITS = 8;
  localparam int unsigned ENERGY_BITS = BLOCK_RAW_BITS + SCALE_BITS - SCALE_FRAC_BITS;
  typedef logic [WEIGHT_BITS-1:0] weight_t;
  typedef logic [STATIC_BITS-1:0] static_energy_t;
  typedef logic [CYCLE_ENERGY_BITS-1:0] cycle_energy_t;
  typedef logic [BLOCK_RAW_BITS-1:0] block_raw_t;
  typedef logic [SCALE_BITS-1:0] scale_t;
  typedef logic [ENERGY_BITS-1:0] energy_t;  // scaled block energy, and averages

  // Averages: avg += (E - avg) >> s, with s from 0 to 24 blocks. The average
  // is kept with SHIFT_MAX fraction bits so that no step is lost.
  localparam int unsigned NUM_WINDOWS = 3;
  localparam int unsigned SHIFT_BITS = 5;
  localparam int unsigned SHIFT_MAX = 24;
  localparam int unsigned AVG_ACC_BITS = ENERGY_BITS + SHIFT_MAX;
  typedef logic [SHIFT_BITS-1:0] shift_t;
  typedef logic [AVG_ACC_BITS-1:0] avg_acc_t;

  typedef enum logic [1:0] {
    WIN_FAST   = 2'd0,
    WIN_MEDIUM = 2'd1,
    WIN_SLOW   = 2'd2
  } window_e;

  // POWER LIMIT
  // Each window's limit is an energy per block, in the format of its average.
  // PI gains are unsigned 16-bit, with the fraction bits stated in the specification.
  localparam int unsigned GAIN_BITS = 16;
  typedef logic [GAIN_BITS-1:0] gain_t;

  // P-STATES
  localparam int unsigned NUM_PSTATES = 8;
  localparam int unsigned PSTATE_BITS = $clog2(NUM_PSTATES);
  localparam int unsigned VCODE_BITS = 12;  // Harmattan-MPM target code, 0.25 mV
  localparam int unsigned SLEW_BITS = 3;
  localparam int unsigned RATIO_BITS = 8;
  localparam int unsigned SETTLE_BITS = 8;  // cycles per target code
  localparam int unsigned SETTLE_TIME_BITS = VCODE_BITS + SETTLE_BITS;
  localparam int unsigned TIMEOUT_BITS = 16;
  localparam int unsigned DWELL_BITS = 8;  // blocks
  typedef logic [PSTATE_BITS-1:0] pstate_t;
  typedef logic [VCODE_BITS-1:0] vcode_t;
  typedef logic [SLEW_BITS-1:0] slew_t;
  typedef logic [RATIO_BITS-1:0] ratio_t;
  typedef logic [SETTLE_BITS-1:0] settle_t;
  typedef logic [SETTLE_TIME_BITS-1:0] settle_time_t;
  typedef logic [TIMEOUT_BITS-1:0] timeout_t;
  typedef logic [DWELL_BITS-1:0] dwell_t;

  typedef struct packed {
    scale_t scale;
    ratio_t ratio;
    vcode_t vcode;
  } pstate_entry_t;

  // TELEMETRY COUNTERS
  localparam int unsigned EVENT_COUNT_BITS = 16;  // saturating
  typedef logic [EVENT_COUNT_BITS-1:0] event_count_t;

  // CONFIGURATION, FROM hm_dpc_regs
  typedef struct packed {
    logic [NUM_SENSORS-1:0][OFFSET_BITS-1:0] offset;
    sensor_mask_t mask;
    code_t valid_low;
    code_t valid_high;
  } sense_cfg_t;

  typedef struct packed {
    logic enable;
    code_t emergency;
    code_t warning;
    code_t emergency_release;
    code_t warning_release;
    hold_t stretch_hold;
    hold_t stretch_release;
    hold_t cap_hold;
    hold_t cap_release;
    budget_t cap;
  } droop_cfg_t;

  typedef struct packed {
    engine_mask_t enable;
    budget_t ramp_step;  // per 64 cycles
    budget_t headroom;
    ramp_fall_t ramp_fall;
  } grant_cfg_t;

  typedef struct packed {
    logic [NUM_CLASSES-1:0][WEIGHT_BITS-1:0] weight;
    static_energy_t static_energy;
    logic [NUM_WINDOWS-1:0][SHIFT_BITS-1:0] shift;
  } energy_cfg_t;

  typedef struct packed {
    logic enable;
    logic [NUM_WINDOWS-1:0][ENERGY_BITS-1:0] limit;
    logic [NUM_WINDOWS-1:0][GAIN_BITS-1:0] kp;
    logic [NUM_WINDOWS-1:0][GAIN_BITS-1:0] ki;
    budget_t budget_max;
    budget_t windup_margin;
    budget_t up_margin;
  } limit_cfg_t;

  typedef struct packed {
    logic enable;
    pstate_t max_entry;
    slew_t slew;
    settle_t settle_per_code;
    timeout_t ready_timeout;
    timeout_t lock_timeout;
    dwell_t down_blocks;
    dwell_t up_blocks;
    pstate_entry_t [NUM_PSTATES-1:0] table_entry;
  } pstate_cfg_t;

  // BETWEEN UNITS
  // Droop cap toward hm_dpc_grant, registered in hm_dpc_droop.
  typedef struct packed {
    logic active;
    budget_t cap;
  } droop_cap_t;

  // Once a block, from hm_dpc_limit toward hm_dpc_pstate: whether the power
  // budget was below the requested activity, or above it by the up margin.
  typedef struct packed {
    logic valid;
    logic throttled;
    logic headroom;
  } policy_t;

  // STATUS AND EVENTS, TOWARD hm_dpc_regs
  typedef struct packed {
    logic [NUM_SENSORS-1:0][SENSOR_BITS-1:0] min_hold;
    sensor_mask_t faulty;
    code_t min_code;
    logic min_valid;
    logic fail_safe;
  } sense_status_t;

  typedef struct packed {
    logic stretch;
    logic cap_active;
    event_count_t emergency_count;
    event_count_t warning_count;
    event_count_t fail_safe_count;
    logic [31:0] stretch_cycles;
  } droop_status_t;

  typedef struct packed {
    budget_t budget;  // budget in force
    ramp_cap_t ramp_cap;
    count_t allowance;
  } grant_status_t;

  typedef struct packed {
    energy_t block_energy;
    logic [NUM_WINDOWS-1:0][ENERGY_BITS-1:0] average;
  } energy_status_t;

  typedef struct packed {
    logic [NUM_WINDOWS-1:0][BUDGET_BITS-1:0] output_budget;
    budget_t power_budget;
    window_e selected;
    budget_t requested;
    logic [7:0] throttle_level;
  } limit_status_t;

  typedef struct packed {
    pstate_t in_force;
    pstate_t target;
    logic busy;
    logic error;
    logic entry_done;
    scale_t scale;
    event_count_t up_count;
    event_count_t down_count;
    event_count_t timeout_count;
  } pstate_status_t;

endpackage
