// Assertion macros

`ifndef VT_ASSERT_SVH
`define VT_ASSERT_SVH

`ifndef SYNTHESIS
`define VT_ASSERT(__name, __prop, __clk = clk_i, __rst_n = rst_ni) \
  __name: assert property (@(posedge __clk) disable iff (!(__rst_n)) (__prop)) \
    else $error("%m: %s", `"__name`");

`define VT_ASSUME(__name, __prop, __clk = clk_i, __rst_n = rst_ni) \
  __name: assume property (@(posedge __clk) disable iff (!(__rst_n)) (__prop)) \
    else $error("%m: %s", `"__name`");

`define VT_COVER(__name, __prop, __clk = clk_i, __rst_n = rst_ni) \
  __name: cover property (@(posedge __clk) disable iff (!(__rst_n)) (__prop));

`define VT_ASSERT_INIT(__name, __expr) \
  initial begin : __name \
    assert (__expr) else $fatal(1, "%m: %s", `"__name`"); \
  end
`else
`define VT_ASSERT(__name, __prop, __clk = clk_i, __rst_n = rst_ni)
`define VT_ASSUME(__name, __prop, __clk = clk_i, __rst_n = rst_ni)
`define VT_COVER(__name, __prop, __clk = clk_i, __rst_n = rst_ni)
`define VT_ASSERT_INIT(__name, __expr)
`endif

`endif
