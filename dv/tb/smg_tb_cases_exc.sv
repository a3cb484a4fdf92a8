module smg_tb_cases_exc
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input logic     clk_i,
    input logic     halted_i,
    input axi_req_t axi_req_i,
    input axi_rsp_t axi_rsp_i
);

  // addresses shared with the C cases
  localparam word_t InfoAddr = 32'h0000_0400;
  localparam word_t PopBase = 32'h6000_0000;
  localparam word_t PopSize = 32'h0000_1000;
  localparam word_t FarPc = 32'h0008_FFF0;

  // exception causes
  localparam int CauseAccess = 5;
  localparam int CauseFp = 6;
  localparam int CauseTrap = 7;
  localparam int CauseAxi = 8;

  localparam int SrcLow = 20;
  localparam int SrcTop = 21;
  localparam word_t MarkLow = 32'h72;
  localparam word_t MarkTop = 32'h77;
  localparam word_t ActBoth = 32'h84;

  localparam int BpTrials = 6;

  function automatic word_t info(int index);
    return dmem_expected_word(InfoAddr + 4 * index);
  endfunction

  task automatic wait_mark(word_t value, int timeout, output bit ok);
    ok = 1'b0;
    for (int i = 0; i < timeout && !ok && !stop_request; i++) begin
      @(posedge clk_i);
      ok = mark == value;
    end
    check(ok || stop_request, $sformatf(
          "mark %0h within %0d cycles (mark is %0h)", value, timeout, mark));
  endtask

  task automatic resume();
    tb_top.u_apb.resume();
    for (int i = 0; i < 100 && halted_i; i++) @(posedge clk_i);
    check(!halted_i, "the core resumes");
  endtask

  // uncached transfers of the AXI master

  // An uncached access is made only for the oldest line once it can raise no other fault, so the
  // next record is the commit of that line or its AXI fault, with no second transfer before it.
  // Debug accesses, made while halted, are left out.
  bit watch_uncached = 1'b0;
  int transfers_now;
  word_t transfer_addr;
  bit transfer_write;
  bit pending = 1'b0;
  word_t pending_addr;
  bit pending_write;
  longint pending_records;
  longint lines_with_transfer = 0;

  always @(posedge clk_i) begin
    int n;
    n = 0;
    if (watch_uncached && !halted_i) begin
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready && axi_req_i.ar.id == AXI_ID_DATA) begin
        n++;
        transfer_addr  <= axi_req_i.ar.addr;
        transfer_write <= 1'b0;
      end
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) begin
        n++;
        transfer_addr  <= axi_req_i.aw.addr;
        transfer_write <= 1'b1;
      end
    end
    transfers_now <= n;
  end

  // evaluated between edges, after the records and handshakes of the edge before
  always @(negedge clk_i) begin
    if (pending && records > pending_records) begin
      if (last_rec.kind == REC_COMMIT) begin
        lines_with_transfer++;
      end else if (last_rec.kind != REC_EXCEPTION || last_rec.cause != CauseAxi) begin
        note_fail($sformatf(
                  "uncached %s of %08h was made for a line that did not commit: next record kind %0d pc %08h cause %0d",
                  pending_write ? "write" : "read",
                  pending_addr,
                  last_rec.kind,
                  last_rec.pc,
                  last_rec.cause
                  ));
      end
      pending = 1'b0;
    end
    if (transfers_now != 0) begin
      if (pending || transfers_now > 1) begin
        note_fail($sformatf(
                  "uncached %s of %08h made before the line of the transfer ahead of it committed",
                  transfer_write ? "write" : "read",
                  transfer_addr
                  ));
      end
      pending = 1'b1;
      pending_addr = transfer_addr;
      pending_write = transfer_write;
      pending_records = records;
    end
  end

  // exception causes and transfer counts while the mark is 1
  bit collect_on = 1'b0;
  int causes_seen[$];
  longint reads_at_mark;
  longint writes_at_mark;
  longint lines_at_mark;

  always @(rec_event) begin
    if (collect_on && mark == 1 && last_rec.kind == REC_EXCEPTION)
      causes_seen.push_back(last_rec.cause);
  end

  always @(mark_event) begin
    if (collect_on && mark == 1) begin
      reads_at_mark  = tb_top.u_axi_mem.data_reads;
      writes_at_mark = tb_top.u_axi_mem.data_writes;
      lines_at_mark  = lines_with_transfer;
    end
  end

  task automatic run_unc_late_fault();
    int causes_want[$];
    longint reads;
    longint writes;
    longint lines;
    bit ok;
    causes_want = '{
        CauseFp,
        CauseFp,
        CauseFp,
        CauseTrap,
        CauseTrap,
        CauseAccess,
        CauseAccess,
        CauseAccess,
        CauseAccess
    };
    tb_top.u_axi_mem.pop_lo = PopBase;
    tb_top.u_axi_mem.pop_hi = PopBase + PopSize;
    watch_uncached = 1'b1;
    collect_on = 1'b1;
    wait_mark(2, 20000, ok);
    collect_on = 1'b0;
    if (!ok) return;
    reads  = tb_top.u_axi_mem.data_reads - reads_at_mark;
    writes = tb_top.u_axi_mem.data_writes - writes_at_mark;
    lines  = lines_with_transfer - lines_at_mark;
    $display(
        "%s: %0d uncached reads and %0d writes, %0d committed lines with a transfer, %0d exceptions between the marks",
        test_name, reads, writes, lines, causes_seen.size());
    check(causes_seen == causes_want, $sformatf(
          "exception causes %p, expected %p", causes_seen, causes_want));
    check(info(2) == causes_want.size(), $sformatf(
          "the program counts %0d faulting lines, the testbench %0d", info(2), causes_want.size()));
    check(reads == longint'(info(0)), $sformatf(
          "%0d uncached reads on the AXI master, the program commits %0d uncached loads",
          reads,
          info(
              0
          )
          ));
    check(writes == longint'(info(1)), $sformatf(
          "%0d uncached writes on the AXI master, the program commits %0d uncached stores",
          writes,
          info(
              1
          )
          ));
    check(lines == reads + writes, $sformatf(
          "%0d transfers, %0d followed by the commit of their line", reads + writes, lines));
  endtask

  // interrupt entries and returns

  bit irq_watch = 1'b0;
  word_t entry_pc[8];
  int entry_src[8];
  int entries[8];
  word_t body_lo[8];
  word_t body_hi[8];
  int returns[8];
  word_t return_pc = '0;
  bit return_due = 1'b0;

  function automatic bit in_body(int level, word_t pc);
    return pc >= body_lo[level] && pc < body_hi[level];
  endfunction

  always @(rec_event) begin
    if (irq_watch) begin
      if (return_due) begin
        check(last_rec.kind == REC_COMMIT && last_rec.pc == return_pc, $sformatf(
              "after RTI: record kind %0d pc %08h, expected a commit at the return PC %08h",
              last_rec.kind,
              last_rec.pc,
              return_pc
              ));
        return_due = 1'b0;
      end
      if (last_rec.kind == REC_INTERRUPT) begin
        entry_pc[last_rec.irq_level&7]  = last_rec.pc;
        entry_src[last_rec.irq_level&7] = last_rec.irq_src;
        entries[last_rec.irq_level&7]++;
      end
      for (int l = 0; l < 8; l++) begin
        if (last_rec.kind == REC_COMMIT && entries[l] > 0 && in_body(
                l, last_rec.pc
            ) && last_rec.next_pc == entry_pc[l]) begin
          returns[l]++;
          return_pc  = entry_pc[l];
          return_due = 1'b1;
        end
      end
    end
  end

  task automatic check_halt_in_top_handler(int round);
    word_t value;
    word_t dpc;
    word_t want;
    tb_top.u_apb.status(value);
    check(value[0] && value[3:1] == 3'(HALT_REQ), $sformatf(
          "halt %0d: DSTATUS %08h, expected halted by request", round, value));
    tb_top.u_apb.read(DBG_DPC, dpc);
    check(last_rec.kind == REC_HALT && last_rec.pc == dpc, $sformatf(
          "halt %0d: DPC %08h, HALT record kind %0d pc %08h", round, dpc, last_rec.kind, last_rec.pc
          ));
    check(in_body(7, dpc), $sformatf(
          "halt %0d: DPC %08h outside the level-7 handler %08h to %08h",
          round,
          dpc,
          body_lo[7],
          body_hi[7]
          ));
    tb_top.u_apb.read(DBG_DLEVEL, value);
    check(value == ActBoth, $sformatf(
          "halt %0d: DLEVEL %08h, expected levels 7 and 2 active (%08h)", round, value, ActBoth));
    for (int l = 0; l < 8; l++) begin
      tb_top.u_apb.reg_read(DREG_SYS, 8 + l, value);
      want = entries[l] > 0 ? entry_pc[l] : '0;
      check(value == want, $sformatf(
            "halt %0d: RETI%0d reads %08h, expected %08h", round, l, value, want));
    end
    $display("%s: halt %0d in the level-7 handler at DPC %08h, RETI7 %08h, RETI2 %08h", test_name,
             round, dpc, entry_pc[7], entry_pc[2]);
    tb_top.u_apb.reg_read(DREG_SYS, 0, value);
    check(value == {16'h0, ActBoth[7:0], 8'h01}, $sformatf(
          "halt %0d: STATUS reads %08h, expected ACT %02h, IE set and EXC clear",
          round,
          value,
          ActBoth[7:0]
          ));
    fork
      resume();
      begin
        @(rec_event);
        check(last_rec.kind == REC_COMMIT && last_rec.pc == dpc, $sformatf(
              "halt %0d: first record after the resume kind %0d pc %08h, expected a commit at DPC %08h",
              round,
              last_rec.kind,
              last_rec.pc,
              dpc
              ));
      end
    join
  endtask

  task automatic run_dbg_halt_l7();
    bit ok;
    entries = '{default: 0};
    returns = '{default: 0};
    body_lo = '{default: '0};
    body_hi = '{default: '0};
    wait_mark(1, 5000, ok);
    if (!ok) return;
    body_lo[7] = info(0);
    body_hi[7] = info(1);
    body_lo[2] = info(2);
    body_hi[2] = info(3);
    irq_watch  = 1'b1;

    // level 2 preempted by level 7
    repeat ($urandom_range(40, 10)) @(posedge clk_i);
    tb_top.u_irq.pulse(SrcLow, 3);
    wait_mark(MarkLow, 2000, ok);
    if (!ok) return;
    repeat ($urandom_range(20, 0)) @(posedge clk_i);
    tb_top.u_irq.pulse(SrcTop, 3);
    wait_mark(MarkTop, 2000, ok);
    if (!ok) return;
    check(entries[2] == 1 && entry_src[2] == SrcLow, $sformatf(
          "level 2 entered %0d times, source %0d", entries[2], entry_src[2]));
    check(entries[7] == 1 && entry_src[7] == SrcTop && in_body(2, entry_pc[7]), $sformatf(
          "level 7 entered %0d times, source %0d, return PC %08h inside the level-2 handler",
          entries[7],
          entry_src[7],
          entry_pc[7]
          ));

    // halts at random points of the level-7 handler
    for (int round = 0; round < 3 && !stop_request; round++) begin
      repeat ($urandom_range(60, 5)) @(posedge clk_i);
      check(returns[7] == 0, $sformatf("halt %0d requested before the level-7 RTI", round));
      tb_top.u_apb.halt(ok);
      if (!ok) return;
      check_halt_in_top_handler(round);
    end

    wait_mark(3, 20000, ok);
    check(returns[7] == 1 && returns[2] == 1 && !return_due, $sformatf(
          "RTI from level 7 seen %0d times, from level 2 %0d times, each returning to its RETI",
          returns[7],
          returns[2]
          ));
    irq_watch = 1'b0;
  endtask

  // breakpoints written while the loop runs

  task automatic run_bp_running();
    word_t first;
    int lines;
    int done;
    bit ok;
    done = 0;
    wait_mark(1, 5000, ok);
    if (!ok) return;
    first = info(0);
    lines = int'(info(1));
    check(lines > 30, $sformatf(
          "the loop body has %0d lines, more than the 30 that can be in flight", lines));
    for (int trial = 0; trial < BpTrials && !stop_request; trial++) begin
      int unit;
      int hits;
      int after;
      bit armed;
      bit halt_seen;
      word_t bp;
      word_t value;
      unit = trial % 4;
      bp = first + 4 * $urandom_range(lines - 1);
      hits = 0;
      after = 0;
      armed = 1'b0;
      halt_seen = 1'b0;
      repeat ($urandom_range(200, 20)) @(posedge clk_i);
      check(mark == 1 && !halted_i, $sformatf("trial %0d starts while the loop runs", trial));
      if (trial >= 4) begin
        tb_top.u_apb.write(DBG_BPADDR0 + 12'(4 * unit), FarPc);
        tb_top.u_apb.write(DBG_BPCTRL, 32'h1 << unit);
        repeat ($urandom_range(30, 5)) @(posedge clk_i);
      end else begin
        tb_top.u_apb.write(DBG_BPADDR0 + 12'(4 * unit), bp);
      end

      // commits of the breakpoint line after the setting is in place, until the halt
      fork
        begin
          if (trial >= 4) tb_top.u_apb.write(DBG_BPADDR0 + 12'(4 * unit), bp);
          else tb_top.u_apb.write(DBG_BPCTRL, 32'h1 << unit);
          armed = 1'b1;
        end
        begin
          for (int i = 0; i < 4 * lines && !halt_seen && !stop_request; i++) begin
            @(rec_event);
            if (last_rec.kind == REC_HALT) halt_seen = 1'b1;
            else if (armed) after++;
            if (armed && last_rec.kind == REC_COMMIT && last_rec.pc == bp) hits++;
          end
        end
      join
      $display(
          "%s: trial %0d, breakpoint %0d at %08h: %0d records and %0d commits of its line after the write, halted %0b",
          test_name, trial, unit, bp, after, hits, halt_seen);
      check(halt_seen, $sformatf("trial %0d: the breakpoint at %08h halted the core", trial, bp));
      check(hits <= 1, $sformatf(
            "trial %0d: the line at %08h committed %0d times after the write, at most once allowed",
            trial,
            bp,
            hits
            ));
      if (!halt_seen) return;
      check(last_rec.pc == bp, $sformatf(
            "trial %0d: HALT record pc %08h, expected the breakpoint %08h", trial, last_rec.pc, bp
            ));
      wait_halted_port(ok);
      tb_top.u_apb.status(value);
      check(value[0] && value[3:1] == 3'(HALT_BREAK), $sformatf(
            "trial %0d: DSTATUS %08h, expected halted by a breakpoint", trial, value));
      tb_top.u_apb.read(DBG_DPC, value);
      check(value == bp, $sformatf("trial %0d: DPC %08h, expected %08h", trial, value, bp));
      tb_top.u_apb.write(DBG_BPCTRL, 32'h0);
      resume();
      done++;
    end
    check(done == BpTrials, $sformatf("%0d of %0d breakpoint trials finished", done, BpTrials));
    wait_mark(2, 40000, ok);
  endtask

  task automatic wait_halted_port(output bit ok);
    ok = halted_i;
    for (int i = 0; i < 50 && !ok; i++) begin
      @(posedge clk_i);
      ok = halted_i;
    end
    check(ok, "halted_o follows the HALT record");
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    case (name)
      "case_unc_late_fault": run_unc_late_fault();
      "case_dbg_halt_l7": run_dbg_halt_l7();
      "case_bp_running": run_bp_running();
      default: ;
    endcase
  end

endmodule

// The cases run beside tb_top's own sequence, which loads the program and ends the run; binding
// them in keeps tb_top unchanged.
bind tb_top smg_tb_cases_exc u_cases_exc (
    .clk_i    (clk),
    .halted_i (halted),
    .axi_req_i(axi_m_req),
    .axi_rsp_i(axi_m_rsp)
);
