`include "smg_assert.svh"

module smg_fma_lane
  import smg_pkg::*;
  import smg_mac_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      e2_load_i,
    input  logic      e3_load_i,
    input  logic      e3_valid_i,
    input  fp_ctl_t   e1_ctl_i,
    input  logic      e2_half_i,
    input  fp_kind_e  e3_kind_i,
    input  logic      e3_half_i,
    input  half_ctl_t e3_hc_i,
    input  fp_rm_e    e3_rm_i,
    input  word_t     e1_a_i,
    input  word_t     e1_b_i,
    input  word_t     e1_c_i,
    output word_t     e3_result_o,
    output fp_flags_t e3_fflags_o,
    output flags_t    e3_cmp_o
);

  localparam int unsigned SHAMT_W = 7;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned HALVES = XLEN / HALF_W;
  localparam int unsigned ADD_LSB = FMA_W - FP_MANT_W;
  localparam int unsigned INT_LSB = 45;
  localparam int FP_BIAS = 127;
  localparam int EXP_ONES = 255;
  localparam int Q31_SCALE = 31;
  // field exponent gap between a product and an unshifted addend
  localparam int ALIGN_GAP = 27;
  // alignment shift that puts the units bit of a float at INT_LSB
  localparam int F2I_SHIFT = 157;
  // field exponents of an integer placed at bits 75:44
  localparam int I2F_EXP = 131;
  // binary32 bias less the FP16 bias, added once for each FP16 factor
  localparam int HF_REBIAS = 112;

  typedef logic signed [FP_EXP_W-1:0] exp_t;

  typedef struct packed {
    logic                 sign;
    exp_t                 exp;
    logic [FP_MANT_W-1:0] mant;
    logic                 zero;
    logic infinite;
    logic                 nan;
    logic                 snan;
  } unpacked_t;

  typedef struct packed {
    logic    valid;
    word_t   value;
    logic    nv;
    fp_cmp_t cmp;
  } fixed_t;

  function automatic unpacked_t unpack_single(word_t w);
    unpacked_t u;
    logic exp_zero;
    logic exp_ones;
    exp_zero = w[30:23] == 8'h00;
    exp_ones = w[30:23] == 8'hFF;
    u.sign = w[31];
    u.exp = exp_zero ? exp_t'(1) : exp_t'({1'b0, w[30:23]});
    u.mant = {!exp_zero, w[22:0]};
    u.zero = exp_zero && w[22:0] == '0;
    u.infinite = exp_ones && w[22:0] == '0;
    u.nan = exp_ones && w[22:0] != '0;
    u.snan = u.nan && !w[22];
    return u;
  endfunction

  // A multiplier operand from its one-hot source. A BF16 half widens by a shift, an FP16
  // half keeps its own exponent field, rebiased in the product exponent, and an FP16
  // subnormal stays unnormalized with the exponent of the smallest normal.
  function automatic unpacked_t unpack_src(word_t w, logic [WSRC_NUM-1:0] src);
    unpacked_t u;
    logic word_high;
    logic fp16;
    logic [7:0] exp_field;
    logic [FP_MANT_W-2:0] frac;
    logic exp_zero;
    logic exp_ones;

    word_high = src[WSRC_WORD] || src[WSRC_BF_H1];
    fp16 = src[WSRC_HF_H0] || src[WSRC_HF_H1];
    exp_field = ({8{word_high}} & w[30:23]) | ({8{src[WSRC_BF_H0]}} & w[14:7]) |
        {3'b000, {5{src[WSRC_HF_H1]}} & w[30:26]} | {3'b000, {5{src[WSRC_HF_H0]}} & w[14:10]} |
        ({8{src[WSRC_ONE]}} & FP_ONE[30:23]);
    frac = ({23{src[WSRC_WORD]}} & w[22:0]) | {{7{src[WSRC_BF_H1]}} & w[22:16], 16'h0000} |
        {{7{src[WSRC_BF_H0]}} & w[6:0], 16'h0000} | {{10{src[WSRC_HF_H1]}} & w[25:16], 13'h0000} |
        {{10{src[WSRC_HF_H0]}} & w[9:0], 13'h0000};

    exp_zero = exp_field == 8'h00;
    exp_ones = exp_field[4:0] == 5'h1F && (fp16 || exp_field[7:5] == 3'b111);
    u.sign = ((word_high || src[WSRC_HF_H1]) && w[31]) ||
        ((src[WSRC_BF_H0] || src[WSRC_HF_H0]) && w[15]);
    u.exp = exp_zero ? exp_t'(1) : exp_t'({1'b0, exp_field});
    u.mant = {!exp_zero, frac};
    u.zero = exp_zero && frac == '0;
    u.infinite = exp_ones && frac == '0;
    u.nan = exp_ones && frac != '0;
    u.snan = u.nan && !frac[22];
    return u;
  endfunction

  function automatic logic rounds_up(fp_rm_e rm, logic sign, logic lsb, logic rnd, logic stk);
    unique case (rm)
      RM_RNE:  return rnd && (stk || lsb);
      RM_RTZ:  return 1'b0;
      RM_RDN:  return sign && (rnd || stk);
      RM_RUP:  return !sign && (rnd || stk);
      RM_RMM:  return rnd;
      default: return 1'b0;
    endcase
  endfunction

  // A tree of pairs, the upper half first, so the count is not a chain through every
  // bit. Ones below the field stop the count at FMA_W. E2 runs the first LZC_SPLIT
  // levels and E3 the rest.
  localparam int unsigned LZC_PAD_W = 1 << FMA_LZC_W;
  localparam int unsigned LZC_SPLIT = 4;
  localparam int unsigned LZC_BLOCKS = LZC_PAD_W >> LZC_SPLIT;

  typedef struct packed {
    logic [LZC_BLOCKS-1:0]                any;
    logic [LZC_BLOCKS-1:0][LZC_SPLIT-1:0] count;
  } lzc_part_t;

  function automatic lzc_part_t lzc_part(logic [FMA_W-1:0] v);
    logic      [LZC_PAD_W-1:0]                padded;
    logic      [LZC_PAD_W-1:0]                any;
    logic      [LZC_PAD_W-1:0][LZC_SPLIT-1:0] count;
    logic                                     any_next;
    logic      [LZC_SPLIT-1:0]                count_next;
    lzc_part_t                                part;

    padded = {v, {(LZC_PAD_W - FMA_W) {1'b1}}};
    for (int j = 0; j < LZC_PAD_W; j++) begin
      any[j]   = padded[LZC_PAD_W-1-j];
      count[j] = '0;
    end
    for (int level = 1; level <= LZC_SPLIT; level++) begin
      for (int j = 0; j < (LZC_PAD_W >> level); j++) begin
        any_next   = any[2*j] || any[2*j+1];
        count_next = any[2*j] ? count[2*j] : (count[2*j+1] | LZC_SPLIT'(1 << (level - 1)));
        any[j]     = any_next;
        count[j]   = count_next;
      end
    end
    for (int j = 0; j < LZC_BLOCKS; j++) begin
      part.any[j]   = any[j];
      part.count[j] = count[j];
    end
    return part;
  endfunction

  function automatic logic [FMA_LZC_W-1:0] lzc_done(lzc_part_t part);
    logic [LZC_BLOCKS-1:0]                any;
    logic [LZC_BLOCKS-1:0][FMA_LZC_W-1:0] count;
    logic                                 any_next;
    logic [ FMA_LZC_W-1:0]                count_next;

    for (int j = 0; j < LZC_BLOCKS; j++) begin
      any[j]   = part.any[j];
      count[j] = FMA_LZC_W'(part.count[j]);
    end
    for (int level = LZC_SPLIT + 1; level <= FMA_LZC_W; level++) begin
      for (int j = 0; j < (LZC_PAD_W >> level); j++) begin
        any_next   = any[2*j] || any[2*j+1];
        count_next = any[2*j] ? count[2*j] : (count[2*j+1] | FMA_LZC_W'(1 << (level - 1)));
        any[j]     = any_next;
        count[j]   = count_next;
      end
    end
    return count[0];
  endfunction

  // Sklansky parallel prefix over the operand bits, with the carry in as bit 0
  function automatic logic [FMA_W:0] sklansky_add(logic [FMA_W-1:0] a, logic [FMA_W-1:0] b,
                                                  logic cin);
    localparam int unsigned PREFIX_N = FMA_W + 1;
    localparam int unsigned PREFIX_LEVELS = $clog2(PREFIX_N);
    logic [PREFIX_N-1:0] half;
    logic [PREFIX_N-1:0] gen;
    logic [PREFIX_N-1:0] prop;
    logic [PREFIX_LEVELS-1:0] low;

    half = {a ^ b, 1'b0};
    gen  = {a & b, cin};
    prop = half;
    for (int level = 0; level < PREFIX_LEVELS; level++) begin
      for (int unsigned i = 0; i < PREFIX_N; i++) begin
        if (i[level]) begin
          low = PREFIX_LEVELS'(((i >> level) << level) - 1);
          gen[i] = gen[i] || (prop[i] && gen[low]);
          prop[i] = prop[i] && prop[low];
        end
      end
    end
    return {gen[PREFIX_N-1], half[PREFIX_N-1:1] ^ gen[PREFIX_N-2:0]};
  endfunction

  // total order with -0 below +0, NaNs excluded by the caller
  function automatic logic word_less(word_t a, word_t b);
    if (a[31] != b[31]) return a[31];
    if (!a[31]) return a[30:0] < b[30:0];
    return a[30:0] > b[30:0];
  endfunction

  // unpack, multiply and align in E1

  // The sources are decoded into registered one-hot selects, so the multiplier sees only
  // an AND-OR in front of it. Operations that do not multiply select no source, which
  // gives a zero product.
  word_t z_word;
  unpacked_t ux;
  unpacked_t uy;
  unpacked_t uz;

  always_comb begin
    z_word = e1_c_i;
    if (e1_ctl_i.add_op) z_word = e1_b_i;
    if (e1_ctl_i.mul_op) z_word = '0;
    if (e1_ctl_i.kind == FK_F2I) z_word = e1_a_i;
  end

  assign ux = unpack_src(e1_a_i, e1_ctl_i.x_src);
  assign uy = unpack_src(e1_b_i, e1_ctl_i.y_src);
  assign uz = unpack_single(z_word);

  logic e1_arith;
  logic [FP_PROD_W-1:0] e1_prod;

  assign e1_arith = e1_ctl_i.kind == FK_ARITH;
  assign e1_prod  = ux.mant * uy.mant;

  // product and addend signs
  logic sign_prod;
  logic sign_add;

  always_comb begin
    sign_prod = ux.sign ^ uy.sign ^ e1_ctl_i.neg_prod;
    sign_add  = e1_ctl_i.mul_op ? sign_prod : uz.sign ^ e1_ctl_i.neg_add;
    if (e1_ctl_i.kind == FK_F2I) begin
      sign_prod = uz.sign;
      sign_add  = uz.sign;
    end else if (e1_ctl_i.kind == FK_I2F) begin
      sign_prod = e1_a_i[31];
      sign_add  = e1_a_i[31];
    end
  end

  // the addend starts at bits 75:52 and moves right by its distance below the product
  exp_t exp_prod;
  exp_t shamt_raw;
  exp_t e1_exp;
  logic [SHAMT_W-1:0] shamt;
  logic [4:0] lost_bits;
  logic [FMA_W-1:0] e1_add;
  logic e1_sticky;
  word_t int_mag;

  exp_t exp_const;
  logic x_fp16;
  logic y_fp16;

  assign x_fp16 = e1_ctl_i.x_src[WSRC_HF_H0] || e1_ctl_i.x_src[WSRC_HF_H1];
  assign y_fp16 = e1_ctl_i.y_src[WSRC_HF_H0] || e1_ctl_i.y_src[WSRC_HF_H1];

  always_comb begin
    exp_const = exp_t'(-FP_BIAS);
    if (x_fp16) exp_const = exp_const + exp_t'(HF_REBIAS);
    if (y_fp16) exp_const = exp_const + exp_t'(HF_REBIAS);
  end

  always_comb begin
    exp_prod = ux.exp + uy.exp + exp_const;
    if (e1_ctl_i.kind == FK_F2I) begin
      shamt_raw = exp_t'(F2I_SHIFT) - uz.exp - (e1_ctl_i.fixed ? exp_t'(Q31_SCALE) : exp_t'(0));
    end else begin
      shamt_raw = exp_t'(ALIGN_GAP) + exp_prod - uz.exp;
    end

    // a zero product takes no part in alignment, so the addend passes unshifted
    if (e1_arith && (ux.zero || uy.zero)) shamt_raw = exp_t'(-1);

    if (shamt_raw < 0) shamt = '0;
    else if (shamt_raw > exp_t'(FMA_W)) shamt = SHAMT_W'(FMA_W);
    else shamt = shamt_raw[SHAMT_W-1:0];

    if (shamt_raw <= exp_t'(ADD_LSB)) lost_bits = '0;
    else if (shamt_raw >= exp_t'(ADD_LSB + FP_MANT_W)) lost_bits = 5'(FP_MANT_W);
    else lost_bits = 5'(shamt_raw - exp_t'(ADD_LSB));

    e1_exp = (shamt_raw < 0) ? uz.exp - exp_t'(ALIGN_GAP) : exp_prod;
    e1_add = {uz.mant, {ADD_LSB{1'b0}}} >> shamt;
    e1_sticky = (uz.mant & ~({FP_MANT_W{1'b1}} << lost_bits)) != '0;

    int_mag = e1_a_i[31] ? -e1_a_i : e1_a_i;
    if (e1_ctl_i.kind == FK_I2F) begin
      e1_exp = exp_t'(I2F_EXP) - (e1_ctl_i.fixed ? exp_t'(Q31_SCALE) : exp_t'(0));
      e1_add = {int_mag, {(FMA_W - XLEN) {1'b0}}};
      e1_sticky = 1'b0;
    end
  end

  // special operands and the compare-class operations
  fixed_t e1_fixed;
  logic   nan_in;
  logic   snan_in;
  logic   prod_inf;
  logic   invalid;
  logic   a_less;
  logic   both_nan;
  logic   both_zero;
  exp_t   conv_exp;

  always_comb begin
    nan_in = ux.nan || uy.nan || uz.nan;
    snan_in = ux.snan || uy.snan || uz.snan;
    prod_inf = (ux.infinite && !uy.nan && !uy.zero) || (uy.infinite && !ux.nan && !ux.zero);
    invalid = (ux.infinite && uy.zero) || (ux.zero && uy.infinite) ||
              (prod_inf && uz.infinite && sign_prod != sign_add);
    a_less = word_less(e1_a_i, e1_b_i);
    both_nan = ux.nan && uy.nan;
    both_zero = ux.zero && uy.zero;
    conv_exp = uz.exp - exp_t'(FP_BIAS + FP_MANT_W - 1) + (e1_ctl_i.fixed ? exp_t'(Q31_SCALE) : exp_t'(0));

    e1_fixed = '0;
    unique case (e1_ctl_i.kind)
      FK_ARITH: begin
        if (nan_in || invalid) begin
          e1_fixed.valid = 1'b1;
          e1_fixed.value = FP_DEFAULT_NAN;
          e1_fixed.nv = snan_in || invalid;
        end else if (prod_inf || uz.infinite) begin
          e1_fixed.valid = 1'b1;
          e1_fixed.value = {prod_inf ? sign_prod : sign_add, FP_INF[30:0]};
        end
      end
      FK_F2I: begin
        if (uz.nan) begin
          e1_fixed.valid = 1'b1;
          e1_fixed.value = INT_MAX;
          e1_fixed.nv = 1'b1;
        end else if (conv_exp >= exp_t'(XLEN - FP_MANT_W)) begin
          e1_fixed.valid = 1'b1;
          e1_fixed.value = uz.sign ? INT_MIN : INT_MAX;
          e1_fixed.nv = !(uz.sign && conv_exp == exp_t'(XLEN - FP_MANT_W) && uz.mant == 24'h80_0000);
        end
      end
      FK_I2F:  ;
      FK_MIN, FK_MAX: begin
        e1_fixed.valid = 1'b1;
        e1_fixed.nv = ux.snan || uy.snan;
        if (both_nan) e1_fixed.value = FP_DEFAULT_NAN;
        else if (ux.nan) e1_fixed.value = e1_b_i;
        else if (uy.nan) e1_fixed.value = e1_a_i;
        else if (a_less ^ (e1_ctl_i.kind == FK_MAX)) e1_fixed.value = e1_a_i;
        else e1_fixed.value = e1_b_i;
      end
      FK_CMP: begin
        e1_fixed.valid = 1'b1;
        e1_fixed.nv = ux.snan || uy.snan;
        e1_fixed.cmp.un = ux.nan || uy.nan;
        e1_fixed.cmp.eq = !e1_fixed.cmp.un && (e1_a_i == e1_b_i || both_zero);
        e1_fixed.cmp.lt = !e1_fixed.cmp.un && !both_zero && a_less;
      end
      FK_ABS: begin
        e1_fixed.valid = 1'b1;
        e1_fixed.value = {1'b0, e1_a_i[30:0]};
      end
      FK_NEG: begin
        e1_fixed.valid = 1'b1;
        e1_fixed.value = {!e1_a_i[31], e1_a_i[30:0]};
      end
      default: ;
    endcase
  end

  // E2 registers
  logic [FP_PROD_W-1:0] e2_prod_q;
  logic [FMA_W-1:0] e2_add_q;
  logic e2_sticky_q;
  logic e2_sub_q;
  logic e2_sign_prod_q;
  logic e2_sign_add_q;
  exp_t e2_exp_q;
  fixed_t e2_fixed_q;

  // the binary32 datapath holds still while the halves work, and the halves the other way
  logic wide_e2_load;
  logic wide_e3_load;
  logic half_e2_load;
  logic half_e3_load;

  assign wide_e2_load = e2_load_i && !e1_ctl_i.half;
  assign wide_e3_load = e3_load_i && !e2_half_i;
  assign half_e2_load = e2_load_i && e1_ctl_i.half;
  assign half_e3_load = e3_load_i && e2_half_i;

  always_ff @(posedge clk_i) begin
    if (wide_e2_load) begin
      e2_prod_q <= e1_prod;
      e2_add_q <= e1_add;
      e2_sticky_q <= e1_sticky;
      e2_sub_q <= sign_prod ^ sign_add;
      e2_sign_prod_q <= sign_prod;
      e2_sign_add_q <= sign_add;
      e2_exp_q <= e1_exp;
      e2_fixed_q <= e1_fixed;
    end
  end

  // add or subtract in E2

  // an effective subtraction with addend bits below the field borrows one, and the
  // remainder of that unit stays in the sticky bit
  logic [FMA_W-1:0] prod_field;
  logic [FMA_W-1:0] sum;
  logic [FMA_W:0] diff_prod;
  logic [FMA_W-1:0] diff_add;
  logic e2_neg;
  logic [FMA_W-1:0] e2_mag;
  logic e2_sign;
  lzc_part_t e2_lzc;

  assign prod_field = {{(FMA_W - FP_PROD_W - 2) {1'b0}}, e2_prod_q, 2'b00};

  // The three adders are written as prefix trees, which synthesis keeps, where an
  // add operator was built as a carry chain. The carries out of the sum and of the
  // reversed difference are not used.
  logic [FMA_W:0] prod_minus_add;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FMA_W:0] add_minus_prod;
  logic [FMA_W:0] prod_plus_add;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prod_plus_add = sklansky_add(prod_field, e2_add_q, 1'b0);
  assign prod_minus_add = sklansky_add(prod_field, ~e2_add_q, !e2_sticky_q);
  assign add_minus_prod = sklansky_add(e2_add_q, ~prod_field, 1'b1);
  assign sum = prod_plus_add[FMA_W-1:0];
  assign diff_prod = {!prod_minus_add[FMA_W], prod_minus_add[FMA_W-1:0]};
  assign diff_add = add_minus_prod[FMA_W-1:0];
  assign e2_neg = e2_sub_q && diff_prod[FMA_W];

  always_comb begin
    if (!e2_sub_q) e2_mag = sum;
    else if (e2_neg) e2_mag = diff_add;
    else e2_mag = diff_prod[FMA_W-1:0];
  end

  assign e2_sign = e2_neg ? e2_sign_add_q : e2_sign_prod_q;

  // normalization shift limit, where the exponent reaches 1
  exp_t e2_limit;
  logic [FMA_W-1:0] e2_marker;

  assign e2_limit = e2_exp_q + exp_t'(ALIGN_GAP - 1);

  always_comb begin
    e2_marker = '0;
    if (e2_limit >= 0 && e2_limit < exp_t'(FMA_W)) begin
      e2_marker = {1'b1, (FMA_W - 1)'(0)} >> e2_limit[FMA_LZC_W-1:0];
    end
  end

  // A marker one at the limit stops the count there, which makes the count the
  // normalization shift itself. Each candidate is counted before the sign of the
  // difference selects one, so the counts do not wait for the adder carry.
  lzc_part_t lzc_sum;
  lzc_part_t lzc_diff_prod;
  lzc_part_t lzc_diff_add;

  assign lzc_sum = lzc_part(sum | e2_marker);
  assign lzc_diff_prod = lzc_part(diff_prod[FMA_W-1:0] | e2_marker);
  assign lzc_diff_add = lzc_part(diff_add | e2_marker);

  always_comb begin
    if (!e2_sub_q) e2_lzc = lzc_sum;
    else if (e2_neg) e2_lzc = lzc_diff_add;
    else e2_lzc = lzc_diff_prod;
  end

  // E3 registers
  logic [FMA_W-1:0] e3_mag_q;
  lzc_part_t e3_lzc_q;
  logic e3_sticky_q;
  logic e3_sign_q;
  logic e3_sub_q;
  exp_t e3_limit_q;
  fixed_t e3_fixed_q;

  always_ff @(posedge clk_i) begin
    if (wide_e3_load) begin
      e3_mag_q <= e2_mag;
      e3_lzc_q <= e2_lzc;
      e3_sticky_q <= e2_sticky_q;
      e3_sign_q <= e2_sign;
      e3_sub_q <= e2_sub_q;
      e3_limit_q <= e2_limit;
      e3_fixed_q <= e2_fixed_q;
    end
  end

  // normalize and round in E3

  // the shift stops where the exponent reaches 1, which leaves subnormals in place
  logic [FMA_LZC_W-1:0] norm_shift;
  logic [FMA_W-1:0] norm;
  exp_t exp_less;
  logic [FP_MANT_W-1:0] mant;
  logic rnd_bit;
  logic stk_bit;
  logic exact_zero;
  logic inc;
  logic [XLEN-2:0] packed_sum;
  logic overflow;
  logic inexact;
  logic tiny;
  logic to_inf;
  word_t finite_value;
  fp_flags_t fp_flags;

  always_comb begin
    norm_shift = lzc_done(e3_lzc_q);
    norm = e3_mag_q << norm_shift;
    exp_less = e3_limit_q - exp_t'(norm_shift);

    mant = norm[FMA_W-1-:FP_MANT_W];
    rnd_bit = norm[ADD_LSB-1];
    stk_bit = norm[ADD_LSB-2:0] != '0 || e3_sticky_q;
    exact_zero = e3_mag_q == '0 && !e3_sticky_q;
    inc = rounds_up(e3_rm_i, e3_sign_q, mant[0], rnd_bit, stk_bit);
    inexact = rnd_bit || stk_bit;

    // exponent minus one plus the hidden bit yields the biased exponent or zero
    packed_sum = {exp_less[7:0], {(FP_MANT_W - 1) {1'b0}}} + (XLEN - 1)'(mant) + (XLEN - 1)'(inc);

    // Overflow is decided without the carry of the sum above, because below 254 only an
    // exponent of 253 reaches 255, when the increment carries through a full significand.
    overflow = exp_less >= exp_t'(EXP_ONES - 1) ||
        (exp_less == exp_t'(EXP_ONES - 2) && mant == '1 && inc);

    // tininess after rounding, as if the exponent range were unbounded
    tiny = !norm[FMA_W-1] && !(norm[FMA_W-2-:FP_MANT_W] == '1 &&
                               rounds_up(e3_rm_i, e3_sign_q, norm[ADD_LSB-1], norm[ADD_LSB-2],
                                         norm[ADD_LSB-3:0] != '0 || e3_sticky_q));

    to_inf = e3_rm_i == RM_RNE || e3_rm_i == RM_RMM || (e3_rm_i == RM_RUP && !e3_sign_q) ||
             (e3_rm_i == RM_RDN && e3_sign_q);

    fp_flags = '0;
    if (!exact_zero && overflow) begin
      fp_flags.of = 1'b1;
      fp_flags.nx = 1'b1;
    end else if (!exact_zero) begin
      fp_flags.nx = inexact;
      fp_flags.uf = tiny && inexact;
    end
  end

  // float to integer, with the integer part at bits 75:45
  logic [XLEN-2:0] conv_int;
  logic conv_rnd;
  logic conv_stk;
  logic [XLEN-1:0] conv_mag;
  word_t int_value;
  fp_flags_t int_flags;

  always_comb begin
    conv_int = e3_mag_q[FMA_W-1:INT_LSB];
    conv_rnd = e3_mag_q[INT_LSB-1];
    conv_stk = e3_mag_q[INT_LSB-2:0] != '0 || e3_sticky_q;
    conv_mag = {1'b0, conv_int} +
        XLEN'(rounds_up(e3_rm_i, e3_sign_q, conv_int[0], conv_rnd, conv_stk));
    int_flags = '0;
    if (!e3_sign_q && conv_mag[XLEN-1]) begin
      int_value = INT_MAX;
      int_flags.nv = 1'b1;
    end else begin
      int_value = e3_sign_q ? -conv_mag : conv_mag;
      int_flags.nx = conv_rnd || conv_stk;
    end
  end

  // half datapaths, half 0 on bits 15:0

  logic [HALVES-1:0][HALF_W-1:0] half_a;
  logic [HALVES-1:0][HALF_W-1:0] half_b;
  logic [HALVES-1:0][HALF_W-1:0] half_c;
  word_t [HALVES-1:0] half_w;
  logic [HALVES-1:0][HALF_W-1:0] half_result;
  fp_flags_t [HALVES-1:0] half_fflags;
  fp_cmp_t [HALVES-1:0] half_cmp;

  // a packed broadcast takes half 0 of b[0] in both halves
  assign half_a = e1_a_i;
  assign half_b = {e1_ctl_i.bcast ? e1_b_i[HALF_W-1:0] : e1_b_i[XLEN-1:HALF_W], e1_b_i[HALF_W-1:0]};
  assign half_c = e1_c_i;
  assign half_w = {e1_b_i, e1_a_i};

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    smg_fma_half u_half (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .e2_load_i  (half_e2_load),
        .e3_load_i  (half_e3_load),
        .e3_valid_i (e3_valid_i && e3_half_i),
        .e1_ctl_i   (e1_ctl_i.hc),
        .e3_ctl_i   (e3_hc_i),
        .e3_rm_i    (e3_rm_i),
        .e1_a_i     (half_a[h]),
        .e1_b_i     (half_b[h]),
        .e1_c_i     (half_c[h]),
        .e1_w_i     (half_w[h]),
        .e3_result_o(half_result[h]),
        .e3_fflags_o(half_fflags[h]),
        .e3_cmp_o   (half_cmp[h])
    );
  end

  // result select, ahead of the E4 register

  // LE of a word needs each half to be less or equal on its own
  flags_t half_flags;

  always_comb begin
    half_flags.eq = half_cmp[0].eq && half_cmp[1].eq;
    half_flags.lt = half_cmp[0].lt && half_cmp[1].lt;
    half_flags.le = (half_cmp[0].lt || half_cmp[0].eq) && (half_cmp[1].lt || half_cmp[1].eq);
    half_flags.un = half_cmp[0].un || half_cmp[1].un;
  end

  // The selects are decoded from registers and every candidate enters one AND-OR, so the
  // rounded binary32 word passes no priority chain and waits only for its own overflow.
  logic  sel_half;
  logic  sel_fixed;
  logic  sel_int;
  logic  sel_fp;
  logic  sel_zero;
  logic  sel_over;
  logic  sel_finite;
  word_t zero_value;
  word_t over_value;

  assign sel_half = e3_half_i;
  assign sel_fixed = !e3_half_i && e3_fixed_q.valid;
  assign sel_int = !e3_half_i && !e3_fixed_q.valid && e3_kind_i == FK_F2I;
  assign sel_fp = !e3_half_i && !e3_fixed_q.valid && e3_kind_i != FK_F2I;
  assign sel_zero = sel_fp && exact_zero;
  assign sel_over = sel_fp && !exact_zero && overflow;
  assign sel_finite = sel_fp && !exact_zero && !overflow;

  assign zero_value = {e3_sub_q ? e3_rm_i == RM_RDN : e3_sign_q, 31'd0};
  assign over_value = {e3_sign_q, to_inf ? FP_INF[30:0] : FP_MAX_FINITE[30:0]};
  assign finite_value = {e3_sign_q, packed_sum};

  assign e3_result_o = ({XLEN{sel_half}} & half_result) |
      ({XLEN{sel_fixed}} & e3_fixed_q.value) | ({XLEN{sel_int}} & int_value) |
      ({XLEN{sel_zero}} & zero_value) | ({XLEN{sel_over}} & over_value) |
      ({XLEN{sel_finite}} & finite_value);

  // flags and compare bits
  always_comb begin
    e3_cmp_o = '{
        eq: e3_fixed_q.cmp.eq,
        lt: e3_fixed_q.cmp.lt,
        le: e3_fixed_q.cmp.lt || e3_fixed_q.cmp.eq,
        un: e3_fixed_q.cmp.un
    };
    if (e3_half_i) begin
      e3_fflags_o = half_fflags[0] | half_fflags[1];
      e3_cmp_o = half_flags;
    end else if (e3_fixed_q.valid) begin
      e3_fflags_o = '{nv: e3_fixed_q.nv, default: 1'b0};
    end else if (e3_kind_i == FK_F2I) begin
      e3_fflags_o = int_flags;
    end else begin
      e3_fflags_o = fp_flags;
    end
  end

  logic unused_zero;
  assign unused_zero = uz.zero;

  // checks
`ifndef SYNTHESIS
  exp_t exp_res;
  assign exp_res = exp_less + exp_t'(1);
