// Miter of the edge generator against a mutant of it for the equivalence proofs.
module lsb_miter
  import hm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,
    input mod_cfg_t cfg_i,
    input timebase_t tb_i,
    input duty_t cmd_duty_i,
    input carry_t cmd_served_i,
    input carry_slot_t cmd_slot_i,
    input logic [NUM_PHASES-1:0][TRIM_BITS-1:0] trim_i,
    input phase_mask_t hold_i,
    input logic boost_i,
    input phase_idx_t des_phase_i,
    input phase_idx_t des_phase_ahead_i,
    input nph_t nph_next_i,
    input nph_t nph_ahead_i,
    input logic des_high_i,
    input max_on_t des_on_i,
    input logic des_at_min_on_i,
    input logic des_at_max_on_i,
    input logic des_can_rise_i,
    input logic [SLOT_BITS:0] des_rem_i,
    input logic window_start_next_i,
    input logic window_last_next_i,
    input logic rise_block_i,
    input logic head_ok_i,
    input logic crowd_i,
    input logic short_i
);

  // OUTPUTS OF BOTH COPIES
  logic [SLOT_BITS-1:0] gold_cycle;
  logic [SLOT_BITS-1:0] gate_cycle;
  logic gold_edge_head_next;
  logic gate_edge_head_next;
  logic [PHASE_BITS-1:0] gold_k_next;
  logic [PHASE_BITS-1:0] gate_k_next;
  logic gold_des_rise;
  logic gate_des_rise;
  logic gold_des_fall;
  logic gate_des_fall;
  logic gold_des_drop;
  logic gate_des_drop;
  logic gold_des_fine;
  logic gate_des_fine;
  logic gold_des_commit;
  logic gate_des_commit;
  logic gold_des_commit_fine;
  logic gate_des_commit_fine;
  phase_idx_t gold_des_commit_phase;
  phase_idx_t gate_des_commit_phase;
  logic gold_tail_hold;
  logic gate_tail_hold;
  phase_idx_t gold_tail_phase;
  phase_idx_t gate_tail_phase;
  logic [PHASE_BITS-1:0] gold_k;
  logic [PHASE_BITS-1:0] gate_k;
  logic gold_none;
  logic gate_none;
  logic [PERIOD_BITS-1:0] gold_lsb_cycles;
  logic [PERIOD_BITS-1:0] gate_lsb_cycles;
  phase_idx_t gold_head_phase;
  phase_idx_t gate_head_phase;
  duty_t gold_duty;
  duty_t gate_duty;
  logic gold_clip;
  logic gate_clip;
  logic gold_runt;
  logic gate_runt;
  logic gold_fine_strobe;
  logic gate_fine_strobe;
  phase_idx_t gold_fine_phase;
  phase_idx_t gate_fine_phase;
  logic [FINE_BITS-1:0] gold_fine_code;
  logic [FINE_BITS-1:0] gate_fine_code;
  logic gold_report_valid;
  logic gate_report_valid;
  carry_slot_t gold_report_slot;
  carry_slot_t gate_report_slot;
  carry_t gold_report_served;
  carry_t gate_report_served;
  carry_t gold_report_adjust;
  carry_t gate_report_adjust;
  logic started_q = 1'b0;

  // hm_mpm registers the select of des_phase_ahead beside it.
  phase_mask_t des_select_ahead;

  assign des_select_ahead = phase_mask_t'(1) << des_phase_ahead_i;

  hm_lsb gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .run_i(run_i),
      .cfg_i(cfg_i),
      .tb_i(tb_i),
      .cmd_duty_i(cmd_duty_i),
      .cmd_served_i(cmd_served_i),
      .cmd_slot_i(cmd_slot_i),
      .trim_i(trim_i),
      .hold_i(hold_i),
      .boost_i(boost_i),
      .des_phase_i(des_phase_i),
      .des_phase_ahead_i(des_phase_ahead_i),
      .des_select_ahead_i(des_select_ahead),
      .nph_next_i(nph_next_i),
      .nph_ahead_i(nph_ahead_i),
      .des_high_i(des_high_i),
      .des_on_i(des_on_i),
      .des_at_min_on_i(des_at_min_on_i),
      .des_at_max_on_i(des_at_max_on_i),
      .des_can_rise_i(des_can_rise_i),
      .des_rem_i(des_rem_i),
      .window_start_next_i(window_start_next_i),
      .window_last_next_i(window_last_next_i),
      .rise_block_i(rise_block_i),
      .head_ok_i(head_ok_i),
      .crowd_i(crowd_i),
      .short_i(short_i),
      .cycle_o(gold_cycle),
      .edge_head_next_o(gold_edge_head_next),
      .k_next_o(gold_k_next),
      .des_rise_o(gold_des_rise),
      .des_fall_o(gold_des_fall),
      .des_drop_o(gold_des_drop),
      .des_fine_o(gold_des_fine),
      .des_commit_o(gold_des_commit),
      .des_commit_fine_o(gold_des_commit_fine),
      .des_commit_phase_o(gold_des_commit_phase),
      .tail_hold_o(gold_tail_hold),
      .tail_phase_o(gold_tail_phase),
      .k_o(gold_k),
      .none_o(gold_none),
      .lsb_cycles_o(gold_lsb_cycles),
      .head_phase_o(gold_head_phase),
      .duty_o(gold_duty),
      .clip_o(gold_clip),
      .runt_o(gold_runt),
      .fine_strobe_o(gold_fine_strobe),
      .fine_phase_o(gold_fine_phase),
      .fine_code_o(gold_fine_code),
      .report_valid_o(gold_report_valid),
      .report_slot_o(gold_report_slot),
      .report_served_o(gold_report_served),
      .report_adjust_o(gold_report_adjust)
  );

  hm_lsb_mutant gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .run_i(run_i),
      .cfg_i(cfg_i),
      .tb_i(tb_i),
      .cmd_duty_i(cmd_duty_i),
      .cmd_served_i(cmd_served_i),
      .cmd_slot_i(cmd_slot_i),
      .trim_i(trim_i),
      .hold_i(hold_i),
      .boost_i(boost_i),
      .des_phase_i(des_phase_i),
      .des_phase_ahead_i(des_phase_ahead_i),
      .des_select_ahead_i(des_select_ahead),
      .nph_next_i(nph_next_i),
      .nph_ahead_i(nph_ahead_i),
      .des_high_i(des_high_i),
      .des_on_i(des_on_i),
      .des_at_min_on_i(des_at_min_on_i),
      .des_at_max_on_i(des_at_max_on_i),
      .des_can_rise_i(des_can_rise_i),
      .des_rem_i(des_rem_i),
      .window_start_next_i(window_start_next_i),
      .window_last_next_i(window_last_next_i),
      .rise_block_i(rise_block_i),
      .head_ok_i(head_ok_i),
      .crowd_i(crowd_i),
      .short_i(short_i),
      .cycle_o(gate_cycle),
      .edge_head_next_o(gate_edge_head_next),
      .k_next_o(gate_k_next),
      .des_rise_o(gate_des_rise),
      .des_fall_o(gate_des_fall),
      .des_drop_o(gate_des_drop),
      .des_fine_o(gate_des_fine),
      .des_commit_o(gate_des_commit),
      .des_commit_fine_o(gate_des_commit_fine),
      .des_commit_phase_o(gate_des_commit_phase),
      .tail_hold_o(gate_tail_hold),
      .tail_phase_o(gate_tail_phase),
      .k_o(gate_k),
      .none_o(gate_none),
      .lsb_cycles_o(gate_lsb_cycles),
      .head_phase_o(gate_head_phase),
      .duty_o(gate_duty),
      .clip_o(gate_clip),
      .runt_o(gate_runt),
      .fine_strobe_o(gate_fine_strobe),
      .fine_phase_o(gate_fine_phase),
      .fine_code_o(gate_fine_code),
      .report_valid_o(gate_report_valid),
      .report_slot_o(gate_report_slot),
      .report_served_o(gate_report_served),
      .report_adjust_o(gate_report_adjust)
  );

  // Both copies start in reset.
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // FIRST WINDOW START
  // hm_mpm's time base starts at slot 0 after reset, so its first window start designates a
  // phase other than 0 at two or more phases, and so does the edge phase that it gives. The proof
  // of invariant 2 shows the time base and the designation.
  logic seen_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_start_q <= 1'b0;
    end else if (window_start_next_i) begin
      seen_start_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni && window_start_next_i && !seen_start_q) begin
      assume (des_phase_i != '0 || nph_next_i == '0);
    end
  end

  // EQUAL OUTPUTS
  always_comb begin
    if (started_q) begin
      assert (gold_cycle == gate_cycle);
      assert (gold_edge_head_next == gate_edge_head_next);
      assert (gold_k_next == gate_k_next);
      assert (gold_des_rise == gate_des_rise);
      assert (gold_des_fall == gate_des_fall);
      assert (gold_des_drop == gate_des_drop);
      assert (gold_des_fine == gate_des_fine);
      assert (gold_des_commit == gate_des_commit);
      assert (gold_des_commit_fine == gate_des_commit_fine);
      assert (gold_des_commit_phase == gate_des_commit_phase);
      assert (gold_tail_hold == gate_tail_hold);
      assert (gold_tail_phase == gate_tail_phase);
      assert (gold_k == gate_k);
      assert (gold_none == gate_none);
      assert (gold_lsb_cycles == gate_lsb_cycles);
      assert (gold_head_phase == gate_head_phase);
      assert (gold_duty == gate_duty);
      assert (gold_clip == gate_clip);
      assert (gold_runt == gate_runt);
      assert (gold_fine_strobe == gate_fine_strobe);
      assert (gold_fine_phase == gate_fine_phase);
      assert (gold_fine_code == gate_fine_code);
      assert (gold_report_valid == gate_report_valid);
      assert (gold_report_slot == gate_report_slot);
      assert (gold_report_served == gate_report_served);
      assert (gold_report_adjust == gate_report_adjust);
    end
  end

endmodule
