`include "smg_assert.svh"

module smg_ptcm
  import smg_pkg::*;
#(
    parameter int unsigned TCM_ROWS = PTCM_ROWS
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   req_i,
    input  logic                   we_i,
    input  logic [PTCM_ROW_AW-1:0] addr_i,
    input  logic [      ROW_W-1:0] wdata_i,
    output logic [      ROW_W-1:0] rdata_o
);

  localparam int unsigned ROW_AW = $clog2(TCM_ROWS);

  // rows are written whole, partial writes are merged by the arbiter
  smg_ram_sp #(
      .DEPTH (TCM_ROWS),
      .WIDTH (ROW_W),
      .WORD_W(ROW_W)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (req_i),
      .we_i   (we_i),
      .addr_i (addr_i[ROW_AW-1:0]),
      .wmask_i(1'b1),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );

  `SMG_ASSERT_KNOWN(ReqKnown_A, req_i)
  `SMG_ASSERT(RowInDepth_A, req_i |-> 32'(addr_i) < TCM_ROWS)
  `SMG_ASSERT(WriteKnown_A, req_i && we_i |-> !$isunknown(wdata_i))

endmodule
