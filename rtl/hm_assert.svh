// Assertion macros shared by the Harmattan-MPM modules.
`ifndef HM_ASSERT_SVH
`define HM_ASSERT_SVH

// Every macro samples on clk_i and is disabled while rst_ni is low.
`ifndef SYNTHESIS
`define HM_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"name`");

`define HM_ASSERT_NEXT(name, cond, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (cond) |=> (prop)) \
    else $error("%m: %s failed", `"name`");

`define HM_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define HM_ASSERT(name, prop)
`define HM_ASSERT_NEXT(name, cond, prop)
`define HM_COVER(name, prop)
`endif

`endif
