`timescale 1ns / 1ps

module tb_dma_ecc;
  import smg_pkg::*;
  import smg_mem_pkg::*;

  localparam int unsigned TRANSACTIONS = 3000;
  localparam word_t HOLE_BASE = DMEM_BASE + DMEM_SIZE;
  localparam int unsigned MERGE_DELAY = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  axi_req_t axi_req = '0;
  axi_rsp_t axi_rsp;
  dma_req_t dma_req;
  logic dma_gnt;
  dma_rsp_t dma_rsp;
  logic dma_wr_err;
  tcm_req_t tcm_req;

  int passed = 0;
  int failed = 0;
  int unsigned cycle = 0;
  int seed = 1;
  bit memory_seeded = 1'b0;
  bit master_seeded = 1'b0;

  always #1 clk = ~clk;
  always @(negedge clk) cycle++;

  smg_dma_slave u_dut (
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
      .tcm_gnt_i   (1'b0),
      .tcm_rsp_i   ('0)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // code of one word, from the parity-check columns
  function automatic ecc_t code_of(word_t data);
    ecc_t check = '0;
    for (int i = 0; i < XLEN; i++) if (data[i]) check ^= ECC_COL[i];
    return check;
  endfunction

  // expected beats and responses, filled in as the memory grants the beats

  typedef struct {
    logic [AXI_IDW-1:0] id;
    bit                 last;
    bit                 decerr;
    word_t              addr;
    bmask_t             strb;
    bit                 granted;
    bit                 err;
    row_data_t          data;
  } rexp_t;

  typedef struct {
    int        burst;
    word_t     addr;
    bmask_t    strb;
    row_data_t data;
  } wexp_t;

  typedef struct {
    logic [AXI_IDW-1:0] id;
    bit                 decerr;
    bit                 err;
    int unsigned        merge_cycle;
    bit                 merged;
  } bexp_t;

  rexp_t r_exp[int];
  int r_head = 0, r_tail = 0;
  int r_dmem[$];
  wexp_t w_dmem[$];
  bexp_t b_exp[int];
  int b_head = 0, b_tail = 0;

  int unsigned words_checked = 0, merges = 0, merge_errs = 0, read_errs = 0;
  int unsigned r_slverr = 0, r_decerr = 0, b_slverr = 0, b_decerr = 0, narrow_reads = 0;

  // behavioural data memory: grants at random, read data two cycles after the grant, a chosen
  // merge reports an uncorrectable word two cycles after its grant and leaves its partial words
  row_data_t mem[int];
  logic coin;
  int err_pct = 20;

  function automatic int key_of(dma_req_t req);
    return int'({req.hb, req.row});
  endfunction

  function automatic row_data_t mem_row(int key);
    if (!mem.exists(key)) mem[key] = {8{$urandom}};
    return mem[key];
  endfunction

  assign dma_gnt = dma_req.valid && coin;

  dma_rsp_t [MERGE_DELAY-1:0] rsp_pipe;
  logic [MERGE_DELAY-1:0] wr_err_pipe;

  assign dma_rsp = rsp_pipe[MERGE_DELAY-1];
  assign dma_wr_err = wr_err_pipe[MERGE_DELAY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pipe <= '0;
      wr_err_pipe <= '0;
      coin <= 1'b0;
    end else begin
      dma_rsp_t rsp;
      logic wr_err;
      if (!memory_seeded) process::self().srandom(seed * 3 + 1);
      memory_seeded = 1'b1;
      rsp = '0;
      wr_err = 1'b0;
      coin <= $urandom_range(0, 99) < 60;
      if (dma_req.valid && dma_gnt && !dma_req.write) grant_read(rsp);
      if (dma_req.valid && dma_gnt && dma_req.write) grant_write(wr_err);
      rsp_pipe <= {rsp_pipe[MERGE_DELAY-2:0], rsp};
      wr_err_pipe <= {wr_err_pipe[MERGE_DELAY-2:0], wr_err};
    end
  end

  task automatic grant_read(output dma_rsp_t rsp);
    int seq;
    row_data_t row;
    if (r_dmem.size() == 0) begin
      check(1'b0, "read granted that was never asked for");
      rsp = '0;
      return;
    end
    seq = r_dmem.pop_front();
    check(
        dma_req.hb == {r_exp[seq].addr[17:16], r_exp[seq].addr[5]} &&
          dma_req.row == r_exp[seq].addr[15:6],
        $sformatf(
        "read beat at hb %0d row %0d, expected address %h", dma_req.hb, dma_req.row, r_exp[seq].addr
        ));
    check(dma_req.strb == r_exp[seq].strb, $sformatf(
          "read beat at %h size strobes %h, expected %h",
          r_exp[seq].addr,
          dma_req.strb,
          r_exp[seq].strb
          ));
    row = mem_row(key_of(dma_req));
    r_exp[seq].granted = 1'b1;
    r_exp[seq].err = $urandom_range(0, 99) < err_pct;
    r_exp[seq].data = row;
    if (r_exp[seq].err) read_errs++;
    rsp.valid = 1'b1;
    rsp.err   = r_exp[seq].err;
    rsp.data  = row;
  endtask

  task automatic grant_write(output logic wr_err);
    wexp_t beat;
    row_data_t row;
    bit merge;
    wr_err = 1'b0;
    if (w_dmem.size() == 0) begin
      check(1'b0, "write granted that was never asked for");
      return;
    end
    beat = w_dmem.pop_front();
    check(
        dma_req.hb == {beat.addr[17:16], beat.addr[5]} && dma_req.row == beat.addr[15:6] &&
          dma_req.strb == beat.strb && dma_req.data == beat.data,
        $sformatf(
        "write beat at hb %0d row %0d, expected address %h", dma_req.hb, dma_req.row, beat.addr));

    // check bits of every whole word
    merge = 1'b0;
    for (int w = 0; w < ROW_WORDS; w++) begin
      if (&beat.strb[w*4+:4]) begin
        check(dma_req.check[w] == code_of(beat.data[w*XLEN+:XLEN]), $sformatf(
              "check bits %h of word %0d of the beat at %h, code %h",
              dma_req.check[w],
              w,
              beat.addr,
              code_of(
                  beat.data[w*XLEN+:XLEN]
              )
              ));
        words_checked++;
      end else if (|beat.strb[w*4+:4]) begin
        merge = 1'b1;
      end
    end

    row = mem_row(key_of(dma_req));
    if (merge) begin
      merges++;
      wr_err = $urandom_range(0, 99) < err_pct;
      b_exp[beat.burst].merged = 1'b1;
      b_exp[beat.burst].merge_cycle = cycle;
      if (wr_err) begin
        merge_errs++;
        b_exp[beat.burst].err = 1'b1;
      end
    end
    for (int b = 0; b < ROW_BYTES; b++) begin
      if (beat.strb[b] && !(wr_err && !(&beat.strb[(b/4)*4+:4]))) row[b*8+:8] = beat.data[b*8+:8];
    end
    mem[key_of(dma_req)] = row;
  endtask

  // AXI master

  axi_ax_t aw_todo[$], ar_todo[$];
  axi_w_t w_todo[$];

  function automatic bit in_dmem(word_t addr);
    return addr >= DMEM_BASE && addr < DMEM_BASE + DMEM_SIZE;
  endfunction

  function automatic word_t beat_addr(axi_ax_t ax, int i);
    word_t step = 1 << ax.size;
    word_t a = ax.addr;
    for (int k = 0; k < i; k++) begin
      if (ax.burst == AXI_BURST_WRAP) begin
        word_t span = step * (ax.len + 1);
        a = (a / span) * span + ((a % span) / step * step + step) % span;
      end else begin
        a = (a / step) * step + step;
      end
    end
    return a;
  endfunction

  // bytes of the bus that a beat at addr of 2**size bytes carries
  function automatic bmask_t lanes(word_t addr, int size);
    bmask_t m;
    word_t  step = 1 << size;
    word_t  row_base = addr & ~word_t'(ROW_BYTES - 1);
    for (int b = 0; b < ROW_BYTES; b++) begin
      word_t a = row_base + word_t'(b);
      m[b] = a >= addr && a < (addr / step) * step + step;
    end
    return m;
  endfunction

  function automatic bmask_t random_strobes();
    bmask_t s;
    case ($urandom_range(
        0, 3
    ))
      0: s = '1;
      1: for (int w = 0; w < ROW_WORDS; w++) s[w*4+:4] = $urandom_range(0, 1) ? 4'hF : 4'h0;
      2: s = {$urandom, $urandom};
      default: begin
        s = '1;
        s[$urandom_range(0, ROW_BYTES-1)] = 1'b0;
      end
    endcase
    return s;
  endfunction

  // a start in the data memory, near its end or in the hole behind it
  function automatic word_t random_start(int beats, int size);
    int pick = $urandom_range(0, 19);
    if (pick == 0) return HOLE_BASE + word_t'($urandom_range(0, 255) * 32);
    if (pick == 1) return HOLE_BASE - word_t'($urandom_range(1, beats) << size);
    return DMEM_BASE + word_t'($urandom_range(0, DMEM_SIZE / 32 - 9) * 32);
  endfunction

  function automatic bit burst_hole(axi_ax_t ax);
    word_t step = 1 << ax.size;
    word_t last = (ax.addr / step) * step + (word_t'(ax.len) + 1) * step - 1;
    return !in_dmem(ax.addr) || !in_dmem(last);
  endfunction

  task automatic queue_write();
    axi_ax_t ax = '0;
    bexp_t   b = '{default: 0};
    ax.id = AXI_IDW'($urandom);
    ax.len = 8'($urandom_range(0, 7));
    ax.size = 3'd5;
    ax.burst = AXI_BURST_INCR;
    ax.addr = random_start(ax.len + 1, 5);
    b.id = ax.id;
    b.decerr = burst_hole(ax);
    b_exp[b_tail] = b;
    for (int i = 0; i <= ax.len; i++) begin
      axi_w_t wb;
      wexp_t  e;
      wb.data = {8{$urandom}};
      wb.strb = random_strobes();
      wb.last = i == ax.len;
      w_todo.push_back(wb);
      if (!b.decerr) begin
        e.burst = b_tail;
        e.addr  = beat_addr(ax, i);
        e.strb  = wb.strb;
        e.data  = wb.data;
        w_dmem.push_back(e);
      end
    end
    b_tail++;
    aw_todo.push_back(ax);
  endtask

  task automatic queue_read();
    axi_ax_t ax = '0;
    bit hole;
    ax.id   = AXI_IDW'($urandom);
    ax.size = 3'($urandom_range(2, 5));
    if ($urandom_range(0, 3) == 0) begin
      ax.burst = AXI_BURST_WRAP;
      ax.len = 8'((1 << $urandom_range(1, 3)) - 1);
      ax.addr = random_start(ax.len + 1, ax.size) +
          word_t'($urandom_range(0, 31) & ~((1 << ax.size) - 1));
    end else begin
      ax.burst = AXI_BURST_INCR;
      ax.len   = 8'($urandom_range(0, 7));
      ax.addr  = random_start(ax.len + 1, ax.size) + word_t'($urandom_range(0, 31) & ~3);
    end
    hole = ax.burst == AXI_BURST_INCR ? burst_hole(ax) : !in_dmem(ax.addr);
    if (ax.size != 3'd5) narrow_reads++;
    for (int i = 0; i <= ax.len; i++) begin
      rexp_t r = '{default: 0};
      r.id = ax.id;
      r.last = i == ax.len;
      r.decerr = hole;
      r.addr = beat_addr(ax, i);
      r.strb = lanes(r.addr, ax.size);
      r_exp[r_tail] = r;
      if (!hole) r_dmem.push_back(r_tail);
      r_tail++;
    end
    ar_todo.push_back(ax);
  endtask

  // channel drivers, each with its own random stalls
  always @(posedge clk) begin
    if (!master_seeded) process::self().srandom(seed * 3 + 2);
    master_seeded = 1'b1;
    if (rst_n) begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) void'(aw_todo.pop_front());
      if (axi_req.w_valid && axi_rsp.w_ready) void'(w_todo.pop_front());
      if (axi_req.ar_valid && axi_rsp.ar_ready) void'(ar_todo.pop_front());
      if (axi_rsp.r_valid && axi_req.r_ready) check_r();
      if (axi_rsp.b_valid && axi_req.b_ready) check_b();
    end
    axi_req.aw_valid <= 1'b0;
    axi_req.w_valid  <= 1'b0;
    axi_req.ar_valid <= 1'b0;
    #0.1;
    if (aw_todo.size() > 0 && $urandom_range(0, 3) != 0) begin
      axi_req.aw_valid <= 1'b1;
      axi_req.aw <= aw_todo[0];
    end
    if (w_todo.size() > 0 && $urandom_range(0, 3) != 0) begin
      axi_req.w_valid <= 1'b1;
      axi_req.w <= w_todo[0];
    end
    if (ar_todo.size() > 0 && $urandom_range(0, 3) != 0) begin
      axi_req.ar_valid <= 1'b1;
      axi_req.ar <= ar_todo[0];
    end
    axi_req.r_ready <= $urandom_range(0, 3) != 0;
    axi_req.b_ready <= $urandom_range(0, 3) != 0;
  end

  task automatic check_r();
    rexp_t r;
    axi_resp_e resp;
    if (r_head == r_tail) begin
      check(1'b0, "R beat that was never asked for");
      return;
    end
    r = r_exp[r_head];
    r_exp.delete(r_head);
    r_head++;
    resp = r.decerr ? AXI_RESP_DECERR : r.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    check(r.decerr || r.granted, $sformatf("R beat at %h before its grant", r.addr));
    check(axi_rsp.r.id == r.id && axi_rsp.r.last == r.last && axi_rsp.r.resp == resp, $sformatf(
          "R at %h: id %h last %0b resp %s, expected id %h last %0b resp %s",
          r.addr,
          axi_rsp.r.id,
          axi_rsp.r.last,
          axi_rsp.r.resp.name(),
          r.id,
          r.last,
          resp.name()
          ));
    check(axi_rsp.r.data == (r.decerr ? '0 : r.data), $sformatf("R data at %h", r.addr));
    if (resp == AXI_RESP_SLVERR) r_slverr++;
    if (resp == AXI_RESP_DECERR) r_decerr++;
  endtask

  task automatic check_b();
    bexp_t b;
    axi_resp_e resp;
    if (b_head == b_tail) begin
      check(1'b0, "B that was never asked for");
      return;
    end
    b = b_exp[b_head];
    b_exp.delete(b_head);
    b_head++;
    resp = b.decerr ? AXI_RESP_DECERR : b.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    check(axi_rsp.b.id == b.id && axi_rsp.b.resp == resp, $sformatf(
          "B id %h resp %s, expected id %h resp %s",
          axi_rsp.b.id,
          axi_rsp.b.resp.name(),
          b.id,
          resp.name()
          ));
    check(!b.merged || cycle > b.merge_cycle + MERGE_DELAY, $sformatf(
          "B in cycle %0d, last merge granted in cycle %0d", cycle, b.merge_cycle));
    if (resp == AXI_RESP_SLVERR) b_slverr++;
    if (resp == AXI_RESP_DECERR) b_decerr++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int t = 0; t < TRANSACTIONS; t++) begin
      if ($urandom_range(0, 1)) queue_write();
      else queue_read();
      while (aw_todo.size() + ar_todo.size() > 4) @(negedge clk);
    end
    fork
      begin
        wait (r_head == r_tail && b_head == b_tail && w_todo.size() == 0);
      end
      begin
        repeat (200000) @(negedge clk);
        check(1'b0, "traffic did not finish");
      end
    join_any
    disable fork;
    repeat (10) @(negedge clk);
    check(!axi_rsp.r_valid && !axi_rsp.b_valid, "no response left over");

    $display("whole words checked %0d, merges %0d (%0d uncorrectable), read beats in error %0d",
             words_checked, merges, merge_errs, read_errs);
    $display("R: %0d SLVERR, %0d DECERR; B: %0d SLVERR, %0d DECERR; narrow read bursts %0d",
             r_slverr, r_decerr, b_slverr, b_decerr, narrow_reads);
    check(r_slverr == read_errs, "every read beat in error and no other answered SLVERR");
    check(
        words_checked > 1000 && merge_errs > 20 && r_slverr > 20 && b_slverr > 20 &&
          r_decerr > 20 && b_decerr > 20 && narrow_reads > 100,
        "every case seen");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dma_ecc failed");
    $finish;
  end

endmodule
