`include "smg_assert.svh"

module smg_core
  import smg_pkg::*;
  import smg_ctrl_pkg::*;
  import smg_mem_pkg::*;
#(
    parameter bit                 FPU_EN      = 1'b1,
    parameter bit                 ICACHE_EN   = 1'b1,
    parameter bit                 DCACHE_EN   = 1'b1,
    // compute blocks, 2 (X and Y) or 4 (X, Y, Z and W)
    parameter int unsigned        BLOCKS      = 2,
    // the build parameters keep the names of the package defaults they override
    /* verilator lint_off VARHIDDEN */
    parameter logic        [31:0] DMEM_BASE   = smg_pkg::DMEM_BASE,
    parameter logic        [31:0] PTCM_BASE   = smg_pkg::PTCM_BASE,
    // memory depths, reduced only for layout trials
    parameter int unsigned        HB_ROWS     = smg_pkg::HB_ROWS,
    parameter int unsigned        PTCM_ROWS   = smg_pkg::PTCM_ROWS,
    parameter int unsigned        ICACHE_SETS = smg_pkg::ICACHE_SETS,
    parameter int unsigned        DCACHE_SETS = smg_pkg::DCACHE_SETS,
    parameter logic        [31:0] DEVICE_BASE = smg_pkg::DEVICE_BASE
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   dbg_rst_ni,
    input  logic     [       31:0] boot_addr_i,
    input  logic     [IRQ_NUM-1:0] irq_i,
    output axi_req_t               axi_m_req_o,
    input  axi_rsp_t               axi_m_rsp_i,
    input  axi_req_t               axi_s_req_i,
    output axi_rsp_t               axi_s_rsp_o,
    input  apb_req_t               apb_req_i,
    output apb_rsp_t               apb_rsp_o,
    output logic                   halted_o,
    output logic                   idle_o,
    output logic                   ecc_ce_o,
    output logic                   ecc_ue_o
);

  logic       core_rst_n;
  logic       port_rst_n;

  // pipeline control

  pipe_ctrl_t ctrl_base;
  pipe_ctrl_t ctrl;
  logic       is_issue;
  logic       is_stall;
  logic       stall_il;
  logic       flush;
  logic       hold;

  always_comb begin
    ctrl = ctrl_base;
    ctrl.is_stall = is_stall;
  end

  // front end

  typedef logic [XLEN-3:0] link_addr_t;

  logic                 halted;
  logic                 imem_req;
  word_t                imem_addr;
  logic                 imem_gnt;
  logic                 imem_rvalid;
  logic         [127:0] imem_rdata;
  logic                 imem_err;
  logic                 imem_flush;
  logic                 icache_inv;
  fetch_line_t          de_line;
  logic                 de_ready;
  redirect_t            e1_redirect;
  redirect_t            e4_redirect;
  btb_update_t          btb_upd;
  logic                 e1_leave;
  loop_fx_t             e1_loop_fx;
  loop_regs_t           e1_loop;
  logic                 commit_line;
  loop_fx_t             commit_loop_fx;
  logic                 commit_call;
  logic                 commit_ret;
  link_addr_t           commit_link;
  logic                 loop_wr;
  logic         [  2:0] loop_wr_idx;
  word_t                loop_wr_data;
  loop_regs_t           commit_loop;
  tcm_req_t             dma_tcm_req;
  logic                 dma_tcm_gnt;
  tcm_rsp_t             dma_tcm_rsp;
  tcm_req_t             dbg_tcm_req;
  logic                 dbg_tcm_gnt;
  tcm_rsp_t             dbg_tcm_rsp;
  refill_req_t          refill_req;
  logic                 refill_gnt;
  refill_beat_t         refill_beat;

  smg_fetch #(
      .ICACHE_EN(ICACHE_EN)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .boot_addr_i     (boot_addr_i),
      .halted_i        (halted),
      .imem_req_o      (imem_req),
      .imem_addr_o     (imem_addr),
      .imem_gnt_i      (imem_gnt),
      .imem_rvalid_i   (imem_rvalid),
      .imem_rdata_i    (imem_rdata),
      .imem_err_i      (imem_err),
      .imem_flush_o    (imem_flush),
      .line_o          (de_line),
      .line_ready_i    (de_ready),
      .e1_redirect_i   (e1_redirect),
      .e1_btb_upd_i    (btb_upd),
      .e4_redirect_i   (e4_redirect),
      .e1_leave_i      (e1_leave),
      .e1_loop_fx_i    (e1_loop_fx),
      .e1_loop_o       (e1_loop),
      .commit_i        (commit_line),
      .commit_loop_fx_i(commit_loop_fx),
      .commit_call_i   (commit_call),
      .commit_ret_i    (commit_ret),
      .commit_link_i   (commit_link),
      .loop_wr_i       (loop_wr),
      .loop_wr_idx_i   (loop_wr_idx),
      .loop_wr_data_i  (loop_wr_data),
      .commit_loop_o   (commit_loop)
  );

  smg_imem #(
      .ICACHE_EN  (ICACHE_EN),
      .PTCM_BASE  (PTCM_BASE),
      .DMEM_BASE  (DMEM_BASE),
      .TCM_ROWS   (PTCM_ROWS),
      .ICACHE_SETS(ICACHE_SETS)
  ) u_imem (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .fetch_req_i   (imem_req),
      .fetch_addr_i  (imem_addr),
      .fetch_gnt_o   (imem_gnt),
      .fetch_rdata_o (imem_rdata),
      .fetch_rvalid_o(imem_rvalid),
      .fetch_err_o   (imem_err),
      .fetch_flush_i (imem_flush),
      .icache_inv_i  (icache_inv),
      .dma_req_i     (dma_tcm_req),
      .dma_gnt_o     (dma_tcm_gnt),
      .dma_rsp_o     (dma_tcm_rsp),
      .dbg_req_i     (dbg_tcm_req),
      .dbg_gnt_o     (dbg_tcm_gnt),
      .dbg_rsp_o     (dbg_tcm_rsp),
      .refill_req_o  (refill_req),
      .refill_gnt_i  (refill_gnt),
      .refill_beat_i (refill_beat)
  );

  // decode, issue and sequencer

  dec_line_t de_dec;
  sb_mask_t  de_src;
  dec_line_t is_line;

  smg_decode #(
      .FPU_EN(FPU_EN),
      .BLOCKS(BLOCKS)
  ) u_decode (
      .clk_i (clk_i),
      .rst_ni(core_rst_n),
      .line_i(de_line),
      .dec_o (de_dec),
      .src_o (de_src)
  );

  logic [1:0] e2_uncached;

  smg_dispatch #(
      .BLOCKS(BLOCKS)
  ) u_dispatch (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .ctrl_i       (ctrl_base),
      .de_valid_i   (de_line.valid),
      .de_line_i    (de_dec),
      .de_src_i     (de_src),
      .de_ready_o   (de_ready),
      .flush_i      (flush),
      .hold_i       (hold),
      .e2_uncached_i(e2_uncached),
      .is_line_o    (is_line),
      .is_issue_o   (is_issue),
      .is_stall_o   (is_stall),
      .stall_il_o   (stall_il)
  );

  flags_t     [BLOCKS+1:0] e1_flags;
  word_t                   e1_seq_j;
  word_t                   e1_seq_k;
  word_t                   e1_link;
  logic                    mispred;
  mem_dec_t   [       1:0] e1_mem;
  ctrl_line_t              e1_line;

  smg_sequencer #(
      .BLOCKS(BLOCKS)
  ) u_sequencer (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .ctrl_i       (ctrl),
      .is_issue_i   (is_issue),
      .is_line_i    (is_line),
      .e1_flags_i   (e1_flags),
      .e1_seq_j_i   (e1_seq_j),
      .e1_seq_k_i   (e1_seq_k),
      .e1_loop_i    (e1_loop),
      .e1_redirect_o(e1_redirect),
      .e1_btb_upd_o (btb_upd),
      .e1_leave_o   (e1_leave),
      .e1_loop_fx_o (e1_loop_fx),
      .e1_link_o    (e1_link),
      .e1_mispred_o (mispred),
      .e1_mem_o     (e1_mem),
      .e1_line_o    (e1_line)
  );

  // compute blocks and address units

  fp_rm_e                                           rm;
  dbg_reg_req_t [         BLOCKS/2-1:0]             dbg_reg_req;
  quad_t        [           BLOCKS-1:0]             e1_xy;
  quad_t        [           BLOCKS-1:0]             e1_peer;
  vec_t         [           BLOCKS-1:0][       1:0] e1_cb_st;
  word_t        [           BLOCKS-1:0][       1:0] e1_cb_ag;
  word_t        [                  1:0][BLOCKS-1:0] e1_ag_cb;
  word_t        [                  1:0]             e1_xfer;
  word_t        [                  1:0]             e1_addr;
  word_t        [                  1:0]             e1_addr_up;
  vec_t         [                  1:0]             e1_ag_st;
  ld_data_t     [                  1:0]             e4_ld;
  ld_data_t     [                  1:0]             e4_ld_pair1;
  ld_data_t     [                  1:0]             e4_ld_next;
  logic         [           BLOCKS+1:0]             e4_flags_we;
  flags_t       [           BLOCKS+1:0]             e4_flags;
  fp_flags_t    [           BLOCKS-1:0]             e4_fflags;
  logic         [           BLOCKS-1:0][       2:0] e4_fma_ops;
  logic         [           BLOCKS-1:0][       3:0] e4_hfma_ops;
  logic         [           BLOCKS-1:0][       3:0] e4_mac_ops;
  logic                                             e4_mfs_valid;
  word_t                                            e4_mfs_data;

  // register file reads of the units while halted
  word_t        [DREG_UNITS+BLOCKS-3:0]             dbg_unit_rdata;

`ifndef SYNTHESIS
  // register writes, accumulator writes and stores for the commit record
  rf_wr_t      [BLOCKS-1:0][3:0] e4_wr_cb;
  rf_wr_t      [       1:0][4:0] e4_wr_ag;
  acc_wr_t     [BLOCKS-1:0]      e4_acc;
  st_rec_t     [       1:0]      e4_st;
  commit_rec_t                   rec;
  logic        [       1:0]      e1_addr_valid;
