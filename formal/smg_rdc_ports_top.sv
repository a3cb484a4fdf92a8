`include "smg_formal.svh"
`include "smg_rdc.svh"

package smg_rdc_ports_pkg;
  import smg_pkg::*;

  // core registers read by the debug unit, two-block build
  typedef struct packed {
    logic                   halted;
    halt_reason_e           reason;
    logic                   idle;
    word_t                  dpc;
    logic [7:0]             dlevel;
    word_t [DREG_UNITS-1:0] unit_rdata;
    word_t                  sys_rdata;
    logic                   mem_gnt;
    dbg_mem_rsp_t           mem_rsp;
    logic                   tcm_gnt;
    tcm_rsp_t               tcm_rsp;
    word_t [PERF_NUM-1:0]   perf;
  } debug_core_t;

endpackage

module smg_rdc_ports_top
  import smg_pkg::*;
  import smg_mem_pkg::*;
  import smg_rdc_ports_pkg::*;
(
    input logic        step_i,
    input logic        clk_i,
    input logic        rst_ni,
    input logic        dbg_rst_ni,
    // APB requester: the values it takes at the next clock edge, and where they are free
    input apb_req_t    apb_d_i,
    input apb_req_t    apb_free_i,
    // AXI peers: the values they take at the next clock edge, and where they are free
    input axi_req_t    axi_s_req_d_i,
    input axi_req_t    axi_s_req_free_i,
    input axi_rsp_t    axi_m_rsp_d_i,
    input axi_rsp_t    axi_m_rsp_free_i,
    // core side, the values taken at the next clock edge
    input logic        dma_gnt_d_i,
    input dma_rsp_t    dma_rsp_d_i,
    input logic        dma_wr_err_d_i,
    input logic        tcm_gnt_d_i,
    input tcm_rsp_t    tcm_rsp_d_i,
    input unc_req_t    unc_req_d_i,
    input refill_req_t refill_req_d_i,
    input debug_core_t debug_core_d_i
);

  // The debug unit makes the core reset and the port reset of both AXI units from rst_ni, as in
  // the core, and its own port reset from dbg_rst_ni.
  logic core_rst_n, port_rst_n, apb_rst_n;

  assign apb_rst_n = u_debug.apb_rst_n;

  // both resets held in the first step
  logic started;

  smg_rdc_step u_step_started (
      .step_i(step_i),
      .d_i   (1'b1),
      .q_o   (started)
  );

  always @* if (!started) assume (!rst_ni && !dbg_rst_ni);

  // the AXI and APB inputs alone, with both resets high after the first step
`ifdef RDC_PORT_INPUTS
  always @* if (started) assume (rst_ni && dbg_rst_ni);
`endif

  // a rising clock edge in this step
  logic clk_prev, edge_now;

  smg_rdc_step u_step_clk (
      .step_i(step_i),
      .d_i   (clk_i),
      .q_o   (clk_prev)
  );

  assign edge_now = clk_i && !clk_prev;

  // AXI peers

  // Both peers are reset by the same rst_ni. Their VALID outputs are flops that it clears at
  // once, and the rest of their outputs is free in every step while it is low. Out of reset
  // every output changes only at a rising clock edge. In the task of the inputs alone every
  // output of both peers is free in every step, so that a register that takes one through
  // logic sees it change between edges.
  axi_req_t axi_s_req, axi_s_req_q;
  axi_rsp_t axi_s_rsp, axi_m_rsp, axi_m_rsp_q;
  axi_req_t axi_m_req;
  logic aw_valid_q, w_valid_q, ar_valid_q, b_valid_q, r_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      ar_valid_q <= 1'b0;
      b_valid_q  <= 1'b0;
      r_valid_q  <= 1'b0;
    end else begin
      aw_valid_q <= axi_s_req_d_i.aw_valid;
      w_valid_q  <= axi_s_req_d_i.w_valid;
      ar_valid_q <= axi_s_req_d_i.ar_valid;
      b_valid_q  <= axi_m_rsp_d_i.b_valid;
      r_valid_q  <= axi_m_rsp_d_i.r_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    axi_s_req_q <= axi_s_req_d_i;
    axi_m_rsp_q <= axi_m_rsp_d_i;
  end

`ifdef RDC_PORT_INPUTS
  assign axi_s_req = axi_s_req_free_i;
  assign axi_m_rsp = axi_m_rsp_free_i;
`else
  always_comb begin
    axi_s_req          = rst_ni ? axi_s_req_q : axi_s_req_free_i;
    axi_s_req.aw_valid = aw_valid_q;
    axi_s_req.w_valid  = w_valid_q;
    axi_s_req.ar_valid = ar_valid_q;
    axi_m_rsp          = rst_ni ? axi_m_rsp_q : axi_m_rsp_free_i;
    axi_m_rsp.b_valid  = b_valid_q;
    axi_m_rsp.r_valid  = r_valid_q;
  end
`endif

  // AXI rules out of reset: a valid is held until its ready with a stable payload, and a burst
  // is one that the specification allows
  function automatic logic burst_legal(axi_ax_t ax);
    logic [12:0] page_end;
    page_end = 13'(ax.addr[11:0] & ~((12'd1 << ax.size) - 12'd1)) +
               13'((13'(ax.len) + 13'd1) << ax.size);
    if (ax.size > 3'd5) return 1'b0;
    if (ax.burst == AXI_BURST_INCR) return page_end <= 13'h1000;
    if (ax.burst == AXI_BURST_WRAP)
      return ax.len inside {8'd1, 8'd3, 8'd7, 8'd15} &&
             (ax.addr & ((word_t'(1) << ax.size) - word_t'(1))) == '0;
    return ax.burst == AXI_BURST_FIXED && ax.len < 8'd16;
  endfunction

  always @* begin
    if (rst_ni) begin
      if (axi_s_req.aw_valid && !axi_s_rsp.aw_ready)
        AwHeld_M : assume (axi_s_req_d_i.aw_valid && axi_s_req_d_i.aw == axi_s_req.aw);
      if (axi_s_req.w_valid && !axi_s_rsp.w_ready)
        WHeld_M : assume (axi_s_req_d_i.w_valid && axi_s_req_d_i.w == axi_s_req.w);
      if (axi_s_req.ar_valid && !axi_s_rsp.ar_ready)
        ArHeld_M : assume (axi_s_req_d_i.ar_valid && axi_s_req_d_i.ar == axi_s_req.ar);
      if (axi_m_rsp.b_valid && !axi_m_req.b_ready)
        BHeld_M : assume (axi_m_rsp_d_i.b_valid && axi_m_rsp_d_i.b == axi_m_rsp.b);
      if (axi_m_rsp.r_valid && !axi_m_req.r_ready)
        RHeld_M : assume (axi_m_rsp_d_i.r_valid && axi_m_rsp_d_i.r == axi_m_rsp.r);
    end
    AwLegal_M : assume (!axi_s_req_d_i.aw_valid || burst_legal(axi_s_req_d_i.aw));
    ArLegal_M : assume (!axi_s_req_d_i.ar_valid || burst_legal(axi_s_req_d_i.ar));
  end

  // APB requester

  // The requester is reset by the same dbg_rst_ni. PSEL and PENABLE are flops that it clears at
  // once, and the rest of its outputs is free in every step while it is low. Out of reset every
  // output changes only at a rising clock edge. In the task of the inputs alone every output is
  // free in every step.
  apb_req_t apb_req, apb_req_q;
  apb_rsp_t apb_rsp;
  logic psel_q, penable_q;

  always_ff @(posedge clk_i or negedge dbg_rst_ni) begin
    if (!dbg_rst_ni) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
    end else begin
      psel_q    <= apb_d_i.psel;
      penable_q <= apb_d_i.penable;
    end
  end

  always_ff @(posedge clk_i) apb_req_q <= apb_d_i;

`ifdef RDC_PORT_INPUTS
  assign apb_req = apb_free_i;
`else
  always_comb begin
    apb_req         = dbg_rst_ni ? apb_req_q : apb_free_i;
    apb_req.psel    = psel_q;
    apb_req.penable = penable_q;
  end
`endif

  // APB rules out of reset: a setup phase is followed by its access phase, which is held with
  // its address and data until PREADY
  always @* begin
    if (dbg_rst_ni) begin
      if (apb_req.psel && (!apb_req.penable || !apb_rsp.pready))
        ApbHeld_M :
        assume (apb_d_i.psel && apb_d_i.penable && apb_d_i.paddr == apb_req.paddr &&
                apb_d_i.pwrite == apb_req.pwrite && apb_d_i.pwdata == apb_req.pwdata);
      if (!apb_req.psel || (apb_req.penable && apb_rsp.pready))
        ApbSetupFirst_M : assume (!apb_d_i.penable);
    end
  end

  // core side

  // The memories, the arbiters and the requesters are registers cleared by the core reset,
  // and a memory grants only a request.
  dma_rsp_t dma_rsp_q;
  tcm_rsp_t tcm_rsp_q;
  unc_req_t unc_req_q;
  refill_req_t refill_req_q;
  logic dma_gnt_q, dma_wr_err_q, tcm_gnt_q;

  debug_core_t debug_core_q;

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      debug_core_q <= '0;
      dma_gnt_q    <= 1'b0;
      dma_rsp_q    <= '0;
      dma_wr_err_q <= 1'b0;
      tcm_gnt_q    <= 1'b0;
      tcm_rsp_q    <= '0;
      unc_req_q    <= '0;
      refill_req_q <= '0;
    end else begin
      debug_core_q <= debug_core_d_i;
      dma_gnt_q    <= dma_gnt_d_i;
      dma_rsp_q    <= dma_rsp_d_i;
      dma_wr_err_q <= dma_wr_err_d_i;
      tcm_gnt_q    <= tcm_gnt_d_i;
      tcm_rsp_q    <= tcm_rsp_d_i;
      unc_req_q    <= unc_req_d_i;
      refill_req_q <= refill_req_d_i;
    end
  end

  // debug unit
  dbg_reg_req_t [0:0] reg_req;
  dbg_mem_req_t mem_req;
  tcm_req_t dbg_tcm_req;
  logic halt_req, resume_req, step_req, halt_on_reset, dbg_reset, dpc_we;
  word_t dpc_wdata;
  logic [BP_NUM-1:0] bp_en;
  word_t [BP_NUM-1:0] bp_addr;
  logic [WP_NUM-1:0][31:0] wp_lo, wp_hi;
  logic [WP_NUM-1:0] wp_en, wp_on_load, wp_on_store, wp_fault;

  smg_debug u_debug (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dbg_rst_ni     (dbg_rst_ni),
      .apb_req_i      (apb_req),
      .apb_rsp_o      (apb_rsp),
      .halt_req_o     (halt_req),
      .resume_req_o   (resume_req),
      .step_req_o     (step_req),
      .halt_on_reset_o(halt_on_reset),
      .dbg_reset_o    (dbg_reset),
      .halted_i       (debug_core_q.halted),
      .halt_reason_i  (debug_core_q.reason),
      .core_idle_i    (debug_core_q.idle),
      .dpc_i          (debug_core_q.dpc),
      .dlevel_i       (debug_core_q.dlevel),
      .dpc_we_o       (dpc_we),
      .dpc_wdata_o    (dpc_wdata),
      .bp_en_o        (bp_en),
      .bp_addr_o      (bp_addr),
      .wp_lo_o        (wp_lo),
      .wp_hi_o        (wp_hi),
      .wp_en_o        (wp_en),
      .wp_on_load_o   (wp_on_load),
      .wp_on_store_o  (wp_on_store),
      .wp_fault_o     (wp_fault),
      .reg_req_o      (reg_req),
      .unit_rdata_i   (debug_core_q.unit_rdata),
      .sys_rdata_i    (debug_core_q.sys_rdata),
      .mem_req_o      (mem_req),
      .mem_gnt_i      (mem_req.valid && debug_core_q.mem_gnt),
      .mem_rsp_i      (debug_core_q.mem_rsp),
      .tcm_req_o      (dbg_tcm_req),
      .tcm_gnt_i      (dbg_tcm_req.valid && debug_core_q.tcm_gnt),
      .tcm_rsp_i      (debug_core_q.tcm_rsp),
      .perf_i         (debug_core_q.perf),
      .core_rst_no    (core_rst_n),
      .port_rst_no    (port_rst_n)
  );

  // port units
  dma_req_t dma_req;
  tcm_req_t tcm_req;
  logic unc_gnt, refill_gnt;
  unc_rsp_t unc_rsp;
  refill_beat_t refill_beat;

  smg_dma_slave u_dma (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .port_rst_ni (port_rst_n),
      .axi_req_i   (axi_s_req),
      .axi_rsp_o   (axi_s_rsp),
      .dma_req_o   (dma_req),
      .dma_gnt_i   (dma_req.valid && dma_gnt_q),
      .dma_rsp_i   (dma_rsp_q),
      .dma_wr_err_i(dma_wr_err_q),
      .tcm_req_o   (tcm_req),
      .tcm_gnt_i   (tcm_req.valid && tcm_gnt_q),
      .tcm_rsp_i   (tcm_rsp_q)
  );

  smg_axi_master u_axi (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .port_rst_ni  (port_rst_n),
      .unc_req_i    (unc_req_q),
      .unc_gnt_o    (unc_gnt),
      .unc_rsp_o    (unc_rsp),
      .refill_req_i (refill_req_q),
      .refill_gnt_o (refill_gnt),
      .refill_beat_o(refill_beat),
      .axi_req_o    (axi_m_req),
      .axi_rsp_i    (axi_m_rsp)
  );

  // handshakes refused from the assertion until the port reset is released
  always @* begin
    if (!rst_ni || !port_rst_n) begin
      SlaveRefuses_P :
      assert (!axi_s_rsp.aw_ready && !axi_s_rsp.w_ready && !axi_s_rsp.ar_ready &&
              !axi_s_rsp.b_valid && !axi_s_rsp.r_valid);
      MasterRefuses_P :
      assert (!axi_m_req.ar_valid && !axi_m_req.aw_valid && !axi_m_req.w_valid &&
              !axi_m_req.r_ready && !axi_m_req.b_ready);
    end
    if (!dbg_rst_ni || !apb_rst_n) ApbRefuses_P : assert (!apb_rsp.pready && !apb_rsp.pslverr);
  end

  // The cover task starts from a cleared core and shows that the environment reaches the
  // assertion in mid-transfer at both ports and the release after it.
`ifdef RDC_PORT_COVER
  always @* if (!started) assume (!core_rst_n && !u_debug.dbg_early_n);
`endif

  logic rst_prev, w_taken_prev, read_prev, master_prev, cut_seen;

  smg_rdc_step #(
      .WIDTH(5)
  ) u_step_cover (
      .step_i(step_i),
      .d_i({
        rst_ni,
        axi_s_req.w_valid && axi_s_rsp.w_ready,
        dma_req.valid && !dma_req.write,
        axi_m_req.ar_valid || axi_m_req.w_valid,
        cut_seen || (rst_prev && !rst_ni && w_taken_prev)
      }),
      .q_o({rst_prev, w_taken_prev, read_prev, master_prev, cut_seen})
  );

  always @* begin
    if (started && rst_prev && !rst_ni) begin
      CutWrite_C : cover (w_taken_prev);
      CutRead_C : cover (read_prev);
      CutMaster_C : cover (master_prev);
    end
    Released_C : cover (cut_seen && port_rst_n);
  end

  // the same at the APB port: dbg_rst_ni falls in the setup phase of a write while the port is
  // out of reset, and in the access phase of one that the port has taken
  logic dbg_rst_prev, apb_setup_prev, apb_access_prev, apb_cut_seen;

  smg_rdc_step #(
      .WIDTH(4)
  ) u_step_apb_cover (
      .step_i(step_i),
      .d_i({
        dbg_rst_ni,
        apb_req.psel && !apb_req.penable && apb_req.pwrite && apb_rst_n,
        apb_req.psel && apb_req.penable && apb_req.pwrite && u_debug.u_apb_port.busy_q,
        apb_cut_seen || (dbg_rst_prev && !dbg_rst_ni && (apb_setup_prev || apb_access_prev))
      }),
      .q_o({dbg_rst_prev, apb_setup_prev, apb_access_prev, apb_cut_seen})
  );

  always @* begin
    if (started && dbg_rst_prev && !dbg_rst_ni) begin
      CutApbSetup_C : cover (apb_setup_prev);
      CutApbAccess_C : cover (apb_access_prev);
    end
    ApbReleased_C : cover (apb_cut_seen && apb_rst_n);
  end

  // outputs toward the core
  `RDC_STABLE(DmaRequest_P, dma_req)
  `RDC_STABLE(TcmRequest_P, tcm_req)
  `RDC_STABLE(UncGrant_P, unc_gnt)
  `RDC_STABLE(UncAnswer_P, unc_rsp)
  `RDC_STABLE(RefillGrant_P, refill_gnt)
  `RDC_STABLE(RefillBeat_P, refill_beat)
  `RDC_STABLE(DebugRunControl_P, {halt_req, resume_req, step_req, halt_on_reset, dbg_reset, dpc_we,
                                  dpc_wdata})
  `RDC_STABLE(DebugSettings_P, {bp_en, bp_addr, wp_lo, wp_hi, wp_en, wp_on_load, wp_on_store,
                                wp_fault})
  `RDC_STABLE(DebugAccess_P, {reg_req, mem_req, dbg_tcm_req})

  // Inputs of the core-reset registers beyond the first stage. The first stage takes port-layer
  // outputs: the address queues, the write burst, the write queue and the read reservation
  // count of the DMA slave, and the response stage of the AXI master.
  `RDC_STABLE_H(MemoryPort_P, {u_dma.take_read, u_dma.wq_pop, u_dma.port_done, u_dma.r_beat,
                               u_dma.wq_head, u_dma.rb_load, u_dma.ar_head})
  `RDC_STABLE_H(ReadPipe_P, {u_dma.rd_done, u_dma.issue_tag, u_dma.tcm_rd_issue,
                             u_dma.tcm_rsp_i.valid})
  `RDC_STABLE_H(TcmTags_P, {
                u_dma.u_tcm_tags.push_i, u_dma.u_tcm_tags.pop_i, u_dma.u_tcm_tags.data_i})
  `RDC_STABLE_H(WriteTrack_P, {u_dma.wr_now, u_dma.b_push, u_dma.burst_err})
  `RDC_STABLE_H(AxiBusy_P, {u_axi.unc_gnt_o, u_axi.refill_go, u_axi.unc_valid_q,
                            u_axi.beat_valid_q, u_axi.beat_last_q})

  // The same for the debug-reset registers. Its first stage is the command registers, which take
  // the request from the APB port layer.
  `RDC_STABLE_H(DebugTransfer_P, {u_debug.setup, u_debug.state_d, u_debug.err_d,
                                  u_debug.cmd_write_q, u_debug.cmd_addr_q, u_debug.cmd_wdata_q})
  `RDC_STABLE_H(DebugCommit_P, {u_debug.commit_write, u_debug.go_halt, u_debug.go_step,
                                u_debug.go_resume, u_debug.stopped})

  // The first stage may take a changing port-layer output at the assertion, but never an AXI
  // input.
