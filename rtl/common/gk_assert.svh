// Assertion macros
`ifndef GK_ASSERT_SVH
`define GK_ASSERT_SVH

`ifdef SYNTHESIS

`define GK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define GK_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define GK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define GK_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define GK_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define GK_ASSERT_STATIC(name, cond)

`else

// Concurrent property, checked every cycle outside reset
`define GK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
  else $error("[%0t] %m: assertion %s failed", $time, `"name`");

`define GK_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  `GK_ASSERT(name, !(prop), clk, rst_n)

`define GK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `GK_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define GK_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define GK_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Elaboration-time check of parameters
`define GK_ASSERT_STATIC(name, cond) \
  if (!(cond)) begin : name \
    $error("%m: static check %s failed", `"name`"); \
  end

`endif

`endif
