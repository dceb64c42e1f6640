// Assertion macros

`ifndef OLT_ASSERT_SVH
`define OLT_ASSERT_SVH

// Concurrent assertions are left out of synthesis and formal reads
`ifndef SYNTHESIS

`define OLT_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");

`define OLT_ASSERT_NEVER(name, cond, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !(cond)) \
    else $error("assertion %m failed");

`define OLT_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %m failed: unknown value");

`define OLT_ASSERT_STABLE_VALID(name, valid, ready, payload, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("assertion %m failed: payload changed while stalled");

`define OLT_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define OLT_ASSERT(name, prop, clk, rst_n)
`define OLT_ASSERT_NEVER(name, cond, clk, rst_n)
`define OLT_ASSERT_KNOWN(name, sig, clk, rst_n)
`define OLT_ASSERT_STABLE_VALID(name, valid, ready, payload, clk, rst_n)
`define OLT_COVER(name, prop, clk, rst_n)

`endif

`endif
