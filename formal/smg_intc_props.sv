`include "smg_formal.svh"

module smg_intc_props
  import smg_pkg::*;
  import smg_sys_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic        [   IRQ_NUM-1:0]                 irq_i,
    input logic                                         sr_we_i,
    input sysreg_idx_t                                  sr_idx_i,
    input word_t                                        sr_wdata_i,
    input word_t                                        sr_rdata_o,
    input status_t                                      status_i,
    input logic                                         halted_i,
    input logic                                         irq_req_o,
    input logic        [ IRQ_SRC_W-1:0]                 irq_src_o,
    input logic        [IRQ_PRIO_W-1:0]                 irq_prio_o,
    input logic                                         irq_ack_i,
    input logic        [ IRQ_SRC_W-1:0]                 irq_ack_src_i,
    // state read for the inductive step
    input logic        [   IRQ_NUM-1:0]                 level,
    input logic        [   IRQ_NUM-1:0]                 level_prev_q,
    input logic        [   IRQ_NUM-1:0]                 enable_q,
    input logic        [   IRQ_NUM-1:0]                 mode_q,
    input logic        [   IRQ_NUM-1:0]                 pend_q,
    input logic        [   IRQ_NUM-1:0][IRQ_PRIO_W-1:0] prio_q,
    input logic        [IRQ_LEVELS-1:0]                 prio_any_q,
    input logic        [IRQ_LEVELS-1:0][ IRQ_SRC_W-1:0] prio_first_q,
    input logic                                         stage_fresh_q,
    input logic                                         pick_valid_q,
    input logic        [ IRQ_SRC_W-1:0]                 pick_src_q,
    input logic        [IRQ_PRIO_W-1:0]                 pick_prio_q,
    input logic        [IRQ_LEVELS-1:0]                 pick_blocked_by_q
);

  localparam int unsigned HALF = IRQ_NUM / 2;
  localparam int unsigned PRIO_REGS = IRQ_NUM / IRQ_PRIO_PER_REG;

  typedef logic [IRQ_NUM-1:0] src_mask_t;
  typedef logic [IRQ_PRIO_W-1:0] prio_t;
  typedef logic [IRQ_SRC_W-1:0] src_t;

  `FV_RESET_START()

  // reference registers and synchronizer
  src_mask_t model_meta_q, model_level_q, model_level_prev_q;
  src_mask_t model_enable_q, model_mode_q, model_pend_q;
  prio_t [IRQ_NUM-1:0] model_prio_q;
  src_mask_t rise, model_mode_d, clear, model_pend_d, visible, candidate, model_kept_q;
  logic intc_write, flush;

  assign rise = model_level_q & ~model_level_prev_q;

  always_comb begin
    intc_write = 1'b0;
    model_mode_d = model_mode_q;
    clear = '0;
    if (sr_we_i) begin
      if (sr_idx_i == SR_IEN0 || sr_idx_i == SR_IEN1) intc_write = 1'b1;
      if (sr_idx_i == SR_IMODE0) begin
        intc_write = 1'b1;
        model_mode_d[HALF-1:0] = sr_wdata_i;
      end
      if (sr_idx_i == SR_IMODE1) begin
        intc_write = 1'b1;
        model_mode_d[IRQ_NUM-1:HALF] = sr_wdata_i;
      end
      if (sr_idx_i == SR_IPEND0) begin
        intc_write = 1'b1;
        clear[HALF-1:0] = sr_wdata_i;
      end
      if (sr_idx_i == SR_IPEND1) begin
        intc_write = 1'b1;
        clear[IRQ_NUM-1:HALF] = sr_wdata_i;
      end
      if (sr_idx_i >= SR_IPRIO0 && sr_idx_i < SR_IPRIO0 + sysreg_idx_t'(PRIO_REGS))
        intc_write = 1'b1;
    end
    if (irq_ack_i) clear[irq_ack_src_i] = 1'b1;
  end

  // an edge in the cycle of a clear is kept, leaving edge mode drops the bit
  assign model_pend_d = ((model_pend_q & ~clear) | rise) & model_mode_d;
  assign visible = (model_mode_q & model_pend_q) | (~model_mode_q & model_level_q);
  assign candidate = ((model_mode_q & (model_pend_q | rise)) | (~model_mode_q & model_level_q)) & model_enable_q;
  assign flush = irq_ack_i || intc_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_meta_q       <= '0;
      model_level_q      <= '0;
      model_level_prev_q <= '0;
      model_enable_q     <= '0;
      model_mode_q       <= '0;
      model_pend_q       <= '0;
      model_prio_q       <= '0;
      model_kept_q       <= '0;
    end else begin
      model_meta_q       <= irq_i;
      model_level_q      <= model_meta_q;
      model_level_prev_q <= model_level_q;
      model_mode_q       <= model_mode_d;
      model_pend_q       <= model_pend_d;
      model_kept_q       <= rise & model_mode_d;
      if (sr_we_i && sr_idx_i == SR_IEN0) model_enable_q[HALF-1:0] <= sr_wdata_i;
      if (sr_we_i && sr_idx_i == SR_IEN1) model_enable_q[IRQ_NUM-1:HALF] <= sr_wdata_i;
      for (int s = 0; s < IRQ_NUM; s++) begin
        if (sr_we_i && sr_idx_i == SR_IPRIO0 + sysreg_idx_t'(s / IRQ_PRIO_PER_REG)) begin
          model_prio_q[s] <= sr_wdata_i[(s%IRQ_PRIO_PER_REG)*IRQ_PRIO_FIELD+:IRQ_PRIO_W];
        end
      end
    end
  end

  // best candidate: highest priority, lowest source among equals
  logic  best_valid;
  prio_t best_prio;
  src_t  best_src;

  always_comb begin
    best_valid = 1'b0;
    best_prio  = '0;
    best_src   = '0;
    for (int s = IRQ_NUM - 1; s >= 0; s--) begin
      if (candidate[s] && (!best_valid || model_prio_q[s] >= best_prio)) begin
        best_valid = 1'b1;
        best_prio  = model_prio_q[s];
        best_src   = src_t'(s);
      end
    end
  end

  // the pick is registered twice, and a flush in either cycle drops it, as does reset
  logic [1:0] best_valid_q, flush_q;
  prio_t [1:0] best_prio_q;
  src_t  [1:0] best_src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= '0;
      best_prio_q  <= '0;
      best_src_q   <= '0;
      flush_q      <= '1;
    end else begin
      best_valid_q <= {best_valid_q[0], best_valid};
      best_prio_q  <= {best_prio_q[0], best_prio};
      best_src_q   <= {best_src_q[0], best_src};
      flush_q      <= {flush_q[0], flush};
    end
  end

  // current level from STATUS.ACT, none when it is zero
  logic  level_active;
  prio_t current_level;

  always_comb begin
    level_active  = |status_i.act;
    current_level = '0;
    for (int l = 0; l < IRQ_LEVELS; l++) begin
      if (status_i.act[l]) current_level = prio_t'(l);
    end
  end

  logic may_take, above_level;
  assign may_take = status_i.ie && !status_i.exc && !halted_i;
  assign above_level = !level_active || best_prio_q[1] > current_level;

  // controller state against the model, which makes the proof inductive
  prio_t any_top;
  always_comb begin
    any_top = '0;
    for (int p = 0; p < IRQ_LEVELS; p++) if (prio_any_q[p]) any_top = prio_t'(p);
  end

  logic [IRQ_LEVELS-1:0] blocked;
  always_comb begin
    for (int l = 0; l < IRQ_LEVELS; l++) blocked[l] = l >= int'(pick_prio_q);
  end

  `FV_ASSERT(
      RegistersMatch_P,
      u_irq_sync.meta_q == model_meta_q && level == model_level_q && level_prev_q == model_level_prev_q && enable_q == model_enable_q && mode_q == model_mode_q && pend_q == model_pend_q && prio_q == model_prio_q && (model_pend_q & ~model_mode_q) == '0)
  `FV_ASSERT(
      PipelineMatches_P,
      stage_fresh_q == !flush_q[0] && (|prio_any_q) == best_valid_q[0] && (!best_valid_q[0] || (any_top == best_prio_q[0] && prio_first_q[any_top] == best_src_q[0])) && pick_valid_q == (best_valid_q[1] && flush_q == '0) && (!pick_valid_q || (pick_src_q == best_src_q[1] && pick_prio_q == best_prio_q[1])) && (!pick_valid_q || pick_blocked_by_q == blocked))

  // the pick
  `FV_ASSERT(
      PickIsBest_P,
      !irq_req_o || (best_valid_q[1] && flush_q == '0 && irq_src_o == best_src_q[1] && irq_prio_o == best_prio_q[1]))
  `FV_ASSERT(PickQualified_P, !irq_req_o || (may_take && above_level))
  `FV_ASSERT(PickTaken_P,
             !(best_valid_q[1] && flush_q == '0 && may_take && above_level) || irq_req_o)

  // pending bits as software reads them, and edges never lost
  word_t kept_word;
  always_comb begin
    kept_word = '0;
    if (sr_idx_i == SR_IPEND0) kept_word = model_kept_q[HALF-1:0];
    if (sr_idx_i == SR_IPEND1) kept_word = model_kept_q[IRQ_NUM-1:HALF];
  end

  `FV_ASSERT(PendRead0_P, sr_idx_i != SR_IPEND0 || sr_rdata_o == visible[HALF-1:0])
  `FV_ASSERT(PendRead1_P, sr_idx_i != SR_IPEND1 || sr_rdata_o == visible[IRQ_NUM-1:HALF])
`ifdef FORMAL
  `FV_ASSERT(EdgeKept_P, (sr_rdata_o & kept_word) == kept_word)
`else
  EdgeKept_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 $past(
      rise & model_mode_d
  ) != '0 |-> (sr_rdata_o & kept_word) == kept_word)
  else $error("property %m failed");
`endif

  // register read back
  word_t prio_word;
  always_comb begin
    prio_word = '0;
    for (int s = 0; s < IRQ_NUM; s++) begin
      if (sr_idx_i == SR_IPRIO0 + sysreg_idx_t'(s / IRQ_PRIO_PER_REG)) begin
        prio_word[(s%IRQ_PRIO_PER_REG)*IRQ_PRIO_FIELD+:IRQ_PRIO_W] = model_prio_q[s];
      end
    end
  end

  `FV_ASSERT(
      EnableRead_P,
      (sr_idx_i != SR_IEN0 || sr_rdata_o == model_enable_q[HALF-1:0]) && (sr_idx_i != SR_IEN1 || sr_rdata_o == model_enable_q[IRQ_NUM-1:HALF]))
  `FV_ASSERT(
      ModeRead_P,
      (sr_idx_i != SR_IMODE0 || sr_rdata_o == model_mode_q[HALF-1:0]) && (sr_idx_i != SR_IMODE1 || sr_rdata_o == model_mode_q[IRQ_NUM-1:HALF]))
  `FV_ASSERT(
      PrioRead_P,
      !(sr_idx_i >= SR_IPRIO0 && sr_idx_i < SR_IPRIO0 + sysreg_idx_t'(PRIO_REGS)) || sr_rdata_o == prio_word)

endmodule
