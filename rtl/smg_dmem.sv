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
    output hb_write_t [HALF_BANKS-1:0]      hb_write_o,
    input  ecc_ctrl_t                       ecc_ctrl_i,
    input  logic                            init_start_i,
    output logic                            init_busy_o,
    output logic                            sweep_pend_o,
    output row_chk_t  [           1:0][1:0] port_rchk_o,      // [port][odd]
    input  ecc_rep_t                        rep_i,
    output ecc_evt_t  [           1:0]      ecc_evt_o,        // [0] DMA, [1] patrol
    output logic                            dma_wr_err_o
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
  localparam int unsigned CHK_USED_W = ROW_WORDS * ECC_W;

  // the reported word: the lowest UE word if any, else the lowest CE word
  function automatic ecc_evt_t make_evt(wmask_t ce, wmask_t ue, row_chk_t syn, hb_idx_t hb,
                                        row_t row);
    ecc_evt_t evt;
    logic [2:0] word;
    evt  = '0;
    word = '0;
    for (int w = ROW_WORDS - 1; w >= 0; w--) begin
      if (ce[w]) word = 3'(w);
    end
    for (int w = ROW_WORDS - 1; w >= 0; w--) begin
      if (ue[w]) word = 3'(w);
    end
    if (|ce || |ue) begin
      evt.ce    = |ce;
      evt.ue    = |ue;
      evt.waddr = {hb[HB_AW-1:1], row, hb[0], word};
      evt.syn   = syn[word];
    end
    return evt;
  endfunction

  logic [HALF_BANKS-1:0][REQUESTERS-1:0] gnt;
  hb_vec_t rmw_write, repair_write, lock;
  logic [HALF_BANKS-1:0][1:0] owner_port_q;  // read data for port p arrive next cycle
  logic [HALF_BANKS-1:0] owner_dma_q, owner_patrol_q;
  logic [HALF_BANKS-1:0][1:0] data_port_q;  // read data for port p now on the half-bank
  logic [HALF_BANKS-1:0] data_dma_q, data_patrol_q;
  logic [HALF_BANKS-1:0] merge_now;
  row_data_t [HALF_BANKS-1:0] rdata, dec_data;
  row_chk_t [HALF_BANKS-1:0] rchk;
  ecc_evt_t [HALF_BANKS-1:0] dma_evt, patrol_evt;
  ecc_rep_t [HALF_BANKS-1:0] dma_rep, patrol_rep;
  logic [HALF_BANKS-1:0] dma_rd_err, merge_err;

  // scrub unit
  hb_vec_t scrub_req, scrub_repair, scrub_expired, scrub_gnt, sweep_req, sweep_gnt;
  row_t [HALF_BANKS-1:0] scrub_row, sweep_row;
  ecc_rep_t dma_rep_any, patrol_rep_any;

  always_comb begin
    dma_rep_any    = '0;
    patrol_rep_any = '0;
    for (int h = 0; h < HALF_BANKS; h++) begin
      scrub_gnt[h] = gnt[h][REQ_SCRUB];
      sweep_gnt[h] = gnt[h][REQ_SWEEP];
      if (dma_rep[h].valid) dma_rep_any = dma_rep[h];
      if (patrol_rep[h].valid) patrol_rep_any = patrol_rep[h];
    end
  end

  smg_scrub #(
      .DMEM_ROWS(DMEM_ROWS)
  ) u_scrub (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ecc_ctrl_i  (ecc_ctrl_i),
      .init_start_i(init_start_i),
      .init_busy_o (init_busy_o),
      .rep_i       (rep_i),
      .dma_rep_i   (dma_rep_any),
      .patrol_rep_i(patrol_rep_any),
      .lock_i      (lock),
      .gnt_i       (scrub_gnt),
      .sweep_gnt_i (sweep_gnt),
      .req_o       (scrub_req),
      .repair_o    (scrub_repair),
      .expired_o   (scrub_expired),
      .row_o       (scrub_row),
      .sweep_req_o (sweep_req),
      .sweep_row_o (sweep_row),
      .sweep_pend_o(sweep_pend_o)
  );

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
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .port_req_i     ({port_req_i[1].hb[h], port_req_i[0].hb[h]}),
        .sq_req_i       (sq_req_i.hb[h]),
        .sq_urgent_i    (sq_urgent_i),
        .dma_req_i      (dma_req),
        .dma_overlap_i  (dma_overlap_i),
        .dma_rmw_i      (dma_rmw),
        .scrub_req_i    (scrub_req[h]),
        .scrub_repair_i (scrub_repair[h]),
        .scrub_expired_i(scrub_expired[h]),
        .sweep_req_i    (sweep_req[h]),
        .gnt_o          (gnt[h]),
        .rmw_write_o    (rmw_write[h]),
        .repair_write_o (repair_write[h]),
        .lock_o         (lock[h])
    );

    // ram inputs, registered from the grant
    logic en_q, we_q, merge_q, repair_q;
    row_t row_q, row_rd_q;
    wmask_t wmask_q, ram_wmask;
    bmask_t strb_q, strb_rd_q;
    row_data_t wdata_q, ram_wdata;
    row_chk_t wchk_q, ram_wchk;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        en_q              <= 1'b0;
        we_q              <= 1'b0;
        merge_q           <= 1'b0;
        repair_q          <= 1'b0;
        owner_port_q[h]   <= '0;
        owner_dma_q[h]    <= 1'b0;
        owner_patrol_q[h] <= 1'b0;
        data_port_q[h]    <= '0;
        data_dma_q[h]     <= 1'b0;
        data_patrol_q[h]  <= 1'b0;
      end else begin
        en_q <= |gnt[h] || lock[h];
        we_q <= gnt[h][REQ_SQ] || (gnt[h][REQ_DMA] && dma_req_i.write && !dma_rmw) ||
            gnt[h][REQ_SWEEP] || lock[h];
        merge_q <= rmw_write[h];
        repair_q <= repair_write[h];
        owner_port_q[h] <= gnt[h][1:0];
        owner_dma_q[h] <= gnt[h][REQ_DMA] && !dma_req_i.write;
        owner_patrol_q[h] <= gnt[h][REQ_SCRUB] && !scrub_repair[h];
        data_port_q[h] <= owner_port_q[h];
        data_dma_q[h] <= owner_dma_q[h];
        data_patrol_q[h] <= owner_patrol_q[h];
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
        wchk_q  <= sq_req_i.check;
      end else if (gnt[h][REQ_DMA]) begin
        row_q   <= dma_req_i.row;
        wmask_q <= dma_rmw ? dma_any_words : dma_full_words;
        strb_q  <= dma_req_i.strb;
        wdata_q <= dma_req_i.data;
        wchk_q  <= dma_req_i.check;
      end else if (gnt[h][REQ_SCRUB]) begin
        row_q <= scrub_row[h];
      end else if (gnt[h][REQ_SWEEP]) begin
        row_q   <= sweep_row[h];
        wmask_q <= '1;
        wdata_q <= '0;
        wchk_q  <= '0;
      end

      if (en_q && !we_q) begin
        row_rd_q  <= row_q;
        strb_rd_q <= strb_q;
      end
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
        .wmask_i(ram_wmask),
        .wdata_i(ram_wdata),
        .rdata_o(rdata[h])
    );

    // check bits, read and written beside the data. The unused top byte is written zero with any
    // write, taken from the registered mask to keep the decoders off its enables.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CHK_ROW_W-1:0] chk_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CHK_ROW_W-1:0] chk_wmask, chk_wdata;

    for (genvar w = 0; w < ROW_WORDS; w++) begin : g_chk_mask
      assign chk_wmask[w*ECC_W+:ECC_W] = {ECC_W{ram_wmask[w]}};
    end
    assign chk_wmask[CHK_ROW_W-1:CHK_USED_W] = {(CHK_ROW_W - CHK_USED_W) {|wmask_q}};
    assign chk_wdata = CHK_ROW_W'(ram_wchk);
    assign rchk[h] = chk_rdata[CHK_USED_W-1:0];

    smg_ram_2p #(
        .DEPTH      (DMEM_ROWS),
        .WIDTH      (CHK_ROW_W),
        .MACRO_DEPTH(128)
    ) u_chk (
        .clk_i    (clk_i),
        .rd_en_i  (en_q && !we_q),
        .rd_addr_i(row_q[ROW_AW-1:0]),
        .rd_data_o(chk_rdata),
        .wr_en_i  (en_q && we_q),
        .wr_addr_i(row_q[ROW_AW-1:0]),
        .wr_mask_i(chk_wmask),
        .wr_data_i(chk_wdata)
    );

    // decode of the row on the RAM output
    wmask_t dec_ce, dec_ue, partial, rd_words;
    row_chk_t dec_chk, dec_syn, merge_chk;
    row_data_t merge_data;

    for (genvar w = 0; w < ROW_WORDS; w++) begin : g_word
      assign partial[w]  = |strb_q[w*4+:4] && !(&strb_q[w*4+:4]);
      assign rd_words[w] = |strb_rd_q[w*4+:4];

      smg_ecc_dec u_dec (
          .en_i   (ecc_ctrl_i.en),
          .data_i (rdata[h][w*XLEN+:XLEN]),
          .check_i(rchk[h][w]),
          .data_o (dec_data[h][w*XLEN+:XLEN]),
          .check_o(dec_chk[w]),
          .syn_o  (dec_syn[w]),
          .ce_o   (dec_ce[w]),
          .ue_o   (dec_ue[w])
      );

      // partial DMA word: new bytes over the corrected word, encoded again
      for (genvar b = 0; b < 4; b++) begin : g_byte
        assign merge_data[w*XLEN+b*8+:8] = strb_q[w*4+b] ? wdata_q[w*XLEN+b*8+:8] :
            dec_data[h][w*XLEN+b*8+:8];
      end

      smg_ecc_enc u_enc (
          .data_i (merge_data[w*XLEN+:XLEN]),
          .check_o(merge_chk[w])
      );
    end

    // write data: a repair writes its corrected words, a merge its merged ones, and a word
    // that was UE in a merge keeps its old data and check bits
    always_comb begin
      ram_wdata = wdata_q;
      ram_wchk  = wchk_q;
      ram_wmask = wmask_q;
      if (repair_q) begin
        ram_wdata = dec_data[h];
        ram_wchk  = dec_chk;
        ram_wmask = dec_ce;
      end else if (merge_q) begin
        ram_wdata = merge_data;
        ram_wmask = wmask_q & ~(partial & dec_ue);
        for (int w = 0; w < ROW_WORDS; w++) begin
          if (partial[w]) ram_wchk[w] = merge_chk[w];
        end
      end
    end

    // errors found on the RAM output
    wmask_t rd_ce, rd_ue, merge_ce, merge_ue;
    row_t dma_row;

    assign rd_ce = data_dma_q[h] ? rd_words & dec_ce : '0;
    assign rd_ue = data_dma_q[h] ? rd_words & dec_ue : '0;
    assign merge_ce = merge_q ? partial & dec_ce : '0;
    assign merge_ue = merge_q ? partial & dec_ue : '0;
    assign dma_row = merge_q ? row_q : row_rd_q;
    assign merge_now[h] = merge_q;
    assign dma_rd_err[h] = |rd_ue;
    assign merge_err[h] = |merge_ue;

    always_comb begin
      dma_evt[h]    = make_evt(rd_ce | merge_ce, rd_ue | merge_ue, dec_syn, hb_idx_t'(h), dma_row);
      patrol_evt[h] = '0;
      dma_rep[h]    = '0;
      patrol_rep[h] = '0;
      if (data_patrol_q[h]) begin
        patrol_evt[h] = make_evt(dec_ce, dec_ue, dec_syn, hb_idx_t'(h), row_rd_q);
        patrol_rep[h] = '{valid: |dec_ce, hb: hb_idx_t'(h), row: row_rd_q};
      end
      if (|rd_ce) begin
        dma_rep[h] = '{valid: 1'b1, hb: hb_idx_t'(h), row: row_rd_q};
      end
    end

    // writes granted this cycle, for the alignment buffers
    logic repair_gnt;

    assign repair_gnt = gnt[h][REQ_SCRUB] && scrub_repair[h];
    assign hb_write_o[h].valid = gnt[h][REQ_SQ] || (gnt[h][REQ_DMA] && dma_req_i.write) ||
        repair_gnt || gnt[h][REQ_SWEEP];

    always_comb begin
      if (gnt[h][REQ_SQ]) hb_write_o[h].row = sq_row;
      else if (gnt[h][REQ_SCRUB]) hb_write_o[h].row = scrub_row[h];
      else if (gnt[h][REQ_SWEEP]) hb_write_o[h].row = sweep_row[h];
      else hb_write_o[h].row = dma_req_i.row;
    end

    `SMG_ASSERT(RmwFollowsGrant_A, rmw_write[h] |-> $past(gnt[h][REQ_DMA] && dma_rmw))
    `SMG_ASSERT(RepairFollowsGrant_A,
                repair_write[h] |-> $past(gnt[h][REQ_SCRUB] && scrub_repair[h]))
    `SMG_ASSERT(GrantedWriteDone_A, hb_write_o[h].valid |=> en_q && (we_q || lock[h]))
    `SMG_ASSERT(MergeWrites_A, merge_q |-> en_q && we_q)
    `SMG_ASSERT(RepairWrites_A, repair_q |-> en_q && we_q)
    // the RAM does the repair's read in the locked cycle and its write next, with nothing between
    `SMG_ASSERT(RepairLockReads_A, repair_write[h] |-> en_q && !we_q && gnt[h] == '0)
    `SMG_ASSERT(RepairWriteFollows_A, repair_q |-> $past(repair_write[h]))
    `SMG_ASSERT(RepairWritesCe_A, repair_q |-> (ram_wmask & ~dec_ce) == '0)
    `SMG_ASSERT(MergeKeepsUe_A, merge_q |-> (ram_wmask & partial & dec_ue) == '0)
    `SMG_ASSERT(
        SweepWritesZero_A,
        gnt[h][REQ_SWEEP] |=> en_q && we_q && wmask_q == '1 && wdata_q == '0 && wchk_q == '0)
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

  // read data steering; DMA read data are corrected
  ecc_evt_t [1:0] ecc_evt_d, ecc_evt_q;

  always_comb begin
    port_rdata_o  = '0;
    port_rchk_o   = '0;
    port_rvalid_o = '0;
    dma_rsp_o     = '0;
    ecc_evt_d     = '0;
    dma_wr_err_o  = 1'b0;
    for (int h = 0; h < HALF_BANKS; h++) begin
      for (int p = 0; p < 2; p++) begin
        if (data_port_q[h][p]) begin
          port_rdata_o[p][h%2]  = rdata[h];
          port_rchk_o[p][h%2]   = rchk[h];
          port_rvalid_o[p][h%2] = 1'b1;
        end
      end
      if (data_dma_q[h]) begin
        dma_rsp_o.valid = 1'b1;
        dma_rsp_o.err   = dma_rd_err[h];
        dma_rsp_o.data  = dec_data[h];
      end
      if (data_dma_q[h] || merge_now[h]) ecc_evt_d[0] = dma_evt[h];
      if (data_patrol_q[h]) ecc_evt_d[1] = patrol_evt[h];
      dma_wr_err_o |= merge_err[h];
    end
  end

  // error events leave registered, to keep the decoders off the paths into the error registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_evt_q <= '0;
    end else begin
      ecc_evt_q <= ecc_evt_d;
    end
  end

  assign ecc_evt_o = ecc_evt_q;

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
  `SMG_ASSERT(DmaEvtOne_A, $onehot0({data_dma_q, merge_now}))
  `SMG_ASSERT(PatrolOne_A, $onehot0(data_patrol_q))
  `SMG_ASSERT_KNOWN(PortGntKnown_A, port_gnt_o)
  `SMG_ASSERT_KNOWN(SqGntKnown_A, sq_gnt_o)

endmodule
