// Register map of the Harmattan-DPC APB4 slave.
package hm_dpc_reg_pkg;

  localparam int unsigned ADDR_BITS = 12;
  typedef logic [ADDR_BITS-1:0] reg_addr_t;

  // CONTROL AND STATUS
  localparam reg_addr_t ADDR_ID = 12'h000;
  localparam reg_addr_t ADDR_CTRL = 12'h004;
  localparam reg_addr_t ADDR_APPLY = 12'h008;
  localparam reg_addr_t ADDR_STATUS = 12'h00C;
  localparam reg_addr_t ADDR_IRQ_STS = 12'h010;
  localparam reg_addr_t ADDR_IRQ_EN = 12'h014;
  localparam reg_addr_t ADDR_CNT_CLEAR = 12'h018;

  // SENSORS AND DROOP, IN FORCE AT ONCE
  localparam reg_addr_t ADDR_SENSE_RANGE = 12'h020;
  localparam reg_addr_t ADDR_SENSE_MASK = 12'h024;
  localparam reg_addr_t ADDR_SENSOR_FAULT = 12'h028;
  localparam reg_addr_t ADDR_DROOP_THRESH = 12'h030;
  localparam reg_addr_t ADDR_DROOP_TIME = 12'h034;
  localparam reg_addr_t ADDR_DROOP_CAP = 12'h038;
  localparam reg_addr_t ADDR_SENSOR_OFFSET0 = 12'h040;  // 4 sensors a word, 4 words

  // ISSUE GRANT
  localparam reg_addr_t ADDR_ENGINE_EN = 12'h060;  // in force at once
  localparam reg_addr_t ADDR_RAMP = 12'h064;  // shadowed
  localparam reg_addr_t ADDR_RAMP_FALL = 12'h068;  // shadowed

  // ENERGY, SHADOWED
  localparam reg_addr_t ADDR_WEIGHT = 12'h070;
  localparam reg_addr_t ADDR_STATIC = 12'h074;
  localparam reg_addr_t ADDR_SHIFT = 12'h078;

  // POWER LIMIT, SHADOWED
  localparam reg_addr_t ADDR_LIMIT0 = 12'h080;  // fast, medium, slow
  localparam reg_addr_t ADDR_PI0 = 12'h090;  // fast, medium, slow
  localparam reg_addr_t ADDR_BUDGET_MAX = 12'h0A0;
  localparam reg_addr_t ADDR_MARGIN = 12'h0A4;

  // P-STATE
  localparam reg_addr_t ADDR_PSTATE_CTRL = 12'h0B0;  // in force at once
  localparam reg_addr_t ADDR_PSTATE_POLICY = 12'h0B4;  // shadowed
  localparam reg_addr_t ADDR_PSTATE_TIMEOUT = 12'h0B8;  // shadowed
  localparam reg_addr_t ADDR_PSTATE_TABLE0 = 12'h0C0;  // 8 words, shadowed

  // TELEMETRY
  localparam reg_addr_t ADDR_MIN_CODE = 12'h100;
  localparam reg_addr_t ADDR_MIN_HOLD0 = 12'h104;  // 4 sensors a word, cleared on read
  localparam reg_addr_t ADDR_AVERAGE0 = 12'h120;  // fast, medium, slow
  localparam reg_addr_t ADDR_BLOCK_ENERGY = 12'h12C;
  localparam reg_addr_t ADDR_BUDGET = 12'h130;
  localparam reg_addr_t ADDR_RAMP_CAP = 12'h134;
  localparam reg_addr_t ADDR_PI_OUT01 = 12'h138;
  localparam reg_addr_t ADDR_PI_OUT2 = 12'h13C;
  localparam reg_addr_t ADDR_THROTTLE = 12'h140;
  localparam reg_addr_t ADDR_PSTATE = 12'h144;
  localparam reg_addr_t ADDR_POWER_BUDGET = 12'h148;

  // EVENT COUNTERS
  localparam reg_addr_t ADDR_CNT0 = 12'h180;  // in the order of cnt_src_e

  // FIELDS
  localparam logic [31:0] ID_VALUE = 32'h4450_0001;  // "DP", revision 0.1

  localparam int unsigned CTRL_DROOP_EN_BIT = 0;
  localparam int unsigned CTRL_LIMIT_EN_BIT = 1;
  localparam int unsigned CTRL_PSTATE_EN_BIT = 2;

  localparam int unsigned APPLY_BIT = 0;

  localparam int unsigned STATUS_APPLY_PENDING_BIT = 0;
  localparam int unsigned STATUS_FAIL_SAFE_BIT = 1;
  localparam int unsigned STATUS_STRETCH_BIT = 2;
  localparam int unsigned STATUS_CAP_BIT = 3;
  localparam int unsigned STATUS_PSTATE_BUSY_BIT = 4;
  localparam int unsigned STATUS_PSTATE_ERROR_BIT = 5;
  localparam int unsigned STATUS_ENTRY_DONE_BIT = 6;

  localparam int unsigned OFFSETS_PER_WORD = 4;  // SENSOR_OFFSET and MIN_HOLD, a byte each
  localparam int unsigned NUM_SENSOR_WORDS = 4;

  localparam int unsigned SENSE_RANGE_LOW_LSB = 0;  // [6:0]
  localparam int unsigned SENSE_RANGE_HIGH_LSB = 8;  // [14:8]

  localparam int unsigned THRESH_EMERGENCY_LSB = 0;  // [6:0]
  localparam int unsigned THRESH_WARNING_LSB = 8;  // [14:8]
  localparam int unsigned THRESH_EMERGENCY_RELEASE_LSB = 16;  // [22:16]
  localparam int unsigned THRESH_WARNING_RELEASE_LSB = 24;  // [30:24]

  localparam int unsigned TIME_STRETCH_HOLD_LSB = 0;  // [7:0]
  localparam int unsigned TIME_STRETCH_RELEASE_LSB = 8;  // [15:8]
  localparam int unsigned TIME_CAP_HOLD_LSB = 16;  // [23:16]
  localparam int unsigned TIME_CAP_RELEASE_LSB = 24;  // [31:24]

  // Budget fields are 10 bits wide at every size, and clamped to BUDGET_MAX.
  localparam int unsigned BUDGET_FIELD_BITS = 10;
  localparam int unsigned CAP_LSB = 0;  // [9:0]
  localparam int unsigned BUDGET_MAX_LSB = 0;  // [9:0]

  localparam int unsigned RAMP_STEP_LSB = 0;  // [9:0]
  localparam int unsigned RAMP_HEADROOM_LSB = 16;  // [25:16]
  localparam int unsigned RAMP_FALL_LSB = 0;  // [15:0]

  localparam int unsigned WEIGHT_LSB = 0;  // a byte per class
  localparam int unsigned STATIC_LSB = 0;  // [11:0]

  localparam int unsigned SHIFT_FAST_LSB = 0;  // [4:0]
  localparam int unsigned SHIFT_MEDIUM_LSB = 8;  // [12:8]
  localparam int unsigned SHIFT_SLOW_LSB = 16;  // [20:16]

  function automatic int unsigned shift_lsb(int unsigned window);
    case (window)
      0: return SHIFT_FAST_LSB;
      1: return SHIFT_MEDIUM_LSB;
      default: return SHIFT_SLOW_LSB;
    endcase
  endfunction

  localparam int unsigned LIMIT_LSB = 0;  // [23:0] at full size

  localparam int unsigned PI_KP_LSB = 0;  // [15:0]
  localparam int unsigned PI_KI_LSB = 16;  // [31:16]

  localparam int unsigned MARGIN_WINDUP_LSB = 0;  // [9:0]
  localparam int unsigned MARGIN_UP_LSB = 16;  // [25:16]

  localparam int unsigned PSTATE_MAX_LSB = 0;  // [2:0]
  localparam int unsigned PSTATE_SLEW_LSB = 4;  // [6:4]
  localparam int unsigned PSTATE_ERROR_CLEAR_BIT = 31;  // write 1 to clear the error

  localparam int unsigned POLICY_DOWN_LSB = 0;  // [7:0]
  localparam int unsigned POLICY_UP_LSB = 8;  // [15:8]
  localparam int unsigned POLICY_SETTLE_LSB = 16;  // [23:16]

  localparam int unsigned TIMEOUT_READY_LSB = 0;  // [15:0]
  localparam int unsigned TIMEOUT_LOCK_LSB = 16;  // [31:16]

  localparam int unsigned ENTRY_VCODE_LSB = 0;  // [11:0]
  localparam int unsigned ENTRY_RATIO_LSB = 12;  // [19:12]
  localparam int unsigned ENTRY_SCALE_LSB = 20;  // [29:20]

  // TELEMETRY FIELDS
  localparam int unsigned MIN_CODE_LSB = 0;  // [6:0]
  localparam int unsigned MIN_CODE_VALID_BIT = 8;

  localparam int unsigned BUDGET_LSB = 0;  // [9:0]
  localparam int unsigned BUDGET_ALLOWANCE_LSB = 16;  // [21:16]

  localparam int unsigned PI_OUT_FAST_LSB = 0;  // [9:0]
  localparam int unsigned PI_OUT_MEDIUM_LSB = 16;  // [25:16]
  localparam int unsigned PI_OUT_SLOW_LSB = 0;  // [9:0]

  localparam int unsigned THROTTLE_LEVEL_LSB = 0;  // [7:0]
  localparam int unsigned THROTTLE_SELECTED_LSB = 8;  // [9:8]
  localparam int unsigned THROTTLE_REQUESTED_LSB = 16;  // [25:16]

  localparam int unsigned PSTATE_IN_FORCE_LSB = 0;  // [2:0]
  localparam int unsigned PSTATE_TARGET_LSB = 4;  // [6:4]
  localparam int unsigned PSTATE_BUSY_BIT = 8;
  localparam int unsigned PSTATE_ERROR_BIT = 9;
  localparam int unsigned PSTATE_ENTRY_DONE_BIT = 10;
  localparam int unsigned PSTATE_SCALE_LSB = 16;  // [25:16]

  // EVENT COUNTERS, ORDER OF ADDRESSES AND OF THE CNT_CLEAR BITS
  typedef enum logic [2:0] {
    CNT_EMERGENCY   = 3'd0,
    CNT_WARNING     = 3'd1,
    CNT_FAIL_SAFE   = 3'd2,
    CNT_STRETCH     = 3'd3,
    CNT_PSTATE_UP   = 3'd4,
    CNT_PSTATE_DOWN = 3'd5,
    CNT_TIMEOUT     = 3'd6
  } cnt_src_e;
  localparam int unsigned NUM_CNT = 7;

  // INTERRUPT SOURCES
  typedef enum logic [2:0] {
    IRQ_EMERGENCY    = 3'd0,
    IRQ_WARNING      = 3'd1,
    IRQ_FAIL_SAFE    = 3'd2,
    IRQ_SENSOR_FAULT = 3'd3,
    IRQ_PSTATE_DONE  = 3'd4,
    IRQ_PSTATE_ERROR = 3'd5,
    IRQ_APPLY_DONE   = 3'd6
  } irq_src_e;
  localparam int unsigned NUM_IRQ = 7;

  // RESET VALUES
  // The grant unit runs from reset, so the ramp settings are safe ones: the
  // ramp cap starts at 0 and climbs one operation per cycle every 64 cycles.
  localparam logic [2:0] CTRL_RESET = 3'b001;  // droop response on
  localparam logic [6:0] VALID_LOW_RESET = 7'd0;
  localparam logic [6:0] VALID_HIGH_RESET = 7'd127;
  localparam logic [9:0] RAMP_STEP_RESET = 10'd16;
  localparam logic [9:0] HEADROOM_RESET = 10'd32;
  localparam logic [15:0] RAMP_FALL_RESET = 16'd64;
  localparam logic [9:0] DROOP_CAP_RESET = 10'd64;
  localparam logic [7:0] DROOP_TIME_RESET = 8'd16;  // each of the four hold and release counts
  localparam logic [4:0] SHIFT_FAST_RESET = 5'd2;
  localparam logic [4:0] SHIFT_MEDIUM_RESET = 5'd6;
  localparam logic [4:0] SHIFT_SLOW_RESET = 5'd10;
  localparam logic [9:0] BUDGET_MAX_RESET = 10'd512;
  localparam logic [7:0] DWELL_RESET = 8'd8;
  // The reset settle time covers the slowest slew code, 200 cycles per code.
  localparam logic [7:0] SETTLE_RESET = 8'd255;
  localparam logic [15:0] TIMEOUT_RESET = 16'hFFFF;
  localparam logic [9:0] SCALE_RESET = 10'd256;

  // FIELD CLAMPS
  // A written value above the field maximum is stored as the maximum.
  function automatic hm_dpc_pkg::budget_t clamp_budget(logic [BUDGET_FIELD_BITS-1:0] value);
    if (value > BUDGET_FIELD_BITS'(hm_dpc_pkg::BUDGET_MAX)) begin
      return hm_dpc_pkg::budget_t'(hm_dpc_pkg::BUDGET_MAX);
    end
    return hm_dpc_pkg::budget_t'(value);
  endfunction

  function automatic hm_dpc_pkg::shift_t clamp_shift(hm_dpc_pkg::shift_t value);
    if (value > hm_dpc_pkg::SHIFT_BITS'(hm_dpc_pkg::SHIFT_MAX)) begin
      return hm_dpc_pkg::SHIFT_BITS'(hm_dpc_pkg::SHIFT_MAX);
    end
    return value;
  endfunction

  // SHADOWED SET
  // Software writes one copy and the units see the other, loaded from it at a
  // block start after APPLY.
  typedef struct packed {
    hm_dpc_pkg::budget_t ramp_step;
    hm_dpc_pkg::budget_t headroom;
    hm_dpc_pkg::ramp_fall_t ramp_fall;
    logic [hm_dpc_pkg::NUM_CLASSES-1:0][hm_dpc_pkg::WEIGHT_BITS-1:0] weight;
    hm_dpc_pkg::static_energy_t static_energy;
    logic [hm_dpc_pkg::NUM_WINDOWS-1:0][hm_dpc_pkg::SHIFT_BITS-1:0] shift;
    logic [hm_dpc_pkg::NUM_WINDOWS-1:0][hm_dpc_pkg::ENERGY_BITS-1:0] limit;
    logic [hm_dpc_pkg::NUM_WINDOWS-1:0][hm_dpc_pkg::GAIN_BITS-1:0] kp;
    logic [hm_dpc_pkg::NUM_WINDOWS-1:0][hm_dpc_pkg::GAIN_BITS-1:0] ki;
    hm_dpc_pkg::budget_t budget_max;
    hm_dpc_pkg::budget_t windup_margin;
    hm_dpc_pkg::budget_t up_margin;
    hm_dpc_pkg::dwell_t down_blocks;
    hm_dpc_pkg::dwell_t up_blocks;
    hm_dpc_pkg::settle_t settle_per_code;
    hm_dpc_pkg::timeout_t ready_timeout;
    hm_dpc_pkg::timeout_t lock_timeout;
    hm_dpc_pkg::pstate_entry_t [hm_dpc_pkg::NUM_PSTATES-1:0] table_entry;
  } shadow_t;

endpackage
