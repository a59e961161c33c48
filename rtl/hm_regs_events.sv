// Interrupt status, interrupt line and saturating event counters.
module hm_regs_events
  import hm_pkg::*;
  import hm_reg_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic       [NUM_IRQ-1:0]                 irq_evt_i,
    input  fault_vec_t                               fault_latch_i,
    input  fault_vec_t                               fault_en_i,
    input  logic       [NUM_IRQ-1:0]                 irq_clear_i,
    input  logic                                     irq_en_we_i,
    input  logic       [NUM_IRQ-1:0]                 irq_en_wdata_i,
    input  logic       [NUM_CNT-1:0]                 cnt_evt_i,
    input  logic       [NUM_CNT-1:0]                 cnt_clear_i,
    output logic       [NUM_IRQ-1:0]                 irq_sts_o,
    output logic       [NUM_IRQ-1:0]                 irq_en_o,
    output logic       [NUM_CNT-1:0][COUNT_BITS-1:0] count_o,
    output logic                                     irq_o
);

  `include "hm_assert.svh"

  localparam logic [COUNT_BITS-1:0] COUNT_MAX = '1;

  fault_vec_t latch_seen_q;
  logic fault_rise;
  logic [NUM_IRQ-1:0] event_all;
  logic [NUM_IRQ-1:0] sts_d, sts_q;
  logic [NUM_IRQ-1:0] en_d, en_q;
  logic irq_d, irq_q;
  logic [NUM_CNT-1:0][COUNT_BITS-1:0] count_d, count_q;

  // FAULT EVENT
  assign fault_rise = |(fault_latch_i & ~latch_seen_q & fault_en_i);

  always_comb begin
    event_all = irq_evt_i;
    event_all[IRQ_FAULT] = irq_evt_i[IRQ_FAULT] | fault_rise;
  end

  // STATUS AND LINE
  // The event is ORed in after the clear, so an event meeting its clear wins.
  assign sts_d = (sts_q & ~irq_clear_i) | event_all;
  assign en_d  = irq_en_we_i ? irq_en_wdata_i : en_q;
  assign irq_d = |(sts_q & en_q);

  // COUNTERS
  // A clear meeting an increment leaves the count at 1.
  always_comb begin
    for (int i = 0; i < NUM_CNT; i++) begin
      if (cnt_clear_i[i]) begin
        count_d[i] = COUNT_BITS'(cnt_evt_i[i]);
      end else if (cnt_evt_i[i] && (count_q[i] != COUNT_MAX)) begin
        count_d[i] = count_q[i] + COUNT_BITS'(1);
      end else begin
        count_d[i] = count_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_seen_q <= '0;
      sts_q        <= '0;
      en_q         <= '0;
      irq_q        <= 1'b0;
      count_q      <= '0;
    end else begin
      latch_seen_q <= fault_latch_i;
      sts_q        <= sts_d;
      en_q         <= en_d;
      irq_q        <= irq_d;
      count_q      <= count_d;
    end
  end

  assign irq_sts_o = sts_q;
  assign irq_en_o  = en_q;
  assign count_o   = count_q;
  assign irq_o     = irq_q;

  // ASSERTIONS
  `HM_ASSERT_NEXT(event_sets_status, rst_ni && |event_all, &(sts_q | ~$past(event_all)))
  `HM_ASSERT_NEXT(irq_follows_enabled_status, 1'b1, irq_o == $past(|(sts_q & en_q)))
  `HM_ASSERT_NEXT(status_sticky, 1'b1, ($past(sts_q) & ~$past(irq_clear_i) & ~sts_q) == '0)

  for (genvar i = 0; i < NUM_CNT; i++) begin : gen_count_checks
    `HM_ASSERT_NEXT(count_saturates, count_q[i] == COUNT_MAX && !cnt_clear_i[i],
                    count_q[i] == COUNT_MAX)
    `HM_ASSERT_NEXT(clear_meets_event, cnt_clear_i[i] && cnt_evt_i[i], count_q[i] == COUNT_BITS'(1))
    `HM_COVER(count_saturated, count_q[i] == COUNT_MAX && cnt_evt_i[i])
  end

  `HM_COVER(clear_meets_irq_event, |(irq_clear_i & event_all))
  `HM_COVER(fault_rise_seen, fault_rise)

endmodule
