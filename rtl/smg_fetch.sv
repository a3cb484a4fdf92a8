`include "smg_assert.svh"

module smg_fetch
  import smg_pkg::*;
  import smg_fetch_pkg::*;
#(
    // the cache sits behind the imem handshake, so fetch itself does not depend on it
    /* verilator lint_off UNUSEDPARAM */
    parameter bit ICACHE_EN = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  word_t               boot_addr_i,
    input  logic                halted_i,
    output logic                imem_req_o,
    output word_t               imem_addr_o,
    input  logic                imem_gnt_i,
    input  logic                imem_rvalid_i,
    input  logic        [127:0] imem_rdata_i,
    input  logic                imem_err_i,
    output logic                imem_flush_o,
    output fetch_line_t         line_o,
    input  logic                line_ready_i,
    input  redirect_t           e1_redirect_i,
    input  btb_update_t         e1_btb_upd_i,
    input  redirect_t           e4_redirect_i,
    input  logic                e1_leave_i,
    input  loop_fx_t            e1_loop_fx_i,
    output loop_regs_t          e1_loop_o,
    input  logic                commit_i,
    input  loop_fx_t            commit_loop_fx_i,
    input  logic                commit_call_i,
    input  logic                commit_ret_i,
    input  waddr_t              commit_link_i,
    input  logic                loop_wr_i,
    input  logic        [  2:0] loop_wr_idx_i,
    input  word_t               loop_wr_data_i,
    output loop_regs_t          commit_loop_o
);

  // redirects, E4 over E1 over F2
  logic flush_all;
  loop_setup_t al_setup;
  loop_setup_t al_setup_q;
  loop_setup_t late_setup;
  loop_setup_t f2_setup;
  logic f2_correct;
  waddr_t f2_correct_pc;
  logic f1_kill;
  logic loop_cut;
  waddr_t f2_next_pc;

  assign flush_all = e4_redirect_i.valid || e1_redirect_i.valid;

  // F1
  logic boot_q;
  waddr_t f1_pc_q, f1_pc_d;
  blk_addr_t f1_blk;
  word_off_t f1_off;
  logic f1_accept;
  logic f1_apply;
  logic f1_killed_q;
  loop_pred_t f1_loop;
  logic f1_follow;
  loop_count_t f1_snap;
  logic [AB_CNT_W-1:0] ab_count;
  logic f2_valid_q;

  assign f1_blk = f1_pc_q[XLEN-3:2];
  assign f1_off = f1_pc_q[1:0];

  // one request in flight, and room in the buffer for every block in flight
  // no fetch in the first cycle after reset, to keep the boot address off the F1 paths
  // no fetch while halted, because resume refetches and the program may not be loaded yet
  assign imem_req_o = !boot_q && !halted_i && (!f2_valid_q || imem_rvalid_i) &&
      ({1'b0, ab_count} + (AB_CNT_W + 1)'(f2_valid_q) < (AB_CNT_W + 1)'(AB_DEPTH));
  assign imem_addr_o = {f1_blk, 4'b0000};
  assign f1_accept = imem_req_o && imem_gnt_i;
  assign f1_kill = flush_all || f2_correct;
  assign f1_apply = f1_accept && !f1_kill;

  always_comb begin
    if (e4_redirect_i.valid) f1_pc_d = e4_redirect_i.pc[XLEN-1:2];
    else if (e1_redirect_i.valid) f1_pc_d = e1_redirect_i.pc[XLEN-1:2];
    else if (f2_correct) f1_pc_d = f2_next_pc;
    else if (boot_q) f1_pc_d = boot_addr_i[XLEN-1:2];
    else if (f1_accept)
      f1_pc_d = f1_loop.redir ? f1_loop.target[XLEN-1:2] : {f1_blk + blk_addr_t'(1), 2'b00};
    else f1_pc_d = {f1_blk, f1_off};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q      <= 1'b1;
      f1_pc_q     <= '0;
      f1_killed_q <= 1'b0;
    end else begin
      boot_q      <= 1'b0;
      f1_pc_q     <= f1_pc_d;
      f1_killed_q <= f1_accept && f1_kill;
    end
  end

  assign imem_flush_o = flush_all || f1_killed_q;

  // F2
  blk_addr_t f2_blk_q;
  word_off_t f2_off_q;
  loop_pred_t f2_loop_q;
  loop_pred_t f2_loop;
  loop_count_t f2_snap_q;
  logic f2_stale_q;
  logic f2_fire;
  logic f2_push;
  logic [BLK_WORDS-1:0][XLEN-1:0] f2_words;
  logic [BLK_WORDS-1:0] f2_last;
  btb_pred_t btb_pred;
  btb_look_t [BLK_WORDS-1:0] btb_look;
  waddr_t ras_top;

  assign f2_fire = f2_valid_q && imem_rvalid_i;

  // snapshot of the loop counts before the block's own decisions, with any later setup
  loop_count_t f2_snap_d;

  always_comb begin
    f2_snap_d = f1_apply ? f1_snap : f2_snap_q;
    if (late_setup.valid) f2_snap_d[late_setup.idx] = late_setup.lc;
    if (f2_setup.valid) f2_snap_d[f2_setup.idx] = f2_setup.lc;
  end
  assign f2_push = f2_fire && !flush_all;

  // a failed fetch turns into one-word lines that carry the error
  always_comb begin
    for (int i = 0; i < BLK_WORDS; i++) begin
      f2_words[i] = imem_err_i ? {1'b1, {(XLEN - 1) {1'b0}}} : imem_rdata_i[i*XLEN+:XLEN];
      f2_last[i]  = f2_words[i][INSTR_LAST_BIT];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_blk_q   <= '0;
      f2_off_q   <= '0;
      f2_loop_q  <= '0;
      f2_snap_q  <= '0;
      f2_stale_q <= 1'b0;
    end else begin
      f2_valid_q <= f1_apply || (f2_valid_q && !imem_rvalid_i && !flush_all);
      if (f1_apply) begin
        f2_blk_q   <= f1_blk;
        f2_off_q   <= f1_off;
        f2_loop_q  <= f1_loop;
        f2_stale_q <= f2_setup.valid && !f1_follow;
      end
      if (f1_apply || late_setup.valid || f2_setup.valid) f2_snap_q <= f2_snap_d;
    end
  end

  // final prediction for the block: the btb wins over a loop end at or after its own end, and a
  // predicted end without an end bit is dropped so that a line never mixes two paths
  logic btb_win;
  logic loop_ok;
  logic [2:0] cut;
  logic [1:0] undo_mask;
  fblock_t f2_blk_out;

  // a block looked up in F1 while the block ahead of it set up a loop takes the loop prediction
  // made again in F2, and is corrected where that differs from the one F1 followed
  loop_pred_t f2_late;
  logic stale_fix;

  assign f2_loop = f2_stale_q ? f2_late : f2_loop_q;
  assign stale_fix = f2_stale_q && ((f2_late != f2_loop_q) || (|f2_late.changed));

  assign btb_win = btb_pred.hit && !imem_err_i && (!f2_loop.redir || (btb_pred.off <= f2_loop.off));
  assign loop_ok = f2_loop.redir && f2_last[f2_loop.off];

  always_comb begin
    f2_blk_out = '0;
    f2_blk_out.blk = f2_blk_q;
    f2_blk_out.first = f2_off_q;
    f2_blk_out.last = 2'd3;
    f2_blk_out.words = f2_words;
    f2_blk_out.err = imem_err_i;
    f2_blk_out.look = btb_look;
    f2_correct_pc = {f2_blk_q + blk_addr_t'(1), 2'b00};
    cut = NO_OFFSET;

    if (btb_win) begin
      f2_blk_out.last = btb_pred.off;
      f2_blk_out.redir = 1'b1;
      f2_blk_out.taken = 1'b1;
      f2_blk_out.target = btb_pred.ret ? {ras_top, 2'b00} : btb_pred.target;
      f2_correct_pc = f2_blk_out.target[XLEN-1:2];
      cut = {1'b0, btb_pred.off};
    end else if (loop_ok) begin
      f2_blk_out.last   = f2_loop.off;
      f2_blk_out.redir  = 1'b1;
      f2_blk_out.loop   = f2_loop.loop;
      f2_blk_out.target = f2_loop.target;
      f2_correct_pc     = f2_loop.target[XLEN-1:2];
    end else if (f2_loop.redir) begin
      cut = {1'b0, f2_loop.off};
    end

    for (int n = 0; n < 2; n++) begin
      undo_mask[n] = f2_loop.changed[n] && ({1'b0, f2_loop.change_off[n]} >= cut);
    end
  end

  assign f2_correct = f2_push && ((cut != NO_OFFSET) || stale_fix || loop_cut);
  assign f2_next_pc = loop_cut ? f2_setup.ls[XLEN-1:2] : f2_correct_pc;

  // branch target buffer and return stack
  //
  // The BTB's output lasts one cycle, so the set is read again in every cycle in which F2 keeps
  // its block, and F1 cannot fetch then. Redirects stay off the read address and enable.
  logic f2_hold;
  logic btb_rd_en;
  logic [BTB_IDX_W-1:0] btb_rd_idx;

  assign f2_hold = f2_valid_q && !imem_rvalid_i;
  assign btb_rd_en = f1_accept || f2_hold;
  assign btb_rd_idx = f2_hold ? f2_blk_q[BTB_IDX_W-1:0] : f1_blk[BTB_IDX_W-1:0];

  smg_btb u_btb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_en_i    (btb_rd_en),
      .rd_idx_i   (btb_rd_idx),
      .cmp_tag_i  (f2_blk_q[BLK_W-1:BTB_IDX_W]),
      .cmp_first_i(f2_off_q),
      .cmp_last_i (f2_last),
      .pred_o     (btb_pred),
      .look_o     (btb_look),
      .upd_i      (e1_btb_upd_i)
  );

  logic ras_push;
  logic ras_pop;
  logic e1_call;
  logic e1_ret;

  assign ras_push = f2_push && btb_win && btb_pred.call && !loop_cut;
  assign ras_pop  = f2_push && btb_win && btb_pred.ret && !loop_cut;
  assign e1_call  = e1_btb_upd_i.valid && e1_btb_upd_i.taken && e1_btb_upd_i.is_call;
  assign e1_ret   = e1_btb_upd_i.valid && e1_btb_upd_i.taken && e1_btb_upd_i.is_ret;

  smg_ras u_ras (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_i            (ras_push),
      .push_addr_i       ({f2_blk_q, btb_pred.off} + waddr_t'(1)),
      .pop_i             (ras_pop),
      .top_o             (ras_top),
      .e1_push_i         (e1_call),
      .e1_push_addr_i    (e1_btb_upd_i.pc[XLEN-1:2] + waddr_t'(1)),
      .e1_pop_i          (e1_ret),
      .e1_restore_i      (e1_redirect_i.valid),
      .commit_push_i     (commit_call_i),
      .commit_push_addr_i(commit_link_i),
      .commit_pop_i      (commit_ret_i),
      .e4_restore_i      (e4_redirect_i.valid)
  );

  // LOOP setup from the block in F2
  //
  // A LOOP in the block reaches fetch's loop registers as the block leaves F2, so only the one
  // block looked up meanwhile misses the new loop, and F2 predicts that block again. The setup
  // is left to the alignment buffer when the block holds two LOOPs, when the LOOP line ends in a
  // later block, or when the word ahead of the LOOP, a possible prefix, is in an earlier block.
  logic [1:0] carry_q, carry_d;
  logic [BLK_WORDS-1:0][1:0] carry_at;
  logic [BLK_WORDS-1:0] fetched;
  logic [BLK_WORDS-1:0] loop_word;
  logic [BLK_WORDS-1:0] line_end;
  word_off_t loop_pos, end_pos;
  logic end_found;
  logic loop_ext;
  logic [23:0] loop_instr;
  logic [2:0] prefix_class;
  logic [21:0] prefix_bits;
  waddr_t loop_line_pc;
  word_t loop_count;
  logic early_ok;

  always_comb begin
    carry_d = carry_q;
    for (int i = 0; i < BLK_WORDS; i++) begin
      fetched[i]  = word_off_t'(i) >= f2_off_q;
      carry_at[i] = carry_d;
      line_end[i] = f2_last[i] || (carry_d == 2'd3);
      if (fetched[i]) carry_d = line_end[i] ? 2'd0 : carry_d + 2'd1;
      loop_word[i] = fetched[i] && !imem_err_i && (f2_words[i][30:28] == CLS_SEQ) &&
          (f2_words[i][27:24] == SEQ_LOOP);
    end
  end

  always_comb begin
    loop_pos = '0;
    for (int i = BLK_WORDS - 1; i >= 0; i--) begin
      if (loop_word[i]) loop_pos = word_off_t'(i);
    end
    // a line closed by its fourth word without an end bit is illegal and sets nothing up
    end_pos   = '0;
    end_found = 1'b0;
    for (int i = BLK_WORDS - 1; i >= 0; i--) begin
      if (fetched[i] && line_end[i] && (word_off_t'(i) >= loop_pos)) begin
        end_pos   = word_off_t'(i);
        end_found = f2_last[i];
      end
    end
    loop_instr = f2_words[loop_pos][23:0];
    prefix_class = f2_words[loop_pos-word_off_t'(1)][30:28];
    prefix_bits = f2_words[loop_pos-word_off_t'(1)][21:0];
    loop_ext = (carry_at[loop_pos] != 2'd0) && (prefix_class == CLS_IMMX);
    loop_count = loop_ext ? {prefix_bits, loop_instr[21:12]} : {22'd0, loop_instr[21:12]};
    if (loop_instr[22]) loop_count = LOOP_COUNT_MANY;
    else if (loop_count == '0) loop_count = word_t'(1);
    loop_line_pc = {f2_blk_q, loop_pos} - waddr_t'(carry_at[loop_pos]);
    // the block's own prediction may end it early, which is known last and only compared here
    early_ok = ($countones(loop_word) == 1) && end_found && (end_pos <= f2_blk_out.last) &&
        !((carry_at[loop_pos] != 2'd0) && (loop_pos == f2_off_q));
  end

  // the new loop's end relative to this block, from a short sum, for the block that F1 looks up
  // meanwhile (see smg_loop_ctrl)
  logic [14:0] end_dist;
  logic f1_next_blk;
  logic early_next;
  logic early_in;

  assign end_dist = 15'({1'b0, loop_pos}) - 15'(carry_at[loop_pos]) + 15'(loop_instr[11:0]);
  assign early_in = end_dist[14:2] == 13'd1;
  assign f1_next_blk = (f1_blk == f2_blk_q + blk_addr_t'(1)) && (f1_off == '0);
  assign early_next = f2_setup.valid && (end_pos == word_off_t'(BLK_WORDS - 1)) && f1_next_blk &&
      !late_setup.valid;

  always_comb begin
    f2_setup = '0;
    f2_setup.valid = f2_push && early_ok;
    f2_setup.idx = loop_instr[23];
    f2_setup.lc = loop_count;
    f2_setup.ls = {{f2_blk_q, end_pos} + waddr_t'(1), 2'b00};
    f2_setup.le = {loop_line_pc + waddr_t'(loop_instr[11:0]), 2'b00};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) carry_q <= '0;
    else if (flush_all) carry_q <= '0;
    else if (f2_push) carry_q <= (loop_cut || f2_blk_out.redir) ? 2'd0 : carry_d;
  end

  // zero-overhead loops
  logic undo;

  // a block cut behind its LOOP line drops the loop decisions after that line
  logic [1:0] undo_all;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      undo_all[n] = undo_mask[n] || (loop_cut && f2_loop.changed[n] &&
                                     (f2_loop.change_off[n] > end_pos));
    end
  end

  assign undo = f2_push && (|undo_all);

  smg_loop_ctrl u_loop_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .f1_blk_i      (f1_blk),
      .f1_off_i      (f1_off),
      .f1_pred_o     (f1_loop),
      .f1_snap_o     (f1_snap),
      .f1_apply_i    (f1_apply),
      .undo_i        (undo),
      .undo_mask_i   (undo_all),
      .undo_lc_i     (f2_snap_q),
      .f2_blk_i      (f2_blk_q),
      .f2_off_i      (f2_off_q),
      .f2_snap_i     (f2_snap_q),
      .f2_pred_o     (f2_late),
      .f2_fix_i      (f2_push && stale_fix),
      .setup_i       (late_setup),
      .early_setup_i (f2_setup),
      .early_next_i  (early_next),
      .early_in_i    (early_in),
      .early_off_i   (end_dist[1:0]),
      .f1_follow_o   (f1_follow),
      .e1_leave_i    (e1_leave_i),
      .e1_fx_i       (e1_loop_fx_i),
      .e1_restore_i  (e1_redirect_i.valid),
      .e1_loop_o     (e1_loop_o),
      .commit_i      (commit_i),
      .commit_fx_i   (commit_loop_fx_i),
      .loop_wr_i     (loop_wr_i),
      .loop_wr_idx_i (loop_wr_idx_i),
      .loop_wr_data_i(loop_wr_data_i),
      .e4_restore_i  (e4_redirect_i.valid),
      .commit_loop_o (commit_loop_o)
  );

  // A LOOP set up from the alignment buffer reaches fetch one cycle after its line leaves the
  // buffer, which keeps the buffer's head off the loop registers. Such a LOOP is one that fetch
  // could not set up from its block, and its loop end may be corrected in E1 anyway.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) al_setup_q <= '0;
    else if (al_setup.valid) al_setup_q <= al_setup;
    else al_setup_q.valid <= 1'b0;
  end

  always_comb begin
    late_setup = al_setup_q;
    late_setup.valid = al_setup_q.valid && !flush_all;
  end

  // alignment buffer
  fblock_t f2_push_blk;

  // A LOOP whose line ends before the block does is followed by words looked up with the old
  // loop registers, and its own loop may end among them, so the block is cut behind the LOOP
  // line and fetched again from the line after it.
  assign loop_cut = early_ok && (end_pos < f2_blk_out.last);

  always_comb begin
    f2_push_blk = f2_blk_out;
    f2_push_blk.early = early_ok;
    if (loop_cut) begin
      f2_push_blk.last   = end_pos;
      f2_push_blk.redir  = 1'b1;
      f2_push_blk.taken  = 1'b0;
      f2_push_blk.loop   = 2'b00;
      f2_push_blk.target = f2_setup.ls;
    end
  end

  smg_fetch_align u_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (f2_push),
      .push_blk_i  (f2_push_blk),
      .count_o     (ab_count),
      .flush_i     (flush_all),
      .line_o      (line_o),
      .line_ready_i(line_ready_i),
      .setup_o     (al_setup)
  );

  `SMG_ASSERT(BootAligned_A, boot_q |-> boot_addr_i[1:0] == 2'b00)
  `SMG_ASSERT(E1Aligned_A, e1_redirect_i.valid |-> e1_redirect_i.pc[1:0] == 2'b00)

  `SMG_ASSERT_KNOWN(ReqKnown_A, imem_req_o)
  `SMG_ASSERT(AddrKnown_A, imem_req_o |-> !$isunknown(imem_addr_o))
  `SMG_ASSERT(GntOnReq_A, imem_gnt_i |-> imem_req_o)
  `SMG_ASSERT_KNOWN(RvalidKnown_A, imem_rvalid_i)
  `SMG_ASSERT(DataKnown_A, f2_fire |-> !$isunknown(imem_err_i) && (imem_err_i || !$isunknown
                           (imem_rdata_i)))
  `SMG_ASSERT(RedirectKnown_A, !$isunknown(e1_redirect_i.valid) && !$isunknown(e4_redirect_i.valid))
  `SMG_ASSERT(FixOnlyOnStale_A, stale_fix |-> f2_stale_q)
`ifndef SYNTHESIS
  // A block that F1 predicted with the new loop gets the same prediction again in F2 until a late
  // setup writes the loop registers. Such a setup comes from an older line, so the block keeps
  // F1's prediction and E1 corrects the older loop's end.
  logic f2_follow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f2_follow_q <= 1'b0;
    else if (f1_apply) f2_follow_q <= f1_follow;
    else if (late_setup.valid) f2_follow_q <= 1'b0;
  end

  `SMG_ASSERT(FollowAsLate_A, f2_valid_q && f2_follow_q |-> (f2_late == f2_loop_q))
`endif
  `SMG_ASSERT(
      FollowSetupEnd_A,
      f1_follow |-> ((f2_setup.le[XLEN-1:4] == f1_blk) == early_in) && (f2_setup.le[3:2] == end_dist[1:0]) && (f2_setup.ls == {f1_blk, f1_off, 2'b00}))
  `SMG_ASSERT(BtbReadForF2_A, f2_valid_q |-> $past(btb_rd_en))
  `SMG_ASSERT(BtbOneReader_A, !(f1_accept && f2_hold))
  `SMG_ASSERT(
      BtbAllocOnRedirect_A,
      e1_btb_upd_i.valid && e1_btb_upd_i.taken && !e1_btb_upd_i.look.hit && e1_btb_upd_i.mispred |-> e1_redirect_i.valid)
  `SMG_ASSERT(SetupOnlyOnLine_A, al_setup.valid |-> !flush_all)

endmodule
