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
    input  logic                  scrub_req_i,
    input  logic                  scrub_repair_i,
    input  logic                  scrub_expired_i,
    input  logic                  sweep_req_i,
    output logic [REQUESTERS-1:0] gnt_o,
    output logic                  rmw_write_o,
    output logic                  repair_write_o,
    output logic                  lock_o
);

  // one bit more than the count needs, so that the bound check can fail
  localparam int unsigned WAIT_W = $clog2(DMA_WAIT_MAX + 1) + 1;

  // a repair holds the half-bank for its grant and one locked cycle, so DMA must be able to
  // wait two more cycles after it
  localparam int unsigned REPAIR_WAIT_MAX = DMA_WAIT_MAX - 2;

  logic [WAIT_W-1:0] wait_d, wait_q;
  logic rmw_lock_d, rmw_lock_q;
  logic repair_lock_d, repair_lock_q;
  logic dma_due, scrub_ok;

  // priority
  assign dma_due = dma_req_i && (wait_q == WAIT_W'(DMA_WAIT_MAX));
  assign scrub_ok = scrub_req_i &&
      (!scrub_repair_i || !dma_req_i || wait_q <= WAIT_W'(REPAIR_WAIT_MAX));
  assign lock_o = rmw_lock_q || repair_lock_q;

  always_comb begin
    gnt_o = '0;
    if (lock_o) begin
      gnt_o = '0;
    end else if (dma_due) begin
      gnt_o[REQ_DMA] = 1'b1;
    end else if (sweep_req_i) begin
      gnt_o[REQ_SWEEP] = 1'b1;
    end else if (sq_req_i && sq_urgent_i) begin
      gnt_o[REQ_SQ] = 1'b1;
    end else if (scrub_ok && scrub_expired_i) begin
      gnt_o[REQ_SCRUB] = 1'b1;
    end else if (port_req_i[0]) begin
      gnt_o[REQ_PORT0] = 1'b1;
    end else if (port_req_i[1]) begin
      gnt_o[REQ_PORT1] = 1'b1;
    end else if (sq_req_i) begin
      gnt_o[REQ_SQ] = 1'b1;
    end else if (dma_req_i && !dma_overlap_i) begin
      gnt_o[REQ_DMA] = 1'b1;
    end else if (scrub_ok) begin
      gnt_o[REQ_SCRUB] = 1'b1;
    end
  end

  // dma wait count, which runs on through the locked cycles
  always_comb begin
    wait_d = wait_q;
    if (!dma_req_i || gnt_o[REQ_DMA]) begin
      wait_d = '0;
    end else begin
      wait_d = wait_q + WAIT_W'(1);
    end
  end

  assign rmw_lock_d = gnt_o[REQ_DMA] && dma_rmw_i;
  assign repair_lock_d = gnt_o[REQ_SCRUB] && scrub_repair_i;
  assign rmw_write_o = rmw_lock_q;
  assign repair_write_o = repair_lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q        <= '0;
      rmw_lock_q    <= 1'b0;
      repair_lock_q <= 1'b0;
    end else begin
      wait_q        <= wait_d;
      rmw_lock_q    <= rmw_lock_d;
      repair_lock_q <= repair_lock_d;
    end
  end

  `SMG_ASSERT_ONEHOT0(GntOneHot_A, gnt_o)
  `SMG_ASSERT(WaitBound_A, wait_q <= WAIT_W'(DMA_WAIT_MAX))
  `SMG_ASSERT(DueServed_A, dma_due |-> gnt_o[REQ_DMA])
  `SMG_ASSERT(LockOneCycle_A, lock_o |=> !lock_o)
  `SMG_ASSERT(OneLock_A, !(rmw_lock_q && repair_lock_q))
  `SMG_ASSERT(LockedGrantsNone_A, lock_o |-> gnt_o == '0)
  `SMG_ASSERT(
      RepairWaitOk_A,
      gnt_o[REQ_SCRUB] && scrub_repair_i |-> !dma_req_i || wait_q <= WAIT_W'(REPAIR_WAIT_MAX))
  `SMG_ASSERT(
      SweepExcludes_A,
      sweep_req_i |-> (gnt_o & ~(REQUESTERS'(1) << REQ_SWEEP)) == '0 || (gnt_o[REQ_DMA] && dma_due))
  `SMG_ASSERT(SweepWaitsForLock_A, sweep_req_i && !lock_o && !dma_due |-> gnt_o[REQ_SWEEP])
  `SMG_ASSERT(
      GntHasReq_A,
      (gnt_o[REQ_PORT0] -> port_req_i[0]) && (gnt_o[REQ_PORT1] -> port_req_i[1]) && (gnt_o[REQ_SQ] -> sq_req_i) && (gnt_o[REQ_DMA] -> dma_req_i) && (gnt_o[REQ_SCRUB] -> scrub_req_i) && (gnt_o[REQ_SWEEP] -> sweep_req_i))
  `SMG_ASSERT_KNOWN(GntKnown_A, gnt_o)

endmodule
