`include "smg_assert.svh"

module smg_dispatch
  import smg_pkg::*;
  import smg_ctrl_pkg::*;
#(
    parameter int unsigned BLOCKS = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  pipe_ctrl_t       ctrl_i,
    input  logic             de_valid_i,
    input  dec_line_t        de_line_i,
    input  sb_mask_t         de_src_i,
    output logic             de_ready_o,
    input  logic             flush_i,
    input  logic             hold_i,
    input  logic       [1:0] e2_uncached_i,
    output dec_line_t        is_line_o,
    output logic             is_issue_o,
    output logic             is_stall_o,
    output logic             stall_il_o
);

  dec_line_t is_line_q;
  sb_mask_t  is_src_q;
  logic      is_valid_q;
  logic      sb_ready;
  logic      e1_adv;

  assign e1_adv = !ctrl_i.freeze && !ctrl_i.e2_wait;

  // issue into E1
  assign is_issue_o = is_valid_q && sb_ready && e1_adv && !hold_i && !flush_i;
  assign is_stall_o = e1_adv && !is_issue_o;
  assign stall_il_o = is_valid_q && !sb_ready && e1_adv && !hold_i && !flush_i;
  assign de_ready_o = !is_valid_q || is_issue_o || flush_i;

  // IS line register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_valid_q <= 1'b0;
    end else if (flush_i) begin
      is_valid_q <= 1'b0;
    end else if (de_ready_o) begin
      is_valid_q <= de_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (de_ready_o && de_valid_i) begin
      is_line_q <= de_line_i;
      is_src_q  <= de_src_i;
    end
  end

  // The two-block build drives the fields of pair 1 as constants, so their flip-flops have no
  // reader and the build keeps no Z or W state.
  always_comb begin
    is_line_o = is_line_q;
    is_line_o.valid = is_valid_q;
    if (BLOCKS == 2) begin
      is_line_o.pair1 = '0;
      is_line_o.seq.cond_pair = 1'b0;
      for (int p = 0; p < 2; p++) begin
        is_line_o.mem_pair[p].pair = 2'd0;
        is_line_o.mem_pair[p].blocks[3:2] = 2'b00;
      end
    end
  end

  smg_scoreboard #(
      .BLOCKS(BLOCKS)
  ) u_scoreboard (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (ctrl_i),
      .is_issue_i   (is_issue_o),
      .is_line_i    (is_line_o),
      .is_src_i     (is_src_q),
      .e2_uncached_i(e2_uncached_i),
      .ready_o      (sb_ready)
  );

  `SMG_ASSERT_STATIC(blocks_supported, BLOCKS == 2 || BLOCKS == 4)
  `SMG_ASSERT(no_issue_while_interlocked, is_issue_o |-> sb_ready)
  `SMG_ASSERT(no_issue_on_flush, flush_i |-> !is_issue_o)
  `SMG_ASSERT_KNOWN(is_line_known, is_valid_q ? {is_line_q.pc, is_line_q.count} : '0)

endmodule
