`include "smg_assert.svh"

module smg_cblock
  import smg_pkg::*;
  import smg_exec_pkg::*;
#(
    parameter bit          BLOCK_Y = 1'b0,
    // 0 X, 1 Y, 2 Z, 3 W; bit 0 is BLOCK_Y and bit 1 the block pair
    parameter int unsigned BLOCK   = 32'(BLOCK_Y),
    parameter int unsigned BLOCKS  = 2,
    parameter bit          FPU_EN  = 1'b1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  pipe_ctrl_t         ctrl_i,
    input  logic               is_issue_i,
    // only this block's fields of the decoded line are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_line_t          is_line_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fp_rm_e             rm_i,
    input  quad_t              e1_xy_i,
    input  word_t              e1_j_i,
    input  word_t              e1_k_i,
    output quad_t              e1_xy_o,
    // the block at the same position in the other pair, for MOVP
    input  quad_t              e1_peer_i,
    output quad_t              e1_peer_o,
    output vec_t         [1:0] e1_st_o,
    output word_t        [1:0] e1_ag_o,
    output flags_t             e1_flags_o,
    input  ld_data_t     [1:0] e4_ld_i,
    output logic               e4_flags_we_o,
    output flags_t             e4_flags_o,
    output fp_flags_t          e4_fflags_o,
    output logic         [2:0] e4_fma_ops_o,
    output logic         [3:0] e4_hfma_ops_o,
    output logic         [3:0] e4_mac_ops_o,
`ifndef SYNTHESIS
    output rf_wr_t       [3:0] e4_wr_o,
    output acc_wr_t            e4_acc_o,
