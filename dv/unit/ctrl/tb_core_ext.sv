module tb_core_ext;
  import smg_pkg::*;
  import tb_enc_pkg::*;

  localparam word_t BOOT = 32'h0008_0200;
  localparam word_t EXT_ADDR = 32'h4000_0000;
  localparam word_t ERR_ADDR = 32'hE000_0000;
  localparam int unsigned TIMEOUT = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dbg_rst_n = 1'b0;
  always #5 clk = ~clk;

  axi_req_t axi_m_req;
  axi_rsp_t axi_m_rsp;
  axi_req_t axi_s_req;
  axi_rsp_t axi_s_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic halted, idle;

  smg_core dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dbg_rst_ni (dbg_rst_n),
      .boot_addr_i(BOOT),
      .irq_i      ('0),
      .axi_m_req_o(axi_m_req),
      .axi_m_rsp_i(axi_m_rsp),
      .axi_s_req_i(axi_s_req),
      .axi_s_rsp_o(axi_s_rsp),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .halted_o   (halted),
      .idle_o     (idle)
  );

  task automatic put(word_t addr, logic [31:0] w);
    int byte_off;
    byte_off = addr - PTCM_BASE;
    dut.u_imem.u_ptcm.u_ram.mem_q[byte_off/32][32*((byte_off%32)/4)+:32] = w;
  endtask

  function automatic logic [31:0] immx(word_t value);
    return {1'b0, 3'd7, 28'(value >> 11)};
  endfunction

  // AXI slave memory

  logic [7:0] ext_mem[word_t];
  int writes_seen, reads_seen;
  word_t last_write_addr;
  logic [AXI_DW/8-1:0] last_write_strb;

  bit aw_held, w_held, ar_held;
  axi_ax_t aw_q, ar_q;
  axi_w_t w_q;
  int b_delay, r_delay, r_beats;

  always @(negedge clk) begin
    axi_m_rsp.aw_ready <= !aw_held && ($urandom_range(0, 2) == 0);
    axi_m_rsp.w_ready  <= !w_held && ($urandom_range(0, 2) == 0);
    axi_m_rsp.ar_ready <= !ar_held && ($urandom_range(0, 2) == 0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      ar_held <= 1'b0;
      axi_m_rsp.b_valid <= 1'b0;
      axi_m_rsp.r_valid <= 1'b0;
    end else begin
      if (axi_m_req.aw_valid && axi_m_rsp.aw_ready) begin
        aw_q <= axi_m_req.aw;
        aw_held <= 1'b1;
        b_delay <= $urandom_range(1, 6);
      end
      if (axi_m_req.w_valid && axi_m_rsp.w_ready) begin
        w_q <= axi_m_req.w;
        w_held <= 1'b1;
      end
      if (aw_held && w_held && !axi_m_rsp.b_valid) begin
        if (b_delay > 0) b_delay <= b_delay - 1;
        else begin
          word_t row;
          row = {aw_q.addr[31:5], 5'd0};
          for (int i = 0; i < AXI_DW / 8; i++) begin
            if (w_q.strb[i]) ext_mem[row+i] = w_q.data[8*i+:8];
          end
          writes_seen++;
          last_write_addr = aw_q.addr;
          last_write_strb = w_q.strb;
          axi_m_rsp.b_valid <= 1'b1;
          axi_m_rsp.b.id <= aw_q.id;
          axi_m_rsp.b.resp <= (aw_q.addr >= ERR_ADDR) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        end
      end
      if (axi_m_rsp.b_valid && axi_m_req.b_ready) begin
        axi_m_rsp.b_valid <= 1'b0;
        aw_held <= 1'b0;
        w_held <= 1'b0;
      end

      if (axi_m_req.ar_valid && axi_m_rsp.ar_ready) begin
        ar_q <= axi_m_req.ar;
        ar_held <= 1'b1;
        r_delay <= $urandom_range(1, 6);
        r_beats <= int'(axi_m_req.ar.len) + 1;
      end
      if (ar_held && !axi_m_rsp.r_valid) begin
        if (r_delay > 0) r_delay <= r_delay - 1;
        else begin
          word_t row;
          row = {ar_q.addr[31:5], 5'd0};
          for (int i = 0; i < AXI_DW / 8; i++) begin
            axi_m_rsp.r.data[8*i+:8] <= ext_mem.exists(row + i) ? ext_mem[row+i] : 8'h00;
          end
          axi_m_rsp.r_valid <= 1'b1;
          axi_m_rsp.r.id <= ar_q.id;
          axi_m_rsp.r.resp <= (ar_q.addr >= ERR_ADDR) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          axi_m_rsp.r.last <= (r_beats == 1);
        end
      end
      if (axi_m_rsp.r_valid && axi_m_req.r_ready) begin
        axi_m_rsp.r_valid <= 1'b0;
        reads_seen++;
        if (r_beats == 1) ar_held <= 1'b0;
        else begin
          r_beats   <= r_beats - 1;
          ar_q.addr <= ar_q.addr + 32;
          r_delay   <= 0;
        end
      end
    end
  end

  // commit record

  word_t x_seen[64];
  bit x4_written;
  st_rec_t store_seen;
  commit_rec_t exc_rec;
  bit done;
  int passed, failed;

  always @(posedge clk) begin
    commit_rec_t r;
    r = dut.u_commit.rec_o;
    if (rst_n && r.valid && !done) begin
      if (r.kind == REC_COMMIT) begin
        for (int s = 0; s < COMMIT_WR_SLOTS; s++) begin
          if (r.wr[s].valid && r.wr[s].file == RF_X) begin
            for (int i = 0; i < r.wr[s].count; i++) x_seen[r.wr[s].index+i] = r.wr[s].data[i];
            if (r.wr[s].index == 8'd4) x4_written = 1'b1;
          end
        end
        for (int p = 0; p < 2; p++) if (r.st[p].valid) store_seen = r.st[p];
      end else if (r.kind == REC_EXCEPTION) begin
        exc_rec = r;
        done = 1'b1;
      end
    end
  end

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  initial begin
    int cycles;
    passed = 0;
    failed = 0;
    done = 1'b0;
    x4_written = 1'b0;
    writes_seen = 0;
    reads_seen = 0;
    store_seen = '0;
    axi_m_rsp = '0;
    axi_s_req = '0;
    apb_req = '0;
    for (int r = 0; r < PTCM_ROWS; r++) dut.u_imem.u_ptcm.u_ram.mem_q[r] = '0;
    put(BOOT + 'h00, immx(EXT_ADDR));
    put(BOOT + 'h04, agu_i(0, 12, 1, 0, 0));
    put(BOOT + 'h08, movi(1, 1, 77));
    put(BOOT + 'h0C, mem(0, 1, 0, 0, 1, 1, 5, 2));
    put(BOOT + 'h10, mem(0, 0, 0, 0, 2, 1, 5, 2));
    put(BOOT + 'h14, cmp(1, 1, 'h00, 3, 2, 2, 0));
    put(BOOT + 'h18, immx(ERR_ADDR));
    put(BOOT + 'h1C, agu_i(0, 12, 2, 0, 0));
    put(BOOT + 'h20, mem(0, 0, 0, 0, 4, 2, 5, 0));
    put(BOOT + 'h24, movi(1, 5, 1));
    repeat (4) @(negedge clk);
    dbg_rst_n = 1'b1;
    rst_n = 1'b1;
    cycles = 0;
    while (!done && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end

    check(done, "the erroring load faulted");
    check(
        store_seen.valid && store_seen.uncached && store_seen.addr == EXT_ADDR + 4 &&
          store_seen.data[0] == 32'd77,
        $sformatf("external store recorded at %h with %0d", store_seen.addr, store_seen.data[0]));
    check(writes_seen == 1 && last_write_addr == EXT_ADDR + 4 && last_write_strb == 32'h0000_00F0,
          $sformatf("one AXI write at %h strobes %h", last_write_addr, last_write_strb));
    check(x_seen[2] === 32'd77, $sformatf("external load returned %0d", x_seen[2]));
    check(x_seen[3] === 32'd154, $sformatf("its reader saw %0d", x_seen[3]));
    check(
        exc_rec.cause == EXC_AXI && exc_rec.fault_addr == ERR_ADDR &&
          exc_rec.pc == BOOT + 'h20 && exc_rec.detail == 8'd0,
        $sformatf(
        "AXI fault cause %0d address %h pc %h", exc_rec.cause, exc_rec.fault_addr, exc_rec.pc));
    check(!x4_written, "the faulting load wrote nothing");
    $display("%0d AXI reads, %0d AXI writes in %0d cycles", reads_seen, writes_seen, cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "core external access test failed");
    $finish;
  end

endmodule
