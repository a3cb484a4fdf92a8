`timescale 1ns / 1ps

// alignment buffer against a model of the line stream: lines of one to four words at every
// offset, straddling blocks, predicted redirects, flushes in mid-line, back-pressure and the
// LOOP predecode
module tb_fetch_align;
  import smg_pkg::*;
  import smg_fetch_pkg::*;

  localparam int unsigned NUM_LINES = 400;
  localparam int unsigned WORDS = 2048;
  localparam word_t BASE = PTCM_BASE;

  typedef struct {
    int    len;
    bit    bad;
    bit    loop;
    word_t pc;
  } prog_line_t;

  typedef struct {
    word_t                         pc;
    int                            count;
    logic [LINE_MAX-1:0][XLEN-1:0] instr;
    word_t                         pred_npc;
    logic                          taken;
    logic [1:0]                    loop;
    bit                            is_loop;
    bit                            setup_seen;
    bit                            loop_early;
    bit                            jump;
    btb_look_t                     btb;
  } exp_line_t;

  // a BTB lookup per word address, so that a line must carry the one of its own last word
  function automatic btb_look_t look_at(word_t addr);
    logic [31:0] h;
    h = addr * 32'h9E37_79B1;
    return btb_look_t'(h[31:26]);
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  int unsigned lfsr;

  function automatic int unsigned rnd();
    lfsr = lfsr ^ (lfsr << 13);
    lfsr = lfsr ^ (lfsr >> 17);
    lfsr = lfsr ^ (lfsr << 5);
    return lfsr;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % unsigned'(hi - lo + 1));
  endfunction

  // program
  prog_line_t lines[NUM_LINES];
  word_t prog[WORDS];
  int line_at[WORDS];

  function automatic void gen_program();
    int w;
    w = rnd_range(0, 3);
    for (int w2 = 0; w2 < WORDS; w2++) begin
      prog[w2] = {1'b1, 3'(CLS_ALU), 28'(rnd())};
      line_at[w2] = -1;
    end
    for (int k = 0; k < NUM_LINES; k++) begin
      lines[k].len = rnd_range(1, 4);
      lines[k].bad = (lines[k].len == 4) && (k < NUM_LINES - 1) && (rnd_range(0, 15) == 0);
      lines[k].loop = !lines[k].bad && (rnd_range(0, 7) == 0);
      lines[k].pc = BASE + 4 * w;
      line_at[w] = k;
      for (int i = 0; i < lines[k].len; i++) begin
        prog[w+i] = {i == lines[k].len - 1 && !lines[k].bad, 3'(CLS_ALU), 28'(rnd())};
      end
      if (lines[k].loop) begin
        int p;
        p = rnd_range(0, lines[k].len - 1);
        prog[w+p] = {p == lines[k].len - 1, 3'(CLS_SEQ), 4'(SEQ_LOOP), 24'(rnd())};
        if (p > 0 && rnd_range(0, 1) == 1) prog[w+p-1] = {1'b0, 3'(CLS_IMMX), 28'(rnd())};
      end
      w += lines[k].len;
    end
  endfunction

  // device under test
  logic push;
  fblock_t push_blk;
  logic [AB_CNT_W-1:0] count;
  logic flush;
  fetch_line_t line;
  logic line_ready;
  loop_setup_t setup;

  smg_fetch_align u_align (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_i      (push),
      .push_blk_i  (push_blk),
      .count_o     (count),
      .flush_i     (flush),
      .line_o      (line),
      .line_ready_i(line_ready),
      .setup_o     (setup)
  );

  // block source following a random path through the program
  exp_line_t expected[$];
  int cur_line;
  int cur_pos;
  bit cur_jump;
  int cur_target;
  int delivered;
  int loops_seen;
  int early_loops;
  int straddles;

  function automatic word_t loop_count_of(int k, output bit ok, output logic idx, output word_t le);
    int w0;
    ok = 1'b0;
    idx = 1'b0;
    le = '0;
    loop_count_of = '0;
    w0 = int'((lines[k].pc - BASE) >> 2);
    for (int i = 0; i < lines[k].len; i++) begin
      word_t instr;
      instr = prog[w0+i];
      if (instr[30:28] == CLS_SEQ && instr[27:24] == SEQ_LOOP && !ok) begin
        word_t cnt;
        ok  = 1'b1;
        idx = instr[23];
        cnt = {22'd0, instr[21:12]};
        if (i > 0 && prog[w0+i-1][30:28] == CLS_IMMX) cnt = {prog[w0+i-1][21:0], instr[21:12]};
        if (instr[22]) cnt = '1;
        else if (cnt == 0) cnt = 1;
        le = lines[k].pc + {18'd0, instr[11:0], 2'b00};
        loop_count_of = cnt;
      end
    end
  endfunction

  task automatic start_line(int k);
    exp_line_t e;
    int w0;
    cur_line = k;
    cur_pos = 0;
    cur_jump = !lines[k].bad && (rnd_range(0, 4) == 0 || k == NUM_LINES - 1);
    cur_target = rnd_range(0, NUM_LINES - 1);
    w0 = int'((lines[k].pc - BASE) >> 2);
    e.pc = lines[k].pc;
    e.count = lines[k].len;
    e.instr = '0;
    for (int i = 0; i < lines[k].len; i++) e.instr[i] = prog[w0+i];
    e.pred_npc = cur_jump ? lines[cur_target].pc : lines[k].pc + 4 * lines[k].len;
    e.taken = 1'b0;
    e.loop = 2'b00;
    e.jump = cur_jump;
    e.is_loop = lines[k].loop;
    e.setup_seen = 1'b0;
    e.loop_early = 1'b0;
    e.btb = look_at(lines[k].pc + 4 * (lines[k].len - 1));
    if (int'(lines[k].pc[3:2]) + lines[k].len > 4) straddles++;
    expected.push_back(e);
  endtask

  // the kind of a predicted redirect is carried but not interpreted by the buffer; a block
  // marked early had its LOOP set up by fetch, so the buffer must not set it up again
  logic [2:0] jump_kind;

  task automatic make_block(output fblock_t blk);
    word_t addr;
    int first;
    addr = lines[cur_line].pc + 4 * cur_pos;
    first = int'(addr[3:2]);
    blk = '0;
    blk.blk = addr[XLEN-1:4];
    blk.first = word_off_t'(first);
    blk.last = 2'd3;
    blk.early = rnd_range(0, 2) == 0;
    for (int i = 0; i < BLK_WORDS; i++) begin
      blk.words[i] = prog[((addr-BASE)>>2)-first+i];
      blk.look[i]  = look_at({addr[XLEN-1:4], 2'(i), 2'b00});
    end
    for (int i = first; i < BLK_WORDS; i++) begin
      if (blk.words[i][30:28] == CLS_SEQ && blk.words[i][27:24] == SEQ_LOOP) begin
        expected[$].loop_early = blk.early;
      end
      cur_pos++;
      if (cur_pos == lines[cur_line].len) begin
        if (cur_jump) begin
          jump_kind = 3'(rnd_range(0, 2));
          blk.last = word_off_t'(i);
          blk.redir = 1'b1;
          blk.target = lines[cur_target].pc;
          blk.taken = jump_kind == 0;
          blk.loop = (jump_kind == 1) ? 2'b01 : (jump_kind == 2) ? 2'b10 : 2'b00;
          expected[$].taken = blk.taken;
          expected[$].loop = blk.loop;
          start_line(cur_target);
          break;
        end
        start_line(cur_line + 1);
      end
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      push = 1'b0;
      flush = 1'b0;
      line_ready = 1'b0;
      push_blk = '0;
    end else begin
      flush = rnd_range(0, 60) == 0;
      line_ready = rnd_range(0, 3) != 0;
      push = 1'b0;
      #0.1;

      // output handshake
      if (line.valid && line_ready && !flush) begin
        exp_line_t e;
        bit ok;
        check(expected.size() > 0, "line delivered with none expected");
        if (expected.size() > 0) begin
          e = expected.pop_front();
          ok = (line.pc == e.pc) && (int'(line.count) == e.count) && (line.instr == e.instr) &&
              (line.pred_npc == e.pred_npc) && (line.pred_taken == e.taken) &&
              (line.pred_loop == e.loop) && (line.btb == e.btb) && !line.fetch_err;
          check(ok, $sformatf(
                "line %h count %0d npc %h btb %h, expected %h count %0d npc %h btb %h",
                line.pc,
                line.count,
                line.pred_npc,
                line.btb,
                e.pc,
                e.count,
                e.pred_npc,
                e.btb
                ));
          check(!e.is_loop || e.loop_early || e.setup_seen, $sformatf(
                "LOOP line %h was not predecoded", e.pc));
          if (e.is_loop && e.loop_early) early_loops++;
          delivered++;
        end
      end

      // LOOP predecode of the line moving into the output register
      if (setup.valid) begin
        bit ok;
        logic idx;
        word_t le;
        word_t lc;
        int k;
        loops_seen++;
        check(expected.size() > 0 && expected[0].is_loop, "setup from a line without LOOP");
        check(expected.size() > 0 && !expected[0].loop_early,
              "setup of a LOOP that fetch had set up");
        if (expected.size() > 0 && expected[0].is_loop) begin
          k = line_at[(expected[0].pc-BASE)>>2];
          lc = loop_count_of(k, ok, idx, le);
          expected[0].setup_seen = 1'b1;
          check(
              setup.idx == idx && setup.lc == lc && setup.le == le &&
                setup.ls == lines[k].pc + 4 * lines[k].len,
              $sformatf(
              "setup of %h: idx %0d lc %h ls %h le %h",
              expected[0].pc,
              setup.idx,
              setup.lc,
              setup.ls,
              setup.le
              ));
        end
      end

      if (flush) begin
        expected.delete();
        start_line(rnd_range(0, NUM_LINES - 2));
      end else if (count < AB_CNT_W'(AB_DEPTH) && rnd_range(0, 4) != 0) begin
        push = 1'b1;
        make_block(push_blk);
      end
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    lfsr = 32'h2545_F491 ^ seed;
    delivered = 0;
    loops_seen = 0;
    early_loops = 0;
    straddles = 0;
    gen_program();
    expected.delete();
    start_line(0);
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (40000) @(posedge clk);
    $display(
        "%0d lines delivered, %0d LOOP setups, %0d LOOPs set up by fetch, %0d straddling lines",
        delivered, loops_seen, early_loops, straddles);
    check(delivered > 10000 && loops_seen > 50 && early_loops > 50, "too little traffic");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fetch_align failed");
    $finish;
  end

endmodule