`endif
    input  dbg_reg_req_t       dbg_req_i,
    output word_t              dbg_rdata_o
);

  localparam int unsigned OTHER = BLOCK ^ 1;
  localparam int unsigned PEER = BLOCK ^ 2;
  localparam logic PAIR = BLOCK[1];
  localparam route_e OWN_ROUTE = BLOCK_Y ? ROUTE_Y : ROUTE_X;
  localparam logic [2:0] DBG_FILE = BLOCK_Y ? DREG_Y : DREG_X;
  localparam logic [2:0] DBG_ACC_FILE = BLOCK_Y ? DREG_YA : DREG_XA;

  // operand words read in IS and carried through E1
  localparam int unsigned RD_ALU_A = 0;
  localparam int unsigned RD_ALU_B = 4;
  localparam int unsigned RD_SHF_A = 8;
  localparam int unsigned RD_SHF_B = 12;
  localparam int unsigned RD_SHF_C = 16;
  localparam int unsigned RD_MAC_A = 20;
  localparam int unsigned RD_MAC_B = 24;
  localparam int unsigned RD_MAC_C = 28;
  localparam int unsigned RD_ST = 32;
  localparam int unsigned RD_XY = 48;
  localparam int unsigned RD_AG = 52;
  localparam int unsigned RD_PEER = 54;
  localparam int unsigned RD_WORDS = (BLOCKS == 4) ? 58 : 54;

  localparam int unsigned WR_ALU = 0;
  localparam int unsigned WR_SHF = 1;
  localparam int unsigned WR_MAC = 2;
  localparam int unsigned WR_LD0 = 3;
  localparam int unsigned WR_PORTS = 5;

  typedef struct packed {
    logic       line;
    logic       dead;
    logic       alu;
    logic       shf;
    logic [1:0] ld;
  } stage_valid_t;

  logic advance;
  assign advance = !ctrl_i.freeze && !ctrl_i.e2_wait;

  // register read in IS

  cb_idx_t    [RD_WORDS-1:0] is_idx;
  word_t      [RD_WORDS-1:0] is_data;
  logic                      is_dead;
  alu_dec_t                  is_alu;
  shf_dec_t                  is_shf;
  mac_dec_t                  is_mac;
  pair_load_t [         1:0] is_ld;

  assign is_dead = is_line_i.illegal || is_line_i.fetch_err;
  assign is_alu  = line_alu(is_line_i, BLOCK);
  assign is_shf  = line_shf(is_line_i, BLOCK);
  assign is_mac  = line_mac(is_line_i, BLOCK);

  for (genvar p = 0; p < 2; p++) begin : gen_is_load
    assign is_ld[p] = pair_load(
        is_line_i.mem[p].route, is_line_i.mem[p].n, is_line_i.mem_pair[p].pair, PAIR, BLOCKS
    );
  end

  // groups are aligned, so word i takes the low index bits from i and reads fewer registers
  always_comb begin
    for (int i = 0; i < QUAD_WORDS; i++) begin
      is_idx[RD_ALU_A+i] = pos_idx(is_alu.rs1, i);
      is_idx[RD_ALU_B+i] = pos_idx(is_alu.rs2, i);
      is_idx[RD_SHF_A+i] = pos_idx(is_shf.rs1, i);
      is_idx[RD_SHF_B+i] = pos_idx(is_shf.rs2, i);
      is_idx[RD_SHF_C+i] = pos_idx(is_shf.rd, i);
      is_idx[RD_MAC_A+i] = pos_idx(is_mac.rs1, i);
      is_idx[RD_MAC_B+i] = pos_idx(is_mac.rs2, i);
      is_idx[RD_MAC_C+i] = pos_idx(is_mac.rd, i);
      is_idx[RD_XY+i]    = pos_idx(line_alu(is_line_i, OTHER).rs1, i);
    end
    for (int i = RD_PEER; i < RD_WORDS; i++) begin
      is_idx[i] = pos_idx(line_alu(is_line_i, PEER).rs1, i - RD_PEER);
    end
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < VEC_WORDS; i++) begin
        is_idx[RD_ST+VEC_WORDS*p+i] = pos_idx(is_line_i.mem[p].reg_idx, i);
      end
      is_idx[RD_AG+p] = is_line_i.agu[p].xreg;
    end
  end

  grp_wr_t [WR_PORTS-1:0] rf_wr;
  logic                   dbg_rf_we;
  word_t                  dbg_rf_rdata;

  smg_exec_regfile #(
      .REGS    (CB_REGS),
      .RD_WORDS(RD_WORDS),
      .WR_PORTS(WR_PORTS)
  ) u_regfile (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_idx_i   (is_idx),
      .rd_data_o  (is_data),
      .wr_i       (rf_wr),
      .dbg_we_i   (dbg_rf_we),
      .dbg_idx_i  (dbg_req_i.index[5:0]),
      .dbg_wdata_i(dbg_req_i.wdata),
      .dbg_rdata_o(dbg_rf_rdata)
  );

  // E1 operand registers, the bypass selects made in IS

  stage_valid_t                         e1_valid_q;
  stage_valid_t                         e2_valid_q;
  stage_valid_t                         e3_valid_q;
  stage_valid_t                         e4_valid_q;
  alu_op_e                              e1_alu_op_q;
  grp_size_e                            e1_alu_sz_q;
  cb_idx_t                              e1_alu_rd_q;
  word_t                                e1_alu_imm_q;
  shf_op_e                              e1_shf_op_q;
  grp_size_e                            e1_shf_sz_q;
  cb_idx_t                              e1_shf_rd_q;
  logic                  [         4:0] e1_shf_rs2_q;
  mac_dec_t                             e1_mac_q;
  smg_mac_pkg::mac_ctl_t                e1_mac_ctl_q;
  word_t                 [RD_WORDS-1:0] e1_opnd;
  byp_grp_t              [         1:0] is_ld_grp;
  byp_grp_t              [         1:0] e1_ld_grp_q;
  byp_grp_t              [         1:0] e2_ld_grp_q;
  byp_grp_t              [         1:0] e3_ld_grp_q;

  stage_valid_t                         is_valid;
  always_comb begin
    is_valid      = '0;
    is_valid.line = is_issue_i && is_line_i.valid;
    is_valid.dead = is_valid.line && is_dead;
    is_valid.alu  = is_valid.line && !is_dead && is_alu.valid;
    is_valid.shf  = is_valid.line && !is_dead && is_shf.valid;
    for (int p = 0; p < 2; p++) begin
      is_valid.ld[p] = is_valid.line && !is_dead && is_line_i.mem[p].valid &&
          !is_line_i.mem[p].store && is_ld[p].on &&
          (is_ld[p].route inside {OWN_ROUTE, ROUTE_SPLIT, ROUTE_BCAST});
    end
  end

  // load groups as written in E4; a split gives X the low half and Y the high half
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      is_ld_grp[p].base   = is_line_i.mem[p].reg_idx;
      is_ld_grp[p].lsz    = 2'(is_ld[p].n);
      is_ld_grp[p].offset = '0;
      if (is_ld[p].route == ROUTE_SPLIT) begin
        is_ld_grp[p].lsz = 2'(is_ld[p].n) - 2'd1;
        if (BLOCK_Y) is_ld_grp[p].offset = 3'(grp_count(is_ld[p].n) >> 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= '0;
      e2_valid_q <= '0;
      e3_valid_q <= '0;
      e4_valid_q <= '0;
    end else begin
      if (advance) e1_valid_q <= is_valid;
      else if (ctrl_i.kill[0]) e1_valid_q <= '0;

      if (advance) e2_valid_q <= ctrl_i.kill[0] ? '0 : e1_valid_q;
      else if (ctrl_i.kill[1]) e2_valid_q <= '0;

      if (!ctrl_i.freeze) e3_valid_q <= (advance && !ctrl_i.kill[1]) ? e2_valid_q : '0;
      else if (ctrl_i.kill[2]) e3_valid_q <= '0;

      if (!ctrl_i.freeze) e4_valid_q <= ctrl_i.kill[2] ? '0 : e3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      e1_alu_op_q  <= is_alu.op;
      e1_alu_sz_q  <= is_alu.sz;
      e1_alu_rd_q  <= is_alu.rd;
      e1_alu_imm_q <= is_alu.imm;
      e1_shf_op_q  <= is_shf.op;
      e1_shf_sz_q  <= is_shf.sz;
      e1_shf_rd_q  <= is_shf.rd;
      e1_shf_rs2_q <= is_shf.rs2[4:0];
      e1_mac_q     <= is_mac;
      e1_mac_ctl_q <= smg_mac_pkg::mac_decode(is_mac);
      e1_ld_grp_q  <= is_ld_grp;
      e2_ld_grp_q  <= e1_ld_grp_q;
      e3_ld_grp_q  <= e2_ld_grp_q;
    end
  end

  grp_wr_t       e3_alu_wr;
  grp_wr_t       e3_shf_wr;
  grp_wr_t       e4_alu_wr;
  grp_wr_t       e4_shf_wr;
  grp_wr_t       e4_mac_wr;
  grp_wr_t [1:0] e4_ld_wr;

  // exports to the other blocks, the LSU and the address units
  assign e1_xy_o = e1_opnd[RD_XY+:QUAD_WORDS];
  for (genvar p = 0; p < 2; p++) begin : gen_export
    assign e1_st_o[p] = e1_opnd[RD_ST+VEC_WORDS*p+:VEC_WORDS];
    assign e1_ag_o[p] = e1_opnd[RD_AG+p];
  end

  // operand arrangement from E1 into E2

  alu_ctl_t e1_alu_ctl;
  shf_ctl_t e1_shf_ctl;
  logic     e1_peer_sel;
  quad_t    e1_alu_a;
  quad_t    e1_alu_b;
  quad_t    e1_shf_a;
  quad_t    e1_shf_b;

  assign e1_alu_ctl = alu_decode(e1_alu_op_q, e1_alu_sz_q);
  assign e1_shf_ctl = shf_decode(e1_shf_op_q, e1_shf_sz_q);

  always_comb begin
    logic  [1:0] dual_mask;
    word_t       amount;

    dual_mask = (2'd1 << e1_alu_sz_q) - 2'd1;
    for (int i = 0; i < QUAD_WORDS; i++) begin
      e1_alu_a[i] = e1_opnd[RD_ALU_A+i];
      e1_alu_b[i] = e1_opnd[RD_ALU_B+i];
    end
    unique case (e1_alu_ctl.arrange)
      ARR_IMM: e1_alu_a = {QUAD_WORDS{e1_alu_imm_q}};
      ARR_J:   e1_alu_a[0] = e1_j_i;
      ARR_K:   e1_alu_a[0] = e1_k_i;
      ARR_XY:  e1_alu_a = e1_xy_i;
      ARR_DUAL: begin
        for (int i = 0; i < QUAD_WORDS; i++) begin
          e1_alu_a[i] = e1_opnd[RD_ALU_A+32'(2'(i)&dual_mask)];
          e1_alu_b[i] = e1_opnd[RD_ALU_B+32'(2'(i)&dual_mask)];
        end
      end
      default: ;
    endcase
    if (e1_peer_sel) e1_alu_a = e1_peer_i;

    for (int i = 0; i < QUAD_WORDS; i++) begin
      e1_shf_a[i] = e1_opnd[RD_SHF_A+i];
      e1_shf_b[i] = e1_opnd[RD_SHF_B+i];
    end
    unique case (e1_shf_ctl.lane)
      LANE_B:  amount = {4{5'd0, e1_shf_rs2_q[2:0]}};
      LANE_H:  amount = {2{12'd0, e1_shf_rs2_q[3:0]}};
      default: amount = {27'd0, e1_shf_rs2_q[4:0]};
    endcase
    unique case (e1_shf_ctl.arrange)
      ARR_SHAMT: e1_shf_b = {QUAD_WORDS{amount}};
      ARR_UNPK: begin
        for (int i = 0; i < QUAD_WORDS; i++) begin
          e1_shf_a[i] = e1_opnd[RD_SHF_A+i/2];
        end
      end
      default:   ;
    endcase
  end

  // MOVP decodes as a move of its own operand, which the other pair's group replaces
  if (BLOCKS == 4) begin : gen_peer
    logic e1_peer_sel_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) e1_peer_sel_q <= 1'b0;
      else if (advance) e1_peer_sel_q <= is_alu.op == ALU_MOVP;
    end

    assign e1_peer_sel = e1_peer_sel_q;
    assign e1_peer_o   = e1_opnd[RD_PEER+:QUAD_WORDS];
  end else begin : gen_no_peer
    logic unused_peer;

    assign e1_peer_sel = 1'b0;
    assign e1_peer_o   = '0;
    assign unused_peer = ^e1_peer_i;
  end

  // ALU and shifter in E2

  alu_ctl_t e2_alu_ctl_q;
  cb_idx_t  e2_alu_rd_q;
  quad_t    e2_alu_a_q;
  quad_t    e2_alu_b_q;
  shf_ctl_t e2_shf_ctl_q;
  cb_idx_t  e2_shf_rd_q;
  quad_t    e2_shf_a_q;
  quad_t    e2_shf_b_q;
  quad_t    e2_shf_c_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      e2_alu_ctl_q <= e1_alu_ctl;
      e2_alu_rd_q  <= e1_alu_rd_q;
      e2_alu_a_q   <= e1_alu_a;
      e2_alu_b_q   <= e1_alu_b;
      e2_shf_ctl_q <= e1_shf_ctl;
      e2_shf_rd_q  <= e1_shf_rd_q;
      e2_shf_a_q   <= e1_shf_a;
      e2_shf_b_q   <= e1_shf_b;
      e2_shf_c_q   <= e1_opnd[RD_SHF_C+:QUAD_WORDS];
    end
  end

  logic   e3_load;
  quad_t  e3_alu_data;
  flags_t e3_alu_flags;
  quad_t  e3_shf_data;

  assign e3_load = !ctrl_i.freeze && advance;

  smg_alu u_alu (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .e3_load_i (e3_load && e2_valid_q.alu),
      .e2_ctl_i  (e2_alu_ctl_q),
      .e2_a_i    (e2_alu_a_q),
      .e2_b_i    (e2_alu_b_q),
      .e3_data_o (e3_alu_data),
      .e3_flags_o(e3_alu_flags)
  );

  smg_shifter u_shifter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .e3_load_i(e3_load && e2_valid_q.shf),
      .e2_ctl_i (e2_shf_ctl_q),
      .e2_a_i   (e2_shf_a_q),
      .e2_b_i   (e2_shf_b_q),
      .e2_c_i   (e2_shf_c_q),
      .e3_data_o(e3_shf_data)
  );

  // E3 and E4 result registers

  cb_idx_t       e3_alu_rd_q;
  logic    [1:0] e3_alu_lsz_q;
  logic          e3_alu_we_q;
  logic          e3_alu_flags_we_q;
  cb_idx_t       e3_shf_rd_q;
  logic    [1:0] e3_shf_lsz_q;

  always_ff @(posedge clk_i) begin
    if (e3_load) begin
      e3_alu_rd_q       <= e2_alu_rd_q;
      e3_alu_lsz_q      <= e2_alu_ctl_q.lsz;
      e3_alu_we_q       <= e2_alu_ctl_q.we;
      e3_alu_flags_we_q <= e2_alu_ctl_q.flags_we;
      e3_shf_rd_q       <= e2_shf_rd_q;
      e3_shf_lsz_q      <= e2_shf_ctl_q.lsz;
    end
  end

  always_comb begin
    e3_alu_wr       = '0;
    e3_alu_wr.valid = e3_valid_q.alu && e3_alu_we_q;
    e3_alu_wr.base  = e3_alu_rd_q;
    e3_alu_wr.lsz   = e3_alu_lsz_q;
    e3_alu_wr.data  = vec_t'(e3_alu_data);
    e3_shf_wr       = '0;
    e3_shf_wr.valid = e3_valid_q.shf;
    e3_shf_wr.base  = e3_shf_rd_q;
    e3_shf_wr.lsz   = e3_shf_lsz_q;
    e3_shf_wr.data  = vec_t'(e3_shf_data);
  end

  grp_wr_t e4_alu_q;
  grp_wr_t e4_shf_q;
  logic    e4_alu_flags_we_q;
  flags_t  e4_alu_flags_q;

  always_ff @(posedge clk_i) begin
    if (!ctrl_i.freeze) begin
      e4_alu_q          <= e3_alu_wr;
      e4_shf_q          <= e3_shf_wr;
      e4_alu_flags_we_q <= e3_alu_flags_we_q;
      e4_alu_flags_q    <= e3_alu_flags;
    end
  end

  always_comb begin
    e4_alu_wr       = e4_alu_q;
    e4_alu_wr.valid = e4_valid_q.alu && e4_alu_q.valid;
    e4_shf_wr       = e4_shf_q;
    e4_shf_wr.valid = e4_valid_q.shf && e4_shf_q.valid;
  end

  // loads of the E4 line routed to this block
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [2:0] half;
      half = '0;
      e4_ld_wr[p] = '0;
      e4_ld_wr[p].valid = e4_ld_i[p].valid && !e4_valid_q.dead &&
                          (e4_ld_i[p].route inside {OWN_ROUTE, ROUTE_SPLIT, ROUTE_BCAST});
      e4_ld_wr[p].base = e4_ld_i[p].reg_idx;
      e4_ld_wr[p].lsz = 2'(e4_ld_i[p].n);
      e4_ld_wr[p].data = e4_ld_i[p].data;
      if (e4_ld_i[p].route == ROUTE_SPLIT) begin
        // a split gives the low half of the words to X and the high half to Y
        e4_ld_wr[p].lsz = 2'(e4_ld_i[p].n) - 2'd1;
        half = 3'(grp_count(e4_ld_i[p].n) >> 1);
        if (BLOCK_Y) begin
          for (int i = 0; i < VEC_WORDS; i++) begin
            e4_ld_wr[p].data[i] = e4_ld_i[p].data[3'(i)+half];
          end
        end
      end
    end
  end

  // Bypass sources. A line in IS enters E1 as the lines now in E2 and E3 move to
  // E3 and E4, so their writes give the positions of the producers for the selects.
  byp_pos_t [BYP_SRCS-1:0] is_byp_pos;
  vec_t     [BYP_SRCS-1:0] e1_byp_data;

  always_comb begin
    is_byp_pos                      = '0;
    is_byp_pos[BYP_E3_ALU].valid    = e2_valid_q.alu && e2_alu_ctl_q.we;
    is_byp_pos[BYP_E3_ALU].grp.base = e2_alu_rd_q;
    is_byp_pos[BYP_E3_ALU].grp.lsz  = e2_alu_ctl_q.lsz;
    is_byp_pos[BYP_E3_SHF].valid    = e2_valid_q.shf;
    is_byp_pos[BYP_E3_SHF].grp.base = e2_shf_rd_q;
    is_byp_pos[BYP_E3_SHF].grp.lsz  = e2_shf_ctl_q.lsz;
    is_byp_pos[BYP_E4_ALU].valid    = e3_valid_q.alu && e3_alu_we_q;
    is_byp_pos[BYP_E4_ALU].grp.base = e3_alu_rd_q;
    is_byp_pos[BYP_E4_ALU].grp.lsz  = e3_alu_lsz_q;
    is_byp_pos[BYP_E4_SHF].valid    = e3_valid_q.shf;
    is_byp_pos[BYP_E4_SHF].grp.base = e3_shf_rd_q;
    is_byp_pos[BYP_E4_SHF].grp.lsz  = e3_shf_lsz_q;
    for (int p = 0; p < 2; p++) begin
      is_byp_pos[BYP_LD0+p].valid = e3_valid_q.ld[p];
      is_byp_pos[BYP_LD0+p].grp   = e3_ld_grp_q[p];
    end
  end

  // loads are taken as they come from the LSU, so a split needs no shift in E1
  always_comb begin
    e1_byp_data             = '0;
    e1_byp_data[BYP_E3_ALU] = vec_t'(e3_alu_data);
    e1_byp_data[BYP_E3_SHF] = vec_t'(e3_shf_data);
    e1_byp_data[BYP_E4_ALU] = e4_alu_q.data;
    e1_byp_data[BYP_E4_SHF] = e4_shf_q.data;
    for (int p = 0; p < 2; p++) begin
      e1_byp_data[BYP_LD0+p] = e4_ld_i[p].data;
    end
  end

`ifndef SYNTHESIS
  // the same positions from the E3 and E4 writes, for the checks
  byp_pos_t [BYP_SRCS-1:0] e1_byp_pos;
  logic                    e1_byp_check;

  function automatic byp_pos_t wr_pos(logic valid, cb_idx_t base, logic [1:0] lsz);
    byp_pos_t pos;
    pos.valid      = valid;
    pos.grp.base   = base;
    pos.grp.lsz    = lsz;
    pos.grp.offset = '0;
    return pos;
  endfunction

  always_comb begin
    e1_byp_pos[BYP_E3_ALU] = wr_pos(e3_alu_wr.valid, e3_alu_wr.base, e3_alu_wr.lsz);
    e1_byp_pos[BYP_E3_SHF] = wr_pos(e3_shf_wr.valid, e3_shf_wr.base, e3_shf_wr.lsz);
    e1_byp_pos[BYP_E4_ALU] = wr_pos(e4_alu_wr.valid, e4_alu_wr.base, e4_alu_wr.lsz);
    e1_byp_pos[BYP_E4_SHF] = wr_pos(e4_shf_wr.valid, e4_shf_wr.base, e4_shf_wr.lsz);
    for (int p = 0; p < 2; p++) begin
      e1_byp_pos[BYP_LD0+p] = wr_pos(e4_ld_wr[p].valid, e4_ld_wr[p].base, e4_ld_wr[p].lsz);
      if (BLOCK_Y && e4_ld_i[p].route == ROUTE_SPLIT) begin
        e1_byp_pos[BYP_LD0+p].grp.offset = 3'(grp_count(e4_ld_i[p].n) >> 1);
      end
    end
  end

  assign e1_byp_check = e1_valid_q.line && !e1_valid_q.dead && !ctrl_i.kill[0];
