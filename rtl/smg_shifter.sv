`include "smg_assert.svh"

module smg_shifter
  import smg_pkg::*;
  import smg_exec_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     e3_load_i,
    input  shf_ctl_t e2_ctl_i,
    input  quad_t    e2_a_i,
    input  quad_t    e2_b_i,
    input  quad_t    e2_c_i,
    output quad_t    e3_data_o
);

  // shifts, counts and signed saturating shift of one lane of width w;
  // s is the whole lane of b taken as an unsigned amount
  function automatic word_t lane_op(shf_kind_e kind, int unsigned w, word_t x, word_t s);
    word_t ones;
    word_t smax;
    word_t smin;
    word_t sh;
    logic  big;
    logic  sign;
    word_t fill;
    word_t left;
    word_t right;
    word_t arith;
    word_t count;
    logic  done;

    ones  = (w == 32) ? '1 : ((word_t'(1) << w) - 1);
    smin  = word_t'(1) << (w - 1);
    smax  = smin - 1;
    sh    = s & word_t'(w - 1);
    big   = (s & ones & ~word_t'(w - 1)) != '0;
    sign  = x[w-1];
    fill  = sign ? (ones & ~(ones >> sh)) : '0;
    left  = (x << sh) & ones;
    right = x >> sh;
    arith = right | fill;

    unique case (kind)
      SK_SHL:  return big ? '0 : left;
      SK_SHR:  return big ? '0 : right;
      SK_SAR:  return big ? (sign ? ones : '0) : arith;
      SK_ROL:  return (left | ((x & ones) >> (w - sh))) & ones;
      SK_SHLS: begin
        // saturate when the sign or any shifted-out bit differs from the sign
        word_t back;
        word_t back_fill;
        back_fill = left[w-1] ? (ones & ~(ones >> sh)) : '0;
        back      = (left >> sh) | back_fill;
        if (x == '0) return '0;
        if (big || back != x) return sign ? smin : smax;
        return left;
      end
      SK_CLZ: begin
        count = '0;
        done  = 1'b0;
        for (int i = 31; i >= 0; i--) begin
          if (i < int'(w)) begin
            if (!done && !x[i]) count = count + 1;
            else done = 1'b1;
          end
        end
        return count;
      end
      SK_CLS: begin
        count = '0;
        done  = 1'b0;
        for (int i = 30; i >= 0; i--) begin
          if (i < int'(w) - 1) begin
            if (!done && x[i] == sign) count = count + 1;
            else done = 1'b1;
          end
        end
        return count;
      end
      default: return '0;
    endcase
  endfunction

  function automatic logic [15:0] sat16(word_t v);
    if (!v[31] && v[31:15] != '0) return 16'h7FFF;
    if (v[31] && v[31:15] != '1) return 16'h8000;
    return v[15:0];
  endfunction

  quad_t result;

  always_comb begin
    for (int w = 0; w < QUAD_WORDS; w++) begin
      word_t        a;
      word_t        b;
      word_t        c;
      word_t        by_lane;
      logic  [ 4:0] pos;
      logic  [ 4:0] len;
      word_t        mask;
      word_t        field;
      word_t        dmask;
      logic         field_sign;
      logic  [15:0] sat_a;
      logic  [15:0] sat_b;

      a = e2_a_i[w];
      b = e2_b_i[w];
      c = e2_c_i[w];

      // lane operations
      unique case (e2_ctl_i.lane)
        LANE_B: begin
          for (int k = 0; k < 4; k++) begin
            by_lane[8*k+:8] = 8'(lane_op(e2_ctl_i.kind, 8, word_t'(a[8*k+:8]), word_t'(b[8*k+:8])));
          end
        end
        LANE_H: begin
          for (int k = 0; k < 2; k++) begin
            by_lane[16*k+:16] =
                16'(lane_op(e2_ctl_i.kind, 16, word_t'(a[16*k+:16]), word_t'(b[16*k+:16])));
          end
        end
        default: by_lane = lane_op(e2_ctl_i.kind, 32, a, b);
      endcase

      // bit fields
      pos        = b[4:0];
      len        = b[12:8];
      mask       = (len == '0) ? '1 : ((word_t'(1) << len) - 1);
      field      = (a >> pos) & mask;
      field_sign = field[5'(len-5'd1)];
      dmask      = mask << pos;
      sat_a      = sat16(a);
      sat_b      = sat16(b);

      unique case (e2_ctl_i.kind)
        SK_EXTU:  result[w] = field;
        SK_EXTS:  result[w] = field | (field_sign ? ~mask : '0);
        SK_DEP:   result[w] = (c & ~dmask) | ((a << pos) & dmask);
        SK_PACKL: result[w] = {b[15:0], a[15:0]};
        SK_PACKH: result[w] = {b[31:16], a[31:16]};
        SK_PACKS: result[w] = {sat_b, sat_a};
        SK_PACKB: result[w] = {b[23:16], b[7:0], a[23:16], a[7:0]};
        SK_BSEL:  result[w] = (a & b) | (c & ~b);
        // operand a arrives with each source word doubled
        SK_UNPKS: result[w] = (w % 2 == 0) ? {{16{a[15]}}, a[15:0]} : {{16{a[31]}}, a[31:16]};
        SK_UNPKU: result[w] = (w % 2 == 0) ? {16'h0000, a[15:0]} : {16'h0000, a[31:16]};
        default:  result[w] = by_lane;
      endcase
    end
  end

  // E3 result register
  always_ff @(posedge clk_i) begin
    if (e3_load_i) begin
      e3_data_o <= result;
    end
  end

  `SMG_ASSERT(CtlKnown_A, e3_load_i |-> !$isunknown(e2_ctl_i))
  `SMG_ASSERT(
      LaneLegal_A,
      e3_load_i |-> e2_ctl_i.lane != LANE_B || e2_ctl_i.kind inside {SK_SHL, SK_SHR, SK_SAR, SK_ROL})

endmodule
