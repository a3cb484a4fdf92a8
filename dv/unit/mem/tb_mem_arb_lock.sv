`timescale 1ns / 1ps

module tb_mem_arb_lock #(
    parameter int unsigned CYCLES = 200000,
    parameter int unsigned SWEEP_ROWS = 96
);
  import smg_mem_pkg::*;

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

  logic [1:0] port_req;
  logic sq_req, sq_urgent, dma_req, dma_overlap, dma_rmw;
  logic scrub_req, scrub_repair, scrub_expired, sweep_req;
  logic [REQUESTERS-1:0] gnt;
  logic rmw_write, repair_write, lock;

  smg_bank_arb u_arb (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_req_i     (port_req),
      .sq_req_i       (sq_req),
      .sq_urgent_i    (sq_urgent),
      .dma_req_i      (dma_req),
      .dma_overlap_i  (dma_overlap),
      .dma_rmw_i      (dma_rmw),
      .scrub_req_i    (scrub_req),
      .scrub_repair_i (scrub_repair),
      .scrub_expired_i(scrub_expired),
      .sweep_req_i    (sweep_req),
      .gnt_o          (gnt),
      .rmw_write_o    (rmw_write),
      .repair_write_o (repair_write),
      .lock_o         (lock)
  );

  // reference state
  int unsigned dma_waited = 0;
  bit rmw_locked = 1'b0;
  bit repair_locked = 1'b0;

  // what a repair would win if the DMA wait rule did not hold it back
  function automatic logic [REQUESTERS-1:0] ranking(input bit wait_rule);
    logic [REQUESTERS-1:0] e = '0;
    bit dma_due = dma_req && dma_waited >= 3;
    bit scrub_ok = scrub_req && (!wait_rule || !scrub_repair || !dma_req || dma_waited <= 1);
    if (rmw_locked || repair_locked) return e;
    if (dma_due) e[REQ_DMA] = 1'b1;
    else if (sweep_req) e[REQ_SWEEP] = 1'b1;
    else if (sq_req && sq_urgent) e[REQ_SQ] = 1'b1;
    else if (scrub_ok && scrub_expired) e[REQ_SCRUB] = 1'b1;
    else if (port_req[0]) e[REQ_PORT0] = 1'b1;
    else if (port_req[1]) e[REQ_PORT1] = 1'b1;
    else if (sq_req) e[REQ_SQ] = 1'b1;
    else if (dma_req && !dma_overlap) e[REQ_DMA] = 1'b1;
    else if (scrub_ok) e[REQ_SCRUB] = 1'b1;
    return e;
  endfunction

  // cover counts
  int unsigned grants[REQUESTERS];
  int unsigned repair_grants = 0, expired_grants = 0, repairs_refused = 0;
  int unsigned sweep_dma_due = 0, sweep_dma_rmw = 0, sweep_repair_held = 0, rmw_grants = 0;
  int unsigned max_wait = 0, sweeps_done = 0;
  int unsigned sweep_cycles_max_whole = 0, sweep_cycles_max_partial = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      automatic logic [REQUESTERS-1:0] want = ranking(1'b1);
      check(gnt === want, $sformatf(
            "grant %b expected %b (ports %b sq %b/%b dma %b/%b/%b waited %0d scrub %b/%b/%b sweep %b lock %0d/%0d)",
            gnt,
            want,
            port_req,
            sq_req,
            sq_urgent,
            dma_req,
            dma_overlap,
            dma_rmw,
            dma_waited,
            scrub_req,
            scrub_repair,
            scrub_expired,
            sweep_req,
            rmw_locked,
            repair_locked
            ));
      check(rmw_write === rmw_locked, "write cycle of a DMA read-modify-write");
      check(repair_write === repair_locked, "write cycle of a repair");
      check(lock === (rmw_locked || repair_locked), "lock held");
      if (ranking(1'b0) != want && ranking(1'b0) [REQ_SCRUB]) repairs_refused++;
    end
  end

  // traffic profile, changed every few hundred cycles
  int unsigned p_port = 50, p_sq = 50, p_dma = 50, p_urgent = 10, p_overlap = 20, p_rmw = 20;
  int unsigned p_repair = 30, patrol_period = 16, p_init = 2;
  bit scrub_in_sweep = 1'b0;

  // scrub unit: one request at a time, expiring after half its period
  int unsigned scrub_timer = 0, scrub_waited = 0;

  // sweep: pending from the INIT start until no lock is held, then a row counter
  bit sweep_pending = 1'b0;
  int unsigned sweep_rows = 0, sweep_cycles = 0;
  bit sweep_partial = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_waited <= 0;
      rmw_locked <= 1'b0;
      repair_locked <= 1'b0;
      scrub_req <= 1'b0;
      scrub_expired <= 1'b0;
      scrub_timer <= 0;
      sweep_pending <= 1'b0;
      sweep_req <= 1'b0;
      sweep_rows <= 0;
    end else begin
      for (int r = 0; r < REQUESTERS; r++) if (gnt[r]) grants[r]++;
      if (gnt[REQ_SCRUB] && scrub_repair) repair_grants++;
      if (gnt[REQ_SCRUB] && scrub_expired) expired_grants++;
      if (gnt[REQ_DMA] && dma_rmw) rmw_grants++;
      if (sweep_req && gnt[REQ_DMA]) sweep_dma_due++;
      if (sweep_req && gnt[REQ_DMA] && dma_rmw) sweep_dma_rmw++;
      if (sweep_req && scrub_req && scrub_repair) sweep_repair_held++;

      // core ports, store queue and DMA; store queue and DMA hold a request until granted
      port_req[0] <= $urandom_range(0, 99) < p_port;
      port_req[1] <= $urandom_range(0, 99) < p_port;
      sq_urgent   <= $urandom_range(0, 99) < p_urgent;
      if (!sq_req || gnt[REQ_SQ]) sq_req <= $urandom_range(0, 99) < p_sq;
      if (!dma_req || gnt[REQ_DMA]) begin
        dma_req <= $urandom_range(0, 99) < p_dma;
        dma_rmw <= sweep_req && !sweep_partial ? 1'b0 : $urandom_range(0, 99) < p_rmw;
      end
      dma_overlap <= $urandom_range(0, 99) < p_overlap;

      // patrol reads and repairs; both pause and the repair slot empties for a sweep
      if (scrub_req && !gnt[REQ_SCRUB] && (scrub_in_sweep || !(sweep_pending || sweep_req))) begin
        scrub_waited  <= scrub_waited + 1;
        scrub_expired <= scrub_waited + 1 >= patrol_period / 2;
      end else if (!scrub_in_sweep && (sweep_pending || sweep_req)) begin
        scrub_req <= 1'b0;
        scrub_expired <= 1'b0;
      end else if (scrub_timer + 1 >= patrol_period) begin
        scrub_timer <= 0;
        scrub_req <= 1'b1;
        scrub_repair <= $urandom_range(0, 99) < p_repair;
        scrub_expired <= 1'b0;
        scrub_waited <= 0;
      end else begin
        scrub_timer <= scrub_timer + 1;
        if (gnt[REQ_SCRUB]) scrub_req <= 1'b0;
        scrub_expired <= 1'b0;
      end

      // INIT: the sweep starts in a cycle without a lock and ends after its last row
      if (!sweep_pending && !sweep_req && $urandom_range(0, 9999) < p_init) sweep_pending <= 1'b1;
      if (sweep_pending && !lock && $urandom_range(0, 3) == 0) begin
        sweep_pending <= 1'b0;
        sweep_req <= 1'b1;
        sweep_rows <= SWEEP_ROWS;
        sweep_cycles <= 0;
        sweep_partial <= $urandom_range(0, 1);
      end
      if (sweep_req) begin
        sweep_cycles <= sweep_cycles + 1;
        if (gnt[REQ_SWEEP] && sweep_rows == 1) begin
          sweep_req <= 1'b0;
          sweeps_done++;
          if (sweep_partial) begin
            if (sweep_cycles + 1 > sweep_cycles_max_partial)
              sweep_cycles_max_partial <= sweep_cycles + 1;
          end else if (sweep_cycles + 1 > sweep_cycles_max_whole)
            sweep_cycles_max_whole <= sweep_cycles + 1;
        end
        if (gnt[REQ_SWEEP]) sweep_rows <= sweep_rows - 1;
      end

      // reference: DMA wait and the two locks
      rmw_locked <= gnt[REQ_DMA] && dma_rmw;
      repair_locked <= gnt[REQ_SCRUB] && scrub_repair;
      if (!dma_req || gnt[REQ_DMA]) dma_waited <= 0;
      else begin
        dma_waited <= dma_waited + 1;
        if (dma_waited + 1 > max_wait) max_wait <= dma_waited + 1;
        check(dma_waited + 1 <= 3, "DMA waited more than three cycles");
      end
    end
  end

  initial begin
    int unsigned resets;
    {port_req, sq_req, sq_urgent, dma_req, dma_overlap, dma_rmw, scrub_repair} = '0;
    resets = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < CYCLES; c++) begin
      @(posedge clk);
      if (c % 400 == 0) begin
        p_port = $urandom_range(0, 100);
        p_sq = $urandom_range(0, 100);
        p_dma = $urandom_range(0, 100);
        p_urgent = $urandom_range(0, 50);
        p_overlap = $urandom_range(0, 100);
        p_rmw = $urandom_range(0, 100);
        p_repair = $urandom_range(0, 100);
        patrol_period = 2 << $urandom_range(0, 5);
        p_init = $urandom_range(0, 20);
        scrub_in_sweep = $urandom_range(0, 3) == 0;
      end

      // a reset in mid-traffic, requests kept so that the first cycle after it is busy
      if (c % 30011 == 15000) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        resets++;
      end
    end

    $display(
        "grants port0 %0d port1 %0d sq %0d dma %0d scrub %0d sweep %0d; repairs %0d, expired scrub %0d, repairs refused by the DMA wait %0d, DMA read-modify-writes %0d",
        grants[REQ_PORT0], grants[REQ_PORT1], grants[REQ_SQ], grants[REQ_DMA], grants[REQ_SCRUB],
        grants[REQ_SWEEP], repair_grants, expired_grants, repairs_refused, rmw_grants);
    $display(
        "sweeps %0d of %0d rows: DMA due %0d, DMA read-modify-writes %0d, longest %0d cycles with whole-word DMA, %0d with partial; max DMA wait %0d; resets %0d",
        sweeps_done, SWEEP_ROWS, sweep_dma_due, sweep_dma_rmw, sweep_cycles_max_whole,
        sweep_cycles_max_partial, max_wait, resets);

    // every requester wins and every rule is reached
    for (int r = 0; r < REQUESTERS; r++) check(grants[r] != 0, $sformatf("requester %0d won", r));
    check(repair_grants != 0 && expired_grants != 0, "repair and expired scrub covered");
    check(repairs_refused != 0, "a repair refused by the DMA wait rule");
    check(sweep_dma_due != 0, "DMA due during a sweep");
    check(sweep_dma_rmw != 0, "DMA read-modify-write during a sweep");
    check(sweep_repair_held != 0, "a repair request held back by a sweep");
    check(max_wait == 3, "the three-cycle rule was reached");

    // sweep length: one DMA grant in every 4 cycles, plus its locked cycle when partial; a
    // partial DMA write already waiting when the sweep starts can cost a whole-word sweep two more
    check(sweeps_done != 0, "a sweep ended");
    check(sweep_cycles_max_whole <= (4 * SWEEP_ROWS + 2) / 3 + 2, $sformatf(
          "sweep with whole-word DMA took %0d cycles", sweep_cycles_max_whole));
    check(sweep_cycles_max_partial <= 2 * SWEEP_ROWS + 2, $sformatf(
          "sweep with partial-word DMA took %0d cycles", sweep_cycles_max_partial));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_arb_lock failed");
    $finish;
  end

endmodule