`endif

  // A held line selects again in every cycle while its producer is in E3 or E4, because a
  // load register can still be written during a freeze. Its operand register holds the value
  // of the cycle before, which stands once the producer has committed.
  for (genvar i = 0; i < RD_WORDS; i++) begin : gen_bypass
    localparam int unsigned POS = (i >= RD_ST && i < RD_XY) ? (i - RD_ST) % VEC_WORDS :
        (i >= RD_PEER) ? (i - RD_PEER) % QUAD_WORDS : (i >= RD_AG) ? 0 : i % QUAD_WORDS;
    localparam byp_sel_t CAND = byp_cand_table(POS, BLOCK_Y);

    byp_sel_t is_sel;
    byp_sel_t held_sel;
    byp_sel_t e1_sel_q;
    logic     e1_keep_q;
    word_t    e1_opnd_q;

    assign is_sel = byp_select(is_byp_pos, is_idx[i], CAND);

    // a freeze keeps every producer in place; an E2 wait moves E3 to E4 and commits E4
    always_comb begin
      held_sel = e1_sel_q;
      if (!ctrl_i.freeze) begin
        held_sel             = '0;
        held_sel[BYP_E4_ALU] = e1_sel_q[BYP_E3_ALU] & CAND[BYP_E4_ALU];
        held_sel[BYP_E4_SHF] = e1_sel_q[BYP_E3_SHF] & CAND[BYP_E4_SHF];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        e1_sel_q  <= '0;
        e1_keep_q <= 1'b1;
      end else if (advance) begin
        e1_sel_q  <= is_sel;
        e1_keep_q <= is_sel == '0;
      end else begin
        e1_sel_q  <= held_sel;
        e1_keep_q <= held_sel == '0;
      end
    end

    always_ff @(posedge clk_i) begin
      e1_opnd_q <= advance ? is_data[i] : e1_opnd[i];
    end

    // and-or mux on the registered selects
    always_comb begin
      e1_opnd[i] = e1_keep_q ? e1_opnd_q : '0;
      for (int unsigned s = 0; s < BYP_SRCS; s++) begin
        for (int unsigned w = 0; w < VEC_WORDS; w++) begin
          if (CAND[s][w]) e1_opnd[i] |= {XLEN{e1_sel_q[s][w]}} & e1_byp_data[s][w];
        end
      end
    end

    `SMG_ASSERT(SelectOnehot_A, $onehot({e1_keep_q, e1_sel_q}))

