// Assertion macros of the track finder, compiled out for synthesis.
`ifndef WAC_ASSERT_SVH
`define WAC_ASSERT_SVH

`ifndef SYNTHESIS

`define WAC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define WAC_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  `WAC_ASSERT(name, !(prop), clk, rst_n)

`define WAC_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `WAC_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define WAC_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define WAC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define WAC_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define WAC_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define WAC_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
