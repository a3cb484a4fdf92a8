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
  logic [REQUESTERS-1:0] gnt;
  logic rmw_write;

  smg_bank_arb u_arb (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .port_req_i   (port_req),
      .sq_req_i     (sq_req),
      .sq_urgent_i  (sq_urgent),
      .dma_req_i    (dma_req),
      .dma_overlap_i(dma_overlap),
      .dma_rmw_i    (dma_rmw),
      .gnt_o        (gnt),
      .rmw_write_o  (rmw_write)
  );

  // model state
  int unsigned dma_waited = 0;
  bit locked = 1'b0;
  int unsigned max_wait = 0;
  int unsigned grants[REQUESTERS];
  int unsigned dma_overlap_grants = 0, rmw_count = 0;

  // traffic profile, changed every few hundred cycles
  int unsigned p_port = 50, p_sq = 50, p_dma = 50, p_urgent = 10, p_overlap = 20, p_rmw = 20;

  function automatic logic [REQUESTERS-1:0] expected();
    logic [REQUESTERS-1:0] e = '0;
    if (locked) return e;
    if (dma_req && dma_waited >= 3) e[REQ_DMA] = 1'b1;
    else if (sq_req && sq_urgent) e[REQ_SQ] = 1'b1;
    else if (port_req[0]) e[REQ_PORT0] = 1'b1;
    else if (port_req[1]) e[REQ_PORT1] = 1'b1;
    else if (sq_req) e[REQ_SQ] = 1'b1;
    else if (dma_req && !dma_overlap) e[REQ_DMA] = 1'b1;
    return e;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      check(gnt == expected(), $sformatf(
            "grant %b expected %b (ports %b sq %b/%b dma %b/%b waited %0d lock %0d)",
            gnt,
            expected(),
            port_req,
            sq_req,
            sq_urgent,
            dma_req,
            dma_overlap,
            dma_waited,
            locked
            ));
      check(rmw_write == locked, "write half of read-modify-write");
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

      // model: waited cycles and the lock after a read-modify-write grant
      if (gnt[REQ_DMA] && dma_overlap) dma_overlap_grants++;
      if (gnt[REQ_DMA] && dma_rmw) rmw_count++;
      locked <= gnt[REQ_DMA] && dma_rmw;
      if (!dma_req || gnt[REQ_DMA]) dma_waited <= 0;
      else begin
        dma_waited <= dma_waited + 1;
        if (dma_waited + 1 > max_wait) max_wait <= dma_waited + 1;
        check(dma_waited + 1 <= 3, "DMA waited more than three cycles");
      end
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
      end
      // a reset in mid-traffic clears the lock and the wait count
      if (c % 50000 == 25000) begin
        rst_n <= 1'b0;
        @(posedge clk);
        dma_waited = 0;
        locked = 1'b0;
        rst_n <= 1'b1;
      end
    end
    $display(
        "grants port0 %0d port1 %0d sq %0d dma %0d, dma over a store %0d, rmw %0d, max wait %0d",
        grants[REQ_PORT0], grants[REQ_PORT1], grants[REQ_SQ], grants[REQ_DMA], dma_overlap_grants,
        rmw_count, max_wait);
    check(max_wait == 3, "the three-cycle rule was reached");
    check(dma_overlap_grants != 0 && rmw_count != 0, "overlap and read-modify-write covered");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_arb failed");
    $finish;
  end

endmodule
