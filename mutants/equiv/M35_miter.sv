// Miter of the sample intake against its mutant M35 for the equivalence proof.
module m35_miter
  import hm_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input timebase_t  tb_i,
    input sense_cfg_t cfg_i,
    input nph_t       nph_i,
    input logic       run_i,
    input logic       vadc_valid_i,
    input vadc_t      vadc_data_i,
    input logic       iadc_valid_i,
    input phase_idx_t iadc_phase_i,
    input iadc_t      iadc_data_i
);

  // OUTPUTS OF BOTH COPIES
  vsample_t   gold_vs;
  vsample_t   gate_vs;
  logic       gold_vloop_valid;
  logic       gate_vloop_valid;
  vrail_t     gold_vloop;
  vrail_t     gate_vloop;
  vrail_t     gold_vrail;
  vrail_t     gate_vrail;
  isample_t   gold_is;
  isample_t   gate_is;
  itot_t      gold_i_total;
  itot_t      gate_i_total;
  sense_evt_t gold_evt;
  sense_evt_t gate_evt;
  logic       gold_vmiss;
  logic       gate_vmiss;
  logic       gold_istale;
  logic       gate_istale;
  sense_tlm_t gold_tlm;
  sense_tlm_t gate_tlm;
  logic       started_q = 1'b0;

  hm_sense gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tb_i         (tb_i),
      .cfg_i        (cfg_i),
      .nph_i        (nph_i),
      .run_i        (run_i),
      .vadc_valid_i (vadc_valid_i),
      .vadc_data_i  (vadc_data_i),
      .iadc_valid_i (iadc_valid_i),
      .iadc_phase_i (iadc_phase_i),
      .iadc_data_i  (iadc_data_i),
      .vs_o         (gold_vs),
      .vloop_valid_o(gold_vloop_valid),
      .vloop_o      (gold_vloop),
      .vrail_o      (gold_vrail),
      .is_o         (gold_is),
      .i_total_o    (gold_i_total),
      .evt_o        (gold_evt),
      .vmiss_o      (gold_vmiss),
      .istale_o     (gold_istale),
      .tlm_o        (gold_tlm)
  );

  hm_sense_mutant gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tb_i         (tb_i),
      .cfg_i        (cfg_i),
      .nph_i        (nph_i),
      .run_i        (run_i),
      .vadc_valid_i (vadc_valid_i),
      .vadc_data_i  (vadc_data_i),
      .iadc_valid_i (iadc_valid_i),
      .iadc_phase_i (iadc_phase_i),
      .iadc_data_i  (iadc_data_i),
      .vs_o         (gate_vs),
      .vloop_valid_o(gate_vloop_valid),
      .vloop_o      (gate_vloop),
      .vrail_o      (gate_vrail),
      .is_o         (gate_is),
      .i_total_o    (gate_i_total),
      .evt_o        (gate_evt),
      .vmiss_o      (gate_vmiss),
      .istale_o     (gate_istale),
      .tlm_o        (gate_tlm)
  );

  // Both copies start in reset.
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS
  always_comb begin
    if (started_q) begin
      assert (gold_vs == gate_vs);
      assert (gold_vloop_valid == gate_vloop_valid);
      assert (gold_vloop == gate_vloop);
      assert (gold_vrail == gate_vrail);
      assert (gold_is == gate_is);
      assert (gold_i_total == gate_i_total);
      assert (gold_evt == gate_evt);
      assert (gold_vmiss == gate_vmiss);
      assert (gold_istale == gate_istale);
      assert (gold_tlm == gate_tlm);
    end
  end

endmodule
