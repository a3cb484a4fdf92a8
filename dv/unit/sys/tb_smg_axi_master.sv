`timescale 1ns / 1ps

module tb_smg_axi_master;
  import smg_pkg::*;

  localparam logic [31:0] UNC_BASE = 32'h4000_0000;
  localparam logic [31:0] REFILL_BASE = 32'h2000_0000;
  localparam logic [3:0] SLVERR_REGION = 4'hE;
  localparam logic [3:0] DECERR_REGION = 4'hD;
  localparam int unsigned CYCLES = 60000;

  logic clk = 1'b0;
  logic rst_raw_n = 1'b0;
  logic rst_n;
  logic port_rst_n;
  unc_req_t unc_req;
  logic unc_gnt;
  unc_rsp_t unc_rsp;
  refill_req_t refill_req;
  logic refill_gnt;
  refill_beat_t refill_beat;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  int passed = 0;
  int failed = 0;
  int reads = 0, writes = 0, refills = 0, errors = 0, resets = 0, first_cycle = 0;

  always #1.39 clk = ~clk;

  // The core's registers clear on the synchronized reset and the slave on ARESETn. The port
  // reset falls with ARESETn and rises at the edge after the synchronized reset.
  smg_rst_sync u_rst (
      .clk_i (clk),
      .rst_ni(rst_raw_n),
      .rst_no(rst_n)
  );

  always_ff @(posedge clk or negedge rst_raw_n) begin
    if (!rst_raw_n) port_rst_n <= 1'b0;
    else port_rst_n <= rst_n;
  end

  always_comb smg_pkg::core_rst_raw_n = rst_raw_n;

  smg_axi_master u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .port_rst_ni  (port_rst_n),
      .unc_req_i    (unc_req),
      .unc_gnt_o    (unc_gnt),
      .unc_rsp_o    (unc_rsp),
      .refill_req_i (refill_req),
      .refill_gnt_o (refill_gnt),
      .refill_beat_o(refill_beat),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  function automatic logic [7:0] initial_byte(logic [31:0] addr);
    return 8'(addr * 32'h9E37_79B1 >> 11);
  endfunction

  function automatic axi_resp_e region_resp(logic [31:0] addr);
    if (addr[31:28] == SLVERR_REGION) return AXI_RESP_SLVERR;
    if (addr[31:28] == DECERR_REGION) return AXI_RESP_DECERR;
    return AXI_RESP_OKAY;
  endfunction

  // memory behind the slave, and the core's own view of what it wrote
  logic [7:0] slave_mem[logic [31:0]];
  logic [7:0] ref_mem  [logic [31:0]];

  function automatic logic [7:0] slave_byte(logic [31:0] addr);
    return slave_mem.exists(addr) ? slave_mem[addr] : initial_byte(addr);
  endfunction

  function automatic logic [7:0] ref_byte(logic [31:0] addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : initial_byte(addr);
  endfunction

  // AXI slave with random backpressure and response delays; reset with the master
  typedef struct {
    axi_ax_t ax;
    int beat;
    int delay;
  } read_t;

  typedef struct {
    logic [AXI_IDW-1:0] id;
    axi_resp_e resp;
    int delay;
  } write_rsp_t;

  read_t reads_q[$];
  axi_ax_t aw_pending[$];
  axi_w_t w_pending[$];
  write_rsp_t b_q[$];
  int outstanding[2];
  int ready_pct;

  function automatic logic [AXI_DW-1:0] read_beat(axi_ax_t ax, int beat, output axi_resp_e resp);
    logic [AXI_DW-1:0] data;
    logic [31:0] base = {ax.addr[31:5], 5'b0};
    logic [31:0] lo, hi;
    if (ax.burst == AXI_BURST_WRAP && beat == 1) base = base ^ 32'h20;
    // only the bytes from the address to the end of its size container are valid
    lo   = (beat == 0) ? ax.addr : base;
    hi   = ((lo >> ax.size) << ax.size) + (32'd1 << ax.size) - 1;
    resp = region_resp(ax.addr);
    for (int b = 0; b < 32; b++) begin
      data[8*b+:8] = (base + b >= lo && base + b <= hi) ? slave_byte(base + b) : 8'($urandom());
    end
    return data;
  endfunction

  task automatic slave_write(axi_ax_t aw, axi_w_t w);
    logic [31:0] base = {aw.addr[31:5], 5'b0};
    logic [31:0] hi = ((aw.addr >> aw.size) << aw.size) + (32'd1 << aw.size) - 1;
    axi_resp_e resp = region_resp(aw.addr);
    for (int b = 0; b < 32; b++) begin
      if (w.strb[b]) begin
        check(base + b >= aw.addr && base + b <= hi, $sformatf(
              "strobe %0d outside the beat of AW addr %h size %0d", b, aw.addr, aw.size));
        if (resp == AXI_RESP_OKAY) slave_mem[base+b] = w.data[8*b+:8];
      end
    end
    check(w.last, "single write beat carries WLAST");
    b_q.push_back('{id: aw.id, resp: resp, delay: $urandom_range(0, 6)});
  endtask

  always @(posedge clk or negedge rst_raw_n) begin
    if (!rst_raw_n) begin
      reads_q.delete();
      aw_pending.delete();
      w_pending.delete();
      b_q.delete();
      outstanding[0] = 0;
      outstanding[1] = 0;
    end else begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        automatic axi_ax_t ar = axi_req.ar;
        check(ar.id == AXI_ID_REFILL || ar.id == AXI_ID_DATA, "AR ID");
        check(outstanding[ar.id] == 0, $sformatf("second outstanding transaction on ID %0d", ar.id
              ));
        outstanding[ar.id]++;
        if (ar.id == AXI_ID_REFILL) begin
          check(ar.len == 1 && ar.size == 3'd5 && ar.burst == AXI_BURST_WRAP && ar.addr[4:0] == 0,
                "refill is one wrapping two-beat burst");
        end else begin
          check(ar.len == 0 && ar.burst == AXI_BURST_INCR && ar.size >= 2 && ar.size <= 5,
                "data read is one INCR beat");
        end
        reads_q.push_back('{ax: ar, beat: 0, delay: $urandom_range(0, 8)});
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        check(
            axi_req.aw.id == AXI_ID_DATA && axi_req.aw.len == 0 &&
              axi_req.aw.burst == AXI_BURST_INCR,
            "write is one INCR beat on ID 1");
        check(outstanding[AXI_ID_DATA] == 0, "second outstanding transaction on ID 1");
        outstanding[AXI_ID_DATA]++;
        aw_pending.push_back(axi_req.aw);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) w_pending.push_back(axi_req.w);
      while (aw_pending.size() > 0 && w_pending.size() > 0) begin
        slave_write(aw_pending.pop_front(), w_pending.pop_front());
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (axi_rsp.r.last) outstanding[axi_rsp.r.id]--;
      end
      if (axi_rsp.b_valid && axi_req.b_ready) outstanding[axi_rsp.b.id]--;
      foreach (reads_q[i]) if (reads_q[i].delay > 0) reads_q[i].delay--;
      foreach (b_q[i]) if (b_q[i].delay > 0) b_q[i].delay--;
    end
  end

  // response channels: a beat is held until taken, then the next ready one goes out
  int r_sel;
  always @(negedge clk or negedge rst_raw_n) begin
    if (!rst_raw_n) begin
      axi_rsp <= '0;
      r_sel   <= -1;
    end else begin
      axi_rsp.ar_ready <= $urandom_range(0, 99) < ready_pct;
      axi_rsp.aw_ready <= $urandom_range(0, 99) < ready_pct;
      axi_rsp.w_ready  <= $urandom_range(0, 99) < ready_pct;
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (reads_q[r_sel].beat == int'(reads_q[r_sel].ax.len)) begin
          reads_q.delete(r_sel);
        end else begin
          reads_q[r_sel].beat++;
        end
        axi_rsp.r_valid <= 1'b0;
        r_sel <= -1;
      end else if (!axi_rsp.r_valid) begin
        // the two IDs may answer in either order
        automatic int pick = -1;
        foreach (reads_q[i])
        if (reads_q[i].delay == 0 && (pick < 0 || $urandom_range(0, 1))) pick = i;
        if (pick >= 0 && $urandom_range(0, 99) < ready_pct) begin
          axi_resp_e resp;
          axi_r_t r;
          r.data = read_beat(reads_q[pick].ax, reads_q[pick].beat, resp);
          r.id   = reads_q[pick].ax.id;
          r.resp = resp;
          r.last = reads_q[pick].beat == int'(reads_q[pick].ax.len);
          axi_rsp.r <= r;
          axi_rsp.r_valid <= 1'b1;
          r_sel <= pick;
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        axi_rsp.b_valid <= 1'b0;
        void'(b_q.pop_front());
      end else if (!axi_rsp.b_valid && b_q.size() > 0 && b_q[0].delay == 0) begin
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b.id <= b_q[0].id;
        axi_rsp.b.resp <= b_q[0].resp;
      end
    end
  end

  // Every response reaches the core in the second cycle after its R or B handshake. The
  // handshakes are forgotten when the raw reset falls, since the port reset clears the capture at
  // once.
  localparam int RspLatency = 2;

  longint clock_count = 0;
  longint unc_due[$];
  longint beat_due[$];
  int latency_least = 1000, latency_most = 0;

  task automatic answer_seen(input string what, input bit valid, ref longint due[$]);
    int latency;
    if (valid) begin
      check(due.size() > 0, $sformatf("%s with no handshake before it", what));
      if (due.size() == 0) return;
      latency = int'(clock_count - due.pop_front()) + RspLatency;
      if (latency < latency_least) latency_least = latency;
      if (latency > latency_most) latency_most = latency;
      check(latency == RspLatency, $sformatf(
            "%s %0d cycles after its handshake, %0d expected", what, latency, RspLatency));
    end else if (due.size() > 0 && due[0] == clock_count) begin
      check(1'b0, $sformatf("%s missing %0d cycles after its handshake", what, RspLatency));
    end
  endtask

  always @(posedge clk or negedge rst_raw_n) begin
    if (!rst_raw_n) begin
      unc_due.delete();
      beat_due.delete();
    end else begin
      if (rst_n) begin
        answer_seen("uncached response", unc_rsp.valid, unc_due);
        answer_seen("refill beat", refill_beat.valid, beat_due);
      end
      if (axi_rsp.b_valid && axi_req.b_ready) unc_due.push_back(clock_count + RspLatency);
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (axi_rsp.r.id == AXI_ID_DATA) unc_due.push_back(clock_count + RspLatency);
        else beat_due.push_back(clock_count + RspLatency);
      end
      clock_count++;
    end
  end

  // master outputs obey the handshake rules
  axi_req_t axi_req_prev;
  always @(posedge clk) begin
    if (rst_raw_n && $past(rst_raw_n)) begin
      if (axi_req_prev.ar_valid && !$past(axi_rsp.ar_ready)) begin
        check(axi_req.ar_valid && axi_req.ar == axi_req_prev.ar, "AR held until ready");
      end
      if (axi_req_prev.aw_valid && !$past(axi_rsp.aw_ready)) begin
        check(axi_req.aw_valid && axi_req.aw == axi_req_prev.aw, "AW held until ready");
      end
      if (axi_req_prev.w_valid && !$past(axi_rsp.w_ready)) begin
        check(axi_req.w_valid && axi_req.w == axi_req_prev.w, "W held until ready");
      end
    end
    axi_req_prev <= axi_req;
  end

  // uncached requester, as the load-store unit drives it
  typedef enum {
    REQ_IDLE,
    REQ_WAIT_GNT,
    REQ_WAIT_RSP
  } req_state_e;

  req_state_e unc_state;
  int unc_delay;
  bit unc_granted;
  bit first_after_reset;
  int unc_rsp_seen = 0;
  int unc_rsp_mark;

  function automatic unc_req_t random_unc();
    unc_req_t req;
    logic [3:0] count;
    logic [31:0] addr;
    int region = $urandom_range(0, 19);
    count = 4'(1) << $urandom_range(0, 3);
    addr  = UNC_BASE + 32'($urandom_range(0, 63) * 4);
    if (region == 0) addr[31:28] = SLVERR_REGION;
    if (region == 1) addr[31:28] = DECERR_REGION;
    if (region == 2) addr = REFILL_BASE + 32'($urandom_range(0, 127) * 4);
    // stay inside one 32-byte block
    while (32'(addr[4:0]) + 4 * 32'(count) > 32) addr[4:2] = addr[4:2] - 3'd1;
    req.valid = 1'b1;
    req.write = region != 2 && $urandom_range(0, 1);
    req.addr  = addr;
    req.count = count;
    req.strb  = '0;
    for (int b = 0; b < 4 * int'(count); b++) req.strb[int'(addr[4:0])+b] = 1'b1;
    for (int w = 0; w < 8; w++) req.wdata[32*w+:32] = $urandom();
    return req;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (unc_req.valid && unc_gnt) unc_granted <= 1'b1;
      if (unc_rsp.valid) begin
        unc_rsp_seen <= unc_rsp_seen + 1;
        check(unc_state == REQ_WAIT_RSP, "uncached response with nothing outstanding");
        if (unc_state == REQ_WAIT_RSP) begin
          automatic axi_resp_e want = region_resp(unc_req.addr);
          check(unc_rsp.err == (want != AXI_RESP_OKAY), $sformatf(
                "uncached %s at %h: err %0b",
                unc_req.write ? "write" : "read",
                unc_req.addr,
                unc_rsp.err
                ));
          if (want != AXI_RESP_OKAY) errors++;
          if (unc_req.write) begin
            writes++;
            if (want == AXI_RESP_OKAY) begin
              for (int b = 0; b < 32; b++) begin
                if (unc_req.strb[b]) ref_mem[{unc_req.addr[31:5], 5'b0}+b] = unc_req.wdata[8*b+:8];
              end
            end
          end else begin
            reads++;
            if (want == AXI_RESP_OKAY) begin
              automatic bit same = 1'b1;
              for (int b = 0; b < 32; b++) begin
                if (unc_req.strb[b]) begin
                  same &= unc_rsp.rdata[8*b+:8] == ref_byte({unc_req.addr[31:5], 5'b0} + b);
                end
              end
              check(same, $sformatf(
                    "uncached read data at %h count %0d", unc_req.addr, unc_req.count));
            end
          end
        end
      end
    end
  end

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // a write cut off by the reset may or may not have landed
      if (unc_state != REQ_IDLE && unc_req.write) begin
        for (int b = 0; b < 32; b++) begin
          if (unc_req.strb[b]) begin
            ref_mem[{unc_req.addr[31:5], 5'b0}+b] = slave_byte({unc_req.addr[31:5], 5'b0} + b);
          end
        end
      end
      unc_state <= REQ_IDLE;
      unc_req.valid <= 1'b0;
      unc_granted <= 1'b0;
      unc_delay <= $urandom_range(0, 1);
      first_after_reset <= 1'b1;
    end else begin
      first_after_reset <= 1'b0;
      unique case (unc_state)
        REQ_IDLE: begin
          if (unc_delay == 0) begin
            automatic unc_req_t next = random_unc();
            unc_req <= next;
            unc_granted <= 1'b0;
            unc_rsp_mark <= unc_rsp_seen;
            unc_state <= REQ_WAIT_GNT;
            if (first_after_reset) first_cycle++;
          end else begin
            unc_delay <= unc_delay - 1;
          end
        end
        REQ_WAIT_GNT: begin
          if (unc_granted) begin
            unc_req.valid <= 1'b0;
            unc_state <= REQ_WAIT_RSP;
          end
        end
        REQ_WAIT_RSP: begin
          if (unc_rsp_seen != unc_rsp_mark) begin
            unc_state <= REQ_IDLE;
            unc_delay <= $urandom_range(0, 4);
          end
        end
        default: ;
      endcase
    end
  end

  // refill requester, as the instruction cache drives it; it may present the next miss
  // while one is outstanding, and the master must hold it off
  logic [31:0] refill_fifo[$];
  int refill_delay;
  bit refill_granted;
  int beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_fifo.delete();
      beats = 0;
    end else begin
      if (refill_beat.valid) begin
        check(refill_fifo.size() > 0, "refill beat with nothing outstanding");
        if (refill_fifo.size() > 0) begin
          automatic logic [31:0] head = refill_fifo[0];
          automatic logic [31:0] base = {head[31:5], 5'b0} ^ (beats == 0 ? 32'h0 : 32'h20);
          automatic bit same = 1'b1;
          automatic axi_resp_e want = region_resp(head);
          for (int b = 0; b < 32; b++) same &= refill_beat.data[8*b+:8] == ref_byte(base + b);
          check(refill_beat.err == (want != AXI_RESP_OKAY), "refill error flag");
          check(want != AXI_RESP_OKAY || same, $sformatf(
                "refill beat %0d of %h: critical block first, then the other half", beats, head));
          check(refill_beat.last == (beats == 1), "refill last on the second beat");
          if (beats == 1) begin
            refills++;
            void'(refill_fifo.pop_front());
            beats = 0;
          end else begin
            beats = 1;
          end
        end
      end
      if (refill_req.valid && refill_gnt) begin
        refill_fifo.push_back(refill_req.addr);
        refill_granted <= 1'b1;
      end
    end
  end

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_req.valid <= 1'b0;
      refill_granted <= 1'b0;
      refill_delay <= $urandom_range(0, 1);
    end else if (!refill_req.valid || refill_granted) begin
      refill_req.valid <= 1'b0;
      refill_granted   <= 1'b0;
      if (refill_delay > 0) begin
        refill_delay <= refill_delay - 1;
      end else if (refill_fifo.size() == 0 || $urandom_range(0, 2) == 0) begin
        automatic logic [31:0] addr = REFILL_BASE + 32'($urandom_range(0, 255) * 4);
        if ($urandom_range(0, 9) == 0) addr[31:28] = SLVERR_REGION;
        refill_req.valid <= 1'b1;
        refill_req.addr <= addr;
        refill_delay <= $urandom_range(0, 6);
      end
    end
  end

  // requests are held until granted
  always @(posedge clk) begin
    if (rst_n && $past(rst_n)) begin
      if ($past(unc_req.valid && !unc_gnt)) begin
        check(unc_req.valid && unc_req == $past(unc_req), "uncached request held");
      end
    end
  end

  // resets at any phase of the clock, in the middle of traffic
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ready_pct = 60;
    // rst_ni low over three edges, as the interface requires
    #9.1 rst_raw_n = 1'b1;
    for (int phase = 0; phase < 3; phase++) begin
      ready_pct = phase == 0 ? 100 : (phase == 1 ? 60 : 25);
      repeat (CYCLES / 3) begin
        @(posedge clk);
        if ($urandom_range(0, 999) == 0) begin
          #($urandom_range(1, 26) * 0.1);
          rst_raw_n = 1'b0;
          resets++;
          repeat ($urandom_range(3, 6)) @(posedge clk);
          #($urandom_range(1, 26) * 0.1);
          rst_raw_n = 1'b1;
        end
      end
    end
    repeat (50) @(posedge clk);
    $display(
        "%0d reads, %0d writes, %0d refills, %0d error responses, %0d resets, %0d requests in the first cycle after reset",
        reads, writes, refills, errors, resets, first_cycle);
    check(
        reads > 100 && writes > 100 && refills > 100 && errors > 20 && resets > 10 &&
          first_cycle > 5,
        "traffic mix reached");
    $display("responses %0d to %0d cycles after their handshakes", latency_least, latency_most);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_smg_axi_master failed");
    $finish;
  end

endmodule