`endif

  `SMG_ASSERT(CtlKnownE1, e2_load_i |-> !$isunknown(e1_ctl_i))
  `SMG_ASSERT(ResultKnownE3, e3_valid_i |-> !$isunknown({e3_result_o, e3_fflags_o, e3_cmp_o}))
  `SMG_ASSERT(
      ShiftLimitE3,
      e3_valid_i && !e3_half_i && !e3_fixed_q.valid && e3_kind_i != FK_F2I |-> exp_res >= exp_t'(1))
  `SMG_ASSERT(NoDivideByZero, e3_valid_i |-> !e3_fflags_o.dz)
  `SMG_ASSERT(SourceOneHotE1, e2_load_i |-> $onehot0(e1_ctl_i.x_src) && $onehot0(e1_ctl_i.y_src))
  `SMG_ASSERT(ArithSourcesE1, e2_load_i && !e1_ctl_i.half && e1_arith |-> $onehot(e1_ctl_i.x_src)
                              && $onehot(e1_ctl_i.y_src))
  `SMG_ASSERT(NoConstantX, e2_load_i |-> !e1_ctl_i.x_src[WSRC_ONE])
  `SMG_ASSERT(HalfNoWideSource,
              e2_load_i && e1_ctl_i.half |-> e1_ctl_i.x_src == '0 && e1_ctl_i.y_src == '0)
  `SMG_ASSERT(WideSameFormat, e2_load_i && !e1_ctl_i.y_src[WSRC_ONE] |-> x_fp16 == y_fp16)
  `SMG_ASSERT(
      HalfCmpOrdered,
      e3_valid_i && e3_half_i && e3_hc_i.kind == FK_CMP |-> !e3_cmp_o.un || e3_cmp_o[2:0] == '0)

endmodule
