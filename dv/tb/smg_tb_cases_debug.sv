module smg_tb_cases_debug
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input logic     clk_i,
    input logic     halted_i,
    input logic     idle_i,
    input apb_req_t apb_req_i
);

  // words shared with the C cases
  localparam word_t InfoAddr = 32'h0000_0400;

  localparam word_t CtrlHalt = 32'h1;

  // Cycles allowed from a resume or step to the halt that follows, and from a halt request to
  // halted_o. The specification gives no figure; a line from the program TCM needs far fewer.
  localparam int RunBound = 200;

  // debug-reset cases: cycles watched after the release, and the lines that must commit in them
  localparam int WatchCycles = 60;
  localparam int WatchLinesMin = 30;
  localparam int WatchLinesFrozen = 8;
  localparam int ResetEdges = 4;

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

  // records since capture was last set
  rec_note_t seen[$];
  bit capture = 1'b0;

  always @(rec_event) begin
    if (capture) seen.push_back(last_rec);
  end

  function automatic bit halt_seen();
    foreach (seen[i]) if (seen[i].kind == REC_HALT) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string rec_text(int i);
    if (i >= seen.size()) return "none";
    return $sformatf("kind %0d pc %08h in cycle %0d", seen[i].kind, seen[i].pc, seen[i].cycle);
  endfunction

  task automatic wait_halt_record();
    for (int i = 0; i < RunBound && !(halt_seen() && halted_i) && !stop_request; i++)
      @(posedge clk_i);
    capture = 1'b0;
  endtask

  // Halted with the given reason and DPC: DSTATUS shows halted, the reason, and neither the core in
  // reset (bit 8) nor idle (bit 9); idle_o stays low while halted.
  task automatic expect_halted(string what, halt_reason_e reason, word_t dpc_want);
    word_t status;
    word_t dpc;
    bit idle_high;
    check(halted_i, $sformatf("%s: halted_o is high", what));
    if (!halted_i) return;
    tb_top.u_apb.status(status);
    check(status[0] && status[3:1] == 3'(reason) && !status[8] && !status[9], $sformatf(
          "%s: DSTATUS %08h, expected %08h (halted, reason %0d, idle clear)",
          what,
          status,
          32'h1 | (32'(reason) << 1),
          reason
          ));
    tb_top.u_apb.read(DBG_DPC, dpc);
    check(dpc == dpc_want, $sformatf("%s: DPC %08h, expected %08h", what, dpc, dpc_want));
    idle_high = 1'b0;
    for (int i = 0; i < 16; i++) begin
      @(posedge clk_i);
      if (idle_i !== 1'b0) idle_high = 1'b1;
    end
    check(!idle_high && halted_i, $sformatf("%s: idle_o low while halted (idle_o %b)", what, idle_i
          ));
  endtask

  // A resume or step from DPC = first: that line commits, then the core halts before halt_pc.
  task automatic run_to_halt(string what, bit by_step, word_t first, word_t halt_pc, output bit ok);
    seen.delete();
    capture = 1'b1;
    if (by_step) tb_top.u_apb.step();
    else tb_top.u_apb.resume();
    wait_halt_record();
    ok = seen.size() >= 2 && seen[0].kind == REC_COMMIT && seen[0].pc == first &&
        seen[1].kind == REC_HALT && seen[1].pc == halt_pc;
    check(ok, $sformatf(
          "%s: within %0d cycles the line at %08h commits and the core halts at %08h; records seen: %s, then %s",
          what,
          RunBound,
          first,
          halt_pc,
          rec_text(
              0
          ),
          rec_text(
              1
          )
          ));
  endtask

  // a core left waiting is halted by a request, which ends the wait, so the run can go on
  task automatic recover(string what);
    bit ok;
    if (halted_i || stop_request) return;
    $display("%s: %s: the core is not halted; a halt request follows", test_name, what);
    tb_top.u_apb.halt(ok);
  endtask

  task automatic read_perf_lines(output word_t value);
    tb_top.u_apb.perf(2, value);
  endtask

  // the IDLE block of the C case: PCs of its three lines and of the program after it
  word_t idle_pc;
  word_t k4_pc;
  word_t end_pc;
  word_t after_pc;
  int k4_count = 0;

  task automatic idle_begin();
    bit ok;
    wait_mark(1, 5000, ok);
    idle_pc  = info(0);
    k4_pc    = info(1);
    end_pc   = info(2);
    after_pc = info(3);
    tb_top.u_apb.halt(ok);
    tb_top.u_apb.write(DBG_BPADDR0, end_pc);
    tb_top.u_apb.write(DBG_BPCTRL, 32'h1);
  endtask

  task automatic check_k4(string what);
    word_t value;
    if (!halted_i) return;
    tb_top.u_apb.reg_read(DREG_K, 4, value);
    check(value == word_t'(k4_count), $sformatf(
          "%s: K4 reads %0d, the K4 line committed %0d times", what, value, k4_count));
  endtask

  // The resume from the halt at the IDLE line's end runs the K4 line, and breakpoint 0 stops
  // before the end line.
  task automatic resume_to_break(string what);
    bit ok;
    run_to_halt($sformatf("%s, then RESUME", what), 1'b0, k4_pc, end_pc, ok);
    if (ok) begin
      k4_count++;
      expect_halted($sformatf("%s, then RESUME", what), HALT_BREAK, end_pc);
      check_k4(what);
    end
    recover(what);
  endtask

  // STEP from the halt at the IDLE line's end runs the K4 line. The step's halt falls where
  // breakpoint 0 would stop, and the specification ranks neither reason above the other, so the
  // breakpoint is off for this step.
  task automatic further_step(string what);
    bit ok;
    tb_top.u_apb.write(DBG_BPCTRL, 32'h0);
    run_to_halt(what, 1'b1, k4_pc, end_pc, ok);
    if (ok) begin
      k4_count++;
      expect_halted(what, HALT_STEP, end_pc);
      check_k4(what);
    end
    recover(what);
    tb_top.u_apb.write(DBG_BPCTRL, 32'h1);
  endtask

  task automatic idle_end();
    recover("end");
    tb_top.u_apb.write(DBG_BPCTRL, 32'h0);
    tb_top.u_apb.write(DBG_WPCTRL, 32'h0);
    tb_top.u_apb.write(DBG_DPC, after_pc);
    tb_top.u_apb.resume();
  endtask

  // STEP from the IDLE line: one line commits and the step halts; then RESUME, or a second STEP
  task automatic run_idle_step();
    bit ok;
    word_t lines0;
    word_t lines1;
    idle_begin();
    for (int round = 0; round < 2 && !stop_request; round++) begin
      string what;
      what = round == 0 ? "STEP over IDLE" : "STEP over IDLE (second round)";
      tb_top.u_apb.write(DBG_DPC, idle_pc);
      read_perf_lines(lines0);
      run_to_halt(what, 1'b1, idle_pc, k4_pc, ok);
      if (!ok) begin
        recover(what);
        continue;
      end
      expect_halted(what, HALT_STEP, k4_pc);
      read_perf_lines(lines1);
      check(lines1 == lines0 + 1, $sformatf(
            "%s: LINES went from %0d to %0d, expected one line", what, lines0, lines1));
      if (round == 0) begin
        resume_to_break(what);
      end else begin
        further_step({what, ", then a further STEP"});
      end
    end
    idle_end();
  endtask

  // RESUME at the IDLE line and DCTRL.HALT after it, the gap swept across the IDLE line's commit.
  // A halt answered at least LeadCycles before the IDLE line commits is pending as it commits; one
  // answered after the commit meets the core waiting. A halt that the core takes before the IDLE
  // line, with no line committed, is accepted and counts as neither.
  localparam int HaltGapMax = 12;
  localparam int LeadCycles = 3;

  task automatic run_idle_halt();
    int landed;
    int waited;
    int early;
    idle_begin();
    landed = 0;
    waited = 0;
    early  = 0;
    for (int gap = 0; gap <= HaltGapMax && !stop_request; gap++) begin
      string what;
      longint resume_answer;
      longint halt_answer;
      longint idle_commit;
      bit ok;
      what = $sformatf("HALT %0d cycles after RESUME", gap);
      tb_top.u_apb.write(DBG_DPC, idle_pc);
      seen.delete();
      capture = 1'b1;
      tb_top.u_apb.resume();
      resume_answer = cycle;
      repeat (gap) @(posedge clk_i);
      tb_top.u_apb.ctrl(CtrlHalt);
      halt_answer = cycle;
      wait_halt_record();
      idle_commit = seen.size() > 0 && seen[0].kind == REC_COMMIT ? seen[0].cycle : -1;
      $display(
          "%s: gap %0d: RESUME answered in cycle %0d, IDLE line committed in %0d, HALT answered in %0d, records: %s, then %s",
          test_name, gap, resume_answer, idle_commit, halt_answer, rec_text(0), rec_text(1));
      if (seen.size() > 0 && seen[0].kind == REC_HALT && seen[0].pc == idle_pc) begin
        early++;
        expect_halted({what, ", taken before the IDLE line"}, HALT_REQ, idle_pc);
        continue;
      end
      ok = seen.size() >= 2 && seen[0].kind == REC_COMMIT && seen[0].pc == idle_pc &&
          seen[1].kind == REC_HALT && seen[1].pc == k4_pc;
      check(ok, $sformatf(
            "%s: the IDLE line commits and the core halts at %08h; records seen: %s, then %s",
            what,
            k4_pc,
            rec_text(
                0
            ),
            rec_text(
                1
            )
            ));
      if (!ok) begin
        recover(what);
        continue;
      end
      if (halt_answer + LeadCycles <= idle_commit) landed++;
      if (halt_answer > idle_commit) waited++;
      expect_halted(what, HALT_REQ, k4_pc);
      resume_to_break(what);
    end
    $display(
        "%s: %0d halts pending as the IDLE line committed, %0d meeting the core in IDLE, %0d taken before the IDLE line",
        test_name, landed, waited, early);
    check(landed > 0 && waited > 0,
          "the swept halts met the IDLE line as it committed and the core waiting in IDLE");
    idle_end();
  endtask

  // a halt-mode watchpoint on the load in the IDLE line
  task automatic run_idle_watch();
    bit ok;
    word_t word;
    idle_begin();
    word = info(4);
    tb_top.u_apb.write(DBG_WP0LO, word);
    tb_top.u_apb.write(DBG_WP0HI, word + 3);
    tb_top.u_apb.write(DBG_WPCTRL, 32'hB);
    for (int round = 0; round < 2 && !stop_request; round++) begin
      string what;
      what = round == 0 ? "watched load beside IDLE" : "watched load beside IDLE, then STEP";
      tb_top.u_apb.write(DBG_DPC, idle_pc);
      run_to_halt(what, 1'b0, idle_pc, k4_pc, ok);
      if (!ok) begin
        recover(what);
        continue;
      end
      expect_halted(what, HALT_WATCH, k4_pc);
      if (round == 0) begin
        resume_to_break(what);
      end else begin
        further_step({what, " from the watch halt"});
      end
    end
    idle_end();
  endtask

  // debug resets

  // dbg_rst_ni falls between edges, is held for ResetEdges rising edges and rises between edges;
  // a transfer may be started so that it is presented in the first cycle after the release
  task automatic debug_reset(bit access_after, output word_t ctrl_value);
    @(negedge clk_i);
    tb_top.dbg_rst_n = 1'b0;
    repeat (ResetEdges) @(posedge clk_i);
    @(negedge clk_i);
    ctrl_value = '1;
    if (access_after) begin
      fork
        tb_top.u_apb.read(DBG_CTRL, ctrl_value);
      join_none
    end
    tb_top.dbg_rst_n = 1'b1;
    tb_top.u_apb.halt_on_reset = 1'b0;
    if (access_after) begin
      @(posedge clk_i);
      #1ps;
      check(apb_req_i.psel && !apb_req_i.penable,
            "an APB transfer starts in the first cycle after dbg_rst_ni");
      wait fork;
    end
  endtask

  // no halt after the release: halted_o stays low and lines commit
  task automatic expect_running(string what, int lines_min);
    longint halts0;
    longint commits0;
    bit rose;
    halts0 = halts;
    commits0 = commits;
    rose = 1'b0;

    // a rise is reported at once, because a halt record stops the lockstep and ends the run
    for (int i = 0; i < WatchCycles && !rose; i++) begin
      @(posedge clk_i);
      if (halted_i !== 1'b0) begin
        rose = 1'b1;
        check(1'b0, $sformatf(
              "%s: halted_o rose in cycle %0d, after the debug reset ended (%0d HALT records since)",
              what,
              cycle,
              halts - halts0
              ));
      end
    end
    if (rose) return;
    check(halts == halts0, $sformatf(
          "%s: no halt in the %0d cycles after the release (%0d HALT records)",
          what,
          WatchCycles,
          halts - halts0
          ));
    if (!stop_request) begin
      check(commits - commits0 >= lines_min, $sformatf(
            "%s: %0d lines committed in the %0d cycles after the release, at least %0d expected",
            what,
            commits - commits0,
            WatchCycles,
            lines_min
            ));
    end
  endtask

  // the loop of the C case: its first and last PC, and the PC after it
  word_t loop_top;
  word_t loop_last;
  word_t loop_after;

  task automatic loop_begin();
    bit ok;
    wait_mark(1, 5000, ok);
    loop_top   = info(0);
    loop_last  = info(1);
    loop_after = info(2);
  endtask

  task automatic loop_end();
    bit ok;
    if (!halted_i) tb_top.u_apb.halt(ok);
    tb_top.u_apb.write(DBG_DPC, loop_after);
    tb_top.u_apb.resume();
  endtask

  // STEP from a halt in the loop, then a debug reset that many cycles after the STEP's PREADY.
  // The step's line commits 11 cycles after that PREADY, so gaps 9 and 13 meet a step halt inside
  // the reset and one before it, which the reset ends. +gap=N runs one gap alone.
  task automatic run_rst_step();
    int gaps [$] = '{9, 13, 0, 1, 2, 3, 4, 5, 6};
    int only;
    if ($value$plusargs("gap=%d", only)) gaps = '{only};
    loop_begin();
    foreach (gaps[k]) begin
      string what;
      word_t dpc;
      word_t value;
      longint step_answer;
      longint halts0;
      bit ok;
      if (stop_request) break;
      what = $sformatf("debug reset %0d cycles after STEP", gaps[k]);
      repeat ($urandom_range(40, 10)) @(posedge clk_i);
      tb_top.u_apb.halt(ok);
      tb_top.u_apb.read(DBG_DPC, dpc);
      check(dpc >= loop_top && dpc <= loop_last, $sformatf(
            "%s: halted in the loop, DPC %08h", what, dpc));
      seen.delete();
      capture = 1'b1;
      halts0  = halts;
      tb_top.u_apb.step();
      step_answer = cycle;
      repeat (gaps[k]) @(posedge clk_i);
      debug_reset(k == 0, value);
      capture = 1'b0;
      $display(
          "%s: gap %0d: STEP answered in cycle %0d, the reset held to cycle %0d; records until then: %s, then %s; %0d halts",
          test_name, gaps[k], step_answer, cycle, rec_text(0), rec_text(1), halts - halts0);
      expect_running(what, WatchLinesMin);
      if (halted_i) tb_top.u_apb.resume();
      if (k == 0) begin
        check(value == 32'h0, $sformatf(
              "the read of DCTRL just after the debug reset gives %08h, expected 0", value));
      end
    end
    loop_end();
  endtask

  // DCTRL.HALT while an uncached load holds the core, then a debug reset before the load returns;
  // the load returns after the release, then inside the reset. +round=N runs one round alone.
  task automatic run_rst_halt_frozen();
    int rounds[$] = '{0, 1};
    int only;
    if ($value$plusargs("round=%d", only)) rounds = '{only};
    loop_begin();
    foreach (rounds[k]) begin
      string what;
      word_t status;
      int round;
      word_t ctrl_value;
      longint commits0;
      bit held;
      if (stop_request) break;
      round = rounds[k];
      what = round == 0 ? "frozen, load returns after the debug reset" :
          "frozen, load returns inside the debug reset";
      repeat ($urandom_range(40, 10)) @(posedge clk_i);
      tb_top.u_axi_mem.hold = 1'b1;
      held = 1'b0;
      for (int i = 0; i < 2000 && !held; i++) begin
        @(posedge clk_i);
        held = tb_top.u_axi_mem.outstanding_rd[AXI_ID_DATA] > 0;
      end
      check(held, $sformatf("%s: an uncached load is held on the AXI master", what));
      repeat (10) @(posedge clk_i);
      commits0 = commits;
      tb_top.u_apb.halt_on_reset = 1'b1;
      tb_top.u_apb.ctrl(CtrlHalt);
      tb_top.u_apb.status(status);
      check(!status[0] && !halted_i && commits == commits0, $sformatf(
            "%s: the core waits for the load, not halted (DSTATUS %08h, %0d lines committed)",
            what,
            status,
            commits - commits0
            ));
      repeat (2) @(posedge clk_i);
      if (round == 1) begin
        fork
          begin
            @(negedge tb_top.dbg_rst_n);
            @(posedge clk_i);
            tb_top.u_axi_mem.hold = 1'b0;
          end
        join_none
      end
      debug_reset(1'b1, ctrl_value);
      check(ctrl_value == 32'h0, $sformatf(
            "%s: the read of DCTRL in the first cycle after the debug reset gives %08h, expected 0",
            what,
            ctrl_value
            ));
      tb_top.u_apb.status(status);
      check(status[3:0] == 4'h0, $sformatf(
            "%s: DSTATUS %08h after the debug reset, expected running with reason 0", what, status
            ));
      repeat (4) @(posedge clk_i);
      tb_top.u_axi_mem.hold = 1'b0;
      expect_running(what, WatchLinesFrozen);
      if (halted_i) tb_top.u_apb.resume();
    end
    loop_end();
  endtask

  // A watchpoint or breakpoint on line W, which follows a device load that is answered
  // DeviceDelay cycles after its AR, and a debug reset a few cycles after that AR. The
  // specification gives no figure for the loop's rate; LoopLinesMin is far below one line a cycle.
  localparam int DeviceDelay = 80;
  localparam int WatchAfterAnswer = 60;
  localparam int LoopLinesMin = 16;
  localparam int SettleLines = 32;

  typedef enum int {
    ON_WATCH_HALT,
    ON_WATCH_FAULT,
    ON_BREAK
  } w_setting_e;

  // the block of the C case
  word_t w_start;
  word_t w_line;
  word_t w_next;
  word_t w_loop;
  word_t w_after;
  word_t w_word;
  word_t w_device;
  word_t w_spin;

  function automatic string w_setting_text(w_setting_e setting);
    case (setting)
      ON_WATCH_HALT: return "WPCTRL 0xB";
      ON_WATCH_FAULT: return "WPCTRL 0x3";
      default: return "breakpoint on W";
    endcase
  endfunction

  // index of the first record seen of that kind, or -1
  function automatic int find_rec(int kind);
    foreach (seen[i]) if (seen[i].kind == kind) return i;
    return -1;
  endfunction

  function automatic string rec_at(int i);
    return i < 0 ? "none" : rec_text(i);
  endfunction

  function automatic int count_commits(word_t pc);
    int n;
    n = 0;
    foreach (seen[i]) if (seen[i].kind == REC_COMMIT && seen[i].pc == pc) n++;
    return n;
  endfunction

  // the AR of the device load, seen between edges ahead of the edge that takes it; returns at that
  // edge
  task automatic wait_device_ar(string what, output bit ok, output longint at);
    ok = 1'b0;
    for (int i = 0; i < RunBound && !ok && !stop_request; i++) begin
      @(negedge clk_i);
      ok = tb_top.axi_m_req.ar_valid && tb_top.axi_m_rsp.ar_ready &&
          tb_top.axi_m_req.ar.id == AXI_ID_DATA && tb_top.axi_m_req.ar.addr == w_device;
    end
    if (ok) @(posedge clk_i);
    at = cycle;
    check(ok, $sformatf("%s: the device load's AR within %0d cycles of RESUME", what, RunBound));
  endtask

  // The model accepts the settings from before a debug reset for the 30 records after it, and a
  // halt does not end that window. The spin loop runs SettleLines lines with the settings cleared
  // before a round writes its own, so that no round is judged by the last one's settings.
  task automatic w_settle();
    longint commits0;
    bit ok;
    if (!halted_i) tb_top.u_apb.halt(ok);
    tb_top.u_apb.write(DBG_BPCTRL, 32'h0);
    tb_top.u_apb.write(DBG_WPCTRL, 32'h0);
    tb_top.u_apb.write(DBG_DPC, w_spin);
    commits0 = commits;
    tb_top.u_apb.resume();
    for (int i = 0; i < 4 * SettleLines && commits < commits0 + SettleLines && !stop_request; i++)
      @(posedge clk_i);
    tb_top.u_apb.halt(ok);
  endtask

  // The program from the block's start, with the device's answer held DeviceDelay cycles from its
  // AR and, for gap >= 0, a debug reset asserted after the gap-th edge that follows the AR.
  task automatic rst_watch_round(w_setting_e setting, int gap);
    string what;
    word_t status;
    word_t value;
    word_t evec;
    longint ar_cycle;
    longint reset_cycle;
    longint rise_cycle;
    int halt_at;
    int fault_at;
    int loop_lines;
    bit ran;
    bit ok;
    what = gap < 0 ? "no debug reset" :
        $sformatf("debug reset %0d cycles after the device AR", gap);
    what = {w_setting_text(setting), ", ", what};
    w_settle();
    tb_top.u_apb.reg_write(DREG_K, 8, '0);
    case (setting)
      ON_BREAK: begin
        tb_top.u_apb.write(DBG_BPADDR0, w_line);
        tb_top.u_apb.write(DBG_BPCTRL, 32'h1);
      end
      default: begin
        tb_top.u_apb.write(DBG_WP0LO, w_word);
        tb_top.u_apb.write(DBG_WP0HI, w_word + 3);
        tb_top.u_apb.write(DBG_WPCTRL, setting == ON_WATCH_HALT ? 32'hB : 32'h3);
      end
    endcase

    // the fault is seen at the handler's first line, where EPC can be read
    if (setting == ON_WATCH_FAULT && gap < 0) begin
      tb_top.u_apb.reg_read(DREG_SYS, int'(SR_EVEC), evec);
      tb_top.u_apb.write(DBG_BPADDR0 + 12'h4, evec);
      tb_top.u_apb.write(DBG_BPCTRL, 32'h2);
    end

    tb_top.u_apb.write(DBG_DPC, w_start);
    tb_top.u_axi_mem.hold = 1'b1;
    seen.delete();
    capture = 1'b1;
    tb_top.u_apb.resume();
    wait_device_ar(what, ok, ar_cycle);
    if (!ok) begin
      tb_top.u_axi_mem.hold = 1'b0;
      capture = 1'b0;
      recover(what);
      return;
    end
    fork
      begin
        repeat (DeviceDelay - 1) @(posedge clk_i);
        @(negedge clk_i);
        tb_top.u_axi_mem.hold = 1'b0;
      end
    join_none

    if (gap >= 0) begin
      repeat (gap) @(posedge clk_i);
      reset_cycle = cycle;
      debug_reset(1'b0, value);
      tb_top.u_apb.read(DBG_WPCTRL, value);
      check(value == 32'h0, $sformatf(
            "%s: WPCTRL reads %08h after the debug reset, expected 0", what, value));
      tb_top.u_apb.read(DBG_BPCTRL, value);
      check(value == 32'h0, $sformatf(
            "%s: BPCTRL reads %08h after the debug reset, expected 0", what, value));
    end

    // the device's answer, line W, and the loop after it
    rise_cycle = -1;
    while (cycle < ar_cycle + DeviceDelay + WatchAfterAnswer && !stop_request) begin
      @(posedge clk_i);
      if (halted_i === 1'b1 && rise_cycle < 0) rise_cycle = cycle;
      if (gap < 0 && halted_i === 1'b1) break;
    end

    // the HALT record follows halted_o
    for (int i = 0; i < RunBound && halted_i && !halt_seen() && !stop_request; i++)
      @(posedge clk_i);
    halt_at  = find_rec(REC_HALT);
    fault_at = find_rec(REC_EXCEPTION);
    $display(
        "%s: %s: device AR in cycle %0d, answer from cycle %0d%s; records: %s, %s, %0d commits of W",
        test_name, what, ar_cycle, ar_cycle + DeviceDelay, gap < 0 ? "" : $sformatf
        (", reset asserted after the edge of cycle %0d", reset_cycle),
        fault_at >= 0 ? {"exception ", rec_at(fault_at)} : "no exception",
        halt_at >= 0 ? {"halt ", rec_at(halt_at)} : "no halt", count_commits(w_line));

    if (gap < 0) begin
      case (setting)
        ON_WATCH_HALT: begin
          ok = halt_at >= 1 && seen[halt_at].pc == w_next && seen[halt_at-1].kind == REC_COMMIT &&
              seen[halt_at-1].pc == w_line && fault_at < 0;
          check(ok, $sformatf(
                "%s: W (%08h) commits and the core halts before %08h, no exception; first halt %s",
                what,
                w_line,
                w_next,
                rec_at(
                    halt_at
                )
                ));
          if (ok) expect_halted(what, HALT_WATCH, w_next);
        end
        ON_WATCH_FAULT: begin
          ok = fault_at >= 0 && seen[fault_at].pc == w_line && seen[fault_at].cause == int'(EXC_WATCH);
          check(ok, $sformatf(
                "%s: a WATCH exception at W (%08h); first exception %s, cause %0d",
                what,
                w_line,
                rec_at(
                    fault_at
                ),
                fault_at >= 0 ? seen[fault_at].cause : 0
                ));
          if (ok && halted_i) begin
            expect_halted({what, ", breakpoint on EVEC"}, HALT_BREAK, evec);
            tb_top.u_apb.reg_read(DREG_SYS, int'(SR_EPC), value);
            check(value == w_line, $sformatf("%s: EPC %08h, expected W %08h", what, value, w_line));
            tb_top.u_apb.reg_read(DREG_SYS, int'(SR_ECAUSE), value);
            check(value[15:0] == 16'(EXC_WATCH), $sformatf(
                  "%s: ECAUSE %08h, expected cause WATCH on port 0", what, value));
            tb_top.u_apb.reg_read(DREG_SYS, int'(SR_EADDR), value);
            check(value == w_word, $sformatf("%s: EADDR %08h, expected %08h", what, value, w_word));
          end else begin
            check(1'b0, $sformatf("%s: the core halts at the breakpoint on EVEC", what));
          end

          // The handler returns to the line after W, whose load faults as well; the loop then
          // runs with STATUS.EXC clear.
          tb_top.u_apb.write(DBG_BPCTRL, 32'h0);
          if (halted_i) tb_top.u_apb.resume();
          repeat (WatchAfterAnswer) @(posedge clk_i);
          tb_top.u_apb.halt(ok);
        end
        default: begin
          ok = halt_at >= 1 && seen[halt_at].pc == w_line && fault_at < 0;
          check(ok, $sformatf(
                "%s: the core halts before W (%08h); first halt %s", what, w_line, rec_at(halt_at)
                ));
          if (ok) expect_halted(what, HALT_BREAK, w_line);
        end
      endcase
      capture = 1'b0;
      recover(what);
      return;
    end

    // after a debug reset the core runs on: no halt, no exception, the loop counting in K8
    ran = !halted_i;
    if (!ran) begin
      word_t dpc;
      tb_top.u_apb.status(status);
      tb_top.u_apb.read(DBG_DPC, dpc);
      check(1'b0, $sformatf(
            "%s: the core halted in cycle %0d (DSTATUS %08h, DPC %08h), expected it running",
            what,
            rise_cycle,
            status,
            dpc
            ));
    end else begin
      check(rise_cycle < 0 && halt_at < 0, $sformatf(
            "%s: no halt after the debug reset; halted_o rose in cycle %0d, first halt %s",
            what,
            rise_cycle,
            rec_at(
                halt_at
            )
            ));
      tb_top.u_apb.status(status);
      check(status[3:0] == 4'h0, $sformatf(
            "%s: DSTATUS %08h, expected running with reason 0", what, status));
    end
    if (fault_at >= 0) begin
      check(1'b0, $sformatf(
            "%s: an exception after the debug reset, %s, cause %0d; expected none",
            what,
            rec_at(
                fault_at
            ),
            seen[fault_at].cause
            ));
    end else begin
      check(count_commits(w_line) == 1, $sformatf(
            "%s: W committed once, seen %0d times", what, count_commits(w_line)));
    end
    check(lockstep_on && !stop_request, $sformatf("%s: the lockstep with the model is on", what));
    if (ran) begin
      tb_top.u_apb.halt(ok);
      tb_top.u_apb.reg_read(DREG_K, 8, value);
      loop_lines = count_commits(w_loop);
      check(value == word_t'(loop_lines) && loop_lines >= LoopLinesMin, $sformatf(
            "%s: K8 reads %0d with the loop line committed %0d times, at least %0d expected",
            what,
            value,
            loop_lines,
            LoopLinesMin
            ));
    end
    capture = 1'b0;
  endtask

  task automatic run_rst_watch();
    int gaps [$] = '{-1, 1, 3, 5, 7};
    int only;
    bit ok;
    if ($value$plusargs("gap=%d", only)) gaps = '{only};
    wait_mark(1, 5000, ok);
    w_start  = info(0);
    w_line   = info(1);
    w_next   = info(2);
    w_loop   = info(3);
    w_after  = info(4);
    w_word   = info(5);
    w_device = info(6);
    w_spin   = info(7);
    for (int s = 0; s <= int'(ON_BREAK); s++) begin
      foreach (gaps[k]) begin
        if (stop_request) break;
        rst_watch_round(w_setting_e'(s), gaps[k]);
      end
    end
    tb_top.u_axi_mem.hold = 1'b0;
    if (!halted_i) tb_top.u_apb.halt(ok);
    tb_top.u_apb.write(DBG_BPCTRL, 32'h0);
    tb_top.u_apb.write(DBG_WPCTRL, 32'h0);
    tb_top.u_apb.write(DBG_DPC, w_after);
    tb_top.u_apb.resume();
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    case (name)
      "case_dbg_idle_step": run_idle_step();
      "case_dbg_idle_halt": run_idle_halt();
      "case_dbg_idle_watch": run_idle_watch();
      "case_dbg_rst_step": run_rst_step();
      "case_dbg_rst_halt_frozen": run_rst_halt_frozen();
      "case_dbg_rst_watch": run_rst_watch();
      default: ;
    endcase
  end

endmodule

bind tb_top smg_tb_cases_debug u_cases_debug (
    .clk_i    (clk),
    .halted_i (halted),
    .idle_i   (idle),
    .apb_req_i(apb_req)
);
