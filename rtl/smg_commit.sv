`include "smg_assert.svh"

module smg_commit
  import smg_pkg::*;
  import smg_ctrl_pkg::*;
#(
    parameter bit                 FPU_EN    = 1'b1,
    parameter bit                 ICACHE_EN = 1'b1,
    parameter bit                 DCACHE_EN = 1'b1,
    parameter int unsigned        BLOCKS    = 2,
    /* verilator lint_off VARHIDDEN */
    parameter logic        [31:0] PTCM_BASE = smg_pkg::PTCM_BASE
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  word_t                                     boot_addr_i,
    // pipeline control
    input  logic                                      lsu_freeze_i,
    input  logic                                      lsu_e2_wait_i,
    input  logic                                      sq_empty_i,
    output pipe_ctrl_t                                ctrl_o,
    output logic                                      flush_o,
    output logic                                      hold_o,
    input  ctrl_line_t                                e1_line_i,
    input  logic                                      e1_redirect_i,
    input  logic         [                  1:0]      e2_external_i,
    // the line in E4
    input  fault_t       [                  1:0]      e4_fault_i,
    input  logic         [                  1:0]      e4_wp_halt_i,
    output logic                                      e4_unc_go_o,
    output logic                                      e4_exc_o,
    input  fp_flags_t    [           BLOCKS-1:0]      e4_fflags_i,
    input  logic         [           BLOCKS+1:0]      e4_flags_we_i,
    input  flags_t       [           BLOCKS+1:0]      e4_flags_i,
    input  logic         [           BLOCKS-1:0][2:0] e4_fma_ops_i,
    input  logic         [           BLOCKS-1:0][3:0] e4_mac_ops_i,
    input  logic         [           BLOCKS-1:0][3:0] e4_hfma_ops_i,
    output logic                                      e4_mfs_valid_o,
    output word_t                                     e4_mfs_data_o,
    output fp_rm_e                                    rm_o,
`ifndef SYNTHESIS
    // commit record
    input  st_rec_t      [                  1:0]      e4_st_i,
    input  rf_wr_t       [           BLOCKS-1:0][3:0] e4_wr_cb_i,
    input  rf_wr_t       [                  1:0][4:0] e4_wr_ag_i,
    input  acc_wr_t      [           BLOCKS-1:0]      e4_acc_i,
    output commit_rec_t                               rec_o,