`endif

  // MOVP partners; the two-block build has none and ties the block to its own unused output
  localparam int unsigned PEER_X = (BLOCKS == 4) ? 2 : 0;
  localparam int unsigned PEER_Y = (BLOCKS == 4) ? 3 : 1;

  smg_cblock #(
      .BLOCK_Y(1'b0),
      .BLOCK  (0),
      .BLOCKS (BLOCKS),
      .FPU_EN (FPU_EN)
  ) u_cblock_x (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .ctrl_i       (ctrl),
      .is_issue_i   (is_issue),
      .is_line_i    (is_line),
      .rm_i         (rm),
      .e1_xy_i      (e1_xy[1]),
      .e1_j_i       (e1_ag_cb[0][0]),
      .e1_k_i       (e1_ag_cb[1][0]),
      .e1_xy_o      (e1_xy[0]),
      .e1_peer_i    (e1_peer[PEER_X]),
      .e1_peer_o    (e1_peer[0]),
      .e1_st_o      (e1_cb_st[0]),
      .e1_ag_o      (e1_cb_ag[0]),
      .e1_flags_o   (e1_flags[32'(FLAG_X)]),
      .e4_ld_i      (e4_ld),
      .e4_flags_we_o(e4_flags_we[32'(FLAG_X)]),
      .e4_flags_o   (e4_flags[32'(FLAG_X)]),
      .e4_fflags_o  (e4_fflags[0]),
      .e4_fma_ops_o (e4_fma_ops[0]),
      .e4_hfma_ops_o(e4_hfma_ops[0]),
      .e4_mac_ops_o (e4_mac_ops[0]),
`ifndef SYNTHESIS
      .e4_wr_o      (e4_wr_cb[0]),
      .e4_acc_o     (e4_acc[0]),
