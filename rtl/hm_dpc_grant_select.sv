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

  // Every vector is indexed by engine. Counts run from engine 0, and some take
  // the engines below the base one whole ring later, so they reach 2N - 1.
  localparam int unsigned RING_BITS = $clog2(2 * NUM_ENGINES);
  localparam int unsigned RANK_BITS = RING_BITS + 2;  // signed
  localparam int unsigned LOCAL_BITS = $clog2(GROUP_ENGINES);

  typedef logic [RING_BITS-1:0] ring_count_t;
  typedef logic [NUM_ENGINES-1:0][RING_BITS-1:0] ring_counts_t;
  typedef logic [NUM_GROUPS-1:0][COUNT_BITS-1:0] group_counts_t;
  typedef logic [LOCAL_BITS-1:0] local_t;
  typedef logic [NUM_ENGINES-1:0][LOCAL_BITS-1:0] local_counts_t;
  typedef logic [1:0][RING_BITS-1:0] ring_pair_t;
  typedef logic [NUM_GROUPS-1:0][1:0][RING_BITS-1:0] group_offsets_t;
  typedef logic signed [RANK_BITS-1:0] rank_t;

  // COUNTS
  function automatic count_t total_count(engine_mask_t vector);
    count_t total;
    total = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      total = total + count_t'(vector[e]);
    end
    return total;
  endfunction

  // Element e counts the set bits below e in its own group.
  function automatic local_counts_t local_count(engine_mask_t vector);
    local_counts_t counts;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int k = 0; k < GROUP_ENGINES; k++) begin
        counts[g*GROUP_ENGINES+k] = '0;
        for (int i = 0; i < k; i++) begin
          counts[g*GROUP_ENGINES+k] = counts[g*GROUP_ENGINES+k] + local_t'(vector[g*GROUP_ENGINES+i]);
        end
      end
    end
    return counts;
  endfunction

  // Element [g][0] counts the set bits of the groups below g, and [g][1] adds
  // the whole vector to it.
  function automatic group_offsets_t group_offset(engine_mask_t vector);
    group_offsets_t offsets;
    group_counts_t  totals;
    count_t         total;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      totals[g] = '0;
      for (int k = 0; k < GROUP_ENGINES; k++) begin
        totals[g] = totals[g] + count_t'(vector[g*GROUP_ENGINES+k]);
      end
    end
    total = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      total = total + totals[g];
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      offsets[g][0] = '0;
      for (int h = 0; h < g; h++) begin
        offsets[g][0] = offsets[g][0] + ring_count_t'(totals[h]);
      end
      offsets[g][1] = offsets[g][0] + ring_count_t'(total);
    end
    return offsets;
  endfunction

  // Element e counts the set bits below e, and the whole vector again when e
  // is below the base.
  function automatic ring_counts_t ring_count(local_counts_t counts, group_offsets_t offsets,
                                              engine_mask_t below_base);
    ring_counts_t result;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int k = 0; k < GROUP_ENGINES; k++) begin
        result[g*GROUP_ENGINES+k] = ring_count_t'(counts[g*GROUP_ENGINES+k])
            + offsets[g][below_base[g*GROUP_ENGINES+k]];
      end
    end
    return result;
  endfunction

  // Bit e is set when any bit from e upwards is set.
  function automatic engine_mask_t at_or_above(engine_mask_t vector);
    engine_mask_t result;
    result = vector;
    for (int k = 1; k < NUM_ENGINES; k = k * 2) begin
      result = result | (result >> k);
    end
    return result;
  endfunction

  // Bit e is set when every bit from 0 up to e is set.
  function automatic engine_mask_t lowest_run(engine_mask_t vector);
    engine_mask_t result;
    result[0] = vector[0];
    for (int e = 1; e < NUM_ENGINES; e++) begin
      result[e] = result[e-1] && vector[e];
    end
    return result;
  endfunction

  // STATE
  // The pointer is kept as the mask of the engines below it, whose top bit is
  // always clear. The decision in stage B starts at the pointer, and the one
  // before it covered the engines in covered_q.
  engine_mask_t                     decision_q;  // D(t-2) in stage A of D(t)
  logic           [NUM_ENGINES-2:0] below_q;
  logic           [NUM_ENGINES-2:0] base_below_q;  // below_q of the decision before
  engine_mask_t                     covered_q;
  logic                             base_before_q;  // base below the pointer
  engine_mask_t                     pre_q;
  engine_mask_t                     alt_q;
  ring_counts_t                     pre_count_q;
  ring_count_t                      pre_total_q;
  local_counts_t                    alt_local_q;
  group_offsets_t                   alt_offset_q;
  ring_pair_t                       covered_offset_q;  // by base_before_q

  // STAGE B ELIGIBILITY
  // The previous decision took every eligible engine it covered, so covered
  // engines hold the eligibility after it.
  engine_mask_t                     below;
  engine_mask_t                     base_below;
  engine_mask_t                     eligible;

  assign below = {1'b0, below_q};
  assign base_below = {1'b0, base_below_q};
  assign eligible = (alt_q & covered_q) | (pre_q & ~covered_q);

  // STAGE A ELIGIBILITY
  // pre is an engine's eligibility if the decision in stage B passes it over,
  // alt if that decision covers it. The pointer of that decision is the base
  // of the new one, and the engines below it are counted apart.
  engine_mask_t pre;
  engine_mask_t surplus;
  engine_mask_t alt;
  count_t       pre_total;
  count_t       pre_below;
  count_t       alt_below;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      pre[e] = enable_i[e] && (ready_i[e] > ready_t'(decision_q[e]));
      surplus[e] = enable_i[e] && ({1'b0, ready_i[e]} > {1'b0, ready_t'(decision_q[e])} + 1'b1);
    end
  end

  assign alt = surplus | (pre & ~eligible);
  assign pre_total = total_count(pre);
  assign pre_below = total_count(pre & below);
  assign alt_below = total_count(alt & below);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q            <= '0;
      alt_q            <= '0;
      base_below_q     <= '0;
      pre_count_q      <= '0;
      pre_total_q      <= '0;
      alt_local_q      <= '0;
      alt_offset_q     <= '0;
      covered_offset_q <= '0;
    end else begin
      pre_q <= pre;
      alt_q <= alt;
      base_below_q <= below_q;
      pre_count_q <= ring_count(local_count(pre), group_offset(pre), '0);
      pre_total_q <= ring_count_t'(pre_total);
      alt_local_q <= local_count(alt);
      alt_offset_q <= group_offset(alt);
      covered_offset_q[0] <= ring_count_t'(pre_below) - ring_count_t'(alt_below);
      covered_offset_q[1] <= ring_count_t'(pre_below) - ring_count_t'(alt_below) + ring_count_t'(pre_total);
    end
  end

  // STAGE B RANK
  // The order starts at the pointer, with the engines that were not covered
  // first. Every rank is a count less the pre count at the pointer: the pre
  // count of an engine below the pointer takes one ring more, and a covered
  // engine counts its alt engines from the base after the pre engines from
  // the pointer round to the base. The alt counts get their group offsets
  // here, beside the select at the pointer, to keep that sum out of stage A.
  engine_mask_t start;
  ring_counts_t alt_count;
  ring_count_t  skipped;
  engine_mask_t granted;

  assign start = ~below & {below_q, 1'b1};
  assign alt_count = ring_count(alt_local_q, alt_offset_q, base_below);

  always_comb begin
    skipped = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      skipped = skipped | (start[e] ? pre_count_q[e] : '0);
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      rank_t rank;
      if (covered_q[e]) begin
        rank = rank_t'(alt_count[e]) + rank_t'(covered_offset_q[base_before_q]) - rank_t'(skipped);
      end else begin
        rank = rank_t'(pre_count_q[e]) + (below[e] ? rank_t'(pre_total_q) : '0) - rank_t'(skipped);
      end
      granted[e] = eligible[e] && (rank < rank_t'(allowance_i));
    end
  end

  // POINTER
  // The last engine granted is the highest one below the pointer, or the
  // highest one when none is below it. The next decision covers the engines
  // from the pointer round to that one, and it starts above the pointer
  // unless it wraps or nothing is granted.
  engine_mask_t                   granted_below;
  logic                           any_granted;
  logic                           any_below;
  logic                           wrap;
  engine_mask_t                   up_to_last;
  logic         [NUM_ENGINES-2:0] below_d;
  engine_mask_t                   below_held;
  engine_mask_t                   covered_d;

  assign granted_below = granted & below;
  assign any_granted = granted != '0;
  assign any_below = granted_below != '0;
  assign up_to_last = any_below ? at_or_above(granted_below) : at_or_above(granted);
  assign wrap = !any_below && granted[NUM_ENGINES-1];
  assign below_d = wrap ? '0 : up_to_last[NUM_ENGINES-2:0];
  assign covered_d = any_below ? ~below | up_to_last : ~below & up_to_last;

  // A held mask is rebuilt from its lowest run of ones. That changes no valid
  // mask, and a corrupted one is cleared in one cycle, which the grant proofs
  // by induction rely on.
  assign below_held = lowest_run(below);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q    <= '0;
      below_q       <= '0;
      covered_q     <= '0;
      base_before_q <= 1'b0;
    end else begin
      decision_q    <= granted;
      below_q       <= any_granted ? below_d : below_held[NUM_ENGINES-2:0];
      covered_q     <= any_granted ? covered_d : '0;
      base_before_q <= any_granted && !any_below && !granted[NUM_ENGINES-1];
    end
  end

  assign decision_o = decision_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  engine_idx_t  pointer;
  engine_mask_t expected;

  assign pointer = engine_idx_t'($countones(below));

  always_comb begin
    count_t taken;
    taken    = '0;
    expected = '0;
    for (int k = 0; k < NUM_ENGINES; k++) begin
      engine_idx_t e;
      e = pointer + engine_idx_t'(k);
      if (eligible[e] && taken < allowance_i) begin
        expected[e] = 1'b1;
        taken = taken + 1'b1;
      end
    end
  end

  `HM_ASSERT(select_pointer_mask, below_held == below)
  `HM_ASSERT(select_base_before, base_before_q == ((below & ~base_below) != '0))
  `HM_ASSERT(select_alt_within_pre, (alt & ~pre) == '0)
  `HM_ASSERT(select_first_eligible, granted == expected)
  `HM_COVER(select_wrapped, any_below && (granted & ~below) != '0)
  `HM_COVER(select_full_ring, covered_q == '1 && granted != '0)
  `HM_COVER(select_base_before_covered, base_before_q && (granted & covered_q) != '0)
  `HM_COVER(select_covered_granted, (granted & covered_q) != '0 && (granted & ~covered_q) != '0)
`endif

endmodule
