// Invariant 5 on hm_prot as immediate assertions for the formal tools.
module prot_inv5
  import hm_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input timebase_t   tb_i,
    input prot_cfg_t   cfg_i,
    input mod_cfg_t    mod_cfg_i,
    input logic        enable_i,
    input phase_mask_t active_i,
    input phase_mask_t pwm_i,
    input logic        boost_i,
    input vsample_t    vs_i,
    input isample_t    is_i,
    input itot_t       i_total_i,
    input logic        vmiss_i,
    input logic        istale_i,
    input phase_mask_t stage_fault_i
);

  phase_mask_t                                 phase_pwm;
  phase_mask_t                                 phase_en;
  phase_mask_t                                 hold;
  logic        [NUM_PHASES-1:0][TRIM_BITS-1:0] trim;
  logic                                        run;
  prot_sts_t                                   sts;

  hm_prot dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tb_i         (tb_i),
      .cfg_i        (cfg_i),
      .mod_cfg_i    (mod_cfg_i),
      .enable_i     (enable_i),
      .active_i     (active_i),
      .pwm_i        (pwm_i),
      .boost_i      (boost_i),
      .vs_i         (vs_i),
      .is_i         (is_i),
      .i_total_i    (i_total_i),
      .vmiss_i      (vmiss_i),
      .istale_i     (istale_i),
      .stage_fault_i(stage_fault_i),
      .phase_pwm_o  (phase_pwm),
      .phase_en_o   (phase_en),
      .hold_o       (hold),
      .trim_o       (trim),
      .run_o        (run),
      .sts_o        (sts)
  );

  // START IN RESET
  // The proof starts from any state, so the first step is held in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // FAULTS SEEN AT THE INPUTS
  logic pins_safe;
  logic source_now;
  logic force_now;
  logic held_now;

  assign pins_safe = (phase_pwm & phase_en) == '0;
  assign source_now = (vs_i.valid && cfg_i.fault_en[FLT_OV] && (vs_i.v > vrail_t'(cfg_i.ov_thr)))
      || (vs_i.valid && cfg_i.fault_en[FLT_UV] && (vs_i.v < vrail_t'(cfg_i.uv_thr)))
      || (cfg_i.fault_en[FLT_VMISS] && vmiss_i) || (cfg_i.fault_en[FLT_ISTALE] && istale_i);
  assign force_now = (cfg_i.fault_en & (sts.fault_raw | sts.fault_latch)) != '0;
  assign held_now = (cfg_i.fault_en & sts.fault_latch) != '0;

  // HISTORY
  logic stage_first_q;  // what the first synchronizer flop took
  logic stage_second_q;
  logic stage_due_q;
  logic source_due_q;
  logic force_due_q;
  logic held_due_q;
  logic force_pins_q;
  logic first_due_q;
  logic resumed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_first_q  <= 1'b0;
      stage_second_q <= 1'b0;
      stage_due_q    <= 1'b0;
      source_due_q   <= 1'b0;
      force_due_q    <= 1'b0;
      held_due_q     <= 1'b0;
      force_pins_q   <= 1'b0;
      first_due_q    <= 1'b0;
      resumed_q      <= 1'b0;
    end else begin
      stage_first_q  <= stage_fault_i != '0;
      stage_second_q <= stage_first_q;
      stage_due_q    <= stage_second_q && cfg_i.fault_en[FLT_STAGE];
      source_due_q   <= source_now;
      force_due_q    <= force_now;
      held_due_q     <= held_now;
      force_pins_q   <= enable_i && force_now;
      first_due_q    <= enable_i && force_now && !force_pins_q;
      resumed_q      <= held_due_q && !held_now;
    end
  end

  // INVARIANT 5
  always_comb begin
    if (started_q && rst_ni) begin
      assert (!stage_due_q || pins_safe);
      assert (!source_due_q || pins_safe);
      assert (!force_due_q || pins_safe);
      assert (!held_due_q || pins_safe);
      assert (!first_due_q || phase_en == '0);
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_ni) begin
      cover (!pins_safe);
      cover (stage_due_q && !held_now);
      cover (first_due_q && stage_due_q);
      cover (force_pins_q && phase_en != '0);
      cover (resumed_q && !pins_safe);
    end
  end

  // The trims and the hold vector do not bear on the invariant.
  logic unused_outputs;
  assign unused_outputs = ^{hold, trim, run, sts.trim_acc, sts.oc_trunc};

endmodule
