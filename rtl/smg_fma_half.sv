`include "smg_assert.svh"

module smg_fma_half
  import smg_pkg::*;
  import smg_mac_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             e2_load_i,
    input  logic             e3_load_i,
    input  logic             e3_valid_i,
    input  half_ctl_t        e1_ctl_i,
    input  half_ctl_t        e3_ctl_i,
    input  fp_rm_e           e3_rm_i,
    input  logic      [15:0] e1_a_i,
    input  logic      [15:0] e1_b_i,
    input  logic      [15:0] e1_c_i,
    input  word_t            e1_w_i,
    output logic      [15:0] e3_result_o,
    output fp_flags_t        e3_fflags_o,
    output fp_cmp_t          e3_cmp_o
);

  // BF16 significands are left-aligned in the FP16 width, with three zero bits below
  localparam int unsigned HALF_W = 16;
  localparam int unsigned MANT_W = 11;
  localparam int unsigned BF_MANT_W = 8;
  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned SUM_W = 3 * MANT_W + 4;
  localparam int unsigned LZC_W = 6;
  localparam int unsigned SHAMT_W = 6;

  // a narrowed binary32 significand keeps 13 bits and one sticky bit below them
  localparam int unsigned ADDEND_W = 14;
  localparam int unsigned ADD_LSB = SUM_W - MANT_W;
  localparam int unsigned LOST_W = 4;

  localparam int HF_BIAS = 15;
  localparam int BF_BIAS = 127;
  localparam int HF_EXP_ONES = 31;
  localparam int BF_EXP_ONES = 255;
  // rebias of a binary32 exponent into FP16
  localparam int HF_REBIAS = 112;
  // field exponent gap between a product and an unshifted addend
  localparam int ALIGN_GAP = 14;

  localparam logic [HALF_W-1:0] HF_ONE = 16'h3C00;
  localparam logic [HALF_W-1:0] BF_ONE = 16'h3F80;
  localparam logic [HALF_W-2:0] HF_INF = 15'h7C00;
  localparam logic [HALF_W-2:0] BF_INF = 15'h7F80;
  localparam logic [HALF_W-2:0] HF_MAX_FINITE = 15'h7BFF;
  localparam logic [HALF_W-2:0] BF_MAX_FINITE = 15'h7F7F;

  typedef logic signed [FP_EXP_W-1:0] exp_t;

  typedef struct packed {
    logic                sign;
    exp_t                exp;
    logic [ADDEND_W-1:0] mant;
    logic                zero;
    logic infinite;
    logic                nan;
    logic                snan;
  } unpacked_t;

  typedef struct packed {
    logic              valid;
    logic [HALF_W-1:0] value;
    logic              nv;
    fp_cmp_t           cmp;
  } fixed_t;

  function automatic unpacked_t unpack(half_fmt_e fmt, logic [HALF_W-1:0] h);
    unpacked_t u;
    logic [7:0] exp_field;
    logic [MANT_W-2:0] frac;
    logic exp_zero;
    logic exp_ones;

    if (fmt == HF_BF16) begin
      exp_field = h[14:7];
      frac = {h[6:0], 3'b000};
      exp_ones = h[14:7] == 8'hFF;
    end else begin
      exp_field = {3'b000, h[14:10]};
      frac = h[9:0];
      exp_ones = h[14:10] == 5'h1F;
    end
    exp_zero = exp_field == '0;
    u.sign = h[15];
    u.exp = exp_zero ? exp_t'(1) : exp_t'({1'b0, exp_field});
    u.mant = {!exp_zero, frac, 3'b000};
    u.zero = exp_zero && frac == '0;
    u.infinite = exp_ones && frac == '0;
    u.nan = exp_ones && frac != '0;
    u.snan = u.nan && !frac[MANT_W-2];
    return u;
  endfunction

  // binary32 exponent left in its own bias; the caller folds the rebias into its constants
  function automatic unpacked_t unpack_word(word_t w);
    unpacked_t u;
    logic exp_zero;
    logic exp_ones;
    exp_zero = w[30:23] == 8'h00;
    exp_ones = w[30:23] == 8'hFF;
    u.sign = w[31];
    u.exp = exp_zero ? exp_t'(1) : exp_t'({1'b0, w[30:23]});
    u.mant = {!exp_zero, w[22:11], w[10:0] != '0};
    u.zero = exp_zero && w[22:0] == '0;
    u.infinite = exp_ones && w[22:0] == '0;
    u.nan = exp_ones && w[22:0] != '0;
    u.snan = u.nan && !w[22];
    return u;
  endfunction

  // the reserved encodings of the rounding mode round to nearest even
  function automatic logic round_up(fp_rm_e rm, logic sign, logic lsb, logic rnd, logic stk);
    logic up;
    unique case (rm)
      RM_RTZ:  up = 1'b0;
      RM_RDN:  up = sign && (rnd || stk);
      RM_RUP:  up = !sign && (rnd || stk);
      RM_RMM:  up = rnd;
      default: up = rnd && (stk || lsb);
    endcase
    return up;
  endfunction

  // Leading-zero count as a tree of pairs, the upper half first. Ones below the field
  // stop the count at SUM_W. The whole count fits in E2, which keeps it out of E3.
  localparam int unsigned LZC_PAD_W = 1 << LZC_W;

  function automatic logic [LZC_W-1:0] lead_zeros(logic [SUM_W-1:0] v);
    logic [LZC_PAD_W-1:0]            padded;
    logic [LZC_PAD_W-1:0]            any;
    logic [LZC_PAD_W-1:0][LZC_W-1:0] count;
    logic                            any_next;
    logic [    LZC_W-1:0]            count_next;

    padded = {v, {(LZC_PAD_W - SUM_W) {1'b1}}};
    for (int j = 0; j < LZC_PAD_W; j++) begin
      any[j]   = padded[LZC_PAD_W-1-j];
      count[j] = '0;
    end
    for (int level = 1; level <= LZC_W; level++) begin
      for (int j = 0; j < (LZC_PAD_W >> level); j++) begin
        any_next   = any[2*j] || any[2*j+1];
        count_next = any[2*j] ? count[2*j] : (count[2*j+1] | LZC_W'(1 << (level - 1)));
        any[j]     = any_next;
        count[j]   = count_next;
      end
    end
    return count[0];
  endfunction

  // Sklansky parallel prefix over the operand bits, with the carry in as bit 0
  function automatic logic [SUM_W:0] prefix_add(logic [SUM_W-1:0] a, logic [SUM_W-1:0] b,
                                                logic cin);
    localparam int unsigned PREFIX_N = SUM_W + 1;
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
  function automatic logic less_than(logic [HALF_W-1:0] a, logic [HALF_W-1:0] b);
    if (a[15] != b[15]) return a[15];
    if (!a[15]) return a[14:0] < b[14:0];
    return a[14:0] > b[14:0];
  endfunction

  // unpack, multiply and align in E1

  half_fmt_e fmt;
  logic is_bf;
  logic [HALF_W-1:0] y_half;
  logic [HALF_W-1:0] z_half;
  unpacked_t ux;
  unpacked_t uy;
  unpacked_t uz_half;
  unpacked_t uz_word;
  unpacked_t uz;

  assign fmt   = e1_ctl_i.fmt;
  assign is_bf = fmt == HF_BF16;

  always_comb begin
    y_half = e1_b_i;
    z_half = e1_c_i;
    if (e1_ctl_i.add_op) begin
      y_half = is_bf ? BF_ONE : HF_ONE;
      z_half = e1_b_i;
    end
    if (e1_ctl_i.mul_op) z_half = '0;
  end

  assign ux = unpack(fmt, e1_a_i);
  assign uy = unpack(fmt, y_half);
  assign uz_half = unpack(fmt, z_half);
  assign uz_word = unpack_word(e1_w_i);
  assign uz = e1_ctl_i.narrow ? uz_word : uz_half;

  logic e1_arith;
  logic [MANT_W-1:0] mul_x;
  logic [PROD_W-1:0] e1_prod;

  assign e1_arith = e1_ctl_i.kind == FK_ARITH && !e1_ctl_i.narrow;
  assign mul_x = e1_arith ? ux.mant[ADDEND_W-1-:MANT_W] : '0;
  assign e1_prod = mul_x * uy.mant[ADDEND_W-1-:MANT_W];

  // product and addend signs
  logic sign_prod;
  logic sign_add;

  always_comb begin
    sign_prod = ux.sign ^ uy.sign ^ e1_ctl_i.neg_prod;
    sign_add  = e1_ctl_i.mul_op ? sign_prod : uz.sign ^ e1_ctl_i.neg_add;
    if (e1_ctl_i.narrow) begin
      sign_prod = uz.sign;
      sign_add  = uz.sign;
    end
  end

  // The addend starts at the top of the field and moves right by its distance below the
  // product. A narrowed word is an addend below an empty product at the format's lowest
  // exponent, so the same shift denormalizes it.
  exp_t exp_prod;
  exp_t exp_add;
  exp_t shamt_raw;
  exp_t e1_exp;
  logic [SHAMT_W-1:0] shamt;
  logic [LOST_W-1:0] lost_bits;
  logic [SUM_W-1:0] e1_add;
  logic e1_sticky;

  always_comb begin
    exp_prod = ux.exp + uy.exp - (is_bf ? exp_t'(BF_BIAS) : exp_t'(HF_BIAS));
    exp_add  = uz.exp;
    if (e1_ctl_i.narrow) begin
      exp_prod = exp_t'(1 - ALIGN_GAP);
      exp_add  = uz_word.exp - (is_bf ? exp_t'(0) : exp_t'(HF_REBIAS));
    end
    shamt_raw = exp_t'(ALIGN_GAP) + exp_prod - exp_add;

    // a zero product takes no part in alignment, so the addend passes unshifted
    if (e1_arith && (ux.zero || uy.zero)) shamt_raw = exp_t'(-1);

    if (shamt_raw < 0) shamt = '0;
    else if (shamt_raw > exp_t'(SUM_W)) shamt = SHAMT_W'(SUM_W);
    else shamt = shamt_raw[SHAMT_W-1:0];

    if (shamt_raw <= exp_t'(SUM_W - ADDEND_W)) lost_bits = '0;
    else if (shamt_raw >= exp_t'(SUM_W)) lost_bits = LOST_W'(ADDEND_W);
    else lost_bits = LOST_W'(shamt_raw - exp_t'(SUM_W - ADDEND_W));

    e1_exp = (shamt_raw < 0) ? exp_add - exp_t'(ALIGN_GAP) : exp_prod;
    e1_add = {uz.mant, {(SUM_W - ADDEND_W) {1'b0}}} >> shamt;
    e1_sticky = (uz.mant & ~({ADDEND_W{1'b1}} << lost_bits)) != '0;
  end

  // special operands and the compare-class operations
  fixed_t e1_fixed;
  logic nan_in;
  logic snan_in;
  logic prod_inf;
  logic invalid;
  logic a_less;
  logic both_nan;
  logic both_zero;
  logic [HALF_W-1:0] default_nan;
  logic [HALF_W-2:0] inf_mag;

  always_comb begin
    nan_in = ux.nan || uy.nan || uz.nan;
    snan_in = ux.snan || uy.snan || uz.snan;
    prod_inf = (ux.infinite && !uy.nan && !uy.zero) || (uy.infinite && !ux.nan && !ux.zero);
    invalid = (ux.infinite && uy.zero) || (ux.zero && uy.infinite) ||
              (prod_inf && uz.infinite && sign_prod != sign_add);
    a_less = less_than(e1_a_i, e1_b_i);
    both_nan = ux.nan && uy.nan;
    both_zero = ux.zero && uy.zero;
    default_nan = is_bf ? BF_DEFAULT_NAN : HF_DEFAULT_NAN;
    inf_mag = is_bf ? BF_INF : HF_INF;

    e1_fixed = '0;
    if (e1_ctl_i.narrow) begin
      if (uz.nan) begin
        e1_fixed.valid = 1'b1;
        e1_fixed.value = default_nan;
        e1_fixed.nv = uz.snan;
      end else if (uz.infinite) begin
        e1_fixed.valid = 1'b1;
        e1_fixed.value = {uz.sign, inf_mag};
      end
    end else begin
      unique case (e1_ctl_i.kind)
        FK_MIN, FK_MAX: begin
          e1_fixed.valid = 1'b1;
          e1_fixed.nv = ux.snan || uy.snan;
          if (both_nan) e1_fixed.value = default_nan;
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
          e1_fixed.value = {1'b0, e1_a_i[14:0]};
        end
        FK_NEG: begin
          e1_fixed.valid = 1'b1;
          e1_fixed.value = {!e1_a_i[15], e1_a_i[14:0]};
        end
        // FK_ARITH, the only other kind a half datapath is given
        default: begin
          if (nan_in || invalid) begin
            e1_fixed.valid = 1'b1;
            e1_fixed.value = default_nan;
            e1_fixed.nv = snan_in || invalid;
          end else if (prod_inf || uz.infinite) begin
            e1_fixed.valid = 1'b1;
            e1_fixed.value = {prod_inf ? sign_prod : sign_add, inf_mag};
          end
        end
      endcase
    end
  end

  // E2 registers
  logic [PROD_W-1:0] e2_prod_q;
  logic [SUM_W-1:0] e2_add_q;
  logic e2_sticky_q;
  logic e2_sub_q;
  logic e2_sign_prod_q;
  logic e2_sign_add_q;
  exp_t e2_exp_q;
  fixed_t e2_fixed_q;

  always_ff @(posedge clk_i) begin
    if (e2_load_i) begin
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
  logic [SUM_W-1:0] prod_field;
  logic [SUM_W-1:0] sum;
  logic [SUM_W:0] diff_prod;
  logic [SUM_W-1:0] diff_add;
  logic e2_neg;
  logic [SUM_W-1:0] e2_mag;
  logic e2_sign;
  logic [LZC_W-1:0] e2_shift;

  assign prod_field = {{(SUM_W - PROD_W - 2) {1'b0}}, e2_prod_q, 2'b00};

  // the carries out of the sum and of the reversed difference are not used
  logic [SUM_W:0] prod_minus_add;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W:0] add_minus_prod;
  logic [SUM_W:0] prod_plus_add;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prod_plus_add = prefix_add(prod_field, e2_add_q, 1'b0);
  assign prod_minus_add = prefix_add(prod_field, ~e2_add_q, !e2_sticky_q);
  assign add_minus_prod = prefix_add(e2_add_q, ~prod_field, 1'b1);
  assign sum = prod_plus_add[SUM_W-1:0];
  assign diff_prod = {!prod_minus_add[SUM_W], prod_minus_add[SUM_W-1:0]};
  assign diff_add = add_minus_prod[SUM_W-1:0];
  assign e2_neg = e2_sub_q && diff_prod[SUM_W];

  always_comb begin
    if (!e2_sub_q) e2_mag = sum;
    else if (e2_neg) e2_mag = diff_add;
    else e2_mag = diff_prod[SUM_W-1:0];
  end

  assign e2_sign = e2_neg ? e2_sign_add_q : e2_sign_prod_q;

  // normalization shift limit, where the exponent reaches 1
  exp_t e2_limit;
  logic [SUM_W-1:0] e2_marker;

  assign e2_limit = e2_exp_q + exp_t'(ALIGN_GAP - 1);

  always_comb begin
    e2_marker = '0;
    if (e2_limit >= 0 && e2_limit < exp_t'(SUM_W)) begin
      e2_marker = {1'b1, (SUM_W - 1)'(0)} >> e2_limit[LZC_W-1:0];
    end
  end

  // a marker one at the limit makes the count the normalization shift itself; each
  // candidate is counted before the sign of the difference picks one
  logic [LZC_W-1:0] lzc_sum;
  logic [LZC_W-1:0] lzc_diff_prod;
  logic [LZC_W-1:0] lzc_diff_add;

  assign lzc_sum = lead_zeros(sum | e2_marker);
  assign lzc_diff_prod = lead_zeros(diff_prod[SUM_W-1:0] | e2_marker);
  assign lzc_diff_add = lead_zeros(diff_add | e2_marker);

  always_comb begin
    if (!e2_sub_q) e2_shift = lzc_sum;
    else if (e2_neg) e2_shift = lzc_diff_add;
    else e2_shift = lzc_diff_prod;
  end

  // E3 registers
  logic [SUM_W-1:0] e3_mag_q;
  logic [LZC_W-1:0] e3_shift_q;
  logic e3_sticky_q;
  logic e3_sign_q;
  logic e3_sub_q;
  exp_t e3_limit_q;
  fixed_t e3_fixed_q;

  always_ff @(posedge clk_i) begin
    if (e3_load_i) begin
      e3_mag_q <= e2_mag;
      e3_shift_q <= e2_shift;
      e3_sticky_q <= e2_sticky_q;
      e3_sign_q <= e2_sign;
      e3_sub_q <= e2_sub_q;
      e3_limit_q <= e2_limit;
      e3_fixed_q <= e2_fixed_q;
    end
  end

  // normalize and round in E3

  // the shift stops where the exponent reaches 1, which leaves subnormals in place
  fp_rm_e rm;
  logic e3_bf;
  logic [LZC_W-1:0] norm_shift;
  logic [SUM_W-1:0] norm;
  exp_t exp_less;
  logic lsb_bit;
  logic rnd_bit;
  logic stk_bit;
  logic exact_zero;
  logic inc;
  logic [HALF_W-1:0] exp_part;
  logic [HALF_W-1:0] mant_part;
  logic [HALF_W-1:0] packed_sum;
  // the pack adder is the E2 prefix adder with its upper bits idle
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W:0] pack_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic overflow;
  logic inexact;
  logic all_ones;
  logic wide_up;
  logic tiny;
  logic to_inf;
  logic [HALF_W-1:0] fp_value;
  fp_flags_t fp_flags;

  assign rm = e3_rm_i;
  assign e3_bf = e3_ctl_i.fmt == HF_BF16;

  always_comb begin
    norm_shift = e3_shift_q;
    norm = e3_mag_q << norm_shift;
    exp_less = e3_limit_q - exp_t'(norm_shift);
    exact_zero = e3_mag_q == '0 && !e3_sticky_q;

    // rounding point and one-bit-wider rounding for tininess, by format
    if (e3_bf) begin
      lsb_bit = norm[SUM_W-BF_MANT_W];
      rnd_bit = norm[SUM_W-BF_MANT_W-1];
      stk_bit = norm[SUM_W-BF_MANT_W-2:0] != '0 || e3_sticky_q;
      all_ones = norm[SUM_W-2-:BF_MANT_W] == '1;
      wide_up = round_up(
        rm,
        e3_sign_q,
        norm[SUM_W-BF_MANT_W-1],
        norm[SUM_W-BF_MANT_W-2],
        norm[SUM_W-BF_MANT_W-3:0] != '0 || e3_sticky_q
      );
      exp_part = {1'b0, exp_less[7:0], 7'd0};
      mant_part = HALF_W'(norm[SUM_W-1-:BF_MANT_W]);
    end else begin
      lsb_bit = norm[ADD_LSB];
      rnd_bit = norm[ADD_LSB-1];
      stk_bit = norm[ADD_LSB-2:0] != '0 || e3_sticky_q;
      all_ones = norm[SUM_W-2-:MANT_W] == '1;
      wide_up = round_up(rm, e3_sign_q, norm[ADD_LSB-1], norm[ADD_LSB-2],
                         norm[ADD_LSB-3:0] != '0 || e3_sticky_q);
      exp_part = {1'b0, exp_less[4:0], 10'd0};
      mant_part = HALF_W'(norm[SUM_W-1-:MANT_W]);
    end
    inc = round_up(rm, e3_sign_q, lsb_bit, rnd_bit, stk_bit);
    inexact = rnd_bit || stk_bit;

    // exponent minus one plus the hidden bit yields the biased exponent or zero
    pack_wide = prefix_add(SUM_W'(exp_part), SUM_W'(mant_part), inc);
    packed_sum = pack_wide[HALF_W-1:0];
    if (e3_bf) begin
      overflow = exp_less >= exp_t'(BF_EXP_ONES - 1) || packed_sum[14:7] == 8'(BF_EXP_ONES);
    end else begin
      overflow = exp_less >= exp_t'(HF_EXP_ONES - 1) || packed_sum[14:10] == 5'(HF_EXP_ONES);
    end

    // tininess after rounding, as if the exponent range were unbounded
    tiny = !norm[SUM_W-1] && !(all_ones && wide_up);

    to_inf = rm == RM_RNE || rm == RM_RMM || (rm == RM_RUP && !e3_sign_q) ||
             (rm == RM_RDN && e3_sign_q);

    fp_flags = '0;
    if (exact_zero) begin
      fp_value = {e3_sub_q ? rm == RM_RDN : e3_sign_q, 15'd0};
    end else if (overflow) begin
      if (e3_bf) fp_value = {e3_sign_q, to_inf ? BF_INF : BF_MAX_FINITE};
      else fp_value = {e3_sign_q, to_inf ? HF_INF : HF_MAX_FINITE};
      fp_flags.of = 1'b1;
      fp_flags.nx = 1'b1;
    end else begin
      fp_value = {e3_sign_q, packed_sum[HALF_W-2:0]};
      fp_flags.nx = inexact;
      fp_flags.uf = tiny && inexact;
    end
  end

  // result select
  always_comb begin
    e3_cmp_o = e3_fixed_q.cmp;
    if (e3_fixed_q.valid) begin
      e3_result_o = e3_fixed_q.value;
      e3_fflags_o = '{nv: e3_fixed_q.nv, default: 1'b0};
    end else begin
      e3_result_o = fp_value;
      e3_fflags_o = fp_flags;
    end
  end

  // only the format is needed after E1; the lane uses the rest of the E3 control
  logic unused_ctl;
  assign unused_ctl = ^{
      e3_ctl_i.kind,
      e3_ctl_i.add_op,
      e3_ctl_i.mul_op,
      e3_ctl_i.neg_prod,
      e3_ctl_i.neg_add,
      e3_ctl_i.narrow,
      uz.zero,
      ux.mant[ADDEND_W-MANT_W-1:0],
      uy.mant[ADDEND_W-MANT_W-1:0],
      packed_sum[HALF_W-1]
  };

  // checks
`ifndef SYNTHESIS
  exp_t exp_res;
  assign exp_res = exp_less + exp_t'(1);
`endif

  `SMG_ASSERT(CtlKnownE1, e2_load_i |-> !$isunknown(e1_ctl_i))
  `SMG_ASSERT(KindHalfE1, e2_load_i |-> !(e1_ctl_i.kind inside {FK_F2I, FK_I2F}))
  `SMG_ASSERT(CtlKnownE3, e3_valid_i |-> !$isunknown({e3_ctl_i, e3_rm_i}))
  `SMG_ASSERT(ResultKnownE3, e3_valid_i |-> !$isunknown({e3_result_o, e3_fflags_o, e3_cmp_o}))
  `SMG_ASSERT(ShiftLimitE3, e3_valid_i && !e3_fixed_q.valid |-> exp_res >= exp_t'(1))
  `SMG_ASSERT(NoDivideByZero, e3_valid_i |-> !e3_fflags_o.dz)

endmodule
