#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "smg_gen.h"

#define TAPS 50
#define SAMPLES 1024
#define BLOCKS (SAMPLES / 8)
#define PERIOD 53
#define X_ADDR 0x00004000u
#define H_ADDR 0x00010000u
#define Y_ADDR 0x00020020u

/* registers, the same in X and Y */
#define PART_A 0
#define PART_B 16
#define DATA 32
#define COEF 48
#define S01 52
#define S23 56
#define YOUT 60

/* pointers: J0 samples, K0 coefficients (circular), K1 outputs, J8 block step */
#define P_X 0
#define P_H 0
#define P_Y 1
#define M_STEP 8

static uint32_t rng_next(uint64_t *s) {
  *s ^= *s >> 12;
  *s ^= *s << 25;
  *s ^= *s >> 27;
  return (uint32_t)((*s * 0x2545F4914F6CDD1Dull) >> 32);
}

static uint32_t f2u(float f) {
  uint32_t u;
  memcpy(&u, &f, 4);
  return u;
}

static float u2f(uint32_t u) {
  float f;
  memcpy(&f, &u, 4);
  return f;
}

/* line of each tap's FMA within a period; the reductions of the previous block sit at 1, 3 and 7 */
static int tap_line(int k) {
  static const int first[] = {0, 2, 4, 5, 6};
  return k < 5 ? first[k] : k + 3;
}

typedef struct {
  uint32_t w[4];
  int n;
} kline_t;

static void add(kline_t *l, uint32_t w) { l->w[l->n++] = w; }

/* one period: block with partial set cur, reducing the previous block held in set prev */
static void period(kline_t *lines, int cur, int prev, int first_tap_global) {
  memset(lines, 0, sizeof(kline_t) * PERIOD);
  add(&lines[1], smg_e_mac(SMG_BLK_XY, SMG_FADD, S23, prev + 8, prev + 12, SMG_SZ_4));
  add(&lines[3], smg_e_mac(SMG_BLK_XY, SMG_FADD, S01, prev + 0, prev + 4, SMG_SZ_4));
  add(&lines[7], smg_e_mac(SMG_BLK_XY, SMG_FADD, YOUT, S01, S23, SMG_SZ_4));
  for (int k = 0; k < TAPS; k++) {
    int g = first_tap_global + k;
    int data = DATA + 4 * (g % 4), coef = COEF + g % 4;
    int op = k < 4 ? SMG_FMUL_B : SMG_FMA_B;
    add(&lines[tap_line(k)], smg_e_mac(SMG_BLK_XY, op, cur + 4 * (k % 4), data, coef, SMG_SZ_4));
  }

  // loads three lines ahead of their tap; taps 0 and 1 of the next block at the end
  for (int k = 2; k < TAPS + 2; k++) {
    int at = k < TAPS ? tap_line(k) - 3 : (k == TAPS ? PERIOD - 3 : PERIOD - 1);
    int g = first_tap_global + k;
    int last = k == TAPS - 1;
    add(&lines[at], smg_e_mem(SMG_J, 0, 8, SMG_RT_SPLIT, 0, DATA + 4 * (g % 4), P_X, last ? SMG_AM_POSTR : SMG_AM_POST,
                              last ? M_STEP : 2));
    add(&lines[at], smg_e_mem(SMG_K, 0, 1, SMG_RT_BCAST, 0, COEF + g % 4, P_H, SMG_AM_CIRC, 2));
  }
  add(&lines[PERIOD - 2], smg_e_st(SMG_K, 8, SMG_RT_SPLIT, YOUT, P_Y, SMG_AM_POST, 16));
}

static void emit(smg_prog_t *p, const kline_t *l) {
  if (l->n == 0)
    smg_line1(p, smg_e_nop());
  else
    smg_line(p, l->n, l->w);
}

