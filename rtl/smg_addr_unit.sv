`include "smg_assert.svh"

module smg_addr_unit
  import smg_pkg::*;
  import smg_exec_pkg::*;
#(
    parameter bit          UNIT_K = 1'b0,
    parameter int unsigned BLOCKS = 2
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // is_stall and the fields of the decoded line for other units are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  pipe_ctrl_t                ctrl_i,
    input  logic                      is_issue_i,
    input  dec_line_t                 is_line_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t                     e1_x_i,
    input  word_t                     e1_y_i,
    input  word_t                     e1_xfer_i,
    output word_t                     e1_xfer_o,
    // MOVJ or MOVK operand of each compute block
    output word_t        [BLOCKS-1:0] e1_cb_o,
    output word_t                     e1_seq_o,
    output flags_t                    e1_flags_o,
`ifndef SYNTHESIS
    output logic                      e1_addr_valid_o,
`endif
    output word_t                     e1_addr_o,
    output word_t                     e1_addr_up_o,
    output vec_t                      e1_st_o,
    input  word_t                     e1_link_i,
    input  ld_data_t     [       1:0] e4_ld_i,
    // loads of the next cycle come without their data
    /* verilator lint_off UNUSEDSIGNAL */
    input  ld_data_t     [       1:0] e4_ld_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      e4_mfs_valid_i,
    input  word_t                     e4_mfs_data_i,
    output logic                      e4_flags_we_o,
    output flags_t                    e4_flags_o,
`ifndef SYNTHESIS
    output rf_wr_t       [       4:0] e4_wr_o,
