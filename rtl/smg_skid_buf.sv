`include "smg_assert.svh"

module smg_skid_buf #(
    parameter type T = logic
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       accept_i,
    input  logic       valid_i,
    output logic       ready_o,
    input  T           data_i,
    output logic       valid_o,
    input  logic       ready_i,
    output T           data_o,
    output logic [1:0] count_o
);

  logic ready_q, head_valid_q, skid_valid_q;
  logic head_valid_d, skid_valid_d;
  logic take, head_free;
  T head_q, skid_q;

  assign take = valid_i && ready_q;
  assign head_free = !head_valid_q || ready_i;

  // The skid entry fills only while the head is held, and drains into the head as it frees.
  always_comb begin
    head_valid_d = head_valid_q;
    skid_valid_d = skid_valid_q;
    if (head_free) begin
      head_valid_d = skid_valid_q || take;
      skid_valid_d = skid_valid_q && take;
    end else if (take) begin
      skid_valid_d = 1'b1;
    end
  end

  // accept_i says whether a transfer may be taken in the next cycle, so that ready_o is a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      head_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      ready_q      <= accept_i && !skid_valid_d;
      head_valid_q <= head_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  // The payload is cleared with the rest, because the slice takes its input from a port whose
  // peer is reset by the same asynchronous reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      skid_q <= '0;
    end else begin
      if (head_free) begin
        if (skid_valid_q) head_q <= skid_q;
        else if (take) head_q <= data_i;
      end
      if (take && (skid_valid_q || !head_free)) skid_q <= data_i;
    end
  end

  assign ready_o = ready_q;
  assign valid_o = head_valid_q;
  assign data_o  = head_q;
  assign count_o = {1'b0, head_valid_q} + {1'b0, skid_valid_q};

  `SMG_ASSERT(ReadyFree_A, ready_q |-> !skid_valid_q)
  `SMG_ASSERT(SkidBehindHead_A, skid_valid_q |-> head_valid_q)
  `SMG_ASSERT(NoTakeWhenFull_A, !(take && skid_valid_q && !head_free))
  `SMG_ASSERT(OutHeld_A, valid_o && !ready_i |=> valid_o && $stable(data_o))
  `SMG_ASSERT(InTaken_A, take |=> valid_o)
  `SMG_ASSERT(SkidFirst_A, valid_o && ready_i && skid_valid_q |=> data_o == $past(skid_q))
  `SMG_ASSERT_KNOWN(ReadyKnown_A, ready_o)

endmodule
