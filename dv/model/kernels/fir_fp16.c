#include <string.h>

#include "smg_gen.h"

#define TAPS 50
#define SAMPLES 1024
#define PAIRS (SAMPLES / 32)
#define PERIOD 102
#define X_ADDR 0x00004000u
#define H_ADDR 0x00010000u
#define Y_ADDR 0x00020040u

/* words the testbench reads: the layout and the expected counts, then the counters the program
   measured; the program stores the done word at the mark address last */
#define INFO_ADDR 0x00000800u
#define INFO_MEASURED 9
#define INFO_FP16 1u
#define FIR_MARK_ADDR 0x00000080u
#define KERNEL_DONE 0x4B1Du

/* Registers, the same in X and Y. A partial set holds two partial sums of block A (outputs 0-15
   of a pair) and two of block B (outputs 16-31). */
#define PART_S0 0
#define PART_S1 16
#define A0 0
#define A1 4
#define B0 8
#define B1 12
#define DATA_A 32
#define DATA_B 40
#define COEF 48
#define YA 52
#define YB 56

/* pointers: J0 samples of A, K3 samples of B, K0 coefficients (circular), J1 outputs, J8 and K8
   the step to the next pair */
#define P_XA 0
#define P_XB 3
#define P_H 0
#define P_Y 1
#define M_STEP 8

/* counters before and after the kernel, and the pointer to the measured words */
#define R_CNT0 20
#define R_CNT1 23
#define R_INFO 26

static uint32_t rng_next(uint64_t *s) {
  *s ^= *s >> 12;
  *s ^= *s << 25;
  *s ^= *s >> 27;
  return (uint32_t)((*s * 0x2545F4914F6CDD1Dull) >> 32);
}

/* samples below 1 and down to 2^-6, with some zeros and subnormals; taps from 2^-9 up to 2^-5 */
static uint32_t sample(uint64_t *s) {
  uint32_t r = rng_next(s);
  uint32_t sign = (r >> 31) << 15;
  if ((r & 31u) == 0) return sign;
  if ((r & 31u) == 1) return sign | ((r >> 8) & 0x3FFu);
  return sign | ((9u + (r >> 16) % 6u) << 10) | ((r >> 4) & 0x3FFu);
}

static uint32_t tap(uint64_t *s) {
  uint32_t r = rng_next(s);
  return ((r >> 31) << 15) | ((6u + (r >> 16) % 4u) << 10) | ((r >> 4) & 0x3FFu);
}

/* tap k of block A, with block B on the line after; lines 2 and 3 reduce the previous pair */
static int tap_line(int k) { return k == 0 ? 0 : 2 * k + 2; }

typedef struct {
  uint32_t w[4];
  int n;
} kline_t;

static void add(kline_t *l, uint32_t w) { l->w[l->n++] = w; }

/* One period of 32 outputs, 8 half lanes of each block in X and 8 in Y. Each output sums even
   and odd taps in two partial sums, and the two blocks alternate, so that every partial sum is
   four lines from its next FMA. */
static void period(kline_t *lines, int cur, int prev, int first_tap_global) {
  memset(lines, 0, sizeof(kline_t) * PERIOD);
  add(&lines[2], smg_e_hfp(SMG_BLK_XY, SMG_FADD_HF, YA, prev + A0, prev + A1, SMG_SZ_4));
  add(&lines[3], smg_e_hfp(SMG_BLK_XY, SMG_FADD_HF, YB, prev + B0, prev + B1, SMG_SZ_4));
  for (int k = 0; k < TAPS; k++) {
    int g = first_tap_global + k;
    int op = k < 2 ? SMG_FMUL_B_HF : SMG_FMA_B_HF;
    int odd = k % 2 ? A1 - A0 : 0;
    add(&lines[tap_line(k)], smg_e_hfp(SMG_BLK_XY, op, cur + A0 + odd, DATA_A + 4 * (g % 2), COEF + g % 4, SMG_SZ_4));
    add(&lines[tap_line(k) + 1],
        smg_e_hfp(SMG_BLK_XY, op, cur + B0 + odd, DATA_B + 4 * (g % 2), COEF + g % 4, SMG_SZ_4));
  }

  /* DAB loads of each block three lines ahead of its tap, one sample further each time; tap 0
     of the next pair at the end */
  for (int k = 1; k <= TAPS; k++) {
    int at = k < TAPS ? tap_line(k) - 3 : PERIOD - 3;
    int g = first_tap_global + k;
    int last = k == TAPS - 1;
    int mode = last ? SMG_AM_POSTR : SMG_AM_POST, step = last ? M_STEP : 1;
    add(&lines[at], smg_e_ldd(SMG_J, 8, SMG_RT_SPLIT, DATA_A + 4 * (g % 2), P_XA, mode, step));
    add(&lines[at], smg_e_ld(SMG_K, 1, SMG_RT_BCAST, COEF + g % 4, P_H, SMG_AM_CIRC, 2));
    add(&lines[at + 1], smg_e_ldd(SMG_K, 8, SMG_RT_SPLIT, DATA_B + 4 * (g % 2), P_XB, mode, step));
  }
  add(&lines[8], smg_e_st(SMG_J, 8, SMG_RT_SPLIT, YA, P_Y, SMG_AM_POST, 16));
  add(&lines[10], smg_e_st(SMG_J, 8, SMG_RT_SPLIT, YB, P_Y, SMG_AM_POST, 16));
}

