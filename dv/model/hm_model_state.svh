// Every register of the reference model, one field per register of the specification.

// PORT VALUES OF ONE CYCLE
typedef struct {
  bit        rst_n;
  bit        psel;
  bit        penable;
  bit        pwrite;
  bit [11:0] paddr;
  bit [31:0] pwdata;
  bit [3:0]  pstrb;
  bit        tgt_valid;
  bit [11:0] tgt_code;
  bit [2:0]  tgt_slew;
  bit        vadc_valid;
  bit [9:0]  vadc_data;
  bit        iadc_valid;
  bit [3:0]  iadc_phase;
  bit [7:0]  iadc_data;
  bit [15:0] stage_fault;
} hm_in_t;

typedef struct {
  bit [31:0] prdata;
  bit        pready;
  bit        pslverr;
  bit        tgt_ready;
  bit [15:0] pwm;
  bit [15:0] en;
  bit        fine_strobe;
  bit [3:0]  fine_phase;
  bit [4:0]  fine_code;
  bit        irq;
} hm_out_t;

class hm_model_state;

  // RESET SYNCHRONIZER AND APB READY
  bit                 reset_sync1;
  bit                 reset_sync2;
  bit                 apb_ready;

  // TIME BASE
  int unsigned        cycle;
  int unsigned        slot;

  // CONTROL
  bit                 ctrl_en;
  bit                 ctrl_manual;

  // SHADOW, PENDING AND IN-FORCE SETS
  int unsigned        shadow_nph;
  int unsigned        shadow_min_on;
  int unsigned        shadow_min_off;
  int unsigned        shadow_max_on;
  int unsigned        shadow_rll;
  bit                 shadow_bal_en;
  int unsigned        shadow_bal_shift;
  int unsigned        shadow_bal_limit;
  bit                 shadow_bank;

  int unsigned        pend_nph;
  int unsigned        pend_min_on;
  int unsigned        pend_min_off;
  int unsigned        pend_max_on;
  int unsigned        pend_rll;
  bit                 pend_bal_en;
  int unsigned        pend_bal_shift;
  int unsigned        pend_bal_limit;
  bit                 pend_bank;

  int unsigned        nph;
  int unsigned        min_on;
  int unsigned        min_off;
  int unsigned        max_on;
  int unsigned        duty_limit;  // 18-bit format
  int unsigned        rll;
  bit                 bal_en;
  int unsigned        bal_shift;
  int unsigned        bal_limit;
  bit                 bank;

  bit                 apply_pending;
  bit                 apply_armed;

  // PLAIN REGISTERS
  int unsigned        vadc_center;
  int unsigned        vmin;
  int unsigned        vmax;
  int unsigned        v_shift;
  int unsigned        i_shift;
  int unsigned        vmiss_slots;
  int unsigned        kp                                                                     [ 2];
  int unsigned        ki                                                                     [ 2];
  int unsigned        kd                                                                     [ 2];
  int unsigned        dfilt                                                                  [ 2];
  int unsigned        boost_thr;
  int unsigned        boost_cycles;
  int unsigned        holdoff_cycles;
  int unsigned        manual_duty;
  bit          [ 5:0] fault_en;
  bit          [ 5:0] fault_act;
  bit          [ 5:0] fault_clear;  // strobe in the cycle after the access cycle
  int unsigned        ov_thr;
  int unsigned        uv_thr;
  int unsigned        oc_thr;
  int unsigned        oc_periods;
  bit          [ 7:0] irq_sts;
  bit          [ 7:0] irq_en;
  bit                 irq;
  int unsigned        cal_offset                                                             [16];
  int unsigned        cal_gain                                                               [16];
  int unsigned        counter                                                                [ 6];
  bit          [ 5:0] fault_latch_seen;  // latch of the cycle before, for the FAULT event

  // APB READ PATH
  bit                 apb_access;  // setup seen, so this is an access cycle
  bit                 apb_read;
  bit                 apb_error;  // unmapped or read-only write, decoded in the setup cycle
  int unsigned        apb_addr;

  // SENSING
  bit                 vs_valid;
  int                 vs_v;
  bit                 vs_early;
  bit                 vs_full;
  bit                 vloop_valid;
  int                 vrail;
  int unsigned        early_timer;
  bit                 evt_vdrop;
  bit                 evt_vfull;
  longint             v_acc;
  longint             i_total_acc;
  bit                 v_avg_due;  // add of the voltage average at the next edge
  int                 v_avg_x;
  int unsigned        v_avg_shift;
  bit                 i_avg_due;  // add of the total average at the next edge
  int                 i_avg_x;
  int unsigned        i_avg_shift;
  longint             i_phase_acc                                                            [16];
  bit                 cur1_valid;
  int unsigned        cur1_phase;
  int unsigned        cur1_raw;
  bit                 cur2_valid;
  int unsigned        cur2_phase;
  int                 cur2_diff;
  int unsigned        cur2_gain;
  bit                 is_valid;
  int unsigned        is_phase;
  int                 is_current;
  int                 table_current                                                          [16];
  int                 total_entry                                                            [16];
  int                 i_total;
  int unsigned        age                                                                    [16];
  int unsigned        vmiss_count;
  bit                 vmiss;
  bit                 istale;

  // REFERENCE
  int unsigned        target;
  int unsigned        target_slew;
  longint             ramp;
  bit                 run_seen;  // run was high in the cycle before
  longint             ll_product;
  longint             ll_ramp;
  int unsigned        ref_ll;
  bit                 evt_ramp_done;
  bit                 evt_tgt_clamp;

  // COMPENSATOR
  bit                 manual_slot;
  int unsigned        manual_slot_duty;
  bit                 slot_had_duty;
  bit                 mul_valid;
  longint             mul_e;
  longint             mul_de;
  longint             mul_kp;
  longint             mul_ki;
  longint             mul_kd;
  longint             mul_shift;
  bit                 sum_valid;
  longint             sum_e;
  longint             sum_p;
  longint             sum_d;
  longint             sum_i;
  longint             sum_shift;
  longint             sum_filter_prev;  // filter state read in the multiply stage
  bit                 clamp_valid;
  longint             clamp_e;
  longint             clamp_sum;
  longint             clamp_integ;
  longint             integ;
  longint             filter;  // derivative filter state
  bit                 hist_valid;
  longint             hist_e;
  bit                 duty_valid;
  int unsigned        duty;
  bit                 boost;
  bit                 boost_start;
  int unsigned        boost_left;
  int unsigned        holdoff_left;

  // REQUANTIZER
  int unsigned        residue;
  int unsigned        input_duty;  // last accepted duty u
  // Runt carry of each carry slot, 16 and 17 for one phase
  int                 carry                                                                  [18];
  int unsigned        base;
  int unsigned        cmd;
  int                 served;
  int unsigned        cmd_slot;
  int                 window_carry;  // carry of the slot when it was taken
  bit                 slot_accepted;
  bit                 period_odd;  // parity of the periods counted from reset

  // EDGE GENERATOR REGISTERS
  int unsigned        lsb_d;
  int unsigned        lsb_k;
  int unsigned        lsb_mode;  // 0 none, 1 runt, 2 normal
  int unsigned        lsb_fall;  // T in fine steps
  int                 lsb_served;
  int unsigned        lsb_slot;
  int unsigned        lsb_pulse;  // minimum pulse P in fine steps
  int                 lsb_head_trim;  // trim of the phase at rel = k, E itself at k = 0
  bit                 lsb_clamped;  // T differs from d plus trim
  bit                 fine_strobe;
  int unsigned        fine_phase;
  int unsigned        fine_code;
  bit                 report_valid;
  int unsigned        report_slot;
  int                 report_served;
  int                 report_adjust;

  // MODULATOR
  bit          [15:0] pwm;
  int unsigned        on_timer                                                               [16];
  int unsigned        off_timer                                                              [16];
  bit          [15:0] off_delay;  // fall carried a fine code, off timer starts a cycle late
  bit                 limited;  // the run set was not taken
  bit                 extended;  // designated fall committed into the next window
  int unsigned        extended_phase;
  int unsigned        extended_left;  // decisions up to the one that takes it low
  int unsigned        extended_code;
  bit                 extended_tail;  // placed after the next window start
  bit                 extended_strobe;  // its strobe went out
  bit                 window_judged;  // the window of the current cycle has been judged
  bit          [15:0] window_fell;  // phases with a designated fall in the current window
  bit                 head_hold;  // the head fell as E and stays E to the window end
  int unsigned        head_hold_phase;
  bit                 count_rise;  // pulse raised by a count rise, no designated fall this window
  bit          [15:0] spent;  // cut at the maximum on-time before its own window, to its rotation end
  int unsigned        count_rise_phase;
  bit                 boost_ignore;  // boost that rose while the loop was stopped or waiting
  bit                 start_wait;
  bit                 evt_runt;
  bit                 evt_limit;
  bit                 evt_clip;
  int unsigned        clip_new;  // clips decided in the cycle before
  int unsigned        clip_pending;  // clips not yet signalled
  int unsigned        evt_duty;

  // PROTECTION
  bit          [15:0] stage_sync1;
  bit          [15:0] stage_sync2;
  bit          [15:0] cut;
  bit          [15:0] suppress;
  int unsigned        oc_count                                                               [16];
  bit          [15:0] oc_seen;
  bit          [ 5:0] latch;
  bit          [15:0] stage_latch;
  bit          [15:0] oc_latch;
  bit          [15:0] pin_pwm;
  bit          [15:0] pin_en;
  bit          [15:0] hold;
  bit                 pin_fault_state;
  bit                 last_v_valid;
  int                 last_v;
  bit                 oc_trunc;
  int unsigned        nph_previous;  // phase count of the cycle before, 0 out of reset
  bit                 bal1_valid;
  int unsigned        bal1_phase;
  int                 bal1_diff;
  int unsigned        bal1_shift;
  bit                 bal2_valid;
  int unsigned        bal2_phase;
  longint             bal2_delta;
  longint             bal2_prop;
  longint             bal2_limit;
  bit                 bal3_valid;  // the integrator was updated, the command follows
  int unsigned        bal3_phase;
  longint             bal3_acc;
  longint             bal3_prop;
  longint             bal3_limit;
  // Integrator with 16 fraction bits and trim command with 8
  longint             trim_acc                                                               [16];
  longint             trim_cmd                                                               [16];
  int unsigned        trim_res                                                               [16];
  int                 trim                                                                   [16];

  function new();
    reset_all();
  endfunction

  // RESET VALUES
  function void reset_all();
    reset_sync1 = 1'b0;
    reset_sync2 = 1'b0;
    reset_logic();
  endfunction

  function void reset_logic();
    apb_ready = 1'b0;
    cycle = 0;
    slot = 0;
    ctrl_en = 1'b0;
    ctrl_manual = 1'b0;
    shadow_nph = 4;
    shadow_min_on = 2;
    shadow_min_off = 2;
    shadow_max_on = 512;
    shadow_rll = 0;
    shadow_bal_en = 1'b0;
    shadow_bal_shift = 6;
    shadow_bal_limit = 16;
    shadow_bank = 1'b0;
    pend_nph = 4;
    pend_min_on = 2;
    pend_min_off = 2;
    pend_max_on = 512;
    pend_rll = 0;
    pend_bal_en = 1'b0;
    pend_bal_shift = 6;
    pend_bal_limit = 16;
    pend_bank = 1'b0;
    nph = 4;
    min_on = 2;
    min_off = 2;
    max_on = 512;
    duty_limit = hm_duty_limit(512, 2);
    rll = 0;
    bal_en = 1'b0;
    bal_shift = 6;
    bal_limit = 16;
    bank = 1'b0;
    apply_pending = 1'b0;
    apply_armed = 1'b0;
    vadc_center = 3000;
    vmin = 0;
    vmax = 4000;
    v_shift = 4;
    i_shift = 4;
    vmiss_slots = 0;
    foreach (kp[b]) begin
      kp[b] = 0;
      ki[b] = 0;
      kd[b] = 0;
      dfilt[b] = 0;
    end
    boost_thr = 4095;
    boost_cycles = 64;
    holdoff_cycles = 512;
    manual_duty = 0;
    fault_en = 6'h0D;
    fault_act = '0;
    fault_clear = '0;
    ov_thr = 3600;
    uv_thr = 0;
    oc_thr = 1023;
    oc_periods = 4;
    irq_sts = '0;
    irq_en = '0;
    irq = 1'b0;
    foreach (cal_offset[p]) begin
      cal_offset[p] = 0;
      cal_gain[p]   = 256;
    end
    foreach (counter[i]) counter[i] = 0;
    fault_latch_seen = '0;
    apb_access = 1'b0;
    apb_read = 1'b0;
    apb_error = 1'b0;
    apb_addr = 0;

    vs_valid = 1'b0;
    vs_v = 0;
    vs_early = 1'b0;
    vs_full = 1'b0;
    vloop_valid = 1'b0;
    vrail = 0;
    early_timer = 32;
    evt_vdrop = 1'b0;
    evt_vfull = 1'b0;
    v_acc = 0;
    i_total_acc = 0;
    v_avg_due = 1'b0;
    v_avg_x = 0;
    v_avg_shift = 0;
    i_avg_due = 1'b0;
    i_avg_x = 0;
    i_avg_shift = 0;
    cur1_valid = 1'b0;
    cur1_phase = 0;
    cur1_raw = 0;
    cur2_valid = 1'b0;
    cur2_phase = 0;
    cur2_diff = 0;
    cur2_gain = 0;
    is_valid = 1'b0;
    is_phase = 0;
    is_current = 0;
    foreach (table_current[p]) begin
      table_current[p] = 0;
      total_entry[p] = 0;
      i_phase_acc[p] = 0;
      age[p] = 0;
    end
    i_total = 0;
    vmiss_count = 0;
    vmiss = 1'b0;
    istale = 1'b0;

    target = 0;
    target_slew = 0;
    ramp = 0;
    run_seen = 1'b0;
    ll_product = 0;
    ll_ramp = 0;
    ref_ll = 0;
    evt_ramp_done = 1'b0;
    evt_tgt_clamp = 1'b0;

    manual_slot = 1'b0;
    manual_slot_duty = 0;
    slot_had_duty = 1'b0;
    mul_valid = 1'b0;
    mul_e = 0;
    mul_de = 0;
    mul_kp = 0;
    mul_ki = 0;
    mul_kd = 0;
    mul_shift = 0;
    sum_valid = 1'b0;
    sum_e = 0;
    sum_p = 0;
    sum_d = 0;
    sum_i = 0;
    sum_shift = 0;
    sum_filter_prev = 0;
    clamp_valid = 1'b0;
    clamp_e = 0;
    clamp_sum = 0;
    clamp_integ = 0;
    integ = 0;
    filter = 0;
    hist_valid = 1'b0;
    hist_e = 0;
    duty_valid = 1'b0;
    duty = 0;
    boost = 1'b0;
    boost_start = 1'b0;
    boost_left = 0;
    holdoff_left = 0;

    residue = 0;
    input_duty = 0;
    foreach (carry[q]) carry[q] = 0;
    base = 0;
    cmd = 0;
    served = 0;
    cmd_slot = 0;
    window_carry = 0;
    slot_accepted = 1'b0;
    period_odd = 1'b0;

    lsb_d = 0;
    lsb_k = 0;
    lsb_mode = 0;
    lsb_fall = 0;
    lsb_served = 0;
    lsb_slot = 0;
    lsb_pulse = 32;
    lsb_head_trim = 0;
    lsb_clamped = 1'b0;
    fine_strobe = 1'b0;
    fine_phase = 0;
    fine_code = 0;
    report_valid = 1'b0;
    report_slot = 0;
    report_served = 0;
    report_adjust = 0;

    pwm = '0;
    foreach (on_timer[p]) begin
      on_timer[p] = 0;
      off_timer[p] = 31;
      oc_count[p] = 0;
      trim_acc[p] = 0;
      trim_cmd[p] = 0;
      trim_res[p] = 0;
      trim[p] = 0;
    end
    off_delay = '0;
    limited = 1'b0;
    extended = 1'b0;
    extended_phase = 0;
    extended_left = 0;
    extended_code = 0;
    extended_tail = 1'b0;
    extended_strobe = 1'b0;
    window_judged = 1'b0;
    window_fell = '0;
    head_hold = 1'b0;
    head_hold_phase = 0;
    count_rise = 1'b0;
    count_rise_phase = 0;
    spent = '0;
    boost_ignore = 1'b0;
    start_wait = 1'b1;
    evt_runt = 1'b0;
    evt_limit = 1'b0;
    evt_clip = 1'b0;
    clip_new = 0;
    clip_pending = 0;
    evt_duty = 0;

    stage_sync1 = '0;
    stage_sync2 = '0;
    cut = '0;
    suppress = '0;
    oc_seen = '0;
    latch = '0;
    stage_latch = '0;
    oc_latch = '0;
    pin_pwm = '0;
    pin_en = '0;
    hold = '0;
    pin_fault_state = 1'b0;
    last_v_valid = 1'b0;
    last_v = 0;
    oc_trunc = 1'b0;
    nph_previous = 0;
    bal1_valid = 1'b0;
    bal1_phase = 0;
    bal1_diff = 0;
    bal1_shift = 0;
    bal2_valid = 1'b0;
    bal2_phase = 0;
    bal2_delta = 0;
    bal2_prop = 0;
    bal2_limit = 0;
    bal3_valid = 1'b0;
    bal3_phase = 0;
    bal3_acc = 0;
    bal3_prop = 0;
    bal3_limit = 0;
  endfunction

endclass
