module smg_tb_cases_loops
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input logic clk_i
);

  // words shared with the C cases
  localparam word_t LabelAddr = 32'h0000_0D00;
  localparam word_t BootProgram = 32'h0008_0800;
  localparam int BootWords = 22;
  localparam word_t BootBreak = 32'h0008_0844;
  localparam int BootPasses = 6;
  localparam int RowBytes = ROW_W / 8;

  // kind, widths and counts of a loop shape, one nibble each (C label of the case)
  function automatic string shape_name(word_t label);
    int width;
    int second;
    int outer;
    int inner;
    width  = int'(label[19:16]);
    second = int'(label[15:12]);
    outer  = int'(label[7:4]);
    inner  = int'(label[3:0]);
    case (label[23:20])
      4'd0: return $sformatf("nested %0d/%0d, one %0d-word line ends both", outer, inner, width);
      4'd1:
      return $sformatf(
          "nested %0d/%0d, %0d-word inner end line, %0d-word outer end line",
          outer,
          inner,
          width,
          second
      );
      4'd2:
      return $sformatf(
          "nested %0d/%0d, inner lines of %0d and %0d words in one block",
          outer,
          inner,
          second,
          width
      );
      4'd3: return $sformatf("loop 0 alone, count %0d, one %0d-word line", outer, width);
      4'd4: return $sformatf("loop 1 alone, count %0d, one %0d-word line", outer, width);
      default: return $sformatf("unknown shape %08h", label);
    endcase
  endfunction

  // the result triples, then a table of the shapes: two triples each, lines then cycles
  task automatic loop_results();
    int shapes;
    int slow;
    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (smg_dpi_done() != 1) return;
    tb_top.check_results();
    shapes = int'(dmem_expected_word(RESULT_BASE)) / 2;
    slow   = 0;
    for (int i = 0; i < shapes; i++) begin
      word_t lines;
      word_t seen_lines;
      word_t cycles;
      lines = dmem_expected_word(RESULT_BASE + 8 + 24 * i);
      seen_lines = dmem_expected_word(RESULT_BASE + 12 + 24 * i);
      cycles = dmem_expected_word(RESULT_BASE + 24 + 24 * i);
      if (cycles != lines) slow++;
      $display("%s: %s: %0d lines, %0d counted, %0d cycles%s", test_name, shape_name(
               dmem_expected_word(LabelAddr + 4 * i)), lines, seen_lines, cycles,
               cycles != lines ? $sformatf(", %0d extra", $signed(cycles - lines)) : "");
    end
    $display("%s: %0d of %0d loop shapes took more cycles than lines", test_name, slow, shapes);
    check(shapes > 0, "the program measured loop shapes");
  endtask

  // DMA bursts through the traffic driver, which checks every response

  task automatic dma_write_rows(word_t addr, logic [ROW_W-1:0] rows[$]);
    axi_ax_t ax;
    ax = '0;
    ax.id = 4'd2;
    ax.addr = addr;
    ax.size = 3'd5;
    ax.burst = AXI_BURST_INCR;
    ax.len = 8'(rows.size() - 1);
    @(negedge clk_i);
    while (tb_top.u_dma.in_flight >= tb_top.u_dma.max_outstanding || tb_top.u_dma.req_q.aw_valid)
      @(negedge clk_i);
    tb_top.u_dma.aw_txn = tb_top.u_dma.make_txn(1'b1, ax);
    foreach (rows[b]) begin
      tb_top.u_dma.aw_txn.data[b] = rows[b];
      tb_top.u_dma.aw_txn.strb[b] = '1;
      tb_top.u_dma.wq_data.push_back(rows[b]);
      tb_top.u_dma.wq_strb.push_back('1);
      tb_top.u_dma.wq_last.push_back(b == rows.size() - 1);
    end
    tb_top.u_dma.mark_rows(1'b1, ax, 1);
    tb_top.u_dma.in_flight++;
    tb_top.u_dma.req_q.aw_valid = 1'b1;
    tb_top.u_dma.req_q.aw = ax;
    while (!tb_top.u_dma.idle()) @(posedge clk_i);
  endtask

  function automatic logic [ROW_W-1:0] image_row(word_t addr);
    logic [ROW_W-1:0] row;
    for (int i = 0; i < VEC_WORDS; i++) row[32*i+:32] = smg_dpi_tcm_word(addr - PTCM_BASE + 4 * i);
    return row;
  endfunction

  // Halt on reset, the program in by DMA over words that are not code, breakpoint 0 in its loop,
  // then RESUME at every halt until the program ends.
  task automatic run_fetch_boot();
    logic [ROW_W-1:0] rows[$];
    int first_row;
    int row_count;
    int halts;
    int done;
    bit ok;
    word_t value;

    tb_top.power_on();
    tb_top.load_program();
    first_row = int'((BootProgram - PTCM_BASE) / RowBytes);
    row_count = (4 * BootWords + RowBytes - 1) / RowBytes;

    // the program's rows hold other words that are not code until the DMA writes them
    for (int r = 0; r < row_count; r++) begin
      tb_top.u_core.u_imem.u_ptcm.u_ram.mem_q[first_row+r] =
          image_row(BootProgram + 32'h400 + RowBytes * r);
    end

    tb_top.u_apb.set_halt_on_reset(1'b1);
    tb_top.release_core();
    tb_top.wait_halted(400, ok);
    check(ok, "the core halts on reset");
    tb_top.expect_reason(HALT_RESET);

    for (int r = 0; r < row_count; r++) rows.push_back(image_row(BootProgram + RowBytes * r));
    dma_write_rows(BootProgram, rows);
    for (int r = 0; r < row_count; r++) begin
      check(tb_top.u_core.u_imem.u_ptcm.u_ram.mem_q[first_row+r] == rows[r], $sformatf(
            "program row %08h written by DMA", BootProgram + RowBytes * r));
    end

    tb_top.u_apb.write(DBG_BPADDR0, BootBreak);
    tb_top.u_apb.write(DBG_BPCTRL, 32'h1);
    tb_top.u_apb.write(DBG_DPC, BootProgram);
    tb_top.u_apb.set_halt_on_reset(1'b0);
    halts = 0;
    for (int pass = 0; pass < BootPasses && !stop_request; pass++) begin
      tb_top.resume_core();
      tb_top.wait_halted(2000, ok);
      check(ok, $sformatf("pass %0d halts at the breakpoint", pass));
      if (!ok) break;
      halts++;
      tb_top.expect_reason(HALT_BREAK);
      tb_top.u_apb.read(DBG_DPC, value);
      check(value == BootBreak, $sformatf(
            "DPC %08h at the breakpoint, expected %08h", value, BootBreak));
    end
    $display("%s: %0d halts at the breakpoint in %0d passes", test_name, halts, BootPasses);
    if (halts == BootPasses) tb_top.resume_core();
    tb_top.wait_done(done);
    tb_top.end_of_program(done);
  endtask

  // plan and pass counts of the follow cases, written by the C case
  localparam word_t FollowPlan = 32'h0000_2000;
  localparam word_t FollowSeen = 32'h0000_3000;
  localparam int FollowPlanWords = 5;

  function automatic string follow_name(word_t label);
    string form;
    case (label[19:16])
      4'd0: form = "LOOP first in a line into the next block";
      4'd1: form = "LOOP last in a line from the block before";
      4'd2: form = "LOOP alone at word 0";
      default: form = "unknown form";
    endcase
    return $sformatf(
        "%s, lead lines of %0d, body lines of %0d, counts %0d and %0d",
        form,
        int'(label[15:12]),
        int'(label[11:8]),
        int'(label[7:4]),
        int'(label[3:0])
    );
  endfunction

  // Every refill answers at once, and the first refill of each shape's body line is held back by
  // its planned cycles, so the block that holds it waits in F2 for a known time.
  task automatic follow_late();
    int shapes;
    wait (lockstep_on);
    tb_top.u_axi_mem.ready_pct = 100;
    tb_top.u_axi_mem.latency_max = 0;
    shapes = int'(dmem_expected_word(FollowPlan));
    for (int i = 0; i < shapes; i++) begin
      word_t plan;
      plan = FollowPlan + 4 + 4 * FollowPlanWords * i;
      tb_top.u_axi_mem.refill_hold[dmem_expected_word(plan+4)] = int'(dmem_expected_word(plan + 8));
    end

    while (smg_dpi_done() == 0 && !stop_request) @(posedge clk_i);
    if (smg_dpi_done() != 1) return;
    for (int i = 0; i < shapes; i++) begin
      word_t plan;
      word_t line;
      word_t want [2];
      word_t seen [2];
      plan = FollowPlan + 4 + 4 * FollowPlanWords * i;
      line = dmem_expected_word(plan + 4);
      for (int k = 0; k < 2; k++) begin
        want[k] = dmem_expected_word(plan + 12 + 4 * k);
        seen[k] = dmem_expected_word(FollowSeen + 8 * i + 4 * k);
      end
      check(seen == want, $sformatf(
            "shape %0d: %0d and %0d passes of the two bodies, expected %0d and %0d",
            i,
            seen[0],
            seen[1],
            want[0],
            want[1]
            ));
      check(tb_top.u_axi_mem.refill_first_end.exists(line), $sformatf(
            "shape %0d: the body line at %08h was refilled", i, line));
      if (!tb_top.u_axi_mem.refill_first_end.exists(line)) continue;
      $display("%s: shape %0d: %s, hold %0d: refill of %08h from cycle %0d to %0d", test_name, i,
               follow_name(dmem_expected_word(plan)), dmem_expected_word(plan + 8), line,
               tb_top.u_axi_mem.refill_first_ar[line], tb_top.u_axi_mem.refill_first_end[line]);
    end
    check(shapes > 0, "the program ran follow shapes");
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    case (name)
      "case_loop_nest_single", "case_loop_nest_control": loop_results();
      "case_loop_follow_late": follow_late();
      default: ;
    endcase
  end

endmodule

// The cases run beside tb_top's own sequence, which loads the program and ends the run.
bind tb_top smg_tb_cases_loops u_cases_loops (.clk_i(clk));
