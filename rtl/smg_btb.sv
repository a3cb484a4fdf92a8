`include "smg_assert.svh"

module smg_btb
  import smg_pkg::*;
  import smg_fetch_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        rd_en_i,
    input  logic        [BTB_IDX_W-1:0] rd_idx_i,
    input  logic        [BTB_TAG_W-1:0] cmp_tag_i,
    input  word_off_t                   cmp_first_i,
    input  logic        [BLK_WORDS-1:0] cmp_last_i,
    output btb_pred_t                   pred_o,
    input  btb_update_t                 upd_i
);

  typedef logic [BTB_IDX_W-1:0] set_idx_t;
  typedef logic [BTB_WAYS-1:0] way_vec_t;
  typedef logic [$clog2(BTB_WAYS)-1:0] way_idx_t;

  way_vec_t valid_q[BTB_SETS];
  btb_entry_t [BTB_WAYS-1:0] read_q;
  way_idx_t victim_q;

  // read in F1
  set_idx_t rd_set;
  assign rd_set = rd_idx_i;

  // one entry array per way, each under the size that synthesis maps to flip-flops
  set_idx_t upd_set;
  logic entry_we;
  way_idx_t upd_way;
  btb_entry_t upd_new;
  btb_entry_t [BTB_WAYS-1:0] rd_entry;
  btb_entry_t [BTB_WAYS-1:0] upd_entry;

  for (genvar w = 0; w < BTB_WAYS; w++) begin : g_way
    btb_entry_t entry_q[BTB_SETS];

    assign rd_entry[w]  = entry_q[rd_set];
    assign upd_entry[w] = entry_q[upd_set];

    // entries are data and need no reset, the valid bits do
    always_ff @(posedge clk_i) begin
      if (entry_we && upd_way == way_idx_t'(w)) entry_q[upd_set] <= upd_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else if (rd_en_i) begin
      for (int w = 0; w < BTB_WAYS; w++) begin
        read_q[w] <= rd_entry[w];
        read_q[w].valid <= valid_q[rd_set][w];
      end
    end
  end

  // compare in F2, the earliest taken end in the block wins
  logic [BTB_TAG_W-1:0] cmp_tag;
  way_vec_t match;
  assign cmp_tag = cmp_tag_i;

  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      match[w] = read_q[w].valid && (read_q[w].tag == cmp_tag) &&
          (read_q[w].off >= cmp_first_i) && read_q[w].ctr[1] && cmp_last_i[read_q[w].off];
    end
  end

  always_comb begin
    pred_o = '0;
    for (int o = BLK_WORDS - 1; o >= 0; o--) begin
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (match[w] && (read_q[w].off == word_off_t'(o))) begin
          pred_o.hit = 1'b1;
          pred_o.off = read_q[w].off;
          pred_o.target = {read_q[w].target, 2'b00};
          pred_o.call = read_q[w].call;
          pred_o.ret = read_q[w].ret;
        end
      end
    end
  end

  // update from E1
  logic [BTB_TAG_W-1:0] upd_tag;
  word_off_t upd_off;
  way_vec_t upd_match;
  way_vec_t upd_free;
  logic upd_hit;
  logic alloc;

  assign upd_set = upd_i.pc[BTB_IDX_W+3:4];
  assign upd_tag = upd_i.pc[XLEN-1:BTB_IDX_W+4];
  assign upd_off = upd_i.pc[3:2];

  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      upd_match[w] = valid_q[upd_set][w] && (upd_entry[w].tag == upd_tag) &&
          (upd_entry[w].off == upd_off);
      upd_free[w] = !valid_q[upd_set][w];
    end
  end

  assign upd_hit = |upd_match;
  assign alloc   = upd_i.valid && upd_i.taken && !upd_hit;

  always_comb begin
    upd_way = victim_q;
    if (upd_hit) begin
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (upd_match[w]) upd_way = way_idx_t'(w);
      end
    end else if (|upd_free) begin
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (upd_free[w]) upd_way = way_idx_t'(w);
      end
    end
  end

  btb_entry_t upd_old;
  assign upd_old = upd_entry[upd_way];

  always_comb begin
    upd_new = upd_old;
    if (alloc) begin
      upd_new.tag = upd_tag;
      upd_new.off = upd_off;
      upd_new.ctr = 2'b10;
    end else if (upd_i.taken) begin
      upd_new.ctr = (upd_old.ctr == 2'b11) ? 2'b11 : upd_old.ctr + 2'd1;
    end else begin
      upd_new.ctr = (upd_old.ctr == 2'b00) ? 2'b00 : upd_old.ctr - 2'd1;
    end
    if (upd_i.taken) begin
      upd_new.target = upd_i.target[XLEN-1:2];
      upd_new.call = upd_i.is_call;
      upd_new.ret = upd_i.is_ret;
    end
    upd_new.valid = 1'b1;
  end

  assign entry_we = upd_i.valid && (upd_hit || alloc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < BTB_SETS; s++) valid_q[s] <= '0;
      victim_q <= '0;
    end else if (alloc) begin
      valid_q[upd_set][upd_way] <= 1'b1;
      victim_q <= victim_q + way_idx_t'(1);
    end
  end

  `SMG_ASSERT_KNOWN(UpdValidKnown_A, upd_i.valid)
  `SMG_ASSERT(UpdPcKnown_A, upd_i.valid |-> !$isunknown(upd_i.pc) && !$isunknown(upd_i.taken))
  `SMG_ASSERT_ONEHOT0(UpdOneMatch_A, upd_match & {BTB_WAYS{upd_i.valid}})
  `SMG_ASSERT(PredTaken_A, pred_o.hit |-> cmp_last_i[pred_o.off] && (pred_o.off >= cmp_first_i))

endmodule
