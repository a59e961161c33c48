// Miter of the balance integrator against its mutant M23 for the equivalence proof.
module m23_miter
  import hm_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  period_last_i,
    input logic                                  enable_i,
    input logic                                  bal_en_i,
    input logic [3:0]                            bal_shift_i,
    input logic [TRIM_BITS-2:0]                  trim_limit_i,
    input nph_t                                  nph_i,
    input logic                                  freeze_i,
    input phase_mask_t                           active_i,
    input isample_t                              is_i,
    input itot_t                                 i_total_i
);

  logic [NUM_PHASES-1:0][TRIM_BITS-1:0] gold_trim;
  logic [NUM_PHASES-1:0][TRIM_ACC_BITS-1:0] gold_acc;
  logic [NUM_PHASES-1:0][TRIM_BITS-1:0] gate_trim;
  logic [NUM_PHASES-1:0][TRIM_ACC_BITS-1:0] gate_acc;
  logic started_q = 1'b0;

  hm_prot_balance gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .period_last_i(period_last_i),
      .enable_i     (enable_i),
      .bal_en_i     (bal_en_i),
      .bal_shift_i  (bal_shift_i),
      .trim_limit_i (trim_limit_i),
      .nph_i        (nph_i),
      .freeze_i     (freeze_i),
      .active_i     (active_i),
      .is_i         (is_i),
      .i_total_i    (i_total_i),
      .trim_o       (gold_trim),
      .acc_o        (gold_acc)
  );

  hm_prot_balance_mutant gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .period_last_i(period_last_i),
      .enable_i     (enable_i),
      .bal_en_i     (bal_en_i),
      .bal_shift_i  (bal_shift_i),
      .trim_limit_i (trim_limit_i),
      .nph_i        (nph_i),
      .freeze_i     (freeze_i),
      .active_i     (active_i),
      .is_i         (is_i),
      .i_total_i    (i_total_i),
      .trim_o       (gate_trim),
      .acc_o        (gate_acc)
  );

  // Both copies start in reset.
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) begin
      assert (gold_trim == gate_trim);
      assert (gold_acc == gate_acc);
    end
  end

endmodule
