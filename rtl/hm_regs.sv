// APB4 register file: configuration, shadows, telemetry and interrupt.
module hm_regs
  import hm_pkg::*;
  import hm_reg_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pwrite_i,
    input  reg_addr_t         paddr_i,
    input  logic       [31:0] pwdata_i,
    input  logic       [ 3:0] pstrb_i,
    input  logic       [ 2:0] pprot_i,
    output logic       [31:0] prdata_o,
    output logic              pready_o,
    output logic              pslverr_o,
    input  timebase_t         tb_i,
    input  sense_tlm_t        sense_tlm_i,
    input  sense_evt_t        sense_evt_i,
    input  vcode_t            target_i,
    input  ramp_t             ramp_i,
    input  logic              ramp_busy_i,
    input  ref_evt_t          ref_evt_i,
    input  comp_evt_t         comp_evt_i,
    input  comp_duty_t        comp_duty_i,
    input  mod_evt_t          mod_evt_i,
    input  prot_sts_t         prot_sts_i,
    input  logic              run_i,
    output logic              enable_o,
    output sense_cfg_t        sense_cfg_o,
    output ref_cfg_t          ref_cfg_o,
    output comp_cfg_t         comp_cfg_o,
    output mod_cfg_t          mod_cfg_o,
    output prot_cfg_t         prot_cfg_o,
    output logic              irq_o
);

  `include "hm_assert.svh"

  // WORD INDICES
  localparam int unsigned W_ID = 0;
  localparam int unsigned W_CTRL = 1;
  localparam int unsigned W_APPLY = 2;
  localparam int unsigned W_STATUS = 3;
  localparam int unsigned W_PHASES = 4;
  localparam int unsigned W_TIMING = 5;
  localparam int unsigned W_LOADLINE = 6;
  localparam int unsigned W_BALANCE = 7;
  localparam int unsigned W_BANK = 8;
  localparam int unsigned W_VADC_CENTER = 9;
  localparam int unsigned W_VLIMIT = 10;
  localparam int unsigned W_TARGET = 11;
  localparam int unsigned W_RAMP = 12;
  localparam int unsigned W_SENSE_CFG = 13;
  localparam int unsigned W_COEF = 14;  // KP0, KI0, KD0, KP1, KI1, KD1
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_COEFS = 3;
  localparam int unsigned W_DFILT = W_COEF + NUM_BANKS * NUM_COEFS;  // DFILT0, DFILT1
  localparam int unsigned W_BOOST_CFG = W_DFILT + NUM_BANKS;
  localparam int unsigned W_BOOST_TIME = W_BOOST_CFG + 1;
  localparam int unsigned W_MANUAL_DUTY = W_BOOST_CFG + 2;
  localparam int unsigned W_DUTY = W_BOOST_CFG + 3;
  localparam int unsigned W_COMP_DUTY = W_BOOST_CFG + 4;
  localparam int unsigned W_FAULT_EN = W_BOOST_CFG + 5;
  localparam int unsigned W_FAULT_ACT = W_BOOST_CFG + 6;
  localparam int unsigned W_FAULT_STS = W_BOOST_CFG + 7;
  localparam int unsigned W_FAULT_RAW = W_BOOST_CFG + 8;
  localparam int unsigned W_OVUV = W_BOOST_CFG + 9;
  localparam int unsigned W_OC_CFG = W_BOOST_CFG + 10;
  localparam int unsigned W_STAGE_PHASES = W_BOOST_CFG + 11;
  localparam int unsigned W_OC_PHASES = W_BOOST_CFG + 12;
  localparam int unsigned W_IRQ_STS = W_BOOST_CFG + 13;
  localparam int unsigned W_IRQ_EN = W_BOOST_CFG + 14;
  localparam int unsigned W_V_AVG = W_BOOST_CFG + 15;
  localparam int unsigned W_I_TOTAL = W_BOOST_CFG + 16;
  localparam int unsigned W_I_TOTAL_AVG = W_BOOST_CFG + 17;
  localparam int unsigned W_CNT = W_BOOST_CFG + 18;
  localparam int unsigned W_CNT_CLEAR = W_CNT + NUM_CNT;
  localparam int unsigned W_CAL = W_CNT_CLEAR + 1;
  localparam int unsigned W_I_PHASE_AVG = W_CAL + NUM_PHASES;
  localparam int unsigned W_TRIM = W_I_PHASE_AVG + NUM_PHASES;
  localparam int unsigned NUM_WORDS = W_TRIM + NUM_PHASES;

  typedef logic [NUM_WORDS-1:0] word_sel_t;
  typedef logic [NUM_WORDS-1:0][31:0] word_array_t;
  typedef logic [ADDR_BITS-3:0] word_addr_t;

  // ADDRESS TABLE
  function automatic reg_addr_t word_byte_addr(int unsigned w);
    reg_addr_t addr;
    if (w >= W_TRIM) begin
      addr = ADDR_TRIM0 + reg_addr_t'(4 * (w - W_TRIM));
    end else if (w >= W_I_PHASE_AVG) begin
      addr = ADDR_I_PHASE_AVG0 + reg_addr_t'(4 * (w - W_I_PHASE_AVG));
    end else if (w >= W_CAL) begin
      addr = ADDR_CAL0 + reg_addr_t'(4 * (w - W_CAL));
    end else begin
      case (w)
        W_ID: addr = ADDR_ID;
        W_CTRL: addr = ADDR_CTRL;
        W_APPLY: addr = ADDR_APPLY;
        W_STATUS: addr = ADDR_STATUS;
        W_PHASES: addr = ADDR_PHASES;
        W_TIMING: addr = ADDR_TIMING;
        W_LOADLINE: addr = ADDR_LOADLINE;
        W_BALANCE: addr = ADDR_BALANCE;
        W_BANK: addr = ADDR_BANK;
        W_VADC_CENTER: addr = ADDR_VADC_CENTER;
        W_VLIMIT: addr = ADDR_VLIMIT;
        W_TARGET: addr = ADDR_TARGET;
        W_RAMP: addr = ADDR_RAMP;
        W_SENSE_CFG: addr = ADDR_SENSE_CFG;
        W_COEF + 0: addr = ADDR_KP0;
        W_COEF + 1: addr = ADDR_KI0;
        W_COEF + 2: addr = ADDR_KD0;
        W_COEF + 3: addr = ADDR_KP1;
        W_COEF + 4: addr = ADDR_KI1;
        W_COEF + 5: addr = ADDR_KD1;
        W_DFILT + 0: addr = ADDR_DFILT0;
        W_DFILT + 1: addr = ADDR_DFILT1;
        W_BOOST_CFG: addr = ADDR_BOOST_CFG;
        W_BOOST_TIME: addr = ADDR_BOOST_TIME;
        W_MANUAL_DUTY: addr = ADDR_MANUAL_DUTY;
        W_DUTY: addr = ADDR_DUTY;
        W_COMP_DUTY: addr = ADDR_COMP_DUTY;
        W_FAULT_EN: addr = ADDR_FAULT_EN;
        W_FAULT_ACT: addr = ADDR_FAULT_ACT;
        W_FAULT_STS: addr = ADDR_FAULT_STS;
        W_FAULT_RAW: addr = ADDR_FAULT_RAW;
        W_OVUV: addr = ADDR_OVUV;
        W_OC_CFG: addr = ADDR_OC_CFG;
        W_STAGE_PHASES: addr = ADDR_STAGE_PHASES;
        W_OC_PHASES: addr = ADDR_OC_PHASES;
        W_IRQ_STS: addr = ADDR_IRQ_STS;
        W_IRQ_EN: addr = ADDR_IRQ_EN;
        W_V_AVG: addr = ADDR_V_AVG;
        W_I_TOTAL: addr = ADDR_I_TOTAL;
        W_I_TOTAL_AVG: addr = ADDR_I_TOTAL_AVG;
        W_CNT + int'(CNT_OC_TRUNC): addr = ADDR_CNT_OC_TRUNC;
        W_CNT + int'(CNT_BOOST): addr = ADDR_CNT_BOOST;
        W_CNT + int'(CNT_RUNT): addr = ADDR_CNT_RUNT;
        W_CNT + int'(CNT_LIMIT): addr = ADDR_CNT_LIMIT;
        W_CNT + int'(CNT_DROP): addr = ADDR_CNT_DROP;
        W_CNT + int'(CNT_CLIP): addr = ADDR_CNT_CLIP;
        default: addr = ADDR_CNT_CLEAR;
      endcase
    end
    return addr;
  endfunction

  localparam word_sel_t ONE_WORD = word_sel_t'(1);
  localparam word_sel_t READ_ONLY = (ONE_WORD << W_ID) | (ONE_WORD << W_STATUS)
      | (ONE_WORD << W_TARGET) | (ONE_WORD << W_RAMP) | (ONE_WORD << W_DUTY)
      | (ONE_WORD << W_COMP_DUTY) | (ONE_WORD << W_FAULT_RAW) | (ONE_WORD << W_STAGE_PHASES)
      | (ONE_WORD << W_OC_PHASES) | (ONE_WORD << W_V_AVG) | (ONE_WORD << W_I_TOTAL)
      | (ONE_WORD << W_I_TOTAL_AVG) | (((ONE_WORD << NUM_CNT) - ONE_WORD) << W_CNT)
      | (((ONE_WORD << (2 * NUM_PHASES)) - ONE_WORD) << W_I_PHASE_AVG);

  // BYTE LANES
  function automatic logic [31:0] lane_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic logic [31:0] field(logic [31:0] value, int unsigned lsb);
    return value << lsb;
  endfunction

  localparam sense_cfg_t SENSE_RESET = '{
      vadc_center: VADC_CENTER_RESET,
      v_avg_shift: V_AVG_SHIFT_RESET,
      i_avg_shift: I_AVG_SHIFT_RESET,
      i_avg_shift_next: I_AVG_SHIFT_RESET,
      vmiss_slots: VMISS_RESET,
      offset: '0,
      gain: {NUM_PHASES{GAIN_RESET}}
  };

  // APB FRONT END
  logic ready_q;
  logic capture;
  logic access;
  word_sel_t decode;
  word_sel_t sel_d, sel_q;
  logic read_d, read_q;
  logic write_d, write_q;
  logic error_d, error_q;
  logic bank_conflict;
  logic refuse;
  logic write_ok;
  word_sel_t we;
  logic [31:0] sel_word;
  logic [31:0] merged;
  logic [31:0] set_bits;

  // REGISTERS
  logic ctrl_en_d, ctrl_en_q;
  logic ctrl_manual_d, ctrl_manual_q;
  sense_cfg_t sense_d, sense_q;
  vcode_t vmin_d, vmin_q;
  vcode_t vmax_d, vmax_q;
  logic [NUM_BANKS-1:0][NUM_COEFS-1:0][COEF_BITS-1:0] coef_d, coef_q;
  logic [NUM_COEFS-1:0][COEF_BITS-1:0] coef_in_force;
  logic [NUM_BANKS-1:0][DFILT_SHIFT_WIDTH-1:0] dfilt_d, dfilt_q;
  logic [DFILT_SHIFT_WIDTH-1:0] dfilt_in_force;
  logic [11:0] boost_thr_d, boost_thr_q;
  logic [9:0] boost_cycles_d, boost_cycles_q;
  logic [9:0] holdoff_d, holdoff_q;
  comp_duty_t manual_duty_d, manual_duty_q;
  fault_vec_t fault_en_d, fault_en_q;
  fault_vec_t fault_act_d, fault_act_q;
  fault_vec_t fault_clear_d, fault_clear_q;
  vcode_t ov_d, ov_q;
  vcode_t uv_d, uv_q;
  logic [ICAL_BITS-2:0] oc_thr_d, oc_thr_q;
  logic [7:0] oc_periods_d, oc_periods_q;

  // SHADOWS AND EVENTS
  logic shadow_we;
  shadow_t shadow_wdata;
  shadow_t shadow;
  logic pending_bank;
  shadow_t applied;
  shadow_t applied_ahead;
  nph_t nph_next;
  logic apply_write;
  logic apply_pending;
  logic apply_armed;
  logic apply_done;
  comp_duty_t duty_limit;
  logic [NUM_IRQ-1:0] irq_evt;
  logic [NUM_IRQ-1:0] irq_clear;
  logic [NUM_IRQ-1:0] irq_sts;
  logic [NUM_IRQ-1:0] irq_en;
  logic [NUM_CNT-1:0] cnt_evt;
  logic [NUM_CNT-1:0] cnt_clear;
  logic [NUM_CNT-1:0][COUNT_BITS-1:0] count;
  word_array_t words;

  // ADDRESS DECODE
  // The setup cycle decodes the address into a registered one-hot select, so
  // the access cycle only runs the AND-OR multiplexer.
  always_comb begin
    for (int unsigned w = 0; w < NUM_WORDS; w++) begin
      decode[w] = paddr_i[ADDR_BITS-1:2] == word_addr_t'(word_byte_addr(w) >> 2);
    end
  end

  // A transfer that is not completing in this cycle is captured, which also
  // covers an access phase left waiting by pready_o low after reset.
  assign capture = psel_i && !(penable_i && ready_q);
  assign access  = psel_i && penable_i && ready_q;

  always_comb begin
    sel_d   = capture ? decode : '0;
    read_d  = capture && !pwrite_i;
    write_d = capture && pwrite_i;
    error_d = capture && ((decode == '0) || (pwrite_i && |(decode & READ_ONLY)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      sel_q   <= '0;
      read_q  <= 1'b0;
      write_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      sel_q   <= sel_d;
      read_q  <= read_d;
      write_q <= write_d;
      error_q <= error_d;
    end
  end

  // BANK CHECK
  // A bank is closed to writes while in force and while an armed apply is
  // about to bring it into force.
  always_comb begin
    bank_conflict = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned c = 0; c < NUM_COEFS; c++) begin
        if (sel_q[W_COEF+b*NUM_COEFS+c] && write_q
            && ((applied.bank == b[0]) || (apply_armed && (pending_bank == b[0])))) begin
          bank_conflict = 1'b1;
        end
      end
      if (sel_q[W_DFILT+b] && write_q
          && ((applied.bank == b[0]) || (apply_armed && (pending_bank == b[0])))) begin
        bank_conflict = 1'b1;
      end
    end
  end

  assign refuse   = error_q || bank_conflict;
  assign write_ok = access && write_q && !refuse;
  assign we       = write_ok ? sel_q : '0;

  // READ MULTIPLEXER
  always_comb begin
    sel_word = '0;
    for (int unsigned w = 0; w < NUM_WORDS; w++) begin
      sel_word = sel_word | (sel_q[w] ? words[w] : 32'd0);
    end
  end

  assign merged   = (sel_word & ~lane_mask(pstrb_i)) | (pwdata_i & lane_mask(pstrb_i));
  assign set_bits = pwdata_i & lane_mask(pstrb_i);

  // READ WORDS
  always_comb begin
    words = '0;
    words[W_ID] = ID_VALUE;
    words[W_CTRL] = field(32'(ctrl_en_q), CTRL_EN_BIT) | field(32'(ctrl_manual_q), CTRL_MANUAL_BIT);
    words[W_STATUS] = field(32'(applied.nph), STATUS_NPH_LSB) |
        field(32'(apply_pending), STATUS_APPLY_PENDING_BIT) |
        field(32'(apply_armed), STATUS_APPLY_ARMED_BIT) | field(32'(run_i), STATUS_RUN_BIT) |
        field(32'(comp_evt_i.boost_active), STATUS_BOOST_BIT) | field(
        32'(|prot_sts_i.fault_latch), STATUS_FAULT_BIT) | field(32'(applied.bank), STATUS_BANK_BIT);
    words[W_PHASES] = field(32'(shadow.nph), PHASES_NPH_LSB);
    words[W_TIMING] = field(32'(shadow.min_on), TIMING_MIN_ON_LSB) | field(
        32'(shadow.min_off), TIMING_MIN_OFF_LSB) | field(32'(shadow.max_on), TIMING_MAX_ON_LSB);
    words[W_LOADLINE] = 32'(shadow.r_ll);
    words[W_BALANCE] = field(32'(shadow.bal_en), BALANCE_EN_BIT) |
        field(32'(shadow.bal_shift), BALANCE_SHIFT_LSB) |
        field(32'(shadow.trim_limit), BALANCE_LIMIT_LSB);
    words[W_BANK] = field(32'(shadow.bank), BANK_SEL_BIT);
    words[W_VADC_CENTER] = 32'(sense_q.vadc_center);
    words[W_VLIMIT] = field(32'(vmin_q), VLIMIT_MIN_LSB) | field(32'(vmax_q), VLIMIT_MAX_LSB);
    words[W_TARGET] = 32'(target_i);
    words[W_RAMP] = 32'(ramp_i) | field(32'(ramp_busy_i), RAMP_BUSY_BIT);
    words[W_SENSE_CFG] = field(32'(sense_q.v_avg_shift), SENSE_V_SHIFT_LSB) |
        field(32'(sense_q.i_avg_shift), SENSE_I_SHIFT_LSB) |
        field(32'(sense_q.vmiss_slots), SENSE_VMISS_LSB);
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned c = 0; c < NUM_COEFS; c++) begin
        words[W_COEF+b*NUM_COEFS+c] = 32'(coef_q[b][c]);
      end
      words[W_DFILT+b] = field(32'(dfilt_q[b]), DFILT_SHIFT_LSB);
    end
    words[W_BOOST_CFG] = field(32'(boost_thr_q), BOOST_THR_LSB);
    words[W_BOOST_TIME] = field(32'(boost_cycles_q), BOOST_CYCLES_LSB) |
        field(32'(holdoff_q), BOOST_HOLDOFF_LSB);
    words[W_MANUAL_DUTY] = field(32'(manual_duty_q), MANUAL_DUTY_LSB);
    words[W_DUTY] = field(32'(mod_evt_i.duty), DUTY_LSB);
    words[W_COMP_DUTY] = 32'(comp_duty_i);
    words[W_FAULT_EN] = 32'(fault_en_q);
    words[W_FAULT_ACT] = 32'(fault_act_q);
    words[W_FAULT_STS] = 32'(prot_sts_i.fault_latch);
    words[W_FAULT_RAW] = 32'(prot_sts_i.fault_raw);
    words[W_OVUV] = field(32'(uv_q), OVUV_UV_LSB) | field(32'(ov_q), OVUV_OV_LSB);
    words[W_OC_CFG] = field(32'(oc_thr_q), OC_THR_LSB) | field(32'(oc_periods_q), OC_PERIODS_LSB);
    words[W_STAGE_PHASES] = 32'(prot_sts_i.stage_latch);
    words[W_OC_PHASES] = 32'(prot_sts_i.oc_latch);
    words[W_IRQ_STS] = 32'(irq_sts);
    words[W_IRQ_EN] = 32'(irq_en);
    words[W_V_AVG] = 32'(sense_tlm_i.v_avg);
    words[W_I_TOTAL] = 32'(sense_tlm_i.i_total);
    words[W_I_TOTAL_AVG] = 32'(sense_tlm_i.i_total_avg);
    for (int unsigned i = 0; i < NUM_CNT; i++) begin
      words[W_CNT+i] = 32'(count[i]);
    end
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      words[W_CAL+p] = field(32'(sense_q.offset[p]), CAL_OFFSET_LSB) |
          field(32'(sense_q.gain[p]), CAL_GAIN_LSB);
      words[W_I_PHASE_AVG+p] = 32'($signed(sense_tlm_i.i_phase_avg[p]));
      words[W_TRIM+p] = 32'($signed(prot_sts_i.trim_acc[p]));
    end
  end

  // IMMEDIATE WRITES
  logic [DFILT_SHIFT_WIDTH-1:0] dfilt_field;

  always_comb begin
    dfilt_field = DFILT_SHIFT_WIDTH'(merged >> DFILT_SHIFT_LSB);
    if (dfilt_field > DFILT_SHIFT_WIDTH'(DFILT_SHIFT_MAX)) begin
      dfilt_field = DFILT_SHIFT_WIDTH'(DFILT_SHIFT_MAX);
    end
  end

  always_comb begin
    ctrl_en_d = ctrl_en_q;
    ctrl_manual_d = ctrl_manual_q;
    sense_d = sense_q;
    vmin_d = vmin_q;
    vmax_d = vmax_q;
    coef_d = coef_q;
    dfilt_d = dfilt_q;
    boost_thr_d = boost_thr_q;
    boost_cycles_d = boost_cycles_q;
    holdoff_d = holdoff_q;
    manual_duty_d = manual_duty_q;
    fault_en_d = fault_en_q;
    fault_act_d = fault_act_q;
    ov_d = ov_q;
    uv_d = uv_q;
    oc_thr_d = oc_thr_q;
    oc_periods_d = oc_periods_q;

    if (we[W_CTRL]) begin
      ctrl_en_d = merged[CTRL_EN_BIT];
      ctrl_manual_d = merged[CTRL_MANUAL_BIT];
    end
    if (we[W_VADC_CENTER]) begin
      sense_d.vadc_center = vcode_t'(merged);
    end
    if (we[W_VLIMIT]) begin
      vmin_d = vcode_t'(merged >> VLIMIT_MIN_LSB);
      vmax_d = vcode_t'(merged >> VLIMIT_MAX_LSB);
    end
    if (we[W_SENSE_CFG]) begin
      sense_d.v_avg_shift = 4'(merged >> SENSE_V_SHIFT_LSB);
      sense_d.i_avg_shift = 4'(merged >> SENSE_I_SHIFT_LSB);
      sense_d.vmiss_slots = 8'(merged >> SENSE_VMISS_LSB);
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned c = 0; c < NUM_COEFS; c++) begin
        if (we[W_COEF+b*NUM_COEFS+c]) begin
          coef_d[b][c] = coef_t'(merged);
        end
      end
      if (we[W_DFILT+b]) begin
        dfilt_d[b] = dfilt_field;
      end
    end
    if (we[W_BOOST_CFG]) begin
      boost_thr_d = 12'(merged >> BOOST_THR_LSB);
    end
    if (we[W_BOOST_TIME]) begin
      boost_cycles_d = 10'(merged >> BOOST_CYCLES_LSB);
      holdoff_d = 10'(merged >> BOOST_HOLDOFF_LSB);
    end
    if (we[W_MANUAL_DUTY]) begin
      manual_duty_d = comp_duty_t'(merged >> MANUAL_DUTY_LSB);
    end
    if (we[W_FAULT_EN]) begin
      fault_en_d = fault_vec_t'(merged);
    end
    if (we[W_FAULT_ACT]) begin
      fault_act_d = fault_vec_t'(merged);
    end
    if (we[W_OVUV]) begin
      uv_d = vcode_t'(merged >> OVUV_UV_LSB);
      ov_d = vcode_t'(merged >> OVUV_OV_LSB);
    end
    if (we[W_OC_CFG]) begin
      oc_thr_d = (ICAL_BITS - 1)'(merged >> OC_THR_LSB);
      oc_periods_d = 8'(merged >> OC_PERIODS_LSB);
    end
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      if (we[W_CAL+p]) begin
        sense_d.offset[p] = iadc_t'(merged >> CAL_OFFSET_LSB);
        sense_d.gain[p]   = gain_t'(merged >> CAL_GAIN_LSB);
      end
    end
  end

  // STROBES
  assign fault_clear_d = we[W_FAULT_STS] ? fault_vec_t'(set_bits) : '0;
  assign irq_clear     = we[W_IRQ_STS] ? NUM_IRQ'(set_bits) : '0;
  assign cnt_clear     = we[W_CNT_CLEAR] ? NUM_CNT'(set_bits) : '0;
  assign apply_write   = we[W_APPLY] && set_bits[APPLY_BIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_en_q      <= 1'b0;
      ctrl_manual_q  <= 1'b0;
      sense_q        <= SENSE_RESET;
      vmin_q         <= VMIN_RESET;
      vmax_q         <= VMAX_RESET;
      coef_q         <= '0;
      dfilt_q        <= '0;
      boost_thr_q    <= BOOST_THR_RESET;
      boost_cycles_q <= BOOST_CYCLES_RESET;
      holdoff_q      <= BOOST_HOLDOFF_RESET;
      manual_duty_q  <= '0;
      fault_en_q     <= FAULT_EN_RESET;
      fault_act_q    <= FAULT_ACT_RESET;
      fault_clear_q  <= '0;
      ov_q           <= OV_RESET;
      uv_q           <= UV_RESET;
      oc_thr_q       <= OC_THR_RESET;
      oc_periods_q   <= OC_PERIODS_RESET;
    end else begin
      ctrl_en_q      <= ctrl_en_d;
      ctrl_manual_q  <= ctrl_manual_d;
      sense_q        <= sense_d;
      vmin_q         <= vmin_d;
      vmax_q         <= vmax_d;
      coef_q         <= coef_d;
      dfilt_q        <= dfilt_d;
      boost_thr_q    <= boost_thr_d;
      boost_cycles_q <= boost_cycles_d;
      holdoff_q      <= holdoff_d;
      manual_duty_q  <= manual_duty_d;
      fault_en_q     <= fault_en_d;
      fault_act_q    <= fault_act_d;
      fault_clear_q  <= fault_clear_d;
      ov_q           <= ov_d;
      uv_q           <= uv_d;
      oc_thr_q       <= oc_thr_d;
      oc_periods_q   <= oc_periods_d;
    end
  end

  // SHADOW WRITES
  // Clamps are applied on the way in, so the shadow reads back clamped.
  always_comb begin
    logic [PHASES_NPH_WIDTH-1:0] nph_field;
    logic [TIMING_MAX_ON_WIDTH-1:0] max_on_field;
    nph_field = PHASES_NPH_WIDTH'(merged >> PHASES_NPH_LSB);
    max_on_field = TIMING_MAX_ON_WIDTH'(merged >> TIMING_MAX_ON_LSB);
    shadow_wdata = shadow;
    if (we[W_PHASES]) begin
      shadow_wdata.nph = (nph_field > PHASES_NPH_WIDTH'(PHASE_BITS)) ? nph_t'(PHASE_BITS)
                                                                     : nph_t'(nph_field);
    end
    if (we[W_TIMING]) begin
      shadow_wdata.min_on  = min_time_t'(merged >> TIMING_MIN_ON_LSB);
      shadow_wdata.min_off = min_time_t'(merged >> TIMING_MIN_OFF_LSB);
      if (max_on_field == '0) begin
        shadow_wdata.max_on = max_on_t'(1);
      end else if (max_on_field > TIMING_MAX_ON_WIDTH'(PERIOD_CYCLES)) begin
        shadow_wdata.max_on = max_on_t'(PERIOD_CYCLES);
      end else begin
        shadow_wdata.max_on = max_on_t'(max_on_field);
      end
    end
    if (we[W_LOADLINE]) begin
      shadow_wdata.r_ll = rll_t'(merged);
    end
    if (we[W_BALANCE]) begin
      shadow_wdata.bal_en = merged[BALANCE_EN_BIT];
      shadow_wdata.bal_shift = 4'(merged >> BALANCE_SHIFT_LSB);
      shadow_wdata.trim_limit = (TRIM_BITS - 1)'(merged >> BALANCE_LIMIT_LSB);
    end
    if (we[W_BANK]) begin
      shadow_wdata.bank = merged[BANK_SEL_BIT];
    end
  end

  assign shadow_we = we[W_PHASES] || we[W_TIMING] || we[W_LOADLINE] || we[W_BALANCE] || we[W_BANK];

  hm_regs_shadow u_shadow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tb_i           (tb_i),
      .shadow_we_i    (shadow_we),
      .shadow_wdata_i (shadow_wdata),
      .apply_i        (apply_write),
      .shadow_o       (shadow),
      .applied_o      (applied),
      .applied_ahead_o(applied_ahead),
      .nph_next_o     (nph_next),
      .apply_pending_o(apply_pending),
      .apply_armed_o  (apply_armed),
      .apply_done_o   (apply_done),
      .pending_bank_o (pending_bank),
      .duty_limit_o   (duty_limit)
  );

  // EVENTS
  always_comb begin
    irq_evt = '0;
    irq_evt[IRQ_RAMP_DONE] = ref_evt_i.ramp_done;
    irq_evt[IRQ_BOOST] = comp_evt_i.boost_start;
    irq_evt[IRQ_APPLY_DONE] = apply_done;
    irq_evt[IRQ_TGT_CLAMP] = ref_evt_i.tgt_clamp;
    irq_evt[IRQ_VFULL] = sense_evt_i.vfull;
    irq_evt[IRQ_VDROP] = sense_evt_i.vdrop;
    irq_evt[IRQ_CMD_LIMIT] = mod_evt_i.limit;

    cnt_evt = '0;
    cnt_evt[CNT_OC_TRUNC] = prot_sts_i.oc_trunc;
    cnt_evt[CNT_BOOST] = comp_evt_i.boost_start;
    cnt_evt[CNT_RUNT] = mod_evt_i.runt;
    cnt_evt[CNT_LIMIT] = mod_evt_i.limit;
    cnt_evt[CNT_DROP] = sense_evt_i.vdrop;
    cnt_evt[CNT_CLIP] = mod_evt_i.clip;
  end

  hm_regs_events u_events (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .irq_evt_i     (irq_evt),
      .fault_latch_i (prot_sts_i.fault_latch),
      .fault_en_i    (fault_en_q),
      .irq_clear_i   (irq_clear),
      .irq_en_we_i   (we[W_IRQ_EN]),
      .irq_en_wdata_i(NUM_IRQ'(merged)),
      .cnt_evt_i     (cnt_evt),
      .cnt_clear_i   (cnt_clear),
      .irq_sts_o     (irq_sts),
      .irq_en_o      (irq_en),
      .count_o       (count),
      .irq_o         (irq_o)
  );

  // APB OUTPUTS
  assign pready_o = ready_q;
  assign prdata_o = read_q ? sel_word : 32'd0;
  assign pslverr_o = refuse;

  // CONFIGURATION OUTPUTS
  assign coef_in_force = coef_q[applied.bank];
  assign dfilt_in_force = dfilt_q[applied.bank];
  assign enable_o = ctrl_en_q;

  // The current average shift is also given for the next cycle, from the write path, so that
  // hm_sense can register its decode. The copy held in sense_q is never read.
  always_comb begin
    sense_cfg_o = sense_q;
    sense_cfg_o.i_avg_shift_next = sense_d.i_avg_shift;
  end

  always_comb begin
    ref_cfg_o.vmin = vmin_q;
    ref_cfg_o.vmax = vmax_q;
    ref_cfg_o.r_ll = applied.r_ll;

    comp_cfg_o.manual = ctrl_manual_q;
    comp_cfg_o.manual_duty = manual_duty_q;
    comp_cfg_o.kp = coef_in_force[0];
    comp_cfg_o.ki = coef_in_force[1];
    comp_cfg_o.kd = coef_in_force[2];
    comp_cfg_o.dfilt_shift = dfilt_in_force;
    comp_cfg_o.boost_thr = boost_thr_q;
    comp_cfg_o.boost_cycles = boost_cycles_q;
    comp_cfg_o.holdoff_cycles = holdoff_q;

    mod_cfg_o.nph = applied.nph;
    mod_cfg_o.nph_next = nph_next;
    mod_cfg_o.apply_armed = apply_armed;
    mod_cfg_o.min_on = applied.min_on;
    mod_cfg_o.min_off = applied.min_off;
    mod_cfg_o.max_on = applied.max_on;
    mod_cfg_o.min_on_ahead = applied_ahead.min_on;
    mod_cfg_o.min_off_ahead = applied_ahead.min_off;
    mod_cfg_o.max_on_ahead = applied_ahead.max_on;
    mod_cfg_o.duty_limit = duty_limit;

    prot_cfg_o.fault_en = fault_en_q;
    prot_cfg_o.fault_act = fault_act_q;
    prot_cfg_o.fault_clear = fault_clear_q;
    prot_cfg_o.ov_thr = ov_q;
    prot_cfg_o.uv_thr = uv_q;
    prot_cfg_o.oc_thr = oc_thr_q;
    prot_cfg_o.oc_periods = oc_periods_q;
    prot_cfg_o.bal_en = applied.bal_en;
    prot_cfg_o.bal_shift = applied.bal_shift;
    prot_cfg_o.trim_limit = applied.trim_limit;
  end

  // PPROT is ignored.
  logic unused_inputs;
  assign unused_inputs = ^pprot_i;

  // Of the set in force in the next cycle only the timing limits are given out.
  logic unused_ahead;
  assign unused_ahead = ^{
      applied_ahead.nph,
      applied_ahead.r_ll,
      applied_ahead.bal_en,
      applied_ahead.bal_shift,
      applied_ahead.trim_limit,
      applied_ahead.bank
  };

  // ASSERTIONS
  `HM_ASSERT(select_one_hot, $onehot0(sel_q))
  `HM_ASSERT(pready_high_out_of_reset, $past(rst_ni) |-> pready_o)
  `HM_ASSERT(pslverr_only_in_access, pslverr_o |-> psel_i && penable_i)
  `HM_ASSERT(prdata_only_in_read, (prdata_o != '0) |-> psel_i && penable_i && !pwrite_i)
  `HM_ASSERT_NEXT(apb_setup_then_access, psel_i && !penable_i, psel_i && penable_i)
  `HM_ASSERT(apb_access_stable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i))
  `HM_ASSERT_NEXT(fault_clear_one_cycle, fault_clear_q != '0, fault_clear_q == '0)
  `HM_ASSERT(bank_in_force_unwritten, $stable(applied.bank) |-> $stable(coef_in_force))
  `HM_ASSERT(filter_in_force_unwritten, $stable(applied.bank) |-> $stable(dfilt_in_force))

  `HM_COVER(refused_bank_write, access && bank_conflict)
  `HM_COVER(refused_read_only_write, access && write_q && |(sel_q & READ_ONLY))
  `HM_COVER(unmapped_access, access && error_q && sel_q == '0)
  `HM_COVER(back_to_back, access && $past(access, 2))

endmodule