`endif
    input  dbg_reg_req_t              dbg_req_i,
    output word_t                     dbg_rdata_o
);

  localparam int unsigned OWN = UNIT_K ? 1 : 0;
  localparam int unsigned OTHER = UNIT_K ? 0 : 1;
  localparam route_e OWN_ROUTE = UNIT_K ? ROUTE_K : ROUTE_J;
  localparam logic [2:0] DBG_FILE = UNIT_K ? DREG_K : DREG_J;
  // K's base and length registers answer at debug indices 16 to 31 of file BL
  localparam logic [3:0] DBG_BL_GROUP = UNIT_K ? 4'd1 : 4'd0;

  // operand words read in IS and carried through E1
  localparam int unsigned RD_RS1 = 0;
  localparam int unsigned RD_RS2 = 1;
  localparam int unsigned RD_BL = 2;
  localparam int unsigned RD_PTR = 3;
  localparam int unsigned RD_MOD = 4;
  localparam int unsigned RD_BASE = 5;
  localparam int unsigned RD_LEN = 6;
  localparam int unsigned RD_XFER = 7;
  localparam int unsigned RD_CB = 8;
  localparam int unsigned RD_SEQ = 10;
  localparam int unsigned RD_ST = 11;
  localparam int unsigned RD_CB_PAIR1 = 19;
  localparam int unsigned RD_WORDS = (BLOCKS == 4) ? 21 : 19;
  // operands with the forward decided a cycle ahead
  localparam int unsigned FAST_FIRST = RD_RS1;
  localparam int unsigned FAST_LAST = RD_LEN;

  localparam int unsigned WR_AGU = 0;
  localparam int unsigned WR_PTR = 1;
  localparam int unsigned WR_LINK = 2;
  localparam int unsigned WR_MFS = 3;
  localparam int unsigned WR_LD0 = 4;
  localparam int unsigned WR_PORTS = 6;

  typedef struct packed {
    logic line;
    logic dead;
    logic agu;
    logic mem;
    logic link;
    logic mfs;
  } stage_valid_t;

  function automatic cb_idx_t r_idx(ag_idx_t idx);
    return {1'b0, idx};
  endfunction

  function automatic cb_idx_t b_idx(logic [2:0] idx);
    return AG_B_BASE | cb_idx_t'(idx);
  endfunction

  function automatic cb_idx_t l_idx(logic [2:0] idx);
    return AG_L_BASE | cb_idx_t'(idx);
  endfunction

  logic advance;
  assign advance = !ctrl_i.freeze && !ctrl_i.e2_wait;

  // register read in IS

  /* verilator lint_off UNUSEDSIGNAL */
  agu_dec_t                is_agu;
  mem_dec_t                is_mem;
  seq_dec_t                is_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    is_dead;
  cb_idx_t  [RD_WORDS-1:0] is_idx;
  word_t    [RD_WORDS-1:0] is_data;

  assign is_agu  = is_line_i.agu[OWN];
  assign is_mem  = is_line_i.mem[OWN];
  assign is_seq  = is_line_i.seq;
  assign is_dead = is_line_i.illegal || is_line_i.fetch_err;

  always_comb begin
    is_idx[RD_RS1]  = r_idx(is_agu.rs1);
    is_idx[RD_RS2]  = r_idx(is_agu.rs2);
    is_idx[RD_BL]   = (is_agu.op == AGU_RDL) ? l_idx(is_agu.rs1[2:0]) : b_idx(is_agu.rs1[2:0]);
    is_idx[RD_PTR]  = r_idx(is_mem.ptr);
    is_idx[RD_MOD]  = r_idx(is_mem.mreg);
    is_idx[RD_BASE] = b_idx(is_mem.ptr[2:0]);
    is_idx[RD_LEN]  = l_idx(is_mem.ptr[2:0]);
    is_idx[RD_XFER] = r_idx(is_line_i.agu[OTHER].rs1);
    for (int b = 0; b < 2; b++) begin
      is_idx[RD_CB+b] = r_idx(is_line_i.alu[b].rs1[4:0]);
    end
    for (int i = RD_CB_PAIR1; i < RD_WORDS; i++) begin
      is_idx[i] = r_idx(is_line_i.pair1.alu[i-RD_CB_PAIR1].rs1[4:0]);
    end
    is_idx[RD_SEQ] = r_idx((is_seq.op == SEQ_RET) ? LINK_REG : is_seq.rreg);
    for (int i = 0; i < VEC_WORDS; i++) begin
      is_idx[RD_ST+i] = r_idx(is_mem.reg_idx[4:0] + ag_idx_t'(i));
    end
  end

  grp_wr_t [WR_PORTS-1:0] rf_wr;
  logic                   dbg_rf_we;
  cb_idx_t                dbg_rf_idx;
  word_t                  dbg_rf_rdata;

  smg_exec_regfile #(
      .REGS    (AG_FILE_REGS),
      .RD_WORDS(RD_WORDS),
      .WR_PORTS(WR_PORTS)
  ) u_regfile (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_idx_i   (is_idx),
      .rd_data_o  (is_data),
      .wr_i       (rf_wr),
      .dbg_we_i   (dbg_rf_we),
      .dbg_idx_i  (dbg_rf_idx),
      .dbg_wdata_i(dbg_req_i.wdata),
      .dbg_rdata_o(dbg_rf_rdata)
  );

  // E1 registers and bypass

  stage_valid_t                is_valid;
  stage_valid_t                e1_valid_q;
  stage_valid_t                e2_valid_q;
  stage_valid_t                e3_valid_q;
  stage_valid_t                e4_valid_q;
  agu_op_e                     e1_op_q;
  ag_idx_t                     e1_rd_q;
  logic                        e1_imm_sel_q;
  word_t                       e1_imm_q;
  addr_mode_e                  e1_mode_q;
  word_t                       e1_offset_q;
  ag_idx_t                     e1_mfs_rd_q;
  cb_idx_t      [RD_WORDS-1:0] e1_idx_q;
  word_t        [RD_WORDS-1:0] e1_opnd_q;
  word_t        [RD_WORDS-1:0] e1_opnd;

  always_comb begin
    logic live;
    live          = is_issue_i && is_line_i.valid && !is_dead;
    is_valid      = '0;
    is_valid.line = is_issue_i && is_line_i.valid;
    is_valid.dead = is_valid.line && is_dead;
    is_valid.agu  = live && is_agu.valid;
    is_valid.mem  = live && is_mem.valid;
    is_valid.link = live && !UNIT_K && is_seq.valid && (is_seq.op inside {SEQ_CALL, SEQ_CALLR});
    is_valid.mfs  = live && !UNIT_K && is_seq.valid && is_seq.op == SEQ_MFS;
  end

  stage_valid_t e1_valid_d, e2_valid_d, e3_valid_d, e4_valid_d;

  always_comb begin
    e1_valid_d = e1_valid_q;
    if (advance) e1_valid_d = is_valid;
    else if (ctrl_i.kill[0]) e1_valid_d = '0;

    e2_valid_d = e2_valid_q;
    if (advance) e2_valid_d = ctrl_i.kill[0] ? '0 : e1_valid_q;
    else if (ctrl_i.kill[1]) e2_valid_d = '0;

    e3_valid_d = e3_valid_q;
    if (!ctrl_i.freeze) e3_valid_d = (advance && !ctrl_i.kill[1]) ? e2_valid_q : '0;
    else if (ctrl_i.kill[2]) e3_valid_d = '0;

    e4_valid_d = e4_valid_q;
    if (!ctrl_i.freeze) e4_valid_d = ctrl_i.kill[2] ? '0 : e3_valid_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= '0;
      e2_valid_q <= '0;
      e3_valid_q <= '0;
      e4_valid_q <= '0;
    end else begin
      e1_valid_q <= e1_valid_d;
      e2_valid_q <= e2_valid_d;
      e3_valid_q <= e3_valid_d;
      e4_valid_q <= e4_valid_d;
    end
  end

  // a held line keeps the values it took from the bypass in its first E1 cycle
  always_ff @(posedge clk_i) begin
    if (advance) begin
      e1_op_q      <= is_agu.op;
      e1_rd_q      <= is_agu.rd;
      e1_imm_sel_q <= is_agu.imm_sel;
      e1_imm_q     <= is_agu.imm;
      e1_mode_q    <= is_mem.mode;
      e1_offset_q  <= is_mem.offset;
      e1_mfs_rd_q  <= is_seq.rreg;
      e1_idx_q     <= is_idx;
      e1_opnd_q    <= is_data;
    end else begin
      e1_opnd_q <= e1_opnd;
    end
  end

  flags_t flags_q;
  ag_wr_t e1_agu;
  ag_wr_t e1_ptr;
  ag_wr_t e1_link;
  logic e1_flags_we;
  flags_t e1_flags;
  word_t [FAST_LAST:FAST_FIRST] fast_opnd;

  // bypass sources: E2, E3 and E4 results, then loads in E4
  ag_wr_t e2_agu_q, e3_agu_q, e4_agu_q;
  ag_wr_t e2_ptr_q, e3_ptr_q, e4_ptr_q;
  ag_wr_t e2_link_q, e3_link_q, e4_link_q;
  ag_idx_t e2_mfs_rd_q, e3_mfs_rd_q, e4_mfs_rd_q;
  logic e2_flags_we_q, e3_flags_we_q, e4_flags_we_q;
  flags_t e2_flags_q, e3_flags_q, e4_flags_q;
  grp_wr_t [1:0] e4_ld_wr;
  grp_wr_t [2:0][4:0] bypass_src;

  function automatic grp_wr_t as_grp(ag_wr_t wr, logic live);
    grp_wr_t grp;
    grp         = '0;
    grp.valid   = live && wr.valid;
    grp.base    = wr.idx;
    grp.lsz     = 2'd0;
    grp.data[0] = wr.data;
    return grp;
  endfunction

  always_comb begin
    bypass_src       = '0;
    bypass_src[0][0] = as_grp(e2_agu_q, e2_valid_q.agu);
    bypass_src[0][1] = as_grp(e2_ptr_q, e2_valid_q.mem);
    bypass_src[0][2] = as_grp(e2_link_q, e2_valid_q.link);
    bypass_src[1][0] = as_grp(e3_agu_q, e3_valid_q.agu);
    bypass_src[1][1] = as_grp(e3_ptr_q, e3_valid_q.mem);
    bypass_src[1][2] = as_grp(e3_link_q, e3_valid_q.link);
    bypass_src[2][0] = as_grp(e4_agu_q, e4_valid_q.agu);
    bypass_src[2][1] = as_grp(e4_ptr_q, e4_valid_q.mem);
    bypass_src[2][2] = as_grp(e4_link_q, e4_valid_q.link);
    bypass_src[2][3] = e4_ld_wr[0];
    bypass_src[2][4] = e4_ld_wr[1];
  end

`ifndef SYNTHESIS
  word_t [FAST_LAST:FAST_FIRST] fast_ref;
