// Miter of the grant selection against a mutant of it for the equivalence proofs.
module dpc_grant_select_miter
  import hm_dpc_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input engine_mask_t                                   enable_i,
    input logic         [NUM_ENGINES-1:0][READY_BITS-1:0] ready_i,
    input count_t                                         allowance_i
);

  // OUTPUTS OF BOTH COPIES
  engine_mask_t gold_decision;
  engine_mask_t gate_decision;
  logic         started_q = 1'b0;

  hm_dpc_grant_select gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (enable_i),
      .ready_i    (ready_i),
      .allowance_i(allowance_i),
      .decision_o (gold_decision)
  );

  hm_dpc_grant_select_mutant gate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (enable_i),
      .ready_i    (ready_i),
      .allowance_i(allowance_i),
      .decision_o (gate_decision)
  );

  // Both copies start in reset.
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS
  always_comb begin
    if (started_q) begin
      assert (gold_decision == gate_decision);
    end
  end

endmodule
