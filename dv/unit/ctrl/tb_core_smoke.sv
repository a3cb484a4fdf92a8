module tb_core_smoke;
  import smg_pkg::*;
  import tb_enc_pkg::*;

  localparam word_t BOOT = 32'h0008_0200;
  localparam int unsigned TIMEOUT = 2000;
  localparam int unsigned LOOP_PASSES = 20;
  localparam int MISPREDICT_MAX = 6;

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

  logic [31:0] prog[$];
  word_t pc_of_body;

  task automatic build();
    prog = {};
    prog.push_back(movi(1, 0, 5));  // 200 X0 = 5
    prog.push_back(movi(1, 1, 7));  // 204 X1 = 7
    prog.push_back(cmp(1, 1, 'h00, 2, 0, 1, 0));  // 208 X2 = X0 + X1 = 12
    prog.push_back(agu_i(0, 12, 0, 0, 100));  // 20C J0 = 100
    prog.push_back(not_last(agu_i(0, 12, 2, 0, 0)));  // 210 J2 = 0, K0 = 0x100
    prog.push_back(agu_i(1, 12, 0, 0, 'h100));  // 214
    prog.push_back(agu_i(0, 0, 1, 0, 1));  // 218 J1 = J0 + 1 = 101
    prog.push_back(seq(7, (LOOP_PASSES << 12) | 1));  // 21C LOOP 0, body ends at 220
    prog.push_back(agu_i(0, 0, 2, 2, 1));  // 220 J2 += 1
    prog.push_back(cmp(1, 1, 'h00, 3, 2, 2, 0));  // 224 X3 = X2 + X2 = 24
    prog.push_back(agu_i(0, 10, 0, 2, LOOP_PASSES));  // 228 JF = compare J2 with the passes
    prog.push_back(seq(6, (8 << 19) | 2));  // 22C BR JEQ to 234
    prog.push_back(movi(1, 4, 1));  // 230 X4 = 1, skipped
    prog.push_back(movi(1, 5, 9));  // 234 X5 = 9
    prog.push_back(mem(1, 1, 0, 0, 3, 0, 0, 2));  // 238 store X3 at K0, K0 += 4
    prog.push_back(agu_i(0, 12, 4, 0, 'h100));  // 23C J4 = 0x100
    prog.push_back(mem(0, 0, 0, 0, 6, 4, 5, 0));  // 240 X6 = load at J4
    prog.push_back(cmp(1, 1, 'h00, 7, 6, 0, 0));  // 244 X7 = X6 + X0 = 29
    prog.push_back(seq(11, 'hFF));  // 248 TRAP 0xFF
    pc_of_body = BOOT + 32'h20;
  endtask

  // register values seen in the commit record
  word_t x_seen[64];
  bit x_written[64];
  word_t j_seen[32];
  word_t k_seen[32];
  int body_passes;
  int cycle_count, body_first, body_last;
  int branch_issue, target_issue;
  int lines;
  int passed, failed;
  word_t expect_pc;
  bit expect_pc_valid;
  bit done;
  st_rec_t store_seen;

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  always @(posedge clk) begin
    cycle_count++;
    if (rst_n && dut.is_issue && dut.is_line.pc == BOOT + 32'h2C) branch_issue = cycle_count;
    if (rst_n && dut.is_issue && dut.is_line.pc == BOOT + 32'h34) target_issue = cycle_count;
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
        lines++;
        if (r.pc == pc_of_body) begin
          if (body_passes == 0) body_first = cycle_count;
          body_last = cycle_count;
          body_passes++;
        end
        for (int s = 0; s < COMMIT_WR_SLOTS; s++) begin
          rf_wr_t w;
          w = r.wr[s];
          if (!w.valid) continue;
          for (int i = 0; i < w.count; i++) begin
            unique case (w.file)
              RF_X: begin
                x_seen[w.index+i] = w.data[i];
                x_written[w.index+i] = 1'b1;
              end
              RF_J: j_seen[w.index+i] = w.data[i];
              RF_K: k_seen[w.index+i] = w.data[i];
              default: ;
            endcase
          end
        end
        for (int p = 0; p < 2; p++) if (r.st[p].valid) store_seen = r.st[p];
      end else if (r.kind == REC_EXCEPTION) begin
        check(r.cause == EXC_TRAP && r.detail == 8'hFF && r.pc == BOOT + 32'h48, $sformatf(
              "trap entry (cause %0d detail %h pc %h)", r.cause, r.detail, r.pc));
        done = 1'b1;
      end
    end
  end

  initial begin
    int cycles;
    passed = 0;
    failed = 0;
    lines = 0;
    cycle_count = 0;
    body_passes = 0;
    done = 1'b0;
    expect_pc_valid = 1'b0;
    store_seen = '0;
    foreach (x_written[i]) x_written[i] = 1'b0;
    axi_m_rsp = '0;
    axi_s_req = '0;
    apb_req   = '0;
    build();
    for (int r = 0; r < PTCM_ROWS; r++) dut.u_imem.u_ptcm.u_ram.mem_q[r] = '0;
    foreach (prog[i]) begin
      int byte_off;
      byte_off = (BOOT - PTCM_BASE) + 4 * i;
      dut.u_imem.u_ptcm.u_ram.mem_q[byte_off/32][32*((byte_off%32)/4)+:32] = prog[i];
    end
    repeat (4) @(negedge clk);
    dbg_rst_n = 1'b1;
    rst_n = 1'b1;
    cycles = 0;
    while (!done && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end

    check(done, "program reached its trap");
    check(x_seen[2] === 32'd12, $sformatf("X2 = %0d", x_seen[2]));
    check(x_seen[3] === 32'd24, $sformatf("X3 = %0d", x_seen[3]));
    check(!x_written[4], "branch skipped X4");
    check(x_seen[5] === 32'd9, $sformatf("X5 = %0d", x_seen[5]));
    check(x_seen[6] === 32'd24, $sformatf("X6 = %0d (load after store)", x_seen[6]));
    check(x_seen[7] === 32'd29, $sformatf("X7 = %0d", x_seen[7]));
    check(j_seen[1] === 32'd101, $sformatf("J1 = %0d", j_seen[1]));
    check(j_seen[2] === LOOP_PASSES, $sformatf("J2 = %0d", j_seen[2]));
    check(k_seen[0] === 32'h104, $sformatf("K0 = %h", k_seen[0]));
    check(body_passes == LOOP_PASSES, $sformatf("loop body ran %0d times", body_passes));
    check(
        body_last - body_first == LOOP_PASSES - 1, $sformatf(
        "one-line loop body took %0d cycles for %0d passes", body_last - body_first + 1, LOOP_PASSES
        ));
    check(store_seen.valid && store_seen.addr == 32'h100 && store_seen.data[0] == 32'd24, $sformatf(
          "store %h of %0d", store_seen.addr, store_seen.data[0]));
    // a taken branch missing in the predictor costs the mispredict penalty
    check(target_issue - branch_issue - 1 <= MISPREDICT_MAX, $sformatf(
          "mispredicted branch cost %0d cycles", target_issue - branch_issue - 1));
    $display("mispredict penalty %0d cycles", target_issue - branch_issue - 1);
    $display("%0d lines committed in %0d cycles", lines, cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "core smoke test failed");
    $finish;
  end

endmodule
