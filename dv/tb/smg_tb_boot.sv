module smg_tb_boot
  import smg_pkg::*;
  import smg_tb_pkg::*;
  import smg_tb_boot_pkg::*;
#(
    parameter bit FPU_EN = 1'b1,
    parameter bit ICACHE_EN = 1'b1,
    parameter bit DCACHE_EN = 1'b1,
    parameter int unsigned BLOCKS = 2
);

  localparam realtime Period = 2.778ns;

  // A netlist without delays changes its outputs in the same time step as the clock edge, so the
  // testbench sees them through a short delay and samples the values of the cycle that ends.
`ifdef SMG_GATE
  localparam realtime OutputDelay = 0.2ns;
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic dbg_rst_n = 1'b1;
  word_t boot_addr = PTCM_BASE;
  logic [IRQ_NUM-1:0] irq = '0;
  axi_req_t axi_m_req;
  axi_req_t axi_m_req_core;
  axi_rsp_t axi_m_rsp;
  axi_req_t axi_s_req;
  axi_rsp_t axi_s_rsp;
  axi_rsp_t axi_s_rsp_core;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  apb_rsp_t apb_rsp_core;
  logic halted;
  logic halted_core;
  logic idle;
  logic idle_core;
  logic ecc_ce;
  logic ecc_ce_core;
  logic ecc_ue;
  logic ecc_ue_core;

  always #(Period / 2) clk = ~clk;
  always @(negedge clk) cycle++;

  // a netlist is built for one configuration and takes no parameters, so BLOCKS must be set on the
  // testbench to match it
`ifdef SMG_GATE
  smg_core u_core (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dbg_rst_ni (dbg_rst_n),
      .boot_addr_i(boot_addr),
      .irq_i      (irq),
      .axi_m_req_o(axi_m_req_core),
      .axi_m_rsp_i(axi_m_rsp),
      .axi_s_req_i(axi_s_req),
      .axi_s_rsp_o(axi_s_rsp_core),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp_core),
      .halted_o   (halted_core),
      .idle_o     (idle_core),
      .ecc_ce_o   (ecc_ce_core),
      .ecc_ue_o   (ecc_ue_core)
  );
`else
  smg_core #(
      .FPU_EN   (FPU_EN),
      .ICACHE_EN(ICACHE_EN),
      .DCACHE_EN(DCACHE_EN),
      .BLOCKS   (BLOCKS)
  ) u_core (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dbg_rst_ni (dbg_rst_n),
      .boot_addr_i(boot_addr),
      .irq_i      (irq),
      .axi_m_req_o(axi_m_req_core),
      .axi_m_rsp_i(axi_m_rsp),
      .axi_s_req_i(axi_s_req),
      .axi_s_rsp_o(axi_s_rsp_core),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp_core),
      .halted_o   (halted_core),
      .idle_o     (idle_core),
      .ecc_ce_o   (ecc_ce_core),
      .ecc_ue_o   (ecc_ue_core)
  );
`endif

`ifdef SMG_GATE
  assign #(OutputDelay) axi_m_req = axi_m_req_core;
  assign #(OutputDelay) axi_s_rsp = axi_s_rsp_core;
  assign #(OutputDelay) apb_rsp = apb_rsp_core;
  assign #(OutputDelay) halted = halted_core;
  assign #(OutputDelay) idle = idle_core;
  assign #(OutputDelay) ecc_ce = ecc_ce_core;
  assign #(OutputDelay) ecc_ue = ecc_ue_core;
`else
  assign axi_m_req = axi_m_req_core;
  assign axi_s_rsp = axi_s_rsp_core;
  assign apb_rsp = apb_rsp_core;
  assign halted = halted_core;
  assign idle = idle_core;
  assign ecc_ce = ecc_ce_core;
  assign ecc_ue = ecc_ue_core;
`endif

`ifndef SMG_GATE
  bind smg_commit smg_tb_monitor u_mon (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rec_i (rec_o)
  );