`endif

  // The operands of the integer ops and of the address have a forward of their own below. In
  // simulation the shared one still runs beside it for them, as the reference of a check.
  for (genvar i = 0; i < RD_WORDS; i++) begin : gen_bypass
    if (i <= FAST_LAST) begin : g_fast
      assign e1_opnd[i] = fast_opnd[i];

`ifndef SYNTHESIS
      smg_bypass #(
          .STAGES(3),
          .SLOTS (5)
      ) u_bypass (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .idx_i  (e1_idx_q[i]),
          .value_i(e1_opnd_q[i]),
          .src_i  (bypass_src),
          .value_o(fast_ref[i])
      );
`endif
    end else begin : g_other
      smg_bypass #(
          .STAGES(3),
          .SLOTS (5)
      ) u_bypass (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .idx_i  (e1_idx_q[i]),
          .value_i(e1_opnd_q[i]),
          .src_i  (bypass_src),
          .value_o(e1_opnd[i])
      );
    end
  end

  // Forward of the source, pointer, modifier, base and length operands. Which result each
  // takes is decided a cycle ahead, from the register numbers and valid bits that E1 to E4
  // will hold, and registered, so that only the data select stands in front of the adders.
  // The load-store unit tells which loads E4 will hold.
  localparam int unsigned FAST_OPNDS = FAST_LAST - FAST_FIRST + 1;
  localparam int unsigned AG_SLOTS = 3;

  ag_wr_t [2:0][AG_SLOTS-1:0] stage_wr;
  logic [2:0][AG_SLOTS-1:0] live_d;
  cb_idx_t [AG_SLOTS-1:0] e1_slot_idx;
  logic [2:0][AG_SLOTS-1:0][FAST_OPNDS-1:0] match_d, match_q, take_d, take_q;
  logic [FAST_OPNDS-1:0] younger_d;

  always_comb begin
    stage_wr[0] = {e2_link_q, e2_ptr_q, e2_agu_q};
    stage_wr[1] = {e3_link_q, e3_ptr_q, e3_agu_q};
    stage_wr[2] = {e4_link_q, e4_ptr_q, e4_agu_q};
    e1_slot_idx = {e1_link.idx, e1_ptr.idx, e1_agu.idx};
  end

  // results that can be forwarded next cycle
  always_comb begin
    ag_wr_t [2:0][AG_SLOTS-1:0] next_wr;
    next_wr[0] = advance ? {e1_link, e1_ptr, e1_agu} : stage_wr[0];
    next_wr[1] = ctrl_i.freeze ? stage_wr[1] : stage_wr[0];
    next_wr[2] = ctrl_i.freeze ? stage_wr[2] : stage_wr[1];
    live_d[0] = {
      e2_valid_d.link && next_wr[0][2].valid,
      e2_valid_d.mem && next_wr[0][1].valid,
      e2_valid_d.agu && next_wr[0][0].valid
    };
    live_d[1] = {
      e3_valid_d.link && next_wr[1][2].valid,
      e3_valid_d.mem && next_wr[1][1].valid,
      e3_valid_d.agu && next_wr[1][0].valid
    };
    live_d[2] = {
      e4_valid_d.link && next_wr[2][2].valid,
      e4_valid_d.mem && next_wr[2][1].valid,
      e4_valid_d.agu && next_wr[2][0].valid
    };
  end

  // next cycle's operand against next cycle's results; a held line moves only E2 on
  always_comb begin
    match_d = match_q;
    if (advance) begin
      for (int o = 0; o < FAST_OPNDS; o++) begin
        for (int k = 0; k < AG_SLOTS; k++) begin
          match_d[0][k][o] = is_idx[FAST_FIRST+o] == e1_slot_idx[k];
          match_d[1][k][o] = is_idx[FAST_FIRST+o] == stage_wr[0][k].idx;
          match_d[2][k][o] = is_idx[FAST_FIRST+o] == stage_wr[1][k].idx;
        end
      end
    end else if (!ctrl_i.freeze) begin
      match_d[1] = match_q[0];
      match_d[2] = match_q[1];
    end
  end

  // youngest stage first
  always_comb begin
    for (int o = 0; o < FAST_OPNDS; o++) begin
      logic [2:0] stage_any;
      for (int s = 0; s < 3; s++) begin
        stage_any[s] = 1'b0;
        for (int k = 0; k < AG_SLOTS; k++) begin
          stage_any[s] = stage_any[s] || (match_d[s][k][o] && live_d[s][k]);
        end
      end
      for (int k = 0; k < AG_SLOTS; k++) begin
        take_d[0][k][o] = match_d[0][k][o] && live_d[0][k];
        take_d[1][k][o] = match_d[1][k][o] && live_d[1][k] && !stage_any[0];
        take_d[2][k][o] = match_d[2][k][o] && live_d[2][k] && !stage_any[0] && !stage_any[1];
      end
      younger_d[o] = stage_any[0] || stage_any[1];
    end
  end

  // loads in E4, below every address-unit result, and the word of each group
  logic [1:0][FAST_OPNDS-1:0] load_take_d, load_take_q;
  logic [1:0][FAST_OPNDS-1:0][2:0] load_word_d, load_word_q;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      logic valid;
      cb_idx_t base;
      logic [1:0] lsz;
      valid = e4_ld_next_i[l].valid && !e4_valid_d.dead && e4_ld_next_i[l].route == OWN_ROUTE;
      base  = r_idx(e4_ld_next_i[l].reg_idx[4:0]);
      lsz   = 2'(e4_ld_next_i[l].n);
      for (int o = 0; o < FAST_OPNDS; o++) begin
        cb_idx_t idx;
        idx = advance ? is_idx[FAST_FIRST+o] : e1_idx_q[FAST_FIRST+o];
        load_take_d[l][o] = grp_hit(valid, base, lsz, idx) && !younger_d[o];
        load_word_d[l][o] = idx[2:0] & ((3'(1) << lsz) - 3'(1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q     <= '0;
      take_q      <= '0;
      load_take_q <= '0;
      load_word_q <= '0;
    end else begin
      match_q     <= match_d;
      take_q      <= take_d;
      load_take_q <= load_take_d;
      load_word_q <= load_word_d;
    end
  end

  for (genvar o = 0; o < FAST_OPNDS; o++) begin : g_fast_opnd
    logic  taken;
    word_t taken_word;
    logic  load_hit;
    word_t load_word;

    always_comb begin
      taken = 1'b0;
      taken_word = '0;
      for (int s = 0; s < 3; s++) begin
        for (int k = 0; k < AG_SLOTS; k++) begin
          taken = taken || take_q[s][k][o];
          if (take_q[s][k][o]) taken_word |= stage_wr[s][k].data;
        end
      end

      load_hit  = 1'b0;
      load_word = '0;
      for (int l = 0; l < 2; l++) begin
        if (load_take_q[l][o]) begin
          load_hit = 1'b1;
          load_word |= e4_ld_i[l].data[load_word_q[l][o]];
        end
      end

      if (taken) fast_opnd[FAST_FIRST+o] = taken_word;
      else if (load_hit) fast_opnd[FAST_FIRST+o] = load_word;
      else fast_opnd[FAST_FIRST+o] = e1_opnd_q[FAST_FIRST+o];
    end

    `SMG_ASSERT(FastForward_A,
                e1_valid_q.line |-> fast_opnd[FAST_FIRST+o] === fast_ref[FAST_FIRST+o])
    `SMG_ASSERT(LoadTakeOne_A, $onehot0({load_take_q[1][o], load_take_q[0][o]}))
    `SMG_ASSERT(OneTaken_A, $onehot0({take_q[2][2][o], take_q[2][1][o], take_q[2][0][o], load_hit}))
  end

  // exports
  assign e1_xfer_o = e1_opnd[RD_XFER];
  assign e1_cb_o[1:0] = e1_opnd[RD_CB+:2];
  if (BLOCKS == 4) begin : g_cb_pair1
    assign e1_cb_o[3:2] = e1_opnd[RD_CB_PAIR1+:2];
  end
  assign e1_seq_o = e1_opnd[RD_SEQ];
  assign e1_st_o  = vec_t'(e1_opnd[RD_ST+:VEC_WORDS]);

  always_comb begin
    if (e2_valid_q.agu && e2_flags_we_q) e1_flags_o = e2_flags_q;
    else if (e3_valid_q.agu && e3_flags_we_q) e1_flags_o = e3_flags_q;
    else if (e4_valid_q.agu && e4_flags_we_q) e1_flags_o = e4_flags_q;
    else e1_flags_o = flags_q;
  end

  // address generation and pointer update in E1

  logic  ptr_update;
  word_t ptr_next;

  smg_addr_calc u_addr_calc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (e1_valid_q.mem),
      .mode_i      (e1_mode_q),
      .imm_offset_i(e1_offset_q),
      .pointer_i   (e1_opnd[RD_PTR]),
      .modifier_i  (e1_opnd[RD_MOD]),
      .base_i      (e1_opnd[RD_BASE]),
      .length_i    (e1_opnd[RD_LEN]),
      .addr_o      (e1_addr_o),
      .addr_up_o   (e1_addr_up_o),
      .ptr_update_o(ptr_update),
      .ptr_next_o  (ptr_next)
  );

