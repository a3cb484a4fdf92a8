#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "smg_dpi.h"
#include "smg_gen.h"

static int passed, failed;

#define CHECK(name, cond)                                   \
  do {                                                      \
    if (cond) {                                             \
      passed++;                                             \
    } else {                                                \
      failed++;                                             \
      printf("FAIL %s (%s:%d)\n", name, __FILE__, __LINE__); \
    }                                                       \
  } while (0)

/* small program harness */

#define REC_MAX 4096

static smg_state_t S;
static smg_prog_t P;
static smg_rec_t recs[REC_MAX];
static uint32_t rec_pc[REC_MAX];
static int nrec;

static void prog_build(int blocks, int fpu) {
  smg_set_blocks(&S, blocks);
  smg_reset(&S, SMG_BOOT_PC, fpu, 1);
  smg_prog_init(&P, SMG_BOOT_PC);
  int main_label = smg_new_label(&P);
  smg_gen_frame(&P, main_label);
  smg_bind(&P, main_label);
}

static void prog(int fpu) { prog_build(2, fpu); }

/* appends the end sequence, loads the program and runs it; 1 when it reached the end */
static int run(int max) {
  smg_gen_end(&P);
  if (smg_prog_finish(&P)) return 0;
  smg_gen_load(&S, &P);
  smg_prog_free(&P);
  nrec = 0;
  for (int n = 0; n < max; n++) {
    smg_rec_t r;
    smg_info_t in;
    uint32_t pc = S.pc;
    smg_step(&S, NULL, &r, &in);
    if (nrec < REC_MAX) {
      rec_pc[nrec] = pc;
      recs[nrec++] = r;
    }
    if (S.halted) return 0;
    if (r.kind == SMG_REC_COMMIT && r.next_pc == pc && in.count == 1 && (in.words[0] & 0x7FFFFFFFu) == 0x01000000u)
      return 1;
  }
  return 0;
}

static const smg_rec_t *first_exc(int nth) {
  for (int i = 0; i < nrec; i++)
    if (recs[i].kind == SMG_REC_EXCEPTION && nth-- == 0) return &recs[i];
  return NULL;
}

static int count_exc(void) {
  int n = 0;
  for (int i = 0; i < nrec; i++) n += recs[i].kind == SMG_REC_EXCEPTION;
  return n;
}

static void kconst(int unit, int reg, uint32_t v) {
  smg_emit_const(&P, unit, reg, v);
  smg_endl(&P);
}

/* loads X[reg] (and Y[reg] when both) from constants through J29 */
static void xset(int blk, int reg, uint32_t v) {
  smg_emit(&P, smg_e_immx(v >> 12));
  smg_emit(&P, smg_e_movi(blk, reg, (int)(v & 0xFFF), 0));
  smg_endl(&P);
}

static void fault_line_begin(void) { smg_align16(&P); }
static void fault_line_end(uint32_t start) { smg_pad_to(&P, start + 16u); }

#define X(i) S.cb[0][i]
#define Y(i) S.cb[1][i]
#define J(i) S.ag[0][i]
#define K(i) S.ag[1][i]


static void test_alu(void) {
  prog(1);
  xset(1, 1, 0x7FFF8000u);
  xset(1, 2, 0x00018001u);
  xset(1, 3, 0x807F7F80u);
  xset(1, 4, 0x01810101u);
  xset(1, 5, 0x80000000u);
  xset(1, 6, 0x7FFFFFFFu);
  xset(1, 7, 0x0000ABCDu);
  xset(2, 7, 0x12345678u);
  kconst(SMG_J, 3, 0xDEADBEEFu);
  smg_line1(&P, smg_e_alu(1, SMG_ADD_W + 1, 10, 1, 2, 0));
  smg_line1(&P, smg_e_alu(1, SMG_ADDS_W + 1, 11, 1, 2, 0));
  smg_line1(&P, smg_e_alu(1, SMG_ADDS_W + 2, 12, 3, 4, 0));
  smg_line1(&P, smg_e_alu(1, SMG_ADDU_W + 2, 13, 3, 4, 0));
  smg_line1(&P, smg_e_alu(1, SMG_SUBU_W + 2, 14, 3, 4, 0));
  smg_line1(&P, smg_e_alu(1, SMG_ABS_W, 15, 5, 0, 0));
  smg_line1(&P, smg_e_alu(1, SMG_NEG_W, 16, 5, 0, 0));
  smg_line1(&P, smg_e_alu(1, SMG_AVG_W, 17, 6, 6, 0));
  smg_line1(&P, smg_e_alu(1, SMG_MIN_W + 1, 18, 1, 2, 0));
  smg_line1(&P, smg_e_alu(1, SMG_MAXU_W + 1, 19, 1, 2, 0));
  smg_line1(&P, smg_e_alu(1, SMG_CMP_W + 1, 0, 2, 1, 0));
  smg_line1(&P, smg_e_alu(1, SMG_ADDSUB_W, 20, 5, 6, 0));
  smg_line1(&P, smg_e_alu(1, SMG_ANDN, 22, 6, 1, 0));
  smg_line2(&P, smg_e_immx(0x1234567), smg_e_movi(3, 24, 0xABC, 1));
  smg_line1(&P, smg_e_movi(1, 26, 0x800, 0));
  smg_line1(&P, smg_e_alu(3, SMG_MOVXY, 7, 7, 0, 0));
  smg_line1(&P, smg_e_alu(2, SMG_MOVJ, 30, 3, 0, 0));
  smg_line1(&P, smg_e_alu(1, SMG_AVG_W + 2, 27, 3, 4, 0));
  CHECK("alu program ends", run(500));
  CHECK("add.h wraps per lane", X(10) == 0x80000001u);
  CHECK("adds.h saturates per lane", X(11) == 0x7FFF8000u);
  CHECK("adds.b", X(12) == 0x81007F81u);
  CHECK("addu.b", X(13) == 0x81FF8081u);
  CHECK("subu.b clamps at 0", X(14) == 0x7F007E7Fu);
  CHECK("abs.w of min saturates", X(15) == 0x7FFFFFFFu);
  CHECK("neg.w of min saturates", X(16) == 0x7FFFFFFFu);
  CHECK("avg.w without overflow", X(17) == 0x7FFFFFFFu);
  CHECK("min.h signed", X(18) == 0x00018000u);
  CHECK("maxu.h", X(19) == 0x7FFF8001u);
  CHECK("cmp.h flags: lt only in one lane", (S.flags[0] & 0xF) == 0);
  CHECK("addsub.w", X(20) == 0xFFFFFFFFu && X(21) == 0x00000001u);
  CHECK("andn", X(22) == (0x7FFFFFFFu & ~0x7FFF8000u));
  CHECK("movi with immx, simd pair", X(24) == 0x34567ABCu && X(25) == 0x34567ABCu && Y(24) == 0x34567ABCu);
  CHECK("movi sign extends", X(26) == 0xFFFFF800u);
  CHECK("movxy simd exchanges old values", X(7) == 0x12345678u && Y(7) == 0x0000ABCDu);
  CHECK("movj", Y(30) == 0xDEADBEEFu);
  CHECK("avg.b signed rounding", X(27) == 0xC10040C1u);
}

static void test_shf(void) {
  prog(1);
  xset(1, 1, 0x80000001u);
  xset(1, 2, 0x00000024u);
  xset(1, 3, 0x000A0008u);
  xset(1, 4, 0x0000F0F0u);
  xset(1, 5, 0x00008001u);
  xset(1, 6, 0x12345678u);
  xset(1, 7, 0xAAAAAAAAu);
  xset(1, 8, 0x00000408u);
  xset(1, 0, 0);
  smg_line1(&P, smg_e_shfi(1, SMG_SARI_W, 10, 1, 4, 0));
  smg_line1(&P, smg_e_shf(1, SMG_SHL_W, 11, 1, 2, 0));
  smg_line1(&P, smg_e_shf(1, SMG_SAR_W, 12, 1, 2, 0));
  smg_line1(&P, smg_e_shf(1, SMG_ROL_W, 13, 1, 2, 0));
  smg_line1(&P, smg_e_shfi(1, SMG_SHLSI_W, 14, 6, 8, 0));
  smg_line1(&P, smg_e_shf(1, SMG_SHLS_W + 1, 15, 5, 3, 0));
  smg_line1(&P, smg_e_shf(1, SMG_EXTU, 16, 6, 8, 0));
  smg_line1(&P, smg_e_shf(1, SMG_EXTS, 17, 7, 8, 0));
  smg_line1(&P, smg_e_shf(1, SMG_DEP, 7, 4, 8, 0));
  smg_line1(&P, smg_e_shf(1, SMG_CLZ_W, 18, 2, 0, 0));
  smg_line1(&P, smg_e_shf(1, SMG_CLS_W + 1, 19, 5, 0, 0));
  smg_line1(&P, smg_e_shf(1, SMG_PACKS, 20, 6, 1, 0));
  smg_line1(&P, smg_e_shf(1, SMG_UNPKS, 22, 5, 0, 0));
  smg_line1(&P, smg_e_shf(1, SMG_PACKB, 24, 6, 1, 0));
  smg_line1(&P, smg_e_shf(1, SMG_CLZ_W, 25, 0, 0, 0));
  smg_line1(&P, smg_e_shfi(1, SMG_ROLI_W + 2, 26, 6, 4 + 8, 0));
  CHECK("shf program ends", run(500));
  CHECK("sari", X(10) == 0xF8000000u);
  CHECK("shl by 36 gives 0", X(11) == 0);
  CHECK("sar by 36 gives sign fill", X(12) == 0xFFFFFFFFu);
  CHECK("rol uses amount mod 32", X(13) == 0x00000018u);
  CHECK("shlsi saturates", X(14) == 0x7FFFFFFFu);
  CHECK("shls.h per lane with saturation", X(15) == 0x00008000u);
  CHECK("extu pos 8 len 4", X(16) == 0x6u);
  CHECK("exts sign from field", X(17) == 0xFFFFFFFAu);
  CHECK("dep", X(7) == 0xAAAAA0AAu);
  CHECK("clz", X(18) == 26);
  CHECK("cls.h", X(19) == 0x000F0000u);
  CHECK("packs", X(20) == 0x80007FFFu);
  CHECK("unpks", X(22) == 0xFFFF8001u && X(23) == 0);
  CHECK("packb", X(24) == 0x00013478u);
  CHECK("clz of zero", X(25) == 32);
  CHECK("roli.b uses bits 2:0", X(26) == 0x21436587u);
}

static void test_mac(void) {
  prog(1);
  xset(1, 0, 0x7FFF8000u);
  xset(1, 1, 0x80008000u);
  xset(1, 2, 0x00030002u);
  xset(1, 3, 0xFFFF0004u);
  xset(1, 4, 0x00000001u);
  xset(1, 5, 0x000000FFu);
  xset(1, 6, 0x00020001u);
  xset(1, 7, 0x00040003u);
  smg_line1(&P, smg_e_mac(1, SMG_MPY_Q, 0, 0, 1, 0));
  smg_line1(&P, smg_e_mac(1, SMG_MPY_SS, 2, 2, 3, 0));
  smg_line1(&P, smg_e_mac(1, SMG_MAC_SS, 2, 2, 3, 0));
  smg_line1(&P, smg_e_mac(1, SMG_MPY_UU, 4, 1, 1, 0));
  smg_line1(&P, smg_e_mac(1, SMG_MPYL_SS, 6, 2, 3, 0));
  smg_line1(&P, smg_e_mac(1, SMG_MSU_SS + 9, 6, 2, 3, 0));
  smg_line1(&P, smg_e_mac(1, SMG_MSU_SS + 9, 6, 2, 3, 0));
  CHECK("mac program ends", run(200));
  CHECK("mpy.q lane 0: -1 x -1 x 2", S.acc[0][0] == 0x0080000000ull);
  CHECK("mpy.q lane 1: 0x7fff x -1", S.acc[0][1] == ((uint64_t)(-2LL * 0x7FFF * 0x8000) & 0xFFFFFFFFFFull));
 CHECK("mpy.ss then mac.ss", S.acc[0][2] == 16 && S.acc[0][3] == ((uint64_t)-6LL & 0xFFFFFFFFFFull));
  CHECK("mpy.uu", S.acc[0][4] == 0x40000000ull && S.acc[0][5] == 0x40000000ull);
  CHECK("msul.ss uses b.h0 for every lane", S.acc[0][6] == ((uint64_t)-8LL & 0xFFFFFFFFFFull) &&
                                                 S.acc[0][7] == ((uint64_t)-12LL & 0xFFFFFFFFFFull));

  prog(1);
  xset(1, 0, 0x00020001u);
  xset(1, 1, 0x00040003u);
  xset(1, 8, 0x00000001u);
  xset(1, 9, 0x000000FFu);
  xset(1, 10, 0x00000080u);
  xset(1, 11, 0x00000000u);
  xset(1, 12, 0xFFFFFFFFu);
  xset(1, 13, 0xFFFFFFFFu);
  xset(1, 14, 0x000000FFu);
  xset(1, 15, 0x000000FFu);
  smg_line1(&P, smg_e_mac(1, SMG_CMPY, 0, 0, 1, 0));
  smg_line1(&P, smg_e_mac(1, SMG_CMPYJ, 2, 0, 1, 0));
  smg_line1(&P, smg_e_mac(1, SMG_ACCWR, 4, 8, 10, 1));
  smg_line1(&P, smg_e_mac(1, SMG_ACCWR, 6, 12, 14, 1));
  smg_line1(&P, smg_e_mac(1, SMG_EXTR_H, 20, 4, 0, 0));
  smg_line1(&P, smg_e_mac(1, SMG_EXTS_W, 21, 4, 0, 0));
  smg_line1(&P, smg_e_mac(1, SMG_ACCRD_H, 22, 4, 0, 1));
  smg_line1(&P, smg_e_mac(1, SMG_ACCRD_L, 24, 5, 0, 0));
  smg_line1(&P, smg_e_mac(1, SMG_MAC_UU, 6, 12, 12, 0));
  CHECK("cmac program ends", run(200));
  CHECK("cmpy re = 2(1*3 - 2*4)", S.acc[0][0] == ((uint64_t)-10LL & 0xFFFFFFFFFFull));
  CHECK("cmpy im = 2(1*4 + 2*3)", S.acc[0][1] == 20);
  CHECK("cmpyj re = 2(1*3 + 2*4)", S.acc[0][2] == 22);
  CHECK("cmpyj im = 2(2*3 - 1*4)", S.acc[0][3] == 4);
  CHECK("accwr", S.acc[0][4] == 0x8000000001ull && S.acc[0][5] == 0x00000000FFull);
  CHECK("extr.h saturates negative", X(20) == 0x00008000u);
  CHECK("exts.w saturates", X(21) == 0x80000000u);
  CHECK("accrd.h sign extends bits 39:32", X(22) == 0xFFFFFF80u && X(23) == 0);
  CHECK("accrd.l", X(24) == 0x000000FFu);
  CHECK("40-bit wrap of mac.uu", S.acc[0][6] == 0xFFFE0000ull && S.acc[0][7] == 0xFFFE0000ull);
}

static void test_fp_pipeline(void) {
  prog(1);
  xset(3, 0, 0x3F800000u);
  xset(3, 1, 0x40000000u);
  xset(3, 2, 0x40400000u);
  xset(3, 3, 0x40800000u);
  xset(3, 4, 0x3F000000u);
  xset(3, 8, 0x7F800001u);
  xset(3, 9, 0x3F800000u);
  xset(1, 23, 0x7FFFFFBFu);
  xset(1, 24, 0x00001234u);
  for (int i = 12; i < 16; i++) xset(3, i, 0x3F800000u);
  smg_line1(&P, smg_e_mac(3, SMG_FMA_B, 12, 0, 4, SMG_SZ_4));
  smg_line1(&P, smg_e_mac(1, SMG_FCMP, 0, 8, 9, 0));
  smg_line1(&P, smg_e_mac(2, SMG_FCMP, 0, 0, 1, 0));
  smg_line1(&P, smg_e_mac(1, SMG_FTOQ, 20, 4, 0, 0));
  smg_line1(&P, smg_e_mac(1, SMG_FTOI, 21, 2, 0, 0));
  kconst(SMG_J, 5, 3);
  smg_line1(&P, smg_e_mts(SMG_SR_FPCR, 5));
  smg_line1(&P, smg_e_mac(1, SMG_QTOF, 22, 23, 0, 0));
  smg_line1(&P, smg_e_mfs(6, SMG_SR_FPSR));
  kconst(SMG_J, 5, 0x80);
  smg_line1(&P, smg_e_mts(SMG_SR_FPCR, 5));
  fault_line_begin();
  uint32_t at = smg_here(&P);
  smg_line1(&P, smg_e_mac(1, SMG_FADD, 24, 8, 9, 0));
  fault_line_end(at);
  smg_line1(&P, smg_e_mfs(7, SMG_SR_FPSR));
  CHECK("fp program ends", run(300));
  CHECK("fma.b broadcast", X(12) == 0x3FC00000u && X(13) == 0x40000000u && X(15) == 0x40400000u && Y(14) == 0x40200000u);
  CHECK("fcmp with snan: un, nv", (S.flags[0] & 0xF) == 8);
  CHECK("fcmp 1 < 2", (S.flags[1] & 0xF) == 6);
  CHECK("ftoq of 0.5", X(20) == 0x40000000u);
  CHECK("ftoi of 3", X(21) == 3);
  CHECK("qtof rounds up under fpcr.rm", X(22) == 0x3F800000u);
  CHECK("fpsr sticky nv and nx", (J(6) & 0x1F) == 0x11);
  const smg_rec_t *e = first_exc(0);
  CHECK("fp trap on enabled nv", e && e->cause == SMG_EXC_FP && e->detail == 0x10 && e->pc == at);
  CHECK("fp trap leaves the register and fpsr alone", X(24) == 0x1234u && J(7) == J(6));
}

/* FPCR by MTS through J5 */
static void fpcr(uint32_t v) {
  kconst(SMG_J, 5, v);
  smg_line1(&P, smg_e_mts(SMG_SR_FPCR, 5));
}

