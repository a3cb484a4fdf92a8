package smg_mac_pkg;

  import smg_pkg::*;

  localparam int unsigned FP_LANES = 4;
  localparam int unsigned MUL_NUM = 8;
  localparam int unsigned MUL_IN_W = 17;
  localparam int unsigned MUL_OUT_W = 2 * MUL_IN_W;

  // FMA sum field, product at bits 49:2
  localparam int unsigned FP_MANT_W = 24;
  localparam int unsigned FP_PROD_W = 2 * FP_MANT_W;
  localparam int unsigned FMA_W = 76;
  localparam int unsigned FMA_LZC_W = 7;
  localparam int unsigned FP_EXP_W = 11;

  localparam word_t FP_ONE = 32'h3F80_0000;
  localparam word_t FP_MAX_FINITE = 32'h7F7F_FFFF;
  localparam word_t FP_INF = 32'h7F80_0000;
  localparam word_t INT_MAX = 32'h7FFF_FFFF;
  localparam word_t INT_MIN = 32'h8000_0000;

  typedef enum logic [2:0] {
    FK_ARITH = 3'd0,
    FK_F2I   = 3'd1,
    FK_I2F   = 3'd2,
    FK_MIN   = 3'd3,
    FK_MAX   = 3'd4,
    FK_CMP   = 3'd5,
    FK_ABS   = 3'd6,
    FK_NEG   = 3'd7
  } fp_kind_e;

  // half-precision formats of the half datapaths and of widened sources
  typedef enum logic {
    HF_FP16 = 1'b0,
    HF_BF16 = 1'b1
  } half_fmt_e;

  // control of the two half datapaths of a lane; kind is one of FK_ARITH, FK_MIN, FK_MAX,
  // FK_CMP, FK_ABS and FK_NEG, and narrow rounds a binary32 word into the format instead
  typedef struct packed {
    half_fmt_e fmt;
    fp_kind_e  kind;
    logic      add_op;
    logic      mul_op;
    logic      neg_prod;
    logic      neg_add;
    logic      narrow;
  } half_ctl_t;

  // One-hot source of a binary32 multiplier operand: the word, a half widened, or 1.0.
  // No source at all gives a zero operand, for the operations that leave the
  // multiplier unused.
  localparam int unsigned WSRC_NUM = 6;
  localparam int unsigned WSRC_WORD = 0;
  localparam int unsigned WSRC_HF_H0 = 1;
  localparam int unsigned WSRC_HF_H1 = 2;
  localparam int unsigned WSRC_BF_H0 = 3;
  localparam int unsigned WSRC_BF_H1 = 4;
  localparam int unsigned WSRC_ONE = 5;

  typedef struct packed {
    fp_kind_e            kind;
    logic                add_op;    // addend from b
    logic                mul_op;    // no addend
    logic                bcast;     // b from b[0]
    logic                neg_prod;
    logic                neg_add;
    logic                fixed;     // Q31 scaling of FTOQ and QTOF
    logic [WSRC_NUM-1:0] x_src;
    logic [WSRC_NUM-1:0] y_src;
    logic                half;      // result from the half datapaths
    half_ctl_t           hc;
    fp_rm_e              rm;
  } fp_ctl_t;

  typedef enum logic [1:0] {
    ACC_SET = 2'd0,
    ACC_ADD = 2'd1,
    ACC_SUB = 2'd2
  } acc_mode_e;

  typedef enum logic [1:0] {
    PM_SS = 2'd0,
    PM_UU = 2'd1,
    PM_Q  = 2'd2
  } prod_mode_e;

  typedef enum logic [1:0] {
    BS_LANE = 2'd0,
    BS_LOW  = 2'd1,
    BS_HIGH = 2'd2
  } bsel_e;

  typedef enum logic [2:0] {
    EX_RND   = 3'd0,
    EX_TRUNC = 3'd1,
    EX_SAT32 = 3'd2,
    EX_LOW   = 3'd3,
    EX_HIGH  = 3'd4
  } ext_e;

  typedef struct packed {
    logic       cplx;
    logic       conj;
    prod_mode_e pmode;
    bsel_e      bsel;
    acc_mode_e  amode;
    logic       accwr;
    ext_e       ext_kind;
  } imac_ctl_t;

  // operand sources of each multiplier, one-hot
  localparam int unsigned ASRC_NUM = 2;
  localparam int unsigned ASRC_LANE = 0;
  localparam int unsigned ASRC_CPLX = 1;
  localparam int unsigned BSRC_NUM = 4;
  localparam int unsigned BSRC_LANE = 0;
  localparam int unsigned BSRC_LOW = 1;
  localparam int unsigned BSRC_HIGH = 2;
  localparam int unsigned BSRC_CPLX = 3;

  typedef struct packed {
    logic [MUL_NUM-1:0][ASRC_NUM-1:0] a_src;
    logic [MUL_NUM-1:0][BSRC_NUM-1:0] b_src;
    logic                             sign;
  } mul_sel_t;

  typedef struct packed {
    logic               fp;
    logic               fma;
    logic               hfma;
    logic               imac;
    logic               ext;
    logic               rf_we;
    logic               flags_we;
    logic [ACC_NUM-1:0] acc_mask;
    fp_ctl_t            fpc;
    imac_ctl_t          imc;
    mul_sel_t           mul;
  } mac_ctl_t;

  typedef struct packed {
    logic un;
    logic lt;
    logic eq;
  } fp_cmp_t;

  function automatic logic [ACC_NUM-1:0] acc_range(logic [2:0] base, logic [3:0] count);
    logic [ACC_NUM-1:0] mask;
    logic [2:0] offset;
    for (int i = 0; i < ACC_NUM; i++) begin
      offset  = 3'(i) - base;
      mask[i] = 4'(offset) < count;
    end
    return mask;
  endfunction

  // binary32 source of a half widened for the binary32 multiplier
  function automatic logic [WSRC_NUM-1:0] widen_src(half_fmt_e fmt, logic upper);
    logic [WSRC_NUM-1:0] src;
    src = '0;
    if (fmt == HF_BF16) begin
      if (upper) src[WSRC_BF_H1] = 1'b1;
      else src[WSRC_BF_H0] = 1'b1;
    end else begin
      if (upper) src[WSRC_HF_H1] = 1'b1;
      else src[WSRC_HF_H0] = 1'b1;
    end
    return src;
  endfunction

  // control of one MAC instruction, the rounding mode filled in later; the source
  // registers play no part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mac_ctl_t mac_decode(mac_dec_t op);
    mac_ctl_t ctl;
    logic [3:0] words;
    logic [3:0] lanes;
    logic packed_op;
    mac_op_e fp_op;

    words = grp_count(op.sz);
    lanes = words << 1;
    ctl = '0;
    ctl.fpc.kind = FK_ARITH;

    // a packed half op decodes as the binary32 op of the same k, then moves to the halves
    packed_op = op.op inside {[MAC_FADD_HF : MAC_FNEG_BF]};
    fp_op = packed_op ? mac_op_e'({3'b000, op.op[3:0]}) : op.op;

    unique case (fp_op)
      MAC_FADD:  ctl.fpc.add_op = 1'b1;
      MAC_FSUB: begin
        ctl.fpc.add_op  = 1'b1;
        ctl.fpc.neg_add = 1'b1;
      end
      MAC_FMUL:  ctl.fpc.mul_op = 1'b1;
      MAC_FMA:   ;
      MAC_FMS:   ctl.fpc.neg_prod = 1'b1;
      MAC_FNMA: begin
        ctl.fpc.neg_prod = 1'b1;
        ctl.fpc.neg_add  = 1'b1;
      end
      MAC_FNMS:  ctl.fpc.neg_add = 1'b1;
      MAC_FMUL_B: begin
        ctl.fpc.mul_op = 1'b1;
        ctl.fpc.bcast  = 1'b1;
      end
      MAC_FMA_B: ctl.fpc.bcast = 1'b1;
      MAC_FMS_B: begin
        ctl.fpc.bcast = 1'b1;
        ctl.fpc.neg_prod = 1'b1;
      end
      MAC_FNMA_B: begin
        ctl.fpc.bcast = 1'b1;
        ctl.fpc.neg_prod = 1'b1;
        ctl.fpc.neg_add = 1'b1;
      end
      MAC_FNMS_B: begin
        ctl.fpc.bcast   = 1'b1;
        ctl.fpc.neg_add = 1'b1;
      end
      MAC_FMIN:  ctl.fpc.kind = FK_MIN;
      MAC_FMAX:  ctl.fpc.kind = FK_MAX;
      MAC_FABS:  ctl.fpc.kind = FK_ABS;
      MAC_FNEG:  ctl.fpc.kind = FK_NEG;
      MAC_FCMP:  ctl.fpc.kind = FK_CMP;
      MAC_FTOI:  ctl.fpc.kind = FK_F2I;
      MAC_ITOF:  ctl.fpc.kind = FK_I2F;
      MAC_FTOQ: begin
        ctl.fpc.kind  = FK_F2I;
        ctl.fpc.fixed = 1'b1;
      end
      MAC_QTOF: begin
        ctl.fpc.kind  = FK_I2F;
        ctl.fpc.fixed = 1'b1;
      end
      default:   ;
    endcase

    unique case (fp_op)
      MAC_FADD, MAC_FSUB, MAC_FMUL, MAC_FMA, MAC_FMS, MAC_FNMA, MAC_FNMS, MAC_FMUL_B, MAC_FMA_B,
      MAC_FMS_B, MAC_FNMA_B, MAC_FNMS_B, MAC_FMIN, MAC_FMAX, MAC_FABS, MAC_FNEG, MAC_FTOI,
      MAC_ITOF, MAC_FTOQ, MAC_QTOF: begin
        ctl.fp = 1'b1;
        ctl.rf_we = 1'b1;
      end
      MAC_FCMP: begin
        ctl.fp = 1'b1;
        ctl.flags_we = 1'b1;
      end
      default: ;
    endcase

    unique case (fp_op)
      MAC_FMUL, MAC_FMA, MAC_FMS, MAC_FNMA, MAC_FNMS, MAC_FMUL_B, MAC_FMA_B, MAC_FMS_B, MAC_FNMA_B,
      MAC_FNMS_B:
      ctl.fma = 1'b1;
      default: ;
    endcase

    if (packed_op) begin
      ctl.hfma = ctl.fma;
      ctl.fma = 1'b0;
      ctl.fpc.half = 1'b1;
      ctl.fpc.hc.fmt = half_fmt_e'(op.op[4]);
      ctl.fpc.hc.kind = ctl.fpc.kind;
      ctl.fpc.hc.add_op = ctl.fpc.add_op;
      ctl.fpc.hc.mul_op = ctl.fpc.mul_op;
      ctl.fpc.hc.neg_prod = ctl.fpc.neg_prod;
      ctl.fpc.hc.neg_add = ctl.fpc.neg_add;
      ctl.fpc.kind = FK_ARITH;
      ctl.fpc.add_op = 1'b0;
      ctl.fpc.mul_op = 1'b0;
      ctl.fpc.neg_prod = 1'b0;
      ctl.fpc.neg_add = 1'b0;
    end

    // widening, compare and conversion ops of the half-precision class
    unique case (op.op) inside
      [MAC_FMAW_HF_H0 : MAC_FMSW_B_BF_H1]: begin
        ctl.fp = 1'b1;
        ctl.rf_we = 1'b1;
        ctl.fma = 1'b1;
        ctl.fpc.bcast = op.op[2];
        ctl.fpc.neg_prod = op.op[0];
        ctl.fpc.x_src = widen_src(half_fmt_e'(op.op[3]), op.op[1]);
        ctl.fpc.y_src = ctl.fpc.x_src;
      end
      MAC_FCMP_HF, MAC_FCMP_BF: begin
        ctl.fp = 1'b1;
        ctl.flags_we = 1'b1;
        ctl.fpc.half = 1'b1;
        ctl.fpc.hc.fmt = half_fmt_e'(op.op[0]);
        ctl.fpc.hc.kind = FK_CMP;
      end
      MAC_FCVT_HF_S, MAC_FCVT_BF_S: begin
        ctl.fp = 1'b1;
        ctl.rf_we = 1'b1;
        ctl.fpc.half = 1'b1;
        ctl.fpc.hc.fmt = half_fmt_e'(op.op[0]);
        ctl.fpc.hc.narrow = 1'b1;
      end
      [MAC_FCVT_S_HF_H0 : MAC_FCVT_S_BF_H1]: begin
        ctl.fp = 1'b1;
        ctl.rf_we = 1'b1;
        ctl.fpc.mul_op = 1'b1;
        ctl.fpc.x_src = widen_src(half_fmt_e'(op.op[1]), op.op[0]);
        ctl.fpc.y_src[WSRC_ONE] = 1'b1;
      end
      default: ;
    endcase

    // binary32 multiplier operands; conversions, FABS and FNEG leave the multiplier at zero
    if (op.op inside {[MAC_FADD : MAC_QTOF]}) begin
      unique case (ctl.fpc.kind)
        FK_ARITH: begin
          ctl.fpc.x_src[WSRC_WORD] = 1'b1;
          if (ctl.fpc.add_op) ctl.fpc.y_src[WSRC_ONE] = 1'b1;
          else ctl.fpc.y_src[WSRC_WORD] = 1'b1;
        end
        FK_MIN, FK_MAX, FK_CMP: begin
          ctl.fpc.x_src[WSRC_WORD] = 1'b1;
          ctl.fpc.y_src[WSRC_WORD] = 1'b1;
        end
        default: ;
      endcase
    end

    // complex MACs
    unique case (op.op)
      MAC_CMPY, MAC_CMAC, MAC_CMSU, MAC_CMPYJ, MAC_CMACJ, MAC_CMSUJ: begin
        ctl.imac = 1'b1;
        ctl.imc.cplx = 1'b1;
        ctl.imc.conj = op.op inside {MAC_CMPYJ, MAC_CMACJ, MAC_CMSUJ};
        if (op.op inside {MAC_CMAC, MAC_CMACJ}) ctl.imc.amode = ACC_ADD;
        else if (op.op inside {MAC_CMSU, MAC_CMSUJ}) ctl.imc.amode = ACC_SUB;
        else ctl.imc.amode = ACC_SET;
      end
      default: ;
    endcase

    // 16-bit MAC mode, format and coefficient
    unique case (op.op)
      MAC_MPY_SS, MAC_MPY_UU, MAC_MPY_Q, MAC_MPYL_SS, MAC_MPYL_UU, MAC_MPYL_Q, MAC_MPYH_SS,
      MAC_MPYH_UU, MAC_MPYH_Q: begin
        ctl.imac = 1'b1;
        ctl.imc.amode = ACC_SET;
      end
      MAC_MAC_SS, MAC_MAC_UU, MAC_MAC_Q, MAC_MACL_SS, MAC_MACL_UU, MAC_MACL_Q, MAC_MACH_SS,
      MAC_MACH_UU, MAC_MACH_Q: begin
        ctl.imac = 1'b1;
        ctl.imc.amode = ACC_ADD;
      end
      MAC_MSU_SS, MAC_MSU_UU, MAC_MSU_Q, MAC_MSUL_SS, MAC_MSUL_UU, MAC_MSUL_Q, MAC_MSUH_SS,
      MAC_MSUH_UU, MAC_MSUH_Q: begin
        ctl.imac = 1'b1;
        ctl.imc.amode = ACC_SUB;
      end
      default: ;
    endcase

    unique case (op.op)
      MAC_MPY_UU, MAC_MAC_UU, MAC_MSU_UU, MAC_MPYL_UU, MAC_MACL_UU, MAC_MSUL_UU, MAC_MPYH_UU,
      MAC_MACH_UU, MAC_MSUH_UU:
      ctl.imc.pmode = PM_UU;
      MAC_MPY_Q, MAC_MAC_Q, MAC_MSU_Q, MAC_MPYL_Q, MAC_MACL_Q, MAC_MSUL_Q, MAC_MPYH_Q, MAC_MACH_Q,
      MAC_MSUH_Q:
      ctl.imc.pmode = PM_Q;
      default: ctl.imc.pmode = PM_SS;
    endcase

    unique case (op.op)
      MAC_MPYL_SS, MAC_MACL_SS, MAC_MSUL_SS, MAC_MPYL_UU, MAC_MACL_UU, MAC_MSUL_UU, MAC_MPYL_Q,
      MAC_MACL_Q, MAC_MSUL_Q:
      ctl.imc.bsel = BS_LOW;
      MAC_MPYH_SS, MAC_MACH_SS, MAC_MSUH_SS, MAC_MPYH_UU, MAC_MACH_UU, MAC_MSUH_UU, MAC_MPYH_Q,
      MAC_MACH_Q, MAC_MSUH_Q:
      ctl.imc.bsel = BS_HIGH;
      default: ctl.imc.bsel = BS_LANE;
    endcase

    // accumulator reads and writes
    unique case (op.op)
      MAC_EXTR_H: ctl.imc.ext_kind = EX_RND;
      MAC_EXTT_H: ctl.imc.ext_kind = EX_TRUNC;
      MAC_EXTS_W: ctl.imc.ext_kind = EX_SAT32;
      MAC_ACCRD_L: ctl.imc.ext_kind = EX_LOW;
      MAC_ACCRD_H: ctl.imc.ext_kind = EX_HIGH;
      default: ;
    endcase
    ctl.ext = op.op inside {MAC_EXTR_H, MAC_EXTT_H, MAC_EXTS_W, MAC_ACCRD_L, MAC_ACCRD_H};
    ctl.rf_we = ctl.rf_we || ctl.ext;
    ctl.imc.accwr = op.op == MAC_ACCWR;


    // multiplier operands, decoded here so that E1 holds only the operand select
    ctl.mul.sign = ctl.imc.pmode != PM_UU;
    for (int m = 0; m < MUL_NUM; m++) begin
      if (ctl.imc.cplx) begin
        ctl.mul.a_src[m][ASRC_CPLX] = 1'b1;
        ctl.mul.b_src[m][BSRC_CPLX] = 1'b1;
      end else begin
        ctl.mul.a_src[m][ASRC_LANE] = 1'b1;
        unique case (ctl.imc.bsel)
          BS_LOW:  ctl.mul.b_src[m][BSRC_LOW] = 1'b1;
          BS_HIGH: ctl.mul.b_src[m][BSRC_HIGH] = 1'b1;
          default: ctl.mul.b_src[m][BSRC_LANE] = 1'b1;
        endcase
      end
    end

    if (ctl.imac) ctl.acc_mask = acc_range(op.rd[2:0], lanes);
    else if (ctl.imc.accwr) ctl.acc_mask = acc_range(op.rd[2:0], words);
    return ctl;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
