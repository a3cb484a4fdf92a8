module tb_core_runctl;
  import smg_pkg::*;
  import smg_sys_pkg::*;
  import tb_enc_pkg::*;

  localparam word_t BOOT = 32'h0008_0200;
  localparam word_t IDLE_PC = BOOT + 'h40;
  localparam word_t LOAD_IDLE_PC = BOOT + 'h80;
  localparam word_t EXT_PC = BOOT + 'hC0;
  localparam word_t WATCH_PC = BOOT + 'h100;
  localparam word_t WATCH_ST_PC = BOOT + 'h140;
  localparam word_t EVEC = PTCM_BASE + 'h40;
  localparam word_t WATCH_ADDR = 32'h0000_0100;
  localparam word_t EXT_ADDR = 32'h4000_0000;
  localparam word_t DEVICE_ADDR = 32'h9000_0000;
  localparam word_t STORE_DATA = 32'hCAFE_0013;
  localparam word_t WATCH_WORD = 32'h1234_5678;
  localparam word_t IRQ_VEC = 32'h0008_0130;
  localparam int unsigned IRQ_SRC = 3;
  localparam int unsigned POLL_LIMIT = 200;
  localparam int unsigned RUN_CYCLES = 40;
  localparam int unsigned ANSWER_CYCLES = 24;
  localparam int unsigned WINDOW_LINES = 32;
  localparam int RESET_AFTER_AR[4] = '{1, 3, 5, 7};
  localparam int ANSWER_AFTER_RESET[8] = '{1, 2, 3, 4, 5, 6, 8, 12};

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

  function automatic logic [31:0] immx(word_t value);
    return {1'b0, 3'd7, 28'(value >> 11)};
  endfunction

  // external reads, answered only once released

  bit r_release, ar_seen;
  int r_beats, ar_count;
  logic [AXI_IDW-1:0] r_id;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_m_rsp <= '0;
      r_beats   <= 0;
      ar_seen   <= 1'b0;
      ar_count  <= 0;
    end else begin
      axi_m_rsp.ar_ready <= r_beats == 0;
      if (axi_m_req.ar_valid && axi_m_rsp.ar_ready) begin
        r_beats <= int'(axi_m_req.ar.len) + 1;
        r_id <= axi_m_req.ar.id;
        ar_seen <= 1'b1;
        ar_count <= ar_count + 1;
      end
      if (axi_m_rsp.r_valid && axi_m_req.r_ready) begin
        axi_m_rsp.r_valid <= 1'b0;
        r_beats <= r_beats - 1;
      end else if (r_beats > 0 && r_release) begin
        axi_m_rsp.r_valid <= 1'b1;
        axi_m_rsp.r.id <= r_id;
        axi_m_rsp.r.data <= '0;
        axi_m_rsp.r.resp <= AXI_RESP_OKAY;
        axi_m_rsp.r.last <= r_beats == 1;
      end
    end
  end

  // commit record

  int lines;
  int idle_rises;
  int irq_entries, handler_misses, halts_with_irq;
  int exc_records;
  commit_rec_t last_exc;
  int window_commits[WINDOW_LINES];
  bit handler_next;
  word_t last_pc;
  int passed, failed;

  always @(posedge idle) idle_rises++;

  always @(posedge clk) begin
    commit_rec_t r;
    r = dut.u_commit.rec_o;
    if (rst_n && r.valid && r.kind == REC_COMMIT) begin
      lines++;
      last_pc = r.pc;
      if (r.pc >= WATCH_PC && r.pc < WATCH_PC + 4 * WINDOW_LINES)
        window_commits[(r.pc-WATCH_PC)/4]++;
      if (handler_next && r.pc != IRQ_VEC) begin
        handler_misses++;
        $display("FAIL first line after the interrupt entry at %h", r.pc);
      end
      handler_next = 1'b0;
    end
    if (rst_n && r.valid && r.kind == REC_EXCEPTION) begin
      exc_records++;
      last_exc = r;
    end
    if (rst_n && r.valid && r.kind == REC_INTERRUPT) begin
      irq_entries++;
      handler_next = 1'b1;
      irq <= '0;
    end
  end

  // a halt in the cycle in which an interrupt is requested
  always @(posedge clk) begin
    if (rst_n && dut.u_commit.ev_halt && dut.u_commit.irq_req_i) halts_with_irq++;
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
  endtask

  task automatic halt_now();
    word_t status;
    apb_write(DBG_CTRL, 32'h1);
    wait_halted(status);
    check(status[0], "halt request halts the running core");
  endtask

  task automatic write_reg(logic [2:0] file, int index, word_t value);
    apb_write(DBG_REGSEL, {16'd0, 8'(index), 5'd0, file});
    apb_write(DBG_REGDATA, value);
  endtask

  // the halt at or after the IDLE line at PC must leave the core halted and not idle, and a
  // step from there must commit the next line
  task automatic check_idle_halt(word_t pc, word_t status, string what);
    word_t dpc;
    int lines_before;
    apb_read(DBG_DPC, dpc);
    check(status[0], $sformatf("%s: halted", what));
    check(!status[DSTATUS_IDLE] && !idle, $sformatf(
          "%s: DSTATUS %h, idle_o %b while halted", what, status, idle));
    check(dpc == pc || dpc == pc + 4 || dpc == pc + 8, $sformatf("%s: DPC %h", what, dpc));
    if (dpc == pc + 8) return;
    lines_before = lines;
    apb_write(DBG_CTRL, 32'h4);
    wait_halted(status);
    check(status[0] && status[3:1] == 3'(HALT_STEP), $sformatf(
          "%s: step from DPC %h halts, DSTATUS %h", what, dpc, status));
    check(lines == lines_before + 1 && last_pc == dpc, $sformatf(
          "%s: step from DPC %h committed %0d lines, last %h",
          what,
          dpc,
          lines - lines_before,
          last_pc
          ));
    check(!status[DSTATUS_IDLE], $sformatf("%s: not idle after the step", what));
  endtask

  // debug reset between edges, held for four edges
  task automatic debug_reset();
    #2;
    dbg_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2;
    dbg_rst_n = 1'b1;
  endtask

  // a watchpoint match held in E3 or E4
  function automatic bit match_in_flight();
    for (int p = 0; p < 2; p++) begin
      if (dut.u_lsu.e3_valid_q[p] && (|dut.u_lsu.e3_acc_q[p].wp_halt ||
          (dut.u_lsu.e3_acc_q[p].fault.valid && dut.u_lsu.e3_acc_q[p].fault.cause == EXC_WATCH)))
        return 1'b1;
      if (dut.u_lsu.e4_valid_q[p] && (|dut.u_lsu.e4_acc_q[p].wp_halt ||
          (dut.u_lsu.e4_acc_q[p].fault.valid && dut.u_lsu.e4_acc_q[p].fault.cause == EXC_WATCH)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Runs the program at pc, whose line at match_pc matches watchpoint 0 while the device load of
  // its first line holds the core. With reset_at of 0 or more a debug reset falls reset_at
  // cycles after the load's AR and the load is answered answer_at cycles after the reset.
  task automatic watch_run(word_t pc, word_t match_pc, word_t wpctrl, word_t watch_lo, int reset_at,
                           int answer_at, string what);
    word_t status, dpc, value;
    int ar_before, exc_before;
    bit fault_mode, matched;
    fault_mode = !wpctrl[3];
    r_release = 1'b0;
    window_commits = '{default: 0};
    apb_write(DBG_WP0LO, watch_lo);
    apb_write(DBG_WP0HI, watch_lo + 3);
    apb_write(DBG_WPCTRL, wpctrl);
    apb_write(DBG_DPC, pc);
    ar_before  = ar_count;
    exc_before = exc_records;
    apb_write(DBG_CTRL, 32'h2);
    for (int c = 0; c < POLL_LIMIT && ar_count == ar_before; c++) @(negedge clk);
    check(ar_count != ar_before, $sformatf("%s: device load issued", what));

    if (reset_at < 0) begin
      repeat (ANSWER_CYCLES) @(negedge clk);
      r_release = 1'b1;
    end else begin
      repeat (reset_at) @(negedge clk);
      matched = match_in_flight();
      check(matched, $sformatf("%s: match held in flight at the reset", what));
      fork
        debug_reset();
        begin
          repeat (answer_at) @(negedge clk);
          r_release = 1'b1;
        end
      join
    end
    repeat (RUN_CYCLES) @(negedge clk);

    if (reset_at >= 0) begin
      apb_read(DBG_WPCTRL, value);
      check(value == 0, $sformatf("%s: WPCTRL %h after the reset", what, value));
      check(!halted && exc_records == exc_before, $sformatf(
            "%s: halted %b, %0d exceptions after the reset", what, halted, exc_records - exc_before
            ));
      check(window_commits[(match_pc-WATCH_PC)/4] == 1, $sformatf(
            "%s: matching line committed %0d times", what, window_commits[(match_pc-WATCH_PC)/4]));
      check(window_commits[(pc-WATCH_PC)/4+3] > 5 || window_commits[(pc-WATCH_PC)/4+2] > 5,
            $sformatf("%s: the loop runs on", what));
    end else if (fault_mode) begin
      check(
          !halted && exc_records == exc_before + 1 && last_exc.cause == EXC_WATCH &&
            last_exc.pc == match_pc,
          $sformatf(
          "%s: %0d exceptions, last cause %0d at %h",
          what,
          exc_records - exc_before,
          last_exc.cause,
          last_exc.pc
          ));
    end else begin
      apb_read(DBG_STATUS, status);
      apb_read(DBG_DPC, dpc);
      check(status[0] && status[3:1] == 3'(HALT_WATCH) && dpc == match_pc + 4, $sformatf(
            "%s: DSTATUS %h, DPC %h", what, status, dpc));
    end

    if (!halted) halt_now();
    if (exc_records != exc_before) write_reg(DREG_SYS, SR_STATUS, 32'd0);
    apb_write(DBG_WPCTRL, 32'h0);
    if (pc == WATCH_ST_PC) begin
      apb_write(DBG_MEMADDR, WATCH_ADDR);
      apb_read(DBG_MEMDATA, value);
      check(value == (reset_at >= 0 ? STORE_DATA : WATCH_WORD), $sformatf(
            "%s: watched word %h", what, value));
      apb_write(DBG_MEMDATA, WATCH_WORD);
    end
  endtask

  initial begin
    word_t status, dpc;
    int lines_before, halts_on_idle;
    passed = 0;
    failed = 0;
    lines = 0;
    idle_rises = 0;
    irq_entries = 0;
    handler_misses = 0;
    halts_with_irq = 0;
    exc_records = 0;
    handler_next = 1'b0;
    irq = '0;
    r_release = 1'b0;
    axi_s_req = '0;
    apb_req = '0;
    for (int r = 0; r < PTCM_ROWS; r++) dut.u_imem.u_ptcm.u_ram.mem_q[r] = '0;
    dut.u_dmem.g_hb[0].u_ram.mem_q[WATCH_ADDR>>6][31:0] = WATCH_WORD;

    // main loop
    put(BOOT + 'h00, agu_i(1, 12, 4, 0, 0));
    put(BOOT + 'h04, agu_i(1, 12, 5, 0, 0));
    put(BOOT + 'h08, agu_i(0, 12, 1, 0, 0));
    put(BOOT + 'h0C, agu_i(0, 0, 1, 1, 1));
    put(BOOT + 'h10, seq(1, 24'hFF_FFFF));

    // IDLE, then K4 += 1, then a line for a breakpoint
    put(IDLE_PC + 'h0, seq(10, 0));
    put(IDLE_PC + 'h4, agu_i(1, 0, 4, 4, 1));
    put(IDLE_PC + 'h8, agu_i(1, 0, 5, 5, 1));

    // the same with a load from J3 in the IDLE line
    put(LOAD_IDLE_PC + 'h0, not_last(mem(0, 0, 0, 0, 2, 3, 5, 0)));
    put(LOAD_IDLE_PC + 'h4, seq(10, 0));
    put(LOAD_IDLE_PC + 'h8, agu_i(1, 0, 4, 4, 1));
    put(LOAD_IDLE_PC + 'hC, agu_i(1, 0, 5, 5, 1));

    // interrupt handler
    put(IRQ_VEC + 'h0, agu_i(1, 0, 6, 6, 1));
    put(IRQ_VEC + 'h4, seq(12, 0));

    // an external load from J2, then a loop
    put(EXT_PC + 'h0, mem(0, 0, 0, 0, 3, 2, 5, 0));
    put(EXT_PC + 'h4, agu_i(1, 0, 4, 4, 1));
    put(EXT_PC + 'h8, seq(1, 24'hFF_FFFF));

    // a device load from J7, two loads from J3, then a loop
    put(WATCH_PC + 'h00, mem(0, 0, 0, 0, 10, 7, 5, 0));
    put(WATCH_PC + 'h04, mem(0, 0, 0, 0, 11, 3, 5, 0));
    put(WATCH_PC + 'h08, mem(0, 0, 0, 0, 12, 3, 5, 0));
    put(WATCH_PC + 'h0C, agu_i(1, 0, 4, 4, 1));
    put(WATCH_PC + 'h10, seq(1, 24'hFF_FFFF));

    // a device load from J7, a store of X13 to J3, then a loop
    put(WATCH_ST_PC + 'h00, mem(0, 0, 0, 0, 10, 7, 5, 0));
    put(WATCH_ST_PC + 'h04, mem(0, 1, 0, 0, 13, 3, 5, 0));
    put(WATCH_ST_PC + 'h08, agu_i(1, 0, 4, 4, 1));
    put(WATCH_ST_PC + 'h0C, seq(1, 24'hFF_FFFF));

    // exception handler
    put(EVEC + 'h0, agu_i(1, 0, 7, 7, 1));
    put(EVEC + 'h4, seq(1, 24'hFF_FFFF));

    repeat (4) @(negedge clk);
    dbg_rst_n = 1'b1;
    rst_n = 1'b1;
    repeat (30) @(negedge clk);
    halt_now();
    write_reg(DREG_J, 3, WATCH_ADDR);
    write_reg(DREG_J, 2, EXT_ADDR);

    // a debug reset 0 to 4 cycles after a step's answer cancels the step
    for (int delay = 0; delay < 5; delay++) begin
      word_t rdata;
      apb_write(DBG_DPC, BOOT + 'hC);
      @(negedge clk);
      apb_req = '{psel: 1'b1, penable: 1'b0, pwrite: 1'b1, paddr: DBG_CTRL, pwdata: 32'h4};
      @(negedge clk);
      apb_req.penable = 1'b1;
      #1;
      while (!apb_rsp.pready) begin
        @(negedge clk);
        #1;
      end
      check(!apb_rsp.pslverr, "step accepted");
      for (int c = 0; c <= delay; c++) begin
        if (c == delay) debug_reset();
        @(negedge clk);
        apb_req = '0;
      end
      lines_before = lines;
      repeat (RUN_CYCLES) @(negedge clk);
      check(!halted && lines > lines_before + 5, $sformatf(
            "debug reset %0d cycles after a step: halted %b, %0d lines",
            delay,
            halted,
            lines - lines_before
            ));
      halt_now();
    end

    // a debug reset cancels a halt request that waits on an external load
    apb_write(DBG_DPC, EXT_PC);
    apb_write(DBG_CTRL, 32'h2);
    while (!ar_seen) @(negedge clk);
    apb_write(DBG_CTRL, 32'h1);
    repeat (4) @(negedge clk);
    check(!halted && dut.u_commit.halt_pending_q, "halt request waits on the external load");
    debug_reset();
    repeat (8) @(negedge clk);
    r_release = 1'b1;
    lines_before = lines;
    repeat (RUN_CYCLES) @(negedge clk);
    check(!halted && lines > lines_before + 5, $sformatf(
          "debug reset while a halt waits on an external load: halted %b, %0d lines",
          halted,
          lines - lines_before
          ));

    halt_now();

    // watchpoint matches taken before a debug reset, while a device load holds the core
    write_reg(DREG_J, 7, DEVICE_ADDR);
    write_reg(DREG_X, 13, STORE_DATA);
    write_reg(DREG_K, 7, 32'd0);
    watch_run(WATCH_PC, WATCH_PC + 4, 32'hB, WATCH_ADDR, -1, 0, "halt-mode load without reset");
    watch_run(WATCH_PC, WATCH_PC + 4, 32'h3, WATCH_ADDR, -1, 0, "fault-mode load without reset");
    watch_run(WATCH_ST_PC, WATCH_ST_PC + 4, 32'h5, WATCH_ADDR, -1, 0,
              "fault-mode store without reset");
    watch_run(WATCH_PC, WATCH_PC, 32'hB, DEVICE_ADDR, -1, 0, "halt-mode device load without reset");
    foreach (RESET_AFTER_AR[r]) begin
      foreach (ANSWER_AFTER_RESET[a]) begin
        string when;
        when = $sformatf(
            "reset %0d cycles after the AR, answer %0d after the reset",
            RESET_AFTER_AR[r],
            ANSWER_AFTER_RESET[a]
        );
        watch_run(WATCH_PC, WATCH_PC + 4, 32'hB, WATCH_ADDR, RESET_AFTER_AR[r],
                  ANSWER_AFTER_RESET[a], {"halt-mode load, ", when});
        watch_run(WATCH_PC, WATCH_PC + 4, 32'h3, WATCH_ADDR, RESET_AFTER_AR[r],
                  ANSWER_AFTER_RESET[a], {"fault-mode load, ", when});
        watch_run(WATCH_ST_PC, WATCH_ST_PC + 4, 32'h5, WATCH_ADDR, RESET_AFTER_AR[r],
                  ANSWER_AFTER_RESET[a], {"fault-mode store, ", when});
        watch_run(WATCH_PC, WATCH_PC, 32'hB, DEVICE_ADDR, RESET_AFTER_AR[r], ANSWER_AFTER_RESET[a],
                  {"halt-mode device load, ", when});
      end
    end

    // a step that halts as the IDLE line commits
    apb_write(DBG_BPADDR0, IDLE_PC + 'h8);
    apb_write(DBG_BPCTRL, 32'h1);
    apb_write(DBG_DPC, IDLE_PC);
    lines_before = lines;
    apb_write(DBG_CTRL, 32'h4);
    wait_halted(status);
    apb_read(DBG_DPC, dpc);
    check(status[3:1] == 3'(HALT_STEP) && dpc == IDLE_PC + 4 && lines == lines_before + 1,
          $sformatf(
          "step over IDLE: DSTATUS %h, DPC %h, %0d lines", status, dpc, lines - lines_before));
    check(!status[DSTATUS_IDLE] && !idle, $sformatf(
          "step over IDLE: DSTATUS %h, idle_o %b while halted", status, idle));
    apb_write(DBG_CTRL, 32'h2);
    wait_halted(status);
    apb_read(DBG_DPC, dpc);
    check(status[3:1] == 3'(HALT_BREAK) && dpc == IDLE_PC + 8 && last_pc == IDLE_PC + 4, $sformatf(
          "resume after IDLE runs to the breakpoint: DSTATUS %h, DPC %h", status, dpc));

    // a halt request that meets the IDLE line at every distance from the resume
    halts_on_idle = 0;
    for (int delay = 0; delay < 8; delay++) begin
      int idle_before;
      apb_write(DBG_DPC, IDLE_PC);
      apb_write(DBG_CTRL, 32'h2);
      idle_before = idle_rises;
      repeat (delay) @(negedge clk);
      apb_write(DBG_CTRL, 32'h1);
      wait_halted(status);
      apb_read(DBG_DPC, dpc);
      if (dpc == IDLE_PC + 4 && idle_rises == idle_before) halts_on_idle++;
      check_idle_halt(IDLE_PC, status, $sformatf("halt %0d cycles after resume", delay));
    end
    check(halts_on_idle > 0, "some halt request lands as the IDLE line commits");

    // a halt-mode watchpoint on the load of the IDLE line
    apb_write(DBG_BPADDR0, LOAD_IDLE_PC + 'hC);
    apb_write(DBG_WP0LO, WATCH_ADDR);
    apb_write(DBG_WP0HI, WATCH_ADDR + 3);
    apb_write(DBG_WPCTRL, 32'hB);
    apb_write(DBG_DPC, LOAD_IDLE_PC);
    apb_write(DBG_CTRL, 32'h2);
    wait_halted(status);
    apb_read(DBG_DPC, dpc);
    check(status[3:1] == 3'(HALT_WATCH) && dpc == LOAD_IDLE_PC + 8, $sformatf(
          "watchpoint on the IDLE line: DSTATUS %h, DPC %h", status, dpc));
    check(!status[DSTATUS_IDLE] && !idle, $sformatf(
          "watchpoint on the IDLE line: DSTATUS %h, idle_o %b while halted", status, idle));
    apb_write(DBG_WPCTRL, 32'h0);
    apb_write(DBG_CTRL, 32'h2);
    wait_halted(status);
    apb_read(DBG_DPC, dpc);
    check(status[3:1] == 3'(HALT_BREAK) && dpc == LOAD_IDLE_PC + 'hC, $sformatf(
          "resume after the watchpoint runs to the breakpoint: DSTATUS %h, DPC %h", status, dpc));

    // a step whose halt meets an interrupt request, then a resume that takes it
    apb_write(DBG_BPCTRL, 32'h0);
    write_reg(DREG_K, 6, 32'd0);
    write_reg(DREG_SYS, SR_IEN0, 32'd1 << IRQ_SRC);
    write_reg(DREG_SYS, SR_IPRIO0, 32'h7 << (4 * IRQ_SRC));
    write_reg(DREG_SYS, SR_STATUS, 32'd1);
    for (int delay = 0; delay < 16; delay++) begin
      int entries_before;
      entries_before = irq_entries;
      apb_write(DBG_DPC, BOOT + 'hC);
      fork
        apb_write(DBG_CTRL, 32'h4);
        begin
          repeat (delay) @(negedge clk);
          irq[IRQ_SRC] = 1'b1;
        end
      join
      wait_halted(status);
      check(status[0], $sformatf("step with an interrupt %0d cycles after it halts", delay));
      apb_write(DBG_CTRL, 32'h2);
      repeat (RUN_CYCLES) @(negedge clk);
      check(irq_entries == entries_before + 1 && irq == '0, $sformatf(
            "interrupt %0d cycles after a step taken once, %0d entries",
            delay,
            irq_entries - entries_before
            ));
      halt_now();
    end
    check(halts_with_irq > 0, "some step halts as an interrupt is requested");
    check(handler_misses == 0, $sformatf(
          "%0d interrupt entries not followed by the handler", handler_misses));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "core run control test failed");
    $finish;
  end

endmodule
