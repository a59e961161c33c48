// Miter of the DPC energy unit against a mutant of it for the equivalence proofs.
module dpc_energy_miter
  import hm_dpc_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input energy_cfg_t                                    cfg_i,
    input engine_mask_t                                   grant_i,
    input logic         [NUM_ENGINES-1:0][CLASS_BITS-1:0] issue_class_i,
    input scale_t                                         scale_i
);

  // OUTPUTS OF BOTH COPIES
  logic                                              gold_block_start;
  logic                                              gate_block_start;
  logic           [NUM_WINDOWS-1:0][ENERGY_BITS-1:0] gold_average;
  logic           [NUM_WINDOWS-1:0][ENERGY_BITS-1:0] gate_average;
  logic                                              gold_average_valid;
  logic                                              gate_average_valid;
  energy_status_t                                    gold_status;
  energy_status_t                                    gate_status;
  logic                                              started_q = 1'b0;

  hm_dpc_energy gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .grant_i        (grant_i),
      .issue_class_i  (issue_class_i),
      .scale_i        (scale_i),
      .block_start_o  (gold_block_start),
      .average_o      (gold_average),
      .average_valid_o(gold_average_valid),
      .status_o       (gold_status)
  );

  hm_dpc_energy_mutant gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .grant_i        (grant_i),
      .issue_class_i  (issue_class_i),
      .scale_i        (scale_i),
      .block_start_o  (gate_block_start),
      .average_o      (gate_average),
      .average_valid_o(gate_average_valid),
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
      assert (gold_block_start == gate_block_start);
      assert (gold_average == gate_average);
      assert (gold_average_valid == gate_average_valid);
      assert (gold_status == gate_status);
    end
  end

endmodule
