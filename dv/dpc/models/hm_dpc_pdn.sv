// Power delivery network of the accelerator rail, in real arithmetic: regulator, package and die.
module hm_dpc_pdn #(
    parameter real         CODE_V      = 0.25e-3,  // target code step
    parameter real         SLEW_UNIT   = 625.0,    // V/s at slew code 0
    parameter real         L_PKG_H     = 2.0e-12,
    parameter real         R_PKG_OHM   = 0.1e-3,
    parameter real         C_DIE_F     = 10.0e-6,
    parameter real         ESR_DIE_OHM = 0.3e-3,
    parameter real         TCLK_S      = 2.0e-9,
    parameter int unsigned SUBSTEPS    = 20,
    parameter real         VINIT_V     = 0.75,
    parameter int unsigned READY_DELAY = 3
) (
    input logic clk_i,

    input  logic        tgt_valid_i,
    output logic        tgt_ready_o,
    input  logic [11:0] tgt_code_i,
    input  logic [ 2:0] tgt_slew_i,

    input var real load_a_i,

    output real v_die_o,
    output real v_reg_o,
    output real i_pkg_o
);

  timeunit 1ns; timeprecision 1ps;

  // STATE
  real         v_reg;
  real         v_cap;  // die capacitance, behind its ESR
  real         v_die;
  real         i_pkg;
  real         v_target;
  real         slew_v_per_cycle;
  real         v_die_min;  // since the last clear_min

  // REGULATOR HANDSHAKE
  // The target port answers READY_DELAY cycles after valid rises, or never
  // while ready_blocked is set.
  int unsigned ready_delay;
  bit          ready_blocked;
  int unsigned valid_cycles;
  longint unsigned targets_accepted;

  initial begin
    v_reg = VINIT_V;
    v_cap = VINIT_V;
    v_die = VINIT_V;
    i_pkg = 0.0;
    v_target = VINIT_V;
    slew_v_per_cycle = SLEW_UNIT * TCLK_S;
    v_die_min = VINIT_V;
    ready_delay = READY_DELAY;
    ready_blocked = 1'b0;
    valid_cycles = 0;
    targets_accepted = 0;
    tgt_ready_o = 1'b0;
    v_die_o = VINIT_V;
    v_reg_o = VINIT_V;
    i_pkg_o = 0.0;
  end

  // Operating point with the load current flowing and the rail settled.
  task automatic preset(input real volts, input real amps);
    v_reg = volts;
    v_target = volts;
    i_pkg = amps;
    v_cap = volts - R_PKG_OHM * amps;
    v_die = v_cap;
    v_die_min = v_die;
    v_die_o = v_die;
    v_reg_o = v_reg;
    i_pkg_o = i_pkg;
  endtask

  task automatic clear_min();
    v_die_min = v_die;
  endtask

  function automatic real min_voltage();
    return v_die_min;
  endfunction

  task automatic set_ready(input int unsigned delay, input bit blocked);
    ready_delay = delay;
    ready_blocked = blocked;
  endtask

  always @(posedge clk_i) begin
    bit accept;
    real dt;

    // Target port
    accept = tgt_valid_i && tgt_ready_o;
    if (accept) begin
      v_target = real'(tgt_code_i) * CODE_V;
      slew_v_per_cycle = SLEW_UNIT * real'(1 << tgt_slew_i) * TCLK_S;
      targets_accepted++;
    end
    if (tgt_valid_i && !accept) valid_cycles++;
    else valid_cycles = 0;
    tgt_ready_o <= tgt_valid_i && !accept && !ready_blocked && valid_cycles >= ready_delay;

    // Regulator ramp
    if (v_reg < v_target) v_reg = (v_target - v_reg > slew_v_per_cycle) ? v_reg + slew_v_per_cycle : v_target;
    else if (v_reg > v_target) v_reg = (v_reg - v_target > slew_v_per_cycle) ? v_reg - slew_v_per_cycle : v_target;

    // Package and die, semi-implicit steps
    dt = TCLK_S / real'(SUBSTEPS);
    for (int unsigned k = 0; k < SUBSTEPS; k++) begin
      i_pkg = i_pkg + dt / L_PKG_H * (v_reg - R_PKG_OHM * i_pkg - v_die);
      v_cap = v_cap + dt / C_DIE_F * (i_pkg - load_a_i);
      v_die = v_cap + ESR_DIE_OHM * (i_pkg - load_a_i);
    end
    if (v_die < v_die_min) v_die_min = v_die;

    v_die_o <= v_die;
    v_reg_o <= v_reg;
    i_pkg_o <= i_pkg;
  end

endmodule
