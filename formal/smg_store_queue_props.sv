`include "smg_formal.svh"

module smg_store_queue_props
  import smg_pkg::*;
  import smg_mem_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic      [         1:0]      enq_i,
    input word_t     [         1:0]      enq_addr_i,
    input logic      [         1:0][3:0] enq_count_i,
    input vec_t      [         1:0]      enq_data_i,
    input logic      [     SQ_AW:0]      count_o,
    input logic                          empty_o,
    input sq_req_t                       req_o,
    input hb_vec_t                       gnt_i,
    input logic                          urgent_o,
    input logic      [         1:0]      load_probe_i,
    input row_pair_t [         1:0]      load_rows_i,
    input logic      [         1:0]      load_overlap_o,
    input logic                          dma_probe_i,
    input row_pair_t                     dma_rows_i,
    input logic                          dma_overlap_o,
    // state read for the inductive step
    input sq_entry_t [SQ_DEPTH-1:0]      entry_q,
    input logic      [   SQ_AW-1:0]      head_q,
    input logic      [   SQ_AW-1:0]      tail_q,
    input logic      [SQ_AGE_W-1:0]      age_q
);

  localparam int unsigned URGENT_WAIT = 8;

  typedef logic [15:0] word_addr_t;
  typedef logic [12:0] row_num_t;

  // rows and word masks of one store, rows numbered by address bits 17:5
  typedef struct packed {
    row_num_t even_row;
    row_num_t odd_row;
    wmask_t   even_mask;
    wmask_t   odd_mask;
  } place_t;

  typedef struct packed {
    word_addr_t addr;
    logic [3:0] count;
    place_t     place;
    row_data_t  data;       // word k of the store at row position (k + start) mod 8
    logic       even_pend;
    logic       odd_pend;
  } store_t;

  function automatic row_data_t row_words(vec_t data, logic [2:0] start);
    row_data_t words;
    for (int j = 0; j < 8; j++) words[j*XLEN+:XLEN] = data[3'(j)-start];
    return words;
  endfunction

  function automatic place_t place_of(word_addr_t addr, logic [3:0] count);
    place_t   place;
    row_num_t first;
    wmask_t first_mask, second_mask;
    int unsigned start, stop;
    first = addr[15:3];
    start = int'(addr[2:0]);
    stop  = start + int'(count);
    for (int j = 0; j < 8; j++) begin
      first_mask[j]  = j >= start && j < stop;
      second_mask[j] = j + 8 < stop;
    end
    if (!first[0]) begin
      place.even_row  = first;
      place.even_mask = first_mask;
      place.odd_row   = first + row_num_t'(1);
      place.odd_mask  = second_mask;
    end else begin
      place.odd_row   = first;
      place.odd_mask  = first_mask;
      place.even_row  = first + row_num_t'(1);
      place.even_mask = second_mask;
    end
    return place;
  endfunction

  function automatic hb_idx_t half_bank(row_num_t row);
    return {row[12:11], row[0]};
  endfunction

  function automatic logic data_matches(row_data_t seen, store_t store, wmask_t mask);
    logic same;
    same = 1'b1;
    for (int j = 0; j < 8; j++) begin
      if (mask[j] && seen[j*XLEN+:XLEN] != store.data[j*XLEN+:XLEN]) same = 1'b0;
    end
    return same;
  endfunction

  // every word under mask carries the code of its data
  function automatic logic words_coded(row_data_t data, row_chk_t check, wmask_t mask);
    logic same;
    same = 1'b1;
    for (int j = 0; j < 8; j++) begin
      if (mask[j] && check[j] != ecc_encode(data[j*XLEN+:XLEN])) same = 1'b0;
    end
    return same;
  endfunction

  // pending halves of the model's entries against a probe
  function automatic logic overlaps(store_t [SQ_DEPTH-1:0] stores, logic [SQ_AW:0] used,
                                    row_pair_t probe);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      place_t place;
      place = stores[i].place;
      if (i < int'(used)) begin
        if (stores[i].even_pend && probe.even && probe.even_idx == place.even_row[12:1] &&
            |(probe.even_mask & place.even_mask))
          hit = 1'b1;
        if (stores[i].odd_pend && probe.odd && probe.odd_idx == place.odd_row[12:1] &&
            |(probe.odd_mask & place.odd_mask))
          hit = 1'b1;
      end
    end
    return hit;
  endfunction

  `FV_RESET_START()

  // reference queue, oldest at index 0
  store_t [SQ_DEPTH-1:0] model_q, model_d;
  logic [SQ_AW:0] used_q, used_d;
  logic [3:0] wait_q;
  logic head_overlap_q;

  store_t head;
  place_t head_place;
  logic head_valid, even_done, odd_done, model_pop, head_overlap;
  hb_idx_t even_hb, odd_hb;
  hb_vec_t expected_hb;

  assign head = model_q[0];
  assign head_place = head.place;
  assign head_valid = used_q != '0;
  assign even_hb = half_bank(head_place.even_row);
  assign odd_hb = half_bank(head_place.odd_row);
  assign even_done = head_valid && head.even_pend && gnt_i[even_hb];
  assign odd_done = head_valid && head.odd_pend && gnt_i[odd_hb];
  assign model_pop = head_valid && (!head.even_pend || even_done) && (!head.odd_pend || odd_done);

  always_comb begin
    expected_hb = '0;
    if (head_valid && head.even_pend) expected_hb[even_hb] = 1'b1;
    if (head_valid && head.odd_pend) expected_hb[odd_hb] = 1'b1;
  end

  always_comb begin
    model_d = model_q;
    used_d  = used_q;
    if (even_done) model_d[0].even_pend = 1'b0;
    if (odd_done) model_d[0].odd_pend = 1'b0;
    if (model_pop) begin
      for (int i = 0; i < SQ_DEPTH - 1; i++) model_d[i] = model_d[i+1];
      model_d[SQ_DEPTH-1] = '0;
      used_d = used_d - 1'b1;
    end
    for (int p = 0; p < 2; p++) begin
      if (enq_i[p] && used_d < (SQ_AW + 1)'(SQ_DEPTH)) begin
        place_t place;
        place = place_of(enq_addr_i[p][17:2], enq_count_i[p]);
        model_d[used_d[SQ_AW-1:0]] = '{
            addr: enq_addr_i[p][17:2],
            count: enq_count_i[p],
            place: place,
            data: row_words(enq_data_i[p], enq_addr_i[p][4:2]),
            even_pend: |place.even_mask,
            odd_pend: |place.odd_mask
        };
        used_d = used_d + 1'b1;
      end
    end
  end

  assign head_overlap = (load_probe_i[0] && overlaps(
      model_q, (SQ_AW + 1)'(head_valid), load_rows_i[0]
  )) || (load_probe_i[1] && overlaps(
      model_q, (SQ_AW + 1)'(head_valid), load_rows_i[1]
  )) || (dma_probe_i && overlaps(
      model_q, (SQ_AW + 1)'(head_valid), dma_rows_i
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q        <= '0;
      used_q         <= '0;
      wait_q         <= '0;
      head_overlap_q <= 1'b0;
    end else begin
      model_q        <= model_d;
      used_q         <= used_d;
      head_overlap_q <= head_overlap && !model_pop;
      if (head_valid && !model_pop)
        wait_q <= (wait_q >= 4'(URGENT_WAIT)) ? 4'(URGENT_WAIT) : wait_q + 4'd1;
      else wait_q <= '0;
    end
  end

  // environment: commit enqueues only with room, the arbiters grant only what is asked
  logic [2:0] push_num;
  assign push_num = 3'(enq_i[0]) + 3'(enq_i[1]);

  `FV_ASSUME_NOW(EnqRoom_M, 32'(push_num) + 32'(count_o) <= SQ_DEPTH)
  `FV_ASSUME_NOW(GrantAsked_M, (gnt_i & ~req_o.hb) == '0)
  for (genvar p = 0; p < 2; p++) begin : g_enq_rule
    `FV_ASSUME_NOW(EnqShape_M,
                   !enq_i[p] || (enq_count_i[p] inside {4'd1, 4'd2, 4'd4, 4'd8} &&
                    enq_addr_i[p][1:0] == 2'b00 && enq_addr_i[p][31:18] == '0 &&
                    17'(enq_addr_i[p][17:2]) + 17'(enq_count_i[p]) <= 17'h1_0000))
  end

  // queue state against the model, which makes the proof inductive
  function automatic logic entry_matches(sq_entry_t entry, store_t store);
    place_t place;
    logic   same;
    place = store.place;
    same = entry.valid && entry.even_pend == store.even_pend && entry.odd_pend == store.odd_pend &&
           entry.rows.even == |place.even_mask && entry.rows.odd == |place.odd_mask &&
           entry.rows.even_idx == place.even_row[12:1] && entry.rows.odd_idx == place.odd_row[12:1] &&
           entry.rows.even_mask == place.even_mask && entry.rows.odd_mask == place.odd_mask &&
           (store.even_pend || store.odd_pend) && entry.data == store.data &&
           store.place == place_of(store.addr, store.count) && store.count
        inside {4'd1, 4'd2, 4'd4, 4'd8} && 17'(store.addr) + 17'(store.count) <= 17'h1_0000;
    return same;
  endfunction

  logic state_matches;
  always_comb begin
    state_matches = tail_q == head_q + used_q[SQ_AW-1:0] && wait_q <= 4'(URGENT_WAIT) &&
                    age_q == ((wait_q > 4'(URGENT_WAIT)) ? SQ_AGE_W'(URGENT_WAIT) : SQ_AGE_W'(wait_q));
    for (int i = 0; i < SQ_DEPTH; i++) begin
      automatic logic [SQ_AW-1:0] slot = head_q + SQ_AW'(i);
      if (i < int'(used_q)) begin
        if (!entry_matches(entry_q[slot], model_q[i])) state_matches = 1'b0;
      end else if (entry_q[slot].valid) begin
        state_matches = 1'b0;
      end
    end
  end

  `FV_ASSERT(StateMatches_P, state_matches)

  // Each entry's check bits are compared with the code of its own data, not the model's. With
  // the model's data the induction step did not finish within several minutes.
  logic entries_coded;
  always_comb begin
    entries_coded = 1'b1;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (entry_q[i].valid && !words_coded(
              entry_q[i].data,
              entry_q[i].check,
              entry_q[i].rows.even_mask | entry_q[i].rows.odd_mask
          ))
        entries_coded = 1'b0;
    end
  end

  `FV_ASSERT(EntriesCoded_P, entries_coded)

  // count and bounds
  `FV_ASSERT(CountMatches_P, count_o == used_q)
  `FV_ASSERT(EmptyMatches_P, empty_o == (used_q == '0))
  `FV_ASSERT(NoOverflow_P, count_o <= (SQ_AW + 1)'(SQ_DEPTH))

  // the oldest store drains first, each half once, with its own rows, masks and data
  `FV_ASSERT(DrainRequest_P, req_o.hb == expected_hb)
  `FV_ASSERT(
      EvenHalf_P,
      !(head_valid && head.even_pend) || (req_o.even_row == head_place.even_row[10:1] && req_o.even_mask == head_place.even_mask && data_matches(
      req_o.data, head, head_place.even_mask)))
  `FV_ASSERT(
      OddHalf_P,
      !(head_valid && head.odd_pend) || (req_o.odd_row == head_place.odd_row[10:1] && req_o.odd_mask == head_place.odd_mask && data_matches(
      req_o.data, head, head_place.odd_mask)))

  // check bits of every drained word, the code of its data
  `FV_ASSERT(EvenCheck_P, !(head_valid && head.even_pend) || words_coded(req_o.data, req_o.check,
                                                                         head_place.even_mask))
  `FV_ASSERT(OddCheck_P, !(head_valid && head.odd_pend) || words_coded(req_o.data, req_o.check,
                                                                       head_place.odd_mask))

  // overlap with stores not yet in memory
  for (genvar p = 0; p < 2; p++) begin : g_load_overlap
    `FV_ASSERT(LoadOverlap_P, load_overlap_o[p] == (load_probe_i[p] && overlaps(
               model_q, used_q, load_rows_i[p])))
  end
  `FV_ASSERT(DmaOverlap_P, dma_overlap_o == (dma_probe_i && overlaps(model_q, used_q, dma_rows_i)))

  // urgency
  `FV_ASSERT(
      UrgentCause_P,
      !urgent_o || count_o == (SQ_AW + 1)'(SQ_DEPTH) || wait_q >= 4'(URGENT_WAIT) || head_overlap_q)
`ifdef FORMAL
  `FV_ASSERT(UrgentWhenFull_P, count_o != (SQ_AW + 1)'(SQ_DEPTH) || urgent_o)
  `FV_ASSERT(UrgentAfterWait_P, wait_q < 4'(URGENT_WAIT) || urgent_o)
  `FV_ASSERT(UrgentOnOverlap_P, !head_overlap_q || urgent_o)
`else
  UrgentWhenFull_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_o == (SQ_AW + 1)'(SQ_DEPTH) |-> urgent_o)
  else $error("property %m failed");
  UrgentAfterWait_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_valid && !model_pop) [* URGENT_WAIT] |=> urgent_o)
  else $error("property %m failed");
  UrgentOnOverlap_P :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_overlap && !model_pop |=> urgent_o)
  else $error("property %m failed");
`endif

endmodule