`endif
    // front end
    output redirect_t                                 e4_redirect_o,
    output logic                                      commit_o,
    output loop_fx_t                                  commit_loop_fx_o,
    output logic                                      commit_call_o,
    output logic                                      commit_ret_o,
    output logic         [             XLEN-3:0]      commit_link_o,
    output logic                                      loop_wr_o,
    output logic         [                  2:0]      loop_wr_idx_o,
    output word_t                                     loop_wr_data_o,
    input  loop_regs_t                                commit_loop_i,
    output logic                                      icache_inv_o,
    output logic                                      dc_en_o,
    output logic                                      dc_inv_o,
    // interrupt controller and counters
    input  logic                                      irq_req_i,
    input  logic         [                  5:0]      irq_src_i,
    input  logic         [                  2:0]      irq_prio_i,
    output logic                                      irq_ack_o,
    output logic         [                  5:0]      irq_ack_src_o,
    output status_t                                   status_o,
    output logic                                      sr_we_o,
    output sysreg_idx_t                               sr_idx_o,
    output word_t                                     sr_wdata_o,
    input  word_t                                     intc_rdata_i,
    input  word_t                                     perf_rdata_i,
    input  word_t                                     ecc_rdata_i,
    // debug
    input  logic                                      halt_req_i,
    input  logic                                      resume_req_i,
    input  logic                                      step_req_i,
    input  logic                                      halt_on_reset_i,
    input  logic                                      dbg_reset_i,
    input  logic         [           BP_NUM-1:0]      bp_en_i,
    input  word_t        [           BP_NUM-1:0]      bp_addr_i,
    input  logic                                      dpc_we_i,
    input  word_t                                     dpc_wdata_i,
    output logic                                      halted_o,
    output halt_reason_e                              halt_reason_o,
    output word_t                                     dpc_o,
    output logic         [                  7:0]      dlevel_o,
    input  dbg_reg_req_t                              dbg_req_i,
    output word_t                                     dbg_sys_rdata_o,
    output logic                                      idle_o,
    // counter events
    output logic                                      ev_line_o,
    output logic         [                  2:0]      ev_instrs_o,
    output logic                                      ev_stall_wait_o,
    output logic                                      ev_stall_frz_o,
    output logic         [fma_ops_w(BLOCKS)-1:0]      ev_fma_ops_o,
    output logic         [mac_ops_w(BLOCKS)-1:0]      ev_mac_ops_o,
    output logic         [mac_ops_w(BLOCKS)-1:0]      ev_hfma_ops_o
);

  localparam int unsigned FMA_OPS_W = fma_ops_w(BLOCKS);
  localparam int unsigned MAC_OPS_W = mac_ops_w(BLOCKS);

  // state

  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_line_t e2_q, e3_q, e4_q;  // not every field is used in every stage
  /* verilator lint_on UNUSEDSIGNAL */
  logic flush_q;
  logic halted_q, halt_pending_q, step_q, bp_skip_q, idle_q, first_q;
  halt_reason_e halt_reason_q;
  word_t dpc_q, arch_npc_q;
  logic [7:0] dlevel_q;
  logic dlevel_load_q;
  irq_state_e irq_state_q;
  logic [5:0] irq_src_q;
  word_t irq_vec_q;
  logic loop_dirty_q, drained_q;
  logic e3_wp_drop_q, e4_wp_drop_q;

  logic e1_adv, freeze, init_wait;
  logic [2:0] kill;

  status_t status;
  fpcr_t fpcr;
  word_t epc, evec, ivbase;
  word_t [IRQ_LEVELS-1:0] reti;
  logic [2:0] act_top;

  // An MTS that starts the initialization sweep holds the pipeline until the store queue has
  // drained, so that no store committed ahead of it lands after the sweep has zeroed its row.
  assign init_wait = e4_q.valid && e4_q.seq_op == SEQ_MTS && e4_q.sysreg == SR_ECCCTL &&
      e4_q.seq_data[2] && !sq_empty_i && !halted_q;
  assign freeze = lsu_freeze_i || init_wait;

  assign e1_adv = !freeze && !lsu_e2_wait_i;

  // control line through E2..E4

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_q <= '0;
      e3_q <= '0;
      e4_q <= '0;
    end else begin
      if (e1_adv) begin
        e2_q <= e1_line_i;
        e2_q.valid <= e1_line_i.valid && !kill[0];
      end else if (kill[1]) begin
        e2_q.valid <= 1'b0;
      end

      if (!freeze) begin
        e3_q <= e2_q;
        e3_q.valid <= e2_q.valid && e1_adv && !kill[1];
        e3_q.ext <= e2_q.mem_valid & e2_external_i;
      end else if (kill[2]) begin
        e3_q.valid <= 1'b0;
      end

      if (!freeze) begin
        e4_q <= e3_q;
        e4_q.valid <= e3_q.valid && !kill[2];
      end
    end
  end

  // lines in E3 and E4 during a debug reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_wp_drop_q <= 1'b0;
      e4_wp_drop_q <= 1'b0;
    end else if (!freeze) begin
      e3_wp_drop_q <= dbg_reset_i;
      e4_wp_drop_q <= dbg_reset_i || e3_wp_drop_q;
    end else if (dbg_reset_i) begin
      e3_wp_drop_q <= 1'b1;
      e4_wp_drop_q <= 1'b1;
    end
  end

  // faults of the E4 line, highest priority first

  logic e4_live, wp_drop, wp_fault_any;
  logic is_rti, is_rte, is_mts, is_mfs, is_idle, is_trap;
  fault_t fault, fault_pre_axi;
  fp_flags_t fp_raised, fp_trap;
  logic bp_hit;

  assign e4_live = e4_q.valid && !freeze && !halted_q;
  assign is_rti  = e4_q.seq_op == SEQ_RTI;
  assign is_rte  = e4_q.seq_op == SEQ_RTE;
  assign is_mts  = e4_q.seq_op == SEQ_MTS;
  assign is_mfs  = e4_q.seq_op == SEQ_MFS;
  assign is_idle = e4_q.seq_op == SEQ_IDLE;
  assign is_trap = e4_q.seq_op == SEQ_TRAP;
  always_comb begin
    fp_raised = '0;
    for (int b = 0; b < BLOCKS; b++) fp_raised |= e4_fflags_i[b];
  end
  assign fp_trap = fp_raised & fpcr.en;

  function automatic fault_t better(fault_t a, fault_t b);
    if (!b.valid) return a;
    if (!a.valid) return b;
    return (b.cause < a.cause) ? b : a;
  endfunction

  always_comb begin
    fault_t cand;
    fault_pre_axi = '0;
    fault = '0;
    if (e4_q.fetch_err)
      fault_pre_axi = '{valid: 1'b1, cause: EXC_FETCH, detail: 8'd0, addr: e4_q.pc};
    else if (e4_q.illegal || (is_rti && status.act == '0) || (is_rte && !status.exc))
      fault_pre_axi = '{valid: 1'b1, cause: EXC_ILLEGAL, detail: 8'd0, addr: 32'd0};
    for (int p = 0; p < 2; p++) begin
      cand = e4_fault_i[p];
      cand.detail = 8'(p);
      if (cand.valid && cand.cause != EXC_AXI && cand.cause != EXC_MEMERR)
        fault_pre_axi = better(fault_pre_axi, cand);
    end
    if (|fp_trap) begin
      fault_pre_axi = better(fault_pre_axi,
                             '{valid: 1'b1, cause: EXC_FP, detail: {3'd0, fp_trap}, addr: 32'd0});
    end
    if (is_trap) begin
      fault_pre_axi = better(fault_pre_axi,
                             '{valid: 1'b1, cause: EXC_TRAP, detail: e4_q.trap_code, addr: 32'd0});
    end
    // AXI, then MEMERR, below every other cause
    fault = fault_pre_axi;
    for (int p = 0; p < 2; p++) begin
      cand = e4_fault_i[p];
      cand.detail = 8'(p);
      if (cand.valid && cand.cause == EXC_AXI) fault = better(fault, cand);
    end
    for (int p = 0; p < 2; p++) begin
      cand = e4_fault_i[p];
      cand.detail = 8'(p);
      if (cand.valid && cand.cause == EXC_MEMERR && !fault.valid) fault = cand;
    end
  end

  // E2 compares against the cleared settings from the first cycle of a debug reset, so any
  // watchpoint match of a line that was in E3 or E4 during the reset was taken before it. Its
  // halt-mode match is dropped, and a line that a fault-mode match stopped goes back to fetch,
  // because its accesses were never made.
  assign wp_drop = dbg_reset_i || e4_wp_drop_q;

  always_comb begin
    wp_fault_any = 1'b0;
    for (int p = 0; p < 2; p++) begin
      wp_fault_any |= e4_fault_i[p].valid && e4_fault_i[p].cause == EXC_WATCH;
    end
  end

  always_comb begin
    bp_hit = 1'b0;
    for (int b = 0; b < BP_NUM; b++) begin
      bp_hit |= bp_en_i[b] && (bp_addr_i[b] == e4_q.pc);
    end
    bp_hit &= e4_q.valid && !bp_skip_q;
  end

  // the bus accesses of the line, refills and cached stores among them, go once nothing else can
  // stop the line; a load of the line that read an uncorrectable word stops it too, so a line
  // that faults makes no access outside the core
  logic memerr_any;

  always_comb begin
    memerr_any = 1'b0;
    for (int p = 0; p < 2; p++) begin
      memerr_any |= e4_fault_i[p].valid && e4_fault_i[p].cause == EXC_MEMERR;
    end
  end

  assign e4_unc_go_o = e4_q.valid && |e4_q.ext && !halted_q && !bp_hit && !fault_pre_axi.valid &&
      !memerr_any;

  // events at the line boundary

  logic ev_bp, ev_exc, ev_double, ev_commit, ev_serial, ev_wp_refetch;
  logic ev_irq_cut, ev_irq_entry, ev_irq_cancel, ev_irq_refetch;
  logic ev_halt, ev_halt_now, ev_resume;
  halt_reason_e halt_reason_d;
  word_t line_next, arch_npc_d, dpc_d, irq_vec_now;
  logic drained, irq_cut_e2;

  assign line_next = is_rti ? (reti[act_top] & ~32'd3) : is_rte ? (epc & ~32'd3) : e4_q.next_pc;

  assign ev_bp = e4_live && bp_hit;
  assign ev_wp_refetch = e4_live && !bp_hit && wp_drop && wp_fault_any;
  assign ev_exc = e4_live && !bp_hit && !ev_wp_refetch && fault.valid && !status.exc;
  assign ev_double = e4_live && !bp_hit && !ev_wp_refetch && fault.valid && status.exc;
  assign ev_commit = e4_live && !bp_hit && !fault.valid;
  assign ev_serial = ev_commit && (is_mts || is_rti || is_rte || is_idle);

  assign drained = !e1_line_i.valid && !e2_q.valid && !e3_q.valid && !e4_q.valid;
  assign irq_vec_now = ivbase + {22'd0, irq_src_i, 4'h0};

  // interrupt placed in front of the oldest line not yet past its memory grant
  assign irq_cut_e2 = e2_q.valid && (e2_q.mem_valid == 2'b00 || lsu_e2_wait_i);
  assign ev_irq_cut = (irq_state_q == IRQ_IDLE) && irq_req_i && !halted_q && !halt_pending_q &&
      !first_q && !flush_q && !freeze && !ev_exc && !ev_double && !ev_bp &&
      !ev_serial && !ev_wp_refetch;

  // entry once the older lines have left, under the committed state
  logic irq_decide;
  assign irq_decide = (irq_state_q == IRQ_WAIT) && drained && drained_q && !halted_q;
  assign ev_irq_entry = irq_decide && irq_req_i && (irq_src_i == irq_src_q);
  assign ev_irq_cancel = irq_decide && !ev_irq_entry;
  assign ev_irq_refetch = ev_irq_entry && (loop_dirty_q || irq_vec_now != irq_vec_q);

  // resume and step; a debug reset ends a halt and cancels a step or halt request already taken
  assign ev_resume = halted_q && (resume_req_i || step_req_i || dbg_reset_i);

  // next PC in program order after this cycle's event
  always_comb begin
    arch_npc_d = arch_npc_q;
    if (first_q) arch_npc_d = boot_addr_i;
    if (ev_commit) arch_npc_d = line_next;
    if (ev_exc) arch_npc_d = evec;
    if (ev_irq_entry) arch_npc_d = irq_vec_now;
    if (ev_resume) arch_npc_d = dpc_we_i ? dpc_wdata_i : dpc_q;
  end

  // debug halt, at a line boundary
  always_comb begin
    ev_halt_now = 1'b0;
    halt_reason_d = halt_reason_q;
    dpc_d = arch_npc_d;
    if (first_q && halt_on_reset_i) begin
      ev_halt_now = 1'b1;
      halt_reason_d = HALT_RESET;
      dpc_d = boot_addr_i;
    end else if (ev_bp) begin
      ev_halt_now = 1'b1;
      halt_reason_d = HALT_BREAK;
      dpc_d = e4_q.pc;
    end else if (ev_double) begin
      ev_halt_now = 1'b1;
      halt_reason_d = HALT_DOUBLE;
      dpc_d = e4_q.pc;
    end else if (ev_commit && |e4_wp_halt_i && !wp_drop) begin
      ev_halt_now   = 1'b1;
      halt_reason_d = HALT_WATCH;
    end else if ((ev_commit || ev_exc || ev_irq_entry) && step_q && !dbg_reset_i) begin
      ev_halt_now   = 1'b1;
      halt_reason_d = HALT_STEP;
    end else if ((ev_commit || ev_exc || ev_irq_entry) && halt_pending_q && !dbg_reset_i) begin
      ev_halt_now   = 1'b1;
      halt_reason_d = HALT_REQ;
    end else if (halt_pending_q && !dbg_reset_i && drained && !flush_q && !halted_q &&
                 irq_state_q == IRQ_IDLE && !first_q) begin
      ev_halt_now   = 1'b1;
      halt_reason_d = HALT_REQ;
    end
  end
  assign ev_halt = ev_halt_now;

  // flushes and pipeline control

  logic e4_flush;
  always_comb begin
    e4_flush = ev_exc || ev_double || ev_bp || ev_serial || ev_halt || ev_irq_refetch ||
        ev_irq_cancel || ev_resume || ev_wp_refetch;
    kill = '0;
    if (e4_flush) kill = 3'b111;
    else if (ev_irq_cut) kill = irq_cut_e2 ? 3'b011 : 3'b001;
    if (flush_q) kill[0] = 1'b1;

    e4_redirect_o = '0;
    if (ev_halt) e4_redirect_o = '{valid: 1'b1, pc: dpc_d};
    else if (e4_flush) e4_redirect_o = '{valid: 1'b1, pc: arch_npc_d};
    else if (ev_irq_cut) e4_redirect_o = '{valid: 1'b1, pc: irq_vec_now};
  end

  assign ctrl_o = '{
          freeze: freeze,
          e2_wait: lsu_e2_wait_i,
          is_stall: 1'b0,
          kill: kill,
          commit: ev_commit
      };

  assign flush_o = flush_q;
  assign hold_o = halted_q || halt_pending_q || idle_q || first_q || (irq_state_q == IRQ_WAIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= e1_redirect_i || e4_redirect_o.valid;
    end
  end

  // debug, interrupt and idle state

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      halted_q <= 1'b0;
      halt_pending_q <= 1'b0;
      step_q <= 1'b0;
      bp_skip_q <= 1'b0;
      idle_q <= 1'b0;
      halt_reason_q <= HALT_NONE;
      dpc_q <= '0;
      dlevel_q <= '0;
      dlevel_load_q <= 1'b0;
      arch_npc_q <= '0;
      irq_state_q <= IRQ_IDLE;
      irq_src_q <= '0;
      irq_vec_q <= '0;
      loop_dirty_q <= 1'b0;
      drained_q <= 1'b0;
    end else begin
      first_q <= 1'b0;
      arch_npc_q <= arch_npc_d;
      drained_q <= drained;

      // line events first, so that a halt, resume or debug reset below overrides them
      if (ev_commit && is_idle) idle_q <= 1'b1;
      if (ev_irq_entry) idle_q <= 1'b0;
      if (ev_commit || ev_exc || ev_irq_entry) bp_skip_q <= 1'b0;
      if (halt_req_i && !halted_q) halt_pending_q <= 1'b1;

      if (ev_halt) begin
        halted_q <= 1'b1;
        halt_pending_q <= 1'b0;
        step_q <= 1'b0;
        idle_q <= 1'b0;
        halt_reason_q <= halt_reason_d;
        dpc_q <= dpc_d;
      end else if (ev_resume) begin
        halted_q <= 1'b0;
        step_q <= step_req_i;
        bp_skip_q <= 1'b1;
        halt_reason_q <= HALT_NONE;
        if (dpc_we_i) dpc_q <= dpc_wdata_i;
      end else if (dbg_reset_i) begin
        halt_pending_q <= 1'b0;
        step_q <= 1'b0;
      end else if (halted_q && dpc_we_i) begin
        dpc_q <= dpc_wdata_i;
      end

      // The level is taken from STATUS in the cycle after the halt, once the halting line,
      // interrupt entry or RTI has written it, and is passed straight through in that cycle.
      // The core is halted then, so STATUS holds still.
      dlevel_load_q <= ev_halt;
      if (dlevel_load_q) dlevel_q <= status.act;

      unique case (irq_state_q)
        IRQ_IDLE: begin
          if (ev_irq_cut) begin
            irq_state_q <= IRQ_WAIT;
            irq_src_q <= irq_src_i;
            irq_vec_q <= irq_vec_now;
            loop_dirty_q <= 1'b0;
          end
        end
        default: begin
          if (ev_commit && (|{e4_q.loop_fx.setup, e4_q.loop_fx.dec, e4_q.loop_fx.exit} || loop_wr_o))
            loop_dirty_q <= 1'b1;
          if (ev_irq_entry || ev_irq_cancel || e4_flush) irq_state_q <= IRQ_IDLE;
        end
      endcase
    end
  end

  assign halted_o = halted_q;
  assign halt_reason_o = halt_reason_q;
  assign dpc_o = dpc_q;
  assign dlevel_o = dlevel_load_q ? status.act : dlevel_q;
  assign idle_o = idle_q;
  assign irq_ack_o = ev_irq_entry;
  assign irq_ack_src_o = irq_src_q;

  // system registers

  logic sr_wr, dbg_sys;
  word_t sys_rdata;
`ifndef SYNTHESIS
  logic sys_rec_valid;
  word_t sys_rec_data;
  fp_flags_t fpsr;
