// Shadowed register set and apply sequencing.
module hm_regs_shadow
  import hm_pkg::*;
  import hm_reg_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  timebase_t  tb_i,
    input  logic       shadow_we_i,
    input  shadow_t    shadow_wdata_i,
    input  logic       apply_i,
    output shadow_t    shadow_o,
    output shadow_t    applied_o,
    output shadow_t    applied_ahead_o,
    output nph_t       nph_next_o,
    output logic       apply_pending_o,
    output logic       apply_armed_o,
    output logic       apply_done_o,
    output logic       pending_bank_o,
    output comp_duty_t duty_limit_o
);

  `include "hm_assert.svh"

  localparam shadow_t SHADOW_RESET = '{
      nph: nph_t'((int'(PHASES_RESET) < PHASE_BITS) ? int'(PHASES_RESET) : PHASE_BITS),
      min_on: min_time_t'(MIN_ON_RESET),
      min_off: min_time_t'(MIN_OFF_RESET),
      max_on: max_on_t'((int'(MAX_ON_RESET) < PERIOD_CYCLES) ? int'(MAX_ON_RESET) : PERIOD_CYCLES),
      r_ll: '0,
      bal_en: 1'b0,
      bal_shift: BALANCE_SHIFT_RESET,
      trim_limit: TRIM_LIMIT_RESET,
      bank: 1'b0
  };

  localparam int unsigned ON_BITS = PERIOD_BITS + 1;
  localparam int unsigned FINE_ON_BITS = ON_BITS + FINE_BITS;

  // DUTY LIMIT
  // min(min(max_on, PERIOD_CYCLES - min_off) * FINE_STEPS, DUTY_MAX), then
  // shifted into the compensator format.
  function automatic comp_duty_t duty_limit(max_on_t max_on, min_time_t min_off);
    logic [ON_BITS-1:0] off_bound;
    logic [ON_BITS-1:0] on_cycles;
    logic [FINE_ON_BITS-1:0] on_fine;
    duty_t limit;
    off_bound = ON_BITS'(PERIOD_CYCLES) - ON_BITS'(min_off);
    on_cycles = (ON_BITS'(max_on) < off_bound) ? ON_BITS'(max_on) : off_bound;
    on_fine = {on_cycles, {FINE_BITS{1'b0}}};
    limit = (on_fine > FINE_ON_BITS'(DUTY_MAX)) ? duty_t'(DUTY_MAX) : duty_t'(on_fine);
    return {limit, {DUTY_FRAC_BITS{1'b0}}};
  endfunction

  localparam comp_duty_t DUTY_LIMIT_RESET = duty_limit(SHADOW_RESET.max_on, SHADOW_RESET.min_off);

  // LAST WINDOW SLOT
  // First slot of the period's last window at a given count, slot 0 at one phase.
  function automatic phase_idx_t last_window_slot(nph_t nph);
    logic [PHASE_BITS:0] window_slots;
    window_slots = (PHASE_BITS + 1)'(1) << (PHASE_BITS - int'(nph));
    return phase_idx_t'((PHASE_BITS + 1)'(NUM_PHASES) - window_slots);
  endfunction

  shadow_t shadow_d, shadow_q;
  shadow_t pending_d, pending_q;
  shadow_t applied_d, applied_q;
  logic request_d, request_q;
  logic armed_d, armed_q;
  comp_duty_t duty_limit_d, duty_limit_q;

  logic slot_end;
  logic period_end;
  logic copy;
  logic arm;
  logic request_any;
  nph_t nph_upcoming;
  phase_idx_t slot_upcoming;
  logic last_window_upcoming;

  // STROBE PREDICTION
  // Registers in force change at the edge that starts the strobe cycle, so
  // every unit sees the new value in the strobe cycle itself.
  assign slot_end = tb_i.cycle == SLOT_BITS'(SLOT_CYCLES - 1);
  assign period_end = slot_end && (tb_i.slot == phase_idx_t'(NUM_PHASES - 1));
  assign slot_upcoming = tb_i.slot + phase_idx_t'(1);

  // APPLY SEQUENCE
  assign copy = period_end && armed_q;
  assign nph_upcoming = copy ? pending_q.nph : applied_q.nph;
  assign last_window_upcoming = slot_end && (slot_upcoming == last_window_slot(nph_upcoming));
  assign request_any = request_q || apply_i;
  assign arm = last_window_upcoming && request_any;

  always_comb begin
    request_d = request_any && !arm;
    armed_d   = arm || (armed_q && !copy);
  end

  // SHADOW, PENDING AND APPLIED SETS
  // A write in the cycle before the arming edge is taken into the pending set.
  always_comb begin
    shadow_d = shadow_we_i ? shadow_wdata_i : shadow_q;
    pending_d = arm ? shadow_d : pending_q;
    applied_d = copy ? pending_q : applied_q;
    duty_limit_d = copy ? duty_limit(pending_q.max_on, pending_q.min_off) : duty_limit_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q     <= SHADOW_RESET;
      pending_q    <= SHADOW_RESET;
      applied_q    <= SHADOW_RESET;
      request_q    <= 1'b0;
      armed_q      <= 1'b0;
      duty_limit_q <= DUTY_LIMIT_RESET;
    end else begin
      shadow_q     <= shadow_d;
      pending_q    <= pending_d;
      applied_q    <= applied_d;
      request_q    <= request_d;
      armed_q      <= armed_d;
      duty_limit_q <= duty_limit_d;
    end
  end

  // OUTPUTS
  assign shadow_o        = shadow_q;
  assign applied_o       = applied_q;
  assign applied_ahead_o = applied_d;
  assign nph_next_o      = armed_q ? pending_q.nph : applied_q.nph;
  assign apply_pending_o = request_q;
  assign apply_armed_o   = armed_q;
  assign apply_done_o    = copy;
  assign pending_bank_o  = pending_q.bank;
  assign duty_limit_o    = duty_limit_q;

  logic unused_window_start;
  assign unused_window_start = tb_i.window_start;

  // ASSERTIONS
  `HM_ASSERT_NEXT(period_start_predicted, period_end, tb_i.period_start)
  `HM_ASSERT_NEXT(slot_start_predicted, slot_end, tb_i.slot_start)
  `HM_ASSERT_NEXT(last_window_predicted, last_window_upcoming, tb_i.last_window_start)
  `HM_ASSERT_NEXT(last_window_only_predicted, !last_window_upcoming, !tb_i.last_window_start)
  `HM_ASSERT(applied_changes_at_period_start, (applied_q != $past(applied_q)) |-> tb_i.period_start)
  `HM_ASSERT(armed_rises_at_last_window, $rose(armed_q) |-> tb_i.last_window_start)
  `HM_ASSERT_NEXT(armed_until_copy, armed_q && !period_end, armed_q)
  `HM_ASSERT(duty_limit_in_range, duty_limit_q <= comp_duty_t'(DUTY_MAX << DUTY_FRAC_BITS))
  `HM_ASSERT(nph_in_range, int'(applied_q.nph) <= PHASE_BITS)

  `HM_COVER(apply_copied, copy)
  `HM_COVER(arm_meets_copy, arm && copy)
  `HM_COVER(request_while_armed, request_q && armed_q)
  `HM_COVER(write_meets_copy, shadow_we_i && copy)

endmodule
