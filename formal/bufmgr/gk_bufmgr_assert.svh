// Assertion macros for proofs
// Read this file ahead of the RTL, in one compilation unit. read_slang defines SYNTHESIS, under
// which gk_assert.svh leaves every assertion empty, so the proof would check nothing.
`ifndef GK_ASSERT_SVH
`define GK_ASSERT_SVH

`define GK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define GK_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  `GK_ASSERT(name, !(prop), clk, rst_n)

// Drop the known-value checks because Yosys has no $isunknown and a proof holds no X
`define GK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)

`define GK_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define GK_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define GK_ASSERT_STATIC(name, cond) \
  if (!(cond)) begin : name \
    $error("%m: static check %s failed", `"name`"); \
  end

`endif
