module tb_cblock #(
    parameter bit FPU_EN = 1'b1
);
  import smg_pkg::*;

  localparam int unsigned LINES = 3000;
  localparam int unsigned DIRECTED = 8;
  // lines whose loads reach the load register only at the end of a freeze, as a refill does
  localparam int unsigned LATE_FIRST = DIRECTED + LINES;
  localparam int unsigned LATE_DIRECTED = 17;
  localparam int unsigned LATE_LINES = 1500;
  localparam int unsigned MAX_LINES = LATE_FIRST + LATE_DIRECTED + LATE_LINES;
  localparam int unsigned FLAG_BIT = 64;

  typedef logic [FLAG_BIT:0] reg_mask_t;

  logic                    clk;
  logic                    rst_n;

  pipe_ctrl_t              ctrl;
  logic                    is_issue;
  dec_line_t               is_line;
  word_t                   e1_j;
  word_t                   e1_k;
  ld_data_t     [1:0]      e4_ld;
  dbg_reg_req_t            dbg_req;

  quad_t        [1:0]      e1_xy;
  vec_t         [1:0][1:0] e1_st;
  word_t        [1:0][1:0] e1_ag;
  flags_t       [1:0]      e1_flags;
  rf_wr_t       [1:0][3:0] e4_wr;
  logic         [1:0]      e4_flags_we;
  flags_t       [1:0]      e4_flags;
  word_t        [1:0]      dbg_rdata;

  for (genvar b = 0; b < 2; b++) begin : gen_block
    fp_flags_t  fflags;
    acc_wr_t    acc;
    logic [2:0] fma_ops;
    logic [3:0] mac_ops;

    smg_cblock #(
        .BLOCK_Y(b[0]),
        .FPU_EN (FPU_EN)
    ) u_dut (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .ctrl_i       (ctrl),
        .is_issue_i   (is_issue),
        .is_line_i    (is_line),
        .rm_i         (RM_RNE),
        .e1_xy_i      (e1_xy[1-b]),
        .e1_j_i       (e1_j),
        .e1_k_i       (e1_k),
        .e1_xy_o      (e1_xy[b]),
        .e1_st_o      (e1_st[b]),
        .e1_ag_o      (e1_ag[b]),
        .e1_flags_o   (e1_flags[b]),
        .e4_ld_i      (e4_ld),
        .e4_wr_o      (e4_wr[b]),
        .e4_flags_we_o(e4_flags_we[b]),
        .e4_flags_o   (e4_flags[b]),
        .e4_fflags_o  (fflags),
        .e4_acc_o     (acc),
        .e4_fma_ops_o (fma_ops),
        .e4_mac_ops_o (mac_ops),
        .dbg_req_i    (dbg_req),
        .dbg_rdata_o  (dbg_rdata[b])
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

  // program and its expected results

  dec_line_t          prog        [MAX_LINES];
  word_t              prog_j      [MAX_LINES];
  word_t              prog_k      [MAX_LINES];
  vec_t               prog_ld     [MAX_LINES] [ 2];
  logic               prog_flag_rd[MAX_LINES];
  reg_mask_t          rd_mask     [MAX_LINES] [ 2];
  reg_mask_t          wr_alu_mask [MAX_LINES] [ 2];
  reg_mask_t          wr_ld_mask  [MAX_LINES] [ 2];
  reg_mask_t          wr_long_mask[MAX_LINES] [ 2];
  rf_wr_t             exp_wr      [MAX_LINES] [ 2] [4];
  int                 exp_nwr     [MAX_LINES] [ 2];
  logic               exp_fl_we   [MAX_LINES] [ 2];
  flags_t             exp_fl      [MAX_LINES] [ 2];
  flags_t             exp_fl_pre  [MAX_LINES] [ 2];
  vec_t               exp_st      [MAX_LINES] [ 2] [2];
  int                 exp_st_n    [MAX_LINES] [ 2] [2];
  quad_t              exp_xy      [MAX_LINES] [ 2];
  int                 exp_xy_n    [MAX_LINES] [ 2];
  word_t              exp_ag      [MAX_LINES] [ 2];
  logic               exp_ag_v    [MAX_LINES] [ 2];
  logic               prog_late   [MAX_LINES] [ 2];
  int                 prog_refill [MAX_LINES];
  int                 prog_wait   [MAX_LINES];
  int unsigned        prog_len;

  word_t              model_rf    [        2] [64];
  logic        [39:0] model_acc   [        2] [ 8];
  flags_t             model_flags [        2];
  word_t              init_rf     [        2] [64];

  // reference operations, per lane, from the instruction set description

  function automatic longint lane_s(word_t w, int lane, int width);
    longint u;
    u = longint'((w >> (lane * width))) & ((64'd1 << width) - 1);
    if (u >= (64'd1 << (width - 1))) u = u - (64'sd1 <<< width);
    return u;
  endfunction

  function automatic longint lane_u(word_t w, int lane, int width);
    return longint'((w >> (lane * width))) & ((64'd1 << width) - 1);
  endfunction

  function automatic longint clamp(longint v, longint lo, longint hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  function automatic word_t put_lane(word_t w, int lane, int width, longint v);
    word_t mask;
    mask = (width == 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 1);
    w &= ~(mask << (lane * width));
    w |= (word_t'(v) & mask) << (lane * width);
    return w;
  endfunction

  // one word of an arithmetic ALU op; kind is the op's row in the table
  function automatic word_t ref_alu_word(int kind, int width, word_t a, word_t b, ref bit eq,
                                         ref bit lt, ref bit le);
    word_t  r;
    longint smax;
    longint smin;
    longint umax;
    r    = '0;
    smax = (64'sd1 <<< (width - 1)) - 1;
    smin = -(64'sd1 <<< (width - 1));
    umax = (64'sd1 <<< width) - 1;
    for (int l = 0; l < 32 / width; l++) begin
      longint sa, sb, ua, ub, v;
      sa = lane_s(a, l, width);
      sb = lane_s(b, l, width);
      ua = lane_u(a, l, width);
      ub = lane_u(b, l, width);
      v  = 0;
      case (kind)
        0: v = ua + ub;
        1: v = clamp(sa + sb, smin, smax);
        2: v = clamp(ua + ub, 0, umax);
        3: v = ua - ub;
        4: v = clamp(sa - sb, smin, smax);
        5: v = clamp(ua - ub, 0, umax);
        6: v = clamp(sa < 0 ? -sa : sa, smin, smax);
        7: v = clamp(-sa, smin, smax);
        8: v = sa < sb ? sa : sb;
        9: v = sa > sb ? sa : sb;
        10: v = ua < ub ? ua : ub;
        11: v = ua > ub ? ua : ub;
        12: v = (sa + sb + 1) >>> 1;
        13: begin
          eq = eq && (sa == sb);
          lt = lt && (sa < sb);
          le = le && (sa <= sb);
        end
        14: begin
          eq = eq && (ua == ub);
          lt = lt && (ua < ub);
          le = le && (ua <= ub);
        end
        default: v = 0;
      endcase
      r = put_lane(r, l, width, v);
    end
    return r;
  endfunction

  function automatic word_t ref_shf_lane_word(shf_op_e op, int width, word_t a, word_t b, int imm,
                                              bit imm_form);
    word_t r;
    int    kind;
    r = '0;
    // rows of the shifter table
    case (op)
      SHF_SHLI_W, SHF_SHLI_H, SHF_SHLI_B, SHF_SHL_W, SHF_SHL_H, SHF_SHL_B: kind = 0;
      SHF_SHRI_W, SHF_SHRI_H, SHF_SHRI_B, SHF_SHR_W, SHF_SHR_H, SHF_SHR_B: kind = 1;
      SHF_SARI_W, SHF_SARI_H, SHF_SARI_B, SHF_SAR_W, SHF_SAR_H, SHF_SAR_B: kind = 2;
      SHF_ROLI_W, SHF_ROLI_H, SHF_ROLI_B, SHF_ROL_W, SHF_ROL_H, SHF_ROL_B: kind = 3;
      SHF_SHLSI_W, SHF_SHLSI_H, SHF_SHLS_W, SHF_SHLS_H:                    kind = 4;
      SHF_CLZ_W, SHF_CLZ_H:                                                kind = 5;
      default:                                                             kind = 6;
    endcase
    for (int l = 0; l < 32 / width; l++) begin
      longint ua, sa, s, v;
      ua = lane_u(a, l, width);
      sa = lane_s(a, l, width);
      s  = imm_form ? longint'(imm % width) : lane_u(b, l, width);
      v  = 0;
      case (kind)
        0: v = (s >= width) ? 0 : (ua << s);
        1: v = (s >= width) ? 0 : (ua >> s);
        2: v = (s >= width) ? (sa < 0 ? -1 : 0) : (sa >>> s);
        3: begin
          longint k;
          k = s % width;
          v = (ua << k) | (ua >> (width - k));
        end
        4: begin
          longint smax, smin;
          smax = (64'sd1 <<< (width - 1)) - 1;
          smin = -(64'sd1 <<< (width - 1));
          if (sa == 0) v = 0;
          else if (s >= width) v = sa < 0 ? smin : smax;
          else v = clamp(sa * (64'sd1 <<< s), smin, smax);
        end
        5: begin
          v = 0;
          for (int i = width - 1; i >= 0; i--) begin
            if (ua[i]) break;
            v++;
          end
        end
        default: begin
          v = 0;
          for (int i = width - 2; i >= 0; i--) begin
            if (ua[i] != ua[width-1]) break;
            v++;
          end
        end
      endcase
      r = put_lane(r, l, width, v);
    end
    return r;
  endfunction

  function automatic word_t ref_sat16(word_t v);
    return word_t'(clamp(longint'($signed(v)), -32768, 32767)) & 32'hFFFF;
  endfunction

  function automatic int op_width(int lane_code);
    return lane_code == 0 ? 32 : (lane_code == 1 ? 16 : 8);
  endfunction

  // results of one block's ALU op from the state before the line
  task automatic model_alu(int blk, alu_dec_t op, word_t jval, word_t kval, output word_t res[8],
                           output int nres, output bit fl_we, output flags_t fl);
    int    n;
    word_t a[4];
    word_t b[4];
    bit eq, lt, le;
    n     = 1 << op.sz;
    nres  = n;
    fl_we = 1'b0;
    fl    = '0;
    eq    = 1;
    lt    = 1;
    le    = 1;
    for (int i = 0; i < 4; i++) begin
      a[i] = model_rf[blk][(op.rs1+i)%64];
      b[i] = model_rf[blk][(op.rs2+i)%64];
    end
    for (int i = 0; i < 8; i++) res[i] = '0;
    if (op.op <= ALU_CMPU_B) begin
      int kind, width;
      kind  = int'(op.op) / 3;
      width = op_width(int'(op.op) % 3);
      for (int i = 0; i < n; i++) res[i] = ref_alu_word(kind, width, a[i], b[i], eq, lt, le);
      if (kind >= 13) begin
        nres  = 0;
        fl_we = 1'b1;
        fl.eq = eq;
        fl.lt = lt;
        fl.le = le;
      end
    end else begin
      case (op.op)
        ALU_ADDSUB_W, ALU_ADDSUBS_H: begin
          for (int i = 0; i < n; i++) begin
            if (op.op == ALU_ADDSUB_W) begin
              res[i]   = ref_alu_word(0, 32, a[i], b[i], eq, lt, le);
              res[n+i] = ref_alu_word(3, 32, a[i], b[i], eq, lt, le);
            end else begin
              res[i]   = ref_alu_word(1, 16, a[i], b[i], eq, lt, le);
              res[n+i] = ref_alu_word(4, 16, a[i], b[i], eq, lt, le);
            end
          end
          nres = 2 * n;
        end
        ALU_AND: for (int i = 0; i < n; i++) res[i] = a[i] & b[i];
        ALU_OR: for (int i = 0; i < n; i++) res[i] = a[i] | b[i];
        ALU_XOR: for (int i = 0; i < n; i++) res[i] = a[i] ^ b[i];
        ALU_ANDN: for (int i = 0; i < n; i++) res[i] = a[i] & ~b[i];
        ALU_NOT: for (int i = 0; i < n; i++) res[i] = ~a[i];
        ALU_MOV: for (int i = 0; i < n; i++) res[i] = a[i];
        ALU_MOVI: for (int i = 0; i < n; i++) res[i] = op.imm;
        ALU_MOVJ: res[0] = jval;
        ALU_MOVK: res[0] = kval;
        ALU_MOVXY: for (int i = 0; i < n; i++) res[i] = model_rf[1-blk][(op.rs1+i)%64];
        default: ;
      endcase
    end
  endtask

  task automatic model_shf(int blk, shf_dec_t op, output word_t res[8], output int nres);
    int    n;
    word_t a[4];
    word_t b[4];
    word_t c[4];
    n    = 1 << op.sz;
    nres = n;
    for (int i = 0; i < 4; i++) begin
      a[i] = model_rf[blk][(op.rs1+i)%64];
      b[i] = model_rf[blk][(op.rs2+i)%64];
      c[i] = model_rf[blk][(op.rd+i)%64];
    end
    for (int i = 0; i < 8; i++) res[i] = '0;
    for (int i = 0; i < n; i++) begin
      int unsigned pos, len;
      pos = b[i][4:0];
      len = (b[i][12:8] == 0) ? 32 : b[i][12:8];
      case (op.op)
        SHF_SHLI_W, SHF_SHRI_W, SHF_SARI_W, SHF_ROLI_W, SHF_SHLSI_W:
        res[i] = ref_shf_lane_word(op.op, 32, a[i], b[i], op.rs2[4:0], 1);
        SHF_SHLI_H, SHF_SHRI_H, SHF_SARI_H, SHF_ROLI_H, SHF_SHLSI_H:
        res[i] = ref_shf_lane_word(op.op, 16, a[i], b[i], op.rs2[3:0], 1);
        SHF_SHLI_B, SHF_SHRI_B, SHF_SARI_B, SHF_ROLI_B:
        res[i] = ref_shf_lane_word(op.op, 8, a[i], b[i], op.rs2[2:0], 1);
        SHF_SHL_W, SHF_SHR_W, SHF_SAR_W, SHF_ROL_W, SHF_SHLS_W, SHF_CLZ_W, SHF_CLS_W:
        res[i] = ref_shf_lane_word(op.op, 32, a[i], b[i], 0, 0);
        SHF_SHL_H, SHF_SHR_H, SHF_SAR_H, SHF_ROL_H, SHF_SHLS_H, SHF_CLZ_H, SHF_CLS_H:
        res[i] = ref_shf_lane_word(op.op, 16, a[i], b[i], 0, 0);
        SHF_SHL_B, SHF_SHR_B, SHF_SAR_B, SHF_ROL_B:
        res[i] = ref_shf_lane_word(op.op, 8, a[i], b[i], 0, 0);
        SHF_EXTU, SHF_EXTS: begin
          longint field;
          field = (longint'(a[i]) >> pos) & ((64'd1 << len) - 1);
          if (op.op == SHF_EXTS && field[len-1]) field = field - (64'sd1 <<< len);
          res[i] = word_t'(field);
        end
        SHF_DEP: begin
          for (int k = 0; k < 32; k++) begin
            if (k >= pos && k < pos + len) res[i][k] = a[i][k-pos];
            else res[i][k] = c[i][k];
          end
        end
        SHF_PACKL: res[i] = {b[i][15:0], a[i][15:0]};
        SHF_PACKH: res[i] = {b[i][31:16], a[i][31:16]};
        SHF_PACKS: begin
          word_t low, high;
          low    = ref_sat16(a[i]);
          high   = ref_sat16(b[i]);
          res[i] = {high[15:0], low[15:0]};
        end
        SHF_PACKB: res[i] = {b[i][23:16], b[i][7:0], a[i][23:16], a[i][7:0]};
        SHF_BSEL: res[i] = (a[i] & b[i]) | (c[i] & ~b[i]);
        SHF_UNPKS: begin
          res[2*i]   = word_t'(longint'($signed(a[i][15:0])));
          res[2*i+1] = word_t'(longint'($signed(a[i][31:16])));
        end
        SHF_UNPKU: begin
          res[2*i]   = {16'h0, a[i][15:0]};
          res[2*i+1] = {16'h0, a[i][31:16]};
        end
        default: res[i] = '0;
      endcase
    end
    if (op.op inside {SHF_UNPKS, SHF_UNPKU}) nres = 2 * n;
  endtask

  // random operands and lines

  function automatic word_t rand_word();
    word_t w;
    logic [7:0] bytes[7] = '{8'h00, 8'h01, 8'h7F, 8'h80, 8'hFF, 8'hFE, 8'h81};
    logic [15:0] halves[6] = '{16'h0000, 16'h0001, 16'h7FFF, 16'h8000, 16'hFFFF, 16'h8001};
    case ($urandom_range(
        0, 11
    ))
      0: w = '0;
      1: w = 32'h0000_0001;
      2: w = '1;
      3: w = 32'h7FFF_FFFF;
      4: w = 32'h8000_0000;
      5, 6: for (int k = 0; k < 4; k++) w[8*k+:8] = bytes[$urandom_range(0, 6)];
      7: for (int k = 0; k < 2; k++) w[16*k+:16] = halves[$urandom_range(0, 5)];
      8: w = $urandom_range(0, 40);
      9: for (int k = 0; k < 4; k++) w[8*k+:8] = 8'($urandom_range(0, 10));
      10: w = {3'b0, 5'($urandom_range(0, 31)), 3'b0, 5'($urandom_range(0, 31)), 16'($urandom)};
      default: w = $urandom;
    endcase
    return w;
  endfunction

  function automatic cb_idx_t rand_reg(int words);
    int r;
    r = ($urandom_range(0, 9) < 7) ? $urandom_range(0, 15) : $urandom_range(0, 63);
    return cb_idx_t'(r & ~(words - 1));
  endfunction

  function automatic reg_mask_t group_mask(cb_idx_t base, int words);
    reg_mask_t m;
    m = '0;
    for (int i = 0; i < words; i++) m[(base+i)%64] = 1'b1;
    return m;
  endfunction

  function automatic alu_dec_t rand_alu();
    alu_dec_t op;
    int n;
    op       = '0;
    op.valid = 1'b1;
    op.op    = alu_op_e'($urandom_range(0, int'(ALU_MOVXY)));
    op.sz    = grp_size_e'($urandom_range(0, 2));
    if (op.op inside {ALU_ADDSUB_W, ALU_ADDSUBS_H}) op.sz = grp_size_e'($urandom_range(0, 1));
    if (op.op inside {ALU_MOVJ, ALU_MOVK}) op.sz = SZ_SINGLE;
    n      = 1 << op.sz;
    op.rd  = rand_reg(op.op inside {ALU_ADDSUB_W, ALU_ADDSUBS_H} ? 2 * n : n);
    op.rs1 = rand_reg(n);
    op.rs2 = rand_reg(n);
    op.imm = ($urandom_range(0, 3) == 0) ? $urandom : word_t'(longint'($signed(12'($urandom))));
    return op;
  endfunction

  function automatic shf_dec_t rand_shf();
    shf_dec_t op;
    int n;
    op       = '0;
    op.valid = 1'b1;
    op.op    = shf_op_e'($urandom_range(0, int'(SHF_PACKB)));
    op.sz    = grp_size_e'($urandom_range(0, 2));
    if (op.op inside {SHF_UNPKS, SHF_UNPKU}) op.sz = grp_size_e'($urandom_range(0, 1));
    n      = 1 << op.sz;
    op.rd  = rand_reg(op.op inside {SHF_UNPKS, SHF_UNPKU} ? 2 * n : n);
    op.rs1 = rand_reg(n);
    op.rs2 = rand_reg(n);
    if (op.op inside {SHF_SHLI_W, SHF_SHLI_H, SHF_SHLI_B, SHF_SHRI_W, SHF_SHRI_H, SHF_SHRI_B,
                      SHF_SARI_W, SHF_SARI_H, SHF_SARI_B, SHF_ROLI_W, SHF_ROLI_H, SHF_ROLI_B,
                      SHF_SHLSI_W, SHF_SHLSI_H}) begin
      op.rs2 = cb_idx_t'($urandom);
    end
    return op;
  endfunction  // integer MAC forms used here: MPY.SS into accumulators, ACCRD.L out of them
  task automatic model_mac(int blk, mac_dec_t op, output word_t res[8], output int nres,
                           output logic [39:0] acc_new[8], output logic [7:0] acc_we);
    int n;
    n      = 1 << op.sz;
    nres   = 0;
    acc_we = '0;
    for (int i = 0; i < 8; i++) begin
      res[i]     = '0;
      acc_new[i] = '0;
    end
    if (op.op == MAC_MPY_SS) begin
      for (int j = 0; j < 2 * n; j++) begin
        longint pa, pb;
        pa = lane_s(model_rf[blk][(op.rs1+j/2)%64], j % 2, 16);
        pb = lane_s(model_rf[blk][(op.rs2+j/2)%64], j % 2, 16);
        acc_new[op.rd[2:0]+j] = 40'(pa * pb);
        acc_we[op.rd[2:0]+j] = 1'b1;
      end
    end else begin
      nres = n;
      for (int k = 0; k < n; k++) res[k] = model_acc[blk][op.rs1[2:0]+k][31:0];
    end
  endtask

  // reads, writes and expected results of line id from the model state
  task automatic finish_line(int id);
    word_t            alu_res[2] [8];
    int               alu_n  [2];
    bit               fl_we  [2];
    flags_t           fl     [2];
    word_t            shf_res[2] [8];
    int               shf_n  [2];
    word_t            mac_res[2] [8];
    int               mac_n  [2];
    logic      [39:0] acc_new[2] [8];
    logic      [ 7:0] acc_we [2];
    dec_line_t        line;
    line = prog[id];

    for (int b = 0; b < 2; b++) begin
      rd_mask[id][b]      = '0;
      wr_alu_mask[id][b]  = '0;
      wr_ld_mask[id][b]   = '0;
      wr_long_mask[id][b] = '0;
      exp_nwr[id][b]      = 0;
      exp_xy_n[id][b]     = 0;
      exp_ag_v[id][b]     = 1'b0;
      exp_fl_pre[id][b]   = model_flags[b];
      for (int p = 0; p < 2; p++) exp_st_n[id][b][p] = 0;
      alu_n[b]  = 0;
      shf_n[b]  = 0;
      mac_n[b]  = 0;
      acc_we[b] = '0;
      fl_we[b]  = 1'b0;
    end

    // reads and results, all from the state before the line
    for (int b = 0; b < 2; b++) begin
      alu_dec_t alu;
      shf_dec_t shf;
      alu = line.alu[b];
      shf = line.shf[b];
      if (prog_flag_rd[id]) rd_mask[id][b][FLAG_BIT] = 1'b1;
      if (alu.valid) begin
        int n;
        n = 1 << alu.sz;
        if (alu.op == ALU_MOVXY) rd_mask[id][1-b] |= group_mask(alu.rs1, n);
        else if (!(alu.op inside {ALU_MOVI, ALU_MOVJ, ALU_MOVK})) begin
          rd_mask[id][b] |= group_mask(alu.rs1, n) | group_mask(alu.rs2, n);
        end
        model_alu(b, alu, prog_j[id], prog_k[id], alu_res[b], alu_n[b], fl_we[b], fl[b]);
        if (alu.op == ALU_MOVXY) begin
          exp_xy_n[id][1-b] = n;
          for (int i = 0; i < 4; i++) exp_xy[id][1-b][i] = model_rf[1-b][(alu.rs1+i)%64];
        end
      end
      if (shf.valid) begin
        int n;
        n = 1 << shf.sz;
        rd_mask[id][b] |= group_mask(shf.rs1, n) | group_mask(shf.rs2, n) | group_mask(shf.rd, n);
        model_shf(b, shf, shf_res[b], shf_n[b]);
      end
      if (line.mac[b].valid) begin
        int n;
        n = 1 << line.mac[b].sz;
        if (line.mac[b].op == MAC_MPY_SS) begin
          rd_mask[id][b] |= group_mask(line.mac[b].rs1, n) | group_mask(line.mac[b].rs2, n);
        end
        model_mac(b, line.mac[b], mac_res[b], mac_n[b], acc_new[b], acc_we[b]);
      end
    end
    for (int p = 0; p < 2; p++) begin
      mem_dec_t m;
      m = line.mem[p];
      if (m.valid && m.store) begin
        int n;
        n = 1 << m.n;
        for (int b = 0; b < 2; b++) begin
          int words;
          words = 0;
          if (m.route == ROUTE_SPLIT) words = n / 2;
          else if (int'(m.route) == b) words = n;
          if (words > 0) begin
            exp_st_n[id][b][p] = words;
            rd_mask[id][b] |= group_mask(m.reg_idx, words);
            for (int i = 0; i < 8; i++) exp_st[id][b][p][i] = model_rf[b][(m.reg_idx+i)%64];
          end
        end
      end
      if (line.agu[p].valid) begin
        int b;
        b = (line.agu[p].op == AGU_MOVY) ? 1 : 0;
        exp_ag_v[id][p] = 1'b1;
        exp_ag[id][p] = model_rf[b][line.agu[p].xreg];
        rd_mask[id][b][line.agu[p].xreg] = 1'b1;
      end
    end

    // writes
    for (int b = 0; b < 2; b++) begin
      if (line.alu[b].valid && alu_n[b] > 0) begin
        rf_wr_t w;
        w       = '0;
        w.valid = 1'b1;
        w.file  = b ? RF_Y : RF_X;
        w.index = 8'(line.alu[b].rd);
        w.count = 4'(alu_n[b]);
        for (int i = 0; i < alu_n[b]; i++) w.data[i] = alu_res[b][i];
        exp_wr[id][b][exp_nwr[id][b]++] = w;
        wr_alu_mask[id][b] |= group_mask(line.alu[b].rd, alu_n[b]);
      end
      if (fl_we[b]) wr_alu_mask[id][b][FLAG_BIT] = 1'b1;
      if (line.mac[b].valid && mac_n[b] > 0) begin
        rf_wr_t w;
        w       = '0;
        w.valid = 1'b1;
        w.file  = b ? RF_Y : RF_X;
        w.index = 8'(line.mac[b].rd);
        w.count = 4'(mac_n[b]);
        for (int i = 0; i < mac_n[b]; i++) w.data[i] = mac_res[b][i];
        exp_wr[id][b][exp_nwr[id][b]++] = w;
        wr_long_mask[id][b] |= group_mask(line.mac[b].rd, mac_n[b]);
      end
      exp_fl_we[id][b] = fl_we[b];
      exp_fl[id][b]    = fl[b];
      if (line.shf[b].valid) begin
        rf_wr_t w;
        w       = '0;
        w.valid = 1'b1;
        w.file  = b ? RF_Y : RF_X;
        w.index = 8'(line.shf[b].rd);
        w.count = 4'(shf_n[b]);
        for (int i = 0; i < shf_n[b]; i++) w.data[i] = shf_res[b][i];
        exp_wr[id][b][exp_nwr[id][b]++] = w;
        wr_alu_mask[id][b] |= group_mask(line.shf[b].rd, shf_n[b]);
      end
    end
    for (int p = 0; p < 2; p++) begin
      mem_dec_t m;
      m = line.mem[p];
      if (m.valid && !m.store) begin
        int n;
        n = 1 << m.n;
        for (int b = 0; b < 2; b++) begin
          rf_wr_t w;
          int words, first;
          words = 0;
          first = 0;
          if (m.route == ROUTE_BCAST || int'(m.route) == b) words = n;
          if (m.route == ROUTE_SPLIT) begin
            words = n / 2;
            first = b ? n / 2 : 0;
          end
          if (words > 0) begin
            w       = '0;
            w.valid = 1'b1;
            w.file  = b ? RF_Y : RF_X;
            w.index = 8'(m.reg_idx);
            w.count = 4'(words);
            for (int i = 0; i < words; i++) w.data[i] = prog_ld[id][p][first+i];
            exp_wr[id][b][exp_nwr[id][b]++] = w;
            wr_ld_mask[id][b] |= group_mask(m.reg_idx, words);
          end
        end
      end
    end

    // commit into the model
    for (int b = 0; b < 2; b++) begin
      for (int e = 0; e < exp_nwr[id][b]; e++) begin
        for (int i = 0; i < exp_wr[id][b][e].count; i++) begin
          model_rf[b][(exp_wr[id][b][e].index+i)%64] = exp_wr[id][b][e].data[i];
        end
      end
      if (exp_fl_we[id][b]) model_flags[b] = exp_fl[id][b];
      for (int a = 0; a < 8; a++) if (acc_we[b][a]) model_acc[b][a] = acc_new[b][a];
    end
  endtask

  // a random legal line: no register or flag register written twice
  task automatic make_random_line(int id);
    dec_line_t line;
    int        mode;
    line       = '0;
    line.valid = 1'b1;
    line.pc    = 32'h0008_0000 + 32'(16 * id);

    mode       = $urandom_range(0, 9);
    if (mode < 8) begin
      alu_dec_t op;
      op = rand_alu();
      if (mode < 3) line.alu = '{op, op};
      else if (mode < 5) line.alu[0] = op;
      else if (mode < 7) line.alu[1] = op;
      else begin
        line.alu[0] = op;
        line.alu[1] = rand_alu();
      end
    end
    mode = $urandom_range(0, 9);
    if (mode < 7) begin
      shf_dec_t op;
      op = rand_shf();
      if (mode < 3) line.shf = '{op, op};
      else if (mode < 5) line.shf[0] = op;
      else line.shf[1] = op;
    end
    mode = $urandom_range(0, 9);
    if (mode < 4) begin
      mac_dec_t op;
      int n;
      op       = '0;
      op.valid = 1'b1;
      op.op    = $urandom_range(0, 1) ? MAC_MPY_SS : MAC_ACCRD_L;
      op.sz    = grp_size_e'($urandom_range(0, 2));
      n        = 1 << op.sz;
      if (op.op == MAC_MPY_SS) begin
        op.rd  = cb_idx_t'(2 * n * $urandom_range(0, 4 / n - 1));
        op.rs1 = rand_reg(n);
        op.rs2 = rand_reg(n);
      end else begin
        op.rd  = rand_reg(n);
        op.rs1 = cb_idx_t'(n * $urandom_range(0, 8 / n - 1));
      end
      if (mode < 2) line.mac = '{op, op};
      else line.mac[mode-2] = op;
    end
    for (int p = 0; p < 2; p++) begin
      mode = $urandom_range(0, 9);
      if (mode < 4) begin
        mem_dec_t m;
        int words;
        m           = '0;
        m.valid     = 1'b1;
        m.store     = mode == 3;
        m.route     = route_e'($urandom_range(0, m.store ? 2 : 3));
        m.n         = grp_size_e'($urandom_range(m.route == ROUTE_SPLIT ? 1 : 0, 3));
        words       = (m.route == ROUTE_SPLIT) ? (1 << m.n) / 2 : (1 << m.n);
        m.reg_idx   = rand_reg(words);
        line.mem[p] = m;
        for (int i = 0; i < 8; i++) prog_ld[id][p][i] = rand_word();
      end
      if ($urandom_range(0, 9) == 0) begin
        line.agu[p].valid = 1'b1;
        line.agu[p].op    = $urandom_range(0, 1) ? AGU_MOVY : AGU_MOVX;
        line.agu[p].xreg  = cb_idx_t'($urandom_range(0, 63));
      end
    end
    prog[id]         = line;
    prog_j[id]       = rand_word();
    prog_k[id]       = rand_word();
    prog_flag_rd[id] = $urandom_range(0, 2) == 0;
    drop_conflicts(id);
  endtask
  function automatic int unit_instrs(logic valid_x, logic valid_y, logic same);
    if (valid_x && valid_y) return same ? 1 : 2;
    return int'(valid_x) + int'(valid_y);
  endfunction

  function automatic int line_instrs(dec_line_t line);
    return unit_instrs(line.alu[0].valid, line.alu[1].valid, line.alu[0] == line.alu[1]) +
        unit_instrs(line.shf[0].valid, line.shf[1].valid, line.shf[0] == line.shf[1]) +
        unit_instrs(line.mac[0].valid, line.mac[1].valid, line.mac[0] == line.mac[1]) +
        int'(line.mem[0].valid) + int'(line.mem[1].valid) + int'(line.agu[0].valid) +
        int'(line.agu[1].valid);
  endfunction

  // at most four instructions, and no register written twice in a line
  task automatic drop_conflicts(int id);
    reg_mask_t seen[2];
    if (line_instrs(prog[id]) > 4) prog[id].agu = '0;
    if (line_instrs(prog[id]) > 4) prog[id].mem[1] = '0;
    if (line_instrs(prog[id]) > 4) prog[id].mem[0] = '0;
    if (line_instrs(prog[id]) > 4) prog[id].mac = '0;
    for (int b = 0; b < 2; b++) begin
      seen[b] = '0;
      if (prog[id].alu[b].valid && !(prog[id].alu[b].op inside {ALU_CMP_W, ALU_CMP_H, ALU_CMP_B,
                                                                ALU_CMPU_W, ALU_CMPU_H, ALU_CMPU_B})) begin
        int n;
        n = 1 << prog[id].alu[b].sz;
        if (prog[id].alu[b].op inside {ALU_ADDSUB_W, ALU_ADDSUBS_H}) n = 2 * n;
        seen[b] = group_mask(prog[id].alu[b].rd, n);
      end
      if (prog[id].shf[b].valid) begin
        int n;
        reg_mask_t m;
        n = 1 << prog[id].shf[b].sz;
        if (prog[id].shf[b].op inside {SHF_UNPKS, SHF_UNPKU}) n = 2 * n;
        m = group_mask(prog[id].shf[b].rd, n);
        if ((m & seen[b]) != '0) prog[id].shf[b].valid = 1'b0;
        else seen[b] |= m;
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (prog[id].mac[b].valid && prog[id].mac[b].op == MAC_ACCRD_L) begin
        reg_mask_t m;
        m = group_mask(prog[id].mac[b].rd, 1 << prog[id].mac[b].sz);
        if ((m & seen[b]) != '0) prog[id].mac[b].valid = 1'b0;
        else seen[b] |= m;
      end
    end
    for (int p = 0; p < 2; p++) begin
      mem_dec_t m;
      m = prog[id].mem[p];
      if (m.valid && !m.store) begin
        bit clash;
        reg_mask_t mask[2];
        int n;
        n = 1 << m.n;
        clash = 1'b0;
        for (int b = 0; b < 2; b++) begin
          mask[b] = '0;
          if (m.route == ROUTE_BCAST || int'(m.route) == b) mask[b] = group_mask(m.reg_idx, n);
          if (m.route == ROUTE_SPLIT) mask[b] = group_mask(m.reg_idx, n / 2);
          if ((mask[b] & seen[b]) != '0) clash = 1'b1;
        end
        if (clash) prog[id].mem[p].valid = 1'b0;
        else for (int b = 0; b < 2; b++) seen[b] |= mask[b];
      end
    end
  endtask

  function automatic alu_dec_t alu_op(alu_op_e op, grp_size_e sz, int rd, int rs1, int rs2,
                                      word_t imm);
    alu_dec_t d;
    d       = '0;
    d.valid = 1'b1;
    d.op    = op;
    d.sz    = sz;
    d.rd    = cb_idx_t'(rd);
    d.rs1   = cb_idx_t'(rs1);
    d.rs2   = cb_idx_t'(rs2);
    d.imm   = imm;
    return d;
  endfunction

  function automatic mem_dec_t mem_op(logic store, grp_size_e n, route_e route, int reg_idx);
    mem_dec_t m;
    m         = '0;
    m.valid   = 1'b1;
    m.store   = store;
    m.n       = n;
    m.route   = route;
    m.reg_idx = cb_idx_t'(reg_idx);
    return m;
  endfunction

  // dependent lines; stalls are scripted while lines 2 and 4 sit in E1
  task automatic make_directed_lines(int first);
    for (int i = 0; i < DIRECTED; i++) begin
      prog[first+i]         = '0;
      prog[first+i].valid   = 1'b1;
      prog_flag_rd[first+i] = 1'b0;
      prog_j[first+i]       = 32'h1234_5678;
      prog_k[first+i]       = 32'h9ABC_DEF0;
      for (int p = 0; p < 2; p++)
      for (int k = 0; k < 8; k++) prog_ld[first+i][p][k] = 32'(100 * p + k);
    end
    prog[first+0].alu[0] = alu_op(ALU_MOVI, SZ_SINGLE, 1, 0, 0, 32'd5);
    prog[first+1].alu[0] = alu_op(ALU_ADD_W, SZ_SINGLE, 2, 1, 1, '0);
    prog[first+2].alu[0] = alu_op(ALU_SUB_W, SZ_SINGLE, 3, 2, 1, '0);
    prog[first+3].mem[0] = mem_op(1'b0, SZ_QUAD, ROUTE_X, 4);
    prog[first+4].alu[0] = alu_op(ALU_ADD_W, SZ_SINGLE, 8, 4, 2, '0);
    prog[first+4].mem[1] = mem_op(1'b1, SZ_QUAD, ROUTE_X, 4);
    prog[first+5].alu = '{
        alu_op(ALU_MOVXY, SZ_PAIR, 10, 2, 0, '0),
        alu_op(ALU_MOVXY, SZ_PAIR, 10, 2, 0, '0)
    };
    prog[first+6].alu[0] = alu_op(ALU_CMP_W, SZ_SINGLE, 0, 8, 3, '0);
    prog[first+7].alu[1] = alu_op(ALU_ADDSUBS_H, SZ_PAIR, 12, 10, 10, '0);
    prog_flag_rd[first+7] = 1'b1;
  endtask

  function automatic mac_dec_t mac_op(mac_op_e op, grp_size_e sz, int rd, int rs1, int rs2);
    mac_dec_t m;
    m       = '0;
    m.valid = 1'b1;
    m.op    = op;
    m.sz    = sz;
    m.rd    = cb_idx_t'(rd);
    m.rs1   = cb_idx_t'(rs1);
    m.rs2   = cb_idx_t'(rs2);
    return m;
  endfunction

  // A late load in E4 freezes the pipeline while its reader sits in E1 three lines behind
  // it. The line in E2 may then wait as the load commits, holding the reader. The second line
  // of a group gives the reader an ALU result where it has one.
  task automatic make_late_lines(int first);
    for (int i = 0; i < LATE_DIRECTED; i++) begin
      prog[first+i]         = '0;
      prog[first+i].valid   = 1'b1;
      prog_flag_rd[first+i] = 1'b0;
      prog_j[first+i]       = 32'h0BAD_0000 + 32'(i);
      prog_k[first+i]       = 32'h0BAD_1000 + 32'(i);
      for (int p = 0; p < 2; p++)
      for (int k = 0; k < 8; k++)
      prog_ld[first+i][p][k] = 32'h1000_0000 * (p + 1) + 32'(16 * i + k);
    end

    // broadcast pair into X2, X3 and Y2, Y3, then two waits
    prog[first+0].mem[0] = mem_op(1'b0, SZ_PAIR, ROUTE_BCAST, 2);
    prog_late[first+0][0] = 1'b1;
    prog_refill[first+0] = 3;
    prog_wait[first+0] = 2;
    prog[first+1].alu[0] = alu_op(ALU_MOVI, SZ_SINGLE, 7, 0, 0, 32'h0000_0077);
    prog[first+3].alu[0] = alu_op(ALU_ADD_W, SZ_SINGLE, 5, 3, 7, '0);
    prog[first+3].alu[1] = alu_op(ALU_MOVXY, SZ_SINGLE, 10, 3, 0, '0);
    prog[first+3].mem[1] = mem_op(1'b1, SZ_PAIR, ROUTE_X, 2);
    prog[first+3].agu[0].valid = 1'b1;
    prog[first+3].agu[0].op = AGU_MOVX;
    prog[first+3].agu[0].xreg = cb_idx_t'(3);

    // X4 on port 1 beside a data-memory load into Y8 on port 0; the reader leaves as the
    // load commits
    prog[first+4].mem[0] = mem_op(1'b0, SZ_SINGLE, ROUTE_Y, 8);
    prog[first+4].mem[1] = mem_op(1'b0, SZ_SINGLE, ROUTE_X, 4);
    prog_late[first+4][1] = 1'b1;
    prog_refill[first+4] = 2;
    prog[first+7].alu[0] = alu_op(ALU_SUB_W, SZ_SINGLE, 8, 4, 3, '0);
    prog[first+7].alu[1] = alu_op(ALU_ADD_W, SZ_SINGLE, 9, 8, 8, '0);
    prog[first+7].shf[0] = '{
        valid: 1'b1,
        op: SHF_SHLI_W,
        sz: SZ_SINGLE,
        rd: cb_idx_t'(6),
        rs1: cb_idx_t'(4),
        rs2: cb_idx_t'(1)
    };
    prog[first+7].mem[0] = mem_op(1'b1, SZ_SINGLE, ROUTE_X, 4);

    // split quad into X16, X17 and Y16, Y17, then one wait
    prog[first+8].mem[1] = mem_op(1'b0, SZ_QUAD, ROUTE_SPLIT, 16);
    prog_late[first+8][1] = 1'b1;
    prog_refill[first+8] = 1;
    prog_wait[first+8] = 1;
    prog[first+9].alu[1] = alu_op(ALU_MOVI, SZ_SINGLE, 20, 0, 0, 32'h0000_0100);
    prog[first+11].alu[0] = alu_op(ALU_MOVXY, SZ_PAIR, 22, 16, 0, '0);
    prog[first+11].alu[1] = alu_op(ALU_ADDS_H, SZ_PAIR, 18, 16, 20, '0);
    prog[first+11].mem[0] = mem_op(1'b1, SZ_QUAD, ROUTE_SPLIT, 16);
    prog[first+11].agu[1].valid = 1'b1;
    prog[first+11].agu[1].op = AGU_MOVY;
    prog[first+11].agu[1].xreg = cb_idx_t'(17);

    // X24, X25 into a MAC and the third shifter operand, then three waits
    prog[first+12].mem[0] = mem_op(1'b0, SZ_PAIR, ROUTE_X, 24);
    prog_late[first+12][0] = 1'b1;
    prog_refill[first+12] = 4;
    prog_wait[first+12] = 3;
    prog[first+13].alu[0] = alu_op(ALU_MOVI, SZ_SINGLE, 26, 0, 0, 32'h5A5A_5A5A);
    prog[first+15].mac[0] = mac_op(MAC_MPY_SS, SZ_SINGLE, 0, 25, 24);
    prog[first+15].shf[0] = '{
        valid: 1'b1,
        op: SHF_BSEL,
        sz: SZ_SINGLE,
        rd: cb_idx_t'(26),
        rs1: cb_idx_t'(24),
        rs2: cb_idx_t'(25)
    };
    prog[first+16].mac[0] = mac_op(MAC_ACCRD_L, SZ_PAIR, 12, 0, 0);
  endtask

  // pipeline driver with its own scoreboard

  int stage[1:4];
  int next_issue;
  int committed;
  int e1_cycles;
  int commit_expect;

  int freeze_pct;
  int wait_pct;
  int kill_pct;
  int fault_pct;
  int hold_pct;
  bit scripted;

  // refill of the late loads of the line in E4, and the E2 waits that follow it
  int refill_line;
  int refill_left;
  int wait_left;
  int late_reads_held;
  int late_reads_left;
  // the youngest producer of each source decides: ALU class from E2 on,
  // loads from E3 on, MAC results only from E4
  function automatic bit ready(int id);
    for (int b = 0; b < 2; b++) begin
      reg_mask_t open;
      open = rd_mask[id][b];
      for (int s = 1; s <= 4; s++) begin
        if (stage[s] >= 0) begin
          reg_mask_t hit, slow;
          hit = open & (wr_alu_mask[stage[s]][b] | wr_ld_mask[stage[s]][b] | wr_long_mask[stage[s]][b]);
          slow = '0;
          if (s == 1)
            slow = wr_alu_mask[stage[s]][b] | wr_ld_mask[stage[s]][b] | wr_long_mask[stage[s]][b];
          else if (s == 2) slow = wr_ld_mask[stage[s]][b] | wr_long_mask[stage[s]][b];
          else if (s == 3) slow = wr_long_mask[stage[s]][b];
          if ((hit & slow) != '0) return 0;
          open &= ~hit;
        end
      end
    end
    return 1;
  endfunction

  task automatic check_commit(int id);
    for (int b = 0; b < 2; b++) begin
      bit used  [4];
      int found;
      found = 0;
      for (int e = 0; e < 4; e++) used[e] = 0;
      for (int s = 0; s < 4; s++) begin
        if (e4_wr[b][s].valid) begin
          bit match;
          match = 0;
          for (int e = 0; e < exp_nwr[id][b]; e++) begin
            if (!used[e] && exp_wr[id][b][e].index == e4_wr[b][s].index &&
                exp_wr[id][b][e].count == e4_wr[b][s].count && exp_wr[id][b][e].file == e4_wr[b][s].file) begin
              bit same;
              same = 1;
              for (int i = 0; i < exp_wr[id][b][e].count; i++) begin
                if (exp_wr[id][b][e].data[i] !== e4_wr[b][s].data[i]) same = 0;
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
                "line %0d block %0d write slot %0d index %0d count %0d data %h unexpected",
                id,
                b,
                s,
                e4_wr[b][s].index,
                e4_wr[b][s].count,
                e4_wr[b][s].data
                ));
          if (!match) begin
            for (int e = 0; e < exp_nwr[id][b]; e++) begin
              $display("  expected index %0d count %0d data %h", exp_wr[id][b][e].index,
                       exp_wr[id][b][e].count, exp_wr[id][b][e].data);
            end
          end
        end
      end
      check(found == exp_nwr[id][b], $sformatf(
            "line %0d block %0d has %0d writes, expected %0d", id, b, found, exp_nwr[id][b]));
      check(
          e4_flags_we[b] == exp_fl_we[id][b] && (!exp_fl_we[id][b] || e4_flags[b] == exp_fl[id][b]),
          $sformatf(
          "line %0d block %0d flags we %0b %b expected %0b %b",
          id,
          b,
          e4_flags_we[b],
          e4_flags[b],
          exp_fl_we[id][b],
          exp_fl[id][b]
          ));
    end
  endtask

  task automatic check_e1(int id);
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < exp_st_n[id][b][p]; i++) begin
          check(e1_st[b][p][i] === exp_st[id][b][p][i], $sformatf(
                "line %0d block %0d store port %0d word %0d %h expected %h",
                id,
                b,
                p,
                i,
                e1_st[b][p][i],
                exp_st[id][b][p][i]
                ));
        end
      end
      for (int i = 0; i < exp_xy_n[id][b]; i++) begin
        check(
            e1_xy[b][i] === exp_xy[id][b][i], $sformatf(
            "line %0d block %0d xy word %0d %h expected %h", id, b, i, e1_xy[b][i], exp_xy[id][b][i]
            ));
      end
      if (prog_flag_rd[id]) begin
        check(e1_flags[b] === exp_fl_pre[id][b], $sformatf(
              "line %0d block %0d e1 flags %b expected %b", id, b, e1_flags[b], exp_fl_pre[id][b]));
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (exp_ag_v[id][p]) begin
        int b;
        b = (prog[id].agu[p].op == AGU_MOVY) ? 1 : 0;
        check(e1_ag[b][p] === exp_ag[id][p], $sformatf(
              "line %0d ag port %0d %h expected %h", id, p, e1_ag[b][p], exp_ag[id][p]));
      end
    end
  endtask

  task automatic drive_idle();
    ctrl     = '0;
    is_issue = 1'b0;
    is_line  = '0;
    e4_ld    = '0;
    e1_j     = '0;
    e1_k     = '0;
    dbg_req  = '0;
  endtask

  // runs prog[first .. last) through the pipeline
  task automatic run(int first, int last);
    int cycles;
    for (int s = 1; s <= 4; s++) stage[s] = -1;
    next_issue  = first;
    committed   = first;
    e1_cycles   = 0;
    cycles      = 0;
    refill_line = -1;
    refill_left = 0;
    wait_left   = 0;
    while (committed < last && cycles < 40 * (last - first) + 100) begin
      bit freeze, wait_e2, fault, hold, issue, adv, commit, refill;
      logic [2:0] kill;
      int oldest_killed;

      @(negedge clk);
      cycles++;

      // stalls, kills and faults
      freeze  = $urandom_range(0, 99) < freeze_pct;
      wait_e2 = $urandom_range(0, 99) < wait_pct;
      kill    = '0;
      fault   = 1'b0;
      if (scripted) begin
        freeze  = 1'b0;
        wait_e2 = 1'b0;
        if (stage[1] == first + 2 && e1_cycles < 3) wait_e2 = 1'b1;
        else if (stage[1] == first + 2 && e1_cycles < 5) freeze = 1'b1;
        if (stage[1] == first + 4 && e1_cycles < 1) freeze = 1'b1;
        else if (stage[1] == first + 4 && e1_cycles < 3) wait_e2 = 1'b1;
      end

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
        kill = 3'($urandom_range(1, 3)) == 3'd1 ? 3'b001 : ($urandom_range(0, 1) ? 3'b011 : 3'b111);
      end
      commit        = stage[4] >= 0 && !freeze && !fault;
      adv           = !freeze && !wait_e2;
      // a ready line is also held in IS at random, as by an interlock of the other
      // block, while its producers move on
      hold          = $urandom_range(0, 99) < hold_pct;
      issue         = adv && kill == '0 && next_issue < last && ready(next_issue) && !hold;

      ctrl.freeze   = freeze;
      ctrl.e2_wait  = wait_e2;
      ctrl.is_stall = !issue;
      ctrl.kill     = kill;
      ctrl.commit   = commit;
      is_issue      = issue;
      is_line       = (next_issue < last) ? prog[next_issue] : '0;
      e1_j          = (stage[1] >= 0) ? prog_j[stage[1]] : 32'hDEAD_0001;
      e1_k          = (stage[1] >= 0) ? prog_k[stage[1]] : 32'hDEAD_0002;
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

      // E1 values are checked once every load they depend on has its data
      #1;
      if (stage[1] >= 0 && !refill) check_e1(stage[1]);
      if (stage[1] >= 0 && stage[4] == refill_line && !refill && !fault) begin
        bit reads;
        reads = 1'b0;
        for (int b = 0; b < 2; b++) begin
          if ((rd_mask[stage[1]][b] & wr_ld_mask[stage[4]][b]) != '0) reads = 1'b1;
        end
        if (reads && wait_e2) late_reads_held++;
        if (reads && adv && kill == '0) late_reads_left++;
      end
      if (commit) begin
        check(stage[4] == committed, $sformatf(
              "commit order: line %0d, expected %0d", stage[4], committed));
        check_commit(stage[4]);
        committed++;
      end

      @(posedge clk);
      #1;

      // the driver's copy of the stage registers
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
        e1_cycles = (n1 >= 0 && n1 == stage[1]) ? e1_cycles + 1 : 0;
        stage[1]  = n1;
        stage[2]  = n2;
        stage[3]  = n3;
        stage[4]  = n4;
      end
      if (issue) next_issue++;
      if (oldest_killed >= 0) next_issue = oldest_killed;
    end
    check(committed == last, $sformatf(
          "only %0d of %0d lines committed", committed - first, last - first));
    drive_idle();
    repeat (6) @(posedge clk);
  endtask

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

  task automatic check_final_state();
    word_t value;
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < 64; r++) begin
        dbg_read(b ? DREG_Y : DREG_X, r, value);
        check(value === model_rf[b][r], $sformatf(
              "final block %0d register %0d %h expected %h", b, r, value, model_rf[b][r]));
      end
    end
  endtask
  task automatic init_state();
    for (int b = 0; b < 2; b++) begin
      for (int a = 0; a < 8; a++) begin
        model_acc[b][a] = {8'($urandom), rand_word()};
        dbg_write(b ? DREG_YA : DREG_XA, a, model_acc[b][a][31:0]);
        dbg_write(b ? DREG_YA : DREG_XA, 8 + a, word_t'(model_acc[b][a][39:32]));
      end
    end
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < 64; r++) begin
        model_rf[b][r] = rand_word();
        dbg_write(b ? DREG_Y : DREG_X, r, model_rf[b][r]);
      end
    end
  endtask

  // accumulator debug path: low word at index 0-7, bits 39:32 at 8-15
  task automatic check_acc_debug();
    word_t value;
    dbg_write(DREG_XA, 3, 32'h1234_5678);
    dbg_write(DREG_XA, 11, 32'h0000_00AB);
    dbg_write(DREG_YA, 5, 32'hCAFE_F00D);
    dbg_read(DREG_XA, 3, value);
    check(value == 32'h1234_5678, $sformatf("XA3 low %h", value));
    dbg_read(DREG_XA, 11, value);
    check(value == 32'h0000_00AB, $sformatf("XA3 high %h", value));
    dbg_read(DREG_YA, 5, value);
    check(value == 32'hCAFE_F00D, $sformatf("YA5 low %h", value));
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    init_state();
    for (int b = 0; b < 2; b++) model_flags[b] = '0;
    for (int i = 0; i < MAX_LINES; i++) begin
      prog_late[i]   = '{1'b0, 1'b0};
      prog_refill[i] = 0;
      prog_wait[i]   = 0;
    end

    // directed: dependent lines with scripted E2 waits and freezes
    make_directed_lines(0);
    for (int i = 0; i < DIRECTED; i++) finish_line(i);
    scripted   = 1'b1;
    freeze_pct = 0;
    wait_pct   = 0;
    kill_pct   = 0;
    fault_pct  = 0;
    hold_pct   = 0;
    run(0, DIRECTED);
    scripted = 1'b0;
    check_final_state();

    // random lines in three stall regimes
    for (int i = DIRECTED; i < LATE_FIRST; i++) begin
      make_random_line(i);
      finish_line(i);
    end
    run(DIRECTED, DIRECTED + LINES / 3);
    freeze_pct = 15;
    wait_pct   = 25;
    hold_pct   = 20;
    run(DIRECTED + LINES / 3, DIRECTED + 2 * LINES / 3);
    kill_pct  = 40;
    fault_pct = 40;
    run(DIRECTED + 2 * LINES / 3, LATE_FIRST);
    check_final_state();

    // late loads: the directed groups, three of them held by waits as the load commits
    make_late_lines(LATE_FIRST);
    for (int i = LATE_FIRST; i < LATE_FIRST + LATE_DIRECTED; i++) finish_line(i);
    freeze_pct      = 0;
    wait_pct        = 0;
    kill_pct        = 0;
    fault_pct       = 0;
    hold_pct        = 0;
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
    hold_pct        = 10;
    kill_pct        = 10;
    fault_pct       = 10;
    late_reads_held = 0;
    late_reads_left = 0;
    run(LATE_FIRST + LATE_DIRECTED, MAX_LINES);
    $display("late loads: %0d readers held and %0d leaving at the load's commit", late_reads_held,
             late_reads_left);
    check(late_reads_held >= 20 && late_reads_left >= 20, "too few readers of late loads");
    check_final_state();
    check_acc_debug();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cblock failed");
    $finish;
  end

endmodule