`ifndef SYNTHESIS
    // Once an E2 wait has moved an E3 load into E4, the load can match an operand word that
    // no instruction of the line reads, so only the other sources are compared.
    localparam byp_sel_t CHECK_LATE = {
      {((BYP_SRCS - BYP_LD0) * VEC_WORDS) {1'b0}}, {(BYP_LD0 * VEC_WORDS) {1'b1}}
    };

    cb_idx_t  e1_idx_q;
    logic     e1_loads_exact_q;
    byp_sel_t check_mask;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) e1_loads_exact_q <= 1'b0;
      else e1_loads_exact_q <= advance || (e1_loads_exact_q && ctrl_i.freeze);
    end

    always_ff @(posedge clk_i) begin
      if (advance) e1_idx_q <= is_idx[i];
    end

    assign check_mask = e1_loads_exact_q ? '1 : CHECK_LATE;

    `SMG_ASSERT(SelectMatchesStage_A,
                e1_byp_check |-> (e1_sel_q & check_mask) == (byp_select(
                    e1_byp_pos, e1_idx_q, CAND
                ) & check_mask))
`endif
  end

  // MAC and FP unit

  logic                    mac_rf_we;
  cb_idx_t                 mac_rd;
  grp_size_e               mac_sz;
  quad_t                   mac_data;
  logic                    mac_flags_we;
  flags_t                  mac_flags;
  acc_t      [ACC_NUM-1:0] mac_acc;
  logic                    dbg_acc_we;
  acc_t                    dbg_acc_data;

  smg_mac_unit #(
      .FPU_EN(FPU_EN)
  ) u_mac (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctrl_i        (ctrl_i),
      .e1_valid_i    (e1_mac_q.valid && e1_valid_q.line && !e1_valid_q.dead),
      .e1_op_i       (e1_mac_q),
      .e1_ctl_i      (e1_mac_ctl_q),
      .e1_a_i        (e1_opnd[RD_MAC_A+:QUAD_WORDS]),
      .e1_b_i        (e1_opnd[RD_MAC_B+:QUAD_WORDS]),
      .e1_c_i        (e1_opnd[RD_MAC_C+:QUAD_WORDS]),
      .e1_rm_i       (rm_i),
      .e4_rf_we_o    (mac_rf_we),
      .e4_rd_o       (mac_rd),
      .e4_sz_o       (mac_sz),
      .e4_data_o     (mac_data),
      .e4_flags_we_o (mac_flags_we),
      .e4_flags_o    (mac_flags),
      .e4_fflags_o   (e4_fflags_o),
`ifndef SYNTHESIS
      .e4_acc_o      (e4_acc_o),
