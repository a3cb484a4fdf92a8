#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "smg_cases.h"

/* operands placed by the builder, and the words the program stores for the testbench to check */
#define HFP_IN 0x00005000u
#define HFP_OUT 0x00006000u
#define HFP_DONE 0x4846u

/* data words that the faulting lines would overwrite */
#define HFP_VICTIM 0x00007000u
#define VICTIM_WORD 0x11110000u

#define R_PATH 13
#define R_EPC 14
#define R_V 15
#define R_FAULTS 16
#define R_IN 17
#define R_OUT 18

#define FMT_HF 0
#define FMT_BF 1

#define FL_NX 0x01u
#define FL_UF 0x02u
#define FL_OF 0x04u
#define FL_DZ 0x08u
#define FL_NV 0x10u

/* FPCR.EN holds each flag three bits above its FPSR position */
#define EN(flags) ((uint32_t)(flags) << 3)

/* ECAUSE fields that the specification gives for an illegal line: the cause alone */
#define CAUSE_ONLY 0xFu

#define XF_EQ 0x1u
#define XF_LT 0x2u
#define XF_LE 0x4u
#define XF_UN 0x8u

#define CHECK_MAX 1024

static struct {
  int n;
  int overflow;
  uint32_t want[CHECK_MAX];
  uint32_t mask[CHECK_MAX];
  char what[CHECK_MAX][96];
} checks;

static uint32_t in_next;
static int inexact_value;
static long hfma_events;
static long fma_events;

/* the testbench reads the checks through these */
int smg_hfp_check_count(void) { return checks.overflow ? -1 : checks.n; }
unsigned int smg_hfp_check_want(int i) { return i >= 0 && i < checks.n ? checks.want[i] : 0u; }
unsigned int smg_hfp_check_mask(int i) { return i >= 0 && i < checks.n ? checks.mask[i] : 0u; }
const char *smg_hfp_check_what(int i) { return i >= 0 && i < checks.n ? checks.what[i] : ""; }

static void note(uint32_t want, uint32_t mask, const char *fmt, ...) {
  va_list ap;
  if (checks.n == CHECK_MAX) {
    checks.overflow = 1;
    return;
  }
  checks.want[checks.n] = want;
  checks.mask[checks.n] = mask;
  va_start(ap, fmt);
  vsnprintf(checks.what[checks.n], sizeof(checks.what[0]), fmt, ap);
  va_end(ap);
  checks.n++;
}

/* encodings of values that the format holds exactly; any other value spoils the build */
static uint32_t fp32_bits(double v) {
  float f = (float)v;
  uint32_t u;
  if ((double)f != v) inexact_value = 1;
  memcpy(&u, &f, 4);
  return u;
}

static uint32_t bf16_bits(double v) {
  uint32_t u = fp32_bits(v);
  if (u & 0xFFFFu) inexact_value = 1;
  return u >> 16;
}

static uint32_t fp16_bits(double v) {
  uint32_t sign = signbit(v) ? 0x8000u : 0u;
  double m = fabs(v);
  int e;
  if (m == 0) return sign;
  if (isinf(m)) return sign | 0x7C00u;
  frexp(m, &e);
  e -= 1;
  if (e > 15) {
    inexact_value = 1;
    return sign | 0x7C00u;
  }
  if (e < -14) e = -14;
  double q = ldexp(m, 10 - e);
  if (q != floor(q)) inexact_value = 1;
  uint32_t s = (uint32_t)q;
  if (s >= 1024u) return sign | ((uint32_t)(e + 15) << 10) | (s - 1024u);
  return sign | s;
}

static uint32_t half_bits(int fmt, double v) { return fmt == FMT_BF ? bf16_bits(v) : fp16_bits(v); }

static uint32_t pair(uint32_t h0, uint32_t h1) { return (h0 & 0xFFFFu) | (h1 << 16); }

/* words of a group from its half lanes, lane j in half j mod 2 of word j / 2 */
static void pack(int fmt, int words, const double *lanes, uint32_t *w) {
  for (int i = 0; i < words; i++) w[i] = pair(half_bits(fmt, lanes[2 * i]), half_bits(fmt, lanes[2 * i + 1]));
}

static int route(int blk) { return blk == SMG_BLK_X ? SMG_RT_X : blk == SMG_BLK_Y ? SMG_RT_Y : SMG_RT_BCAST; }

static int blocks(int blk) { return blk == SMG_BLK_XY ? 2 : 1; }

/* n words into X, Y or both at reg, from operand words placed in the image */
static void load(case_t *c, int blk, int reg, int n, const uint32_t *w) {
  for (int i = 0; i < n; i++) smg_wr32(c->img, in_next + 4u * (uint32_t)i, w[i]);
  in_next += 4u * (uint32_t)n;
  smg_line1(c->p, smg_e_ld(SMG_J, n, route(blk), reg, R_IN, SMG_AM_POST, 2 * n));
}

static void load1(case_t *c, int blk, int reg, uint32_t w) { load(c, blk, reg, 1, &w); }

/* stores of measured words, each with the value the specification gives */
static uint32_t store_out(int blk, int reg, int n) {
  return smg_e_st(SMG_J, n, route(blk), reg, R_OUT, SMG_AM_POST, 2 * n);
}

static void note_words(int blk, int reg, int n, const uint32_t *want, const char *what) {
  for (int i = 0; i < n; i++) note(want[i], ~0u, "%s: %c%d", what, blk == SMG_BLK_Y ? 'Y' : 'X', reg + i);
}

static void expect_words(case_t *c, int blk, int reg, int n, const uint32_t *want, const char *what) {
  for (int b = SMG_BLK_X; b <= SMG_BLK_Y; b++) {
    if (!(blk & b)) continue;
    smg_line1(c->p, store_out(b, reg, n));
    note_words(b, reg, n, want, what);
  }
}

static void expect_word(case_t *c, int blk, int reg, uint32_t want, const char *what) {
  expect_words(c, blk, reg, 1, &want, what);
}

static void expect_j(case_t *c, int jreg, uint32_t want, uint32_t mask, const char *what) {
  smg_line1(c->p, smg_e_st(SMG_J, 1, SMG_RT_J, jreg, R_OUT, SMG_AM_POST, 2));
  note(want, mask, "%s", what);
}

static void expect_sys(case_t *c, int sysreg, uint32_t want, uint32_t mask, const char *what) {
  smg_line1(c->p, smg_e_mfs(R_V, sysreg));
  expect_j(c, R_V, want, mask, what);
}

static void fpsr_clear(case_t *c) { smg_line1(c->p, smg_e_mts(SMG_SR_FPSR, R_ZERO)); }

static void begin(case_t *c) {
  smg_prog_t *p = c->p;
  memset(&checks, 0, sizeof(checks));
  inexact_value = 0;
  hfma_events = 0;
  fma_events = 0;
  in_next = HFP_IN;
  line_const(p, SMG_J, R_IN, HFP_IN);
  line_const(p, SMG_J, R_OUT, HFP_OUT);
  line_const(p, SMG_J, R_FAULTS, 0);
}

static void end(case_t *c, int faults) {
  expect_j(c, R_FAULTS, (uint32_t)faults, ~0u, "exceptions taken by the case");
  mark(c->p, HFP_DONE);
  if (inexact_value || checks.overflow) c->p->error = 1;
}

/* Exception handler: ECAUSE and EPC, with FPSR and STATUS when asked, go to the measured words,
   then the line after the faulting one runs, as every faulting line fills one 16-byte slot. */
static void handler(case_t *c, int fp_state) {
  smg_prog_t *p = c->p;
  int over = smg_new_label(p), entry = smg_new_label(p);
  smg_emit_jump(p, over);
  smg_endl(p);
  smg_align16(p);
  smg_bind(p, entry);
  smg_line1(p, smg_e_mfs(R_V, SMG_SR_ECAUSE));
  smg_line2(p, smg_e_st(SMG_J, 1, SMG_RT_J, R_V, R_OUT, SMG_AM_POST, 2), smg_e_mfs(R_EPC, SMG_SR_EPC));
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, R_EPC, R_OUT, SMG_AM_POST, 2));
  if (fp_state) {
    smg_line1(p, smg_e_mfs(R_V, SMG_SR_FPSR));
    smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, R_V, R_OUT, SMG_AM_POST, 2));
    smg_line1(p, smg_e_mfs(R_V, SMG_SR_STATUS));
    smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, R_V, R_OUT, SMG_AM_POST, 2));
  }
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_AND, R_EPC, R_EPC, 0x7F0));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_EPC, R_EPC, 16));
  smg_line2(p, smg_e_mts(SMG_SR_EPC, R_EPC), smg_e_agui(SMG_J, SMG_A_ADD, R_FAULTS, R_FAULTS, 1));
  smg_line1(p, smg_e_rte());
  smg_bind(p, over);
  smg_emit_addr(p, SMG_J, R_T2, entry);
  smg_endl(p);
  smg_line1(p, smg_e_mts(SMG_SR_EVEC, R_T2));
}

