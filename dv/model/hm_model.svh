// Cycle model of hm_top, written from the interface and unit documents.
class hm_model;

  hm_model_state s;  // registers in the current cycle
  hm_model_state p;  // registers of the current cycle while the next ones are built

  int unsigned   limited_cycles;  // cycles without the run set, printed at the end of a test
  int unsigned   count_rises;  // count rises of E
  int unsigned   count_rises_at_start;  // count rises at a window start
  int unsigned   count_rise_starts;  // windows judged at the start with E high from a count rise
  int unsigned   count_rise_boosts;  // count-risen pulses still high when a boost came into force
  int unsigned   count_rise_zero_drops;  // count-risen pulses of E dropped at k = 0
  int unsigned   passed_phases;  // count rises at a window start that took the place of a passed phase
  int unsigned   passed_kept;  // passed phases left high because no count rise took their place

  function new();
    s = new();
    p = new s;
  endfunction

  function void async_reset();
    s.reset_all();
  endfunction

  // DERIVED VALUES OF THE CURRENT CYCLE

  function bit logic_in_reset(hm_model_state r);
    return !r.reset_sync2;
  endfunction

  function bit run_of(hm_model_state r);
    return r.ctrl_en && ((r.fault_en & r.latch) == 0);
  endfunction

  // Phase count of the cycle `ahead` cycles after the current one
  function int unsigned nph_ahead(hm_model_state r, int unsigned ahead);
    int unsigned position;
    position = r.slot * SlotCycles + r.cycle;
    if (r.apply_armed && position + ahead >= PeriodCycles) return r.pend_nph;
    return r.nph;
  endfunction

  function hm_time_t time_ahead(hm_model_state r, int unsigned ahead);
    int unsigned position;
    position = (r.slot * SlotCycles + r.cycle + ahead) % PeriodCycles;
    return hm_time(position % SlotCycles, position / SlotCycles, nph_ahead(r, ahead));
  endfunction

  function bit [5:0] fault_raw(hm_model_state r);
    bit          [5:0] raw;
    bit                have_v;
    int                v;
    int unsigned       limit;
    raw = '0;
    have_v = r.vs_valid || r.last_v_valid;
    v = r.vs_valid ? r.vs_v : r.last_v;
    raw[0] = have_v && v > int'(r.ov_thr);
    raw[1] = have_v && v < int'(r.uv_thr);
    limit = (r.oc_periods == 0) ? 1 : r.oc_periods;
    for (int q = 0; q < NumPhases; q++) if (r.oc_count[q] >= limit) raw[2] = 1'b1;
    raw[3] = r.stage_sync2 != 0;
    raw[4] = r.vmiss;
    raw[5] = r.istale;
    return raw;
  endfunction

  function bit coef_locked(hm_model_state r, int unsigned addr);
    int unsigned a;
    bit          coef_bank;
    a = addr & 12'hFFC;
    if (!(a inside {'h050, 'h054, 'h058, 'h05C, 'h060, 'h064, 'h068, 'h06C})) return 1'b0;
    coef_bank = a >= 'h060;
    return coef_bank == r.bank || (r.apply_armed && coef_bank == r.pend_bank);
  endfunction

  // Register word as read in the current cycle
  function bit [31:0] read_word(hm_model_state r, int unsigned addr);
    int unsigned a;
    bit [31:0] w;
    a = addr & 12'hFFC;
    w = '0;
    if (a >= 'h180 && a <= 'h1BC) begin
      w[7:0]   = r.cal_offset[(a-'h180)/4];
      w[25:16] = r.cal_gain[(a-'h180)/4];
      return w;
    end
    if (a >= 'h240 && a <= 'h27C) return 32'(signed'(12'(r.i_phase_acc[(a-'h240)/4] >>> 15)));
    if (a >= 'h280 && a <= 'h2BC) return 32'(signed'(15'(r.trim_acc[(a-'h280)/4] >>> 8)));
    case (a)
      'h000: w = 32'h484D_0101;
      'h004: w = {30'b0, r.ctrl_manual, r.ctrl_en};
      'h00C: begin
        w[2:0] = r.nph;
        w[3]   = r.apply_pending;
        w[4]   = r.apply_armed;
        w[5]   = run_of(r);
        w[6]   = r.boost;
        w[7]   = r.latch != 0;
        w[8]   = r.bank;
      end
      'h010: w[2:0] = r.shadow_nph;
      'h014: begin
        w[4:0]   = r.shadow_min_on;
        w[12:8]  = r.shadow_min_off;
        w[25:16] = r.shadow_max_on;
      end
      'h018: w[15:0] = r.shadow_rll;
      'h01C: begin
        w[0]    = r.shadow_bal_en;
        w[7:4]  = r.shadow_bal_shift;
        w[13:8] = r.shadow_bal_limit;
      end
      'h020: w[0] = r.shadow_bank;
      'h030: w[11:0] = r.vadc_center;
      'h034: begin
        w[11:0]  = r.vmin;
        w[27:16] = r.vmax;
      end
      'h038: w[11:0] = r.target;
      'h03C: begin
        w[27:0] = r.ramp;
        w[31]   = r.ramp != (longint'(r.target) << 16);
      end
      'h040: begin
        w[3:0]  = r.v_shift;
        w[7:4]  = r.i_shift;
        w[15:8] = r.vmiss_slots;
      end
      'h050: w[15:0] = r.kp[0];
      'h054: w[15:0] = r.ki[0];
      'h058: w[15:0] = r.kd[0];
      'h05C: w[2:0] = r.dfilt[0];
      'h060: w[15:0] = r.kp[1];
      'h064: w[15:0] = r.ki[1];
      'h068: w[15:0] = r.kd[1];
      'h06C: w[2:0] = r.dfilt[1];
      'h070: w[11:0] = r.boost_thr;
      'h074: begin
        w[9:0]   = r.boost_cycles;
        w[25:16] = r.holdoff_cycles;
      end
      'h078: w[17:0] = r.manual_duty;
      'h07C: w[13:0] = r.evt_duty;
      'h080: w[17:0] = r.duty;
      'h100: w[5:0] = r.fault_en;
      'h104: w[5:0] = r.fault_act;
      'h108: w[5:0] = r.latch;
      'h10C: w[5:0] = fault_raw(r);
      'h110: begin
        w[11:0]  = r.uv_thr;
        w[27:16] = r.ov_thr;
      end
      'h114: begin
        w[10:0]  = r.oc_thr;
        w[23:16] = r.oc_periods;
      end
      'h118: w[15:0] = r.stage_latch;
      'h11C: w[15:0] = r.oc_latch;
      'h120: w[7:0] = r.irq_sts;
      'h124: w[7:0] = r.irq_en;
      'h200: w = 32'(signed'(14'(r.v_acc >>> 15)));
      'h204: w = 32'(signed'(16'(r.i_total)));
      'h208: w = 32'(signed'(16'(r.i_total_acc >>> 15)));
      'h300, 'h304, 'h308, 'h30C, 'h310, 'h314: w[15:0] = r.counter[(a-'h300)/4];
      default: w = '0;
    endcase
    return w;
  endfunction

  // OUTPUTS OF THE CURRENT CYCLE
  function hm_out_t outputs(hm_in_t in);
    hm_out_t o;
    o.pready = s.apb_ready;
    o.prdata = s.apb_read ? read_word(s, s.apb_addr) : '0;
    o.pslverr = s.apb_access && (s.apb_error || (in.pwrite && coef_locked(s, s.apb_addr)));
    o.tgt_ready = s.ctrl_en;
    o.pwm = s.pin_pwm;
    o.en = s.pin_en;
    o.fine_strobe = s.fine_strobe;
    o.fine_phase = s.fine_phase;
    o.fine_code = s.fine_code;
    o.irq = s.irq;
    return o;
  endfunction

  // EDGE THAT ENDS THE CURRENT CYCLE
  function void step(hm_in_t in);
    if (!in.rst_n) begin
      s.reset_all();
      return;
    end
    p = new s;
    s.reset_sync1 = 1'b1;
    s.reset_sync2 = p.reset_sync1;
    if (logic_in_reset(p)) begin
      s.reset_logic();
      return;
    end
    step_regs(in);
    step_sense(in);
    step_ref(in);
    step_comp();
    step_sdq();
    step_lsb();
    step_mpm();
    step_prot(in);
    step_time();
  endfunction

  // TIME BASE
  function void step_time();
    s.cycle = (p.cycle + 1) % SlotCycles;
    if (p.cycle == SlotCycles - 1) s.slot = (p.slot + 1) % NumPhases;
  endfunction

  // REGISTER FILE
  function void step_regs(hm_in_t in);
    hm_time_t           now;
    hm_time_t           next;
    bit                 complete;
    bit                 write_ok;
    bit          [31:0] lanes;
    bit          [31:0] merged;
    bit          [31:0] ones;
    int unsigned        a;
    bit                 apply_write;
    bit          [ 7:0] irq_clear;
    bit          [ 5:0] cnt_clear;
    bit          [ 7:0] event_vec;
    bit          [ 5:0] cnt_event;
    bit                 copy_edge;
    bit                 arm_edge;

    now = hm_time(p.cycle, p.slot, p.nph);
    next = time_ahead(p, 1);
    s.apb_ready = 1'b1;

    // Decode in the setup cycle, or while an access waits
    if (in.psel && (!in.penable || !p.apb_ready)) begin
      s.apb_access = 1'b1;
      s.apb_read = !in.pwrite;
      s.apb_addr = in.paddr & 12'hFFC;
      s.apb_error = hm_reg_access(in.paddr) == ACC_NONE ||
          (in.pwrite && hm_reg_access(in.paddr) == ACC_RO);
    end else begin
      s.apb_access = 1'b0;
      s.apb_read   = 1'b0;
      s.apb_error  = 1'b0;
    end

    complete = in.psel && in.penable && p.apb_ready && p.apb_access;
    write_ok = complete && in.pwrite && !p.apb_error && !coef_locked(p, p.apb_addr);
    a = p.apb_addr;
    for (int b = 0; b < 4; b++) lanes[8*b+:8] = in.pstrb[b] ? 8'hFF : 8'h00;
    merged = (read_word(p, a) & ~lanes) | (in.pwdata & lanes);
    ones = in.pwdata & lanes;
    apply_write = 1'b0;
    irq_clear = '0;
    cnt_clear = '0;
    s.fault_clear = '0;

    if (write_ok) begin
      if (a >= 'h180 && a <= 'h1BC) begin
        s.cal_offset[(a-'h180)/4] = merged[7:0];
        s.cal_gain[(a-'h180)/4]   = merged[25:16];
      end
      case (a)
        'h004: begin
          s.ctrl_en = merged[0];
          s.ctrl_manual = merged[1];
        end
        'h008:   apply_write = ones[0];
        'h010:   s.shadow_nph = (merged[2:0] > 4) ? 4 : merged[2:0];
        'h014: begin
          s.shadow_min_on  = merged[4:0];
          s.shadow_min_off = merged[12:8];
          s.shadow_max_on  = hm_clamp(merged[25:16], 1, 512);
        end
        'h018:   s.shadow_rll = merged[15:0];
        'h01C: begin
          s.shadow_bal_en = merged[0];
          s.shadow_bal_shift = merged[7:4];
          s.shadow_bal_limit = merged[13:8];
        end
        'h020:   s.shadow_bank = merged[0];
        'h030:   s.vadc_center = merged[11:0];
        'h034: begin
          s.vmin = merged[11:0];
          s.vmax = merged[27:16];
        end
        'h040: begin
          s.v_shift = merged[3:0];
          s.i_shift = merged[7:4];
          s.vmiss_slots = merged[15:8];
        end
        'h050:   s.kp[0] = merged[15:0];
        'h054:   s.ki[0] = merged[15:0];
        'h058:   s.kd[0] = merged[15:0];
        'h05C:   s.dfilt[0] = hm_clamp(merged[2:0], 0, 4);
        'h060:   s.kp[1] = merged[15:0];
        'h064:   s.ki[1] = merged[15:0];
        'h068:   s.kd[1] = merged[15:0];
        'h06C:   s.dfilt[1] = hm_clamp(merged[2:0], 0, 4);
        'h070:   s.boost_thr = merged[11:0];
        'h074: begin
          s.boost_cycles   = merged[9:0];
          s.holdoff_cycles = merged[25:16];
        end
        'h078:   s.manual_duty = merged[17:0];
        'h100:   s.fault_en = merged[5:0];
        'h104:   s.fault_act = merged[5:0];
        'h108:   s.fault_clear = ones[5:0];
        'h110: begin
          s.uv_thr = merged[11:0];
          s.ov_thr = merged[27:16];
        end
        'h114: begin
          s.oc_thr = merged[10:0];
          s.oc_periods = merged[23:16];
        end
        'h120:   irq_clear = ones[7:0];
        'h124:   s.irq_en = merged[7:0];
        'h33C:   cnt_clear = ones[5:0];
        default: ;
      endcase
    end

    // Apply: arm at the edge that starts the last window, copy at the period start
    copy_edge = next.period_start && p.apply_armed;
    if (copy_edge) begin
      s.nph = p.pend_nph;
      s.min_on = p.pend_min_on;
      s.min_off = p.pend_min_off;
      s.max_on = p.pend_max_on;
      s.duty_limit = hm_duty_limit(p.pend_max_on, p.pend_min_off);
      s.rll = p.pend_rll;
      s.bal_en = p.pend_bal_en;
      s.bal_shift = p.pend_bal_shift;
      s.bal_limit = p.pend_bal_limit;
      s.bank = p.pend_bank;
      s.apply_armed = 1'b0;
    end
    // The last window start of the next cycle follows the count in force there.
    arm_edge = hm_time(next.cycle, next.slot, copy_edge ? p.pend_nph : p.nph).last_window_start;
    if (arm_edge && (p.apply_pending || apply_write)) begin
      s.apply_armed = 1'b1;
      s.apply_pending = 1'b0;
      s.pend_nph = p.shadow_nph;
      s.pend_min_on = p.shadow_min_on;
      s.pend_min_off = p.shadow_min_off;
      s.pend_max_on = p.shadow_max_on;
      s.pend_rll = p.shadow_rll;
      s.pend_bal_en = p.shadow_bal_en;
      s.pend_bal_shift = p.shadow_bal_shift;
      s.pend_bal_limit = p.shadow_bal_limit;
      s.pend_bank = p.shadow_bank;
    end else if (apply_write) begin
      s.apply_pending = 1'b1;
    end

    // Interrupt status and line
    event_vec[0] = ((p.latch & ~p.fault_latch_seen & p.fault_en) != 0);
    event_vec[1] = p.evt_ramp_done;
    event_vec[2] = p.boost_start;
    event_vec[3] = copy_edge;
    event_vec[4] = p.evt_tgt_clamp;
    event_vec[5] = p.evt_vfull;
    event_vec[6] = p.evt_vdrop;
    event_vec[7] = p.evt_limit;
    s.irq_sts = (p.irq_sts & ~irq_clear) | event_vec;
    s.irq = (p.irq_sts & p.irq_en) != 0;
    s.fault_latch_seen = p.latch;

    // Event counters
    cnt_event[0] = p.oc_trunc;
    cnt_event[1] = p.boost_start;
    cnt_event[2] = p.evt_runt;
    cnt_event[3] = p.evt_limit;
    cnt_event[4] = p.evt_vdrop;
    cnt_event[5] = p.evt_clip;
    for (int i = 0; i < 6; i++) begin
      if (cnt_clear[i]) s.counter[i] = cnt_event[i];
      else if (cnt_event[i] && p.counter[i] < 65535) s.counter[i] = p.counter[i] + 1;
    end
  endfunction

  // SENSING
  function void step_sense(hm_in_t in);
    bit              run;
    hm_time_t        now;
    bit       [15:0] active;
    int              sample;
    int              v;
    bit              early;
    bit              accepted;
    int              product;
    bit              kept;

    run = run_of(p);
    now = hm_time(p.cycle, p.slot, p.nph);
    active = hm_active(p.nph);

    // Voltage intake
    s.vs_valid = 1'b0;
    s.vs_early = 1'b0;
    s.vs_full = 1'b0;
    s.vloop_valid = 1'b0;
    s.evt_vdrop = 1'b0;
    s.evt_vfull = 1'b0;
    accepted = 1'b0;
    s.early_timer = (p.early_timer >= SlotCycles) ? SlotCycles : p.early_timer + 1;
    if (in.vadc_valid) begin
      sample = signed'(in.vadc_data);
      v = int'(p.vadc_center) + 2 * sample;
      early = p.early_timer < SlotCycles;
      accepted = !early;
      s.vs_valid = 1'b1;
      s.vs_v = v;
      s.vs_early = early;
      s.vs_full = sample == -512 || sample == 511;
      s.evt_vdrop = early;
      s.evt_vfull = s.vs_full;
      if (accepted) begin
        s.vloop_valid = 1'b1;
        s.vrail = v;
        s.early_timer = 1;
      end
    end
    // Voltage average, its input and shift registered a cycle before the add
    if (p.v_avg_due) s.v_acc = hm_average(p.v_acc, p.v_avg_x, p.v_avg_shift);
    s.v_avg_due = p.vloop_valid;
    s.v_avg_x = p.vrail;
    s.v_avg_shift = p.v_shift;

    // Current calibration pipeline
    s.cur1_valid = in.iadc_valid;
    s.cur1_phase = in.iadc_phase;
    s.cur1_raw = in.iadc_data;
    s.cur2_valid = p.cur1_valid;
    s.cur2_phase = p.cur1_phase;
    s.cur2_diff = int'(p.cur1_raw) - int'(p.cal_offset[p.cur1_phase]);
    s.cur2_gain = p.cal_gain[p.cur1_phase];
    product = (p.cur2_diff * int'(p.cur2_gain)) >>> 8;
    kept = p.cur2_valid && active[p.cur2_phase];
    s.is_valid = kept;
    if (kept) begin
      s.is_phase = p.cur2_phase;
      s.is_current = product;
      s.table_current[p.cur2_phase] = product;
    end

    // Total and per-phase averages
    if (p.is_valid && active[p.is_phase]) begin
      s.total_entry[p.is_phase] = p.table_current[p.is_phase];
      s.i_phase_acc[p.is_phase] = hm_average(p.i_phase_acc[p.is_phase], p.is_current, p.i_shift);
    end
    for (int q = 0; q < NumPhases; q++) begin
      if (!active[q]) begin
        s.table_current[q] = 0;
        s.total_entry[q]   = 0;
        s.i_phase_acc[q]   = 0;
      end
    end
    s.i_total = 0;
    for (int q = 0; q < NumPhases; q++) if (active[q]) s.i_total += s.total_entry[q];
    // Total average, its input and shift registered a cycle before the add
    if (p.i_avg_due) s.i_total_acc = hm_average(p.i_total_acc, p.i_avg_x, p.i_avg_shift);
    s.i_avg_due = now.slot_start;
    s.i_avg_x = p.i_total;
    s.i_avg_shift = p.i_shift;

    // Missing voltage sample
    if (!run || accepted) s.vmiss_count = 0;
    else if (now.slot_start) s.vmiss_count = (p.vmiss_count >= 511) ? 511 : p.vmiss_count + 1;
    else s.vmiss_count = p.vmiss_count;
    s.vmiss  = run && p.vmiss_slots != 0 && s.vmiss_count > p.vmiss_slots;

    // Stale current
    s.istale = 1'b0;
    for (int q = 0; q < NumPhases; q++) begin
      if (!run || !active[q]) s.age[q] = 0;
      else if (kept && p.cur2_phase == q) s.age[q] = 0;
      else if (now.period_start) s.age[q] = (p.age[q] >= 3) ? 3 : p.age[q] + 1;
      if (run && active[q] && s.age[q] == 3) s.istale = 1'b1;
    end
  endfunction

  // REFERENCE
  function void step_ref(hm_in_t in);
    bit run;
    hm_time_t now;
    longint goal;
    longint step_size;
    longint ramp;
    int v;
    static
    int unsigned
    slew_table[8] = '{10923, 21845, 43691, 87381, 174763, 349525, 699051, 1398101};

    run = run_of(p);
    now = hm_time(p.cycle, p.slot, p.nph);
    s.evt_tgt_clamp = 1'b0;
    s.evt_ramp_done = 1'b0;

    if (in.tgt_valid && p.ctrl_en) begin
      if (in.tgt_code > p.vmax) s.target = p.vmax;
      else if (in.tgt_code < p.vmin) s.target = p.vmin;
      else s.target = in.tgt_code;
      s.evt_tgt_clamp = s.target != in.tgt_code;
      s.target_slew   = in.tgt_slew;
    end

    goal = longint'(p.target) << 16;
    if (run && !p.run_seen) begin
      v = p.vrail;
      if (v > int'(p.vmax)) v = p.vmax;
      else if (v < int'(p.vmin)) v = p.vmin;
      s.ramp = longint'(v) << 16;
    end else if (run && now.slot_start && p.ramp != goal) begin
      step_size = slew_table[p.target_slew];
      if (p.ramp < goal) ramp = (p.ramp + step_size > goal) ? goal : p.ramp + step_size;
      else ramp = (p.ramp - step_size < goal) ? goal : p.ramp - step_size;
      s.ramp = ramp;
      s.evt_ramp_done = ramp == goal;
    end
    s.run_seen = run;

    // Load line, from the ramp that a run rise would load while the loop is
    // stopped or just starting
    if (run && p.run_seen) ramp = p.ramp;
    else begin
      v = p.vrail;
      if (v > int'(p.vmax)) v = p.vmax;
      else if (v < int'(p.vmin)) v = p.vmin;
      ramp = longint'(v) << 16;
    end
    s.ll_product = longint'(p.rll) * longint'(p.i_total);
    s.ll_ramp = ramp >> 4;
    s.ref_ll = hm_clamp((p.ll_ramp - p.ll_product + 128) >>> 8, 0, 65535);
  endfunction

  // COMPENSATOR
  function void step_comp();
    bit          run;
    hm_time_t    now;
    bit          manual;
    int unsigned manual_value;
    longint      e;
    longint      y;
    longint      filtered;
    longint      limit;
    longint      result;
    bit          hold;
    bit          issue;

    run = run_of(p);
    now = hm_time(p.cycle, p.slot, p.nph);
    manual = now.slot_start ? p.ctrl_manual : p.manual_slot;
    manual_value = now.slot_start ? p.manual_duty : p.manual_slot_duty;
    s.manual_slot = manual;
    s.manual_slot_duty = manual_value;
    s.duty_valid = 1'b0;
    s.boost_start = 1'b0;

    if (!run) begin
      s.mul_valid = 1'b0;
      s.sum_valid = 1'b0;
      s.clamp_valid = 1'b0;
      s.integ = 0;
      s.filter = 0;
      s.hist_valid = 1'b0;
      s.hist_e = 0;
      s.boost = 1'b0;
      s.boost_left = 0;
      s.holdoff_left = 0;
      s.slot_had_duty = 1'b0;
      return;
    end

    // Error stage
    s.mul_valid = 1'b0;
    if (p.vloop_valid && !manual) begin
      e = hm_clamp(longint'(p.ref_ll) - 16 * longint'(p.vrail), -131072, 131071);
      s.mul_valid = 1'b1;
      s.mul_e = e;
      s.mul_de = p.hist_valid ? e - p.hist_e : 0;
      s.mul_kp = p.kp[p.bank];
      s.mul_ki = p.ki[p.bank];
      s.mul_kd = p.kd[p.bank];
      s.mul_shift = hm_clamp(p.dfilt[p.bank], 0, 4);
      s.hist_valid = 1'b1;
      s.hist_e = e;
    end

    // Boost count and hold-off
    if (p.boost) begin
      if (p.boost_left <= 1) begin
        s.boost = 1'b0;
        s.boost_left = 0;
        s.holdoff_left = p.holdoff_cycles;
      end else begin
        s.boost_left = p.boost_left - 1;
      end
    end else if (p.holdoff_left > 0) begin
      s.holdoff_left = p.holdoff_left - 1;
    end

    // Multiply stage and boost check
    s.sum_valid = p.mul_valid;
    if (p.mul_valid) begin
      s.sum_e = p.mul_e;
      s.sum_p = p.mul_kp * p.mul_e;
      s.sum_d = 16 * p.mul_kd * p.mul_de;
      s.sum_i = p.mul_ki * p.mul_e;
      s.sum_shift = p.mul_shift;
      s.sum_filter_prev = p.filter;
      if (p.mul_e > 16 * longint'(p.boost_thr) && !p.boost && p.holdoff_left == 0) begin
        s.boost = 1'b1;
        s.boost_start = 1'b1;
        s.boost_left = (p.boost_cycles < SlotCycles) ? SlotCycles : p.boost_cycles;
      end
    end

    // Sum stage
    s.clamp_valid = p.sum_valid;
    if (p.sum_valid) begin
      s.clamp_e = p.sum_e;
      filtered = p.sum_filter_prev + ((p.sum_d - p.sum_filter_prev) >>> p.sum_shift);
      s.filter = filtered;
      s.clamp_sum = p.sum_p + filtered + (p.integ >>> 6) + 512;
      s.clamp_integ = hm_clamp(p.integ + p.sum_i, -(longint'(1) << 34), (longint'(1) << 34) - 1);
    end

    // Clamp stage
    limit = p.duty_limit;
    issue = 1'b0;
    if (p.clamp_valid) begin
      y = p.clamp_sum >>> 10;
      result = (y < 0) ? 0 : ((y > limit) ? limit : y);
      hold = (y > limit && p.clamp_e > 0) || (y < 0 && p.clamp_e < 0) || p.boost;
      s.duty_valid = 1'b1;
      s.duty = result;
      issue = 1'b1;
      if (!hold) s.integ = p.clamp_integ;
    end

    // Manual issue in cycle 3, skipped after a late PID duty in this slot
    if (manual && now.cycle == 3 && !p.slot_had_duty && !issue) begin
      result = (manual_value > limit) ? limit : manual_value;
      s.duty_valid = 1'b1;
      s.duty = result;
      s.integ = result <<< 16;
      s.filter = 0;
      s.hist_valid = 1'b0;
      s.hist_e = 0;
    end

    s.slot_had_duty = ((p.cycle == SlotCycles - 1) ? 1'b0 : p.slot_had_duty) | s.duty_valid;
  endfunction

  // REQUANTIZER

  // Carry slot of the window of the cycle `ahead` cycles after the current one
  function int unsigned carry_slot_ahead(hm_model_state r, int unsigned ahead);
    int unsigned position;
    bit          odd;
    if (nph_ahead(r, ahead) != 0) return time_ahead(r, ahead).designated;
    position = r.slot * SlotCycles + r.cycle + ahead;
    odd = r.period_odd ^ (position >= PeriodCycles);
    return NumPhases + odd;
  endfunction

  // Command of a window from the requantized input and the window carry. The
  // input is clipped to the limit before the carry is added, and a runt input
  // is kept below k = 1.
  function int unsigned sdq_command(int unsigned base, int held, int unsigned limit,
                                    int unsigned window, int unsigned pulse);
    int unsigned clipped;
    int unsigned top;
    clipped = (base < limit) ? base : limit;
    top = limit;
    if (clipped < pulse && 32 * window - 1 < top) top = 32 * window - 1;
    return hm_clamp(longint'(clipped) + held, 0, top);
  endfunction

  function void step_sdq();
    bit          run;
    bit          accept;
    bit          new_window;
    bit          shown_late;
    int unsigned limit;
    int unsigned slot;
    int unsigned depth;
    int unsigned window;
    int unsigned pulse;
    int unsigned duty;
    int unsigned residue;
    int unsigned base;
    int unsigned unstepped_base;
    int          held;

    // Periods are counted whatever the run state
    if (p.cycle == SlotCycles - 1 && p.slot == NumPhases - 1) s.period_odd = !p.period_odd;
    slot = carry_slot_ahead(p, 3);
    s.cmd_slot = slot;

    run = run_of(p);
    if (!run) begin
      s.residue = 0;
      s.input_duty = 0;
      foreach (s.carry[j]) s.carry[j] = 0;
      s.base = 0;
      s.cmd = 0;
      s.served = 0;
      s.slot_accepted = 1'b0;
      s.window_carry = 0;
      return;
    end
    limit = p.duty_limit >> 4;
    depth = time_ahead(p, 3).depth;
    window = SlotCycles << depth;
    pulse = hm_min_pulse(p.min_on, p.max_on);
    accept = p.duty_valid && (p.cycle == 0 || !p.slot_accepted);
    s.slot_accepted = ((p.cycle == 0) ? 1'b0 : p.slot_accepted) | accept;
    duty = accept ? p.duty : p.input_duty;
    s.input_duty = duty;

    // Window carry: the carry of the slot in the cycle in which the slot was
    // taken, kept for as long as it stays
    new_window = slot != p.cmd_slot;
    held = new_window ? p.carry[slot] : p.window_carry;
    s.window_carry = held;

    // Residue of the window of J. It steps once a window, when J takes a new
    // value, to the residue of the command in force, from the input held
    // before that cycle.
    residue = new_window ? (p.input_duty + p.residue) % 16 : p.residue;
    base = (duty + residue) >> 4;
    s.residue = residue;
    s.base = base;

    // At four or more phases the first command of a window is shown without
    // its step when the step alone would take it from k of 1 or more to k = 0,
    // so D of the shared k = 0/1 schedule still falls at the window start on
    // the command it rose under.
    unstepped_base = (duty + p.residue) >> 4;
    shown_late = new_window && depth <= 2 &&
        sdq_command(base, held, limit, window, pulse) >> (10 + depth) == 0 &&
        sdq_command(unstepped_base, held, limit, window, pulse) >> (10 + depth) != 0;
    if (shown_late) base = unstepped_base;

    s.cmd = sdq_command(base, held, limit, window, pulse);
    s.served = int'(s.cmd) - int'((base < limit) ? base : limit);
    if (p.report_valid)
      s.carry[p.report_slot] = p.carry[p.report_slot] - p.report_served - p.report_adjust;
  endfunction

  // EDGE GENERATOR PREPARATION (registers for the decision of the next cycle)
  // T is prepared for the edge phase two cycles ahead, with its own trim.
  function void step_lsb();
    hm_time_t    ahead;
    int unsigned d;
    int unsigned k;
    int unsigned pulse;
    int          fall;
    int unsigned max_fall;
    int unsigned edge_phase;

    // The stage holds a command of 0 while the loop is stopped
    ahead = time_ahead(p, 2);
    d = run_of(p) ? p.cmd : 0;
    k = d >> (10 + ahead.depth);
    edge_phase = hm_edge(ahead.designated, ahead.depth, k);
    pulse = hm_min_pulse(p.min_on, p.max_on);
    max_fall = p.max_on * 32;
    s.lsb_d = d;
    s.lsb_k = k;
    s.lsb_served = run_of(p) ? p.served : 0;
    s.lsb_slot = p.cmd_slot;
    s.lsb_pulse = pulse;
    s.lsb_head_trim = p.trim[(edge_phase + (k << ahead.depth)) % NumPhases];
    s.lsb_clamped = 1'b0;
    if (d == 0) begin
      s.lsb_mode = 0;
      s.lsb_fall = 0;
    end else if (k == 0 && d < pulse) begin
      s.lsb_mode = 1;
      s.lsb_fall = pulse;
    end else begin
      s.lsb_mode = 2;
      fall = int'(d) + p.trim[edge_phase];
      if (k == 0 && fall < int'(pulse)) fall = pulse;
      if (fall < 0) fall = 0;
      if (fall > int'(max_fall)) fall = max_fall;
      s.lsb_fall = fall;
      s.lsb_clamped = fall != int'(d) + p.trim[edge_phase];
    end
  endfunction

  // MODULATOR DECISION (phase states of the next cycle)

  // Off time of a low phase in the next cycle
  function int unsigned off_next(int unsigned q);
    if (p.pwm[q] || p.off_delay[q]) return 0;
    return (p.off_timer[q] >= 31) ? 31 : p.off_timer[q] + 1;
  endfunction

  bit [15:0] fell_before;  // phases with a designated fall in the window of the next cycle

  // The head waits for rem_w <= h, one more than the whole cycles of L and
  // its own trim, so it reaches T in the last cycle of its window
  function longint head_margin(hm_time_t nt);
    int unsigned lsb;
    longint      margin;
    lsb = p.lsb_d % (1 << (10 + nt.depth));
    margin = hm_asr(longint'(lsb) + p.lsb_head_trim, 5) + 1;
    return (margin < 1) ? 1 : margin;
  endfunction

  // Whether a phase left low in the next cycle meets min_off at the next
  // window start, a cycle later after a fall with a strobe
  function bit rises_by_window_start(int unsigned q, hm_time_t nt, bit [15:0] strobe_fall);
    if (p.pwm[q]) return nt.remaining >= p.min_off + strobe_fall[q];
    return off_next(q) + nt.remaining >= p.min_off;
  endfunction

  // Run set: the phases that the command's k wants high in the next cycle,
  // built around the edge phase, and whether it can be taken. Forced phases (a
  // committed fall or a maximum on-time cut) go low and stuck phases (inside
  // the minimum on-time, or the pending tail) stay high. A low spent phase
  // cannot rise for it.
  function bit [15:0] run_set(int unsigned k, hm_time_t nt, bit [15:0] active,
                              int unsigned edge_phase, bit edge_next, bit [15:0] forced,
                              bit [15:0] stuck, bit [15:0] leaving, bit [15:0] strobe_fall,
                              bit [15:0] spent, output bit taken);
    bit          [15:0] want;
    int unsigned        n;
    int unsigned        r;
    longint             margin;
    bit                 keep_next;
    bit                 must_rise;
    bit                 waiting_head;
    n = NumPhases >> nt.depth;
    margin = head_margin(nt);
    keep_next = k >= 1 || p.lsb_d != 0;
    want = '0;
    want[edge_phase] = edge_next;
    for (int unsigned q = 0; q < NumPhases; q++) begin
      if (!active[q] || q == edge_phase) continue;
      r = hm_rel(q, edge_phase, nt.depth);
      if (r >= 1 && r + 1 <= k) want[q] = 1'b1;
      // At k = 1 the head rises at the window start, where k = 0 raises it as E
      if (r == k && k >= 1 && k + 1 < n)
        want[q] = p.pwm[q] || !edge_next || longint'(nt.remaining) <= margin ||
            (k == 1 && n >= 4 && nt.window_start);
      if (r == k && k >= 1 && k + 1 == n) want[q] = !edge_next;
    end

    // Stuck phases count before the kept phase at rel = k + 1
    want |= stuck;
    for (int unsigned q = 0; q < NumPhases; q++) begin
      if (!active[q] || q == edge_phase || hm_rel(q, edge_phase, nt.depth) != k + 1) continue;
      if (p.pwm[q] && !forced[q] && !edge_next && keep_next && $countones(want) <= k)
        want[q] = 1'b1;
    end

    taken = $countones(want) <= k + 1;
    for (int unsigned q = 0; q < NumPhases; q++) begin
      if (!active[q]) continue;
      if (q != edge_phase) begin
        if (want[q] && forced[q]) taken = 1'b0;
        if (want[q] && !p.pwm[q] && (off_next(q) < p.min_off || leaving[q] || spent[q]))
          taken = 1'b0;
      end

      // A waiting head, and the phase that the next window start may need,
      // must be able to rise by that window start
      r = hm_rel(q, edge_phase, nt.depth);
      if (n == 1) must_rise = q == edge_phase;
      else if (k + 1 < n) must_rise = q != edge_phase && r == k + 1;
      else must_rise = q != edge_phase && r == n - 1;
      waiting_head = q != edge_phase && r == k && k >= 1 && k + 1 < n;
      if (must_rise && keep_next && !want[q] && !rises_by_window_start(q, nt, strobe_fall))
        taken = 1'b0;
      if (waiting_head && !want[q] && !rises_by_window_start(q, nt, strobe_fall)) taken = 1'b0;
    end

    // At one phase D is also the next window's head, so it may not fall
    // closer than min_off to the window end, whatever the command
    if (n == 1 && p.pwm[edge_phase] && !edge_next &&
        nt.remaining < p.min_off + strobe_fall[edge_phase])
      taken = 1'b0;
    return want;
  endfunction

  // Repaired set, taken when the run set is refused: E when it stays high and
  // the stuck phases, then the other high phases up to k + 1, then the low
  // phases that may rise up to k, the spent ones last, all in rotation order
  // from E
  function bit [15:0] repaired_set(int unsigned k, hm_time_t nt, bit [15:0] active,
                                   int unsigned edge_phase, bit edge_next, bit [15:0] forced,
                                   bit [15:0] stuck, bit [15:0] leaving, bit [15:0] spent);
    bit          [15:0] free;
    bit          [15:0] want;
    int unsigned        n;
    int unsigned        q;
    n = NumPhases >> nt.depth;
    want = stuck;
    want[edge_phase] = edge_next;
    for (int unsigned r = 1; r < n; r++) begin
      q = (edge_phase + (r << nt.depth)) % NumPhases;
      if (active[q] && p.pwm[q] && !forced[q] && $countones(want) < k + 1) want[q] = 1'b1;
    end
    free = '0;
    for (int unsigned q = 0; q < NumPhases; q++)
    free[q] = active[q] && !p.pwm[q] && off_next(q) >= p.min_off && !leaving[q];
    for (int unsigned r = 1; r < n; r++) begin
      q = (edge_phase + (r << nt.depth)) % NumPhases;
      if (free[q] && !spent[q] && $countones(want) < k) want[q] = 1'b1;
    end
    for (int unsigned r = 1; r < n; r++) begin
      q = (edge_phase + (r << nt.depth)) % NumPhases;
      if (free[q] && spent[q] && $countones(want) < k) want[q] = 1'b1;
    end
    return want;
  endfunction

  function void step_mpm();
    bit                 run;
    bit                 boost_on;
    hm_time_t           nt;
    bit          [15:0] active;
    bit          [15:0] next_pwm;
    bit          [15:0] want;
    bit          [15:0] leaving;
    bit          [15:0] forced;
    bit          [15:0] stuck;
    bit          [15:0] cut;
    bit          [15:0] hold;
    bit          [15:0] fine_fall;
    bit          [15:0] strobe_fall;
    int unsigned        n;
    int unsigned        window;
    int unsigned        edge_phase;
    int unsigned        head;
    int unsigned        k;
    int unsigned        fall_coarse;
    int unsigned        fall_fine;
    int unsigned        on1;
    int unsigned        on2;
    int unsigned        need;
    int unsigned        code;
    int                 place;
    int                 adjust;
    bit                 taken;
    bit                 one_phase;
    bit                 top;
    bit                 open;
    bit                 judged;
    bit                 edge_high;
    bit                 edge_next;
    bit                 edge_committed;
    bit                 asks_rise;
    bit          [15:0] run_fall;
    bit          [15:0] committed;
    bit                 designated_clip;
    int unsigned        clip_sum;
    bit                 falls;
    bit                 due;
    bit                 rise_ok;
    bit                 commit;
    bit                 max_cut;
    bit                 tail_pending;
    bit                 tail_strobe;
    bit                 head_held;
    bit                 count_pulse;
    bit                 edge_count_pulse;
    bit                 count_rising;
    bit                 count_fall;
    bit                 start_judged;
    bit          [15:0] others;
    int unsigned        stuck_others;
    int unsigned        free_others;
    bit          [15:0] spent;
    int unsigned        distance;
    int unsigned        passed_phase;
    bit                 has_passed;
    int unsigned        rise_others;

    run = run_of(p);
    nt = time_ahead(p, 1);
    active = hm_active(nph_ahead(p, 1));
    n = NumPhases >> nt.depth;
    window = nt.window_slots * SlotCycles;
    k = p.lsb_k;

    // A boost seen while the loop is stopped or the first rise waits is
    // ignored until it ends.
    boost_on = p.boost && run && !p.boost_ignore && !p.start_wait;
    s.boost_ignore = p.boost && (p.boost_ignore || !run || p.start_wait);

    // A head that had its designated fall stays E, whatever k, until the
    // next window start, a boost or a stop
    head_held = run && p.head_hold && !nt.window_start && !boost_on;
    edge_phase = head_held ? p.head_hold_phase : hm_edge(nt.designated, nt.depth, k);
    s.head_hold = head_held;
    s.head_hold_phase = p.head_hold_phase;

    // A pulse raised by a count rise has no designated fall in the window of
    // its rise. A fallen head raised once more keeps none in its own window
    // either, whatever the count before, unless that window is at one or two
    // phases, where it starts a new rotation of the phase. At k = 0 there it
    // is D and not E, and it stays without one when k rises in the window.
    count_pulse = p.count_rise && p.pwm[p.count_rise_phase];
    if (nt.window_start)
      count_pulse = count_pulse && nt.designated == p.count_rise_phase && n >= 4;
    s.count_rise = count_pulse;
    s.count_rise_phase = p.count_rise_phase;
    s.fine_strobe = 1'b0;
    s.fine_phase = 0;
    s.fine_code = 0;
    s.report_valid = 1'b0;
    s.report_slot = 0;
    s.report_served = 0;
    s.report_adjust = 0;
    s.evt_runt = 1'b0;
    s.evt_limit = 1'b0;
    // Clips decided in the cycle before join the count of clips not yet
    // signalled, and one is signalled a cycle.
    clip_sum = p.clip_pending + p.clip_new;
    s.evt_clip = clip_sum != 0;
    s.clip_pending = (clip_sum == 0) ? 0 : (clip_sum - 1 > 63) ? 63 : clip_sum - 1;
    s.clip_new = 0;
    s.evt_duty = p.lsb_d;
    s.extended = 1'b0;
    s.extended_tail = 1'b0;
    s.extended_strobe = 1'b0;
    fine_fall = '0;

    if (!run) begin
      s.pwm = '0;
      foreach (s.on_timer[q]) begin
        s.on_timer[q]  = 0;
        s.off_timer[q] = 31;
      end
      s.off_delay = '0;
      s.count_rise = 1'b0;
      s.spent = '0;
      s.start_wait = 1'b1;
      s.limited = 1'b0;
      s.window_judged = 1'b0;
      s.window_fell = '0;
      return;
    end

    // The wait for the first window start is one stretch of limited cycles
    // while the command asks for k of 1 or more.
    fell_before   = nt.window_start ? '0 : p.window_fell;
    s.window_fell = fell_before;
    if (p.start_wait && !nt.window_start) begin
      s.pwm = '0;
      s.limited = k >= 1;
      if (k >= 1) limited_cycles++;
      if (k >= 1 && !p.limited) s.evt_limit = 1'b1;
      update_timers('0);
      return;
    end
    s.start_wait = 1'b0;
    open = nt.window_start || !p.window_judged;
    s.window_judged = !open;
    next_pwm = p.pwm & active;
    one_phase = n == 1;
    top = !one_phase && k == n - 1;
    hold = prot_hold(p);  // loaded by protection at the end of this cycle

    // Leaving phases in the last window before an armed shed
    leaving = '0;
    if (p.apply_armed && p.pend_nph < p.nph && !nt.period_start)
      leaving = active & ~hm_active(p.pend_nph);

    // Pending extended fall. A tail is dropped by a boost or by a command that
    // leaves k = N - 1, both only up to the cycle in which its strobe is
    // decided, because a strobe is issued only for a fall that will happen. A
    // dropped tail's later fall is a run fall.
    committed = '0;
    forced = '0;
    stuck = '0;
    tail_pending = 1'b0;
    tail_strobe = 1'b0;
    if (p.extended && !(p.extended_tail && boost_on && p.extended_left >= 2)) begin
      if (p.extended_left <= 1) begin
        forced[p.extended_phase] = 1'b1;
        committed[p.extended_phase] = 1'b1;
        fine_fall[p.extended_phase] = p.extended_strobe;
      end else if (top) begin
        tail_pending = 1'b1;
        stuck[p.extended_phase] = 1'b1;
        if (p.extended_left == 2 && p.extended_code != 0 && !hold[p.extended_phase])
          tail_strobe = 1'b1;
      end
    end

    // Maximum on-time cut
    cut = '0;
    if (p.max_on < 512)
      for (int unsigned q = 0; q < NumPhases; q++)
      if (p.pwm[q] && p.on_timer[q] + 1 >= p.max_on) cut[q] = 1'b1;
    forced |= cut;
    stuck &= ~cut;

    // Phases inside the minimum on-time stay high
    for (int unsigned q = 0; q < NumPhases; q++)
    if (active[q] && q != edge_phase && p.pwm[q] && !forced[q] && p.on_timer[q] + 1 < p.min_on)
      stuck[q] = 1'b1;
    if (tail_pending && cut[p.extended_phase]) tail_strobe = 1'b0;
    if (tail_pending && !cut[p.extended_phase]) begin
      s.extended = 1'b1;
      s.extended_tail = 1'b1;
      s.extended_phase = p.extended_phase;
      s.extended_left = p.extended_left - 1;
      s.extended_code = p.extended_code;
      s.extended_strobe = p.extended_strobe | tail_strobe;
    end
    next_pwm &= ~forced;

    // Phases other than E that are stuck, and that can be high, in the next cycle
    others = active & ~(16'(1) << edge_phase);
    stuck_others = $countones(stuck & others);
    free_others = 0;
    for (int unsigned q = 0; q < NumPhases; q++) begin
      if (!others[q]) continue;
      if (p.pwm[q] ? !forced[q] : (off_next(q) >= p.min_off && !leaving[q])) free_others++;
    end

    if (boost_on) begin
      // A window that starts inside a boost is judged at the first fall after it
      if (nt.window_start) s.window_judged = 1'b0;
      for (int unsigned q = 0; q < NumPhases; q++) begin
        if (!active[q] || forced[q]) continue;
        if (!p.pwm[q] && off_next(q) >= p.min_off) next_pwm[q] = 1'b1;
      end
      if ((cut & ~(16'(1) << edge_phase) & ~committed) != 0) s.evt_limit = 1'b1;
      s.window_fell = fell_before | committed;
      s.pwm = next_pwm & active;

      // A boost ends the count rise, as it ends the hold of E, and clears
      // every spent mark
      if (count_pulse) count_rise_boosts++;
      s.count_rise = 1'b0;
      s.spent = '0;

      // Boost cycles are not limited, so a stretch after the boost is a new one
      s.limited = 1'b0;
      update_timers(fine_fall);
      return;
    end

    // Spent marks in force for this decision. A rotation ends at the window
    // start two after the phase's own, and every rotation ends at a period
    // start that changes the phase count.
    spent = p.spent;
    if (nt.period_start && nph_ahead(p, 1) != p.nph) spent = '0;
    if (nt.window_start && n >= 4)
      for (int unsigned q = 0; q < NumPhases; q++)
      if (hm_rel(q, nt.designated, nt.depth) == n - 2) spent[q] = 1'b0;

    // Passed phase. At k = N - 1 the high phase at rel = N - 1 from the D of
    // a window start, with no pending or committed fall, is left out of the
    // count rise while E is low and not spent, so D rises in its place and
    // the run set drops it.
    has_passed = 1'b0;
    passed_phase = (nt.designated + ((n - 1) << nt.depth)) % NumPhases;
    if (nt.window_start && n >= 4 && k + 1 == n && !p.pwm[edge_phase] && !spent[edge_phase] &&
        p.pwm[passed_phase] && !(p.extended && p.extended_phase == passed_phase))
      has_passed = 1'b1;
    rise_others = free_others;
    if (has_passed && !forced[passed_phase]) rise_others--;

    // Edge phase. A fall committed in the cycle before, or a pending tail, is
    // not decided again when its phase has become the edge phase.
    fall_coarse = p.lsb_fall >> 5;
    fall_fine = p.lsb_fall % 32;
    need = (p.min_off == 0) ? 1 : p.min_off;
    edge_high = p.pwm[edge_phase];
    edge_committed = p.extended && p.extended_phase == edge_phase &&
        (p.extended_left <= 1 || tail_pending);
    edge_next = edge_high && !forced[edge_phase];
    edge_count_pulse = count_pulse && p.count_rise_phase == edge_phase;
    count_rising = 1'b0;
    count_fall = 1'b0;
    start_judged = 1'b0;
    judged = 1'b0;
    designated_clip = 1'b0;
    adjust = 0;
    code = 0;
    place = 0;
    falls = 1'b0;
    due = 1'b0;
    commit = 1'b0;
    if (!edge_high) begin
      // At four or more phases and k >= 1 a low D does not rise
      if (nt.window_start) begin
        asks_rise = (k == 0 && p.lsb_mode == 2) ||
            (k == 0 && p.lsb_mode == 1 && p.lsb_d >= p.lsb_pulse / 2) || (n <= 2 && k >= 1);
        rise_ok = off_next(edge_phase) >= p.min_off && !leaving[edge_phase] && stuck_others <= k;
        if (rise_ok && asks_rise) edge_next = 1'b1;
        else start_judged = 1'b1;
      end

      // Count rise, in any cycle, while the other phases cannot make k
      if (!edge_next && k >= 1 && rise_others < k && off_next(edge_phase) >= p.min_off &&
          !leaving[edge_phase]) begin
        edge_next = 1'b1;
        count_rising = 1'b1;
        count_rises++;
        if (nt.window_start) count_rises_at_start++;
        if (has_passed && free_others >= k) passed_phases++;
      end
      if (has_passed && !count_rising) passed_kept++;
    end else if (edge_count_pulse) begin
      // No fall at T, head hold or commit. E falls only for the stuck
      // phases, at k = 0 or at its cut, and each is a run fall.
      on1 = p.on_timer[edge_phase] + 1;
      count_fall = (on1 >= p.min_on && (stuck_others >= k + 1 || k == 0)) || cut[edge_phase];
      if (count_fall) edge_next = 1'b0;
      if (count_fall && k == 0 && !cut[edge_phase]) count_rise_zero_drops++;
      start_judged = nt.window_start;
      if (start_judged) count_rise_starts++;
    end else if (!edge_committed) begin
      on1 = p.on_timer[edge_phase] + 1;
      on2 = p.on_timer[edge_phase] + 2;
      if (one_phase) due = on1 >= p.min_on && (on1 >= fall_coarse || nt.remaining <= need);
      else due = !top && on1 >= p.min_on && on1 >= fall_coarse;

      // Head hold: at k from 2 to N - 2 E falls only with the head high or rising
      head = (edge_phase + (k << nt.depth)) % NumPhases;
      if (due && n >= 4 && k >= 2 && k + 2 <= n && !p.pwm[head] &&
          longint'(nt.remaining) > head_margin(nt))
        due = 1'b0;

      // Count holds: E waits at T while the others cannot make k, and falls at
      // once, before T too, while the stuck phases alone make k + 1
      if (due && free_others < k) due = 1'b0;
      if (on1 >= p.min_on && stuck_others >= k + 1) due = 1'b1;

      // hm_lsb decides E's maximum on-time cut as its fall, at every k
      if (p.max_on < 512 && on1 >= p.max_on) due = 1'b1;
      falls = due || cut[edge_phase];
      if (falls) begin
        if (on1 >= p.max_on) code = 0;
        else if (on1 == fall_coarse && (!one_phase || nt.remaining > p.min_off)) code = fall_fine;
        else if (one_phase && p.min_off == 0 && on1 < fall_coarse) code = 31;
      end else if (nt.window_last && !one_phase && on2 >= p.min_on) begin
        commit = 1'b1;
        if (!top || (nt.period_last && p.apply_armed)) begin
          place = 0;
          if (on2 == fall_coarse) code = fall_fine;
          else if (fall_coarse > on2) code = 31;
          else code = 0;
        end else if (fall_coarse < on2) begin
          place = 0;
          code  = 0;
        end else begin
          place = int'(fall_coarse) - int'(on2);
          code  = fall_fine;
          if (place > int'(window) - int'(need) ||
              (fall_fine != 0 && place > int'(window) - 1 - int'(p.min_off))) begin
            place = int'(window) - int'(need);
            code  = (p.min_off == 0) ? 31 : 0;
          end
        end
        if (on2 + place >= p.max_on) code = 0;
      end
      if (falls || commit) begin
        judged = 1'b1;
        if (p.lsb_mode == 1 && (falls ? on1 : on2) == p.lsb_pulse >> 5)
          adjust = int'(p.lsb_pulse) - int'(p.lsb_d);
        // A maximum on-time cut of E that hm_lsb did not decide is a run
        // fall. A runt pulse in a window already judged is not carried. Both
        // are clips.
        designated_clip = (due || commit) && (p.lsb_clamped ||
            (due && !(on1 == fall_coarse && code == fall_fine)) ||
            (commit && !(on2 + place == fall_coarse && code == fall_fine)) ||
            (!open && p.lsb_mode == 1)) || (falls && !due);
      end
      if (falls) edge_next = 1'b0;
    end

    // A window whose E does not rise at its start, or is still high there
    // from a count rise, is judged at the start. A D left low at its start at
    // k >= 1 is a clip when it did not pulse as the edge phase of the window
    // before or a carry is settled.
    if (start_judged) begin
      judged = 1'b1;
      adjust = (p.lsb_mode == 1) ? -int'(p.lsb_d) : 0;
      designated_clip = n >= 4 && k >= 1 && (!p.window_fell[edge_phase] || p.lsb_served != 0);
    end

    // Falls in the next cycle that carry a strobe
    strobe_fall = fine_fall;
    if (falls && code != 0 && !hold[edge_phase]) strobe_fall[edge_phase] = 1'b1;

    // Other phases: the run set of the command's k, or the repaired set
    want = run_set(k, nt, active, edge_phase, edge_next, forced, stuck, leaving, strobe_fall, spent,
                   taken);
    if (!taken)
      want = repaired_set(k, nt, active, edge_phase, edge_next, forced, stuck, leaving, spent);
    for (int unsigned q = 0; q < NumPhases; q++)
    if (active[q] && q != edge_phase) next_pwm[q] = want[q];
    next_pwm[edge_phase] = edge_next;
    next_pwm &= active & ~forced;

    // Run falls: every other fall of an active phase but a committed one,
    // maximum on-time cuts included, is a clip
    run_fall = p.pwm & active & ~committed & ~next_pwm;
    run_fall[edge_phase] = 1'b0;
    s.clip_new = $countones(run_fall) + designated_clip + count_fall;
    s.window_fell = fell_before | committed;
    if (falls) s.window_fell[edge_phase] = 1'b1;
    if (due && k == 0 && n >= 4 && !head_held) begin
      s.head_hold = 1'b1;
      s.head_hold_phase = edge_phase;
    end
    if (count_rising) begin
      s.count_rise = 1'b1;
      s.count_rise_phase = edge_phase;
    end else begin
      s.count_rise = count_pulse && next_pwm[p.count_rise_phase];
    end
    s.limited = !taken;
    if (!taken) begin
      limited_cycles++;
      if (!p.limited) s.evt_limit = 1'b1;
    end
    max_cut = (cut & ~(16'(1) << edge_phase) & ~committed) != 0;
    if (max_cut) s.evt_limit = 1'b1;

    // A phase cut at the maximum on-time before its own window has had the
    // pulse of its rotation, and is spent to the end of that rotation
    for (int unsigned q = 0; q < NumPhases; q++) begin
      distance = hm_rel(q, nt.designated, nt.depth);
      if (cut[q] && q != edge_phase && !committed[q] && active[q] && distance >= 1 &&
          distance + 2 <= n)
        spent[q] = 1'b1;
    end
    s.spent = spent;

    // Fine port, report and events
    if (tail_strobe) begin
      s.fine_strobe = 1'b1;
      s.fine_phase  = p.extended_phase;
      s.fine_code   = p.extended_code;
    end
    if ((falls || commit) && code != 0 && !hold[edge_phase] && place == 0) begin
      s.fine_strobe = 1'b1;
      s.fine_phase  = edge_phase;
      s.fine_code   = code;
      if (falls) fine_fall[edge_phase] = 1'b1;
    end
    if (commit) begin
      s.extended = 1'b1;
      s.extended_tail = place >= 1;
      s.extended_phase = edge_phase;
      s.extended_left = place + 1;
      s.extended_code = code;
      s.extended_strobe = place == 0 && s.fine_strobe;
    end
    if (judged && open) begin
      s.window_judged = 1'b1;
      s.report_valid = 1'b1;
      s.report_slot = p.lsb_slot;
      s.report_served = p.lsb_served;
      s.report_adjust = adjust;
      s.evt_runt = adjust != 0;
    end

    s.pwm = next_pwm;
    update_timers(fine_fall);
  endfunction

  // Timers of the next cycle; a fall with a fine code starts its off timer a cycle late.
  function void update_timers(bit [15:0] fine_fall);
    for (int unsigned q = 0; q < NumPhases; q++) begin
      if (s.pwm[q]) begin
        s.on_timer[q]  = p.pwm[q] ? ((p.on_timer[q] >= 1023) ? 1023 : p.on_timer[q] + 1) : 0;
        s.off_delay[q] = 1'b0;
      end else begin
        s.on_timer[q] = 0;
        if (p.pwm[q]) begin
          s.off_timer[q] = 0;
          s.off_delay[q] = fine_fall[q];
        end else if (p.off_delay[q]) begin
          s.off_timer[q] = 0;
          s.off_delay[q] = 1'b0;
        end else begin
          s.off_timer[q] = (p.off_timer[q] >= 31) ? 31 : p.off_timer[q] + 1;
        end
      end
    end
  endfunction

  // Hold that protection loads with the pins at the end of the cycle of r
  function bit [15:0] prot_hold(hm_model_state r);
    bit        run;
    bit [15:0] active;
    bit [15:0] over;
    bit [ 5:0] raw;
    run = run_of(r);
    active = hm_active(r.nph);
    raw = fault_raw(r);
    if (!r.ctrl_en) return '0;
    if ((r.fault_en & (raw | r.latch)) != 0) return '1;
    over = '0;
    if (run && r.is_valid && active[r.is_phase] && r.is_current > int'(r.oc_thr))
      over[r.is_phase] = 1'b1;
    return {16{run}} & active & ((r.pwm & (r.cut | r.suppress | over)) | (~r.pwm & (r.suppress | over)));
  endfunction

  // PROTECTION
  function void step_prot(hm_in_t in);
    bit                 enable;
    bit                 run;
    bit          [15:0] active;
    bit          [ 5:0] raw;
    bit                 in_force;
    bit                 tristate;
    bit          [15:0] over;
    bit          [15:0] cut_next;
    bit          [15:0] suppress_next;
    bit                 oc_event;
    int unsigned        limit;
    hm_time_t           now;
    bit                 frozen;
    longint             acc;
    longint             w;
    longint             x;

    enable = p.ctrl_en;
    run = run_of(p);
    active = hm_active(p.nph);
    now = hm_time(p.cycle, p.slot, p.nph);
    raw = fault_raw(p);
    in_force = (p.fault_en & (raw | p.latch)) != 0;
    tristate = (p.fault_en & p.fault_act & (raw | p.latch)) != 0;

    // Overcurrent truncation
    over = '0;
    if (run && p.is_valid && active[p.is_phase] && p.is_current > int'(p.oc_thr))
      over[p.is_phase] = 1'b1;
    cut_next = {16{run}} & active & p.pwm & (p.cut | p.suppress | over);
    suppress_next = {16{run}} & active & ~p.pwm & (p.suppress | over);
    s.cut = cut_next;
    s.suppress = suppress_next;
    s.oc_trunc = (over & ~p.cut & ~p.suppress) != 0;

    // Pins
    if (!enable) begin
      s.pin_en = '0;
      s.pin_pwm = '0;
      s.pin_fault_state = 1'b0;
    end else if (in_force && !p.pin_fault_state) begin
      s.pin_en = '0;
      s.pin_pwm = '0;
      s.pin_fault_state = 1'b1;
    end else if (in_force) begin
      s.pin_pwm = '0;
      s.pin_en = tristate ? '0 : active;
      s.pin_fault_state = 1'b1;
    end else begin
      s.pin_en = active;
      s.pin_pwm = p.pwm & active & ~cut_next;
      s.pin_fault_state = 1'b0;
    end
    s.hold = s.pin_fault_state ? '1 : (cut_next | suppress_next);

    // Consecutive truncated periods
    limit  = (p.oc_periods == 0) ? 1 : p.oc_periods;
    for (int q = 0; q < NumPhases; q++) begin
      oc_event = over[q];
      if (!run || !active[q]) begin
        s.oc_count[q] = 0;
        s.oc_seen[q]  = 1'b0;
      end else if (now.period_start) begin
        if (p.oc_seen[q]) s.oc_count[q] = p.oc_count[q] + oc_event;
        else s.oc_count[q] = oc_event;
        s.oc_seen[q] = oc_event;
      end else if (oc_event && !p.oc_seen[q]) begin
        s.oc_count[q] = p.oc_count[q] + 1;
        s.oc_seen[q]  = 1'b1;
      end
      if (s.oc_count[q] > 255) s.oc_count[q] = 255;
    end

    // Fault latch
    s.latch = p.fault_en & (raw | (p.latch & ~p.fault_clear));
    for (int q = 0; q < NumPhases; q++) begin
      s.stage_latch[q] = p.fault_en[3] && (p.stage_sync2[q] || (p.stage_latch[q] && !p.fault_clear[3]));
      s.oc_latch[q] = p.fault_en[2] && (p.oc_count[q] >= limit || (p.oc_latch[q] && !p.fault_clear[2]));
    end
    s.stage_sync1 = in.stage_fault;
    s.stage_sync2 = p.stage_sync1;
    if (p.vs_valid) begin
      s.last_v_valid = 1'b1;
      s.last_v = p.vs_v;
    end

    // Balance controller, four stages from the current sample
    s.nph_previous = p.nph;
    s.bal1_valid = p.is_valid && active[p.is_phase] && enable && p.bal_en &&
        p.nph == p.nph_previous;
    if (s.bal1_valid) begin
      s.bal1_phase = p.is_phase;
      s.bal1_diff  = p.i_total - (p.is_current <<< p.nph);
      s.bal1_shift = p.bal_shift + p.nph;
    end
    s.bal2_valid = p.bal1_valid;
    s.bal2_phase = p.bal1_phase;
    w = (longint'(p.bal1_diff) * 65536) >>> p.bal1_shift;
    s.bal2_delta = hm_clamp(w, BalanceMin, BalanceMax);
    s.bal2_prop = hm_clamp(128 * w, BalanceMin, BalanceMax);
    s.bal2_limit = 65536 * longint'(p.bal_limit);
    frozen = p.boost || ((p.fault_en & p.latch) != 0) || (p.apply_armed && p.pend_nph != p.nph);
    s.bal3_valid = p.bal2_valid && !frozen;
    s.bal3_phase = p.bal2_phase;
    s.bal3_prop = p.bal2_prop;
    s.bal3_limit = p.bal2_limit;
    if (s.bal3_valid) begin
      acc = hm_clamp(p.trim_acc[p.bal2_phase] + p.bal2_delta, -p.bal2_limit, p.bal2_limit);
      s.trim_acc[p.bal2_phase] = acc;
      s.bal3_acc = acc;
    end
    if (p.bal3_valid)
      s.trim_cmd[p.bal3_phase] = hm_clamp(
          p.bal3_acc + p.bal3_prop, -p.bal3_limit, p.bal3_limit
      ) >>> 8;

    // Trim dither
    if (now.period_last) begin
      for (int q = 0; q < NumPhases; q++) begin
        x = longint'(p.trim_cmd[q]) + p.trim_res[q];
        s.trim[q] = x >>> 8;
        s.trim_res[q] = x & 255;
      end
    end
    for (int q = 0; q < NumPhases; q++) begin
      if (!enable || !p.bal_en || !active[q]) begin
        s.trim_acc[q] = 0;
        s.trim_cmd[q] = 0;
        s.trim_res[q] = 0;
        s.trim[q] = 0;
        if (s.bal3_valid && s.bal3_phase == q) s.bal3_valid = 1'b0;
      end
    end
  endfunction

endclass
