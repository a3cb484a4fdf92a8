package smg_tb_pkg;

  import smg_pkg::*;

  // reference model
  import "DPI-C" function int smg_dpi_init(
    input string test,
    input int seed,
    input int fpu_en,
    input int icache_en
  );
  import "DPI-C" function void smg_dpi_blocks(input int blocks);
  import "DPI-C" function void smg_dpi_dcache(
    input int en,
    input int sets,
    input int unsigned device_base
  );
  import "DPI-C" function void smg_dpi_bus(
    input int write,
    input int unsigned addr,
    input int size,
    input longint cycle
  );
  import "DPI-C" function int smg_dpi_bus_left();
  import "DPI-C" function int unsigned smg_dpi_boot();
  import "DPI-C" function int unsigned smg_dpi_tcm_word(input int unsigned byte_offset);
  import "DPI-C" function int unsigned smg_dpi_dmem_word(input int unsigned byte_addr);
  import "DPI-C" function void smg_dpi_dma_written(
    input int unsigned byte_addr,
    input int unsigned value
  );
  import "DPI-C" function int unsigned smg_dpi_ext_word(input int unsigned byte_addr);
  import "DPI-C" function int smg_dpi_ext_error(input int unsigned byte_addr);
  import "DPI-C" function int unsigned smg_dpi_ext_now(input int unsigned byte_addr);
  import "DPI-C" function void smg_dpi_rec_begin(
    input longint cycle,
    input int kind,
    input int unsigned pc,
    input int unsigned next_pc,
    input int count,
    input int cause,
    input int detail,
    input int unsigned fault_addr,
    input int irq_src,
    input int irq_level
  );
  import "DPI-C" function void smg_dpi_rec_wr(
    input int file,
    input int kbank,
    input int index,
    input int count,
    input bit [255:0] data
  );
  import "DPI-C" function void smg_dpi_rec_acc(
    input int block,
    input int mask,
    input bit [319:0] data
  );
  import "DPI-C" function void smg_dpi_rec_st(
    input int port,
    input int unsigned addr,
    input int count,
    input bit [255:0] data,
    input int uncached
  );
  import "DPI-C" function int smg_dpi_rec_end();
  import "DPI-C" function int smg_dpi_done();
  import "DPI-C" function int smg_dpi_result(
    input  string key,
    output real   value
  );
  import "DPI-C" function int unsigned smg_dpi_recent_access(input int k);
  import "DPI-C" function void smg_dpi_dbg_reset();
  import "DPI-C" function void smg_dpi_dbg_release();
  import "DPI-C" function void smg_dpi_dbg_dpc_either(input int unsigned pc);
  import "DPI-C" function int smg_dpi_dbg_access(
    input int write,
    input int addr,
    input int unsigned wdata,
    input int unsigned rdata,
    input int err,
    input int core_reset,
    input int check
  );

  // data-memory code
  import "DPI-C" function int unsigned smg_dpi_ecc_encode(input int unsigned data);
  import "DPI-C" function void smg_dpi_ecc_flip(
    input int unsigned addr,
    input int bit_index,
    input int sure
  );
  import "DPI-C" function longint unsigned smg_dpi_ecc_mask(input int unsigned addr);
  import "DPI-C" function void smg_dpi_ecc_written(input int unsigned addr);
  import "DPI-C" function int smg_dpi_ecc_view(
    input int unsigned addr,
    input int en,
    input int unsigned value,
    output int unsigned data,
    output int unsigned alt,
    output int syn,
    output int certain
  );
  import "DPI-C" function int smg_dpi_ecc_ctl();
  import "DPI-C" function int smg_dpi_ecc_inits();
  import "DPI-C" function int smg_dpi_ecc_dma_issue(
    input int ce,
    input int ue
  );
  import "DPI-C" function void smg_dpi_ecc_dma_done(
    input int token,
    input int pend_ce,
    input int pend_ue,
    input int ce,
    input int ce_certain,
    input int ue,
    input int unsigned row
  );
  import "DPI-C" function int smg_dpi_ecc_stat_check(input int unsigned value);
  import "DPI-C" function int smg_dpi_ecc_stat_read(output int unsigned value);
  import "DPI-C" function int smg_dpi_ecc_note(
    output int quiet,
    output int cleared
  );
  import "DPI-C" function int smg_dpi_ahead_quarter(input int lines);
  import "DPI-C" function int unsigned smg_dpi_ahead_word(input int k);

  // directed programs write their marks and results here
  localparam word_t MARK_ADDR = 32'h0000_0080;
  localparam word_t RESULT_BASE = 32'h0000_0100;

  // data-memory window of DMA traffic (bank 3) and the top of the program TCM
  localparam word_t DMA_WIN_LO = 32'h0003_0000;
  localparam word_t DMA_WIN_HI = 32'h0004_0000;
  localparam word_t DMA_TCM_LO = 32'h0008_FC00;
  localparam word_t DMA_TCM_HI = 32'h0009_0000;

  // a DMA write beat as the slave took it: its burst, row address, payload and the times of its W
  // and AW handshakes (-1 while the AW waits)
  typedef struct {
    int serial;
    bit expect_err;
    word_t addr;
    logic [255:0] data;
    logic [31:0] strb;
    realtime taken;
    realtime aw_taken;
  } beat_note_t;

  // DMA traffic kinds
  typedef enum int {
    DMA_OFF,
    DMA_RANDOM,
    DMA_STREAM,
    DMA_SWEEP,
    DMA_WORD
  } dma_mode_e;

  // run state
  string test_name = "";
  int seed = 1;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  bit lockstep_on = 1'b0;
  bit stop_request = 1'b0;
  longint records = 0;
  longint commits = 0;
  longint interrupts = 0;
  longint exceptions = 0;
  longint halts = 0;

  // rst_ni as the debug port sees it: 0 out of reset, 1 in reset, 2 within a few edges of a change
  int core_reset_view = 0;

  // last record, for directed checks
  typedef struct {
    longint cycle;
    int kind;
    word_t pc;
    word_t next_pc;
    int irq_src;
    int irq_level;
    int cause;
  } rec_note_t;

  rec_note_t last_rec;

  // last committed write of each J register, with the time of its record
  word_t j_value[32];
  realtime j_time[32];
  longint j_writes[32];
  realtime last_rec_time = 0;
  event rec_event;
  word_t mark = '0;
  longint mark_cycle = 0;
  event mark_event;

  // committed data memory: bytes written by record stores over the initial image
  byte unsigned shadow[int unsigned];

  // uncached writes seen on the AXI master, matched against record stores
  typedef struct {
    word_t addr;
    logic [31:0] strb;
    logic [255:0] data;
  } bus_write_t;

  bus_write_t bus_writes[$];

  // ecc_ue_o and ecc_ce_o of the core
  logic [1:0] ecc_outputs = '0;
  bit ecc_outputs_on = 1'b0;
  int ecc_inits_seen = 0;
  bit dmem_swept = 1'b0;
  longint ecc_en_changed = -1000;
  int ecc_ctl_last = 32'h800;

  // check bits of a half-bank row, word w at bits 7w+6:7w
  function automatic logic [63:0] ecc_check_row(logic [255:0] row);
    logic [63:0] c;
    c = '0;
    for (int w = 0; w < 8; w++) c[7*w+:7] = 7'(smg_dpi_ecc_encode(row[32*w+:32]));
    return c;
  endfunction

  function automatic void note_fail(string what);
    failed++;
    $display("FAIL %s seed %0d cycle %0d: %s", test_name, seed, cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else note_fail(what);
  endfunction

  // Levels of ecc_ce_o (bit 0) and ecc_ue_o (bit 1) expected in given cycles, judged against the
  // levels sampled in those cycles. Each is judged two cycles late, because a clear that acts in
  // its cycle may be heard only a cycle later (the debugger's), and such a clear hides a rise.
  typedef struct {
    longint at;
    bit [1:0] mask;
    bit [1:0] level;
    bit unless_cleared;
    bit read;
    string what;
  } ecc_expect_t;

  ecc_expect_t ecc_expects[$];
  logic [1:0] ecc_levels[longint];
  bit [1:0] ecc_clears[longint];
  longint ecc_rises_checked = 0;
  longint ecc_lows_checked = 0;
  longint ecc_reads_checked = 0;

  function automatic void ecc_expect(longint at, bit [1:0] mask, bit [1:0] level,
                                     bit unless_cleared, string what, bit read = 1'b0);
    ecc_expects.push_back('{at, mask, level, unless_cleared, read, what});
  endfunction

  // the levels of this cycle, sampled at its closing edge
  function automatic void ecc_sample();
    if (ecc_outputs_on) ecc_levels[cycle] = ecc_outputs;
  endfunction

  function automatic void ecc_expects_check();
    ecc_expect_t keep[$];
    longint stale[$];
    foreach (ecc_expects[i]) begin
      ecc_expect_t x;
      x = ecc_expects[i];
      if (x.at > cycle - 2) begin
        keep.push_back(x);
        continue;
      end

      // no sample while the core was in reset
      if (!ecc_levels.exists(x.at)) continue;
      if (x.read) ecc_reads_checked++;
      for (int b = 0; b < 2; b++) begin
        if (!x.mask[b]) continue;
        if (x.unless_cleared && ecc_clears.exists(x.at) && ecc_clears[x.at][b]) continue;
        if (x.level[b]) ecc_rises_checked++;
        else ecc_lows_checked++;
        check(ecc_levels[x.at][b] === x.level[b], $sformatf(
              "%s is %b in cycle %0d, expected %b: %s",
              b ? "ecc_ue_o" : "ecc_ce_o",
              ecc_levels[x.at][b],
              x.at,
              x.level[b],
              x.what
              ));
      end
    end
    ecc_expects = keep;

    // history
    foreach (ecc_levels[at]) if (at < cycle - 8) stale.push_back(at);
    foreach (stale[i]) ecc_levels.delete(stale[i]);
    stale.delete();
    foreach (ecc_clears[at]) if (at < cycle - 8) stale.push_back(at);
    foreach (stale[i]) ecc_clears.delete(stale[i]);
  endfunction

  function automatic void ecc_history_reset();
    ecc_expects.delete();
    ecc_levels.delete();
    ecc_clears.delete();
  endfunction

  // The line or debug access that ended in this cycle reported its events here, and read or wrote
  // ECCSTAT in cycle acted. A read is not compared with a flag that the same line clears.
  function automatic void ecc_outputs_follow(string source, longint acted);
    int quiet;
    int cleared;
    int reported;
    int unsigned stat;
    if (!ecc_outputs_on) return;
    reported = smg_dpi_ecc_note(quiet, cleared);
    if (cleared != 0) begin
      ecc_clears[acted] = ecc_clears.exists(acted) ? ecc_clears[acted] | 2'(cleared) : 2'(cleared);
      ecc_expect(acted, 2'(cleared), 2'b00, 1'b0, {"in the cycle of a clear by ", source});
    end
    if ((reported & quiet) != 0) begin
      ecc_expect(cycle, 2'(reported & quiet), 2'b00, 1'b0, $sformatf(
                 "in the cycle of an event reported by %s while its class was clear", source));
    end
    if (reported != 0) begin
      ecc_expect(cycle + 1, 2'(reported), 2'b11, 1'b1, $sformatf(
                 "in the cycle after an event reported by %s in cycle %0d", source, cycle));
    end
    if (smg_dpi_ecc_stat_read(stat) != 0 && (2'b11 & ~2'(cleared)) != 0) begin
      ecc_expect(acted, 2'b11 & ~2'(cleared), stat[2:1], 1'b0, $sformatf(
                 "in the cycle in which %s read ECCSTAT %08h", source, stat), 1'b1);
    end
  endfunction

  function automatic byte unsigned dmem_expected(int unsigned addr);
    if (shadow.exists(addr)) return shadow[addr];
    if (dmem_swept) return 8'h00;
    return 8'(smg_dpi_dmem_word(addr & ~32'h3) >> (8 * (addr & 3)));
  endfunction

  function automatic word_t dmem_expected_word(int unsigned addr);
    word_t w;
    for (int i = 0; i < 4; i++) w[8*i+:8] = dmem_expected(addr + i);
    return w;
  endfunction

  // cleared at every model start
  function automatic void run_clear();
    shadow.delete();
    bus_writes.delete();
    stop_request = 1'b0;
    mark = '0;
    dmem_swept = 1'b0;
    ecc_inits_seen = 0;
    ecc_ctl_last = 32'h800;
  endfunction

  function automatic bit in_dmem(word_t addr);
    return addr < DMEM_BASE + DMEM_SIZE && addr >= DMEM_BASE;
  endfunction

  function automatic bit in_ptcm(word_t addr);
    return addr >= PTCM_BASE && addr < PTCM_BASE + PTCM_SIZE;
  endfunction

endpackage
