module smg_tb_apb
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t req_o,
    input  apb_rsp_t rsp_i
);

  localparam int unsigned Timeout = 2000;

  localparam word_t CtrlHalt = 32'h1;
  localparam word_t CtrlResume = 32'h2;
  localparam word_t CtrlStep = 32'h4;
  localparam word_t CtrlHaltOnReset = 32'h8;

  apb_req_t req_q = '0;
  assign req_o = req_q;

  semaphore bus = new(1);
  bit halt_on_reset = 1'b0;
  bit background_on = 1'b0;
  bit in_access = 1'b0;
  bit aborted = 1'b0;
  longint transfers = 0;
  word_t memaddr = '0;
  longint model_checked = 0;

  // every completed transfer goes to the model, which predicts PSLVERR and read data and applies
  // the debugger's writes
  function automatic void to_model(bit is_write, logic [APB_AW-1:0] addr, word_t wdata,
                                   word_t rdata, bit err);
    bit live;
    live = lockstep_on && !stop_request;
    if (smg_dpi_dbg_access(
            int'(is_write), int'(addr), wdata, rdata, int'(err), core_reset_view, int'(live)
        ) != 0) begin
      note_fail($sformatf(
                "APB %s %03h differs from the model (case above)", is_write ? "write" : "read", addr
                ));
    end
    model_checked++;

    // the debugger reads and writes a register in the cycle before its answer
    if (live) ecc_outputs_follow("the debugger", cycle - 1);
    if (smg_dpi_ecc_ctl() != ecc_ctl_last) begin
      ecc_ctl_last   = smg_dpi_ecc_ctl();
      ecc_en_changed = cycle;
    end
    if (is_write && !err && addr == DBG_MEMADDR) memaddr = {wdata[31:2], 2'b00};
    if (is_write && !err && addr == DBG_MEMDATA) debug_store(memaddr, wdata);
  endfunction

  // a debug store lands in the shadow of data memory, and an external one is the AXI write just made
  function automatic void debug_store(word_t addr, word_t data);
    if (in_dmem(addr)) begin
      for (int b = 0; b < 4; b++) shadow[addr+b] = data[8*b+:8];
    end else if (!in_ptcm(addr)) begin
      int found;
      found = -1;
      for (int i = bus_writes.size() - 1; i >= 0 && found < 0; i--) begin
        if (bus_writes[i].addr[31:5] == addr[31:5] && bus_writes[i].strb == (32'hF << addr[4:0]) &&
            bus_writes[i].data[8*addr[4:0]+:32] == data)
          found = i;
      end
      check(found >= 0, $sformatf("the debug write to %08h was made on the AXI master", addr));
      if (found >= 0) bus_writes.delete(found);
    end
  endfunction

  always @(negedge rst_ni) smg_dpi_dbg_reset();
  always @(posedge rst_ni) smg_dpi_dbg_release();

  // one transfer; a debug reset in its middle abandons it
  task automatic transfer(input bit is_write, input logic [APB_AW-1:0] addr, input word_t wdata,
                          output word_t rdata, output bit err);
    int waited;
    bus.get();
    aborted = 1'b0;
    @(posedge clk_i);
    req_q <= '{psel: 1'b1, penable: 1'b0, pwrite: is_write, paddr: addr, pwdata: wdata};
    @(posedge clk_i);
    req_q.penable <= 1'b1;
    in_access = 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
      if (!rst_ni) aborted = 1'b1;
    end while (!aborted && rsp_i.pready !== 1'b1 && waited < Timeout);
    rdata = rsp_i.prdata;
    err = rsp_i.pslverr;
    in_access = 1'b0;
    if (!aborted && waited >= Timeout) note_fail($sformatf("APB: no PREADY for %03h", addr));
    if (!aborted && $isunknown({rsp_i.pslverr, rsp_i.prdata}) && !is_write) begin
      note_fail($sformatf("APB: unknown read data or PSLVERR at %03h", addr));
    end
    req_q <= '0;
    transfers++;
    if (!aborted && waited < Timeout) to_model(is_write, addr, wdata, rdata, err);
    bus.put();
  endtask

  task automatic write(input logic [APB_AW-1:0] addr, input word_t data,
                       input bit expect_err = 1'b0);
    word_t rdata;
    bit err;
    transfer(1'b1, addr, data, rdata, err);
    if (!aborted) begin
      check(err == expect_err, $sformatf(
            "APB write %03h = %08h: PSLVERR %0b, expected %0b", addr, data, err, expect_err));
    end
  endtask

  task automatic read(input logic [APB_AW-1:0] addr, output word_t data,
                      input bit expect_err = 1'b0);
    bit err;
    transfer(1'b0, addr, '0, data, err);
    if (!aborted) begin
      check(err == expect_err, $sformatf(
            "APB read %03h: PSLVERR %0b, expected %0b", addr, err, expect_err));
    end
  endtask

  task automatic ctrl(word_t bits);
    write(DBG_CTRL, bits | (halt_on_reset ? CtrlHaltOnReset : '0));
  endtask

  task automatic set_halt_on_reset(bit on);
    halt_on_reset = on;
    ctrl('0);
  endtask

  task automatic wait_halted(input int timeout, output bit ok);
    word_t value;
    ok = 1'b0;
    for (int i = 0; i < timeout / 8 && !ok; i++) begin
      read(DBG_STATUS, value);
      ok = value[0];
      if (!ok) repeat (4) @(posedge clk_i);
    end
  endtask

  task automatic halt(output bit ok);
    ctrl(CtrlHalt);
    wait_halted(4000, ok);
    check(ok, "debug halt request did not halt the core");
  endtask

  task automatic resume();
    ctrl(CtrlResume);
  endtask

  task automatic step();
    ctrl(CtrlStep);
  endtask

  task automatic status(output word_t value);
    read(DBG_STATUS, value);
  endtask

  task automatic reg_read(input int file, input int index, output word_t value);
    write(DBG_REGSEL, word_t'(file) | (word_t'(index) << 8));
    read(DBG_REGDATA, value);
  endtask

  task automatic reg_write(input int file, input int index, input word_t value);
    write(DBG_REGSEL, word_t'(file) | (word_t'(index) << 8));
    write(DBG_REGDATA, value);
  endtask

  task automatic mem_read(input word_t addr, output word_t value, input bit expect_err = 1'b0);
    write(DBG_MEMADDR, addr);
    read(DBG_MEMDATA, value, expect_err);
  endtask

  // a debug read whose PSLVERR the model predicts from the bits flipped in the word
  task automatic mem_read_checked(input word_t addr, output word_t value, output bit err);
    write(DBG_MEMADDR, addr);
    transfer(1'b0, DBG_MEMDATA, '0, value, err);
  endtask

  task automatic mem_write(input word_t addr, input word_t value, input bit expect_err = 1'b0);
    write(DBG_MEMADDR, addr);
    write(DBG_MEMDATA, value, expect_err);
  endtask

  // PERF order: CYCLE_LO, CYCLE_HI, LINES, INSTRS, STALL_IL, STALL_WAIT, STALL_FRZ, BANK_DMA,
  // MISPRED, FMA_OPS, MAC_OPS, HFMA_OPS
  task automatic perf(input int index, output word_t value);
    read(DBG_PERF0 + 12'(4 * index), value);
  endtask

  task automatic cycles(output longint unsigned value);
    word_t lo;
    word_t hi;
    perf(0, lo);
    perf(1, hi);
    value = {hi, lo};
  endtask

  // debug-only registers, read while the core runs or is in reset
  initial begin
    forever begin
      @(posedge clk_i);
      if (background_on && rst_ni) begin
        word_t value;
        if ($urandom_range(1) == 0) read(DBG_STATUS, value);
        else read(DBG_BPADDR0 + 12'(4 * $urandom_range(BP_NUM - 1)), value);
      end
    end
  end

endmodule
