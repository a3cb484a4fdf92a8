`include "smg_assert.svh"

module smg_store_queue
  import smg_pkg::*;
  import smg_mem_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic      [    1:0]      enq_i,           // port 0 enters ahead of port 1
    input  word_t     [    1:0]      enq_addr_i,
    input  logic      [    1:0][3:0] enq_count_i,
    input  vec_t      [    1:0]      enq_data_i,
    output logic      [SQ_AW:0]      count_o,
    output logic                     empty_o,
    output sq_req_t                  req_o,
    input  hb_vec_t                  gnt_i,
    output logic                     urgent_o,
    input  logic      [    1:0]      load_probe_i,
    input  row_pair_t [    1:0]      load_rows_i,
    output logic      [    1:0]      load_overlap_o,
    input  logic                     dma_probe_i,
    input  row_pair_t                dma_rows_i,
    output logic                     dma_overlap_o
);

  sq_entry_t [SQ_DEPTH-1:0] entry_q;
  logic [SQ_AW-1:0] head_q, tail_q;
  logic [SQ_AW:0] count_d, count_q;
  logic [SQ_AGE_W-1:0] age_d, age_q;
  logic urgent_d, urgent_q;

  sq_entry_t head;
  hb_idx_t even_hb, odd_hb;
  logic even_gnt, odd_gnt, pop;
  logic [1:0] push_num;
  logic [SQ_AW:0] count_push;

  localparam hb_vec_t HB_EVEN = hb_vec_t'({(HALF_BANKS / 2) {2'b01}});

  assign head = entry_q[head_q];

  // drain request of the oldest entry
  assign even_hb = hb_of(head.rows.even_idx, 1'b0);
  assign odd_hb = hb_of(head.rows.odd_idx, 1'b1);

  always_comb begin
    req_o           = '0;
    req_o.even_row  = head.rows.even_idx[HB_ROW_AW-1:0];
    req_o.odd_row   = head.rows.odd_idx[HB_ROW_AW-1:0];
    req_o.even_mask = head.rows.even_mask;
    req_o.odd_mask  = head.rows.odd_mask;
    req_o.data      = head.data;
    req_o.check     = head.check;
    if (head.valid && head.even_pend) req_o.hb[even_hb] = 1'b1;
    if (head.valid && head.odd_pend) req_o.hb[odd_hb] = 1'b1;
  end

  // the grants come late, so they are masked by the request rather than indexed
  assign even_gnt = |(gnt_i & req_o.hb & HB_EVEN);
  assign odd_gnt = |(gnt_i & req_o.hb & ~HB_EVEN);
  assign pop = head.valid && (!head.even_pend || even_gnt) && (!head.odd_pend || odd_gnt);

  assign push_num = 2'(enq_i[0]) + 2'(enq_i[1]);
  assign count_push = count_q + (SQ_AW + 1)'(push_num);
  assign count_d = pop ? count_push - (SQ_AW + 1)'(1) : count_push;

  // row words of each new entry and their check bits
  row_data_t [1:0] enq_row;
  row_chk_t  [1:0] enq_check;

  for (genvar p = 0; p < 2; p++) begin : g_enc
    assign enq_row[p] = rotate_to_row(enq_data_i[p], enq_addr_i[p][4:2]);

    for (genvar w = 0; w < ROW_WORDS; w++) begin : g_word
      smg_ecc_enc u_enc (
          .data_i (enq_row[p][w*XLEN+:XLEN]),
          .check_o(enq_check[p][w])
      );
    end
  end

  // entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < SQ_DEPTH; i++) begin
        entry_q[i].valid     <= 1'b0;
        entry_q[i].even_pend <= 1'b0;
        entry_q[i].odd_pend  <= 1'b0;
      end
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (head.valid) begin
        if (even_gnt) entry_q[head_q].even_pend <= 1'b0;
        if (odd_gnt) entry_q[head_q].odd_pend <= 1'b0;
      end
      if (pop) begin
        entry_q[head_q].valid <= 1'b0;
        head_q <= head_q + SQ_AW'(1);
      end
      for (int p = 0; p < 2; p++) begin
        if (enq_i[p]) begin
          automatic logic [SQ_AW-1:0] slot = tail_q + SQ_AW'(p == 1 && enq_i[0]);
          automatic row_pair_t rows = rows_of(enq_addr_i[p][ROW_IDX_W+5:1], enq_count_i[p]);
          entry_q[slot].valid     <= 1'b1;
          entry_q[slot].rows      <= rows;
          entry_q[slot].even_pend <= rows.even;
          entry_q[slot].odd_pend  <= rows.odd;
          entry_q[slot].data      <= enq_row[p];
          entry_q[slot].check     <= enq_check[p];
        end
      end
      tail_q  <= tail_q + push_num;
      count_q <= count_d;
    end
  end

  // overlap with the halves still to be written
  logic [1:0] load_head_overlap;
  logic dma_head_overlap;

  always_comb begin
    load_overlap_o = '0;
    load_head_overlap = '0;
    dma_overlap_o = 1'b0;
    dma_head_overlap = 1'b0;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      automatic row_pair_t pend = entry_q[i].rows;
      pend.even = entry_q[i].valid && entry_q[i].even_pend;
      pend.odd  = entry_q[i].valid && entry_q[i].odd_pend;
      for (int p = 0; p < 2; p++) begin
        if (load_probe_i[p] && rows_overlap(pend, load_rows_i[p])) begin
          load_overlap_o[p] = 1'b1;
          if (SQ_AW'(i) == head_q) load_head_overlap[p] = 1'b1;
        end
      end
      if (dma_probe_i && rows_overlap(pend, dma_rows_i)) begin
        dma_overlap_o = 1'b1;
        if (SQ_AW'(i) == head_q) dma_head_overlap = 1'b1;
      end
    end
  end

  // urgency, registered, with both outcomes of the pop formed ahead of it
  logic [SQ_AGE_W-1:0] age_kept;
  logic urgent_kept, urgent_popped;

  always_comb begin
    age_kept = '0;
    if (head.valid) begin
      age_kept = (age_q == SQ_AGE_W'(SQ_AGE_URGENT)) ? age_q : age_q + SQ_AGE_W'(1);
    end
  end

  assign urgent_kept = (count_push == (SQ_AW + 1)'(SQ_DEPTH)) ||
                       (age_kept == SQ_AGE_W'(SQ_AGE_URGENT)) || |load_head_overlap ||
                       dma_head_overlap;
  assign urgent_popped = count_push == (SQ_AW + 1)'(SQ_DEPTH + 1);
  assign age_d = pop ? '0 : age_kept;
  assign urgent_d = pop ? urgent_popped : urgent_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q    <= '0;
      urgent_q <= 1'b0;
    end else begin
      age_q    <= age_d;
      urgent_q <= urgent_d;
    end
  end

  assign urgent_o = urgent_q;
  assign count_o  = count_q;
  assign empty_o  = (count_q == '0);

  `SMG_ASSERT(NoOverflow_A, count_q + (SQ_AW + 1)'(push_num) <= (SQ_AW + 1)'(SQ_DEPTH))
  `SMG_ASSERT(CountBound_A, count_q <= (SQ_AW + 1)'(SQ_DEPTH))
  `SMG_ASSERT(HeadValid_A, (count_q != '0) == head.valid)
  `SMG_ASSERT(HeadPending_A, head.valid |-> head.even_pend || head.odd_pend)
  `SMG_ASSERT(GrantOnlyRequested_A, (gnt_i & ~req_o.hb) == '0)
`ifndef SYNTHESIS
  logic [SQ_DEPTH-1:0] valid_vec;
  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) valid_vec[i] = entry_q[i].valid;
  end
`endif
  `SMG_ASSERT(ValidCount_A, $countones(valid_vec) == int'(count_q))
  for (genvar w = 0; w < ROW_WORDS; w++) begin : g_check_word
    `SMG_ASSERT(DrainCheckBits_A,
                head.valid && (head.rows.even_mask[w] || head.rows.odd_mask[w]) |->
                    head.check[w] == ecc_encode(
                    head.data[w*XLEN+:XLEN]
                ))
  end
  `SMG_ASSERT(UrgentAge_A, age_q <= SQ_AGE_W'(SQ_AGE_URGENT))

endmodule
