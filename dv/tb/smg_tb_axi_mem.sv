`include "smg_assert.svh"

module smg_tb_axi_mem
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  typedef struct {
    axi_ax_t ax;
    int beat;
    int delay;
    bit first_refill;
    logic [1:0][ROW_W-1:0] data;
  } burst_t;

  // traffic shape, set by the test
  int ready_pct = 100;
  int latency_max = 2;
  int latency_min = 0;
  bit slow = 1'b0;

  // ready from the first cycle after a reset with no latency, for that many cycles
  int eager_cycles = 0;
  int eager_left = 0;
  // no response starts while set
  bit hold = 1'b0;
  bit was_held = 1'b0;
  bit unheld;
  int since_reset = 0;
  int first_ar_after = -1;

  byte unsigned mem[int unsigned];
  burst_t reads[2][$];
  axi_ax_t writes[$];
  axi_w_t wbeats[$];
  axi_b_t bresp[$];
  int bdelay[$];
  int outstanding_rd[2];
  int outstanding_wr;
  longint reads_done = 0;
  longint writes_done = 0;
  longint errors_sent = 0;
  int refills[word_t];

  // uncached data transfers accepted
  longint data_reads = 0;
  longint data_writes = 0;

  // Every read of a word in this window adds one to the word after it is answered, as a FIFO pop
  // would change it, so a read made twice shows in the data of the next one. Empty unless set.
  word_t pop_lo = '0;
  word_t pop_hi = '0;

  // For code changed in external memory: a read may take its data when it is accepted, and the
  // first refill of a listed line may be held back by a number of cycles. The cycles at which
  // the first refill of each line was accepted and ended are kept.
  bit read_at_accept = 1'b0;
  int refill_hold[word_t];
  longint refill_first_ar[word_t];
  longint refill_first_end[word_t];
  bit busy;
  bit trace = 1'b0;

  function automatic byte unsigned rd8(int unsigned addr);
    if (!mem.exists(addr)) return 8'(smg_dpi_ext_word(addr & ~32'h3) >> (8 * (addr & 3)));
    return mem[addr];
  endfunction

  function automatic void pop_after_read(axi_ax_t ax);
    word_t first;
    word_t w;
    first = (ax.addr >> ax.size) << ax.size;
    for (word_t a = {first[31:2], 2'b00}; a < first + (32'd1 << ax.size); a += 4) begin
      if (a < pop_lo || a >= pop_hi) continue;
      for (int i = 0; i < 4; i++) w[8*i+:8] = rd8(a + i);
      w++;
      for (int i = 0; i < 4; i++) mem[a+i] = w[8*i+:8];
    end
  endfunction

  function automatic bit is_err(word_t addr);
    return smg_dpi_ext_error(addr) != 0;
  endfunction

  function automatic int pick_delay();
    if (eager_left > 0) return 0;
    if (slow) return 10 + $urandom_range(50);
    if (latency_min > 0) return latency_min + $urandom_range(latency_max - latency_min);
    return $urandom_range(latency_max);
  endfunction

  function automatic word_t beat_addr(axi_ax_t ax, int beat);
    int unsigned bytes;
    int unsigned wrap;
    word_t start;
    bytes = 1 << ax.size;
    start = (ax.addr / bytes) * bytes;
    if (ax.burst == AXI_BURST_WRAP) begin
      wrap = bytes * (int'(ax.len) + 1);
      return (start / wrap) * wrap + ((start + beat * bytes) % wrap);
    end
    if (beat == 0) return ax.addr;
    return start + beat * bytes;
  endfunction

  function automatic void reset_state();
    reads[0].delete();
    reads[1].delete();
    writes.delete();
    wbeats.delete();
    bresp.delete();
    bdelay.delete();
    outstanding_rd = '{0, 0};
    outstanding_wr = 0;
  endfunction

  // ready and response drive
  axi_rsp_t rsp_q;
  assign rsp_o = rsp_q;
  int r_sel;

  initial begin
    rsp_q = '0;
    reset_state();
    trace = $test$plusargs("axi_trace");
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      reset_state();
      eager_left = eager_cycles;
      since_reset = 0;
      first_ar_after = -1;
      if (eager_cycles > 0) begin
        rsp_q.ar_ready <= 1'b1;
        rsp_q.aw_ready <= 1'b1;
        rsp_q.w_ready  <= 1'b1;
      end
    end else begin
      axi_rsp_t next;
      next = rsp_q;

      if (trace && req_i.ar_valid && rsp_q.ar_ready) begin
        $display("axi %0d: AR id %0d addr %08h len %0d size %0d burst %0d", cycle, req_i.ar.id,
                 req_i.ar.addr, req_i.ar.len, req_i.ar.size, req_i.ar.burst);
      end
      if (trace && req_i.aw_valid && rsp_q.aw_ready) begin
        $display("axi %0d: AW id %0d addr %08h size %0d", cycle, req_i.aw.id, req_i.aw.addr,
                 req_i.aw.size);
      end
      if (trace && req_i.w_valid && rsp_q.w_ready)
        $display("axi %0d: W strb %08h", cycle, req_i.w.strb);
      if (trace && rsp_q.r_valid && req_i.r_ready) begin
        $display("axi %0d: R id %0d resp %0d last %0b", cycle, rsp_q.r.id, rsp_q.r.resp,
                 rsp_q.r.last);
      end
      if (trace && rsp_q.b_valid && req_i.b_ready)
        $display("axi %0d: B id %0d resp %0d", cycle, rsp_q.b.id, rsp_q.b.resp);

      since_reset++;
      unheld   = was_held && !hold;
      was_held = hold;
      if (req_i.ar_valid && rsp_q.ar_ready && first_ar_after < 0) first_ar_after = since_reset;

      // address and data acceptance
      if (req_i.ar_valid && rsp_q.ar_ready) begin
        burst_t b;
        b.ax = req_i.ar;
        b.beat = 0;
        b.delay = pick_delay();
        b.first_refill = 1'b0;
        for (int k = 0; k <= int'(req_i.ar.len) && k < 2; k++) begin
          word_t a;
          a = beat_addr(req_i.ar, k);
          for (int i = 0; i < 32; i++) b.data[k][8*i+:8] = rd8({a[31:5], 5'd0} + i);
        end
        if (req_i.ar.id == AXI_ID_REFILL) begin
          word_t line;
          line = {req_i.ar.addr[31:6], 6'd0};
          if (!refills.exists(line)) refills[line] = 0;
          refills[line]++;
          if (!refill_first_ar.exists(line)) begin
            refill_first_ar[line] = cycle;
            b.first_refill = 1'b1;
            if (refill_hold.exists(line)) b.delay += refill_hold[line];
          end
        end
        if (req_i.ar.id == AXI_ID_DATA) data_reads++;
        reads[req_i.ar.id[0]].push_back(b);
        outstanding_rd[req_i.ar.id[0]]++;
      end
      // data transfers go to the model in the order they are accepted
      if (lockstep_on && !stop_request) begin
        if (req_i.ar_valid && rsp_q.ar_ready && req_i.ar.id == AXI_ID_DATA)
          smg_dpi_bus(0, req_i.ar.addr, int'(req_i.ar.size), cycle);
        if (req_i.aw_valid && rsp_q.aw_ready) smg_dpi_bus(1, req_i.aw.addr, int'(req_i.aw.size), cycle);
      end

      if (req_i.aw_valid && rsp_q.aw_ready) begin
        writes.push_back(req_i.aw);
        outstanding_wr++;
        data_writes++;
      end
      if (req_i.w_valid && rsp_q.w_ready) wbeats.push_back(req_i.w);

      // read beats
      if (rsp_q.r_valid && req_i.r_ready) begin
        int id;
        id = int'(rsp_q.r.id[0]);
        reads[id][0].beat++;
        if (rsp_q.r.last && reads[id][0].first_refill) begin
          refill_first_end[{reads[id][0].ax.addr[31:6], 6'd0}] = cycle;
        end
        if (rsp_q.r.last) begin
          if (rsp_q.r.id == AXI_ID_DATA) pop_after_read(reads[id][0].ax);
          void'(reads[id].pop_front());
          outstanding_rd[id]--;
          reads_done++;
        end
        next.r_valid = 1'b0;
      end
      if (!next.r_valid) begin
        int cand[$];
        cand.delete();
        for (int id = 0; id < 2; id++) begin
          if (reads[id].size() != 0) begin
            if (reads[id][0].delay > 0) reads[id][0].delay--;
            else cand.push_back(id);
          end
        end
        if (cand.size() != 0 && !hold && ($urandom_range(
                99
            ) < ready_pct || eager_left > 0 || unheld)) begin
          int id;
          word_t a;
          axi_ax_t ax;
          id = cand[$urandom_range(cand.size()-1)];
          ax = reads[id][0].ax;
          a = beat_addr(ax, reads[id][0].beat);
          next.r_valid = 1'b1;
          next.r.id = ax.id;
          next.r.last = reads[id][0].beat == int'(ax.len);
          if (read_at_accept) next.r.data = reads[id][0].data[reads[id][0].beat];
          else for (int i = 0; i < 32; i++) next.r.data[8*i+:8] = rd8({a[31:5], 5'd0} + i);
          next.r.resp = is_err(a) ? (($urandom_range(3) == 0) ? AXI_RESP_DECERR : AXI_RESP_SLVERR) :
              AXI_RESP_OKAY;
          if (next.r.resp != AXI_RESP_OKAY) errors_sent++;
        end
      end

      // writes complete when their beat has arrived
      if (writes.size() != 0 && wbeats.size() != 0) begin
        axi_ax_t aw;
        axi_w_t  w;
        axi_b_t  b;
        aw = writes.pop_front();
        w = wbeats.pop_front();
        b.id = aw.id;
        b.resp = is_err(aw.addr) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        // strobes lie between the address and the end of its AxSIZE container
        for (int i = 0; i < 32; i++) begin
          if (w.strb[i] && (i < int'(aw.addr[4:0]) ||
                            i >= (int'(aw.addr[4:0]) >> aw.size << aw.size) + (1 << aw.size))) begin
            note_fail($sformatf(
                      "AXI master: write to %08h size %0d strobes %08h outside the transfer",
                      aw.addr,
                      aw.size,
                      w.strb
                      ));
            break;
          end
        end
        if (b.resp == AXI_RESP_OKAY) begin
          bus_write_t bw;
          for (int i = 0; i < 32; i++) begin
            if (w.strb[i]) mem[{aw.addr[31:5], 5'd0}+i] = w.data[8*i+:8];
          end
          bw.addr = aw.addr;
          bw.strb = w.strb;
          bw.data = w.data;
          bus_writes.push_back(bw);
        end else begin
          errors_sent++;
        end
        bresp.push_back(b);
        bdelay.push_back(pick_delay());
      end

      // write responses in order
      if (rsp_q.b_valid && req_i.b_ready) begin
        next.b_valid = 1'b0;
        outstanding_wr--;
        writes_done++;
      end
      if (!next.b_valid && bresp.size() != 0) begin
        if (bdelay[0] > 0) bdelay[0]--;
        else if (!hold && ($urandom_range(99) < ready_pct || eager_left > 0 || unheld)) begin
          next.b_valid = 1'b1;
          next.b = bresp.pop_front();
          void'(bdelay.pop_front());
        end
      end

      if (eager_left > 0) eager_left--;
      next.ar_ready = $urandom_range(99) < ready_pct || eager_left > 0;
      next.aw_ready = $urandom_range(99) < ready_pct || eager_left > 0;
      next.w_ready  = $urandom_range(99) < ready_pct || eager_left > 0;
      rsp_q <= next;
    end
  end

  assign busy = outstanding_rd[0] + outstanding_rd[1] + outstanding_wr != 0;

  // the master is quiet while in reset (the first edge of the run is skipped, as in the DMA checker)
  always @(posedge clk_i) begin
    if (!rst_ni && cycle > 0 && (req_i.ar_valid || req_i.aw_valid || req_i.w_valid)) begin
      note_fail($sformatf(
                "AXI master: AR/AW/W valid %0b%0b%0b while rst_ni is low",
                req_i.ar_valid,
                req_i.aw_valid,
                req_i.w_valid
                ));
    end
  end

  // single-beat writes
  always @(posedge clk_i) begin
    if (rst_ni && req_i.w_valid && rsp_q.w_ready && !req_i.w.last) begin
      note_fail("AXI master: WLAST missing on a single-beat write");
    end
  end

  // handshakes hold until accepted
  `SMG_ASSERT(ArHeld, req_i.ar_valid && !rsp_q.ar_ready |=> req_i.ar_valid && $stable(req_i.ar))
  `SMG_ASSERT(AwHeld, req_i.aw_valid && !rsp_q.aw_ready |=> req_i.aw_valid && $stable(req_i.aw))
  `SMG_ASSERT(WHeld, req_i.w_valid && !rsp_q.w_ready |=> req_i.w_valid && $stable(req_i.w))
  `SMG_ASSERT_KNOWN(ValidKnown, {req_i.ar_valid, req_i.aw_valid, req_i.w_valid, req_i.r_ready,
                                 req_i.b_ready})

  // refill: ID 0, wrapping two beats of 32 bytes, critical beat first
  `SMG_ASSERT(
      RefillShape,
      req_i.ar_valid && req_i.ar.id == AXI_ID_REFILL |-> req_i.ar.burst == AXI_BURST_WRAP && req_i.ar.len == 8'd1 && req_i.ar.size == 3'd5 && req_i.ar.addr[4:0] == 5'd0)

  // uncached data: ID 1, one beat of 4 to 32 bytes; the write strobes are checked per beat
  `SMG_ASSERT(
      DataReadShape,
      req_i.ar_valid && req_i.ar.id != AXI_ID_REFILL |-> req_i.ar.id == AXI_ID_DATA && req_i.ar.len == 8'd0 && req_i.ar.size inside {[3'd2 : 3'd5]})
  `SMG_ASSERT(
      DataWriteShape,
      req_i.aw_valid |-> req_i.aw.id == AXI_ID_DATA && req_i.aw.len == 8'd0 && req_i.aw.size inside {[3'd2 : 3'd5]})

  // data transfers, refills of the data cache among them, are INCR with ARPROT and AWPROT 0
  `SMG_ASSERT(DataReadBurst,
              req_i.ar_valid && req_i.ar.id == AXI_ID_DATA |-> req_i.ar.burst == AXI_BURST_INCR && req_i.ar.prot == '0)
  `SMG_ASSERT(DataWriteBurst, req_i.aw_valid |-> req_i.aw.burst == AXI_BURST_INCR && req_i.aw.prot == '0)

  // one transaction of each ID outstanding
  `SMG_ASSERT(OneRefill, req_i.ar_valid && req_i.ar.id == AXI_ID_REFILL |-> outstanding_rd[0] == 0)
  `SMG_ASSERT(
      OneData,
      (req_i.ar_valid && req_i.ar.id == AXI_ID_DATA) || req_i.aw_valid |-> outstanding_rd[1] + outstanding_wr == 0)

endmodule
