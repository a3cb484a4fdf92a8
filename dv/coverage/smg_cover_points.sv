module smg_cover_points
  import smg_pkg::*;
  import smg_mem_pkg::*;
#(
    parameter bit ICACHE_EN = 1'b1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input st_rec_t      [1:0] e4_st_i,
    input ld_data_t     [1:0] e4_ld_i,
    input fault_t       [1:0] e4_fault_i,
    input logic               irq_ack_i,
    input loop_regs_t         commit_loop_i,
    input mem_dec_t     [1:0] e1_mem_i,
    input word_t        [1:0] e1_addr_i,
    input logic         [1:0] e1_addr_valid_i,
    input logic         [1:0] e1_wrap_i,
    input port_req_t    [1:0] port_req_i,
    input dma_req_t           dma_req_i,
    input axi_req_t           axi_m_req_i,
    input axi_rsp_t           axi_m_rsp_i,
    input axi_req_t           axi_s_req_i,
    input axi_rsp_t           axi_s_rsp_i,
    input fetch_line_t        de_line_i,
    input logic               de_ready_i,
    input refill_req_t        refill_req_i,
    input refill_beat_t       refill_beat_i,
    input apb_req_t           apb_req_i,
    input apb_rsp_t           apb_rsp_i,
    input commit_rec_t        rec_i,
    input logic         [1:0] ecc_flags_i
);

  function automatic logic [BANKS-1:0] banks_of(hb_vec_t halves);
    logic [BANKS-1:0] banks;
    for (int b = 0; b < BANKS; b++) banks[b] = halves[2*b] || halves[2*b+1];
    return banks;
  endfunction

  function automatic logic stalled(axi_req_t req, axi_rsp_t rsp);
    return (req.aw_valid && !rsp.aw_ready) || (req.w_valid && !rsp.w_ready) ||
           (req.ar_valid && !rsp.ar_ready) || (rsp.r_valid && !req.r_ready) ||
           (rsp.b_valid && !req.b_ready);
  endfunction

  // a line with a store and a faulting load
  logic store_and_faulting_load;
  always_comb begin
    store_and_faulting_load = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (e4_st_i[p].valid && e4_ld_i[1-p].valid && e4_fault_i[1-p].valid) begin
        store_and_faulting_load = 1'b1;
      end
    end
  end

  // an interrupt taken on the last pass of the inner loop while the outer loop runs
  logic irq_last_inner_pass;
  assign irq_last_inner_pass = irq_ack_i && commit_loop_i.lc[1] == 32'd1 && commit_loop_i.lc[0] != '0;

  // an unaligned octet split load whose circular pointer wraps
  logic octet_split_wrap;
  always_comb begin
    octet_split_wrap = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (e1_mem_i[p].valid && !e1_mem_i[p].store && e1_mem_i[p].n == SZ_OCTET &&
          e1_mem_i[p].route == ROUTE_SPLIT &&
          e1_mem_i[p].mode inside {AM_CIRC_IMM, AM_CIRC_REG} && e1_addr_valid_i[p] &&
          e1_addr_i[p][4:1] != '0 && e1_wrap_i[p]) begin
        octet_split_wrap = 1'b1;
      end
    end
  end

  // both core ports and DMA on one bank, with either AXI port held
  logic [BANKS-1:0] port0_banks;
  logic [BANKS-1:0] port1_banks;
  logic [BANKS-1:0] dma_banks;
  logic             three_on_bank;
  logic             axi_held;
  assign port0_banks   = banks_of(port_req_i[0].hb);
  assign port1_banks   = banks_of(port_req_i[1].hb);
  assign dma_banks     = dma_req_i.valid ? BANKS'(1) << dma_req_i.hb[HB_AW-1:1] : '0;
  assign three_on_bank = |(port0_banks & port1_banks & dma_banks);
  assign axi_held      = stalled(axi_m_req_i, axi_m_rsp_i) || stalled(axi_s_req_i, axi_s_rsp_i);

  StoreFaultingLoad_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) store_and_faulting_load);
  IrqLastInnerPass_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_last_inner_pass);
  OctetSplitWrap_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) octet_split_wrap);
  BankThreeWayHeld_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) three_on_bank && axi_held);

  // data-memory code: MEMERR on a port, beside a store, on both ports, after a DAB load
  logic [1:0] memerr;
  logic [1:0] memerr_beside_store;
  logic [1:0][7:0] dab_recent_q;
  for (genvar p = 0; p < 2; p++) begin : gen_memerr
    assign memerr[p] = e4_fault_i[p].valid && e4_fault_i[p].cause == EXC_MEMERR;
    assign memerr_beside_store[p] = memerr[p] && e4_st_i[1-p].valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) dab_recent_q[p] <= '0;
      else dab_recent_q[p] <= {dab_recent_q[p][6:0], e1_mem_i[p].valid && e1_mem_i[p].dab};
    end
  end

  // DMA answers SLVERR on a read beat or a write burst; the debugger's read answers PSLVERR
  logic dma_read_slverr;
  logic dma_write_slverr;
  logic debug_read_err;
  logic debug_write_done;
  assign dma_read_slverr = axi_s_rsp_i.r_valid && axi_s_req_i.r_ready &&
      axi_s_rsp_i.r.resp == AXI_RESP_SLVERR;
  assign dma_write_slverr = axi_s_rsp_i.b_valid && axi_s_req_i.b_ready &&
      axi_s_rsp_i.b.resp == AXI_RESP_SLVERR;
  assign debug_read_err = apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready &&
      !apb_req_i.pwrite && apb_req_i.paddr == DBG_MEMDATA && apb_rsp_i.pslverr;
  assign debug_write_done = apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready &&
      apb_req_i.pwrite && apb_req_i.paddr == DBG_MEMDATA && !apb_rsp_i.pslverr;

  // ECCCTL written by a committed line while DMA requests the memory, a few cycles after a load
  // left E4; the MTS line itself holds no load, because an MTS refetches every younger line
  logic ecc_ctl_write;
  always_comb begin
    ecc_ctl_write = 1'b0;
    for (int i = 0; i < COMMIT_WR_SLOTS; i++) begin
      if (rec_i.valid && rec_i.wr[i].valid && rec_i.wr[i].file == RF_SYS &&
          rec_i.wr[i].index == SR_ECCCTL)
        ecc_ctl_write = 1'b1;
    end
  end

  EccMemerr_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |memerr);
  EccMemerrPort1_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) memerr[1]);
  EccMemerrBothPorts_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &memerr);
  EccMemerrBesideStore_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |memerr_beside_store);
  EccDabMemerr_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (memerr[0] && dab_recent_q[0] != '0) || (memerr[1] && dab_recent_q[1] != '0));
  EccDmaReadSlverr_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dma_read_slverr);
  EccDmaWriteSlverr_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dma_write_slverr);
  EccDebugPslverr_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) debug_read_err);
  EccDebugWriteThenLoad_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  debug_write_done ##[1:$] (e4_ld_i[0].valid || e4_ld_i[1].valid));
  EccEnToggleUnderTraffic_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (e4_ld_i[0].valid || e4_ld_i[1].valid) ##[1:8] (ecc_ctl_write && dma_req_i.valid));
  EccFlagOutputs_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ecc_flags_i[0] && ecc_flags_i[1]);

  // a predicted taken branch whose target line crosses into the next cache line while a
  // refill is in flight between the prediction and the target line
  if (ICACHE_EN) begin : gen_refill
    logic  refill_busy_q;
    logic  armed_q;
    logic  refill_seen_q;
    word_t target_q;
    logic  straddle;
    logic  target_line;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        refill_busy_q <= 1'b0;
        armed_q       <= 1'b0;
        refill_seen_q <= 1'b0;
        target_q      <= '0;
      end else begin
        if (refill_req_i.valid) refill_busy_q <= 1'b1;
        else if (refill_beat_i.valid && refill_beat_i.last) refill_busy_q <= 1'b0;

        if (de_line_i.valid && de_ready_i) begin
          armed_q       <= de_line_i.pred_taken;
          refill_seen_q <= refill_busy_q;
          target_q      <= de_line_i.pred_npc;
        end else if (refill_busy_q) begin
          refill_seen_q <= 1'b1;
        end
      end
    end

    assign straddle = 7'(de_line_i.pc[5:0]) + 7'(de_line_i.count) * 7'd4 > 7'd64;
    assign target_line = de_line_i.valid && de_ready_i && armed_q && de_line_i.pc == target_q;

    TargetStraddleRefill_C :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    target_line && straddle && (refill_seen_q || refill_busy_q));
  end