/* FPSR read into J(reg) and cleared */
static void fpsr_take(int reg) {
  smg_line1(&P, smg_e_mfs(reg, SMG_SR_FPSR));
  kconst(SMG_J, 5, 0);
  smg_line1(&P, smg_e_mts(SMG_SR_FPSR, 5));
}

static void test_hfp_packed(void) {
  prog(1);
  xset(1, 1, 0x3C013C00u);
  xset(1, 2, 0x10001000u);
  xset(1, 3, 0x40403F80u);
  xset(1, 4, 0x3F804000u);
  xset(1, 5, 0x70007000u);
  xset(1, 6, 0x40004000u);
  xset(1, 7, 0x42004200u);
  xset(1, 8, 0x40004000u);
  xset(1, 9, 0x40404040u);
  xset(1, 13, 0x3C00BC00u);
  xset(1, 14, 0x3C003C00u);
  xset(1, 15, 0x3F803F80u);
  xset(1, 16, 0x3F803F80u);
  smg_line1(&P, smg_e_hfp(1, SMG_FADD_HF, 10, 1, 2, 0));
  fpsr_take(10);
  smg_line1(&P, smg_e_hfp(1, SMG_FSUB_BF, 11, 3, 4, 0));
  fpsr_take(11);
  smg_line1(&P, smg_e_hfp(1, SMG_FMUL_BF, 12, 5, 5, 0));
  fpsr_take(12);
  smg_line1(&P, smg_e_hfp(1, SMG_FMA_HF, 13, 6, 7, 0));
  smg_line1(&P, smg_e_hfp(1, SMG_FMS_HF, 14, 6, 7, 0));
  smg_line1(&P, smg_e_hfp(1, SMG_FNMA_BF, 15, 8, 9, 0));
  smg_line1(&P, smg_e_hfp(1, SMG_FNMS_BF, 16, 8, 9, 0));
  fpsr_take(13);

  // broadcast forms take half 0 of b[0], and rs2 at any index
  xset(3, 20, 0x40003C00u);
  xset(3, 21, 0x44004200u);
  xset(3, 23, 0x7C003800u);
  xset(3, 22, 0x7E007E00u);
  xset(1, 24, 0x3F804000u);
  xset(1, 25, 0x40404040u);
  xset(1, 27, 0xFF804000u);
  smg_line1(&P, smg_e_hfp(3, SMG_FMUL_B_HF, 18, 20, 23, SMG_SZ_2));
  smg_line1(&P, smg_e_hfp(1, SMG_FNMS_B_BF, 24, 25, 27, 0));
  fpsr_take(14);

  // minimumNumber and maximumNumber, sign-bit operations
  xset(1, 29, 0x7E008000u);
  xset(1, 30, 0x3C000000u);
  xset(1, 32, 0x7F810000u);
  xset(1, 33, 0xBF808000u);
  xset(1, 34, 0xFC01FE01u);
  xset(1, 35, 0x7F81FFC1u);
  smg_line1(&P, smg_e_hfp(1, SMG_FMIN_HF, 28, 29, 30, 0));
  fpsr_take(15);
  smg_line1(&P, smg_e_hfp(1, SMG_FMAX_BF, 31, 32, 33, 0));
  fpsr_take(16);
  smg_line1(&P, smg_e_hfp(1, SMG_FABS_HF, 36, 34, 1, SMG_SZ_2));
  smg_line1(&P, smg_e_hfp(1, SMG_FNEG_BF, 38, 34, 3, SMG_SZ_2));
  fpsr_take(17);

  // rounding modes on ties, overflow under RTZ, mode 5 acting as nearest even
  xset(1, 43, 0xBC01BC00u);
  xset(1, 44, 0x90009000u);
  xset(1, 45, 0x7BFF7BFFu);
  xset(1, 46, 0x4000C000u);
  fpcr(3);
  smg_line1(&P, smg_e_hfp(1, SMG_FADD_HF, 40, 1, 2, 0));
  smg_line1(&P, smg_e_hfp(1, SMG_FADD_HF, 41, 43, 44, 0));
  fpcr(4);
  smg_line1(&P, smg_e_hfp(1, SMG_FADD_HF, 42, 43, 44, 0));
  fpcr(2);
  smg_line1(&P, smg_e_hfp(1, SMG_FADD_HF, 47, 1, 2, 0));
  fpcr(1);
  smg_line1(&P, smg_e_hfp(1, SMG_FMUL_HF, 48, 45, 46, 0));
  fpcr(5);
  smg_line1(&P, smg_e_hfp(1, SMG_FADD_HF, 49, 1, 2, 0));
  fpcr(0);
  fpsr_take(18);

  // subnormals, the default NaN of each format, invalid operations
  xset(2, 1, 0x00010001u);
  xset(2, 2, 0x38003C00u);
  xset(2, 3, 0x0001007Fu);
  xset(2, 4, 0x00010001u);
  xset(2, 5, 0x7C007C01u);
  xset(2, 6, 0xFC003C00u);
  xset(2, 7, 0x00007F80u);
  xset(2, 8, 0x7F800000u);
  xset(2, 12, 0x7FC17FC1u);
  smg_line1(&P, smg_e_hfp(2, SMG_FMUL_HF, 10, 1, 2, 0));
  fpsr_take(19);
  smg_line1(&P, smg_e_hfp(2, SMG_FADD_BF, 11, 3, 4, 0));
  fpsr_take(20);
  smg_line1(&P, smg_e_hfp(2, SMG_FADD_HF, 13, 5, 6, 0));
  fpsr_take(21);
  smg_line1(&P, smg_e_hfp(2, SMG_FMA_BF, 12, 7, 8, 0));
  fpsr_take(22);
  CHECK("hfp packed program ends", run(600));

  CHECK("fadd.hf ties to even per half", X(10) == 0x3C023C00u && J(10) == SMG_FP_NX);
  CHECK("fsub.bf", X(11) == 0x4000BF80u);
  CHECK("fmul.bf of 2^97 x 2^97 overflows in both halves", X(12) == 0x7F807F80u && J(12) == (SMG_FP_OF | SMG_FP_NX));
  CHECK("fma.hf reads c from rd per half", X(13) == 0x47004500u);
  CHECK("fms.hf", X(14) == 0xC500C500u);
  CHECK("fnma.bf", X(15) == 0xC0E0C0E0u);
  CHECK("fnms.bf", X(16) == 0x40A040A0u);
  CHECK("exact fsub and fmas raise nothing", J(11) == 0 && J(13) == 0);
  CHECK("fmul.b.hf uses b[0].h0 in every lane, x and y", X(18) == 0x3C003800u && X(19) == 0x40003E00u &&
                                                             Y(18) == 0x3C003800u && Y(19) == 0x40003E00u);
  CHECK("fnms.b.bf uses b[0].h0 with c from rd", X(24) == 0x40A04080u && J(14) == 0);
  CHECK("fmin.hf: -0 below +0, quiet nan ignored", X(28) == 0x3C008000u && J(15) == 0);
  CHECK("fmax.bf: signalling nan ignored with nv", X(31) == 0xBF800000u && J(16) == SMG_FP_NV);
  CHECK("fabs.hf keeps payloads, rs2 unaligned", X(36) == 0x7C017E01u && X(37) == 0x7F817FC1u);
  CHECK("fneg.bf keeps payloads", X(38) == 0x7C017E01u && X(39) == 0xFF817FC1u && J(17) == 0);
  CHECK("fadd.hf toward +inf", X(40) == 0x3C023C01u && X(41) == 0xBC01BC00u);
  CHECK("fadd.hf nearest away", X(42) == 0xBC02BC01u);
  CHECK("fadd.hf toward -inf", X(47) == 0x3C013C00u);
  CHECK("fmul.hf overflow toward zero gives the largest finite", X(48) == 0x7BFFFBFFu);
  CHECK("rounding mode 5 acts as nearest even", X(49) == 0x3C023C00u);
  CHECK("fpsr collects the rounding-mode lines", J(18) == (SMG_FP_OF | SMG_FP_NX));
  CHECK("fmul.hf subnormal exact and a tie to zero", Y(10) == 0x00000001u && J(19) == (SMG_FP_UF | SMG_FP_NX));
  CHECK("fadd.bf subnormals exact", Y(11) == 0x00020080u && J(20) == 0);
  CHECK("fadd.hf default nan for snan and inf - inf", Y(13) == 0x7E007E00u && J(21) == SMG_FP_NV);
  CHECK("fma.bf 0 x inf with a quiet nan addend", Y(12) == 0x7FC07FC0u && J(22) == SMG_FP_NV);
}

static void test_hfp_wide(void) {
  prog(1);
  xset(1, 50, 0x3F800000u);
  xset(1, 51, 0x7C003C00u);
  xset(1, 52, 0x7C004000u);
  xset(1, 53, 0x40A00000u);
  xset(1, 54, 0x40407F80u);
  xset(1, 55, 0x3F800000u);
  xset(3, 56, 0x3F800000u);
  xset(3, 57, 0x3F800000u);
  xset(3, 60, 0x3C00FFFFu);
  xset(3, 61, 0x40000000u);
  xset(3, 63, 0x4400FC00u);
  xset(1, 1, 0x00000001u);
  xset(1, 2, 0x00010001u);
  xset(1, 3, 0x3F803F80u);
  xset(1, 4, 0x00000000u);
  xset(1, 5, 0x00000000u);
  smg_line1(&P, smg_e_hfp(1, SMG_FMAW_H0_HF, 50, 51, 52, 0));
  smg_line1(&P, smg_e_hfp(1, SMG_FMSW_H1_BF, 53, 54, 55, 0));
  smg_line1(&P, smg_e_hfp(3, SMG_FMAW_B_H1_HF, 56, 60, 63, SMG_SZ_2));
  fpsr_take(10);
  smg_line1(&P, smg_e_hfp(1, SMG_FMAW_H0_HF, 4, 1, 1, 0));
  smg_line1(&P, smg_e_hfp(1, SMG_FMAW_H1_BF, 5, 2, 3, 0));
  fpsr_take(11);
  xset(1, 6, 0xBF800000u);
  xset(1, 7, 0x00000001u);
  xset(1, 9, 0x7C003C00u);
  smg_line1(&P, smg_e_hfp(1, SMG_FMSW_B_H0_HF, 6, 7, 9, 0));
  fpsr_take(12);

  // conversions
  xset(2, 1, 0x3F800000u);
  xset(2, 2, 0x477FF000u);
  xset(2, 3, 0x3F808000u);
  xset(2, 4, 0x3F818000u);
  xset(2, 5, 0x7F800001u);
  xset(2, 6, 0xC0000000u);
  xset(2, 7, 0x00017E01u);
  xset(2, 8, 0xBF807F81u);
  smg_line1(&P, smg_e_hfp(2, SMG_FCVT_HF_S, 10, 1, 2, 0));
  fpsr_take(13);
  smg_line1(&P, smg_e_hfp(2, SMG_FCVT_BF_S, 11, 3, 4, 0));
  fpsr_take(14);
  smg_line1(&P, smg_e_hfp(2, SMG_FCVT_BF_S, 12, 5, 6, 0));
  fpsr_take(15);
  smg_line1(&P, smg_e_hfp(2, SMG_FCVT_S_HF_H1, 13, 7, 0, 0));
  smg_line1(&P, smg_e_hfp(2, SMG_FCVT_S_HF_H0, 14, 7, 0, 0));
  fpsr_take(16);
  smg_line1(&P, smg_e_hfp(2, SMG_FCVT_S_BF_H0, 15, 8, 0, 0));
  smg_line1(&P, smg_e_hfp(2, SMG_FCVT_S_BF_H1, 16, 8, 0, 0));
  fpsr_take(17);
  CHECK("hfp widening program ends", run(400));
  CHECK("fmaw.h0.hf reads half 0", X(50) == 0x40400000u);
  CHECK("fmsw.h1.bf reads half 1", X(53) == 0x40000000u);
  CHECK("fmaw.b.h1.hf uses b[0].h1 for every word", X(56) == 0x40A00000u && X(57) == 0x41100000u &&
                                                        Y(56) == 0x40A00000u && Y(57) == 0x41100000u);
  CHECK("widening flags", J(10) == 0);
  CHECK("fmaw.h0.hf of two subnormals is exact in binary32", X(4) == 0x27800000u);
  CHECK("fmaw.h1.bf of a subnormal gives a binary32 subnormal", X(5) == 0x00010000u && J(11) == 0);
  CHECK("fmsw.b.h0.hf rounds once in binary32", X(6) == 0xBF800000u && J(12) == SMG_FP_NX);
  CHECK("fcvt.hf.s: half 0 from a, half 1 from b, overflow", Y(10) == 0x7C003C00u && J(13) == (SMG_FP_OF | SMG_FP_NX));
  CHECK("fcvt.bf.s ties to even", Y(11) == 0x3F823F80u && J(14) == SMG_FP_NX);
  CHECK("fcvt.bf.s of a signalling nan", Y(12) == 0xC0007FC0u && J(15) == SMG_FP_NV);
  CHECK("fcvt.s.hf exact, quiet nan without nv", Y(13) == 0x33800000u && Y(14) == 0x7FC00000u && J(16) == 0);
  CHECK("fcvt.s.bf of a signalling nan and of -1", Y(15) == 0x7FC00000u && Y(16) == 0xBF800000u && J(17) == SMG_FP_NV);
}

static void test_hfp_cmp(void) {
  prog(1);
  xset(1, 0, 0x3C000000u);
  xset(1, 1, 0x4000BC00u);
  xset(1, 2, 0x3C008000u);
  xset(1, 3, 0x4000BC00u);
  xset(2, 0, 0x3C003800u);
  xset(2, 1, 0x40003C00u);
  xset(1, 4, 0x3F803F80u);
  xset(1, 5, 0x3F804000u);
  xset(2, 4, 0x7FC03F80u);
  xset(2, 5, 0x3F803F80u);
  xset(1, 6, 0x3C007C01u);
  xset(1, 7, 0x3C003C00u);
  xset(1, 8, 0x7F807F80u);
  smg_line1(&P, smg_e_hfp(1, SMG_FCMP_HF, 1, 0, 2, SMG_SZ_2));
  smg_line1(&P, smg_e_mfs(10, SMG_SR_FLAGS));
  smg_line1(&P, smg_e_hfp(2, SMG_FCMP_HF, 0, 0, 1, 0));
  smg_line1(&P, smg_e_mfs(11, SMG_SR_FLAGS));
  smg_line1(&P, smg_e_hfp(1, SMG_FCMP_BF, 0, 4, 5, 0));
  smg_line1(&P, smg_e_mfs(12, SMG_SR_FLAGS));
  smg_line1(&P, smg_e_hfp(2, SMG_FCMP_BF, 0, 4, 5, 0));
  smg_line1(&P, smg_e_mfs(13, SMG_SR_FLAGS));
  fpsr_take(14);
  smg_line1(&P, smg_e_hfp(1, SMG_FCMP_HF, 0, 6, 7, 0));
  smg_line1(&P, smg_e_mfs(15, SMG_SR_FLAGS));
  fpsr_take(16);
  smg_line1(&P, smg_e_hfp(1, SMG_FCMP_HF, 0, 8, 8, 0));
  smg_line1(&P, smg_e_mfs(17, SMG_SR_FLAGS));
  smg_line1(&P, smg_e_hfp(1, SMG_FCMP_BF, 0, 8, 8, 0));
  smg_line1(&P, smg_e_mfs(18, SMG_SR_FLAGS));
  CHECK("hfp compare program ends", run(300));
  CHECK("fcmp.hf pair, +0 equals -0: eq and le", (J(10) & 0xF) == 0x5);
  CHECK("fcmp.hf in y, every lane less: lt and le", ((J(11) >> 4) & 0xF) == 0x6);
  CHECK("fcmp.bf one lane less, one equal: le only", (J(12) & 0xF) == 0x4);
  CHECK("fcmp.bf quiet nan in one lane: un only, no nv", ((J(13) >> 4) & 0xF) == 0x8 && J(14) == 0);
  CHECK("fcmp.hf signalling nan: un and nv", (J(15) & 0xF) == 0x8 && J(16) == SMG_FP_NV);
  CHECK("fcmp.hf of 0x7f80, a quiet nan in fp16", (J(17) & 0xF) == 0x8);
  CHECK("fcmp.bf of 0x7f80, infinity in bf16", (J(18) & 0xF) == 0x5);
}

