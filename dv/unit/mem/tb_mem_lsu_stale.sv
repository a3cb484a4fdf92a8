`timescale 1ns / 1ps

module tb_mem_lsu_stale;
  import smg_pkg::*;
  import smg_mem_pkg::*;

  localparam int unsigned SETS = 4;
  localparam word_t CACHE_BASE = 32'h1000_0000;
  localparam word_t DEVICE_WIN = 32'h8000_0000;
  localparam int unsigned LATENCIES[4] = '{1, 2, 3, 9};

  // The responder stands in for an idle AXI master. It takes AR in the cycle after the grant, R
  // follows L cycles later, and the beat reaches the unit in the second cycle after R, so the
  // port sees L + 3 cycles from grant to response.
  localparam int unsigned MASTER_CYCLES = 3;

  // lines of a set, by tag; the warm-up leaves L in way 0 (least recent) and M in way 1
  localparam int unsigned TAG_L = 0;
  localparam int unsigned TAG_M = 1;
  localparam int unsigned TAG_N = 2;
  localparam int unsigned TAG_P = 3;

  // sets of line B's ports, of A's refill when B has no stale lookup, and of line C
  localparam int unsigned SET_FIRST = 0;
  localparam int unsigned SET_SECOND = 1;
  localparam int unsigned SET_SPARE = 2;
  localparam int unsigned SET_YOUNGER = 3;

  typedef enum int {
    KIND_NONE,
    KIND_FRESH_HIT,
    KIND_FRESH_MISS,
    KIND_STALE_HIT,
    KIND_STALE_MISS
  } kind_e;

  typedef enum int {
    PLACE_ONE_PORT,
    PLACE_ONE_LINE,
    PLACE_ONE_SET,
    PLACE_TWO_SETS
  } place_e;

  typedef enum int {
    YOUNGER_NONE,
    YOUNGER_NEXT,
    YOUNGER_SECOND
  } younger_e;

  typedef enum int {
    ROLE_OTHER,
    ROLE_A,
    ROLE_B,
    ROLE_C
  } role_e;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 40) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  pipe_ctrl_t ctrl;
  mem_dec_t [1:0] e1_mem;
  word_t [1:0] e1_addr, e1_addr_up;
  vec_t [1:0] e1_st_x;
  logic e2_wait, freeze, sq_empty, e4_unc_go, dc_en, dc_inv, perf_refill;
  logic [1:0] e2_uncached, e2_external;
  fault_t [1:0] e4_fault;
  ld_data_t [1:0] e4_ld;
  st_rec_t [1:0] e4_st;
  logic [1:0] e4_wp_halt;
  logic dbg_gnt;
  dbg_mem_rsp_t dbg_rsp;
  unc_req_t unc_req;
  logic unc_gnt;
  unc_rsp_t unc_rsp;
  port_req_t [1:0] port_req;
  sq_req_t sq_req;
  logic sq_urgent, dma_overlap, perf_bank_dma;
  ecc_evt_t [2:0] ecc_evt;
  ecc_rep_t ecc_rep;

  smg_lsu #(
      .DCACHE_SETS(SETS),
      .DEVICE_BASE(DEVICE_WIN)
  ) u_lsu (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .ctrl_i              (ctrl),
      .ecc_ctrl_i          ('0),
      .sweep_wait_i        (1'b0),
      .is_issue_i          (1'b0),
      .is_mem_pair_i       ('0),
      .e1_mem_i            (e1_mem),
      .e1_addr_i           (e1_addr),
      .e1_addr_up_i        (e1_addr_up),
      .e1_st_x_i           (e1_st_x),
      .e1_st_y_i           ('0),
      .e1_st_z_i           ('0),
      .e1_st_w_i           ('0),
      .e1_st_ag_i          ('0),
      .e2_wait_o           (e2_wait),
      .e2_uncached_o       (e2_uncached),
      .e2_external_o       (e2_external),
      .e4_fault_o          (e4_fault),
      .e4_ld_o             (e4_ld),
      .e4_ld_pair1_o       (),
      .e4_ld_next_o        (),
      .e4_st_o             (e4_st),
      .e4_unc_go_i         (e4_unc_go),
      .e4_exc_i            (1'b0),
      .dc_en_i             (dc_en),
      .dc_inv_i            (dc_inv),
      .perf_refill_o       (perf_refill),
      .freeze_o            (freeze),
      .sq_empty_o          (sq_empty),
      .wp_lo_i             ('0),
      .wp_hi_i             ('0),
      .wp_en_i             ('0),
      .wp_on_load_i        ('0),
      .wp_on_store_i       ('0),
      .wp_fault_i          ('0),
      .e4_wp_halt_o        (e4_wp_halt),
      .dbg_req_i           ('0),
      .dbg_gnt_o           (dbg_gnt),
      .dbg_rsp_o           (dbg_rsp),
      .unc_req_o           (unc_req),
      .unc_gnt_i           (unc_gnt),
      .unc_rsp_i           (unc_rsp),
      .perf_bank_dma_o     (perf_bank_dma),
      .dmem_port_req_o     (port_req),
      .dmem_port_gnt_i     ('0),
      .dmem_port_rdata_i   ('0),
      .dmem_port_rchk_i    ('0),
      .dmem_port_rvalid_i  ('0),
      .dmem_port_lost_dma_i(1'b0),
      .dmem_sq_req_o       (sq_req),
      .dmem_sq_urgent_o    (sq_urgent),
      .dmem_sq_gnt_i       ('0),
      .dmem_hb_write_i     ('0),
      .dma_rows_i          ('0),
      .dma_overlap_o       (dma_overlap),
      .ecc_evt_o           (ecc_evt),
      .ecc_rep_o           (ecc_rep)
  );

  // external memory, never written
  logic [7:0] ext_mem[word_t];

  function automatic logic [7:0] mem_byte(word_t a);
    if (!ext_mem.exists(a)) ext_mem[a] = 8'($urandom);
    return ext_mem[a];
  endfunction

  function automatic word_t line_addr(int unsigned set, int unsigned tag);
    return CACHE_BASE + 32 * (tag * SETS + set);
  endfunction

  // reference cache after the committed lines
  bit m_valid[SETS][2];
  word_t m_line[SETS][2];
  bit m_lru[SETS];

  function automatic int unsigned set_of(word_t a);
    return int'(a[5+:$clog2(SETS)]);
  endfunction

  function automatic int m_find(word_t a);
    int unsigned s = set_of(a);
    for (int w = 0; w < 2; w++) if (m_valid[s][w] && m_line[s][w] == (a >> 5)) return w;
    return -1;
  endfunction

  function automatic void m_fill(word_t a);
    int unsigned s = set_of(a);
    int w = !m_valid[s][0] ? 0 : !m_valid[s][1] ? 1 : m_lru[s];
    m_valid[s][w] = 1'b1;
    m_line[s][w] = a >> 5;
    m_lru[s] = !w;
  endfunction

  function automatic void m_clear();
    for (int s = 0; s < SETS; s++) begin
      m_valid[s][0] = 1'b0;
      m_valid[s][1] = 1'b0;
      m_lru[s] = 1'b0;
    end
  endfunction

  typedef struct {
    bit         valid;
    role_e      role;
    mem_dec_t   mem[2];
    word_t      addr[2];
    // filled in as the line enters E4
    word_t      refill[$];
    int         refill_port[$];
    logic [7:0] exp[2][32];
  } line_t;

  line_t stage  [4];
  line_t pending[$];

  function automatic line_t bubble();
    line_t l;
    l.valid = 1'b0;
    l.role  = ROLE_OTHER;
    for (int p = 0; p < 2; p++) begin
      l.mem[p]  = '0;
      l.addr[p] = '0;
    end
    return l;
  endfunction

  // a load of 1 to 8 words inside the cache line, on the given port
  function automatic void add_load(ref line_t l, input int p, input word_t line);
    mem_dec_t m = '0;
    m.valid = 1'b1;
    m.n = grp_size_e'($urandom_range(0, 3));
    m.route = ROUTE_X;
    m.reg_idx = cb_idx_t'(8 * p);
    l.mem[p] = m;
    l.addr[p] = line + 4 * $urandom_range(0, 8 - (1 << m.n));
  endfunction

  function automatic line_t load_line(role_e role, word_t line0, word_t line1, bit use0, bit use1);
    line_t l = bubble();
    l.valid = 1'b1;
    l.role  = role;
    if (use0) add_load(l, 0, line0);
    if (use1) add_load(l, 1, line1);
    return l;
  endfunction

  function automatic int unsigned bytes_of(mem_dec_t m);
    return 4 << m.n;
  endfunction

  // refills of a line in order on a copy of the reference cache, port 1 sharing port 0's beat
  function automatic void plan_line(ref line_t l);
    bit save_valid[SETS][2];
    word_t save_line[SETS][2];
    bit save_lru[SETS];
    l.refill.delete();
    l.refill_port.delete();
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < 32; b++) l.exp[p][b] = mem_byte(l.addr[p] + b);
    end
    save_valid = m_valid;
    save_line  = m_line;
    save_lru   = m_lru;
    for (int p = 0; p < 2; p++) begin
      if (!l.mem[p].valid) continue;
      if (m_find(l.addr[p]) < 0) begin
        l.refill.push_back({l.addr[p][31:5], 5'd0});
        l.refill_port.push_back(p);
        m_fill(l.addr[p]);
      end
    end
    m_valid = save_valid;
    m_line  = save_line;
    m_lru   = save_lru;
  endfunction

  function automatic void retire_line(line_t l);
    int way[2];
    for (int p = 0; p < 2; p++) begin
      way[p] = -1;
      if (!l.mem[p].valid) continue;
      way[p] = m_find(l.addr[p]);
      if (way[p] < 0) m_fill(l.addr[p]);
    end
    for (int p = 0; p < 2; p++) if (way[p] >= 0) m_lru[set_of(l.addr[p])] = !way[p];
  endfunction

  // drive E1
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      e1_mem[p] = stage[0].valid ? stage[0].mem[p] : '0;
      e1_addr[p] = stage[0].addr[p];
      e1_addr_up[p] = stage[0].addr[p] + 32'd32;
      e1_st_x[p] = '0;
    end
  end

  logic do_commit;
  assign e4_unc_go = stage[3].valid;
  assign do_commit = stage[3].valid && !freeze;

  always_comb begin
    ctrl = '0;
    ctrl.freeze = freeze;
    ctrl.e2_wait = e2_wait;
    ctrl.commit = do_commit;
  end

  // E4 of the line there: its cycle count from entry (1 = first cycle), frozen cycles, the cycle
  // its first request is seen on the port and the refills granted
  int unsigned e4_age = 0, e4_frozen = 0, e4_first_request = 0, e4_refills = 0;
  int unsigned lines_committed = 0, loads_checked = 0, refills_seen = 0, refill_pulses = 0;

  // measurements of the lines of the current case
  int unsigned a_frozen, a_refills, b_frozen, b_request, b_refills, b_planned, c_frozen;
  int b_refill_port;
  bit b_seen, c_seen;

  task automatic check_line(line_t l);
    for (int p = 0; p < 2; p++) check(!e4_fault[p].valid, $sformatf("no fault port %0d", p));
    check(l.refill.size() == 0, $sformatf("%0d refills of the line not made", l.refill.size()));
    for (int p = 0; p < 2; p++) begin
      if (!l.mem[p].valid) continue;
      for (int b = 0; b < bytes_of(l.mem[p]); b++) begin
        if (e4_ld[p].data[b/4][8*(b%4)+:8] !== l.exp[p][b]) begin
          check(1'b0, $sformatf(
                "load port %0d at %h byte %0d: %h, expected %h",
                p,
                l.addr[p],
                b,
                e4_ld[p].data[b/4][8*(b%4)+:8],
                l.exp[p][b]
                ));
          break;
        end
      end
      check(e4_ld[p].valid, "load record");
      loads_checked++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 4; i++) stage[i].valid <= 1'b0;
      e4_age <= 0;
    end else begin
      automatic int unsigned age = e4_age + 1;
      automatic int unsigned frozen_count = e4_frozen + (freeze ? 1 : 0);
      automatic int unsigned first_request = e4_first_request;
      automatic int unsigned refills = e4_refills + ((unc_req.valid && unc_gnt) ? 1 : 0);
      if (stage[3].valid && unc_req.valid && first_request == 0) first_request = age;
      if (stage[3].valid) begin
        e4_age <= age;
        e4_frozen <= frozen_count;
        e4_first_request <= first_request;
        e4_refills <= refills;
      end
      if (!freeze) begin
        if (stage[3].valid) begin
          check_line(stage[3]);
          retire_line(stage[3]);
          lines_committed++;
          case (stage[3].role)
            ROLE_A: begin
              a_frozen  = frozen_count;
              a_refills = refills;
            end
            ROLE_B: begin
              b_frozen  = frozen_count;
              b_request = first_request;
              b_refills = refills;
              b_seen    = 1'b1;
            end
            ROLE_C: begin
              c_frozen = frozen_count;
              c_seen   = 1'b1;
            end
            default: ;
          endcase
        end
        e4_age <= 0;
        e4_frozen <= 0;
        e4_first_request <= 0;
        e4_refills <= 0;
        begin
          automatic line_t entering = stage[2];
          if (entering.valid) plan_line(entering);
          if (entering.valid && entering.role == ROLE_B) begin
            b_planned = entering.refill.size();
            b_refill_port = b_planned == 1 ? entering.refill_port[0] : -1;
          end
          stage[3] <= entering;
        end
        if (e2_wait) begin
          stage[2].valid <= 1'b0;
        end else begin
          stage[2] <= stage[1];
          stage[1] <= stage[0];
          if (pending.size() != 0) stage[0] <= pending.pop_front();
          else stage[0].valid <= 1'b0;
        end
      end
    end
  end

  // bus responder: every request is a refill of the line that the reference cache misses next
  int unsigned latency = 1;
  int unsigned response_due = 0;
  bit bus_busy = 1'b0;
  word_t bus_addr;

  assign unc_gnt = unc_req.valid && (!bus_busy || unc_rsp.valid);

  function automatic row_data_t line_data(word_t a);
    row_data_t d;
    for (int b = 0; b < 32; b++) d[8*b+:8] = mem_byte({a[31:5], 5'(b)});
    return d;
  endfunction

  always @(posedge clk) begin
    if (perf_refill) refill_pulses++;
    if (!rst_n) begin
      bus_busy <= 1'b0;
      unc_rsp  <= '0;
    end else begin
      if (unc_rsp.valid) begin
        unc_rsp  <= '0;
        bus_busy <= 1'b0;
        refills_seen++;
      end else if (bus_busy && cycle + 1 == response_due) begin
        unc_rsp.valid <= 1'b1;
        unc_rsp.err   <= 1'b0;
        unc_rsp.rdata <= line_data(bus_addr);
      end
      if (unc_req.valid && unc_gnt) begin
        check(!unc_req.write && unc_req.count == 4'd8, "refill of eight words");
        if (!stage[3].valid || stage[3].refill.size() == 0) begin
          check(1'b0, $sformatf("refill at %h not expected", unc_req.addr));
        end else begin
          check(unc_req.addr == stage[3].refill[0], $sformatf(
                "refill at %h, expected %h", unc_req.addr, stage[3].refill[0]));
          void'(stage[3].refill.pop_front());
          void'(stage[3].refill_port.pop_front());
        end
        bus_busy <= 1'b1;
        bus_addr <= unc_req.addr;
        response_due <= cycle + latency + MASTER_CYCLES;
      end
    end
  end

  task automatic drain();
    automatic int unsigned guard = 0;
    while ((pending.size() != 0 || stage[0].valid || stage[1].valid || stage[2].valid ||
            stage[3].valid) && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 5000, "pipeline drained");
    repeat (3) @(posedge clk);
  endtask

  task automatic reset_unit();
    @(negedge clk);
    rst_n = 1'b0;
    pending.delete();
    m_clear();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    dc_en = 1'b0;
    @(negedge clk);
    dc_inv = 1'b1;
    dc_en  = 1'b1;
    @(negedge clk);
    dc_inv = 1'b0;
  endtask

  // L, then M, in every set, so that each holds L in way 0 as least recent and M in way 1
  task automatic warm_up();
    for (int t = TAG_L; t <= TAG_M; t++) begin
      for (int s = 0; s < SETS; s++) begin
        pending.push_back(load_line(ROLE_OTHER, line_addr(s, t), 0, 1'b1, 1'b0));
      end
    end
    drain();
  endtask

  // tags for each kind, first choice and the one used when the other port of the set holds it
  function automatic int unsigned kind_tag(kind_e kind, int unsigned choice);
    case (kind)
      KIND_FRESH_HIT: return choice == 0 ? TAG_M : TAG_L;
      KIND_FRESH_MISS: return choice == 0 ? TAG_N : TAG_P;
      KIND_STALE_HIT: return choice == 0 ? TAG_N : TAG_M;
      default: return choice == 0 ? TAG_L : TAG_P;
    endcase
  endfunction

  function automatic bit is_stale(kind_e kind);
    return kind == KIND_STALE_HIT || kind == KIND_STALE_MISS;
  endfunction

  function automatic string kind_name(kind_e kind);
    case (kind)
      KIND_NONE: return "none";
      KIND_FRESH_HIT: return "fresh-hit";
      KIND_FRESH_MISS: return "fresh-miss";
      KIND_STALE_HIT: return "stale-hit";
      default: return "stale-miss";
    endcase
  endfunction

  function automatic string place_name(place_e place);
    case (place)
      PLACE_ONE_PORT: return "one-port";
      PLACE_ONE_LINE: return "one-line";
      PLACE_ONE_SET: return "one-set";
      default: return "two-sets";
    endcase
  endfunction

  function automatic string younger_name(younger_e younger);
    case (younger)
      YOUNGER_NONE: return "no-C";
      YOUNGER_NEXT: return "C-next";
      default: return "C-second";
    endcase
  endfunction

  function automatic string tag_name(int unsigned tag);
    case (tag)
      TAG_L:   return "L";
      TAG_M:   return "M";
      TAG_N:   return "N";
      default: return "P";
    endcase
  endfunction

  function automatic string port_name(kind_e kind, int unsigned tag);
    if (kind == KIND_NONE) return "none";
    return {kind_name(kind), " ", tag_name(tag)};
  endfunction

  int unsigned cases_met = 0, cases_missed = 0, cases_free = 0;
  string missed[$];

  task automatic run_case(kind_e kind0, kind_e kind1, place_e place, int unsigned choice,
                          younger_e younger, int unsigned lat);
    kind_e kind[2] = '{kind0, kind1};
    int unsigned set[2], tag[2];
    bit stale_set[SETS];
    bit any_stale = 1'b0;
    word_t a_line[2];
    int a_ports = 0;
    word_t b_line[2];
    bit b_used[2];
    int goal = -1;
    int expected_request = 0;
    int unsigned request;
    string port_text[2], place_text, younger_text, goal_text, mix, detail, result;

    // lines of B
    for (int p = 0; p < 2; p++) begin
      set[p] = (place == PLACE_TWO_SETS && p == 1) ? SET_SECOND : SET_FIRST;
      tag[p] = kind_tag(kind[p], choice);
    end
    if (place == PLACE_ONE_LINE) tag[1] = tag[0];
    if (place == PLACE_ONE_SET && tag[1] == tag[0]) tag[1] = kind_tag(kind[1], 1 - choice);

    // A refills N in every set where B holds a stale lookup, else in the spare set
    for (int s = 0; s < SETS; s++) stale_set[s] = 1'b0;
    for (int p = 0; p < 2; p++) if (is_stale(kind[p])) stale_set[set[p]] = 1'b1;
    for (int s = 0; s < SETS; s++) begin
      if (stale_set[s]) begin
        a_line[a_ports] = line_addr(s, TAG_N);
        a_ports++;
        any_stale = 1'b1;
      end
    end
    if (!any_stale) begin
      a_line[0] = line_addr(SET_SPARE, TAG_N);
      a_ports   = 1;
    end

    reset_unit();
    latency = lat;
    warm_up();

    a_frozen = 0;
    a_refills = 0;
    b_frozen = 0;
    b_request = 0;
    b_refills = 0;
    b_planned = 0;
    b_seen = 1'b0;
    c_frozen = 0;
    c_seen = 1'b0;
    pending.push_back(load_line(ROLE_A, a_line[0], a_line[1], 1'b1, a_ports == 2));
    for (int p = 0; p < 2; p++) b_line[p] = line_addr(set[p], tag[p]);
    b_used[0] = kind[0] != KIND_NONE;
    b_used[1] = kind[1] != KIND_NONE;
    pending.push_back(load_line(ROLE_B, b_line[0], b_line[1], b_used[0], b_used[1]));
    if (younger == YOUNGER_SECOND) pending.push_back(bubble());
    if (younger != YOUNGER_NONE)
      pending.push_back(load_line(ROLE_C, line_addr(SET_YOUNGER, TAG_L), 0, 1'b1, 1'b0));
    drain();

    // the sets' contents through later loads
    for (int s = SET_FIRST; s <= SET_SECOND; s++) begin
      for (int t = TAG_L; t <= TAG_P; t++) begin
        pending.push_back(load_line(ROLE_OTHER, line_addr(s, t), 0, 1'b1, 1'b0));
      end
    end
    drain();

    check(b_seen, "line B committed");
    check(a_refills == a_ports, $sformatf("A made %0d of %0d refills", a_refills, a_ports));
    check(b_refills == b_planned, $sformatf("B made %0d of %0d refills", b_refills, b_planned));
    check(younger == YOUNGER_NONE || (c_seen && c_frozen == 0), $sformatf(
          "line C hits without a freeze, %0d frozen cycles", c_frozen));
    check(a_ports == 2 || a_frozen <= lat + 5, $sformatf(
          "A's plain miss froze %0d cycles at L %0d", a_frozen, lat));

    // goals of a single plain miss, of any other single refill, of hits and of one stale hit
    if (b_planned == 1) begin
      automatic bit plain = kind[b_refill_port] == KIND_FRESH_MISS && !is_stale(kind[0]);
      goal = plain ? lat + 5 : lat + 6;
      expected_request = plain ? 1 : 2;
    end else if (b_planned == 0) begin
      if (!any_stale) goal = 0;
      else if (place == PLACE_ONE_LINE || !is_stale(kind[0]) || !is_stale(kind[1])) goal = 2;
    end

    for (int p = 0; p < 2; p++) port_text[p] = port_name(kind[p], tag[p]);
    place_text = place_name(place);
    younger_text = younger_name(younger);
    mix = $sformatf("p0 %s, p1 %s, %s, %s", port_text[0], port_text[1], place_text, younger_text);
    request = b_request == 0 ? 0 : b_request - 1;
    goal_text = goal < 0 ? "-" : $sformatf("%0d", goal);
    if (goal < 0) begin
      result = "no goal";
      cases_free++;
    end else if (b_frozen <= goal) begin
      result = "MET";
      cases_met++;
    end else begin
      result = "MISSED";
      cases_missed++;
      detail =
          $sformatf("request %0d (%0d expected), freeze %0d", request, expected_request, b_frozen);
      missed.push_back($sformatf("%s, L %0d, %s, goal %0d", mix, lat, detail, goal));
    end
    $display("CASE %-50s L %0d  refills %0d  request %0d  freeze %2d  goal %2s  %s", mix, lat,
             b_refills, request, b_frozen, goal_text, result);
  endtask

  // +one_set leaves out the mixes whose two ports lie in two sets
  bit one_set;

  initial one_set = $test$plusargs("one_set");

  task automatic run_latency(int unsigned lat);
    kind_e kinds[4] = '{KIND_FRESH_HIT, KIND_FRESH_MISS, KIND_STALE_HIT, KIND_STALE_MISS};
    for (int y = YOUNGER_NONE; y <= YOUNGER_SECOND; y++) begin
      run_case(KIND_NONE, KIND_NONE, PLACE_ONE_PORT, 0, younger_e'(y), lat);
      for (int choice = 0; choice < 2; choice++) begin
        foreach (kinds[i]) begin
          run_case(kinds[i], KIND_NONE, PLACE_ONE_PORT, choice, younger_e'(y), lat);
          run_case(KIND_NONE, kinds[i], PLACE_ONE_PORT, choice, younger_e'(y), lat);
          run_case(kinds[i], kinds[i], PLACE_ONE_LINE, choice, younger_e'(y), lat);
        end
        foreach (kinds[i]) begin
          foreach (kinds[j]) begin
            if (is_stale(kinds[i]) == is_stale(kinds[j]))
              run_case(kinds[i], kinds[j], PLACE_ONE_SET, choice, younger_e'(y), lat);
            if (!one_set) run_case(kinds[i], kinds[j], PLACE_TWO_SETS, choice, younger_e'(y), lat);
          end
        end
      end
    end
  endtask

  initial begin
    dc_en  = 1'b0;
    dc_inv = 1'b0;
    rst_n  = 1'b0;
    foreach (stage[i]) stage[i] = bubble();
    m_clear();
    repeat (3) @(posedge clk);

    $display("columns: mix, AR-to-R latency L, refills of B, the cycle after B's entry into E4");
    $display("in which its first request is registered, B's frozen cycles, goal, verdict");
    foreach (LATENCIES[i]) run_latency(LATENCIES[i]);

    $display("lines %0d, loads %0d, refills %0d, refill pulses %0d", lines_committed,
             loads_checked, refills_seen, refill_pulses);
    check(refills_seen == refill_pulses, "one refill pulse for each refill read");
    $display("cases: %0d met, %0d missed, %0d without a goal", cases_met, cases_missed, cases_free);
    foreach (missed[i]) $display("MISSED %s", missed[i]);
    check(cases_missed == 0, "every case within its goal");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_lsu_stale failed");
    $finish;
  end

endmodule