endmodule

bind smg_core smg_cover_points #(
    .ICACHE_EN(ICACHE_EN)
) u_cover_points (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .e4_st_i        (e4_st),
    .e4_ld_i        (e4_ld),
    .e4_fault_i     (e4_fault),
    .irq_ack_i      (irq_ack),
    .commit_loop_i  (commit_loop),
    .e1_mem_i       (e1_mem),
    .e1_addr_i      (e1_addr),
    .e1_addr_valid_i(e1_addr_valid),
    .e1_wrap_i      ({u_agu_k.u_addr_calc.wrapped != u_agu_k.u_addr_calc.stepped,
                       u_agu_j.u_addr_calc.wrapped != u_agu_j.u_addr_calc.stepped}),
    .port_req_i     (dmem_port_req),
    .dma_req_i      (dma_req),
    .axi_m_req_i    (axi_m_req_o),
    .axi_m_rsp_i    (axi_m_rsp_i),
    .axi_s_req_i    (axi_s_req_i),
    .axi_s_rsp_i    (axi_s_rsp_o),
    .de_line_i      (de_line),
    .de_ready_i     (de_ready),
    .refill_req_i   (refill_req),
    .refill_beat_i  (refill_beat),
    .apb_req_i      (apb_req_i),
    .apb_rsp_i      (apb_rsp_o),
    .rec_i          (u_commit.rec_o),
    .ecc_flags_i    ({ecc_ue_o, ecc_ce_o})
);
