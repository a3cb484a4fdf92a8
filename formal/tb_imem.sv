module tb_imem;
  import smg_pkg::*;

  localparam int unsigned CYCLES = 100000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic fetch_req_i, fetch_gnt_o, fetch_rvalid_o, fetch_err_o, dma_gnt_o, dbg_gnt_o;
  word_t fetch_addr_i;
  logic [127:0] fetch_rdata_o;
  tcm_req_t dma_req_i, dbg_req_i;
  tcm_rsp_t dma_rsp_o, dbg_rsp_o;
  refill_req_t refill_req_o;

  always #5 clk_i = ~clk_i;

  smg_imem #(
      .ICACHE_EN(1'b0)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fetch_req_i   (fetch_req_i),
      .fetch_addr_i  (fetch_addr_i),
      .fetch_gnt_o   (fetch_gnt_o),
      .fetch_rdata_o (fetch_rdata_o),
      .fetch_rvalid_o(fetch_rvalid_o),
      .fetch_err_o   (fetch_err_o),
      .fetch_flush_i (1'b0),
      .icache_inv_i  (1'b0),
      .dma_req_i     (dma_req_i),
      .dma_gnt_o     (dma_gnt_o),
      .dma_rsp_o     (dma_rsp_o),
      .dbg_req_i     (dbg_req_i),
      .dbg_gnt_o     (dbg_gnt_o),
      .dbg_rsp_o     (dbg_rsp_o),
      .refill_req_o  (refill_req_o),
      .refill_gnt_i  (1'b0),
      .refill_beat_i ('0)
  );

  function automatic tcm_req_t random_access();
    tcm_req_t req;
    req.valid = 1'b1;
    req.write = $urandom_range(1);
    req.addr  = 16'($urandom_range(16'hFFFF)) & 16'hFFE0;
    req.strb  = ($urandom_range(1) == 0) ? '1 : {$urandom, $urandom} >> $urandom_range(31);
    for (int w = 0; w < 8; w++) req.wdata[32*w+:32] = $urandom;
    return req;
  endfunction

  int due_grants, rmw_cycles, dma_grants;

  initial begin
    fetch_req_i = 1'b0;
    fetch_addr_i = '0;
    dma_req_i = '0;
    dbg_req_i = '0;
    for (int row = 0; row < PTCM_ROWS; row++) begin
      for (int w = 0; w < 8; w++) u_dut.u_ptcm.u_ram.mem_q[row][32*w+:32] = $urandom;
    end
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic dma_taken, dbg_taken;
      @(posedge clk_i);
      dma_taken = dma_gnt_o;
      dbg_taken = dbg_gnt_o;
      if (rst_ni && dma_gnt_o) dma_grants++;
      if (rst_ni && dma_gnt_o && u_dut.dma_urgent) due_grants++;
      if (rst_ni && u_dut.rmw_q) rmw_cycles++;
      @(negedge clk_i);
      rst_ni = !(cycle % 5003 == 5002);

      // a fetch stream that mostly hits the TCM, DMA and debug held until granted
      fetch_req_i = ($urandom_range(7) != 0);
      fetch_addr_i = ($urandom_range(7) != 0) ? PTCM_BASE + word_t'($urandom_range(16'hFFF0)) :
          word_t'($urandom);
      if (!dma_req_i.valid || dma_taken || !rst_ni) begin
        dma_req_i = '0;
        if ($urandom_range(1) == 0) dma_req_i = random_access();
      end
      if (!dbg_req_i.valid || dbg_taken || !rst_ni) begin
        dbg_req_i = '0;
        if ($urandom_range(3) == 0) dbg_req_i = random_access();
      end
    end
    if (due_grants == 0 || rmw_cycles == 0 || dma_grants == 0)
      $error(
          "stimulus too weak: %0d DMA grants, %0d forced, %0d RMW cycles",
          dma_grants,
          due_grants,
          rmw_cycles
      );
    $display("tb_imem: %0d cycles, %0d DMA grants, %0d after waiting three cycles", CYCLES,
             dma_grants, due_grants);
    $finish;
  end

endmodule
