`timescale 1ns / 1ps

module tb_ram_2p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 58,
    parameter int unsigned MACRO_DEPTH = 64,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned AW = $clog2(DEPTH);

  typedef logic [WIDTH-1:0] row_t;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  logic          rd_en;
  logic [AW-1:0] rd_addr;
  row_t          rd_data;
  logic          wr_en;
  logic [AW-1:0] wr_addr;
  row_t          wr_mask;
  row_t          wr_data;

  smg_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO_DEPTH(MACRO_DEPTH)
  ) u_ram (
      .clk_i    (clk),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_mask_i(wr_mask),
      .wr_data_i(wr_data)
  );

  // reference rows
  row_t model[DEPTH];

  // what the next check expects: a row read in the last cycle, or X after a cycle without one
  bit expect_read = 1'b0;
  bit expect_x = 1'b0;
  row_t expected;
  int unsigned expected_addr;

  // events that must have been seen for the run to count
  int unsigned reads = 0;
  int unsigned x_checks = 0;
  int unsigned collisions = 0;
  int unsigned partial_writes = 0;
  int unsigned empty_masks = 0;

  localparam int unsigned WORDS = (WIDTH + 31) / 32;

  function automatic row_t random_row();
    logic [WORDS-1:0][31:0] words;
    for (int w = 0; w < WORDS; w++) words[w] = $urandom();
    return row_t'(words);
  endfunction

  function automatic row_t random_mask();
    row_t m;
    int unsigned kind = $urandom_range(0, 9);
    case (kind)
      0, 1: m = '1;
      2: m = '0;
      3: m = row_t'(1) << $urandom_range(0, WIDTH - 1);
      4: m = ~(row_t'(1) << $urandom_range(0, WIDTH - 1));
      5: begin
        int unsigned low = $urandom_range(0, WIDTH - 1);
        int unsigned high = $urandom_range(low, WIDTH - 1);
        m = '0;
        for (int b = low; b <= high; b++) m[b] = 1'b1;
      end
      default: m = random_row();
    endcase
    return m;
  endfunction

  // compare what the last cycle left on the read port
  task automatic check_port();
    if (expect_read) begin
      check(!$isunknown(rd_data) && rd_data == expected, $sformatf(
            "row %0d read %h, expected %h", expected_addr, rd_data, expected));
      reads++;
    end else if (expect_x) begin
      check(rd_data === {WIDTH{1'bx}}, $sformatf(
            "read data %h after a cycle without a read, expected all X", rd_data));
      x_checks++;
    end
  endtask

  // one cycle: drive both ports, then advance the model as the clock edge will
  task automatic step(input bit do_read, input int unsigned raddr, input bit do_write,
                      input int unsigned waddr, input row_t mask, input row_t data);
    @(negedge clk);
    check_port();

    rd_en   = do_read;
    rd_addr = AW'(do_read ? raddr : $urandom_range(0, DEPTH - 1));
    wr_en   = do_write;
    wr_addr = AW'(do_write ? waddr : $urandom_range(0, DEPTH - 1));
    wr_mask = do_write ? mask : random_row();
    wr_data = do_write ? data : random_row();

    // the read sees the row as it was before this edge's write
    expect_x    = !do_read;
    expect_read = do_read;
    if (do_read) begin
      expected = model[raddr];
      expected_addr = raddr;
    end
    if (do_read && do_write && raddr == waddr) collisions++;
    if (do_write) begin
      if (mask == '0) empty_masks++;
      else if (mask != '1) partial_writes++;
      model[waddr] = (model[waddr] & ~mask) | (data & mask);
    end
  endtask

  task automatic idle();
    step(1'b0, 0, 1'b0, 0, '0, '0);
  endtask

  initial begin
    int unsigned row;
    $display("tb_ram_2p: DEPTH %0d, WIDTH %0d", DEPTH, WIDTH);
    rd_en   = 1'b0;
    wr_en   = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_mask = '0;
    wr_data = '0;
    repeat (2) @(negedge clk);

    // fill every row, then read it back
    for (int a = 0; a < DEPTH; a++) step(1'b0, 0, 1'b1, a, '1, random_row());
    for (int a = 0; a < DEPTH; a++) step(1'b1, a, 1'b0, 0, '0, '0);

    // X after one and after several cycles without a read
    idle();
    step(1'b1, 0, 1'b0, 0, '0, '0);
    repeat (3) idle();

    // same-row read and write, full and partial masks, back to back
    row = $urandom_range(0, DEPTH - 1);
    step(1'b1, row, 1'b1, row, '1, random_row());
    step(1'b1, row, 1'b1, row, random_mask(), random_row());
    step(1'b1, row, 1'b1, row, '0, random_row());
    step(1'b1, row, 1'b0, 0, '0, '0);
    idle();
    step(1'b1, row, 1'b0, 0, '0, '0);

    // a write, then a read of the same row on the next edge
    row = $urandom_range(0, DEPTH - 1);
    step(1'b0, 0, 1'b1, row, random_mask(), random_row());
    step(1'b1, row, 1'b0, 0, '0, '0);

    // every single-bit mask on one row
    row = $urandom_range(0, DEPTH - 1);
    for (int b = 0; b < WIDTH; b++) begin
      step(1'b1, row, 1'b1, row, row_t'(1) << b, random_row());
    end
    step(1'b1, row, 1'b0, 0, '0, '0);

    // random traffic, with reads aimed at the written row a quarter of the time
    for (int c = 0; c < CYCLES; c++) begin
      automatic bit do_read = $urandom_range(0, 99) < 70;
      automatic bit do_write = $urandom_range(0, 99) < 60;
      automatic int unsigned waddr = $urandom_range(0, DEPTH - 1);
      automatic
      int unsigned
      raddr = $urandom_range(
          0, 3
      ) == 0 ? waddr : $urandom_range(
          0, DEPTH - 1
      );
      step(do_read, raddr, do_write, waddr, random_mask(), random_row());
    end

    // read every row once more
    for (int a = 0; a < DEPTH; a++) step(1'b1, a, 1'b0, 0, '0, '0);
    idle();
    @(negedge clk);
    check_port();

    check(reads > DEPTH, $sformatf("%0d reads checked", reads));
    check(x_checks > 4, $sformatf("%0d cycles without a read checked for X", x_checks));
    check(collisions > 4, $sformatf("%0d same-row reads and writes", collisions));
    check(partial_writes > 4, $sformatf("%0d partial masks", partial_writes));
    check(empty_masks > 0, $sformatf("%0d empty masks", empty_masks));
    $display("%0d reads, %0d X checks, %0d same-row collisions, %0d partial masks", reads,
             x_checks, collisions, partial_writes);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ram_2p failed");
    $finish;
  end

endmodule
