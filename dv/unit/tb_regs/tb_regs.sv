// Unit testbench of the register file against a cycle-based register model.
module tb_regs;
  import hm_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int SAMPLE_DELAY = 3;  // after the falling edge
  localparam longint unsigned PERIOD = 512;

  // WORD ADDRESSES OF THE MAP
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_APPLY = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_PHASES = 12'h010;
  localparam logic [11:0] A_TIMING = 12'h014;
  localparam logic [11:0] A_LOADLINE = 12'h018;
  localparam logic [11:0] A_BALANCE = 12'h01C;
  localparam logic [11:0] A_BANK = 12'h020;
  localparam logic [11:0] A_VADC_CENTER = 12'h030;
  localparam logic [11:0] A_VLIMIT = 12'h034;
  localparam logic [11:0] A_TARGET = 12'h038;
  localparam logic [11:0] A_RAMP = 12'h03C;
  localparam logic [11:0] A_SENSE_CFG = 12'h040;
  localparam logic [11:0] A_KP0 = 12'h050;
  localparam logic [11:0] A_KI0 = 12'h054;
  localparam logic [11:0] A_DFILT0 = 12'h05C;
  localparam logic [11:0] A_KP1 = 12'h060;
  localparam logic [11:0] A_KI1 = 12'h064;
  localparam logic [11:0] A_DFILT1 = 12'h06C;
  localparam logic [11:0] A_BOOST_CFG = 12'h070;
  localparam logic [11:0] A_BOOST_TIME = 12'h074;
  localparam logic [11:0] A_MANUAL_DUTY = 12'h078;
  localparam logic [11:0] A_DUTY = 12'h07C;
  localparam logic [11:0] A_COMP_DUTY = 12'h080;
  localparam logic [11:0] A_FAULT_EN = 12'h100;
  localparam logic [11:0] A_FAULT_ACT = 12'h104;
  localparam logic [11:0] A_FAULT_STS = 12'h108;
  localparam logic [11:0] A_FAULT_RAW = 12'h10C;
  localparam logic [11:0] A_OVUV = 12'h110;
  localparam logic [11:0] A_OC_CFG = 12'h114;
  localparam logic [11:0] A_STAGE_PHASES = 12'h118;
  localparam logic [11:0] A_OC_PHASES = 12'h11C;
  localparam logic [11:0] A_IRQ_STS = 12'h120;
  localparam logic [11:0] A_IRQ_EN = 12'h124;
  localparam logic [11:0] A_CAL0 = 12'h180;
  localparam logic [11:0] A_V_AVG = 12'h200;
  localparam logic [11:0] A_I_TOTAL = 12'h204;
  localparam logic [11:0] A_I_TOTAL_AVG = 12'h208;
  localparam logic [11:0] A_I_PHASE_AVG0 = 12'h240;
  localparam logic [11:0] A_TRIM0 = 12'h280;
  localparam logic [11:0] A_CNT0 = 12'h300;
  localparam logic [11:0] A_CNT_CLEAR = 12'h33C;

  typedef enum int {
    K_UNMAPPED,
    K_RW,
    K_RO,
    K_W1C,
    K_WO,
    K_SHADOW,
    K_COEF
  } kind_e;

  // Shadow word slots.
  localparam int S_PHASES = 0;
  localparam int S_TIMING = 1;
  localparam int S_LOADLINE = 2;
  localparam int S_BALANCE = 3;
  localparam int S_BANK = 4;

  // CLOCK AND RESET
  logic clk;
  logic rst_raw_n;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  hm_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_raw_n),
      .rst_no(rst_n)
  );

  // DUT SIGNALS
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready, pslverr;
  timebase_t tb;
  sense_tlm_t sense_tlm;
  sense_evt_t sense_evt;
  vcode_t target;
  ramp_t ramp;
  logic ramp_busy;
  ref_evt_t ref_evt;
  comp_evt_t comp_evt;
  comp_duty_t comp_duty;
  mod_evt_t mod_evt;
  prot_sts_t prot_sts;
  logic run;
  logic enable;
  sense_cfg_t sense_cfg;
  ref_cfg_t ref_cfg;
  comp_cfg_t comp_cfg;
  mod_cfg_t mod_cfg;
  prot_cfg_t prot_cfg;
  logic irq;

  hm_regs u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .pprot_i    (pprot),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .tb_i       (tb),
      .sense_tlm_i(sense_tlm),
      .sense_evt_i(sense_evt),
      .target_i   (target),
      .ramp_i     (ramp),
      .ramp_busy_i(ramp_busy),
      .ref_evt_i  (ref_evt),
      .comp_evt_i (comp_evt),
      .comp_duty_i(comp_duty),
      .mod_evt_i  (mod_evt),
      .prot_sts_i (prot_sts),
      .run_i      (run),
      .enable_o   (enable),
      .sense_cfg_o(sense_cfg),
      .ref_cfg_o  (ref_cfg),
      .comp_cfg_o (comp_cfg),
      .mod_cfg_o  (mod_cfg),
      .prot_cfg_o (prot_cfg),
      .irq_o      (irq)
  );

  // TIME BASE MODEL
  // Cycle 0 of slot 0 is the first cycle after reset. The last window follows
  // the phase count in force, as the modulator drives it.
  logic [4:0] tb_cycle_q;
  logic [3:0] tb_slot_q;
  longint unsigned cycle_count;  // cycles since the first cycle after reset

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_cycle_q <= '0;
      tb_slot_q <= '0;
      cycle_count <= 0;
    end else begin
      tb_cycle_q <= tb_cycle_q + 5'd1;
      if (tb_cycle_q == 5'd31) tb_slot_q <= tb_slot_q + 4'd1;
      cycle_count <= cycle_count + 1;
    end
  end

  function automatic int last_window_slot(int nph);
    return (16 - (1 << (4 - nph))) % 16;
  endfunction

  always_comb begin
    int nph;
    nph = (int'(mod_cfg.nph) > 4) ? 4 : int'(mod_cfg.nph);
    tb.cycle = tb_cycle_q;
    tb.slot = tb_slot_q;
    tb.slot_start = tb_cycle_q == 0;
    tb.period_start = tb_cycle_q == 0 && tb_slot_q == 0;
    tb.window_start = tb_cycle_q == 0 && (int'(tb_slot_q) % (1 << (4 - nph))) == 0;
    tb.last_window_start = tb_cycle_q == 0 && int'(tb_slot_q) == last_window_slot(nph);
  end

  // ERRORS
  int errors = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  // REGISTER MAP TABLE
  function automatic kind_e kind_of(input logic [11:0] addr);
    logic [11:0] a;
    a = {addr[11:2], 2'b00};
    if (a >= A_CAL0 && a < A_CAL0 + 12'd64) return K_RW;
    if (a >= A_I_PHASE_AVG0 && a < A_I_PHASE_AVG0 + 12'd64) return K_RO;
    if (a >= A_TRIM0 && a < A_TRIM0 + 12'd64) return K_RO;
    if (a >= A_CNT0 && a < A_CNT0 + 12'd24) return K_RO;
    if ((a >= A_KP0 && a <= A_DFILT0) || (a >= A_KP1 && a <= A_DFILT1)) return K_COEF;
    case (a)
      A_ID, A_STATUS, A_TARGET, A_RAMP, A_DUTY, A_COMP_DUTY, A_FAULT_RAW, A_STAGE_PHASES,
      A_OC_PHASES, A_V_AVG, A_I_TOTAL, A_I_TOTAL_AVG:
      return K_RO;
      A_CTRL, A_VADC_CENTER, A_VLIMIT, A_SENSE_CFG, A_BOOST_CFG, A_BOOST_TIME, A_MANUAL_DUTY,
      A_FAULT_EN, A_FAULT_ACT, A_OVUV, A_OC_CFG, A_IRQ_EN:
      return K_RW;
      A_PHASES, A_TIMING, A_LOADLINE, A_BALANCE, A_BANK: return K_SHADOW;
      A_FAULT_STS, A_IRQ_STS: return K_W1C;
      A_APPLY, A_CNT_CLEAR: return K_WO;
      default: return K_UNMAPPED;
    endcase
  endfunction

  function automatic logic [31:0] writable_mask(input logic [11:0] a);
    if (a >= A_CAL0 && a < A_CAL0 + 12'd64) return 32'h03FF_00FF;
    if (a == A_DFILT0 || a == A_DFILT1) return 32'h0000_0007;
    if (kind_of(a) == K_COEF) return 32'h0000_FFFF;
    case (a)
      A_CTRL: return 32'h0000_0003;
      A_VADC_CENTER: return 32'h0000_0FFF;
      A_VLIMIT: return 32'h0FFF_0FFF;
      A_SENSE_CFG: return 32'h0000_FFFF;
      A_BOOST_CFG: return 32'h0000_0FFF;
      A_BOOST_TIME: return 32'h03FF_03FF;
      A_MANUAL_DUTY: return 32'h0003_FFFF;
      A_FAULT_EN: return 32'h0000_003F;
      A_FAULT_ACT: return 32'h0000_003F;
      A_OVUV: return 32'h0FFF_0FFF;
      A_OC_CFG: return 32'h00FF_07FF;
      A_IRQ_EN: return 32'h0000_00FF;
      A_PHASES: return 32'h0000_0007;
      A_TIMING: return 32'h03FF_1F1F;
      A_LOADLINE: return 32'h0000_FFFF;
      A_BALANCE: return 32'h0000_3FF1;
      A_BANK: return 32'h0000_0001;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] reset_word(input logic [11:0] a);
    if (a >= A_CAL0 && a < A_CAL0 + 12'd64) return 32'h0100_0000;
    case (a)
      A_ID: return 32'h484D_0101;
      A_STATUS: return 32'h0000_0004;
      A_PHASES: return 32'h0000_0004;
      A_TIMING: return 32'h0200_0202;
      A_BALANCE: return 32'h0000_1060;
      A_VADC_CENTER: return 32'h0000_0BB8;
      A_VLIMIT: return 32'h0FA0_0000;
      A_SENSE_CFG: return 32'h0000_0044;
      A_BOOST_CFG: return 32'h0000_0FFF;
      A_BOOST_TIME: return 32'h0200_0040;
      A_FAULT_EN: return 32'h0000_000D;
      A_OVUV: return 32'h0E10_0000;
      A_OC_CFG: return 32'h0004_03FF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic int shadow_slot(input logic [11:0] a);
    case (a)
      A_PHASES: return S_PHASES;
      A_TIMING: return S_TIMING;
      A_LOADLINE: return S_LOADLINE;
      A_BALANCE: return S_BALANCE;
      default: return S_BANK;
    endcase
  endfunction

  function automatic logic [11:0] shadow_addr(input int slot);
    case (slot)
      S_PHASES: return A_PHASES;
      S_TIMING: return A_TIMING;
      S_LOADLINE: return A_LOADLINE;
      S_BALANCE: return A_BALANCE;
      default: return A_BANK;
    endcase
  endfunction

  // Clamps applied on write, from the field table.
  function automatic logic [31:0] clamp_word(input logic [11:0] a, input logic [31:0] w);
    logic [31:0] v;
    v = w & writable_mask(a);
    if (a == A_PHASES && v[2:0] > 3'd4) v[2:0] = 3'd4;
    if ((a == A_DFILT0 || a == A_DFILT1) && v[2:0] > 3'd4) v[2:0] = 3'd4;
    if (a == A_TIMING) begin
      if (v[25:16] == 10'd0) v[25:16] = 10'd1;
      else if (v[25:16] > 10'd512) v[25:16] = 10'd512;
    end
    return v;
  endfunction

  function automatic logic [31:0] lanes(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic logic [31:0] sign_extend(input logic [31:0] value, input int width);
    logic [31:0] mask;
    mask = (32'd1 << width) - 32'd1;
    return value[width-1] ? (value | ~mask) : (value & mask);
  endfunction

  // Duty limit from the formula of the number formats table.
  function automatic logic [17:0] expected_duty_limit(input logic [31:0] timing);
    int max_on, min_off, on_cycles, fine;
    max_on = int'(timing[25:16]);
    min_off = int'(timing[12:8]);
    on_cycles = (max_on < 512 - min_off) ? max_on : 512 - min_off;
    fine = on_cycles * 32;
    if (fine > 16383) fine = 16383;
    return 18'(fine * 16);
  endfunction

  // REGISTER MODEL STATE
  logic [31:0] m_rw[1024];  // immediate read-write words by word address
  logic [31:0] m_shadow[5];
  logic [31:0] m_pending[5];
  logic [31:0] m_applied[5];
  bit m_request;
  bit m_armed;
  logic [7:0] m_irq_sts;
  bit m_irq;
  logic [15:0] m_count[6];
  logic [5:0] m_fault_clear;
  logic [5:0] m_latch_prev;
  bit m_first_cycle;
  bit model_started = 0;

  // Observation counters for the directed checks.
  int copies_seen;
  int refused_seen;
  longint unsigned last_copy_cycle;

  task automatic model_reset();
    for (int i = 0; i < 1024; i++) m_rw[i] = reset_word({i[9:0], 2'b00});
    for (int s = 0; s < 5; s++) begin
      m_shadow[s] = reset_word(shadow_addr(s));
      m_pending[s] = m_shadow[s];
      m_applied[s] = m_shadow[s];
    end
    m_request = 0;
    m_armed = 0;
    m_irq_sts = '0;
    m_irq = 0;
    for (int i = 0; i < 6; i++) m_count[i] = '0;
    m_fault_clear = '0;
    m_latch_prev = '0;
    m_first_cycle = 1;
  endtask

  function automatic logic [31:0] rw(input logic [11:0] a);
    return m_rw[a[11:2]];
  endfunction

  function automatic bit bank_blocked(input int bank);
    return (int'(m_applied[S_BANK][0]) == bank) || (m_armed && int'(m_pending[S_BANK][0]) == bank);
  endfunction

  // Expected read data of a mapped word in the current cycle.
  function automatic logic [31:0] model_read(input logic [11:0] addr);
    logic [11:0] a;
    int p;
    a = {addr[11:2], 2'b00};
    if (a >= A_I_PHASE_AVG0 && a < A_I_PHASE_AVG0 + 12'd64) begin
      p = (int'(a) - int'(A_I_PHASE_AVG0)) / 4;
      return sign_extend(32'(sense_tlm.i_phase_avg[p]), 12);
    end
    if (a >= A_TRIM0 && a < A_TRIM0 + 12'd64) begin
      p = (int'(a) - int'(A_TRIM0)) / 4;
      return sign_extend(32'(prot_sts.trim_acc[p]), 15);
    end
    if (a >= A_CNT0 && a < A_CNT0 + 12'd24) return 32'(m_count[(int'(a) - int'(A_CNT0)) / 4]);
    case (kind_of(a))
      K_RW, K_COEF: return rw(a);
      K_SHADOW: return m_shadow[shadow_slot(a)];
      K_WO, K_UNMAPPED: return 32'h0;
      default: ;
    endcase
    case (a)
      A_ID: return 32'h484D_0101;
      A_STATUS:
      return {
        23'd0,
        m_applied[S_BANK][0],
        |prot_sts.fault_latch,
        comp_evt.boost_active,
        run,
        m_armed,
        m_request,
        m_applied[S_PHASES][2:0]
      };
      A_TARGET: return {20'd0, target};
      A_RAMP: return {ramp_busy, 3'd0, ramp};
      A_DUTY: return {18'd0, mod_evt.duty};
      A_COMP_DUTY: return {14'd0, comp_duty};
      A_FAULT_STS: return {26'd0, prot_sts.fault_latch};
      A_FAULT_RAW: return {26'd0, prot_sts.fault_raw};
      A_STAGE_PHASES: return {16'd0, prot_sts.stage_latch};
      A_OC_PHASES: return {16'd0, prot_sts.oc_latch};
      A_IRQ_STS: return {24'd0, m_irq_sts};
      A_V_AVG: return sign_extend(32'(sense_tlm.v_avg), 14);
      A_I_TOTAL: return sign_extend(32'(sense_tlm.i_total), 16);
      A_I_TOTAL_AVG: return sign_extend(32'(sense_tlm.i_total_avg), 16);
      default: return 32'hDEAD_BEEF;
    endcase
  endfunction

  function automatic bit model_refuses(input logic [11:0] addr, input bit write);
    kind_e k;
    logic [11:0] a;
    a = {addr[11:2], 2'b00};
    k = kind_of(a);
    if (k == K_UNMAPPED) return 1;
    if (!write) return 0;
    if (k == K_RO) return 1;
    if (k == K_COEF) return bank_blocked((a >= A_KP1) ? 1 : 0);
    return 0;
  endfunction

  // Expected configuration outputs from the model words.
  task automatic check_outputs();
    sense_cfg_t exp_sense;
    ref_cfg_t exp_ref;
    comp_cfg_t exp_comp;
    mod_cfg_t exp_mod;
    prot_cfg_t exp_prot;
    logic [11:0] kp_addr;
    logic [31:0] sense_write;
    logic [31:0] timing_ahead;

    exp_sense.vadc_center = rw(A_VADC_CENTER)[11:0];
    exp_sense.v_avg_shift = rw(A_SENSE_CFG)[3:0];
    exp_sense.i_avg_shift = rw(A_SENSE_CFG)[7:4];
    exp_sense.vmiss_slots = rw(A_SENSE_CFG)[15:8];
    exp_sense.i_avg_shift_next = exp_sense.i_avg_shift;
    if (psel && penable && pready && pwrite && {paddr[11:2], 2'b00} == A_SENSE_CFG) begin
      sense_write = (rw(A_SENSE_CFG) & ~lanes(pstrb)) | (pwdata & lanes(pstrb));
      exp_sense.i_avg_shift_next = sense_write[7:4];
    end
    for (int p = 0; p < 16; p++) begin
      exp_sense.offset[p] = rw(A_CAL0 + 12'(4 * p))[7:0];
      exp_sense.gain[p] = rw(A_CAL0 + 12'(4 * p))[25:16];
    end

    exp_ref.vmin = rw(A_VLIMIT)[11:0];
    exp_ref.vmax = rw(A_VLIMIT)[27:16];
    exp_ref.r_ll = m_applied[S_LOADLINE][15:0];

    kp_addr = m_applied[S_BANK][0] ? A_KP1 : A_KP0;
    exp_comp.manual = rw(A_CTRL)[1];
    exp_comp.manual_duty = rw(A_MANUAL_DUTY)[17:0];
    exp_comp.kp = rw(kp_addr)[15:0];
    exp_comp.ki = rw(kp_addr + 12'd4)[15:0];
    exp_comp.kd = rw(kp_addr + 12'd8)[15:0];
    exp_comp.dfilt_shift = rw(kp_addr + 12'd12)[2:0];
    exp_comp.boost_thr = rw(A_BOOST_CFG)[11:0];
    exp_comp.boost_cycles = rw(A_BOOST_TIME)[9:0];
    exp_comp.holdoff_cycles = rw(A_BOOST_TIME)[25:16];

    exp_mod.nph = nph_t'(m_applied[S_PHASES][2:0]);
    exp_mod.nph_next = m_armed ? nph_t'(m_pending[S_PHASES][2:0]) : exp_mod.nph;
    exp_mod.apply_armed = m_armed;
    exp_mod.min_on = m_applied[S_TIMING][4:0];
    exp_mod.min_off = m_applied[S_TIMING][12:8];
    exp_mod.max_on = m_applied[S_TIMING][25:16];
    // The limits of the next cycle are the pending ones when the copy is at the coming edge.
    timing_ahead = m_applied[S_TIMING];
    if (m_armed && (tb_cycle_q == 5'd31) && (tb_slot_q == 4'd15)) timing_ahead = m_pending[S_TIMING];
    exp_mod.min_on_ahead = timing_ahead[4:0];
    exp_mod.min_off_ahead = timing_ahead[12:8];
    exp_mod.max_on_ahead = timing_ahead[25:16];
    exp_mod.duty_limit = expected_duty_limit(m_applied[S_TIMING]);

    exp_prot.fault_en = rw(A_FAULT_EN)[5:0];
    exp_prot.fault_act = rw(A_FAULT_ACT)[5:0];
    exp_prot.fault_clear = m_fault_clear;
    exp_prot.ov_thr = rw(A_OVUV)[27:16];
    exp_prot.uv_thr = rw(A_OVUV)[11:0];
    exp_prot.oc_thr = rw(A_OC_CFG)[10:0];
    exp_prot.oc_periods = rw(A_OC_CFG)[23:16];
    exp_prot.bal_en = m_applied[S_BALANCE][0];
    exp_prot.bal_shift = m_applied[S_BALANCE][7:4];
    exp_prot.trim_limit = m_applied[S_BALANCE][13:8];

    if (enable !== rw(A_CTRL)[0]) fail($sformatf("enable_o %b, expected %b", enable, rw(A_CTRL)[0]));
    if (sense_cfg !== exp_sense) fail("sense_cfg_o differs from the model");
    if (ref_cfg !== exp_ref) fail($sformatf("ref_cfg_o %h, expected %h", ref_cfg, exp_ref));
    if (comp_cfg !== exp_comp) fail($sformatf("comp_cfg_o %h, expected %h", comp_cfg, exp_comp));
    if (mod_cfg !== exp_mod) fail($sformatf("mod_cfg_o %h, expected %h", mod_cfg, exp_mod));
    if (prot_cfg !== exp_prot) fail($sformatf("prot_cfg_o %h, expected %h", prot_cfg, exp_prot));
    if (irq !== m_irq) fail($sformatf("irq_o %b, expected %b", irq, m_irq));
    if (pready !== !m_first_cycle) fail($sformatf("pready_o %b in cycle %0d", pready, cycle_count));
  endtask

  // MODEL STEP
  // Sampled late in every cycle, after the stimulus of the cycle is stable.
  // It checks the cycle against the model, then moves the model to the next.
  always begin
    @(negedge clk);
    #SAMPLE_DELAY;
    if (!model_started) begin
      // Nothing is checked before the reset has reached every flop.
    end else if (!rst_n) begin
      model_reset();
      if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== 32'h0 || irq !== 1'b0) begin
        fail("APB or interrupt output not at its reset value in reset");
      end
    end else begin
      model_cycle();
    end
  end

  task automatic model_cycle();
    bit access;
    bit refused;
    logic [11:0] a;
    logic [31:0] expected;
    logic [31:0] set_bits;
    logic [31:0] merged;
    logic [31:0] shadow_next[5];
    logic [7:0] irq_events;
    logic [7:0] irq_clear;
    logic [5:0] count_events;
    logic [5:0] count_clear;
    bit irq_next;
    bit apply_write;
    bit copy;
    bit arm;
    int next_cycle, next_slot, next_nph;

    check_outputs();

    access = psel && penable && pready;
    a = {paddr[11:2], 2'b00};
    refused = access && model_refuses(a, pwrite);
    set_bits = pwdata & lanes(pstrb);
    apply_write = 0;
    irq_clear = '0;
    count_clear = '0;

    if (access) begin
      if (pslverr !== refused) fail($sformatf("pslverr_o %b at %h, write %b", pslverr, a, pwrite));
      if (refused) refused_seen++;
      if (!pwrite) begin
        expected = refused ? 32'h0 : model_read(a);
        if (prdata !== expected) begin
          fail($sformatf("read %h returned %h, expected %h", a, prdata, expected));
        end
      end else if (prdata !== 32'h0) begin
        fail("prdata_o not zero in a write access");
      end
    end else if (pslverr !== 1'b0 || prdata !== 32'h0) begin
      fail("pslverr_o or prdata_o active outside an access cycle");
    end

    // Events of this cycle.
    irq_events = '0;
    irq_events[0] = |(prot_sts.fault_latch & ~m_latch_prev & rw(A_FAULT_EN)[5:0]);
    irq_events[1] = ref_evt.ramp_done;
    irq_events[2] = comp_evt.boost_start;
    irq_events[4] = ref_evt.tgt_clamp;
    irq_events[5] = sense_evt.vfull;
    irq_events[6] = sense_evt.vdrop;
    irq_events[7] = mod_evt.limit;
    irq_next = |(m_irq_sts & rw(A_IRQ_EN)[7:0]);
    count_events = {
      mod_evt.clip, sense_evt.vdrop, mod_evt.limit, mod_evt.runt, comp_evt.boost_start, prot_sts.oc_trunc
    };

    // Write effects, visible from the next cycle.
    for (int s = 0; s < 5; s++) shadow_next[s] = m_shadow[s];
    m_fault_clear = '0;
    if (access && pwrite && !refused) begin
      merged = (model_read(a) & ~lanes(pstrb)) | (pwdata & lanes(pstrb));
      case (kind_of(a))
        K_RW, K_COEF: m_rw[a[11:2]] = clamp_word(a, merged);
        K_SHADOW: shadow_next[shadow_slot(a)] = clamp_word(a, merged);
        K_W1C: begin
          if (a == A_IRQ_STS) irq_clear = set_bits[7:0];
          else m_fault_clear = set_bits[5:0];
        end
        K_WO: begin
          if (a == A_APPLY) apply_write = set_bits[0];
          else count_clear = set_bits[5:0];
        end
        default: ;
      endcase
    end

    // Apply sequence, at the edge into the next cycle.
    next_cycle = (int'(tb_cycle_q) + 1) % 32;
    next_slot = (next_cycle == 0) ? (int'(tb_slot_q) + 1) % 16 : int'(tb_slot_q);
    copy = next_cycle == 0 && next_slot == 0 && m_armed;
    irq_events[3] = copy;
    if (copy) begin
      for (int s = 0; s < 5; s++) m_applied[s] = m_pending[s];
      m_armed = 0;
      copies_seen++;
      last_copy_cycle = cycle_count + 1;
    end
    next_nph = int'(m_applied[S_PHASES][2:0]);
    arm = next_cycle == 0 && next_slot == last_window_slot(next_nph) && (m_request || apply_write);
    if (arm) begin
      for (int s = 0; s < 5; s++) m_pending[s] = shadow_next[s];
      m_armed = 1;
      m_request = 0;
    end else begin
      m_request = m_request || apply_write;
    end
    for (int s = 0; s < 5; s++) m_shadow[s] = shadow_next[s];

    // Interrupt and counters.
    m_irq = irq_next;
    m_irq_sts = (m_irq_sts & ~irq_clear) | irq_events;
    for (int i = 0; i < 6; i++) begin
      if (count_clear[i]) m_count[i] = 16'(count_events[i]);
      else if (count_events[i] && m_count[i] != 16'hFFFF) m_count[i] = m_count[i] + 16'd1;
    end
    m_latch_prev = prot_sts.fault_latch;
    m_first_cycle = 0;
  endtask

  // APB DRIVER
  // Every task is entered at a falling edge, and that cycle is its first.
  task automatic step(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apb_idle();
    psel = 0;
    penable = 0;
    pwrite = 0;
    pstrb = '0;
  endtask

  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] rdata, output bit error,
                          output int waits);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    pprot = 3'($urandom);
    step();
    penable = 1;
    waits = 0;
    while (pready !== 1'b1) begin
      step();
      waits++;
      if (waits > 100) begin
        fail("pready_o never rose");
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    step();
    apb_idle();
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    bit error;
    int waits;
    apb_xfer(1, addr, data, strobe, rdata, error, waits);
    if (waits != 0 && rst_n) fail($sformatf("write %h took %0d wait states", addr, waits));
  endtask

  task automatic apb_write_err(input logic [11:0] addr, input logic [31:0] data,
                               output bit error);
    logic [31:0] rdata;
    int waits;
    apb_xfer(1, addr, data, 4'hF, rdata, error, waits);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    int waits;
    apb_xfer(0, addr, 32'h0, 4'h0, data, error, waits);
    if (waits != 0 && rst_n) fail($sformatf("read %h took %0d wait states", addr, waits));
  endtask

  // STIMULUS OF THE OTHER UNITS
  bit random_events;
  int event_percent;

  task automatic clear_unit_inputs();
    sense_tlm = '0;
    sense_evt = '0;
    target = '0;
    ramp = '0;
    ramp_busy = 0;
    ref_evt = '0;
    comp_evt = '0;
    comp_duty = '0;
    mod_evt = '0;
    prot_sts = '0;
    run = 0;
  endtask

  function automatic bit chance(input int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  always @(negedge clk) begin
    if (random_events) begin
      sense_evt.vdrop = chance(event_percent);
      sense_evt.vfull = chance(event_percent);
      ref_evt.ramp_done = chance(event_percent);
      ref_evt.tgt_clamp = chance(event_percent);
      comp_evt.boost_start = chance(event_percent);
      comp_evt.boost_active = chance(50);
      mod_evt.runt = chance(event_percent);
      mod_evt.limit = chance(event_percent);
      mod_evt.clip = chance(event_percent);
      prot_sts.oc_trunc = chance(event_percent);
      if (chance(5)) prot_sts.fault_latch = 6'($urandom);
      if (chance(20)) begin
        prot_sts.fault_raw = 6'($urandom);
        prot_sts.stage_latch = 16'($urandom);
        prot_sts.oc_latch = 16'($urandom);
        mod_evt.duty = 14'($urandom);
        comp_duty = 18'($urandom);
        target = 12'($urandom);
        ramp = 28'($urandom);
        ramp_busy = 1'($urandom);
        run = 1'($urandom);
        sense_tlm = sense_tlm_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        for (int p = 0; p < 16; p++) prot_sts.trim_acc[p] = 15'($urandom);
      end
    end
  end

  // POSITIONING IN THE PERIOD
  // The offset of a cycle in its period, in cycles.
  function automatic int period_offset();
    return int'(tb_slot_q) * 32 + int'(tb_cycle_q);
  endfunction

  // Steps until the current cycle has the given offset in the period.
  task automatic goto_offset(input int offset);
    while (period_offset() != offset) step();
  endtask

  // Steps until the current cycle is the setup cycle of a transfer whose
  // access cycle has the given offset.
  task automatic goto_access_at(input int offset);
    goto_offset(int'((longint'(offset) + PERIOD - 1) % PERIOD));
  endtask

  // RESET
  task automatic reset_block(input int cycles = 3);
    rst_raw_n = 0;
    step(cycles);
    rst_raw_n = 1;
    wait (rst_n === 1'b1);
    step();
  endtask

  // TESTS
  task automatic test_reset_values();
    longint unsigned access_cycle;
    check_reset_values();
    // Reset alone, with no transfer under way, after every kind of state has
    // left its reset value.
    random_events = 1;
    event_percent = 20;
    random_traffic(300);
    apb_write(A_PHASES, 32'h1);
    apb_write(A_BANK, 32'h1);
    apply_at(5, access_cycle);
    step(1100);
    random_events = 0;
    clear_unit_inputs();
    if (mod_cfg.nph !== 3'd1) fail("apply before the reset not in force");
    reset_block();
    check_reset_values();
  endtask

  task automatic check_reset_values();
    logic [31:0] data;
    kind_e k;
    // Reset values are checked on every word of the window.
    for (int w = 0; w < 1024; w++) begin
      k = kind_of(12'(w * 4));
      if (k == K_UNMAPPED) continue;
      apb_read(12'(w * 4), data);
      if (k != K_RO || 12'(w * 4) == A_ID || 12'(w * 4) == A_STATUS) begin
        if (data !== reset_word(12'(w * 4))) begin
          fail($sformatf("reset value of %h is %h, expected %h", w * 4, data, reset_word(12'(w * 4))));
        end
      end
    end
    if (mod_cfg.duty_limit !== 18'd261120) fail($sformatf("reset duty limit %0d", mod_cfg.duty_limit));
    if (mod_cfg.nph !== 3'd4 || mod_cfg.max_on !== 10'd512) fail("reset phase count or max on");
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    logic [31:0] value;
    bit error;
    kind_e k;
    int ro_count, ro_errors;
    ro_count = 0;
    ro_errors = 0;
    for (int w = 0; w < 1024; w++) begin
      k = kind_of(12'(w * 4));
      if (k == K_UNMAPPED || k == K_COEF) continue;
      if (12'(w * 4) == A_APPLY || 12'(w * 4) == A_CTRL) continue;
      value = $urandom;
      apb_write_err(12'(w * 4), value, error);
      if (k == K_RO) begin
        ro_count++;
        if (error) ro_errors++;
      end else if (error) begin
        fail($sformatf("write to %h refused", w * 4));
      end
      apb_read(12'(w * 4), data);
    end
    if (ro_count != ro_errors || ro_count != 50) begin
      fail($sformatf("%0d of %0d read-only writes refused", ro_errors, ro_count));
    end
    // The clamps of the shadowed fields.
    apb_write(A_PHASES, 32'h7);
    apb_read(A_PHASES, data);
    if (data !== 32'h4) fail($sformatf("PHASES 7 read back %h", data));
    apb_write(A_TIMING, 32'h0000_1F1F);
    apb_read(A_TIMING, data);
    if (data !== 32'h0001_1F1F) fail($sformatf("MAX_ON 0 read back %h", data));
    apb_write(A_TIMING, 32'h03FF_0000);
    apb_read(A_TIMING, data);
    if (data !== 32'h0200_0000) fail($sformatf("MAX_ON 1023 read back %h", data));
    apb_write(A_TIMING, 32'h0201_0000);
    apb_read(A_TIMING, data);
    if (data !== 32'h0200_0000) fail($sformatf("MAX_ON 513 read back %h", data));
    apb_write(A_TIMING, 32'h01FF_0000);
    apb_read(A_TIMING, data);
    if (data !== 32'h01FF_0000) fail($sformatf("MAX_ON 511 read back %h", data));
  endtask

  task automatic test_byte_lanes();
    logic [31:0] data;
    logic [11:0] list[8] = '{A_VLIMIT, A_OVUV, A_OC_CFG, A_BOOST_TIME, A_SENSE_CFG, A_CAL0 + 12'd20,
                             A_MANUAL_DUTY, A_TIMING};
    apb_write(A_VLIMIT, 32'h0);
    apb_write(A_VLIMIT, 32'hFFFF_FFFF, 4'b0001);
    apb_read(A_VLIMIT, data);
    if (data !== 32'h0000_00FF) fail($sformatf("VLIMIT after lane 0 write %h", data));
    apb_write(A_VLIMIT, 32'hFFFF_FFFF, 4'b0100);
    apb_read(A_VLIMIT, data);
    if (data !== 32'h00FF_00FF) fail($sformatf("VLIMIT after lane 2 write %h", data));
    for (int i = 0; i < 200; i++) begin
      apb_write(list[$urandom_range(7)], $urandom, 4'($urandom));
      apb_read(list[$urandom_range(7)], data);
    end
    // Lanes of write-one-to-clear and write-only registers.
    apb_write(A_IRQ_EN, 32'hFF);
    sense_evt.vdrop = 1;
    step();
    sense_evt.vdrop = 0;
    apb_write(A_IRQ_STS, 32'hFFFF_FFFF, 4'b1110);
    apb_read(A_IRQ_STS, data);
    if (data[6] !== 1'b1) fail("IRQ_STS cleared through a disabled lane");
    apb_write(A_IRQ_STS, 32'h0000_0040, 4'b0001);
    apb_read(A_IRQ_STS, data);
    if (data[6] !== 1'b0) fail("IRQ_STS not cleared through its lane");
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    bit error;
    int waits;
    int tried;
    tried = 0;
    for (int w = 0; w < 1024; w++) begin
      if (kind_of(12'(w * 4)) != K_UNMAPPED) continue;
      if ($urandom_range(3) != 0 && w != 1023 && w != 9) continue;
      apb_xfer(0, 12'(w * 4), 32'h0, 4'h0, data, error, waits);
      if (!error || data !== 32'h0) fail($sformatf("unmapped read %h: err %b data %h", w * 4, error, data));
      apb_xfer(1, 12'(w * 4), $urandom, 4'hF, data, error, waits);
      if (!error) fail($sformatf("unmapped write %h not refused", w * 4));
      tried++;
    end
    // Nothing changed: every mapped word still matches the model.
    for (int w = 0; w < 1024; w++) begin
      if (kind_of(12'(w * 4)) != K_UNMAPPED) apb_read(12'(w * 4), data);
    end
    if (tried < 100) fail("too few unmapped addresses tried");
  endtask

  task automatic test_bank_swap();
    bit error;
    logic [31:0] data;
    // Bank 0 is in force out of reset.
    apb_write_err(A_KP0, 32'h1234, error);
    if (!error) fail("write to the bank in force accepted");
    for (int c = 0; c < 3; c++) begin
      apb_write_err(A_KP1 + 12'(4 * c), 32'h100 + 32'(c), error);
      if (error) fail("write to the inactive bank refused");
    end
    apb_write(A_BANK, 32'h1);
    goto_access_at(100);
    apb_write(A_APPLY, 32'h1);
    // Armed from offset 480, bank 1 is closed until the copy.
    goto_access_at(490);
    apb_write_err(A_KI1, 32'h999, error);
    if (!error) fail("write to the armed bank accepted");
    apb_write_err(A_KI0, 32'h555, error);
    if (!error) fail("write to bank 0 accepted while in force");
    goto_offset(511);
    if (comp_cfg.kp !== 16'h0000) fail("bank swapped before the period start");
    step();
    if (comp_cfg.kp !== 16'h0100 || comp_cfg.ki !== 16'h0101 || comp_cfg.kd !== 16'h0102) begin
      fail($sformatf("bank 1 not in force at the period start: %h", comp_cfg));
    end
    apb_read(A_STATUS, data);
    if (data[8] !== 1'b1) fail("STATUS.BANK not 1 after the swap");
    apb_write_err(A_KP0, 32'h4321, error);
    if (error) fail("write to the new inactive bank refused");
    apb_write_err(A_KP1, 32'h4321, error);
    if (!error) fail("write to the new bank in force accepted");
    // A random mix of bank traffic.
    for (int i = 0; i < 60; i++) begin
      case ($urandom_range(3))
        0: apb_write_err(($urandom_range(1) != 0 ? A_KP1 : A_KP0) + 12'(4 * $urandom_range(2)), $urandom, error);
        1: apb_write(A_BANK, $urandom);
        2: apb_write(A_APPLY, 32'h1);
        default: step($urandom_range(300));
      endcase
    end
  endtask

  // Derivative filter shifts: reset value, clamp, byte lanes and the bank rules.
  task automatic test_dfilt();
    bit error;
    logic [31:0] data;
    if (comp_cfg.dfilt_shift !== 3'd0) fail("filter shift in force is not 0 out of reset");
    apb_read(A_DFILT0, data);
    if (data !== 32'h0) fail($sformatf("DFILT0 reset value %h", data));
    apb_read(A_DFILT1, data);
    if (data !== 32'h0) fail($sformatf("DFILT1 reset value %h", data));

    // Every field value in the bank not in force, 5 to 7 written as 4.
    for (int v = 0; v < 8; v++) begin
      apb_write_err(A_DFILT1, 32'hFFFF_FFF8 | 32'(v), error);
      if (error) fail("write to DFILT1 refused while bank 0 is in force");
      apb_read(A_DFILT1, data);
      if (data !== 32'((v > 4) ? 4 : v)) fail($sformatf("DFILT1 %0d read back %h", v, data));
      if (comp_cfg.dfilt_shift !== 3'd0) fail("DFILT1 write reached the compensator");
    end

    // Only lane 0 holds the field.
    apb_write(A_DFILT1, 32'h0000_0003, 4'b1110);
    apb_read(A_DFILT1, data);
    if (data !== 32'h4) fail($sformatf("DFILT1 changed through a disabled lane: %h", data));
    apb_write(A_DFILT1, 32'h0000_0002, 4'b0001);
    apb_read(A_DFILT1, data);
    if (data !== 32'h2) fail($sformatf("DFILT1 lane 0 write read back %h", data));

    // The bank in force is closed.
    apb_write_err(A_DFILT0, 32'h3, error);
    if (!error) fail("write to DFILT0 accepted while bank 0 is in force");
    apb_read(A_DFILT0, data);
    if (data !== 32'h0) fail("refused DFILT0 write changed the register");

    // Swap to bank 1. The armed bank is closed from the last window on.
    apb_write(A_BANK, 32'h1);
    goto_access_at(100);
    apb_write(A_APPLY, 32'h1);
    goto_access_at(490);
    apb_write_err(A_DFILT1, 32'h1, error);
    if (!error) fail("write to DFILT1 accepted while its bank is armed");
    apb_write_err(A_DFILT0, 32'h1, error);
    if (!error) fail("write to DFILT0 accepted while its bank is in force");
    goto_offset(511);
    if (comp_cfg.dfilt_shift !== 3'd0) fail("filter shift swapped before the period start");
    step();
    if (comp_cfg.dfilt_shift !== 3'd2) begin
      fail($sformatf("filter shift of bank 1 not in force at the period start: %0d",
                     comp_cfg.dfilt_shift));
    end

    // Bank 0 opens, bank 1 closes, and the swap back brings the new bank 0 value.
    apb_write_err(A_DFILT0, 32'h3, error);
    if (error) fail("write to DFILT0 refused after the swap");
    apb_write_err(A_DFILT1, 32'h4, error);
    if (!error) fail("write to DFILT1 accepted after the swap");
    apb_write(A_BANK, 32'h0);
    goto_access_at(100);
    apb_write(A_APPLY, 32'h1);
    goto_offset(511);
    if (comp_cfg.dfilt_shift !== 3'd2) fail("filter shift swapped back before the period start");
    step();
    if (comp_cfg.dfilt_shift !== 3'd3) fail("filter shift of bank 0 not in force after the swap back");

    // A random mix of filter and bank traffic.
    for (int i = 0; i < 60; i++) begin
      case ($urandom_range(3))
        0: apb_write_err(($urandom_range(1) != 0) ? A_DFILT1 : A_DFILT0, $urandom, error);
        1: apb_write(A_BANK, $urandom);
        2: apb_write(A_APPLY, 32'h1);
        default: step($urandom_range(300));
      endcase
    end
  endtask

  // Access cycle offset of an APPLY write, and the expected cycles from that
  // access to the copy at 16 phases.
  task automatic apply_at(input int offset, output longint unsigned access_cycle);
    goto_access_at(offset);
    access_cycle = cycle_count + 1;
    apb_write(A_APPLY, 32'h1);
  endtask

  task automatic expect_copy_after(input longint unsigned access_cycle, input int periods_later);
    longint unsigned expected;
    // The copy cycle is the period start that follows the arming.
    expected = access_cycle - longint'(access_cycle % PERIOD) + longint'(PERIOD * periods_later);
    while (cycle_count < expected + 2) step();
    if (last_copy_cycle != expected) begin
      fail($sformatf("copy at cycle %0d, expected %0d", last_copy_cycle, expected));
    end
  endtask

  task automatic test_shadow_apply();
    longint unsigned access_cycle;
    logic [31:0] data;
    int offset;
    apb_write(A_PHASES, 32'h3);
    apb_write(A_TIMING, 32'h0100_0A05);
    apb_write(A_LOADLINE, 32'hBEEF);
    apb_write(A_BALANCE, 32'h2A51);
    offset = $urandom_range(2, 470);
    apply_at(offset, access_cycle);
    goto_offset(480);
    if (!mod_cfg.apply_armed || mod_cfg.nph_next !== 3'd3) fail("apply not armed at the last window");
    goto_offset(511);
    if (mod_cfg.nph !== 3'd4 || !mod_cfg.apply_armed) fail("count changed before the period start");
    step();
    if (mod_cfg.nph !== 3'd3 || mod_cfg.apply_armed || mod_cfg.max_on !== 10'd256) begin
      fail("shadows not in force at the period start");
    end
    if (mod_cfg.duty_limit !== 18'(256 * 32 * 16)) fail("duty limit after the copy");
    expect_copy_after(access_cycle, 1);
    apb_read(A_IRQ_STS, data);
    if (data[3] !== 1'b1) fail("APPLY_DONE not raised");
    // At 8 phases the last window starts at offset 448.
    apb_write(A_TIMING, 32'h0200_1F00);
    apply_at(447, access_cycle);
    expect_copy_after(access_cycle, 1);
    if (mod_cfg.duty_limit !== 18'((512 - 31) * 32 * 16)) fail("duty limit with min off 31");
    apb_write(A_TIMING, 32'h0200_0000);
    apply_at(448, access_cycle);
    expect_copy_after(access_cycle, 2);
    if (mod_cfg.duty_limit !== 18'(16383 * 16)) fail("duty limit clamp at max on 512, min off 0");
    // Back to 16 phases.
    apb_write(A_PHASES, 32'h4);
    apply_at(3, access_cycle);
    expect_copy_after(access_cycle, 1);
    if (mod_cfg.nph !== 3'd4) fail("count not back at 16");
  endtask

  task automatic test_apply_late();
    longint unsigned access_cycle;
    apb_write(A_LOADLINE, 32'h1111);
    apply_at(479, access_cycle);
    expect_copy_after(access_cycle, 1);
    apb_write(A_LOADLINE, 32'h2222);
    apply_at(480, access_cycle);
    goto_offset(481);
    if (mod_cfg.apply_armed) fail("late apply armed in its own period");
    expect_copy_after(access_cycle, 2);
    if (ref_cfg.r_ll !== 16'h2222) fail("late apply not copied");
    apb_write(A_LOADLINE, 32'h3333);
    apply_at(511, access_cycle);
    expect_copy_after(access_cycle, 2);
    apb_write(A_LOADLINE, 32'h4444);
    apply_at(0, access_cycle);
    expect_copy_after(access_cycle, 1);
    // A second apply while armed waits for the next period.
    apb_write(A_LOADLINE, 32'h5555);
    apply_at(10, access_cycle);
    goto_access_at(490);
    apb_write(A_LOADLINE, 32'h6666);
    apb_write(A_APPLY, 32'h1);
    goto_offset(2);
    if (ref_cfg.r_ll !== 16'h5555) fail("armed apply copied a later shadow write");
    expect_copy_after(access_cycle + PERIOD, 1);
    if (ref_cfg.r_ll !== 16'h6666) fail("second apply not copied");
  endtask

  task automatic test_write_meets_copy();
    longint unsigned access_cycle;
    logic [31:0] data;
    apb_write(A_LOADLINE, 32'hAAAA);
    apply_at(100, access_cycle);
    // The shadow write meets the copy edge.
    goto_access_at(511);
    apb_write(A_LOADLINE, 32'hBBBB);
    if (ref_cfg.r_ll !== 16'hAAAA) fail("write meeting the copy went into force");
    apb_read(A_LOADLINE, data);
    if (data !== 32'hBBBB) fail("write meeting the copy lost from the shadow");
    // A write in the cycle before the arming edge is taken.
    apb_write(A_APPLY, 32'h1);
    goto_access_at(479);
    apb_write(A_LOADLINE, 32'hCCCC);
    goto_offset(1);
    if (ref_cfg.r_ll !== 16'hCCCC) fail("write before the arming edge not copied");
    // A write at the arming edge cycle itself waits.
    apb_write(A_APPLY, 32'h1);
    goto_access_at(480);
    apb_write(A_LOADLINE, 32'hDDDD);
    goto_offset(1);
    if (ref_cfg.r_ll !== 16'hCCCC) fail("write after arming went into force");
  endtask

  task automatic test_one_phase();
    longint unsigned access_cycle;
    apb_write(A_PHASES, 32'h0);
    apply_at(200, access_cycle);
    expect_copy_after(access_cycle, 1);
    if (mod_cfg.nph !== 3'd0) fail("one phase not in force");
    // At one phase the last window is the whole period.
    apb_write(A_PHASES, 32'h2);
    apply_at($urandom_range(1, 500), access_cycle);
    step();
    if (mod_cfg.apply_armed) fail("armed before the period start at one phase");
    expect_copy_after(access_cycle, 2);
    if (mod_cfg.nph !== 3'd2) fail("four phases not in force");
    apb_write(A_PHASES, 32'h0);
    apply_at(0, access_cycle);
    expect_copy_after(access_cycle, 1);
    apb_write(A_PHASES, 32'h4);
    apply_at(0, access_cycle);
    expect_copy_after(access_cycle, 2);
    if (mod_cfg.nph !== 3'd4) fail("sixteen phases not back in force");
    // A request pending at the copy to one phase is armed by that same edge.
    apb_write(A_PHASES, 32'h0);
    apply_at(100, access_cycle);
    goto_access_at(490);
    apb_write(A_PHASES, 32'h3);
    apb_write(A_APPLY, 32'h1);
    goto_offset(0);
    if (mod_cfg.nph !== 3'd0 || !mod_cfg.apply_armed || mod_cfg.nph_next !== 3'd3) begin
      fail("request not armed at the copy to one phase");
    end
    expect_copy_after(access_cycle + PERIOD, 1);
    if (mod_cfg.nph !== 3'd3) fail("eight phases not in force after one phase");
  endtask

  task automatic test_manual_duty();
    apb_write(A_CTRL, 32'h3);
    for (int i = 0; i < 40; i++) begin
      goto_access_at(32 * $urandom_range(15) + (i % 2 == 0 ? 31 : $urandom_range(31)));
      apb_write(A_MANUAL_DUTY, $urandom);
    end
  endtask

  task automatic test_irq();
    logic [31:0] data;
    apb_write(A_IRQ_EN, 32'h02);
    ref_evt.ramp_done = 1;
    step();
    ref_evt.ramp_done = 0;
    if (irq !== 1'b0) fail("irq_o rose one cycle after the event");
    step();
    if (irq !== 1'b1) fail("irq_o not high two cycles after the event");
    apb_write(A_IRQ_EN, 32'h00);
    step();
    if (irq !== 1'b0) fail("irq_o stayed high with the bit disabled");
    apb_read(A_IRQ_STS, data);
    if (data !== 32'h2) fail($sformatf("IRQ_STS %h after one ramp event", data));
    apb_write(A_IRQ_STS, 32'hFF);
    random_events = 1;
    event_percent = 3;
    for (int i = 0; i < 300; i++) begin
      case ($urandom_range(3))
        0: apb_write(A_IRQ_EN, $urandom);
        1: apb_write(A_IRQ_STS, $urandom);
        2: apb_read(A_IRQ_STS, data);
        default: step($urandom_range(5));
      endcase
    end
    random_events = 0;
  endtask

  task automatic test_w1c_meets_event();
    logic [31:0] data;
    apb_write(A_IRQ_EN, 32'hFF);
    for (int bit_index = 1; bit_index < 8; bit_index++) begin
      if (bit_index == 3) continue;
      // Raise the event once, then clear it while it fires again.
      pulse_irq_event(bit_index);
      step();
      fork
        apb_write(A_IRQ_STS, 32'h1 << bit_index);
        begin
          step();
          pulse_irq_event(bit_index);
        end
      join
      apb_read(A_IRQ_STS, data);
      if (data[bit_index] !== 1'b1) fail($sformatf("event %0d lost to its clear", bit_index));
      apb_write(A_IRQ_STS, 32'h1 << bit_index);
      apb_read(A_IRQ_STS, data);
      if (data[bit_index] !== 1'b0) fail($sformatf("status %0d not cleared", bit_index));
    end
    // The fault event is a rising latch of an enabled source.
    apb_write(A_FAULT_EN, 32'h01);
    prot_sts.fault_latch = 6'b000010;
    step(3);
    apb_read(A_IRQ_STS, data);
    if (data[0] !== 1'b0) fail("disabled fault source raised FAULT");
    prot_sts.fault_latch = 6'b000011;
    step(3);
    apb_read(A_IRQ_STS, data);
    if (data[0] !== 1'b1) fail("enabled fault source did not raise FAULT");
    apb_write(A_IRQ_STS, 32'h1);
    step(3);
    apb_read(A_IRQ_STS, data);
    if (data[0] !== 1'b0) fail("held latch raised FAULT again");
    prot_sts.fault_latch = '0;
  endtask

  task automatic pulse_irq_event(input int bit_index);
    case (bit_index)
      1: ref_evt.ramp_done = 1;
      2: comp_evt.boost_start = 1;
      4: ref_evt.tgt_clamp = 1;
      5: sense_evt.vfull = 1;
      6: sense_evt.vdrop = 1;
      default: mod_evt.limit = 1;
    endcase
    step();
    ref_evt.ramp_done = 0;
    comp_evt.boost_start = 0;
    ref_evt.tgt_clamp = 0;
    sense_evt.vfull = 0;
    sense_evt.vdrop = 0;
    mod_evt.limit = 0;
  endtask

  task automatic test_counters();
    logic [31:0] data;
    logic [31:0] count_before;
    for (int i = 0; i < 5; i++) pulse_count_event(2);
    apb_read(A_CNT0 + 12'd8, count_before);
    if (count_before !== 32'd5) fail($sformatf("CNT_RUNT %0d after 5 events", count_before));
    // Read whose access cycle has an increment.
    fork
      apb_read(A_CNT0 + 12'd8, data);
      begin
        step();
        pulse_count_event(2);
      end
    join
    if (data !== 32'd5) fail($sformatf("read meeting an increment returned %0d", data));
    apb_read(A_CNT0 + 12'd8, data);
    if (data !== 32'd6) fail($sformatf("increment lost, count %0d", data));
    // Clear whose access cycle has an increment.
    fork
      apb_write(A_CNT_CLEAR, 32'h4);
      begin
        step();
        pulse_count_event(2);
      end
    join
    apb_read(A_CNT0 + 12'd8, data);
    if (data !== 32'd1) fail($sformatf("clear meeting an increment left %0d", data));
    apb_read(A_CNT_CLEAR, data);
    if (data !== 32'd0) fail("CNT_CLEAR reads nonzero");
    random_events = 1;
    event_percent = 30;
    for (int i = 0; i < 300; i++) begin
      if ($urandom_range(3) == 0) apb_write(A_CNT_CLEAR, $urandom, 4'($urandom));
      else apb_read(A_CNT0 + 12'(4 * $urandom_range(5)), data);
    end
    random_events = 0;
    clear_unit_inputs();
  endtask

  task automatic pulse_count_event(input int index);
    case (index)
      0: prot_sts.oc_trunc = 1;
      1: comp_evt.boost_start = 1;
      2: mod_evt.runt = 1;
      3: mod_evt.limit = 1;
      4: sense_evt.vdrop = 1;
      default: mod_evt.clip = 1;
    endcase
    step();
    prot_sts.oc_trunc = 0;
    comp_evt.boost_start = 0;
    mod_evt.runt = 0;
    mod_evt.limit = 0;
    sense_evt.vdrop = 0;
    mod_evt.clip = 0;
  endtask

  task automatic test_counter_saturate();
    logic [31:0] data;
    mod_evt.clip = 1;
    step(65540);
    mod_evt.clip = 0;
    apb_read(A_CNT0 + 12'd20, data);
    if (data !== 32'hFFFF) fail($sformatf("CNT_CLIP %h after 65540 events", data));
    apb_write(A_CNT_CLEAR, 32'h20);
    apb_read(A_CNT0 + 12'd20, data);
    if (data !== 32'h0) fail("CNT_CLIP not cleared");
  endtask

  task automatic test_fault_clear();
    apb_write(A_FAULT_STS, 32'h15, 4'b0001);
    // The strobe is checked by the model in the cycle after the access.
    apb_write(A_FAULT_STS, 32'h3F, 4'b0000);
    for (int i = 0; i < 50; i++) apb_write(A_FAULT_STS, $urandom, 4'($urandom));
  endtask

  // Reset arrives at a random point of a random transfer.
  task automatic test_reset_mid_traffic();
    longint unsigned access_cycle;
    random_events = 1;
    event_percent = 10;
    for (int round = 0; round < 6; round++) begin
      apb_write(A_PHASES, 32'h2);
      apb_write(A_KP1, $urandom);
      apb_write(A_OVUV, $urandom);
      apply_at($urandom_range(400), access_cycle);
      fork
        begin
          random_traffic(20);
        end
        begin
          step($urandom_range(1, 60));
          // Constant delays only, because the coverage build needs them.
          case ($urandom_range(3))
            0: #1;
            1: #2;
            2: #4;
            default: #7;
          endcase
          rst_raw_n = 0;
          step($urandom_range(1, 4));
          rst_raw_n = 1;
          // No transfer completes in the first cycle after reset.
          @(posedge rst_n);
          step();
          if (mod_cfg.nph !== 3'd4 || prot_cfg.ov_thr !== 12'd3600 || comp_cfg.kp !== 16'h0) begin
            fail("configuration not at reset values after a reset in mid-traffic");
          end
        end
      join
      step(2);
    end
    random_events = 0;
  endtask

  task automatic test_first_access();
    logic [31:0] data;
    bit error;
    int waits;
    // Setup in the first cycle after reset.
    rst_raw_n = 0;
    step(2);
    rst_raw_n = 1;
    @(posedge rst_n);
    step();
    apb_xfer(1, A_VADC_CENTER, 32'h123, 4'hF, data, error, waits);
    if (waits != 0 || error) fail($sformatf("first write after reset: %0d waits, err %b", waits, error));
    apb_read(A_VADC_CENTER, data);
    if (data !== 32'h123) fail("first write after reset lost");
    // An access phase already under way when reset ends.
    rst_raw_n = 0;
    step();
    psel = 1;
    pwrite = 0;
    paddr = A_VADC_CENTER;
    step();
    penable = 1;
    rst_raw_n = 1;
    @(posedge rst_n);
    step();
    if (pready !== 1'b0) fail("pready_o high in the first cycle after reset");
    step();
    if (pready !== 1'b1) fail("pready_o low in the second cycle after reset");
    if (prdata !== 32'h0BB8) fail($sformatf("read across reset returned %h", prdata));
    step();
    apb_idle();
    // Back-to-back transfers right after reset.
    rst_raw_n = 0;
    step(2);
    rst_raw_n = 1;
    @(posedge rst_n);
    step();
    apb_xfer(1, A_BOOST_CFG, 32'h77, 4'hF, data, error, waits);
    apb_xfer(0, A_BOOST_CFG, 32'h0, 4'h0, data, error, waits);
    if (data !== 32'h77 || waits != 0) fail("back-to-back read after reset");
  endtask

  task automatic random_traffic(input int transfers);
    logic [31:0] data;
    bit error;
    int waits;
    logic [11:0] a;
    for (int i = 0; i < transfers; i++) begin
      case ($urandom_range(9))
        0: a = 12'($urandom);
        1: a = A_APPLY;
        2: a = A_PHASES + 12'(4 * $urandom_range(4));
        3: a = A_KP0 + 12'(16 * $urandom_range(1)) + 12'(4 * $urandom_range(3));
        4: a = A_IRQ_STS + 12'(4 * $urandom_range(1));
        5: a = A_CNT0 + 12'(4 * $urandom_range(5));
        6: a = A_CNT_CLEAR;
        default: a = 12'(4 * $urandom_range(0, 1023));
      endcase
      if (a == A_PHASES && $urandom_range(1) == 0) a = A_APPLY;
      apb_xfer(1'($urandom), a, $urandom, 4'($urandom), data, error, waits);
      if ($urandom_range(3) == 0) step($urandom_range(40));
    end
  endtask

  task automatic test_random();
    int transfers;
    if (!$value$plusargs("transfers=%d", transfers)) transfers = 3000;
    random_events = 1;
    event_percent = 5;
    random_traffic(transfers);
    random_events = 0;
    if (copies_seen == 0 || refused_seen == 0) fail("random run made no copy or no refused transfer");
  endtask

  // WATCHDOG
  int max_cycles;
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    repeat (max_cycles) @(posedge clk);
    fail("watchdog expired");
    $display("TB_RESULT: FAIL %0d errors", errors);
    $finish;
  end

  // MAIN
  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    random_events = 0;
    event_percent = 0;
    copies_seen = 0;
    refused_seen = 0;
    last_copy_cycle = 0;
    clear_unit_inputs();
    apb_idle();
    paddr = '0;
    pwdata = '0;
    pprot = '0;
    // From a random start state the reset reaches a flop at its first clock
    // edge at the latest, so checks begin after that edge. The reset starts
    // high for a moment, so its fall resets the synchronizer at once.
    rst_raw_n = 1;
    #1 rst_raw_n = 0;
    @(posedge clk);
    model_started = 1;
    step(4);
    rst_raw_n = 1;
    wait (rst_n === 1'b1);
    step();

    case (test)
      "reset_values": test_reset_values();
      "access_types": test_access_types();
      "byte_lanes": test_byte_lanes();
      "unmapped": test_unmapped();
      "bank_swap": test_bank_swap();
      "dfilt": test_dfilt();
      "shadow_apply": test_shadow_apply();
      "apply_late": test_apply_late();
      "write_meets_copy": test_write_meets_copy();
      "one_phase": test_one_phase();
      "manual_duty": test_manual_duty();
      "irq": test_irq();
      "w1c_meets_event": test_w1c_meets_event();
      "counters": test_counters();
      "counter_saturate": test_counter_saturate();
      "fault_clear": test_fault_clear();
      "reset_mid_traffic": test_reset_mid_traffic();
      "first_access": test_first_access();
      "random": test_random();
      default: fail({"unknown test ", test});
    endcase
    step(4);

    if (errors == 0) $display("TB_RESULT: PASS");
    else $display("TB_RESULT: FAIL %0d errors", errors);
    $finish;
  end

endmodule
