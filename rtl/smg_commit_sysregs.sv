`include "smg_assert.svh"

module smg_commit_sysregs
  import smg_pkg::*;
  import smg_sys_pkg::*;
#(
    parameter bit                 FPU_EN    = 1'b1,
    parameter bit                 ICACHE_EN = 1'b1,
    parameter bit                 DCACHE_EN = 1'b1,
    parameter int unsigned        BLOCKS    = 2,
    /* verilator lint_off VARHIDDEN */
    parameter logic        [31:0] PTCM_BASE = smg_pkg::PTCM_BASE
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // writes by MTS or the debugger
    input  logic                         wr_i,
    input  sysreg_idx_t                  wr_idx_i,
    input  word_t                        wr_data_i,
`ifndef SYNTHESIS
    output logic                         wr_rec_o,
    output word_t                        wr_rec_data_o,
`endif
    // reads by MFS or the debugger
    input  sysreg_idx_t                  rd_idx_i,
    output word_t                        rd_data_o,
    input  loop_regs_t                   loop_i,
    input  word_t                        intc_rdata_i,
    input  word_t                        perf_rdata_i,
    input  word_t                        ecc_rdata_i,
    // events
    input  logic                         exc_i,
    input  exc_cause_e                   exc_cause_i,
    input  logic        [           7:0] exc_detail_i,
    input  word_t                        exc_pc_i,
    input  word_t                        exc_addr_i,
    input  logic                         rte_i,
    input  logic                         irq_i,
    input  logic        [           2:0] irq_level_i,
    input  word_t                        irq_ret_pc_i,
    input  logic                         rti_i,
    input  logic                         fpsr_or_i,
    input  fp_flags_t                    fpsr_flags_i,
    input  logic        [    BLOCKS+1:0] flags_we_i,
    input  flags_t      [    BLOCKS+1:0] flags_i,
    // state
    output status_t                      status_o,
    output fpcr_t                        fpcr_o,
`ifndef SYNTHESIS
    output fp_flags_t                    fpsr_o,
