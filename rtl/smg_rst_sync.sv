`include "smg_assert.svh"

module smg_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic port_rst_no
);

  // The raw reset clears this flop at once, and the port reset below is cleared through it. The
  // synchronizer samples it, so it sees every assertion before any port register clears.
  logic assert_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assert_q <= 1'b0;
    end else begin
      assert_q <= 1'b1;
    end
  end

  // One synchronizer takes both edges of the reset, so the registers that it clears are cleared
  // and released only on clock edges, and nothing they drive changes between edges. Its input
  // rises with the raw reset, so the release is not delayed by assert_q, which may go
  // metastable there.
  logic sync_in;

  assign sync_in = rst_ni || assert_q;

  smg_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(1'b1),
      .d_i   (sync_in),
      .q_o   (rst_no)
  );

  // port reset
  // Cleared through assert_q at the assertion and released an edge after the core. Its input is
  // still low as the raw reset rises, so that release cannot go metastable.
  logic port_q;

  always_ff @(posedge clk_i or negedge assert_q) begin
    if (!assert_q) begin
      port_q <= 1'b0;
    end else begin
      port_q <= rst_no;
    end
  end

  assign port_rst_no = port_q;

  // At every edge the synchronizer's input is the reset level, and a level held over two edges
  // reaches the output two edges later. A simulation that starts with rst_ni low gives assert_q
  // no falling edge, so it is unknown until the first edge.
  `SMG_ASSERT(InputIsReset_A, !$isunknown(assert_q) |-> sync_in == rst_ni, clk_i, 1'b1)
  `SMG_ASSERT(FollowsTwoEdges_A, ##2 $past(sync_in, 1) == $past(sync_in, 2) |-> rst_no == $past
                                 (sync_in, 2), clk_i, 1'b1)
  `SMG_ASSERT(PortWithRaw_A, ##1 !rst_ni |-> !port_rst_no, clk_i, 1'b1)
  `SMG_ASSERT(PortBehindCore_A, ##2 !rst_no |-> !port_rst_no, clk_i, 1'b1)
  `SMG_ASSERT(PortEdgeAfterCore_A, ##1 rst_ni && $past(rst_ni) |-> port_rst_no == $past(rst_no),
              clk_i, 1'b1)

endmodule
