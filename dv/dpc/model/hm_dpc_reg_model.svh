// Register file of the reference model: APB slave, shadows and apply, interrupt, clear strobes.
class hm_dpc_reg_model;

  // WRITABLE REGISTERS, AS READ BACK
  bit [31:0] ctrl;
  bit [31:0] irq_en;
  bit [31:0] sense_range;
  bit [31:0] sense_mask;
  bit [31:0] droop_thresh;
  bit [31:0] droop_time;
  bit [31:0] droop_cap;
  bit [31:0] sensor_offset[NUM_SENSOR_WORDS];
  bit [31:0] engine_en;
  bit [31:0] pstate_ctrl;

  // Shadows, indexed by word address, and the set in force
  bit [31:0] shadow[int unsigned];
  bit [31:0] in_force[int unsigned];

  // STATE
  bit [NUM_IRQ-1:0] irq_sts;
  bit               irq_q;
  bit               apply_pending;
  bit               ready_q;  // pready_o
  bit               setup_q;  // a setup cycle was decoded at the last edge
  int unsigned      setup_addr_q;
  bit               setup_error_q;
  bit [NUM_CNT-1:0] counter_clear_q;
  bit [NUM_SENSORS-1:0] fault_clear_q;
  bit               pstate_error_clear_q;

  function new();
    reset();
  endfunction

  // RESET VALUES
  function void reset();
    ctrl = 32'(CTRL_RESET);
    irq_en = '0;
    sense_range = (32'(VALID_HIGH_RESET) << SENSE_RANGE_HIGH_LSB) | 32'(VALID_LOW_RESET);
    sense_mask = '0;
    droop_thresh = '0;
    droop_time = {4{DROOP_TIME_RESET}};
    droop_cap = 32'(DROOP_CAP_RESET);
    foreach (sensor_offset[k]) sensor_offset[k] = '0;
    engine_en = 32'((64'(1) << NUM_ENGINES) - 1);
    pstate_ctrl = '0;
    shadow.delete();
    foreach (SHADOW_ADDRESSES[i]) shadow[SHADOW_ADDRESSES[i]] = shadow_reset(SHADOW_ADDRESSES[i]);
    in_force = shadow;
    irq_sts = '0;
    irq_q = 1'b0;
    apply_pending = 1'b0;
    ready_q = 1'b0;
    setup_q = 1'b0;
    setup_addr_q = 0;
    setup_error_q = 1'b0;
    counter_clear_q = '0;
    fault_clear_q = '0;
    pstate_error_clear_q = 1'b0;
  endfunction

  // MAP
  static function bit [31:0] shadow_reset(int unsigned addr);
    case (addr)
      'h064: return (32'(HEADROOM_RESET) << RAMP_HEADROOM_LSB) | 32'(RAMP_STEP_RESET);
      'h068: return 32'(RAMP_FALL_RESET);
      'h078:
      return (32'(SHIFT_SLOW_RESET) << SHIFT_SLOW_LSB) | (32'(SHIFT_MEDIUM_RESET) << SHIFT_MEDIUM_LSB) |
          32'(SHIFT_FAST_RESET);
      'h080, 'h084, 'h088: return 32'((64'(1) << ENERGY_BITS) - 1);
      'h0A0: return 32'(BUDGET_MAX);
      'h0B4: return (32'(SETTLE_RESET) << POLICY_SETTLE_LSB) | (32'(DWELL_RESET) << POLICY_UP_LSB) | 32'(DWELL_RESET);
      'h0B8: return {TIMEOUT_RESET, TIMEOUT_RESET};
      'h0C0, 'h0C4, 'h0C8, 'h0CC, 'h0D0, 'h0D4, 'h0D8, 'h0DC: return 32'(SCALE_RESET) << ENTRY_SCALE_LSB;
      default: return '0;
    endcase
  endfunction

  static function bit is_shadow(int unsigned addr);
    foreach (SHADOW_ADDRESSES[i]) if (SHADOW_ADDRESSES[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  static function bit is_mapped(int unsigned addr);
    if (addr <= 'h018) return 1'b1;
    if (addr inside {'h020, 'h024, 'h028, 'h030, 'h034, 'h038, 'h060}) return 1'b1;
    if (addr >= 'h040 && addr <= 'h04C) return 1'b1;
    if (is_shadow(addr) || addr == 'h0B0) return 1'b1;
    if (addr >= 'h100 && addr <= 'h110) return 1'b1;
    if (addr >= 'h120 && addr <= 'h148) return 1'b1;
    if (addr >= 'h180 && addr <= 'h198) return 1'b1;
    return 1'b0;
  endfunction

  static function bit is_read_only(int unsigned addr);
    return addr == 'h000 || addr == 'h00C || addr >= 'h100;
  endfunction

  static function bit refused(bit write, int unsigned addr);
    return !is_mapped(addr) || (write && is_read_only(addr));
  endfunction

  // WRITE FORMATTING
  // Writable bits of a register and the clamp of its fields.
  static function bit [31:0] writable(int unsigned addr);
    case (addr)
      'h004: return 32'h7;
      'h014: return 32'h7F;
      'h020: return 32'h7F7F;
      'h024: return 32'((64'(1) << NUM_SENSORS) - 1);
      'h030: return 32'h7F7F7F7F;
      'h034: return 32'hFFFFFFFF;
      'h038: return 32'h3FF;
      'h040, 'h044, 'h048, 'h04C: begin
        bit [31:0] mask;
        mask = '0;
        for (int j = 0; j < 4; j++) if ((addr - 'h040) + j < NUM_SENSORS) mask[8*j+:8] = 8'hFF;
        return mask;
      end
      'h060: return 32'((64'(1) << NUM_ENGINES) - 1);
      'h064: return 32'h03FF03FF;
      'h068: return 32'hFFFF;
      'h070: return 32'hFFFFFFFF;
      'h074: return 32'hFFF;
      'h078: return 32'h001F1F1F;
      'h080, 'h084, 'h088: return 32'((64'(1) << ENERGY_BITS) - 1);
      'h090, 'h094, 'h098: return 32'hFFFFFFFF;
      'h0A0: return 32'h3FF;
      'h0A4: return 32'h03FF03FF;
      'h0B0: return 32'h77;
      'h0B4: return 32'h00FFFFFF;
      'h0B8: return 32'hFFFFFFFF;
      'h0C0, 'h0C4, 'h0C8, 'h0CC, 'h0D0, 'h0D4, 'h0D8, 'h0DC: return 32'h3FFFFFFF;
      default: return '0;
    endcase
  endfunction

  static function bit [31:0] clamp_word(int unsigned addr, bit [31:0] value);
    bit [31:0] v;
    v = value;
    case (addr)
      'h038, 'h0A0: v[9:0] = 10'(clamp_field(v[9:0], BUDGET_MAX));
      'h064, 'h0A4: begin
        v[9:0]   = 10'(clamp_field(v[9:0], BUDGET_MAX));
        v[25:16] = 10'(clamp_field(v[25:16], BUDGET_MAX));
      end
      'h078: for (int w = 0; w < 3; w++) v[8*w+:5] = 5'(clamp_field(v[8*w+:5], SHIFT_MAX));
      default: ;
    endcase
    return v;
  endfunction

  static function bit [31:0] merge(int unsigned addr, bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    bit [31:0] mask;
    mask = strobe_mask(strb) & writable(addr);
    return clamp_word(addr, (old & ~mask) | (data & mask));
  endfunction

  // CONFIGURATION IN FORCE
  function hm_dpc_cfg_t view();
    hm_dpc_cfg_t c;
    bit [31:0] w;
    c.droop_en = ctrl[CTRL_DROOP_EN_BIT];
    c.limit_en = ctrl[CTRL_LIMIT_EN_BIT];
    c.pstate_en = ctrl[CTRL_PSTATE_EN_BIT];
    c.valid_low = sense_range[6:0];
    c.valid_high = sense_range[14:8];
    c.mask = NUM_SENSORS'(sense_mask);
    for (int s = 0; s < NUM_SENSORS; s++) c.offset[s] = int'($signed(sensor_offset[s/4][8*(s%4)+:8]));
    c.emergency = droop_thresh[6:0];
    c.warning = droop_thresh[14:8];
    c.emergency_release = droop_thresh[22:16];
    c.warning_release = droop_thresh[30:24];
    c.stretch_hold = droop_time[7:0];
    c.stretch_release = droop_time[15:8];
    c.cap_hold = droop_time[23:16];
    c.cap_release = droop_time[31:24];
    c.droop_cap = droop_cap[9:0];
    c.engine_en = NUM_ENGINES'(engine_en);
    w = in_force['h064];
    c.ramp_step = w[9:0];
    c.headroom = w[25:16];
    c.ramp_fall = in_force['h068][15:0];
    w = in_force['h070];
    for (int k = 0; k < NUM_CLASSES; k++) c.weight[k] = w[8*k+:8];
    c.static_energy = in_force['h074][11:0];
    w = in_force['h078];
    for (int k = 0; k < NUM_WINDOWS; k++) c.shift[k] = w[8*k+:5];
    for (int k = 0; k < NUM_WINDOWS; k++) begin
      c.limit[k] = in_force['h080+4*k];
      c.kp[k] = in_force['h090+4*k][15:0];
      c.ki[k] = in_force['h090+4*k][31:16];
    end
    c.budget_max = in_force['h0A0][9:0];
    c.windup_margin = in_force['h0A4][9:0];
    c.up_margin = in_force['h0A4][25:16];
    c.pstate_max = pstate_ctrl[2:0];
    c.slew = pstate_ctrl[6:4];
    w = in_force['h0B4];
    c.down_blocks = w[7:0];
    c.up_blocks = w[15:8];
    c.settle_per_code = w[23:16];
    c.ready_timeout = in_force['h0B8][15:0];
    c.lock_timeout = in_force['h0B8][31:16];
    for (int p = 0; p < NUM_PSTATES; p++) begin
      w = in_force['h0C0+4*p];
      c.table_vcode[p] = w[11:0];
      c.table_ratio[p] = w[19:12];
      c.table_scale[p] = w[29:20];
    end
    return c;
  endfunction

  // READ OF A REGISTER THAT THIS FILE HOLDS
  // Returns 0 for an address that a unit serves.
  function bit own_word(int unsigned addr, output bit [31:0] word);
    word = '0;
    if (is_shadow(addr)) begin
      word = shadow[addr];
      return 1'b1;
    end
    case (addr)
      'h000: word = ID_VALUE;
      'h004: word = ctrl;
      'h008, 'h018: word = '0;
      'h010: word = 32'(irq_sts);
      'h014: word = irq_en;
      'h020: word = sense_range;
      'h024: word = sense_mask;
      'h030: word = droop_thresh;
      'h034: word = droop_time;
      'h038: word = droop_cap;
      'h040, 'h044, 'h048, 'h04C: word = sensor_offset[(addr-'h040)/4];
      'h060: word = engine_en;
      'h0B0: word = pstate_ctrl;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // CYCLE
  // Forms the access of this cycle and the strobes that the units see in it.
  function void decode(hm_dpc_in_t in, ref hm_dpc_cycle_t c);
    c.access = in.psel && in.penable && ready_q && setup_q;
    c.addr = setup_addr_q;
    c.read = c.access && !in.pwrite;
    c.write_ok = c.access && in.pwrite && !setup_error_q;
    c.wdata = in.pwdata;
    c.wstrb = in.pstrb;
    c.counter_clear = counter_clear_q;
    c.fault_clear = fault_clear_q;
    c.pstate_error_clear = pstate_error_clear_q;
    c.min_hold_clear = '0;
    if (c.read && c.addr >= 'h104 && c.addr <= 'h110)
      for (int j = 0; j < 4; j++)
        if ((c.addr - 'h104) + j < NUM_SENSORS) c.min_hold_clear[(c.addr-'h104)+j] = 1'b1;
  endfunction

  // Register updates at the edge that ends the cycle.
  function void update(hm_dpc_in_t in, hm_dpc_cycle_t c);
    bit copy;
    bit [31:0] mask;

    // Interrupt output from the status and enables of this cycle
    irq_q = |(irq_sts & irq_en[NUM_IRQ-1:0]);

    // Apply
    copy = c.block_start && apply_pending;
    if (copy) in_force = shadow;

    // Status: events of this cycle win over a clear in the same cycle
    if (c.write_ok && c.addr == 'h010 && c.wstrb[0]) irq_sts &= ~c.wdata[NUM_IRQ-1:0];
    irq_sts |= c.irq_event;
    if (copy) irq_sts[IRQ_APPLY_DONE] = 1'b1;
    if (copy) apply_pending = 1'b0;

    // Strobes for the next cycle
    counter_clear_q = '0;
    fault_clear_q = '0;
    pstate_error_clear_q = 1'b0;

    if (c.write_ok) begin
      mask = strobe_mask(c.wstrb);
      case (c.addr)
        'h004: ctrl = merge(c.addr, ctrl, c.wdata, c.wstrb);
        'h008: if (c.wstrb[0] && c.wdata[APPLY_BIT]) apply_pending = 1'b1;
        'h014: irq_en = merge(c.addr, irq_en, c.wdata, c.wstrb);
        'h018: counter_clear_q = NUM_CNT'(c.wdata & mask);
        'h020: sense_range = merge(c.addr, sense_range, c.wdata, c.wstrb);
        'h024: sense_mask = merge(c.addr, sense_mask, c.wdata, c.wstrb);
        'h028: fault_clear_q = NUM_SENSORS'(c.wdata & mask);
        'h030: droop_thresh = merge(c.addr, droop_thresh, c.wdata, c.wstrb);
        'h034: droop_time = merge(c.addr, droop_time, c.wdata, c.wstrb);
        'h038: droop_cap = merge(c.addr, droop_cap, c.wdata, c.wstrb);
        'h040, 'h044, 'h048, 'h04C:
        sensor_offset[(c.addr-'h040)/4] = merge(c.addr, sensor_offset[(c.addr-'h040)/4], c.wdata, c.wstrb);
        'h060: engine_en = merge(c.addr, engine_en, c.wdata, c.wstrb);
        'h0B0: begin
          pstate_ctrl = merge(c.addr, pstate_ctrl, c.wdata, c.wstrb);
          pstate_error_clear_q = c.wstrb[3] && c.wdata[PSTATE_ERROR_CLEAR_BIT];
        end
        default: if (is_shadow(c.addr)) shadow[c.addr] = merge(c.addr, shadow[c.addr], c.wdata, c.wstrb);
      endcase
    end

    // APB slave: the setup decode is registered for the access cycle
    setup_q = in.psel && !(in.penable && ready_q);
    setup_addr_q = int'(in.paddr) & 'hFFC;
    setup_error_q = refused(in.pwrite, setup_addr_q);
    ready_q = 1'b1;
  endfunction

endclass
