`include "smg_assert.svh"

module smg_decode
  import smg_pkg::*;
  import smg_ctrl_pkg::*;
#(
    parameter bit FPU_EN = 1'b1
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
        .FPU_EN(FPU_EN)
    ) u_slot (
        .instr_i    (line_i.instr[i]),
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
    used = '0;
    for (int i = 0; i < LINE_MAX; i++) begin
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

  // one instruction per unit, so the units' fields merge by OR
  always_comb begin
    merged = '0;
    for (int i = 0; i < LINE_MAX; i++) begin
      if (slot_valid[i]) begin
        for (int b = 0; b < 2; b++) begin
          if (slot[i].is_alu && slot[i].blk[b]) merged.alu[b] |= slot[i].alu;
          if (slot[i].is_shf && slot[i].blk[b]) merged.shf[b] |= slot[i].shf;
          if (slot[i].is_mac && slot[i].blk[b]) merged.mac[b] |= slot[i].mac;
          if (slot[i].is_agu && slot[i].unit_k == 1'(b)) merged.agu[b] |= slot[i].agu;
          if (slot[i].is_mem && slot[i].unit_k == 1'(b)) merged.mem[b] |= slot[i].mem;
        end
        if (slot[i].is_seq) merged.seq |= slot[i].seq;
      end
    end
  end

  // registers written twice
  always_comb begin
    writers   = line_writers(merged);
    dup_write = 1'b0;
    for (int a = 0; a < WR_NUM; a++) begin
      for (int b = a + 1; b < WR_NUM; b++) begin
        dup_write |= |(writers[a] & writers[b]);
      end
    end
  end

  assign illegal = no_last || immx_bad || unit_clash || slot_bad || dup_write;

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

  // a slot's own operations; its rule bits are read by the slot rules only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dec_line_t slot_ops(slot_dec_t s);
    dec_line_t l;
    l = '0;
    for (int b = 0; b < 2; b++) begin
      if (s.is_alu && s.blk[b]) l.alu[b] = s.alu;
      if (s.is_shf && s.blk[b]) l.shf[b] = s.shf;
      if (s.is_mac && s.blk[b]) l.mac[b] = s.mac;
      if (s.is_agu && s.unit_k == 1'(b)) l.agu[b] = s.agu;
      if (s.is_mem && s.unit_k == 1'(b)) l.mem[b] = s.mem;
    end
    if (s.is_seq) l.seq = s.seq;
    return l;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sources are expanded from each slot alone, so they wait neither for the merge nor for
  // the slot rules. The scoreboard ignores them on a faulting line.
  always_comb begin
    src_o = '0;
    for (int i = 0; i < LINE_MAX; i++) begin
      if (slot_valid[i]) src_o |= line_sources(slot_ops(slot[i]));
    end
  end

  `SMG_ASSERT(count_in_range,
              line_i.valid |-> (line_i.count != 3'd0 && line_i.count <= 3'(LINE_MAX)))
  `SMG_ASSERT(src_matches_merge,
              line_i.valid && !illegal && !line_i.fetch_err |-> src_o == line_sources(merged))
  `SMG_ASSERT_KNOWN(line_known, line_i.valid ? {line_i.pc, line_i.count, line_i.fetch_err} : '0)
  `SMG_ASSERT(
      ops_only_if_legal,
      dec_o.illegal |-> !(dec_o.seq.valid || |{dec_o.mem[0].valid, dec_o.mem[1].valid, dec_o.agu[0].valid, dec_o.agu[1].valid}))

endmodule
