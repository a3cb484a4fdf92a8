`include "smg_assert.svh"

module smg_mem_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4,
    parameter bit CLEAR_ENTRIES = 1'b0,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          push_i,
    input  T              data_i,
    input  logic          pop_i,
    output T              data_o,
    output logic          empty_o,
    output logic [CW-1:0] count_o
);

  T entry_q[DEPTH];
  logic [AW-1:0] rd_q, wr_q;
  logic [CW-1:0] count_q;

  function automatic logic [AW-1:0] next_ptr(logic [AW-1:0] ptr);
    return (ptr == AW'(DEPTH - 1)) ? '0 : ptr + AW'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q    <= '0;
      wr_q    <= '0;
      count_q <= '0;
    end else begin
      if (push_i) wr_q <= next_ptr(wr_q);
      if (pop_i) rd_q <= next_ptr(rd_q);
      count_q <= count_q + CW'(push_i) - CW'(pop_i);
    end
  end

  if (CLEAR_ENTRIES) begin : g_clear
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < DEPTH; i++) entry_q[i] <= '0;
      end else if (push_i) begin
        entry_q[wr_q] <= data_i;
      end
    end
  end else begin : g_keep
    always_ff @(posedge clk_i) begin
      if (push_i) entry_q[wr_q] <= data_i;
    end
  end

  // read pointers past DEPTH never occur; the guard keeps the read in range
  assign data_o  = (32'(rd_q) < DEPTH) ? entry_q[rd_q] : entry_q[0];
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  `SMG_ASSERT(NoOverflow_A, push_i |-> (count_q != CW'(DEPTH)) || pop_i)
  `SMG_ASSERT(NoUnderflow_A, pop_i |-> !empty_o)

endmodule
