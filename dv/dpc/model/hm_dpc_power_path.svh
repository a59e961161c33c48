// Power path of the reference model as the grant path sees it, exact while the limit and P-state stay off.
//
// The full power model extends this class and replaces its methods. This
// base keeps the power budget that hm_dpc_limit drives while CTRL.LIMIT_EN
// is low, and the P-state pins at their reset values while CTRL.PSTATE_EN has
// not been set since reset. Energy telemetry is left unpredicted.
class hm_dpc_power_path;

  int unsigned budget_q;  // power budget toward hm_dpc_grant
  int unsigned blocks;  // block starts seen since reset
  bit          limit_sampled;  // CTRL.LIMIT_EN in update cycle 0
  bit          limit_touched;  // the limit ran since reset, so the budget is unknown here
  bit          pstate_touched;  // PSTATE_EN was set since reset

  // Block cycles of the limit update: enable sampled, budget written
  localparam int unsigned LimitSampleCycle = 13;
  localparam int unsigned LimitWriteCycle = 29;

  function new();
    reset();
  endfunction

  virtual function void reset();
    budget_q = BUDGET_MAX;
    blocks = 0;
    limit_sampled = 1'b0;
    limit_touched = 1'b0;
    pstate_touched = 1'b0;
  endfunction

  // COMBINATIONAL VALUES OF THE CYCLE
  // Sets c.power_budget and the P-state events of c.irq_event.
  virtual function void comb(hm_dpc_in_t in, ref hm_dpc_cycle_t c);
    c.power_budget = budget_q;
    c.irq_event[IRQ_PSTATE_DONE] = 1'b0;
    c.irq_event[IRQ_PSTATE_ERROR] = 1'b0;
  endfunction

  virtual function void pins(ref hm_dpc_out_t out);
    out.power_pins_known = !pstate_touched;
    out.tgt_valid = 1'b0;
    out.tgt_code = '0;
    out.tgt_slew = '0;
    out.ratio = '0;
    out.ratio_valid = 1'b0;
  endfunction

  virtual function bit pstate_events_known();
    return !pstate_touched;
  endfunction

  virtual function bit budget_known();
    return !limit_touched;
  endfunction

  // REGISTER UPDATES AT THE END OF THE CYCLE
  // c.grant and c.issue_class are the operations issued in the cycle,
  // c.demand the requested activity and c.block_cycle the block counter.
  virtual function void update(hm_dpc_in_t in, hm_dpc_cycle_t c);
    if (c.cfg.pstate_en) pstate_touched = 1'b1;
    if (c.block_start) blocks++;
    if (c.block_cycle == LimitSampleCycle && blocks >= 2) begin
      limit_sampled = c.cfg.limit_en;
      if (limit_sampled) limit_touched = 1'b1;
    end
    if (c.block_cycle == LimitWriteCycle && blocks >= 2 && !limit_sampled)
      budget_q = (c.cfg.budget_max > BUDGET_MAX) ? BUDGET_MAX : c.cfg.budget_max;
  endfunction

  // TELEMETRY
  // Returns 0 for an address that another path serves. Bits outside mask are
  // not predicted.
  virtual function bit read_word(int unsigned addr, output bit [31:0] word, output bit [31:0] mask);
    word = '0;
    mask = '0;
    case (addr)
      'h00C: mask = pstate_touched ? '0 : 32'h70;
      'h120, 'h124, 'h128, 'h12C: ;
      'h138: begin
        word = (BUDGET_MAX << PI_OUT_MEDIUM_LSB) | BUDGET_MAX;
        mask = limit_touched ? '0 : '1;
      end
      'h13C: begin
        word = BUDGET_MAX;
        mask = limit_touched ? '0 : '1;
      end
      'h140: mask = limit_touched ? '0 : 32'h300;
      'h144: begin
        word = 32'(SCALE_RESET) << PSTATE_SCALE_LSB;
        mask = pstate_touched ? '0 : 32'h03FF07F7;
      end
      'h148: begin
        word = budget_q;
        mask = limit_touched ? '0 : '1;
      end
      'h190, 'h194, 'h198: mask = pstate_touched ? '0 : '1;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

endclass
