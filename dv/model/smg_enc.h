#ifndef SMG_ENC_H
#define SMG_ENC_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* blocks, group sizes, units */
enum { SMG_BLK_X = 1, SMG_BLK_Y = 2, SMG_BLK_XY = 3 };
enum { SMG_SZ_1, SMG_SZ_2, SMG_SZ_4, SMG_SZ_8 };
enum { SMG_J = 0, SMG_K = 1 };

/* Z and W are the block field's X and Y under pair field 1 (four-block build) */
enum { SMG_BLK_Z = SMG_BLK_X, SMG_BLK_W = SMG_BLK_Y, SMG_BLK_ZW = SMG_BLK_XY };

/* pair fields of the pair prefix: pair 0 (X, Y), pair 1 (Z, W), both pairs */
enum { SMG_PF_XY, SMG_PF_ZW, SMG_PF_BOTH };

/* routes and address modes */
enum { SMG_RT_X, SMG_RT_Y, SMG_RT_SPLIT, SMG_RT_BCAST, SMG_RT_J, SMG_RT_K, SMG_RT_QUARTER };
enum { SMG_AM_POST, SMG_AM_POSTR, SMG_AM_CIRC, SMG_AM_CIRCR, SMG_AM_BREV, SMG_AM_OFF, SMG_AM_OFFR };

/* branch conditions */
enum {
  SMG_C_XEQ,
  SMG_C_XLT,
  SMG_C_XLE,
  SMG_C_XUN,
  SMG_C_YEQ,
  SMG_C_YLT,
  SMG_C_YLE,
  SMG_C_YUN,
  SMG_C_JEQ,
  SMG_C_JLT,
  SMG_C_JLE,
  SMG_C_KEQ,
  SMG_C_KLT,
  SMG_C_KLE,
  SMG_C_ALWAYS
};

/* ZF and WF take the XF and YF conditions under pair field 1 */
enum {
  SMG_C_ZEQ = SMG_C_XEQ,
  SMG_C_ZLT = SMG_C_XLT,
  SMG_C_ZLE = SMG_C_XLE,
  SMG_C_ZUN = SMG_C_XUN,
  SMG_C_WEQ = SMG_C_YEQ,
  SMG_C_WLT = SMG_C_YLT,
  SMG_C_WLE = SMG_C_YLE,
  SMG_C_WUN = SMG_C_YUN
};

/* alu opcodes */
enum {
  SMG_ADD_W = 0x00, SMG_ADDS_W = 0x03, SMG_ADDU_W = 0x06, SMG_SUB_W = 0x09, SMG_SUBS_W = 0x0C,
  SMG_SUBU_W = 0x0F, SMG_ABS_W = 0x12, SMG_NEG_W = 0x15, SMG_MIN_W = 0x18, SMG_MAX_W = 0x1B,
  SMG_MINU_W = 0x1E, SMG_MAXU_W = 0x21, SMG_AVG_W = 0x24, SMG_CMP_W = 0x27, SMG_CMPU_W = 0x2A,
  SMG_ADDSUB_W = 0x2D, SMG_ADDSUBS_H = 0x2E, SMG_AND = 0x2F, SMG_OR = 0x30, SMG_XOR = 0x31,
  SMG_ANDN = 0x32, SMG_NOT = 0x33, SMG_MOV = 0x34, SMG_MOVI = 0x35, SMG_MOVJ = 0x36, SMG_MOVK = 0x37,
  SMG_MOVXY = 0x38, SMG_MOVP = 0x39
};

/* shifter opcodes */
enum {
  SMG_SHLI_W = 0x00, SMG_SHRI_W = 0x03, SMG_SARI_W = 0x06, SMG_ROLI_W = 0x09, SMG_SHL_W = 0x0C,
  SMG_SHR_W = 0x0F, SMG_SAR_W = 0x12, SMG_ROL_W = 0x15, SMG_SHLSI_W = 0x18, SMG_SHLS_W = 0x1A,
  SMG_EXTU = 0x1C, SMG_EXTS = 0x1D, SMG_DEP = 0x1E, SMG_CLZ_W = 0x1F, SMG_CLS_W = 0x21,
  SMG_PACKL = 0x23, SMG_PACKH = 0x24, SMG_PACKS = 0x25, SMG_UNPKS = 0x26, SMG_UNPKU = 0x27,
  SMG_BSEL = 0x28, SMG_PACKB = 0x29
};

