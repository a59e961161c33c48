// Miter of the power loops against a mutant of them for the equivalence proofs.
module dpc_limit_miter
  import hm_dpc_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input limit_cfg_t                                    cfg_i,
    input logic                                          block_start_i,
    input logic       [NUM_WINDOWS-1:0][ENERGY_BITS-1:0] average_i,
    input logic                                          average_valid_i,
    input count_t                                        demand_i
);

  // OUTPUTS OF BOTH COPIES
  budget_t       gold_power_budget;
  budget_t       gate_power_budget;
  policy_t       gold_policy;
  policy_t       gate_policy;
  limit_status_t gold_status;
  limit_status_t gate_status;
  logic          started_q = 1'b0;

  hm_dpc_limit gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .block_start_i  (block_start_i),
      .average_i      (average_i),
      .average_valid_i(average_valid_i),
      .demand_i       (demand_i),
      .power_budget_o (gold_power_budget),
      .policy_o       (gold_policy),
      .status_o       (gold_status)
  );

  hm_dpc_limit_mutant gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .block_start_i  (block_start_i),
      .average_i      (average_i),
      .average_valid_i(average_valid_i),
      .demand_i       (demand_i),
      .power_budget_o (gate_power_budget),
      .policy_o       (gate_policy),
      .status_o       (gate_status)
  );

  // Both copies start in reset.
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS
  always_comb begin
    if (started_q) begin
      assert (gold_power_budget == gate_power_budget);
      assert (gold_policy == gate_policy);
      assert (gold_status == gate_status);
    end
  end

endmodule