static void test_hfp_rules(void) {
  uint32_t at[16];
  int n = 0;

  // without the fpu every class 6 encoding is illegal
  prog(0);
  fault_line_begin();
  at[0] = smg_here(&P);
  smg_line1(&P, smg_e_hfp(1, SMG_FABS_HF, 0, 0, 0, 0));
  fault_line_end(at[0]);
  run(100);
  const smg_rec_t *e = first_exc(0);
  CHECK("class 6 illegal without fp", e && e->cause == SMG_EXC_ILLEGAL && e->pc == at[0] && count_exc() == 1);

  prog(1);
  xset(1, 10, 0x12345678u);
  uint32_t bad[][2] = {
      {smg_e_hfp(1, 0x38, 0, 0, 0, 0), 0},
      {smg_e_hfp(2, 0x3F, 0, 0, 0, 0), 0},
      {smg_e_hfp(1, SMG_FADD_HF, 1, 0, 0, SMG_SZ_2), 0},
      {smg_e_hfp(1, SMG_FMA_BF, 0, 0, 1, SMG_SZ_2), 0},
      {smg_e_hfp(1, SMG_FCVT_S_HF_H0, 0, 2, 0, SMG_SZ_4), 0},
      {smg_e_hfp(1, SMG_FMSW_H1_BF, 0, 0, 6, SMG_SZ_4), 0},
      {smg_e_hfp(1, SMG_FCVT_HF_S, 0, 0, 3, SMG_SZ_2), 0},
      {smg_e_hfp(1, SMG_FCMP_BF, 0, 0, 1, SMG_SZ_2), 0},
      {smg_e_hfp(1, SMG_FADD_HF, 0, 0, 0, 3), 0},
      {smg_e_hfp(0, SMG_FADD_HF, 0, 0, 0, 0), 0},
      {smg_e_hfp(1, SMG_FMUL_HF, 10, 0, 0, 0), smg_e_mac(3, SMG_FADD, 12, 0, 0, 0)},
      {smg_e_immx(1), smg_e_hfp(1, SMG_FADD_BF, 10, 0, 0, 0)},
  };
  int nbad = (int)(sizeof(bad) / sizeof(bad[0]));
  for (int i = 0; i < nbad; i++) {
    fault_line_begin();
    at[n++] = smg_here(&P);
    if (bad[i][1])
      smg_line2(&P, bad[i][0], bad[i][1]);
    else
      smg_line1(&P, bad[i][0]);
    fault_line_end(at[n - 1]);
  }

  // legal: unaligned rs2 of the broadcast and a-only forms, rd of FCMP, and a MAC of the other block
  smg_line1(&P, smg_e_hfp(1, SMG_FMUL_B_HF, 20, 20, 1, SMG_SZ_2));
  smg_line1(&P, smg_e_hfp(1, SMG_FNEG_BF, 22, 22, 3, SMG_SZ_2));
  smg_line1(&P, smg_e_hfp(1, SMG_FCVT_S_BF_H1, 24, 24, 5, SMG_SZ_4));
  smg_line1(&P, smg_e_hfp(1, SMG_FMAW_B_H0_BF, 28, 28, 7, SMG_SZ_4));
  smg_line1(&P, smg_e_hfp(1, SMG_FCMP_HF, 3, 20, 22, SMG_SZ_2));
  smg_line3(&P, smg_e_hfp(1, SMG_FMUL_HF, 32, 0, 0, 0), smg_e_mac(2, SMG_FADD, 32, 0, 0, 0),
            smg_e_alu(1, SMG_ADD_W, 33, 0, 0, 0));
  CHECK("hfp rule program ends", run(400));
  for (int i = 0; i < n; i++) {
    char name[64];
    snprintf(name, sizeof(name), "illegal class 6 line %d", i);
    e = first_exc(i);
    CHECK(name, e && e->cause == SMG_EXC_ILLEGAL && e->pc == at[i]);
  }
  CHECK("no other exception", count_exc() == n);
  CHECK("register of the illegal lines unchanged", X(10) == 0x12345678u);
}

static void test_hfp_events(void) {
  prog(1);
  xset(3, 0, 0x3C003C00u);
  xset(3, 1, 0x70007000u);
  smg_line1(&P, smg_e_hfp(1, SMG_FMUL_HF, 2, 0, 0, SMG_SZ_2));
  smg_line1(&P, smg_e_hfp(3, SMG_FMA_B_BF, 4, 0, 1, SMG_SZ_4));
  smg_line1(&P, smg_e_hfp(2, SMG_FNMS_HF, 8, 0, 0, 0));
  smg_line1(&P, smg_e_hfp(3, SMG_FADD_HF, 24, 0, 0, SMG_SZ_4));
  smg_line1(&P, smg_e_hfp(1, SMG_FMIN_BF, 9, 0, 0, 0));
  smg_line1(&P, smg_e_hfp(1, SMG_FCVT_HF_S, 9, 0, 0, 0));
  smg_line1(&P, smg_e_hfp(1, SMG_FMAW_H0_HF, 12, 0, 0, SMG_SZ_4));
  smg_line1(&P, smg_e_hfp(3, SMG_FMSW_B_H1_BF, 16, 0, 1, SMG_SZ_2));
  smg_line1(&P, smg_e_mac(1, SMG_FMA, 20, 0, 0, 0));

  // a trapping line and an illegal line count nothing
  fpcr(0x20);
  fault_line_begin();
  uint32_t at = smg_here(&P);
  smg_line1(&P, smg_e_hfp(3, SMG_FMUL_BF, 28, 0, 0, SMG_SZ_4));
  fault_line_end(at);
  fault_line_begin();
  at = smg_here(&P);
  smg_line1(&P, smg_e_mac(1, SMG_FMA, 32, 1, 1, 0));
  fault_line_end(at);
  fpcr(0);
  fault_line_begin();
  at = smg_here(&P);
  smg_line2(&P, smg_e_hfp(1, SMG_FMUL_HF, 40, 0, 0, 0), smg_e_hfp(1, SMG_FMUL_BF, 41, 0, 0, 0));
  fault_line_end(at);
  CHECK("hfp event program ends", run(300));
  const smg_rec_t *e0 = first_exc(0), *e1 = first_exc(1), *e2 = first_exc(2);
  CHECK("three faults", count_exc() == 3 && e0->cause == SMG_EXC_FP && e0->detail == SMG_FP_OF &&
                             e1->cause == SMG_EXC_FP && e1->detail == SMG_FP_OF && e2->cause == SMG_EXC_ILLEGAL);
  CHECK("hfma_ops counts half lanes of packed multiplies and fmas", S.hfma_ops == 4 + 16 + 2);
  CHECK("fma_ops counts widening words and binary32 lanes", S.fma_ops == 4 + 4 + 1);
  CHECK("mac_ops untouched", S.mac_ops == 0);
  CHECK("trapped lines left their registers", X(28) == 0 && Y(31) == 0 && X(32) == 0 && X(40) == 0);
  CHECK("hfma_ops is volatile", smg_sr_volatile(SMG_SR_HFMA_OPS) && smg_sr_volatile(SMG_SR_FMA_OPS) &&
                                    !smg_sr_volatile(SMG_SR_CORE_ID));
}

static void test_agu(void) {
  prog(1);
  kconst(SMG_J, 1, 0x12345678u);
  kconst(SMG_K, 1, 0xFFFFFFF0u);
  smg_line2(&P, smg_e_agui(SMG_J, SMG_A_SHR, 2, 1, 4), smg_e_agui(SMG_K, SMG_A_SAR, 2, 1, 2));
  smg_line2(&P, smg_e_agui(SMG_J, SMG_A_MIN, 3, 1, -5 & 0x7FF), smg_e_agu(SMG_K, SMG_A_XFER, 3, 1, 0));
  smg_line2(&P, smg_e_agui(SMG_J, SMG_A_MOVB, 4, 0, 0x100), smg_e_agui(SMG_K, SMG_A_MOVL, 7, 0, 0x40));
  smg_line2(&P, smg_e_agu(SMG_J, SMG_A_RDB, 4, 4, 0), smg_e_agu(SMG_K, SMG_A_RDL, 5, 7, 0));
  xset(1, 9, 0xCAFEF00Du);
  smg_line2(&P, smg_e_agu(SMG_J, SMG_A_MOVX, 6, 0, 9), smg_e_agui(SMG_K, SMG_A_CMP, 0, 1, -16 & 0x7FF));
  smg_line1(&P, smg_e_agu(SMG_J, SMG_A_CMPU, 0, 1, 2));
  CHECK("agu program ends", run(200));
  CHECK("shr", J(2) == 0x01234567u);
  CHECK("sar", K(2) == 0xFFFFFFFCu);
  CHECK("min signed imm", J(3) == (uint32_t)-5);
  CHECK("xfer reads the other unit", K(3) == 0x12345678u);
  CHECK("movb/rdb", J(4) == 0x100 && S.base[0][4] == 0x100);
  CHECK("movl/rdl", K(5) == 0x40 && S.len[1][7] == 0x40);
  CHECK("movx", J(6) == 0xCAFEF00Du);
  CHECK("cmp eq", (S.flags[3] & 0xF) == 0x5);
  CHECK("cmpu gt", (S.flags[2] & 0xF) == 0);
}

static void test_mem(void) {
  prog(1);
  for (uint32_t i = 0; i < 80; i++) smg_wr32(&S, 0x2000u + 4u * i, 0x1000u + i);
  kconst(SMG_J, 0, 0x2000u);
  kconst(SMG_K, 0, 0x2004u);
  smg_line2(&P, smg_e_ld(SMG_J, 8, SMG_RT_SPLIT, 8, 0, SMG_AM_POST, 16),
            smg_e_ld(SMG_K, 2, SMG_RT_BCAST, 20, 0, SMG_AM_OFF, 2));
  smg_line1(&P, smg_e_ldd(SMG_J, 2, SMG_RT_X, 30, 0, SMG_AM_OFF, 1));
  smg_line1(&P, smg_e_ld(SMG_K, 4, SMG_RT_J, 12, 0, SMG_AM_OFF, 0));
  // load and store of one address in one line: the load sees the old value
  smg_line2(&P, smg_e_st(SMG_J, 1, SMG_RT_Y, 21, 0, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 1, SMG_RT_X, 40, 0, SMG_AM_OFF, 14));
  smg_line1(&P, smg_e_ld(SMG_K, 1, SMG_RT_X, 41, 0, SMG_AM_OFF, 14));

  // circular buffer of 3 words at 0x2100, pointer stepping by 8 bytes
  kconst(SMG_J, 1, 0x2108u);
  kconst(SMG_J, 2, 0x2100u);
  smg_line2(&P, smg_e_agu(SMG_J, SMG_A_MOVB, 1, 0, 2), smg_e_agui(SMG_K, SMG_A_MOV, 5, 0, 0));
  smg_line1(&P, smg_e_agui(SMG_J, SMG_A_MOVL, 1, 0, 12));
  for (int i = 0; i < 4; i++) smg_line1(&P, smg_e_ld(SMG_J, 1, SMG_RT_X, 42 + i, 1, SMG_AM_CIRC, 4));

  // bit-reversed walk over 8 words at 0x2000
  kconst(SMG_J, 3, 0x2000u);
  kconst(SMG_J, 8, 16u);
  for (int i = 0; i < 8; i++) smg_line1(&P, smg_e_ld(SMG_J, 1, SMG_RT_Y, 32 + i, 3, SMG_AM_BREV, 8));
  CHECK("mem program ends", run(500));
  CHECK("split load", X(8) == 0x1000u && X(11) == 0x1003u && Y(8) == 0x1004u && Y(11) == 0x1007u);
  CHECK("post-modify", J(0) == 0x2020u);
  CHECK("broadcast with offset", X(20) == 0x1002u && Y(21) == 0x1003u);
  CHECK("dab load at a halfword", X(30) == 0x10090000u && X(31) == 0x100A0000u);
  CHECK("load routed to j", J(12) == 0x1001u && J(15) == 0x1004u);
  CHECK("load sees the state before its line", X(40) == 0x1008u && X(41) == 0x1003u);
  CHECK("circular wrap", X(42) == 0x1042u && X(43) == 0x1041u && X(44) == 0x1040u && X(45) == 0x1042u);
  uint32_t want[8] = {0, 4, 2, 6, 1, 5, 3, 7};
  int ok = 1;
  for (int i = 0; i < 8; i++) ok &= Y(32 + i) == 0x1000u + want[i];
  CHECK("bit-reversed order", ok);
  CHECK("bit-reversed carry leaves the buffer through bit 1", J(3) == 0x2002u);
}

static void test_faults(void) {
  uint32_t at[12];
  int n = 0;
  prog(1);
  smg_wr32(&S, 0x3000u, 0x55u);
  kconst(SMG_J, 20, 0x2002u);
  kconst(SMG_K, 20, 0x3000u);
  kconst(SMG_J, 21, SMG_PTCM_BASE);
  kconst(SMG_K, 21, SMG_EXT_DATA + 16u);
  kconst(SMG_J, 22, 0xE0000040u);
  kconst(SMG_K, 22, SMG_EXT_DATA);
  kconst(SMG_J, 23, SMG_DMEM_SIZE - 8u);
  xset(1, 1, 0x77u);

  // store and a faulting load in one line commit nothing
  fault_line_begin();
  at[n++] = smg_here(&P);
  smg_line2(&P, smg_e_st(SMG_K, 1, SMG_RT_X, 1, 20, SMG_AM_POST, 2), smg_e_ld(SMG_J, 1, SMG_RT_X, 2, 20, SMG_AM_POST, 2));
  fault_line_end(at[n - 1]);
  fault_line_begin();
  at[n++] = smg_here(&P);
  smg_line1(&P, smg_e_ld(SMG_J, 1, SMG_RT_X, 2, 21, SMG_AM_OFF, 0));
  fault_line_end(at[n - 1]);
  fault_line_begin();
  at[n++] = smg_here(&P);
  smg_line1(&P, smg_e_ld(SMG_K, 8, SMG_RT_X, 8, 21, SMG_AM_OFF, 0));
  fault_line_end(at[n - 1]);
  fault_line_begin();
  at[n++] = smg_here(&P);
  smg_line2(&P, smg_e_ld(SMG_J, 1, SMG_RT_X, 2, 22, SMG_AM_OFF, 0), smg_e_st(SMG_K, 1, SMG_RT_X, 1, 22, SMG_AM_OFF, 0));
  fault_line_end(at[n - 1]);
  fault_line_begin();
  at[n++] = smg_here(&P);
  smg_line1(&P, smg_e_st(SMG_J, 1, SMG_RT_X, 1, 22, SMG_AM_OFF, 0));
  fault_line_end(at[n - 1]);
  fault_line_begin();
  at[n++] = smg_here(&P);
  smg_line1(&P, smg_e_ld(SMG_J, 4, SMG_RT_X, 8, 23, SMG_AM_OFF, 0));
  fault_line_end(at[n - 1]);
  fault_line_begin();
  at[n++] = smg_here(&P);
  smg_line2(&P, smg_e_trap(0x42), smg_e_ld(SMG_J, 1, SMG_RT_X, 2, 21, SMG_AM_OFF, 0));
  fault_line_end(at[n - 1]);
  fault_line_begin();
  at[n++] = smg_here(&P);
  smg_line3(&P, smg_e_alu(1, SMG_ADD_W, 3, 1, 1, 0), smg_e_ld(SMG_J, 1, SMG_RT_X, 2, 20, SMG_AM_OFF, 0),
            smg_e_shf(1, SMG_SHLI_W, 3, 1, 1, 0));
  fault_line_end(at[n - 1]);
  fault_line_begin();
  at[n++] = smg_here(&P);
  for (int i = 0; i < 4; i++) smg_emit(&P, smg_e_nop());
  P.line_start = P.n;
  smg_line1(&P, smg_e_nop());
  fault_line_begin();
  at[n++] = smg_here(&P);
  smg_line2(&P, smg_e_immx(1), smg_e_alu(1, SMG_AND, 3, 1, 1, 0));
  fault_line_begin();
  at[n++] = smg_here(&P);
  smg_line1(&P, smg_e_rti());
  fault_line_end(at[n - 1]);
  smg_line1(&P, smg_e_ld(SMG_K, 1, SMG_RT_X, 5, 22, SMG_AM_OFF, 0));
  CHECK("fault program ends", run(400));
  struct {
    int cause, detail;
    uint32_t addr;
    const char *name;
  } want[] = {
      {SMG_EXC_MISALIGN, 0, 0x2002u, "misaligned load beside a store"},
      {SMG_EXC_ACCESS, 0, SMG_PTCM_BASE, "load from the program TCM"},
      {SMG_EXC_ACCESS, 1, SMG_EXT_DATA + 16u, "external access across 32 bytes"},
      {SMG_EXC_ACCESS, 1, SMG_EXT_DATA, "two external accesses"},
      {SMG_EXC_AXI, 0, 0xE0000040u, "external store answered with an error"},
      {SMG_EXC_ACCESS, 0, SMG_DMEM_SIZE - 8u, "access across the end of data memory"},
      {SMG_EXC_ACCESS, 0, SMG_PTCM_BASE, "access fault ranks above trap"},
      {SMG_EXC_ILLEGAL, 0, 0, "two writes of one register"},
      {SMG_EXC_ILLEGAL, 0, 0, "no last bit within four"},
      {SMG_EXC_ILLEGAL, 0, 0, "immx before an instruction without immediate"},
      {SMG_EXC_ILLEGAL, 0, 0, "rti with no active level"},
  };
  for (int i = 0; i < n; i++) {
    const smg_rec_t *e = first_exc(i);
    CHECK(want[i].name, e && e->pc == at[i] && e->cause == want[i].cause && e->detail == want[i].detail &&
                            e->fault_addr == want[i].addr);
  }
  CHECK("no extra exception", count_exc() == n);
  CHECK("store of the faulting line did not land", smg_rd32(&S, 0x3000u) == 0x55u);
  CHECK("external load after the faults", X(5) == smg_ext_default(SMG_EXT_DATA));
  CHECK("status.exc clear after rte", (S.sr[SMG_SR_STATUS] & 2) == 0);

  // a fault inside the handler halts the core
  prog(1);
  fault_line_begin();
  uint32_t slot = smg_here(&P);
  smg_line1(&P, smg_e_trap(1));
  fault_line_end(slot);
  kconst(SMG_J, 1, 2);
  smg_line1(&P, smg_e_mts(SMG_SR_STATUS, 1));
  smg_line1(&P, smg_e_trap(2));
  CHECK("double fault halts", !run(200) && S.halted);
  const smg_rec_t *e = first_exc(1);
  CHECK("double fault record keeps the pc", e && e->next_pc == e->pc && e->cause == SMG_EXC_TRAP);
  CHECK("first fault kept in ecause", (S.sr[SMG_SR_ECAUSE] & 0xFF0F) == (SMG_EXC_TRAP | (1u << 8)));
}

