`include "smg_assert.svh"

module smg_fetch_align
  import smg_pkg::*;
  import smg_fetch_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_i,
    input  fblock_t                    push_blk_i,
    output logic        [AB_CNT_W-1:0] count_o,
    input  logic                       flush_i,
    output fetch_line_t                line_o,
    input  logic                       line_ready_i,
    output loop_setup_t                setup_o
);

  typedef logic [AB_PTR_W-1:0] ab_ptr_t;
  typedef logic [AB_CNT_W-1:0] ab_cnt_t;
  typedef logic [2:0] wcount_t;

  fblock_t entry_q[AB_DEPTH];
  ab_ptr_t head_q, tail_q;
  ab_cnt_t count_q, count_d;
  word_off_t used_q, used_d;
  fetch_line_t line_q, line_d;

  fblock_t head, next;
  logic have_head, have_next;

  assign head = entry_q[head_q];
  assign next = entry_q[head_q+ab_ptr_t'(1)];
  assign have_head = count_q >= ab_cnt_t'(1);
  assign have_next = count_q >= ab_cnt_t'(2);

  // words left in the head block and in the contiguous block behind it
  wcount_t head_words, next_words, avail;
  word_off_t head_pos;

  assign head_pos = head.first + used_q;
  assign head_words = have_head ? wcount_t'(head.last) - wcount_t'(head_pos) + wcount_t'(1) : '0;
  assign next_words = (have_next && !head.redir) ?
      wcount_t'(next.last) - wcount_t'(next.first) + wcount_t'(1) : '0;
  logic [3:0] total_words;

  assign total_words = {1'b0, head_words} + {1'b0, next_words};
  assign avail = (total_words > 4'(LINE_MAX)) ? wcount_t'(LINE_MAX) : total_words[2:0];

  // window of the next four words
  logic [LINE_MAX-1:0][XLEN-1:0] window;
  logic [LINE_MAX-1:0] window_err;
  logic [LINE_MAX-1:0] window_end;
  btb_look_t [LINE_MAX-1:0] window_look;

  always_comb begin
    for (int i = 0; i < LINE_MAX; i++) begin
      if (wcount_t'(i) < head_words) begin
        window[i] = head.words[head_pos+word_off_t'(i)];
        window_err[i] = head.err;
        window_look[i] = head.look[head_pos+word_off_t'(i)];
      end else begin
        window[i] = next.words[next.first+word_off_t'(wcount_t'(i)-head_words)];
        window_err[i] = next.err;
        window_look[i] = next.look[next.first+word_off_t'(wcount_t'(i)-head_words)];
      end
      window_end[i] = (wcount_t'(i) < avail) && window[i][INSTR_LAST_BIT];
    end
  end

  // line length, four words without an end bit still form a line
  logic complete;
  wcount_t line_len;

  always_comb begin
    line_len = wcount_t'(LINE_MAX);
    for (int i = LINE_MAX - 1; i >= 0; i--) begin
      if (window_end[i]) line_len = wcount_t'(i + 1);
    end
    complete = (|window_end) || (avail == wcount_t'(LINE_MAX));
  end

  logic advance;
  assign advance = complete && (!line_q.valid || line_ready_i) && !flush_i;

  // where the line ends and what was predicted after it
  logic end_in_head;
  wcount_t next_used;
  logic end_redir;
  word_t end_target;
  logic end_taken;
  logic [1:0] end_loop;
  word_t line_pc;
  word_t seq_pc;

  assign end_in_head = line_len <= head_words;
  assign next_used = line_len - head_words;
  assign end_target = end_in_head ? head.target : next.target;
  assign end_taken = end_in_head ? head.taken : next.taken;
  assign end_loop = end_in_head ? head.loop : next.loop;
  assign end_redir = end_in_head ? (head.redir && (line_len == head_words)) :
      (next.redir && (next_used == next_words));
  assign line_pc = {head.blk, head_pos, 2'b00};
  assign seq_pc = line_pc + {27'd0, line_len, 2'b00};

  // LOOP predecode
  logic [LINE_MAX-1:0] is_loop;
  logic has_loop;
  logic loop_early;
  logic loop_ext;
  logic [23:0] loop_instr;
  logic [21:0] loop_prefix;
  word_t loop_count;
  word_t loop_end;
  logic fetch_err;

  always_comb begin
    fetch_err = 1'b0;
    for (int i = 0; i < LINE_MAX; i++) begin
      is_loop[i] = (wcount_t'(i) < line_len) && (window[i][30:28] == CLS_SEQ) &&
          (window[i][27:24] == SEQ_LOOP);
      if (wcount_t'(i) < line_len) fetch_err |= window_err[i];
    end
    has_loop = |is_loop;
    loop_instr = '0;
    loop_prefix = '0;
    loop_ext = 1'b0;
    loop_early = 1'b0;
    for (int i = LINE_MAX - 1; i >= 0; i--) begin
      if (is_loop[i]) begin
        loop_early = (wcount_t'(i) < head_words) ? head.early : next.early;
        loop_instr = window[i][23:0];
        loop_prefix = (i == 0) ? '0 : window[(i==0)?0 : i-1][21:0];
        loop_ext = (i != 0) && (window[(i==0)?0 : i-1][30:28] == CLS_IMMX);
      end
    end
    loop_count = loop_ext ? {loop_prefix, loop_instr[21:12]} : {22'd0, loop_instr[21:12]};
    if (loop_instr[22]) loop_count = LOOP_COUNT_MANY;
    else if (loop_count == '0) loop_count = word_t'(1);
    loop_end = line_pc + {18'd0, loop_instr[11:0], 2'b00};
  end

  // a LOOP that fetch already set up from its block is not set up again, nor one in a line
  // without an end bit, which is illegal
  logic setup;

  assign setup = advance && has_loop && !fetch_err && !loop_early && (|window_end);

  always_comb begin
    setup_o = '0;
    setup_o.valid = setup;
    setup_o.idx = loop_instr[23];
    setup_o.lc = loop_count;
    setup_o.ls = seq_pc;
    setup_o.le = loop_end;
  end

  // output line
  always_comb begin
    line_d = line_q;
    if (flush_i) begin
      line_d.valid = 1'b0;
    end else if (advance) begin
      line_d.valid = 1'b1;
      line_d.pc = line_pc;
      line_d.count = line_len;
      for (int i = 0; i < LINE_MAX; i++) begin
        line_d.instr[i] = (wcount_t'(i) < line_len) ? window[i] : '0;
      end
      line_d.fetch_err  = fetch_err;
      line_d.pred_npc   = end_redir ? end_target : seq_pc;
      line_d.pred_taken = end_redir && end_taken;
      line_d.pred_loop  = end_redir ? end_loop : 2'b00;
      line_d.btb        = window_look[2'(line_len-wcount_t'(1))];
    end else if (line_ready_i) begin
      line_d.valid = 1'b0;
    end
  end

  // buffer pointers
  logic [1:0] pops;
  logic clear;

  assign clear = flush_i;

  always_comb begin
    pops   = 2'd0;
    used_d = used_q;
    if (advance) begin
      if (end_in_head && (line_len < head_words)) begin
        used_d = used_q + word_off_t'(line_len);
      end else if (end_in_head || (next_used == next_words)) begin
        pops   = end_in_head ? 2'd1 : 2'd2;
        used_d = '0;
      end else begin
        pops   = 2'd1;
        used_d = word_off_t'(next_used);
      end
    end
    count_d = count_q + ab_cnt_t'(push_i) - ab_cnt_t'(pops);
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < AB_DEPTH; i++) begin
      if (push_i && !clear && (tail_q == ab_ptr_t'(i))) entry_q[i] <= push_blk_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      used_q  <= '0;
      line_q  <= '0;
    end else begin
      line_q <= line_d;
      if (clear) begin
        head_q  <= '0;
        tail_q  <= '0;
        count_q <= '0;
        used_q  <= '0;
      end else begin
        head_q  <= head_q + ab_ptr_t'(pops);
        tail_q  <= tail_q + ab_ptr_t'(push_i);
        count_q <= count_d;
        used_q  <= used_d;
      end
    end
  end

  assign line_o  = line_q;
  assign count_o = count_q;

  `SMG_ASSERT(NoOverflow_A, !clear |-> count_d <= ab_cnt_t'(AB_DEPTH))
  `SMG_ASSERT(NoPushOnClear_A, clear |-> !push_i)
  `SMG_ASSERT(CountInRange_A, count_q <= ab_cnt_t'(AB_DEPTH))
  `SMG_ASSERT(PopsAvailable_A, ab_cnt_t'(pops) <= count_q)
  `SMG_ASSERT(PushShape_A, push_i |-> push_blk_i.first <= push_blk_i.last)
  `SMG_ASSERT(HeadInBlock_A, have_head |-> head_pos <= head.last)
  `SMG_ASSERT(
      NextContiguous_A,
      have_next && !head.redir |-> (head.last == 2'd3) && (next.first == 2'd0) && (next.blk == head.blk + blk_addr_t'(1)))
  `SMG_ASSERT(RedirOnLineEnd_A,
              push_i && push_blk_i.redir |-> push_blk_i.words[push_blk_i.last][INSTR_LAST_BIT])
  `SMG_ASSERT_KNOWN(LineValidKnown_A, line_o.valid)
  `SMG_ASSERT(LineKnown_A, line_o.valid |-> !$isunknown(line_o))
  `SMG_ASSERT(LineCount_A,
              line_o.valid |-> (line_o.count != 3'd0) && (line_o.count <= 3'(LINE_MAX)))
  `SMG_ASSERT(LineHeld_A, line_o.valid && !line_ready_i && !flush_i |=> $stable(line_o))

endmodule
