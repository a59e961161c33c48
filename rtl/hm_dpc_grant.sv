// Issue grant: budget in force, fraction accumulator, ramp cap and round-robin grants.
module hm_dpc_grant
  import hm_dpc_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  grant_cfg_t                                      cfg_i,
    input  logic          [NUM_ENGINES-1:0][READY_BITS-1:0] ready_i,
    input  budget_t                                         power_budget_i,
    input  droop_cap_t                                      droop_cap_i,
    output engine_mask_t                                    grant_o,
    output count_t                                          demand_o,
    output grant_status_t                                   status_o
);

  `include "hm_assert.svh"

  localparam budget_t BUDGET_LIMIT = budget_t'(BUDGET_MAX);
  localparam int unsigned SUM_BITS = BUDGET_BITS + 1;
  localparam int unsigned TARGET_BITS = BUDGET_BITS + 1;
  localparam int unsigned RAMP_SUM_BITS = RAMP_CAP_BITS + 1;
  localparam int unsigned FALL_BITS = RAMP_CAP_BITS > RAMP_FALL_BITS ? RAMP_CAP_BITS : RAMP_FALL_BITS;

  typedef logic [BUDGET_FRAC_BITS-1:0] fraction_t;
  typedef logic [SUM_BITS-1:0] budget_sum_t;
  typedef logic [TARGET_BITS-1:0] target_t;
  typedef logic [RAMP_SUM_BITS-1:0] ramp_sum_t;
  typedef logic [FALL_BITS-1:0] fall_t;

  function automatic count_t count_ones(engine_mask_t vector);
    count_t total;
    total = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      total = total + count_t'(vector[e]);
    end
    return total;
  endfunction

  // READY SAMPLE
  logic [NUM_ENGINES-1:0][READY_BITS-1:0] ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready_i;
    end
  end

  // BUDGET IN FORCE
  ramp_cap_t ramp_q;
  budget_t   ramp_whole;
  budget_t   budget;

  assign ramp_whole = budget_t'(ramp_q >> RAMP_FRAC_BITS);

  always_comb begin
    budget = BUDGET_LIMIT;
    if (power_budget_i < budget) begin
      budget = power_budget_i;
    end
    if (droop_cap_i.active && droop_cap_i.cap < budget) begin
      budget = droop_cap_i.cap;
    end
    if (ramp_whole < budget) begin
      budget = ramp_whole;
    end
  end

  // FRACTION ACCUMULATOR
  fraction_t   fraction_q;
  budget_sum_t budget_sum;
  count_t      allowance_q;
  budget_t     budget_q;

  assign budget_sum = budget_sum_t'(budget) + budget_sum_t'(fraction_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fraction_q  <= '0;
      allowance_q <= '0;
      budget_q    <= '0;
    end else begin
      fraction_q  <= budget_sum[BUDGET_FRAC_BITS-1:0];
      allowance_q <= count_t'(budget_sum >> BUDGET_FRAC_BITS);
      budget_q    <= budget;
    end
  end

  // SELECTION
  engine_mask_t decision;

  hm_dpc_grant_select u_select (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (cfg_i.enable),
      .ready_i    (ready_q),
      .allowance_i(allowance_q),
      .decision_o (decision)
  );

  assign grant_o = decision & cfg_i.enable;

  // GRANTED RATE
  count_t granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else begin
      granted_q <= count_ones(grant_o);
    end
  end

  // RAMP CAP
  // Each candidate is compared with the droop limit beside the choice between
  // them, so the cap does not wait for that choice.
  target_t   target_budget;
  ramp_cap_t target;
  ramp_sum_t rise;
  ramp_cap_t fallen;
  ramp_cap_t droop_limit;
  logic      rise_capped;
  logic      target_capped;
  logic      fallen_capped;
  ramp_cap_t ramp_normal;
  logic      capped;
  ramp_cap_t ramp_d;

  assign target_budget = (target_t'(granted_q) << BUDGET_FRAC_BITS) + target_t'(cfg_i.headroom);
  assign target = (target_budget > target_t'(BUDGET_MAX)) ? ramp_cap_t'(BUDGET_MAX) << RAMP_FRAC_BITS
                                                         : ramp_cap_t'(target_budget) << RAMP_FRAC_BITS;
  assign rise = ramp_sum_t'(ramp_q) + ramp_sum_t'(cfg_i.ramp_step);
  assign fallen = ramp_q - ramp_cap_t'(cfg_i.ramp_fall);
  assign droop_limit = ramp_cap_t'(droop_cap_i.cap) << RAMP_FRAC_BITS;
  assign rise_capped = ramp_sum_t'(droop_limit) < rise;
  assign target_capped = droop_limit < target;
  assign fallen_capped = droop_limit < fallen;

  always_comb begin
    if (ramp_q < target) begin
      if (rise < ramp_sum_t'(target)) begin
        ramp_normal = ramp_cap_t'(rise);
        capped      = rise_capped;
      end else begin
        ramp_normal = target;
        capped      = target_capped;
      end
    end else if (fall_t'(ramp_q) - fall_t'(target) > fall_t'(cfg_i.ramp_fall)) begin
      ramp_normal = fallen;
      capped      = fallen_capped;
    end else begin
      ramp_normal = target;
      capped      = target_capped;
    end
  end

  assign ramp_d = (droop_cap_i.active && capped) ? droop_limit : ramp_normal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_q <= '0;
    end else begin
      ramp_q <= ramp_d;
    end
  end

  // DEMAND
  engine_mask_t requesting;
  count_t       demand_q;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      requesting[e] = cfg_i.enable[e] && (ready_q[e] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_q <= '0;
    end else begin
      demand_q <= count_ones(requesting);
    end
  end

  assign demand_o = demand_q;

  // TELEMETRY
  assign status_o.budget    = budget_q;
  assign status_o.ramp_cap  = ramp_q;
  assign status_o.allowance = allowance_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned BALANCE_BITS = BUDGET_BITS + 2;
  localparam int unsigned WAIT_LIMIT = NUM_ENGINES + 2;
  localparam int unsigned WAIT_BITS = $clog2(WAIT_LIMIT + 2);

  typedef logic signed [BALANCE_BITS-1:0] balance_t;
  typedef logic [WAIT_BITS-1:0] wait_t;

  // History
  logic [2:0][NUM_ENGINES-1:0][READY_BITS-1:0] ready_past_q;
  logic [1:0][NUM_ENGINES-1:0] grant_past_q;
  count_t allowance_past_q;
  budget_t power_past_q;
  logic [1:0] droop_active_past_q;
  logic [1:0][BUDGET_BITS-1:0] droop_cap_past_q;
  ramp_cap_t ramp_past_q;
  budget_t step_past_q;
  balance_t balance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_past_q        <= '0;
      grant_past_q        <= '0;
      allowance_past_q    <= '0;
      power_past_q        <= '0;
      droop_active_past_q <= '0;
      droop_cap_past_q    <= '0;
      ramp_past_q         <= '0;
      step_past_q         <= '0;
      balance_q           <= '0;
    end else begin
      ready_past_q <= {ready_past_q[1:0], ready_i};
      grant_past_q <= {grant_past_q[0], grant_o};
      allowance_past_q <= status_o.allowance;
      power_past_q <= power_budget_i;
      droop_active_past_q <= {droop_active_past_q[0], droop_cap_i.active};
      droop_cap_past_q <= {droop_cap_past_q[0], droop_cap_i.cap};
      ramp_past_q <= ramp_q;
      step_past_q <= cfg_i.ramp_step;
      balance_q <= balance_q + balance_t'(budget_q) - (balance_t'(allowance_q) <<< BUDGET_FRAC_BITS);
    end
  end

  // Rule 2
  count_t       grant_count;
  engine_mask_t within_ready;

  assign grant_count = count_ones(grant_o);

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      within_ready[e] = {1'b0, ready_past_q[2][e]}
          > (READY_BITS + 1)'(grant_past_q[1][e]) + (READY_BITS + 1)'(grant_past_q[0][e]);
    end
  end

  `HM_ASSERT(grant_rule2_enabled, (grant_o & ~cfg_i.enable) == '0)
  `HM_ASSERT(grant_rule2_ready, (grant_o & ~within_ready) == '0)
  `HM_ASSERT(grant_rule2_allowance, grant_count <= allowance_past_q)
  `HM_ASSERT(grant_rule2_balance, balance_q >= 0 && balance_q < (1 <<< BUDGET_FRAC_BITS))

  // Rule 3 and the cap part of rule 1
  ramp_sum_t ramp_rise_limit;
  ramp_cap_t ramp_droop_limit;
  target_t   grant_droop_limit;

  assign ramp_rise_limit   = ramp_sum_t'(ramp_past_q) + ramp_sum_t'(step_past_q);
  assign ramp_droop_limit  = ramp_cap_t'(droop_cap_past_q[0]) << RAMP_FRAC_BITS;
  assign grant_droop_limit = (target_t'(droop_cap_past_q[1]) + target_t'(15)) >> BUDGET_FRAC_BITS;

  `HM_ASSERT(grant_rule3_budget_ramp, budget_q <= budget_t'(ramp_past_q >> RAMP_FRAC_BITS))
  `HM_ASSERT(grant_rule3_budget_power, budget_q <= power_past_q)
  `HM_ASSERT(grant_rule3_budget_droop, !droop_active_past_q[0] || budget_q <= droop_cap_past_q[0])
  `HM_ASSERT(grant_rule3_rise, ramp_sum_t'(ramp_q) <= ramp_rise_limit)
  `HM_ASSERT(grant_rule3_droop, !droop_active_past_q[0] || ramp_q <= ramp_droop_limit)
  `HM_ASSERT(grant_rule1_cap,
             !droop_active_past_q[1] || target_t'(grant_count) <= grant_droop_limit)

  // Rule 4: an engine that is enabled and ready while the allowance is at
  // least 1 waits at most N + 2 cycles.
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_fair
    wait_t wait_q;
    logic  waiting;

    assign waiting = cfg_i.enable[e] && ready_i[e] != '0 && allowance_q != '0 && !grant_o[e];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!waiting) begin
        wait_q <= '0;
      end else if (wait_q <= wait_t'(WAIT_LIMIT)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    `HM_ASSERT(grant_rule4_wait, wait_q <= wait_t'(WAIT_LIMIT))
  end

  `HM_COVER(grant_droop_capped,
            droop_cap_i.active && budget == droop_cap_i.cap && budget < ramp_whole)
  `HM_COVER(grant_ramp_limited, ramp_whole < power_budget_i && grant_count == allowance_past_q)
  `HM_COVER(grant_all_engines, grant_o == '1)
`endif

endmodule
