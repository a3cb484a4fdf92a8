`timescale 1ns / 1ps

module tb_fma_half;

  import smg_pkg::*;
  import smg_mac_pkg::*;

  localparam int unsigned DEFAULT_VECTORS = 40000;
  localparam int unsigned MAX_MESSAGES = 20;

  // codes shared with the reference wrapper
  typedef enum int {
    HOP_ADD,
    HOP_SUB,
    HOP_MUL,
    HOP_FMA,
    HOP_FMS,
    HOP_FNMA,
    HOP_FNMS,
    HOP_MIN,
    HOP_MAX,
    HOP_ABS,
    HOP_NEG,
    HOP_CMP,
    HOP_NARROW,
    HOP_NUM
  } hop_e;

  localparam int FCMP_UN = 0;
  localparam int FCMP_LT = 1;
  localparam int FCMP_EQ = 2;

  import "DPI-C" function int unsigned smg_half_tb_ref(
    input int op,
    input int fmt,
    input int unsigned a,
    input int unsigned b,
    input int unsigned c,
    input int unsigned w,
    input int rm,
    output int unsigned flags
  );

  typedef struct {
    hop_e        op;
    half_fmt_e   fmt;
    fp_rm_e      rm;
    logic [15:0] a;
    logic [15:0] b;
    logic [15:0] c;
    word_t       w;
    logic [15:0] result;
    fp_flags_t   flags;
    fp_cmp_t     cmp;
    string       origin;
  } vec_t;

  vec_t vecs[$];
  int checks[$];
  int hits[string];
  int passed = 0;
  int failed = 0;
  int messages = 0;

  // DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic e2_load;
  logic e3_load;
  logic e3_valid;
  half_ctl_t e1_ctl;
  half_ctl_t e3_ctl;
  fp_rm_e e3_rm;
  logic [15:0] e1_a;
  logic [15:0] e1_b;
  logic [15:0] e1_c;
  word_t e1_w;
  logic [15:0] e3_result;
  fp_flags_t e3_fflags;
  fp_cmp_t e3_cmp;

  always #5 clk = !clk;

  smg_fma_half u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .e2_load_i  (e2_load),
      .e3_load_i  (e3_load),
      .e3_valid_i (e3_valid),
      .e1_ctl_i   (e1_ctl),
      .e3_ctl_i   (e3_ctl),
      .e3_rm_i    (e3_rm),
      .e1_a_i     (e1_a),
      .e1_b_i     (e1_b),
      .e1_c_i     (e1_c),
      .e1_w_i     (e1_w),
      .e3_result_o(e3_result),
      .e3_fflags_o(e3_fflags),
      .e3_cmp_o   (e3_cmp)
  );

  // format helpers

  function automatic int frac_width(half_fmt_e fmt);
    return fmt == HF_BF16 ? 7 : 10;
  endfunction

  function automatic int exp_ones(half_fmt_e fmt);
    return fmt == HF_BF16 ? 255 : 31;
  endfunction

  function automatic int exp_of(half_fmt_e fmt, logic [15:0] h);
    return int'(h[14:0]) >> frac_width(fmt);
  endfunction

  function automatic int frac_of(half_fmt_e fmt, logic [15:0] h);
    return int'(h[14:0]) & ((1 << frac_width(fmt)) - 1);
  endfunction

  function automatic logic [15:0] make_half(half_fmt_e fmt, logic sign, int exp, int frac);
    return {sign, 15'((exp << frac_width(fmt)) | (frac & ((1 << frac_width(fmt)) - 1)))};
  endfunction

  function automatic bit is_nan(half_fmt_e fmt, logic [15:0] h);
    return exp_of(fmt, h) == exp_ones(fmt) && frac_of(fmt, h) != 0;
  endfunction

  function automatic bit is_snan(half_fmt_e fmt, logic [15:0] h);
    return is_nan(fmt, h) && !h[frac_width(fmt)-1];
  endfunction

  function automatic bit is_inf(half_fmt_e fmt, logic [15:0] h);
    return exp_of(fmt, h) == exp_ones(fmt) && frac_of(fmt, h) == 0;
  endfunction

  function automatic bit is_zero(logic [15:0] h);
    return h[14:0] == '0;
  endfunction

  function automatic bit is_sub(half_fmt_e fmt, logic [15:0] h);
    return exp_of(fmt, h) == 0 && frac_of(fmt, h) != 0;
  endfunction

  function automatic bit is_fma(hop_e op);
    return op inside {HOP_FMA, HOP_FMS, HOP_FNMA, HOP_FNMS};
  endfunction

  function automatic bit is_arith(hop_e op);
    return op inside {HOP_ADD, HOP_SUB, HOP_MUL, HOP_FMA, HOP_FMS, HOP_FNMA, HOP_FNMS};
  endfunction

  function automatic half_ctl_t ctl_of(hop_e op, half_fmt_e fmt);
    half_ctl_t ctl;
    ctl = '0;
    ctl.fmt = fmt;
    ctl.kind = FK_ARITH;
    case (op)
      HOP_ADD: ctl.add_op = 1'b1;
      HOP_SUB: begin
        ctl.add_op  = 1'b1;
        ctl.neg_add = 1'b1;
      end
      HOP_MUL: ctl.mul_op = 1'b1;
      HOP_FMS: ctl.neg_prod = 1'b1;
      HOP_FNMA: begin
        ctl.neg_prod = 1'b1;
        ctl.neg_add  = 1'b1;
      end
      HOP_FNMS: ctl.neg_add = 1'b1;
      HOP_MIN: ctl.kind = FK_MIN;
      HOP_MAX: ctl.kind = FK_MAX;
      HOP_ABS: ctl.kind = FK_ABS;
      HOP_NEG: ctl.kind = FK_NEG;
      HOP_CMP: ctl.kind = FK_CMP;
      HOP_NARROW: ctl.narrow = 1'b1;
      default: ;
    endcase
    return ctl;
  endfunction

  // any legal control, for bubbles
  function automatic half_ctl_t random_ctl();
    return ctl_of(hop_e'($urandom_range(HOP_NUM - 1)), half_fmt_e'($urandom_range(1)));
  endfunction

  function automatic int unsigned reference(hop_e op, half_fmt_e fmt, fp_rm_e rm, logic [15:0] a,
                                            logic [15:0] b, logic [15:0] c, word_t w,
                                            output int unsigned flags);
    return smg_half_tb_ref(int'(op), int'(fmt), 32'(a), 32'(b), 32'(c), w, int'(rm), flags);
  endfunction

  // expected values and cover counts

  int overflow_index;
  int tiny_index;
  string required[$];

  function automatic void require_covers();
    string  f;
    string  m;
    hop_e   op;
    fp_rm_e rm;
    for (int fmt = 0; fmt < 2; fmt++) begin
      f = fmt == 1 ? "bf16" : "fp16";
      for (int i = 0; i < int'(HOP_NUM); i++) begin
        op = hop_e'(i);
        required.push_back({"op ", f, " ", op.name()});
      end
      for (int i = 0; i <= int'(RM_RMM); i++) begin
        rm = fp_rm_e'(i);
        m  = rm.name();
        required.push_back({"rm ", f, " ", m});
        required.push_back({"tie ", f, " ", m});
        required.push_back({"overflow ", f, " ", m});
        required.push_back({"underflow ", f, " ", m});
      end
      for (int result = 0; result < 4; result++) begin
        required.push_back($sformatf("compare %s %0d", f, result));
      end
      required.push_back({"subnormal result ", f});
      required.push_back({"subnormal operand ", f});
      required.push_back({"signalling nan ", f});
      required.push_back({"quiet nan ", f});
      required.push_back({"zero times inf ", f});
      required.push_back({"zero times inf quiet addend ", f});
      required.push_back({"inf minus inf ", f});
      required.push_back({"exact cancel ", f});
      required.push_back({"narrow overflow ", f});
      required.push_back({"narrow underflow ", f});
      required.push_back({"narrow inexact ", f});
      required.push_back({"narrow signalling nan ", f});
      required.push_back({"narrow not tiny after rounding ", f});
      required.push_back({"sign of nan ", f});
      required.push_back({"min max one nan ", f});
    end
  endfunction

  function automatic void bump(string name);
    if (!hits.exists(name)) hits[name] = 0;
    hits[name]++;
  endfunction

  function automatic void add_vec(hop_e op, half_fmt_e fmt, fp_rm_e rm, logic [15:0] a,
                                  logic [15:0] b, logic [15:0] c, word_t w, string origin);
    vec_t v;
    int unsigned flags;
    int unsigned result;
    int unsigned tie_flags;
    int unsigned near_even;
    int unsigned near_away;
    string f;
    bit zero_inf;
    bit nan_in;

    result = reference(op, fmt, rm, a, b, c, w, flags);
    if (flags > 32'h1F) $fatal(1, "reference refused operation %0d", op);
    v.op = op;
    v.fmt = fmt;
    v.rm = rm;
    v.a = a;
    v.b = b;
    v.c = c;
    v.w = w;
    v.result = result[15:0];
    v.flags = fp_flags_t'(flags[4:0]);
    v.cmp = '0;
    v.origin = origin;
    if (op == HOP_CMP) begin
      v.result = 'x;
      v.cmp.un = result == FCMP_UN;
      v.cmp.lt = result == FCMP_LT;
      v.cmp.eq = result == FCMP_EQ;
    end
    vecs.push_back(v);
    checks.push_back(0);

    f = fmt == HF_BF16 ? "bf16" : "fp16";
    zero_inf = op != HOP_ADD && op != HOP_SUB &&
        (is_zero(a) && is_inf(fmt, b) || is_inf(fmt, a) && is_zero(b));
    nan_in = is_nan(fmt, a) || is_nan(fmt, b) || (is_fma(op) && is_nan(fmt, c));
    bump($sformatf("op %s %s", f, op.name()));
    bump($sformatf("rm %s %s", f, rm.name()));

    // the two nearest modes differ only on a tie
    if (is_arith(op) || op == HOP_NARROW) begin
      near_even = reference(op, fmt, RM_RNE, a, b, c, w, tie_flags);
      near_away = reference(op, fmt, RM_RMM, a, b, c, w, tie_flags);
      if (near_even != near_away) bump($sformatf("tie %s %s", f, rm.name()));
      if (v.flags.of) bump($sformatf("overflow %s %s", f, rm.name()));
      if (v.flags.uf) bump($sformatf("underflow %s %s", f, rm.name()));
      if (is_sub(fmt, v.result)) bump($sformatf("subnormal result %s", f));
    end
    if (is_arith(op)) begin
      if (is_sub(fmt, a) || is_sub(fmt, b) || (is_fma(op) && is_sub(fmt, c))) begin
        bump($sformatf("subnormal operand %s", f));
      end
      if (is_snan(fmt, a) || is_snan(fmt, b) || (is_fma(op) && is_snan(fmt, c))) begin
        bump($sformatf("signalling nan %s", f));
      end
      if (is_nan(fmt, a) && !is_snan(fmt, a) || is_nan(fmt, b) && !is_snan(fmt, b)) begin
        bump($sformatf("quiet nan %s", f));
      end
      if (zero_inf) begin
        bump($sformatf("zero times inf %s", f));
        if (is_fma(op) && is_nan(fmt, c) && !is_snan(fmt, c)) begin
          bump($sformatf("zero times inf quiet addend %s", f));
        end
      end
      if (v.flags.nv && !nan_in && !is_zero(a) && !is_zero(b)) begin
        bump($sformatf("inf minus inf %s", f));
      end
      if (is_zero(v.result) && !is_zero(a) && !is_zero(b) && !v.flags.nx) begin
        bump($sformatf("exact cancel %s", f));
      end
    end
    if (op == HOP_NARROW) begin
      if (v.flags.of) bump($sformatf("narrow overflow %s", f));
      if (v.flags.uf) bump($sformatf("narrow underflow %s", f));
      if (v.flags.nx && !v.flags.uf && !v.flags.of) bump($sformatf("narrow inexact %s", f));
      if (v.flags.nv) bump($sformatf("narrow signalling nan %s", f));
      if (v.flags.nx && !v.flags.uf && !v.flags.of && w[30:23] < (fmt == HF_BF16 ? 8'd1 : 8'd113)) begin
        bump($sformatf("narrow not tiny after rounding %s", f));
      end
    end
    if (op == HOP_CMP) bump($sformatf("compare %s %0d", f, result));
    if ((op == HOP_ABS || op == HOP_NEG) && is_nan(fmt, a)) bump($sformatf("sign of nan %s", f));
    if ((op == HOP_MIN || op == HOP_MAX) && (is_nan(fmt, a) != is_nan(fmt, b))) begin
      bump($sformatf("min max one nan %s", f));
    end
  endfunction

  // every mode
  function automatic void add_all_modes(hop_e op, half_fmt_e fmt, logic [15:0] a, logic [15:0] b,
                                        logic [15:0] c, word_t w, string origin);
    for (int m = 0; m <= int'(RM_RMM); m++) add_vec(op, fmt, fp_rm_e'(m), a, b, c, w, origin);
  endfunction

  // random operands

  function automatic int random_frac(half_fmt_e fmt);
    int width;
    int frac;
    width = frac_width(fmt);
    frac  = int'($urandom) & ((1 << width) - 1);
    unique case ($urandom_range(
        9
    ))
      0, 1, 2: frac &= ~((1 << $urandom_range(width)) - 1);
      3: frac = (1 << width) - 1;
      4: frac = int'($urandom_range(3));
      default: ;
    endcase
    return frac;
  endfunction

  function automatic logic [15:0] random_special(half_fmt_e fmt);
    logic sign;
    int   ones;
    int   width;
    sign  = 1'($urandom);
    ones  = exp_ones(fmt);
    width = frac_width(fmt);
    unique case ($urandom_range(
        9
    ))
      0: return make_half(fmt, sign, 0, 0);
      1: return make_half(fmt, sign, ones, 0);
      2: return make_half(fmt, sign, ones, (1 << (width - 1)) | random_frac(fmt));
      3: return make_half(fmt, sign, ones, 1 + int'($urandom_range((1 << (width - 1)) - 2)));
      4: return make_half(fmt, sign, 0, 1);
      5: return make_half(fmt, sign, 0, (1 << width) - 1);
      6: return make_half(fmt, sign, 1, 0);
      7: return make_half(fmt, sign, ones - 1, (1 << width) - 1);
      8: return make_half(fmt, sign, ones >> 1, 0);
      default:
      return make_half(fmt, sign, (ones >> 1) + int'($urandom_range(2)) - 1, random_frac(fmt));
    endcase
  endfunction

  function automatic logic [15:0] random_half(half_fmt_e fmt);
    int pick;
    int ones;
    pick = int'($urandom_range(99));
    ones = exp_ones(fmt);
    if (pick < 15) return 16'($urandom);
    if (pick < 30) return random_special(fmt);
    if (pick < 45) return make_half(fmt, 1'($urandom), 0, random_frac(fmt));
    if (pick < 60) begin
      return
          make_half(fmt, 1'($urandom), (ones >> 1) + int'($urandom_range(8)) - 4, random_frac(fmt));
    end
    return make_half(fmt, 1'($urandom), int'($urandom_range(ones - 1)), random_frac(fmt));
  endfunction

  // an operand near another in exponent, for cancellation and ties
  function automatic logic [15:0] near_half(half_fmt_e fmt, logic [15:0] x);
    int exp;
    exp = exp_of(fmt, x) - int'($urandom_range(frac_width(fmt) + 4));
    if (exp < 0) exp = 0;
    if (exp >= exp_ones(fmt)) exp = exp_ones(fmt) - 1;
    return make_half(fmt, 1'($urandom), exp, random_frac(fmt));
  endfunction

  function automatic word_t random_word(half_fmt_e fmt);
    int exp;
    word_t w;
    int pick;
    int tie_at;
    pick = int'($urandom_range(99));
    w = $urandom;
    if (pick < 15) return w;
    if (fmt == HF_FP16) exp = 98 + int'($urandom_range(47));
    else if (pick < 50) exp = int'($urandom_range(3));
    else if (pick < 70) exp = 252 + int'($urandom_range(3));
    else exp = int'($urandom_range(255));
    w[30:23] = 8'(exp);

    // a tie, or a tie nudged either way, at a random bit
    if ($urandom_range(2) == 0) begin
      tie_at = int'($urandom_range(22));
      w = (w & ~((32'd1 << (tie_at + 1)) - 1)) | (32'd1 << tie_at);
      if ($urandom_range(3) == 0) w = w + 1;
      else if ($urandom_range(3) == 0) w = w - 1;
    end
    return w;
  endfunction

  function automatic void add_random(half_fmt_e fmt);
    hop_e op;
    fp_rm_e rm;
    logic [15:0] a;
    logic [15:0] b;
    logic [15:0] c;
    logic [15:0] product;
    int unsigned flags;
    word_t w;

    op = hop_e'($urandom_range(HOP_NUM - 1));
    if ($urandom_range(3) != 0) op = hop_e'($urandom_range(int'(HOP_FNMS)));
    if ($urandom_range(9) == 0) op = HOP_NARROW;
    rm = fp_rm_e'($urandom_range(int'(RM_RMM)));
    a  = random_half(fmt);
    b  = random_half(fmt);
    c  = random_half(fmt);
    w  = random_word(fmt);
    if ((op == HOP_ADD || op == HOP_SUB || op == HOP_MIN || op == HOP_MAX || op == HOP_CMP) &&
        $urandom_range(
            2
        ) == 0) begin
      b = near_half(fmt, a);
      if ($urandom_range(3) == 0) b = a ^ 16'h8000;
    end
    if (is_fma(op)) begin
      unique case ($urandom_range(
          5
      ))
        0: begin
          product = 16'(reference(HOP_MUL, fmt, RM_RNE, a, b, '0, '0, flags));
          c = {
            product[15] ^ ($urandom_range(3) != 0), product[14:0] + 15'(int'($urandom_range(2)) - 1)
          };
        end
        1: begin
          product = 16'(reference(HOP_MUL, fmt, RM_RNE, a, b, '0, '0, flags));
          c = near_half(fmt, product);
        end
        default: ;
      endcase
    end
    add_vec(op, fmt, rm, a, b, c, w, "random");
  endfunction

  // directed operands

  function automatic void add_directed();
    logic [15:0] hf_cases[][3];
    logic [15:0] bf_cases[][3];
    word_t hf_words[];
    word_t bf_words[];
    logic [15:0] sign_cases[];

    // exponent range of BF16: overflow past 2^128, tiny products, wide alignment
    overflow_index = vecs.size();
    add_all_modes(HOP_MUL, HF_BF16, 16'h7000, 16'h7000, '0, '0, "bf16 2^97 x 2^97");
    add_all_modes(HOP_MUL, HF_BF16, 16'hF000, 16'h7000, '0, '0, "bf16 -2^97 x 2^97");
    add_all_modes(HOP_FMA, HF_BF16, 16'h7000, 16'h7000, 16'hFF7F, '0, "bf16 2^97 x 2^97 - max");
    bf_cases = '{
        '{16'h0001, 16'h0001, 16'h0000},
        '{16'h0001, 16'h0001, 16'h8000},
        '{16'h0001, 16'h0001, 16'h0001},
        '{16'h0001, 16'h0001, 16'h8001},
        '{16'h0080, 16'h0080, 16'h0000},
        '{16'h0080, 16'h3F00, 16'h8000},
        '{16'h0081, 16'h3F7F, 16'h0000},
        '{16'h7F7F, 16'h3F80, 16'h0001},
        '{16'h7F7F, 16'h3F80, 16'h8001},
        '{16'h0001, 16'h0001, 16'h7F7F},
        '{16'h0001, 16'h0001, 16'hFF7F},
        '{16'h8001, 16'h0001, 16'h0080},
        '{16'h7F00, 16'h7F00, 16'h0001},
        '{16'h7F7F, 16'h7F7F, 16'hFF80},
        '{16'h0000, 16'h7F80, 16'h3F80},
        '{16'h7F80, 16'h8000, 16'h7FC0},
        '{16'h0000, 16'h7F80, 16'h7FA0},
        '{16'h7F80, 16'h3F80, 16'hFF80},
        '{16'h3F80, 16'h3F80, 16'hBF80},
        '{16'h3F80, 16'h3B80, 16'h3F80},
        '{16'h3F81, 16'h3B80, 16'h3F80},
        '{16'h7F7F, 16'h3F80, 16'h7400}
    };
    tiny_index = vecs.size();
    foreach (bf_cases[i]) begin
      for (int op = int'(HOP_MUL); op <= int'(HOP_FNMS); op++) begin
        add_all_modes(hop_e'(op), HF_BF16, bf_cases[i][0], bf_cases[i][1], bf_cases[i][2], '0,
                      "bf16 directed");
      end
      add_all_modes(HOP_ADD, HF_BF16, bf_cases[i][0], bf_cases[i][2], '0, '0, "bf16 directed");
      add_all_modes(HOP_SUB, HF_BF16, bf_cases[i][0], bf_cases[i][2], '0, '0, "bf16 directed");
    end

    hf_cases = '{
        '{16'h7BFF, 16'h7BFF, 16'h0000},
        '{16'h7BFF, 16'h3C00, 16'h5000},
        '{16'h7BFF, 16'h3C00, 16'h4FFF},
        '{16'h0001, 16'h0001, 16'h0000},
        '{16'h0001, 16'h0001, 16'h0001},
        '{16'h0001, 16'h0001, 16'h8001},
        '{16'h0001, 16'h0001, 16'h7BFF},
        '{16'h0400, 16'h3800, 16'h0000},
        '{16'h0401, 16'h3BFF, 16'h8000},
        '{16'h03FF, 16'h3C01, 16'h0000},
        '{16'h3C00, 16'h3C00, 16'h1000},
        '{16'h3C01, 16'h3C00, 16'h1000},
        '{16'h3C00, 16'h3C00, 16'h9000},
        '{16'h3C00, 16'h3C00, 16'hBC00},
        '{16'h0000, 16'h7C00, 16'h3C00},
        '{16'h7C00, 16'h0000, 16'h7E00},
        '{16'h0000, 16'h7C00, 16'h7D00},
        '{16'h7C00, 16'h3C00, 16'hFC00},
        '{16'h7D00, 16'h3C00, 16'h3C00},
        '{16'h3C00, 16'hFE01, 16'h3C00}
    };
    foreach (hf_cases[i]) begin
      for (int op = int'(HOP_MUL); op <= int'(HOP_FNMS); op++) begin
        add_all_modes(hop_e'(op), HF_FP16, hf_cases[i][0], hf_cases[i][1], hf_cases[i][2], '0,
                      "fp16 directed");
      end
      add_all_modes(HOP_ADD, HF_FP16, hf_cases[i][0], hf_cases[i][2], '0, '0, "fp16 directed");
      add_all_modes(HOP_SUB, HF_FP16, hf_cases[i][0], hf_cases[i][2], '0, '0, "fp16 directed");
    end

    // sign operations keep a NaN payload; pairs for minimum, maximum and compare
    sign_cases = '{16'h7D55, 16'hFE01, 16'h7F81, 16'hFFC1, 16'h8000, 16'h0001, 16'h7C00, 16'hFF80};
    foreach (sign_cases[i]) begin
      for (int fmt = 0; fmt < 2; fmt++) begin
        add_vec(HOP_ABS, half_fmt_e'(fmt), RM_RNE, sign_cases[i], '0, '0, '0, "sign");
        add_vec(HOP_NEG, half_fmt_e'(fmt), RM_RNE, sign_cases[i], '0, '0, '0, "sign");
        foreach (sign_cases[j]) begin
          add_vec(HOP_MIN, half_fmt_e'(fmt), RM_RNE, sign_cases[i], sign_cases[j], '0, '0,
                  "min max compare");
          add_vec(HOP_MAX, half_fmt_e'(fmt), RM_RNE, sign_cases[i], sign_cases[j], '0, '0,
                  "min max compare");
          add_vec(HOP_CMP, half_fmt_e'(fmt), RM_RNE, sign_cases[i], sign_cases[j], '0, '0,
                  "min max compare");
        end
      end
    end

    // narrowing at the limits of each format
    hf_words = '{
        32'h477F_E000,
        32'h477F_EFFF,
        32'h477F_F000,
        32'h477F_F001,
        32'h4780_0000,
        32'h3380_0000,
        32'h3300_0000,
        32'h3300_0001,
        32'h3340_0000,
        32'h32FF_FFFF,
        32'h387F_C000,
        32'h387F_E000,
        32'h387F_DFFF,
        32'h387F_FFFF,
        32'h3880_0000,
        32'h3880_1000,
        32'h3F80_1000,
        32'h3F80_3000,
        32'h7F7F_FFFF,
        32'h0000_0001,
        32'h7F80_0000,
        32'h7F80_0001,
        32'h7FC0_0001,
        32'h0000_0000
    };
    bf_words = '{
        32'h7F7F_FFFF,
        32'h7F7F_8000,
        32'h7F7F_7FFF,
        32'h7F7E_8000,
        32'h0000_0001,
        32'h0000_8000,
        32'h0000_8001,
        32'h0001_0000,
        32'h0001_8000,
        32'h007F_FFFF,
        32'h007F_8000,
        32'h007F_7FFF,
        32'h0080_0000,
        32'h0080_8000,
        32'h3F80_8000,
        32'h3F81_8000,
        32'h7F80_0000,
        32'h7F80_0001,
        32'h7FC0_0001,
        32'h0000_0000
    };
    foreach (hf_words[i]) begin
      add_all_modes(HOP_NARROW, HF_FP16, '0, '0, '0, hf_words[i], "fp16 narrowing");
      add_all_modes(HOP_NARROW, HF_FP16, '0, '0, '0, hf_words[i] ^ 32'h8000_0000, "fp16 narrowing");
    end
    foreach (bf_words[i]) begin
      add_all_modes(HOP_NARROW, HF_BF16, '0, '0, '0, bf_words[i], "bf16 narrowing");
      add_all_modes(HOP_NARROW, HF_BF16, '0, '0, '0, bf_words[i] ^ 32'h8000_0000, "bf16 narrowing");
    end
  endfunction

  // checking

  function automatic string describe(int index);
    vec_t v;
    v = vecs[index];
    return $sformatf(
        "#%0d %s %s %s %s a=%h b=%h c=%h w=%h",
        index,
        v.origin,
        v.op.name(),
        v.fmt == HF_BF16 ? "bf16" : "fp16",
        v.rm.name(),
        v.a,
        v.b,
        v.c,
        v.w
    );
  endfunction

  function automatic void check(int index);
    vec_t v;
    bit   ok;
    v  = vecs[index];
    ok = e3_fflags === v.flags && e3_cmp === v.cmp;
    if (v.op != HOP_CMP) ok = ok && e3_result === v.result;
    checks[index]++;
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (messages < MAX_MESSAGES) begin
        $display("MISMATCH %s: result %h flags %b cmp %b, expected %h flags %b cmp %b", describe(
                 index), e3_result, e3_fflags, e3_cmp, v.result, v.flags, v.cmp);
      end
      messages++;
    end
  endfunction

  // results that the specification fixes, checked apart from the model
  task automatic check_fixed(int index, logic [15:0] result, fp_flags_t flags);
    if (vecs[index].result !== result || vecs[index].flags !== flags) begin
      $display("FAIL: model gives %h flags %b for %s, the specification %h flags %b",
               vecs[index].result, vecs[index].flags, describe(index), result, flags);
      failed++;
    end
  endtask

  // pipeline driver; a stage holds a vector index or -1 for a bubble

  int s1 = -1;
  int s2 = -1;
  int s3 = -1;
  int next = 0;
  int held = 0;
  int cycles = 0;

  task automatic drive_e1(int index);
    if (index >= 0) begin
      e1_ctl = ctl_of(vecs[index].op, vecs[index].fmt);
      e1_a   = vecs[index].a;
      e1_b   = vecs[index].b;
      e1_c   = vecs[index].c;
      e1_w   = vecs[index].w;
    end else begin
      e1_ctl = random_ctl();
      e1_a   = 16'($urandom);
      e1_b   = 16'($urandom);
      e1_c   = 16'($urandom);
      e1_w   = $urandom;
    end
  endtask

  task automatic run_pipeline();
    bit freeze;
    int last_s3;
    last_s3 = -1;
    while (next < vecs.size() || s1 >= 0 || s2 >= 0 || s3 >= 0) begin
      @(negedge clk);
      cycles++;

      e3_valid = s3 >= 0;
      if (s3 >= 0) begin
        e3_ctl = ctl_of(vecs[s3].op, vecs[s3].fmt);
        e3_rm  = vecs[s3].rm;
      end else begin
        e3_ctl = random_ctl();
        e3_rm  = fp_rm_e'($urandom_range(int'(RM_RMM)));
      end
      #1;
      if (s3 >= 0) begin
        if (s3 == last_s3) held++;
        check(s3);
      end
      last_s3 = s3;

      if (s1 < 0 && next < vecs.size() && $urandom_range(9) != 0) s1 = next++;
      freeze  = $urandom_range(9) == 0;
      e2_load = !freeze && (s1 >= 0 || 1'($urandom));
      e3_load = !freeze && (s2 >= 0 || 1'($urandom));
      drive_e1(freeze ? -1 : s1);

      @(posedge clk);
      if (!freeze) begin
        s3 = e3_load ? s2 : -1;
        s2 = e2_load ? s1 : -1;
        s1 = -1;
      end
    end
  endtask

  initial begin
    int vectors;
    int directed;
    int empty;
    int unchecked;

    if (!$value$plusargs("vectors=%d", vectors)) vectors = DEFAULT_VECTORS;
    e2_load  = 1'b0;
    e3_load  = 1'b0;
    e3_valid = 1'b0;
    drive_e1(-1);
    e3_ctl = random_ctl();
    e3_rm  = RM_RNE;

    add_directed();
    directed = vecs.size();
    for (int i = 0; i < vectors; i++) add_random(half_fmt_e'(i % 2));

    require_covers();

    // the exponent range of BF16 by the specification's rules, in case the model shares a fault
    check_fixed(overflow_index + int'(RM_RNE), 16'h7F80, '{of: 1'b1, nx: 1'b1, default: 1'b0});
    check_fixed(overflow_index + int'(RM_RTZ), 16'h7F7F, '{of: 1'b1, nx: 1'b1, default: 1'b0});
    check_fixed(overflow_index + int'(RM_RUP), 16'h7F80, '{of: 1'b1, nx: 1'b1, default: 1'b0});
    check_fixed(overflow_index + 5 + int'(RM_RNE), 16'hFF80,
                '{of: 1'b1, nx: 1'b1, default: 1'b0});
    check_fixed(overflow_index + 5 + int'(RM_RUP), 16'hFF7F,
                '{of: 1'b1, nx: 1'b1, default: 1'b0});
    check_fixed(tiny_index + int'(RM_RNE), 16'h0000, '{uf: 1'b1, nx: 1'b1, default: 1'b0});
    check_fixed(tiny_index + int'(RM_RUP), 16'h0001, '{uf: 1'b1, nx: 1'b1, default: 1'b0});
    check_fixed(tiny_index + int'(RM_RDN), 16'h0000, '{uf: 1'b1, nx: 1'b1, default: 1'b0});

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    run_pipeline();

    unchecked = 0;
    foreach (checks[i]) if (checks[i] == 0) unchecked++;
    if (unchecked != 0) begin
      $display("FAIL: %0d vectors never reached E3", unchecked);
      failed++;
    end

    // every cover point must be reached
    empty = 0;
    foreach (hits[name]) $display("  %s: %0d", name, hits[name]);
    foreach (required[i]) begin
      if (!hits.exists(required[i])) begin
        $display("FAIL: cover point %s not reached", required[i]);
        empty++;
      end
    end
    if (held == 0) begin
      $display("FAIL: no result was held in E3 across a freeze");
      empty++;
    end

    $display("%0d directed and %0d random vectors, %0d cycles, %0d checks held in E3", directed,
             vecs.size() - directed, cycles, held);
    if (messages > MAX_MESSAGES)
      $display("%0d further mismatches not shown", messages - MAX_MESSAGES);
    $display("%0d passed, %0d failed, %0d cover points empty", passed, failed, empty);
    if (failed != 0 || empty != 0) $fatal(1, "half datapath test failed");
    $finish;
  end

endmodule
