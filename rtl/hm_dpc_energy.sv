// Activity-based energy per block, its P-state scale and three running averages.
module hm_dpc_energy
  import hm_dpc_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  energy_cfg_t                                       cfg_i,
    input  engine_mask_t                                      grant_i,
    input  logic           [NUM_ENGINES-1:0][ CLASS_BITS-1:0] issue_class_i,
    input  scale_t                                            scale_i,
    output logic                                              block_start_o,
    output logic           [NUM_WINDOWS-1:0][ENERGY_BITS-1:0] average_o,
    output logic                                              average_valid_o,
    output energy_status_t                                    status_o
);

  `include "hm_assert.svh"

  localparam int unsigned GROUP_SUM_BITS = $clog2(GROUP_ENGINES * ((1 << WEIGHT_BITS) - 1) + 1);
  localparam int unsigned NUM_CHUNKS = 4;
  localparam int unsigned CHUNK_BITS = (BLOCK_RAW_BITS + NUM_CHUNKS - 1) / NUM_CHUNKS;
  localparam int unsigned CHUNK_PRODUCT_BITS = CHUNK_BITS + SCALE_BITS;
  localparam int unsigned PRODUCT_BITS = BLOCK_RAW_BITS + SCALE_BITS;
  localparam int unsigned AVG_FRAC_BITS = SHIFT_MAX;
  localparam int unsigned DIFF_BITS = AVG_ACC_BITS + 1;
  localparam int unsigned LOW_BITS = 16;
  localparam int unsigned MID_BITS = 16;
  localparam int unsigned MID_TOP = LOW_BITS + MID_BITS;
  localparam int unsigned HIGH_BITS = DIFF_BITS - MID_TOP;

  // Steps after the block sum, one cycle each: the partial products, their
  // sum, then difference, shift and add for every window, then the valid.
  localparam int unsigned STEP_PRODUCT = 0;
  localparam int unsigned STEP_SUM = 1;
  localparam int unsigned STEP_WINDOW = 2;
  localparam int unsigned NUM_STEPS = STEP_WINDOW + 3 * NUM_WINDOWS + 1;

  typedef logic [GROUP_SUM_BITS-1:0] group_sum_t;
  typedef logic signed [DIFF_BITS-1:0] diff_t;

  // BLOCK COUNTER
  block_cycle_t block_cycle_q;
  logic         block_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_cycle_q <= '0;
    end else begin
      block_cycle_q <= block_cycle_q + 1'b1;
    end
  end

  assign block_start_o = block_cycle_q == '0;
  assign block_last = block_cycle_q == '1;

  // GROUP SUMS
  group_sum_t     [NUM_GROUPS-1:0] group_sum;
  group_sum_t     [NUM_GROUPS-1:0] group_sum_q;
  static_energy_t                  static_q;
  logic                            last_grant_q;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_sum[g] = '0;
      for (int i = 0; i < GROUP_ENGINES; i++) begin
        if (grant_i[g*GROUP_ENGINES+i]) begin
          group_sum[g] = group_sum[g]
              + group_sum_t'(cfg_i.weight[issue_class_i[g*GROUP_ENGINES+i]]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_sum_q  <= '0;
      static_q     <= '0;
      last_grant_q <= 1'b0;
    end else begin
      group_sum_q  <= group_sum;
      static_q     <= cfg_i.static_energy;
      last_grant_q <= block_last;
    end
  end

  // CYCLE ENERGY
  cycle_energy_t cycle_energy;
  cycle_energy_t cycle_energy_q;
  logic          last_cycle_q;

  always_comb begin
    cycle_energy = cycle_energy_t'(static_q);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      cycle_energy = cycle_energy + cycle_energy_t'(group_sum_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_energy_q <= '0;
      last_cycle_q   <= 1'b0;
    end else begin
      cycle_energy_q <= cycle_energy;
      last_cycle_q   <= last_grant_q;
    end
  end

  // BLOCK SUM
  block_raw_t block_sum;
  block_raw_t block_acc_q;
  block_raw_t block_raw_q;

  assign block_sum = block_acc_q + block_raw_t'(cycle_energy_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_acc_q <= '0;
      block_raw_q <= '0;
    end else if (last_cycle_q) begin
      block_acc_q <= '0;
      block_raw_q <= block_sum;
    end else begin
      block_acc_q <= block_sum;
    end
  end

  // BLOCK SCALE
  // The largest scale seen in the block, so that a block in which the scale
  // changed is estimated high rather than low.
  scale_t scale_run_q;
  scale_t scale_run;
  scale_t block_scale_q;

  assign scale_run = (scale_i > scale_run_q) ? scale_i : scale_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_run_q   <= '0;
      block_scale_q <= '0;
    end else if (block_last) begin
      scale_run_q   <= '0;
      block_scale_q <= scale_run;
    end else begin
      scale_run_q <= scale_run;
    end
  end

  // STEP SEQUENCE
  logic [NUM_STEPS-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[NUM_STEPS-2:0], last_cycle_q};
    end
  end

  // SCALE MULTIPLY
  // Four narrow partial products in one cycle, their sum in the next.
  logic [NUM_CHUNKS*CHUNK_BITS-1:0] raw_wide;
  logic [NUM_CHUNKS-1:0][CHUNK_PRODUCT_BITS-1:0] partial_q;
  logic [PRODUCT_BITS-1:0] product;
  energy_t energy_q;
  energy_t energy_next;

  assign raw_wide = (NUM_CHUNKS * CHUNK_BITS)'(block_raw_q);
  assign energy_next = energy_t'(product >> SCALE_FRAC_BITS);

  always_comb begin
    product = '0;
    for (int c = 0; c < NUM_CHUNKS; c++) begin
      product = product + (PRODUCT_BITS'(partial_q[c]) << (c * CHUNK_BITS));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
      energy_q  <= '0;
    end else begin
      if (step_q[STEP_PRODUCT]) begin
        for (int c = 0; c < NUM_CHUNKS; c++) begin
          partial_q[c] <= raw_wide[c*CHUNK_BITS+:CHUNK_BITS] * block_scale_q;
        end
      end
      if (step_q[STEP_SUM]) begin
        energy_q <= energy_next;
      end
    end
  end

  // AVERAGES
  // One adder serves the three windows. Its operands are loaded one cycle
  // ahead, the shift included, so that the add runs from flop to flop.
  avg_acc_t [NUM_WINDOWS-1:0] avg_acc_q;
  diff_t                      diff_q;
  diff_t                      operand_a_q;
  diff_t                      operand_b_q;
  logic                       operand_carry_q;
  diff_t                      adder_sum;
  logic     [NUM_WINDOWS-1:0] load_diff;
  logic     [NUM_WINDOWS-1:0] step_diff;
  logic     [NUM_WINDOWS-1:0] step_shift;
  logic     [NUM_WINDOWS-1:0] step_add;
  shift_t   [NUM_WINDOWS-1:0] shift;

  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      step_diff[w] = step_q[STEP_WINDOW+3*w];
      step_shift[w] = step_q[STEP_WINDOW+3*w+1];
      step_add[w] = step_q[STEP_WINDOW+3*w+2];
      load_diff[w] = (w == 0) ? step_q[STEP_SUM] : step_q[STEP_WINDOW+3*w-1];
      shift[w] = (cfg_i.shift[w] > shift_t'(SHIFT_MAX)) ? shift_t'(SHIFT_MAX) : cfg_i.shift[w];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_a_q     <= '0;
      operand_b_q     <= '0;
      operand_carry_q <= 1'b0;
    end else begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (load_diff[w]) begin
          operand_a_q     <= {1'b0, (w == 0) ? energy_next : energy_q, AVG_FRAC_BITS'(0)};
          operand_b_q     <= ~{1'b0, avg_acc_q[w]};
          operand_carry_q <= 1'b1;
        end
        if (step_shift[w]) begin
          operand_a_q     <= {1'b0, avg_acc_q[w]};
          operand_b_q     <= diff_q >>> shift[w];
          operand_carry_q <= 1'b0;
        end
      end
    end
  end

  // Carry select in three segments of about 16 bits, so that no carry chain
  // is longer than a third of the 49-bit add.
  logic [   LOW_BITS:0] low_sum;
  logic [   MID_BITS:0] mid_sum;
  logic [   MID_BITS:0] mid_sum_carry;
  logic [   MID_BITS:0] mid_selected;
  logic [HIGH_BITS-1:0] high_sum;
  logic [HIGH_BITS-1:0] high_sum_carry;

  assign low_sum = {1'b0, operand_a_q[LOW_BITS-1:0]} + {1'b0, operand_b_q[LOW_BITS-1:0]}
      + (LOW_BITS + 1)'(operand_carry_q);
  assign mid_sum = {1'b0, operand_a_q[MID_TOP-1:LOW_BITS]} + {1'b0, operand_b_q[MID_TOP-1:LOW_BITS]};
  assign mid_sum_carry = {1'b0, operand_a_q[MID_TOP-1:LOW_BITS]}
      + {1'b0, operand_b_q[MID_TOP-1:LOW_BITS]} + 1'b1;
  assign high_sum = operand_a_q[DIFF_BITS-1:MID_TOP] + operand_b_q[DIFF_BITS-1:MID_TOP];
  assign high_sum_carry = operand_a_q[DIFF_BITS-1:MID_TOP] + operand_b_q[DIFF_BITS-1:MID_TOP]
      + 1'b1;
  assign mid_selected = low_sum[LOW_BITS] ? mid_sum_carry : mid_sum;
  assign adder_sum = {
    mid_selected[MID_BITS] ? high_sum_carry : high_sum,
    mid_selected[MID_BITS-1:0],
    low_sum[LOW_BITS-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_acc_q <= '0;
      diff_q    <= '0;
    end else begin
      if (step_diff != '0) begin
        diff_q <= adder_sum;
      end
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (step_add[w]) begin
          avg_acc_q[w] <= adder_sum[AVG_ACC_BITS-1:0];
        end
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      average_o[w] = avg_acc_q[w][AVG_ACC_BITS-1:AVG_FRAC_BITS];
    end
  end

  assign average_valid_o = step_q[NUM_STEPS-1];

  assign status_o.block_energy = energy_q;
  assign status_o.average = average_o;

  // ASSERTIONS
  `HM_ASSERT(one_step_at_a_time, $onehot0(step_q))
  `HM_ASSERT(block_sum_no_wrap, block_sum >= block_acc_q)
  `HM_ASSERT(average_no_wrap, (step_add == '0) || !adder_sum[DIFF_BITS-1])
  `HM_ASSERT(valid_in_cycle_13, !average_valid_o || (block_cycle_q == block_cycle_t'(13)))
  `HM_COVER(shift_above_max, step_shift[WIN_SLOW] && (cfg_i.shift[WIN_SLOW] > shift_t'(SHIFT_MAX)))

endmodule