/* a line alone in a 16-byte slot; returns its PC */
static uint32_t slot_line(smg_prog_t *p, int n, const uint32_t *w) {
  smg_align16(p);
  uint32_t pc = smg_here(p);
  smg_line(p, n, w);
  smg_pad_to(p, pc + 16u);
  return pc;
}

static void note_fault(int cause, int detail, uint32_t mask, uint32_t pc, const char *what) {
  note((uint32_t)cause | ((uint32_t)detail << 8), mask, "%s: ECAUSE", what);
  note(pc, ~0u, "%s: EPC", what);
}

/* FP exceptions from half lanes on lines that also store */

#define FP_STORE_J 12
#define FP_STORE_K 12
#define FPSR_BEFORE FL_DZ

static int victim_next;

static uint32_t victim(case_t *c) {
  uint32_t a = HFP_VICTIM + 32u * (uint32_t)victim_next;
  for (int i = 0; i < 8; i++)
    smg_wr32(c->img, a + 4u * (uint32_t)i, VICTIM_WORD + 16u * (uint32_t)victim_next + (uint32_t)i);
  victim_next++;
  return a;
}

/* the words at a victim address, loaded back into J and stored as measured words */
static void expect_victim(case_t *c, uint32_t addr, int words, int written, const uint32_t *stored, const char *what) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_K, FP_STORE_K, addr);
  for (int i = 0; i < words; i++) {
    smg_line1(p, smg_e_ld(SMG_K, 1, SMG_RT_J, R_V, FP_STORE_K, SMG_AM_OFF, 2 * i));
    expect_j(c, R_V, written ? stored[i] : smg_rd32(c->img, addr + 4u * (uint32_t)i), ~0u, what);
  }
}

static void expect_handler(uint32_t cause_flags, uint32_t pc, const char *what) {
  note_fault(SMG_EXC_FP, (int)cause_flags, 0xFFFFu, pc, what);
  note(FPSR_BEFORE, ~0u, "%s: FPSR in the handler", what);
  note(SMG_STATUS_EXC, ~0u, "%s: STATUS in the handler", what);
}

void case_hfp_fp_exc(case_t *c) {
  smg_prog_t *p = c->p;
  uint32_t w[8], pc, target;
  int faults = 0;
  if (!c->fpu_en) {
    p->error = 1;
    return;
  }
  begin(c);
  victim_next = 0;
  handler(c, 1);
  set_sysreg(p, SMG_SR_FPSR, FPSR_BEFORE);
  line_const(p, SMG_J, R_T0, 0x5A5A0001u);

  /* FP16 overflow in lane 1 of X, with a J store and a Y ALU write */
  w[0] = pair(fp16_bits(1), fp16_bits(32768));
  w[1] = pair(fp16_bits(1), fp16_bits(2));
  load(c, SMG_BLK_X, 8, 2, w);
  load1(c, SMG_BLK_X, 20, 0xC0DE0020u);
  load1(c, SMG_BLK_Y, 40, 0xC0DE0040u);
  target = victim(c);
  line_const(p, SMG_J, FP_STORE_J, target);
  set_sysreg(p, SMG_SR_FPCR, EN(FL_OF));
  {
    uint32_t line[3] = {smg_e_hfp(SMG_BLK_X, SMG_FMUL_HF, 20, 8, 9, SMG_SZ_1),
                        smg_e_st(SMG_J, 1, SMG_RT_J, R_T0, FP_STORE_J, SMG_AM_OFF, 0),
                        smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 40, 40, 40, SMG_SZ_1)};
    pc = slot_line(p, 3, line);
  }
  expect_handler(FL_OF, pc, "FMUL.HF overflow in X lane 1 beside a store");
  faults++;
  expect_word(c, SMG_BLK_X, 20, 0xC0DE0020u, "FMUL.HF destination after the fault");
  expect_word(c, SMG_BLK_Y, 40, 0xC0DE0040u, "ALU destination after the fault");
  expect_victim(c, target, 1, 0, NULL, "word under the faulting store");

  /* FP16 overflow in lane 3 of a Y pair only, with a K store of two Y words and an exact X FADD */
  w[0] = pair(fp16_bits(1), fp16_bits(2));
  w[1] = pair(fp16_bits(3), fp16_bits(-30000));
  w[2] = pair(fp16_bits(1), fp16_bits(1));
  w[3] = pair(fp16_bits(1), fp16_bits(3));
  load(c, SMG_BLK_Y, 8, 4, w);
  w[0] = 0xC0DE0120u;
  w[1] = 0xC0DE0121u;
  load(c, SMG_BLK_Y, 20, 2, w);
  load1(c, SMG_BLK_X, 8, fp32_bits(1.5));
  load1(c, SMG_BLK_X, 9, fp32_bits(2.25));
  load1(c, SMG_BLK_X, 22, 0xC0DE0122u);
  target = victim(c);
  line_const(p, SMG_K, FP_STORE_K, target);
  {
    uint32_t line[3] = {smg_e_hfp(SMG_BLK_Y, SMG_FMUL_HF, 20, 8, 10, SMG_SZ_2),
                        smg_e_st(SMG_K, 2, SMG_RT_Y, 20, FP_STORE_K, SMG_AM_OFF, 0),
                        smg_e_mac(SMG_BLK_X, SMG_FADD, 22, 8, 9, SMG_SZ_1)};
    pc = slot_line(p, 3, line);
  }
  expect_handler(FL_OF, pc, "FMUL.HF overflow in Y lane 3 beside a K store");
  faults++;
  w[0] = 0xC0DE0120u;
  w[1] = 0xC0DE0121u;
  expect_words(c, SMG_BLK_Y, 20, 2, w, "FMUL.HF destination after the fault");
  expect_word(c, SMG_BLK_X, 22, 0xC0DE0122u, "binary32 FADD destination after the fault");
  expect_victim(c, target, 2, 0, NULL, "words under the faulting K store");

  /* BF16 signalling NaN with NV enabled */
  load1(c, SMG_BLK_X, 8, pair(bf16_bits(1), 0x7F81u));
  load1(c, SMG_BLK_X, 9, pair(bf16_bits(1), bf16_bits(1)));
  load1(c, SMG_BLK_X, 24, 0xC0DE0024u);
  target = victim(c);
  line_const(p, SMG_J, FP_STORE_J, target);
  set_sysreg(p, SMG_SR_FPCR, EN(FL_NV));
  {
    uint32_t line[2] = {smg_e_hfp(SMG_BLK_X, SMG_FADD_BF, 24, 8, 9, SMG_SZ_1),
                        smg_e_st(SMG_J, 1, SMG_RT_X, 8, FP_STORE_J, SMG_AM_OFF, 0)};
    pc = slot_line(p, 2, line);
  }
  expect_handler(FL_NV, pc, "FADD.BF signalling NaN");
  faults++;
  expect_word(c, SMG_BLK_X, 24, 0xC0DE0024u, "FADD.BF destination after the fault");
  expect_victim(c, target, 1, 0, NULL, "word under the faulting store");

  /* BF16 2^97 x 2^97 in both blocks: overflow, not a wrapped exponent */
  load1(c, SMG_BLK_XY, 8, pair(0x7000u, bf16_bits(1)));
  load1(c, SMG_BLK_XY, 26, 0xC0DE0026u);
  target = victim(c);
  line_const(p, SMG_K, FP_STORE_K, target);
  set_sysreg(p, SMG_SR_FPCR, EN(FL_OF));
  {
    uint32_t line[2] = {smg_e_hfp(SMG_BLK_XY, SMG_FMUL_BF, 26, 8, 8, SMG_SZ_1),
                        smg_e_st(SMG_K, 1, SMG_RT_Y, 8, FP_STORE_K, SMG_AM_OFF, 0)};
    pc = slot_line(p, 2, line);
  }
  expect_handler(FL_OF, pc, "FMUL.BF 2^97 x 2^97");
  faults++;
  expect_word(c, SMG_BLK_XY, 26, 0xC0DE0026u, "FMUL.BF destination after the fault");
  expect_victim(c, target, 1, 0, NULL, "word under the faulting store");

  /* FP16 tiny inexact product with UF enabled */
  load1(c, SMG_BLK_Y, 8, pair(0x0401u, fp16_bits(1)));
  load1(c, SMG_BLK_Y, 9, pair(fp16_bits(0.25), fp16_bits(1)));
  load1(c, SMG_BLK_Y, 28, 0xC0DE0028u);
  target = victim(c);
  line_const(p, SMG_J, FP_STORE_J, target);
  set_sysreg(p, SMG_SR_FPCR, EN(FL_UF));
  {
    uint32_t line[2] = {smg_e_st(SMG_J, 1, SMG_RT_J, R_T0, FP_STORE_J, SMG_AM_OFF, 0),
                        smg_e_hfp(SMG_BLK_Y, SMG_FMUL_HF, 28, 8, 9, SMG_SZ_1)};
    pc = slot_line(p, 2, line);
  }
  expect_handler(FL_UF, pc, "FMUL.HF underflow");
  faults++;
  expect_word(c, SMG_BLK_Y, 28, 0xC0DE0028u, "FMUL.HF destination after the fault");
  expect_victim(c, target, 1, 0, NULL, "word under the faulting store");

  /* widening BF16 FMA overflowing binary32 */
  load1(c, SMG_BLK_X, 8, pair(0x7F00u, fp16_bits(1)));
  load1(c, SMG_BLK_X, 9, pair(bf16_bits(2), fp16_bits(1)));
  load1(c, SMG_BLK_X, 30, 0);
  target = victim(c);
  line_const(p, SMG_J, FP_STORE_J, target);
  set_sysreg(p, SMG_SR_FPCR, EN(FL_OF));
  {
    uint32_t line[2] = {smg_e_hfp(SMG_BLK_X, SMG_FMAW_H0_BF, 30, 8, 9, SMG_SZ_1),
                        smg_e_st(SMG_J, 1, SMG_RT_J, R_T0, FP_STORE_J, SMG_AM_OFF, 0)};
    pc = slot_line(p, 2, line);
  }
  expect_handler(FL_OF, pc, "FMAW.H0.BF binary32 overflow");
  faults++;
  expect_word(c, SMG_BLK_X, 30, 0, "FMAW.H0.BF destination after the fault");
  expect_victim(c, target, 1, 0, NULL, "word under the faulting store");

  /* FP16 conversion overflow with only NX enabled: the trapping flags are NX alone */
  load1(c, SMG_BLK_Y, 8, fp32_bits(1000000.0));
  load1(c, SMG_BLK_Y, 9, fp32_bits(1.0));
  load1(c, SMG_BLK_Y, 32, 0xC0DE0032u);
  target = victim(c);
  line_const(p, SMG_K, FP_STORE_K, target);
  set_sysreg(p, SMG_SR_FPCR, EN(FL_NX));
  {
    uint32_t line[2] = {smg_e_hfp(SMG_BLK_Y, SMG_FCVT_HF_S, 32, 8, 9, SMG_SZ_1),
                        smg_e_st(SMG_K, 1, SMG_RT_Y, 9, FP_STORE_K, SMG_AM_OFF, 0)};
    pc = slot_line(p, 2, line);
  }
  expect_handler(FL_NX, pc, "FCVT.HF.S overflow with NX enabled");
  faults++;
  expect_word(c, SMG_BLK_Y, 32, 0xC0DE0032u, "FCVT.HF.S destination after the fault");
  expect_victim(c, target, 1, 0, NULL, "word under the faulting store");

  /* a masked OF in X and an enabled NV in Y: only NV traps */
  load1(c, SMG_BLK_X, 8, pair(fp16_bits(32768), fp16_bits(1)));
  load1(c, SMG_BLK_X, 9, pair(fp16_bits(4), fp16_bits(1)));
  load1(c, SMG_BLK_Y, 8, pair(0xFF81u, bf16_bits(1)));
  load1(c, SMG_BLK_Y, 9, pair(bf16_bits(1), bf16_bits(1)));
  load1(c, SMG_BLK_XY, 34, 0xC0DE0034u);
  target = victim(c);
  line_const(p, SMG_J, FP_STORE_J, target);
  set_sysreg(p, SMG_SR_FPCR, EN(FL_NV));
  {
    uint32_t line[3] = {smg_e_hfp(SMG_BLK_X, SMG_FMUL_HF, 34, 8, 9, SMG_SZ_1),
                        smg_e_hfp(SMG_BLK_Y, SMG_FSUB_BF, 34, 8, 9, SMG_SZ_1),
                        smg_e_st(SMG_J, 1, SMG_RT_J, R_T0, FP_STORE_J, SMG_AM_OFF, 0)};
    pc = slot_line(p, 3, line);
  }
  expect_handler(FL_NV, pc, "OF masked in X, NV enabled in Y");
  faults++;
  expect_word(c, SMG_BLK_XY, 34, 0xC0DE0034u, "destinations after the fault");
  expect_victim(c, target, 1, 0, NULL, "word under the faulting store");

  /* NX with only OF enabled: no exception, the store and FPSR take effect */
  load1(c, SMG_BLK_X, 8, pair(fp16_bits(1 + ldexp(1, -10)), fp16_bits(3)));
  target = victim(c);
  line_const(p, SMG_J, FP_STORE_J, target);
  set_sysreg(p, SMG_SR_FPCR, EN(FL_OF));
  {
    uint32_t line[2] = {smg_e_hfp(SMG_BLK_X, SMG_FMUL_HF, 36, 8, 8, SMG_SZ_1),
                        smg_e_st(SMG_J, 1, SMG_RT_J, R_T0, FP_STORE_J, SMG_AM_OFF, 0)};
    slot_line(p, 2, line);
  }
  set_sysreg(p, SMG_SR_FPCR, 0);
  expect_word(c, SMG_BLK_X, 36, pair(fp16_bits(1 + ldexp(1, -9)), fp16_bits(9)), "FMUL.HF with NX masked");
  w[0] = 0x5A5A0001u;
  expect_victim(c, target, 1, 1, w, "word stored beside a masked flag");
  expect_sys(c, SMG_SR_FPSR, FPSR_BEFORE | FL_NX, ~0u, "FPSR after the masked NX");
  expect_sys(c, SMG_SR_STATUS, 0, ~0u, "STATUS after the returns");
  end(c, faults);
}

