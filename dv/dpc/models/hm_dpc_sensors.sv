// Droop sensors on the die: codes that follow the die voltage with offset and noise.
module hm_dpc_sensors #(
    parameter int unsigned NUM_SENSORS = 16,
    parameter int unsigned SENSOR_BITS = 7,
    parameter real         ZERO_V      = 0.55,    // die voltage of code 0
    parameter real         CODE_V      = 2.5e-3   // volts per code
) (
    input logic clk_i,

    input var real v_die_i,

    output logic [NUM_SENSORS-1:0][SENSOR_BITS-1:0] code_o
);

  timeunit 1ns; timeprecision 1ps;

  localparam int CodeMax = (1 << SENSOR_BITS) - 1;

  typedef enum int {
    SENSE_FOLLOW,  // die voltage, offset and noise
    SENSE_FORCE,   // a fixed code
    SENSE_STUCK    // stuck at the top code
  } sense_mode_e;

  sense_mode_e mode        [NUM_SENSORS];
  int          offset_code [NUM_SENSORS];  // the sensor's own error, in codes
  int          force_code  [NUM_SENSORS];
  int unsigned noise_code;  // uniform noise of plus or minus this many codes

  initial begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      mode[s] = SENSE_FOLLOW;
      offset_code[s] = 0;
      force_code[s] = CodeMax;
    end
    noise_code = 0;
    code_o = '0;
  end

  // SETTINGS
  // A setting changes the code from the first rising edge after the call.
  task automatic follow(input int unsigned s);
    mode[s] = SENSE_FOLLOW;
  endtask

  task automatic follow_all();
    for (int s = 0; s < NUM_SENSORS; s++) mode[s] = SENSE_FOLLOW;
  endtask

  task automatic force_code_of(input int unsigned s, input int code);
    mode[s] = SENSE_FORCE;
    force_code[s] = code;
  endtask

  task automatic force_all(input int code);
    for (int s = 0; s < NUM_SENSORS; s++) force_code_of(s, code);
  endtask

  task automatic stick_high(input int unsigned s);
    mode[s] = SENSE_STUCK;
  endtask

  task automatic set_offset(input int unsigned s, input int code);
    offset_code[s] = code;
  endtask

  task automatic set_noise(input int unsigned codes);
    noise_code = codes;
  endtask

  // Ideal code of a die voltage, before offset and noise
  function automatic int ideal_code(input real volts);
    int code;
    code = $rtoi((volts - ZERO_V) / CODE_V + 0.5 + 1000.0) - 1000;
    return code;
  endfunction

  function automatic logic [SENSOR_BITS-1:0] saturate(input int code);
    if (code < 0) return '0;
    if (code > CodeMax) return SENSOR_BITS'(CodeMax);
    return SENSOR_BITS'(code);
  endfunction

  // SAMPLING
  always @(posedge clk_i) begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      int code;
      case (mode[s])
        SENSE_FORCE: code = force_code[s];
        SENSE_STUCK: code = CodeMax;
        default: begin
          code = ideal_code(v_die_i) + offset_code[s];
          if (noise_code != 0) code += int'($urandom % (2 * noise_code + 1)) - int'(noise_code);
        end
      endcase
      code_o[s] <= saturate(code);
    end
  end

endmodule