`ifdef RDC_PORT_INPUTS
  `RDC_STABLE_H(AddressQueues_P, {u_dma.u_aw_fifo.push_i, u_dma.u_aw_fifo.pop_i,
                                  u_dma.u_aw_fifo.data_i, u_dma.u_ar_fifo.push_i,
                                  u_dma.u_ar_fifo.pop_i, u_dma.u_ar_fifo.data_i})
  `RDC_STABLE_H(WriteBurst_P, {u_dma.wb_load, u_dma.aw_head, u_dma.w_take, u_dma.u_wq.push_i,
                               u_dma.u_wq.pop_i, u_dma.u_wq.data_i})
  `RDC_STABLE_H(ReadRoom_P, {u_dma.take_read, u_dma.r_freed_q})
  `RDC_STABLE_H(AxiFirstStage_P, {u_axi.in_unc_q, u_axi.in_unc_err_q, u_axi.in_beat_q,
                                  u_axi.in_beat_last_q, u_axi.in_beat_err_q, u_axi.in_data_q})
  `RDC_STABLE_H(ApbFirstStage_P, {u_debug.port_valid, u_debug.port_write, u_debug.port_addr,
                                  u_debug.port_wdata})
`endif

  // The buffers' depths are parameters inside the DMA slave, so their entries are checked up to
  // a bound that is itself asserted.
  localparam int unsigned ENTRIES_MAX = 16;
  logic r_entries_clear, b_entries_clear;

  always_comb begin
    r_entries_clear = 1'b1;
    b_entries_clear = 1'b1;
    for (int i = 0; i < ENTRIES_MAX; i++) begin
      if (i < u_dma.u_r_fifo.DEPTH && u_dma.u_r_fifo.entry_q[i] != '0) r_entries_clear = 1'b0;
      if (i < u_dma.u_b_fifo.DEPTH && u_dma.u_b_fifo.entry_q[i] != '0) b_entries_clear = 1'b0;
    end
  end

  always @* begin
    BufferBound_P :
    assert (u_dma.u_r_fifo.DEPTH <= ENTRIES_MAX && u_dma.u_b_fifo.DEPTH <= ENTRIES_MAX);
  end

  // registers of the port layer, cleared while the port reset is low
  always @* begin
    if (!port_rst_n) begin
      DmaSlices_P :
      assert (!u_dma.u_aw_slice.ready_q && !u_dma.u_aw_slice.head_valid_q &&
              !u_dma.u_aw_slice.skid_valid_q && u_dma.u_aw_slice.head_q == '0 &&
              u_dma.u_aw_slice.skid_q == '0 && !u_dma.u_ar_slice.ready_q &&
              !u_dma.u_ar_slice.head_valid_q && !u_dma.u_ar_slice.skid_valid_q &&
              u_dma.u_ar_slice.head_q == '0 && u_dma.u_ar_slice.skid_q == '0 &&
              !u_dma.u_w_slice.ready_q && !u_dma.u_w_slice.head_valid_q &&
              !u_dma.u_w_slice.skid_valid_q && u_dma.u_w_slice.head_q == '0 &&
              u_dma.u_w_slice.skid_q == '0);
      DmaCounts_P :
      assert (u_dma.wr_txn_q == '0 && u_dma.rd_txn_q == '0 && !u_dma.last_slot_q &&
              !u_dma.read_turn_q && !u_dma.r_freed_q);
      DmaAnswers_P :
      assert (u_dma.u_r_fifo.count_q == '0 && u_dma.u_r_fifo.rd_q == '0 &&
              u_dma.u_r_fifo.wr_q == '0 && r_entries_clear && !u_dma.r_out_valid_q &&
              u_dma.r_out_q == '0 && u_dma.u_b_fifo.count_q == '0 &&
              u_dma.u_b_fifo.rd_q == '0 && u_dma.u_b_fifo.wr_q == '0 && b_entries_clear &&
              !u_dma.b_out_valid_q && u_dma.b_out_q == '0);
      AxiChannels_P :
      assert (!u_axi.ar_valid_q && !u_axi.aw_valid_q && !u_axi.w_valid_q && u_axi.ar_q == '0 &&
              u_axi.aw_q == '0 && u_axi.w_q == '0 && !u_axi.data_slot_q &&
              !u_axi.refill_slot_q && u_axi.data_slot_ax_q == '0 &&
              u_axi.refill_slot_ax_q == '0);
      AxiCapture_P :
      assert (!u_axi.ready_q && !u_axi.open_data_q && !u_axi.open_write_q &&
              !u_axi.open_refill_q && !u_axi.refill_second_q && !u_axi.in_unc_q &&
              !u_axi.in_unc_err_q && !u_axi.in_beat_q && !u_axi.in_beat_last_q &&
              !u_axi.in_beat_err_q && u_axi.in_data_q == '0);
    end
    if (!apb_rst_n) begin
      ApbPort_P :
      assert (!u_debug.u_apb_port.busy_q && !u_debug.u_apb_port.req_valid_q &&
              !u_debug.u_apb_port.req_write_q && u_debug.u_apb_port.req_addr_q == '0 &&
              u_debug.u_apb_port.req_wdata_q == '0 && !u_debug.u_apb_port.pready_q &&
              !u_debug.u_apb_port.pslverr_q && u_debug.u_apb_port.prdata_q == '0);
    end
  end

endmodule
