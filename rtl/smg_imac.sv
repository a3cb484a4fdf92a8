`include "smg_assert.svh"

module smg_imac
  import smg_pkg::*;
  import smg_mac_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    e2_load_i,
    input  logic                    e3_load_i,
    input  logic                    e4_load_i,
    input  imac_ctl_t               e1_ctl_i,
    input  mul_sel_t                e1_mul_i,
    input  imac_ctl_t               e2_ctl_i,
    input  imac_ctl_t               e3_ctl_i,
    input  logic      [ACC_NUM-1:0] e2_acc_mask_i,
    input  logic      [        2:0] e2_acc_base_i,
    input  logic      [        2:0] e3_read_base_i,
    input  quad_t                   e1_a_i,
    input  quad_t                   e1_b_i,
    input  logic      [ACC_NUM-1:0] e4_acc_we_i,
    input  logic      [ACC_NUM-1:0] e4_acc_fwd_i,
    input  logic                    commit_i,
    input  logic                    dbg_acc_we_i,
    input  logic      [        2:0] dbg_acc_idx_i,
    input  acc_t                    dbg_acc_data_i,
    output quad_t                   e3_result_o,
`ifndef SYNTHESIS
    output acc_t      [ACC_NUM-1:0] e4_acc_data_o,
`endif
    output acc_t      [ACC_NUM-1:0] acc_o
);

  localparam int unsigned HALF_W = XLEN / 2;
  localparam int unsigned SUM_W = MUL_OUT_W + 1;

  typedef logic signed [MUL_IN_W-1:0] mul_in_t;
  typedef logic signed [MUL_OUT_W-1:0] mul_out_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // operand select and multipliers in E1

  // complex MAC k uses multipliers 4k to 4k+3 for ar*br, ai*bi, ar*bi, ai*br
  logic [MUL_NUM-1:0][HALF_W-1:0] a_half;
  logic [MUL_NUM-1:0][HALF_W-1:0] b_half;
  logic [HALF_W-1:0] a_lane;
  logic [HALF_W-1:0] a_cplx;
  logic [HALF_W-1:0] b_lane;
  logic [HALF_W-1:0] b_cplx;
  mul_in_t [MUL_NUM-1:0] mul_a;
  mul_in_t [MUL_NUM-1:0] mul_b;
  mul_out_t [MUL_NUM-1:0] e1_prod;

  always_comb begin
    for (int m = 0; m < MUL_NUM; m++) begin
      a_lane = e1_a_i[m/2][(m%2)*HALF_W+:HALF_W];
      a_cplx = e1_a_i[m/4][((m%4==0||m%4==2)?0 : HALF_W)+:HALF_W];
      b_lane = e1_b_i[m/2][(m%2)*HALF_W+:HALF_W];
      b_cplx = e1_b_i[m/4][((m%4==0||m%4==3)?0 : HALF_W)+:HALF_W];

      a_half[m] = ({HALF_W{e1_mul_i.a_src[m][ASRC_LANE]}} & a_lane) |
                  ({HALF_W{e1_mul_i.a_src[m][ASRC_CPLX]}} & a_cplx);
      b_half[m] = ({HALF_W{e1_mul_i.b_src[m][BSRC_LANE]}} & b_lane) |
                  ({HALF_W{e1_mul_i.b_src[m][BSRC_LOW]}} & e1_b_i[0][HALF_W-1:0]) |
                  ({HALF_W{e1_mul_i.b_src[m][BSRC_HIGH]}} & e1_b_i[0][XLEN-1:HALF_W]) |
                  ({HALF_W{e1_mul_i.b_src[m][BSRC_CPLX]}} & b_cplx);

      mul_a[m] = {e1_mul_i.sign && a_half[m][HALF_W-1], a_half[m]};
      mul_b[m] = {e1_mul_i.sign && b_half[m][HALF_W-1], b_half[m]};
      e1_prod[m] = mul_a[m] * mul_b[m];
    end
  end

  // accumulator write data of ACCWR
  acc_t [3:0] e1_accwr;

  always_comb begin
    for (int k = 0; k < 4; k++) e1_accwr[k] = {e1_b_i[k][ACC_W-XLEN-1:0], e1_a_i[k]};
  end

  mul_out_t [MUL_NUM-1:0] e2_prod_q;
  acc_t [3:0] e2_accwr_q;

  always_ff @(posedge clk_i) begin
    if (e2_load_i) begin
      if (e1_ctl_i.accwr) e2_accwr_q <= e1_accwr;
      else e2_prod_q <= e1_prod;
    end
  end

  // lane values in E2

  acc_t [MUL_NUM-1:0] lane_value;
  sum_t [1:0] cplx_re;
  sum_t [1:0] cplx_im;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      if (e2_ctl_i.conj) begin
        cplx_re[k] = sum_t'($signed(e2_prod_q[4*k])) + sum_t'($signed(e2_prod_q[4*k+1]));
        cplx_im[k] = sum_t'($signed(e2_prod_q[4*k+3])) - sum_t'($signed(e2_prod_q[4*k+2]));
      end else begin
        cplx_re[k] = sum_t'($signed(e2_prod_q[4*k])) - sum_t'($signed(e2_prod_q[4*k+1]));
        cplx_im[k] = sum_t'($signed(e2_prod_q[4*k+2])) + sum_t'($signed(e2_prod_q[4*k+3]));
      end
    end

    for (int j = 0; j < MUL_NUM; j++) begin
      lane_value[j] = ACC_W'($signed(e2_prod_q[j]));
      if (e2_ctl_i.pmode == PM_Q) lane_value[j] = lane_value[j] << 1;
    end
    if (e2_ctl_i.cplx) begin
      for (int k = 0; k < 2; k++) begin
        lane_value[2*k]   = ACC_W'($signed(cplx_re[k])) << 1;
        lane_value[2*k+1] = ACC_W'($signed(cplx_im[k])) << 1;
      end
    end
  end

  // lane j goes to accumulator base+j, modulo the accumulator count
  acc_t [ACC_NUM-1:0] e2_addend;
  logic [2:0] lane_idx;

  always_comb begin
    for (int i = 0; i < ACC_NUM; i++) begin
      lane_idx = 3'(i) - e2_acc_base_i;
      e2_addend[i] = e2_ctl_i.accwr ? e2_accwr_q[lane_idx[1:0]] : lane_value[lane_idx];
    end
  end

  acc_t [ACC_NUM-1:0] e3_addend_q;

  always_ff @(posedge clk_i) begin
    if (e3_load_i) begin
      for (int i = 0; i < ACC_NUM; i++) begin
        if (e2_acc_mask_i[i]) e3_addend_q[i] <= e2_addend[i];
      end
    end
  end

  // accumulate and extract in E3

  // accumulator i comes from E4 while E4 holds an op that writes it, so this forward
  // and the 40-bit add form a one-cycle loop; its select is a registered copy of the
  // E4 write mask
  acc_t [ACC_NUM-1:0] acc_q;
  acc_t [ACC_NUM-1:0] e4_acc_q;
  acc_t [ACC_NUM-1:0] acc_in;
  acc_t [ACC_NUM-1:0] acc_sum;

  always_comb begin
    for (int i = 0; i < ACC_NUM; i++) begin
      acc_in[i] = e4_acc_fwd_i[i] ? e4_acc_q[i] : acc_q[i];
      unique case (e3_ctl_i.amode)
        ACC_ADD: acc_sum[i] = acc_in[i] + e3_addend_q[i];
        ACC_SUB: acc_sum[i] = acc_in[i] - e3_addend_q[i];
        default: acc_sum[i] = e3_addend_q[i];
      endcase
    end
  end

  // extracts per accumulator
  logic [ACC_W:0] rounded;
  logic [ACC_W-HALF_W:0] shifted;
  logic [ACC_NUM-1:0][HALF_W-1:0] ext_half;
  word_t [ACC_NUM-1:0] ext_word;

  always_comb begin
    for (int i = 0; i < ACC_NUM; i++) begin
      rounded = {acc_in[i][ACC_W-1], acc_in[i]};
      if (e3_ctl_i.ext_kind == EX_RND) rounded = rounded + (ACC_W + 1)'(1 << (HALF_W - 1));
      shifted = rounded[ACC_W:HALF_W];
      if (shifted[ACC_W-HALF_W:HALF_W-1] == '0 || shifted[ACC_W-HALF_W:HALF_W-1] == '1) begin
        ext_half[i] = shifted[HALF_W-1:0];
      end else begin
        ext_half[i] = {shifted[ACC_W-HALF_W], {(HALF_W - 1) {!shifted[ACC_W-HALF_W]}}};
      end

      unique case (e3_ctl_i.ext_kind)
        EX_SAT32: begin
          if (acc_in[i][ACC_W-1:XLEN-1] == '0 || acc_in[i][ACC_W-1:XLEN-1] == '1) begin
            ext_word[i] = acc_in[i][XLEN-1:0];
          end else begin
            ext_word[i] = acc_in[i][ACC_W-1] ? INT_MIN : INT_MAX;
          end
        end
        EX_HIGH: ext_word[i] = XLEN'($signed(acc_in[i][ACC_W-1:XLEN]));
        default: ext_word[i] = acc_in[i][XLEN-1:0];
      endcase
    end
  end

  logic [2:0] half_idx_lo;
  logic [2:0] half_idx_hi;
  logic [2:0] word_idx;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      half_idx_lo = e3_read_base_i + 3'(2 * k);
      half_idx_hi = e3_read_base_i + 3'(2 * k + 1);
      word_idx = e3_read_base_i + 3'(k);
      if (e3_ctl_i.ext_kind == EX_RND || e3_ctl_i.ext_kind == EX_TRUNC) begin
        e3_result_o[k] = {ext_half[half_idx_hi], ext_half[half_idx_lo]};
      end else begin
        e3_result_o[k] = ext_word[word_idx];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (e4_load_i) e4_acc_q <= acc_sum;
  end

`ifndef SYNTHESIS
  assign e4_acc_data_o = e4_acc_q;
