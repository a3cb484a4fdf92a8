module smg_tb_cases_scrub
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input logic     clk_i,
    input logic     halted_i,
    input axi_req_t dma_req_i,
    input axi_rsp_t dma_rsp_i,
    input apb_rsp_t apb_rsp_i
);

  // ECCCTL and ECCSTAT fields
  localparam word_t CtlEn = 32'h1;
  localparam word_t CtlScrub = 32'h2;
  localparam word_t CtlInit = 32'h4;
  localparam word_t CtlReset = 32'h0000_0800;
  localparam int FigureIlog = 8;
  localparam int PatrolIlog = 4;

  // patrol at INTERVAL 16: one pass is HB_ROWS x 16 cycles
  localparam int Interval = 1 << PatrolIlog;
  localparam int Pass = HB_ROWS * Interval;

  // A pass slips only where an expired patrol read still waits for DMA or an urgent store queue,
  // and the repair adds its locked read-modify-write. An eighth of a pass covers both with room.
  localparam int PassMargin = Pass / 8;

  localparam int SweepPollMax = 20000;
  localparam word_t PassAddr = 32'h0000_0000;

  // addresses shared with the C cases
  localparam word_t FirVictim = 32'h0002_4A48;
  localparam word_t RaceWord = 32'h0003_2040;
  localparam word_t RaceNeighbour = 32'h0003_2044;
  localparam word_t FillBase = 32'h0001_0000;
  localparam int FillWords = 1024;
  localparam int ReleaseReadId = 3;

  localparam logic [6:0] Columns[32] = '{
      7'h07,
      7'h0B,
      7'h0D,
      7'h0E,
      7'h13,
      7'h15,
      7'h16,
      7'h19,
      7'h1A,
      7'h1C,
      7'h23,
      7'h25,
      7'h29,
      7'h2A,
      7'h2C,
      7'h31,
      7'h32,
      7'h34,
      7'h38,
      7'h43,
      7'h45,
      7'h46,
      7'h49,
      7'h4A,
      7'h4C,
      7'h51,
      7'h52,
      7'h54,
      7'h62,
      7'h64,
      7'h68,
      7'h70
  };

  // code, from the column table

  function automatic logic [6:0] encode(word_t data);
    logic [6:0] check;
    check = '0;
    for (int i = 0; i < 32; i++) if (data[i]) check ^= Columns[i];
    return check;
  endfunction

  // stored data corrected where the syndrome names one data bit
  function automatic word_t corrected(word_t data, logic [6:0] check);
    logic [6:0] syndrome;
    syndrome = encode(data) ^ check;
    for (int i = 0; i < 32; i++) if (syndrome == Columns[i]) return data ^ (32'h1 << i);
    return data;
  endfunction

  // check arrays, through the testbench's backdoor (all zero in a build without them)

  function automatic logic [63:0] chk_row(int h, int row);
    return tb_top.hb_peek_check(h, row);
  endfunction

  function automatic void chk_row_poke(int h, int row, logic [63:0] value);
    tb_top.hb_poke_check(h, row, value);
  endfunction

  function automatic int hb_of(word_t addr);
    return 2 * int'(addr[17:16]) + int'(addr[5]);
  endfunction

  function automatic logic [6:0] chk_word(word_t addr);
    logic [63:0] row;
    row = chk_row(hb_of(addr), int'(addr[15:6]));
    return row[7*addr[4:2]+:7];
  endfunction

  function automatic void data_word_poke(word_t addr, word_t value);
    logic [ROW_W-1:0] row;
    row = tb_top.hb_peek(hb_of(addr), int'(addr[15:6]));
    row[32*addr[4:2]+:32] = value;
    tb_top.hb_poke(hb_of(addr), int'(addr[15:6]), row);
  endfunction

  function automatic void chk_word_poke(word_t addr, logic [6:0] value);
    logic [63:0] row;
    row = chk_row(hb_of(addr), int'(addr[15:6]));
    row[7*addr[4:2]+:7] = value;
    chk_row_poke(hb_of(addr), int'(addr[15:6]), row);
  endfunction

  // data and check bits agree
  function automatic bit clean(word_t addr);
    return chk_word(addr) === encode(tb_top.dmem_peek(addr));
  endfunction

  function automatic word_t stored_value(word_t addr);
    return corrected(tb_top.dmem_peek(addr), chk_word(addr));
  endfunction

  // bit 0 to 31 a data bit, 32 to 38 a check bit; the model is told that patrol may meet it
  function automatic void flip(word_t addr, int bit_index);
    tb_top.ecc_flip(addr, bit_index, 1'b0);
  endfunction

  // check bits of every row from its data, as a write would leave them
  function automatic void encode_all();
    for (int h = 0; h < HALF_BANKS; h++) begin
      for (int r = 0; r < HB_ROWS; r++) begin
        logic [ROW_W-1:0] data;
        logic [63:0] check;
        data  = tb_top.hb_peek(h, r);
        check = '0;
        for (int w = 0; w < VEC_WORDS; w++) check[7*w+:7] = encode(data[32*w+:32]);
        chk_row_poke(h, r, check);
      end
    end
  endfunction

  // rows whose data or check bits are not all zero, outside the word given
  function automatic int rows_not_zero(word_t except);
    int n;
    n = 0;
    for (int h = 0; h < HALF_BANKS; h++) begin
      for (int r = 0; r < HB_ROWS; r++) begin
        logic [ROW_W-1:0] data;
        logic [63:0] check;
        data  = tb_top.hb_peek(h, r);
        check = chk_row(h, r);
        if (hb_of(except) == h && int'(except[15:6]) == r) begin
          data[32*except[4:2]+:32] = '0;
          check[7*except[4:2]+:7]  = '0;
        end
        if (data !== '0 || check !== '0) n++;
      end
    end
    return n;
  endfunction

  // debug transfers with the driver's bus already held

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

  task automatic held_sys_write(sysreg_idx_t index, word_t value);
    word_t unused;
    held_transfer(1'b1, DBG_REGSEL, word_t'(DREG_SYS) | (word_t'(index) << 8), unused);
    held_transfer(1'b1, DBG_REGDATA, value, unused);
  endtask

  task automatic held_sys_read(sysreg_idx_t index, output word_t value);
    word_t unused;
    held_transfer(1'b1, DBG_REGSEL, word_t'(DREG_SYS) | (word_t'(index) << 8), unused);
    held_transfer(1'b0, DBG_REGDATA, '0, value);
  endtask

  // the model's data memory from the image, through its debug-write path while the core is halted
  function automatic int model_from_image();
    int bad;
    bad = 0;
    for (word_t a = DMEM_BASE; a < DMEM_BASE + DMEM_SIZE; a += 4) begin
      word_t value;
      value = smg_dpi_dmem_word(a);
      if (value == 0) continue;
      bad += smg_dpi_dbg_access(1, int'(DBG_MEMADDR), a, 0, 0, 0, 1);
      bad += smg_dpi_dbg_access(1, int'(DBG_MEMDATA), value, 0, 0, 0, 1);
    end
    return bad;
  endfunction

  // figures with the code on: sweep, image back in place, then EN and SCRUB at INTERVAL 256

  longint sweep_cycles = 0;

  task automatic code_on_halted();
    word_t value;
    longint start;
    int bad;
    start = cycle;
    held_sys_write(SR_ECCCTL, CtlInit | (word_t'(FigureIlog) << 8));
    do held_sys_read(SR_ECCSTAT, value); while (value[0] && cycle - start < SweepPollMax);
    sweep_cycles = cycle - start;
    check(!value[0], $sformatf("INIT_BUSY falls within %0d cycles", SweepPollMax));
    bad = rows_not_zero(32'hFFFF_FFFF);
    $display(
        "%s: sweep of the whole memory done within %0d cycles of the debugger's INIT write, %0d rows not zero",
        test_name, sweep_cycles, bad);
    check(bad == 0, $sformatf(
          "the sweep zeroed data and check bits of every row (%0d rows not)", bad));
    tb_top.preload();
    encode_all();
    check(model_from_image() == 0, "the model takes the image back while the core is halted");

    // the image is back, so expected memory comes from it again and not from the sweep
    dmem_swept = 1'b0;
    ecc_inits_seen = smg_dpi_ecc_inits();
    held_transfer(1'b1, DBG_MEMADDR, PassAddr, value);
    held_sys_write(SR_ECCCTL, CtlEn | CtlScrub | (word_t'(FigureIlog) << 8));
    held_sys_read(SR_ECCCTL, value);
    check(value == (CtlEn | CtlScrub | (word_t'(FigureIlog) << 8)), $sformatf(
          "ECCCTL reads %08h with EN and SCRUB set at INTERVAL 256", value));
  endtask

  task automatic run_figures();
    bit own_halt;
    bit released;
    longint halts_before;
    own_halt = test_name inside {"case_dma_stream", "case_dma_limit", "case_dma_word",
                                 "case_irq_latency", "case_mispredict"};

    // The directed cases start at release, so the core is held in reset until the halt on reset is
    // set. The kernels set it themselves.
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
      dma_mode_e mode;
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
      if (ok) begin
        // the bus is held from the halt on, so the kernel's own setup waits for the code's
        tb_top.u_apb.bus.get();
        mode = tb_top.u_dma.mode;
        tb_top.u_dma.mode = DMA_OFF;
        while (!tb_top.u_dma.idle()) @(posedge clk_i);
        code_on_halted();
        tb_top.u_dma.mode = mode;
        tb_top.u_apb.bus.put();
        if (own_halt) begin
          tb_top.u_apb.set_halt_on_reset(1'b0);
          tb_top.u_apb.resume();
        end
      end else begin
        check(1'b0, "the core halts on reset before the kernel, for the code to be set up");
      end
    end
  endtask

  // directed cases

  task automatic wait_mark(word_t value, longint timeout, output bit ok);
    ok = 1'b0;
    for (longint i = 0; i < timeout && !ok && !stop_request; i++) begin
      @(posedge clk_i);
      ok = mark == value;
    end
    check(ok || stop_request, $sformatf(
          "mark %0h within %0d cycles (mark is %0h)", value, timeout, mark));
  endtask

  task automatic results_at_end();
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (smg_dpi_done() == 1) tb_top.check_results();
  endtask

  // cycles until the word reads back clean with the value given, or -1
  task automatic wait_clean(word_t addr, word_t value, longint timeout, output longint waited);
    waited = -1;
    for (longint i = 0; i < timeout && !stop_request; i++) begin
      if (clean(addr) && tb_top.dmem_peek(addr) == value) begin
        waited = i;
        break;
      end
      @(posedge clk_i);
    end
  endtask

  // cover points read these
  bit patrol_repaired = 1'b0;
  bit race_store_met = 1'b0;
  bit race_dma_met = 1'b0;
  bit race_debug_met = 1'b0;
  bit init_under_dma = 1'b0;
  bit init_over_repair = 1'b0;
  bit reset_in_repair = 1'b0;
  bit reset_in_sweep = 1'b0;

  task automatic run_patrol_fir();
    longint first;
    longint second;
    bit ok;
    wait_mark(1, 20000, ok);
    if (!ok) return;
    flip(FirVictim, 13);
    wait_clean(FirVictim, 0, Pass + PassMargin, first);
    check(first >= 0, $sformatf(
          "patrol repaired the flipped word %08h within a pass of %0d cycles and a margin of %0d",
          FirVictim,
          Pass,
          PassMargin
          ));
    check(tb_top.ecc_ce === 1'b1, "ecc_ce_o is high after patrol found the flipped word");
    if (first < 0) return;
    $display("%s: patrol repaired %08h %0d cycles after the flip", test_name, FirVictim, first);

    // the same row again: the repair comes exactly one pass after the first
    flip(FirVictim, 35);
    wait_clean(FirVictim, 0, Pass + PassMargin, second);
    $display("%s: one full patrol pass took %0d cycles (%0d rows x INTERVAL %0d = %0d)", test_name,
             second + 1, HB_ROWS, Interval, Pass);
    check(second >= 0 && second + 1 >= Pass - Interval && second + 1 <= Pass + PassMargin,
          $sformatf(
          "a full patrol pass takes %0d cycles, %0d to %0d allowed",
          second + 1,
          Pass - Interval,
          Pass + PassMargin
          ));
    patrol_repaired = second >= 0;
    wait_mark(2, 200000, ok);
    $display("%s: the INIT sweep took %0d cycles from the MTS to INIT_BUSY read low", test_name,
             dmem_expected_word(RESULT_BASE + 12));
  endtask

  // The race word is checked every cycle. While the program stores rising values no smaller one
  // may come back; after a DMA or debug write has landed, no other value may come back.
  bit race_watch = 1'b0;
  bit race_sticky = 1'b0;
  bit race_landed = 1'b0;
  word_t race_floor;
  word_t race_newest;
  int race_backwards = 0;

  always @(negedge clk_i) begin
    if (race_watch) begin
      word_t value;
      bit back;
      value = stored_value(RaceWord);
      if (race_sticky) begin
        if (value == race_newest) race_landed = 1'b1;
        back = race_landed && value != race_newest;
      end else begin
        back = value < race_floor;
        if (value > race_floor) race_floor = value;
      end
      if (back) begin
        race_backwards++;
        if (race_backwards <= 4) begin
          note_fail($sformatf(
                    "race word %08h went back to %08h after %08h was written",
                    RaceWord,
                    value,
                    race_sticky ? race_newest : race_floor
                    ));
        end
      end
    end
  end

  // The neighbour word shares the race word's row and no line writes it, so the cycle in which it
  // comes back clean after a flip gives the patrol phase of the row.
  bit neighbour_watch = 1'b0;
  bit neighbour_dirty = 1'b0;
  longint neighbour_clean_at = -1;

  always @(negedge clk_i) begin
    if (neighbour_watch) begin
      if (!clean(RaceNeighbour)) neighbour_dirty = 1'b1;
      else if (neighbour_dirty) begin
        neighbour_dirty = 1'b0;
        neighbour_clean_at = cycle;
      end
    end
  end

  // next cycle at which patrol reads the row, a whole number of passes after the calibration
  function automatic longint next_visit(longint calibrated);
    longint t;
    t = calibrated;
    while (t < cycle + 64) t += Pass;
    return t;
  endfunction

  // both words flipped just before the visit, so the repair finds a CE in the race word
  task automatic race_flips(longint visit, int race_bit);
    while (cycle < visit - 3) @(posedge clk_i);
    flip(RaceNeighbour, race_bit + 1);
    flip(RaceWord, race_bit);
  endtask

  task automatic run_repair_race();
    longint calibrated;
    longint started;
    bit ok;
    int offsets[4];
    offsets = '{-2, 0, 1, 3};
    wait_mark(1, 20000, ok);
    if (!ok) return;

    // patrol phase of the row
    neighbour_watch = 1'b1;
    flip(RaceNeighbour, 3);
    started = cycle;
    while (neighbour_clean_at < started && cycle - started < Pass + PassMargin) @(posedge clk_i);
    check(neighbour_clean_at >= started, "patrol repaired the neighbour of the race word");
    if (neighbour_clean_at < started) return;
    calibrated  = neighbour_clean_at;

    // stores of a rising value every other cycle against repairs of the row
    race_floor  = stored_value(RaceWord);
    race_sticky = 1'b0;
    race_watch  = 1'b1;
    for (int k = 0; k < 2 && mark == 1; k++) begin
      started = cycle;
      race_flips(next_visit(calibrated), 5 + k);
      race_store_met = 1'b1;
      repeat (60) @(posedge clk_i);
      if (neighbour_clean_at > started) calibrated = neighbour_clean_at;
    end
    wait_mark(2, 400000, ok);
    if (!ok) return;
    repeat (20) @(posedge clk_i);
    check(clean(RaceWord) && tb_top.dmem_peek(RaceWord) == dmem_expected_word(RaceWord), $sformatf(
          "the race word holds the last store %08h (%08h)",
          dmem_expected_word(
              RaceWord
          ),
          tb_top.dmem_peek(
              RaceWord
          )
          ));

    // DMA writes of the row's beat around the repair; the beat also writes the neighbour, so the
    // phase is not taken from these rounds
    for (int k = 0; k < 2; k++) begin
      longint visit;
      word_t  want;
      visit = next_visit(calibrated);
      race_flips(visit, 20 + k);
      while (cycle < visit + offsets[k]) @(posedge clk_i);
      tb_top.u_dma.queue_directed(1'b1, {RaceWord[31:5], 5'd0});
      want = tb_top.u_dma.directed_q[$].data[0][32*RaceWord[4:2]+:32];
      race_newest = want;
      race_landed = 1'b0;
      race_sticky = 1'b1;
      repeat (60) @(posedge clk_i);
      check(clean(RaceWord) && tb_top.dmem_peek(RaceWord) == want, $sformatf(
            "DMA write at offset %0d from the repair: race word %08h, written %08h",
            offsets[k],
            tb_top.dmem_peek(
                RaceWord
            ),
            want
            ));
      race_dma_met = 1'b1;
    end

    // debug writes, with the core halted and patrol running on
    for (int k = 2; k < 4; k++) begin
      longint visit;
      word_t  want;
      tb_top.u_apb.halt(ok);
      if (!ok) return;
      visit = next_visit(calibrated);
      want = $urandom();
      started = cycle;
      tb_top.u_apb.write(DBG_MEMADDR, RaceWord);
      race_flips(visit, 26 - k);
      while (cycle < visit + offsets[k] - 3) @(posedge clk_i);
      race_newest = want;
      race_landed = 1'b0;
      tb_top.u_apb.write(DBG_MEMDATA, want);
      repeat (40) @(posedge clk_i);
      check(clean(RaceWord) && tb_top.dmem_peek(RaceWord) == want, $sformatf(
            "debug write at offset %0d from the repair: race word %08h, written %08h",
            offsets[k],
            tb_top.dmem_peek(
                RaceWord
            ),
            want
            ));
      race_debug_met = 1'b1;
      if (neighbour_clean_at > started) calibrated = neighbour_clean_at;
      tb_top.resume_core();
    end
    race_watch = 1'b0;
    neighbour_watch = 1'b0;
    $display(
        "%s: the race word never went back over two stores, two DMA writes and two debug writes",
        test_name);
  endtask

  // DMA write beats seen at the slave port: last value of each byte before and after a cycle
  bit dma_watch = 1'b0;
  longint dma_split = 0;
  word_t aw_addr[$];
  int w_beat = 0;
  byte unsigned val_before[word_t];
  byte unsigned val_after[word_t];

  always @(posedge clk_i) begin
    if (dma_watch) begin
      if (dma_req_i.aw_valid && dma_rsp_i.aw_ready) aw_addr.push_back(dma_req_i.aw.addr);
      if (dma_req_i.w_valid && dma_rsp_i.w_ready && aw_addr.size() != 0) begin
        word_t base;
        base = {aw_addr[0][31:5], 5'd0} + 32 * w_beat;
        for (int b = 0; b < 32; b++) begin
          if (!dma_req_i.w.strb[b]) continue;
          if (cycle > dma_split) val_after[base+b] = dma_req_i.w.data[8*b+:8];
          else val_before[base+b] = dma_req_i.w.data[8*b+:8];
        end
        w_beat++;
        if (dma_req_i.w.last) begin
          w_beat = 0;
          void'(aw_addr.pop_front());
        end
      end
    end
  end

  task automatic run_init_dma();
    longint start;
    longint beats;
    longint swept;
    int lost;
    int wrong;
    int kept;
    bit ok;
    wait_mark(1, 20000, ok);
    if (!ok) return;
    dma_split = 64'h7FFF_FFFF_FFFF_FFFF;
    dma_watch = 1'b1;
    tb_top.u_dma.stream_lo = DMA_WIN_LO;
    tb_top.u_dma.stream_hi = DMA_WIN_HI;
    tb_top.u_dma.stream_next = DMA_WIN_LO;
    tb_top.u_dma.stream_read = 1'b0;
    start = cycle;
    beats = tb_top.u_dma.w_beats;
    tb_top.u_dma.mode = DMA_STREAM;
    wait_mark(2, 20000, ok);
    if (!ok) return;
    dma_split = cycle;
    swept = cycle - start;
    beats = tb_top.u_dma.w_beats - beats;
    init_under_dma = beats > 0;
    $display("%s: DMA wrote %0d beats in the %0d cycles from mark 1 to the end of the sweep",
             test_name, beats, swept);
    check(beats * 4 + 32 >= swept, "DMA served at least once in every 4 cycles through the sweep");
    wait_mark(3, 20000, ok);
    tb_top.u_dma.drain();
    dma_watch = 1'b0;

    // written after the sweep: kept; before: kept or zero; never written: zero
    lost = 0;
    wrong = 0;
    kept = 0;
    for (word_t a = DMA_WIN_LO; a < DMA_WIN_HI; a += 4) begin
      word_t value;
      value = tb_top.dmem_peek(a);
      if (!clean(a)) wrong++;
      for (int b = 0; b < 4; b++) begin
        byte unsigned seen;
        seen = value[8*b+:8];
        if (val_after.exists(a + b)) begin
          if (seen != val_after[a+b]) lost++;
        end else if (val_before.exists(a + b)) begin
          if (seen == val_before[a+b] && seen != 0) kept++;
          else if (seen != 0) wrong++;
        end else if (seen != 0) wrong++;
      end
    end
    $display(
        "%s: %0d bytes written after the sweep, %0d before it of which %0d survived; %0d lost, %0d wrong",
        test_name, val_after.size(), val_before.size(), kept, lost, wrong);
    check(lost == 0, $sformatf("%0d bytes of DMA writes granted after the sweep were lost", lost));
    check(wrong == 0, $sformatf(
          "%0d words or bytes of bank 3 hold neither zero nor their DMA value, or bad check bits",
          wrong
          ));
    results_at_end();
  endtask

  task automatic flip_fill(int salt);
    for (int i = 0; i < FillWords; i++) flip(FillBase + 4 * i, (i * 7 + salt) % 39);
  endtask

  task automatic run_init_repair();
    int bad;
    bit ok;
    wait_mark(1, 20000, ok);
    if (!ok) return;
    flip_fill(1);
    wait_mark(2, 3 * Pass, ok);
    if (!ok) return;
    bad = rows_not_zero(MARK_ADDR);
    init_over_repair = 1'b1;
    check(bad == 0, $sformatf(
          "the sweep over pending repairs zeroed every row (%0d rows not zero)", bad));
    check(clean(MARK_ADDR), "the mark word has its check bits");
  endtask

  // rows of the memory at the reset
  logic [ROW_W-1:0] snap_data[HALF_BANKS][HB_ROWS];
  logic [63:0] snap_chk[HALF_BANKS][HB_ROWS];

  function automatic void snapshot();
    for (int h = 0; h < HALF_BANKS; h++) begin
      for (int r = 0; r < HB_ROWS; r++) begin
        snap_data[h][r] = tb_top.hb_peek(h, r);
        snap_chk[h][r]  = chk_row(h, r);
      end
    end
  endfunction

  function automatic int rows_changed();
    int n;
    n = 0;
    for (int h = 0; h < HALF_BANKS; h++) begin
      for (int r = 0; r < HB_ROWS; r++) begin
        if (tb_top.hb_peek(h, r) !== snap_data[h][r] || chk_row(h, r) !== snap_chk[h][r]) n++;
      end
    end
    return n;
  endfunction

  // the filled words as the stores left them, taken at mark 1 before a sweep clears the shadow
  word_t fill_value[FillWords];

  function automatic void fill_expected();
    for (int i = 0; i < FillWords; i++) fill_value[i] = dmem_expected_word(FillBase + 4 * i);
  endfunction

  // filled words hold their store or zero, with matching check bits, when no flip is left
  function automatic int fill_torn(bit flipped);
    int n;
    n = 0;
    for (int i = 0; i < FillWords; i++) begin
      word_t a;
      word_t value;
      a = FillBase + 4 * i;
      value = tb_top.dmem_peek(a);
      if (flipped) begin
        if (stored_value(a) != fill_value[i] && stored_value(a) != 0) n++;
      end else if (!clean(a) || (value != 0 && value != fill_value[i])) n++;
    end
    return n;
  endfunction

  word_t release_data[VEC_WORDS];
  bit release_seen = 1'b0;

  always @(posedge clk_i) begin
    if (dma_rsp_i.r_valid && dma_req_i.r_ready && dma_rsp_i.r.id == 4'(ReleaseReadId) &&
        !release_seen) begin
      for (int w = 0; w < VEC_WORDS; w++) release_data[w] = dma_rsp_i.r.data[32*w+:32];
      release_seen = 1'b1;
    end
  end

  // a core reset in mid-repair or mid-sweep, then the same program again from boot
  task automatic run_reset(bit in_repair);
    longint halts_before;
    word_t value;
    word_t probe;
    longint waited;
    int torn;
    bit ok;
    wait_mark(1, 20000, ok);
    if (!ok) return;
    fill_expected();
    if (in_repair) begin
      flip_fill(5);
      waited = -1;
      for (longint i = 0; i < Pass + PassMargin && waited < 0; i++) begin
        for (int r = 0; r < FillWords && waited < 0; r += VEC_WORDS) begin
          if (clean(FillBase + 4 * r)) waited = i;
        end
        if (waited < 0) @(posedge clk_i);
      end
      check(waited >= 0, "patrol repaired a row of the filled words");
      repeat ($urandom_range(3)) @(posedge clk_i);
      reset_in_repair = waited >= 0;
    end else begin
      repeat ($urandom_range(700, 150)) @(posedge clk_i);
      reset_in_sweep = 1'b1;
    end

    // the first access after the release reads a row of the filled words
    probe = FillBase + 32'h40;
    tb_top.u_dma.win_lo = FillBase;
    tb_top.u_dma.probe_reset = 1'b1;
    for (int b = 0; b < 64; b++) tb_top.u_dma.unknown[probe+b] = 1'b1;
    release_seen = 1'b0;
    tb_top.at_random_phase();
    tb_top.rst_n = 1'b0;
    lockstep_on  = 1'b0;
    #1ps;
    torn = fill_torn(in_repair);
    check(torn == 0, $sformatf(
          "%0d filled words hold neither their store nor zero at the reset", torn));

    // the core runs on up to the second edge, when its reset takes hold
    repeat (2) @(posedge clk_i);
    #1ps;
    snapshot();
    repeat (4) @(posedge clk_i);
    check(rows_changed() == 0, "no row is written after the second edge of the core reset");

    // the program again, the memory as the reset left it
    if (smg_dpi_init(
            tb_top.program_name, seed, int'(tb_top.FPU_EN), int'(tb_top.ICACHE_EN)
        ) != 0) begin
      check(1'b0, "the model builds the program again");
      return;
    end
    run_clear();
    tb_top.u_dma.forget();
    for (int b = 0; b < 64; b++) tb_top.u_dma.unknown[probe+b] = 1'b1;
    tb_top.u_apb.set_halt_on_reset(1'b1);
    halts_before = halts;
    tb_top.release_core();
    @(posedge clk_i);
    #1ps;
    check(dma_req_i.ar_valid, "a DMA read is presented in the first cycle after rst_ni");
    ok = 1'b0;
    for (int i = 0; i < 400 && !ok; i++) begin
      @(posedge clk_i);
      ok = halts > halts_before && halted_i;
    end
    check(ok, "the core halts on reset");
    for (int i = 0; i < 100 && !release_seen; i++) @(posedge clk_i);
    check(release_seen, "the DMA read of the first cycle is answered");
    for (int w = 0; w < VEC_WORDS; w++) begin
      word_t want;
      want = snap_data[hb_of(probe+4*w)][probe[15:6]][32*w+:32];
      check(release_data[w] == want, $sformatf(
            "the first DMA read returns %08h at %08h, the memory holds %08h",
            release_data[w],
            probe + 4 * w,
            want
            ));
    end
    check(rows_changed() == 0, "the memory keeps its contents and check bits across the reset");
    tb_top.u_apb.reg_read(DREG_SYS, SR_ECCCTL, value);
    check(value == CtlReset, $sformatf(
          "ECCCTL reads %08h after the reset, %08h expected", value, CtlReset));
    tb_top.u_apb.reg_read(DREG_SYS, SR_ECCSTAT, value);
    check(value == 0, $sformatf("ECCSTAT reads %08h after the reset, no sweep left running", value
          ));
    tb_top.u_apb.set_halt_on_reset(1'b0);
    tb_top.resume_core();
  endtask

  // Each case checks the condition of its cover point too, because the coverage runs leave the
  // scrub cases out for their length.
  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    if ($test$plusargs("ecc_figures")) run_figures();
    case (name)
      "case_ecc_patrol_fir": begin
        run_patrol_fir();
        check(patrol_repaired, "patrol found and repaired the flipped word");
        results_at_end();
      end
      "case_ecc_repair_race": begin
        run_repair_race();
        check(race_store_met && race_dma_met && race_debug_met,
              "the repair met a store, a DMA write and a debug write");
        results_at_end();
      end
      "case_ecc_init_dma": begin
        run_init_dma();
        check(init_under_dma, "DMA beats were granted during the sweep");
      end
      "case_ecc_init_repair": begin
        run_init_repair();
        check(init_over_repair, "the sweep started over a pending repair");
      end
      "case_ecc_reset_repair": begin
        run_reset(1'b1);
        check(reset_in_repair, "the reset fell while a repair was seen");
      end
      "case_ecc_reset_sweep": begin
        run_reset(1'b0);
        check(reset_in_sweep, "the reset fell during the sweep");
      end
      default: ;
    endcase
  end

endmodule

// The cases run beside tb_top's own sequence, which loads the program and ends the run.
bind tb_top smg_tb_cases_scrub u_cases_scrub (
    .clk_i    (clk),
    .halted_i (halted),
    .dma_req_i(axi_s_req),
    .dma_rsp_i(axi_s_rsp),
    .apb_rsp_i(apb_rsp)
);
