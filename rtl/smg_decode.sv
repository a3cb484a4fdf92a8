`include "smg_assert.svh"

module smg_decode
  import smg_pkg::*;
  import smg_ctrl_pkg::*;
#(
    parameter bit          FPU_EN = 1'b1,
    parameter int unsigned BLOCKS = 2
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  fetch_line_t line_i,
    output dec_line_t   dec_o,
    output sb_mask_t    src_o
);

  slot_dec_t [LINE_MAX-1:0] slot;
  logic [LINE_MAX-1:0] slot_valid;
  logic [LINE_MAX-1:0] ext_valid;
  logic [LINE_MAX-1:0][27:0] ext_hi;
  logic [LINE_MAX-1:0][1:0] pair_field;

  // Pair fields come from the first word alone, so they settle beside the slot decode rather
  // than behind it, and the source masks do not wait for a decoded prefix.
  if (BLOCKS == 4) begin : g_pair
    logic pair_line;

    assign pair_line = (line_i.instr[0][30:28] == 3'(CLS_SEQ)) &&
        (line_i.instr[0][27:24] == 4'(SEQ_PAIR));
    assign pair_field[0] = 2'd0;
    for (genvar k = 1; k < LINE_MAX; k++) begin : g_field
      assign pair_field[k] = pair_line ? line_i.instr[0][2*k-1-:2] : 2'd0;
    end
  end else begin : g_no_pair
    assign pair_field = '0;
  end

  // slots and immediate extension
  for (genvar i = 0; i < LINE_MAX; i++) begin : g_slot
    assign slot_valid[i] = (3'(i) < line_i.count);

    if (i == 0) begin : g_first
      assign ext_valid[i] = 1'b0;
      assign ext_hi[i] = '0;
    end else begin : g_next
      assign ext_valid[i] = (line_i.instr[i-1][30:28] == 3'(CLS_IMMX));
      assign ext_hi[i] = line_i.instr[i-1][27:0];
    end

    smg_decode_slot #(
        .FPU_EN(FPU_EN),
        .BLOCKS(BLOCKS)
    ) u_slot (
        .instr_i    (line_i.instr[i]),
        .pair_i     (pair_field[i]),
        .ext_valid_i(ext_valid[i]),
        .ext_hi_i   (ext_hi[i]),
        .pc_i       (line_i.pc),
        .slot_o     (slot[i])
    );
  end

  // slot rules
  logic no_last;
  logic immx_bad;
  logic unit_clash;
  logic slot_bad;
  logic dup_write;
  logic pair_rule_bad;
  logic illegal;
  dec_line_t merged;
  sb_writers_t writers;

  always_comb begin
    logic [1:0] last_idx;
    unit_vec_t used;

    last_idx = 2'(line_i.count - 3'd1);
    no_last = (line_i.count == 3'd0) || (line_i.count > 3'(LINE_MAX)) ||
        !line_i.instr[last_idx][INSTR_LAST_BIT];

    immx_bad = 1'b0;
    slot_bad = 1'b0;
    unit_clash = 1'b0;
    pair_rule_bad = 1'b0;
    used = '0;
    for (int i = 0; i < LINE_MAX; i++) begin
      if (i > 0 && slot_valid[i] && slot[i].is_pair) pair_rule_bad = 1'b1;
      if (!slot_valid[i] && pair_field[i] != 2'd0) pair_rule_bad = 1'b1;
      if (slot_valid[i]) begin
        slot_bad |= slot[i].illegal;
        unit_clash |= |(used & slot[i].unit_use);
        used |= slot[i].unit_use;
        if (slot[i].immx) begin
          if (i == LINE_MAX - 1) immx_bad = 1'b1;
          else if (!slot_valid[i+1] || !slot[i+1].has_imm) immx_bad = 1'b1;
        end
      end
    end
  end

  // a slot's own operations; its rule bits are read by the slot rules only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dec_line_t slot_ops(slot_dec_t s);
    dec_line_t l;
    l = '0;
    for (int b = 0; b < 2; b++) begin
      if (s.is_alu && s.blocks[b]) l.alu[b] = s.alu;
      if (s.is_shf && s.blocks[b]) l.shf[b] = s.shf;
      if (s.is_mac && s.blocks[b]) l.mac[b] = s.mac;
      if (BLOCKS == 4 && s.is_alu && s.blocks[2+b]) l.pair1.alu[b] = s.alu;
      if (BLOCKS == 4 && s.is_shf && s.blocks[2+b]) l.pair1.shf[b] = s.shf;
      if (BLOCKS == 4 && s.is_mac && s.blocks[2+b]) l.pair1.mac[b] = s.mac;
      if (s.is_agu && s.unit_k == 1'(b)) l.agu[b] = s.agu;
      if (s.is_mem && s.unit_k == 1'(b)) begin
        l.mem[b] = s.mem;
        l.mem_pair[b] = s.mem_pair;
      end
    end
    if (s.is_seq) l.seq = s.seq;
    return l;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // one instruction per unit, so the units' fields merge by OR
  always_comb begin
    merged = '0;
    for (int i = 0; i < LINE_MAX; i++) begin
      if (slot_valid[i]) merged |= slot_ops(slot[i]);
    end
  end

  // registers written twice
  always_comb begin
    writers   = line_writers(merged, BLOCKS == 4);
    dup_write = 1'b0;
    for (int a = 0; a < WR_NUM; a++) begin
      for (int b = a + 1; b < WR_NUM; b++) begin
        dup_write |= |(writers[a] & writers[b]);
      end
    end
  end

  assign illegal = no_last || immx_bad || unit_clash || slot_bad || dup_write || pair_rule_bad;

  // a faulting line carries no operations
  always_comb begin
    dec_o = '0;
    if (!illegal && !line_i.fetch_err) begin
      dec_o.alu = merged.alu;
      dec_o.shf = merged.shf;
      dec_o.mac = merged.mac;
      dec_o.agu = merged.agu;
      dec_o.mem = merged.mem;
      dec_o.seq = merged.seq;
      dec_o.mem_pair = merged.mem_pair;
      dec_o.pair1 = merged.pair1;
    end
    dec_o.valid = line_i.valid;
    dec_o.pc = line_i.pc;
    dec_o.npc_seq = line_i.pc + {27'd0, line_i.count, 2'b00};
    dec_o.pred_npc = line_i.pred_npc;
    dec_o.pred_taken = line_i.pred_taken;
    dec_o.pred_loop = line_i.pred_loop;
    dec_o.btb = line_i.btb;
    dec_o.count = line_i.count;
    dec_o.illegal = illegal && !line_i.fetch_err;
    dec_o.fetch_err = line_i.fetch_err;
  end

  // Sources are expanded from each slot alone, so they wait neither for the merge nor for
  // the slot rules. The scoreboard ignores them on a faulting line.
  always_comb begin
    src_o = '0;
    for (int i = 0; i < LINE_MAX; i++) begin
      if (slot_valid[i]) src_o |= line_sources(slot_ops(slot[i]), BLOCKS == 4);
    end
  end

  `SMG_ASSERT_STATIC(blocks_supported, BLOCKS == 2 || BLOCKS == 4)
  `SMG_ASSERT(no_pair_ops_in_two_blocks, BLOCKS == 4 || dec_o.pair1 == '0)
  `SMG_ASSERT(count_in_range,
              line_i.valid |-> (line_i.count != 3'd0 && line_i.count <= 3'(LINE_MAX)))
  `SMG_ASSERT(src_matches_merge,
              line_i.valid && !illegal && !line_i.fetch_err |-> src_o == line_sources(merged,
                                                                                      BLOCKS == 4))
  `SMG_ASSERT_KNOWN(line_known, line_i.valid ? {line_i.pc, line_i.count, line_i.fetch_err} : '0)
  `SMG_ASSERT(
      ops_only_if_legal,
      dec_o.illegal |-> !(dec_o.seq.valid || |{dec_o.mem[0].valid, dec_o.mem[1].valid, dec_o.agu[0].valid, dec_o.agu[1].valid}))

endmodule
