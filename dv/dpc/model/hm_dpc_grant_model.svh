// Grant path of the reference model: budget in force, ramp cap, fraction accumulator, round robin.
class hm_dpc_grant_model;

  // DECISIONS
  // decision[0] is D(c), shown in the current cycle c, decision[1] is D(c+1).
  // A decision is taken whole at the end of cycle t-1, which gives the same
  // result as the unit's two stages.
  bit [NUM_ENGINES-1:0] decision_prev;  // D(c-1)
  bit [NUM_ENGINES-1:0] decision_now;  // D(c)
  int unsigned          pointer;  // p(c+1)
  int unsigned          allowance_next;  // n(c+1), formed in c-1
  int unsigned          accumulator;
  int unsigned          ramp_cap;  // R(c)
  int unsigned          granted_last;  // G(c-1)

  // Samples of earlier cycles
  bit [NUM_ENGINES-1:0][READY_BITS-1:0] ready_1;  // ready_i of c-1
  bit [NUM_ENGINES-1:0][READY_BITS-1:0] ready_2;  // ready_i of c-2
  bit [NUM_ENGINES-1:0] enable_1;  // enable of c-1

  // Outputs
  int unsigned          demand_q;
  int unsigned          budget_q;  // B(c-1)
  int unsigned          allowance_q;  // formed in c-1

  // Statistics for the tests
  longint unsigned      budget_sum;
  longint unsigned      allowance_sum;
  int unsigned          budget_now;  // B(c), set by comb
  int unsigned          allowance_formed;  // floor(s/16) of c, set by comb

  function new();
    reset();
  endfunction

  function void reset();
    decision_prev = '0;
    decision_now = '0;
    pointer = 0;
    allowance_next = 0;
    accumulator = 0;
    ramp_cap = 0;
    granted_last = 0;
    ready_1 = '0;
    ready_2 = '0;
    enable_1 = '0;
    demand_q = 0;
    budget_q = 0;
    allowance_q = 0;
    budget_sum = 0;
    allowance_sum = 0;
    budget_now = 0;
    allowance_formed = 0;
  endfunction

  // BUDGET IN FORCE
  function int unsigned budget_of(hm_dpc_cycle_t c);
    int unsigned b;
    b = BUDGET_MAX;
    if (c.power_budget < b) b = c.power_budget;
    if (c.droop_active && c.droop_cap < b) b = c.droop_cap;
    if (ramp_cap / 64 < b) b = ramp_cap / 64;
    return b;
  endfunction

  function void comb(hm_dpc_in_t in, ref hm_dpc_cycle_t c);
    c.grant = decision_now & c.cfg.engine_en;
    c.issue_class = in.issue_class;
    c.demand = demand_q;
    budget_now = budget_of(c);
    allowance_formed = (accumulator + budget_now) / 16;
  endfunction

  // REGISTER UPDATES AT THE END OF CYCLE c
  function void update(hm_dpc_in_t in, hm_dpc_cycle_t c);
    bit [NUM_ENGINES-1:0] eligible;
    bit [NUM_ENGINES-1:0] next;
    int unsigned          sum;
    int unsigned          taken;
    int unsigned          target;
    int unsigned          rise;
    int unsigned          demand;

    // D(c+1): enable of c-1, ready of c-2, grants in flight D(c-1) and D(c)
    for (int e = 0; e < NUM_ENGINES; e++)
      eligible[e] = enable_1[e] && int'(ready_2[e]) > int'(decision_prev[e]) + int'(decision_now[e]);
    next = '0;
    taken = 0;
    for (int k = 0; k < NUM_ENGINES; k++) begin
      int unsigned e;
      e = (pointer + k) % NUM_ENGINES;
      if (taken < allowance_next && eligible[e]) begin
        next[e] = 1'b1;
        taken++;
      end
    end
    if (taken != 0) begin
      int unsigned last;
      last = pointer;
      for (int k = 0; k < NUM_ENGINES; k++)
        if (next[(pointer+k)%NUM_ENGINES]) last = (pointer + k) % NUM_ENGINES;
      pointer = (last + 1) % NUM_ENGINES;
    end

    // Budget, accumulator and the allowance formed in c, which is n(c+2)
    sum = accumulator + budget_now;
    budget_sum += budget_now;
    allowance_sum += sum / 16;
    accumulator = sum % 16;
    budget_q = budget_now;
    allowance_q = sum / 16;

    // Ramp cap from the grants of c-1
    target = 16 * granted_last + c.cfg.headroom;
    if (target > BUDGET_MAX) target = BUDGET_MAX;
    target = 64 * target;
    if (ramp_cap < target) begin
      rise = ramp_cap + c.cfg.ramp_step;
      ramp_cap = (rise < target) ? rise : target;
    end else if (ramp_cap > target) begin
      ramp_cap = (ramp_cap > target + c.cfg.ramp_fall) ? ramp_cap - c.cfg.ramp_fall : target;
    end
    if (c.droop_active && ramp_cap > 64 * c.droop_cap) ramp_cap = 64 * c.droop_cap;
    granted_last = count_ones(c.grant);

    // Demand: enabled in c, ready nonzero in c-1
    demand = 0;
    for (int e = 0; e < NUM_ENGINES; e++) if (c.cfg.engine_en[e] && ready_1[e] != 0) demand++;
    demand_q = demand;

    // Pipeline
    decision_prev = decision_now;
    decision_now = next;
    allowance_next = sum / 16;
    ready_2 = ready_1;
    ready_1 = in.ready;
    enable_1 = c.cfg.engine_en;
  endfunction

  function bit read_word(int unsigned addr, output bit [31:0] word);
    word = '0;
    case (addr)
      'h130: begin
        word[9:0] = 10'(budget_q);
        word[21:16] = 6'(allowance_q);
      end
      'h134: word = 32'(ramp_cap);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

endclass
