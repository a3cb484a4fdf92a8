`include "smg_assert.svh"

module smg_alu
  import smg_pkg::*;
  import smg_exec_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     e3_load_i,
    input  alu_ctl_t e2_ctl_i,
    input  quad_t    e2_a_i,
    input  quad_t    e2_b_i,
    output quad_t    e3_data_o,
    output flags_t   e3_flags_o
);

  typedef struct packed {
    word_t value;
    logic  eq;
    logic  lt;
  } lane_res_t;

  function automatic logic is_sub(alu_kind_e kind);
    return kind inside {AK_SUB, AK_SUBS, AK_SUBU, AK_MIN, AK_MAX, AK_MINU, AK_MAXU, AK_CMP, AK_CMPU};
  endfunction

  // saturation, select and compare of one lane of width w held in the low bits
  function automatic lane_res_t lane_finish(alu_kind_e kind, int unsigned w, word_t x, word_t y,
                                            word_t r, logic co, word_t a, word_t b);
    lane_res_t res;
    word_t     ones;
    word_t     smax;
    word_t     smin;
    logic      msb_x;
    logic      msb_y;
    logic      msb_r;
    logic      ov;
    logic      lt_s;
    logic      lt_u;
    logic      ext;

    ones  = (w == 32) ? '1 : ((word_t'(1) << w) - 1);
    smin  = word_t'(1) << (w - 1);
    smax  = smin - 1;
    msb_x = x[w-1];
    msb_y = y[w-1];
    msb_r = r[w-1];
    ov    = (msb_x == msb_y) && (msb_r != msb_x);
    lt_s  = msb_r ^ ov;
    lt_u  = !co;
    ext   = msb_x ^ msb_y ^ co;

    res.eq = (r & ones) == '0;
    res.lt = (kind == AK_CMPU) ? lt_u : lt_s;

    unique case (kind)
      AK_ADDS, AK_SUBS, AK_NEG: res.value = ov ? (msb_x ? smin : smax) : r;
      AK_ABS:                   res.value = a[w-1] ? (ov ? smax : r) : a;
      AK_ADDU:                  res.value = co ? ones : r;
      AK_SUBU:                  res.value = co ? r : '0;
      AK_MIN:                   res.value = lt_s ? a : b;
      AK_MAX:                   res.value = lt_s ? b : a;
      AK_MINU:                  res.value = lt_u ? a : b;
      AK_MAXU:                  res.value = lt_u ? b : a;
      AK_AVG:                   res.value = ((r & ones) >> 1) | (word_t'(ext) << (w - 1));
      default:                  res.value = r;
    endcase
    res.value &= ones;
    return res;
  endfunction

  quad_t                   result;
  logic   [QUAD_WORDS-1:0] word_eq;
  logic   [QUAD_WORDS-1:0] word_lt;
  logic   [QUAD_WORDS-1:0] word_le;
  flags_t                  flags;

  always_comb begin
    for (int w = 0; w < QUAD_WORDS; w++) begin
      alu_kind_e        kind;
      word_t            a;
      word_t            b;
      word_t            x;
      word_t            y;
      logic             cin;
      logic      [ 2:0] split;
      logic      [34:0] x_ext;
      logic      [34:0] y_ext;
      logic      [35:0] sum;
      word_t            r;
      logic      [ 3:0] co;
      word_t            arith;
      lane_res_t        lane;
      logic             eq_all;
      logic             lt_all;
      logic             le_all;

      kind = e2_ctl_i.kind[w];
      a    = e2_a_i[w];
      b    = e2_b_i[w];

      // operand forms of the shared adder
      x    = a;
      y    = b;
      cin  = 1'b0;
      if (e2_ctl_i.sub[w]) begin
        y   = ~b;
        cin = 1'b1;
      end else if (e2_ctl_i.negate[w]) begin
        x   = '0;
        y   = ~a;
        cin = 1'b1;
      end else if (e2_ctl_i.avg[w]) begin
        cin = 1'b1;
      end

      // one 35-bit adder; a separator bit between bytes kills, generates or
      // propagates the carry, and its sum bit returns the byte's carry out
      unique case (e2_ctl_i.lane)
        LANE_B:  split = 3'b111;
        LANE_H:  split = 3'b010;
        default: split = 3'b000;
      endcase
      for (int k = 0; k < LANE_BYTES; k++) begin
        x_ext[9*k+:8] = x[8*k+:8];
        y_ext[9*k+:8] = y[8*k+:8];
        if (k < LANE_BYTES - 1) begin
          x_ext[9*k+8] = split[k] ? cin : 1'b1;
          y_ext[9*k+8] = split[k] ? cin : 1'b0;
        end
      end
      sum = select_add(x_ext, y_ext, cin);
      for (int k = 0; k < LANE_BYTES; k++) begin
        r[8*k+:8] = sum[9*k+:8];
        co[k]     = sum[9*k+8];
      end

      // lanes
      arith  = '0;
      eq_all = 1'b1;
      lt_all = 1'b1;
      le_all = 1'b1;
      unique case (e2_ctl_i.lane)
        LANE_B: begin
          for (int k = 0; k < 4; k++) begin
            lane = lane_finish(
              kind,
              8,
              word_t'(x[8*k+:8]),
              word_t'(y[8*k+:8]),
              word_t'(r[8*k+:8]),
              co[k],
              word_t'(a[8*k+:8]),
              word_t'(b[8*k+:8])
            );
            arith[8*k+:8] = lane.value[7:0];
            eq_all = eq_all && lane.eq;
            lt_all = lt_all && lane.lt;
            le_all = le_all && (lane.lt || lane.eq);
          end
        end
        LANE_H: begin
          for (int k = 0; k < 2; k++) begin
            lane = lane_finish(
              kind,
              16,
              word_t'(x[16*k+:16]),
              word_t'(y[16*k+:16]),
              word_t'(r[16*k+:16]),
              co[2*k+1],
              word_t'(a[16*k+:16]),
              word_t'(b[16*k+:16])
            );
            arith[16*k+:16] = lane.value[15:0];
            eq_all = eq_all && lane.eq;
            lt_all = lt_all && lane.lt;
            le_all = le_all && (lane.lt || lane.eq);
          end
        end
        default: begin
          lane   = lane_finish(kind, 32, x, y, r, co[3], a, b);
          arith  = lane.value;
          eq_all = lane.eq;
          lt_all = lane.lt;
          le_all = lane.lt || lane.eq;
        end
      endcase
      word_eq[w] = eq_all;
      word_lt[w] = lt_all;
      word_le[w] = le_all;

      // bitwise and moves
      unique case (kind)
        AK_AND:  result[w] = a & b;
        AK_OR:   result[w] = a | b;
        AK_XOR:  result[w] = a ^ b;
        AK_ANDN: result[w] = a & ~b;
        AK_NOT:  result[w] = ~a;
        AK_PASS: result[w] = a;
        default: result[w] = arith;
      endcase
    end
  end

  // The upper half of the adder is summed for both carries at the halfword separator,
  // so the carry of the lower half only selects one.
  function automatic logic [35:0] select_add(logic [34:0] x_ext, logic [34:0] y_ext, logic cin);
    logic [18:0] low;
    logic [17:0] high_0;
    logic [17:0] high_1;
    low    = {1'b0, x_ext[17:0]} + {1'b0, y_ext[17:0]} + 19'(cin);
    high_0 = {1'b0, x_ext[34:18]} + {1'b0, y_ext[34:18]};
    high_1 = {1'b0, x_ext[34:18]} + {1'b0, y_ext[34:18]} + 18'd1;
    return {low[18] ? high_1 : high_0, low[17:0]};
  endfunction

  // compare flags over the words of the group
  always_comb begin
    logic [QUAD_WORDS-1:0] active;
    for (int w = 0; w < QUAD_WORDS; w++) begin
      active[w] = w < grp_words(e2_ctl_i.sz);
    end
    flags.eq = &(word_eq | ~active);
    flags.lt = &(word_lt | ~active);
    flags.le = &(word_le | ~active);
    flags.un = 1'b0;
  end

  // E3 result register
  always_ff @(posedge clk_i) begin
    if (e3_load_i) begin
      e3_data_o  <= result;
      e3_flags_o <= flags;
    end
  end

  function automatic logic forms_match(alu_kind_e [QUAD_WORDS-1:0] kind, logic [QUAD_WORDS-1:0] sub,
                                       logic [QUAD_WORDS-1:0] negate, logic [QUAD_WORDS-1:0] avg);
    logic match;
    match = 1'b1;
    for (int w = 0; w < QUAD_WORDS; w++) begin
      match &= sub[w] == is_sub(kind[w]);
      match &= negate[w] == (kind[w] inside {AK_NEG, AK_ABS});
      match &= avg[w] == (kind[w] == AK_AVG);
    end
    return match;
  endfunction

  `SMG_ASSERT(CtlKnown_A, e3_load_i |-> !$isunknown(e2_ctl_i))
  `SMG_ASSERT(FormsMatchKind_A, e3_load_i |-> forms_match(e2_ctl_i.kind, e2_ctl_i.sub,
                                                          e2_ctl_i.negate, e2_ctl_i.avg))
  `SMG_ASSERT(DualSize_A, e3_load_i && e2_ctl_i.lsz > 2'(e2_ctl_i.sz) |-> e2_ctl_i.sz != SZ_QUAD)

endmodule
