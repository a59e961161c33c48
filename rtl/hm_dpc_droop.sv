// Droop compares, clock stretch, droop cap and droop event counters.
module hm_dpc_droop
  import hm_dpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input droop_cfg_t cfg_i,
    input logic [NUM_SENSORS-1:0][SENSOR_BITS-1:0] sensor_code_i,
    input logic [NUM_SENSORS-1:0][OFFSET_BITS-1:0] offset_i,
    input sensor_mask_t below_range_i,
    input sensor_mask_t code_valid_i,
    input code_t min_code_i,
    input logic min_valid_i,
    input logic fail_safe_i,
    input logic [hm_dpc_reg_pkg::CNT_STRETCH:hm_dpc_reg_pkg::CNT_EMERGENCY] counter_clear_i,
    output logic clk_stretch_o,
    output droop_cap_t droop_cap_o,
    output logic emergency_event_o,
    output logic warning_event_o,
    output logic fail_safe_event_o,
    output droop_status_t status_o
);

  `include "hm_assert.svh"

  // The stretch and the cap share one hold and release scheme.
  localparam int unsigned STRETCH = 0;
  localparam int unsigned CAP = 1;
  localparam int unsigned NUM_RESPONSES = 2;
  localparam int unsigned EVENT_EMERGENCY = int'(hm_dpc_reg_pkg::CNT_EMERGENCY);
  localparam int unsigned EVENT_WARNING = int'(hm_dpc_reg_pkg::CNT_WARNING);
  localparam int unsigned EVENT_FAIL_SAFE = int'(hm_dpc_reg_pkg::CNT_FAIL_SAFE);
  localparam int unsigned COUNT_STRETCH = int'(hm_dpc_reg_pkg::CNT_STRETCH);
  localparam int unsigned NUM_EVENTS = 3;
  localparam int unsigned CYCLE_COUNT_BITS = 32;
  localparam int unsigned SUM_BITS = SENSOR_BITS + 2;
  localparam hold_t HOLD_MAX = '1;
  localparam event_count_t EVENT_COUNT_MAX = '1;

  typedef logic [CYCLE_COUNT_BITS-1:0] cycle_count_t;
  typedef logic signed [SUM_BITS-1:0] sum_t;

  // COMPARES
  // A valid calibrated code is below a threshold exactly when the raw code is
  // below the threshold less the offset, or when it is taken as 0 below the
  // range and the threshold is not 0. The bounds come from configuration
  // flops, so the fast path is one compare of the raw code, an OR and a flop.
  sum_t         [NUM_SENSORS-1:0] raw;
  sum_t         [NUM_SENSORS-1:0] offset;
  sum_t         [NUM_SENSORS-1:0] emergency_bound;
  sum_t         [NUM_SENSORS-1:0] warning_bound;
  sensor_mask_t                   below_emergency;
  sensor_mask_t                   below_warning;
  logic                           emergency;
  logic                           warning;
  logic                           fail_safe;

  always_comb begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      raw[s] = sum_t'({2'b00, sensor_code_i[s]});
      offset[s] = sum_t'(offset_t'(offset_i[s]));
      emergency_bound[s] = sum_t'({2'b00, cfg_i.emergency}) - offset[s];
      warning_bound[s] = sum_t'({2'b00, cfg_i.warning}) - offset[s];
      below_emergency[s] = code_valid_i[s] && (cfg_i.emergency != '0)
          && (below_range_i[s] || (raw[s] < emergency_bound[s]));
      below_warning[s] = code_valid_i[s] && (cfg_i.warning != '0)
          && (below_range_i[s] || (raw[s] < warning_bound[s]));
    end
  end

  assign emergency = cfg_i.enable && (below_emergency != '0);
  assign warning   = cfg_i.enable && (below_warning != '0);
  assign fail_safe = cfg_i.enable && fail_safe_i;

  // HOLD AND RELEASE
  logic [NUM_RESPONSES-1:0]                trigger;
  logic [NUM_RESPONSES-1:0]                calm;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] hold_cycles;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] release_count;
  logic [NUM_RESPONSES-1:0]                active_q;
  logic [NUM_RESPONSES-1:0]                active_d;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] left_q;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] left_d;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] run_q;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] run_d;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] calm_run;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] raise_left;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] held_left;

  assign trigger[STRETCH] = emergency;
  assign trigger[CAP] = emergency || warning || fail_safe;
  assign calm[STRETCH] = min_valid_i && (min_code_i > cfg_i.emergency_release);
  assign calm[CAP] = min_valid_i && (min_code_i > cfg_i.warning_release);
  assign hold_cycles[STRETCH] = cfg_i.stretch_hold;
  assign hold_cycles[CAP] = cfg_i.cap_hold;
  assign release_count[STRETCH] = cfg_i.stretch_release;
  assign release_count[CAP] = cfg_i.cap_release;

  // The trigger is the late input of the fast path, so it only selects at
  // the end, and the release compare sees the run as if no trigger came.
  always_comb begin
    for (int r = 0; r < NUM_RESPONSES; r++) begin
      if (!calm[r]) begin
        calm_run[r] = '0;
      end else if (run_q[r] == HOLD_MAX) begin
        calm_run[r] = HOLD_MAX;
      end else begin
        calm_run[r] = run_q[r] + 1'b1;
      end

      raise_left[r] = (hold_cycles[r] == '0) ? '0 : hold_cycles[r] - 1'b1;
      held_left[r]  = (left_q[r] == '0) ? '0 : left_q[r] - 1'b1;

      if (!cfg_i.enable) begin
        active_d[r] = 1'b0;
        left_d[r]   = '0;
        run_d[r]    = '0;
      end else if (trigger[r]) begin
        active_d[r] = 1'b1;
        left_d[r]   = active_q[r] ? held_left[r] : raise_left[r];
        run_d[r]    = '0;
      end else begin
        active_d[r] = active_q[r] && ((left_q[r] != '0) || (calm_run[r] < release_count[r]));
        left_d[r]   = active_q[r] ? held_left[r] : '0;
        run_d[r]    = calm_run[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      left_q   <= '0;
      run_q    <= '0;
    end else begin
      active_q <= active_d;
      left_q   <= left_d;
      run_q    <= run_d;
    end
  end

  // CAP VALUE
  budget_t cap_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_value_q <= '0;
    end else begin
      cap_value_q <= cfg_i.cap;
    end
  end

  // EVENTS
  logic                  fail_safe_seen_q;
  logic [NUM_EVENTS-1:0] event_d;
  logic [NUM_EVENTS-1:0] event_q;

  assign event_d[EVENT_EMERGENCY] = trigger[STRETCH] && !active_q[STRETCH];
  assign event_d[EVENT_WARNING]   = trigger[CAP] && !active_q[CAP];
  assign event_d[EVENT_FAIL_SAFE] = fail_safe && !fail_safe_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_safe_seen_q <= 1'b0;
      event_q          <= '0;
    end else begin
      fail_safe_seen_q <= fail_safe;
      event_q          <= event_d;
    end
  end

  // COUNTERS
  event_count_t [NUM_EVENTS-1:0] event_count_q;
  event_count_t [NUM_EVENTS-1:0] event_count_d;
  cycle_count_t                  stretch_cycles_q;
  cycle_count_t                  stretch_cycles_d;
  logic                          stretch_clear;

  always_comb begin
    for (int e = 0; e < NUM_EVENTS; e++) begin
      if (counter_clear_i[e]) begin
        event_count_d[e] = event_count_t'(event_q[e]);
      end else if (event_q[e] && (event_count_q[e] != EVENT_COUNT_MAX)) begin
        event_count_d[e] = event_count_q[e] + 1'b1;
      end else begin
        event_count_d[e] = event_count_q[e];
      end
    end
  end

  assign stretch_clear = counter_clear_i[COUNT_STRETCH];

  always_comb begin
    if (stretch_clear) begin
      stretch_cycles_d = cycle_count_t'(active_q[STRETCH]);
    end else if (active_q[STRETCH] && (stretch_cycles_q != '1)) begin
      stretch_cycles_d = stretch_cycles_q + 1'b1;
    end else begin
      stretch_cycles_d = stretch_cycles_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_count_q    <= '0;
      stretch_cycles_q <= '0;
    end else begin
      event_count_q    <= event_count_d;
      stretch_cycles_q <= stretch_cycles_d;
    end
  end

  // OUTPUTS
  assign clk_stretch_o = active_q[STRETCH];
  assign droop_cap_o.active = active_q[CAP];
  assign droop_cap_o.cap = cap_value_q;
  assign emergency_event_o = event_q[EVENT_EMERGENCY];
  assign warning_event_o = event_q[EVENT_WARNING];
  assign fail_safe_event_o = event_q[EVENT_FAIL_SAFE];

  always_comb begin
    status_o                 = '0;
    status_o.stretch         = active_q[STRETCH];
    status_o.cap_active      = active_q[CAP];
    status_o.emergency_count = event_count_q[EVENT_EMERGENCY];
    status_o.warning_count   = event_count_q[EVENT_WARNING];
    status_o.fail_safe_count = event_count_q[EVENT_FAIL_SAFE];
    status_o.stretch_cycles  = stretch_cycles_q;
  end

  // ASSERTIONS
  // The reference counts below restate the hold and release rules apart from
  // the registers above: remaining hold from the raise, and consecutive calm
  // cycles without a trigger, the current one included.
`ifndef SYNTHESIS
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] expect_left_q;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] expect_calm_q;
  logic [NUM_RESPONSES-1:0][HOLD_BITS-1:0] expect_calm;
  logic [NUM_RESPONSES-1:0]                in_hold;
  logic [NUM_RESPONSES-1:0]                due;

  always_comb begin
    for (int r = 0; r < NUM_RESPONSES; r++) begin
      expect_calm[r] = (trigger[r] || !calm[r]) ? '0
          : ((expect_calm_q[r] == HOLD_MAX) ? HOLD_MAX : expect_calm_q[r] + 1'b1);
      in_hold[r] = expect_left_q[r] != '0;
      due[r] = !in_hold[r] && (expect_calm[r] >= release_count[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_left_q <= '0;
      expect_calm_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RESPONSES; r++) begin
        if (!cfg_i.enable) begin
          expect_left_q[r] <= '0;
        end else if (trigger[r] && !active_q[r]) begin
          expect_left_q[r] <= (hold_cycles[r] > 1) ? hold_cycles[r] - 1'b1 : '0;
        end else if (in_hold[r]) begin
          expect_left_q[r] <= expect_left_q[r] - 1'b1;
        end
        expect_calm_q[r] <= cfg_i.enable ? expect_calm[r] : '0;
      end
    end
  end
`endif

  // Rule 1
  `HM_ASSERT_NEXT(rule1_stretch, emergency, clk_stretch_o)
  `HM_ASSERT_NEXT(rule1_cap, warning || emergency || fail_safe, droop_cap_o.active)

  for (genvar r = 0; r < NUM_RESPONSES; r++) begin : gen_response_checks
    `HM_ASSERT_NEXT(rises_on_trigger, !active_q[r] && !trigger[r], !active_q[r])
    `HM_ASSERT_NEXT(min_hold, active_q[r] && cfg_i.enable && in_hold[r], active_q[r])
    `HM_ASSERT_NEXT(no_early_release, active_q[r] && cfg_i.enable && !due[r], active_q[r])
    `HM_ASSERT_NEXT(release_when_due, active_q[r] && !trigger[r] && due[r], !active_q[r])
    `HM_ASSERT_NEXT(off_when_disabled, !cfg_i.enable, !active_q[r])
    `HM_COVER(trigger_in_hold, active_q[r] && trigger[r] && in_hold[r])
    `HM_COVER(trigger_in_release, active_q[r] && trigger[r] && !in_hold[r])
    `HM_COVER(released, active_q[r] && !active_d[r] && cfg_i.enable)
  end

  `HM_ASSERT(event_on_stretch_rise, emergency_event_o == (clk_stretch_o && !$past(clk_stretch_o)))
  `HM_ASSERT(event_on_cap_rise, warning_event_o == (droop_cap_o.active && !$past
             (droop_cap_o.active)))
  `HM_COVER(fail_safe_cap, fail_safe && !emergency && !warning)
  `HM_COVER(count_clear_meets_event, counter_clear_i[EVENT_EMERGENCY] && emergency_event_o)

endmodule
