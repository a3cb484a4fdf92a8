`include "smg_assert.svh"

module smg_axi_master
  import smg_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         port_rst_ni,
    input  unc_req_t     unc_req_i,
    output logic         unc_gnt_o,
    output unc_rsp_t     unc_rsp_o,
    input  refill_req_t  refill_req_i,
    output logic         refill_gnt_o,
    output refill_beat_t refill_beat_o,
    output axi_req_t     axi_req_o,
    input  axi_rsp_t     axi_rsp_i
);

  localparam int unsigned BEAT_BYTES = AXI_DW / 8;
  localparam int unsigned OFFSET_W = $clog2(BEAT_BYTES);
  localparam logic [2:0] SIZE_BEAT = 3'(OFFSET_W);
  localparam logic [2:0] PROT_DATA = 3'b000;
  localparam logic [2:0] PROT_INSTR = 3'b100;

  // The smallest aligned block that holds the access sets AxSIZE, because an AXI beat moves
  // only the bytes from its address to the end of its size-aligned container.
  function automatic logic [2:0] size_of(logic [OFFSET_W-1:0] first, logic [3:0] count);
    logic [OFFSET_W-1:0] last;
    logic [OFFSET_W-1:0] differ;
    logic [2:0] size;
    last   = first + OFFSET_W'({count, 2'b00} - 6'd1);
    differ = first ^ last;
    size   = 3'd2;
    for (int b = 2; b < OFFSET_W; b++) begin
      if (differ[b]) size = 3'(b + 1);
    end
    return size;
  endfunction

  logic ar_valid_q, aw_valid_q, w_valid_q;
  axi_ax_t ar_q, aw_q;
  axi_w_t w_q;
  logic   ready_q;

  logic data_busy_q, data_write_q;
  logic refill_busy_q, refill_beat_seen_q;

  logic unc_read_go, unc_write_go, refill_go;
  logic ar_done, aw_done, w_done;
  logic r_take, b_take, r_data, r_refill, b_data;

  logic rsp_valid_q, rsp_err_q, beat_valid_q, beat_last_q, beat_err_q;
  logic [AXI_DW-1:0] rdata_q;

  // accept from the core
  assign unc_read_go = unc_req_i.valid && !unc_req_i.write && !data_busy_q && !ar_valid_q;
  assign unc_write_go = unc_req_i.valid && unc_req_i.write && !data_busy_q;
  assign refill_go = refill_req_i.valid && !refill_busy_q && !ar_valid_q && !unc_read_go;

  assign unc_gnt_o = unc_read_go || unc_write_go;
  assign refill_gnt_o = refill_go;

  // address and write channels
  assign ar_done = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign aw_done = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_done = axi_req_o.w_valid && axi_rsp_i.w_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      ready_q    <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (unc_read_go || refill_go) begin
        ar_valid_q <= 1'b1;
      end else if (ar_done) begin
        ar_valid_q <= 1'b0;
      end
      if (unc_write_go) begin
        aw_valid_q <= 1'b1;
        w_valid_q  <= 1'b1;
      end else begin
        if (aw_done) aw_valid_q <= 1'b0;
        if (w_done) w_valid_q <= 1'b0;
      end
    end
  end

  // Each payload register is cleared as its beat is accepted, so the port shows zero while its
  // valid is low without a gate between the register and the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_q <= '0;
      aw_q <= '0;
      w_q  <= '0;
    end else begin
      if (unc_read_go) begin
        ar_q.id    <= AXI_ID_DATA;
        ar_q.addr  <= unc_req_i.addr;
        ar_q.len   <= 8'd0;
        ar_q.size  <= size_of(unc_req_i.addr[OFFSET_W-1:0], unc_req_i.count);
        ar_q.burst <= AXI_BURST_INCR;
        ar_q.prot  <= PROT_DATA;
      end else if (refill_go) begin
        ar_q.id    <= AXI_ID_REFILL;
        ar_q.addr  <= {refill_req_i.addr[AXI_AW-1:OFFSET_W], OFFSET_W'(0)};
        ar_q.len   <= 8'd1;
        ar_q.size  <= SIZE_BEAT;
        ar_q.burst <= AXI_BURST_WRAP;
        ar_q.prot  <= PROT_INSTR;
      end else if (ar_done) begin
        ar_q <= '0;
      end

      if (unc_write_go) begin
        aw_q.id    <= AXI_ID_DATA;
        aw_q.addr  <= unc_req_i.addr;
        aw_q.len   <= 8'd0;
        aw_q.size  <= size_of(unc_req_i.addr[OFFSET_W-1:0], unc_req_i.count);
        aw_q.burst <= AXI_BURST_INCR;
        aw_q.prot  <= PROT_DATA;
        w_q.data   <= unc_req_i.wdata;
        w_q.strb   <= unc_req_i.strb;
        w_q.last   <= 1'b1;
      end else begin
        if (aw_done) aw_q <= '0;
        if (w_done) w_q <= '0;
      end
    end
  end

  // The handshakes are gated with the raw reset, so the port refuses transfers from its
  // assertion, two edges before the registers behind it clear. The registers see the same gated
  // handshakes as the peer.
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar_valid = port_rst_ni && ar_valid_q;
    axi_req_o.ar       = ar_q;
    axi_req_o.aw_valid = port_rst_ni && aw_valid_q;
    axi_req_o.aw       = aw_q;
    axi_req_o.w_valid  = port_rst_ni && w_valid_q;
    axi_req_o.w        = w_q;
    axi_req_o.b_ready  = port_rst_ni && ready_q;
    axi_req_o.r_ready  = port_rst_ni && ready_q;
  end

  // responses
  // A response whose ID has nothing outstanding is dropped, so nothing from before a reset
  // reaches the core even from a peer that was not reset.
  assign r_take   = axi_rsp_i.r_valid && axi_req_o.r_ready;
  assign b_take   = axi_rsp_i.b_valid && axi_req_o.b_ready;
  assign r_refill = r_take && axi_rsp_i.r.id == AXI_ID_REFILL && refill_busy_q;
  assign r_data   = r_take && axi_rsp_i.r.id == AXI_ID_DATA && data_busy_q && !data_write_q;
  assign b_data   = b_take && axi_rsp_i.b.id == AXI_ID_DATA && data_busy_q && data_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_busy_q        <= 1'b0;
      data_write_q       <= 1'b0;
      refill_busy_q      <= 1'b0;
      refill_beat_seen_q <= 1'b0;
      rsp_valid_q        <= 1'b0;
      rsp_err_q          <= 1'b0;
      beat_valid_q       <= 1'b0;
      beat_last_q        <= 1'b0;
      beat_err_q         <= 1'b0;
    end else begin
      if (unc_gnt_o) begin
        data_busy_q  <= 1'b1;
        data_write_q <= unc_req_i.write;
      end else if (r_data || b_data) begin
        data_busy_q <= 1'b0;
      end

      if (refill_go) begin
        refill_busy_q      <= 1'b1;
        refill_beat_seen_q <= 1'b0;
      end else if (r_refill) begin
        refill_busy_q      <= !refill_beat_seen_q;
        refill_beat_seen_q <= 1'b1;
      end

      rsp_valid_q  <= r_data || b_data;
      beat_valid_q <= r_refill;
      beat_last_q  <= refill_beat_seen_q;
      // a refill beat and a write response can arrive together
      if (r_data) rsp_err_q <= axi_rsp_i.r.resp != AXI_RESP_OKAY;
      if (b_data) rsp_err_q <= axi_rsp_i.b.resp != AXI_RESP_OKAY;
      if (r_refill) beat_err_q <= axi_rsp_i.r.resp != AXI_RESP_OKAY;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) rdata_q <= axi_rsp_i.r.data;
  end

  always_comb begin
    unc_rsp_o.valid = rsp_valid_q;
    unc_rsp_o.err = rsp_err_q;
    unc_rsp_o.rdata = rdata_q;
    refill_beat_o.valid = beat_valid_q;
    refill_beat_o.last = beat_last_q;
    refill_beat_o.err = beat_err_q;
    refill_beat_o.data = rdata_q;
  end

  // requester side
  `SMG_ASSERT(UncCount_A, unc_req_i.valid |-> unc_req_i.count inside {4'd1, 4'd2, 4'd4, 4'd8})
  // a DAB load starts at any halfword
  `SMG_ASSERT(UncAligned_A, unc_req_i.valid |-> unc_req_i.addr[0] == 1'b0)
  `SMG_ASSERT(
      UncInOneBeat_A,
      unc_req_i.valid |-> 6'(unc_req_i.addr[OFFSET_W-1:0]) + {unc_req_i.count, 2'b00} <= 6'(BEAT_BYTES))
  `SMG_ASSERT(
      UncStrobesInside_A,
      unc_req_i.valid && unc_req_i.write |-> (unc_req_i.strb & ~(((BEAT_BYTES)'(1) << {unc_req_i.count, 2'b00}) - 1'b1) << unc_req_i.addr[OFFSET_W-1:0]) == '0)
  `SMG_ASSERT(UncHeld_A, unc_req_i.valid && !unc_gnt_o |=> unc_req_i.valid && $stable(unc_req_i))

  // valid held and payload stable until ready, while the port is out of reset
  `SMG_ASSERT(ArHeld_A, axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable
                        (axi_req_o.ar), clk_i, rst_ni && port_rst_ni)
  `SMG_ASSERT(AwHeld_A, axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable
                        (axi_req_o.aw), clk_i, rst_ni && port_rst_ni)
  `SMG_ASSERT(WHeld_A, axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable
                       (axi_req_o.w), clk_i, rst_ni && port_rst_ni)
  // a payload is loaded only into an idle channel and is zero while its valid is low
  `SMG_ASSERT(ArLoadIdle_A, unc_read_go || refill_go |-> !ar_valid_q)
  `SMG_ASSERT(WriteLoadIdle_A, unc_write_go |-> !aw_valid_q && !w_valid_q)
  `SMG_ASSERT(ArZeroIdle_A, !ar_valid_q |-> ar_q == '0)
  `SMG_ASSERT(AwZeroIdle_A, !aw_valid_q |-> aw_q == '0)
  `SMG_ASSERT(WZeroIdle_A, !w_valid_q |-> w_q == '0)
  `SMG_ASSERT_KNOWN(ValidKnown_A, {axi_req_o.ar_valid, axi_req_o.aw_valid, axi_req_o.w_valid})

  // one outstanding per ID, and responses only to what is outstanding
  `SMG_ASSERT(OneData_A, unc_gnt_o |-> !data_busy_q)
  `SMG_ASSERT(OneRefill_A, refill_gnt_o |-> !refill_busy_q)
  `SMG_ASSERT(RespExpected_A, r_take |-> r_refill || r_data)
  `SMG_ASSERT(BRespExpected_A, b_take |-> b_data)
  `SMG_ASSERT(BAfterWrite_A, b_data |-> !aw_valid_q && !w_valid_q)
  `SMG_ASSERT(RAfterAddr_A, r_data || r_refill |-> !ar_valid_q || ar_q.id != axi_rsp_i.r.id)
  `SMG_ASSERT(RefillTwoBeats_A, r_refill |-> axi_rsp_i.r.last == refill_beat_seen_q)
  `SMG_ASSERT(DataSingleBeat_A, r_data |-> axi_rsp_i.r.last)

endmodule
