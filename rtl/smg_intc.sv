`include "smg_assert.svh"

module smg_intc
  import smg_pkg::*;
  import smg_sys_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [   IRQ_NUM-1:0] irq_i,
    input  logic                         sr_we_i,
    input  sysreg_idx_t                  sr_idx_i,
    input  word_t                        sr_wdata_i,
    output word_t                        sr_rdata_o,
    // the reserved bits of STATUS are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t                      status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         halted_i,
    output logic                         irq_req_o,
    output logic        [ IRQ_SRC_W-1:0] irq_src_o,
    output logic        [IRQ_PRIO_W-1:0] irq_prio_o,
    input  logic                         irq_ack_i,
    input  logic        [ IRQ_SRC_W-1:0] irq_ack_src_i
);

  localparam int unsigned HALF = IRQ_NUM / 2;
  localparam int unsigned PRIO_REGS = IRQ_NUM / IRQ_PRIO_PER_REG;

  typedef logic [IRQ_NUM-1:0] src_mask_t;
  typedef logic [IRQ_PRIO_W-1:0] prio_t;
  typedef logic [IRQ_SRC_W-1:0] src_t;

  function automatic src_t lowest_set(src_mask_t mask);
    src_t index = '0;
    for (int i = IRQ_NUM - 1; i >= 0; i--) begin
      if (mask[i]) index = src_t'(i);
    end
    return index;
  endfunction

  src_mask_t level, level_prev_q, rise;
  src_mask_t enable_q, mode_d, mode_q, pend_d, pend_q;
  src_mask_t ack_clear, write_clear, pending, candidate;
  prio_t [IRQ_NUM-1:0] prio_q;

  logic intc_write, flush;
  logic [IRQ_LEVELS-1:0] prio_any_d, prio_any_q;
  src_t [IRQ_LEVELS-1:0] prio_first_d, prio_first_q;
  logic stage_fresh_q;

  logic pick_valid_d, pick_valid_q;
  src_t pick_src_d, pick_src_q;
  prio_t pick_prio_d, pick_prio_q;
  logic [IRQ_LEVELS-1:0] pick_blocked_by_d, pick_blocked_by_q;

  // input synchronizers
  smg_sync #(
      .WIDTH(IRQ_NUM)
  ) u_irq_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (irq_i),
      .q_o   (level)
  );

  assign rise = level & ~level_prev_q;

  // register writes at commit
  always_comb begin
    intc_write  = 1'b0;
    write_clear = '0;
    if (sr_we_i) begin
      unique case (sr_idx_i)
        SR_IEN0, SR_IEN1, SR_IMODE0, SR_IMODE1: intc_write = 1'b1;
        SR_IPEND0: begin
          intc_write = 1'b1;
          write_clear[HALF-1:0] = sr_wdata_i;
        end
        SR_IPEND1: begin
          intc_write = 1'b1;
          write_clear[IRQ_NUM-1:HALF] = sr_wdata_i;
        end
        default: begin
          if (sr_idx_i >= SR_IPRIO0 && sr_idx_i < SR_IPRIO0 + sysreg_idx_t'(PRIO_REGS)) begin
            intc_write = 1'b1;
          end
        end
      endcase
    end
  end

  always_comb begin
    mode_d = mode_q;
    if (sr_we_i && sr_idx_i == SR_IMODE0) mode_d[HALF-1:0] = sr_wdata_i;
    if (sr_we_i && sr_idx_i == SR_IMODE1) mode_d[IRQ_NUM-1:HALF] = sr_wdata_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
      mode_q   <= '0;
      prio_q   <= '0;
    end else begin
      mode_q <= mode_d;
      if (sr_we_i) begin
        unique case (sr_idx_i)
          SR_IEN0: enable_q[HALF-1:0] <= sr_wdata_i;
          SR_IEN1: enable_q[IRQ_NUM-1:HALF] <= sr_wdata_i;
          SR_IMODE0, SR_IMODE1: ;
          default: begin
            for (int r = 0; r < PRIO_REGS; r++) begin
              if (sr_idx_i == SR_IPRIO0 + sysreg_idx_t'(r)) begin
                for (int f = 0; f < IRQ_PRIO_PER_REG; f++) begin
                  prio_q[r*IRQ_PRIO_PER_REG+f] <= sr_wdata_i[f*IRQ_PRIO_FIELD+:IRQ_PRIO_W];
                end
              end
            end
          end
        endcase
      end
    end
  end

  // pending state
  // A source leaving edge mode drops its pending bit. A rising edge seen in the same cycle as an acknowledge or a clearing write is a new event,
  // so it sets the bit again.
  always_comb begin
    ack_clear = '0;
    if (irq_ack_i) ack_clear[irq_ack_src_i] = 1'b1;
  end

  assign pend_d = ((pend_q & ~ack_clear & ~write_clear) | rise) & mode_d;
  assign pending = (mode_q & (pend_q | rise)) | (~mode_q & level);
  assign candidate = pending & enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_prev_q <= '0;
      pend_q       <= '0;
    end else begin
      level_prev_q <= level;
      pend_q       <= pend_d;
    end
  end

  // register read
  always_comb begin
    sr_rdata_o = '0;
    unique case (sr_idx_i)
      SR_IEN0: sr_rdata_o = enable_q[HALF-1:0];
      SR_IEN1: sr_rdata_o = enable_q[IRQ_NUM-1:HALF];
      SR_IMODE0: sr_rdata_o = mode_q[HALF-1:0];
      SR_IMODE1: sr_rdata_o = mode_q[IRQ_NUM-1:HALF];
      SR_IPEND0:
      sr_rdata_o = (mode_q[HALF-1:0] & pend_q[HALF-1:0]) | (~mode_q[HALF-1:0] & level[HALF-1:0]);
      SR_IPEND1:
      sr_rdata_o = (mode_q[IRQ_NUM-1:HALF] & pend_q[IRQ_NUM-1:HALF]) |
                              (~mode_q[IRQ_NUM-1:HALF] & level[IRQ_NUM-1:HALF]);
      default: begin
        for (int r = 0; r < PRIO_REGS; r++) begin
          if (sr_idx_i == SR_IPRIO0 + sysreg_idx_t'(r)) begin
            for (int f = 0; f < IRQ_PRIO_PER_REG; f++) begin
              sr_rdata_o[f*IRQ_PRIO_FIELD+:IRQ_PRIO_W] = prio_q[r*IRQ_PRIO_PER_REG+f];
            end
          end
        end
      end
    endcase
  end

  // pick stage 1: per-priority request and lowest source
  always_comb begin
    for (int p = 0; p < IRQ_LEVELS; p++) begin
      src_mask_t at_prio;
      for (int s = 0; s < IRQ_NUM; s++) at_prio[s] = candidate[s] && prio_q[s] == prio_t'(p);
      prio_any_d[p]   = |at_prio;
      prio_first_d[p] = lowest_set(at_prio);
    end
  end

  // An acknowledge or a register write makes both pick stages stale, so the pick is dropped
  // until fresh state has passed through them.
  assign flush = irq_ack_i || intc_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_any_q    <= '0;
      stage_fresh_q <= 1'b0;
    end else begin
      prio_any_q    <= prio_any_d;
      stage_fresh_q <= !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    prio_first_q <= prio_first_d;
  end

  // pick stage 2: highest priority
  always_comb begin
    pick_prio_d = '0;
    for (int p = 0; p < IRQ_LEVELS; p++) begin
      if (prio_any_q[p]) pick_prio_d = prio_t'(p);
    end
    pick_src_d   = prio_first_q[pick_prio_d];
    pick_valid_d = |prio_any_q && stage_fresh_q && !flush;
    for (int l = 0; l < IRQ_LEVELS; l++) pick_blocked_by_d[l] = l >= int'(pick_prio_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q      <= 1'b0;
      pick_src_q        <= '0;
      pick_prio_q       <= '0;
      pick_blocked_by_q <= '0;
    end else begin
      pick_valid_q      <= pick_valid_d;
      pick_src_q        <= pick_src_d;
      pick_prio_q       <= pick_prio_d;
      pick_blocked_by_q <= pick_blocked_by_d;
    end
  end

  // qualify against committed state
  // An active level at or above the pick blocks it, which is the rule of a pick above the
  // highest set bit of ACT without an encoder on the path.
  assign irq_req_o = pick_valid_q && status_i.ie && !status_i.exc && !halted_i &&
                     !(|(status_i.act & pick_blocked_by_q));
  assign irq_src_o = pick_src_q;
  assign irq_prio_o = pick_prio_q;

  `SMG_ASSERT_KNOWN(ReqKnown_A, irq_req_o)
  `SMG_ASSERT_KNOWN(AckKnown_A, irq_ack_i)
  `SMG_ASSERT(AckSrcKnown_A, irq_ack_i |-> !$isunknown(irq_ack_src_i))
  `SMG_ASSERT(OneAckPerCycle_A, $countones(pend_q & ~pend_d & ~write_clear & mode_d) <= 1)
  `SMG_ASSERT(PickEnabled_A, pick_valid_q |-> enable_q[pick_src_q])
  `SMG_ASSERT(PickPrioCurrent_A, pick_valid_q |-> prio_q[pick_src_q] == pick_prio_q)
  `SMG_ASSERT(NoReqWhenMasked_A, !status_i.ie || status_i.exc || halted_i |-> !irq_req_o)
  `SMG_ASSERT(PendOnlyEdge_A, (pend_q & ~mode_q) == '0)
  `SMG_COVER(NestedEntry_C, irq_req_o && status_i.act != '0)

endmodule
