`include "smg_assert.svh"

module smg_mac_unit
  import smg_pkg::*;
  import smg_mac_pkg::*;
#(
    parameter bit FPU_EN = 1'b1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  pipe_ctrl_t               ctrl_i,
    input  logic                     e1_valid_i,
    input  mac_dec_t                 e1_op_i,
    input  mac_ctl_t                 e1_ctl_i,
    input  quad_t                    e1_a_i,
    input  quad_t                    e1_b_i,
    input  quad_t                    e1_c_i,
    input  fp_rm_e                   e1_rm_i,
    output logic                     e4_rf_we_o,
    output cb_idx_t                  e4_rd_o,
    output grp_size_e                e4_sz_o,
    output quad_t                    e4_data_o,
    output logic                     e4_flags_we_o,
    output flags_t                   e4_flags_o,
    output fp_flags_t                e4_fflags_o,
`ifndef SYNTHESIS
    output acc_wr_t                  e4_acc_o,
`endif
    output logic       [        2:0] e4_fma_ops_o,
    output logic       [        3:0] e4_hfma_ops_o,
    output logic       [        3:0] e4_mac_ops_o,
    output acc_t       [ACC_NUM-1:0] acc_o,
    input  logic                     dbg_acc_we_i,
    input  logic       [        2:0] dbg_acc_idx_i,
    input  acc_t                     dbg_acc_data_i
);

  // E1 control, decoded in IS but for the rounding mode, which is read in E1

  mac_ctl_t e1_ctl;

  always_comb begin
    e1_ctl = e1_ctl_i;
    e1_ctl.fpc.rm = e1_rm_i;
  end

  // stage control

  logic e2_advance;
  logic e2_valid_q;
  logic e3_valid_q;
  logic e4_valid_q;
  mac_dec_t e2_op_q;
  mac_dec_t e3_op_q;
  mac_dec_t e4_op_q;
  mac_ctl_t e2_ctl_q;
  mac_ctl_t e3_ctl_q;
  mac_ctl_t e4_ctl_q;

  assign e2_advance = !ctrl_i.freeze && !ctrl_i.e2_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      e3_valid_q <= 1'b0;
      e4_valid_q <= 1'b0;
      e2_op_q <= '0;
      e3_op_q <= '0;
      e4_op_q <= '0;
      e2_ctl_q <= '0;
      e3_ctl_q <= '0;
      e4_ctl_q <= '0;
    end else begin
      if (e2_advance) begin
        e2_valid_q <= e1_valid_i && !ctrl_i.kill[0];
        if (e1_valid_i) begin
          e2_op_q  <= e1_op_i;
          e2_ctl_q <= e1_ctl;
        end
      end else if (ctrl_i.kill[1]) begin
        e2_valid_q <= 1'b0;
      end

      if (!ctrl_i.freeze) begin
        e3_valid_q <= e2_valid_q && !ctrl_i.kill[1] && !ctrl_i.e2_wait;
        if (e2_valid_q && !ctrl_i.e2_wait) begin
          e3_op_q  <= e2_op_q;
          e3_ctl_q <= e2_ctl_q;
        end
      end else if (ctrl_i.kill[2]) begin
        e3_valid_q <= 1'b0;
      end

      if (!ctrl_i.freeze) begin
        e4_valid_q <= e3_valid_q && !ctrl_i.kill[2];
        if (e3_valid_q) begin
          e4_op_q  <= e3_op_q;
          e4_ctl_q <= e3_ctl_q;
        end
      end
    end
  end

  logic [3:0] e3_words;
  logic [3:0] e4_words;

  assign e3_words = grp_count(e3_op_q.sz);
  assign e4_words = grp_count(e4_op_q.sz);

  // FP lanes

  quad_t fp_result;
  fp_flags_t [FP_LANES-1:0] lane_fflags;
  flags_t [FP_LANES-1:0] lane_cmp;

  if (FPU_EN) begin : g_fpu
    logic fp_e2_load;
    logic fp_e3_load;

    assign fp_e2_load = e2_advance && e1_valid_i && e1_ctl.fp;
    assign fp_e3_load = !ctrl_i.freeze && !ctrl_i.e2_wait && e2_valid_q && e2_ctl_q.fp;

    for (genvar l = 0; l < FP_LANES; l++) begin : g_lane
      smg_fma_lane u_lane (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .e2_load_i  (fp_e2_load),
          .e3_load_i  (fp_e3_load),
          .e3_valid_i (e3_valid_q && e3_ctl_q.fp && 4'(l) < e3_words),
          .e1_ctl_i   (e1_ctl.fpc),
          .e2_half_i  (e2_ctl_q.fpc.half),
          .e3_kind_i  (e3_ctl_q.fpc.kind),
          .e3_half_i  (e3_ctl_q.fpc.half),
          .e3_hc_i    (e3_ctl_q.fpc.hc),
          .e3_rm_i    (e3_ctl_q.fpc.rm),
          .e1_a_i     (e1_a_i[l]),
          .e1_b_i     (e1_ctl.fpc.bcast ? e1_b_i[0] : e1_b_i[l]),
          .e1_c_i     (e1_c_i[l]),
          .e3_result_o(fp_result[l]),
          .e3_fflags_o(lane_fflags[l]),
          .e3_cmp_o   (lane_cmp[l])
      );
    end
  end else begin : g_no_fpu
    assign fp_result = '0;
    assign lane_fflags = '0;
    assign lane_cmp = '0;

    logic unused_fp;
    assign unused_fp = ^{e1_c_i, e1_rm_i};

    `SMG_ASSERT(E1NoFpOp, e1_valid_i |-> !e1_ctl.fp)
  end

  // 16-bit MACs and accumulators

  logic im_e2_load;
  logic im_e3_load;
  logic im_e4_load;
  logic [ACC_NUM-1:0] e4_acc_we;
  logic [ACC_NUM-1:0] e4_acc_fwd_q;
  quad_t acc_result;