`endif
      .dbg_req_i    (dbg_reg_req[0]),
      .dbg_rdata_o  (dbg_unit_rdata[0])
  );

  smg_cblock #(
      .BLOCK_Y(1'b1),
      .BLOCK  (1),
      .BLOCKS (BLOCKS),
      .FPU_EN (FPU_EN)
  ) u_cblock_y (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .ctrl_i       (ctrl),
      .is_issue_i   (is_issue),
      .is_line_i    (is_line),
      .rm_i         (rm),
      .e1_xy_i      (e1_xy[0]),
      .e1_j_i       (e1_ag_cb[0][1]),
      .e1_k_i       (e1_ag_cb[1][1]),
      .e1_xy_o      (e1_xy[1]),
      .e1_peer_i    (e1_peer[PEER_Y]),
      .e1_peer_o    (e1_peer[1]),
      .e1_st_o      (e1_cb_st[1]),
      .e1_ag_o      (e1_cb_ag[1]),
      .e1_flags_o   (e1_flags[32'(FLAG_Y)]),
      .e4_ld_i      (e4_ld),
      .e4_flags_we_o(e4_flags_we[32'(FLAG_Y)]),
      .e4_flags_o   (e4_flags[32'(FLAG_Y)]),
      .e4_fflags_o  (e4_fflags[1]),
      .e4_fma_ops_o (e4_fma_ops[1]),
      .e4_hfma_ops_o(e4_hfma_ops[1]),
      .e4_mac_ops_o (e4_mac_ops[1]),
`ifndef SYNTHESIS
      .e4_wr_o      (e4_wr_cb[1]),
      .e4_acc_o     (e4_acc[1]),
`endif
      .dbg_req_i    (dbg_reg_req[0]),
      .dbg_rdata_o  (dbg_unit_rdata[1])
  );

  // blocks Z and W, pair 1
  vec_t [1:0] e1_st_z;
  vec_t [1:0] e1_st_w;

  if (BLOCKS == 4) begin : g_pair1
    for (genvar b = 2; b < 4; b++) begin : g_block
      // address-unit moves take pair field 0, so they read X and Y only
      logic unused_ag;

      assign unused_ag = ^e1_cb_ag[b];

      smg_cblock #(
          .BLOCK_Y(b[0]),
          .BLOCK  (b),
          .BLOCKS (BLOCKS),
          .FPU_EN (FPU_EN)
      ) u_cblock (
          .clk_i        (clk_i),
          .rst_ni       (core_rst_n),
          .ctrl_i       (ctrl),
          .is_issue_i   (is_issue),
          .is_line_i    (is_line),
          .rm_i         (rm),
          .e1_xy_i      (e1_xy[b^1]),
          .e1_j_i       (e1_ag_cb[0][b]),
          .e1_k_i       (e1_ag_cb[1][b]),
          .e1_xy_o      (e1_xy[b]),
          .e1_peer_i    (e1_peer[b-2]),
          .e1_peer_o    (e1_peer[b]),
          .e1_st_o      (e1_cb_st[b]),
          .e1_ag_o      (e1_cb_ag[b]),
          .e1_flags_o   (e1_flags[block_flag(b)]),
          .e4_ld_i      (e4_ld_pair1),
          .e4_flags_we_o(e4_flags_we[block_flag(b)]),
          .e4_flags_o   (e4_flags[block_flag(b)]),
          .e4_fflags_o  (e4_fflags[b]),
          .e4_fma_ops_o (e4_fma_ops[b]),
          .e4_hfma_ops_o(e4_hfma_ops[b]),
          .e4_mac_ops_o (e4_mac_ops[b]),
`ifndef SYNTHESIS
          .e4_wr_o      (e4_wr_cb[b]),
          .e4_acc_o     (e4_acc[b]),
