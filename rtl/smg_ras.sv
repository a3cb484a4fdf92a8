`include "smg_assert.svh"

module smg_ras
  import smg_pkg::*;
  import smg_fetch_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   push_i,
    input  waddr_t push_addr_i,
    input  logic   pop_i,
    output waddr_t top_o,
    input  logic   e1_push_i,
    input  waddr_t e1_push_addr_i,
    input  logic   e1_pop_i,
    input  logic   e1_restore_i,
    input  logic   commit_push_i,
    input  waddr_t commit_push_addr_i,
    input  logic   commit_pop_i,
    input  logic   e4_restore_i
);

  typedef logic [RAS_PTR_W-1:0] ras_ptr_t;
  // speculative stack of fetch, the copy advanced from E1 and the committed copy
  waddr_t [RAS_DEPTH-1:0] spec_q, spec_d;
  waddr_t [RAS_DEPTH-1:0] e1_q, e1_d;
  waddr_t [RAS_DEPTH-1:0] commit_q, commit_d;
  ras_ptr_t spec_ptr_q, spec_ptr_d;
  ras_ptr_t e1_ptr_q, e1_ptr_d;
  ras_ptr_t commit_ptr_q, commit_ptr_d;

  assign top_o = spec_q[spec_ptr_q];

  // overflow overwrites the oldest entry and underflow wraps
  always_comb begin
    commit_d = commit_q;
    commit_ptr_d = commit_ptr_q;
    if (commit_push_i) begin
      commit_ptr_d = commit_ptr_q + ras_ptr_t'(1);
      commit_d[commit_ptr_d] = commit_push_addr_i;
    end else if (commit_pop_i) begin
      commit_ptr_d = commit_ptr_q - ras_ptr_t'(1);
    end
  end

  // a flush from E4 discards every line past commit, so both copies restart from the committed one
  always_comb begin
    e1_d = e1_q;
    e1_ptr_d = e1_ptr_q;
    if (e4_restore_i) begin
      e1_d = commit_d;
      e1_ptr_d = commit_ptr_d;
    end else if (e1_push_i) begin
      e1_ptr_d = e1_ptr_q + ras_ptr_t'(1);
      e1_d[e1_ptr_d] = e1_push_addr_i;
    end else if (e1_pop_i) begin
      e1_ptr_d = e1_ptr_q - ras_ptr_t'(1);
    end
  end

  always_comb begin
    spec_d = spec_q;
    spec_ptr_d = spec_ptr_q;
    if (e4_restore_i || e1_restore_i) begin
      spec_d = e1_d;
      spec_ptr_d = e1_ptr_d;
    end else if (push_i) begin
      spec_ptr_d = spec_ptr_q + ras_ptr_t'(1);
      spec_d[spec_ptr_d] = push_addr_i;
    end else if (pop_i) begin
      spec_ptr_d = spec_ptr_q - ras_ptr_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q <= '0;
      spec_ptr_q <= '0;
      e1_q <= '0;
      e1_ptr_q <= '0;
      commit_q <= '0;
      commit_ptr_q <= '0;
    end else begin
      spec_q <= spec_d;
      spec_ptr_q <= spec_ptr_d;
      e1_q <= e1_d;
      e1_ptr_q <= e1_ptr_d;
      commit_q <= commit_d;
      commit_ptr_q <= commit_ptr_d;
    end
  end

  `SMG_ASSERT(PushPopExclusive_A, !(push_i && pop_i))
  `SMG_ASSERT(E1PushPopExclusive_A, !(e1_push_i && e1_pop_i))
  `SMG_ASSERT(CommitPushPopExclusive_A, !(commit_push_i && commit_pop_i))
  `SMG_ASSERT(NoE1UpdateOnE4Flush_A, e4_restore_i |-> !(e1_push_i || e1_pop_i))
  `SMG_ASSERT_KNOWN(TopKnown_A, top_o)

endmodule