int smg_fir_fp32_build(smg_state_t *img, uint32_t seed, smg_kernel_t *k) {
  uint64_t s = 0x5DEECE66Dull ^ ((uint64_t)seed << 17) ^ 0xF1F0;
  smg_prog_t p;
  kline_t body[2][PERIOD];

  // data
  for (int i = 0; i < SAMPLES + TAPS + 64; i++) {
    float v = (float)((int32_t)rng_next(&s)) / 2147483648.0f;
    smg_wr32(img, X_ADDR + 4u * (uint32_t)i, f2u(v));
  }
  for (int i = 0; i < TAPS; i++) {
    float v = (float)((int32_t)rng_next(&s)) / 4294967296.0f;
    smg_wr32(img, H_ADDR + 4u * (uint32_t)i, f2u(v));
  }
  for (int i = -8; i < SAMPLES; i++) smg_wr32(img, Y_ADDR + 4u * (uint32_t)i, 0);
  smg_wr32(img, SMG_RESULT_ADDR, 0);

  smg_prog_init(&p, SMG_BOOT_PC);
  int main_label = smg_new_label(&p);
  int end_label = smg_new_label(&p);
  smg_gen_frame(&p, main_label);
  smg_bind(&p, main_label);

  // set up pointers, the coefficient ring and the partial sums reduced in the first period
  smg_emit_const(&p, SMG_J, P_X, X_ADDR);
  smg_emit_const(&p, SMG_K, P_H, H_ADDR);
  smg_endl(&p);
  smg_emit_const(&p, SMG_K, P_Y, Y_ADDR - 32u);
  smg_emit(&p, smg_e_agui(SMG_J, SMG_A_MOV, M_STEP, 0, (32 - 4 * (TAPS - 1)) & 0x7FF));
  smg_endl(&p);
  smg_emit_const(&p, SMG_K, 2, H_ADDR);
  smg_endl(&p);
  smg_line2(&p, smg_e_agui(SMG_K, SMG_A_MOVL, P_H, 0, 4 * TAPS), smg_e_agui(SMG_J, SMG_A_MOV, 9, 0, 0));
  smg_line1(&p, smg_e_agu(SMG_K, SMG_A_MOVB, P_H, 0, 2));
  smg_line1(&p, smg_e_mts(SMG_SR_FPCR, 9));
  for (int i = 0; i < 4; i++) smg_line1(&p, smg_e_alu(SMG_BLK_XY, SMG_MOVI, PART_B + 4 * i, 0, 0, SMG_SZ_4));

  // loads of taps 0 and 1 of the first block
  period(body[0], PART_A, PART_B, 0);
  period(body[1], PART_B, PART_A, TAPS);
  kline_t pre = body[1][PERIOD - 3];
  pre.n = 0;
  for (int i = 0; i < body[1][PERIOD - 3].n; i++)
    if ((body[1][PERIOD - 3].w[i] >> 28 & 7) == 5) add(&pre, body[1][PERIOD - 3].w[i]);
  emit(&p, &pre);
  smg_line1(&p, smg_e_nop());
  pre.n = 0;
  for (int i = 0; i < body[1][PERIOD - 1].n; i++)
    if ((body[1][PERIOD - 1].w[i] >> 28 & 7) == 5) add(&pre, body[1][PERIOD - 1].w[i]);
  add(&pre, smg_e_loop(0, 0, BLOCKS / 2, 0));
  while ((smg_here(&p) + 4u * (uint32_t)pre.n) & 15) smg_line1(&p, smg_e_nop());
  for (int i = 0; i < pre.n - 1; i++) smg_emit(&p, pre.w[i]);
  smg_emit_loop(&p, 0, 0, BLOCKS / 2, end_label);
  smg_endl(&p);

  // loop body: two periods so that the partial sets alternate
  for (int h = 0; h < 2; h++)
    for (int i = 0; i < PERIOD; i++) emit(&p, &body[h][i]);
  smg_bind_last(&p, end_label);

  // last block
  smg_line1(&p, smg_e_mac(SMG_BLK_XY, SMG_FADD, S23, PART_B + 8, PART_B + 12, SMG_SZ_4));
  smg_line1(&p, smg_e_mac(SMG_BLK_XY, SMG_FADD, S01, PART_B + 0, PART_B + 4, SMG_SZ_4));
  smg_line1(&p, smg_e_mac(SMG_BLK_XY, SMG_FADD, YOUT, S01, S23, SMG_SZ_4));
  smg_line1(&p, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, YOUT, P_Y, SMG_AM_POST, 16));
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
  k->peak_per_cycle = 8;
  k->target = 0.85;
  return rc;
}

/* largest error relative to the sum of |h x|; the bound is 16 units of 2^-24 */
double smg_fir_fp32_check(const smg_state_t *s, const smg_kernel_t *k, double *bound_used) {
  double worst = 0;
  for (int i = 0; i < k->samples; i++) {
    long double ref = 0, mag = 0;
    for (int t = 0; t < k->taps; t++) {
      long double h = u2f(smg_rd32(s, k->h_addr + 4u * (uint32_t)t));
      long double x = u2f(smg_rd32(s, k->x_addr + 4u * (uint32_t)(i + t)));
      ref += h * x;
      mag += fabsl(h * x);
    }
    double y = u2f(smg_rd32(s, k->y_addr + 4u * (uint32_t)i));
    double e = mag > 0 ? (double)(fabsl((long double)y - ref) / mag) : fabs(y);
    if (!(e <= worst)) worst = e;
  }
  *bound_used = 16.0 * ldexp(1.0, -24);
  return worst;
}
