`include "smg_formal.svh"

module smg_axi_master_props
  import smg_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      port_rst_ni,
    input unc_req_t                  unc_req_i,
    input logic                      unc_gnt_o,
    input unc_rsp_t                  unc_rsp_o,
    input refill_req_t               refill_req_i,
    input logic                      refill_gnt_o,
    input refill_beat_t              refill_beat_o,
    input axi_req_t                  axi_req_o,
    input axi_rsp_t                  axi_rsp_i,
    // state read for the inductive step
    input logic                      data_busy_q,
    input logic                      refill_busy_q,
    input logic                      open_data_q,
    input logic                      open_write_q,
    input logic                      open_refill_q,
    input logic                      refill_second_q,
    input logic                      ar_valid_q,
    input logic                      aw_valid_q,
    input logic                      w_valid_q,
    input logic                      data_slot_q,
    input logic                      refill_slot_q,
    input axi_ax_t                   data_slot_ax_q,
    input axi_ax_t                   refill_slot_ax_q,
    input logic                      in_unc_q,
    input logic                      in_unc_err_q,
    input logic                      in_beat_q,
    input logic                      in_beat_last_q,
    input logic                      in_beat_err_q,
    input logic         [AXI_DW-1:0] in_data_q
);

  localparam int unsigned BEAT_BYTES = AXI_DW / 8;
  // From the R or B handshake to the response at the core. The ID is free again from the
  // cycle after the capture holds the response (due stage 0), so the answer at the last stage
  // is checked only against what the due stages carry.
  localparam int unsigned RSP_DELAY = 2;

  // transfer state per ID, as the slave sees it, and the answer on its way to the core
  typedef enum logic [1:0] {
    TXN_IDLE,
    TXN_ADDR,
    TXN_DATA,
    TXN_RSP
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

  function automatic logic at_most_one(logic [RSP_DELAY-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  `FV_RESET_START()

  // The port reset falls with the core reset or before it, and rises only at the edge after the
  // core leaves reset. Every check waits for both, and the model restarts with the port.
  logic rst_prev_q = 1'b0, rst_prev2_q = 1'b0, port_prev_q = 1'b0;
  always @(posedge clk_i) begin
    rst_prev_q  <= rst_ni;
    rst_prev2_q <= rst_prev_q;
    port_prev_q <= port_rst_ni;
  end

  `FV_ASSUME_NOW(PortInReset_M, rst_ni || !port_rst_ni, 1'b1)
  `FV_ASSUME_NOW(PortRelease_M, !port_rst_ni || port_prev_q || (rst_prev_q && !rst_prev2_q), 1'b1)

  logic fv_rst_n;
  assign fv_rst_n = rst_ni && port_rst_ni;

  // the core has been out of reset for a cycle
  logic core_up_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) core_up_q <= 1'b0;
    else core_up_q <= 1'b1;
  end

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

  always_ff @(posedge clk_i or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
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

  // reference: one transfer per ID, what the core was granted, and the answers due
  txn_e refill_txn_q, data_txn_q;
  logic txn_write_q, second_beat_q;
  logic w_sent_q;
  unc_req_t unc_q;
  word_t refill_addr_q;
  logic unc_open_q, refill_open_q;
  logic [RSP_DELAY-1:0] due_unc_q, due_unc_err_q, due_unc_write_q;
  logic [RSP_DELAY-1:0] due_beat_q, due_last_q, due_beat_err_q;
  logic [RSP_DELAY-1:0][AXI_DW-1:0] due_data_q;
  logic unc_captured, refill_captured, unc_delivered, refill_delivered;

  assign unc_captured = due_unc_q[0];
  assign refill_captured = due_beat_q[0] && due_last_q[0];
  assign unc_delivered = due_unc_q[RSP_DELAY-1];
  assign refill_delivered = due_beat_q[RSP_DELAY-1] && due_last_q[RSP_DELAY-1];

  always_ff @(posedge clk_i or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
      refill_txn_q    <= TXN_IDLE;
      data_txn_q      <= TXN_IDLE;
      txn_write_q     <= 1'b0;
      second_beat_q   <= 1'b0;
      w_sent_q        <= 1'b0;
      unc_q           <= '0;
      refill_addr_q   <= '0;
      unc_open_q      <= 1'b0;
      refill_open_q   <= 1'b0;
      due_unc_q       <= '0;
      due_unc_err_q   <= '0;
      due_unc_write_q <= '0;
      due_beat_q      <= '0;
      due_last_q      <= '0;
      due_beat_err_q  <= '0;
      due_data_q      <= '0;
    end else begin
      for (int s = RSP_DELAY - 1; s > 0; s--) begin
        due_unc_q[s]       <= due_unc_q[s-1];
        due_unc_err_q[s]   <= due_unc_err_q[s-1];
        due_unc_write_q[s] <= due_unc_write_q[s-1];
        due_beat_q[s]      <= due_beat_q[s-1];
        due_last_q[s]      <= due_last_q[s-1];
        due_beat_err_q[s]  <= due_beat_err_q[s-1];
        due_data_q[s]      <= due_data_q[s-1];
      end
      due_unc_q[0]  <= 1'b0;
      due_beat_q[0] <= 1'b0;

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
        second_beat_q <= !second_beat_q;
        if (second_beat_q) refill_txn_q <= TXN_RSP;
        due_beat_q[0]     <= 1'b1;
        due_last_q[0]     <= second_beat_q;
        due_beat_err_q[0] <= axi_rsp_i.r.resp != AXI_RESP_OKAY;
        due_data_q[0]     <= axi_rsp_i.r.data;
      end
      if (r_hs && axi_rsp_i.r.id == AXI_ID_DATA) begin
        data_txn_q         <= TXN_RSP;
        due_unc_q[0]       <= 1'b1;
        due_unc_err_q[0]   <= axi_rsp_i.r.resp != AXI_RESP_OKAY;
        due_unc_write_q[0] <= 1'b0;
        due_data_q[0]      <= axi_rsp_i.r.data;
      end
      if (b_hs) begin
        data_txn_q         <= TXN_RSP;
        due_unc_q[0]       <= 1'b1;
        due_unc_err_q[0]   <= axi_rsp_i.b.resp != AXI_RESP_OKAY;
        due_unc_write_q[0] <= 1'b1;
      end

      if (unc_captured) begin
        data_txn_q <= TXN_IDLE;
        unc_open_q <= 1'b0;
      end
      if (refill_captured) begin
        refill_txn_q  <= TXN_IDLE;
        refill_open_q <= 1'b0;
      end
    end
  end

  // environment: the core holds its requests, the slave answers only what is outstanding
  `FV_ASSUME_NOW(UncHeld_M, !unc_wait_q || unc_req_i == unc_prev_q, fv_rst_n)
  `FV_ASSUME_NOW(RefillHeld_M, !refill_wait_q || refill_req_i == refill_prev_q, fv_rst_n)
  `FV_ASSUME_NOW(
      UncShape_M,
      !unc_req_i.valid || (unc_req_i.count inside {4'd1, 4'd2, 4'd4, 4'd8} && unc_req_i.addr[0] == 1'b0 && 6'(unc_req_i.addr[4:0]) + {unc_req_i.count, 2'b00} <= 6'(BEAT_BYTES)),
      fv_rst_n)
  `FV_ASSUME_NOW(RHeld_M, !r_wait_q || (axi_rsp_i.r_valid && axi_rsp_i.r == r_prev_q), fv_rst_n)
  `FV_ASSUME_NOW(BHeld_M, !b_wait_q || (axi_rsp_i.b_valid && axi_rsp_i.b == b_prev_q), fv_rst_n)
  `FV_ASSUME_NOW(
      ROnlyOutstanding_M,
      !axi_rsp_i.r_valid || (axi_rsp_i.r.id == AXI_ID_REFILL && refill_txn_q == TXN_DATA && axi_rsp_i.r.last == second_beat_q) || (axi_rsp_i.r.id == AXI_ID_DATA && data_txn_q == TXN_DATA && !txn_write_q && axi_rsp_i.r.last),
      fv_rst_n)
  `FV_ASSUME_NOW(
      BOnlyOutstanding_M,
      !axi_rsp_i.b_valid || (axi_rsp_i.b.id == AXI_ID_DATA && data_txn_q == TXN_DATA && txn_write_q && w_sent_q),
      fv_rst_n)

  // the transfers that the model expects
  axi_ax_t data_ar, data_aw, refill_ar;
  always_comb begin
    data_ar         = '0;
    data_ar.id      = AXI_ID_DATA;
    data_ar.addr    = unc_q.addr;
    data_ar.size    = block_size(unc_q.addr, unc_q.count);
    data_ar.burst   = AXI_BURST_INCR;
    data_aw         = data_ar;
    refill_ar       = '0;
    refill_ar.id    = AXI_ID_REFILL;
    refill_ar.addr  = {refill_addr_q[AXI_AW-1:5], 5'd0};
    refill_ar.len   = 8'd1;
    refill_ar.size  = 3'd5;
    refill_ar.burst = AXI_BURST_WRAP;
    refill_ar.prot  = 3'b100;
  end

  // channel and transfer state against the model, which makes the proof inductive
  logic refill_on_ar, data_on_ar, unc_read_open, unc_write_open, data_waiting, refill_waiting;
  assign refill_on_ar = ar_valid_q && axi_req_o.ar.id == AXI_ID_REFILL;
  assign data_on_ar = ar_valid_q && axi_req_o.ar.id == AXI_ID_DATA;
  assign unc_read_open = unc_open_q && !unc_q.write;
  assign unc_write_open = unc_open_q && unc_q.write;
  assign data_waiting = unc_read_open && data_txn_q == TXN_IDLE;
  assign refill_waiting = refill_open_q && refill_txn_q == TXN_IDLE;

  `FV_ASSERT(
      BusyMatches_P,
      data_busy_q == unc_open_q && refill_busy_q == refill_open_q && open_data_q == (unc_open_q && data_txn_q != TXN_RSP) && (!open_data_q || open_write_q == unc_q.write) && open_refill_q == (refill_open_q && refill_txn_q != TXN_RSP),
      clk_i, fv_rst_n)
  `FV_ASSERT(
      RefillPhase_P,
      (!open_refill_q || refill_second_q == second_beat_q) && (!second_beat_q || refill_txn_q == TXN_DATA) && (!(refill_slot_q && refill_on_ar)) && (refill_open_q ? (refill_slot_q ? refill_txn_q == TXN_IDLE : refill_on_ar ? refill_txn_q == (ar_wait_q ? TXN_ADDR : TXN_IDLE) : refill_txn_q inside {TXN_DATA, TXN_RSP}) : (refill_txn_q == TXN_IDLE && !refill_on_ar && !refill_slot_q)),
      clk_i, fv_rst_n)
  `FV_ASSERT(
      ReadPhase_P,
      (!ar_valid_q || refill_on_ar || data_on_ar) && (!data_on_ar || unc_read_open) && (!data_slot_q || unc_read_open && !data_on_ar),
      clk_i, fv_rst_n)
  `FV_ASSERT(
      DataPhase_P,
      (!unc_read_open || (data_slot_q ? data_txn_q == TXN_IDLE : data_on_ar ? (ar_wait_q ? data_txn_q == TXN_ADDR && !txn_write_q : data_txn_q == TXN_IDLE) : data_txn_q inside {TXN_DATA, TXN_RSP} && !txn_write_q)) && (!unc_write_open || (aw_valid_q ? (aw_wait_q ? data_txn_q == TXN_ADDR && txn_write_q : data_txn_q == TXN_IDLE) : data_txn_q inside {TXN_DATA, TXN_RSP} && txn_write_q)) && (unc_open_q || data_txn_q == TXN_IDLE) && (unc_write_open || !aw_valid_q && !w_valid_q) && (!unc_write_open || aw_valid_q && !aw_wait_q || w_valid_q == !w_sent_q) && (!(data_txn_q != TXN_IDLE && txn_write_q) || unc_write_open) && (!(data_txn_q == TXN_RSP && txn_write_q) || w_sent_q),
      clk_i, fv_rst_n)
  `FV_ASSERT(
      Payload_P,
      (!refill_on_ar || axi_req_o.ar == refill_ar) && (!data_on_ar || axi_req_o.ar == data_ar) && (!refill_slot_q || refill_slot_ax_q == refill_ar) && (!data_slot_q || data_slot_ax_q == data_ar) && (!aw_valid_q || axi_req_o.aw == data_aw) && (!w_valid_q || (axi_req_o.w.data == unc_q.wdata && axi_req_o.w.strb == unc_q.strb && axi_req_o.w.last)),
      clk_i, fv_rst_n)
  `FV_ASSERT(
      ResponsePipe_P,
      in_unc_q == due_unc_q[0] && (!in_unc_q || in_unc_err_q == due_unc_err_q[0]) && in_beat_q == due_beat_q[0] && (!in_beat_q || (in_beat_last_q == due_last_q[0] && in_beat_err_q == due_beat_err_q[0])) && (!(in_beat_q || in_unc_q && !due_unc_write_q[0]) || in_data_q == due_data_q[0]),
      clk_i, fv_rst_n)

  // the answers due agree with the transfer state
  logic [RSP_DELAY-1:0] due_first, due_second;
  assign due_first  = due_beat_q & ~due_last_q;
  assign due_second = due_beat_q & due_last_q;

  `FV_ASSERT(
      DueMatches_P, at_most_one(due_unc_q
      ) && unc_captured == (data_txn_q == TXN_RSP) && (!unc_captured || (unc_open_q && due_unc_write_q[0] == unc_q.write && due_unc_write_q[0] == txn_write_q)) && at_most_one(
      due_first) && at_most_one(due_second
      ) && refill_captured == (refill_txn_q == TXN_RSP) && (!(|due_first) || refill_open_q) && (!refill_captured || refill_open_q) && (!(|due_first) || ((|due_second) ? due_first > due_second : refill_txn_q == TXN_DATA && second_beat_q)),
      clk_i, fv_rst_n)

  // an answer past the capture belongs to an ID that is already free
  `FV_ASSERT(
      DueReleased_P,
      (!(|due_unc_q[RSP_DELAY-1:1]) || (!unc_open_q && data_txn_q == TXN_IDLE)) && (!(|due_second[RSP_DELAY-1:1]) || (!refill_open_q && refill_txn_q == TXN_IDLE && !second_beat_q)),
      clk_i, fv_rst_n)

  // valid held until ready, with a stable payload
  `FV_ASSERT(ArHeld_P, !ar_wait_q || (axi_req_o.ar_valid && axi_req_o.ar == ar_prev_q), clk_i,
             fv_rst_n)
  `FV_ASSERT(AwHeld_P, !aw_wait_q || (axi_req_o.aw_valid && axi_req_o.aw == aw_prev_q), clk_i,
             fv_rst_n)
  `FV_ASSERT(WHeld_P, !w_wait_q || (axi_req_o.w_valid && axi_req_o.w == w_prev_q), clk_i, fv_rst_n)

  // one outstanding transfer per ID
  `FV_ASSERT(ArId_P, !axi_req_o.ar_valid || axi_req_o.ar.id inside {AXI_ID_REFILL, AXI_ID_DATA},
             clk_i, fv_rst_n)
  `FV_ASSERT(AwId_P, !axi_req_o.aw_valid || axi_req_o.aw.id == AXI_ID_DATA, clk_i, fv_rst_n)
  `FV_ASSERT(OneRefill_P, !(ar_new && axi_req_o.ar.id == AXI_ID_REFILL) || refill_txn_q == TXN_IDLE,
             clk_i, fv_rst_n)
  `FV_ASSERT(
      OneData_P,
      !(ar_new && axi_req_o.ar.id == AXI_ID_DATA || aw_new) || (data_txn_q == TXN_IDLE && !(ar_new && axi_req_o.ar.id == AXI_ID_DATA && aw_new)),
      clk_i, fv_rst_n)
  `FV_ASSERT(WWithAw_P,
             !axi_req_o.w_valid || aw_new || (data_txn_q != TXN_IDLE && txn_write_q && !w_sent_q),
             clk_i, fv_rst_n)

  // address and data of each transfer
  `FV_ASSERT(
      DataReadAddr_P,
      !(ar_new && axi_req_o.ar.id == AXI_ID_DATA) || (unc_read_open && axi_req_o.ar == data_ar),
      clk_i, fv_rst_n)
  `FV_ASSERT(
      RefillAddr_P,
      !(ar_new && axi_req_o.ar.id == AXI_ID_REFILL) || (refill_open_q && axi_req_o.ar == refill_ar),
      clk_i, fv_rst_n)
  `FV_ASSERT(WriteAddr_P, !aw_new || (unc_write_open && axi_req_o.aw == data_aw), clk_i, fv_rst_n)
  `FV_ASSERT(
      WriteData_P,
      !axi_req_o.w_valid || (unc_write_open && axi_req_o.w.data == unc_q.wdata && axi_req_o.w.strb == unc_q.strb && axi_req_o.w.last),
      clk_i, fv_rst_n)

  // a read waits for the channel only behind another read, and a data read goes first
  `FV_ASSERT(ArWhileWaiting_P, !(data_waiting || refill_waiting) || axi_req_o.ar_valid, clk_i,
             fv_rst_n)
  `FV_ASSERT(ArDataFirst_P, !(ar_new && axi_req_o.ar.id == AXI_ID_REFILL) || !data_waiting, clk_i,
             fv_rst_n)

  // granted whenever the ID is free, from the second cycle out of reset
  `FV_ASSERT(UncGrantWhenFree_P, !unc_gnt_o || !unc_open_q, clk_i, fv_rst_n)
  `FV_ASSERT(RefillGrantWhenFree_P, !refill_gnt_o || !refill_open_q, clk_i, fv_rst_n)
  `FV_ASSERT(UncGranted_P, !(unc_req_i.valid && !unc_open_q && core_up_q) || unc_gnt_o, clk_i,
             fv_rst_n)
  `FV_ASSERT(RefillGranted_P, !(refill_req_i.valid && !refill_open_q && core_up_q) || refill_gnt_o,
             clk_i, fv_rst_n)

  // every answer reaches the core once, in the second cycle after its handshake
  `FV_ASSERT(
      UncAnswer_P,
      unc_rsp_o.valid == unc_delivered && (!unc_rsp_o.valid || (unc_rsp_o.err == due_unc_err_q[RSP_DELAY-1] && (due_unc_write_q[RSP_DELAY-1] || unc_rsp_o.rdata == due_data_q[RSP_DELAY-1]))),
      clk_i, fv_rst_n)
  `FV_ASSERT(
      RefillBeat_P,
      refill_beat_o.valid == due_beat_q[RSP_DELAY-1] && (!refill_beat_o.valid || (refill_beat_o.last == due_last_q[RSP_DELAY-1] && refill_beat_o.err == due_beat_err_q[RSP_DELAY-1] && refill_beat_o.data == due_data_q[RSP_DELAY-1])),
      clk_i, fv_rst_n)

endmodule
