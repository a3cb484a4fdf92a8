module tb_scoreboard #(
    parameter int unsigned BLOCKS = 2
);
  import smg_pkg::*;
  import smg_ctrl_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned MAX_WR = 4;
  localparam int unsigned MAX_RD = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  pipe_ctrl_t ctrl;
  logic is_issue;
  dec_line_t line;
  sb_mask_t src;
  logic [1:0] unc;
  logic ready;

  smg_scoreboard #(
      .BLOCKS(BLOCKS)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ctrl_i       (ctrl),
      .is_issue_i   (is_issue),
      .is_line_i    (line),
      .is_src_i     (src),
      .e2_uncached_i(unc),
      .ready_o      (ready)
  );

  // one line as the model sees it: registers by a flat number, delays in lines
  typedef struct {
    int nwr;
    int wr_reg[MAX_WR];
    int wr_delay[MAX_WR];
    int wr_port[MAX_WR];
    int nrd;
    int rd_reg[MAX_RD];
  } mline_t;

  // flat register numbers of the model: X 0.., J 100.., K 200.., flags 300.. (XF, YF, JF, KF,
  // ZF, WF), Z 400.., W 500..
  localparam int RX = 0;
  localparam int RJ = 100;
  localparam int RK = 200;
  localparam int RF = 300;
  localparam int RZ = 400;
  localparam int RW = 500;
  localparam int KINDS = (BLOCKS == 4) ? 19 : 12;

  mline_t stage_line[1:4];
  bit stage_valid[1:4];
  int stage_seq[1:4];
  int seq_next;

  mline_t cand;
  dec_line_t cand_dec;
  int passed, failed;

  function automatic int sb_index(int r);
    if (r >= RW) return SB_W + (r - RW);
    if (r >= RZ) return SB_Z + (r - RZ);
    if (r >= RF) return SB_FLAGS + (r - RF);
    if (r >= RK) return SB_K + (r - RK);
    if (r >= RJ) return SB_J + (r - RJ);
    return SB_X + r;
  endfunction

  function automatic void add_wr(ref mline_t m, input int r, input int d, input int port);
    m.wr_reg[m.nwr]   = r;
    m.wr_delay[m.nwr] = d;
    m.wr_port[m.nwr]  = port;
    m.nwr++;
  endfunction

  function automatic void add_rd(ref mline_t m, input int r);
    m.rd_reg[m.nrd] = r;
    m.nrd++;
  endfunction

  // one instruction of a chosen kind, as a decoded line and as the model's line
  function automatic void make_op(input int kind, input int a, input int b, input int c,
                                  ref dec_line_t d, ref mline_t m);
    unique case (kind)
      0: begin  // ALU ADD.W X[a] = X[b] + X[c]
        d.alu[0] = '{
            valid: 1'b1,
            op: ALU_ADD_W,
            sz: SZ_SINGLE,
            rd: 6'(a),
            rs1: 6'(b),
            rs2: 6'(c),
            imm: '0
        };
        add_wr(m, RX + a, 2, -1);
        add_rd(m, RX + b);
        add_rd(m, RX + c);
      end
      1: begin  // J ADD J[a] = J[b] + J[c]
        d.agu[0] = '0;
        d.agu[0].valid = 1'b1;
        d.agu[0].op = AGU_ADD;
        d.agu[0].rd = 5'(a);
        d.agu[0].rs1 = 5'(b);
        d.agu[0].rs2 = 5'(c);
        add_wr(m, RJ + a, 1, -1);
        add_rd(m, RJ + b);
        add_rd(m, RJ + c);
      end
      2: begin  // port 0 load X[a] from J[b], post-modify by immediate
        d.mem[0] = '0;
        d.mem[0].valid = 1'b1;
        d.mem[0].n = SZ_SINGLE;
        d.mem[0].route = ROUTE_X;
        d.mem[0].reg_idx = 6'(a);
        d.mem[0].ptr = 5'(b);
        d.mem[0].mode = AM_POST_IMM;
        add_wr(m, RX + a, 3, 0);
        add_wr(m, RJ + b, 1, -1);
        add_rd(m, RJ + b);
      end
      3: begin  // port 1 load J[a] from K[b] plus offset
        d.mem[1] = '0;
        d.mem[1].valid = 1'b1;
        d.mem[1].n = SZ_SINGLE;
        d.mem[1].route = ROUTE_J;
        d.mem[1].reg_idx = 6'(a);
        d.mem[1].ptr = 5'(b);
        d.mem[1].mode = AM_OFFS_IMM;
        add_wr(m, RJ + a, 3, 1);
        add_rd(m, RK + b);
      end
      4: begin  // FMA X[a] += X[b] * X[c]
        d.mac[0] = '{
            valid: 1'b1,
            op: MAC_FMA,
            sz: SZ_SINGLE,
            rd: 6'(a),
            rs1: 6'(b),
            rs2: 6'(c)
        };
        add_wr(m, RX + a, 4, -1);
        add_rd(m, RX + a);
        add_rd(m, RX + b);
        add_rd(m, RX + c);
      end
      5: begin  // MFS J[a]
        d.seq = '0;
        d.seq.valid = 1'b1;
        d.seq.op = SEQ_MFS;
        d.seq.rreg = 5'(a);
        add_wr(m, RJ + a, 4, -1);
      end
      6: begin  // K CMP J-side flags: K unit compares into KF
        d.agu[1] = '0;
        d.agu[1].valid = 1'b1;
        d.agu[1].op = AGU_CMP;
        d.agu[1].rs1 = 5'(b);
        d.agu[1].imm_sel = 1'b1;
        add_wr(m, RF + 3, 1, -1);
        add_rd(m, RK + b);
      end
      7: begin  // Y-less ALU compare into XF
        d.alu[0] = '{
            valid: 1'b1,
            op: ALU_CMP_W,
            sz: SZ_SINGLE,
            rd: 6'd0,
            rs1: 6'(b),
            rs2: 6'(c),
            imm: '0
        };
        add_wr(m, RF + 0, 2, -1);
        add_rd(m, RX + b);
        add_rd(m, RX + c);
      end
      8: begin  // branch on XF or KF
        d.seq = '0;
        d.seq.valid = 1'b1;
        d.seq.op = SEQ_BR;
        d.seq.cond = (a % 2 == 0) ? COND_XLT : COND_KEQ;
        add_rd(m, (a % 2 == 0) ? RF + 0 : RF + 3);
      end
      10: begin  // FCMP.HF of X[b] and X[c] into XF
        d.mac[0] = '{
            valid: 1'b1,
            op: MAC_FCMP_HF,
            sz: SZ_SINGLE,
            rd: 6'(a),
            rs1: 6'(b),
            rs2: 6'(c)
        };
        add_wr(m, RF + 0, 4, -1);
        add_rd(m, RX + b);
        add_rd(m, RX + c);
      end
      11: begin  // FMAW.B.H1.BF X[a] += X[b].h1 * X[c].h1
        d.mac[0] = '{
            valid: 1'b1,
            op: MAC_FMAW_B_BF_H1,
            sz: SZ_SINGLE,
            rd: 6'(a),
            rs1: 6'(b),
            rs2: 6'(c)
        };
        add_wr(m, RX + a, 4, -1);
        add_rd(m, RX + a);
        add_rd(m, RX + b);
        add_rd(m, RX + c);
      end
      12: begin  // ALU ADD.W on Z
        d.pair1.alu[0] = '{
            valid: 1'b1,
            op: ALU_ADD_W,
            sz: SZ_SINGLE,
            rd: 6'(a),
            rs1: 6'(b),
            rs2: 6'(c),
            imm: '0
        };
        add_wr(m, RZ + a, 2, -1);
        add_rd(m, RZ + b);
        add_rd(m, RZ + c);
      end
      13: begin  // ALU compare on Z into ZF
        d.pair1.alu[0] = '{
            valid: 1'b1,
            op: ALU_CMP_W,
            sz: SZ_SINGLE,
            rd: 6'd0,
            rs1: 6'(b),
            rs2: 6'(c),
            imm: '0
        };
        add_wr(m, RF + 4, 2, -1);
        add_rd(m, RZ + b);
        add_rd(m, RZ + c);
      end
      14: begin  // branch with pair field 1, on ZF or WF
        d.seq = '0;
        d.seq.valid = 1'b1;
        d.seq.op = SEQ_BR;
        d.seq.cond = (a % 2 == 0) ? COND_XLT : COND_YEQ;
        d.seq.cond_pair = 1'b1;
        add_rd(m, (a % 2 == 0) ? RF + 4 : RF + 5);
      end
      15: begin  // port 0 load W[a] with pair field 1 from J[b], post-modify by immediate
        d.mem[0] = '0;
        d.mem[0].valid = 1'b1;
        d.mem[0].n = SZ_SINGLE;
        d.mem[0].route = ROUTE_Y;
        d.mem[0].reg_idx = 6'(a);
        d.mem[0].ptr = 5'(b);
        d.mem[0].mode = AM_POST_IMM;
        d.mem_pair[0] = '{pair: 2'd1, blocks: 4'b1000};
        add_wr(m, RW + a, 3, 0);
        add_wr(m, RJ + b, 1, -1);
        add_rd(m, RJ + b);
      end
      16: begin  // MOVP X[a] = Z[b]
        d.alu[0] = '{
            valid: 1'b1,
            op: ALU_MOVP,
            sz: SZ_SINGLE,
            rd: 6'(a),
            rs1: 6'(b),
            rs2: 6'(c),
            imm: '0
        };
        add_wr(m, RX + a, 2, -1);
        add_rd(m, RZ + b);
      end
      17: begin  // FMA W[a] += W[b] * W[c]
        d.pair1.mac[1] = '{
            valid: 1'b1,
            op: MAC_FMA,
            sz: SZ_SINGLE,
            rd: 6'(a),
            rs1: 6'(b),
            rs2: 6'(c)
        };
        add_wr(m, RW + a, 4, -1);
        add_rd(m, RW + a);
        add_rd(m, RW + b);
        add_rd(m, RW + c);
      end
      18: begin  // FCMP of W[b] and W[c] into WF
        d.pair1.mac[1] = '{
            valid: 1'b1,
            op: MAC_FCMP,
            sz: SZ_SINGLE,
            rd: 6'd0,
            rs1: 6'(b),
            rs2: 6'(c)
        };
        add_wr(m, RF + 5, 4, -1);
        add_rd(m, RW + b);
        add_rd(m, RW + c);
      end
      default: begin  // K ADD K[a] = K[b] + imm, the pointer source of kind 3
        d.agu[1] = '0;
        d.agu[1].valid = 1'b1;
        d.agu[1].op = AGU_ADD;
        d.agu[1].rd = 5'(a);
        d.agu[1].rs1 = 5'(b);
        d.agu[1].imm_sel = 1'b1;
        add_wr(m, RK + a, 1, -1);
        add_rd(m, RK + b);
      end
    endcase
  endfunction

  // the unit each kind takes, so a line never holds two on one unit
  function automatic int unit_of(int kind);
    unique case (kind)
      0, 7, 16: return 0;
      1, 2, 15: return 1;
      3, 6, 9: return 2;
      4, 10, 11: return 3;
      12, 13: return 5;
      17, 18: return 6;
      default: return 4;
    endcase
  endfunction

  function automatic bit overlaps(mline_t m, int first);
    for (int i = first; i < m.nwr; i++)
    for (int j = 0; j < first; j++) if (m.wr_reg[i] == m.wr_reg[j]) return 1;
    return 0;
  endfunction

  task automatic new_line(input int kinds[$]);
    int used[7];
    mline_t m;
    dec_line_t d;
    m = '{default: 0};
    d = '0;
    d.valid = 1'b1;
    d.count = 3'(kinds.size());
    foreach (used[u]) used[u] = 0;
    foreach (kinds[k]) begin
      int first_wr;
      first_wr = m.nwr;
      if (used[unit_of(kinds[k])]) continue;
      used[unit_of(kinds[k])] = 1;
      make_op(kinds[k], $urandom_range(0, 3), $urandom_range(0, 3), $urandom_range(0, 3), d, m);
      if (overlaps(m, first_wr)) begin
        m = '{default: 0};
        d = '0;
        d.valid = 1'b1;
        return;
      end
    end
    cand = m;
    cand_dec = d;
  endtask

  task automatic directed_line(input int kind, input int a, input int b, input int c);
    mline_t m;
    dec_line_t d;
    m = '{default: 0};
    d = '0;
    d.valid = 1'b1;
    d.count = 3'd1;
    make_op(kind, a, b, c, d, m);
    cand = m;
    cand_dec = d;
  endtask

  function automatic sb_mask_t src_mask(mline_t m);
    sb_mask_t s;
    s = '0;
    for (int i = 0; i < m.nrd; i++) s[sb_index(m.rd_reg[i])] = 1'b1;
    return s;
  endfunction

  // the model's readiness: youngest writer of each source at or past its delay
  function automatic bit model_ready(mline_t m);
    for (int i = 0; i < m.nrd; i++) begin
      int best_seq, best_stage, best_delay;
      best_seq = -1;
      for (int s = 1; s <= 4; s++) begin
        if (!stage_valid[s]) continue;
        for (int w = 0; w < stage_line[s].nwr; w++) begin
          if (stage_line[s].wr_reg[w] == m.rd_reg[i] && stage_seq[s] > best_seq) begin
            best_seq   = stage_seq[s];
            best_stage = s;
            best_delay = stage_line[s].wr_delay[w];
          end
        end
      end
      if (best_seq >= 0 && best_stage < best_delay) return 0;
    end
    return 1;
  endfunction

  // one clock of the model pipeline
  task automatic model_step(bit issue);
    bit e1_adv;
    e1_adv = !ctrl.freeze && !ctrl.e2_wait;
    if (ctrl.freeze) begin
      for (int s = 1; s <= 3; s++) if (ctrl.kill[s-1]) stage_valid[s] = 0;
    end else begin
      stage_valid[4] = stage_valid[3] && !ctrl.kill[2];
      stage_line[4]  = stage_line[3];
      stage_seq[4]   = stage_seq[3];
      if (e1_adv) begin
        stage_valid[3] = stage_valid[2] && !ctrl.kill[1];
        stage_line[3]  = stage_line[2];
        stage_seq[3]   = stage_seq[2];
        for (int w = 0; w < stage_line[3].nwr; w++) begin
          if (stage_line[3].wr_port[w] >= 0 && unc[stage_line[3].wr_port[w]])
            stage_line[3].wr_delay[w] = 4;
        end
        stage_valid[2] = stage_valid[1] && !ctrl.kill[0];
        stage_line[2]  = stage_line[1];
        stage_seq[2]   = stage_seq[1];
        stage_valid[1] = issue;
        stage_line[1]  = cand;
        stage_seq[1]   = seq_next;
        if (issue) seq_next++;
      end else begin
        stage_valid[3] = 0;
        if (ctrl.kill[1]) stage_valid[2] = 0;
        if (ctrl.kill[0]) stage_valid[1] = 0;
      end
    end
  endtask

  task automatic check(bit expect_ready, string what);
    if (ready === expect_ready) passed++;
    else begin
      failed++;
      if (failed < 20)
        $display("FAIL %s: ready %b, model %b at %0t", what, ready, expect_ready, $time);
    end
  endtask

  // a cycle with the given stalls; issues the candidate when allowed
  task automatic cycle(bit freeze, bit e2_wait, logic [2:0] kill, logic [1:0] ext, bit want_issue,
                       output bit issued, input string what);
    @(negedge clk);
    ctrl = '0;
    ctrl.freeze = freeze;
    ctrl.e2_wait = e2_wait;
    ctrl.kill = kill;
    unc = ext;
    line = cand_dec;
    src = src_mask(cand);
    is_issue = 1'b0;
    #1;
    check(model_ready(cand), what);
    issued   = ready && !freeze && !e2_wait && want_issue;
    is_issue = issued;
    model_step(issued);
  endtask

  // directed: producer then reader with no stalls issues exactly delay lines later
  task automatic delay_case(int pkind, int pa, int pb, int pc, int rkind, int ra, int rb, int rc,
                            int delay, logic [1:0] ext, string what);
    bit issued;
    int waited;
    for (int i = 0; i < 6; i++) begin
      directed_line(9, 3, 3, 3);
      cand.nrd = 0;
      cand_dec.agu[1].valid = 1'b0;
      cycle(0, 0, 3'b000, 2'b00, 0, issued, "drain");
    end
    directed_line(pkind, pa, pb, pc);
    cycle(0, 0, 3'b000, 2'b00, 1, issued, what);
    directed_line(rkind, ra, rb, rc);
    waited = 1;
    issued = 0;
    while (!issued && waited < 10) begin
      cycle(0, 0, 3'b000, (waited == 1) ? 2'b00 : ext, 1, issued, what);
      if (!issued) waited++;
    end
    if (waited == delay) passed++;
    else begin
      failed++;
      $display("FAIL %s: reader issued %0d lines after its producer, delay %0d", what, waited,
               delay);
    end
  endtask

  initial begin
    bit issued;
    passed   = 0;
    failed   = 0;
    seq_next = 0;
    foreach (stage_valid[s]) stage_valid[s] = 0;
    ctrl = '0;
    unc = '0;
    is_issue = 1'b0;
    line = '0;
    src = '0;
    cand = '{default: 0};
    cand_dec = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // the delay table
    delay_case(1, 1, 0, 0, 1, 2, 1, 1, 1, 2'b00, "agu to agu");
    delay_case(0, 1, 0, 0, 0, 2, 1, 1, 2, 2'b00, "alu to alu");
    delay_case(2, 1, 0, 0, 0, 2, 1, 1, 3, 2'b00, "load to alu");
    delay_case(2, 1, 2, 0, 1, 3, 2, 2, 1, 2'b00, "post-modified pointer to agu");
    delay_case(3, 1, 0, 0, 1, 2, 1, 1, 3, 2'b00, "load to J");
    delay_case(4, 1, 0, 0, 0, 2, 1, 1, 4, 2'b00, "mac to alu");
    delay_case(5, 1, 0, 0, 1, 2, 1, 1, 4, 2'b00, "mfs to agu");
    delay_case(6, 0, 1, 0, 8, 1, 0, 0, 1, 2'b00, "agu compare to branch");
    delay_case(7, 0, 1, 2, 8, 0, 0, 0, 2, 2'b00, "alu compare to branch");
    delay_case(2, 1, 0, 0, 0, 2, 1, 1, 4, 2'b01, "external load to alu");
    delay_case(3, 1, 0, 0, 1, 2, 1, 1, 4, 2'b10, "external load to J");
    delay_case(9, 1, 0, 0, 3, 2, 1, 0, 1, 2'b00, "agu to load pointer");
    delay_case(10, 0, 1, 2, 8, 0, 0, 0, 4, 2'b00, "half compare to branch");
    delay_case(11, 1, 0, 0, 0, 2, 1, 1, 4, 2'b00, "widening fma to alu");
    if (BLOCKS == 4) begin
      delay_case(12, 1, 0, 0, 12, 2, 1, 1, 2, 2'b00, "alu on Z to alu on Z");
      delay_case(13, 0, 1, 2, 14, 0, 0, 0, 2, 2'b00, "alu compare on Z to branch on ZF");
      delay_case(7, 0, 1, 2, 14, 0, 0, 0, 1, 2'b00, "alu compare on X to branch on ZF");
      delay_case(18, 0, 1, 2, 14, 1, 0, 0, 4, 2'b00, "fp compare on W to branch on WF");
      delay_case(15, 1, 0, 0, 17, 2, 1, 1, 3, 2'b00, "load to W to fma on W");
      delay_case(15, 1, 0, 0, 17, 2, 1, 1, 4, 2'b01, "external load to W to fma on W");
      delay_case(12, 1, 0, 0, 16, 2, 1, 0, 2, 2'b00, "alu on Z to MOVP from Z");
      delay_case(17, 1, 0, 0, 16, 2, 1, 0, 1, 2'b00, "fma on W to MOVP from Z, one index");
      delay_case(0, 1, 0, 0, 12, 2, 1, 1, 1, 2'b00, "alu on X to alu on Z, one index");
    end

    // random stalls, kills and external loads
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      int kinds[$];
      bit freeze, e2_wait, want;
      logic [2:0] kill;
      if (n == 0 || issued || $urandom_range(0, 15) == 0) begin
        kinds = {};
        repeat ($urandom_range(1, 3)) kinds.push_back($urandom_range(0, KINDS - 1));
        new_line(kinds);
      end
      freeze  = ($urandom_range(0, 9) == 0);
      e2_wait = ($urandom_range(0, 6) == 0);
      unique case ($urandom_range(
          0, 39
      ))
        0: kill = 3'b111;
        1: kill = 3'b001;
        2: kill = 3'b011;
        default: kill = 3'b000;
      endcase
      want = ($urandom_range(0, 7) != 0);
      cycle(freeze, e2_wait, kill, 2'($urandom_range(0, 3)), want, issued, "random");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scoreboard test failed");
    $finish;
  end

endmodule
