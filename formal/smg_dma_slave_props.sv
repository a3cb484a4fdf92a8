`include "smg_formal.svh"

module smg_dma_slave_props
  import smg_pkg::*;
  import smg_mem_pkg::*;
#(
    parameter word_t DMEM_ADDR = smg_pkg::DMEM_BASE,
    parameter word_t PTCM_ADDR = smg_pkg::PTCM_BASE
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     port_rst_ni,
    input axi_req_t axi_req_i,
    input axi_rsp_t axi_rsp_o,
    input dma_req_t dma_req_o,
    input logic     dma_gnt_i,
    input dma_rsp_t dma_rsp_i,
    input logic     dma_wr_err_i,
    input tcm_req_t tcm_req_o,
    input logic     tcm_gnt_i,
    input tcm_rsp_t tcm_rsp_i
);

  // ARESETn is free but held low over three edges, and both resets are made from it as the reset
  // synchronizer makes them. The core reset follows two edges later, or three when its first
  // stage takes a change late, and the port reset falls at once and rises an edge after the core
  // reset. The proof thereby covers the cycles in which one reset is low and the other high.
`ifdef FORMAL
  (* anyseq *)wire raw_n;
  (* anyseq *)wire late;
  logic raw_prev_q, meta_q;
  logic sync_q = 1'b0;
  logic port_q = 1'b0;
  logic [1:0] raw_low_q = 2'd3;

  always @(posedge clk_i) begin
    raw_prev_q <= raw_n;
    meta_q     <= (late && raw_n != raw_prev_q) ? raw_prev_q : raw_n;
    sync_q     <= meta_q;
    port_q     <= raw_n && sync_q;
    raw_low_q  <= raw_n ? 2'd0 : (raw_low_q == 2'd3) ? 2'd3 : raw_low_q + 2'd1;
  end

  always @* begin
    assume (rst_ni == sync_q);
    assume (port_rst_ni == (raw_n && port_q));
    if (raw_low_q == 2'd1 || raw_low_q == 2'd2) assume (!raw_n);
  end
