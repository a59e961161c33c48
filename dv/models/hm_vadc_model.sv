// Voltage-error ADC: one sample a slot of the rail voltage about the programmed centre.
module hm_vadc_model
  import hm_rand_pkg::*;
#(
    parameter int unsigned     SLOT_CYCLES  = 32,
    parameter int unsigned     SAMPLE_CYCLE = 4,     // cycle of the slot that carries valid
    parameter longint unsigned SEED         = 64'd7
) (
    input logic clk_i,
    input logic rst_ni,

    input var real vout_i,

    output logic              valid_o,
    output logic signed [9:0] data_o
);

  localparam int SampleMax = 511;
  localparam int SampleMin = -512;

  // SETTINGS
  int unsigned     center_code;  // 0.25 mV per code, as VADC_CENTER
  real             noise_lsb;  // standard deviation of the added noise
  logic            running;
  longint unsigned state;
  int unsigned     sample_cycle;  // cycle of the slot that carries valid, SAMPLE_CYCLE at start

  // COMMANDS
  int unsigned     skip_count;
  int unsigned     full_count;
  logic            full_positive;
  int              next_bias;  // LSBs added to the next regular sample
  int unsigned     early_delay;  // extra sample this many cycles after the next one
  logic            override;  // send override_value instead of the conversion
  int              override_value;

  // RECORD OF THE LAST SAMPLE
  longint unsigned cycle;
  longint unsigned last_cycle;  // cycle in which valid_o was high
  int              last_data;
  real             last_vout;

  initial begin
    center_code    = 3000;
    noise_lsb      = 1.0;
    running        = 1'b0;
    state          = SEED;
    sample_cycle   = SAMPLE_CYCLE;
    skip_count     = 0;
    full_count     = 0;
    full_positive  = 1'b0;
    next_bias      = 0;
    early_delay    = 0;
    override       = 1'b0;
    override_value = 0;
  end

  // A nonzero stream value selects another noise sequence
  task automatic start(input int unsigned center, input real noise = 1.0,
                       input longint unsigned stream = 0);
    center_code = center;
    noise_lsb   = noise;
    running     = 1'b1;
    state       = SEED ^ (stream * 64'h9E37_79B9_7F4A_7C15);
  endtask

  // The block drops a sample that comes less than a slot after the last one it took
  task automatic move_samples(input int unsigned slot_cycle);
    sample_cycle = slot_cycle % SLOT_CYCLES;
  endtask

  task automatic stop();
    running = 1'b0;
  endtask

  task automatic skip(input int unsigned samples);
    skip_count = samples;
  endtask

  task automatic send_full_scale(input int unsigned samples, input logic positive);
    full_count    = samples;
    full_positive = positive;
  endtask

  task automatic bias_next(input int lsb);
    next_bias = lsb;
  endtask

  task automatic send_early(input int unsigned delay);
    early_delay = delay;
  endtask

  task automatic set_override(input logic enable, input int value = 0);
    override       = enable;
    override_value = value;
  endtask

  function automatic int convert(real volts);
    real code;
    longint value;
    code  = (volts * 1000.0 - 0.25 * real'(center_code)) / 0.5;
    code  = code + noise_lsb * next_normal(state);
    value = round_to_int(code);
    if (value > longint'(SampleMax)) value = longint'(SampleMax);
    if (value < longint'(SampleMin)) value = longint'(SampleMin);
    return int'(value);
  endfunction

  // SAMPLING
  // Outputs change on the rising edge and the DUT registers them on the next one.
  int unsigned early_wait;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o    <= 1'b0;
      data_o     <= '0;
      cycle      <= 0;
      early_wait <= 0;
    end else begin
      automatic logic regular = running && ((cycle + 1) % 64'(SLOT_CYCLES) == 64'(sample_cycle));
      automatic logic early = running && early_wait == 1;
      automatic int   value;

      valid_o <= 1'b0;
      if (early_wait != 0) early_wait <= early_wait - 1;
      if (regular && skip_count != 0) begin
        skip_count = skip_count - 1;
      end else if (regular || early) begin
        value = override ? override_value : convert(vout_i);
        if (regular) begin
          value = value + next_bias;
          next_bias = 0;
          if (value > SampleMax) value = SampleMax;
          if (value < SampleMin) value = SampleMin;
          if (early_delay != 0) begin
            early_wait <= early_delay;
            early_delay = 0;
          end
        end
        if (full_count != 0) begin
          value = full_positive ? SampleMax : SampleMin;
          full_count = full_count - 1;
        end
        valid_o    <= 1'b1;
        data_o     <= 10'(value);
        last_cycle <= cycle + 1;
        last_data  <= value;
        last_vout  <= vout_i;
      end
      cycle <= cycle + 1;
    end
  end

endmodule
