`include "smg_assert.svh"

module smg_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // a library synchronizer cell replaces these two stages
  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

  // a release of reset at a clock edge leaves that edge's input uncaptured
  `SMG_ASSERT(FollowsInput_A, ##2 $past(rst_ni, 2) && $past(d_i, 2) !== 'x |-> q_o == $past(d_i, 2))

endmodule
