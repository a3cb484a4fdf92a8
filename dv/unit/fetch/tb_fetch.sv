`timescale 1ns / 1ps

// front end and program memory against a line-level model of the sequencer: every line that
// reaches E1 must be the line the program runs next, the mispredict penalty is exact,
// zero-overhead loop bodies run at one line per cycle, and a branch that misses in a full BTB set
// leaves the set alone
module tb_fetch #(
    parameter bit ICACHE = 1'b1
);
  import smg_pkg::*;

  localparam int unsigned WORDS = PTCM_SIZE / 4;
  localparam int unsigned CODE_WORDS = WORDS / 2;
  localparam int unsigned MAX_LINES = 1024;
  localparam word_t EXT_BASE = 32'h0100_0000;
  localparam word_t EXT_CODE = 32'h0040_0000;
  localparam int unsigned EXT_WORDS = 16384;
  localparam int unsigned FUNCS = 8;
  localparam int unsigned CALL_DEPTH = 32;
  localparam int unsigned ALL_WORDS = WORDS + EXT_WORDS;

  typedef enum int {
    L_FILL,
    L_BAD,
    L_JUMP,
    L_BR,
    L_CALL,
    L_RET,
    L_LOOP,
    L_EXT
  } line_kind_e;

  typedef struct {
    line_kind_e kind;
    int         len;
    int         target;
    int         loop_idx;
    int         loop_end;
    int         count;
    logic       count_reg;
    logic       immx;
    int         bias;
    word_t      pc;
  } line_t;

  // architectural state seen by E1 and by commit; a function that calls another saves J31 on
  // entry and restores it before its return, which the model keeps as a stack of saved links.
  // first_pass marks a loop set up late whose end has not been reached yet.
  typedef struct packed {
    word_t                       pc;
    word_t                       j31;
    word_t [CALL_DEPTH-1:0]      saved;
    logic [$clog2(CALL_DEPTH):0] depth;
    loop_regs_t                  loop;
    logic [1:0]                  first_pass;
  } arch_t;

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

  // ---------------------------------------------------------------------------------------
  // program

  line_t lines[MAX_LINES];
  int num_lines;
  int line_at[ALL_WORDS];
  word_t prog[ALL_WORDS];
  int func_first;
  int ext_split;

  // program words live in the program memory and, with the cache, in external memory
  function automatic int widx(word_t addr);
    if (addr[31:16] == PTCM_BASE[31:16]) return int'((addr - PTCM_BASE) >> 2);
    if (ICACHE && addr >= EXT_CODE && addr < EXT_CODE + 4 * EXT_WORDS) begin
      return WORDS + int'((addr - EXT_CODE) >> 2);
    end
    return -1;
  endfunction
  int unsigned lfsr = 32'h1234_5678;

  function automatic int unsigned rnd();
    lfsr = lfsr ^ (lfsr << 13);
    lfsr = lfsr ^ (lfsr >> 17);
    lfsr = lfsr ^ (lfsr << 5);
    return lfsr;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % unsigned'(hi - lo + 1));
  endfunction

  function automatic word_t filler(bit last);
    return {last, 3'(CLS_ALU), 28'(rnd())};
  endfunction

  function automatic void new_line(line_kind_e kind, int len);
    lines[num_lines] = '{
        kind: kind,
        len: len,
        target: 0,
        loop_idx: 0,
        loop_end: 0,
        count: 0,
        count_reg: 1'b0,
        immx: 1'b0,
        bias: 50,
        pc: '0
    };
    num_lines++;
  endfunction

  // random program: loops (nested, shared ends, register counts), branches, jumps forward,
  // calls to leaf functions, illegal four-word lines and optional jumps to external memory
  function automatic void gen_program(bit with_ext);
    int main_lines;
    int funcs[FUNCS];
    num_lines  = 0;
    main_lines = 150;
    ext_split  = -1;
    while (num_lines < main_lines - 12) begin
      int r;
      r = rnd_range(0, 99);
      // with the cache the second half of the main program runs from external memory
      if (ICACHE && ext_split < 0 && num_lines >= main_lines / 2) begin
        new_line(L_JUMP, rnd_range(1, 4));
        lines[num_lines-1].target = num_lines;
        ext_split = num_lines;
        continue;
      end
      if (r < 10) begin
        int loop_line, body_end, inner_line, inner_end;
        loop_line = num_lines;
        new_line(L_LOOP, rnd_range(1, 4));
        lines[loop_line].loop_idx = 0;
        lines[loop_line].count = rnd_range(0, 5);
        body_end = loop_line + rnd_range(2, 8);
        inner_line = -1;
        inner_end = -1;
        if (rnd_range(0, 1) == 1) begin
          inner_line = loop_line + 1;
          inner_end  = rnd_range(inner_line + 1, body_end);
        end
        while (num_lines <= body_end) begin
          int k;
          k = num_lines;
          if (k == inner_line) begin
            new_line(L_LOOP, rnd_range(1, 4));
            lines[k].loop_idx = 1;
            lines[k].count = rnd_range(1, 6);
            lines[k].loop_end = inner_end;
          end else if (k == body_end || k == inner_end || rnd_range(0, 3) != 0) begin
            new_line(L_FILL, rnd_range(1, 4));
          end else begin
            new_line(L_BR, rnd_range(1, 4));
            lines[k].target = rnd_range(k + 1, body_end);
            lines[k].bias   = rnd_range(10, 90);
          end
        end
        lines[loop_line].loop_end = body_end;
      end else if (r < 18) begin
        int loop_line, body_end;
        loop_line = num_lines;
        new_line(L_LOOP, rnd_range(1, 4));
        lines[loop_line].loop_idx = 1;
        lines[loop_line].count = rnd_range(1, 7);
        lines[loop_line].count_reg = rnd_range(0, 3) == 0;
        lines[loop_line].immx = !lines[loop_line].count_reg && lines[loop_line].len > 1 &&
            rnd_range(0, 3) == 0;
        body_end = loop_line + rnd_range(1, 4);
        while (num_lines <= body_end) new_line(L_FILL, rnd_range(1, 4));
        lines[loop_line].loop_end = body_end;
      end else if (r < 30) begin
        new_line(L_BR, rnd_range(1, 4));
        lines[num_lines-1].target = rnd_range(0, main_lines - 1);
        lines[num_lines-1].bias   = rnd_range(5, 95);
      end else if (r < 35) begin
        new_line(L_JUMP, rnd_range(1, 4));
        lines[num_lines-1].target = rnd_range(num_lines, main_lines - 1);
      end else if (r < 43) begin
        new_line(L_CALL, rnd_range(1, 4));
        lines[num_lines-1].target = -rnd_range(1, FUNCS);
      end else if (r < 45) begin
        new_line(L_BAD, 4);
      end else if (r < 47 && with_ext) begin
        new_line(L_EXT, rnd_range(1, 4));
      end else begin
        new_line(L_FILL, rnd_range(1, 4));
      end
    end
    while (num_lines < main_lines - 1) new_line(L_FILL, rnd_range(1, 4));
    new_line(L_JUMP, rnd_range(1, 4));
    lines[num_lines-1].target = 0;

    // functions, each of which may call a later one, so calls nest up to FUNCS deep
    for (int f = 0; f < FUNCS; f++) begin
      int n;
      funcs[f] = num_lines;
      if (f == 0) func_first = num_lines;
      n = rnd_range(1, 4);
      for (int k = 0; k < n; k++) new_line(L_FILL, rnd_range(1, 4));
      if (f < FUNCS - 1 && rnd_range(0, 2) != 0) begin
        new_line(L_CALL, rnd_range(1, 4));
        lines[num_lines-1].target = -rnd_range(f + 2, FUNCS);
      end
      new_line(L_RET, rnd_range(1, 4));
    end
    for (int k = 0; k < num_lines; k++) begin
      if (lines[k].kind == L_CALL) lines[k].target = funcs[-lines[k].target-1];
    end
  endfunction

  // place the lines, a LOOP line is sized so that its body often starts a fetch block
  function automatic void layout(word_t base);
    word_t addr;
    int func_num;
    func_num = 0;
    addr = base;
    for (int k = 0; k < num_lines; k++) begin
      // functions 8 KB apart share cache sets and evict each other
      if (ICACHE && k == ext_split) addr = EXT_CODE + 32'h1000 + 4 * rnd_range(0, 15);
      if (ICACHE && k >= func_first && (k == func_first || lines[k-1].kind == L_RET)) begin
        addr = EXT_CODE + 32'h2000 * func_num + 4 * rnd_range(0, 15);
        func_num++;
      end
      if (lines[k].kind == L_LOOP && rnd_range(0, 1) == 1) begin
        lines[k].len  = 4 - int'(addr[3:2]);
        lines[k].immx = lines[k].immx && lines[k].len > 1;
      end
      lines[k].pc = addr;
      addr += 4 * lines[k].len;
    end
  endfunction

  function automatic word_t last_word(int k);
    return lines[k].pc + 4 * (lines[k].len - 1);
  endfunction

  function automatic void encode();
    for (int w = 0; w < ALL_WORDS; w++) begin
      prog[w] = filler(1'b1);
      line_at[w] = -1;
    end
    for (int k = 0; k < num_lines; k++) begin
      int w0;
      word_t seq;
      w0 = widx(lines[k].pc);
      line_at[w0] = k;
      for (int i = 0; i < lines[k].len; i++) prog[w0+i] = filler(i == lines[k].len - 1);
      seq = '0;
      case (lines[k].kind)
        L_JUMP, L_CALL: begin
          word_t off;
          off = (lines[lines[k].target].pc - lines[k].pc) >> 2;
          seq = {
            1'b0, 3'(CLS_SEQ), (lines[k].kind == L_JUMP) ? 4'(SEQ_JUMP) : 4'(SEQ_CALL), off[23:0]
          };
        end
        L_EXT: begin
          word_t off;
          off = (EXT_BASE - lines[k].pc) >> 2;
          seq = {1'b0, 3'(CLS_SEQ), 4'(SEQ_JUMP), off[23:0]};
        end
        L_BR: begin
          word_t off;
          off = (lines[lines[k].target].pc - lines[k].pc) >> 2;
          seq = {1'b0, 3'(CLS_SEQ), 4'(SEQ_BR), 5'(COND_ALWAYS), off[18:0]};
        end
        L_RET:   seq = {1'b0, 3'(CLS_SEQ), 4'(SEQ_RET), 24'd0};
        L_LOOP: begin
          word_t e;
          e = (last_word(lines[k].loop_end) - lines[k].pc) >> 2;
          seq = {
            1'b0,
            3'(CLS_SEQ),
            4'(SEQ_LOOP),
            1'(lines[k].loop_idx),
            lines[k].count_reg,
            lines[k].count_reg ? 10'(5 << 5) : 10'(lines[k].count),
            e[11:0]
          };
          if (lines[k].immx) prog[w0+lines[k].len-2] = {1'b0, 3'(CLS_IMMX), 28'd0};
        end
        default: ;
      endcase
      if (lines[k].kind == L_BAD) prog[w0+3][31] = 1'b0;
      if (lines[k].kind != L_FILL && lines[k].kind != L_BAD) begin
        prog[w0+lines[k].len-1] = seq | {1'b1, 31'd0};
      end
    end
  endfunction

  // Fetch sets up a LOOP from its own block unless it fetched another LOOP in that block or the
  // word ahead of it, a possible prefix, lies in the block before. Such a LOOP is set up from the
  // alignment buffer, and the first end of its loop may be corrected in E1. Fetch entered the
  // block at entry, and every word from there to the block's end counts.
  function automatic bit late_setup(int k, word_t entry);
    word_t loop_word;
    loop_word  = last_word(k);
    late_setup = loop_word[3:2] == 2'd0 && lines[k].len > 1;
    for (int j = 0; j < num_lines; j++) begin
      word_t other;
      other = last_word(j);
      if (j != k && lines[j].kind == L_LOOP && other[31:4] == loop_word[31:4] && other >= entry) begin
        late_setup = 1'b1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // device under test

  logic imem_req, imem_gnt, imem_rvalid, imem_err, imem_flush;
  word_t imem_addr;
  logic [127:0] imem_rdata;
  fetch_line_t line;
  logic line_ready;
  redirect_t e1_redirect, e4_redirect;
  btb_update_t btb_upd;
  logic e1_leave, commit, loop_wr;
  logic commit_call, commit_ret;
  logic [XLEN-3:0] commit_link;
  logic [2:0] loop_wr_idx;
  word_t loop_wr_data;
  loop_fx_t e1_fx, commit_fx;
  loop_regs_t e1_loop, commit_loop;
  tcm_req_t dma_req, dbg_req;
  logic dma_gnt, dbg_gnt;
  tcm_rsp_t dma_rsp, dbg_rsp;
  refill_req_t refill_req;
  logic refill_gnt;
  refill_beat_t refill_beat;
  word_t boot_addr;

  smg_fetch #(
      .ICACHE_EN(ICACHE)
  ) u_fetch (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .boot_addr_i     (boot_addr),
      .halted_i        (1'b0),
      .imem_req_o      (imem_req),
      .imem_addr_o     (imem_addr),
      .imem_gnt_i      (imem_gnt),
      .imem_rvalid_i   (imem_rvalid),
      .imem_rdata_i    (imem_rdata),
      .imem_err_i      (imem_err),
      .imem_flush_o    (imem_flush),
      .line_o          (line),
      .line_ready_i    (line_ready),
      .e1_redirect_i   (e1_redirect),
      .e1_btb_upd_i    (btb_upd),
      .e4_redirect_i   (e4_redirect),
      .e1_leave_i      (e1_leave),
      .e1_loop_fx_i    (e1_fx),
      .e1_loop_o       (e1_loop),
      .commit_i        (commit),
      .commit_loop_fx_i(commit_fx),
      .commit_call_i   (commit_call),
      .commit_ret_i    (commit_ret),
      .commit_link_i   (commit_link),
      .loop_wr_i       (loop_wr),
      .loop_wr_idx_i   (loop_wr_idx),
      .loop_wr_data_i  (loop_wr_data),
      .commit_loop_o   (commit_loop)
  );

  smg_imem #(
      .ICACHE_EN(ICACHE)
  ) u_imem (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fetch_req_i   (imem_req),
      .fetch_addr_i  (imem_addr),
      .fetch_gnt_o   (imem_gnt),
      .fetch_rvalid_o(imem_rvalid),
      .fetch_rdata_o (imem_rdata),
      .fetch_err_o   (imem_err),
      .fetch_flush_i (imem_flush),
      .icache_inv_i  (1'b0),
      .dma_req_i     (dma_req),
      .dma_gnt_o     (dma_gnt),
      .dma_rsp_o     (dma_rsp),
      .dbg_req_i     (dbg_req),
      .dbg_gnt_o     (dbg_gnt),
      .dbg_rsp_o     (dbg_rsp),
      .refill_req_o  (refill_req),
      .refill_gnt_i  (refill_gnt),
      .refill_beat_i (refill_beat)
  );

  task automatic load_program();
    for (int r = 0; r < PTCM_ROWS; r++) begin
      logic [ROW_W-1:0] row;
      for (int w = 0; w < 8; w++) row[w*32+:32] = prog[r*8+w];
      u_imem.u_ptcm.u_ram.mem_q[r] = row;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // pipeline model: DE is the front end's output register, then IS, E1, and E2 to E4

  typedef struct packed {
    logic     valid;
    logic     err;
    logic     refetch;
    logic     call;
    logic     ret;
    word_t    pc;
    word_t    next_pc;
    loop_fx_t fx;
    arch_t    post;
  } late_t;

  fetch_line_t is_q, e1_q;

  // event counts, printed so that a run shows what it exercised
  int count_loop_pred, count_taken_pred, count_f2_setups, count_f2_correct, count_err_lines;
  int count_gap_checks;
  int count_weak_hits;
  int count_stale_fix, count_loop_cut;
  int count_follow_late;
  bit f2_followed;
  int count_cache_straddles;
  int count_refills;
  int count_hit_under_refill;
  int count_taken_straddles;
  bit prev_taken;
  word_t block_entry;
  bit fell_through;

  if (ICACHE) begin : g_cache_events
    always @(posedge clk) begin
      if (rst_n && u_imem.g_cache.u_icache.rvalid_o && u_imem.g_cache.u_icache.refill_active_q &&
          !u_imem.g_cache.u_icache.forward) begin
        count_hit_under_refill++;
      end
    end
  end
  int count_loop_mispredicts;
  int count_late_mispredicts;
  int count_ret_checks;
  int count_nested_ret_checks;
  int count_ret_btb_misses;
  // return stack: the flush epoch in which the call at each depth entered E1
  int ras_epoch;
  int call_epoch[CALL_DEPTH+1];
  bit [1:0] reg_count_loop;
  late_t late_q[3];
  arch_t st;
  arch_t committed;
  logic [1:0][31:0] dummy;

  int unsigned cycle;
  int e1_lines;
  int mispredicts;
  int last_redirect_cycle;
  int expect_gap;
  int last_e1_cycle;
  bit strict_timing;
  bit backpressure;
  bit late_flushes;
  bit dma_on;
  int loop_body_lo, loop_body_hi, loop_iter_seen;
  int body_gaps, body_pairs;
  int last_body_line;

  function automatic loop_fx_t loop_step(input arch_t prior, input int k, input bit transfer,
                                         inout word_t next_pc, output arch_t after);
    loop_fx_t fx;
    word_t end_addr;
    fx = '0;
    after = prior;
    end_addr = last_word(k);
    if (!transfer) begin
      bit redirected;
      redirected = 1'b0;
      for (int n = 1; n >= 0; n--) begin
        if (!redirected && after.loop.lc[n] != 0 && after.loop.le[n] == end_addr) begin
          after.first_pass[n] = 1'b0;
          if (after.loop.lc[n] > 1) begin
            fx.dec[n] = 1'b1;
            after.loop.lc[n] = after.loop.lc[n] - 1;
            next_pc = after.loop.ls[n];
            redirected = 1'b1;
          end else begin
            fx.exit[n] = 1'b1;
            after.loop.lc[n] = 0;
          end
        end
      end
    end
    if (lines[k].kind == L_LOOP) begin
      word_t cnt;
      cnt = lines[k].count_reg ? word_t'(lines[k].count + 2) :
          lines[k].immx ? word_t'(lines[k].count) : word_t'(lines[k].count);
      if (cnt == 0) cnt = 1;
      fx.setup = 1'b1;
      fx.setup_idx = 1'(lines[k].loop_idx);
      fx.setup_lc = cnt;
      fx.setup_ls = lines[k].pc + 4 * lines[k].len;
      fx.setup_le = last_word(lines[k].loop_end);
      after.loop.lc[fx.setup_idx] = fx.setup_lc;
      after.loop.ls[fx.setup_idx] = fx.setup_ls;
      after.loop.le[fx.setup_idx] = fx.setup_le;
    end
    return fx;
  endfunction

  // A return whose call entered E1 since the last flush from E4, or had committed by then, with
  // fewer than RAS_DEPTH calls above it, is still on the return stack, so once the branch target
  // buffer knows the return its prediction must be the return address. A flush from E4 restores
  // the stack from its committed copy.
  task automatic check_return();
    if (st.depth == 0 || call_epoch[st.depth] != ras_epoch) return;
    if (!e1_q.pred_taken) begin
      count_ret_btb_misses++;
      return;
    end
    count_ret_checks++;
    if (st.depth > 1) count_nested_ret_checks++;
    check(e1_q.pred_npc == st.j31, $sformatf(
          "return at %h, depth %0d, predicted to %h, return address %h",
          e1_q.pc,
          st.depth,
          e1_q.pred_npc,
          st.j31
          ));
  endtask

  task automatic drive_idle();
    e1_redirect = '0;
    e4_redirect = '0;
    btb_upd = '0;
    e1_leave = 1'b0;
    e1_fx = '0;
    commit = 1'b0;
    commit_fx = '0;
    commit_call = 1'b0;
    commit_ret = 1'b0;
    commit_link = '0;
    loop_wr = 1'b0;
    loop_wr_idx = '0;
    loop_wr_data = '0;
  endtask

  // DMA traffic on the upper half of the program memory, which holds no code
  // external memory answering refills: one wrapping two-beat burst, critical beat first, after
  // a random latency, and an error for the region that holds no memory
  bit refill_busy;
  word_t refill_addr;
  int refill_delay;
  int refill_beats;

  always @(negedge clk) begin
    refill_beat = '0;
    refill_gnt  = 1'b0;
    if (!rst_n) begin
      refill_busy = 1'b0;
    end else if (refill_busy) begin
      if (refill_delay > 0) begin
        refill_delay--;
      end else if (rnd_range(0, 3) != 0) begin
        word_t row_addr;
        row_addr = {refill_addr[31:6], refill_addr[5] ^ refill_beats[0], 5'd0};
        refill_beat.valid = 1'b1;
        refill_beat.last = refill_beats == 1;
        refill_beat.err = widx(row_addr) < 0;
        for (int w = 0; w < 8; w++) begin
          refill_beat.data[w*32+:32] = refill_beat.err ? 32'hDEAD_BEEF : prog[widx(row_addr)+w];
        end
        refill_beats++;
        if (refill_beats == 2) refill_busy = 1'b0;
      end
    end else if (refill_req.valid && rnd_range(0, 2) != 0) begin
      refill_gnt   = 1'b1;
      refill_busy  = 1'b1;
      refill_addr  = refill_req.addr;
      refill_delay = rnd_range(0, 5);
      refill_beats = 0;
      count_refills++;
    end
  end

  int   dma_wait;
  logic dma_accepted;
  always @(posedge clk) dma_accepted <= dma_req.valid && dma_gnt;

  always @(negedge clk) begin
    if (dma_req.valid && !dma_gnt) dma_wait++;
    else dma_wait = 0;
    if (rst_n && dma_wait > 3) check(0, "DMA waited more than three cycles");
    if (!rst_n) begin
      dma_req <= '0;
    end else if (!dma_req.valid || dma_accepted) begin
      tcm_req_t req;
      req = '0;
      if (dma_on && rnd_range(0, 2) != 0) begin
        req.valid = 1'b1;
        req.write = rnd_range(0, 1);
        req.addr  = {1'b1, 15'(rnd())};
        req.strb  = (rnd_range(0, 1) == 1) ? '1 : {rnd(), rnd()};
        req.wdata = {8{rnd()}};
      end
      dma_req <= req;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      is_q = '0;
      e1_q = '0;
      for (int s = 0; s < 3; s++) late_q[s] = '0;
      drive_idle();
      line_ready = 1'b0;
      fell_through = 1'b0;
      cycle = 0;
    end else begin
      bit e4_flush;
      bit e1_flush;
      bit is_move;
      late_t e2_in;
      word_t next_pc;
      arch_t after;
      cycle++;
      if (cycle > 2) begin
        check(commit_loop == committed.loop, "committed loop registers differ from the model");
        check(e1_loop == st.loop, "E1 loop registers differ from the model");
      end
      drive_idle();
      e2_in = '0;

      // E4: commit, or a flush for a fetch fault or a serialising refetch
      e4_flush = 1'b0;
      if (late_q[2].valid) begin
        if (late_q[2].err) begin
          e4_flush = 1'b1;
          e4_redirect = '{valid: 1'b1, pc: lines[0].pc};
          st = committed;
          st.pc = lines[0].pc;
        end else begin
          commit = 1'b1;
          commit_fx = late_q[2].fx;
          commit_call = late_q[2].call;
          commit_ret = late_q[2].ret;
          commit_link = late_q[2].post.j31[XLEN-1:2];
          committed = late_q[2].post;
          if (late_q[2].refetch) begin
            // a serialising line may write loop 0 (as MTS does), sometimes with an end that is
            // not the last word of a line, which must never be predicted
            if (rnd_range(0, 2) == 0) begin
              int k;
              k = rnd_range(0, num_lines - 1);
              loop_wr = 1'b1;
              case (rnd_range(
                  0, 2
              ))
                0: begin
                  loop_wr_idx = 3'd0;
                  loop_wr_data = rnd_range(2, 6);
                  committed.loop.lc[0] = loop_wr_data;
                end
                1: begin
                  loop_wr_idx = 3'd2;
                  loop_wr_data = lines[k].pc;
                  committed.loop.ls[0] = loop_wr_data;
                end
                default: begin
                  loop_wr_idx = 3'd4;
                  loop_wr_data = lines[k].pc + 4 * rnd_range(0, lines[k].len - 1);
                  committed.loop.le[0] = loop_wr_data;
                end
              endcase
            end
            e4_flush = 1'b1;
            e4_redirect = '{valid: 1'b1, pc: late_q[2].next_pc};
            st = committed;
            st.pc = late_q[2].next_pc;
          end
        end
      end

      // calls that committed stay on the stack across the flush
      if (e4_flush) begin
        fell_through = 1'b0;
        ras_epoch++;
        for (int d = 1; d <= int'(st.depth) && d <= CALL_DEPTH; d++) begin
          if (call_epoch[d] == ras_epoch - 1) call_epoch[d] = ras_epoch;
        end
      end

      // E1: the line must be the next line of the program
      e1_flush = 1'b0;
      if (e1_q.valid && !e4_flush) begin
        int k;
        bit ext;
        bit transfer;
        e1_lines++;
        ext = widx(e1_q.pc) < 0;
        check(e1_q.pc == st.pc, $sformatf("E1 line at %h, program at %h", e1_q.pc, st.pc));
        if (e1_q.pred_loop != 2'b00) count_loop_pred++;
        if (e1_q.pred_taken) count_taken_pred++;
        if (e1_q.btb.hit && !e1_q.btb.ctr[1]) count_weak_hits++;
        if (e1_q.fetch_err) count_err_lines++;
        if (strict_timing && expect_gap > 0) begin
          count_gap_checks++;
          check(int'(cycle) - last_redirect_cycle == expect_gap, $sformatf(
                "line at %h entered E1 %0d cycles after the redirect, expected %0d",
                e1_q.pc,
                int'(cycle) - last_redirect_cycle,
                expect_gap
                ));
        end
        expect_gap = 0;
        if (ext) begin
          check(e1_q.fetch_err && e1_q.count == 3'd1, "external fetch not marked as an error");
          e2_in = '{
              valid: 1'b1,
              err: 1'b1,
              refetch: 1'b0,
              call: 1'b0,
              ret: 1'b0,
              pc: e1_q.pc,
              next_pc: '0,
              fx: '0,
              post: '0
          };
          st.pc = e1_q.pred_npc;
          fell_through = 1'b0;
        end else begin
          k = line_at[widx(e1_q.pc)];
          check(k >= 0, $sformatf("E1 line at %h is not a line start", e1_q.pc));
          if (k >= 0) begin
            bit ok;
            logic [1:0] loop_miss;
            logic [1:0] first_pass;
            word_t end_word;
            ok = !e1_q.fetch_err && (int'(e1_q.count) == lines[k].len);
            for (int i = 0; i < lines[k].len; i++) begin
              ok &= (e1_q.instr[i] == prog[widx(e1_q.pc)+i]);
            end
            check(ok, $sformatf("E1 line at %h has the wrong words", e1_q.pc));
            if (e1_q.pc[31:16] != PTCM_BASE[31:16] && (e1_q.pc[5:2] + e1_q.count > 16)) begin
              count_cache_straddles++;
              if (prev_taken) count_taken_straddles++;
            end

            // control transfer
            next_pc = lines[k].pc + 4 * lines[k].len;
            transfer = 1'b0;
            after = st;
            case (lines[k].kind)
              L_JUMP, L_CALL: begin
                transfer = 1'b1;
                next_pc  = lines[lines[k].target].pc;
                if (lines[k].kind == L_CALL) begin
                  if (after.depth < CALL_DEPTH) begin
                    after.saved[after.depth] = after.j31;
                    after.depth++;
                    call_epoch[after.depth] = ras_epoch;
                  end else begin
                    ras_epoch++;
                  end
                  after.j31 = lines[k].pc + 4 * lines[k].len;
                  // a loop that leaves a function early deepens the stack, and the return
                  // stack then overwrites the call RAS_DEPTH levels down
                  if (after.depth > smg_fetch_pkg::RAS_DEPTH) begin
                    call_epoch[after.depth-smg_fetch_pkg::RAS_DEPTH] = -1;
                  end
                end
              end
              L_EXT: begin
                transfer = 1'b1;
                next_pc  = EXT_BASE;
              end
              L_RET: begin
                transfer = 1'b1;
                next_pc  = st.j31;
                check_return();
                if (after.depth != 0) begin
                  after.depth--;
                  if (after.depth != 0) after.j31 = after.saved[after.depth];
                end
              end
              L_BR: begin
                transfer = rnd_range(0, 99) < lines[k].bias;
                if (transfer) next_pc = lines[lines[k].target].pc;
              end
              default: ;
            endcase
            first_pass = st.first_pass;

            // where fetch entered the block that holds the line's last word
            end_word   = last_word(k);
            if (!fell_through || lines[k].pc[3:2] == 2'd0) block_entry = lines[k].pc;
            if (lines[k].pc[31:4] != end_word[31:4]) block_entry = {end_word[31:4], 4'h0};

            // a lookup that hit is written back also for a line that transfers nothing
            if (lines[k].kind inside {L_JUMP, L_CALL, L_RET, L_BR, L_EXT}) begin
              btb_upd = '{
                  valid: 1'b1,
                  pc: last_word(k),
                  target: (lines[k].kind == L_BR) ? lines[lines[k].target].pc : next_pc,
                  taken: transfer,
                  is_call: lines[k].kind == L_CALL,
                  is_ret: lines[k].kind == L_RET,
                  mispred: 1'b0,
                  look: e1_q.btb
              };
            end else if (e1_q.btb.hit) begin
              btb_upd = '{
                  valid: 1'b1,
                  pc: last_word(k),
                  target: next_pc,
                  taken: 1'b0,
                  is_call: 1'b0,
                  is_ret: 1'b0,
                  mispred: 1'b0,
                  look: e1_q.btb
              };
            end
            e1_fx = loop_step(after, k, transfer, next_pc, after);
            if (lines[k].kind == L_LOOP) begin
              after.first_pass[lines[k].loop_idx] = late_setup(k, block_entry);
            end
            e1_leave = 1'b1;
            after.pc = next_pc;
            st = after;

            // loop body timing
            if (k >= loop_body_lo && k <= loop_body_hi) begin
              if (k == loop_body_lo) loop_iter_seen++;
              if (last_body_line >= 0 && loop_iter_seen >= 2 &&
                  !(k == loop_body_lo && loop_iter_seen == 2)) begin
                body_pairs++;
                if (int'(cycle) != last_e1_cycle + 1) body_gaps++;
              end
              last_body_line = k;
            end else begin
              last_body_line = -1;
            end

            // only a register count or the first pass after a late setup may mispredict a loop end
            if (lines[k].kind == L_LOOP) reg_count_loop[lines[k].loop_idx] = lines[k].count_reg;
            loop_miss = e1_fx.dec | e1_fx.exit | e1_q.pred_loop;
            if (next_pc != e1_q.pred_npc && loop_miss != 2'b00) begin
              count_loop_mispredicts++;
              if ((loop_miss & first_pass) != 2'b00) count_late_mispredicts++;
              if (strict_timing) begin
                check((loop_miss & ~(first_pass | reg_count_loop)) == 2'b00, $sformatf(
                      "loop end at %h mispredicted (dec %b exit %b predicted %b)",
                      e1_q.pc,
                      e1_fx.dec,
                      e1_fx.exit,
                      e1_q.pred_loop
                      ));
              end
            end
            if (next_pc != e1_q.pred_npc) begin
              e1_flush = 1'b1;
              e1_redirect = '{valid: 1'b1, pc: next_pc};
              btb_upd.mispred = btb_upd.valid;
              mispredicts++;
              last_redirect_cycle = int'(cycle);
              // a target in external memory may wait for a refill, so only the program memory
              // has a fixed penalty
              if (next_pc[31:16] == PTCM_BASE[31:16] && line_at[widx(next_pc)] >= 0) begin
                int t;
                t = line_at[widx(next_pc)];
                expect_gap = (int'(next_pc[3:2]) + lines[t].len > 4) ? 7 : 6;
              end
            end
            e2_in = '{
                valid: 1'b1,
                err: 1'b0,
                refetch: late_flushes && rnd_range(0, 40) == 0,
                call: lines[k].kind == L_CALL,
                ret: lines[k].kind == L_RET,
                pc: e1_q.pc,
                next_pc: next_pc,
                fx: e1_fx,
                post: st
            };
            fell_through = !e1_flush && next_pc == lines[k].pc + 4 * lines[k].len;
          end
        end
        last_e1_cycle = int'(cycle);
        prev_taken = e1_q.pred_taken && !e1_flush;
      end

      // advance E1 to E4
      late_q[2] = late_q[1];
      late_q[1] = late_q[0];
      late_q[0] = e2_in;
      if (e4_flush) begin
        late_q[0] = '0;
        late_q[1] = '0;
        late_q[2] = '0;
      end

      // IS to E1 with random interlocks, DE to IS
      is_move = !(backpressure && rnd_range(0, 4) == 0);
      if (e4_flush || e1_flush) begin
        e1_q = '0;
        is_q = '0;
        line_ready = 1'b1;
      end else begin
        e1_q = is_move ? is_q : '0;
        if (is_move || !is_q.valid) begin
          line_ready = 1'b1;
          is_q = line.valid ? line : '0;
        end else begin
          line_ready = 1'b0;
        end
      end
    end
  end

  function automatic loop_regs_t apply(loop_regs_t regs, loop_fx_t fx);
    loop_regs_t next = regs;
    for (int n = 0; n < 2; n++) begin
      if (fx.exit[n]) next.lc[n] = '0;
      else if (fx.dec[n]) next.lc[n] = regs.lc[n] - 1;
    end
    if (fx.setup) begin
      next.lc[fx.setup_idx] = fx.setup_lc;
      next.ls[fx.setup_idx] = fx.setup_ls;
      next.le[fx.setup_idx] = fx.setup_le;
    end
    return next;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fetch.f2_setup.valid) count_f2_setups++;
      if (u_fetch.f2_correct) count_f2_correct++;
      if (u_fetch.f2_push && u_fetch.stale_fix) count_stale_fix++;
      if (u_fetch.f2_push && u_fetch.loop_cut) count_loop_cut++;

      // a late setup while a block that F1 predicted on the follow path waits in F2
      if (u_fetch.f2_valid_q && f2_followed && u_fetch.late_setup.valid &&
          !u_fetch.imem_rvalid_i) begin
        count_follow_late++;
      end
      if (u_fetch.f1_apply) f2_followed = u_fetch.f1_follow;
    end
  end

  task automatic run(input int unsigned lines_to_run);
    int start;
    start = e1_lines;
    while (e1_lines - start < int'(lines_to_run)) begin
      @(posedge clk);
    end
  endtask

  task automatic report(string phase);
    $display(
        "%s: %0d lines in E1, %0d E1 redirects, %0d penalty checks, %0d loop and %0d taken predictions, %0d LOOP setups in F2 (%0d blocks cut behind the LOOP, %0d next blocks predicted again), %0d F2 corrections, %0d fetch error lines, %0d loop mispredicts (%0d on a first pass after a late setup), %0d refills, %0d hits under a refill, %0d lines across cache lines (%0d of them predicted branch targets), %0d return predictions checked (%0d nested, %0d not in the branch target buffer)",
        phase, e1_lines, mispredicts, count_gap_checks, count_loop_pred, count_taken_pred,
        count_f2_setups, count_loop_cut, count_stale_fix, count_f2_correct, count_err_lines,
        count_loop_mispredicts, count_late_mispredicts, count_refills, count_hit_under_refill,
        count_cache_straddles, count_taken_straddles, count_ret_checks, count_nested_ret_checks,
        count_ret_btb_misses);
  endtask

  task automatic restart(word_t boot);
    rst_n = 1'b0;
    boot_addr = boot;
    st = '0;
    st.pc = boot;
    committed = st;
    expect_gap = 0;
    ras_epoch++;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    int mp;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    lfsr = 32'h9E37_79B9 ^ seed;
    e1_lines = 0;
    mispredicts = 0;
    loop_body_lo = -1;
    loop_body_hi = -1;
    last_body_line = -1;
    dma_req = '0;
    dbg_req = '0;
    // the branch target buffer's macros check their write enable in reset too
    drive_idle();

    // random program, no stalls: every line in order and the exact mispredict penalty
    gen_program(1'b0);
    layout(PTCM_BASE);
    encode();
    load_program();
    strict_timing = 1'b1;
    backpressure = 1'b0;
    late_flushes = 1'b0;
    dma_on = 1'b0;
    restart(PTCM_BASE);
    run(4000);
    report("random program");
    check(mispredicts < e1_lines / 2, "more redirects than expected");

    // the same under stalls, DMA, serialising refetches and reset in mid-run
    strict_timing = 1'b0;
    backpressure = 1'b1;
    late_flushes = 1'b1;
    dma_on = 1'b1;
    run(4000);
    restart(lines[10].pc);
    run(4000);

    // jumps to external memory fault and restart at the first line
    gen_program(1'b1);
    layout(PTCM_BASE + 32'h40);
    encode();
    load_program();
    restart(lines[0].pc);
    run(6000);
    report("with stalls, DMA, refetches and external fetches");

    // zero-overhead loop bodies that start a fetch block run at one line per cycle
    strict_timing = 1'b1;
    backpressure = 1'b0;
    late_flushes = 1'b0;
    dma_on = 1'b0;
    for (int shape = 0; shape < 4; shape++) begin
      int body_len[4][3];
      int body_lines;
      body_len   = '{'{2, 3, 3}, '{4, 0, 0}, '{1, 0, 0}, '{3, 2, 4}};
      body_lines = (shape == 1 || shape == 2) ? 1 : 3;
      num_lines  = 0;
      func_first = MAX_LINES;
      new_line(L_FILL, 3);
      new_line(L_LOOP, 1);
      lines[1].loop_idx = shape % 2;
      lines[1].count = 40;
      for (int b = 0; b < body_lines; b++) new_line(L_FILL, body_len[shape][b]);
      lines[1].loop_end = 1 + body_lines;
      new_line(L_JUMP, 2);
      lines[num_lines-1].target = 0;
      layout(PTCM_BASE + 32'h100);
      lines[1].len = 1;
      for (int k = 0; k < num_lines; k++) begin
        lines[k].pc = (k == 0) ? PTCM_BASE + 32'h100 : lines[k-1].pc + 4 * lines[k-1].len;
      end
      encode();
      load_program();
      loop_body_lo = 2;
      loop_body_hi = 1 + body_lines;
      loop_iter_seen = 0;
      body_gaps = 0;
      body_pairs = 0;
      restart(lines[0].pc);
      run(40 * body_lines + 4);
      $display("loop body shape %0d: %0d consecutive line pairs checked, %0d bubbles", shape,
               body_pairs, body_gaps);
      check(body_pairs > 30 * body_lines - 2 && body_gaps == 0, $sformatf(
            "loop body shape %0d: %0d bubbles in %0d line pairs", shape, body_gaps, body_pairs));
    end
    loop_body_lo = -1;
    loop_body_hi = -1;

    // A loop end line with a BTB entry that predicts not taken: a BR that is no longer taken, or
    // an ALU line in place of a BR. The BR at the loop end first runs taken to line 0, which
    // allocates and strengthens its entry, and then falls through on every pass, or the sequencer
    // model treats the line as an ALU line (fetch decodes no BR, so its words may stay). Once the
    // entry is weak every pass costs no cycle and no redirect.
    for (int shape = 0; shape < 2; shape++) begin
      int redirects_before;
      int weak_before;
      num_lines  = 0;
      func_first = MAX_LINES;
      new_line(L_FILL, 3);
      new_line(L_LOOP, 1);
      new_line(L_FILL, 2);
      new_line(L_FILL, 1);
      new_line(L_FILL, 1);
      new_line(L_BR, 1);
      new_line(L_JUMP, 2);
      lines[1].loop_idx = 1;
      lines[1].count = 40;
      lines[1].loop_end = 5;
      lines[5].target = 0;
      lines[5].bias = 100;
      lines[6].target = 0;
      for (int k = 0; k < num_lines; k++) begin
        lines[k].pc = (k == 0) ? PTCM_BASE + 32'h300 : lines[k-1].pc + 4 * lines[k-1].len;
      end
      encode();
      load_program();
      strict_timing = 1'b0;
      restart(lines[0].pc);
      run(60);
      if (shape == 0) lines[5].bias = 0;
      else lines[5].kind = L_FILL;
      run(2 * (4 * 40 + 3));
      strict_timing = 1'b1;
      redirects_before = mispredicts;
      weak_before = count_weak_hits;
      loop_body_lo = 2;
      loop_body_hi = 5;
      loop_iter_seen = 0;
      body_gaps = 0;
      body_pairs = 0;
      run(3 * (4 * 40 + 3));
      $display(
          "weak BTB entry on the loop end, shape %0d: %0d weak hits, %0d line pairs, %0d bubbles, %0d redirects",
          shape, count_weak_hits - weak_before, body_pairs, body_gaps,
          mispredicts - redirects_before);
      check(count_weak_hits - weak_before > 100, $sformatf(
            "weak BTB entry on the loop end, shape %0d: only %0d weak hits",
            shape,
            count_weak_hits - weak_before
            ));
      check(body_pairs > 100 && body_gaps == 0 && mispredicts == redirects_before, $sformatf(
            "weak BTB entry on the loop end, shape %0d: %0d bubbles in %0d line pairs, %0d redirects",
            shape,
            body_gaps,
            body_pairs,
            mispredicts - redirects_before
            ));
      loop_body_lo = -1;
      loop_body_hi = -1;
    end

    // Nested loops: the outer LOOP line ends a fetch block, the inner LOOP line fills the next,
    // and the inner body starts the block after that, where it ends both loops or only the inner
    // one. The inner setup on every outer pass and every pass of either loop cost no cycle.
    for (int shape = 0; shape < 6; shape++) begin
      int inner_count[6];
      int body_words[6];
      bit distinct[6];
      int outer_end;
      inner_count = '{2, 1, 3, 4, 2, 2};
      body_words = '{1, 4, 2, 3, 4, 1};
      distinct = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
      num_lines = 0;
      func_first = MAX_LINES;
      new_line(L_FILL, 1);
      new_line(L_FILL, 2);
      new_line(L_LOOP, 1);
      new_line(L_LOOP, 4);
      new_line(L_FILL, body_words[shape]);
      if (distinct[shape]) new_line(L_FILL, 1);
      outer_end = num_lines - 1;
      for (int k = 0; k < 3; k++) new_line(L_FILL, 1);
      new_line(L_JUMP, 2);
      lines[num_lines-1].target = 0;
      lines[2].loop_idx = 0;
      lines[2].count = 6;
      lines[2].loop_end = outer_end;
      lines[3].loop_idx = 1;
      lines[3].count = inner_count[shape];
      lines[3].loop_end = 4;
      for (int k = 0; k < num_lines; k++) begin
        lines[k].pc = (k == 0) ? PTCM_BASE + 32'h200 : lines[k-1].pc + 4 * lines[k-1].len;
      end
      encode();
      load_program();
      loop_body_lo = 3;
      loop_body_hi = outer_end;
      loop_iter_seen = 0;
      body_gaps = 0;
      body_pairs = 0;
      restart(lines[0].pc);
      run(3 * (num_lines + 6 * (inner_count[shape] + 2)));
      $display("nested loop shape %0d: %0d consecutive line pairs checked, %0d bubbles", shape,
               body_pairs, body_gaps);
      check(body_pairs > 10 && body_gaps == 0, $sformatf(
            "nested loop shape %0d: %0d bubbles in %0d line pairs", shape, body_gaps, body_pairs));
    end
    loop_body_lo = -1;
    loop_body_hi = -1;

    // Four taken branches fill one BTB set, and a branch in that set that is never taken misses
    // on every pass. Only a mispredict may write the set, so once the four are allocated every
    // pass runs without a redirect. Eight lines follow the miss, so that the set is next read
    // after the miss's E1 cycle, in which a stray write would land.
    num_lines = 0;
    func_first = MAX_LINES;
    for (int b = 0; b < 4; b++) begin
      new_line(L_BR, 1);
      lines[b].target = b + 1;
      lines[b].bias   = 100;
    end
    new_line(L_BR, 4);
    lines[4].bias = 0;
    for (int k = 0; k < 8; k++) new_line(L_FILL, 4);
    new_line(L_JUMP, 2);
    for (int k = 0; k < num_lines; k++) begin
      lines[k].pc = (k <= 4) ? PTCM_BASE + 32'h2000 + 16 * smg_fetch_pkg::BTB_SETS * k :
          lines[k-1].pc + 16;
    end
    encode();
    load_program();
    restart(lines[0].pc);
    run(3 * num_lines);
    begin
      int redirects_before;
      int taken_before;
      redirects_before = mispredicts;
      taken_before = count_taken_pred;
      run(10 * num_lines);
      $display("full BTB set: %0d redirects and %0d taken predictions in 10 passes",
               mispredicts - redirects_before, count_taken_pred - taken_before);
      check(mispredicts == redirects_before && count_taken_pred - taken_before >= 45,
            "full BTB set: a redirect or a branch left unpredicted after allocation");
    end

    // A chain of calls as deep as the return stack, so that every seed checks nested returns.
    // The first pass allocates the calls and returns, and every later return must be predicted.
    num_lines  = 0;
    func_first = MAX_LINES;
    new_line(L_CALL, rnd_range(1, 4));
    lines[0].target = 2;
    new_line(L_JUMP, rnd_range(1, 4));
    for (int f = 0; f < smg_fetch_pkg::RAS_DEPTH; f++) begin
      new_line(L_FILL, rnd_range(1, 4));
      if (f < smg_fetch_pkg::RAS_DEPTH - 1) begin
        new_line(L_CALL, rnd_range(1, 4));
        lines[num_lines-1].target = num_lines + 1;
      end
      new_line(L_RET, rnd_range(1, 4));
    end
    for (int k = 0; k < num_lines; k++) begin
      lines[k].pc = (k == 0) ? PTCM_BASE + 32'h4000 + 4 * rnd_range(0, 3) :
          lines[k-1].pc + 4 * lines[k-1].len;
    end
    encode();
    load_program();
    restart(lines[0].pc);
    begin
      int nested_before;
      run(num_lines);
      nested_before = count_nested_ret_checks;
      run(10 * num_lines);
      $display("call chain: %0d nested return predictions checked in 10 passes",
               count_nested_ret_checks - nested_before);
      check(count_nested_ret_checks - nested_before >= 60,
            "call chain: a nested return left unchecked");
    end

    // Fetch runs past a program's last line before its jump resolves. Behind the jump lie words
    // that are not code: two words and then a LOOP word, none with an end bit, so the fourth word
    // after the jump closes an illegal line. No LOOP setup or block cut may come from that line,
    // and the alignment buffer's checks see every block that fetch pushes.
    num_lines  = 0;
    func_first = MAX_LINES;
    new_line(L_FILL, 1);
    new_line(L_JUMP, 1);
    lines[1].target = 0;
    lines[0].pc = PTCM_BASE + 32'h6000;
    lines[1].pc = PTCM_BASE + 32'h6004;
    encode();
    begin
      int w;
      w = widx(lines[1].pc) + 1;
      prog[w] = filler(1'b0);
      prog[w+1] = filler(1'b0);
      prog[w+2] = filler(1'b0);
      prog[w+3] = {1'b0, 3'(CLS_SEQ), 4'(SEQ_LOOP), 1'b1, 1'b0, 10'd5, 12'd2};
    end
    load_program();
    restart(lines[0].pc);
    begin
      int cuts_before;
      cuts_before = count_loop_cut;
      run(40);
      $display("code after the last line: %0d blocks cut behind a LOOP",
               count_loop_cut - cuts_before);
      check(count_loop_cut == cuts_before, "a block was cut behind a LOOP line without an end bit");
    end

    // A late setup lands while the block that F1 predicted with a younger LOOP waits in F2. The
    // LOOP line of loop 1 at 0x59C is set up from the alignment buffer, because the word ahead of
    // its LOOP lies in the block before, and fetch passes its end line at 0x5B8 with the old
    // registers. The LOOP of loop 1 at 0x5BC ends its block and is set up from it, so F1 predicts
    // the block at 0x5C0 on the follow path. With the cache that block misses and waits in F2
    // while the older setup writes loop 1, and E1 corrects the end at 0x5B8 on the first pass.
    // The program memory keeps no block waiting here, so without the cache only the line order
    // is checked.
    num_lines  = 0;
    func_first = MAX_LINES;
    new_line(L_FILL, 3);
    new_line(L_LOOP, 2);
    new_line(L_FILL, 3);
    new_line(L_FILL, 3);
    new_line(L_LOOP, 1);
    new_line(L_FILL, 1);
    new_line(L_JUMP, 2);
    lines[1].loop_idx = 1;
    lines[1].count = 2;
    lines[1].loop_end = 3;
    lines[4].loop_idx = 1;
    lines[4].count = 2;
    lines[4].loop_end = 5;
    lines[6].target = 0;
    for (int k = 0; k < num_lines; k++) begin
      lines[k].pc = (k != 0) ? lines[k-1].pc + 4 * lines[k-1].len :
          ICACHE ? EXT_CODE + 32'h0590 : PTCM_BASE + 32'h7590;
    end
    encode();
    load_program();
    begin
      int follow_before;
      follow_before = count_follow_late;
      for (int pass = 0; pass < 8; pass++) begin
        backpressure  = pass[0];
        strict_timing = !pass[0];
        restart(lines[0].pc);
        run(40);
      end
      backpressure = 1'b0;
      $display("late setup behind a followed block: %0d setups met a followed block in F2",
               count_follow_late - follow_before);
      if (ICACHE) begin
        check(count_follow_late > follow_before,
              "late setup behind a followed block: no late setup met a followed block in F2");
      end
    end

    check(count_nested_ret_checks > 20, $sformatf(
          "%0d nested return predictions checked", count_nested_ret_checks));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fetch failed");
    $finish;
  end

  initial begin
    #2000000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_fetch timed out");
  end

endmodule
