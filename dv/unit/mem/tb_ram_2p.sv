`timescale 1ns / 1ps

// two-port RAM wrapper at the shapes the design uses and at the edges of the macro mapping,
// random reads and masked writes against a row model, same-row reads and writes included
module tb_ram_2p;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  localparam int unsigned SHAPES = 7;
  localparam int unsigned DepthOf[SHAPES] = '{16, 32, 64, 128, 128, 256, 64};
  localparam int unsigned WidthOf[SHAPES] = '{88, 84, 64, 76, 130, 40, 1};
  localparam int unsigned Cycles = 20000;

  int unsigned passed[SHAPES];
  int unsigned failed[SHAPES];
  int unsigned same_row[SHAPES];
  int unsigned idle_reads[SHAPES];
  bit done[SHAPES];

  for (genvar s = 0; s < SHAPES; s++) begin : g_shape
    localparam int unsigned DEPTH = DepthOf[s];
    localparam int unsigned WIDTH = WidthOf[s];
    localparam int unsigned AW = $clog2(DEPTH);

    logic rd_en = 1'b0;
    logic [AW-1:0] rd_addr = '0;
    logic [WIDTH-1:0] rd_data;
    logic wr_en = 1'b0;
    logic [AW-1:0] wr_addr = '0;
    logic [WIDTH-1:0] wr_mask = '0;
    logic [WIDTH-1:0] wr_data = '0;

    smg_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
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

    // row model, with the bits ever written kept apart so that unwritten bits are never compared
    logic [WIDTH-1:0] model[DEPTH];
    logic [WIDTH-1:0] known[DEPTH];

    int unsigned lfsr;

    function automatic int unsigned rnd();
      lfsr = lfsr ^ (lfsr << 13);
      lfsr = lfsr ^ (lfsr >> 17);
      lfsr = lfsr ^ (lfsr << 5);
      return lfsr;
    endfunction

    function automatic logic [WIDTH-1:0] rnd_bits();
      logic [WIDTH+31:0] value;
      for (int b = 0; b < WIDTH; b += 32) value[b+:32] = rnd();
      return value[WIDTH-1:0];
    endfunction

    // whole rows, one 64-bit column, a short field as the cache writes one way, or random bits
    function automatic logic [WIDTH-1:0] rnd_mask();
      logic [WIDTH-1:0] mask;
      int unsigned lo;
      case (rnd() % 4)
        0: mask = '1;
        1: begin
          lo   = 64 * (rnd() % ((WIDTH + 63) / 64));
          mask = '0;
          for (int b = 0; b < WIDTH; b++) mask[b] = (b >= lo) && (b < lo + 64);
        end
        2: begin
          lo   = rnd() % WIDTH;
          mask = '0;
          for (int b = 0; b < WIDTH; b++) mask[b] = (b >= lo) && (b < lo + 19);
        end
        default: mask = rnd_bits();
      endcase
      return mask;
    endfunction

    initial begin
      logic expect_read;
      logic [WIDTH-1:0] expect_data;
      logic [WIDTH-1:0] expect_known;

      lfsr = 32'h1234_5678 + 32'h9E37_79B9 * (s + 1);
      for (int r = 0; r < DEPTH; r++) known[r] = '0;
      expect_read = 1'b0;

      // fill every row once so that most reads compare whole rows
      for (int r = 0; r < DEPTH; r++) begin
        @(negedge clk);
        wr_en = 1'b1;
        wr_addr = AW'(r);
        wr_mask = '1;
        wr_data = rnd_bits();
        model[r] = wr_data;
        known[r] = '1;
      end

      for (int c = 0; c < Cycles; c++) begin
        @(negedge clk);

        // result of the read of the cycle before
        if (expect_read) begin
          if (((rd_data ^ expect_data) & expect_known) === '0) passed[s]++;
          else begin
            failed[s]++;
            if (failed[s] < 10) begin
              $display("FAIL shape %0d (%0dx%0d) cycle %0d: read %h, expected %h under %h", s,
                       DEPTH, WIDTH, c, rd_data, expect_data, expect_known);
            end
          end
        end else if (c > 0) begin
          // nothing was read, so the data must be undefined
          if (rd_data === 'x) begin
            passed[s]++;
            idle_reads[s]++;
          end else begin
            failed[s]++;
            if (failed[s] < 10) begin
              $display("FAIL shape %0d (%0dx%0d) cycle %0d: %h after a cycle without a read", s,
                       DEPTH, WIDTH, c, rd_data);
            end
          end
        end

        // next stimulus
        rd_en   = (rnd() % 8) != 0;
        rd_addr = AW'(rnd() % DEPTH);
        wr_en   = (rnd() % 2) != 0;
        wr_addr = (rnd() % 4 == 0) ? rd_addr : AW'(rnd() % DEPTH);
        wr_mask = rnd_mask();
        wr_data = rnd_bits();
        if (!wr_en && rnd() % 4 == 0) wr_data = 'x;

        // the read sees the row before this cycle's write
        expect_read  = rd_en;
        expect_data  = model[rd_addr];
        expect_known = known[rd_addr];
        if (rd_en && wr_en && wr_addr == rd_addr && (wr_mask & ~expect_data & wr_data) != '0) begin
          same_row[s]++;
        end
        if (wr_en) begin
          model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
          known[wr_addr] = known[wr_addr] | wr_mask;
        end
      end

      @(negedge clk);
      rd_en   = 1'b0;
      wr_en   = 1'b0;
      done[s] = 1'b1;
    end
  end

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;

    wait (done.and());
    total_passed = 0;
    total_failed = 0;
    for (int s = 0; s < SHAPES; s++) begin
      $display(
          "shape %0d, %0d rows of %0d bits: %0d reads checked, %0d after an idle cycle, %0d same-row writes that change the row",
          s, DepthOf[s], WidthOf[s], passed[s] + failed[s], idle_reads[s], same_row[s]);
      total_passed += passed[s];
      total_failed += failed[s];
      if (same_row[s] == 0) begin
        total_failed++;
        $display("FAIL shape %0d: no read beside a write of the same row", s);
      end
    end
`ifdef SMG_ASAP7_MACROS
    $display("RAM macros");
`else
    $display("behavioural RAM");
`endif
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $error("tb_ram_2p failed");
    $finish;
  end

endmodule
