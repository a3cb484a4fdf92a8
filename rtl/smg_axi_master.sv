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

  // core side
  logic grant_en_q;
  logic data_busy_q, refill_busy_q;
  logic unc_valid_q, unc_err_q;
  logic beat_valid_q, beat_last_q, beat_err_q;
  logic [AXI_DW-1:0] rsp_data_q;

  // port layer
  logic ar_valid_q, aw_valid_q, w_valid_q;
  axi_ax_t ar_q, aw_q;
  axi_w_t w_q;
  logic data_slot_q, refill_slot_q;
  axi_ax_t data_slot_ax_q, refill_slot_ax_q;
  logic ready_q;
  logic open_data_q, open_write_q, open_refill_q, refill_second_q;
  logic in_unc_q, in_unc_err_q, in_beat_q, in_beat_last_q, in_beat_err_q;
  logic [AXI_DW-1:0] in_data_q;

  logic unc_read_go, unc_write_go, refill_go;
  axi_ax_t data_ax, refill_ax, data_next, refill_next;
  logic data_pending, refill_pending, ar_free, ar_take_data, ar_take_refill;
  logic ar_done, aw_done, w_done;
  logic r_take, b_take, r_data, r_refill, b_data;

  // The grants read only the requests and core-reset flags, so they never wait for the port
  // layer and never see it change between edges.
  assign unc_read_go = unc_req_i.valid && !unc_req_i.write && !data_busy_q && grant_en_q;
  assign unc_write_go = unc_req_i.valid && unc_req_i.write && !data_busy_q && grant_en_q;
  assign refill_go = refill_req_i.valid && !refill_busy_q && grant_en_q;

  assign unc_gnt_o = unc_read_go || unc_write_go;
  assign refill_gnt_o = refill_go;

  // The port layer leaves reset one edge after the core, so a request granted in the core's
  // first cycle would be lost. The grants open one edge after the core's release.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_en_q <= 1'b0;
    end else begin
      grant_en_q <= 1'b1;
    end
  end

  // Busy until the response leaves the port layer's capture, so that the next grant can come in
  // the cycle in which the response reaches the core. The flags feed only the grants, which go to
  // core registers, so they may take the capture.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_busy_q   <= 1'b0;
      refill_busy_q <= 1'b0;
    end else begin
      if (unc_gnt_o) begin
        data_busy_q <= 1'b1;
      end else if (in_unc_q) begin
        data_busy_q <= 1'b0;
      end
      if (refill_go) begin
        refill_busy_q <= 1'b1;
      end else if (in_beat_q && in_beat_last_q) begin
        refill_busy_q <= 1'b0;
      end
    end
  end

  // payloads at the grant
  always_comb begin
    data_ax         = '0;
    data_ax.id      = AXI_ID_DATA;
    data_ax.addr    = unc_req_i.addr;
    data_ax.size    = size_of(unc_req_i.addr[OFFSET_W-1:0], unc_req_i.count);
    data_ax.burst   = AXI_BURST_INCR;
    data_ax.prot    = PROT_DATA;

    refill_ax       = '0;
    refill_ax.id    = AXI_ID_REFILL;
    refill_ax.addr  = {refill_req_i.addr[AXI_AW-1:OFFSET_W], OFFSET_W'(0)};
    refill_ax.len   = 8'd1;
    refill_ax.size  = SIZE_BEAT;
    refill_ax.burst = AXI_BURST_WRAP;
    refill_ax.prot  = PROT_INSTR;
  end

  // A read waits in the slot of its ID while the AR register is taken, so that the grants need
  // not look at the channel. The data read goes first.
  assign ar_done = ar_valid_q && axi_rsp_i.ar_ready;
  assign aw_done = aw_valid_q && axi_rsp_i.aw_ready;
  assign w_done = w_valid_q && axi_rsp_i.w_ready;

  assign data_pending = data_slot_q || unc_read_go;
  assign refill_pending = refill_slot_q || refill_go;
  assign data_next = data_slot_q ? data_slot_ax_q : data_ax;
  assign refill_next = refill_slot_q ? refill_slot_ax_q : refill_ax;
  assign ar_free = !ar_valid_q || ar_done;
  assign ar_take_data = ar_free && data_pending;
  assign ar_take_refill = ar_free && !data_pending && refill_pending;

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      data_slot_q      <= 1'b0;
      refill_slot_q    <= 1'b0;
      data_slot_ax_q   <= '0;
      refill_slot_ax_q <= '0;
    end else begin
      data_slot_q   <= data_pending && !ar_take_data;
      refill_slot_q <= refill_pending && !ar_take_refill;
      if (unc_read_go) data_slot_ax_q <= data_ax;
      if (refill_go) refill_slot_ax_q <= refill_ax;
    end
  end

  // Each payload register is cleared as its beat is accepted, so the port shows zero while its
  // valid is low without a gate between the register and the port.
  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
    end else begin
      if (ar_take_data) begin
        ar_valid_q <= 1'b1;
        ar_q       <= data_next;
      end else if (ar_take_refill) begin
        ar_valid_q <= 1'b1;
        ar_q       <= refill_next;
      end else if (ar_done) begin
        ar_valid_q <= 1'b0;
        ar_q       <= '0;
      end
    end
  end

  // write address and data
  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      aw_q       <= '0;
      w_q        <= '0;
    end else begin
      if (unc_write_go) begin
        aw_valid_q <= 1'b1;
        w_valid_q  <= 1'b1;
        aw_q       <= data_ax;
        w_q.data   <= unc_req_i.wdata;
        w_q.strb   <= unc_req_i.strb;
        w_q.last   <= 1'b1;
      end else begin
        if (aw_done) begin
          aw_valid_q <= 1'b0;
          aw_q       <= '0;
        end
        if (w_done) begin
          w_valid_q <= 1'b0;
          w_q       <= '0;
        end
      end
    end
  end

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.ar       = ar_q;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.aw       = aw_q;
    axi_req_o.w_valid  = w_valid_q;
    axi_req_o.w        = w_q;
    axi_req_o.b_ready  = ready_q;
    axi_req_o.r_ready  = ready_q;
  end

  // responses
  // The port layer keeps its own record of what is outstanding and drops a response whose ID
  // has nothing outstanding, so nothing from before a reset reaches the core even from a peer
  // that was not reset.
  assign r_take   = axi_rsp_i.r_valid && ready_q;
  assign b_take   = axi_rsp_i.b_valid && ready_q;
  assign r_refill = r_take && axi_rsp_i.r.id == AXI_ID_REFILL && open_refill_q;
  assign r_data   = r_take && axi_rsp_i.r.id == AXI_ID_DATA && open_data_q && !open_write_q;
  assign b_data   = b_take && axi_rsp_i.b.id == AXI_ID_DATA && open_data_q && open_write_q;

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      ready_q         <= 1'b0;
      open_data_q     <= 1'b0;
      open_write_q    <= 1'b0;
      open_refill_q   <= 1'b0;
      refill_second_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (unc_gnt_o) begin
        open_data_q  <= 1'b1;
        open_write_q <= unc_req_i.write;
      end else if (r_data || b_data) begin
        open_data_q <= 1'b0;
      end
      if (refill_go) begin
        open_refill_q   <= 1'b1;
        refill_second_q <= 1'b0;
      end else if (r_refill) begin
        open_refill_q   <= !refill_second_q;
        refill_second_q <= 1'b1;
      end
    end
  end

  // response capture
  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      in_unc_q       <= 1'b0;
      in_unc_err_q   <= 1'b0;
      in_beat_q      <= 1'b0;
      in_beat_last_q <= 1'b0;
      in_beat_err_q  <= 1'b0;
      in_data_q      <= '0;
    end else begin
      in_unc_q       <= r_data || b_data;
      in_beat_q      <= r_refill;
      in_beat_last_q <= refill_second_q;
      // a refill beat and a write response can arrive together
      if (r_data) in_unc_err_q <= axi_rsp_i.r.resp != AXI_RESP_OKAY;
      if (b_data) in_unc_err_q <= axi_rsp_i.b.resp != AXI_RESP_OKAY;
      if (r_refill) in_beat_err_q <= axi_rsp_i.r.resp != AXI_RESP_OKAY;
      if (r_take) in_data_q <= axi_rsp_i.r.data;
    end
  end

  // One core-reset stage stands between the capture and the core. The port layer clears between
  // clock edges, so this stage can take a changing value at the assertion, and the core reset
  // clears it at the next edge, together with any register behind the outputs that took it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unc_valid_q  <= 1'b0;
      unc_err_q    <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_last_q  <= 1'b0;
      beat_err_q   <= 1'b0;
      rsp_data_q   <= '0;
    end else begin
      unc_valid_q  <= in_unc_q;
      unc_err_q    <= in_unc_err_q;
      beat_valid_q <= in_beat_q;
      beat_last_q  <= in_beat_last_q;
      beat_err_q   <= in_beat_err_q;
      rsp_data_q   <= in_data_q;
    end
  end

  always_comb begin
    unc_rsp_o.valid     = unc_valid_q;
    unc_rsp_o.err       = unc_err_q;
    unc_rsp_o.rdata     = rsp_data_q;
    refill_beat_o.valid = beat_valid_q;
    refill_beat_o.last  = beat_last_q;
    refill_beat_o.err   = beat_err_q;
    refill_beat_o.data  = rsp_data_q;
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

  // no grant while the port layer is held in reset, outside the two edges before the core's
  `SMG_ASSERT(GrantPortOut_A, unc_gnt_o || refill_gnt_o |-> port_rst_ni)

  // valid held and payload stable until ready
  `SMG_ASSERT(ArHeld_A, axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable
                        (axi_req_o.ar), clk_i, port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(AwHeld_A, axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable
                        (axi_req_o.aw), clk_i, port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(WHeld_A, axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable
                       (axi_req_o.w), clk_i, port_rst_ni && smg_pkg::core_rst_raw_n)

  // a request is loaded only where its ID has nothing, and a payload is zero while its valid is
  // low
  `SMG_ASSERT(DataSlotIdle_A,
              unc_read_go |-> !data_slot_q && !(ar_valid_q && ar_q.id == AXI_ID_DATA), clk_i,
              rst_ni && port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(RefillSlotIdle_A,
              refill_go |-> !refill_slot_q && !(ar_valid_q && ar_q.id == AXI_ID_REFILL), clk_i,
              rst_ni && port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(WriteLoadIdle_A, unc_write_go |-> !aw_valid_q && !w_valid_q, clk_i,
              rst_ni && port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(
      SlotsApart_A,
      !(data_slot_q && ar_valid_q && ar_q.id == AXI_ID_DATA) && !(refill_slot_q && ar_valid_q && ar_q.id == AXI_ID_REFILL),
      clk_i, port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(ArZeroIdle_A, !ar_valid_q |-> ar_q == '0, clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(AwZeroIdle_A, !aw_valid_q |-> aw_q == '0, clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(WZeroIdle_A, !w_valid_q |-> w_q == '0, clk_i, port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT_KNOWN(ValidKnown_A, {axi_req_o.ar_valid, axi_req_o.aw_valid, axi_req_o.w_valid},
                    clk_i, port_rst_ni && smg_pkg::core_rst_raw_n)

  // one outstanding per ID, and responses only to what is outstanding
  `SMG_ASSERT(OneData_A, unc_gnt_o |-> !data_busy_q)
  `SMG_ASSERT(OneRefill_A, refill_gnt_o |-> !refill_busy_q)
  `SMG_ASSERT(OpenDataBusy_A, open_data_q |-> data_busy_q, clk_i,
              rst_ni && port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(OpenRefillBusy_A, open_refill_q |-> refill_busy_q, clk_i,
              rst_ni && port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(AnswerBusy_A, unc_rsp_o.valid |-> $past(data_busy_q))
  `SMG_ASSERT(BeatBusy_A, refill_beat_o.valid |-> $past(refill_busy_q))
  `SMG_ASSERT(RespExpected_A, r_take |-> r_refill || r_data, clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(BRespExpected_A, b_take |-> b_data, clk_i, port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(BAfterWrite_A, b_data |-> !aw_valid_q && !w_valid_q, clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(
      RAfterAddr_A,
      r_data || r_refill |-> !(ar_valid_q && ar_q.id == axi_rsp_i.r.id) && !(r_data && data_slot_q) && !(r_refill && refill_slot_q),
      clk_i, port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(RefillTwoBeats_A, r_refill |-> axi_rsp_i.r.last == refill_second_q, clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)
  `SMG_ASSERT(DataSingleBeat_A, r_data |-> axi_rsp_i.r.last, clk_i,
              port_rst_ni && smg_pkg::core_rst_raw_n)

endmodule
