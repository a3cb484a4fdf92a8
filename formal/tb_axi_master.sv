module tb_axi_master;
  import smg_pkg::*;

  localparam int unsigned CYCLES = 100000;

  logic clk_i = 1'b0;
  logic rst_raw_n = 1'b0;
  logic rst_meta_q = 1'b0, rst_ni = 1'b0, port_rst_ni = 1'b0;
  unc_req_t unc_req_i;
  logic unc_gnt_o, refill_gnt_o;
  unc_rsp_t unc_rsp_o;
  refill_req_t refill_req_i;
  refill_beat_t refill_beat_o;
  axi_req_t axi_req_o;
  axi_rsp_t axi_rsp_i;

  always #5 clk_i = ~clk_i;

  // the core reset through a two-flop synchronizer, and the port reset one edge behind it, falling
  // with the raw reset
  always @(posedge clk_i) begin
    rst_meta_q <= rst_raw_n;
    rst_ni     <= rst_meta_q;
  end

  always @(posedge clk_i or negedge rst_raw_n) begin
    if (!rst_raw_n) port_rst_ni <= 1'b0;
    else port_rst_ni <= rst_ni;
  end

  always_comb smg_pkg::core_rst_raw_n = rst_raw_n;

  smg_axi_master u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .port_rst_ni  (port_rst_ni),
      .unc_req_i    (unc_req_i),
      .unc_gnt_o    (unc_gnt_o),
      .unc_rsp_o    (unc_rsp_o),
      .refill_req_i (refill_req_i),
      .refill_gnt_o (refill_gnt_o),
      .refill_beat_o(refill_beat_o),
      .axi_req_o    (axi_req_o),
      .axi_rsp_i    (axi_rsp_i)
  );

  function automatic unc_req_t random_unc();
    unc_req_t req;
    logic [3:0] count;
    logic [2:0] first;
    count = 4'd1 << $urandom_range(3);
    first = 3'($urandom_range(8 - int'(count)));
    req.valid = 1'b1;
    req.write = $urandom_range(1);
    req.addr = {$urandom_range(32'hFFFF), 8'($urandom_range(7)), first, 2'b00};
    req.count = count;
    req.strb = '0;
    for (int b = 0; b < 4 * int'(count); b++) req.strb[4*first+b] = $urandom_range(1);
    for (int w = 0; w < 8; w++) req.wdata[32*w+:32] = $urandom;
    return req;
  endfunction

  // the slave: random ready, answers only what it accepted, two beats for a refill; reset with
  // the port
  int reads, writes, refills;

  always @(posedge clk_i or negedge rst_raw_n) begin
    static axi_rsp_t rsp = '0;
    static logic refill_open = 1'b0, refill_second = 1'b0;
    static logic data_read = 1'b0, data_write = 1'b0, data_w_done = 1'b0;
    if (!rst_raw_n) begin
      rsp = '0;
      refill_open = 1'b0;
      refill_second = 1'b0;
      data_read = 1'b0;
      data_write = 1'b0;
      data_w_done = 1'b0;
    end else begin
      // handshakes at this edge
      if (axi_req_o.ar_valid && rsp.ar_ready) begin
        if (axi_req_o.ar.id == AXI_ID_REFILL) refill_open = 1'b1;
        else data_read = 1'b1;
      end
      if (axi_req_o.aw_valid && rsp.aw_ready) data_write = 1'b1;
      if (axi_req_o.w_valid && rsp.w_ready) data_w_done = 1'b1;
      if (rsp.r_valid && axi_req_o.r_ready) begin
        rsp.r_valid = 1'b0;
        if (rsp.r.id == AXI_ID_REFILL) begin
          if (refill_second) begin
            refill_open = 1'b0;
            refills++;
          end
          refill_second = !refill_second;
        end else begin
          data_read = 1'b0;
          reads++;
        end
      end
      if (rsp.b_valid && axi_req_o.b_ready) begin
        rsp.b_valid = 1'b0;
        data_write  = 1'b0;
        data_w_done = 1'b0;
        writes++;
      end

      // next responses
      if (!rsp.r_valid && $urandom_range(1) == 0) begin
        if (refill_open) begin
          rsp.r_valid = 1'b1;
          rsp.r.id    = AXI_ID_REFILL;
          rsp.r.last  = refill_second;
        end else if (data_read) begin
          rsp.r_valid = 1'b1;
          rsp.r.id    = AXI_ID_DATA;
          rsp.r.last  = 1'b1;
        end
        rsp.r.resp = ($urandom_range(7) == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        for (int w = 0; w < 8; w++) rsp.r.data[32*w+:32] = $urandom;
      end
      if (!rsp.b_valid && data_write && data_w_done && $urandom_range(1) == 0) begin
        rsp.b_valid = 1'b1;
        rsp.b.id    = AXI_ID_DATA;
        rsp.b.resp  = ($urandom_range(7) == 0) ? AXI_RESP_DECERR : AXI_RESP_OKAY;
      end
      rsp.ar_ready = $urandom_range(2) != 0;
      rsp.aw_ready = $urandom_range(2) != 0;
      rsp.w_ready  = $urandom_range(2) != 0;
    end
    axi_rsp_i <= rsp;
  end

  initial begin
    int hold;
    hold = 0;
    unc_req_i = '0;
    refill_req_i = '0;
    repeat (3) @(negedge clk_i);
    rst_raw_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic unc_taken, refill_taken;
      @(posedge clk_i);
      unc_taken = unc_gnt_o;
      refill_taken = refill_gnt_o;
      @(negedge clk_i);
      // rst_ni is held low over three to five edges
      if (hold > 0) begin
        hold--;
        if (hold == 0) rst_raw_n = 1'b1;
      end else if (cycle % 5003 == 5002) begin
        rst_raw_n = 1'b0;
        hold = $urandom_range(3, 5);
      end
      if (!unc_req_i.valid || unc_taken || !rst_ni) begin
        unc_req_i = '0;
        if ($urandom_range(3) == 0) unc_req_i = random_unc();
      end
      if (!refill_req_i.valid || refill_taken || !rst_ni) begin
        refill_req_i.valid = ($urandom_range(3) == 0);
        refill_req_i.addr  = $urandom;
      end
    end
    if (reads == 0 || writes == 0 || refills == 0)
      $error("stimulus too weak: %0d reads, %0d writes, %0d refills", reads, writes, refills);
    $display("tb_axi_master: %0d cycles, %0d reads, %0d writes, %0d refills", CYCLES, reads,
             writes, refills);
    $finish;
  end

endmodule
