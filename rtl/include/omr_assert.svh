// Assertion macros shared by every unit.
`ifndef OMR_ASSERT_SVH
`define OMR_ASSERT_SVH

`ifndef SYNTHESIS
`define OMR_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");

`define OMR_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `OMR_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define OMR_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) else $fatal(1, "%m: %s failed", `"name`"); \
  end

`define OMR_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define OMR_ASSERT(name, prop, clk, rst_n)
`define OMR_ASSERT_KNOWN(name, sig, clk, rst_n)
`define OMR_ASSERT_INIT(name, expr)
`define OMR_COVER(name, prop, clk, rst_n)
`endif

`endif
