// Miter of the P-state unit against a mutant of it for the equivalence proofs.
module dpc_pstate_miter
  import hm_dpc_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input pstate_cfg_t       cfg_i,
    input policy_t           policy_i,
    input logic              error_clear_i,
    input logic        [2:0] counter_clear_i,
    input logic              tgt_ready_i,
    input logic              pll_lock_i
);

  // OUTPUTS OF BOTH COPIES
  logic           gold_tgt_valid;
  logic           gate_tgt_valid;
  vcode_t         gold_tgt_code;
  vcode_t         gate_tgt_code;
  slew_t          gold_tgt_slew;
  slew_t          gate_tgt_slew;
  ratio_t         gold_ratio;
  ratio_t         gate_ratio;
  logic           gold_ratio_valid;
  logic           gate_ratio_valid;
  scale_t         gold_scale;
  scale_t         gate_scale;
  logic           gold_done_event;
  logic           gate_done_event;
  logic           gold_error_event;
  logic           gate_error_event;
  pstate_status_t gold_status;
  pstate_status_t gate_status;
  logic           started_q = 1'b0;

  hm_dpc_pstate gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .policy_i       (policy_i),
      .error_clear_i  (error_clear_i),
      .counter_clear_i(counter_clear_i),
      .tgt_valid_o    (gold_tgt_valid),
      .tgt_ready_i    (tgt_ready_i),
      .tgt_code_o     (gold_tgt_code),
      .tgt_slew_o     (gold_tgt_slew),
      .ratio_o        (gold_ratio),
      .ratio_valid_o  (gold_ratio_valid),
      .pll_lock_i     (pll_lock_i),
      .scale_o        (gold_scale),
      .done_event_o   (gold_done_event),
      .error_event_o  (gold_error_event),
      .status_o       (gold_status)
  );

  hm_dpc_pstate_mutant gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .policy_i       (policy_i),
      .error_clear_i  (error_clear_i),
      .counter_clear_i(counter_clear_i),
      .tgt_valid_o    (gate_tgt_valid),
      .tgt_ready_i    (tgt_ready_i),
      .tgt_code_o     (gate_tgt_code),
      .tgt_slew_o     (gate_tgt_slew),
      .ratio_o        (gate_ratio),
      .ratio_valid_o  (gate_ratio_valid),
      .pll_lock_i     (pll_lock_i),
      .scale_o        (gate_scale),
      .done_event_o   (gate_done_event),
      .error_event_o  (gate_error_event),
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
      assert (gold_tgt_valid == gate_tgt_valid);
      assert (gold_tgt_code == gate_tgt_code);
      assert (gold_tgt_slew == gate_tgt_slew);
      assert (gold_ratio == gate_ratio);
      assert (gold_ratio_valid == gate_ratio_valid);
      assert (gold_scale == gate_scale);
      assert (gold_done_event == gate_done_event);
      assert (gold_error_event == gate_error_event);
      assert (gold_status == gate_status);
    end
  end

endmodule