/* half and binary32 operations side by side in the two blocks of one line */

static void line_fpsr(case_t *c, int n, const uint32_t *line, uint32_t fpsr, const char *what) {
  fpsr_clear(c);
  smg_line(c->p, n, line);
  expect_sys(c, SMG_SR_FPSR, fpsr, ~0u, what);
}

void case_hfp_mixed(case_t *c) {
  smg_prog_t *p = c->p;
  uint32_t w[8], want[8];
  char what[64];
  if (!c->fpu_en) {
    p->error = 1;
    return;
  }
  begin(c);
  set_sysreg(p, SMG_SR_FPCR, 0);

  /* FP16 FMA in X, binary32 FMA in Y */
  {
    const double a[4] = {1, 2, 3, 1 + ldexp(1, -10)}, b[4] = {2, 2, 2, 1 + ldexp(1, -10)}, cc[4] = {1, 1, 1, 0};
    pack(FMT_HF, 2, a, w);
    load(c, SMG_BLK_X, 8, 2, w);
    pack(FMT_HF, 2, b, w);
    load(c, SMG_BLK_X, 12, 2, w);
    pack(FMT_HF, 2, cc, w);
    load(c, SMG_BLK_X, 16, 2, w);
    for (int i = 0; i < 4; i++) w[i] = fp32_bits(i + 1);
    load(c, SMG_BLK_Y, 8, 4, w);
    for (int i = 0; i < 4; i++) w[i] = fp32_bits(0.5);
    load(c, SMG_BLK_Y, 12, 4, w);
    for (int i = 0; i < 4; i++) w[i] = fp32_bits(10);
    load(c, SMG_BLK_Y, 16, 4, w);
    uint32_t line[2] = {smg_e_hfp(SMG_BLK_X, SMG_FMA_HF, 16, 8, 12, SMG_SZ_2),
                        smg_e_mac(SMG_BLK_Y, SMG_FMA, 16, 8, 12, SMG_SZ_4)};
    line_fpsr(c, 2, line, FL_NX, "FPSR: FMA.HF in X (lane 3 inexact), FMA in Y");
    want[0] = pair(fp16_bits(3), fp16_bits(5));
    want[1] = pair(fp16_bits(7), fp16_bits(1 + ldexp(1, -9)));
    expect_words(c, SMG_BLK_X, 16, 2, want, "FMA.HF beside a binary32 FMA");
    for (int i = 0; i < 4; i++) want[i] = fp32_bits(10.5 + 0.5 * i);
    expect_words(c, SMG_BLK_Y, 16, 4, want, "FMA beside an FMA.HF");
  }

  /* binary32 FADD in X, BF16 FMUL with one overflowing lane in Y */
  {
    const double yb[8] = {0, 2, 2, 2, 2, 2, 2, 2};
    for (int i = 0; i < 4; i++) w[i] = fp32_bits(i + 1);
    load(c, SMG_BLK_X, 8, 4, w);
    for (int i = 0; i < 4; i++) w[i] = fp32_bits(0.25);
    load(c, SMG_BLK_X, 12, 4, w);
    w[0] = pair(0x7000u, bf16_bits(1));
    w[1] = pair(bf16_bits(2), bf16_bits(3));
    w[2] = pair(bf16_bits(4), bf16_bits(5));
    w[3] = pair(bf16_bits(6), bf16_bits(7));
    load(c, SMG_BLK_Y, 8, 4, w);
    pack(FMT_BF, 4, yb, w);
    w[0] = pair(0x7000u, bf16_bits(2));
    load(c, SMG_BLK_Y, 12, 4, w);
    uint32_t line[2] = {smg_e_hfp(SMG_BLK_Y, SMG_FMUL_BF, 20, 8, 12, SMG_SZ_4),
                        smg_e_mac(SMG_BLK_X, SMG_FADD, 20, 8, 12, SMG_SZ_4)};
    line_fpsr(c, 2, line, FL_OF | FL_NX, "FPSR: FADD in X, FMUL.BF overflow in Y");
    for (int i = 0; i < 4; i++) want[i] = fp32_bits(i + 1.25);
    expect_words(c, SMG_BLK_X, 20, 4, want, "FADD beside an FMUL.BF");
    want[0] = pair(0x7F80u, bf16_bits(2));
    want[1] = pair(bf16_bits(4), bf16_bits(6));
    want[2] = pair(bf16_bits(8), bf16_bits(10));
    want[3] = pair(bf16_bits(12), bf16_bits(14));
    expect_words(c, SMG_BLK_Y, 20, 4, want, "FMUL.BF beside a binary32 FADD");
  }

  /* conversions to FP16 in X and from BF16 in Y, and an X ALU move of the old destination */
  {
    w[0] = fp32_bits(1);
    w[1] = fp32_bits(65504);
    w[2] = fp32_bits(-2.5);
    w[3] = fp32_bits(65520);
    load(c, SMG_BLK_X, 8, 4, w);
    w[0] = 0x12345678u;
    w[1] = 0x9ABCDEF0u;
    load(c, SMG_BLK_X, 24, 2, w);
    w[0] = pair(0x1111u, 0x4049u);
    w[1] = pair(0x2222u, 0x8001u);
    load(c, SMG_BLK_Y, 8, 2, w);
    uint32_t line[3] = {smg_e_hfp(SMG_BLK_X, SMG_FCVT_HF_S, 24, 8, 10, SMG_SZ_2),
                        smg_e_hfp(SMG_BLK_Y, SMG_FCVT_S_BF_H1, 24, 8, 0, SMG_SZ_2),
                        smg_e_alu(SMG_BLK_X, SMG_MOV, 28, 24, 0, SMG_SZ_2)};
    line_fpsr(c, 3, line, FL_OF | FL_NX, "FPSR: FCVT.HF.S with 65520 overflowing");
    want[0] = pair(fp16_bits(1), fp16_bits(-2.5));
    want[1] = pair(0x7BFFu, 0x7C00u);
    expect_words(c, SMG_BLK_X, 24, 2, want, "FCVT.HF.S");
    want[0] = 0x12345678u;
    want[1] = 0x9ABCDEF0u;
    expect_words(c, SMG_BLK_X, 28, 2, want, "ALU move of the FCVT destination in the same line");
    want[0] = 0x40490000u;
    want[1] = 0x80010000u;
    expect_words(c, SMG_BLK_Y, 24, 2, want, "FCVT.S.BF.HF_1 beside an FCVT.HF.S");
  }

  /* a widening FMA in both blocks, then a binary32 FMA and a conversion that use its result */
  {
    w[0] = pair(fp16_bits(1), fp16_bits(100));
    w[1] = pair(fp16_bits(2), fp16_bits(200));
    w[2] = pair(fp16_bits(3), fp16_bits(300));
    w[3] = pair(0x0001u, fp16_bits(400));
    load(c, SMG_BLK_XY, 8, 4, w);
    w[0] = w[1] = w[2] = pair(fp16_bits(0.5), fp16_bits(-1));
    w[3] = pair(fp16_bits(1024), fp16_bits(-1));
    load(c, SMG_BLK_XY, 12, 4, w);
    w[0] = w[1] = w[2] = fp32_bits(1);
    w[3] = 0;
    load(c, SMG_BLK_XY, 32, 4, w);
    for (int i = 0; i < 4; i++) w[i] = fp32_bits(2);
    load(c, SMG_BLK_X, 40, 4, w);
    for (int i = 0; i < 4; i++) w[i] = 0;
    load(c, SMG_BLK_X, 36, 4, w);
    fpsr_clear(c);
    smg_line1(p, smg_e_hfp(SMG_BLK_XY, SMG_FMAW_H0_HF, 32, 8, 12, SMG_SZ_4));
    smg_line2(p, smg_e_mac(SMG_BLK_X, SMG_FMA, 36, 32, 40, SMG_SZ_4),
              smg_e_hfp(SMG_BLK_Y, SMG_FCVT_HF_S, 36, 32, 34, SMG_SZ_2));
    expect_sys(c, SMG_SR_FPSR, 0, ~0u, "FPSR: FMAW.H0.HF with an FP16 subnormal, then FMA and FCVT.HF.S");
    want[0] = fp32_bits(1.5);
    want[1] = fp32_bits(2);
    want[2] = fp32_bits(2.5);
    want[3] = fp32_bits(ldexp(1, -14));
    expect_words(c, SMG_BLK_XY, 32, 4, want, "FMAW.H0.HF");
    want[0] = fp32_bits(3);
    want[1] = fp32_bits(4);
    want[2] = fp32_bits(5);
    want[3] = fp32_bits(ldexp(1, -13));
    expect_words(c, SMG_BLK_X, 36, 4, want, "FMA of the FMAW result");
    want[0] = pair(fp16_bits(1.5), fp16_bits(2.5));
    want[1] = pair(fp16_bits(2), 0x0400u);
    expect_words(c, SMG_BLK_Y, 36, 2, want, "FCVT.HF.S of the FMAW result");
  }

  /* BF16 inf - inf in X, FP16 minimumNumber with a quiet NaN and signed zeros in Y */
  {
    load1(c, SMG_BLK_X, 8, pair(0x7F80u, bf16_bits(1)));
    load1(c, SMG_BLK_X, 12, pair(0x7F80u, bf16_bits(0.5)));
    load1(c, SMG_BLK_Y, 8, pair(0x7E00u, 0x8000u));
    load1(c, SMG_BLK_Y, 12, pair(fp16_bits(2), 0x0000u));
    uint32_t line[2] = {smg_e_hfp(SMG_BLK_X, SMG_FSUB_BF, 44, 8, 12, SMG_SZ_1),
                        smg_e_hfp(SMG_BLK_Y, SMG_FMIN_HF, 44, 8, 12, SMG_SZ_1)};
    line_fpsr(c, 2, line, FL_NV, "FPSR: FSUB.BF inf - inf, FMIN.HF with a quiet NaN");
    expect_word(c, SMG_BLK_X, 44, pair(0x7FC0u, bf16_bits(0.5)), "FSUB.BF inf - inf gives the BF16 default NaN");
    expect_word(c, SMG_BLK_Y, 44, pair(fp16_bits(2), 0x8000u), "FMIN.HF");
  }

  /* SIMD FNMS.HF with other values in each block, beside a store of the X result above */
  {
    load1(c, SMG_BLK_X, 8, pair(fp16_bits(2), fp16_bits(3)));
    load1(c, SMG_BLK_X, 12, pair(fp16_bits(4), fp16_bits(5)));
    load1(c, SMG_BLK_X, 46, pair(fp16_bits(1), fp16_bits(1)));
    load1(c, SMG_BLK_Y, 8, pair(fp16_bits(0.5), fp16_bits(-1)));
    load1(c, SMG_BLK_Y, 12, pair(fp16_bits(0.5), fp16_bits(8)));
    load1(c, SMG_BLK_Y, 46, pair(fp16_bits(0.25), fp16_bits(-8)));
    fpsr_clear(c);
    smg_line2(p, smg_e_hfp(SMG_BLK_XY, SMG_FNMS_HF, 46, 8, 12, SMG_SZ_1), store_out(SMG_BLK_X, 44, 1));
    note(pair(0x7FC0u, bf16_bits(0.5)), ~0u, "X44 stored beside the FNMS.HF");
    expect_sys(c, SMG_SR_FPSR, 0, ~0u, "FPSR: SIMD FNMS.HF");
    expect_word(c, SMG_BLK_X, 46, pair(fp16_bits(7), fp16_bits(14)), "FNMS.HF in X");
    expect_word(c, SMG_BLK_Y, 46, pair(0x0000u, 0x0000u), "FNMS.HF in Y, exact zeros");
  }

  /* BF16 maximumNumber with a signalling NaN in X, an FP16 tie in Y */
  {
    load1(c, SMG_BLK_X, 8, pair(bf16_bits(1), 0x7F81u));
    load1(c, SMG_BLK_X, 12, pair(bf16_bits(2), bf16_bits(3)));
    load1(c, SMG_BLK_Y, 8, pair(fp16_bits(1), fp16_bits(2048)));
    load1(c, SMG_BLK_Y, 12, pair(fp16_bits(1), fp16_bits(1)));
    uint32_t line[2] = {smg_e_hfp(SMG_BLK_X, SMG_FMAX_BF, 48, 8, 12, SMG_SZ_1),
                        smg_e_hfp(SMG_BLK_Y, SMG_FADD_HF, 48, 8, 12, SMG_SZ_1)};
    line_fpsr(c, 2, line, FL_NV | FL_NX, "FPSR: FMAX.BF signalling NaN, FADD.HF tie");
    expect_word(c, SMG_BLK_X, 48, pair(bf16_bits(2), bf16_bits(3)), "FMAX.BF");
    expect_word(c, SMG_BLK_Y, 48, pair(fp16_bits(2), fp16_bits(2048)), "FADD.HF 2048 + 1 to even");
  }

  /* sign operations on NaNs raise nothing */
  {
    w[0] = pair(0xFC01u, 0x8000u);
    w[1] = pair(0xFBFFu, 0x7E55u);
    load(c, SMG_BLK_X, 8, 2, w);
    load1(c, SMG_BLK_Y, 8, pair(0x7F81u, 0x0000u));
    uint32_t line[2] = {smg_e_hfp(SMG_BLK_X, SMG_FABS_HF, 50, 8, 0, SMG_SZ_2),
                        smg_e_hfp(SMG_BLK_Y, SMG_FNEG_BF, 50, 8, 0, SMG_SZ_1)};
    line_fpsr(c, 2, line, 0, "FPSR: FABS.HF and FNEG.BF of signalling NaNs");
    want[0] = pair(0x7C01u, 0x0000u);
    want[1] = pair(0x7BFFu, 0x7E55u);
    expect_words(c, SMG_BLK_X, 50, 2, want, "FABS.HF");
    expect_word(c, SMG_BLK_Y, 50, pair(0xFF81u, 0x8000u), "FNEG.BF");
  }

  /* conversions from FP16 halves to binary32 */
  {
    w[0] = pair(0x7C01u, 0x1234u);
    w[1] = pair(0x0001u, 0x4321u);
    load(c, SMG_BLK_X, 8, 2, w);
    load1(c, SMG_BLK_Y, 8, pair(0x5555u, 0xFC00u));
    uint32_t line[2] = {smg_e_hfp(SMG_BLK_X, SMG_FCVT_S_HF_H0, 52, 8, 0, SMG_SZ_2),
                        smg_e_hfp(SMG_BLK_Y, SMG_FCVT_S_HF_H1, 52, 8, 0, SMG_SZ_1)};
    line_fpsr(c, 2, line, FL_NV, "FPSR: FCVT.S.HF of a signalling NaN");
    want[0] = 0x7FC00000u;
    want[1] = fp32_bits(ldexp(1, -24));
    expect_words(c, SMG_BLK_X, 52, 2, want, "FCVT.S.HF.H0");
    expect_word(c, SMG_BLK_Y, 52, 0xFF800000u, "FCVT.S.HF.HF_1");
  }

  /* ties to BF16 and binary32 under nearest-away, then nearest-even */
  {
    load1(c, SMG_BLK_X, 8, 0x3F808000u);
    load1(c, SMG_BLK_X, 9, 0xBF818000u);
    load1(c, SMG_BLK_Y, 8, fp32_bits(1));
    load1(c, SMG_BLK_Y, 9, fp32_bits(ldexp(1, -24)));
    set_sysreg(p, SMG_SR_FPCR, 4);
    uint32_t line[2] = {smg_e_hfp(SMG_BLK_X, SMG_FCVT_BF_S, 54, 8, 9, SMG_SZ_1),
                        smg_e_mac(SMG_BLK_Y, SMG_FADD, 54, 8, 9, SMG_SZ_1)};
    line_fpsr(c, 2, line, FL_NX, "FPSR: ties under nearest-away");
    set_sysreg(p, SMG_SR_FPCR, 0);
    line[0] = smg_e_hfp(SMG_BLK_X, SMG_FCVT_BF_S, 55, 8, 9, SMG_SZ_1);
    line[1] = smg_e_mac(SMG_BLK_Y, SMG_FADD, 55, 8, 9, SMG_SZ_1);
    line_fpsr(c, 2, line, FL_NX, "FPSR: ties under nearest-even");
    expect_word(c, SMG_BLK_X, 54, pair(0x3F81u, 0xBF82u), "FCVT.BF.S ties away from zero");
    expect_word(c, SMG_BLK_Y, 54, 0x3F800001u, "FADD tie away from zero");
    expect_word(c, SMG_BLK_X, 55, pair(0x3F80u, 0xBF82u), "FCVT.BF.S ties to even");
    expect_word(c, SMG_BLK_Y, 55, 0x3F800000u, "FADD tie to even");
  }

  /* FP16 and BF16 overflow in both signs under every rounding mode */
  {
    static const uint32_t hf_want[5] = {0xFC007C00u, 0xFBFF7BFFu, 0xFC007BFFu, 0xFBFF7C00u, 0xFC007C00u};
    static const uint32_t bf_want[5] = {0xFF807F80u, 0xFF7F7F7Fu, 0xFF807F7Fu, 0xFF7F7F80u, 0xFF807F80u};
    load1(c, SMG_BLK_X, 8, pair(0x7800u, 0xF800u));
    load1(c, SMG_BLK_X, 9, pair(0x4000u, 0x4000u));
    load1(c, SMG_BLK_Y, 8, pair(0x7000u, 0xF000u));
    load1(c, SMG_BLK_Y, 9, pair(0x7000u, 0x7000u));
    for (int rm = 0; rm < 5; rm++) {
      set_sysreg(p, SMG_SR_FPCR, (uint32_t)rm);
      uint32_t line[2] = {smg_e_hfp(SMG_BLK_X, SMG_FMUL_HF, 56 + rm, 8, 9, SMG_SZ_1),
                          smg_e_hfp(SMG_BLK_Y, SMG_FMUL_BF, 56 + rm, 8, 9, SMG_SZ_1)};
      snprintf(what, sizeof(what), "FPSR: overflow under RM %d", rm);
      line_fpsr(c, 2, line, FL_OF | FL_NX, what);
    }
    set_sysreg(p, SMG_SR_FPCR, 0);
    for (int rm = 0; rm < 5; rm++) {
      snprintf(what, sizeof(what), "FMUL.HF overflow under RM %d", rm);
      expect_word(c, SMG_BLK_X, 56 + rm, hf_want[rm], what);
      snprintf(what, sizeof(what), "FMUL.BF overflow under RM %d", rm);
      expect_word(c, SMG_BLK_Y, 56 + rm, bf_want[rm], what);
    }
  }
  end(c, 0);
}

