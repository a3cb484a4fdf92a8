package smg_mem_pkg;

  import smg_pkg::*;

  localparam int unsigned ROW_WORDS = ROW_W / XLEN;
  localparam int unsigned ROW_BYTES = ROW_W / 8;
  localparam int unsigned BANK_AW = $clog2(BANKS);
  localparam int unsigned HB_AW = $clog2(HALF_BANKS);
  localparam int unsigned ROW_IDX_W = BANK_AW + HB_ROW_AW;
  localparam int unsigned SQ_AW = $clog2(SQ_DEPTH);
  localparam int unsigned DMA_WAIT_MAX = 3;
  localparam int unsigned SQ_AGE_URGENT = 8;
  localparam int unsigned SQ_AGE_W = 4;

  typedef logic [HB_ROW_AW-1:0] row_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;  // bank and row of one half
  typedef logic [HB_AW-1:0] hb_idx_t;  // bank and half
  typedef logic [ROW_WORDS-1:0] wmask_t;
  typedef logic [ROW_BYTES-1:0] bmask_t;
  typedef logic [ROW_W-1:0] row_data_t;
  typedef logic [HALF_BANKS-1:0] hb_vec_t;

  // one port's access as decoded in E1; the fault and watchpoint fields are filled in E2
  typedef struct packed {
    logic              valid;
    logic              store;
    logic              dab;
    logic              load;     // aligned data-memory load, which asks for its rows
    logic              dmem;
    logic              ext;
    grp_size_e         n;
    route_e            route;
    cb_idx_t           reg_idx;
    word_t             addr;
    fault_t            fault;
    logic [WP_NUM-1:0] wp_halt;
  } mem_acc_t;

  // rows an access of up to eight words touches, one per half
  typedef struct packed {
    logic     even;
    logic     odd;
    row_idx_t even_idx;
    row_idx_t odd_idx;
    wmask_t   even_mask;
    wmask_t   odd_mask;
  } row_pair_t;

  // core port read request, one or two half-banks
  typedef struct packed {
    hb_vec_t hb;
    row_t    even_row;
    row_t    odd_row;
  } port_req_t;

  // store-queue drain request
  typedef struct packed {
    hb_vec_t   hb;
    row_t      even_row;
    row_t      odd_row;
    wmask_t    even_mask;
    wmask_t    odd_mask;
    row_data_t data;
  } sq_req_t;

  typedef struct packed {
    logic      valid;
    row_pair_t rows;
    logic      even_pend;
    logic      odd_pend;
    row_data_t data;       // rotated to row word positions
  } sq_entry_t;

  // DMA beat into data memory
  typedef struct packed {
    logic      valid;
    logic      write;
    hb_idx_t   hb;
    row_t      row;
    bmask_t    strb;
    row_data_t data;
  } dma_req_t;

  typedef struct packed {
    logic      valid;
    row_data_t data;
  } dma_rsp_t;

  // half-bank requesters, in the order of the grant vector
  typedef enum logic [1:0] {
    REQ_PORT0 = 2'd0,
    REQ_PORT1 = 2'd1,
    REQ_SQ    = 2'd2,
    REQ_DMA   = 2'd3
  } requester_e;

  localparam int unsigned REQUESTERS = 4;

  // a write grant seen by the alignment buffers
  typedef struct packed {
    logic valid;
    row_t row;
  } hb_write_t;

  // rows touched by an access at addr of count words, or count words plus
  // one halfword when the start is odd
  function automatic row_pair_t rows_of(logic [ROW_IDX_W+5:1] addr, logic [3:0] count);
    row_pair_t rp;
    logic [15:0] span;
    logic [4:0] words;
    words = {1'b0, count} + {4'd0, addr[1]};
    span = 16'((17'(1) << words) - 17'(1)) << addr[4:2];
    rp.odd_idx = addr[17:6];
    rp.even_idx = addr[17:6] + row_idx_t'(addr[5]);
    rp.even_mask = addr[5] ? span[15:8] : span[7:0];
    rp.odd_mask = addr[5] ? span[7:0] : span[15:8];
    rp.even = |rp.even_mask;
    rp.odd = |rp.odd_mask;
    return rp;
  endfunction

  function automatic logic rows_overlap(row_pair_t a, row_pair_t b);
    return (a.even && b.even && a.even_idx == b.even_idx && |(a.even_mask & b.even_mask)) ||
           (a.odd && b.odd && a.odd_idx == b.odd_idx && |(a.odd_mask & b.odd_mask));
  endfunction

  // only the bank bits of the row index matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hb_idx_t hb_of(row_idx_t idx, logic odd);
    return {idx[ROW_IDX_W-1-:BANK_AW], odd};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // word k of the access sits at row position (k + start) mod 8
  function automatic row_data_t rotate_to_row(vec_t data, logic [2:0] start);
    row_data_t rot;
    for (int j = 0; j < ROW_WORDS; j++) begin
      rot[j*XLEN+:XLEN] = data[3'(j)-start];
    end
    return rot;
  endfunction

  // bytes from a halfword offset h, across the first row into the second
  function automatic vec_t align_rows(row_data_t first, row_data_t second, logic [3:0] h);
    logic [15:0][15:0] first_h, second_h, merged;
    logic [15:0][15:0] result;
    first_h  = first;
    second_h = second;
    for (int j = 0; j < 16; j++) begin
      merged[j] = (4'(j) >= h) ? first_h[j] : second_h[j];
    end
    for (int k = 0; k < 16; k++) begin
      result[k] = merged[4'(k)+h];
    end
    return result;
  endfunction

  function automatic bmask_t words_to_bytes(wmask_t words);
    bmask_t bytes;
    for (int w = 0; w < ROW_WORDS; w++) bytes[w*4+:4] = {4{words[w]}};
    return bytes;
  endfunction

endpackage