static void test_seq(void) {
  prog(1);
  int sub = smg_new_label(&P), over = smg_new_label(&P), skip = smg_new_label(&P), t1 = smg_new_label(&P);
  smg_emit_jump(&P, over);
  smg_endl(&P);
  smg_bind(&P, sub);
  smg_line2(&P, smg_e_agui(SMG_K, SMG_A_ADD, 10, 10, 1), smg_e_ret());
  smg_bind(&P, over);
  kconst(SMG_K, 10, 0);
  kconst(SMG_K, 11, 0);
  smg_emit_call(&P, sub);
  smg_endl(&P);
  uint32_t after_call = smg_here(&P);
  smg_line1(&P, smg_e_agui(SMG_J, SMG_A_CMP, 0, 31, 0));
  smg_emit_br(&P, SMG_C_JEQ, 0, skip);
  smg_endl(&P);
  smg_line1(&P, smg_e_agui(SMG_K, SMG_A_ADD, 11, 11, 100));
  smg_bind(&P, skip);
  smg_emit_br(&P, SMG_C_ALWAYS, 1, t1);
  smg_endl(&P);
  smg_line1(&P, smg_e_agui(SMG_K, SMG_A_MOV, 12, 0, 7));
  smg_bind(&P, t1);
  kconst(SMG_J, 5, 0x7FFFFFFFu);
  smg_line1(&P, smg_e_mts(SMG_SR_EVEC, 5));
  smg_line1(&P, smg_e_mts(SMG_SR_IVBASE, 5));
  kconst(SMG_J, 5, 0xFFFFFFFFu);
  smg_line1(&P, smg_e_mts(SMG_SR_STATUS, 5));
  smg_line1(&P, smg_e_mfs(6, SMG_SR_STATUS));
  smg_line1(&P, smg_e_mfs(7, SMG_SR_CORE_ID));
  kconst(SMG_J, 5, 0);
  smg_line1(&P, smg_e_mts(SMG_SR_STATUS, 5));
  kconst(SMG_J, 5, 0x00080040u);
  smg_line1(&P, smg_e_mts(SMG_SR_EVEC, 5));
  CHECK("seq program ends", run(300));
  CHECK("call ran the subroutine once", K(10) == 1);
  CHECK("call link is the next line", J(31) == after_call);
  CHECK("branch not taken on ne", K(11) == 100);
  CHECK("inverted always never branches", K(12) == 7);
  CHECK("ivbase low bits read 0", S.sr[SMG_SR_IVBASE] == 0x7FFFFFF0u);
  CHECK("status reserved bits read 0", J(6) == 0xFF03u);
  CHECK("core id", J(7) == 3);

  // nested zero-overhead loops: inner 3, outer 4, plus an outer loop sharing its end line
  prog(1);
  int e0 = smg_new_label(&P), e1 = smg_new_label(&P), e2 = smg_new_label(&P), e3 = smg_new_label(&P);
  kconst(SMG_K, 1, 0);
  kconst(SMG_K, 2, 0);
  kconst(SMG_K, 3, 0);
  smg_align16(&P);
  smg_line1(&P, smg_e_nop());
  smg_line1(&P, smg_e_nop());
  smg_line1(&P, smg_e_nop());
  smg_emit_loop(&P, 0, 0, 4, e0);
  smg_endl(&P);
  smg_line1(&P, smg_e_agui(SMG_K, SMG_A_ADD, 2, 2, 1));
  smg_emit_loop(&P, 1, 0, 3, e1);
  smg_endl(&P);
  smg_line1(&P, smg_e_agui(SMG_K, SMG_A_ADD, 1, 1, 1));
  smg_bind_last(&P, e1);
  smg_line1(&P, smg_e_nop());
  smg_bind_last(&P, e0);
  kconst(SMG_J, 9, 0);
  smg_emit_loop(&P, 0, 1, 9, e2);
  smg_endl(&P);
  smg_emit_loop(&P, 1, 0, 2, e3);
  smg_endl(&P);
  smg_line1(&P, smg_e_agui(SMG_K, SMG_A_ADD, 3, 3, 1));
  smg_bind_last(&P, e2);
  smg_bind_last(&P, e3);
  CHECK("loop program ends", run(400));
  CHECK("inner body ran 12 times", K(1) == 12);
  CHECK("outer body ran 4 times", K(2) == 4);
  CHECK("count 0 from a register runs once, shared end line", K(3) == 2);
  CHECK("loop counters end at 0", S.sr[SMG_SR_LC0] == 0 && S.sr[SMG_SR_LC1] == 0);
}

static void test_irq(void) {
  smg_state_t *s = calloc(1, sizeof(smg_state_t));
  int level;
  uint32_t vec;
  smg_reset(s, SMG_BOOT_PC, 1, 1);
  s->pc = 0x80600u;
  s->sr[SMG_SR_IEN0] = 1u << 5;
  s->sr[SMG_SR_IPRIO0] = 3u << 20;
  CHECK("irq needs ie", !smg_irq_check(s, 5, &level, &vec));
  s->sr[SMG_SR_STATUS] = 1;
  CHECK("irq qualifies", smg_irq_check(s, 5, &level, &vec) && level == 3 && vec == 0x80150u);
  CHECK("disabled source does not", !smg_irq_check(s, 6, &level, &vec));
  smg_irq_enter(s, 5, 3);
  CHECK("entry saves reti and sets act", s->sr[SMG_SR_RETI0 + 3] == 0x80600u && s->sr[SMG_SR_STATUS] == 0x0801u &&
                                             s->pc == 0x80150u);
  CHECK("same priority does not nest", !smg_irq_check(s, 5, &level, &vec));
  s->sr[SMG_SR_IEN0] |= 1u << 1;
  s->sr[SMG_SR_IPRIO0] |= 4u << 4;
  CHECK("higher priority nests", smg_irq_check(s, 1, &level, &vec) && level == 4);
  s->sr[SMG_SR_STATUS] |= 2;
  CHECK("no interrupt in the exception handler", !smg_irq_check(s, 1, &level, &vec));
  smg_free(s);
  free(s);
}

static void test_immx_and_loops(void) {
  prog(1);
  int fwd = smg_new_label(&P), e0 = smg_new_label(&P), out = smg_new_label(&P);
  for (uint32_t i = 0; i < 16; i++) smg_wr32(&S, 0x8000u + 4u * i, 0x500u + i);
  kconst(SMG_J, 0, 0x8000u - 0x400u);
  smg_line2(&P, smg_e_immx(0x8), smg_e_ld(SMG_J, 1, SMG_RT_X, 1, 0, SMG_AM_OFF, 0x04));
  smg_line2(&P, smg_e_immx(0xFFFFFFF), smg_e_agui(SMG_K, SMG_A_MOV, 4, 0, 0x7FF));
  kconst(SMG_K, 5, 0);
  smg_line2(&P, smg_e_immx(0), smg_e_br(SMG_C_ALWAYS, 0, 3));
  smg_line1(&P, smg_e_agui(SMG_K, SMG_A_MOV, 5, 0, 9));
  smg_line1(&P, smg_e_agui(SMG_K, SMG_A_MOV, 6, 0, 3));
  smg_emit_jump(&P, fwd);
  smg_endl(&P);
  smg_line1(&P, smg_e_agui(SMG_K, SMG_A_MOV, 6, 0, 4));
  smg_bind(&P, fwd);

  // a loop whose end line branches out leaves the counter as it was
  kconst(SMG_K, 7, 0);
  smg_align16(&P);
  smg_line1(&P, smg_e_nop());
  smg_line1(&P, smg_e_nop());
  smg_emit(&P, smg_e_immx(0));
  smg_emit_loop(&P, 0, 0, 5, e0);
  smg_endl(&P);
  smg_line1(&P, smg_e_agui(SMG_K, SMG_A_ADD, 7, 7, 1));
  smg_line1(&P, smg_e_agui(SMG_K, SMG_A_CMP, 0, 7, 2));
  smg_emit_br(&P, SMG_C_KEQ, 0, out);
  smg_bind_last(&P, e0);
  smg_endl(&P);
  smg_bind(&P, out);
  smg_line1(&P, smg_e_mfs(10, SMG_SR_LC0));
  kconst(SMG_J, 11, 0);
  smg_line1(&P, smg_e_mts(SMG_SR_LC0, 11));

  // callr through K, then the link
  int sub = smg_new_label(&P), over = smg_new_label(&P);
  smg_emit_jump(&P, over);
  smg_endl(&P);
  smg_bind(&P, sub);
  smg_line2(&P, smg_e_agui(SMG_K, SMG_A_MOV, 8, 0, 77), smg_e_ret());
  smg_bind(&P, over);
  smg_emit_addr(&P, SMG_K, 9, sub);
  smg_endl(&P);
  smg_line1(&P, smg_e_callr(1, 9));
  CHECK("immx and loop program ends", run(300));
  CHECK("immx extends the halfword offset of a load", X(1) == 0x502u);
  CHECK("immx replaces the sign extension", K(4) == 0xFFFFFFFFu);
  CHECK("immx on a branch offset", K(5) == 0);
  CHECK("jump skips a line", K(6) == 3);
  CHECK("loop body ran until the branch left it", K(7) == 2);
  CHECK("taken branch at the loop end keeps lc", J(10) == 4);
  CHECK("callr through k", K(8) == 77);
  (void)e0;
}

static void test_builds(void) {
  for (int icache = 0; icache < 2; icache++) {
    smg_reset(&S, SMG_BOOT_PC, 0, icache);
    smg_prog_init(&P, SMG_BOOT_PC);
    int main_label = smg_new_label(&P);
    smg_gen_frame(&P, main_label);
    smg_bind(&P, main_label);
    smg_line1(&P, smg_e_mfs(7, SMG_SR_CORE_ID));
    fault_line_begin();
    uint32_t slot = smg_here(&P);
    smg_line1(&P, smg_e_mac(1, SMG_FADD, 0, 0, 0, 0));
    fault_line_end(slot);
    kconst(SMG_J, 5, icache ? 0xE0000000u : SMG_EXT_CODE);
    smg_line1(&P, smg_e_jumpr(0, 5));
    run(20);
    const smg_rec_t *e0 = first_exc(0), *e1 = first_exc(1);
    CHECK("core id of the build", J(7) == (icache ? 2u : 0u));
    CHECK("fp opcode illegal without fp", e0 && e0->cause == SMG_EXC_ILLEGAL && e0->pc == slot);
    CHECK(icache ? "fetch from the error region faults" : "fetch outside the tcm faults without the cache",
          e1 && e1->cause == SMG_EXC_FETCH && e1->pc == e1->fault_addr &&
              e1->pc == (icache ? 0xE0000000u : SMG_EXT_CODE));
  }
}