`endif

  // both resets high, the only time the master's rules and the port's timing checks apply
  logic live;
  assign live = rst_ni && port_rst_ni;

  localparam int unsigned QUEUE = 8;
  localparam int unsigned PTR_W = 4;
  localparam int unsigned MEM_QUEUE = 6;
  // write beats taken and not yet written: two in the W slice, two queued, one at the port
  localparam logic [2:0] MEM_HELD = 3'd5;
  localparam logic [7:0] MAX_LEN = 8'd3;
  localparam logic [3:0] W_WAIT_MAX = 4'd3;

  typedef logic [PTR_W-1:0] ptr_t;

  typedef enum logic [1:0] {
    MEM_DMEM,
    MEM_TCM,
    MEM_NONE
  } target_e;

  typedef struct packed {
    logic [AXI_IDW-1:0] id;
    target_e            target;
    word_t              addr;
    logic [7:0]         len;
    logic [2:0]         size;
    axi_burst_e         burst;
  } burst_t;

  typedef struct packed {
    target_e   target;
    word_t     addr;
    bmask_t    strb;
    row_data_t data;
    ptr_t      burst;
  } write_beat_t;

  function automatic target_e target_of(word_t addr);
    if (addr >= DMEM_ADDR && addr < DMEM_ADDR + DMEM_SIZE) return MEM_DMEM;
    if (addr >= PTCM_ADDR && addr < PTCM_ADDR + PTCM_SIZE) return MEM_TCM;
    return MEM_NONE;
  endfunction

  // address of the beat after one at addr, by the AXI rules for INCR and WRAP
  function automatic word_t beat_after(burst_t b, word_t addr);
    word_t step, wrap_mask;
    step      = word_t'(1) << b.size;
    wrap_mask = ((word_t'(b.len) + word_t'(1)) << b.size) - word_t'(1);
    if (b.burst == AXI_BURST_WRAP) return (addr & ~wrap_mask) | ((addr + step) & wrap_mask);
    return (addr & ~(step - word_t'(1))) + step;
  endfunction

  // The memories answer each read with the row it came from, so that data shows its address.
  // The data memory also puts the strobes of each word into bits 30:27 and the response's
  // error flag into bit 31 of every word, so that both can be followed to the R beat.
  localparam row_data_t DMEM_MARKS = {ROW_WORDS{32'hF800_0000}};
  localparam row_data_t ERR_MARKS = {ROW_WORDS{32'h8000_0000}};

  function automatic row_data_t row_tag(logic tcm, logic [12:0] row);
    return {ROW_WORDS{{18'd0, tcm, row}}};
  endfunction

  function automatic row_data_t dmem_tag(logic [12:0] row, bmask_t strb);
    row_data_t words;
    for (int w = 0; w < ROW_WORDS; w++) words[w*XLEN+:XLEN] = {1'b0, strb[4*w+:4], 14'd0, row};
    return words;
  endfunction

  function automatic bmask_t strobes_of(row_data_t data);
    bmask_t strb;
    for (int w = 0; w < ROW_WORDS; w++) strb[4*w+:4] = data[w*XLEN+27+:4];
    return strb;
  endfunction

  // bytes of the beat at addr, from addr to the end of its aligned block
  function automatic bmask_t beat_bytes(burst_t b, word_t addr);
    bmask_t strb;
    logic [5:0] low, high;
    low  = {1'b0, addr[4:0]};
    high = (low & ~((6'd1 << b.size) - 6'd1)) + (6'd1 << b.size);
    for (int j = 0; j < ROW_BYTES; j++) strb[j] = 6'(j) >= low && 6'(j) < high;
    return strb;
  endfunction

  // a beat with a word of some but not all bytes, merged into the stored word
  function automatic logic partial_beat(bmask_t strb);
    logic partial;
    partial = 1'b0;
    for (int w = 0; w < ROW_WORDS; w++) begin
      if (strb[4*w+:4] != 4'h0 && strb[4*w+:4] != 4'hF) partial = 1'b1;
    end
    return partial;
  endfunction

  function automatic logic whole_words_coded(row_data_t data, row_chk_t check, bmask_t strb);
    logic same;
    same = 1'b1;
    for (int w = 0; w < ROW_WORDS; w++) begin
      if (strb[4*w+:4] == 4'hF && check[w] != ecc_encode(data[w*XLEN+:XLEN])) same = 1'b0;
    end
    return same;
  endfunction

  function automatic row_data_t tag_of(target_e target, word_t addr);
    if (target == MEM_TCM) return row_tag(1'b1, {2'b00, addr[15:5]});
    return row_tag(1'b0, {addr[17:16], addr[5], addr[15:6]});
  endfunction

  function automatic burst_t burst_of(axi_ax_t ax);
    return
    '{
        id: ax.id,
        target: target_of(ax.addr),
        addr: ax.addr,
        len: ax.len,
        size: ax.size,
        burst: ax.burst
    }
    ;
  endfunction

  function automatic logic burst_legal(axi_ax_t ax);
    logic [12:0] page_end;
    page_end = 13'(ax.addr[11:0] & ~((12'd1 << ax.size) - 12'd1)) +
               13'((13'(ax.len) + 13'd1) << ax.size);
    if (ax.size > 3'd5) return 1'b0;
    if (ax.burst == AXI_BURST_INCR) return ax.len <= MAX_LEN && page_end <= 13'h1000;
    if (ax.burst == AXI_BURST_WRAP)
      return (ax.len == 8'd1 || ax.len == 8'd3) &&
             (ax.addr & ((word_t'(1) << ax.size) - word_t'(1))) == '0;
    return 1'b0;
  endfunction

  `FV_RESET_START()

  logic aw_hs, w_hs, b_hs, ar_hs, r_hs;
  assign aw_hs = axi_req_i.aw_valid && axi_rsp_o.aw_ready;
  assign w_hs  = axi_req_i.w_valid && axi_rsp_o.w_ready;
  assign b_hs  = axi_rsp_o.b_valid && axi_req_i.b_ready;
  assign ar_hs = axi_req_i.ar_valid && axi_rsp_o.ar_ready;
  assign r_hs  = axi_rsp_o.r_valid && axi_req_i.r_ready;

  logic dmem_write, tcm_write, dmem_read, tcm_read;
  assign dmem_write = dma_req_o.valid && dma_req_o.write && dma_gnt_i;
  assign tcm_write  = tcm_req_o.valid && tcm_req_o.write && tcm_gnt_i;
  assign dmem_read  = dma_req_o.valid && !dma_req_o.write && dma_gnt_i;
  assign tcm_read   = tcm_req_o.valid && !tcm_req_o.write && tcm_gnt_i;

  // accepted bursts in order, with the W, B and R positions
  burst_t [QUEUE-1:0] writes_q, reads_q;
  ptr_t aw_tail_q, w_ptr_q, b_ptr_q, ar_tail_q, r_ptr_q;
  logic [7:0] w_beat_q, r_beat_q;
  word_t w_addr_q, w_addr, r_addr_q, r_addr;
  burst_t w_burst, b_burst, r_burst;
  ptr_t w_open, w_outstanding, r_outstanding;
  logic [PTR_W:0] outstanding;
  logic read_turn_q;

  assign w_burst = writes_q[w_ptr_q[2:0]];
  assign w_addr = (w_beat_q == '0) ? w_burst.addr : w_addr_q;
  assign r_addr = (r_beat_q == '0) ? r_burst.addr : r_addr_q;
  assign b_burst = writes_q[b_ptr_q[2:0]];
  assign r_burst = reads_q[r_ptr_q[2:0]];
  assign w_open = aw_tail_q - w_ptr_q;
  assign w_outstanding = aw_tail_q - b_ptr_q;
  assign r_outstanding = ar_tail_q - r_ptr_q;
  assign outstanding = w_outstanding + r_outstanding;

  // write beats on their way to memory
  write_beat_t [MEM_QUEUE-1:0] mem_q;
  logic [2:0] mem_used_q;
  write_beat_t mem_head, w_beat_entry;
  logic mem_pop;

  assign mem_head = mem_q[0];
  assign mem_pop = dmem_write || tcm_write;
  assign w_beat_entry = '{
          target: w_burst.target,
          addr: w_addr,
          strb: axi_req_i.w.strb,
          data: axi_req_i.w.data,
          burst: w_ptr_q
      };

  // memory read returns, for the environment
  logic [1:0] dmem_read_q;
  logic tcm_read_q, active_q;
  row_data_t [1:0] dmem_tag_q;
  row_data_t tcm_tag_q;

  // partial write beats in their two cycles before the merge result, and bursts that failed
  logic [1:0] partial_q;
  ptr_t [1:0] partial_burst_q;
  logic [QUEUE-1:0] burst_err_q;
  logic b_err;

  assign b_err = burst_err_q[b_ptr_q[2:0]] || (dma_wr_err_i && partial_burst_q[1] == b_ptr_q);

  // channel history
  logic aw_wait_q, w_wait_q, ar_wait_q, b_wait_q, r_wait_q;
  axi_ax_t aw_prev_q, ar_prev_q;
  axi_w_t w_prev_q;
  axi_b_t b_prev_q;
  axi_r_t r_prev_q;
  logic w_ready_q, w_took_q, was_active_q;
  logic [3:0] w_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q        <= '0;
      reads_q         <= '0;
      aw_tail_q       <= '0;
      w_ptr_q         <= '0;
      b_ptr_q         <= '0;
      ar_tail_q       <= '0;
      r_ptr_q         <= '0;
      w_beat_q        <= '0;
      w_addr_q        <= '0;
      r_beat_q        <= '0;
      mem_q           <= '0;
      mem_used_q      <= '0;
      dmem_read_q     <= '0;
      tcm_read_q      <= 1'b0;
      dmem_tag_q      <= '0;
      tcm_tag_q       <= '0;
      r_addr_q        <= '0;
      active_q        <= 1'b0;
      read_turn_q     <= 1'b0;
      aw_wait_q       <= 1'b0;
      w_wait_q        <= 1'b0;
      ar_wait_q       <= 1'b0;
      b_wait_q        <= 1'b0;
      r_wait_q        <= 1'b0;
      aw_prev_q       <= '0;
      ar_prev_q       <= '0;
      w_prev_q        <= '0;
      b_prev_q        <= '0;
      r_prev_q        <= '0;
      partial_q       <= '0;
      partial_burst_q <= '0;
      burst_err_q     <= '0;
      w_ready_q       <= 1'b0;
      w_took_q        <= 1'b0;
      was_active_q    <= 1'b0;
      w_stall_q       <= '0;
    end else begin
      w_ready_q       <= axi_rsp_o.w_ready;
      w_took_q        <= w_hs;
      was_active_q    <= active_q;
      w_stall_q       <= (axi_req_i.w_valid && !axi_rsp_o.w_ready) ? w_stall_q + 4'd1 : '0;

      partial_q       <= {partial_q[0], dmem_write && partial_beat(dma_req_o.strb)};
      partial_burst_q <= {partial_burst_q[0], mem_head.burst};
      if (aw_hs) burst_err_q[aw_tail_q[2:0]] <= 1'b0;
      if (dma_wr_err_i) burst_err_q[partial_burst_q[1][2:0]] <= 1'b1;

      active_q <= port_rst_ni;
      if (outstanding == (PTR_W + 1)'(DMA_OUTSTANDING - 1) && (aw_hs || ar_hs))
        read_turn_q <= aw_hs;
      dmem_read_q <= {dmem_read_q[0], dmem_read};
      tcm_read_q  <= tcm_read;
      dmem_tag_q  <= {dmem_tag_q[0], dmem_tag({dma_req_o.hb, dma_req_o.row}, dma_req_o.strb)};
      tcm_tag_q   <= row_tag(1'b1, {2'b00, tcm_req_o.addr[15:5]});

      aw_wait_q   <= axi_req_i.aw_valid && !axi_rsp_o.aw_ready;
      w_wait_q    <= axi_req_i.w_valid && !axi_rsp_o.w_ready;
      ar_wait_q   <= axi_req_i.ar_valid && !axi_rsp_o.ar_ready;
      b_wait_q    <= axi_rsp_o.b_valid && !axi_req_i.b_ready;
      r_wait_q    <= axi_rsp_o.r_valid && !axi_req_i.r_ready;
      aw_prev_q   <= axi_req_i.aw;
      ar_prev_q   <= axi_req_i.ar;
      w_prev_q    <= axi_req_i.w;
      b_prev_q    <= axi_rsp_o.b;
      r_prev_q    <= axi_rsp_o.r;

      if (aw_hs) begin
        writes_q[aw_tail_q[2:0]] <= burst_of(axi_req_i.aw);
        aw_tail_q <= aw_tail_q + 1'b1;
      end
      if (w_hs) begin
        w_beat_q <= axi_req_i.w.last ? '0 : w_beat_q + 8'd1;
        w_addr_q <= beat_after(w_burst, w_addr);
        if (axi_req_i.w.last) w_ptr_q <= w_ptr_q + 1'b1;
      end
      if (b_hs) b_ptr_q <= b_ptr_q + 1'b1;

      if (ar_hs) begin
        reads_q[ar_tail_q[2:0]] <= burst_of(axi_req_i.ar);
        ar_tail_q <= ar_tail_q + 1'b1;
      end
      if (r_hs) begin
        r_beat_q <= axi_rsp_o.r.last ? '0 : r_beat_q + 8'd1;
        r_addr_q <= beat_after(r_burst, r_addr);
        if (axi_rsp_o.r.last) r_ptr_q <= r_ptr_q + 1'b1;
      end

      begin
        automatic write_beat_t [MEM_QUEUE-1:0] next = mem_q;
        automatic logic [2:0] used = mem_used_q;
        if (mem_pop && used != '0) begin
          for (int i = 0; i < MEM_QUEUE - 1; i++) next[i] = next[i+1];
          used = used - 3'd1;
        end
        if (w_hs && w_burst.target != MEM_NONE && used < 3'(MEM_QUEUE)) begin
          next[used] = w_beat_entry;
          used = used + 3'd1;
        end
        mem_q      <= next;
        mem_used_q <= used;
      end
    end
  end

  // environment: a legal AXI master with small bursts, and the memories
  `FV_ASSUME_NOW(AwHeld_M, !aw_wait_q || (axi_req_i.aw_valid && axi_req_i.aw == aw_prev_q), live)
  `FV_ASSUME_NOW(ArHeld_M, !ar_wait_q || (axi_req_i.ar_valid && axi_req_i.ar == ar_prev_q), live)
  `FV_ASSUME_NOW(WHeld_M, !w_wait_q || (axi_req_i.w_valid && axi_req_i.w == w_prev_q), live)
  `FV_ASSUME_NOW(AwLegal_M, !axi_req_i.aw_valid || burst_legal(axi_req_i.aw), live)
  `FV_ASSUME_NOW(ArLegal_M, !axi_req_i.ar_valid || burst_legal(axi_req_i.ar), live)
  `FV_ASSUME_NOW(
      WAfterAw_M,
      !axi_req_i.w_valid || (w_open != '0 && axi_req_i.w.last == (w_beat_q == w_burst.len)), live)
  `FV_ASSUME_NOW(DmemGrant_M, !dma_gnt_i || dma_req_o.valid)
  `FV_ASSUME_NOW(TcmGrant_M, !tcm_gnt_i || tcm_req_o.valid)
  `FV_ASSUME_NOW(
      DmemReturn_M,
      dma_rsp_i.valid == dmem_read_q[1] && (!dma_rsp_i.valid || dma_rsp_i.data == (dmem_tag_q[1] | (dma_rsp_i.err ? ERR_MARKS : '0))))
  `FV_ASSUME_NOW(ReadErrValid_M, !dma_rsp_i.err || dma_rsp_i.valid)
  `FV_ASSUME_NOW(WriteErrSlot_M, !dma_wr_err_i || partial_q[1])
  `FV_ASSUME_NOW(
      TcmReturn_M,
      tcm_rsp_i.valid == tcm_read_q && (!tcm_rsp_i.valid || tcm_rsp_i.rdata == tcm_tag_q))

  // The limit task lets address requests pile up with no write data and no read data taken,
  // so that the two directions together reach eight outstanding within a short trace.
`ifdef FV_DMA_LIMIT
  `FV_ASSUME_NOW(LimitOnly_M, !axi_req_i.w_valid && !axi_req_i.r_ready)
`endif

  // The progress task grants every memory request and takes every response at once.
`ifdef FV_DMA_PROGRESS
  `FV_ASSUME_NOW(
      FreeFlow_M,
      dma_gnt_i == dma_req_o.valid && tcm_gnt_i == tcm_req_o.valid && axi_req_i.b_ready && axi_req_i.r_ready)
`endif

  // outstanding limit, reads and writes together; the last slot goes to one channel, to a
  // channel that alone has been waiting, and otherwise by turns
  `FV_ASSERT(Limit_P, outstanding <= (PTR_W + 1)'(DMA_OUTSTANDING))
  `FV_ASSERT(
      Accept_P,
      !active_q || outstanding >= (PTR_W + 1)'(DMA_OUTSTANDING - 1) || (axi_rsp_o.aw_ready && axi_rsp_o.ar_ready),
      clk_i, live)
  `FV_ASSERT(
      AcceptLast_P,
      !active_q || outstanding != (PTR_W + 1)'(DMA_OUTSTANDING - 1) || (axi_rsp_o.aw_ready != axi_rsp_o.ar_ready),
      clk_i, live)
  `FV_ASSERT(
      RefuseFull_P,
      (active_q && outstanding < (PTR_W + 1)'(DMA_OUTSTANDING)) || (!axi_rsp_o.aw_ready && !axi_rsp_o.ar_ready))
  `FV_ASSERT(
      LastSlotWaiting_P,
      outstanding != (PTR_W + 1)'(DMA_OUTSTANDING - 1) || aw_wait_q == ar_wait_q || !active_q || axi_rsp_o.ar_ready == ar_wait_q,
      clk_i, live)
  `FV_ASSERT(
      LastSlotTurn_P,
      outstanding != (PTR_W + 1)'(DMA_OUTSTANDING - 1) || aw_wait_q != ar_wait_q || !active_q || axi_rsp_o.ar_ready == read_turn_q,
      clk_i, live)

  // one write response per burst, in order, after its last beat has reached memory and its
  // merges have been checked, SLVERR when a merged word was uncorrectable
  `FV_ASSERT(
      WriteResponse_P,
      !axi_rsp_o.b_valid || (w_outstanding != '0 && b_ptr_q != w_ptr_q && axi_rsp_o.b.id == b_burst.id && axi_rsp_o.b.resp == ((b_burst.target == MEM_NONE) ? AXI_RESP_DECERR : b_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY) && (mem_used_q == '0 || mem_head.burst != b_ptr_q) && !(partial_q[0] && partial_burst_q[0] == b_ptr_q)))

  // every read beat answered once, in order, DECERR outside both ranges, SLVERR for an
  // uncorrectable word
  `FV_ASSERT(
      ReadResponse_P,
      !axi_rsp_o.r_valid || (r_outstanding != '0 && axi_rsp_o.r.id == r_burst.id && axi_rsp_o.r.last == (r_beat_q == r_burst.len) && axi_rsp_o.r.resp == ((r_burst.target == MEM_NONE) ? AXI_RESP_DECERR : (r_burst.target == MEM_DMEM && axi_rsp_o.r.data[XLEN-1]) ? AXI_RESP_SLVERR : AXI_RESP_OKAY)))

  // each read beat inside the ranges carries the row of its own address, and a data memory
  // read asked for the bytes of its beat
  `FV_ASSERT(
      ReadData_P,
      !axi_rsp_o.r_valid || r_burst.target == MEM_NONE || (axi_rsp_o.r.data & ~((r_burst.target == MEM_DMEM) ? DMEM_MARKS : '0)) == tag_of(
      r_burst.target, r_addr))
  `FV_ASSERT(ReadStrobe_P, !axi_rsp_o.r_valid || r_burst.target != MEM_DMEM || strobes_of(
             axi_rsp_o.r.data) == beat_bytes(r_burst, r_addr))

  // every write beat inside the ranges reaches memory once, in order, and no other does
  `FV_ASSERT(WriteBeatRoom_P, mem_used_q <= MEM_HELD)
  `FV_ASSERT(
      DmemWrite_P,
      !dmem_write || (mem_used_q != '0 && mem_head.target == MEM_DMEM && dma_req_o.hb == {mem_head.addr[17:16], mem_head.addr[5]} && dma_req_o.row == mem_head.addr[15:6] && dma_req_o.strb == mem_head.strb && dma_req_o.data == mem_head.data))
  `FV_ASSERT(WriteCheck_P, !dmem_write || whole_words_coded(dma_req_o.data, dma_req_o.check,
                                                            dma_req_o.strb))
  `FV_ASSERT(
      TcmWrite_P,
      !tcm_write || (mem_used_q != '0 && mem_head.target == MEM_TCM && tcm_req_o.addr == {mem_head.addr[15:5], 5'd0} && tcm_req_o.strb == mem_head.strb && tcm_req_o.wdata == mem_head.data))

  // W_READY leaves a flop of the slice, which fills only by a W handshake, so it falls only in
  // the cycle after one
  `FV_ASSERT(WReadyKept_P, !w_ready_q || w_took_q || axi_rsp_o.w_ready, clk_i, live)
  `FV_ASSERT(WReadyFirst_P, !active_q || was_active_q || axi_rsp_o.w_ready, clk_i, live)

  // With the memories granting at once and B and R taken at once, a W beat waits at most
  // W_WAIT_MAX cycles for W_READY.
`ifdef FV_DMA_PROGRESS
  `FV_ASSERT(WProgress_P, w_stall_q <= W_WAIT_MAX, clk_i, live)
`endif

  // no handshake output high while the port reset is low
  `FV_ASSERT(
      PortIdle_P,
      port_rst_ni || !(axi_rsp_o.aw_ready || axi_rsp_o.w_ready || axi_rsp_o.ar_ready || axi_rsp_o.b_valid || axi_rsp_o.r_valid))

  // responses held until taken, and zero while not valid
  `FV_ASSERT(BIdleZero_P, axi_rsp_o.b_valid || axi_rsp_o.b == '0)
  `FV_ASSERT(RIdleZero_P, axi_rsp_o.r_valid || axi_rsp_o.r == '0)
  `FV_ASSERT(BHeld_P, !b_wait_q || (axi_rsp_o.b_valid && axi_rsp_o.b == b_prev_q), clk_i, live)
  `FV_ASSERT(RHeld_P, !r_wait_q || (axi_rsp_o.r_valid && axi_rsp_o.r == r_prev_q), clk_i, live)

endmodule
