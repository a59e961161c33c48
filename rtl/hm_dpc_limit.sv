// Three PI power loops on the energy averages, the power budget and the throttle policy.
module hm_dpc_limit
  import hm_dpc_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  limit_cfg_t                                       cfg_i,
    input  logic                                             block_start_i,
    input  logic          [NUM_WINDOWS-1:0][ENERGY_BITS-1:0] average_i,
    input  logic                                             average_valid_i,
    input  count_t                                           demand_i,
    output budget_t                                          power_budget_o,
    output policy_t                                          policy_o,
    output limit_status_t                                    status_o
);

  `include "hm_assert.svh"

  // NUMBER FORMATS
  localparam int unsigned ERROR_SHIFT = 8;
  localparam int unsigned ERROR_BITS = 16;
  localparam int unsigned GAIN_FRAC_BITS = 12;
  localparam int unsigned DIFF_BITS = ENERGY_BITS + 1;
  localparam int unsigned PRODUCT_BITS = 32;
  localparam int unsigned SUM_BITS = PRODUCT_BITS + 1;
  localparam int unsigned INTEGRATOR_BITS = BUDGET_BITS + GAIN_FRAC_BITS;
  localparam int unsigned ERROR_SLICE_BITS = 4;
  localparam int unsigned GAIN_SLICE_BITS = 8;
  localparam int unsigned ERROR_SLICES = ERROR_BITS / ERROR_SLICE_BITS;
  localparam int unsigned GAIN_SLICES = GAIN_BITS / GAIN_SLICE_BITS;
  localparam int unsigned PARTIAL_BITS = ERROR_SLICE_BITS + GAIN_SLICE_BITS;
  localparam int unsigned ADDER_LOW_BITS = 16;
  localparam int unsigned ADDER_HIGH_BITS = SUM_BITS - ADDER_LOW_BITS;
  localparam int unsigned DEMAND_SUM_BITS = COUNT_BITS + BLOCK_BITS;
  localparam int unsigned THROTTLE_ACC_BITS = 12;
  localparam int unsigned THROTTLE_SHIFT = 4;

  typedef logic signed [DIFF_BITS-1:0] diff_t;
  typedef logic signed [ERROR_BITS-1:0] error_t;
  typedef logic signed [PRODUCT_BITS-1:0] product_t;
  typedef logic signed [SUM_BITS-1:0] sum_t;
  typedef logic [INTEGRATOR_BITS-1:0] integrator_t;
  typedef logic signed [SUM_BITS-GAIN_FRAC_BITS-1:0] output_sum_t;
  typedef logic signed [GAIN_BITS:0] correction_t;
  typedef logic [DEMAND_SUM_BITS-1:0] demand_sum_t;
  typedef logic [THROTTLE_ACC_BITS-1:0] throttle_acc_t;

  localparam integrator_t INTEGRATOR_MAX = integrator_t'(BUDGET_MAX << GAIN_FRAC_BITS);

  localparam error_t ERROR_HIGH = error_t'((1 << (ERROR_BITS - 1)) - 1);
  localparam error_t ERROR_LOW = error_t'(1 << (ERROR_BITS - 1));

  // Update cycles after average_valid_i: the multiplier is loaded in cycles
  // 1 + 4w and 2 + 4w, the adder runs in 4 + 4w, 5 + 4w and 7 + 4w.
  localparam int unsigned WINDOW_CYCLES = 4;
  localparam int unsigned CYCLE_KP = 1;
  localparam int unsigned CYCLE_KI = 2;
  localparam int unsigned CYCLE_PRE = 4;
  localparam int unsigned CYCLE_STEP = 5;
  localparam int unsigned CYCLE_INTEGRATE = 6;
  localparam int unsigned CYCLE_OUTPUT = 7;
  localparam int unsigned CYCLE_PAIR = 12;
  localparam int unsigned CYCLE_COMMIT = 16;

  // CLAMPS
  function automatic integrator_t clamp_integrator(sum_t value);
    if (value < 0) begin
      return '0;
    end else if (value > sum_t'({1'b0, INTEGRATOR_MAX})) begin
      return INTEGRATOR_MAX;
    end
    return integrator_t'(value);
  endfunction

  function automatic budget_t clamp_output(output_sum_t value);
    if (value < 0) begin
      return '0;
    end else if (value > output_sum_t'(BUDGET_MAX)) begin
      return budget_t'(BUDGET_MAX);
    end
    return budget_t'(value);
  endfunction

  // UPDATE SEQUENCE
  // One flop per update cycle, so that every step is selected straight from a flop.
  logic [CYCLE_COMMIT:1] step_q;
  logic                  updating;
  logic                  start;
  logic                  commit;

  assign updating = step_q != '0;
  assign start = average_valid_i && !updating;
  assign commit = step_q[CYCLE_COMMIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[CYCLE_COMMIT-1:1], start};
    end
  end

  function automatic logic at_cycle(int unsigned window, int unsigned offset);
    return step_q[WINDOW_CYCLES*window+offset];
  endfunction

  // ERRORS AND MARGIN HOLDS
  output_sum_t [NUM_WINDOWS-1:0] output_sum_q;  // (P + I) >> 12, clamped after the flop
  budget_t     [NUM_WINDOWS-1:0] output_q;
  window_e                       selected_q;
  error_t      [NUM_WINDOWS-1:0] error_q;
  logic        [NUM_WINDOWS-1:0] margin_held_q;
  logic                          run_q;
  error_t      [NUM_WINDOWS-1:0] error;
  logic        [NUM_WINDOWS-1:0] margin_held;
  logic        [  BUDGET_BITS:0] selected_margin;

  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      output_q[w] = clamp_output(output_sum_q[w]);
    end
  end

  // The window index never reaches 3, but the read is kept within the array
  // so that synthesis and simulation agree on every value of the flop.
  budget_t selected_output;

  always_comb begin
    case (selected_q)
      WIN_MEDIUM: selected_output = output_q[WIN_MEDIUM];
      WIN_SLOW: selected_output = output_q[WIN_SLOW];
      default: selected_output = output_q[WIN_FAST];
    endcase
  end

  assign selected_margin = {1'b0, selected_output} + {1'b0, cfg_i.windup_margin};

  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      diff_t difference;
      diff_t shifted;
      difference = $signed({1'b0, cfg_i.limit[w]}) - $signed({1'b0, average_i[w]});
      shifted = difference >>> ERROR_SHIFT;
      if (shifted > diff_t'(ERROR_HIGH)) begin
        error[w] = ERROR_HIGH;
      end else if (shifted < diff_t'(ERROR_LOW)) begin
        error[w] = ERROR_LOW;
      end else begin
        error[w] = error_t'(shifted);
      end
      margin_held[w] = (window_e'(w) != selected_q) && ({1'b0, output_q[w]} > selected_margin);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q       <= '0;
      margin_held_q <= '0;
      run_q         <= 1'b0;
    end else if (start) begin
      error_q       <= error;
      margin_held_q <= margin_held;
      run_q         <= cfg_i.enable;
    end
  end

  // SHARED MULTIPLIER
  // Eight unsigned 4 x 8 partial products, then their sum, so the 16 x 16
  // product takes two cycles after its operands. The error's sign bit weighs
  // -2^15, so a negative error adds -gain x 2^15, formed with the partial products.
  error_t                                                            operand_error_q;
  gain_t                                                             operand_gain_q;
  logic        [ERROR_SLICES-1:0][GAIN_SLICES-1:0][PARTIAL_BITS-1:0] partial_q;
  correction_t                                                       correction_q;
  logic                                                              load_operands;
  error_t                                                            next_error;
  gain_t                                                             next_gain;
  logic        [  ERROR_BITS-1:0]                                    error_magnitude;
  product_t                                                          product_sum;

  always_comb begin
    load_operands = 1'b0;
    next_error    = '0;
    next_gain     = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (at_cycle(w, CYCLE_KP)) begin
        load_operands = 1'b1;
        next_error    = error_q[w];
        next_gain     = cfg_i.kp[w];
      end
      if (at_cycle(w, CYCLE_KI)) begin
        load_operands = 1'b1;
        next_error    = error_q[w];
        next_gain     = cfg_i.ki[w];
      end
    end
  end

  assign error_magnitude = {1'b0, operand_error_q[ERROR_BITS-2:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_error_q <= '0;
      operand_gain_q  <= '0;
      partial_q       <= '0;
      correction_q    <= '0;
    end else begin
      if (load_operands) begin
        operand_error_q <= next_error;
        operand_gain_q  <= next_gain;
      end
      for (int i = 0; i < ERROR_SLICES; i++) begin
        for (int j = 0; j < GAIN_SLICES; j++) begin
          partial_q[i][j] <= PARTIAL_BITS'(error_magnitude[i*ERROR_SLICE_BITS+:ERROR_SLICE_BITS])
              * PARTIAL_BITS'(operand_gain_q[j*GAIN_SLICE_BITS+:GAIN_SLICE_BITS]);
        end
      end
      correction_q <= operand_error_q[ERROR_BITS-1] ? -correction_t'({1'b0, operand_gain_q}) : '0;
    end
  end

  always_comb begin
    product_sum = product_t'(correction_q) << (ERROR_BITS - 1);
    for (int i = 0; i < ERROR_SLICES; i++) begin
      for (int j = 0; j < GAIN_SLICES; j++) begin
        product_sum = product_sum
            + (product_t'(partial_q[i][j]) << (i * ERROR_SLICE_BITS + j * GAIN_SLICE_BITS));
      end
    end
  end

  // SHARED ADDER
  // Operands are loaded one cycle ahead, so that the add runs from flop to flop.
  integrator_t [NUM_WINDOWS-1:0] integrator_q;
  integrator_t                   integrator_next;
  product_t                      proportional_q;
  sum_t                          operand_a_q;
  sum_t                          operand_b_q;
  sum_t                          adder_sum;
  sum_t                          pre_sum_q;
  sum_t                          step_sum_q;
  logic                          clamped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_a_q    <= '0;
      operand_b_q    <= '0;
      proportional_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (at_cycle(w, CYCLE_PRE - 1)) begin
          operand_a_q    <= sum_t'(product_sum);
          operand_b_q    <= sum_t'({1'b0, integrator_q[w]});
          proportional_q <= product_sum;
        end
        if (at_cycle(w, CYCLE_STEP - 1)) begin
          operand_a_q <= sum_t'({1'b0, integrator_q[w]});
          operand_b_q <= sum_t'(product_sum);
        end
        if (at_cycle(w, CYCLE_OUTPUT - 1)) begin
          operand_a_q <= sum_t'(proportional_q);
          operand_b_q <= sum_t'({1'b0, integrator_next});
        end
      end
    end
  end

  // Carry select in two halves. A plain 33-bit add is built as a ripple
  // chain that only just fits the cycle.
  logic [ADDER_LOW_BITS:0] low_sum;
  logic [ADDER_HIGH_BITS-1:0] high_sum;
  logic [ADDER_HIGH_BITS-1:0] high_sum_carry;

  assign low_sum = {1'b0, operand_a_q[ADDER_LOW_BITS-1:0]}
      + {1'b0, operand_b_q[ADDER_LOW_BITS-1:0]};
  assign high_sum = operand_a_q[SUM_BITS-1:ADDER_LOW_BITS] + operand_b_q[SUM_BITS-1:ADDER_LOW_BITS];
  assign high_sum_carry = operand_a_q[SUM_BITS-1:ADDER_LOW_BITS]
      + operand_b_q[SUM_BITS-1:ADDER_LOW_BITS] + 1'b1;
  assign adder_sum = {
    low_sum[ADDER_LOW_BITS] ? high_sum_carry : high_sum, low_sum[ADDER_LOW_BITS-1:0]
  };

  // PI LOOPS
  always_comb begin
    integrator_next = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (at_cycle(w, CYCLE_INTEGRATE)) begin
        integrator_next = (run_q && !clamped_q && !margin_held_q[w]) ?
            clamp_integrator(step_sum_q) : integrator_q[w];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_sum_q    <= '0;
      step_sum_q   <= '0;
      clamped_q    <= 1'b0;
      integrator_q <= {NUM_WINDOWS{INTEGRATOR_MAX}};
      output_sum_q <= {NUM_WINDOWS{output_sum_t'(BUDGET_MAX)}};
    end else begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (at_cycle(w, CYCLE_PRE)) begin
          pre_sum_q <= adder_sum;
        end
        if (at_cycle(w, CYCLE_STEP)) begin
          step_sum_q <= adder_sum;
          clamped_q  <= (pre_sum_q < 0) || (pre_sum_q > sum_t'({1'b0, INTEGRATOR_MAX}));
        end
        if (at_cycle(w, CYCLE_INTEGRATE)) begin
          integrator_q[w] <= integrator_next;
        end
        if (at_cycle(w, CYCLE_OUTPUT) && run_q) begin
          output_sum_q[w] <= output_sum_t'(adder_sum >>> GAIN_FRAC_BITS);
        end
      end
      if (commit && !run_q) begin
        integrator_q <= {NUM_WINDOWS{INTEGRATOR_MAX}};
        output_sum_q <= {NUM_WINDOWS{output_sum_t'(BUDGET_MAX)}};
      end
    end
  end

  // POWER BUDGET AND SELECTED WINDOW
  budget_t budget_max;
  budget_t loop_min;
  window_e loop_selected;
  budget_t power_budget_q;

  assign budget_max = (cfg_i.budget_max > budget_t'(BUDGET_MAX)) ? budget_t'(BUDGET_MAX)
      : cfg_i.budget_max;

  // The fast and medium outputs are final from update cycle 12, so their
  // minimum is taken then and the commit only compares it with the slow one.
  budget_t pair_min_q;
  window_e pair_selected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_min_q      <= budget_t'(BUDGET_MAX);
      pair_selected_q <= WIN_FAST;
    end else if (step_q[CYCLE_PAIR]) begin
      if (output_q[WIN_MEDIUM] < output_q[WIN_FAST]) begin
        pair_min_q      <= output_q[WIN_MEDIUM];
        pair_selected_q <= WIN_MEDIUM;
      end else begin
        pair_min_q      <= output_q[WIN_FAST];
        pair_selected_q <= WIN_FAST;
      end
    end
  end

  assign loop_selected = (output_q[WIN_SLOW] < pair_min_q) ? WIN_SLOW : pair_selected_q;
  assign loop_min = (output_q[WIN_SLOW] < pair_min_q) ? output_q[WIN_SLOW] : pair_min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_budget_q <= budget_t'(BUDGET_MAX);
      selected_q     <= WIN_FAST;
    end else if (commit) begin
      if (!run_q) begin
        power_budget_q <= budget_max;
        selected_q     <= WIN_FAST;
      end else begin
        power_budget_q <= (budget_max < loop_min) ? budget_max : loop_min;
        selected_q     <= loop_selected;
      end
    end
  end

  // REQUESTED ACTIVITY
  demand_sum_t demand_sum_q;
  budget_t     requested_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_sum_q <= '0;
      requested_q  <= '0;
    end else if (block_start_i) begin
      demand_sum_q <= demand_sum_t'(demand_i);
      requested_q  <= budget_t'(demand_sum_q >> (BLOCK_BITS - BUDGET_FRAC_BITS));
    end else begin
      demand_sum_q <= demand_sum_q + demand_sum_t'(demand_i);
    end
  end

  // POLICY AND THROTTLE LEVEL
  logic                                  throttled;
  logic                                  headroom;
  logic          [        BUDGET_BITS:0] requested_margin;
  policy_t                               policy_q;
  throttle_acc_t                         throttle_acc_q;
  logic signed   [THROTTLE_ACC_BITS+1:0] throttle_diff;

  assign requested_margin = {1'b0, requested_q} + {1'b0, cfg_i.up_margin};
  assign throttled = power_budget_q < requested_q;
  assign headroom = {1'b0, power_budget_q} > requested_margin;
  assign throttle_diff = $signed(
      {1'b0, throttled, THROTTLE_ACC_BITS'(0)}
  ) - $signed(
      {2'b00, throttle_acc_q}
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      policy_q       <= '0;
      throttle_acc_q <= '0;
    end else begin
      policy_q.valid <= commit;
      if (commit) begin
        policy_q.throttled <= throttled;
        policy_q.headroom <= headroom;
        throttle_acc_q <= throttle_acc_t'($signed(
            {2'b00, throttle_acc_q}
        ) + (throttle_diff >>> THROTTLE_SHIFT));
      end
    end
  end

  // OUTPUTS
  assign power_budget_o = power_budget_q;
  assign policy_o = policy_q;

  assign status_o.output_budget = output_q;
  assign status_o.power_budget = power_budget_q;
  assign status_o.selected = selected_q;
  assign status_o.requested = requested_q;
  assign status_o.throttle_level = throttle_acc_q[THROTTLE_ACC_BITS-1:THROTTLE_SHIFT];

  // ASSERTIONS
  `HM_ASSERT(budget_in_range, power_budget_q <= budget_t'(BUDGET_MAX))
  `HM_ASSERT(
      integrators_in_range,
      (integrator_q[WIN_FAST] <= INTEGRATOR_MAX) && (integrator_q[WIN_MEDIUM] <= INTEGRATOR_MAX) && (integrator_q[WIN_SLOW] <= INTEGRATOR_MAX))
  `HM_ASSERT(no_valid_during_update, !(average_valid_i && updating))
  `HM_ASSERT(one_step_at_a_time, $onehot0(step_q))
  `HM_ASSERT(requested_in_range, requested_q <= budget_t'(BUDGET_MAX))
  `HM_ASSERT(selected_window_valid, selected_q inside {WIN_FAST, WIN_MEDIUM, WIN_SLOW})
  `HM_ASSERT(
      pair_min_final,
      !commit || !run_q || (pair_min_q == ((output_q[WIN_MEDIUM] < output_q[WIN_FAST]) ? output_q[WIN_MEDIUM] : output_q[WIN_FAST])))
  `HM_ASSERT_NEXT(policy_one_cycle, policy_q.valid, !policy_q.valid)
  `HM_COVER(loop_clamped_high, at_cycle(0, CYCLE_STEP
            ) && (pre_sum_q > sum_t'({1'b0, INTEGRATOR_MAX})))
  `HM_COVER(margin_hold, start && (margin_held != '0))

endmodule
