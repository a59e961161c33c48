// Sixteen-phase buck plant with a programmable current-sink load, in real arithmetic.
module hm_plant #(
    parameter int unsigned NUM_PHASES  = 16,
    parameter int unsigned FINE_STEPS  = 32,
    parameter real         VIN_V       = 12.0,
    parameter real         L_NOM_H     = 150.0e-9,
    parameter real         DCR_NOM_OHM = 0.20e-3,
    parameter real         RON_OHM     = 0.5e-3,
    parameter real         MISMATCH    = 0.10,          // plus or minus, fraction
    parameter real         COUT_F      = 4.0e-3,
    parameter real         ESR_OHM     = 0.05e-3,
    parameter real         VOUT_INIT_V = 0.75,
    parameter real         TCLK_S      = 1.0 / 480.0e6
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_PHASES-1:0][$clog2(FINE_STEPS):0] high_steps_i,
    input logic [NUM_PHASES-1:0]                       drive_i,

    output real vout_o,
    output real current_o[NUM_PHASES],
    output real total_current_o,
    output real load_o
);

  // PER-PHASE MISMATCH
  // Deviations in twelfths of MISMATCH. Phases 0 and 3 sit at +10 % L with
  // -10 % DCR, and phases 1 and 2 at -10 % L with +10 % DCR, so the two worst
  // corners are neighbours in the rotation at 16 phases and at 8 (phases 0
  // and 2). The other phases take the odd twelfths once each.
  localparam int DcrTwelfths[16] = '{-12, 12, 12, -12, -7, 9, 1, -11, 5, -3, -9, 3, 7, -1, 11, -5};
  localparam int LTwelfths[16] = '{12, -12, -12, 12, 3, -5, 9, -1, -9, 11, 7, -3, -11, 5, 1, -7};

  real inductance[NUM_PHASES];
  real resistance[NUM_PHASES];

  initial begin
    if (NUM_PHASES != 16) $fatal(1, "hm_plant: the mismatch table has 16 phases");
    for (int p = 0; p < NUM_PHASES; p++) begin
      inductance[p] = L_NOM_H * (1.0 + MISMATCH * real'(LTwelfths[p]) / 12.0);
      resistance[p] = DCR_NOM_OHM * (1.0 + MISMATCH * real'(DcrTwelfths[p]) / 12.0);
    end
  end

  real  load_target;
  real  load_slew;  // A per cycle, 0 is a step

  // HOLD
  // The testbench holds the plant at its preset point while it configures the
  // block, as if the rail had been running there when the block took over.
  logic hold;

  task automatic set_hold(input logic value);
    hold = value;
  endtask

  // PRESET
  // Operating point taken in reset: every active phase at the same duty, so the
  // load splits by the inverse of each phase's resistance.
  real preset_current[NUM_PHASES];
  real preset_vout;
  real preset_load;

  task automatic preset(input real volts, input real amps,
                        input logic [NUM_PHASES-1:0] active = '1);
    real conductance = 0.0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (active[p]) conductance += 1.0 / (RON_OHM + resistance[p]);
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      preset_current[p] = active[p] ? amps / conductance / (RON_OHM + resistance[p]) : 0.0;
    end
    preset_vout = volts;
    preset_load = amps;
    hold        = 1'b1;
    load_target = amps;
    load_slew   = 0.0;
  endtask

  // Duty that holds the preset operating point, as a fraction of the period
  function automatic real preset_duty(input logic [NUM_PHASES-1:0] active = '1);
    real conductance = 0.0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (active[p]) conductance += 1.0 / (RON_OHM + resistance[p]);
    end
    return (preset_vout + preset_load / conductance) / VIN_V;
  endfunction

  // POWER STAGES
  logic [NUM_PHASES-1:0] conducting;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_stage
    hm_power_stage #(
        .VIN_V     (VIN_V),
        .RON_OHM   (RON_OHM),
        .TCLK_S    (TCLK_S),
        .FINE_STEPS(FINE_STEPS)
    ) u_stage (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .high_steps_i(high_steps_i[p]),
        .drive_i     (drive_i[p]),
        .vout_i      (vout_o),
        .l_h_i       (inductance[p]),
        .dcr_ohm_i   (resistance[p]),
        .preset_i    (preset_current[p]),
        .hold_i      (hold),
        .current_o   (current_o[p]),
        .conducting_o(conducting[p])
    );
  end

  // LOAD

  task automatic set_load(input real amps, input real amps_per_us = 0.0);
    load_target = amps;
    load_slew   = amps_per_us * 1.0e6 * TCLK_S;
  endtask

  // OUTPUT CAPACITOR
  real cap_v;

  always_comb begin
    automatic real sum = 0.0;
    for (int p = 0; p < NUM_PHASES; p++) sum += current_o[p];
    total_current_o = sum;
  end

  assign vout_o = cap_v + ESR_OHM * (total_current_o - load_o);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_v  <= preset_vout;
      load_o <= preset_load;
    end else if (!hold) begin
      cap_v <= cap_v + TCLK_S / COUT_F * (total_current_o - load_o);
      if (load_slew == 0.0) load_o <= load_target;
      else if (load_o < load_target - load_slew) load_o <= load_o + load_slew;
      else if (load_o > load_target + load_slew) load_o <= load_o - load_slew;
      else load_o <= load_target;
    end
  end

  initial begin
    hold        = 1'b0;
    load_target = 0.0;
    load_slew   = 0.0;
    preset_vout = VOUT_INIT_V;
    preset_load = 0.0;
    for (int p = 0; p < NUM_PHASES; p++) preset_current[p] = 0.0;
  end

  // AVERAGES
  // The testbench opens a window with clear_averages and reads the means.
  real             current_sum    [NUM_PHASES];
  real             vout_sum;
  real             load_sum;
  longint unsigned average_cycles;

  task automatic clear_averages();
    for (int p = 0; p < NUM_PHASES; p++) current_sum[p] = 0.0;
    vout_sum = 0.0;
    load_sum = 0.0;
    average_cycles = 0;
  endtask

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < NUM_PHASES; p++) current_sum[p] += current_o[p];
      vout_sum += vout_o;
      load_sum += load_o;
      average_cycles++;
    end
  end

  function automatic real mean_current(int unsigned phase);
    return (average_cycles == 0) ? 0.0 : current_sum[phase] / real'(average_cycles);
  endfunction

  function automatic real mean_vout();
    return (average_cycles == 0) ? 0.0 : vout_sum / real'(average_cycles);
  endfunction

  function automatic real mean_load();
    return (average_cycles == 0) ? 0.0 : load_sum / real'(average_cycles);
  endfunction

  initial clear_averages();

endmodule
