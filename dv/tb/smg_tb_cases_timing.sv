module smg_tb_cases_timing
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input logic     clk_i,
    input logic     idle_i,
    input axi_req_t dma_req_i,
    input axi_rsp_t dma_rsp_i
);

  // words and sources shared with the C cases
  localparam word_t StallDmaLo = 32'h0003_8000;
  localparam word_t StallDmaHi = 32'h0004_0000;
  localparam word_t OrderWord = 32'h0003_1000;
  localparam word_t OrderLog = 32'h0000_4000;
  localparam int OrderLogWords = 256;
  localparam int OrderLoadsPerStore = 4;
  localparam int OrderDoorbells = 8;
  localparam word_t OrderStored = 32'h5E00_0000;
  localparam word_t OrderDmaBase = 32'hDA00_0000;
  localparam int OrderIrq = 20;

  // odd values the core may store back in the order case, for the DMA reads' check
  localparam int OrderOddValues = 16384;

  // ID of the DMA master's directed reads
  localparam int DirectedReadId = 11;

  // result triples, read once the program has stored its pass word and before tb_top halts it
  task automatic results_at_end();
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (smg_dpi_done() == 1) tb_top.check_results();
  endtask

  // DMA writes into the upper rows of the half-bank that the core loads from, between marks 1 and 2
  task automatic stall_dma_stream();
    longint beats;
    longint start;
    wait (mark == 1);
    tb_top.u_dma.stream_lo = StallDmaLo;
    tb_top.u_dma.stream_hi = StallDmaHi;
    tb_top.u_dma.stream_next = StallDmaLo;
    tb_top.u_dma.stream_read = 1'b0;
    beats = tb_top.u_dma.w_beats;
    start = cycle;
    tb_top.u_dma.mode = DMA_STREAM;
    wait (mark == 2 || stop_request);
    tb_top.u_dma.drain();
    $display("%s: DMA wrote %0d beats into bank 3 in the %0d cycles of the contended loads",
             test_name, tb_top.u_dma.w_beats - beats, cycle - start);
  endtask

  // word of the last directed DMA read
  word_t  directed_word;
  longint directed_reads = 0;

  always @(posedge clk_i) begin
    if (dma_rsp_i.r_valid && dma_req_i.r_ready && dma_rsp_i.r.id == 4'(DirectedReadId)) begin
      directed_word = dma_rsp_i.r.data[8*OrderWord[4:0]+:32];
      directed_reads++;
    end
  end

  // a doorbell store, then a DMA read of the word that the line before it stored
  task automatic order_doorbells();
    for (int j = 1; j <= OrderDoorbells && !stop_request; j++) begin
      longint reads;
      wait (tb_top.u_axi_mem.writes_done >= j || stop_request);
      for (int b = 0; b < 4; b++) tb_top.u_dma.unknown[OrderWord+b] = 1'b1;
      reads = directed_reads;
      tb_top.u_dma.queue_directed(1'b0, {OrderWord[31:5], 5'd0});
      wait (directed_reads > reads || stop_request);
      check(directed_word == OrderStored + word_t'(j), $sformatf(
            "DMA read after doorbell %0d returned %08h, the store before it wrote %08h",
            j,
            directed_word,
            OrderStored + word_t'(j)
            ));
      wait (idle_i || stop_request);
      tb_top.u_irq.pulse(OrderIrq, 3);
    end
    $display("%s: %0d DMA reads after a doorbell, each checked against the store before it",
             test_name, directed_reads);
  endtask

  // Each load returns the latest write granted before it. After a load, only DMA writes numbered
  // higher than any it could have seen are granted, and after every fourth load also the core's
  // store of its value with bit 0 set, which lands before the next load. So no load returns less
  // than the load before it, or than the core's store in between.
  task automatic order_log_check(word_t start_value, int unsigned dma_values);
    word_t floor;
    word_t value;
    int backwards;
    int foreign;
    int from_dma;
    int own;
    int distinct;
    word_t last_dma;
    floor = start_value;
    backwards = 0;
    foreign = 0;
    from_dma = 0;
    own = 0;
    distinct = 0;
    last_dma = '0;
    for (int i = 0; i < OrderLogWords; i++) begin
      bit known;
      value = tb_top.dmem_peek(OrderLog + 4 * i);
      known = value == start_value || value == (start_value | 1) ||
          (value >= OrderDmaBase && value < OrderDmaBase + 2 * dma_values);
      if (!known) begin
        if (foreign < 4) $display("  load %0d returned %08h, which nothing wrote", i, value);
        foreign++;
      end
      if (value < floor) begin
        if (backwards < 4)
          $display("  load %0d returned %08h after the core stored %08h", i, value, floor);
        backwards++;
      end
      if (value >= OrderDmaBase && !value[0]) begin
        from_dma++;
        if (value != last_dma) distinct++;
        last_dma = value;
      end
      if (value[0]) own++;
      floor = i % OrderLoadsPerStore == OrderLoadsPerStore - 1 ? value | 1 : value;
    end
    $display(
        "%s: %0d loads: %0d returned a DMA write (%0d values), %0d the core's own store; %0d went backwards, %0d unknown",
        test_name, OrderLogWords, from_dma, distinct, own, backwards, foreign);
    check(foreign == 0, $sformatf("%0d loads returned a value nothing wrote", foreign));
    check(backwards == 0, $sformatf("%0d loads went back in the sequence", backwards));
    check(distinct >= 8 && own >= 1, $sformatf(
          "DMA writes and the core's stores both reached the loads (%0d DMA values, %0d own)",
          distinct,
          own
          ));
  endtask

  task automatic run_dma_order();
    bit ok;
    word_t start_value;
    wait (lockstep_on);
    for (int j = 1; j <= OrderDoorbells; j++) tb_top.u_dma.allowed[OrderStored+j] = 1'b1;
    start_value = OrderStored + OrderDoorbells;
    tb_top.u_dma.allowed[start_value|1] = 1'b1;
    for (int k = 0; k < OrderOddValues; k++) tb_top.u_dma.allowed[OrderDmaBase+2*k+1] = 1'b1;
    order_doorbells();

    // the loads race DMA from here, and the model cannot know what they return
    wait (mark == 2 || stop_request);
    lockstep_on = 1'b0;
    tb_top.u_dma.word_addr = OrderWord;
    tb_top.u_dma.word_seq = 0;
    tb_top.u_dma.mode = DMA_WORD;
    wait (tb_top.u_axi_mem.writes_done > OrderDoorbells || stop_request);
    tb_top.u_dma.drain();
    check(tb_top.u_dma.word_seq < 2 * OrderOddValues, $sformatf(
          "%0d DMA word transactions, more than the odd values allowed", tb_top.u_dma.word_seq));
    $display("%s: %0d DMA word transactions against the load loop, %0d reads checked", test_name,
             tb_top.u_dma.word_seq, tb_top.u_dma.beats_checked);
    check(tb_top.u_dma.beats_checked > 0, "DMA read the word beside the load loop");

    // halted, the store queue has drained
    tb_top.u_apb.halt(ok);
    order_log_check(start_value, (tb_top.u_dma.word_seq + 1) / 2);
    check(records > 0, "the core committed lines");
    tb_top.finish();
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    case (name)
      "case_irq_latency_stores":
      fork
        tb_top.case_irq_latency();
        results_at_end();
      join
      "case_branch_delays", "case_btb_alias4", "case_btb_seq_target", "case_btb_alias5",
          "case_btb_taken_bubble", "case_btb_self_block":
      results_at_end();
      "case_stall_counters":
      fork
        stall_dma_stream();
        results_at_end();
      join
      "case_dma_order": run_dma_order();
      default: ;
    endcase
  end

endmodule

bind tb_top smg_tb_cases_timing u_cases_timing (
    .clk_i    (clk),
    .idle_i   (idle),
    .dma_req_i(axi_s_req),
    .dma_rsp_i(axi_s_rsp)
);
