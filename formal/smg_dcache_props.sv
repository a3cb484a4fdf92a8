`include "smg_formal.svh"

module smg_dcache_props
  import smg_pkg::*;
  import smg_mem_pkg::*;
#(
    parameter  int unsigned SETS  = 4,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_W = XLEN - SET_W - DC_LINE_W
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic     [        1:0]            look_req_i,
    input word_t    [        1:0]            look_addr_i,
    input logic     [        1:0]            look_gnt_o,
    input logic                              e3_first_i,
    input logic                              e4_load_i,
    input logic     [        1:0]            e3_cached_i,
    input dc_look_t [        1:0]            e4_look_o,
    input logic                              reread_i,
    input word_t    [        1:0]            reread_addr_i,
    input logic     [        1:0]            reread_ports_i,
    input logic                              fill_i,
    input word_t                             fill_addr_i,
    input logic     [        1:0]            fill_other_i,
    input logic                              update_i,
    input logic                              inv_i,
    // state read for the inductive step
    input logic     [        1:0]            valid_q         [SETS],
    input logic     [2*TAG_W-1:0]            tag_mem         [SETS],
    input logic                              look_rd_q,
    input logic     [        1:0]            rd_port_q,
    input logic                              rd_again_q,
    input logic     [        1:0]            rd_again_ports_q,
    input logic     [        1:0]            e3_stale,
    input dc_look_t [        1:0]            held_q,
    input dc_look_t [        1:0]            e3_look_q,
    input dc_look_t [        1:0]            e4_look_q,
    input logic     [        1:0][SET_W-1:0] held_set_q,
    input logic     [        1:0][SET_W-1:0] e3_set_q,
    input logic     [        1:0][SET_W-1:0] e4_set_q
);

  typedef logic [XLEN-1:DC_LINE_W] line_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;

  function automatic set_t set_of(line_t line);
    return line[DC_LINE_W+:SET_W];
  endfunction

  function automatic tag_t tag_of(line_t line);
    return line[XLEN-1-:TAG_W];
  endfunction

  function automatic tag_t way_tag(logic [2*TAG_W-1:0] row, logic way);
    return way ? row[TAG_W+:TAG_W] : row[TAG_W-1:0];
  endfunction

  // the line a set holds in a way
  function automatic logic holds(set_t set, logic way, tag_t tag);
    return valid_q[set][way] && way_tag(tag_mem[set], way) == tag;
  endfunction

  `FV_RESET_START()

  // Lines of the lookups in flight, kept beside the records, which hold only their set. A record
  // is defined once a lookup has written it since reset.
  line_t [1:0] grant_line_q, rd_line_q, held_line_q, e3_line_q, e4_line_q, e3_line;
  logic [1:0] held_def_q, e3_def_q, e4_def_q, e3_def;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      if (look_gnt_o[p]) grant_line_q[p] <= look_addr_i[p][XLEN-1:DC_LINE_W];
      if (look_rd_q) rd_line_q[p] <= grant_line_q[p];
      if (rd_port_q[p]) held_line_q[p] <= rd_line_q[p];
      e3_line_q[p] <= e3_line[p];
      if (e4_load_i) e4_line_q[p] <= e3_line[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_def_q <= '0;
      e3_def_q   <= '0;
      e4_def_q   <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (rd_port_q[p]) held_def_q[p] <= 1'b1;
        e3_def_q[p] <= e3_def[p];
        if (e4_load_i) e4_def_q[p] <= e3_def[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      e3_line[p] = !e3_first_i ? e3_line_q[p] : rd_port_q[p] ? rd_line_q[p] : held_line_q[p];
      e3_def[p]  = !e3_first_i ? e3_def_q[p] : rd_port_q[p] || held_def_q[p];
    end
  end

  // The neighbour fills only a line whose lookup in E4 missed and is not stale, in a cycle
  // without lookups, second reads, updates or invalidation, and names only ports of the line
  // it re-reads.
  logic fill_allowed;

  always_comb begin
    fill_allowed = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (e4_def_q[p] && !e4_look_o[p].hit && !e4_look_o[p].stale &&
          e4_line_q[p] == fill_addr_i[XLEN-1:DC_LINE_W]) begin
        fill_allowed = 1'b1;
      end
    end
  end

  `FV_ASSUME_NOW(FillAfterMiss_M, !fill_i || fill_allowed)
  `FV_ASSUME_NOW(
      FillAlone_M,
      !fill_i || (look_req_i == '0 && !look_rd_q && rd_port_q == '0 && !rd_again_q && !reread_i && !update_i && !inv_i && !e3_first_i && !e4_load_i))
  `FV_ASSUME_NOW(UpdateAlone_M, !update_i || (!look_rd_q && !reread_i && !inv_i))
  // each lane named reads its own port's line, and lane 0 gives the set of both
  logic [1:0] lane_ok;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      lane_ok[p] = !reread_ports_i[p] || e4_line_q[p] == reread_addr_i[p][XLEN-1:DC_LINE_W];
    end
  end

  `FV_ASSUME_NOW(RereadOwnLine_M, !reread_i || lane_ok == '1)
  `FV_ASSUME_NOW(RereadOneSet_M, !reread_i || !reread_ports_i[1] || set_of(
                 reread_addr_i[1][XLEN-1:DC_LINE_W]) == set_of(reread_addr_i[0][XLEN-1:DC_LINE_W]))
  `FV_ASSUME_NOW(RereadNotInLoad_M, !(reread_i || rd_again_q) || !e4_load_i)

  // a fill names as other lines only ports of E4 whose line is not the one filled
  logic [1:0] other_ok;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      other_ok[p] = !fill_other_i[p] || !e4_def_q[p] ||
          e4_line_q[p] != fill_addr_i[XLEN-1:DC_LINE_W];
    end
  end

  `FV_ASSUME_NOW(FillOtherLine_M, !fill_i || other_ok == '1)

  // no set holds one line in two valid ways
  logic [SETS-1:0] twice;

  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      twice[s] = valid_q[s][0] && valid_q[s][1] &&
          way_tag(tag_mem[s], 1'b0) == way_tag(tag_mem[s], 1'b1);
    end
  end

  `FV_ASSERT(NoLineTwice_P, twice == '0)

  // E4's own reads never meet a granted lookup, and a stale lookup that enters E4 finds the RAMs
  // free in its first cycle there
  logic stale_entered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stale_entered_q <= 1'b0;
    else stale_entered_q <= e4_load_i && (e3_cached_i & e3_stale) != '0;
  end

  `FV_ASSERT(StaleEntersFree_P, !stale_entered_q || !look_rd_q)

  // A record that is neither a hit nor stale names a line that its set does not hold. The records
  // keep the set of their line.
  logic [1:0] held_ok, e3_ok, e4_ok;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      held_ok[p] = !held_def_q[p] || (held_set_q[p] == set_of(held_line_q[p]) &&
                                      (held_q[p].hit || held_q[p].stale ||
                                       !(holds(held_set_q[p], 1'b0, tag_of(held_line_q[p])) ||
                                         holds(held_set_q[p], 1'b1, tag_of(held_line_q[p])))));
      e3_ok[p] = !e3_def_q[p] || (e3_set_q[p] == set_of(e3_line_q[p]) &&
                                  (e3_look_q[p].hit || e3_look_q[p].stale ||
                                   !(holds(e3_set_q[p], 1'b0, tag_of(e3_line_q[p])) ||
                                     holds(e3_set_q[p], 1'b1, tag_of(e3_line_q[p])))));
      e4_ok[p] = !e4_def_q[p] || (e4_set_q[p] == set_of(e4_line_q[p]) &&
                                  (e4_look_q[p].hit || e4_look_q[p].stale ||
                                   !(holds(e4_set_q[p], 1'b0, tag_of(e4_line_q[p])) ||
                                     holds(e4_set_q[p], 1'b1, tag_of(e4_line_q[p])))));
    end
  end

  `FV_ASSERT(RecordsMatch_P, held_ok == '1 && e3_ok == '1 && e4_ok == '1)

  logic unused_props;
  assign unused_props = ^{rd_again_ports_q};

endmodule
