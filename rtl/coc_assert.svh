// Assertion macros shared by every coc_ module

`ifndef COC_ASSERT_SVH
`define COC_ASSERT_SVH

`ifndef SYNTHESIS

`define COC_ASSERT(__name, __prop, __clk = clk_i, __rst_n = rst_ni) \
  __name: assert property (@(posedge __clk) disable iff (!(__rst_n)) (__prop)) \
    else $error("%m: assertion %s failed", `"__name`");

`define COC_ASSERT_KNOWN(__name, __sig, __clk = clk_i, __rst_n = rst_ni) \
  `COC_ASSERT(__name, !$isunknown(__sig), __clk, __rst_n)

`define COC_ASSERT_INIT(__name, __prop) \
  initial begin : __name \
    assert (__prop) else $fatal(1, "%m: elaboration check %s failed", `"__name`"); \
  end

`define COC_COVER(__name, __prop, __clk = clk_i, __rst_n = rst_ni) \
  __name: cover property (@(posedge __clk) disable iff (!(__rst_n)) (__prop));

`else

`define COC_ASSERT(__name, __prop, __clk = clk_i, __rst_n = rst_ni)
`define COC_ASSERT_KNOWN(__name, __sig, __clk = clk_i, __rst_n = rst_ni)
`define COC_ASSERT_INIT(__name, __prop)
`define COC_COVER(__name, __prop, __clk = clk_i, __rst_n = rst_ni)

`endif

`endif
