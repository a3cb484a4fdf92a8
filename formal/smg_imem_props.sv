`include "smg_formal.svh"

module smg_imem_props
  import smg_pkg::*;
#(
    parameter word_t TCM_BASE = smg_pkg::PTCM_BASE
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     fetch_req_i,
    input word_t    fetch_addr_i,
    input logic     fetch_gnt_o,
    input logic     fetch_rvalid_o,
    input logic     fetch_err_o,
    input tcm_req_t dma_req_i,
    input logic     dma_gnt_o,
    input tcm_rsp_t dma_rsp_o,
    input tcm_req_t dbg_req_i,
    input logic     dbg_gnt_o,
    input tcm_rsp_t dbg_rsp_o
);

  localparam int unsigned DMA_WAIT_MAX = 3;

  `FV_RESET_START()

  logic fetch_tcm, dma_partial, dbg_partial, fetch_tcm_gnt;
  assign fetch_tcm = fetch_req_i && fetch_addr_i[XLEN-1:16] == TCM_BASE[XLEN-1:16];
  assign dma_partial = dma_req_i.write && dma_req_i.strb != '1;
  assign dbg_partial = dbg_req_i.write && dbg_req_i.strb != '1;
  assign fetch_tcm_gnt = fetch_gnt_o && fetch_tcm;

  // reference: DMA wait, the write cycle of a read-modify-write, response times
  logic [2:0] dma_wait_q;
  logic hold_q, active_q;
  logic dma_rsp_q, dbg_rsp_q, fetch_rsp_q;
  logic [1:0] dbg_rsp_late_q;
  logic dma_wait_prev_q, dbg_wait_prev_q;
  tcm_req_t dma_prev_q, dbg_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_wait_q      <= '0;
      hold_q          <= 1'b0;
      active_q        <= 1'b0;
      dma_rsp_q       <= 1'b0;
      dbg_rsp_q       <= 1'b0;
      fetch_rsp_q     <= 1'b0;
      dbg_rsp_late_q  <= '0;
      dma_wait_prev_q <= 1'b0;
      dbg_wait_prev_q <= 1'b0;
      dma_prev_q      <= '0;
      dbg_prev_q      <= '0;
    end else begin
      if (dma_req_i.valid && !dma_gnt_o)
        dma_wait_q <= (dma_wait_q == 3'd7) ? dma_wait_q : dma_wait_q + 3'd1;
      else dma_wait_q <= '0;
      active_q        <= 1'b1;
      hold_q          <= (dma_gnt_o && dma_partial) || (dbg_gnt_o && dbg_partial);
      dma_rsp_q       <= dma_gnt_o && !dma_req_i.write;
      dbg_rsp_q       <= dbg_gnt_o && !dbg_partial;
      dbg_rsp_late_q  <= {dbg_rsp_late_q[0], dbg_gnt_o && dbg_partial};
      fetch_rsp_q     <= fetch_tcm_gnt;
      dma_wait_prev_q <= dma_req_i.valid && !dma_gnt_o;
      dbg_wait_prev_q <= dbg_req_i.valid && !dbg_gnt_o;
      dma_prev_q      <= dma_req_i;
      dbg_prev_q      <= dbg_req_i;
    end
  end

  // environment: DMA and debug hold their requests until granted
  `FV_ASSUME_NOW(DmaHeld_M, !dma_wait_prev_q || dma_req_i == dma_prev_q)
  `FV_ASSUME_NOW(DbgHeld_M, !dbg_wait_prev_q || dbg_req_i == dbg_prev_q)

  // the order of the specification, nothing in the first cycle after reset
  logic dma_due;
  logic [2:0] expected;  // fetch, debug, DMA
  assign dma_due = dma_req_i.valid && dma_wait_q >= 3'(DMA_WAIT_MAX);

  always_comb begin
    expected = '0;
    if (active_q && !hold_q) begin
      if (dma_due) expected = 3'b001;
      else if (fetch_tcm) expected = 3'b100;
      else if (dbg_req_i.valid && !(dbg_partial && dma_req_i.valid && dma_wait_q >= 3'd2))
        expected = 3'b010;
      else if (dma_req_i.valid) expected = 3'b001;
    end
  end

  `FV_ASSERT(OneGrant_P, 2'(fetch_tcm_gnt) + 2'(dbg_gnt_o) + 2'(dma_gnt_o) <= 2'd1)
  `FV_ASSERT(Priority_P, {fetch_tcm_gnt, dbg_gnt_o, dma_gnt_o} == expected)
  `FV_ASSERT(RmwHold_P, !hold_q || {fetch_tcm_gnt, dbg_gnt_o, dma_gnt_o} == '0)
`ifdef FORMAL
  `FV_ASSERT(DmaBound_P, dma_wait_q <= 3'(DMA_WAIT_MAX))
`else
  DmaBound_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dma_req_i.valid && !dma_gnt_o) [* DMA_WAIT_MAX] ##1 dma_req_i.valid |-> dma_gnt_o)
  else $error("property %m failed");
`endif

  // DMA reads answered a cycle after the grant, debug accesses a cycle later or two for a
  // read-modify-write
  `FV_ASSERT(DmaResponse_P, dma_rsp_o.valid == dma_rsp_q)
  `FV_ASSERT(DbgResponse_P, dbg_rsp_o.valid == (dbg_rsp_q || dbg_rsp_late_q[1]))
  `FV_ASSERT(FetchResponse_P, !fetch_rsp_q || (fetch_rvalid_o && !fetch_err_o))

endmodule
