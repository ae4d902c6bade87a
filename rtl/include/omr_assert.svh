// Assertion macros shared by every unit.
`ifndef OMR_ASSERT_SVH
`define OMR_ASSERT_SVH

`ifndef SYNTHESIS
// Each instance keeps its mask state in name_mask and looks it up again only
// when a testbench changes the lists of omr_assert_pkg, so an unmasked check
// costs one bit per clock. The state is two-state and starts at zero, as the
// lists start empty. Line coverage is off for the macro, because the mask
// code would add points to every line that holds a check.
`define OMR_ASSERT(name, prop, clk, rst_n) \
  /*verilator coverage_off*/ \
  omr_assert_pkg::state_t name``_mask; \
  always @(omr_assert_pkg::generation) \
    name``_mask = omr_assert_pkg::follow(name``_mask.masked, omr_assert_pkg::lookup( \
        omr_assert_pkg::masks, omr_assert_pkg::expects, `"name`", $sformatf("%m"))); \
  name : assert property (@(posedge clk) disable iff (!(rst_n) || name``_mask.masked) (prop)) \
    else if (name``_mask.expected) omr_assert_pkg::count_failure(`"name`", $sformatf("%m")); \
    else $error("%m: %s failed", `"name`"); \
  /*verilator coverage_on*/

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
