`include "smg_formal.svh"

module smg_axi_master_props
  import smg_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         port_rst_ni,
    input unc_req_t     unc_req_i,
    input logic         unc_gnt_o,
    input unc_rsp_t     unc_rsp_o,
    input refill_req_t  refill_req_i,
    input logic         refill_gnt_o,
    input refill_beat_t refill_beat_o,
    input axi_req_t     axi_req_o,
    input axi_rsp_t     axi_rsp_i,
    // state read for the inductive step
    input logic         data_busy_q,
    input logic         data_write_q,
    input logic         refill_busy_q,
    input logic         refill_beat_seen_q,
    input logic         ar_valid_q,
    input logic         aw_valid_q,
    input logic         w_valid_q
);

  // The raw reset at the port is taken as the synchronized one. The two cycles between their
  // assertions are left to the core's reset tests.
`ifdef FORMAL
  always @* assume (port_rst_ni == rst_ni);
`endif

  localparam int unsigned BEAT_BYTES = AXI_DW / 8;

  // transfer state per ID, as the slave sees it
  typedef enum logic [1:0] {
    TXN_IDLE,
    TXN_ADDR,
    TXN_DATA
  } txn_e;

  // the smallest aligned block of 4 to 32 bytes that holds the access
  function automatic logic [2:0] block_size(word_t addr, logic [3:0] count);
    word_t last;
    logic [2:0] size;
    last = addr + word_t'({count, 2'b00}) - word_t'(1);
    size = 3'd5;
    for (int s = 4; s >= 2; s--) begin
      if ((addr >> s) == (last >> s)) size = 3'(s);
    end
    return size;
  endfunction

  `FV_RESET_START()

  // handshakes
  logic ar_hs, aw_hs, w_hs, r_hs, b_hs;
  assign ar_hs = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign aw_hs = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_hs  = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign r_hs  = axi_rsp_i.r_valid && axi_req_o.r_ready;
  assign b_hs  = axi_rsp_i.b_valid && axi_req_o.b_ready;

  // channel history
  logic ar_wait_q, aw_wait_q, w_wait_q, r_wait_q, b_wait_q;
  axi_ax_t ar_prev_q, aw_prev_q;
  axi_w_t w_prev_q;
  axi_r_t r_prev_q;
  axi_b_t b_prev_q;
  logic unc_wait_q, refill_wait_q;
  unc_req_t unc_prev_q;
  refill_req_t refill_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q     <= 1'b0;
      aw_wait_q     <= 1'b0;
      w_wait_q      <= 1'b0;
      r_wait_q      <= 1'b0;
      b_wait_q      <= 1'b0;
      unc_wait_q    <= 1'b0;
      refill_wait_q <= 1'b0;
      ar_prev_q     <= '0;
      aw_prev_q     <= '0;
      w_prev_q      <= '0;
      r_prev_q      <= '0;
      b_prev_q      <= '0;
      unc_prev_q    <= '0;
      refill_prev_q <= '0;
    end else begin
      ar_wait_q     <= axi_req_o.ar_valid && !axi_rsp_i.ar_ready;
      aw_wait_q     <= axi_req_o.aw_valid && !axi_rsp_i.aw_ready;
      w_wait_q      <= axi_req_o.w_valid && !axi_rsp_i.w_ready;
      r_wait_q      <= axi_rsp_i.r_valid && !axi_req_o.r_ready;
      b_wait_q      <= axi_rsp_i.b_valid && !axi_req_o.b_ready;
      unc_wait_q    <= unc_req_i.valid && !unc_gnt_o;
      refill_wait_q <= refill_req_i.valid && !refill_gnt_o;
      ar_prev_q     <= axi_req_o.ar;
      aw_prev_q     <= axi_req_o.aw;
      w_prev_q      <= axi_req_o.w;
      r_prev_q      <= axi_rsp_i.r;
      b_prev_q      <= axi_rsp_i.b;
      unc_prev_q    <= unc_req_i;
      refill_prev_q <= refill_req_i;
    end
  end

  logic ar_new, aw_new;
  assign ar_new = axi_req_o.ar_valid && !ar_wait_q;
  assign aw_new = axi_req_o.aw_valid && !aw_wait_q;

  // reference: one transfer per ID, and what the core was granted
  txn_e refill_txn_q, data_txn_q;
  logic txn_write_q, refill_second_q;
  logic w_sent_q;
  unc_req_t unc_q;
  word_t refill_addr_q;
  logic unc_rsp_due_q, beat_due_q, beat_last_due_q;
  logic rsp_err_q, beat_err_q;
  logic [AXI_DW-1:0] rdata_q;
  logic unc_open_q, refill_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_txn_q    <= TXN_IDLE;
      data_txn_q      <= TXN_IDLE;
      txn_write_q     <= 1'b0;
      refill_second_q <= 1'b0;
      w_sent_q        <= 1'b0;
      unc_q           <= '0;
      refill_addr_q   <= '0;
      unc_rsp_due_q   <= 1'b0;
      beat_due_q      <= 1'b0;
      beat_last_due_q <= 1'b0;
      rsp_err_q       <= 1'b0;
      beat_err_q      <= 1'b0;
      rdata_q         <= '0;
      unc_open_q      <= 1'b0;
      refill_open_q   <= 1'b0;
    end else begin
      unc_rsp_due_q <= 1'b0;
      beat_due_q    <= 1'b0;
      if (unc_gnt_o) begin
        unc_q      <= unc_req_i;
        unc_open_q <= 1'b1;
      end
      if (refill_gnt_o) begin
        refill_addr_q <= refill_req_i.addr;
        refill_open_q <= 1'b1;
      end

      if (ar_new && axi_req_o.ar.id == AXI_ID_REFILL) refill_txn_q <= TXN_ADDR;
      if (ar_new && axi_req_o.ar.id == AXI_ID_DATA || aw_new) begin
        data_txn_q  <= TXN_ADDR;
        txn_write_q <= aw_new;
      end
      if (ar_hs && axi_req_o.ar.id == AXI_ID_REFILL) refill_txn_q <= TXN_DATA;
      if (ar_hs && axi_req_o.ar.id == AXI_ID_DATA || aw_hs) data_txn_q <= TXN_DATA;
      if (aw_new) w_sent_q <= 1'b0;
      if (w_hs) w_sent_q <= 1'b1;

      if (r_hs && axi_rsp_i.r.id == AXI_ID_REFILL) begin
        refill_second_q <= !refill_second_q;
        if (refill_second_q) begin
          refill_txn_q  <= TXN_IDLE;
          refill_open_q <= 1'b0;
        end
        beat_due_q      <= 1'b1;
        beat_last_due_q <= refill_second_q;
        beat_err_q      <= axi_rsp_i.r.resp != AXI_RESP_OKAY;
        rdata_q         <= axi_rsp_i.r.data;
      end
      if (r_hs && axi_rsp_i.r.id == AXI_ID_DATA) begin
        data_txn_q    <= TXN_IDLE;
        unc_open_q    <= 1'b0;
        unc_rsp_due_q <= 1'b1;
        rsp_err_q     <= axi_rsp_i.r.resp != AXI_RESP_OKAY;
        rdata_q       <= axi_rsp_i.r.data;
      end
      if (b_hs) begin
        data_txn_q    <= TXN_IDLE;
        unc_open_q    <= 1'b0;
        unc_rsp_due_q <= 1'b1;
        rsp_err_q     <= axi_rsp_i.b.resp != AXI_RESP_OKAY;
      end
    end
  end

  // environment: the core holds its requests, the slave answers only what is outstanding
  `FV_ASSUME_NOW(UncHeld_M, !unc_wait_q || unc_req_i == unc_prev_q)
  `FV_ASSUME_NOW(RefillHeld_M, !refill_wait_q || refill_req_i == refill_prev_q)
  `FV_ASSUME_NOW(
      UncShape_M,
      !unc_req_i.valid || (unc_req_i.count inside {4'd1, 4'd2, 4'd4, 4'd8} && unc_req_i.addr[0] == 1'b0 && 6'(unc_req_i.addr[4:0]) + {unc_req_i.count, 2'b00} <= 6'(BEAT_BYTES)))
  `FV_ASSUME_NOW(RHeld_M, !r_wait_q || (axi_rsp_i.r_valid && axi_rsp_i.r == r_prev_q))
  `FV_ASSUME_NOW(BHeld_M, !b_wait_q || (axi_rsp_i.b_valid && axi_rsp_i.b == b_prev_q))
  `FV_ASSUME_NOW(
      ROnlyOutstanding_M,
      !axi_rsp_i.r_valid || (axi_rsp_i.r.id == AXI_ID_REFILL && refill_txn_q == TXN_DATA && axi_rsp_i.r.last == refill_second_q) || (axi_rsp_i.r.id == AXI_ID_DATA && data_txn_q == TXN_DATA && !txn_write_q && axi_rsp_i.r.last))
  `FV_ASSUME_NOW(
      BOnlyOutstanding_M,
      !axi_rsp_i.b_valid || (axi_rsp_i.b.id == AXI_ID_DATA && data_txn_q == TXN_DATA && txn_write_q && w_sent_q))

  // channel and transfer state against the model, which makes the proof inductive
  logic refill_on_ar, data_on_ar, unc_read_open, unc_write_open;
  assign refill_on_ar = ar_valid_q && axi_req_o.ar.id == AXI_ID_REFILL;
  assign data_on_ar = ar_valid_q && axi_req_o.ar.id == AXI_ID_DATA;
  assign unc_read_open = unc_open_q && !unc_q.write;
  assign unc_write_open = unc_open_q && unc_q.write;

  `FV_ASSERT(
      BusyMatches_P,
      data_busy_q == unc_open_q && refill_busy_q == refill_open_q && (!unc_open_q || data_write_q == unc_q.write))
  `FV_ASSERT(
      RefillPhase_P,
      (!refill_open_q || refill_beat_seen_q == refill_second_q) && (!refill_second_q || refill_txn_q == TXN_DATA) && (refill_open_q ? (refill_on_ar ? refill_txn_q == (ar_wait_q ? TXN_ADDR : TXN_IDLE) : refill_txn_q == TXN_DATA) : (refill_txn_q == TXN_IDLE && !refill_on_ar)))
  `FV_ASSERT(ReadPhase_P,
             !ar_valid_q || (refill_on_ar || data_on_ar) && (!data_on_ar || unc_read_open))
  `FV_ASSERT(
      DataPhase_P,
      (!unc_read_open || (data_on_ar ? (ar_wait_q ? data_txn_q == TXN_ADDR && !txn_write_q : data_txn_q == TXN_IDLE) : data_txn_q == TXN_DATA && !txn_write_q)) && (!unc_write_open || (aw_valid_q ? (aw_wait_q ? data_txn_q == TXN_ADDR && txn_write_q : data_txn_q == TXN_IDLE) : data_txn_q == TXN_DATA && txn_write_q)) && (unc_open_q || data_txn_q == TXN_IDLE) && (unc_write_open || !aw_valid_q && !w_valid_q) && (!unc_write_open || aw_valid_q && !aw_wait_q || w_valid_q == !w_sent_q) && (!(data_txn_q != TXN_IDLE && txn_write_q) || unc_write_open))
  `FV_ASSERT(
      Payload_P,
      (!refill_on_ar || (axi_req_o.ar.addr == {refill_addr_q[AXI_AW-1:5], 5'd0} && axi_req_o.ar.len == 8'd1 && axi_req_o.ar.burst == AXI_BURST_WRAP && axi_req_o.ar.size == 3'd5)) && (!data_on_ar || (axi_req_o.ar.addr == unc_q.addr && axi_req_o.ar.len == 8'd0 && axi_req_o.ar.burst == AXI_BURST_INCR && axi_req_o.ar.size == block_size(
      unc_q.addr, unc_q.count
      ))) && (!aw_valid_q || (axi_req_o.aw.addr == unc_q.addr && axi_req_o.aw.len == 8'd0 && axi_req_o.aw.burst == AXI_BURST_INCR && axi_req_o.aw.size == block_size(
      unc_q.addr, unc_q.count
      ))) && (!w_valid_q || (axi_req_o.w.data == unc_q.wdata && axi_req_o.w.strb == unc_q.strb && axi_req_o.w.last)))

  // valid held until ready, with a stable payload
  `FV_ASSERT(ArHeld_P, !ar_wait_q || (axi_req_o.ar_valid && axi_req_o.ar == ar_prev_q))
  `FV_ASSERT(AwHeld_P, !aw_wait_q || (axi_req_o.aw_valid && axi_req_o.aw == aw_prev_q))
  `FV_ASSERT(WHeld_P, !w_wait_q || (axi_req_o.w_valid && axi_req_o.w == w_prev_q))

  // one outstanding transfer per ID
  `FV_ASSERT(ArId_P, !axi_req_o.ar_valid || axi_req_o.ar.id inside {AXI_ID_REFILL, AXI_ID_DATA})
  `FV_ASSERT(AwId_P, !axi_req_o.aw_valid || axi_req_o.aw.id == AXI_ID_DATA)
  `FV_ASSERT(OneRefill_P, !(ar_new && axi_req_o.ar.id == AXI_ID_REFILL) || refill_txn_q == TXN_IDLE)
  `FV_ASSERT(
      OneData_P,
      !(ar_new && axi_req_o.ar.id == AXI_ID_DATA || aw_new) || (data_txn_q == TXN_IDLE && !(ar_new && axi_req_o.ar.id == AXI_ID_DATA && aw_new)))
  `FV_ASSERT(WWithAw_P,
             !axi_req_o.w_valid || aw_new || (data_txn_q != TXN_IDLE && txn_write_q && !w_sent_q))

  // address and data of each transfer
  `FV_ASSERT(
      DataReadAddr_P,
      !(ar_new && axi_req_o.ar.id == AXI_ID_DATA) || (unc_open_q && !unc_q.write && axi_req_o.ar.addr == unc_q.addr && axi_req_o.ar.len == 8'd0 && axi_req_o.ar.burst == AXI_BURST_INCR && axi_req_o.ar.size == block_size(
      unc_q.addr, unc_q.count)))
  `FV_ASSERT(
      RefillAddr_P,
      !(ar_new && axi_req_o.ar.id == AXI_ID_REFILL) || (refill_open_q && axi_req_o.ar.addr == {refill_addr_q[AXI_AW-1:5], 5'd0} && axi_req_o.ar.len == 8'd1 && axi_req_o.ar.burst == AXI_BURST_WRAP && axi_req_o.ar.size == 3'd5))
  `FV_ASSERT(
      WriteAddr_P,
      !aw_new || (unc_open_q && unc_q.write && axi_req_o.aw.addr == unc_q.addr && axi_req_o.aw.len == 8'd0 && axi_req_o.aw.burst == AXI_BURST_INCR && axi_req_o.aw.size == block_size(
      unc_q.addr, unc_q.count)))
  `FV_ASSERT(
      WriteData_P,
      !axi_req_o.w_valid || (unc_open_q && unc_q.write && axi_req_o.w.data == unc_q.wdata && axi_req_o.w.strb == unc_q.strb && axi_req_o.w.last))

  // every answer reaches the core once
  `FV_ASSERT(UncGrantWhenFree_P, !unc_gnt_o || !unc_open_q)
  `FV_ASSERT(RefillGrantWhenFree_P, !refill_gnt_o || !refill_open_q)
  `FV_ASSERT(
      UncAnswer_P,
      unc_rsp_o.valid == unc_rsp_due_q && (!unc_rsp_o.valid || (unc_rsp_o.err == rsp_err_q && (unc_q.write || unc_rsp_o.rdata == rdata_q))))
  `FV_ASSERT(
      RefillBeat_P,
      refill_beat_o.valid == beat_due_q && (!refill_beat_o.valid || (refill_beat_o.last == beat_last_due_q && refill_beat_o.err == beat_err_q && refill_beat_o.data == rdata_q)))

endmodule