`endif
          .dbg_req_i    (dbg_reg_req[1]),
          .dbg_rdata_o  (dbg_unit_rdata[DREG_UNITS+b-2])
      );
    end

    assign e1_st_z = e1_cb_st[2];
    assign e1_st_w = e1_cb_st[3];
  end else begin : g_no_pair1
    logic unused_ld;

    assign e1_st_z   = '0;
    assign e1_st_w   = '0;
    assign unused_ld = ^e4_ld_pair1;
  end

  smg_addr_unit #(
      .UNIT_K(1'b0),
      .BLOCKS(BLOCKS)
  ) u_agu_j (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .ctrl_i         (ctrl),
      .is_issue_i     (is_issue),
      .is_line_i      (is_line),
      .e1_x_i         (e1_cb_ag[0][0]),
      .e1_y_i         (e1_cb_ag[1][0]),
      .e1_xfer_i      (e1_xfer[1]),
      .e1_xfer_o      (e1_xfer[0]),
      .e1_cb_o        (e1_ag_cb[0]),
      .e1_seq_o       (e1_seq_j),
      .e1_flags_o     (e1_flags[32'(FLAG_J)]),
      .e1_addr_o      (e1_addr[0]),
      .e1_addr_up_o   (e1_addr_up[0]),
      .e1_st_o        (e1_ag_st[0]),
      .e1_link_i      (e1_link),
      .e4_ld_i        (e4_ld),
      .e4_ld_next_i   (e4_ld_next),
      .e4_mfs_valid_i (e4_mfs_valid),
      .e4_mfs_data_i  (e4_mfs_data),
      .e4_flags_we_o  (e4_flags_we[32'(FLAG_J)]),
      .e4_flags_o     (e4_flags[32'(FLAG_J)]),
`ifndef SYNTHESIS
      .e1_addr_valid_o(e1_addr_valid[0]),
      .e4_wr_o        (e4_wr_ag[0]),
`endif
      .dbg_req_i      (dbg_reg_req[0]),
      .dbg_rdata_o    (dbg_unit_rdata[2])
  );

  smg_addr_unit #(
      .UNIT_K(1'b1),
      .BLOCKS(BLOCKS)
  ) u_agu_k (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .ctrl_i         (ctrl),
      .is_issue_i     (is_issue),
      .is_line_i      (is_line),
      .e1_x_i         (e1_cb_ag[0][1]),
      .e1_y_i         (e1_cb_ag[1][1]),
      .e1_xfer_i      (e1_xfer[0]),
      .e1_xfer_o      (e1_xfer[1]),
      .e1_cb_o        (e1_ag_cb[1]),
      .e1_seq_o       (e1_seq_k),
      .e1_flags_o     (e1_flags[32'(FLAG_K)]),
      .e1_addr_o      (e1_addr[1]),
      .e1_addr_up_o   (e1_addr_up[1]),
      .e1_st_o        (e1_ag_st[1]),
      .e1_link_i      (e1_link),
      .e4_ld_i        (e4_ld),
      .e4_ld_next_i   (e4_ld_next),
      .e4_mfs_valid_i (1'b0),
      .e4_mfs_data_i  ('0),
      .e4_flags_we_o  (e4_flags_we[32'(FLAG_K)]),
      .e4_flags_o     (e4_flags[32'(FLAG_K)]),
`ifndef SYNTHESIS
      .e1_addr_valid_o(e1_addr_valid[1]),
      .e4_wr_o        (e4_wr_ag[1]),