static void test_record_rules(void) {
  smg_rec_t seen, exp;
  smg_info_t in;
  char msg[512];
  prog(1);
  smg_line1(&P, smg_e_mfs(5, SMG_SR_CYCLE_LO));
  kconst(SMG_J, 6, 0x2000u);
  smg_line1(&P, smg_e_ld(SMG_J, 1, SMG_RT_X, 3, 6, SMG_AM_POST, 2));
  smg_line1(&P, smg_e_idle());
  smg_gen_end(&P);
  smg_prog_finish(&P);
  smg_gen_load(&S, &P);
  smg_prog_free(&P);
  while (S.pc != SMG_MAIN_PC) smg_step(&S, NULL, &exp, &in);

  // mfs of a volatile register takes its value from the record
  memset(&seen, 0, sizeof(seen));
  seen.kind = SMG_REC_COMMIT;
  seen.pc = S.pc;
  seen.next_pc = S.pc + 4;
  seen.count = 1;
  seen.nwr = 1;
  seen.wr[0].file = SMG_RF_J;
  seen.wr[0].index = 5;
  seen.wr[0].count = 1;
  seen.wr[0].data[0] = 0x12345u;
  smg_step(&S, &seen, &exp, &in);
  CHECK("volatile mfs value from the record", smg_compare(&exp, &seen, msg, sizeof(msg)) == 0 && J(5) == 0x12345u);
  smg_step(&S, NULL, &exp, &in);

  // a watchpoint fault is predicted from the watchpoint settings
  smg_state_t *keep = calloc(1, sizeof(smg_state_t));
  smg_copy(keep, &S);
  memset(&seen, 0, sizeof(seen));
  seen.kind = SMG_REC_EXCEPTION;
  seen.pc = S.pc;
  seen.next_pc = SMG_EVEC_PC;
  seen.cause = SMG_EXC_WATCH;
  seen.detail = 0;
  seen.fault_addr = 0x2000u;
  smg_step(&S, &seen, &exp, &in);
  CHECK("watch fault with no watchpoint set is refused", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
  smg_copy(&S, keep);
  S.watch.lo[1] = 0x2003u;
  S.watch.hi[1] = 0x2010u;
  S.watch.ctrl = 0x30u;
  smg_step(&S, &seen, &exp, &in);
  CHECK("watch fault on the last byte of a load", smg_compare(&exp, &seen, msg, sizeof(msg)) == 0 &&
                                                      J(6) == 0x2000u && S.sr[SMG_SR_EPC] == seen.pc);
  smg_copy(&S, keep);
  S.watch.lo[0] = 0x2000u;
  S.watch.hi[0] = 0x2000u;
  S.watch.ctrl = 0x5u;
  smg_step(&S, &seen, &exp, &in);
  CHECK("store-only watchpoint ignores a load", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
  smg_copy(&S, keep);
  S.watch.lo[0] = 0x1FF0u;
  S.watch.hi[0] = 0x2000u;
  S.watch.ctrl = 0xBu;
  smg_step(&S, NULL, &exp, &in);
  CHECK("halt-mode watchpoint commits the line and asks for a halt", exp.kind == SMG_REC_COMMIT && in.watch_halt);
  smg_copy(&S, keep);
  S.watch.ctrl = 0x3u;
  seen.fault_addr = 0x2004u;
  smg_step(&S, &seen, &exp, &in);
  CHECK("watch fault at another address is refused", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
  smg_copy(&S, keep);
  smg_step(&S, NULL, &exp, &in);
  smg_step(&S, NULL, &exp, &in);
  CHECK("idle line commits and waits", S.idle == 1);

  // a changed store or accumulator is a mismatch
  memset(&exp, 0, sizeof(exp));
  exp.kind = SMG_REC_COMMIT;
  exp.st[1].valid = 1;
  exp.st[1].count = 2;
  exp.st[1].data[1] = 5;
  seen = exp;
  seen.st[1].data[1] = 6;
  CHECK("store data compared", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
  seen = exp;
  seen.st[1].data[2] = 6;
  CHECK("store words past count ignored", smg_compare(&exp, &seen, msg, sizeof(msg)) == 0);
  seen = exp;
  seen.acc[0].mask = 1;
  CHECK("accumulator mask compared", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
  seen = exp;
  seen.nwr = 2;
  seen.wr[0].file = SMG_RF_SYS;
  seen.wr[0].index = SMG_SR_FPSR;
  seen.wr[0].count = 1;
  seen.wr[1] = seen.wr[0];
  CHECK("extra register write caught", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
  exp.nwr = 1;
  exp.wr[0] = seen.wr[0];
  CHECK("a write listed twice with one value is accepted", smg_compare(&exp, &seen, msg, sizeof(msg)) == 0);
  seen.wr[1].data[0] = 1;
  CHECK("a write listed twice with two values is caught", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
  smg_free(keep);
  free(keep);
}

/* replays a generated program through the DPI layer from the model's own records */
static int replay(const char *test, int seed, int fpu, int icache, int corrupt, int irq_every, int blocks) {
  static smg_state_t ref;
  smg_gen_stats_t gs;
  smg_rec_t r;
  smg_info_t in;
  int bad = 0;
  smg_dpi_blocks(blocks);
  if (smg_dpi_init(test, seed, fpu, icache)) return -1;
  memset(&ref, 0, sizeof(ref));
  smg_set_blocks(&ref, blocks);
  smg_set_dcache(&ref, 1, SMG_DCACHE_SETS, SMG_DEVICE_BASE);
  smg_reset(&ref, SMG_BOOT_PC, fpu, icache);
  smg_kernel_t k;
  if (!strncmp(test, "random", 6))
    smg_gen_random(&ref, (uint32_t)seed, !strcmp(test, "random_long") ? 12000 : 2000, fpu, icache,
                   !strcmp(test, "random_irq"), &gs);
  else if (!strcmp(test, "fir_fp32"))
    smg_fir_fp32_build(&ref, (uint32_t)seed, &k);
  else if (!strcmp(test, "fft256"))
    smg_fft256_build(&ref, (uint32_t)seed, &k);
  else
    smg_fir_q15_build(&ref, (uint32_t)seed, &k);
  for (uint32_t a = 0; a < SMG_PTCM_SIZE; a += 4)
    if (smg_dpi_tcm_word(a) != smg_rd32(&ref, SMG_PTCM_BASE + a)) return -2;
  for (long n = 0; n < 400000 && !smg_dpi_done(); n++) {
    if (ref.idle || (irq_every && n % irq_every == irq_every - 1)) {
      int taken = 0;
      int level;
      uint32_t vec;
      for (int src = 0; src < 64; src++)
        if (smg_irq_check(&ref, src, &level, &vec) && !ref.halted) {
          smg_dpi_rec_begin(n, SMG_REC_INTERRUPT, ref.pc, vec, 0, 0, 0, 0, src, level);
          bad += smg_dpi_rec_end() != 0;
          smg_irq_enter(&ref, src, level);
          taken = 1;
          break;
        }
      if (ref.idle && !taken) return -3;
    }
    smg_step(&ref, NULL, &r, &in);
    for (int k = 0; k < in.nbus; k++) smg_dpi_bus(in.bus[k].write, in.bus[k].addr, in.bus[k].size, n);
    if (corrupt && n >= corrupt && r.kind == SMG_REC_COMMIT && r.nwr) {
      r.wr[0].data[0] ^= 0x10;
      corrupt = -1;
    }
    smg_dpi_rec_begin(n, r.kind, r.pc, r.next_pc, r.count, r.cause, r.detail, r.fault_addr, 0, 0);
    for (int i = 0; i < r.nwr; i++) smg_dpi_rec_wr(r.wr[i].file, r.wr[i].kbank, r.wr[i].index, r.wr[i].count, r.wr[i].data);
    for (int b = 0; b < SMG_BLOCKS_MAX; b++)
      if (r.acc[b].mask) {
        svBitVecVal v[10] = {0};
        for (int i = 0; i < 8; i++)
          for (int k = 0; k < 40; k++)
            if ((r.acc[b].data[i] >> k) & 1) v[(40 * i + k) / 32] |= 1u << ((40 * i + k) % 32);
        smg_dpi_rec_acc(b, r.acc[b].mask, v);
      }
    for (int p = 0; p < 2; p++)
      if (r.st[p].valid) smg_dpi_rec_st(p, r.st[p].addr, r.st[p].count, r.st[p].data, r.st[p].uncached);
    bad += smg_dpi_rec_end() != 0;
    if (corrupt < 0 && bad) break;
  }
  smg_free(&ref);
  return bad;
}

static void test_dpi(void) {
  CHECK("replay random seed 1", replay("random", 1, 1, 1, 0, 0, 2) == 0 && smg_dpi_done() == 1);
  double ops[3] = {0, 0, 0};
  int counted = smg_dpi_result("fma_ops", &ops[0]) == 0 && smg_dpi_result("hfma_ops", &ops[1]) == 0 &&
                smg_dpi_result("mac_ops", &ops[2]) == 0;
  CHECK("model counts of the replay", counted && ops[0] > 0 && ops[1] > 0 && ops[2] > 0);
  CHECK("replay random without fpu", replay("random", 2, 0, 1, 0, 0, 2) == 0 && smg_dpi_done() == 1);
  CHECK("replay random without fpu and cache", replay("random", 3, 0, 0, 0, 0, 2) == 0 && smg_dpi_done() == 1);
  CHECK("replay random_irq with interrupts", replay("random_irq", 4, 1, 1, 0, 37, 2) == 0 && smg_dpi_done() == 1);
  printf("a deliberately corrupted record follows\n");
  CHECK("a corrupted record is caught", replay("random", 5, 1, 1, 300, 0, 2) > 0);
  double v = 0;
  CHECK("replay fir_q15", replay("fir_q15", 1, 1, 1, 0, 0, 2) == 0 && smg_dpi_done() == 1);
  CHECK("fir_q15 exact", smg_dpi_result("fir_exact_mismatches", &v) == 0 && v == 0);
  CHECK("fir_q15 within half an lsb", smg_dpi_result("fir_max_err_lsb", &v) == 0 && v <= 0.5);
  CHECK("replay fir_fp32", replay("fir_fp32", 1, 1, 1, 0, 0, 2) == 0 && smg_dpi_done() == 1);
  double bound = 0;
  CHECK("fir_fp32 within its bound", smg_dpi_result("fir_max_rel_err", &v) == 0 &&
                                         smg_dpi_result("fir_bound", &bound) == 0 && v <= bound);
  double worst = 0;
  int fft_ok = 1;
  for (int seed = 1; seed <= 8; seed++) {
    double exact = 1;
    fft_ok &= replay("fft256", seed, 1, 1, 0, 0, 2) == 0 && smg_dpi_done() == 1;
    fft_ok &= smg_dpi_result("fft_exact_mismatches", &exact) == 0 && exact == 0;
    fft_ok &= smg_dpi_result("fft_rel_err", &v) == 0 && smg_dpi_result("fft_bound", &bound) == 0 && v <= bound;
    if (v > worst) worst = v;
  }
  printf("fft256: largest relative error over 8 seeds %.3e, bound %.3e\n", worst, bound);
  CHECK("fft256 over 8 seeds matches the same algorithm in C and stays within its bound", fft_ok);
  CHECK("fft256 refused without fpu", smg_dpi_init("fft256", 1, 0, 1) != 0);
  CHECK("unknown test refused", smg_dpi_init("nonsense", 1, 1, 1) != 0);
  CHECK("fir_fp32 refused without fpu", smg_dpi_init("fir_fp32", 1, 0, 1) != 0);

  // an interrupt that does not qualify, and a line while idle, are mismatches
  CHECK("smoke builds", smg_dpi_init("smoke", 9, 1, 1) == 0);
  smg_dpi_rec_begin(0, SMG_REC_INTERRUPT, SMG_BOOT_PC, SMG_IVEC_PC, 0, 0, 0, 0, 0, 0);
  CHECK("interrupt with status.ie clear is refused", smg_dpi_rec_end() != 0);
  smg_dpi_rec_begin(0, SMG_REC_HALT, SMG_BOOT_PC, 0, 0, 0, 0, 0, 0, 0);
  CHECK("halt with no cause refused", smg_dpi_rec_end() != 0);
  CHECK("halt request written", smg_dpi_dbg_access(1, 0x000, 1, 0, 0, 0, 1) == 0);
  smg_dpi_rec_begin(0, SMG_REC_HALT, SMG_BOOT_PC, 0, 0, 0, 0, 0, 0, 0);
  CHECK("requested halt at the next line accepted", smg_dpi_rec_end() == 0);
  CHECK("halt reason read", smg_dpi_dbg_access(0, 0x004, 0, 0x3, 0, 0, 1) == 0);
  CHECK("wrong halt reason refused", smg_dpi_dbg_access(0, 0x004, 0, 0x7, 0, 0, 1) != 0);
  CHECK("DPC read", smg_dpi_dbg_access(0, 0x008, 0, SMG_BOOT_PC, 0, 0, 1) == 0);
  CHECK("register select", smg_dpi_dbg_access(1, 0x050, 0x0502, 0, 0, 0, 1) == 0);
  CHECK("register write while halted", smg_dpi_dbg_access(1, 0x054, 0xCAFE0001u, 0, 0, 0, 1) == 0);
  CHECK("register read back", smg_dpi_dbg_access(0, 0x054, 0, 0xCAFE0001u, 0, 0, 1) == 0);
  CHECK("wrong register value refused", smg_dpi_dbg_access(0, 0x054, 0, 0xCAFE0000u, 0, 0, 1) != 0);
  CHECK("memory read of the error region faults", smg_dpi_dbg_access(1, 0x060, 0xE0000000u, 0, 0, 0, 1) == 0 &&
                                                      (smg_dpi_bus(0, 0xE0000000u, 2, 0), 1) &&
                                                      smg_dpi_dbg_access(0, 0x064, 0, 0, 1, 0, 1) == 0);
  CHECK("memory read made on the bus", smg_dpi_dbg_access(0, 0x064, 0, 0, 1, 0, 1) != 0);
  CHECK("unlisted offset faults", smg_dpi_dbg_access(0, 0x044, 0, 0, 0, 0, 1) != 0);
  CHECK("HFMA_OPS is the last perf slot", smg_dpi_dbg_access(0, 0x0AC, 0, 0, 0, 0, 1) == 0 &&
                                             smg_dpi_dbg_access(0, 0x0B0, 0, 0, 0, 0, 1) != 0);
  CHECK("breakpoint at the boot line", smg_dpi_dbg_access(1, 0x010, SMG_BOOT_PC, 0, 0, 0, 1) == 0 &&
                                           smg_dpi_dbg_access(1, 0x020, 1, 0, 0, 0, 1) == 0);
  CHECK("resume", smg_dpi_dbg_access(1, 0x000, 2, 0, 0, 0, 1) == 0);
  CHECK("register read while running faults", smg_dpi_dbg_access(0, 0x054, 0, 0, 1, 0, 1) == 0);
  smg_dpi_rec_begin(0, SMG_REC_COMMIT, SMG_BOOT_PC + 4, 0, 1, 0, 0, 0, 0, 0);
  CHECK("line at the wrong pc refused", smg_dpi_rec_end() != 0);
}

static void test_generator(void) {
  static smg_state_t a, b, s;
  smg_gen_stats_t st, st2, total;
  long hfp_lines = 0;
  unsigned hfp_flags = 0;
  memset(&total, 0, sizeof(total));
  CHECK("generator builds", smg_gen_random(&a, 7, 2000, 1, 1, 0, &st) == 0);
  CHECK("generator repeats from its seed", smg_gen_random(&b, 7, 2000, 1, 1, 0, &st2) == 0 &&
                                               !memcmp(a.ptcm, b.ptcm, SMG_PTCM_SIZE) && !memcmp(a.dmem, b.dmem, SMG_DMEM_SIZE));
  for (int seed = 1; seed <= 40; seed++) {
    int fpu = seed % 3 != 0, ic = seed % 4 != 0, irq = seed % 5 == 0;
    int rc = smg_gen_random(&a, (uint32_t)seed, 2000, fpu, ic, irq, &st);
    smg_copy(&s, &a);
    int ended = 0;
    smg_rec_t r;
    smg_info_t in;
    for (int n = 0; n < 200000 && !ended && !s.halted; n++) {
      uint32_t pc = s.pc;
      smg_step(&s, NULL, &r, &in);
      ended = r.kind == SMG_REC_COMMIT && r.next_pc == pc && in.count == 1 && (in.words[0] & 0x7FFFFFFFu) == 0x01000000u;
      int hfp = 0;
      for (int i = 0; i < in.count; i++) hfp |= ((in.words[i] >> 28) & 7) == 6;
      if (hfp && r.kind == SMG_REC_COMMIT) {
        hfp_lines++;
        hfp_flags |= (unsigned)in.fp_flags;
      }
    }
    char name[64];
    snprintf(name, sizeof(name), "random program seed %d ends with the pass word", seed);
    CHECK(name, rc == 0 && ended && smg_rd32(&s, SMG_RESULT_ADDR) == SMG_PASS_WORD);
    for (int i = 0; i < SMG_COV_NUM; i++) total.cov[i] += st.cov[i];
  }
  printf("generator coverage over 40 programs:");
  for (int i = 0; i < SMG_COV_NUM; i++) printf("%s%s=%ld", i % 8 ? " " : "\n  ", smg_gen_cov_name(i), total.cov[i]);
  printf("\n");
  for (int i = 0; i < SMG_COV_B4; i++)
    if (i != SMG_COV_RETRY) CHECK(smg_gen_cov_name(i), total.cov[i] > 0);
  long b4 = 0;
  for (int i = SMG_COV_B4; i < SMG_COV_NUM; i++) b4 += total.cov[i];
  CHECK("two-block programs hold none of the four-block points", b4 == 0);
  printf("class 6 lines committed: %ld, flags raised %02x\n", hfp_lines, hfp_flags);
  CHECK("committed class 6 lines raise nx, uf, of and nv", hfp_lines > 1000 &&
                                                               hfp_flags == (SMG_FP_NX | SMG_FP_UF | SMG_FP_OF | SMG_FP_NV));
  smg_free(&a);
  smg_free(&b);
  smg_free(&s);
}

/* FP32 vectors written by gen_fp_vectors.py */
static void test_fp_vectors(const char *path) {
  FILE *f = fopen(path, "r");
  CHECK("fp vector file opens", f != NULL);
  if (!f) return;
  char line[256], op[16];
  int rm, n = 0, bad = 0;
  unsigned a, b, c, r, fl;
  while (fgets(line, sizeof(line), f)) {
    if (line[0] == '#') continue;
    if (sscanf(line, "%15s %d %x %x %x %x %x", op, &rm, &a, &b, &c, &r, &fl) != 7) continue;
    unsigned got, gfl = 0;
    if (!strcmp(op, "add"))
      got = smg_fp_add(a, b, rm, &gfl);
    else if (!strcmp(op, "sub"))
      got = smg_fp_add(a, b ^ 0x80000000u, rm, &gfl);
    else if (!strcmp(op, "mul"))
      got = smg_fp_mul(a, b, rm, &gfl);
    else if (!strcmp(op, "fma"))
      got = smg_fp_fma(a, b, c, rm, &gfl);
    else if (!strcmp(op, "fms"))
      got = smg_fp_fma(a ^ 0x80000000u, b, c, rm, &gfl);
    else if (!strcmp(op, "fnma"))
      got = smg_fp_fma(a ^ 0x80000000u, b, c ^ 0x80000000u, rm, &gfl);
    else if (!strcmp(op, "fnms"))
      got = smg_fp_fma(a, b, c ^ 0x80000000u, rm, &gfl);
    else if (!strcmp(op, "min"))
      got = smg_fp_min(a, b, &gfl);
    else if (!strcmp(op, "max"))
      got = smg_fp_max(a, b, &gfl);
    else if (!strcmp(op, "cmp"))
      got = (unsigned)smg_fp_cmp(a, b, &gfl);
    else if (!strcmp(op, "ftoi"))
      got = smg_fp_to_int(a, 0, rm, &gfl);
    else if (!strcmp(op, "ftoq"))
      got = smg_fp_to_int(a, 31, rm, &gfl);
    else if (!strcmp(op, "itof"))
      got = smg_fp_from_int(a, 0, rm, &gfl);
    else
      got = smg_fp_from_int(a, -31, rm, &gfl);
    n++;
    if (got != r || gfl != fl) {
      if (bad < 10) printf("fp vector: %s   got %08x %02x\n", line, got, gfl);
      bad++;
    }
  }
  fclose(f);
  printf("%d fp vectors, %d wrong\n", n, bad);
  CHECK("fp vectors present", n > 1000);
  CHECK("fp vectors match", bad == 0);
}

/* writes samples, taps and outputs of both FIR kernels for the NumPy check */
static void dump_kernels(const char *dir) {
  static smg_state_t img, s;
  smg_kernel_t k;
  for (int q = 0; q < 2; q++) {
    smg_reset(&img, SMG_BOOT_PC, 1, 1);
    int rc = q ? smg_fir_q15_build(&img, 1, &k) : smg_fir_fp32_build(&img, 1, &k);
    smg_copy(&s, &img);
    smg_rec_t r;
    smg_info_t in;
    long lines = 0;
    int ended = 0;
    while (!ended && lines < 100000) {
      uint32_t pc = s.pc;
      smg_step(&s, NULL, &r, &in);
      lines++;
      ended = r.kind == SMG_REC_COMMIT && r.next_pc == pc && in.count == 1;
    }
    CHECK(q ? "fir_q15 runs" : "fir_fp32 runs", rc == 0 && ended && smg_rd32(&s, SMG_RESULT_ADDR) == SMG_PASS_WORD);
    printf("%s: %ld lines, %ld multiply-adds, %.1f%% of peak at one line per cycle\n", q ? "fir_q15" : "fir_fp32",
           lines, k.useful_ops, 100.0 * (double)k.useful_ops / ((double)k.peak_per_cycle * (double)lines));
    char path[512];
    snprintf(path, sizeof(path), "%s/%s.txt", dir, q ? "fir_q15" : "fir_fp32");
    FILE *f = fopen(path, "w");
    if (!f) {
      CHECK("kernel dump opens", 0);
      continue;
    }
    fprintf(f, "# generated by test_model from the reference model run\n");
    fprintf(f, "%s %d %d\n", q ? "q15" : "fp32", k.taps, k.samples);
    for (int t = 0; t < k.taps; t++) fprintf(f, "h %08x\n", smg_rd32(&s, k.h_addr + 4u * (uint32_t)t));
    int word = q ? 2 : 4;
    for (int i = 0; i < k.samples + k.taps - 1; i++) {
      uint32_t a = k.x_addr + (uint32_t)(word * i);
      fprintf(f, "x %08x\n", q ? (smg_rd32(&s, a & ~3u) >> (8 * (a & 2))) & 0xFFFF : smg_rd32(&s, a));
    }
    for (int i = 0; i < k.samples; i++) {
      uint32_t a = k.y_addr + (uint32_t)(word * i);
      fprintf(f, "y %08x\n", q ? (smg_rd32(&s, a & ~3u) >> (8 * (a & 2))) & 0xFFFF : smg_rd32(&s, a));
    }
    fclose(f);
  }
  smg_free(&img);
  smg_free(&s);
}

/* writes the FFT input and output for the NumPy check */
static void dump_fft(const char *dir) {
  static smg_state_t img, s;
  smg_kernel_t k;
  smg_reset(&img, SMG_BOOT_PC, 1, 1);
  int rc = smg_fft256_build(&img, 1, &k);
  smg_copy(&s, &img);
  smg_rec_t r;
  smg_info_t in;
  long lines = 0;
  int ended = 0;
  while (!ended && lines < 100000) {
    uint32_t pc = s.pc;
    smg_step(&s, NULL, &r, &in);
    lines++;
    ended = r.kind == SMG_REC_COMMIT && r.next_pc == pc && in.count == 1;
  }
  CHECK("fft256 runs", rc == 0 && ended && smg_rd32(&s, SMG_RESULT_ADDR) == SMG_PASS_WORD);
  printf("fft256: %ld lines, %ld multiply-adds, %.1f%% of peak at one line per cycle\n", lines, k.useful_ops,
         100.0 * (double)k.useful_ops / ((double)k.peak_per_cycle * (double)lines));
  char path[512];
  snprintf(path, sizeof(path), "%s/fft256.txt", dir);
  FILE *f = fopen(path, "w");
  if (!f) {
    CHECK("fft dump opens", 0);
    return;
  }
  fprintf(f, "# generated by test_model from the reference model run\n");
  fprintf(f, "fft %d\n", k.samples);
  for (int i = 0; i < k.samples; i++) {
    uint32_t a = k.x_addr + 4u * (uint32_t)i;
    fprintf(f, "x %08x %08x\n", smg_rd32(&s, a), smg_rd32(&s, a + k.imag_offset));
  }
  for (int i = 0; i < k.samples; i++) {
    uint32_t a = k.y_addr + 4u * (uint32_t)i;
    fprintf(f, "y %08x %08x\n", smg_rd32(&s, a), smg_rd32(&s, a + k.imag_offset));
  }
  fclose(f);
  smg_free(&img);
  smg_free(&s);
}

/* code rewritten in external memory is fetched as it was at the last ICCTL invalidate */
static void icctl_program(int invalidate, int *undefined, int *icctl_recs) {
  const uint32_t routine = SMG_EXT_CODE + 0x3000u;
  smg_prog_t x, y;
  prog(0);
  smg_prog_init(&x, routine);
  smg_line1(&x, smg_e_agui(SMG_J, SMG_A_ADD, 10, 10, 1));
  smg_line1(&x, smg_e_ret());
  smg_prog_init(&y, routine);
  smg_line1(&y, smg_e_agui(SMG_J, SMG_A_ADD, 10, 10, 5));
  smg_line1(&y, smg_e_ret());
  smg_prog_finish(&x);
  smg_prog_finish(&y);
  kconst(SMG_J, 10, 0);
  kconst(SMG_J, 7, routine);
  kconst(SMG_J, 11, y.words[0]);
  smg_line1(&P, smg_e_callr(0, 7));
  smg_line1(&P, smg_e_st(SMG_J, 1, SMG_RT_J, 11, 7, SMG_AM_OFF, 0));
  if (invalidate) {
    kconst(SMG_J, 12, SMG_ICCTL_INV | 0xFFFF0000u);
    smg_line1(&P, smg_e_mts(SMG_SR_ICCTL, 12));
  }
  smg_line1(&P, smg_e_callr(0, 7));
  smg_gen_end(&P);
  smg_prog_finish(&P);
  smg_gen_load(&S, &P);
  smg_gen_load(&S, &x);
  smg_prog_free(&P);
  smg_prog_free(&x);
  smg_prog_free(&y);
  smg_icache_invalidate(&S);
  *undefined = 0;
  *icctl_recs = 0;
  for (int n = 0; n < 200; n++) {
    smg_rec_t r;
    smg_info_t in;
    uint32_t pc = S.pc;
    smg_step(&S, NULL, &r, &in);
    *undefined += S.fetch_undefined;
    for (int e = 0; e < r.nwr; e++)
      if (r.wr[e].file == SMG_RF_SYS && r.wr[e].index == SMG_SR_ICCTL) *icctl_recs += (int)r.wr[e].data[0];
    if (r.kind != SMG_REC_COMMIT || (r.next_pc == pc && in.count == 1)) break;
  }
}

static void set_sr_line(int sysreg, uint32_t v) {
  kconst(SMG_J, 26, v);
  smg_line1(&P, smg_e_mts(sysreg, 26));
}

static void fault_slot(uint32_t a, uint32_t b) {
  fault_line_begin();
  uint32_t start = smg_here(&P);
  smg_line2(&P, a, b);
  fault_line_end(start);
}

/* the code over every single and double flip of random words and of 0 and 0xFFFFFFFF */
static void test_ecc_code(void) {
  uint32_t words[10] = {0, 0xFFFFFFFFu};
  uint32_t seed = 12345;
  int bad_single = 0, bad_double = 0, correctable = 0;
  for (int i = 2; i < 10; i++) {
    seed = seed * 1103515245u + 12345u;
    words[i] = seed ^ (seed << 13);
  }
  CHECK("ecc: code of 0 is 0", smg_ecc_encode(0) == 0);
  CHECK("ecc: code of all ones is 0x60", smg_ecc_encode(0xFFFFFFFFu) == 0x60);
  for (int k = 0; k < 10; k++) {
    uint32_t d = words[k];
    uint8_t c = smg_ecc_encode(d);
    for (int a = 0; a < 39; a++) {
      uint32_t fd = a < 32 ? 1u << a : 0u;
      uint8_t fc = a < 32 ? 0 : (uint8_t)(1u << (a - 32));
      uint32_t out;
      uint8_t chk, syn;
      int cls = smg_ecc_decode(1, d ^ fd, c ^ fc, &out, &chk, &syn);
      if (cls != SMG_ECC_CE || out != d || chk != c) bad_single++;
      if (smg_ecc_decode(0, d ^ fd, c ^ fc, &out, &chk, &syn) != SMG_ECC_CLEAN || out != (d ^ fd)) bad_single++;
      for (int b = a + 1; b < 39; b++) {
        uint32_t gd = fd ^ (b < 32 ? 1u << b : 0u);
        uint8_t gc = fc ^ (b < 32 ? 0 : (uint8_t)(1u << (b - 32)));
        if (smg_ecc_decode(1, d ^ gd, c ^ gc, &out, &chk, &syn) != SMG_ECC_UE || out != (d ^ gd)) bad_double++;
      }
    }
  }
  CHECK("ecc: every single flip corrected", bad_single == 0);
  CHECK("ecc: every double flip uncorrectable, data as stored", bad_double == 0);
  for (int syn = 0; syn < 128; syn++) {
    uint32_t out;
    uint8_t chk, sy;
    if (smg_ecc_decode(1, 0, (uint8_t)syn, &out, &chk, &sy) != SMG_ECC_UE) correctable++;
  }
  CHECK("ecc: 40 of the 128 syndromes are clean or correctable", correctable == 40);
}

/* loads through the code: CE corrected, UE raises MEMERR with the lowest bad word, EN clear */
static void test_ecc_loads(void) {
  prog(1);
  for (uint32_t i = 0; i < 16; i++) smg_wr32(&S, 0x2000u + 4u * i, 0x5000u + i);
  set_sr_line(SMG_SR_ECCCTL, 0x401u);
  kconst(SMG_J, 0, 0x2000u);
  kconst(SMG_K, 0, 0x2020u);
  smg_line1(&P, smg_e_ld(SMG_J, 4, SMG_RT_X, 0, 0, SMG_AM_OFF, 0));
  fault_slot(smg_e_ld(SMG_K, 8, SMG_RT_Y, 0, 0, SMG_AM_OFF, 0), smg_e_st(SMG_J, 1, SMG_RT_X, 0, 0, SMG_AM_OFF, 8));
  set_sr_line(SMG_SR_ECCCTL, 0u);
  smg_line1(&P, smg_e_ld(SMG_J, 4, SMG_RT_X, 8, 0, SMG_AM_OFF, 0));
  smg_line1(&P, smg_e_ld(SMG_K, 8, SMG_RT_Y, 8, 0, SMG_AM_OFF, 0));
  smg_ecc_flip(&S, 0x2004u, 7);
  smg_ecc_flip(&S, 0x2008u, 35);
  smg_ecc_flip(&S, 0x202Cu, 3);
  smg_ecc_flip(&S, 0x202Cu, 33);
  smg_ecc_flip(&S, 0x2038u, 0);
  smg_ecc_flip(&S, 0x2038u, 1);
  CHECK("ecc program ends", run(400));
  CHECK("ecc: CE in data and check bits corrected", X(1) == 0x5001u && X(2) == 0x5002u);
  int at = -1;
  for (int i = 0; i < nrec; i++)
    if (recs[i].kind == SMG_REC_EXCEPTION && at < 0) at = i;
  CHECK("ecc: UE raises MEMERR", at >= 0 && recs[at].cause == SMG_EXC_MEMERR);
  CHECK("ecc: detail is the port and EADDR the lowest bad word",
        at >= 0 && recs[at].detail == 1 && recs[at].fault_addr == 0x202Cu);
  CHECK("ecc: the store of the faulting line is dropped", smg_rd32(&S, 0x2010u) == 0x5004u);
  CHECK("ecc: with EN clear the stored data", X(9) == (0x5001u ^ 0x80u) && X(10) == 0x5002u);
  CHECK("ecc: with EN clear no fault", Y(11) == (0x500Bu ^ 0x8u) && Y(14) == (0x500Eu ^ 0x3u));
  CHECK("ecc: certain counts", S.ecc.ce_lo == 1 && S.ecc.ue_lo == 1 && S.ecc.ce_hi == 1 && S.ecc.ue_hi == 1);
  CHECK("ecc: ECCADDR logs the first event", S.ecc.addr_known && S.ecc.addr == (0x2004u | ((uint32_t)smg_ecc_encode(0x80u) << 18)));
  CHECK("ecc: a CE row may be repaired", (smg_ecc_mask(&S, 0x2004u) & SMG_FLIP_MAYBE) != 0);
  CHECK("ecc: ECCCTL keeps ILOG within 4 to 16", S.sr[SMG_SR_ECCCTL] == 0x400u);
  smg_wr32(&S, 0x202Cu, 1);
  CHECK("ecc: a write clears the flips", smg_ecc_mask(&S, 0x202Cu) == 0);
}

static void test_icctl(void) {
  int undefined, recs;
  icctl_program(1, &undefined, &recs);
  CHECK("icctl: the routine runs its new code after the invalidate", J(10) == 6u);
  CHECK("icctl: no fetch of changed code", undefined == 0);
  CHECK("icctl: the MTS is listed with the INV bit", recs == 1);
  CHECK("icctl: reads as 0", S.sr[SMG_SR_ICCTL] == 0);
  icctl_program(0, &undefined, &recs);
  CHECK("icctl: without an invalidate the fetch of changed code is flagged", undefined > 0);
  CHECK("icctl: and returns the code of the last invalidate", J(10) == 2u);
}

/* four-block build */

#define Z(i) S.cb[2][i]
#define W(i) S.cb[3][i]

static void prog4(void) { prog_build(4, 1); }

/* a line of a pair prefix and n words; f[i] is the pair field of w[i] */
static void pline(int n, const uint32_t *w, const int *f) { smg_line_pair(&P, n, w, f); }

static void pline1(uint32_t a, int fa) { pline(1, &a, &fa); }

static void pline2(uint32_t a, int fa, uint32_t b, int fb) {
  uint32_t w[2] = {a, b};
  int f[2] = {fa, fb};
  pline(2, w, f);
}

/* register reg of block b (0 X, 1 Y, 2 Z, 3 W) */
static void bset(int b, int reg, uint32_t v) {
  pline2(smg_e_immx(v >> 12), 0, smg_e_movi(1 + (b & 1), reg, (int)(v & 0xFFFu), 0), b >= 2 ? SMG_PF_ZW : SMG_PF_XY);
}

/* the record of the line at pc */
static const smg_rec_t *rec_of(uint32_t pc) {
  for (int i = 0; i < nrec; i++)
    if (rec_pc[i] == pc) return &recs[i];
  return NULL;
}

/* the files written by a record, one bit each */
static unsigned rec_files(const smg_rec_t *r) {
  unsigned m = 0;
  for (int e = 0; r && e < r->nwr; e++) m |= 1u << r->wr[e].file;
  return m;
}

#define FILES_XYZW ((1u << SMG_RF_X) | (1u << SMG_RF_Y) | (1u << SMG_RF_Z) | (1u << SMG_RF_W))

static void test_pair_blocks(void) {
  prog4();
  for (int b = 0; b < 4; b++) {
    bset(b, 1, 10u * (uint32_t)(b + 1));
    bset(b, 2, (uint32_t)(b + 1));
  }
  smg_line1(&P, smg_e_mfs(4, SMG_SR_CORE_ID));

  // one instruction on all four blocks, and X with both pairs
  uint32_t sub_at = smg_here(&P);
  pline1(smg_e_alu(SMG_BLK_XY, SMG_SUB_W, 5, 1, 2, 0), SMG_PF_BOTH);
  uint32_t shl_at = smg_here(&P);
  pline1(smg_e_shfi(SMG_BLK_X, SMG_SHLI_W, 6, 1, 2, 0), SMG_PF_BOTH);
  uint32_t mpy_at = smg_here(&P);
  pline1(smg_e_mac(SMG_BLK_XY, SMG_MPY_SS, 0, 1, 2, SMG_SZ_1), SMG_PF_BOTH);

  // X and Z are two units and two registers; a lone prefix is a NOP
  uint32_t two_at = smg_here(&P);
  pline2(smg_e_alu(SMG_BLK_X, SMG_ADD_W, 7, 1, 1, 0), SMG_PF_XY, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 7, 2, 2, 0),
         SMG_PF_ZW);
  uint32_t alone_at = smg_here(&P);
  smg_line1(&P, smg_e_pair(0, 0, 0));
  uint32_t seq_at = smg_here(&P);
  pline2(smg_e_mfs(8, SMG_SR_INSTRS), 0, smg_e_agui(SMG_K, SMG_A_MOV, 9, 0, 77), 0);
  CHECK("pair: blocks program ends", run(400));

  const smg_rec_t *r = rec_of(sub_at);
  CHECK("pair: SUB on all four blocks", X(5) == 9 && Y(5) == 18 && Z(5) == 27 && W(5) == 36);
  CHECK("pair: record lists X, Y, Z and W, and counts the prefix", r && r->kind == SMG_REC_COMMIT &&
                                                                      r->count == 2 && r->nwr == 4 &&
                                                                      rec_files(r) == FILES_XYZW);
  r = rec_of(shl_at);
  CHECK("pair: X with both pairs runs on X and Z", X(6) == 40 && Z(6) == 120 && Y(6) == 0 && W(6) == 0);
  CHECK("pair: and writes only X and Z", r && r->nwr == 2 && rec_files(r) == ((1u << SMG_RF_X) | (1u << SMG_RF_Z)));
  r = rec_of(mpy_at);
  int masks = 1;
  for (int b = 0; r && b < 4; b++) masks &= r->acc[b].mask == 3;
  CHECK("pair: MPY.SS into XA, YA, ZA and WA", S.acc[0][0] == 10 && S.acc[1][0] == 40 && S.acc[2][0] == 90 &&
                                                   S.acc[3][0] == 160 && S.acc[2][1] == 0);
  CHECK("pair: record lists the accumulators of each block in its own entry", r && masks);
  CHECK("pair: ALU of X and of Z in one line", X(7) == 20 && Z(7) == 6);
  r = rec_of(two_at);
  CHECK("pair: X7 and Z7 are two registers", r && r->kind == SMG_REC_COMMIT && r->nwr == 2);
  r = rec_of(alone_at);
  CHECK("pair: a lone prefix commits as a NOP", r && r->kind == SMG_REC_COMMIT && r->count == 1 && r->nwr == 0);
  r = rec_of(seq_at);
  CHECK("pair: the prefix takes no unit beside a sequencer and an address unit",
        r && r->kind == SMG_REC_COMMIT && K(9) == 77);
  CHECK("pair: CORE_ID shows four blocks", J(4) == 7u);
  CHECK("pair: no exception", count_exc() == 0);

  // each counter's largest rise in one line
  prog4();
  uint32_t fma_at = smg_here(&P);
  pline1(smg_e_mac(SMG_BLK_XY, SMG_FMA, 8, 16, 24, SMG_SZ_4), SMG_PF_BOTH);
  pline1(smg_e_mac(SMG_BLK_XY, SMG_MAC_SS, 0, 16, 24, SMG_SZ_4), SMG_PF_BOTH);
  pline1(smg_e_hfp(SMG_BLK_XY, SMG_FMA_HF, 8, 16, 24, SMG_SZ_4), SMG_PF_BOTH);
  CHECK("pair: counter program ends", run(400));
  CHECK("pair: FMA_OPS rises by 16 in one line", S.fma_ops == 16);
  CHECK("pair: MAC_OPS rises by 32 in one line", S.mac_ops == 32);
  CHECK("pair: HFMA_OPS rises by 32 in one line", S.hfma_ops == 32);
  r = rec_of(fma_at);
  int words = 0;
  for (int e = 0; r && e < r->nwr; e++)
    if ((FILES_XYZW >> r->wr[e].file) & 1) words += r->wr[e].count;
  CHECK("pair: FMA on four blocks writes 16 words", words == 16 && (rec_files(r) & FILES_XYZW) == FILES_XYZW);
}

static void test_pair_movp(void) {
  prog4();
  for (int b = 0; b < 4; b++) bset(b, 1, 0x11u * (uint32_t)(b + 1));
  for (int b = 0; b < 4; b++) bset(b, 4, 0x100u + (uint32_t)b);
  uint32_t swap_at = smg_here(&P);
  pline1(smg_e_alu(SMG_BLK_XY, SMG_MOVP, 1, 1, 0, 0), SMG_PF_BOTH);
  smg_line1(&P, smg_e_alu(SMG_BLK_X, SMG_MOVP, 2, 1, 0, 0));
  pline1(smg_e_alu(SMG_BLK_ZW, SMG_MOVXY, 3, 1, 0, 0), SMG_PF_ZW);
  pline1(smg_e_alu(SMG_BLK_Y, SMG_MOVP, 4, 4, 0, SMG_SZ_2), SMG_PF_ZW);
  CHECK("movp: program ends", run(300));
  CHECK("movp: the pairs exchange in one line", X(1) == 0x33 && Y(1) == 0x44 && Z(1) == 0x11 && W(1) == 0x22);
  const smg_rec_t *r = rec_of(swap_at);
  CHECK("movp: the exchange writes four files", r && rec_files(r) == FILES_XYZW);
  CHECK("movp: X reads Z without a prefix", X(2) == 0x11);
  CHECK("movxy: Z and W exchange under pair field 1", Z(3) == 0x22 && W(3) == 0x11);
  CHECK("movp: W reads a pair of Y", W(4) == 0x101u && W(5) == 0 && Y(4) == 0x101u);
}

static void test_pair_mem(void) {
  prog4();
  for (uint32_t i = 0; i < 16; i++) smg_wr32(&S, 0x2000u + 4u * i, 0xA000u + i);
  kconst(SMG_J, 0, 0x2000u);
  kconst(SMG_K, 0, 0x2010u);
  kconst(SMG_J, 1, 0x2100u);
  kconst(SMG_K, 1, 0x2200u);
  uint32_t q8_at = smg_here(&P);
  pline1(smg_e_ld(SMG_J, 8, SMG_RT_QUARTER, 10, 0, SMG_AM_OFF, 0), SMG_PF_BOTH);
  pline1(smg_e_ld(SMG_J, 4, SMG_RT_QUARTER, 13, 0, SMG_AM_OFF, 16), SMG_PF_BOTH);
  pline1(smg_e_ldd(SMG_J, 4, SMG_RT_QUARTER, 14, 0, SMG_AM_OFF, 1), SMG_PF_BOTH);
  pline2(smg_e_ld(SMG_J, 2, SMG_RT_X, 20, 0, SMG_AM_OFF, 0), SMG_PF_ZW,
         smg_e_ld(SMG_K, 4, SMG_RT_SPLIT, 22, 0, SMG_AM_OFF, 0), SMG_PF_BOTH);
  pline2(smg_e_ld(SMG_J, 1, SMG_RT_BCAST, 30, 0, SMG_AM_OFF, 0), SMG_PF_BOTH,
         smg_e_ld(SMG_K, 1, SMG_RT_Y, 31, 0, SMG_AM_OFF, 0), SMG_PF_ZW);
  pline2(smg_e_st(SMG_J, 2, SMG_RT_X, 10, 1, SMG_AM_OFF, 0), SMG_PF_ZW,
         smg_e_st(SMG_K, 4, SMG_RT_SPLIT, 10, 1, SMG_AM_OFF, 0), SMG_PF_ZW);
  CHECK("quarter: program ends", run(300));
  CHECK("quarter: eight words, two to each block",
        X(10) == 0xA000u && X(11) == 0xA001u && Y(10) == 0xA002u && Y(11) == 0xA003u && Z(10) == 0xA004u &&
            Z(11) == 0xA005u && W(10) == 0xA006u && W(11) == 0xA007u);
  const smg_rec_t *r = rec_of(q8_at);
  CHECK("quarter: record lists four groups", r && r->nwr == 4 && rec_files(r) == FILES_XYZW && r->wr[0].count == 2);
  CHECK("quarter: four words, one to each block", X(13) == 0xA008u && Y(13) == 0xA009u && Z(13) == 0xA00Au &&
                                                      W(13) == 0xA00Bu);
  CHECK("quarter: DAB load at a halfword", X(14) == 0xA0010000u && Y(14) == 0xA0020000u && Z(14) == 0xA0030000u &&
                                               W(14) == 0xA0040000u);
  CHECK("pair: route X under pair field 1 loads Z", Z(20) == 0xA000u && Z(21) == 0xA001u && X(20) == 0);
  CHECK("pair: split under pair field 2 loads both pairs",
        X(22) == 0xA004u && X(23) == 0xA005u && Z(22) == 0xA004u && Z(23) == 0xA005u && Y(22) == 0xA006u &&
            W(23) == 0xA007u);
  CHECK("pair: broadcast under pair field 2 loads four blocks",
        X(30) == 0xA000u && Y(30) == 0xA000u && Z(30) == 0xA000u && W(30) == 0xA000u);
  CHECK("pair: route Y under pair field 1 loads W", W(31) == 0xA004u && Y(31) == 0);
  CHECK("pair: store from Z", smg_rd32(&S, 0x2100u) == 0xA004u && smg_rd32(&S, 0x2104u) == 0xA005u);
  CHECK("pair: split store from Z and W", smg_rd32(&S, 0x2200u) == 0xA004u && smg_rd32(&S, 0x2204u) == 0xA005u &&
                                              smg_rd32(&S, 0x2208u) == 0xA006u && smg_rd32(&S, 0x220Cu) == 0xA007u);
}

static void test_pair_branch(void) {
  prog4();
  bset(0, 1, 5);
  bset(0, 2, 6);
  bset(2, 1, 5);
  bset(2, 2, 5);
  bset(3, 1, 7);
  bset(3, 2, 3);
  pline2(smg_e_alu(SMG_BLK_ZW, SMG_CMP_W, 0, 1, 2, 0), SMG_PF_ZW, smg_e_alu(SMG_BLK_XY, SMG_CMP_W, 0, 1, 2, 0),
         SMG_PF_XY);
  smg_line1(&P, smg_e_mfs(5, SMG_SR_FLAGS));
  int skip[4];
  for (int i = 0; i < 4; i++) skip[i] = smg_new_label(&P);

  // taken on ZF.EQ right after the compare's line
  smg_emit(&P, smg_e_pair(SMG_PF_ZW, 0, 0));
  smg_emit_br(&P, SMG_C_ZEQ, 0, skip[0]);
  smg_endl(&P);
  smg_line1(&P, smg_e_agui(SMG_J, SMG_A_MOV, 6, 0, 1));
  smg_bind(&P, skip[0]);

  // not taken on WF.EQ, and not taken on XF.EQ without a prefix
  smg_emit(&P, smg_e_pair(SMG_PF_ZW, 0, 0));
  smg_emit_br(&P, SMG_C_WEQ, 0, skip[1]);
  smg_endl(&P);
  smg_line1(&P, smg_e_agui(SMG_J, SMG_A_MOV, 8, 0, 1));
  smg_bind(&P, skip[1]);
  smg_emit_br(&P, SMG_C_XEQ, 0, skip[2]);
  smg_endl(&P);
  smg_line1(&P, smg_e_agui(SMG_J, SMG_A_MOV, 9, 0, 1));
  smg_bind(&P, skip[2]);

  // inverted WF.LE is taken, where YF.LE would not be
  smg_emit(&P, smg_e_pair(SMG_PF_ZW, 0, 0));
  smg_emit_br(&P, SMG_C_WLE, 1, skip[3]);
  smg_endl(&P);
  smg_line1(&P, smg_e_agui(SMG_J, SMG_A_MOV, 10, 0, 1));
  smg_bind(&P, skip[3]);
  CHECK("pair br: program ends", run(300));

  // Z 5 vs 5 gives EQ and LE, W 7 vs 3 nothing, X 5 vs 6 LT and LE, Y 0 vs 0 EQ and LE
  CHECK("pair br: ZF and WF from the compare on Z and W", S.flags[4] == 0x5 && S.flags[5] == 0x0);
  CHECK("pair br: FLAGS holds ZF in 19:16 and WF in 23:20", J(5) == 0x00050056u);
  CHECK("pair br: taken on ZF.EQ", J(6) == 0);
  CHECK("pair br: not taken on WF.EQ", J(8) == 1);
  CHECK("pair br: XF without a prefix", J(9) == 1);
  CHECK("pair br: inverted WF.LE taken", J(10) == 0);
}

/* a line in its own fault slot; returns its pc */
static uint32_t bad_line(int n, const uint32_t *w) {
  fault_line_begin();
  uint32_t at = smg_here(&P);
  smg_line(&P, n, w);
  fault_line_end(at);
  return at;
}

#define ST_MARK smg_e_st(SMG_K, 1, SMG_RT_X, 1, 20, SMG_AM_OFF, 0)
#define ALU_40 smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 1, 1, 0)
#define SHF_41 smg_e_shfi(SMG_BLK_X, SMG_SHLI_W, 41, 1, 1, 0)
#define PAIR0 smg_e_pair(0, 0, 0)

/* every line that breaks a rule of the pair prefix, each also storing */
static void test_pair_illegal(void) {
  const struct {
    uint32_t w[4];
    int n;
    const char *name;
  } lines[] = {
      {{ALU_40, PAIR0, ST_MARK}, 3, "prefix at position 1"},
      {{ALU_40, SHF_41, ST_MARK, PAIR0}, 4, "prefix at position 3"},
      {{PAIR0, PAIR0, ST_MARK}, 3, "second prefix"},
      {{PAIR0 | 1u << 6, ST_MARK}, 2, "prefix with bit 6 set"},
      {{PAIR0 | 1u << 23, ST_MARK}, 2, "prefix with bit 23 set"},
      {{PAIR0 | 3u, ALU_40, ST_MARK}, 3, "pair field 3 on an ALU"},
      {{PAIR0 | 3u << 2, ALU_40, ST_MARK}, 3, "pair field 3 on a store"},
      {{PAIR0 | 1u << 4, ALU_40, ST_MARK}, 3, "pair field 1 past the end"},
      {{PAIR0 | 2u}, 1, "pair field 2 on a lone prefix"},
      {{PAIR0 | 2u, smg_e_st(SMG_K, 1, SMG_RT_X, 1, 20, SMG_AM_OFF, 0)}, 2, "store from X with pair field 2"},
      {{PAIR0 | 2u, smg_e_st(SMG_K, 2, SMG_RT_SPLIT, 0, 20, SMG_AM_OFF, 0)}, 2, "split store with pair field 2"},
      {{PAIR0 | 2u, smg_e_st(SMG_K, 1, SMG_RT_Y, 1, 20, SMG_AM_OFF, 0)}, 2, "store from Y with pair field 2"},
      {{PAIR0 | 2u << 2, ST_MARK, smg_e_br(SMG_C_XEQ, 0, 4)}, 3, "BR with pair field 2"},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_br(SMG_C_JEQ, 0, 4)}, 3, "BR on JF with pair field 1"},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_br(SMG_C_KLE, 1, 4)}, 3, "BR on KF with pair field 1"},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_br(SMG_C_ALWAYS, 0, 4)}, 3, "BR always with pair field 1"},
      {{PAIR0, ST_MARK, smg_e_ld(SMG_J, 4, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 3, "quarter with pair field 0"},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_ld(SMG_J, 8, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 3,
       "quarter with pair field 1"},
      {{ST_MARK, smg_e_ld(SMG_J, 4, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 2, "quarter without a prefix"},
      {{PAIR0 | 2u << 2, ST_MARK, smg_e_ld(SMG_J, 2, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 3, "quarter of 2 words"},
      {{PAIR0 | 2u << 2, ST_MARK, smg_e_st(SMG_J, 4, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 3, "quarter store"},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_ld(SMG_J, 1, SMG_RT_J, 24, 0, SMG_AM_OFF, 0)}, 3,
       "load to J with pair field 1"},
      {{PAIR0 | 2u, smg_e_st(SMG_K, 1, SMG_RT_K, 3, 20, SMG_AM_OFF, 0)}, 2, "store from K with pair field 2"},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_agui(SMG_J, SMG_A_ADD, 24, 24, 1)}, 3, "AGU with pair field 1"},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_immx(0), smg_e_agui(SMG_J, SMG_A_MOV, 24, 0, 1)}, 4, "IMMX with pair field 1"},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_nop()}, 3, "NOP with pair field 1"},
      {{PAIR0 | 2u << 2, ST_MARK, smg_e_mfs(24, SMG_SR_FLAGS)}, 3, "MFS with pair field 2"},
      {{PAIR0 | 2u | 1u << 2, ALU_40, smg_e_alu(SMG_BLK_X, SMG_SUB_W, 42, 1, 1, 0), ST_MARK}, 4,
       "two ALU instructions on Z"},
      {{PAIR0 | 1u | 1u << 2, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 42, 1, 1, 0),
        smg_e_ld(SMG_J, 1, SMG_RT_X, 42, 0, SMG_AM_OFF, 0), ST_MARK},
       4, "two writes of Z42"},
      {{PAIR0 | 1u | 1u << 2, smg_e_alu(SMG_BLK_X, SMG_CMP_W, 0, 1, 1, 0),
        smg_e_mac(SMG_BLK_X, SMG_FCMP, 0, 1, 1, 0), ST_MARK},
       4, "two writes of ZF"},
  };
  int n = (int)(sizeof(lines) / sizeof(lines[0]));
  uint32_t at[64];
  prog4();
  smg_wr32(&S, 0x3000u, 0x55u);
  kconst(SMG_J, 0, 0x2000u);
  kconst(SMG_K, 20, 0x3000u);
  bset(0, 1, 0x77u);
  for (int i = 0; i < n; i++) at[i] = bad_line(lines[i].n, lines[i].w);
  CHECK("pair illegal: program ends", run(600));
  for (int i = 0; i < n; i++) {
    const smg_rec_t *e = first_exc(i);
    char name[128];
    snprintf(name, sizeof(name), "pair illegal: %s", lines[i].name);
    CHECK(name, e && e->pc == at[i] && e->cause == SMG_EXC_ILLEGAL && e->detail == 0 && e->fault_addr == 0);
  }
  CHECK("pair illegal: no other exception", count_exc() == n);
  CHECK("pair illegal: no store landed", smg_rd32(&S, 0x3000u) == 0x55u);
  CHECK("pair illegal: no register written", X(40) == 0 && Z(40) == 0 && X(41) == 0 && Z(42) == 0 && X(12) == 0 &&
                                                  J(24) == 0 && S.flags[4] == 0);
}

