module smg_tb_reduced
  import smg_pkg::*;
  import smg_tb_pkg::*;
#(
    parameter bit          FPU_EN      = 1'b1,
    parameter bit          ICACHE_EN   = 1'b1,
    // the layout's depths
    parameter int unsigned HB_ROWS     = 256,
    parameter int unsigned PTCM_ROWS   = 256,
    parameter int unsigned ICACHE_SETS = 128
);

  import "DPI-C" function void smg_dpi_depths(
    input int hb_rows,
    input int ptcm_rows
  );

  localparam realtime Period = 2.778ns;
  localparam word_t BankBytes = 32'h1_0000;
  localparam word_t BuiltBytes = 64 * HB_ROWS;
  localparam word_t TcmBuiltBytes = 32 * PTCM_ROWS;
  localparam word_t TcmHole = PTCM_BASE + TcmBuiltBytes;
  localparam int RowBytes = ROW_W / 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic dbg_rst_n = 1'b1;
  word_t boot_addr = PTCM_BASE;
  logic [IRQ_NUM-1:0] irq = '0;
  axi_req_t axi_m_req;
  axi_rsp_t axi_m_rsp;
  axi_req_t axi_s_req;
  axi_rsp_t axi_s_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic halted;
  logic idle;

  always #(Period / 2) clk = ~clk;
  always @(negedge clk) cycle++;

  int core_reset_age = 0;
  always @(rst_n) core_reset_age = 0;
  always @(posedge clk) begin
    if (core_reset_age < 8) core_reset_age++;
    core_reset_view = core_reset_age < 6 ? 2 : rst_n ? 0 : 1;
  end

  smg_core #(
      .FPU_EN     (FPU_EN),
      .ICACHE_EN  (ICACHE_EN),
      .HB_ROWS    (HB_ROWS),
      .PTCM_ROWS  (PTCM_ROWS),
      .ICACHE_SETS(ICACHE_SETS)
  ) u_core (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dbg_rst_ni (dbg_rst_n),
      .boot_addr_i(boot_addr),
      .irq_i      (irq),
      .axi_m_req_o(axi_m_req),
      .axi_m_rsp_i(axi_m_rsp),
      .axi_s_req_i(axi_s_req),
      .axi_s_rsp_o(axi_s_rsp),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .halted_o   (halted),
      .idle_o     (idle)
  );

  bind smg_commit smg_tb_monitor u_mon (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rec_i (rec_o)
  );

  smg_tb_axi_mem u_axi_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_m_req),
      .rsp_o (axi_m_rsp)
  );

  smg_tb_dma u_dma (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (axi_s_req),
      .rsp_i (axi_s_rsp)
  );

  smg_tb_apb u_apb (
      .clk_i (clk),
      .rst_ni(dbg_rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  // The data memory and program TCM keep their whole ranges at a reduced depth, so no address of
  // either may appear on the AXI master. Sequential fetch past the top of the TCM range is external.
  int internal_on_bus = 0;
  always @(posedge clk) begin
    if (rst_n && axi_m_req.ar_valid && axi_m_rsp.ar_ready && (in_dmem(
            axi_m_req.ar.addr
        ) || in_ptcm(
            axi_m_req.ar.addr
        ))) begin
      if (internal_on_bus < 5) $display("  AXI master read of %08h", axi_m_req.ar.addr);
      internal_on_bus++;
    end
    if (rst_n && axi_m_req.aw_valid && axi_m_rsp.aw_ready) begin
      if (internal_on_bus < 5) $display("  AXI master write of %08h", axi_m_req.aw.addr);
      internal_on_bus++;
    end
  end

  // the built rows, through the RAM arrays

  for (genvar h = 0; h < HALF_BANKS; h++) begin : g_hb
    function automatic logic [ROW_W-1:0] peek(int row);
      return u_core.u_dmem.g_hb[h].u_ram.mem_q[row];
    endfunction

    function automatic void poke(int row, logic [ROW_W-1:0] value);
      u_core.u_dmem.g_hb[h].u_ram.mem_q[row] = value;
      u_core.u_dmem.g_hb[h].u_chk.mem_q[row] = ecc_check_row(value);
    endfunction
  end

  function automatic void hb_poke(int h, int row, logic [ROW_W-1:0] value);
    case (h)
      0: g_hb[0].poke(row, value);
      1: g_hb[1].poke(row, value);
      2: g_hb[2].poke(row, value);
      3: g_hb[3].poke(row, value);
      4: g_hb[4].poke(row, value);
      5: g_hb[5].poke(row, value);
      6: g_hb[6].poke(row, value);
      default: g_hb[7].poke(row, value);
    endcase
  endfunction

  function automatic logic [ROW_W-1:0] hb_peek(int h, int row);
    case (h)
      0: return g_hb[0].peek(row);
      1: return g_hb[1].peek(row);
      2: return g_hb[2].peek(row);
      3: return g_hb[3].peek(row);
      4: return g_hb[4].peek(row);
      5: return g_hb[5].peek(row);
      6: return g_hb[6].peek(row);
      default: return g_hb[7].peek(row);
    endcase
  endfunction

  function automatic logic [ROW_W-1:0] tcm_peek(int row);
    return u_core.u_imem.u_ptcm.u_ram.mem_q[row];
  endfunction

  // half-bank 2 * bank + odd, row r holds bytes bank * 0x10000 + r * 64 + odd * 32 .. + 31
  function automatic word_t dmem_peek(word_t addr);
    logic [ROW_W-1:0] row;
    row = hb_peek(2 * int'(addr[17:16]) + int'(addr[5]), int'(addr[15:6]));
    return row[32*addr[4:2]+:32];
  endfunction

  function automatic bit in_hole(word_t addr);
    if (in_dmem(addr)) return ((addr - DMEM_BASE) % BankBytes) >= BuiltBytes;
    if (in_ptcm(addr)) return addr >= TcmHole;
    return 1'b0;
  endfunction

  function automatic void preload();
    for (int r = 0; r < PTCM_ROWS; r++) begin
      logic [ROW_W-1:0] row;
      for (int i = 0; i < VEC_WORDS; i++) row[32*i+:32] = smg_dpi_tcm_word(32 * r + 4 * i);
      u_core.u_imem.u_ptcm.u_ram.mem_q[r] = row;
    end
    for (int h = 0; h < HALF_BANKS; h++) begin
      for (int r = 0; r < HB_ROWS; r++) begin
        logic [ROW_W-1:0] row;
        for (int i = 0; i < VEC_WORDS; i++) begin
          row[32*i+:32] = smg_dpi_dmem_word((h / 2) * BankBytes + r * 64 + (h % 2) * 32 + 4 * i);
        end
        hb_poke(h, r, row);
      end
    end
  endfunction

  // every built row, to show that a refused access changed none
  logic [ROW_W-1:0] dmem_snap[HALF_BANKS][HB_ROWS];
  logic [ROW_W-1:0] tcm_snap[PTCM_ROWS];
  bit snap_skip[word_t];

  function automatic void snapshot();
    for (int h = 0; h < HALF_BANKS; h++) begin
      for (int r = 0; r < HB_ROWS; r++) dmem_snap[h][r] = hb_peek(h, r);
    end
    for (int r = 0; r < PTCM_ROWS; r++) tcm_snap[r] = tcm_peek(r);
  endfunction

  // rows changed since the snapshot, other than those in snap_skip
  function automatic int snapshot_changes(string what);
    int n;
    n = 0;
    for (int h = 0; h < HALF_BANKS; h++) begin
      for (int r = 0; r < HB_ROWS; r++) begin
        word_t a;
        a = (h / 2) * BankBytes + r * 64 + (h % 2) * 32;
        if (snap_skip.exists(a) || hb_peek(h, r) === dmem_snap[h][r]) continue;
        if (n < 5) $display("  %s: data memory row %08h changed", what, a);
        n++;
      end
    end
    for (int r = 0; r < PTCM_ROWS; r++) begin
      if (snap_skip.exists(PTCM_BASE + 32 * r) || tcm_peek(r) === tcm_snap[r]) continue;
      if (n < 5) $display("  %s: program TCM row %08h changed", what, PTCM_BASE + 32 * r);
      n++;
    end
    return n;
  endfunction

  // run control

  string  program_name;
  longint max_cycles = 400000;

  task automatic finish();
    $display("%s: %0d records (%0d lines, %0d exceptions, %0d interrupts, %0d halts)", test_name,
             records, commits, exceptions, interrupts, halts);
    $display(
        "%s: DMA %0d reads, %0d writes, %0d beats checked, %0d error responses; AXI master %0d reads, %0d writes",
        test_name, u_dma.reads_done, u_dma.writes_done, u_dma.beats_checked, u_dma.errors_seen,
        u_axi_mem.reads_done, u_axi_mem.writes_done);
    if (failed == 0) $display("%s PASS", test_name);
    else $display("%s FAIL", test_name);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  task automatic at_random_phase();
    #($urandom_range(int'(Period / 1ps) - 1) * 1ps);
  endtask

  task automatic power_on();
    #1ps;
    rst_n = 1'b0;
    dbg_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    at_random_phase();
    dbg_rst_n = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  task automatic load_program();
    int rc;
    smg_dpi_depths(HB_ROWS, PTCM_ROWS);
    rc = smg_dpi_init(program_name, seed, int'(FPU_EN), int'(ICACHE_EN));
    check(rc == 0, $sformatf(
          "the model builds program %s at %0d and %0d rows", program_name, HB_ROWS, PTCM_ROWS));
    if (rc != 0) finish();
    boot_addr = smg_dpi_boot();
    run_clear();
    preload();
    u_dma.forget();
    u_axi_mem.mem.delete();
  endtask

  task automatic wait_done(output int done);
    done = 0;
    while (done == 0 && !stop_request) begin
      @(posedge clk);
      done = smg_dpi_done();
    end
  endtask

  // built data memory and program TCM against the image and every committed store
  task automatic compare_memory();
    int bad;
    bad = 0;
    for (word_t a = DMEM_BASE; a < DMEM_BASE + DMEM_SIZE; a += 4) begin
      if (in_hole(a) || dmem_peek(a) === dmem_expected_word(a)) continue;
      if (bad < 5)
        $display("  data memory %08h: %08h, expected %08h", a, dmem_peek(a), dmem_expected_word(a));
      bad++;
    end
    check(bad == 0, $sformatf(
          "the built data memory holds the committed stores (%0d words differ)", bad));
    bad = 0;
    for (int r = 0; r < PTCM_ROWS; r++) begin
      for (int i = 0; i < VEC_WORDS; i++) begin
        if (tcm_peek(r) [32*i+:32] !== smg_dpi_tcm_word(32 * r + 4 * i)) bad++;
      end
    end
    check(bad == 0, $sformatf("the program TCM holds its image (%0d words differ)", bad));
  endtask

  // the program leaves triples of kind, value the specification gives, value seen
  task automatic check_results(output word_t faults);
    int n;
    n = int'(dmem_expected_word(RESULT_BASE));
    faults = '0;
    check(n > 0 && n < 200, $sformatf("the program left %0d results", n));
    for (int i = 0; i < n && i < 200; i++) begin
      word_t kind;
      word_t want;
      word_t seen;
      kind = dmem_expected_word(RESULT_BASE + 4 + 12 * i);
      want = dmem_expected_word(RESULT_BASE + 8 + 12 * i);
      seen = dmem_expected_word(RESULT_BASE + 12 + 12 * i);
      check(kind == 1 && seen == want, $sformatf("result %0d: %08h, expected %08h", i, seen, want));
      if (i == n - 1) faults = want;
    end
  endtask

  // debug

  task automatic debug_reads_back(word_t addr, word_t want);
    word_t value;
    u_apb.mem_read(addr, value);
    check(value == want, $sformatf("debug read of %08h gives %08h, expected %08h", addr, value, want
          ));
  endtask

  task automatic debug_holes();
    word_t value;
    word_t last;
    word_t holes [8];
    holes = '{
        BuiltBytes,
        BankBytes + BuiltBytes + 32'h100,
        2 * BankBytes - 4,
        3 * BankBytes + BuiltBytes + 32'h44,
        DMEM_BASE + DMEM_SIZE - 4,
        TcmHole,
        PTCM_BASE + 32'h8000,
        PTCM_BASE + PTCM_SIZE - 4
    };

    // the words next to the holes answer
    last = BankBytes + BuiltBytes - 4;
    debug_reads_back(BuiltBytes - 4, dmem_expected_word(BuiltBytes - 4));
    debug_reads_back(3 * BankBytes + BuiltBytes - 4, dmem_expected_word(
                     3 * BankBytes + BuiltBytes - 4));
    debug_reads_back(TcmHole - 4, smg_dpi_tcm_word(TcmBuiltBytes - 4));
    u_apb.mem_write(last, 32'h5EED_0001);
    debug_reads_back(last, 32'h5EED_0001);

    // every hole refuses, and nothing changes
    snapshot();
    snap_skip.delete();
    foreach (holes[i]) begin
      u_apb.mem_read(holes[i], value, 1'b1);
      u_apb.mem_write(holes[i], 32'hDEAD_0000 + i, 1'b1);
    end
    check(snapshot_changes("debug") == 0,
          "debug accesses to holes change no built row of the data memory or program TCM");
    debug_reads_back(last, 32'h5EED_0001);
  endtask

  // DMA

  int dma_errors_due = 0;
  int dma_reads_due = 0;
  int dma_writes_due = 0;

  // a burst whose first or last byte lies in a hole is answered DECERR on every beat
  function automatic bit burst_in_hole(axi_ax_t ax);
    for (int b = 0; b <= int'(ax.len); b++) begin
      word_t row;
      logic [31:0] lanes;
      row   = u_dma.beat_addr(ax, b) & ~32'h1F;
      lanes = u_dma.lanes(ax, b);
      for (int i = 0; i < RowBytes; i++) if (lanes[i] && in_hole(row + i)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void dma_burst(bit write, word_t addr, int beats, int size, bit wrap);
    axi_ax_t ax;
    bit refused;
    ax = '0;
    ax.id = write ? 4'd12 : 4'd13;
    ax.addr = addr;
    ax.size = 3'(size);
    ax.len = 8'(beats - 1);
    ax.burst = wrap ? AXI_BURST_WRAP : AXI_BURST_INCR;
    refused = burst_in_hole(ax);
    u_dma.directed_q.push_back(u_dma.make_txn(write, ax));
    u_dma.directed_q[u_dma.directed_q.size()-1].expect_err = refused;
    if (refused) dma_errors_due += write ? 1 : beats;
    if (write) dma_writes_due++;
    else dma_reads_due++;
  endfunction

  task automatic dma_wait();
    repeat (2) @(posedge clk);
    while (u_dma.directed_q.size() != 0 || !u_dma.idle()) @(posedge clk);
  endtask

  task automatic dma_holes();
    word_t  bank1_top;
    word_t  bank3_top;
    longint errors;
    longint checked;
    bank1_top = BankBytes + BuiltBytes;
    bank3_top = 3 * BankBytes + BuiltBytes;
    foreach (shadow[a]) u_dma.sh[a] = shadow[a];
    errors  = u_dma.errors_seen;
    checked = u_dma.beats_checked;
    snapshot();
    snap_skip.delete();

    // refused: the first hole row of a bank (which a lost row bit would take to row 0), bursts that
    // run from the last built rows into the hole, wrapping, narrow and long bursts, the top of the
    // range, and the same in the program TCM. A hole starts on a 4 KB boundary at every depth from
    // 64 rows up, so the bursts that run into one cross that boundary, as AXI does not allow.
    dma_burst(1'b1, BuiltBytes, 1, 5, 1'b0);
    dma_burst(1'b0, BuiltBytes, 1, 5, 1'b0);
    dma_burst(1'b1, bank1_top - 64, 4, 5, 1'b0);
    dma_burst(1'b0, bank1_top - 64, 4, 5, 1'b0);
    dma_burst(1'b1, BuiltBytes - 32, 16, 2, 1'b0);
    dma_burst(1'b0, BuiltBytes - 8, 4, 2, 1'b0);
    dma_burst(1'b1, 2 * BankBytes + BuiltBytes + 32'h1A0, 4, 5, 1'b1);
    dma_burst(1'b1, bank3_top + 4, 1, 2, 1'b0);
    dma_burst(1'b0, bank3_top + 32'h200, 16, 5, 1'b0);
    dma_burst(1'b1, bank3_top + 32'h400, 16, 5, 1'b0);
    dma_burst(1'b0, DMEM_BASE + DMEM_SIZE - 32, 1, 5, 1'b0);
    dma_burst(1'b1, TcmHole, 1, 5, 1'b0);
    dma_burst(1'b0, TcmHole, 1, 5, 1'b0);
    dma_burst(1'b1, TcmHole - 64, 4, 5, 1'b0);
    dma_burst(1'b0, TcmHole - 64, 4, 5, 1'b0);
    dma_burst(1'b1, PTCM_BASE + PTCM_SIZE - 64, 2, 5, 1'b1);
    dma_burst(1'b0, PTCM_BASE + PTCM_SIZE - 32, 1, 5, 1'b0);
    dma_wait();
    check(u_dma.errors_seen - errors == dma_errors_due, $sformatf(
          "DMA bursts into holes answered DECERR on %0d beats and responses, expected %0d",
          u_dma.errors_seen - errors,
          dma_errors_due
          ));
    check(snapshot_changes("DMA") == 0,
          "refused DMA bursts change no built row of the data memory or program TCM");

    // the rows next to the holes still answer, with their data
    dma_burst(1'b0, bank1_top - 64, 2, 5, 1'b0);
    dma_burst(1'b0, TcmHole - 64, 2, 5, 1'b0);
    dma_burst(1'b1, bank3_top - 64, 2, 5, 1'b0);
    dma_burst(1'b1, TcmHole - 64, 1, 5, 1'b0);
    dma_wait();
    dma_burst(1'b0, bank3_top - 64, 2, 5, 1'b0);
    dma_burst(1'b0, TcmHole - 64, 1, 5, 1'b0);
    dma_burst(1'b0, BuiltBytes - 32, 1, 5, 1'b0);
    dma_wait();
    for (int i = 0; i < 2; i++) snap_skip[bank3_top-64+32*i] = 1'b1;
    snap_skip[TcmHole-64] = 1'b1;
    check(snapshot_changes("DMA") == 0, "DMA writes next to the holes change only their own rows");
    check(u_dma.errors_seen - errors == dma_errors_due,
          "DMA bursts next to the holes are answered OKAY");
    check(u_dma.beats_checked - checked == 8, $sformatf(
          "DMA read beats next to the holes checked: %0d, expected 8", u_dma.beats_checked - checked
          ));
    check(u_dma.reads_done == dma_reads_due && u_dma.writes_done == dma_writes_due, $sformatf(
          "DMA finished %0d reads and %0d writes, issued %0d and %0d",
          u_dma.reads_done,
          u_dma.writes_done,
          dma_reads_due,
          dma_writes_due
          ));
  endtask

  task automatic run();
    int done;
    bit ok;
    word_t faults;
    power_on();
    load_program();
    lockstep_on = 1'b1;
    at_random_phase();
    rst_n = 1'b1;
    wait_done(done);
    check(done == 1, $sformatf("program %s ends with the pass word (done %0d)", program_name, done
          ));
    if (stop_request) begin
      $display("%s: later checks skipped, the core left the model's path", test_name);
      return;
    end
    check_results(faults);
    check(exceptions == longint'(faults), $sformatf(
          "%0d exceptions in the commit records, the program raised %0d", exceptions, faults));
    u_apb.halt(ok);
    if (!ok) return;
    compare_memory();
    debug_holes();
    dma_holes();
    check(internal_on_bus == 0, $sformatf(
          "no access to the data memory or program TCM reached the AXI master (%0d did)",
          internal_on_bus
          ));
    check(!stop_request, "the model followed every record and debug transfer");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "case_reduced_depth";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    program_name = test_name;
    $display("%s: seed %0d, HB_ROWS %0d, PTCM_ROWS %0d, ICACHE_SETS %0d", test_name, seed, HB_ROWS,
             PTCM_ROWS, ICACHE_SETS);
    check(HB_ROWS < smg_pkg::HB_ROWS && PTCM_ROWS < smg_pkg::PTCM_ROWS,
          "the core is built at reduced depths, so there are holes to reach");
    run();
    check(records > 0, "the core committed lines");
    finish();
  end

  // watchdog
  initial begin
    forever begin
      @(posedge clk);
      if (cycle > max_cycles) begin
        note_fail($sformatf("time-out after %0d cycles (last record pc %08h)", cycle, last_rec.pc));
        finish();
      end
    end
  end

endmodule
