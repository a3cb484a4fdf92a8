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
    input logic                  scrub_req_i,
    input logic                  scrub_repair_i,
    input logic                  scrub_expired_i,
    input logic                  sweep_req_i,
    input logic [REQUESTERS-1:0] gnt_o,
    input logic                  rmw_write_o,
    input logic                  repair_write_o,
    input logic                  lock_o
);

  `FV_RESET_START()

  // reference state
  logic [2:0] dma_wait_q;
  logic rmw_hold_q;
  logic repair_hold_q;
  logic locked;
  logic dma_due;
  logic scrub_ok;
  logic repair_grant;
  logic [REQUESTERS-1:0] requests;
  logic [REQUESTERS-1:0] expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_wait_q    <= '0;
      rmw_hold_q    <= 1'b0;
      repair_hold_q <= 1'b0;
    end else begin
      if (dma_req_i && !gnt_o[REQ_DMA] && dma_wait_q != 3'd7) dma_wait_q <= dma_wait_q + 3'd1;
      else if (!dma_req_i || gnt_o[REQ_DMA]) dma_wait_q <= '0;
      rmw_hold_q    <= gnt_o[REQ_DMA] && dma_rmw_i;
      repair_hold_q <= repair_grant;
    end
  end

  assign locked = rmw_hold_q || repair_hold_q;
  assign dma_due = dma_req_i && dma_wait_q >= 3'd3;
  assign repair_grant = gnt_o[REQ_SCRUB] && scrub_repair_i;

  // a repair may start only while DMA's wait and the two cycles of the lock stay within three
  assign scrub_ok = scrub_req_i && (!scrub_repair_i || !dma_req_i || dma_wait_q <= 3'd1);

  assign requests = {sweep_req_i, scrub_req_i, dma_req_i, sq_req_i, port_req_i};

  // the grant order of the specification
  always_comb begin
    expected = '0;
    if (locked) expected = '0;
    else if (dma_due) expected[REQ_DMA] = 1'b1;
    else if (sweep_req_i) expected[REQ_SWEEP] = 1'b1;
    else if (sq_req_i && sq_urgent_i) expected[REQ_SQ] = 1'b1;
    else if (scrub_ok && scrub_expired_i) expected[REQ_SCRUB] = 1'b1;
    else if (port_req_i[0]) expected[REQ_PORT0] = 1'b1;
    else if (port_req_i[1]) expected[REQ_PORT1] = 1'b1;
    else if (sq_req_i) expected[REQ_SQ] = 1'b1;
    else if (dma_req_i && !dma_overlap_i) expected[REQ_DMA] = 1'b1;
    else if (scrub_ok) expected[REQ_SCRUB] = 1'b1;
  end

  // exclusive grant
  `FV_ASSERT(OneGrant_P, (gnt_o & (gnt_o - 1'b1)) == '0)
  `FV_ASSERT(GrantRequested_P, (gnt_o & ~requests) == '0)

  // priority order, in and outside a sweep
  `FV_ASSERT(PriorityOrder_P, gnt_o == expected)
  `FV_ASSERT(SweepOnly_P,
             sweep_req_i -> (gnt_o == '0 || gnt_o[REQ_SWEEP] || (gnt_o[REQ_DMA] && dma_due)))
  `FV_ASSERT(SweepGranted_P, sweep_req_i && !locked && !dma_due -> gnt_o[REQ_SWEEP])

  // the lock output and the idle locked cycle
  `FV_ASSERT(LockOutput_P, lock_o == (rmw_write_o || repair_write_o))
  `FV_ASSERT(LockedIdle_P, lock_o -> gnt_o == '0)

  // DMA progress bound, the repair's wait condition and the two locks
`ifdef FORMAL
  `FV_ASSERT(DmaBound_P, dma_wait_q <= 3'd3)
  `FV_ASSERT(DmaDueGranted_P, dma_due -> gnt_o[REQ_DMA])
  `FV_ASSERT(RepairDmaWait_P, repair_grant && dma_req_i -> dma_wait_q <= 3'd1)
  `FV_ASSERT(RmwHold_P, rmw_hold_q -> (gnt_o == '0 && rmw_write_o))
  `FV_ASSERT(RmwOnlyAfterGrant_P, rmw_write_o -> rmw_hold_q)
  `FV_ASSERT(RepairHold_P, repair_hold_q -> (gnt_o == '0 && repair_write_o))
  `FV_ASSERT(RepairOnlyAfterGrant_P, repair_write_o -> repair_hold_q)
`else
  DmaBound_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dma_req_i && !gnt_o[REQ_DMA]) [* 3] ##1 dma_req_i |-> gnt_o[REQ_DMA])
  else $error("property %m failed");
  DmaDueGranted_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_due |-> gnt_o[REQ_DMA])
  else $error("property %m failed");
  RepairDmaWait_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dma_req_i && !gnt_o[REQ_DMA]) [* 2] ##1 dma_req_i |-> !(gnt_o[REQ_SCRUB] && scrub_repair_i))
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
  RepairHold_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_o[REQ_SCRUB] && scrub_repair_i |=> gnt_o == '0 && repair_write_o)
  else $error("property %m failed");
  RepairOnlyAfterGrant_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) repair_write_o |-> $past(
      gnt_o[REQ_SCRUB] && scrub_repair_i
  ))
  else $error("property %m failed");
`endif

endmodule
