`include "smg_assert.svh"

module smg_scoreboard
  import smg_pkg::*;
  import smg_ctrl_pkg::*;
#(
    parameter int unsigned BLOCKS = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pipe_ctrl_t       ctrl_i,         // not is_stall or commit
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             is_issue_i,
    input  dec_line_t        is_line_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sb_mask_t         is_src_i,       // entries of Z and W in the four-block build only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [1:0] e2_uncached_i,
    output logic             ready_o
);

  localparam int unsigned REGS = sb_regs(BLOCKS);

  typedef logic [REGS-1:0] busy_t;

  // youngest producers by stage
  // A producer in E4 commits in the cycle its reader enters E1, so E4 is not kept.
  busy_t e1_wr_q, e1_agu_q, e1_ld0_q, e1_ld1_q, e1_long_q;
  busy_t e2_wr_q, e2_ld0_q, e2_ld1_q, e2_long_q;
  busy_t e3_long_q;
  busy_t busy;
  /* verilator lint_off UNUSEDSIGNAL */
  sb_dst_t line_dst_full;  // entries of Z and W in the four-block build only
  /* verilator lint_on UNUSEDSIGNAL */
  struct packed {
    busy_t agu;
    busy_t alu;
    busy_t ld0;
    busy_t ld1;
    busy_t long_lat;
  } is_dst;
  logic e1_adv;

  assign e1_adv = !ctrl_i.freeze && !ctrl_i.e2_wait;
  assign line_dst_full = line_dst(is_line_i, BLOCKS == 4);
  assign is_dst = '{
          agu: line_dst_full.agu[REGS-1:0],
          alu: line_dst_full.alu[REGS-1:0],
          ld0: line_dst_full.ld0[REGS-1:0],
          ld1: line_dst_full.ld1[REGS-1:0],
          long_lat: line_dst_full.long_lat[REGS-1:0]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_wr_q   <= '0;
      e1_agu_q  <= '0;
      e1_ld0_q  <= '0;
      e1_ld1_q  <= '0;
      e1_long_q <= '0;
    end else if (e1_adv) begin
      if (is_issue_i) begin
        e1_wr_q   <= is_dst.agu | is_dst.alu | is_dst.ld0 | is_dst.ld1 | is_dst.long_lat;
        e1_agu_q  <= is_dst.agu;
        e1_ld0_q  <= is_dst.ld0;
        e1_ld1_q  <= is_dst.ld1;
        e1_long_q <= is_dst.long_lat;
      end else begin
        e1_wr_q   <= '0;
        e1_agu_q  <= '0;
        e1_ld0_q  <= '0;
        e1_ld1_q  <= '0;
        e1_long_q <= '0;
      end
    end else if (ctrl_i.kill[0]) begin
      e1_wr_q   <= '0;
      e1_agu_q  <= '0;
      e1_ld0_q  <= '0;
      e1_ld1_q  <= '0;
      e1_long_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_wr_q   <= '0;
      e2_ld0_q  <= '0;
      e2_ld1_q  <= '0;
      e2_long_q <= '0;
    end else if (e1_adv && !ctrl_i.kill[0]) begin
      e2_wr_q   <= e1_wr_q;
      e2_ld0_q  <= e1_ld0_q;
      e2_ld1_q  <= e1_ld1_q;
      e2_long_q <= e1_long_q;
    end else if (e1_adv || ctrl_i.kill[1]) begin
      e2_wr_q   <= '0;
      e2_ld0_q  <= '0;
      e2_ld1_q  <= '0;
      e2_long_q <= '0;
    end
  end

  // an external load is ready only at commit, known from E2 on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_long_q <= '0;
    end else if (!ctrl_i.freeze) begin
      if (e1_adv && !ctrl_i.kill[1]) begin
        e3_long_q <= e2_long_q | (e2_uncached_i[0] ? e2_ld0_q : '0) |
            (e2_uncached_i[1] ? e2_ld1_q : '0);
      end else begin
        e3_long_q <= '0;
      end
    end else if (ctrl_i.kill[2]) begin
      e3_long_q <= '0;
    end
  end

  // readiness by the position of the youngest producer
  always_comb begin
    busy = (e1_wr_q & ~e1_agu_q) | (~e1_wr_q & e2_wr_q & (e2_ld0_q | e2_ld1_q | e2_long_q)) |
        (~e1_wr_q & ~e2_wr_q & e3_long_q);
  end

  // a faulting line reads nothing, and its sources are not cleared in decode
  assign ready_o = is_line_i.illegal || is_line_i.fetch_err || ~|(is_src_i[REGS-1:0] & busy);

  `SMG_ASSERT_STATIC(blocks_supported, BLOCKS == 2 || BLOCKS == 4)
  `SMG_ASSERT(
      no_pair1_writes_in_two_blocks,
      BLOCKS == 4 || !is_issue_i || (line_dst_full.alu | line_dst_full.long_lat | line_dst_full.ld0 | line_dst_full.ld1) >> SB_REGS_TWO == '0)
  `SMG_ASSERT(issue_only_when_ready, is_issue_i |-> ready_o)
  `SMG_ASSERT(issue_only_when_e1_moves, is_issue_i |-> e1_adv)
  `SMG_ASSERT(e1_classes_disjoint, (e1_agu_q & (e1_ld0_q | e1_ld1_q | e1_long_q)) == '0)
  `SMG_ASSERT(e1_classes_within_writes,
              ((e1_agu_q | e1_ld0_q | e1_ld1_q | e1_long_q) & ~e1_wr_q) == '0)

endmodule
