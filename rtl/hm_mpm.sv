// Thermometer decoder and rotating selector: slot index, run of high phases and timing limits.
`include "hm_assert.svh"

module hm_mpm
  import hm_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          run_i,
    input  mod_cfg_t                      cfg_i,
    input  logic                          boost_i,
    input  logic        [  SLOT_BITS-1:0] cycle_i,
    input  logic                          edge_head_next_i,
    input  logic        [ PHASE_BITS-1:0] k_next_i,
    input  logic                          des_rise_i,
    input  logic                          des_fall_i,
    input  logic                          des_drop_i,
    input  logic                          des_fine_i,
    input  logic                          des_commit_i,
    input  logic                          des_commit_fine_i,
    input  phase_idx_t                    des_commit_phase_i,
    input  logic                          tail_hold_i,
    input  phase_idx_t                    tail_phase_i,
    input  logic        [ PHASE_BITS-1:0] k_i,
    input  duty_t                         duty_i,
    input  logic                          clip_i,
    input  logic                          runt_i,
    input  logic                          none_i,
    input  logic        [PERIOD_BITS-1:0] lsb_cycles_i,
    input  phase_idx_t                    head_phase_i,
    output timebase_t                     tb_o,
    output phase_idx_t                    des_phase_o,
    output phase_idx_t                    des_phase_ahead_o,
    output phase_mask_t                   des_select_ahead_o,
    output phase_idx_t                    des_phase_early_o,
    output nph_t                          nph_next_o,
    output nph_t                          nph_ahead_o,
    output logic                          des_high_o,
    output max_on_t                       des_on_o,
    output logic                          des_at_min_on_o,
    output logic                          des_at_max_on_o,
    output logic                          des_can_rise_o,
    output logic        [    SLOT_BITS:0] des_rem_o,
    output logic                          window_start_next_o,
    output logic                          window_last_next_o,
    output logic                          rise_block_o,
    output logic                          head_ok_o,
    output logic                          crowd_o,
    output logic                          short_o,
    output phase_mask_t                   pwm_o,
    output phase_mask_t                   active_o,
    output mod_evt_t                      evt_o
);

  localparam int unsigned REM_BITS = SLOT_BITS + 1;
  localparam int unsigned SLACK_BITS = SLOT_BITS + 2;
  localparam logic [SLOT_BITS-1:0] CYCLE_LAST = SLOT_BITS'(SLOT_CYCLES - 1);
  localparam logic [PHASE_BITS-1:0] SLOT_LAST = PHASE_BITS'(NUM_PHASES - 1);
  localparam int unsigned COUNT_BITS = PHASE_BITS + 1;

  typedef logic [REM_BITS-1:0] rem_t;
  typedef logic [SLACK_BITS-1:0] slack_t;
  typedef logic [PHASE_BITS-1:0] slot_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  // SLOT INDEX
  slot_t slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (cycle_i == CYCLE_LAST) begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // TIME BASE AHEAD
  // The in-slot count of hm_lsb steps in every cycle from 0 at reset, so the cycle and slot two
  // cycles ahead are registered from this cycle's count. This keeps the count compares and the
  // slot increment off the paths through the positions.
  logic [SLOT_BITS-1:0] cycle_ahead_q;
  slot_t slot_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_ahead_q <= SLOT_BITS'(2);
      slot_ahead_q <= '0;
    end else begin
      cycle_ahead_q <= cycle_i + SLOT_BITS'(3);
      slot_ahead_q <= (cycle_i >= CYCLE_LAST - SLOT_BITS'(2)) ? slot_q + 1'b1 : slot_q;
    end
  end

  // PHASE COUNT NOW AND AHEAD
  // The phase count two cycles ahead is registered from the counts of this cycle, which keeps the
  // apply flag off the count splits of hm_lsb and the positions here. The register file arms an
  // apply only at a slot end and copies it into force only at the period end, so after each of
  // the last three cycles of a period the count ahead is that cycle's nph_next, and after any
  // other cycle its nph. mpm_time_ahead checks this. In the first cycle after reset nph is taken
  // as it stands.
  nph_t nph_now;
  nph_t nph_ahead;
  nph_t nph_ahead_q;
  logic nph_ready_q;  // nph_ahead_q holds the count

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nph_ahead_q <= nph_t'(PHASE_BITS);
      nph_ready_q <= 1'b0;
    end else begin
      nph_ahead_q <= ((slot_q == SLOT_LAST) && (cycle_i >= CYCLE_LAST - SLOT_BITS'(2))) ?
                     cfg_i.nph_next : cfg_i.nph;
      nph_ready_q <= 1'b1;
    end
  end

  assign nph_now   = cfg_i.nph;
  assign nph_ahead = nph_ready_q ? nph_ahead_q : cfg_i.nph;

  // Phase count n cycles ahead: an armed apply is copied at the next period start.
  function automatic nph_t nph_in(int unsigned n, slot_t slot, logic [SLOT_BITS-1:0] cycle,
                                  logic armed, nph_t nph_armed, nph_t nph);
    logic crossing;
    crossing = (slot == SLOT_LAST) && (int'(cycle) >= SLOT_CYCLES - n);
    return (crossing && armed) ? nph_armed : nph;
  endfunction

  // Designated phase n cycles ahead.
  function automatic phase_idx_t designated_in(int unsigned n, slot_t slot,
                                               logic [SLOT_BITS-1:0] cycle, logic armed,
                                               nph_t nph_armed, nph_t nph);
    slot_t slot_then;
    slot_then = (int'(cycle) >= SLOT_CYCLES - n) ? slot + 1'b1 : slot;
    return phase_idx_t'(slot_then & ~window_mask(nph_in(n, slot, cycle, armed, nph_armed, nph)));
  endfunction

  function automatic slot_t window_mask(nph_t nph);
    return slot_t'((1 << (PHASE_BITS - int'(nph))) - 1);
  endfunction

  // Active phases are those whose index has the window bits clear.
  function automatic phase_mask_t active_set(slot_t mask);
    phase_mask_t set;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      set[p] = (phase_idx_t'(p) & mask) == '0;
    end
    return set;
  endfunction

  // TIME BASE
  slot_t mask_now;

  assign mask_now = window_mask(nph_now);

  always_comb begin
    tb_o = '0;
    tb_o.cycle = cycle_i;
    tb_o.slot = slot_q;
    tb_o.slot_start = (cycle_i == '0);
    tb_o.period_start = (cycle_i == '0) && (slot_q == '0);
    tb_o.window_start = (cycle_i == '0) && ((slot_q & mask_now) == '0);
    tb_o.last_window_start = (cycle_i == '0) && (slot_q == (~mask_now & SLOT_LAST));
  end

  // NEXT CYCLE POSITION
  // Everything that depends on the position and the phase count of the next cycle is prepared
  // a cycle ahead from the count two cycles ahead and registered, to keep the phase count off
  // the path through the feasibility check.
  logic [SLOT_BITS-1:0] cycle_ahead;
  slot_t slot_ahead;
  slot_t mask_ahead;
  slot_t in_window_ahead;
  phase_idx_t des_phase_ahead;
  phase_idx_t edge_step_ahead;
  logic edge_head_ahead;
  phase_idx_t edge_phase_plain;
  phase_idx_t edge_phase_held;
  phase_idx_t edge_phase_ahead;
  phase_mask_t edge_mask_plain;
  phase_mask_t edge_mask_held;
  phase_mask_t edge_mask_ahead;
  logic window_start_ahead;
  logic hold_keep;  // the head of this window has fallen
  logic hold_new;  // the head falls now, late from hm_lsb
  phase_idx_t des_phase_early_q;
  phase_idx_t des_phase_late_q;
  phase_mask_t des_select_late_q;  // one-hot of des_phase_late_q
  int unsigned shed_ahead;
  logic [PERIOD_BITS:0] rem_full_ahead;
  rem_t rem_ahead;
  slot_t [NUM_PHASES-1:0] rel_des;
  slot_t [NUM_PHASES-1:0] rel_plain;
  slot_t [NUM_PHASES-1:0] rel_held;
  slot_t [NUM_PHASES-1:0] rel_ahead;

  assign cycle_ahead = cycle_ahead_q;
  assign slot_ahead = slot_ahead_q;
  assign mask_ahead = window_mask(nph_ahead);
  assign shed_ahead = PHASE_BITS - int'(nph_ahead);
  assign in_window_ahead = slot_ahead & mask_ahead;
  assign des_phase_ahead = phase_idx_t'(slot_ahead & ~mask_ahead);
  assign window_start_ahead = (cycle_ahead == '0) && (in_window_ahead == '0);

  // The edge phase of the next cycle is the head at k = 0, and also at any k once the head has
  // had its designated fall in the window. That fall arrives late from hm_lsb, so both choices
  // are prepared and the fall only picks one in front of the registers.
  assign edge_step_ahead = phase_idx_t'(1) << shed_ahead;
  assign edge_head_ahead = edge_head_next_i || hold_keep;
  assign edge_phase_plain = des_phase_ahead + (edge_head_ahead ? edge_step_ahead : '0);
  assign edge_phase_held = des_phase_ahead + edge_step_ahead;
  assign edge_mask_plain = phase_mask_t'(1) << edge_phase_plain;
  assign edge_mask_held = phase_mask_t'(1) << edge_phase_held;
  assign edge_phase_ahead = hold_new ? edge_phase_held : edge_phase_plain;
  assign edge_mask_ahead = hold_new ? edge_mask_held : edge_mask_plain;
  assign rem_full_ahead = ((PERIOD_BITS + 1)'(mask_ahead - in_window_ahead) << SLOT_BITS) +
                          (PERIOD_BITS + 1)'(SLOT_CYCLES) - (PERIOD_BITS + 1)'(cycle_ahead);
  assign rem_ahead = (in_window_ahead != mask_ahead) ? rem_t'(SLOT_CYCLES) :
                     rem_t'(SLOT_CYCLES) - rem_t'(cycle_ahead);

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      rel_des[p]   = slot_t'((phase_idx_t'(p) - des_phase_ahead) >> shed_ahead);
      rel_plain[p] = slot_t'((phase_idx_t'(p) - edge_phase_plain) >> shed_ahead);
      rel_held[p]  = slot_t'((phase_idx_t'(p) - edge_phase_held) >> shed_ahead);
      rel_ahead[p] = hold_new ? rel_held[p] : rel_plain[p];
    end
  end

  // The positions of the run are compared with the k that hm_lsb loads in this cycle and
  // registered, which keeps the command's k off the path into the phase states. They are
  // registered from D and from the head, and the edge choice picks one after the registers, so
  // the late fall and the k = 0 test do not reach the compares.
  function automatic run_masks_t run_masks(slot_t [NUM_PHASES-1:0] position, slot_t k);
    run_masks_t masks;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      masks.below[p]  = position[p] < k;
      masks.at_k[p]   = position[p] == k;
      masks.after[p]  = int'(position[p]) == int'(k) + 1;
      masks.beyond[p] = position[p] > k;
    end
    return masks;
  endfunction

  slot_t [NUM_PHASES-1:0] rel_reset;
  run_masks_t masks_des;
  run_masks_t masks_held;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      rel_reset[p] = slot_t'(p) - 1'b1;
    end
  end

  assign masks_des = run_masks(rel_des, k_next_i);
  assign masks_held = run_masks(rel_held, k_next_i);

  // The k that hm_lsb loads is decoded at the phase count of the next cycle and registered with
  // the positions, so the set choice reads every test of k from a flop of its own.
  function automatic run_k_t run_k(logic [PHASE_BITS-1:0] k, nph_t nph);
    run_k_t decoded;
    slot_t last;
    last = slot_t'((1 << int'(nph)) - 1);
    decoded.k = k;
    decoded.plus = {1'b0, k} + 1'b1;
    decoded.less = (k == '0) ? '0 : k - 1'b1;
    decoded.zero = (k == '0);
    decoded.one = (k == slot_t'(1));
    decoded.tail = (k == last) && (nph != '0);
    decoded.top_single = (k == last) && (nph == '0);
    decoded.fits = (k <= last);
    return decoded;
  endfunction

  nph_t nph_next_q;
  phase_idx_t des_phase_q;
  phase_idx_t edge_phase_q;
  phase_mask_t edge_mask_q;
  logic window_start_next_q;
  logic window_last_next_q;
  logic period_start_next_q;
  rem_t rem_q;
  logic [PERIOD_BITS:0] rem_less_q;
  slot_t [NUM_PHASES-1:0] rel_q;
  logic edge_head_q;  // E is the head
  run_masks_t masks_des_q;
  run_masks_t masks_held_q;
  run_k_t run_k_q;
  phase_mask_t active_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nph_next_q <= nph_t'(PHASE_BITS);
      des_phase_q <= '0;
      edge_phase_q <= phase_idx_t'(1);
      edge_mask_q <= phase_mask_t'(2);
      des_phase_late_q <= '0;
      des_select_late_q <= phase_mask_t'(1);
      des_phase_early_q <= '0;
      window_start_next_q <= 1'b0;
      window_last_next_q <= 1'b0;
      period_start_next_q <= 1'b0;
      rem_q <= rem_t'(SLOT_CYCLES - 1);
      rem_less_q <= (PERIOD_BITS + 1)'(SLOT_CYCLES - 2);
      rel_q <= rel_reset;
      edge_head_q <= 1'b1;
      masks_des_q <= '0;
      masks_held_q <= run_masks(rel_reset, '0);
      run_k_q <= run_k('0, nph_t'(PHASE_BITS));
      active_next_q <= '1;
    end else begin
      nph_next_q <= nph_ahead;
      des_phase_q <= des_phase_ahead;
      edge_phase_q <= edge_phase_ahead;
      edge_mask_q <= edge_mask_ahead;
      des_phase_late_q <= designated_in(
          3, slot_q, cycle_i, cfg_i.apply_armed, cfg_i.nph_next, cfg_i.nph
      );
      des_select_late_q <= phase_mask_t'(1) << designated_in(
          3, slot_q, cycle_i, cfg_i.apply_armed, cfg_i.nph_next, cfg_i.nph
      );
      des_phase_early_q <= designated_in(
          4, slot_q, cycle_i, cfg_i.apply_armed, cfg_i.nph_next, cfg_i.nph
      );
      window_start_next_q <= window_start_ahead;
      window_last_next_q <= (cycle_ahead == CYCLE_LAST) && (in_window_ahead == mask_ahead);
      period_start_next_q <= (cycle_ahead == '0) && (slot_ahead == '0);
      rem_q <= rem_ahead;
      rem_less_q <= rem_full_ahead - 1'b1;
      rel_q <= rel_ahead;
      edge_head_q <= edge_head_ahead || hold_new;
      masks_des_q <= masks_des;
      masks_held_q <= masks_held;
      run_k_q <= run_k(k_next_i, nph_ahead);
      active_next_q <= active_set(mask_ahead);
    end
  end

  // The phase whose designated fall hm_lsb decides is the edge phase, so des_mask and the
  // positions below are counted from it. des_phase is the designated phase of the window.
  nph_t nph_next;
  phase_idx_t des_phase;
  phase_idx_t edge_phase;
  phase_mask_t des_mask;
  logic window_start_next;
  logic window_last_next;
  logic period_start_next;
  rem_t rem;
  logic [PERIOD_BITS:0] rem_less;
  logic head_due;
  run_masks_t masks_edge;

  assign nph_next = nph_next_q;
  assign des_phase = des_phase_q;
  assign edge_phase = edge_phase_q;
  assign des_mask = edge_mask_q;
  assign masks_edge = edge_head_q ? masks_held_q : masks_des_q;
  assign window_start_next = window_start_next_q;
  assign window_last_next = window_last_next_q;
  assign period_start_next = period_start_next_q;
  assign rem = rem_q;
  assign rem_less = rem_less_q;
  assign head_due = rem_less <= (PERIOD_BITS + 1)'(lsb_cycles_i);  // rem_w - 1 against h - 1

  // PHASE STATE AND TIMERS
  phase_mask_t pwm_q, pwm_d;
  max_on_t [NUM_PHASES-1:0] on_q, on_d;
  min_time_t [NUM_PHASES-1:0] off_q, off_d;
  phase_mask_t off_delay_q, off_delay_d;
  logic commit_q;
  logic commit_fine_q;
  logic rise_block_q;
  logic rise_block;

  assign rise_block = rise_block_q && !window_start_next;

  // LIMIT COMPARES AHEAD
  // The on timer counts the cycles a phase has been high, 1 in its rise cycle, so it is the
  // on time in the next cycle and meets the limits without an adder. The off timer is compared
  // against the limit less one for the same reason. Each compare with a limit is made a cycle
  // ahead from the timers and limits of the next cycle and registered, which keeps the limits
  // off the path through the counts of the set choice.
  min_time_t min_off_less_ahead;
  logic max_on_set_ahead;
  logic rem_ok_ahead;
  logic rem_ok_fine_ahead;
  phase_mask_t at_min_on_ahead;
  phase_mask_t at_max_on_ahead;
  phase_mask_t rise_ready_ahead;
  phase_mask_t rise_later_ahead;

  assign min_off_less_ahead = cfg_i.min_off_ahead - 1'b1;
  assign max_on_set_ahead = (cfg_i.max_on_ahead != max_on_t'(PERIOD_CYCLES));
  assign rem_ok_ahead = rem_ahead >= rem_t'(cfg_i.min_off_ahead);
  assign rem_ok_fine_ahead = rem_ahead >= rem_t'(cfg_i.min_off_ahead) + rem_t'(1);

  // A fine fall delays the next rise by a cycle. It is decided late, so it only picks one of two
  // compares: its phase is high now and has an off timer of 0 in the next cycle, which leaves
  // rem against min_off.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      slack_t off_slack;
      at_min_on_ahead[p] = on_d[p] >= max_on_t'(cfg_i.min_on_ahead);
      at_max_on_ahead[p] = max_on_set_ahead && (on_d[p] >= cfg_i.max_on_ahead);
      rise_ready_ahead[p] = (cfg_i.min_off_ahead == '0) || (off_d[p] >= min_off_less_ahead);
      off_slack = slack_t'(off_d[p]) + slack_t'(rem_ahead) + slack_t'(1);
      rise_later_ahead[p] = off_delay_d[p] ? rem_ok_ahead :
                            (off_slack >= slack_t'(cfg_i.min_off_ahead));
    end
  end

  // The reset values are the compares of the reset timers with the reset limits of the register
  // file, and they hold for any min_on and min_off from 1 to SLOT_CYCLES - 2. With other limits
  // in the first cycle after reset, only compares that no phase reads there can differ.
  phase_mask_t at_min_on_q;
  phase_mask_t at_max_on_q;
  phase_mask_t rise_ready_q;
  phase_mask_t rise_later_q;
  logic min_off_zero_q;
  logic rem_ok_q;
  logic rem_ok_fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_min_on_q <= '0;
      at_max_on_q <= '0;
      rise_ready_q <= '1;
      rise_later_q <= '1;
      min_off_zero_q <= 1'b0;
      rem_ok_q <= 1'b1;
      rem_ok_fine_q <= 1'b1;
    end else begin
      at_min_on_q <= at_min_on_ahead;
      at_max_on_q <= at_max_on_ahead;
      rise_ready_q <= rise_ready_ahead;
      rise_later_q <= rise_later_ahead;
      min_off_zero_q <= (cfg_i.min_off_ahead == '0);
      rem_ok_q <= rem_ok_ahead;
      rem_ok_fine_q <= rem_ok_fine_ahead;
    end
  end

  // PER-PHASE LIMIT CHECKS
  phase_mask_t active_next;
  phase_mask_t staying;
  phase_mask_t leaving;
  phase_mask_t can_rise;
  phase_mask_t can_fall;
  phase_mask_t stuck;
  phase_mask_t tail_mask;  // a pending extended fall holds its phase high
  phase_mask_t can_rise_later;
  phase_mask_t max_on_cut;
  phase_mask_t forced_fall;
  phase_mask_t forced_fine;
  max_on_t [NUM_PHASES-1:0] on_next;
  slot_t [NUM_PHASES-1:0] rel;
  logic rem_ok;
  logic rem_ok_fine;

  assign active_next = active_next_q;
  assign staying = active_set(window_mask(cfg_i.nph_next));
  assign rem_ok = rem_ok_q;
  assign rem_ok_fine = rem_ok_fine_q;

  assign tail_mask = tail_hold_i ? (phase_mask_t'(1) << tail_phase_i) : '0;

  // DESIGNATED FALLS
  phase_mask_t fell_now;
  phase_mask_t commit_mask_q;

  assign fell_now = (des_fall_i ? des_mask : '0) | commit_mask_q;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      on_next[p]  = (on_q[p] == '1) ? on_q[p] : on_q[p] + 1'b1;
      can_fall[p] = at_min_on_q[p] && !tail_mask[p];
      if (off_delay_q[p]) begin
        can_rise[p] = min_off_zero_q;
      end else begin
        can_rise[p] = rise_ready_q[p];
      end
      can_rise_later[p] = rise_later_q[p];
      max_on_cut[p] = pwm_q[p] && at_max_on_q[p];
      forced_fall[p] = max_on_cut[p] || commit_mask_q[p];
      forced_fine[p] = commit_fine_q && commit_mask_q[p];
      rel[p] = rel_q[p];
      leaving[p] = cfg_i.apply_armed && !period_start_next && active_next[p] && !staying[p];
      stuck[p] = active_next[p] && pwm_q[p] && !can_fall[p] && !forced_fall[p];
    end
  end

  // BOOST GATE
  // A boost that is already high while the first rise after run waits for a window start is
  // ignored until it ends. Phases raised late in it would still be inside their minimum on-time
  // when it ends and could leave no legal count. hm_lsb keeps the same gate.
  logic boost_skip_q;
  logic boost;

  assign boost = boost_i && run_i && !boost_skip_q && !rise_block;

  // DESIGNATED PHASE
  max_on_t des_on_q;
  logic des_at_min_on_q;
  logic des_at_max_on_q;
  logic des_high;
  logic des_cut;
  logic des_high_next;

  assign des_high = |(pwm_q & des_mask);
  assign des_cut = des_high && des_at_max_on_q;
  // A fall committed in the cycle before is in force also when its phase is E again. A drop of
  // a count pulse is not a designated fall, so it stays out of fell_now and counts as a run fall.
  assign des_high_next = ((des_high && !des_fall_i && !des_drop_i) || des_rise_i) && !des_cut &&
                         !(|(commit_mask_q & des_mask));

  // HEAD HOLD
  // Once the head has had its designated fall, it stays the edge phase to the end of the window,
  // so the run continues from the next window's positions and the head gets no second pulse.
  logic head_fell_q;
  logic edge_is_head;

  assign edge_is_head = edge_phase != des_phase;
  assign hold_keep = run_i && !boost && !window_start_ahead && head_fell_q;
  assign hold_new = run_i && !boost && !window_start_ahead && des_fall_i && edge_is_head;

  // SPENT MARKS
  // A phase that the maximum on-time cuts before its own window has been high for at least T,
  // so the run raises it again in its rotation only when the other phases cannot make k. spent_q
  // holds the marks that act in this cycle's decision. A mark ends in the decision for the window
  // start at which its phase lies N-2 positions from the new D, and every mark ends in the
  // decision for a period start that changes the phase count. Both ends are applied a cycle
  // ahead, so the set choice reads the marks straight from the register.
  phase_mask_t spent_span_ahead;  // 1 to N-2 positions from D, one cycle later
  phase_mask_t spent_end_ahead;  // rotation ends in the next decision
  logic spent_renew_ahead;  // the next decision is for a period start with a new count
  phase_mask_t spent_span_q;  // 1 to N-2 positions from D of the next cycle
  phase_mask_t spent_q;
  phase_mask_t spent_set;
  phase_mask_t spent_d;

  assign spent_renew_ahead = (cycle_ahead == '0) && (slot_ahead == '0) && (nph_ahead != nph_next);

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      spent_span_ahead[p] = ((phase_idx_t'(p) & mask_ahead) == '0) && (rel_des[p] != '0) &&
                            (int'(rel_des[p]) + 2 <= (1 << int'(nph_ahead)));
      spent_end_ahead[p] = window_start_ahead && (int'(rel_des[p]) + 2 == (1 << int'(nph_ahead)));
    end
  end

  assign spent_set = spent_span_q & max_on_cut & ~des_mask & ~commit_mask_q;
  assign spent_d = (run_i && !boost) ?
                   ((spent_q | spent_set) & ~spent_end_ahead & ~{NUM_PHASES{spent_renew_ahead}}) :
                   '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spent_span_q <= '0;
      spent_q <= '0;
    end else begin
      spent_span_q <= spent_span_ahead;
      spent_q <= spent_d;
    end
  end

  // PASSED TAILS
  // At k = N-1 a high phase N-1 positions from D at a window start, with no extended fall pending
  // or committed, has passed its own window without a designated fall. It does not count for the
  // count rise there, so a low D rises in its place, and the phases that rose with it do not all
  // reach max_on in one cycle.
  phase_mask_t passed_ahead;
  phase_mask_t passed_q;
  phase_mask_t passed;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      passed_ahead[p] = window_start_ahead && (int'(nph_ahead) >= 2) &&
                        ((phase_idx_t'(p) & mask_ahead) == '0) &&
                        (int'(rel_des[p]) + 1 == (1 << int'(nph_ahead)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      passed_q <= passed_ahead;
    end
  end

  logic passed_open;

  assign passed_open = run_i && !boost && run_k_q.tail && !des_high && !(|(spent_q & des_mask));
  assign passed = passed_q & ~tail_mask & ~commit_mask_q & {NUM_PHASES{passed_open}};

  // PHASE SET
  phase_mask_t pwm_select;
  logic refused;
  logic crowd;
  logic short;
  logic limited;

  hm_mpm_select u_select (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .nph_i           (nph_next),
      .active_i        (active_next),
      .edge_phase_i    (edge_phase),
      .des_mask_i      (des_mask),
      .masks_i         (masks_edge),
      .pwm_i           (pwm_q),
      .stuck_i         (stuck),
      .can_rise_i      (can_rise),
      .can_rise_later_i(can_rise_later),
      .spent_i         (spent_q),
      .passed_i        (passed),
      .forced_fall_i   (forced_fall),
      .forced_fine_i   (forced_fine),
      .leaving_i       (leaving),
      .rise_block_i    (rise_block),
      .head_due_i      (head_due),
      .window_start_i  (window_start_next),
      .des_high_i      (des_high),
      .des_fine_i      (des_fine_i),
      .des_high_next_i (des_high_next),
      .rem_ok_i        (rem_ok),
      .rem_ok_fine_i   (rem_ok_fine),
      .none_i          (none_i),
      .run_k_i         (run_k_q),
      .pwm_o           (pwm_select),
      .refused_o       (refused),
      .crowd_o         (crowd),
      .short_o         (short)
  );

  assign limited = run_i && !boost && refused;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      if (!run_i || !active_next[p]) begin
        pwm_d[p] = 1'b0;
      end else if (boost) begin
        pwm_d[p] = (pwm_q[p] && !forced_fall[p]) ||
                   (!pwm_q[p] && can_rise[p] && !leaving[p] && !rise_block);
      end else begin
        pwm_d[p] = pwm_select[p];
      end
    end
  end

  // TIMERS
  // The on timer is read only while a phase is high and the off timers only while it is low,
  // so both follow pwm_q rather than pwm_d, which keeps them off the path through the choice.
  // A low phase holds an on time of 1, which is its value in the cycle it rises, and a fine
  // code is only ever decided with a fall.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      logic fine_fall;
      fine_fall = forced_fine[p] || (des_fine_i && des_mask[p]);
      on_d[p] = pwm_q[p] ? on_next[p] : max_on_t'(1);
      off_delay_d[p] = pwm_q[p] && fine_fall;
      if (pwm_q[p]) begin
        off_d[p] = '0;
      end else if (off_delay_q[p] || (off_q[p] == '1)) begin
        off_d[p] = off_q[p];
      end else begin
        off_d[p] = off_q[p] + 1'b1;
      end
    end
  end

  // The designated phase's on timer is selected a cycle early, which keeps the 16-way select
  // off the path from the designated fall in hm_lsb to the phase states.
  max_on_t des_on_plain;
  max_on_t des_on_held;
  max_on_t des_on_d;
  logic des_at_min_on_d;
  logic des_at_max_on_d;

  always_comb begin
    des_on_plain = '0;
    des_on_held  = '0;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      des_on_plain = des_on_plain | (edge_mask_plain[p] ? on_d[p] : '0);
      des_on_held  = des_on_held | (edge_mask_held[p] ? on_d[p] : '0);
    end
  end

  assign des_on_d = hold_new ? des_on_held : des_on_plain;
  assign des_at_min_on_d = hold_new ? |(edge_mask_held & at_min_on_ahead) :
                           |(edge_mask_plain & at_min_on_ahead);
  assign des_at_max_on_d = hold_new ? |(edge_mask_held & at_max_on_ahead) :
                           |(edge_mask_plain & at_max_on_ahead);

  // CLIPS
  // Every fall outside boost that is neither E's fall decided by hm_lsb nor a committed one is a
  // run fall and a clip. Run falls are found from the registered phase states a cycle later, to
  // keep the count off the path into the phase register, and the clip from hm_lsb is delayed to
  // match. The clips are signalled one a cycle from a pending count.
  localparam int unsigned CLIP_BITS = 6;
  localparam int unsigned CLIP_SUM_BITS = CLIP_BITS + 1;

  typedef logic [CLIP_SUM_BITS-1:0] clip_sum_t;

  phase_mask_t pwm_prev_q;
  phase_mask_t exempt_q;
  logic rules_q;
  logic clip_q;
  logic [CLIP_BITS-1:0] clips_q, clips_d;
  phase_mask_t run_falls;
  clip_sum_t clip_sum;
  logic clip_now;

  assign run_falls = rules_q ? (pwm_prev_q & ~pwm_q & ~exempt_q) : '0;

  always_comb begin
    clip_sum = clip_sum_t'(clips_q) + clip_sum_t'(clip_q);
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      clip_sum = clip_sum + clip_sum_t'(run_falls[p]);
    end
    clip_now = clip_sum != '0;
    if (!clip_now) begin
      clips_d = '0;
    end else if (clip_sum > clip_sum_t'({CLIP_BITS{1'b1}})) begin
      clips_d = '1;
    end else begin
      clips_d = CLIP_BITS'(clip_sum - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwm_prev_q <= '0;
      exempt_q <= '0;
      rules_q <= 1'b0;
      clip_q <= 1'b0;
      clips_q <= '0;
    end else begin
      pwm_prev_q <= pwm_q;
      exempt_q <= fell_now | ~active_next;
      rules_q <= run_i && !boost;
      clip_q <= clip_i;
      clips_q <= clips_d;
    end
  end

  // REGISTERS
  logic limited_q;
  logic boosted_q;
  logic ran_q;
  logic blocked_q;
  mod_evt_t evt_q, evt_d;

  always_comb begin
    evt_d = '0;
    evt_d.runt = runt_i;
    evt_d.clip = clip_now;
    evt_d.limit = (limited && !limited_q) ||
                  (run_i && |(max_on_cut & pwm_q & ~des_mask & ~commit_mask_q));
    evt_d.duty = duty_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwm_q <= '0;
      on_q <= '0;
      des_on_q <= '0;
      des_at_min_on_q <= 1'b0;
      des_at_max_on_q <= 1'b0;
      off_q <= '1;
      off_delay_q <= '0;
      commit_q <= 1'b0;
      commit_mask_q <= '0;
      commit_fine_q <= 1'b0;
      rise_block_q <= 1'b1;
      head_fell_q <= 1'b0;
      boost_skip_q <= 1'b0;
      limited_q <= 1'b0;
      boosted_q <= 1'b0;
      ran_q <= 1'b0;
      blocked_q <= 1'b1;
      evt_q <= '0;
    end else begin
      pwm_q <= pwm_d;
      on_q <= on_d;
      des_on_q <= des_on_d;
      des_at_min_on_q <= des_at_min_on_d;
      des_at_max_on_q <= des_at_max_on_d;
      off_q <= off_d;
      off_delay_q <= off_delay_d;
      commit_q <= run_i && des_commit_i;
      commit_mask_q <= (run_i && des_commit_i) ? (phase_mask_t'(1) << des_commit_phase_i) : '0;
      commit_fine_q <= des_commit_fine_i;
      rise_block_q <= !run_i || rise_block;
      head_fell_q <= hold_keep || hold_new;
      limited_q <= limited;
      boosted_q <= boost;
      boost_skip_q <= boost_i && (boost_skip_q || !run_i || rise_block);
      ran_q <= run_i;
      blocked_q <= rise_block;
      evt_q <= evt_d;
    end
  end

  // OUTPUTS
  assign pwm_o = pwm_q;
  assign active_o = active_set(mask_now);
  assign evt_o = evt_q;
  assign des_phase_o = edge_phase;
  assign des_phase_ahead_o = des_phase_late_q;
  assign des_select_ahead_o = des_select_late_q;
  assign des_phase_early_o = des_phase_early_q;
  assign nph_next_o = nph_next;
  assign nph_ahead_o = nph_ahead;
  assign des_high_o = des_high;
  assign des_can_rise_o = |(can_rise & ~leaving & des_mask);

  assign des_on_o = des_on_q;
  assign des_at_min_on_o = des_at_min_on_q;
  assign des_at_max_on_o = des_at_max_on_q;
  assign des_rem_o = rem;
  assign window_start_next_o = window_start_next;
  assign window_last_next_o = window_last_next;
  assign rise_block_o = rise_block;
  assign head_ok_o = head_due || pwm_q[head_phase_i];
  assign crowd_o = crowd;
  assign short_o = short;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.duty_limit};

  // ASSERTIONS
`ifndef SYNTHESIS
  count_t high_count;
  phase_idx_t des_phase_prev_q;
  phase_idx_t des_step;
  nph_t nph_prev_q;
  logic count_excused;

  assign des_step = phase_idx_t'(1) << (PHASE_BITS - int'(nph_next));

  always_comb begin
    high_count = '0;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      high_count = high_count + count_t'(pwm_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      des_phase_prev_q <= '0;
      nph_prev_q <= '0;
    end else begin
      des_phase_prev_q <= des_phase;
      nph_prev_q <= nph_next;
    end
  end

  assign count_excused = !ran_q || boosted_q || blocked_q;

  `HM_ASSERT(mpm_des_on_selected, des_on_q == on_q[edge_phase])

  // Each compare made a cycle ahead equals the compare in this cycle. Those whose reset value
  // rests on the reset limits of the register file are checked from the second cycle after
  // reset, because a testbench may start with other limits.
  logic max_on_set;
  logic compared_q;

  assign max_on_set = (cfg_i.max_on != max_on_t'(PERIOD_CYCLES));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compared_q <= 1'b0;
    end else begin
      compared_q <= 1'b1;
    end
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_ahead
    `HM_ASSERT(mpm_ahead_min_on,
               !compared_q || (at_min_on_q[p] == (on_q[p] >= max_on_t'(cfg_i.min_on))))
    `HM_ASSERT(mpm_ahead_max_on, at_max_on_q[p] == (max_on_set && (on_q[p] >= cfg_i.max_on)))
    `HM_ASSERT(mpm_ahead_min_off,
               rise_ready_q[p] == ((cfg_i.min_off == '0) || (off_q[p] >= cfg_i.min_off - 1'b1)))
    `HM_ASSERT(mpm_ahead_rise_later,
               rise_later_q[p] == (slack_t'(off_q[p]) + slack_t'(rem) + slack_t'(1) -
                                   slack_t'(off_delay_q[p]) >= slack_t'(cfg_i.min_off)))
  end

  `HM_ASSERT(mpm_ahead_min_off_zero, !compared_q || (min_off_zero_q == (cfg_i.min_off == '0)))
  `HM_ASSERT(mpm_ahead_rem, rem_ok_q == (rem >= rem_t'(cfg_i.min_off)))
  `HM_ASSERT(mpm_ahead_rem_fine,
             !compared_q || (rem_ok_fine_q == (rem >= rem_t'(cfg_i.min_off) + rem_t'(1))))
  `HM_ASSERT(mpm_ahead_des_min_on,
             !compared_q || (des_at_min_on_q == (des_on_q >= max_on_t'(cfg_i.min_on))))
  `HM_ASSERT(mpm_ahead_des_max_on, des_at_max_on_q == (max_on_set && (des_on_q >= cfg_i.max_on)))

  // E is D, or the head at k = 0 with four or more phases as hm_lsb takes it, or the head for
  // the rest of a window in which it has fallen.
  `HM_ASSERT(mpm_edge_phase,
             edge_phase == des_phase + (((k_i == '0) || head_fell_q) && (int'(nph_next) >= 2) ?
             des_step : '0))
  `HM_ASSERT(mpm_edge_mask, des_mask == (phase_mask_t'(1) << edge_phase))

  // Every maximum on-time cut of E outside boost is a fall that hm_lsb decided or committed, or
  // the drop of a pulse that started with a count rise.
  `HM_ASSERT(mpm_edge_cut_designated,
             !run_i || boost || !des_cut || |(commit_mask_q & des_mask) || des_fall_i || des_drop_i)

  // The count of extra phases relies on one active phase at each position.
  logic positions_distinct;

  always_comb begin
    positions_distinct = 1'b1;
    for (int unsigned kc = 0; kc < NUM_PHASES; kc++) begin
      phase_mask_t at_position;
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        at_position[p] = active_next[p] && (int'(rel[p]) == int'(kc));
      end
      if (!$onehot0(at_position)) begin
        positions_distinct = 1'b0;
      end
    end
  end

  `HM_ASSERT(mpm_positions_distinct, positions_distinct)

  // The registered positions against k, and the decoded k, are those of the k that hm_lsb
  // holds, and the time base registered ahead is that of the in-slot count.
  `HM_ASSERT(mpm_run_masks, masks_edge == run_masks(rel, k_i))
  `HM_ASSERT(mpm_run_k, run_k_q == run_k(k_i, nph_next))
  `HM_ASSERT(mpm_time_ahead,
             (cycle_ahead == cycle_i + SLOT_BITS'(2)) &&
             (slot_ahead == ((cycle_i >= CYCLE_LAST - 1'b1) ? slot_q + 1'b1 : slot_q)) &&
             (nph_ahead ==
              nph_in(2, slot_q, cycle_i, cfg_i.apply_armed, cfg_i.nph_next, cfg_i.nph)))

  // Invariant 1 for the MSB field of the command that hm_lsb held in the decision cycle, outside
  // boost and the wait for the first window start. Only the cycles where the limits leave no
  // legal count are exempt: more than k+1 phases inside their minimum on-time, or fewer than k
  // phases that may be high. A low phase that leaves at an armed shed may not rise, and a fall
  // committed in the cycle before happens.
  count_t must_count;
  count_t can_count;
  logic [PHASE_BITS-1:0] k_command_q;
  logic bound_q;

  always_comb begin
    must_count = '0;
    can_count = '0;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      must_count = must_count + count_t'(active_next[p] && pwm_q[p] && !max_on_cut[p] &&
                                         (on_q[p] < max_on_t'(cfg_i.min_on)));
      can_count = can_count + count_t'(active_next[p] &&
                                       (pwm_q[p] ? !(max_on_cut[p] || commit_mask_q[p]) :
                                        (can_rise[p] && !leaving[p])));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_command_q <= '0;
      bound_q <= 1'b0;
    end else begin
      k_command_q <= k_i;
      bound_q <= (must_count > count_t'(k_i) + 1'b1) || (can_count < count_t'(k_i));
    end
  end

  `HM_ASSERT(mpm_inv1_count,
             count_excused || bound_q || (high_count == count_t'(k_command_q)) ||
             (high_count == count_t'(k_command_q) + 1'b1))

  // Invariant 2: the designation moves once a window, by one position.
  `HM_ASSERT(mpm_inv2_hold, window_start_next || des_phase == des_phase_prev_q)
  `HM_ASSERT(
      mpm_inv2_step,
      !window_start_next || nph_next != nph_prev_q || des_phase == des_phase_prev_q + des_step)

  // Invariant 3: minimum off, minimum on and maximum on times.
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_limits
    `HM_ASSERT(mpm_inv3_min_off, !(pwm_d[p] && !pwm_q[p]) || can_rise[p])
    `HM_ASSERT(
        mpm_inv3_min_on,
        !(pwm_q[p] && !pwm_d[p]) || !run_i || !active_next[p] || max_on_cut[p] || can_fall[p])
    `HM_ASSERT(mpm_inv3_max_on,
               !pwm_q[p] || cfg_i.max_on == max_on_t'(PERIOD_CYCLES) || cfg_i.max_on != $past(
               cfg_i.max_on) || on_q[p] <= cfg_i.max_on)
    `HM_ASSERT(mpm_shed_low, active_next[p] || !pwm_d[p])
  end

  `HM_COVER(mpm_limited, limited)
  `HM_COVER(mpm_repaired_raise, limited && |(pwm_d & ~pwm_q & ~des_mask))
  `HM_COVER(mpm_crowd, run_i && !boost && crowd && des_high && des_fall_i)
  `HM_COVER(mpm_boost_skipped, boost_i && run_i && boost_skip_q)
  `HM_COVER(mpm_commit_fall, commit_q)
  `HM_COVER(mpm_run_fall, run_falls != '0)
  `HM_COVER(mpm_clips_queued, clips_q > CLIP_BITS'(1))

  // Designated falls of the window since the last boost. A fall in the first cycle of a window
  // counts for that window.
  phase_mask_t fell_q;
  phase_mask_t fell_held;

  assign fell_held = window_start_next ? '0 : fell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fell_q <= '0;
    end else begin
      fell_q <= (run_i && !boost) ? (fell_held | fell_now) : '0;
    end
  end

  // The pending clips never reach the saturated count. E has no second designated fall in a
  // window in which it had one and rises again there only by a count rise, when the others are
  // short. Other phases may rise again.
  `HM_ASSERT(mpm_clips_below_limit, clip_sum <= clip_sum_t'({CLIP_BITS{1'b1}}))
  `HM_ASSERT(mpm_no_second_rise,
             !run_i || boost || short || ((pwm_d & ~pwm_q & fell_held & des_mask) == '0))
  `HM_ASSERT(mpm_no_second_fall, !run_i || boost || !des_fall_i || ((fell_held & des_mask) == '0))
  `HM_COVER(mpm_rise_again, run_i && !boost && ((pwm_d & ~pwm_q & fell_held) != '0))
  `HM_COVER(mpm_head_held, run_i && !boost && head_fell_q && (k_i != '0))
  `HM_COVER(mpm_edge_head, run_i && !boost && des_high && (edge_phase != des_phase))

  // A head rises while E stays high only once it is due, never because a window starts, apart
  // from the head of k = 1, which rises there as E of k = 0 does.
  phase_mask_t head_at_k;
  logic head_early;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      head_at_k[p] = active_next[p] && !des_mask[p] && (rel[p] == k_i) &&
                     (k_i != slot_t'((1 << int'(nph_next)) - 1));
    end
  end

  assign head_early = |(pwm_d & ~pwm_q & head_at_k) && des_high_next && !head_due &&
                      !((k_i == slot_t'(1)) && window_start_next);

  `HM_ASSERT(mpm_lazy_head, !run_i || boost || refused || !head_early)

  // A mark is never set on E, and marks stand only on active phases at four or more phases.
  `HM_ASSERT(mpm_spent_edge, (spent_set & des_mask) == '0)
  `HM_ASSERT(mpm_spent_active,
             ((spent_q & ~active_next) == '0) && ((int'(nph_next) >= 2) || (spent_q == '0)))
  `HM_COVER(mpm_spent_marked, run_i && !boost && (spent_set != '0))

  // One passed position at most, on an active phase. When D rises in its place and the run set
  // is taken, the passed phase falls unless it is stuck.
  `HM_ASSERT(mpm_passed_position, $onehot0(passed_q) && ((passed_q & ~active_next) == '0))
  `HM_ASSERT(mpm_passed_falls, !des_rise_i || refused || ((passed & pwm_d & ~stuck) == '0))
  `HM_COVER(mpm_passed_dropped, des_rise_i && ((passed & pwm_q & ~pwm_d) != '0))

  // A tail stays high while its extended fall is pending.
  `HM_ASSERT(mpm_tail_high, !tail_hold_i || !run_i || |(pwm_q & tail_mask))
  `HM_COVER(mpm_tail_held, run_i && tail_hold_i)
`endif

endmodule