`ifndef SYNTHESIS
  assign e1_addr_valid_o = e1_valid_q.mem;
`endif

  // integer operations in E1

  always_comb begin
    word_t a;
    word_t v;
    logic  lt_signed;
    logic  lt_unsigned;

    a            = e1_opnd[RD_RS1];
    v            = e1_imm_sel_q ? e1_imm_q : e1_opnd[RD_RS2];
    lt_signed    = $signed(a) < $signed(v);
    lt_unsigned  = a < v;

    e1_agu       = '0;
    e1_agu.valid = 1'b1;
    e1_agu.idx   = r_idx(e1_rd_q);
    e1_flags_we  = 1'b0;
    e1_flags     = '0;
    e1_flags.eq  = a == v;
    e1_flags.lt  = (e1_op_q == AGU_CMPU) ? lt_unsigned : lt_signed;
    e1_flags.le  = e1_flags.lt || e1_flags.eq;

    unique case (e1_op_q)
      AGU_ADD: e1_agu.data = a + v;
      AGU_SUB: e1_agu.data = a - v;
      AGU_AND: e1_agu.data = a & v;
      AGU_OR: e1_agu.data = a | v;
      AGU_XOR: e1_agu.data = a ^ v;
      AGU_SHL: e1_agu.data = a << v[4:0];
      AGU_SHR: e1_agu.data = a >> v[4:0];
      AGU_SAR: e1_agu.data = word_t'($signed(a) >>> v[4:0]);
      AGU_MIN: e1_agu.data = lt_signed ? a : v;
      AGU_MAX: e1_agu.data = lt_signed ? v : a;
      AGU_CMP, AGU_CMPU: begin
        e1_agu.valid = 1'b0;
        e1_flags_we  = 1'b1;
      end
      AGU_MOV: e1_agu.data = v;
      AGU_MOVB: begin
        e1_agu.idx  = b_idx(e1_rd_q[2:0]);
        e1_agu.data = v;
      end
      AGU_MOVL: begin
        e1_agu.idx  = l_idx(e1_rd_q[2:0]);
        e1_agu.data = v;
      end
      AGU_RDB, AGU_RDL: e1_agu.data = e1_opnd[RD_BL];
      AGU_MOVX: e1_agu.data = e1_x_i;
      AGU_MOVY: e1_agu.data = e1_y_i;
      AGU_XFER: e1_agu.data = e1_xfer_i;
      default: e1_agu.valid = 1'b0;
    endcase

    e1_ptr = '0;
    e1_ptr.valid = ptr_update;
    e1_ptr.idx = e1_idx_q[RD_PTR];
    e1_ptr.data = ptr_next;

    e1_link = '0;
    e1_link.valid = 1'b1;
    e1_link.idx = r_idx(LINK_REG);
    e1_link.data = e1_link_i;
  end

  // E2 to E4 result registers

  always_ff @(posedge clk_i) begin
    if (advance) begin
      e2_agu_q      <= e1_agu;
      e2_ptr_q      <= e1_ptr;
      e2_link_q     <= e1_link;
      e2_mfs_rd_q   <= e1_mfs_rd_q;
      e2_flags_we_q <= e1_flags_we;
      e2_flags_q    <= e1_flags;
    end
    if (!ctrl_i.freeze) begin
      e3_agu_q      <= e2_agu_q;
      e3_ptr_q      <= e2_ptr_q;
      e3_link_q     <= e2_link_q;
      e3_mfs_rd_q   <= e2_mfs_rd_q;
      e3_flags_we_q <= e2_flags_we_q;
      e3_flags_q    <= e2_flags_q;
      e4_agu_q      <= e3_agu_q;
      e4_ptr_q      <= e3_ptr_q;
      e4_link_q     <= e3_link_q;
      e4_mfs_rd_q   <= e3_mfs_rd_q;
      e4_flags_we_q <= e3_flags_we_q;
      e4_flags_q    <= e3_flags_q;
    end
  end

  // loads of the E4 line routed to this unit
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      e4_ld_wr[p]       = '0;
      e4_ld_wr[p].valid = e4_ld_i[p].valid && !e4_valid_q.dead && e4_ld_i[p].route == OWN_ROUTE;
      e4_ld_wr[p].base  = r_idx(e4_ld_i[p].reg_idx[4:0]);
      e4_ld_wr[p].lsz   = 2'(e4_ld_i[p].n);
      e4_ld_wr[p].data  = e4_ld_i[p].data;
    end
  end

  // commit

  ag_wr_t e4_mfs;

  always_comb begin
    e4_mfs       = '0;
    e4_mfs.valid = 1'b1;
    e4_mfs.idx   = r_idx(e4_mfs_rd_q);
    e4_mfs.data  = e4_mfs_data_i;
  end

  always_comb begin
    rf_wr           = '0;
    rf_wr[WR_AGU]   = as_grp(e4_agu_q, e4_valid_q.agu);
    rf_wr[WR_PTR]   = as_grp(e4_ptr_q, e4_valid_q.mem);
    rf_wr[WR_LINK]  = as_grp(e4_link_q, e4_valid_q.link);
    rf_wr[WR_MFS]   = as_grp(e4_mfs, e4_valid_q.mfs && e4_mfs_valid_i);
    rf_wr[WR_LD0]   = e4_ld_wr[0];
    rf_wr[WR_LD0+1] = e4_ld_wr[1];
    for (int p = 0; p < WR_PORTS; p++) begin
      rf_wr[p].valid = rf_wr[p].valid && ctrl_i.commit;
    end
  end

  assign e4_flags_we_o = e4_valid_q.agu && e4_flags_we_q;
  assign e4_flags_o    = e4_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flags_q <= '0;
    else if (ctrl_i.commit && e4_flags_we_o) flags_q <= e4_flags_o;
  end