`endif
      .dbg_req_i      (dbg_reg_req[0]),
      .dbg_rdata_o    (dbg_unit_rdata[3])
  );

  // load-store unit and data memory

  logic                                lsu_e2_wait;
  logic                                lsu_freeze;
  fault_t       [           1:0]       e4_fault;
  logic                                e4_unc_go;
  logic         [           1:0]       e2_external;
  logic                                dc_en;
  logic                                dc_inv;
  logic                                perf_refill;
  logic         [    WP_NUM-1:0][31:0] wp_lo;
  logic         [    WP_NUM-1:0][31:0] wp_hi;
  logic         [    WP_NUM-1:0]       wp_en;
  logic         [    WP_NUM-1:0]       wp_on_load;
  logic         [    WP_NUM-1:0]       wp_on_store;
  logic         [    WP_NUM-1:0]       wp_fault;
  logic         [           1:0]       e4_wp_halt;
  dbg_mem_req_t                        dbg_mem_req;
  logic                                dbg_mem_gnt;
  dbg_mem_rsp_t                        dbg_mem_rsp;
  unc_req_t                            unc_req;
  logic                                unc_gnt;
  unc_rsp_t                            unc_rsp;
  logic                                bank_dma;
  port_req_t    [           1:0]       dmem_port_req;
  hb_vec_t      [           1:0]       dmem_port_gnt;
  row_data_t    [           1:0][ 1:0] dmem_port_rdata;
  logic         [           1:0][ 1:0] dmem_port_rvalid;
  logic                                dmem_port_lost_dma;
  sq_req_t                             dmem_sq_req;
  logic                                dmem_sq_urgent;
  hb_vec_t                             dmem_sq_gnt;
  hb_write_t    [HALF_BANKS-1:0]       dmem_hb_write;
  row_pair_t                           dma_rows;
  logic                                dma_overlap;
  dma_req_t                            dma_req;
  logic                                dma_gnt;
  dma_rsp_t                            dma_rsp;

  // error correction
  ecc_ctrl_t                           ecc_ctrl;
  logic                                init_start;
  logic                                init_busy;
  logic                                init_pend;
  logic                                sweep_pend;
  logic                                sweep_wait;
  logic                                dma_wr_err;
  logic                                sq_empty;
  logic                                e4_exc;
  row_chk_t     [           1:0][ 1:0] dmem_port_rchk;
  ecc_rep_t                            ecc_rep;
  ecc_evt_t     [           2:0]       lsu_ecc_evt;
  ecc_evt_t     [           1:0]       dmem_ecc_evt;
  ecc_evt_t     [  ECC_SRCS-1:0]       ecc_evt;

  assign ecc_evt[ECC_SRC_PORT0] = lsu_ecc_evt[0];
  assign ecc_evt[ECC_SRC_PORT1] = lsu_ecc_evt[1];
  assign ecc_evt[ECC_SRC_DEBUG] = lsu_ecc_evt[2];
  assign ecc_evt[ECC_SRC_DMA] = dmem_ecc_evt[0];
  assign ecc_evt[ECC_SRC_PATROL] = dmem_ecc_evt[1];
  assign sweep_wait = init_pend || sweep_pend;

  smg_lsu #(
      .DMEM_ADDR  (DMEM_BASE),
      .PTCM_ADDR  (PTCM_BASE),
      .DMEM_ROWS  (HB_ROWS),
      .BLOCKS     (BLOCKS),
      .DCACHE_EN  (DCACHE_EN),
      .DCACHE_SETS(DCACHE_SETS),
      .DEVICE_BASE(DEVICE_BASE)
  ) u_lsu (
      .clk_i               (clk_i),
      .rst_ni              (core_rst_n),
      .ctrl_i              (ctrl),
      .ecc_ctrl_i          (ecc_ctrl),
      .sweep_wait_i        (sweep_wait),
      .is_issue_i          (is_issue),
      .is_mem_pair_i       (is_line.mem_pair),
      .e1_mem_i            (e1_mem),
      .e1_addr_i           (e1_addr),
      .e1_addr_up_i        (e1_addr_up),
      .e1_st_x_i           (e1_cb_st[0]),
      .e1_st_y_i           (e1_cb_st[1]),
      .e1_st_z_i           (e1_st_z),
      .e1_st_w_i           (e1_st_w),
      .e1_st_ag_i          (e1_ag_st),
      .e2_wait_o           (lsu_e2_wait),
      .e2_uncached_o       (e2_uncached),
      .e2_external_o       (e2_external),
      .e4_fault_o          (e4_fault),
      .e4_ld_o             (e4_ld),
      .e4_ld_pair1_o       (e4_ld_pair1),
      .e4_ld_next_o        (e4_ld_next),
`ifndef SYNTHESIS
      .e4_st_o             (e4_st),
