`timescale 1ns / 1ps

module tb_smg_intc;
  import smg_pkg::*;

  localparam int unsigned N = IRQ_NUM;
  localparam int unsigned QUIET = 3;
  localparam int unsigned LATENCY_MAX = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N-1:0] irq = '0;
  logic sr_we = 1'b0;
  sysreg_idx_t sr_idx = '0;
  word_t sr_wdata = '0;
  word_t sr_rdata;
  status_t status = '0;
  logic halted = 1'b0;
  logic irq_req;
  logic [5:0] irq_src;
  logic [2:0] irq_prio;
  logic irq_ack = 1'b0;
  logic [5:0] irq_ack_src = '0;

  int passed = 0;
  int failed = 0;

  always #1.39 clk = ~clk;

  smg_intc u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .irq_i        (irq),
      .sr_we_i      (sr_we),
      .sr_idx_i     (sr_idx),
      .sr_wdata_i   (sr_wdata),
      .sr_rdata_o   (sr_rdata),
      .status_i     (status),
      .halted_i     (halted),
      .irq_req_o    (irq_req),
      .irq_src_o    (irq_src),
      .irq_prio_o   (irq_prio),
      .irq_ack_i    (irq_ack),
      .irq_ack_src_i(irq_ack_src)
  );

  // reference model of the controller, written from the register and pick rules
  logic [N-1:0] m_en, m_mode, m_pend, m_sync1, m_sync2, m_rise_prev;
  logic [2:0] m_prio[N];
  logic [N-1:0] m_recent[QUIET+1];
  int quiet;

  function automatic int level_of(logic [7:0] act);
    for (int l = 7; l >= 0; l--) if (act[l]) return l;
    return -1;
  endfunction

  function automatic logic [N-1:0] m_pending();
    return (m_mode & m_pend) | (~m_mode & m_sync2);
  endfunction

  // best pick under the present status; -1 when nothing qualifies
  function automatic int m_pick();
    int best = -1;
    logic [N-1:0] cand = m_pending() & m_en;
    if (!status.ie || status.exc || halted) return -1;
    for (int s = 0; s < N; s++) begin
      if (cand[s] && int'(m_prio[s]) > level_of(status.act)) begin
        if (best < 0 || m_prio[s] > m_prio[best]) best = s;
      end
    end
    return best;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_en <= '0;
      m_mode <= '0;
      m_pend <= '0;
      m_sync1 <= '0;
      m_sync2 <= '0;
      m_rise_prev <= '0;
      for (int s = 0; s < N; s++) m_prio[s] <= '0;
      for (int h = 0; h <= QUIET; h++) m_recent[h] <= '0;
      quiet <= 0;
    end else begin
      logic [N-1:0] en_n, mode_n, pend_n, rise, cleared;
      logic [2:0] prio_n[N];
      logic changed;
      en_n = m_en;
      mode_n = m_mode;
      prio_n = m_prio;
      rise = m_sync1 & ~m_sync2;
      pend_n = m_pend;
      cleared = '0;
      if (irq_ack) cleared[irq_ack_src] = 1'b1;
      if (sr_we) begin
        case (sr_idx)
          SR_IEN0:   en_n[31:0] = sr_wdata;
          SR_IEN1:   en_n[63:32] = sr_wdata;
          SR_IMODE0: mode_n[31:0] = sr_wdata;
          SR_IMODE1: mode_n[63:32] = sr_wdata;
          SR_IPEND0: cleared[31:0] |= sr_wdata;
          SR_IPEND1: cleared[63:32] |= sr_wdata;
          default:
          if (sr_idx >= SR_IPRIO0 && sr_idx < SR_IPRIO0 + 8) begin
            for (int f = 0; f < 8; f++) prio_n[(sr_idx-SR_IPRIO0)*8+f] = sr_wdata[4*f+:3];
          end
        endcase
      end
      // An edge that reaches the synchronizer output within a cycle of a clear is kept, and
      // one a cycle before the switch to edge mode counts, so no edge is lost to the window.
      pend_n = ((pend_n & ~(cleared & ~(rise | m_rise_prev))) | rise |
                (m_rise_prev & ~m_mode)) & mode_n;
      changed = sr_we || irq_ack || en_n != m_en || mode_n != m_mode || pend_n != m_pend ||
                m_sync1 != m_sync2;
      m_en <= en_n;
      m_mode <= mode_n;
      m_prio <= prio_n;
      m_pend <= pend_n;
      m_sync1 <= irq;
      m_sync2 <= m_sync1;
      m_rise_prev <= rise;
      m_recent[0] <= m_sync1;
      for (int h = 1; h <= QUIET; h++) m_recent[h] <= m_recent[h-1];
      quiet <= changed ? 0 : quiet + 1;
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // every cycle: a request must be legal now, and exact once the state has settled
  bit checking = 1'b0;
  always @(negedge clk) begin
    if (rst_n && checking) begin
      automatic int exp = m_pick();
      if (irq_req) begin
        automatic logic [N-1:0] recent = '0;
        for (int h = 0; h <= QUIET; h++) recent |= m_recent[h];
        check(status.ie && !status.exc && !halted, "request while masked");
        check(int'(irq_prio) > level_of(status.act), "request not above level");
        check(m_en[irq_src] && m_prio[irq_src] == irq_prio, $sformatf(
              "request for src %0d prio %0d: enable %0b prio %0d",
              irq_src,
              irq_prio,
              m_en[irq_src],
              m_prio[irq_src]
              ));
        check(m_mode[irq_src] ? m_pend[irq_src] : recent[irq_src], $sformatf(
              "request for src %0d that is not pending", irq_src));
      end
      if (quiet >= QUIET) begin
        check(irq_req == (exp >= 0), $sformatf("settled request %0b, model pick %0d", irq_req, exp
              ));
        if (exp >= 0 && irq_req) begin
          check(irq_src == 6'(exp) && irq_prio == m_prio[exp], $sformatf(
                "settled pick src %0d prio %0d, model src %0d prio %0d",
                irq_src,
                irq_prio,
                exp,
                m_prio[exp]
                ));
        end
      end
    end
  end

  // commit-side accesses, one cycle each
  task automatic mts(sysreg_idx_t idx, word_t data);
    @(negedge clk);
    sr_we = 1'b1;
    sr_idx = idx;
    sr_wdata = data;
    @(negedge clk);
    sr_we = 1'b0;
  endtask

  task automatic mfs(sysreg_idx_t idx, output word_t data);
    @(negedge clk);
    sr_idx = idx;
    #0.1 data = sr_rdata;
  endtask

  task automatic ack(logic [5:0] src);
    @(negedge clk);
    irq_ack = 1'b1;
    irq_ack_src = src;
    @(negedge clk);
    irq_ack = 1'b0;
  endtask

  task automatic settle();
    repeat (QUIET + 3) @(negedge clk);
  endtask

  task automatic set_prio(int src, int prio);
    word_t value;
    mfs(SR_IPRIO0 + sysreg_idx_t'(src / 8), value);
    value[4*(src%8)+:4] = 4'(prio);
    mts(SR_IPRIO0 + sysreg_idx_t'(src / 8), value);
  endtask

  task automatic expect_pick(bit req, int src, int prio, string what);
    settle();
    check(irq_req == req && (!req || (irq_src == 6'(src) && irq_prio == 3'(prio))), $sformatf(
          "%s: got req %0b src %0d prio %0d, want req %0b src %0d prio %0d",
          what,
          irq_req,
          irq_src,
          irq_prio,
          req,
          src,
          prio
          ));
  endtask

  task automatic clear_all();
    @(negedge clk);
    irq = '0;
    status = '0;
    status.ie = 1'b1;
    halted = 1'b0;
    mts(SR_IEN0, '0);
    mts(SR_IEN1, '0);
    mts(SR_IMODE0, '0);
    mts(SR_IMODE1, '0);
    for (int r = 0; r < 8; r++) mts(SR_IPRIO0 + sysreg_idx_t'(r), '0);
    settle();
    mts(SR_IPEND0, '1);
    mts(SR_IPEND1, '1);
    settle();
  endtask

  // directed cases
  task automatic test_registers();
    word_t value;
    mts(SR_IEN0, 32'hDEAD_BEEF);
    mts(SR_IEN1, 32'h0123_4567);
    mts(SR_IMODE0, 32'h5555_AAAA);
    mts(SR_IMODE1, 32'hF0F0_0F0F);
    mts(SR_IPRIO0 + 8'd3, 32'hFFFF_FFFF);
    mfs(SR_IEN0, value);
    check(value == 32'hDEAD_BEEF, "IEN0 readback");
    mfs(SR_IEN1, value);
    check(value == 32'h0123_4567, "IEN1 readback");
    mfs(SR_IMODE0, value);
    check(value == 32'h5555_AAAA, "IMODE0 readback");
    mfs(SR_IMODE1, value);
    check(value == 32'hF0F0_0F0F, "IMODE1 readback");
    mfs(SR_IPRIO0 + 8'd3, value);
    check(value == 32'h7777_7777, "IPRIO3 reserved bits read 0");
    mfs(8'h26, value);
    check(value == 0, "unlisted index reads 0");
    clear_all();
  endtask

  task automatic test_priority_and_ties();
    mts(SR_IEN0, '1);
    mts(SR_IEN1, '1);
    set_prio(5, 3);
    set_prio(9, 3);
    set_prio(40, 6);
    set_prio(41, 6);
    set_prio(63, 2);
    @(negedge clk);
    irq[9]  = 1'b1;
    irq[63] = 1'b1;
    expect_pick(1, 9, 3, "higher priority over higher number");
    irq[5] = 1'b1;
    expect_pick(1, 5, 3, "tie goes to the lowest source");
    irq[41] = 1'b1;
    expect_pick(1, 41, 6, "highest priority wins");
    irq[40] = 1'b1;
    expect_pick(1, 40, 6, "tie at priority 6");
    irq[40] = 1'b0;
    irq[41] = 1'b0;
    expect_pick(1, 5, 3, "level sources withdrawn");
    clear_all();
  endtask

  task automatic test_nesting();
    mts(SR_IEN0, '1);
    set_prio(1, 0);
    set_prio(2, 4);
    set_prio(3, 7);
    @(negedge clk);
    irq[1] = 1'b1;
    expect_pick(1, 1, 0, "priority 0 with no active level");
    status.act = 8'b0000_0001;
    expect_pick(0, 0, 0, "priority 0 blocked at level 0");
    irq[2] = 1'b1;
    expect_pick(1, 2, 4, "priority 4 above level 0");
    status.act = 8'b0001_0001;
    expect_pick(0, 0, 0, "priority 4 blocked at level 4");
    status.act = 8'b0000_1001;
    expect_pick(1, 2, 4, "level is the highest ACT bit");
    irq[3] = 1'b1;
    status.act = 8'b0101_0000;
    expect_pick(1, 3, 7, "priority 7 above level 6");
    status.act = 8'b1000_0000;
    expect_pick(0, 0, 0, "nothing above level 7");
    status.act = 8'b0;
    status.ie  = 1'b0;
    expect_pick(0, 0, 0, "IE clear");
    status.ie  = 1'b1;
    status.exc = 1'b1;
    expect_pick(0, 0, 0, "in the exception handler");
    status.exc = 1'b0;
    halted = 1'b1;
    expect_pick(0, 0, 0, "halted");
    halted = 1'b0;
    expect_pick(1, 3, 7, "unmasked again");
    clear_all();
  endtask

  task automatic test_edge_level_ack();
    word_t value;
    mts(SR_IEN0, 32'h0000_00F0);
    mts(SR_IMODE0, 32'h0000_0030);
    set_prio(4, 5);
    set_prio(5, 5);
    set_prio(6, 2);
    @(negedge clk);
    irq[4] = 1'b1;
    @(negedge clk);
    irq[4] = 1'b0;
    expect_pick(1, 4, 5, "edge pending after a pulse");
    mfs(SR_IPEND0, value);
    check(value == 32'h10, "IPEND0 shows the edge bit");
    irq[6] = 1'b1;
    expect_pick(1, 4, 5, "edge source stays ahead of a lower level source");
    ack(4);
    expect_pick(1, 6, 2, "acknowledge clears the edge bit");
    mfs(SR_IPEND0, value);
    check(value == 32'h40, "IPEND0 after acknowledge");
    ack(6);
    expect_pick(1, 6, 2, "acknowledge leaves a level source pending");
    @(negedge clk);
    irq[5] = 1'b1;
    expect_pick(1, 5, 5, "second edge source");
    mts(SR_IPEND0, 32'h20);
    expect_pick(1, 6, 2, "write 1 clears the edge bit");
    mts(SR_IPEND0, 32'h40);
    expect_pick(1, 6, 2, "write 1 ignores a level bit");
    mts(SR_IEN0, 32'h0000_0030);
    expect_pick(0, 0, 0, "disabled level source");
    irq[5] = 1'b0;
    repeat (4) @(negedge clk);
    irq[5] = 1'b1;
    expect_pick(1, 5, 5, "rising edge while enabled");
    mts(SR_IEN0, 32'h0);
    expect_pick(0, 0, 0, "disabled edge source");
    mts(SR_IEN0, 32'h20);
    expect_pick(1, 5, 5, "disabled edge source keeps its pending bit");
    mts(SR_IMODE0, 32'h0);
    mts(SR_IMODE0, 32'h20);
    expect_pick(0, 0, 0, "leaving edge mode drops the pending bit");
    clear_all();
  endtask

  // pending reads of edge sources idle, pending and cleared, beside level sources, in both halves
  task automatic test_pending_reads();
    word_t value;
    logic [N-1:0] expected;
    logic [N-1:0] model;
    mts(SR_IMODE0, 32'h0F0F_00FF);
    mts(SR_IMODE1, 32'hFF00_F0F0);
    settle();
    for (int step = 0; step < 3; step++) begin
      case (step)
        0: expected = '0;
        1: begin
          @(negedge clk);
          irq[3]  = 1'b1;
          irq[9]  = 1'b1;
          irq[33] = 1'b1;
          irq[36] = 1'b1;
          irq[60] = 1'b1;
          @(negedge clk);
          irq[3]  = 1'b0;
          irq[36] = 1'b0;
          irq[60] = 1'b0;
          settle();
          expected = '0;
          expected[3] = 1'b1;
          expected[9] = 1'b1;
          expected[33] = 1'b1;
          expected[36] = 1'b1;
          expected[60] = 1'b1;
        end
        default: begin
          mts(SR_IPEND0, '1);
          mts(SR_IPEND1, '1);
          settle();
          expected = '0;
          expected[9] = 1'b1;
          expected[33] = 1'b1;
        end
      endcase
      model = m_pending();
      mfs(SR_IPEND0, value);
      check(value == expected[31:0] && value == model[31:0], $sformatf(
            "IPEND0 reads %h, expected %h", value, expected[31:0]));
      mfs(SR_IPEND1, value);
      check(value == expected[63:32] && value == model[63:32], $sformatf(
            "IPEND1 reads %h, expected %h", value, expected[63:32]));
    end
    clear_all();
  endtask

  // the controller's share of the interrupt latency, from the input change to a request
  task automatic test_latency();
    int cycles;
    mts(SR_IEN1, 32'h8000_0000);
    mts(SR_IMODE1, 32'h8000_0000);
    set_prio(63, 1);
    for (int mode = 0; mode < 2; mode++) begin
      mts(SR_IMODE1, mode ? 32'h8000_0000 : 32'h0);
      settle();
      @(negedge clk);
      irq[63] = 1'b1;
      cycles  = 0;
      while (!irq_req && cycles < 20) begin
        @(negedge clk);
        cycles++;
      end
      check(irq_req && cycles <= LATENCY_MAX, $sformatf(
            "%s latency %0d cycles (limit %0d)", mode ? "edge" : "level", cycles, LATENCY_MAX));
      $display("interrupt request %0d cycles after a %s input change", cycles,
               mode ? "edge" : "level");
      irq[63] = 1'b0;
      ack(63);
      settle();
    end
    clear_all();
  endtask

  // random traffic with a small core that takes, nests and returns
  task automatic test_random(int cycles);
    int pending_take = -1;
    int delay = 0;
    int taken = 0;
    int nested = 0;
    int reads = 0;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      sr_we   = 1'b0;
      irq_ack = 1'b0;
      for (int b = 0; b < 4; b++)
      if ($urandom_range(0, 9) == 0) irq[$urandom_range(0, N-1)] ^= 1'b1;
      if ($urandom_range(0, 29) == 0) begin
        sr_we = 1'b1;
        case ($urandom_range(
            0, 5
        ))
          0: begin
            sr_idx   = SR_IEN0 + sysreg_idx_t'($urandom_range(0, 1));
            sr_wdata = $urandom();
          end
          1: begin
            sr_idx   = SR_IMODE0 + sysreg_idx_t'($urandom_range(0, 1));
            sr_wdata = $urandom();
          end
          2: begin
            sr_idx   = SR_IPEND0 + sysreg_idx_t'($urandom_range(0, 1));
            sr_wdata = $urandom() & $urandom();
          end
          default: begin
            sr_idx   = SR_IPRIO0 + sysreg_idx_t'($urandom_range(0, 7));
            sr_wdata = $urandom();
          end
        endcase
      end
      // the model takes an edge a cycle ahead of the synchronizer, so reads are compared once
      // the inputs have settled
      if (!sr_we && quiet >= QUIET && $urandom_range(0, 1) == 0) begin
        logic [N-1:0] pending;
        sr_idx  = SR_IPEND0 + sysreg_idx_t'($urandom_range(0, 1));
        pending = m_pending();
        #0.1;
        check(sr_rdata == (sr_idx == SR_IPEND0 ? pending[31:0] : pending[63:32]), $sformatf(
              "register %h reads %h, model %h", sr_idx, sr_rdata, pending));
        reads++;
      end
      if ($urandom_range(0, 49) == 0) status.ie = !status.ie;
      if ($urandom_range(0, 99) == 0) status.exc = !status.exc;
      if ($urandom_range(0, 199) == 0) halted = !halted;
      // return from the highest level now and then
      if (status.act != 0 && $urandom_range(0, 39) == 0) begin
        status.act[level_of(status.act)] = 1'b0;
      end
      // take the presented interrupt after a short delay, as commit would
      if (pending_take < 0 && irq_req && !sr_we) begin
        pending_take = irq_src;
        delay = $urandom_range(0, 3);
      end
      if (pending_take >= 0) begin
        if (delay == 0) begin
          if (irq_req && irq_src == 6'(pending_take) && !sr_we) begin
            irq_ack = 1'b1;
            irq_ack_src = irq_src;
            if (status.act != 0) nested++;
            status.act[irq_prio] = 1'b1;
            taken++;
          end
          pending_take = -1;
        end else begin
          delay--;
        end
      end
    end
    @(negedge clk);
    sr_we   = 1'b0;
    irq_ack = 1'b0;
    $display("random: %0d interrupts taken, %0d of them nested, %0d pending reads", taken, nested,
             reads);
    check(taken > cycles / 200 && nested > 0 && reads > cycles / 20,
          "random traffic took and nested interrupts and read the pending sources");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    status.ie = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    checking = 1'b1;
    test_registers();
    test_priority_and_ties();
    test_nesting();
    test_edge_level_ack();
    test_pending_reads();
    test_latency();
    test_random(40000);
    clear_all();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_smg_intc failed");
    $finish;
  end

endmodule
