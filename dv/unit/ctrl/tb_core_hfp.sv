module tb_core_hfp #(
    parameter bit FPU_EN = 1'b1
);
  import smg_pkg::*;
  import tb_enc_pkg::*;

  localparam word_t BOOT = 32'h0008_0200;
  localparam word_t HF_ONES = 32'h3C00_3C00;
  localparam word_t HF_TWOS = 32'h4000_4000;
  localparam word_t HF_THREES = 32'h4200_4200;
  localparam word_t FOUR_AND_A_BIT = 32'h4080_2000;
  localparam word_t FIRST_HFP = BOOT + 'h28;
  localparam word_t LAST_LINE = BOOT + 'h50;
  localparam int unsigned HFMA_EXPECTED = 10;
  localparam int unsigned TIMEOUT = 2000;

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

  smg_core #(
      .FPU_EN(FPU_EN)
  ) dut (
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

  // MOVI of a full word into both blocks through an immediate extension
  task automatic movi_word(word_t addr, int rd, word_t value);
    put(addr, {1'b0, 3'd7, 28'(value >> 12)});
    put(addr + 4, movi(3, rd, int'(value[11:0])));
  endtask

  word_t x_seen[64];
  word_t y_seen[64];
  word_t j_seen[32];
  bit hfma_write_listed;
  commit_rec_t exc_rec;
  bit done;
  int passed, failed;

  always @(posedge clk) begin
    commit_rec_t r;
    r = dut.u_commit.rec_o;
    if (rst_n && r.valid && !done) begin
      if (r.kind == REC_COMMIT) begin
        for (int s = 0; s < COMMIT_WR_SLOTS; s++) begin
          rf_wr_t w;
          w = r.wr[s];
          if (!w.valid) continue;
          for (int k = 0; k < int'(w.count); k++) begin
            if (w.file == RF_X) x_seen[w.index+k] = w.data[k];
            if (w.file == RF_Y) y_seen[w.index+k] = w.data[k];
            if (w.file == RF_J) j_seen[w.index+k] = w.data[k];
          end
          if (w.file == RF_SYS && w.index == SR_HFMA_OPS && w.data[0] == 32'd100)
            hfma_write_listed = 1'b1;
        end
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
    hfma_write_listed = 1'b0;
    axi_m_rsp = '0;
    axi_s_req = '0;
    apb_req = '0;
    for (int r = 0; r < PTCM_ROWS; r++) dut.u_imem.u_ptcm.u_ram.mem_q[r] = '0;
    movi_word(BOOT + 'h00, 0, HF_ONES);
    movi_word(BOOT + 'h08, 1, HF_ONES);
    movi_word(BOOT + 'h10, 2, HF_TWOS);
    movi_word(BOOT + 'h18, 3, HF_TWOS);
    put(BOOT + 'h20, mfs(4, SR_HFMA_OPS));
    put(BOOT + 'h24, mfs(5, SR_FMA_OPS));

    // FMUL.HF X8, FMUL.B.HF pair X10 and Y10, FMAW.H1.HF X8, FADD.HF Y9, FCMP.BF X
    put(FIRST_HFP, cmp(6, 1, 'h02, 8, 0, 2, 0));
    put(BOOT + 'h2C, cmp(6, 3, 'h07, 10, 0, 3, 1));
    put(BOOT + 'h30, cmp(6, 1, 'h22, 8, 1, 2, 0));
    put(BOOT + 'h34, cmp(6, 2, 'h00, 9, 0, 2, 0));
    put(BOOT + 'h38, cmp(6, 1, 'h31, 0, 0, 1, 0));
    put(BOOT + 'h3C, mfs(6, SR_HFMA_OPS));
    put(BOOT + 'h40, mfs(7, SR_FMA_OPS));

    // HFMA_OPS written and read back, then an undefined class 6 op
    put(BOOT + 'h44, agu_i(0, 12, 9, 0, 100));
    put(BOOT + 'h48, mts(SR_HFMA_OPS, 9));
    put(BOOT + 'h4C, mfs(10, SR_HFMA_OPS));
    put(LAST_LINE, cmp(6, 1, 'h38, 0, 0, 1, 0));
    repeat (4) @(negedge clk);
    dbg_rst_n = 1'b1;
    rst_n = 1'b1;
    cycles = 0;
    while (!done && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end

    check(done, "a fault ended the program");
    if (FPU_EN) begin
      check(j_seen[6] - j_seen[4] == HFMA_EXPECTED, $sformatf(
            "HFMA_OPS went from %0d to %0d", j_seen[4], j_seen[6]));
      check(j_seen[7] - j_seen[5] == 1, $sformatf(
            "FMA_OPS went from %0d to %0d", j_seen[5], j_seen[7]));
      check(
          x_seen[10] === HF_TWOS && x_seen[11] === HF_TWOS && y_seen[10] === HF_TWOS &&
                y_seen[11] === HF_TWOS,
          $sformatf(
          "FMUL.B.HF gives %h %h and %h %h", x_seen[10], x_seen[11], y_seen[10], y_seen[11]));
      check(x_seen[8] === FOUR_AND_A_BIT, $sformatf("FMAW.H1.HF gives %h", x_seen[8]));
      check(y_seen[9] === HF_THREES, $sformatf("FADD.HF gives %h", y_seen[9]));
      check(hfma_write_listed, "the MTS of HFMA_OPS is in the commit record");
      check(j_seen[10] == 32'd100, $sformatf("HFMA_OPS reads %0d after an MTS of 100", j_seen[10]));
      check(exc_rec.cause == EXC_ILLEGAL && exc_rec.pc == LAST_LINE, $sformatf(
            "class 6 op 38: cause %0d pc %h", exc_rec.cause, exc_rec.pc));
    end else begin
      check(exc_rec.cause == EXC_ILLEGAL && exc_rec.pc == FIRST_HFP, $sformatf(
            "class 6 without FP: cause %0d pc %h", exc_rec.cause, exc_rec.pc));
      check(j_seen[4] == 32'd0, $sformatf("HFMA_OPS reads %0d without FP", j_seen[4]));
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "core HFP test failed");
    $finish;
  end

endmodule
