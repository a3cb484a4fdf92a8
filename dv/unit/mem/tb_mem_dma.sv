`timescale 1ns / 1ps

module tb_mem_dma;
  import smg_pkg::*;
  import smg_mem_pkg::*;

  localparam int unsigned BURSTS = 3000;
  // 512 beats a stream, of which cycles 64 to 383 are measured
  localparam int unsigned STREAM_BURSTS = 64;
  localparam int unsigned STREAM_SKIP = 64;
  localparam int unsigned STREAM_WINDOW = 320;
  // one page in each quarter of a bank, so that every RAM tile is used
  localparam word_t DMEM_PAGES[4] = '{32'h0000, 32'h5000, 32'hA000, 32'hF000};
  // rows that random traffic never writes, for the first accesses after a reset
  localparam word_t QUIET_ROWS = 32'h0003_8000;
  localparam word_t FIRST_WRITES = 32'h0003_8100;
  localparam int unsigned SHAPED_BURSTS = 6;
  // earliest first memory request after the AR handshake, and after the AW and first W handshakes
  localparam int unsigned READ_REQUEST_MIN = 4;
  localparam int unsigned WRITE_REQUEST_MIN = 5;
  localparam int unsigned MAX_POSITION = 8;

  logic clk = 1'b0;
  logic rst_n;
  bit started = 1'b0;
  int unsigned cycles = 0;
  always #1 clk = ~clk;

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  port_req_t [1:0] port_req;
  hb_vec_t [1:0] port_gnt;
  row_data_t [1:0][1:0] port_rdata;
  logic [1:0][1:0] port_rvalid;
  logic port_lost_dma;
  sq_req_t sq_req;
  hb_vec_t sq_gnt;
  hb_write_t [HALF_BANKS-1:0] hb_write;
  row_pair_t dma_rows;
  dma_req_t dma_req;
  logic dma_gnt;
  dma_rsp_t dma_rsp;
  row_chk_t [1:0][1:0] port_rchk;
  ecc_evt_t [1:0] ecc_evt;
  logic init_busy, dma_wr_err;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  tcm_req_t tcm_req;
  logic tcm_gnt;
  tcm_rsp_t tcm_rsp;

  assign sq_req = '0;

  smg_dmem u_dmem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_req_i     (port_req),
      .port_gnt_o     (port_gnt),
      .port_rdata_o   (port_rdata),
      .port_rvalid_o  (port_rvalid),
      .port_lost_dma_o(port_lost_dma),
      .sq_req_i       (sq_req),
      .sq_urgent_i    (1'b0),
      .sq_gnt_o       (sq_gnt),
      .dma_req_i      (dma_req),
      .dma_overlap_i  (1'b0),
      .dma_rows_o     (dma_rows),
      .dma_gnt_o      (dma_gnt),
      .dma_rsp_o      (dma_rsp),
      .hb_write_o     (hb_write),
      .ecc_ctrl_i     ('0),
      .init_start_i   (1'b0),
      .init_busy_o    (init_busy),
      .port_rchk_o    (port_rchk),
      .rep_i          ('0),
      .ecc_evt_o      (ecc_evt),
      .dma_wr_err_o   (dma_wr_err)
  );

  // with EN clear the memory reports nothing
  always @(negedge clk) begin
    if (rst_n) begin
      check(ecc_evt == '0 && !dma_wr_err && !init_busy && !dma_rsp.err,
            "no error report with EN clear");
    end
  end

  smg_dma_slave u_dma (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .port_rst_ni (rst_n),
      .axi_req_i   (axi_req),
      .axi_rsp_o   (axi_rsp),
      .dma_req_o   (dma_req),
      .dma_gnt_i   (dma_gnt),
      .dma_rsp_i   (dma_rsp),
      .dma_wr_err_i(dma_wr_err),
      .tcm_req_o   (tcm_req),
      .tcm_gnt_i   (tcm_gnt),
      .tcm_rsp_i   (tcm_rsp)
  );

  // models, written in grant order

  logic [7:0] mem[word_t];

  function automatic bit in_dmem(word_t a);
    return a < DMEM_SIZE;
  endfunction

  function automatic bit in_ptcm(word_t a);
    return a >= PTCM_BASE && a < PTCM_BASE + PTCM_SIZE;
  endfunction

  function automatic row_data_t row_of(word_t a);
    row_data_t d;
    for (int b = 0; b < ROW_BYTES; b++) begin
      word_t x = {a[31:5], 5'(b)};
      d[8*b+:8] = mem.exists(x) ? mem[x] : 8'hxx;
    end
    return d;
  endfunction

  function automatic void forget_row(word_t a);
    for (int b = 0; b < ROW_BYTES; b++) mem.delete({a[31:5], 5'(b)});
  endfunction

  // the program TCM arbiter: grants within three cycles, read data one cycle later
  int unsigned tcm_wait = 0;
  logic tcm_coin;
  assign tcm_gnt = tcm_req.valid && (tcm_wait == 3 || tcm_coin);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcm_rsp  <= '0;
      tcm_wait <= 0;
      tcm_coin <= 1'b0;
    end else begin
      tcm_coin <= $urandom_range(0, 2) == 0;
      tcm_rsp.valid <= 1'b0;
      if (tcm_req.valid && !tcm_gnt) tcm_wait <= tcm_wait + 1;
      else tcm_wait <= 0;
      if (tcm_gnt && !tcm_req.write) begin
        tcm_rsp.valid <= 1'b1;
        tcm_rsp.rdata <= row_of(PTCM_BASE + word_t'(tcm_req.addr));
      end
    end
  end

  // core ports read at random, to contend for the half-banks
  int unsigned p_core = 50;
  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      port_req[p] <= '0;
      port_req[p].even_row <= row_t'($urandom);
      port_req[p].odd_row <= row_t'($urandom);
      // at most one even and one odd half-bank, as a load asks
      if ($urandom_range(0, 99) < p_core) port_req[p].hb[2*$urandom_range(0, 3)] <= 1'b1;
      if ($urandom_range(0, 99) < p_core) port_req[p].hb[2*$urandom_range(0, 3)+1] <= 1'b1;
    end
  end

  // AXI master

  typedef struct {
    word_t addr;
    bmask_t strb;
    row_data_t data;
    bit last;
    int beat;
    bit decerr;
  } wbeat_t;
  typedef struct {
    word_t addr;
    logic [AXI_IDW-1:0] id;
    bit last;
    bit decerr;
    bit first;
  } rbeat_t;

  wbeat_t w_todo[$], w_mem[$];
  rbeat_t r_mem[$], r_axi[$];
  row_data_t r_data[$];
  typedef struct {
    logic [AXI_IDW-1:0] id;
    axi_resp_e resp;
  } bexp_t;
  bexp_t b_exp[$];
  axi_ax_t aw_todo[$], ar_todo[$];
  // top bit of every ID, flipped at each reset
  bit epoch = 1'b0;
  real write_rate, read_rate, long_write_rate, long_read_rate;

  int unsigned dma_wait = 0, dma_wait_max = 0, beats = 0, rmw_beats = 0, tcm_beats = 0;
  int unsigned w_beats = 0, r_beats = 0;

  function automatic word_t beat_addr(axi_ax_t ax, int i);
    word_t step = 1 << ax.size;
    word_t a = ax.addr;
    for (int k = 0; k < i; k++) begin
      if (ax.burst == AXI_BURST_WRAP) begin
        word_t wrap = step * (ax.len + 1);
        a = (a / wrap) * wrap + ((a + step) % wrap);
      end else if (ax.burst == AXI_BURST_INCR) begin
        a = (a / step) * step + step;
      end
    end
    return a;
  endfunction

  function automatic axi_ax_t make_ax(word_t addr, int len, int size, axi_burst_e burst);
    axi_ax_t ax = '0;
    ax.id = {epoch, 3'($urandom)};
    ax.addr = addr;
    ax.len = 8'(len);
    ax.size = 3'(size);
    ax.burst = burst;
    return ax;
  endfunction

  task automatic queue_write(word_t addr, int len, int size, axi_burst_e burst, bit partial);
    axi_ax_t ax = make_ax(addr, len, size, burst);
    bit decerr = !in_dmem(addr) && !in_ptcm(addr);
    aw_todo.push_back(ax);
    for (int i = 0; i <= len; i++) begin
      wbeat_t wb;
      word_t  a = beat_addr(ax, i);
      wb.addr   = a;
      wb.last   = (i == len);
      wb.beat   = i;
      wb.decerr = decerr;
      for (int k = 0; k < 8; k++) wb.data[32*k+:32] = $urandom;
      wb.strb = '0;
      for (int b = a % 32; b < (a % 32) + (1 << size) - (a % (1 << size)); b++) begin
        wb.strb[b] = partial ? $urandom_range(0, 1) : 1'b1;
      end
      w_todo.push_back(wb);
      if (!decerr) w_mem.push_back(wb);
    end
    b_exp.push_back('{ax.id, decerr ? AXI_RESP_DECERR : AXI_RESP_OKAY});
  endtask

  task automatic queue_read(word_t addr, int len, int size, axi_burst_e burst);
    axi_ax_t ax = make_ax(addr, len, size, burst);
    bit decerr = !in_dmem(addr) && !in_ptcm(addr);
    ar_todo.push_back(ax);
    for (int i = 0; i <= len; i++) begin
      rbeat_t rb;
      rb.addr = beat_addr(ax, i);
      rb.id = ax.id;
      rb.last = (i == len);
      rb.first = (i == 0);
      rb.decerr = decerr;
      r_axi.push_back(rb);
      if (!decerr) r_mem.push_back(rb);
    end
  endtask

  // channels may run back to back; gaps and backpressure unless at full rate
  bit full_rate = 1'b0;

  function automatic bit go(int unsigned gap_odds);
    return full_rate || $urandom_range(0, gap_odds) != 0;
  endfunction

  // Shaped phases place each gap at one beat position. W_VALID is low for w_gap_len cycles ahead
  // of beat w_gap_at of every write burst, AW and AR wait aw_gap and ar_gap cycles after each
  // handshake, and R_READY is low for r_drop_len cycles in which beat r_drop_at of a read burst is
  // presented. B_READY is high only while the next W beat is beat b_drop_at of its burst, so that
  // every B is taken at that position of the write stream, unless it has waited B_WAIT_MAX cycles.
  localparam int unsigned B_WAIT_MAX = 24;
  bit shaped = 1'b0;
  int w_gap_at = -1, w_gap_len = 0, aw_gap = 0, ar_gap = 0;
  int r_drop_at = -1, r_drop_len = 0, b_drop_at = -1;
  int w_gap_count = 0, aw_idle = 0, ar_idle = 0;
  int r_beat = 0, r_drop_count = 0, b_drop_count = 0;
  bit b_at_position = 1'b0;
  int w_beat_shown = -1;
  int unsigned b_take_seen[MAX_POSITION];
  int unsigned w_gap_seen[MAX_POSITION], r_drop_seen[MAX_POSITION], b_drop_seen[MAX_POSITION];

  // responses held low, then taken one at a time
  bit hold_b = 1'b0, hold_r = 1'b0;
  int take_b = 0, take_r = 0;

  // the queue heads are driven through a reset, so that they meet the first cycle after it
  bit present_in_reset = 1'b0;
  bit aw_hold = 1'b0;

  // handshake cycles of the bursts that reach memory, for the earliest first request
  int unsigned aw_accepts[$], w_accepts[$], ar_accepts[$];
  int unsigned w_before_aw = 0;

  axi_req_t master_req, probe_req;
  bit probing = 1'b0;
  assign axi_req = probing ? probe_req : master_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_req <= '0;
      w_gap_count = 0;
      aw_idle = 0;
      ar_idle = 0;
      r_beat = 0;
      r_drop_count = 0;
      b_drop_count = 0;
      if (present_in_reset) begin
        if (aw_todo.size() != 0) begin
          master_req.aw_valid <= 1'b1;
          master_req.aw <= aw_todo[0];
        end
        if (w_todo.size() != 0) begin
          master_req.w_valid <= 1'b1;
          master_req.w.data  <= w_todo[0].data;
          master_req.w.strb  <= w_todo[0].strb;
          master_req.w.last  <= w_todo[0].last;
        end
        if (ar_todo.size() != 0) begin
          master_req.ar_valid <= 1'b1;
          master_req.ar <= ar_todo[0];
        end
        master_req.b_ready <= 1'b1;
        master_req.r_ready <= 1'b1;
      end
    end else begin
      bit b_position;

      // write address
      if (master_req.aw_valid && axi_rsp.aw_ready) begin
        automatic axi_ax_t ax = aw_todo.pop_front();
        if (in_dmem(ax.addr) || in_ptcm(ax.addr)) aw_accepts.push_back(cycles);
        aw_idle = 0;
      end
      if (!master_req.aw_valid || axi_rsp.aw_ready) begin
        if (aw_todo.size() != 0 && !aw_hold && (shaped ? aw_idle >= aw_gap : go(3))) begin
          master_req.aw_valid <= 1'b1;
          master_req.aw <= aw_todo[0];
        end else begin
          master_req.aw_valid <= 1'b0;
          aw_idle++;
        end
      end

      // write data
      if (master_req.w_valid && axi_rsp.w_ready) begin
        automatic wbeat_t wb = w_todo.pop_front();
        if (wb.beat == 0 && !wb.decerr) w_accepts.push_back(cycles);
        if (aw_hold) w_before_aw++;
        w_gap_count = 0;
      end
      if (!master_req.w_valid || axi_rsp.w_ready) begin
        bit gap;
        gap = shaped ? w_todo.size() != 0 && w_todo[0].beat == w_gap_at && w_gap_count < w_gap_len
            : !go(4);
        if (w_todo.size() != 0 && !gap) begin
          master_req.w_valid <= 1'b1;
          master_req.w.data  <= w_todo[0].data;
          master_req.w.strb  <= w_todo[0].strb;
          master_req.w.last  <= w_todo[0].last;
        end else begin
          master_req.w_valid <= 1'b0;
          if (shaped && gap) begin
            w_gap_count++;
            w_gap_seen[w_gap_at]++;
          end
        end
      end

      // read address
      if (master_req.ar_valid && axi_rsp.ar_ready) begin
        automatic axi_ax_t ax = ar_todo.pop_front();
        if (in_dmem(ax.addr) || in_ptcm(ax.addr)) ar_accepts.push_back(cycles);
        ar_idle = 0;
      end
      if (!master_req.ar_valid || axi_rsp.ar_ready) begin
        if (ar_todo.size() != 0 && (shaped ? ar_idle >= ar_gap : go(3))) begin
          master_req.ar_valid <= 1'b1;
          master_req.ar <= ar_todo[0];
        end else begin
          master_req.ar_valid <= 1'b0;
          ar_idle++;
        end
      end

      // read data
      if (axi_rsp.r_valid && master_req.r_ready) begin
        r_beat = axi_rsp.r.last ? 0 : r_beat + 1;
        r_drop_count = 0;
        if (take_r > 0) take_r--;
      end else if (axi_rsp.r_valid && shaped && r_beat == r_drop_at) begin
        r_drop_count++;
        r_drop_seen[r_drop_at]++;
      end
      if (hold_r) master_req.r_ready <= take_r > 0;
      else if (shaped) master_req.r_ready <= !(r_beat == r_drop_at && r_drop_count < r_drop_len);
      else master_req.r_ready <= go(3);

      // write response
      if (axi_rsp.b_valid && master_req.b_ready) begin
        if (shaped && b_at_position) b_take_seen[b_drop_at]++;
        b_drop_count = 0;
        if (take_b > 0) take_b--;
      end else if (axi_rsp.b_valid) begin
        if (shaped && b_drop_at >= 0 && w_beat_shown >= 0) b_drop_seen[w_beat_shown]++;
        b_drop_count++;
      end
      w_beat_shown = w_todo.size() != 0 ? w_todo[0].beat : -1;
      b_at_position = b_drop_at >= 0 && w_todo.size() != 0 && w_todo[0].beat == b_drop_at;
      b_position = w_todo.size() == 0 || b_at_position;
      if (hold_b) master_req.b_ready <= take_b > 0;
      else if (shaped && b_drop_at >= 0)
        master_req.b_ready <= b_position || b_drop_count >= B_WAIT_MAX;
      else master_req.b_ready <= go(3);
    end
  end

  // Every input of the port is inverted for a moment in the middle of each cycle. The outputs
  // must not move, because port inputs reach only the registers of the slice.
  bit probe_on = 1'b1;
  int unsigned probes = 0;

  always @(negedge clk) begin
    if (rst_n && started && probe_on) begin
      axi_rsp_t rsp_before;
      dma_req_t dma_before;
      tcm_req_t tcm_before;
      #0.2;
      rsp_before = axi_rsp;
      dma_before = dma_req;
      tcm_before = tcm_req;
      probe_req = ~master_req;
      probing = 1'b1;
      #0.2;
      if (rst_n) begin
        probes++;
        check(
            {axi_rsp.aw_ready, axi_rsp.w_ready, axi_rsp.ar_ready} ===
                  {rsp_before.aw_ready, rsp_before.w_ready, rsp_before.ar_ready},
            $sformatf(
            "AW/W/AR ready %b%b%b before the inputs change, %b%b%b after",
            rsp_before.aw_ready,
            rsp_before.w_ready,
            rsp_before.ar_ready,
            axi_rsp.aw_ready,
            axi_rsp.w_ready,
            axi_rsp.ar_ready
            ));
        check(
            {axi_rsp.b_valid, axi_rsp.b, axi_rsp.r_valid, axi_rsp.r} ===
                  {rsp_before.b_valid, rsp_before.b, rsp_before.r_valid, rsp_before.r},
            "R and B do not follow the same cycle's port inputs");
        check(dma_req === dma_before && tcm_req === tcm_before,
              "memory requests do not follow the same cycle's port inputs");
      end
      probing = 1'b0;
    end
  end

  // memory ports: beats in order, models updated at the grant
  int unsigned recent_writes[word_t];
  int unsigned dma_asked = 0, tcm_asked = 0, request_cycle = 0;
  bit dma_pending = 1'b0, tcm_pending = 1'b0;
  int unsigned read_request_min = '1, write_request_min = '1, write_requests = 0;

  always @(posedge clk) begin
    if (!rst_n || !dma_req.valid || dma_gnt) dma_pending <= 1'b0;
    else dma_pending <= 1'b1;
    if (!rst_n || !tcm_req.valid || tcm_gnt) tcm_pending <= 1'b0;
    else tcm_pending <= 1'b1;
    if (!dma_pending) dma_asked <= cycles;
    if (!tcm_pending) tcm_asked <= cycles;
  end

  task automatic take_beat(bit write, word_t port_addr, bit tcm, bmask_t strb, row_data_t data);
    if (write) begin
      if (w_mem.size() == 0) begin
        check(1'b0, $sformatf("write beat at %h not expected", port_addr));
        return;
      end
      begin
        automatic wbeat_t wb = w_mem.pop_front();
        if (wb.beat == 0) begin
          if (aw_accepts.size() == 0 || w_accepts.size() == 0) check(1'b0, "write burst accepted");
          else begin
            automatic int unsigned aw_at = aw_accepts.pop_front();
            automatic int unsigned w_at = w_accepts.pop_front();
            // the earliest request is stated for an AW and first W taken in one cycle
            if (aw_at == w_at) begin
              write_requests++;
              if (request_cycle - aw_at < write_request_min)
                write_request_min = request_cycle - aw_at;
              check(request_cycle >= aw_at + WRITE_REQUEST_MIN, $sformatf(
                    "write at %h asked for at cycle %0d, AW and first W taken at %0d",
                    port_addr,
                    request_cycle,
                    aw_at
                    ));
            end
          end
        end
        check(wb.addr[31:5] == port_addr[31:5] && strb == wb.strb && data == wb.data, $sformatf(
              "write beat at %h expected %h", port_addr, wb.addr));
        for (int b = 0; b < ROW_BYTES; b++)
        if (wb.strb[b]) mem[{wb.addr[31:5], 5'(b)}] = wb.data[8*b+:8];
        if (!tcm) recent_writes[{wb.addr[31:5], 5'd0}] = cycles;
        if (!tcm && (wb.strb != '0)) begin
          for (int w = 0; w < 8; w++) begin
            if (wb.strb[4*w+:4] != 4'h0 && wb.strb[4*w+:4] != 4'hf) begin
              rmw_beats++;
              break;
            end
          end
        end
      end
    end else begin
      if (r_mem.size() == 0) begin
        check(1'b0, $sformatf("read beat at %h not expected", port_addr));
        return;
      end
      begin
        automatic rbeat_t rb = r_mem.pop_front();
        if (rb.first) begin
          if (ar_accepts.size() == 0) check(1'b0, "read burst accepted");
          else begin
            automatic int unsigned taken = ar_accepts.pop_front();
            if (request_cycle - taken < read_request_min) read_request_min = request_cycle - taken;
            check(request_cycle >= taken + READ_REQUEST_MIN, $sformatf(
                  "read at %h asked for at cycle %0d, AR taken at %0d",
                  port_addr,
                  request_cycle,
                  taken
                  ));
          end
        end
        check(rb.addr[31:5] == port_addr[31:5], $sformatf(
              "read beat at %h expected %h", port_addr, rb.addr));
        r_data.push_back(row_of(rb.addr));
      end
    end
  endtask

  // handshake counts, for the outstanding limit and the latencies
  int open_txn = 0;
  int unsigned aw_taken = 0, ar_taken = 0, b_taken = 0, r_taken = 0;
  int unsigned last_aw = 0, last_ar = 0, last_b_valid = 0, last_r_valid = 0, last_dma_write = 0;

  always @(posedge clk) begin
    if (!rst_n) dma_wait <= 0;
    if (rst_n && dma_req.valid) begin
      if (dma_gnt) begin
        beats++;
        dma_wait <= 0;
        if (dma_req.write) last_dma_write = cycles;
        request_cycle = dma_pending ? dma_asked : cycles;
        take_beat(dma_req.write, {14'd0, dma_req.hb[2:1], dma_req.row, dma_req.hb[0], 5'd0}, 1'b0,
                  dma_req.strb, dma_req.data);
      end else begin
        dma_wait <= dma_wait + 1;
        if (dma_wait + 1 > dma_wait_max) dma_wait_max <= dma_wait + 1;
        check(dma_wait + 1 <= 3, "DMA waited more than three cycles");
      end
    end
    if (rst_n && tcm_req.valid && tcm_gnt) begin
      beats++;
      tcm_beats++;
      request_cycle = tcm_pending ? tcm_asked : cycles;
      take_beat(tcm_req.write, PTCM_BASE + word_t'(tcm_req.addr), 1'b1, tcm_req.strb,
                tcm_req.wdata);
    end
    if (rst_n && axi_req.w_valid && axi_rsp.w_ready) w_beats++;
    if (rst_n && axi_rsp.r_valid && axi_req.r_ready) begin
      r_beats++;
      if (r_axi.size() == 0) check(1'b0, $sformatf("R id %h not expected", axi_rsp.r.id));
      else begin
        automatic rbeat_t rb = r_axi.pop_front();
        check(axi_rsp.r.id == rb.id && axi_rsp.r.last == rb.last, $sformatf(
              "R id %h last %0d expected %h %0d", axi_rsp.r.id, axi_rsp.r.last, rb.id, rb.last));
        if (rb.decerr) check(axi_rsp.r.resp == AXI_RESP_DECERR, "R decode error");
        else begin
          automatic row_data_t d = r_data.pop_front();
          check(!$isunknown(d) && axi_rsp.r.resp == AXI_RESP_OKAY && axi_rsp.r.data === d,
                $sformatf("R data at %h", rb.addr));
        end
      end
    end
    if (rst_n && axi_rsp.b_valid && axi_req.b_ready) begin
      if (b_exp.size() == 0) check(1'b0, $sformatf("B id %h not expected", axi_rsp.b.id));
      else begin
        automatic bexp_t e = b_exp.pop_front();
        check(axi_rsp.b.id == e.id && axi_rsp.b.resp == e.resp, $sformatf(
              "B id %h resp %0d expected %h %0d", axi_rsp.b.id, axi_rsp.b.resp, e.id, e.resp));
      end
    end
  end

  // At most eight transactions are open. With seven open only one address ready may be high, and
  // with eight neither, whatever the responses of the same cycle.
  bit w_ready_seen = 1'b0, w_taken_before = 1'b0;
  int unsigned last_b_taken = 0, last_r_taken = 0, first_w = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_txn = 0;
      w_ready_seen = 1'b0;
    end else begin
      int accepted, finished;
      accepted = int'(axi_req.aw_valid && axi_rsp.aw_ready) +
          int'(axi_req.ar_valid && axi_rsp.ar_ready);
      finished = int'(axi_rsp.b_valid && axi_req.b_ready) +
          int'(axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last);
      if (open_txn == DMA_OUTSTANDING) begin
        check(!axi_rsp.aw_ready && !axi_rsp.ar_ready, "AWREADY and ARREADY low with eight open");
      end
      if (open_txn == DMA_OUTSTANDING - 1) begin
        check(!(axi_rsp.aw_ready && axi_rsp.ar_ready), "one address ready with seven open");
      end
      check(open_txn + accepted <= DMA_OUTSTANDING, $sformatf(
            "%0d open and %0d accepted", open_txn, accepted));
      open_txn = open_txn + accepted - finished;
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        aw_taken++;
        last_aw = cycles;
      end
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        ar_taken++;
        last_ar = cycles;
      end
      if (axi_req.w_valid && axi_rsp.w_ready && first_w == 0) first_w = cycles;
      if (w_ready_seen && !axi_rsp.w_ready)
        check(w_taken_before, "WREADY falls only after a W handshake");
      w_ready_seen   = axi_rsp.w_ready;
      w_taken_before = axi_req.w_valid && axi_rsp.w_ready;
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        b_taken++;
        last_b_taken = cycles;
      end
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last) last_r_taken = cycles;
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last) r_taken++;
      if (axi_rsp.b_valid) last_b_valid = cycles;
      if (axi_rsp.r_valid) last_r_valid = cycles;
    end
  end

  // R and B stay put until taken
  axi_rsp_t rsp_held;
  bit r_waits = 1'b0, b_waits = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_waits = 1'b0;
      b_waits = 1'b0;
    end else begin
      if (r_waits) check(axi_rsp.r_valid && axi_rsp.r === rsp_held.r, "R held until taken");
      if (b_waits) check(axi_rsp.b_valid && axi_rsp.b === rsp_held.b, "B held until taken");
      r_waits  = axi_rsp.r_valid && !axi_req.r_ready;
      b_waits  = axi_rsp.b_valid && !axi_req.b_ready;
      rsp_held = axi_rsp;
    end
  end

  // no transfer and no memory request while rst_ni is low
  int unsigned reset_edges = 0;

  always @(posedge clk) begin
    if (!rst_n && started) begin
      reset_edges++;
      check(
          !axi_rsp.aw_ready && !axi_rsp.w_ready && !axi_rsp.ar_ready && !axi_rsp.b_valid &&
              !axi_rsp.r_valid && !dma_req.valid && !tcm_req.valid,
          $sformatf(
          "AW/W/AR ready %b%b%b, B/R valid %b%b, memory requests %b%b while rst_ni is low",
          axi_rsp.aw_ready,
          axi_rsp.w_ready,
          axi_rsp.ar_ready,
          axi_rsp.b_valid,
          axi_rsp.r_valid,
          dma_req.valid,
          tcm_req.valid
          ));
    end
  end

  // watchdog
  // A slave that stops answering would leave the issue loop and wait_idle() waiting, so the test
  // fails once outstanding traffic sees no handshake for STALL_LIMIT cycles, or at CYCLE_LIMIT.
  localparam int unsigned STALL_LIMIT = 2000;
  localparam int unsigned CYCLE_LIMIT = 400000;
  int unsigned stalled = 0;
  logic outstanding;
  logic handshake;

  assign outstanding = aw_todo.size() != 0 || w_todo.size() != 0 || ar_todo.size() != 0 ||
      r_axi.size() != 0 || b_exp.size() != 0;
  assign handshake = (axi_req.aw_valid && axi_rsp.aw_ready) ||
      (axi_req.w_valid && axi_rsp.w_ready) || (axi_req.ar_valid && axi_rsp.ar_ready) ||
      (axi_rsp.r_valid && axi_req.r_ready) || (axi_rsp.b_valid && axi_req.b_ready);

  task automatic hang(input string what);
    $display("FAIL %0t: %s after %0d cycles", $time, what, cycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_mem_dma hung");
  endtask

  always @(posedge clk) begin
    cycles  <= cycles + 1;
    stalled <= (!rst_n || !outstanding || handshake || hold_b || hold_r) ? 0 : stalled + 1;
    if (stalled == STALL_LIMIT) hang("no AXI handshake with traffic outstanding");
    if (cycles == CYCLE_LIMIT) hang("cycle limit reached");
  end

  // stimulus

  function automatic word_t page_of(int unsigned kind);
    if (kind < 45) return DMEM_PAGES[$urandom_range(0, 3)] + 32'h1_0000 * $urandom_range(0, 3);
    if (kind < 90) return PTCM_BASE + 32'h1000 * $urandom_range(0, 1);
    return 32'h4000_0000;
  endfunction

  task automatic random_burst();
    word_t a, page;
    int size, len;
    axi_burst_e  burst;
    int unsigned kind = $urandom_range(0, 99);
    size = $urandom_range(0, 2) == 0 ? $urandom_range(0, 4) : 5;
    case ($urandom_range(
        0, 5
    ))
      0: burst = AXI_BURST_WRAP;
      1: burst = AXI_BURST_FIXED;
      default: burst = AXI_BURST_INCR;
    endcase
    len = (burst == AXI_BURST_WRAP) ? (2 << $urandom_range(0, 2)) - 1 : $urandom_range(0, 15);
    // preloaded pages: two in data memory, one in the program TCM
    page = page_of(kind);
    a = page + $urandom_range(0, 4096 - ((len + 1) << size));
    if (burst != AXI_BURST_INCR) a = a & ~((1 << size) - 1);
    if ($urandom_range(0, 1)) queue_write(a, len, size, burst, $urandom_range(0, 2) == 0);
    else queue_read(a, len, size, burst);
  endtask

  // an aligned start for a burst of len + 1 beats inside the preloaded pages
  function automatic word_t shaped_addr(int len, int size);
    word_t page = page_of($urandom_range(0, 89));
    return page + (($urandom_range(0, 4096 - ((len + 1) << size))) & ~((1 << size) - 1));
  endfunction

  task automatic wait_idle(int unsigned limit);
    int unsigned guard = 0;
    while ((aw_todo.size() || w_todo.size() || ar_todo.size() || r_axi.size() || b_exp.size()) &&
           guard < limit) begin
      @(posedge clk);
      guard++;
    end
    check(guard < limit, "DMA traffic finished");
  endtask

  task automatic preload();
    for (int bank = 0; bank < 4; bank++) begin
      foreach (DMEM_PAGES[i]) begin
        for (word_t a = 0; a < 32'h1000; a += 256) begin
          queue_write(32'h1_0000 * bank + DMEM_PAGES[i] + a, 7, 5, AXI_BURST_INCR, 1'b0);
        end
      end
    end
    for (word_t a = 0; a < 32'h2000; a += 256)
      queue_write(PTCM_BASE + a, 7, 5, AXI_BURST_INCR, 1'b0);
    wait_idle(20000);
  endtask

  // back-to-back bursts of one length with the gaps of one shape, then all of them answered
  task automatic shaped_phase(int len);
    shaped = 1'b1;
    for (int i = 0; i < SHAPED_BURSTS; i++) begin
      int size = $urandom_range(0, 3) == 0 ? 2 : 5;
      queue_write(shaped_addr(len, size), len - 1, size, AXI_BURST_INCR, i % 3 == 1);
      queue_read(shaped_addr(len, size), len - 1, size, AXI_BURST_INCR);
    end
    wait_idle(5000);
    shaped = 1'b0;
    w_gap_at = -1;
    r_drop_at = -1;
    b_drop_at = -1;
    aw_gap = 0;
    ar_gap = 0;
  endtask

  // every beat position of bursts of 1, 2, 4 and 8 beats, with the core on the banks or not
  task automatic position_sweep();
    for (int len = 1; len <= MAX_POSITION; len *= 2) begin
      for (int at = 0; at < len; at++) begin
        for (int gap = 1; gap <= 3; gap++) begin
          p_core = (at + gap) % 2 == 0 ? 0 : 50;
          r_drop_at = at;
          r_drop_len = gap;
          b_drop_at = at;
          shaped_phase(len);
          w_gap_at  = at;
          w_gap_len = gap;
          shaped_phase(len);
        end
      end
      for (int gap = 0; gap <= len + 1; gap++) begin
        aw_gap = gap;
        ar_gap = len + 1 - gap;
        shaped_phase(len);
      end
    end
    p_core = 50;
  endtask

  // Eight transactions are taken with BREADY and RREADY low and a ninth and tenth wait, then each
  // goes in the cycle after one response is taken.
  task automatic limit_phase();
    int unsigned start;
    hold_b = 1'b1;
    hold_r = 1'b1;
    start  = aw_taken + ar_taken;
    for (int i = 0; i < 5; i++) begin
      queue_write(shaped_addr(1, 5), 0, 5, AXI_BURST_INCR, 1'b0);
      queue_read(shaped_addr(1, 5), 0, 5, AXI_BURST_INCR);
    end
    repeat (100) @(posedge clk);
    check(aw_taken + ar_taken - start == DMA_OUTSTANDING && open_txn == DMA_OUTSTANDING, $sformatf(
          "%0d transactions accepted with BREADY and RREADY low, %0d open",
          aw_taken + ar_taken - start,
          open_txn
          ));
    check(
        aw_todo.size() + ar_todo.size() == 2 && (aw_todo.size() == 0 || master_req.aw_valid) &&
              (ar_todo.size() == 0 || master_req.ar_valid),
        "a ninth and a tenth address wait");

    @(negedge clk) take_b = 1;
    repeat (50) @(posedge clk);
    check(
        aw_taken + ar_taken - start == DMA_OUTSTANDING + 1 &&
              (last_aw == last_b_taken + 1 || last_ar == last_b_taken + 1),
        $sformatf(
        "a ninth transaction taken in the cycle after a write response (%0d taken, AW %0d, AR %0d, B %0d)",
        aw_taken + ar_taken - start,
        last_aw,
        last_ar,
        last_b_taken
        ));
    @(negedge clk) take_r = 1;
    repeat (50) @(posedge clk);
    check(
        aw_taken + ar_taken - start == DMA_OUTSTANDING + 2 &&
              (last_aw == last_r_taken + 1 || last_ar == last_r_taken + 1),
        $sformatf(
        "a tenth transaction taken in the cycle after a read response (%0d taken, AW %0d, AR %0d, R %0d)",
        aw_taken + ar_taken - start,
        last_aw,
        last_ar,
        last_r_taken
        ));
    @(negedge clk);
    hold_b = 1'b0;
    hold_r = 1'b0;
    wait_idle(2000);
  endtask

  // Reset while bursts wait in the slice and the queues, at a random point of the cycle. The
  // master presents a write and a read throughout the reset, so they meet the first cycle after it.
  int unsigned resets = 0, full_resets = 0, first_accept_max = 0;

  task automatic reset_mid_traffic(bit fill);
    int unsigned held, release_cycle, aw_before, ar_before;
    word_t first_write;
    if (fill) begin
      hold_b = 1'b1;
      hold_r = 1'b1;
      for (int i = 0; i < 6; i++) begin
        queue_write(shaped_addr(4, 5), 3, 5, AXI_BURST_INCR, i % 2 == 1);
        queue_read(shaped_addr(4, 5), 3, 5, AXI_BURST_INCR);
      end
      held = 0;
      while (!(open_txn == DMA_OUTSTANDING && master_req.aw_valid && master_req.ar_valid) &&
             held < 500) begin
        @(posedge clk);
        held++;
      end
      check(held < 500, "eight open and two addresses waiting before the reset");
      full_resets++;
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end else begin
      repeat ($urandom_range(0, 30)) @(posedge clk);
    end

    #(0.1 * $urandom_range(1, 19));
    rst_n = 1'b0;
    resets++;
    #0.05;

    // writes not yet granted, or granted just before the reset, may not have landed
    foreach (w_mem[i]) forget_row(w_mem[i].addr);
    foreach (recent_writes[row]) if (cycles - recent_writes[row] < 4) forget_row(row);
    recent_writes.delete();
    aw_accepts.delete();
    w_accepts.delete();
    ar_accepts.delete();
    aw_todo.delete();
    w_todo.delete();
    ar_todo.delete();
    w_mem.delete();
    r_mem.delete();
    r_axi.delete();
    r_data.delete();
    b_exp.delete();
    hold_b = 1'b0;
    hold_r = 1'b0;
    take_b = 0;
    take_r = 0;
    epoch = !epoch;

    first_write = FIRST_WRITES + 64 * (resets % 16);
    queue_write(first_write, 1, 5, AXI_BURST_INCR, 1'b0);
    queue_read(QUIET_ROWS + 64 * (resets % 4), 1, 5, AXI_BURST_INCR);
    present_in_reset = 1'b1;
    repeat ($urandom_range(2, 5)) @(posedge clk);
    @(negedge clk);
    aw_before = aw_taken;
    ar_before = ar_taken;
    rst_n = 1'b1;
    present_in_reset = 1'b0;
    release_cycle = cycles;
    first_w = 0;
    wait_idle(500);
    check(aw_taken == aw_before + 1 && ar_taken == ar_before + 1,
          "the write and read of the first cycle after the reset are each taken once");
    if (last_aw - release_cycle > first_accept_max) first_accept_max = last_aw - release_cycle;
    if (last_ar - release_cycle > first_accept_max) first_accept_max = last_ar - release_cycle;
    check(
        last_aw == release_cycle + 1 && last_ar == release_cycle + 1 &&
              first_w == release_cycle + 1,
        $sformatf(
        "AW, AR and W presented through the reset taken %0d, %0d and %0d cycles after release, expected 1",
        last_aw - release_cycle,
        last_ar - release_cycle,
        first_w - release_cycle
        ));
    queue_read(first_write, 1, 5, AXI_BURST_INCR);
    wait_idle(500);
    preload();
  endtask

  // W beats of a burst presented before its AW: two fill the W slice and the rest wait
  task automatic write_data_first();
    aw_hold = 1'b1;
    w_before_aw = 0;
    repeat (5) @(posedge clk);
    queue_write(shaped_addr(4, 5), 3, 5, AXI_BURST_INCR, 1'b0);
    repeat (20) @(posedge clk);
    check(w_before_aw == 2 && master_req.w_valid && !axi_rsp.w_ready, $sformatf(
          "%0d W beats taken ahead of their address, expected 2", w_before_aw));
    @(negedge clk) aw_hold = 1'b0;
    wait_idle(200);
  endtask

  // latency of a lone access on idle banks, from the address handshake
  int unsigned read_latency, write_latency, b_latency;

  task automatic measure_latency();
    word_t a = 32'h0002_0400;
    p_core = 0;
    repeat (10) @(posedge clk);
    queue_read(a, 0, 5, AXI_BURST_INCR);
    wait_idle(200);
    read_latency = last_r_valid - last_ar;
    repeat (10) @(posedge clk);
    queue_write(a, 0, 5, AXI_BURST_INCR, 1'b0);
    wait_idle(200);
    write_latency = last_dma_write - last_aw;
    b_latency = last_b_valid - last_aw;
    $display("lone access: first R beat %0d cycles after AR, write granted %0d and B %0d after AW",
             read_latency, write_latency, b_latency);
    $display(
        "earliest first request at memory: %0d cycles after AR, %0d after AW and first W in one cycle (%0d such writes)",
        read_request_min, write_request_min, write_requests);
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n   = 1'b1;
    started = 1'b1;
    for (int i = 0; i < 4; i++) queue_write(QUIET_ROWS + 64 * i, 1, 5, AXI_BURST_INCR, 1'b0);
    preload();

    position_sweep();
    limit_phase();
    write_data_first();

    for (int i = 0; i < BURSTS; i++) begin
      while (aw_todo.size() + ar_todo.size() > 6) @(posedge clk);
      if (i % 300 == 0) p_core = $urandom_range(0, 100);
      random_burst();
      if (i % 500 == 499) reset_mid_traffic(i % 1000 == 999);
    end
    wait_idle(50000);

    // streaming at full rate into one bank with the core elsewhere, measured in a window that
    // starts once the stream is running and ends before it drains
    full_rate = 1'b1;
    p_core = 0;
    repeat (10) @(posedge clk);
    for (int i = 0; i < STREAM_BURSTS; i++)
    queue_write(32'h2_0000 + 256 * (i % 8), 7, 5, AXI_BURST_INCR, 1'b0);
    repeat (STREAM_SKIP) @(posedge clk);
    begin
      automatic int unsigned start_beats = w_beats;
      repeat (STREAM_WINDOW) @(posedge clk);
      write_rate = real'(w_beats - start_beats) / real'(STREAM_WINDOW);
    end
    wait_idle(5000);
    for (int i = 0; i < STREAM_BURSTS; i++)
    queue_read(32'h2_0000 + 256 * (i % 8), 7, 5, AXI_BURST_INCR);
    repeat (STREAM_SKIP) @(posedge clk);
    begin
      automatic int unsigned start_beats = r_beats;
      repeat (STREAM_WINDOW) @(posedge clk);
      read_rate = real'(r_beats - start_beats) / real'(STREAM_WINDOW);
    end
    wait_idle(5000);

    // the same with 16-beat bursts
    for (int i = 0; i < STREAM_BURSTS / 2; i++)
    queue_write(32'h2_0000 + 512 * (i % 8), 15, 5, AXI_BURST_INCR, 1'b0);
    repeat (STREAM_SKIP) @(posedge clk);
    begin
      automatic int unsigned start_beats = w_beats;
      repeat (STREAM_WINDOW) @(posedge clk);
      long_write_rate = real'(w_beats - start_beats) / real'(STREAM_WINDOW);
    end
    wait_idle(5000);
    for (int i = 0; i < STREAM_BURSTS / 2; i++)
    queue_read(32'h2_0000 + 512 * (i % 8), 15, 5, AXI_BURST_INCR);
    repeat (STREAM_SKIP) @(posedge clk);
    begin
      automatic int unsigned start_beats = r_beats;
      repeat (STREAM_WINDOW) @(posedge clk);
      long_read_rate = real'(r_beats - start_beats) / real'(STREAM_WINDOW);
    end
    wait_idle(5000);
    measure_latency();
    full_rate = 1'b0;
    $display(
        "streaming: %.3f write beats and %.3f read beats a cycle in 8-beat bursts, %.3f and %.3f in 16-beat bursts, over %0d cycles",
        write_rate, read_rate, long_write_rate, long_read_rate, STREAM_WINDOW);
    check(write_rate == 1.0 && read_rate == 1.0 && long_write_rate == 1.0 && long_read_rate == 1.0,
          "DMA streams one beat a cycle");

    $display("beats %0d (program TCM %0d, read-modify-write %0d), longest DMA wait %0d", beats,
             tcm_beats, rmw_beats, dma_wait_max);
    check(dma_wait_max == 3 && rmw_beats > 50 && tcm_beats > 100, "coverage of waits and beats");
    check(read_request_min != '1 && write_requests >= 20, "coverage of first requests");
    $display(
        "%0d resets (%0d with eight open), %0d cycles in reset, first access taken at most %0d cycles after release",
        resets, full_resets, reset_edges, first_accept_max);
    check(resets == 6 && full_resets == 3 && reset_edges >= 12, "coverage of resets");
    for (int k = 0; k < MAX_POSITION; k++) begin
      check(w_gap_seen[k] > 0 && r_drop_seen[k] > 0 && b_drop_seen[k] > 0 && b_take_seen[k] > 0,
            $sformatf(
            "coverage of beat position %0d: W gaps %0d, R drops %0d, B drops %0d and takes %0d",
            k,
            w_gap_seen[k],
            r_drop_seen[k],
            b_drop_seen[k],
            b_take_seen[k]
            ));
    end
    $display("%0d mid-cycle probes of the port inputs", probes);
    $display("%0d cycles", cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_dma failed");
    $finish;
  end

endmodule
