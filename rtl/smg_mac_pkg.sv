package smg_mac_pkg;

  import smg_pkg::*;

  localparam int unsigned FP_LANES = 4;
  localparam int unsigned MUL_NUM = 8;
  localparam int unsigned MUL_IN_W = 17;
  localparam int unsigned MUL_OUT_W = 2 * MUL_IN_W;

  // FMA sum field, product at bits 49:2
  localparam int unsigned FP_MANT_W = 24;
  localparam int unsigned FP_PROD_W = 2 * FP_MANT_W;
  localparam int unsigned FMA_W = 76;
  localparam int unsigned FMA_LZC_W = 7;
  localparam int unsigned FP_EXP_W = 11;

  localparam word_t FP_ONE = 32'h3F80_0000;
  localparam word_t FP_MAX_FINITE = 32'h7F7F_FFFF;
  localparam word_t FP_INF = 32'h7F80_0000;
  localparam word_t INT_MAX = 32'h7FFF_FFFF;
  localparam word_t INT_MIN = 32'h8000_0000;

  typedef enum logic [2:0] {
    FK_ARITH = 3'd0,
    FK_F2I   = 3'd1,
    FK_I2F   = 3'd2,
    FK_MIN   = 3'd3,
    FK_MAX   = 3'd4,
    FK_CMP   = 3'd5,
    FK_ABS   = 3'd6,
    FK_NEG   = 3'd7
  } fp_kind_e;

  typedef struct packed {
    fp_kind_e kind;
    logic     add_op;    // multiplier 1.0, addend from b
    logic     mul_op;    // no addend
    logic     bcast;     // multiplier from b[0]
    logic     neg_prod;
    logic     neg_add;
    logic     fixed;     // Q31 scaling of FTOQ and QTOF
    fp_rm_e   rm;
  } fp_ctl_t;

  typedef enum logic [1:0] {
    ACC_SET = 2'd0,
    ACC_ADD = 2'd1,
    ACC_SUB = 2'd2
  } acc_mode_e;

  typedef enum logic [1:0] {
    PM_SS = 2'd0,
    PM_UU = 2'd1,
    PM_Q  = 2'd2
  } prod_mode_e;

  typedef enum logic [1:0] {
    BS_LANE = 2'd0,
    BS_LOW  = 2'd1,
    BS_HIGH = 2'd2
  } bsel_e;

  typedef enum logic [2:0] {
    EX_RND   = 3'd0,
    EX_TRUNC = 3'd1,
    EX_SAT32 = 3'd2,
    EX_LOW   = 3'd3,
    EX_HIGH  = 3'd4
  } ext_e;

  typedef struct packed {
    logic       cplx;
    logic       conj;
    prod_mode_e pmode;
    bsel_e      bsel;
    acc_mode_e  amode;
    logic       accwr;
    ext_e       ext_kind;
  } imac_ctl_t;

  typedef struct packed {
    logic               fp;
    logic               fma;
    logic               imac;
    logic               ext;
    logic               rf_we;
    logic               flags_we;
    logic [ACC_NUM-1:0] acc_mask;
    fp_ctl_t            fpc;
    imac_ctl_t          imc;
  } mac_ctl_t;

  typedef struct packed {
    logic un;
    logic lt;
    logic eq;
  } fp_cmp_t;

endpackage
