`include "smg_assert.svh"

module smg_ecc_ctrl
  import smg_pkg::*;
  import smg_mem_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       wr_i,
    input  sysreg_idx_t                wr_idx_i,
    // only the defined fields are written
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                      wr_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sysreg_idx_t                rd_idx_i,
    output word_t                      rd_data_o,
    input  ecc_evt_t    [ECC_SRCS-1:0] ecc_evt_i,
    input  logic                       sq_empty_i,
    input  logic                       init_busy_i,
    output ecc_ctrl_t                  ecc_ctrl_o,
    output logic                       init_start_o,
    output logic                       init_pend_o,
    output logic                       ecc_ce_o,
    output logic                       ecc_ue_o
);

  localparam logic [4:0] ILOG_MIN = 5'd4;
  localparam logic [4:0] ILOG_MAX = 5'd16;
  localparam logic [4:0] ILOG_RESET = 5'd8;
  localparam int unsigned CE_CNT_W = 16;
  localparam int unsigned UE_CNT_W = 8;
  localparam int unsigned EVT_CNT_W = $clog2(ECC_SRCS + 1);

  typedef logic [CE_CNT_W-1:0] ce_cnt_t;
  typedef logic [UE_CNT_W-1:0] ue_cnt_t;
  typedef logic [EVT_CNT_W-1:0] evt_cnt_t;

  logic en_q, scrub_q;
  logic [4:0] ilog_q;
  logic ce_q, ue_q;
  ce_cnt_t ce_cnt_q;
  ue_cnt_t ue_cnt_q;
  logic addr_ue_q;
  ecc_t addr_syn_q;
  logic [15:0] addr_word_q;
  logic init_pend_q, init_run_q;

  function automatic logic [4:0] clamp_ilog(logic [4:0] value);
    if (value < ILOG_MIN) return ILOG_MIN;
    if (value > ILOG_MAX) return ILOG_MAX;
    return value;
  endfunction

  function automatic ce_cnt_t add_ce(ce_cnt_t count, evt_cnt_t events);
    logic [CE_CNT_W:0] sum;
    sum = {1'b0, count} + (CE_CNT_W + 1)'(events);
    return sum[CE_CNT_W] ? '1 : sum[CE_CNT_W-1:0];
  endfunction

  function automatic ue_cnt_t add_ue(ue_cnt_t count, evt_cnt_t events);
    logic [UE_CNT_W:0] sum;
    sum = {1'b0, count} + (UE_CNT_W + 1)'(events);
    return sum[UE_CNT_W] ? '1 : sum[UE_CNT_W-1:0];
  endfunction

  // register writes

  logic ctl_wr, stat_wr, clear_ce, clear_ue, init_wr;

  assign ctl_wr   = wr_i && wr_idx_i == SR_ECCCTL;
  assign stat_wr  = wr_i && wr_idx_i == SR_ECCSTAT;
  assign clear_ce = stat_wr && wr_data_i[1];
  assign clear_ue = stat_wr && wr_data_i[2];
  assign init_wr  = ctl_wr && wr_data_i[2];

  // events of the previous cycle, registered by their sources

  evt_cnt_t ce_events, ue_events;
  logic any_event, log_open;
  // the CE bit of the logged event is not stored, a logged error being a CE unless it is a UE
  /* verilator lint_off UNUSEDSIGNAL */
  ecc_evt_t first_evt;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    ce_events = '0;
    ue_events = '0;
    first_evt = '0;
    for (int s = ECC_SRCS - 1; s >= 0; s--) begin
      ce_events += evt_cnt_t'(ecc_evt_i[s].ce);
      ue_events += evt_cnt_t'(ecc_evt_i[s].ue);
      if (ecc_evt_i[s].ce || ecc_evt_i[s].ue) first_evt = ecc_evt_i[s];
    end
  end

  assign any_event = ce_events != '0 || ue_events != '0;
  assign log_open  = !ce_q && !ue_q;

  // The registered events were found a cycle before this cycle's write, so they are counted and
  // logged first and a write-1-to-clear then clears them. Reads see the registers with the
  // events counted, which is what they held before the events were registered.
  logic ce_after, ue_after, addr_ue_after;
  ce_cnt_t ce_cnt_after;
  ue_cnt_t ue_cnt_after;
  ecc_t addr_syn_after;
  logic [15:0] addr_word_after;

  always_comb begin
    ce_after        = ce_q || ce_events != '0;
    ue_after        = ue_q || ue_events != '0;
    ce_cnt_after    = add_ce(ce_cnt_q, ce_events);
    ue_cnt_after    = add_ue(ue_cnt_q, ue_events);
    addr_ue_after   = addr_ue_q;
    addr_syn_after  = addr_syn_q;
    addr_word_after = addr_word_q;
    if (any_event && log_open) begin
      addr_ue_after   = first_evt.ue;
      addr_syn_after  = first_evt.syn;
      addr_word_after = first_evt.waddr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q        <= 1'b0;
      scrub_q     <= 1'b0;
      ilog_q      <= ILOG_RESET;
      ce_q        <= 1'b0;
      ue_q        <= 1'b0;
      ce_cnt_q    <= '0;
      ue_cnt_q    <= '0;
      addr_ue_q   <= 1'b0;
      addr_syn_q  <= '0;
      addr_word_q <= '0;
    end else begin
      if (ctl_wr) begin
        en_q    <= wr_data_i[0];
        scrub_q <= wr_data_i[1];
        ilog_q  <= clamp_ilog(wr_data_i[12:8]);
      end

      // flags and counts
      ce_q        <= ce_after && !clear_ce;
      ue_q        <= ue_after && !clear_ue;
      ce_cnt_q    <= clear_ce ? '0 : ce_cnt_after;
      ue_cnt_q    <= clear_ue ? '0 : ue_cnt_after;

      // first error address
      addr_ue_q   <= addr_ue_after;
      addr_syn_q  <= addr_syn_after;
      addr_word_q <= addr_word_after;
    end
  end

  // initialization sweep

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_pend_q <= 1'b0;
      init_run_q  <= 1'b0;
    end else begin
      if (init_start_o) init_pend_q <= 1'b0;
      if (init_wr) init_pend_q <= 1'b1;

      if (init_start_o) init_run_q <= 1'b1;
      else if (!init_busy_i) init_run_q <= 1'b0;
    end
  end

  assign init_start_o = init_pend_q && sq_empty_i;
  assign init_pend_o  = init_pend_q;

  // reads

  word_t ctl_value, stat_value, addr_value;

  assign ctl_value = {19'd0, ilog_q, 6'd0, scrub_q, en_q};
  assign stat_value = {
    ce_cnt_after, ue_cnt_after, 5'd0, ue_after, ce_after, init_pend_q || init_run_q
  };
  assign addr_value = {addr_ue_after, 6'd0, addr_syn_after, addr_word_after, 2'd0};

  always_comb begin
    unique case (rd_idx_i)
      SR_ECCCTL: rd_data_o = ctl_value;
      SR_ECCSTAT: rd_data_o = stat_value;
      SR_ECCADDR: rd_data_o = addr_value;
      default: rd_data_o = '0;
    endcase
  end

  assign ecc_ctrl_o = '{en: en_q, scrub: scrub_q, ilog: ilog_q};
  assign ecc_ce_o   = ce_q;
  assign ecc_ue_o   = ue_q;

  // checks

  `SMG_ASSERT(IlogInRange_A, ilog_q >= ILOG_MIN && ilog_q <= ILOG_MAX)
  `SMG_ASSERT(CeCountWithFlag_A, ce_cnt_q != '0 |-> ce_q)
  `SMG_ASSERT(UeCountWithFlag_A, ue_cnt_q != '0 |-> ue_q)
  `SMG_ASSERT(CeFlagWithCount_A, ce_q |-> ce_cnt_q != '0)
  `SMG_ASSERT(UeFlagWithCount_A, ue_q |-> ue_cnt_q != '0)
  `SMG_ASSERT(StartNeedsEmptyQueue_A, init_start_o |-> sq_empty_i && init_pend_q)
  `SMG_ASSERT(StartOnce_A, init_start_o && !init_wr |=> !init_pend_q)
  `SMG_ASSERT(BusyAfterStart_A, init_start_o |=> init_busy_i)
  `SMG_ASSERT(ClearWins_A, clear_ce |=> !ce_q)
  `SMG_ASSERT(EventSetsFlag_A, ce_events != '0 && !clear_ce |=> ce_q)
  `SMG_ASSERT_KNOWN(EventsKnown_A, {ce_events, ue_events})
  `SMG_ASSERT_KNOWN(OutputsKnown_A, {ecc_ctrl_o, init_start_o, ecc_ce_o, ecc_ue_o})

endmodule