/* FCMP over half lanes, and branches on the flags it sets */

static uint32_t xf_now, yf_now;

static void lanes16(const uint16_t *lanes, int words, uint32_t *w) {
  for (int i = 0; i < words; i++) w[i] = pair(lanes[2 * i], lanes[2 * i + 1]);
}

/* every condition of the block's flags as a branch, and EQ inverted: bit k set when condition k
   fell through, bit 4 when EQ holds */
static void branch_probe(case_t *c, int blk, uint32_t flags, const char *what) {
  smg_prog_t *p = c->p;
  int base = blk == SMG_BLK_X ? SMG_C_XEQ : SMG_C_YEQ;
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_MOV, R_PATH, 0, 0));
  for (int k = 0; k < 4; k++) {
    int skip = smg_new_label(p);
    smg_emit_br(p, base + k, 0, skip);
    smg_endl(p);
    smg_line1(p, smg_e_agui(SMG_J, SMG_A_OR, R_PATH, R_PATH, 1 << k));
    smg_bind(p, skip);
  }
  int skip = smg_new_label(p);
  smg_emit_br(p, base, 1, skip);
  smg_endl(p);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_OR, R_PATH, R_PATH, 0x10));
  smg_bind(p, skip);
  char text[96];
  snprintf(text, sizeof(text), "%s: branches on %cF", what, blk == SMG_BLK_X ? 'X' : 'Y');
  expect_j(c, R_PATH, (~flags & 0xFu) | ((flags & XF_EQ) ? 0x10u : 0u), ~0u, text);
}

