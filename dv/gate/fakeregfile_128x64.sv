module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wmask_in,
    input  logic [63:0] wdata_in
);

  localparam int unsigned Words = 128;

  logic [63:0] mem[Words];

  // The read port samples the array before the write of the same edge, so a read beside a write
  // of its row returns the old row. The output is undefined in a cycle without a read.
  always @(posedge rclk) begin
    if (ren_in === 1'b0) rdata_out <= 'x;
    else if ($isunknown({ren_in, raddr_in})) rdata_out <= 'x;
    else rdata_out <= mem[raddr_in];
  end

  // a write with an unknown enable or address spoils what it may have written
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown({wen_in, waddr_in})) begin
        for (int i = 0; i < Words; i++) begin
          for (int b = 0; b < 64; b++) begin
            if (wmask_in[b] !== 1'b0) mem[i][b] <= 1'bx;
          end
        end
      end else begin
        for (int b = 0; b < 64; b++) begin
          if (wmask_in[b] === 1'b1) mem[waddr_in][b] <= wdata_in[b];
          else if (wmask_in[b] !== 1'b0) mem[waddr_in][b] <= 1'bx;
        end
      end
    end
  end

endmodule
