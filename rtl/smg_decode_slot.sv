`include "smg_assert.svh"

module smg_decode_slot
  import smg_pkg::*;
  import smg_ctrl_pkg::*;
#(
    parameter bit          FPU_EN = 1'b1,
    parameter int unsigned BLOCKS = 2
) (
    input  logic      [31:0] instr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [ 1:0] pair_i,       // read in the four-block build only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             ext_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [27:0] ext_hi_i,     // the widest extension takes 26 bits
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t            pc_i,
    output slot_dec_t        slot_o
);

  // the format views share the class bits, which only cls decodes
  /* verilator lint_off UNUSEDSIGNAL */
  cmp_fmt_t   cmp;
  agu_fmt_t   agu;
  mem_fmt_t   mem;
  seq_fmt_t   seq;
  /* verilator lint_on UNUSEDSIGNAL */
  instr_cls_e cls;

  assign cmp = cmp_fmt_t'(instr_i);
  assign agu = agu_fmt_t'(instr_i);
  assign mem = mem_fmt_t'(instr_i);
  assign seq = seq_fmt_t'(instr_i);
  assign cls = instr_cls_e'(instr_i[30:28]);

  // pair field and the blocks it names
  logic    [1:0] pair;
  logic          pair_bad;
  blocks_t       named;
  blocks_t       mem_blocks;

  if (BLOCKS == 4) begin : g_pair
    logic [1:0] pair_on;
    logic [1:0] in_pair;

    assign pair = pair_i;
    assign pair_on = {pair_i != 2'd0, pair_i != 2'd1};
    assign named = {pair_on[1] ? cmp.blk : 2'b00, pair_on[0] ? cmp.blk : 2'b00};

    always_comb begin
      unique case (mem.route)
        3'(ROUTE_X): in_pair = 2'b01;
        3'(ROUTE_Y): in_pair = 2'b10;
        3'(ROUTE_SPLIT), 3'(ROUTE_BCAST), 3'(ROUTE_QUARTER): in_pair = 2'b11;
        default: in_pair = 2'b00;
      endcase
    end
    assign mem_blocks = {pair_on[1] ? in_pair : 2'b00, pair_on[0] ? in_pair : 2'b00};

    // fields the pair table allows, by class and route
    always_comb begin
      pair_bad = (pair_i == 2'd3);
      unique case (cls)
        CLS_ALU, CLS_SHF, CLS_MAC, CLS_HFP: ;
        CLS_MEM: begin
          if (mem.route == 3'(ROUTE_J) || mem.route == 3'(ROUTE_K)) pair_bad |= (pair_i != 2'd0);
          else if (mem.store) pair_bad |= (pair_i == 2'd2);
          else if (mem.route == 3'(ROUTE_QUARTER)) pair_bad |= (pair_i != 2'd2);
        end
        CLS_SEQ: begin
          if (seq.sop == 4'(SEQ_BR) && !seq.payload[22]) pair_bad |= (pair_i == 2'd2);
          else pair_bad |= (pair_i != 2'd0);
        end
        default: pair_bad |= (pair_i != 2'd0);
      endcase
    end
  end else begin : g_no_pair
    assign pair = 2'd0;
    assign named = {2'b00, cmp.blk};
    assign pair_bad = 1'b0;
    always_comb begin
      unique case (mem.route)
        3'(ROUTE_X): mem_blocks = 4'b0001;
        3'(ROUTE_Y): mem_blocks = 4'b0010;
        3'(ROUTE_SPLIT), 3'(ROUTE_BCAST): mem_blocks = 4'b0011;
        default: mem_blocks = 4'b0000;
      endcase
    end
  end

  function automatic logic aligned6(cb_idx_t idx, logic [1:0] lg);
    return (idx & ((6'd1 << lg) - 6'd1)) == 6'd0;
  endfunction

  function automatic logic aligned3(logic [2:0] idx, logic [1:0] lg);
    return (4'(idx) & ((4'd1 << lg) - 4'd1)) == 4'd0;
  endfunction

  // immediates, with the extension of a preceding IMMX
  word_t movi_imm;
  word_t agu_imm;
  word_t mem_off;
  logic [29:0] jump_off;
  logic [29:0] br_off;
  word_t loop_cnt;

  assign movi_imm = ext_valid_i ? {ext_hi_i[19:0], instr_i[13:2]} : {{20{instr_i[13]}}, instr_i[13:2]};
  assign agu_imm = ext_valid_i ? {ext_hi_i[20:0], agu.rs2_imm} : {{21{agu.rs2_imm[10]}}, agu.rs2_imm};
  assign mem_off = ext_valid_i ? {ext_hi_i[25:0], mem.imm} : {{26{mem.imm[5]}}, mem.imm};
  assign jump_off = ext_valid_i ? {ext_hi_i[5:0], seq.payload} : {{6{seq.payload[23]}}, seq.payload};
  assign br_off = ext_valid_i ? {ext_hi_i[10:0], seq.payload[18:0]} :
      {{11{seq.payload[18]}}, seq.payload[18:0]};
  assign loop_cnt = ext_valid_i ? {ext_hi_i[21:0], seq.payload[21:12]} : {22'd0, seq.payload[21:12]};

  always_comb begin
    slot_dec_t  s;
    logic [1:0] lg;
    alu_op_e    alu_op;
    shf_op_e    shf_op;
    mac_op_e    mac_op;
    agu_op_e    agu_op;
    seq_op_e    seq_op;
    logic [1:0] data_lg;

    s = '0;
    data_lg = 2'(mem.n);
    lg = 2'(cmp.sz);
    alu_op = alu_op_e'(cmp.op);
    shf_op = shf_op_e'(cmp.op);
    mac_op = mac_op_e'({cls == CLS_HFP, cmp.op});
    agu_op = agu_op_e'(agu.op);
    seq_op = seq_op_e'(seq.sop);

    unique case (cls)
      // compute classes
      CLS_ALU, CLS_SHF, CLS_MAC, CLS_HFP: begin
        s.blocks  = named;
        s.illegal = (cmp.blk == BLK_NONE) || (cmp.sz == SZ_OCTET);
        if (cls == CLS_ALU) begin
          s.is_alu = 1'b1;
          for (int unsigned b = 0; b < BLOCKS; b++) s.unit_use[unit_alu(b)] = named[b];
          s.has_imm = (alu_op == ALU_MOVI);
          s.alu = '{
              valid: 1'b1,
              op: alu_op,
              sz: cmp.sz,
              rd: cmp.rd,
              rs1: cmp.rs1,
              rs2: cmp.rs2,
              imm: movi_imm
          };
          if (cmp.op > ((BLOCKS == 4) ? 6'(ALU_MOVP) : 6'(ALU_MOVXY))) s.illegal = 1'b1;
          unique case (alu_op)
            ALU_MOVI: s.illegal |= !aligned6(cmp.rd, lg);
            ALU_MOVJ, ALU_MOVK: s.illegal |= (cmp.sz != SZ_SINGLE) || cmp.rs1[5];
            ALU_ADDSUB_W, ALU_ADDSUBS_H:
            s.illegal |= (cmp.sz == SZ_QUAD) || !aligned6(
                cmp.rd, lg + 2'd1
            ) || !aligned6(
                cmp.rs1, lg
            ) || !aligned6(
                cmp.rs2, lg
            );
            ALU_CMP_W, ALU_CMP_H, ALU_CMP_B, ALU_CMPU_W, ALU_CMPU_H, ALU_CMPU_B:
            s.illegal |= !aligned6(cmp.rs1, lg) || !aligned6(cmp.rs2, lg);
            ALU_MOVXY, ALU_MOVP: s.illegal |= !aligned6(cmp.rd, lg) || !aligned6(cmp.rs1, lg);
            default: begin
              s.illegal |= !aligned6(cmp.rd, lg) || !aligned6(cmp.rs1, lg);
              if (!alu_a_only(alu_op)) s.illegal |= !aligned6(cmp.rs2, lg);
            end
          endcase
        end else if (cls == CLS_SHF) begin
          s.is_shf = 1'b1;
          for (int unsigned b = 0; b < BLOCKS; b++) s.unit_use[unit_shf(b)] = named[b];
          s.shf = '{
              valid: 1'b1,
              op: shf_op,
              sz: cmp.sz,
              rd: cmp.rd,
              rs1: cmp.rs1,
              rs2: cmp.rs2
          };
          if (cmp.op > 6'(SHF_PACKB)) s.illegal = 1'b1;
          if (shf_op == SHF_UNPKS || shf_op == SHF_UNPKU) begin
            s.illegal |= (cmp.sz == SZ_QUAD) || !aligned6(cmp.rd, lg + 2'd1) ||
                !aligned6(cmp.rs1, lg);
          end else begin
            s.illegal |= !aligned6(cmp.rd, lg) || !aligned6(cmp.rs1, lg);
            if (!shf_a_only(shf_op)) s.illegal |= !aligned6(cmp.rs2, lg);
          end
        end else begin
          s.is_mac = 1'b1;
          for (int unsigned b = 0; b < BLOCKS; b++) s.unit_use[unit_mac(b)] = named[b];
          s.mac = '{
              valid: 1'b1,
              op: mac_op,
              sz: cmp.sz,
              rd: cmp.rd,
              rs1: cmp.rs1,
              rs2: cmp.rs2
          };
          if (cls == CLS_MAC && cmp.op > 6'(MAC_ACCRD_L)) s.illegal = 1'b1;
          if (cls == CLS_HFP && !is_hfp_op(mac_op)) s.illegal = 1'b1;
          if (!FPU_EN && is_fp_op(mac_op)) s.illegal = 1'b1;
          if (is_fp_op(mac_op)) begin
            if (!mac_writes_flags(mac_op)) s.illegal |= !aligned6(cmp.rd, lg);
            s.illegal |= !aligned6(cmp.rs1, lg);
            if (!mac_a_only(mac_op) && !mac_b_single(mac_op)) s.illegal |= !aligned6(cmp.rs2, lg);
          end else if (mac_op >= MAC_CMPY && mac_op <= MAC_CMSUJ) begin
            s.illegal |= (cmp.sz == SZ_QUAD) || (cmp.rd[5:3] != 3'd0) || !aligned3(
                cmp.rd[2:0], lg + 2'd1) || !aligned6(cmp.rs1, lg) || !aligned6(cmp.rs2, lg);
          end else if (mac_op == MAC_EXTR_H || mac_op == MAC_EXTT_H) begin
            s.illegal |= !aligned3(cmp.rs1[2:0], lg + 2'd1) || !aligned6(cmp.rd, lg);
          end else if (mac_acc_read(mac_op)) begin
            s.illegal |= !aligned3(cmp.rs1[2:0], lg) || !aligned6(cmp.rd, lg);
          end else if (mac_op == MAC_ACCWR) begin
            s.illegal |= (cmp.rd[5:3] != 3'd0) || !aligned3(cmp.rd[2:0], lg) ||
                !aligned6(cmp.rs1, lg) || !aligned6(cmp.rs2, lg);
          end else begin
            // 16-bit MACs, one accumulator per halfword lane
            s.illegal |= (cmp.rd[5:3] != 3'd0) || !aligned3(
                cmp.rd[2:0], lg + 2'd1
            ) || !aligned6(
                cmp.rs1, lg
            );
            if (!mac_b_single(mac_op)) s.illegal |= !aligned6(cmp.rs2, lg);
          end
        end
      end

      CLS_AGU: begin
        s.is_agu = 1'b1;
        s.unit_k = agu.unit;
        s.unit_use[U_AG_J] = !agu.unit;
        s.unit_use[U_AG_K] = agu.unit;
        s.has_imm = agu.imm_sel;
        s.agu = '{
            valid: 1'b1,
            op: agu_op,
            rd: agu.rd,
            rs1: agu.rs1,
            rs2: agu.rs2_imm[4:0],
            xreg: agu.rs2_imm[5:0],
            imm_sel: agu.imm_sel,
            imm: agu.imm_sel ? agu_imm : 32'd0
        };
        s.illegal = agu.op > 5'(AGU_XFER);
        unique case (agu_op)
          AGU_CMP, AGU_CMPU: s.illegal |= (agu.rd != 5'd0);
          AGU_MOVB, AGU_MOVL: s.illegal |= (agu.rd[4:3] != 2'd0);
          AGU_MOVX, AGU_MOVY: s.illegal |= agu.imm_sel;
          default: ;
        endcase
      end

      CLS_MEM: begin
        s.is_mem = 1'b1;
        s.unit_k = mem.port;
        s.unit_use[U_AG_J] = !mem.port;
        s.unit_use[U_AG_K] = mem.port;
        s.has_imm = (mem.mode == 3'(AM_POST_IMM)) || (mem.mode == 3'(AM_CIRC_IMM)) ||
            (mem.mode == 3'(AM_OFFS_IMM));
        s.mem = '{
            valid: 1'b1,
            store: mem.store,
            n: mem.n,
            route: route_e'(mem.route),
            dab: mem.dab,
            reg_idx: mem.reg_idx,
            ptr: mem.ptr,
            mode: addr_mode_e'(mem.mode),
            mreg: mem.imm[4:0],
            offset: s.has_imm ? mem_off : 32'd0
        };
        s.mem_pair = '{pair: pair, blocks: mem_blocks};
        data_lg = (mem.route == 3'(ROUTE_SPLIT) && mem.n != SZ_SINGLE) ? 2'(mem.n) - 2'd1 : 2'(mem.n);
        if (BLOCKS == 4 && mem.route == 3'(ROUTE_QUARTER))
          data_lg = (mem.n == SZ_OCTET) ? 2'd1 : 2'd0;
        s.illegal = (mem.mode == 3'd7) ||
            (mem.route > ((BLOCKS == 4) ? 3'(ROUTE_QUARTER) : 3'(ROUTE_K))) ||
            (mem.route == 3'(ROUTE_QUARTER) && (mem.store || mem.n == SZ_SINGLE || mem.n == SZ_PAIR)) ||
            (mem.store && mem.route == 3'(ROUTE_BCAST)) ||
            (mem.store && mem.route == 3'(ROUTE_J) && mem.port) ||
            (mem.store && mem.route == 3'(ROUTE_K) && !mem.port) ||
            (mem.route == 3'(ROUTE_SPLIT) && mem.n == SZ_SINGLE) ||
            (mem.dab && (mem.store || mem.route == 3'(ROUTE_J) || mem.route == 3'(ROUTE_K))) ||
            ((mem.route == 3'(ROUTE_J) || mem.route == 3'(ROUTE_K)) && mem.reg_idx[5]) ||
            ((mem.mode == 3'(AM_CIRC_IMM) || mem.mode == 3'(AM_CIRC_REG)) && mem.ptr[4:3] != 2'd0) ||
            !aligned6(mem.reg_idx, data_lg);
      end

      CLS_SEQ: begin
        s.is_seq = 1'b1;
        s.unit_use[U_SEQ] = 1'b1;
        s.seq = '0;
        s.seq.valid = 1'b1;
        s.seq.op = seq_op;
        s.seq.cond_neg = seq.payload[23];
        s.seq.cond = cond_e'(seq.payload[22:19]);
        s.seq.cond_pair = pair[0];
        s.seq.trap_code = seq.payload[7:0];
        s.seq.sysreg = seq.payload[23:16];
        s.seq.loop_idx = seq.payload[23];
        s.seq.loop_count_reg = seq.payload[22];
        s.seq.loop_count = loop_cnt;
        s.seq.loop_end = pc_i + {18'd0, seq.payload[11:0], 2'b00};
        unique case (seq_op)
          SEQ_JUMP, SEQ_CALL: begin
            s.has_imm = 1'b1;
            s.seq.target = pc_i + {jump_off, 2'b00};
          end
          SEQ_BR: begin
            s.has_imm = 1'b1;
            s.seq.target = pc_i + {br_off, 2'b00};
          end
          SEQ_JUMPR, SEQ_CALLR: begin
            s.seq.rreg = seq.payload[4:0];
            s.seq.reg_file = seq.payload[5];
          end
          SEQ_RET: s.seq.rreg = LINK_REG;
          SEQ_LOOP: begin
            s.has_imm  = !seq.payload[22];
            s.seq.rreg = seq.payload[21:17];
          end
          SEQ_MTS, SEQ_MFS: s.seq.rreg = seq.payload[4:0];
          default: ;
        endcase
        s.illegal = (seq.sop > 4'(SEQ_RTE)) || (seq_op == SEQ_NOP && seq.payload != 24'd0) ||
            (seq_op == SEQ_BR && seq.payload[22:19] == 4'hF);

        // the pair prefix takes no unit
        if (BLOCKS == 4 && seq_op == SEQ_PAIR) begin
          s.is_seq = 1'b0;
          s.is_pair = 1'b1;
          s.unit_use = '0;
          s.seq = '0;
          s.illegal = (seq.payload[23:6] != 18'd0);
        end
      end

      CLS_IMMX: s.immx = 1'b1;

      default: s.illegal = 1'b1;
    endcase
    s.illegal |= pair_bad;
    slot_o = s;
  end

  `SMG_ASSERT_STATIC(slot_units_fit, U_NUM == 15)
  `SMG_ASSERT_STATIC(blocks_supported, BLOCKS == 2 || BLOCKS == 4)

endmodule