static void fcmp(case_t *c, int fmt, int blk, int sz, const uint16_t *ax, const uint16_t *bx, uint32_t xf,
                 const uint16_t *ay, const uint16_t *by, uint32_t yf, uint32_t fpsr, int probe, const char *what) {
  smg_prog_t *p = c->p;
  int words = 1 << sz;
  uint32_t w[4];
  char text[96];
  if (blk & SMG_BLK_X) {
    lanes16(ax, words, w);
    load(c, SMG_BLK_X, 8, words, w);
    lanes16(bx, words, w);
    load(c, SMG_BLK_X, 12, words, w);
    xf_now = xf;
  }
  if (blk & SMG_BLK_Y) {
    lanes16(ay, words, w);
    load(c, SMG_BLK_Y, 8, words, w);
    lanes16(by, words, w);
    load(c, SMG_BLK_Y, 12, words, w);
    yf_now = yf;
  }
  fpsr_clear(c);
  smg_line1(p, smg_e_hfp(blk, fmt == FMT_BF ? SMG_FCMP_BF : SMG_FCMP_HF, 0, 8, 12, sz));
  snprintf(text, sizeof(text), "%s: FLAGS", what);
  expect_sys(c, SMG_SR_FLAGS, xf_now | (yf_now << 4), 0xFFu, text);
  snprintf(text, sizeof(text), "%s: FPSR", what);
  expect_sys(c, SMG_SR_FPSR, fpsr, ~0u, text);
  if (probe & SMG_BLK_X) branch_probe(c, SMG_BLK_X, xf_now, what);
  if (probe & SMG_BLK_Y) branch_probe(c, SMG_BLK_Y, yf_now, what);
}

#define HF_1 0x3C00u
#define HF_2 0x4000u
#define HF_3 0x4200u
#define HF_4 0x4400u
#define HF_5 0x4500u
#define HF_6 0x4600u
#define HF_7 0x4700u
#define HF_8 0x4800u
#define BF_1 0x3F80u
#define BF_2 0x4000u
#define BF_3 0x4040u
#define BF_4 0x4080u
#define BF_5 0x40A0u
#define BF_6 0x40C0u
#define BF_7 0x40E0u
#define BF_8 0x4100u
#define BF_9 0x4110u

