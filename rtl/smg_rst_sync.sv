`include "smg_assert.svh"

module smg_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic early_no
);

  // release: asynchronous clear, two stages to leave reset on an edge
  logic [1:0] release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[0], 1'b1};
    end
  end

  assign rst_no = release_q[1];

  // The early output takes both edges of the reset through a plain synchronizer, so the
  // registers it clears asynchronously and the signals it gates toward the other reset domain
  // change only on clock edges.
  smg_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_early_sync (
      .clk_i (clk_i),
      .rst_ni(1'b1),
      .d_i   (rst_ni),
      .q_o   (early_no)
  );

  `SMG_ASSERT(EarlyFollowsRelease_A, rst_no |-> early_no, clk_i, rst_ni)
  `SMG_ASSERT(ReleaseTwoEdges_A, $rose(rst_no) |-> $past(rst_ni, 1) && $past(rst_ni, 2), clk_i,
              rst_ni)

endmodule
