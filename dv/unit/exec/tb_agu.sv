module tb_agu;
  import smg_pkg::*;

  localparam int unsigned LINES = 3000;
  // lines whose loads reach the load register only at the end of a freeze, as a refill does
  localparam int unsigned LATE_FIRST = LINES + 600;
  localparam int unsigned LATE_DIRECTED = 16;
  localparam int unsigned LATE_LINES = 1500;
  localparam int unsigned MAX_LINES = LATE_FIRST + LATE_DIRECTED + LATE_LINES;
  localparam int unsigned FLAG_BIT = 48;
  localparam int unsigned B_BASE = 32;
  localparam int unsigned L_BASE = 40;

  typedef logic [FLAG_BIT:0] reg_mask_t;

  logic                    clk;
  logic                    rst_n;

  pipe_ctrl_t              ctrl;
  logic                    is_issue;
  dec_line_t               is_line;
  word_t                   e1_x;
  word_t                   e1_y;
  word_t                   e1_link;
  ld_data_t     [1:0]      e4_ld;
  ld_data_t     [1:0]      e4_ld_next;
  logic                    e4_mfs_valid;
  word_t                   e4_mfs_data;
  dbg_reg_req_t            dbg_req;

  word_t        [1:0]      e1_xfer;
  word_t        [1:0][1:0] e1_cb;
  word_t        [1:0]      e1_seq;
  flags_t       [1:0]      e1_flags;
  logic         [1:0]      e1_addr_valid;
  word_t        [1:0]      e1_addr;
  word_t        [1:0]      e1_addr_up;
  vec_t         [1:0]      e1_st;
  rf_wr_t       [1:0][4:0] e4_wr;
  logic         [1:0]      e4_flags_we;
  flags_t       [1:0]      e4_flags;
  word_t        [1:0]      dbg_rdata;

  for (genvar u = 0; u < 2; u++) begin : gen_unit
    smg_addr_unit #(
        .UNIT_K(u[0])
    ) u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .ctrl_i         (ctrl),
        .is_issue_i     (is_issue),
        .is_line_i      (is_line),
        .e1_x_i         (e1_x),
        .e1_y_i         (e1_y),
        .e1_xfer_i      (e1_xfer[1-u]),
        .e1_xfer_o      (e1_xfer[u]),
        .e1_cb_o        (e1_cb[u]),
        .e1_seq_o       (e1_seq[u]),
        .e1_flags_o     (e1_flags[u]),
        .e1_addr_valid_o(e1_addr_valid[u]),
        .e1_addr_o      (e1_addr[u]),
        .e1_addr_up_o   (e1_addr_up[u]),
        .e1_st_o        (e1_st[u]),
        .e1_link_i      (e1_link),
        .e4_ld_i        (e4_ld),
        .e4_ld_next_i   (e4_ld_next),
        .e4_mfs_valid_i (u == 0 ? e4_mfs_valid : 1'b0),
        .e4_mfs_data_i  (e4_mfs_data),
        .e4_wr_o        (e4_wr[u]),
        .e4_flags_we_o  (e4_flags_we[u]),
        .e4_flags_o     (e4_flags[u]),
        .dbg_req_i      (dbg_req),
        .dbg_rdata_o    (dbg_rdata[u])
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // program, model and expected results

  dec_line_t   prog        [MAX_LINES];
  word_t       prog_x      [MAX_LINES];
  word_t       prog_y      [MAX_LINES];
  word_t       prog_link   [MAX_LINES];
  word_t       prog_mfs    [MAX_LINES];
  vec_t        prog_ld     [MAX_LINES] [ 2];
  logic        prog_flag_rd[MAX_LINES];
  reg_mask_t   rd_mask     [MAX_LINES] [ 2];
  reg_mask_t   wr_agu      [MAX_LINES] [ 2];
  reg_mask_t   wr_ld       [MAX_LINES] [ 2];
  reg_mask_t   wr_long     [MAX_LINES] [ 2];
  rf_wr_t      exp_wr      [MAX_LINES] [ 2] [6];
  int          exp_nwr     [MAX_LINES] [ 2];
  logic        exp_fl_we   [MAX_LINES] [ 2];
  flags_t      exp_fl      [MAX_LINES] [ 2];
  flags_t      exp_fl_pre  [MAX_LINES] [ 2];
  word_t       exp_addr    [MAX_LINES] [ 2];
  vec_t        exp_st      [MAX_LINES] [ 2];
  int          exp_st_n    [MAX_LINES] [ 2];
  word_t       exp_xfer    [MAX_LINES] [ 2];
  logic        exp_xfer_v  [MAX_LINES] [ 2];
  word_t       exp_cb      [MAX_LINES] [ 2];
  logic        exp_cb_v    [MAX_LINES] [ 2];
  word_t       exp_seq     [MAX_LINES];
  int          exp_seq_u   [MAX_LINES];
  logic        prog_late   [MAX_LINES] [ 2];
  int          prog_refill [MAX_LINES];
  int          prog_wait   [MAX_LINES];
  int unsigned prog_len;

  // R0..R31, B0..B7 at 32, L0..L7 at 40
  word_t       model_rf    [        2] [48];
  flags_t      model_flags [        2];

  function automatic word_t reverse32(word_t v);
    word_t r;
    for (int i = 0; i < 32; i++) r[31-i] = v[i];
    return r;
  endfunction

  // address and updated pointer of one access, from the address-mode table
  task automatic model_access(int u, mem_dec_t m, output word_t addr, output word_t ptr_new,
                              output bit ptr_we);
    word_t p, off, q, base, len;
    p = model_rf[u][m.ptr];
    off  = (m.mode inside {AM_POST_REG, AM_CIRC_REG, AM_BITREV_REG, AM_OFFS_REG}) ?
           model_rf[u][m.mreg] : word_t'(2 * longint'($signed(m.offset)));
    base = model_rf[u][B_BASE+m.ptr[2:0]];
    len = model_rf[u][L_BASE+m.ptr[2:0]];
    q = p + off;
    addr = (m.mode inside {AM_OFFS_IMM, AM_OFFS_REG}) ? q : p;
    ptr_we = m.mode inside {AM_POST_IMM, AM_POST_REG, AM_CIRC_IMM, AM_CIRC_REG, AM_BITREV_REG};
    ptr_new = q;
    if (m.mode inside {AM_CIRC_IMM, AM_CIRC_REG}) begin
      longint unsigned end_addr;
      end_addr = longint'(base + len) & 64'hFFFF_FFFF;
      if (longint'(q) >= end_addr) ptr_new = q - len;
      else if (q < base) ptr_new = q + len;
    end
    if (m.mode == AM_BITREV_REG) ptr_new = reverse32(reverse32(p) + reverse32(off));
  endtask

  function automatic rf_wr_t one_write(int u, int idx, word_t data);
    rf_wr_t w;
    w         = '0;
    w.valid   = 1'b1;
    w.count   = 4'd1;
    w.data[0] = data;
    if (idx >= L_BASE) begin
      w.file  = RF_JL;
      w.kbank = u[0];
      w.index = 8'(idx - L_BASE);
    end else if (idx >= B_BASE) begin
      w.file  = RF_JB;
      w.kbank = u[0];
      w.index = 8'(idx - B_BASE);
    end else begin
      w.file  = u ? RF_K : RF_J;
      w.index = 8'(idx);
    end
    return w;
  endfunction

  task automatic finish_line(int id);
    dec_line_t line;
    word_t     new_val[2] [48];
    reg_mask_t written[2];
    line = prog[id];
    for (int u = 0; u < 2; u++) begin
      rd_mask[id][u]    = '0;
      wr_agu[id][u]     = '0;
      wr_ld[id][u]      = '0;
      wr_long[id][u]    = '0;
      exp_nwr[id][u]    = 0;
      exp_fl_we[id][u]  = 1'b0;
      exp_fl[id][u]     = '0;
      exp_fl_pre[id][u] = model_flags[u];
      exp_st_n[id][u]   = 0;
      exp_xfer_v[id][u] = 1'b0;
      exp_cb_v[id][u]   = 1'b0;
      written[u]        = '0;
      if (prog_flag_rd[id]) rd_mask[id][u][FLAG_BIT] = 1'b1;
    end
    exp_seq_u[id] = -1;

    // address-unit operations
    for (int u = 0; u < 2; u++) begin
      agu_dec_t op;
      word_t a, v, res;
      int dest;
      op = line.agu[u];
      if (op.valid) begin
        a    = model_rf[u][op.rs1];
        v    = op.imm_sel ? op.imm : model_rf[u][op.rs2];
        dest = op.rd;
        res  = '0;
        if (!(op.op inside {AGU_MOV, AGU_MOVB, AGU_MOVL, AGU_RDB, AGU_RDL, AGU_MOVX, AGU_MOVY, AGU_XFER})) begin
          rd_mask[id][u][op.rs1] = 1'b1;
        end
        if (!op.imm_sel && !(op.op inside {AGU_RDB, AGU_RDL, AGU_MOVX, AGU_MOVY, AGU_XFER})) begin
          rd_mask[id][u][op.rs2] = 1'b1;
        end
        case (op.op)
          AGU_ADD:  res = a + v;
          AGU_SUB:  res = a - v;
          AGU_AND:  res = a & v;
          AGU_OR:   res = a | v;
          AGU_XOR:  res = a ^ v;
          AGU_SHL:  res = a << v[4:0];
          AGU_SHR:  res = a >> v[4:0];
          AGU_SAR:  res = word_t'($signed(a) >>> v[4:0]);
          AGU_MIN:  res = ($signed(a) < $signed(v)) ? a : v;
          AGU_MAX:  res = ($signed(a) > $signed(v)) ? a : v;
          AGU_CMP, AGU_CMPU: begin
            bit lt;
            lt = (op.op == AGU_CMP) ? ($signed(a) < $signed(v)) : (a < v);
            exp_fl_we[id][u] = 1'b1;
            exp_fl[id][u]    = '{un: 1'b0, le: lt || a == v, lt: lt, eq: a == v};
            wr_agu[id][u][FLAG_BIT] = 1'b1;
            dest = -1;
          end
          AGU_MOV:  res = v;
          AGU_MOVB: begin
            res  = v;
            dest = B_BASE + op.rd[2:0];
          end
          AGU_MOVL: begin
            res  = v;
            dest = L_BASE + op.rd[2:0];
          end
          AGU_RDB: begin
            res = model_rf[u][B_BASE+op.rs1[2:0]];
            rd_mask[id][u][B_BASE+op.rs1[2:0]] = 1'b1;
          end
          AGU_RDL: begin
            res = model_rf[u][L_BASE+op.rs1[2:0]];
            rd_mask[id][u][L_BASE+op.rs1[2:0]] = 1'b1;
          end
          AGU_MOVX: res = prog_x[id];
          AGU_MOVY: res = prog_y[id];
          default: begin
            res = model_rf[1-u][op.rs1];
            rd_mask[id][1-u][op.rs1] = 1'b1;
            exp_xfer_v[id][1-u] = 1'b1;
            exp_xfer[id][1-u] = res;
          end
        endcase
        if (dest >= 0) begin
          exp_wr[id][u][exp_nwr[id][u]++] = one_write(u, dest, res);
          wr_agu[id][u][dest] = 1'b1;
          new_val[u][dest]    = res;
          written[u][dest]    = 1'b1;
        end
      end
    end

    // accesses: address, pointer update, store data
    for (int u = 0; u < 2; u++) begin
      mem_dec_t m;
      word_t addr, ptr_new;
      bit ptr_we;
      m = line.mem[u];
      if (m.valid) begin
        model_access(u, m, addr, ptr_new, ptr_we);
        exp_addr[id][u] = addr;
        rd_mask[id][u][m.ptr] = 1'b1;
        if (m.mode inside {AM_POST_REG, AM_CIRC_REG, AM_BITREV_REG, AM_OFFS_REG})
          rd_mask[id][u][m.mreg] = 1'b1;
        if (m.mode inside {AM_CIRC_IMM, AM_CIRC_REG}) begin
          rd_mask[id][u][B_BASE+m.ptr[2:0]] = 1'b1;
          rd_mask[id][u][L_BASE+m.ptr[2:0]] = 1'b1;
        end
        if (ptr_we) begin
          exp_wr[id][u][exp_nwr[id][u]++] = one_write(u, m.ptr, ptr_new);
          wr_agu[id][u][m.ptr] = 1'b1;
          new_val[u][m.ptr]    = ptr_new;
          written[u][m.ptr]    = 1'b1;
        end
        if (m.store && int'(m.route) == int'(ROUTE_J) + u) begin
          exp_st_n[id][u] = 1 << m.n;
          for (int i = 0; i < 8; i++) exp_st[id][u][i] = model_rf[u][(m.reg_idx[4:0]+i)%32];
          for (int i = 0; i < (1 << m.n); i++) rd_mask[id][u][(m.reg_idx[4:0]+i)%32] = 1'b1;
        end
        if (!m.store && m.route inside {ROUTE_J, ROUTE_K}) begin
          int t;
          rf_wr_t w;
          t                               = (m.route == ROUTE_K) ? 1 : 0;
          w                               = '0;
          w.valid                         = 1'b1;
          w.file                          = t ? RF_K : RF_J;
          w.index                         = 8'(m.reg_idx[4:0]);
          w.count                         = 4'(1 << m.n);
          w.data                          = prog_ld[id][u];
          exp_wr[id][t][exp_nwr[id][t]++] = w;
          for (int i = 0; i < (1 << m.n); i++) begin
            wr_ld[id][t][m.reg_idx[4:0]+i] = 1'b1;
            new_val[t][m.reg_idx[4:0]+i]   = prog_ld[id][u][i];
            written[t][m.reg_idx[4:0]+i]   = 1'b1;
          end
        end
      end
    end

    // compute blocks reading J and K, the sequencer op
    for (int b = 0; b < 2; b++) begin
      if (line.alu[b].valid) begin
        int u;
        u = (line.alu[b].op == ALU_MOVK) ? 1 : 0;
        exp_cb_v[id][b] = 1'b1;
        exp_cb[id][b] = model_rf[u][line.alu[b].rs1[4:0]];
        rd_mask[id][u][line.alu[b].rs1[4:0]] = 1'b1;
      end
    end
    if (line.seq.valid) begin
      case (line.seq.op)
        SEQ_CALL: begin
          exp_wr[id][0][exp_nwr[id][0]++] = one_write(0, 31, prog_link[id]);
          wr_agu[id][0][31] = 1'b1;
          new_val[0][31]    = prog_link[id];
          written[0][31]    = 1'b1;
        end
        SEQ_MFS: begin
          exp_wr[id][0][exp_nwr[id][0]++] = one_write(0, line.seq.rreg, prog_mfs[id]);
          wr_long[id][0][line.seq.rreg]   = 1'b1;
          new_val[0][line.seq.rreg]       = prog_mfs[id];
          written[0][line.seq.rreg]       = 1'b1;
        end
        SEQ_RET: begin
          exp_seq_u[id] = 0;
          exp_seq[id] = model_rf[0][31];
          rd_mask[id][0][31] = 1'b1;
        end
        default: begin
          exp_seq_u[id] = line.seq.reg_file;
          exp_seq[id] = model_rf[line.seq.reg_file][line.seq.rreg];
          rd_mask[id][line.seq.reg_file][line.seq.rreg] = 1'b1;
        end
      endcase
    end

    // commit into the model
    for (int u = 0; u < 2; u++) begin
      for (int r = 0; r < 48; r++) if (written[u][r]) model_rf[u][r] = new_val[u][r];
      if (exp_fl_we[id][u]) model_flags[u] = exp_fl[id][u];
    end
  endtask

  // line builders

  function automatic word_t rand_word();
    case ($urandom_range(
        0, 7
    ))
      0: return '0;
      1: return '1;
      2: return 32'h8000_0000;
      3: return 32'h7FFF_FFFF;
      4: return $urandom_range(0, 64);
      5: return -$urandom_range(0, 64);
      default: return $urandom;
    endcase
  endfunction

  function automatic mem_dec_t mem_op(logic store, grp_size_e n, route_e route, int reg_idx,
                                      int ptr, addr_mode_e mode, int mreg, word_t offset);
    mem_dec_t m;
    m         = '0;
    m.valid   = 1'b1;
    m.store   = store;
    m.n       = n;
    m.route   = route;
    m.reg_idx = cb_idx_t'(reg_idx);
    m.ptr     = ag_idx_t'(ptr);
    m.mode    = mode;
    m.mreg    = ag_idx_t'(mreg);
    m.offset  = offset;
    return m;
  endfunction

  function automatic agu_dec_t agu_op(agu_op_e op, int rd, int rs1, int rs2, logic imm_sel,
                                      word_t imm);
    agu_dec_t a;
    a         = '0;
    a.valid   = 1'b1;
    a.op      = op;
    a.rd      = ag_idx_t'(rd);
    a.rs1     = ag_idx_t'(rs1);
    a.rs2     = ag_idx_t'(rs2);
    a.imm_sel = imm_sel;
    a.imm     = imm;
    return a;
  endfunction

  function automatic dec_line_t empty_line(int id);
    dec_line_t line;
    line       = '0;
    line.valid = 1'b1;
    line.pc    = 32'h0008_0000 + 32'(16 * id);
    return line;
  endfunction

  task automatic set_extras(int id);
    prog_x[id]       = rand_word();
    prog_y[id]       = rand_word();
    prog_link[id]    = $urandom & ~32'h3;
    prog_mfs[id]     = rand_word();
    prog_flag_rd[id] = 1'b0;
    for (int p = 0; p < 2; p++) for (int i = 0; i < 8; i++) prog_ld[id][p][i] = rand_word();
  endtask

  function automatic ag_idx_t rand_areg();
    return ($urandom_range(0, 3) != 0) ? ag_idx_t'($urandom_range(0, 11)) : ag_idx_t'($urandom);
  endfunction

  task automatic make_random_line(int id);
    dec_line_t line;
    reg_mask_t taken[2];
    line = empty_line(id);
    set_extras(id);
    prog_flag_rd[id] = $urandom_range(0, 3) == 0;
    taken[0] = '0;
    taken[1] = '0;

    // accesses first: pointer writes and load targets
    for (int u = 0; u < 2; u++) begin
      if ($urandom_range(0, 9) < 6) begin
        mem_dec_t   m;
        addr_mode_e mode;
        mode = addr_mode_e'($urandom_range(0, 6));
        m = mem_op(
            $urandom_range(
                0, 2
            ) == 0,
            grp_size_e'($urandom_range(
                0, 3
            )),
            ROUTE_X,
            0,
            (mode inside {AM_CIRC_IMM, AM_CIRC_REG}) ? $urandom_range(
                0, 7
            ) : rand_areg(),
            mode,
            rand_areg(),
            word_t'(longint'($signed(
                6'($urandom))))
        );
        if ($urandom_range(0, 7) == 0) m.offset = $urandom;
        if (mode inside {AM_CIRC_REG, AM_BITREV_REG, AM_POST_REG} && $urandom_range(0, 1)) begin
          m.mreg = ag_idx_t'(16 + $urandom_range(0, 3));
        end
        if (m.store) begin
          m.route   = u ? ROUTE_K : ROUTE_J;
          m.reg_idx = cb_idx_t'($urandom_range(0, 31) & ~((1 << m.n) - 1));
        end else begin
          m.route   = $urandom_range(0, 1) ? ROUTE_K : ROUTE_J;
          m.reg_idx = cb_idx_t'($urandom_range(0, 31) & ~((1 << m.n) - 1));
        end
        if (m.mode inside {AM_POST_IMM, AM_POST_REG, AM_CIRC_IMM, AM_CIRC_REG, AM_BITREV_REG}) begin
          if (taken[u][m.ptr]) m.valid = 1'b0;
          else taken[u][m.ptr] = 1'b1;
        end
        if (m.valid && !m.store) begin
          int t;
          reg_mask_t mask;
          t = (m.route == ROUTE_K) ? 1 : 0;
          mask = '0;
          for (int i = 0; i < (1 << m.n); i++) mask[m.reg_idx[4:0]+i] = 1'b1;
          if ((mask & taken[t]) != '0) begin
            m.route = ROUTE_X;
          end else taken[t] |= mask;
        end
        if (m.valid) line.mem[u] = m;
      end
    end

    // address-unit ops
    for (int u = 0; u < 2; u++) begin
      if ($urandom_range(0, 9) < 7) begin
        agu_dec_t a;
        int dest;
        a = agu_op(
            agu_op_e'($urandom_range(
                0, int'(AGU_XFER)
            )),
            rand_areg(),
            rand_areg(),
            rand_areg(),
            $urandom_range(
                0, 1
            ),
            rand_word()
        );
        if (a.op inside {AGU_MOVB, AGU_MOVL}) a.rd = ag_idx_t'($urandom_range(0, 7));
        if (a.op inside {AGU_MOVX, AGU_MOVY}) a.imm_sel = 1'b0;
        dest = a.rd;
        if (a.op == AGU_MOVB) dest = B_BASE + a.rd[2:0];
        if (a.op == AGU_MOVL) dest = L_BASE + a.rd[2:0];
        if (a.op inside {AGU_CMP, AGU_CMPU}) a.rd = '0;
        else if (taken[u][dest]) a.valid = 1'b0;
        else taken[u][dest] = 1'b1;
        if (a.valid) line.agu[u] = a;
      end
    end

    // reads by the compute blocks and the sequencer
    for (int b = 0; b < 2; b++) begin
      if ($urandom_range(0, 5) == 0) begin
        line.alu[b].valid = 1'b1;
        line.alu[b].op    = $urandom_range(0, 1) ? ALU_MOVK : ALU_MOVJ;
        line.alu[b].rs1   = cb_idx_t'(rand_areg());
      end
    end
    if ($urandom_range(0, 3) == 0) begin
      line.seq.valid = 1'b1;
      line.seq.op = seq_op_e'($urandom_range(0, 4) == 0 ? SEQ_CALL :
                              ($urandom_range(0, 3) == 0 ?
                               SEQ_MFS : ($urandom_range(0, 3) == 0 ? SEQ_RET : SEQ_JUMPR)));
      line.seq.rreg = rand_areg();
      line.seq.reg_file = $urandom_range(0, 1);
      if (line.seq.op == SEQ_CALL && taken[0][31]) line.seq.valid = 1'b0;
      if (line.seq.op == SEQ_MFS && taken[0][line.seq.rreg]) line.seq.valid = 1'b0;
    end
    prog[id] = line;
  endtask

  // pipeline driver with its own scoreboard

  int stage[1:4];
  int next_issue;
  int committed;
  int freeze_pct;
  int wait_pct;
  int kill_pct;
  int fault_pct;

  // refill of the late loads of the line in E4, and the E2 waits that follow it
  int refill_line;
  int refill_left;
  int wait_left;
  int late_reads_held;
  int late_reads_left;

  function automatic bit ready(int id);
    for (int u = 0; u < 2; u++) begin
      reg_mask_t open;
      open = rd_mask[id][u];
      for (int s = 1; s <= 4; s++) begin
        if (stage[s] >= 0) begin
          reg_mask_t hit, slow;
          hit  = open & (wr_agu[stage[s]][u] | wr_ld[stage[s]][u] | wr_long[stage[s]][u]);
          slow = '0;
          if (s <= 2) slow = wr_ld[stage[s]][u] | wr_long[stage[s]][u];
          else if (s == 3) slow = wr_long[stage[s]][u];
          if ((hit & slow) != '0) return 0;
          open &= ~hit;
        end
      end
    end
    return 1;
  endfunction

  task automatic check_commit(int id);
    for (int u = 0; u < 2; u++) begin
      bit used  [6];
      int found;
      found = 0;
      for (int e = 0; e < 6; e++) used[e] = 0;
      for (int s = 0; s < 5; s++) begin
        if (e4_wr[u][s].valid) begin
          bit match;
          match = 0;
          for (int e = 0; e < exp_nwr[id][u]; e++) begin
            if (!used[e] && exp_wr[id][u][e].file == e4_wr[u][s].file &&
                exp_wr[id][u][e].kbank == e4_wr[u][s].kbank &&
                exp_wr[id][u][e].index == e4_wr[u][s].index &&
                exp_wr[id][u][e].count == e4_wr[u][s].count) begin
              bit same;
              same = 1;
              for (int i = 0; i < exp_wr[id][u][e].count; i++) begin
                if (exp_wr[id][u][e].data[i] !== e4_wr[u][s].data[i]) same = 0;
              end
              if (same) begin
                used[e] = 1;
                match   = 1;
                break;
              end
            end
          end
          found++;
          check(match, $sformatf(
                "line %0d unit %0d slot %0d file %0d index %0d count %0d data %h unexpected",
                id,
                u,
                s,
                e4_wr[u][s].file,
                e4_wr[u][s].index,
                e4_wr[u][s].count,
                e4_wr[u][s].data[0]
                ));
          if (!match) begin
            for (int e = 0; e < exp_nwr[id][u]; e++) begin
              $display("  expected file %0d index %0d count %0d data %h", exp_wr[id][u][e].file,
                       exp_wr[id][u][e].index, exp_wr[id][u][e].count, exp_wr[id][u][e].data[0]);
            end
          end
        end
      end
      check(found == exp_nwr[id][u], $sformatf(
            "line %0d unit %0d has %0d writes, expected %0d", id, u, found, exp_nwr[id][u]));
      check(
          e4_flags_we[u] == exp_fl_we[id][u] && (!exp_fl_we[id][u] || e4_flags[u] == exp_fl[id][u]),
          $sformatf(
          "line %0d unit %0d flags %0b %b expected %0b %b",
          id,
          u,
          e4_flags_we[u],
          e4_flags[u],
          exp_fl_we[id][u],
          exp_fl[id][u]
          ));
    end
  endtask

  task automatic check_e1(int id);
    for (int u = 0; u < 2; u++) begin
      check(e1_addr_valid[u] == prog[id].mem[u].valid, $sformatf(
            "line %0d unit %0d address valid", id, u));
      if (prog[id].mem[u].valid) begin
        check(e1_addr[u] === exp_addr[id][u], $sformatf(
              "line %0d unit %0d address %h expected %h", id, u, e1_addr[u], exp_addr[id][u]));
        check(e1_addr_up[u] === exp_addr[id][u] + 32'd32, $sformatf(
              "line %0d unit %0d address plus 32 %h expected %h",
              id,
              u,
              e1_addr_up[u],
              exp_addr[id][u] + 32'd32
              ));
      end
      for (int i = 0; i < exp_st_n[id][u]; i++) begin
        check(e1_st[u][i] === exp_st[id][u][i], $sformatf(
              "line %0d unit %0d store word %0d %h expected %h",
              id,
              u,
              i,
              e1_st[u][i],
              exp_st[id][u][i]
              ));
      end
      if (exp_xfer_v[id][u]) begin
        check(e1_xfer[u] === exp_xfer[id][u], $sformatf(
              "line %0d unit %0d xfer %h expected %h", id, u, e1_xfer[u], exp_xfer[id][u]));
      end
      for (int b = 0; b < 2; b++) begin
        if (exp_cb_v[id][b] && (prog[id].alu[b].op == ALU_MOVK) == u[0]) begin
          check(
              e1_cb[u][b] === exp_cb[id][b], $sformatf(
              "line %0d unit %0d block %0d cb %h expected %h", id, u, b, e1_cb[u][b], exp_cb[id][b]
              ));
        end
      end
      if (prog_flag_rd[id]) begin
        check(e1_flags[u] === exp_fl_pre[id][u], $sformatf(
              "line %0d unit %0d flags %b expected %b", id, u, e1_flags[u], exp_fl_pre[id][u]));
      end
    end
    if (exp_seq_u[id] >= 0) begin
      check(e1_seq[exp_seq_u[id]] === exp_seq[id], $sformatf(
            "line %0d seq read %h expected %h", id, e1_seq[exp_seq_u[id]], exp_seq[id]));
    end
  endtask

  task automatic drive_idle();
    ctrl         = '0;
    is_issue     = 1'b0;
    is_line      = '0;
    e4_ld        = '0;
    e4_ld_next   = '0;
    e1_x         = '0;
    e1_y         = '0;
    e1_link      = '0;
    e4_mfs_valid = 1'b0;
    e4_mfs_data  = '0;
    dbg_req      = '0;
  endtask

  word_t seen_addr[2][$];

  task automatic run(int first, int last);
    int cycles;
    for (int s = 1; s <= 4; s++) stage[s] = -1;
    next_issue  = first;
    committed   = first;
    cycles      = 0;
    refill_line = -1;
    refill_left = 0;
    wait_left   = 0;
    while (committed < last && cycles < 40 * (last - first) + 100) begin
      bit freeze, wait_e2, fault, issue, adv, commit, refill;
      logic [2:0] kill;
      int oldest_killed;

      @(negedge clk);
      cycles++;
      freeze  = $urandom_range(0, 99) < freeze_pct;
      wait_e2 = $urandom_range(0, 99) < wait_pct;
      kill    = '0;
      fault   = 1'b0;

      // a line enters E4 once; a late line refetched after a fault finds its data at once
      if (stage[4] >= 0 && stage[4] != refill_line &&
          (prog_late[stage[4]][0] || prog_late[stage[4]][1])) begin
        refill_line = stage[4];
        refill_left = prog_refill[stage[4]];
        wait_left   = prog_wait[stage[4]];
      end
      refill = stage[4] >= 0 && stage[4] == refill_line && refill_left > 0;
      if (refill) freeze = 1'b1;
      else if (wait_left > 0) begin
        wait_e2 = 1'b1;
        wait_left--;
      end

      if (!freeze && stage[4] >= 0 && $urandom_range(0, 999) < fault_pct) begin
        fault = 1'b1;
        kill  = 3'b111;
      end else if ($urandom_range(0, 999) < kill_pct) begin
        kill = $urandom_range(0, 2) == 0 ? 3'b001 : ($urandom_range(0, 1) ? 3'b011 : 3'b111);
      end
      commit        = stage[4] >= 0 && !freeze && !fault;
      adv           = !freeze && !wait_e2;
      issue         = adv && kill == '0 && next_issue < last && ready(next_issue);

      ctrl.freeze   = freeze;
      ctrl.e2_wait  = wait_e2;
      ctrl.is_stall = !issue;
      ctrl.kill     = kill;
      ctrl.commit   = commit;
      is_issue      = issue;
      is_line       = (next_issue < last) ? prog[next_issue] : '0;
      e1_x          = (stage[1] >= 0) ? prog_x[stage[1]] : 32'hDEAD_0001;
      e1_y          = (stage[1] >= 0) ? prog_y[stage[1]] : 32'hDEAD_0002;
      e1_link       = (stage[1] >= 0) ? prog_link[stage[1]] : 32'hDEAD_0003;
      e4_mfs_valid  = stage[4] >= 0 && prog[stage[4]].seq.valid && prog[stage[4]].seq.op == SEQ_MFS;
      e4_mfs_data   = (stage[4] >= 0) ? prog_mfs[stage[4]] : '0;
      for (int p = 0; p < 2; p++) begin
        e4_ld[p] = '0;
        if (stage[4] >= 0 && prog[stage[4]].mem[p].valid && !prog[stage[4]].mem[p].store) begin
          e4_ld[p].valid   = 1'b1;
          e4_ld[p].route   = prog[stage[4]].mem[p].route;
          e4_ld[p].reg_idx = prog[stage[4]].mem[p].reg_idx;
          e4_ld[p].n       = prog[stage[4]].mem[p].n;
          e4_ld[p].data    = prog_ld[stage[4]][p];
          if (refill && prog_late[stage[4]][p]) begin
            for (int i = 0; i < VEC_WORDS; i++) e4_ld[p].data[i] = $urandom;
          end
        end
      end

      // the loads E4 will hold after this cycle, as the load-store unit announces them
      begin
        int next4;
        next4 = freeze ? stage[4] : (kill[2] ? -1 : stage[3]);
        for (int p = 0; p < 2; p++) begin
          e4_ld_next[p] = '0;
          if (next4 >= 0 && prog[next4].mem[p].valid && !prog[next4].mem[p].store) begin
            e4_ld_next[p].valid   = 1'b1;
            e4_ld_next[p].route   = prog[next4].mem[p].route;
            e4_ld_next[p].reg_idx = prog[next4].mem[p].reg_idx;
            e4_ld_next[p].n       = prog[next4].mem[p].n;
          end
        end
      end

      // E1 values are checked once every load they depend on has its data
      #1;
      if (stage[1] >= 0 && !refill) check_e1(stage[1]);
      if (stage[1] >= 0 && stage[4] == refill_line && !refill && !fault) begin
        bit reads;
        reads = 1'b0;
        for (int u = 0; u < 2; u++) begin
          if ((rd_mask[stage[1]][u] & wr_ld[stage[4]][u]) != '0) reads = 1'b1;
        end
        if (reads && wait_e2) late_reads_held++;
        if (reads && adv && kill == '0) late_reads_left++;
      end
      if (commit) begin
        check(stage[4] == committed, $sformatf(
              "commit order: line %0d, expected %0d", stage[4], committed));
        check_commit(stage[4]);
        for (int u = 0; u < 2; u++) begin
          if (prog[stage[4]].mem[u].valid) seen_addr[u].push_back(exp_addr[stage[4]][u]);
        end
        committed++;
      end

      @(posedge clk);
      #1;
      oldest_killed = -1;
      for (int s = 3; s >= 1; s--) begin
        if (kill[s-1] && stage[s] >= 0 && oldest_killed < 0) oldest_killed = stage[s];
      end
      if (fault) oldest_killed = stage[4];
      begin
        int n1, n2, n3, n4;
        n4 = freeze ? stage[4] : (kill[2] ? -1 : stage[3]);
        n3 = freeze ? (kill[2] ? -1 : stage[3]) : ((adv && !kill[1]) ? stage[2] : -1);
        n2 = adv ? (kill[0] ? -1 : stage[1]) : (kill[1] ? -1 : stage[2]);
        n1 = adv ? (issue ? next_issue : -1) : (kill[0] ? -1 : stage[1]);
        if (fault) n4 = -1;
        if (refill) refill_left--;
        stage[1] = n1;
        stage[2] = n2;
        stage[3] = n3;
        stage[4] = n4;
      end
      if (issue) next_issue++;
      if (oldest_killed >= 0) next_issue = oldest_killed;
    end
    check(committed == last, $sformatf(
          "only %0d of %0d lines committed", committed - first, last - first));
    drive_idle();
    repeat (6) @(posedge clk);
  endtask

  // debug access

  task automatic dbg_write(logic [2:0] file, int index, word_t data);
    @(negedge clk);
    dbg_req = '{valid: 1'b1, write: 1'b1, file: file, index: 8'(index), wdata: data};
    @(posedge clk);
    #1 dbg_req = '0;
  endtask

  task automatic dbg_read(logic [2:0] file, int index, output word_t data);
    @(negedge clk);
    dbg_req = '{valid: 1'b1, write: 1'b0, file: file, index: 8'(index), wdata: '0};
    #1 data = dbg_rdata[0] | dbg_rdata[1];
    @(posedge clk);
    #1 dbg_req = '0;
  endtask

  // B and L of J at BL 0-15, of K at BL 16-31
  task automatic set_reg(int u, int idx, word_t data);
    model_rf[u][idx] = data;
    if (idx < 32) dbg_write(u ? DREG_K : DREG_J, idx, data);
    else dbg_write(DREG_BL, 16 * u + (idx - B_BASE), data);
  endtask

  task automatic check_final_state();
    word_t value;
    for (int u = 0; u < 2; u++) begin
      for (int r = 0; r < 48; r++) begin
        if (r < 32) dbg_read(u ? DREG_K : DREG_J, r, value);
        else dbg_read(DREG_BL, 16 * u + (r - B_BASE), value);
        check(value === model_rf[u][r], $sformatf(
              "final unit %0d register %0d %h expected %h", u, r, value, model_rf[u][r]));
      end
    end
  endtask

  // directed sequences

  function automatic int bitrev_index(int value, int bits);
    int r;
    r = 0;
    for (int i = 0; i < bits; i++) if (value & (1 << i)) r |= 1 << (bits - 1 - i);
    return r;
  endfunction

  // every line post-modifies the pointer the line before it updated
  // A pointer or modifier written by a load now in E4 and by a younger address-unit op in E3
  // must take the younger value. Both units, each with one spacer line between the two
  // writers and the reader, and once with the reader right behind.
  task automatic directed_forward(int first);
    int id;
    id = first;
    for (int u = 0; u < 2; u++) begin
      route_e own;
      own = u ? ROUTE_K : ROUTE_J;
      set_reg(u, 4, 32'h0000_6000 + 32'h100 * u);
      set_reg(u, 6, 32'h0000_6800 + 32'h100 * u);
      for (int gap = 0; gap < 3; gap++) begin
        prog[id] = empty_line(id);
        set_extras(id);
        prog[id].mem[u] = mem_op(1'b0, SZ_PAIR, own, 2, 4, AM_POST_IMM, 0, 32'd4);
        id++;
        prog[id] = empty_line(id);
        set_extras(id);
        prog[id].agu[u] = agu_op(AGU_MOV, 3, 0, 0, 1'b1, 32'h0000_7000 + 32'h40 * gap);
        id++;
        for (int i = 0; i < gap; i++) begin
          prog[id] = empty_line(id);
          set_extras(id);
          id++;
        end
        prog[id] = empty_line(id);
        set_extras(id);
        prog[id].mem[u] = mem_op(1'b0, SZ_SINGLE, ROUTE_X, 0, 3, AM_POST_REG, 2, '0);
        id++;
        prog[id] = empty_line(id);
        set_extras(id);
        prog[id].mem[u] = mem_op(1'b0, SZ_SINGLE, ROUTE_X, 0, 6, AM_OFFS_REG, 3, '0);
        id++;
      end
    end
    for (int i = first; i < id; i++) finish_line(i);
    run(first, id);
  endtask

  function automatic seq_dec_t jump_reg(int rreg);
    seq_dec_t q;
    q          = '0;
    q.valid    = 1'b1;
    q.op       = SEQ_JUMPR;
    q.rreg     = ag_idx_t'(rreg);
    q.reg_file = 1'b0;
    return q;
  endfunction

  function automatic alu_dec_t move_from(alu_op_e op, int rs1);
    alu_dec_t a;
    a       = '0;
    a.valid = 1'b1;
    a.op    = op;
    a.rs1   = cb_idx_t'(rs1);
    return a;
  endfunction

  // A late load in E4 freezes the pipeline while its reader sits in E1 three lines behind
  // it. The line in E2 may then wait as the load commits, holding the reader. The second line
  // of a group gives the reader an address-unit result where it has one.
  task automatic make_late_lines(int first);
    for (int i = 0; i < LATE_DIRECTED; i++) begin
      prog[first+i] = empty_line(first + i);
      set_extras(first + i);
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < 8; k++)
        prog_ld[first+i][p][k] = 32'h0001_0000 * (p + 1) + 32'(64 * i + 4 * k);
      end
    end

    // J2, J3 late and K4 from data memory, then two waits; the reader takes J3 as its pointer,
    // J2 into an add and a jump, and K4 as store data
    prog[first+0].mem[0] = mem_op(1'b0, SZ_PAIR, ROUTE_J, 2, 10, AM_OFFS_IMM, 0, '0);
    prog[first+0].mem[1] = mem_op(1'b0, SZ_SINGLE, ROUTE_K, 4, 10, AM_OFFS_IMM, 0, '0);
    prog_late[first+0][0] = 1'b1;
    prog_refill[first+0] = 3;
    prog_wait[first+0] = 2;
    prog[first+1].agu[0] = agu_op(AGU_MOV, 7, 0, 0, 1'b1, 32'h0000_0040);
    prog[first+3].mem[0] = mem_op(1'b0, SZ_SINGLE, ROUTE_X, 0, 3, AM_POST_REG, 7, '0);
    prog[first+3].mem[1] = mem_op(1'b1, SZ_SINGLE, ROUTE_K, 4, 11, AM_OFFS_IMM, 0, 32'd8);
    prog[first+3].agu[0] = agu_op(AGU_ADD, 5, 2, 7, 1'b0, '0);
    prog[first+3].seq = jump_reg(2);

    // K8 to K11 late; the reader leaves as the load commits
    prog[first+4].mem[1] = mem_op(1'b0, SZ_QUAD, ROUTE_K, 8, 12, AM_OFFS_IMM, 0, '0);
    prog_late[first+4][1] = 1'b1;
    prog_refill[first+4] = 2;
    prog[first+7].agu[0] = agu_op(AGU_XFER, 6, 9, 0, 1'b0, '0);
    prog[first+7].agu[1] = agu_op(AGU_SUB, 13, 3, 9, 1'b0, '0);
    prog[first+7].mem[1] = mem_op(1'b0, SZ_SINGLE, ROUTE_X, 0, 10, AM_POST_IMM, 0, 32'd4);
    prog[first+7].alu[1] = move_from(ALU_MOVK, 11);

    // J20 late, then one wait; an address-unit result and the late value meet in one address
    prog[first+8].mem[0] = mem_op(1'b0, SZ_SINGLE, ROUTE_J, 20, 10, AM_OFFS_IMM, 0, '0);
    prog_late[first+8][0] = 1'b1;
    prog_refill[first+8] = 1;
    prog_wait[first+8] = 1;
    prog[first+9].agu[0] = agu_op(AGU_MOV, 21, 0, 0, 1'b1, 32'h0000_3000);
    prog[first+11].mem[0] = mem_op(1'b0, SZ_SINGLE, ROUTE_X, 0, 21, AM_OFFS_REG, 20, '0);
    prog[first+11].alu[0] = move_from(ALU_MOVJ, 20);
    prog[first+11].seq = jump_reg(20);

    // J24 to J27 late, then three waits; the reader stores them through a late pointer
    prog[first+12].mem[0] = mem_op(1'b0, SZ_QUAD, ROUTE_J, 24, 10, AM_OFFS_IMM, 0, '0);
    prog_late[first+12][0] = 1'b1;
    prog_refill[first+12] = 4;
    prog_wait[first+12] = 3;
    prog[first+15].mem[0] = mem_op(1'b1, SZ_QUAD, ROUTE_J, 24, 26, AM_POST_IMM, 0, 32'd2);
    prog[first+15].agu[1] = agu_op(AGU_XFER, 5, 27, 0, 1'b0, '0);
  endtask

  task automatic directed_circular();
    int id;
    word_t expect_addr[$];
    word_t p;
    id = 0;
    set_reg(0, 2, 32'h0000_2000);
    set_reg(0, B_BASE + 2, 32'h0000_2000);
    set_reg(0, L_BASE + 2, 32'h0000_0040);
    set_reg(0, 20, 32'h0000_0040);
    set_reg(0, 21, -32'sd64);
    set_reg(0, 22, 32'h0000_0018);
    set_reg(0, 23, -32'sd24);
    set_reg(1, 3, 32'h0000_3FF0);
    set_reg(1, B_BASE + 3, 32'h0000_3FC0);
    set_reg(1, L_BASE + 3, 32'h0000_0040);
    // immediate steps of 12 bytes up on J2 and 8 bytes down on K3
    for (int i = 0; i < 24; i++) begin
      prog[id] = empty_line(id);
      set_extras(id);
      prog[id].mem[0] = mem_op(1'b0, SZ_SINGLE, ROUTE_X, 0, 2, AM_CIRC_IMM, 0, 32'd6);
      prog[id].mem[1] = mem_op(1'b0, SZ_SINGLE, ROUTE_Y, 0, 3, AM_CIRC_IMM, 0, -32'sd4);
      id++;
    end
    // register modifiers: +L, -L, +24, -24
    for (int i = 0; i < 16; i++) begin
      prog[id] = empty_line(id);
      set_extras(id);
      prog[id].mem[0] = mem_op(1'b0, SZ_SINGLE, ROUTE_X, 0, 2, AM_CIRC_REG, 20 + i % 4, '0);
      id++;
    end
    for (int i = 0; i < id; i++) finish_line(i);
    p = 32'h0000_2000;
    for (int i = 0; i < 24; i++) begin
      expect_addr.push_back(p);
      p = p + 12;
      if (p >= 32'h2040) p = p - 32'h40;
    end
    for (int i = 0; i < 16; i++) begin
      word_t step[4] = '{32'h40, -32'sd64, 32'h18, -32'sd24};
      expect_addr.push_back(p);
      p = p + step[i%4];
      if (p >= 32'h2040) p = p - 32'h40;
      else if (p < 32'h2000) p = p + 32'h40;
    end
    seen_addr[0].delete();
    seen_addr[1].delete();
    run(0, id);
    check(seen_addr[0].size() == expect_addr.size(), "circular J sequence length");
    for (int i = 0; i < expect_addr.size() && i < seen_addr[0].size(); i++) begin
      check(seen_addr[0][i] == expect_addr[i], $sformatf(
            "circular J step %0d %h expected %h", i, seen_addr[0][i], expect_addr[i]));
    end
    p = 32'h0000_3FF0;
    for (int i = 0; i < 24 && i < seen_addr[1].size(); i++) begin
      check(seen_addr[1][i] == p, $sformatf(
            "circular K step %0d %h expected %h", i, seen_addr[1][i], p));
      p = p - 8;
      if (p < 32'h3FC0) p = p + 32'h40;
    end
  endtask

  // word-sized FFT reordering of 16 and 256 points on J5 and K6
  task automatic directed_bitrev(int first, int points, int bits);
    int id;
    id = first;
    set_reg(0, 5, 32'h0001_0000);
    set_reg(0, 17, 32'(points * 2));
    set_reg(1, 6, 32'h0002_0000);
    set_reg(1, 18, 32'(points * 2));
    for (int i = 0; i < points; i++) begin
      prog[id] = empty_line(id);
      set_extras(id);
      prog[id].mem[0] = mem_op(1'b0, SZ_SINGLE, ROUTE_X, 0, 5, AM_BITREV_REG, 17, '0);
      prog[id].mem[1] = mem_op(1'b0, SZ_SINGLE, ROUTE_Y, 0, 6, AM_BITREV_REG, 18, '0);
      id++;
    end
    for (int i = first; i < id; i++) finish_line(i);
    seen_addr[0].delete();
    seen_addr[1].delete();
    run(first, id);
    check(seen_addr[0].size() == points && seen_addr[1].size() == points,
          "bit-reversed sequence length");
    for (int i = 0; i < points && i < seen_addr[0].size(); i++) begin
      check(seen_addr[0][i] == 32'h0001_0000 + 32'(4 * bitrev_index(i, bits)), $sformatf(
            "bit-reversed %0d-point J step %0d %h", points, i, seen_addr[0][i]));
      check(seen_addr[1][i] == 32'h0002_0000 + 32'(4 * bitrev_index(i, bits)), $sformatf(
            "bit-reversed %0d-point K step %0d %h", points, i, seen_addr[1][i]));
    end
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int u = 0; u < 2; u++) begin
      model_flags[u] = '0;
      for (int r = 0; r < 48; r++) set_reg(u, r, $urandom);
    end
    for (int i = 0; i < MAX_LINES; i++) begin
      prog_late[i]   = '{1'b0, 1'b0};
      prog_refill[i] = 0;
      prog_wait[i]   = 0;
    end

    freeze_pct = 0;
    wait_pct   = 0;
    kill_pct   = 0;
    fault_pct  = 0;
    directed_circular();
    freeze_pct = 20;
    wait_pct   = 20;
    directed_bitrev(100, 16, 4);
    directed_bitrev(200, 256, 8);
    directed_forward(400);
    freeze_pct = 0;
    wait_pct   = 0;
    directed_forward(450);
    check_final_state();

    // random lines; circular buffers of 16 to 64 words around the pointers
    for (int u = 0; u < 2; u++) begin
      for (int i = 0; i < 8; i++) begin
        word_t base, len;
        base = 32'h0000_1000 * (i + 1) + 32'h0001_0000 * u;
        len  = 32'(4 * $urandom_range(16, 64));
        set_reg(u, B_BASE + i, base);
        set_reg(u, L_BASE + i, len);
        set_reg(u, i, base + 4 * $urandom_range(0, len / 4 - 1));
      end
    end
    for (int i = 600; i < LATE_FIRST; i++) begin
      make_random_line(i);
      finish_line(i);
    end
    freeze_pct = 0;
    wait_pct   = 0;
    run(600, 600 + LINES / 3);
    freeze_pct = 15;
    wait_pct   = 25;
    run(600 + LINES / 3, 600 + 2 * LINES / 3);
    kill_pct  = 40;
    fault_pct = 40;
    run(600 + 2 * LINES / 3, LATE_FIRST);
    check_final_state();

    // late loads: the directed groups, three of them held by waits as the load commits
    make_late_lines(LATE_FIRST);
    for (int i = LATE_FIRST; i < LATE_FIRST + LATE_DIRECTED; i++) finish_line(i);
    freeze_pct      = 0;
    wait_pct        = 0;
    kill_pct        = 0;
    fault_pct       = 0;
    late_reads_held = 0;
    late_reads_left = 0;
    run(LATE_FIRST, LATE_FIRST + LATE_DIRECTED);
    check(late_reads_held == 3 && late_reads_left == 1, $sformatf(
          "late directed: %0d readers held and %0d leaving at the load's commit, expected 3 and 1",
          late_reads_held,
          late_reads_left
          ));
    check_final_state();

    // random lines, half their loads late by one to four cycles, some followed by waits
    for (int i = LATE_FIRST + LATE_DIRECTED; i < MAX_LINES; i++) begin
      make_random_line(i);
      finish_line(i);
      for (int p = 0; p < 2; p++) begin
        prog_late[i][p] = prog[i].mem[p].valid && !prog[i].mem[p].store && $urandom_range(0, 1);
      end
      prog_refill[i] = $urandom_range(1, 4);
      prog_wait[i]   = $urandom_range(0, 3) == 0 ? $urandom_range(1, 2) : 0;
    end
    freeze_pct      = 5;
    wait_pct        = 15;
    kill_pct        = 10;
    fault_pct       = 10;
    late_reads_held = 0;
    late_reads_left = 0;
    run(LATE_FIRST + LATE_DIRECTED, MAX_LINES);
    $display("late loads: %0d readers held and %0d leaving at the load's commit", late_reads_held,
             late_reads_left);
    check(late_reads_held >= 20 && late_reads_left >= 20, "too few readers of late loads");
    check_final_state();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_agu failed");
    $finish;
  end

endmodule
