`timescale 1ns / 1ps

module tb_mem_arb;
  import smg_mem_pkg::*;

  localparam int unsigned CYCLES = 200000;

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

  // model state
  int unsigned dma_waited = 0;
  bit rmw_locked = 1'b0, repair_locked = 1'b0;
  int unsigned max_wait = 0;
  int unsigned grants[REQUESTERS];
  int unsigned dma_overlap_grants = 0, rmw_count = 0, repair_count = 0, expired_count = 0;
  int unsigned sweep_dma = 0, sweep_rmw = 0, repair_refused = 0, max_sweep_wait = 0;

  // traffic profile, changed every few hundred cycles
  int unsigned p_port = 50, p_sq = 50, p_dma = 50, p_urgent = 10, p_overlap = 20, p_rmw = 20;
  int unsigned p_scrub = 20, p_repair = 50, p_expired = 30, p_sweep = 0;

  // a repair may start only while DMA can still wait out the lock within three cycles
  function automatic bit repair_allowed();
    return !dma_req || dma_waited <= 1;
  endfunction

  function automatic logic [REQUESTERS-1:0] expected();
    logic [REQUESTERS-1:0] e = '0;
    bit scrub_ok;
    scrub_ok = scrub_req && (!scrub_repair || repair_allowed());
    if (rmw_locked || repair_locked) return e;
    if (dma_req && dma_waited >= 3) e[REQ_DMA] = 1'b1;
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

  always @(negedge clk) begin
    if (rst_n) begin
      check(gnt == expected(), $sformatf(
            "grant %b expected %b (ports %b sq %b/%b dma %b/%b waited %0d lock %0d/%0d scrub %b%b%b sweep %b)",
            gnt,
            expected(),
            port_req,
            sq_req,
            sq_urgent,
            dma_req,
            dma_overlap,
            dma_waited,
            rmw_locked,
            repair_locked,
            scrub_req,
            scrub_repair,
            scrub_expired,
            sweep_req
            ));
      check(rmw_write == rmw_locked, "write half of read-modify-write");
      check(repair_write == repair_locked, "write half of a repair");
      check(lock == (rmw_locked || repair_locked), "lock held");
      if (scrub_req && scrub_repair && !repair_allowed() && !rmw_locked && !repair_locked)
        repair_refused++;
    end
  end

  // requesters; store queue and DMA hold a request until it is granted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_req <= '0;
      sq_req <= 1'b0;
      sq_urgent <= 1'b0;
      dma_req <= 1'b0;
      dma_overlap <= 1'b0;
      dma_rmw <= 1'b0;
      scrub_req <= 1'b0;
      scrub_repair <= 1'b0;
      scrub_expired <= 1'b0;
      sweep_req <= 1'b0;
    end else begin
      for (int r = 0; r < REQUESTERS; r++) if (gnt[r]) grants[r]++;
      port_req[0] <= $urandom_range(0, 99) < p_port;
      port_req[1] <= $urandom_range(0, 99) < p_port;
      sq_urgent   <= $urandom_range(0, 99) < p_urgent;
      if (!sq_req || gnt[REQ_SQ]) sq_req <= $urandom_range(0, 99) < p_sq;
      if (!dma_req || gnt[REQ_DMA]) begin
        dma_req <= $urandom_range(0, 99) < p_dma;
        dma_rmw <= $urandom_range(0, 99) < p_rmw;
      end
      dma_overlap <= $urandom_range(0, 99) < p_overlap;

      // the scrub unit holds a request until it is granted and asks for no repair in a sweep
      if (!scrub_req || gnt[REQ_SCRUB]) begin
        scrub_req <= $urandom_range(0, 99) < p_scrub;
        scrub_repair <= !sweep_req && $urandom_range(0, 99) < p_repair;
        scrub_expired <= 1'b0;
      end else if ($urandom_range(0, 99) < p_expired) begin
        scrub_expired <= 1'b1;
      end
      if (sweep_req && scrub_req && scrub_repair && !gnt[REQ_SCRUB]) scrub_req <= 1'b0;

      // a sweep runs for a while, each grant writing one row
      if (!sweep_req)
        sweep_req <= !rmw_locked && !repair_locked && !gnt[REQ_DMA] &&
          !gnt[REQ_SCRUB] && $urandom_range(
            0, 999
        ) < p_sweep;
      else if (gnt[REQ_SWEEP] && $urandom_range(0, 99) < 2) sweep_req <= 1'b0;

      // model: waited cycles and the locks after a read-modify-write or repair grant
      if (gnt[REQ_DMA] && dma_overlap) dma_overlap_grants++;
      if (gnt[REQ_DMA] && dma_rmw) rmw_count++;
      if (gnt[REQ_SCRUB] && scrub_repair) repair_count++;
      if (gnt[REQ_SCRUB] && scrub_expired) expired_count++;
      if (sweep_req && gnt[REQ_DMA]) sweep_dma++;
      if (sweep_req && gnt[REQ_DMA] && dma_rmw) sweep_rmw++;
      rmw_locked <= gnt[REQ_DMA] && dma_rmw;
      repair_locked <= gnt[REQ_SCRUB] && scrub_repair;
      if (!dma_req || gnt[REQ_DMA]) dma_waited <= 0;
      else begin
        dma_waited <= dma_waited + 1;
        if (dma_waited + 1 > max_wait) max_wait <= dma_waited + 1;
        check(dma_waited + 1 <= 3, "DMA waited more than three cycles");
      end
      if (sweep_req && dma_req && !gnt[REQ_DMA] && dma_waited + 1 > max_sweep_wait)
        max_sweep_wait <= dma_waited + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < CYCLES; c++) begin
      @(posedge clk);
      if (c % 500 == 0) begin
        p_port = $urandom_range(0, 100);
        p_sq = $urandom_range(0, 100);
        p_dma = $urandom_range(0, 100);
        p_urgent = $urandom_range(0, 50);
        p_overlap = $urandom_range(0, 100);
        p_rmw = $urandom_range(0, 60);
        p_scrub = $urandom_range(0, 80);
        p_repair = $urandom_range(0, 100);
        p_expired = $urandom_range(0, 60);
        p_sweep = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 40) : 0;
      end
      // a reset in mid-traffic clears the lock and the wait count
      if (c % 50000 == 25000) begin
        rst_n <= 1'b0;
        @(posedge clk);
        dma_waited = 0;
        rmw_locked = 1'b0;
        repair_locked = 1'b0;
        rst_n <= 1'b1;
      end
    end
    $display(
        "grants port0 %0d port1 %0d sq %0d dma %0d scrub %0d sweep %0d, dma over a store %0d, rmw %0d, max wait %0d",
        grants[REQ_PORT0], grants[REQ_PORT1], grants[REQ_SQ], grants[REQ_DMA], grants[REQ_SCRUB],
        grants[REQ_SWEEP], dma_overlap_grants, rmw_count, max_wait);
    $display(
        "repairs %0d (refused for DMA %0d cycles), expired scrub grants %0d, dma in a sweep %0d (rmw %0d), max wait in a sweep %0d",
        repair_count, repair_refused, expired_count, sweep_dma, sweep_rmw, max_sweep_wait);
    check(max_wait == 3, "the three-cycle rule was reached");
    check(dma_overlap_grants != 0 && rmw_count != 0, "overlap and read-modify-write covered");
    check(repair_count != 0 && repair_refused != 0 && expired_count != 0,
          "repairs, their DMA wait rule and expired scrub requests covered");
    check(grants[REQ_SWEEP] != 0 && sweep_rmw != 0 && max_sweep_wait == 3,
          "sweeps with DMA read-modify-writes in the due slot covered");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_arb failed");
    $finish;
  end

endmodule
