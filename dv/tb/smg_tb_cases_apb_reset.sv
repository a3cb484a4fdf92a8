module smg_tb_cases_apb_reset
  import smg_pkg::*;
  import smg_tb_pkg::*;
#(
    parameter realtime Period = 2.778ns
) (
    input logic     clk_i,
    input logic     dbg_rst_ni,
    input logic     halted_i,
    input apb_req_t apb_req_i,
    input apb_rsp_t apb_rsp_i
);

  // Figures of the specification that this test measures, each given here only. NoFigure marks one
  // that the specification does not state; the test then reports what it measures and holds it to
  // Bound alone.
  localparam int NoFigure = -1;

  // edge after the fall of dbg_rst_ni at which the debug unit is cleared
  localparam int ClearEdge = 2;

  // first edge after the rise of dbg_rst_ni at which the port takes a transfer (debug chapter,
  // Resets: the port reset rises one edge after the unit's at the second)
  localparam int TakeEdge = 4;

  // a write whose setup phase the assertion cuts never takes effect
  localparam bit SetupCutTakes = 1'b0;
  localparam int HaltFigure = NoFigure;
  localparam int StepFigure = NoFigure;
  localparam int ResumeFigure = NoFigure;
  localparam int Bound = 200;

  typedef enum int {
    CLASS_CONTROL,
    CLASS_STATE,
    CLASS_REGDATA,
    CLASS_MEM_DATA,
    CLASS_MEM_TCM,
    CLASS_PERF,
    CLASS_REFUSED
  } class_e;
  localparam int Classes = 7;

  // least and most PREADY wait states of an APB transfer of each class
  function automatic void wait_figure(class_e c, output int least, output int most);
    case (c)
      CLASS_CONTROL: {least, most} = {2, 2};
      CLASS_STATE: {least, most} = {2, 2};
      CLASS_REGDATA: {least, most} = {4, 4};
      CLASS_MEM_DATA: {least, most} = {3, NoFigure};
      CLASS_MEM_TCM: {least, most} = {3, NoFigure};
      CLASS_PERF: {least, most} = {2, 2};
      default: {least, most} = {2, 2};
    endcase
  endfunction

  function automatic string class_name(class_e c);
    case (c)
      CLASS_CONTROL: return "debug registers (DCTRL, DSTATUS, BPADDR, BPCTRL, WP, REGSEL, MEMADDR)";
      CLASS_STATE: return "DPC and DLEVEL";
      CLASS_REGDATA: return "REGDATA";
      CLASS_MEM_DATA: return "MEMDATA on data memory";
      CLASS_MEM_TCM: return "MEMDATA on the program TCM";
      CLASS_PERF: return "PERF";
      default: return "refused at the decode (PSLVERR)";
    endcase
  endfunction

  localparam word_t InfoAddr = 32'h0000_0400;
  localparam int IrqSource = 9;

  localparam word_t CtrlHalt = 32'h1;
  localparam word_t CtrlResume = 32'h2;
  localparam word_t CtrlStep = 32'h4;
  localparam word_t CtrlHaltOnReset = 32'h8;

  localparam logic [APB_AW-1:0] Wp1Lo = 12'h038;
  localparam logic [APB_AW-1:0] Wp1Hi = 12'h03C;
  localparam logic [APB_AW-1:0] Unlisted = 12'h0FC;

  // words the loop never reaches: data memory, the program TCM, and PCs and data far from the loop
  localparam word_t MemWords = 32'h0000_3000;
  localparam word_t TcmWords = 32'h0008_E000;
  localparam word_t FarPc = 32'h0008_D000;
  localparam word_t FarData = 32'h0000_3F00;

  localparam int Kinds = 20;
  localparam int Rounds = 12 * Kinds;
  localparam int SkewMax = 4;
  localparam int WatchCycles = 60;
  localparam int WatchLinesMin = 15;
  localparam int Repeats = 8;

  // times in picoseconds; rising edges fall at odd multiples of the half period
  function automatic longint to_ps(realtime t);
    return longint'(t / 1ps);
  endfunction

  function automatic longint half_ps();
    return to_ps(Period / 2);
  endfunction

  function automatic longint period_ps();
    return 2 * half_ps();
  endfunction

  function automatic longint now_ps();
    return to_ps($realtime);
  endfunction

  function automatic longint since_edge(longint t);
    return t < half_ps() ? t + half_ps() : (t - half_ps()) % period_ps();
  endfunction

  function automatic longint edge_at_or_before(longint t);
    return t - since_edge(t);
  endfunction

  function automatic int edge_index(longint t, longint base);
    return t < 0 ? -1 : int'((t - base) / period_ps());
  endfunction

  function automatic word_t info(int index);
    return dmem_expected_word(InfoAddr + 4 * index);
  endfunction

  // the program's PCs and words
  word_t loop_pc[5];
  word_t after_pc;
  word_t load_word;
  word_t store_word;

  // APB responses: every change must fall on a clock edge or at an assertion of dbg_rst_ni, and
  // PREADY must be low at every edge while the port refuses
  bit watching = 1'b0;
  longint assert_ps = -1;
  int rsp_between = 0;
  longint rsp_changes = 0;
  bit refusing = 1'b0;

  always @(apb_rsp_i) begin
    if (watching) begin
      longint t;
      t = now_ps();
      rsp_changes++;
      if (since_edge(t) != 0 && t != assert_ps) begin
        rsp_between++;
        if (rsp_between <= 10) begin
          note_fail($sformatf(
                    "APB response changed to PREADY %b PSLVERR %b PRDATA %08h %0d ps after a rising edge",
                    apb_rsp_i.pready,
                    apb_rsp_i.pslverr,
                    apb_rsp_i.prdata,
                    since_edge(
                        t
                    )
                    ));
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (refusing && apb_rsp_i.pready !== 1'b0) begin
      note_fail($sformatf(
                "PREADY %b at an edge while the port must refuse (dbg_rst_ni %b)",
                apb_rsp_i.pready,
                dbg_rst_ni
                ));
    end
  end

  // change times of halted_o
  longint halted_rise_ps = -1;
  longint halted_fall_ps = -1;
  always @(posedge halted_i) halted_rise_ps = now_ps();
  always @(negedge halted_i) halted_fall_ps = now_ps();

  // records since capture was set, with their times
  typedef struct {
    rec_note_t rec;
    longint at;
  } seen_t;
  seen_t seen[$];
  bit capture = 1'b0;

  always @(rec_event) begin
    if (capture) seen.push_back('{last_rec, now_ps()});
  end

  function automatic int find_kind(int kind);
    foreach (seen[i]) if (seen[i].rec.kind == kind) return i;
    return -1;
  endfunction

  // wait states measured per class
  int wait_min[Classes];
  int wait_max[Classes];
  int wait_count[Classes];
  word_t memaddr_now = '0;
  bit measuring = 1'b1;

  function automatic class_e class_of(logic [APB_AW-1:0] addr, bit err);
    if (err) return CLASS_REFUSED;
    if (addr == DBG_DPC || addr == DBG_DLEVEL) return CLASS_STATE;
    if (addr == DBG_REGDATA) return CLASS_REGDATA;
    if (addr == DBG_MEMDATA) return in_ptcm(memaddr_now) ? CLASS_MEM_TCM : CLASS_MEM_DATA;
    if (addr >= DBG_PERF0) return CLASS_PERF;
    return CLASS_CONTROL;
  endfunction

  function automatic void note_wait(logic [APB_AW-1:0] addr, bit err, int waits);
    class_e c;
    c = class_of(addr, err);
    if (wait_count[c] == 0 || waits < wait_min[c]) wait_min[c] = waits;
    if (wait_count[c] == 0 || waits > wait_max[c]) wait_max[c] = waits;
    wait_count[c]++;
  endfunction

  // One transfer, driven here so that its edges are known: the setup phase follows the next edge.
  // The model sees it when to_model is set.
  longint answer_ps;

  task automatic drive(input bit is_write, input logic [APB_AW-1:0] addr, input word_t wdata,
                       input bit to_model, output word_t rdata, output bit err, output int waits);
    bit answered;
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
    waits = 0;
    answered = 1'b0;
    while (!answered && waits < Bound) begin
      @(posedge clk_i);
      if (apb_rsp_i.pready === 1'b1) answered = 1'b1;
      else waits++;
    end
    answer_ps = now_ps();
    rdata = apb_rsp_i.prdata;
    err = apb_rsp_i.pslverr;
    tb_top.u_apb.req_q <= '0;
    check(answered, $sformatf(
          "APB %s %03h answered within %0d cycles", is_write ? "write" : "read", addr, Bound));
    if (!answered) return;
    if (measuring) note_wait(addr, err, waits);
    if (is_write && !err && addr == DBG_MEMADDR) memaddr_now = {wdata[31:2], 2'b00};
    if (to_model) tb_top.u_apb.to_model(is_write, addr, wdata, rdata, err);
  endtask

  task automatic put(logic [APB_AW-1:0] addr, word_t value, bit expect_err = 1'b0);
    word_t rdata;
    bit err;
    int waits;
    drive(1'b1, addr, value, 1'b1, rdata, err, waits);
    check(err == expect_err, $sformatf(
          "APB write %03h = %08h: PSLVERR %0b, expected %0b", addr, value, err, expect_err));
  endtask

  task automatic get(logic [APB_AW-1:0] addr, output word_t value, input bit expect_err = 1'b0);
    bit err;
    int waits;
    drive(1'b0, addr, '0, 1'b1, value, err, waits);
    check(err == expect_err, $sformatf(
          "APB read %03h: PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  // a read that the model does not see, for a value that the test judges itself
  task automatic peek(logic [APB_AW-1:0] addr, output word_t value, output bit err);
    int waits;
    drive(1'b0, addr, '0, 1'b0, value, err, waits);
  endtask

  task automatic halt_core();
    bit ok;
    if (halted_i) return;
    tb_top.u_apb.halt(ok);
  endtask

  // halt, step and resume latencies in cycles from the edge that answers the DCTRL write
  int halt_lat_min = Bound;
  int halt_lat_max = -1;
  int step_lat_min = Bound;
  int step_lat_max = -1;
  int resume_lat_min = Bound;
  int resume_lat_max = -1;

  task automatic wait_halted_level(bit level);
    for (int i = 0; i < Bound && halted_i !== level; i++) @(posedge clk_i);
    #1ps;
  endtask

  function automatic void latency(string what, int figure, int edges, ref int lo, ref int hi);
    if (edges < lo) lo = edges;
    if (edges > hi) hi = edges;
    if (figure == NoFigure) begin
      check(edges >= 0 && edges <= Bound, $sformatf("%s within %0d cycles (%0d)", what, Bound, edges
            ));
    end else begin
      check(edges >= 0 && edges <= figure, $sformatf(
            "%s within the specification's %0d cycles (%0d)", what, figure, edges));
    end
  endfunction

  task automatic measure_controls();
    for (int i = 0; i < Repeats && !stop_request; i++) begin
      longint answered;
      word_t rdata;
      bit err;
      int waits;
      int rec;

      // halt request while running, then resume
      repeat ($urandom_range(30, 5)) @(posedge clk_i);
      seen.delete();
      capture = 1'b1;
      drive(1'b1, DBG_CTRL, CtrlHalt, 1'b1, rdata, err, waits);
      answered = answer_ps;
      for (int c = 0; c < Bound && find_kind(REC_HALT) < 0; c++) @(posedge clk_i);
      wait_halted_level(1'b1);
      rec = find_kind(REC_HALT);
      check(halted_i === 1'b1 && rec >= 0 && halted_rise_ps >= answered, $sformatf(
            "halt request %0d: halted_o %b, a HALT record %s, halted_o rose %0d ps after the answer",
            i,
            halted_i,
            rec >= 0 ? "seen" : "not seen",
            halted_rise_ps - answered
            ));
      latency("halted_o after the answer of DCTRL.HALT", HaltFigure, edge_index(
              halted_rise_ps, answered), halt_lat_min, halt_lat_max);
      seen.delete();
      drive(1'b1, DBG_CTRL, CtrlResume, 1'b1, rdata, err, waits);
      answered = answer_ps;
      wait_halted_level(1'b0);
      for (int c = 0; c < Bound && find_kind(REC_COMMIT) < 0; c++) @(posedge clk_i);
      rec = find_kind(REC_COMMIT);
      check(halted_i === 1'b0 && rec >= 0, $sformatf(
            "resume %0d: halted_o fell and a line committed", i));
      if (rec >= 0) begin
        latency("the first commit after the answer of DCTRL.RESUME", ResumeFigure, edge_index(
                seen[rec].at, answered), resume_lat_min, resume_lat_max);
      end
      capture = 1'b0;
    end

    // steps from a halt: one line commits and the core halts again
    halt_core();
    for (int i = 0; i < Repeats && !stop_request; i++) begin
      longint answered;
      word_t rdata;
      bit err;
      int waits;
      int commit;
      int rec;
      seen.delete();
      capture = 1'b1;
      drive(1'b1, DBG_CTRL, CtrlStep, 1'b1, rdata, err, waits);
      answered = answer_ps;
      for (int c = 0; c < Bound && find_kind(REC_HALT) < 0; c++) @(posedge clk_i);
      wait_halted_level(1'b1);
      commit = find_kind(REC_COMMIT);
      rec = find_kind(REC_HALT);
      check(commit == 0 && rec == 1 && halted_i === 1'b1, $sformatf(
            "step %0d: one line commits and the core halts again (%0d records)", i, seen.size()));
      if (rec >= 0 && halted_rise_ps >= answered) begin
        latency("halted_o again after the answer of DCTRL.STEP", StepFigure, edge_index(
                halted_rise_ps, answered), step_lat_min, step_lat_max);
      end
      capture = 1'b0;
    end
  endtask

  // the wait states of every class, with the core halted and running
  // expect_err -1 where the specification leaves PSLVERR open (a DPC write while the core runs)
  typedef struct {
    logic [APB_AW-1:0] addr;
    bit is_write;
    int expect_err;
  } probe_t;

  task automatic probe(probe_t p, word_t value);
    word_t rdata;
    bit err;
    int waits;
    if (p.addr == DBG_CTRL) value = '0;
    drive(p.is_write, p.addr, value, 1'b1, rdata, err, waits);
    if (p.expect_err < 0) return;
    check(err == p.expect_err, $sformatf(
          "APB %s %03h: PSLVERR %0b, expected %0d",
          p.is_write ? "write" : "read",
          p.addr,
          err,
          p.expect_err
          ));
  endtask

  task automatic measure_waits();
    word_t  value;
    probe_t halted_probes [$];
    probe_t running_probes[$];
    halted_probes = '{
        '{DBG_CTRL, 1'b1, 0},
        '{DBG_STATUS, 1'b0, 0},
        '{DBG_BPADDR0, 1'b1, 0},
        '{DBG_BPADDR0, 1'b0, 0},
        '{DBG_WP0LO, 1'b1, 0},
        '{DBG_WPCTRL, 1'b0, 0},
        '{DBG_REGSEL, 1'b0, 0},
        '{DBG_MEMADDR, 1'b0, 0},
        '{DBG_DPC, 1'b0, 0},
        '{DBG_DLEVEL, 1'b0, 0},
        '{DBG_PERF0, 1'b0, 0},
        '{DBG_PERF0 + 12'h8, 1'b0, 0},
        '{DBG_STATUS, 1'b1, 1},
        '{Unlisted, 1'b0, 1}
    };
    running_probes = '{
        '{DBG_CTRL, 1'b1, 0},
        '{DBG_STATUS, 1'b0, 0},
        '{DBG_BPADDR0, 1'b1, 0},
        '{DBG_BPCTRL, 1'b0, 0},
        '{DBG_REGSEL, 1'b1, 0},
        '{DBG_MEMADDR, 1'b0, 0},
        '{DBG_DPC, 1'b0, 0},
        '{DBG_DLEVEL, 1'b0, 0},
        '{DBG_PERF0, 1'b0, 0},
        '{DBG_REGDATA, 1'b0, 1},
        '{DBG_MEMDATA, 1'b1, 1},
        '{DBG_DPC, 1'b1, -1}
    };

    halt_core();
    for (int n = 0; n < 3; n++) begin
      word_t dpc;
      foreach (halted_probes[i]) probe(halted_probes[i], FarPc + 32'h40 * n);
      get(DBG_DPC, dpc);
      put(DBG_DPC, dpc);
      for (int f = 0; f < 4; f++) begin
        int index;
        index = f < 2 ? 48 + n : 16 + n;
        put(DBG_REGSEL, word_t'(f) | (word_t'(index) << 8));
        put(DBG_REGDATA, 32'h5A00_0000 + word_t'(16 * f + n));
        get(DBG_REGDATA, value);
      end
      put(DBG_REGSEL, word_t'(DREG_SYS) | (word_t'(0) << 8));
      get(DBG_REGDATA, value);
      put(DBG_MEMADDR, MemWords + 4 * n);
      put(DBG_MEMDATA, 32'hC0DE_0000 + n);
      get(DBG_MEMDATA, value);
      put(DBG_MEMADDR, TcmWords + 4 * n);
      put(DBG_MEMDATA, 32'hC0DE_1000 + n);
      get(DBG_MEMDATA, value);
    end
    put(DBG_BPADDR0, '0);
    put(DBG_WP0LO, '0);

    tb_top.u_apb.resume();
    repeat (10) @(posedge clk_i);
    for (int n = 0; n < 3; n++) begin
      foreach (running_probes[i]) probe(running_probes[i], 32'h0000_0000);
    end
  endtask

  // registers the loop never touches; the test writes them first, so the model checks their reads
  function automatic void spare_reg(int k, output int file, output int index);
    case (k % 4)
      0: begin
        file  = DREG_X;
        index = 48 + (k / 4) % 16;
      end
      1: begin
        file  = DREG_Y;
        index = 48 + (k * 7 / 4) % 16;
      end
      2: begin
        file  = DREG_J;
        index = 16 + (k / 4) % 4;
      end
      default: begin
        file  = DREG_K;
        index = 16 + (k / 4) % 8;
      end
    endcase
  endfunction

  function automatic word_t regsel(int file, int index);
    return word_t'(file) | (word_t'(index) << 8);
  endfunction

  // one round of the sweep

  typedef enum int {
    K_DPC,
    K_DPC_TO_REG,
    K_REG,
    K_REG_TO_DPC,
    K_MEM,
    K_MEM_TCM,
    K_STEP,
    K_RESUME,
    K_HOR_HALTED,
    K_BP_HALTED,
    K_WP_HALTED,
    K_HALT,
    K_BPCTRL,
    K_BPADDR,
    K_WPCTRL,
    K_WPLO,
    K_REG_RUNNING,
    K_MEM_RUNNING,
    K_DPC_RUNNING,
    K_HOR_RUNNING
  } kind_e;

  function automatic string kind_name(kind_e k);
    case (k)
      K_DPC: return "DPC, halted";
      K_DPC_TO_REG: return "DPC, halted, address changed to REGDATA";
      K_REG: return "REGDATA, halted";
      K_REG_TO_DPC: return "REGDATA, halted, address changed to DPC";
      K_MEM: return "MEMDATA on data memory, halted";
      K_MEM_TCM: return "MEMDATA on the program TCM, halted";
      K_STEP: return "DCTRL.STEP, halted";
      K_RESUME: return "DCTRL.RESUME, halted";
      K_HOR_HALTED: return "DCTRL.HALT_ON_RESET, halted";
      K_BP_HALTED: return "BPADDR, halted";
      K_WP_HALTED: return "WP LO, halted";
      K_HALT: return "DCTRL.HALT, running";
      K_BPCTRL: return "BPCTRL, running";
      K_BPADDR: return "BPADDR, running";
      K_WPCTRL: return "WPCTRL, running";
      K_WPLO: return "WP LO, running";
      K_REG_RUNNING: return "REGDATA, running";
      K_MEM_RUNNING: return "MEMDATA, running";
      K_DPC_RUNNING: return "DPC, running";
      default: return "DCTRL.HALT_ON_RESET, running";
    endcase
  endfunction

  typedef enum int {
    ORDER_TOGETHER,
    ORDER_DATA_FIRST,
    ORDER_CONTROL_FIRST,
    ORDER_SCATTERED
  } order_e;

  function automatic string order_name(order_e o);
    case (o)
      ORDER_TOGETHER: return "all at once";
      ORDER_DATA_FIRST: return "address and data first";
      ORDER_CONTROL_FIRST: return "PSEL and PENABLE first";
      default: return "each at its own time";
    endcase
  endfunction

  typedef enum int {
    PHASE_SETUP,
    PHASE_WAIT,
    PHASE_READY
  } phase_e;

  typedef struct {
    kind_e kind;
    bit halted;
    logic [APB_AW-1:0] addr;
    word_t data;
    logic [APB_AW-1:0] new_addr;
    word_t new_data;
    bit new_write;
    int cycle_in;
    realtime offset;
    order_e order;
    int hold;
    realtime rise;
    bit offer;
    word_t offer_data;
    bit first_write;
    bit allow_halt;
    bit dpc_may;
    bit reg_may;
    bit mem_may;
    bit no_early_resume;
    bit straddle;
  } round_t;

  // values of the round: DPC, the target register and word, and their old, written, changed and
  // offered values
  word_t old_dpc;
  word_t dpc_word;
  word_t dpc_changed;
  word_t dpc_offered;
  int reg_file;
  int reg_index;
  word_t reg_old;
  word_t reg_word;
  word_t mem_addr;
  word_t mem_old;
  word_t mem_word;

  function automatic realtime assert_offset(int k, int cycle_in);
    case (k % 9)
      0: return cycle_in == 0 ? 1ps : 0.0;
      1: return 1ps;
      2: return 2ps;
      3: return Period / 4;
      4: return Period / 2;
      5: return Period / 2 + 1ps;
      6: return Period - 3ps;
      7: return Period - 2ps;
      default: return ($urandom_range(int'(period_ps()) - 2, 1)) * 1ps;
    endcase
  endfunction

  function automatic realtime release_phase(int k);
    case (k % 7)
      0: return 1ps;
      1: return 2ps;
      2: return Period / 4;
      3: return Period / 2;
      4: return Period - 2ps;
      5: return Period - 1ps;
      default: return ($urandom_range(int'(period_ps()) - 1, 1)) * 1ps;
    endcase
  endfunction

  int kind_waits[Kinds];

  function automatic round_t plan(int k);
    round_t r;
    int variant;
    int ws;
    r.kind = kind_e'(k % Kinds);
    r.halted = r.kind < K_HALT;
    variant = k / Kinds;
    r.new_write = (variant / 4) % 3 != 1;
    r.data = $urandom;
    r.new_data = ~r.data;
    r.allow_halt = 1'b0;
    r.dpc_may = 1'b0;
    r.reg_may = 1'b0;
    r.mem_may = 1'b0;
    r.no_early_resume = 1'b1;
    case (r.kind)
      K_DPC, K_DPC_RUNNING: begin
        r.addr = DBG_DPC;
        r.data = dpc_word;
        r.new_addr = DBG_DPC;
        r.new_data = dpc_changed;
        r.dpc_may = r.kind == K_DPC;
      end
      K_DPC_TO_REG: begin
        r.addr = DBG_DPC;
        r.data = dpc_word;
        r.new_addr = DBG_REGDATA;
        r.new_data = '1;
        r.dpc_may = 1'b1;
      end
      K_REG, K_REG_RUNNING: begin
        r.addr = DBG_REGDATA;
        r.new_addr = DBG_REGDATA;
        r.reg_may = r.kind == K_REG;
      end
      K_REG_TO_DPC: begin
        r.addr = DBG_REGDATA;
        r.new_addr = DBG_DPC;
        r.new_data = dpc_changed;
        r.reg_may = 1'b1;
      end
      K_MEM, K_MEM_TCM, K_MEM_RUNNING: begin
        r.addr = DBG_MEMDATA;
        r.new_addr = DBG_MEMDATA;
        r.mem_may = r.kind != K_MEM_RUNNING;
      end
      K_STEP: begin
        r.addr = DBG_CTRL;
        r.data = CtrlStep;
        r.new_addr = DBG_CTRL;
        r.new_data = CtrlHalt | CtrlStep | CtrlHaltOnReset;
        r.allow_halt = 1'b1;
        r.no_early_resume = 1'b0;
      end
      K_RESUME: begin
        r.addr = DBG_CTRL;
        r.data = CtrlResume;
        r.new_addr = DBG_CTRL;
        r.new_data = CtrlHalt | CtrlStep;
        r.no_early_resume = 1'b0;
      end
      K_HOR_HALTED: begin
        r.addr = DBG_CTRL;
        r.data = CtrlHaltOnReset;
        r.new_addr = DBG_CTRL;
        r.new_data = CtrlStep;
      end
      K_HOR_RUNNING: begin
        r.addr = DBG_CTRL;
        r.data = CtrlHaltOnReset;
        r.new_addr = DBG_CTRL;
        r.new_data = CtrlHalt;
      end
      K_HALT: begin
        r.addr = DBG_CTRL;
        r.data = CtrlHalt;
        r.new_addr = DBG_CTRL;
        r.new_data = CtrlStep | CtrlHaltOnReset;
        r.allow_halt = 1'b1;
      end
      K_BP_HALTED, K_BPADDR: begin
        r.addr = DBG_BPADDR0 + 12'(4 * (variant % BP_NUM));
        r.data = FarPc + 32'h100;
        r.new_addr = r.addr;
        r.new_data = loop_pc[variant%5];
      end
      K_BPCTRL: begin
        r.addr = DBG_BPCTRL;
        r.data = '0;
        r.new_addr = DBG_BPCTRL;
        r.new_data = 32'hF;
      end
      K_WPCTRL: begin
        r.addr = DBG_WPCTRL;
        r.data = '0;
        r.new_addr = DBG_WPCTRL;
        r.new_data = 32'h5B;
      end
      default: begin
        r.addr = variant % 2 == 0 ? DBG_WP0LO : Wp1Lo;
        r.data = FarData + 32'h40;
        r.new_addr = r.addr;
        r.new_data = variant % 2 == 0 ? load_word : store_word;
      end
    endcase
    if (r.kind inside {K_REG, K_REG_RUNNING, K_REG_TO_DPC}) r.data = reg_word;
    if (r.kind inside {K_REG, K_REG_RUNNING}) r.new_data = ~reg_word;
    if (r.kind inside {K_MEM, K_MEM_TCM, K_MEM_RUNNING}) begin
      r.data = mem_word;
      r.new_data = ~mem_word;
    end

    // one round in three the requester turns every bit of PADDR and PWDATA to one
    if ((variant / 4) % 3 == 2) begin
      r.new_addr = '1;
      r.new_data = '1;
    end

    // the cycle of the transfer that the assertion falls in: setup, the first access cycle, the
    // last one (PREADY high), or one between
    ws = kind_waits[r.kind];
    case (variant % 4)
      0: r.cycle_in = 0;
      1: r.cycle_in = 1;
      2: r.cycle_in = 1 + ws;
      default: r.cycle_in = ws >= 2 ? $urandom_range(ws, 2) : 1 + ws;
    endcase
    r.offset = assert_offset(k, r.cycle_in);
    r.order = order_e'((k / 3) % 4);

    // Four rounds of each kind let the edge after the assertion see PSEL and PENABLE as they were
    // with the changed address and word.
    r.straddle = variant inside {1, 2, 3, 8};
    if (r.straddle) begin
      r.order  = ORDER_DATA_FIRST;
      r.offset = Period - 2ps;
    end
    r.hold = 3 + (k + variant) % 4;
    r.rise = release_phase(k);
    if (r.cycle_in == 0 && !SetupCutTakes) begin
      r.dpc_may = 1'b0;
      r.reg_may = 1'b0;
      r.mem_may = 1'b0;
      r.allow_halt = 1'b0;
    end
    r.offer = (k + variant) % 2 == 1;
    r.offer_data = r.addr == DBG_DPC ? dpc_offered : $urandom;
    r.first_write = (k / 2 + variant) % 2 == 1;
    return r;
  endfunction

  // settings before the cut write: harmless ones, and those that the changed word would arm
  task automatic arm(round_t r, int k);
    for (int i = 0; i < BP_NUM; i++) put(DBG_BPADDR0 + 12'(4 * i), FarPc + 32'(16 * i));
    put(DBG_WP0LO, FarData);
    put(DBG_WP0HI, FarData + 32'hF);
    put(Wp1Lo, FarData + 32'h20);
    put(Wp1Hi, FarData + 32'h2F);
    case (r.kind)
      K_BPCTRL: begin
        for (int i = 0; i < BP_NUM; i++) put(DBG_BPADDR0 + 12'(4 * i), loop_pc[(k+i)%5]);
        put(DBG_BPCTRL, 32'h0);
        put(DBG_WPCTRL, 32'h0);
      end
      K_WPCTRL: begin
        put(DBG_WP0LO, load_word);
        put(DBG_WP0HI, load_word + 3);
        put(Wp1Lo, store_word);
        put(Wp1Hi, store_word + 3);
        put(DBG_BPCTRL, 32'h0);
        put(DBG_WPCTRL, 32'h0);
      end
      default: begin
        put(DBG_BPCTRL, 32'hF);
        put(DBG_WPCTRL, (k / Kinds) % 4 < 2 ? 32'hDB : 32'h53);
      end
    endcase
    if (k % 3 == 0) tb_top.u_apb.set_halt_on_reset(1'b1);
  endtask

  // totals
  int phase_hits[3];
  int order_hits[4];
  int kind_hits[Kinds];
  int finished_before = 0;
  int offered = 0;
  int dpc_taken = 0;
  int reg_taken = 0;
  int mem_taken = 0;
  int halts_in_reset = 0;
  int straddled[3];
  int first_min = Bound;
  int first_max = -1;
  int end_halt_min = Bound;
  int end_halt_max = -1;

  // the requester in reset: PSEL and PENABLE drop, PWRITE, PADDR and PWDATA change, each after its
  // delay from the assertion; a change at the assertion itself lands after any update that the
  // driver made in that time step
  task automatic peer_reset(round_t r);
    int delay[5];
    case (r.order)
      ORDER_TOGETHER: delay = '{0, 0, 0, 0, 0};
      ORDER_DATA_FIRST: delay = '{SkewMax, SkewMax, 0, 0, 0};
      ORDER_CONTROL_FIRST: delay = '{0, 0, SkewMax, SkewMax, SkewMax};
      default: for (int i = 0; i < 5; i++) delay[i] = $urandom_range(SkewMax);
    endcase

    // a change is kept off the edge itself, where the flip-flops would race it
    for (int i = 0; i < 5; i++) begin
      while (delay[i] > 0 && since_edge(assert_ps + delay[i]) == 0) delay[i]++;
    end
    for (int t = 0; t <= SkewMax + 1; t++) begin
      if (t > 0) #1ps;
      for (int i = 0; i < 5; i++) begin
        if (delay[i] != t) continue;
        if (t == 0) begin
          case (i)
            0: tb_top.u_apb.req_q.psel <= 1'b0;
            1: tb_top.u_apb.req_q.penable <= 1'b0;
            2: tb_top.u_apb.req_q.pwrite <= r.new_write;
            3: tb_top.u_apb.req_q.paddr <= r.new_addr;
            default: tb_top.u_apb.req_q.pwdata <= r.new_data;
          endcase
        end else begin
          case (i)
            0: tb_top.u_apb.req_q.psel = 1'b0;
            1: tb_top.u_apb.req_q.penable = 1'b0;
            2: tb_top.u_apb.req_q.pwrite = r.new_write;
            3: tb_top.u_apb.req_q.paddr = r.new_addr;
            default: tb_top.u_apb.req_q.pwdata = r.new_data;
          endcase
        end
      end
    end
  endtask

  // The write of the round, cut by dbg_rst_ni in the chosen cycle at the chosen offset; the
  // requester then behaves as reset, a write may be offered while the port is in reset, and
  // dbg_rst_ni rises at the chosen phase. Returns once it has risen.
  task automatic cut_write(round_t r, int k, output bit finished, output longint release_ps);
    longint base;
    finished = 1'b0;
    @(posedge clk_i);
    tb_top.u_apb.req_q <= '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: 1'b1,
        paddr: r.addr,
        pwdata: r.data
    };
    for (int c = 1; c <= r.cycle_in && !finished; c++) begin
      @(posedge clk_i);
      if (c == 1) tb_top.u_apb.req_q.penable <= 1'b1;
      else if (apb_rsp_i.pready === 1'b1) finished = 1'b1;
    end

    // a transfer that ended before the cut is an ordinary one
    if (finished) begin
      word_t rdata;
      bit err;
      rdata = apb_rsp_i.prdata;
      err   = apb_rsp_i.pslverr;
      tb_top.u_apb.req_q <= '0;
      tb_top.u_apb.to_model(1'b1, r.addr, r.data, rdata, err);
      finished_before++;
    end

    if (r.offset == 0.0) #0;
    else #(r.offset);
    assert_ps = now_ps();
    base = edge_at_or_before(assert_ps);
    if (r.dpc_may && !finished) smg_dpi_dbg_dpc_either(r.data);
    refusing = 1'b1;
    tb_top.dbg_rst_n = 1'b0;
    tb_top.u_apb.halt_on_reset = 1'b0;
    fork
      begin
        #1ps;
        check(apb_rsp_i.pready === 1'b0 && apb_rsp_i.pslverr === 1'b0, $sformatf(
              "round %0d: PREADY %b and PSLVERR %b 1 ps after dbg_rst_ni fell, %0d ps after an edge",
              k,
              apb_rsp_i.pready,
              apb_rsp_i.pslverr,
              since_edge(
                  assert_ps
              )
              ));
      end
    join_none
    fork
      peer_reset(r);
    join_none

    // a write of a third word offered while the debug unit is in reset is never taken
    for (int e = 1; e <= r.hold; e++) begin
      @(posedge clk_i);
      if (r.offer && e == ClearEdge) begin
        tb_top.u_apb.req_q <= '{
            psel: 1'b1,
            penable: 1'b0,
            pwrite: 1'b1,
            paddr: r.addr,
            pwdata: r.offer_data
        };
        offered++;
      end
      if (r.offer && e == ClearEdge + 1) tb_top.u_apb.req_q.penable <= 1'b1;
      if (e == r.hold)
        tb_top.u_apb.req_q <= '{
            psel: 1'b0,
            penable: 1'b0,
            pwrite: r.new_write,
            paddr: r.new_addr,
            pwdata: r.new_data
        };
    end
    #(r.rise);
    release_ps = now_ps();
    tb_top.dbg_rst_n = 1'b1;
    check(edge_index(release_ps, base) == r.hold, $sformatf(
          "round %0d: dbg_rst_ni held over %0d edges", k, r.hold));
  endtask

  // The first transfer after the release starts in the cycle after it. It cannot be answered
  // before the unit leaves reset and must be answered as one started at that edge would be.
  task automatic first_transfer(round_t r, int k, longint release_ps, output int at);
    word_t value;
    bit err;
    int waits;
    int ws;
    longint base;
    base = edge_at_or_before(release_ps);
    fork
      begin
        repeat (TakeEdge) @(posedge clk_i);
        #1ps;
        refusing = 1'b0;
      end
    join_none
    measuring = 1'b0;
    if (r.first_write) drive(1'b1, DBG_BPADDR0 + 12'hC, loop_pc[k%5], 1'b1, value, err, waits);
    else drive(1'b0, DBG_CTRL, '0, 1'b1, value, err, waits);
    measuring = 1'b1;
    at = edge_index(answer_ps, base);
    begin
      int least;
      int most;
      wait_figure(CLASS_CONTROL, least, most);
      ws = most == NoFigure ? wait_max[CLASS_CONTROL] : most;
    end
    if (at < first_min) first_min = at;
    if (at > first_max) first_max = at;
    check(at >= TakeEdge + 1 && at <= TakeEdge + 1 + ws && !err, $sformatf(
          "round %0d: the %s in the cycle after the release answered at edge %0d after it, expected %0d to %0d without PSLVERR",
          k,
          r.first_write ? "write" : "read",
          at,
          TakeEdge + 1,
          TakeEdge + 1 + ws
          ));
    if (r.first_write) begin
      get(DBG_BPADDR0 + 12'hC, value);
      check(value == loop_pc[k%5], $sformatf(
            "round %0d: BPADDR3 reads %08h after the first write, expected %08h",
            k,
            value,
            loop_pc[k%5]
            ));
      put(DBG_BPADDR0 + 12'hC, '0);
    end else begin
      check(value == '0, $sformatf("round %0d: DCTRL reads %08h first after the release", k, value
            ));
    end
  endtask

  // every debug register that the reset clears reads 0
  task automatic expect_cleared(int k);
    logic [APB_AW-1:0] regs[$];
    regs = '{
        DBG_CTRL,
        DBG_BPADDR0,
        DBG_BPADDR0 + 12'h4,
        DBG_BPADDR0 + 12'h8,
        DBG_BPADDR0 + 12'hC,
        DBG_BPCTRL,
        DBG_WP0LO,
        DBG_WP0HI,
        Wp1Lo,
        Wp1Hi,
        DBG_WPCTRL,
        DBG_REGSEL,
        DBG_MEMADDR
    };
    foreach (regs[i]) begin
      word_t value;
      get(regs[i], value);
      check(
          value == '0, $sformatf(
          "round %0d: register %03h reads %08h after the debug reset, expected 0", k, regs[i], value
          ));
    end
  endtask

  task automatic run_round(int k);
    round_t r;
    word_t value;
    word_t dlevel_before;
    word_t resume_pc;
    word_t dpc_expect;
    bit err;
    bit finished;
    longint release_ps;
    longint base;
    int first;
    int last_halt;
    longint commits_at_release;
    int first_at;
    phase_e phase;
    string what;

    // values of the round
    old_dpc = loop_pc[(k+k/Kinds)%5];
    dpc_word = loop_pc[(k+k/Kinds+1)%5];
    dpc_changed = loop_pc[(k+k/Kinds+2)%5];
    dpc_offered = loop_pc[(k+k/Kinds+3)%5];
    spare_reg(k + k / Kinds, reg_file, reg_index);
    reg_old = $urandom;
    reg_word = $urandom;
    mem_addr = kind_e'(k % Kinds) == K_MEM_TCM ? TcmWords + 4 * (k % 64) : MemWords + 4 * (k % 64);
    mem_old = $urandom;
    mem_word = $urandom;
    r = plan(k);
    what = $sformatf("round %0d (%s)", k, kind_name(r.kind));

    // old values and settings, written while halted
    halt_core();
    put(DBG_DPC, old_dpc);
    put(DBG_REGSEL, regsel(reg_file, reg_index));
    put(DBG_REGDATA, reg_old);
    put(DBG_MEMADDR, mem_addr);
    put(DBG_MEMDATA, mem_old);
    arm(r, k);
    get(DBG_DLEVEL, dlevel_before);
    check(dlevel_before != '0, $sformatf("%s: DLEVEL %08h, the loop's level", what, dlevel_before));
    if (!r.halted) begin
      tb_top.u_apb.resume();
      repeat ($urandom_range(40, 10)) @(posedge clk_i);
    end

    seen.delete();
    capture = 1'b1;
    halted_fall_ps = -1;
    cut_write(r, k, finished, release_ps);
    base = edge_at_or_before(assert_ps);
    phase = r.cycle_in == 0 ? PHASE_SETUP : r.cycle_in <= kind_waits[r.kind] ? PHASE_WAIT :
        PHASE_READY;
    if (!finished) begin
      if (r.straddle) straddled[phase]++;
      phase_hits[phase]++;
      order_hits[r.order]++;
      kind_hits[r.kind]++;
    end
    commits_at_release = commits;
    first_transfer(r, k, release_ps, first_at);
    expect_cleared(k);

    // a halt of the round has ended
    if (r.halted || halted_i) wait_halted_level(1'b0);
    check(halted_i === 1'b0, $sformatf("%s: halted_o low after the debug reset", what));
    get(DBG_STATUS, value);
    check(value[3:0] == 4'h0 && !value[8], $sformatf(
          "%s: DSTATUS %08h after the debug reset, expected running with reason 0", what, value));
    if (r.halted && r.no_early_resume && halted_fall_ps >= 0) begin
      int fell;
      fell = edge_index(halted_fall_ps, base);
      if (fell < end_halt_min) end_halt_min = fell;
      if (fell > end_halt_max) end_halt_max = fell;
      check(fell >= ClearEdge + 1, $sformatf(
            "%s: halted_o fell at edge %0d after dbg_rst_ni fell, before the debug unit was cleared at edge %0d",
            what,
            fell,
            ClearEdge
            ));
    end

    // the lines after the release, then the records since the cut
    for (int i = 0; i < WatchCycles; i++) @(posedge clk_i);
    check(commits - commits_at_release >= WatchLinesMin || stop_request, $sformatf(
          "%s: %0d lines committed after the release, at least %0d expected",
          what,
          commits - commits_at_release,
          WatchLinesMin
          ));
    first = find_kind(REC_COMMIT);
    last_halt = -1;
    foreach (seen[i]) begin
      if (seen[i].rec.kind == REC_HALT) begin
        last_halt = i;
        if (r.allow_halt && seen[i].at < release_ps) halts_in_reset++;
        else begin
          check(1'b0, $sformatf(
                "%s: a halt at %08h %0d edges after dbg_rst_ni fell, none asked for%s",
                what,
                seen[i].rec.pc,
                edge_index(
                    seen[i].at, base
                ),
                r.allow_halt ? " after the release" : ""
                ));
        end
      end
      if (seen[i].rec.kind == REC_EXCEPTION) begin
        check(1'b0, $sformatf(
              "%s: an exception at %08h, cause %0d, after the debug reset",
              what,
              seen[i].rec.pc,
              seen[i].rec.cause
              ));
      end
    end
    resume_pc = first >= 0 ? seen[first].rec.pc : '0;
    if (r.halted) begin
      bit ok;
      ok = first >= 0 && (resume_pc == old_dpc || (r.dpc_may && resume_pc == dpc_word));
      check(ok, $sformatf(
            "%s: the core resumed at %08h, expected DPC %08h%s (changed word %08h, offered %08h)",
            what,
            resume_pc,
            old_dpc,
            r.dpc_may ? $sformatf(
                " or the cut write's %08h", dpc_word
            ) : "",
            r.new_data,
            r.offer_data
            ));
      if (r.dpc_may && resume_pc == dpc_word) dpc_taken++;
    end

    // DPC and DLEVEL, read while the core runs, keep the values of the last halt
    dpc_expect = last_halt >= 0 ? seen[last_halt].rec.pc : r.halted ? resume_pc : old_dpc;
    peek(DBG_DPC, value, err);
    check(!err && value == dpc_expect, $sformatf(
          "%s: DPC reads %08h while running, expected %08h", what, value, dpc_expect));
    peek(DBG_DLEVEL, value, err);
    check(!err && value == dlevel_before, $sformatf(
          "%s: DLEVEL reads %08h while running, expected %08h", what, value, dlevel_before));
    capture = 1'b0;

    // the target register and word hold their old value or, where the cut write may take effect,
    // its word; the model is then told what they hold
    halt_core();
    put(DBG_REGSEL, regsel(reg_file, reg_index));
    peek(DBG_REGDATA, value, err);
    check(!err && (value == reg_old || (r.reg_may && value == reg_word)), $sformatf(
          "%s: register file %0d index %0d holds %08h, expected %08h%s",
          what,
          reg_file,
          reg_index,
          value,
          reg_old,
          r.reg_may ? $sformatf(
              " or the cut write's %08h", reg_word
          ) : ""
          ));
    if (r.reg_may && value == reg_word) reg_taken++;
    put(DBG_REGDATA, value == reg_word && r.reg_may ? reg_word : reg_old);
    put(DBG_MEMADDR, mem_addr);
    peek(DBG_MEMDATA, value, err);
    check(!err && (value == mem_old || (r.mem_may && value == mem_word)), $sformatf(
          "%s: memory word %08h holds %08h, expected %08h%s",
          what,
          mem_addr,
          value,
          mem_old,
          r.mem_may ? $sformatf(
              " or the cut write's %08h", mem_word
          ) : ""
          ));
    if (r.mem_may && value == mem_word) mem_taken++;
    put(DBG_MEMDATA, value == mem_word && r.mem_may ? mem_word : mem_old);
    get(DBG_DLEVEL, value);
    check(value == dlevel_before, $sformatf(
          "%s: DLEVEL %08h at the next halt, expected %08h", what, value, dlevel_before));

    $display(
        "%s: %s: write %03h = %08h cut in cycle %0d of the transfer%s, %0d ps after an edge, requester %s%s, then PADDR %03h PWRITE %0b PWDATA %08h; held %0d edges, released %0d ps after an edge; first line %08h, DPC was %08h; first transfer after the release answered at edge %0d",
        test_name, what, r.addr, r.data, r.cycle_in, finished ? " (it had ended)" : "", since_edge(
        assert_ps), order_name(r.order), r.offer ? ", a write offered in reset" : "", r.new_addr,
        r.new_write, r.new_data, r.hold, since_edge(release_ps), resume_pc, old_dpc, first_at);
  endtask

  // every register of the X, Y, J and K files through the port, each checked by the model
  task automatic read_all_registers();
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < (f < 2 ? 64 : 32); i++) begin
        word_t value;
        put(DBG_REGSEL, regsel(f, i));
        get(DBG_REGDATA, value);
      end
    end
  endtask

  task automatic run();
    int rounds_done;
    for (int c = 0; c < Classes; c++) wait_count[c] = 0;
    wait (mark == 1 || stop_request);
    if (stop_request) return;
    for (int i = 0; i < 5; i++) loop_pc[i] = info(i);
    after_pc   = info(5);
    load_word  = info(6);
    store_word = info(7);
    watching   = 1'b1;

    // into the loop, at the level of the handler
    tb_top.u_irq.pulse(IrqSource, 3);
    for (int i = 0; i < 2000 && !(last_rec.pc >= loop_pc[0] && last_rec.pc <= loop_pc[4]); i++)
      @(posedge clk_i);
    check(last_rec.pc >= loop_pc[0] && last_rec.pc <= loop_pc[4], "the handler entered the loop");

    // the spare registers, so that the model checks every read of them
    halt_core();
    for (int k = 0; k < 48; k++) begin
      int file;
      int index;
      spare_reg(k, file, index);
      put(DBG_REGSEL, regsel(file, index));
      put(DBG_REGDATA, 32'h7E00_0000 + word_t'(k));
    end
    tb_top.u_apb.resume();

    measure_controls();
    measure_waits();

    // the wait states of each kind's write, measured as the round will make it
    halt_core();
    for (int k = 0; k < Kinds; k++) begin
      kind_e kind;
      logic [APB_AW-1:0] addr;
      word_t rdata;
      word_t value;
      bit err;
      int waits;
      kind  = kind_e'(k);
      addr  = DBG_BPADDR0;
      value = FarPc;
      case (kind)
        K_DPC, K_DPC_TO_REG: begin
          get(DBG_DPC, value);
          addr = DBG_DPC;
        end
        K_REG, K_REG_TO_DPC: begin
          put(DBG_REGSEL, regsel(DREG_X, 48));
          get(DBG_REGDATA, value);
          addr = DBG_REGDATA;
        end
        K_MEM, K_MEM_TCM: begin
          put(DBG_MEMADDR, kind == K_MEM_TCM ? TcmWords : MemWords);
          get(DBG_MEMDATA, value);
          addr = DBG_MEMDATA;
        end
        K_DPC_RUNNING: begin
          addr  = DBG_DPC;
          value = '0;
        end
        K_REG_RUNNING: begin
          addr  = DBG_REGDATA;
          value = '0;
        end
        K_MEM_RUNNING: begin
          addr  = DBG_MEMDATA;
          value = '0;
        end
        K_STEP, K_RESUME, K_HOR_HALTED, K_HALT, K_HOR_RUNNING: begin
          addr  = DBG_CTRL;
          value = '0;
        end
        K_BPCTRL: begin
          addr  = DBG_BPCTRL;
          value = '0;
        end
        K_WPCTRL: begin
          addr  = DBG_WPCTRL;
          value = '0;
        end
        K_WPLO:  addr = DBG_WP0LO;
        default: ;
      endcase
      if (kind >= K_HALT && halted_i) begin
        tb_top.u_apb.resume();
        repeat (10) @(posedge clk_i);
      end
      drive(1'b1, addr, value, 1'b1, rdata, err, waits);
      kind_waits[k] = waits;
      if (kind == K_HALT) halt_core();
    end
    put(DBG_BPADDR0, '0);
    put(DBG_WP0LO, '0);
    $display("%s: wait states of the cut writes: %p", test_name, kind_waits);

    rounds_done = 0;
    for (int k = 0; k < Rounds && !stop_request; k++) begin
      run_round(k);
      rounds_done++;
    end

    // nothing kept elsewhere: every register against the model, then the program ends
    halt_core();
    read_all_registers();
    put(DBG_BPCTRL, '0);
    put(DBG_WPCTRL, '0);
    put(DBG_DPC, after_pc);
    tb_top.u_apb.resume();

    $display(
        "%s: %0d rounds; cut in the setup phase %0d times, in a wait state %0d, with PREADY high %0d; %0d transfers had ended before the cut",
        test_name, rounds_done, phase_hits[PHASE_SETUP], phase_hits[PHASE_WAIT],
        phase_hits[PHASE_READY], finished_before);
    $display("%s: requester orders %p; %0d writes offered in reset", test_name, order_hits,
             offered);
    $display(
        "%s: the edge after the assertion saw the transfer's PSEL and PENABLE with the changed address and word %0d times in the setup phase, %0d in a wait state, %0d with PREADY high",
        test_name, straddled[PHASE_SETUP], straddled[PHASE_WAIT], straddled[PHASE_READY]);
    $display(
        "%s: cut writes that took effect: DPC %0d, register %0d, memory word %0d; %0d halts inside a reset after a cut HALT or STEP",
        test_name, dpc_taken, reg_taken, mem_taken, halts_in_reset);
    $display(
        "%s: first transfer after a release answered at edges %0d to %0d after it (figure: transfers taken from edge %0d)",
        test_name, first_min, first_max, TakeEdge);
    $display(
        "%s: halted_o fell at edges %0d to %0d after dbg_rst_ni fell (figure: cleared at edge %0d)",
        test_name, end_halt_min, end_halt_max, ClearEdge);
    $display(
        "%s: halt %0d to %0d cycles, step %0d to %0d, resume to the first commit %0d to %0d, each from the answer of the DCTRL write (no figure given)",
        test_name, halt_lat_min, halt_lat_max, step_lat_min, step_lat_max, resume_lat_min,
        resume_lat_max);
    for (int c = 0; c < Classes; c++) begin
      int least;
      int most;
      wait_figure(class_e'(c), least, most);
      $display("%s: %s: %0d to %0d wait states over %0d transfers (figure: %s to %s)", test_name,
               class_name(class_e'(c)), wait_min[c], wait_max[c], wait_count[c],
               least == NoFigure ? "none" : $sformatf("%0d", least),
               most == NoFigure ? "none" : $sformatf("%0d", most));
      check(wait_count[c] > 0, $sformatf(
            "transfers of class %s were measured", class_name(class_e'(c))));
      check(least == NoFigure || wait_min[c] >= least, $sformatf(
            "%s: %0d wait states, the specification gives at least %0d",
            class_name(
                class_e'(c)
            ),
            wait_min[c],
            least
            ));
      check(most == NoFigure || wait_max[c] <= most, $sformatf(
            "%s: %0d wait states, the specification gives at most %0d",
            class_name(
                class_e'(c)
            ),
            wait_max[c],
            most
            ));
    end
    check(rsp_between == 0, $sformatf(
          "the APB response changed only at clock edges and assertions (%0d of %0d changes between)",
          rsp_between,
          rsp_changes
          ));
    check(phase_hits[PHASE_SETUP] > 0 && phase_hits[PHASE_READY] > 0,
          "writes were cut in the setup phase and with PREADY high");
    check(straddled[PHASE_SETUP] > 0 && straddled[PHASE_READY] > 0,
          "the edge after an assertion saw the changed address and word with PSEL high");
    foreach (kind_waits[k]) begin
      if (kind_waits[k] > 0) begin
        check(phase_hits[PHASE_WAIT] > 0 && straddled[PHASE_WAIT] > 0,
              "writes were cut in a wait state, also with the changed address and word seen");
      end
    end
    foreach (order_hits[o])
      check(order_hits[o] > 0, $sformatf(
            "the requester changed its signals %s", order_name(order_e'(o))));
    foreach (kind_hits[k])
      check(kind_hits[k] > 0, $sformatf("a write of kind %s was cut", kind_name(kind_e'(k))));
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    if (name == "case_dbg_rst_apb") run();
  end

endmodule

bind tb_top smg_tb_cases_apb_reset #(
    .Period(Period)
) u_cases_apb_reset (
    .clk_i     (clk),
    .dbg_rst_ni(dbg_rst_n),
    .halted_i  (halted),
    .apb_req_i (apb_req),
    .apb_rsp_i (apb_rsp)
);
