// Current ADC: one phase a slot in round-robin order, with per-phase offset and gain error.
module hm_iadc_model
  import hm_rand_pkg::*;
#(
    parameter int unsigned     NUM_PHASES   = 16,
    parameter int unsigned     SLOT_CYCLES  = 32,
    parameter int unsigned     SAMPLE_CYCLE = 8,
    parameter real             AMPS_PER_LSB = 0.25,
    parameter real             GAIN_ERROR   = 0.05,   // plus or minus, fraction
    parameter int unsigned     OFFSET_MIN   = 4,
    parameter int unsigned     OFFSET_MAX   = 12,
    parameter longint unsigned SEED         = 64'd11
) (
    input logic clk_i,
    input logic rst_ni,

    input var real current_i[NUM_PHASES],

    output logic       valid_o,
    output logic [3:0] phase_o,
    output logic [7:0] data_o
);

  // PER-PHASE ERRORS
  int unsigned     offset                                         [NUM_PHASES];
  real             gain                                           [NUM_PHASES];
  real             noise_lsb;
  logic            running;
  longint unsigned state;
  logic            override;  // send override_raw for every phase
  int unsigned     override_raw;

  initial begin
    state        = SEED;
    noise_lsb    = 0.5;
    running      = 1'b0;
    override     = 1'b0;
    override_raw = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      offset[p] = OFFSET_MIN + int'(next_random(state) % 64'(OFFSET_MAX - OFFSET_MIN + 1));
      gain[p]   = 1.0 + GAIN_ERROR * (2.0 * next_uniform(state) - 1.0);
    end
  end

  // The stream selects the noise sequence, the per-phase errors stay fixed
  task automatic start(input real noise = 0.5, input longint unsigned stream = 0);
    noise_lsb = noise;
    running   = 1'b1;
    state     = SEED ^ ((stream + 1) * 64'hBF58_476D_1CE4_E5B9);
  endtask

  task automatic set_override(input logic enable, input int unsigned raw = 0);
    override     = enable;
    override_raw = raw;
  endtask

  // Calibration that cancels the errors, in the register formats
  function automatic int unsigned cal_offset(int unsigned phase);
    return offset[phase];
  endfunction

  function automatic int unsigned cal_gain(int unsigned phase);
    return int'(round_to_int(256.0 / gain[phase]));
  endfunction

  // SAMPLING
  // A sample is the phase current averaged since that phase's last sample,
  // one switching period in the round robin. With slot_average set it is the
  // mean over the last slot only, which keeps the ripple in the sample.
  logic            slot_average;
  real             slot_sum     [NUM_PHASES];
  real             period_sum   [NUM_PHASES];
  int unsigned     period_count [NUM_PHASES];
  longint unsigned cycle;
  int unsigned     next_phase;

  initial slot_average = $test$plusargs("iadc_slot_average");

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o    <= 1'b0;
      phase_o    <= '0;
      data_o     <= '0;
      cycle      <= 0;
      next_phase <= 0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        slot_sum[p]     <= 0.0;
        period_sum[p]   <= 0.0;
        period_count[p] <= 0;
      end
    end else begin
      automatic logic sample = (cycle + 1) % 64'(SLOT_CYCLES) == 64'(SAMPLE_CYCLE);
      automatic logic taken = sample && running;
      automatic real mean;
      automatic longint raw;

      valid_o <= 1'b0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        slot_sum[p] <= sample ? current_i[p] : slot_sum[p] + current_i[p];
        if (taken && p == next_phase) begin
          period_sum[p]   <= current_i[p];
          period_count[p] <= 1;
        end else begin
          period_sum[p]   <= period_sum[p] + current_i[p];
          period_count[p] <= period_count[p] + 1;
        end
      end
      if (taken) begin
        if (slot_average || period_count[next_phase] == 0) begin
          mean = slot_sum[next_phase] / real'(SLOT_CYCLES);
        end else begin
          mean = period_sum[next_phase] / real'(period_count[next_phase]);
        end
        raw = round_to_int(
          real'(offset[next_phase]) + gain[next_phase] * mean / AMPS_PER_LSB +
                           noise_lsb * next_normal(
            state)
        );
        if (override) raw = longint'(override_raw);
        if (raw < 0) raw = 0;
        if (raw > 255) raw = 255;
        valid_o    <= 1'b1;
        phase_o    <= 4'(next_phase);
        data_o     <= 8'(raw);
        next_phase <= (next_phase + 1) % NUM_PHASES;
      end
      cycle <= cycle + 1;
    end
  end

endmodule
