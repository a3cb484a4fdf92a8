module tb_core_stall;
  import smg_pkg::*;
  import tb_enc_pkg::*;

  localparam word_t BOOT = 32'h0008_0200;
  localparam word_t SRC_A = 32'h0000_0100;
  localparam word_t SRC_B = 32'h0000_2000;
  localparam word_t DST = 32'h0000_3000;
  localparam word_t DMA_BASE = 32'h0000_8000;
  localparam word_t EXT = 32'h4000_0000;
  localparam int unsigned OUTER = 4;
  localparam int unsigned INNER = 16;
  localparam int unsigned PASSES = OUTER * INNER;
  localparam int unsigned RUNS = 6;
  localparam int unsigned IRQ_RUNS_FROM = 3;
  localparam int unsigned IRQ_SRC = 5;
  localparam word_t IRQ_VEC = 32'h0008_0100 + 16 * IRQ_SRC;
  localparam int unsigned TIMEOUT = 20000;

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
  logic [IRQ_NUM-1:0] irq;

  smg_core dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dbg_rst_ni (dbg_rst_n),
      .boot_addr_i(BOOT),
      .irq_i      (irq),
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

  function automatic word_t data_at(word_t addr);
    return addr * 3 + 1;
  endfunction

  task automatic preload_data();
    for (int a = 0; a < 'h4000; a += 4) begin
      int h, row;
      h   = (a >> 5) & 1;
      row = (a >> 6) & 'h3FF;
      if (h == 0) dut.u_dmem.g_hb[0].u_ram.mem_q[row][32*((a>>2)&7)+:32] = data_at(a);
      else dut.u_dmem.g_hb[1].u_ram.mem_q[row][32*((a>>2)&7)+:32] = data_at(a);
    end
  endtask

  task automatic load_program();
    for (int r = 0; r < PTCM_ROWS; r++) dut.u_imem.u_ptcm.u_ram.mem_q[r] = '0;
    put(IRQ_VEC, seq(12, 0));
    put(BOOT + 'h00, agu_i(0, 12, 0, 0, SRC_A));
    put(BOOT + 'h04, {1'b0, 3'd7, 28'(SRC_B >> 11)});
    put(BOOT + 'h08, agu_i(1, 12, 0, 0, 0));
    put(BOOT + 'h0C, {1'b0, 3'd7, 28'(DST >> 11)});
    put(BOOT + 'h10, agu_i(0, 12, 1, 0, 0));
    put(BOOT + 'h14, {1'b0, 3'd7, 28'(EXT >> 11)});
    put(BOOT + 'h18, agu_i(1, 12, 1, 0, 0));
    put(BOOT + 'h1C, not_last(movi(1, 13, 0)));
    put(BOOT + 'h20, agu_i(0, 12, 2, 0, 1 << IRQ_SRC));
    put(BOOT + 'h24, agu_i(0, 12, 3, 0, 1));
    put(BOOT + 'h28, mts(SR_IEN0, 2));
    put(BOOT + 'h2C, mts(SR_STATUS, 3));
    put(BOOT + 'h30, movi(1, 20, 0));
    put(BOOT + 'h34, movi(1, 21, 0));
    // outer loop 0 and inner loop 1 end on the same line
    put(BOOT + 'h38, seq(7, (OUTER << 12) | 7));
    put(BOOT + 'h3C, seq(7, (1 << 23) | (INNER << 12) | 6));
    put(BOOT + 'h40, not_last(mem(0, 0, 2, 0, 0, 0, 0, 8)));
    put(BOOT + 'h44, mem(1, 0, 2, 0, 4, 0, 0, 8));
    put(BOOT + 'h48, not_last(cmp(1, 1, 'h00, 8, 0, 4, 2)));
    put(BOOT + 'h4C, mem(1, 0, 0, 0, 12, 1, 5, 0));
    put(BOOT + 'h50, not_last(mem(0, 1, 2, 0, 8, 1, 0, 8)));
    put(BOOT + 'h54, cmp(1, 1, 'h00, 13, 12, 13, 0));
    put(BOOT + 'h58, seq(11, 'hFF));
  endtask

  // external memory: reads only, with a random latency that differs from run to run

  localparam word_t EXT_WORD = 32'h0000_0011;
  int ext_reads;
  bit ar_held;
  axi_ax_t ar_q;
  int r_delay;
  int r_beats;

  always @(negedge clk) axi_m_rsp.ar_ready <= !ar_held && ($urandom_range(0, 3) == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
      axi_m_rsp.r_valid <= 1'b0;
    end else begin
      if (axi_m_req.ar_valid && axi_m_rsp.ar_ready) begin
        ar_q <= axi_m_req.ar;
        ar_held <= 1'b1;
        r_delay <= $urandom_range(0, 12);
        r_beats <= int'(axi_m_req.ar.len) + 1;
      end
      if (ar_held && !axi_m_rsp.r_valid) begin
        if (r_delay > 0) r_delay <= r_delay - 1;
        else begin
          axi_m_rsp.r_valid <= 1'b1;
          axi_m_rsp.r.id <= ar_q.id;
          axi_m_rsp.r.data <= {8{EXT_WORD}};
          axi_m_rsp.r.resp <= AXI_RESP_OKAY;
          axi_m_rsp.r.last <= (r_beats == 1);
        end
      end
      if (axi_m_rsp.r_valid && axi_m_req.r_ready) begin
        axi_m_rsp.r_valid <= 1'b0;
        ext_reads++;
        if (r_beats == 1) ar_held <= 1'b0;
        else r_beats <= r_beats - 1;
      end
    end
  end

  // DMA bursts into the same bank

  bit dma_on;
  int dma_bursts;

  // waits for the handshake of a valid set at the last falling edge
  task automatic wait_ready(input bit which_w);
    forever begin
      #1;
      if (!rst_n) return;
      if (which_w ? axi_s_rsp.w_ready : axi_s_rsp.aw_ready) begin
        @(negedge clk);
        return;
      end
      @(negedge clk);
    end
  endtask

  initial begin
    axi_s_req  = '0;
    dma_bursts = 0;
    forever begin
      @(negedge clk);
      if (dma_on && rst_n) begin
        axi_s_req.aw_valid = 1'b1;
        axi_s_req.aw = '0;
        axi_s_req.aw.id = 4'(dma_bursts);
        axi_s_req.aw.addr = DMA_BASE + 32'((dma_bursts % 32) * 256);
        axi_s_req.aw.len = 8'd7;
        axi_s_req.aw.size = 3'd5;
        axi_s_req.aw.burst = AXI_BURST_INCR;
        axi_s_req.b_ready = 1'b1;
        wait_ready(1'b0);
        axi_s_req.aw_valid = 1'b0;
        for (int beat = 0; beat < 8 && rst_n; beat++) begin
          axi_s_req.w_valid = 1'b1;
          axi_s_req.w.data  = {8{$urandom()}};
          axi_s_req.w.strb  = '1;
          axi_s_req.w.last  = (beat == 7);
          wait_ready(1'b1);
        end
        axi_s_req.w_valid = 1'b0;
        while (!axi_s_rsp.b_valid && rst_n) @(negedge clk);
        dma_bursts++;
        repeat ($urandom_range(0, 3)) @(negedge clk);
      end
    end
  end

  // interrupts at random times, each held until it is taken

  bit irq_on;
  int irq_taken;

  initial begin
    irq = '0;
    irq_taken = 0;
    forever begin
      @(negedge clk);
      if (irq_on && rst_n) begin
        int seen;
        repeat ($urandom_range(5, 120)) @(negedge clk);
        seen = irq_taken;
        irq[IRQ_SRC] = 1'b1;
        while (irq_taken == seen && irq_on && rst_n) @(negedge clk);
        irq[IRQ_SRC] = 1'b0;
      end
    end
  end

  // commit records of each run

  commit_rec_t recs[RUNS][$];
  word_t last_x13;
  int run;
  bit done;
  int passed, failed;

  always @(posedge clk) begin
    commit_rec_t r;
    r = dut.u_commit.rec_o;
    if (rst_n && r.valid && !done) begin
      if (r.kind == REC_INTERRUPT) irq_taken++;
      recs[run].push_back(r);
      for (int s = 0; s < COMMIT_WR_SLOTS; s++) begin
        if (r.wr[s].valid && r.wr[s].file == RF_X && r.wr[s].index == 8'd13)
          last_x13 = r.wr[s].data[0];
      end
      if (r.kind == REC_EXCEPTION) done = 1'b1;
    end
  end

  // the fields a record defines: data words past a write's count are free
  function automatic bit same_record(commit_rec_t a, commit_rec_t b);
    if ({a.valid, a.kind, a.pc, a.next_pc, a.count, a.cause, a.detail, a.fault_addr} !==
        {b.valid, b.kind, b.pc, b.next_pc, b.count, b.cause, b.detail, b.fault_addr})
      return 0;
    for (int s = 0; s < COMMIT_WR_SLOTS; s++) begin
      if ({a.wr[s].valid, a.wr[s].file, a.wr[s].kbank, a.wr[s].index, a.wr[s].count} !==
          {b.wr[s].valid, b.wr[s].file, b.wr[s].kbank, b.wr[s].index, b.wr[s].count})
        return 0;
      if (a.wr[s].valid) begin
        for (int w = 0; w < a.wr[s].count; w++) if (a.wr[s].data[w] !== b.wr[s].data[w]) return 0;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (a.st[p].valid !== b.st[p].valid) return 0;
      if (a.st[p].valid) begin
        if ({a.st[p].addr, a.st[p].count, a.st[p].uncached} !==
            {b.st[p].addr, b.st[p].count, b.st[p].uncached})
          return 0;
        for (int w = 0; w < a.st[p].count; w++) if (a.st[p].data[w] !== b.st[p].data[w]) return 0;
      end
      if (a.acc[p].mask !== b.acc[p].mask) return 0;
      for (int k = 0; k < ACC_NUM; k++) begin
        if (a.acc[p].mask[k] && a.acc[p].data[k] !== b.acc[p].data[k]) return 0;
      end
    end
    return 1;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  initial begin
    int cycles[RUNS];
    passed = 0;
    failed = 0;
    axi_m_rsp = '0;
    apb_req = '0;
    ext_reads = 0;
    dma_on = 1'b0;
    load_program();
    for (run = 0; run < RUNS; run++) begin
      rst_n  = 1'b0;
      dma_on = 1'b0;
      irq_on = 1'b0;
      done   = 1'b0;
      repeat (6) @(negedge clk);
      preload_data();
      dbg_rst_n = 1'b1;
      rst_n = 1'b1;
      dma_on = (run > 0);
      irq_on = (run >= IRQ_RUNS_FROM);
      cycles[run] = 0;
      while (!done && cycles[run] < TIMEOUT) begin
        @(negedge clk);
        cycles[run]++;
      end
      dma_on = 1'b0;
      irq_on = 1'b0;
      check(done, $sformatf("run %0d reached its trap", run));
      $display(
          "run %0d: %0d records in %0d cycles; so far %0d DMA bursts, %0d external reads, %0d interrupts",
          run, recs[run].size(), cycles[run], dma_bursts, ext_reads, irq_taken);
    end

    // the sums, from the preloaded data
    begin
      int stores;
      stores = 0;
      for (int i = 0; i < recs[0].size(); i++) begin
        for (int p = 0; p < 2; p++) begin
          st_rec_t s;
          s = recs[0][i].st[p];
          if (!s.valid) continue;
          for (int w = 0; w < 4; w++) begin
            word_t k;
            k = (s.addr - DST) + 4 * w;
            check(s.data[w] == data_at(SRC_A + k) + data_at(SRC_B + k), $sformatf(
                  "store at %h word %0d: %h", s.addr, w, s.data[w]));
          end
          stores++;
        end
      end
      check(stores == PASSES, $sformatf("%0d stores", stores));
      check(last_x13 == PASSES * EXT_WORD, $sformatf("external loads summed to %h", last_x13));
    end

    // the same main-program records under every stall and interrupt pattern
    for (int k = 1; k < RUNS; k++) begin
      commit_rec_t main_recs[$];
      int irqs;
      main_recs = {};
      irqs = 0;
      for (int i = 0; i < recs[k].size(); i++) begin
        if (recs[k][i].kind == REC_INTERRUPT) begin
          irqs++;
          // the next main-program line is the one the interrupt displaced
          for (int n = i + 1; n < recs[k].size(); n++) begin
            if (recs[k][n].kind != REC_INTERRUPT && recs[k][n].pc < IRQ_VEC) begin
              check(
                  recs[k][n].pc == recs[k][i].pc, $sformatf(
                  "run %0d interrupt returns to %h, resumed at %h", k, recs[k][i].pc, recs[k][n].pc
                  ));
              break;
            end
          end
        end else if (recs[k][i].pc >= BOOT) begin
          main_recs.push_back(recs[k][i]);
        end
      end
      if (k >= IRQ_RUNS_FROM) check(irqs > 0, $sformatf("run %0d took %0d interrupts", k, irqs));
      check(main_recs.size() == recs[0].size(), $sformatf(
            "run %0d has %0d main records, run 0 %0d", k, main_recs.size(), recs[0].size()));
      for (int i = 0; i < recs[0].size(); i++) begin
        if (i < main_recs.size() && !same_record(main_recs[i], recs[0][i])) begin
          check(0, $sformatf("run %0d record %0d at %h differs", k, i, main_recs[i].pc));
          break;
        end
      end
    end
    check(dma_bursts > 0, "DMA ran during the later runs");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "core stall test failed");
    $finish;
  end

endmodule
