module smg_tb_cases_dcache
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     halted_i,
    input axi_req_t axi_req_i,
    input axi_rsp_t axi_rsp_i,
    input apb_rsp_t apb_rsp_i
);

  import "DPI-C" function int smg_dc_sweep_count();
  import "DPI-C" function int unsigned smg_dc_sweep_line(input int index);
  import "DPI-C" function int unsigned smg_dc_sweep_prior(input int index);
  import "DPI-C" function int smg_dc_sweep_reference(input int index);
  import "DPI-C" function int smg_dc_sweep_present(input int index);
  import "DPI-C" function int smg_dc_sweep_quiet(input int index);
  import "DPI-C" function string smg_dc_sweep_what(input int index);
  import "DPI-C" function int smg_dc_own_count();
  import "DPI-C" function int unsigned smg_dc_own_pc(
    input int index,
    input int line
  );
  import "DPI-C" function int smg_dc_own_refills(
    input int index,
    input int phase
  );
  import "DPI-C" function int unsigned smg_dc_own_refill_line(
    input int index,
    input int phase,
    input int k
  );

  // words and lines shared with the C cases
  localparam word_t Info = 32'h0000_0D00;
  localparam int InfoRefills = 0;
  localparam int InfoExceptions = 1;
  localparam int InfoTimed = 2;
  localparam int InfoTimes = 4;
  localparam word_t Cached = 32'h4000_0000;
  localparam word_t Device = 32'h9000_0000;
  localparam word_t CachedErr = 32'h7000_0000;
  localparam word_t DeviceErr = 32'hE000_0000;
  localparam word_t WayStride = 32'h2000;
  localparam word_t MarkedLines = Cached + 32'h4000;
  localparam word_t DebugLines = Cached + 32'h5000;
  localparam word_t LatencyLines = Cached + 32'h6000;
  localparam word_t ToggleDebugLines = Cached + 32'hA400;
  localparam word_t DcctlEn = 32'h1;
  localparam int IrqSource = 5;

  // plan goals
  localparam int MissExcessMax = 6;
  localparam real FirQ15CachedGoal = 0.80;

  // four-block kernel info block, which the cached FIR shares
  localparam word_t KernelInfo = 32'h0000_0C00;
  localparam word_t KernelMarkPass = 32'hB400_0000;
  localparam word_t KernelMarkDone = 32'hB4D0_B4D0;
  localparam int KernelPass0 = 9;
  localparam int KernelPassWords = 4;

  // data reads and writes of the AXI master since the last core reset

  // ARVALID's rise is kept beside the AR handshake, so that a figure can leave out the cycles
  // that ARREADY held the address back
  typedef struct {
    word_t  addr;
    int     size;
    longint valid_at;
    longint ar_at;
    longint r_at;
    bit     answered;
  } bus_read_t;

  bus_read_t reads[$];
  word_t write_addrs[$];
  longint refill_reads = 0;
  longint ar_valid_at = -1;

  // instruction refills, from AR to the last R beat
  typedef struct {
    longint ar_at;
    longint end_at;
  } fetch_refill_t;

  fetch_refill_t fetch_refills[$];

  function automatic bit refill_shaped(axi_ax_t ar);
    return ar.id == AXI_ID_DATA && ar.size == 3'd5 && ar.addr[4:0] == 5'd0 && ar.addr < DEVICE_BASE &&
        !in_dmem(ar.addr) && !in_ptcm(ar.addr);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      write_addrs.delete();
      fetch_refills.delete();
      refill_reads = 0;
      ar_valid_at  = -1;
    end else begin
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready && axi_req_i.ar.id == AXI_ID_REFILL)
        fetch_refills.push_back('{ar_at: cycle, end_at: -1});
      if (axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.id == AXI_ID_REFILL && axi_rsp_i.r.last) begin
        foreach (fetch_refills[i]) begin
          if (fetch_refills[i].end_at < 0) begin
            fetch_refills[i].end_at = cycle;
            break;
          end
        end
      end
      if (axi_req_i.ar_valid && axi_req_i.ar.id == AXI_ID_DATA && ar_valid_at < 0) begin
        ar_valid_at = cycle;
      end
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready && axi_req_i.ar.id == AXI_ID_DATA) begin
        bus_read_t r;
        r.addr = axi_req_i.ar.addr;
        r.size = int'(axi_req_i.ar.size);
        r.valid_at = ar_valid_at;
        r.ar_at = cycle;
        ar_valid_at = -1;
        r.r_at = -1;
        r.answered = 1'b0;
        reads.push_back(r);
        if (refill_shaped(axi_req_i.ar)) refill_reads++;
      end
      if (axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.id == AXI_ID_DATA) begin
        for (int i = 0; i < reads.size(); i++) begin
          if (!reads[i].answered) begin
            reads[i].answered = 1'b1;
            reads[i].r_at = cycle;
            break;
          end
        end
      end
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) write_addrs.push_back(axi_req_i.aw.addr);
    end
  end

  function automatic int read_index(word_t addr, int from = 0);
    for (int i = from; i < reads.size(); i++) if (reads[i].addr == addr) return i;
    return -1;
  endfunction

  function automatic int reads_of(word_t addr);
    int n;
    n = 0;
    foreach (reads[i]) if (reads[i].addr == addr) n++;
    return n;
  endfunction

  function automatic longint refills_since(int from);
    longint n;
    n = 0;
    for (int i = from; i < reads.size(); i++)
    if (reads[i].size == 5 && reads[i].addr < DEVICE_BASE) n++;
    return n;
  endfunction

  // an instruction refill on the bus from a little before the AR of a read to its R
  function automatic bit fetch_beside(int index);
    foreach (fetch_refills[i]) begin
      if (fetch_refills[i].ar_at <= reads[index].r_at &&
          (fetch_refills[i].end_at < 0 || fetch_refills[i].end_at + 4 >= reads[index].ar_at))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic word_t info(int index);
    return dmem_expected_word(Info + 4 * index);
  endfunction

  task automatic wait_mark(word_t value, longint timeout, output bit ok);
    ok = 1'b0;
    for (longint i = 0; i < timeout && !ok && !stop_request; i++) begin
      @(posedge clk_i);
      ok = mark == value;
    end
    check(ok || stop_request, $sformatf("%s reaches mark %0h (mark is %0h)", test_name, value, mark
          ));
  endtask

  // the next refill read on the bus, its index in the log
  task automatic wait_refill(int timeout, output int index);
    int from;
    from  = reads.size();
    index = -1;
    for (int i = 0; i < timeout && index < 0 && !stop_request; i++) begin
      @(posedge clk_i);
      for (int k = from; k < reads.size(); k++) begin
        if (reads[k].size == 5 && reads[k].addr < DEVICE_BASE) begin
          index = k;
          break;
        end
      end
    end
    check(index >= 0 || stop_request, "a refill read appears on the bus");
  endtask

  task automatic resume();
    tb_top.u_apb.resume();
    for (int i = 0; i < 100 && halted_i; i++) @(posedge clk_i);
    check(!halted_i, "the core resumes");
  endtask

  // every case: the result triples, the refills against the bus, and the exceptions it raised

  task automatic at_end();
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (smg_dpi_done() != 1) return;
    tb_top.check_results();
    $display("%s: %0d refill reads on the bus (%0d expected), %0d exceptions (%0d expected)",
             test_name, refill_reads, info(InfoRefills), exceptions, info(InfoExceptions));
    check(refill_reads == longint'(info(InfoRefills)), $sformatf(
          "%0d refill reads on the bus, the case makes %0d", refill_reads, info(InfoRefills)));
    check(exceptions == longint'(info(InfoExceptions)), $sformatf(
          "%0d exceptions, the case raises %0d", exceptions, info(InfoExceptions)));
  endtask

  // both ports of one line: rows DC7, DC8, DC9 and DC11 of the set rows of the C case
  function automatic word_t row_line(int row, int way);
    return Cached + 32'h800 + 32'h20 * row + WayStride * way;
  endfunction

  task automatic two_ports_bus();
    int n;
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (stop_request) return;
    check(reads_of(row_line(2, 2)) == 1, $sformatf(
          "DC7: one read of N serves both ports, %0d seen", reads_of(row_line(2, 2))));
    check(read_index(row_line(3, 2)) >= 0 && read_index(row_line(3, 2)) < read_index(row_line(3, 3)
          ), "DC8: refill N is made before refill P");
    check(read_index(row_line(4, 2)) >= 0 && read_index(row_line(4, 2)) < read_index(
          Cached + 32'hF00 + 32'h20 * 4), "DC9: refill N is made before refill Q");
    n = read_index(row_line(6, 2));
    check(n >= 0 && n + 1 < reads.size() && reads[n+1].addr == row_line(6, 0),
          "DC11: refill N is followed by refill L");
  endtask

  // error responses: reads and writes of the error lines, and no device read after a failed refill
  task automatic errors_bus();
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (stop_request) return;
    check(reads_of(CachedErr) == 2, $sformatf(
          "DC23: two refills of the erroring line, %0d seen", reads_of(CachedErr)));
    check(reads_of(CachedErr + 32'h20) == 1, "DC24: one refill for both ports");
    check(reads_of(CachedErr + 32'h40) == 1 && read_index(Cached + 32'h1800) < read_index(
          CachedErr + 32'h40), "DC25: refill N before the erroring refill of port 1");
    check(reads_of(Device + 32'h200) == 0, "DC26: no device read after the refill failed");
    check(reads_of(DeviceErr + 32'h10) == 1, "DC26: the device read made after the refill");
    check(write_addrs.size() == 1 && write_addrs[0] == CachedErr + 32'h80,
          "DC22: one write, to the erroring line");
  endtask

  // the device words are read on every load, and a refill goes ahead of the device load of its line
  task automatic device_bus();
    int refill;
    int dev;
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    check(reads_of(Device + 32'h100) == 3 && reads_of(Device + 32'h140) == 3, $sformatf(
          "every device load is read on the bus (%0d and %0d reads of 3)",
          reads_of(
              Device + 32'h100
          ),
          reads_of(
              Device + 32'h140
          )
          ));
    refill = read_index(Cached + 32'h3000);
    dev = read_index(Device + 32'h144);
    check(refill >= 0 && dev > refill, "the refill of a line goes ahead of its device load");
    refill = read_index(Cached + 32'h3020);
    dev = read_index(Device + 32'h108);
    check(refill >= 0 && dev > refill,
          "the refill of port 1 goes ahead of the device load of port 0");
  endtask

  // an interrupt rises while each marked refill is on the bus
  task automatic irq_refill();
    int during;
    bit ended;
    tb_top.u_axi_mem.slow = 1'b1;
    during = 0;
    for (int r = 1; r <= 12 && !stop_request; r++) begin
      bit ok;
      int index;
      wait_mark(r, 20000, ok);
      if (!ok) return;
      wait_refill(4000, index);
      if (index < 0) return;
      repeat (r % 4) @(posedge clk_i);
      if (!reads[index].answered) during++;
      tb_top.u_irq.pulse(IrqSource, 2);
    end
    wait_mark(100, 20000, ended);
    $display("%s: %0d of 12 interrupts rose while their refill was outstanding, %0d taken",
             test_name, during, interrupts);
    check(interrupts == 12, $sformatf("%0d interrupts taken, 12 raised", interrupts));
    check(during >= 10, $sformatf("%0d interrupts rose during a refill, at least 10 wanted", during
          ));
  endtask

  // a halt requested while each refill is on the bus; the debugger reads DC_REFILL and two lines
  task automatic halt_refill();
    int during;
    tb_top.u_axi_mem.slow = 1'b1;
    during = 0;
    for (int r = 1; r <= 8 && !stop_request; r++) begin
      bit ok;
      int index;
      int first_read;
      word_t value;
      wait_mark(r, 20000, ok);
      if (!ok) return;
      wait_refill(4000, index);
      if (index < 0) return;
      repeat (r % 3) @(posedge clk_i);
      if (!reads[index].answered) during++;
      tb_top.u_apb.halt(ok);
      if (!ok) return;
      tb_top.expect_reason(HALT_REQ);
      check(reads[index].answered, "the refill is answered before the core halts");
      first_read = reads.size();
      tb_top.u_apb.read(DBG_DPC, value);
      tb_top.u_apb.reg_read(DREG_SYS, SR_DC_REFILL, value);
      tb_top.u_apb.mem_read(MarkedLines + 32'h20 * r + 32'h1C, value);
      tb_top.u_apb.mem_read(MarkedLines + 32'h20 * (r + 1) + 32'h4, value);
      check(refills_since(first_read) == 0, "debug reads while halted make no refill");
      resume();
    end
    $display("%s: %0d of 8 halts were requested while their refill was outstanding", test_name,
             during);
    check(during >= 6, $sformatf("%0d halts requested during a refill, at least 6 wanted", during));
  endtask

  // A core reset while the third refill is outstanding; then the program again from boot, halted
  // on reset to read DCCTL and DC_REFILL, with a DMA read presented through the reset.
  bit reset_in_refill = 1'b0;

  task automatic reset_refill();
    bit ok;
    bit err;
    int index;
    word_t value;
    tb_top.u_axi_mem.slow = 1'b1;
    wait_mark(3, 20000, ok);
    if (!ok) return;
    wait_refill(4000, index);
    if (index < 0) return;
    @(posedge clk_i);
    reset_in_refill = !reads[index].answered && tb_top.u_axi_mem.busy;
    tb_top.u_dma.probe_reset = 1'b1;
    tb_top.at_random_phase();
    tb_top.rst_n = 1'b0;
    lockstep_on  = 1'b0;
    repeat (4) @(posedge clk_i);
    tb_top.u_apb.status(value);
    check(value[8], $sformatf("DSTATUS %08h shows the core in reset", value));
    tb_top.u_apb.write(DBG_REGSEL, word_t'(DREG_SYS) | (word_t'(SR_DCCTL) << 8));
    tb_top.u_apb.read(DBG_REGDATA, value, 1'b1);
    tb_top.u_apb.set_halt_on_reset(1'b1);
    tb_top.load_program();
    tb_top.release_core();
    tb_top.u_apb.transfer(1'b0, DBG_REGDATA, '0, value, err);
    tb_top.wait_halted(400, ok);
    check(ok, "the core halts on reset");
    if (!ok) return;
    tb_top.expect_reason(HALT_RESET);
    tb_top.u_apb.reg_read(DREG_SYS, SR_DCCTL, value);
    check(value == 0, $sformatf("DCCTL reads %08h after a core reset", value));
    tb_top.u_apb.reg_read(DREG_SYS, SR_DC_REFILL, value);
    check(value == 0, $sformatf("DC_REFILL reads %08h after a core reset", value));
    tb_top.u_apb.set_halt_on_reset(1'b0);
    resume();
    wait_mark(100, 40000, ok);
    check(reset_in_refill, "the reset fell while a refill was outstanding");
    check(tb_top.u_dma.release_read_seen && tb_top.u_dma.release_read_ok,
          "the DMA read presented through the reset is answered in order");
  endtask

  // debug reads and writes of a present line and an absent one while halted at mark 1
  task automatic debug_access();
    bit ok;
    int first_read;
    word_t value;
    wait_mark(1, 20000, ok);
    if (!ok) return;
    tb_top.u_apb.halt(ok);
    if (!ok) return;
    first_read = reads.size();
    tb_top.u_apb.mem_read(DebugLines + 32'h04, value);
    tb_top.u_apb.mem_read(DebugLines + 32'h24, value);
    tb_top.u_apb.mem_read(DebugLines + 32'h44, value);
    tb_top.u_apb.mem_write(DebugLines + 32'h08, 32'hD0D0_0001);
    tb_top.u_apb.mem_write(DebugLines + 32'h64, 32'hD0D0_0002);
    tb_top.u_apb.mem_write(CachedErr + 32'h104, 32'hD0D0_0003, 1'b1);
    tb_top.u_apb.mem_read(DebugLines + 32'h08, value);
    check(value == 32'hD0D0_0001, $sformatf("debug read after a debug write gives %08h", value));
    check(reads.size() - first_read == 4 && refills_since(first_read) == 0, $sformatf(
          "four single reads for the debugger and no refill (%0d reads, %0d refills)",
          reads.size() - first_read,
          refills_since(
              first_read
          )
          ));
    resume();
    wait_mark(2, 20000, ok);
  endtask

  // debug writes to a line that the cache held while EN is clear
  task automatic en_toggle();
    for (int m = 1; m <= 2 && !stop_request; m++) begin
      bit ok;
      wait_mark(m, 40000, ok);
      if (!ok) return;
      tb_top.u_apb.halt(ok);
      if (!ok) return;
      tb_top.u_apb.mem_write(ToggleDebugLines + 32'h20 * m + 32'h0C, 32'hE0E0_0000 + m);
      resume();
    end
  endtask

  // The figure of each miss: its line's cycles less those of the same line hitting, less the
  // cycles from AR to R of its read.
  task automatic miss_latency();
    int worst[2];
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (stop_request) return;
    check(info(InfoTimed) == 32, $sformatf("%0d timings left, 32 expected", info(InfoTimed)));
    worst = '{-1000, -1000};
    for (int i = 0; i < 16; i++) begin
      word_t line;
      int index;
      int freeze;
      int bus;
      int excess;
      int both;
      line  = LatencyLines + 32'h20 * i;
      both  = i >= 8;
      index = read_index(line);
      check(reads_of(line) == 1, $sformatf("one read of %08h, %0d seen", line, reads_of(line)));
      if (index < 0 || !reads[index].answered) continue;
      freeze = int'(info(InfoTimes + 2 * i)) - int'(info(InfoTimes + 2 * i + 1));
      bus = int'(reads[index].r_at - reads[index].ar_at);
      excess = freeze - bus;
      if (excess > worst[both]) worst[both] = excess;
      $display("%s: miss of %08h on %s: %0d cycles beyond the hit, AR to R %0d, %0d beyond the bus",
               test_name, line, both ? "both ports" : "one port", freeze, bus, excess);
      check(excess <= MissExcessMax, $sformatf(
            "miss of %08h froze the pipeline %0d cycles beyond AR to R, goal at most %0d",
            line,
            excess,
            MissExcessMax
            ));
    end
    for (int both = 0; both < 2; both++) begin
      $display("%s: miss on %s: at most %0d cycles beyond AR to R, goal at most %0d %s", test_name,
               both ? "both ports of one line" : "one port", worst[both], MissExcessMax,
               worst[both] <= MissExcessMax ? "MET" : "MISSED");
    end
  endtask

  // The last part of the busy-freeze case: a plain miss of C and a stale miss of A, frozen for
  // L + 5 and L + 6 cycles with L from ARVALID to R of each refill, so that ARREADY's backpressure
  // is not counted as the core's. Line 3's lookup of A is held off while line 2 waits in E3 with a
  // stale lookup, and is made again after A's refill, so line 3 hits without a freeze. Either miss
  // may take up to the goal of 6 cycles beyond L.
  localparam word_t ReReadLineC = Cached + 32'h9400;
  localparam word_t ReReadLineA = ReReadLineC + WayStride;
  localparam int PlainMissFreeze = 5;
  localparam int StaleMissFreeze = 6;

  task automatic busy_freeze_figure();
    int c;
    int a;
    int bus_c;
    int bus_a;
    int least;
    int most;
    int seen;
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (stop_request) return;
    check(info(InfoTimed) == 1, $sformatf("%0d figures left, 1 expected", info(InfoTimed)));
    c = read_index(ReReadLineC);
    a = read_index(ReReadLineA);
    check(reads_of(ReReadLineC) == 1 && reads_of(ReReadLineA) == 1 && c >= 0 && a > c,
          "one refill of C and then one of A");
    if (c < 0 || a < 0 || !reads[c].answered || !reads[a].answered) return;
    bus_c = int'(reads[c].r_at - reads[c].valid_at);
    bus_a = int'(reads[a].r_at - reads[a].valid_at);
    least = bus_c + PlainMissFreeze + bus_a + StaleMissFreeze;
    most  = bus_c + MissExcessMax + bus_a + MissExcessMax;
    seen  = int'(info(InfoTimes));
    $display(
        "%s: stale miss behind a refill: STALL_FRZ rose by %0d, ARVALID to R %0d and %0d, %0d to %0d expected",
        test_name, seen, bus_c, bus_a, least, most);
    check(seen >= least && seen <= most, $sformatf(
          "STALL_FRZ rose by %0d over the plain miss and the stale miss, %0d to %0d expected",
          seen,
          least,
          most
          ));
  endtask

  // The stale-freeze case: ten kinds of miss or stale hit in each of six sections, each section
  // at a fixed latency from AR to R that is set at its mark. The freeze of a plain miss is the rise
  // of STALL_FRZ over it. The stale line behind a plain miss is given the rise less that of the
  // section's plain one-port miss without a grant. The commit cycles of both lines go to the log.
  localparam word_t FreezeInfo = 32'h0000_3000;
  localparam word_t FreezeLines = Cached + 32'h1000;
  localparam int FreezeKinds = 10;
  localparam int FreezeSections = 6;
  localparam int FreezeLatency[FreezeSections] = '{1, 2, 3, 4, 9, 25};

  // freeze of a stale hit with and without a younger grant
  localparam int StaleHitGrantFreezeMax = 2;
  localparam int StaleHitFreezeMax = 2;

  typedef enum int {
    FRZ_PLAIN,
    FRZ_PLAIN_GRANT,
    FRZ_BOTH,
    FRZ_BOTH_GRANT,
    FRZ_STALE_MISS,
    FRZ_STALE_MISS_GRANT,
    FRZ_STALE_BOTH,
    FRZ_STALE_BOTH_GRANT,
    FRZ_STALE_HIT,
    FRZ_STALE_HIT_GRANT
  } freeze_kind_e;

  function automatic string freeze_kind_name(int kind);
    string name;
    case (kind)
      FRZ_PLAIN, FRZ_PLAIN_GRANT: name = "plain miss, one port";
      FRZ_BOTH, FRZ_BOTH_GRANT: name = "plain miss, both ports";
      FRZ_STALE_MISS, FRZ_STALE_MISS_GRANT: name = "stale miss, one port";
      FRZ_STALE_BOTH, FRZ_STALE_BOTH_GRANT: name = "stale miss, both ports";
      default: name = "stale hit, one port";
    endcase
    return {name, kind % 2 ? ", younger grant" : ", no grant"};
  endfunction

  bit freeze_capture = 1'b0;
  longint commit_at[word_t];

  always @(rec_event) begin
    if (freeze_capture && last_rec.kind == REC_COMMIT) commit_at[last_rec.pc] = last_rec.cycle;
  end

  function automatic word_t freeze_info(int index);
    return dmem_expected_word(FreezeInfo + 4 * index);
  endfunction

  // AR to R of a refill read, -1 when it is missing or unanswered
  function automatic int read_latency(int index);
    if (index < 0 || !reads[index].answered) return -1;
    return int'(reads[index].r_at - reads[index].ar_at);
  endfunction

  // A response delay of d gives d + 1 cycles from AR to R on a bus that is always ready.
  task automatic stale_freeze_latency();
    for (int s = 0; s < FreezeSections && !stop_request; s++) begin
      bit ok;
      wait_mark(s + 1, 400000, ok);
      if (!ok) return;
      tb_top.u_axi_mem.latency_max = FreezeLatency[s] - 1;
      tb_top.u_axi_mem.latency_min = FreezeLatency[s] - 1;
    end
  endtask

  task automatic stale_freeze_figures();
    int worst[FreezeKinds];
    freeze_capture = 1'b1;
    stale_freeze_latency();
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (stop_request) return;
    check(freeze_info(0) == FreezeKinds * FreezeSections, $sformatf(
          "%0d freeze figures left, %0d expected", freeze_info(0), FreezeKinds * FreezeSections));
    foreach (worst[k]) worst[k] = -1000;
    for (int s = 0; s < FreezeSections; s++) begin
      int latency;
      int plain;
      string line;
      latency = FreezeLatency[s];
      plain = -1;
      line = "";
      for (int k = 0; k < FreezeKinds; k++) begin
        int f;
        word_t l;
        word_t n;
        int rise;
        word_t pc_a;
        word_t pc_b;
        bit stale;
        bit stale_miss;
        int bus_a;
        int bus_b;
        int freeze;
        int excess;
        string commits_at;
        string name;
        f = s * FreezeKinds + k;
        name = freeze_kind_name(k);
        l = FreezeLines + 32'h20 * f;
        n = l + 2 * WayStride;
        rise = int'(freeze_info(1 + 3 * f));
        pc_a = freeze_info(2 + 3 * f);
        pc_b = freeze_info(3 + 3 * f);
        stale = k >= FRZ_STALE_MISS;
        stale_miss = stale && k < FRZ_STALE_HIT;

        // A's refill of N, and the stale line's refill of L after the one that placed L
        bus_a = read_latency(read_index(n));
        bus_b = stale_miss ? read_latency(read_index(l, read_index(l) + 1)) : -1;
        check(bus_a == latency, $sformatf(
              "%s at AR to R %0d: the refill of %08h took %0d cycles from AR to R",
              name,
              latency,
              n,
              bus_a
              ));
        if (stale_miss) begin
          check(bus_b == latency, $sformatf(
                "%s at AR to R %0d: the second refill of %08h took %0d cycles from AR to R",
                name,
                latency,
                l,
                bus_b
                ));
        end
        check(stale == (pc_b != 0), $sformatf("%s: the PC of the stale line is %08h", name, pc_b));

        freeze = stale ? rise - plain : rise;
        if (k == FRZ_PLAIN) plain = rise;
        commits_at = "";
        if (commit_at.exists(pc_a))
          commits_at = $sformatf(", A at %08h commits in cycle %0d", pc_a, commit_at[pc_a]);
        if (stale && commit_at.exists(pc_b))
          commits_at = {
            commits_at, $sformatf(", the stale line at %08h in cycle %0d", pc_b, commit_at[pc_b])
          };
        if (stale && !stale_miss) begin
          int most;
          most   = k == FRZ_STALE_HIT_GRANT ? StaleHitGrantFreezeMax : StaleHitFreezeMax;
          excess = freeze;
          $display(
              "%s: AR to R %0d, %s: STALL_FRZ rose by %0d, %0d for the stale line%s, at most %0d",
              test_name, latency, name, rise, freeze, commits_at, most);
          check(freeze <= most, $sformatf(
                "%s at AR to R %0d froze the pipeline %0d cycles, at most %0d%s",
                name,
                latency,
                freeze,
                most,
                commits_at
                ));
        end else begin
          excess = freeze - latency;
          $display(
              "%s: AR to R %0d, %s: STALL_FRZ rose by %0d, %0d for the %s line (L + %0d)%s, goal L + %0d %s",
              test_name, latency, name, rise, freeze, stale ? "stale" : "missing", excess,
              commits_at, MissExcessMax, excess <= MissExcessMax ? "MET" : "MISSED");
          check(excess <= MissExcessMax, $sformatf(
                "%s at AR to R %0d froze the pipeline %0d cycles, L + %0d, goal at most L + %0d%s",
                name,
                latency,
                freeze,
                excess,
                MissExcessMax,
                commits_at
                ));
        end
        if (excess > worst[k]) worst[k] = excess;
        line = {line, $sformatf(" %0d", freeze)};
      end
      $display("%s: AR to R %0d, freeze of each kind in order:%s", test_name, latency, line);
    end
    for (int k = 0; k < FreezeKinds; k++) begin
      string name;
      name = freeze_kind_name(k);
      if (k >= FRZ_STALE_HIT) begin
        $display("%s: %s: at most %0d cycles, at most %0d wanted", test_name, name, worst[k],
                 k == FRZ_STALE_HIT_GRANT ? StaleHitGrantFreezeMax : StaleHitFreezeMax);
      end else begin
        $display("%s: %s: at most L + %0d, goal L + %0d %s", test_name, name, worst[k],
                 MissExcessMax, worst[k] <= MissExcessMax ? "MET" : "MISSED");
      end
    end
  endtask

  // The own-refill case: DC47 and its neighbours in 23 kinds at each of three fixed latencies from
  // AR to R, each figure between marks, so that the refill reads of its measured lines and of the
  // loads after them are compared with the copy of the cache in the C case, in order. A freeze is
  // the rise of STALL_FRZ over the measured lines. A line with one refill may freeze at most the
  // goal of 6 cycles beyond L, and a line with two at most that for each. DC47 and DC7 must also
  // freeze as long as the plain miss at the same latency, and a younger hit behind B (held off or
  // granted) must add no frozen cycle to B's.
  localparam word_t OwnInfo = 32'h0000_4000;
  localparam word_t OwnMark = 32'h0000_0100;
  localparam int OwnKinds = 23;
  localparam int OwnSections = 3;
  localparam int OwnLatency[OwnSections] = '{1, 3, 9};

  typedef enum int {
    OWN_PLAIN,
    OWN_PLAIN_GRANT,
    OWN_OTHER_WAY,
    OWN_OTHER_WAY_GRANT,
    OWN_OTHER_MISS,
    OWN_OTHER_MISS_GRANT,
    OWN_VICTIM,
    OWN_VICTIM_GRANT,
    OWN_SAME_LINE,
    OWN_SAME_LINE_GRANT,
    OWN_STORE_HIT,
    OWN_STORE_HIT_GRANT,
    OWN_STORE_MISS,
    OWN_STORE_MISS_GRANT,
    OWN_HIT_VICTIM,
    OWN_HIT_VICTIM_GRANT,
    OWN_HOLD,
    OWN_HOLD_NEXT_Q,
    OWN_HOLD_SECOND_Q,
    OWN_HOLD_SECOND_R,
    OWN_HOLD_BOTH,
    OWN_HOLD_MISS,
    OWN_HOLD_MISS_SECOND_R
  } own_kind_e;

  function automatic string own_kind_name(int kind);
    string name;
    case (kind)
      OWN_PLAIN, OWN_PLAIN_GRANT: name = "plain miss of N";
      OWN_OTHER_WAY, OWN_OTHER_WAY_GRANT: name = "DC47, N and a hit of M";
      OWN_OTHER_MISS, OWN_OTHER_MISS_GRANT: name = "DC8, N and a miss of P";
      OWN_VICTIM, OWN_VICTIM_GRANT: name = "DC11, N and a hit of L in the victim way";
      OWN_SAME_LINE, OWN_SAME_LINE_GRANT: name = "DC7, N on both ports";
      OWN_STORE_HIT, OWN_STORE_HIT_GRANT: name = "store and load of a word of M";
      OWN_STORE_MISS, OWN_STORE_MISS_GRANT: name = "DC20, store and load of a word of N";
      OWN_HIT_VICTIM, OWN_HIT_VICTIM_GRANT: name = "DC10, a hit of L and N";
      OWN_HOLD: name = "B: R and stale N";
      OWN_HOLD_NEXT_Q: name = "B: R and stale N, next line hits Q";
      OWN_HOLD_SECOND_Q: name = "B: R and stale N, second line hits Q";
      OWN_HOLD_SECOND_R: name = "B: R and stale N, second line loads R";
      OWN_HOLD_BOTH: name = "B: R and stale N, next hits Q, second loads R";
      OWN_HOLD_MISS: name = "B: R and stale L";
      default: name = "B: R and stale L, second line loads R";
    endcase
    if (kind < OWN_HOLD) name = {name, kind % 2 ? ", younger grant" : ", no grant"};
    return name;
  endfunction

  function automatic bit own_younger(int kind);
    return kind inside {OWN_HOLD_NEXT_Q, OWN_HOLD_SECOND_Q, OWN_HOLD_SECOND_R, OWN_HOLD_BOTH,
                        OWN_HOLD_MISS_SECOND_R};
  endfunction

  bit own_capture = 1'b0;
  int own_mark_reads[word_t];

  always @(mark_event) begin
    if (own_capture) own_mark_reads[mark] = reads.size();
  end

  task automatic own_latency();
    for (int s = 0; s < OwnSections && !stop_request; s++) begin
      bit ok;
      wait_mark(s + 1, 400000, ok);
      if (!ok) return;
      tb_top.u_axi_mem.latency_max = OwnLatency[s] - 1;
      tb_top.u_axi_mem.latency_min = OwnLatency[s] - 1;
    end
  endtask

  // the refill reads between two marks against the copy of the cache, each at the section's latency
  task automatic own_bus(int f, int phase, int latency, string name);
    word_t from_mark;
    word_t to_mark;
    word_t seen[$];
    string want_text;
    string seen_text;
    int want;
    from_mark = OwnMark + 3 * f + phase;
    to_mark   = from_mark + 1;
    check(own_mark_reads.exists(from_mark) && own_mark_reads.exists(to_mark), $sformatf(
          "%s at AR to R %0d: marks %0h and %0h seen", name, latency, from_mark, to_mark));
    if (!own_mark_reads.exists(from_mark) || !own_mark_reads.exists(to_mark)) return;
    for (int i = own_mark_reads[from_mark]; i < own_mark_reads[to_mark]; i++) begin
      if (reads[i].size != 5 || reads[i].addr[4:0] != 5'd0 || reads[i].addr >= DEVICE_BASE)
        continue;
      seen.push_back(reads[i].addr);
      check(read_latency(i) == latency, $sformatf(
            "%s at AR to R %0d: the refill of %08h took %0d cycles from AR to R",
            name,
            latency,
            reads[i].addr,
            read_latency(
                i
            )
            ));
    end
    want = smg_dc_own_refills(f, phase);
    want_text = "";
    seen_text = "";
    for (int k = 0; k < want; k++)
      want_text = {want_text, $sformatf(" %08h", smg_dc_own_refill_line(f, phase, k))};
    foreach (seen[k]) seen_text = {seen_text, $sformatf(" %08h", seen[k])};
    check(seen.size() == want, $sformatf(
          "%s at AR to R %0d, %s: refills%s on the bus, the cache's rules give%s",
          name,
          latency,
          phase == 0 ? "measured lines" : "loads after them",
          seen_text,
          want_text
          ));
    if (seen.size() != want) return;
    foreach (seen[k]) begin
      check(seen[k] == smg_dc_own_refill_line(f, phase, k), $sformatf(
            "%s at AR to R %0d, %s: refills%s on the bus, the cache's rules give%s",
            name,
            latency,
            phase == 0 ? "measured lines" : "loads after them",
            seen_text,
            want_text
            ));
    end
  endtask

  task automatic own_refill_figures();
    int worst[OwnKinds];
    freeze_capture = 1'b1;
    own_capture = 1'b1;
    own_latency();
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (stop_request) return;
    check(smg_dc_own_count() == OwnKinds * OwnSections, $sformatf(
          "%0d figures built, %0d expected", smg_dc_own_count(), OwnKinds * OwnSections));
    foreach (worst[k]) worst[k] = -1000;
    for (int s = 0; s < OwnSections; s++) begin
      int latency;
      int plain[2];
      int store_hit[2];
      int hold;
      int hold_miss;
      string line;
      latency = OwnLatency[s];
      plain = '{-1, -1};
      store_hit = '{-1, -1};
      hold = -1;
      hold_miss = -1;
      line = "";
      for (int k = 0; k < OwnKinds; k++) begin
        int f;
        int rise;
        int waited;
        int refills;
        int freeze;
        int most;
        int same_as;
        word_t pc_a;
        word_t pc_b;
        string name;
        string what;
        string at;
        f = s * OwnKinds + k;
        name = own_kind_name(k);
        rise = int'(dmem_expected_word(OwnInfo + 8 * f));
        waited = int'(dmem_expected_word(OwnInfo + 8 * f + 4));
        pc_a = smg_dc_own_pc(f, 0);
        pc_b = smg_dc_own_pc(f, 1);
        refills = smg_dc_own_refills(f, 0);
        own_bus(f, 0, latency, name);
        own_bus(f, 1, latency, name);

        // commit cycles, and the cycles from the commit of the one-word line ahead of A
        at = $sformatf(", A at %08h", pc_a);
        if (commit_at.exists(pc_a) && commit_at.exists(pc_a - 4))
          at = {
            at,
            $sformatf(
                " commits in cycle %0d, %0d after the line ahead",
                commit_at[pc_a],
                commit_at[pc_a] - commit_at[pc_a-4]
            )
          };
        if (pc_b != 0 && commit_at.exists(pc_b) && commit_at.exists(pc_a))
          at = {
            at,
            $sformatf(
                ", B in cycle %0d, %0d after A", commit_at[pc_b], commit_at[pc_b] - commit_at[pc_a]
            )
          };

        // the freeze that the goal bounds, and a figure it must equal (-1 for none)
        same_as = -1;
        freeze = rise;
        what = "the line";
        case (k)
          OWN_PLAIN, OWN_PLAIN_GRANT: plain[k%2] = rise;
          OWN_OTHER_WAY, OWN_OTHER_WAY_GRANT, OWN_SAME_LINE, OWN_SAME_LINE_GRANT:
          same_as = plain[k%2];
          OWN_STORE_HIT, OWN_STORE_HIT_GRANT: store_hit[k%2] = rise;
          OWN_STORE_MISS, OWN_STORE_MISS_GRANT: begin
            freeze = rise - store_hit[k%2];
            what   = "the refill, over the store to a present line";
          end
          OWN_HOLD, OWN_HOLD_MISS: begin
            freeze = rise - plain[0];
            what   = "B, over the plain miss";
            if (k == OWN_HOLD) hold = rise;
            else hold_miss = rise;
          end
          OWN_HOLD_MISS_SECOND_R: same_as = hold_miss;
          OWN_HOLD_NEXT_Q, OWN_HOLD_SECOND_Q, OWN_HOLD_SECOND_R, OWN_HOLD_BOTH: same_as = hold;
          default: ;
        endcase

        if (k inside {OWN_STORE_HIT, OWN_STORE_HIT_GRANT}) begin
          $display(
              "%s: AR to R %0d, %s: STALL_FRZ rose by %0d, STALL_WAIT by %0d, no refill, no goal%s",
              test_name, latency, name, rise, waited, at);
        end else if (own_younger(k)) begin
          $display(
              "%s: AR to R %0d, %s: STALL_FRZ rose by %0d, STALL_WAIT by %0d, younger lines %0d over B alone%s",
              test_name, latency, name, rise, waited, rise - same_as, at);
          check(rise == same_as, $sformatf(
                "%s at AR to R %0d: STALL_FRZ rose by %0d, %0d without the younger loads, whose hits must not freeze%s",
                name,
                latency,
                rise,
                same_as,
                at
                ));
          if (rise - same_as > worst[k]) worst[k] = rise - same_as;
        end else begin
          int refill_count;
          refill_count = k inside {OWN_HOLD, OWN_HOLD_MISS} ? refills - 1 : refills;
          most = refill_count * (latency + MissExcessMax);
          $display(
              "%s: AR to R %0d, %s: STALL_FRZ rose by %0d, STALL_WAIT by %0d, %0d for %s with %0d refills, %0d beyond their latency, goal at most %0d %s%s",
              test_name, latency, name, rise, waited, freeze, what, refill_count,
              freeze - refill_count * latency, refill_count * MissExcessMax,
              freeze <= most ? "MET" : "MISSED", at);
          check(refill_count > 0 && freeze <= most, $sformatf(
                "%s at AR to R %0d: %s froze the pipeline %0d cycles, goal at most %0d (%0d refills, L + %0d each)%s",
                name,
                latency,
                what,
                freeze,
                most,
                refill_count,
                MissExcessMax,
                at
                ));
          if (same_as >= 0) begin
            check(rise == same_as, $sformatf(
                  "%s at AR to R %0d: STALL_FRZ rose by %0d, the plain miss by %0d, and it must freeze as a plain miss%s",
                  name,
                  latency,
                  rise,
                  same_as,
                  at
                  ));
          end
          if (refill_count > 0 && freeze - refill_count * latency > worst[k])
            worst[k] = freeze - refill_count * latency;
        end
        line = {line, $sformatf(" %0d", rise)};
      end
      $display("%s: AR to R %0d, STALL_FRZ rise of each kind in order:%s", test_name, latency,
               line);
    end
    for (int k = 0; k < OwnKinds; k++) begin
      string name;
      name = own_kind_name(k);
      if (k inside {OWN_STORE_HIT, OWN_STORE_HIT_GRANT}) continue;
      if (own_younger(k))
        $display(
            "%s: %s: younger lines added at most %0d frozen cycles, none wanted %s",
            test_name,
            name,
            worst[k],
            worst[k] == 0 ? "MET" : "MISSED"
        );
      else
        $display(
            "%s: %s: at most %0d cycles beyond the latency of its refills, goal %0d a refill",
            test_name,
            name,
            worst[k],
            MissExcessMax
        );
    end
  endtask

  // The stale-pair cases: seven kinds at each of five fixed latencies from AR to R, in one set or
  // in two, with their figures in the own-refill case's table and words. The plain kind is A alone,
  // and B's freeze is the rise of STALL_FRZ less the plain kind's at the same latency. B with one
  // access must freeze for at least 1 cycle, which a fresh hit would not, and for at most the 2
  // cycles of a stale hit. B with two accesses may freeze at most 6 cycles beyond L. The refills of
  // the measured lines must be A's and then B's own miss, as the case intends.
  localparam word_t PairLines = Cached + 32'h1000;
  localparam int PairKinds = 7;
  localparam int PairSections = 5;
  localparam int PairLatency[PairSections] = '{2, 3, 4, 9, 25};

  typedef enum int {
    PAIR_PLAIN,
    PAIR_PORT0_HIT,
    PAIR_PORT1_HIT,
    PAIR_HIT_MISS,
    PAIR_HIT_MISS_GRANT,
    PAIR_MISS_HIT,
    PAIR_MISS_HIT_GRANT
  } pair_kind_e;

  function automatic string pair_kind_name(int kind, bit two_sets);
    string name;
    case (kind)
      PAIR_PLAIN: name = two_sets ? "A: N of both sets" : "A: N";
      PAIR_PORT0_HIT: name = two_sets ? "B: M of set 0 on port 0" : "B: N on port 0";
      PAIR_PORT1_HIT: name = two_sets ? "B: M of set 1 on port 1" : "B: N on port 1";
      PAIR_HIT_MISS, PAIR_HIT_MISS_GRANT:
      name = two_sets ? "B: M of set 0 on port 0, P of set 1 on port 1" : "B: N on port 0, L on port 1";
      default:
      name = two_sets ? "B: P of set 0 on port 0, M of set 1 on port 1" : "B: L on port 0, N on port 1";
    endcase
    if (kind >= PAIR_HIT_MISS) name = {name, kind % 2 ? ", no grant" : ", younger grant"};
    return name;
  endfunction

  // line L, M, N or P (0 to 3) of the first or second set of a figure
  function automatic word_t pair_line(int f, bit two_sets, int set, int index);
    return PairLines + (two_sets ? 32'h40 : 32'h20) * f + (two_sets ? 32'h20 * set : 0) +
        WayStride * index;
  endfunction

  task automatic pair_latency();
    for (int s = 0; s < PairSections && !stop_request; s++) begin
      bit ok;
      wait_mark(s + 1, 400000, ok);
      if (!ok) return;
      tb_top.u_axi_mem.latency_max = PairLatency[s] - 1;
      tb_top.u_axi_mem.latency_min = PairLatency[s] - 1;
    end
  endtask

  task automatic pair_figures(bit two_sets);
    int worst[PairKinds];
    int miss_index;
    freeze_capture = 1'b1;
    own_capture = 1'b1;
    pair_latency();
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (stop_request) return;
    check(smg_dc_own_count() == PairKinds * PairSections, $sformatf(
          "%0d figures built, %0d expected", smg_dc_own_count(), PairKinds * PairSections));
    foreach (worst[k]) worst[k] = -1000;
    miss_index = two_sets ? 3 : 0;
    for (int s = 0; s < PairSections; s++) begin
      int latency;
      int plain;
      string line;
      latency = PairLatency[s];
      plain = -1;
      line = "";
      for (int k = 0; k < PairKinds; k++) begin
        int f;
        int rise;
        int waited;
        int freeze;
        int excess;
        word_t pc_a;
        word_t pc_b;
        word_t want[$];
        string want_text;
        string copy_text;
        bit same;
        string name;
        string at;
        f = s * PairKinds + k;
        name = pair_kind_name(k, two_sets);
        rise = int'(dmem_expected_word(OwnInfo + 8 * f));
        waited = int'(dmem_expected_word(OwnInfo + 8 * f + 4));
        pc_a = smg_dc_own_pc(f, 0);
        pc_b = smg_dc_own_pc(f, 1);
        own_bus(f, 0, latency, name);
        own_bus(f, 1, latency, name);
        check((pc_b != 0) == (k != PAIR_PLAIN), $sformatf("%s: the PC of B is %08h", name, pc_b));

        // A's refills and then B's own miss, against the case's copy of the cache
        want.delete();
        want.push_back(pair_line(f, two_sets, 0, 2));
        if (two_sets) want.push_back(pair_line(f, two_sets, 1, 2));
        if (k inside {PAIR_HIT_MISS, PAIR_HIT_MISS_GRANT})
          want.push_back(pair_line(f, two_sets, 1, miss_index));
        if (k inside {PAIR_MISS_HIT, PAIR_MISS_HIT_GRANT})
          want.push_back(pair_line(f, two_sets, 0, miss_index));
        want_text = "";
        copy_text = "";
        foreach (want[i]) want_text = {want_text, $sformatf(" %08h", want[i])};
        for (int i = 0; i < smg_dc_own_refills(f, 0); i++) begin
          copy_text = {copy_text, $sformatf(" %08h", smg_dc_own_refill_line(f, 0, i))};
        end
        same = smg_dc_own_refills(f, 0) == want.size();
        foreach (want[i]) if (same && smg_dc_own_refill_line(f, 0, i) != want[i]) same = 1'b0;
        check(same, $sformatf(
              "%s at AR to R %0d: the copy of the cache refills%s, the case intends%s",
              name,
              latency,
              copy_text,
              want_text
              ));

        at = "";
        if (commit_at.exists(pc_a))
          at = $sformatf(", A at %08h commits in cycle %0d", pc_a, commit_at[pc_a]);
        if (pc_b != 0 && commit_at.exists(pc_b) && commit_at.exists(pc_a))
          at = {at, $sformatf(", B %0d cycles after A", commit_at[pc_b] - commit_at[pc_a])};

        if (k == PAIR_PLAIN) begin
          int refills;
          plain   = rise;
          freeze  = rise;
          refills = two_sets ? 2 : 1;
          excess  = rise - refills * latency;
          $display(
              "%s: AR to R %0d, %s: STALL_FRZ rose by %0d, STALL_WAIT by %0d, %0d refills, %0d beyond their latency, goal at most %0d %s%s",
              test_name, latency, name, rise, waited, refills, excess, refills * MissExcessMax,
              excess <= refills * MissExcessMax ? "MET" : "MISSED", at);
          check(excess <= refills * MissExcessMax, $sformatf(
                "%s at AR to R %0d froze the pipeline %0d cycles, %0d beyond the latency of %0d refills, goal at most %0d%s",
                name,
                latency,
                rise,
                excess,
                refills,
                refills * MissExcessMax,
                at
                ));
        end else if (k inside {PAIR_PORT0_HIT, PAIR_PORT1_HIT}) begin
          freeze = rise - plain;
          excess = freeze;
          $display(
              "%s: AR to R %0d, %s: STALL_FRZ rose by %0d, STALL_WAIT by %0d, %0d for B's stale hit, at least 1 and at most %0d%s",
              test_name, latency, name, rise, waited, freeze, StaleHitFreezeMax, at);
          check(freeze >= 1 && freeze <= StaleHitFreezeMax, $sformatf(
                "%s at AR to R %0d: B froze the pipeline %0d cycles, a stale hit 1 to %0d%s",
                name,
                latency,
                freeze,
                StaleHitFreezeMax,
                at
                ));
        end else begin
          freeze = rise - plain;
          excess = freeze - latency;
          $display(
              "%s: AR to R %0d, %s: STALL_FRZ rose by %0d, STALL_WAIT by %0d, %0d for B (L + %0d), goal L + %0d %s%s",
              test_name, latency, name, rise, waited, freeze, excess, MissExcessMax,
              excess <= MissExcessMax ? "MET" : "MISSED", at);
          check(excess <= MissExcessMax, $sformatf(
                "%s at AR to R %0d: B froze the pipeline %0d cycles, L + %0d, goal at most L + %0d%s",
                name,
                latency,
                freeze,
                excess,
                MissExcessMax,
                at
                ));
        end
        if (excess > worst[k]) worst[k] = excess;
        line = {line, $sformatf(" %0d", freeze)};
      end
      $display("%s: AR to R %0d, freeze of each kind in order:%s", test_name, latency, line);
    end
    for (int k = 0; k < PairKinds; k++) begin
      string name;
      name = pair_kind_name(k, two_sets);
      if (k == PAIR_PLAIN)
        $display(
            "%s: %s: at most %0d cycles beyond the latency of its refills, goal %0d a refill",
            test_name,
            name,
            worst[k],
            MissExcessMax
        );
      else if (k inside {PAIR_PORT0_HIT, PAIR_PORT1_HIT})
        $display(
            "%s: %s: at most %0d cycles, 1 to %0d wanted",
            test_name,
            name,
            worst[k],
            StaleHitFreezeMax
        );
      else
        $display(
            "%s: %s: at most L + %0d, goal L + %0d %s",
            test_name,
            name,
            worst[k],
            MissExcessMax,
            worst[k] <= MissExcessMax ? "MET" : "MISSED"
        );
    end
  endtask

  // The set-hits case: nine kinds in one set and nine in two at each latency of the stale-pair
  // cases, with the figures in the own-refill case's table and words. B's freeze is the rise of
  // STALL_FRZ less that of A alone in the same sets at the same latency, and must be exactly that
  // of the second reads, with and without the younger hit. The refills of the measured lines must
  // be A's alone, because every access of B hits.
  localparam int HitsKinds = 9;
  localparam int HitsLayouts = 2;
  localparam int OneSetRereadFreeze = 2;
  localparam int TwoSetRereadFreeze = 3;

  typedef enum int {
    HITS_PLAIN,
    HITS_PORT0,
    HITS_PORT1,
    HITS_BOTH,
    HITS_BOTH_NEXT,
    HITS_BOTH_SECOND,
    HITS_SWAPPED,
    HITS_SWAPPED_NEXT,
    HITS_SWAPPED_SECOND
  } hits_kind_e;

  function automatic string hits_kind_name(int kind, bit two_sets);
    string name;
    case (kind)
      HITS_PLAIN: name = two_sets ? "A: N of both sets" : "A: N";
      HITS_PORT0: name = two_sets ? "B: M of set 0 on port 0" : "B: N on port 0";
      HITS_PORT1: name = two_sets ? "B: N of set 1 on port 1" : "B: M on port 1";
      HITS_BOTH, HITS_BOTH_NEXT, HITS_BOTH_SECOND:
      name = two_sets ? "B: M of set 0 on port 0, N of set 1 on port 1" : "B: N on port 0, M on port 1";
      default:
      name = two_sets ? "B: N of set 1 on port 0, M of set 0 on port 1" : "B: M on port 0, N on port 1";
    endcase
    if (kind inside {HITS_BOTH, HITS_SWAPPED}) name = {name, ", no younger hit"};
    if (kind inside {HITS_BOTH_NEXT, HITS_SWAPPED_NEXT}) name = {name, ", next line hits Q"};
    if (kind inside {HITS_BOTH_SECOND, HITS_SWAPPED_SECOND}) name = {name, ", second line hits Q"};
    return name;
  endfunction

  // N of the first or second set of a figure
  function automatic word_t hits_line_n(int section, bit two_sets, int kind, int set);
    return PairLines + section * HitsKinds * 32'h60 + (two_sets ? HitsKinds * 32'h20 : 0) +
        (two_sets ? 32'h40 : 32'h20) * kind + 32'h20 * set + 2 * WayStride;
  endfunction

  task automatic set_hits_figures();
    int lowest [HitsLayouts][HitsKinds];
    int highest[HitsLayouts][HitsKinds];
    freeze_capture = 1'b1;
    own_capture = 1'b1;
    pair_latency();
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (stop_request) return;
    check(smg_dc_own_count() == HitsLayouts * HitsKinds * PairSections, $sformatf(
          "%0d figures built, %0d expected",
          smg_dc_own_count(),
          HitsLayouts * HitsKinds * PairSections
          ));
    foreach (lowest[i, k]) begin
      lowest[i][k]  = 1000;
      highest[i][k] = -1000;
    end
    for (int s = 0; s < PairSections; s++) begin
      for (int two_sets = 0; two_sets < HitsLayouts; two_sets++) begin
        int latency;
        int plain;
        int want_freeze;
        string line;
        latency = PairLatency[s];
        plain = -1;
        want_freeze = two_sets ? TwoSetRereadFreeze : OneSetRereadFreeze;
        line = "";
        for (int k = 0; k < HitsKinds; k++) begin
          int f;
          int rise;
          int waited;
          int freeze;
          word_t pc_a;
          word_t pc_b;
          word_t want[$];
          string want_text;
          string copy_text;
          bit same;
          string name;
          string at;
          f = (s * HitsLayouts + two_sets) * HitsKinds + k;
          name = hits_kind_name(k, bit'(two_sets));
          rise = int'(dmem_expected_word(OwnInfo + 8 * f));
          waited = int'(dmem_expected_word(OwnInfo + 8 * f + 4));
          pc_a = smg_dc_own_pc(f, 0);
          pc_b = smg_dc_own_pc(f, 1);
          own_bus(f, 0, latency, name);
          own_bus(f, 1, latency, name);
          check((pc_b != 0) == (k != HITS_PLAIN), $sformatf("%s: the PC of B is %08h", name, pc_b));

          // A's refills alone, against the case's copy of the cache
          want.delete();
          want.push_back(hits_line_n(s, bit'(two_sets), k, 0));
          if (two_sets) want.push_back(hits_line_n(s, bit'(two_sets), k, 1));
          want_text = "";
          copy_text = "";
          foreach (want[i]) want_text = {want_text, $sformatf(" %08h", want[i])};
          for (int i = 0; i < smg_dc_own_refills(f, 0); i++) begin
            copy_text = {copy_text, $sformatf(" %08h", smg_dc_own_refill_line(f, 0, i))};
          end
          same = smg_dc_own_refills(f, 0) == want.size();
          foreach (want[i]) if (same && smg_dc_own_refill_line(f, 0, i) != want[i]) same = 1'b0;
          check(same, $sformatf(
                "%s at AR to R %0d: the copy of the cache refills%s, the case intends%s",
                name,
                latency,
                copy_text,
                want_text
                ));

          at = "";
          if (commit_at.exists(pc_a))
            at = $sformatf(", A at %08h commits in cycle %0d", pc_a, commit_at[pc_a]);
          if (pc_b != 0 && commit_at.exists(pc_b) && commit_at.exists(pc_a))
            at = {at, $sformatf(", B %0d cycles after A", commit_at[pc_b] - commit_at[pc_a])};

          if (k == HITS_PLAIN) begin
            int refills;
            int excess;
            plain   = rise;
            freeze  = rise;
            refills = two_sets ? 2 : 1;
            excess  = rise - refills * latency;
            $display(
                "%s: AR to R %0d, %s: STALL_FRZ rose by %0d, STALL_WAIT by %0d, %0d refills, %0d beyond their latency, goal at most %0d %s%s",
                test_name, latency, name, rise, waited, refills, excess, refills * MissExcessMax,
                excess <= refills * MissExcessMax ? "MET" : "MISSED", at);
            check(excess <= refills * MissExcessMax, $sformatf(
                  "%s at AR to R %0d froze the pipeline %0d cycles, %0d beyond the latency of %0d refills, goal at most %0d%s",
                  name,
                  latency,
                  rise,
                  excess,
                  refills,
                  refills * MissExcessMax,
                  at
                  ));
          end else begin
            int wanted;
            wanted = k inside {HITS_PORT0, HITS_PORT1} ? OneSetRereadFreeze : want_freeze;
            freeze = rise - plain;
            $display(
                "%s: AR to R %0d, %s: STALL_FRZ rose by %0d, STALL_WAIT by %0d, %0d for B, %0d wanted %s%s",
                test_name, latency, name, rise, waited, freeze, wanted,
                freeze == wanted ? "MET" : "MISSED", at);
            check(freeze == wanted, $sformatf(
                  "%s at AR to R %0d: B froze the pipeline %0d cycles, its second reads %0d%s",
                  name,
                  latency,
                  freeze,
                  wanted,
                  at
                  ));
            if (freeze < lowest[two_sets][k]) lowest[two_sets][k] = freeze;
            if (freeze > highest[two_sets][k]) highest[two_sets][k] = freeze;
          end
          line = {line, $sformatf(" %0d", freeze)};
        end
        $display("%s: AR to R %0d, %s, freeze of each kind in order:%s", test_name, latency,
                 two_sets ? "two sets" : "one set", line);
      end
    end
    for (int two_sets = 0; two_sets < HitsLayouts; two_sets++) begin
      for (int k = HITS_PORT0; k < HitsKinds; k++) begin
        int wanted;
        wanted = k inside {HITS_PORT0, HITS_PORT1} || !two_sets ? OneSetRereadFreeze :
            TwoSetRereadFreeze;
        $display(
            "%s: %s: B froze %0d to %0d cycles at the five latencies, %0d wanted %s", test_name,
            hits_kind_name(k, bit'(two_sets)), lowest[two_sets][k], highest[two_sets][k], wanted,
            lowest[two_sets][k] == wanted && highest[two_sets][k] == wanted ? "MET" : "MISSED");
      end
    end
  endtask

  // The freeze sweep: each miss's rise of STALL_FRZ less that of the same lines without its access,
  // against the goal of at most 6 cycles beyond the AR-to-R latency of its refill, and the same for
  // the hit of the run with the cache line present, which must not freeze. Every refill of the run
  // takes the latency set by +dc_latency.
  localparam word_t SweepTable = 32'h0000_8000;
  int sweep_latency = 3;

  task automatic freeze_sweep();
    int n;
    int misses;
    int busy;
    int worst;
    int counts[int];
    int excess_of;
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (stop_request) return;
    n = smg_dc_sweep_count();
    check(n > 0, "the sweep holds measurements");
    misses = 0;
    busy   = 0;
    worst  = -1000;
    for (int i = 0; i < n; i++) begin
      int ref_index;
      int hit_index;
      int alone;
      string figures;
      word_t line;
      word_t prior;
      int older;
      int index;
      int bus;
      int rise;
      int present;
      string where;
      ref_index = smg_dc_sweep_reference(i);
      if (ref_index < 0) continue;
      hit_index = smg_dc_sweep_present(i);
      line = smg_dc_sweep_line(i);
      prior = smg_dc_sweep_prior(i);
      index = read_index(line);
      check(reads_of(line) == 1, $sformatf(
            "one refill of %08h, the line absent in the first run only, %0d seen",
            line,
            reads_of(
                line
            )
            ));
      if (index < 0 || !reads[index].answered) continue;
      bus = int'(reads[index].r_at - reads[index].ar_at);
      check(bus == sweep_latency, $sformatf(
            "the refill of %08h took %0d cycles from AR to R, the run sets %0d",
            line,
            bus,
            sweep_latency
            ));
      rise = int'(dmem_expected_word(SweepTable + 4 * i));
      alone = int'(dmem_expected_word(SweepTable + 4 * ref_index));
      present = hit_index < 0 ? alone : int'(dmem_expected_word(SweepTable + 4 * hit_index));
      excess_of = rise - alone - bus;
      where = smg_dc_sweep_what(i);
      older = prior == 0 ? -1 : read_index(prior);
      if (older >= 0) begin
        where = $sformatf(
            "%s (older refill %0d cycles AR to R)",
            where,
            int'(reads[older].r_at - reads[older].ar_at)
        );
      end
      if (hit_index < 0)
        figures = $sformatf(
            "STALL_FRZ rose by %0d, by %0d with the line present: miss L + %0d",
            rise,
            alone,
            excess_of
        );
      else
        figures = $sformatf(
            "STALL_FRZ rose by %0d, by %0d with the line present, by %0d without the access: miss L + %0d, hit %0d",
            rise,
            present,
            alone,
            excess_of,
            present - alone
        );
      if (fetch_beside(index)) begin
        $display("%s: L %0d, miss of %08h %s: %s, with an instruction refill on the bus, no goal",
                 test_name, bus, line, where, figures);
        busy++;
        continue;
      end
      misses++;
      if (excess_of > worst) worst = excess_of;
      if (!counts.exists(excess_of)) counts[excess_of] = 0;
      counts[excess_of]++;
      $display("%s: L %0d, miss of %08h %s: %s", test_name, bus, line, where, figures);
      if (smg_dc_sweep_quiet(i) != 0) begin
        check(alone == 0, $sformatf(
              "%08h %s: STALL_FRZ rose by %0d over the lines around the access, none of which freezes",
              line,
              where,
              alone
              ));
      end
      check(present == alone, $sformatf(
            "%08h %s: the hit of the present line froze the pipeline for %0d cycles, though no refill made its lookup stale",
            line,
            where,
            present - alone
            ));
      check(excess_of <= MissExcessMax, $sformatf(
            "miss of %08h %s froze the pipeline for L + %0d with L %0d, goal at most L + %0d",
            line,
            where,
            excess_of,
            bus,
            MissExcessMax
            ));
    end
    check(misses > 0, "the sweep measured misses");
    foreach (counts[k]) begin
      $display("%s: L %0d: %0d of %0d misses froze the pipeline for L + %0d", test_name,
               sweep_latency, counts[k], misses, k);
    end
    $display(
        "%s: L %0d: %0d misses on an idle bus, at most L + %0d, goal at most L + %0d %s; %0d beside an instruction refill",
        test_name, sweep_latency, misses, worst, MissExcessMax,
        worst <= MissExcessMax ? "MET" : "MISSED", busy);
  endtask

  // the cached FIR: both passes printed, the goal on the warm one, the outputs for NumPy

  function automatic word_t kernel_info(int index);
    return dmem_expected_word(KernelInfo + 4 * index);
  endfunction

  function automatic word_t half_at(word_t base, int index);
    word_t a;
    a = base + 2 * index;
    return (dmem_expected_word({a[31:2], 2'b00}) >> (8 * a[1:0])) & 32'hFFFF;
  endfunction

  task automatic dump_fir();
    string path;
    int fd;
    int taps;
    int samples;
    if (!$value$plusargs("fir_dump=%s", path)) return;
    taps = int'(kernel_info(1));
    samples = int'(kernel_info(2));
    fd = $fopen(path, "w");
    check(fd != 0, $sformatf("%s opens", path));
    if (fd == 0) return;
    $fdisplay(fd, "# written by the testbench from the committed stores and the external image");
    $fdisplay(fd, "fir q15 %0d %0d 0", taps, samples);
    for (int t = 0; t < taps; t++)
      $fdisplay(fd, "h %08h", smg_dpi_ext_word(kernel_info(4) + 4 * t) & 32'hFFFF);
    for (int i = 0; i < taps + samples - 1; i++)
      $fdisplay(fd, "x %08h", half_at(kernel_info(3), i));
    for (int i = 0; i < samples; i++) $fdisplay(fd, "y %08h", half_at(kernel_info(5), i));
    $fclose(fd);
  endtask

  task automatic fir_cached();
    bit ok;
    wait_mark(KernelMarkDone, longint'(tb_top.max_cycles), ok);
    if (!ok) return;
    for (int pass = 0; pass < int'(kernel_info(8)); pass++) begin
      word_t cycles;
      word_t ops;
      real   rate;
      cycles = kernel_info(KernelPass0 + KernelPassWords * pass);
      ops = kernel_info(KernelPass0 + KernelPassWords * pass + 2);
      rate = cycles == 0 ? 0.0 : real'(ops) / (real'(kernel_info(7)) * real'(cycles));
      check(ops >= kernel_info(6), $sformatf(
            "the core counted %0d MAC lane operations, the kernel needs %0d", ops, kernel_info(6)));
      $display("%s: pass %0d (%s), %0d cycles, %0d MAC lane operations, %0.2f%% of %0d a cycle%s",
               test_name, pass, pass == 0 ? "cache cold" : "cache warm", cycles, ops, 100.0 * rate,
               kernel_info(7), pass == 0 ? ", no goal" : $sformatf
               (", goal %0.0f%% %s", 100.0 * FirQ15CachedGoal,
                rate >= FirQ15CachedGoal ? "MET" : "MISSED"));
      if (pass > 0) begin
        check(rate >= FirQ15CachedGoal, $sformatf(
              "the warm pass reaches %0.2f%%, goal %0.0f%%", 100.0 * rate, 100.0 * FirQ15CachedGoal
              ));
      end
    end
    $display("%s: %0d refill reads on the bus", test_name, refill_reads);
    check(refill_reads > 0 && refill_reads <= 7, $sformatf(
          "the 50 coefficients took %0d refills, at most 7 lines", refill_reads));
    dump_fir();
  endtask

  // Release figures with EN set: the debugger sets EN at the halt on reset before each run. The
  // directed cases start at release, so the core is held in reset until the halt on reset is set.

  task automatic held_transfer(input bit is_write, input logic [APB_AW-1:0] addr,
                               input word_t wdata, output word_t rdata);
    int waited;
    bit err;
    @(posedge clk_i);
    tb_top.u_apb.req_q <= '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: is_write,
        paddr: addr,
        pwdata: wdata
    };
    @(posedge clk_i);
    tb_top.u_apb.req_q.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (apb_rsp_i.pready !== 1'b1 && waited < 2000);
    rdata = apb_rsp_i.prdata;
    err   = apb_rsp_i.pslverr;
    tb_top.u_apb.req_q <= '0;
    check(waited < 2000 && !err, $sformatf(
          "APB %s %03h answered without PSLVERR", is_write ? "write" : "read", addr));
    if (waited < 2000) tb_top.u_apb.to_model(is_write, addr, wdata, rdata, err);
  endtask

  int en_runs = 0;

  task automatic en_on_halted();
    word_t value;
    held_transfer(1'b1, DBG_REGSEL, word_t'(DREG_SYS) | (word_t'(SR_DCCTL) << 8), value);
    held_transfer(1'b1, DBG_REGDATA, DcctlEn, value);
    held_transfer(1'b0, DBG_REGDATA, '0, value);
    check(value == DcctlEn, $sformatf("DCCTL reads %08h after the debugger set EN", value));
    en_runs++;
  endtask

  task automatic figures_with_en();
    bit own_halt;
    bit released;
    longint halts_before;
    own_halt = test_name inside {"case_dma_stream", "case_dma_limit", "case_dma_word",
                                 "case_irq_latency", "case_mispredict"};
    if (own_halt) begin
      wait (tb_top.dbg_rst_n === 1'b0);
      wait (tb_top.dbg_rst_n === 1'b1);
      force tb_top.rst_n = 1'b0;
      tb_top.u_apb.set_halt_on_reset(1'b1);
      wait (lockstep_on);
      @(posedge clk_i);
      tb_top.at_random_phase();
      halts_before = halts;
      release tb_top.rst_n;
      tb_top.rst_n = 1'b1;
    end
    released = own_halt;
    forever begin
      bit ok;
      if (!released) begin
        wait (tb_top.rst_n === 1'b0);
        halts_before = halts;
      end
      released = 1'b0;
      wait (tb_top.rst_n === 1'b1 && lockstep_on);
      ok = 1'b0;
      for (int i = 0; i < 400 && !ok; i++) begin
        @(posedge clk_i);
        ok = halts > halts_before && halted_i;
      end
      check(ok, "the core halts on reset, for the debugger to set EN");
      if (!ok) continue;
      tb_top.u_apb.bus.get();
      en_on_halted();
      tb_top.u_apb.bus.put();
      if (own_halt) begin
        tb_top.u_apb.set_halt_on_reset(1'b0);
        tb_top.u_apb.resume();
      end
    end
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    if ($test$plusargs("dc_en")) begin
      fork
        figures_with_en();
      join_none
      while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
      $display("%s: the debugger set DCCTL.EN at the start of %0d runs", name, en_runs);
      check(en_runs > 0, "EN was set before the run");
    end
    if (name.len() > 8 && name.substr(0, 7) == "case_dc_") begin
      wait (lockstep_on);
      case (name)
        "case_dc_en_traffic": begin
          tb_top.u_axi_mem.ready_pct   = 30;
          tb_top.u_axi_mem.latency_max = 6;
        end
        "case_dc_miss_latency": begin
          tb_top.u_axi_mem.ready_pct   = 100;
          tb_top.u_axi_mem.latency_max = 4;
        end
        "case_dc_stale_freeze", "case_dc_own_refill", "case_dc_stale_pair", "case_dc_stale_two_sets",
            "case_dc_stale_set_hits":
        tb_top.u_axi_mem.ready_pct = 100;
        "case_dc_freeze_flow", "case_dc_freeze_lines": begin
          void'($value$plusargs("dc_latency=%d", sweep_latency));
          tb_top.u_axi_mem.ready_pct   = 100;
          tb_top.u_axi_mem.latency_min = sweep_latency - 1;
          tb_top.u_axi_mem.latency_max = sweep_latency - 1;
        end
        default: ;
      endcase
      fork
        case (name)
          "case_dc_two_ports": two_ports_bus();
          "case_dc_errors": errors_bus();
          "case_dc_device": device_bus();
          "case_dc_irq_refill": irq_refill();
          "case_dc_halt_refill": halt_refill();
          "case_dc_reset_refill": reset_refill();
          "case_dc_debug_access": debug_access();
          "case_dc_en_toggle": en_toggle();
          "case_dc_miss_latency": miss_latency();
          "case_dc_busy_freeze": busy_freeze_figure();
          "case_dc_stale_freeze": stale_freeze_figures();
          "case_dc_own_refill": own_refill_figures();
          "case_dc_stale_pair": pair_figures(1'b0);
          "case_dc_stale_two_sets": pair_figures(1'b1);
          "case_dc_stale_set_hits": set_hits_figures();
          "case_dc_freeze_flow", "case_dc_freeze_lines": freeze_sweep();
          default: ;
        endcase
        at_end();
      join
    end
    if (name == "case_fir_q15_dcache") fir_cached();
  end

endmodule

// The cases run beside tb_top's own sequence, which loads the program and ends the run.
bind tb_top smg_tb_cases_dcache u_cases_dcache (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .halted_i (halted),
    .axi_req_i(axi_m_req),
    .axi_rsp_i(axi_m_rsp),
    .apb_rsp_i(apb_rsp)
);
