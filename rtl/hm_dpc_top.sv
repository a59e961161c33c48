// Harmattan-DPC top level: droop response, issue grant and power capping.
module hm_dpc_top
  import hm_dpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                                 psel_i,
    input  logic                                 penable_i,
    input  logic                                 pwrite_i,
    input  logic [hm_dpc_reg_pkg::ADDR_BITS-1:0] paddr_i,
    input  logic [                         31:0] pwdata_i,
    input  logic [                          3:0] pstrb_i,
    input  logic [                          2:0] pprot_i,
    output logic [                         31:0] prdata_o,
    output logic                                 pready_o,
    output logic                                 pslverr_o,

    // Engine issue
    input  logic [NUM_ENGINES-1:0][READY_BITS-1:0] ready_i,
    output logic [NUM_ENGINES-1:0]                 grant_o,
    input  logic [NUM_ENGINES-1:0][CLASS_BITS-1:0] issue_class_i,

    // Droop sensors and clock stretch
    input  logic [NUM_SENSORS-1:0][SENSOR_BITS-1:0] sensor_code_i,
    output logic                                    clk_stretch_o,

    // Voltage target, Harmattan-MPM target-port format
    output logic                  tgt_valid_o,
    input  logic                  tgt_ready_i,
    output logic [VCODE_BITS-1:0] tgt_code_o,
    output logic [ SLEW_BITS-1:0] tgt_slew_o,

    // PLL ratio
    output logic [RATIO_BITS-1:0] ratio_o,
    output logic                  ratio_valid_o,
    input  logic                  pll_lock_i,

    output logic irq_o
);

  `include "hm_assert.svh"

  // RESET
  logic rst_n;

  hm_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // CONFIGURATION AND STATUS
  sense_cfg_t sense_cfg;
  droop_cfg_t droop_cfg;
  grant_cfg_t grant_cfg;
  energy_cfg_t energy_cfg;
  limit_cfg_t limit_cfg;
  pstate_cfg_t pstate_cfg;

  sense_status_t sense_status;
  droop_status_t droop_status;
  grant_status_t grant_status;
  energy_status_t energy_status;
  limit_status_t limit_status;
  pstate_status_t pstate_status;

  sensor_mask_t sensor_fault_clear;
  sensor_mask_t min_hold_clear;
  logic [hm_dpc_reg_pkg::NUM_CNT-1:0] counter_clear;
  logic pstate_error_clear;

  // BETWEEN UNITS
  sensor_mask_t sensor_below;
  sensor_mask_t sensor_valid;
  logic sensor_fault_event;
  droop_cap_t droop_cap;
  logic emergency_event;
  logic warning_event;
  logic fail_safe_event;
  count_t demand;
  budget_t power_budget;
  logic block_start;
  logic [NUM_WINDOWS-1:0][ENERGY_BITS-1:0] average;
  logic average_valid;
  policy_t policy;
  scale_t energy_scale;
  logic pstate_done_event;
  logic pstate_error_event;

  // SENSORS
  hm_dpc_sense u_sense (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (sense_cfg),
      .sensor_code_i   (sensor_code_i),
      .fault_clear_i   (sensor_fault_clear),
      .min_hold_clear_i(min_hold_clear),
      .below_range_o   (sensor_below),
      .code_valid_o    (sensor_valid),
      .fault_event_o   (sensor_fault_event),
      .status_o        (sense_status)
  );

  // DROOP RESPONSE
  hm_dpc_droop u_droop (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (droop_cfg),
      .sensor_code_i    (sensor_code_i),
      .offset_i         (sense_cfg.offset),
      .below_range_i    (sensor_below),
      .code_valid_i     (sensor_valid),
      .min_code_i       (sense_status.min_code),
      .min_valid_i      (sense_status.min_valid),
      .fail_safe_i      (sense_status.fail_safe),
      .counter_clear_i  (counter_clear[hm_dpc_reg_pkg::CNT_STRETCH:hm_dpc_reg_pkg::CNT_EMERGENCY]),
      .clk_stretch_o    (clk_stretch_o),
      .droop_cap_o      (droop_cap),
      .emergency_event_o(emergency_event),
      .warning_event_o  (warning_event),
      .fail_safe_event_o(fail_safe_event),
      .status_o         (droop_status)
  );

  // ISSUE GRANT
  hm_dpc_grant u_grant (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (grant_cfg),
      .ready_i       (ready_i),
      .power_budget_i(power_budget),
      .droop_cap_i   (droop_cap),
      .grant_o       (grant_o),
      .demand_o      (demand),
      .status_o      (grant_status)
  );

  // ENERGY ESTIMATE
  hm_dpc_energy u_energy (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (energy_cfg),
      .grant_i        (grant_o),
      .issue_class_i  (issue_class_i),
      .scale_i        (energy_scale),
      .block_start_o  (block_start),
      .average_o      (average),
      .average_valid_o(average_valid),
      .status_o       (energy_status)
  );

  // POWER LIMIT
  hm_dpc_limit u_limit (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (limit_cfg),
      .block_start_i  (block_start),
      .average_i      (average),
      .average_valid_i(average_valid),
      .demand_i       (demand),
      .power_budget_o (power_budget),
      .policy_o       (policy),
      .status_o       (limit_status)
  );

  // P-STATE
  hm_dpc_pstate u_pstate (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (pstate_cfg),
      .policy_i       (policy),
      .error_clear_i  (pstate_error_clear),
      .counter_clear_i(counter_clear[hm_dpc_reg_pkg::CNT_TIMEOUT:hm_dpc_reg_pkg::CNT_PSTATE_UP]),
      .tgt_valid_o    (tgt_valid_o),
      .tgt_ready_i    (tgt_ready_i),
      .tgt_code_o     (tgt_code_o),
      .tgt_slew_o     (tgt_slew_o),
      .ratio_o        (ratio_o),
      .ratio_valid_o  (ratio_valid_o),
      .pll_lock_i     (pll_lock_i),
      .scale_o        (energy_scale),
      .done_event_o   (pstate_done_event),
      .error_event_o  (pstate_error_event),
      .status_o       (pstate_status)
  );

  // REGISTERS
  hm_dpc_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .block_start_i       (block_start),
      .sense_cfg_o         (sense_cfg),
      .droop_cfg_o         (droop_cfg),
      .grant_cfg_o         (grant_cfg),
      .energy_cfg_o        (energy_cfg),
      .limit_cfg_o         (limit_cfg),
      .pstate_cfg_o        (pstate_cfg),
      .sense_status_i      (sense_status),
      .droop_status_i      (droop_status),
      .grant_status_i      (grant_status),
      .energy_status_i     (energy_status),
      .limit_status_i      (limit_status),
      .pstate_status_i     (pstate_status),
      .sensor_fault_clear_o(sensor_fault_clear),
      .min_hold_clear_o    (min_hold_clear),
      .counter_clear_o     (counter_clear),
      .pstate_error_clear_o(pstate_error_clear),
      .sensor_fault_event_i(sensor_fault_event),
      .emergency_event_i   (emergency_event),
      .warning_event_i     (warning_event),
      .fail_safe_event_i   (fail_safe_event),
      .pstate_done_event_i (pstate_done_event),
      .pstate_error_event_i(pstate_error_event),
      .irq_o               (irq_o)
  );

  // ASSERTIONS
  `HM_ASSERT(grant_only_enabled, (grant_o & ~grant_cfg.enable) == '0)
  `HM_ASSERT(no_grant_in_reset_release, !rst_n |-> grant_o == '0)

endmodule
