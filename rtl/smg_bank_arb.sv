`include "smg_assert.svh"

module smg_bank_arb
  import smg_mem_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [           1:0] port_req_i,
    input  logic                  sq_req_i,
    input  logic                  sq_urgent_i,
    input  logic                  dma_req_i,
    input  logic                  dma_overlap_i,
    input  logic                  dma_rmw_i,
    output logic [REQUESTERS-1:0] gnt_o,
    output logic                  rmw_write_o
);

  // one bit more than the count needs, so that the bound check can fail
  localparam int unsigned WAIT_W = $clog2(DMA_WAIT_MAX + 1) + 1;

  logic [WAIT_W-1:0] wait_d, wait_q;
  logic lock_d, lock_q;
  logic dma_due;

  // priority
  assign dma_due = dma_req_i && (wait_q == WAIT_W'(DMA_WAIT_MAX));

  always_comb begin
    gnt_o = '0;
    if (lock_q) begin
      gnt_o = '0;
    end else if (dma_due) begin
      gnt_o[REQ_DMA] = 1'b1;
    end else if (sq_req_i && sq_urgent_i) begin
      gnt_o[REQ_SQ] = 1'b1;
    end else if (port_req_i[0]) begin
      gnt_o[REQ_PORT0] = 1'b1;
    end else if (port_req_i[1]) begin
      gnt_o[REQ_PORT1] = 1'b1;
    end else if (sq_req_i) begin
      gnt_o[REQ_SQ] = 1'b1;
    end else if (dma_req_i && !dma_overlap_i) begin
      gnt_o[REQ_DMA] = 1'b1;
    end
  end

  // dma wait count, which runs on through the write cycle of a read-modify-write
  always_comb begin
    wait_d = wait_q;
    if (!dma_req_i || gnt_o[REQ_DMA]) begin
      wait_d = '0;
    end else begin
      wait_d = wait_q + WAIT_W'(1);
    end
  end

  assign lock_d = gnt_o[REQ_DMA] && dma_rmw_i;
  assign rmw_write_o = lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      lock_q <= 1'b0;
    end else begin
      wait_q <= wait_d;
      lock_q <= lock_d;
    end
  end

  `SMG_ASSERT_ONEHOT0(GntOneHot_A, gnt_o)
  `SMG_ASSERT(WaitBound_A, wait_q <= WAIT_W'(DMA_WAIT_MAX))
  `SMG_ASSERT(DueServed_A, dma_due |-> gnt_o[REQ_DMA])
  `SMG_ASSERT(LockOneCycle_A, lock_q |=> !lock_q)
  `SMG_ASSERT(
      GntHasReq_A,
      (gnt_o[REQ_PORT0] -> port_req_i[0]) && (gnt_o[REQ_PORT1] -> port_req_i[1]) && (gnt_o[REQ_SQ] -> sq_req_i) && (gnt_o[REQ_DMA] -> dma_req_i))
  `SMG_ASSERT_KNOWN(GntKnown_A, gnt_o)

endmodule
