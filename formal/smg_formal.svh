`ifndef SMG_FORMAL_SVH
`define SMG_FORMAL_SVH

// The proof takes only immediate checks, so each check below is an immediate
// assertion for the proof and a concurrent one for the simulator.

`ifdef FORMAL

// reset held in the first cycle of every trace, free afterwards
`define FV_RESET_START(__clk = clk_i, __rst_n = rst_ni) \
  logic fv_first_q = 1'b1; \
  always @(posedge __clk) fv_first_q <= 1'b0; \
  always @* if (fv_first_q) assume (!(__rst_n));

// checked on the values of the current step, as a clocked check would see them
`define FV_ASSERT(__name, __expr, __clk = clk_i, __rst_n = rst_ni) \
  always @* if (__rst_n) __name : assert (__expr);

// environment rules that hold in the cycle itself, outputs read combinationally
`define FV_ASSUME_NOW(__name, __expr, __rst_n = rst_ni) \
  always @* if (__rst_n) __name : assume (__expr);

`else

`define FV_RESET_START(__clk = clk_i, __rst_n = rst_ni)

`define FV_ASSERT(__name, __expr, __clk = clk_i, __rst_n = rst_ni) \
  __name : assert property (@(posedge __clk) disable iff (!(__rst_n)) (__expr)) \
    else $error("property %m failed");

`define FV_ASSUME_NOW(__name, __expr, __rst_n = rst_ni) \
  __name : assume property (@(posedge clk_i) disable iff (!(__rst_n)) (__expr)) \
    else $error("stimulus rule %m broken");

`endif

`endif
