package smg_pkg;

  // widths and sizes
  localparam int unsigned XLEN = 32;
  localparam int unsigned CB_REGS = 64;
  localparam int unsigned AG_REGS = 32;
  localparam int unsigned CIRC_REGS = 8;
  localparam int unsigned ACC_NUM = 8;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned LINE_MAX = 4;
  localparam int unsigned VEC_WORDS = 8;
  localparam int unsigned ROW_W = 256;
  localparam int unsigned FETCH_W = 128;
  localparam int unsigned IRQ_NUM = 64;
  localparam int unsigned IRQ_LEVELS = 8;
  localparam int unsigned BP_NUM = 4;
  localparam int unsigned WP_NUM = 2;
  localparam int unsigned SQ_DEPTH = 4;
  localparam int unsigned DMA_OUTSTANDING = 8;
  localparam int unsigned COMMIT_WR_SLOTS = 24;
  localparam int unsigned BLOCKS_MAX = 4;

  typedef logic [XLEN-1:0] word_t;
  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [3:0][XLEN-1:0] quad_t;
  typedef logic [VEC_WORDS-1:0][XLEN-1:0] vec_t;
  typedef logic [5:0] cb_idx_t;
  typedef logic [4:0] ag_idx_t;

  // default address map
  localparam logic [31:0] DMEM_BASE = 32'h0000_0000;
  localparam logic [31:0] DMEM_SIZE = 32'h0004_0000;
  localparam logic [31:0] PTCM_BASE = 32'h0008_0000;
  localparam logic [31:0] PTCM_SIZE = 32'h0001_0000;
  localparam logic [31:0] RESET_PC = PTCM_BASE;
  // external data below this address may be cached, at or above it is a device
  localparam logic [31:0] DEVICE_BASE = 32'h8000_0000;

  // data memory geometry
  localparam int unsigned BANKS = 4;
  localparam int unsigned HALF_BANKS = 2 * BANKS;
  localparam int unsigned HB_ROWS = 1024;
  localparam int unsigned HB_ROW_AW = 10;
  localparam int unsigned PTCM_ROWS = 2048;
  localparam int unsigned PTCM_ROW_AW = 11;
  localparam int unsigned ICACHE_SETS = 128;

  // data cache geometry: two ways of 32-byte lines, one line per RAM row
  localparam int unsigned DCACHE_SETS = 256;
  localparam int unsigned DCACHE_WAYS = 2;

  // A build at reduced depth keeps the address map. Rows at or above the depth are holes that
  // every requester refuses, because the RAMs would otherwise alias them onto the rows below.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic dmem_row_present(word_t addr, int unsigned rows);
    return 32'(addr[6+:HB_ROW_AW]) < rows;
  endfunction

  function automatic logic ptcm_row_present(word_t addr, int unsigned rows);
    return 32'(addr[5+:PTCM_ROW_AW]) < rows;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // instruction encoding
  // ---------------------------------------------------------------------------

  localparam int unsigned INSTR_LAST_BIT = 31;

  typedef enum logic [2:0] {
    CLS_SEQ  = 3'd0,
    CLS_ALU  = 3'd1,
    CLS_SHF  = 3'd2,
    CLS_MAC  = 3'd3,
    CLS_AGU  = 3'd4,
    CLS_MEM  = 3'd5,
    CLS_HFP  = 3'd6,
    CLS_IMMX = 3'd7
  } instr_cls_e;

  typedef enum logic [1:0] {
    BLK_NONE = 2'b00,
    BLK_X    = 2'b01,
    BLK_Y    = 2'b10,
    BLK_XY   = 2'b11
  } blk_e;

  typedef enum logic [1:0] {
    SZ_SINGLE = 2'd0,
    SZ_PAIR   = 2'd1,
    SZ_QUAD   = 2'd2,
    SZ_OCTET  = 2'd3
  } grp_size_e;

  // compute format: last cls blk op rd rs1 rs2 sz
  typedef struct packed {
    logic       last;
    instr_cls_e cls;
    blk_e       blk;
    logic [5:0] op;
    cb_idx_t    rd;
    cb_idx_t    rs1;
    cb_idx_t    rs2;
    grp_size_e  sz;
  } cmp_fmt_t;

  // address-unit format
  typedef struct packed {
    logic        last;
    instr_cls_e  cls;
    logic        unit;
    logic [4:0]  op;
    ag_idx_t     rd;
    ag_idx_t     rs1;
    logic        imm_sel;
    logic [10:0] rs2_imm;
  } agu_fmt_t;

  // memory format
  typedef struct packed {
    logic       last;
    instr_cls_e cls;
    logic       port;
    logic       store;
    grp_size_e  n;
    logic [2:0] route;
    logic       dab;
    cb_idx_t    reg_idx;
    ag_idx_t    ptr;
    logic [2:0] mode;
    logic [5:0] imm;
  } mem_fmt_t;

  // sequencer format
  typedef struct packed {
    logic        last;
    instr_cls_e  cls;
    logic [3:0]  sop;
    logic [23:0] payload;
  } seq_fmt_t;

  // immediate extension
  typedef struct packed {
    logic        last;
    instr_cls_e  cls;
    logic [27:0] hi;
  } immx_fmt_t;

  typedef enum logic [5:0] {
    ALU_ADD_W     = 6'h00,
    ALU_ADD_H     = 6'h01,
    ALU_ADD_B     = 6'h02,
    ALU_ADDS_W    = 6'h03,
    ALU_ADDS_H    = 6'h04,
    ALU_ADDS_B    = 6'h05,
    ALU_ADDU_W    = 6'h06,
    ALU_ADDU_H    = 6'h07,
    ALU_ADDU_B    = 6'h08,
    ALU_SUB_W     = 6'h09,
    ALU_SUB_H     = 6'h0A,
    ALU_SUB_B     = 6'h0B,
    ALU_SUBS_W    = 6'h0C,
    ALU_SUBS_H    = 6'h0D,
    ALU_SUBS_B    = 6'h0E,
    ALU_SUBU_W    = 6'h0F,
    ALU_SUBU_H    = 6'h10,
    ALU_SUBU_B    = 6'h11,
    ALU_ABS_W     = 6'h12,
    ALU_ABS_H     = 6'h13,
    ALU_ABS_B     = 6'h14,
    ALU_NEG_W     = 6'h15,
    ALU_NEG_H     = 6'h16,
    ALU_NEG_B     = 6'h17,
    ALU_MIN_W     = 6'h18,
    ALU_MIN_H     = 6'h19,
    ALU_MIN_B     = 6'h1A,
    ALU_MAX_W     = 6'h1B,
    ALU_MAX_H     = 6'h1C,
    ALU_MAX_B     = 6'h1D,
    ALU_MINU_W    = 6'h1E,
    ALU_MINU_H    = 6'h1F,
    ALU_MINU_B    = 6'h20,
    ALU_MAXU_W    = 6'h21,
    ALU_MAXU_H    = 6'h22,
    ALU_MAXU_B    = 6'h23,
    ALU_AVG_W     = 6'h24,
    ALU_AVG_H     = 6'h25,
    ALU_AVG_B     = 6'h26,
    ALU_CMP_W     = 6'h27,
    ALU_CMP_H     = 6'h28,
    ALU_CMP_B     = 6'h29,
    ALU_CMPU_W    = 6'h2A,
    ALU_CMPU_H    = 6'h2B,
    ALU_CMPU_B    = 6'h2C,
    ALU_ADDSUB_W  = 6'h2D,
    ALU_ADDSUBS_H = 6'h2E,
    ALU_AND       = 6'h2F,
    ALU_OR        = 6'h30,
    ALU_XOR       = 6'h31,
    ALU_ANDN      = 6'h32,
    ALU_NOT       = 6'h33,
    ALU_MOV       = 6'h34,
    ALU_MOVI      = 6'h35,
    ALU_MOVJ      = 6'h36,
    ALU_MOVK      = 6'h37,
    ALU_MOVXY     = 6'h38,
    ALU_MOVP      = 6'h39
  } alu_op_e;

  typedef enum logic [5:0] {
    SHF_SHLI_W  = 6'h00,
    SHF_SHLI_H  = 6'h01,
    SHF_SHLI_B  = 6'h02,
    SHF_SHRI_W  = 6'h03,
    SHF_SHRI_H  = 6'h04,
    SHF_SHRI_B  = 6'h05,
    SHF_SARI_W  = 6'h06,
    SHF_SARI_H  = 6'h07,
    SHF_SARI_B  = 6'h08,
    SHF_ROLI_W  = 6'h09,
    SHF_ROLI_H  = 6'h0A,
    SHF_ROLI_B  = 6'h0B,
    SHF_SHL_W   = 6'h0C,
    SHF_SHL_H   = 6'h0D,
    SHF_SHL_B   = 6'h0E,
    SHF_SHR_W   = 6'h0F,
    SHF_SHR_H   = 6'h10,
    SHF_SHR_B   = 6'h11,
    SHF_SAR_W   = 6'h12,
    SHF_SAR_H   = 6'h13,
    SHF_SAR_B   = 6'h14,
    SHF_ROL_W   = 6'h15,
    SHF_ROL_H   = 6'h16,
    SHF_ROL_B   = 6'h17,
    SHF_SHLSI_W = 6'h18,
    SHF_SHLSI_H = 6'h19,
    SHF_SHLS_W  = 6'h1A,
    SHF_SHLS_H  = 6'h1B,
    SHF_EXTU    = 6'h1C,
    SHF_EXTS    = 6'h1D,
    SHF_DEP     = 6'h1E,
    SHF_CLZ_W   = 6'h1F,
    SHF_CLZ_H   = 6'h20,
    SHF_CLS_W   = 6'h21,
    SHF_CLS_H   = 6'h22,
    SHF_PACKL   = 6'h23,
    SHF_PACKH   = 6'h24,
    SHF_PACKS   = 6'h25,
    SHF_UNPKS   = 6'h26,
    SHF_UNPKU   = 6'h27,
    SHF_BSEL    = 6'h28,
    SHF_PACKB   = 6'h29
  } shf_op_e;

  typedef enum logic [6:0] {
    MAC_FADD         = 7'h00,
    MAC_FSUB         = 7'h01,
    MAC_FMUL         = 7'h02,
    MAC_FMA          = 7'h03,
    MAC_FMS          = 7'h04,
    MAC_FNMA         = 7'h05,
    MAC_FNMS         = 7'h06,
    MAC_FMUL_B       = 7'h07,
    MAC_FMA_B        = 7'h08,
    MAC_FMS_B        = 7'h09,
    MAC_FNMA_B       = 7'h0A,
    MAC_FNMS_B       = 7'h0B,
    MAC_FMIN         = 7'h0C,
    MAC_FMAX         = 7'h0D,
    MAC_FABS         = 7'h0E,
    MAC_FNEG         = 7'h0F,
    MAC_FCMP         = 7'h10,
    MAC_FTOI         = 7'h11,
    MAC_ITOF         = 7'h12,
    MAC_FTOQ         = 7'h13,
    MAC_QTOF         = 7'h14,
    MAC_CMPY         = 7'h15,
    MAC_CMAC         = 7'h16,
    MAC_CMSU         = 7'h17,
    MAC_CMPYJ        = 7'h18,
    MAC_CMACJ        = 7'h19,
    MAC_CMSUJ        = 7'h1A,
    MAC_EXTR_H       = 7'h1B,
    MAC_EXTT_H       = 7'h1C,
    MAC_EXTS_W       = 7'h1D,
    MAC_ACCRD_H      = 7'h1E,
    MAC_ACCWR        = 7'h1F,
    MAC_MPY_SS       = 7'h20,
    MAC_MAC_SS       = 7'h21,
    MAC_MSU_SS       = 7'h22,
    MAC_MPY_UU       = 7'h23,
    MAC_MAC_UU       = 7'h24,
    MAC_MSU_UU       = 7'h25,
    MAC_MPY_Q        = 7'h26,
    MAC_MAC_Q        = 7'h27,
    MAC_MSU_Q        = 7'h28,
    MAC_MPYL_SS      = 7'h29,
    MAC_MACL_SS      = 7'h2A,
    MAC_MSUL_SS      = 7'h2B,
    MAC_MPYL_UU      = 7'h2C,
    MAC_MACL_UU      = 7'h2D,
    MAC_MSUL_UU      = 7'h2E,
    MAC_MPYL_Q       = 7'h2F,
    MAC_MACL_Q       = 7'h30,
    MAC_MSUL_Q       = 7'h31,
    MAC_MPYH_SS      = 7'h32,
    MAC_MACH_SS      = 7'h33,
    MAC_MSUH_SS      = 7'h34,
    MAC_MPYH_UU      = 7'h35,
    MAC_MACH_UU      = 7'h36,
    MAC_MSUH_UU      = 7'h37,
    MAC_MPYH_Q       = 7'h38,
    MAC_MACH_Q       = 7'h39,
    MAC_MSUH_Q       = 7'h3A,
    MAC_ACCRD_L      = 7'h3B,
    // class HFP, op + 0x40: packed FP16 (HF) and BF16 (BF), widening FMAs into binary32
    // (W, source half H0 or H1) and conversions
    MAC_FADD_HF      = 7'h40,
    MAC_FSUB_HF      = 7'h41,
    MAC_FMUL_HF      = 7'h42,
    MAC_FMA_HF       = 7'h43,
    MAC_FMS_HF       = 7'h44,
    MAC_FNMA_HF      = 7'h45,
    MAC_FNMS_HF      = 7'h46,
    MAC_FMUL_B_HF    = 7'h47,
    MAC_FMA_B_HF     = 7'h48,
    MAC_FMS_B_HF     = 7'h49,
    MAC_FNMA_B_HF    = 7'h4A,
    MAC_FNMS_B_HF    = 7'h4B,
    MAC_FMIN_HF      = 7'h4C,
    MAC_FMAX_HF      = 7'h4D,
    MAC_FABS_HF      = 7'h4E,
    MAC_FNEG_HF      = 7'h4F,
    MAC_FADD_BF      = 7'h50,
    MAC_FSUB_BF      = 7'h51,
    MAC_FMUL_BF      = 7'h52,
    MAC_FMA_BF       = 7'h53,
    MAC_FMS_BF       = 7'h54,
    MAC_FNMA_BF      = 7'h55,
    MAC_FNMS_BF      = 7'h56,
    MAC_FMUL_B_BF    = 7'h57,
    MAC_FMA_B_BF     = 7'h58,
    MAC_FMS_B_BF     = 7'h59,
    MAC_FNMA_B_BF    = 7'h5A,
    MAC_FNMS_B_BF    = 7'h5B,
    MAC_FMIN_BF      = 7'h5C,
    MAC_FMAX_BF      = 7'h5D,
    MAC_FABS_BF      = 7'h5E,
    MAC_FNEG_BF      = 7'h5F,
    MAC_FMAW_HF_H0   = 7'h60,
    MAC_FMSW_HF_H0   = 7'h61,
    MAC_FMAW_HF_H1   = 7'h62,
    MAC_FMSW_HF_H1   = 7'h63,
    MAC_FMAW_B_HF_H0 = 7'h64,
    MAC_FMSW_B_HF_H0 = 7'h65,
    MAC_FMAW_B_HF_H1 = 7'h66,
    MAC_FMSW_B_HF_H1 = 7'h67,
    MAC_FMAW_BF_H0   = 7'h68,
    MAC_FMSW_BF_H0   = 7'h69,
    MAC_FMAW_BF_H1   = 7'h6A,
    MAC_FMSW_BF_H1   = 7'h6B,
    MAC_FMAW_B_BF_H0 = 7'h6C,
    MAC_FMSW_B_BF_H0 = 7'h6D,
    MAC_FMAW_B_BF_H1 = 7'h6E,
    MAC_FMSW_B_BF_H1 = 7'h6F,
    MAC_FCMP_HF      = 7'h70,
    MAC_FCMP_BF      = 7'h71,
    MAC_FCVT_HF_S    = 7'h72,
    MAC_FCVT_BF_S    = 7'h73,
    MAC_FCVT_S_HF_H0 = 7'h74,
    MAC_FCVT_S_HF_H1 = 7'h75,
    MAC_FCVT_S_BF_H0 = 7'h76,
    MAC_FCVT_S_BF_H1 = 7'h77
  } mac_op_e;

  typedef enum logic [4:0] {
    AGU_ADD  = 5'd0,
    AGU_SUB  = 5'd1,
    AGU_AND  = 5'd2,
    AGU_OR   = 5'd3,
    AGU_XOR  = 5'd4,
    AGU_SHL  = 5'd5,
    AGU_SHR  = 5'd6,
    AGU_SAR  = 5'd7,
    AGU_MIN  = 5'd8,
    AGU_MAX  = 5'd9,
    AGU_CMP  = 5'd10,
    AGU_CMPU = 5'd11,
    AGU_MOV  = 5'd12,
    AGU_MOVB = 5'd13,
    AGU_MOVL = 5'd14,
    AGU_RDB  = 5'd15,
    AGU_RDL  = 5'd16,
    AGU_MOVX = 5'd17,
    AGU_MOVY = 5'd18,
    AGU_XFER = 5'd19
  } agu_op_e;

  typedef enum logic [2:0] {
    ROUTE_X       = 3'd0,
    ROUTE_Y       = 3'd1,
    ROUTE_SPLIT   = 3'd2,
    ROUTE_BCAST   = 3'd3,
    ROUTE_J       = 3'd4,
    ROUTE_K       = 3'd5,
    ROUTE_QUARTER = 3'd6
  } route_e;

  typedef enum logic [2:0] {
    AM_POST_IMM   = 3'd0,
    AM_POST_REG   = 3'd1,
    AM_CIRC_IMM   = 3'd2,
    AM_CIRC_REG   = 3'd3,
    AM_BITREV_REG = 3'd4,
    AM_OFFS_IMM   = 3'd5,
    AM_OFFS_REG   = 3'd6
  } addr_mode_e;

  typedef enum logic [3:0] {
    SEQ_NOP   = 4'd0,
    SEQ_JUMP  = 4'd1,
    SEQ_CALL  = 4'd2,
    SEQ_JUMPR = 4'd3,
    SEQ_CALLR = 4'd4,
    SEQ_RET   = 4'd5,
    SEQ_BR    = 4'd6,
    SEQ_LOOP  = 4'd7,
    SEQ_MTS   = 4'd8,
    SEQ_MFS   = 4'd9,
    SEQ_IDLE  = 4'd10,
    SEQ_TRAP  = 4'd11,
    SEQ_RTI   = 4'd12,
    SEQ_RTE   = 4'd13,
    SEQ_PAIR  = 4'd14
  } seq_op_e;

  // branch condition select; bit 4 of the field inverts it
  typedef enum logic [3:0] {
    COND_XEQ    = 4'd0,
    COND_XLT    = 4'd1,
    COND_XLE    = 4'd2,
    COND_XUN    = 4'd3,
    COND_YEQ    = 4'd4,
    COND_YLT    = 4'd5,
    COND_YLE    = 4'd6,
    COND_YUN    = 4'd7,
    COND_JEQ    = 4'd8,
    COND_JLT    = 4'd9,
    COND_JLE    = 4'd10,
    COND_KEQ    = 4'd11,
    COND_KLT    = 4'd12,
    COND_KLE    = 4'd13,
    COND_ALWAYS = 4'd14
  } cond_e;

  localparam ag_idx_t LINK_REG = 5'd31;

  // flag registers, one per block and address unit
  typedef struct packed {
    logic un;
    logic le;
    logic lt;
    logic eq;
  } flags_t;

  typedef enum logic [1:0] {
    FLAG_X = 2'd0,
    FLAG_Y = 2'd1,
    FLAG_J = 2'd2,
    FLAG_K = 2'd3
  } flag_file_e;

  // flag registers of blocks Z and W follow those of J and K
  localparam int unsigned FLAG_Z = 4;
  localparam int unsigned FLAG_W = 5;

  // FP rounding modes (FPCR.RM) and flags (FPSR, FPCR.EN)
  typedef enum logic [2:0] {
    RM_RNE = 3'd0,
    RM_RTZ = 3'd1,
    RM_RDN = 3'd2,
    RM_RUP = 3'd3,
    RM_RMM = 3'd4
  } fp_rm_e;

  typedef struct packed {
    logic nv;
    logic dz;
    logic of;
    logic uf;
    logic nx;
  } fp_flags_t;

  localparam word_t FP_DEFAULT_NAN = 32'h7FC0_0000;
  localparam logic [15:0] HF_DEFAULT_NAN = 16'h7E00;
  localparam logic [15:0] BF_DEFAULT_NAN = 16'h7FC0;

  // ---------------------------------------------------------------------------
  // system registers
  // ---------------------------------------------------------------------------

  typedef logic [7:0] sysreg_idx_t;

  localparam sysreg_idx_t SR_STATUS = 8'h00;
  localparam sysreg_idx_t SR_FPCR = 8'h01;
  localparam sysreg_idx_t SR_FPSR = 8'h02;
  localparam sysreg_idx_t SR_EPC = 8'h03;
  localparam sysreg_idx_t SR_ECAUSE = 8'h04;
  localparam sysreg_idx_t SR_EADDR = 8'h05;
  localparam sysreg_idx_t SR_EVEC = 8'h06;
  localparam sysreg_idx_t SR_IVBASE = 8'h07;
  localparam sysreg_idx_t SR_RETI0 = 8'h08;
  localparam sysreg_idx_t SR_LC0 = 8'h10;
  localparam sysreg_idx_t SR_LC1 = 8'h11;
  localparam sysreg_idx_t SR_LS0 = 8'h12;
  localparam sysreg_idx_t SR_LS1 = 8'h13;
  localparam sysreg_idx_t SR_LE0 = 8'h14;
  localparam sysreg_idx_t SR_LE1 = 8'h15;
  localparam sysreg_idx_t SR_FLAGS = 8'h16;
  localparam sysreg_idx_t SR_IEN0 = 8'h20;
  localparam sysreg_idx_t SR_IEN1 = 8'h21;
  localparam sysreg_idx_t SR_IMODE0 = 8'h22;
  localparam sysreg_idx_t SR_IMODE1 = 8'h23;
  localparam sysreg_idx_t SR_IPEND0 = 8'h24;
  localparam sysreg_idx_t SR_IPEND1 = 8'h25;
  localparam sysreg_idx_t SR_IPRIO0 = 8'h28;
  localparam sysreg_idx_t SR_ICCTL = 8'h30;
  localparam sysreg_idx_t SR_ECCCTL = 8'h31;
  localparam sysreg_idx_t SR_ECCSTAT = 8'h32;
  localparam sysreg_idx_t SR_ECCADDR = 8'h33;
  localparam sysreg_idx_t SR_DCCTL = 8'h34;
  localparam sysreg_idx_t SR_CYCLE_LO = 8'h40;
  localparam sysreg_idx_t SR_CYCLE_HI = 8'h41;
  localparam sysreg_idx_t SR_LINES = 8'h42;
  localparam sysreg_idx_t SR_INSTRS = 8'h43;
  localparam sysreg_idx_t SR_STALL_IL = 8'h44;
  localparam sysreg_idx_t SR_STALL_WAIT = 8'h45;
  localparam sysreg_idx_t SR_STALL_FRZ = 8'h46;
  localparam sysreg_idx_t SR_BANK_DMA = 8'h47;
  localparam sysreg_idx_t SR_MISPRED = 8'h48;
  localparam sysreg_idx_t SR_FMA_OPS = 8'h49;
  localparam sysreg_idx_t SR_MAC_OPS = 8'h4A;
  localparam sysreg_idx_t SR_HFMA_OPS = 8'h4B;
  localparam sysreg_idx_t SR_DC_REFILL = 8'h4C;
  localparam sysreg_idx_t SR_CORE_ID = 8'h7F;

  localparam int unsigned PERF_NUM = 12;

  // widths of the operation counts of one line over all blocks
  function automatic int unsigned fma_ops_w(int unsigned blocks);
    return $clog2(4 * blocks + 1);
  endfunction

  function automatic int unsigned mac_ops_w(int unsigned blocks);
    return $clog2(8 * blocks + 1);
  endfunction

  typedef struct packed {
    logic [7:0] act;
    logic [5:0] reserved;
    logic       exc;
    logic       ie;
  } status_t;

  typedef struct packed {
    fp_flags_t en;
    fp_rm_e    rm;
  } fpcr_t;

  // ---------------------------------------------------------------------------
  // exceptions
  // ---------------------------------------------------------------------------

  // listed in priority order within a line, highest first
  typedef enum logic [3:0] {
    EXC_NONE     = 4'd0,
    EXC_FETCH    = 4'd1,
    EXC_ILLEGAL  = 4'd2,
    EXC_WATCH    = 4'd3,
    EXC_MISALIGN = 4'd4,
    EXC_ACCESS   = 4'd5,
    EXC_FP       = 4'd6,
    EXC_TRAP     = 4'd7,
    EXC_AXI      = 4'd8,
    EXC_MEMERR   = 4'd9
  } exc_cause_e;

  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
    logic [7:0] detail;
    word_t      addr;
  } fault_t;

  // ---------------------------------------------------------------------------
  // front end to decode
  // ---------------------------------------------------------------------------

  // The BTB lookup of a line's last word, which its update in E1 uses instead of reading the
  // entry again. Without a hit, way is the lowest free way of the set, if free is set.
  typedef struct packed {
    logic       hit;
    logic [1:0] way;
    logic       free;
    logic [1:0] ctr;
  } btb_look_t;

  typedef struct packed {
    logic                      valid;
    word_t                     pc;
    logic [2:0]                count;
    logic [LINE_MAX-1:0][31:0] instr;
    logic                      fetch_err;
    word_t                     pred_npc;
    logic                      pred_taken;
    logic [1:0]                pred_loop;
    btb_look_t                 btb;
  } fetch_line_t;

  typedef struct packed {
    logic  valid;
    word_t pc;
  } redirect_t;

  // pc is the address of the last instruction of the line
  typedef struct packed {
    logic      valid;
    word_t     pc;
    word_t     target;
    logic      taken;
    logic      is_call;
    logic      is_ret;
    logic      mispred;
    btb_look_t look;
  } btb_update_t;

  // loop registers, one set per copy
  typedef struct packed {
    logic [1:0][31:0] lc;
    logic [1:0][31:0] ls;
    logic [1:0][31:0] le;
  } loop_regs_t;

  // loop effects a line carries from E1 to commit
  typedef struct packed {
    logic       setup;
    logic       setup_idx;
    word_t      setup_lc;
    word_t      setup_ls;
    word_t      setup_le;
    logic [1:0] dec;
    logic [1:0] exit;
  } loop_fx_t;

  // ---------------------------------------------------------------------------
  // decoded line
  // ---------------------------------------------------------------------------

  // compute blocks, one-hot X, Y, Z, W
  typedef logic [3:0] blocks_t;

  typedef struct packed {
    logic      valid;
    alu_op_e   op;
    grp_size_e sz;
    cb_idx_t   rd;
    cb_idx_t   rs1;
    cb_idx_t   rs2;
    word_t     imm;
  } alu_dec_t;

  typedef struct packed {
    logic      valid;
    shf_op_e   op;
    grp_size_e sz;
    cb_idx_t   rd;
    cb_idx_t   rs1;
    cb_idx_t   rs2;
  } shf_dec_t;

  typedef struct packed {
    logic      valid;
    mac_op_e   op;
    grp_size_e sz;
    cb_idx_t   rd;
    cb_idx_t   rs1;
    cb_idx_t   rs2;
  } mac_dec_t;

  typedef struct packed {
    logic    valid;
    agu_op_e op;
    ag_idx_t rd;
    ag_idx_t rs1;
    ag_idx_t rs2;
    cb_idx_t xreg;
    logic    imm_sel;
    word_t   imm;
  } agu_dec_t;

  typedef struct packed {
    logic       valid;
    logic       store;
    grp_size_e  n;
    route_e     route;
    logic       dab;
    cb_idx_t    reg_idx;
    ag_idx_t    ptr;
    addr_mode_e mode;
    ag_idx_t    mreg;
    word_t      offset;   // in halfwords
  } mem_dec_t;

  // pair field of a memory access, and the blocks a load writes or a store reads
  typedef struct packed {
    logic [1:0] pair;
    blocks_t    blocks;
  } mem_pair_t;

  typedef struct packed {
    logic        valid;
    seq_op_e     op;
    logic        cond_neg;
    cond_e       cond;
    logic        cond_pair;
    word_t       target;
    logic        reg_file;
    ag_idx_t     rreg;
    sysreg_idx_t sysreg;
    logic        loop_idx;
    logic        loop_count_reg;
    word_t       loop_count;
    word_t       loop_end;
    logic [7:0]  trap_code;
  } seq_dec_t;

  // compute operations of Z (index 0) and W (index 1)
  typedef struct packed {
    alu_dec_t [1:0] alu;
    shf_dec_t [1:0] shf;
    mac_dec_t [1:0] mac;
  } pair_ops_t;

  // decode clears every op of a line that is illegal or has a fetch error
  typedef struct packed {
    logic            valid;
    word_t           pc;
    word_t           npc_seq;
    word_t           pred_npc;
    logic            pred_taken;
    logic [1:0]      pred_loop;
    btb_look_t       btb;
    logic [2:0]      count;
    logic            illegal;
    logic            fetch_err;
    alu_dec_t [1:0]  alu;
    shf_dec_t [1:0]  shf;
    mac_dec_t [1:0]  mac;
    agu_dec_t [1:0]  agu;
    mem_dec_t [1:0]  mem;
    seq_dec_t        seq;
    mem_pair_t [1:0] mem_pair;
    pair_ops_t       pair1;
  } dec_line_t;

  // compute operations of block b, 0 to 3
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic alu_dec_t line_alu(dec_line_t l, int unsigned b);
    return b[1] ? l.pair1.alu[b[0]] : l.alu[b[0]];
  endfunction

  function automatic shf_dec_t line_shf(dec_line_t l, int unsigned b);
    return b[1] ? l.pair1.shf[b[0]] : l.shf[b[0]];
  endfunction

  function automatic mac_dec_t line_mac(dec_line_t l, int unsigned b);
    return b[1] ? l.pair1.mac[b[0]] : l.mac[b[0]];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // pipeline control
  // ---------------------------------------------------------------------------

  // freeze stops every stage; e2_wait holds E1 and E2 and sends a bubble to E3;
  // kill[i] drops the line in stage E1+i; commit writes the line in E4
  typedef struct packed {
    logic       freeze;
    logic       e2_wait;
    logic       is_stall;
    logic [2:0] kill;
    logic       commit;
  } pipe_ctrl_t;

  // register-file producer classes, by result delay
  typedef enum logic [1:0] {
    PCLS_AGU  = 2'd0,
    PCLS_ALU  = 2'd1,
    PCLS_LOAD = 2'd2,
    PCLS_LONG = 2'd3
  } prod_cls_e;

  typedef enum logic [3:0] {
    RF_X     = 4'd0,
    RF_Y     = 4'd1,
    RF_J     = 4'd2,
    RF_K     = 4'd3,
    RF_JB    = 4'd4,
    RF_JL    = 4'd5,
    RF_FLAGS = 4'd6,
    RF_SYS   = 4'd7,
    RF_Z     = 4'd8,
    RF_W     = 4'd9
  } rf_file_e;

  // one group write, 1 to 8 consecutive registers
  typedef struct packed {
    logic       valid;
    rf_file_e   file;
    logic       kbank;
    logic [7:0] index;
    logic [3:0] count;
    vec_t       data;
  } rf_wr_t;

  typedef struct packed {
    logic [ACC_NUM-1:0]            mask;
    logic [ACC_NUM-1:0][ACC_W-1:0] data;
  } acc_wr_t;

  // ---------------------------------------------------------------------------
  // load-store interface
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic      valid;
    route_e    route;
    cb_idx_t   reg_idx;
    grp_size_e n;
    vec_t      data;
  } ld_data_t;

  // A load as the load register of one block pair holds it: the route within the pair, and a
  // quarter load as a split of the pair's half, which that register holds from word 0.
  typedef struct packed {
    logic      on;
    route_e    route;
    grp_size_e n;
  } pair_load_t;

  function automatic pair_load_t pair_load(route_e route, grp_size_e n, logic [1:0] field,
                                           logic pair, int unsigned blocks);
    pair_load_t view;
    view.on    = 1'b1;
    view.route = route;
    view.n     = n;
    if (blocks == 4) begin
      view.on = pair ? field != 2'd0 : field != 2'd1;
      if (route == ROUTE_QUARTER) begin
        view.route = ROUTE_SPLIT;
        view.n     = grp_size_e'(2'(n) - 2'd1);
      end
    end
    return view;
  endfunction

  typedef struct packed {
    logic       valid;
    word_t      addr;
    logic [3:0] count;
    vec_t       data;
    logic       uncached;
  } st_rec_t;

  // debug memory access through core port 0 or the program TCM
  typedef struct packed {
    logic  valid;
    logic  write;
    word_t addr;
    word_t wdata;
  } dbg_mem_req_t;

  typedef struct packed {
    logic  valid;
    logic  err;
    word_t rdata;
  } dbg_mem_rsp_t;

  // debug register access while halted
  typedef struct packed {
    logic       valid;
    logic       write;
    logic [2:0] file;
    logic [7:0] index;
    word_t      wdata;
  } dbg_reg_req_t;

  localparam logic [2:0] DREG_X = 3'd0;
  localparam logic [2:0] DREG_Y = 3'd1;
  localparam logic [2:0] DREG_J = 3'd2;
  localparam logic [2:0] DREG_K = 3'd3;
  localparam logic [2:0] DREG_BL = 3'd4;
  localparam logic [2:0] DREG_XA = 3'd5;
  localparam logic [2:0] DREG_YA = 3'd6;
  localparam logic [2:0] DREG_SYS = 3'd7;
  // register files read through a unit's own debug port: X, Y, J, K
  localparam int unsigned DREG_UNITS = 4;

  // REGSEL files of block pair 1, sent to Z and W as the codes of X, Y, XA and YA
  localparam logic [3:0] DSEL_Z = 4'd8;
  localparam logic [3:0] DSEL_W = 4'd9;
  localparam logic [3:0] DSEL_ZA = 4'd10;
  localparam logic [3:0] DSEL_WA = 4'd11;

  // program TCM port (DMA and debug side)
  typedef struct packed {
    logic               valid;
    logic               write;
    logic [15:0]        addr;
    logic [ROW_W/8-1:0] strb;
    logic [ROW_W-1:0]   wdata;
  } tcm_req_t;

  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] rdata;
  } tcm_rsp_t;

  // uncached data access and cache refill through the AXI master
  typedef struct packed {
    logic               valid;
    logic               write;
    word_t              addr;
    logic [3:0]         count;
    logic [ROW_W/8-1:0] strb;
    logic [ROW_W-1:0]   wdata;
  } unc_req_t;

  typedef struct packed {
    logic             valid;
    logic             err;
    logic [ROW_W-1:0] rdata;
  } unc_rsp_t;

  typedef struct packed {
    logic  valid;
    word_t addr;
  } refill_req_t;

  typedef struct packed {
    logic             valid;
    logic             last;
    logic             err;
    logic [ROW_W-1:0] data;
  } refill_beat_t;

  // ---------------------------------------------------------------------------
  // commit record
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    REC_COMMIT    = 2'd0,
    REC_EXCEPTION = 2'd1,
    REC_INTERRUPT = 2'd2,
    REC_HALT      = 2'd3
  } rec_kind_e;

  typedef struct packed {
    logic                         valid;
    rec_kind_e                    kind;
    word_t                        pc;
    word_t                        next_pc;
    logic [2:0]                   count;
    rf_wr_t [COMMIT_WR_SLOTS-1:0] wr;
    acc_wr_t [BLOCKS_MAX-1:0]     acc;
    st_rec_t [1:0]                st;
    exc_cause_e                   cause;
    logic [7:0]                   detail;
    word_t                        fault_addr;
    logic [5:0]                   irq_src;
    logic [2:0]                   irq_level;
  } commit_rec_t;

  // ---------------------------------------------------------------------------
  // AXI4 (256-bit data) and APB
  // ---------------------------------------------------------------------------

  localparam int unsigned AXI_AW = 32;
  localparam int unsigned AXI_DW = 256;
  localparam int unsigned AXI_IDW = 4;

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'b00,
    AXI_BURST_INCR  = 2'b01,
    AXI_BURST_WRAP  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef struct packed {
    logic [AXI_IDW-1:0] id;
    logic [AXI_AW-1:0]  addr;
    logic [7:0]         len;
    logic [2:0]         size;
    axi_burst_e         burst;
    logic [2:0]         prot;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DW-1:0]   data;
    logic [AXI_DW/8-1:0] strb;
    logic                last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_IDW-1:0] id;
    axi_resp_e          resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_IDW-1:0] id;
    logic [AXI_DW-1:0]  data;
    axi_resp_e          resp;
    logic               last;
  } axi_r_t;

  typedef struct packed {
    logic    aw_valid;
    axi_ax_t aw;
    logic    w_valid;
    axi_w_t  w;
    logic    b_ready;
    logic    ar_valid;
    axi_ax_t ar;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   ar_ready;
    logic   r_valid;
    axi_r_t r;
  } axi_rsp_t;

  // AXI IDs used by the master
  localparam logic [AXI_IDW-1:0] AXI_ID_REFILL = 4'd0;
  localparam logic [AXI_IDW-1:0] AXI_ID_DATA = 4'd1;

  localparam int unsigned APB_AW = 12;

  typedef struct packed {
    logic              psel;
    logic              penable;
    logic              pwrite;
    logic [APB_AW-1:0] paddr;
    word_t             pwdata;
  } apb_req_t;

  typedef struct packed {
    logic  pready;
    word_t prdata;
    logic  pslverr;
  } apb_rsp_t;

  // debug register map (byte offsets)
  localparam logic [APB_AW-1:0] DBG_CTRL = 12'h000;
  localparam logic [APB_AW-1:0] DBG_STATUS = 12'h004;
  localparam logic [APB_AW-1:0] DBG_DPC = 12'h008;
  localparam logic [APB_AW-1:0] DBG_DLEVEL = 12'h00C;
  localparam logic [APB_AW-1:0] DBG_BPADDR0 = 12'h010;
  localparam logic [APB_AW-1:0] DBG_BPCTRL = 12'h020;
  localparam logic [APB_AW-1:0] DBG_WP0LO = 12'h030;
  localparam logic [APB_AW-1:0] DBG_WP0HI = 12'h034;
  localparam logic [APB_AW-1:0] DBG_WP1LO = 12'h038;
  localparam logic [APB_AW-1:0] DBG_WP1HI = 12'h03C;
  localparam logic [APB_AW-1:0] DBG_WPCTRL = 12'h040;
  localparam logic [APB_AW-1:0] DBG_REGSEL = 12'h050;
  localparam logic [APB_AW-1:0] DBG_REGDATA = 12'h054;
  localparam logic [APB_AW-1:0] DBG_MEMADDR = 12'h060;
  localparam logic [APB_AW-1:0] DBG_MEMDATA = 12'h064;
  localparam logic [APB_AW-1:0] DBG_PERF0 = 12'h080;

  typedef enum logic [2:0] {
    HALT_NONE   = 3'd0,
    HALT_REQ    = 3'd1,
    HALT_STEP   = 3'd2,
    HALT_BREAK  = 3'd3,
    HALT_WATCH  = 3'd4,
    HALT_DOUBLE = 3'd5,
    HALT_RESET  = 3'd6
  } halt_reason_e;

  // ---------------------------------------------------------------------------
  // helpers
  // ---------------------------------------------------------------------------

  function automatic int unsigned grp_words(grp_size_e sz);
    return 1 << sz;
  endfunction

  function automatic logic [3:0] grp_count(grp_size_e sz);
    return 4'(1) << sz;
  endfunction

`ifndef SYNTHESIS
  // The core copies its raw reset here for the checks of its modules only. Its registers clear
  // two edges after the raw reset falls, and until then the state they start from at power-up
  // is arbitrary.
  bit core_rst_raw_n = 1'b1;
`endif

endpackage
