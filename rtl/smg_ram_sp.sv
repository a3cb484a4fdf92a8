`include "smg_assert.svh"

module smg_ram_sp #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 256,
    parameter int unsigned WORD_W = 32,
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned WORDS = WIDTH / WORD_W
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WORDS-1:0] wmask_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

`ifdef SMG_ASAP7_MACROS

  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_AW = 8;
  localparam int unsigned MACRO_W = (WORD_W == 32) ? 32 : 256;
  localparam int unsigned COLS = WIDTH / MACRO_W;
  localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
  localparam int unsigned SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned MASK_PER_COL = MACRO_W / WORD_W;

  logic [ROWS-1:0][WIDTH-1:0] tile_rdata;
  logic [SEL_W-1:0] sel_d, sel_q;

  if (ROWS > 1) begin : g_sel
    assign sel_d = addr_i[AW-1-:SEL_W];
  end else begin : g_no_sel
    assign sel_d = '0;
  end

  // macros are written whole, so a column takes its own enable
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic col_we;
      assign col_we = we_i && wmask_i[c*MASK_PER_COL];
      if (MACRO_W == 32) begin : g_w32
        fakeram7_256x32 u_macro (
            .rd_out (tile_rdata[r][c*MACRO_W+:MACRO_W]),
            .addr_in(addr_i[MACRO_AW-1:0]),
            .we_in  (col_we),
            .wd_in  (wdata_i[c*MACRO_W+:MACRO_W]),
            .clk    (clk_i),
            .ce_in  (en_i && (sel_d == SEL_W'(r)))
        );
      end else begin : g_w256
        fakeram7_256x256 u_macro (
            .rd_out (tile_rdata[r][c*MACRO_W+:MACRO_W]),
            .addr_in(addr_i[MACRO_AW-1:0]),
            .we_in  (col_we),
            .wd_in  (wdata_i[c*MACRO_W+:MACRO_W]),
            .clk    (clk_i),
            .ce_in  (en_i && (sel_d == SEL_W'(r)))
        );
      end
    end
  end

  if (ROWS > 1) begin : g_rows
    always_ff @(posedge clk_i) begin
      if (en_i) sel_q <= sel_d;
    end

    assign rdata_o = tile_rdata[sel_q];
  end else begin : g_one_row
    assign sel_q   = '0;
    assign rdata_o = tile_rdata[0];
  end

  `SMG_ASSERT_STATIC(
      ValidMacroShape_A,
      (WORD_W == 32 || WORD_W == WIDTH) && (WIDTH % MACRO_W == 0) && (DEPTH % MACRO_DEPTH == 0))

`else

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      for (int w = 0; w < WORDS; w++) begin
        if (wmask_i[w]) mem_q[addr_i][w*WORD_W+:WORD_W] <= wdata_i[w*WORD_W+:WORD_W];
      end
    end
  end

  // read data are valid only in the cycle after a read, as in the macros
`ifdef SYNTHESIS
  localparam bit ReadXprop = 1'b0;
`else
  localparam bit ReadXprop = 1'b1;
`endif

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end else if (ReadXprop) begin
      rdata_q <= 'x;
    end
  end

  assign rdata_o = rdata_q;

`endif

  `SMG_ASSERT_STATIC(ValidShape_A, (WIDTH % WORD_W == 0) && (DEPTH > 1))
  `SMG_ASSERT(AddrKnown_A, en_i |-> !$isunknown(addr_i) && !$isunknown(we_i), clk_i, 1'b1)

endmodule
