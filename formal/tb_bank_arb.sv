module tb_bank_arb;
  import smg_mem_pkg::*;

  localparam int unsigned CYCLES = 100000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [1:0] port_req_i;
  logic sq_req_i, sq_urgent_i, dma_req_i, dma_overlap_i, dma_rmw_i;
  logic scrub_req_i, scrub_repair_i, scrub_expired_i, sweep_req_i;
  logic [REQUESTERS-1:0] gnt_o;
  logic rmw_write_o, repair_write_o, lock_o;

  always #5 clk_i = ~clk_i;

  smg_bank_arb u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .port_req_i     (port_req_i),
      .sq_req_i       (sq_req_i),
      .sq_urgent_i    (sq_urgent_i),
      .dma_req_i      (dma_req_i),
      .dma_overlap_i  (dma_overlap_i),
      .dma_rmw_i      (dma_rmw_i),
      .scrub_req_i    (scrub_req_i),
      .scrub_repair_i (scrub_repair_i),
      .scrub_expired_i(scrub_expired_i),
      .sweep_req_i    (sweep_req_i),
      .gnt_o          (gnt_o),
      .rmw_write_o    (rmw_write_o),
      .repair_write_o (repair_write_o),
      .lock_o         (lock_o)
  );

  int due_grants, rmw_writes, repair_writes, core_grants, expired_grants, repairs_refused;
  int sweep_grants, sweep_due_grants, sweep_rmw_writes;

  // busy core ports, DMA and scrub requests held until granted, sweeps now and then
  initial begin
    int unsigned scrub_wait, scrub_expiry, sweep_rows;
    {port_req_i, sq_req_i, sq_urgent_i, dma_req_i, dma_overlap_i, dma_rmw_i} = '0;
    {scrub_req_i, scrub_repair_i, scrub_expired_i, sweep_req_i} = '0;
    scrub_wait = 0;
    scrub_expiry = 1;
    sweep_rows = 0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic dma_taken, scrub_taken, sweep_taken;
      @(posedge clk_i);
      dma_taken   = gnt_o[REQ_DMA];
      scrub_taken = gnt_o[REQ_SCRUB];
      sweep_taken = gnt_o[REQ_SWEEP];
      @(negedge clk_i);
      rst_ni = !(cycle % 4999 == 4998);

      if (!dma_req_i || dma_taken || !rst_ni) begin
        dma_req_i     = ($urandom_range(3) != 0);
        dma_rmw_i     = ($urandom_range(3) == 0);
        dma_overlap_i = ($urandom_range(3) == 0);
      end
      port_req_i[0] = ($urandom_range(9) < 8);
      port_req_i[1] = ($urandom_range(9) < 6);
      sq_req_i      = ($urandom_range(1) == 0);
      sq_urgent_i   = ($urandom_range(7) == 0);

      // a scrub request expires after a few cycles; a repair is now and then withdrawn
      if (!scrub_req_i || scrub_taken || !rst_ni || $urandom_range(199) == 0) begin
        scrub_req_i = ($urandom_range(7) == 0);
        scrub_repair_i = ($urandom_range(2) == 0);
        scrub_wait = 0;
        scrub_expiry = $urandom_range(1, 6);
      end else scrub_wait++;
      scrub_expired_i = scrub_req_i && scrub_wait >= scrub_expiry;

      // a sweep of a few hundred rows; a reset stops it
      if (sweep_taken && sweep_rows != 0) sweep_rows--;
      if (!rst_ni) sweep_rows = 0;
      else if (sweep_rows == 0 && $urandom_range(999) == 0) sweep_rows = $urandom_range(16, 300);
      sweep_req_i = (sweep_rows != 0);

      // cover counts of the cycle just set up
      #1;
      if (rst_ni) begin
        if (u_dut.u_props.dma_due) due_grants++;
        if (rmw_write_o) rmw_writes++;
        if (repair_write_o) repair_writes++;
        if (gnt_o[REQ_PORT0] || gnt_o[REQ_PORT1]) core_grants++;
        if (gnt_o[REQ_SCRUB] && scrub_expired_i) expired_grants++;
        if (scrub_req_i && scrub_repair_i && dma_req_i && u_dut.u_props.dma_wait_q == 3'd2 &&
            !lock_o && !sweep_req_i)
          repairs_refused++;
        if (gnt_o[REQ_SWEEP]) sweep_grants++;
        if (sweep_req_i && gnt_o[REQ_DMA]) sweep_due_grants++;
        if (sweep_req_i && rmw_write_o) sweep_rmw_writes++;
      end
    end
    if (due_grants == 0 || rmw_writes == 0 || core_grants == 0 || repair_writes == 0 ||
        expired_grants == 0 || repairs_refused == 0 || sweep_grants == 0 ||
        sweep_due_grants == 0 || sweep_rmw_writes == 0)
      $error(
          "stimulus too weak: %0d due grants, %0d RMW writes, %0d core grants, %0d repair writes, %0d expired scrub grants, %0d repairs refused, %0d sweep grants, %0d DMA grants in a sweep, %0d RMW writes in a sweep",
          due_grants,
          rmw_writes,
          core_grants,
          repair_writes,
          expired_grants,
          repairs_refused,
          sweep_grants,
          sweep_due_grants,
          sweep_rmw_writes
      );
    $display(
        "tb_bank_arb: %0d cycles, %0d DMA grants forced by waiting, %0d RMW writes, %0d repair writes, %0d repairs refused, %0d sweep grants, %0d DMA grants in a sweep",
        CYCLES, due_grants, rmw_writes, repair_writes, repairs_refused, sweep_grants,
        sweep_due_grants);
    $finish;
  end

endmodule
