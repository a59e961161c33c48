// Register map of the Harmattan-MPM APB4 slave.
package hm_reg_pkg;

  localparam int unsigned ADDR_BITS = 12;
  typedef logic [ADDR_BITS-1:0] reg_addr_t;

  // CONTROL AND STATUS
  localparam reg_addr_t ADDR_ID = 12'h000;
  localparam reg_addr_t ADDR_CTRL = 12'h004;
  localparam reg_addr_t ADDR_APPLY = 12'h008;
  localparam reg_addr_t ADDR_STATUS = 12'h00C;

  // SHADOWED, COPIED AT THE PERIOD START AFTER AN ARMED APPLY
  localparam reg_addr_t ADDR_PHASES = 12'h010;
  localparam reg_addr_t ADDR_TIMING = 12'h014;
  localparam reg_addr_t ADDR_LOADLINE = 12'h018;
  localparam reg_addr_t ADDR_BALANCE = 12'h01C;
  localparam reg_addr_t ADDR_BANK = 12'h020;

  // REFERENCE AND SENSING
  localparam reg_addr_t ADDR_VADC_CENTER = 12'h030;
  localparam reg_addr_t ADDR_VLIMIT = 12'h034;
  localparam reg_addr_t ADDR_TARGET = 12'h038;
  localparam reg_addr_t ADDR_RAMP = 12'h03C;
  localparam reg_addr_t ADDR_SENSE_CFG = 12'h040;

  // COMPENSATOR
  localparam reg_addr_t ADDR_KP0 = 12'h050;
  localparam reg_addr_t ADDR_KI0 = 12'h054;
  localparam reg_addr_t ADDR_KD0 = 12'h058;
  localparam reg_addr_t ADDR_DFILT0 = 12'h05C;
  localparam reg_addr_t ADDR_KP1 = 12'h060;
  localparam reg_addr_t ADDR_KI1 = 12'h064;
  localparam reg_addr_t ADDR_KD1 = 12'h068;
  localparam reg_addr_t ADDR_DFILT1 = 12'h06C;
  localparam reg_addr_t ADDR_BOOST_CFG = 12'h070;
  localparam reg_addr_t ADDR_BOOST_TIME = 12'h074;
  localparam reg_addr_t ADDR_MANUAL_DUTY = 12'h078;
  localparam reg_addr_t ADDR_DUTY = 12'h07C;
  localparam reg_addr_t ADDR_COMP_DUTY = 12'h080;

  // PROTECTION
  localparam reg_addr_t ADDR_FAULT_EN = 12'h100;
  localparam reg_addr_t ADDR_FAULT_ACT = 12'h104;
  localparam reg_addr_t ADDR_FAULT_STS = 12'h108;
  localparam reg_addr_t ADDR_FAULT_RAW = 12'h10C;
  localparam reg_addr_t ADDR_OVUV = 12'h110;
  localparam reg_addr_t ADDR_OC_CFG = 12'h114;
  localparam reg_addr_t ADDR_STAGE_PHASES = 12'h118;
  localparam reg_addr_t ADDR_OC_PHASES = 12'h11C;

  // INTERRUPT
  localparam reg_addr_t ADDR_IRQ_STS = 12'h120;
  localparam reg_addr_t ADDR_IRQ_EN = 12'h124;

  // PER-PHASE CALIBRATION, 16 WORDS
  localparam reg_addr_t ADDR_CAL0 = 12'h180;

  // TELEMETRY
  localparam reg_addr_t ADDR_V_AVG = 12'h200;
  localparam reg_addr_t ADDR_I_TOTAL = 12'h204;
  localparam reg_addr_t ADDR_I_TOTAL_AVG = 12'h208;
  localparam reg_addr_t ADDR_I_PHASE_AVG0 = 12'h240;  // 16 words
  localparam reg_addr_t ADDR_TRIM0 = 12'h280;  // 16 words

  // EVENT COUNTERS, 16-BIT SATURATING
  localparam reg_addr_t ADDR_CNT_OC_TRUNC = 12'h300;
  localparam reg_addr_t ADDR_CNT_BOOST = 12'h304;
  localparam reg_addr_t ADDR_CNT_RUNT = 12'h308;
  localparam reg_addr_t ADDR_CNT_LIMIT = 12'h30C;
  localparam reg_addr_t ADDR_CNT_DROP = 12'h310;
  localparam reg_addr_t ADDR_CNT_CLIP = 12'h314;
  localparam reg_addr_t ADDR_CNT_CLEAR = 12'h33C;

  // FIELDS
  localparam logic [31:0] ID_VALUE = 32'h484D_0101;

  localparam int unsigned CTRL_EN_BIT = 0;
  localparam int unsigned CTRL_MANUAL_BIT = 1;

  localparam int unsigned APPLY_BIT = 0;
  localparam int unsigned PHASES_NPH_LSB = 0;  // [2:0]
  localparam int unsigned PHASES_NPH_WIDTH = 3;
  localparam int unsigned BANK_SEL_BIT = 0;

  localparam int unsigned STATUS_NPH_LSB = 0;  // [2:0]
  localparam int unsigned STATUS_APPLY_PENDING_BIT = 3;
  localparam int unsigned STATUS_APPLY_ARMED_BIT = 4;
  localparam int unsigned STATUS_RUN_BIT = 5;
  localparam int unsigned STATUS_BOOST_BIT = 6;
  localparam int unsigned STATUS_FAULT_BIT = 7;
  localparam int unsigned STATUS_BANK_BIT = 8;

  localparam int unsigned TIMING_MIN_ON_LSB = 0;  // [4:0]
  localparam int unsigned TIMING_MIN_OFF_LSB = 8;  // [12:8]
  localparam int unsigned TIMING_MAX_ON_LSB = 16;  // [25:16]
  localparam int unsigned TIMING_MAX_ON_WIDTH = 10;

  localparam int unsigned BALANCE_EN_BIT = 0;
  localparam int unsigned BALANCE_SHIFT_LSB = 4;  // [7:4]
  localparam int unsigned BALANCE_LIMIT_LSB = 8;  // [13:8]

  localparam int unsigned VLIMIT_MIN_LSB = 0;  // [11:0]
  localparam int unsigned VLIMIT_MAX_LSB = 16;  // [27:16]

  localparam int unsigned SENSE_V_SHIFT_LSB = 0;  // [3:0]
  localparam int unsigned SENSE_I_SHIFT_LSB = 4;  // [7:4]
  localparam int unsigned SENSE_VMISS_LSB = 8;  // [15:8]

  localparam int unsigned RAMP_BUSY_BIT = 31;

  localparam int unsigned DFILT_SHIFT_LSB = 0;  // [2:0]
  localparam int unsigned DFILT_SHIFT_WIDTH = 3;
  localparam int unsigned DFILT_SHIFT_MAX = 4;

  localparam int unsigned BOOST_THR_LSB = 0;  // [11:0]
  localparam int unsigned BOOST_CYCLES_LSB = 0;  // [9:0]
  localparam int unsigned BOOST_HOLDOFF_LSB = 16;  // [25:16]

  localparam int unsigned OVUV_UV_LSB = 0;  // [11:0]
  localparam int unsigned OVUV_OV_LSB = 16;  // [27:16]

  localparam int unsigned OC_THR_LSB = 0;  // [10:0]
  localparam int unsigned OC_PERIODS_LSB = 16;  // [23:16]

  localparam int unsigned CAL_OFFSET_LSB = 0;  // [7:0]
  localparam int unsigned CAL_GAIN_LSB = 16;  // [25:16]

  localparam int unsigned MANUAL_DUTY_LSB = 0;  // [17:0]
  localparam int unsigned DUTY_LSB = 0;  // [13:0]
  localparam int unsigned COUNT_BITS = 16;

  // EVENT COUNTERS, ORDER OF ADDRESSES AND OF THE CNT_CLEAR BITS
  typedef enum logic [2:0] {
    CNT_OC_TRUNC = 3'd0,
    CNT_BOOST    = 3'd1,
    CNT_RUNT     = 3'd2,
    CNT_LIMIT    = 3'd3,
    CNT_DROP     = 3'd4,
    CNT_CLIP     = 3'd5
  } cnt_src_e;
  localparam int unsigned NUM_CNT = 6;

  // INTERRUPT SOURCES
  typedef enum logic [2:0] {
    IRQ_FAULT      = 3'd0,
    IRQ_RAMP_DONE  = 3'd1,
    IRQ_BOOST      = 3'd2,
    IRQ_APPLY_DONE = 3'd3,
    IRQ_TGT_CLAMP  = 3'd4,
    IRQ_VFULL      = 3'd5,
    IRQ_VDROP      = 3'd6,
    IRQ_CMD_LIMIT  = 3'd7
  } irq_src_e;
  localparam int unsigned NUM_IRQ = 8;

  // SHADOWED SET
  // One copy is written by software, one is taken when an apply is armed and
  // one is in force.
  typedef struct packed {
    hm_pkg::nph_t                 nph;
    hm_pkg::min_time_t            min_on;
    hm_pkg::min_time_t            min_off;
    hm_pkg::max_on_t              max_on;
    hm_pkg::rll_t                 r_ll;
    logic                         bal_en;
    logic [3:0]                   bal_shift;
    logic [hm_pkg::TRIM_BITS-2:0] trim_limit;
    logic                         bank;
  } shadow_t;

  // RESET VALUES
  localparam logic [2:0] PHASES_RESET = 3'd4;
  localparam logic [4:0] MIN_ON_RESET = 5'd2;
  localparam logic [4:0] MIN_OFF_RESET = 5'd2;
  localparam logic [9:0] MAX_ON_RESET = 10'd512;
  localparam logic [11:0] VADC_CENTER_RESET = 12'd3000;
  localparam logic [11:0] VMIN_RESET = 12'd0;
  localparam logic [11:0] VMAX_RESET = 12'd4000;
  localparam logic [9:0] GAIN_RESET = 10'd256;
  localparam logic [11:0] OV_RESET = 12'd3600;
  localparam logic [11:0] UV_RESET = 12'd0;
  localparam logic [10:0] OC_THR_RESET = 11'd1023;
  localparam logic [7:0] OC_PERIODS_RESET = 8'd4;
  localparam logic [11:0] BOOST_THR_RESET = 12'd4095;
  localparam logic [9:0] BOOST_CYCLES_RESET = 10'd64;
  localparam logic [9:0] BOOST_HOLDOFF_RESET = 10'd512;
  localparam logic [3:0] BALANCE_SHIFT_RESET = 4'd6;
  localparam logic [5:0] TRIM_LIMIT_RESET = 6'd16;
  localparam logic [3:0] V_AVG_SHIFT_RESET = 4'd4;
  localparam logic [3:0] I_AVG_SHIFT_RESET = 4'd4;
  localparam logic [7:0] VMISS_RESET = 8'd0;
  localparam logic [5:0] FAULT_EN_RESET = 6'b00_1101;  // OV, OC, STAGE
  localparam logic [5:0] FAULT_ACT_RESET = 6'b00_0000;

endpackage
