// APB4 register file of Harmattan-DPC: configuration, shadows, telemetry and interrupt.
module hm_dpc_regs
  import hm_dpc_pkg::*;
  import hm_dpc_reg_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  reg_addr_t                    paddr_i,
    input  logic           [       31:0] pwdata_i,
    input  logic           [        3:0] pstrb_i,
    input  logic           [        2:0] pprot_i,
    output logic           [       31:0] prdata_o,
    output logic                         pready_o,
    output logic                         pslverr_o,
    input  logic                         block_start_i,
    output sense_cfg_t                   sense_cfg_o,
    output droop_cfg_t                   droop_cfg_o,
    output grant_cfg_t                   grant_cfg_o,
    output energy_cfg_t                  energy_cfg_o,
    output limit_cfg_t                   limit_cfg_o,
    output pstate_cfg_t                  pstate_cfg_o,
    input  sense_status_t                sense_status_i,
    input  droop_status_t                droop_status_i,
    input  grant_status_t                grant_status_i,
    input  energy_status_t               energy_status_i,
    input  limit_status_t                limit_status_i,
    input  pstate_status_t               pstate_status_i,
    output sensor_mask_t                 sensor_fault_clear_o,
    output sensor_mask_t                 min_hold_clear_o,
    output logic           [NUM_CNT-1:0] counter_clear_o,
    output logic                         pstate_error_clear_o,
    input  logic                         sensor_fault_event_i,
    input  logic                         emergency_event_i,
    input  logic                         warning_event_i,
    input  logic                         fail_safe_event_i,
    input  logic                         pstate_done_event_i,
    input  logic                         pstate_error_event_i,
    output logic                         irq_o
);

  `include "hm_assert.svh"

  // WORD INDICES
  localparam int unsigned W_ID = 0;
  localparam int unsigned W_CTRL = 1;
  localparam int unsigned W_APPLY = 2;
  localparam int unsigned W_STATUS = 3;
  localparam int unsigned W_IRQ_STS = 4;
  localparam int unsigned W_IRQ_EN = 5;
  localparam int unsigned W_CNT_CLEAR = 6;
  localparam int unsigned W_SENSE_RANGE = 7;
  localparam int unsigned W_SENSE_MASK = 8;
  localparam int unsigned W_SENSOR_FAULT = 9;
  localparam int unsigned W_DROOP_THRESH = 10;
  localparam int unsigned W_DROOP_TIME = 11;
  localparam int unsigned W_DROOP_CAP = 12;
  localparam int unsigned W_SENSOR_OFFSET = 13;  // 4 words
  localparam int unsigned W_ENGINE_EN = W_SENSOR_OFFSET + NUM_SENSOR_WORDS;
  localparam int unsigned W_RAMP = W_ENGINE_EN + 1;
  localparam int unsigned W_RAMP_FALL = W_ENGINE_EN + 2;
  localparam int unsigned W_WEIGHT = W_ENGINE_EN + 3;
  localparam int unsigned W_STATIC = W_ENGINE_EN + 4;
  localparam int unsigned W_SHIFT = W_ENGINE_EN + 5;
  localparam int unsigned W_LIMIT = W_ENGINE_EN + 6;  // 3 words
  localparam int unsigned W_PI = W_LIMIT + NUM_WINDOWS;  // 3 words
  localparam int unsigned W_BUDGET_MAX = W_PI + NUM_WINDOWS;
  localparam int unsigned W_MARGIN = W_BUDGET_MAX + 1;
  localparam int unsigned W_PSTATE_CTRL = W_BUDGET_MAX + 2;
  localparam int unsigned W_PSTATE_POLICY = W_BUDGET_MAX + 3;
  localparam int unsigned W_PSTATE_TIMEOUT = W_BUDGET_MAX + 4;
  localparam int unsigned W_PSTATE_TABLE = W_BUDGET_MAX + 5;  // 8 words
  localparam int unsigned W_MIN_CODE = W_PSTATE_TABLE + NUM_PSTATES;
  localparam int unsigned W_MIN_HOLD = W_MIN_CODE + 1;  // 4 words
  localparam int unsigned W_AVERAGE = W_MIN_HOLD + NUM_SENSOR_WORDS;  // 3 words
  localparam int unsigned W_BLOCK_ENERGY = W_AVERAGE + NUM_WINDOWS;
  localparam int unsigned W_BUDGET = W_BLOCK_ENERGY + 1;
  localparam int unsigned W_RAMP_CAP = W_BLOCK_ENERGY + 2;
  localparam int unsigned W_PI_OUT01 = W_BLOCK_ENERGY + 3;
  localparam int unsigned W_PI_OUT2 = W_BLOCK_ENERGY + 4;
  localparam int unsigned W_THROTTLE = W_BLOCK_ENERGY + 5;
  localparam int unsigned W_PSTATE = W_BLOCK_ENERGY + 6;
  localparam int unsigned W_POWER_BUDGET = W_BLOCK_ENERGY + 7;
  localparam int unsigned W_CNT = W_BLOCK_ENERGY + 8;  // 7 words
  localparam int unsigned NUM_WORDS = W_CNT + NUM_CNT;

  typedef logic [NUM_WORDS-1:0] word_sel_t;
  typedef logic [NUM_WORDS-1:0][31:0] word_array_t;
  typedef logic [ADDR_BITS-3:0] word_addr_t;

  // ADDRESS TABLE
  function automatic reg_addr_t word_byte_addr(int unsigned w);
    reg_addr_t addr;
    if (w >= W_CNT) begin
      addr = ADDR_CNT0 + reg_addr_t'(4 * (w - W_CNT));
    end else if (w >= W_AVERAGE && w < W_AVERAGE + NUM_WINDOWS) begin
      addr = ADDR_AVERAGE0 + reg_addr_t'(4 * (w - W_AVERAGE));
    end else if (w >= W_MIN_HOLD && w < W_MIN_HOLD + NUM_SENSOR_WORDS) begin
      addr = ADDR_MIN_HOLD0 + reg_addr_t'(4 * (w - W_MIN_HOLD));
    end else if (w >= W_PSTATE_TABLE && w < W_PSTATE_TABLE + NUM_PSTATES) begin
      addr = ADDR_PSTATE_TABLE0 + reg_addr_t'(4 * (w - W_PSTATE_TABLE));
    end else if (w >= W_PI && w < W_PI + NUM_WINDOWS) begin
      addr = ADDR_PI0 + reg_addr_t'(4 * (w - W_PI));
    end else if (w >= W_LIMIT && w < W_LIMIT + NUM_WINDOWS) begin
      addr = ADDR_LIMIT0 + reg_addr_t'(4 * (w - W_LIMIT));
    end else if (w >= W_SENSOR_OFFSET && w < W_SENSOR_OFFSET + NUM_SENSOR_WORDS) begin
      addr = ADDR_SENSOR_OFFSET0 + reg_addr_t'(4 * (w - W_SENSOR_OFFSET));
    end else begin
      case (w)
        W_ID: addr = ADDR_ID;
        W_CTRL: addr = ADDR_CTRL;
        W_APPLY: addr = ADDR_APPLY;
        W_STATUS: addr = ADDR_STATUS;
        W_IRQ_STS: addr = ADDR_IRQ_STS;
        W_IRQ_EN: addr = ADDR_IRQ_EN;
        W_CNT_CLEAR: addr = ADDR_CNT_CLEAR;
        W_SENSE_RANGE: addr = ADDR_SENSE_RANGE;
        W_SENSE_MASK: addr = ADDR_SENSE_MASK;
        W_SENSOR_FAULT: addr = ADDR_SENSOR_FAULT;
        W_DROOP_THRESH: addr = ADDR_DROOP_THRESH;
        W_DROOP_TIME: addr = ADDR_DROOP_TIME;
        W_DROOP_CAP: addr = ADDR_DROOP_CAP;
        W_ENGINE_EN: addr = ADDR_ENGINE_EN;
        W_RAMP: addr = ADDR_RAMP;
        W_RAMP_FALL: addr = ADDR_RAMP_FALL;
        W_WEIGHT: addr = ADDR_WEIGHT;
        W_STATIC: addr = ADDR_STATIC;
        W_SHIFT: addr = ADDR_SHIFT;
        W_BUDGET_MAX: addr = ADDR_BUDGET_MAX;
        W_MARGIN: addr = ADDR_MARGIN;
        W_PSTATE_CTRL: addr = ADDR_PSTATE_CTRL;
        W_PSTATE_POLICY: addr = ADDR_PSTATE_POLICY;
        W_PSTATE_TIMEOUT: addr = ADDR_PSTATE_TIMEOUT;
        W_MIN_CODE: addr = ADDR_MIN_CODE;
        W_BLOCK_ENERGY: addr = ADDR_BLOCK_ENERGY;
        W_BUDGET: addr = ADDR_BUDGET;
        W_RAMP_CAP: addr = ADDR_RAMP_CAP;
        W_PI_OUT01: addr = ADDR_PI_OUT01;
        W_PI_OUT2: addr = ADDR_PI_OUT2;
        W_THROTTLE: addr = ADDR_THROTTLE;
        W_PSTATE: addr = ADDR_PSTATE;
        default: addr = ADDR_POWER_BUDGET;
      endcase
    end
    return addr;
  endfunction

  localparam word_sel_t ONE_WORD = word_sel_t'(1);
  localparam word_sel_t READ_ONLY = (ONE_WORD << W_ID) | (ONE_WORD << W_STATUS)
      | (((ONE_WORD << (NUM_WORDS - W_MIN_CODE)) - ONE_WORD) << W_MIN_CODE);

  // BYTE LANES AND FIELDS
  function automatic logic [31:0] lane_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic logic [31:0] field(logic [31:0] value, int unsigned lsb);
    return value << lsb;
  endfunction

  function automatic budget_t budget_at(logic [31:0] word, int unsigned lsb);
    return clamp_budget(BUDGET_FIELD_BITS'(word >> lsb));
  endfunction

  // APB FRONT END
  logic ready_q;
  logic capture;
  logic access;
  word_sel_t decode;
  word_sel_t sel_d, sel_q;
  logic read_d, read_q;
  logic write_d, write_q;
  logic error_d, error_q;
  logic write_ok;
  word_sel_t we;
  logic [31:0] sel_word;
  logic [31:0] merged;
  logic [31:0] set_bits;
  word_array_t words;

  // REGISTERS IN FORCE AT ONCE
  logic droop_en_d, droop_en_q;
  logic limit_en_d, limit_en_q;
  logic pstate_en_d, pstate_en_q;
  code_t valid_low_d, valid_low_q;
  code_t valid_high_d, valid_high_q;
  sensor_mask_t sensor_mask_d, sensor_mask_q;
  code_t emergency_d, emergency_q;
  code_t warning_d, warning_q;
  code_t emergency_release_d, emergency_release_q;
  code_t warning_release_d, warning_release_q;
  hold_t stretch_hold_d, stretch_hold_q;
  hold_t stretch_release_d, stretch_release_q;
  hold_t cap_hold_d, cap_hold_q;
  hold_t cap_release_d, cap_release_q;
  budget_t droop_cap_d, droop_cap_q;
  logic [NUM_SENSORS-1:0][OFFSET_BITS-1:0] offset_d, offset_q;
  engine_mask_t engine_en_d, engine_en_q;
  pstate_t pstate_max_d, pstate_max_q;
  slew_t slew_d, slew_q;

  // SHADOWS, STROBES AND INTERRUPT
  logic shadow_we;
  shadow_t shadow_wdata;
  shadow_t shadow;
  shadow_t applied;
  logic apply_write;
  logic apply_pending;
  logic apply_done;
  sensor_mask_t sensor_fault_clear_d, sensor_fault_clear_q;
  logic [NUM_CNT-1:0] counter_clear_d, counter_clear_q;
  logic pstate_error_clear_d, pstate_error_clear_q;
  logic [NUM_IRQ-1:0] irq_event;
  logic [NUM_IRQ-1:0] irq_clear;
  logic [NUM_IRQ-1:0] irq_sts_d, irq_sts_q;
  logic [NUM_IRQ-1:0] irq_en_d, irq_en_q;
  logic irq_d, irq_q;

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

  assign write_ok = access && write_q && !error_q;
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

    // Control and status
    words[W_ID] = ID_VALUE;
    words[W_CTRL] = field(32'(droop_en_q), CTRL_DROOP_EN_BIT) |
        field(32'(limit_en_q), CTRL_LIMIT_EN_BIT) | field(32'(pstate_en_q), CTRL_PSTATE_EN_BIT);
    words[W_STATUS] = field(32'(apply_pending), STATUS_APPLY_PENDING_BIT) |
        field(32'(sense_status_i.fail_safe), STATUS_FAIL_SAFE_BIT) |
        field(32'(droop_status_i.stretch), STATUS_STRETCH_BIT) |
        field(32'(droop_status_i.cap_active), STATUS_CAP_BIT) |
        field(32'(pstate_status_i.busy), STATUS_PSTATE_BUSY_BIT) |
        field(32'(pstate_status_i.error), STATUS_PSTATE_ERROR_BIT) |
        field(32'(pstate_status_i.entry_done), STATUS_ENTRY_DONE_BIT);
    words[W_IRQ_STS] = 32'(irq_sts_q);
    words[W_IRQ_EN] = 32'(irq_en_q);

    // Sensors and droop
    words[W_SENSE_RANGE] = field(32'(valid_low_q), SENSE_RANGE_LOW_LSB) |
        field(32'(valid_high_q), SENSE_RANGE_HIGH_LSB);
    words[W_SENSE_MASK] = 32'(sensor_mask_q);
    words[W_SENSOR_FAULT] = 32'(sense_status_i.faulty);
    words[W_DROOP_THRESH] = field(32'(emergency_q), THRESH_EMERGENCY_LSB) |
        field(32'(warning_q), THRESH_WARNING_LSB) |
        field(32'(emergency_release_q), THRESH_EMERGENCY_RELEASE_LSB) |
        field(32'(warning_release_q), THRESH_WARNING_RELEASE_LSB);
    words[W_DROOP_TIME] = field(32'(stretch_hold_q), TIME_STRETCH_HOLD_LSB) |
        field(32'(stretch_release_q), TIME_STRETCH_RELEASE_LSB) |
        field(32'(cap_hold_q), TIME_CAP_HOLD_LSB) | field(32'(cap_release_q), TIME_CAP_RELEASE_LSB);
    words[W_DROOP_CAP] = field(32'(droop_cap_q), CAP_LSB);
    for (int unsigned s = 0; s < NUM_SENSORS; s++) begin
      words[W_SENSOR_OFFSET+s/OFFSETS_PER_WORD] |= field(
          32'(offset_q[s]), 8 * (s % OFFSETS_PER_WORD)
      );
      words[W_MIN_HOLD+s/OFFSETS_PER_WORD] |= field(
          32'(sense_status_i.min_hold[s]), 8 * (s % OFFSETS_PER_WORD)
      );
    end

    // Issue grant
    words[W_ENGINE_EN] = 32'(engine_en_q);
    words[W_RAMP] = field(32'(shadow.ramp_step), RAMP_STEP_LSB) |
        field(32'(shadow.headroom), RAMP_HEADROOM_LSB);
    words[W_RAMP_FALL] = field(32'(shadow.ramp_fall), RAMP_FALL_LSB);

    // Energy and power limit
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      words[W_WEIGHT] |= field(32'(shadow.weight[c]), WEIGHT_LSB + WEIGHT_BITS * c);
    end
    words[W_STATIC] = field(32'(shadow.static_energy), STATIC_LSB);
    for (int unsigned w = 0; w < NUM_WINDOWS; w++) begin
      words[W_SHIFT] |= field(32'(shadow.shift[w]), shift_lsb(w));
      words[W_LIMIT+w] = field(32'(shadow.limit[w]), LIMIT_LSB);
      words[W_PI+w] = field(32'(shadow.kp[w]), PI_KP_LSB) | field(32'(shadow.ki[w]), PI_KI_LSB);
      words[W_AVERAGE+w] = 32'(energy_status_i.average[w]);
    end
    words[W_BUDGET_MAX] = field(32'(shadow.budget_max), BUDGET_MAX_LSB);
    words[W_MARGIN] = field(32'(shadow.windup_margin), MARGIN_WINDUP_LSB) |
        field(32'(shadow.up_margin), MARGIN_UP_LSB);

    // P-state
    words[W_PSTATE_CTRL] = field(32'(pstate_max_q), PSTATE_MAX_LSB) |
        field(32'(slew_q), PSTATE_SLEW_LSB);
    words[W_PSTATE_POLICY] = field(32'(shadow.down_blocks), POLICY_DOWN_LSB) |
        field(32'(shadow.up_blocks), POLICY_UP_LSB) |
        field(32'(shadow.settle_per_code), POLICY_SETTLE_LSB);
    words[W_PSTATE_TIMEOUT] = field(32'(shadow.ready_timeout), TIMEOUT_READY_LSB) |
        field(32'(shadow.lock_timeout), TIMEOUT_LOCK_LSB);
    for (int unsigned p = 0; p < NUM_PSTATES; p++) begin
      words[W_PSTATE_TABLE+p] = field(32'(shadow.table_entry[p].vcode), ENTRY_VCODE_LSB) |
          field(32'(shadow.table_entry[p].ratio), ENTRY_RATIO_LSB) |
          field(32'(shadow.table_entry[p].scale), ENTRY_SCALE_LSB);
    end

    // Telemetry
    words[W_MIN_CODE] = field(32'(sense_status_i.min_code), MIN_CODE_LSB) |
        field(32'(sense_status_i.min_valid), MIN_CODE_VALID_BIT);
    words[W_BLOCK_ENERGY] = 32'(energy_status_i.block_energy);
    words[W_BUDGET] = field(32'(grant_status_i.budget), BUDGET_LSB) |
        field(32'(grant_status_i.allowance), BUDGET_ALLOWANCE_LSB);
    words[W_RAMP_CAP] = 32'(grant_status_i.ramp_cap);
    words[W_PI_OUT01] = field(32'(limit_status_i.output_budget[WIN_FAST]), PI_OUT_FAST_LSB) |
        field(32'(limit_status_i.output_budget[WIN_MEDIUM]), PI_OUT_MEDIUM_LSB);
    words[W_PI_OUT2] = field(32'(limit_status_i.output_budget[WIN_SLOW]), PI_OUT_SLOW_LSB);
    words[W_THROTTLE] = field(32'(limit_status_i.throttle_level), THROTTLE_LEVEL_LSB) |
        field(32'(limit_status_i.selected), THROTTLE_SELECTED_LSB) |
        field(32'(limit_status_i.requested), THROTTLE_REQUESTED_LSB);
    words[W_PSTATE] = field(32'(pstate_status_i.in_force), PSTATE_IN_FORCE_LSB) |
        field(32'(pstate_status_i.target), PSTATE_TARGET_LSB) |
        field(32'(pstate_status_i.busy), PSTATE_BUSY_BIT) |
        field(32'(pstate_status_i.error), PSTATE_ERROR_BIT) |
        field(32'(pstate_status_i.entry_done), PSTATE_ENTRY_DONE_BIT) |
        field(32'(pstate_status_i.scale), PSTATE_SCALE_LSB);
    words[W_POWER_BUDGET] = 32'(limit_status_i.power_budget);

    // Counters
    words[W_CNT+int'(CNT_EMERGENCY)] = 32'(droop_status_i.emergency_count);
    words[W_CNT+int'(CNT_WARNING)] = 32'(droop_status_i.warning_count);
    words[W_CNT+int'(CNT_FAIL_SAFE)] = 32'(droop_status_i.fail_safe_count);
    words[W_CNT+int'(CNT_STRETCH)] = droop_status_i.stretch_cycles;
    words[W_CNT+int'(CNT_PSTATE_UP)] = 32'(pstate_status_i.up_count);
    words[W_CNT+int'(CNT_PSTATE_DOWN)] = 32'(pstate_status_i.down_count);
    words[W_CNT+int'(CNT_TIMEOUT)] = 32'(pstate_status_i.timeout_count);
  end

  // WRITES IN FORCE AT ONCE
  always_comb begin
    droop_en_d = droop_en_q;
    limit_en_d = limit_en_q;
    pstate_en_d = pstate_en_q;
    valid_low_d = valid_low_q;
    valid_high_d = valid_high_q;
    sensor_mask_d = sensor_mask_q;
    emergency_d = emergency_q;
    warning_d = warning_q;
    emergency_release_d = emergency_release_q;
    warning_release_d = warning_release_q;
    stretch_hold_d = stretch_hold_q;
    stretch_release_d = stretch_release_q;
    cap_hold_d = cap_hold_q;
    cap_release_d = cap_release_q;
    droop_cap_d = droop_cap_q;
    offset_d = offset_q;
    engine_en_d = engine_en_q;
    pstate_max_d = pstate_max_q;
    slew_d = slew_q;
    irq_en_d = irq_en_q;

    if (we[W_CTRL]) begin
      droop_en_d  = merged[CTRL_DROOP_EN_BIT];
      limit_en_d  = merged[CTRL_LIMIT_EN_BIT];
      pstate_en_d = merged[CTRL_PSTATE_EN_BIT];
    end
    if (we[W_IRQ_EN]) begin
      irq_en_d = NUM_IRQ'(merged);
    end
    if (we[W_SENSE_RANGE]) begin
      valid_low_d  = code_t'(merged >> SENSE_RANGE_LOW_LSB);
      valid_high_d = code_t'(merged >> SENSE_RANGE_HIGH_LSB);
    end
    if (we[W_SENSE_MASK]) begin
      sensor_mask_d = sensor_mask_t'(merged);
    end
    if (we[W_DROOP_THRESH]) begin
      emergency_d = code_t'(merged >> THRESH_EMERGENCY_LSB);
      warning_d = code_t'(merged >> THRESH_WARNING_LSB);
      emergency_release_d = code_t'(merged >> THRESH_EMERGENCY_RELEASE_LSB);
      warning_release_d = code_t'(merged >> THRESH_WARNING_RELEASE_LSB);
    end
    if (we[W_DROOP_TIME]) begin
      stretch_hold_d = hold_t'(merged >> TIME_STRETCH_HOLD_LSB);
      stretch_release_d = hold_t'(merged >> TIME_STRETCH_RELEASE_LSB);
      cap_hold_d = hold_t'(merged >> TIME_CAP_HOLD_LSB);
      cap_release_d = hold_t'(merged >> TIME_CAP_RELEASE_LSB);
    end
    if (we[W_DROOP_CAP]) begin
      droop_cap_d = budget_at(merged, CAP_LSB);
    end
    for (int unsigned s = 0; s < NUM_SENSORS; s++) begin
      if (we[W_SENSOR_OFFSET+s/OFFSETS_PER_WORD]) begin
        offset_d[s] = OFFSET_BITS'(merged >> (8 * (s % OFFSETS_PER_WORD)));
      end
    end
    if (we[W_ENGINE_EN]) begin
      engine_en_d = engine_mask_t'(merged);
    end
    if (we[W_PSTATE_CTRL]) begin
      pstate_max_d = pstate_t'(merged >> PSTATE_MAX_LSB);
      slew_d = slew_t'(merged >> PSTATE_SLEW_LSB);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      droop_en_q          <= CTRL_RESET[CTRL_DROOP_EN_BIT];
      limit_en_q          <= CTRL_RESET[CTRL_LIMIT_EN_BIT];
      pstate_en_q         <= CTRL_RESET[CTRL_PSTATE_EN_BIT];
      valid_low_q         <= VALID_LOW_RESET;
      valid_high_q        <= VALID_HIGH_RESET;
      sensor_mask_q       <= '0;
      emergency_q         <= '0;
      warning_q           <= '0;
      emergency_release_q <= '0;
      warning_release_q   <= '0;
      stretch_hold_q      <= DROOP_TIME_RESET;
      stretch_release_q   <= DROOP_TIME_RESET;
      cap_hold_q          <= DROOP_TIME_RESET;
      cap_release_q       <= DROOP_TIME_RESET;
      droop_cap_q         <= clamp_budget(DROOP_CAP_RESET);
      offset_q            <= '0;
      engine_en_q         <= '1;
      pstate_max_q        <= '0;
      slew_q              <= '0;
      irq_en_q            <= '0;
    end else begin
      droop_en_q          <= droop_en_d;
      limit_en_q          <= limit_en_d;
      pstate_en_q         <= pstate_en_d;
      valid_low_q         <= valid_low_d;
      valid_high_q        <= valid_high_d;
      sensor_mask_q       <= sensor_mask_d;
      emergency_q         <= emergency_d;
      warning_q           <= warning_d;
      emergency_release_q <= emergency_release_d;
      warning_release_q   <= warning_release_d;
      stretch_hold_q      <= stretch_hold_d;
      stretch_release_q   <= stretch_release_d;
      cap_hold_q          <= cap_hold_d;
      cap_release_q       <= cap_release_d;
      droop_cap_q         <= droop_cap_d;
      offset_q            <= offset_d;
      engine_en_q         <= engine_en_d;
      pstate_max_q        <= pstate_max_d;
      slew_q              <= slew_d;
      irq_en_q            <= irq_en_d;
    end
  end

  // SHADOW WRITES
  // Clamps are applied on the way in, so the shadow reads back clamped.
  always_comb begin
    shadow_wdata = shadow;
    if (we[W_RAMP]) begin
      shadow_wdata.ramp_step = budget_at(merged, RAMP_STEP_LSB);
      shadow_wdata.headroom  = budget_at(merged, RAMP_HEADROOM_LSB);
    end
    if (we[W_RAMP_FALL]) begin
      shadow_wdata.ramp_fall = ramp_fall_t'(merged >> RAMP_FALL_LSB);
    end
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (we[W_WEIGHT]) begin
        shadow_wdata.weight[c] = weight_t'(merged >> (WEIGHT_LSB + WEIGHT_BITS * c));
      end
    end
    if (we[W_STATIC]) begin
      shadow_wdata.static_energy = static_energy_t'(merged >> STATIC_LSB);
    end
    for (int unsigned w = 0; w < NUM_WINDOWS; w++) begin
      if (we[W_SHIFT]) begin
        shadow_wdata.shift[w] = clamp_shift(shift_t'(merged >> (shift_lsb(w))));
      end
      if (we[W_LIMIT+w]) begin
        shadow_wdata.limit[w] = energy_t'(merged >> LIMIT_LSB);
      end
      if (we[W_PI+w]) begin
        shadow_wdata.kp[w] = gain_t'(merged >> PI_KP_LSB);
        shadow_wdata.ki[w] = gain_t'(merged >> PI_KI_LSB);
      end
    end
    if (we[W_BUDGET_MAX]) begin
      shadow_wdata.budget_max = budget_at(merged, BUDGET_MAX_LSB);
    end
    if (we[W_MARGIN]) begin
      shadow_wdata.windup_margin = budget_at(merged, MARGIN_WINDUP_LSB);
      shadow_wdata.up_margin = budget_at(merged, MARGIN_UP_LSB);
    end
    if (we[W_PSTATE_POLICY]) begin
      shadow_wdata.down_blocks = dwell_t'(merged >> POLICY_DOWN_LSB);
      shadow_wdata.up_blocks = dwell_t'(merged >> POLICY_UP_LSB);
      shadow_wdata.settle_per_code = settle_t'(merged >> POLICY_SETTLE_LSB);
    end
    if (we[W_PSTATE_TIMEOUT]) begin
      shadow_wdata.ready_timeout = timeout_t'(merged >> TIMEOUT_READY_LSB);
      shadow_wdata.lock_timeout  = timeout_t'(merged >> TIMEOUT_LOCK_LSB);
    end
    for (int unsigned p = 0; p < NUM_PSTATES; p++) begin
      if (we[W_PSTATE_TABLE+p]) begin
        shadow_wdata.table_entry[p].vcode = vcode_t'(merged >> ENTRY_VCODE_LSB);
        shadow_wdata.table_entry[p].ratio = ratio_t'(merged >> ENTRY_RATIO_LSB);
        shadow_wdata.table_entry[p].scale = scale_t'(merged >> ENTRY_SCALE_LSB);
      end
    end
  end

  assign shadow_we = we[W_RAMP] || we[W_RAMP_FALL] || we[W_WEIGHT] || we[W_STATIC]
      || we[W_SHIFT] || |we[W_LIMIT+:NUM_WINDOWS] || |we[W_PI+:NUM_WINDOWS] || we[W_BUDGET_MAX]
      || we[W_MARGIN] || we[W_PSTATE_POLICY] || we[W_PSTATE_TIMEOUT]
      || |we[W_PSTATE_TABLE+:NUM_PSTATES];
  assign apply_write = we[W_APPLY] && set_bits[APPLY_BIT];

  hm_dpc_regs_shadow u_shadow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .block_start_i  (block_start_i),
      .shadow_we_i    (shadow_we),
      .shadow_wdata_i (shadow_wdata),
      .apply_i        (apply_write),
      .shadow_o       (shadow),
      .applied_o      (applied),
      .apply_pending_o(apply_pending),
      .apply_done_o   (apply_done)
  );

  // CLEAR STROBES
  // Write strobes are registered, so a unit sees them in the cycle after the
  // access cycle. The minimum-hold clear comes in the access cycle of the
  // read, so that the hold restarts from the sample that the read missed.
  always_comb begin
    sensor_fault_clear_d = we[W_SENSOR_FAULT] ? sensor_mask_t'(set_bits) : '0;
    counter_clear_d = we[W_CNT_CLEAR] ? NUM_CNT'(set_bits) : '0;
    pstate_error_clear_d = we[W_PSTATE_CTRL] && set_bits[PSTATE_ERROR_CLEAR_BIT];
    for (int unsigned s = 0; s < NUM_SENSORS; s++) begin
      min_hold_clear_o[s] = access && read_q && sel_q[W_MIN_HOLD+s/OFFSETS_PER_WORD];
    end
  end

  // INTERRUPT
  // The event is ORed in after the clear, so an event meeting its clear wins.
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_EMERGENCY] = emergency_event_i;
    irq_event[IRQ_WARNING] = warning_event_i;
    irq_event[IRQ_FAIL_SAFE] = fail_safe_event_i;
    irq_event[IRQ_SENSOR_FAULT] = sensor_fault_event_i;
    irq_event[IRQ_PSTATE_DONE] = pstate_done_event_i;
    irq_event[IRQ_PSTATE_ERROR] = pstate_error_event_i;
    irq_event[IRQ_APPLY_DONE] = apply_done;
  end

  assign irq_clear = we[W_IRQ_STS] ? NUM_IRQ'(set_bits) : '0;
  assign irq_sts_d = (irq_sts_q & ~irq_clear) | irq_event;
  assign irq_d     = |(irq_sts_q & irq_en_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sensor_fault_clear_q <= '0;
      counter_clear_q      <= '0;
      pstate_error_clear_q <= 1'b0;
      irq_sts_q            <= '0;
      irq_q                <= 1'b0;
    end else begin
      sensor_fault_clear_q <= sensor_fault_clear_d;
      counter_clear_q      <= counter_clear_d;
      pstate_error_clear_q <= pstate_error_clear_d;
      irq_sts_q            <= irq_sts_d;
      irq_q                <= irq_d;
    end
  end

  // APB OUTPUTS
  assign pready_o = ready_q;
  assign prdata_o = read_q ? sel_word : 32'd0;
  assign pslverr_o = error_q;

  // CONFIGURATION OUTPUTS
  assign sensor_fault_clear_o = sensor_fault_clear_q;
  assign counter_clear_o = counter_clear_q;
  assign pstate_error_clear_o = pstate_error_clear_q;
  assign irq_o = irq_q;

  always_comb begin
    sense_cfg_o.offset = offset_q;
    sense_cfg_o.mask = sensor_mask_q;
    sense_cfg_o.valid_low = valid_low_q;
    sense_cfg_o.valid_high = valid_high_q;

    droop_cfg_o.enable = droop_en_q;
    droop_cfg_o.emergency = emergency_q;
    droop_cfg_o.warning = warning_q;
    droop_cfg_o.emergency_release = emergency_release_q;
    droop_cfg_o.warning_release = warning_release_q;
    droop_cfg_o.stretch_hold = stretch_hold_q;
    droop_cfg_o.stretch_release = stretch_release_q;
    droop_cfg_o.cap_hold = cap_hold_q;
    droop_cfg_o.cap_release = cap_release_q;
    droop_cfg_o.cap = droop_cap_q;

    grant_cfg_o.enable = engine_en_q;
    grant_cfg_o.ramp_step = applied.ramp_step;
    grant_cfg_o.headroom = applied.headroom;
    grant_cfg_o.ramp_fall = applied.ramp_fall;

    energy_cfg_o.weight = applied.weight;
    energy_cfg_o.static_energy = applied.static_energy;
    energy_cfg_o.shift = applied.shift;

    limit_cfg_o.enable = limit_en_q;
    limit_cfg_o.limit = applied.limit;
    limit_cfg_o.kp = applied.kp;
    limit_cfg_o.ki = applied.ki;
    limit_cfg_o.budget_max = applied.budget_max;
    limit_cfg_o.windup_margin = applied.windup_margin;
    limit_cfg_o.up_margin = applied.up_margin;

    pstate_cfg_o.enable = pstate_en_q;
    pstate_cfg_o.max_entry = pstate_max_q;
    pstate_cfg_o.slew = slew_q;
    pstate_cfg_o.settle_per_code = applied.settle_per_code;
    pstate_cfg_o.ready_timeout = applied.ready_timeout;
    pstate_cfg_o.lock_timeout = applied.lock_timeout;
    pstate_cfg_o.down_blocks = applied.down_blocks;
    pstate_cfg_o.up_blocks = applied.up_blocks;
    pstate_cfg_o.table_entry = applied.table_entry;
  end

  // PPROT is ignored.
  logic unused_inputs;
  assign unused_inputs = ^pprot_i;

  // ASSERTIONS
  `HM_ASSERT(select_one_hot, $onehot0(sel_q))
  `HM_ASSERT(pready_high_out_of_reset, $past(rst_ni) |-> pready_o)
  `HM_ASSERT(pslverr_only_in_access, pslverr_o |-> psel_i && penable_i)
  `HM_ASSERT(prdata_only_in_read, (prdata_o != '0) |-> psel_i && penable_i && !pwrite_i)
  `HM_ASSERT_NEXT(apb_setup_then_access, psel_i && !penable_i, psel_i && penable_i)
  `HM_ASSERT(apb_access_stable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i))
  `HM_ASSERT(refused_write_changes_nothing, access && error_q |-> we == '0)
  `HM_ASSERT(min_hold_clear_only_on_read, (min_hold_clear_o != '0) |-> access && read_q)
  `HM_ASSERT(counter_clear_after_write, (counter_clear_q != '0) |-> $past(we[W_CNT_CLEAR]))
  `HM_ASSERT(fault_clear_after_write, (sensor_fault_clear_q != '0) |-> $past(we[W_SENSOR_FAULT]))
  `HM_ASSERT(error_clear_after_write, pstate_error_clear_q |-> $past(we[W_PSTATE_CTRL]))
  `HM_ASSERT_NEXT(event_sets_status, |irq_event, &(irq_sts_q | ~$past(irq_event)))
  `HM_ASSERT_NEXT(irq_follows_enabled_status, 1'b1, irq_o == $past(|(irq_sts_q & irq_en_q)))
  `HM_ASSERT_NEXT(status_sticky, 1'b1, ($past(irq_sts_q) & ~$past(irq_clear) & ~irq_sts_q) == '0)

  `HM_COVER(refused_read_only_write, access && write_q && error_q && sel_q != '0)
  `HM_COVER(unmapped_access, access && error_q && sel_q == '0)
  `HM_COVER(back_to_back, access && $past(access, 2))
  `HM_COVER(clear_meets_irq_event, |(irq_clear & irq_event))
  `HM_COVER(min_hold_read, min_hold_clear_o != '0)

endmodule