void case_hfp_fcmp(case_t *c) {
  smg_prog_t *p = c->p;
  if (!c->fpu_en) {
    p->error = 1;
    return;
  }
  begin(c);
  set_sysreg(p, SMG_SR_FPCR, 0);
  xf_now = 0;
  yf_now = 0;

  /* FP16, one word */
  {
    const uint16_t a[2] = {HF_1, HF_2}, b[2] = {HF_1, HF_2};
    fcmp(c, FMT_HF, SMG_BLK_X, SMG_SZ_1, a, b, XF_EQ | XF_LE, NULL, NULL, 0, 0, SMG_BLK_X, "FCMP.HF X equal");
  }
  {
    const uint16_t a[2] = {HF_1, 0xC000u}, b[2] = {0x3E00u, HF_3};
    fcmp(c, FMT_HF, SMG_BLK_X, SMG_SZ_1, a, b, XF_LT | XF_LE, NULL, NULL, 0, 0, SMG_BLK_X, "FCMP.HF X less");
  }
  {
    const uint16_t a[2] = {0x0001u, 0x8001u}, b[2] = {0x0002u, 0x0001u};
    fcmp(c, FMT_HF, SMG_BLK_Y, SMG_SZ_1, NULL, NULL, 0, a, b, XF_LT | XF_LE, 0, 0, "FCMP.HF Y subnormals less");
  }

  /* FP16, two words */
  {
    const uint16_t a[4] = {HF_1, HF_2, HF_3, HF_4}, b[4] = {HF_1, HF_2, HF_3, HF_5};
    fcmp(c, FMT_HF, SMG_BLK_Y, SMG_SZ_2, NULL, NULL, 0, a, b, XF_LE, 0, SMG_BLK_Y, "FCMP.HF Y last lane less");
  }
  {
    const uint16_t a[4] = {0x8000u, HF_2, 0xFC00u, 0x0001u}, b[4] = {0x0000u, HF_2, 0xFC00u, 0x0001u};
    fcmp(c, FMT_HF, SMG_BLK_Y, SMG_SZ_2, NULL, NULL, 0, a, b, XF_EQ | XF_LE, 0, 0, "FCMP.HF Y -0, -inf, subnormal");
  }
  {
    const uint16_t a[4] = {0x7C00u, 0xFC00u, 0x7BFFu, HF_1}, b[4] = {0x7BFFu, 0xFBFFu, 0x7C00u, HF_1};
    fcmp(c, FMT_HF, SMG_BLK_X, SMG_SZ_2, a, b, 0, NULL, NULL, 0, 0, SMG_BLK_X, "FCMP.HF X inf against max");
  }

  /* FP16, four words */
  {
    const uint16_t a[8] = {HF_1, HF_1, HF_1, HF_1, HF_1, HF_1, HF_1, HF_3},
                   b[8] = {HF_2, HF_2, HF_2, HF_2, HF_2, HF_2, HF_2, HF_2};
    fcmp(c, FMT_HF, SMG_BLK_X, SMG_SZ_4, a, b, 0, NULL, NULL, 0, 0, 0, "FCMP.HF X lane 7 greater");
  }
  {
    const uint16_t a[8] = {HF_1, HF_2, HF_3, HF_4, HF_5, HF_6, HF_7, 0x7E00u},
                   b[8] = {HF_1, HF_2, HF_3, HF_4, HF_5, HF_6, HF_7, HF_5};
    fcmp(c, FMT_HF, SMG_BLK_X, SMG_SZ_4, a, b, XF_UN, NULL, NULL, 0, 0, SMG_BLK_X, "FCMP.HF X quiet NaN in lane 7");
  }
  {
    const uint16_t x[8] = {HF_1, HF_2, HF_3, HF_4, HF_5, HF_6, HF_7, HF_8};
    const uint16_t ya[8] = {HF_1, HF_2, HF_3, HF_4, HF_5, 0x7D00u, HF_7, HF_8};
    fcmp(c, FMT_HF, SMG_BLK_XY, SMG_SZ_4, x, x, XF_EQ | XF_LE, ya, x, XF_UN, FL_NV, SMG_BLK_XY,
         "FCMP.HF XY signalling NaN in Y lane 5");
  }

  /* the same words as FP16 NaNs and as BF16 numbers */
  {
    const uint16_t a[2] = {0x7C01u, 0x7F80u};
    fcmp(c, FMT_BF, SMG_BLK_X, SMG_SZ_1, a, a, XF_EQ | XF_LE, NULL, NULL, 0, 0, SMG_BLK_X, "FCMP.BF X 7C01 and 7F80");
    fcmp(c, FMT_HF, SMG_BLK_X, SMG_SZ_1, a, a, XF_UN, NULL, NULL, 0, FL_NV, SMG_BLK_X, "FCMP.HF X 7C01 and 7F80");
  }

  /* BF16 */
  {
    const uint16_t a[4] = {BF_1, BF_2, BF_3, BF_4}, b[4] = {BF_2, BF_3, BF_4, BF_5};
    fcmp(c, FMT_BF, SMG_BLK_Y, SMG_SZ_2, NULL, NULL, 0, a, b, XF_LT | XF_LE, 0, SMG_BLK_Y, "FCMP.BF Y less");
  }
  {
    const uint16_t xa[8] = {BF_1, BF_2, BF_3, BF_4, BF_5, BF_6, BF_7, BF_8},
                   xb[8] = {BF_1, BF_3, BF_4, BF_5, BF_6, BF_7, BF_8, BF_9};
    const uint16_t ya[8] = {BF_1, BF_2, BF_3, 0x7FC0u, BF_5, BF_6, BF_7, BF_8};
    fcmp(c, FMT_BF, SMG_BLK_XY, SMG_SZ_4, xa, xb, XF_LE, ya, xa, XF_UN, 0, SMG_BLK_Y,
         "FCMP.BF XY lane 0 equal in X, quiet NaN in Y lane 3");
  }
  {
    const uint16_t a[8] = {0xFF80u, 0xBF80u, 0x8000u, 0x0000u, 0x0001u, BF_1, 0x7F7Fu, 0x7F80u};
    const uint16_t b[8] = {0xFF80u, 0xBF80u, 0x0000u, 0x8000u, 0x0001u, BF_1, 0x7F7Fu, 0x7F80u};
    fcmp(c, FMT_BF, SMG_BLK_X, SMG_SZ_4, a, b, XF_EQ | XF_LE, NULL, NULL, 0, 0, 0,
         "FCMP.BF X infinities, zeros, subnormal");
  }
  {
    const uint16_t a[8] = {BF_1, BF_2, BF_3, BF_4, BF_5, BF_6, BF_7, BF_8},
                   b[8] = {BF_1, BF_2, BF_3, BF_4, BF_5, BF_6, 0xFF81u, BF_8};
    fcmp(c, FMT_BF, SMG_BLK_Y, SMG_SZ_4, NULL, NULL, 0, a, b, XF_UN, FL_NV, SMG_BLK_Y,
         "FCMP.BF Y signalling NaN in b lane 6");
  }
  end(c, 0);
}

/* broadcast forms: packed b = b[0].h0, widening b = b[0].h[s]; the words around b[0] hold other values */

static int hfma_op(int op) { return (op & 0xF) >= 2 && (op & 0xF) <= 0xB && op < 0x20; }

static void bcast_packed(case_t *c, int fmt, int op, int blk, int sz, int rs2, const double *a, const double *b8,
                         const double *cc, const double *want, const char *what) {
  int words = 1 << sz;
  uint32_t w[4];
  pack(fmt, words, a, w);
  load(c, blk, 8, words, w);
  pack(fmt, 4, b8, w);
  load(c, blk, 12, 4, w);
  pack(fmt, words, cc, w);
  load(c, blk, 16, words, w);
  smg_line1(c->p, smg_e_hfp(blk, op, 16, 8, rs2, sz));
  if (hfma_op(op)) hfma_events += 2L * words * blocks(blk);
  pack(fmt, words, want, w);
  expect_words(c, blk, 16, words, w, what);
}

/* a and b words given as (h0, h1) pairs; c and the results in binary32 */
static void bcast_wide(case_t *c, int fmt, int op, int blk, int sz, int rs2, const double *a, const double *b8,
                       const double *cc, const double *want, const char *what) {
  int words = 1 << sz;
  uint32_t w[4];
  pack(fmt, words, a, w);
  load(c, blk, 8, words, w);
  pack(fmt, 4, b8, w);
  load(c, blk, 12, 4, w);
  for (int i = 0; i < words; i++) w[i] = fp32_bits(cc[i]);
  load(c, blk, 16, words, w);
  smg_line1(c->p, smg_e_hfp(blk, op, 16, 8, rs2, sz));
  fma_events += (long)words * blocks(blk);
  for (int i = 0; i < words; i++) w[i] = fp32_bits(want[i]);
  expect_words(c, blk, 16, words, w, what);
}

#define C_START0 5
#define C_START1 6
#define C_END0 7
#define C_END1 8

