`ifndef SMG_RDC_SVH
`define SMG_RDC_SVH

// A checked signal may change only in a step with a rising clock edge. The module that uses
// these declares step_i, started and edge_now.
`define RDC_STABLE_W(__name, __width, __sig) \
  logic [(__width)-1:0] __name``_prev; \
  smg_rdc_step #(.WIDTH(__width)) u_step_``__name (.step_i(step_i), .d_i(__sig), \
                                                   .q_o(__name``_prev)); \
  always @* if (started && !edge_now) __name : assert (__sig == __name``_prev);
`define RDC_STABLE(__name, __sig) `RDC_STABLE_W(__name, $bits(__sig), __sig)

// Signals reached by a hierarchical name, whose width $bits cannot take, are compared
// zero-extended to RDC_TAP_W bits. A job that uses this reads the design with truncation at a
// port as an error, so that a wider signal fails it.
`define RDC_TAP_W 2048
`define RDC_STABLE_H(__name, __sig) `RDC_STABLE_W(__name, `RDC_TAP_W, __sig)

`endif
