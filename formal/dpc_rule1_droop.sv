// Rule 1 and the stretch and cap hold and release rules on hm_dpc_sense with hm_dpc_droop.
module dpc_rule1_droop
  import hm_dpc_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input sense_cfg_t                                      sense_cfg_i,
    input droop_cfg_t                                      droop_cfg_i,
    input logic         [NUM_SENSORS-1:0][SENSOR_BITS-1:0] sensor_code_i,
    input sensor_mask_t                                    fault_clear_i,
    input sensor_mask_t                                    min_hold_clear_i,
    input logic         [            3:0]                  counter_clear_i
);

  localparam int unsigned STRETCH = 0;
  localparam int unsigned CAP = 1;
  localparam int unsigned NUM_RESPONSES = 2;
  localparam int unsigned MIN_LATENCY = 3;
  localparam code_t CODE_MAX = '1;
  localparam hold_t HOLD_MAX = '1;

  typedef logic signed [SENSOR_BITS+2:0] wide_t;

  // DESIGN
  sensor_mask_t  below_range;
  sensor_mask_t  code_valid;
  logic          fault_event;
  sense_status_t sense_status;
  logic          clk_stretch;
  droop_cap_t    droop_cap;
  logic          emergency_event;
  logic          warning_event;
  logic          fail_safe_event;
  droop_status_t droop_status;

  hm_dpc_sense u_sense (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (sense_cfg_i),
      .sensor_code_i   (sensor_code_i),
      .fault_clear_i   (fault_clear_i),
      .min_hold_clear_i(min_hold_clear_i),
      .below_range_o   (below_range),
      .code_valid_o    (code_valid),
      .fault_event_o   (fault_event),
      .status_o        (sense_status)
  );

  hm_dpc_droop u_droop (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (droop_cfg_i),
      .sensor_code_i    (sensor_code_i),
      .offset_i         (sense_cfg_i.offset),
      .below_range_i    (below_range),
      .code_valid_i     (code_valid),
      .min_code_i       (sense_status.min_code),
      .min_valid_i      (sense_status.min_valid),
      .fail_safe_i      (sense_status.fail_safe),
      .counter_clear_i  (counter_clear_i),
      .clk_stretch_o    (clk_stretch),
      .droop_cap_o      (droop_cap),
      .emergency_event_o(emergency_event),
      .warning_event_o  (warning_event),
      .fail_safe_event_o(fail_safe_event),
      .status_o         (droop_status)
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

  // SAMPLES AS SPECIFIED
  // The calibrated code is formed here with the clamp, not with the bounds
  // that the design compares against.
  sensor_mask_t faulty_q;
  wide_t        sum       [NUM_SENSORS];
  code_t        calibrated[NUM_SENSORS];
  code_t        code      [NUM_SENSORS];
  sensor_mask_t below;
  sensor_mask_t above;
  sensor_mask_t valid;
  logic         emergency;
  logic         warning;
  logic         fail_safe;
  code_t        min_now;

  always_comb begin
    emergency = 1'b0;
    warning   = 1'b0;
    min_now   = CODE_MAX;
    for (int s = 0; s < NUM_SENSORS; s++) begin
      sum[s] = wide_t'(sensor_code_i[s]) + wide_t'(signed'(sense_cfg_i.offset[s]));
      if (sum[s] < 0) begin
        calibrated[s] = '0;
      end else if (sum[s] > wide_t'(CODE_MAX)) begin
        calibrated[s] = CODE_MAX;
      end else begin
        calibrated[s] = code_t'(sum[s]);
      end
      below[s] = calibrated[s] < sense_cfg_i.valid_low;
      above[s] = !below[s] && (calibrated[s] > sense_cfg_i.valid_high);
      code[s]  = below[s] ? '0 : calibrated[s];
      valid[s] = !sense_cfg_i.mask[s] && !faulty_q[s] && !above[s];
      if (valid[s] && (code[s] < droop_cfg_i.emergency)) begin
        emergency = 1'b1;
      end
      if (valid[s] && (code[s] < droop_cfg_i.warning)) begin
        warning = 1'b1;
      end
      if (valid[s] && (code[s] < min_now)) begin
        min_now = code[s];
      end
    end
    emergency = emergency && droop_cfg_i.enable;
    warning   = warning && droop_cfg_i.enable;
    fail_safe = sense_status.fail_safe && droop_cfg_i.enable;
  end

  // FAULTY SENSORS AS SPECIFIED
  logic [NUM_SENSORS-1:0][4:0] streak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streak_q <= '0;
      faulty_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SENSORS; s++) begin
        if (above[s] && !sense_cfg_i.mask[s] && !faulty_q[s]) begin
          if (streak_q[s] == 5'(FAULT_RUN_CYCLES - 1)) begin
            streak_q[s] <= '0;
            faulty_q[s] <= 1'b1;
          end else begin
            streak_q[s] <= streak_q[s] + 1'b1;
          end
        end else begin
          streak_q[s] <= '0;
          if (fault_clear_i[s]) begin
            faulty_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  // MINIMUM, FAIL-SAFE AND HOLD AS SPECIFIED
  code_t [MIN_LATENCY-1:0] min_pipe_q;
  logic  [MIN_LATENCY-1:0] min_valid_pipe_q;
  logic                    fail_safe_q;
  code_t [NUM_SENSORS-1:0] last_code_q;
  code_t [NUM_SENSORS-1:0] hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_pipe_q       <= {MIN_LATENCY{CODE_MAX}};
      min_valid_pipe_q <= '0;
      fail_safe_q      <= 1'b0;
      last_code_q      <= {NUM_SENSORS{CODE_MAX}};
      hold_q           <= {NUM_SENSORS{CODE_MAX}};
    end else begin
      min_pipe_q       <= {min_pipe_q[MIN_LATENCY-2:0], min_now};
      min_valid_pipe_q <= {min_valid_pipe_q[MIN_LATENCY-2:0], valid != '0};
      fail_safe_q      <= (sense_cfg_i.mask | faulty_q) == '1;
      for (int s = 0; s < NUM_SENSORS; s++) begin
        last_code_q[s] <= valid[s] ? code[s] : CODE_MAX;
        if (min_hold_clear_i[s] || (last_code_q[s] < hold_q[s])) begin
          hold_q[s] <= last_code_q[s];
        end
      end
    end
  end

  // HOLD AND RELEASE AS SPECIFIED
  // left_q is the hold still owed after the current cycle, counted from the
  // raise. calm counts the cycles with the minimum above the release
  // threshold and no trigger, the current one included.
  logic [NUM_RESPONSES-1:0]                active;
  logic [NUM_RESPONSES-1:0]                trigger;
  logic [NUM_RESPONSES-1:0]                clear;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] hold_cycles;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] release_count;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] left_q;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] calm_q;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] calm;
  logic [NUM_RESPONSES-1:0]                due;

  assign active[STRETCH] = clk_stretch;
  assign active[CAP] = droop_cap.active;
  assign trigger[STRETCH] = emergency;
  assign trigger[CAP] = emergency || warning || fail_safe;
  assign clear[STRETCH] = min_valid_pipe_q[MIN_LATENCY-1]
      && (min_pipe_q[MIN_LATENCY-1] > droop_cfg_i.emergency_release);
  assign clear[CAP] = min_valid_pipe_q[MIN_LATENCY-1]
      && (min_pipe_q[MIN_LATENCY-1] > droop_cfg_i.warning_release);
  assign hold_cycles[STRETCH] = droop_cfg_i.stretch_hold;
  assign hold_cycles[CAP] = droop_cfg_i.cap_hold;
  assign release_count[STRETCH] = droop_cfg_i.stretch_release;
  assign release_count[CAP] = droop_cfg_i.cap_release;

  always_comb begin
    for (int r = 0; r < NUM_RESPONSES; r++) begin
      if (trigger[r] || !clear[r]) begin
        calm[r] = '0;
      end else begin
        calm[r] = (calm_q[r] == HOLD_MAX) ? HOLD_MAX : calm_q[r] + 1'b1;
      end
      due[r] = (left_q[r] == '0) && (calm[r] >= release_count[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
      calm_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RESPONSES; r++) begin
        if (!droop_cfg_i.enable) begin
          left_q[r] <= '0;
        end else if (trigger[r] && !active[r]) begin
          left_q[r] <= (hold_cycles[r] > 1) ? hold_cycles[r] - 1'b1 : '0;
        end else if (left_q[r] != '0) begin
          left_q[r] <= left_q[r] - 1'b1;
        end
        calm_q[r] <= droop_cfg_i.enable ? calm[r] : '0;
      end
    end
  end

  // OBLIGATIONS FOR THE NEXT CYCLE
  logic                     stretch_due_q;
  logic                     cap_due_q;
  logic [NUM_RESPONSES-1:0] stay_low_q;
  logic [NUM_RESPONSES-1:0] hold_owed_q;
  logic [NUM_RESPONSES-1:0] not_due_q;
  logic [NUM_RESPONSES-1:0] release_q;
  logic [NUM_RESPONSES-1:0] was_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stretch_due_q <= 1'b0;
      cap_due_q     <= 1'b0;
      stay_low_q    <= '0;
      hold_owed_q   <= '0;
      not_due_q     <= '0;
      release_q     <= '0;
      was_active_q  <= '0;
    end else begin
      stretch_due_q <= emergency;
      cap_due_q     <= emergency || warning || fail_safe;
      stay_low_q    <= ~active & ~trigger;
      for (int r = 0; r < NUM_RESPONSES; r++) begin
        hold_owed_q[r] <= droop_cfg_i.enable && active[r] && (left_q[r] != '0);
        not_due_q[r]   <= droop_cfg_i.enable && active[r] && !due[r];
        release_q[r]   <= active[r] && (!droop_cfg_i.enable || (!trigger[r] && due[r]));
      end
      was_active_q <= active;
    end
  end

  // RULE 1, HOLD AND RELEASE
  always_comb begin
    if (started_q && rst_ni) begin
      assert (!stretch_due_q || clk_stretch);
      assert (!cap_due_q || droop_cap.active);
      for (int r = 0; r < NUM_RESPONSES; r++) begin
        assert (!stay_low_q[r] || !active[r]);
        assert (!hold_owed_q[r] || active[r]);
        assert (!not_due_q[r] || active[r]);
        assert (!release_q[r] || !active[r]);
      end
      assert (emergency_event == (clk_stretch && !was_active_q[STRETCH]));
      assert (warning_event == (droop_cap.active && !was_active_q[CAP]));
    end
  end

  // SENSOR STATE
  always_comb begin
    if (started_q && rst_ni) begin
      assert (below_range == below);
      assert (code_valid == valid);
      assert (sense_status.faulty == faulty_q);
      assert (sense_status.fail_safe == fail_safe_q);
      assert (sense_status.min_code == min_pipe_q[MIN_LATENCY-1]);
      assert (sense_status.min_valid == min_valid_pipe_q[MIN_LATENCY-1]);
      assert (sense_status.min_hold == hold_q);
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_ni) begin
      for (int r = 0; r < NUM_RESPONSES; r++) begin
        cover (active[r] && droop_cfg_i.enable && (left_q[r] > 1) && !trigger[r]);
        cover (active[r] && droop_cfg_i.enable && !trigger[r] && due[r] && (release_count[r] > 1));
        cover (active[r] && trigger[r] && (left_q[r] != '0));
      end
      cover (sense_status.faulty != '0 && !fault_event);
      cover (sense_status.fail_safe && droop_cap.active && !warning && !emergency);
    end
  end

  // Counters and the fault event do not bear on these rules.
  logic unused_outputs;
  assign unused_outputs = ^{fault_event, fail_safe_event, droop_status, droop_cap.cap};

endmodule