static void emit(smg_prog_t *p, const kline_t *l) {
  if (l->n == 0)
    smg_line1(p, smg_e_nop());
  else
    smg_line(p, l->n, l->w);
}

static void read_counters(smg_prog_t *p, int base, int cycle_first) {
  if (cycle_first) smg_line1(p, smg_e_mfs(base, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_mfs(base + 1, SMG_SR_HFMA_OPS));
  smg_line1(p, smg_e_mfs(base + 2, SMG_SR_FMA_OPS));
  if (!cycle_first) smg_line1(p, smg_e_mfs(base, SMG_SR_CYCLE_LO));
}

int smg_fir_fp16_build(smg_state_t *img, uint32_t seed, smg_kernel_t *k) {
  uint64_t s = 0x9E3779B97F4A7C15ull ^ ((uint64_t)seed << 19) ^ 0xF16;
  smg_prog_t p;
  kline_t body[2][PERIOD];
  const uint32_t info[INFO_MEASURED] = {INFO_FP16, TAPS, SAMPLES, X_ADDR, H_ADDR, Y_ADDR, 0, (uint32_t)TAPS * SAMPLES,
                                        0};

  // data: FP16 samples two to a word, one tap in half 0 of each word
  for (int i = 0; i < SAMPLES + TAPS + 64; i += 2)
    smg_wr32(img, X_ADDR + 2u * (uint32_t)i, sample(&s) | (sample(&s) << 16));
  for (int i = 0; i < TAPS; i++) smg_wr32(img, H_ADDR + 4u * (uint32_t)i, tap(&s));
  for (int i = -16; i < SAMPLES / 2; i++) smg_wr32(img, Y_ADDR + 4u * (uint32_t)i, 0);
  for (int i = 0; i < 16; i++) smg_wr32(img, INFO_ADDR + 4u * (uint32_t)i, i < INFO_MEASURED ? info[i] : 0xFFFFFFFFu);
  smg_wr32(img, FIR_MARK_ADDR, 0);
  smg_wr32(img, SMG_RESULT_ADDR, 0);

  smg_prog_init(&p, SMG_BOOT_PC);
  int main_label = smg_new_label(&p);
  int end_label = smg_new_label(&p);
  smg_gen_frame(&p, main_label);
  smg_bind(&p, main_label);
  read_counters(&p, R_CNT0, 0);

  // pointers, the coefficient ring and the partial sums reduced in the first period
  smg_emit_const(&p, SMG_J, P_XA, X_ADDR);
  smg_emit_const(&p, SMG_K, P_XB, X_ADDR + 32u);
  smg_endl(&p);
  smg_emit_const(&p, SMG_K, P_H, H_ADDR);
  smg_emit_const(&p, SMG_J, P_Y, Y_ADDR - 64u);
  smg_endl(&p);
  smg_emit_const(&p, SMG_K, 2, H_ADDR);
  smg_emit(&p, smg_e_agui(SMG_J, SMG_A_MOV, M_STEP, 0, (64 - 2 * (TAPS - 1)) & 0x7FF));
  smg_endl(&p);
  smg_line2(&p, smg_e_agui(SMG_K, SMG_A_MOVL, P_H, 0, 4 * TAPS), smg_e_agui(SMG_J, SMG_A_MOV, 9, 0, 0));
  smg_line1(&p, smg_e_agu(SMG_K, SMG_A_MOVB, P_H, 0, 2));
  smg_line2(&p, smg_e_agui(SMG_K, SMG_A_MOV, M_STEP, 0, (64 - 2 * (TAPS - 1)) & 0x7FF), smg_e_mts(SMG_SR_FPCR, 9));
  for (int i = 0; i < 4; i++) smg_line1(&p, smg_e_alu(SMG_BLK_XY, SMG_MOVI, PART_S1 + 4 * i, 0, 0, SMG_SZ_4));

  // loads of tap 0 of the first pair, the second with the loop setup
  period(body[0], PART_S0, PART_S1, 0);
  period(body[1], PART_S1, PART_S0, TAPS);
  kline_t pre;
  pre.n = 0;
  for (int i = 0; i < body[1][PERIOD - 3].n; i++)
    if ((body[1][PERIOD - 3].w[i] >> 28 & 7) == 5) add(&pre, body[1][PERIOD - 3].w[i]);
  emit(&p, &pre);
  pre.n = 0;
  for (int i = 0; i < body[1][PERIOD - 2].n; i++)
    if ((body[1][PERIOD - 2].w[i] >> 28 & 7) == 5) add(&pre, body[1][PERIOD - 2].w[i]);
  add(&pre, smg_e_loop(0, 0, PAIRS / 2, 0));
  while ((smg_here(&p) + 4u * (uint32_t)pre.n) & 15) smg_line1(&p, smg_e_nop());
  for (int i = 0; i < pre.n - 1; i++) smg_emit(&p, pre.w[i]);
  smg_emit_loop(&p, 0, 0, PAIRS / 2, end_label);
  smg_endl(&p);

  // two periods a pass, so that the partial sets alternate
  for (int h = 0; h < 2; h++)
    for (int i = 0; i < PERIOD; i++) emit(&p, &body[h][i]);
  smg_bind_last(&p, end_label);

  // last pair
  smg_line1(&p, smg_e_hfp(SMG_BLK_XY, SMG_FADD_HF, YA, PART_S1 + A0, PART_S1 + A1, SMG_SZ_4));
  smg_line1(&p, smg_e_hfp(SMG_BLK_XY, SMG_FADD_HF, YB, PART_S1 + B0, PART_S1 + B1, SMG_SZ_4));
  smg_line1(&p, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, YA, P_Y, SMG_AM_POST, 16));
  smg_line1(&p, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, YB, P_Y, SMG_AM_POST, 16));

  // counters over the kernel, then the done word
  read_counters(&p, R_CNT1, 1);
  smg_emit_const(&p, SMG_J, R_INFO, INFO_ADDR + 4u * INFO_MEASURED);
  smg_endl(&p);
  for (int i = 0; i < 3; i++) smg_line1(&p, smg_e_agu(SMG_J, SMG_A_SUB, R_CNT1 + i, R_CNT1 + i, R_CNT0 + i));
  for (int i = 0; i < 3; i++) smg_line1(&p, smg_e_st(SMG_J, 1, SMG_RT_J, R_CNT1 + i, R_INFO, SMG_AM_POST, 2));
  smg_emit_const(&p, SMG_J, R_CNT0, KERNEL_DONE);
  smg_endl(&p);
  smg_line1(&p, smg_e_agui(SMG_J, SMG_A_MOV, R_INFO, 0, (int)FIR_MARK_ADDR));
  smg_line1(&p, smg_e_st(SMG_J, 1, SMG_RT_J, R_CNT0, R_INFO, SMG_AM_OFF, 0));
  smg_gen_end(&p);

  int rc = smg_prog_finish(&p);
  smg_gen_load(img, &p);
  smg_prog_free(&p);
  k->taps = TAPS;
  k->samples = SAMPLES;
  k->x_addr = X_ADDR;
  k->h_addr = H_ADDR;
  k->y_addr = Y_ADDR;
  k->useful_ops = (long)TAPS * SAMPLES;
  k->peak_per_cycle = 16;
  k->target = 0;
  return rc;
}
