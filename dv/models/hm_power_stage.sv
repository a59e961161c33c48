// Behavioural smart power stage and its inductor, one phase, in real arithmetic.
module hm_power_stage #(
    parameter real         VIN_V      = 12.0,
    parameter real         RON_OHM    = 0.5e-3,
    parameter real         DIODE_V    = 0.7,
    parameter real         TCLK_S     = 1.0 / 480.0e6,
    parameter int unsigned FINE_STEPS = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input     logic [$clog2(FINE_STEPS):0] high_steps_i,  // driven-high part of the last cycle
    input     logic                        drive_i,       // stage enabled in the last cycle
    input var real                         vout_i,
    input var real                         l_h_i,
    input var real                         dcr_ohm_i,
    input var real                         preset_i,      // current taken in reset
    input     logic                        hold_i,        // keep the current as it is

    output real  current_o,
    output logic conducting_o
);

  real di_per_volt;
  assign di_per_volt = TCLK_S / l_h_i;

  // The cycle is far shorter than L/R and the LC period, so one explicit step a
  // cycle with the averaged switch-node voltage is exact to first order and no
  // sub-step is needed. Only the tri-state zero crossing is handled inside the cycle.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_o    <= preset_i;
      conducting_o <= 1'b0;
    end else if (!hold_i) begin
      automatic real current = current_o;
      automatic real fraction = real'(high_steps_i) / real'(FINE_STEPS);
      automatic real switch_v;
      automatic real next;

      // Driven: high side for the fraction, low side for the rest
      if (drive_i) begin
        switch_v = fraction * VIN_V - current * RON_OHM;
        next = current + di_per_volt * (switch_v - current * dcr_ohm_i - vout_i);
        conducting_o <= 1'b1;

        // Tri-state: body diodes conduct until the current reaches zero
      end else if (current > 0.0) begin
        switch_v = -DIODE_V - current * RON_OHM;
        next = current + di_per_volt * (switch_v - current * dcr_ohm_i - vout_i);
        if (next < 0.0) next = 0.0;
        conducting_o <= (next != 0.0);
      end else if (current < 0.0) begin
        switch_v = VIN_V + DIODE_V - current * RON_OHM;
        next = current + di_per_volt * (switch_v - current * dcr_ohm_i - vout_i);
        if (next > 0.0) next = 0.0;
        conducting_o <= (next != 0.0);
      end else begin
        next = 0.0;
        conducting_o <= 1'b0;
      end

      current_o <= next;
    end
  end

endmodule
