module tb_decode #(
    parameter bit          FPU_EN = 1'b1,
    parameter int unsigned BLOCKS = 2
);
  import smg_pkg::*;
  import smg_ctrl_pkg::*;

  localparam int unsigned LINES = 60000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  fetch_line_t line;
  dec_line_t dec;
  sb_mask_t src;

  smg_decode #(
      .FPU_EN(FPU_EN),
      .BLOCKS(BLOCKS)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .line_i(line),
      .dec_o (dec),
      .src_o (src)
  );

  int passed, failed;
  int legal_lines, illegal_lines;
  int pair1_lines, quarter_lines, movp_lines, zw_branch_lines;

  // reference

  // registers written by the line, counted per register
  // blocks 0 to 3 are X, Y, Z, W; flags 0 to 5 are XF, YF, JF, KF, ZF, WF; units are ALU, shifter
  // and MAC of each block by 4 x kind + block, then J, K and the sequencer
  int wr_cb[4][64], wr_j[32], wr_k[32], wr_b[2][8], wr_l[2][8], wr_f[6];
  int unit_count[15];
  localparam int UNIT_J = 12;
  localparam int UNIT_SEQ = 14;

  function automatic int flag_of(int blk);
    return (blk < 2) ? blk : blk + 2;
  endfunction

  function automatic bit al(int idx, int words);
    return (idx % words) == 0;
  endfunction

  function automatic void write_cb(int blk, int base, int words);
    for (int i = 0; i < words; i++) begin
      if (base + i < 64) wr_cb[blk][base+i]++;
    end
  endfunction

  function automatic void write_ag(int unit, int base, int words);
    for (int i = 0; i < words; i++) begin
      if (base + i < 32) begin
        if (unit == 0) wr_j[base+i]++;
        else wr_k[base+i]++;
      end
    end
  endfunction

  function automatic logic [31:0] extend(bit ext, logic [27:0] hi, logic [31:0] short_field,
                                         int width, bit signed_field);
    logic [63:0] v;
    if (ext) begin
      v = ({36'd0, hi} << width) | (short_field & ((64'd1 << width) - 1));
      return v[31:0];
    end
    if (signed_field && short_field[width-1]) return short_field | ~((32'd1 << width) - 1);
    return short_field & ((32'd1 << width) - 1);
  endfunction

  // operands of a class 6 operation
  function automatic void hfp_form(input int op, output bit flags_only, output bit b_single,
                                   output bit a_only, output bit reads_c);
    int k;
    k = op % 16;
    flags_only = (op == 'h30 || op == 'h31);
    b_single = (op < 'h20 && k >= 'h7 && k <= 'hB) || (op >= 'h20 && op < 'h30 && op[2]);
    a_only = (op < 'h20 && k >= 'hE) || op >= 'h34;
    reads_c = (op < 'h20 && ((k >= 'h3 && k <= 'h6) || (k >= 'h8 && k <= 'hB))) ||
        (op >= 'h20 && op < 'h30);
  endfunction

  // decode one instruction; fills exp, returns its illegality and whether it has an immediate
  // p is the pair field of the instruction and pos its position in the line
  function automatic void ref_instr(input logic [31:0] w, input bit ext, input logic [27:0] hi,
                                    input logic [31:0] pc, input int p, input int pos,
                                    ref dec_line_t exp, output bit bad, output bit has_imm,
                                    output bit is_immx);
    int cls, blk, op, rd, rs1, rs2, sz, n;
    bit named[4];
    cls = w[30:28];
    bad = (p == 3);
    has_imm = 0;
    is_immx = 0;
    blk = w[27:26];
    op = w[25:20];
    rd = w[19:14];
    rs1 = w[13:8];
    rs2 = w[7:2];
    sz = w[1:0];
    n = 1 << sz;
    // blocks named by the block field in the chosen pairs
    for (int b = 0; b < 2; b++) begin
      named[b]   = blk[b] && (p == 0 || p == 2);
      named[b+2] = blk[b] && (p == 1 || p == 2);
    end
    case (cls)
      1, 2, 3, 6: begin
        int unit_base;
        alu_dec_t a;
        shf_dec_t h;
        mac_dec_t m;
        unit_base = (cls == 1) ? 0 : (cls == 2) ? 4 : 8;
        if (blk == 0 || sz == 3) bad = 1;
        for (int b = 0; b < 4; b++) if (named[b]) unit_count[unit_base+b]++;
        a = '0;
        h = '0;
        m = '0;
        begin
          if (cls == 1) begin
            a = '{
                valid: 1'b1,
                op: alu_op_e'(op),
                sz: grp_size_e'(sz),
                rd: 6'(rd),
                rs1: 6'(rs1),
                rs2: 6'(rs2),
                imm: extend(ext, hi, {20'd0, w[13:2]}, 12, 1)
            };
          end else if (cls == 2) begin
            h = '{
                valid: 1'b1,
                op: shf_op_e'(op),
                sz: grp_size_e'(sz),
                rd: 6'(rd),
                rs1: 6'(rs1),
                rs2: 6'(rs2)
            };
          end else begin
            m = '{
                valid: 1'b1,
                op: mac_op_e'((cls == 6) ? 'h40 + op : op),
                sz: grp_size_e'(sz),
                rd: 6'(rd),
                rs1: 6'(rs1),
                rs2: 6'(rs2)
            };
          end
        end
        for (int b = 0; b < 4; b++) begin
          if (!named[b]) continue;
          if (b < 2) begin
            if (cls == 1) exp.alu[b] = a;
            else if (cls == 2) exp.shf[b] = h;
            else exp.mac[b] = m;
          end else begin
            if (cls == 1) exp.pair1.alu[b-2] = a;
            else if (cls == 2) exp.pair1.shf[b-2] = h;
            else exp.pair1.mac[b-2] = m;
          end
        end
        if (cls == 1) begin
          // MOVP (39) exists in the four-block build only
          if (op > ((BLOCKS == 4) ? 'h39 : 'h38)) bad = 1;
          else if (op == 'h35) begin
            has_imm = 1;
            if (!al(rd, n)) bad = 1;
          end else if (op == 'h36 || op == 'h37) begin
            if (sz != 0 || rs1 >= 32) bad = 1;
          end else if (op == 'h2D || op == 'h2E) begin
            if (sz == 2 || !al(rd, 2 * n) || !al(rs1, n) || !al(rs2, n)) bad = 1;
          end else if (op >= 'h27 && op <= 'h2C) begin
            if (!al(rs1, n) || !al(rs2, n)) bad = 1;
          end else if (op == 'h38 || op == 'h39) begin
            if (!al(rd, n) || !al(rs1, n)) bad = 1;
          end else if ((op >= 'h12 && op <= 'h17) || op == 'h33 || op == 'h34) begin
            if (!al(rd, n) || !al(rs1, n)) bad = 1;
          end else begin
            if (!al(rd, n) || !al(rs1, n) || !al(rs2, n)) bad = 1;
          end
          for (int b = 0; b < 4; b++) begin
            if (!named[b]) continue;
            if (op >= 'h27 && op <= 'h2C) wr_f[flag_of(b)]++;
            else if (op == 'h2D || op == 'h2E) write_cb(b, rd, 2 * n);
            else write_cb(b, rd, n);
          end
        end else if (cls == 2) begin
          if (op > 'h29) bad = 1;
          else if (op == 'h26 || op == 'h27) begin
            if (sz == 2 || !al(rd, 2 * n) || !al(rs1, n)) bad = 1;
          end else if (op <= 'h0B || op == 'h18 || op == 'h19 || (op >= 'h1F && op <= 'h22)) begin
            if (!al(rd, n) || !al(rs1, n)) bad = 1;
          end else begin
            if (!al(rd, n) || !al(rs1, n) || !al(rs2, n)) bad = 1;
          end
          for (int b = 0; b < 4; b++) begin
            if (!named[b]) continue;
            write_cb(b, rd, (op == 'h26 || op == 'h27) ? 2 * n : n);
          end
        end else if (cls == 6) begin
          bit flags_only, b_single, a_only, reads_c;
          hfp_form(op, flags_only, b_single, a_only, reads_c);
          if (op > 'h37 || !FPU_EN) bad = 1;
          if (!flags_only && !al(rd, n)) bad = 1;
          if (!al(rs1, n)) bad = 1;
          if (!b_single && !a_only && !al(rs2, n)) bad = 1;
          for (int b = 0; b < 4; b++) begin
            if (!named[b]) continue;
            if (flags_only) wr_f[flag_of(b)]++;
            else write_cb(b, rd, n);
          end
        end else begin
          if (op > 'h3B) bad = 1;
          else if (op <= 'h14) begin
            if (!FPU_EN) bad = 1;
            if (op != 'h10 && !al(rd, n)) bad = 1;
            if (!al(rs1, n)) bad = 1;
            if (!(op >= 'h07 && op <= 'h0B) && !(op == 'h0E || op == 'h0F || op >= 'h11) && !al(
                    rs2, n
                ))
              bad = 1;
            for (int b = 0; b < 4; b++) begin
              if (!named[b]) continue;
              if (op == 'h10) wr_f[flag_of(b)]++;
              else write_cb(b, rd, n);
            end
          end else if (op <= 'h1A) begin
            if (sz == 2 || rd >= 8 || !al(rd % 8, 2 * n) || !al(rs1, n) || !al(rs2, n)) bad = 1;
          end else if (op == 'h1B || op == 'h1C) begin
            if (!al(rs1 % 8, 2 * n) || !al(rd, n)) bad = 1;
          end else if (op == 'h1D || op == 'h1E || op == 'h3B) begin
            if (!al(rs1 % 8, n) || !al(rd, n)) bad = 1;
          end else if (op == 'h1F) begin
            if (rd >= 8 || !al(rd % 8, n) || !al(rs1, n) || !al(rs2, n)) bad = 1;
          end else begin
            if (rd >= 8 || !al(rd, 2 * n) || !al(rs1, n)) bad = 1;
            if (op <= 'h28 && !al(rs2, n)) bad = 1;
          end
          if ((op >= 'h1B && op <= 'h1E) || op == 'h3B) begin
            for (int b = 0; b < 4; b++) if (named[b]) write_cb(b, rd, n);
          end
        end
      end

      4: begin
        int u, aop, ard, ars1, i;
        u = w[27];
        aop = w[26:22];
        ard = w[21:17];
        ars1 = w[16:12];
        i = w[11];
        if (p != 0) bad = 1;
        unit_count[UNIT_J+u]++;
        has_imm = i;
        exp.agu[u] = '0;
        exp.agu[u].valid = 1'b1;
        exp.agu[u].op = agu_op_e'(aop);
        exp.agu[u].rd = 5'(ard);
        exp.agu[u].rs1 = 5'(ars1);
        exp.agu[u].rs2 = w[4:0];
        exp.agu[u].xreg = w[5:0];
        exp.agu[u].imm_sel = 1'(i);
        exp.agu[u].imm = i ? extend(ext, hi, {21'd0, w[10:0]}, 11, 1) : 32'd0;
        if (aop > 19) bad = 1;
        if ((aop == 10 || aop == 11) && ard != 0) bad = 1;
        if ((aop == 13 || aop == 14) && ard >= 8) bad = 1;
        if ((aop == 17 || aop == 18) && i) bad = 1;
        if (aop == 10 || aop == 11) wr_f[2+u]++;
        else if (aop == 13) wr_b[u][ard%8]++;
        else if (aop == 14) wr_l[u][ard%8]++;
        else write_ag(u, ard, 1);
      end

      5: begin
        int port, st, nw, route, dab, rg, ptr, mode;
        port = w[27];
        st = w[26];
        nw = 1 << w[25:24];
        route = w[23:21];
        dab = w[20];
        rg = w[19:14];
        ptr = w[13:9];
        mode = w[8:6];
        unit_count[UNIT_J+port]++;
        has_imm = (mode == 0 || mode == 2 || mode == 5);
        exp.mem[port] = '0;
        exp.mem[port].valid = 1'b1;
        exp.mem[port].store = 1'(st);
        exp.mem[port].n = grp_size_e'(w[25:24]);
        exp.mem[port].route = route_e'(route);
        exp.mem[port].dab = 1'(dab);
        exp.mem[port].reg_idx = 6'(rg);
        exp.mem[port].ptr = 5'(ptr);
        exp.mem[port].mode = addr_mode_e'(mode);
        exp.mem[port].mreg = w[4:0];
        exp.mem[port].offset = has_imm ? extend(ext, hi, {26'd0, w[5:0]}, 6, 1) : 32'd0;
        exp.mem_pair[port].pair = 2'(p);
        // blocks of the routes table: X, Y or both of each chosen pair, or all four
        for (int q = 0; q < 2; q++) begin
          if (!((q == 0 && p != 1) || (q == 1 && (p == 1 || p == 2)))) continue;
          if (route == 0 || route == 2 || route == 3) exp.mem_pair[port].blocks[2*q] = 1'b1;
          if (route == 1 || route == 2 || route == 3) exp.mem_pair[port].blocks[2*q+1] = 1'b1;
        end
        if (route == 6) exp.mem_pair[port].blocks = 4'b1111;
        if (mode == 7 || route > ((BLOCKS == 4) ? 6 : 5)) bad = 1;
        if (route == 6 && (st || nw < 4)) bad = 1;
        if ((route == 4 || route == 5) && p != 0) bad = 1;
        if (st && p == 2) bad = 1;
        if (route == 6 && p != 2) bad = 1;
        if (st && route == 3) bad = 1;
        if (st && ((route == 4 && port == 1) || (route == 5 && port == 0))) bad = 1;
        if (route == 2 && nw == 1) bad = 1;
        if (dab && (st || route == 4 || route == 5)) bad = 1;
        if ((route == 4 || route == 5) && rg >= 32) bad = 1;
        if ((mode == 2 || mode == 3) && ptr >= 8) bad = 1;
        if (route == 6) begin
          if (!al(rg, (nw >= 4) ? nw / 4 : 1)) bad = 1;
        end else if (!al(rg, (route == 2) ? ((nw > 1) ? nw / 2 : 1) : nw)) bad = 1;
        if (mode <= 4) write_ag(port, ptr, 1);
        if (!st) begin
          for (int q = 0; q < 2; q++) begin
            if (!((q == 0 && p != 1) || (q == 1 && (p == 1 || p == 2)))) continue;
            case (route)
              0: write_cb(2 * q, rg, nw);
              1: write_cb(2 * q + 1, rg, nw);
              2: begin
                write_cb(2 * q, rg, nw / 2);
                write_cb(2 * q + 1, rg, nw / 2);
              end
              3: begin
                write_cb(2 * q, rg, nw);
                write_cb(2 * q + 1, rg, nw);
              end
              default: ;
            endcase
          end
          case (route)
            4: write_ag(0, rg % 32, nw);
            5: write_ag(1, rg % 32, nw);
            6: for (int b = 0; b < 4; b++) write_cb(b, rg, nw / 4);
            default: ;
          endcase
        end
      end

      0: begin
        int sop;
        logic [23:0] pl;
        sop = w[27:24];
        pl  = w[23:0];
        // the pair prefix takes no unit and carries no operation
        if (BLOCKS == 4 && sop == 14) begin
          if (pos != 0 || pl[23:6] != 0) bad = 1;
          return;
        end
        if (!(sop == 6 && pl[22:19] <= 7) && p != 0) bad = 1;
        if (sop == 6 && p == 2) bad = 1;
        unit_count[UNIT_SEQ]++;
        exp.seq = '0;
        exp.seq.valid = 1'b1;
        exp.seq.op = seq_op_e'(sop);
        exp.seq.cond_neg = pl[23];
        exp.seq.cond = cond_e'(pl[22:19]);
        exp.seq.cond_pair = (p == 1);
        exp.seq.trap_code = pl[7:0];
        exp.seq.sysreg = pl[23:16];
        exp.seq.loop_idx = pl[23];
        exp.seq.loop_count_reg = pl[22];
        exp.seq.loop_count = extend(ext, hi, {22'd0, pl[21:12]}, 10, 0);
        exp.seq.loop_end = pc + 4 * pl[11:0];
        case (sop)
          0: if (pl != 0) bad = 1;
          1, 2: begin
            has_imm = 1;
            exp.seq.target = pc + 4 * extend(ext, hi, {8'd0, pl}, 24, 1);
            if (sop == 2) write_ag(0, 31, 1);
          end
          3, 4: begin
            exp.seq.rreg = pl[4:0];
            exp.seq.reg_file = pl[5];
            if (sop == 4) write_ag(0, 31, 1);
          end
          5: exp.seq.rreg = 5'd31;
          6: begin
            has_imm = 1;
            exp.seq.target = pc + 4 * extend(ext, hi, {13'd0, pl[18:0]}, 19, 1);
            if (pl[22:19] == 15) bad = 1;
          end
          7: begin
            has_imm = !pl[22];
            exp.seq.rreg = pl[21:17];
          end
          8: exp.seq.rreg = pl[4:0];
          9: begin
            exp.seq.rreg = pl[4:0];
            write_ag(0, pl[4:0], 1);
          end
          14, 15: bad = 1;
          default: ;
        endcase
      end

      7: begin
        is_immx = 1;
        if (p != 0) bad = 1;
      end

      default: bad = 1;
    endcase
  endfunction

  function automatic bit ref_line(input fetch_line_t l, ref dec_line_t exp);
    bit bad, any_bad;
    bit has_imm[4], immx[4];
    bit pair_line;
    int field[4];
    foreach (wr_cb[b, i]) wr_cb[b][i] = 0;
    foreach (wr_j[i]) wr_j[i] = 0;
    foreach (wr_k[i]) wr_k[i] = 0;
    foreach (wr_f[i]) wr_f[i] = 0;
    foreach (unit_count[i]) unit_count[i] = 0;
    for (int u = 0; u < 2; u++) begin
      for (int i = 0; i < 8; i++) begin
        wr_b[u][i] = 0;
        wr_l[u][i] = 0;
      end
    end
    exp = '0;
    any_bad = !l.instr[l.count-1][31];

    // pair fields of a line that starts with PAIR; those past the end must be 0
    pair_line = (BLOCKS == 4) && l.instr[0][30:28] == 0 && l.instr[0][27:24] == 14;
    field[0] = 0;
    for (int k = 1; k < 4; k++) begin
      field[k] = pair_line ? int'(l.instr[0][2*k-1-:2]) : 0;
      if (k >= l.count && field[k] != 0) any_bad = 1;
    end

    for (int i = 0; i < l.count; i++) begin
      bit ext;
      ext = (i > 0) && immx[i-1];
      ref_instr(l.instr[i], ext, (i > 0) ? l.instr[i-1][27:0] : 28'd0, l.pc, field[i], i, exp, bad,
                has_imm[i], immx[i]);
      any_bad |= bad;
      if (ext && !has_imm[i]) any_bad = 1;
    end
    if (immx[l.count-1]) any_bad = 1;
    foreach (unit_count[u]) if (unit_count[u] > 1) any_bad = 1;
    foreach (wr_cb[b, i]) if (wr_cb[b][i] > 1) any_bad = 1;
    foreach (wr_j[i]) if (wr_j[i] > 1 || wr_k[i] > 1) any_bad = 1;
    foreach (wr_f[i]) if (wr_f[i] > 1) any_bad = 1;
    for (int u = 0; u < 2; u++)
    for (int i = 0; i < 8; i++) if (wr_b[u][i] > 1 || wr_l[u][i] > 1) any_bad = 1;
    return any_bad;
  endfunction

  // stimulus, biased towards legal encodings

  function automatic int small_reg(int words, int limit);
    int r;
    r = $urandom_range(0, 7) * words;
    if ($urandom_range(0, 9) == 0) r = $urandom_range(0, limit - 1);
    return r % limit;
  endfunction

  function automatic logic [31:0] rand_instr();
    logic [31:0] w;
    int cls, sz;
    w   = $urandom();
    cls = $urandom_range(0, 99);
    if (cls < 13) cls = 1;
    else if (cls < 22) cls = 2;
    else if (cls < 34) cls = 3;
    else if (cls < 44) cls = 6;
    else if (cls < 57) cls = 4;
    else if (cls < 75) cls = 5;
    else if (cls < 88) cls = 0;
    else cls = 7;
    w[30:28] = 3'(cls);
    case (cls)
      1, 2, 3, 6: begin
        sz = ($urandom_range(0, 19) == 0) ? 3 : $urandom_range(0, 2);
        w[1:0] = 2'(sz);
        if ($urandom_range(0, 19) != 0) w[27:26] = 2'($urandom_range(1, 3));
        if (cls == 1 && $urandom_range(0, 9) != 0)
          w[25:20] = 6'($urandom_range(0, (BLOCKS == 4) ? 'h39 : 'h38));
        if (cls == 2 && $urandom_range(0, 9) != 0) w[25:20] = 6'($urandom_range(0, 'h29));
        if (cls == 3 && $urandom_range(0, 9) != 0) w[25:20] = 6'($urandom_range(0, 'h3B));
        if (cls == 6 && $urandom_range(0, 9) != 0) w[25:20] = 6'($urandom_range(0, 'h37));
        if ($urandom_range(0, 4) != 0) begin
          w[19:14] = 6'(small_reg(1 << (sz + 1), 64));
          w[13:8]  = 6'(small_reg(1 << sz, 64));
          w[7:2]   = 6'(small_reg(1 << sz, 64));
        end
        if (cls == 3 && $urandom_range(0, 2) == 0) w[19:14] = 6'($urandom_range(0, 7));
        if (cls == 3 && $urandom_range(0, 2) == 0) w[13:8] = 6'($urandom_range(0, 7));
      end
      4: begin
        if ($urandom_range(0, 9) != 0) w[26:22] = 5'($urandom_range(0, 19));
        w[21:17] = 5'(small_reg(1, 32));
        w[16:12] = 5'(small_reg(1, 32));
        if ($urandom_range(0, 1) == 0) w[4:0] = 5'(small_reg(1, 32));
        if (w[26:22] == 10 || w[26:22] == 11) if ($urandom_range(0, 4) != 0) w[21:17] = 0;
      end
      5: begin
        if ($urandom_range(0, 9) != 0) w[23:21] = 3'($urandom_range(0, (BLOCKS == 4) ? 6 : 5));
        if ($urandom_range(0, 9) != 0) w[8:6] = 3'($urandom_range(0, 6));
        if ($urandom_range(0, 4) != 0) w[20] = 1'b0;
        w[19:14] = 6'(small_reg(1 << w[25:24], 64));
        w[13:9]  = 5'(small_reg(1, 16));
        if ($urandom_range(0, 1) == 0) w[4:0] = 5'(small_reg(1, 16));
      end
      0: begin
        if ($urandom_range(0, 9) != 0) w[27:24] = 4'($urandom_range(0, 13));
        if (w[27:24] == 6 && $urandom_range(0, 1) == 0) w[22:19] = 4'($urandom_range(0, 7));
        if (w[27:24] == 0 && $urandom_range(0, 4) != 0) w[23:0] = '0;
        if (w[27:24] == 9 || w[27:24] == 8) w[4:0] = 5'(small_reg(1, 32));
      end
      default: ;
    endcase
    return w;
  endfunction

  function automatic fetch_line_t rand_line();
    fetch_line_t l;
    l = '0;
    l.valid = 1'b1;
    l.pc = {$urandom(), 2'b00};
    l.pred_npc = $urandom();
    l.btb = btb_look_t'($urandom());
    l.count = 3'($urandom_range(1, 4));
    for (int i = 0; i < 4; i++) begin
      l.instr[i] = rand_instr();
      l.instr[i][31] = (i == l.count - 1);
    end
    // a pair prefix in front, its fields mostly legal for the line's length
    if (BLOCKS == 4 && $urandom_range(0, 9) < 4) begin
      l.instr[0] = {1'b0, 3'd0, 4'd14, 24'd0};
      if ($urandom_range(0, 19) == 0) l.instr[0][23:6] = 18'(1 << $urandom_range(0, 17));
      for (int k = 1; k < 4; k++) begin
        int f;
        f = $urandom_range(0, 2);
        if ($urandom_range(0, 29) == 0) f = 3;
        if (k >= l.count && $urandom_range(0, 9) != 0) f = 0;
        l.instr[0][2*k-1-:2] = 2'(f);
      end
      if (l.count == 1 && $urandom_range(0, 1) == 0) l.count = 3'd2;
    end
    if (BLOCKS == 4 && $urandom_range(0, 39) == 0)
      l.instr[$urandom_range(1, 3)] = {1'b0, 3'd0, 4'd14, 24'd0};
    for (int i = 0; i < 4; i++) l.instr[i][31] = (i == l.count - 1);
    if ($urandom_range(0, 49) == 0) begin
      l.count = 3'd4;
      l.instr[3][31] = 1'b0;
    end
    if ($urandom_range(0, 99) == 0) l.fetch_err = 1'b1;
    return l;
  endfunction

  // checks

  task automatic fail(string what, fetch_line_t l);
    failed++;
    if (failed <= 20) begin
      $display("FAIL %s: pc %h count %0d instr %h %h %h %h", what, l.pc, l.count, l.instr[0],
               l.instr[1], l.instr[2], l.instr[3]);
    end
  endtask

  task automatic compare(fetch_line_t l, dec_line_t exp, bit exp_bad);
    bit ok;
    ok = 1;
    if (dec.npc_seq !== l.pc + 4 * l.count) begin
      fail("npc_seq", l);
      ok = 0;
    end
    if (dec.btb !== l.btb) begin
      fail("btb lookup", l);
      ok = 0;
    end
    if (l.fetch_err) begin
      if (dec.fetch_err !== 1'b1 || dec.illegal !== 1'b0) begin
        fail("fetch error flag", l);
        ok = 0;
      end
    end else if (dec.illegal !== exp_bad) begin
      fail(exp_bad ? "illegal line accepted" : "legal line refused", l);
      ok = 0;
    end
    if (exp_bad || l.fetch_err) begin
      if (dec.seq.valid || dec.alu[0].valid || dec.alu[1].valid || dec.mem[0].valid ||
          dec.mem[1].valid || dec.agu[0].valid || dec.agu[1].valid || dec.mac[0].valid ||
          dec.mac[1].valid || dec.shf[0].valid || dec.shf[1].valid || dec.pair1 != '0) begin
        fail("faulting line carries operations", l);
        ok = 0;
      end
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (dec.alu[b] !== exp.alu[b]) begin
          fail($sformatf("alu %0d fields", b), l);
          ok = 0;
        end
        if (dec.shf[b] !== exp.shf[b]) begin
          fail($sformatf("shifter %0d fields", b), l);
          ok = 0;
        end
        if (dec.mac[b] !== exp.mac[b]) begin
          fail($sformatf("mac %0d fields", b), l);
          ok = 0;
        end
        if (dec.agu[b] !== exp.agu[b]) begin
          fail($sformatf("agu %0d fields", b), l);
          ok = 0;
        end
        if (dec.mem[b] !== exp.mem[b]) begin
          fail($sformatf("mem %0d fields", b), l);
          ok = 0;
        end
        if (dec.mem[b].valid && dec.mem_pair[b] !== exp.mem_pair[b]) begin
          fail($sformatf("mem %0d pair and blocks", b), l);
          ok = 0;
        end
      end
      if (dec.pair1 !== exp.pair1) begin
        fail("operations of Z and W", l);
        ok = 0;
      end
      if (dec.seq !== exp.seq) begin
        fail("sequencer fields", l);
        ok = 0;
      end
    end
    if (ok) passed++;
  endtask

  // directed lines for the slot rules
  function automatic logic [31:0] alu_w(int blk, int op, int rd, int rs1, int rs2, int sz);
    return {1'b0, 3'd1, 2'(blk), 6'(op), 6'(rd), 6'(rs1), 6'(rs2), 2'(sz)};
  endfunction

  function automatic logic [31:0] mem_w(int p, int st, int n, int route, int rg, int ptr, int mode,
                                        int imm);
    return {1'b0, 3'd5, 1'(p), 1'(st), 2'(n), 3'(route), 1'b0, 6'(rg), 5'(ptr), 3'(mode), 6'(imm)};
  endfunction

  function automatic logic [31:0] hfp_w(int blk, int op, int rd, int rs1, int rs2, int sz);
    return {1'b0, 3'd6, 2'(blk), 6'(op), 6'(rd), 6'(rs1), 6'(rs2), 2'(sz)};
  endfunction

  function automatic logic [63:0] regs(int base, int words);
    return ((64'd1 << words) - 64'd1) << base;
  endfunction

  task automatic directed(string what, logic [31:0] i0, logic [31:0] i1, int count, bit exp_bad);
    fetch_line_t l;
    l = '0;
    l.valid = 1'b1;
    l.pc = 32'h0008_0100;
    l.count = 3'(count);
    l.instr[0] = i0;
    l.instr[1] = i1;
    l.instr[count-1][31] = 1'b1;
    line = l;
    #1;
    if (dec.illegal === exp_bad) passed++;
    else fail(what, l);
  endtask

  // the registers one legal instruction reads, by block
  task automatic directed_src(string what, logic [31:0] i0, logic [63:0] exp_x, logic [63:0] exp_y);
    sb_mask_t exp_src;
    directed(what, i0, 32'd0, 1, 0);
    exp_src = '0;
    exp_src[SB_X+:64] = exp_x;
    exp_src[SB_Y+:64] = exp_y;
    if (src === exp_src) passed++;
    else fail({what, " sources"}, line);
  endtask

  // lines of the four-block build, expected values from the pair prefix rules by hand
  function automatic logic [31:0] pair_w(int p1, int p2, int p3);
    return {1'b0, 3'd0, 4'd14, 18'd0, 2'(p3), 2'(p2), 2'(p1)};
  endfunction

  function automatic logic [31:0] br_w(int cond);
    return {1'b0, 3'd0, 4'd6, 1'b0, 4'(cond), 19'd8};
  endfunction

  task automatic directed4(string what, logic [31:0] i0, logic [31:0] i1, logic [31:0] i2,
                           logic [31:0] i3, int count, bit exp_bad);
    fetch_line_t l;
    l = '0;
    l.valid = 1'b1;
    l.pc = 32'h0008_0200;
    l.count = 3'(count);
    l.instr[0] = i0;
    l.instr[1] = i1;
    l.instr[2] = i2;
    l.instr[3] = i3;
    l.instr[count-1][31] = 1'b1;
    line = l;
    #1;
    if (dec.illegal === exp_bad) passed++;
    else fail(what, l);
  endtask

  // sources of a legal line, by block and flag register
  task automatic directed_src4(string what, logic [31:0] i0, logic [31:0] i1, int count,
                               logic [3:0][63:0] exp_cb, logic [31:0] exp_j, logic [5:0] exp_f);
    sb_mask_t exp_src;
    directed4(what, i0, i1, 32'd0, 32'd0, count, 0);
    exp_src = '0;
    exp_src[SB_X+:64] = exp_cb[0];
    exp_src[SB_Y+:64] = exp_cb[1];
    exp_src[SB_Z+:64] = exp_cb[2];
    exp_src[SB_W+:64] = exp_cb[3];
    exp_src[SB_J+:32] = exp_j;
    exp_src[SB_FLAGS+:6] = exp_f;
    if (src === exp_src) passed++;
    else fail({what, " sources"}, line);
  endtask

  task automatic directed_pair();
    logic [31:0] nop, movi_x;
    nop = 32'd0;
    movi_x = alu_w(1, 'h35, 0, 0, 0, 0);
    if (BLOCKS == 2) begin
      directed("PAIR in the two-block build", pair_w(0, 0, 0), 32'd0, 1, 1);
      directed("MOVP in the two-block build", alu_w(1, 'h39, 4, 8, 0, 0), 32'd0, 1, 1);
      directed("quarter load in the two-block build", mem_w(0, 0, 2, 6, 0, 1, 5, 1), 32'd0, 1, 1);
      return;
    end

    // prefix placement and fields
    directed4("PAIR alone", pair_w(0, 0, 0), nop, nop, nop, 1, 0);
    directed4("PAIR at position 1", movi_x, pair_w(0, 0, 0), nop, nop, 2, 1);
    directed4("second PAIR", pair_w(0, 0, 0), pair_w(0, 0, 0), nop, nop, 2, 1);
    directed4("PAIR with bit 6 set", pair_w(0, 0, 0) | 32'h40, nop, nop, nop, 1, 1);
    directed4("PAIR with bit 23 set", pair_w(0, 0, 0) | 32'h80_0000, nop, nop, nop, 1, 1);
    directed4("pair field 3", pair_w(3, 0, 0), movi_x, nop, nop, 2, 1);
    directed4("field past the end", pair_w(1, 1, 0), movi_x, nop, nop, 2, 1);
    directed4("field past the end of PAIR alone", pair_w(1, 0, 0), nop, nop, nop, 1, 1);
    directed4("three pair fields", pair_w(1, 0, 2), movi_x, alu_w(2, 0, 0, 1, 2, 0), {
              1'b0, 3'd2, 2'd3, 6'h00, 6'd4, 6'd5, 6'd6, 2'd0}, 4, 0);
    directed4("three pair fields, two ALU on Z", pair_w(1, 0, 2), movi_x, alu_w(2, 0, 0, 1, 2, 0),
              alu_w(3, 0, 4, 5, 6, 0), 4, 1);

    // units per block
    directed4("ALU on Z and ALU on X", pair_w(1, 0, 0), alu_w(1, 0, 0, 1, 2, 0), alu_w(
              1, 0, 0, 1, 2, 0), nop, 3, 0);
    directed4("two ALU on Z", pair_w(1, 1, 0), alu_w(1, 0, 0, 1, 2, 0), alu_w(1, 0, 4, 1, 2, 0),
              nop, 3, 1);
    directed4("SIMD on both pairs and ALU on W", pair_w(2, 1, 0), alu_w(3, 0, 0, 1, 2, 0), alu_w(
              2, 0, 4, 1, 2, 0), nop, 3, 1);
    directed4("SIMD on both pairs and shifter on W", pair_w(2, 1, 0), alu_w(3, 0, 0, 1, 2, 0), {
              1'b0, 3'd2, 2'd2, 6'h00, 6'd4, 6'd1, 6'd2, 2'd0}, nop, 3, 0);
    directed4("ALU on Z and load to Z, one register", pair_w(1, 1, 0), alu_w(1, 0, 4, 1, 2, 0),
              mem_w(0, 0, 0, 0, 4, 1, 5, 1), nop, 3, 1);
    directed4("ALU on X and load to Z, one index", pair_w(0, 1, 0), alu_w(1, 0, 4, 1, 2, 0), mem_w(
              0, 0, 0, 0, 4, 1, 5, 1), nop, 3, 0);
    directed4("compare on X and on Z", pair_w(2, 0, 0), alu_w(1, 'h27, 0, 1, 2, 0), nop, nop, 2, 0);
    directed4("compare and FCMP on Z", pair_w(1, 1, 0), alu_w(1, 'h27, 0, 1, 2, 0), {
              1'b0, 3'd3, 2'd1, 6'h10, 6'd0, 6'd0, 6'd0, 2'd0}, nop, 3, 1);

    // pair fields by class and route
    directed4("store from Z", pair_w(1, 0, 0), mem_w(0, 1, 0, 0, 4, 1, 5, 1), nop, nop, 2, 0);
    directed4("store with pair field 2", pair_w(2, 0, 0), mem_w(0, 1, 0, 0, 4, 1, 5, 1), nop, nop,
              2, 1);
    directed4("load to X and Z", pair_w(2, 0, 0), mem_w(0, 0, 0, 0, 4, 1, 5, 1), nop, nop, 2, 0);
    directed4("load to J with pair field 1", pair_w(1, 0, 0), mem_w(0, 0, 0, 4, 4, 1, 5, 1), nop,
              nop, 2, 1);
    directed4("store from K with pair field 1", pair_w(0, 1, 0), nop, mem_w(1, 1, 0, 5, 4, 1, 5, 1),
              nop, 3, 1);
    directed4("quarter load, both pairs", pair_w(2, 0, 0), mem_w(0, 0, 2, 6, 0, 1, 5, 1), nop, nop,
              2, 0);
    directed4("quarter octet, both pairs", pair_w(2, 0, 0), mem_w(0, 0, 3, 6, 2, 1, 5, 1), nop, nop,
              2, 0);
    directed4("quarter octet, odd group", pair_w(2, 0, 0), mem_w(0, 0, 3, 6, 1, 1, 5, 1), nop, nop,
              2, 1);
    directed4("quarter load, pair field 1", pair_w(1, 0, 0), mem_w(0, 0, 2, 6, 0, 1, 5, 1), nop,
              nop, 2, 1);
    directed4("quarter load without PAIR", mem_w(0, 0, 2, 6, 0, 1, 5, 1), nop, nop, nop, 1, 1);
    directed4("quarter of two words", pair_w(2, 0, 0), mem_w(0, 0, 1, 6, 0, 1, 5, 1), nop, nop, 2,
              1);
    directed4("quarter store", pair_w(2, 0, 0), mem_w(0, 1, 2, 6, 0, 1, 5, 1), nop, nop, 2, 1);
    directed4("route 7 load", pair_w(2, 0, 0), mem_w(0, 0, 2, 7, 0, 1, 5, 1), nop, nop, 2, 1);
    directed4("BR on XF with pair field 1", pair_w(1, 0, 0), br_w(1), nop, nop, 2, 0);
    directed4("BR on YF with pair field 1", pair_w(1, 0, 0), br_w(7), nop, nop, 2, 0);
    directed4("BR with pair field 2", pair_w(2, 0, 0), br_w(1), nop, nop, 2, 1);
    directed4("BR on JF with pair field 1", pair_w(1, 0, 0), br_w(8), nop, nop, 2, 1);
    directed4("BR always with pair field 1", pair_w(1, 0, 0), br_w(14), nop, nop, 2, 1);
    directed4("JUMP with pair field 1", pair_w(1, 0, 0), {1'b0, 3'd0, 4'd1, 24'd8}, nop, nop, 2, 1);
    directed4("AGU with pair field 1", pair_w(1, 0, 0), {
              1'b0, 3'd4, 1'b0, 5'd0, 5'd1, 5'd2, 1'b1, 11'd3}, nop, nop, 2, 1);
    directed4("IMMX with pair field 1", pair_w(1, 0, 0), {1'b0, 3'd7, 28'h1234567}, movi_x, nop, 3,
              1);
    directed4("IMMX and MOVI on Z", pair_w(0, 1, 0), {1'b0, 3'd7, 28'h1234567}, movi_x, nop, 3, 0);
    directed4("MOVP X from Z", alu_w(1, 'h39, 4, 8, 0, 1), nop, nop, nop, 1, 0);
    directed4("MOVP, odd rs1", alu_w(1, 'h39, 4, 9, 0, 1), nop, nop, nop, 1, 1);
    directed4("ALU op 3A", alu_w(1, 'h3A, 4, 8, 0, 0), nop, nop, nop, 1, 1);
    directed4("SIMD on Z and W and MOVP on X and Z", pair_w(1, 2, 0), alu_w(3, 0, 0, 1, 2, 0),
              alu_w(1, 'h39, 8, 8, 0, 0), br_w(0), 4, 1);
    directed4("MOVP on X and Z and ALU on W", pair_w(2, 1, 0), alu_w(1, 'h39, 8, 8, 0, 0), alu_w(
              2, 0, 0, 1, 2, 0), nop, 3, 0);

    // sources
    directed_src4("MOVP X from Z", alu_w(1, 'h39, 4, 8, 0, 1), nop, 1, {
                  64'd0, regs(8, 2), 64'd0, 64'd0}, '0, '0);
    directed_src4("MOVP between the pairs", pair_w(2, 0, 0), alu_w(3, 'h39, 4, 8, 0, 0), 2, {
                  regs(8, 1), regs(8, 1), regs(8, 1), regs(8, 1)}, '0, '0);
    directed_src4("MOVXY on W", pair_w(1, 0, 0), alu_w(2, 'h38, 4, 8, 0, 0), 2, {
                  64'd0, regs(8, 1), 64'd0, 64'd0}, '0, '0);
    directed_src4("BR on WF", pair_w(1, 0, 0), br_w(5), 2, '0, '0, 6'b10_0000);
    directed_src4("BR on ZF", pair_w(1, 0, 0), br_w(2), 2, '0, '0, 6'b01_0000);
    directed_src4("BR on XF in a PAIR line", pair_w(0, 0, 0), br_w(2), 2, '0, '0, 6'b00_0001);
    directed_src4("store from W", pair_w(1, 0, 0), mem_w(0, 1, 1, 1, 6, 3, 5, 1), 2, {
                  regs(6, 2), 64'd0, 64'd0, 64'd0}, 32'h8, '0);
    directed_src4("split store from Z and W", pair_w(1, 0, 0), mem_w(0, 1, 2, 2, 4, 3, 5, 1), 2, {
                  regs(4, 2), regs(4, 2), 64'd0, 64'd0}, 32'h8, '0);
    if (FPU_EN) begin
      directed_src4("FMA on W", pair_w(1, 0, 0), {1'b0, 3'd3, 2'd2, 6'h03, 6'd4, 6'd8, 6'd12, 2'd0},
                    2, {regs(4, 1) | regs(8, 1) | regs(12, 1), 64'd0, 64'd0, 64'd0}, '0, '0);
    end
    directed_src4("shifter on Z and W", pair_w(1, 0, 0), {
                  1'b0, 3'd2, 2'd3, 6'h0C, 6'd4, 6'd8, 6'd12, 2'd0}, 2, {
                  regs(8, 1) | regs(12, 1), regs(8, 1) | regs(12, 1), 64'd0, 64'd0}, '0, '0);
  endtask

  // class 6, whose every encoding is illegal without FP
  task automatic directed_hfp();
    bit nofp;
    nofp = !FPU_EN;
    directed("FMA.HF pair", hfp_w(1, 'h03, 4, 8, 12, 1), 32'd0, 1, nofp);
    directed("FMA.HF pair, odd rd", hfp_w(1, 'h03, 5, 8, 12, 1), 32'd0, 1, 1);
    directed("FMA.HF pair, odd rs1", hfp_w(1, 'h03, 4, 9, 12, 1), 32'd0, 1, 1);
    directed("FMA.HF pair, odd rs2", hfp_w(1, 'h03, 4, 8, 13, 1), 32'd0, 1, 1);
    directed("FMA.B.BF quad, odd rs2", hfp_w(3, 'h18, 4, 8, 13, 2), 32'd0, 1, nofp);
    directed("FMAW.B.H1.HF quad, odd rs2", hfp_w(2, 'h26, 4, 8, 13, 2), 32'd0, 1, nofp);
    directed("FMAW.H1.HF quad, odd rs2", hfp_w(2, 'h22, 4, 8, 13, 2), 32'd0, 1, 1);
    directed("FMSW.H0.BF pair, odd rd", hfp_w(1, 'h29, 3, 8, 12, 1), 32'd0, 1, 1);
    directed("FABS.BF pair, odd rs2", hfp_w(1, 'h1E, 4, 8, 13, 1), 32'd0, 1, nofp);
    directed("FNEG.HF pair, odd rd", hfp_w(1, 'h0F, 5, 8, 12, 1), 32'd0, 1, 1);
    directed("FCVT.S.HF.H1 pair, odd rs2", hfp_w(1, 'h35, 4, 8, 13, 1), 32'd0, 1, nofp);
    directed("FCVT.S.BF.H0 pair, odd rs1", hfp_w(1, 'h36, 4, 9, 12, 1), 32'd0, 1, 1);
    directed("FCVT.HF.S pair, odd rs2", hfp_w(1, 'h32, 4, 8, 13, 1), 32'd0, 1, 1);
    directed("FCMP.HF pair, odd rd", hfp_w(1, 'h30, 5, 8, 12, 1), 32'd0, 1, nofp);
    directed("FCMP.BF pair, odd rs2", hfp_w(1, 'h31, 5, 8, 13, 1), 32'd0, 1, 1);
    directed("FMIN.HF octet", hfp_w(1, 'h0C, 0, 8, 16, 3), 32'd0, 1, 1);
    directed("FMAX.BF without block", hfp_w(0, 'h1D, 0, 8, 16, 0), 32'd0, 1, 1);
    directed("FCVT.S.BF.H1, last op", hfp_w(3, 'h37, 0, 8, 16, 0), 32'd0, 1, nofp);
    for (int op = 'h38; op <= 'h3F; op++) begin
      directed($sformatf("class 6 op %0h", op), hfp_w(3, op, 0, 8, 16, 0), 32'd0, 1, 1);
    end
    directed("FADD.HF and FMA on X", hfp_w(1, 'h00, 0, 8, 16, 0), {
             1'b0, 3'd3, 2'd1, 6'h03, 6'd4, 6'd8, 6'd16, 2'd0}, 2, 1);
    directed("FADD.HF on X and FMA on Y", hfp_w(1, 'h00, 0, 8, 16, 0), {
             1'b0, 3'd3, 2'd2, 6'h03, 6'd4, 6'd8, 6'd16, 2'd0}, 2, nofp);
    directed("FCMP.HF and compare on X", hfp_w(1, 'h30, 0, 8, 16, 0), alu_w(1, 'h27, 0, 0, 0, 0), 2,
             1);
    directed("FCMP.BF on Y and compare on X", hfp_w(2, 'h31, 0, 8, 16, 0), alu_w(1, 'h27, 0, 0, 0, 0
             ), 2, nofp);
    directed("FMUL.BF and ALU write one register", hfp_w(1, 'h12, 4, 8, 16, 0), alu_w(
             1, 0, 4, 1, 2, 0), 2, 1);
    directed("IMMX before FADD.HF", {1'b0, 3'd7, 28'h1234567}, hfp_w(1, 'h00, 0, 8, 16, 0), 2, 1);
    if (FPU_EN) begin
      for (int op = 0; op <= 'h37; op++) begin
        bit flags_only, b_single, a_only, reads_c;
        logic [63:0] exp_x;
        int rs2;
        hfp_form(op, flags_only, b_single, a_only, reads_c);
        rs2   = b_single ? 13 : 12;
        exp_x = regs(8, 2);
        if (b_single) exp_x |= regs(13, 1);
        else if (!a_only) exp_x |= regs(12, 2);
        if (reads_c) exp_x |= regs(4, 2);
        directed_src($sformatf("class 6 op %0h on X", op), hfp_w(1, op, 4, 8, rs2, 1), exp_x, '0);
      end
      directed_src("FMAW.B.H1.BF on Y", hfp_w(2, 'h2E, 16, 8, 3, 2), '0, regs(16, 4) | regs(8, 4
                   ) | regs(3, 1));
      directed_src("FCMP.BF on X and Y", hfp_w(3, 'h31, 5, 1, 2, 0), regs(1, 1) | regs(2, 1), regs(
                   1, 1) | regs(2, 1));
      directed_src("FMA.B", {1'b0, 3'd3, 2'd1, 6'h08, 6'd4, 6'd8, 6'd13, 2'd1}, regs(4, 2) | regs(
                   8, 2) | regs(13, 1), '0);
    end
  endtask

  initial begin
    fetch_line_t l;
    dec_line_t exp;
    bit exp_bad;
    passed = 0;
    failed = 0;
    legal_lines = 0;
    illegal_lines = 0;
    pair1_lines = 0;
    quarter_lines = 0;
    movp_lines = 0;
    zw_branch_lines = 0;
    line = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    directed("two ALU X", alu_w(1, 0, 0, 1, 2, 0), alu_w(1, 0, 4, 1, 2, 0), 2, 1);
    directed("ALU X and ALU Y", alu_w(1, 0, 0, 1, 2, 0), alu_w(2, 0, 0, 1, 2, 0), 2, 0);
    directed("SIMD and ALU Y", alu_w(3, 0, 0, 1, 2, 0), alu_w(2, 0, 4, 1, 2, 0), 2, 1);
    directed("same X written by ALU and load", alu_w(1, 0, 4, 1, 2, 0), mem_w(0, 0, 2, 0, 4, 1, 0, 1
             ), 2, 1);
    directed("pointer is load target", mem_w(0, 0, 0, 4, 3, 3, 0, 1), 32'd0, 1, 1);
    directed("pointer is load target, offset mode", mem_w(0, 0, 0, 4, 3, 3, 5, 1), 32'd0, 1, 0);
    directed("two loads on port 0", mem_w(0, 0, 0, 0, 0, 1, 5, 1), mem_w(0, 0, 0, 1, 0, 2, 5, 1), 2,
             1);
    directed("split of one word", mem_w(0, 0, 0, 2, 0, 1, 0, 1), 32'd0, 1, 1);
    directed("misaligned quad", alu_w(1, 0, 2, 0, 0, 2), 32'd0, 1, 1);
    directed("compare flags twice", alu_w(1, 'h27, 0, 0, 0, 0), {
             1'b0, 3'd3, 2'd1, 6'h10, 6'd0, 6'd0, 6'd0, 2'd0}, 2, 1);
    directed("IMMX at end", {1'b0, 3'd7, 28'h1234567}, 32'd0, 1, 1);
    directed("IMMX before MOVI", {1'b0, 3'd7, 28'h1234567}, alu_w(1, 'h35, 0, 0, 0, 0), 2, 0);
    directed("IMMX before ADD", {1'b0, 3'd7, 28'h1234567}, alu_w(1, 0, 0, 0, 0, 0), 2, 1);
    directed("MAC op 3C", {1'b0, 3'd3, 2'd1, 6'h3C, 6'd0, 6'd8, 6'd16, 2'd0}, 32'd0, 1, 1);
    directed_hfp();
    directed_pair();

    for (int n = 0; n < LINES; n++) begin
      l = rand_line();
      exp_bad = ref_line(l, exp);
      line = l;
      #1;
      compare(l, exp, exp_bad);
      if (exp_bad) illegal_lines++;
      else begin
        legal_lines++;
        if (exp.pair1 != '0) pair1_lines++;
        if (exp.mem[0].route == ROUTE_QUARTER || exp.mem[1].route == ROUTE_QUARTER) quarter_lines++;
        for (int b = 0; b < 4; b++)
        if (line_alu(exp, b).valid && line_alu(exp, b).op == ALU_MOVP) begin
          movp_lines++;
          break;
        end
        if (exp.seq.valid && exp.seq.cond_pair) zw_branch_lines++;
      end
      @(negedge clk);
    end

    $display("lines: %0d legal, %0d illegal", legal_lines, illegal_lines);
    $display(
        "legal lines with: %0d Z or W operations, %0d quarter loads, %0d MOVP, %0d branches on ZF or WF",
        pair1_lines, quarter_lines, movp_lines, zw_branch_lines);
    if (BLOCKS == 4 && (pair1_lines == 0 || quarter_lines == 0 || movp_lines == 0 ||
                        zw_branch_lines == 0)) begin
      $fatal(1, "four-block lines were not exercised");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "decode test failed");
    $finish;
  end

endmodule
