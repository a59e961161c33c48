// Reset synchronizer: asynchronous assertion, deassertion on the second clock edge.
module hm_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "hm_assert.svh"

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;

  // ASSERTIONS
  `HM_ASSERT(reset_release_in_order, sync_q |-> meta_q)
  `HM_ASSERT_NEXT(reset_release_two_edges, !meta_q, !sync_q)

endmodule
