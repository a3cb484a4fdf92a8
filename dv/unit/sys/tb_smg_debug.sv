`timescale 1ns / 1ps

module tb_smg_debug;
  import smg_pkg::*;

  localparam word_t BOOT_PC = 32'h0008_0000;
  localparam word_t DATA_ADDR = 32'h0000_1200;
  localparam word_t EXT_ADDR = 32'h4000_0040;
  localparam word_t FAULT_ADDR = 32'hF000_0010;
  localparam word_t TCM_ADDR = 32'h0008_0A04;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dbg_rst_n = 1'b0;
  apb_req_t apb_req = '0;
  apb_rsp_t apb_rsp;
  logic halt_req, resume_req, step_req, halt_on_reset, dbg_reset;
  logic halted = 1'b0;
  halt_reason_e halt_reason = HALT_NONE;
  logic core_idle = 1'b0;
  word_t dpc = '0;
  logic [7:0] dlevel = '0;
  logic dpc_we;
  word_t dpc_wdata;
  logic [3:0] bp_en;
  word_t [3:0] bp_addr;
  logic [1:0][31:0] wp_lo, wp_hi;
  logic [1:0] wp_en, wp_on_load, wp_on_store, wp_fault;
  dbg_reg_req_t reg_req;
  word_t [DREG_UNITS-1:0] unit_rdata;
  word_t sys_rdata;
  dbg_mem_req_t mem_req;
  logic mem_gnt;
  dbg_mem_rsp_t mem_rsp;
  tcm_req_t tcm_req;
  logic tcm_gnt;
  tcm_rsp_t tcm_rsp;
  word_t [PERF_NUM-1:0] perf;
  logic core_rst_n, port_rst_n;

  int passed = 0;
  int failed = 0;

  always #1.39 clk = ~clk;

  smg_debug u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dbg_rst_ni     (dbg_rst_n),
      .apb_req_i      (apb_req),
      .apb_rsp_o      (apb_rsp),
      .halt_req_o     (halt_req),
      .resume_req_o   (resume_req),
      .step_req_o     (step_req),
      .halt_on_reset_o(halt_on_reset),
      .dbg_reset_o    (dbg_reset),
      .halted_i       (halted),
      .halt_reason_i  (halt_reason),
      .core_idle_i    (core_idle),
      .dpc_i          (dpc),
      .dlevel_i       (dlevel),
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
      .unit_rdata_i   (unit_rdata),
      .sys_rdata_i    (sys_rdata),
      .mem_req_o      (mem_req),
      .mem_gnt_i      (mem_gnt),
      .mem_rsp_i      (mem_rsp),
      .tcm_req_o      (tcm_req),
      .tcm_gnt_i      (tcm_gnt),
      .tcm_rsp_i      (tcm_rsp),
      .perf_i         (perf),
      .core_rst_no    (core_rst_n),
      .port_rst_no    (port_rst_n)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // core model: run control, registers, data memory port and program TCM
  word_t regs[8][256];

  // the register files answer in the cycle of the request; only the addressed unit drives
  // a value, the others drive a marker that must never reach PRDATA
  always_comb begin
    unit_rdata = {DREG_UNITS{32'hBAD0_BAD0}};
    sys_rdata  = 32'hBAD0_BAD0;
    if (reg_req.valid) begin
      unique case (reg_req.file)
        DREG_X, DREG_XA: unit_rdata[0] = regs[reg_req.file][reg_req.index];
        DREG_Y, DREG_YA: unit_rdata[1] = regs[reg_req.file][reg_req.index];
        DREG_J: unit_rdata[2] = regs[reg_req.file][reg_req.index];
        DREG_K: unit_rdata[3] = regs[reg_req.file][reg_req.index];
        DREG_BL: begin
          unit_rdata[2] = regs[reg_req.file][reg_req.index] & 32'h0000_FFFF;
          unit_rdata[3] = regs[reg_req.file][reg_req.index] & 32'hFFFF_0000;
        end
        default: sys_rdata = regs[reg_req.file][reg_req.index];
      endcase
    end
  end
  word_t dmem[word_t];
  word_t tcm[word_t];
  int halt_delay = -1;
  int step_left = -1;
  typedef struct {
    dbg_mem_req_t req;
    int delay;
  } mem_access_t;
  mem_access_t mem_queue[$];
  int mem_latency = 3;
  int requests_seen = 0;
  int resumes = 0;

  function automatic word_t mem_init(word_t addr);
    return addr ^ 32'h5A5A_0000;
  endfunction

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      halted <= 1'b0;
      halt_reason <= HALT_NONE;
      dpc <= BOOT_PC;
      dlevel <= '0;
      halt_delay <= -1;
      step_left <= -1;
      mem_queue.delete();
      mem_rsp <= '0;
      tcm_rsp <= '0;
    end else begin
      // leaving reset
      if (!$past(core_rst_n) && halt_on_reset) begin
        halted <= 1'b1;
        halt_reason <= HALT_RESET;
        dpc <= BOOT_PC;
      end
      if (!halted && halt_req && halt_delay < 0) halt_delay <= $urandom_range(1, 4);
      if (halt_delay == 0) begin
        halted <= 1'b1;
        halt_reason <= HALT_REQ;
        dpc <= dpc + 32'h10;
        dlevel <= 8'($urandom());
      end
      if (halt_delay >= 0) halt_delay <= halt_delay - 1;
      if (halted && (resume_req || dbg_reset)) begin
        halted <= 1'b0;
        halt_reason <= HALT_NONE;
        resumes++;
      end
      if (halted && step_req) begin
        halted <= 1'b0;
        halt_reason <= HALT_NONE;
        step_left <= $urandom_range(2, 6);
      end
      if (step_left == 0) begin
        halted <= 1'b1;
        halt_reason <= HALT_STEP;
        dpc <= dpc + 32'h4;
      end
      if (step_left >= 0) step_left <= step_left - 1;
      if (dpc_we) dpc <= dpc_wdata;

      // registers, read data the cycle after the request
      if (reg_req.valid) begin
        requests_seen++;
        check(halted, "register request while running");
        if (reg_req.write) regs[reg_req.file][reg_req.index] = reg_req.wdata;
      end

      // data memory port 0, pipelined: a new access may be granted as the last one answers
      mem_rsp <= '0;
      foreach (mem_queue[i]) mem_queue[i].delay--;
      if (mem_queue.size() > 0 && mem_queue[0].delay == 0) begin
        automatic dbg_mem_req_t done = mem_queue.pop_front().req;
        mem_rsp.valid <= 1'b1;
        mem_rsp.err   <= done.addr[31:28] == 4'hF;
        if (done.addr[31:28] != 4'hF) begin
          if (done.write) begin
            dmem[done.addr] = done.wdata;
          end else begin
            mem_rsp.rdata <= dmem.exists(done.addr) ? dmem[done.addr] : mem_init(done.addr);
          end
        end
      end
      if (mem_req.valid && mem_gnt) begin
        requests_seen++;
        check(halted, "memory request while running");
        mem_queue.push_back('{req: mem_req, delay: mem_latency});
      end

      // program TCM: data the cycle after the grant
      tcm_rsp <= '0;
      if (tcm_req.valid && tcm_gnt) begin
        automatic word_t row = {16'h0008, tcm_req.addr[15:5], 5'b0};
        requests_seen++;
        check(halted, "TCM request while running");
        for (int w = 0; w < 8; w++) begin
          if (tcm_req.write && &tcm_req.strb[4*w+:4]) tcm[row+4*w] = tcm_req.wdata[32*w+:32];
          check(!tcm_req.write || ^tcm_req.strb[4*w+:4] == 1'b0, "TCM strobes cover whole words");
        end
        check(!tcm_req.write || $countones(tcm_req.strb) == 4, "TCM write of one word");
        if (!tcm_req.write) begin
          tcm_rsp.valid <= 1'b1;
          for (int w = 0; w < 8; w++) begin
            tcm_rsp.rdata[32*w+:32] <= tcm.exists(row + 4 * w) ? tcm[row+4*w] :
                mem_init(row + 4 * w);
          end
        end
      end
    end
  end

  // like port 0, a new access is granted only when the last one answers
  always @(negedge clk) begin
    mem_gnt <= (mem_queue.size() == 0 || mem_queue[0].delay == 1) && $urandom_range(0, 2) == 0;
    tcm_gnt <= $urandom_range(0, 1) == 0;
  end

  // APB requester
  task automatic apb(input logic [11:0] addr, input bit write, input word_t wdata,
                     output word_t rdata, output bit err);
    int waited = 0;
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = addr;
    apb_req.pwrite = write;
    apb_req.pwdata = wdata;
    @(negedge clk);
    apb_req.penable = 1'b1;
    while (!apb_rsp.pready && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 400, $sformatf("APB transfer to %h answered", addr));
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    @(negedge clk);
    apb_req = '0;
  endtask

  task automatic wr(logic [11:0] addr, word_t data, bit want_err, string what);
    word_t rdata;
    bit err;
    apb(addr, 1'b1, data, rdata, err);
    check(err == want_err, $sformatf("%s: write %h PSLVERR %0b, want %0b", what, addr, err, want_err
          ));
  endtask

  task automatic rd(logic [11:0] addr, word_t want, bit want_err, string what, word_t mask = '1);
    word_t rdata;
    bit err;
    apb(addr, 1'b0, '0, rdata, err);
    check(err == want_err && (err || (rdata & mask) == (want & mask)), $sformatf(
          "%s: read %h got %h PSLVERR %0b, want %h PSLVERR %0b",
          what,
          addr,
          rdata,
          err,
          want,
          want_err
          ));
  endtask

  task automatic wait_halted(halt_reason_e reason, string what);
    word_t rdata;
    bit err;
    int tries = 0;
    do begin
      apb(DBG_STATUS, 1'b0, '0, rdata, err);
      tries++;
    end while (!rdata[0] && tries < 50);
    check(rdata[0] && rdata[3:1] == reason, $sformatf(
          "%s: DSTATUS %h, want halted with reason %0d", what, rdata, reason));
  endtask

  // tests
  task automatic test_register_map();
    word_t value;
    for (int i = 0; i < 4; i++) begin
      value = $urandom();
      wr(DBG_BPADDR0 + 12'(4 * i), value, 0, "BPADDR");
      rd(DBG_BPADDR0 + 12'(4 * i), value, 0, "BPADDR");
      check(bp_addr[i] == value, "breakpoint address output");
    end
    wr(DBG_BPCTRL, 32'hFFFF_FFFA, 0, "BPCTRL");
    rd(DBG_BPCTRL, 32'hA, 0, "BPCTRL reserved bits");
    check(bp_en == 4'hA, "breakpoint enables output");
    wr(DBG_WP0LO, 32'h100, 0, "WP0LO");
    wr(DBG_WP0HI, 32'h1FF, 0, "WP0HI");
    wr(DBG_WP1LO, 32'h2000, 0, "WP1LO");
    wr(DBG_WP1HI, 32'h2003, 0, "WP1HI");
    rd(DBG_WP0HI, 32'h1FF, 0, "WP0HI");
    rd(DBG_WP1LO, 32'h2000, 0, "WP1LO");
    wr(DBG_WPCTRL, 32'hFFFF_FF3D, 0, "WPCTRL");
    rd(DBG_WPCTRL, 32'h3D, 0, "WPCTRL reserved bits");
    check(
        wp_lo[0] == 32'h100 && wp_hi[0] == 32'h1FF && wp_lo[1] == 32'h2000 && wp_hi[1] == 32'h2003,
        "watchpoint ranges");
    check(wp_en == 2'b11 && wp_on_load == 2'b10 && wp_on_store == 2'b01 && wp_fault == 2'b10,
          $sformatf(
          "watchpoint controls en %b ld %b st %b fault %b", wp_en, wp_on_load, wp_on_store, wp_fault
          ));
    wr(DBG_REGSEL, 32'hFFFF_FFFF, 0, "REGSEL");
    rd(DBG_REGSEL, 32'h0000_FF0F, 0, "REGSEL fields");
    wr(DBG_MEMADDR, 32'h1234_5677, 0, "MEMADDR");
    rd(DBG_MEMADDR, 32'h1234_5674, 0, "MEMADDR is a word address");
    wr(DBG_CTRL, 32'h8, 0, "DCTRL HALT_ON_RESET");
    rd(DBG_CTRL, 32'h8, 0, "DCTRL reads HALT_ON_RESET only");
    check(halt_on_reset, "halt on reset output");
    wr(DBG_CTRL, 32'h0, 0, "DCTRL");
    for (int i = 0; i < PERF_NUM; i++) rd(DBG_PERF0 + 12'(4 * i), perf[i], 0, "PERF");
    rd(12'h0AC, perf[11], 0, "HFMA_OPS last in PERF");
    rd(DBG_DLEVEL, word_t'(dlevel), 0, "DLEVEL");
    rd(DBG_DPC, dpc, 0, "DPC read while running");
    rd(DBG_STATUS, 32'h0, 0, "DSTATUS running");
  endtask

  task automatic test_errors();
    logic [11:0] unlisted[] = '{
        12'h001,
        12'h018 + 12'h1,
        12'h024,
        12'h02C,
        12'h044,
        12'h058,
        12'h068,
        12'h07C,
        12'h0B0,
        12'h0B4,
        12'h100,
        12'hFFC
    };
    int requests_before = requests_seen;
    foreach (unlisted[i]) begin
      rd(unlisted[i], '0, 1, "unlisted offset");
      wr(unlisted[i], '1, 1, "unlisted offset");
    end
    wr(DBG_STATUS, '1, 1, "DSTATUS is read only");
    wr(DBG_DLEVEL, '1, 1, "DLEVEL is read only");
    wr(DBG_PERF0 + 12'h8, '1, 1, "PERF is read only");
    wr(DBG_BPADDR0, 32'h55, 0, "BPADDR");
    wr(DBG_BPADDR0 + 12'h1, 32'h77, 1, "unaligned offset");
    rd(DBG_BPADDR0, 32'h55, 0, "failed write changed nothing");
    rd(DBG_REGDATA, '0, 1, "register read while running");
    wr(DBG_REGDATA, '0, 1, "register write while running");
    rd(DBG_MEMDATA, '0, 1, "memory read while running");
    wr(DBG_MEMDATA, '0, 1, "memory write while running");
    wr(DBG_DPC, 32'h1234, 1, "DPC write while running");
    check(requests_seen == requests_before, "no request reached the core");
  endtask

  task automatic test_halt_and_access();
    word_t value;
    wr(DBG_CTRL, 32'h1, 0, "halt request");
    wait_halted(HALT_REQ, "halt request");
    check(!halt_req, "halt request drops once halted");
    rd(DBG_DLEVEL, word_t'(dlevel), 0, "DLEVEL while halted");

    // registers
    for (int i = 0; i < 6; i++) begin
      automatic logic [2:0] file = 3'($urandom_range(0, 7));
      automatic logic [7:0] index = 8'($urandom_range(0, 31));
      value = $urandom();
      wr(DBG_REGSEL, {16'h0, index, 5'h0, file}, 0, "REGSEL");
      wr(DBG_REGDATA, value, 0, "register write");
      check(regs[file][index] == value, "register written in the core");
      rd(DBG_REGDATA, value, 0, "register read back");
    end

    // files 8 to 15 have no register in the two-block build
    for (int file = 8; file < 16; file++) begin
      automatic int seen_before = requests_seen;
      wr(DBG_REGSEL, {16'h0, 8'd3, 4'h0, 4'(file)}, 0, "REGSEL");
      rd(DBG_REGSEL, {16'h0, 8'd3, 4'h0, 4'(file)}, 0, "REGSEL holds the file");
      wr(DBG_REGDATA, 32'h5A5A_5A5A, 1, "register write of a file without registers");
      rd(DBG_REGDATA, '0, 1, "register read of a file without registers");
      check(requests_seen == seen_before, "no register request for a file without registers");
      check(regs[file[2:0]][3] !== 32'h5A5A_5A5A, "the low file bits were not written");
    end

    // data memory, external memory, faults and the program TCM
    wr(DBG_MEMADDR, DATA_ADDR, 0, "MEMADDR");
    rd(DBG_MEMDATA, mem_init(DATA_ADDR), 0, "data memory read");
    wr(DBG_MEMDATA, 32'hCAFE_F00D, 0, "data memory write");
    rd(DBG_MEMDATA, 32'hCAFE_F00D, 0, "data memory read back");
    wr(DBG_MEMADDR, EXT_ADDR, 0, "MEMADDR");
    wr(DBG_MEMDATA, 32'h0BAD_CAFE, 0, "external write");
    rd(DBG_MEMDATA, 32'h0BAD_CAFE, 0, "external read back");
    wr(DBG_MEMADDR, FAULT_ADDR, 0, "MEMADDR");
    rd(DBG_MEMDATA, '0, 1, "faulting read");
    wr(DBG_MEMDATA, '0, 1, "faulting write");
    wr(DBG_MEMADDR, TCM_ADDR, 0, "MEMADDR");
    rd(DBG_MEMDATA, mem_init(TCM_ADDR), 0, "TCM read");
    wr(DBG_MEMDATA, 32'h600D_C0DE, 0, "TCM write");
    check(tcm[TCM_ADDR] == 32'h600D_C0DE, "TCM word written");
    rd(DBG_MEMDATA, 32'h600D_C0DE, 0, "TCM read back");
    wr(DBG_MEMADDR, TCM_ADDR + 32'h1C, 0, "MEMADDR");
    wr(DBG_MEMDATA, 32'h7777_0001, 0, "TCM write of the last word of a row");
    rd(DBG_MEMDATA, 32'h7777_0001, 0, "TCM read back");
    rd(DBG_PERF0, perf[0], 0, "PERF while halted");

    // resume PC, step and resume
    wr(DBG_DPC, 32'h0008_0400, 0, "DPC write while halted");
    rd(DBG_DPC, 32'h0008_0400, 0, "DPC read back");
    check(dpc == 32'h0008_0400, "DPC written in the core");
    wr(DBG_CTRL, 32'h4, 0, "step");
    wait_halted(HALT_STEP, "step");
    check(dpc == 32'h0008_0404, "step ran from DPC");
    wr(DBG_CTRL, 32'h1, 0, "halt request while halted is ignored");
    check(!halt_req, "no halt request while halted");
    wr(DBG_CTRL, 32'h2, 0, "resume");
    repeat (3) @(negedge clk);
    rd(DBG_STATUS, 32'h0, 0, "running after resume", 32'h1);
    rd(DBG_REGDATA, '0, 1, "register read after resume");
    // resume then halt, back to back
    wr(DBG_CTRL, 32'h1, 0, "halt request");
    wait_halted(HALT_REQ, "halt request");
    wr(DBG_CTRL, 32'h2, 0, "resume");
    wr(DBG_CTRL, 32'h1, 0, "halt right after resume");
    wait_halted(HALT_REQ, "halt right after resume");
    wr(DBG_CTRL, 32'h2, 0, "resume");
  endtask

  // rst_ni alone, asserted between clock edges and in the middle of an access
  task automatic test_core_reset();
    word_t value;
    bit err;
    wr(DBG_BPADDR0 + 12'h4, 32'h0008_0123, 0, "BPADDR1");
    wr(DBG_BPCTRL, 32'h2, 0, "BPCTRL");
    wr(DBG_CTRL, 32'h1, 0, "halt request");
    wait_halted(HALT_REQ, "halt request");

    // reset while a memory read waits on a slow response
    mem_latency = 40;
    wr(DBG_MEMADDR, EXT_ADDR + 32'h8, 0, "MEMADDR");
    fork
      apb(DBG_MEMDATA, 1'b0, '0, value, err);
      begin
        repeat (10) @(posedge clk);
        #0.7 rst_n = 1'b0;
        #0.1 check(core_rst_n, "core reset waits for a clock edge");
        check(!port_rst_n, "port reset asserts with rst_ni");
        @(posedge clk);
        #0.1 check(core_rst_n, "core runs on at the first edge after rst_ni falls");
        @(posedge clk);
        #0.1 check(!core_rst_n, "core reset asserts at the second edge after rst_ni falls");
      end
    join
    check(err, "access waiting on the core ends with PSLVERR at a core reset");
    mem_latency = 3;

    rd(DBG_STATUS, 32'h100, 0, "DSTATUS core in reset");
    rd(DBG_DPC, '0, 1, "DPC during core reset");
    rd(DBG_DLEVEL, '0, 1, "DLEVEL during core reset");
    rd(DBG_PERF0, '0, 1, "PERF during core reset");
    rd(DBG_REGDATA, '0, 1, "REGDATA during core reset");
    wr(DBG_MEMDATA, '0, 1, "MEMDATA during core reset");
    wr(DBG_CTRL, 32'h9, 1, "halt request during core reset");
    rd(DBG_CTRL, 32'h0, 0, "failed DCTRL write changed nothing");
    wr(DBG_CTRL, 32'h8, 0, "HALT_ON_RESET during core reset");
    rd(DBG_BPADDR0 + 12'h4, 32'h0008_0123, 0, "debug registers keep their values");
    wr(DBG_BPADDR0 + 12'h8, 32'h0008_0456, 0, "debug registers stay writable");
    check(bp_en == 4'h2, "breakpoint enables kept");
    check(
        !halt_req && !resume_req && !step_req && !dbg_reset && !reg_req.valid && !mem_req.valid &&
          !tcm_req.valid && !dpc_we,
        "requests toward the core idle during its reset");

    // release between edges, then an access in the first cycle the core is out of reset
    @(posedge clk);
    #1.9 rst_n = 1'b1;
    @(posedge core_rst_n);
    fork
      begin
        #0.1 check(!port_rst_n, "port reset held at the edge that releases the core");
        @(posedge clk);
        #0.1 check(port_rst_n, "port reset released at the edge after the core");
      end
    join_none
    rd(DBG_DPC, BOOT_PC, 0, "DPC in the first cycle after the core reset");
    check(halted && halt_reason == HALT_RESET, "halted on leaving reset");
    rd(DBG_STATUS, {28'h0, 3'(HALT_RESET), 1'b1}, 0, "DSTATUS halted on reset");
    wr(DBG_MEMADDR, EXT_ADDR + 32'h10, 0, "MEMADDR");
    rd(DBG_MEMDATA, mem_init(EXT_ADDR + 32'h10), 0, "memory access after the core reset");
    wr(DBG_CTRL, 32'h2, 0, "resume from reset halt");
  endtask

  // dbg_rst_ni alone, while debug holds the core halted and an access waits
  task automatic test_debug_reset();
    word_t value;
    bit err;
    int resumes_before;
    logic [3:0] bp_before;
    wr(DBG_BPCTRL, 32'hF, 0, "BPCTRL");
    wr(DBG_WPCTRL, 32'h11, 0, "WPCTRL");
    wr(DBG_CTRL, 32'h8, 0, "HALT_ON_RESET");
    wr(DBG_CTRL, 32'h9, 0, "halt request");
    wait_halted(HALT_REQ, "halt request");
    wr(DBG_DPC, 32'h0008_0800, 0, "DPC");
    resumes_before = resumes;

    // reset while the port answers a transfer
    @(negedge clk);
    apb_req.psel   = 1'b1;
    apb_req.paddr  = DBG_BPCTRL;
    apb_req.pwrite = 1'b0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #0.2 check(!apb_rsp.pready, "no answer in the first access cycle");
    @(negedge clk);
    #0.2 check(!apb_rsp.pready, "no answer in the second access cycle");
    @(negedge clk);
    #0.2 check(apb_rsp.pready, "local read answered in its third access cycle");
    dbg_rst_n = 1'b0;
    #0.1 check(!apb_rsp.pready, "port drops its answer at the reset assertion");
    @(negedge clk);
    apb_req = '0;
    repeat (3) @(posedge clk);
    #0.3 dbg_rst_n = 1'b1;
    repeat (3) @(negedge clk);
    wr(DBG_BPCTRL, 32'hF, 0, "BPCTRL");
    wr(DBG_WPCTRL, 32'h11, 0, "WPCTRL");
    wr(DBG_CTRL, 32'h9, 0, "halt request");
    wait_halted(HALT_REQ, "halt request");
    wr(DBG_DPC, 32'h0008_0800, 0, "DPC");
    resumes_before = resumes;

    // a slow memory read, abandoned by the reset, still outstanding when the next one starts
    mem_latency = 200;
    wr(DBG_MEMADDR, EXT_ADDR + 32'h20, 0, "MEMADDR");
    fork
      begin
        @(negedge clk);
        apb_req.psel   = 1'b1;
        apb_req.paddr  = DBG_MEMDATA;
        apb_req.pwrite = 1'b0;
        @(negedge clk);
        apb_req.penable = 1'b1;
      end
      begin
        repeat (12) @(posedge clk);
        bp_before = bp_en;
        #0.4 dbg_rst_n = 1'b0;
        #0.1
check(
            bp_en == bp_before && !dbg_reset, "outputs toward the core hold until a clock edge");
        check(!apb_rsp.pready && !apb_rsp.pslverr,
              "port refuses transfers from the reset assertion");
      end
    join
    // the requester keeps its transfer up; the port answers nothing in reset
    repeat (3) @(posedge clk);
    #0.1
check(
          bp_en == 0 && wp_en == 0 && !halt_on_reset && !halt_req && !step_req && !resume_req &&
          dbg_reset,
          "debug controls cleared and the reset shown from the synchronized edge");
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      check(!apb_rsp.pready, "no transfer accepted during the debug reset");
    end
    check(dbg_reset, "debug reset shown to the core until its synchronized release");
    check(resumes == resumes_before + 1 && !halted, "core halted by debug resumed");
    check(dpc == 32'h0008_0800, "DPC kept across the debug reset");
    apb_req = '0;

    // release between edges with a transfer already waiting; it starts once the port is out of
    // reset, and the abandoned read's response is not taken for it
    fork
      rd(DBG_BPCTRL, 32'h0, 0, "transfer waiting across the debug reset release");
      begin
        repeat (2) @(posedge clk);
        #0.6 dbg_rst_n = 1'b1;
      end
    join
    wr(DBG_BPADDR0 + 12'h4, 32'h1234, 0, "BPADDR1");
    @(negedge clk);
    #0.3 dbg_rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1.7 dbg_rst_n = 1'b1;
    @(posedge u_dut.dbg_early_n);
    #0.1 check(!dbg_reset, "debug reset shown to the core until the synchronized release only");
    rd(DBG_BPADDR0 + 12'h4, 32'h0, 0, "first cycle after the debug reset");
    rd(DBG_CTRL, 32'h0, 0, "HALT_ON_RESET cleared");
    rd(DBG_MEMADDR, 32'h0, 0, "MEMADDR cleared");
    wr(DBG_CTRL, 32'h1, 0, "halt request");
    wait_halted(HALT_REQ, "halt request");
    wr(DBG_MEMADDR, EXT_ADDR + 32'h24, 0, "MEMADDR");
    check(mem_queue.size() > 0, "abandoned read still outstanding");
    rd(DBG_MEMDATA, mem_init(EXT_ADDR + 32'h24), 0, "no stale response after the debug reset");
    mem_latency = 3;
    wr(DBG_CTRL, 32'h2, 0, "resume");
  endtask

  // dbg_rst_ni just before the clock edge that ends the setup phase or one of the first three
  // access cycles of a write, with the requester reset by it too, so that its signals change at
  // the assertion. Only a write cut in its setup phase must leave the old value.
  task automatic test_reset_cut();
    for (int cut = 0; cut < 4; cut++) begin
      for (int target = 0; target < 2; target++) begin
        automatic logic [11:0] addr = target == 0 ? DBG_DPC : DBG_REGDATA;
        word_t old_value, new_value, after;
        wr(DBG_CTRL, 32'h1, 0, "halt request");
        wait_halted(HALT_REQ, "halt request");
        if (target == 1) begin
          wr(DBG_REGSEL, {16'h0, 8'd5, 4'h0, 4'(DREG_J)}, 0, "REGSEL");
          wr(DBG_REGDATA, $urandom(), 0, "register write");
        end
        old_value = target == 0 ? dpc : regs[DREG_J][5];
        new_value = old_value ^ ($urandom() | 32'h1);
        @(negedge clk);
        apb_req = '{psel: 1'b1, penable: 1'b0, pwrite: 1'b1, paddr: addr, pwdata: new_value};
        repeat (cut) begin
          @(negedge clk);
          apb_req.penable = 1'b1;
        end
        #1.3 dbg_rst_n = 1'b0;
        apb_req = '{
            psel: 1'b0,
            penable: 1'b0,
            pwrite: 1'($urandom()),
            paddr: 12'($urandom()),
            pwdata: $urandom()
        };
        #0.05 check(!apb_rsp.pready && !apb_rsp.pslverr, "cut transfer refused from the assertion");
        repeat (4) @(posedge clk);
        #0.5 dbg_rst_n = 1'b1;
        apb_req = '0;
        repeat (5) @(negedge clk);
        after = target == 0 ? dpc : regs[DREG_J][5];
        check(after == old_value || after == new_value, $sformatf(
              "write to %h cut at cycle %0d left %h, want %h or %h",
              addr,
              cut,
              after,
              old_value,
              new_value
              ));
        if (cut == 0) begin
          check(after == old_value, $sformatf("write to %h cut in its setup phase took effect", addr
                ));
        end
      end
    end
  endtask

  initial begin
    #1ms;
    $fatal(1, "tb_smg_debug timed out");
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < PERF_NUM; i++) perf[i] = $urandom();
    // rst_ni low over three edges, as the interface requires
    #9.1 rst_n = 1'b1;
    #1.1 dbg_rst_n = 1'b1;
    repeat (4) @(negedge clk);
    test_register_map();
    test_errors();
    test_halt_and_access();
    test_core_reset();
    test_debug_reset();
    test_reset_cut();
    repeat (5) @(negedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_smg_debug failed");
    $finish;
  end

endmodule