`endif

  // accumulators, written at commit

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else begin
      for (int i = 0; i < ACC_NUM; i++) begin
        if (commit_i && e4_acc_we_i[i]) acc_q[i] <= e4_acc_q[i];
        else if (dbg_acc_we_i && dbg_acc_idx_i == 3'(i)) acc_q[i] <= dbg_acc_data_i;
      end
    end
  end

  assign acc_o = acc_q;

  logic unused_ctl;
  assign unused_ctl = ^{e1_ctl_i, e3_ctl_i};

  // checks
`ifndef SYNTHESIS
  acc_t [ACC_NUM-1:0] acc_written;

  always_comb begin
    for (int i = 0; i < ACC_NUM; i++) acc_written[i] = e4_acc_we_i[i] ? e4_acc_q[i] : '0;
  end

  logic [MUL_NUM-1:0] src_onehot;

  always_comb begin
    for (int m = 0; m < MUL_NUM; m++) begin
      src_onehot[m] = $onehot(e1_mul_i.a_src[m]) && $onehot(e1_mul_i.b_src[m]);
    end
  end
`endif

  `SMG_ASSERT(OperandSelectOnehot, e2_load_i && !e1_ctl_i.accwr |-> &src_onehot)
  `SMG_ASSERT(NoDebugWriteAtCommit, !(dbg_acc_we_i && commit_i && e4_acc_we_i != '0))
  `SMG_ASSERT(AccWriteKnown, e4_acc_we_i != '0 |-> !$isunknown(acc_written))
  `SMG_ASSERT(AccKnown, !$isunknown(acc_q))
  `SMG_ASSERT(E2CtlKnown, e3_load_i |-> !$isunknown({e2_ctl_i, e2_acc_mask_i, e2_acc_base_i}))

endmodule
