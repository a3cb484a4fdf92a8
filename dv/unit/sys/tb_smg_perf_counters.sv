`timescale 1ns / 1ps

module tb_smg_perf_counters #(
    parameter int unsigned BLOCKS = 2
);
  import smg_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned FMA_W = fma_ops_w(BLOCKS);
  localparam int unsigned MAC_W = mac_ops_w(BLOCKS);

  // counters in register order from CYCLE_LO
  localparam int unsigned LO = 0;
  localparam int unsigned HI = 1;
  localparam int unsigned LINES = 2;
  localparam int unsigned INSTRS = 3;
  localparam int unsigned STALL_IL = 4;
  localparam int unsigned STALL_WAIT = 5;
  localparam int unsigned STALL_FRZ = 6;
  localparam int unsigned BANK_DMA = 7;
  localparam int unsigned MISPRED = 8;
  localparam int unsigned FMA_OPS = 9;
  localparam int unsigned MAC_OPS = 10;
  localparam int unsigned HFMA_OPS = 11;
  localparam int unsigned DC_REFILL = 12;
  localparam int unsigned SLOTS = DC_REFILL + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic count_en = 1'b0;
  logic ev_line = 1'b0;
  logic [2:0] ev_instrs = '0;
  logic ev_stall_il = 1'b0;
  logic ev_stall_wait = 1'b0;
  logic ev_stall_frz = 1'b0;
  logic ev_bank_dma = 1'b0;
  logic ev_mispred = 1'b0;
  logic [FMA_W-1:0] ev_fma_ops = '0;
  logic [MAC_W-1:0] ev_mac_ops = '0;
  logic [MAC_W-1:0] ev_hfma_ops = '0;
  logic ev_refill = 1'b0;
  logic sr_we = 1'b0;
  sysreg_idx_t sr_idx = '0;
  word_t sr_wdata = '0;
  word_t sr_rdata;
  word_t [PERF_NUM-1:0] counters;

  int passed = 0;
  int failed = 0;

  always #1 clk = ~clk;

  smg_perf_counters #(
      .BLOCKS(BLOCKS)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .count_en_i     (count_en),
      .ev_line_i      (ev_line),
      .ev_instrs_i    (ev_instrs),
      .ev_stall_il_i  (ev_stall_il),
      .ev_stall_wait_i(ev_stall_wait),
      .ev_stall_frz_i (ev_stall_frz),
      .ev_bank_dma_i  (ev_bank_dma),
      .ev_mispred_i   (ev_mispred),
      .ev_fma_ops_i   (ev_fma_ops),
      .ev_mac_ops_i   (ev_mac_ops),
      .ev_hfma_ops_i  (ev_hfma_ops),
      .ev_refill_i    (ev_refill),
      .sr_we_i        (sr_we),
      .sr_idx_i       (sr_idx),
      .sr_wdata_i     (sr_wdata),
      .sr_rdata_o     (sr_rdata),
      .counters_o     (counters)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // reference model of the counter registers: each counts its event while the core is not
  // halted, CYCLE_LO and CYCLE_HI form one 64-bit count, a write sets a counter, and a write to
  // CYCLE_HI is held until the next carry out of CYCLE_LO; the debug port shows all but DC_REFILL
  word_t model[SLOTS];
  bit held;
  word_t held_value;
  int held_carries = 0;
  int plain_carries = 0;

  function automatic bit is_counter(sysreg_idx_t idx);
    return idx >= SR_CYCLE_LO && idx < SR_CYCLE_LO + sysreg_idx_t'(SLOTS);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model[i]) model[i] = '0;
      held = 1'b0;
    end else begin
      word_t next[SLOTS];
      next = model;
      if (count_en) begin
        next[LO] = model[LO] + 1;
        next[LINES] = model[LINES] + word_t'(ev_line);
        next[INSTRS] = model[INSTRS] + word_t'(ev_instrs);
        next[STALL_IL] = model[STALL_IL] + word_t'(ev_stall_il);
        next[STALL_WAIT] = model[STALL_WAIT] + word_t'(ev_stall_wait);
        next[STALL_FRZ] = model[STALL_FRZ] + word_t'(ev_stall_frz);
        next[BANK_DMA] = model[BANK_DMA] + word_t'(ev_bank_dma);
        next[MISPRED] = model[MISPRED] + word_t'(ev_mispred);
        next[FMA_OPS] = model[FMA_OPS] + word_t'(ev_fma_ops);
        next[MAC_OPS] = model[MAC_OPS] + word_t'(ev_mac_ops);
        next[HFMA_OPS] = model[HFMA_OPS] + word_t'(ev_hfma_ops);
        next[DC_REFILL] = model[DC_REFILL] + word_t'(ev_refill);
        if (model[LO] == '1) begin
          if (held) held_carries++;
          else plain_carries++;
          next[HI] = held ? held_value : model[HI] + 1;
          held = 1'b0;
        end
      end
      if (sr_we && is_counter(sr_idx)) begin
        if (sr_idx == SR_CYCLE_HI) begin
          held = 1'b1;
          held_value = sr_wdata;
        end else begin
          next[sr_idx-SR_CYCLE_LO] = sr_wdata;
        end
      end
      model = next;
    end
  end

  // every cycle: the counter outputs and the read port against the model
  task automatic compare(input string phase);
    for (int i = 0; i < PERF_NUM; i++) begin
      check(counters[i] == model[i], $sformatf(
            "%s: counter %0d is %h, model %h", phase, i, counters[i], model[i]));
    end
    if (is_counter(sr_idx)) begin
      check(sr_rdata == model[sr_idx-SR_CYCLE_LO], $sformatf(
            "%s: register %h reads %h, model %h", phase, sr_idx, sr_rdata, model[sr_idx-SR_CYCLE_LO]
            ));
    end
  endtask

  // random events, and random write data and index on the bus when nothing is written
  task automatic drive_events();
    ev_line = $urandom_range(0, 1);
    ev_instrs = 3'($urandom_range(0, 4));
    ev_stall_il = $urandom_range(0, 3) == 0;
    ev_stall_wait = $urandom_range(0, 3) == 0;
    ev_stall_frz = $urandom_range(0, 3) == 0;
    ev_bank_dma = $urandom_range(0, 3) == 0;
    ev_mispred = $urandom_range(0, 7) == 0;
    ev_fma_ops = FMA_W'($urandom_range(0, 4 * BLOCKS));
    ev_mac_ops = MAC_W'($urandom_range(0, 8 * BLOCKS));
    ev_hfma_ops = MAC_W'($urandom_range(0, 8 * BLOCKS));
    ev_refill = $urandom_range(0, 3) == 0;
    sr_we = 1'b0;
    sr_idx = SR_CYCLE_LO + sysreg_idx_t'($urandom_range(0, SLOTS - 1));
    sr_wdata = $urandom;
  endtask

  task automatic drive(input bit enable, input bit write, input sysreg_idx_t idx,
                       input word_t data);
    drive_events();
    count_en = enable;
    if (write) begin
      sr_we = 1'b1;
      sr_idx = idx;
      sr_wdata = data;
    end
  endtask

  // one cycle: compare at the falling edge, then drive the next inputs
  task automatic cycle(input string phase, input bit enable, input bit write = 1'b0,
                       input sysreg_idx_t idx = '0, input word_t data = '0);
    @(negedge clk);
    compare(phase);
    drive(enable, write, idx, data);
  endtask

  task automatic run(input string phase, input int cycles, input bit enable);
    repeat (cycles) cycle(phase, enable);
  endtask

  // a write of CYCLE_HI stays invisible until CYCLE_LO wraps, through other writes and a halt
  task automatic test_held_high();
    word_t value;
    value = 32'h1234_5678;
    cycle("hold", 1'b1, 1'b1, SR_CYCLE_HI, value);
    cycle("hold", 1'b1, 1'b1, SR_LINES, 32'hA5A5_A5A5);
    run("hold", 20, 1'b1);
    check(counters[HI] != value, "CYCLE_HI changed before a carry");
    cycle("hold", 1'b1, 1'b1, SR_CYCLE_LO, 32'hFFFF_FFF0);
    run("hold", 30, 1'b1);
    check(counters[HI] == value && counters[LO] < 32'd30, $sformatf(
          "CYCLE_HI %h after the carry, written %h", counters[HI], value));
    cycle("hold", 1'b1, 1'b1, SR_CYCLE_LO, 32'hFFFF_FFF8);
    run("hold", 12, 1'b1);
    check(counters[HI] == value + 1, "CYCLE_HI counts after the held value");

    // held across a halt with CYCLE_LO at its last value
    cycle("halt", 1'b1, 1'b1, SR_CYCLE_LO, 32'hFFFF_FFFE);
    cycle("halt", 1'b1, 1'b1, SR_CYCLE_HI, 32'h0BAD_F00D);
    run("halt", 1, 1'b0);
    run("halt", 20, 1'b0);
    check(counters[LO] == '1 && counters[HI] == value + 1, "no carry while halted");
    run("halt", 3, 1'b1);
    check(counters[HI] == 32'h0BAD_F00D, "held CYCLE_HI after the halt");
  endtask

  // random writes to every counter among halts and counting, CYCLE_LO often near its wrap
  task automatic test_random(int cycles);
    for (int c = 0; c < cycles; c++) begin
      bit enable, write;
      sysreg_idx_t idx;
      word_t data;
      @(negedge clk);
      compare("random");
      enable = $urandom_range(0, 9) != 0;
      write = $urandom_range(0, 9) == 0;
      idx = SR_CYCLE_LO + sysreg_idx_t'($urandom_range(0, SLOTS - 1));
      data = $urandom;
      if (idx == SR_CYCLE_LO && $urandom_range(0, 1) == 1) data[31:8] = '1;
      if (idx == SR_CYCLE_HI && $urandom_range(0, 3) != 0) write = 1'b0;
      // the order of a CYCLE_LO or CYCLE_HI write and a carry in the same cycle is not specified
      if (enable && model[LO] == '1 && (idx == SR_CYCLE_LO || idx == SR_CYCLE_HI)) write = 1'b0;
      drive(enable, write, idx, data);
    end
  endtask

  // the last counter and the index past it, which is no counter; the debug port ends at HFMA_OPS
  task automatic test_last_slot();
    word_t saved[SLOTS];
    check(PERF_NUM == HFMA_OPS + 1 && SR_HFMA_OPS == SR_CYCLE_LO + sysreg_idx_t'(HFMA_OPS),
          "HFMA_OPS is the last counter of the debug port");
    check(SR_DC_REFILL == SR_CYCLE_LO + sysreg_idx_t'(DC_REFILL), "DC_REFILL follows HFMA_OPS");
    cycle("last", 1'b0, 1'b1, SR_DC_REFILL, 32'hFFFF_FFF0);
    @(negedge clk);
    compare("last");
    sr_we  = 1'b0;
    sr_idx = SR_DC_REFILL;
    #0.1;
    check(sr_rdata == 32'hFFFF_FFF0, $sformatf("DC_REFILL reads %h after a write", sr_rdata));

    saved = model;
    sr_we = 1'b1;
    sr_idx = SR_DC_REFILL + 8'd1;
    sr_wdata = 32'h5A5A_5A5A;
    #0.1;
    check(sr_rdata == '0, $sformatf("index %h past the counters reads %h", sr_idx, sr_rdata));
    @(negedge clk);
    compare("last");
    for (int i = 0; i < PERF_NUM; i++) check(counters[i] == saved[i], "write past the counters");
    sr_we  = 1'b0;
    sr_idx = SR_DC_REFILL;
    #0.1;
    check(sr_rdata == saved[DC_REFILL], "DC_REFILL after a write past the counters");

    drive(1'b1, 1'b0, '0, '0);
    run("last", 10, 1'b1);
    check(counters[HFMA_OPS] != saved[HFMA_OPS], "HFMA_OPS counts");
  endtask

  // Refill pulses: each counts from the cycle after it, a write drops the pulse of its own cycle,
  // and nothing counts while halted.
  task automatic read_refill(output word_t value);
    sr_idx = SR_DC_REFILL;
    #0.1;
    value = sr_rdata;
  endtask

  task automatic refill_cycle(input bit enable, input bit pulse, input bit write = 1'b0,
                              input word_t data = '0);
    @(negedge clk);
    compare("refill");
    drive_events();
    count_en  = enable;
    ev_refill = pulse;
    sr_we     = write;
    sr_idx    = write ? SR_DC_REFILL : SR_LINES;
    sr_wdata  = data;
  endtask

  task automatic test_refill();
    word_t start, seen;
    int pulses;

    refill_cycle(1'b1, 1'b0, 1'b1, 32'd1000);
    refill_cycle(1'b1, 1'b0);
    read_refill(start);
    check(start == 32'd1000, $sformatf("DC_REFILL written to 1000 reads %0d", start));

    // a single pulse shows one cycle later
    refill_cycle(1'b1, 1'b1);
    read_refill(seen);
    check(seen == start, $sformatf("DC_REFILL %0d in the cycle of the pulse", seen));
    refill_cycle(1'b1, 1'b0);
    read_refill(seen);
    check(seen == start + 1, $sformatf(
          "DC_REFILL %0d the cycle after a pulse, %0d before", seen, start));

    // pulses back to back
    pulses = 0;
    for (int c = 0; c < 40; c++) begin
      bit pulse;
      pulse = c % 3 != 1;
      pulses += int'(pulse);
      refill_cycle(1'b1, pulse);
    end
    refill_cycle(1'b1, 1'b0);
    read_refill(seen);
    check(seen == start + 1 + 32'(pulses), $sformatf(
          "DC_REFILL %0d after %0d more pulses, %0d before", seen, pulses, start + 1));

    // a write in the cycle of a pulse sets the value, and that pulse is lost
    refill_cycle(1'b1, 1'b1, 1'b1, 32'd77);
    refill_cycle(1'b1, 1'b0);
    read_refill(seen);
    check(seen == 32'd77, $sformatf("DC_REFILL %0d after a write of 77 beside a pulse", seen));
    refill_cycle(1'b1, 1'b1);
    refill_cycle(1'b1, 1'b0);
    read_refill(seen);
    check(seen == 32'd78, $sformatf("DC_REFILL %0d after one more pulse", seen));

    // halted: pulses do not count, a write still sets it
    repeat (10) refill_cycle(1'b0, 1'b1);
    refill_cycle(1'b0, 1'b0);
    read_refill(seen);
    check(seen == 32'd78, $sformatf("DC_REFILL %0d after pulses while halted", seen));
    refill_cycle(1'b0, 1'b1, 1'b1, 32'hFFFF_FFFF);
    refill_cycle(1'b1, 1'b1);
    refill_cycle(1'b1, 1'b0);
    read_refill(seen);
    check(seen == 32'd0, $sformatf("DC_REFILL %0d after a write while halted and a pulse", seen));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run("reset", 2, 1'b0);
    for (int i = 0; i < PERF_NUM; i++) check(counters[i] == '0, "counter zero after reset");
    sr_idx = SR_DC_REFILL;
    #0.1;
    check(sr_rdata == '0, "DC_REFILL zero after reset");
    run("count", 300, 1'b1);
    run("halted", 100, 1'b0);
    for (int i = 0; i < SLOTS; i++) begin
      cycle("write", 1'b1, 1'b1, SR_CYCLE_LO + sysreg_idx_t'(i), $urandom);
    end
    run("write", 5, 1'b1);
    test_last_slot();
    test_refill();
    test_held_high();
    test_random(RANDOM_CYCLES);
    @(negedge clk);
    compare("end");
    $display("carries: %0d with a held CYCLE_HI, %0d counting", held_carries, plain_carries);
    check(held_carries > 10 && plain_carries > 10, "carries with and without a held CYCLE_HI");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_smg_perf_counters failed");
    $finish;
  end

endmodule
