// Shadowed register set and its copy at a block start.
module hm_dpc_regs_shadow
  import hm_dpc_pkg::*;
  import hm_dpc_reg_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    block_start_i,
    input  logic    shadow_we_i,
    input  shadow_t shadow_wdata_i,
    input  logic    apply_i,
    output shadow_t shadow_o,
    output shadow_t applied_o,
    output logic    apply_pending_o,
    output logic    apply_done_o
);

  `include "hm_assert.svh"

  localparam pstate_entry_t ENTRY_RESET = '{scale: SCALE_RESET, ratio: '0, vcode: '0};

  localparam shadow_t SHADOW_RESET = '{
      ramp_step: clamp_budget(RAMP_STEP_RESET),
      headroom: clamp_budget(HEADROOM_RESET),
      ramp_fall: RAMP_FALL_RESET,
      weight: '0,
      static_energy: '0,
      shift: {SHIFT_SLOW_RESET, SHIFT_MEDIUM_RESET, SHIFT_FAST_RESET},
      limit: '1,
      kp: '0,
      ki: '0,
      budget_max: clamp_budget(BUDGET_MAX_RESET),
      windup_margin: '0,
      up_margin: '0,
      down_blocks: DWELL_RESET,
      up_blocks: DWELL_RESET,
      settle_per_code: SETTLE_RESET,
      ready_timeout: TIMEOUT_RESET,
      lock_timeout: TIMEOUT_RESET,
      table_entry: {NUM_PSTATES{ENTRY_RESET}}
  };

  shadow_t shadow_d, shadow_q;
  shadow_t applied_d, applied_q;
  logic request_d, request_q;
  logic copy;

  // APPLY
  // The copy reads the shadow before this cycle's write, and an APPLY write
  // in the copy cycle stays pending for the next block.
  assign copy = block_start_i && request_q;

  always_comb begin
    request_d = (request_q && !copy) || apply_i;
    shadow_d  = shadow_we_i ? shadow_wdata_i : shadow_q;
    applied_d = copy ? shadow_q : applied_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q  <= SHADOW_RESET;
      applied_q <= SHADOW_RESET;
      request_q <= 1'b0;
    end else begin
      shadow_q  <= shadow_d;
      applied_q <= applied_d;
      request_q <= request_d;
    end
  end

  // OUTPUTS
  assign shadow_o        = shadow_q;
  assign applied_o       = applied_q;
  assign apply_pending_o = request_q;
  assign apply_done_o    = copy;

  // ASSERTIONS
  `HM_ASSERT(applied_changes_after_block_start, (applied_q != $past(applied_q)) |-> $past
                                                (block_start_i && request_q))
  `HM_ASSERT_NEXT(copy_takes_shadow, copy, applied_q == $past(shadow_q))
  `HM_ASSERT_NEXT(copy_clears_request, copy && !apply_i, !request_q)
  `HM_ASSERT_NEXT(request_held, request_q && !copy, request_q)

  `HM_COVER(apply_copied, copy)
  `HM_COVER(write_meets_copy, shadow_we_i && copy)
  `HM_COVER(apply_meets_copy, apply_i && copy)

endmodule
