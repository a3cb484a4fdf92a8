module smg_tb_cases_ecc
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input logic clk_i,
    input logic halted_i
);

  // words shared with the C cases
  localparam word_t LoadRow = 32'h0000_4000;
  localparam word_t UeRow = 32'h0000_4040;
  localparam word_t DabRow = 32'h0000_5000;
  localparam word_t S1Row = 32'h0000_6000;
  localparam word_t S1ColdRow = 32'h0000_7000;
  localparam word_t StoreRow = 32'h0000_8000;
  localparam word_t DebugRow = 32'h0000_9000;
  localparam word_t ToggleRow = 32'h0000_A000;
  localparam word_t DmaRow = 32'h0003_0100;
  localparam word_t NextRow = 32'h0000_B000;

  // flip numbering of ecc_flip: check bit j is 32 + j
  localparam int Check = 32;

  task automatic wait_mark(word_t value, int timeout, output bit ok);
    ok = 1'b0;
    for (int i = 0; i < timeout && !ok && !stop_request; i++) begin
      @(posedge clk_i);
      ok = mark == value;
    end
    check(ok, $sformatf("mark %0h within %0d cycles (mark is %0h)", value, timeout, mark));
  endtask

  task automatic halt();
    bit ok;
    tb_top.u_apb.halt(ok);
  endtask

  task automatic resume();
    tb_top.u_apb.resume();
    for (int i = 0; i < 100 && halted_i; i++) @(posedge clk_i);
    check(!halted_i, "the core resumes");
  endtask

  function automatic void flip2(word_t addr, int first, int second);
    tb_top.ecc_flip(addr, first);
    tb_top.ecc_flip(addr, second);
  endfunction

  // loads from the RAM

  task automatic run_load();
    bit ok;
    wait_mark(1, 4000, ok);
    if (!ok) return;
    tb_top.ecc_flip(LoadRow + 32'h04, 5);
    tb_top.ecc_flip(LoadRow + 32'h0C, 31);
    tb_top.ecc_flip(LoadRow + 32'h28, Check + 2);
    wait_mark(2, 4000, ok);
    if (!ok) return;
    flip2(UeRow + 32'h04, 1, 9);
    flip2(UeRow + 32'h28, Check + 0, Check + 4);
    flip2(UeRow + 32'h30, 3, Check + 6);
    wait_mark(3, 8000, ok);
    check(exceptions == 3, $sformatf(
          "%0d exceptions, the three uncorrectable lines raise MEMERR", exceptions));
  endtask

  task automatic run_load_store();
    bit ok;
    wait_mark(1, 4000, ok);
    if (!ok) return;
    flip2(StoreRow + 32'h4C, 0, 1);
    flip2(StoreRow + 32'h14, 7, 20);
    flip2(StoreRow + 32'h20, 2, 3);
    flip2(StoreRow + 32'h24, 5, Check + 1);
    wait_mark(2, 8000, ok);
    check(exceptions == 4, $sformatf(
          "%0d exceptions, the two lines with a store and the two with an uncached access raise MEMERR",
          exceptions
          ));
  endtask

  task automatic run_dab();
    bit ok;
    wait_mark(1, 4000, ok);
    if (!ok) return;
    tb_top.ecc_flip(DabRow + 32'h14, 12);
    tb_top.ecc_flip(DabRow + 32'h30, Check + 1);
    tb_top.ecc_flip(DabRow + 32'h84, 0);
    flip2(DabRow + 32'hA0, 22, 23);
    flip2(DabRow + 32'hA4, 2, 3);
    wait_mark(2, 8000, ok);
    check(exceptions == 1, $sformatf(
          "%0d exceptions, only the load that uses a bad word faults", exceptions));
  endtask

  task automatic run_dab_flip();
    bit ok;
    wait_mark(1, 4000, ok);
    if (!ok) return;
    tb_top.ecc_flip(S1Row + 32'h34, 17);
    flip2(S1Row + 32'h38, 4, Check + 3);
    tb_top.ecc_flip(S1ColdRow + 32'h34, 30);
    flip2(S1ColdRow + 32'h3C, 8, 9);
    wait_mark(2, 8000, ok);
    check(
        exceptions == 2, $sformatf(
        "%0d exceptions, both rows served from the DAB report their uncorrectable word", exceptions
        ));
  endtask

  // debug reads at mark 1 and writes at mark 2, while halted; the model predicts data and PSLVERR

  task automatic run_debug(bit writes);
    bit ok;
    bit err;
    word_t value;
    wait_mark(1, 4000, ok);
    if (!ok) return;
    halt();
    tb_top.ecc_flip(DebugRow + 32'h04, 3);
    flip2(DebugRow + 32'h08, 3, 4);
    tb_top.ecc_flip(DebugRow + 32'h0C, Check + 5);
    if (!writes) begin
      tb_top.u_apb.mem_read_checked(DebugRow + 32'h04, value, err);
      check(!err && value == dmem_expected_word(DebugRow + 32'h04), $sformatf(
            "debug read of a CE word gives %08h, PSLVERR %0b", value, err));
      tb_top.u_apb.mem_read_checked(DebugRow + 32'h08, value, err);
      check(err, "debug read of a UE word answers PSLVERR");
      tb_top.u_apb.mem_read_checked(DebugRow + 32'h0C, value, err);
      check(!err && value == dmem_expected_word(DebugRow + 32'h0C), $sformatf(
            "debug read of a word with a flipped check bit gives %08h, PSLVERR %0b", value, err));

      // the model holds ECCSTAT against its bounds, and the outputs against the read
      tb_top.u_apb.reg_read(DREG_SYS, SR_ECCSTAT, value);
      check(value[2:1] == 2'b11, $sformatf("ECCSTAT %08h after a CE and a UE debug read", value));
    end
    resume();
    wait_mark(2, 4000, ok);
    if (!ok) return;
    if (writes) begin
      halt();
      tb_top.u_apb.mem_write(DebugRow, 32'h0000_0001);
      tb_top.u_apb.mem_write(DebugRow + 32'h08, 32'h1234_5678);
      flip2(DebugRow + 32'h10, 0, 13);
      tb_top.u_apb.mem_write(DebugRow + 32'h10, 32'hFFFF_FFFF);
      tb_top.u_apb.mem_read_checked(DebugRow + 32'h10, value, err);
      check(!err && value == 32'hFFFF_FFFF, $sformatf(
            "debug read after a debug write gives %08h, PSLVERR %0b", value, err));
      resume();
    end
    wait_mark(3, 4000, ok);
  endtask

  // DMA read beats and partial-word writes in bank 3

  function automatic bit dma_done();
    return tb_top.u_dma.directed_q.size() == 0 && tb_top.u_dma.idle();
  endfunction

  task automatic wait_dma_idle();
    @(posedge clk_i);
    for (int i = 0; i < 4000 && !dma_done(); i++) @(posedge clk_i);
    check(dma_done(), "the directed DMA transactions finish");
  endtask

  task automatic run_dma_read();
    bit ok;
    longint errors;
    wait_mark(1, 4000, ok);
    if (!ok) return;
    tb_top.ecc_flip(DmaRow + 32'h04, 11);
    tb_top.ecc_flip(DmaRow + 32'h18, Check + 6);
    flip2(DmaRow + 32'h44, 0, 31);
    flip2(DmaRow + 32'hA4, Check + 1, Check + 2);
    errors = tb_top.u_dma.ecc_read_errors;
    tb_top.u_dma.queue_burst(1'b0, DmaRow, 0, '1);
    tb_top.u_dma.queue_burst(1'b0, DmaRow + 32'h40, 0, '1);
    tb_top.u_dma.queue_burst(1'b0, DmaRow + 32'h80, 3, '1);
    tb_top.u_dma.queue_burst(1'b0, DmaRow + 32'hA8, 0, '1);
    wait_dma_idle();
    errors = tb_top.u_dma.ecc_read_errors - errors;
    check(errors == 2, $sformatf(
          "%0d read beats answered SLVERR, expected the two that carry a UE word", errors));
    wait_mark(2, 8000, ok);
  endtask

  task automatic run_dma_partial();
    bit ok;
    longint wr_errors;
    longint rd_errors;
    wait_mark(1, 4000, ok);
    if (!ok) return;
    tb_top.ecc_flip(DmaRow + 32'h04, 11);
    flip2(DmaRow + 32'h44, 6, Check + 0);
    wr_errors = tb_top.u_dma.ecc_write_errors;
    rd_errors = tb_top.u_dma.ecc_read_errors;

    // two bytes of the flipped word and the whole next word, in each row
    tb_top.u_dma.queue_burst(1'b1, DmaRow, 0, 32'h0000_0F60);
    tb_top.u_dma.queue_burst(1'b1, DmaRow + 32'h40, 0, 32'h0000_0F30);
    wait_dma_idle();
    tb_top.u_dma.queue_burst(1'b0, DmaRow, 0, '1);
    tb_top.u_dma.queue_burst(1'b0, DmaRow + 32'h40, 0, '1);
    wait_dma_idle();
    wr_errors = tb_top.u_dma.ecc_write_errors - wr_errors;
    rd_errors = tb_top.u_dma.ecc_read_errors - rd_errors;
    check(wr_errors == 1, $sformatf(
          "%0d write bursts answered SLVERR, expected the one merging into a UE word", wr_errors));
    check(rd_errors == 1, $sformatf(
          "%0d read beats answered SLVERR, expected the UE word the write left as it was", rd_errors
          ));
    check(smg_dpi_ecc_mask(DmaRow + 32'h04) == 0, "the merge rewrote the CE word");
    wait_mark(2, 8000, ok);
  endtask

  // EN toggled by the program while loads and DMA run

  task automatic run_en_toggle();
    bit ok;
    wait_mark(1, 4000, ok);
    if (!ok) return;
    tb_top.ecc_flip(ToggleRow + 32'h04, 0);
    tb_top.ecc_flip(ToggleRow + 32'h10, 12);
    tb_top.ecc_flip(ToggleRow + 32'h48, Check + 3);
    tb_top.ecc_flip(ToggleRow + 32'h50, 31);
    tb_top.ecc_flip(32'h0003_8204, 9);
    tb_top.ecc_flip(32'h0003_8A10, Check + 4);
    tb_top.u_dma.win_lo = 32'h0003_8000;
    tb_top.u_dma.win_hi = 32'h0003_9000;
    tb_top.u_dma.err_pct = 0;
    tb_top.u_dma.issue_pct = 60;
    tb_top.u_dma.mode = DMA_RANDOM;
    wait_mark(2, 40000, ok);
    tb_top.u_dma.mode = DMA_OFF;
    check(tb_top.u_dma.beats_checked > 0, "DMA ran while EN changed");
  endtask

  // The line after each load that corrects a word reads or clears the flags, and the debugger
  // reads and clears them while halted. The outputs are held to the cycle by the checks of the
  // monitor and the APB driver; this case makes sure those checks ran, that every read of ECCSTAT
  // was compared with the outputs, and that each line after such a load committed in the cycle
  // after it.

  longint load_reports [$];
  longint record_cycles[$];

  task automatic watch_reports();
    forever begin
      int quiet;
      int cleared;
      @(rec_event);
      record_cycles.push_back(last_rec.cycle);
      if (smg_dpi_ecc_note(quiet, cleared) & 1) load_reports.push_back(last_rec.cycle);
    end
  endtask

  function automatic bit recorded(longint at);
    foreach (record_cycles[i]) if (record_cycles[i] == at) return 1'b1;
    return 1'b0;
  endfunction

  task automatic run_mfs_after_load();
    bit ok;
    bit err;
    word_t value;
    longint rises;
    longint lows;
    longint reads;
    wait_mark(1, 4000, ok);
    if (!ok) return;
    tb_top.ecc_flip(NextRow + 32'h004, 5);
    tb_top.ecc_flip(NextRow + 32'h048, Check + 3);
    tb_top.ecc_flip(NextRow + 32'h08C, 20);
    tb_top.ecc_flip(NextRow + 32'h100, 11);
    tb_top.ecc_flip(NextRow + 32'h144, 25);
    rises = ecc_rises_checked;
    lows  = ecc_lows_checked;
    reads = ecc_reads_checked;
    fork
      watch_reports();
    join_none

    wait_mark(2, 4000, ok);
    if (!ok) return;
    halt();
    tb_top.ecc_flip(NextRow + 32'h0D0, 7);
    flip2(NextRow + 32'h0F4, 2, 3);
    tb_top.u_apb.mem_read_checked(NextRow + 32'h0D0, value, err);
    check(!err && value == dmem_expected_word(NextRow + 32'h0D0), $sformatf(
          "debug read of a CE word gives %08h, PSLVERR %0b", value, err));
    tb_top.u_apb.mem_read_checked(NextRow + 32'h0F4, value, err);
    check(err, "debug read of a UE word answers PSLVERR");
    tb_top.u_apb.reg_read(DREG_SYS, SR_ECCSTAT, value);
    check(value[2:1] == 2'b11, $sformatf("ECCSTAT %08h after a CE and a UE debug read", value));
    tb_top.u_apb.reg_write(DREG_SYS, SR_ECCSTAT, 32'h6);
    tb_top.u_apb.reg_read(DREG_SYS, SR_ECCSTAT, value);
    check(value[2:1] == 2'b00, $sformatf("ECCSTAT %08h after the debugger cleared it", value));
    resume();

    wait_mark(3, 4000, ok);
    if (!ok) return;

    // the levels are judged two cycles late
    repeat (4) @(posedge clk_i);
    check(load_reports.size() == 5, $sformatf(
          "%0d lines reported a CE, expected the five loads", load_reports.size()));
    foreach (load_reports[i]) begin
      check(recorded(load_reports[i] + 1), $sformatf(
            "the line after the load of cycle %0d commits in the next cycle", load_reports[i]));
    end
    rises = ecc_rises_checked - rises;
    lows  = ecc_lows_checked - lows;
    reads = ecc_reads_checked - reads;
    $display("%s: %0d rises and %0d low levels of ecc_ce_o and ecc_ue_o checked to the cycle",
             test_name, rises, lows);
    $display("%s: %0d reads of ECCSTAT compared with the outputs", test_name, reads);
    check(rises >= 5 && lows >= 10, $sformatf(
          "%0d rises and %0d low levels checked, expected at least 5 and 10", rises, lows));
    check(reads == 7, $sformatf(
          "%0d reads of ECCSTAT compared, expected 5 by MFS and 2 by the debugger", reads));
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    case (name)
      "case_ecc_load": run_load();
      "case_ecc_load_store": run_load_store();
      "case_ecc_dab": run_dab();
      "case_ecc_dab_flip": run_dab_flip();
      "case_ecc_debug_read": run_debug(1'b0);
      "case_ecc_debug_write": run_debug(1'b1);
      "case_ecc_dma_read": run_dma_read();
      "case_ecc_dma_partial": run_dma_partial();
      "case_ecc_en_toggle": run_en_toggle();
      "case_ecc_mfs_after_load": run_mfs_after_load();
      default: ;
    endcase
  end

endmodule

bind tb_top smg_tb_cases_ecc u_cases_ecc (
    .clk_i   (clk),
    .halted_i(halted)
);
