// Assertion macros shared by every RTL module.
`ifndef LVT_ASSERT_SVH
`define LVT_ASSERT_SVH

`ifdef SYNTHESIS
`define LVT_ASSERT(name, prop)
`define LVT_ASSERT_CLK(name, clk, rst_n, prop)
`define LVT_ASSUME_ONEHOT(name, value)
`else
// Concurrent assertion on clk_i, off while rst_ni is low
`define LVT_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

`define LVT_ASSERT_CLK(name, clk, rst_n, prop) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define LVT_ASSUME_ONEHOT(name, value) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(value)) \
    else $error("%m: %s", `"name`");
`endif

`endif
