module tb_core_events;
  import smg_pkg::*;
  import tb_enc_pkg::*;

  localparam word_t BOOT = 32'h0008_0200;
  localparam word_t EVEC = 32'h0008_0040;
  localparam word_t IRQ_VEC = 32'h0008_0130;
  localparam int unsigned IRQ_SRC = 3;
  localparam int unsigned TIMEOUT = 4000;
  localparam int unsigned LATENCY_TARGET = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dbg_rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [IRQ_NUM-1:0] irq;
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

  task automatic load_program();
    for (int r = 0; r < PTCM_ROWS; r++) dut.u_imem.u_ptcm.u_ram.mem_q[r] = '0;
    // exception handler: return past the faulting line
    put(EVEC + 'h00, mfs(5, SR_EPC));
    put(EVEC + 'h04, agu_i(0, 0, 5, 5, 4));
    put(EVEC + 'h08, mts(SR_EPC, 5));
    put(EVEC + 'h0C, agu_i(0, 0, 6, 6, 1));
    put(EVEC + 'h10, seq(13, 0));
    // interrupt handler of source 3
    put(IRQ_VEC + 'h00, agu_i(1, 0, 7, 7, 1));
    put(IRQ_VEC + 'h04, seq(12, 0));
    // main program
    put(BOOT + 'h00, not_last(agu_i(0, 12, 6, 0, 0)));
    put(BOOT + 'h04, agu_i(1, 12, 7, 0, 0));
    put(BOOT + 'h08, seq(11, 'h12));
    put(BOOT + 'h0C, agu_i(0, 12, 1, 0, 1 << IRQ_SRC));
    put(BOOT + 'h10, mts(SR_IEN0, 1));
    put(BOOT + 'h14, {1'b0, 3'd7, 28'(32'h7000 >> 11)});
    put(BOOT + 'h18, agu_i(0, 12, 2, 0, 0));
    put(BOOT + 'h1C, mts(SR_IPRIO0, 2));
    put(BOOT + 'h20, agu_i(0, 12, 3, 0, 1));
    put(BOOT + 'h24, agu_i(0, 12, 4, 0, 0));
    put(BOOT + 'h28, mts(SR_STATUS, 3));
    put(BOOT + 'h2C, seq(7, (200 << 12) | 1));
    put(BOOT + 'h30, agu_i(0, 0, 4, 4, 1));
    put(BOOT + 'h34, seq(10, 0));
    put(BOOT + 'h38, seq(11, 'hFF));
  endtask

  word_t j_seen[32];
  word_t k_seen[32];
  int passed, failed;
  word_t expect_pc;
  bit expect_pc_valid;
  bit done, loop_started, irq_entered, after_irq;
  int irq_count;
  commit_rec_t wake_rec;
  int cycle_count, irq_rise_cycle, handler_issue_cycle;
  commit_rec_t irq_rec;
  word_t first_after_irq;

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) cycle_count++;
    if (rst_n && dut.is_issue && dut.is_line.pc == IRQ_VEC && handler_issue_cycle < 0)
      handler_issue_cycle = cycle_count;
  end

  always @(posedge clk) begin
    commit_rec_t r;
    r = dut.u_commit.rec_o;
    if (rst_n && r.valid && !done) begin
      if (expect_pc_valid && r.kind != REC_HALT && r.pc !== expect_pc) begin
        failed++;
        $display("FAIL line chain: record at %h, expected %h", r.pc, expect_pc);
      end
      expect_pc = r.next_pc;
      expect_pc_valid = 1'b1;
      if (r.kind == REC_COMMIT) begin
        if (after_irq) begin
          first_after_irq = r.pc;
          after_irq = 1'b0;
        end
        if (r.pc == BOOT + 'h2C) loop_started = 1'b1;
        for (int s = 0; s < COMMIT_WR_SLOTS; s++) begin
          rf_wr_t w;
          w = r.wr[s];
          if (!w.valid) continue;
          for (int i = 0; i < w.count; i++) begin
            if (w.file == RF_J) j_seen[w.index+i] = w.data[i];
            if (w.file == RF_K) k_seen[w.index+i] = w.data[i];
          end
        end
      end else if (r.kind == REC_INTERRUPT) begin
        irq_count++;
        if (irq_count == 2) wake_rec = r;
        else irq_rec = r;
        irq_entered = 1'b1;
        after_irq   = 1'b1;
      end else if (r.kind == REC_EXCEPTION && r.detail == 8'hFF) begin
        done = 1'b1;
      end
    end
  end

  initial begin
    int waited;
    passed = 0;
    failed = 0;
    done = 1'b0;
    loop_started = 1'b0;
    irq_entered = 1'b0;
    after_irq = 1'b0;
    irq_count = 0;
    expect_pc_valid = 1'b0;
    cycle_count = 0;
    irq_rise_cycle = -1;
    handler_issue_cycle = -1;
    irq = '0;
    axi_m_rsp = '0;
    axi_s_req = '0;
    apb_req = '0;
    load_program();
    repeat (4) @(negedge clk);
    dbg_rst_n = 1'b1;
    rst_n = 1'b1;

    waited = 0;
    while (!loop_started && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    repeat (40) @(negedge clk);
    irq[IRQ_SRC]   = 1'b1;
    irq_rise_cycle = cycle_count;
    while (!irq_entered && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    irq[IRQ_SRC] = 1'b0;

    // IDLE waits for the next interrupt and returns past itself
    while (!idle && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(idle, "core waits in IDLE");
    repeat (30) @(negedge clk);
    check(idle && !done, "nothing issues while idle");
    irq[IRQ_SRC] = 1'b1;
    while (irq_count < 2 && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    irq[IRQ_SRC] = 1'b0;
    while (!done && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end

    check(done, "program reached its final trap");
    check(j_seen[5] === BOOT + 'h0C, $sformatf("EPC moved past the trap: J5 = %h", j_seen[5]));
    check(j_seen[6] === 32'd1, $sformatf("one trap handled before the end: J6 = %0d", j_seen[6]));
    check(irq_entered, "interrupt entered");
    check(irq_rec.irq_src == 6'(IRQ_SRC) && irq_rec.irq_level == 3'd7 && irq_rec.next_pc == IRQ_VEC,
          $sformatf(
          "interrupt record: source %0d level %0d vector %h",
          irq_rec.irq_src,
          irq_rec.irq_level,
          irq_rec.next_pc
          ));
    check(irq_rec.pc == BOOT + 'h30 || irq_rec.pc == BOOT + 'h34, $sformatf(
          "return PC %h inside the loop", irq_rec.pc));
    check(first_after_irq == IRQ_VEC, $sformatf("first line after entry at %h", first_after_irq));
    check(k_seen[7] === 32'd2, $sformatf("handler ran twice: K7 = %0d", k_seen[7]));
    check(wake_rec.pc == BOOT + 'h38, $sformatf("IDLE wakes with return PC %h", wake_rec.pc));
    check(!idle, "idle ends with the interrupt");
    check(j_seen[4] === 32'd200, $sformatf("loop kept its passes: J4 = %0d", j_seen[4]));
    check(handler_issue_cycle >= 0 && handler_issue_cycle - irq_rise_cycle <= LATENCY_TARGET,
          $sformatf(
          "first handler line issued %0d cycles after the input rose",
          handler_issue_cycle - irq_rise_cycle
          ));
    $display("interrupt latency %0d cycles", handler_issue_cycle - irq_rise_cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "core event test failed");
    $finish;
  end

endmodule