`endif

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

  // known outputs once both resets are released

  wire [9:0] handshakes = {
    axi_m_req.aw_valid,
    axi_m_req.w_valid,
    axi_m_req.b_ready,
    axi_m_req.ar_valid,
    axi_m_req.r_ready,
    axi_s_rsp.aw_ready,
    axi_s_rsp.w_ready,
    axi_s_rsp.b_valid,
    axi_s_rsp.ar_ready,
    axi_s_rsp.r_valid
  };
  logic control_known;
  logic ports_known;
  logic apb_known;
  logic master_known;
  logic slave_known;

  always_comb begin
    control_known = !$isunknown({handshakes, apb_rsp.pready, halted, idle, ecc_ce, ecc_ue});
    ports_known = !$isunknown({axi_m_req, axi_s_rsp, apb_rsp, halted, idle, ecc_ce, ecc_ue});
    apb_known = !$isunknown(apb_rsp.pready);
    if (apb_rsp.pready) apb_known &= !$isunknown(apb_rsp.pslverr);
    if (apb_rsp.pready && !apb_req.pwrite) apb_known &= !$isunknown(apb_rsp.prdata);
    master_known = 1'b1;
    if (axi_m_req.aw_valid) master_known &= !$isunknown(axi_m_req.aw);
    if (axi_m_req.ar_valid) master_known &= !$isunknown(axi_m_req.ar);
    if (axi_m_req.w_valid) master_known &= !$isunknown({axi_m_req.w.strb, axi_m_req.w.last});
    slave_known = 1'b1;
    if (axi_s_rsp.b_valid) slave_known &= !$isunknown(axi_s_rsp.b);
    if (axi_s_rsp.r_valid) slave_known &= !$isunknown({axi_s_rsp.r.id, axi_s_rsp.r.resp});
    if (axi_s_rsp.r_valid) slave_known &= !$isunknown(axi_s_rsp.r.last);
  end

  a_control_known :
  assert property (@(posedge clk) rst_n && dbg_rst_n |-> control_known)
  else
    $error(
        "cycle %0d: unknown control output: AXI master valid/ready %b, DMA slave ready/valid %b, PREADY %b, halted %b, idle %b",
        cycle,
        handshakes[9:5],
        handshakes[4:0],
        apb_rsp.pready,
        halted,
        idle
    );

  a_ports_known :
  assert property (@(posedge clk) rst_n && dbg_rst_n |-> ports_known)
  else
    $error(
        "cycle %0d: unknown output: AXI master %h, DMA slave %h, APB %h, halted %b, idle %b",
        cycle,
        axi_m_req,
        axi_s_rsp,
        apb_rsp,
        halted,
        idle
    );

  a_apb_known :
  assert property (@(posedge clk) dbg_rst_n |-> apb_known)
  else $error("cycle %0d: unknown APB response %h", cycle, apb_rsp);

  a_master_known :
  assert property (@(posedge clk) rst_n && dbg_rst_n |-> master_known)
  else $error("cycle %0d: unknown AXI master address or strobes while valid", cycle);

  a_slave_known :
  assert property (@(posedge clk) rst_n && dbg_rst_n |-> slave_known)
  else $error("cycle %0d: unknown DMA slave response while valid", cycle);

  // read beats of the DMA slave, in the order the reads were issued

  typedef struct {
    word_t addr;
    bit    poll;
  } beat_t;

  beat_t beat_q[$];
  word_t poll_value = '0;
  int words_read = 0;
  int compared = 0;
  int written_compared = 0;
  int data_mismatches = 0;

  // words the program derived from the core's counters, which the model cannot know
  word_t counter_words[word_t];

  function automatic void take_beat(axi_r_t r);
    beat_t beat;
    if (beat_q.size() == 0) return;
    beat = beat_q.pop_front();
    if (r.resp != AXI_RESP_OKAY) return;
    if (beat.poll) begin
      poll_value = r.data[8*beat.addr[4:0]+:32];
      return;
    end
    for (int i = 0; i < VEC_WORDS; i++) begin
      word_t a;
      word_t want;
      word_t seen;
      a = beat.addr + 4 * i;
      seen = r.data[32*i+:32];
      words_read++;
      if (smg_boot_counter_word(a) != 0) begin
        counter_words[a] = seen;
        continue;
      end
      want = smg_boot_final_word(a);
      compared++;
      if (smg_boot_written(a) != 0) written_compared++;
      if (seen !== want) begin
        data_mismatches++;
        if (data_mismatches <= 8) begin
          string note;
          note = smg_boot_written(a) != 0 ? " (written by the program)" : "";
          note_fail(
              $sformatf(
              "data memory %08h read back %08h, the model ends with %08h%s", a, seen, want, note));
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && axi_s_rsp.r_valid === 1'b1 && axi_s_req.r_ready) take_beat(axi_s_rsp.r);
  end

  // DMA transfers through the traffic driver: each burst is handed over between clock edges, and the
  // driver presents it, feeds the write beats and checks every response

  task automatic dma_slot(bit write);
    @(negedge clk);
    while (u_dma.in_flight >= u_dma.max_outstanding ||
           (write ? u_dma.req_q.aw_valid : u_dma.req_q.ar_valid))
      @(negedge clk);
  endtask

  function automatic axi_ax_t row_burst(word_t addr, int rows);
    axi_ax_t ax;
    ax = '0;
    ax.id = 4'd2;
    ax.addr = addr;
    ax.size = 3'd5;
    ax.burst = AXI_BURST_INCR;
    ax.len = 8'(rows - 1);
    return ax;
  endfunction

  task automatic dma_write(word_t addr, logic [ROW_W-1:0] rows[$]);
    axi_ax_t ax;
    ax = row_burst(addr, rows.size());
    dma_slot(1'b1);
    u_dma.aw_txn = u_dma.make_txn(1'b1, ax);
    foreach (rows[b]) begin
      u_dma.aw_txn.data[b] = rows[b];
      u_dma.aw_txn.strb[b] = '1;
      u_dma.wq_data.push_back(rows[b]);
      u_dma.wq_strb.push_back('1);
      u_dma.wq_last.push_back(b == rows.size() - 1);
    end
    u_dma.mark_rows(1'b1, ax, 1);
    u_dma.in_flight++;
    u_dma.req_q.aw_valid = 1'b1;
    u_dma.req_q.aw = ax;
  endtask

  // the driver's own data check is skipped for these bytes; take_beat compares them
  task automatic dma_read(word_t addr, int rows, bit poll);
    axi_ax_t ax;
    ax = row_burst(addr, rows);
    if (poll) ax.size = 3'd2;
    dma_slot(1'b0);
    for (int b = 0; b < rows; b++) begin
      word_t row;
      row = poll ? addr : addr + ROW_BYTES * b;
      beat_q.push_back('{addr: row, poll: poll});
      for (int i = 0; i < ROW_BYTES; i++) u_dma.unknown[{row[31:5], 5'd0}+i] = 1'b1;
    end
    u_dma.ar_txn = u_dma.make_txn(1'b0, ax);
    u_dma.mark_rows(1'b0, ax, 1);
    u_dma.in_flight++;
    u_dma.req_q.ar_valid = 1'b1;
    u_dma.req_q.ar = ax;
  endtask

  task automatic dma_wait_idle();
    while (!u_dma.idle()) @(posedge clk);
  endtask

  // boot flow

  string dmem_load = "all";
  longint max_cycles = 200000;
  int tcm_rows_loaded = 0;
  int dmem_rows_loaded = 0;

  // every row of the program TCM, because fetch reads ahead of the program
  task automatic load_tcm();
    logic [ROW_W-1:0] rows[$];
    for (int unsigned base = 0; base < PTCM_SIZE; base += BURST_BYTES) begin
      rows.delete();
      for (int r = 0; r < BURST_ROWS; r++) rows.push_back(tcm_row(base + ROW_BYTES * r));
      dma_write(PTCM_BASE + base, rows);
      tcm_rows_loaded += BURST_ROWS;
    end
  endtask

  function automatic bit dmem_burst_used(word_t base);
    if (dmem_load == "all") return 1'b1;
    for (int r = 0; r < BURST_ROWS; r++) begin
      if (smg_boot_row_used(base + ROW_BYTES * r) != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic load_dmem();
    logic [ROW_W-1:0] rows[$];
    for (word_t base = DMEM_BASE; base < DMEM_END; base += BURST_BYTES) begin
      if (!dmem_burst_used(base)) continue;
      rows.delete();
      for (int r = 0; r < BURST_ROWS; r++) rows.push_back(dmem_row(base + ROW_BYTES * r));
      dma_write(base, rows);
      dmem_rows_loaded += BURST_ROWS;
    end
  endtask

  task automatic wait_pass_word(output bit ok);
    ok = 1'b0;
    poll_value = '0;
    while (!ok && cycle < max_cycles) begin
      repeat (64) @(posedge clk);
      dma_read(RESULT_ADDR, 1, 1'b1);
      dma_wait_idle();
      ok = poll_value == PASS_WORD;
    end
  endtask

  task automatic read_back_dmem();
    int rows;
    rows = 0;
    for (word_t base = DMEM_BASE; base < DMEM_END; base += BURST_BYTES) begin
      if (!dmem_burst_used(base)) continue;
      dma_read(base, BURST_ROWS, 1'b0);
      rows += BURST_ROWS;
    end
    dma_wait_idle();
    check(words_read == VEC_WORDS * rows, $sformatf(
          "%0d of %0d words read back with an OKAY response", words_read, VEC_WORDS * rows));
    check(beat_q.size() == 0, $sformatf("every DMA read beat arrived (%0d missing)", beat_q.size()
          ));
    check(data_mismatches == 0, $sformatf(
          "data memory matches the model (%0d of %0d words differ)", data_mismatches, compared));
  endtask

  task automatic read_back_registers();
    int checked;
    int bad;
    int counters;
    int files;
    checked = 0;
    bad = 0;
    counters = 0;
    files = BLOCKS == 4 ? REG_FILES : REG_FILES_TWO_BLOCKS;
    for (int file = 0; file < files; file++) begin
      for (int index = 0; index < REG_COUNT[file]; index++) begin
        int unsigned want;
        word_t seen;
        int kind;
        kind = smg_boot_reg(file, index, want);
        if (kind == 0) continue;
        u_apb.reg_read(file, index, seen);
        if (kind == 2) begin
          counters++;
          continue;
        end
        checked++;
        if (seen !== want) begin
          bad++;
          note_fail($sformatf(
                    "register %s index %0d reads %08h, the model ends with %08h",
                    reg_file_name(
                        file
                    ),
                    index,
                    seen,
                    want
                    ));
        end
      end
    end
    $display("%s: %0d registers compared through the debug port, %0d differ", test_name, checked,
             bad);
    if (counters != 0)
      $display(
          "%s: %0d registers hold counter values and were read but not compared",
          test_name,
          counters
      );
    check(checked > 0, "registers were compared");
  endtask

  task automatic read_back_external();
    int bad;
    bad = 0;
    for (int i = 0; i < smg_boot_ext_count(); i++) begin
      word_t addr;
      word_t seen;
      addr = smg_boot_ext_addr(i);
      u_apb.mem_read(addr, seen);
      if (seen !== smg_boot_final_word(addr)) begin
        bad++;
        note_fail($sformatf(
                  "external word %08h reads %08h through the debug port, the model ends with %08h",
                  addr,
                  seen,
                  smg_boot_final_word(
                      addr
                  )
                  ));
      end
    end
    $display("%s: %0d external words compared through the debug port, %0d differ", test_name,
             smg_boot_ext_count(), bad);
  endtask

  // the counters a four-block kernel read around each pass, as the core left them in its info block
  task automatic report_kernel();
    word_t info;
    word_t useful;
    word_t peak;
    int passes;
    info = smg_boot_info_addr();
    if (info == 0) return;
    useful = smg_boot_final_word(info + 4 * INFO_USEFUL);
    peak   = smg_boot_final_word(info + 4 * INFO_PEAK);
    passes = int'(smg_boot_final_word(info + 4 * INFO_PASSES));
    for (int pass = 0; pass < passes; pass++) begin
      word_t at;
      word_t cycles;
      word_t lines;
      word_t ops;
      real   rate;
      bit    known;
      at = info + 4 * (INFO_PASS0 + INFO_PASS_WORDS * pass);
      known = 1'b1;
      for (int k = 0; k < 3; k++) known &= counter_words.exists(at + 4 * k) != 0;
      if (!known) begin
        note_fail($sformatf("the counters of pass %0d at %08h were not read back", pass, at));
        continue;
      end
      cycles = counter_words[at];
      lines = counter_words[at+4];
      ops = counter_words[at+8];
      rate = cycles == 0 ? 0.0 : real'(ops) / (real'(peak) * real'(cycles));
      check(cycles > 0 && cycles < 32'd1_000_000, $sformatf("CYCLE_LO advanced by %0d", cycles));
      check(ops >= useful, $sformatf(
            "the core counted %0d lane operations, the kernel needs %0d", ops, useful));
      $display(
          "%s: pass %0d, %0d cycles, %0d lines, %0d lane operations counted (%0d needed), %0.2f%% of %0d a cycle",
          test_name, pass, cycles, lines, ops, useful, 100.0 * rate, peak);
    end
  endtask

  task automatic finish();
    $display("%s: %0d words of data memory compared (%0d written by the program), %0d differ",
             test_name, compared, written_compared, data_mismatches);
    if (counter_words.size() != 0)
      $display(
          "%s: %0d words of data memory hold counter values and were read but not compared",
          test_name,
          counter_words.size()
      );
    $display("%s: %0d lockstep records (%0d lines, %0d exceptions, %0d halts)", test_name, records,
             commits, exceptions, halts);
    if (failed == 0) $display("%s PASS", test_name);
    else $display("%s FAIL", test_name);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  task automatic at_random_phase();
    #($urandom_range(int'(Period / 1ps) - 1) * 1ps);
  endtask

  task automatic boot_run();
    bit ok;
    word_t value;
    longint start;
    longint run_start;

    // power on, debug port first, core held in reset
    #1ps;
    rst_n = 1'b0;
    dbg_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    at_random_phase();
    dbg_rst_n = 1'b1;
    repeat (4) @(posedge clk);
    u_apb.set_halt_on_reset(1'b1);
    u_apb.read(DBG_CTRL, value);
    check(value[3] == 1'b1, $sformatf("DCTRL reads %08h, HALT_ON_RESET set", value));
    u_apb.read(DBG_STATUS, value);
    check(value[8] == 1'b1, $sformatf("DSTATUS reads %08h while rst_ni is low, core in reset", value
          ));

    // release the core; it halts before its first line
`ifndef SMG_GATE
    // a netlist has no commit monitor, so the model would not learn of its commits and halts
    lockstep_on = 1'b1;