`endif
      .e4_fma_ops_o  (e4_fma_ops_o),
      .e4_hfma_ops_o (e4_hfma_ops_o),
      .e4_mac_ops_o  (e4_mac_ops_o),
      .acc_o         (mac_acc),
      .dbg_acc_we_i  (dbg_acc_we),
      .dbg_acc_idx_i (dbg_req_i.index[2:0]),
      .dbg_acc_data_i(dbg_acc_data)
  );

  always_comb begin
    e4_mac_wr       = '0;
    e4_mac_wr.valid = mac_rf_we;
    e4_mac_wr.base  = mac_rd;
    e4_mac_wr.lsz   = 2'(mac_sz);
    e4_mac_wr.data  = vec_t'(mac_data);
  end

  // commit

  always_comb begin
    rf_wr           = '0;
    rf_wr[WR_ALU]   = e4_alu_wr;
    rf_wr[WR_SHF]   = e4_shf_wr;
    rf_wr[WR_MAC]   = e4_mac_wr;
    rf_wr[WR_LD0]   = e4_ld_wr[0];
    rf_wr[WR_LD0+1] = e4_ld_wr[1];
    for (int p = 0; p < WR_PORTS; p++) begin
      rf_wr[p].valid = rf_wr[p].valid && ctrl_i.commit;
    end
  end

  flags_t flags_q;

  assign e4_flags_we_o = (e4_valid_q.alu && e4_alu_flags_we_q) || mac_flags_we;
  assign e4_flags_o    = (e4_valid_q.alu && e4_alu_flags_we_q) ? e4_alu_flags_q : mac_flags;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flags_q <= '0;
    else if (ctrl_i.commit && e4_flags_we_o) flags_q <= e4_flags_o;
  end

  always_comb begin
    if (e3_valid_q.alu && e3_alu_flags_we_q) e1_flags_o = e3_alu_flags;
    else if (e4_flags_we_o) e1_flags_o = e4_flags_o;
    else e1_flags_o = flags_q;
  end

`ifndef SYNTHESIS
  localparam rf_file_e OWN_FILE = PAIR ? (BLOCK_Y ? RF_W : RF_Z) : (BLOCK_Y ? RF_Y : RF_X);

  // commit record entries; a line has at most four instructions, so at most
  // four of the five producers are valid and the second load takes a free slot
  function automatic rf_wr_t to_record(grp_wr_t wr);
    rf_wr_t rec;
    rec       = '0;
    rec.valid = wr.valid;
    rec.file  = OWN_FILE;
    rec.index = 8'(wr.base);
    rec.count = 4'(1) << wr.lsz;
    rec.data  = wr.data;
    return rec;
  endfunction

  always_comb begin
    e4_wr_o    = '0;
    e4_wr_o[0] = to_record(e4_alu_wr);
    e4_wr_o[1] = to_record(e4_shf_wr);
    e4_wr_o[2] = to_record(e4_mac_wr);
    e4_wr_o[3] = to_record(e4_ld_wr[0].valid ? e4_ld_wr[0] : e4_ld_wr[1]);
    if (e4_ld_wr[0].valid && e4_ld_wr[1].valid) begin
      if (!e4_mac_wr.valid) e4_wr_o[2] = to_record(e4_ld_wr[1]);
      else if (!e4_shf_wr.valid) e4_wr_o[1] = to_record(e4_ld_wr[1]);
      else e4_wr_o[0] = to_record(e4_ld_wr[1]);
    end
  end
