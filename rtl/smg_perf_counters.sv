`include "smg_assert.svh"

module smg_perf_counters
  import smg_pkg::*;
  import smg_sys_pkg::*;
#(
    parameter int unsigned BLOCKS = 2
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                count_en_i,
    input  logic                                ev_line_i,
    input  logic        [                  2:0] ev_instrs_i,
    input  logic                                ev_stall_il_i,
    input  logic                                ev_stall_wait_i,
    input  logic                                ev_stall_frz_i,
    input  logic                                ev_bank_dma_i,
    input  logic                                ev_mispred_i,
    input  logic        [fma_ops_w(BLOCKS)-1:0] ev_fma_ops_i,
    input  logic        [mac_ops_w(BLOCKS)-1:0] ev_mac_ops_i,
    input  logic        [mac_ops_w(BLOCKS)-1:0] ev_hfma_ops_i,
    input  logic                                ev_refill_i,
    input  logic                                sr_we_i,
    input  sysreg_idx_t                         sr_idx_i,
    input  word_t                               sr_wdata_i,
    output word_t                               sr_rdata_o,
    output word_t       [         PERF_NUM-1:0] counters_o
);

  localparam int unsigned SLOT_W = $clog2(PERF_SLOTS);

  word_t [PERF_SLOTS-1:0] count_d, count_q, shown;
  word_t [PERF_SLOTS-1:0] pending;
  logic [PERF_SLOTS-1:0] slot_we, written_q;
  logic cycle_carry;
  logic hi_hold_d, hi_hold_q;
  word_t                         hi_value_q;

  // Events are registered before they are added, to keep the late ones off the adders. A
  // counter reads as its register plus the event still pending, which is the value it would
  // have had without the register, and the pending event of a cycle that wrote it is dropped.
  logic                          line_q;
  logic  [                  2:0] instrs_q;
  logic                          stall_il_q;
  logic                          stall_wait_q;
  logic                          stall_frz_q;
  logic                          bank_dma_q;
  logic                          mispred_q;
  logic  [fma_ops_w(BLOCKS)-1:0] fma_ops_q;
  logic  [mac_ops_w(BLOCKS)-1:0] mac_ops_q;
  logic  [mac_ops_w(BLOCKS)-1:0] hfma_ops_q;
  logic                          refill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q       <= 1'b0;
      instrs_q     <= '0;
      stall_il_q   <= 1'b0;
      stall_wait_q <= 1'b0;
      stall_frz_q  <= 1'b0;
      bank_dma_q   <= 1'b0;
      mispred_q    <= 1'b0;
      fma_ops_q    <= '0;
      mac_ops_q    <= '0;
      hfma_ops_q   <= '0;
      refill_q     <= 1'b0;
      written_q    <= '0;
    end else begin
      line_q       <= count_en_i && ev_line_i;
      instrs_q     <= count_en_i ? ev_instrs_i : '0;
      stall_il_q   <= count_en_i && ev_stall_il_i;
      stall_wait_q <= count_en_i && ev_stall_wait_i;
      stall_frz_q  <= count_en_i && ev_stall_frz_i;
      bank_dma_q   <= count_en_i && ev_bank_dma_i;
      mispred_q    <= count_en_i && ev_mispred_i;
      fma_ops_q    <= count_en_i ? ev_fma_ops_i : '0;
      mac_ops_q    <= count_en_i ? ev_mac_ops_i : '0;
      hfma_ops_q   <= count_en_i ? ev_hfma_ops_i : '0;
      refill_q     <= count_en_i && ev_refill_i;
      written_q    <= slot_we;
    end
  end

  // events of the last cycle
  always_comb begin
    pending = '0;
    pending[PERF_LINES] = word_t'(line_q);
    pending[PERF_INSTRS] = word_t'(instrs_q);
    pending[PERF_STALL_IL] = word_t'(stall_il_q);
    pending[PERF_STALL_WAIT] = word_t'(stall_wait_q);
    pending[PERF_STALL_FRZ] = word_t'(stall_frz_q);
    pending[PERF_BANK_DMA] = word_t'(bank_dma_q);
    pending[PERF_MISPRED] = word_t'(mispred_q);
    pending[PERF_FMA_OPS] = word_t'(fma_ops_q);
    pending[PERF_MAC_OPS] = word_t'(mac_ops_q);
    pending[PERF_HFMA_OPS] = word_t'(hfma_ops_q);
    pending[PERF_DC_REFILL] = word_t'(refill_q);
    for (int i = 0; i < PERF_SLOTS; i++) begin
      if (written_q[i]) pending[i] = '0;
    end
  end

  always_comb begin
    for (int i = 0; i < PERF_SLOTS; i++) shown[i] = count_q[i] + pending[i];
  end

  always_comb begin
    slot_we = '0;
    for (int i = 0; i < PERF_SLOTS; i++) begin
      slot_we[i] = sr_we_i && sr_idx_i == SR_CYCLE_LO + sysreg_idx_t'(i);
    end
  end

  assign cycle_carry = count_en_i && count_q[PERF_CYCLE_LO] == '1;

  // A write of CYCLE_HI waits in a holding register and replaces the high half at the next
  // carry out of CYCLE_LO, so the two halves never tear while the low half runs.
  assign hi_hold_d   = slot_we[PERF_CYCLE_HI] || (hi_hold_q && !cycle_carry);

  always_comb begin
    count_d = shown;
    if (count_en_i) count_d[PERF_CYCLE_LO] = count_q[PERF_CYCLE_LO] + 32'd1;
    if (cycle_carry) begin
      count_d[PERF_CYCLE_HI] = hi_hold_q ? hi_value_q : count_q[PERF_CYCLE_HI] + 32'd1;
    end

    // a write wins over the count of its own cycle
    for (int i = 0; i < PERF_SLOTS; i++) begin
      if (slot_we[i] && SLOT_W'(i) != SLOT_W'(PERF_CYCLE_HI)) count_d[i] = sr_wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      hi_hold_q <= 1'b0;
    end else begin
      count_q   <= count_d;
      hi_hold_q <= hi_hold_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_we[PERF_CYCLE_HI]) hi_value_q <= sr_wdata_i;
  end

  always_comb begin
    sr_rdata_o = '0;
    for (int i = 0; i < PERF_SLOTS; i++) begin
      if (sr_idx_i == SR_CYCLE_LO + sysreg_idx_t'(i)) sr_rdata_o = shown[i];
    end
  end

  assign counters_o = shown[PERF_NUM-1:0];

  `SMG_ASSERT_STATIC(SlotOrder_S, SR_MAC_OPS == SR_CYCLE_LO + sysreg_idx_t'(PERF_MAC_OPS))
  `SMG_ASSERT_STATIC(LastSlot_S, SR_HFMA_OPS == SR_CYCLE_LO + sysreg_idx_t'(PERF_NUM - 1))
  `SMG_ASSERT_STATIC(RefillSlot_S, SR_DC_REFILL == SR_CYCLE_LO + sysreg_idx_t'(PERF_DC_REFILL))
  `SMG_ASSERT_KNOWN(CountKnown_A, shown)
  `SMG_ASSERT(HaltedFrozen_A, !count_en_i && !sr_we_i |=> $stable(shown))
  `SMG_ASSERT(OneWrite_A, $onehot0(slot_we))
  `SMG_ASSERT(FmaOpsBound_A, 32'(ev_fma_ops_i) <= 4 * BLOCKS)
  `SMG_ASSERT(MacOpsBound_A, 32'(ev_mac_ops_i) <= 8 * BLOCKS && 32'(ev_hfma_ops_i) <= 8 * BLOCKS)
  `SMG_ASSERT_STATIC(BlocksLegal_S, BLOCKS == 2 || BLOCKS == 4)

endmodule
