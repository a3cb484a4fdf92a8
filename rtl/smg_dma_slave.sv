`include "smg_assert.svh"

module smg_dma_slave
  import smg_pkg::*;
  import smg_mem_pkg::*;
#(
    parameter word_t DMEM_ADDR = smg_pkg::DMEM_BASE,
    parameter word_t PTCM_ADDR = smg_pkg::PTCM_BASE,
    parameter int unsigned DMEM_ROWS = smg_pkg::HB_ROWS,
    parameter int unsigned TCM_ROWS = smg_pkg::PTCM_ROWS
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     port_rst_ni,
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o,
    output dma_req_t dma_req_o,
    input  logic     dma_gnt_i,
    input  dma_rsp_t dma_rsp_i,
    input  logic     dma_wr_err_i,
    output tcm_req_t tcm_req_o,
    input  logic     tcm_gnt_i,
    input  tcm_rsp_t tcm_rsp_i
);

  localparam int unsigned TXN_W = $clog2(DMA_OUTSTANDING + 1);

  // A read beat holds its R buffer entry from the cycle after it is taken until two cycles after
  // its R handshake: the port register, the registered grant and the SRAM read, the output
  // register, the register that records the handshake and the returned entry. The buffer covers
  // that loop, so reads stream at one beat a cycle while R_READY stays high.
  localparam int unsigned DMEM_READ_LATENCY = 2;
  localparam int unsigned R_DEPTH = 4 + DMEM_READ_LATENCY;
  localparam int unsigned R_CW = $clog2(R_DEPTH + 1);
  localparam int unsigned WQ_DEPTH = 2;

  typedef enum logic [1:0] {
    TGT_DMEM,
    TGT_TCM,
    TGT_NONE
  } target_e;

  // one burst being cut into beats
  typedef struct packed {
    logic               valid;
    logic [AXI_IDW-1:0] id;
    word_t              addr;
    logic [7:0]         left;
    logic [2:0]         size;
    axi_burst_e         burst;
    logic [7:0]         len;
    target_e            target;
  } burst_t;

  // one beat on its way to memory
  typedef struct packed {
    logic               valid;
    logic               write;
    target_e            target;
    word_t              addr;
    logic [AXI_IDW-1:0] id;
    logic               last;
    bmask_t             strb;
    row_data_t          data;
    row_chk_t           check;
  } beat_t;

  typedef struct packed {
    logic [AXI_IDW-1:0] id;
    logic               last;
    logic               err;
  } rd_tag_t;

  // fifo levels that only the checks read
  logic [$clog2(DMA_OUTSTANDING+1)-1:0] aw_level, ar_level;
  logic [$clog2(DMA_OUTSTANDING)-1:0] b_level;
  logic [R_CW-1:0] tcm_level;
  logic [$clog2(R_DEPTH)-1:0] r_level;

  function automatic target_e target_of(word_t addr);
    if ((addr & ~(DMEM_SIZE - 1)) == DMEM_ADDR && dmem_row_present(addr, DMEM_ROWS))
      return TGT_DMEM;
    if ((addr & ~(PTCM_SIZE - 1)) == PTCM_ADDR && ptcm_row_present(addr, TCM_ROWS)) return TGT_TCM;
    return TGT_NONE;
  endfunction

  // a queued burst carries its target, found as it enters the queue
  typedef struct packed {
    axi_ax_t ax;
    target_e target;
  } ax_entry_t;

  // an INCR burst whose last byte lies in another target answers DECERR whole
  function automatic ax_entry_t ax_entry(axi_ax_t ax);
    ax_entry_t entry;
    word_t     step;
    word_t     last;
    step = word_t'(1) << ax.size;
    last = (ax.addr & ~(step - word_t'(1))) + (word_t'(ax.len) << ax.size) + step - word_t'(1);
    entry.ax = ax;
    entry.target = target_of(ax.addr);
    if (ax.burst == AXI_BURST_INCR && target_of(last) != entry.target) entry.target = TGT_NONE;
    return entry;
  endfunction

  // the protection bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic burst_t burst_start(ax_entry_t entry);
    burst_t b;
    b.valid  = 1'b1;
    b.id     = entry.ax.id;
    b.addr   = entry.ax.addr;
    b.left   = entry.ax.len;
    b.size   = entry.ax.size;
    b.burst  = entry.ax.burst;
    b.len    = entry.ax.len;
    b.target = entry.target;
    return b;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic word_t next_addr(word_t addr, logic [2:0] size, axi_burst_e burst,
                                      logic [7:0] len);
    word_t step, wrap_mask, aligned;
    step      = word_t'(1) << size;
    aligned   = addr & ~(step - word_t'(1));
    wrap_mask = ((word_t'(len) + word_t'(1)) << size) - word_t'(1);
    case (burst)
      AXI_BURST_FIXED: return addr;
      AXI_BURST_WRAP:  return (addr & ~wrap_mask) | ((addr + step) & wrap_mask);
      default:         return aligned + step;
    endcase
  endfunction

  // port slices

  // Every AW, AR and W input enters a register slice first, so an address reaches the burst
  // logic and its target check from a flop. The address slices never back up, because the slice and the
  // queue behind it together hold no more than the open transactions.
  logic aw_hs, ar_hs, b_hs, r_hs, r_done;
  logic aw_accept, ar_accept;
  logic aw_sliced, ar_sliced, w_sliced, w_take;
  logic [1:0] aw_held, ar_held;
  // the W slice level is read only by the checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] w_held;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_ax_t aw_slice, ar_slice;
  // the W last flag is read only by the checks
  /* verilator lint_off UNUSEDSIGNAL */
  axi_w_t w_slice;
  /* verilator lint_on UNUSEDSIGNAL */
  burst_t wb_q, rb_q;
  logic wb_load, rb_load;
  beat_t wq_head, w_beat;
  logic wq_push, wq_pop, wq_empty;
  logic [$clog2(WQ_DEPTH+1)-1:0] wq_count;

  // Every register that takes an AXI input or drives a handshake is cleared by port_rst_ni: the
  // slices, the transaction counts and turn, the R and B buffers and their output registers. That
  // reset falls with ARESETn between clock edges and rises an edge after the core reset, so the
  // handshakes leave flops and are low from its assertion. A core register that takes one of
  // these can capture a changing value before the core reset clears it, so the memory requests
  // leave only registers two core stages further on. The address and write queues, the write
  // burst and the read reservation count are the first stage, and the port register the second.

  smg_skid_buf #(
      .T(axi_ax_t)
  ) u_aw_slice (
      .clk_i   (clk_i),
      .rst_ni  (port_rst_ni),
      .accept_i(aw_accept),
      .valid_i (axi_req_i.aw_valid),
      .ready_o (axi_rsp_o.aw_ready),
      .data_i  (axi_req_i.aw),
      .valid_o (aw_sliced),
      .ready_i (1'b1),
      .data_o  (aw_slice),
      .count_o (aw_held)
  );

  smg_skid_buf #(
      .T(axi_ax_t)
  ) u_ar_slice (
      .clk_i   (clk_i),
      .rst_ni  (port_rst_ni),
      .accept_i(ar_accept),
      .valid_i (axi_req_i.ar_valid),
      .ready_o (axi_rsp_o.ar_ready),
      .data_i  (axi_req_i.ar),
      .valid_o (ar_sliced),
      .ready_i (1'b1),
      .data_o  (ar_slice),
      .count_o (ar_held)
  );

  smg_skid_buf #(
      .T(axi_w_t)
  ) u_w_slice (
      .clk_i   (clk_i),
      .rst_ni  (port_rst_ni),
      .accept_i(1'b1),
      .valid_i (axi_req_i.w_valid),
      .ready_o (axi_rsp_o.w_ready),
      .data_i  (axi_req_i.w),
      .valid_o (w_sliced),
      .ready_i (w_take),
      .data_o  (w_slice),
      .count_o (w_held)
  );

  assign aw_hs = axi_req_i.aw_valid && axi_rsp_o.aw_ready;
  assign ar_hs = axi_req_i.ar_valid && axi_rsp_o.ar_ready;

  // outstanding transactions

  // A transaction counts from its address handshake, in the slice and then in the counters
  // below, until its B handshake or last R handshake. Reads and writes share the limit. The last
  // free slot goes to one address channel only, to the one whose turn it is unless only the
  // other has been waiting, and the turn passes on each time the last slot is taken. The ready
  // flops take the decision for the next cycle, so it is made on the next cycle's count.
  logic [TXN_W-1:0] wr_txn_q, rd_txn_q, txn_open, txn_next;
  logic last_slot, last_slot_q, read_turn, read_turn_next, read_turn_q;
  logic aw_wait, ar_wait, give_read;

  assign txn_open = wr_txn_q + rd_txn_q + TXN_W'(aw_held) + TXN_W'(ar_held);
  assign txn_next = txn_open + TXN_W'(aw_hs) + TXN_W'(ar_hs) - TXN_W'(b_hs) - TXN_W'(r_done);
  assign last_slot = txn_open == TXN_W'(DMA_OUTSTANDING - 1);

  // The turn register sees the address handshakes a cycle late, as the slice outputs, to keep
  // the AW and AR inputs off every flop but the slices. An address slice never backs up, so its
  // output valid is exactly the handshake of the cycle before.
  assign read_turn = (last_slot_q && (aw_sliced || ar_sliced)) ? aw_sliced : read_turn_q;
  assign read_turn_next = (last_slot && (aw_hs || ar_hs)) ? aw_hs : read_turn;

  assign aw_wait = axi_req_i.aw_valid && !axi_rsp_o.aw_ready;
  assign ar_wait = axi_req_i.ar_valid && !axi_rsp_o.ar_ready;
  assign give_read = read_turn_next ? !(aw_wait && !ar_wait) : (ar_wait && !aw_wait);
  assign aw_accept = txn_next < TXN_W'(DMA_OUTSTANDING - 1) ||
      (txn_next == TXN_W'(DMA_OUTSTANDING - 1) && !give_read);
  assign ar_accept = txn_next < TXN_W'(DMA_OUTSTANDING - 1) ||
      (txn_next == TXN_W'(DMA_OUTSTANDING - 1) && give_read);

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      wr_txn_q    <= '0;
      rd_txn_q    <= '0;
      last_slot_q <= 1'b0;
      read_turn_q <= 1'b0;
    end else begin
      wr_txn_q    <= wr_txn_q + TXN_W'(aw_sliced) - TXN_W'(b_hs);
      rd_txn_q    <= rd_txn_q + TXN_W'(ar_sliced) - TXN_W'(r_done);
      last_slot_q <= last_slot;
      read_turn_q <= read_turn;
    end
  end

  // write address and data

  ax_entry_t aw_head, ar_head;
  logic aw_empty, ar_empty;

  smg_mem_fifo #(
      .T    (ax_entry_t),
      .DEPTH(DMA_OUTSTANDING)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_sliced),
      .data_i (ax_entry(aw_slice)),
      .pop_i  (wb_load),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .count_o(aw_level)
  );

  assign w_take  = w_sliced && wb_q.valid && (wq_count < 2'(WQ_DEPTH));
  assign wb_load = !aw_empty && (!wb_q.valid || (w_take && wb_q.left == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q.valid <= 1'b0;
    end else if (wb_load) begin
      wb_q <= burst_start(aw_head);
    end else if (w_take) begin
      wb_q.valid <= wb_q.left != '0;
      wb_q.addr  <= next_addr(wb_q.addr, wb_q.size, wb_q.burst, wb_q.len);
      wb_q.left  <= wb_q.left - 8'd1;
    end
  end

  // check bits of the whole words, as the beat enters the buffer
  row_chk_t w_check;

  for (genvar w = 0; w < ROW_WORDS; w++) begin : g_enc
    smg_ecc_enc u_enc (
        .data_i (w_slice.data[w*XLEN+:XLEN]),
        .check_o(w_check[w])
    );
  end

  always_comb begin
    w_beat        = '0;
    w_beat.valid  = 1'b1;
    w_beat.write  = 1'b1;
    w_beat.target = wb_q.target;
    w_beat.addr   = wb_q.addr;
    w_beat.id     = wb_q.id;
    w_beat.last   = wb_q.left == '0;
    w_beat.strb   = w_slice.strb;
    w_beat.data   = w_slice.data;
    w_beat.check  = w_check;
  end

  assign wq_push = w_take;

  smg_mem_fifo #(
      .T    (beat_t),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wq_push),
      .data_i (w_beat),
      .pop_i  (wq_pop),
      .data_o (wq_head),
      .empty_o(wq_empty),
      .count_o(wq_count)
  );

  // read address

  logic [R_CW-1:0] rd_resv_q;
  logic rd_beat_avail, r_freed_q;
  beat_t r_beat;

  smg_mem_fifo #(
      .T    (ax_entry_t),
      .DEPTH(DMA_OUTSTANDING)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ar_sliced),
      .data_i (ax_entry(ar_slice)),
      .pop_i  (rb_load),
      .data_o (ar_head),
      .empty_o(ar_empty),
      .count_o(ar_level)
  );

  // bytes a read beat returns, from its address to the end of its aligned transfer
  function automatic bmask_t read_bytes(logic [4:0] offset, logic [2:0] size);
    logic [5:0] first, past;
    bmask_t bytes;
    first = {1'b0, offset};
    past  = size > 3'd5 ? 6'd32 : ({1'b0, offset} & ~((6'd1 << size) - 6'd1)) + (6'd1 << size);
    for (int b = 0; b < ROW_BYTES; b++) bytes[b] = 6'(b) >= first && 6'(b) < past;
    return bytes;
  endfunction

  always_comb begin
    r_beat        = '0;
    r_beat.valid  = 1'b1;
    r_beat.target = rb_q.target;
    r_beat.addr   = rb_q.addr;
    r_beat.id     = rb_q.id;
    r_beat.last   = rb_q.left == '0;
    r_beat.strb   = read_bytes(rb_q.addr[4:0], rb_q.size);
  end

  // a read beat is taken only with room for its data in the R buffer
  assign rd_beat_avail = rb_q.valid && (rd_resv_q < R_CW'(R_DEPTH));

  // memory port, one beat a cycle, reads and writes taking turns when both wait

  beat_t port_q;
  logic port_done, port_load, take_read, prefer_read_q;
  logic dmem_issue, tcm_issue;
  logic [2:0] tcm_rd_pend_q;
  logic [DMEM_READ_LATENCY-1:0] pipe_valid_q;
  rd_tag_t [DMEM_READ_LATENCY-1:0] pipe_tag_q;
  logic pipe_busy;

  assign pipe_busy = |pipe_valid_q;

  // reads return in order, so a read of one target waits for the other's
  always_comb begin
    dmem_issue = port_q.valid && port_q.target == TGT_DMEM && (port_q.write || tcm_rd_pend_q == '0);
    tcm_issue = port_q.valid && port_q.target == TGT_TCM && (port_q.write || !pipe_busy);
  end

  assign port_done = port_q.valid && ((port_q.target == TGT_DMEM && dma_gnt_i) ||
                                      (port_q.target == TGT_TCM && tcm_gnt_i) ||
                                      (port_q.target == TGT_NONE && (port_q.write ||
                                                                     tcm_rd_pend_q == '0)));
  assign port_load = !port_q.valid || port_done;
  assign take_read = port_load && rd_beat_avail && (wq_empty || prefer_read_q);
  assign wq_pop = port_load && !wq_empty && !take_read;
  assign rb_load = !ar_empty && (!rb_q.valid || (take_read && rb_q.left == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_q.valid  <= 1'b0;
      prefer_read_q <= 1'b0;
      rb_q.valid    <= 1'b0;
    end else begin
      if (take_read) begin
        port_q        <= r_beat;
        prefer_read_q <= 1'b0;
      end else if (wq_pop) begin
        port_q        <= wq_head;
        prefer_read_q <= 1'b1;
      end else if (port_done) begin
        port_q.valid <= 1'b0;
      end

      if (rb_load) begin
        rb_q <= burst_start(ar_head);
      end else if (take_read) begin
        rb_q.valid <= rb_q.left != '0;
        rb_q.addr  <= next_addr(rb_q.addr, rb_q.size, rb_q.burst, rb_q.len);
        rb_q.left  <= rb_q.left - 8'd1;
      end
    end
  end

  always_comb begin
    dma_req_o       = '0;
    dma_req_o.valid = dmem_issue;
    dma_req_o.write = port_q.write;
    dma_req_o.hb    = {port_q.addr[17:16], port_q.addr[5]};
    dma_req_o.row   = port_q.addr[15:6];
    dma_req_o.strb  = port_q.strb;
    dma_req_o.data  = port_q.data;
    dma_req_o.check = port_q.check;

    tcm_req_o       = '0;
    tcm_req_o.valid = tcm_issue;
    tcm_req_o.write = port_q.write;
    tcm_req_o.addr  = {port_q.addr[15:5], 5'd0};
    tcm_req_o.strb  = port_q.write ? port_q.strb : '0;
    tcm_req_o.wdata = port_q.data;
  end

  // read data, in issue order

  logic rd_done, tcm_rd_issue, tcm_tag_empty;
  rd_tag_t tcm_tag, issue_tag;
  axi_r_t r_in;
  logic r_push, r_empty;
  axi_r_t r_head;

  assign rd_done = port_done && !port_q.write;
  assign tcm_rd_issue = rd_done && port_q.target == TGT_TCM;
  assign issue_tag = '{id: port_q.id, last: port_q.last, err: port_q.target == TGT_NONE};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q  <= '0;
      tcm_rd_pend_q <= '0;
      rd_resv_q     <= '0;
    end else begin
      pipe_valid_q  <= {pipe_valid_q[DMEM_READ_LATENCY-2:0], rd_done && port_q.target != TGT_TCM};
      tcm_rd_pend_q <= tcm_rd_pend_q + 3'(tcm_rd_issue) - 3'(tcm_rsp_i.valid);
      rd_resv_q     <= rd_resv_q + R_CW'(take_read) - R_CW'(r_freed_q);
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_tag_q <= {pipe_tag_q[DMEM_READ_LATENCY-2:0], issue_tag};
  end

  smg_mem_fifo #(
      .T    (rd_tag_t),
      .DEPTH(R_DEPTH)
  ) u_tcm_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (tcm_rd_issue),
      .data_i (issue_tag),
      .pop_i  (tcm_rsp_i.valid),
      .data_o (tcm_tag),
      .empty_o(tcm_tag_empty),
      .count_o(tcm_level)
  );

  always_comb begin
    r_in   = '0;
    r_push = 1'b0;
    if (pipe_valid_q[DMEM_READ_LATENCY-1]) begin
      r_push = 1'b1;
      r_in.id = pipe_tag_q[DMEM_READ_LATENCY-1].id;
      r_in.last = pipe_tag_q[DMEM_READ_LATENCY-1].last;
      r_in.resp = pipe_tag_q[DMEM_READ_LATENCY-1].err ? AXI_RESP_DECERR :
          dma_rsp_i.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      r_in.data = pipe_tag_q[DMEM_READ_LATENCY-1].err ? '0 : dma_rsp_i.data;
    end else if (tcm_rsp_i.valid) begin
      r_push    = 1'b1;
      r_in.id   = tcm_tag.id;
      r_in.last = tcm_tag.last;
      r_in.resp = AXI_RESP_OKAY;
      r_in.data = tcm_rsp_i.rdata;
    end
  end

  // The R payload leaves from its own register, which takes the buffer's head or the arriving
  // beat as it frees and is cleared when nothing follows, so the port shows zero while R_VALID is
  // low without a gate between the register and the port. The buffer holds only the beats
  // behind it.
  logic r_out_valid_q, r_out_load, r_pop, r_fill;
  axi_r_t r_out_q;

  assign r_out_load = !r_out_valid_q || r_hs;
  assign r_pop = r_out_load && !r_empty;
  assign r_fill = r_push && !(r_out_load && r_empty);

  smg_mem_fifo #(
      .T            (axi_r_t),
      .CLEAR_ENTRIES(1'b1),
      .DEPTH        (R_DEPTH - 1)
  ) u_r_fifo (
      .clk_i  (clk_i),
      .rst_ni (port_rst_ni),
      .push_i (r_fill),
      .data_i (r_in),
      .pop_i  (r_pop),
      .data_o (r_head),
      .empty_o(r_empty),
      .count_o(r_level)
  );

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      r_out_valid_q <= 1'b0;
      r_out_q       <= '0;
    end else if (r_out_load) begin
      r_out_valid_q <= !r_empty || r_push;
      r_out_q       <= r_empty ? r_in : r_head;
    end
  end

  // the freed entry is returned from a port register, to keep R_READY off the reservation count
  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      r_freed_q <= 1'b0;
    end else begin
      r_freed_q <= r_hs;
    end
  end

  assign axi_rsp_o.r_valid = r_out_valid_q;
  assign axi_rsp_o.r = r_out_q;
  assign r_hs = axi_rsp_o.r_valid && axi_req_i.r_ready;
  assign r_done = r_hs && axi_rsp_o.r.last;

  // write responses

  // The memory reports an uncorrectable merged word two cycles after the merge is granted, so a
  // burst answers once its last merge result is known. Bursts without a merge in flight answer in
  // the grant cycle of their last beat, to keep whole-word streams at their response timing.
  localparam int unsigned MERGE_DELAY = 2;

  typedef struct packed {
    logic               valid;
    logic               merge;
    logic               b_wait;
    logic               decerr;
    logic [AXI_IDW-1:0] id;
  } wr_track_t;

  wr_track_t [MERGE_DELAY-1:0] wr_pipe_q;
  wr_track_t wr_now;
  // the merge flag of the oldest beat is read only by the checks
  /* verilator lint_off UNUSEDSIGNAL */
  wr_track_t wr_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic burst_err_q, burst_err, merge_pending, b_pending, b_now;
  wmask_t port_full_words, port_any_words;
  axi_b_t b_in, b_head;
  logic b_push, b_empty;

  always_comb begin
    for (int w = 0; w < ROW_WORDS; w++) begin
      port_full_words[w] = &port_q.strb[w*4+:4];
      port_any_words[w]  = |port_q.strb[w*4+:4];
    end
  end

  always_comb begin
    merge_pending = 1'b0;
    b_pending = 1'b0;
    for (int s = 0; s < MERGE_DELAY; s++) begin
      merge_pending |= wr_pipe_q[s].valid && wr_pipe_q[s].merge;
      b_pending |= wr_pipe_q[s].valid && wr_pipe_q[s].b_wait;
    end
  end

  always_comb begin
    wr_now = '0;
    wr_now.valid = port_done && port_q.write;
    wr_now.merge = port_q.target == TGT_DMEM && port_full_words != port_any_words;
    wr_now.decerr = port_q.target == TGT_NONE;
    wr_now.id = port_q.id;
    b_now = wr_now.valid && port_q.last && !wr_now.merge && !merge_pending && !b_pending;
    wr_now.b_wait = port_q.last && !b_now;
  end

  assign wr_out = wr_pipe_q[MERGE_DELAY-1];
  assign burst_err = burst_err_q || (wr_out.valid && dma_wr_err_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pipe_q   <= '0;
      burst_err_q <= 1'b0;
    end else begin
      wr_pipe_q <= {wr_pipe_q[MERGE_DELAY-2:0], wr_now};
      if (b_push) burst_err_q <= 1'b0;
      else burst_err_q <= burst_err;
    end
  end

  // DECERR ranks over SLVERR
  always_comb begin
    b_push = 1'b0;
    b_in   = '0;
    if (b_now) begin
      b_push = 1'b1;
      b_in.id = wr_now.id;
      b_in.resp = wr_now.decerr ? AXI_RESP_DECERR : burst_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (wr_out.valid && wr_out.b_wait) begin
      b_push = 1'b1;
      b_in.id = wr_out.id;
      b_in.resp = wr_out.decerr ? AXI_RESP_DECERR : burst_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  // B leaves from its own register, loaded like R's, so the port shows zero while B_VALID is low
  logic b_out_valid_q, b_out_load, b_pop, b_fill;
  axi_b_t b_out_q;

  assign b_out_load = !b_out_valid_q || b_hs;
  assign b_pop = b_out_load && !b_empty;
  assign b_fill = b_push && !(b_out_load && b_empty);

  smg_mem_fifo #(
      .T            (axi_b_t),
      .CLEAR_ENTRIES(1'b1),
      .DEPTH        (DMA_OUTSTANDING - 1)
  ) u_b_fifo (
      .clk_i  (clk_i),
      .rst_ni (port_rst_ni),
      .push_i (b_fill),
      .data_i (b_in),
      .pop_i  (b_pop),
      .data_o (b_head),
      .empty_o(b_empty),
      .count_o(b_level)
  );

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      b_out_valid_q <= 1'b0;
      b_out_q       <= '0;
    end else if (b_out_load) begin
      b_out_valid_q <= !b_empty || b_push;
      b_out_q       <= b_empty ? b_in : b_head;
    end
  end

  assign axi_rsp_o.b_valid = b_out_valid_q;
  assign axi_rsp_o.b = b_out_q;
  assign b_hs = axi_rsp_o.b_valid && axi_req_i.b_ready;

  // checks of the port layer
  `SMG_ASSERT(TxnBound_A, txn_open <= TXN_W'(DMA_OUTSTANDING), clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(LastSlotOnce_A, !(aw_hs && ar_hs && last_slot), clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(AddrSliceFlows_A, aw_held <= 2'd1 && ar_held <= 2'd1, clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(WSliceHeadFirst_A, w_held != '0 |-> w_sliced, clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(ReadyIsAccept_A, $past(port_rst_ni) |-> axi_rsp_o.aw_ready == $past(aw_accept)
                               && axi_rsp_o.ar_ready == $past(ar_accept), clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(
      BValidStable_A, axi_rsp_o.b_valid && !axi_req_i.b_ready |=> axi_rsp_o.b_valid && $stable
                      (axi_rsp_o.b), clk_i, port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(
      RValidStable_A, axi_rsp_o.r_valid && !axi_req_i.r_ready |=> axi_rsp_o.r_valid && $stable
                      (axi_rsp_o.r), clk_i, port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(BBehindOut_A, !b_empty |-> b_out_valid_q, clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(BZeroIdle_A, !b_out_valid_q |-> b_out_q == '0, clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(RBehindOut_A, !r_empty |-> r_out_valid_q, clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(RZeroIdle_A, !r_out_valid_q |-> r_out_q == '0, clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT_KNOWN(ReadyKnown_A, {axi_rsp_o.aw_ready, axi_rsp_o.w_ready, axi_rsp_o.ar_ready},
                    clk_i, port_rst_ni && smg_pkg::core_rst_raw_n)

  // checks across the two resets, while both are high
  `SMG_ASSERT(WLastMatches_A, w_take |-> w_slice.last == (wb_q.left == '0), clk_i,
              rst_ni && port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(
      FifoLevels_A,
      aw_level <= wr_txn_q && ar_level <= rd_txn_q && TXN_W'(b_level) + TXN_W'(b_out_valid_q) <= wr_txn_q && R_CW'(r_level) + R_CW'(r_out_valid_q) + R_CW'(r_freed_q) <= rd_resv_q,
      clk_i, rst_ni && port_rst_ni && smg_pkg::core_rst_raw_n)

  // checks of the core side
  `SMG_ASSERT(ReadRoom_A, rd_resv_q <= R_CW'(R_DEPTH) && tcm_level <= R_CW'(R_DEPTH))
  `SMG_ASSERT(OneReadSource_A, !(pipe_valid_q[DMEM_READ_LATENCY-1] && tcm_rsp_i.valid))
  `SMG_ASSERT(TcmRspExpected_A, tcm_rsp_i.valid |-> !tcm_tag_empty && !tcm_tag.err)
  `SMG_ASSERT(
      DmaRspInPipe_A,
      dma_rsp_i.valid |-> pipe_valid_q[DMEM_READ_LATENCY-1] && !pipe_tag_q[DMEM_READ_LATENCY-1].err)
  `SMG_ASSERT(DmaReqStable_A, dma_req_o.valid && !dma_gnt_i |=> dma_req_o.valid && $stable
                              (dma_req_o))
  `SMG_ASSERT(TcmReqStable_A, tcm_req_o.valid && !tcm_gnt_i |=> tcm_req_o.valid && $stable
                              (tcm_req_o))
  `SMG_ASSERT(WrErrOnMerge_A, dma_wr_err_i |-> wr_out.valid && wr_out.merge)
  `SMG_ASSERT(OneAnswerPerCycle_A, !(b_now && wr_out.valid && wr_out.b_wait))
  `SMG_ASSERT(NoAnswerBeforeMerge_A, b_now |-> !merge_pending && !wr_now.merge)
  `SMG_ASSERT(ReadErrWithData_A, dma_rsp_i.err |-> dma_rsp_i.valid)
  `SMG_ASSERT(ReadBytesSet_A, dma_req_o.valid && !dma_req_o.write |-> dma_req_o.strb != '0)

endmodule
