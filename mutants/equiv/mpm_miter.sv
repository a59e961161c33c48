// Miter of the modulator selector against a mutant of it for the equivalence proofs.
module mpm_miter
  import hm_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         run_i,
    input mod_cfg_t                     cfg_i,
    input logic                         boost_i,
    input logic       [  SLOT_BITS-1:0] cycle_i,
    input logic                         edge_head_next_i,
    input logic       [ PHASE_BITS-1:0] k_next_i,
    input logic                         des_rise_i,
    input logic                         des_fall_i,
    input logic                         des_drop_i,
    input logic                         des_fine_i,
    input logic                         des_commit_i,
    input logic                         des_commit_fine_i,
    input phase_idx_t                   des_commit_phase_i,
    input logic                         tail_hold_i,
    input phase_idx_t                   tail_phase_i,
    input logic       [ PHASE_BITS-1:0] k_i,
    input duty_t                        duty_i,
    input logic                         clip_i,
    input logic                         runt_i,
    input logic                         none_i,
    input logic       [PERIOD_BITS-1:0] lsb_cycles_i,
    input phase_idx_t                   head_phase_i
);

  // OUTPUTS OF BOTH COPIES
  timebase_t                 gold_tb;
  timebase_t                 gate_tb;
  phase_idx_t                gold_des_phase;
  phase_idx_t                gate_des_phase;
  phase_idx_t                gold_des_phase_ahead;
  phase_idx_t                gate_des_phase_ahead;
  phase_mask_t               gold_des_select_ahead;
  phase_mask_t               gate_des_select_ahead;
  phase_idx_t                gold_des_phase_early;
  phase_idx_t                gate_des_phase_early;
  nph_t                      gold_nph_next;
  nph_t                      gate_nph_next;
  nph_t                      gold_nph_ahead;
  nph_t                      gate_nph_ahead;
  logic                      gold_des_high;
  logic                      gate_des_high;
  max_on_t                   gold_des_on;
  max_on_t                   gate_des_on;
  logic                      gold_des_at_min_on;
  logic                      gate_des_at_min_on;
  logic                      gold_des_at_max_on;
  logic                      gate_des_at_max_on;
  logic                      gold_des_can_rise;
  logic                      gate_des_can_rise;
  logic        [SLOT_BITS:0] gold_des_rem;
  logic        [SLOT_BITS:0] gate_des_rem;
  logic                      gold_window_start_next;
  logic                      gate_window_start_next;
  logic                      gold_window_last_next;
  logic                      gate_window_last_next;
  logic                      gold_rise_block;
  logic                      gate_rise_block;
  logic                      gold_head_ok;
  logic                      gate_head_ok;
  logic                      gold_crowd;
  logic                      gate_crowd;
  logic                      gold_short;
  logic                      gate_short;
  phase_mask_t               gold_pwm;
  phase_mask_t               gate_pwm;
  phase_mask_t               gold_active;
  phase_mask_t               gate_active;
  mod_evt_t                  gold_evt;
  mod_evt_t                  gate_evt;
  logic                      started_q = 1'b0;

  hm_mpm gold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .run_i              (run_i),
      .cfg_i              (cfg_i),
      .boost_i            (boost_i),
      .cycle_i            (cycle_i),
      .edge_head_next_i   (edge_head_next_i),
      .k_next_i           (k_next_i),
      .des_rise_i         (des_rise_i),
      .des_fall_i         (des_fall_i),
      .des_drop_i         (des_drop_i),
      .des_fine_i         (des_fine_i),
      .des_commit_i       (des_commit_i),
      .des_commit_fine_i  (des_commit_fine_i),
      .des_commit_phase_i (des_commit_phase_i),
      .tail_hold_i        (tail_hold_i),
      .tail_phase_i       (tail_phase_i),
      .k_i                (k_i),
      .duty_i             (duty_i),
      .clip_i             (clip_i),
      .runt_i             (runt_i),
      .none_i             (none_i),
      .lsb_cycles_i       (lsb_cycles_i),
      .head_phase_i       (head_phase_i),
      .tb_o               (gold_tb),
      .des_phase_o        (gold_des_phase),
      .des_phase_ahead_o  (gold_des_phase_ahead),
      .des_select_ahead_o (gold_des_select_ahead),
      .des_phase_early_o  (gold_des_phase_early),
      .nph_next_o         (gold_nph_next),
      .nph_ahead_o        (gold_nph_ahead),
      .des_high_o         (gold_des_high),
      .des_on_o           (gold_des_on),
      .des_at_min_on_o    (gold_des_at_min_on),
      .des_at_max_on_o    (gold_des_at_max_on),
      .des_can_rise_o     (gold_des_can_rise),
      .des_rem_o          (gold_des_rem),
      .window_start_next_o(gold_window_start_next),
      .window_last_next_o (gold_window_last_next),
      .rise_block_o       (gold_rise_block),
      .head_ok_o          (gold_head_ok),
      .crowd_o            (gold_crowd),
      .short_o            (gold_short),
      .pwm_o              (gold_pwm),
      .active_o           (gold_active),
      .evt_o              (gold_evt)
  );

  hm_mpm_mutant gate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .run_i              (run_i),
      .cfg_i              (cfg_i),
      .boost_i            (boost_i),
      .cycle_i            (cycle_i),
      .edge_head_next_i   (edge_head_next_i),
      .k_next_i           (k_next_i),
      .des_rise_i         (des_rise_i),
      .des_fall_i         (des_fall_i),
      .des_drop_i         (des_drop_i),
      .des_fine_i         (des_fine_i),
      .des_commit_i       (des_commit_i),
      .des_commit_fine_i  (des_commit_fine_i),
      .des_commit_phase_i (des_commit_phase_i),
      .tail_hold_i        (tail_hold_i),
      .tail_phase_i       (tail_phase_i),
      .k_i                (k_i),
      .duty_i             (duty_i),
      .clip_i             (clip_i),
      .runt_i             (runt_i),
      .none_i             (none_i),
      .lsb_cycles_i       (lsb_cycles_i),
      .head_phase_i       (head_phase_i),
      .tb_o               (gate_tb),
      .des_phase_o        (gate_des_phase),
      .des_phase_ahead_o  (gate_des_phase_ahead),
      .des_select_ahead_o (gate_des_select_ahead),
      .des_phase_early_o  (gate_des_phase_early),
      .nph_next_o         (gate_nph_next),
      .nph_ahead_o        (gate_nph_ahead),
      .des_high_o         (gate_des_high),
      .des_on_o           (gate_des_on),
      .des_at_min_on_o    (gate_des_at_min_on),
      .des_at_max_on_o    (gate_des_at_max_on),
      .des_can_rise_o     (gate_des_can_rise),
      .des_rem_o          (gate_des_rem),
      .window_start_next_o(gate_window_start_next),
      .window_last_next_o (gate_window_last_next),
      .rise_block_o       (gate_rise_block),
      .head_ok_o          (gate_head_ok),
      .crowd_o            (gate_crowd),
      .short_o            (gate_short),
      .pwm_o              (gate_pwm),
      .active_o           (gate_active),
      .evt_o              (gate_evt)
  );

  // Both copies start in reset.
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // DESIGNATED RISE
  // hm_lsb raises the designated phase only when hm_mpm reports that it may rise.
  always_comb begin
    if (started_q && des_rise_i) assume (gold_des_can_rise);
  end