/* mac and fp opcodes */
enum {
  SMG_FADD = 0x00, SMG_FSUB = 0x01, SMG_FMUL = 0x02, SMG_FMA = 0x03, SMG_FMS = 0x04, SMG_FNMA = 0x05,
  SMG_FNMS = 0x06, SMG_FMUL_B = 0x07, SMG_FMA_B = 0x08, SMG_FMS_B = 0x09, SMG_FNMA_B = 0x0A,
  SMG_FNMS_B = 0x0B, SMG_FMIN = 0x0C, SMG_FMAX = 0x0D, SMG_FABS = 0x0E, SMG_FNEG = 0x0F,
  SMG_FCMP = 0x10, SMG_FTOI = 0x11, SMG_ITOF = 0x12, SMG_FTOQ = 0x13, SMG_QTOF = 0x14,
  SMG_CMPY = 0x15, SMG_CMAC = 0x16, SMG_CMSU = 0x17, SMG_CMPYJ = 0x18, SMG_CMACJ = 0x19,
  SMG_CMSUJ = 0x1A, SMG_EXTR_H = 0x1B, SMG_EXTT_H = 0x1C, SMG_EXTS_W = 0x1D, SMG_ACCRD_H = 0x1E,
  SMG_ACCWR = 0x1F, SMG_MPY_SS = 0x20, SMG_MAC_SS = 0x21, SMG_MSU_SS = 0x22, SMG_MPY_UU = 0x23,
  SMG_MAC_UU = 0x24, SMG_MSU_UU = 0x25, SMG_MPY_Q = 0x26, SMG_MAC_Q = 0x27, SMG_MSU_Q = 0x28,
  SMG_MPYL_SS = 0x29, SMG_MACL_SS = 0x2A, SMG_MPYL_Q = 0x2F, SMG_MACL_Q = 0x30, SMG_MPYH_SS = 0x32,
  SMG_MACH_SS = 0x33, SMG_MPYH_Q = 0x38, SMG_MACH_Q = 0x39, SMG_ACCRD_L = 0x3B
};

/* half-precision fp opcodes (class 6): packed HF 0x00-0x0F, packed BF 0x10-0x1F, widening
   0x20 + 8 * bf + 4 * bcast + 2 * half + fms, then compares and conversions */
enum {
  SMG_FADD_HF = 0x00, SMG_FSUB_HF = 0x01, SMG_FMUL_HF = 0x02, SMG_FMA_HF = 0x03, SMG_FMS_HF = 0x04,
  SMG_FNMA_HF = 0x05, SMG_FNMS_HF = 0x06, SMG_FMUL_B_HF = 0x07, SMG_FMA_B_HF = 0x08,
  SMG_FMS_B_HF = 0x09, SMG_FNMA_B_HF = 0x0A, SMG_FNMS_B_HF = 0x0B, SMG_FMIN_HF = 0x0C,
  SMG_FMAX_HF = 0x0D, SMG_FABS_HF = 0x0E, SMG_FNEG_HF = 0x0F, SMG_FADD_BF = 0x10, SMG_FSUB_BF = 0x11,
  SMG_FMUL_BF = 0x12, SMG_FMA_BF = 0x13, SMG_FMS_BF = 0x14, SMG_FNMA_BF = 0x15, SMG_FNMS_BF = 0x16,
  SMG_FMUL_B_BF = 0x17, SMG_FMA_B_BF = 0x18, SMG_FMS_B_BF = 0x19, SMG_FNMA_B_BF = 0x1A,
  SMG_FNMS_B_BF = 0x1B, SMG_FMIN_BF = 0x1C, SMG_FMAX_BF = 0x1D, SMG_FABS_BF = 0x1E,
  SMG_FNEG_BF = 0x1F, SMG_FMAW_H0_HF = 0x20, SMG_FMSW_H0_HF = 0x21, SMG_FMAW_H1_HF = 0x22,
  SMG_FMSW_H1_HF = 0x23, SMG_FMAW_B_H0_HF = 0x24, SMG_FMSW_B_H0_HF = 0x25, SMG_FMAW_B_H1_HF = 0x26,
  SMG_FMSW_B_H1_HF = 0x27, SMG_FMAW_H0_BF = 0x28, SMG_FMSW_H0_BF = 0x29, SMG_FMAW_H1_BF = 0x2A,
  SMG_FMSW_H1_BF = 0x2B, SMG_FMAW_B_H0_BF = 0x2C, SMG_FMSW_B_H0_BF = 0x2D, SMG_FMAW_B_H1_BF = 0x2E,
  SMG_FMSW_B_H1_BF = 0x2F, SMG_FCMP_HF = 0x30, SMG_FCMP_BF = 0x31, SMG_FCVT_HF_S = 0x32,
  SMG_FCVT_BF_S = 0x33, SMG_FCVT_S_HF_H0 = 0x34, SMG_FCVT_S_HF_H1 = 0x35, SMG_FCVT_S_BF_H0 = 0x36,
  SMG_FCVT_S_BF_H1 = 0x37
};

/* address unit opcodes */
enum {
  SMG_A_ADD, SMG_A_SUB, SMG_A_AND, SMG_A_OR, SMG_A_XOR, SMG_A_SHL, SMG_A_SHR, SMG_A_SAR, SMG_A_MIN,
  SMG_A_MAX, SMG_A_CMP, SMG_A_CMPU, SMG_A_MOV, SMG_A_MOVB, SMG_A_MOVL, SMG_A_RDB, SMG_A_RDL,
  SMG_A_MOVX, SMG_A_MOVY, SMG_A_XFER
};

