module tb_bank_arb;
  import smg_mem_pkg::*;

  localparam int unsigned CYCLES = 100000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [1:0] port_req_i;
  logic sq_req_i, sq_urgent_i, dma_req_i, dma_overlap_i, dma_rmw_i;
  logic [REQUESTERS-1:0] gnt_o;
  logic rmw_write_o;

  always #5 clk_i = ~clk_i;

  smg_bank_arb u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .port_req_i   (port_req_i),
      .sq_req_i     (sq_req_i),
      .sq_urgent_i  (sq_urgent_i),
      .dma_req_i    (dma_req_i),
      .dma_overlap_i(dma_overlap_i),
      .dma_rmw_i    (dma_rmw_i),
      .gnt_o        (gnt_o),
      .rmw_write_o  (rmw_write_o)
  );

  int due_grants, rmw_writes, core_grants;

  // busy core ports, a DMA beat held until granted
  initial begin
    {port_req_i, sq_req_i, sq_urgent_i, dma_req_i, dma_overlap_i, dma_rmw_i} = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic dma_taken;
      @(posedge clk_i);
      dma_taken = gnt_o[REQ_DMA];
      @(negedge clk_i);
      if (rst_ni && u_dut.dma_due) due_grants++;
      if (rst_ni && rmw_write_o) rmw_writes++;
      if (rst_ni && (gnt_o[REQ_PORT0] || gnt_o[REQ_PORT1])) core_grants++;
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
    end
    if (due_grants == 0 || rmw_writes == 0 || core_grants == 0)
      $error(
          "stimulus too weak: %0d due grants, %0d RMW writes, %0d core grants",
          due_grants,
          rmw_writes,
          core_grants
      );
    $display("tb_bank_arb: %0d cycles, %0d DMA grants forced by waiting, %0d RMW writes", CYCLES,
             due_grants, rmw_writes);
    $finish;
  end

endmodule
