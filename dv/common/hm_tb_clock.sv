// Clock and cycle watchdog for unit testbenches.
module hm_tb_clock #(
    parameter int HALF_PERIOD = 5,
    parameter int WATCHDOG_CYCLES = 400000
) (
    input  int   errors_i,
    output logic clk_o,
    output int   cycles_o
);

  initial begin
    clk_o = 1'b0;
    forever #(HALF_PERIOD) clk_o = ~clk_o;
  end

  // An expired watchdog ends the test as a failure, counting itself as one error.
  always @(posedge clk_o) begin
    cycles_o <= cycles_o + 1;
    if (cycles_o > WATCHDOG_CYCLES) begin
      $display("watchdog expired after %0d cycles", cycles_o);
      $display("TB_RESULT: FAIL %0d errors", errors_i + 1);
      $finish;
    end
  end

endmodule