`endif
      .sq_empty_o          (sq_empty),
      .e4_unc_go_i         (e4_unc_go),
      .e4_exc_i            (e4_exc),
      .dc_en_i             (dc_en),
      .dc_inv_i            (dc_inv),
      .perf_refill_o       (perf_refill),
      .freeze_o            (lsu_freeze),
      .wp_lo_i             (wp_lo),
      .wp_hi_i             (wp_hi),
      .wp_en_i             (wp_en),
      .wp_on_load_i        (wp_on_load),
      .wp_on_store_i       (wp_on_store),
      .wp_fault_i          (wp_fault),
      .e4_wp_halt_o        (e4_wp_halt),
      .dbg_req_i           (dbg_mem_req),
      .dbg_gnt_o           (dbg_mem_gnt),
      .dbg_rsp_o           (dbg_mem_rsp),
      .unc_req_o           (unc_req),
      .unc_gnt_i           (unc_gnt),
      .unc_rsp_i           (unc_rsp),
      .perf_bank_dma_o     (bank_dma),
      .dmem_port_req_o     (dmem_port_req),
      .dmem_port_gnt_i     (dmem_port_gnt),
      .dmem_port_rdata_i   (dmem_port_rdata),
      .dmem_port_rchk_i    (dmem_port_rchk),
      .dmem_port_rvalid_i  (dmem_port_rvalid),
      .dmem_port_lost_dma_i(dmem_port_lost_dma),
      .dmem_sq_req_o       (dmem_sq_req),
      .dmem_sq_urgent_o    (dmem_sq_urgent),
      .dmem_sq_gnt_i       (dmem_sq_gnt),
      .dmem_hb_write_i     (dmem_hb_write),
      .dma_rows_i          (dma_rows),
      .dma_overlap_o       (dma_overlap),
      .ecc_evt_o           (lsu_ecc_evt),
      .ecc_rep_o           (ecc_rep)
  );

  smg_dmem #(
      .DMEM_ROWS(HB_ROWS)
  ) u_dmem (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .port_req_i     (dmem_port_req),
      .port_gnt_o     (dmem_port_gnt),
      .port_rdata_o   (dmem_port_rdata),
      .port_rvalid_o  (dmem_port_rvalid),
      .port_lost_dma_o(dmem_port_lost_dma),
      .sq_req_i       (dmem_sq_req),
      .sq_urgent_i    (dmem_sq_urgent),
      .sq_gnt_o       (dmem_sq_gnt),
      .dma_req_i      (dma_req),
      .dma_overlap_i  (dma_overlap),
      .dma_rows_o     (dma_rows),
      .dma_gnt_o      (dma_gnt),
      .dma_rsp_o      (dma_rsp),
      .hb_write_o     (dmem_hb_write),
      .ecc_ctrl_i     (ecc_ctrl),
      .init_start_i   (init_start),
      .init_busy_o    (init_busy),
      .sweep_pend_o   (sweep_pend),
      .port_rchk_o    (dmem_port_rchk),
      .rep_i          (ecc_rep),
      .ecc_evt_o      (dmem_ecc_evt),
      .dma_wr_err_o   (dma_wr_err)
  );

  smg_dma_slave #(
      .DMEM_ADDR(DMEM_BASE),
      .PTCM_ADDR(PTCM_BASE),
      .DMEM_ROWS(HB_ROWS),
      .TCM_ROWS (PTCM_ROWS)
  ) u_dma (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .port_rst_ni (port_rst_n),
      .axi_req_i   (axi_s_req_i),
      .axi_rsp_o   (axi_s_rsp_o),
      .dma_req_o   (dma_req),
      .dma_gnt_i   (dma_gnt),
      .dma_rsp_i   (dma_rsp),
      .dma_wr_err_i(dma_wr_err),
      .tcm_req_o   (dma_tcm_req),
      .tcm_gnt_i   (dma_tcm_gnt),
      .tcm_rsp_i   (dma_tcm_rsp)
  );

  smg_axi_master u_axi (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .port_rst_ni  (port_rst_n),
      .unc_req_i    (unc_req),
      .unc_gnt_o    (unc_gnt),
      .unc_rsp_o    (unc_rsp),
      .refill_req_i (refill_req),
      .refill_gnt_o (refill_gnt),
      .refill_beat_o(refill_beat),
      .axi_req_o    (axi_m_req_o),
      .axi_rsp_i    (axi_m_rsp_i)
  );

  // commit, interrupts, debug and counters

  logic                                 irq_req;
  logic         [                  5:0] irq_src;
  logic         [                  2:0] irq_prio;
  logic                                 irq_ack;
  logic         [                  5:0] irq_ack_src;
  status_t                              status;
  logic                                 sr_we;
  sysreg_idx_t                          sr_idx;
  word_t                                sr_wdata;
  word_t                                intc_rdata;
  word_t                                perf_rdata;
  word_t                                ecc_rdata;
  logic                                 halt_req;
  logic                                 resume_req;
  logic                                 step_req;
  logic                                 halt_on_reset;
  logic                                 dbg_reset;
  logic         [           BP_NUM-1:0] bp_en;
  word_t        [           BP_NUM-1:0] bp_addr;
  logic                                 dpc_we;
  word_t                                dpc_wdata;
  halt_reason_e                         halt_reason;
  word_t                                dpc;
  logic         [                  7:0] dlevel;
  word_t                                dbg_sys_rdata;
  logic                                 idle;
  logic                                 ev_line;
  logic         [                  2:0] ev_instrs;
  logic                                 ev_stall_wait;
  logic                                 ev_stall_frz;
  logic         [fma_ops_w(BLOCKS)-1:0] ev_fma_ops;
  logic         [mac_ops_w(BLOCKS)-1:0] ev_hfma_ops;
  logic         [mac_ops_w(BLOCKS)-1:0] ev_mac_ops;
  word_t        [         PERF_NUM-1:0] perf_counters;

  smg_commit #(
      .FPU_EN   (FPU_EN),
      .ICACHE_EN(ICACHE_EN),
      .DCACHE_EN(DCACHE_EN),
      .BLOCKS   (BLOCKS),
      .PTCM_BASE(PTCM_BASE)
  ) u_commit (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .boot_addr_i     (boot_addr_i),
      .lsu_freeze_i    (lsu_freeze),
      .lsu_e2_wait_i   (lsu_e2_wait),
      .sq_empty_i      (sq_empty),
      .ctrl_o          (ctrl_base),
      .flush_o         (flush),
      .hold_o          (hold),
      .e1_line_i       (e1_line),
      .e1_redirect_i   (e1_redirect.valid),
      .e2_external_i   (e2_external),
      .e4_fault_i      (e4_fault),
      .e4_wp_halt_i    (e4_wp_halt),
      .e4_unc_go_o     (e4_unc_go),
      .e4_exc_o        (e4_exc),
      .e4_fflags_i     (e4_fflags),
      .e4_flags_we_i   (e4_flags_we),
      .e4_flags_i      (e4_flags),
      .e4_fma_ops_i    (e4_fma_ops),
      .e4_hfma_ops_i   (e4_hfma_ops),
      .e4_mac_ops_i    (e4_mac_ops),
      .e4_mfs_valid_o  (e4_mfs_valid),
      .e4_mfs_data_o   (e4_mfs_data),
      .rm_o            (rm),
`ifndef SYNTHESIS
      .e4_st_i         (e4_st),
      .e4_wr_cb_i      (e4_wr_cb),
      .e4_wr_ag_i      (e4_wr_ag),
      .e4_acc_i        (e4_acc),
      .rec_o           (rec),
