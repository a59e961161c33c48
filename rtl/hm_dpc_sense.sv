// Droop sensor calibration, fault marking, minimum tree and minimum hold.
module hm_dpc_sense
  import hm_dpc_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  sense_cfg_t                                       cfg_i,
    input  logic          [NUM_SENSORS-1:0][SENSOR_BITS-1:0] sensor_code_i,
    input  sensor_mask_t                                     fault_clear_i,
    input  sensor_mask_t                                     min_hold_clear_i,
    output sensor_mask_t                                     below_range_o,
    output sensor_mask_t                                     code_valid_o,
    output logic                                             fault_event_o,
    output sense_status_t                                    status_o
);

  `include "hm_assert.svh"

  localparam int unsigned SUM_BITS = SENSOR_BITS + 2;
  localparam int unsigned RUN_BITS = $clog2(FAULT_RUN_CYCLES);
  localparam int unsigned TREE_LEVELS = $clog2(NUM_SENSORS);
  localparam int unsigned FIRST_LEVELS = TREE_LEVELS / 2;
  localparam int unsigned MID_NODES = NUM_SENSORS >> FIRST_LEVELS;
  localparam code_t CODE_MAX = '1;

  typedef logic signed [SUM_BITS-1:0] sum_t;
  typedef logic [RUN_BITS-1:0] run_t;

  function automatic code_t lower(code_t a, code_t b);
    return (b < a) ? b : a;
  endfunction

  // CALIBRATION AND RANGE
  // Each range test compares the raw code with a bound less the offset. The
  // bounds come from configuration flops alone, so the tests run beside the
  // offset adder and not after it, and hm_dpc_droop can use the below-range
  // flags on its fast path. Over the 9-bit sum they give exactly the tests on
  // the clamped code.
  sum_t         [NUM_SENSORS-1:0] raw;
  sum_t         [NUM_SENSORS-1:0] offset;
  sum_t         [NUM_SENSORS-1:0] sum;
  sensor_mask_t                   negative;
  sensor_mask_t                   overflow;
  sensor_mask_t                   below;
  sensor_mask_t                   above;
  sensor_mask_t                   faulty_q;
  code_t        [NUM_SENSORS-1:0] code;
  sensor_mask_t                   code_valid;

  always_comb begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      raw[s] = sum_t'({2'b00, sensor_code_i[s]});
      offset[s] = sum_t'(offset_t'(cfg_i.offset[s]));
      sum[s] = raw[s] + offset[s];
      negative[s] = raw[s] < -offset[s];
      overflow[s] = raw[s] > sum_t'({2'b00, CODE_MAX}) - offset[s];
      below[s] = (cfg_i.valid_low != '0) && (raw[s] < sum_t'({2'b00, cfg_i.valid_low}) - offset[s]);
      above[s] = !below[s] && (cfg_i.valid_high != CODE_MAX)
          && (raw[s] > sum_t'({2'b00, cfg_i.valid_high}) - offset[s]);

      if (below[s] || negative[s]) begin
        code[s] = '0;
      end else if (overflow[s]) begin
        code[s] = CODE_MAX;
      end else begin
        code[s] = code_t'(sum[s]);
      end
    end
  end

  assign code_valid = ~cfg_i.mask & ~faulty_q & ~above;

  // FAULTY SENSORS
  logic         [NUM_SENSORS-1:0][RUN_BITS-1:0] run_q;
  logic         [NUM_SENSORS-1:0][RUN_BITS-1:0] run_d;
  sensor_mask_t                                 counting;
  sensor_mask_t                                 fault_set;
  sensor_mask_t                                 faulty_d;
  logic                                         fault_event_q;

  assign counting = above & ~cfg_i.mask & ~faulty_q;

  always_comb begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      fault_set[s] = counting[s] && (run_q[s] == run_t'(FAULT_RUN_CYCLES - 1));
      run_d[s] = (counting[s] && !fault_set[s]) ? run_q[s] + 1'b1 : '0;
    end
  end

  assign faulty_d = fault_set | (faulty_q & ~fault_clear_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= '0;
      faulty_q      <= '0;
      fault_event_q <= 1'b0;
    end else begin
      run_q         <= run_d;
      faulty_q      <= faulty_d;
      fault_event_q <= |fault_set;
    end
  end

  // FAIL-SAFE FLAG
  logic fail_safe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_safe_q <= 1'b0;
    end else begin
      fail_safe_q <= &(cfg_i.mask | faulty_q);
    end
  end

  // MINIMUM TREE
  // An invalid sensor enters the tree as the largest code, so the tree needs
  // no valid bits and reads 127 when no sensor is valid.
  code_t        [NUM_SENSORS-1:0] leaf_q;
  sensor_mask_t                   leaf_valid_q;
  code_t        [NUM_SENSORS-1:0] first_node;
  code_t        [  MID_NODES-1:0] mid_q;
  logic                           mid_valid_q;
  code_t        [  MID_NODES-1:0] second_node;
  code_t                          min_code_q;
  logic                           min_valid_q;

  if (FIRST_LEVELS > 0) begin : gen_first_levels
    always_comb begin
      first_node = leaf_q;
      for (int l = 0; l < FIRST_LEVELS; l++) begin
        for (int i = 0; i < (NUM_SENSORS >> (l + 1)); i++) begin
          first_node[i] = lower(first_node[2*i], first_node[2*i+1]);
        end
      end
    end
  end else begin : gen_no_first_levels
    assign first_node = leaf_q;
  end

  always_comb begin
    second_node = mid_q;
    for (int l = 0; l < TREE_LEVELS - FIRST_LEVELS; l++) begin
      for (int i = 0; i < (MID_NODES >> (l + 1)); i++) begin
        second_node[i] = lower(second_node[2*i], second_node[2*i+1]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_valid_q <= '0;
      mid_valid_q  <= 1'b0;
      min_valid_q  <= 1'b0;
      min_code_q   <= CODE_MAX;
      for (int s = 0; s < NUM_SENSORS; s++) begin
        leaf_q[s] <= CODE_MAX;
      end
      for (int i = 0; i < MID_NODES; i++) begin
        mid_q[i] <= CODE_MAX;
      end
    end else begin
      leaf_valid_q <= code_valid;
      mid_valid_q  <= |leaf_valid_q;
      min_valid_q  <= mid_valid_q;
      min_code_q   <= second_node[0];
      for (int s = 0; s < NUM_SENSORS; s++) begin
        leaf_q[s] <= code_valid[s] ? code[s] : CODE_MAX;
      end
      mid_q <= first_node[MID_NODES-1:0];
    end
  end

  // MINIMUM HOLD
  code_t [NUM_SENSORS-1:0] hold_q;
  code_t [NUM_SENSORS-1:0] hold_d;

  always_comb begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      hold_d[s] = min_hold_clear_i[s] ? leaf_q[s] : lower(hold_q[s], leaf_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SENSORS; s++) begin
        hold_q[s] <= CODE_MAX;
      end
    end else begin
      hold_q <= hold_d;
    end
  end

  // OUTPUTS
  assign below_range_o = below;
  assign code_valid_o  = code_valid;
  assign fault_event_o = fault_event_q;

  always_comb begin
    status_o           = '0;
    status_o.min_hold  = hold_q;
    status_o.faulty    = faulty_q;
    status_o.min_code  = min_code_q;
    status_o.min_valid = min_valid_q;
    status_o.fail_safe = fail_safe_q;
  end

  // ASSERTIONS
  // The reference values restate the specification apart from the logic
  // above: the code clamped after the offset, and a count of the cycles above
  // the range.
`ifndef SYNTHESIS
  localparam int unsigned STREAK_BITS = RUN_BITS + 1;

  code_t        [NUM_SENSORS-1:0]                  expect_code;
  sensor_mask_t                                    expect_below;
  sensor_mask_t                                    expect_above;
  logic         [NUM_SENSORS-1:0][STREAK_BITS-1:0] streak_q;
  sensor_mask_t                                    run_done;
  code_t        [NUM_SENSORS-1:0]                  held_min;
  code_t                                           min_expected;
  logic         [            2:0]                  filled_q;
  logic                                            tree_filled;

  always_comb begin
    min_expected = CODE_MAX;
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if (sum[s] < 0) begin
        expect_code[s] = '0;
      end else if (sum[s] > sum_t'({2'b00, CODE_MAX})) begin
        expect_code[s] = CODE_MAX;
      end else begin
        expect_code[s] = code_t'(sum[s]);
      end
      expect_below[s] = expect_code[s] < cfg_i.valid_low;
      expect_above[s] = !expect_below[s] && (expect_code[s] > cfg_i.valid_high);
      if (expect_below[s]) begin
        expect_code[s] = '0;
      end
      if (code_valid[s]) begin
        min_expected = lower(min_expected, code[s]);
      end
      run_done[s] = counting[s] && (streak_q[s] >= STREAK_BITS'(FAULT_RUN_CYCLES - 1));
      held_min[s] = lower(hold_q[s], leaf_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
      streak_q <= '0;
    end else begin
      filled_q <= {filled_q[1:0], 1'b1};
      for (int s = 0; s < NUM_SENSORS; s++) begin
        if (!counting[s]) begin
          streak_q[s] <= '0;
        end else if (streak_q[s] != '1) begin
          streak_q[s] <= streak_q[s] + 1'b1;
        end
      end
    end
  end

  assign tree_filled = filled_q[2];
`endif

  `HM_ASSERT(calibration_exact, code == expect_code && below == expect_below)
  `HM_ASSERT(range_exact, above == expect_above)
  `HM_ASSERT(valid_excludes_masked_faulty, (code_valid & (cfg_i.mask | faulty_q)) == '0)
  `HM_ASSERT(min_code_of_valid, tree_filled |-> status_o.min_code == $past(min_expected, 3))
  `HM_ASSERT(min_valid_of_valid, tree_filled |-> status_o.min_valid == $past(|code_valid, 3))
  `HM_ASSERT(fail_safe_no_usable, $past(rst_ni) |-> fail_safe_q == $past(&(cfg_i.mask | faulty_q)))
  `HM_ASSERT(fault_event_on_rise, fault_event_o == ((faulty_q & ~$past(faulty_q)) != '0))
  `HM_ASSERT(faulty_sticky, ($past(faulty_q & ~fault_clear_i) & ~faulty_q) == '0)
  `HM_ASSERT(faulty_only_after_run, (faulty_q & ~$past(faulty_q | run_done)) == '0)

  for (genvar s = 0; s < NUM_SENSORS; s++) begin : gen_sensor_checks
    `HM_ASSERT(faulty_after_run, counting[s] [* FAULT_RUN_CYCLES] |=> faulty_q[s])
    `HM_ASSERT(hold_restart, $past(min_hold_clear_i[s]) |-> hold_q[s] == $past(leaf_q[s]))
    `HM_ASSERT(hold_merge, !$past(min_hold_clear_i[s]) |-> hold_q[s] == $past(held_min[s]))
    `HM_COVER(clear_meets_fault, fault_clear_i[s] && fault_set[s])
    `HM_COVER(clear_meets_lower, min_hold_clear_i[s] && leaf_valid_q[s] && leaf_q[s] < hold_q[s])
    `HM_COVER(below_range, below[s] && !cfg_i.mask[s])
  end

  `HM_COVER(every_sensor_faulty, &faulty_q)
  `HM_COVER(fail_safe_raised, fail_safe_q)

endmodule
