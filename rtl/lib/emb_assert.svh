// Assertion macros

`ifndef EMB_ASSERT_SVH
`define EMB_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent property, checked on every clock out of reset
`define EMB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed in %m", `"name`");

// Immediate check inside combinational logic
`define EMB_ASSERT_COMB(name, expr) \
  name: assert (expr) else $error("assertion %s failed in %m", `"name`");

`else

`define EMB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define EMB_ASSERT_COMB(name, expr)

`endif

`endif
