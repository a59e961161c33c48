// Behavioural model of the external calibrated delay line on the fine-delay port.
module hm_delay_line #(
    parameter int unsigned NUM_PHASES = 16,
    parameter int unsigned PHASE_BITS = 4,
    parameter int unsigned FINE_BITS  = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_PHASES-1:0] pwm_i,
    input logic [NUM_PHASES-1:0] en_i,
    input logic                  strobe_i,
    input logic [PHASE_BITS-1:0] phase_i,
    input logic [ FINE_BITS-1:0] code_i,

    output longint unsigned                               cycle_o,
    output logic            [NUM_PHASES-1:0][FINE_BITS:0] high_steps_o,
    output logic            [NUM_PHASES-1:0]              drive_o,
    output logic            [NUM_PHASES-1:0]              rise_o,
    output logic            [NUM_PHASES-1:0]              fall_o,
    output longint unsigned                               rise_time_o  [NUM_PHASES],
    output longint unsigned                               fall_time_o  [NUM_PHASES],
    output longint unsigned                               on_total_o   [NUM_PHASES],
    output int unsigned                                   low_strobes_o,
    output int unsigned                                   lost_codes_o
);

  localparam int unsigned FineSteps = 1 << FINE_BITS;

  // LOADED CODES
  logic            [NUM_PHASES-1:0] loaded;
  logic            [ FINE_BITS-1:0] code         [NUM_PHASES];
  logic            [NUM_PHASES-1:0] pwm_previous;
  longint unsigned                  cycle_q;

  // Real-valued view for the plant: fraction of the cycle the stage was driven high.
  function automatic real high_fraction(int unsigned phase);
    return real'(high_steps_o[phase]) / real'(FineSteps);
  endfunction

  // The DUT outputs change on the rising edge, so the model reads them on the
  // falling edge and publishes cycle n there. Consumers read on the next rising edge.
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded        <= '0;
      pwm_previous  <= '0;
      cycle_q       <= 0;
      cycle_o       <= 0;
      high_steps_o  <= '0;
      drive_o       <= '0;
      rise_o        <= '0;
      fall_o        <= '0;
      low_strobes_o <= 0;
      lost_codes_o  <= 0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        code[p]        <= '0;
        rise_time_o[p] <= 0;
        fall_time_o[p] <= 0;
        on_total_o[p]  <= 0;
      end
    end else begin
      automatic logic [NUM_PHASES-1:0] loaded_next = loaded;
      automatic longint unsigned edge_time = cycle_q * FineSteps;

      for (int p = 0; p < NUM_PHASES; p++) begin
        automatic longint unsigned steps = 0;
        automatic logic is_rise = pwm_i[p] && !pwm_previous[p];
        automatic logic is_fall = !pwm_i[p] && pwm_previous[p];

        // Falling edge spends a code loaded in an earlier cycle
        if (is_fall) begin
          if (loaded_next[p]) begin
            steps = longint'(code[p]);
            loaded_next[p] = 1'b0;
          end
          fall_time_o[p] <= edge_time + steps;
        end else if (pwm_i[p]) begin
          steps = 64'(FineSteps);
        end
        if (is_rise) rise_time_o[p] <= edge_time;

        // Enable is not delayed
        if (!en_i[p]) steps = 0;
        high_steps_o[p] <= (FINE_BITS + 1)'(steps);
        on_total_o[p]   <= on_total_o[p] + steps;
        rise_o[p]       <= is_rise;
        fall_o[p]       <= is_fall;
      end

      // Load after the falls, so a fall in the strobe cycle keeps the new code
      if (strobe_i) begin
        if (loaded_next[phase_i]) begin
          $error("%m: code %0d for phase %0d in cycle %0d replaced before it was spent",
                 code[phase_i], phase_i, cycle_q);
          lost_codes_o <= lost_codes_o + 1;
        end
        if (!(pwm_i[phase_i] && en_i[phase_i])) low_strobes_o <= low_strobes_o + 1;
        loaded_next[phase_i] = 1'b1;
        code[phase_i] <= code_i;
      end

      loaded       <= loaded_next;
      pwm_previous <= pwm_i;
      drive_o      <= en_i;
      cycle_o      <= cycle_q;
      cycle_q      <= cycle_q + 1;
    end
  end

endmodule
