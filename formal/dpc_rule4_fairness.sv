// Rule 4 (fairness) on hm_dpc_grant: an engine kept ready at an allowance of 1 or more is granted in time.
module dpc_rule4_fairness
  import hm_dpc_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input grant_cfg_t                                   cfg_i,
    input logic       [NUM_ENGINES-1:0][READY_BITS-1:0] ready_i,
    input budget_t                                      power_budget_i,
    input droop_cap_t                                   droop_cap_i
);

  // An engine may wait N + 2 cycles: three for its ready count to reach the
  // selection and N - 1 for the pointer to come round.
  localparam int unsigned WAIT_LIMIT = NUM_ENGINES + 2;
  localparam int unsigned WAIT_BITS = $clog2(WAIT_LIMIT + 2);

  typedef logic [WAIT_BITS-1:0] wait_t;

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

  // WAIT COUNTS
  // A wait lasts while the engine is enabled and ready, the allowance is at
  // least 1 and the engine is not granted.
  engine_mask_t waiting;
  wait_t [NUM_ENGINES-1:0] wait_q;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      waiting[e] = cfg_i.enable[e] && ready_i[e] != '0 && status.allowance != '0 && !grant[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (!waiting[e]) begin
          wait_q[e] <= '0;
        end else if (wait_q[e] <= wait_t'(WAIT_LIMIT)) begin
          wait_q[e] <= wait_q[e] + 1'b1;
        end
      end
    end
  end

  // RULE 4
  always_comb begin
    if (started_q && rst_ni) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        assert (wait_q[e] <= wait_t'(WAIT_LIMIT));
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_ni) begin
      cover (wait_q[0] == wait_t'(WAIT_LIMIT) && grant[0]);
      cover (wait_q[NUM_ENGINES-1] == wait_t'(WAIT_LIMIT) && grant[NUM_ENGINES-1]);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{demand, status.budget, status.ramp_cap};

endmodule
