// Assertion macros for the proof checkers
// Read this file after the RTL and ahead of the checkers and harnesses, which write every check
// as a single expression. It replaces the macros of gk_formal_rtl.svh.
`undef GK_ASSERT
`undef GK_ASSERT_NEVER
`undef GK_ASSERT_KNOWN
`undef GK_ASSUME
`undef GK_COVER

`define GK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define GK_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  `GK_ASSERT(name, !(prop), clk, rst_n)

`define GK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)

`define GK_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define GK_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
