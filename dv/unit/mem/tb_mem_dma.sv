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

  logic clk = 1'b0;
  logic rst_n;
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
  } wbeat_t;
  typedef struct {
    word_t addr;
    logic [AXI_IDW-1:0] id;
    bit last;
    bit decerr;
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
  real write_rate, read_rate;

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
      wb.addr = a;
      wb.last = (i == len);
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_req <= '0;
    end else begin
      if (!axi_req.aw_valid || axi_rsp.aw_ready) begin
        if (axi_req.aw_valid) void'(aw_todo.pop_front());
        axi_req.aw_valid <= aw_todo.size() != 0 && go(3);
        if (aw_todo.size() != 0) axi_req.aw <= aw_todo[0];
      end
      if (!axi_req.w_valid || axi_rsp.w_ready) begin
        if (axi_req.w_valid) void'(w_todo.pop_front());
        axi_req.w_valid <= w_todo.size() != 0 && go(4);
        if (w_todo.size() != 0) begin
          axi_req.w.data <= w_todo[0].data;
          axi_req.w.strb <= w_todo[0].strb;
          axi_req.w.last <= w_todo[0].last;
        end
      end
      if (!axi_req.ar_valid || axi_rsp.ar_ready) begin
        if (axi_req.ar_valid) void'(ar_todo.pop_front());
        axi_req.ar_valid <= ar_todo.size() != 0 && go(3);
        if (ar_todo.size() != 0) axi_req.ar <= ar_todo[0];
      end
      axi_req.b_ready <= go(3);
      axi_req.r_ready <= go(3);
    end
  end

  // memory ports: beats in order, models updated at the grant
  task automatic take_beat(bit write, word_t port_addr, bit tcm, bmask_t strb, row_data_t data);
    if (write) begin
      if (w_mem.size() == 0) begin
        check(1'b0, "write beat not expected");
        return;
      end
      begin
        automatic wbeat_t wb = w_mem.pop_front();
        check(wb.addr[31:5] == port_addr[31:5] && strb == wb.strb && data == wb.data, $sformatf(
              "write beat at %h expected %h", port_addr, wb.addr));
        for (int b = 0; b < ROW_BYTES; b++)
        if (wb.strb[b]) mem[{wb.addr[31:5], 5'(b)}] = wb.data[8*b+:8];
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
        check(1'b0, "read beat not expected");
        return;
      end
      begin
        automatic rbeat_t rb = r_mem.pop_front();
        check(rb.addr[31:5] == port_addr[31:5], $sformatf(
              "read beat at %h expected %h", port_addr, rb.addr));
        r_data.push_back(row_of(rb.addr));
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) dma_wait <= 0;
    if (rst_n && dma_req.valid) begin
      if (dma_gnt) begin
        beats++;
        dma_wait <= 0;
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
      take_beat(tcm_req.write, PTCM_BASE + word_t'(tcm_req.addr), 1'b1, tcm_req.strb,
                tcm_req.wdata);
    end
    if (rst_n && axi_req.w_valid && axi_rsp.w_ready) w_beats++;
    if (rst_n && axi_rsp.r_valid && axi_req.r_ready) begin
      r_beats++;
      if (r_axi.size() == 0) check(1'b0, "R beat not expected");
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
      if (b_exp.size() == 0) check(1'b0, "B not expected");
      else begin
        automatic bexp_t e = b_exp.pop_front();
        check(axi_rsp.b.id == e.id && axi_rsp.b.resp == e.resp, "B response");
      end
    end
  end

  // watchdog
  // A slave that stops answering would leave the issue loop and wait_idle() waiting, so the test
  // fails once outstanding traffic sees no handshake for STALL_LIMIT cycles, or at CYCLE_LIMIT.
  localparam int unsigned STALL_LIMIT = 2000;
  localparam int unsigned CYCLE_LIMIT = 250000;
  int unsigned cycles = 0;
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
    stalled <= (!rst_n || !outstanding || handshake) ? 0 : stalled + 1;
    if (stalled == STALL_LIMIT) hang("no AXI handshake with traffic outstanding");
    if (cycles == CYCLE_LIMIT) hang("cycle limit reached");
  end

  // stimulus

  word_t rows_written[$];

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
    if (kind < 45) page = DMEM_PAGES[$urandom_range(0, 3)] + 32'h1_0000 * $urandom_range(0, 3);
    else if (kind < 90) page = PTCM_BASE + 32'h1000 * $urandom_range(0, 1);
    else page = 32'h4000_0000;
    a = page + $urandom_range(0, 4096 - ((len + 1) << size));
    if (burst != AXI_BURST_INCR) a = a & ~((1 << size) - 1);
    if ($urandom_range(0, 1)) queue_write(a, len, size, burst, $urandom_range(0, 2) == 0);
    else queue_read(a, len, size, burst);
  endtask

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

  // reset with traffic in flight; the master is reset with the slave
  task automatic reset_mid_traffic();
    int unsigned quiet;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    check(
        !axi_rsp.aw_ready && !axi_rsp.w_ready && !axi_rsp.ar_ready && !axi_rsp.b_valid &&
              !axi_rsp.r_valid,
        "no transfer during reset");
    aw_todo.delete();
    w_todo.delete();
    ar_todo.delete();
    w_mem.delete();
    r_mem.delete();
    r_axi.delete();
    r_data.delete();
    b_exp.delete();
    mem.delete();
    epoch = !epoch;
    rst_n = 1'b1;
    // nothing from before the reset is answered or reaches memory
    quiet = 0;
    repeat (10) begin
      @(negedge clk);
      if (dma_req.valid || tcm_req.valid || axi_rsp.b_valid || axi_rsp.r_valid) quiet++;
    end
    check(quiet == 0, "activity after reset from before it");
    preload();
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    preload();
    for (int i = 0; i < BURSTS; i++) begin
      while (aw_todo.size() + ar_todo.size() > 6) @(posedge clk);
      if (i % 300 == 0) p_core = $urandom_range(0, 100);
      random_burst();
      if (i % 1000 == 999) begin
        repeat ($urandom_range(0, 30)) @(posedge clk);
        reset_mid_traffic();
      end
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
    $display("streaming: %.3f write beats and %.3f read beats a cycle over %0d cycles", write_rate,
             read_rate, STREAM_WINDOW);
    check(write_rate == 1.0 && read_rate == 1.0, "DMA streams one beat a cycle");
    $display("beats %0d (program TCM %0d, read-modify-write %0d), longest DMA wait %0d", beats,
             tcm_beats, rmw_beats, dma_wait_max);
    check(dma_wait_max == 3 && rmw_beats > 50 && tcm_beats > 100, "coverage of waits and beats");
    $display("%0d cycles", cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_dma failed");
    $finish;
  end

endmodule
