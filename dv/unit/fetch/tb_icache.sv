`timescale 1ns / 1ps

// instruction cache against a memory model: one request in flight as fetch makes them, a small
// footprint that conflicts in its sets, refills with random grant and beat timing, error
// responses, flushes, invalidates with changed memory and resets in mid-refill; then a loop over
// three hot lines of one set with misses beside it, and random fetches of six lines of one set
// against a model of its replacement order
module tb_icache #(
    parameter int unsigned SETS = 128
);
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

  // Memory: every word holds a function of its address and of the number of invalidates so far,
  // as if software rewrote all code before each one. One region answers with an error.
  localparam word_t ERR_REGION = 32'h0010_0000;
  int unsigned generation = 0;

  function automatic word_t mem_word(word_t addr, int unsigned gen);
    return (addr * 32'h9E37_79B1) ^ (addr >> 3) ^ 32'h5A5A_0F0F ^ (gen * 32'h0100_0193);
  endfunction

  function automatic bit mem_err(word_t addr);
    return (addr & ERR_REGION) != 0;
  endfunction

  function automatic logic [ROW_W-1:0] mem_row(word_t addr, int unsigned gen);
    logic [ROW_W-1:0] row;
    for (int w = 0; w < 8; w++) row[w*32+:32] = mem_word({addr[31:5], 5'd0} + 4 * w, gen);
    return row;
  endfunction

  // device under test
  logic req, gnt, rvalid, err, flush, inv;
  word_t addr;
  logic [FETCH_W-1:0] rdata;
  refill_req_t refill_req;
  logic refill_gnt;
  refill_beat_t refill_beat;

  smg_icache #(
      .SETS(SETS)
  ) u_cache (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (req),
      .addr_i       (addr),
      .gnt_o        (gnt),
      .rvalid_o     (rvalid),
      .rdata_o      (rdata),
      .err_o        (err),
      .flush_i      (flush),
      .inv_i        (inv),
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

  // refill responder; a refill takes its data when granted, so one in flight at an invalidate
  // carries the old contents
  bit rf_busy;
  word_t rf_addr;
  int unsigned rf_gen;
  int rf_delay;
  int rf_beats;
  int refills, errors_seen, hits, forwards, flushes, resets, invalidates, dropped;

  // directed phase: requests from a list, no flush or invalidate, refills counted by line
  bit directed = 1'b0;
  word_t script[$];
  int line_refills[word_t];
  word_t refill_lines[$];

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
      inv = 1'b0;
      addr = '0;
    end else begin
      inv = !directed && rnd_range(0, 300) == 0;
      if (inv) begin
        generation++;
        invalidates++;
        if (rf_busy) dropped++;
      end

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
          refill_beat.data = refill_beat.err ? '1 : mem_row(row_addr, rf_gen);
          rf_beats++;
          if (rf_beats == 2) rf_busy = 1'b0;
        end
      end else if (refill_req.valid && rnd_range(0, 2) != 0) begin
        refill_gnt = 1'b1;
        rf_busy = 1'b1;
        rf_addr = refill_req.addr;
        rf_gen = generation;
        rf_delay = rnd_range(0, 6);
        if (directed) begin
          word_t line;
          line = {refill_req.addr[31:6], 6'd0};
          if (!line_refills.exists(line)) line_refills[line] = 0;
          line_refills[line]++;
          refill_lines.push_back(line);
        end
        rf_beats = 0;
        refills++;
        check(refill_req.addr[4:0] == 5'd0, "refill address not row aligned");
      end
      flush = !directed && rnd_range(0, 30) == 0;
      #0.1;

      // the answer to the request in flight
      if (rvalid && !flush) begin
        check(outstanding, "data without a request");
        if (outstanding) begin
          logic [ROW_W-1:0] row;
          row = mem_row(out_addr, generation);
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
      if (directed) begin
        req = !outstanding && script.size() != 0;
        if (req) addr = script[0];
      end else begin
        req = !outstanding && rnd_range(0, 4) != 0;
        if (req) addr = rnd_range(0, 1) ? out_addr + 16 : pick_addr();
      end
      #0.1;
      accepted = req && gnt;
      if (accepted && directed) void'(script.pop_front());
      if (accepted) begin
        outstanding = 1'b1;
        out_addr = addr;
        out_age = 0;
      end
    end
  end

  // three hot lines of one set and, each pass, a new line of that set and one of another set;
  // every 16-byte block of a line is fetched, as sequential fetch does
  localparam word_t HOT_BASE = 32'h0100_0000;
  localparam word_t WAY_STRIDE = 32'h2000;
  localparam int PASSES = 24;
  localparam int HOT_REFILLS_MAX = 6;

  task automatic hot_loop();
    int hot;
    for (int i = 0; i < PASSES; i++) begin
      word_t lines[5];
      for (int h = 0; h < 3; h++) lines[h] = HOT_BASE + WAY_STRIDE * h;
      lines[3] = HOT_BASE + WAY_STRIDE * (3 + i);
      lines[4] = HOT_BASE + 32'h40 * (1 + i % 7) + WAY_STRIDE * (i / 7);
      foreach (lines[k]) for (int b = 0; b < 4; b++) script.push_back(lines[k] + 16 * b);
    end
    directed = 1'b1;
    wait (script.size() == 0 && !outstanding);
    directed = 1'b0;
    hot = 0;
    for (int h = 0; h < 3; h++) begin
      if (line_refills.exists(HOT_BASE + WAY_STRIDE * h))
        hot += line_refills[HOT_BASE+WAY_STRIDE*h];
    end
    $display("hot loop: %0d refills of the three hot lines in %0d passes", hot, PASSES);
    check(hot >= 3 && hot <= HOT_REFILLS_MAX, $sformatf(
          "hot lines refilled %0d times, at most %0d", hot, HOT_REFILLS_MAX));
  endtask

  // six lines of one set fetched in random order, each answered before the next, against a model
  // of the set that keeps the recency order of the pairs and of the ways in each pair, least
  // recent first
  localparam word_t ORDER_BASE = 32'h0200_0140;
  localparam word_t TAG_STRIDE = SETS * 64;
  localparam int ORDER_LINES = 6;
  localparam int ORDER_REQUESTS = 400;

  task automatic replacement_order();
    word_t tags[4];
    bit valid[4] = '{default: 1'b0};
    int pair_order[2] = '{0, 1};
    int way_order[2][2] = '{'{0, 1}, '{2, 3}};
    bit states_seen[int];
    int predicted_hits = 0;
    int predicted_misses = 0;

    refill_lines.delete();
    directed = 1'b1;
    for (int i = 0; i < ORDER_REQUESTS; i++) begin
      word_t line;
      int way, pair, answers;
      bit hit;
      string outcome;

      // lookup, else the lowest invalid way, else the named way of the named pair
      line = ORDER_BASE + TAG_STRIDE * rnd_range(0, ORDER_LINES - 1);
      way  = -1;
      for (int w = 0; w < 4; w++) if (valid[w] && tags[w] == line) way = w;
      hit = way >= 0;
      if (!hit) begin
        for (int w = 3; w >= 0; w--) if (!valid[w]) way = w;
        if (way < 0) begin
          way = way_order[pair_order[0]][0];
          states_seen[pair_order[0]*16+way_order[0][0]*4+way_order[1][0]] = 1'b1;
        end
        tags[way]  = line;
        valid[way] = 1'b1;
      end
      if (hit) predicted_hits++;
      else predicted_misses++;

      // the way and its pair become the more recent
      pair = way / 2;
      if (pair_order[1] != pair) pair_order = '{pair_order[1], pair};
      if (way_order[pair][1] != way) way_order[pair] = '{way_order[pair][1], way};

      answers = hits + forwards;
      script.push_back(line + 16 * rnd_range(0, 3));
      wait (hits + forwards != answers);
      outcome = $sformatf("%s way %0d", hit ? "hit in" : "miss into", way);
      check(hit ? refill_lines.size() == 0 : refill_lines.size() == 1 && refill_lines[0] == line,
            $sformatf("request %0d: %h should %s, refilled %p", i, line, outcome, refill_lines));
      refill_lines.delete();
      repeat (rnd_range(0, 2)) @(posedge clk);
    end

    wait (!rf_busy);
    repeat (20) @(posedge clk);
    check(refill_lines.size() == 0, $sformatf("refilled %p after the last request", refill_lines));
    directed = 1'b0;
    $display(
        "replacement order: %0d hits and %0d misses predicted, %0d of 8 tree states at a victim",
        predicted_hits, predicted_misses, states_seen.num());
    check(predicted_hits > ORDER_REQUESTS / 4 && predicted_misses > ORDER_REQUESTS / 4,
          "replacement order: too few hits or misses");
    check(states_seen.num() == 8, "replacement order: a tree state never chose a victim");
  endtask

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
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.5 rst_n = 1'b1;
    hot_loop();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.5 rst_n = 1'b1;
    replacement_order();
    $display(
        "SETS %0d: %0d refills, %0d hits, %0d answers after a wait, %0d errors, %0d flushes, %0d invalidates (%0d in a refill), %0d resets",
        SETS, refills, hits, forwards, errors_seen, flushes, invalidates, dropped, resets);
    check(refills > 500 && hits > 1000 && forwards > 500 && errors_seen > 50 && dropped > 10,
          "too little traffic");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_icache failed");
    $finish;
  end

endmodule
