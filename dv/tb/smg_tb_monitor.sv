module smg_tb_monitor
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input commit_rec_t rec_i
);

  bit trace;
  initial trace = $test$plusargs("rec_trace");

  function automatic void store_to_shadow(st_rec_t st);
    for (int w = 0; w < int'(st.count); w++) begin
      for (int b = 0; b < 4; b++) shadow[st.addr+4*w+b] = st.data[w][8*b+:8];
    end
  endfunction

  // an uncached store must match the write the AXI master made for it
  function automatic void match_bus_write(st_rec_t st);
    bus_write_t bw;
    logic [31:0] strb;
    word_t row;
    if (bus_writes.size() == 0) begin
      note_fail($sformatf(
                "uncached store to %08h in the record was never written on the AXI master", st.addr
                ));
      return;
    end
    bw   = bus_writes.pop_front();
    row  = {st.addr[31:5], 5'd0};
    strb = '0;
    for (int i = 0; i < 4 * int'(st.count); i++) strb[st.addr[4:0]+i] = 1'b1;
    if ({bw.addr[31:5], 5'd0} != row || bw.strb != strb) begin
      note_fail($sformatf(
                "uncached store %08h x%0d: bus wrote row %08h strobes %08h, expected %08h",
                st.addr,
                st.count,
                bw.addr,
                bw.strb,
                strb
                ));
      return;
    end
    for (int i = 0; i < 4 * int'(st.count); i++) begin
      if (bw.data[8*(st.addr[4:0]+i)+:8] != st.data[i/4][8*(i%4)+:8]) begin
        note_fail($sformatf(
                  "uncached store %08h: bus data differs from the record at byte %0d", st.addr, i));
        return;
      end
    end
    passed++;
  endfunction

  // a sweep zeroes the data memory
  function automatic void ecc_after_record();
    if (smg_dpi_ecc_inits() != ecc_inits_seen) begin
      ecc_inits_seen = smg_dpi_ecc_inits();
      shadow.delete();
      dmem_swept = 1'b1;
    end
    if (smg_dpi_ecc_ctl() != ecc_ctl_last) begin
      ecc_ctl_last   = smg_dpi_ecc_ctl();
      ecc_en_changed = cycle;
    end
    ecc_outputs_follow("the line at the record", cycle);
  endfunction

  function automatic void take(commit_rec_t rec);
    int rc;
    smg_dpi_rec_begin(cycle, int'(rec.kind), rec.pc, rec.next_pc, int'(rec.count), int'(rec.cause),
                      int'(rec.detail), rec.fault_addr, int'(rec.irq_src), int'(rec.irq_level));
    for (int i = 0; i < COMMIT_WR_SLOTS; i++) begin
      if (rec.wr[i].valid) begin
        smg_dpi_rec_wr(int'(rec.wr[i].file), int'(rec.wr[i].kbank), int'(rec.wr[i].index),
                       int'(rec.wr[i].count), rec.wr[i].data);
      end
    end
    for (int b = 0; b < $size(rec.acc); b++) begin
      if (rec.acc[b].mask != '0) smg_dpi_rec_acc(b, int'(rec.acc[b].mask), rec.acc[b].data);
    end
    for (int p = 0; p < 2; p++) begin
      if (rec.st[p].valid) begin
        smg_dpi_rec_st(p, rec.st[p].addr, int'(rec.st[p].count), rec.st[p].data,
                       int'(rec.st[p].uncached));
      end
    end
    if (trace) begin
      $display("rec %0d: kind %0d pc %08h next %08h count %0d cause %0d", cycle, rec.kind, rec.pc,
               rec.next_pc, rec.count, rec.cause);
      for (int i = 0; i < COMMIT_WR_SLOTS; i++) begin
        if (rec.wr[i].valid) begin
          $display("  wr file %0d index %0d count %0d word0 %08h", rec.wr[i].file, rec.wr[i].index,
                   rec.wr[i].count, rec.wr[i].data[0]);
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (rec.st[p].valid) begin
          $display("  st%0d %08h count %0d uncached %0b", p, rec.st[p].addr, rec.st[p].count,
                   rec.st[p].uncached);
        end
      end
    end
    rc = smg_dpi_rec_end();
    records++;
    if (rc != 0) begin
      note_fail(
          $sformatf(
          "lockstep mismatch at pc %08h (kind %0d), see the model's case above", rec.pc, rec.kind));
      stop_request = 1'b1;
      return;
    end

    ecc_after_record();

    case (rec.kind)
      REC_COMMIT: begin
        commits++;
        for (int i = 0; i < COMMIT_WR_SLOTS; i++) begin
          if (rec.wr[i].valid && rec.wr[i].file == RF_J) begin
            for (int w = 0; w < int'(rec.wr[i].count) && int'(rec.wr[i].index) + w < 32; w++) begin
              j_value[int'(rec.wr[i].index)+w] = rec.wr[i].data[w];
              j_time[int'(rec.wr[i].index)+w]  = $realtime;
              j_writes[int'(rec.wr[i].index)+w]++;
            end
          end
        end
        for (int p = 0; p < 2; p++) begin
          if (rec.st[p].valid && !rec.st[p].uncached) store_to_shadow(rec.st[p]);
          if (rec.st[p].valid && rec.st[p].uncached) match_bus_write(rec.st[p]);
          if (rec.st[p].valid && !rec.st[p].uncached && rec.st[p].addr == MARK_ADDR) begin
            mark = rec.st[p].data[0];
            mark_cycle = cycle;
            ->mark_event;
          end
        end
      end
      REC_EXCEPTION: exceptions++;
      REC_INTERRUPT: interrupts++;
      default: halts++;
    endcase

    last_rec_time = $realtime;
    last_rec.cycle = cycle;
    last_rec.kind = int'(rec.kind);
    last_rec.pc = rec.pc;
    last_rec.next_pc = rec.next_pc;
    last_rec.irq_src = int'(rec.irq_src);
    last_rec.irq_level = int'(rec.irq_level);
    last_rec.cause = int'(rec.cause);
    ->rec_event;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) ecc_history_reset();
    else ecc_sample();
    if (rst_ni && lockstep_on && !stop_request) begin
      ecc_expects_check();
      if ($isunknown(rec_i.valid)) begin
        note_fail("commit record valid is unknown out of reset");
        stop_request = 1'b1;
      end else if (rec_i.valid) begin
        take(rec_i);
      end
    end
  end

endmodule
