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
    output btb_look_t   [BLK_WORDS-1:0] look_o,
    input  btb_update_t                 upd_i
);

  localparam int unsigned ENTRY_W = $bits(btb_entry_t);

  typedef logic [BTB_IDX_W-1:0] set_idx_t;
  typedef logic [BTB_WAYS-1:0] way_vec_t;
  typedef logic [$clog2(BTB_WAYS)-1:0] way_idx_t;

  way_vec_t valid_q[BTB_SETS];
  way_vec_t rd_valid_q;
  way_idx_t victim_q;

  // update from E1
  set_idx_t upd_set;
  logic [BTB_TAG_W-1:0] upd_tag;
  word_off_t upd_off;
  logic alloc;
  logic upd_write;
  way_idx_t upd_way;
  btb_entry_t wr_data;
  btb_entry_t wr_mask;

  assign upd_set = upd_i.pc[BTB_IDX_W+3:4];
  assign upd_tag = upd_i.pc[XLEN-1:BTB_IDX_W+4];
  assign upd_off = upd_i.pc[3:2];

  // An entry is allocated only by a mispredicted line, so the write lands on the edge of its
  // redirect. Every younger lookup is flushed, and the refetch reads the set after the write.
  assign alloc = upd_i.valid && upd_i.taken && !upd_i.look.hit && upd_i.mispred;
  assign upd_write = alloc || (upd_i.valid && upd_i.look.hit);
  assign upd_way = (upd_i.look.hit || upd_i.look.free) ? way_idx_t'(upd_i.look.way) : victim_q;

  // a hit writes its counter, and its target and kind when taken
  always_comb begin
    wr_data = '0;
    wr_data.tag = upd_tag;
    wr_data.off = upd_off;
    wr_data.target = upd_i.target[XLEN-1:2];
    wr_data.call = upd_i.is_call;
    wr_data.ret = upd_i.is_ret;
    if (alloc) wr_data.ctr = 2'b10;
    else if (upd_i.taken) wr_data.ctr = (upd_i.look.ctr == 2'b11) ? 2'b11 : upd_i.look.ctr + 2'd1;
    else wr_data.ctr = (upd_i.look.ctr == 2'b00) ? 2'b00 : upd_i.look.ctr - 2'd1;

    wr_mask = '0;
    wr_mask.ctr = '1;
    if (upd_i.taken) begin
      wr_mask.target = '1;
      wr_mask.call   = 1'b1;
      wr_mask.ret    = 1'b1;
    end
    if (alloc) wr_mask = '1;
  end

  // one macro per way, read in F1
  btb_entry_t [BTB_WAYS-1:0] rd_entry;

  for (genvar w = 0; w < BTB_WAYS; w++) begin : g_way
    smg_ram_2p #(
        .DEPTH(BTB_SETS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_idx_i),
        .rd_data_o(rd_entry[w]),
        .wr_en_i  (upd_write && (upd_way == way_idx_t'(w))),
        .wr_addr_i(upd_set),
        .wr_mask_i(wr_mask),
        .wr_data_i(wr_data)
    );
  end

  // The valid bits are read beside the macros and cleared in a cycle without a read, so an
  // output that the macros do not drive never matches.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rd_valid_q <= '0;
    else rd_valid_q <= rd_en_i ? valid_q[rd_idx_i] : '0;
  end

  // compare in F2, the earliest taken end in the block wins
  way_vec_t tag_match;
  way_vec_t match;

  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      tag_match[w] = rd_valid_q[w] && (rd_entry[w].tag == cmp_tag_i);
      match[w] = tag_match[w] && (rd_entry[w].off >= cmp_first_i) && rd_entry[w].ctr[1] &&
          cmp_last_i[rd_entry[w].off];
    end
  end

  always_comb begin
    pred_o = '0;
    for (int o = BLK_WORDS - 1; o >= 0; o--) begin
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (match[w] && (rd_entry[w].off == word_off_t'(o))) begin
          pred_o.hit = 1'b1;
          pred_o.off = rd_entry[w].off;
          pred_o.target = {rd_entry[w].target, 2'b00};
          pred_o.call = rd_entry[w].call;
          pred_o.ret = rd_entry[w].ret;
        end
      end
    end
  end

  // lookup of every word for its update, whatever the counter says
  logic [BLK_WORDS-1:0][BTB_WAYS-1:0] word_match;

  always_comb begin
    for (int o = 0; o < BLK_WORDS; o++) begin
      look_o[o] = '0;
      look_o[o].free = !(&rd_valid_q);
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (!rd_valid_q[w]) look_o[o].way = 2'(w);
      end
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        word_match[o][w] = tag_match[w] && (rd_entry[w].off == word_off_t'(o));
        if (word_match[o][w]) begin
          look_o[o].hit = 1'b1;
          look_o[o].way = 2'(w);
          look_o[o].ctr = rd_entry[w].ctr;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < BTB_SETS; s++) valid_q[s] <= '0;
      victim_q <= '0;
    end else if (alloc) begin
      valid_q[upd_set][upd_way] <= 1'b1;
      victim_q <= victim_q + way_idx_t'(1);
    end
  end

  `SMG_ASSERT_STATIC(LookWayWidth_A, $bits(upd_i.look.way) == $clog2(BTB_WAYS))
  `SMG_ASSERT_KNOWN(UpdValidKnown_A, upd_i.valid)
  `SMG_ASSERT(UpdKnown_A, upd_i.valid |-> !$isunknown({upd_i.pc, upd_i.taken, upd_i.mispred,
                                                       upd_i.look}))
  `SMG_ASSERT(PredTaken_A, pred_o.hit |-> cmp_last_i[pred_o.off] && (pred_o.off >= cmp_first_i))
  for (genvar o = 0; o < BLK_WORDS; o++) begin : g_word_check
    `SMG_ASSERT_ONEHOT0(OneWayPerWord_A, word_match[o])
  end

  // the free way carried from F2 is still free, because only an allocation fills one
  `SMG_ASSERT(AllocFree_A, alloc && upd_i.look.free |-> !valid_q[upd_set][upd_way])
  `SMG_ASSERT(AllocFull_A, alloc && !upd_i.look.free |-> &valid_q[upd_set])

`ifndef SYNTHESIS
  // tags and offsets as allocated, kept for the checks below only
  logic [BTB_TAG_W+1:0] written_q[BTB_SETS][BTB_WAYS];
  way_vec_t upd_held;

  always_ff @(posedge clk_i) begin
    if (alloc) written_q[upd_set][upd_way] <= {upd_tag, upd_off};
  end

  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      upd_held[w] = valid_q[upd_set][w] && (written_q[upd_set][w] == {upd_tag, upd_off});
    end
  end

  // the lookup a line carries still describes the set when the line reaches E1
  `SMG_ASSERT(AllocNoDuplicate_A, alloc |-> upd_held == '0)
  `SMG_ASSERT(HitWayHolds_A,
              upd_i.valid && upd_i.look.hit |-> upd_held == (way_vec_t'(1) << upd_way))
  `SMG_ASSERT(MissHasNoEntry_A, upd_i.valid && !upd_i.look.hit |-> upd_held == '0)
`endif

endmodule
