`include "smg_assert.svh"

module smg_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // One synchronizer takes both edges of the reset, so the registers that it clears are cleared
  // and released only on clock edges, and nothing they drive changes between edges.
  smg_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(1'b1),
      .d_i   (rst_ni),
      .q_o   (rst_no)
  );

  // a reset level held over two edges reaches the output two edges later
  `SMG_ASSERT(FollowsTwoEdges_A, ##2 $past(rst_ni, 1) == $past(rst_ni, 2) |-> rst_no == $past
                                 (rst_ni, 2), clk_i, 1'b1)

endmodule