`ifndef SYNTHESIS
  localparam rf_file_e OWN_FILE = UNIT_K ? RF_K : RF_J;

  // commit record entries
  function automatic rf_wr_t to_record(grp_wr_t wr);
    rf_wr_t rec;
    rec       = '0;
    rec.valid = wr.valid;
    rec.count = 4'(1) << wr.lsz;
    rec.data  = wr.data;
    if (wr.base >= AG_L_BASE) begin
      rec.file  = RF_JL;
      rec.kbank = UNIT_K;
      rec.index = 8'(wr.base - AG_L_BASE);
    end else if (wr.base >= AG_B_BASE) begin
      rec.file  = RF_JB;
      rec.kbank = UNIT_K;
      rec.index = 8'(wr.base - AG_B_BASE);
    end else begin
      rec.file  = OWN_FILE;
      rec.index = 8'(wr.base);
    end
    return rec;
  endfunction

  always_comb begin
    e4_wr_o[0] = to_record(as_grp(e4_agu_q, e4_valid_q.agu));
    e4_wr_o[1] = to_record(as_grp(e4_ptr_q, e4_valid_q.mem));
    e4_wr_o[2] = to_record(e4_ld_wr[0]);
    e4_wr_o[3] = to_record(e4_ld_wr[1]);
    e4_wr_o[4] = to_record(
        e4_valid_q.mfs ? as_grp(e4_mfs, e4_mfs_valid_i) : as_grp(e4_link_q, e4_valid_q.link));
  end
`endif

  // debug access

  logic dbg_r_sel;
  logic dbg_bl_sel;

  assign dbg_r_sel = dbg_req_i.valid && dbg_req_i.file == DBG_FILE && dbg_req_i.index < 8'd32;
  assign dbg_bl_sel = dbg_req_i.valid && dbg_req_i.file == DREG_BL &&
                      dbg_req_i.index[7:4] == DBG_BL_GROUP;
  assign dbg_rf_we = (dbg_r_sel || dbg_bl_sel) && dbg_req_i.write;
  assign dbg_rf_idx = dbg_bl_sel ? (dbg_req_i.index[3] ? l_idx(
      dbg_req_i.index[2:0]
  ) : b_idx(
      dbg_req_i.index[2:0]
  )) : r_idx(
      dbg_req_i.index[4:0]
  );
  assign dbg_rdata_o = (dbg_r_sel || dbg_bl_sel) ? dbg_rf_rdata : '0;

  // checks