`endif

  // debug access

  logic dbg_rf_sel;
  logic dbg_acc_sel;
  acc_t dbg_acc_old;

  assign dbg_rf_sel = dbg_req_i.valid && dbg_req_i.file == DBG_FILE && dbg_req_i.index < 8'd64;
  assign dbg_acc_sel = dbg_req_i.valid && dbg_req_i.file == DBG_ACC_FILE && dbg_req_i.index < 8'd16;
  assign dbg_rf_we = dbg_rf_sel && dbg_req_i.write;
  assign dbg_acc_we = dbg_acc_sel && dbg_req_i.write;
  assign dbg_acc_old = mac_acc[dbg_req_i.index[2:0]];
  assign dbg_acc_data = dbg_req_i.index[3] ? {dbg_req_i.wdata[7:0], dbg_acc_old[31:0]} :
                                             {dbg_acc_old[39:32], dbg_req_i.wdata};

  always_comb begin
    dbg_rdata_o = '0;
    if (dbg_rf_sel) dbg_rdata_o = dbg_rf_rdata;
    else if (dbg_acc_sel) begin
      dbg_rdata_o = dbg_req_i.index[3] ? word_t'(dbg_acc_old[39:32]) : dbg_acc_old[31:0];
    end
  end

  // checks

`ifndef SYNTHESIS
  logic [4:0] e4_producers;
  assign e4_producers = {
    e4_alu_wr.valid, e4_shf_wr.valid, e4_mac_wr.valid, e4_ld_wr[0].valid, e4_ld_wr[1].valid
  };
