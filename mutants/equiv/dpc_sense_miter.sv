// Miter of the DPC sensor unit against a mutant of it for the equivalence proofs.
module dpc_sense_miter
  import hm_dpc_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input sense_cfg_t                                      cfg_i,
    input logic         [NUM_SENSORS-1:0][SENSOR_BITS-1:0] sensor_code_i,
    input sensor_mask_t                                    fault_clear_i,
    input sensor_mask_t                                    min_hold_clear_i
);

  // OUTPUTS OF BOTH COPIES
  sensor_mask_t  gold_below_range;
  sensor_mask_t  gate_below_range;
  sensor_mask_t  gold_code_valid;
  sensor_mask_t  gate_code_valid;
  logic          gold_fault_event;
  logic          gate_fault_event;
  sense_status_t gold_status;
  sense_status_t gate_status;
  logic          started_q = 1'b0;

  hm_dpc_sense gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .sensor_code_i   (sensor_code_i),
      .fault_clear_i   (fault_clear_i),
      .min_hold_clear_i(min_hold_clear_i),
      .below_range_o   (gold_below_range),
      .code_valid_o    (gold_code_valid),
      .fault_event_o   (gold_fault_event),
      .status_o        (gold_status)
  );

  hm_dpc_sense_mutant gate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .sensor_code_i   (sensor_code_i),
      .fault_clear_i   (fault_clear_i),
      .min_hold_clear_i(min_hold_clear_i),
      .below_range_o   (gate_below_range),
      .code_valid_o    (gate_code_valid),
      .fault_event_o   (gate_fault_event),
      .status_o        (gate_status)
  );

  // Both copies start in reset.
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS
  always_comb begin
    if (started_q) begin
      assert (gold_below_range == gate_below_range);
      assert (gold_code_valid == gate_code_valid);
      assert (gold_fault_event == gate_fault_event);
      assert (gold_status == gate_status);
    end
  end

endmodule
