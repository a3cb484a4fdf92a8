`timescale 1ns / 1ps

module tb_mem_lsu;
  import smg_pkg::*;
  import smg_mem_pkg::*;

  localparam int unsigned CYCLES_RANDOM = 6000;
  localparam int unsigned CYCLES_HOT = 3000;
  localparam int unsigned CYCLES_ECC = 1500;
  localparam word_t HOT_WORD = 32'h0000_8000;
  localparam word_t EXT_BASE = 32'h1000_0000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // design

  pipe_ctrl_t ctrl;
  mem_dec_t [1:0] e1_mem;
  word_t [1:0] e1_addr;
  word_t [1:0] e1_addr_up;
  vec_t [1:0] e1_st_x, e1_st_y, e1_st_ag;
  logic e2_wait;
  logic [1:0] e2_uncached;
  logic [1:0] e2_external;
  logic perf_refill;
  fault_t [1:0] e4_fault;
  ld_data_t [1:0] e4_ld;
  st_rec_t [1:0] e4_st;
  logic e4_unc_go, freeze, sq_empty;
  logic [1:0] e4_wp_halt;
  logic [1:0][31:0] wp_lo = '0, wp_hi = '0;
  logic [1:0] wp_en = '0, wp_on_load = '0, wp_on_store = '0, wp_fault = '0;
  dbg_mem_req_t dbg_req;
  logic dbg_gnt;
  dbg_mem_rsp_t dbg_rsp;
  unc_req_t unc_req;
  logic unc_gnt;
  unc_rsp_t unc_rsp;
  logic perf_bank_dma;
  ecc_ctrl_t ecc_ctrl = '0;
  ecc_evt_t [2:0] ecc_evt;
  ecc_rep_t ecc_rep;
  logic e4_exc;

  port_req_t [1:0] port_req;
  hb_vec_t [1:0] port_gnt;
  row_data_t [1:0][1:0] port_rdata, port_rdata_ram;
  row_chk_t [1:0][1:0] port_rchk;
  logic [1:0][1:0] port_rvalid;
  logic port_lost_dma;
  sq_req_t sq_req;
  logic sq_urgent;
  hb_vec_t sq_gnt;
  hb_write_t [HALF_BANKS-1:0] hb_write;
  row_pair_t dma_rows;
  logic dma_overlap;
  dma_req_t dma_req;
  logic dma_gnt;
  dma_rsp_t dma_rsp;
  row_chk_t [1:0][1:0] port_rchk_ram;
  ecc_evt_t [1:0] mem_ecc_evt;
  logic init_busy, dma_wr_err;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  tcm_req_t tcm_req;
  tcm_rsp_t tcm_rsp;

  smg_lsu u_lsu (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .ctrl_i              (ctrl),
      .ecc_ctrl_i          (ecc_ctrl),
      .sweep_wait_i        (1'b0),
      .e1_mem_i            (e1_mem),
      .e1_addr_i           (e1_addr),
      .e1_addr_up_i        (e1_addr_up),
      .e1_st_x_i           (e1_st_x),
      .e1_st_y_i           (e1_st_y),
      .e1_st_ag_i          (e1_st_ag),
      .e2_wait_o           (e2_wait),
      .e2_uncached_o       (e2_uncached),
      .e2_external_o       (e2_external),
      .e4_fault_o          (e4_fault),
      .e4_ld_o             (e4_ld),
      .e4_st_o             (e4_st),
      .e4_unc_go_i         (e4_unc_go),
      .e4_exc_i            (e4_exc),
      .dc_en_i             (1'b0),
      .dc_inv_i            (1'b0),
      .perf_refill_o       (perf_refill),
      .freeze_o            (freeze),
      .sq_empty_o          (sq_empty),
      .wp_lo_i             (wp_lo),
      .wp_hi_i             (wp_hi),
      .wp_en_i             (wp_en),
      .wp_on_load_i        (wp_on_load),
      .wp_on_store_i       (wp_on_store),
      .wp_fault_i          (wp_fault),
      .e4_wp_halt_o        (e4_wp_halt),
      .dbg_req_i           (dbg_req),
      .dbg_gnt_o           (dbg_gnt),
      .dbg_rsp_o           (dbg_rsp),
      .unc_req_o           (unc_req),
      .unc_gnt_i           (unc_gnt),
      .unc_rsp_i           (unc_rsp),
      .perf_bank_dma_o     (perf_bank_dma),
      .dmem_port_req_o     (port_req),
      .dmem_port_gnt_i     (port_gnt),
      .dmem_port_rdata_i   (port_rdata),
      .dmem_port_rchk_i    (port_rchk),
      .dmem_port_rvalid_i  (port_rvalid),
      .dmem_port_lost_dma_i(port_lost_dma),
      .dmem_sq_req_o       (sq_req),
      .dmem_sq_urgent_o    (sq_urgent),
      .dmem_sq_gnt_i       (sq_gnt),
      .dmem_hb_write_i     (hb_write),
      .dma_rows_i          (dma_rows),
      .dma_overlap_o       (dma_overlap),
      .ecc_evt_o           (ecc_evt),
      .ecc_rep_o           (ecc_rep)
  );

  smg_dmem u_dmem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_req_i     (port_req),
      .port_gnt_o     (port_gnt),
      .port_rdata_o   (port_rdata_ram),
      .port_rvalid_o  (port_rvalid),
      .port_lost_dma_o(port_lost_dma),
      .sq_req_i       (sq_req),
      .sq_urgent_i    (sq_urgent),
      .sq_gnt_o       (sq_gnt),
      .dma_req_i      (dma_req),
      .dma_overlap_i  (dma_overlap),
      .dma_rows_o     (dma_rows),
      .dma_gnt_o      (dma_gnt),
      .dma_rsp_o      (dma_rsp),
      .hb_write_o     (hb_write),
      .ecc_ctrl_i     ('0),
      .init_start_i   (1'b0),
      .init_busy_o    (init_busy),
      .port_rchk_o    (port_rchk_ram),
      .rep_i          ('0),
      .ecc_evt_o      (mem_ecc_evt),
      .dma_wr_err_o   (dma_wr_err)
  );

  // with EN clear the memory reports nothing
  always @(negedge clk) begin
    if (rst_n) begin
      check(mem_ecc_evt == '0 && !dma_wr_err && !init_busy && !dma_rsp.err,
            "no error report from the memory with EN clear");
    end
  end

  smg_dma_slave u_dma (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .port_rst_ni (rst_n),
      .axi_req_i   (axi_req),
      .axi_rsp_o   (axi_rsp),
      .dma_req_o   (dma_req),
      .dma_gnt_i   (dma_gnt),
      .dma_rsp_i   (dma_rsp),
      .dma_wr_err_i(dma_wr_err),
      .tcm_req_o   (tcm_req),
      .tcm_gnt_i   (1'b0),
      .tcm_rsp_i   ('0)
  );

  // Check bits are made here from the data the memory returns, and the bits of ecc_flip are
  // then flipped in every word the ports read, as if stored flipped.
  word_t ecc_flip = '0;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int h = 0; h < 2; h++) begin
        port_rchk[p][h]  = ecc_encode_row(port_rdata_ram[p][h]);
        port_rdata[p][h] = port_rdata_ram[p][h] ^ {ROW_WORDS{ecc_flip}};
      end
    end
  end

  // models

  logic [7:0] arch_mem[word_t];  // program order, core region
  logic [7:0] phys_mem[word_t];  // grant order, all of data memory in use
  logic [7:0] ext_mem [word_t];

  function automatic logic [7:0] rd_byte(ref logic [7:0] mem[word_t], input word_t a);
    return mem.exists(a) ? mem[a] : 8'hxx;
  endfunction

  // pipeline of the testbench, E1 to E4

  typedef struct {
    bit          valid;
    mem_dec_t    mem[2];
    word_t       addr[2];
    vec_t        x[2];
    vec_t        y[2];
    vec_t        ag[2];
    exc_cause_e  cause[2];  // expected, EXC_NONE if none
    bit          ext[2];
    bit          unc_err;
    vec_t        ext_data;
    int unsigned born;
    logic [1:0]  wp_halt;
  } line_t;

  line_t stage[4];  // E1 .. E4
  bit hot_mode = 1'b0;

  // DAB streaming over a window that DMA rewrites
  localparam word_t DAB_WIN = 32'h0000_0400;
  localparam int unsigned DAB_WIN_BYTES = 512;
  bit dab_mode = 1'b0;
  int unsigned dab_span = DAB_WIN_BYTES;  // loads stay on two rows, or stream through all
  logic [7:0] win_prev[DAB_WIN_BYTES], win_now[DAB_WIN_BYTES];
  int unsigned win_done = 0;  // cycle by which the last DMA rewrite was granted
  int unsigned cycle = 0, dab_win_loads = 0, dab_win_new = 0;
  word_t win_next[2] = '{DAB_WIN, DAB_WIN + 32'h102};
  always @(posedge clk) cycle <= cycle + 1;
  word_t dab_next[2] = '{32'h2, 32'h102};
  bit gen_on = 1'b0;

  function automatic bit in_dmem(word_t a);
    return a < DMEM_SIZE;
  endfunction

  function automatic bit in_ptcm(word_t a);
    return a >= PTCM_BASE && a < PTCM_BASE + PTCM_SIZE;
  endfunction

  // the fault rules, written from the memory chapter
  function automatic exc_cause_e fault_of(mem_dec_t m, word_t a);
    int unsigned bytes = 4 * (1 << m.n);
    word_t last = a + bytes - 1;
    bit dab = m.dab && !m.store;
    if (dab ? a[0] : (a[1:0] != 0)) return EXC_MISALIGN;
    if (in_dmem(a) && in_dmem(last) && last >= a) return EXC_NONE;
    if (in_ptcm(a) || in_ptcm(last)) return EXC_ACCESS;
    if (in_dmem(a) || in_dmem(last)) return EXC_ACCESS;
    if (a[31:5] != last[31:5]) return EXC_ACCESS;
    return EXC_NONE;
  endfunction

  function automatic vec_t rand_vec();
    vec_t v;
    for (int k = 0; k < VEC_WORDS; k++) v[k] = $urandom;
    return v;
  endfunction

  // core addresses: two small windows, one crossing from bank 0 into bank 1
  function automatic word_t core_addr(int unsigned bytes, bit half);
    word_t base, a;
    int unsigned span;
    if ($urandom_range(0, 3) == 0) begin
      base = 32'h0000_FFC0;
      span = 128;
    end else begin
      base = 32'h0000_0000;
      span = 512;
    end
    a = base + $urandom_range(0, span - bytes);
    a[0] = 1'b0;
    if (!half) a[1] = 1'b0;
    return a;
  endfunction

  function automatic bit reads_dmem(line_t l, int p);
    return l.mem[p].valid && !l.mem[p].store && !l.ext[p] && l.cause[p] == EXC_NONE;
  endfunction

  function automatic line_t new_line();
    line_t l;
    int unsigned nports;
    l.valid = 1'b1;
    l.born = cycle;
    l.wp_halt = '0;
    l.unc_err = ($urandom_range(0, 9) == 0);
    l.ext_data = rand_vec();
    nports = $urandom_range(0, 2);
    for (int p = 0; p < 2; p++) begin
      mem_dec_t m;
      word_t a;
      int unsigned kind;
      m = '0;
      m.valid = (p == 0) ? (nports != 0) : (nports == 2 || (nports == 1 && $urandom_range(0, 1)));
      m.store = $urandom_range(0, 2) == 0;
      m.n = grp_size_e'($urandom_range(0, 3));
      m.route = m.store ? route_e'($urandom_range(0, 2)) : route_e'($urandom_range(0, 5));
      if (m.route == ROUTE_SPLIT && m.n == SZ_SINGLE) m.n = SZ_PAIR;
      m.dab = !m.store && $urandom_range(0, 2) == 0;
      if ($countones(ecc_flip) > 1) m.dab = 1'b0;
      m.reg_idx = cb_idx_t'($urandom_range(0, 7) * 8);
      kind = $urandom_range(0, 99);
      if (dab_mode) begin
        // both ports stream DAB loads through the window
        m.valid = 1'b1;
        m.store = 1'b0;
        m.dab   = 1'b1;
        m.route = ROUTE_X;
        if (win_next[p] + (4 << m.n) > DAB_WIN + dab_span) win_next[p] = DAB_WIN + 2 * p;
        a = win_next[p];
        win_next[p] = a + (4 << m.n);
      end else if (hot_mode) begin
        // port 0 stores to one word, port 1 loads its half-bank
        m.valid = 1'b1;
        m.dab   = 1'b0;
        if (p == 0) begin
          m.store = 1'b1;
          m.n = SZ_SINGLE;
          m.route = ROUTE_X;
          a = HOT_WORD;
        end else begin
          m.store = 1'b0;
          m.route = ROUTE_X;
          a = HOT_WORD + 32'h40 * $urandom_range(1, 3) + 4 * $urandom_range(0, 8 - (1 << m.n));
        end
      end else if (kind < 3) begin
        a = core_addr(4 << m.n, 1'b1) | 32'h1;  // misaligned
      end else if (kind < 5) begin
        a = $urandom_range(0, 1) ? PTCM_BASE + 32'h100 : DMEM_SIZE - 16;
      end else if (kind < 10) begin
        a = EXT_BASE + 32 * $urandom_range(0, 7) + 4 * $urandom_range(0, 7);
        if (m.dab) a = a + 2 * $urandom_range(0, 1);
      end else begin
        a = core_addr(4 << m.n, m.dab);
        // DAB loads mostly stream on from the last one of their port
        if (m.dab && $urandom_range(0, 3) != 0 && dab_next[p] + (4 << m.n) <= 32'h200) begin
          a = dab_next[p];
        end
        if (m.dab) dab_next[p] = (a + (4 << m.n) + 32 >= 32'h200) ? 32'h2 : a + (4 << m.n);
      end
      l.mem[p] = m;
      l.addr[p] = a;
      l.x[p] = rand_vec();
      l.y[p] = rand_vec();
      l.ag[p] = rand_vec();
      l.ext[p] = m.valid && !in_dmem(a) && !in_ptcm(a);
      l.cause[p] = m.valid ? fault_of(m, a) : EXC_NONE;
      // watchpoints: any byte of the access in the inclusive range
      for (int w = 0; w < 2; w++) begin
        if (m.valid && wp_en[w] && (m.store ? wp_on_store[w] : wp_on_load[w]) &&
            a <= wp_hi[w] && a + (4 << m.n) - 1 >= wp_lo[w]) begin
          if (wp_fault[w]) l.cause[p] = EXC_WATCH;
          else l.wp_halt[w] = 1'b1;
        end
      end
    end
    if (l.mem[0].valid && l.mem[1].valid && l.ext[0] && l.ext[1]) begin
      if (l.cause[1] == EXC_NONE) l.cause[1] = EXC_ACCESS;
    end
    // with two bits flipped every data-memory load finds an uncorrectable first word
    for (int p = 0; p < 2; p++) begin
      if ($countones(ecc_flip) > 1 && ecc_ctrl.en && reads_dmem(l, p)) l.cause[p] = EXC_MEMERR;
    end
    return l;
  endfunction

  function automatic bit line_faults(line_t l);
    return l.valid && (l.cause[0] != EXC_NONE || l.cause[1] != EXC_NONE);
  endfunction

  // store data in address order, by route
  function automatic vec_t store_data(line_t l, int p);
    vec_t d;
    int unsigned n = 1 << l.mem[p].n;
    unique case (l.mem[p].route)
      ROUTE_Y: d = l.y[p];
      ROUTE_J, ROUTE_K: d = l.ag[p];
      ROUTE_SPLIT: begin
        for (int k = 0; k < VEC_WORDS; k++) d[k] = (k < n / 2) ? l.x[p][k] : l.y[p][k-n/2];
      end
      default: d = l.x[p];
    endcase
    return d;
  endfunction

  // drive E1
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      e1_mem[p] = stage[0].valid ? stage[0].mem[p] : '0;
      e1_addr[p] = stage[0].addr[p];
      e1_addr_up[p] = stage[0].addr[p] + 32'd32;
      e1_st_x[p] = stage[0].x[p];
      e1_st_y[p] = stage[0].y[p];
      e1_st_ag[p] = stage[0].ag[p];
    end
  end

  logic e4_fault_any, do_commit, do_flush, frozen, other_freeze, do_kill;
  always @(posedge clk) other_freeze <= ($urandom_range(0, 99) < 2) && gen_on;
  always @(posedge clk) do_kill <= ($urandom_range(0, 199) == 0) && gen_on;
  assign frozen = freeze || other_freeze;
  assign e4_fault_any = stage[3].valid && (e4_fault[0].valid || e4_fault[1].valid);
  assign e4_unc_go = stage[3].valid && !line_faults(stage[3]);
  assign do_commit = stage[3].valid && !frozen && !e4_fault_any;
  assign do_flush = stage[3].valid && !frozen && e4_fault_any;
  assign e4_exc = do_flush;

  always_comb begin
    ctrl = '0;
    ctrl.freeze = frozen;
    ctrl.e2_wait = e2_wait;
    ctrl.commit = do_commit;
    ctrl.kill = do_flush ? 3'b111 : (do_kill && !frozen) ? 3'b011 : 3'b000;
  end

  // expected stores on their way to memory, for the drain check
  typedef struct {
    word_t addr;
    int unsigned count;
    vec_t data;
    bit done[2];  // [odd]
  } sq_exp_t;
  sq_exp_t sq_exp[$];

  int unsigned lines_committed = 0, loads_checked = 0, faults_seen = 0, kills = 0;
  int unsigned cov_wp_halt = 0, cov_wp_fault = 0;
  int unsigned cov_wait = 0, cov_freeze = 0, cov_urgent = 0, cov_dab_hit = 0, cov_unc = 0;
  int unsigned cov_lost_dma = 0, cov_two_port = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (e2_wait) cov_wait++;
      if (freeze) cov_freeze++;
      if (sq_urgent) cov_urgent++;
      if (unc_gnt) cov_unc++;
      if (perf_bank_dma) cov_lost_dma++;
      if ((port_gnt[0] & port_req[1].hb) != '0) cov_two_port++;
      if (u_lsu.g_dab[0].fill == '0 && u_lsu.r_acc[0].dab && u_lsu.r_need[0] &&
          u_lsu.r_hit[0] != '0) begin
        cov_dab_hit++;
      end
    end
  end

  task automatic commit_line(line_t l);
    for (int p = 0; p < 2; p++) begin
      if (!l.mem[p].valid || l.mem[p].store) continue;
      for (int b = 0; b < (4 << l.mem[p].n); b++) begin
        logic [7:0] exp, got;
        word_t a = l.addr[p] + b;
        got = e4_ld[p].data[b/4][8*(b%4)+:8];
        exp = l.ext[p] ? l.ext_data[(a%32)/4][8*(a%4)+:8] : rd_byte(arch_mem, a);
        // in the rewritten window a load started after the rewrite sees only new data,
        // and an older one sees old or new data
        if (a >= DAB_WIN && a < DAB_WIN + DAB_WIN_BYTES) begin
          exp = win_now[a-DAB_WIN];
          if (l.born <= win_done && got === win_prev[a-DAB_WIN]) exp = got;
        end
        if ($isunknown(exp) || got !== exp) begin
          check(1'b0, $sformatf(
                "load port %0d addr %h byte %0d got %h exp %h born %0d rewrite %0d prev %h dab %0d",
                p,
                l.addr[p],
                b,
                got,
                exp,
                l.born,
                win_done,
                (a >= DAB_WIN && a < DAB_WIN + DAB_WIN_BYTES) ? win_prev[a-DAB_WIN] : 8'h0,
                l.mem[p].dab
                ));
          break;
        end
      end
      check(e4_ld[p].valid && e4_ld[p].route == l.mem[p].route && e4_ld[p].n == l.mem[p].n,
            "load record");
      if (l.addr[p] >= DAB_WIN && l.addr[p] < DAB_WIN + DAB_WIN_BYTES) begin
        dab_win_loads++;
        if (l.born > win_done) dab_win_new++;
      end
      loads_checked++;
    end
    for (int p = 0; p < 2; p++) begin
      if (!l.mem[p].valid || !l.mem[p].store) continue;
      check(e4_st[p].valid && e4_st[p].addr == l.addr[p] && e4_st[p].data == store_data(l, p
            ) && e4_st[p].uncached == l.ext[p], $sformatf("store record port %0d", p));
      if (!l.ext[p]) begin
        sq_exp_t e;
        vec_t d = store_data(l, p);
        for (int b = 0; b < (4 << l.mem[p].n); b++) arch_mem[l.addr[p]+b] = d[b/4][8*(b%4)+:8];
        e.addr = l.addr[p];
        e.count = 1 << l.mem[p].n;
        e.data = d;
        e.done[0] = 1'b1;
        e.done[1] = 1'b1;
        for (int k = 0; k < e.count; k++) e.done[(e.addr+4*k)>>5&1] = 1'b0;
        sq_exp.push_back(e);
      end
    end
    lines_committed++;
  endtask

  // expected faults, checked when the line leaves E4
  task automatic check_faults(line_t l);
    for (int p = 0; p < 2; p++) begin
      exc_cause_e exp = l.cause[p];
      if (exp == EXC_NONE && l.ext[p] && l.unc_err && !line_faults(l)) exp = EXC_AXI;
      if (exp == EXC_NONE) begin
        check(!e4_fault[p].valid, $sformatf("no fault port %0d addr %h", p, l.addr[p]));
      end else begin
        check(
            e4_fault[p].valid && e4_fault[p].cause == exp && e4_fault[p].addr == l.addr[p] &&
                  e4_fault[p].detail == 8'(p),
            $sformatf(
            "fault port %0d addr %h exp %s got %0d/%s",
            p,
            l.addr[p],
            exp.name(),
            e4_fault[p].valid,
            e4_fault[p].cause.name()
            ));
      end
    end
  endtask

  // Load errors are reported as the line leaves E4 and the repair is queued in that cycle, but the
  // event reaches ecc_evt_o a cycle later. The line, the code setting and the repair of the report
  // cycle are kept and checked against the event in the next one. A DAB load may still use a row
  // kept from before the flip, which reads clean.
  int unsigned cov_ce = 0, cov_ue = 0;
  bit ecc_due = 1'b0;
  line_t ecc_line;
  word_t ecc_line_flip;
  bit ecc_line_en;
  ecc_rep_t ecc_line_rep;

  task automatic check_ecc(line_t l, word_t flip, bit en, ecc_rep_t rep);
    bit any_ce = 1'b0;
    bit found, double, fields;
    double = $countones(flip) > 1;
    for (int p = 0; p < 2; p++) begin
      found = flip != '0 && en;
      found &= l.cause[p] == EXC_MEMERR || reads_dmem(l, p);
      fields = ecc_evt[p].ce == !double && ecc_evt[p].ue == double;
      fields &= ecc_evt[p].syn == ecc_encode(flip);
      fields &= l.mem[p].dab || ecc_evt[p].waddr == l.addr[p][17:2];
      if (!found) begin
        check(!ecc_evt[p].ce && !ecc_evt[p].ue, $sformatf("no error event port %0d", p));
      end else if (l.mem[p].dab && !ecc_evt[p].ce) begin
        check(!ecc_evt[p].ue, $sformatf("DAB load error event port %0d", p));
      end else begin
        check(fields, $sformatf("error event port %0d addr %h got %p", p, l.addr[p], ecc_evt[p]));
        if (ecc_evt[p].ce) cov_ce++;
        if (ecc_evt[p].ue) cov_ue++;
      end
      any_ce |= ecc_evt[p].ce;
    end
    check(rep.valid == any_ce, "repair queued a cycle ahead of a corrected load's event");
    if (ecc_evt[0].ce && !l.mem[0].dab) begin
      check(rep.hb == {l.addr[0][17:16], l.addr[0][5]} && rep.row == l.addr[0][15:6], "repair row");
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (ecc_due) begin
        check_ecc(ecc_line, ecc_line_flip, ecc_line_en, ecc_line_rep);
      end else begin
        check(!ecc_evt[0].ce && !ecc_evt[0].ue && !ecc_evt[1].ce && !ecc_evt[1].ue,
              "load error events only in the cycle after a line leaves E4");
      end
      ecc_due       <= !frozen && stage[3].valid;
      ecc_line      <= stage[3];
      ecc_line_flip <= ecc_flip;
      ecc_line_en   <= ecc_ctrl.en;
      ecc_line_rep  <= ecc_rep;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !frozen) begin
      if (stage[3].valid) begin
        check_faults(stage[3]);
        check(e4_wp_halt == stage[3].wp_halt, "watchpoint halt");
        if (stage[3].wp_halt != '0) cov_wp_halt++;
        if (stage[3].cause[0] == EXC_WATCH || stage[3].cause[1] == EXC_WATCH) cov_wp_fault++;
        if (do_commit) commit_line(stage[3]);
        else faults_seen++;
      end
      if (do_flush) begin
        stage[0].valid <= 1'b0;
        stage[1].valid <= 1'b0;
        stage[2].valid <= 1'b0;
        stage[3].valid <= 1'b0;
      end else if (ctrl.kill[1]) begin
        stage[3] <= stage[2];
        stage[2].valid <= 1'b0;
        stage[1].valid <= 1'b0;
        stage[0].valid <= 1'b0;
        kills++;
      end else if (e2_wait) begin
        stage[3] <= stage[2];
        stage[2].valid <= 1'b0;
      end else begin
        stage[3] <= stage[2];
        stage[2] <= stage[1];
        stage[1] <= stage[0];
        if (gen_on && $urandom_range(0, 9) != 0) stage[0] <= new_line();
        else stage[0].valid <= 1'b0;
      end
    end
  end

  // uncached accesses

  // debug accesses, made only with the pipeline empty
  bit dbg_busy = 1'b0, dbg_write, dbg_unc_err;
  word_t dbg_addr;
  vec_t dbg_unc_data;
  int unsigned dbg_done = 0;

  task automatic debug_access(word_t addr, bit write);
    automatic word_t wdata = $urandom;
    automatic int unsigned guard = 0;
    bit exp_err, ecc_read;
    word_t exp_rdata;
    ecc_rep_t rep;
    dbg_busy = 1'b1;
    dbg_addr = addr;
    dbg_write = write;
    dbg_unc_err = $urandom_range(0, 4) == 0;
    dbg_unc_data = rand_vec();
    exp_err = (addr[1:0] != 0) || in_ptcm(addr) || (!in_dmem(addr) && dbg_unc_err);
    ecc_read = in_dmem(addr) && !exp_err && !write && ecc_ctrl.en && ecc_flip != '0;
    if (ecc_read && $countones(ecc_flip) > 1) exp_err = 1'b1;
    if (in_dmem(addr)) begin
      for (int b = 0; b < 4; b++) exp_rdata[8*b+:8] = rd_byte(arch_mem, addr + b);
    end else begin
      exp_rdata = dbg_unc_data[addr[4:2]];
    end
    @(negedge clk);
    dbg_req.valid = 1'b1;
    dbg_req.write = write;
    dbg_req.addr  = addr;
    dbg_req.wdata = wdata;
    // the grant is seen once the request has settled, ahead of the edge that takes it
    #0.1;
    while (!dbg_gnt && guard < 1000) begin
      @(negedge clk);
      #0.1;
      guard++;
    end
    // the write enters the store queue with the grant
    if (!exp_err && write && in_dmem(addr)) begin
      sq_exp_t e;
      for (int b = 0; b < 4; b++) arch_mem[addr+b] = wdata[8*b+:8];
      e.addr = addr;
      e.count = 1;
      e.data = '0;
      e.data[0] = wdata;
      e.done[addr[5]] = 1'b0;
      e.done[!addr[5]] = 1'b1;
      sq_exp.push_back(e);
    end
    @(negedge clk);
    dbg_req = '0;
    while (!dbg_rsp.valid && guard < 1000) begin
      @(negedge clk);
      guard++;
    end
    check(guard < 1000 && dbg_rsp.err == exp_err, $sformatf(
          "debug %s at %h error %0d", write ? "write" : "read", addr, dbg_rsp.err));
    if (!exp_err && !write) begin
      check(!$isunknown(exp_rdata) && dbg_rsp.rdata == exp_rdata, $sformatf(
            "debug read at %h got %h expected %h", addr, dbg_rsp.rdata, exp_rdata));
    end
    // the repair is queued with the answer and the event follows a cycle later
    rep = ecc_rep;
    @(negedge clk);
    if (ecc_read) begin
      automatic bit double = $countones(ecc_flip) > 1;
      automatic bit fields = ecc_evt[2].ce == !double && ecc_evt[2].ue == double;
      fields &= ecc_evt[2].waddr == addr[17:2] && ecc_evt[2].syn == ecc_encode(ecc_flip);
      fields &= rep.valid == !double;
      fields &= double || (rep.hb == {addr[17:16], addr[5]} && rep.row == addr[15:6]);
      check(fields, $sformatf("debug read error event at %h got %p", addr, ecc_evt[2]));
    end else begin
      check(!ecc_evt[2].ce && !ecc_evt[2].ue && !rep.valid, "no debug read error event");
    end
    dbg_busy = 1'b0;
    dbg_done++;
  endtask

  // empty the pipeline, then debug accesses and new watchpoints
  task automatic quiet_period();
    gen_on = 1'b0;
    while (stage[0].valid || stage[1].valid || stage[2].valid || stage[3].valid) @(posedge clk);
    repeat (3) @(posedge clk);
    for (int i = 0; i < 10; i++) begin
      word_t a;
      case ($urandom_range(
          0, 5
      ))
        0, 1: a = 4 * $urandom_range(0, 127);
        2: a = 32'h0000_FFE0 + 4 * $urandom_range(0, 15);
        3: a = EXT_BASE + 4 * $urandom_range(0, 63);
        4: a = PTCM_BASE + 4 * $urandom_range(0, 63);
        default: a = 4 * $urandom_range(0, 127) + $urandom_range(1, 3);
      endcase
      debug_access(a, $urandom_range(0, 1));
    end
    for (int w = 0; w < 2; w++) begin
      wp_en[w] = $urandom_range(0, 3) != 0;
      wp_lo[w] = $urandom_range(0, 3) != 0 ? $urandom_range(0, 32'h1ff) :
          EXT_BASE + $urandom_range(0, 255);
      wp_hi[w] = wp_lo[w] + $urandom_range(0, 255);
      wp_on_load[w] = $urandom_range(0, 2) != 0;
      wp_on_store[w] = $urandom_range(0, 2) != 0;
      wp_fault[w] = 1'(w) ^ 1'(dbg_done / 10);
    end
    gen_on = 1'b1;
  endtask

  int unsigned unc_delay;
  bit unc_busy = 1'b0;
  always @(posedge clk) begin
    unc_gnt <= 1'b0;
    unc_rsp <= '0;
    if (!rst_n) begin
      unc_busy <= 1'b0;
    end else if (unc_req.valid && !unc_busy && !unc_gnt) begin
      if ($urandom_range(0, 2) == 0) begin
        unc_gnt <= 1'b1;
        // some responses come with the grant
        if ($urandom_range(0, 3) == 0) begin
          unc_rsp.valid <= 1'b1;
          unc_rsp.err   <= dbg_busy ? dbg_unc_err : stage[3].unc_err;
          unc_rsp.rdata <= dbg_busy ? dbg_unc_data : stage[3].ext_data;
        end else begin
          unc_busy  <= 1'b1;
          unc_delay <= $urandom_range(0, 4);
        end
        if (dbg_busy) begin
          check(
              !stage[3].valid && unc_req.addr == dbg_addr && unc_req.count == 4'd1 &&
                    unc_req.write == dbg_write,
              "debug uncached access");
        end else begin
          check(
              stage[3].valid && unc_req.addr == (stage[3].ext[0] ? stage[3].addr[0] :
                                                     stage[3].addr[1]),
              "uncached address");
        end
      end
    end else if (unc_busy) begin
      if (unc_delay == 0) begin
        unc_busy <= 1'b0;
        unc_rsp.valid <= 1'b1;
        unc_rsp.err <= dbg_busy ? dbg_unc_err : stage[3].unc_err;
        unc_rsp.rdata <= dbg_busy ? dbg_unc_data : stage[3].ext_data;
      end else begin
        unc_delay <= unc_delay - 1;
      end
    end
  end

  // store-queue drain against the expected stores

  always @(posedge clk) begin
    if (rst_n && sq_gnt != '0) begin
      if (sq_exp.size() == 0) begin
        check(1'b0, "store drained with none expected");
      end else begin
        for (int h = 0; h < HALF_BANKS; h++) begin
          if (!sq_gnt[h]) continue;
          if (sq_exp[0].done[h%2]) begin
            check(1'b0, $sformatf("half-bank %0d written twice or out of order", h));
            continue;
          end
          for (int k = 0; k < sq_exp[0].count; k++) begin
            automatic word_t a = sq_exp[0].addr + 4 * k;
            if (((a >> 5) & 1) != (h % 2)) continue;
            check(((a >> 16) & 3) == (h / 2), "drain bank");
            for (int b = 0; b < 4; b++) phys_mem[a+b] = sq_exp[0].data[k][8*b+:8];
          end
          sq_exp[0].done[h%2] = 1'b1;
        end
        if (sq_exp[0].done[0] && sq_exp[0].done[1]) void'(sq_exp.pop_front());
      end
    end
  end

  // AXI master on the DMA port

  typedef struct {
    word_t addr;
    bmask_t strb;
    row_data_t data;
    bit last;
  } wbeat_t;
  typedef struct {
    word_t addr;
    logic [AXI_IDW-1:0] id;
    bit last;
    bit decerr;
  } rbeat_t;

  wbeat_t w_todo[$];  // W channel data, in order
  wbeat_t w_mem[$];  // write beats expected at the memory port
  rbeat_t r_mem[$];  // read beats expected at the memory port
  rbeat_t r_axi[$];  // read beats expected on R
  row_data_t r_data[$];  // data captured at the grant
  axi_resp_e b_exp[$];
  axi_ax_t aw_todo[$], ar_todo[$];

  logic [HALF_BANKS-1:0][REQUESTERS-1:0] arb_gnt;
  logic [HALF_BANKS-1:0][2:0] arb_wait;
  logic [HALF_BANKS-1:0] arb_lock;
  for (genvar h = 0; h < HALF_BANKS; h++) begin : g_probe
    assign arb_gnt[h]  = u_dmem.g_hb[h].u_arb.gnt_o;
    assign arb_wait[h] = u_dmem.g_hb[h].u_arb.wait_q;
    assign arb_lock[h] = u_dmem.g_hb[h].u_arb.lock_o;
  end

  string hist[$];
  always @(posedge clk) begin
    if (hist.size() > 8) void'(hist.pop_front());
    hist.push_back($sformatf(
                   "%0t v%0d hb%0d w%0d gnt%0d wait%0d lock%0d arb%b sqreq%b urg%0d p0%b p1%b twait%0d",
                   $time,
                   dma_req.valid,
                   dma_req.hb,
                   dma_req.write,
                   dma_gnt,
                   arb_wait[0],
                   arb_lock[0],
                   arb_gnt[0],
                   sq_req.hb,
                   sq_urgent,
                   port_req[0].hb,
                   port_req[1].hb,
                   dma_wait
                   ));
  end

  int unsigned dma_wait = 0, dma_wait_max = 0, dma_beats = 0;

  function automatic word_t beat_addr(axi_ax_t ax, int i);
    word_t step = 1 << ax.size;
    word_t a = ax.addr;
    for (int k = 0; k < i; k++) begin
      if (ax.burst == AXI_BURST_WRAP) begin
        word_t wrap = step * (ax.len + 1);
        a = (a / wrap) * wrap + ((a + step) % wrap);
      end else begin
        a = (a / step) * step + step;
      end
    end
    return a;
  endfunction

  task automatic queue_write(word_t addr, int len, int size, axi_burst_e burst, bit narrow_strb);
    axi_ax_t ax;
    bit decerr;
    ax = '0;
    ax.id = 4'($urandom);
    ax.addr = addr;
    ax.len = 8'(len);
    ax.size = 3'(size);
    ax.burst = burst;
    decerr = !in_dmem(addr) && !in_ptcm(addr);
    aw_todo.push_back(ax);
    for (int i = 0; i <= len; i++) begin
      wbeat_t wb;
      word_t  a = beat_addr(ax, i);
      wb.addr = a;
      wb.last = (i == len);
      wb.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      wb.strb = '0;
      for (int b = a % 32; b < (a % 32) + (1 << size) - (a % (1 << size)); b++) begin
        wb.strb[b] = narrow_strb ? $urandom_range(0, 1) : 1'b1;
      end
      w_todo.push_back(wb);
      if (!decerr) w_mem.push_back(wb);
    end
    b_exp.push_back(decerr ? AXI_RESP_DECERR : AXI_RESP_OKAY);
  endtask

  task automatic queue_read(word_t addr, int len, int size, axi_burst_e burst);
    axi_ax_t ax;
    bit decerr;
    ax = '0;
    ax.id = 4'($urandom);
    ax.addr = addr;
    ax.len = 8'(len);
    ax.size = 3'(size);
    ax.burst = burst;
    decerr = !in_dmem(addr) && !in_ptcm(addr);
    ar_todo.push_back(ax);
    for (int i = 0; i <= len; i++) begin
      rbeat_t rb;
      rb.addr = beat_addr(ax, i);
      rb.id = ax.id;
      rb.last = (i == len);
      rb.decerr = decerr;
      r_axi.push_back(rb);
      if (!decerr) r_mem.push_back(rb);
    end
  endtask

  // AW, W and AR with random gaps, B and R with random backpressure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_req <= '0;
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        void'(aw_todo.pop_front());
        axi_req.aw_valid <= 1'b0;
      end else if (!axi_req.aw_valid && aw_todo.size() != 0 && $urandom_range(0, 3) != 0) begin
        axi_req.aw_valid <= 1'b1;
        axi_req.aw <= aw_todo[0];
      end

      if (axi_req.w_valid && axi_rsp.w_ready) begin
        void'(w_todo.pop_front());
        axi_req.w_valid <= 1'b0;
      end else if (!axi_req.w_valid && w_todo.size() != 0 && $urandom_range(0, 4) != 0) begin
        axi_req.w_valid <= 1'b1;
        axi_req.w.data  <= w_todo[0].data;
        axi_req.w.strb  <= w_todo[0].strb;
        axi_req.w.last  <= w_todo[0].last;
      end

      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        void'(ar_todo.pop_front());
        axi_req.ar_valid <= 1'b0;
      end else if (!axi_req.ar_valid && ar_todo.size() != 0 && $urandom_range(0, 3) != 0) begin
        axi_req.ar_valid <= 1'b1;
        axi_req.ar <= ar_todo[0];
      end

      axi_req.b_ready <= $urandom_range(0, 3) != 0;
      axi_req.r_ready <= $urandom_range(0, 3) != 0;
    end
  end

  // memory port monitor: beats granted in order, models updated in grant order
  always @(posedge clk) begin
    if (rst_n && dma_req.valid) begin
      if (dma_gnt) begin
        dma_wait <= 0;
        dma_beats++;
        if (dma_req.write) begin
          if (w_mem.size() == 0) check(1'b0, "DMA write beat not expected");
          else begin
            automatic wbeat_t wb = w_mem.pop_front();
            check(
                dma_req.hb == {wb.addr[17:16], wb.addr[5]} && dma_req.row == wb.addr[15:6] &&
                      dma_req.strb == wb.strb && dma_req.data == wb.data,
                "DMA write beat");
            for (int b = 0; b < ROW_BYTES; b++) begin
              if (wb.strb[b]) phys_mem[{wb.addr[31:5], 5'(b)}] = wb.data[8*b+:8];
            end
          end
        end else begin
          if (r_mem.size() == 0) check(1'b0, "DMA read beat not expected");
          else begin
            automatic rbeat_t rb = r_mem.pop_front();
            row_data_t d;
            check(dma_req.hb == {rb.addr[17:16], rb.addr[5]} && dma_req.row == rb.addr[15:6],
                  "DMA read beat");
            for (int b = 0; b < ROW_BYTES; b++)
            d[8*b+:8] = rd_byte(phys_mem, {rb.addr[31:5], 5'(b)});
            r_data.push_back(d);
          end
        end
      end else begin
        dma_wait <= dma_wait + 1;
        if (dma_wait + 1 > dma_wait_max) dma_wait_max <= dma_wait + 1;
        check(dma_wait + 1 <= DMA_WAIT_MAX, "DMA waited more than three cycles");
        if (dma_wait + 1 > DMA_WAIT_MAX && failed < 3) begin
          foreach (hist[i]) $display("%s", hist[i]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && axi_rsp.r_valid && axi_req.r_ready) begin
      if (r_axi.size() == 0) check(1'b0, "R beat not expected");
      else begin
        automatic rbeat_t rb = r_axi.pop_front();
        check(axi_rsp.r.id == rb.id && axi_rsp.r.last == rb.last, "R id and last");
        if (rb.decerr) begin
          check(axi_rsp.r.resp == AXI_RESP_DECERR, "R decode error");
        end else begin
          automatic row_data_t d = r_data.pop_front();
          check(!$isunknown(d) && axi_rsp.r.resp == AXI_RESP_OKAY && axi_rsp.r.data === d,
                $sformatf("R data at %h", rb.addr));
        end
      end
    end
    if (rst_n && axi_rsp.b_valid && axi_req.b_ready) begin
      if (b_exp.size() == 0) check(1'b0, "B not expected");
      else check(axi_rsp.b.resp == b_exp.pop_front(), "B response");
    end
  end

  // stimulus

  task automatic random_dma();
    word_t a;
    int size, len;
    axi_burst_e burst;
    size  = $urandom_range(0, 3) == 0 ? $urandom_range(0, 4) : 5;
    burst = $urandom_range(0, 2) == 0 ? AXI_BURST_WRAP : AXI_BURST_INCR;
    if (burst == AXI_BURST_WRAP) len = (2 << $urandom_range(0, 2)) - 1;
    else len = $urandom_range(0, 7);
    // DMA works in bank 2 and reads the core's window, never crossing a page
    if ($urandom_range(0, 1)) begin
      a = 32'h0002_0000 + 32'h1000 * $urandom_range(0, 1) +
          $urandom_range(0, 4096 - ((len + 1) << size));
      if (burst == AXI_BURST_WRAP) a = a & ~((1 << size) - 1);
      if ($urandom_range(0, 19) == 0) a = 32'h2000_0000 + a[11:0];
      queue_write(a, len, size, burst, size < 5 || $urandom_range(0, 3) == 0);
    end else begin
      if ($urandom_range(0, 2) == 0) a = $urandom_range(0, 512 - ((len + 1) << size));
      else a = 32'h0002_0000 + $urandom_range(0, 8192 - ((len + 1) << size));
      if (a[12] != ((a + ((len + 1) << size) - 1) >> 12 & 1)) a = a & ~32'hfff;
      if (burst == AXI_BURST_WRAP) a = a & ~((1 << size) - 1);
      queue_read(a, len, size, burst);
    end
  endtask

  task automatic wait_dma_idle();
    int unsigned guard = 0;
    while ((aw_todo.size() || w_todo.size() || ar_todo.size() || r_axi.size() || b_exp.size()) &&
           guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 20000, "DMA traffic finished");
  endtask

  initial begin : preload
    word_t a;
    // data memory preload by DMA, every row the test touches
    rst_n   = 1'b0;
    dbg_req = '0;
    gen_on  = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    for (a = 0; a < 32'h200; a += 32) queue_write(a, 0, 5, AXI_BURST_INCR, 1'b0);
    for (a = 32'hFFC0; a < 32'h10040; a += 32) queue_write(a, 0, 5, AXI_BURST_INCR, 1'b0);
    for (a = 32'h8000; a < 32'h8100; a += 32) queue_write(a, 0, 5, AXI_BURST_INCR, 1'b0);
    for (a = DAB_WIN; a < DAB_WIN + DAB_WIN_BYTES; a += 32) begin
      queue_write(a, 0, 5, AXI_BURST_INCR, 1'b0);
    end
    for (a = DMEM_SIZE - 64; a < DMEM_SIZE; a += 32) queue_write(a, 0, 5, AXI_BURST_INCR, 1'b0);
    for (a = 32'h20000; a < 32'h22000; a += 256) queue_write(a, 7, 5, AXI_BURST_INCR, 1'b0);
    wait_dma_idle();
    foreach (phys_mem[k]) if (k < 32'h20000 || k >= DMEM_SIZE - 64) arch_mem[k] = phys_mem[k];
    foreach (win_now[i]) win_now[i] = phys_mem[DAB_WIN+i];
    win_prev = win_now;

    // random core lines with DMA traffic
    gen_on   = 1'b1;
    for (int c = 0; c < CYCLES_RANDOM; c++) begin
      @(posedge clk);
      if (aw_todo.size() + ar_todo.size() < 4 && $urandom_range(0, 3) == 0) random_dma();
      if (c % 1500 == 1499) quiet_period();
    end
    wp_en = '0;

    // one word stored every line while DMA writes it and port 1 loads its half-bank
    hot_mode = 1'b1;
    for (int c = 0; c < CYCLES_HOT; c++) begin
      @(posedge clk);
      if (aw_todo.size() + ar_todo.size() < 4) begin
        if ($urandom_range(0, 2) != 0) begin
          queue_write(HOT_WORD, 0, $urandom_range(2, 5), AXI_BURST_INCR, $urandom_range(0, 2) == 0);
        end else queue_read(HOT_WORD, 0, 5, AXI_BURST_INCR);
      end
    end
    hot_mode = 1'b0;

    // DAB loads stream through a window while DMA rewrites it whole
    dab_mode = 1'b1;
    for (int round = 0; round < 40; round++) begin
      dab_span = (round % 2) ? 64 : DAB_WIN_BYTES;
      repeat ($urandom_range(5, 40)) @(posedge clk);
      win_prev = win_now;
      win_done = 32'hffff_ffff;
      queue_write(DAB_WIN, DAB_WIN_BYTES / 32 - 1, 5, AXI_BURST_INCR, 1'b0);
      for (int i = 0; i < DAB_WIN_BYTES; i++) begin
        win_now[i] = w_mem[w_mem.size()-DAB_WIN_BYTES/32+i/32].data[8*(i%32)+:8];
      end
      wait_dma_idle();
      win_done = cycle;
      foreach (win_now[i]) check(win_now[i] === phys_mem[DAB_WIN+i], "window rewrite model");
    end
    repeat (40) @(posedge clk);
    dab_mode = 1'b0;

    // the code on, then one and two data bits flipped in every word the ports read
    for (int flips = 0; flips <= 2; flips++) begin
      gen_on = 1'b0;
      while (stage[0].valid || stage[1].valid || stage[2].valid || stage[3].valid) @(posedge clk);
      @(negedge clk);
      ecc_ctrl.en = 1'b1;
      ecc_flip = '0;
      for (int f = 0; f < flips; f++) ecc_flip[(9*f+$urandom_range(0, 8))%32] = 1'b1;
      gen_on = 1'b1;
      for (int c = 0; c < CYCLES_ECC; c++) begin
        @(posedge clk);
        if (aw_todo.size() + ar_todo.size() < 4 && $urandom_range(0, 3) == 0) random_dma();
        if (c == CYCLES_ECC / 2) quiet_period();
      end
    end
    gen_on = 1'b0;
    while (stage[0].valid || stage[1].valid || stage[2].valid || stage[3].valid) @(posedge clk);
    @(negedge clk);
    ecc_flip = '0;
    repeat (20) @(posedge clk);
    wait_dma_idle();
    repeat (50) @(posedge clk);
    check(sq_empty && sq_exp.size() == 0, "store queue drained");

    // read everything back through DMA and compare with the grant-order model
    begin
      row_data_t got;
      automatic int unsigned rows = 0;
      for (a = 0; a < 32'h200; a += 32) queue_read(a, 0, 5, AXI_BURST_INCR);
      for (a = 32'hFFC0; a < 32'h10040; a += 32) queue_read(a, 0, 5, AXI_BURST_INCR);
      for (a = 32'h8000; a < 32'h8100; a += 32) queue_read(a, 0, 5, AXI_BURST_INCR);
      for (a = DAB_WIN; a < DAB_WIN + DAB_WIN_BYTES; a += 32) queue_read(a, 0, 5, AXI_BURST_INCR);
      for (a = 32'h20000; a < 32'h22000; a += 32) queue_read(a, 0, 5, AXI_BURST_INCR);
      wait_dma_idle();
    end

    $display("lines %0d, loads %0d, faulting lines %0d, DMA beats %0d, longest DMA wait %0d",
             lines_committed, loads_checked, faults_seen, dma_beats, dma_wait_max);
    $display("cycles waiting in E2 %0d, frozen %0d, queue urgent %0d, DAB hits %0d", cov_wait,
             cov_freeze, cov_urgent, cov_dab_hit);
    $display("uncached %0d, port lost to DMA %0d, ports in one half-bank %0d", cov_unc,
             cov_lost_dma, cov_two_port);
    $display("debug accesses %0d, lines killed in E1 and E2 %0d, watchpoint halts %0d, faults %0d",
             dbg_done, kills, cov_wp_halt, cov_wp_fault);
    $display("DAB loads in the rewritten window %0d, after a rewrite %0d", dab_win_loads,
             dab_win_new);
    $display("load error events: corrected %0d, uncorrectable %0d", cov_ce, cov_ue);
    check(dab_win_new > 500, "DAB loads after DMA rewrites");
    check(cov_ce > 100 && cov_ue > 100, "load error coverage");
    check(dbg_done >= 30 && kills > 10 && cov_wp_halt > 10 && cov_wp_fault > 10,
          "debug, kill and watchpoint coverage");
    check(
        cov_wait > 100 && cov_freeze > 100 && cov_urgent > 100 && cov_dab_hit > 100 &&
              cov_unc > 20 && cov_lost_dma > 100 && cov_two_port > 10,
        "stall and hit coverage");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_lsu failed");
    $finish;
  end

endmodule
