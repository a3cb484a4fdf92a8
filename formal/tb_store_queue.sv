module tb_store_queue;
  import smg_pkg::*;
  import smg_mem_pkg::*;

  localparam int unsigned CYCLES = 100000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [1:0] enq_i;
  word_t [1:0] enq_addr_i;
  logic [1:0][3:0] enq_count_i;
  vec_t [1:0] enq_data_i;
  logic [SQ_AW:0] count_o;
  logic empty_o, urgent_o, dma_probe_i, dma_overlap_o;
  sq_req_t req_o;
  hb_vec_t gnt_i;
  logic [1:0] load_probe_i, load_overlap_o;
  row_pair_t [1:0] load_rows_i;
  row_pair_t dma_rows_i;

  always #5 clk_i = ~clk_i;

  smg_store_queue u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enq_i         (enq_i),
      .enq_addr_i    (enq_addr_i),
      .enq_count_i   (enq_count_i),
      .enq_data_i    (enq_data_i),
      .count_o       (count_o),
      .empty_o       (empty_o),
      .req_o         (req_o),
      .gnt_i         (gnt_i),
      .urgent_o      (urgent_o),
      .load_probe_i  (load_probe_i),
      .load_rows_i   (load_rows_i),
      .load_overlap_o(load_overlap_o),
      .dma_probe_i   (dma_probe_i),
      .dma_rows_i    (dma_rows_i),
      .dma_overlap_o (dma_overlap_o)
  );

  // word addresses in a few rows of every bank, so that stores and probes meet
  function automatic word_t random_addr();
    return {
      14'd0,
      2'($urandom_range(3)),
      10'($urandom_range(3)),
      1'($urandom_range(1)),
      3'($urandom_range(7)),
      2'b00
    };
  endfunction

  function automatic logic [3:0] random_count();
    return 4'd1 << $urandom_range(3);
  endfunction

  function automatic vec_t random_data();
    vec_t data;
    for (int w = 0; w < VEC_WORDS; w++) data[w] = $urandom;
    return data;
  endfunction

  int pops, urgent_cycles, overlaps, stall;

  initial begin
    enq_i = '0;
    enq_addr_i = '0;
    enq_count_i = '0;
    enq_data_i = '0;
    gnt_i = '0;
    load_probe_i = '0;
    load_rows_i = '0;
    dma_probe_i = 1'b0;
    dma_rows_i = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int room;
      @(negedge clk_i);
      rst_ni = !(cycle % 6007 == 6006);
      if (rst_ni && urgent_o) urgent_cycles++;
      if (rst_ni && |load_overlap_o) overlaps++;

      // enqueue at commit, with room only
      room  = int'(SQ_DEPTH) - int'(count_o);
      enq_i = '0;
      for (int p = 0; p < 2; p++) begin
        if (room > 0 && $urandom_range(2) == 0) begin
          enq_i[p] = 1'b1;
          room--;
        end
        enq_addr_i[p]  = random_addr();
        enq_count_i[p] = random_count();
        enq_data_i[p]  = random_data();
      end

      // grants of requested halves, with long stalls now and then
      if (stall > 0) stall--;
      else if ($urandom_range(63) == 0) stall = $urandom_range(12);
      gnt_i = '0;
      if (stall == 0) begin
        for (int h = 0; h < HALF_BANKS; h++) gnt_i[h] = req_o.hb[h] && ($urandom_range(2) != 0);
      end
      if (gnt_i != '0) pops++;

      // load and DMA probes on the same rows
      for (int p = 0; p < 2; p++) begin
        word_t probe_addr;
        probe_addr      = random_addr();
        load_probe_i[p] = ($urandom_range(3) == 0);
        load_rows_i[p]  = rows_of(probe_addr[17:1], random_count());
      end
      begin
        word_t probe_addr;
        probe_addr  = random_addr();
        dma_probe_i = ($urandom_range(3) == 0);
        dma_rows_i  = rows_of(probe_addr[17:1], 4'd8);
      end
    end
    if (pops == 0 || urgent_cycles == 0 || overlaps == 0)
      $error(
          "stimulus too weak: %0d grants, %0d urgent cycles, %0d overlaps",
          pops,
          urgent_cycles,
          overlaps
      );
    $display("tb_store_queue: %0d cycles, %0d grant cycles, %0d urgent, %0d load overlaps", CYCLES,
             pops, urgent_cycles, overlaps);
    $finish;
  end

endmodule
