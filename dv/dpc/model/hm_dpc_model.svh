// Cycle model of hm_dpc_top, from the interface, droop, grant and power documents.
class hm_dpc_model;

  hm_dpc_reg_model   regs;
  hm_dpc_sense_model sense;
  hm_dpc_grant_model grant;
  hm_dpc_power_path  power;

  // Reset synchronizer and block counter
  bit                meta_q;
  bit                sync_q;
  int unsigned       block_cycle;

  hm_dpc_cycle_t     last;  // the cycle stepped last, for tests and traces
  longint unsigned   cycles_out_of_reset;

  function new();
`ifdef HM_DPC_POWER_MODEL
    hm_dpc_power_model full;
    full = new();
    power = full;
`else
    power = new();
`endif
    regs  = new();
    sense = new();
    grant = new();
    async_reset();
  endfunction

  function void async_reset();
    regs.reset();
    sense.reset();
    grant.reset();
    power.reset();
    meta_q = 1'b0;
    sync_q = 1'b0;
    block_cycle = 0;
    cycles_out_of_reset = 0;
  endfunction

  function bit in_reset();
    return !sync_q;
  endfunction

  // VALUES OF THE CURRENT CYCLE
  function hm_dpc_cycle_t form(hm_dpc_in_t in);
    hm_dpc_cycle_t c;
    c = '{default: '0};
    c.in_reset = in_reset();
    c.block_cycle = block_cycle;
    c.block_start = !c.in_reset && block_cycle == 0;
    c.cfg = regs.view();
    regs.decode(in, c);
    sense.comb(in, c);
    power.comb(in, c);
    grant.comb(in, c);
    return c;
  endfunction

  function bit [31:0] read_word(int unsigned addr, output bit [31:0] mask);
    bit [31:0] word;
    bit [31:0] part;
    bit [31:0] part_mask;
    mask = '1;
    if (regs.own_word(addr, word)) return word;
    if (sense.read_word(addr, word)) return word;
    if (grant.read_word(addr, word)) return word;
    if (addr == 'h00C) begin
      word = '0;
      word[STATUS_APPLY_PENDING_BIT] = regs.apply_pending;
      word[STATUS_FAIL_SAFE_BIT] = sense.fail_safe_q;
      word[STATUS_STRETCH_BIT] = sense.stretch;
      word[STATUS_CAP_BIT] = sense.cap;
      void'(power.read_word(addr, part, part_mask));
      mask = ~32'h70 | part_mask;
      return word | (part & 32'h70);
    end
    if (power.read_word(addr, word, mask)) return word;
    return '0;
  endfunction

  function hm_dpc_out_t outputs(hm_dpc_in_t in);
    hm_dpc_out_t   out;
    hm_dpc_cycle_t c;
    c = form(in);
    out = '{default: '0};
    out.pready = regs.ready_q;
    out.pslverr = c.access && regs.setup_error_q;
    out.prdata_mask = '1;
    if (c.read) begin
      out.prdata = read_word(c.addr, out.prdata_mask);
      if (regs.setup_error_q) begin
        out.prdata = '0;
        out.prdata_mask = '1;
      end
    end
    out.grant = c.grant;
    out.clk_stretch = sense.stretch;
    power.pins(out);
    out.irq = regs.irq_q;
    return out;
  endfunction

  // Whether irq_o is predicted: the P-state events must be known when enabled
  function bit irq_known();
    return power.pstate_events_known() ||
        (regs.irq_en[IRQ_PSTATE_DONE] == 1'b0 && regs.irq_en[IRQ_PSTATE_ERROR] == 1'b0);
  endfunction

  // REGISTER UPDATES AT THE EDGE THAT ENDS THE CYCLE
  function void step(hm_dpc_in_t in);
    hm_dpc_cycle_t c;
    c = form(in);
    last = c;
    if (c.in_reset) begin
      regs.reset();
      sense.reset();
      grant.reset();
      power.reset();
      block_cycle = 0;
    end else begin
      regs.update(in, c);
      sense.update(c);
      grant.update(in, c);
      power.update(in, c);
      block_cycle = (block_cycle + 1) % BLOCK_CYCLES;
      cycles_out_of_reset++;
    end
    sync_q = meta_q && in.rst_n;
    meta_q = in.rst_n;
  endfunction

endclass