`ifndef SYNTHESIS
  logic [5:0] e4_writes;
  always_comb begin
    for (int p = 0; p < WR_PORTS; p++) e4_writes[p] = rf_wr[p].valid;
  end
`endif

  `SMG_ASSERT(CommitNotFrozen_A, ctrl_i.commit |-> !ctrl_i.freeze)
  `SMG_ASSERT(WriteNeedsLine_A, (|e4_writes) |-> e4_valid_q.line && !e4_valid_q.dead)
  `SMG_ASSERT(LoadNeedsLine_A, e4_ld_wr[0].valid || e4_ld_wr[1].valid |-> e4_valid_q.line)
  `SMG_ASSERT(MfsNeedsOp_A, e4_mfs_valid_i |-> e4_valid_q.mfs)
  if (UNIT_K) begin : gen_k_check
    `SMG_ASSERT(NoMfsInK_A, !e4_mfs_valid_i)
  end
  `SMG_ASSERT(
      CircPointer_A,
      e1_valid_q.mem && e1_mode_q inside {AM_CIRC_IMM, AM_CIRC_REG} |-> e1_idx_q[RD_PTR] < 6'd8)
  `SMG_ASSERT(FlagsKnown_A, ctrl_i.commit && e4_flags_we_o |-> !$isunknown(e4_flags_o))
  for (genvar l = 0; l < 2; l++) begin : g_load_next_check
    `SMG_ASSERT(LoadNext_A,
                1'b1 |=> e4_ld_i[l].valid == $past(
                    e4_ld_next_i[l].valid
                ) && (!e4_ld_i[l].valid || e4_ld_i[l].reg_idx == $past(
                    e4_ld_next_i[l].reg_idx
                ) && e4_ld_i[l].route == $past(
                    e4_ld_next_i[l].route
                ) && e4_ld_i[l].n == $past(
                    e4_ld_next_i[l].n
                )))
  end
  `SMG_ASSERT(LoadTargetInFile_A, e4_ld_wr[0].valid |-> !e4_ld_i[0].reg_idx[5])

endmodule
