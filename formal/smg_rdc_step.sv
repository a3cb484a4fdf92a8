// the value of the previous proof step, whatever the clock does
module smg_rdc_step #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             step_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  logic [WIDTH-1:0] q = '0;

  always_ff @(posedge step_i) q <= d_i;

  assign q_o = q;

endmodule