static void counters_open(case_t *c) {
  hfma_events = 0;
  fma_events = 0;
  smg_line1(c->p, smg_e_mfs(C_START0, SMG_SR_HFMA_OPS));
  smg_line1(c->p, smg_e_mfs(C_START1, SMG_SR_FMA_OPS));
}

static void counters_close(case_t *c, const char *what) {
  smg_prog_t *p = c->p;
  char text[96];
  smg_line1(p, smg_e_mfs(C_END0, SMG_SR_HFMA_OPS));
  smg_line1(p, smg_e_mfs(C_END1, SMG_SR_FMA_OPS));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, C_END0, C_END0, C_START0));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, C_END1, C_END1, C_START1));
  snprintf(text, sizeof(text), "HFMA_OPS over the %s", what);
  expect_j(c, C_END0, (uint32_t)hfma_events, ~0u, text);
  snprintf(text, sizeof(text), "FMA_OPS over the %s", what);
  expect_j(c, C_END1, (uint32_t)fma_events, ~0u, text);
}

void case_hfp_bcast(case_t *c) {
  smg_prog_t *p = c->p;
  const double q = ldexp(1, -7);
  if (!c->fpu_en) {
    p->error = 1;
    return;
  }
  begin(c);
  set_sysreg(p, SMG_SR_FPCR, 0);
  fpsr_clear(c);
  counters_open(c);

  /* packed FP16 */
  {
    const double a[8] = {1, 2, 3, 4, 5, 6, 7, 8}, b[8] = {7, 9, 3, 5, 11, 13, -1, -2},
                 cc[8] = {99, 99, 99, 99, 99, 99, 99, 99};
    const double want[8] = {3, 6, 9, 12, 15, 18, 21, 24};
    bcast_packed(c, FMT_HF, SMG_FMUL_B_HF, SMG_BLK_X, SMG_SZ_4, 13, a, b, cc, want, "FMUL.B.HF quad, b = X13.h0");
  }
  {
    const double a[4] = {1.5, -2, 0.25, 10}, b[8] = {0.5, 6, 1, 1, -4, 7, 2, 2}, cc[4] = {0.5, 1, 100, -3};
    const double want[4] = {-5.5, 9, 99, -43};
    bcast_packed(c, FMT_HF, SMG_FMA_B_HF, SMG_BLK_Y, SMG_SZ_2, 14, a, b, cc, want, "FMA.B.HF pair, b = Y14.h0");
  }
  {
    const double a[2] = {1.5, -2}, b[8] = {9, 9, 9, 9, 9, 9, -4, 0.5}, cc[2] = {2, 3}, want[2] = {8, -5};
    bcast_packed(c, FMT_HF, SMG_FMS_B_HF, SMG_BLK_XY, SMG_SZ_1, 15, a, b, cc, want, "FMS.B.HF SIMD, b = 15.h0");
  }
  {
    const double a[8] = {1, 2, 3, 4, 0.5, -0.5, 0.25, 0}, b[8] = {2, 8, 3, 3, 3, 3, 3, 3},
                 cc[8] = {1, 1, 1, 1, 1, 1, 1, 1};
    const double want[8] = {-3, -5, -7, -9, -2, 0, -1.5, -1};
    bcast_packed(c, FMT_HF, SMG_FNMA_B_HF, SMG_BLK_X, SMG_SZ_4, 12, a, b, cc, want, "FNMA.B.HF quad, b = X12.h0");
  }
  {
    const double a[8] = {1, 2, 3, 4, 5, 6, 7, 8}, b[8] = {1, 1, 0.5, 4, 1, 1, 1, 1};
    const double cc[8] = {0.5, 0.5, 0.5, 0.5, 0.5, 0.5, 0.5, 0.5}, want[8] = {0, 0.5, 1, 1.5, 2, 2.5, 3, 3.5};
    bcast_packed(c, FMT_HF, SMG_FNMS_B_HF, SMG_BLK_Y, SMG_SZ_4, 13, a, b, cc, want, "FNMS.B.HF quad, b = Y13.h0");
  }

  /* packed BF16 */
  {
    const double a[8] = {1, 2, 3, 4, 5, 6, 7, 8}, b[8] = {2, 2, 2, 2, 2, 2, 0.5, 3}, cc[8] = {0, 0, 0, 0, 0, 0, 0, 0};
    const double want[8] = {0.5, 1, 1.5, 2, 2.5, 3, 3.5, 4};
    bcast_packed(c, FMT_BF, SMG_FMUL_B_BF, SMG_BLK_X, SMG_SZ_4, 15, a, b, cc, want, "FMUL.B.BF quad, b = X15.h0");
  }
  {
    const double a[4] = {1.5, -2, 0.25, 10}, b[8] = {1, 1, -4, 5, 1, 1, 1, 1}, cc[4] = {0.5, 1, 100, -3};
    const double want[4] = {-5.5, 9, 99, -43};
    bcast_packed(c, FMT_BF, SMG_FMA_B_BF, SMG_BLK_XY, SMG_SZ_2, 13, a, b, cc, want, "FMA.B.BF SIMD pair, b = 13.h0");
  }
  {
    const double a[2] = {3, 0.75}, b[8] = {2, -1, 5, 5, 5, 5, 5, 5}, cc[2] = {10, 1}, want[2] = {4, -0.5};
    bcast_packed(c, FMT_BF, SMG_FMS_B_BF, SMG_BLK_Y, SMG_SZ_1, 12, a, b, cc, want, "FMS.B.BF single, b = Y12.h0");
  }
  {
    const double a[4] = {1, 2, 3, 4}, b[8] = {3, 3, 3, 3, -1, 2, 3, 3}, cc[4] = {0.5, 0.5, 0.5, 0.5};
    const double want[4] = {0.5, 1.5, 2.5, 3.5};
    bcast_packed(c, FMT_BF, SMG_FNMA_B_BF, SMG_BLK_X, SMG_SZ_2, 14, a, b, cc, want, "FNMA.B.BF pair, b = X14.h0");
  }
  {
    const double a[8] = {1, 2, 3, 4, 5, 6, 7, 8}, b[8] = {1, 1, 0.25, 16, 1, 1, 1, 1};
    const double cc[8] = {1, 1, 1, 1, 1, 1, 1, 1}, want[8] = {-0.75, -0.5, -0.25, 0, 0.25, 0.5, 0.75, 1};
    bcast_packed(c, FMT_BF, SMG_FNMS_B_BF, SMG_BLK_XY, SMG_SZ_4, 13, a, b, cc, want, "FNMS.B.BF SIMD quad, b = 13.h0");
  }
  expect_sys(c, SMG_SR_FPSR, 0, ~0u, "FPSR after the exact packed B forms");

  /* one rounding: (1 + 2^-7)^2 and 3 (1 + 2^-7) in BF16 */
  fpsr_clear(c);
  {
    const double a[2] = {1 + q, 3}, b[8] = {1 + q, 1, 2, 2, 2, 2, 2, 2}, cc[2] = {0, 0};
    const double want[2] = {1 + 2 * q, 3 + 4 * q};
    bcast_packed(c, FMT_BF, SMG_FMUL_B_BF, SMG_BLK_X, SMG_SZ_1, 12, a, b, cc, want,
                 "FMUL.B.BF rounded to nearest even");
  }
  expect_sys(c, SMG_SR_FPSR, FL_NX, ~0u, "FPSR after the rounded FMUL.B.BF");
  counters_close(c, "packed B forms");

  /* widening B forms */
  fpsr_clear(c);
  counters_open(c);
  {
    const double a[8] = {1, 100, 2, 200, 3, 300, 3 * ldexp(1, -24), 400}, b[8] = {8, 8, 0.25, 1024, 8, 8, 8, 8};
    const double cc[4] = {10, 20, 30, 0}, want[4] = {10.25, 20.5, 30.75, 3 * ldexp(1, -26)};
    bcast_wide(c, FMT_HF, SMG_FMAW_B_H0_HF, SMG_BLK_X, SMG_SZ_4, 13, a, b, cc, want, "FMAW.B.H0.HF, b = X13.h0");
  }
  {
    const double a[4] = {7, 3, 7, -5}, b[8] = {1, 1, 1, 1, 7, -0.5, 1, 1}, cc[2] = {1, 1}, want[2] = {-0.5, 3.5};
    bcast_wide(c, FMT_HF, SMG_FMAW_B_H1_HF, SMG_BLK_Y, SMG_SZ_2, 14, a, b, cc, want, "FMAW.B.HF_1.HF, b = Y14.h1");
  }
  {
    const double a[8] = {0.5, 1, 0.5, 2, 0.5, 3, 0.5, 4}, b[8] = {1, 1, 1, 1, 1, 1, 100, 0.5};
    const double cc[4] = {8, 8, 8, 8}, want[4] = {7.5, 7, 6.5, 6};
    bcast_wide(c, FMT_BF, SMG_FMSW_B_H1_BF, SMG_BLK_XY, SMG_SZ_4, 15, a, b, cc, want, "FMSW.B.HF_1.BF SIMD, b = 15.h1");
  }
  {
    const double a[2] = {6, 9}, b[8] = {-0.125, 64, 1, 1, 1, 1, 1, 1}, cc[1] = {1}, want[1] = {1.75};
    bcast_wide(c, FMT_BF, SMG_FMSW_B_H0_BF, SMG_BLK_X, SMG_SZ_1, 12, a, b, cc, want, "FMSW.B.H0.BF, b = X12.h0");
  }
  {
    const double a[4] = {1024, 9, -3, 9}, b[8] = {1, 1, 1, 1, ldexp(1, -15), 5, 1, 1}, cc[2] = {0.5, 0};
    const double want[2] = {0.5 + ldexp(1, -5), -3 * ldexp(1, -15)};
    bcast_wide(c, FMT_HF, SMG_FMAW_B_H0_HF, SMG_BLK_XY, SMG_SZ_2, 14, a, b, cc, want, "FMAW.B.H0.HF, subnormal b");
  }
  {
    const double a[4] = {1, 2, 1, 3}, b[8] = {1, 4, 1, 0.5, 9, 9, 9, 9}, cc[2] = {1, 1}, want[2] = {9, 2.5};
    bcast_wide(c, FMT_BF, SMG_FMAW_H1_BF, SMG_BLK_X, SMG_SZ_2, 12, a, b, cc, want, "FMAW.HF_1.BF, b per word");
  }
  {
    const double a[8] = {1, 0, 2, 0, 3, 0, 4, 0}, b[8] = {4, 0, 3, 0, 2, 0, 1, 0};
    const double cc[4] = {10, 10, 10, 10}, want[4] = {6, 4, 4, 6};
    bcast_wide(c, FMT_HF, SMG_FMSW_H0_HF, SMG_BLK_Y, SMG_SZ_4, 12, a, b, cc, want, "FMSW.H0.HF, b per word");
  }
  expect_sys(c, SMG_SR_FPSR, 0, ~0u, "FPSR after the exact widening forms");

  /* the widened product is exact and the sum rounds once, in binary32 */
  fpsr_clear(c);
  {
    const double a[2] = {2, 1 + q}, b[8] = {1, 1, 2, 1 + q, 1, 1, 1, 1}, cc[1] = {ldexp(1, -30)};
    const double want[1] = {1 + 2 * q + q * q};
    bcast_wide(c, FMT_BF, SMG_FMAW_B_H1_BF, SMG_BLK_Y, SMG_SZ_1, 13, a, b, cc, want, "FMAW.B.HF_1.BF, one rounding");
  }
  expect_sys(c, SMG_SR_FPSR, FL_NX, ~0u, "FPSR after the rounded FMAW.B.HF_1.BF");
  counters_close(c, "widening forms");
  end(c, 0);
}

