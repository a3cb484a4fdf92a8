module tb_top
  import smg_pkg::*;
  import smg_tb_pkg::*;
#(
    parameter bit FPU_EN = 1'b1,
    parameter bit ICACHE_EN = 1'b1,
    parameter int unsigned BLOCKS = 2,
    parameter bit DCACHE_EN = 1'b1,
    parameter int unsigned DCACHE_SETS = smg_pkg::DCACHE_SETS,
    parameter logic [31:0] DEVICE_BASE = smg_pkg::DEVICE_BASE
);

  localparam realtime Period = 2.778ns;

  // requirement figures
  localparam real FirFp32Target = 0.85;
  localparam real FirQ15Target = 0.80;
  localparam real DmaSlowdownMax = 0.03;
  localparam int IrqLatencyMax = 20;
  localparam int MispredictMax = 6;

  localparam word_t IvBase = 32'h0008_0100;
  localparam word_t PassAddr = 32'h0000_0000;
  localparam word_t EndWord = 32'h8100_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic dbg_rst_n = 1'b1;
  word_t boot_addr = PTCM_BASE;
  logic [IRQ_NUM-1:0] irq;
  axi_req_t axi_m_req;
  axi_rsp_t axi_m_rsp;
  axi_req_t axi_s_req;
  axi_rsp_t axi_s_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic halted;
  logic idle;
  logic ecc_ce;
  logic ecc_ue;

  always #(Period / 2) clk = ~clk;
  always @(negedge clk) cycle++;

  int core_reset_age = 0;
  always @(rst_n) core_reset_age = 0;
  always @(posedge clk) begin
    if (core_reset_age < 8) core_reset_age++;
    core_reset_view = core_reset_age < 6 ? 2 : rst_n ? 0 : 1;
  end

  // inversions of every AXI input of the core, which the reset-port test applies between edges
  axi_rsp_t axi_m_rsp_flip = '0;
  axi_req_t axi_s_req_flip = '0;

  smg_core #(
      .FPU_EN     (FPU_EN),
      .ICACHE_EN  (ICACHE_EN),
      .DCACHE_EN  (DCACHE_EN),
      .BLOCKS     (BLOCKS),
      .DCACHE_SETS(DCACHE_SETS),
      .DEVICE_BASE(DEVICE_BASE)
  ) u_core (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dbg_rst_ni (dbg_rst_n),
      .boot_addr_i(boot_addr),
      .irq_i      (irq),
      .axi_m_req_o(axi_m_req),
      .axi_m_rsp_i(axi_m_rsp ^ axi_m_rsp_flip),
      .axi_s_req_i(axi_s_req ^ axi_s_req_flip),
      .axi_s_rsp_o(axi_s_rsp),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .halted_o   (halted),
      .idle_o     (idle),
      .ecc_ce_o   (ecc_ce),
      .ecc_ue_o   (ecc_ue)
  );

  always_comb ecc_outputs = {ecc_ue, ecc_ce};
  initial ecc_outputs_on = 1'b1;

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

  smg_tb_irq #(
      .Period(Period)
  ) u_irq (
      .clk_i (clk),
      .idle_i(idle),
      .irq_o (irq)
  );

  smg_tb_apb u_apb (
      .clk_i (clk),
      .rst_ni(dbg_rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  // memory preload and inspection through the RAM arrays

  for (genvar h = 0; h < HALF_BANKS; h++) begin : g_hb
    function automatic logic [ROW_W-1:0] peek(int row);
      return u_core.u_dmem.g_hb[h].u_ram.mem_q[row];
    endfunction

    function automatic void poke(int row, logic [ROW_W-1:0] value);
      u_core.u_dmem.g_hb[h].u_ram.mem_q[row] = value;
      u_core.u_dmem.g_hb[h].u_chk.mem_q[row] = ecc_check_row(value);
    endfunction

    function automatic void poke_data(int row, logic [ROW_W-1:0] value);
      u_core.u_dmem.g_hb[h].u_ram.mem_q[row] = value;
    endfunction

    function automatic logic [63:0] peek_check(int row);
      return u_core.u_dmem.g_hb[h].u_chk.mem_q[row];
    endfunction

    function automatic void poke_check(int row, logic [63:0] value);
      u_core.u_dmem.g_hb[h].u_chk.mem_q[row] = value;
    endfunction
  end

  function automatic void hb_poke_data(int h, int row, logic [ROW_W-1:0] value);
    case (h)
      0: g_hb[0].poke_data(row, value);
      1: g_hb[1].poke_data(row, value);
      2: g_hb[2].poke_data(row, value);
      3: g_hb[3].poke_data(row, value);
      4: g_hb[4].poke_data(row, value);
      5: g_hb[5].poke_data(row, value);
      6: g_hb[6].poke_data(row, value);
      default: g_hb[7].poke_data(row, value);
    endcase
  endfunction

  function automatic logic [63:0] hb_peek_check(int h, int row);
    case (h)
      0: return g_hb[0].peek_check(row);
      1: return g_hb[1].peek_check(row);
      2: return g_hb[2].peek_check(row);
      3: return g_hb[3].peek_check(row);
      4: return g_hb[4].peek_check(row);
      5: return g_hb[5].peek_check(row);
      6: return g_hb[6].peek_check(row);
      default: return g_hb[7].peek_check(row);
    endcase
  endfunction

  function automatic void hb_poke_check(int h, int row, logic [63:0] value);
    case (h)
      0: g_hb[0].poke_check(row, value);
      1: g_hb[1].poke_check(row, value);
      2: g_hb[2].poke_check(row, value);
      3: g_hb[3].poke_check(row, value);
      4: g_hb[4].poke_check(row, value);
      5: g_hb[5].poke_check(row, value);
      6: g_hb[6].poke_check(row, value);
      default: g_hb[7].poke_check(row, value);
    endcase
  endfunction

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

  // half-bank 2 * bank + odd, row r holds bytes bank * 0x10000 + r * 64 + odd * 32 .. + 31
  function automatic word_t dmem_peek(word_t addr);
    logic [ROW_W-1:0] row;
    row = hb_peek(2 * int'(addr[17:16]) + int'(addr[5]), int'(addr[15:6]));
    return row[32*addr[4:2]+:32];
  endfunction

  function automatic logic [6:0] dmem_peek_check(word_t addr);
    logic [63:0] row;
    row = hb_peek_check(2 * int'(addr[17:16]) + int'(addr[5]), int'(addr[15:6]));
    return row[7*addr[4:2]+:7];
  endfunction

  // One bit of a data-memory word flipped in the RAM arrays, and the model told: 0 to 31 are data
  // bits, 32 to 38 check bits 0 to 6. Pass sure = 0 where an access may meet the word as it changes.
  function automatic void ecc_flip(word_t addr, int bit_index, bit sure = 1'b1);
    int h;
    int r;
    h = 2 * int'(addr[17:16]) + int'(addr[5]);
    r = int'(addr[15:6]);
    if (bit_index < 32) begin
      logic [ROW_W-1:0] row;
      row = hb_peek(h, r);
      row[32*addr[4:2]+bit_index] = ~row[32*addr[4:2]+bit_index];
      hb_poke_data(h, r, row);
    end else begin
      logic [63:0] row;
      row = hb_peek_check(h, r);
      row[7*addr[4:2]+bit_index-32] = ~row[7*addr[4:2]+bit_index-32];
      hb_poke_check(h, r, row);
    end
    smg_dpi_ecc_flip(addr, bit_index, int'(sure));
  endfunction

  // the word as the RAM should hold it: the committed value with the bits flipped since
  function automatic bit dmem_word_ok(word_t addr, word_t value);
    longint unsigned mask;
    word_t want;
    want = dmem_expected_word(addr);
    mask = smg_dpi_ecc_mask(addr);
    if (value === want) return 1'b1;
    return mask[38:0] != 0 && value === (want ^ mask[31:0]);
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
          row[32*i+:32] = smg_dpi_dmem_word((h / 2) * 32'h1_0000 + r * 64 + (h % 2) * 32 + 4 * i);
        end
        hb_poke(h, r, row);
      end
    end
  endfunction

  // the jump-to-self line that ends every program
  function automatic word_t end_pc();
    for (int unsigned off = 4; off < PTCM_SIZE; off += 4) begin
      if (smg_dpi_tcm_word(off) == EndWord && smg_dpi_tcm_word(off - 4) [31])
        return PTCM_BASE + off;
    end
    return '0;
  endfunction

  function automatic bit tcm_window_free();
    for (int unsigned a = DMA_TCM_LO; a < DMA_TCM_HI; a += 4) begin
      if (smg_dpi_tcm_word(a - PTCM_BASE) != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // run control

  string  program_name;
  longint max_cycles = 400000;
  word_t  skip_lo = DMA_WIN_LO;
  word_t  skip_hi = DMA_WIN_HI;

  task automatic finish();
    real lines;
    $display("%s: %0d records (%0d lines, %0d exceptions, %0d interrupts, %0d halts)", test_name,
             records, commits, exceptions, interrupts, halts);
    $display(
        "%s: DMA %0d reads, %0d writes, %0d beats checked, %0d error responses; AXI master %0d reads, %0d writes, %0d error responses",
        test_name, u_dma.reads_done, u_dma.writes_done, u_dma.beats_checked, u_dma.errors_seen,
        u_axi_mem.reads_done, u_axi_mem.writes_done, u_axi_mem.errors_sent);
    if (ecc_rises_checked + ecc_lows_checked > 0) begin
      $display(
          "%s: ecc_ce_o and ecc_ue_o checked to the cycle, %0d high, %0d low, %0d reads of ECCSTAT",
          test_name, ecc_rises_checked, ecc_lows_checked, ecc_reads_checked);
    end
    $display("%s: last record in cycle %0d", test_name, last_rec.cycle);
    if (failed == 0) $display("%s PASS", test_name);
    else $display("%s FAIL", test_name);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  task automatic at_random_phase();
    #($urandom_range(int'(Period / 1ps) - 1) * 1ps);
  endtask

  // builds the program in the model and loads it; the core must be in reset
  task automatic load_program();
    int rc;
    smg_dpi_blocks(int'(BLOCKS));
    smg_dpi_dcache(int'(DCACHE_EN), int'(DCACHE_SETS), DEVICE_BASE);
    rc = smg_dpi_init(program_name, seed, int'(FPU_EN), int'(ICACHE_EN));
    check(rc == 0, $sformatf("the model builds program %s", program_name));
    if (rc != 0) finish();
    boot_addr = smg_dpi_boot();
    run_clear();
    preload();
    u_dma.forget();
    u_axi_mem.mem.delete();
  endtask

  // Both resets fall after time 0, so that every flip-flop with an asynchronous reset sees the edge.
  // Memories are loaded after this, because a flip-flop behind an internal reset net that starts low
  // sees no falling edge in simulation and can write a RAM at the first clock edge.
  task automatic power_on();
    #1ps;
    rst_n = 1'b0;
    dbg_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    at_random_phase();
    dbg_rst_n = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  task automatic release_core();
    lockstep_on = 1'b1;
    at_random_phase();
    rst_n = 1'b1;
  endtask

  task automatic wait_done(output int done);
    done = 0;
    while (done == 0 && !stop_request) begin
      @(posedge clk);
      done = smg_dpi_done();
    end
  endtask

  task automatic wait_halted(int timeout, output bit ok);
    ok = 1'b0;
    for (int i = 0; i < timeout && !ok && !stop_request; i++) begin
      @(posedge clk);
      ok = halted;
    end
  endtask

  task automatic resume_core();
    u_apb.resume();
    for (int i = 0; i < 100 && halted; i++) @(posedge clk);
    check(!halted, "the core resumes");
  endtask

  task automatic expect_reason(halt_reason_e reason);
    word_t status;
    u_apb.status(status);
    check(status[0] && status[3:1] == 3'(reason), $sformatf(
          "DSTATUS %08h, expected halted with reason %0d", status, reason));
  endtask

  function automatic int memory_differences(bit show);
    int bad;
    bad = 0;
    for (word_t a = DMEM_BASE; a < DMEM_BASE + DMEM_SIZE; a += 4) begin
      if (a >= skip_lo && a < skip_hi) continue;
      if (!dmem_word_ok(a, dmem_peek(a))) begin
        if (show && bad < 5) begin
          $display("  data memory %08h: %08h, expected %08h", a, dmem_peek(a), dmem_expected_word(a
                   ));
        end
        bad++;
      end
    end
    return bad;
  endfunction

  // data memory against the initial image and every committed store, with the core halted so the
  // store queue has drained
  task automatic compare_memory();
    int bad;
    word_t value;
    bad = memory_differences(1'b1);
    check(bad == 0, $sformatf("data memory holds the committed stores (%0d words differ)", bad));
    u_apb.mem_read(PassAddr, value);
    check(value == dmem_expected_word(PassAddr), $sformatf(
          "debug read of %08h gives %08h, expected %08h",
          PassAddr,
          value,
          dmem_expected_word(
              PassAddr
          )
          ));
  endtask

  // ends a program run: halted, memory compared, AXI writes all matched
  // operation counters of the halted core against the model's
  task automatic compare_op_counters();
    string keys[3] = '{"fma_ops", "mac_ops", "hfma_ops"};
    for (int i = 0; i < 3; i++) begin
      word_t seen;
      real   want;
      u_apb.perf(9 + i, seen);
      if (smg_dpi_result(keys[i], want) != 0) begin
        check(1'b0, $sformatf("the model gives no %s count", keys[i]));
      end else begin
        check(seen == word_t'(longint'(want)), $sformatf(
              "counter %s: core %0d, model %0d", keys[i], seen, longint'(want)));
      end
    end
  endtask

  task automatic end_of_program(int done);
    bit ok;
    check(done == 1, $sformatf("program %s ends with the pass word (done %0d)", program_name, done
          ));
    if (stop_request) begin
      $display("%s: memory and bus checks skipped, the core left the model's path", test_name);
      return;
    end
    u_apb.halt(ok);
    if (ok) begin
      compare_memory();
      compare_op_counters();
    end
    check(bus_writes.size() == 0, $sformatf(
          "%0d AXI master writes belong to no committed store", bus_writes.size()));
    check(smg_dpi_bus_left() == 0, "every AXI data transfer belongs to a line or a debug access");
    check(external_differences() == 0, "external memory holds the model's bytes");
  endtask

  // every external word written on the AXI master against the model; reads change the pop window
  function automatic int external_differences();
    int bad;
    int unsigned a;
    word_t seen;
    word_t want;
    bad = 0;
    if (u_axi_mem.mem.first(a)) begin
      do begin
        word_t w;
        w = {a[31:2], 2'b00};
        if (a[1:0] == 2'b00 && !(w >= u_axi_mem.pop_lo && w < u_axi_mem.pop_hi)) begin
          for (int b = 0; b < 4; b++) seen[8*b+:8] = u_axi_mem.rd8(w + b);
          want = smg_dpi_ext_now(w);
          if (seen != want) begin
            if (bad < 5) $display("  external %08h: %08h, model %08h", w, seen, want);
            bad++;
          end
        end
      end while (u_axi_mem.mem.next(a));
    end
    return bad;
  endfunction

  // Triples run from RESULT_BASE + 4 up to the case words at 0x0C00 that the pair cases and the
  // four-block kernels keep, so 234 fit. A count past that fails, because the results would
  // have overwritten those words.
  localparam word_t ResultEnd = 32'h0000_0C00;
  localparam int ResultsMax = int'((ResultEnd - RESULT_BASE - 4) / 12);

  // directed programs leave checks as triples: kind (1 equal, 2 at most), expected or limit, measured
  task automatic check_results();
    int n;
    n = int'(dmem_expected_word(RESULT_BASE));
    check(n > 0 && n <= ResultsMax, $sformatf(
          "directed program left %0d results, the area holds 1 to %0d", n, ResultsMax));
    for (int i = 0; i < n && i < ResultsMax; i++) begin
      word_t kind;
      word_t want;
      word_t seen;
      kind = dmem_expected_word(RESULT_BASE + 4 + 12 * i);
      want = dmem_expected_word(RESULT_BASE + 8 + 12 * i);
      seen = dmem_expected_word(RESULT_BASE + 12 + 12 * i);
      if (kind == 1) begin
        check(seen == want, $sformatf(
              "result %0d: measured %0d cycles, the specification gives %0d",
              i,
              $signed(
                  seen
              ),
              $signed(
                  want
              )
              ));
      end else begin
        check($signed(seen) <= $signed(want), $sformatf(
              "result %0d: measured %0d, limit %0d", i, $signed(seen), $signed(want)));
      end
      $display("  result %0d: %s %0d, measured %0d", i, kind == 1 ? "expected" : "limit",
               $signed(want), $signed(seen));
    end
  endtask

  // With +ecc the debugger sets EN while the core halts on reset, and single bits flip in random
  // words of banks 0 to 2 now and then. A word takes a second flip only after it has been written,
  // so every load stays exact; the counts are left to the model's bounds.
  bit ecc_flipping = 1'b0;
  int ecc_flips = 0;

  task automatic ecc_random_start();
    bit ok;
    wait_halted(400, ok);
    check(ok, "core halts on reset to have EN set");
    expect_reason(HALT_RESET);
    u_apb.reg_write(DREG_SYS, SR_ECCCTL, 32'h0000_0801);
    u_apb.set_halt_on_reset(1'b0);
    resume_core();
    ecc_flipping = 1'b1;
    fork
      while (ecc_flipping && !stop_request) begin
        word_t a;
        repeat ($urandom_range(300, 60)) @(posedge clk);
        a = 32'h0000_1000 + 4 * $urandom_range(16'hBBFF);
        if (ecc_flipping && smg_dpi_ecc_mask(a) == 0) begin
          ecc_flip(a, $urandom_range(38), 1'b0);
          ecc_flips++;
        end
      end
    join_none
  endtask

  // tests

  // checksum of the program TCM, the data memory and the code in external memory as loaded
  function automatic word_t image_checksum();
    word_t sum;
    sum = 32'h811C_9DC5;
    for (int unsigned off = 0; off < PTCM_SIZE; off += 4) begin
      sum = (sum * 32'h0100_0193) ^ smg_dpi_tcm_word(off);
    end
    for (word_t a = DMEM_BASE; a < DMEM_BASE + DMEM_SIZE; a += 4) begin
      sum = (sum * 32'h0100_0193) ^ smg_dpi_dmem_word(a);
    end
    for (word_t a = 32'h2000_0000; a < 32'h2000_4000; a += 4) begin
      sum = (sum * 32'h0100_0193) ^ smg_dpi_ext_word(a);
    end
    return sum;
  endfunction

  // kind, PC and cycle of every record, so that a comparison of two runs sees a shift of any line
  word_t record_checksum = 32'h811C_9DC5;

  task automatic fold_records();
    forever begin
      @(rec_event);
      record_checksum = (record_checksum * 32'h0100_0193) ^ last_rec.pc;
      record_checksum = (record_checksum * 32'h0100_0193) ^ word_t'(last_rec.cycle);
      record_checksum = (record_checksum * 32'h0100_0193) ^ word_t'(last_rec.kind);
    end
  endtask

  // counters of the halted core; the lines compared across builds hold them
  task automatic report_counters();
    string names[9] = '{
        "CYCLE_LO",
        "CYCLE_HI",
        "LINES",
        "INSTRS",
        "STALL_IL",
        "STALL_WAIT",
        "STALL_FRZ",
        "BANK_DMA",
        "MISPRED"
    };
    string text;
    text = "";
    for (int i = 0; i < 9; i++) begin
      word_t value;
      u_apb.perf(i, value);
      text = {text, $sformatf("%s%s %0d", i == 0 ? "" : ", ", names[i], value)};
    end
    $display("%s: counters at the halt: %s", test_name, text);
  endtask

  // With +axi_vary the AXI memory changes its shape every few hundred cycles: eager (ready with no
  // latency), fast, the usual backpressure, heavy backpressure, slow responses, long latency.
  bit axi_varying = 1'b0;
  int axi_shapes[6];

  task automatic axi_vary();
    axi_varying = 1'b1;
    fork
      while (axi_varying && !stop_request) begin
        int shape;
        shape = $urandom_range(5);
        axi_shapes[shape]++;
        u_axi_mem.slow = 1'b0;
        case (shape)
          0: begin
            u_axi_mem.eager_left = $urandom_range(400, 50);
            u_axi_mem.ready_pct = 100;
            u_axi_mem.latency_max = 0;
          end
          1: begin
            u_axi_mem.ready_pct = 100;
            u_axi_mem.latency_max = 1;
          end
          2: begin
            u_axi_mem.ready_pct = 70;
            u_axi_mem.latency_max = 6;
          end
          3: begin
            u_axi_mem.ready_pct = $urandom_range(40, 15);
            u_axi_mem.latency_max = 3;
          end
          4: begin
            u_axi_mem.ready_pct = 50;
            u_axi_mem.slow = 1'b1;
          end
          default: begin
            u_axi_mem.ready_pct = 90;
            u_axi_mem.latency_max = 30;
          end
        endcase
        repeat ($urandom_range(1500, 100)) @(posedge clk);
      end
    join_none
  endtask

  // the data cache's hits and misses as the model served them, and the refill counter of the core
  task automatic report_dcache();
    real hits;
    real misses;
    real stale;
    real transfers;
    void'(smg_dpi_result("dc_hits", hits));
    void'(smg_dpi_result("dc_misses", misses));
    void'(smg_dpi_result("dc_stale", stale));
    void'(smg_dpi_result("bus_checked", transfers));
    $display("%s: data cache %0d hits, %0d misses, %0d of port 1 after a refill of its set by port 0; %0d AXI data transfers checked",
             test_name, longint'(hits), longint'(misses), longint'(stale), longint'(transfers));
    if (DCACHE_EN) check(hits > 0 && misses > 0, "the program hit and missed in the data cache");
    check(transfers > 0, "AXI data transfers were checked against the model");
  endtask

  task automatic run_random();
    int done;
    bit irq_on;
    bit ecc_on;
    irq_on = program_name inside {"random_irq", "random_irq_compat", "random_dcache_irq",
                                  "random_dcache_irq_compat"};
    ecc_on = $test$plusargs("ecc");
    power_on();
    load_program();
    $display("%s: image checksum %08h", test_name, image_checksum());
    u_dma.mode   = $test$plusargs("dma_off") ? DMA_OFF : DMA_RANDOM;
    u_dma.tcm_on = tcm_window_free() && !$test$plusargs("no_dma_tcm");
    void'($value$plusargs("dma_err=%d", u_dma.err_pct));
    u_axi_mem.ready_pct = 70;
    u_axi_mem.latency_max = 6;
    u_irq.random_on = irq_on;
    if (ecc_on) u_apb.set_halt_on_reset(1'b1);
    fork
      fold_records();
    join_none
    release_core();
    if (ecc_on) ecc_random_start();
    if ($test$plusargs("axi_vary")) axi_vary();
    wait_done(done);
    axi_varying = 1'b0;
    ecc_flipping = 1'b0;
    if (ecc_on) $display("%s: %0d bits flipped with EN set", test_name, ecc_flips);
    u_irq.random_on = 1'b0;
    u_dma.drain();
    if (!stop_request) u_dma.sweep();
    end_of_program(done);
    if (halted) report_counters();
    $display("%s: record checksum %08h", test_name, record_checksum);
    if ($test$plusargs("axi_vary")) begin
      $display("%s: AXI shapes eager %0d, fast %0d, usual %0d, backpressure %0d, slow %0d, long %0d",
               test_name, axi_shapes[0], axi_shapes[1], axi_shapes[2], axi_shapes[3], axi_shapes[4],
               axi_shapes[5]);
    end
    if (program_name.substr(0, 12) == "random_dcache") report_dcache();
    check(u_dma.beats_checked > 0, "DMA traffic ran alongside the program");
    if (irq_on) check(interrupts > 0, "interrupts were taken");
  endtask

  // one kernel run between a halt on reset and a breakpoint at the end line
  task automatic kernel_run(input bit fp32, output longint unsigned cycles,
                            output longint unsigned ops);
    bit ok;
    word_t ops0;
    word_t ops1;
    longint unsigned c0;
    longint unsigned c1;
    word_t stop_pc;
    stop_pc = end_pc();
    check(stop_pc != 0, "the program has an end line");
    u_apb.set_halt_on_reset(1'b1);
    release_core();
    wait_halted(200, ok);
    check(ok, "core halts on reset");
    expect_reason(HALT_RESET);
    u_apb.write(DBG_BPADDR0, stop_pc);
    u_apb.write(DBG_BPCTRL, 32'h1);
    u_apb.cycles(c0);
    u_apb.perf(fp32 ? 9 : 10, ops0);
    resume_core();
    wait_halted(int'(max_cycles), ok);
    check(ok, "core halts at the end line");
    expect_reason(HALT_BREAK);
    u_apb.cycles(c1);
    u_apb.perf(fp32 ? 9 : 10, ops1);
    cycles = c1 - c0;
    ops = longint'(ops1 - ops0);
    compare_memory();
    u_apb.write(DBG_BPCTRL, 32'h0);
    u_apb.set_halt_on_reset(1'b0);
  endtask

  // inputs and outputs as the core left them, for the NumPy check
  task automatic dump_fir(bit fp32);
    string path;
    real taps;
    real samples;
    real x_addr;
    real h_addr;
    real y_addr;
    int fd;
    int step;
    if (!$value$plusargs("fir_dump=%s", path)) return;
    if (smg_dpi_result(
            "taps", taps
        ) != 0 || smg_dpi_result(
            "samples", samples
        ) != 0 || smg_dpi_result(
            "x_addr", x_addr
        ) != 0 || smg_dpi_result(
            "h_addr", h_addr
        ) != 0 || smg_dpi_result(
            "y_addr", y_addr
        ) != 0) begin
      note_fail("the model does not report the FIR layout (taps, samples, x_addr, h_addr, y_addr)");
      return;
    end
    fd = $fopen(path, "w");
    check(fd != 0, $sformatf("%s opens", path));
    if (fd == 0) return;
    step = fp32 ? 4 : 2;
    $fdisplay(fd, "# generated by tb_top from the core's data memory");
    $fdisplay(fd, "%s %0d %0d", fp32 ? "fp32" : "q15", int'(taps), int'(samples));
    for (int t = 0; t < int'(taps); t++)
      $fdisplay(fd, "h %08h", dmem_peek(word_t'(h_addr) + 4 * t));
    for (int i = 0; i < int'(samples) + int'(taps) - 1; i++)
      $fdisplay(fd, "x %08h", dmem_half(word_t'(x_addr), step, i));
    for (int i = 0; i < int'(samples); i++)
      $fdisplay(fd, "y %08h", dmem_half(word_t'(y_addr), step, i));
    $fclose(fd);
  endtask

  function automatic word_t dmem_half(word_t base, int step, int i);
    word_t a;
    a = base + step * i;
    if (step == 4) return dmem_peek(a);
    return (dmem_peek({a[31:2], 2'b00}) >> (8 * a[1:0])) & 32'hFFFF;
  endfunction

  task automatic report_fir(bit fp32, longint unsigned cycles, longint unsigned ops);
    real eff;
    real target;
    real value;
    int  peak;
    peak = fp32 ? 8 : 16;
    target = fp32 ? FirFp32Target : FirQ15Target;
    eff = cycles == 0 ? 0.0 : real'(ops) / (real'(peak) * real'(cycles));
    if (smg_dpi_result("useful_ops", value) == 0) begin
      $display("%s: kernel useful operations %0d, counted by the core %0d", test_name,
               longint'(value), ops);
    end
    $display(
        "%s: %0d cycles, %0d %s lane operations, efficiency %0.2f%% of %0d a cycle, target %0.0f%% %s",
        test_name, cycles, ops, fp32 ? "FMA" : "MAC", 100.0 * eff, peak, 100.0 * target,
        eff >= target ? "MET" : "MISSED");
    check(ops > 0, "the core counted lane operations");
    check(eff >= target, $sformatf(
          "efficiency %0.2f%% reaches the target of %0.0f%%", 100.0 * eff, 100.0 * target));
  endtask

  task automatic fir_model_checks(bit fp32);
    real err;
    real bound;
    real exact;
    bit  known;
    if (fp32) begin
      known = smg_dpi_result("fir_max_rel_err", err) == 0 &&
          smg_dpi_result("fir_bound", bound) == 0;
      if (known) begin
        $display("%s: largest relative error %g against the double-precision reference, bound %g",
                 test_name, err, bound);
      end
      check(known && err <= bound, "the model reports the FIR output within the stated bound");
    end else begin
      known = smg_dpi_result("fir_exact_mismatches", exact) == 0;
      if (known)
        $display("%s: %0d outputs differ from the exact reference", test_name, int'(exact));
      check(known && exact == 0, "the model reports the 16-bit FIR output exact");
    end
  endtask

  task automatic run_fir(bit fp32, bit with_dma);
    longint unsigned cycles_quiet;
    longint unsigned cycles_dma;
    longint unsigned ops;
    word_t bank_dma;
    longint beats;
    int done;
    power_on();
    load_program();
    kernel_run(fp32, cycles_quiet, ops);
    dump_fir(fp32);
    report_fir(fp32, cycles_quiet, ops);
    resume_core();
    wait_done(done);
    end_of_program(done);
    fir_model_checks(fp32);
    if (!with_dma) return;

    // again from reset, with DMA writing 32 bytes a cycle into bank 3
    at_random_phase();
    rst_n = 1'b0;
    lockstep_on = 1'b0;
    repeat (4) @(posedge clk);
    load_program();
    u_dma.mode = DMA_STREAM;
    u_dma.stream_lo = DMA_WIN_LO;
    u_dma.stream_hi = DMA_WIN_HI;
    beats = u_dma.w_beats;
    kernel_run(fp32, cycles_dma, ops);
    beats = u_dma.w_beats - beats;
    u_apb.perf(7, bank_dma);
    resume_core();
    wait_done(done);
    u_dma.drain();
    end_of_program(done);
    begin
      real slowdown;
      slowdown = real'(cycles_dma) / real'(cycles_quiet) - 1.0;
      $display("%s: %0d cycles with DMA streaming, %0d without, slowdown %0.2f%%, limit %0.0f%% %s",
               test_name, cycles_dma, cycles_quiet, 100.0 * slowdown, 100.0 * DmaSlowdownMax,
               slowdown <= DmaSlowdownMax ? "MET" : "MISSED");
      $display(
          "%s: DMA moved %0d beats of 32 bytes in those %0d cycles (%0.2f a cycle), BANK_DMA %0d",
          test_name, beats, cycles_dma, real'(beats) / real'(cycles_dma), bank_dma);
    end
    check(beats >= cycles_dma * 9 / 10,
          "DMA streamed at least 0.9 beats of 32 bytes a cycle during the FIR");
    check(real'(cycles_dma) <= real'(cycles_quiet) * (1.0 + DmaSlowdownMax),
          "the FIR slowed down by at most the limit with DMA streaming");
  endtask

  // input and output of the FFT as the core left them, for the NumPy check
  task automatic dump_fft();
    string path;
    real points;
    real x_addr;
    real y_addr;
    real imag;
    int fd;
    if (!$value$plusargs("fft_dump=%s", path)) return;
    if (smg_dpi_result(
            "samples", points
        ) != 0 || smg_dpi_result(
            "x_addr", x_addr
        ) != 0 || smg_dpi_result(
            "y_addr", y_addr
        ) != 0 || smg_dpi_result(
            "imag_offset", imag
        ) != 0) begin
      note_fail("the model does not report the FFT layout (samples, x_addr, y_addr, imag_offset)");
      return;
    end
    fd = $fopen(path, "w");
    check(fd != 0, $sformatf("%s opens", path));
    if (fd == 0) return;
    $fdisplay(fd, "# generated by tb_top from the core's data memory");
    $fdisplay(fd, "fft %0d", int'(points));
    for (int i = 0; i < int'(points); i++) begin
      $fdisplay(fd, "x %08h %08h", dmem_peek(word_t'(x_addr) + 4 * i), dmem_peek(
                word_t'(x_addr) + word_t'(imag) + 4 * i));
    end
    for (int i = 0; i < int'(points); i++) begin
      $fdisplay(fd, "y %08h %08h", dmem_peek(word_t'(y_addr) + 4 * i), dmem_peek(
                word_t'(y_addr) + word_t'(imag) + 4 * i));
    end
    $fclose(fd);
  endtask

  // FFT in lockstep; the requirements set no cycle target for it
  task automatic run_fft();
    longint unsigned cycles;
    longint unsigned ops;
    word_t stalls[3];
    word_t mispredicts;
    real useful;
    real err;
    real bound;
    real exact;
    bit known;
    int done;
    power_on();
    load_program();
    kernel_run(1'b1, cycles, ops);
    dump_fft();
    for (int i = 0; i < 3; i++) u_apb.perf(4 + i, stalls[i]);
    u_apb.perf(8, mispredicts);
    known = smg_dpi_result("useful_ops", useful) == 0;
    check(known && ops == longint'(useful), $sformatf(
          "FMA_OPS counted %0d lane operations, the kernel has %0d", ops, longint'(useful)));
    $display("%s: %0d cycles, %0d FMA lane operations, FMA lane utilisation %0.2f%% of 8 a cycle",
             test_name, cycles, ops,
             cycles == 0 ? 0.0 : 100.0 * real'(ops) / (8.0 * real'(cycles)));
    $display("%s: since reset STALL_IL %0d, STALL_WAIT %0d, STALL_FRZ %0d, MISPRED %0d", test_name,
             stalls[0], stalls[1], stalls[2], mispredicts);
    resume_core();
    wait_done(done);
    end_of_program(done);
    known = smg_dpi_result("fft_rel_err", err) == 0 && smg_dpi_result("fft_bound", bound) == 0 &&
        smg_dpi_result("fft_exact_mismatches", exact) == 0;
    if (known) begin
      $display(
          "%s: relative error %g against the long double DFT, bound %g; %0d words differ from the same algorithm in C",
          test_name, err, bound, int'(exact));
    end
    check(known && err <= bound && exact == 0,
          "the model reports the FFT output exact and within the stated bound");
  endtask

  // rst_ni alone, in mid-traffic, at chosen points of the clock period
  task automatic run_reset_core();
    int done;
    int busy_hits;
    realtime phases[5];
    word_t value;
    bit ok;
    phases = '{0.0ns, 0.001ns, Period / 2, Period - 0.001ns, -1.0ns};
    busy_hits = 0;
    program_name = "random_irq";
    power_on();
    load_program();
    u_dma.mode = DMA_RANDOM;
    u_dma.probe_reset = 1'b1;
    u_dma.read_at_release = 1'b1;
    u_axi_mem.ready_pct = 60;
    u_axi_mem.slow = 1'b1;
    u_irq.random_on = 1'b1;
    u_apb.write(DBG_BPADDR0 + 12'h4, 32'h0008_FFF4);
    release_core();
    u_apb.background_on = 1'b1;
    for (int k = 0; k < 5; k++) begin
      repeat ($urandom_range(1500, 200)) @(posedge clk);
      for (int i = 0; i < 4000; i++) begin
        if (u_axi_mem.busy && u_dma.outstanding() > 0 && u_apb.in_access) break;
        @(posedge clk);
      end
      if (u_axi_mem.busy && u_dma.outstanding() > 0 && u_apb.in_access) busy_hits++;
      @(posedge clk);
      if (phases[k] >= 0.0ns) #(phases[k]);
      else at_random_phase();
      rst_n = 1'b0;
      lockstep_on = 1'b0;
      u_apb.background_on = 1'b0;

      // the debug port answers; what needs the core is refused
      repeat (4) @(posedge clk);
      u_apb.status(value);
      check(value[8], $sformatf("DSTATUS %08h shows the core in reset", value));
      u_apb.write(DBG_REGSEL, 32'(DREG_J) | 32'h100);
      u_apb.read(DBG_REGDATA, value, 1'b1);
      u_apb.read(DBG_MEMDATA, value, 1'b1);
      u_apb.read(DBG_BPADDR0 + 12'h4, value);
      check(value == 32'h0008_FFF4, "BPADDR1 keeps its value across a core reset");
      if (k == 3) u_apb.set_halt_on_reset(1'b1);
      load_program();
      repeat ($urandom_range(8, 2)) @(posedge clk);
      release_core();
      u_apb.background_on = 1'b1;
      if (k == 3) begin
        u_apb.background_on = 1'b0;
        wait_halted(400, ok);
        check(ok, "core halts on reset with HALT_ON_RESET");
        expect_reason(HALT_RESET);
        u_apb.read(DBG_DPC, value);
        check(value == boot_addr, $sformatf(
              "DPC %08h after a reset, expected the boot address", value));
        u_apb.set_halt_on_reset(1'b0);
        resume_core();
        u_apb.background_on = 1'b1;
      end
    end
    wait_done(done);
    u_apb.background_on = 1'b0;
    u_irq.random_on = 1'b0;
    u_dma.drain();
    if (!stop_request) u_dma.sweep();
    end_of_program(done);
    check(busy_hits > 0, $sformatf(
          "a reset met both AXI ports and an APB access busy (%0d of 5)", busy_hits));
    check(u_dma.release_read_seen && u_dma.release_read_ok,
          "the DMA read presented in the first cycle after reset is answered with its data");
  endtask

  // dbg_rst_ni alone: a running core goes on, a halted one resumes at DPC
  task automatic run_reset_dbg();
    int done;
    word_t value;
    word_t dpc;
    word_t dlevel;
    bit ok;
    longint halts_before;
    realtime phases[4];
    phases = '{0.0ns, 0.001ns, Period / 2, -1.0ns};
    program_name = "random";
    power_on();
    load_program();
    u_dma.mode = DMA_RANDOM;
    u_axi_mem.ready_pct = 70;
    release_core();
    for (int k = 0; k < 4; k++) begin
      repeat ($urandom_range(800, 100)) @(posedge clk);
      u_apb.write(DBG_BPADDR0 + 12'hC, 32'h0008_FFF0);
      u_apb.write(DBG_BPCTRL, 32'h8);
      u_apb.set_halt_on_reset(1'b1);
      halts_before = halts;
      fork
        u_apb.read(DBG_STATUS, value);
      join_none
      wait (u_apb.in_access);
      if (phases[k] >= 0.0ns) #(phases[k]);
      else at_random_phase();
      dbg_rst_n = 1'b0;
      wait fork;

      // an access phase held through the reset is never completed
      u_apb.req_q = '{psel: 1'b1, penable: 1'b1, pwrite: 1'b0, paddr: DBG_STATUS, pwdata: '0};
      for (int i = 0; i < 5; i++) begin
        @(posedge clk);
        check(apb_rsp.pready !== 1'b1, "APB refuses transfers during the debug reset");
      end
      u_apb.req_q = '0;
      at_random_phase();
      dbg_rst_n = 1'b1;
      u_apb.halt_on_reset = 1'b0;
      u_apb.read(DBG_BPCTRL, value);
      check(value == 0, "debug reset clears the breakpoint enables");
      u_apb.read(DBG_CTRL, value);
      check(value[3] == 1'b0, "debug reset clears HALT_ON_RESET");
      check(halts == halts_before && !halted,
            "a debug reset alone leaves the running core undisturbed");
    end

    // halted, then a debug reset alone resumes at DPC
    u_apb.halt(ok);
    u_apb.read(DBG_DPC, dpc);
    u_apb.read(DBG_DLEVEL, dlevel);
    at_random_phase();
    dbg_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    at_random_phase();
    dbg_rst_n = 1'b1;
    @(rec_event);
    check(last_rec.pc == dpc, $sformatf(
          "after the debug reset the core resumes at %08h, DPC %08h", last_rec.pc, dpc));
    wait_done(done);
    u_dma.drain();
    if (!stop_request) u_dma.sweep();
    end_of_program(done);
  endtask

  // each reset alone on the build with the cache, at chosen traffic, then a new program in lockstep

  typedef enum int {
    INFLIGHT_REFILL,
    INFLIGHT_UNCACHED,
    INFLIGHT_DMA
  } inflight_e;

  function automatic bit inflight(inflight_e kind);
    case (kind)
      INFLIGHT_REFILL: return u_axi_mem.outstanding_rd[0] > 0;
      INFLIGHT_UNCACHED: return u_axi_mem.outstanding_rd[1] + u_axi_mem.outstanding_wr > 0;
      default: return u_dma.outstanding() >= 2;
    endcase
  endfunction

  // bank 3, where DMA writes, to show that no write from before a reset lands later
  logic [ROW_W-1:0] bank3_snap[2*HB_ROWS];

  function automatic void bank3_save();
    for (int r = 0; r < 2 * HB_ROWS; r++) bank3_snap[r] = hb_peek(6 + r / HB_ROWS, r % HB_ROWS);
  endfunction

  function automatic int bank3_changes();
    int n;
    n = 0;
    for (int r = 0; r < 2 * HB_ROWS; r++) begin
      if (hb_peek(6 + r / HB_ROWS, r % HB_ROWS) !== bank3_snap[r]) n++;
    end
    return n;
  endfunction

  // rst_ni alone with the given traffic in flight; the next program has another seed, so a line or
  // access kept from before the reset shows in the lockstep
  task automatic core_reset_in_flight(inflight_e kind, output bit met);
    word_t value;
    bit err;
    int writes_before;
    met = 1'b0;
    for (int i = 0; i < 20000 && !met && !stop_request; i++) begin
      @(posedge clk);
      met = inflight(kind);
    end
    at_random_phase();
    rst_n = 1'b0;
    lockstep_on = 1'b0;
    u_apb.background_on = 1'b0;
    writes_before = u_dma.wr_q.size();
    u_dma.mode = DMA_OFF;

    // a write taken before the reset may still land up to the second edge, when the core clears
    repeat (2) @(posedge clk);
    #1ps;
    bank3_save();

    // the debug port answers and keeps its settings; what needs the core is refused
    repeat (4) @(posedge clk);
    u_apb.status(value);
    check(value[8], $sformatf("DSTATUS %08h shows the core in reset", value));
    u_apb.write(DBG_REGSEL, 32'(DREG_X) | 32'h500);
    u_apb.read(DBG_REGDATA, value, 1'b1);
    u_apb.mem_read(32'h0000_1000, value, 1'b1);
    u_apb.read(DBG_PERF0, value, 1'b1);
    u_apb.write(DBG_CTRL, 32'h1, 1'b1);
    u_apb.read(DBG_BPADDR0 + 12'h4, value);
    check(value == 32'h0008_FFF4, "BPADDR1 keeps its value across a core reset");

    check(bank3_changes() == 0, "no DMA write lands in data memory after the second edge of the core reset");

    seed += 100;
    load_program();
    bank3_save();
    repeat ($urandom_range(6, 2)) @(posedge clk);

    // every port busy in the first cycle after the release
    fork
      begin
        word_t rdata;
        u_apb.transfer(1'b1, DBG_CTRL, 32'h1, rdata, err);
      end
      release_core();
    join_none
    wait (rst_n);
    @(posedge clk);
    #1ps;
    check(apb_req.psel && !apb_req.penable,
          "an APB transfer starts in the first cycle after rst_ni");
    check(axi_s_req.ar_valid, "a DMA read is presented in the first cycle after rst_ni");
    check(axi_m_rsp.ar_ready && axi_m_rsp.aw_ready && axi_m_rsp.w_ready,
          "the AXI memory is ready in the first cycle after rst_ni");
    wait fork;

    // the halt request of the first cycle may be refused or honoured; the model follows either way
    repeat (40) @(posedge clk);
    $display("%s: halt request in the first cycle after rst_ni: %s", test_name,
             err ? "refused" : halted ? "honoured" : "accepted, no halt yet");
    check(bank3_changes() == 0, $sformatf(
          "no DMA write from before the reset (%0d outstanding) lands after it", writes_before));
    u_dma.mode = DMA_RANDOM;
    if (halted) resume_core();
    u_apb.background_on = 1'b1;
  endtask

  // dbg_rst_ni alone: APB held in its access phase is never answered, settings clear, the core runs
  // on or resumes at DPC, and DMA and the AXI master go on; a held AXI response, a DMA access and an
  // APB transfer meet the first cycle after the release
  task automatic debug_reset_alone(bit while_halted);
    word_t value;
    word_t dpc;
    longint halts_before;
    longint dma_before;
    longint master_before;
    bit ok;
    bit read_pending;
    rec_note_t first;
    u_apb.write(DBG_BPADDR0 + 12'h8, 32'h0008_FFF8);
    u_apb.write(DBG_BPCTRL, 32'h4);
    u_apb.write(DBG_WP0LO, 32'h0003_F000);
    u_apb.write(DBG_WP0HI, 32'h0003_F0FF);
    u_apb.write(DBG_WPCTRL, 32'hF);
    u_apb.set_halt_on_reset(1'b1);
    if (while_halted) begin
      u_apb.halt(ok);
      u_apb.read(DBG_DPC, dpc);
    end
    // responses wait from here, so the next read stays outstanding through the reset
    u_axi_mem.hold = 1'b1;
    read_pending   = while_halted;
    for (int i = 0; i < 20000 && !read_pending && !stop_request; i++) begin
      @(posedge clk);
      read_pending = u_axi_mem.busy;
    end
    check(read_pending, "an AXI master transaction was outstanding at the debug reset");
    u_dma.issue_pct = 100;
    halts_before = halts;
    dma_before = u_dma.beats_checked + u_dma.w_beats;
    fork
      u_apb.read(DBG_STATUS, value);
    join_none
    wait (u_apb.in_access);
    at_random_phase();
    dbg_rst_n = 1'b0;
    wait fork;
    @(posedge clk);

    // an access phase held through the reset is never completed
    u_apb.req_q = '{psel: 1'b1, penable: 1'b1, pwrite: 1'b0, paddr: DBG_STATUS, pwdata: '0};
    for (int i = 0; i < 6; i++) begin
      @(posedge clk);
      check(apb_rsp.pready !== 1'b1, "APB refuses transfers during the debug reset");
    end
    u_apb.req_q = '0;
    at_random_phase();
    master_before = u_axi_mem.reads_done + u_axi_mem.writes_done;
    fork
      next_record(first);
    join_none
    dbg_rst_n = 1'b1;
    u_apb.halt_on_reset = 1'b0;
    u_axi_mem.hold = 1'b0;
    fork
      u_apb.read(DBG_BPCTRL, value);
    join_none
    @(posedge clk);
    #1ps;
    check(apb_req.psel && !apb_req.penable,
          "an APB transfer starts in the first cycle after dbg_rst_ni");
    check(
        axi_s_req.ar_valid || axi_s_req.aw_valid || axi_s_req.w_valid || axi_s_rsp.r_valid ||
              axi_s_rsp.b_valid,
        "a DMA transfer is under way in the first cycle after dbg_rst_ni");
    check(while_halted || axi_m_rsp.r_valid || axi_m_rsp.b_valid,
          "a held AXI master response is presented in the first cycle after dbg_rst_ni");
    wait fork;
    u_dma.issue_pct = 30;
    check(value == 0, "the debug reset clears the breakpoint enables");
    u_apb.read(DBG_WPCTRL, value);
    check(value == 0, "the debug reset clears the watchpoints");
    u_apb.read(DBG_CTRL, value);
    check(value[3] == 1'b0, "the debug reset clears HALT_ON_RESET");
    check(u_dma.beats_checked + u_dma.w_beats > dma_before, "DMA went on through the debug reset");
    if (while_halted) begin
      for (int i = 0; i < 100 && halted; i++) @(posedge clk);
      check(!halted, "the debug reset resumes the halted core");
      wait fork;
      check(first.pc == dpc, $sformatf(
            "after the debug reset the core resumes at %08h, DPC %08h", first.pc, dpc));
    end else begin
      repeat (20) @(posedge clk);
      check(u_axi_mem.reads_done + u_axi_mem.writes_done > master_before,
            "the held AXI master transaction completed");
      check(halts == halts_before && !halted,
            "a debug reset alone leaves the running core undisturbed");
    end
  endtask

  task automatic run_reset_full();
    int done;
    bit met  [3];
    program_name = "random_long";
    power_on();
    load_program();
    u_dma.mode = DMA_RANDOM;
    u_dma.probe_reset = 1'b1;
    u_dma.read_at_release = 1'b1;
    u_axi_mem.ready_pct = 60;
    u_axi_mem.slow = 1'b1;
    u_axi_mem.eager_cycles = 40;
    u_apb.write(DBG_BPADDR0 + 12'h4, 32'h0008_FFF4);
    release_core();
    u_apb.background_on = 1'b1;
    for (int k = 0; k < 3 && !stop_request; k++) begin
      repeat ($urandom_range(1200, 200)) @(posedge clk);
      core_reset_in_flight(inflight_e'(k), met[k]);
      $display("%s: rst_ni with %s in flight: %s", test_name,
               k == 0 ? "a refill" : k == 1 ? "an uncached access" : "DMA bursts",
               met[k] ? "met" : "not met");
    end
    check(met[0] && met[1] && met[2],
          "a core reset met a refill, an uncached access and DMA bursts in flight");
    u_axi_mem.slow = 1'b0;
    for (int k = 0; k < 2 && !stop_request; k++) begin
      repeat ($urandom_range(800, 100)) @(posedge clk);
      u_apb.background_on = 1'b0;
      debug_reset_alone(k == 1);
      u_apb.background_on = 1'b1;
    end
    u_apb.background_on = 1'b0;
    wait_done(done);
    u_dma.drain();
    if (!stop_request) u_dma.sweep();
    end_of_program(done);
    check(u_dma.release_read_seen && u_dma.release_read_ok,
          "the DMA read presented in the first cycle after reset is answered with its data");
  endtask

  // random debug: breakpoints, ranged watchpoints, steps and debug accesses on a random program

  localparam word_t EvecPc = 32'h0008_0040;
  localparam word_t ExtDataBase = 32'h4000_0000;
  localparam int DebugRounds = 16;

  word_t recent_pcs[$];
  int pair1_accesses = 0;
  int refused_files = 0;

  function automatic word_t pick_recent_pc();
    if (recent_pcs.size() == 0) return boot_addr;
    return recent_pcs[$urandom_range(recent_pcs.size()-1)];
  endfunction

  // a recent data address the model can predict: data memory outside bank 3, or external data
  function automatic word_t pick_data_addr();
    for (int t = 0; t < 8; t++) begin
      word_t a;
      a = smg_dpi_recent_access($urandom_range(63));
      a = {a[31:2], 2'b00};
      if (in_dmem(a) && (a < DMA_WIN_LO || a >= DMA_WIN_HI) && a != PassAddr) return a;
      if (a >= ExtDataBase && a < ExtDataBase + 32'h1000) return a;
    end
    return 32'h0000_1000 + 4 * $urandom_range(16'h3FFF);
  endfunction

  task automatic wait_halt_record(longint halts_before, int timeout, output bit ok);
    ok = 1'b0;
    for (int i = 0; i < timeout && !ok && !stop_request; i++) begin
      @(posedge clk);
      ok = halts > halts_before;
    end
    for (int i = 0; i < 20 && ok && !halted; i++) @(posedge clk);
    ok = ok && halted;
  endtask

  // REGSEL files beyond the two-block build's
  localparam int DregZ = 8;
  localparam int DregW = 9;
  localparam int DregZa = 10;
  localparam int DregWa = 11;

  // the register files of this build, with or without the system registers
  function automatic int pick_file(bit with_sys);
    int files[$];
    files = '{DREG_X, DREG_Y, DREG_J, DREG_K, DREG_BL, DREG_XA, DREG_YA};
    if (BLOCKS == 4) begin
      files.push_back(DregZ);
      files.push_back(DregW);
      files.push_back(DregZa);
      files.push_back(DregWa);
    end
    if (with_sys) files.push_back(DREG_SYS);
    return files[$urandom_range(files.size()-1)];
  endfunction

  function automatic int pick_index(int file);
    case (file)
      DREG_X, DREG_Y, DregZ, DregW: return $urandom_range(63);
      DREG_XA, DREG_YA, DregZa, DregWa: return $urandom_range(15);
      DREG_SYS: return $urandom_range(1) ? $urandom_range(8'h25) : 8'h40 + $urandom_range(10);
      default: return $urandom_range(31);
    endcase
  endfunction

  task automatic debug_registers();
    for (int i = 0; i < 6; i++) begin
      int file;
      word_t value;
      file = pick_file(1'b1);
      if (file >= DregZ) pair1_accesses++;
      u_apb.reg_read(file, pick_index(file), value);
    end

    // a write is read back, then the original value goes back so the program keeps its path
    for (int i = 0; i < 2; i++) begin
      int file;
      int index;
      word_t original;
      word_t value;
      file  = pick_file(1'b0);
      index = pick_index(file);
      if (file >= DregZ) pair1_accesses++;
      u_apb.reg_read(file, index, original);
      u_apb.reg_write(file, index, $urandom());
      u_apb.reg_read(file, index, value);
      u_apb.reg_write(file, index, original);
    end
    begin
      word_t original;
      word_t value;
      u_apb.reg_read(DREG_SYS, 8'h09, original);
      u_apb.reg_write(DREG_SYS, 8'h09, $urandom());
      u_apb.reg_read(DREG_SYS, 8'h09, value);
      u_apb.reg_write(DREG_SYS, 8'h09, original);
    end
  endtask

  // A file the build lacks (8 to 15 on two blocks, 12 to 15 on four) ends REGDATA with PSLVERR.
  // The registers that the file number would reach with bit 3 or bit 2 ignored are read before
  // and after, and must not change.
  task automatic debug_refused_file();
    int file;
    int index;
    int aliases[$];
    word_t previous[$];
    word_t value;
    file = BLOCKS == 4 ? 12 + $urandom_range(3) : 8 + $urandom_range(7);
    aliases.push_back(file - 8);
    if (BLOCKS == 4) aliases.push_back(file - 4);
    case (file - 8)
      DREG_SYS: index = 8'h09;
      DREG_XA, DREG_YA: index = $urandom_range(15);
      DREG_X, DREG_Y: index = $urandom_range(63);
      default: index = $urandom_range(31);
    endcase
    foreach (aliases[a]) begin
      u_apb.reg_read(aliases[a], index, value);
      previous.push_back(value);
    end
    u_apb.write(DBG_REGSEL, word_t'(file) | (word_t'(index) << 8));
    u_apb.read(DBG_REGDATA, value, 1'b1);
    u_apb.write(DBG_REGDATA, ~previous[0], 1'b1);
    u_apb.read(DBG_REGSEL, value);
    check(value[3:0] == 4'(file) && value[15:8] == 8'(index), $sformatf(
          "REGSEL reads %08h after file %0d index %0d was written", value, file, index));
    foreach (aliases[a]) begin
      u_apb.reg_read(aliases[a], index, value);
      check(value == previous[a], $sformatf(
            "file %0d register %0d reads %08h after a refused write to file %0d, %08h before",
            aliases[a],
            index,
            value,
            file,
            previous[a]
            ));
    end
    refused_files++;
  endtask

  task automatic debug_memory(word_t tcm_free);
    word_t value;
    word_t original;
    word_t a;
    for (int i = 0; i < 3; i++) begin
      a = pick_data_addr();
      u_apb.mem_read(a, value);
    end
    a = pick_data_addr();
    u_apb.mem_read(a, original);
    u_apb.mem_write(a, $urandom());
    u_apb.mem_read(a, value);
    u_apb.mem_write(a, original);
    a = ExtDataBase + 4 * $urandom_range(1023);
    u_apb.mem_read(a, original);
    u_apb.mem_write(a, $urandom());
    u_apb.mem_read(a, value);
    u_apb.mem_write(a, original);
    u_apb.mem_read(pick_recent_pc(), value);
    if (tcm_free != 0) begin
      u_apb.mem_write(tcm_free, $urandom());
      u_apb.mem_read(tcm_free, value);
    end
    u_apb.mem_read(32'hE000_0000 + 4 * $urandom_range(255), value, 1'b1);
  endtask

  // breakpoints on lines that ran lately, watchpoints around data that was accessed lately; a
  // fault-mode watchpoint comes with a breakpoint on the exception vector so its fault can be undone
  task automatic debug_arm(output bit fault_armed);
    word_t enables;
    word_t control;
    enables = '0;
    fault_armed = 1'b0;
    for (int b = 0; b < 3; b++) begin
      u_apb.write(DBG_BPADDR0 + 12'(4 * b), pick_recent_pc());
      if ($urandom_range(99) < 40) enables[b] = 1'b1;
    end
    control = '0;
    for (int w = 0; w < 2; w++) begin
      word_t a;
      word_t lo;
      if ($urandom_range(99) < 50) continue;
      a  = pick_data_addr();
      lo = a - 4 * $urandom_range(8);
      u_apb.write(w == 0 ? DBG_WP0LO : DBG_WP1LO, lo);
      u_apb.write(w == 0 ? DBG_WP0HI : DBG_WP1HI, a + $urandom_range(64));
      control[4*w+:4] = {$urandom_range(99) < 70, 2'($urandom_range(2) + 1), 1'b1};
      if (!control[4*w+3]) fault_armed = 1'b1;
    end
    if (fault_armed) begin
      u_apb.write(DBG_BPADDR0 + 12'hC, EvecPc);
      enables[3] = 1'b1;
    end
    u_apb.write(DBG_BPCTRL, enables);
    u_apb.write(DBG_WPCTRL, control);
  endtask

  // accesses the register map refuses or ignores; the model predicts each answer
  task automatic debug_port_rules();
    logic [APB_AW-1:0] unlisted[4];
    word_t value;
    unlisted = '{12'h024, 12'h044, 12'h070, 12'h0B0};
    u_apb.read(unlisted[$urandom_range(3)], value, 1'b1);
    u_apb.write(unlisted[$urandom_range(3)], $urandom(), 1'b1);
    u_apb.write(DBG_STATUS, $urandom(), 1'b1);
    u_apb.write(DBG_DLEVEL, $urandom(), 1'b1);
    u_apb.write(DBG_PERF0 + 12'(4 * $urandom_range(PERF_NUM - 1)), $urandom(), 1'b1);
    u_apb.ctrl(32'h1);
    u_apb.write(DBG_MEMADDR, 32'h0000_2000 + $urandom_range(3));
    u_apb.read(DBG_MEMADDR, value);
    u_apb.write(DBG_REGSEL, 32'(DREG_J) | 32'h300);
    u_apb.read(DBG_REGSEL, value);
  endtask

  // a watchpoint fault entered the exception handler, by a breakpoint on its vector or by a step:
  // retry the line without the watchpoint
  task automatic undo_watch_fault(output bit undone);
    word_t dpc;
    word_t cause;
    word_t epc;
    word_t status;
    undone = 1'b0;
    u_apb.read(DBG_DPC, dpc);
    if (dpc != EvecPc) return;
    u_apb.reg_read(DREG_SYS, 8'h04, cause);
    if (cause[3:0] != 4'(EXC_WATCH)) return;
    u_apb.reg_read(DREG_SYS, 8'h03, epc);
    u_apb.reg_read(DREG_SYS, 8'h00, status);
    u_apb.reg_write(DREG_SYS, 8'h00, status & ~32'h2);
    u_apb.write(DBG_WPCTRL, 32'h0);
    u_apb.write(DBG_DPC, epc);
    undone = 1'b1;
  endtask

  task automatic run_random_debug();
    int done;
    bit ok;
    bit fault_armed;
    bit undone;
    word_t value;
    word_t dpc;
    word_t status;
    word_t tcm_free;
    int halted_by[8];
    int steps;
    int undo_count;
    program_name = test_name == "random_debug_irq" ? "random_irq" : "random";
    power_on();
    load_program();
    tcm_free = end_pc() + 32'h100;
    if (tcm_free >= DMA_TCM_LO || tcm_free < PTCM_BASE + 32'h100) tcm_free = '0;
    u_dma.mode = DMA_RANDOM;
    u_dma.tcm_on = tcm_window_free();
    u_axi_mem.ready_pct = 70;
    u_axi_mem.latency_max = 6;
    halted_by = '{default: 0};
    steps = 0;
    undo_count = 0;
    fork
      forever begin
        @(rec_event);
        if (last_rec.kind == REC_COMMIT) begin
          recent_pcs.push_back(last_rec.pc);
          if (recent_pcs.size() > 256) void'(recent_pcs.pop_front());
        end
      end
    join_none
    u_irq.random_on = program_name == "random_irq";
    release_core();
    for (int round = 0; round < DebugRounds && !stop_request; round++) begin
      for (int i = $urandom_range(400, 30); i > 0 && !halted; i--) @(posedge clk);
      u_apb.halt(ok);
      if (!ok || stop_request) break;
      u_apb.status(status);
      halted_by[status[3:1]]++;
      u_apb.read(DBG_DPC, dpc);
      u_apb.read(DBG_DLEVEL, value);
      undo_watch_fault(undone);
      if (undone) undo_count++;
      debug_registers();
      if ($urandom_range(2) == 0) debug_refused_file();
      debug_memory(tcm_free);
      debug_arm(fault_armed);
      debug_port_rules();
      for (int k = $urandom_range(3); k > 0 && !stop_request; k--) begin
        longint halts_before;
        halts_before = halts;
        if ($urandom_range(1)) u_apb.step();
        else u_apb.ctrl(32'h6);
        wait_halt_record(halts_before, 2000, ok);
        check(ok, "the core halts again after a step");
        if (ok) u_apb.read(DBG_DLEVEL, value);
        steps++;
        undo_watch_fault(undone);
        if (undone) undo_count++;
      end
      resume_core();
      if ($urandom_range(3) == 0) u_apb.ctrl($urandom_range(1) ? 32'h2 : 32'h4);
    end

    // the rest of the program runs free
    u_apb.halt(ok);
    u_apb.write(DBG_BPCTRL, 32'h0);
    u_apb.write(DBG_WPCTRL, 32'h0);
    undo_watch_fault(undone);
    resume_core();
    wait_done(done);
    u_irq.random_on = 1'b0;
    u_dma.drain();
    if (!stop_request) u_dma.sweep();
    end_of_program(done);
    $display(
        "%s: halts by request %0d, step %0d, breakpoint %0d, watchpoint %0d; %0d steps, %0d watchpoint faults undone, %0d APB transfers checked by the model",
        test_name, halted_by[HALT_REQ], halted_by[HALT_STEP], halted_by[HALT_BREAK],
        halted_by[HALT_WATCH], steps, undo_count, u_apb.model_checked);
    $display("%s: %0d accesses to Z, W, ZA and WA, %0d refused files tried", test_name,
             pair1_accesses, refused_files);
    check(halted_by[HALT_BREAK] + halted_by[HALT_WATCH] > 0,
          "a breakpoint or watchpoint stopped the core at least once");
    check(refused_files > 0, "a REGDATA access to a missing file was tried");
    if (BLOCKS == 4) check(pair1_accesses > 0, "the debugger reached Z, W, ZA or WA");
  endtask

  // directed cases

  function automatic word_t vector(int src);
    return IvBase + 16 * src;
  endfunction

  localparam longint PeriodPs = longint'(Period / 1ps);
  localparam int RegCycleRef = 10;
  localparam int RegCycleHandler = 12;
  // an MFS reads its register at commit in E4, three stages after E1
  localparam int MfsStagesAfterE1 = 3;

  function automatic longint to_ps(realtime t);
    return longint'(t / 1ps);
  endfunction

  // latency at issue in CYCLE_LO terms. A record is valid in the cycle in which its line commits,
  // the cycle whose CYCLE_LO an MFS reads, so the reference read (J10) gives the counter value of
  // every later cycle. The handler's first line reads CYCLE_LO into J12 in E4, three cycles after
  // it issued into E1.
  task automatic measure_irq(int src, output int issue_cycles, output real commit_based);
    longint ref_start;
    longint rise_offset;
    longint ref_writes;
    word_t  rise_count;
    word_t  issue_count;
    ref_writes = j_writes[RegCycleHandler];
    fork
      u_irq.drive(src, 1'b1);
      forever begin
        @(rec_event);
        if (last_rec.kind == REC_COMMIT && last_rec.pc == vector(src)) break;
      end
    join
    check(j_writes[RegCycleHandler] == ref_writes + 1, "the handler's first line read CYCLE_LO");
    ref_start = to_ps(j_time[RegCycleRef]) - PeriodPs;
    rise_offset = (to_ps(u_irq.change_time) - ref_start) / PeriodPs;
    rise_count = j_value[RegCycleRef] + word_t'(rise_offset);
    issue_count = j_value[RegCycleHandler] - MfsStagesAfterE1;
    issue_cycles = int'(issue_count - rise_count);
    check(j_value[RegCycleHandler] - j_value[RegCycleRef] == word_t'((to_ps(j_time[RegCycleHandler]
          ) - to_ps(j_time[RegCycleRef])) / PeriodPs), $sformatf(
          "CYCLE_LO advanced by %0d between the two reads, %0d cycles apart",
          j_value[RegCycleHandler] - j_value[RegCycleRef],
          (to_ps(
              j_time[RegCycleHandler]
          ) - to_ps(
              j_time[RegCycleRef]
          )) / PeriodPs
          ));
    commit_based = (j_time[RegCycleHandler] - u_irq.change_time) / Period - 4.0;
    $display("%s: source %0d rose in the cycle of CYCLE_LO %0d, handler issued at %0d", test_name,
             src, rise_count, issue_count);
  endtask

  // eight entries at random points of a loop, then three from IDLE
  task automatic case_irq_latency();
    int issue;
    int worst[2];
    real commit_based;
    real commit_worst[2];
    string where[2];
    where = '{"running", "IDLE"};
    worst = '{0, 0};
    commit_worst = '{0.0, 0.0};
    wait (mark == 1);
    for (int n = 0; n < 11 && !stop_request; n++) begin
      int k;
      k = n < 8 ? 0 : 1;
      if (k == 1) begin
        wait (mark == 2);
        wait (idle);
        repeat ($urandom_range(20, 8)) @(posedge clk);
      end else begin
        repeat ($urandom_range(60, 10)) @(posedge clk);
      end
      check(k == 1 || mark == 1, "the running measurement lands in the loop");
      measure_irq(5 + k, issue, commit_based);
      $display(
          "%s: first handler line issued %0d cycles after the input rose (%s, CYCLE_LO); commit-based %0.1f",
          test_name, issue, where[k], commit_based);
      check(issue > 0 && issue <= IrqLatencyMax, $sformatf(
            "interrupt latency at issue %s: %0d cycles, limit %0d", where[k], issue, IrqLatencyMax
            ));
      if (issue > worst[k]) worst[k] = issue;
      if (commit_based > commit_worst[k]) commit_worst[k] = commit_based;
      u_irq.drive(5 + k, 1'b0);
    end
    for (int k = 0; k < 2; k++) begin
      $display(
          "%s: interrupt latency at issue, %s: at most %0d cycles, limit %0d %s; commit-based at most %0.1f",
          test_name, where[k], worst[k], IrqLatencyMax,
          worst[k] <= IrqLatencyMax ? "MET" : "MISSED", commit_worst[k]);
    end
  endtask

  // an interrupt at a swept offset after each mark
  task automatic case_irq_sweep(int src, int reps, int base, int step);
    longint taken;
    for (int r = 1; r <= reps; r++) begin
      wait (mark == r);
      taken = interrupts;
      repeat (base + step * (r - 1)) @(posedge clk);
      u_irq.pulse(src, 3);
      wait (interrupts > taken || stop_request);
    end
  endtask

  task automatic case_dbg_halt_irq();
    bit ok;
    word_t dpc;
    word_t dlevel;
    wait (mark == 1);
    u_apb.write(DBG_BPADDR0, vector(9) + 4);
    u_apb.write(DBG_BPCTRL, 32'h1);
    u_irq.pulse(9, 3);
    wait_halted(2000, ok);
    check(ok, "core halts at the breakpoint inside the handler");
    expect_reason(HALT_BREAK);
    u_apb.read(DBG_DPC, dpc);
    u_apb.read(DBG_DLEVEL, dlevel);
    check(dpc == vector(9) + 4, $sformatf("DPC %08h, expected %08h", dpc, vector(9) + 4));
    check(dlevel == 32'h10, $sformatf("DLEVEL %08h, expected level 4 active", dlevel));
    at_random_phase();
    dbg_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    at_random_phase();
    dbg_rst_n = 1'b1;
    for (int i = 0; i < 100 && halted; i++) @(posedge clk);
    check(!halted, "a debug reset resumes the halted core");
    @(rec_event);
    check(last_rec.kind == REC_COMMIT && last_rec.pc == dpc, $sformatf(
          "first record after the debug reset: kind %0d pc %08h, expected a commit at DPC %08h",
          last_rec.kind,
          last_rec.pc,
          dpc
          ));
  endtask

  // a level source stays pending while high: entered again after each RTI until it falls
  task automatic case_irq_level();
    longint taken;
    wait (mark == 1);
    taken = interrupts;
    repeat (10) @(posedge clk);
    u_irq.drive(12, 1'b1);
    repeat (60) @(posedge clk);
    u_irq.drive(12, 1'b0);
    repeat (20) @(posedge clk);
    taken = interrupts - taken;
    $display("%s: %0d entries while the level source was high", test_name, taken);
    check(taken >= 2, "a level source held high is entered again after RTI");
    taken = interrupts;
    repeat (60) @(posedge clk);
    check(interrupts == taken, "no entry after the level source fell");
  endtask

  // the next record, skipping none
  task automatic next_record(output rec_note_t rec);
    @(rec_event);
    rec = last_rec;
  endtask

  task automatic case_dbg_step();
    bit ok;
    word_t dpc;
    word_t value;
    word_t original;
    longint unsigned c0;
    longint unsigned c1;
    rec_note_t rec;
    rec_note_t store_line;
    wait (mark == 1);

    // halt request
    u_apb.halt(ok);
    expect_reason(HALT_REQ);
    u_apb.read(DBG_DPC, dpc);
    check(last_rec.kind == REC_HALT && last_rec.pc == dpc, $sformatf(
          "HALT record pc %08h, DPC %08h", last_rec.pc, dpc));

    // counters stop while halted
    u_apb.cycles(c0);
    repeat (20) @(posedge clk);
    u_apb.cycles(c1);
    check(c0 == c1, $sformatf("CYCLE moved from %0d to %0d while halted", c0, c1));

    // registers and memory while halted
    u_apb.reg_read(DREG_X, 63, original);
    check(original == 32'd61, $sformatf("X63 reads %08h, the program set 61", original));
    u_apb.reg_write(DREG_X, 63, 32'hC0FF_EE00);
    u_apb.reg_read(DREG_X, 63, value);
    check(value == 32'hC0FF_EE00, $sformatf("X63 reads %08h after a debug write", value));
    u_apb.reg_write(DREG_X, 63, original);
    u_apb.reg_read(DREG_J, 28, value);
    check(value == 0, $sformatf("J28 reads %08h, the program set 0", value));
    u_apb.mem_read(MARK_ADDR, value);
    check(value == 1, $sformatf("debug read of the mark word gives %08h", value));
    original = dmem_expected_word(32'h200);
    u_apb.mem_write(32'h200, 32'h1234_5678);
    u_apb.mem_read(32'h200, value);
    check(value == 32'h1234_5678, $sformatf("debug write and read of data memory gives %08h", value
          ));
    u_apb.mem_write(32'h200, original);
    u_apb.mem_read(vector(0), value);
    check(value == smg_dpi_tcm_word(vector(0) - PTCM_BASE), $sformatf(
          "debug read of the program TCM at %08h gives %08h", vector(0), value));
    u_apb.mem_read(32'hE000_0000, value, 1'b1);

    // three steps, one line each
    for (int i = 0; i < 3; i++) begin
      fork
        u_apb.step();
        begin
          next_record(rec);
          check(rec.kind == REC_COMMIT && rec.pc == dpc, $sformatf(
                "step %0d committed kind %0d pc %08h, expected the line at DPC %08h",
                i,
                rec.kind,
                rec.pc,
                dpc
                ));
          next_record(rec);
          check(rec.kind == REC_HALT, "the core halts again after one line");
        end
      join
      wait_halted(100, ok);
      expect_reason(HALT_STEP);
      u_apb.read(DBG_DPC, dpc);
      check(dpc == rec.pc, "DPC holds the next line after a step");
    end

    // a store watchpoint in halt mode stops after the line that matched
    u_apb.write(DBG_WP0LO, 32'h2000);
    u_apb.write(DBG_WP0HI, 32'h2FFF);
    u_apb.write(DBG_WPCTRL, 32'hD);
    fork
      resume_core();
      forever begin
        next_record(rec);
        if (rec.kind == REC_HALT) break;
        store_line = rec;
      end
    join
    wait_halted(200, ok);
    expect_reason(HALT_WATCH);
    u_apb.read(DBG_DPC, dpc);
    check(dpc == store_line.next_pc, $sformatf(
          "watchpoint halt at %08h, after the store line %08h", dpc, store_line.pc));
    u_apb.write(DBG_WPCTRL, 32'h0);

    // a breakpoint on the line after the store
    u_apb.write(DBG_BPADDR0 + 12'h4, dpc);
    u_apb.write(DBG_BPCTRL, 32'h2);
    resume_core();
    wait_halted(200, ok);
    expect_reason(HALT_BREAK);
    u_apb.read(DBG_DPC, value);
    check(value == dpc, $sformatf("breakpoint halt with DPC %08h, BPADDR1 %08h", value, dpc));
    u_apb.write(DBG_BPCTRL, 32'h0);
    resume_core();
  endtask

  task automatic case_dma_word();
    longint start;
    longint beats;
    u_dma.word_addr = 32'h0003_0100;
    for (int r = 0; r < 64; r++) u_dma.allowed[32'h5000_0000+r] = 1'b1;
    u_dma.allowed[dmem_expected_word(32'h0003_0100)] = 1'b1;
    wait (mark == 1);
    start = cycle;
    beats = u_dma.reads_done + u_dma.writes_done;
    u_dma.mode = DMA_WORD;
    wait (mark == 2);
    u_dma.mode = DMA_OFF;
    beats = u_dma.reads_done + u_dma.writes_done - beats;
    $display("%s: %0d DMA accesses to the stored word in %0d cycles; longest W stall %0d cycles",
             test_name, beats, cycle - start, u_dma.max_w_stall);
    check(beats * 4 + 32 >= cycle - start,
          "DMA served at least once in every 4 cycles against a store loop");
  endtask

  // instruction-cache cases: the lines of the C cases and the hot-line bound of case_icache_plru
  localparam word_t IcInvLine = 32'h2000_1000;
  localparam word_t IcRefillLine = 32'h2000_2040;
  localparam word_t IcMtsPc = 32'h2000_2008;
  localparam word_t IcHotLine = 32'h2001_0000;
  localparam word_t IcSetStride = 32'h2000;
  localparam int IcHotRefillsMax = 6;
  longint ic_mts_cycle = 0;

  task automatic watch_commit(word_t pc, ref longint at);
    forever begin
      @(rec_event);
      if (last_rec.kind == REC_COMMIT && last_rec.pc == pc) begin
        at = cycle;
        break;
      end
    end
  endtask

  task automatic case_icache_plru();
    longint start;
    int hot;
    wait (mark == 1);
    start = cycle;
    wait (mark == 2);
    hot = 0;
    for (int h = 0; h < 3; h++) begin
      if (u_axi_mem.refills.exists(IcHotLine + IcSetStride * h))
        hot += u_axi_mem.refills[IcHotLine+IcSetStride*h];
    end
    $display("%s: %0d refills of the three hot lines, %0d cycles for 24 passes", test_name, hot,
             cycle - start);
    check(hot >= 3 && hot <= IcHotRefillsMax, $sformatf(
          "hot lines refilled %0d times, at most %0d", hot, IcHotRefillsMax));
  endtask

  // case_icache_plru_order: the routine lines of the C case, and the set's recency model, in which
  // each way keeps the call number of its last hit or allocation (0 after reset)
  localparam word_t IcOrderLine = 32'h2004_0000;
  localparam int IcOrderLines = 7;
  localparam int IcOrderCalls = 128;
  localparam int IcOrderRefillsMin = 40;
  bit ic_order_done = 1'b0;

  // ties, which only unused ways have, go to pair 0 and the lower way
  function automatic int ic_older_pair(longint used[4]);
    longint pair0 = used[0] > used[1] ? used[0] : used[1];
    longint pair1 = used[2] > used[3] ? used[2] : used[3];
    return pair1 < pair0 ? 1 : 0;
  endfunction

  function automatic int ic_older_way(longint used[4], int pair);
    return used[2*pair+1] < used[2*pair] ? 2 * pair + 1 : 2 * pair;
  endfunction

  task automatic case_icache_plru_order();
    int held[4];
    bit valid[4] = '{default: 1'b0};
    longint used[4] = '{default: 0};
    int want[IcOrderLines] = '{default: 0};
    int hits[4] = '{default: 0};
    int full_misses[8] = '{default: 0};  // by older pair, older way of pair 0, of pair 1
    int calls = 0, want_total = 0, seen_total = 0;
    string counts = "", states = "";
    wait (mark == 1);
    forever begin
      int line, way, pair;
      @(rec_event);
      if (mark == 2) break;
      if (last_rec.kind != REC_COMMIT) continue;
      line = -1;
      for (int k = 0; k < IcOrderLines; k++) begin
        if (last_rec.pc == IcOrderLine + IcSetStride * k) line = k;
      end
      if (line < 0) continue;
      calls++;

      way = -1;
      for (int w = 0; w < 4; w++) if (valid[w] && held[w] == line) way = w;
      if (way >= 0) hits[way]++;
      else begin
        for (int w = 3; w >= 0; w--) if (!valid[w]) way = w;
        if (way < 0) begin
          pair = ic_older_pair(used);
          full_misses[4*pair+2*ic_older_way(used, 0)+ic_older_way(used, 1)-2]++;
          way = ic_older_way(used, pair);
        end
        held[way]  = line;
        valid[way] = 1'b1;
        want[line]++;
      end
      used[way] = calls;
    end

    for (int k = 0; k < IcOrderLines; k++) begin
      word_t at;
      int seen;
      at = IcOrderLine + IcSetStride * k;
      seen = u_axi_mem.refills.exists(at) ? u_axi_mem.refills[at] : 0;
      counts = $sformatf("%s %0d/%0d", counts, want[k], seen);
      check(seen == want[k], $sformatf(
            "line %08h refilled %0d times, the model expects %0d", at, seen, want[k]));
      want_total += want[k];
      seen_total += seen;
    end
    $display("%s: %0d calls, %0d refills expected and %0d seen; by line (expected/seen)%s",
             test_name, calls, want_total, seen_total, counts);
    foreach (full_misses[s]) states = $sformatf("%s %0d", states, full_misses[s]);
    $display("%s: hits in ways 0 to 3: %0d %0d %0d %0d; misses into a full set by tree state:%s",
             test_name, hits[0], hits[1], hits[2], hits[3], states);
    check(seen_total == want_total, $sformatf(
          "%0d refills of the set, the model expects %0d", seen_total, want_total));
    check(calls == IcOrderCalls, $sformatf(
          "%0d routine calls committed, the program makes %0d", calls, IcOrderCalls));
    check(want_total >= IcOrderRefillsMin, $sformatf(
          "the model expects %0d refills, at least %0d", want_total, IcOrderRefillsMin));
    foreach (hits[w]) check(hits[w] > 0, $sformatf("way %0d was hit", w));
    foreach (full_misses[s]) check(full_misses[s] > 0, $sformatf("a miss met tree state %0d", s));
    ic_order_done = 1'b1;
  endtask

  task automatic run_case();
    int done;
    power_on();
    load_program();
    u_axi_mem.ready_pct = 60;
    case (test_name)
      "case_bank_contend": begin
        u_dma.mode = DMA_RANDOM;
        u_dma.win_lo = 32'h0003_8000;
        u_dma.win_hi = 32'h0004_0000;
        u_dma.err_pct = 0;
        u_dma.ready_pct = 50;
        u_dma.issue_pct = 80;
        u_axi_mem.ready_pct = 30;
        skip_lo = 32'h0003_8000;
      end
      "case_dma_word": skip_lo = 32'h0003_0100;
      "case_refill_straddle": u_axi_mem.slow = 1'b1;
      "case_icache_inv_refill": begin
        u_axi_mem.read_at_accept = 1'b1;
        u_axi_mem.refill_hold[IcRefillLine] = 150;
      end
      default: ;
    endcase
    if (test_name == "case_dma_word") skip_hi = 32'h0003_0104;
    release_core();
    fork
      case (test_name)
        "case_irq_latency": case_irq_latency();
        "case_irq_nested_loop": case_irq_sweep(5, 12, 6, 2);
        "case_irq_one_line_loop": case_irq_sweep(5, 16, 2, 1);
        "case_irq_disable": case_irq_sweep(7, 12, 0, 1);
        "case_dbg_halt_irq": case_dbg_halt_irq();
        "case_dma_word": case_dma_word();
        "case_irq_level": case_irq_level();
        "case_dbg_step": case_dbg_step();
        "case_dma_stream": u_dma.stream_case();
        "case_dma_limit": u_dma.limit_case();
        "case_ras_irq": case_irq_sweep(5, 24, 0, 1);
        "case_pair_irq": case_irq_sweep(5, 16, 2, 1);
        "case_icache_inv_refill": watch_commit(IcMtsPc, ic_mts_cycle);
        "case_icache_plru": case_icache_plru();
        "case_icache_plru_order": case_icache_plru_order();
        default: ;
      endcase
    join_none
    wait_done(done);
    u_dma.drain();
    if (test_name == "case_bank_contend") u_dma.sweep();
    end_of_program(done);
    if (test_name == "case_bank_contend") begin
      $display("%s: DMA longest W stall %0d cycles, longest AR stall %0d cycles", test_name,
               u_dma.max_w_stall, u_dma.max_ar_stall);
      check(u_dma.beats_checked > 0, "DMA read back its writes beside the core's loads");
    end
    if (test_name inside {"case_delays", "case_mispredict", "case_ras_exception", "case_ras_irq",
                          "case_loop_nest", "case_pair_blocks", "case_pair_scoreboard",
                          "case_pair_compat"})
      check_results();
    if (test_name inside {"case_irq_nested_loop", "case_irq_one_line_loop", "case_irq_disable",
                          "case_ras_irq", "case_pair_irq"}) begin
      check(interrupts > 0, "the swept interrupts were taken");
    end
    if (test_name == "case_refill_straddle") begin
      check(u_axi_mem.refills.exists(32'h2000_0080) && u_axi_mem.refills[32'h2000_0080] >= 3,
            "the line after the jump target was refilled in each of the three passes");
    end
    if (test_name == "case_icache_plru_order")
      check(ic_order_done, "the refills were compared at the second mark");
    if (test_name == "case_icache_inv") begin
      check(u_axi_mem.refills.exists(IcInvLine) && u_axi_mem.refills[IcInvLine] >= 2,
            "the rewritten routine was refilled after the invalidate");
    end
    if (test_name == "case_icache_inv_refill") begin
      $display("%s: MTS committed at cycle %0d, first refill of %08h from %0d to %0d, %0d refills",
               test_name, ic_mts_cycle, IcRefillLine, u_axi_mem.refill_first_ar[IcRefillLine],
               u_axi_mem.refill_first_end[IcRefillLine], u_axi_mem.refills[IcRefillLine]);
      check(
          ic_mts_cycle > u_axi_mem.refill_first_ar[IcRefillLine] &&
                ic_mts_cycle + 2 < u_axi_mem.refill_first_end[IcRefillLine],
          "the first refill of the next line was in flight when the invalidate took effect");
      check(u_axi_mem.refills[IcRefillLine] >= 2, "the line was refilled after the invalidate");
    end
    if (test_name == "case_store_fault")
      check(exceptions >= 4, "the faulting lines raised exceptions");
    if (test_name == "case_ras_exception")
      check(exceptions >= 8, "the trap lines raised exceptions");
  endtask


  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    program_name = test_name;
    $display("%s: seed %0d, FPU_EN %0d, ICACHE_EN %0d, BLOCKS %0d", test_name, seed, FPU_EN,
             ICACHE_EN, BLOCKS);
    case (test_name)
      "fir_fp32": run_fir(1'b1, 1'b0);
      "fir_q15": run_fir(1'b0, 1'b0);
      "fir_fp32_dma": begin
        program_name = "fir_fp32";
        run_fir(1'b1, 1'b1);
      end
      "fir_q15_dma": begin
        program_name = "fir_q15";
        run_fir(1'b0, 1'b1);
      end
      "fft256": run_fft();
      "reset_core": run_reset_core();
      "reset_dbg": run_reset_dbg();
      "random_debug", "random_debug_irq": run_random_debug();
      "reset_full": run_reset_full();
      "reset_ports": u_cases_reset.run_reset_ports();
      "case_fetch_boot": u_cases_loops.run_fetch_boot();
      "smoke", "random", "random_irq", "random_long", "random_compat", "random_irq_compat",
          "random_long_compat", "random_dcache", "random_dcache_irq", "random_dcache_long",
          "random_dcache_compat", "random_dcache_irq_compat", "random_dcache_long_compat":
      run_random();
      default: run_case();
    endcase
    check(records > 0, "the core committed lines");
    finish();
  end

  // watchdog, also after the lockstep stopped
  initial begin
    longint stopped;
    stopped = 0;
    forever begin
      @(posedge clk);
      if (cycle > max_cycles) begin
        note_fail($sformatf("time-out after %0d cycles (last record pc %08h)", cycle, last_rec.pc));
        finish();
      end
      if (stop_request && stopped == 0) stopped = cycle;
      if (stopped != 0 && cycle - stopped > 20000) begin
        note_fail("no end after the lockstep stopped");
        finish();
      end
    end
  end

endmodule