`endif

  assign dbg_sys = halted_q && dbg_req_i.valid && dbg_req_i.file == DREG_SYS;
  assign sr_wr = (ev_commit && is_mts) || (dbg_sys && dbg_req_i.write);
  assign sr_idx_o = halted_q ? dbg_req_i.index : e4_q.sysreg;
  assign sr_wdata_o = halted_q ? dbg_req_i.wdata : e4_q.seq_data;
  assign sr_we_o = sr_wr;

  assign loop_wr_o = sr_wr && (sr_idx_o >= SR_LC0) && (sr_idx_o <= SR_LE1);
  assign loop_wr_idx_o = 3'(sr_idx_o - SR_LC0);
  assign loop_wr_data_o = sr_wdata_o;

  smg_commit_sysregs #(
      .FPU_EN   (FPU_EN),
      .ICACHE_EN(ICACHE_EN),
      .DCACHE_EN(DCACHE_EN),
      .BLOCKS   (BLOCKS),
      .PTCM_BASE(PTCM_BASE)
  ) u_sysregs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_i         (sr_wr),
      .wr_idx_i     (sr_idx_o),
      .wr_data_i    (sr_wdata_o),
`ifndef SYNTHESIS
      .wr_rec_o     (sys_rec_valid),
      .wr_rec_data_o(sys_rec_data),
      .fpsr_o       (fpsr),
