// Shared sizes, number formats and inter-unit types of the Harmattan-MPM block.
package hm_pkg;

  // SIZE
  // The formal proofs build the block at 4 phases, 4-cycle slots and 2 fine bits.
`ifdef HM_SMALL
  localparam int unsigned NUM_PHASES = 4;
  localparam int unsigned SLOT_BITS = 2;
  localparam int unsigned FINE_BITS = 2;
`else
  localparam int unsigned NUM_PHASES = 16;
  localparam int unsigned SLOT_BITS = 5;
  localparam int unsigned FINE_BITS = 5;
`endif

  localparam int unsigned PHASE_BITS = $clog2(NUM_PHASES);
  localparam int unsigned SLOT_CYCLES = 1 << SLOT_BITS;
  localparam int unsigned PERIOD_BITS = PHASE_BITS + SLOT_BITS;
  localparam int unsigned PERIOD_CYCLES = 1 << PERIOD_BITS;
  localparam int unsigned FINE_STEPS = 1 << FINE_BITS;

  // DUTY FORMATS
  // Command: one LSB is one fine step, 1/2^DUTY_BITS of the period.
  localparam int unsigned DUTY_BITS = PHASE_BITS + SLOT_BITS + FINE_BITS;
  localparam int unsigned DUTY_FRAC_BITS = 4;
  localparam int unsigned COMP_BITS = DUTY_BITS + DUTY_FRAC_BITS;
  localparam int unsigned DUTY_MAX = (1 << DUTY_BITS) - 1;

  typedef logic [DUTY_BITS-1:0] duty_t;  // 14-bit command, fine steps
  typedef logic [COMP_BITS-1:0] comp_duty_t;  // 18-bit duty, 1/16 fine step

  // Runt carry and its reports, in signed fine steps with room for two minimum pulses.
  localparam int unsigned CARRY_BITS = SLOT_BITS + FINE_BITS + 2;
  typedef logic signed [CARRY_BITS-1:0] carry_t;

  // Carry slots: one per phase, and two that alternate by period at one phase.
  localparam int unsigned CARRY_SLOTS = NUM_PHASES + 2;
  localparam int unsigned CARRY_SLOT_BITS = $clog2(CARRY_SLOTS);
  typedef logic [CARRY_SLOT_BITS-1:0] carry_slot_t;

  // PHASE COUNT
  // The phase count is carried as log2(N); shed depth s = PHASE_BITS - log2(N).
  localparam int unsigned NPH_BITS = $clog2(PHASE_BITS + 1);
  typedef logic [NPH_BITS-1:0] nph_t;
  typedef logic [NUM_PHASES-1:0] phase_mask_t;
  typedef logic [PHASE_BITS-1:0] phase_idx_t;

  // Rotation positions of the phases against the command's k.
  typedef struct packed {
    phase_mask_t below;   // rel < k
    phase_mask_t at_k;    // rel = k
    phase_mask_t after;   // rel = k + 1
    phase_mask_t beyond;  // rel > k
  } run_masks_t;

  // The command's k as the phase set reads it, decoded at the phase count of its decision.
  typedef struct packed {
    logic [PHASE_BITS-1:0] k;
    logic [PHASE_BITS:0]   plus;        // k + 1
    logic [PHASE_BITS-1:0] less;        // k - 1, or 0 at k = 0
    logic                  zero;        // k = 0
    logic                  one;         // k = 1
    logic                  tail;        // k = N - 1 with two or more phases
    logic                  top_single;  // k = N - 1 at one phase
    logic                  fits;        // k <= N - 1
  } run_k_t;

  // TIMING LIMITS
  // Minimum on and off times are 0 to SLOT_CYCLES-1 cycles; max on is 1 to PERIOD_CYCLES.
  typedef logic [SLOT_BITS-1:0] min_time_t;
  typedef logic [PERIOD_BITS:0] max_on_t;

  // VOLTAGE FORMATS
  // Target code: 0.25 mV per LSB. Rail voltage: the same unit, signed, from
  // v = VADC_CENTER + 2 * sample. Load-line reference: target code with 4 fraction bits.
  localparam int unsigned VCODE_BITS = 12;
  localparam int unsigned VADC_BITS = 10;
  localparam int unsigned VRAIL_BITS = 14;
  localparam int unsigned REF_FRAC_BITS = 4;
  localparam int unsigned REF_BITS = VCODE_BITS + REF_FRAC_BITS;
  localparam int unsigned RAMP_FRAC_BITS = 16;
  localparam int unsigned RAMP_BITS = VCODE_BITS + RAMP_FRAC_BITS;
  localparam int unsigned SLEW_BITS = 3;
  localparam int unsigned ERR_BITS = 18;

  typedef logic [VCODE_BITS-1:0] vcode_t;
  typedef logic signed [VADC_BITS-1:0] vadc_t;
  typedef logic signed [VRAIL_BITS-1:0] vrail_t;
  typedef logic [REF_BITS-1:0] vref_t;
  typedef logic [RAMP_BITS-1:0] ramp_t;
  typedef logic [SLEW_BITS-1:0] slew_t;
  typedef logic signed [ERR_BITS-1:0] verr_t;  // ref_ll - v, 4 fraction bits

  // CURRENT FORMATS
  // Calibrated current: 0.25 A per LSB, signed. Offset in raw ADC codes,
  // gain unsigned with 8 fraction bits (256 is unity).
  localparam int unsigned IADC_BITS = 8;
  localparam int unsigned ICAL_BITS = 12;
  localparam int unsigned ITOT_BITS = ICAL_BITS + PHASE_BITS;
  localparam int unsigned GAIN_BITS = 10;
  localparam int unsigned GAIN_FRAC_BITS = 8;
  localparam int unsigned RLL_BITS = 16;
  localparam int unsigned RLL_FRAC_BITS = 12;  // R_LL LSB is 2^-12 mOhm

  typedef logic [IADC_BITS-1:0] iadc_t;
  typedef logic signed [ICAL_BITS-1:0] icur_t;
  typedef logic signed [ITOT_BITS-1:0] itot_t;
  typedef logic [GAIN_BITS-1:0] gain_t;
  typedef logic [RLL_BITS-1:0] rll_t;

  // PID COEFFICIENTS
  localparam int unsigned COEF_BITS = 16;
  typedef logic [COEF_BITS-1:0] coef_t;

  // BALANCE TRIMS
  // Trim applied by the edge generator: signed whole fine steps.
  // Integrator state: fine steps with TRIM_FRAC_BITS fraction bits.
  localparam int unsigned TRIM_BITS = 7;
  localparam int unsigned TRIM_FRAC_BITS = 8;
  localparam int unsigned TRIM_ACC_BITS = TRIM_BITS + TRIM_FRAC_BITS;
  typedef logic signed [TRIM_BITS-1:0] trim_t;
  typedef logic signed [TRIM_ACC_BITS-1:0] trim_acc_t;

  // FAULT SOURCES
  typedef enum logic [2:0] {
    FLT_OV     = 3'd0,
    FLT_UV     = 3'd1,
    FLT_OC     = 3'd2,
    FLT_STAGE  = 3'd3,
    FLT_VMISS  = 3'd4,
    FLT_ISTALE = 3'd5
  } fault_src_e;
  localparam int unsigned NUM_FAULTS = 6;
  typedef logic [NUM_FAULTS-1:0] fault_vec_t;

  typedef enum logic {
    ACT_LOW = 1'b0,
    ACT_TRISTATE = 1'b1
  } fault_act_e;

  // TIME BASE
  // Driven by the modulator; every unit takes its slot and period strobes from it.
  typedef struct packed {
    logic [SLOT_BITS-1:0]  cycle;             // cycle within the slot
    logic [PHASE_BITS-1:0] slot;              // slot within the period
    logic                  slot_start;        // cycle == 0
    logic                  period_start;      // first cycle of slot 0
    logic                  window_start;      // first cycle of a window at the count in force
    logic                  last_window_start; // first cycle of the period's last window
  } timebase_t;

  // SAMPLES
  typedef struct packed {
    logic   valid;  // every registered voltage sample
    vrail_t v;
    logic   early;  // arrived less than one slot after the last accepted sample
    logic   full;   // ADC at either end of its range
  } vsample_t;

  typedef struct packed {
    logic       valid;  // calibrated sample of an active phase
    phase_idx_t phase;
    icur_t      current;
  } isample_t;

  // CONFIGURATION FROM THE REGISTER FILE
  typedef struct packed {
    vcode_t                               vadc_center;
    logic [3:0]                           v_avg_shift;
    logic [3:0]                           i_avg_shift;
    logic [3:0]                           i_avg_shift_next;  // value in the next cycle
    logic [7:0]                           vmiss_slots;       // 0 disables the check
    logic [NUM_PHASES-1:0][IADC_BITS-1:0] offset;
    logic [NUM_PHASES-1:0][GAIN_BITS-1:0] gain;
  } sense_cfg_t;

  typedef struct packed {
    vcode_t vmin;
    vcode_t vmax;
    rll_t   r_ll;  // shadowed
  } ref_cfg_t;

  typedef struct packed {
    logic        manual;
    comp_duty_t  manual_duty;
    coef_t       kp;              // active bank
    coef_t       ki;
    coef_t       kd;
    logic [2:0]  dfilt_shift;     // derivative filter coefficient 2^-shift, 0 is off
    logic [11:0] boost_thr;       // error in target codes
    logic [9:0]  boost_cycles;    // values below one slot act as one slot
    logic [9:0]  holdoff_cycles;
  } comp_cfg_t;

  typedef struct packed {
    nph_t       nph;            // phase count in force
    nph_t       nph_next;       // phase count of an armed apply
    logic       apply_armed;    // an apply will be copied at the next period start
    min_time_t  min_on;         // cycles
    min_time_t  min_off;        // cycles
    max_on_t    max_on;         // cycles, PERIOD_CYCLES sets no limit
    min_time_t  min_on_ahead;   // min_on of the next cycle
    min_time_t  min_off_ahead;  // min_off of the next cycle
    max_on_t    max_on_ahead;   // max_on of the next cycle
    comp_duty_t duty_limit;     // min(max_on, PERIOD_CYCLES - min_off) * FINE_STEPS, 18-bit format
  } mod_cfg_t;

  typedef struct packed {
    fault_vec_t  fault_en;
    fault_vec_t  fault_act;     // 1 is tri-state
    fault_vec_t  fault_clear;   // one-cycle write-one-to-clear strobes
    vcode_t      ov_thr;
    vcode_t      uv_thr;
    logic [ICAL_BITS-2:0] oc_thr;  // calibrated units, positive
    logic [7:0]  oc_periods;    // consecutive truncated periods to latch, 0 acts as 1
    logic        bal_en;
    logic [3:0]  bal_shift;
    logic [TRIM_BITS-2:0] trim_limit;  // fine steps
  } prot_cfg_t;

  // EVENTS AND STATUS TOWARDS THE REGISTER FILE
  typedef struct packed {
    logic vdrop;   // early voltage sample kept from the loop
    logic vfull;   // full-scale voltage sample
  } sense_evt_t;

  typedef struct packed {
    vrail_t                          v_avg;
    itot_t                           i_total;
    itot_t                           i_total_avg;
    logic [NUM_PHASES-1:0][ICAL_BITS-1:0] i_phase_avg;
  } sense_tlm_t;

  typedef struct packed {
    logic ramp_done;
    logic tgt_clamp;
  } ref_evt_t;

  typedef struct packed {
    logic       boost_start;
    logic       boost_active;
  } comp_evt_t;

  typedef struct packed {
    logic  runt;       // a pulse carried or extended to the minimum
    logic  limit;      // a command limited to keep the modulator rules
    logic  clip;       // a designated fall clipped to its window
    duty_t duty;       // command in force
  } mod_evt_t;

  typedef struct packed {
    logic       oc_trunc;     // one truncation started
    fault_vec_t fault_raw;    // live sources
    fault_vec_t fault_latch;  // latched sources
    phase_mask_t stage_latch; // phases whose stage fault latched
    phase_mask_t oc_latch;    // phases whose overcurrent fault latched
    logic [NUM_PHASES-1:0][TRIM_ACC_BITS-1:0] trim_acc;
  } prot_sts_t;

  // FUNCTIONS
  function automatic phase_mask_t active_mask(nph_t nph);
    phase_mask_t mask;
    int unsigned shed;
    shed = PHASE_BITS - int'(nph);
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      mask[p] = ((p >> shed) << shed) == p;
    end
    return mask;
  endfunction

endpackage
