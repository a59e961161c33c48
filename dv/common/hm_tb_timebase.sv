// Time-base model for unit testbenches whose design under test takes tb_i.
module hm_tb_timebase
  import hm_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  nph_t      nph_i,
    output timebase_t tb_o
);

  logic [ SLOT_BITS-1:0] cycle_q;
  logic [PHASE_BITS-1:0] slot_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      slot_q  <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (cycle_q == '1) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  always_comb begin
    int unsigned window_slots;
    window_slots = 1 << (PHASE_BITS - int'(nph_i));
    tb_o = '0;
    tb_o.cycle = cycle_q;
    tb_o.slot = slot_q;
    tb_o.slot_start = cycle_q == '0;
    tb_o.period_start = (cycle_q == '0) && (slot_q == '0);
    tb_o.window_start = (cycle_q == '0) && ((int'(slot_q) % window_slots) == 0);
    tb_o.last_window_start = (cycle_q == '0) && (int'(slot_q) == NUM_PHASES - window_slots);
  end

endmodule
