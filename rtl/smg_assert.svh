`ifndef SMG_ASSERT_SVH
`define SMG_ASSERT_SVH

// concurrent checks, compiled out for synthesis
// The default disable also holds while the raw core reset is low, because a core register is
// cleared only two edges after it falls.
`ifndef SYNTHESIS

`define SMG_ASSERT(__name, __prop, __clk = clk_i, __rst_n = rst_ni && smg_pkg::core_rst_raw_n) \
  __name : assert property (@(posedge __clk) disable iff (!(__rst_n)) (__prop)) \
    else $error("assertion %m failed");

`define SMG_ASSERT_KNOWN(__name, __sig, __clk = clk_i, __rst_n = rst_ni && smg_pkg::core_rst_raw_n) \
  `SMG_ASSERT(__name, !$isunknown(__sig), __clk, __rst_n)

`define SMG_ASSERT_ONEHOT0(__name, __sig, __clk = clk_i, __rst_n = rst_ni && smg_pkg::core_rst_raw_n) \
  `SMG_ASSERT(__name, $onehot0(__sig), __clk, __rst_n)

`define SMG_COVER(__name, __prop, __clk = clk_i, __rst_n = rst_ni && smg_pkg::core_rst_raw_n) \
  __name : cover property (@(posedge __clk) disable iff (!(__rst_n)) (__prop));

`define SMG_ASSERT_STATIC(__name, __cond) \
  initial begin : __name \
    if (!(__cond)) $fatal(1, "static check %m failed"); \
  end

`else

`define SMG_ASSERT(__name, __prop, __clk = clk_i, __rst_n = rst_ni)
`define SMG_ASSERT_KNOWN(__name, __sig, __clk = clk_i, __rst_n = rst_ni)
`define SMG_ASSERT_ONEHOT0(__name, __sig, __clk = clk_i, __rst_n = rst_ni)
`define SMG_COVER(__name, __prop, __clk = clk_i, __rst_n = rst_ni)
`define SMG_ASSERT_STATIC(__name, __cond)

`endif

`endif
