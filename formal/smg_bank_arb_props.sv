`include "smg_formal.svh"

module smg_bank_arb_props
  import smg_mem_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [           1:0] port_req_i,
    input logic                  sq_req_i,
    input logic                  sq_urgent_i,
    input logic                  dma_req_i,
    input logic                  dma_overlap_i,
    input logic                  dma_rmw_i,
    input logic [REQUESTERS-1:0] gnt_o,
    input logic                  rmw_write_o
);

  `FV_RESET_START()

  // reference state
  logic [2:0] dma_wait_q;
  logic hold_q;
  logic dma_due;
  logic [REQUESTERS-1:0] expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_wait_q <= '0;
      hold_q     <= 1'b0;
    end else begin
      if (dma_req_i && !gnt_o[REQ_DMA] && dma_wait_q != 3'd7) dma_wait_q <= dma_wait_q + 3'd1;
      else if (!dma_req_i || gnt_o[REQ_DMA]) dma_wait_q <= '0;
      hold_q <= gnt_o[REQ_DMA] && dma_rmw_i;
    end
  end

  // the grant order of the specification
  assign dma_due = dma_req_i && dma_wait_q >= 3'd3;

  always_comb begin
    expected = '0;
    if (!hold_q) begin
      if (dma_due) expected[REQ_DMA] = 1'b1;
      else if (sq_req_i && sq_urgent_i) expected[REQ_SQ] = 1'b1;
      else if (port_req_i[0]) expected[REQ_PORT0] = 1'b1;
      else if (port_req_i[1]) expected[REQ_PORT1] = 1'b1;
      else if (sq_req_i) expected[REQ_SQ] = 1'b1;
      else if (dma_req_i && !dma_overlap_i) expected[REQ_DMA] = 1'b1;
    end
  end

  // exclusive grant
  `FV_ASSERT(OneGrant_P, (gnt_o & (gnt_o - 1'b1)) == '0)
  `FV_ASSERT(GrantRequested_P, (gnt_o & ~{dma_req_i, sq_req_i, port_req_i}) == '0)

  // priority order
  `FV_ASSERT(PriorityOrder_P, gnt_o == expected)

  // DMA progress bound and the read-modify-write hold
`ifdef FORMAL
  `FV_ASSERT(DmaBound_P, dma_wait_q <= 3'd3)
  `FV_ASSERT(DmaDueGranted_P, dma_due -> gnt_o[REQ_DMA])
  `FV_ASSERT(RmwHold_P, hold_q -> (gnt_o == '0 && rmw_write_o))
  `FV_ASSERT(RmwOnlyAfterGrant_P, rmw_write_o -> hold_q)
`else
  DmaBound_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dma_req_i && !gnt_o[REQ_DMA]) [* 3] ##1 dma_req_i |-> gnt_o[REQ_DMA])
  else $error("property %m failed");
  DmaDueGranted_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_due |-> gnt_o[REQ_DMA])
  else $error("property %m failed");
  RmwHold_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_o[REQ_DMA] && dma_rmw_i |=> gnt_o == '0 && rmw_write_o)
  else $error("property %m failed");
  RmwOnlyAfterGrant_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rmw_write_o |-> $past(
      gnt_o[REQ_DMA] && dma_rmw_i
  ))
  else $error("property %m failed");
`endif

endmodule
