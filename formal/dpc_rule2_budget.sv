// Rule 2 (budget) on hm_dpc_grant: enabled engines only, within the ready count, within the allowance.
module dpc_rule2_budget
  import hm_dpc_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input grant_cfg_t                                   cfg_i,
    input logic       [NUM_ENGINES-1:0][READY_BITS-1:0] ready_i,
    input budget_t                                      power_budget_i,
    input droop_cap_t                                   droop_cap_i
);

  localparam int unsigned BALANCE_BITS = BUDGET_BITS + 2;

  typedef logic signed [BALANCE_BITS-1:0] balance_t;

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
  logic     [2:0][NUM_ENGINES-1:0][READY_BITS-1:0] ready_past_q;
  logic     [1:0][NUM_ENGINES-1:0]                 grant_past_q;
  count_t                                          allowance_past_q;
  balance_t                                        balance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_past_q     <= '0;
      grant_past_q     <= '0;
      allowance_past_q <= '0;
      balance_q        <= '0;
    end else begin
      ready_past_q <= {ready_past_q[1:0], ready_i};
      grant_past_q <= {grant_past_q[0], grant};
      allowance_past_q <= status.allowance;
      balance_q <= balance_q + balance_t'(status.budget)
          - (balance_t'(status.allowance) <<< BUDGET_FRAC_BITS);
    end
  end

  count_t       grant_count;
  engine_mask_t within_ready;

  always_comb begin
    grant_count = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      grant_count = grant_count + count_t'(grant[e]);
      within_ready[e] = {1'b0, ready_past_q[2][e]}
          > (READY_BITS + 1)'(grant_past_q[1][e]) + (READY_BITS + 1)'(grant_past_q[0][e]);
    end
  end

  // RULE 2
  always_comb begin
    if (started_q && rst_ni) begin
      assert ((grant & ~cfg_i.enable) == '0);
      assert ((grant & ~within_ready) == '0);
      assert (grant_count <= allowance_past_q);
      assert (balance_q >= 0 && balance_q < (1 <<< BUDGET_FRAC_BITS));
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_ni) begin
      cover (grant == '1);
      cover (grant_count == allowance_past_q && grant_count != '0 && grant != '1);
      cover (grant != '0 && (grant_past_q[0] & grant) != '0 && ready_past_q[2] != '1);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{demand, status.ramp_cap};

endmodule
