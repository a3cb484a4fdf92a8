`timescale 1ns / 1ps

// program memory and its arbiter against a model: fetch first, then debug, then DMA, DMA never
// waiting more than three cycles, read-modify-write of partial rows, and data in grant order
module tb_imem;
  import smg_pkg::*;

  localparam int unsigned STRB_W = ROW_W / 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  int unsigned lfsr;

  function automatic int unsigned rnd();
    lfsr = lfsr ^ (lfsr << 13);
    lfsr = lfsr ^ (lfsr >> 17);
    lfsr = lfsr ^ (lfsr << 5);
    return lfsr;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % unsigned'(hi - lo + 1));
  endfunction

  // device under test
  logic fetch_req, fetch_gnt, fetch_rvalid, fetch_err;
  word_t fetch_addr;
  logic [127:0] fetch_rdata;
  tcm_req_t dma_req, dbg_req;
  logic dma_gnt, dbg_gnt;
  tcm_rsp_t dma_rsp, dbg_rsp;
  refill_req_t refill_req;

  smg_imem #(
      .ICACHE_EN(1'b0)
  ) u_imem (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fetch_req_i   (fetch_req),
      .fetch_addr_i  (fetch_addr),
      .fetch_gnt_o   (fetch_gnt),
      .fetch_rvalid_o(fetch_rvalid),
      .fetch_rdata_o (fetch_rdata),
      .fetch_err_o   (fetch_err),
      .fetch_flush_i (1'b0),
      .icache_inv_i  (1'b0),
      .dma_req_i     (dma_req),
      .dma_gnt_o     (dma_gnt),
      .dma_rsp_o     (dma_rsp),
      .dbg_req_i     (dbg_req),
      .dbg_gnt_o     (dbg_gnt),
      .dbg_rsp_o     (dbg_rsp),
      .refill_req_o  (refill_req),
      .refill_gnt_i  (1'b0),
      .refill_beat_i ('0)
  );

  logic [ROW_W-1:0] model[PTCM_ROWS];

  typedef struct {
    int               due;
    bit               read;
    logic [ROW_W-1:0] data;
  } rsp_t;

  rsp_t dma_exp[$], dbg_exp[$], fetch_exp[$];

  int cycle;
  int dma_wait;
  int max_dma_wait;
  int rmw_count;
  int dma_grants, fetch_grants, dbg_grants;
  bit fetch_on, dbg_on, dma_on;
  bit dma_accepted, dbg_accepted, fetch_accepted;

  function automatic tcm_req_t random_req();
    tcm_req_t r;
    r = '0;
    r.valid = 1'b1;
    r.write = rnd_range(0, 1);
    r.addr = 16'(rnd()) & 16'hFFE0 | 16'(rnd_range(0, 31));
    r.addr[15:5] = 11'(rnd_range(0, 15));
    case (rnd_range(
        0, 2
    ))
      0: r.strb = '1;
      1: r.strb = {rnd(), rnd()} & {rnd(), rnd()};
      default: r.strb = 32'h0000_000F << (4 * rnd_range(0, 7));
    endcase
    r.wdata = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
    return r;
  endfunction

  function automatic logic [ROW_W-1:0] merge(logic [ROW_W-1:0] old, tcm_req_t r);
    logic [ROW_W-1:0] row = old;
    for (int b = 0; b < STRB_W; b++) begin
      if (r.strb[b]) row[b*8+:8] = r.wdata[b*8+:8];
    end
    return row;
  endfunction

  task automatic grant_port(tcm_req_t r, ref rsp_t q[$], input string name, input bit ack_writes);
    rsp_t e;
    bit   partial;
    partial = r.write && (r.strb != '1);
    e.due   = cycle + (partial ? 2 : 1);
    e.read  = !r.write;
    e.data  = model[r.addr[15:5]];
    if (r.write) model[r.addr[15:5]] = merge(model[r.addr[15:5]], r);
    if (partial) rmw_count++;
    if (ack_writes || !r.write) q.push_back(e);
  endtask

  task automatic check_rsp(tcm_rsp_t rsp, ref rsp_t q[$], input string name);
    bit due;
    due = (q.size() > 0) && (q[0].due == cycle);
    check(rsp.valid == due, $sformatf("%s response valid %b, expected %b", name, rsp.valid, due));
    if (due) begin
      rsp_t e;
      e = q.pop_front();
      if (e.read) check(rsp.rdata == e.data, $sformatf("%s read data differ", name));
    end
  endtask

  // checks of this cycle, at the falling edge when every input and grant has settled
  always @(negedge clk) begin
    if (rst_n) begin
      bit fetch_tcm;
      cycle++;
      check_rsp(dma_rsp, dma_exp, "DMA");
      check_rsp(dbg_rsp, dbg_exp, "debug");
      begin
        bit due;
        due = (fetch_exp.size() > 0) && (fetch_exp[0].due == cycle);
        check(fetch_rvalid == due, "fetch response timing");
        if (due) begin
          rsp_t e;
          e = fetch_exp.pop_front();
          check(fetch_err == !e.read, "fetch error flag");
          if (e.read) check(fetch_rdata == e.data[127:0], "fetch data differ");
        end
      end

      fetch_tcm = fetch_req && (fetch_addr[31:16] == PTCM_BASE[31:16]);
      check($onehot0({fetch_tcm && fetch_gnt, dbg_gnt, dma_gnt}), "more than one grant");
      if (dma_gnt)
        check(!fetch_tcm || dma_wait == 3, "DMA won over fetch before waiting three cycles");
      if (dbg_gnt) check(!fetch_tcm, "debug won over fetch");
      if (dma_req.valid && !dma_gnt) dma_wait++;
      else dma_wait = 0;
      if (dma_wait > max_dma_wait) max_dma_wait = dma_wait;
      check(dma_wait <= 3, "DMA waited more than three cycles");

      // model updates in grant order; debug and DMA never share a cycle
      dma_accepted   = dma_req.valid && dma_gnt;
      dbg_accepted   = dbg_req.valid && dbg_gnt;
      fetch_accepted = fetch_req && fetch_gnt;
      if (dma_accepted) begin
        grant_port(dma_req, dma_exp, "DMA", 1'b0);
        dma_grants++;
      end
      if (dbg_accepted) begin
        grant_port(dbg_req, dbg_exp, "debug", 1'b1);
        dbg_grants++;
      end
      if (fetch_accepted) begin
        rsp_t e;
        e.due  = cycle + 1;
        e.read = fetch_tcm;
        e.data = fetch_tcm ? model[fetch_addr[15:5]] >> (fetch_addr[4] ? 128 : 0) : '0;
        fetch_exp.push_back(e);
        if (fetch_tcm) fetch_grants++;
      end
    end
  end

  // new requests just after the edge that accepted the old ones
  always @(posedge clk) begin
    #0.1;
    if (!rst_n) begin
      fetch_req = 1'b0;
      fetch_addr = '0;
      dma_req = '0;
      dbg_req = '0;
    end else begin
      if (!fetch_req || fetch_accepted) begin
        fetch_req = fetch_on && rnd_range(0, 9) != 0;
        fetch_addr = (rnd_range(0, 15) == 0) ?
            32'h0100_0000 + {rnd(), 4'b0} : {PTCM_BASE[31:16], 5'd0, 7'(rnd_range(0, 31)), 4'b0};
      end
      if (!dma_req.valid || dma_accepted) begin
        dma_req = (dma_on && rnd_range(0, 2) != 0) ? random_req() : '0;
      end
      if (!dbg_req.valid || dbg_accepted) begin
        dbg_req = (dbg_on && rnd_range(0, 3) == 0) ? random_req() : '0;
      end
    end
  end

  task automatic phase(int cycles, bit f, bit d, bit m);
    fetch_on = f;
    dbg_on   = d;
    dma_on   = m;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    lfsr = 32'hBB67_AE85 ^ seed;
    cycle = 0;
    dma_wait = 0;
    max_dma_wait = 0;
    for (int r = 0; r < PTCM_ROWS; r++) begin
      for (int w = 0; w < 8; w++) model[r][w*32+:32] = rnd();
      u_imem.u_ptcm.u_ram.mem_q[r] = model[r];
    end
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // fetch every cycle with DMA and debug behind it, then each alone and all together
    phase(3000, 1'b1, 1'b1, 1'b1);
    phase(1000, 1'b0, 1'b1, 1'b1);
    phase(1000, 1'b1, 1'b0, 1'b1);
    phase(3000, 1'b1, 1'b1, 1'b1);
    phase(10, 1'b0, 1'b0, 1'b0);
    $display(
        "%0d fetch, %0d debug and %0d DMA grants, %0d read-modify-writes, longest DMA wait %0d",
        fetch_grants, dbg_grants, dma_grants, rmw_count, max_dma_wait);
    check(max_dma_wait == 3 && rmw_count > 100 && dma_grants > 1000, "too little contention");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_imem failed");
    $finish;
  end

endmodule
