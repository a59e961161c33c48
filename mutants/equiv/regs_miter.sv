// Miter of the register file against a mutant of it for the equivalence proofs.
module regs_miter
  import hm_pkg::*;
  import hm_reg_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              psel_i,
    input logic              penable_i,
    input logic              pwrite_i,
    input reg_addr_t         paddr_i,
    input logic       [31:0] pwdata_i,
    input logic       [ 3:0] pstrb_i,
    input logic       [ 2:0] pprot_i,
    input timebase_t         tb_i,
    input sense_tlm_t        sense_tlm_i,
    input sense_evt_t        sense_evt_i,
    input vcode_t            target_i,
    input ramp_t             ramp_i,
    input logic              ramp_busy_i,
    input ref_evt_t          ref_evt_i,
    input comp_evt_t         comp_evt_i,
    input comp_duty_t        comp_duty_i,
    input mod_evt_t          mod_evt_i,
    input prot_sts_t         prot_sts_i,
    input logic              run_i
);

  // OUTPUTS OF BOTH COPIES
  logic       [31:0] gold_prdata;
  logic       [31:0] gate_prdata;
  logic              gold_pready;
  logic              gate_pready;
  logic              gold_pslverr;
  logic              gate_pslverr;
  logic              gold_enable;
  logic              gate_enable;
  sense_cfg_t        gold_sense_cfg;
  sense_cfg_t        gate_sense_cfg;
  ref_cfg_t          gold_ref_cfg;
  ref_cfg_t          gate_ref_cfg;
  comp_cfg_t         gold_comp_cfg;
  comp_cfg_t         gate_comp_cfg;
  mod_cfg_t          gold_mod_cfg;
  mod_cfg_t          gate_mod_cfg;
  prot_cfg_t         gold_prot_cfg;
  prot_cfg_t         gate_prot_cfg;
  logic              gold_irq;
  logic              gate_irq;
  logic              started_q = 1'b0;

  hm_regs gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .prdata_o   (gold_prdata),
      .pready_o   (gold_pready),
      .pslverr_o  (gold_pslverr),
      .tb_i       (tb_i),
      .sense_tlm_i(sense_tlm_i),
      .sense_evt_i(sense_evt_i),
      .target_i   (target_i),
      .ramp_i     (ramp_i),
      .ramp_busy_i(ramp_busy_i),
      .ref_evt_i  (ref_evt_i),
      .comp_evt_i (comp_evt_i),
      .comp_duty_i(comp_duty_i),
      .mod_evt_i  (mod_evt_i),
      .prot_sts_i (prot_sts_i),
      .run_i      (run_i),
      .enable_o   (gold_enable),
      .sense_cfg_o(gold_sense_cfg),
      .ref_cfg_o  (gold_ref_cfg),
      .comp_cfg_o (gold_comp_cfg),
      .mod_cfg_o  (gold_mod_cfg),
      .prot_cfg_o (gold_prot_cfg),
      .irq_o      (gold_irq)
  );

  hm_regs_mutant gate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .prdata_o   (gate_prdata),
      .pready_o   (gate_pready),
      .pslverr_o  (gate_pslverr),
      .tb_i       (tb_i),
      .sense_tlm_i(sense_tlm_i),
      .sense_evt_i(sense_evt_i),
      .target_i   (target_i),
      .ramp_i     (ramp_i),
      .ramp_busy_i(ramp_busy_i),
      .ref_evt_i  (ref_evt_i),
      .comp_evt_i (comp_evt_i),
      .comp_duty_i(comp_duty_i),
      .mod_evt_i  (mod_evt_i),
      .prot_sts_i (prot_sts_i),
      .run_i      (run_i),
      .enable_o   (gate_enable),
      .sense_cfg_o(gate_sense_cfg),
      .ref_cfg_o  (gate_ref_cfg),
      .comp_cfg_o (gate_comp_cfg),
      .mod_cfg_o  (gate_mod_cfg),
      .prot_cfg_o (gate_prot_cfg),
      .irq_o      (gate_irq)
  );

  // Both copies start in reset.
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS
  always_comb begin
    if (started_q) begin
      assert (gold_prdata == gate_prdata);
      assert (gold_pready == gate_pready);
      assert (gold_pslverr == gate_pslverr);
      assert (gold_enable == gate_enable);
      assert (gold_sense_cfg == gate_sense_cfg);
      assert (gold_ref_cfg == gate_ref_cfg);
      assert (gold_comp_cfg == gate_comp_cfg);
      assert (gold_mod_cfg == gate_mod_cfg);
      assert (gold_prot_cfg == gate_prot_cfg);
      assert (gold_irq == gate_irq);
    end
  end

endmodule
