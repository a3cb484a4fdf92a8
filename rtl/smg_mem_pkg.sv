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

  // error correction, Hsiao (39,32)
  localparam int unsigned ECC_W = 7;
  localparam int unsigned CHK_ROW_W = 64;  // one check macro row, the top 8 bits unused

  typedef logic [ECC_W-1:0] ecc_t;
  typedef logic [ROW_WORDS-1:0][ECC_W-1:0] row_chk_t;

  // column of data bit i of the parity-check matrix, entry 31 first
  localparam logic [XLEN-1:0][ECC_W-1:0] ECC_COL = {
    7'h70,
    7'h68,
    7'h64,
    7'h62,
    7'h54,
    7'h52,
    7'h51,
    7'h4C,
    7'h4A,
    7'h49,
    7'h46,
    7'h45,
    7'h43,
    7'h38,
    7'h34,
    7'h32,
    7'h31,
    7'h2C,
    7'h2A,
    7'h29,
    7'h25,
    7'h23,
    7'h1C,
    7'h1A,
    7'h19,
    7'h16,
    7'h15,
    7'h13,
    7'h0E,
    7'h0D,
    7'h0B,
    7'h07
  };

  typedef struct packed {
    word_t data;   // corrected
    ecc_t  check;  // corrected
    ecc_t  syn;
    logic  ce;
    logic  ue;
  } ecc_dec_t;

  // ECCCTL as the memory sees it
  typedef struct packed {
    logic       en;
    logic       scrub;
    logic [4:0] ilog;   // INTERVAL is 2 ** ilog, 4 to 16
  } ecc_ctrl_t;

  // what one access found: the lowest bad word, a UE word ahead of a CE word
  typedef struct packed {
    logic        ce;
    logic        ue;
    logic [15:0] waddr;  // word offset in the data memory
    ecc_t        syn;
  } ecc_evt_t;

  // sources of error reports, in the order of their rank for ECCADDR
  typedef enum logic [2:0] {
    ECC_SRC_PORT0  = 3'd0,
    ECC_SRC_PORT1  = 3'd1,
    ECC_SRC_DEBUG  = 3'd2,
    ECC_SRC_DMA    = 3'd3,
    ECC_SRC_PATROL = 3'd4
  } ecc_src_e;

  localparam int unsigned ECC_SRCS = 5;

  // a row for the repair slot
  typedef struct packed {
    logic    valid;
    hb_idx_t hb;
    row_t    row;
  } ecc_rep_t;

  function automatic ecc_t ecc_encode(word_t data);
    ecc_t check;
    for (int r = 0; r < ECC_W; r++) begin
      check[r] = 1'b0;
      for (int i = 0; i < XLEN; i++) check[r] ^= data[i] & ECC_COL[i][r];
    end
    return check;
  endfunction

  // With en clear the stored bits pass unchanged and nothing is reported.
  function automatic ecc_dec_t ecc_decode(word_t data, ecc_t check, logic en);
    ecc_dec_t dec;
    word_t data_hit;
    ecc_t check_hit;
    dec.syn = ecc_encode(data) ^ check;
    for (int i = 0; i < XLEN; i++) data_hit[i] = en && (dec.syn == ECC_COL[i]);
    for (int j = 0; j < ECC_W; j++) check_hit[j] = en && (dec.syn == ecc_t'(1 << j));
    dec.data  = data ^ data_hit;
    dec.check = check ^ check_hit;
    dec.ce    = |{data_hit, check_hit};
    dec.ue    = en && (dec.syn != '0) && !dec.ce;
    return dec;
  endfunction

  function automatic row_chk_t ecc_encode_row(row_data_t data);
    row_chk_t check;
    for (int w = 0; w < ROW_WORDS; w++) check[w] = ecc_encode(data[w*XLEN+:XLEN]);
    return check;
  endfunction

  // one port's access as decoded in E1; the fault and watchpoint fields are filled in E2
  typedef struct packed {
    logic              valid;
    logic              store;
    logic              dab;
    logic              load;     // aligned data-memory load, which asks for its rows
    logic              dmem;
    logic              ext;
    logic              cached;   // external below the device range, with the cache on
    grp_size_e         n;
    route_e            route;
    cb_idx_t           reg_idx;
    word_t             addr;
    fault_t            fault;
    logic [WP_NUM-1:0] wp_halt;
  } mem_acc_t;

  // data cache: one line a RAM row, two ways
  localparam int unsigned DC_LINE_W = 5;

  // what a lookup of the data cache found
  typedef struct packed {
    logic hit;
    logic way;
    logic stale;  // a fill of its set came after it
  } dc_look_t;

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
    row_chk_t  check;
  } sq_req_t;

  typedef struct packed {
    logic      valid;
    row_pair_t rows;
    logic      even_pend;
    logic      odd_pend;
    row_data_t data;       // rotated to row word positions
    row_chk_t  check;
  } sq_entry_t;

  // DMA beat into data memory
  typedef struct packed {
    logic      valid;
    logic      write;
    hb_idx_t   hb;
    row_t      row;
    bmask_t    strb;
    row_data_t data;
    row_chk_t  check;  // of the whole words; a partial word is encoded when it is merged
  } dma_req_t;

  typedef struct packed {
    logic      valid;
    logic      err;    // a word of the beat is uncorrectable
    row_data_t data;
  } dma_rsp_t;

  // half-bank requesters, in the order of the grant vector
  typedef enum logic [2:0] {
    REQ_PORT0 = 3'd0,
    REQ_PORT1 = 3'd1,
    REQ_SQ    = 3'd2,
    REQ_DMA   = 3'd3,
    REQ_SCRUB = 3'd4,
    REQ_SWEEP = 3'd5
  } requester_e;

  localparam int unsigned REQUESTERS = 6;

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
