module tb_dma_slave;
  import smg_pkg::*;
  import smg_mem_pkg::*;

  localparam int unsigned CYCLES = 100000;

  logic clk_i = 1'b0;
  logic rst_raw_n = 1'b0;
  logic rst_ni, port_rst_ni, core_rst_n, port_rst_n;
  axi_req_t axi_req_i;
  axi_rsp_t axi_rsp_o;
  dma_req_t dma_req_o;
  logic dma_gnt_i, tcm_gnt_i;
  dma_rsp_t dma_rsp_i;
  logic dma_wr_err_i;
  tcm_req_t tcm_req_o;
  tcm_rsp_t tcm_rsp_i;

  always #5 clk_i = ~clk_i;

  // The core reset and the port reset are made from ARESETn as in the core. The synchronizer
  // starts unknown, and an unknown reset counts as asserted.
  smg_rst_sync u_rst (
      .clk_i      (clk_i),
      .rst_ni     (rst_raw_n),
      .rst_no     (core_rst_n),
      .port_rst_no(port_rst_n)
  );

  assign rst_ni = core_rst_n === 1'b1;
  assign port_rst_ni = port_rst_n === 1'b1;

  smg_dma_slave u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .port_rst_ni (port_rst_ni),
      .axi_req_i   (axi_req_i),
      .axi_rsp_o   (axi_rsp_o),
      .dma_req_o   (dma_req_o),
      .dma_gnt_i   (dma_gnt_i),
      .dma_rsp_i   (dma_rsp_i),
      .dma_wr_err_i(dma_wr_err_i),
      .tcm_req_o   (tcm_req_o),
      .tcm_gnt_i   (tcm_gnt_i),
      .tcm_rsp_i   (tcm_rsp_i)
  );

  // small legal bursts into data memory, the program TCM and unmapped space
  function automatic axi_ax_t random_burst();
    axi_ax_t ax;
    word_t   region;
    case ($urandom_range(
        3
    ))
      0, 1: region = 32'h0000_0000 + word_t'($urandom_range(3)) * 32'h1_0000;
      2: region = PTCM_BASE;
      default: region = ($urandom_range(1) == 0) ? 32'h0004_0000 : 32'h4000_0000;
    endcase
    ax      = '0;
    ax.id   = AXI_IDW'($urandom_range(15));
    ax.size = 3'($urandom_range(5));
    if ($urandom_range(3) == 0) begin
      ax.burst = AXI_BURST_WRAP;
      ax.len   = ($urandom_range(1) == 0) ? 8'd1 : 8'd3;
      ax.addr  = region + ((word_t'($urandom_range(255)) << ax.size) & 32'h0FFF);
    end else begin
      ax.burst = AXI_BURST_INCR;
      ax.len   = 8'($urandom_range(3));
      ax.addr  = region + word_t'($urandom_range(32'h0F00));
    end
    return ax;
  endfunction

  // W beats follow the accepted bursts in order
  int unsigned w_lens [$];
  int unsigned w_beat;
  int decerr, slverr_writes, slverr_reads, full_seen, tcm_writes, beats;
  logic dmem_read_q, active_q;
  logic aw_taken, ar_taken, w_taken;

  // memories: random grants, reads answered two cycles (data memory) or one cycle (TCM) later
  // with the row they came from, as the properties expect. The data memory also returns the
  // strobes and error flag of each read in its data and fails some partial-word merges.
  logic [12:0] dmem_row_q;
  bmask_t dmem_strb_q;
  logic [1:0] partial_q;

  function automatic logic partial_beat(bmask_t strb);
    logic partial;
    partial = 1'b0;
    for (int w = 0; w < ROW_WORDS; w++) begin
      if (strb[4*w+:4] != 4'h0 && strb[4*w+:4] != 4'hF) partial = 1'b1;
    end
    return partial;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      dmem_read_q <= 1'b0;
      dmem_row_q <= '0;
      dmem_strb_q <= '0;
      partial_q <= '0;
      dma_wr_err_i <= 1'b0;
      dma_rsp_i <= '0;
      tcm_rsp_i <= '0;
    end else begin
      active_q <= port_rst_ni;
      dmem_read_q <= dma_req_o.valid && !dma_req_o.write && dma_gnt_i;
      dmem_row_q <= {dma_req_o.hb, dma_req_o.row};
      dmem_strb_q <= dma_req_o.strb;
      partial_q <= {
        partial_q[0],
        dma_req_o.valid && dma_req_o.write && dma_gnt_i && partial_beat(dma_req_o.strb)
      };
      dma_wr_err_i <= partial_q[0] && ($urandom_range(3) == 0);
      dma_rsp_i.valid <= dmem_read_q;
      begin
        automatic logic err = dmem_read_q && ($urandom_range(7) == 0);
        dma_rsp_i.err <= err;
        for (int w = 0; w < ROW_WORDS; w++) begin
          dma_rsp_i.data[32*w+:32] <= {err, dmem_strb_q[4*w+:4], 14'd0, dmem_row_q};
        end
      end
      tcm_rsp_i.valid <= tcm_req_o.valid && !tcm_req_o.write && tcm_gnt_i;
      tcm_rsp_i.rdata <= {ROW_WORDS{{18'd0, 1'b1, 2'b00, tcm_req_o.addr[15:5]}}};
    end
  end

  initial begin
    axi_req_i = '0;
    dma_gnt_i = 1'b0;
    tcm_gnt_i = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_raw_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk_i);
      aw_taken = axi_req_i.aw_valid && axi_rsp_o.aw_ready;
      ar_taken = axi_req_i.ar_valid && axi_rsp_o.ar_ready;
      w_taken  = axi_req_i.w_valid && axi_rsp_o.w_ready;
      if (port_rst_ni && axi_rsp_o.b_valid && axi_req_i.b_ready) begin
        if (axi_rsp_o.b.resp == AXI_RESP_DECERR) decerr++;
        if (axi_rsp_o.b.resp == AXI_RESP_SLVERR) slverr_writes++;
      end
      if (port_rst_ni && axi_rsp_o.r_valid && axi_req_i.r_ready &&
          axi_rsp_o.r.resp == AXI_RESP_SLVERR)
        slverr_reads++;
      if (port_rst_ni && !axi_rsp_o.aw_ready && active_q) full_seen++;
      if (rst_ni && tcm_req_o.valid && tcm_req_o.write && tcm_gnt_i) tcm_writes++;
      if (port_rst_ni && axi_rsp_o.r_valid && axi_req_i.r_ready) beats++;
      if (aw_taken) w_lens.push_back(axi_req_i.aw.len + 1);
      if (w_taken) begin
        w_beat++;
        if (w_beat == w_lens[0]) begin
          void'(w_lens.pop_front());
          w_beat = 0;
        end
      end
      @(negedge clk_i);

      // The memories answer on through the edges before the core reset clears the slave, and the
      // master drops everything at ARESETn, held low over four edges.
      dma_gnt_i = dma_req_o.valid && ($urandom_range(2) != 0);
      tcm_gnt_i = tcm_req_o.valid && ($urandom_range(1) != 0);
      rst_raw_n = !(cycle % 6007 >= 6003);
      if (!rst_raw_n) begin
        axi_req_i = '0;
        w_lens.delete();
        w_beat = 0;
        continue;
      end

      // address channels, held until taken; bursts of writes now and then
      if (!axi_req_i.aw_valid || aw_taken) begin
        axi_req_i.aw_valid = ($urandom_range(2) == 0);
        axi_req_i.aw = random_burst();
      end
      if (!axi_req_i.ar_valid || ar_taken) begin
        axi_req_i.ar_valid = ($urandom_range(2) == 0);
        axi_req_i.ar = random_burst();
      end
      if (!axi_req_i.w_valid || w_taken) begin
        axi_req_i.w_valid = (w_lens.size() > 0) && ($urandom_range(3) != 0);
        axi_req_i.w.last  = (w_lens.size() > 0) && (w_beat + 1 == w_lens[0]);
        axi_req_i.w.strb  = {$urandom, $urandom} >> $urandom_range(31);
        for (int w = 0; w < 8; w++) axi_req_i.w.data[32*w+:32] = $urandom;
      end
      axi_req_i.b_ready = ($urandom_range(3) != 0);
      axi_req_i.r_ready = ($urandom_range(3) != 0) && (cycle % 500 > 50);
    end
    if (decerr == 0 || slverr_writes == 0 || slverr_reads == 0 || full_seen == 0 ||
        tcm_writes == 0 || beats == 0)
      $error(
          "stimulus too weak: %0d DECERR, %0d SLVERR writes, %0d SLVERR reads, %0d full cycles, %0d TCM writes, %0d R beats",
          decerr,
          slverr_writes,
          slverr_reads,
          full_seen,
          tcm_writes,
          beats
      );
    $display(
        "tb_dma_slave: %0d cycles, %0d R beats (%0d SLVERR), %0d DECERR and %0d SLVERR writes, %0d TCM writes",
        CYCLES, beats, slverr_reads, decerr, slverr_writes, tcm_writes);
    $finish;
  end

endmodule
