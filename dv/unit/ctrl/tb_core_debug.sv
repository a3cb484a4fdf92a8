module tb_core_debug;
  import smg_pkg::*;
  import tb_enc_pkg::*;

  localparam word_t BOOT = 32'h0008_0200;
  localparam int unsigned POLL_LIMIT = 200;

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

  // commit record
  int lines;
  int halt_records;
  int exc_records;
  commit_rec_t last_exc;
  word_t halt_record_pc;
  word_t j1_seen;
  word_t last_pc, last_next_pc;
  int passed, failed;
  int dc_inv_pulses;

  always @(posedge clk) begin
    if (rst_n && dut.dc_inv) dc_inv_pulses++;
  end

  always @(posedge clk) begin
    commit_rec_t r;
    r = dut.u_commit.rec_o;
    if (rst_n && r.valid) begin
      if (r.kind == REC_COMMIT) begin
        lines++;
        last_pc = r.pc;
        last_next_pc = r.next_pc;
        for (int s = 0; s < COMMIT_WR_SLOTS; s++) begin
          if (r.wr[s].valid && r.wr[s].file == RF_J && r.wr[s].index == 8'd1)
            j1_seen = r.wr[s].data[0];
        end
      end else if (r.kind == REC_EXCEPTION) begin
        exc_records++;
        last_exc = r;
      end else if (r.kind == REC_HALT) begin
        halt_records++;
        halt_record_pc = r.pc;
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

  task automatic apb(input bit write, input logic [11:0] addr, input word_t wdata,
                     output word_t rdata, output bit err);
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = wdata;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1;
    while (!apb_rsp.pready) begin
      @(negedge clk);
      #1;
    end
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    @(negedge clk);
    apb_req = '0;
  endtask

  task automatic apb_write(logic [11:0] addr, word_t wdata);
    word_t rdata;
    bit err;
    apb(1'b1, addr, wdata, rdata, err);
    check(!err, $sformatf("write of %h to %h accepted", wdata, addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output word_t rdata);
    bit err;
    apb(1'b0, addr, '0, rdata, err);
    check(!err, $sformatf("read of %h accepted", addr));
  endtask

  task automatic wait_halted(output word_t status);
    int polls;
    polls = 0;
    do begin
      apb_read(DBG_STATUS, status);
      polls++;
    end while (!status[0] && polls < POLL_LIMIT);
    check(status[0], "core halted");
  endtask

  initial begin
    word_t status, dpc, value, dpc_first, j1_first;
    int lines_before;
    bit err;
    passed = 0;
    failed = 0;
    lines = 0;
    halt_records = 0;
    exc_records = 0;
    dc_inv_pulses = 0;
    axi_m_rsp = '0;
    axi_s_req = '0;
    apb_req = '0;
    for (int r = 0; r < PTCM_ROWS; r++) dut.u_imem.u_ptcm.u_ram.mem_q[r] = '0;
    put(BOOT + 'h0, agu_i(0, 12, 1, 0, 0));
    put(BOOT + 'h4, agu_i(0, 0, 1, 1, 1));
    put(BOOT + 'h8, seq(1, 24'hFF_FFFF));
    put(BOOT + 'h20, seq(11, 'h05));
    put(32'h0008_0040, seq(11, 'h06));
    repeat (4) @(negedge clk);
    dbg_rst_n = 1'b1;
    rst_n = 1'b1;
    repeat (60) @(negedge clk);

    // a register access while running is refused
    apb(1'b0, DBG_REGDATA, '0, value, err);
    check(err, "register read while running ends with PSLVERR");

    // halt request
    apb_write(DBG_CTRL, 32'h1);
    wait_halted(status);
    check(status[3:1] == 3'(HALT_REQ), $sformatf("halt reason %0d", status[3:1]));
    apb_read(DBG_DPC, dpc);
    check(dpc == last_next_pc, $sformatf(
          "DPC %h is the line after the last commit %h", dpc, last_next_pc));
    check(halt_records == 1 && halt_record_pc == dpc, "halt record carries DPC");
    repeat (10) @(negedge clk);
    lines_before = lines;

    // register read and write while halted
    apb_write(DBG_REGSEL, {16'd0, 8'd1, 8'(DREG_J)});
    apb_read(DBG_REGDATA, value);
    check(value == j1_seen, $sformatf("J1 read %0d, last committed %0d", value, j1_seen));
    apb_write(DBG_REGDATA, 32'd1000);
    apb_read(DBG_REGDATA, value);
    check(value == 32'd1000, $sformatf("J1 written, reads %0d", value));
    check(lines == lines_before, "nothing commits while halted");

    // DCCTL, CORE_ID and DC_REFILL through the debugger
    apb_write(DBG_REGSEL, {16'd0, SR_CORE_ID, 8'(DREG_SYS)});
    apb_read(DBG_REGDATA, value);
    check(value == 32'hB, $sformatf("CORE_ID reads %h", value));
    apb_write(DBG_REGSEL, {16'd0, SR_DCCTL, 8'(DREG_SYS)});
    apb_read(DBG_REGDATA, value);
    check(value == 32'd0 && dc_inv_pulses == 0, $sformatf(
          "DCCTL reads %h, %0d invalidates", value, dc_inv_pulses));
    apb_write(DBG_REGDATA, 32'd1);
    apb_read(DBG_REGDATA, value);
    check(value == 32'd1 && dut.dc_en && dc_inv_pulses == 1, $sformatf(
          "DCCTL reads %h after the debugger set EN, %0d invalidates", value, dc_inv_pulses));
    apb_write(DBG_REGDATA, 32'd1);
    check(dc_inv_pulses == 1, $sformatf("%0d invalidates after EN set again", dc_inv_pulses));
    apb_write(DBG_REGDATA, 32'd2);
    apb_read(DBG_REGDATA, value);
    check(value == 32'd0 && !dut.dc_en && dc_inv_pulses == 2, $sformatf(
          "DCCTL reads %h after INV alone, %0d invalidates", value, dc_inv_pulses));
    apb_write(DBG_REGSEL, {16'd0, SR_DC_REFILL, 8'(DREG_SYS)});
    apb_write(DBG_REGDATA, 32'd5);
    repeat (20) @(negedge clk);
    apb_read(DBG_REGDATA, value);
    check(value == 32'd5, $sformatf("DC_REFILL reads %0d while halted after a write of 5", value));
    apb_write(DBG_REGSEL, {16'd0, 8'd1, 8'(DREG_J)});

    // one step
    apb_write(DBG_CTRL, 32'h4);
    wait_halted(status);
    check(status[3:1] == 3'(HALT_STEP), $sformatf("step reason %0d", status[3:1]));
    check(lines == lines_before + 1, $sformatf("step committed %0d lines", lines - lines_before));
    check(last_pc == dpc, $sformatf("step ran the line at DPC %h, ran %h", dpc, last_pc));
    apb_read(DBG_DPC, dpc);
    check(dpc == last_next_pc, $sformatf("DPC %h after the step", dpc));

    // breakpoint on the jump
    apb_write(DBG_BPADDR0, BOOT + 'h8);
    apb_write(DBG_BPCTRL, 32'h1);
    apb_write(DBG_CTRL, 32'h2);
    wait_halted(status);
    check(status[3:1] == 3'(HALT_BREAK), $sformatf("breakpoint reason %0d", status[3:1]));
    apb_read(DBG_DPC, dpc_first);
    check(dpc_first == BOOT + 'h8, $sformatf("DPC %h at the breakpoint", dpc_first));
    apb_read(DBG_REGDATA, j1_first);
    check(last_pc == BOOT + 'h4, "the line before the breakpoint committed");

    // resuming runs the breakpoint line, then stops at it again one pass later
    lines_before = lines;
    apb_write(DBG_CTRL, 32'h2);
    wait_halted(status);
    apb_read(DBG_DPC, dpc);
    apb_read(DBG_REGDATA, value);
    check(status[3:1] == 3'(HALT_BREAK) && dpc == BOOT + 'h8, "halted at the breakpoint again");
    check(value == j1_first + 1, $sformatf(
          "one pass between breakpoints: J1 %0d then %0d", j1_first, value));
    check(lines == lines_before + 2, $sformatf("%0d lines between breakpoints", lines - lines_before
          ));

    // run on without breakpoints
    apb_write(DBG_BPCTRL, 32'h0);
    apb_write(DBG_CTRL, 32'h2);
    repeat (40) @(negedge clk);
    check(!halted && lines > lines_before + 10, "runs after the breakpoint is cleared");

    // a trap inside the exception handler halts with reason double fault
    apb_write(DBG_CTRL, 32'h1);
    wait_halted(status);
    apb_write(DBG_DPC, BOOT + 'h20);
    apb_write(DBG_CTRL, 32'h2);
    wait_halted(status);
    apb_read(DBG_DPC, dpc);
    check(status[3:1] == 3'(HALT_DOUBLE), $sformatf("double fault reason %0d", status[3:1]));
    check(dpc == 32'h0008_0040, $sformatf("DPC %h at the faulting handler line", dpc));
    check(
        exc_records == 2 && last_exc.pc == 32'h0008_0040 && last_exc.next_pc == last_exc.pc &&
          last_exc.detail == 8'h06,
        "second trap recorded as a fault that halted");
    check(halt_record_pc == 32'h0008_0040, "halt record after the double fault");

    // a core reset with HALT_ON_RESET stops before the first line at the boot address
    apb_write(DBG_CTRL, 32'h8);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait_halted(status);
    apb_read(DBG_DPC, dpc);
    check(status[3:1] == 3'(HALT_RESET), $sformatf("reset halt reason %0d", status[3:1]));
    check(dpc == BOOT, $sformatf("DPC %h after reset", dpc));
    lines_before = lines;
    apb_write(DBG_CTRL, 32'hA);
    repeat (40) @(negedge clk);
    check(!halted && lines > lines_before + 10, "runs after resuming from the reset halt");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "core debug test failed");
    $finish;
  end

endmodule