/* illegal class-6 encodings and lines; in a build without FP every class-6 line is illegal */

typedef struct {
  int n;
  uint32_t w[3];
  int illegal;
  const char *what;
} hfp_line_t;

void case_hfp_illegal(case_t *c) {
  smg_prog_t *p = c->p;
  const int X = SMG_BLK_X, Y = SMG_BLK_Y, XY = SMG_BLK_XY;
  const hfp_line_t lines[] = {
      {1, {smg_e_hfp(X, SMG_FADD_HF, 33, 36, 40, SMG_SZ_2)}, 1, "FADD.HF pair at rd 33"},
      {1, {smg_e_hfp(Y, SMG_FMA_BF, 32, 38, 40, SMG_SZ_4)}, 1, "FMA.BF quad at rs1 38"},
      {1, {smg_e_hfp(XY, SMG_FMUL_HF, 32, 36, 42, SMG_SZ_4)}, 1, "FMUL.HF quad at rs2 42"},
      {1, {smg_e_hfp(X, SMG_FMAW_H0_HF, 34, 36, 40, SMG_SZ_4)}, 1, "FMAW.H0.HF quad at rd 34"},
      {1, {smg_e_hfp(X, SMG_FCVT_HF_S, 32, 36, 41, SMG_SZ_2)}, 1, "FCVT.HF.S pair at rs2 41"},
      {1, {smg_e_hfp(Y, SMG_FCMP_BF, 0, 37, 40, SMG_SZ_2)}, 1, "FCMP.BF pair at rs1 37"},
      {1, {smg_e_hfp(X, SMG_FADD_HF, 32, 36, 40, 3)}, 1, "FADD.HF with sz 3"},
      {1, {smg_e_hfp(0, SMG_FADD_HF, 32, 36, 40, SMG_SZ_1)}, 1, "FADD.HF with blk 0"},
      {2,
       {smg_e_hfp(X, SMG_FADD_HF, 32, 36, 40, SMG_SZ_1), smg_e_mac(X, SMG_FADD, 44, 36, 40, SMG_SZ_1)},
       1,
       "FADD.HF and FADD in the X MAC/FP slot"},
      {2,
       {smg_e_hfp(X, SMG_FMUL_BF, 32, 36, 40, SMG_SZ_1), smg_e_hfp(XY, SMG_FADD_HF, 44, 36, 40, SMG_SZ_1)},
       1,
       "FMUL.BF in X and SIMD FADD.HF"},
      {2,
       {smg_e_hfp(Y, SMG_FADD_HF, 32, 36, 40, SMG_SZ_1), smg_e_alu(Y, SMG_ADD_W, 32, 36, 40, SMG_SZ_1)},
       1,
       "FADD.HF and ADD.W both writing Y32"},
      {2,
       {smg_e_hfp(X, SMG_FCMP_HF, 0, 36, 40, SMG_SZ_1), smg_e_alu(X, SMG_CMP_W, 0, 36, 40, SMG_SZ_1)},
       1,
       "FCMP.HF and CMP.W both writing XF"},
      {1, {smg_e_hfp(X, SMG_FMUL_B_HF, 32, 36, 41, SMG_SZ_4)}, 0, "FMUL.B.HF quad with rs2 41"},
      {1, {smg_e_hfp(Y, SMG_FABS_HF, 32, 36, 43, SMG_SZ_4)}, 0, "FABS.HF quad with rs2 43"},
      {1, {smg_e_hfp(X, SMG_FCVT_S_BF_H1, 32, 36, 39, SMG_SZ_2)}, 0, "FCVT.S.BF.HF_1 pair with rs2 39"},
      {1, {smg_e_hfp(XY, SMG_FMAW_B_H1_HF, 32, 36, 45, SMG_SZ_4)}, 0, "FMAW.B.HF_1.HF quad with rs2 45"},
      {2,
       {smg_e_hfp(X, SMG_FADD_HF, 32, 36, 40, SMG_SZ_1), smg_e_mac(Y, SMG_FADD, 44, 36, 40, SMG_SZ_1)},
       0,
       "FADD.HF in X beside FADD in Y"},
      {2,
       {smg_e_hfp(X, SMG_FCMP_HF, 0, 36, 40, SMG_SZ_1), smg_e_alu(Y, SMG_CMP_W, 0, 36, 40, SMG_SZ_1)},
       0,
       "FCMP.HF in X beside CMP.W in Y"},
  };
  char what[96];
  int faults = 0;

  begin(c);
  handler(c, 0);
  for (int op = 0x38; op <= 0x3F; op++) {
    uint32_t w = smg_e_hfp(SMG_BLK_X, op, 32, 36, 40, SMG_SZ_1);
    uint32_t pc = slot_line(p, 1, &w);
    snprintf(what, sizeof(what), "class 6 op %02X", op);
    note_fault(SMG_EXC_ILLEGAL, 0, CAUSE_ONLY, pc, what);
    faults++;
  }
  for (size_t i = 0; i < sizeof(lines) / sizeof(lines[0]); i++) {
    uint32_t pc = slot_line(p, lines[i].n, lines[i].w);
    if (lines[i].illegal || !c->fpu_en) {
      note_fault(SMG_EXC_ILLEGAL, 0, CAUSE_ONLY, pc, lines[i].what);
      faults++;
    }
  }

  /* every defined op, legal only with FP */
  for (int op = 0; op < 0x38; op++) {
    int cmp = op == SMG_FCMP_HF || op == SMG_FCMP_BF;
    uint32_t w = smg_e_hfp(SMG_BLK_XY, op, cmp ? 0 : 32, 36, 40, SMG_SZ_1);
    uint32_t pc = slot_line(p, 1, &w);
    if (!c->fpu_en) {
      snprintf(what, sizeof(what), "class 6 op %02X without FP", op);
      note_fault(SMG_EXC_ILLEGAL, 0, CAUSE_ONLY, pc, what);
      faults++;
    }
  }
  end(c, faults);
}

/* the half-precision FIR kernels run under directed-case names, so that the testbench reads the
   counters and outputs they leave in data memory */
int hfp_kernel_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en) {
  smg_kernel_t k;
  int fp16 = !strcmp(test, "case_fir_fp16"), bf16 = !strcmp(test, "case_fir_bf16");
  if (!fp16 && !bf16) return 1;
  if (!fpu_en) return -1;
  smg_reset(img, SMG_BOOT_PC, fpu_en, icache_en);
  memset(&k, 0, sizeof(k));
  return fp16 ? smg_fir_fp16_build(img, seed, &k) : smg_fir_bf16_build(img, seed, &k);
}