`endif
    output word_t                        epc_o,
    output word_t                        evec_o,
    output word_t                        ivbase_o,
    output word_t       [IRQ_LEVELS-1:0] reti_o,
    output logic        [           2:0] act_top_o,
    output logic                         icache_inv_o,
    output logic                         dc_en_o,
    output logic                         dc_inv_o
);

  localparam word_t EVEC_RESET = PTCM_BASE + 32'h40;
  localparam word_t IVBASE_RESET = PTCM_BASE + 32'h100;
  localparam word_t STATUS_MASK = 32'h0000_FF03;

  status_t status_q;
  fpcr_t fpcr_q;
  fp_flags_t fpsr_q;
  localparam word_t ECAUSE_MASK = 32'h0000_FF0F;

  word_t epc_q, ecause_q, eaddr_q, evec_q, ivbase_q;
  word_t [IRQ_LEVELS-1:0] reti_q;
  flags_t [BLOCKS+1:0] flags_q;
  word_t flags_word;
  logic dc_wr, dc_en_q, dc_inv_q;

  // highest active level
  always_comb begin
    act_top_o = '0;
    for (int p = 0; p < IRQ_LEVELS; p++) begin
      if (status_q.act[p]) act_top_o = 3'(p);
    end
  end

  function automatic logic own_reg(sysreg_idx_t idx);
    return idx <= SR_RETI0 + 8'd7;
  endfunction

`ifndef SYNTHESIS
  // value a write leaves, as MFS would read it back
  always_comb begin
    wr_rec_o = wr_i;
    wr_rec_data_o = wr_data_i;
    unique case (wr_idx_i) inside
      SR_STATUS: wr_rec_data_o = wr_data_i & STATUS_MASK;
      SR_FPCR: wr_rec_data_o = {24'd0, wr_data_i[7:0]};
      SR_FPSR: wr_rec_data_o = {27'd0, wr_data_i[4:0]};
      SR_ECAUSE: wr_rec_data_o = wr_data_i & ECAUSE_MASK;
      SR_EVEC: wr_rec_data_o = {wr_data_i[31:2], 2'b00};
      SR_IVBASE: wr_rec_data_o = {wr_data_i[31:4], 4'h0};
      [SR_LC0 : SR_LE1], SR_EPC, SR_EADDR, [SR_RETI0 : SR_RETI0 + 8'd7]: ;
      [SR_IEN0 : SR_IPEND1]: ;
      [SR_IPRIO0 : SR_IPRIO0 + 8'd7]: wr_rec_data_o = wr_data_i & 32'h7777_7777;
      [SR_CYCLE_LO : SR_DC_REFILL]: ;
      SR_ECCCTL: begin
        wr_rec_data_o = {19'd0, wr_data_i[12:8], 6'd0, wr_data_i[1:0]};
        if (wr_data_i[12:8] < 5'd4) wr_rec_data_o[12:8] = 5'd4;
        if (wr_data_i[12:8] > 5'd16) wr_rec_data_o[12:8] = 5'd16;
      end
      SR_ECCSTAT, SR_ECCADDR: ;
      SR_ICCTL: begin
        wr_rec_o = wr_i && ICACHE_EN;
        wr_rec_data_o = {31'd0, wr_data_i[0]};
      end
      SR_DCCTL: begin
        wr_rec_o = wr_i && DCACHE_EN;
        wr_rec_data_o = {31'd0, wr_data_i[DCCTL_EN]};
      end
      default: wr_rec_o = 1'b0;
    endcase
  end
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      fpcr_q   <= '0;
      fpsr_q   <= '0;
      epc_q    <= '0;
      ecause_q <= '0;
      eaddr_q  <= '0;
      evec_q   <= EVEC_RESET;
      ivbase_q <= IVBASE_RESET;
      reti_q   <= '0;
      flags_q  <= '0;
    end else begin
      // register writes
      if (wr_i && own_reg(wr_idx_i)) begin
        unique case (wr_idx_i)
          SR_STATUS: status_q <= status_t'(wr_data_i[15:0] & STATUS_MASK[15:0]);
          SR_FPCR: fpcr_q <= fpcr_t'(wr_data_i[7:0]);
          SR_FPSR: fpsr_q <= fp_flags_t'(wr_data_i[4:0]);
          SR_EPC: epc_q <= wr_data_i;
          SR_ECAUSE: ecause_q <= wr_data_i & ECAUSE_MASK;
          SR_EADDR: eaddr_q <= wr_data_i;
          SR_EVEC: evec_q <= {wr_data_i[31:2], 2'b00};
          SR_IVBASE: ivbase_q <= {wr_data_i[31:4], 4'h0};
          default: reti_q[wr_idx_i[2:0]] <= wr_data_i;
        endcase
      end

      // sticky FP flags, after an MTS of the same line
      if (fpsr_or_i) begin
        fpsr_q <= ((wr_i && wr_idx_i == SR_FPSR) ? fp_flags_t'(wr_data_i[4:0]) : fpsr_q) |
            fpsr_flags_i;
      end

      for (int f = 0; f < BLOCKS + 2; f++) begin
        if (flags_we_i[f]) flags_q[f] <= flags_i[f];
      end

      // handler entry and return
      if (exc_i) begin
        epc_q <= exc_pc_i;
        ecause_q <= {16'd0, exc_detail_i, 4'd0, exc_cause_i};
        eaddr_q <= exc_addr_i;
        status_q.exc <= 1'b1;
      end
      if (rte_i) status_q.exc <= 1'b0;
      if (irq_i) begin
        reti_q[irq_level_i] <= irq_ret_pc_i;
        status_q.act[irq_level_i] <= 1'b1;
      end
      if (rti_i) status_q.act[act_top_o] <= 1'b0;
    end
  end

  // reads
  always_comb begin
    flags_word = '0;
    for (int f = 0; f < BLOCKS + 2; f++) flags_word[4*f+:4] = flags_q[f];
  end

  always_comb begin
    rd_data_o = '0;
    unique case (rd_idx_i) inside
      SR_STATUS: rd_data_o = {16'd0, status_q};
      SR_FPCR: rd_data_o = {24'd0, fpcr_q};
      SR_FPSR: rd_data_o = {27'd0, fpsr_q};
      SR_EPC: rd_data_o = epc_q;
      SR_ECAUSE: rd_data_o = ecause_q;
      SR_EADDR: rd_data_o = eaddr_q;
      SR_EVEC: rd_data_o = evec_q;
      SR_IVBASE: rd_data_o = ivbase_q;
      [SR_RETI0 : SR_RETI0 + 8'd7]: rd_data_o = reti_q[rd_idx_i[2:0]];
      SR_LC0, SR_LC1: rd_data_o = loop_i.lc[rd_idx_i[0]];
      SR_LS0, SR_LS1: rd_data_o = loop_i.ls[rd_idx_i[0]];
      SR_LE0, SR_LE1: rd_data_o = loop_i.le[rd_idx_i[0]];
      SR_FLAGS: rd_data_o = flags_word;
      [SR_IEN0 : SR_IPEND1], [SR_IPRIO0 : SR_IPRIO0 + 8'd7]: rd_data_o = intc_rdata_i;
      [SR_CYCLE_LO : SR_DC_REFILL]: rd_data_o = perf_rdata_i;
      [SR_ECCCTL : SR_ECCADDR]: rd_data_o = ecc_rdata_i;
      SR_DCCTL: rd_data_o = {31'd0, dc_en_q};
      SR_CORE_ID: rd_data_o = {28'd0, DCACHE_EN, BLOCKS == 4, ICACHE_EN, FPU_EN};
      default: rd_data_o = '0;
    endcase
  end

  assign status_o = status_q;
  assign fpcr_o   = fpcr_q;
`ifndef SYNTHESIS
  assign fpsr_o = fpsr_q;
`endif
  assign epc_o = epc_q;
  assign evec_o = evec_q;
  assign ivbase_o = ivbase_q;
  assign reti_o = reti_q;

  // cache invalidate, registered so that it leaves from a flip-flop
  logic icache_inv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) icache_inv_q <= 1'b0;
    else icache_inv_q <= ICACHE_EN && wr_i && (wr_idx_i == SR_ICCTL) && wr_data_i[0];
  end

  assign icache_inv_o = icache_inv_q;

  // data cache control
  assign dc_wr = DCACHE_EN && wr_i && (wr_idx_i == SR_DCCTL);

  // Setting EN also invalidates, because stores made while it was clear left the lines stale.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_en_q  <= 1'b0;
      dc_inv_q <= 1'b0;
    end else begin
      if (dc_wr) dc_en_q <= wr_data_i[DCCTL_EN];
      dc_inv_q <= dc_wr && (wr_data_i[DCCTL_INV] || (wr_data_i[DCCTL_EN] && !dc_en_q));
    end
  end

  assign dc_en_o  = dc_en_q;
  assign dc_inv_o = dc_inv_q;

  `SMG_ASSERT(one_entry_at_a_time, $onehot0({exc_i, irq_i, rti_i, rte_i}))
  `SMG_ASSERT(status_reserved_zero, status_q.reserved == '0)
  `SMG_ASSERT(dcache_absent_off, DCACHE_EN || (!dc_en_q && !dc_inv_q))

endmodule
