// Assertion macros shared by every module of the engine.
`ifndef RJEC_ASSERT_SVH
`define RJEC_ASSERT_SVH

// Every macro samples on clk_i and is disabled while rst_ni is low, so a
// module that uses them must have both names in scope.
`ifndef SYNTHESIS
`define RJEC_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %m failed");

`define RJEC_ASSERT_NEVER(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !(expr)) \
    else $error("assertion %m failed");

`define RJEC_ASSERT_KNOWN(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(expr)) \
    else $error("assertion %m failed");

`define RJEC_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define RJEC_ASSERT(name, prop)
`define RJEC_ASSERT_NEVER(name, expr)
`define RJEC_ASSERT_KNOWN(name, expr)
`define RJEC_COVER(name, prop)
`endif

`endif
