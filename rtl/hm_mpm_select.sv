// Candidate phase counts of the selector: the run built for every k, its checks and the choice.
`include "hm_assert.svh"

module hm_mpm_select
  import hm_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  nph_t                                         nph_i,
    input  phase_mask_t                                  active_i,
    input  phase_mask_t                                  des_mask_i,
    input  logic        [NUM_PHASES-1:0][PHASE_BITS-1:0] rel_i,
    input  phase_mask_t                                  pwm_i,
    input  phase_mask_t                                  can_fall_i,
    input  phase_mask_t                                  can_rise_i,
    input  phase_mask_t                                  can_rise_later_i,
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
    input  logic        [PHASE_BITS-1:0]                 k_i,
    input  logic        [PHASE_BITS-1:0]                 k_prev_i,
    output phase_mask_t                                  pwm_o,
    output logic        [PHASE_BITS-1:0]                 k_o,
    output logic                                         no_candidate_o,
    output phase_mask_t                                  own_set_o,
    output logic                                         own_ahead_ok_o,
    output logic                                         own_count_ok_o
);

  localparam int unsigned COUNT_BITS = PHASE_BITS + 1;

  typedef logic [PHASE_BITS-1:0] slot_t;
  typedef logic [COUNT_BITS-1:0] count_t;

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

  // FEASIBLE PHASE COUNTS
  // Every candidate k is built and checked in parallel. D+1 to D+k-1 are high. The head D+k
  // rises once D is low or once it must rise to fall by the end of its own window, and apart
  // from k = 1 never only because a window starts. For k+1 with a small L that phase would be
  // D+k+1 of k, so a step back to k inside the window would take it down again after a short
  // extra pulse. At k = 1 the head is E of k = 0, which rises at the window start, so the two
  // share that rise. At k = N-1 the head always rises at once. D+k+1 stays high when D is low
  // and the count allows, and no candidate drops a phase inside its minimum on-time. A candidate
  // is feasible when its rises meet the minimum off-time, its count is at most k+1 and the phase
  // at D+k+1 can rise at the next window start.
  // The candidates are built for both outcomes of the designated decision, which arrives late
  // from hm_lsb, and the outcome picks one set at the end.
  slot_t k_last;
  phase_mask_t stuck;
  logic top_rem_ok;
  logic [1:0][NUM_PHASES-1:0] feasible;
  logic [1:0][NUM_PHASES-1:0] ahead_ok;
  logic [1:0][NUM_PHASES-1:0] count_ok;
  phase_mask_t [1:0][NUM_PHASES-1:0] next_by_k;

  assign k_last = slot_t'((1 << int'(nph_i)) - 1);
  assign top_rem_ok = des_fine_i ? rem_ok_fine_i : rem_ok_i;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      stuck[p] = active_i[p] && pwm_i[p] && !can_fall_i[p] && !forced_fall_i[p];
    end
  end

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_outcome
    logic des_stays;

    assign des_stays = (outcome == 1);

    always_comb begin
      for (int unsigned kc = 0; kc < NUM_PHASES; kc++) begin
        phase_mask_t want;
        phase_mask_t head_mask;
        phase_mask_t kc_mask;
        phase_mask_t next_mask;
        logic top_tail;
        logic rises_ok;
        logic head_ok;
        logic keep;
        phase_mask_t beyond;
        phase_mask_t near;
        logic [1:0] extra_beyond;
        logic [2:0] extra_sum;
        logic [1:0] extra;

        // At k = N-1 with more than one phase the run keeps the rises of k = N-2: the head is
        // at N-2 and rises at once, and the phase at N-1 is the tail, raised only when D is low.
        top_tail = (slot_t'(kc) == k_last) && (nph_i != '0);
        want = '0;
        head_mask = '0;
        kc_mask = '0;
        rises_ok = 1'b1;
        for (int unsigned p = 0; p < NUM_PHASES; p++) begin
          if (active_i[p]) begin
            if (des_mask_i[p]) begin
              want[p] = des_stays;
            end else if ((int'(rel_i[p]) < int'(kc)) ||
                         ((int'(rel_i[p]) == int'(kc)) &&
                          (top_tail ? !des_stays :
                           (!des_stays || pwm_i[p] || head_due_i ||
                            ((kc == 1) && window_start_i))))) begin
              want[p] = 1'b1;
              if (pwm_i[p] ? forced_fall_i[p] : !(can_rise_i[p] && !leaving_i[p] && !rise_block_i)) begin
                rises_ok = 1'b0;
              end
            end else if ((int'(rel_i[p]) == int'(kc)) && !top_tail) begin
              if (!can_rise_later_i[p]) begin
                rises_ok = 1'b0;
              end
            end else if (int'(rel_i[p]) == int'(kc) + 1) begin
              head_mask[p] = 1'b1;
            end
            if (!des_mask_i[p] && (int'(rel_i[p]) == int'(kc))) begin
              kc_mask[p] = 1'b1;
            end
          end
        end

        // Positions 1 to kc-1 are always wanted, so the count is kc-1 plus the phases wanted
        // or stuck at D and from the head on, which only needs counting up to three. Past the
        // head only stuck phases count, so that tree is built without the late D and head
        // decisions. Each position holds one active phase, so D and the head add one at most.
        for (int unsigned p = 0; p < NUM_PHASES; p++) begin
          beyond[p] = active_i[p] && !des_mask_i[p] && (int'(rel_i[p]) > int'(kc));
          near[p]   = active_i[p] && (des_mask_i[p] || (int'(rel_i[p]) == int'(kc)));
        end
        extra_beyond = count_to_three(stuck & beyond);
        extra_sum = {1'b0, extra_beyond} + 3'(|((want | stuck) & near & des_mask_i)) +
                    3'(|((want | stuck) & near & ~des_mask_i));
        extra = (extra_sum > 3'd3) ? 2'd3 : extra_sum[1:0];

        keep = |(head_mask & pwm_i & ~forced_fall_i & ~stuck) && !des_stays &&
               ((kc != 0) || !none_i) && ((kc == 0) ? (extra == 2'd0) : (extra <= 2'd1));
        next_by_k[outcome][kc] = want | stuck | (keep ? head_mask : '0);

        // The phase that must rise at the next window start is the one after the head, at
        // k = N-1 the tail, and at one phase D itself. When D falls now the fine code decides
        // that last check, and it is applied after the outcome is known.
        next_mask = top_tail ? kc_mask : head_mask;
        if ((slot_t'(kc) == k_last) && !top_tail) begin
          if (des_stays || des_high_i) begin
            head_ok = 1'b1;
          end else begin
            head_ok = |(can_rise_later_i & des_mask_i);
          end
        end else if (|(next_mask & next_by_k[outcome][kc])) begin
          head_ok = 1'b1;
        end else if (|(next_mask & pwm_i)) begin
          head_ok = |(next_mask & forced_fine_i) ? rem_ok_fine_i : rem_ok_i;
        end else if (|next_mask) begin
          head_ok = |(next_mask & can_rise_later_i);
        end else begin
          head_ok = 1'b1;
        end
        if ((kc == 0) && none_i) begin
          head_ok = 1'b1;
        end

        ahead_ok[outcome][kc] = head_ok;
        count_ok[outcome][kc] = (kc == 0) ? (extra <= 2'd1) : (extra <= 2'd2);
        feasible[outcome][kc] = (slot_t'(kc) <= k_last) && rises_ok && head_ok &&
                                ((kc == 0) ? (extra <= 2'd1) : (extra <= 2'd2));
      end
    end
  end

  // FALLBACK COUNT
  // When no candidate is feasible every phase keeps its state, which a maximum on-time cut of
  // phases raised together by a boost can bring below k. The applied k is then limited to what
  // the kept phases give, so the count stays legal.
  count_t kept_count;
  slot_t [1:0] k_fallback;

  always_comb begin
    kept_count = '0;
    for (int unsigned p = 0; p < NUM_PHASES; p++) begin
      kept_count = kept_count + count_t'(active_i[p] && pwm_i[p] && !forced_fall_i[p] &&
                                         !des_mask_i[p]);
    end
    k_fallback[0] = (kept_count == '0) ? '0 : slot_t'(kept_count - 1'b1);
    k_fallback[1] = slot_t'(kept_count);
  end

  // CHOOSE THE APPLIED K
  slot_t [1:0] k_choice;
  logic [1:0] none_choice;
  logic [1:0][NUM_PHASES-1:0] pick;  // the choice as one bit per candidate

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_choose
    logic [NUM_PHASES-1:0] ok;
    slot_t k_below;
    slot_t k_above;
    logic found_below;
    logic found_above;
    logic [NUM_PHASES-1:0] ok_below;
    logic [NUM_PHASES-1:0] ok_above;
    logic [NUM_PHASES-1:0] top_below;
    logic [NUM_PHASES-1:0] bottom_above;
    logic [NUM_PHASES-1:0] k_onehot;

    always_comb begin
      ok = feasible[outcome];
      if ((outcome == 0) && (nph_i == '0) && des_high_i && !top_rem_ok && !none_i) begin
        ok[k_last] = 1'b0;
      end

      // The same choice as a one-hot vector, so the phase states need no decoder.
      k_onehot = '0;
      k_onehot[k_i] = 1'b1;
      for (int unsigned kc = 0; kc < NUM_PHASES; kc++) begin
        ok_below[kc] = ok[kc] && (slot_t'(kc) < k_i);
        ok_above[kc] = ok[kc] && (slot_t'(kc) > k_i);
      end
      for (int unsigned kc = 0; kc < NUM_PHASES; kc++) begin
        top_below[kc] = ok_below[kc] && ((ok_below >> (kc + 1)) == '0);
        bottom_above[kc] = ok_above[kc] && ((ok_above << (NUM_PHASES - kc)) == '0);
      end
      if (ok[k_i]) begin
        pick[outcome] = k_onehot;
      end else if (k_i >= k_prev_i) begin
        pick[outcome] = (ok_below != '0) ? top_below : bottom_above;
      end else begin
        pick[outcome] = (ok_above != '0) ? bottom_above : top_below;
      end

      k_below = '0;
      k_above = '0;
      found_below = 1'b0;
      found_above = 1'b0;
      for (int unsigned kc = 0; kc < NUM_PHASES; kc++) begin
        if (ok[kc] && (slot_t'(kc) < k_i)) begin
          k_below = slot_t'(kc);
          found_below = 1'b1;
        end
      end
      for (int kc = NUM_PHASES - 1; kc >= 0; kc--) begin
        if (ok[kc] && (slot_t'(kc) > k_i)) begin
          k_above = slot_t'(kc);
          found_above = 1'b1;
        end
      end

      none_choice[outcome] = 1'b0;
      if (ok[k_i]) begin
        k_choice[outcome] = k_i;
      end else if (k_i >= k_prev_i) begin
        k_choice[outcome] = found_below ? k_below : k_above;
        none_choice[outcome] = !found_below && !found_above;
      end else begin
        k_choice[outcome] = found_above ? k_above : k_below;
        none_choice[outcome] = !found_below && !found_above;
      end
      if (none_choice[outcome]) begin
        k_choice[outcome] = k_fallback[outcome];
      end
    end
  end

  assign k_o = k_choice[des_high_next_i];
  assign no_candidate_o = none_choice[des_high_next_i];

  // The command's own candidate, for the invariant 1 checks of hm_mpm.
  assign own_set_o = next_by_k[des_high_next_i][k_i];
  assign own_ahead_ok_o = ahead_ok[des_high_next_i][k_i];
  assign own_count_ok_o = count_ok[des_high_next_i][k_i];

  // NEXT PHASE STATES
  phase_mask_t [1:0] pwm_by_outcome;

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_next
    always_comb begin
      for (int unsigned p = 0; p < NUM_PHASES; p++) begin
        if (des_mask_i[p]) begin
          pwm_by_outcome[outcome][p] = (outcome == 1);
        end else if (none_choice[outcome]) begin
          pwm_by_outcome[outcome][p] = pwm_i[p] && !forced_fall_i[p];
        end else begin
          pwm_by_outcome[outcome][p] = 1'b0;
          for (int unsigned kc = 0; kc < NUM_PHASES; kc++) begin
            pwm_by_outcome[outcome][p] = pwm_by_outcome[outcome][p] ||
                                         (pick[outcome][kc] && next_by_k[outcome][kc][p]);
          end
        end
      end
    end
  end

  assign pwm_o = pwm_by_outcome[des_high_next_i];

  // ASSERTIONS
  // The one-hot choice that drives the phase states names the applied k.
  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_pick
    `HM_ASSERT(mpm_pick_onehot,
               none_choice[outcome] || pick[outcome] == (
               {{(NUM_PHASES - 1) {1'b0}}, 1'b1} << k_choice[outcome]))
  end

endmodule
