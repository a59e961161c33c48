// Rule 5 (V/F order) on hm_dpc_pstate against a model of the rail and the PLL.
module dpc_rule5_vf
  import hm_dpc_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           enable_i,
    input pstate_t        max_entry_i,
    input slew_t          slew_i,
    input timeout_t       ready_timeout_i,
    input timeout_t       lock_timeout_i,
    input dwell_t         down_blocks_i,
    input dwell_t         up_blocks_i,
    input policy_t        policy_i,
    input logic           error_clear_i,
    input logic     [2:0] counter_clear_i,
    input logic           tgt_ready_i,
    input logic           pll_lock_i
);

  localparam int unsigned LOCK_DROP_CYCLES = 4;
  localparam int unsigned AGE_BITS = 3;

  // CONSTANT TABLE AND SETTLE FACTOR
  // No reset and no load: each starts at any value and keeps it.
  pstate_entry_t [NUM_PSTATES-1:0] table_q;
  settle_t                         per_code_q;

  always_ff @(posedge clk_i) begin
    table_q    <= table_q;
    per_code_q <= per_code_q;
  end

  // UNIT
  pstate_cfg_t    cfg;
  logic           tgt_valid;
  vcode_t         tgt_code;
  slew_t          tgt_slew;
  ratio_t         ratio;
  logic           ratio_valid;
  scale_t         scale;
  logic           done_event;
  logic           error_event;
  pstate_status_t status;

  always_comb begin
    cfg                 = '0;
    cfg.enable          = enable_i;
    cfg.max_entry       = max_entry_i;
    cfg.slew            = slew_i;
    cfg.settle_per_code = per_code_q;
    cfg.ready_timeout   = ready_timeout_i;
    cfg.lock_timeout    = lock_timeout_i;
    cfg.down_blocks     = down_blocks_i;
    cfg.up_blocks       = up_blocks_i;
    cfg.table_entry     = table_q;
  end

  hm_dpc_pstate dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .policy_i       (policy_i),
      .error_clear_i  (error_clear_i),
      .counter_clear_i(counter_clear_i),
      .tgt_valid_o    (tgt_valid),
      .tgt_ready_i    (tgt_ready_i),
      .tgt_code_o     (tgt_code),
      .tgt_slew_o     (tgt_slew),
      .ratio_o        (ratio),
      .ratio_valid_o  (ratio_valid),
      .pll_lock_i     (pll_lock_i),
      .scale_o        (scale),
      .done_event_o   (done_event),
      .error_event_o  (error_event),
      .status_o       (status)
  );

  // START IN RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // RAIL
  // Lowest code the rail may have. A lower target counts at once, a higher
  // one after (T - rail_low) x per_code cycles, counted as the unit counts.
  vcode_t  rail_low_q;
  logic    rise_q;
  vcode_t  rise_target_q;
  vcode_t  rise_codes_q;
  settle_t rise_cycle_q;
  logic    accept;

  assign accept = tgt_valid && tgt_ready_i;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      if (tgt_code <= rail_low_q) begin
        rail_low_q <= tgt_code;
        rise_q     <= 1'b0;
      end else begin
        rise_q        <= 1'b1;
        rise_target_q <= tgt_code;
        rise_codes_q  <= tgt_code - rail_low_q;
        rise_cycle_q  <= '0;
      end
    end else if (rise_q) begin
      if ((rise_codes_q == '0) || (per_code_q == '0)) begin
        rail_low_q <= rise_target_q;
        rise_q     <= 1'b0;
      end else if (rise_cycle_q == per_code_q - 1'b1) begin
        rise_cycle_q <= '0;
        rise_codes_q <= rise_codes_q - 1'b1;
      end else begin
        rise_cycle_q <= rise_cycle_q + 1'b1;
      end
    end
  end

  // PLL
  // Highest ratio the PLL may run at. After a ratio pulse the lock falls
  // within LOCK_DROP_CYCLES, and once it has risen again the PLL runs at the
  // last ratio sent.
  ratio_t                ratio_high_q;
  ratio_t                ratio_last_q;
  logic                  relock_q;
  logic                  dropped_q;
  logic   [AGE_BITS-1:0] age_q;

  always_ff @(posedge clk_i) begin
    if (ratio_valid) begin
      ratio_high_q <= (ratio > ratio_high_q) ? ratio : ratio_high_q;
      ratio_last_q <= ratio;
      relock_q     <= 1'b1;
      dropped_q    <= 1'b0;
      age_q        <= AGE_BITS'(1);
    end else if (relock_q) begin
      if (!pll_lock_i) begin
        dropped_q <= 1'b1;
      end
      if (dropped_q && pll_lock_i) begin
        relock_q     <= 1'b0;
        ratio_high_q <= ratio_last_q;
      end
      if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // ALLOWED RATIO
  // A ratio is allowed at a code when some table entry at or below that code
  // has at least that ratio, that is when it is at most the largest table
  // ratio whose voltage is at or below the code.
  function automatic logic allowed(ratio_t ratio_in, vcode_t code);
    logic result;
    result = ratio_in == '0;
    for (int i = 0; i < NUM_PSTATES; i++) begin
      result = result || ((table_q[i].vcode <= code) && (table_q[i].ratio >= ratio_in));
    end
    return result;
  endfunction

  // ASSUMPTIONS
  // The table is monotone. Before the first cycle the rail was at or above
  // entry 0's voltage and the ratio safe for it, whatever else it was doing.
  always_comb begin
    for (int i = 1; i < NUM_PSTATES; i++) begin
      assume (table_q[i].vcode >= table_q[i-1].vcode);
      assume (table_q[i].ratio >= table_q[i-1].ratio);
    end
    if (!started_q) begin
      assume (!rst_ni);
      assume (rail_low_q >= table_q[0].vcode);
      assume (!rise_q || (rise_target_q > rail_low_q));
      assume (ratio_last_q <= ratio_high_q);
      assume (relock_q || (ratio_high_q == ratio_last_q));
      assume (allowed(ratio_high_q, rail_low_q));
    end
    if (relock_q && !dropped_q && (age_q >= AGE_BITS'(LOCK_DROP_CYCLES))) begin
      assume (!pll_lock_i);
    end
  end

  // RULE 5
  always_comb begin
    if (started_q) begin
      assert (allowed(ratio_high_q, rail_low_q));
    end
  end

  // STRENGTHENING
  // Facts that make rule 5 inductive, proved with it. The state codes follow
  // the encoding of hm_dpc_pstate.
  localparam logic [3:0] ST_OFF = 4'd0;
  localparam logic [3:0] ST_ENTRY_LOCK = 4'd1;
  localparam logic [3:0] ST_ENTRY_VOLT = 4'd2;
  localparam logic [3:0] ST_ENTRY_SETTLE = 4'd3;
  localparam logic [3:0] ST_IDLE = 4'd4;
  localparam logic [3:0] ST_UP_VOLT = 4'd5;
  localparam logic [3:0] ST_UP_SETTLE = 4'd6;
  localparam logic [3:0] ST_UP_LOCK = 4'd7;
  localparam logic [3:0] ST_DOWN_LOCK = 4'd8;
  localparam logic [3:0] ST_DOWN_VOLT = 4'd9;
  localparam logic [3:0] ST_DOWN_SETTLE = 4'd10;
  localparam logic [3:0] ST_ERROR = 4'd11;

  logic     [3:0] state;
  pstate_t        in_force;
  pstate_t        target;
  vcode_t         low_code;
  logic           entry_done;
  logic           locked;
  timeout_t       wait_cycles;
  logic           in_lock;
  logic           stepping_up;
  logic           stepping_down;
  logic           turned_back;
  vcode_t         code_below;
  vcode_t         code_above;

  assign state = dut.state_q;
  assign in_force = dut.in_force_q;
  assign target = dut.target_q;
  assign low_code = dut.low_code_q;
  assign entry_done = dut.entry_done_q;
  assign locked = dut.ratio_locked_q;
  assign wait_cycles = dut.wait_q - 1'b1;  // cycles since the ratio pulse in a lock wait
  assign in_lock = (state == ST_ENTRY_LOCK) || (state == ST_UP_LOCK) || (state == ST_DOWN_LOCK);
  assign stepping_up = (state == ST_UP_VOLT) || (state == ST_UP_SETTLE) || (state == ST_UP_LOCK);
  assign stepping_down = (state == ST_DOWN_LOCK) || (state == ST_DOWN_VOLT)
      || (state == ST_DOWN_SETTLE);
  assign turned_back = stepping_down && (target == in_force);
  assign code_below = (in_force == '0) ? table_q[0].vcode : table_q[in_force-1'b1].vcode;
  assign code_above = (in_force == pstate_t'(NUM_PSTATES - 1)) ? table_q[in_force].vcode
      : table_q[in_force+1'b1].vcode;

  always_comb begin
    if (started_q) begin
      // rail and PLL model
      assert (rail_low_q >= table_q[0].vcode);
      assert (ratio_last_q <= ratio_high_q);
      assert (relock_q || (ratio_high_q == ratio_last_q));
      assert (!rise_q || (rise_target_q > rail_low_q));

      // what the unit knows of the rail and the PLL
      assert (state <= ST_ERROR);
      assert (!(tgt_valid && ratio_valid));
      assert (low_code <= rail_low_q);
      assert ((state == ST_OFF) || (dut.per_code_q == per_code_q));
      assert ((state == ST_OFF) || ratio_valid || (ratio_last_q == ratio));
      assert (!locked || !relock_q);
      assert (!tgt_valid || allowed(ratio_high_q, tgt_code));
      assert (!tgt_valid || entry_done || (tgt_code == table_q[0].vcode));
      assert (!tgt_valid || !entry_done || (tgt_code == code_below) || (tgt_code == code_above)
              || (tgt_code == table_q[in_force].vcode));
      assert (!entry_done || allowed(ratio_high_q, low_code));
      assert (!entry_done || (low_code >= code_below));
      assert (!entry_done || (low_code <= code_above));
      assert (!entry_done || !locked
              || !(state inside {ST_IDLE, ST_UP_VOLT, ST_UP_SETTLE, ST_ERROR})
              || (tgt_valid && (tgt_code == code_below)) || (low_code <= table_q[in_force].vcode));
      assert (!(state inside {ST_OFF, ST_IDLE, ST_ERROR}) || (target == in_force));
      assert (entry_done || ((in_force == '0) && (target == '0)));
      assert (entry_done || (state inside {ST_OFF, ST_ENTRY_LOCK, ST_ENTRY_VOLT, ST_ENTRY_SETTLE,
                                           ST_ERROR}));
      assert (!entry_done || !(state inside {ST_OFF, ST_ENTRY_LOCK, ST_ENTRY_VOLT,
                                             ST_ENTRY_SETTLE}));

      // lock wait after a ratio pulse
      assert (!in_lock || !locked);
      assert (!in_lock || (dut.wait_q != '0));
      assert (!ratio_valid || !locked);
      assert (!ratio_valid || (in_lock && (wait_cycles == '0)) || ((state == ST_ERROR) && entry_done));
      assert (!in_lock || (wait_cycles != '0) || ratio_valid);
      assert (!ratio_valid || entry_done || (ratio == table_q[0].ratio));
      assert (!ratio_valid || !entry_done || allowed(ratio, low_code));
      if (in_lock && (wait_cycles >= timeout_t'(1)) && relock_q) begin
        assert (age_q == ((wait_cycles >= timeout_t'(7)) ? AGE_BITS'(7) : AGE_BITS'(wait_cycles)));
      end
      if (in_lock && (wait_cycles >= timeout_t'(5)) && relock_q) begin
        assert (dropped_q);
      end
      if (in_lock && (wait_cycles >= timeout_t'(6)) && relock_q) begin
        assert (!dut.u_lock_sync.meta_q);
      end
      if (in_lock && (wait_cycles >= timeout_t'(7)) && relock_q) begin
        assert (!dut.u_lock_sync.sync_q);
      end

      // entry sequence
      if (state inside {ST_ENTRY_LOCK, ST_ENTRY_VOLT, ST_ENTRY_SETTLE}) begin
        assert (ratio == table_q[0].ratio);
        assert (dut.new_code_q == table_q[0].vcode);
      end
      if (state inside {ST_ENTRY_VOLT, ST_ENTRY_SETTLE}) begin
        assert (locked);
      end
      if (state == ST_ENTRY_VOLT) begin
        assert (tgt_valid && (tgt_code == table_q[0].vcode));
      end

      // step up
      if (stepping_up) begin
        assert (entry_done);
        assert (target == in_force + 1'b1);
        assert (in_force != pstate_t'(NUM_PSTATES - 1));
        assert (dut.new_code_q == table_q[target].vcode);
        assert (dut.new_ratio_q == table_q[target].ratio);
        assert (dut.old_code_q == table_q[in_force].vcode);
        assert (allowed(dut.old_ratio_q, low_code));
      end
      if (state == ST_UP_VOLT) begin
        assert (tgt_valid && (tgt_code == dut.new_code_q));
        assert (dut.rise_only_q && (dut.from_code_q == low_code));
      end
      if (state == ST_UP_SETTLE) begin
        assert (!tgt_valid && (tgt_code == dut.new_code_q));
        assert ((rail_low_q >= dut.new_code_q) || (rise_q && (rise_target_q == dut.new_code_q)
                && (rise_cycle_q == dut.code_cycle_q) && (rise_codes_q <= dut.code_left_q)));
      end
      if (state == ST_UP_LOCK) begin
        assert (low_code == dut.new_code_q);
        assert (ratio == dut.new_ratio_q);
      end

      // step down and turned-back step
      if (stepping_down) begin
        assert (entry_done);
        assert (dut.new_code_q == table_q[target].vcode);
      end
      if (stepping_down && !turned_back) begin
        assert ((in_force != '0) && (target == in_force - 1'b1));
        assert (ratio == table_q[target].ratio);
      end
      if (turned_back) begin
        assert (state != ST_DOWN_LOCK);
        assert (locked);
        assert (low_code <= dut.new_code_q);
      end
      if ((state == ST_DOWN_VOLT) || (state == ST_DOWN_SETTLE)) begin
        assert (locked);
      end
      if (state == ST_DOWN_VOLT) begin
        assert (tgt_valid && (tgt_code == dut.new_code_q));
      end
      if (state == ST_DOWN_SETTLE) begin
        assert (low_code <= dut.new_code_q);
      end
      if (state inside {ST_IDLE, ST_UP_VOLT, ST_UP_SETTLE, ST_UP_LOCK, ST_DOWN_LOCK, ST_DOWN_SETTLE,
                        ST_ENTRY_LOCK, ST_ENTRY_SETTLE, ST_OFF}) begin
        assert (!tgt_valid || (state == ST_UP_VOLT));
      end
    end
  end

`ifndef SYNTHESIS
  rule5_vf_order :
  assert property (@(posedge clk_i) started_q |-> allowed(ratio_high_q, rail_low_q));
`endif

  // REACHABILITY
  always_comb begin
    if (started_q && rst_ni) begin
      cover (status.entry_done);
      cover (ratio_valid && (state == ST_UP_LOCK));
      cover (turned_back && tgt_valid);
      cover (error_event && status.entry_done);
    end
  end

  // Outputs that do not bear on the rule
  logic unused_outputs;
  assign unused_outputs = ^{tgt_slew, scale, done_event, error_event, status};

endmodule
