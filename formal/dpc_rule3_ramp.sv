// Rule 3 (di/dt) and the cap part of rule 1 on hm_dpc_grant.
module dpc_rule3_ramp
  import hm_dpc_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input grant_cfg_t                                   cfg_i,
    input logic       [NUM_ENGINES-1:0][READY_BITS-1:0] ready_i,
    input budget_t                                      power_budget_i,
    input droop_cap_t                                   droop_cap_i
);

  localparam int unsigned RAMP_SUM_BITS = RAMP_CAP_BITS + 1;
  localparam int unsigned CAP_SUM_BITS = BUDGET_BITS + 1;

  typedef logic [RAMP_SUM_BITS-1:0] ramp_sum_t;
  typedef logic [CAP_SUM_BITS-1:0] cap_sum_t;

  engine_mask_t  grant;
  count_t        demand;
  grant_status_t status;

  hm_dpc_grant dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .ready_i       (ready_i),
      .power_budget_i(power_budget_i),
      .droop_cap_i   (droop_cap_i),
      .grant_o       (grant),
      .demand_o      (demand),
      .status_o      (status)
  );

  // START IN RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // HISTORY
  count_t          allowance_past_q;
  ramp_cap_t       ramp_past_q;
  budget_t         step_past_q;
  budget_t         power_past_q;
  logic      [1:0] droop_active_past_q;
  budget_t   [1:0] droop_cap_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allowance_past_q    <= '0;
      ramp_past_q         <= '0;
      step_past_q         <= '0;
      power_past_q        <= '0;
      droop_active_past_q <= '0;
      droop_cap_past_q    <= '0;
    end else begin
      allowance_past_q    <= status.allowance;
      ramp_past_q         <= status.ramp_cap;
      step_past_q         <= cfg_i.ramp_step;
      power_past_q        <= power_budget_i;
      droop_active_past_q <= {droop_active_past_q[0], droop_cap_i.active};
      droop_cap_past_q    <= {droop_cap_past_q[0], droop_cap_i.cap};
    end
  end

  count_t   grant_count;
  cap_sum_t allowance_limit;
  cap_sum_t allowance_droop_limit;
  cap_sum_t grant_droop_limit;

  always_comb begin
    grant_count = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      grant_count = grant_count + count_t'(grant[e]);
    end
  end

  assign allowance_limit = (cap_sum_t'(status.budget) + cap_sum_t'(15)) >> BUDGET_FRAC_BITS;
  assign allowance_droop_limit = (cap_sum_t'(droop_cap_past_q[0]) + cap_sum_t'(15)) >> BUDGET_FRAC_BITS;
  assign grant_droop_limit = (cap_sum_t'(droop_cap_past_q[1]) + cap_sum_t'(15)) >> BUDGET_FRAC_BITS;

  // RULE 3 AND THE DROOP CAP
  // The cap on the grants follows in steps, each checked on its own: the
  // allowance stays within the budget and so within the cap, one cycle later
  // the allowance of the decision in stage B does, and the grants stay within
  // that allowance.
  always_comb begin
    if (started_q && rst_ni) begin
      assert (cap_sum_t'(status.allowance) <= allowance_limit);
      assert (!droop_active_past_q[0] || cap_sum_t'(status.allowance) <= allowance_droop_limit);
      assert (!droop_active_past_q[1] || cap_sum_t'(allowance_past_q) <= grant_droop_limit);
      assert (grant_count <= allowance_past_q);
      assert (status.budget <= budget_t'(ramp_past_q >> RAMP_FRAC_BITS));
      assert (status.budget <= power_past_q);
      assert (!droop_active_past_q[0] || status.budget <= droop_cap_past_q[0]);
      assert (ramp_sum_t'(status.ramp_cap) <= ramp_sum_t'(ramp_past_q) + ramp_sum_t'(step_past_q));
      assert (!droop_active_past_q[0]
          || status.ramp_cap <= ramp_cap_t'(droop_cap_past_q[0]) << RAMP_FRAC_BITS);
      assert (!droop_active_past_q[1] || cap_sum_t'(grant_count) <= grant_droop_limit);
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_ni) begin
      cover (status.ramp_cap == ramp_past_q + ramp_cap_t'(step_past_q) && step_past_q != '0);
      cover (droop_active_past_q[1] && cap_sum_t'(grant_count) == grant_droop_limit && grant_count != '0);
      cover (status.ramp_cap < ramp_past_q && !droop_active_past_q[0]);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{demand, status.allowance};

endmodule
