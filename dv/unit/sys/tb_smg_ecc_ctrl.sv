`timescale 1ns / 1ps

module tb_smg_ecc_ctrl;
  import smg_pkg::*;
  import smg_mem_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 60000;
  localparam int unsigned CE_MAX = 16'hFFFF;
  localparam int unsigned UE_MAX = 8'hFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic wr = 1'b0;
  sysreg_idx_t wr_idx = '0;
  word_t wr_data = '0;
  sysreg_idx_t rd_idx = SR_ECCCTL;
  word_t rd_data;
  ecc_evt_t [ECC_SRCS-1:0] evt = '0;
  logic sq_empty = 1'b1;
  logic init_busy = 1'b0;
  ecc_ctrl_t ecc_ctrl;
  logic init_start;
  logic ecc_ce;
  logic ecc_ue;

  int passed = 0;
  int failed = 0;

  always #1 clk = ~clk;

  smg_ecc_ctrl u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .wr_i        (wr),
      .wr_idx_i    (wr_idx),
      .wr_data_i   (wr_data),
      .rd_idx_i    (rd_idx),
      .rd_data_o   (rd_data),
      .ecc_evt_i   (evt),
      .sq_empty_i  (sq_empty),
      .init_busy_i (init_busy),
      .ecc_ctrl_o  (ecc_ctrl),
      .init_start_o(init_start),
      .ecc_ce_o    (ecc_ce),
      .ecc_ue_o    (ecc_ue)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // memory side of the sweep: busy from the cycle after the start for a chosen number of cycles
  int sweep_cycles = 5;
  int sweep_left = 0;
  int starts_seen = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_left = 0;
      init_busy <= 1'b0;
    end else begin
      if (init_start) begin
        sweep_left = sweep_cycles;
        starts_seen++;
      end else if (sweep_left > 0) begin
        sweep_left--;
      end
      init_busy <= sweep_left > 0;
    end
  end

  // reference model of the three registers
  typedef struct {
    bit ce, ue, addr_ue;
    int cecnt, uecnt;
    ecc_t syn;
    logic [15:0] waddr;
    int logged;  // source logged, -1 if none
  } stat_t;

  bit m_en, m_scrub, m_ce, m_ue, m_addr_ue;
  int m_ilog, m_cecnt, m_uecnt;
  ecc_t m_syn;
  logic [15:0] m_waddr;
  bit m_pend, m_run;
  int ce_saturated = 0;
  int ue_saturated = 0;
  int clear_with_event = 0;
  int event_after_clear = 0;
  int logged_rank[ECC_SRCS];

  task automatic model_reset();
    m_en = 1'b0;
    m_scrub = 1'b0;
    m_ilog = 8;
    m_ce = 1'b0;
    m_ue = 1'b0;
    m_cecnt = 0;
    m_uecnt = 0;
    m_addr_ue = 1'b0;
    m_syn = '0;
    m_waddr = '0;
    m_pend = 1'b0;
    m_run = 1'b0;
  endtask

  function automatic int count_ce(ecc_evt_t [ECC_SRCS-1:0] e);
    int n = 0;
    for (int s = 0; s < ECC_SRCS; s++) n += int'(e[s].ce);
    return n;
  endfunction

  function automatic int count_ue(ecc_evt_t [ECC_SRCS-1:0] e);
    int n = 0;
    for (int s = 0; s < ECC_SRCS; s++) n += int'(e[s].ue);
    return n;
  endfunction

  // the stored registers with the events on the input counted and logged; ECCADDR takes the
  // highest-ranked event while the stored flags are both clear
  function automatic stat_t counted(ecc_evt_t [ECC_SRCS-1:0] e);
    stat_t r;
    int n_ce, n_ue;
    n_ce = count_ce(e);
    n_ue = count_ue(e);
    r.ce = m_ce || n_ce > 0;
    r.ue = m_ue || n_ue > 0;
    r.cecnt = m_cecnt + n_ce > CE_MAX ? CE_MAX : m_cecnt + n_ce;
    r.uecnt = m_uecnt + n_ue > UE_MAX ? UE_MAX : m_uecnt + n_ue;
    r.addr_ue = m_addr_ue;
    r.syn = m_syn;
    r.waddr = m_waddr;
    r.logged = -1;
    if (!m_ce && !m_ue) begin
      for (int s = 0; s < ECC_SRCS; s++) begin
        if (e[s].ce || e[s].ue) begin
          r.addr_ue = e[s].ue;
          r.syn = e[s].syn;
          r.waddr = e[s].waddr;
          r.logged = s;
          break;
        end
      end
    end
    return r;
  endfunction

  function automatic word_t m_read(sysreg_idx_t idx);
    stat_t r;
    r = counted(evt);
    case (idx)
      SR_ECCCTL: return {19'd0, 5'(m_ilog), 6'd0, m_scrub, m_en};
      SR_ECCSTAT: return {16'(r.cecnt), 8'(r.uecnt), 5'd0, r.ue, r.ce, m_pend || m_run};
      SR_ECCADDR: return {r.addr_ue, 6'd0, r.syn, r.waddr, 2'd0};
      default: return '0;
    endcase
  endfunction

  bit clear_before = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      stat_t r;
      int n_ce, n_ue;
      bit clear_ce, clear_ue;

      // the start pulse, seen before this edge changes anything
      check(init_start == (m_pend && sq_empty), $sformatf(
            "init_start %0b, model pending %0b, sq_empty %0b", init_start, m_pend, sq_empty));

      n_ce = count_ce(evt);
      n_ue = count_ue(evt);
      clear_ce = wr && wr_idx == SR_ECCSTAT && wr_data[1];
      clear_ue = wr && wr_idx == SR_ECCSTAT && wr_data[2];
      if ((clear_ce && n_ce > 0) || (clear_ue && n_ue > 0)) clear_with_event++;
      if (clear_before && n_ce + n_ue > 0) event_after_clear++;
      clear_before = clear_ce || clear_ue;

      // the input events were found a cycle earlier, so they are counted ahead of this write
      r = counted(evt);
      m_ce = r.ce;
      m_ue = r.ue;
      m_cecnt = r.cecnt;
      m_uecnt = r.uecnt;
      m_addr_ue = r.addr_ue;
      m_syn = r.syn;
      m_waddr = r.waddr;
      if (r.logged >= 0) logged_rank[r.logged]++;
      if (m_cecnt == CE_MAX && n_ce > 0) ce_saturated++;
      if (m_uecnt == UE_MAX && n_ue > 0) ue_saturated++;

      if (clear_ce) begin
        m_ce = 1'b0;
        m_cecnt = 0;
      end
      if (clear_ue) begin
        m_ue = 1'b0;
        m_uecnt = 0;
      end

      if (wr && wr_idx == SR_ECCCTL) begin
        m_en = wr_data[0];
        m_scrub = wr_data[1];
        m_ilog = wr_data[12:8] < 4 ? 4 : wr_data[12:8] > 16 ? 16 : int'(wr_data[12:8]);
      end

      // INIT_BUSY from the write until the memory's busy has fallen after the start; an INIT
      // written during a sweep starts another one
      if (m_pend && sq_empty) m_run = 1'b1;
      else if (!init_busy) m_run = 1'b0;
      if (m_pend && sq_empty) m_pend = 1'b0;
      if (wr && wr_idx == SR_ECCCTL && wr_data[2]) m_pend = 1'b1;
    end else begin
      clear_before = 1'b0;
    end
  end

  // The outputs follow the stored flags, so an event on the input raises its output in the next
  // cycle and never in its own. A clear in the cycle of the event lowers the output all the same.
  bit ce_event_before = 1'b0, ue_event_before = 1'b0;
  bit ce_clear_before = 1'b0, ue_clear_before = 1'b0;
  bit ce_before = 1'b0, ue_before = 1'b0;
  int ce_rises = 0, ue_rises = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      bit ce_expected, ue_expected;
      ce_expected = (ce_before || ce_event_before) && !ce_clear_before;
      ue_expected = (ue_before || ue_event_before) && !ue_clear_before;
      check(ecc_ce == ce_expected, $sformatf("ecc_ce_o %0b, expected %0b", ecc_ce, ce_expected));
      check(ecc_ue == ue_expected, $sformatf("ecc_ue_o %0b, expected %0b", ecc_ue, ue_expected));
      if (ecc_ce && !ce_before) ce_rises++;
      if (ecc_ue && !ue_before) ue_rises++;
      ce_event_before = count_ce(evt) > 0;
      ue_event_before = count_ue(evt) > 0;
      ce_clear_before = wr && wr_idx == SR_ECCSTAT && wr_data[1];
      ue_clear_before = wr && wr_idx == SR_ECCSTAT && wr_data[2];
      ce_before = ecc_ce;
      ue_before = ecc_ue;
    end else begin
      ce_event_before = 1'b0;
      ue_event_before = 1'b0;
      ce_clear_before = 1'b0;
      ue_clear_before = 1'b0;
      ce_before = 1'b0;
      ue_before = 1'b0;
    end
  end

  // Every cycle, after the falling edge has driven the inputs, all three registers and the outputs
  // are compared with the model, so each read includes the events then on the input.
  task automatic compare(input string phase);
    sysreg_idx_t saved;
    saved = rd_idx;
    for (int r = 0; r < 3; r++) begin
      rd_idx = SR_ECCCTL + sysreg_idx_t'(r);
      #0.01;
      check(rd_data == m_read(rd_idx), $sformatf(
            "%s: register %h reads %h, model %h", phase, rd_idx, rd_data, m_read(rd_idx)));
    end
    rd_idx = saved;
    #0.01;
    check(ecc_ctrl.en == m_en && ecc_ctrl.scrub == m_scrub && int'(ecc_ctrl.ilog) == m_ilog,
          $sformatf("%s: ecc_ctrl %p", phase, ecc_ctrl));
    check(ecc_ce == m_ce && ecc_ue == m_ue, $sformatf(
          "%s: outputs ce %0b ue %0b, flags %0b %0b", phase, ecc_ce, ecc_ue, m_ce, m_ue));
  endtask

  function automatic ecc_evt_t make_evt(bit ce, bit ue);
    ecc_evt_t e;
    e.ce = ce;
    e.ue = ue;
    e.waddr = 16'($urandom);
    e.syn = 7'($urandom);
    return e;
  endfunction

  task automatic idle_inputs();
    wr = 1'b0;
    wr_idx = 8'($urandom_range(0, 8'h7F));
    wr_data = $urandom;
    evt = '0;
  endtask

  task automatic step(input string phase);
    @(negedge clk);
    idle_inputs();
    compare(phase);
  endtask

  task automatic write(input string phase, input sysreg_idx_t idx, input word_t data);
    @(negedge clk);
    idle_inputs();
    wr = 1'b1;
    wr_idx = idx;
    wr_data = data;
    compare(phase);
  endtask

  task automatic read_now(input sysreg_idx_t idx, output word_t value);
    rd_idx = idx;
    #0.01;
    value = rd_data;
  endtask

  task automatic test_reset_values();
    word_t value;
    read_now(SR_ECCCTL, value);
    check(value == 32'h0000_0800, $sformatf("ECCCTL resets to %h", value));
    read_now(SR_ECCSTAT, value);
    check(value == 32'h0, $sformatf("ECCSTAT resets to %h", value));
    read_now(SR_ECCADDR, value);
    check(value == 32'h0, $sformatf("ECCADDR resets to %h", value));
    check(ecc_ctrl == ecc_ctrl_t'{en: 1'b0, scrub: 1'b0, ilog: 5'd8}, "ecc_ctrl after reset");
    check(!ecc_ce && !ecc_ue && !init_start, "outputs low after reset");
    for (int i = 0; i < 256; i++) begin
      if (i >= SR_ECCCTL && i <= SR_ECCADDR) continue;
      read_now(sysreg_idx_t'(i), value);
      check(value == '0, $sformatf("index %h reads %h", i, value));
    end
  endtask

  // EN and SCRUB, INIT reading 0, ILOG clamped to 4..16, other bits dropped
  task automatic test_ctl_fields();
    word_t value;
    for (int ilog = 0; ilog < 32; ilog++) begin
      write("ilog", SR_ECCCTL, (32'(ilog) << 8) | 32'hFFFF_E0F8 | 32'(ilog % 4));
      step("ilog");
      read_now(SR_ECCCTL, value);
      check(
          value[12:8] == (ilog < 4 ? 4 : ilog > 16 ? 16 : ilog) && value[2] == 1'b0 &&
            value[1:0] == 2'(ilog % 4) && value[31:13] == '0 && value[7:2] == '0,
          $sformatf("ILOG %0d written reads %h", ilog, value));
    end
    write("ctl", SR_ECCCTL, 32'h0000_0803);
    step("ctl");
    check(ecc_ctrl == ecc_ctrl_t'{en: 1'b1, scrub: 1'b1, ilog: 5'd8}, "EN, SCRUB and ILOG out");
  endtask

  task automatic events(input string phase, input ecc_evt_t [ECC_SRCS-1:0] e);
    @(negedge clk);
    idle_inputs();
    evt = e;
    compare(phase);
  endtask

  task automatic events_with_write(input string phase, input ecc_evt_t [ECC_SRCS-1:0] e,
                                   input sysreg_idx_t idx, input word_t data);
    @(negedge clk);
    idle_inputs();
    evt = e;
    wr = 1'b1;
    wr_idx = idx;
    wr_data = data;
    compare(phase);
  endtask

  task automatic test_flags_and_log();
    ecc_evt_t [ECC_SRCS-1:0] e, later;
    word_t value, logged, previous;

    // rank: DMA and patrol together, DMA logged
    e = '0;
    e[ECC_SRC_PATROL] = make_evt(1'b1, 1'b0);
    e[ECC_SRC_DMA] = make_evt(1'b0, 1'b1);
    events("rank", e);

    // the read in the cycle of the input events already has them, the outputs rise a cycle later
    read_now(SR_ECCSTAT, value);
    check(value == {16'd1, 8'd1, 5'd0, 1'b1, 1'b1, 1'b0}, $sformatf(
          "ECCSTAT %h read with the events on the input", value));
    read_now(SR_ECCADDR, value);
    check(value == {1'b1, 6'd0, e[ECC_SRC_DMA].syn, e[ECC_SRC_DMA].waddr, 2'd0}, $sformatf(
          "ECCADDR %h read with the events on the input", value));
    check(!ecc_ce && !ecc_ue, "outputs low in the cycle of the input events");
    step("rank");
    check(ecc_ce && ecc_ue, "outputs high in the cycle after the input events");

    read_now(SR_ECCADDR, value);
    check(value == {1'b1, 6'd0, e[ECC_SRC_DMA].syn, e[ECC_SRC_DMA].waddr, 2'd0}, $sformatf(
          "DMA logged over patrol, ECCADDR %h", value));
    read_now(SR_ECCSTAT, value);
    check(value == {16'd1, 8'd1, 5'd0, 1'b1, 1'b1, 1'b0}, $sformatf("ECCSTAT %h", value));

    // later events are counted, not logged
    read_now(SR_ECCADDR, logged);
    e = '0;
    e[ECC_SRC_PORT0] = make_evt(1'b1, 1'b1);
    events("first", e);
    step("first");
    read_now(SR_ECCADDR, value);
    check(value == logged, $sformatf("first error kept, ECCADDR %h, was %h", value, logged));
    read_now(SR_ECCSTAT, value);
    check(value[31:16] == 16'd2 && value[15:8] == 8'd2, $sformatf(
          "an access with a CE and a UE counts both, ECCSTAT %h", value));

    // clearing CE alone keeps the log closed, and an event found in the cycle of the clear
    // raises CE again
    write("clear ce", SR_ECCSTAT, 32'h2);
    e = '0;
    e[ECC_SRC_PORT1] = make_evt(1'b1, 1'b0);
    events("clear ce", e);
    check(!ecc_ce && ecc_ue, "CE output low in the cycle after its clear");
    step("clear ce");
    check(ecc_ce && ecc_ue, "CE set again, UE kept");
    read_now(SR_ECCADDR, value);
    check(value == logged, $sformatf("log kept closed by UE, ECCADDR %h", value));

    // Clearing both while events are on the input: they were found before the clear, so they are
    // counted, not logged because the flags are set, and then cleared with the rest.
    read_now(SR_ECCSTAT, previous);
    e = '0;
    e[ECC_SRC_PORT0] = make_evt(1'b1, 1'b0);
    e[ECC_SRC_DMA] = make_evt(1'b0, 1'b1);
    events_with_write("clear both", e, SR_ECCSTAT, 32'h6);
    read_now(SR_ECCSTAT, value);
    check(
        value[31:16] == previous[31:16] + 16'd1 && value[15:8] == previous[15:8] + 8'd1 &&
          value[2:1] == 2'b11,
        $sformatf("ECCSTAT %h with the clear, %h before it", value, previous));
    read_now(SR_ECCADDR, value);
    check(value == logged, $sformatf("events ahead of the clear not logged, ECCADDR %h", value));

    // events found in the cycle of the clear win: counted from zero and logged
    later = '0;
    later[ECC_SRC_DEBUG] = make_evt(1'b1, 1'b0);
    later[ECC_SRC_PATROL] = make_evt(1'b1, 1'b0);
    events("clear both", later);
    check(!ecc_ce && !ecc_ue, "outputs low in the cycle after clearing both");
    read_now(SR_ECCSTAT, value);
    check(value == {16'd2, 8'd0, 5'd0, 1'b0, 1'b1, 1'b0}, $sformatf(
          "ECCSTAT %h read with the events after the clear on the input", value));
    step("clear both");
    check(ecc_ce && !ecc_ue, "CE output raised by the events after the clear");
    read_now(SR_ECCSTAT, value);
    check(value == {16'd2, 8'd0, 5'd0, 1'b0, 1'b1, 1'b0}, $sformatf(
          "count restarts from the event, ECCSTAT %h", value));
    read_now(SR_ECCADDR, value);
    check(value == {1'b0, 6'd0, later[ECC_SRC_DEBUG].syn, later[ECC_SRC_DEBUG].waddr, 2'd0},
          $sformatf("debug event logged after the clear, ECCADDR %h", value));

    // a clear without an event
    write("clear", SR_ECCSTAT, 32'hFFFF_FFFF);
    step("clear");
    read_now(SR_ECCSTAT, value);
    check(value[15:0] == 16'h0000 && value[31:16] == 16'h0 && !ecc_ce && !ecc_ue, $sformatf(
          "ECCSTAT %h after clearing", value));

    // ECCADDR and the read-only fields ignore writes
    write("read only", SR_ECCADDR, 32'hFFFF_FFFF);
    write("read only", SR_ECCSTAT, 32'hFFFF_FFF9);
    step("read only");
  endtask

  // five events of each class a cycle until both counts stop
  task automatic test_saturation();
    ecc_evt_t [ECC_SRCS-1:0] e;
    word_t value;
    for (int c = 0; c < 13200; c++) begin
      for (int s = 0; s < ECC_SRCS; s++) e[s] = make_evt(1'b1, 1'b1);
      events("saturate", e);
    end
    step("saturate");
    read_now(SR_ECCSTAT, value);
    check(value[31:16] == 16'hFFFF && value[15:8] == 8'hFF, $sformatf(
          "counts saturate, ECCSTAT %h", value));
    write("saturate", SR_ECCSTAT, 32'h4);
    step("saturate");
    read_now(SR_ECCSTAT, value);
    check(value[31:16] == 16'hFFFF && value[15:8] == 8'h00 && ecc_ce && !ecc_ue, $sformatf(
          "UE cleared alone, ECCSTAT %h", value));
    write("saturate", SR_ECCSTAT, 32'h2);
    step("saturate");
  endtask

  task automatic test_init();
    word_t value;

    // the start waits for an empty store queue
    sq_empty = 1'b0;
    sweep_cycles = 6;
    write("init", SR_ECCCTL, 32'h0000_0C05);
    step("init");
    read_now(SR_ECCSTAT, value);
    check(value[0] && !init_start, "INIT_BUSY from the write, no start while stores wait");
    read_now(SR_ECCCTL, value);
    check(value == 32'h0000_0C01, $sformatf("INIT reads 0, ECCCTL %h", value));
    repeat (10) step("init");
    check(starts_seen == 0, "no start before the store queue drains");
    @(negedge clk);
    sq_empty = 1'b1;
    #0.01;
    check(init_start, "start once the store queue is empty");
    repeat (3) step("init");
    check(starts_seen == 1, "one start");
    read_now(SR_ECCSTAT, value);
    check(value[0], "INIT_BUSY during the sweep");
    repeat (8) step("init");
    read_now(SR_ECCSTAT, value);
    check(!value[0], "INIT_BUSY falls after the sweep");

    // a sweep that starts at once
    sweep_cycles = 1;
    write("short", SR_ECCCTL, 32'h0000_0804);
    repeat (2) step("short");
    check(starts_seen == 2, "second start");
    repeat (4) step("short");
    read_now(SR_ECCSTAT, value);
    check(!value[0], "INIT_BUSY falls after a one-cycle sweep");
    sweep_cycles = 5;
  endtask

  // random traffic against the model
  task automatic test_random(int cycles);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      idle_inputs();
      if ($urandom_range(0, 2) == 0) begin
        for (int s = 0; s < ECC_SRCS; s++) begin
          if ($urandom_range(0, 3) == 0)
            evt[s] = make_evt($urandom_range(0, 1), $urandom_range(0, 3) == 0);
        end
      end
      if ($urandom_range(0, 7) == 0) begin
        wr = 1'b1;
        wr_idx = SR_ECCCTL + sysreg_idx_t'($urandom_range(0, 3));
        if (wr_idx == SR_ECCCTL && $urandom_range(0, 3) != 0) wr_data[2] = 1'b0;
      end
      if ($urandom_range(0, 15) == 0) sq_empty = !sq_empty;
      if ($urandom_range(0, 31) == 0) sweep_cycles = $urandom_range(1, 30);
      compare("random");
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #0.01;
    test_reset_values();
    step("reset");
    test_ctl_fields();
    test_flags_and_log();
    test_saturation();
    test_init();
    test_random(RANDOM_CYCLES);

    // a reset in the middle of traffic returns every field to its reset value
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b1;
    #0.01;
    test_reset_values();
    test_random(2000);
    step("end");

    $display("CE saturated %0d times, UE %0d, clears with an event %0d, events after a clear %0d",
             ce_saturated, ue_saturated, clear_with_event, event_after_clear);
    $display("sweeps %0d, outputs raised: CE %0d, UE %0d", starts_seen, ce_rises, ue_rises);
    $display("logged by rank: %p", logged_rank);
    check(
        ce_saturated > 0 && ue_saturated > 0 && clear_with_event > 10 && event_after_clear > 10 &&
          starts_seen > 10 && ce_rises > 10 && ue_rises > 10,
        "saturation, clears with an event, output rises and sweeps all seen");
    for (int s = 0; s < ECC_SRCS; s++) check(logged_rank[s] > 0, $sformatf("source %0d logged", s));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_smg_ecc_ctrl failed");
    $finish;
  end

endmodule