`endif
      .e4_redirect_o   (e4_redirect),
      .commit_o        (commit_line),
      .commit_loop_fx_o(commit_loop_fx),
      .commit_call_o   (commit_call),
      .commit_ret_o    (commit_ret),
      .commit_link_o   (commit_link),
      .loop_wr_o       (loop_wr),
      .loop_wr_idx_o   (loop_wr_idx),
      .loop_wr_data_o  (loop_wr_data),
      .commit_loop_i   (commit_loop),
      .icache_inv_o    (icache_inv),
      .dc_en_o         (dc_en),
      .dc_inv_o        (dc_inv),
      .irq_req_i       (irq_req),
      .irq_src_i       (irq_src),
      .irq_prio_i      (irq_prio),
      .irq_ack_o       (irq_ack),
      .irq_ack_src_o   (irq_ack_src),
      .status_o        (status),
      .sr_we_o         (sr_we),
      .sr_idx_o        (sr_idx),
      .sr_wdata_o      (sr_wdata),
      .intc_rdata_i    (intc_rdata),
      .perf_rdata_i    (perf_rdata),
      .ecc_rdata_i     (ecc_rdata),
      .halt_req_i      (halt_req),
      .resume_req_i    (resume_req),
      .step_req_i      (step_req),
      .halt_on_reset_i (halt_on_reset),
      .dbg_reset_i     (dbg_reset),
      .bp_en_i         (bp_en),
      .bp_addr_i       (bp_addr),
      .dpc_we_i        (dpc_we),
      .dpc_wdata_i     (dpc_wdata),
      .halted_o        (halted),
      .halt_reason_o   (halt_reason),
      .dpc_o           (dpc),
      .dlevel_o        (dlevel),
      .dbg_req_i       (dbg_reg_req[0]),
      .dbg_sys_rdata_o (dbg_sys_rdata),
      .idle_o          (idle),
      .ev_line_o       (ev_line),
      .ev_instrs_o     (ev_instrs),
      .ev_stall_wait_o (ev_stall_wait),
      .ev_stall_frz_o  (ev_stall_frz),
      .ev_fma_ops_o    (ev_fma_ops),
      .ev_hfma_ops_o   (ev_hfma_ops),
      .ev_mac_ops_o    (ev_mac_ops)
  );

  smg_intc u_intc (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .irq_i        (irq_i),
      .sr_we_i      (sr_we),
      .sr_idx_i     (sr_idx),
      .sr_wdata_i   (sr_wdata),
      .sr_rdata_o   (intc_rdata),
      .status_i     (status),
      .halted_i     (halted),
      .irq_req_o    (irq_req),
      .irq_src_o    (irq_src),
      .irq_prio_o   (irq_prio),
      .irq_ack_i    (irq_ack),
      .irq_ack_src_i(irq_ack_src)
  );

  smg_perf_counters #(
      .BLOCKS(BLOCKS)
  ) u_perf (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .count_en_i     (!halted),
      .ev_line_i      (ev_line),
      .ev_instrs_i    (ev_instrs),
      .ev_stall_il_i  (stall_il),
      .ev_stall_wait_i(ev_stall_wait),
      .ev_stall_frz_i (ev_stall_frz),
      .ev_bank_dma_i  (bank_dma),
      .ev_mispred_i   (mispred),
      .ev_fma_ops_i   (ev_fma_ops),
      .ev_mac_ops_i   (ev_mac_ops),
      .ev_hfma_ops_i  (ev_hfma_ops),
      .ev_refill_i    (perf_refill),
      .sr_we_i        (sr_we),
      .sr_idx_i       (sr_idx),
      .sr_wdata_i     (sr_wdata),
      .sr_rdata_o     (perf_rdata),
      .counters_o     (perf_counters)
  );

  smg_ecc_ctrl u_ecc_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .wr_i        (sr_we),
      .wr_idx_i    (sr_idx),
      .wr_data_i   (sr_wdata),
      .rd_idx_i    (sr_idx),
      .rd_data_o   (ecc_rdata),
      .ecc_evt_i   (ecc_evt),
      .sq_empty_i  (sq_empty),
      .init_busy_i (init_busy),
      .ecc_ctrl_o  (ecc_ctrl),
      .init_start_o(init_start),
      .init_pend_o (init_pend),
      .ecc_ce_o    (ecc_ce_o),
      .ecc_ue_o    (ecc_ue_o)
  );

  smg_debug #(
      .PTCM_ADDR(PTCM_BASE),
      .TCM_ROWS (PTCM_ROWS),
      .BLOCKS   (BLOCKS)
  ) u_debug (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dbg_rst_ni     (dbg_rst_ni),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .halt_req_o     (halt_req),
      .resume_req_o   (resume_req),
      .step_req_o     (step_req),
      .halt_on_reset_o(halt_on_reset),
      .dbg_reset_o    (dbg_reset),
      .halted_i       (halted),
      .halt_reason_i  (halt_reason),
      .core_idle_i    (idle),
      .dpc_i          (dpc),
      .dlevel_i       (dlevel),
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
      .reg_req_o      (dbg_reg_req),
      .unit_rdata_i   (dbg_unit_rdata),
      .sys_rdata_i    (dbg_sys_rdata),
      .mem_req_o      (dbg_mem_req),
      .mem_gnt_i      (dbg_mem_gnt),
      .mem_rsp_i      (dbg_mem_rsp),
      .tcm_req_o      (dbg_tcm_req),
      .tcm_gnt_i      (dbg_tcm_gnt),
      .tcm_rsp_i      (dbg_tcm_rsp),
      .perf_i         (perf_counters),
      .core_rst_no    (core_rst_n),
      .port_rst_no    (port_rst_n)
  );

  assign halted_o = halted;
  assign idle_o   = idle;

`ifndef SYNTHESIS
  always_comb smg_pkg::core_rst_raw_n = rst_ni;
