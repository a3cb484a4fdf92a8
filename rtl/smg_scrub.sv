`include "smg_assert.svh"

module smg_scrub
  import smg_pkg::*;
  import smg_mem_pkg::*;
#(
    parameter int unsigned DMEM_ROWS = HB_ROWS
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  ecc_ctrl_t                  ecc_ctrl_i,
    input  logic                       init_start_i,
    output logic                       init_busy_o,
    input  ecc_rep_t                   rep_i,
    input  ecc_rep_t                   dma_rep_i,
    input  ecc_rep_t                   patrol_rep_i,
    input  hb_vec_t                    lock_i,
    input  hb_vec_t                    gnt_i,
    input  hb_vec_t                    sweep_gnt_i,
    output hb_vec_t                    req_o,
    output hb_vec_t                    repair_o,
    output hb_vec_t                    expired_o,
    output row_t      [HALF_BANKS-1:0] row_o,
    output hb_vec_t                    sweep_req_o,
    output row_t      [HALF_BANKS-1:0] sweep_row_o,
    output logic                       sweep_pend_o
);

  localparam int unsigned ROW_AW = $clog2(DMEM_ROWS);
  localparam int unsigned TIMER_W = 16;

  typedef logic [TIMER_W-1:0] timer_t;

  // interval, clamped to the range that ECCCTL stores
  logic [4:0] ilog;
  timer_t slot_len, expire_len;

  always_comb begin
    ilog = ecc_ctrl_i.ilog;
    if (ilog < 5'd4) ilog = 5'd4;
    if (ilog > 5'd16) ilog = 5'd16;
    slot_len   = timer_t'(1) << (ilog - 5'd3);
    expire_len = timer_t'(1) << (ilog - 5'd4);
  end

  // Each half-bank's sweep is pending from the start pulse until a cycle in which that half-bank
  // holds no lock, and requests its row 0 in that cycle. Waiting for every half-bank at once
  // could wait for ever behind a DMA burst whose partial beats lock the two halves in turn.
  hb_vec_t init_pend_q, sweeping_q, sweep_go, sweep_last;
  logic sweep_tail_q;
  logic [HALF_BANKS-1:0][ROW_AW-1:0] sweep_row_q, sweep_row;
  logic sweep_busy;

  assign sweep_busy = init_start_i || (|init_pend_q) || (|sweeping_q);

  for (genvar h = 0; h < HALF_BANKS; h++) begin : g_sweep
    assign sweep_go[h]    = init_pend_q[h] && !init_start_i && !lock_i[h];
    assign sweep_row[h]   = sweep_go[h] ? '0 : sweep_row_q[h];
    assign sweep_last[h]  = sweep_gnt_i[h] && (32'(sweep_row[h]) == DMEM_ROWS - 1);
    assign sweep_row_o[h] = row_t'(sweep_row[h]);
    assign sweep_req_o[h] = sweeping_q[h] || sweep_go[h];
  end

  assign init_busy_o  = sweep_busy || sweep_tail_q;
  assign sweep_pend_o = |init_pend_q;

  // a start while a sweep runs begins it again from row 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_pend_q  <= '0;
      sweeping_q   <= '0;
      sweep_row_q  <= '0;
      sweep_tail_q <= 1'b0;
    end else begin
      sweep_tail_q <= |sweep_last;
      for (int h = 0; h < HALF_BANKS; h++) begin
        if (init_start_i) init_pend_q[h] <= 1'b1;
        else if (sweep_go[h]) init_pend_q[h] <= 1'b0;

        if (sweep_gnt_i[h]) sweep_row_q[h] <= sweep_row[h] + ROW_AW'(1);
        else if (sweep_go[h]) sweep_row_q[h] <= '0;
        if (sweep_last[h]) sweeping_q[h] <= 1'b0;
        else if (sweep_go[h]) sweeping_q[h] <= 1'b1;
      end
    end
  end

  // patrol position and slot timer
  logic patrol_on, patrol_req, patrol_gnt, patrol_expired, slot_end;
  hb_idx_t pos_hb_q;
  logic [ROW_AW-1:0] pos_row_q;
  logic patrol_pend_q;
  timer_t slot_timer_q;

  assign patrol_on = ecc_ctrl_i.en && ecc_ctrl_i.scrub && !sweep_busy;
  assign patrol_req = patrol_on && patrol_pend_q;
  assign patrol_gnt = patrol_req && gnt_i[pos_hb_q];
  assign patrol_expired = slot_timer_q >= expire_len;
  assign slot_end = (slot_timer_q >= slot_len - timer_t'(1)) && (!patrol_pend_q || patrol_gnt);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_hb_q      <= '0;
      pos_row_q     <= '0;
      patrol_pend_q <= 1'b1;
      slot_timer_q  <= '0;
    end else if (patrol_on) begin
      if (patrol_gnt) begin
        pos_hb_q <= pos_hb_q + hb_idx_t'(1);
        if (pos_hb_q == hb_idx_t'(HALF_BANKS - 1)) begin
          pos_row_q <= (32'(pos_row_q) == DMEM_ROWS - 1) ? '0 : pos_row_q + ROW_AW'(1);
        end
      end

      if (slot_end) begin
        patrol_pend_q <= 1'b1;
        slot_timer_q  <= '0;
      end else begin
        if (patrol_gnt) patrol_pend_q <= 1'b0;
        if (slot_timer_q != '1) slot_timer_q <= slot_timer_q + timer_t'(1);
      end
    end
  end

  // repair slot
  ecc_rep_t slot_q, slot_fill;
  timer_t slot_wait_q;
  logic repair_req, repair_gnt, repair_expired, slot_free;

  assign repair_req = slot_q.valid && !sweep_busy;
  assign repair_gnt = repair_req && repair_o[slot_q.hb] && gnt_i[slot_q.hb];
  assign repair_expired = slot_wait_q >= expire_len;
  assign slot_free = !slot_q.valid || repair_gnt;

  always_comb begin
    slot_fill = '0;
    if (rep_i.valid) slot_fill = rep_i;
    else if (dma_rep_i.valid) slot_fill = dma_rep_i;
    else if (patrol_rep_i.valid) slot_fill = patrol_rep_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q      <= '0;
      slot_wait_q <= '0;
    end else begin
      if (init_start_i || (|init_pend_q)) begin
        slot_q.valid <= 1'b0;
      end else if (slot_free && slot_fill.valid) begin
        slot_q      <= slot_fill;
        slot_wait_q <= '0;
      end else begin
        if (repair_gnt) slot_q.valid <= 1'b0;
        if (slot_q.valid && slot_wait_q != '1) slot_wait_q <= slot_wait_q + timer_t'(1);
      end
    end
  end

  // requests per half-bank; a patrol read of the same half-bank goes ahead of the repair
  always_comb begin
    for (int h = 0; h < HALF_BANKS; h++) begin
      logic patrol_here, repair_here;
      patrol_here  = patrol_req && (pos_hb_q == hb_idx_t'(h));
      repair_here  = repair_req && (slot_q.hb == hb_idx_t'(h)) && !patrol_here;
      req_o[h]     = patrol_here || repair_here;
      repair_o[h]  = repair_here;
      expired_o[h] = repair_here ? repair_expired : patrol_here && patrol_expired;
      row_o[h]     = repair_here ? slot_q.row : row_t'(pos_row_q);
    end
  end

  `SMG_ASSERT(GntHasReq_A, (gnt_i & ~req_o) == '0)
  `SMG_ASSERT(OnePatrolGrant_A, $onehot0(gnt_i & ~repair_o))
  `SMG_ASSERT(NoRepairInSweep_A, sweep_busy |-> repair_o == '0)
  `SMG_ASSERT(NoPatrolInSweep_A, sweep_busy |-> (req_o & ~repair_o) == '0)
  `SMG_ASSERT(SweepStartsUnlocked_A, (sweep_go & lock_i) == '0)
  `SMG_ASSERT(SweepGntHasReq_A, (sweep_gnt_i & ~sweep_req_o) == '0)
  `SMG_ASSERT(SlotRowInDepth_A, slot_q.valid |-> 32'(slot_q.row) < DMEM_ROWS)
  `SMG_ASSERT(SlotEmptyAtInit_A, init_start_i |=> !slot_q.valid)
  `SMG_ASSERT_KNOWN(ReqKnown_A, {req_o, repair_o, sweep_req_o})

endmodule
