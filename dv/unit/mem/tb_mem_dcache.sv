`timescale 1ns / 1ps

module tb_mem_dcache;
  import smg_pkg::*;
  import smg_mem_pkg::*;

  // the macros hold 256 rows, so the tiled build runs at full depth
`ifdef SMG_ASAP7_MACROS
  localparam int unsigned SETS = 256;
`else
  localparam int unsigned SETS = 4;
`endif
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAGS = 4;
  localparam int unsigned ROUNDS = 6000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  logic [1:0] look_req, look_gnt;
  word_t [1:0] look_addr;
  logic e3_first, e4_load;
  logic [1:0] e3_cached, fill_other;
  row_data_t [1:0] e3_row;
  dc_look_t  [1:0] e4_look;
  logic reread, reread_valid;
  word_t [1:0] reread_addr;
  logic [1:0] reread_ports;
  dc_look_t [1:0] reread_look;
  row_data_t [1:0] reread_row;
  logic fill;
  word_t fill_addr;
  row_data_t fill_data;
  logic update, update_ok, update_way;
  word_t update_addr;
  wmask_t update_mask;
  row_data_t update_data;
  logic [1:0] touch, touch_way;
  word_t [1:0] touch_addr;
  logic inv;

  smg_dcache #(
      .SETS(SETS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .look_req_i    (look_req),
      .look_addr_i   (look_addr),
      .look_gnt_o    (look_gnt),
      .e3_first_i    (e3_first),
      .e4_load_i     (e4_load),
      .e3_cached_i   (e3_cached),
      .e3_row_o      (e3_row),
      .e4_look_o     (e4_look),
      .reread_i      (reread),
      .reread_addr_i (reread_addr),
      .reread_ports_i(reread_ports),
      .reread_valid_o(reread_valid),
      .reread_look_o (reread_look),
      .reread_row_o  (reread_row),
      .fill_i        (fill),
      .fill_addr_i   (fill_addr),
      .fill_data_i   (fill_data),
      .fill_other_i  (fill_other),
      .update_i      (update),
      .update_ok_i   (update_ok),
      .update_addr_i (update_addr),
      .update_way_i  (update_way),
      .update_mask_i (update_mask),
      .update_data_i (update_data),
      .touch_i       (touch),
      .touch_addr_i  (touch_addr),
      .touch_way_i   (touch_way),
      .inv_i         (inv)
  );

  // model: valid, tag and data of each way, and the least recently used way of each set
  bit m_valid[SETS][2];
  int unsigned m_tag[SETS][2];
  row_data_t m_data[SETS][2];
  bit m_lru[SETS];

  typedef struct {
    bit hit;
    bit way;
    row_data_t row;
  } found_t;

  function automatic int unsigned set_of(word_t addr);
    return int'(addr[5+:SET_W]);
  endfunction

  function automatic int unsigned tag_of(word_t addr);
    return int'(addr >> (5 + SET_W));
  endfunction

  function automatic word_t line_addr(int unsigned tag, int unsigned set);
    return word_t'((tag << (5 + SET_W)) | (set << 5));
  endfunction

  function automatic found_t find(word_t addr);
    found_t f;
    int unsigned s = set_of(addr);
    f.hit = 1'b0;
    f.way = 1'b0;
    f.row = '0;
    for (int w = 0; w < 2; w++) begin
      if (m_valid[s][w] && m_tag[s][w] == tag_of(addr)) begin
        f.hit = 1'b1;
        f.way = 1'(w);
        f.row = m_data[s][w];
      end
    end
    return f;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < SETS; s++) begin
      m_lru[s] = 1'b0;
      for (int w = 0; w < 2; w++) m_valid[s][w] = 1'b0;
    end
  endfunction

  function automatic row_data_t random_row();
    row_data_t r;
    for (int w = 0; w < ROW_WORDS; w++) r[w*XLEN+:XLEN] = $urandom;
    return r;
  endfunction

  // another word address of the same line
  function automatic word_t in_line(word_t addr);
    return {addr[XLEN-1:5], 3'($urandom_range(7)), 2'b00};
  endfunction

  function automatic word_t random_line();
    return line_addr($urandom_range(TAGS - 1), $urandom_range(SETS - 1));
  endfunction

  task automatic idle();
    look_req = '0;
    look_addr = '0;
    e3_first = 1'b0;
    e4_load = 1'b0;
    e3_cached = '0;
    reread = 1'b0;
    reread_addr = '0;
    reread_ports = '0;
    fill = 1'b0;
    fill_data = '0;
    fill_other = '0;
    update = 1'b0;
    update_ok = 1'b0;
    update_way = 1'b0;
    update_addr = '0;
    update_mask = '0;
    update_data = '0;
    touch = '0;
    touch_addr = '0;
    touch_way = '0;
    inv = 1'b0;
  endtask

  task automatic tick();
    @(posedge clk);
    #0.2;
    idle();
  endtask

  // Stale marks the testbench expects on each port's lookup in flight. A fill made while the
  // lookup is in E4 may name its ports on other lines, whose records then stand unless they hit
  // the filled way.
  bit exp_stale[2];
  int unsigned look_set[2];
  found_t e4_found[2];
  int unsigned stood_seen = 0;

  // a fill of a line the cache does not hold, into the victim the rules name
  task automatic do_fill(word_t addr, logic [1:0] other = '0);
    int unsigned s = set_of(addr);
    bit way;
    row_data_t data = random_row();
    if (find(addr).hit) return;
    // the refill holds its address from the request on
    fill_addr = {addr[XLEN-1:5], 5'd0};
    tick();
    if (!m_valid[s][0]) way = 1'b0;
    else if (!m_valid[s][1]) way = 1'b1;
    else way = m_lru[s];
    fill = 1'b1;
    fill_data = data;
    fill_other = other;
    tick();
    m_valid[s][way] = 1'b1;
    m_tag[s][way] = tag_of(addr);
    m_data[s][way] = data;
    m_lru[s] = !way;
    for (int p = 0; p < 2; p++) begin
      if (look_set[p] != s) continue;
      if (other[p] && !(e4_found[p].hit && e4_found[p].way == way)) stood_seen++;
      else exp_stale[p] = 1'b1;
    end
  endtask

  // a write response of a store that found its line, or an error that drops it
  task automatic do_update(word_t addr, bit ok);
    found_t f = find(addr);
    int unsigned s = set_of(addr);
    wmask_t mask = wmask_t'($urandom);
    row_data_t data = random_row();
    if (!f.hit) return;
    update = 1'b1;
    update_ok = ok;
    update_addr = in_line(addr);
    update_way = f.way;
    update_mask = mask;
    update_data = data;
    tick();
    if (ok) begin
      for (int w = 0; w < ROW_WORDS; w++) begin
        if (mask[w]) m_data[s][f.way][w*XLEN+:XLEN] = data[w*XLEN+:XLEN];
      end
      m_lru[s] = !f.way;
    end else begin
      m_valid[s][f.way] = 1'b0;
    end
  endtask

  // hits of a committing line, port 1 after port 0
  task automatic do_touch(word_t addr0, bit on0, word_t addr1, bit on1);
    found_t f[2];
    f[0] = find(addr0);
    f[1] = find(addr1);
    touch = {on1 && f[1].hit, on0 && f[0].hit};
    touch_addr = {addr1, addr0};
    touch_way = {f[1].way, f[0].way};
    tick();
    if (on0 && f[0].hit) m_lru[set_of(addr0)] = !f[0].way;
    if (on1 && f[1].hit) m_lru[set_of(addr1)] = !f[1].way;
  endtask

  task automatic do_inv();
    inv = 1'b1;
    tick();
    for (int s = 0; s < SETS; s++) for (int w = 0; w < 2; w++) m_valid[s][w] = 1'b0;
  endtask

  // Second read from E4, the ports named taking their lane's result into their E4 records. Lane 1
  // compares its own tag, which a line of another tag in the same set exercises.
  int unsigned lanes_apart_seen = 0;

  task automatic do_reread(word_t addr, logic [1:0] ports, word_t addr_other);
    found_t f[2];
    word_t lane_addr[2];
    lane_addr[0] = addr;
    lane_addr[1] = addr_other;
    for (int p = 0; p < 2; p++) f[p] = find(lane_addr[p]);
    if (ports[1] && tag_of(addr) != tag_of(addr_other)) lanes_apart_seen++;
    reread = 1'b1;
    reread_addr = {addr_other, addr};
    reread_ports = ports;
    #0.1;
    check(u_dut.reread, "second read refused with no lookup in flight");
    tick();
    check(reread_valid, "second read answered");
    for (int p = 0; p < 2; p++) begin
      check(reread_look[p].hit == f[p].hit && (!f[p].hit || reread_look[p].way == f[p].way),
            $sformatf(
            "second read of %h on lane %0d: hit %b way %b, expected %b %b",
            lane_addr[p],
            p,
            reread_look[p].hit,
            reread_look[p].way,
            f[p].hit,
            f[p].way
            ));
      if (f[p].hit) begin
        check(reread_row[p] == f[p].row, $sformatf(
              "second read row of %h on lane %0d", lane_addr[p], p));
      end
    end
    tick();
    for (int p = 0; p < 2; p++) begin
      if (ports[p]) begin
        check(
            e4_look[p].hit == f[p].hit && !e4_look[p].stale &&
                  (!f[p].hit || e4_look[p].way == f[p].way),
            $sformatf("E4 record of port %0d after the second read", p));
      end
    end
  endtask

  // A lookup of one or both ports through E2 and E3 into E4. The line may wait in E2 after its
  // data return (held) and in E3 (frozen); a fill may land in either wait or in E4.
  int unsigned stale_seen = 0, held_seen = 0, shared_seen = 0, waits_seen = 0, kept_seen = 0;

  task automatic do_lookup(word_t a0, bit r0, word_t a1, bit r1, int unsigned e2_hold,
                           int unsigned e3_hold, int unsigned fills);
    found_t f[2];
    logic [1:0] gnt_exp, other;
    bit fill_at_e2, fill_at_e3, fill_at_e4, keep_exp;
    word_t fill_line;

    fill_at_e2 = fills[0] && e2_hold > 0;
    fill_at_e3 = fills[1] && e3_hold > 0;
    fill_at_e4 = fills[2];

    look_req   = {r1, r0};
    look_addr  = {a1, a0};
    gnt_exp[0] = r0;
    gnt_exp[1] = r1 && (!r0 || set_of(a0) == set_of(a1));
    #0.1;
    check(look_gnt == gnt_exp, $sformatf("grant %b, expected %b", look_gnt, gnt_exp));
    if (gnt_exp == 2'b11) shared_seen++;
    if (r1 && !gnt_exp[1]) waits_seen++;
    f[0] = find(a0);
    f[1] = find(a1);
    for (int p = 0; p < 2; p++) begin
      exp_stale[p] = 1'b0;
      look_set[p]  = gnt_exp[p] ? set_of(p == 0 ? a0 : a1) : SETS;
    end
    tick();

    // the RAMs are read; a second read here would meet the lookup
    reread = 1'b1;
    reread_addr = {random_line(), random_line()};
    #0.1;
    check(!u_dut.reread || gnt_exp == '0, "second read granted beside a lookup");
    tick();

    // data return, used now or held while the line waits in E2
    if (e2_hold == 0) begin
      e3_first = 1'b1;
      #0.1;
    end else begin
      held_seen++;
      tick();
      for (int i = 1; i < e2_hold; i++) tick();
      if (fill_at_e2) begin
        fill_line = line_addr($urandom_range(TAGS - 1), set_of($urandom_range(1) ? a0 : a1));
        do_fill(fill_line);
      end
      e3_first = 1'b1;
      #0.1;
    end
    for (int p = 0; p < 2; p++) begin
      if (gnt_exp[p]) begin
        check(u_dut.e3_look[p].hit == f[p].hit, $sformatf("E3 hit of port %0d at %h", p, p ? a1 : a0
              ));
        if (f[p].hit) check(e3_row[p] == f[p].row, $sformatf("E3 row of port %0d", p));
      end
    end

    // E3, frozen or not
    if (e3_hold > 0) begin
      tick();
      for (int i = 1; i < e3_hold; i++) tick();
      if (fill_at_e3) begin
        fill_line = line_addr($urandom_range(TAGS - 1), set_of($urandom_range(1) ? a0 : a1));
        do_fill(fill_line);
      end
    end
    e4_load   = 1'b1;
    e3_first  = (e3_hold == 0);

    // A stale lookup in E3 holds off every lookup grant. The requests are withdrawn before the
    // edge, so that the lookups in flight are not disturbed.
    e3_cached = gnt_exp & 2'($urandom);
    look_req  = 2'($urandom);
    look_addr = {in_line(random_line()), in_line(random_line())};
    keep_exp  = (e3_cached[0] && exp_stale[0]) || (e3_cached[1] && exp_stale[1]);
    #0.1;
    if (keep_exp) begin
      check(look_gnt == '0, $sformatf("grant %b beside a stale lookup in E3", look_gnt));
      if (look_req != '0) kept_seen++;
    end else begin
      check(look_gnt[0] == look_req[0], "grant of port 0 beside a fresh lookup in E3");
    end
    look_req  = '0;
    e3_cached = '0;
    tick();

    if (fill_at_e4) begin
      fill_line = line_addr($urandom_range(TAGS - 1), set_of($urandom_range(1) ? a0 : a1));
      e4_found  = f;
      for (int p = 0; p < 2; p++) begin
        other[p] = gnt_exp[p] && (p ? a1 : a0) >> 5 != fill_line >> 5 && $urandom_range(3) != 0;
      end
      do_fill(fill_line, other);
    end
    for (int p = 0; p < 2; p++) begin
      if (gnt_exp[p]) begin
        check(e4_look[p].hit == f[p].hit && (!f[p].hit || e4_look[p].way == f[p].way), $sformatf(
              "E4 record of port %0d at %h", p, p ? a1 : a0));
        check(e4_look[p].stale == exp_stale[p], $sformatf(
              "E4 stale mark of port %0d: %b, expected %b", p, e4_look[p].stale, exp_stale[p]));
        if (exp_stale[p]) stale_seen++;
      end
      look_set[p] = SETS;
    end
  endtask

  // every line the model holds, read back
  task automatic check_all();
    for (int s = 0; s < SETS; s++) begin
      for (int t = 0; t < TAGS; t++) begin
        do_reread(line_addr(t, s), 2'b00, line_addr((t + 1) % TAGS, s));
      end
    end
  endtask

  word_t a0, a1;
  int unsigned pick;

  initial begin
    idle();
    fill_addr = '0;
    look_set[0] = SETS;
    look_set[1] = SETS;
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;

    // directed: miss, fill, hit in both ways, LRU victim, both ports on one line and on two sets
    a0 = line_addr(1, 2);
    do_lookup(a0, 1, a0, 1, 0, 0, 0);
    do_fill(a0);
    do_lookup(a0 + 8, 1, a0 + 12, 1, 0, 0, 0);
    do_fill(line_addr(2, 2));
    do_lookup(line_addr(2, 2), 1, a0, 1, 0, 0, 0);
    do_touch(a0, 1, a0, 0);
    do_fill(line_addr(3, 2));
    check(find(a0).hit && !find(line_addr(2, 2)).hit && find(line_addr(3, 2)).hit,
          "victim is the LRU way");
    do_lookup(a0, 1, line_addr(3, 3), 1, 0, 0, 0);
    check_all();

    // directed: a fill of the set while the lookup waits in E2, in E3 and in E4
    do_lookup(line_addr(2, 2), 1, line_addr(2, 2), 1, 2, 0, 1);
    do_lookup(line_addr(2, 2), 1, line_addr(0, 1), 0, 0, 2, 2);
    do_lookup(line_addr(3, 2), 1, line_addr(0, 1), 0, 0, 0, 4);
    do_reread(line_addr(3, 2), 2'b01, line_addr(3, 2));

    // directed: one second read answers two lines of one set, and a line it lacks, on lane 1
    do_fill(line_addr(1, 3));
    do_fill(line_addr(2, 3));
    check(find(line_addr(1, 3)).hit && find(line_addr(2, 3)).hit, "two lines of set 3 held");
    do_reread(line_addr(1, 3), 2'b11, line_addr(2, 3) + 12);
    do_reread(line_addr(2, 3), 2'b11, line_addr(1, 3));
    do_reread(line_addr(1, 3), 2'b11, line_addr(3, 3));
    do_reread(line_addr(3, 3), 2'b11, line_addr(2, 3));
    do_reread(line_addr(3, 3), 2'b10, line_addr(1, 3));

    // directed: store update, error, invalidation
    do_update(line_addr(3, 2), 1'b1);
    do_update(line_addr(2, 2), 1'b0);
    check_all();
    do_inv();
    do_lookup(line_addr(3, 2), 1, line_addr(3, 2), 1, 0, 0, 0);
    check_all();

    // directed: a lookup whose read meets an invalidation finds nothing
    do_fill(line_addr(1, 1));
    look_req  = 2'b01;
    look_addr = {word_t'(0), line_addr(1, 1)};
    tick();
    inv = 1'b1;
    tick();
    for (int s = 0; s < SETS; s++) for (int w = 0; w < 2; w++) m_valid[s][w] = 1'b0;
    e3_first = 1'b1;
    #0.1;
    check(!u_dut.e3_look[0].hit, "lookup beside an invalidation hits");
    tick();

    // random
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      pick = $urandom_range(99);
      a0   = in_line(random_line());
      a1   = ($urandom_range(2) == 0) ? in_line(a0) : in_line(random_line());
      if (pick < 35) begin
        do_lookup(a0, $urandom_range(3) != 0, a1, $urandom_range(1), $urandom_range(2),
                  $urandom_range(2), $urandom_range(7));
      end else if (pick < 60) begin
        do_fill(a0);
      end else if (pick < 70) begin
        do_update(a0, $urandom_range(7) != 0);
      end else if (pick < 80) begin
        do_touch(a0, $urandom_range(1), a1, $urandom_range(1));
      end else if (pick < 94) begin
        a1 = in_line(line_addr($urandom_range(TAGS - 1), set_of(a0)));
        do_reread(a0, 2'($urandom_range(3)), $urandom_range(1) ? a1 : in_line(a0));
      end else if (pick < 96) begin
        do_inv();
      end else begin
        // reset in the middle of a lookup, and a lookup in the first cycle after it
        look_req  = 2'b01;
        look_addr = {a1, a0};
        tick();
        rst_n = 1'b0;
        model_reset();
        tick();
        rst_n = 1'b1;
        do_lookup(a0, 1, a1, 1, 0, 0, 0);
      end
      if (r % 500 == 0) check_all();
    end
    check_all();

    $display(
        "stale marks %0d, held lookups %0d, shared reads %0d, port 1 waits %0d, records that stood %0d, grants held off %0d, second reads of two tags %0d",
        stale_seen, held_seen, shared_seen, waits_seen, stood_seen, kept_seen, lanes_apart_seen);
    check(stood_seen > 0 && kept_seen > 0, "fills that left a record standing and grants held off");
    check(lanes_apart_seen > 0, "second reads of two tags of one set");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_dcache failed");
    $finish;
  end

endmodule
