`include "smg_assert.svh"

module smg_imem #(
    parameter bit ICACHE_EN = 1'b1,
    parameter smg_pkg::word_t PTCM_BASE = smg_pkg::PTCM_BASE,
    parameter smg_pkg::word_t DMEM_BASE = smg_pkg::DMEM_BASE,
    parameter int unsigned TCM_ROWS = smg_pkg::PTCM_ROWS,
    parameter int unsigned ICACHE_SETS = smg_pkg::ICACHE_SETS
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          fetch_req_i,
    input  smg_pkg::word_t                fetch_addr_i,
    output logic                          fetch_gnt_o,
    output logic                  [127:0] fetch_rdata_o,
    output logic                          fetch_rvalid_o,
    output logic                          fetch_err_o,
    // a build without the cache leaves the flush, the invalidate and the refill port idle
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          fetch_flush_i,
    input  logic                          icache_inv_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  smg_pkg::tcm_req_t             dma_req_i,
    output logic                          dma_gnt_o,
    output smg_pkg::tcm_rsp_t             dma_rsp_o,
    input  smg_pkg::tcm_req_t             dbg_req_i,
    output logic                          dbg_gnt_o,
    output smg_pkg::tcm_rsp_t             dbg_rsp_o,
    output smg_pkg::refill_req_t          refill_req_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          refill_gnt_i,
    input  smg_pkg::refill_beat_t         refill_beat_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  import smg_pkg::XLEN;
  import smg_pkg::ROW_W;
  import smg_pkg::FETCH_W;
  import smg_pkg::PTCM_ROW_AW;
  import smg_pkg::DMEM_SIZE;
  import smg_pkg::ptcm_row_present;

  localparam int unsigned STRB_W = ROW_W / 8;
  localparam int unsigned DMA_WAIT_MAX = 3;

  typedef logic [PTCM_ROW_AW-1:0] row_t;
  typedef logic [1:0] wait_t;


  // requests
  logic  fetch_tcm;
  logic  fetch_hole;
  logic  fetch_dmem;
  logic  fetch_ext;
  logic  dma_partial;
  logic  dbg_partial;
  logic  dma_urgent;
  wait_t dma_wait_q;
  logic  rmw_q;

  assign fetch_tcm   = fetch_req_i && (fetch_addr_i[XLEN-1:16] == PTCM_BASE[XLEN-1:16]) &&
      ptcm_row_present(
      fetch_addr_i, TCM_ROWS
  );
  assign fetch_hole  = fetch_req_i && (fetch_addr_i[XLEN-1:16] == PTCM_BASE[XLEN-1:16]) &&
      !ptcm_row_present(
      fetch_addr_i, TCM_ROWS
  );
  assign fetch_dmem = fetch_req_i && ((fetch_addr_i & ~(DMEM_SIZE - 1)) == DMEM_BASE);
  assign fetch_ext = fetch_req_i && !fetch_tcm && !fetch_hole && !fetch_dmem;
  assign dma_partial = dma_req_i.write && (dma_req_i.strb != '1);
  assign dbg_partial = dbg_req_i.write && (dbg_req_i.strb != '1);
  assign dma_urgent = dma_req_i.valid && (dma_wait_q == wait_t'(DMA_WAIT_MAX));

  // no request is taken before the first cycle after reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // fetch first, then debug, then DMA, but DMA that has waited three cycles goes first. A debug
  // read-modify-write would hold the RAM through the cycle in which DMA must win, so it is
  // not started once DMA has waited two cycles.
  logic grant_fetch;
  logic grant_dbg;
  logic grant_dma;

  always_comb begin
    grant_fetch = 1'b0;
    grant_dbg   = 1'b0;
    grant_dma   = 1'b0;
    if (active_q && !rmw_q) begin
      if (dma_urgent) grant_dma = 1'b1;
      else if (fetch_tcm) grant_fetch = 1'b1;
      else if (dbg_req_i.valid && !(dbg_partial && dma_req_i.valid && (dma_wait_q >= 2'd2)))
        grant_dbg = 1'b1;
      else if (dma_req_i.valid) grant_dma = 1'b1;
    end
  end

  logic cache_gnt;
  assign fetch_gnt_o = grant_fetch || (active_q && fetch_ext && cache_gnt) ||
      (active_q && (fetch_dmem || fetch_hole));

  // fetch from the data memory or a program TCM hole answers an error one cycle later
  logic fetch_dmem_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fetch_dmem_q <= 1'b0;
    else fetch_dmem_q <= active_q && (fetch_dmem || fetch_hole);
  end
  assign dbg_gnt_o = grant_dbg;
  assign dma_gnt_o = grant_dma;

  // RAM port
  logic port_write;
  row_t port_row;
  logic [STRB_W-1:0] port_strb;
  logic [ROW_W-1:0] port_wdata;
  logic port_partial;
  logic ram_req;
  logic ram_we;
  row_t ram_addr;
  logic [ROW_W-1:0] ram_wdata;
  logic [ROW_W-1:0] ram_rdata;
  row_t rmw_row_q;
  logic [STRB_W-1:0] rmw_strb_q;
  logic [ROW_W-1:0] rmw_wdata_q;
  logic [ROW_W-1:0] rmw_merged;

  assign port_write = grant_dbg ? dbg_req_i.write : dma_req_i.write;
  assign port_row = grant_dbg ? dbg_req_i.addr[15:5] : dma_req_i.addr[15:5];
  assign port_strb = grant_dbg ? dbg_req_i.strb : dma_req_i.strb;
  assign port_wdata = grant_dbg ? dbg_req_i.wdata : dma_req_i.wdata;
  assign port_partial = grant_dbg ? dbg_partial : dma_partial;

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      rmw_merged[b*8+:8] = rmw_strb_q[b] ? rmw_wdata_q[b*8+:8] : ram_rdata[b*8+:8];
    end
  end

  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = fetch_addr_i[15:5];
    ram_wdata = port_wdata;
    if (rmw_q) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = rmw_row_q;
      ram_wdata = rmw_merged;
    end else if (grant_fetch) begin
      ram_req = 1'b1;
    end else if (grant_dbg || grant_dma) begin
      ram_req  = 1'b1;
      ram_we   = port_write && !port_partial;
      ram_addr = port_row;
    end
  end

  smg_ptcm #(
      .TCM_ROWS(TCM_ROWS)
  ) u_ptcm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // responses, one cycle after the grant or two for a read-modify-write
  logic fetch_tcm_q;
  logic fetch_half_q;
  logic dbg_rsp_q;
  logic dma_rsp_q;
  logic rsp_read_q;
  logic rmw_dbg_q;
  logic rmw_ack_q;
  logic rmw_ack_dbg_q;
  logic start_rmw;

  assign start_rmw = (grant_dbg || grant_dma) && port_write && port_partial;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_tcm_q   <= 1'b0;
      fetch_half_q  <= 1'b0;
      dbg_rsp_q     <= 1'b0;
      dma_rsp_q     <= 1'b0;
      rsp_read_q    <= 1'b0;
      rmw_q         <= 1'b0;
      rmw_dbg_q     <= 1'b0;
      rmw_ack_q     <= 1'b0;
      rmw_ack_dbg_q <= 1'b0;
      dma_wait_q    <= '0;
    end else begin
      fetch_tcm_q   <= grant_fetch;
      fetch_half_q  <= fetch_addr_i[4];
      dbg_rsp_q     <= grant_dbg && !start_rmw;
      dma_rsp_q     <= grant_dma && !start_rmw;
      rsp_read_q    <= (grant_dbg || grant_dma) && !port_write;
      rmw_q         <= start_rmw;
      rmw_dbg_q     <= grant_dbg;
      rmw_ack_q     <= rmw_q;
      rmw_ack_dbg_q <= rmw_dbg_q;
      if (dma_req_i.valid && !grant_dma) dma_wait_q <= dma_wait_q + wait_t'(1);
      else dma_wait_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_rmw) begin
      rmw_row_q   <= port_row;
      rmw_strb_q  <= port_strb;
      rmw_wdata_q <= port_wdata;
    end
  end

  // external fetches: the cache, or an error one cycle later in a build without it
  logic cache_rvalid;
  logic [FETCH_W-1:0] cache_rdata;
  logic cache_err;

  if (ICACHE_EN) begin : g_cache
    smg_icache #(
        .SETS(ICACHE_SETS)
    ) u_icache (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (fetch_ext),
        .addr_i       (fetch_addr_i),
        .gnt_o        (cache_gnt),
        .rvalid_o     (cache_rvalid),
        .rdata_o      (cache_rdata),
        .err_o        (cache_err),
        .flush_i      (fetch_flush_i),
        .inv_i        (icache_inv_i),
        .refill_req_o (refill_req_o),
        .refill_gnt_i (refill_gnt_i),
        .refill_beat_i(refill_beat_i)
    );
  end else begin : g_no_cache
    logic fetch_ext_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) fetch_ext_q <= 1'b0;
      else fetch_ext_q <= fetch_ext;
    end

    assign cache_gnt = 1'b1;
    assign cache_rvalid = fetch_ext_q;
    assign cache_rdata = '0;
    assign cache_err = 1'b1;
    assign refill_req_o = '0;
  end

  assign fetch_rvalid_o = fetch_tcm_q || cache_rvalid || fetch_dmem_q;
  assign fetch_err_o = fetch_dmem_q || (!fetch_tcm_q && cache_err);
  assign fetch_rdata_o = !fetch_tcm_q ? cache_rdata : fetch_half_q ?
      ram_rdata[ROW_W-1:FETCH_W] : ram_rdata[FETCH_W-1:0];

  always_comb begin
    dbg_rsp_o = '0;
    dma_rsp_o = '0;
    dbg_rsp_o.valid = dbg_rsp_q || (rmw_ack_q && rmw_ack_dbg_q);
    // the DMA port answers reads only; its writes complete at the grant
    dma_rsp_o.valid = dma_rsp_q && rsp_read_q;
    if (dbg_rsp_q && rsp_read_q) dbg_rsp_o.rdata = ram_rdata;
    if (dma_rsp_q && rsp_read_q) dma_rsp_o.rdata = ram_rdata;
  end

  `SMG_ASSERT_ONEHOT0(OneGrant_A, {grant_fetch, grant_dbg, grant_dma, rmw_q})
  `SMG_ASSERT(DmaWaitBound_A, dma_req_i.valid && !grant_dma |-> dma_wait_q < wait_t'(DMA_WAIT_MAX))
  `SMG_ASSERT(DmaHeld_A, dma_req_i.valid && !dma_gnt_o |=> dma_req_i.valid)
  `SMG_ASSERT_KNOWN(FetchReqKnown_A, fetch_req_i)
  `SMG_ASSERT(FetchAddrKnown_A, fetch_req_i |-> !$isunknown(fetch_addr_i))
  `SMG_ASSERT(PortReqKnown_A, !$isunknown(dma_req_i.valid) && !$isunknown(dbg_req_i.valid))
  `SMG_ASSERT(FetchDataKnown_A, fetch_rvalid_o |-> !$isunknown(fetch_rdata_o))
  `SMG_ASSERT(RmwReadKnown_A, rmw_q |-> !$isunknown(ram_rdata))
  `SMG_ASSERT(PortRowInDepth_A, (grant_dbg || grant_dma) |-> ptcm_row_present(
                                XLEN'(grant_dbg ? dbg_req_i.addr : dma_req_i.addr), TCM_ROWS))
  `SMG_ASSERT_KNOWN(RspKnown_A, {dbg_rsp_o.valid, dma_rsp_o.valid, fetch_rvalid_o})

endmodule
