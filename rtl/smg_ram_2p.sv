`include "smg_assert.svh"

module smg_ram_2p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    // rows of one register-file macro, 64 or 128
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned MACRO_DEPTH = 64,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             rd_en_i,
    input  logic [   AW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [   AW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_mask_i,
    input  logic [WIDTH-1:0] wr_data_i
);

`ifdef SMG_ASAP7_MACROS

  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned PAD_W = COLS * MACRO_W;
  localparam int unsigned SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [PAD_W-1:0] wr_mask;
  logic [PAD_W-1:0] wr_data;
  logic [MACRO_AW-1:0] rd_row;
  logic [MACRO_AW-1:0] wr_row;
  logic [SEL_W-1:0] rd_sel_d;
  logic [SEL_W-1:0] wr_sel;
  logic [ROWS-1:0][PAD_W-1:0] tile_rdata;

  assign wr_mask = PAD_W'(wr_mask_i);
  assign wr_data = PAD_W'(wr_data_i);

  if (ROWS > 1) begin : g_sel
    assign rd_row   = rd_addr_i[MACRO_AW-1:0];
    assign wr_row   = wr_addr_i[MACRO_AW-1:0];
    assign rd_sel_d = rd_addr_i[AW-1-:SEL_W];
    assign wr_sel   = wr_addr_i[AW-1-:SEL_W];
  end else begin : g_no_sel
    assign rd_row   = MACRO_AW'(rd_addr_i);
    assign wr_row   = MACRO_AW'(wr_addr_i);
    assign rd_sel_d = '0;
    assign wr_sel   = '0;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic rd_en;
      logic wr_en;

      // The macro masks every bit, so its enable leaves out the mask. An OR over the mask would
      // put a wide reduction of a late net in front of every enable.
      assign rd_en = rd_en_i && (rd_sel_d == SEL_W'(r));
      assign wr_en = wr_en_i && (wr_sel == SEL_W'(r));

      if (MACRO_DEPTH == 64) begin : g_d64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (rd_en),
            .raddr_in (rd_row),
            .rdata_out(tile_rdata[r][c*MACRO_W+:MACRO_W]),
            .wclk     (clk_i),
            .wen_in   (wr_en),
            .waddr_in (wr_row),
            .wmask_in (wr_mask[c*MACRO_W+:MACRO_W]),
            .wdata_in (wr_data[c*MACRO_W+:MACRO_W])
        );
      end else begin : g_d128
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (rd_en),
            .raddr_in (rd_row),
            .rdata_out(tile_rdata[r][c*MACRO_W+:MACRO_W]),
            .wclk     (clk_i),
            .wen_in   (wr_en),
            .waddr_in (wr_row),
            .wmask_in (wr_mask[c*MACRO_W+:MACRO_W]),
            .wdata_in (wr_data[c*MACRO_W+:MACRO_W])
        );
      end
    end
  end

  if (ROWS > 1) begin : g_rows
    logic [SEL_W-1:0] rd_sel_q;

    always_ff @(posedge clk_i) begin
      if (rd_en_i) rd_sel_q <= rd_sel_d;
    end

    assign rd_data_o = tile_rdata[rd_sel_q][WIDTH-1:0];
  end else begin : g_one_row
    assign rd_data_o = tile_rdata[0][WIDTH-1:0];
  end

  `SMG_ASSERT_STATIC(
      ValidMacroShape_A,
      (MACRO_DEPTH == 64 || MACRO_DEPTH == 128) && ((DEPTH % MACRO_DEPTH == 0) || (ROWS == 1)))

`else

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (wr_mask_i[b]) mem_q[wr_addr_i][b] <= wr_data_i[b];
      end
    end
  end

  // a read beside a write of the same row returns the old row, and the data are valid only in
  // the cycle after a read, as in the macros
`ifdef SYNTHESIS
  localparam bit ReadXprop = 1'b0;
`else
  localparam bit ReadXprop = 1'b1;
`endif

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end else if (ReadXprop) begin
      rd_data_q <= 'x;
    end
  end

  assign rd_data_o = rd_data_q;

`endif

  `SMG_ASSERT_STATIC(ValidShape_A, (DEPTH > 1) && (WIDTH > 0))
  `SMG_ASSERT(RdAddrKnown_A, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, 1'b1)
  `SMG_ASSERT(WrAddrKnown_A, wr_en_i |-> !$isunknown(wr_addr_i), clk_i, 1'b1)

endmodule
