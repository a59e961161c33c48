// Miter of the compensator against its mutant M32, with the loop samples from the sample intake.
module m32_miter
  import hm_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input timebase_t  tb_i,
    input comp_cfg_t  cfg_i,
    input logic       run_i,
    input comp_duty_t duty_limit_i,
    input vref_t      ref_ll_i,
    input sense_cfg_t sense_cfg_i,
    input nph_t       nph_i,
    input logic       vadc_valid_i,
    input vadc_t      vadc_data_i,
    input logic       iadc_valid_i,
    input phase_idx_t iadc_phase_i,
    input iadc_t      iadc_data_i
);

  // TIME BASE
  // The in-slot count steps from zero at reset in every cycle, as hm_lsb counts it, and
  // slot_start is set at count zero, as hm_mpm forms it. The other fields are free.
  logic      [SLOT_BITS-1:0] cycle_q;
  timebase_t                 tb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  always_comb begin
    tb            = tb_i;
    tb.cycle      = cycle_q;
    tb.slot_start = cycle_q == '0;
  end

  // SAMPLE INTAKE
  // The loop samples reach hm_comp from hm_sense, as in hm_top. Its other outputs are left open.
  vsample_t   vs;
  logic       vloop_valid;
  vrail_t     vloop;
  vrail_t     vrail;
  isample_t   is;
  itot_t      i_total;
  sense_evt_t sense_evt;
  logic       vmiss;
  logic       istale;
  sense_tlm_t sense_tlm;

  hm_sense u_sense (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tb_i         (tb),
      .cfg_i        (sense_cfg_i),
      .nph_i        (nph_i),
      .run_i        (run_i),
      .vadc_valid_i (vadc_valid_i),
      .vadc_data_i  (vadc_data_i),
      .iadc_valid_i (iadc_valid_i),
      .iadc_phase_i (iadc_phase_i),
      .iadc_data_i  (iadc_data_i),
      .vs_o         (vs),
      .vloop_valid_o(vloop_valid),
      .vloop_o      (vloop),
      .vrail_o      (vrail),
      .is_o         (is),
      .i_total_o    (i_total),
      .evt_o        (sense_evt),
      .vmiss_o      (vmiss),
      .istale_o     (istale),
      .tlm_o        (sense_tlm)
  );

  // BOTH COPIES
  m39_miter compensators (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tb_i         (tb),
      .cfg_i        (cfg_i),
      .run_i        (run_i),
      .duty_limit_i (duty_limit_i),
      .ref_ll_i     (ref_ll_i),
      .vloop_valid_i(vloop_valid),
      .vloop_i      (vloop)
  );

endmodule
