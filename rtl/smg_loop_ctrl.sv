`include "smg_assert.svh"

module smg_loop_ctrl
  import smg_pkg::*;
  import smg_fetch_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  blk_addr_t         f1_blk_i,
    input  word_off_t         f1_off_i,
    output loop_pred_t        f1_pred_o,
    output loop_count_t       f1_snap_o,
    input  logic              f1_apply_i,
    input  logic              undo_i,
    input  logic        [1:0] undo_mask_i,
    input  loop_count_t       undo_lc_i,
    input  blk_addr_t         f2_blk_i,
    input  word_off_t         f2_off_i,
    input  loop_count_t       f2_snap_i,
    output loop_pred_t        f2_pred_o,
    input  logic              f2_fix_i,
    input  loop_setup_t       setup_i,
    input  loop_setup_t       early_setup_i,
    input  logic              early_next_i,
    input  logic              early_in_i,
    input  word_off_t         early_off_i,
    output logic              f1_follow_o,
    input  logic              e1_leave_i,
    input  loop_fx_t          e1_fx_i,
    input  logic              e1_restore_i,
    output loop_regs_t        e1_loop_o,
    input  logic              commit_i,
    input  loop_fx_t          commit_fx_i,
    input  logic              loop_wr_i,
    input  logic        [2:0] loop_wr_idx_i,
    input  word_t             loop_wr_data_i,
    input  logic              e4_restore_i,
    output loop_regs_t        commit_loop_o
);

  // a setup overrides a count change of the same loop on the same line
  function automatic loop_regs_t apply_fx(loop_regs_t regs, loop_fx_t fx);
    loop_regs_t next = regs;
    for (int n = 0; n < 2; n++) begin
      if (fx.exit[n]) next.lc[n] = '0;
      else if (fx.dec[n]) next.lc[n] = regs.lc[n] - word_t'(1);
    end
    if (fx.setup) begin
      next.lc[fx.setup_idx] = fx.setup_lc;
      next.ls[fx.setup_idx] = fx.setup_ls;
      next.le[fx.setup_idx] = fx.setup_le;
    end
    return next;
  endfunction

  loop_regs_t fetch_q, fetch_d;
  loop_regs_t e1_q, e1_d;
  loop_regs_t commit_q, commit_d;

  // committed copy
  always_comb begin
    commit_d = commit_q;
    if (commit_i) commit_d = apply_fx(commit_q, commit_fx_i);
    if (loop_wr_i) begin
      case (loop_wr_idx_i)
        3'd0: commit_d.lc[0] = loop_wr_data_i;
        3'd1: commit_d.lc[1] = loop_wr_data_i;
        3'd2: commit_d.ls[0] = loop_wr_data_i;
        3'd3: commit_d.ls[1] = loop_wr_data_i;
        3'd4: commit_d.le[0] = loop_wr_data_i;
        3'd5: commit_d.le[1] = loop_wr_data_i;
        default: ;
      endcase
    end
  end

  // E1 copy
  always_comb begin
    if (e4_restore_i) e1_d = commit_d;
    else if (e1_leave_i) e1_d = apply_fx(e1_q, e1_fx_i);
    else e1_d = e1_q;
  end

  // loop ends in a fetch block, the earlier end first and loop 1 on a tie
  function automatic void resolve(input loop_count_t ls, input logic [1:0][1:0] end_off,
                                  input loop_count_t lc, input logic [1:0] end_hit,
                                  output loop_pred_t pred, output loop_count_t lc_d);
    logic [1:0] many;
    logic first;
    logic second;
    for (int n = 0; n < 2; n++) many[n] = |lc[n][XLEN-1:1];
    first  = end_hit[1] && (!end_hit[0] || (end_off[1] <= end_off[0]));
    second = !first;
    pred   = '0;
    lc_d   = lc;

    if (end_hit[first]) begin
      pred.changed[first] = 1'b1;
      pred.change_off[first] = end_off[first];
      if (many[first]) begin
        pred.redir = 1'b1;
        pred.loop[first] = 1'b1;
        pred.target = {ls[first][XLEN-1:2], 2'b00};
        pred.off = end_off[first];
        lc_d[first] = lc[first] - word_t'(1);
      end else begin
        lc_d[first] = '0;
      end
    end

    if (end_hit[second] && !pred.redir) begin
      pred.changed[second] = 1'b1;
      pred.change_off[second] = end_off[second];
      if (many[second]) begin
        pred.redir = 1'b1;
        pred.loop[second] = 1'b1;
        pred.target = {ls[second][XLEN-1:2], 2'b00};
        pred.off = end_off[second];
        lc_d[second] = lc[second] - word_t'(1);
      end else begin
        lc_d[second] = '0;
      end
    end
  endfunction

  function automatic void predict(input loop_count_t ls, input loop_count_t le,
                                  input loop_count_t lc, input blk_addr_t blk, input word_off_t off,
                                  output loop_pred_t pred, output loop_count_t lc_d);
    logic [1:0] end_hit;
    logic [1:0][1:0] end_off;
    for (int n = 0; n < 2; n++) begin
      end_hit[n] = (lc[n] != '0) && (le[n][XLEN-1:4] == blk) && (le[n][3:2] >= off);
      end_off[n] = le[n][3:2];
    end
    resolve(ls, end_off, lc, end_hit, pred, lc_d);
  endfunction

  loop_count_t f1_lc;

  loop_pred_t  f1_base;

  always_comb predict(fetch_q.ls, fetch_q.le, fetch_q.lc, f1_blk_i, f1_off_i, f1_base, f1_lc);

  // the block in F2 again, for when a setup reached fetch after that block's own lookup
  loop_count_t f2_lc;

  always_comb predict(fetch_q.ls, fetch_q.le, f2_snap_i, f2_blk_i, f2_off_i, f2_pred_o, f2_lc);

  assign f1_snap_o = fetch_q.lc;

  // The block in F1 while F2 sets a loop up from the block ahead of it is looked up with the old
  // registers. When it is the block that starts the new loop's body, F1 predicts it again with
  // the new loop in place of the old one, so that F2 need not correct it. F2's early decode gives
  // whether the new loop ends in that block and at which word, so no full loop end meets a
  // compare here.
  loop_pred_t  follow_pred;
  loop_count_t follow_lc;

  always_comb begin
    loop_count_t ls;
    loop_count_t lc;
    logic [1:0] end_hit;
    logic [1:0][1:0] end_off;
    ls = fetch_q.ls;
    lc = fetch_q.lc;
    for (int n = 0; n < 2; n++) begin
      end_hit[n] = (lc[n] != '0) && (fetch_q.le[n][XLEN-1:4] == f1_blk_i) &&
          (fetch_q.le[n][3:2] >= f1_off_i);
      end_off[n] = fetch_q.le[n][3:2];
    end
    ls[early_setup_i.idx] = {f1_blk_i, f1_off_i, 2'b00};
    lc[early_setup_i.idx] = early_setup_i.lc;
    end_hit[early_setup_i.idx] = early_in_i;
    end_off[early_setup_i.idx] = early_off_i;
    resolve(ls, end_off, lc, end_hit, follow_pred, follow_lc);
  end

  assign f1_follow_o = early_next_i;
  assign f1_pred_o   = early_next_i ? follow_pred : f1_base;

  // fetch copy
  always_comb begin
    if (e4_restore_i) begin
      fetch_d = commit_d;
    end else if (e1_restore_i) begin
      fetch_d = e1_d;
    end else begin
      fetch_d = fetch_q;
      if (f2_fix_i) fetch_d.lc = f2_lc;
      if (undo_i) begin
        for (int n = 0; n < 2; n++) begin
          if (undo_mask_i[n]) fetch_d.lc[n] = undo_lc_i[n];
        end
      end
      if (f1_apply_i) fetch_d.lc = f1_lc;
      if (setup_i.valid) begin
        fetch_d.lc[setup_i.idx] = setup_i.lc;
        fetch_d.ls[setup_i.idx] = setup_i.ls;
        fetch_d.le[setup_i.idx] = setup_i.le;
      end
      if (early_setup_i.valid) begin
        fetch_d.lc[early_setup_i.idx] = early_setup_i.lc;
        fetch_d.ls[early_setup_i.idx] = early_setup_i.ls;
        fetch_d.le[early_setup_i.idx] = early_setup_i.le;
      end
      if (f1_apply_i && f1_follow_o) fetch_d.lc = follow_lc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q  <= '0;
      e1_q     <= '0;
      commit_q <= '0;
    end else begin
      fetch_q  <= fetch_d;
      e1_q     <= e1_d;
      commit_q <= commit_d;
    end
  end

  assign e1_loop_o = e1_q;
  assign commit_loop_o = commit_q;


  `SMG_ASSERT(UndoKillsF1_A, undo_i |-> !f1_apply_i)
  `SMG_ASSERT(RedirOnEnd_A, f1_pred_o.redir |-> (f1_pred_o.off >= f1_off_i))
  `SMG_ASSERT(FixKillsF1_A, f2_fix_i |-> !f1_apply_i)
  `SMG_ASSERT(FollowOnSetup_A, early_next_i |-> early_setup_i.valid && !setup_i.valid)
  `SMG_ASSERT_ONEHOT0(OneLoopRedir_A, f1_pred_o.loop)
  `SMG_ASSERT(E1FxKnown_A, e1_leave_i |-> !$isunknown(e1_fx_i))
  `SMG_ASSERT(CommitFxKnown_A, commit_i |-> !$isunknown(commit_fx_i))
  `SMG_ASSERT_KNOWN(FetchKnown_A, fetch_q)

endmodule
