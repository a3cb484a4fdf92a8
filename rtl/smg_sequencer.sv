`include "smg_assert.svh"

module smg_sequencer
  import smg_pkg::*;
  import smg_ctrl_pkg::*;
#(
    parameter int unsigned BLOCKS = 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pipe_ctrl_t               ctrl_i,
    input  logic                     is_issue_i,
    input  dec_line_t                is_line_i,      // the compute ops only for the FP flag
    /* verilator lint_on UNUSEDSIGNAL */
    input  flags_t      [BLOCKS+1:0] e1_flags_i,     // XF, YF, JF, KF, then ZF and WF
    input  word_t                    e1_seq_j_i,
    input  word_t                    e1_seq_k_i,
    input  loop_regs_t               e1_loop_i,
    output redirect_t                e1_redirect_o,
    output btb_update_t              e1_btb_upd_o,
    output logic                     e1_leave_o,
    output loop_fx_t                 e1_loop_fx_o,
    output word_t                    e1_link_o,
    output logic                     e1_mispred_o,
    output mem_dec_t    [       1:0] e1_mem_o,
    output ctrl_line_t               e1_line_o
);

  function automatic logic line_has_fp(dec_line_t l);
    logic fp;
    fp = 1'b0;
    for (int unsigned b = 0; b < BLOCKS; b++) begin
      fp |= line_mac(l, b).valid && is_fp_op(line_mac(l, b).op);
    end
    return fp;
  endfunction

  // E1 line register
  logic            valid_q;
  word_t           pc_q;
  word_t           npc_seq_q;
  word_t           last_pc_q;
  word_t           pred_npc_q;
  logic      [2:0] count_q;
  logic            illegal_q;
  logic            fetch_err_q;
  /* verilator lint_off UNUSEDSIGNAL */
  seq_dec_t        seq_q;  // the system register index travels in the control line
  /* verilator lint_on UNUSEDSIGNAL */
  logic            has_fp_q;
  logic      [1:0] mem_valid_q;
  mem_dec_t  [1:0] mem_q;
  btb_look_t       btb_q;
  logic            e1_adv;

  assign e1_adv = !ctrl_i.freeze && !ctrl_i.e2_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (e1_adv) begin
      valid_q <= is_issue_i;
    end else if (ctrl_i.kill[0]) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q <= '0;
      npc_seq_q <= '0;
      last_pc_q <= '0;
      pred_npc_q <= '0;
      count_q <= '0;
      illegal_q <= 1'b0;
      fetch_err_q <= 1'b0;
      seq_q <= '0;
      has_fp_q <= 1'b0;
      mem_valid_q <= '0;
      mem_q <= '0;
      btb_q <= '0;
    end else if (e1_adv && is_issue_i) begin
      pc_q <= is_line_i.pc;
      npc_seq_q <= is_line_i.npc_seq;
      last_pc_q <= is_line_i.npc_seq - 32'd4;
      pred_npc_q <= is_line_i.pred_npc;
      count_q <= is_line_i.count;
      illegal_q <= is_line_i.illegal;
      fetch_err_q <= is_line_i.fetch_err;
      seq_q <= is_line_i.seq;
      has_fp_q <= line_has_fp(is_line_i);
      mem_valid_q <= {is_line_i.mem[1].valid, is_line_i.mem[0].valid};
      mem_q <= is_line_i.mem;
      btb_q <= is_line_i.btb;
    end
  end

  // branch condition
  logic   cond_true;
  flags_t cond_flags;
  flags_t first_flags;
  flags_t second_flags;

  if (BLOCKS == 4) begin : g_pair_flags
    assign first_flags  = seq_q.cond_pair ? e1_flags_i[block_flag(2)] : e1_flags_i[FLAG_X];
    assign second_flags = seq_q.cond_pair ? e1_flags_i[block_flag(3)] : e1_flags_i[FLAG_Y];
  end else begin : g_flags
    assign first_flags  = e1_flags_i[FLAG_X];
    assign second_flags = e1_flags_i[FLAG_Y];
  end

  always_comb begin
    logic [1:0] pick;
    cond_flags = e1_flags_i[0];
    pick = 2'(seq_q.cond);
    if (seq_q.cond <= COND_XUN) begin
      cond_flags = first_flags;
      pick = 2'(seq_q.cond) - 2'(COND_XEQ);
    end else if (seq_q.cond <= COND_YUN) begin
      cond_flags = second_flags;
      pick = 2'(4'(seq_q.cond) - 4'(COND_YEQ));
    end else if (seq_q.cond <= COND_JLE) begin
      cond_flags = e1_flags_i[FLAG_J];
      pick = 2'(4'(seq_q.cond) - 4'(COND_JEQ));
    end else begin
      cond_flags = e1_flags_i[FLAG_K];
      pick = 2'(4'(seq_q.cond) - 4'(COND_KEQ));
    end
    unique case (pick)
      2'd0: cond_true = cond_flags.eq;
      2'd1: cond_true = cond_flags.lt;
      2'd2: cond_true = cond_flags.le;
      default: cond_true = cond_flags.un;
    endcase
    if (seq_q.cond == COND_ALWAYS) cond_true = 1'b1;
    cond_true ^= seq_q.cond_neg;
  end

  // loop ends, loop 1 first
  word_t       fall_pc;
  logic  [1:0] loop_dec;
  logic  [1:0] loop_exit;

  always_comb begin
    logic [1:0] active;
    logic [1:0] at_end;
    for (int n = 0; n < 2; n++) begin
      active[n] = (e1_loop_i.lc[n] != 32'd0);
      at_end[n] = active[n] && (last_pc_q == e1_loop_i.le[n]);
    end
    fall_pc   = npc_seq_q;
    loop_dec  = '0;
    loop_exit = '0;
    if (at_end[1] && e1_loop_i.lc[1] > 32'd1) begin
      fall_pc = e1_loop_i.ls[1];
      loop_dec[1] = 1'b1;
    end else begin
      loop_exit[1] = at_end[1];
      if (at_end[0] && e1_loop_i.lc[0] > 32'd1) begin
        fall_pc = e1_loop_i.ls[0];
        loop_dec[0] = 1'b1;
      end else begin
        loop_exit[0] = at_end[0];
      end
    end
  end

  // next line in program order
  word_t    next_pc;
  logic     transfer;
  logic     at_commit;
  logic     ctrl_op;
  word_t    reg_target;
  loop_fx_t loop_fx;

  assign reg_target = (seq_q.reg_file ? e1_seq_k_i : e1_seq_j_i) & ~32'd3;

  always_comb begin
    next_pc   = fall_pc;
    transfer  = 1'b0;
    at_commit = 1'b0;
    ctrl_op   = 1'b0;
    if (seq_q.valid) begin
      unique case (seq_q.op)
        SEQ_JUMP, SEQ_CALL: begin
          next_pc  = seq_q.target;
          transfer = 1'b1;
          ctrl_op  = 1'b1;
        end
        SEQ_JUMPR, SEQ_CALLR, SEQ_RET: begin
          next_pc  = reg_target;
          transfer = 1'b1;
          ctrl_op  = 1'b1;
        end
        SEQ_BR: begin
          ctrl_op = 1'b1;
          if (cond_true) begin
            next_pc  = seq_q.target;
            transfer = 1'b1;
          end
        end
        SEQ_TRAP, SEQ_RTI, SEQ_RTE: begin
          next_pc   = npc_seq_q;
          transfer  = 1'b1;
          at_commit = 1'b1;
        end
        default: ;
      endcase
    end

    loop_fx = '0;
    if (!transfer) begin
      loop_fx.dec  = loop_dec;
      loop_fx.exit = loop_exit;
    end
    if (seq_q.valid && seq_q.op == SEQ_LOOP) begin
      loop_fx.setup = 1'b1;
      loop_fx.setup_idx = seq_q.loop_idx;
      loop_fx.setup_lc = seq_q.loop_count_reg ? e1_seq_j_i : seq_q.loop_count;
      if (loop_fx.setup_lc == 32'd0) loop_fx.setup_lc = 32'd1;
      loop_fx.setup_ls = npc_seq_q;
      loop_fx.setup_le = seq_q.loop_end;
    end
    if (illegal_q || fetch_err_q) loop_fx = '0;
  end

  // leave E1, redirect and train the predictor
  logic faulty;
  logic mispred;

  assign faulty = illegal_q || fetch_err_q;
  assign e1_leave_o = valid_q && e1_adv && !ctrl_i.kill[0];
  assign mispred = !faulty && !at_commit && (next_pc != pred_npc_q);
  assign e1_mispred_o = e1_leave_o && mispred;
  assign e1_redirect_o = '{valid: e1_leave_o && mispred, pc: next_pc};
  assign e1_loop_fx_o = loop_fx;
  assign e1_link_o = npc_seq_q;

  always_comb begin
    e1_mem_o = mem_q;
    for (int p = 0; p < 2; p++) e1_mem_o[p].valid = valid_q && mem_q[p].valid;
  end

  // A line whose lookup hit is written even when it transfers nothing, so that an entry left
  // over from other code at the same address is weakened and dies.
  always_comb begin
    e1_btb_upd_o = '0;
    e1_btb_upd_o.valid = e1_leave_o && (ctrl_op || btb_q.hit) && !faulty;
    e1_btb_upd_o.pc = last_pc_q;
    e1_btb_upd_o.target = (seq_q.op == SEQ_BR) ? seq_q.target : next_pc;
    e1_btb_upd_o.taken = ctrl_op && transfer;
    e1_btb_upd_o.is_call = (seq_q.op == SEQ_CALL) || (seq_q.op == SEQ_CALLR);
    e1_btb_upd_o.is_ret = (seq_q.op == SEQ_RET);
    e1_btb_upd_o.mispred = mispred;
    e1_btb_upd_o.look = btb_q;
  end

  always_comb begin
    e1_line_o = '0;
    e1_line_o.valid = valid_q;
    e1_line_o.pc = pc_q;
    e1_line_o.next_pc = next_pc;
    e1_line_o.count = count_q;
    e1_line_o.illegal = illegal_q;
    e1_line_o.fetch_err = fetch_err_q;
    e1_line_o.seq_valid = seq_q.valid;
    e1_line_o.seq_op = seq_q.valid ? seq_q.op : SEQ_NOP;
    e1_line_o.sysreg = seq_q.sysreg;
    e1_line_o.trap_code = seq_q.trap_code;
    e1_line_o.seq_data = (seq_q.valid && seq_q.op == SEQ_MTS) ? e1_seq_j_i : 32'd0;
    e1_line_o.loop_fx = loop_fx;
    e1_line_o.has_fp = has_fp_q;
    e1_line_o.mem_valid = mem_valid_q;
  end

  `SMG_ASSERT_STATIC(blocks_supported, BLOCKS == 2 || BLOCKS == 4)
  `SMG_ASSERT(no_pair1_branch_in_two_blocks, BLOCKS == 4 || !valid_q || !seq_q.cond_pair)
  `SMG_ASSERT(redirect_from_valid_line, e1_redirect_o.valid |-> valid_q)
  `SMG_ASSERT(btb_update_from_valid_line, e1_btb_upd_o.valid |-> valid_q)
  `SMG_ASSERT(loop_fx_one_way, !(|(loop_fx.dec & loop_fx.exit)))
  `SMG_ASSERT_KNOWN(redirect_known, e1_redirect_o.valid ? e1_redirect_o.pc : '0)
  `SMG_ASSERT_KNOWN(valid_known, valid_q)

endmodule