`ifndef SYNTHESIS
  acc_t [ACC_NUM-1:0] e4_acc_data;
`endif

  assign im_e2_load = e2_advance && e1_valid_i && (e1_ctl.imac || e1_ctl.imc.accwr);
  assign im_e3_load = !ctrl_i.freeze && !ctrl_i.e2_wait && e2_valid_q &&
                      (e2_ctl_q.imac || e2_ctl_q.imc.accwr);
  assign im_e4_load = !ctrl_i.freeze && e3_valid_q && e3_ctl_q.acc_mask != '0;
  assign e4_acc_we = e4_valid_q ? e4_ctl_q.acc_mask : '0;

  // E3 takes its accumulator from E4 by this copy of e4_acc_we, registered with E4 so
  // that the select does not wait for the valid bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e4_acc_fwd_q <= '0;
    end else if (!ctrl_i.freeze) begin
      e4_acc_fwd_q <= e3_valid_q && !ctrl_i.kill[2] ? e3_ctl_q.acc_mask : '0;
    end
  end

  smg_imac u_imac (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .e2_load_i     (im_e2_load),
      .e3_load_i     (im_e3_load),
      .e4_load_i     (im_e4_load),
      .e1_ctl_i      (e1_ctl.imc),
      .e1_mul_i      (e1_ctl.mul),
      .e2_ctl_i      (e2_ctl_q.imc),
      .e3_ctl_i      (e3_ctl_q.imc),
      .e2_acc_mask_i (e2_ctl_q.acc_mask),
      .e2_acc_base_i (e2_op_q.rd[2:0]),
      .e3_read_base_i(e3_op_q.rs1[2:0]),
      .e1_a_i        (e1_a_i),
      .e1_b_i        (e1_b_i),
      .e4_acc_we_i   (e4_acc_we),
      .e4_acc_fwd_i  (e4_acc_fwd_q),
      .commit_i      (ctrl_i.commit),
      .dbg_acc_we_i  (dbg_acc_we_i),
      .dbg_acc_idx_i (dbg_acc_idx_i),
      .dbg_acc_data_i(dbg_acc_data_i),
      .e3_result_o   (acc_result),
`ifndef SYNTHESIS
      .e4_acc_data_o (e4_acc_data),
`endif
      .acc_o         (acc_o)
  );

  // E3 merge into the E4 result

  // FP rounding completes in E3, so the E4 outputs come straight from flip-flops

  logic [FP_LANES-1:0] e3_lane_active;
  fp_flags_t e3_fflags;
  flags_t e3_flags;

  always_comb begin
    e3_fflags = '0;
    e3_flags  = '{eq: 1'b1, lt: 1'b1, le: 1'b1, un: 1'b0};
    for (int l = 0; l < FP_LANES; l++) begin
      e3_lane_active[l] = 4'(l) < e3_words;
      if (e3_lane_active[l]) begin
        e3_fflags   = e3_fflags | lane_fflags[l];
        e3_flags.eq = e3_flags.eq && lane_cmp[l].eq;
        e3_flags.lt = e3_flags.lt && lane_cmp[l].lt;
        e3_flags.le = e3_flags.le && lane_cmp[l].le;
        e3_flags.un = e3_flags.un || lane_cmp[l].un;
      end
    end
    if (!e3_ctl_q.fp) e3_fflags = '0;
  end

  quad_t e4_data_q;
  fp_flags_t e4_fflags_q;
  flags_t e4_flags_q;

  always_ff @(posedge clk_i) begin
    if (!ctrl_i.freeze && e3_valid_q) begin
      e4_data_q   <= e3_ctl_q.fp ? fp_result : acc_result;
      e4_fflags_q <= e3_fflags;
      e4_flags_q  <= e3_flags;
    end
  end

  // E4 outputs

  assign e4_rf_we_o = e4_valid_q && e4_ctl_q.rf_we;
  assign e4_rd_o = e4_op_q.rd;
  assign e4_sz_o = e4_op_q.sz;
  assign e4_data_o = e4_data_q;
  assign e4_flags_we_o = e4_valid_q && e4_ctl_q.flags_we;
  assign e4_flags_o = e4_flags_q;
  assign e4_fflags_o = e4_valid_q ? e4_fflags_q : '0;
