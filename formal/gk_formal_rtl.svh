// Assertion macros for the units under proof
// Read this file ahead of the RTL, in one compilation unit, and gk_formal_props.svh after the
// RTL and ahead of the checkers. Yosys takes only a single expression in a proof, so the units'
// GK_ASSERT checks, written with implications and $past, are left out here. The GK_ASSERT_NEVER
// checks are single expressions and stay in.
`ifndef GK_ASSERT_SVH
`define GK_ASSERT_SVH

`define GK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)

`define GK_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (!(prop)));

`define GK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)

`define GK_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)

`define GK_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`define GK_ASSERT_STATIC(name, cond) \
  if (!(cond)) begin : name \
    $error("%m: static check %s failed", `"name`"); \
  end

`endif
