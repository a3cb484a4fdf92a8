`timescale 1ns / 1ps

// instruction cache against a memory model: one request in flight as fetch makes them, a small
// footprint that conflicts in its sets, refills with random grant and beat timing, error
// responses, flushes and resets in mid-refill
module tb_icache;
  import smg_pkg::*;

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

  // memory: every word holds a function of its address, and one region answers with an error
  localparam word_t ERR_REGION = 32'h0010_0000;

  function automatic word_t mem_word(word_t addr);
    return (addr * 32'h9E37_79B1) ^ (addr >> 3) ^ 32'h5A5A_0F0F;
  endfunction

  function automatic bit mem_err(word_t addr);
    return (addr & ERR_REGION) != 0;
  endfunction

  function automatic logic [ROW_W-1:0] mem_row(word_t addr);
    logic [ROW_W-1:0] row;
    for (int w = 0; w < 8; w++) row[w*32+:32] = mem_word({addr[31:5], 5'd0} + 4 * w);
    return row;
  endfunction

  // device under test
  logic req, gnt, rvalid, err, flush;
  word_t addr;
  logic [FETCH_W-1:0] rdata;
  refill_req_t refill_req;
  logic refill_gnt;
  refill_beat_t refill_beat;

  smg_icache u_cache (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (req),
      .addr_i       (addr),
      .gnt_o        (gnt),
      .rvalid_o     (rvalid),
      .rdata_o      (rdata),
      .err_o        (err),
      .flush_i      (flush),
      .refill_req_o (refill_req),
      .refill_gnt_i (refill_gnt),
      .refill_beat_i(refill_beat)
  );

  // addresses: 16 lines over 2 sets of 4 ways, a few more lines elsewhere, the error region
  function automatic word_t pick_addr();
    word_t base;
    case (rnd_range(
        0, 9
    ))
      0, 1, 2, 3, 4, 5:
      base = 32'h0040_0000 + 32'h2000 * rnd_range(0, 7) + 32'h40 * rnd_range(0, 1);
      6, 7, 8: base = 32'h0050_0000 + 32'h40 * rnd_range(0, 63);
      default: base = ERR_REGION + 32'h40 * rnd_range(0, 3);
    endcase
    return base + 16 * rnd_range(0, 3);
  endfunction

  // refill responder
  bit rf_busy;
  word_t rf_addr;
  int rf_delay;
  int rf_beats;
  int refills, errors_seen, hits, forwards, flushes, resets;

  // requester: one request in flight
  bit outstanding;
  word_t out_addr;
  int out_age;
  bit accepted;

  always @(negedge clk) begin
    refill_beat = '0;
    refill_gnt  = 1'b0;
    if (!rst_n) begin
      rf_busy = 1'b0;
      outstanding = 1'b0;
      req = 1'b0;
      flush = 1'b0;
      addr = '0;
    end else begin
      // beats and grants of this cycle
      if (rf_busy) begin
        if (rf_delay > 0) begin
          rf_delay--;
        end else if (rnd_range(0, 2) != 0) begin
          word_t row_addr;
          row_addr = {rf_addr[31:6], rf_addr[5] ^ rf_beats[0], 5'd0};
          refill_beat.valid = 1'b1;
          refill_beat.last = rf_beats == 1;
          refill_beat.err = mem_err(row_addr);
          refill_beat.data = refill_beat.err ? '1 : mem_row(row_addr);
          rf_beats++;
          if (rf_beats == 2) rf_busy = 1'b0;
        end
      end else if (refill_req.valid && rnd_range(0, 2) != 0) begin
        refill_gnt = 1'b1;
        rf_busy = 1'b1;
        rf_addr = refill_req.addr;
        rf_delay = rnd_range(0, 6);
        rf_beats = 0;
        refills++;
        check(refill_req.addr[4:0] == 5'd0, "refill address not row aligned");
      end
      flush = rnd_range(0, 30) == 0;
      #0.1;

      // the answer to the request in flight
      if (rvalid && !flush) begin
        check(outstanding, "data without a request");
        if (outstanding) begin
          logic [ROW_W-1:0] row;
          row = mem_row(out_addr);
          check(err == mem_err(out_addr), $sformatf("error flag for %h", out_addr));
          if (!mem_err(out_addr)) begin
            check(rdata == (out_addr[4] ? row[ROW_W-1:FETCH_W] : row[FETCH_W-1:0]), $sformatf(
                  "data for %h", out_addr));
          end
          if (err) errors_seen++;
          if (out_age == 0) hits++;
          else forwards++;
          outstanding = 1'b0;
        end
      end
      if (flush) begin
        outstanding = 1'b0;
        flushes++;
      end
      if (outstanding) begin
        out_age++;
        check(out_age < 200, $sformatf("request for %h never answered", out_addr));
      end

      // a new request when none is in flight
      req = !outstanding && rnd_range(0, 4) != 0;
      if (req) addr = rnd_range(0, 1) ? out_addr + 16 : pick_addr();
      #0.1;
      accepted = req && gnt;
      if (accepted) begin
        outstanding = 1'b1;
        out_addr = addr;
        out_age = 0;
      end
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    lfsr = 32'h3C6E_F372 ^ seed;
    out_addr = 32'h0040_0000;
    for (int run = 0; run < 6; run++) begin
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      #0.5 rst_n = 1'b1;
      repeat (rnd_range(2000, 6000)) @(posedge clk);
      resets++;
    end
    $display("%0d refills, %0d hits, %0d answers after a wait, %0d errors, %0d flushes, %0d resets",
             refills, hits, forwards, errors_seen, flushes, resets);
    check(refills > 500 && hits > 1000 && forwards > 500 && errors_seen > 50, "too little traffic");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_icache failed");
    $finish;
  end

endmodule
