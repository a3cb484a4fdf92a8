module smg_tb_cases_b4
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input logic clk_i
);

  // words shared with the C cases and kernels
  localparam word_t InfoAddr = 32'h0000_0C00;
  localparam word_t CaseExceptions = 32'h0000_0C00;
  localparam word_t CaseBreakPc = 32'h0000_0C04;
  localparam word_t CaseGo = 32'h0000_0C08;
  localparam word_t MarkPass = 32'hB400_0000;
  localparam word_t MarkDmaOn = 32'hB40D_0000;
  localparam word_t MarkDone = 32'hB4D0_B4D0;
  localparam int InfoPass0 = 9;
  localparam int InfoPassWords = 4;
  localparam int KindFirQ15 = 1;
  localparam int KindMatmul = 2;
  localparam int KindFirFp32 = 3;

  // goals of the four-block build
  localparam real FirQ15Goal = 0.80;
  localparam real MatmulGoal = 0.85;
  localparam real DmaSlowdownMax = 0.03;

  localparam int CaseCycles = 200000;
  localparam int DbgRegsel = 12'h050;
  localparam int DbgRegdata = 12'h054;

  function automatic word_t info(int index);
    return dmem_expected_word(InfoAddr + 4 * index);
  endfunction

  task automatic wait_mark(word_t value, output bit ok);
    ok = 1'b0;
    for (int i = 0; i < CaseCycles && !ok && !stop_request && smg_dpi_done() == 0; i++) begin
      @(posedge clk_i);
      ok = mark == value;
    end
    ok = ok || mark == value;
    check(ok || stop_request, $sformatf(
          "%s reaches its mark %08h (mark is %08h)", test_name, value, mark));
  endtask

  // kernels

  function automatic word_t half_at(word_t base, int index);
    word_t a;
    a = base + 2 * index;
    return (dmem_expected_word({a[31:2], 2'b00}) >> (8 * a[1:0])) & 32'hFFFF;
  endfunction

  // inputs and outputs as the lockstep left them, for the NumPy check
  task automatic dump_kernel(int kind);
    string path;
    int fd;
    int n1;
    int n2;
    if (!$value$plusargs("b4_dump=%s", path)) return;
    n1 = int'(info(1));
    n2 = int'(info(2));
    fd = $fopen(path, "w");
    check(fd != 0, $sformatf("%s opens", path));
    if (fd == 0) return;
    $fdisplay(fd, "# written by the testbench from the committed stores");
    if (kind == KindMatmul) begin
      $fdisplay(fd, "matmul %0d 64", n1);
      for (int i = 0; i < n1; i++)
      for (int k = 0; k < n1; k++)
      $fdisplay(fd, "a %08h", dmem_expected_word(info(3) + 4 * (k * n1 + i)));
      for (int i = 0; i < n1 * n1; i++)
      $fdisplay(fd, "b %08h", dmem_expected_word(info(4) + 4 * i));
      for (int i = 0; i < n1 * n1; i++)
      $fdisplay(fd, "c %08h", dmem_expected_word(info(5) + 4 * i));
    end else begin
      $fdisplay(fd, "fir %s %0d %0d %0d", kind == KindFirQ15 ? "q15" : "fp32", n1, n2,
                kind == KindFirQ15 ? 0 : 50);
      for (int t = 0; t < n1; t++) $fdisplay(fd, "h %08h", dmem_expected_word(info(4) + 4 * t));
      for (int i = 0; i < n1 + n2 - 1; i++) begin
        $fdisplay(fd, "x %08h", kind == KindFirQ15 ? half_at(info(3), i) : dmem_expected_word(
                  info(3) + 4 * i));
      end
      for (int i = 0; i < n2; i++) begin
        $fdisplay(fd, "y %08h", kind == KindFirQ15 ? half_at(info(5), i) : dmem_expected_word(
                  info(5) + 4 * i));
      end
    end
    $fclose(fd);
  endtask

  // the rate of one pass from the counters the program read around it
  function automatic real pass_rate(int pass, output word_t cycles);
    word_t ops;
    cycles = info(InfoPass0 + InfoPassWords * pass);
    ops = info(InfoPass0 + InfoPassWords * pass + 2);
    return cycles == 0 ? 0.0 : real'(ops) / (real'(info(7)) * real'(cycles));
  endfunction

  task automatic run_kernel();
    int kind;
    int passes;
    real goal;
    bit ok;
    longint beats_before;
    longint beats_during;
    wait_mark(MarkPass, ok);
    if (!ok) return;
    passes = int'(info(8));
    fork
      begin
        if (passes > 1) begin
          wait_mark(MarkDmaOn, ok);
          tb_top.u_dma.mode = DMA_STREAM;
          tb_top.u_dma.stream_lo = DMA_WIN_LO;
          tb_top.u_dma.stream_hi = DMA_WIN_HI;
          wait_mark(MarkPass | 1, ok);
          beats_before = tb_top.u_dma.w_beats;
        end
      end
    join_none
    wait_mark(MarkDone, ok);
    if (!ok) return;
    beats_during = tb_top.u_dma.w_beats - beats_before;
    tb_top.u_dma.drain();
    kind = int'(info(0));
    goal = kind == KindFirQ15 ? FirQ15Goal : kind == KindMatmul ? MatmulGoal : 0.0;
    for (int pass = 0; pass < passes; pass++) begin
      word_t cycles;
      word_t lines;
      word_t ops;
      real   rate;
      rate  = pass_rate(pass, cycles);
      lines = info(InfoPass0 + InfoPassWords * pass + 1);
      ops   = info(InfoPass0 + InfoPassWords * pass + 2);
      check(cycles > 0 && cycles < 32'd1_000_000, $sformatf("CYCLE_LO advanced by %0d", cycles));
      check(ops >= info(6), $sformatf(
            "the core counted %0d lane operations, the kernel needs %0d", ops, info(6)));
      $display(
          "%s: pass %0d, %0d cycles, %0d lines, %0d lane operations counted (%0d needed), %0.2f%% of %0d a cycle, %0.2f%% useful%s",
          test_name, pass, cycles, lines, ops, info(6), 100.0 * rate, info(7), 100.0 * real'(info(6
          )) / (real'(info(7)) * real'(cycles)), goal == 0.0 ? ", no goal" : $sformatf
          (", goal %0.0f%% %s", 100.0 * goal, rate >= goal ? "MET" : "MISSED"));
      check(rate >= goal, $sformatf("pass %0d reaches the goal of %0.0f%%", pass, 100.0 * goal));
    end
    if (passes > 1) begin
      word_t quiet;
      word_t busy;
      real   slowdown;
      void'(pass_rate(0, quiet));
      void'(pass_rate(1, busy));
      slowdown = real'(busy) / real'(quiet) - 1.0;
      $display("%s: %0d cycles with DMA streaming, %0d without, slowdown %0.2f%%, limit %0.0f%% %s",
               test_name, busy, quiet, 100.0 * slowdown, 100.0 * DmaSlowdownMax,
               slowdown <= DmaSlowdownMax ? "MET" : "MISSED");
      $display("%s: DMA wrote %0d beats of 32 bytes from the pass's mark to the end mark",
               test_name, beats_during);
      check(beats_during >= longint'(busy) * 9 / 10,
            "DMA streamed at least 0.9 beats of 32 bytes a cycle during the FIR");
      check(real'(busy) <= real'(quiet) * (1.0 + DmaSlowdownMax),
            "the FIR slowed down by at most the limit with DMA streaming");
    end
    dump_kernel(kind);
  endtask

  // directed cases

  task automatic expect_exceptions();
    longint want;
    want = longint'(dmem_expected_word(CaseExceptions));
    check(exceptions == want, $sformatf(
          "%s raised %0d exceptions, the case has %0d", test_name, exceptions, want));
  endtask

  task automatic regdata_refused(int file, int index);
    word_t value;
    tb_top.u_apb.write(DbgRegsel, word_t'(file) | (word_t'(index) << 8));
    tb_top.u_apb.read(DbgRegdata, value, 1'b1);
    tb_top.u_apb.write(DbgRegdata, 32'hDEAD_0000 | word_t'(file), 1'b1);
  endtask

  task automatic let_go();
    tb_top.u_apb.mem_write(CaseGo, 32'h1);
    tb_top.u_apb.resume();
  endtask

  // the two-block build refuses REGDATA for files 8 to 15 and changes nothing
  task automatic case_two_block();
    bit ok;
    word_t value;
    wait_mark(32'h1, ok);
    if (!ok) return;
    tb_top.u_apb.halt(ok);
    check(ok, "the core halts for the debugger");
    if (!ok) return;
    for (int file = 8; file < 16; file++) regdata_refused(file, file == 10 || file == 11 ? 8 : 1);
    // the registers that the low three bits of files 8, 9, 10 and 15 would reach
    for (int index = 0; index < 4; index++) begin
      tb_top.u_apb.reg_read(0, index, value);
      tb_top.u_apb.reg_read(1, index, value);
    end
    tb_top.u_apb.reg_read(2, 8, value);
    tb_top.u_apb.reg_read(7, 1, value);
    let_go();
  endtask

  // REGDATA of Z, W, ZA and WA while halted, then a breakpoint and steps on prefix lines
  task automatic case_debug();
    bit ok;
    word_t value;
    word_t dpc;
    word_t bp_pc;
    wait_mark(32'h1, ok);
    if (!ok) return;
    tb_top.u_apb.halt(ok);
    check(ok, "the core halts for the debugger");
    if (!ok) return;

    // reads against the model, writes then reads back
    for (int file = 8; file < 10; file++) begin
      for (int index = 0; index < 64; index += 9) tb_top.u_apb.reg_read(file, index, value);
      tb_top.u_apb.reg_write(file, 5, 32'h5A5A_0000 | word_t'(file));
      tb_top.u_apb.reg_read(file, 5, value);
      check(value == (32'h5A5A_0000 | word_t'(file)), $sformatf(
            "file %0d register 5 reads %08h after a debug write", file, value));
      tb_top.u_apb.reg_write(file, 6, 32'h0000_0100 + word_t'(file));
    end
    for (int file = 10; file < 12; file++) begin
      for (int index = 0; index < 16; index++) tb_top.u_apb.reg_read(file, index, value);
      tb_top.u_apb.reg_write(file, 2, 32'h1234_5678);
      tb_top.u_apb.reg_write(file, 8 + 2, 32'h0000_00A5);
      tb_top.u_apb.reg_read(file, 2, value);
      check(value == 32'h1234_5678, $sformatf("file %0d accumulator 2 low reads %08h", file, value
            ));
      tb_top.u_apb.reg_read(file, 8 + 2, value);
      check(value[7:0] == 8'hA5, $sformatf("file %0d accumulator 2 high reads %08h", file, value));
    end
    for (int file = 12; file < 16; file++) regdata_refused(file, 0);
    tb_top.u_apb.reg_read(0, 5, value);
    tb_top.u_apb.reg_read(1, 5, value);

    // a breakpoint on a line that holds the prefix, then three steps
    bp_pc = dmem_expected_word(CaseBreakPc);
    tb_top.u_apb.write(DBG_BPADDR0, bp_pc);
    tb_top.u_apb.write(DBG_BPCTRL, 32'h1);
    let_go();
    wait (mark == 32'h2 || stop_request);
    tb_top.wait_halted(2000, ok);
    check(ok, "the core halts at the breakpoint");
    if (!ok) return;
    tb_top.expect_reason(HALT_BREAK);
    tb_top.u_apb.read(DBG_DPC, dpc);
    check(dpc == bp_pc, $sformatf("breakpoint halt with DPC %08h, expected %08h", dpc, bp_pc));
    tb_top.u_apb.write(DBG_BPCTRL, 32'h0);
    for (int i = 0; i < 3; i++) begin
      rec_note_t rec;
      fork
        tb_top.u_apb.step();
        begin
          tb_top.next_record(rec);
          check(rec.kind == REC_COMMIT && rec.pc == dpc, $sformatf(
                "step %0d committed kind %0d pc %08h, expected the line at DPC %08h",
                i,
                rec.kind,
                rec.pc,
                dpc
                ));
          tb_top.next_record(rec);
          check(rec.kind == REC_HALT, "the core halts again after one line");
        end
      join
      tb_top.wait_halted(100, ok);
      tb_top.expect_reason(HALT_STEP);
      tb_top.u_apb.read(DBG_DPC, dpc);
      check(dpc == rec.pc, $sformatf(
            "DPC %08h after step %0d, the halt record gives %08h", dpc, i, rec.pc));
    end
    tb_top.u_apb.resume();
  endtask

  // Uncached loads into pair 1: the first three passes run with the AXI memory at full speed, with
  // backpressure and latency, and slow. In the last pass each of the first loads is held on the
  // bus while an interrupt arrives. The load's line is the oldest once its read is out, so nothing
  // commits while it is held, and it commits before the interrupt is entered.
  localparam word_t CaseUncLoads = 32'h0000_0C0C;
  localparam int UncPasses = 4;
  localparam int UncIrqSource = 5;
  localparam int UncIrqLoads = 6;
  localparam int UncHoldCycles = 24;

  task automatic hold_uncached_read(int load, output bit ok);
    longint reads;
    longint taken;
    longint records_held;
    longint commits_held;
    int waited;
    reads = tb_top.u_axi_mem.data_reads;
    tb_top.u_axi_mem.hold = 1'b1;
    waited = 0;
    while (tb_top.u_axi_mem.data_reads == reads && !stop_request && waited < CaseCycles) begin
      @(posedge clk_i);
      waited++;
    end
    ok = tb_top.u_axi_mem.data_reads != reads;
    if (!ok) return;

    // the read is out: raise the interrupt and keep the response back
    @(posedge clk_i);
    taken = interrupts;
    records_held = records;
    commits_held = commits;
    tb_top.u_irq.pulse(UncIrqSource, 3);
    repeat (UncHoldCycles) @(posedge clk_i);
    check(tb_top.u_axi_mem.outstanding_rd[1] == 1 && records == records_held, $sformatf(
          "uncached load %0d held on the bus: %0d records while held, %0d reads outstanding",
          load,
          records - records_held,
          tb_top.u_axi_mem.outstanding_rd[1]
          ));
    tb_top.u_axi_mem.hold = 1'b0;
    waited = 0;
    while (interrupts == taken && !stop_request && waited < 2000) begin
      @(posedge clk_i);
      waited++;
    end
    check(interrupts > taken && commits > commits_held, $sformatf(
          "uncached load %0d: the interrupt is entered after the load's line commits (%0d interrupts, %0d lines)",
          load,
          interrupts - taken,
          commits - commits_held
          ));
  endtask

  task automatic case_uncached();
    bit ok;
    int ready[3] = '{100, 30, 60};
    int latency[3] = '{0, 6, 0};
    longint reads_at[UncPasses+1];
    longint cycle_at[UncPasses+1];
    int held;
    for (int pass = 0; pass < UncPasses; pass++) begin
      wait_mark(word_t'(pass + 1), ok);
      if (!ok) return;
      reads_at[pass] = tb_top.u_axi_mem.data_reads;
      cycle_at[pass] = cycle;
      if (pass < 3) begin
        tb_top.u_axi_mem.ready_pct = ready[pass];
        tb_top.u_axi_mem.latency_max = latency[pass];
        tb_top.u_axi_mem.slow = pass == 2;
      end
    end
    tb_top.u_axi_mem.slow = 1'b0;
    tb_top.u_axi_mem.ready_pct = 70;
    tb_top.u_axi_mem.latency_max = 3;

    held = 0;
    for (int load = 0; load < UncIrqLoads && !stop_request; load++) begin
      hold_uncached_read(load, ok);
      if (!ok) break;
      held++;
    end
    tb_top.u_axi_mem.hold = 1'b0;
    check(held == UncIrqLoads, $sformatf(
          "%0d of %0d uncached loads were held with an interrupt pending", held, UncIrqLoads));

    wait_mark(word_t'(UncPasses + 1), ok);
    if (!ok) return;
    reads_at[UncPasses] = tb_top.u_axi_mem.data_reads;
    cycle_at[UncPasses] = cycle;
    for (int pass = 0; pass < UncPasses; pass++) begin
      $display("%s: pass %0d, %0d uncached reads in %0d cycles", test_name, pass,
               reads_at[pass+1] - reads_at[pass], cycle_at[pass+1] - cycle_at[pass]);
    end
    check(reads_at[UncPasses] == longint'(dmem_expected_word(CaseUncLoads)), $sformatf(
          "%0d uncached reads on the AXI master, the program commits %0d uncached loads",
          reads_at[UncPasses],
          dmem_expected_word(
              CaseUncLoads
          )
          ));
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    case (name)
      "case_fir_q15_b4", "case_fir_q15_dma_b4", "case_fir_fp32_b4", "case_matmul_fp32_b4":
      run_kernel();
      "case_pair_two_block": case_two_block();
      "case_pair_debug": case_debug();
      "case_pair_uncached": case_uncached();
      default: ;
    endcase
  end

  // the exceptions a pair case must raise, counted when the program has ended and before the
  // testbench halts the core to compare memory
  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    if (name.len() > 10 && name.substr(0, 9) == "case_pair_") begin
      while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
      if (!stop_request) expect_exceptions();
    end
  end

endmodule

// The cases run beside tb_top's own sequence, which loads the program and ends the run.
bind tb_top smg_tb_cases_b4 u_cases_b4 (.clk_i(clk));
