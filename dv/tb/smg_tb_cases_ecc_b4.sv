module smg_tb_cases_ecc_b4
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input logic clk_i
);

  // words shared with the C case
  localparam word_t QuarterCe = 32'h0000_C000;
  localparam word_t ZwCe = 32'h0000_C040;
  localparam word_t QuarterLineCe = 32'h0000_C080;
  localparam word_t WLineCe = 32'h0000_C0C0;
  localparam word_t DabCe = 32'h0000_C100;
  localparam word_t SplitCe = 32'h0000_C140;
  localparam word_t QuarterUe = 32'h0000_C400;
  localparam word_t ZUe = 32'h0000_C440;
  localparam word_t WUe = 32'h0000_C480;
  localparam word_t DabUe = 32'h0000_C4C0;

  // flip numbering of ecc_flip: check bit j is 32 + j
  localparam int Check = 32;

  localparam int ClassSeq = 0;
  localparam int ClassMem = 5;
  localparam int SeqPair = 14;

  // lines that certainly reported each class, from the model's note of every record
  int ce_lines = 0;
  int ue_lines = 0;

  function automatic void count_reports();
    int quiet;
    int cleared;
    int reported;
    reported = smg_dpi_ecc_note(quiet, cleared);
    if (reported[0]) ce_lines++;
    if (reported[1]) ue_lines++;
  endfunction

  task automatic wait_mark(word_t value, int timeout, output bit ok);
    ok = 1'b0;
    for (int i = 0; i < timeout && !ok && !stop_request; i++) begin
      @(posedge clk_i);
      ok = mark == value;
    end
    check(ok, $sformatf("mark %0h within %0d cycles (mark is %0h)", value, timeout, mark));
  endtask

  function automatic void flip2(word_t addr, int first, int second);
    tb_top.ecc_flip(addr, first);
    tb_top.ecc_flip(addr, second);
  endfunction

  // directed case: CE then UE words under quarter loads and loads into Z and W

  task automatic run_pair();
    bit ok;
    int ce_before;
    int ue_before;
    longint rises;
    wait_mark(1, 4000, ok);
    if (!ok) return;
    tb_top.ecc_flip(QuarterCe + 32'h14, 9);
    tb_top.ecc_flip(ZwCe + 32'h08, Check + 3);
    tb_top.ecc_flip(QuarterLineCe + 32'h0C, 30);
    tb_top.ecc_flip(WLineCe + 32'h04, 0);
    tb_top.ecc_flip(DabCe + 32'h20, 3);
    tb_top.ecc_flip(SplitCe + 32'h18, 17);
    ce_before = ce_lines;
    ue_before = ue_lines;
    rises = ecc_rises_checked;

    wait_mark(2, 4000, ok);
    if (!ok) return;
    check(ce_lines - ce_before == 5 && ue_lines == ue_before, $sformatf(
          "%0d lines reported a CE and %0d a UE, expected the five loads with a CE and none",
          ce_lines - ce_before,
          ue_lines - ue_before
          ));
    flip2(QuarterUe + 32'h0C, 1, 9);
    tb_top.ecc_flip(ZUe + 32'h04, 12);
    flip2(ZUe + 32'h14, 5, Check + 0);
    flip2(WUe + 32'h04, Check + 1, Check + 2);
    flip2(DabUe + 32'h04, 22, 23);
    tb_top.ecc_flip(DabUe + 32'h10, 7);
    ce_before = ce_lines;
    ue_before = ue_lines;

    wait_mark(3, 8000, ok);
    if (!ok) return;
    check(exceptions == 4, $sformatf(
          "%0d exceptions, the four uncorrectable lines raise MEMERR", exceptions));
    check(ue_lines - ue_before == 4 && ce_lines - ce_before == 2, $sformatf(
          "%0d lines reported a UE and %0d a CE, expected four and the two with a CE word too",
          ue_lines - ue_before,
          ce_lines - ce_before
          ));

    // the levels are judged two cycles late
    repeat (4) @(posedge clk_i);
    rises = ecc_rises_checked - rises;
    $display("%s: %0d rises of ecc_ce_o and ecc_ue_o checked to the cycle", test_name, rises);
    check(rises >= 11, $sformatf("%0d rises checked, expected at least 11", rises));
  endtask

  // Random programs with +ecc_pair: the core is halted now and then, ECCSTAT and ECCADDR are read
  // and sometimes cleared by the debugger, and single bits are flipped in words that the coming
  // quarter loads read into Z or W, around the pointers and around recent quarter loads and loads
  // into pair 1. A flip is told to the model as certain only away from the rows of recent DAB
  // loads, because a DAB may still hold the row as it was.

  typedef struct {
    word_t addr;
    int bytes;
    bit dab;
    int port;
  } access_t;

  // the model runs this many lines ahead of a halt to find the coming quarter loads
  localparam int AheadLines = 1000;
  localparam int AheadFlips = 16;

  access_t pair_loads[$];
  access_t dab_loads[2][$];
  bit certain_flip[word_t];
  int certain_flips = 0;
  int quarter_hits = 0;
  int quarter_zw_hits = 0;
  int pair1_hits = 0;
  int rounds = 0;

  function automatic word_t code_word(word_t addr);
    if (in_ptcm(addr)) return smg_dpi_tcm_word(addr - PTCM_BASE);
    return smg_dpi_ext_word(addr);
  endfunction

  function automatic bit near_dab(word_t addr);
    for (int port = 0; port < 2; port++) begin
      for (int i = 0; i < dab_loads[port].size(); i++) begin
        access_t load;
        load = dab_loads[port][i];
        if (addr + 128 >= load.addr && addr < load.addr + word_t'(load.bytes) + 128) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a load of the committed line that read a word flipped as certain; the model stepped the line
  // last, so its accesses are the newest in the model's list, in the order of the line's words
  function automatic void note_hit(access_t load, bit quarter, bit reported);
    word_t first;
    word_t last;
    first = {load.addr[31:2], 2'b00};
    last  = (load.addr + word_t'(load.bytes) - 1) & ~32'h3;
    for (word_t a = first; a <= last; a += 4) begin
      longint unsigned mask;
      if (!certain_flip.exists(a)) continue;
      mask = smg_dpi_ecc_mask(a);
      certain_flip.delete(a);
      if (!reported || $countones(mask[38:0]) != 1) continue;
      if (quarter) begin
        quarter_hits++;
        if (!load.dab && a - first >= load.bytes / 2) quarter_zw_hits++;
      end else begin
        pair1_hits++;
      end
    end
  endfunction

  function automatic void watch_line();
    word_t words[4];
    int count;
    int fields[4];
    int mem_words;
    int seen;
    int quiet;
    int cleared;
    bit reported;
    if (last_rec.kind != REC_COMMIT) return;
    count = 0;
    for (int i = 0; i < 4; i++) begin
      words[i] = code_word(last_rec.pc + 4 * i);
      count++;
      if (words[i][31]) break;
    end
    fields = '{default: 0};
    if (words[0][30:28] == 3'(ClassSeq) && words[0][27:24] == 4'(SeqPair)) begin
      for (int k = 1; k < 4; k++) fields[k] = int'(words[0][2*k-1-:2]);
    end
    mem_words = 0;
    for (int i = 0; i < count; i++) if (words[i][30:28] == 3'(ClassMem)) mem_words++;
    reported = smg_dpi_ecc_note(quiet, cleared) & 1;
    seen = 0;
    for (int i = 0; i < count; i++) begin
      access_t load;
      int route;
      if (words[i][30:28] != 3'(ClassMem)) continue;
      load.addr = smg_dpi_recent_access(mem_words - 1 - seen);
      seen++;
      load.bytes = 4 << words[i][25:24];
      load.dab = words[i][20];
      load.port = int'(words[i][27]);
      route = int'(words[i][23:21]);
      if (words[i][26] || !in_dmem(load.addr)) continue;
      if (load.dab) begin
        dab_loads[load.port].push_back(load);
        if (dab_loads[load.port].size() > 8) void'(dab_loads[load.port].pop_front());
      end
      if (route == 6 || (route < 4 && fields[i] != 0)) begin
        note_hit(load, route == 6, reported);
        pair_loads.push_back(load);
        if (pair_loads.size() > 32) void'(pair_loads.pop_front());
      end
    end
  endfunction

  // one word flipped in a single bit, certain unless a DAB may hold its row
  function automatic void flip_word(word_t a);
    bit sure;
    if (a < 32'h0000_1000 || a >= DMA_WIN_LO || smg_dpi_ecc_mask(a) != 0) return;
    sure = !near_dab(a);
    tb_top.ecc_flip(a, $urandom_range(38), sure);
    if (sure) begin
      certain_flip[a] = 1'b1;
      certain_flips++;
    end
  endfunction

  // Words that the coming quarter loads read into Z or W, words in and next to recent quarter and
  // pair-1 loads, and words around the pointer registers that the random programs use. Most of
  // their accesses start at the pointer, so every word of an octet there is flipped.
  function automatic void flip_near_loads(word_t pointers[16]);
    int ahead;

    // words near past loads need not be read again, so flips there alone can leave a program
    // with no corrected word on Z or W
    ahead = smg_dpi_ahead_quarter(AheadLines);
    for (int k = 0; k < ahead && k < AheadFlips; k++) flip_word(smg_dpi_ahead_word(k));

    for (int k = 0; k < 16 && pair_loads.size() > 0; k++) begin
      access_t load;
      word_t base;
      int step;
      int word;
      load = pair_loads[$urandom_range(pair_loads.size()-1)];
      base = {load.addr[31:2], 2'b00};
      step = int'($urandom_range(3)) - 1;
      word = int'($urandom_range(load.bytes / 4 - 1));
      flip_word(base + word_t'(load.bytes * step + 4 * word));
    end
    foreach (pointers[i]) begin
      for (int w = 0; w < 8; w++) flip_word({pointers[i][31:2], 2'b00} + word_t'(4 * w));
    end
    for (int k = 0; k < 32; k++) begin
      word_t p;
      p = pointers[$urandom_range(15)];
      flip_word({p[31:2], 2'b00} + word_t'(4 * (int'($urandom_range(31)) - 16)));
    end
  endfunction

  task automatic random_rounds();
    wait (tb_top.ecc_flipping || stop_request);
    while (!stop_request && smg_dpi_done() == 0) begin
      bit ok;
      word_t value;
      word_t pointers[16];
      repeat ($urandom_range(800, 400)) @(posedge clk_i);
      if (stop_request || smg_dpi_done() != 0) break;
      tb_top.u_apb.halt(ok);

      // a program that ended before the halt is left to tb_top, which halts it again
      if (!ok || stop_request || smg_dpi_done() != 0) break;

      // the store queue and a pending repair drain before anything is flipped
      repeat (24) @(posedge clk_i);
      tb_top.u_apb.reg_read(DREG_SYS, SR_ECCSTAT, value);
      tb_top.u_apb.reg_read(DREG_SYS, SR_ECCADDR, value);
      if (rounds % 2 == 1) tb_top.u_apb.reg_write(DREG_SYS, SR_ECCSTAT, 32'h6);
      for (int i = 0; i < 16; i++) begin
        tb_top.u_apb.reg_read(i < 8 ? DREG_J : DREG_K, i % 8, pointers[i]);
      end
      flip_near_loads(pointers);
      tb_top.resume_core();
      rounds++;
    end
  endtask

  task automatic run_random_pair();
    fork
      forever begin
        @(rec_event);
        watch_line();
      end
    join_none
    random_rounds();
    while (!stop_request && smg_dpi_done() == 0) @(posedge clk_i);
    $display(
        "%s: %0d debugger rounds, %0d words flipped as certain, of which %0d were read back corrected by quarter loads (%0d on Z or W) and %0d by loads into pair 1",
        test_name, rounds, certain_flips, quarter_hits, quarter_zw_hits, pair1_hits);
    check(rounds > 0, "the debugger halted the program and read ECCSTAT");
    check(quarter_zw_hits > 0 && pair1_hits > 0,
          "a quarter load gave Z or W a corrected word, and so did a load into pair 1");
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    if (name == "case_ecc_pair") begin
      fork
        forever begin
          @(rec_event);
          count_reports();
        end
      join_none
      run_pair();
    end
    if (name inside {"random", "random_irq"} && $test$plusargs("ecc") && $test$plusargs("ecc_pair"))
      run_random_pair();
  end

endmodule

bind tb_top smg_tb_cases_ecc_b4 u_cases_ecc_b4 (.clk_i(clk));
