// Harmattan-MPM top level: 16-phase modulator and voltage-loop controller.
module hm_top
  import hm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 SLAVE
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // TARGET VOLTAGE
    input  logic                  tgt_valid_i,
    output logic                  tgt_ready_o,
    input  logic [VCODE_BITS-1:0] tgt_code_i,
    input  logic [ SLEW_BITS-1:0] tgt_slew_i,

    // VOLTAGE ADC
    input logic                 vadc_valid_i,
    input logic [VADC_BITS-1:0] vadc_data_i,

    // CURRENT ADC
    input logic                  iadc_valid_i,
    input logic [PHASE_BITS-1:0] iadc_phase_i,
    input logic [ IADC_BITS-1:0] iadc_data_i,

    // STAGE FAULTS
    input logic [NUM_PHASES-1:0] stage_fault_i,

    // PHASE DRIVE
    output logic [NUM_PHASES-1:0] phase_pwm_o,
    output logic [NUM_PHASES-1:0] phase_en_o,

    // FINE DELAY
    output logic                  fine_strobe_o,
    output logic [PHASE_BITS-1:0] fine_phase_o,
    output logic [ FINE_BITS-1:0] fine_code_o,

    output logic irq_o
);

  // RESET
  logic rst_n;

  hm_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // INTERCONNECT
  timebase_t                                   tb;
  logic                                        enable;
  logic                                        run;
  sense_cfg_t                                  sense_cfg;
  ref_cfg_t                                    ref_cfg;
  comp_cfg_t                                   comp_cfg;
  mod_cfg_t                                    mod_cfg;
  prot_cfg_t                                   prot_cfg;

  vsample_t                                    vsample;
  logic                                        vloop_valid;
  vrail_t                                      vloop;
  vrail_t                                      vrail;
  isample_t                                    isample;
  itot_t                                       i_total;
  sense_evt_t                                  sense_evt;
  sense_tlm_t                                  sense_tlm;
  logic                                        vmiss;
  logic                                        istale;

  vref_t                                       ref_ll;
  vcode_t                                      target;
  ramp_t                                       ramp;
  logic                                        ramp_busy;
  ref_evt_t                                    ref_evt;

  logic                                        duty_valid;
  comp_duty_t                                  duty;
  logic                                        boost;
  comp_evt_t                                   comp_evt;

  phase_mask_t                                 mod_pwm;
  phase_mask_t                                 active;
  mod_evt_t                                    mod_evt;

  phase_mask_t                                 hold;
  logic        [NUM_PHASES-1:0][TRIM_BITS-1:0] trim;
  prot_sts_t                                   prot_sts;

  // SENSING
  hm_sense u_sense (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tb_i         (tb),
      .cfg_i        (sense_cfg),
      .nph_i        (mod_cfg.nph),
      .run_i        (run),
      .vadc_valid_i (vadc_valid_i),
      .vadc_data_i  (vadc_data_i),
      .iadc_valid_i (iadc_valid_i),
      .iadc_phase_i (iadc_phase_i),
      .iadc_data_i  (iadc_data_i),
      .vs_o         (vsample),
      .vloop_valid_o(vloop_valid),
      .vloop_o      (vloop),
      .vrail_o      (vrail),
      .is_o         (isample),
      .i_total_o    (i_total),
      .evt_o        (sense_evt),
      .vmiss_o      (vmiss),
      .istale_o     (istale),
      .tlm_o        (sense_tlm)
  );

  // REFERENCE AND LOAD LINE
  hm_ref u_ref (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .tb_i       (tb),
      .cfg_i      (ref_cfg),
      .enable_i   (enable),
      .run_i      (run),
      .tgt_valid_i(tgt_valid_i),
      .tgt_code_i (tgt_code_i),
      .tgt_slew_i (tgt_slew_i),
      .vrail_i    (vrail),
      .i_total_i  (i_total),
      .tgt_ready_o(tgt_ready_o),
      .ref_ll_o   (ref_ll),
      .target_o   (target),
      .ramp_o     (ramp),
      .ramp_busy_o(ramp_busy),
      .evt_o      (ref_evt)
  );

  // COMPENSATOR
  hm_comp u_comp (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tb_i         (tb),
      .cfg_i        (comp_cfg),
      .run_i        (run),
      .duty_limit_i (mod_cfg.duty_limit),
      .ref_ll_i     (ref_ll),
      .vloop_valid_i(vloop_valid),
      .vloop_i      (vloop),
      .duty_valid_o (duty_valid),
      .duty_o       (duty),
      .boost_o      (boost),
      .evt_o        (comp_evt)
  );

  // MODULATOR
  duty_t                         cmd_duty;
  carry_t                        cmd_served;
  carry_slot_t                   cmd_slot;
  phase_idx_t                    des_phase;
  phase_idx_t                    des_phase_ahead;
  phase_mask_t                   des_select_ahead;
  phase_idx_t                    des_phase_early;
  nph_t                          nph_next;
  nph_t                          nph_ahead;
  logic                          des_high;
  max_on_t                       des_on;
  logic                          des_at_min_on;
  logic                          des_at_max_on;
  logic                          des_can_rise;
  logic        [    SLOT_BITS:0] des_rem;
  logic                          window_start_next;
  logic                          window_last_next;
  logic                          rise_block;
  logic        [  SLOT_BITS-1:0] cycle;
  logic                          edge_head_next;
  logic        [ PHASE_BITS-1:0] k_next;
  logic                          des_rise;
  logic                          des_fall;
  logic                          des_drop;
  logic                          des_fine;
  logic                          des_commit;
  logic                          des_commit_fine;
  phase_idx_t                    des_commit_phase;
  logic                          tail_hold;
  phase_idx_t                    tail_phase;
  logic        [ PHASE_BITS-1:0] lsb_k;
  logic                          lsb_none;
  logic        [PERIOD_BITS-1:0] lsb_cycles;
  phase_idx_t                    head_phase;
  logic                          head_ok;
  logic                          crowd;
  logic                          short;
  duty_t                         lsb_duty;
  logic                          lsb_clip;
  logic                          lsb_runt;
  logic                          report_valid;
  carry_slot_t                   report_slot;
  carry_t                        report_served;
  carry_t                        report_adjust;

  hm_sdq u_sdq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .run_i          (run),
      .cfg_i          (mod_cfg),
      .tb_i           (tb),
      .duty_valid_i   (duty_valid),
      .duty_i         (duty),
      .des_phase_i    (des_phase_early),
      .report_valid_i (report_valid),
      .report_slot_i  (report_slot),
      .report_served_i(report_served),
      .report_adjust_i(report_adjust),
      .cmd_duty_o     (cmd_duty),
      .cmd_served_o   (cmd_served),
      .cmd_slot_o     (cmd_slot)
  );

  hm_lsb u_lsb (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .run_i              (run),
      .cfg_i              (mod_cfg),
      .tb_i               (tb),
      .cmd_duty_i         (cmd_duty),
      .cmd_served_i       (cmd_served),
      .cmd_slot_i         (cmd_slot),
      .trim_i             (trim),
      .hold_i             (hold),
      .boost_i            (boost),
      .des_phase_i        (des_phase),
      .des_phase_ahead_i  (des_phase_ahead),
      .des_select_ahead_i (des_select_ahead),
      .nph_next_i         (nph_next),
      .nph_ahead_i        (nph_ahead),
      .des_high_i         (des_high),
      .des_on_i           (des_on),
      .des_at_min_on_i    (des_at_min_on),
      .des_at_max_on_i    (des_at_max_on),
      .des_can_rise_i     (des_can_rise),
      .des_rem_i          (des_rem),
      .window_start_next_i(window_start_next),
      .window_last_next_i (window_last_next),
      .rise_block_i       (rise_block),
      .head_ok_i          (head_ok),
      .crowd_i            (crowd),
      .short_i            (short),
      .cycle_o            (cycle),
      .edge_head_next_o   (edge_head_next),
      .k_next_o           (k_next),
      .des_rise_o         (des_rise),
      .des_fall_o         (des_fall),
      .des_drop_o         (des_drop),
      .des_fine_o         (des_fine),
      .des_commit_o       (des_commit),
      .des_commit_fine_o  (des_commit_fine),
      .des_commit_phase_o (des_commit_phase),
      .tail_hold_o        (tail_hold),
      .tail_phase_o       (tail_phase),
      .k_o                (lsb_k),
      .none_o             (lsb_none),
      .lsb_cycles_o       (lsb_cycles),
      .head_phase_o       (head_phase),
      .duty_o             (lsb_duty),
      .clip_o             (lsb_clip),
      .runt_o             (lsb_runt),
      .fine_strobe_o      (fine_strobe_o),
      .fine_phase_o       (fine_phase_o),
      .fine_code_o        (fine_code_o),
      .report_valid_o     (report_valid),
      .report_slot_o      (report_slot),
      .report_served_o    (report_served),
      .report_adjust_o    (report_adjust)
  );

  hm_mpm u_mpm (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .run_i              (run),
      .cfg_i              (mod_cfg),
      .boost_i            (boost),
      .cycle_i            (cycle),
      .edge_head_next_i   (edge_head_next),
      .k_next_i           (k_next),
      .des_rise_i         (des_rise),
      .des_fall_i         (des_fall),
      .des_drop_i         (des_drop),
      .des_fine_i         (des_fine),
      .des_commit_i       (des_commit),
      .des_commit_fine_i  (des_commit_fine),
      .des_commit_phase_i (des_commit_phase),
      .tail_hold_i        (tail_hold),
      .tail_phase_i       (tail_phase),
      .k_i                (lsb_k),
      .duty_i             (lsb_duty),
      .clip_i             (lsb_clip),
      .runt_i             (lsb_runt),
      .none_i             (lsb_none),
      .lsb_cycles_i       (lsb_cycles),
      .head_phase_i       (head_phase),
      .tb_o               (tb),
      .des_phase_o        (des_phase),
      .des_phase_ahead_o  (des_phase_ahead),
      .des_select_ahead_o (des_select_ahead),
      .des_phase_early_o  (des_phase_early),
      .nph_next_o         (nph_next),
      .nph_ahead_o        (nph_ahead),
      .des_high_o         (des_high),
      .des_on_o           (des_on),
      .des_at_min_on_o    (des_at_min_on),
      .des_at_max_on_o    (des_at_max_on),
      .des_can_rise_o     (des_can_rise),
      .des_rem_o          (des_rem),
      .window_start_next_o(window_start_next),
      .window_last_next_o (window_last_next),
      .rise_block_o       (rise_block),
      .head_ok_o          (head_ok),
      .crowd_o            (crowd),
      .short_o            (short),
      .pwm_o              (mod_pwm),
      .active_o           (active),
      .evt_o              (mod_evt)
  );

  // PROTECTION AND PINS
  hm_prot u_prot (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tb_i         (tb),
      .cfg_i        (prot_cfg),
      .mod_cfg_i    (mod_cfg),
      .enable_i     (enable),
      .active_i     (active),
      .pwm_i        (mod_pwm),
      .boost_i      (boost),
      .vs_i         (vsample),
      .is_i         (isample),
      .i_total_i    (i_total),
      .vmiss_i      (vmiss),
      .istale_i     (istale),
      .stage_fault_i(stage_fault_i),
      .phase_pwm_o  (phase_pwm_o),
      .phase_en_o   (phase_en_o),
      .hold_o       (hold),
      .trim_o       (trim),
      .run_o        (run),
      .sts_o        (prot_sts)
  );

  // REGISTERS
  hm_regs u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .tb_i       (tb),
      .sense_tlm_i(sense_tlm),
      .sense_evt_i(sense_evt),
      .target_i   (target),
      .ramp_i     (ramp),
      .ramp_busy_i(ramp_busy),
      .ref_evt_i  (ref_evt),
      .comp_evt_i (comp_evt),
      .comp_duty_i(duty),
      .mod_evt_i  (mod_evt),
      .prot_sts_i (prot_sts),
      .run_i      (run),
      .enable_o   (enable),
      .sense_cfg_o(sense_cfg),
      .ref_cfg_o  (ref_cfg),
      .comp_cfg_o (comp_cfg),
      .mod_cfg_o  (mod_cfg),
      .prot_cfg_o (prot_cfg),
      .irq_o      (irq_o)
  );

endmodule
