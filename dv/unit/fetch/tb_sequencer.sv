`timescale 1ns / 1ps

// the E1 sequencer's BTB update for each kind of line, as the BTB chapter's table gives it
module tb_sequencer;
  import smg_pkg::*;
  import smg_ctrl_pkg::*;

  localparam word_t LINE_PC = 32'h0008_0904;
  localparam word_t STALE_TARGET = 32'h0008_0A00;
  localparam word_t BRANCH_TARGET = 32'h0008_0800;
  localparam word_t LOOP_START = 32'h0008_08F0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  pipe_ctrl_t ctrl;
  logic issue;
  dec_line_t line;
  flags_t [3:0] flags;
  loop_regs_t loop_regs;
  redirect_t redirect;
  btb_update_t upd;
  logic leave;
  loop_fx_t loop_fx;
  word_t link;
  logic mispred;
  mem_dec_t [1:0] mem;
  ctrl_line_t ctrl_line;

  smg_sequencer u_seq (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ctrl_i       (ctrl),
      .is_issue_i   (issue),
      .is_line_i    (line),
      .e1_flags_i   (flags),
      .e1_seq_j_i   (32'd0),
      .e1_seq_k_i   (32'd0),
      .e1_loop_i    (loop_regs),
      .e1_redirect_o(redirect),
      .e1_btb_upd_o (upd),
      .e1_leave_o   (leave),
      .e1_loop_fx_o (loop_fx),
      .e1_link_o    (link),
      .e1_mispred_o (mispred),
      .e1_mem_o     (mem),
      .e1_line_o    (ctrl_line)
  );

  // a two-word line at LINE_PC with the given sequencer op and BTB lookup
  function automatic dec_line_t make_line(input logic seq_valid, input seq_op_e op,
                                          input logic cond_neg, input logic hit,
                                          input word_t pred_npc);
    dec_line_t l;
    l = '0;
    l.valid = 1'b1;
    l.pc = LINE_PC;
    l.npc_seq = LINE_PC + 32'd8;
    l.count = 3'd2;
    l.pred_npc = pred_npc;
    l.pred_taken = pred_npc != l.npc_seq;
    l.btb = '{hit: hit, way: 2'd2, free: 1'b0, ctr: 2'b11};
    l.seq.valid = seq_valid;
    l.seq.op = op;
    l.seq.cond = COND_ALWAYS;
    l.seq.cond_neg = cond_neg;
    l.seq.target = BRANCH_TARGET;
    return l;
  endfunction

  // one line through E1, with its outputs sampled while it is there
  task automatic run_line(input dec_line_t l, input string what, input bit want_valid,
                          input bit want_taken, input bit want_mispred);
    @(negedge clk);
    line  = l;
    issue = 1'b1;
    @(negedge clk);
    issue = 1'b0;
    check(leave, {what, ": line did not leave E1"});
    check(upd.valid == want_valid, $sformatf(
          "%s: update valid %b, expected %b", what, upd.valid, want_valid));
    if (want_valid) begin
      check(upd.pc == LINE_PC + 32'd4, $sformatf("%s: update at %h", what, upd.pc));
      check(upd.taken == want_taken, $sformatf("%s: update taken %b", what, upd.taken));
      check(upd.look == l.btb, {what, ": update lost the lookup"});
      check(upd.mispred == want_mispred, $sformatf("%s: update mispred %b", what, upd.mispred));
    end
    check(redirect.valid == want_mispred, $sformatf("%s: redirect %b", what, redirect.valid));
  endtask

  initial begin
    ctrl = '0;
    issue = 1'b0;
    line = '0;
    flags = '0;
    loop_regs = '0;
    repeat (2) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // hit, not taken: a line that transfers nothing weakens the entry that predicted it
    run_line(make_line(1'b0, SEQ_NOP, 1'b0, 1'b1, STALE_TARGET), "ALU line, stale hit", 1'b1, 1'b0,
             1'b1);
    run_line(make_line(1'b1, SEQ_MFS, 1'b0, 1'b1, STALE_TARGET), "MFS line, stale hit", 1'b1, 1'b0,
             1'b1);
    run_line(make_line(1'b1, SEQ_BR, 1'b1, 1'b1, BRANCH_TARGET), "branch not taken, hit", 1'b1,
             1'b0, 1'b1);
    run_line(make_line(1'b1, SEQ_TRAP, 1'b0, 1'b1, STALE_TARGET), "TRAP line, hit", 1'b1, 1'b0,
             1'b0);

    // a loop end that the BTB also holds is weakened without a redirect
    loop_regs.lc[1] = 32'd3;
    loop_regs.ls[1] = LOOP_START;
    loop_regs.le[1] = LINE_PC + 32'd4;
    run_line(make_line(1'b0, SEQ_NOP, 1'b0, 1'b1, LOOP_START), "loop end, hit", 1'b1, 1'b0, 1'b0);
    loop_regs = '0;

    // hit, taken
    run_line(make_line(1'b1, SEQ_BR, 1'b0, 1'b1, BRANCH_TARGET), "branch taken, hit", 1'b1, 1'b1,
             1'b0);

    // no write for a miss that transfers nothing, nor for a faulty line
    run_line(make_line(1'b0, SEQ_NOP, 1'b0, 1'b0, LINE_PC + 32'd8), "ALU line, miss", 1'b0, 1'b0,
             1'b0);
    begin
      dec_line_t l;
      l = make_line(1'b0, SEQ_NOP, 1'b0, 1'b1, STALE_TARGET);
      l.illegal = 1'b1;
      run_line(l, "illegal line, hit", 1'b0, 1'b0, 1'b0);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sequencer failed");
    $finish;
  end

endmodule
