`include "smg_assert.svh"

module smg_dmem
  import smg_pkg::*;
  import smg_mem_pkg::*;
#(
    parameter int unsigned DMEM_ROWS = HB_ROWS
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  port_req_t [           1:0]      port_req_i,
    output hb_vec_t   [           1:0]      port_gnt_o,
    output row_data_t [           1:0][1:0] port_rdata_o,     // [port][odd]
    output logic      [           1:0][1:0] port_rvalid_o,
    output logic                            port_lost_dma_o,
    input  sq_req_t                         sq_req_i,
    input  logic                            sq_urgent_i,
    output hb_vec_t                         sq_gnt_o,
    input  dma_req_t                        dma_req_i,
    input  logic                            dma_overlap_i,
    output row_pair_t                       dma_rows_o,
    output logic                            dma_gnt_o,
    output dma_rsp_t                        dma_rsp_o,
    output hb_write_t [HALF_BANKS-1:0]      hb_write_o
);

  // per-word write pattern of a DMA beat
  wmask_t dma_full_words, dma_any_words;
  logic dma_rmw;

  for (genvar w = 0; w < ROW_WORDS; w++) begin : g_dma_words
    assign dma_full_words[w] = &dma_req_i.strb[w*4+:4];
    assign dma_any_words[w]  = |dma_req_i.strb[w*4+:4];
  end

  assign dma_rmw = dma_req_i.write && (dma_full_words != dma_any_words);

  // a DMA beat covers one row; a read is taken as the whole row
  always_comb begin
    dma_rows_o           = '0;
    dma_rows_o.even      = dma_req_i.valid && !dma_req_i.hb[0];
    dma_rows_o.odd       = dma_req_i.valid && dma_req_i.hb[0];
    dma_rows_o.even_idx  = {dma_req_i.hb[HB_AW-1:1], dma_req_i.row};
    dma_rows_o.odd_idx   = dma_rows_o.even_idx;
    dma_rows_o.even_mask = dma_req_i.write ? dma_any_words : '1;
    dma_rows_o.odd_mask  = dma_rows_o.even_mask;
  end

  localparam int unsigned ROW_AW = $clog2(DMEM_ROWS);

  logic [HALF_BANKS-1:0][REQUESTERS-1:0] gnt;
  logic [HALF_BANKS-1:0] rmw_write;
  logic [HALF_BANKS-1:0][1:0] owner_port_q;  // read data for port p arrive next cycle
  logic [HALF_BANKS-1:0] owner_dma_q;
  logic [HALF_BANKS-1:0][1:0] data_port_q;  // read data for port p now on the half-bank
  logic [HALF_BANKS-1:0] data_dma_q;
  row_data_t [HALF_BANKS-1:0] rdata;

  for (genvar h = 0; h < HALF_BANKS; h++) begin : g_hb
    localparam logic ODD = h[0];

    logic dma_req;
    row_t port_row0, port_row1, sq_row;
    wmask_t sq_mask;

    assign dma_req   = dma_req_i.valid && (dma_req_i.hb == hb_idx_t'(h));
    assign port_row0 = ODD ? port_req_i[0].odd_row : port_req_i[0].even_row;
    assign port_row1 = ODD ? port_req_i[1].odd_row : port_req_i[1].even_row;
    assign sq_row    = ODD ? sq_req_i.odd_row : sq_req_i.even_row;
    assign sq_mask   = ODD ? sq_req_i.odd_mask : sq_req_i.even_mask;

    smg_bank_arb u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .port_req_i   ({port_req_i[1].hb[h], port_req_i[0].hb[h]}),
        .sq_req_i     (sq_req_i.hb[h]),
        .sq_urgent_i  (sq_urgent_i),
        .dma_req_i    (dma_req),
        .dma_overlap_i(dma_overlap_i),
        .dma_rmw_i    (dma_rmw),
        .gnt_o        (gnt[h]),
        .rmw_write_o  (rmw_write[h])
    );

    // ram inputs, registered from the grant
    logic en_q, we_q, merge_q;
    row_t   row_q;
    wmask_t wmask_q;
    bmask_t strb_q;
    row_data_t wdata_q, ram_wdata;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        en_q            <= 1'b0;
        we_q            <= 1'b0;
        merge_q         <= 1'b0;
        owner_port_q[h] <= '0;
        owner_dma_q[h]  <= 1'b0;
        data_port_q[h]  <= '0;
        data_dma_q[h]   <= 1'b0;
      end else begin
        en_q <= |gnt[h] || rmw_write[h];
        we_q <= gnt[h][REQ_SQ] || (gnt[h][REQ_DMA] && dma_req_i.write && !dma_rmw) || rmw_write[h];
        merge_q <= rmw_write[h];
        owner_port_q[h] <= gnt[h][1:0];
        owner_dma_q[h] <= gnt[h][REQ_DMA] && !dma_req_i.write;
        data_port_q[h] <= owner_port_q[h];
        data_dma_q[h] <= owner_dma_q[h];
      end
    end

    always_ff @(posedge clk_i) begin
      if (gnt[h][REQ_PORT0]) begin
        row_q <= port_row0;
      end else if (gnt[h][REQ_PORT1]) begin
        row_q <= port_row1;
      end else if (gnt[h][REQ_SQ]) begin
        row_q   <= sq_row;
        wmask_q <= sq_mask;
        wdata_q <= sq_req_i.data;
      end else if (gnt[h][REQ_DMA]) begin
        row_q   <= dma_req_i.row;
        wmask_q <= dma_rmw ? dma_any_words : dma_full_words;
        strb_q  <= dma_req_i.strb;
        wdata_q <= dma_req_i.data;
      end
    end

    // the write half of a read-modify-write merges the row read the cycle before
    for (genvar b = 0; b < ROW_BYTES; b++) begin : g_merge
      assign ram_wdata[b*8+:8] = (merge_q && !strb_q[b]) ? rdata[h][b*8+:8] : wdata_q[b*8+:8];
    end

    smg_ram_sp #(
        .DEPTH (DMEM_ROWS),
        .WIDTH (ROW_W),
        .WORD_W(XLEN)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (en_q),
        .we_i   (we_q),
        .addr_i (row_q[ROW_AW-1:0]),
        .wmask_i(wmask_q),
        .wdata_i(ram_wdata),
        .rdata_o(rdata[h])
    );

    // writes granted this cycle, for the alignment buffers
    assign hb_write_o[h].valid = gnt[h][REQ_SQ] || (gnt[h][REQ_DMA] && dma_req_i.write);
    assign hb_write_o[h].row   = gnt[h][REQ_SQ] ? sq_row : dma_req_i.row;

    `SMG_ASSERT(RmwFollowsGrant_A, rmw_write[h] |-> $past(gnt[h][REQ_DMA] && dma_rmw))
    `SMG_ASSERT(GrantedWriteDone_A, hb_write_o[h].valid |=> en_q && (we_q || rmw_write[h]))
    `SMG_ASSERT(MergeWrites_A, merge_q |-> en_q && we_q)
    `SMG_ASSERT_KNOWN(RamEnKnown_A, en_q)
    `SMG_ASSERT(RowInDepth_A, en_q |-> 32'(row_q) < DMEM_ROWS)
  end

  // grants to the requesters
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int h = 0; h < HALF_BANKS; h++) begin
        port_gnt_o[p][h] = gnt[h][p];
      end
    end
    for (int h = 0; h < HALF_BANKS; h++) begin
      sq_gnt_o[h] = gnt[h][REQ_SQ];
    end
    dma_gnt_o = 1'b0;
    for (int h = 0; h < HALF_BANKS; h++) begin
      dma_gnt_o |= gnt[h][REQ_DMA];
    end
  end

  always_comb begin
    port_lost_dma_o = 1'b0;
    for (int h = 0; h < HALF_BANKS; h++) begin
      port_lost_dma_o |= gnt[h][REQ_DMA] && (port_req_i[0].hb[h] || port_req_i[1].hb[h]);
    end
  end

  // read data steering
  always_comb begin
    port_rdata_o  = '0;
    port_rvalid_o = '0;
    dma_rsp_o     = '0;
    for (int h = 0; h < HALF_BANKS; h++) begin
      for (int p = 0; p < 2; p++) begin
        if (data_port_q[h][p]) begin
          port_rdata_o[p][h%2]  = rdata[h];
          port_rvalid_o[p][h%2] = 1'b1;
        end
      end
      if (data_dma_q[h]) begin
        dma_rsp_o.valid = 1'b1;
        dma_rsp_o.data  = rdata[h];
      end
    end
  end

  // one row per half for each port, one half-bank for DMA
`ifndef SYNTHESIS
  logic [HALF_BANKS-1:0] dma_gnt_vec;
  logic [1:0][1:0][BANKS-1:0] port_data_vec;

  always_comb begin
    for (int h = 0; h < HALF_BANKS; h++) begin
      dma_gnt_vec[h] = gnt[h][REQ_DMA];
      for (int p = 0; p < 2; p++) begin
        port_data_vec[p][h%2][h/2] = data_port_q[h][p];
      end
    end
  end
`endif

  `SMG_ASSERT_ONEHOT0(DmaOneHalfBank_A, dma_gnt_vec)
  `SMG_ASSERT(PortOneRowPerHalf_A, $onehot0(port_data_vec[0][0]) && $onehot0(port_data_vec[0][1])
              && $onehot0(port_data_vec[1][0]) && $onehot0(port_data_vec[1][1]))
  `SMG_ASSERT(DmaRspOne_A, $onehot0(data_dma_q))
  `SMG_ASSERT_KNOWN(PortGntKnown_A, port_gnt_o)
  `SMG_ASSERT_KNOWN(SqGntKnown_A, sq_gnt_o)

endmodule