`ifndef SYNTHESIS
  assign e4_acc_o.mask = e4_acc_we;
  assign e4_acc_o.data = e4_acc_data;
`endif

  always_comb begin
    e4_fma_ops_o  = '0;
    e4_hfma_ops_o = '0;
    e4_mac_ops_o  = '0;
    if (e4_valid_q && e4_ctl_q.fma) e4_fma_ops_o = 3'(e4_words);
    if (e4_valid_q && e4_ctl_q.hfma) e4_hfma_ops_o = e4_words << 1;
    if (e4_valid_q && e4_ctl_q.imac)
      e4_mac_ops_o = e4_ctl_q.imc.cplx ? e4_words << 2 : e4_words << 1;
  end

  logic unused_op;
  assign unused_op = ^{e2_op_q, e3_op_q, e4_op_q, e4_ctl_q, ctrl_i.is_stall};

  // checks

`ifndef SYNTHESIS
  logic [3:0] e1_words;
  logic [3:0] e1_lanes;
  quad_t e4_data_active;
  logic [3:0] e1_acc_span;
  logic [3:0] e1_read_span;
  logic [2:0] e1_acc_align;
  logic [2:0] e1_read_align;

  always_comb begin
    for (int k = 0; k < 4; k++) e4_data_active[k] = 4'(k) < e4_words ? e4_data_q[k] : '0;
  end

  assign e1_words = grp_count(e1_op_i.sz);
  assign e1_lanes = e1_words << 1;
  assign e1_acc_span = e1_ctl.imac ? e1_lanes : e1_words;
  assign e1_read_span = e1_op_i.op inside {MAC_EXTR_H, MAC_EXTT_H} ? e1_lanes : e1_words;
  assign e1_acc_align = e1_op_i.rd[2:0] & 3'(e1_acc_span - 4'd1);
  assign e1_read_align = e1_op_i.rs1[2:0] & 3'(e1_read_span - 4'd1);
`endif

  `SMG_ASSERT_KNOWN(CtrlKnown, {ctrl_i, e1_valid_i, dbg_acc_we_i})
  `SMG_ASSERT_KNOWN(ValidKnown, {e2_valid_q, e3_valid_q, e4_valid_q})
  `SMG_ASSERT(E1OpKnown, e1_valid_i |-> !$isunknown({e1_op_i, e1_rm_i}))
  `SMG_ASSERT(E1NoOctet, e1_valid_i |-> e1_op_i.sz != SZ_OCTET)
  `SMG_ASSERT(E1ComplexSize,
              e1_valid_i && e1_ctl.imc.cplx |-> e1_op_i.sz inside {SZ_SINGLE, SZ_PAIR})
  `SMG_ASSERT(
      E1Decoded,
      e1_valid_i |-> e1_op_i.op inside {[MAC_FADD : MAC_ACCRD_L], [MAC_FADD_HF : MAC_FCVT_S_BF_H1]})
  `SMG_ASSERT(E1AccBaseAligned,
              e1_valid_i && (e1_ctl.imac || e1_ctl.imc.accwr) |-> e1_acc_align == '0)
  `SMG_ASSERT(E1CtlDecoded, e1_valid_i |-> e1_ctl_i == mac_decode(e1_op_i))
  `SMG_ASSERT(E1HalfOnlyFp, e1_valid_i && e1_ctl.fpc.half |-> e1_ctl.fp && !e1_ctl.fma)
  `SMG_ASSERT(E1HalfCtlIdle, e1_valid_i && !e1_ctl.fpc.half |-> e1_ctl.fpc.hc == '0)
  `SMG_ASSERT(E1HalfFmaCounted, e1_valid_i && e1_ctl.hfma |-> e1_ctl.fpc.half && e1_ctl.rf_we)
  `SMG_ASSERT(E1NarrowNoBroadcast, e1_valid_i && e1_ctl.fpc.hc.narrow |-> !e1_ctl.fpc.bcast)
  `SMG_ASSERT(E1WideSourceOnlyFp,
              e1_valid_i && e1_ctl.fpc.x_src != '0 |-> e1_ctl.fp && !e1_ctl.fpc.half)
  `SMG_ASSERT(E1MacRegister, e1_valid_i && e1_ctl.imac |-> e1_op_i.rd[5:3] == '0)
  `SMG_ASSERT(E1ReadBaseAligned, e1_valid_i && e1_ctl.ext |-> e1_read_align == '0)
  `SMG_ASSERT(CommitNotFrozen, ctrl_i.commit |-> !ctrl_i.freeze)
  `SMG_ASSERT(
      E4EmptyQuiet,
      !e4_valid_q |-> !e4_rf_we_o && !e4_flags_we_o && e4_acc_o.mask == '0 && e4_fma_ops_o == '0 && e4_hfma_ops_o == '0 && e4_mac_ops_o == '0 && e4_fflags_o == '0)
  `SMG_ASSERT(AccMaskOnlyAccOp,
              e4_acc_o.mask != '0 |-> e4_valid_q && (e4_ctl_q.imac || e4_ctl_q.imc.accwr))
  `SMG_ASSERT(AccOpHasMask,
              e4_valid_q && (e4_ctl_q.imac || e4_ctl_q.imc.accwr) |-> e4_acc_o.mask != '0)
  `SMG_ASSERT(E4DataKnown, e4_rf_we_o |-> !$isunknown({e4_rd_o, e4_sz_o, e4_data_active}))
  `SMG_ASSERT(E4FlagsKnown, e4_valid_q |-> !$isunknown({e4_fflags_o, e4_fma_ops_o, e4_hfma_ops_o,
                                                        e4_mac_ops_o}))
  `SMG_ASSERT(E4CmpKnown, e4_flags_we_o |-> !$isunknown(e4_flags_o))
  `SMG_ASSERT(E4OneFmaCount, e4_valid_q |-> !(e4_ctl_q.fma && e4_ctl_q.hfma))
  `SMG_ASSERT(E4SingleWriter, e4_valid_q |-> !(e4_ctl_q.rf_we && e4_ctl_q.flags_we))
  `SMG_ASSERT(E4HoldWhileFrozen, ctrl_i.freeze && e4_valid_q |=> e4_valid_q && $stable(e4_op_q))
  `SMG_ASSERT(E4DataHoldWhileFrozen, ctrl_i.freeze && e4_rf_we_o |=> $stable(e4_data_active))
  `SMG_ASSERT(AccForwardCopy, e4_acc_fwd_q == e4_acc_we)
  `SMG_COVER(AccForwardUsed, e3_valid_q && e3_ctl_q.imac && (e4_acc_we & e3_ctl_q.acc_mask) != '0)
  `SMG_COVER(FrozenCommitLater, ctrl_i.freeze && e4_valid_q && e4_acc_we != '0)

endmodule
