`timescale 1ns / 1ps

module tb_mem_scrub;
  import smg_pkg::*;
  import smg_mem_pkg::*;

  localparam int unsigned ROWS = 128;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  port_req_t [1:0] port_req;
  hb_vec_t [1:0] port_gnt;
  row_data_t [1:0][1:0] port_rdata;
  row_chk_t [1:0][1:0] port_rchk;
  logic [1:0][1:0] port_rvalid;
  logic port_lost_dma;
  sq_req_t sq_req;
  logic sq_urgent;
  hb_vec_t sq_gnt;
  dma_req_t dma_req;
  row_pair_t dma_rows;
  logic dma_gnt;
  dma_rsp_t dma_rsp;
  hb_write_t [HALF_BANKS-1:0] hb_write;
  ecc_ctrl_t ecc_ctrl;
  logic init_start, init_busy;
  ecc_rep_t rep;
  ecc_evt_t [1:0] ecc_evt;
  logic dma_wr_err;

  smg_dmem #(
      .DMEM_ROWS(ROWS)
  ) u_dmem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_req_i     (port_req),
      .port_gnt_o     (port_gnt),
      .port_rdata_o   (port_rdata),
      .port_rvalid_o  (port_rvalid),
      .port_lost_dma_o(port_lost_dma),
      .sq_req_i       (sq_req),
      .sq_urgent_i    (sq_urgent),
      .sq_gnt_o       (sq_gnt),
      .dma_req_i      (dma_req),
      .dma_overlap_i  (1'b0),
      .dma_rows_o     (dma_rows),
      .dma_gnt_o      (dma_gnt),
      .dma_rsp_o      (dma_rsp),
      .hb_write_o     (hb_write),
      .ecc_ctrl_i     (ecc_ctrl),
      .init_start_i   (init_start),
      .init_busy_o    (init_busy),
      .port_rchk_o    (port_rchk),
      .rep_i          (rep),
      .ecc_evt_o      (ecc_evt),
      .dma_wr_err_o   (dma_wr_err)
  );

  // backdoor into the RAM arrays

  for (genvar h = 0; h < HALF_BANKS; h++) begin : g_bd
    function automatic row_data_t data_of(int row);
      return u_dmem.g_hb[h].u_ram.mem_q[row];
    endfunction

    function automatic logic [CHK_ROW_W-1:0] chk_of(int row);
      return u_dmem.g_hb[h].u_chk.mem_q[row];
    endfunction

    function automatic void set_data(int row, row_data_t value);
      u_dmem.g_hb[h].u_ram.mem_q[row] = value;
    endfunction

    function automatic void set_chk(int row, logic [CHK_ROW_W-1:0] value);
      u_dmem.g_hb[h].u_chk.mem_q[row] = value;
    endfunction
  end

  function automatic row_data_t peek_data(int h, int row);
    case (h)
      0: return g_bd[0].data_of(row);
      1: return g_bd[1].data_of(row);
      2: return g_bd[2].data_of(row);
      3: return g_bd[3].data_of(row);
      4: return g_bd[4].data_of(row);
      5: return g_bd[5].data_of(row);
      6: return g_bd[6].data_of(row);
      default: return g_bd[7].data_of(row);
    endcase
  endfunction

  function automatic logic [CHK_ROW_W-1:0] peek_chk(int h, int row);
    case (h)
      0: return g_bd[0].chk_of(row);
      1: return g_bd[1].chk_of(row);
      2: return g_bd[2].chk_of(row);
      3: return g_bd[3].chk_of(row);
      4: return g_bd[4].chk_of(row);
      5: return g_bd[5].chk_of(row);
      6: return g_bd[6].chk_of(row);
      default: return g_bd[7].chk_of(row);
    endcase
  endfunction

  function automatic void poke(int h, int row, row_data_t data, logic [CHK_ROW_W-1:0] chk);
    case (h)
      0: begin
        g_bd[0].set_data(row, data);
        g_bd[0].set_chk(row, chk);
      end
      1: begin
        g_bd[1].set_data(row, data);
        g_bd[1].set_chk(row, chk);
      end
      2: begin
        g_bd[2].set_data(row, data);
        g_bd[2].set_chk(row, chk);
      end
      3: begin
        g_bd[3].set_data(row, data);
        g_bd[3].set_chk(row, chk);
      end
      4: begin
        g_bd[4].set_data(row, data);
        g_bd[4].set_chk(row, chk);
      end
      5: begin
        g_bd[5].set_data(row, data);
        g_bd[5].set_chk(row, chk);
      end
      6: begin
        g_bd[6].set_data(row, data);
        g_bd[6].set_chk(row, chk);
      end
      default: begin
        g_bd[7].set_data(row, data);
        g_bd[7].set_chk(row, chk);
      end
    endcase
  endfunction

  function automatic word_t word_at(int h, int row, int w);
    row_data_t d = peek_data(h, row);
    return d[w*XLEN+:XLEN];
  endfunction

  function automatic ecc_t chk_at(int h, int row, int w);
    logic [CHK_ROW_W-1:0] c = peek_chk(h, row);
    return c[w*ECC_W+:ECC_W];
  endfunction

  function automatic void flip_data(int h, int row, int w, int b);
    row_data_t d = peek_data(h, row);
    d[w*XLEN+b] = ~d[w*XLEN+b];
    poke(h, row, d, peek_chk(h, row));
  endfunction

  function automatic void flip_chk(int h, int row, int w, int j);
    logic [CHK_ROW_W-1:0] c = peek_chk(h, row);
    c[w*ECC_W+j] = ~c[w*ECC_W+j];
    poke(h, row, peek_data(h, row), c);
  endfunction

  // a row written whole with its own check bits
  function automatic void poke_clean(int h, int row, row_data_t data);
    poke(h, row, data, CHK_ROW_W'(ecc_encode_row(data)));
  endfunction

  function automatic logic [15:0] waddr_of(int h, int row, int w);
    return {2'(h >> 1), row_t'(row), 1'(h), 3'(w)};
  endfunction

  function automatic row_data_t random_row();
    row_data_t d;
    for (int w = 0; w < ROW_WORDS; w++) d[w*XLEN+:XLEN] = $urandom;
    return d;
  endfunction

  // cycle count and requesters

  int unsigned cyc = 0;
  always @(posedge clk) cyc++;

  typedef struct {
    bit        write;
    int        hb;
    int        row;
    bmask_t    strb;
    row_data_t data;
  } dma_op_t;

  typedef struct {
    int        hb;
    int        row;
    wmask_t    mask;
    row_data_t data;
    bit        urgent;
  } sq_op_t;

  typedef struct {
    int unsigned cyc;
    int          hb;
    int          row;
    bmask_t      strb;
    bit          write;
    row_data_t   data;
    bit          known;
  } dma_done_t;

  dma_op_t dma_todo[$];
  sq_op_t sq_todo[$];
  dma_done_t dma_reads[$];  // granted reads awaiting data
  int unsigned dma_waited = 0, dma_wait_max = 0;
  int unsigned p_port = 0;
  bit ports_chase = 1'b0;  // both ports ask for the half-bank of the next patrol read

  always @(negedge clk) begin
    dma_req = '0;
    if (rst_n && dma_todo.size() != 0) begin
      dma_req.valid = 1'b1;
      dma_req.write = dma_todo[0].write;
      dma_req.hb    = hb_idx_t'(dma_todo[0].hb);
      dma_req.row   = row_t'(dma_todo[0].row);
      dma_req.strb  = dma_todo[0].strb;
      dma_req.data  = dma_todo[0].data;
      dma_req.check = ecc_encode_row(dma_todo[0].data);
    end

    sq_req    = '0;
    sq_urgent = 1'b0;
    if (rst_n && sq_todo.size() != 0) begin
      sq_req.hb[sq_todo[0].hb] = 1'b1;
      if (sq_todo[0].hb % 2 == 1) begin
        sq_req.odd_row  = row_t'(sq_todo[0].row);
        sq_req.odd_mask = sq_todo[0].mask;
      end else begin
        sq_req.even_row  = row_t'(sq_todo[0].row);
        sq_req.even_mask = sq_todo[0].mask;
      end
      sq_req.data  = sq_todo[0].data;
      sq_req.check = ecc_encode_row(sq_todo[0].data);
      sq_urgent    = sq_todo[0].urgent;
    end

    // loads ask for at most one even and one odd half-bank each
    for (int p = 0; p < 2; p++) begin
      port_req[p] = '0;
      port_req[p].even_row = row_t'($urandom_range(0, ROWS - 1));
      port_req[p].odd_row = row_t'($urandom_range(0, ROWS - 1));
      if (!rst_n) continue;
      if (ports_chase) begin
        port_req[p].hb[u_dmem.u_scrub.pos_hb_q] = 1'b1;
      end else begin
        if ($urandom_range(0, 99) < p_port) port_req[p].hb[2*$urandom_range(0, 3)] = 1'b1;
        if ($urandom_range(0, 99) < p_port) port_req[p].hb[2*$urandom_range(0, 3)+1] = 1'b1;
      end
    end
  end

  // monitor

  typedef struct {
    int unsigned cyc;
    int          hb;
    int          row;
    bit          expired;
  } scrub_gnt_t;

  typedef struct {
    int unsigned cyc;
    ecc_evt_t    evt;
  } evt_rec_t;

  scrub_gnt_t patrol_gnts[$];
  scrub_gnt_t repair_gnts[$];
  evt_rec_t dma_evts[$];
  evt_rec_t patrol_evts[$];
  int unsigned wr_err_cycles[$];
  dma_done_t dma_rsps[$];

  // reference rows for the sweep test, in grant order
  bit ref_on = 1'b0;
  row_data_t ref_row[HALF_BANKS][ROWS];
  bit ref_known[HALF_BANKS][ROWS];
  int sweep_next[HALF_BANKS];
  int unsigned sweep_first[HALF_BANKS], sweep_last[HALF_BANKS];
  int unsigned sweep_rows_dma = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < HALF_BANKS; h++) begin
        logic [REQUESTERS-1:0] g;
        g = u_dmem.gnt[h];
        if (g[REQ_SCRUB] && u_dmem.scrub_repair[h]) begin
          check(!u_dmem.u_scrub.init_pend_q && u_dmem.u_scrub.sweeping_q == '0,
                "no repair while a sweep is pending or running");
        end
        if (g[REQ_SCRUB]) begin
          scrub_gnt_t s;
          s = '{
              cyc: cyc,
              hb: h,
              row: int'(u_dmem.scrub_row[h]),
              expired: u_dmem.scrub_expired[h]
          };
          if (u_dmem.scrub_repair[h]) repair_gnts.push_back(s);
          else patrol_gnts.push_back(s);
        end
        if (g[REQ_SWEEP]) begin
          int r;
          r = int'(u_dmem.sweep_row[h]);
          check(r == sweep_next[h], $sformatf(
                "half-bank %0d swept row %0d, expected %0d", h, r, sweep_next[h]));
          if (r == 0) sweep_first[h] = cyc;
          if (r == ROWS - 1) sweep_last[h] = cyc;
          sweep_next[h] = r + 1;
          if (ref_on) begin
            ref_row[h][r]   = '0;
            ref_known[h][r] = 1'b1;
          end
        end
        if (u_dmem.sweep_req[h]) begin
          check(!g[REQ_PORT0] && !g[REQ_PORT1] && !g[REQ_SQ] && !g[REQ_SCRUB], $sformatf(
                "half-bank %0d granted %b in its sweep", h, g));
        end
      end

      // DMA: wait bound, grant, reference
      if (dma_req.valid) begin
        if (dma_gnt) begin
          dma_done_t d;
          d = '{
              cyc: cyc,
              hb: dma_todo[0].hb,
              row: dma_todo[0].row,
              strb: dma_todo[0].strb,
              write: dma_todo[0].write,
              data: dma_todo[0].data,
              known: 1'b0
          };
          if (d.write) begin
            if (ref_on) begin
              for (int b = 0; b < ROW_BYTES; b++) begin
                if (d.strb[b]) ref_row[d.hb][d.row][b*8+:8] = d.data[b*8+:8];
              end
            end
          end else begin
            d.data  = ref_row[d.hb][d.row];
            d.known = ref_on && ref_known[d.hb][d.row];
            dma_reads.push_back(d);
          end
          if (u_dmem.sweep_req[d.hb]) sweep_rows_dma++;
          void'(dma_todo.pop_front());
          dma_waited = 0;
        end else begin
          dma_waited++;
          if (dma_waited > dma_wait_max) dma_wait_max = dma_waited;
          check(dma_waited <= DMA_WAIT_MAX, "DMA waited more than three cycles");
        end
      end

      if (sq_req.hb != '0 && (sq_gnt & sq_req.hb) != '0) void'(sq_todo.pop_front());

      // read data two cycles after the grant
      if (dma_rsp.valid) begin
        dma_done_t d;
        check(dma_reads.size() != 0, "DMA read data without a read");
        if (dma_reads.size() != 0) begin
          d = dma_reads.pop_front();
          check(cyc == d.cyc + 2, "DMA read data two cycles after the grant");
          if (d.known) begin
            check(dma_rsp.data == d.data && !dma_rsp.err, $sformatf(
                  "DMA read of half-bank %0d row %0d", d.hb, d.row));
          end
          d.data  = dma_rsp.data;
          d.write = dma_rsp.err;
          d.cyc   = cyc;
          dma_rsps.push_back(d);
        end
      end

      if (ecc_evt[0].ce || ecc_evt[0].ue) dma_evts.push_back('{cyc, ecc_evt[0]});
      if (ecc_evt[1].ce || ecc_evt[1].ue) patrol_evts.push_back('{cyc, ecc_evt[1]});
      if (dma_wr_err) wr_err_cycles.push_back(cyc);
    end
  end

  // helpers

  task automatic idle(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_dma_idle();
    int unsigned n = 0;
    while ((dma_todo.size() != 0 || dma_reads.size() != 0) && n < 100000) begin
      @(negedge clk);
      n++;
    end
    check(n < 100000, "DMA traffic drained");
    idle(4);
  endtask

  task automatic wait_sq_idle();
    int unsigned n = 0;
    while (sq_todo.size() != 0 && n < 100000) begin
      @(negedge clk);
      n++;
    end
    check(n < 100000, "store-queue traffic drained");
    idle(4);
  endtask

  task automatic dma_write(int h, int row, bmask_t strb, row_data_t data);
    dma_todo.push_back('{write: 1'b1, hb: h, row: row, strb: strb, data: data});
  endtask

  task automatic dma_read(int h, int row, bmask_t strb);
    dma_todo.push_back('{write: 1'b0, hb: h, row: row, strb: strb, data: '0});
  endtask

  task automatic pulse_rep(int h, int row);
    @(negedge clk);
    rep = '{valid: 1'b1, hb: hb_idx_t'(h), row: row_t'(row)};
    @(negedge clk);
    rep = '0;
  endtask

  task automatic begin_test(string name);
    $display("%0t: %s", $time, name);
  endtask

  task automatic clear_logs();
    patrol_gnts.delete();
    repair_gnts.delete();
    dma_evts.delete();
    patrol_evts.delete();
    wr_err_cycles.delete();
    dma_rsps.delete();
  endtask

  task automatic set_ctrl(bit en, bit scrub, int ilog);
    @(negedge clk);
    ecc_ctrl = '{en: en, scrub: scrub, ilog: 5'(ilog)};
  endtask

  task automatic reset_core();
    @(negedge clk);
    rst_n = 1'b0;
    dma_todo.delete();
    sq_todo.delete();
    dma_reads.delete();
    dma_waited = 0;
    idle(3);
    rst_n = 1'b1;
    idle(1);
  endtask

  // start a sweep and wait for INIT_BUSY to fall; returns the cycles it took
  task automatic run_init(output int unsigned took);
    int unsigned start, n = 0;
    for (int h = 0; h < HALF_BANKS; h++) sweep_next[h] = 0;
    init_start = 1'b1;
    start = cyc;
    @(negedge clk);
    init_start = 1'b0;
    check(init_busy, "INIT_BUSY set after the start");
    while (init_busy && n < 20 * ROWS) begin
      @(negedge clk);
      n++;
    end
    took = cyc - start;
    check(!init_busy, "the sweep ends");
    for (int h = 0; h < HALF_BANKS; h++) begin
      check(sweep_next[h] == ROWS, $sformatf("half-bank %0d swept %0d rows", h, sweep_next[h]));
    end
  endtask

  // every row and every used check bit zero
  task automatic check_all_zero(string what);
    int bad = 0;
    for (int h = 0; h < HALF_BANKS; h++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (peek_data(h, r) !== '0 || peek_chk(h, r) !== '0) bad++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d rows not zero after the sweep", what, bad));
  endtask

  // power-up contents, data and check bits random
  task automatic fill_random();
    @(negedge clk);
    for (int h = 0; h < HALF_BANKS; h++) begin
      for (int r = 0; r < ROWS; r++) begin
        poke(h, r, random_row(), {$urandom, $urandom});
        ref_known[h][r] = 1'b0;
      end
    end
  endtask

  // tests

  // patrol order, slot timing, expiry under port traffic, and the position held while off
  task automatic test_patrol(int ilog);
    int unsigned interval = 1 << ilog;
    int unsigned slot = interval / 8;
    int unsigned grants = 8 * ROWS + 8;
    int unsigned n = 0;
    int hb, row;
    bit order_ok = 1'b1, spacing_ok = 1'b1, expired_ok = 1'b1;

    clear_logs();
    hb  = int'(u_dmem.u_scrub.pos_hb_q);
    row = int'(u_dmem.u_scrub.pos_row_q);
    set_ctrl(1'b1, 1'b1, ilog);
    while (patrol_gnts.size() < grants && n < grants * slot * 2) begin
      @(negedge clk);
      n++;
    end
    check(patrol_gnts.size() >= grants, $sformatf("INTERVAL %0d: patrol reads granted", interval));
    for (int i = 0; i < patrol_gnts.size(); i++) begin
      if (patrol_gnts[i].hb != hb || patrol_gnts[i].row != row) order_ok = 1'b0;
      if (i > 0 && patrol_gnts[i].cyc - patrol_gnts[i-1].cyc != slot) spacing_ok = 1'b0;
      hb = (hb + 1) % HALF_BANKS;
      if (hb == 0) row = (row + 1) % ROWS;
    end
    check(order_ok, $sformatf("INTERVAL %0d: patrol order", interval));
    check(spacing_ok, $sformatf("INTERVAL %0d: one patrol read every INTERVAL/8 cycles", interval));
    check(patrol_gnts[8*ROWS].cyc - patrol_gnts[0].cyc == ROWS * interval, $sformatf(
          "INTERVAL %0d: a full pass takes ROWS x INTERVAL cycles", interval));

    // both ports on the patrol's half-bank: the read waits INTERVAL/16 cycles, then expires
    clear_logs();
    n = 0;
    ports_chase = 1'b1;
    while (patrol_gnts.size() < 64 && n < 100000) begin
      @(negedge clk);
      n++;
    end
    ports_chase = 1'b0;
    for (int i = 2; i < patrol_gnts.size(); i++) begin
      if (!patrol_gnts[i].expired) expired_ok = 1'b0;
      if (patrol_gnts[i].cyc - patrol_gnts[i-1].cyc != slot) spacing_ok = 1'b0;
    end
    check(patrol_gnts.size() >= 64 && expired_ok, $sformatf(
          "INTERVAL %0d: patrol reads win over the ports once expired", interval));
    check(spacing_ok, $sformatf("INTERVAL %0d: slot timing kept under port traffic", interval));

    // off and on again: the position is held
    set_ctrl(1'b1, 1'b0, ilog);
    idle(2);
    hb  = int'(u_dmem.u_scrub.pos_hb_q);
    row = int'(u_dmem.u_scrub.pos_row_q);
    clear_logs();
    idle(3 * interval);
    check(patrol_gnts.size() == 0, "no patrol read while SCRUB is clear");
    set_ctrl(1'b0, 1'b1, ilog);
    idle(3 * interval);
    check(patrol_gnts.size() == 0, "no patrol read while EN is clear");
    set_ctrl(1'b1, 1'b1, ilog);
    idle(2 * slot + 2);
    check(patrol_gnts.size() != 0 && patrol_gnts[0].hb == hb && patrol_gnts[0].row == row,
          "patrol resumes from where it stopped");
    set_ctrl(1'b1, 1'b0, ilog);
    idle(4);
  endtask

  // errors found by patrol: CE rows repaired, UE rows reported and left alone
  task automatic test_patrol_repair();
    row_data_t a, b, c, d;
    int unsigned ce_a = 0, ce_b = 0, ue_c = 0, ue_d = 0, other = 0, n = 0;

    a = random_row();
    b = random_row();
    c = random_row();
    d = random_row();
    set_ctrl(1'b1, 1'b0, 4);
    dma_write(3, 5, '1, a);
    dma_write(6, 9, '1, b);
    dma_write(1, 12, '1, c);
    dma_write(4, 20, '1, d);
    wait_dma_idle();

    flip_data(3, 5, 2, 17);
    flip_chk(6, 9, 7, 4);
    flip_data(1, 12, 0, 3);
    flip_data(1, 12, 0, 9);
    flip_data(1, 12, 5, 30);
    flip_data(4, 20, 4, 0);
    flip_data(4, 20, 4, 31);
    // exactly one pass, so that every row is read once
    clear_logs();
    p_port = 40;
    set_ctrl(1'b1, 1'b1, 4);
    while (patrol_gnts.size() < 8 * ROWS && n < 100 * ROWS) begin
      @(negedge clk);
      n++;
    end
    ecc_ctrl.scrub = 1'b0;
    idle(8);
    p_port = 0;
    check(patrol_gnts.size() == 8 * ROWS, "one patrol pass");

    foreach (patrol_evts[i]) begin
      ecc_evt_t e = patrol_evts[i].evt;
      bit timed = 1'b0;
      foreach (patrol_gnts[g]) begin
        timed |= patrol_gnts[g].cyc + 3 == patrol_evts[i].cyc &&
            waddr_of(patrol_gnts[g].hb, patrol_gnts[g].row, int'(e.waddr[2:0])) == e.waddr;
      end
      check(timed, $sformatf("patrol event at %h three cycles after its grant", e.waddr));
      if (e.waddr == waddr_of(3, 5, 2) && e.ce && !e.ue && e.syn == ECC_COL[17]) ce_a++;
      else if (e.waddr == waddr_of(6, 9, 7) && e.ce && !e.ue && e.syn == 7'h10) ce_b++;
      else if (e.waddr == waddr_of(1, 12, 0) && e.ce && e.ue && e.syn == (ECC_COL[3] ^ ECC_COL[9]))
        ue_c++;
      else if (e.waddr == waddr_of(
              4, 20, 4
          ) && !e.ce && e.ue && e.syn == (ECC_COL[0] ^ ECC_COL[31]))
        ue_d++;
      else other++;
    end
    check(ce_a == 1 && ce_b == 1 && ue_c == 1 && ue_d == 1 && other == 0, $sformatf(
          "patrol events in one pass: %0d %0d %0d %0d, %0d others", ce_a, ce_b, ue_c, ue_d, other));
    check(repair_gnts.size() == 3, $sformatf("three repairs, %0d granted", repair_gnts.size()));

    check(peek_data(3, 5) == a && peek_chk(3, 5) == CHK_ROW_W'(ecc_encode_row(a)),
          "data-bit CE repaired");
    check(peek_data(6, 9) == b && peek_chk(6, 9) == CHK_ROW_W'(ecc_encode_row(b)),
          "check-bit CE repaired");
    check(word_at(1, 12, 5) == c[5*XLEN+:XLEN] && chk_at(1, 12, 5) == ecc_encode(c[5*XLEN+:XLEN]),
          "CE word beside a UE word repaired");
    check(word_at(1, 12, 0) == (c[XLEN-1:0] ^ 32'h208) && chk_at(1, 12, 0) == ecc_encode(c[XLEN-1:0]
          ), "UE word beside a CE word left as it was");
    check(word_at(4, 20, 4) == (d[4*XLEN+:XLEN] ^ 32'h8000_0001), "UE row left as it was");
    check(!u_dmem.u_scrub.slot_q.valid, "the repair slot empties");
  endtask

  // a full slot takes no new row: the later CE is reported but not queued
  task automatic test_slot_full();
    row_data_t x, y;
    int unsigned n = 0;

    x = random_row();
    y = random_row();
    set_ctrl(1'b1, 1'b0, 4);
    dma_write(2, 41, '1, x);
    dma_write(5, 42, '1, y);
    wait_dma_idle();
    flip_data(2, 41, 1, 5);
    flip_data(5, 42, 3, 20);
    clear_logs();

    // urgent stores to another row of the same half-bank hold the repair off
    for (int i = 0; i < 60; i++) begin
      sq_todo.push_back('{hb: 2, row: 40, mask: 8'h01, data: random_row(), urgent: 1'b1});
    end
    idle(2);
    pulse_rep(2, 41);
    idle(2);
    check(
        u_dmem.u_scrub.slot_q.valid && u_dmem.u_scrub.slot_q.hb == 2 &&
          u_dmem.u_scrub.slot_q.row == 41,
        "the slot takes the load's row");
    dma_read(5, 42, '1);
    idle(8);
    check(dma_evts.size() == 1 && dma_evts[0].evt.ce && dma_evts[0].evt.waddr == waddr_of(5, 42, 3),
          "the DMA read CE is reported");
    check(dma_rsps.size() == 1 && dma_rsps[0].data == y && !dma_rsps[0].write,
          "the DMA read returns corrected data");
    check(
        u_dmem.u_scrub.slot_q.valid && u_dmem.u_scrub.slot_q.hb == 2 &&
          u_dmem.u_scrub.slot_q.row == 41,
        "a full slot keeps its row");
    check(repair_gnts.size() == 0, "no repair under urgent stores");
    wait_sq_idle();
    idle(8);
    check(repair_gnts.size() == 1 && repair_gnts[0].hb == 2 && repair_gnts[0].row == 41,
          "the queued row is repaired after the stores");
    check(peek_data(2, 41) == x, "queued row corrected");
    check(word_at(5, 42, 3) == (y[3*XLEN+:XLEN] ^ 32'h0010_0000), "the row not queued stays");
    check(!u_dmem.u_scrub.slot_q.valid, "slot empty again");

    // the load's row goes ahead of a DMA CE in the same cycle
    flip_data(2, 41, 6, 7);
    dma_read(5, 42, '1);
    while (dma_todo.size() != 0) @(negedge clk);
    @(negedge clk);
    rep = '{valid: 1'b1, hb: hb_idx_t'(2), row: row_t'(41)};
    @(negedge clk);
    rep = '0;
    idle(12);
    while (n < 50 && u_dmem.u_scrub.slot_q.valid) begin
      @(negedge clk);
      n++;
    end
    check(repair_gnts.size() >= 2 && repair_gnts[1].hb == 2 && repair_gnts[1].row == 41,
          "the load's row first");
    check(peek_data(2, 41) == x, "second repair of the load's row");
  endtask

  // a repair racing a store-queue or DMA write to the same row; the later grant wins
  task automatic test_race();
    int unsigned races = 0, store_first = 0, store_after = 0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int same = 0; same < 2; same++) begin
        for (int offset = -4; offset <= 4; offset++) begin
          row_data_t old, upd, want;
          int row, w_flip, w_new;
          int unsigned rep_cyc, wr_cyc;
          bmask_t strb;

          row = 50 + races % 40;
          w_flip = 3;
          w_new = same ? 3 : 4;
          old = random_row();
          upd = random_row();
          set_ctrl(1'b1, 1'b0, 4);
          idle(2);
          poke_clean(7, row, old);
          flip_data(7, row, w_flip, (races * 7) % 32);
          clear_logs();

          // kind 0 store queue, 1 DMA whole word, 2 DMA bytes 0 and 2 only
          strb = '0;
          case (kind)
            0, 1: strb[w_new*4+:4] = 4'hF;
            default: strb[w_new*4+:4] = 4'h5;
          endcase
          want = old;
          for (int b = 0; b < ROW_BYTES; b++) if (strb[b]) want[b*8+:8] = upd[b*8+:8];

          fork
            begin
              idle(6);
              rep_cyc = cyc;
              rep = '{valid: 1'b1, hb: hb_idx_t'(7), row: row_t'(row)};
              @(negedge clk);
              rep = '0;
            end
            begin
              idle(6 + offset);
              wr_cyc = cyc;
              if (kind == 0) begin
                sq_todo.push_back('{hb: 7, row: row, mask: wmask_t'(1 << w_new), data: upd,
                                  urgent: 1'b0});
              end else begin
                dma_write(7, row, strb, upd);
              end
            end
          join
          wait_dma_idle();
          wait_sq_idle();
          idle(4);

          check(repair_gnts.size() == 1, $sformatf(
                "race %0d/%0d/%0d: one repair granted", kind, same, offset));
          check(peek_data(7, row) == want && peek_chk(7, row) == CHK_ROW_W'(ecc_encode_row(want)),
                $sformatf(
                "race %0d/%0d/%0d: row %h, expected %h", kind, same, offset, peek_data(7, row), want
                ));
          check(wr_err_cycles.size() == 0, "no write error in a race");
          if (wr_cyc < rep_cyc) store_first++;
          else store_after++;
          races++;
        end
      end
    end
    check(store_first != 0 && store_after != 0, "writes both before and after the repair");
    $display("races: %0d, write requested before the repair %0d, after %0d", races, store_first,
             store_after);
  endtask

  // DMA reads and partial writes that meet CE and UE words
  task automatic test_dma_ecc();
    row_data_t r, want, upd;
    bmask_t strb;

    set_ctrl(1'b1, 1'b0, 4);
    idle(2);
    r = random_row();
    poke_clean(2, 70, r);
    flip_data(2, 70, 1, 11);
    flip_data(2, 70, 4, 2);
    flip_data(2, 70, 4, 19);
    flip_chk(2, 70, 6, 0);
    clear_logs();

    // a read of word 0 alone sees nothing
    dma_read(2, 70, 32'h0000_000F);
    wait_dma_idle();
    check(dma_evts.size() == 0 && dma_rsps.size() == 1 && !dma_rsps[0].write,
          "clean word of a row with errors");

    // a UE word in the beat: SLVERR, data as stored, no repair
    clear_logs();
    dma_read(2, 70, 32'h000F_0000);
    wait_dma_idle();
    check(dma_rsps.size() == 1 && dma_rsps[0].write, "UE read answers an error");
    check(dma_rsps.size() == 1 && dma_rsps[0].data[4*XLEN+:XLEN] == (r[4*XLEN+:XLEN] ^ 32'h80004),
          "UE word returned as stored");
    check(
        dma_evts.size() == 1 && dma_evts[0].evt.ue && !dma_evts[0].evt.ce &&
          dma_evts[0].evt.waddr == waddr_of(
        2, 70, 4), "UE read event");
    check(dma_evts.size() == 1 && dma_rsps.size() == 1 && dma_evts[0].cyc == dma_rsps[0].cyc + 1,
          "UE read event in the cycle after its data");
    check(repair_gnts.size() == 0, "no repair for a UE");

    // a beat of two bytes still checks the word they lie in
    clear_logs();
    dma_read(2, 70, 32'h0003_0000);
    wait_dma_idle();
    check(dma_rsps.size() == 1 && dma_rsps[0].write, "UE under a half-word read answers an error");
    check(dma_evts.size() == 1 && dma_evts[0].evt.ue, "UE event of a half-word read");

    // words 4 and 5 partially written: word 4 is UE and stays, word 5 is merged
    clear_logs();
    strb = '0;
    strb[16] = 1'b1;
    strb[21] = 1'b1;
    upd = random_row();
    dma_write(2, 70, strb, upd);
    want = r;
    want[5*XLEN+8+:8] = upd[5*XLEN+8+:8];
    wait_dma_idle();
    check(wr_err_cycles.size() == 1, "a merge into a UE word reports a write error");
    check(dma_evts.size() == 1 && dma_evts[0].evt.ue && dma_evts[0].evt.waddr == waddr_of(2, 70, 4),
          "merge event for the UE word");
    check(
        wr_err_cycles.size() == 1 && dma_evts.size() == 1 && dma_evts[0].cyc == wr_err_cycles[0] + 1,
        "write error in the write cycle, its event in the next");
    check(word_at(2, 70, 4) == (r[4*XLEN+:XLEN] ^ 32'h80004) && chk_at(2, 70, 4) == ecc_encode(
          r[4*XLEN+:XLEN]), "UE word left as it was");

    // a merge into the check-bit CE word and the data CE word
    clear_logs();
    strb = '0;
    strb[24] = 1'b1;
    strb[6] = 1'b1;
    dma_write(2, 70, strb, {8{32'h5A5A_A5A5}});
    wait_dma_idle();
    want[6*XLEN+:8] = 8'hA5;
    want[1*XLEN+16+:8] = 8'h5A;
    check(word_at(2, 70, 6) == want[6*XLEN+:XLEN] && chk_at(2, 70, 6) == ecc_encode(
          want[6*XLEN+:XLEN]), "merge into a word with a check-bit CE");
    check(word_at(2, 70, 1) == want[1*XLEN+:XLEN] && chk_at(2, 70, 1) == ecc_encode(
          want[1*XLEN+:XLEN]), "merge into a corrected word");
    check(word_at(2, 70, 5) == want[5*XLEN+:XLEN] && chk_at(2, 70, 5) == ecc_encode(
          want[5*XLEN+:XLEN]), "merge of a clean word");
    check(
        wr_err_cycles.size() == 0 && dma_evts.size() == 1 && dma_evts[0].evt.ce &&
          !dma_evts[0].evt.ue && dma_evts[0].evt.waddr == waddr_of(
        2, 70, 1) && dma_evts[0].evt.syn == ECC_COL[11], "merge CE event, lowest word first");
    check(repair_gnts.size() == 0, "a merge queues no repair");

    // with EN clear nothing is decoded
    set_ctrl(1'b0, 1'b0, 4);
    clear_logs();
    dma_read(2, 70, '1);
    dma_write(2, 70, 32'h0001_0000, '0);
    wait_dma_idle();
    check(
        dma_evts.size() == 0 && wr_err_cycles.size() == 0 && dma_rsps.size() == 1 &&
          !dma_rsps[0].write,
        "nothing reported with EN clear");
    check(dma_rsps.size() == 1 && dma_rsps[0].data[4*XLEN+:XLEN] == (r[4*XLEN+:XLEN] ^ 32'h80004),
          "raw data with EN clear");
    check(word_at(2, 70, 4) == ((r[4*XLEN+:XLEN] ^ 32'h80004) & 32'hFFFF_FF00) && chk_at(2, 70, 4
          ) == ecc_encode((r[4*XLEN+:XLEN] ^ 32'h80004) & 32'hFFFF_FF00),
          "a merge with EN clear takes the stored bytes and encodes");
  endtask

  // INIT under DMA traffic, once from idle and once in a repair's locked cycle
  task automatic test_init_dma(bit during_repair);
    int unsigned took, n, ops;
    int focus;
    bit partial_all;

    fill_random();
    set_ctrl(1'b1, 1'b0, 4);
    for (int h = 0; h < HALF_BANKS; h++) begin
      sweep_first[h] = 0;
      sweep_last[h]  = 0;
    end
    ref_on = 1'b1;
    sweep_rows_dma = 0;
    dma_wait_max = 0;
    p_port = 60;
    partial_all = during_repair;
    focus = during_repair ? 5 : 2;

    // DMA streams to one half-bank across the sweep, whole words or every beat partial
    ops = 6 * ROWS;
    for (int i = 0; i < ops; i++) begin
      bmask_t strb;
      int kind = $urandom_range(0, 3);
      strb = '1;
      if (partial_all) strb = bmask_t'({$urandom, $urandom}) | 32'h1;
      if (kind == 3 && !partial_all) dma_read(focus, $urandom_range(0, ROWS - 1), '1);
      else dma_write(focus, $urandom_range(0, ROWS - 1), strb, random_row());
    end
    idle(20);

    if (during_repair) begin
      // a repair holding its half-bank when INIT arrives
      poke_clean(0, 3, random_row());
      flip_data(0, 3, 2, 2);
      pulse_rep(0, 3);
      n = 0;
      while (!u_dmem.repair_write[0] && n < 200) begin
        @(negedge clk);
        n++;
      end
      check(u_dmem.repair_write[0], "the repair holds its half-bank");
    end
    run_init(took);
    wait_dma_idle();
    p_port = 0;
    ref_on = 1'b0;

    begin
      int bad = 0;
      int unsigned bound, focus_took;
      for (int h = 0; h < HALF_BANKS; h++) begin
        for (int r = 0; r < ROWS; r++) begin
          if (!ref_known[h][r] || peek_data(
                  h, r
              ) !== ref_row[h][r] || peek_chk(
                  h, r
              ) !== CHK_ROW_W'(ecc_encode_row(
                  ref_row[h][r]
              )))
            bad++;
        end
        bound = ROWS;
        // DMA's wait runs through its own locked cycle, so a stream of partial beats takes two
        // cycles in every four and the sweep the other two
        if (h == focus) bound = partial_all ? 2 * ROWS : (4 * ROWS + 2) / 3;
        check(sweep_last[h] - sweep_first[h] + 1 <= bound + 2, $sformatf(
              "half-bank %0d swept in %0d cycles", h, sweep_last[h] - sweep_first[h] + 1));
        if (h == focus) focus_took = sweep_last[h] - sweep_first[h] + 1;
      end
      check(bad == 0, $sformatf("%0d rows differ from grant order after a sweep under DMA", bad));
    end
    check(sweep_rows_dma != 0, "DMA served during the sweep");
    check(dma_wait_max == DMA_WAIT_MAX, $sformatf(
          "DMA waited %0d cycles at most in the sweep", dma_wait_max));
    $display("INIT under DMA%s: %0d cycles, %0d DMA beats served in sweeping half-banks",
             during_repair ? " beside a repair" : "", took, sweep_rows_dma);
    $display("  sweep of the half-bank under DMA: %0d cycles for %0d rows",
             sweep_last[focus] - sweep_first[focus] + 1, ROWS);
  endtask

  // a core reset in a repair's locked cycle and in mid-sweep
  task automatic test_reset();
    row_data_t x;
    row_data_t prior[HALF_BANKS][ROWS];
    int unsigned n = 0;
    int swept;

    x = random_row();
    set_ctrl(1'b1, 1'b1, 4);
    idle(200);
    set_ctrl(1'b1, 1'b0, 4);
    idle(4);
    poke_clean(0, 60, x);
    flip_data(0, 60, 1, 9);
    clear_logs();
    pulse_rep(0, 60);
    while (!u_dmem.repair_write[0] && n < 100) begin
      @(posedge clk);
      n++;
    end
    @(negedge clk);
    check(u_dmem.repair_write[0] || repair_gnts.size() == 1, "repair in its locked cycle");
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    idle(1);
    check(peek_data(0, 60) == (x ^ (256'(1) << 41)), "a reset in mid-repair writes nothing");
    check(!u_dmem.u_scrub.slot_q.valid && u_dmem.lock == '0, "reset empties the slot and locks");
    check(u_dmem.u_scrub.pos_hb_q == '0 && u_dmem.u_scrub.pos_row_q == '0,
          "reset returns patrol to row 0, half-bank 0");
    pulse_rep(0, 60);
    idle(8);
    check(peek_data(0, 60) == x, "repair after the reset");

    // mid-sweep
    fill_random();
    for (int h = 0; h < HALF_BANKS; h++)
      for (int r = 0; r < ROWS; r++) prior[h][r] = peek_data(h, r);
    for (int h = 0; h < HALF_BANKS; h++) sweep_next[h] = 0;
    @(negedge clk);
    init_start = 1'b1;
    @(negedge clk);
    init_start = 1'b0;
    idle(ROWS / 2);
    rst_n = 1'b0;
    idle(2);
    check(!init_busy, "reset stops the sweep");
    rst_n = 1'b1;
    idle(20);
    check(!init_busy && u_dmem.sweep_req == '0, "no sweep after the reset");
    begin
      int bad = 0;
      for (int h = 0; h < HALF_BANKS; h++) begin
        swept = sweep_next[h];
        check(swept > 0 && swept < ROWS, $sformatf("half-bank %0d stopped at row %0d", h, swept));
        // the write of the row granted last is lost to the reset
        for (int r = 0; r < ROWS; r++) begin
          bit zero, kept;
          zero = peek_data(h, r) === '0 && peek_chk(h, r) === '0;
          kept = peek_data(h, r) === prior[h][r];
          if (r < swept - 1 && !zero) bad++;
          if (r == swept - 1 && !zero && !kept) bad++;
          if (r >= swept && !kept) bad++;
        end
      end
      check(bad == 0, $sformatf("%0d rows wrong after a reset in mid-sweep", bad));
    end
    run_init(n);
    check_all_zero("sweep after a reset");
  endtask

  initial begin
    int unsigned took;
    rst_n = 1'b0;
    ecc_ctrl = '{en: 1'b0, scrub: 1'b0, ilog: 5'd8};
    init_start = 1'b0;
    rep = '0;
    for (int h = 0; h < HALF_BANKS; h++) sweep_next[h] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    fill_random();
    run_init(took);
    check(took <= ROWS + 4, $sformatf("idle sweep took %0d cycles", took));
    check_all_zero("idle sweep");
    $display("idle sweep: %0d cycles", took);

    begin_test("patrol order and timing, INTERVAL 16");
    test_patrol(4);
    begin_test("patrol order and timing, INTERVAL 64");
    test_patrol(6);
    begin_test("patrol finds and repairs");
    test_patrol_repair();
    begin_test("repair slot full");
    test_slot_full();
    begin_test("repairs racing writes");
    test_race();
    begin_test("DMA reads and merges");
    test_dma_ecc();
    begin_test("INIT under DMA");
    test_init_dma(1'b0);
    begin_test("INIT under DMA beside a repair");
    test_init_dma(1'b1);
    begin_test("resets in mid-repair and mid-sweep");
    test_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_scrub failed");
    $finish;
  end

endmodule