/* the two-block build refuses the pair prefix, MOVP and the quarter route */
static void test_pair_two_block(void) {
  const struct {
    uint32_t w[4];
    int n;
    const char *name;
  } lines[] = {
      {{PAIR0}, 1, "lone prefix"},
      {{PAIR0, ST_MARK}, 2, "prefix before a store"},
      {{PAIR0 | 1u, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 1, 1, 0)}, 2, "prefix with a field"},
      {{ST_MARK, smg_e_alu(SMG_BLK_X, SMG_MOVP, 40, 1, 0, 0)}, 2, "MOVP"},
      {{ST_MARK, smg_e_alu(SMG_BLK_XY, SMG_MOVP, 40, 1, 0, 0)}, 2, "MOVP on both blocks"},
      {{ST_MARK, smg_e_ld(SMG_J, 4, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 2, "quarter load"},
      {{ST_MARK, smg_e_ld(SMG_J, 8, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 2, "quarter load of 8 words"},
  };
  int n = (int)(sizeof(lines) / sizeof(lines[0]));
  uint32_t at[16];
  prog(1);
  smg_wr32(&S, 0x3000u, 0x55u);
  kconst(SMG_J, 0, 0x2000u);
  kconst(SMG_K, 20, 0x3000u);
  xset(1, 1, 0x77u);
  smg_line1(&P, smg_e_mfs(4, SMG_SR_CORE_ID));
  for (int i = 0; i < n; i++) at[i] = bad_line(lines[i].n, lines[i].w);
  smg_line1(&P, smg_e_alu(SMG_BLK_X, SMG_CMP_W, 0, 1, 1, 0));
  smg_line1(&P, smg_e_mfs(5, SMG_SR_FLAGS));
  CHECK("two-block: program ends", run(300));
  for (int i = 0; i < n; i++) {
    const smg_rec_t *e = first_exc(i);
    char name[128];
    snprintf(name, sizeof(name), "two-block: %s is illegal", lines[i].name);
    CHECK(name, e && e->pc == at[i] && e->cause == SMG_EXC_ILLEGAL && e->detail == 0 && e->fault_addr == 0);
  }
  CHECK("two-block: no other exception", count_exc() == n);
  CHECK("two-block: no store landed", smg_rd32(&S, 0x3000u) == 0x55u);
  CHECK("two-block: CORE_ID without four blocks", J(4) == 3u);
  CHECK("two-block: FLAGS reads 0 in 23:16", J(5) == 0x5u);
}

/* debug access to Z, W, ZA and WA, and the DPI of a four-block build */
static void test_pair_dpi(void) {
  smg_dpi_dbg_reset();
  smg_dpi_blocks(3);
  CHECK("dpi: BLOCKS 3 refused", smg_dpi_init("smoke", 9, 1, 1) != 0);
  smg_dpi_blocks(4);
  CHECK("dpi: replay random on four blocks", replay("random", 1, 1, 1, 0, 0, 4) == 0 && smg_dpi_done() == 1);
  CHECK("dpi: replay random_irq on four blocks", replay("random_irq", 4, 1, 1, 0, 37, 4) == 0 && smg_dpi_done() == 1);
  CHECK("dpi: replay random on four blocks without fpu and cache",
        replay("random", 3, 0, 0, 0, 0, 4) == 0 && smg_dpi_done() == 1);

  CHECK("dpi: four-block smoke builds", smg_dpi_init("smoke", 9, 1, 1) == 0);
  smg_dpi_dbg_access(1, 0x000, 1, 0, 0, 0, 1);
  smg_dpi_rec_begin(0, SMG_REC_HALT, SMG_BOOT_PC, 0, 0, 0, 0, 0, 0, 0);
  CHECK("dpi: halted", smg_dpi_rec_end() == 0);
  CHECK("dpi: Z5 written", smg_dpi_dbg_access(1, 0x050, 0x0508u, 0, 0, 0, 1) == 0 &&
                               smg_dpi_dbg_access(1, 0x054, 0xCAFE0005u, 0, 0, 0, 1) == 0);
  CHECK("dpi: Z5 read back", smg_dpi_dbg_access(0, 0x054, 0, 0xCAFE0005u, 0, 0, 1) == 0);
  CHECK("dpi: a wrong Z5 refused", smg_dpi_dbg_access(0, 0x054, 0, 0xCAFE0004u, 0, 0, 1) != 0);
  CHECK("dpi: W63 written and read", smg_dpi_dbg_access(1, 0x050, 0x3F09u, 0, 0, 0, 1) == 0 &&
                                         smg_dpi_dbg_access(1, 0x054, 0x600Du, 0, 0, 0, 1) == 0 &&
                                         smg_dpi_dbg_access(0, 0x054, 0, 0x600Du, 0, 0, 1) == 0);
  CHECK("dpi: ZA1 bits 39:32", smg_dpi_dbg_access(1, 0x050, 0x090Au, 0, 0, 0, 1) == 0 &&
                                   smg_dpi_dbg_access(1, 0x054, 0xABu, 0, 0, 0, 1) == 0 &&
                                   smg_dpi_dbg_access(0, 0x054, 0, 0xABu, 0, 0, 1) == 0);
  CHECK("dpi: WA7 bits 31:0", smg_dpi_dbg_access(1, 0x050, 0x070Bu, 0, 0, 0, 1) == 0 &&
                                  smg_dpi_dbg_access(1, 0x054, 0x12345678u, 0, 0, 0, 1) == 0 &&
                                  smg_dpi_dbg_access(0, 0x054, 0, 0x12345678u, 0, 0, 1) == 0);
  CHECK("dpi: REGSEL reads back file 11", smg_dpi_dbg_access(0, 0x050, 0, 0x070Bu, 0, 0, 1) == 0 &&
                                              smg_dpi_dbg_access(0, 0x050, 0, 0x0703u, 0, 0, 1) != 0);
  for (uint32_t file = 12; file < 16; file++) {
    CHECK("dpi: file 12 to 15 ends with PSLVERR", smg_dpi_dbg_access(1, 0x050, file, 0, 0, 0, 1) == 0 &&
                                                      smg_dpi_dbg_access(0, 0x054, 0, 0, 1, 0, 1) == 0 &&
                                                      smg_dpi_dbg_access(1, 0x054, 1, 0, 1, 0, 1) == 0);
    CHECK("dpi: file 12 to 15 without PSLVERR refused", smg_dpi_dbg_access(0, 0x054, 0, 0, 0, 0, 1) != 0);
  }

  // the same files in a two-block build
  smg_dpi_blocks(2);
  CHECK("dpi: two-block smoke builds", smg_dpi_init("smoke", 9, 1, 1) == 0);
  smg_dpi_dbg_access(1, 0x000, 1, 0, 0, 0, 1);
  smg_dpi_rec_begin(0, SMG_REC_HALT, SMG_BOOT_PC, 0, 0, 0, 0, 0, 0, 0);
  CHECK("dpi: two-block halted", smg_dpi_rec_end() == 0);
  for (uint32_t file = 8; file < 12; file++) {
    CHECK("dpi: Z, W, ZA and WA end with PSLVERR in the two-block build",
          smg_dpi_dbg_access(1, 0x050, file | 0x100u, 0, 0, 0, 1) == 0 &&
              smg_dpi_dbg_access(1, 0x054, 5, 0, 1, 0, 1) == 0 && smg_dpi_dbg_access(0, 0x054, 0, 0, 1, 0, 1) == 0);
    CHECK("dpi: and are refused without it", smg_dpi_dbg_access(0, 0x054, 0, 0, 0, 0, 1) != 0);
  }
  CHECK("dpi: Y still reached in the two-block build", smg_dpi_dbg_access(1, 0x050, 0x0101u, 0, 0, 0, 1) == 0 &&
                                                           smg_dpi_dbg_access(1, 0x054, 9, 0, 0, 0, 1) == 0 &&
                                                           smg_dpi_dbg_access(0, 0x054, 0, 9, 0, 0, 1) == 0);
}

/* records of blocks Z and W are compared as those of X and Y */
static void test_pair_records(void) {
  smg_rec_t exp, seen;
  char msg[512];
  memset(&exp, 0, sizeof(exp));
  exp.kind = SMG_REC_COMMIT;
  exp.nwr = 1;
  exp.wr[0].file = SMG_RF_Z;
  exp.wr[0].index = 3;
  exp.wr[0].count = 2;
  exp.wr[0].data[1] = 7;
  exp.acc[3].mask = 0x80;
  exp.acc[3].data[7] = 0x12u;
  seen = exp;
  CHECK("record: equal Z and WA entries match", smg_compare(&exp, &seen, msg, sizeof(msg)) == 0);
  seen.wr[0].data[1] = 6;
  CHECK("record: a Z word compared", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
  seen = exp;
  seen.wr[0].file = SMG_RF_W;
  CHECK("record: Z and W are two files", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
  seen = exp;
  seen.wr[0].file = SMG_RF_X;
  CHECK("record: Z and X are two files", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
  seen = exp;
  seen.acc[3].data[7] = 0x13u;
  CHECK("record: a WA value compared", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
  seen = exp;
  seen.acc[2] = seen.acc[3];
  seen.acc[3].mask = 0;
  CHECK("record: WA and ZA are two entries", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
  seen = exp;
  seen.nwr = 2;
  seen.wr[1].file = SMG_RF_FLAGS;
  seen.wr[1].index = 5;
  seen.wr[1].count = 1;
  CHECK("record: an extra WF write caught", smg_compare(&exp, &seen, msg, sizeof(msg)) != 0);
}

static uint64_t fnv(uint64_t h, const uint8_t *p, size_t n) {
  for (size_t i = 0; i < n; i++) {
    h ^= p[i];
    h *= 0x100000001B3ull;
  }
  return h;
}

/* program TCM, data memory and the external code of a generated image */
static uint64_t image_hash(const smg_state_t *img) {
  uint64_t h = 0xCBF29CE484222325ull;
  h = fnv(h, img->ptcm, SMG_PTCM_SIZE);
  h = fnv(h, img->dmem, SMG_DMEM_SIZE);
  for (uint32_t a = SMG_EXT_CODE; a < SMG_EXT_CODE + 0x4000u; a++) {
    uint8_t b = smg_ext_rd8(&img->ext, a);
    h = fnv(h, &b, 1);
  }
  return h;
}

/* The hashes below were taken from the generator as it was before it took BLOCKS: that revision's
   model, encoder and generator were compiled alone with image_hash and run over seeds 1 to 3, the
   four builds and the three program kinds of the random top-level tests (random, random_irq and
   random_long). A two-block program must not change, or the random tests would run other programs
   and cycle counts. */
static void test_generator_streams(void) {
  static const struct {
    int seed, lines, fpu, icache, irq;
    uint64_t hash;
  } old[] = {
      {1, 2000, 1, 1, 0, 0xea60c51fc5699dfbull},
      {1, 2000, 1, 1, 1, 0x694c838dd821afd1ull},
      {1, 12000, 1, 1, 0, 0x158946801a15a2e0ull},
      {1, 2000, 0, 1, 0, 0xde1439c56f1be519ull},
      {1, 2000, 0, 1, 1, 0xea0c1ffb1b095722ull},
      {1, 12000, 0, 1, 0, 0x7c939a977cc4436bull},
      {1, 2000, 1, 0, 0, 0xada794bedb4e680dull},
      {1, 2000, 1, 0, 1, 0x927449ccd56c9c44ull},
      {1, 12000, 1, 0, 0, 0xd2be056feee0f9bdull},
      {1, 2000, 0, 0, 0, 0xb5f2dbbc0fd7f54full},
      {1, 2000, 0, 0, 1, 0xfde151c6f78b4e6bull},
      {1, 12000, 0, 0, 0, 0xb372213e6773081bull},
      {2, 2000, 1, 1, 0, 0x1d06106a14058f24ull},
      {2, 2000, 1, 1, 1, 0x6e10108407be34a3ull},
      {2, 12000, 1, 1, 0, 0xeb29a4490bcbec88ull},
      {2, 2000, 0, 1, 0, 0x80590efe7ab68799ull},
      {2, 2000, 0, 1, 1, 0xc400b6420d5c2eb5ull},
      {2, 12000, 0, 1, 0, 0x5185dcabb2b2de4bull},
      {2, 2000, 1, 0, 0, 0x6bc327e6c8d1c0b5ull},
      {2, 2000, 1, 0, 1, 0x3fc1a61df2e192e6ull},
      {2, 12000, 1, 0, 0, 0x691a28c4f3157dd3ull},
      {2, 2000, 0, 0, 0, 0xa461b893848727dfull},
      {2, 2000, 0, 0, 1, 0xde05af5c49c0711eull},
      {2, 12000, 0, 0, 0, 0x68294d2334352264ull},
      {3, 2000, 1, 1, 0, 0x427425ab3570d428ull},
      {3, 2000, 1, 1, 1, 0x8c49b5cd254fa6e2ull},
      {3, 12000, 1, 1, 0, 0x00333d4a373d824eull},
      {3, 2000, 0, 1, 0, 0x3ecfb84524dfada5ull},
      {3, 2000, 0, 1, 1, 0x8d390f3d515f028cull},
      {3, 12000, 0, 1, 0, 0x2dfdafc10695df1full},
      {3, 2000, 1, 0, 0, 0xd478400ea0c508e9ull},
      {3, 2000, 1, 0, 1, 0xb49f06ad05f90102ull},
      {3, 12000, 1, 0, 0, 0x2189ee91c2fccb5dull},
      {3, 2000, 0, 0, 0, 0x60af10a0586e9d33ull},
      {3, 2000, 0, 0, 1, 0xd6b8de4f0fbb58d8ull},
      {3, 12000, 0, 0, 0, 0x19d91ecf3466e5faull},
  };
  static smg_state_t img;
  smg_gen_stats_t st;
  int same = 0, n = (int)(sizeof(old) / sizeof(old[0]));
  for (int i = 0; i < n; i++) {
    smg_set_blocks(&img, 2);
    int rc = smg_gen_random(&img, (uint32_t)old[i].seed, old[i].lines, old[i].fpu, old[i].icache, old[i].irq, &st);
    uint64_t h = image_hash(&img);
    if (rc == 0 && h == old[i].hash)
      same++;
    else
      printf("two-block program seed %d lines %d fpu %d icache %d irq %d: hash %016llx, was %016llx\n", old[i].seed,
             old[i].lines, old[i].fpu, old[i].icache, old[i].irq, (unsigned long long)h,
             (unsigned long long)old[i].hash);
  }
  CHECK("two-block generator programs unchanged", same == n);
  smg_free(&img);
}

static int is_pair_word(uint32_t w) { return ((w >> 24) & 0x7Fu) == SMG_S_PAIR; }

static void test_generator_b4(void) {
  static smg_state_t a, s;
  smg_gen_stats_t st, total;
  long pair = 0, movp = 0, quarter = 0, br_zw = 0, zw = 0, illegal = 0, ext[2][2][8][4], ext_all = 0, ext_prefix = 0;
  memset(&total, 0, sizeof(total));
  memset(ext, 0, sizeof(ext));
  for (int seed = 1; seed <= 20; seed++) {
    int fpu = seed % 3 != 0, ic = seed % 4 != 0, irq = seed % 5 == 0;
    smg_set_blocks(&a, 4);
    int rc = smg_gen_random(&a, (uint32_t)seed, 2000, fpu, ic, irq, &st);
    smg_copy(&s, &a);
    int ended = 0;
    for (int n = 0; n < 200000 && !ended && !s.halted; n++) {
      smg_rec_t r;
      smg_info_t in;
      uint32_t pc = s.pc;
      smg_step(&s, NULL, &r, &in);
      ended = r.kind == SMG_REC_COMMIT && r.next_pc == pc && in.count == 1 &&
              (in.words[0] & 0x7FFFFFFFu) == 0x01000000u;
      int prefix = in.count && is_pair_word(in.words[0]);
      if (r.kind == SMG_REC_EXCEPTION && r.cause == SMG_EXC_ILLEGAL && prefix) illegal++;
      if (r.kind != SMG_REC_COMMIT) continue;
      pair += prefix;
      for (int i = 0; i < in.count; i++) {
        uint32_t w = in.words[i], cls = (w >> 28) & 7u;
        int pf = prefix && i ? (int)((in.words[0] >> (2 * i - 2)) & 3u) : 0;
        movp += cls == 1 && ((w >> 20) & 0x3Fu) == SMG_MOVP;
        quarter += cls == 5 && ((w >> 21) & 7u) == SMG_RT_QUARTER;
        br_zw += cls == 0 && ((w >> 24) & 0xFu) == SMG_S_BR && pf == SMG_PF_ZW;
      }
      for (int e = 0; e < r.nwr; e++) zw += r.wr[e].file == SMG_RF_Z || r.wr[e].file == SMG_RF_W;

      // uncached accesses by port, direction, route and pair field
      for (int k = 0; k < in.nacc; k++)
        for (int i = 0; i < in.count && in.acc[k].ext; i++) {
          uint32_t w = in.words[i];
          if (((w >> 28) & 7u) != 5 || (int)((w >> 27) & 1u) != in.acc[k].port) continue;
          int pf = prefix && i ? (int)((in.words[0] >> (2 * i - 2)) & 3u) : 0;
          ext[in.acc[k].port][in.acc[k].store][(w >> 21) & 7u][pf]++;
          ext_prefix += prefix;
        }
    }
    char name[80];
    snprintf(name, sizeof(name), "four-block random program seed %d ends with the pass word", seed);
    CHECK(name, rc == 0 && ended && smg_rd32(&s, SMG_RESULT_ADDR) == SMG_PASS_WORD);
    for (int i = 0; i < SMG_COV_NUM; i++) total.cov[i] += st.cov[i];
  }
  printf("four-block generator coverage over 20 programs:");
  for (int i = SMG_COV_B4; i < SMG_COV_NUM; i++)
    printf("%s%s=%ld", (i - SMG_COV_B4) % 8 ? " " : "\n  ", smg_gen_cov_name(i), total.cov[i]);
  printf("\ncommitted: %ld with a prefix, %ld MOVP, %ld quarter, %ld BR on ZF or WF, %ld Z or W writes; "
         "%ld illegal lines with a prefix\n",
         pair, movp, quarter, br_zw, zw, illegal);
  for (int i = SMG_COV_B4; i < SMG_COV_NUM; i++) CHECK(smg_gen_cov_name(i), total.cov[i] > 0);
  CHECK("four-block programs commit lines with a prefix, MOVP, quarter loads and BR on ZF or WF",
        pair > 1000 && movp > 20 && quarter > 20 && br_zw > 5 && zw > 1000);
  CHECK("four-block programs fault on lines that break the prefix rules", illegal > 50);

  // every pair field that the table allows for an uncached load or store, on both ports
  int missing = 0;
  printf("committed uncached accesses by port, direction, route and pair field:");
  for (int port = 0; port < 2; port++)
    for (int store = 0; store < 2; store++)
      for (int route = 0; route < 8; route++)
        for (int pf = 0; pf < 3; pf++) {
          int allowed = store ? route <= 2 && pf <= 1 : route <= 3 || (route == SMG_RT_QUARTER && pf == SMG_PF_BOTH);
          long seen = ext[port][store][route][pf];
          ext_all += seen;
          if (!allowed && !seen) continue;
          printf(" %c%d.r%d.p%d=%ld", store ? 's' : 'l', port, route, pf, seen);
          missing += allowed != (seen > 0);
        }
  printf("\n%ld uncached accesses, %ld of them after a pair prefix\n", ext_all, ext_prefix);
  CHECK("uncached loads and stores take every allowed pair field and route on both ports, and no other", missing == 0);
  CHECK("a quarter of the uncached accesses follow a pair prefix", 4 * ext_prefix >= ext_all);
  smg_free(&a);
  smg_free(&s);
}

/* program TCM, data memory, external code and external data of two images */
static int image_same(const smg_state_t *a, const smg_state_t *b) {
  if (memcmp(a->ptcm, b->ptcm, SMG_PTCM_SIZE) || memcmp(a->dmem, b->dmem, SMG_DMEM_SIZE)) return 0;
  for (uint32_t i = 0; i < 0x4000u; i++)
    if (smg_ext_rd8(&a->ext, SMG_EXT_CODE + i) != smg_ext_rd8(&b->ext, SMG_EXT_CODE + i)) return 0;
  for (uint32_t i = 0; i < SMG_EXT_DATA_SIZE; i++)
    if (smg_ext_rd8(&a->ext, SMG_EXT_DATA + i) != smg_ext_rd8(&b->ext, SMG_EXT_DATA + i)) return 0;
  return 1;
}

/* The programs for both builds must be the same image on either BLOCKS, and must not change, because
   tb-b4-same-random_compat and its two companions compare the two builds' records on them. The hashes
   were taken from the generator before its uncached accesses took the pair prefix, at the seeds of
   those tests, with the FPU and the instruction cache and without either. */
static void test_generator_compat(void) {
  static const struct {
    int seed, lines, fpu, icache, irq;
    uint64_t hash;
  } old[] = {
      {1, 2000, 1, 1, 0, 0x35fd5e56143bdba3ull},
      {2, 2000, 1, 1, 1, 0x248c0c03b1d2ab7dull},
      {3, 12000, 1, 1, 0, 0x2b7283c8c596369bull},
      {1, 2000, 0, 0, 0, 0x30d381311f85aa8eull},
      {2, 2000, 0, 0, 1, 0xaf5d800acd07bcfcull},
      {3, 12000, 0, 0, 0, 0x46d0f191fa17130bull},
  };
  static smg_state_t two, four;
  smg_gen_stats_t st;
  int runs = 0, built = 0, same = 0;
  for (int seed = 1; seed <= 20; seed++)
    for (int mix = 0; mix < 8; mix++) {
      int fpu = mix & 1, ic = (mix >> 1) & 1, irq = mix >> 2;
      smg_set_blocks(&two, 2);
      smg_set_blocks(&four, 4);
      int rc2 = smg_gen_random_compat(&two, (uint32_t)seed, 2000, fpu, ic, irq, &st);
      int rc4 = smg_gen_random_compat(&four, (uint32_t)seed, 2000, fpu, ic, irq, &st);
      runs++;
      built += rc2 == 0 && rc4 == 0;
      if (image_same(&two, &four))
        same++;
      else
        printf("program for both builds seed %d fpu %d icache %d irq %d differs between BLOCKS 2 and 4\n", seed, fpu,
               ic, irq);
    }
  printf("programs for both builds: %d of %d built, %d the same on BLOCKS 2 and 4\n", built, runs, same);
  CHECK("programs for both builds build", built == runs);
  CHECK("programs for both builds are one image on BLOCKS 2 and 4", same == runs);

  int kept = 0, n = (int)(sizeof(old) / sizeof(old[0]));
  for (int i = 0; i < n; i++) {
    smg_set_blocks(&two, 2);
    smg_set_blocks(&four, 4);
    int rc2 = smg_gen_random_compat(&two, (uint32_t)old[i].seed, old[i].lines, old[i].fpu, old[i].icache, old[i].irq, &st);
    int rc4 = smg_gen_random_compat(&four, (uint32_t)old[i].seed, old[i].lines, old[i].fpu, old[i].icache, old[i].irq, &st);
    uint64_t h2 = image_hash(&two), h4 = image_hash(&four);
    if (rc2 == 0 && rc4 == 0 && h2 == old[i].hash && h4 == old[i].hash)
      kept++;
    else
      printf("program for both builds seed %d lines %d fpu %d icache %d irq %d: hash %016llx and %016llx, was %016llx\n",
             old[i].seed, old[i].lines, old[i].fpu, old[i].icache, old[i].irq, (unsigned long long)h2,
             (unsigned long long)h4, (unsigned long long)old[i].hash);
  }
  CHECK("programs for both builds unchanged", kept == n);
  smg_free(&two);
  smg_free(&four);
}

int main(int argc, char **argv) {
  const char *vectors = argc > 1 ? argv[1] : NULL;
  const char *dump = argc > 2 ? argv[2] : NULL;
  test_alu();
  test_shf();
  test_mac();
  test_fp_pipeline();
  test_hfp_packed();
  test_hfp_wide();
  test_hfp_cmp();
  test_hfp_rules();
  test_hfp_events();
  test_agu();
  test_mem();
  test_faults();
  test_seq();
  test_irq();
  test_immx_and_loops();
  test_builds();
  test_pair_blocks();
  test_pair_movp();
  test_pair_mem();
  test_pair_branch();
  test_pair_illegal();
  test_pair_two_block();
  test_pair_records();
  test_record_rules();
  test_icctl();
  test_ecc_code();
  test_ecc_loads();
  test_generator();
  test_generator_streams();
  test_generator_b4();
  test_generator_compat();
  test_dpi();
  test_pair_dpi();
  smg_dpi_blocks(2);
  if (vectors)
    test_fp_vectors(vectors);
  else
    CHECK("fp vector file given", 0);
  if (dump) {
    dump_kernels(dump);
    dump_fft(dump);
  }
  smg_free(&S);
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
