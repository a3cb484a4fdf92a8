`include "smg_assert.svh"

module smg_exec_regfile
  import smg_pkg::*;
  import smg_exec_pkg::*;
#(
    parameter int unsigned REGS     = 64,
    parameter int unsigned RD_WORDS = 8,
    parameter int unsigned WR_PORTS = 4
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  cb_idx_t [RD_WORDS-1:0] rd_idx_i,
    output word_t   [RD_WORDS-1:0] rd_data_o,
    input  grp_wr_t [WR_PORTS-1:0] wr_i,
    input  logic                   dbg_we_i,
    input  cb_idx_t                dbg_idx_i,
    input  word_t                  dbg_wdata_i,
    output word_t                  dbg_rdata_o
);

  word_t [REGS-1:0] regs_q;
  word_t [REGS-1:0] regs_d;
  logic [REGS-1:0][WR_PORTS-1:0] hit;

  // write decode; the slot rules leave at most one port per register
  always_comb begin
    for (int r = 0; r < REGS; r++) begin
      regs_d[r] = regs_q[r];
      for (int p = 0; p < WR_PORTS; p++) begin
        hit[r][p] = grp_hit(wr_i[p].valid, wr_i[p].base, wr_i[p].lsz, cb_idx_t'(r));
        if (hit[r][p]) regs_d[r] = grp_word(wr_i[p].data, wr_i[p].lsz, 3'(r));
      end
      if (dbg_we_i && dbg_idx_i == cb_idx_t'(r)) regs_d[r] = dbg_wdata_i;
    end
  end

  // data only, no reset: the architecture leaves registers undefined
  always_ff @(posedge clk_i) begin
    regs_q <= regs_d;
  end

  // reads see a write of the same cycle
  always_comb begin
    for (int i = 0; i < RD_WORDS; i++) begin
      rd_data_o[i] = (32'(rd_idx_i[i]) < REGS) ? regs_d[rd_idx_i[i]] : '0;
    end
  end

  assign dbg_rdata_o = (32'(dbg_idx_i) < REGS) ? regs_q[dbg_idx_i] : '0;

  for (genvar r = 0; r < REGS; r++) begin : gen_reg_check
    `SMG_ASSERT_ONEHOT0(WriteOnehot_A, hit[r])
    `SMG_ASSERT(WriteKnown_A, (|hit[r]) |-> !$isunknown(regs_d[r]))
  end
  for (genvar p = 0; p < WR_PORTS; p++) begin : gen_port_check
    `SMG_ASSERT(WriteBaseAligned_A,
                wr_i[p].valid |-> (wr_i[p].base & ((cb_idx_t'(1) << wr_i[p].lsz) - 1'b1)) == '0)
    `SMG_ASSERT(WriteInRange_A, wr_i[p].valid |-> 32'(wr_i[p].base) < REGS)
  end

`ifndef SYNTHESIS
  logic [WR_PORTS-1:0] port_valid;
  for (genvar p = 0; p < WR_PORTS; p++) begin : gen_port_valid
    assign port_valid[p] = wr_i[p].valid;
  end
`endif
  `SMG_ASSERT(DebugWriteAlone_A, dbg_we_i |-> port_valid == '0 && !$isunknown(dbg_wdata_i))

endmodule
