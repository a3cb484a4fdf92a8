module smg_tb_cases_flow
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input logic clk_i,
    input logic halted_i
);

  // words and sequences shared with the C cases
  localparam word_t DabRowBank0 = 32'h0000_13C0;
  localparam word_t DabRowBank2 = 32'h0002_13C0;
  localparam word_t DabCheckBase = 32'h0000_0200;
  localparam word_t DabStoreValue = 32'h5A5A_3C3C;
  localparam int DabSeqs = 6;
  localparam word_t DabRow[DabSeqs] = '{
      DabRowBank0,
      DabRowBank2,
      DabRowBank0,
      DabRowBank0,
      DabRowBank0,
      DabRowBank0
  };
  localparam bit DabTwoLoads[DabSeqs] = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1};
  localparam bit DabYoungerStore[DabSeqs] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1};
  localparam word_t CodeStage = 32'h0002_8000;
  localparam int CodeStageMax = 256;

  // The program's wait after each mark runs 200 lines, so the model must have the DMA words before
  // about that many lines have committed.
  localparam int DmaLinesMax = 150;

  // lines before the stores of a sequence drain
  localparam int DrainCycles = 20;

  task automatic wait_mark(word_t value, int timeout, output bit ok);
    ok = 1'b0;
    for (int i = 0; i < timeout && !ok && !stop_request; i++) begin
      @(posedge clk_i);
      ok = mark == value;
    end
    check(ok, $sformatf("mark %0h within %0d cycles (mark is %0h)", value, timeout, mark));
  endtask

  // one 32-byte row through the DMA slave; the model takes the words once the write is answered
  task automatic dma_row(word_t addr, word_t words[VEC_WORDS]);
    int n;
    longint errors;
    errors = tb_top.u_dma.errors_seen;
    tb_top.u_dma.queue_directed(1'b1, addr);
    n = tb_top.u_dma.directed_q.size();
    for (int w = 0; w < VEC_WORDS; w++) tb_top.u_dma.directed_q[n-1].data[0][32*w+:32] = words[w];
    while (tb_top.u_dma.directed_q.size() != 0) @(posedge clk_i);
    tb_top.u_dma.drain();
    check(tb_top.u_dma.errors_seen == errors, $sformatf(
          "the DMA write of the row at %08h is answered OKAY", addr));
    for (int w = 0; w < VEC_WORDS; w++) smg_dpi_dma_written(addr + 4 * w, words[w]);
  endtask

  // DAB loads around an INIT line

  function automatic word_t pattern(int s, int w);
    return 32'hA000_8000 | (word_t'(s) << 20) | (word_t'(w) << 16) | (word_t'(s) << 4) | word_t'(w);
  endfunction

  // the word a load reads at a halfword offset of the row
  function automatic word_t at_offset(word_t row[VEC_WORDS], int offset);
    logic [16*2*VEC_WORDS-1:0] bits;
    for (int w = 0; w < VEC_WORDS; w++) bits[32*w+:32] = row[w];
    return bits[8*offset+:32];
  endfunction

  // the words that sequence s left at its check words: before INIT the DMA row, after it zero
  // with the store of a younger line on top
  task automatic dab_check(int s);
    word_t dma_row_words[VEC_WORDS];
    word_t swept_row[VEC_WORDS];
    word_t want[6];
    string names[6] = '{
        "line 1 port 0",
        "line 1 port 1 word 0",
        "line 1 port 1 word 1",
        "after INIT port 0",
        "after INIT port 1 word 0",
        "after INIT port 1 word 1"
    };
    for (int w = 0; w < VEC_WORDS; w++) begin
      dma_row_words[w] = pattern(s, w);
      swept_row[w] = 0;
    end
    if (DabYoungerStore[s]) swept_row[1] = DabStoreValue;
    want[0] = at_offset(dma_row_words, 2);
    want[1] = at_offset(dma_row_words, 6);
    want[2] = at_offset(dma_row_words, 10);
    want[3] = at_offset(swept_row, 2);
    want[4] = at_offset(swept_row, 6);
    want[5] = at_offset(swept_row, 10);
    for (int k = 0; k < 6; k++) begin
      word_t seen;
      if (k >= 4 && !DabTwoLoads[s]) continue;
      seen = tb_top.dmem_peek(DabCheckBase + 32 * s + 4 * k);
      check(seen == want[k], $sformatf(
            "sequence %0d at %08h, %s: loaded %08h, expected %08h",
            s,
            DabRow[s],
            names[k],
            seen,
            want[k]
            ));
    end
  endtask

  task automatic run_dab_after_init();
    bit ok;
    for (int s = 0; s < DabSeqs; s++) begin
      word_t row[VEC_WORDS];
      longint lines;
      wait_mark(s + 1, 40000, ok);
      if (!ok) return;
      lines = commits;
      if (s > 0) begin
        repeat (DrainCycles) @(posedge clk_i);
        dab_check(s - 1);
      end
      for (int w = 0; w < VEC_WORDS; w++) row[w] = pattern(s, w);
      dma_row(DabRow[s], row);
      check(commits - lines < DmaLinesMax, $sformatf(
            "the DMA write of sequence %0d was answered within the program's wait (%0d lines)",
            s,
            commits - lines
            ));
    end
    wait_mark(DabSeqs + 1, 40000, ok);
    if (!ok) return;
    repeat (DrainCycles) @(posedge clk_i);
    dab_check(DabSeqs - 1);
  endtask

  // A BTB entry left by old code: halted at the old program's end, the new program is written
  // over it by DMA and the core resumes at it, as in the boot flow.
  task automatic run_btb_stale();
    bit ok;
    word_t base;
    word_t count;
    wait_mark(1, 20000, ok);
    if (!ok) return;
    tb_top.u_apb.halt(ok);
    if (!ok) return;
    base  = smg_dpi_dmem_word(CodeStage);
    count = smg_dpi_dmem_word(CodeStage + 4);
    check(base[4:0] == 0 && count % VEC_WORDS == 0 && count != 0 && count <= CodeStageMax,
          $sformatf("staged code of %0d words at %08h", count, base));
    for (int r = 0; r < int'(count) / VEC_WORDS; r++) begin
      word_t row[VEC_WORDS];
      for (int w = 0; w < VEC_WORDS; w++) begin
        row[w] = smg_dpi_dmem_word(CodeStage + 8 + 4 * (VEC_WORDS * r + w));
      end
      dma_row(base + 32 * r, row);
    end
    $display("%s: %0d words of new code loaded by DMA at %08h, resumed there in cycle %0d",
             test_name, count, base, cycle);
    tb_top.u_apb.write(DBG_DPC, base);
    tb_top.resume_core();
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (smg_dpi_done() == 1) tb_top.check_results();
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    case (name)
      "case_dab_after_init": run_dab_after_init();
      "case_btb_stale_entry", "case_btb_stale_loop_end", "case_btb_stale_call": run_btb_stale();
      default: ;
    endcase
  end

endmodule

bind tb_top smg_tb_cases_flow u_cases_flow (
    .clk_i   (clk),
    .halted_i(halted)
);
