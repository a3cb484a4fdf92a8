`timescale 1ns / 1ps

module tb_mem_sq;
  import smg_pkg::*;
  import smg_mem_pkg::*;

  localparam int unsigned CYCLES = 100000;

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

  logic [1:0] enq;
  word_t [1:0] enq_addr;
  logic [1:0][3:0] enq_count;
  vec_t [1:0] enq_data;
  logic [SQ_AW:0] count;
  logic empty, urgent, dma_probe, dma_overlap;
  sq_req_t req;
  hb_vec_t gnt;
  logic [1:0] load_probe, load_overlap;
  row_pair_t [1:0] load_rows;
  row_pair_t dma_rows;

  smg_store_queue u_sq (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .enq_i         (enq),
      .enq_addr_i    (enq_addr),
      .enq_count_i   (enq_count),
      .enq_data_i    (enq_data),
      .count_o       (count),
      .empty_o       (empty),
      .req_o         (req),
      .gnt_i         (gnt),
      .urgent_o      (urgent),
      .load_probe_i  (load_probe),
      .load_rows_i   (load_rows),
      .load_overlap_o(load_overlap),
      .dma_probe_i   (dma_probe),
      .dma_rows_i    (dma_rows),
      .dma_overlap_o (dma_overlap)
  );

  // model entries: the word addresses still to be written
  typedef struct {
    word_t addr;
    int unsigned count;
    vec_t data;
    bit pend[2];  // [odd]
  } entry_t;
  entry_t model[$];
  int unsigned age = 0;
  bit urgent_exp = 1'b0;

  // rows of a set of word addresses, built word by word
  function automatic row_pair_t rows_of_words(word_t first_word, int unsigned words);
    row_pair_t rp = '0;
    for (int k = 0; k < words; k++) begin
      word_t w = first_word + k;
      word_t row = w >> 3;
      if (row[0]) begin
        rp.odd = 1'b1;
        rp.odd_idx = row_idx_t'(row >> 1);
        rp.odd_mask[w%8] = 1'b1;
      end else begin
        rp.even = 1'b1;
        rp.even_idx = row_idx_t'(row >> 1);
        rp.even_mask[w%8] = 1'b1;
      end
    end
    return rp;
  endfunction

  function automatic bit word_pending(entry_t e, word_t w);
    word_t first = e.addr >> 2;
    if (w < first || w >= first + e.count) return 1'b0;
    return e.pend[(w>>3)&1];
  endfunction

  function automatic bit overlaps(entry_t e, word_t first_word, int unsigned words);
    for (int k = 0; k < words; k++) if (word_pending(e, first_word + k)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic word_t pick_addr(int unsigned words);
    if ($urandom_range(0, 1)) return 32'h0000_FFC0 + 4 * $urandom_range(0, 32 - words);
    return 4 * $urandom_range(0, 32 - words);
  endfunction

  // the code's data columns, bit 0 first, to check the package's encoder independently
  localparam logic [6:0] COLUMNS[32] = '{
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

  function automatic ecc_t columns_encode(word_t data);
    ecc_t check = '0;
    for (int i = 0; i < 32; i++) if (data[i]) check ^= COLUMNS[i];
    return check;
  endfunction

  initial begin
    check(ecc_encode('0) == 7'h00 && ecc_encode('1) == 7'h60, "code of zero and all ones");
    for (int i = 0; i < 1000; i++) begin
      automatic word_t d = $urandom;
      check(ecc_encode(d) == columns_encode(d), $sformatf("encoder on %h", d));
    end
  end

  // probes of this cycle, as word ranges
  word_t probe_first[3];
  int unsigned probe_words[3];
  bit probe_on[3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq <= '0;
      gnt <= '0;
      load_probe <= '0;
      dma_probe <= 1'b0;
    end
  end

  initial begin
    int unsigned p_enq, p_gnt;
    rst_n = 1'b0;
    enq = '0;
    gnt = '0;
    load_probe = '0;
    dma_probe = 1'b0;
    load_rows = '0;
    dma_rows = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    p_enq = 50;
    p_gnt = 50;
    for (int c = 0; c < CYCLES; c++) begin
      bit pop;
      bit head_overlap;
      int unsigned pushed;
      @(negedge clk);
      if (c % 400 == 0) begin
        p_enq = $urandom_range(5, 100);
        p_gnt = $urandom_range(5, 100);
      end

      // outputs against the model
      check(int'(count) == model.size() && empty == (model.size() == 0), "count");
      check(urgent == urgent_exp, $sformatf("urgent %0d expected %0d", urgent, urgent_exp));
      if (model.size() != 0) begin
        automatic entry_t  h = model[0];
        automatic hb_vec_t exp_hb = '0;
        for (int k = 0; k < h.count; k++) begin
          automatic word_t a = h.addr + 4 * k;
          if (h.pend[a[5]]) exp_hb[{a[17:16], a[5]}] = 1'b1;
          if (h.pend[a[5]]) begin
            automatic row_t row = a[15:6];
            check((a[5] ? req.odd_row : req.even_row) == row, "drain row");
            check((a[5] ? req.odd_mask[a[4:2]] : req.even_mask[a[4:2]]) == 1'b1, "drain mask");
            check(req.data[32*a[4:2]+:32] == h.data[k], "drain data");
            check(req.check[a[4:2]] == ecc_encode(h.data[k]), "drain check bits");
          end
        end
        check(req.hb == exp_hb, $sformatf("drain half-banks %b expected %b", req.hb, exp_hb));
        check($countones(req.even_mask) + $countones(req.odd_mask) == h.count, "mask size");
      end else begin
        check(req.hb == '0, "no drain when empty");
      end

      // probes
      head_overlap = 1'b0;
      for (int i = 0; i < 3; i++) begin
        automatic bit exp = 1'b0;
        if (!probe_on[i]) continue;
        foreach (model[e]) begin
          if (overlaps(model[e], probe_first[i], probe_words[i])) begin
            exp = 1'b1;
            if (e == 0) head_overlap = 1'b1;
          end
        end
        if (i < 2 && load_overlap[i] != exp && failed < 1) begin
          foreach (model[e])
          $display(
              "model %0d: %h/%0d pend %0d%0d",
              e,
              model[e].addr,
              model[e].count,
              model[e].pend[0],
              model[e].pend[1]
          );
          for (int q = 0; q < SQ_DEPTH; q++)
          $display(
              "dut %0d: v%0d %p pend %0d%0d",
              q,
              u_sq.entry_q[q].valid,
              u_sq.entry_q[q].rows,
              u_sq.entry_q[q].even_pend,
              u_sq.entry_q[q].odd_pend
          );
          $display("head %0d", u_sq.head_q);
        end
        if (i < 2)
          check(load_overlap[i] == exp, $sformatf(
                "load %0d overlap got %0d words %h+%0d rows %p head %h/%0d/%p",
                i,
                load_overlap[i],
                probe_first[i],
                probe_words[i],
                load_rows[i],
                model.size() ? model[0].addr : 0,
                model.size() ? model[0].count : 0,
                u_sq.entry_q[u_sq.head_q].rows
                ));
        else check(dma_overlap == exp, "DMA overlap");
      end

      // grants of this cycle act at the next edge
      pop = 1'b0;
      if (model.size() != 0) begin
        for (int hb = 0; hb < HALF_BANKS; hb++) begin
          if (gnt[hb]) begin
            check(req.hb[hb], "grant without request");
            model[0].pend[hb%2] = 1'b0;
          end
        end
        pop = !model[0].pend[0] && !model[0].pend[1];
      end
      pushed = enq[0] + enq[1];

      // next urgency and age
      if (model.size() != 0 && !pop) age = (age < 8) ? age + 1 : 8;
      else age = 0;
      urgent_exp = (model.size() - pop + pushed == SQ_DEPTH) || (age == 8) ||
                   (head_overlap && !pop);
      if (pop) begin
        void'(model.pop_front());
        if (model.size() != 0 && !pop) age = 0;
      end
      for (int p = 0; p < 2; p++) begin
        if (enq[p]) begin
          entry_t e;
          e.addr = enq_addr[p];
          e.count = enq_count[p];
          e.data = enq_data[p];
          e.pend[0] = 1'b0;
          e.pend[1] = 1'b0;
          for (int k = 0; k < e.count; k++) e.pend[((e.addr+4*k)>>5)&1] = 1'b1;
          model.push_back(e);
        end
      end
      if (pop && model.size() == 0) age = 0;

      @(posedge clk);
      #0.1;

      // next cycle's stimulus
      enq = '0;
      begin
        automatic int unsigned room = SQ_DEPTH - model.size();
        for (int p = 0; p < 2; p++) begin
          if (room > 0 && $urandom_range(0, 99) < p_enq) begin
            enq[p] = 1'b1;
            enq_count[p] = 4'(1 << $urandom_range(0, 3));
            enq_addr[p] = pick_addr(enq_count[p]);
            for (int k = 0; k < VEC_WORDS; k++) enq_data[p][k] = $urandom;
            room--;
          end
        end
        if (!enq[0] && enq[1]) begin
          enq[0] = 1'b1;
          enq[1] = 1'b0;
          enq_addr[0] = enq_addr[1];
          enq_count[0] = enq_count[1];
          enq_data[0] = enq_data[1];
        end
      end
      gnt = '0;
      for (int hb = 0; hb < HALF_BANKS; hb++)
      gnt[hb] = req.hb[hb] && ($urandom_range(0, 99) < p_gnt);
      for (int i = 0; i < 3; i++) begin
        probe_on[i] = $urandom_range(0, 1);
        probe_words[i] = (i < 2) ? (1 << $urandom_range(0, 3)) + $urandom_range(0, 1) : 8;
        probe_first[i] = pick_addr(probe_words[i]) >> 2;
        if (i == 2) probe_first[i] = {probe_first[i][31:3], 3'b000};
      end
      for (int i = 0; i < 2; i++) begin
        load_probe[i] = probe_on[i];
        load_rows[i]  = rows_of_words(probe_first[i], probe_words[i]);
      end
      dma_probe = probe_on[2];
      dma_rows  = rows_of_words(probe_first[2], probe_words[2]);
      if (!dma_probe) dma_rows = '0;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_sq failed");
    $finish;
  end

endmodule