`endif

  `SMG_ASSERT(CommitNotFrozen_A, ctrl_i.commit |-> !ctrl_i.freeze)
  `SMG_ASSERT(WriteNeedsLine_A, ctrl_i.commit && (|e4_producers) |-> e4_valid_q.line)
  `SMG_ASSERT(LoadNeedsLine_A, e4_ld_wr[0].valid || e4_ld_wr[1].valid |-> e4_valid_q.line)
  `SMG_ASSERT(MacNeedsLine_A, mac_rf_we || mac_flags_we |-> e4_valid_q.line && !e4_valid_q.dead)
  `SMG_ASSERT(RecordSlots_A, $countones(e4_producers) <= 4)
  `SMG_ASSERT(FlagsOneWriter_A, !(e4_valid_q.alu && e4_alu_flags_we_q && mac_flags_we))
  `SMG_ASSERT(SplitSize_A,
              e4_ld_wr[0].valid && e4_ld_i[0].route == ROUTE_SPLIT |-> e4_ld_i[0].n != SZ_SINGLE)
  `SMG_ASSERT(FlagsKnown_A, ctrl_i.commit && e4_flags_we_o |-> !$isunknown(e4_flags_o))
  `SMG_ASSERT_STATIC(BlockInBuild_S, (BLOCKS == 2 || BLOCKS == 4) && BLOCK < BLOCKS)
  `SMG_ASSERT_STATIC(BlockY_S, BLOCK % 2 == 32'(BLOCK_Y))
  `SMG_ASSERT(PeerOnlyMovp_A, e1_peer_sel |-> e1_alu_ctl.arrange == ARR_NONE)
  for (genvar p = 0; p < 2; p++) begin : gen_load_check
    `SMG_ASSERT(LoadTracked_A, e4_valid_q.line |-> e4_valid_q.ld[p] == e4_ld_wr[p].valid)
  end

endmodule