/* sequencer opcodes */
enum {
  SMG_S_NOP, SMG_S_JUMP, SMG_S_CALL, SMG_S_JUMPR, SMG_S_CALLR, SMG_S_RET, SMG_S_BR, SMG_S_LOOP,
  SMG_S_MTS, SMG_S_MFS, SMG_S_IDLE, SMG_S_TRAP, SMG_S_RTI, SMG_S_RTE, SMG_S_PAIR
};

/* instruction words (last bit clear; the builder sets it) */
uint32_t smg_e_alu(int blk, int op, int rd, int rs1, int rs2, int sz);
uint32_t smg_e_movi(int blk, int rd, int imm12, int sz);
uint32_t smg_e_shf(int blk, int op, int rd, int rs1, int rs2, int sz);
uint32_t smg_e_shfi(int blk, int op, int rd, int rs1, int amount, int sz);
uint32_t smg_e_mac(int blk, int op, int rd, int rs1, int rs2, int sz);
uint32_t smg_e_hfp(int blk, int op, int rd, int rs1, int rs2, int sz);
uint32_t smg_e_agu(int unit, int op, int rd, int rs1, int rs2);
uint32_t smg_e_agui(int unit, int op, int rd, int rs1, int imm11);
uint32_t smg_e_mem(int unit, int store, int words, int route, int dab, int reg, int ptr, int mode, int imm6);
uint32_t smg_e_ld(int unit, int words, int route, int reg, int ptr, int mode, int imm6);
uint32_t smg_e_ldd(int unit, int words, int route, int reg, int ptr, int mode, int imm6);
uint32_t smg_e_st(int unit, int words, int route, int reg, int ptr, int mode, int imm6);
uint32_t smg_e_seq(int op, uint32_t payload);
uint32_t smg_e_nop(void);
uint32_t smg_e_jump(int32_t off);
uint32_t smg_e_call(int32_t off);
uint32_t smg_e_jumpr(int file, int reg);
uint32_t smg_e_callr(int file, int reg);
uint32_t smg_e_ret(void);
uint32_t smg_e_br(int cond, int invert, int32_t off);
uint32_t smg_e_loop(int num, int count_reg, int count, int end_off);
uint32_t smg_e_mts(int sysreg, int jreg);
uint32_t smg_e_mfs(int jreg, int sysreg);
uint32_t smg_e_idle(void);
uint32_t smg_e_trap(int code);
uint32_t smg_e_rti(void);
uint32_t smg_e_rte(void);
uint32_t smg_e_immx(uint32_t hi);
uint32_t smg_e_pair(int p1, int p2, int p3);

/* program builder */
#define SMG_LABEL_MAX 4096
#define SMG_FIX_MAX 8192

enum { SMG_FIX_OFF24, SMG_FIX_OFF19, SMG_FIX_LOOP, SMG_FIX_ABS };

typedef struct {
  uint32_t base;
  uint32_t *words;
  int n;
  int cap;
  int line_start;
  uint32_t label[SMG_LABEL_MAX];
  int nlabels;
  struct {
    int kind;
    int at;
    int label;
    uint32_t line_pc;
  } fix[SMG_FIX_MAX];
  int nfix;
  int error;
} smg_prog_t;

void smg_prog_init(smg_prog_t *p, uint32_t base);
void smg_prog_free(smg_prog_t *p);
uint32_t smg_here(const smg_prog_t *p);
uint32_t smg_line_pc(const smg_prog_t *p);
void smg_emit(smg_prog_t *p, uint32_t w);
void smg_endl(smg_prog_t *p);
void smg_line(smg_prog_t *p, int n, const uint32_t *w);
void smg_line1(smg_prog_t *p, uint32_t a);
void smg_line2(smg_prog_t *p, uint32_t a, uint32_t b);
void smg_line3(smg_prog_t *p, uint32_t a, uint32_t b, uint32_t c);
void smg_line4(smg_prog_t *p, uint32_t a, uint32_t b, uint32_t c, uint32_t d);
void smg_line_pair(smg_prog_t *p, int n, const uint32_t *w, const int *fields);
void smg_align16(smg_prog_t *p);
void smg_pad_to(smg_prog_t *p, uint32_t addr);
int smg_new_label(smg_prog_t *p);
void smg_bind(smg_prog_t *p, int label);
void smg_bind_last(smg_prog_t *p, int label);
uint32_t smg_label_addr(const smg_prog_t *p, int label);
void smg_emit_jump(smg_prog_t *p, int label);
void smg_emit_call(smg_prog_t *p, int label);
void smg_emit_br(smg_prog_t *p, int cond, int invert, int label);
void smg_emit_loop(smg_prog_t *p, int num, int count_reg, int count, int end_label);
void smg_emit_addr(smg_prog_t *p, int unit, int reg, int label);
void smg_emit_const(smg_prog_t *p, int unit, int reg, uint32_t value);
int smg_prog_resolve(smg_prog_t *p);
int smg_prog_finish(smg_prog_t *p);
void smg_prog_truncate(smg_prog_t *p, int n, int nfix, int nlabels);

#ifdef __cplusplus
}
#endif

#endif
