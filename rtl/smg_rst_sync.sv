`include "smg_assert.svh"

module smg_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic early_no
);

  // One synchronizer takes both edges of the reset, so the early output asserts and releases
  // only on clock edges. The release flops clear at once and rise after the early output has
  // been high at two edges in a row, so a short reset whose early edge is still on its way
  // through the synchronizer cannot release them first.
  logic seen_q, release_q;

  smg_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(1'b1),
      .d_i   (rst_ni),
      .q_o   (early_no)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q    <= 1'b0;
      release_q <= 1'b0;
    end else begin
      seen_q    <= early_no;
      release_q <= early_no && seen_q;
    end
  end

  assign rst_no = release_q;

  `SMG_ASSERT(EarlyFollowsRelease_A, rst_no |-> early_no, clk_i, rst_ni)
  `SMG_ASSERT(ReleaseAfterEarly_A, $rose(rst_no) |-> $past(early_no, 1) && $past(early_no, 2),
              clk_i, rst_ni)

endmodule
