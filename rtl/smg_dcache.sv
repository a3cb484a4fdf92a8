`include "smg_assert.svh"

module smg_dcache
  import smg_pkg::*;
  import smg_mem_pkg::*;
#(
    parameter int unsigned SETS = 256
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // lookups of the two ports, from E1 or from a line waiting in E2
    input  logic      [1:0] look_req_i,
    input  word_t     [1:0] look_addr_i,
    output logic      [1:0] look_gnt_o,
    // pipeline motion, and the ports of the line in E3 that hold a cached access
    input  logic            e3_first_i,
    input  logic            e4_load_i,
    input  logic      [1:0] e3_cached_i,
    // the row of the line in E3 and what the line in E4 found
    output row_data_t [1:0] e3_row_o,
    output dc_look_t  [1:0] e4_look_o,
    // second read of one set for the line in E4 or for debug, each lane with its own tag
    input  logic            reread_i,
    input  word_t     [1:0] reread_addr_i,
    input  logic      [1:0] reread_ports_i,
    output logic            reread_valid_o,
    output dc_look_t  [1:0] reread_look_o,
    output row_data_t [1:0] reread_row_o,
    // refill beat, and the ports of the line in E4 on other cache lines than the beat's
    input  logic            fill_i,
    input  word_t           fill_addr_i,
    input  row_data_t       fill_data_i,
    input  logic      [1:0] fill_other_i,
    // write response of a store or debug write that found its line
    input  logic            update_i,
    input  logic            update_ok_i,
    input  word_t           update_addr_i,
    input  logic            update_way_i,
    input  wmask_t          update_mask_i,
    input  row_data_t       update_data_i,
    // hits of a committing line
    input  logic      [1:0] touch_i,
    input  word_t     [1:0] touch_addr_i,
    input  logic      [1:0] touch_way_i,
    input  logic            inv_i
);

  localparam int unsigned WAYS = DCACHE_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = XLEN - SET_W - DC_LINE_W;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;

  // each takes its own field of the address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(word_t addr);
    return addr[DC_LINE_W+:SET_W];
  endfunction

  function automatic tag_t tag_of(word_t addr);
    return addr[XLEN-1-:TAG_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [WAYS-1:0] valid_q[SETS];
  logic lru_q[SETS];

  // One set a cycle; port 1 shares port 0's set or waits. A stale lookup in E3 reads its set
  // again in its first cycle in E4, so no lookup is granted while one is there, and the younger
  // line asks again from E2.
  set_t [1:0] req_set;
  logic [1:0] e3_stale;
  logic keep_free;

  assign keep_free = |(e3_cached_i & e3_stale);

  always_comb begin
    for (int p = 0; p < 2; p++) req_set[p] = set_of(look_addr_i[p]);
    look_gnt_o[0] = look_req_i[0] && !keep_free;
    look_gnt_o[1] = look_req_i[1] && !keep_free && (!look_req_i[0] || req_set[0] == req_set[1]);
  end

  // granted lookup, which drives the RAMs in the next cycle
  logic look_rd_q;
  logic [1:0] look_port_q;
  set_t look_set_q;
  tag_t [1:0] look_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_rd_q   <= 1'b0;
      look_port_q <= '0;
    end else begin
      look_rd_q   <= |look_gnt_o;
      look_port_q <= look_gnt_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|look_gnt_o) begin
      look_set_q <= look_gnt_o[0] ? req_set[0] : req_set[1];
      for (int p = 0; p < 2; p++) look_tag_q[p] <= tag_of(look_addr_i[p]);
    end
  end

  // E4 and debug reads only where no granted lookup drives the RAMs
  logic reread;
  set_t reread_set;

  assign reread = reread_i && !look_rd_q;
  assign reread_set = set_of(reread_addr_i[0]);

  // writes of a fill or an update
  logic fill_way;
  logic [WAYS-1:0] fill_valid;
  set_t fill_set, update_set;
  logic update_write;

  assign fill_set = set_of(fill_addr_i);
  assign update_set = set_of(update_addr_i);
  assign update_write = update_i && update_ok_i;
  assign fill_valid = valid_q[fill_set];

  // Victim: way 0 if invalid, else way 1 if invalid, else the LRU way. It is registered from the
  // fill address, which the refill holds from its request on, so the set's bits do not sit in
  // front of the RAM enables. Nothing writes the set while a refill waits.
  logic fill_way_q;

  always_ff @(posedge clk_i) begin
    if (!fill_valid[0]) fill_way_q <= 1'b0;
    else if (!fill_valid[1]) fill_way_q <= 1'b1;
    else fill_way_q <= lru_q[fill_set];
  end

  assign fill_way = fill_way_q;

  // data RAMs, one per way, both read by every lookup
  logic ram_read;
  set_t read_set, ram_set;
  logic [WAYS-1:0] ram_en, ram_we;
  wmask_t ram_mask;
  row_data_t ram_wdata;
  row_data_t [WAYS-1:0] ram_rdata;

  assign ram_read = look_rd_q || reread;
  assign read_set = look_rd_q ? look_set_q : reread_set;

  // The write selects come from registers, and the read's own flip-flops and the tag RAM take
  // read_set, so the set's valid bits are chosen without them.
  always_comb begin
    ram_set   = read_set;
    ram_mask  = '1;
    ram_wdata = fill_data_i;
    if (fill_i) begin
      ram_set = fill_set;
    end else if (update_write) begin
      ram_set   = update_set;
      ram_mask  = update_mask_i;
      ram_wdata = update_data_i;
    end
    for (int w = 0; w < WAYS; w++) begin
      ram_we[w] = (fill_i && fill_way == 1'(w)) || (update_write && update_way_i == 1'(w));
      ram_en[w] = ram_read || ram_we[w];
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    smg_ram_sp #(
        .DEPTH (SETS),
        .WIDTH (ROW_W),
        .WORD_W(XLEN)
    ) u_data (
        .clk_i  (clk_i),
        .en_i   (ram_en[w]),
        .we_i   (ram_we[w]),
        .addr_i (ram_set),
        .wmask_i(ram_mask),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[w])
    );
  end

  // tags of both ways in one row, a fill writing its way through the mask
  tag_t [WAYS-1:0] ram_tag;
  logic [WAYS*TAG_W-1:0] tag_mask;

  always_comb begin
    for (int w = 0; w < WAYS; w++) tag_mask[w*TAG_W+:TAG_W] = {TAG_W{fill_way == 1'(w)}};
  end

  smg_ram_2p #(
      .DEPTH      (SETS),
      .WIDTH      (WAYS * TAG_W),
      .MACRO_DEPTH(128)
  ) u_tag (
      .clk_i    (clk_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(read_set),
      .rd_data_o(ram_tag),
      .wr_en_i  (fill_i),
      .wr_addr_i(fill_set),
      .wr_mask_i(tag_mask),
      .wr_data_i({WAYS{tag_of(fill_addr_i)}})
  );

  // what the read needs in the cycle its data return
  logic [1:0] rd_port_q;
  logic rd_again_q;
  logic [1:0] rd_again_ports_q;
  set_t rd_set_q;
  tag_t [1:0] rd_tag_q;
  logic [WAYS-1:0] rd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_port_q        <= '0;
      rd_again_q       <= 1'b0;
      rd_again_ports_q <= '0;
    end else begin
      rd_port_q        <= look_rd_q ? look_port_q : '0;
      rd_again_q       <= reread;
      rd_again_ports_q <= reread ? reread_ports_i : '0;
    end
  end

  // A lookup in the cycle of an invalidation already sees every way invalid.
  always_ff @(posedge clk_i) begin
    if (ram_read) begin
      rd_set_q   <= read_set;
      rd_valid_q <= inv_i ? '0 : valid_q[read_set];
      if (look_rd_q) rd_tag_q <= look_tag_q;
      else for (int p = 0; p < 2; p++) rd_tag_q[p] <= tag_of(reread_addr_i[p]);
    end
  end

  // compare and way select, kept to one equality and one 2:1 select per bit because the rows
  // join the E3 load path after the data memory's decoders
  logic [1:0][WAYS-1:0] way_hit;
  dc_look_t [1:0] live;
  row_data_t [1:0] live_row;

  for (genvar p = 0; p < 2; p++) begin : g_compare
    for (genvar w = 0; w < WAYS; w++) begin : g_tag
      assign way_hit[p][w] = rd_valid_q[w] && ram_tag[w] == rd_tag_q[p];
    end
    assign live[p].hit   = |way_hit[p];
    assign live[p].way   = way_hit[p][1];
    assign live[p].stale = 1'b0;
    assign live_row[p]   = way_hit[p][1] ? ram_rdata[1] : ram_rdata[0];
  end

  // Lookup records: one held for a line still in E2, one for the line in E3 and one for the
  // line in E4. A fill marks every record of its set stale. The line in E4 made the fill, though,
  // so its record of another cache line still stands if it missed or hit the other way.
  dc_look_t [1:0] held_q, e3_look, e3_look_q, e4_look_q;
  set_t [1:0] held_set_q, e3_set, e3_set_q, e4_set_q;
  row_data_t [1:0] held_row_q;

  for (genvar p = 0; p < 2; p++) begin : g_record
    logic live_now, stands;
    assign live_now = rd_port_q[p];
    assign stands = fill_other_i[p] && !(e4_look_q[p].hit && e4_look_q[p].way == fill_way);

    assign e3_look[p] = !e3_first_i ? e3_look_q[p] : live_now ? live[p] : held_q[p];
    assign e3_set[p] = !e3_first_i ? e3_set_q[p] : live_now ? rd_set_q : held_set_q[p];
    assign e3_stale[p] = e3_look[p].stale;
    assign e3_row_o[p] = live_now ? live_row[p] : held_row_q[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[p]    <= '0;
        e3_look_q[p] <= '0;
        e4_look_q[p] <= '0;
      end else begin
        held_q[p] <= live_now ? live[p] : held_q[p];
        e3_look_q[p] <= e3_look[p];
        if (e4_load_i) e4_look_q[p] <= e3_look[p];
        if (fill_i) begin
          if (held_set_q[p] == fill_set) held_q[p].stale <= 1'b1;
          if (e3_set[p] == fill_set) e3_look_q[p].stale <= 1'b1;
          if (e4_set_q[p] == fill_set && !stands) e4_look_q[p].stale <= 1'b1;
        end
        if (rd_again_ports_q[p]) e4_look_q[p] <= live[p];
      end
    end

    always_ff @(posedge clk_i) begin
      if (live_now) begin
        held_set_q[p] <= rd_set_q;
        held_row_q[p] <= live_row[p];
      end
      e3_set_q[p] <= e3_set[p];
      if (e4_load_i) e4_set_q[p] <= e3_set[p];
    end
  end

  assign e4_look_o = e4_look_q;
  assign reread_valid_o = rd_again_q;
  assign reread_look_o = live;
  assign reread_row_o = live_row;

  // valid and LRU bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SETS; s++) begin
        valid_q[s] <= '0;
        lru_q[s]   <= 1'b0;
      end
    end else begin
      if (fill_i) begin
        valid_q[fill_set][fill_way] <= 1'b1;
        lru_q[fill_set] <= !fill_way;
      end
      if (update_i && update_ok_i) lru_q[update_set] <= !update_way_i;
      if (update_i && !update_ok_i) valid_q[update_set][update_way_i] <= 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (touch_i[p]) lru_q[set_of(touch_addr_i[p])] <= !touch_way_i[p];
      end
      if (inv_i) begin
        for (int s = 0; s < SETS; s++) valid_q[s] <= '0;
      end
    end
  end

  // checks

`ifndef SYNTHESIS
  // The tags of a set sit in RAM, so a copy written beside them lets a fill be checked against
  // the other way. Valid bits are set only by fills, so checking each fill covers every set.
  tag_t shadow_tag_q[SETS][WAYS];

  always_ff @(posedge clk_i) begin
    if (fill_i) shadow_tag_q[fill_set][fill_way] <= tag_of(fill_addr_i);
  end

  `SMG_ASSERT(NoTagTwice_A,
              fill_i |-> !(fill_valid[!fill_way] && shadow_tag_q[fill_set][!fill_way] == tag_of(
              fill_addr_i)))
`endif

  `SMG_ASSERT_STATIC(SetsShape_A, SETS >= 2 && (SETS & (SETS - 1)) == 0)
  `SMG_ASSERT_STATIC(TwoWays_A, WAYS == 2)
  `SMG_ASSERT(FillAlone_A, fill_i |-> !ram_read && !update_i && !inv_i && !e4_load_i)
  `SMG_ASSERT(UpdateAlone_A, update_i |-> !ram_read && !inv_i)
  `SMG_ASSERT(NoFillBeforeData_A, fill_i |-> rd_port_q == '0 && !rd_again_q)
  `SMG_ASSERT(FillAddrHeld_A, fill_i |-> fill_addr_i == $past(fill_addr_i) && !$past
                              (fill_i || update_i || inv_i) && $past(touch_i) == '0)
  `SMG_ASSERT(OneSetPerRead_A, look_gnt_o[0] && look_gnt_o[1] |-> req_set[0] == req_set[1])
  `SMG_ASSERT(RereadOneSet_A, reread_i && reread_ports_i[1] |-> reread_set == set_of(
                              reread_addr_i[1]))
  `SMG_ASSERT(LiveKnown_A, rd_port_q != '0 || rd_again_q |-> !$isunknown(way_hit))
  `SMG_ASSERT_KNOWN(ControlKnown_A, {look_gnt_o, fill_i, update_i, reread, inv_i})

endmodule
