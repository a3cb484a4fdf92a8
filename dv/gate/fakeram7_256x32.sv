module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  localparam int unsigned Words = 256;

  logic [31:0] mem[Words];

  // read before write; the output is undefined in a cycle without an access
  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else if ($isunknown({ce_in, addr_in})) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int i = 0; i < Words; i++) mem[i] <= 'x;
      end
    end else begin
      rd_out <= mem[addr_in];
      if (we_in === 1'b1) mem[addr_in] <= wd_in;
      else if (we_in !== 1'b0) mem[addr_in] <= 'x;
    end
  end

endmodule