`endif
    at_random_phase();
    rst_n = 1'b1;
    start = cycle;
    $display("%s: rst_ni released at %0t, in cycle %0d", test_name, $realtime, cycle);
    u_apb.wait_halted(400, ok);
    check(ok, "the core halts on reset");
    u_apb.read(DBG_STATUS, value);
    check(value[0] && value[3:1] == 3'(HALT_RESET), $sformatf(
          "DSTATUS %08h, expected halted with reason reset", value));
    u_apb.read(DBG_DPC, value);
    check(value == boot_addr, $sformatf(
          "DPC %08h after reset, the boot address is %08h", value, boot_addr));

    // program and data through the DMA slave
    load_tcm();
    load_dmem();
    dma_wait_idle();
    $display("%s: %0d program TCM rows and %0d data-memory rows loaded through DMA in %0d cycles",
             test_name, tcm_rows_loaded, dmem_rows_loaded, cycle - start);

    // start PC, then resume
    u_apb.write(DBG_DPC, smg_boot_start_pc());
    u_apb.read(DBG_DPC, value);
    check(value == smg_boot_start_pc(), $sformatf(
          "DPC reads %08h after a write of %08h", value, smg_boot_start_pc()));
    u_apb.set_halt_on_reset(1'b0);
    run_start = cycle;
    u_apb.resume();
    u_apb.read(DBG_STATUS, value);
    check(value[0] == 1'b0, $sformatf("DSTATUS %08h after RESUME, expected running", value));

    // completion: the pass word in data memory, then a debug halt
    wait_pass_word(ok);
    check(ok, $sformatf("the pass word appears at %08h within %0d cycles", RESULT_ADDR, max_cycles
          ));
    $display("%s: pass word seen %0d cycles after RESUME", test_name, cycle - run_start);
    u_apb.halt(ok);
    u_apb.read(DBG_STATUS, value);
    check(value[0] && value[3:1] == 3'(HALT_REQ), $sformatf(
          "DSTATUS %08h, expected halted on request", value));
    u_apb.read(DBG_DPC, value);
    check(value == smg_boot_end_pc(), $sformatf(
          "DPC %08h at the halt, the end line is %08h", value, smg_boot_end_pc()));

    // results through DMA and the debug port
    start = cycle;
    read_back_dmem();
    read_back_registers();
    read_back_external();
    $display("%s: results read back in %0d cycles", test_name, cycle - start);
    report_kernel();
  endtask

  initial begin
    int rc;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fir_q15";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("dmem_load=%s", dmem_load));
    $display("%s: seed %0d, FPU_EN %0d, ICACHE_EN %0d, BLOCKS %0d, data-memory load %s", test_name,
             seed, FPU_EN, ICACHE_EN, BLOCKS, dmem_load);
    rc = smg_boot_build(test_name, seed, int'(FPU_EN), int'(ICACHE_EN), int'(BLOCKS));
    check(rc == 0, $sformatf("the model runs program %s to its end line", test_name));
    if (rc != 0) finish();
    check(smg_boot_passed() != 0, "the model ends with the pass word");
    $display("%s: the model ends at %08h after %0d lines", test_name, smg_boot_end_pc(),
             smg_boot_lines());

    // the external memory model and the lockstep monitor take their image from the same program
    smg_dpi_blocks(int'(BLOCKS));
    smg_dpi_dcache(int'(DCACHE_EN), int'(DCACHE_SETS), DEVICE_BASE);
    rc = smg_dpi_init(test_name, seed, int'(FPU_EN), int'(ICACHE_EN));
    check(rc == 0, "the lockstep model builds the same program");
    run_clear();

    u_dma.mode = DMA_OFF;
    u_dma.err_pct = 0;
    void'($value$plusargs("dma_ready=%d", u_dma.ready_pct));
    void'($value$plusargs("dma_gap=%d", u_dma.w_gap_pct));
    u_axi_mem.ready_pct   = 70;
    u_axi_mem.latency_max = 6;
    boot_run();
    finish();
  end

  initial begin
    forever begin
      @(posedge clk);
      if (cycle > max_cycles) begin
        note_fail($sformatf("time-out after %0d cycles", cycle));
        finish();
      end
    end
  end

endmodule
