`include "smg_assert.svh"

module smg_icache
  import smg_pkg::*;
#(
    parameter int unsigned SETS = 128
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       req_i,
    input  word_t                      addr_i,
    output logic                       gnt_o,
    output logic                       rvalid_o,
    output logic         [FETCH_W-1:0] rdata_o,
    output logic                       err_o,
    input  logic                       flush_i,
    input  logic                       inv_i,
    output refill_req_t                refill_req_o,
    input  logic                       refill_gnt_i,
    input  refill_beat_t               refill_beat_i
);

  localparam int unsigned WAYS = 4;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ROW_AW = SET_W + 1;
  localparam int unsigned TAG_W = XLEN - SET_W - OFFSET_W;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WAYS-1:0] way_vec_t;
  typedef logic [$clog2(WAYS)-1:0] way_t;

  // Pseudo-LRU tree of a set. Bit 0 points at the less recently used pair of ways, and bits 1
  // and 2 at the less recently used way of pair 0-1 and of pair 2-3.
  typedef logic [2:0] plru_t;

  function automatic way_t plru_victim(plru_t tree);
    return tree[0] ? {1'b1, tree[2]} : {1'b0, tree[1]};
  endfunction

  // valid bits and replacement state in flip-flops
  way_vec_t valid_q[SETS];
  plru_t plru_q[SETS];

  // lookup pipeline
  logic lookup;
  word_t lookup_addr;
  logic look_valid_q;
  word_t look_addr_q;
  tag_t [WAYS-1:0] way_tag;
  way_vec_t look_valid_way_q;

  // refill
  logic refill_active_q;
  logic refill_drop_q;
  logic refill_req_q;
  word_t refill_addr_q;
  way_t refill_way_q;
  logic [1:0] rows_done_q;
  logic [1:0] rows_err_q;
  logic refill_err_q;

  // request waiting for a refill beat or for the refill to finish
  logic wait_beat_q;
  logic wait_replay_q;
  word_t wait_addr_q;

  // a beat writes its row while no lookup reads, so requests wait in a beat cycle
  logic beat;
  logic replay;

  assign beat = refill_beat_i.valid && refill_active_q;
  assign replay = wait_replay_q && !refill_active_q && !flush_i;
  assign gnt_o = !wait_beat_q && !wait_replay_q && !beat;
  assign lookup = (req_i && gnt_o) || replay;
  // a waiting request holds back the grant, so the wait flag alone can pick the address, which
  // keeps the flush off the tag read
  assign lookup_addr = wait_replay_q ? wait_addr_q : addr_i;

  // data RAMs, one per way, one row per half line
  logic [WAYS-1:0] ram_req;
  logic [WAYS-1:0] ram_we;
  logic [ROW_AW-1:0] ram_addr;
  logic [WAYS-1:0][ROW_W-1:0] ram_rdata;
  logic beat_row;

  assign beat_row = refill_addr_q[5] ^ rows_done_q[0];

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      ram_we[w]  = beat && (refill_way_q == way_t'(w));
      ram_req[w] = lookup || ram_we[w];
    end
    ram_addr = beat ? {refill_addr_q[OFFSET_W+:SET_W], beat_row} : {lookup_addr[OFFSET_W+:SET_W], lookup_addr[5]};
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    smg_ram_sp #(
        .DEPTH (SETS * 2),
        .WIDTH (ROW_W),
        .WORD_W(ROW_W)
    ) u_data (
        .clk_i  (clk_i),
        .en_i   (ram_req[w]),
        .we_i   (ram_we[w]),
        .addr_i (ram_addr),
        .wmask_i(1'b1),
        .wdata_i(refill_beat_i.data),
        .rdata_o(ram_rdata[w])
    );
  end

  // The lookup registers load in every cycle and look_valid_q qualifies them, which keeps the
  // grant, and through it the fetch request, off their enables. A lookup in the cycle of an
  // invalidate already sees every way invalid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
      look_addr_q <= '0;
      look_valid_way_q <= '0;
    end else begin
      look_valid_q <= lookup;
      look_addr_q <= lookup_addr;
      look_valid_way_q <= inv_i ? '0 : valid_q[lookup_addr[OFFSET_W+:SET_W]];
    end
  end

  // compare
  tag_t look_tag;
  set_t look_set;
  logic look_row;
  way_vec_t hit_way;
  logic hit;
  logic on_refill;
  logic row_ready;
  logic row_err;
  logic [ROW_W-1:0] hit_row;

  assign look_tag = look_addr_q[XLEN-1-:TAG_W];
  assign look_set = look_addr_q[OFFSET_W+:SET_W];
  assign look_row = look_addr_q[5];
  assign on_refill = refill_active_q && !refill_drop_q && !inv_i &&
      (refill_addr_q[XLEN-1:OFFSET_W] == look_addr_q[XLEN-1:OFFSET_W]);
  assign row_ready = (look_row == refill_addr_q[5]) ? rows_done_q[0] : rows_done_q[1];
  assign row_err = (look_row == refill_addr_q[5]) ? rows_err_q[0] : rows_err_q[1];

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      hit_way[w] = look_valid_way_q[w] && !inv_i && (way_tag[w] == look_tag);
    end
    hit = |hit_way || (on_refill && row_ready);
    hit_row = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (hit_way[w] || (on_refill && row_ready && refill_way_q == way_t'(w))) begin
        hit_row = ram_rdata[w];
      end
    end
  end

  logic look_live;
  logic start_refill;
  way_t alloc_way;
  logic forward;
  logic [ROW_W-1:0] forward_row;

  assign look_live = look_valid_q && !flush_i;
  assign start_refill = look_live && !hit && !on_refill && !refill_active_q;

  // the beat a waiting request needs is passed on as it arrives, critical beat first. Data are
  // answered in a flush cycle too, where fetch drops them, to keep the flush off this path.
  logic wait_row;
  logic beat_is_wait_row;

  assign wait_row = (look_valid_q && on_refill && !row_ready) ? look_row : wait_addr_q[5];
  assign beat_is_wait_row = beat && (beat_row == wait_row);
  assign forward = beat_is_wait_row && !inv_i &&
      (wait_beat_q || (look_valid_q && on_refill && !row_ready));
  assign forward_row = refill_beat_i.data;

  logic forward_addr4;
  assign forward_addr4 = wait_beat_q ? wait_addr_q[4] : look_addr_q[4];

  always_comb begin
    rvalid_o = 1'b0;
    rdata_o  = '0;
    err_o    = 1'b0;
    if (forward) begin
      rvalid_o = 1'b1;
      rdata_o  = forward_addr4 ? forward_row[ROW_W-1:FETCH_W] : forward_row[FETCH_W-1:0];
      err_o    = refill_beat_i.err;
    end else if (look_valid_q && hit) begin
      rvalid_o = 1'b1;
      rdata_o  = look_addr_q[4] ? hit_row[ROW_W-1:FETCH_W] : hit_row[FETCH_W-1:0];
      err_o    = !(|hit_way) && row_err;
    end
  end

  // Waiting requests. A request that waits for a beat of a refill that an invalidate drops
  // waits for that refill to end instead and then looks up again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_beat_q   <= 1'b0;
      wait_replay_q <= 1'b0;
      wait_addr_q   <= '0;
    end else begin
      if (flush_i || forward) wait_beat_q <= 1'b0;
      if (flush_i || replay) wait_replay_q <= 1'b0;
      if (inv_i && wait_beat_q && !flush_i) begin
        wait_beat_q   <= 1'b0;
        wait_replay_q <= 1'b1;
      end
      if (look_live && !hit && !forward) begin
        wait_addr_q <= look_addr_q;
        if (start_refill || on_refill) wait_beat_q <= 1'b1;
        else wait_replay_q <= 1'b1;
      end
    end
  end

  // Refill of one line in two beats, critical beat first. A line with an error stays invalid.
  // A refill in flight at an invalidate may hold old code, so it runs to its end and its line
  // is left invalid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_active_q <= 1'b0;
      refill_drop_q <= 1'b0;
      refill_req_q <= 1'b0;
      refill_addr_q <= '0;
      refill_way_q <= '0;
      rows_done_q <= '0;
      rows_err_q <= '0;
      refill_err_q <= 1'b0;
    end else begin
      if (refill_req_q && refill_gnt_i) refill_req_q <= 1'b0;
      if (inv_i && refill_active_q) refill_drop_q <= 1'b1;
      if (start_refill) begin
        refill_active_q <= 1'b1;
        refill_drop_q <= 1'b0;
        refill_req_q <= 1'b1;
        refill_addr_q <= {look_addr_q[XLEN-1:5], 5'd0};
        refill_way_q <= alloc_way;
        rows_done_q <= '0;
        rows_err_q <= '0;
        refill_err_q <= 1'b0;
      end else if (beat) begin
        rows_done_q  <= {rows_done_q[0], 1'b1};
        rows_err_q   <= {rows_err_q[0], refill_beat_i.err};
        refill_err_q <= refill_err_q || refill_beat_i.err;
        if (refill_beat_i.last) refill_active_q <= 1'b0;
      end
    end
  end

  // victim: the lowest invalid way, else the pseudo-LRU way of the set
  always_comb begin
    alloc_way = plru_victim(plru_q[look_set]);
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!look_valid_way_q[w]) alloc_way = way_t'(w);
    end
  end

  // a hit or an allocation makes its way the most recently used of the set
  logic touch;
  way_t touch_way;

  always_comb begin
    touch = start_refill;
    touch_way = alloc_way;
    for (int w = 0; w < WAYS; w++) begin
      if (look_valid_q && hit_way[w]) begin
        touch = 1'b1;
        touch_way = way_t'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SETS; s++) plru_q[s] <= '0;
    end else if (touch) begin
      plru_q[look_set][0] <= !touch_way[1];
      if (touch_way[1]) plru_q[look_set][2] <= !touch_way[0];
      else plru_q[look_set][1] <= !touch_way[0];
    end
  end

  // Tag RAM, one row per set with the tags of all ways. The row is read in the lookup cycle
  // beside the data ways and its output stands in for the lookup register, so it is defined
  // exactly when look_valid_q is set. A refill writes its way's tag through the mask as it
  // starts, and a lookup of the same set in that cycle sees the old row.
  logic [WAYS*TAG_W-1:0] tag_wr_mask;
  logic [WAYS*TAG_W-1:0] tag_wr_data;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      tag_wr_mask[w*TAG_W+:TAG_W] = {TAG_W{alloc_way == way_t'(w)}};
      tag_wr_data[w*TAG_W+:TAG_W] = look_tag;
    end
  end

  smg_ram_2p #(
      .DEPTH(SETS),
      .WIDTH(WAYS * TAG_W)
  ) u_tag (
      .clk_i    (clk_i),
      .rd_en_i  (lookup),
      .rd_addr_i(lookup_addr[OFFSET_W+:SET_W]),
      .rd_data_o(way_tag),
      .wr_en_i  (start_refill),
      .wr_addr_i(look_set),
      .wr_mask_i(tag_wr_mask),
      .wr_data_i(tag_wr_data)
  );

  // the victim is invalid while it fills and valid once both beats are in
  logic refill_done;
  assign refill_done = beat && refill_beat_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SETS; s++) valid_q[s] <= '0;
    end else if (inv_i) begin
      for (int s = 0; s < SETS; s++) valid_q[s] <= '0;
    end else begin
      if (start_refill) valid_q[look_set][alloc_way] <= 1'b0;
      if (refill_done) begin
        valid_q[refill_addr_q[OFFSET_W+:SET_W]][refill_way_q] <=
            !(refill_drop_q || refill_err_q || refill_beat_i.err);
      end
    end
  end

  assign refill_req_o.valid = refill_req_q;
  assign refill_req_o.addr  = refill_addr_q;

  `SMG_ASSERT_STATIC(SetsShape_A, SETS >= 16 && SETS <= 128 && (SETS & (SETS - 1)) == 0)
  `SMG_ASSERT_STATIC(AddressSplit_A, TAG_W + SET_W + OFFSET_W == XLEN && 2 ** ROW_AW == 2 * SETS)
  `SMG_ASSERT(Decode_A,
              look_valid_q |-> {look_tag, look_set, look_addr_q[OFFSET_W-1:0]} == look_addr_q)
  `SMG_ASSERT(OneHit_A, look_valid_q |-> $onehot0(hit_way))
  `SMG_ASSERT(TagKnown_A, look_valid_q |-> !$isunknown(hit_way))
  `SMG_ASSERT_KNOWN(TagWriteKnown_A, start_refill)
  `SMG_ASSERT(BeatExpected_A, refill_beat_i.valid |-> refill_active_q && !refill_req_q)
  `SMG_ASSERT(RefillHeld_A, refill_req_q && !refill_gnt_i |=> refill_req_q)
  `SMG_ASSERT(OneRefill_A, start_refill |-> !refill_active_q)
  `SMG_ASSERT(OneWait_A, !(wait_beat_q && wait_replay_q))
  `SMG_ASSERT(NoLookupInBeat_A, beat |-> !(req_i && gnt_o))
  `SMG_ASSERT(DroppedNotAnswered_A, refill_drop_q |-> !forward && !on_refill)
  `SMG_ASSERT(DataKnown_A, rvalid_o |-> !$isunknown(rdata_o))
  `SMG_ASSERT(AddrKnown_A, req_i |-> !$isunknown(addr_i))
  `SMG_ASSERT_KNOWN(InvKnown_A, inv_i)

endmodule
