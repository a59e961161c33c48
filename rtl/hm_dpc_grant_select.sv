// Round-robin grant selection, pipelined over two stages with a one-cycle feedback.
module hm_dpc_grant_select
  import hm_dpc_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  engine_mask_t                                   enable_i,     // stage A
    input  logic         [NUM_ENGINES-1:0][READY_BITS-1:0] ready_i,      // stage A, sampled
    input  count_t                                         allowance_i,  // stage B, registered
    output engine_mask_t                                   decision_o
);

  `include "hm_assert.svh"

  // Positions are counted from a rotation base. Stage A rotates by the pointer
  // of the decision in stage B, which is the base of its own decision.
  localparam int unsigned RANK_BITS = COUNT_BITS + 2;  // signed, -N to 2N

  typedef logic [NUM_ENGINES-1:0][COUNT_BITS-1:0] counts_t;
  typedef logic signed [RANK_BITS-1:0] rank_t;

  // ROTATION
  // Position j of the result holds bit (j + amount) mod N of the vector.
  function automatic engine_mask_t rotate_down(engine_mask_t vector, engine_idx_t amount);
    engine_mask_t result;
    result = vector;
    for (int k = 0; k < ENGINE_BITS; k++) begin
      if (amount[k]) begin
        result = (result >> (1 << k)) | (result << (NUM_ENGINES - (1 << k)));
      end
    end
    return result;
  endfunction

  // Bit e of the result holds position (e - amount) mod N of the vector.
  function automatic engine_mask_t rotate_up(engine_mask_t vector, engine_idx_t amount);
    engine_mask_t result;
    result = vector;
    for (int k = 0; k < ENGINE_BITS; k++) begin
      if (amount[k]) begin
        result = (result << (1 << k)) | (result >> (NUM_ENGINES - (1 << k)));
      end
    end
    return result;
  endfunction

  // PREFIX COUNT
  // Element j counts the set positions below j. Each group counts its own
  // positions, and the totals of the groups below are added to it.
  function automatic counts_t prefix_count(engine_mask_t vector);
    counts_t counts;
    count_t  base;
    count_t  local_count;
    base = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      local_count = '0;
      for (int k = 0; k < GROUP_ENGINES; k++) begin
        counts[g*GROUP_ENGINES+k] = base + local_count;
        local_count = local_count + count_t'(vector[g*GROUP_ENGINES+k]);
      end
      base = base + local_count;
    end
    return counts;
  endfunction

  function automatic count_t total_count(engine_mask_t vector);
    count_t total;
    total = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      total = total + count_t'(vector[e]);
    end
    return total;
  endfunction

  // STATE
  engine_mask_t decision_q;  // D(t-2) in stage A of D(t)
  engine_idx_t  pointer_q;  // pointer of the decision in stage B
  engine_idx_t  base_q;  // rotation base of the decision in stage B
  count_t       span_q;  // interval that the previous decision covered
  engine_mask_t pre_q;
  engine_mask_t alt_q;
  counts_t      pre_count_q;
  counts_t      alt_count_q;
  count_t       pre_total_q;

  // STAGE B ELIGIBILITY
  // Positions below the span were covered by the previous decision, which took
  // every eligible engine there, so they hold the eligibility after it.
  engine_mask_t covered;
  engine_mask_t eligible;

  always_comb begin
    for (int j = 0; j < NUM_ENGINES; j++) begin
      covered[j] = COUNT_BITS'(j) < span_q;
    end
  end

  assign eligible = (alt_q & covered) | (pre_q & ~covered);

  // STAGE A ELIGIBILITY
  // pre is an engine's eligibility if the decision in stage B passes it over,
  // alt if that decision covers it. Its eligibility there is rotated by the
  // span into the base of the new decision, which is the pointer.
  engine_mask_t pre;
  engine_mask_t alt;
  engine_mask_t stage_b_eligible;
  engine_mask_t pre_rotated;
  engine_mask_t alt_rotated;

  assign stage_b_eligible = rotate_down(eligible, engine_idx_t'(span_q));

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      pre[e] = enable_i[e] && (ready_i[e] > ready_t'(decision_q[e]));
      alt[e] = enable_i[e] && ({1'b0, ready_i[e]} > {1'b0, ready_t'(decision_q[e])} + 1'b1);
    end
  end

  assign pre_rotated = rotate_down(pre, pointer_q);
  assign alt_rotated = rotate_down(alt, pointer_q) | (pre_rotated & ~stage_b_eligible);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q       <= '0;
      alt_q       <= '0;
      pre_count_q <= '0;
      alt_count_q <= '0;
      pre_total_q <= '0;
      base_q      <= '0;
    end else begin
      pre_q       <= pre_rotated;
      alt_q       <= alt_rotated;
      pre_count_q <= prefix_count(pre_rotated);
      alt_count_q <= prefix_count(alt_rotated);
      pre_total_q <= total_count(pre_rotated);
      base_q      <= pointer_q;
    end
  end

  // STAGE B RANK
  // The decision starts at position span. Positions from there up count the
  // pre engines from the span, and positions below it come after all of those.
  count_t       skipped;
  rank_t        limit_high;
  rank_t        limit_low;
  engine_mask_t granted;

  always_comb begin
    skipped = '0;
    for (int j = 0; j < NUM_ENGINES; j++) begin
      if (COUNT_BITS'(j) == span_q) begin
        skipped = pre_count_q[j];
      end
    end
    if (span_q == COUNT_BITS'(NUM_ENGINES)) begin
      skipped = pre_total_q;
    end
  end

  assign limit_high = rank_t'(allowance_i) + rank_t'(skipped);
  assign limit_low  = limit_high - rank_t'(pre_total_q);

  always_comb begin
    for (int j = 0; j < NUM_ENGINES; j++) begin
      if (covered[j]) begin
        granted[j] = alt_q[j] && (rank_t'(alt_count_q[j]) < limit_low);
      end else begin
        granted[j] = pre_q[j] && (rank_t'(pre_count_q[j]) < limit_high);
      end
    end
  end

  // POINTER
  // The last engine granted is the highest covered position granted, or the
  // highest position granted when none is covered.
  engine_mask_t granted_covered;
  engine_idx_t  last_covered;
  engine_idx_t  last_any;
  engine_idx_t  last;
  logic         any_granted;
  engine_idx_t  pointer_d;
  count_t       span_d;

  assign granted_covered = granted & covered;

  always_comb begin
    last_covered = '0;
    last_any = '0;
    for (int j = 0; j < NUM_ENGINES; j++) begin
      if (granted_covered[j]) begin
        last_covered = engine_idx_t'(j);
      end
      if (granted[j]) begin
        last_any = engine_idx_t'(j);
      end
    end
  end

  assign last = (granted_covered != '0) ? last_covered : last_any;
  assign any_granted = granted != '0;
  assign pointer_d = any_granted ? base_q + last + 1'b1 : pointer_q;
  assign span_d = any_granted ? count_t'(engine_idx_t'(last - engine_idx_t'(span_q))) + 1'b1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
      pointer_q  <= '0;
      span_q     <= '0;
    end else begin
      decision_q <= rotate_up(granted, base_q);
      pointer_q  <= pointer_d;
      span_q     <= span_d;
    end
  end

  assign decision_o = decision_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `HM_ASSERT(select_span_in_range, span_q <= COUNT_BITS'(NUM_ENGINES))
  `HM_ASSERT(select_pointer_after_span, pointer_q == base_q + engine_idx_t'(span_q))
  `HM_ASSERT(select_within_allowance, total_count(granted) <= allowance_i)
  `HM_ASSERT(select_granted_eligible, (granted & ~eligible) == '0)
  `HM_COVER(select_wrapped, any_granted && granted_covered != '0 && (granted & ~covered) != '0)
  `HM_COVER(select_full_ring, span_q == COUNT_BITS'(NUM_ENGINES))
`endif

endmodule
