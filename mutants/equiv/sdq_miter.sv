// Miter of the requantizer against a mutant of it for the equivalence proofs.
module sdq_miter
  import hm_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        run_i,
    input mod_cfg_t    cfg_i,
    input timebase_t   tb_i,
    input logic        duty_valid_i,
    input comp_duty_t  duty_i,
    input phase_idx_t  des_phase_i,
    input logic        report_valid_i,
    input carry_slot_t report_slot_i,
    input carry_t      report_served_i,
    input carry_t      report_adjust_i
);

  // OUTPUTS OF BOTH COPIES
  duty_t       gold_cmd_duty;
  duty_t       gate_cmd_duty;
  carry_t      gold_cmd_served;
  carry_t      gate_cmd_served;
  carry_slot_t gold_cmd_slot;
  carry_slot_t gate_cmd_slot;
  logic        started_q = 1'b0;

  hm_sdq gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (run_i),
      .cfg_i          (cfg_i),
      .tb_i           (tb_i),
      .duty_valid_i   (duty_valid_i),
      .duty_i         (duty_i),
      .des_phase_i    (des_phase_i),
      .report_valid_i (report_valid_i),
      .report_slot_i  (report_slot_i),
      .report_served_i(report_served_i),
      .report_adjust_i(report_adjust_i),
      .cmd_duty_o     (gold_cmd_duty),
      .cmd_served_o   (gold_cmd_served),
      .cmd_slot_o     (gold_cmd_slot)
  );

  hm_sdq_mutant gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (run_i),
      .cfg_i          (cfg_i),
      .tb_i           (tb_i),
      .duty_valid_i   (duty_valid_i),
      .duty_i         (duty_i),
      .des_phase_i    (des_phase_i),
      .report_valid_i (report_valid_i),
      .report_slot_i  (report_slot_i),
      .report_served_i(report_served_i),
      .report_adjust_i(report_adjust_i),
      .cmd_duty_o     (gate_cmd_duty),
      .cmd_served_o   (gate_cmd_served),
      .cmd_slot_o     (gate_cmd_slot)
  );

  // Both copies start in reset.
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS
  always_comb begin
    if (started_q) begin
      assert (gold_cmd_duty == gate_cmd_duty);
      assert (gold_cmd_served == gate_cmd_served);
      assert (gold_cmd_slot == gate_cmd_slot);
    end
  end

endmodule
