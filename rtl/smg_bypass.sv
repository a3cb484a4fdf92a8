`include "smg_assert.svh"

module smg_bypass
  import smg_pkg::*;
  import smg_exec_pkg::*;
#(
    parameter int unsigned STAGES = 2,
    parameter int unsigned SLOTS  = 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  cb_idx_t                         idx_i,
    input  word_t                           value_i,
    input  grp_wr_t [STAGES-1:0][SLOTS-1:0] src_i,
    output word_t                           value_o
);

  logic  [STAGES-1:0][SLOTS-1:0] hit;
  logic  [STAGES-1:0]            stage_hit;
  word_t [STAGES-1:0]            stage_word;
  logic  [STAGES-1:0]            take;

  // hits and per-stage data
  always_comb begin
    for (int s = 0; s < STAGES; s++) begin
      stage_word[s] = '0;
      for (int k = 0; k < SLOTS; k++) begin
        hit[s][k] = grp_hit(src_i[s][k].valid, src_i[s][k].base, src_i[s][k].lsz, idx_i);
        if (hit[s][k]) stage_word[s] |= grp_word(src_i[s][k].data, src_i[s][k].lsz, idx_i[2:0]);
      end
      stage_hit[s] = |hit[s];
    end
  end

  // youngest stage wins; stage 0 is the youngest
  always_comb begin
    logic found;
    found = 1'b0;
    for (int s = 0; s < STAGES; s++) begin
      take[s] = stage_hit[s] && !found;
      found   = found || stage_hit[s];
    end
  end

  always_comb begin
    value_o = take == '0 ? value_i : '0;
    for (int s = 0; s < STAGES; s++) begin
      if (take[s]) value_o |= stage_word[s];
    end
  end

  for (genvar s = 0; s < STAGES; s++) begin : gen_stage_check
    `SMG_ASSERT_ONEHOT0(StageHitOnehot_A, hit[s])
  end
  `SMG_ASSERT_ONEHOT0(TakeOnehot_A, take)

endmodule
