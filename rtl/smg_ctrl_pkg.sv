package smg_ctrl_pkg;

  import smg_pkg::*;

  // scoreboard register space
  // The two-block build keeps the entries below SB_REGS_TWO, so ZF and WF sit above XF to KF.
  localparam int unsigned SB_X = 0;
  localparam int unsigned SB_Y = 64;
  localparam int unsigned SB_J = 128;
  localparam int unsigned SB_K = 160;
  localparam int unsigned SB_JB = 192;
  localparam int unsigned SB_JL = 200;
  localparam int unsigned SB_KB = 208;
  localparam int unsigned SB_KL = 216;
  localparam int unsigned SB_FLAGS = 224;
  localparam int unsigned SB_REGS_TWO = 228;
  localparam int unsigned SB_Z = 230;
  localparam int unsigned SB_W = 294;
  localparam int unsigned SB_REGS = 358;

  typedef logic [SB_REGS-1:0] sb_mask_t;

  function automatic int unsigned sb_regs(int unsigned blocks);
    return (blocks == 4) ? SB_REGS : SB_REGS_TWO;
  endfunction

  // flag register of compute block b: XF, YF, then ZF and WF after JF and KF
  function automatic int unsigned block_flag(int unsigned b);
    return (b < 2) ? b : b + 2;
  endfunction

  // register writers of one line, one per unit and port
  localparam int unsigned WR_ALU_X = 0;
  localparam int unsigned WR_ALU_Y = 1;
  localparam int unsigned WR_SHF_X = 2;
  localparam int unsigned WR_SHF_Y = 3;
  localparam int unsigned WR_MAC_X = 4;
  localparam int unsigned WR_MAC_Y = 5;
  localparam int unsigned WR_AGU_J = 6;
  localparam int unsigned WR_AGU_K = 7;
  localparam int unsigned WR_PTR0 = 8;
  localparam int unsigned WR_PTR1 = 9;
  localparam int unsigned WR_LD0 = 10;
  localparam int unsigned WR_LD1 = 11;
  localparam int unsigned WR_LINK = 12;
  localparam int unsigned WR_MFS = 13;
  localparam int unsigned WR_ALU_Z = 14;
  localparam int unsigned WR_ALU_W = 15;
  localparam int unsigned WR_SHF_Z = 16;
  localparam int unsigned WR_SHF_W = 17;
  localparam int unsigned WR_MAC_Z = 18;
  localparam int unsigned WR_MAC_W = 19;
  localparam int unsigned WR_NUM = 20;

  function automatic int unsigned wr_alu(int unsigned b);
    return (b < 2) ? WR_ALU_X + b : WR_ALU_Z + b - 2;
  endfunction

  function automatic int unsigned wr_shf(int unsigned b);
    return (b < 2) ? WR_SHF_X + b : WR_SHF_Z + b - 2;
  endfunction

  function automatic int unsigned wr_mac(int unsigned b);
    return (b < 2) ? WR_MAC_X + b : WR_MAC_Z + b - 2;
  endfunction

  typedef sb_mask_t [WR_NUM-1:0] sb_writers_t;

  // producers of a line by class, as the scoreboard keeps them
  typedef struct packed {
    sb_mask_t agu;
    sb_mask_t alu;
    sb_mask_t ld0;
    sb_mask_t ld1;
    sb_mask_t long_lat;
  } sb_dst_t;

  // functional units for the slot rule
  localparam int unsigned U_ALU_X = 0;
  localparam int unsigned U_ALU_Y = 1;
  localparam int unsigned U_SHF_X = 2;
  localparam int unsigned U_SHF_Y = 3;
  localparam int unsigned U_MAC_X = 4;
  localparam int unsigned U_MAC_Y = 5;
  localparam int unsigned U_AG_J = 6;
  localparam int unsigned U_AG_K = 7;
  localparam int unsigned U_SEQ = 8;
  localparam int unsigned U_ALU_Z = 9;
  localparam int unsigned U_ALU_W = 10;
  localparam int unsigned U_SHF_Z = 11;
  localparam int unsigned U_SHF_W = 12;
  localparam int unsigned U_MAC_Z = 13;
  localparam int unsigned U_MAC_W = 14;
  localparam int unsigned U_NUM = 15;

  typedef logic [U_NUM-1:0] unit_vec_t;

  function automatic int unsigned unit_alu(int unsigned b);
    return (b == 0) ? U_ALU_X : (b == 1) ? U_ALU_Y : (b == 2) ? U_ALU_Z : U_ALU_W;
  endfunction

  function automatic int unsigned unit_shf(int unsigned b);
    return (b == 0) ? U_SHF_X : (b == 1) ? U_SHF_Y : (b == 2) ? U_SHF_Z : U_SHF_W;
  endfunction

  function automatic int unsigned unit_mac(int unsigned b);
    return (b == 0) ? U_MAC_X : (b == 1) ? U_MAC_Y : (b == 2) ? U_MAC_Z : U_MAC_W;
  endfunction

  // one instruction as decoded in its slot
  typedef struct packed {
    unit_vec_t unit_use;
    logic      illegal;
    logic      has_imm;
    logic      immx;
    logic      is_alu;
    logic      is_shf;
    logic      is_mac;
    logic      is_agu;
    logic      is_mem;
    logic      is_seq;
    logic      is_pair;
    blocks_t   blocks;
    logic      unit_k;
    mem_pair_t mem_pair;
    alu_dec_t  alu;
    shf_dec_t  shf;
    mac_dec_t  mac;
    agu_dec_t  agu;
    mem_dec_t  mem;
    seq_dec_t  seq;
  } slot_dec_t;

  // what the control path carries of a line from E1 to commit
  typedef struct packed {
    logic        valid;
    word_t       pc;
    word_t       next_pc;
    logic [2:0]  count;
    logic        illegal;
    logic        fetch_err;
    logic        seq_valid;
    seq_op_e     seq_op;
    sysreg_idx_t sysreg;
    logic [7:0]  trap_code;
    word_t       seq_data;
    loop_fx_t    loop_fx;
    logic        has_fp;
    logic [1:0]  mem_valid;
    logic [1:0]  ext;
  } ctrl_line_t;

  typedef enum logic [1:0] {
    IRQ_IDLE = 2'd0,
    IRQ_WAIT = 2'd1
  } irq_state_e;

  // register masks

  function automatic logic [63:0] grp_mask64(logic [5:0] base, logic [1:0] lg);
    logic [63:0] m;
    for (int i = 0; i < 64; i++) begin
      m[i] = ((6'(i) >> lg) == (base >> lg));
    end
    return m;
  endfunction

  function automatic logic [31:0] grp_mask32(logic [4:0] base, logic [1:0] lg);
    logic [31:0] m;
    for (int i = 0; i < 32; i++) begin
      m[i] = ((5'(i) >> lg) == (base >> lg));
    end
    return m;
  endfunction

  function automatic sb_mask_t cb_mask(int unsigned b, cb_idx_t base, logic [1:0] lg);
    sb_mask_t m;
    m = '0;
    unique case (b)
      0: m[SB_X+:64] = grp_mask64(base, lg);
      1: m[SB_Y+:64] = grp_mask64(base, lg);
      2: m[SB_Z+:64] = grp_mask64(base, lg);
      default: m[SB_W+:64] = grp_mask64(base, lg);
    endcase
    return m;
  endfunction

  function automatic sb_mask_t ag_mask(logic unit_k, ag_idx_t base, logic [1:0] lg);
    sb_mask_t m;
    m = '0;
    if (unit_k) m[SB_K+:32] = grp_mask32(base, lg);
    else m[SB_J+:32] = grp_mask32(base, lg);
    return m;
  endfunction

  function automatic sb_mask_t bl_mask(logic unit_k, logic length, logic [2:0] idx);
    sb_mask_t m;
    int unsigned base;
    base = unit_k ? (length ? SB_KL : SB_KB) : (length ? SB_JL : SB_JB);
    m = '0;
    m[base+32'(idx)] = 1'b1;
    return m;
  endfunction

  function automatic sb_mask_t flag_mask(int unsigned file);
    sb_mask_t m;
    m = '0;
    m[SB_FLAGS+file] = 1'b1;
    return m;
  endfunction

  function automatic logic [1:0] lg_plus1(grp_size_e sz);
    return 2'(sz) + 2'd1;
  endfunction

  function automatic logic is_hfp_op(mac_op_e op);
    return op inside {[MAC_FADD_HF : MAC_FCVT_S_BF_H1]};
  endfunction

  function automatic logic is_fp_op(mac_op_e op);
    return op <= MAC_QTOF || is_hfp_op(op);
  endfunction

  function automatic logic mac_b_single(mac_op_e op);
    return op inside {[MAC_FMUL_B : MAC_FNMS_B], [MAC_MPYL_SS : MAC_MSUH_Q],
                      [MAC_FMUL_B_HF : MAC_FNMS_B_HF], [MAC_FMUL_B_BF : MAC_FNMS_B_BF],
                      [MAC_FMAW_B_HF_H0 : MAC_FMSW_B_HF_H1], [MAC_FMAW_B_BF_H0 : MAC_FMSW_B_BF_H1]};
  endfunction

  function automatic logic mac_reads_c(mac_op_e op);
    return op inside {[MAC_FMA : MAC_FNMS], [MAC_FMA_B : MAC_FNMS_B], [MAC_FMA_HF : MAC_FNMS_HF],
                      [MAC_FMA_B_HF : MAC_FNMS_B_HF], [MAC_FMA_BF : MAC_FNMS_BF],
                      [MAC_FMA_B_BF : MAC_FNMS_B_BF], [MAC_FMAW_HF_H0 : MAC_FMSW_B_BF_H1]};
  endfunction

  function automatic logic mac_a_only(mac_op_e op);
    return op inside {MAC_FABS, MAC_FNEG, [MAC_FTOI : MAC_QTOF], MAC_FABS_HF, MAC_FNEG_HF,
                      MAC_FABS_BF, MAC_FNEG_BF, [MAC_FCVT_S_HF_H0 : MAC_FCVT_S_BF_H1]};
  endfunction

  function automatic logic mac_acc_read(mac_op_e op);
    return (op >= MAC_EXTR_H && op <= MAC_ACCRD_H) || op == MAC_ACCRD_L;
  endfunction

  function automatic logic mac_writes_flags(mac_op_e op);
    return op inside {MAC_FCMP, MAC_FCMP_HF, MAC_FCMP_BF};
  endfunction

  function automatic logic mac_writes_rf(mac_op_e op);
    return (is_fp_op(op) && !mac_writes_flags(op)) || mac_acc_read(op);
  endfunction

  function automatic logic shf_is_imm(shf_op_e op);
    return op <= SHF_ROLI_B || op == SHF_SHLSI_W || op == SHF_SHLSI_H;
  endfunction

  function automatic logic shf_a_only(shf_op_e op);
    return shf_is_imm(op) || (op >= SHF_CLZ_W && op <= SHF_CLS_H) || op == SHF_UNPKS ||
        op == SHF_UNPKU;
  endfunction

  function automatic logic alu_is_cmp(alu_op_e op);
    return op >= ALU_CMP_W && op <= ALU_CMPU_B;
  endfunction

  function automatic logic alu_a_only(alu_op_e op);
    return (op >= ALU_ABS_W && op <= ALU_NEG_B) || op == ALU_NOT || op == ALU_MOV;
  endfunction

  function automatic logic agu_writes_rd(agu_op_e op);
    return !(op == AGU_CMP || op == AGU_CMPU || op == AGU_MOVB || op == AGU_MOVL);
  endfunction

  function automatic logic agu_reads_rs1(agu_op_e op);
    return op <= AGU_CMPU;
  endfunction

  function automatic logic agu_reads_v(agu_op_e op);
    return op <= AGU_MOVL;
  endfunction

  function automatic logic mode_writes_ptr(addr_mode_e mode);
    return mode <= AM_BITREV_REG;
  endfunction

  function automatic logic mode_reads_mreg(addr_mode_e mode);
    return mode == AM_POST_REG || mode == AM_CIRC_REG || mode == AM_BITREV_REG ||
        mode == AM_OFFS_REG;
  endfunction

  function automatic logic mode_is_circ(addr_mode_e mode);
    return mode == AM_CIRC_IMM || mode == AM_CIRC_REG;
  endfunction

  // the mask functions read only the fields that name registers
  /* verilator lint_off UNUSEDSIGNAL */

  // registers a memory access moves into or out of the register files
  // Pair field 0 (the two-block build) names pair 0, 1 pair 1 and 2 both pairs.
  function automatic sb_mask_t mem_data_mask(mem_dec_t m, logic [1:0] pair, logic four);
    sb_mask_t r;
    logic [1:0] half;
    logic [1:0] quarter;
    logic [1:0] on;
    half = (m.n == SZ_SINGLE) ? 2'd0 : 2'(m.n) - 2'd1;
    quarter = (m.n == SZ_OCTET) ? 2'd1 : 2'd0;
    on = {pair != 2'd0, pair != 2'd1};
    r = '0;
    for (int q = 0; q < 2; q++) begin
      if (on[q]) begin
        unique case (m.route)
          ROUTE_X: r |= cb_mask(2 * q, m.reg_idx, 2'(m.n));
          ROUTE_Y: r |= cb_mask(2 * q + 1, m.reg_idx, 2'(m.n));
          ROUTE_SPLIT: r |= cb_mask(2 * q, m.reg_idx, half) | cb_mask(2 * q + 1, m.reg_idx, half);
          ROUTE_BCAST:
          r |= cb_mask(2 * q, m.reg_idx, 2'(m.n)) | cb_mask(2 * q + 1, m.reg_idx, 2'(m.n));
          default: ;
        endcase
      end
    end
    unique case (m.route)
      ROUTE_J: r = ag_mask(1'b0, m.reg_idx[4:0], 2'(m.n));
      ROUTE_K: r = ag_mask(1'b1, m.reg_idx[4:0], 2'(m.n));
      ROUTE_QUARTER: begin
        if (four) for (int b = 0; b < 4; b++) r |= cb_mask(b, m.reg_idx, quarter);
      end
      default: ;
    endcase
    return r;
  endfunction

  // every register each unit of the line writes at commit
  // In the two-block build (four clear), where MOVP and route 6 are illegal, their encodings take
  // the masks of any other ALU operation and of an unused route.
  function automatic sb_writers_t line_writers(dec_line_t l, logic four);
    sb_writers_t w;
    alu_dec_t alu;
    shf_dec_t shf;
    mac_dec_t mac;
    w = '0;
    for (int unsigned b = 0; b < 4; b++) begin
      alu = line_alu(l, b);
      shf = line_shf(l, b);
      mac = line_mac(l, b);
      if (alu.valid) begin
        if (alu_is_cmp(alu.op)) w[wr_alu(b)] = flag_mask(block_flag(b));
        else if (alu.op == ALU_ADDSUB_W || alu.op == ALU_ADDSUBS_H)
          w[wr_alu(b)] = cb_mask(b, alu.rd, lg_plus1(alu.sz));
        else w[wr_alu(b)] = cb_mask(b, alu.rd, 2'(alu.sz));
      end
      if (shf.valid) begin
        if (shf.op == SHF_UNPKS || shf.op == SHF_UNPKU)
          w[wr_shf(b)] = cb_mask(b, shf.rd, lg_plus1(shf.sz));
        else w[wr_shf(b)] = cb_mask(b, shf.rd, 2'(shf.sz));
      end
      if (mac.valid) begin
        if (mac_writes_flags(mac.op)) w[wr_mac(b)] = flag_mask(block_flag(b));
        else if (mac_writes_rf(mac.op)) w[wr_mac(b)] = cb_mask(b, mac.rd, 2'(mac.sz));
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (l.agu[b].valid) begin
        unique case (l.agu[b].op)
          AGU_CMP, AGU_CMPU: w[WR_AGU_J+b] = flag_mask(2 + b);
          AGU_MOVB: w[WR_AGU_J+b] = bl_mask(1'(b), 1'b0, l.agu[b].rd[2:0]);
          AGU_MOVL: w[WR_AGU_J+b] = bl_mask(1'(b), 1'b1, l.agu[b].rd[2:0]);
          default: w[WR_AGU_J+b] = ag_mask(1'(b), l.agu[b].rd, 2'd0);
        endcase
      end
      if (l.mem[b].valid) begin
        if (mode_writes_ptr(l.mem[b].mode)) w[WR_PTR0+b] = ag_mask(1'(b), l.mem[b].ptr, 2'd0);
        if (!l.mem[b].store) w[WR_LD0+b] = mem_data_mask(l.mem[b], l.mem_pair[b].pair, four);
      end
    end
    if (l.seq.valid && (l.seq.op == SEQ_CALL || l.seq.op == SEQ_CALLR))
      w[WR_LINK] = ag_mask(1'b0, LINK_REG, 2'd0);
    if (l.seq.valid && l.seq.op == SEQ_MFS) w[WR_MFS] = ag_mask(1'b0, l.seq.rreg, 2'd0);
    return w;
  endfunction

  function automatic sb_dst_t line_dst(dec_line_t l, logic four);
    sb_writers_t w;
    sb_dst_t d;
    w = line_writers(l, four);
    d.agu = w[WR_AGU_J] | w[WR_AGU_K] | w[WR_PTR0] | w[WR_PTR1] | w[WR_LINK];
    d.alu = w[WR_ALU_X] | w[WR_ALU_Y] | w[WR_SHF_X] | w[WR_SHF_Y] | w[WR_ALU_Z] | w[WR_ALU_W] |
        w[WR_SHF_Z] | w[WR_SHF_W];
    d.ld0 = w[WR_LD0];
    d.ld1 = w[WR_LD1];
    d.long_lat = w[WR_MAC_X] | w[WR_MAC_Y] | w[WR_MAC_Z] | w[WR_MAC_W] | w[WR_MFS];
    return d;
  endfunction

  // every interlocked register the line reads in E1
  function automatic sb_mask_t line_sources(dec_line_t l, logic four);
    sb_mask_t s;
    alu_dec_t alu;
    shf_dec_t shf;
    mac_dec_t mac;
    s = '0;
    for (int unsigned b = 0; b < 4; b++) begin
      alu = line_alu(l, b);
      shf = line_shf(l, b);
      mac = line_mac(l, b);
      if (alu.valid && four && alu.op == ALU_MOVP) begin
        s |= cb_mask(b ^ 2, alu.rs1, 2'(alu.sz));
      end else if (alu.valid) begin
        unique case (alu.op)
          ALU_MOVI:  ;
          ALU_MOVJ:  s |= ag_mask(1'b0, alu.rs1[4:0], 2'd0);
          ALU_MOVK:  s |= ag_mask(1'b1, alu.rs1[4:0], 2'd0);
          ALU_MOVXY: s |= cb_mask(b ^ 1, alu.rs1, 2'(alu.sz));
          default: begin
            s |= cb_mask(b, alu.rs1, 2'(alu.sz));
            if (!alu_a_only(alu.op)) s |= cb_mask(b, alu.rs2, 2'(alu.sz));
          end
        endcase
      end
      if (shf.valid) begin
        s |= cb_mask(b, shf.rs1, 2'(shf.sz));
        if (!shf_a_only(shf.op)) s |= cb_mask(b, shf.rs2, 2'(shf.sz));
        if (shf.op == SHF_DEP || shf.op == SHF_BSEL) s |= cb_mask(b, shf.rd, 2'(shf.sz));
      end
      if (mac.valid && !mac_acc_read(mac.op)) begin
        s |= cb_mask(b, mac.rs1, 2'(mac.sz));
        if (mac_b_single(mac.op)) s |= cb_mask(b, mac.rs2, 2'd0);
        else if (!mac_a_only(mac.op)) s |= cb_mask(b, mac.rs2, 2'(mac.sz));
        if (mac_reads_c(mac.op)) s |= cb_mask(b, mac.rd, 2'(mac.sz));
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (l.agu[b].valid) begin
        if (agu_reads_rs1(l.agu[b].op)) s |= ag_mask(1'(b), l.agu[b].rs1, 2'd0);
        if (agu_reads_v(l.agu[b].op) && !l.agu[b].imm_sel) s |= ag_mask(1'(b), l.agu[b].rs2, 2'd0);
        unique case (l.agu[b].op)
          AGU_RDB:  s |= bl_mask(1'(b), 1'b0, l.agu[b].rs1[2:0]);
          AGU_RDL:  s |= bl_mask(1'(b), 1'b1, l.agu[b].rs1[2:0]);
          AGU_MOVX: s |= cb_mask(0, l.agu[b].xreg, 2'd0);
          AGU_MOVY: s |= cb_mask(1, l.agu[b].xreg, 2'd0);
          AGU_XFER: s |= ag_mask(1'(1 - b), l.agu[b].rs1, 2'd0);
          default:  ;
        endcase
      end
      if (l.mem[b].valid) begin
        s |= ag_mask(1'(b), l.mem[b].ptr, 2'd0);
        if (mode_reads_mreg(l.mem[b].mode)) s |= ag_mask(1'(b), l.mem[b].mreg, 2'd0);
        if (mode_is_circ(l.mem[b].mode)) begin
          s |= bl_mask(1'(b), 1'b0, l.mem[b].ptr[2:0]);
          s |= bl_mask(1'(b), 1'b1, l.mem[b].ptr[2:0]);
        end
        if (l.mem[b].store) s |= mem_data_mask(l.mem[b], l.mem_pair[b].pair, four);
      end
    end
    if (l.seq.valid) begin
      unique case (l.seq.op)
        SEQ_JUMPR, SEQ_CALLR: s |= ag_mask(l.seq.reg_file, l.seq.rreg, 2'd0);
        SEQ_RET: s |= ag_mask(1'b0, LINK_REG, 2'd0);
        SEQ_MTS: s |= ag_mask(1'b0, l.seq.rreg, 2'd0);
        SEQ_LOOP: if (l.seq.loop_count_reg) s |= ag_mask(1'b0, l.seq.rreg, 2'd0);
        SEQ_BR: begin
          if (l.seq.cond <= COND_XUN) s |= flag_mask(block_flag(l.seq.cond_pair ? 2 : 0));
          else if (l.seq.cond <= COND_YUN) s |= flag_mask(block_flag(l.seq.cond_pair ? 3 : 1));
          else if (l.seq.cond <= COND_JLE) s |= flag_mask(int'(FLAG_J));
          else if (l.seq.cond <= COND_KLE) s |= flag_mask(int'(FLAG_K));
        end
        default: ;
      endcase
    end
    return s;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
