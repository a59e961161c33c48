// Miter of the compensator against its mutant M39 for the equivalence proof.
module m39_miter
  import hm_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input timebase_t  tb_i,
    input comp_cfg_t  cfg_i,
    input logic       run_i,
    input comp_duty_t duty_limit_i,
    input vref_t      ref_ll_i,
    input logic       vloop_valid_i,
    input vrail_t     vloop_i
);

  // OUTPUTS OF BOTH COPIES
  logic       gold_duty_valid;
  logic       gate_duty_valid;
  comp_duty_t gold_duty;
  comp_duty_t gate_duty;
  logic       gold_boost;
  logic       gate_boost;
  comp_evt_t  gold_evt;
  comp_evt_t  gate_evt;
  logic       started_q = 1'b0;

  hm_comp gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tb_i         (tb_i),
      .cfg_i        (cfg_i),
      .run_i        (run_i),
      .duty_limit_i (duty_limit_i),
      .ref_ll_i     (ref_ll_i),
      .vloop_valid_i(vloop_valid_i),
      .vloop_i      (vloop_i),
      .duty_valid_o (gold_duty_valid),
      .duty_o       (gold_duty),
      .boost_o      (gold_boost),
      .evt_o        (gold_evt)
  );

  hm_comp_mutant gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tb_i         (tb_i),
      .cfg_i        (cfg_i),
      .run_i        (run_i),
      .duty_limit_i (duty_limit_i),
      .ref_ll_i     (ref_ll_i),
      .vloop_valid_i(vloop_valid_i),
      .vloop_i      (vloop_i),
      .duty_valid_o (gate_duty_valid),
      .duty_o       (gate_duty),
      .boost_o      (gate_boost),
      .evt_o        (gate_evt)
  );

  // Both copies start in reset.
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS
  always_comb begin
    if (started_q) begin
      assert (gold_duty_valid == gate_duty_valid);
      assert (gold_duty == gate_duty);
      assert (gold_boost == gate_boost);
      assert (gold_evt == gate_evt);
    end
  end

endmodule
