package smg_exec_pkg;

  import smg_pkg::*;

  localparam int unsigned QUAD_WORDS = 4;
  localparam int unsigned LANE_BYTES = 4;

  // address-unit files share one index space: R 0..31, B 32..39, L 40..47
  localparam int unsigned AG_FILE_REGS = 48;
  localparam logic [5:0] AG_B_BASE = 6'd32;
  localparam logic [5:0] AG_L_BASE = 6'd40;

  // one group write, as seen by the bypass network and the register file
  typedef struct packed {
    logic       valid;
    cb_idx_t    base;
    logic [1:0] lsz;
    vec_t       data;
  } grp_wr_t;

  typedef enum logic [1:0] {
    LANE_W = 2'd0,
    LANE_H = 2'd1,
    LANE_B = 2'd2
  } lane_e;

  typedef enum logic [4:0] {
    AK_ADD  = 5'd0,
    AK_ADDS = 5'd1,
    AK_ADDU = 5'd2,
    AK_SUB  = 5'd3,
    AK_SUBS = 5'd4,
    AK_SUBU = 5'd5,
    AK_ABS  = 5'd6,
    AK_NEG  = 5'd7,
    AK_MIN  = 5'd8,
    AK_MAX  = 5'd9,
    AK_MINU = 5'd10,
    AK_MAXU = 5'd11,
    AK_AVG  = 5'd12,
    AK_CMP  = 5'd13,
    AK_CMPU = 5'd14,
    AK_AND  = 5'd15,
    AK_OR   = 5'd16,
    AK_XOR  = 5'd17,
    AK_ANDN = 5'd18,
    AK_NOT  = 5'd19,
    AK_PASS = 5'd20
  } alu_kind_e;

  typedef enum logic [4:0] {
    SK_SHL   = 5'd0,
    SK_SHR   = 5'd1,
    SK_SAR   = 5'd2,
    SK_ROL   = 5'd3,
    SK_SHLS  = 5'd4,
    SK_EXTU  = 5'd5,
    SK_EXTS  = 5'd6,
    SK_DEP   = 5'd7,
    SK_CLZ   = 5'd8,
    SK_CLS   = 5'd9,
    SK_PACKL = 5'd10,
    SK_PACKH = 5'd11,
    SK_PACKS = 5'd12,
    SK_UNPKS = 5'd13,
    SK_UNPKU = 5'd14,
    SK_BSEL  = 5'd15,
    SK_PACKB = 5'd16
  } shf_kind_e;

  // operand arrangement applied on the way from E1 to E2
  typedef enum logic [2:0] {
    ARR_NONE  = 3'd0,
    ARR_IMM   = 3'd1,
    ARR_J     = 3'd2,
    ARR_K     = 3'd3,
    ARR_XY    = 3'd4,
    ARR_DUAL  = 3'd5,
    ARR_UNPK  = 3'd6,
    ARR_SHAMT = 3'd7
  } arrange_e;

  typedef struct packed {
    alu_kind_e [QUAD_WORDS-1:0] kind;
    logic [QUAD_WORDS-1:0]      sub;
    logic [QUAD_WORDS-1:0]      negate;
    logic [QUAD_WORDS-1:0]      avg;
    lane_e                      lane;
    arrange_e                   arrange;
    grp_size_e                  sz;
    logic [1:0]                 lsz;
    logic                       we;
    logic                       flags_we;
  } alu_ctl_t;

  typedef struct packed {
    shf_kind_e  kind;
    lane_e      lane;
    arrange_e   arrange;
    grp_size_e  sz;
    logic [1:0] lsz;
  } shf_ctl_t;

  // address-unit result registered at the end of E1
  typedef struct packed {
    logic       valid;
    logic [5:0] idx;
    word_t      data;
  } ag_wr_t;

  function automatic alu_ctl_t alu_decode(alu_op_e op, grp_size_e sz);
    alu_ctl_t ctl;
    alu_kind_e kind;
    logic [5:0] group;

    ctl         = '0;
    ctl.sz      = sz;
    ctl.lsz     = 2'(sz);
    ctl.we      = 1'b1;
    ctl.lane    = LANE_W;
    ctl.arrange = ARR_NONE;
    kind        = AK_PASS;

    // arithmetic ops come in W, H, B triples
    group       = 6'(op);
    if (group <= 6'(ALU_CMPU_B)) begin
      unique case (group)
        6'h00, 6'h01, 6'h02: kind = AK_ADD;
        6'h03, 6'h04, 6'h05: kind = AK_ADDS;
        6'h06, 6'h07, 6'h08: kind = AK_ADDU;
        6'h09, 6'h0A, 6'h0B: kind = AK_SUB;
        6'h0C, 6'h0D, 6'h0E: kind = AK_SUBS;
        6'h0F, 6'h10, 6'h11: kind = AK_SUBU;
        6'h12, 6'h13, 6'h14: kind = AK_ABS;
        6'h15, 6'h16, 6'h17: kind = AK_NEG;
        6'h18, 6'h19, 6'h1A: kind = AK_MIN;
        6'h1B, 6'h1C, 6'h1D: kind = AK_MAX;
        6'h1E, 6'h1F, 6'h20: kind = AK_MINU;
        6'h21, 6'h22, 6'h23: kind = AK_MAXU;
        6'h24, 6'h25, 6'h26: kind = AK_AVG;
        6'h27, 6'h28, 6'h29: kind = AK_CMP;
        default:             kind = AK_CMPU;
      endcase
      unique case (group)
        6'h00, 6'h03, 6'h06, 6'h09, 6'h0C, 6'h0F, 6'h12, 6'h15, 6'h18, 6'h1B, 6'h1E, 6'h21, 6'h24,
            6'h27, 6'h2A:
        ctl.lane = LANE_W;
        6'h01, 6'h04, 6'h07, 6'h0A, 6'h0D, 6'h10, 6'h13, 6'h16, 6'h19, 6'h1C, 6'h1F, 6'h22, 6'h25,
            6'h28, 6'h2B:
        ctl.lane = LANE_H;
        default: ctl.lane = LANE_B;
      endcase
      ctl.kind = {QUAD_WORDS{kind}};
      if (kind == AK_CMP || kind == AK_CMPU) begin
        ctl.we       = 1'b0;
        ctl.flags_we = 1'b1;
      end
    end else begin
      unique case (op)
        ALU_ADDSUB_W, ALU_ADDSUBS_H: begin
          // words below n add, the n words above them subtract
          ctl.lane    = (op == ALU_ADDSUB_W) ? LANE_W : LANE_H;
          ctl.arrange = ARR_DUAL;
          ctl.lsz     = 2'(sz) + 2'd1;
          for (int w = 0; w < QUAD_WORDS; w++) begin
            if (w < grp_words(sz)) begin
              ctl.kind[w] = (op == ALU_ADDSUB_W) ? AK_ADD : AK_ADDS;
            end else begin
              ctl.kind[w] = (op == ALU_ADDSUB_W) ? AK_SUB : AK_SUBS;
            end
          end
        end
        ALU_AND:  ctl.kind = {QUAD_WORDS{AK_AND}};
        ALU_OR:   ctl.kind = {QUAD_WORDS{AK_OR}};
        ALU_XOR:  ctl.kind = {QUAD_WORDS{AK_XOR}};
        ALU_ANDN: ctl.kind = {QUAD_WORDS{AK_ANDN}};
        ALU_NOT:  ctl.kind = {QUAD_WORDS{AK_NOT}};
        ALU_MOVI: begin
          ctl.kind    = {QUAD_WORDS{AK_PASS}};
          ctl.arrange = ARR_IMM;
        end
        ALU_MOVJ: begin
          ctl.kind    = {QUAD_WORDS{AK_PASS}};
          ctl.arrange = ARR_J;
        end
        ALU_MOVK: begin
          ctl.kind    = {QUAD_WORDS{AK_PASS}};
          ctl.arrange = ARR_K;
        end
        ALU_MOVXY: begin
          ctl.kind    = {QUAD_WORDS{AK_PASS}};
          ctl.arrange = ARR_XY;
        end
        default:  ctl.kind = {QUAD_WORDS{AK_PASS}};
      endcase
    end

    // adder operand forms, decoded in E1 to keep the decode out of the E2 adder path
    for (int w = 0; w < QUAD_WORDS; w++) begin
      ctl.sub[w] = ctl.kind[w] inside {AK_SUB, AK_SUBS, AK_SUBU, AK_MIN, AK_MAX, AK_MINU, AK_MAXU,
                                       AK_CMP, AK_CMPU};
      ctl.negate[w] = ctl.kind[w] inside {AK_NEG, AK_ABS};
      ctl.avg[w] = ctl.kind[w] == AK_AVG;
    end
    return ctl;
  endfunction

  function automatic shf_ctl_t shf_decode(shf_op_e op, grp_size_e sz);
    shf_ctl_t ctl;

    ctl         = '0;
    ctl.sz      = sz;
    ctl.lsz     = 2'(sz);
    ctl.lane    = LANE_W;
    ctl.arrange = ARR_NONE;
    ctl.kind    = SK_SHL;

    unique case (op)
      SHF_SHLI_W, SHF_SHRI_W, SHF_SARI_W, SHF_ROLI_W, SHF_SHL_W, SHF_SHR_W, SHF_SAR_W, SHF_ROL_W,
          SHF_SHLSI_W, SHF_SHLS_W, SHF_CLZ_W, SHF_CLS_W:
      ctl.lane = LANE_W;
      SHF_SHLI_H, SHF_SHRI_H, SHF_SARI_H, SHF_ROLI_H, SHF_SHL_H, SHF_SHR_H, SHF_SAR_H, SHF_ROL_H,
          SHF_SHLSI_H, SHF_SHLS_H, SHF_CLZ_H, SHF_CLS_H:
      ctl.lane = LANE_H;
      SHF_SHLI_B, SHF_SHRI_B, SHF_SARI_B, SHF_ROLI_B, SHF_SHL_B, SHF_SHR_B, SHF_SAR_B, SHF_ROL_B:
      ctl.lane = LANE_B;
      default: ctl.lane = LANE_W;
    endcase

    unique case (op)
      SHF_SHLI_W, SHF_SHLI_H, SHF_SHLI_B, SHF_SHL_W, SHF_SHL_H, SHF_SHL_B: ctl.kind = SK_SHL;
      SHF_SHRI_W, SHF_SHRI_H, SHF_SHRI_B, SHF_SHR_W, SHF_SHR_H, SHF_SHR_B: ctl.kind = SK_SHR;
      SHF_SARI_W, SHF_SARI_H, SHF_SARI_B, SHF_SAR_W, SHF_SAR_H, SHF_SAR_B: ctl.kind = SK_SAR;
      SHF_ROLI_W, SHF_ROLI_H, SHF_ROLI_B, SHF_ROL_W, SHF_ROL_H, SHF_ROL_B: ctl.kind = SK_ROL;
      SHF_SHLSI_W, SHF_SHLSI_H, SHF_SHLS_W, SHF_SHLS_H:                    ctl.kind = SK_SHLS;
      SHF_EXTU:                                                            ctl.kind = SK_EXTU;
      SHF_EXTS:                                                            ctl.kind = SK_EXTS;
      SHF_DEP:                                                             ctl.kind = SK_DEP;
      SHF_CLZ_W, SHF_CLZ_H:                                                ctl.kind = SK_CLZ;
      SHF_CLS_W, SHF_CLS_H:                                                ctl.kind = SK_CLS;
      SHF_PACKL:                                                           ctl.kind = SK_PACKL;
      SHF_PACKH:                                                           ctl.kind = SK_PACKH;
      SHF_PACKS:                                                           ctl.kind = SK_PACKS;
      SHF_UNPKS:                                                           ctl.kind = SK_UNPKS;
      SHF_UNPKU:                                                           ctl.kind = SK_UNPKU;
      SHF_BSEL:                                                            ctl.kind = SK_BSEL;
      SHF_PACKB:                                                           ctl.kind = SK_PACKB;
      default:                                                             ctl.kind = SK_SHL;
    endcase

    // immediate amounts become register amounts in every lane
    unique case (op)
      SHF_SHLI_W, SHF_SHLI_H, SHF_SHLI_B, SHF_SHRI_W, SHF_SHRI_H, SHF_SHRI_B, SHF_SARI_W,
          SHF_SARI_H, SHF_SARI_B, SHF_ROLI_W, SHF_ROLI_H, SHF_ROLI_B, SHF_SHLSI_W, SHF_SHLSI_H:
      ctl.arrange = ARR_SHAMT;
      SHF_UNPKS, SHF_UNPKU: begin
        ctl.arrange = ARR_UNPK;
        ctl.lsz     = 2'(sz) + 2'd1;
      end
      default: ctl.arrange = ARR_NONE;
    endcase
    return ctl;
  endfunction

  // a group write covers the registers that share its base above the group size
  function automatic logic grp_hit(logic valid, cb_idx_t base, logic [1:0] lsz, cb_idx_t idx);
    cb_idx_t mask;
    mask = ~((cb_idx_t'(1) << lsz) - cb_idx_t'(1));
    return valid && (((idx ^ base) & mask) == '0);
  endfunction

  function automatic word_t grp_word(vec_t data, logic [1:0] lsz, logic [2:0] idx);
    logic [2:0] offset;
    offset = idx & ((3'(1) << lsz) - 3'(1));
    return data[offset];
  endfunction

  // operand bypass into E1: sources by stage and slot, the younger stage first
  localparam int unsigned BYP_E3_ALU = 0;
  localparam int unsigned BYP_E3_SHF = 1;
  localparam int unsigned BYP_E4_ALU = 2;
  localparam int unsigned BYP_E4_SHF = 3;
  localparam int unsigned BYP_LD0 = 4;
  localparam int unsigned BYP_E3_SRCS = 2;
  localparam int unsigned BYP_SRCS = 6;

  // where a source's group sits in the register file and in its data words
  typedef struct packed {
    cb_idx_t    base;
    logic [1:0] lsz;
    logic [2:0] offset;
  } byp_grp_t;

  typedef struct packed {
    logic     valid;
    byp_grp_t grp;
  } byp_pos_t;

  typedef logic [BYP_SRCS-1:0][VEC_WORDS-1:0] byp_sel_t;

  // the data word of a source that holds register idx, one-hot, or none
  function automatic logic [VEC_WORDS-1:0] byp_word(byp_pos_t pos, cb_idx_t idx);
    logic [2:0] word;
    word = (idx[2:0] & ((3'(1) << pos.grp.lsz) - 3'(1))) + pos.grp.offset;
    return grp_hit(pos.valid, pos.grp.base, pos.grp.lsz, idx) ? (VEC_WORDS'(1) << word) : '0;
  endfunction

  // Operand groups are aligned to their size, so word pos of a group fixes the low bits
  // of its register index for every size that uses the word.
  function automatic int unsigned pos_bits(int unsigned pos);
    return pos == 0 ? 0 : pos == 1 ? 1 : pos < 4 ? 2 : 3;
  endfunction

  function automatic cb_idx_t pos_idx(cb_idx_t base, int unsigned pos);
    cb_idx_t low;
    low = cb_idx_t'((1 << pos_bits(pos)) - 1);
    return (base & ~low) | (cb_idx_t'(pos) & low);
  endfunction

  // words of a source that can reach word pos of an operand group; the split load of
  // block Y takes the upper half of its data
  function automatic logic [VEC_WORDS-1:0] byp_cand(int unsigned pos, int unsigned src,
                                                    bit block_y);
    logic        [VEC_WORDS-1:0] words;
    int unsigned                 known;
    int unsigned                 lsz_max;
    int unsigned                 low;

    known   = pos_bits(pos);
    lsz_max = src >= BYP_LD0 ? 3 : 2;
    words   = '0;
    for (int unsigned idx = 0; idx < VEC_WORDS; idx++) begin
      if (((idx ^ pos) & ((1 << known) - 1)) == 0) begin
        for (int unsigned lsz = 0; lsz <= lsz_max; lsz++) begin
          low = idx & ((1 << lsz) - 1);
          words[low] = 1'b1;
          if (src >= BYP_LD0 && block_y && lsz < 3) words[low+(1<<lsz)] = 1'b1;
        end
      end
    end
    return words;
  endfunction

  function automatic byp_sel_t byp_cand_table(int unsigned pos, bit block_y);
    byp_sel_t cand;
    for (int unsigned s = 0; s < BYP_SRCS; s++) begin
      cand[s] = byp_cand(pos, s, block_y);
    end
    return cand;
  endfunction

  // the youngest producer wins; at most one slot of a stage writes a register
  function automatic byp_sel_t byp_select(byp_pos_t [BYP_SRCS-1:0] pos, cb_idx_t idx,
                                          byp_sel_t cand);
    byp_sel_t                 sel;
    logic                     younger;
    logic     [VEC_WORDS-1:0] word;
    sel     = '0;
    younger = 1'b0;
    for (int unsigned s = 0; s < BYP_SRCS; s++) begin
      word = byp_word(pos[s], idx);
      if (s >= BYP_E3_SRCS && younger) word = '0;
      if (s < BYP_E3_SRCS) younger |= |word;
      sel[s] = word & cand[s];
    end
    return sel;
  endfunction

  function automatic logic [1:0] lsz_of_count(logic [3:0] count);
    unique case (count)
      4'd1:    return 2'd0;
      4'd2:    return 2'd1;
      4'd4:    return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

endpackage
