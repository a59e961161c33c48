// Types shared by the paths of the reference model.

// PINS
typedef struct {
  bit                                    rst_n;
  bit                                    psel;
  bit                                    penable;
  bit                                    pwrite;
  bit [ADDR_BITS-1:0]                    paddr;
  bit [31:0]                             pwdata;
  bit [3:0]                              pstrb;
  bit [NUM_ENGINES-1:0][READY_BITS-1:0]  ready;
  bit [NUM_ENGINES-1:0][CLASS_BITS-1:0]  issue_class;
  bit [NUM_SENSORS-1:0][SENSOR_BITS-1:0] sensor_code;
  bit                                    tgt_ready;
  bit                                    pll_lock;
} hm_dpc_in_t;

typedef struct packed {
  bit [31:0]            prdata;
  bit [31:0]            prdata_mask;  // bits of prdata that the model predicts
  bit                   pready;
  bit                   pslverr;
  bit [NUM_ENGINES-1:0] grant;
  bit                   clk_stretch;
  bit                   power_pins_known;  // the power path predicts the target and ratio ports
  bit                   tgt_valid;
  bit [VCODE_BITS-1:0]  tgt_code;
  bit [SLEW_BITS-1:0]   tgt_slew;
  bit [RATIO_BITS-1:0]  ratio;
  bit                   ratio_valid;
  bit                   irq;
} hm_dpc_out_t;

// CONFIGURATION IN FORCE
// Register fields as the units see them in a cycle, shadows already applied.
typedef struct {
  bit          droop_en;
  bit          limit_en;
  bit          pstate_en;
  int unsigned valid_low;
  int unsigned valid_high;
  bit [NUM_SENSORS-1:0] mask;
  int          offset[NUM_SENSORS];
  int unsigned emergency;
  int unsigned warning;
  int unsigned emergency_release;
  int unsigned warning_release;
  int unsigned stretch_hold;
  int unsigned stretch_release;
  int unsigned cap_hold;
  int unsigned cap_release;
  int unsigned droop_cap;
  bit [NUM_ENGINES-1:0] engine_en;
  int unsigned ramp_step;
  int unsigned headroom;
  int unsigned ramp_fall;
  int unsigned weight[NUM_CLASSES];
  int unsigned static_energy;
  int unsigned shift[NUM_WINDOWS];
  longint unsigned limit[NUM_WINDOWS];
  int unsigned kp[NUM_WINDOWS];
  int unsigned ki[NUM_WINDOWS];
  int unsigned budget_max;
  int unsigned windup_margin;
  int unsigned up_margin;
  int unsigned pstate_max;
  int unsigned slew;
  int unsigned down_blocks;
  int unsigned up_blocks;
  int unsigned settle_per_code;
  int unsigned ready_timeout;
  int unsigned lock_timeout;
  int unsigned table_vcode[NUM_PSTATES];
  int unsigned table_ratio[NUM_PSTATES];
  int unsigned table_scale[NUM_PSTATES];
} hm_dpc_cfg_t;

// ONE CYCLE
// Values formed in a cycle before any register of the model is updated. Every
// path reads the others only through this record.
typedef struct {
  bit                   in_reset;  // internal reset of the block
  bit                   block_start;
  int unsigned          block_cycle;
  hm_dpc_cfg_t          cfg;

  // APB access cycle
  bit                   access;
  bit                   write_ok;  // write that the slave takes
  bit                   read;
  int unsigned          addr;  // word address of the transfer
  bit [31:0]            wdata;
  bit [3:0]             wstrb;

  // Strobes from the register file
  bit [NUM_CNT-1:0]     counter_clear;
  bit [NUM_SENSORS-1:0] fault_clear;
  bit [NUM_SENSORS-1:0] min_hold_clear;
  bit                   pstate_error_clear;

  // Sense and droop
  int unsigned          code[NUM_SENSORS];
  bit [NUM_SENSORS-1:0] code_valid;
  bit [NUM_SENSORS-1:0] above;
  bit                   emergency;
  bit                   warning;
  bit                   fail_safe;
  bit                   cap_trigger;
  bit                   droop_active;  // droop cap toward the grant unit, this cycle
  int unsigned          droop_cap;

  // Grant
  bit [NUM_ENGINES-1:0] grant;
  bit [NUM_ENGINES-1:0][CLASS_BITS-1:0] issue_class;
  int unsigned          demand;  // registered demand toward the limit

  // Power path
  int unsigned          power_budget;

  // Events toward the interrupt status, high in this cycle
  bit [NUM_IRQ-1:0]     irq_event;
} hm_dpc_cycle_t;

// SHADOWED REGISTERS
localparam int unsigned NUM_SHADOWS = 23;
localparam int unsigned SHADOW_ADDRESSES[NUM_SHADOWS] = '{
    'h064, 'h068, 'h070, 'h074, 'h078, 'h080, 'h084, 'h088, 'h090, 'h094, 'h098, 'h0A0,
    'h0A4, 'h0B4, 'h0B8, 'h0C0, 'h0C4, 'h0C8, 'h0CC, 'h0D0, 'h0D4, 'h0D8, 'h0DC};

// HELPERS
function automatic int unsigned clamp_field(input int unsigned value, input int unsigned maximum);
  return (value > maximum) ? maximum : value;
endfunction

function automatic bit [31:0] strobe_mask(input bit [3:0] strb);
  bit [31:0] mask;
  for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
  return mask;
endfunction

function automatic int unsigned count_ones(input bit [NUM_ENGINES-1:0] vector);
  int unsigned total;
  total = 0;
  for (int e = 0; e < NUM_ENGINES; e++) total += vector[e];
  return total;
endfunction
