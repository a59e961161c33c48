// PLL of the engine clock: takes a new ratio and relocks after a delay.
module hm_dpc_pll #(
    parameter int unsigned RATIO_BITS = 8,
    parameter realtime     LOCK_TIME  = 200ns
) (
    input logic clk_i,

    input logic [RATIO_BITS-1:0] ratio_i,
    input logic                  ratio_valid_i,

    output logic pll_lock_o
);

  timeunit 1ns; timeprecision 1ps;

  logic [RATIO_BITS-1:0] ratio_in_force;
  realtime               lock_time;
  bit                    lock_blocked;  // never relock, for timeout tests
  int unsigned           relocks;
  int unsigned           lock_serial;

  initial begin
    ratio_in_force = '0;
    lock_time = LOCK_TIME;
    lock_blocked = 1'b0;
    relocks = 0;
    lock_serial = 0;
    pll_lock_o = 1'b1;
  end

  task automatic set_lock(input realtime delay, input bit blocked);
    lock_time = delay;
    lock_blocked = blocked;
  endtask

  // A new ratio drops lock just after the edge that takes it. The lock comes
  // back at a time that is not aligned with the clock, as a real PLL does.
  always @(posedge clk_i) begin
    if (ratio_valid_i === 1'b1) begin
      ratio_in_force = ratio_i;
      relocks++;
      lock_serial++;
      pll_lock_o <= 1'b0;
      if (!lock_blocked)
        fork
          begin
            automatic int unsigned serial = lock_serial;
            #(lock_time);
            if (serial == lock_serial && !lock_blocked) pll_lock_o = 1'b1;
          end
        join_none
    end
  end

endmodule
