module tb_core_fp #(
    parameter bit FPU_EN = 1'b1
);
  import smg_pkg::*;
  import tb_enc_pkg::*;

  localparam word_t BOOT = 32'h0008_0200;
  localparam word_t ONE = 32'h3F80_0000;
  localparam word_t TINY = 32'h3080_0000;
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

  // MOVI of a full word through an immediate extension
  task automatic movi_word(word_t addr, int rd, word_t value);
    put(addr, {1'b0, 3'd7, 28'(value >> 12)});
    put(addr + 4, movi(1, rd, int'(value[11:0])));
  endtask

  word_t x_seen[64];
  bit x3_written;
  word_t j_seen[32];
  word_t fpsr_seen;
  bit fpsr_listed;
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
          if (w.file == RF_X) begin
            x_seen[w.index] = w.data[0];
            if (w.index == 8'd3) x3_written = 1'b1;
          end
          if (w.file == RF_J) j_seen[w.index] = w.data[0];
          if (w.file == RF_SYS && w.index == SR_FPSR && r.pc == BOOT + 'h10) begin
            fpsr_seen   = w.data[0];
            fpsr_listed = 1'b1;
          end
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
    x3_written = 1'b0;
    fpsr_listed = 1'b0;
    axi_m_rsp = '0;
    axi_s_req = '0;
    apb_req = '0;
    for (int r = 0; r < PTCM_ROWS; r++) dut.u_imem.u_ptcm.u_ram.mem_q[r] = '0;
    movi_word(BOOT + 'h00, 0, ONE);
    movi_word(BOOT + 'h08, 1, TINY);
    put(BOOT + 'h10, cmp(3, 1, 'h00, 2, 0, 1, 0));
    put(BOOT + 'h14, mfs(4, SR_FPSR));
    put(BOOT + 'h18, agu_i(0, 12, 5, 0, 'h08));
    put(BOOT + 'h1C, mts(SR_FPCR, 5));
    put(BOOT + 'h20, cmp(3, 1, 'h00, 3, 0, 1, 0));
    put(BOOT + 'h24, seq(11, 'hFF));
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
      check(x_seen[2] === ONE, $sformatf("1 + 2^-30 rounds to %h", x_seen[2]));
      check(fpsr_listed && fpsr_seen === 32'h1, $sformatf("the FP line lists FPSR = %h", fpsr_seen
            ));
      check(j_seen[4] === 32'h1, $sformatf("MFS of FPSR reads %h", j_seen[4]));
      check(exc_rec.cause == EXC_FP && exc_rec.detail == 8'h01 && exc_rec.pc == BOOT + 'h20,
            $sformatf(
            "enabled inexact traps: cause %0d detail %h pc %h",
            exc_rec.cause,
            exc_rec.detail,
            exc_rec.pc
            ));
      check(!x3_written, "the trapping line wrote nothing");
    end else begin
      check(exc_rec.cause == EXC_ILLEGAL && exc_rec.pc == BOOT + 'h10, $sformatf(
            "FP op without FP: cause %0d pc %h", exc_rec.cause, exc_rec.pc));
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "core FP test failed");
    $finish;
  end

endmodule
