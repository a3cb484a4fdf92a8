package smg_fetch_pkg;

  import smg_pkg::*;

  // fetch blocks and the alignment buffer
  localparam int unsigned BLK_WORDS = FETCH_W / XLEN;
  localparam int unsigned BLK_W = XLEN - 4;
  localparam int unsigned AB_DEPTH = 4;
  localparam int unsigned AB_PTR_W = $clog2(AB_DEPTH);
  localparam int unsigned AB_CNT_W = $clog2(AB_DEPTH + 1);

  // branch target buffer
  localparam int unsigned BTB_SETS = 64;
  localparam int unsigned BTB_WAYS = 4;
  localparam int unsigned BTB_IDX_W = $clog2(BTB_SETS);
  localparam int unsigned BTB_TAG_W = BLK_W - BTB_IDX_W;

  // return stack
  localparam int unsigned RAS_DEPTH = 8;
  localparam int unsigned RAS_PTR_W = $clog2(RAS_DEPTH);

  // a register count predicts this many passes until E1 knows better
  localparam word_t LOOP_COUNT_MANY = '1;

  localparam logic [2:0] NO_OFFSET = 3'd4;

  typedef logic [BLK_W-1:0] blk_addr_t;
  typedef logic [XLEN-3:0] waddr_t;
  typedef logic [1:0] word_off_t;
  typedef logic [1:0][XLEN-1:0] loop_count_t;

  // one fetch block as it enters the alignment buffer
  typedef struct packed {
    blk_addr_t                      blk;
    word_off_t                      first;
    word_off_t                      last;
    logic [BLK_WORDS-1:0][XLEN-1:0] words;
    logic                           err;
    logic                           redir;
    word_t                          target;
    logic                           taken;
    logic [1:0]                     loop;
    logic                           early;
    btb_look_t [BLK_WORDS-1:0]      look;
  } fblock_t;

  // zero-overhead loop prediction for one fetch block
  typedef struct packed {
    logic            redir;
    logic [1:0]      loop;
    word_t           target;
    word_off_t       off;
    logic [1:0]      changed;
    logic [1:0][1:0] change_off;
  } loop_pred_t;

  // loop setup predecoded from a LOOP line, in F2 or in the alignment buffer
  typedef struct packed {
    logic  valid;
    logic  idx;
    word_t lc;
    word_t ls;
    word_t le;
  } loop_setup_t;

  // one word of a BTB way, the valid bits are kept apart in flip-flops
  typedef struct packed {
    logic [BTB_TAG_W-1:0] tag;
    word_off_t            off;
    logic [XLEN-3:0]      target;
    logic                 call;
    logic                 ret;
    logic [1:0]           ctr;
  } btb_entry_t;

  // btb answer for the block in F2
  typedef struct packed {
    logic      hit;
    word_off_t off;
    word_t     target;
    logic      call;
    logic      ret;
  } btb_pred_t;

endpackage
