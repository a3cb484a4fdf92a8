`timescale 1ns / 1ps

module tb_mem_lsu_dcache;
  import smg_pkg::*;
  import smg_mem_pkg::*;

  localparam int unsigned SETS = 4;
  localparam int unsigned TAGS = 4;
  localparam word_t CACHE_BASE = 32'h1000_0000;
  localparam word_t DEVICE_WIN = 32'h8000_0000;
  // lines of this tag answer every access with an error
  localparam int unsigned ERR_TAG = 3;
  localparam int unsigned PERIODS = 60;
  localparam int unsigned PERIOD_CYCLES = 1500;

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

  pipe_ctrl_t ctrl;
  mem_dec_t [1:0] e1_mem;
  word_t [1:0] e1_addr, e1_addr_up;
  vec_t [1:0] e1_st_x, e1_st_y, e1_st_ag;
  logic e2_wait, freeze, sq_empty, e4_unc_go, e4_exc, dc_en, dc_inv, perf_refill;
  logic [1:0] e2_uncached, e2_external;
  fault_t [1:0] e4_fault;
  ld_data_t [1:0] e4_ld;
  st_rec_t [1:0] e4_st;
  logic [1:0] e4_wp_halt;
  dbg_mem_req_t dbg_req;
  logic dbg_gnt;
  dbg_mem_rsp_t dbg_rsp;
  unc_req_t unc_req;
  logic unc_gnt;
  unc_rsp_t unc_rsp;
  port_req_t [1:0] port_req;
  sq_req_t sq_req;
  logic sq_urgent, dma_overlap, perf_bank_dma;
  ecc_evt_t [2:0] ecc_evt;
  ecc_rep_t ecc_rep;

  smg_lsu #(
      .DCACHE_SETS(SETS),
      .DEVICE_BASE(DEVICE_WIN)
  ) u_lsu (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .ctrl_i              (ctrl),
      .ecc_ctrl_i          ('0),
      .sweep_wait_i        (1'b0),
      .is_issue_i          (1'b0),
      .is_mem_pair_i       ('0),
      .e1_mem_i            (e1_mem),
      .e1_addr_i           (e1_addr),
      .e1_addr_up_i        (e1_addr_up),
      .e1_st_x_i           (e1_st_x),
      .e1_st_y_i           (e1_st_y),
      .e1_st_z_i           ('0),
      .e1_st_w_i           ('0),
      .e1_st_ag_i          (e1_st_ag),
      .e2_wait_o           (e2_wait),
      .e2_uncached_o       (e2_uncached),
      .e2_external_o       (e2_external),
      .e4_fault_o          (e4_fault),
      .e4_ld_o             (e4_ld),
      .e4_ld_pair1_o       (),
      .e4_ld_next_o        (),
      .e4_st_o             (e4_st),
      .e4_unc_go_i         (e4_unc_go),
      .e4_exc_i            (e4_exc),
      .dc_en_i             (dc_en),
      .dc_inv_i            (dc_inv),
      .perf_refill_o       (perf_refill),
      .freeze_o            (freeze),
      .sq_empty_o          (sq_empty),
      .wp_lo_i             ('0),
      .wp_hi_i             ('0),
      .wp_en_i             ('0),
      .wp_on_load_i        ('0),
      .wp_on_store_i       ('0),
      .wp_fault_i          ('0),
      .e4_wp_halt_o        (e4_wp_halt),
      .dbg_req_i           (dbg_req),
      .dbg_gnt_o           (dbg_gnt),
      .dbg_rsp_o           (dbg_rsp),
      .unc_req_o           (unc_req),
      .unc_gnt_i           (unc_gnt),
      .unc_rsp_i           (unc_rsp),
      .perf_bank_dma_o     (perf_bank_dma),
      .dmem_port_req_o     (port_req),
      .dmem_port_gnt_i     ('0),
      .dmem_port_rdata_i   ('0),
      .dmem_port_rchk_i    ('0),
      .dmem_port_rvalid_i  ('0),
      .dmem_port_lost_dma_i(1'b0),
      .dmem_sq_req_o       (sq_req),
      .dmem_sq_urgent_o    (sq_urgent),
      .dmem_sq_gnt_i       ('0),
      .dmem_hb_write_i     ('0),
      .dma_rows_i          ('0),
      .dma_overlap_o       (dma_overlap),
      .ecc_evt_o           (ecc_evt),
      .ecc_rep_o           (ecc_rep)
  );

  // external memory, written by the bus responder at each OKAY write response
  logic [7:0] ext_mem[word_t];

  function automatic logic [7:0] mem_byte(word_t a);
    if (!ext_mem.exists(a)) ext_mem[a] = 8'($urandom);
    return ext_mem[a];
  endfunction

  function automatic bit err_line(word_t a);
    return a < DEVICE_WIN && int'((a - CACHE_BASE) >> (5 + $clog2(SETS))) == ERR_TAG;
  endfunction

  // model of the cache's state after the committed lines
  bit m_valid[SETS][2];
  word_t m_line[SETS][2];
  bit m_lru[SETS];

  function automatic int unsigned set_of(word_t a);
    return int'(a[5+:$clog2(SETS)]);
  endfunction

  function automatic int m_find(word_t a);
    int unsigned s = set_of(a);
    for (int w = 0; w < 2; w++) if (m_valid[s][w] && m_line[s][w] == (a >> 5)) return w;
    return -1;
  endfunction

  function automatic void m_fill(word_t a);
    int unsigned s = set_of(a);
    int w = !m_valid[s][0] ? 0 : !m_valid[s][1] ? 1 : m_lru[s];
    m_valid[s][w] = 1'b1;
    m_line[s][w] = a >> 5;
    m_lru[s] = !w;
  endfunction

  function automatic void m_clear(bit lru_too);
    for (int s = 0; s < SETS; s++) begin
      m_valid[s][0] = 1'b0;
      m_valid[s][1] = 1'b0;
      if (lru_too) m_lru[s] = 1'b0;
    end
  endfunction

  // lines of the testbench pipeline, E1 to E4
  typedef struct {
    bit         valid;
    mem_dec_t   mem[2];
    word_t      addr[2];
    vec_t       data[2];
    bit         en;            // DCCTL.EN as the line saw it in E1
    exc_cause_e cause[2];      // faults found before any bus access
    // filled in as the line enters E4
    word_t      bus[$];        // expected bus accesses, line addresses of refills then the other
    bit         bus_write[$];
    bit         bus_fill[$];
    int         bus_port[$];
    int         fail_port;     // port whose access answers an error, -1 if none
    logic [7:0] exp[2][32];
  } line_t;

  line_t stage[4];
  bit gen_on = 1'b0;

  function automatic bit is_cached(line_t l, int p);
    return l.en && l.addr[p] < DEVICE_WIN;
  endfunction

  function automatic bit side_effect(line_t l, int p);
    return l.mem[p].valid && !(is_cached(l, p) && !l.mem[p].store);
  endfunction

  function automatic int unsigned bytes_of(mem_dec_t m);
    return 4 << m.n;
  endfunction

  function automatic line_t new_line();
    line_t l;
    int unsigned nports = $urandom_range(0, 2);
    l.valid = 1'b1;
    l.en = dc_en;
    l.fail_port = -1;
    for (int p = 0; p < 2; p++) begin
      mem_dec_t m = '0;
      word_t a;
      int unsigned kind = $urandom_range(0, 99);
      m.valid = (p == 0) ? (nports != 0) : (nports == 2 || (nports == 1 && $urandom_range(0, 1)));
      m.store = $urandom_range(0, 3) == 0;
      m.n = grp_size_e'($urandom_range(0, 3));
      m.route = ROUTE_X;
      m.dab = !m.store && $urandom_range(0, 3) == 0;
      m.reg_idx = cb_idx_t'(8 * p);
      if (kind < 8) begin
        a = DEVICE_WIN + 32 * $urandom_range(0, 3);
      end else begin
        automatic int unsigned tag = (kind < 12) ? ERR_TAG : $urandom_range(0, TAGS - 2);
        a = CACHE_BASE + 32 * (tag * SETS + $urandom_range(0, SETS - 1));
      end
      a += 4 * $urandom_range(0, 8 - (1 << m.n));
      if (m.dab && a[4:0] + bytes_of(m) + 2 <= 32 && $urandom_range(0, 1)) a += 2;
      if ($urandom_range(0, 49) == 0) a += 1;
      l.mem[p]  = m;
      l.addr[p] = a;
      for (int k = 0; k < VEC_WORDS; k++) l.data[p][k] = $urandom;
      l.cause[p] = EXC_NONE;
      if (m.valid) begin
        if (m.dab ? a[0] : (a[1:0] != 0)) l.cause[p] = EXC_MISALIGN;
        else if (((a + bytes_of(m) - 1) >> 5) != (a >> 5)) l.cause[p] = EXC_ACCESS;
      end
    end
    if (side_effect(l, 0) && side_effect(l, 1) && l.cause[1] == EXC_NONE) l.cause[1] = EXC_ACCESS;
    return l;
  endfunction

  function automatic bit early_fault(line_t l);
    return l.cause[0] != EXC_NONE || l.cause[1] != EXC_NONE;
  endfunction

  // The bus accesses of a line, worked out on a copy of the model in line order: the refills of
  // its cached loads, port 0 first, port 1 sharing port 0's beat on one line, then the access with
  // side effects.
  function automatic void plan_line(ref line_t l);
    bit save_valid[SETS][2];
    word_t save_line[SETS][2];
    bit save_lru[SETS];
    bit refilled0 = 1'b0;
    l.bus.delete();
    l.bus_write.delete();
    l.bus_fill.delete();
    l.bus_port.delete();
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < 32; b++) l.exp[p][b] = mem_byte(l.addr[p] + b);
    end
    if (early_fault(l)) return;
    save_valid = m_valid;
    save_line  = m_line;
    save_lru   = m_lru;
    for (int p = 0; p < 2; p++) begin
      if (!l.mem[p].valid || l.mem[p].store || !is_cached(l, p)) continue;
      if (p == 1 && refilled0 && (l.addr[0] >> 5) == (l.addr[1] >> 5)) continue;
      if (m_find(l.addr[p]) < 0) begin
        l.bus.push_back({l.addr[p][31:5], 5'd0});
        l.bus_write.push_back(1'b0);
        l.bus_fill.push_back(1'b1);
        l.bus_port.push_back(p);
        if (p == 0) refilled0 = 1'b1;
        if (err_line(l.addr[p])) begin
          l.fail_port = p;
          break;
        end
        m_fill(l.addr[p]);
      end
    end
    if (l.fail_port < 0) begin
      for (int p = 0; p < 2; p++) begin
        if (!side_effect(l, p)) continue;
        l.bus.push_back(l.addr[p]);
        l.bus_write.push_back(l.mem[p].store);
        l.bus_fill.push_back(1'b0);
        l.bus_port.push_back(p);
        if (err_line(l.addr[p])) l.fail_port = p;
      end
    end
    m_valid = save_valid;
    m_line  = save_line;
    m_lru   = save_lru;
  endfunction

  // the line's effect on the model as it leaves E4
  function automatic void retire_line(line_t l, bit committed);
    int way[2];
    bit refilled0 = 1'b0;
    if (early_fault(l)) return;
    for (int p = 0; p < 2; p++) begin
      way[p] = -1;
      if (!l.mem[p].valid || l.mem[p].store || !is_cached(l, p)) continue;
      if (p == 1 && refilled0 && (l.addr[0] >> 5) == (l.addr[1] >> 5)) continue;
      way[p] = m_find(l.addr[p]);
      if (way[p] < 0) begin
        if (p == 0) refilled0 = 1'b1;
        if (err_line(l.addr[p])) return;
        m_fill(l.addr[p]);
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (side_effect(l, p) && l.mem[p].store && is_cached(l, p) && m_find(l.addr[p]) >= 0) begin
        if (err_line(l.addr[p])) m_valid[set_of(l.addr[p])][m_find(l.addr[p])] = 1'b0;
        else m_lru[set_of(l.addr[p])] = !m_find(l.addr[p]);
      end
    end
    if (!committed) return;
    for (int p = 0; p < 2; p++) if (way[p] >= 0) m_lru[set_of(l.addr[p])] = !way[p];
  endfunction

  // drive E1
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      e1_mem[p] = stage[0].valid ? stage[0].mem[p] : '0;
      e1_addr[p] = stage[0].addr[p];
      e1_addr_up[p] = stage[0].addr[p] + 32'd32;
      e1_st_x[p] = stage[0].data[p];
      e1_st_y[p] = '0;
      e1_st_ag[p] = '0;
    end
  end

  logic e4_fault_any, do_commit, do_flush, frozen, other_freeze;
  always @(posedge clk) other_freeze <= ($urandom_range(0, 99) < 3) && gen_on;
  assign frozen = freeze || other_freeze;
  assign e4_fault_any = stage[3].valid && (e4_fault[0].valid || e4_fault[1].valid);
  assign e4_unc_go = stage[3].valid && !early_fault(stage[3]);
  assign do_commit = stage[3].valid && !frozen && !e4_fault_any;
  assign do_flush = stage[3].valid && !frozen && e4_fault_any;
  assign e4_exc = do_flush;

  always_comb begin
    ctrl = '0;
    ctrl.freeze = frozen;
    ctrl.e2_wait = e2_wait;
    ctrl.commit = do_commit;
    ctrl.kill = do_flush ? 3'b111 : 3'b000;
  end

  // the scoreboard's view of each access in E2
  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        automatic bit v = stage[1].valid && stage[1].mem[p].valid;
        automatic bit ext_load = v && !stage[1].mem[p].store;
        check(e2_external[p] == v, "external access in E2");
        check(e2_uncached[p] == (v && !(ext_load && is_cached(stage[1], p))),
              "destinations ready only at commit");
      end
    end
  end

  int unsigned lines_committed = 0, loads_checked = 0, faults_seen = 0, refills_seen = 0;
  int unsigned refill_pulses = 0, shared_seen = 0, waits_seen = 0, hits_seen = 0;

  task automatic check_line(line_t l);
    for (int p = 0; p < 2; p++) begin
      exc_cause_e exp = l.cause[p];
      if (exp == EXC_NONE && l.fail_port == p) exp = EXC_AXI;
      if (exp == EXC_NONE) check(!e4_fault[p].valid, $sformatf("no fault port %0d", p));
      else begin
        check(
            e4_fault[p].valid && e4_fault[p].cause == exp && e4_fault[p].addr == l.addr[p] &&
                  e4_fault[p].detail == 8'(p),
            $sformatf(
            "fault port %0d at %h: %s expected, %0d %s seen",
            p,
            l.addr[p],
            exp.name(),
            e4_fault[p].valid,
            e4_fault[p].cause.name()
            ));
      end
    end
    check(l.bus.size() == 0, $sformatf("%0d bus accesses of the line not made", l.bus.size()));
    if (!do_commit) return;
    for (int p = 0; p < 2; p++) begin
      if (!l.mem[p].valid || l.mem[p].store) continue;
      for (int b = 0; b < bytes_of(l.mem[p]); b++) begin
        if (e4_ld[p].data[b/4][8*(b%4)+:8] !== l.exp[p][b]) begin
          check(1'b0, $sformatf(
                "load port %0d at %h byte %0d: %h, expected %h cached %0d",
                p,
                l.addr[p],
                b,
                e4_ld[p].data[b/4][8*(b%4)+:8],
                l.exp[p][b],
                is_cached(
                    l, p
                )
                ));
          break;
        end
      end
      check(e4_ld[p].valid, "load record");
      loads_checked++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 4; i++) stage[i].valid <= 1'b0;
    end else if (!frozen) begin
      if (stage[3].valid) begin
        check_line(stage[3]);
        retire_line(stage[3], do_commit);
        if (do_commit) lines_committed++;
        else faults_seen++;
      end
      if (do_flush) begin
        for (int i = 0; i < 4; i++) stage[i].valid <= 1'b0;
      end else begin
        automatic line_t entering = stage[2];
        if (entering.valid) plan_line(entering);
        stage[3] <= entering;
      end
      if (!do_flush && e2_wait) begin
        stage[2].valid <= 1'b0;
        waits_seen++;
      end else if (!do_flush) begin
        stage[2] <= stage[1];
        stage[1] <= stage[0];
        if (gen_on && $urandom_range(0, 5) != 0) stage[0] <= new_line();
        else stage[0].valid <= 1'b0;
      end
    end
  end

  // bus responder: random grant and latency, checked against the line's planned accesses
  bit dbg_busy = 1'b0;
  word_t dbg_addr;
  bit dbg_write;
  int unsigned unc_delay;
  bit unc_busy = 1'b0, unc_err, unc_write, unc_fill = 1'b0;
  word_t unc_addr;
  row_data_t unc_data;
  bmask_t unc_strb;
  bit reset_in_refill = 1'b0;

  function automatic row_data_t line_data(word_t a);
    row_data_t d;
    for (int b = 0; b < 32; b++) d[8*b+:8] = mem_byte({a[31:5], 5'(b)});
    return d;
  endfunction

  task automatic respond();
    unc_rsp.valid <= 1'b1;
    unc_rsp.err   <= unc_err;
    unc_rsp.rdata <= line_data(unc_addr);
    if (unc_write && !unc_err) begin
      for (int b = 0; b < 32; b++) begin
        if (unc_strb[b]) ext_mem[{unc_addr[31:5], 5'(b)}] = unc_data[8*b+:8];
      end
    end
  endtask

  always @(posedge clk) begin
    unc_gnt <= 1'b0;
    unc_rsp <= '0;
    if (perf_refill) refill_pulses++;
    if (rst_n && unc_rsp.valid && unc_fill) refills_seen++;
    if (!rst_n) begin
      unc_busy <= 1'b0;
    end else if (unc_req.valid && !unc_busy && !unc_gnt) begin
      if ($urandom_range(0, 2) == 0) begin
        unc_gnt <= 1'b1;
        unc_addr  = unc_req.addr;
        unc_write = unc_req.write;
        unc_data  = unc_req.wdata;
        unc_strb  = unc_req.strb;
        unc_err   = err_line(unc_req.addr);
        if (dbg_busy) begin
          check(unc_req.addr == dbg_addr && unc_req.count == 4'd1 && unc_req.write == dbg_write,
                "debug bus access");
          unc_fill = 1'b0;
        end else if (stage[3].bus.size() == 0) begin
          check(1'b0, $sformatf("bus access at %h not expected", unc_req.addr));
        end else begin
          automatic bit refill = stage[3].bus_fill[0];
          check(unc_req.addr == stage[3].bus[0] && unc_req.write == stage[3].bus_write[0],
                $sformatf(
                "bus access at %h write %0d, expected %h write %0d",
                unc_req.addr,
                unc_req.write,
                stage[3].bus[0],
                stage[3].bus_write[0]
                ));
          check(!refill || unc_req.count == 4'd8, "refill of eight words");
          unc_fill = refill;
          void'(stage[3].bus.pop_front());
          void'(stage[3].bus_fill.pop_front());
          void'(stage[3].bus_write.pop_front());
          void'(stage[3].bus_port.pop_front());
          reset_in_refill = refill && $urandom_range(0, 60) == 0;
        end
        if ($urandom_range(0, 3) == 0) respond();
        else begin
          unc_busy  <= 1'b1;
          unc_delay <= $urandom_range(0, 6);
        end
      end
    end else if (unc_busy) begin
      if (unc_delay == 0) begin
        unc_busy <= 1'b0;
        respond();
      end else begin
        unc_delay <= unc_delay - 1;
      end
    end
  end

  // debug accesses with the pipeline empty; reads never fill, writes update a cached line
  task automatic debug_access(word_t addr, bit write);
    automatic word_t wdata = $urandom;
    automatic int unsigned guard = 0;
    automatic bit exp_err = err_line(addr);
    word_t exp_rdata;
    for (int b = 0; b < 4; b++) exp_rdata[8*b+:8] = mem_byte(addr + b);
    dbg_busy  = 1'b1;
    dbg_addr  = addr;
    dbg_write = write;
    @(negedge clk);
    dbg_req.valid = 1'b1;
    dbg_req.write = write;
    dbg_req.addr  = addr;
    dbg_req.wdata = wdata;
    #0.1;
    while (!dbg_gnt && guard < 1000) begin
      @(negedge clk);
      #0.1;
      guard++;
    end
    @(negedge clk);
    dbg_req = '0;
    while (!dbg_rsp.valid && guard < 1000) begin
      @(negedge clk);
      guard++;
    end
    check(guard < 1000 && dbg_rsp.err == exp_err, $sformatf("debug access at %h", addr));
    if (!write && !exp_err) check(dbg_rsp.rdata == exp_rdata, $sformatf("debug read at %h", addr));
    // a write's update, or an error's invalidation, of a present line
    if (write && dc_en && addr < DEVICE_WIN && m_find(addr) >= 0) begin
      if (exp_err) m_valid[set_of(addr)][m_find(addr)] = 1'b0;
      else m_lru[set_of(addr)] = !m_find(addr);
    end
    dbg_busy = 1'b0;
  endtask

  task automatic drain();
    gen_on = 1'b0;
    while (stage[0].valid || stage[1].valid || stage[2].valid || stage[3].valid) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  task automatic set_en(bit en, bit inv);
    @(negedge clk);
    dc_inv = inv || (en && !dc_en);
    dc_en  = en;
    if (dc_inv) m_clear(1'b0);
    @(negedge clk);
    dc_inv = 1'b0;
  endtask

  initial begin
    dbg_req = '0;
    dc_en   = 1'b0;
    dc_inv  = 1'b0;
    rst_n   = 1'b0;
    m_clear(1'b1);
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;

    for (int unsigned period = 0; period < PERIODS; period++) begin
      // EN mostly set, cleared in some periods, and an invalidation now and then
      set_en(period % 7 != 3, $urandom_range(0, 5) == 0);
      gen_on = 1'b1;
      for (int c = 0; c < PERIOD_CYCLES; c++) begin
        @(posedge clk);
        // a core reset in the middle of a refill, and a line in the first cycle after it
        if (reset_in_refill) begin
          reset_in_refill = 1'b0;
          #0.2 rst_n = 1'b0;
          m_clear(1'b1);
          @(posedge clk);
          #0.2 rst_n = 1'b1;
          dc_en = 1'b0;
          set_en(1'b1, 1'b0);
        end
      end
      drain();
      for (int i = 0; i < 6; i++) begin
        automatic
        word_t
        a = CACHE_BASE + 32 * $urandom_range(
            0, SETS * TAGS - 1
        ) + 4 * $urandom_range(
            0, 7
        );
        debug_access(a, $urandom_range(0, 1));
      end
    end

    $display("lines %0d, loads %0d, faulting lines %0d, refills %0d, refill pulses %0d",
             lines_committed, loads_checked, faults_seen, refills_seen, refill_pulses);
    check(refills_seen == refill_pulses, "one refill pulse for each refill read");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_lsu_dcache failed");
    $finish;
  end

endmodule
