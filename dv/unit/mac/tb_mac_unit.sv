`timescale 1ns / 1ps

module tb_mac_unit;

  import smg_pkg::*;

  parameter bit FPU_EN = 1'b1;

  localparam int unsigned MAX_MESSAGES = 20;

  // operations and expected results

  typedef struct {
    logic      from_vector;
    mac_dec_t  op;
    fp_rm_e    rm;
    quad_t     a;
    quad_t     b;
    quad_t     c;
    quad_t     fp_result;
    fp_flags_t fp_flags;
    flags_t    fp_cmp;
    int        line;
  } txn_t;

  typedef struct {
    logic      rf_we;
    quad_t     data;
    logic      flags_we;
    flags_t    flags;
    fp_flags_t fflags;
    acc_wr_t   acc;
    int        fma_ops;
    int        hfma_ops;
    int        mac_ops;
  } expect_t;

  // vector classes, for the tally of checked vectors
  typedef enum int {
    VC_SINGLE,
    VC_PACKED_HF,
    VC_PACKED_BF,
    VC_WIDE_HF,
    VC_WIDE_BF,
    VC_HALF_CMP,
    VC_TO_HALF,
    VC_TO_SINGLE,
    VC_NUM
  } vector_class_e;

  txn_t txns[$];
  int pending[$];

  int passed = 0;
  int failed = 0;
  int messages = 0;
  int vector_count = 0;
  int committed_vectors = 0;
  int committed_int = 0;
  int class_count[VC_NUM] = '{default: 0};
  string class_name[VC_NUM] = '{
      "binary32",
      "FP16 packed",
      "BF16 packed",
      "FP16 widening FMA",
      "BF16 widening FMA",
      "half compare",
      "to half",
      "to binary32"
  };

  // DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  pipe_ctrl_t ctrl;
  logic e1_valid;
  mac_dec_t e1_op;
  quad_t e1_a;
  quad_t e1_b;
  quad_t e1_c;
  fp_rm_e e1_rm;
  logic e4_rf_we;
  cb_idx_t e4_rd;
  grp_size_e e4_sz;
  quad_t e4_data;
  logic e4_flags_we;
  flags_t e4_flags;
  fp_flags_t e4_fflags;
  acc_wr_t e4_acc;
  logic [2:0] e4_fma_ops;
  logic [3:0] e4_hfma_ops;
  logic [3:0] e4_mac_ops;
  acc_t [ACC_NUM-1:0] acc;
  logic dbg_acc_we;
  logic [2:0] dbg_acc_idx;
  acc_t dbg_acc_data;

  always #5 clk = !clk;

  smg_mac_unit #(
      .FPU_EN(FPU_EN)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctrl_i        (ctrl),
      .e1_valid_i    (e1_valid),
      .e1_op_i       (e1_op),
      .e1_ctl_i      (smg_mac_pkg::mac_decode(e1_op)),
      .e1_a_i        (e1_a),
      .e1_b_i        (e1_b),
      .e1_c_i        (e1_c),
      .e1_rm_i       (e1_rm),
      .e4_rf_we_o    (e4_rf_we),
      .e4_rd_o       (e4_rd),
      .e4_sz_o       (e4_sz),
      .e4_data_o     (e4_data),
      .e4_flags_we_o (e4_flags_we),
      .e4_flags_o    (e4_flags),
      .e4_fflags_o   (e4_fflags),
      .e4_acc_o      (e4_acc),
      .e4_fma_ops_o  (e4_fma_ops),
      .e4_hfma_ops_o (e4_hfma_ops),
      .e4_mac_ops_o  (e4_mac_ops),
      .acc_o         (acc),
      .dbg_acc_we_i  (dbg_acc_we),
      .dbg_acc_idx_i (dbg_acc_idx),
      .dbg_acc_data_i(dbg_acc_data)
  );

  // reference model of the accumulator operations

  acc_t model_acc[ACC_NUM];

  function automatic longint sext(longint value, int width);
    return (value << (64 - width)) >>> (64 - width);
  endfunction

  function automatic longint half_of(word_t w, int index);
    return longint'(w >> (16 * index)) & 64'hFFFF;
  endfunction

  function automatic longint saturate(longint value, int width);
    longint top = (64'sd1 <<< (width - 1)) - 1;
    longint bottom = -(64'sd1 <<< (width - 1));
    if (value > top) return top;
    if (value < bottom) return bottom;
    return value;
  endfunction

  function automatic int words_of(grp_size_e sz);
    return 1 << sz;
  endfunction

  function automatic bit is_fp(mac_op_e op);
    return op <= MAC_QTOF || op >= MAC_FADD_HF;
  endfunction

  function automatic vector_class_e vector_class(mac_op_e op);
    if (op <= MAC_QTOF) return VC_SINGLE;
    if (op <= MAC_FNEG_HF) return VC_PACKED_HF;
    if (op <= MAC_FNEG_BF) return VC_PACKED_BF;
    if (op <= MAC_FMSW_B_HF_H1) return VC_WIDE_HF;
    if (op <= MAC_FMSW_B_BF_H1) return VC_WIDE_BF;
    if (op <= MAC_FCMP_BF) return VC_HALF_CMP;
    if (op <= MAC_FCVT_BF_S) return VC_TO_HALF;
    return VC_TO_SINGLE;
  endfunction

  // mode (MPY, MAC, MSU), format (SS, UU, Q) and coefficient (lane, L, H) of a 16-bit MAC form
  function automatic void mac_form(mac_op_e op, output int mode, output int format,
                                   output int coef);
    int index = int'(op) - int'(MAC_MPY_SS);
    coef = 0;
    while (index >= 9) begin
      index -= 9;
      coef++;
    end
    format = 0;
    while (index >= 3) begin
      index -= 3;
      format++;
    end
    mode = index;
  endfunction

  function automatic expect_t model_expect(txn_t t);
    expect_t e;
    acc_t next[ACC_NUM];
    int n = words_of(t.op.sz);
    int base;
    mac_op_e op = t.op.op;

    e = '{default: '0};
    foreach (next[i]) next[i] = model_acc[i];

    if (is_fp(op)) begin
      e.flags_we = op inside {MAC_FCMP, MAC_FCMP_HF, MAC_FCMP_BF};
      e.rf_we = !e.flags_we;
      e.data = t.fp_result;
      e.fflags = t.fp_flags;
      e.flags = t.fp_cmp;
      if (op inside {MAC_FMUL, MAC_FMA, MAC_FMS, MAC_FNMA, MAC_FNMS, MAC_FMUL_B, MAC_FMA_B,
                     MAC_FMS_B, MAC_FNMA_B, MAC_FNMS_B, [MAC_FMAW_HF_H0 : MAC_FMSW_B_BF_H1]})
        e.fma_ops = n;
      if (op inside {[MAC_FMUL_HF : MAC_FNMS_B_HF], [MAC_FMUL_BF : MAC_FNMS_B_BF]})
        e.hfma_ops = 2 * n;
      return e;
    end

    if (op >= MAC_MPY_SS && op <= MAC_MSUH_Q) begin
      int mode, format, coef;
      mac_form(op, mode, format, coef);
      base = int'(t.op.rd[2:0]);
      for (int j = 0; j < 2 * n; j++) begin
        longint x = half_of(t.a[j/2], j % 2);
        longint y;
        longint p;
        int index = (base + j) % ACC_NUM;
        if (coef == 0) y = half_of(t.b[j/2], j % 2);
        else y = half_of(t.b[0], coef - 1);
        if (format == 1) p = x * y;
        else p = sext(x, 16) * sext(y, 16);
        if (format == 2) p = 2 * p;
        if (mode == 0) next[index] = acc_t'(p);
        else if (mode == 1) next[index] = acc_t'(longint'(model_acc[index]) + p);
        else next[index] = acc_t'(longint'(model_acc[index]) - p);
        e.acc.mask[index] = 1'b1;
      end
      e.mac_ops = 2 * n;
    end else if (op >= MAC_CMPY && op <= MAC_CMSUJ) begin
      bit conj = op >= MAC_CMPYJ;
      int mode = (int'(op) - int'(MAC_CMPY)) % 3;
      base = int'(t.op.rd[2:0]);
      for (int k = 0; k < n; k++) begin
        longint ar = sext(half_of(t.a[k], 0), 16);
        longint ai = sext(half_of(t.a[k], 1), 16);
        longint br = sext(half_of(t.b[k], 0), 16);
        longint bi = sext(half_of(t.b[k], 1), 16);
        longint re = conj ? 2 * (ar * br + ai * bi) : 2 * (ar * br - ai * bi);
        longint im = conj ? 2 * (ai * br - ar * bi) : 2 * (ar * bi + ai * br);
        int ire = (base + 2 * k) % ACC_NUM;
        int iim = (base + 2 * k + 1) % ACC_NUM;
        if (mode == 0) begin
          next[ire] = acc_t'(re);
          next[iim] = acc_t'(im);
        end else if (mode == 1) begin
          next[ire] = acc_t'(longint'(model_acc[ire]) + re);
          next[iim] = acc_t'(longint'(model_acc[iim]) + im);
        end else begin
          next[ire] = acc_t'(longint'(model_acc[ire]) - re);
          next[iim] = acc_t'(longint'(model_acc[iim]) - im);
        end
        e.acc.mask[ire] = 1'b1;
        e.acc.mask[iim] = 1'b1;
      end
      e.mac_ops = 4 * n;
    end else if (op == MAC_ACCWR) begin
      base = int'(t.op.rd[2:0]);
      for (int k = 0; k < n; k++) begin
        int index = (base + k) % ACC_NUM;
        next[index] = {t.b[k][7:0], t.a[k]};
        e.acc.mask[index] = 1'b1;
      end
    end else begin
      base = int'(t.op.rs1[2:0]);
      e.rf_we = 1'b1;
      for (int k = 0; k < n; k++) begin
        if (op inside {MAC_EXTR_H, MAC_EXTT_H}) begin
          for (int h = 0; h < 2; h++) begin
            longint v = sext(longint'(model_acc[(base+2*k+h)%ACC_NUM]), 40);
            if (op == MAC_EXTR_H) v = v + 32768;
            v = saturate(v >>> 16, 16);
            e.data[k][16*h+:16] = v[15:0];
          end
        end else begin
          longint v = sext(longint'(model_acc[(base+k)%ACC_NUM]), 40);
          if (op == MAC_EXTS_W) e.data[k] = word_t'(saturate(v, 32));
          else if (op == MAC_ACCRD_L) e.data[k] = word_t'(v);
          else e.data[k] = word_t'(v >>> 32);
        end
      end
    end

    for (int i = 0; i < ACC_NUM; i++) e.acc.data[i] = e.acc.mask[i] ? next[i] : '0;
    return e;
  endfunction

  function automatic void model_commit(expect_t e);
    for (int i = 0; i < ACC_NUM; i++) if (e.acc.mask[i]) model_acc[i] = e.acc.data[i];
  endfunction

  // stimulus

  function automatic word_t random_half_pair();
    word_t w;
    for (int h = 0; h < 2; h++) begin
      unique case ($urandom_range(
          7
      ))
        0: w[16*h+:16] = 16'h8000;
        1: w[16*h+:16] = 16'h7FFF;
        2: w[16*h+:16] = 16'hFFFF;
        3: w[16*h+:16] = 16'h0000;
        default: w[16*h+:16] = 16'($urandom);
      endcase
    end
    return w;
  endfunction

  function automatic acc_t random_acc_value();
    longint v;
    unique case ($urandom_range(
        7
    ))
      0: v = (64'sd1 <<< 39) - 1 - longint'($urandom_range(65536));
      1: v = -(64'sd1 <<< 39) + longint'($urandom_range(65536));
      2: v = (64'sd1 <<< 31) - 2 + longint'($urandom_range(3));
      3: v = -(64'sd1 <<< 31) - 1 + longint'($urandom_range(3));
      4:
      v = (longint'($urandom_range(65535)) - 32768) * 65536 + 32767 + longint'($urandom_range(2));
      5: v = longint'(32'sh7FFF_0000 + $urandom_range(65535)) + ($urandom_range(1) ? 0 : 32768);
      default: v = {$urandom, $urandom};
    endcase
    return acc_t'(v);
  endfunction

  mac_op_e last_int_op = MAC_MAC_SS;
  logic [2:0] last_base = '0;

  function automatic txn_t empty_txn();
    txn_t t;
    t.from_vector = 1'b0;
    t.op = '0;
    t.rm = RM_RNE;
    t.a = '0;
    t.b = '0;
    t.c = '0;
    t.fp_result = '0;
    t.fp_flags = '0;
    t.fp_cmp = '0;
    t.line = -1;
    return t;
  endfunction

  function automatic txn_t random_int_txn();
    txn_t t;
    int n;
    int lanes;
    mac_op_e op;
    int roll = $urandom_range(99);

    t = empty_txn();
    if (roll < 35) op = last_int_op;
    else if (roll < 65) op = mac_op_e'($urandom_range(int'(MAC_MSUH_Q), int'(MAC_MPY_SS)));
    else if (roll < 77) op = mac_op_e'($urandom_range(int'(MAC_CMSUJ), int'(MAC_CMPY)));
    else if (roll < 92) begin
      unique case ($urandom_range(
          4
      ))
        0: op = MAC_EXTR_H;
        1: op = MAC_EXTT_H;
        2: op = MAC_EXTS_W;
        3: op = MAC_ACCRD_L;
        default: op = MAC_ACCRD_H;
      endcase
    end else op = MAC_ACCWR;
    if (!(op inside {MAC_EXTR_H, MAC_EXTT_H, MAC_EXTS_W, MAC_ACCRD_L, MAC_ACCRD_H, MAC_ACCWR}))
      last_int_op = op;

    t.op.op = op;
    if (op >= MAC_CMPY && op <= MAC_CMSUJ) t.op.sz = grp_size_e'($urandom_range(1));
    else t.op.sz = grp_size_e'($urandom_range(2));
    n = words_of(t.op.sz);
    lanes = (op inside {MAC_EXTS_W, MAC_ACCRD_L, MAC_ACCRD_H, MAC_ACCWR}) ? n : 2 * n;

    // accumulators aligned to the lane count, reused often to chain accumulation
    if ($urandom_range(99) < 60) t.op.rd = {3'b000, last_base & ~3'(lanes - 1)};
    else t.op.rd = {3'b000, 3'($urandom) & ~3'(lanes - 1)};
    t.op.rs1 = {3'($urandom), t.op.rd[2:0]};
    if (op inside {MAC_EXTR_H, MAC_EXTT_H, MAC_EXTS_W, MAC_ACCRD_L, MAC_ACCRD_H}) begin
      t.op.rd = cb_idx_t'($urandom);
    end
    t.op.rs2  = cb_idx_t'($urandom);
    last_base = t.op.rd[2:0];

    for (int k = 0; k < 4; k++) begin
      t.a[k] = random_half_pair();
      t.b[k] = random_half_pair();
      t.c[k] = $urandom;
    end
    if (op == MAC_ACCWR) begin
      for (int k = 0; k < 4; k++) begin
        acc_t v = random_acc_value();
        t.a[k] = v[31:0];
        t.b[k] = {24'($urandom), v[39:32]};
      end
    end
    t.rm   = fp_rm_e'($urandom_range(4));
    t.line = -1;
    return t;
  endfunction

  task automatic load_vectors(string path);
    int fd;
    string text;
    int got;
    int line = 0;
    logic [31:0] field[21];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: vector file %s cannot be opened", path);
      failed++;
      return;
    end
    while (!$feof(
        fd
    )) begin
      text = "";
      void'($fgets(text, fd));
      line++;
      if (text.len() < 2 || text[0] == "#") continue;
      got = $sscanf(
          text,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8],
          field[9],
          field[10],
          field[11],
          field[12],
          field[13],
          field[14],
          field[15],
          field[16],
          field[17],
          field[18],
          field[19],
          field[20]
      );
      if (got != 21) begin
        $display("FAIL: %s line %0d has %0d fields", path, line, got);
        failed++;
        continue;
      end
      begin
        txn_t t;
        t = empty_txn();
        t.from_vector = 1'b1;
        t.op.op = mac_op_e'(field[0][6:0]);
        if (!is_fp(t.op.op) || field[0] > 32'h7F) begin
          $display("FAIL: %s line %0d holds op %h, not an FP operation", path, line, field[0]);
          failed++;
          continue;
        end
        t.rm = fp_rm_e'(field[1][2:0]);
        t.op.sz = grp_size_e'(field[2][1:0]);
        t.op.rd = cb_idx_t'($urandom);
        t.op.rs1 = cb_idx_t'($urandom);
        t.op.rs2 = cb_idx_t'($urandom);
        for (int k = 0; k < 4; k++) begin
          t.a[k] = field[3+k];
          t.b[k] = field[7+k];
          t.c[k] = field[11+k];
          t.fp_result[k] = field[15+k];
        end
        t.fp_flags = fp_flags_t'(field[19][4:0]);
        t.fp_cmp = flags_t'(field[20][3:0]);
        t.line = line;
        txns.push_back(t);
        vector_count++;
      end
    end
    $fclose(fd);
    if (vector_count == 0) begin
      $display("FAIL: vector file %s holds no vectors", path);
      failed++;
    end
  endtask

  // pipeline driver with a shadow of the stage occupancy

  int slot[4] = '{-1, -1, -1, -1};
  bit mismatch[int];
  int stall_freeze = 0;
  int stall_wait = 0;
  int faults = 0;
  int kills = 0;
  int forwards = 0;
  int resets = 0;
  bit rst_n_q = 1'b0;

  function automatic string describe(int index);
    txn_t t = txns[index];
    return $sformatf(
        "#%0d %s sz=%0d rd=%0d rs1=%0d rm=%0d line=%0d",
        index,
        t.op.op.name(),
        t.op.sz,
        t.op.rd,
        t.op.rs1,
        t.rm,
        t.line
    );
  endfunction

  function automatic string operands(int index);
    txn_t  t = txns[index];
    string text = "";
    for (int k = 0; k < words_of(t.op.sz); k++) begin
      text = {text, $sformatf(" a%0d %h b%0d %h c%0d %h", k, t.a[k], k, t.b[k], k, t.c[k])};
    end
    return text;
  endfunction

  // a frozen op is checked in E4 every cycle, and each of its mismatches is shown once
  bit shown[string];

  function automatic void report(int index, string what);
    string key = $sformatf("%0d %s", index, what);
    mismatch[index] = 1'b1;
    if (shown.exists(key)) return;
    shown[key] = 1'b1;
    if (messages < MAX_MESSAGES) begin
      $display("MISMATCH %s: %s", describe(index), what);
      $display("  operands%s", operands(index));
    end
    messages++;
  endfunction

  // outputs of E4 against the model, every cycle E4 is occupied
  function automatic void check_e4();
    expect_t e;
    int n;
    if (slot[3] < 0) begin
      if (e4_rf_we || e4_flags_we || e4_acc.mask != '0 || e4_fma_ops != '0 ||
          e4_hfma_ops != '0 || e4_mac_ops != '0 || e4_fflags != '0) begin
        if (messages < MAX_MESSAGES) $display("MISMATCH: E4 empty but outputs active");
        messages++;
        failed++;
      end
      return;
    end
    e = model_expect(txns[slot[3]]);
    n = words_of(txns[slot[3]].op.sz);
    if (e4_rf_we !== e.rf_we) report(slot[3], $sformatf("rf_we %b", e4_rf_we));
    if (e.rf_we && (e4_rd !== txns[slot[3]].op.rd || e4_sz !== txns[slot[3]].op.sz))
      report(slot[3], $sformatf("rd %0d sz %0d", e4_rd, e4_sz));
    if (e.rf_we) begin
      for (int k = 0; k < n; k++) begin
        if (e4_data[k] !== e.data[k])
          report(slot[3], $sformatf("word %0d %h expected %h", k, e4_data[k], e.data[k]));
      end
    end
    if (e4_flags_we !== e.flags_we) report(slot[3], $sformatf("flags_we %b", e4_flags_we));
    if (e.flags_we && e4_flags !== e.flags)
      report(slot[3], $sformatf("flags %b expected %b", e4_flags, e.flags));
    if (e4_fflags !== e.fflags)
      report(slot[3], $sformatf("fflags %b expected %b", e4_fflags, e.fflags));
    if (e4_acc.mask !== e.acc.mask)
      report(slot[3], $sformatf("acc mask %b expected %b", e4_acc.mask, e.acc.mask));
    for (int i = 0; i < ACC_NUM; i++) begin
      if (e.acc.mask[i] && e4_acc.data[i] !== e.acc.data[i])
        report(slot[3], $sformatf("acc %0d %h expected %h", i, e4_acc.data[i], e.acc.data[i]));
    end
    if (int'(e4_fma_ops) != e.fma_ops || int'(e4_hfma_ops) != e.hfma_ops ||
        int'(e4_mac_ops) != e.mac_ops)
      report(slot[3], $sformatf(
             "counts fma %0d hfma %0d mac %0d expected %0d %0d %0d",
             e4_fma_ops,
             e4_hfma_ops,
             e4_mac_ops,
             e.fma_ops,
             e.hfma_ops,
             e.mac_ops
             ));
  endfunction

  function automatic void check_acc();
    for (int i = 0; i < ACC_NUM; i++) begin
      if (acc[i] !== model_acc[i]) begin
        if (messages < MAX_MESSAGES)
          $display("MISMATCH: accumulator %0d %h expected %h", i, acc[i], model_acc[i]);
        messages++;
        failed++;
      end
    end
  endfunction

  function automatic void drive_e1();
    if (slot[0] >= 0) begin
      txn_t t = txns[slot[0]];
      e1_valid = 1'b1;
      e1_op = t.op;
      e1_a = t.a;
      e1_b = t.b;
      e1_c = t.c;
      e1_rm = t.rm;
    end else begin
      e1_valid = 1'b0;
      e1_op = mac_dec_t'({$urandom, $urandom});
      e1_a = {$urandom, $urandom, $urandom, $urandom};
      e1_b = {$urandom, $urandom, $urandom, $urandom};
      e1_c = {$urandom, $urandom, $urandom, $urandom};
      e1_rm = fp_rm_e'($urandom_range(4));
    end
  endfunction

  // stall pressure varies by phase: none, light, heavy
  int pressure = 1;

  task automatic run_stream();
    int cycles = 0;
    int idle = 0;
    while ((pending.size() > 0 || slot[0] >= 0 || slot[1] >= 0 || slot[2] >= 0 ||
            slot[3] >= 0) && idle < 1000) begin
      int requeue[$];
      bit advance;
      bit fault = 1'b0;

      @(negedge clk);
      cycles++;
      if (cycles % 2000 == 0) pressure = $urandom_range(2);
      check_e4();
      check_acc();

      // reset in mid-traffic: uncommitted ops run again and the accumulators clear
      if (cycles % 7919 == 0) begin
        rst_n = 1'b0;
        resets++;
        for (int s = 3; s >= 0; s--) if (slot[s] >= 0) requeue.push_back(slot[s]);
        for (int i = requeue.size() - 1; i >= 0; i--) pending.push_front(requeue[i]);
        requeue.delete();
        foreach (slot[s]) slot[s] = -1;
        foreach (model_acc[i]) model_acc[i] = '0;
        ctrl = '0;
        slot[0] = -1;
        drive_e1();
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n   = 1'b1;
        rst_n_q = 1'b0;
        check_e4();
        check_acc();
      end

      // fill E1, always in the first cycle after a reset
      if (slot[0] < 0 && pending.size() > 0 && (!rst_n_q || $urandom_range(
              99
          ) < (pressure == 2 ? 60 : 90)))
        slot[0] = pending.pop_front();
      rst_n_q = 1'b1;

      // pipeline control for the coming edge
      ctrl = '0;
      if (pressure > 0) begin
        ctrl.freeze  = $urandom_range(99) < (pressure == 2 ? 20 : 6);
        ctrl.e2_wait = $urandom_range(99) < (pressure == 2 ? 20 : 6);
        if (!ctrl.freeze && slot[3] >= 0 && $urandom_range(199) < pressure) fault = 1'b1;
        if (!fault && $urandom_range(99) < 2 * pressure) begin
          unique case ($urandom_range(
              2
          ))
            0: ctrl.kill = 3'b001;
            1: ctrl.kill = 3'b011;
            default: ctrl.kill = 3'b111;
          endcase
        end
      end
      if (fault) ctrl.kill = 3'b111;
      if (!ctrl.freeze) ctrl.commit = slot[3] >= 0 ? !fault : $urandom_range(1);
      ctrl.is_stall = ctrl.freeze || ctrl.e2_wait;
      stall_freeze += ctrl.freeze;
      stall_wait += ctrl.e2_wait && !ctrl.freeze;
      kills += ctrl.kill != '0;
      faults += fault;
      if (slot[2] >= 0 && slot[3] >= 0 && (model_expect(
              txns[slot[2]]
          ).acc.mask & model_expect(
              txns[slot[3]]
          ).acc.mask) != '0)
        forwards++;
      drive_e1();

      dbg_acc_we = 1'b0;
      if (slot[0] < 0 && slot[1] < 0 && slot[2] < 0 && slot[3] < 0 && ctrl.commit == 1'b0 &&
          $urandom_range(
              99
          ) < 10) begin
        dbg_acc_we = 1'b1;
        dbg_acc_idx = 3'($urandom);
        dbg_acc_data = random_acc_value();
        model_acc[dbg_acc_idx] = dbg_acc_data;
      end

      // commit of the E4 op
      if (!ctrl.freeze && slot[3] >= 0) begin
        if (ctrl.commit) begin
          model_commit(model_expect(txns[slot[3]]));
          if (mismatch.exists(slot[3])) failed++;
          else passed++;
          if (txns[slot[3]].from_vector) begin
            committed_vectors++;
            class_count[vector_class(txns[slot[3]].op.op)]++;
          end else committed_int++;
        end else begin
          requeue.push_back(slot[3]);
          mismatch.delete(slot[3]);
        end
      end

      // stage occupancy after the edge; killed ops run again in program order
      advance = !ctrl.freeze && !ctrl.e2_wait;
      for (int s = 2; s >= 0; s--) begin
        if (ctrl.kill[s] && slot[s] >= 0) begin
          requeue.push_back(slot[s]);
          slot[s] = -1;
        end
      end
      if (!ctrl.freeze) begin
        slot[3] = slot[2];
        slot[2] = ctrl.e2_wait ? -1 : slot[1];
      end
      if (advance) begin
        slot[1] = slot[0];
        slot[0] = -1;
      end
      for (int i = requeue.size() - 1; i >= 0; i--) pending.push_front(requeue[i]);

      idle = (ctrl.freeze || slot[3] < 0) ? idle + 1 : 0;
    end
    if (idle >= 1000) begin
      $display("FAIL: stream stopped making progress");
      failed++;
    end
  endtask

  // test sequence

  initial begin
    string path;
    int int_ops;

    int_ops = 12000;
    ctrl = '0;
    dbg_acc_we = 1'b0;
    dbg_acc_idx = '0;
    dbg_acc_data = '0;
    foreach (model_acc[i]) model_acc[i] = '0;
    drive_e1();

    void'($value$plusargs("INT_OPS=%d", int_ops));
    if (FPU_EN) begin
      if (!$value$plusargs("FP_VECTORS=%s", path)) begin
        $display("FAIL: no +FP_VECTORS given");
        failed++;
      end else begin
        load_vectors(path);
      end
    end

    // FP vectors and integer ops interleaved at random
    for (int i = 0; i < int_ops; i++) txns.push_back(random_int_txn());
    begin
      int order[$];
      for (int i = 0; i < txns.size(); i++) order.push_back(i);
      order.shuffle();
      foreach (order[i]) pending.push_back(order[i]);
    end

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    run_stream();

    repeat (2) @(negedge clk);
    check_acc();
    $display("vectors %0d committed %0d, integer ops committed %0d", vector_count,
             committed_vectors, committed_int);
    begin
      string text;
      text = "vectors by class";
      foreach (class_count[i]) begin
        text = {text, $sformatf("%s %s %0d", i ? "," : ":", class_name[i], class_count[i])};
      end
      $display("%s", text);
    end
    $display(
        "freeze cycles %0d, wait cycles %0d, kills %0d, faults %0d, E3-E4 overlaps %0d, resets %0d",
        stall_freeze, stall_wait, kills, faults, forwards, resets);
    if (committed_vectors != vector_count || committed_int != int_ops) begin
      $display("FAIL: not every op committed");
      failed++;
    end
    if (messages > MAX_MESSAGES)
      $display("%0d further mismatches not shown", messages - MAX_MESSAGES);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "mac unit test failed");
    $finish;
  end

endmodule
