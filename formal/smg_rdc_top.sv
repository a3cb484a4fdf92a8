`include "smg_formal.svh"
`include "smg_rdc.svh"

package smg_rdc_pkg;
  import smg_pkg::*;
  import smg_sys_pkg::*;

  // core registers read by the debug unit, two-block build
  typedef struct packed {
    logic                   halted;
    halt_reason_e           reason;
    logic                   idle;
    word_t                  dpc;
    logic [7:0]             dlevel;
    word_t [DREG_UNITS-1:0] unit_rdata;
    word_t                  sys_rdata;
    dbg_mem_rsp_t           mem_rsp;
    tcm_rsp_t               tcm_rsp;
    word_t [PERF_NUM-1:0]   perf;
  } core_in_t;

endpackage

module smg_rdc_top
  import smg_pkg::*;
  import smg_sys_pkg::*;
  import smg_rdc_pkg::*;
#(
    parameter int unsigned BLOCKS = 2
) (
    input logic     step_i,
    input logic     clk_i,
    input logic     rst_ni,
    input logic     dbg_rst_ni,
    input apb_req_t apb_d_i,
    input logic     gnt_d_i,
    input logic     tcm_gnt_d_i,
    input core_in_t core_d_i
);

  apb_req_t apb_q;
  apb_rsp_t apb_rsp;
  core_in_t core_q;
  logic gnt_q, tcm_gnt_q, core_rst_n, port_rst_n;

  dbg_reg_req_t [BLOCKS/2-1:0] reg_req;
  dbg_mem_req_t mem_req;
  tcm_req_t tcm_req;
  logic halt_req, resume_req, step_req, halt_on_reset, dbg_reset, dpc_we;
  word_t dpc_wdata;
  logic [BP_NUM-1:0] bp_en;
  word_t [BP_NUM-1:0] bp_addr;
  logic [WP_NUM-1:0][31:0] wp_lo, wp_hi;
  logic [WP_NUM-1:0] wp_en, wp_on_load, wp_on_store, wp_fault;

  // the requester changes its signals on clock edges only
  always_ff @(posedge clk_i) apb_q <= apb_d_i;

  // core registers that answer the debug unit, cleared by the synchronized core reset
  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_q    <= '0;
      gnt_q     <= 1'b0;
      tcm_gnt_q <= 1'b0;
    end else begin
      core_q    <= core_d_i;
      gnt_q     <= gnt_d_i;
      tcm_gnt_q <= tcm_gnt_d_i;
    end
  end

  smg_debug #(
      .BLOCKS(BLOCKS)
  ) u_debug (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dbg_rst_ni     (dbg_rst_ni),
      .apb_req_i      (apb_q),
      .apb_rsp_o      (apb_rsp),
      .halt_req_o     (halt_req),
      .resume_req_o   (resume_req),
      .step_req_o     (step_req),
      .halt_on_reset_o(halt_on_reset),
      .dbg_reset_o    (dbg_reset),
      .halted_i       (core_q.halted),
      .halt_reason_i  (core_q.reason),
      .core_idle_i    (core_q.idle),
      .dpc_i          (core_q.dpc),
      .dlevel_i       (core_q.dlevel),
      .dpc_we_o       (dpc_we),
      .dpc_wdata_o    (dpc_wdata),
      .bp_en_o        (bp_en),
      .bp_addr_o      (bp_addr),
      .wp_lo_o        (wp_lo),
      .wp_hi_o        (wp_hi),
      .wp_en_o        (wp_en),
      .wp_on_load_o   (wp_on_load),
      .wp_on_store_o  (wp_on_store),
      .wp_fault_o     (wp_fault),
      .reg_req_o      (reg_req),
      .unit_rdata_i   (core_q.unit_rdata),
      .sys_rdata_i    (core_q.sys_rdata),
      .mem_req_o      (mem_req),
      .mem_gnt_i      (mem_req.valid && gnt_q),
      .mem_rsp_i      (core_q.mem_rsp),
      .tcm_req_o      (tcm_req),
      .tcm_gnt_i      (tcm_req.valid && tcm_gnt_q),
      .tcm_rsp_i      (core_q.tcm_rsp),
      .perf_i         (core_q.perf),
      .core_rst_no    (core_rst_n),
      .port_rst_no    (port_rst_n)
  );

  // both resets held in the first step
  logic started;

  smg_rdc_step u_step_started (
      .step_i(step_i),
      .d_i   (1'b1),
      .q_o   (started)
  );

  always @* if (!started) assume (!rst_ni && !dbg_rst_ni);

  // the debug reset alone, with the core running on
`ifdef RDC_DEBUG_RESET
  always @* if (started) assume (rst_ni);
`endif

  // a rising clock edge in this step
  logic clk_prev, edge_now;

  smg_rdc_step u_step_clk (
      .step_i(step_i),
      .d_i   (clk_i),
      .q_o   (clk_prev)
  );

  assign edge_now = clk_i && !clk_prev;

  // debug unit toward the core
  `RDC_STABLE(CoreClear_P, core_rst_n)
  `RDC_STABLE(HaltReq_P, halt_req)
  `RDC_STABLE(ResumeReq_P, resume_req)
  `RDC_STABLE(StepReq_P, step_req)
  `RDC_STABLE(HaltOnReset_P, halt_on_reset)
  `RDC_STABLE(DebugReset_P, dbg_reset)
  `RDC_STABLE(DpcWrite_P, {dpc_we, dpc_wdata})
  `RDC_STABLE(Breakpoints_P, {bp_en, bp_addr})
  `RDC_STABLE(Watchpoints_P, {wp_lo, wp_hi, wp_en, wp_on_load, wp_on_store, wp_fault})
  `RDC_STABLE(RegReq_P, reg_req)
  `RDC_STABLE(MemReq_P, mem_req)
  `RDC_STABLE(TcmReq_P, tcm_req)

  // core toward the debug unit
  `RDC_STABLE(CoreState_P, {core_q.halted, core_q.reason, core_q.idle, core_q.dpc, core_q.dlevel})
  `RDC_STABLE(RegData_P, {core_q.unit_rdata, core_q.sys_rdata})
  `RDC_STABLE(MemAnswer_P, {mem_req.valid && gnt_q, core_q.mem_rsp})
  `RDC_STABLE(TcmAnswer_P, {tcm_req.valid && tcm_gnt_q, core_q.tcm_rsp})
  `RDC_STABLE(Counters_P, core_q.perf)

  // inputs of the debug unit's flops that no reset clears at the same instant
  `RDC_STABLE_W(State_P, $bits(dbg_state_e) + 1, {u_debug.state_d, u_debug.err_d})
  `RDC_STABLE_W(ReadData_P, XLEN, u_debug.prdata_d)
  `RDC_STABLE_W(Setup_P, 1, u_debug.setup)
  `RDC_STABLE_W(Commit_P, 4, {u_debug.commit_write, u_debug.go_halt, u_debug.go_step,
                              u_debug.go_resume})
  `RDC_STABLE_W(RunState_P, 3, {u_debug.stopped, u_debug.core_live, u_debug.core_halted})
  `RDC_STABLE_W(RegCapture_P, XLEN + 1, {u_debug.reg_req_valid, u_debug.reg_rdata_d})
  `RDC_STABLE_W(Outstanding_P, 4, {u_debug.mem_outstanding_q, mem_req.valid, u_debug.mem_gnt_i,
                                   u_debug.mem_rsp_i.valid})

endmodule
