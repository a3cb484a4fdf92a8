#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "smg_gen.h"

#define TAPS 50
#define SAMPLES 1024
#define BLOCKS (SAMPLES / 16)
#define PERIOD 51
#define SETS 5
#define X_ADDR 0x00004000u
#define H_ADDR 0x00010000u
#define Y_ADDR 0x00020020u

/* registers, the same in X and Y; accumulators 0-7 hold the 8 lanes of each block */
#define DATA 8
#define COEF 32
#define YQ 40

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

typedef struct {
  uint32_t w[4];
  int n;
} kline_t;

static void add(kline_t *l, uint32_t w) { l->w[l->n++] = w; }

static void emit(smg_prog_t *p, const kline_t *l) {
  if (l->n == 0)
    smg_line1(p, smg_e_nop());
  else
    smg_line(p, l->n, l->w);
}

static uint16_t rd16(const smg_state_t *s, uint32_t a) { return (uint16_t)(smg_rd32(s, a & ~3u) >> (8 * (a & 2))); }

int smg_fir_q15_build(smg_state_t *img, uint32_t seed, smg_kernel_t *k) {
  uint64_t s = 0x2545F491ull ^ ((uint64_t)seed << 21) ^ 0x0A15;
  smg_prog_t p;
  kline_t body[PERIOD];

  // samples in Q15 below 0.5, taps whose magnitudes sum below 1
  for (int i = 0; i < SAMPLES + TAPS + 64; i += 2) {
    uint32_t lo = (uint32_t)((int32_t)(rng_next(&s) % 32768u) - 16384) & 0xFFFF;
    uint32_t hi = (uint32_t)((int32_t)(rng_next(&s) % 32768u) - 16384) & 0xFFFF;
    smg_wr32(img, X_ADDR + 2u * (uint32_t)i, lo | (hi << 16));
  }
  for (int i = 0; i < TAPS; i++) smg_wr32(img, H_ADDR + 4u * (uint32_t)i, (uint32_t)((int32_t)(rng_next(&s) % 1301u) - 650) & 0xFFFF);
  for (int i = -8; i < SAMPLES / 2; i++) smg_wr32(img, Y_ADDR + 4u * (uint32_t)i, 0);
  smg_wr32(img, SMG_RESULT_ADDR, 0);

  // one period: taps 0-49, the extraction, loads three lines ahead
  memset(body, 0, sizeof(body));
  for (int t = 0; t < TAPS; t++)
    add(&body[t], smg_e_mac(SMG_BLK_XY, t ? SMG_MACL_Q : SMG_MPYL_Q, 0, DATA + 4 * (t % SETS), COEF + t % SETS, SMG_SZ_4));
  add(&body[TAPS], smg_e_mac(SMG_BLK_XY, SMG_EXTR_H, YQ, 0, 0, SMG_SZ_4));
  for (int t = 0; t < TAPS; t++) {
    int at = (t - 3 + PERIOD) % PERIOD;
    if (t < 3) at = PERIOD - 3 + t;
    int last = t == TAPS - 1;
    add(&body[at], smg_e_ldd(SMG_J, 8, SMG_RT_SPLIT, DATA + 4 * (t % SETS), P_X, last ? SMG_AM_POSTR : SMG_AM_POST,
                             last ? M_STEP : 1));
    add(&body[at], smg_e_ld(SMG_K, 1, SMG_RT_BCAST, COEF + t % SETS, P_H, SMG_AM_CIRC, 2));
  }
  add(&body[PERIOD - 4], smg_e_st(SMG_K, 8, SMG_RT_SPLIT, YQ, P_Y, SMG_AM_POST, 16));

  smg_prog_init(&p, SMG_BOOT_PC);
  int main_label = smg_new_label(&p);
  int end_label = smg_new_label(&p);
  smg_gen_frame(&p, main_label);
  smg_bind(&p, main_label);

  smg_emit_const(&p, SMG_J, P_X, X_ADDR);
  smg_emit_const(&p, SMG_K, P_H, H_ADDR);
  smg_endl(&p);
  smg_emit_const(&p, SMG_K, P_Y, Y_ADDR - 32u);
  smg_emit(&p, smg_e_agui(SMG_J, SMG_A_MOV, M_STEP, 0, (32 - 2 * (TAPS - 1)) & 0x7FF));
  smg_endl(&p);
  smg_emit_const(&p, SMG_K, 2, H_ADDR);
  smg_endl(&p);
  smg_line1(&p, smg_e_agui(SMG_K, SMG_A_MOVL, P_H, 0, 4 * TAPS));
  smg_line2(&p, smg_e_agu(SMG_K, SMG_A_MOVB, P_H, 0, 2), smg_e_alu(SMG_BLK_XY, SMG_MOVI, YQ, 0, 0, SMG_SZ_4));

  // loads of taps 0-2 of the first block, the last with the loop setup
  kline_t pre;
  for (int i = PERIOD - 3; i < PERIOD; i++) {
    pre.n = 0;
    for (int j = 0; j < body[i].n; j++)
      if ((body[i].w[j] >> 28 & 7) == 5) add(&pre, body[i].w[j]);
    if (i < PERIOD - 1) {
      emit(&p, &pre);
      continue;
    }
    while ((smg_here(&p) + 4u * (uint32_t)(pre.n + 1)) & 15) smg_line1(&p, smg_e_nop());
    for (int j = 0; j < pre.n; j++) smg_emit(&p, pre.w[j]);
    smg_emit_loop(&p, 0, 0, BLOCKS, end_label);
    smg_endl(&p);
  }
  for (int i = 0; i < PERIOD; i++) emit(&p, &body[i]);
  smg_bind_last(&p, end_label);

  smg_line1(&p, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, YQ, P_Y, SMG_AM_POST, 16));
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
  k->target = 0.80;
  return rc;
}

/* largest error in output LSBs against the exact sum; the integer result must match bit for bit */
double smg_fir_q15_check(const smg_state_t *s, const smg_kernel_t *k, int *exact_mismatches) {
  double worst = 0;
  *exact_mismatches = 0;
  for (int i = 0; i < k->samples; i++) {
    int64_t acc = 0;
    for (int t = 0; t < k->taps; t++) {
      int64_t h = (int16_t)rd16(s, k->h_addr + 4u * (uint32_t)t);
      int64_t x = (int16_t)rd16(s, k->x_addr + 2u * (uint32_t)(i + t));
      acc += 2 * h * x;
    }
    int64_t r = (acc + 32768) >> 16;
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    int16_t y = (int16_t)rd16(s, k->y_addr + 2u * (uint32_t)i);
    if (y != r) (*exact_mismatches)++;
    double e = fabs((double)y - (double)acc / 65536.0);
    if (!(e <= worst)) worst = e;
  }
  return worst;
}
