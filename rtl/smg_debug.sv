`include "smg_assert.svh"

module smg_debug
  import smg_pkg::*;
  import smg_sys_pkg::*;
#(
    parameter word_t PTCM_ADDR = PTCM_BASE,
    parameter int unsigned TCM_ROWS = PTCM_ROWS,
    parameter int unsigned BLOCKS = 2
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       dbg_rst_ni,
    input  apb_req_t                                   apb_req_i,
    output apb_rsp_t                                   apb_rsp_o,
    output logic                                       halt_req_o,
    output logic                                       resume_req_o,
    output logic                                       step_req_o,
    output logic                                       halt_on_reset_o,
    output logic                                       dbg_reset_o,
    input  logic                                       halted_i,
    input  halt_reason_e                               halt_reason_i,
    input  logic                                       core_idle_i,
    input  word_t                                      dpc_i,
    input  logic         [                  7:0]       dlevel_i,
    output logic                                       dpc_we_o,
    output word_t                                      dpc_wdata_o,
    output logic         [           BP_NUM-1:0]       bp_en_o,
    output word_t        [           BP_NUM-1:0]       bp_addr_o,
    output logic         [           WP_NUM-1:0][31:0] wp_lo_o,
    output logic         [           WP_NUM-1:0][31:0] wp_hi_o,
    output logic         [           WP_NUM-1:0]       wp_en_o,
    output logic         [           WP_NUM-1:0]       wp_on_load_o,
    output logic         [           WP_NUM-1:0]       wp_on_store_o,
    output logic         [           WP_NUM-1:0]       wp_fault_o,
    // one request per block pair; pair 1 reaches Z and W only
    output dbg_reg_req_t [         BLOCKS/2-1:0]       reg_req_o,
    input  word_t        [DREG_UNITS+BLOCKS-3:0]       unit_rdata_i,
    input  word_t                                      sys_rdata_i,
    output dbg_mem_req_t                               mem_req_o,
    input  logic                                       mem_gnt_i,
    input  dbg_mem_rsp_t                               mem_rsp_i,
    output tcm_req_t                                   tcm_req_o,
    input  logic                                       tcm_gnt_i,
    input  tcm_rsp_t                                   tcm_rsp_i,
    input  word_t        [         PERF_NUM-1:0]       perf_i,
    output logic                                       core_rst_no,
    output logic                                       port_rst_no
);

  localparam int unsigned ROW_WORDS = ROW_W / XLEN;
  localparam int unsigned WORD_SEL_W = $clog2(ROW_WORDS);
  localparam int unsigned TCM_OFFSET_W = $clog2(PTCM_SIZE);
  localparam int unsigned PERF_SEL_W = $clog2(PERF_NUM);

  // counters padded to a power of two, so the read index stays in range
  word_t [2**PERF_SEL_W-1:0] perf_padded;

  assign perf_padded = {{(2 ** PERF_SEL_W - PERF_NUM) {32'h0}}, perf_i};

  logic dbg_early_n, core_early_n, apb_rst_n;
  logic dbg_live, core_live, core_halted, stopped;
  word_t status_word;

  logic port_valid, port_write;
  logic [APB_AW-1:0] port_addr;
  word_t port_wdata;
  logic cmd_valid_q, cmd_write_q;
  logic [APB_AW-1:0] cmd_addr_q;
  word_t cmd_wdata_q;

  dbg_state_e state_d, state_q;
  logic [APB_AW-1:0] addr_q;
  logic write_q, err_d, err_q, answer;
  word_t wdata_q, prdata_d;

  logic setup, commit_write;
  logic dec_known, dec_read_only, dec_core, dec_halted, dec_reg, dec_mem, dec_err;
  word_t dec_rdata;
  word_t mem_addr;
  logic  mem_in_tcm;
  logic  mem_tcm_row;
  logic  mem_outstanding_q;

  logic halt_on_reset_q, halt_pend_q, resume_pend_q, resume_q, step_q, dpc_we_q;
  logic go_halt, go_resume, go_step;
  logic  [BP_NUM-1:0] bp_en_q;
  word_t [BP_NUM-1:0] bp_addr_q;
  word_t [WP_NUM-1:0] wp_lo_q, wp_hi_q;
  logic [WP_NUM*WPCTRL_FIELD-1:0] wpctrl_q;
  logic [3:0] regsel_file_q;
  logic reg_file_ok;
  logic [7:0] regsel_index_q;
  logic [XLEN-1:2] memaddr_q;

  // resets
  smg_rst_sync u_dbg_rst (
      .clk_i      (clk_i),
      .rst_ni     (dbg_rst_ni),
      .rst_no     (dbg_early_n),
      .port_rst_no(apb_rst_n)
  );

  smg_rst_sync u_core_rst (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_no     (core_early_n),
      .port_rst_no(port_rst_no)
  );

  assign core_rst_no = core_early_n;

  // register reads while halted, answered the cycle after the request
  word_t reg_rdata_d, reg_rdata_q, pair0_rdata;
  logic reg_req_valid;

  always_comb begin
    unique case (reg_req_o[0].file)
      DREG_X, DREG_XA: pair0_rdata = unit_rdata_i[0];
      DREG_Y, DREG_YA: pair0_rdata = unit_rdata_i[1];
      DREG_J: pair0_rdata = unit_rdata_i[2];
      DREG_K: pair0_rdata = unit_rdata_i[3];
      DREG_BL: pair0_rdata = unit_rdata_i[2] | unit_rdata_i[3];
      default: pair0_rdata = sys_rdata_i;
    endcase
  end

  // files 8 to 11 reach Z and W in a four-block build; 12 to 15 are reserved
  if (BLOCKS == 4) begin : g_pair1
    logic pair1_sel;

    assign pair1_sel = regsel_file_q[3];
    assign reg_file_ok = !(regsel_file_q[3] && regsel_file_q[2]);
    assign reg_req_valid = reg_req_o[0].valid || reg_req_o[1].valid;
    assign reg_rdata_d = !pair1_sel ? pair0_rdata :
                         regsel_file_q[0] ? unit_rdata_i[5] : unit_rdata_i[4];
  end else begin : g_pair0
    assign reg_file_ok   = !regsel_file_q[3];
    assign reg_req_valid = reg_req_o[0].valid;
    assign reg_rdata_d   = pair0_rdata;
  end

  always_ff @(posedge clk_i or negedge core_rst_no) begin
    if (!core_rst_no) begin
      reg_rdata_q <= '0;
    end else if (reg_req_valid) begin
      reg_rdata_q <= reg_rdata_d;
    end
  end

  // core state, idle while the core is in reset
  assign dbg_live = dbg_early_n;
  assign core_live = core_early_n;
  assign core_halted = core_live && halted_i;
  assign stopped = core_halted && !resume_pend_q;

  always_comb begin
    status_word = '0;
    status_word[0] = core_halted;
    status_word[3:1] = core_halted ? halt_reason_i : HALT_NONE;
    status_word[DSTATUS_IN_RESET] = !core_live;
    status_word[DSTATUS_IDLE] = core_live && core_idle_i;
  end

  // APB port layer
  smg_apb_port u_apb_port (
      .clk_i      (clk_i),
      .rst_ni     (apb_rst_n),
      .apb_req_i  (apb_req_i),
      .apb_rsp_o  (apb_rsp_o),
      .req_valid_o(port_valid),
      .req_write_o(port_write),
      .req_addr_o (port_addr),
      .req_wdata_o(port_wdata),
      .rsp_valid_i(answer),
      .rsp_err_i  (err_d),
      .rsp_rdata_i(prdata_d)
  );

  // The command registers are the first stage behind the port layer. They can capture a value
  // that changes at the assertion of dbg_rst_ni, and the early reset clears them at the next
  // edge, so every register behind them, and every signal toward the core, is at least one
  // further stage on.
  always_ff @(posedge clk_i or negedge dbg_early_n) begin
    if (!dbg_early_n) begin
      cmd_valid_q <= 1'b0;
      cmd_write_q <= 1'b0;
      cmd_addr_q  <= '0;
      cmd_wdata_q <= '0;
    end else begin
      cmd_valid_q <= port_valid;
      cmd_write_q <= port_write;
      cmd_addr_q  <= port_addr;
      cmd_wdata_q <= port_wdata;
    end
  end

  // transfer phases
  // The answer leaves with PREADY in the cycle of the response state, which is also the cycle in
  // which a write takes effect.
  assign setup = state_q == DBG_ST_IDLE && cmd_valid_q;
  assign answer = state_d == DBG_ST_RESP;
  assign commit_write = state_q == DBG_ST_RESP && write_q && !err_q;

  // register map
  always_comb begin
    dec_known     = 1'b1;
    dec_read_only = 1'b0;
    dec_core      = 1'b0;
    dec_halted    = 1'b0;
    dec_reg       = 1'b0;
    dec_mem       = 1'b0;
    dec_rdata     = '0;
    unique case (cmd_addr_q)
      DBG_CTRL: begin
        dec_rdata[DCTRL_HALT_ON_RESET] = halt_on_reset_q;
        dec_core = cmd_write_q && |cmd_wdata_q[DCTRL_STEP:DCTRL_HALT];
      end
      DBG_STATUS: begin
        dec_read_only = 1'b1;
        dec_rdata     = status_word;
      end
      DBG_DPC: begin
        dec_core   = 1'b1;
        dec_halted = cmd_write_q;
        dec_rdata  = dpc_i;
      end
      DBG_DLEVEL: begin
        dec_read_only = 1'b1;
        dec_core      = 1'b1;
        dec_rdata     = word_t'(dlevel_i);
      end
      DBG_BPADDR0, DBG_BPADDR0 + 12'h4, DBG_BPADDR0 + 12'h8, DBG_BPADDR0 + 12'hC: begin
        dec_rdata = bp_addr_q[cmd_addr_q[3:2]];
      end
      DBG_BPCTRL:  dec_rdata = word_t'(bp_en_q);
      DBG_WP0LO:   dec_rdata = wp_lo_q[0];
      DBG_WP0HI:   dec_rdata = wp_hi_q[0];
      DBG_WP1LO:   dec_rdata = wp_lo_q[1];
      DBG_WP1HI:   dec_rdata = wp_hi_q[1];
      DBG_WPCTRL:  dec_rdata = word_t'(wpctrl_q);
      DBG_REGSEL: begin
        dec_rdata[3:0]  = regsel_file_q;
        dec_rdata[15:8] = regsel_index_q;
      end
      DBG_REGDATA: begin
        dec_core   = 1'b1;
        dec_halted = 1'b1;
        dec_reg    = 1'b1;
      end
      DBG_MEMADDR: dec_rdata = {memaddr_q, 2'b00};
      DBG_MEMDATA: begin
        dec_core   = 1'b1;
        dec_halted = 1'b1;
        dec_mem    = 1'b1;
      end
      default: begin
        if (cmd_addr_q >= DBG_PERF0 && cmd_addr_q <= DBG_PERF_LAST &&
            cmd_addr_q[1:0] == 2'b00) begin
          dec_read_only = 1'b1;
          dec_core      = 1'b1;
          dec_rdata     = perf_padded[PERF_SEL_W'(cmd_addr_q[2+:PERF_SEL_W])];
        end else begin
          dec_known = 1'b0;
        end
      end
    endcase
    dec_err = !dec_known || (dec_read_only && cmd_write_q) || (dec_core && !core_live) ||
              (dec_halted && !stopped) || (dec_reg && !reg_file_ok);
  end

  assign mem_addr = {memaddr_q, 2'b00};
  assign mem_tcm_row = ptcm_row_present(mem_addr, TCM_ROWS);

  // a row past the program TCM depth goes to the load-store unit, which refuses it
  assign mem_in_tcm = (mem_addr & ~(PTCM_SIZE - 1)) == PTCM_ADDR && mem_tcm_row;

  // transfer sequencing
  // An access that is waiting on the core ends with an error when the core enters reset.
  always_comb begin
    state_d  = state_q;
    prdata_d = '0;
    unique case (state_q)
      DBG_ST_IDLE: begin
        if (setup) begin
          prdata_d = dec_rdata;
          if (dec_err || (!dec_reg && !dec_mem)) begin
            state_d = DBG_ST_RESP;
          end else if (dec_reg) begin
            state_d = DBG_ST_REG;
          end else if (mem_in_tcm) begin
            state_d = DBG_ST_TCM;
          end else begin
            state_d = DBG_ST_MEM;
          end
        end
      end
      DBG_ST_RESP: state_d = DBG_ST_IDLE;
      DBG_ST_REG: state_d = DBG_ST_REG_DATA;
      DBG_ST_REG_DATA: begin
        state_d  = DBG_ST_RESP;
        prdata_d = reg_rdata_q;
      end
      DBG_ST_MEM: begin
        if (mem_req_o.valid && mem_gnt_i) begin
          state_d = mem_rsp_i.valid ? DBG_ST_RESP : DBG_ST_MEM_RSP;
        end
      end
      DBG_ST_MEM_RSP: begin
        if (mem_rsp_i.valid) state_d = DBG_ST_RESP;
      end
      DBG_ST_TCM: begin
        if (tcm_gnt_i) state_d = write_q ? DBG_ST_RESP : DBG_ST_TCM_RSP;
      end
      DBG_ST_TCM_RSP: begin
        if (tcm_rsp_i.valid) begin
          state_d  = DBG_ST_RESP;
          prdata_d = tcm_rsp_i.rdata[mem_addr[2+:WORD_SEL_W]*XLEN+:XLEN];
        end
      end
      default: state_d = DBG_ST_IDLE;
    endcase
    if ((state_q == DBG_ST_MEM || state_q == DBG_ST_MEM_RSP) && mem_rsp_i.valid) begin
      prdata_d = mem_rsp_i.rdata;
    end
    if (state_q != DBG_ST_IDLE && state_q != DBG_ST_RESP && !core_live) begin
      state_d = DBG_ST_RESP;
    end
  end

  always_comb begin
    err_d = err_q;
    if (setup) begin
      err_d = dec_err;
    end else if (state_q != DBG_ST_IDLE && state_q != DBG_ST_RESP) begin
      if (!core_live) err_d = 1'b1;
      if ((state_q == DBG_ST_MEM_RSP || state_q == DBG_ST_MEM) && mem_rsp_i.valid && mem_rsp_i.err)
        err_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge dbg_early_n) begin
    if (!dbg_early_n) begin
      state_q <= DBG_ST_IDLE;
      err_q   <= 1'b0;
      write_q <= 1'b0;
      addr_q  <= '0;
      wdata_q <= '0;
    end else begin
      state_q <= state_d;
      err_q   <= err_d;
      if (setup) begin
        write_q <= cmd_write_q;
        addr_q  <= cmd_addr_q;
        wdata_q <= cmd_wdata_q;
      end
    end
  end

  // run control
  assign go_halt = commit_write && addr_q == DBG_CTRL && wdata_q[DCTRL_HALT] && !stopped;
  assign go_step = commit_write && addr_q == DBG_CTRL && wdata_q[DCTRL_STEP] && stopped;
  assign go_resume = commit_write && addr_q == DBG_CTRL && wdata_q[DCTRL_RESUME] &&
                     !wdata_q[DCTRL_STEP] && stopped;

  always_ff @(posedge clk_i or negedge dbg_early_n) begin
    if (!dbg_early_n) begin
      halt_pend_q   <= 1'b0;
      resume_pend_q <= 1'b0;
      resume_q      <= 1'b0;
      step_q        <= 1'b0;
      dpc_we_q      <= 1'b0;
    end else begin
      resume_q <= go_resume;
      step_q   <= go_step;
      dpc_we_q <= commit_write && addr_q == DBG_DPC;
      if (!core_live || stopped) begin
        halt_pend_q <= 1'b0;
      end else if (go_halt) begin
        halt_pend_q <= 1'b1;
      end
      if (!core_live) begin
        resume_pend_q <= 1'b0;
      end else if (go_resume || go_step) begin
        resume_pend_q <= 1'b1;
      end else if (!core_halted) begin
        resume_pend_q <= 1'b0;
      end
    end
  end

  // debug settings
  always_ff @(posedge clk_i or negedge dbg_early_n) begin
    if (!dbg_early_n) begin
      halt_on_reset_q <= 1'b0;
      bp_en_q         <= '0;
      bp_addr_q       <= '0;
      wp_lo_q         <= '0;
      wp_hi_q         <= '0;
      wpctrl_q        <= '0;
      regsel_file_q   <= '0;
      regsel_index_q  <= '0;
      memaddr_q       <= '0;
    end else if (commit_write) begin
      unique case (addr_q)
        DBG_CTRL: halt_on_reset_q <= wdata_q[DCTRL_HALT_ON_RESET];
        DBG_BPADDR0, DBG_BPADDR0 + 12'h4, DBG_BPADDR0 + 12'h8, DBG_BPADDR0 + 12'hC: begin
          bp_addr_q[addr_q[3:2]] <= wdata_q;
        end
        DBG_BPCTRL: bp_en_q <= wdata_q[BP_NUM-1:0];
        DBG_WP0LO: wp_lo_q[0] <= wdata_q;
        DBG_WP0HI: wp_hi_q[0] <= wdata_q;
        DBG_WP1LO: wp_lo_q[1] <= wdata_q;
        DBG_WP1HI: wp_hi_q[1] <= wdata_q;
        DBG_WPCTRL: wpctrl_q <= wdata_q[WP_NUM*WPCTRL_FIELD-1:0];
        DBG_REGSEL: begin
          regsel_file_q  <= wdata_q[3:0];
          regsel_index_q <= wdata_q[15:8];
        end
        DBG_MEMADDR: memaddr_q <= wdata_q[XLEN-1:2];
        default: ;
      endcase
    end
  end

  // A granted memory access that a debug reset abandoned still gets its response, so the
  // outstanding flag lives on the core reset and holds off the next access until it drains.
  always_ff @(posedge clk_i or negedge core_early_n) begin
    if (!core_early_n) begin
      mem_outstanding_q <= 1'b0;
    end else begin
      mem_outstanding_q <= (mem_outstanding_q || (mem_req_o.valid && mem_gnt_i)) &&
                           !mem_rsp_i.valid;
    end
  end

  // toward the core
  // Every signal here leaves registers that the early reset clears, at least two stages behind
  // the port layer, so none needs a gate of its own in the debug reset.
  assign dbg_reset_o = core_live && !dbg_live;
  assign halt_req_o = core_live && halt_pend_q;
  assign resume_req_o = core_live && resume_q;
  assign step_req_o = core_live && step_q;
  assign halt_on_reset_o = halt_on_reset_q;
  assign dpc_we_o = core_live && dpc_we_q;
  assign dpc_wdata_o = wdata_q;

  assign bp_en_o = bp_en_q;
  assign bp_addr_o = bp_addr_q;
  assign wp_lo_o = wp_lo_q;
  assign wp_hi_o = wp_hi_q;

  for (genvar w = 0; w < WP_NUM; w++) begin : g_wp
    assign wp_en_o[w] = wpctrl_q[w*WPCTRL_FIELD];
    assign wp_on_load_o[w] = wpctrl_q[w*WPCTRL_FIELD+1];
    assign wp_on_store_o[w] = wpctrl_q[w*WPCTRL_FIELD+2];
    assign wp_fault_o[w] = !wpctrl_q[w*WPCTRL_FIELD+3];
  end

  // Z and W take the codes of X, Y, XA and YA on the request of their own pair
  function automatic logic [2:0] pair1_code(logic [3:0] file);
    unique case (file)
      DSEL_Z:  return DREG_X;
      DSEL_W:  return DREG_Y;
      DSEL_ZA: return DREG_XA;
      default: return DREG_YA;
    endcase
  endfunction

  always_comb begin
    for (int q = 0; q < BLOCKS / 2; q++) begin
      reg_req_o[q].valid = core_live && state_q == DBG_ST_REG && regsel_file_q[3] == 1'(q);
      reg_req_o[q].write = write_q;
      reg_req_o[q].file  = q == 0 ? regsel_file_q[2:0] : pair1_code(regsel_file_q);
      reg_req_o[q].index = regsel_index_q;
      reg_req_o[q].wdata = wdata_q;
    end

    mem_req_o.valid = core_live && state_q == DBG_ST_MEM && !mem_outstanding_q;
    mem_req_o.write = write_q;
    mem_req_o.addr  = mem_addr;
    mem_req_o.wdata = wdata_q;

    tcm_req_o.valid = core_live && state_q == DBG_ST_TCM;
    tcm_req_o.write = write_q;
    tcm_req_o.addr  = mem_addr[TCM_OFFSET_W-1:0];
    tcm_req_o.strb  = '0;
    if (write_q) tcm_req_o.strb[mem_addr[2+:WORD_SEL_W]*(XLEN/8)+:XLEN/8] = '1;
    tcm_req_o.wdata = {ROW_WORDS{wdata_q}};
  end

  // answers
  `SMG_ASSERT(
      ApbRspTiming_A,
      apb_rsp_o.pready == (state_q == DBG_ST_RESP) && apb_rsp_o.pslverr == (state_q == DBG_ST_RESP && err_q),
      clk_i, dbg_rst_ni && apb_rst_n === 1'b1)
  `SMG_ASSERT(CommandBehindPort_A, cmd_valid_q |-> state_q == DBG_ST_IDLE, clk_i,
              dbg_rst_ni && apb_rst_n === 1'b1)

  // requests toward the core
  `SMG_ASSERT(RegReqOneCycle_A, reg_req_valid |=> !reg_req_valid, clk_i,
              dbg_rst_ni && dbg_early_n === 1'b1)
  `SMG_ASSERT(RegFileLegal_A, reg_req_valid |-> reg_file_ok, clk_i,
              dbg_rst_ni && dbg_early_n === 1'b1)
  `SMG_ASSERT_STATIC(BlocksLegal_S, BLOCKS == 2 || BLOCKS == 4)
  `SMG_ASSERT(MemReqHeld_A,
              mem_req_o.valid && !mem_gnt_i && core_live |=> mem_req_o.valid || !core_live, clk_i,
              dbg_rst_ni && dbg_early_n === 1'b1)
  `SMG_ASSERT(TcmReqHeld_A,
              tcm_req_o.valid && !tcm_gnt_i && core_live |=> tcm_req_o.valid || !core_live, clk_i,
              dbg_rst_ni && dbg_early_n === 1'b1)
  // halted and the request gates follow the same synchronized core reset
  `SMG_ASSERT(AccessOnlyHalted_A,
              reg_req_valid || mem_req_o.valid || tcm_req_o.valid |-> core_halted, clk_i,
              dbg_rst_ni && dbg_early_n === 1'b1)
  `SMG_ASSERT(ResumeOrStep_A, !(resume_q && step_q), clk_i, dbg_rst_ni && dbg_early_n === 1'b1)
  `SMG_ASSERT(RunControlKnown_A, !$isunknown({halt_req_o, resume_req_o, step_req_o, dpc_we_o}),
              clk_i, dbg_rst_ni && dbg_early_n === 1'b1)
  // A reset that starts low in a simulation from random state clears nothing before the first
  // edge, so that edge is not checked.
  `SMG_ASSERT(
      IdleInDebugReset_A,
      ##1 !dbg_live |-> !halt_req_o && !resume_req_o && !step_req_o && !dpc_we_o && !halt_on_reset_o && bp_en_o == '0 && wp_en_o == '0 && !reg_req_valid && !mem_req_o.valid && !tcm_req_o.valid,
      clk_i, 1'b1)
  `SMG_COVER(DebugResetWhileHalted_C, $fell(dbg_early_n) && core_halted, clk_i, 1'b1)

endmodule