`ifdef MITER_E_READ
  // E AS HM_LSB READS IT
  // For a mutant that changes an output only where hm_lsb does not read it: hm_lsb raises E only
  // while it is low and decides its fall only while it is high, and a head that falls stays E to
  // the end of its window, where neither D nor the phase count moves (mpm_edge_phase and
  // mpm_inv2_hold), so the held edge phase is the one that falls.
  always_comb begin
    if (started_q && des_rise_i) assume (!gold_des_high);
    if (started_q && des_fall_i) assume (gold_des_high);
    if (started_q && gold.hold_new) assume (gold.edge_mask_held == gold.des_mask);
  end
`endif

  // EQUAL OUTPUTS
  always_comb begin
    if (started_q) begin
      assert (gold_tb == gate_tb);
      assert (gold_des_phase == gate_des_phase);
      assert (gold_des_phase_ahead == gate_des_phase_ahead);
      assert (gold_des_select_ahead == gate_des_select_ahead);
      assert (gold_des_phase_early == gate_des_phase_early);
      assert (gold_nph_next == gate_nph_next);
      assert (gold_nph_ahead == gate_nph_ahead);
      assert (gold_des_high == gate_des_high);
      assert (gold_des_on == gate_des_on);
`ifdef MITER_E_READ
      // hm_lsb reads the minimum on-time compare of E only while E is high.
      assert (!gold_des_high || (gold_des_at_min_on == gate_des_at_min_on));
`else
      assert (gold_des_at_min_on == gate_des_at_min_on);
`endif
      assert (gold_des_at_max_on == gate_des_at_max_on);
      assert (gold_des_can_rise == gate_des_can_rise);
      assert (gold_des_rem == gate_des_rem);
      assert (gold_window_start_next == gate_window_start_next);
      assert (gold_window_last_next == gate_window_last_next);
      assert (gold_rise_block == gate_rise_block);
      assert (gold_head_ok == gate_head_ok);
      assert (gold_crowd == gate_crowd);
      assert (gold_short == gate_short);
      assert (gold_pwm == gate_pwm);
      assert (gold_active == gate_active);
      assert (gold_evt == gate_evt);
    end
  end

endmodule
