`timescale 1ns / 1ps

// loop control against a model of the zero-overhead loop rules: the fetch stream predicted for
// nested loops (shared end lines, ends in one block, straddling lines) must equal the stream
// the program runs, and the E1 and committed copies must follow their updates and restores
module tb_loop_ctrl;
  import smg_pkg::*;
  import smg_fetch_pkg::*;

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

  // device under test
  blk_addr_t f1_blk;
  word_off_t f1_off;
  loop_pred_t f1_pred;
  loop_count_t f1_snap;
  logic f1_apply;
  logic undo;
  logic [1:0] undo_mask;
  loop_count_t undo_lc;
  loop_setup_t setup;
  loop_setup_t early_setup;
  loop_pred_t f2_pred;
  logic e1_leave, e1_restore, commit, loop_wr, e4_restore;
  loop_fx_t e1_fx, commit_fx;
  logic [2:0] loop_wr_idx;
  word_t loop_wr_data;
  loop_regs_t e1_loop, commit_loop;

  smg_loop_ctrl u_loop (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .f1_blk_i      (f1_blk),
      .f1_off_i      (f1_off),
      .f1_pred_o     (f1_pred),
      .f1_snap_o     (f1_snap),
      .f1_apply_i    (f1_apply),
      .undo_i        (undo),
      .undo_mask_i   (undo_mask),
      .undo_lc_i     (undo_lc),
      .f2_blk_i      (f1_blk),
      .f2_off_i      (f1_off),
      .f2_snap_i     (u_loop.fetch_q.lc),
      .f2_pred_o     (f2_pred),
      .f2_fix_i      (1'b0),
      .setup_i       (setup),
      .early_setup_i (early_setup),
      .early_next_i  (1'b0),
      .early_in_i    (1'b0),
      .early_off_i   (2'd0),
      .f1_follow_o   (),
      .e1_leave_i    (e1_leave),
      .e1_fx_i       (e1_fx),
      .e1_restore_i  (e1_restore),
      .e1_loop_o     (e1_loop),
      .commit_i      (commit),
      .commit_fx_i   (commit_fx),
      .loop_wr_i     (loop_wr),
      .loop_wr_idx_i (loop_wr_idx),
      .loop_wr_data_i(loop_wr_data),
      .e4_restore_i  (e4_restore),
      .commit_loop_o (commit_loop)
  );

  task automatic idle();
    f1_apply = 1'b0;
    undo = 1'b0;
    undo_mask = '0;
    undo_lc = '0;
    setup = '0;
    early_setup = '0;
    e1_leave = 1'b0;
    e1_restore = 1'b0;
    e1_fx = '0;
    commit = 1'b0;
    commit_fx = '0;
    loop_wr = 1'b0;
    loop_wr_idx = '0;
    loop_wr_data = '0;
    e4_restore = 1'b0;
  endtask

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

  // -----------------------------------------------------------------------------------------
  // nested loop programs

  localparam int unsigned MAX_LINES = 24;
  int len[MAX_LINES];
  word_t pc[MAX_LINES];
  int num_lines;
  int inner_setup;  // the LOOP line of loop 1
  int inner_first, inner_last, outer_last;
  int outer_count, inner_count;
  bit inner_is_zero;

  function automatic word_t end_of(int k);
    return pc[k] + 4 * (len[k] - 1);
  endfunction

  // outer body: LOOP1 line, inner body, tail (none when the two loops share their end line)
  function automatic bit gen_nest(word_t base);
    int tail;
    int inner;
    word_t addr;
    inner = rnd_range(1, 4);
    tail = rnd_range(0, 3);
    inner_setup = 0;
    inner_first = 1;
    inner_last = inner;
    outer_last = inner + tail;
    num_lines = outer_last + 2;
    addr = base;
    for (int k = 0; k < num_lines; k++) begin
      len[k] = rnd_range(1, 4);
      pc[k]  = addr;
      addr += 4 * len[k];
    end
    outer_count = rnd_range(1, 5);
    inner_count = rnd_range(1, 6);
    // fetch sees the inner setup only once the LOOP1 line is fetched, so the inner end must
    // lie in a later block
    return end_of(inner_last) >> 4 != end_of(inner_setup) >> 4;
  endfunction

  // architectural walk: word addresses in program order
  word_t arch_words[$];
  loop_fx_t arch_fx[$];

  task automatic arch_walk();
    loop_regs_t regs;
    int k;
    int guard;
    regs = '0;
    regs.lc[0] = outer_count;
    regs.ls[0] = pc[0];
    regs.le[0] = end_of(outer_last);
    arch_words.delete();
    arch_fx.delete();
    k = 0;
    guard = 0;
    while (k <= outer_last && guard < 2000) begin
      loop_fx_t fx;
      int next;
      bit redirected;
      guard++;
      fx = '0;
      for (int i = 0; i < len[k]; i++) arch_words.push_back(pc[k] + 4 * i);
      next = k + 1;
      redirected = 1'b0;
      for (int n = 1; n >= 0; n--) begin
        if (!redirected && regs.lc[n] != 0 && regs.le[n] == end_of(k)) begin
          if (regs.lc[n] > 1) begin
            fx.dec[n] = 1'b1;
            regs.lc[n]--;
            next = (n == 1) ? inner_first : 0;
            redirected = 1'b1;
          end else begin
            fx.exit[n] = 1'b1;
            regs.lc[n] = 0;
          end
        end
      end
      if (k == inner_setup) begin
        fx.setup = 1'b1;
        fx.setup_idx = 1'b1;
        fx.setup_lc = inner_count;
        fx.setup_ls = pc[inner_first];
        fx.setup_le = end_of(inner_last);
        regs = apply(regs, fx);
      end
      arch_fx.push_back(fx);
      k = next;
    end
  endtask

  // fetch walk through the loop control, with the E1 copy fed from the program a few lines behind
  task automatic fetch_walk(int shape);
    word_t fpc;
    int wi;
    int lines_done;
    bit ok;
    loop_regs_t model_e1;
    wi = 0;
    ok = 1'b1;
    lines_done = 0;
    model_e1 = '0;

    // outer setup as the LOOP0 line before the body would leave it
    @(negedge clk);
    idle();
    setup = '{valid: 1'b1, idx: 1'b0, lc: outer_count, ls: pc[0], le: end_of(outer_last)};
    e1_leave = 1'b1;
    e1_fx = '0;
    e1_fx.setup = 1'b1;
    e1_fx.setup_idx = 1'b0;
    e1_fx.setup_lc = outer_count;
    e1_fx.setup_ls = pc[0];
    e1_fx.setup_le = end_of(outer_last);
    model_e1 = apply(model_e1, e1_fx);
    fpc = pc[0];

    while (wi < arch_words.size()) begin
      int first, last;
      @(negedge clk);
      idle();
      f1_blk   = fpc[XLEN-1:4];
      f1_off   = fpc[3:2];
      f1_apply = 1'b1;
      #0.1;
      check(f2_pred == f1_pred && u_loop.f2_lc == u_loop.f1_lc,
            "F2 prediction differs from F1 on the same block and counts");
      first = int'(fpc[3:2]);
      last  = f1_pred.redir ? int'(f1_pred.off) : 3;
      for (int i = first; i <= last; i++) begin
        word_t a;
        a = {fpc[XLEN-1:4], 4'b0000} + 4 * i;
        if (wi < arch_words.size()) begin
          if (a != arch_words[wi]) ok = 1'b0;
          if (a == end_of(inner_setup)) begin
            setup = '{
                valid: 1'b1,
                idx: 1'b1,
                lc: inner_count,
                ls: pc[inner_first],
                le: end_of(inner_last)
            };
          end
          wi++;
        end
      end
      if (lines_done < arch_fx.size() && rnd_range(0, 2) != 0) begin
        e1_leave = 1'b1;
        e1_fx = arch_fx[lines_done];
        model_e1 = apply(model_e1, e1_fx);
        lines_done++;
      end
      fpc = f1_pred.redir ? f1_pred.target : {fpc[XLEN-1:4] + 28'd1, 4'b0000};
    end
    while (lines_done < arch_fx.size()) begin
      @(negedge clk);
      idle();
      e1_leave = 1'b1;
      e1_fx = arch_fx[lines_done];
      model_e1 = apply(model_e1, e1_fx);
      lines_done++;
    end
    @(negedge clk);
    idle();
    check(ok, $sformatf(
          "shape %0d: fetch stream differs from the program (outer %0d, inner %0d)",
          shape,
          outer_count,
          inner_count
          ));
    check(u_loop.fetch_q.lc == '0, $sformatf(
          "shape %0d: fetch counts %0d/%0d left", shape, u_loop.fetch_q.lc[0], u_loop.fetch_q.lc[1]
          ));
    check(e1_loop == model_e1, $sformatf("shape %0d: E1 copy differs from the model", shape));
  endtask

  // -----------------------------------------------------------------------------------------
  // random updates and restores of the three copies

  task automatic copies_random(int cycles);
    loop_regs_t model_e1, model_commit, model_fetch;
    model_e1 = e1_loop;
    model_commit = commit_loop;
    model_fetch = u_loop.fetch_q;
    for (int c = 0; c < cycles; c++) begin
      loop_fx_t fx;
      @(negedge clk);
      idle();
      check(e1_loop == model_e1 && commit_loop == model_commit && u_loop.fetch_q == model_fetch,
            $sformatf(
            "loop copies differ from the model (E1 %b commit %b fetch %b)",
            e1_loop == model_e1,
            commit_loop == model_commit,
            u_loop.fetch_q == model_fetch
            ));
      fx = '0;
      fx.setup = rnd_range(0, 5) == 0;
      fx.setup_idx = 1'(rnd());
      fx.setup_lc = rnd_range(0, 9);
      fx.setup_ls = {rnd(), 2'b00};
      fx.setup_le = {rnd(), 2'b00};
      fx.dec = 2'(rnd());
      fx.exit = 2'(rnd()) & ~fx.dec;
      if (rnd_range(0, 1) == 1) begin
        e1_leave = 1'b1;
        e1_fx = fx;
      end
      if (rnd_range(0, 1) == 1) begin
        commit = 1'b1;
        commit_fx = fx;
        commit_fx.dec = 2'(rnd());
      end
      if (rnd_range(0, 7) == 0) begin
        loop_wr = 1'b1;
        loop_wr_idx = 3'(rnd_range(0, 5));
        loop_wr_data = rnd();
      end
      if (rnd_range(0, 6) == 0) begin
        setup = '{valid: 1'b1, idx: 1'(rnd()), lc: rnd(), ls: rnd(), le: rnd()};
      end
      if (rnd_range(0, 6) == 0) begin
        early_setup = '{valid: 1'b1, idx: 1'(rnd()), lc: rnd(), ls: rnd(), le: rnd()};
      end
      e1_restore = rnd_range(0, 9) == 0;
      e4_restore = rnd_range(0, 19) == 0;

      // model
      if (commit) model_commit = apply(model_commit, commit_fx);
      if (loop_wr) begin
        case (loop_wr_idx)
          3'd0: model_commit.lc[0] = loop_wr_data;
          3'd1: model_commit.lc[1] = loop_wr_data;
          3'd2: model_commit.ls[0] = loop_wr_data;
          3'd3: model_commit.ls[1] = loop_wr_data;
          3'd4: model_commit.le[0] = loop_wr_data;
          default: model_commit.le[1] = loop_wr_data;
        endcase
      end
      if (e4_restore) model_e1 = model_commit;
      else if (e1_leave) model_e1 = apply(model_e1, e1_fx);
      if (e4_restore) model_fetch = model_commit;
      else if (e1_restore) model_fetch = model_e1;
      else begin
        if (setup.valid) begin
          model_fetch.lc[setup.idx] = setup.lc;
          model_fetch.ls[setup.idx] = setup.ls;
          model_fetch.le[setup.idx] = setup.le;
        end
        if (early_setup.valid) begin
          model_fetch.lc[early_setup.idx] = early_setup.lc;
          model_fetch.ls[early_setup.idx] = early_setup.ls;
          model_fetch.le[early_setup.idx] = early_setup.le;
        end
      end
    end
    @(negedge clk);
    idle();
  endtask

  initial begin
    int seed;
    int shapes;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    lfsr = 32'h6A09_E667 ^ seed;
    idle();
    f1_blk = '0;
    f1_off = '0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    shapes = 0;
    for (int trial = 0; trial < 400; trial++) begin
      if (gen_nest(PTCM_BASE + 4 * rnd_range(0, 15))) begin
        arch_walk();
        fetch_walk(trial);
        shapes++;
      end
      // counts left by a walk are zero, so the next one starts clean
      @(negedge clk);
      idle();
      e4_restore = 1'b1;
    end
    $display("%0d nested loop programs walked", shapes);
    check(shapes > 100, "too few loop programs");

    @(negedge clk);
    idle();
    copies_random(5000);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_loop_ctrl failed");
    $finish;
  end

endmodule