`endif

  `SMG_ASSERT(addr_with_access_0, e1_mem[0].valid |-> e1_addr_valid[0], clk_i,
              core_rst_n && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(addr_with_access_1, e1_mem[1].valid |-> e1_addr_valid[1], clk_i,
              core_rst_n && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(record_known, !$isunknown(rec.valid), clk_i, core_rst_n && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT_STATIC(blocks_legal, BLOCKS == 2 || BLOCKS == 4)
  `SMG_ASSERT_STATIC(dmem_aligned, DMEM_BASE[17:0] == '0)
  `SMG_ASSERT_STATIC(ptcm_aligned, PTCM_BASE[15:0] == '0)

  // depths are powers of two no larger than the address map allows
  `SMG_ASSERT_STATIC(hb_rows_fit,
                     HB_ROWS >= 2 && HB_ROWS <= smg_pkg::HB_ROWS && (HB_ROWS & (HB_ROWS - 1)) == 0)
  `SMG_ASSERT_STATIC(
      ptcm_rows_fit,
      PTCM_ROWS >= 2 && PTCM_ROWS <= smg_pkg::PTCM_ROWS && (PTCM_ROWS & (PTCM_ROWS - 1)) == 0)
  `SMG_ASSERT_STATIC(
      icache_sets_fit,
      ICACHE_SETS >= 16 && ICACHE_SETS <= 128 && (ICACHE_SETS & (ICACHE_SETS - 1)) == 0)
  `SMG_ASSERT_STATIC(
      dcache_sets_fit,
      DCACHE_SETS >= 2 && DCACHE_SETS <= smg_pkg::DCACHE_SETS && (DCACHE_SETS & (DCACHE_SETS - 1)) == 0)

  // a cache line is either wholly cacheable or wholly device memory
  `SMG_ASSERT_STATIC(device_base_aligned, DEVICE_BASE[4:0] == '0)

endmodule