`endif
      .rd_idx_i     (sr_idx_o),
      .rd_data_o    (sys_rdata),
      .loop_i       (commit_loop_i),
      .intc_rdata_i (intc_rdata_i),
      .perf_rdata_i (perf_rdata_i),
      .ecc_rdata_i  (ecc_rdata_i),
      .exc_i        (ev_exc),
      .exc_cause_i  (fault.cause),
      .exc_detail_i (fault.detail),
      .exc_pc_i     (e4_q.pc),
      .exc_addr_i   (fault.addr),
      .rte_i        (ev_commit && is_rte),
      .irq_i        (ev_irq_entry),
      .irq_level_i  (irq_prio_i),
      .irq_ret_pc_i (arch_npc_q),
      .rti_i        (ev_commit && is_rti),
      .fpsr_or_i    (ev_commit && e4_q.has_fp),
      .fpsr_flags_i (fp_raised),
      .flags_we_i   (ev_commit ? e4_flags_we_i : '0),
      .flags_i      (e4_flags_i),
      .status_o     (status),
      .fpcr_o       (fpcr),
      .epc_o        (epc),
      .evec_o       (evec),
      .ivbase_o     (ivbase),
      .reti_o       (reti),
      .act_top_o    (act_top),
      .icache_inv_o (icache_inv_o),
      .dc_en_o      (dc_en_o),
      .dc_inv_o     (dc_inv_o)
  );

  assign status_o = status;
  assign rm_o = (fpcr.rm > RM_RMM) ? RM_RNE : fpcr.rm;
  assign dbg_sys_rdata_o = sys_rdata;
  assign e4_mfs_valid_o = e4_q.valid && is_mfs;
  assign e4_exc_o = ev_exc || ev_double;
  assign e4_mfs_data_o = sys_rdata;

  // front end loop copy
  assign commit_o = ev_commit;
  assign commit_loop_fx_o = e4_q.loop_fx;

  // calls and returns for the committed return stack
  assign commit_call_o = ev_commit && ((e4_q.seq_op == SEQ_CALL) || (e4_q.seq_op == SEQ_CALLR));
  assign commit_ret_o = ev_commit && (e4_q.seq_op == SEQ_RET);
  assign commit_link_o = e4_q.pc[XLEN-1:2] + (XLEN - 2)'(e4_q.count);

  // counter events

  assign ev_line_o = ev_commit;
  assign ev_instrs_o = ev_commit ? e4_q.count : 3'd0;
  assign ev_stall_wait_o = lsu_e2_wait_i && !freeze;
  assign ev_stall_frz_o = freeze;
  always_comb begin
    ev_fma_ops_o  = '0;
    ev_mac_ops_o  = '0;
    ev_hfma_ops_o = '0;
    if (ev_commit) begin
      for (int b = 0; b < BLOCKS; b++) begin
        ev_fma_ops_o += FMA_OPS_W'(e4_fma_ops_i[b]);
        ev_mac_ops_o += MAC_OPS_W'(e4_mac_ops_i[b]);
        ev_hfma_ops_o += MAC_OPS_W'(e4_hfma_ops_i[b]);
      end
    end
  end

  // commit record, for the testbench monitor only

`ifndef SYNTHESIS
  localparam int unsigned FLAG_FILES = BLOCKS + 2;

  // candidates: block writes, address-unit writes, flags, then system registers
  localparam int unsigned CAND_AG = 4 * BLOCKS;
  localparam int unsigned CAND_FLAGS = CAND_AG + 10;
  localparam int unsigned CAND_SYS = CAND_FLAGS + FLAG_FILES;
  localparam int unsigned CAND_NUM = CAND_SYS + 8;

  rf_wr_t [CAND_NUM-1:0] cand;
  commit_rec_t rec_d;
  logic rec_overflow;
  logic halt_delayed, halt_rec_q;

  // a halt that ends a committed line is recorded the cycle after that line
  assign halt_delayed = ev_halt && (ev_commit || ev_exc || ev_double || ev_irq_entry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) halt_rec_q <= 1'b0;
    else halt_rec_q <= halt_delayed;
  end

  function automatic rf_wr_t sys_wr(sysreg_idx_t idx, word_t data);
    rf_wr_t w;
    w = '0;
    w.valid = 1'b1;
    w.file = RF_SYS;
    w.index = idx;
    w.count = 4'd1;
    w.data[0] = data;
    return w;
  endfunction

  always_comb begin
    fp_flags_t fpsr_new;
    cand = '0;
    for (int b = 0; b < BLOCKS; b++) begin
      for (int k = 0; k < 4; k++) cand[4*b+k] = e4_wr_cb_i[b][k];
    end
    for (int u = 0; u < 2; u++) begin
      for (int k = 0; k < 5; k++) cand[CAND_AG+5*u+k] = e4_wr_ag_i[u][k];
    end
    for (int f = 0; f < FLAG_FILES; f++) begin
      if (e4_flags_we_i[f]) begin
        cand[CAND_FLAGS+f].valid = 1'b1;
        cand[CAND_FLAGS+f].file = RF_FLAGS;
        cand[CAND_FLAGS+f].index = 8'(f);
        cand[CAND_FLAGS+f].count = 4'd1;
        cand[CAND_FLAGS+f].data[0] = {28'd0, e4_flags_i[f]};
      end
    end
    fpsr_new = ((is_mts && e4_q.sysreg == SR_FPSR) ? fp_flags_t'(e4_q.seq_data[4:0]) :
        fpsr) | fp_raised;
    if (e4_q.has_fp) cand[CAND_SYS] = sys_wr(SR_FPSR, {27'd0, fpsr_new});
    if (is_mts && sys_rec_valid && !(e4_q.has_fp && e4_q.sysreg == SR_FPSR))
      cand[CAND_SYS+1] = sys_wr(e4_q.sysreg, sys_rec_data);
    if (e4_q.loop_fx.setup) begin
      cand[CAND_SYS+2] = sys_wr(SR_LC0 + 8'(e4_q.loop_fx.setup_idx), e4_q.loop_fx.setup_lc);
      cand[CAND_SYS+3] = sys_wr(SR_LS0 + 8'(e4_q.loop_fx.setup_idx), e4_q.loop_fx.setup_ls);
      cand[CAND_SYS+4] = sys_wr(SR_LE0 + 8'(e4_q.loop_fx.setup_idx), e4_q.loop_fx.setup_le);
    end
    for (int n = 0; n < 2; n++) begin
      if ((e4_q.loop_fx.dec[n] || e4_q.loop_fx.exit[n]) &&
          !(e4_q.loop_fx.setup && e4_q.loop_fx.setup_idx == 1'(n))) begin
        cand[CAND_SYS+5+n] =
            sys_wr(SR_LC0 + 8'(n), e4_q.loop_fx.dec[n] ? commit_loop_i.lc[n] - 32'd1 : 32'd0);
      end
    end
    if (is_rti)
      cand[CAND_SYS+7] = sys_wr(SR_STATUS, {16'd0, status.act & ~(8'd1 << act_top), status[7:0]});
    if (is_rte) cand[CAND_SYS+7] = sys_wr(SR_STATUS, {16'd0, status.act, 6'd0, 1'b0, status.ie});
  end

  always_comb begin
    int unsigned slot;
    slot = 0;
    rec_d = '0;
    rec_overflow = 1'b0;
    if (ev_commit) begin
      rec_d.valid = 1'b1;
      rec_d.kind = REC_COMMIT;
      rec_d.pc = e4_q.pc;
      rec_d.next_pc = line_next;
      rec_d.count = e4_q.count;
      slot = 0;
      for (int c = 0; c < CAND_NUM; c++) begin
        if (cand[c].valid) begin
          if (slot < COMMIT_WR_SLOTS) rec_d.wr[slot] = cand[c];
          else rec_overflow = 1'b1;
          slot++;
        end
      end
      for (int b = 0; b < BLOCKS; b++) rec_d.acc[b] = e4_acc_i[b];
      rec_d.st = e4_st_i;
    end else if (ev_exc || ev_double) begin
      rec_d.valid = 1'b1;
      rec_d.kind = REC_EXCEPTION;
      rec_d.pc = e4_q.pc;
      rec_d.next_pc = ev_double ? e4_q.pc : evec;
      rec_d.count = e4_q.count;
      rec_d.cause = fault.cause;
      rec_d.detail = fault.detail;
      rec_d.fault_addr = fault.addr;
    end else if (ev_irq_entry) begin
      rec_d.valid = 1'b1;
      rec_d.kind = REC_INTERRUPT;
      rec_d.pc = arch_npc_q;
      rec_d.next_pc = irq_vec_now;
      rec_d.irq_src = irq_src_q;
      rec_d.irq_level = irq_prio_i;
    end else if (halt_rec_q || (ev_halt && !halt_delayed)) begin
      rec_d.valid = 1'b1;
      rec_d.kind = REC_HALT;
      rec_d.pc = halt_rec_q ? dpc_q : dpc_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_o <= '0;
    end else begin
      rec_o <= rec_d;
    end
  end

  `SMG_ASSERT(record_fits, !rec_overflow)
`endif

  // checks

  `SMG_ASSERT(commit_needs_e4_line, ctrl_o.commit |-> e4_q.valid)
  `SMG_ASSERT(freeze_needs_e4_line, freeze |-> e4_q.valid)
  `SMG_ASSERT(init_wait_no_event, init_wait |-> !(ev_commit || ev_exc || ev_double || ev_bp))
  `SMG_ASSERT(init_mts_after_drain,
              ev_commit && is_mts && e4_q.sysreg == SR_ECCCTL && e4_q.seq_data[2] |-> sq_empty_i)
  `SMG_ASSERT(exc_out_is_event, e4_exc_o |-> e4_q.valid && fault.valid && !ctrl_o.commit)
  `SMG_ASSERT(memerr_is_last, fault.valid && fault.cause == EXC_MEMERR |-> !fault_pre_axi.valid)
  `SMG_ASSERT(one_boundary_event, $onehot0({ev_commit, ev_exc, ev_double, ev_bp, ev_wp_refetch}))
  `SMG_ASSERT(wp_refetch_at_line, ev_wp_refetch |-> arch_npc_q == e4_q.pc && !ev_halt)
  `SMG_ASSERT(wp_refetch_no_access, ev_wp_refetch |-> !e4_unc_go_o)
  `SMG_ASSERT(dlevel_load_halted, dlevel_load_q |-> halted_q)
  `SMG_ASSERT(kill_is_prefix, kill[2] |-> kill[1] && kill[0])
  `SMG_ASSERT(kill_prefix_e2, kill[1] |-> kill[0])
  `SMG_ASSERT(no_commit_on_kill_all, ctrl_o.commit && kill[2] |-> e4_flush)
  `SMG_ASSERT(no_entry_while_halted, halted_q |-> !(ev_commit || ev_exc || ev_irq_entry))
  `SMG_ASSERT(unc_go_needs_line, e4_unc_go_o |-> e4_q.valid)
  `SMG_ASSERT_KNOWN(ctrl_known, ctrl_o)
  `SMG_ASSERT_KNOWN(redirect_known, e4_redirect_o.valid)
  `SMG_ASSERT_STATIC(blocks_legal, BLOCKS == 2 || BLOCKS == 4)

endmodule
