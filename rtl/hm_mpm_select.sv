// Phase set of the selector: the run of the command's k, its checks and the repaired set.
`include "hm_assert.svh"

module hm_mpm_select
  import hm_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  nph_t                                         nph_i,
    input  phase_mask_t                                  active_i,
    input  phase_idx_t                                   edge_phase_i,
    input  phase_mask_t                                  des_mask_i,
    input  run_masks_t                                   masks_i,
    input  phase_mask_t                                  pwm_i,
    input  phase_mask_t                                  stuck_i,
    input  phase_mask_t                                  can_rise_i,
    input  phase_mask_t                                  can_rise_later_i,
    input  phase_mask_t                                  spent_i,
    input  phase_mask_t                                  passed_i,
    input  phase_mask_t                                  forced_fall_i,
    input  phase_mask_t                                  forced_fine_i,
    input  phase_mask_t                                  leaving_i,
    input  logic                                         rise_block_i,
    input  logic                                         head_due_i,
    input  logic                                         window_start_i,
    input  logic                                         des_high_i,
    input  logic                                         des_fine_i,
    input  logic                                         des_high_next_i,
    input  logic                                         rem_ok_i,
    input  logic                                         rem_ok_fine_i,
    input  logic                                         none_i,
    input  run_k_t                                       run_k_i,
    output phase_mask_t                                  pwm_o,
    output logic                                         refused_o,
    output logic                                         crowd_o,
    output logic                                         short_o
);

  localparam int unsigned COUNT_BITS = PHASE_BITS + 1;
  localparam int unsigned SUM_BITS = COUNT_BITS + 1;

  typedef logic [PHASE_BITS-1:0] slot_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [SUM_BITS-1:0] sum_t;

  // Number of set bits, saturated at three, by a tree of two-bit adders.
  function automatic logic [1:0] count_to_three(phase_mask_t bits);
    logic [NUM_PHASES-1:0][1:0] level;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      level[p] = {1'b0, bits[p]};
    end
    for (int unsigned width = NUM_PHASES; width > 1; width = width / 2) begin
      for (int unsigned i = 0; i < width / 2; i++) begin
        logic [2:0] sum;
        sum = {1'b0, level[2*i]} + {1'b0, level[2*i+1]};
        level[i] = (sum > 3'd3) ? 2'd3 : sum[1:0];
      end
    end
    return level[0];
  endfunction

  // Set bits from the start phase up to each other phase in rotation order, by a prefix over two
  // turns of the ring that restarts at the start phase. The start phase itself gets the count of
  // the whole ring, which no caller reads because its bit is always clear.
  function automatic count_t [NUM_PHASES-1:0] count_from(phase_mask_t bits, phase_mask_t start);
    count_t [2*NUM_PHASES-1:0] upto;
    logic   [2*NUM_PHASES-1:0] opened;
    count_t [  NUM_PHASES-1:0] below;
    for (int unsigned j = 0; j < 2 * NUM_PHASES; j++) begin
      upto[j]   = count_t'(bits[j%NUM_PHASES]);
      opened[j] = start[j%NUM_PHASES];
    end
    for (int unsigned span = 1; span < NUM_PHASES; span = span * 2) begin
      for (int j = 2 * NUM_PHASES - 1; j >= int'(span); j--) begin
        if (!opened[j]) begin
          upto[j] = upto[j] + upto[j-int'(span)];
        end
        opened[j] = opened[j] || opened[j-int'(span)];
      end
    end
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      below[p] = upto[p+NUM_PHASES-1];
    end
    return below;
  endfunction

  function automatic count_t count_all(phase_mask_t bits);
    count_t total;
    total = '0;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      total = total + count_t'(bits[p]);
    end
    return total;
  endfunction

  // SPENT PHASES
  // A low phase that is spent rises only in the last step of the repaired set, after every other
  // phase that may rise, so a run set that wants it is refused. It still counts among the phases
  // that may be high. The marks do not act on E.
  phase_mask_t rise_open;  // low phases other than E that may rise in the next cycle
  phase_mask_t rise_fresh;
  phase_mask_t rise_spent;

  assign rise_open = active_i & ~pwm_i & can_rise_i & ~leaving_i & ~des_mask_i &
                     {NUM_PHASES{!rise_block_i}};
  assign rise_fresh = rise_open & ~spent_i;
  assign rise_spent = rise_open & spent_i;

  // RUN SET
  // D+1 to D+k-1 are high. The head D+k rises once D is low or once it must rise to fall by the
  // end of its own window, and apart from k = 1 never only because a window starts. For k+1
  // with a small L that phase would be D+k+1 of k, so a step back to k inside the window would
  // take it down again after a short extra pulse. At k = 1 the head is E of k = 0, which rises
  // at the window start, so the two share that rise. At k = N-1 the head always rises at once.
  // D+k+1 stays high when D is low and the count allows, and no phase inside its minimum on-time
  // is dropped. The set is taken when its rises meet the minimum off-time, a head that waits
  // could still rise by the next window start, its count is at most k+1 and the phase at D+k+1
  // can rise at the next window start.
  // The set is built for both outcomes of the designated decision, which arrives late from
  // hm_lsb, and the outcome picks one at the end.
  logic top_tail;
  logic top_rem_ok;
  logic [1:0] run_ok;
  phase_mask_t [1:0] run_set;

  assign top_tail = run_k_i.tail;
  assign top_rem_ok = des_fine_i ? rem_ok_fine_i : rem_ok_i;

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_run
    logic des_stays;

    assign des_stays = (outcome == 1);

    always_comb begin
      phase_mask_t want;
      phase_mask_t head_mask;
      phase_mask_t k_mask;
      phase_mask_t next_mask;
      phase_mask_t beyond;
      phase_mask_t near;
      logic rises_ok;
      logic head_ok;
      logic keep;
      logic [1:0] extra_beyond;
      logic [2:0] extra_sum;
      logic [1:0] extra;

      // At k = N-1 with more than one phase the run keeps the rises of k = N-2: the head is at
      // N-2 and rises at once, and the phase at N-1 is the tail, raised only when D is low.
      want = '0;
      head_mask = '0;
      k_mask = '0;
      rises_ok = 1'b1;
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        if (active_i[p]) begin
          if (des_mask_i[p]) begin
            want[p] = des_stays;
          end else if (masks_i.below[p] ||
                       (masks_i.at_k[p] &&
                        (top_tail ? !des_stays :
                         (!des_stays || pwm_i[p] || head_due_i ||
                          (run_k_i.one && window_start_i))))) begin
            want[p] = 1'b1;
            if (pwm_i[p] ? forced_fall_i[p] : !rise_fresh[p]) begin
              rises_ok = 1'b0;
            end
          end else if (masks_i.at_k[p] && !top_tail) begin
            if (!can_rise_later_i[p]) begin
              rises_ok = 1'b0;
            end
          end else if (masks_i.after[p]) begin
            head_mask[p] = 1'b1;
          end
          if (!des_mask_i[p] && masks_i.at_k[p]) begin
            k_mask[p] = 1'b1;
          end
        end
      end

      // Positions 1 to k-1 are always wanted, so the count is k-1 plus the phases wanted or
      // stuck at D and from the head on, which only needs counting up to three. Past the head
      // only stuck phases count, so that tree is built without the late D and head decisions.
      // Each position holds one active phase, so D and the head add one at most.
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        beyond[p] = active_i[p] && !des_mask_i[p] && masks_i.beyond[p];
        near[p]   = active_i[p] && (des_mask_i[p] || masks_i.at_k[p]);
      end
      extra_beyond = count_to_three(stuck_i & beyond);
      extra_sum = {1'b0, extra_beyond} + 3'(|((want | stuck_i) & near & des_mask_i)) +
                  3'(|((want | stuck_i) & near & ~des_mask_i));
      extra = (extra_sum > 3'd3) ? 2'd3 : extra_sum[1:0];

      keep = |(head_mask & pwm_i & ~forced_fall_i & ~stuck_i) && !des_stays &&
             (!run_k_i.zero || !none_i) && (run_k_i.zero ? (extra == 2'd0) : (extra <= 2'd1));
      run_set[outcome] = want | stuck_i | (keep ? head_mask : '0);

      // The phase that must rise at the next window start is the one after the head, at k = N-1
      // the tail, and at one phase D itself. When D falls now the fine code decides that last
      // check, and it is applied after the outcome is known.
      next_mask = top_tail ? k_mask : head_mask;
      if (run_k_i.top_single) begin
        if (des_stays || des_high_i) begin
          head_ok = 1'b1;
        end else begin
          head_ok = |(can_rise_later_i & des_mask_i);
        end
      end else if (|(next_mask & run_set[outcome])) begin
        head_ok = 1'b1;
      end else if (|(next_mask & pwm_i)) begin
        head_ok = |(next_mask & forced_fine_i) ? rem_ok_fine_i : rem_ok_i;
      end else if (|next_mask) begin
        head_ok = |(next_mask & can_rise_later_i);
      end else begin
        head_ok = 1'b1;
      end
      if (run_k_i.zero && none_i) begin
        head_ok = 1'b1;
      end

      run_ok[outcome] = run_k_i.fits && rises_ok && head_ok &&
                        (run_k_i.zero ? (extra <= 2'd1) : (extra <= 2'd2));
      if ((outcome == 0) && (nph_i == '0) && des_high_i && !top_rem_ok && !none_i) begin
        run_ok[outcome] = 1'b0;
      end
    end
  end

  // REPAIRED SET
  // Taken when the run set is not. E and the stuck phases stay, then the other high phases that
  // may stay up to k+1, then the low phases that may rise up to k, the spent ones after the
  // others, each group in rotation order from E. The rank of a phase is counted from E around
  // the ring, and the rank plus the phases that come before its group is compared with a limit
  // taken from k. This keeps a rotation of the masks and a subtract from k off the path from the
  // phase states. The two outcomes differ only in E, which moves each limit by one, so they
  // share the sums. A rise is taken while all the high phases that may stay, E and the rises
  // before it stay below k, which needs no count of the high phases actually kept. A spent rise
  // also counts every fresh one.
  phase_mask_t stuck_others;
  phase_mask_t hold_free;
  phase_mask_t stay_free;
  count_t [NUM_PHASES-1:0] stay_below;
  count_t [NUM_PHASES-1:0] rise_below;
  count_t [NUM_PHASES-1:0] spent_below;
  count_t stuck_count;
  count_t hold_count;
  count_t k_count;
  count_t fresh_count;  // high phases that may stay and fresh rises
  phase_mask_t [1:0] repaired;

  assign stuck_others = stuck_i & ~des_mask_i;
  assign hold_free = active_i & pwm_i & ~forced_fall_i & ~des_mask_i;
  assign stay_free = hold_free & ~stuck_i;
  assign stay_below = count_from(stay_free, des_mask_i);
  assign rise_below = count_from(rise_fresh, des_mask_i);
  assign spent_below = count_from(rise_spent, des_mask_i);
  assign stuck_count = count_all(stuck_others);
  assign hold_count = count_all(hold_free);
  assign k_count = count_t'(run_k_i.k);
  assign fresh_count = count_all(hold_free | rise_fresh);

  sum_t [NUM_PHASES-1:0] stay_ahead;
  sum_t [NUM_PHASES-1:0] rise_ahead;
  sum_t [NUM_PHASES-1:0] spent_ahead;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      stay_ahead[p] = sum_t'(stay_below[p]) + sum_t'(stuck_count);
      rise_ahead[p] = sum_t'(rise_below[p]) + sum_t'(hold_count);
      spent_ahead[p] = sum_t'(spent_below[p]) + sum_t'(fresh_count);
    end
  end

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_repair
    sum_t stay_limit;
    sum_t rise_limit;
    phase_mask_t chosen;

    assign stay_limit = (outcome == 0) ? sum_t'(run_k_i.plus) : sum_t'(run_k_i.k);
    assign rise_limit = (outcome == 0) ? sum_t'(run_k_i.k) : sum_t'(run_k_i.less);

    always_comb begin
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        chosen[p] = (stay_free[p] && (stay_ahead[p] < stay_limit)) ||
                    (rise_fresh[p] && (rise_ahead[p] < rise_limit)) ||
                    (rise_spent[p] && (spent_ahead[p] < rise_limit));
      end
    end

    assign repaired[outcome] = stuck_others | chosen;
  end

  // E gives way to the stuck phases once they alone fill k+1, and waits past its T while the
  // other phases that may be high cannot make k without it. The phases that may stay and those
  // that may rise are disjoint, so one count of both is compared with k.
  assign crowd_o = stuck_count > k_count;
  // A passed phase is one of those that may stay, and there is at most one, so leaving it out
  // moves the bound by one instead of masking the count.
  count_t free_all;
  logic passed_free;

  assign free_all = count_all(hold_free | rise_open);
  assign passed_free = |(passed_i & hold_free);
  assign short_o = passed_free ? (free_all <= k_count) : (free_all < k_count);

  // NEXT PHASE STATES
  phase_mask_t [1:0] pwm_by_outcome;

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_next
    always_comb begin
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        if (des_mask_i[p]) begin
          pwm_by_outcome[outcome][p] = (outcome == 1);
        end else if (run_ok[outcome]) begin
          pwm_by_outcome[outcome][p] = run_set[outcome][p];
        end else begin
          pwm_by_outcome[outcome][p] = repaired[outcome][p];
        end
      end
    end
  end

  assign pwm_o = pwm_by_outcome[des_high_next_i];
  assign refused_o = !run_ok[des_high_next_i];

  // A spent low phase rises only in the repaired set, where the other phases cannot make k.
  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_spent_rise
    `HM_ASSERT(mpm_spent_rise,
               ((pwm_by_outcome[outcome] & rise_spent) == '0) ||
               (!run_ok[outcome] && (sum_t'(fresh_count) + sum_t'(outcome) < sum_t'(run_k_i.k))))
  end

  `HM_COVER(mpm_spent_raised, (pwm_o & rise_spent) != '0)

  // ASSERTIONS
`ifndef SYNTHESIS
  // Bit i of the result is the phase at rotation distance i from the origin.
  function automatic phase_mask_t turn_from(phase_mask_t bits, phase_idx_t origin);
    phase_mask_t turned;
    for (int unsigned i = 0; i < NUM_PHASES; i++) begin
      turned[i] = bits[origin+phase_idx_t'(i)];
    end
    return turned;
  endfunction

  function automatic phase_mask_t turn_back(phase_mask_t turned, phase_idx_t origin);
    phase_mask_t bits;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      bits[p] = turned[phase_idx_t'(p)-origin];
    end
    return bits;
  endfunction

  function automatic count_t [NUM_PHASES-1:0] count_below(phase_mask_t bits);
    count_t [NUM_PHASES-1:0] below;
    below[0] = '0;
    for (int unsigned p = 1; p < NUM_PHASES; p++) begin
      below[p] = below[p-1] + count_t'(bits[p-1]);
    end
    return below;
  endfunction

  // Reference repaired set, with the masks turned so that bit i is the phase at distance i from
  // E, ranked in that order, compared with the room left under k+1 or k and turned back.
  phase_mask_t stay_turned;
  phase_mask_t rise_turned;
  phase_mask_t spent_turned;
  count_t [NUM_PHASES-1:0] stay_rank;
  count_t [NUM_PHASES-1:0] rise_rank;
  count_t [NUM_PHASES-1:0] spent_rank;
  count_t rise_count;

  assign rise_count = count_all(rise_fresh);
  assign stay_turned = turn_from(stay_free, edge_phase_i);
  assign rise_turned = turn_from(rise_fresh, edge_phase_i);
  assign spent_turned = turn_from(rise_spent, edge_phase_i);
  assign stay_rank   = count_below(stay_turned);
  assign rise_rank   = count_below(rise_turned);
  assign spent_rank  = count_below(spent_turned);

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_repair_turned
    count_t fixed;
    count_t held;
    count_t stay_room;
    count_t rise_room;
    count_t spent_room;
    phase_mask_t chosen_turned;
    phase_mask_t repaired_turned;

    assign fixed = stuck_count + count_t'(outcome);
    assign held = hold_count + count_t'(outcome);
    assign stay_room = (k_count + 1'b1 > fixed) ? k_count + 1'b1 - fixed : '0;
    assign rise_room = (k_count > held) ? k_count - held : '0;
    assign spent_room = (rise_room > rise_count) ? rise_room - rise_count : '0;

    always_comb begin
      for (int unsigned i = 0; i < NUM_PHASES; i++) begin
        chosen_turned[i] = (stay_turned[i] && (stay_rank[i] < stay_room)) ||
                           (rise_turned[i] && (rise_rank[i] < rise_room)) ||
                           (spent_turned[i] && (spent_rank[i] < spent_room));
      end
    end

    assign repaired_turned = stuck_others | turn_back(chosen_turned, edge_phase_i);

    `HM_ASSERT(mpm_repaired_order, repaired[outcome] == repaired_turned)
  end
`endif

  // The repaired set holds k or k+1 phases unless E and the stuck phases exceed k+1 or too few
  // phases may be high.
  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_repair_count
    count_t repaired_count;
    count_t free_count;

    assign repaired_count = count_all(repaired[outcome]) + count_t'(outcome);
    assign free_count = hold_count + count_t'(outcome) + count_all(rise_open);

    `HM_ASSERT(mpm_repaired_count,
               (stuck_count + count_t'(outcome) > k_count + 1'b1) || (free_count < k_count) ||
               (repaired_count == k_count) || (repaired_count == k_count + 1'b1))
  end

endmodule
