#include <string.h>

#include "kernels_b4.h"

/* The 16-bit FIR of fir_q15.c with its coefficients in cacheable external memory and the data
   cache on. It runs twice: the first pass fills the cache, the second is the measured one. */

#define TAPS 50
#define SAMPLES 1024
#define BLOCKS (SAMPLES / 16)
#define PERIOD 51
#define SETS 5
#define X_ADDR 0x00004000u
#define H_ADDR 0x40010000u
#define Y_ADDR 0x00020020u
#define PASSES 2

#define SR_DCCTL 0x34
#define DCCTL_EN 0x1u

#define DATA 8
#define COEF 32
#define YQ 40

#define P_X 0
#define P_H 0
#define P_Y 1
#define M_STEP 8
#define R_CTL 9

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

static void period(kline_t *body) {
  memset(body, 0, sizeof(kline_t) * PERIOD);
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
}

/* pointers, the circular coefficient buffer, the prologue loads, the loop and the last store */
static void kernel(smg_prog_t *p, const kline_t *body) {
  int end_label = smg_new_label(p);
  smg_emit_const(p, SMG_J, P_X, X_ADDR);
  smg_emit_const(p, SMG_K, P_H, H_ADDR);
  smg_endl(p);
  smg_emit_const(p, SMG_K, P_Y, Y_ADDR - 32u);
  smg_emit(p, smg_e_agui(SMG_J, SMG_A_MOV, M_STEP, 0, (32 - 2 * (TAPS - 1)) & 0x7FF));
  smg_endl(p);
  smg_emit_const(p, SMG_K, 2, H_ADDR);
  smg_endl(p);
  smg_line1(p, smg_e_agui(SMG_K, SMG_A_MOVL, P_H, 0, 4 * TAPS));
  smg_line2(p, smg_e_agu(SMG_K, SMG_A_MOVB, P_H, 0, 2), smg_e_alu(SMG_BLK_XY, SMG_MOVI, YQ, 0, 0, SMG_SZ_4));

  kline_t pre;
  for (int i = PERIOD - 3; i < PERIOD; i++) {
    pre.n = 0;
    for (int j = 0; j < body[i].n; j++)
      if ((body[i].w[j] >> 28 & 7) == 5) add(&pre, body[i].w[j]);
    if (i < PERIOD - 1) {
      emit(p, &pre);
      continue;
    }
    while ((smg_here(p) + 4u * (uint32_t)(pre.n + 1)) & 15) smg_line1(p, smg_e_nop());
    for (int j = 0; j < pre.n; j++) smg_emit(p, pre.w[j]);
    smg_emit_loop(p, 0, 0, BLOCKS, end_label);
    smg_endl(p);
  }
  for (int i = 0; i < PERIOD; i++) emit(p, &body[i]);
  smg_bind_last(p, end_label);
  smg_line1(p, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, YQ, P_Y, SMG_AM_POST, 16));
}

int smg_fir_q15_dcache_build(smg_state_t *img, uint32_t seed) {
  uint64_t s = 0x2545F491ull ^ ((uint64_t)seed << 21) ^ 0x0DC1;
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
  b4_info_init(img, B4_KIND_FIR_Q15, TAPS, SAMPLES, X_ADDR, H_ADDR, Y_ADDR, TAPS * SAMPLES, 16, PASSES);

  smg_prog_init(&p, SMG_BOOT_PC);
  int main_label = smg_new_label(&p);
  smg_gen_frame(&p, main_label);
  smg_bind(&p, main_label);
  period(body);
  smg_line1(&p, smg_e_agui(SMG_J, SMG_A_MOV, R_CTL, 0, (int)DCCTL_EN));
  smg_line1(&p, smg_e_mts(SR_DCCTL, R_CTL));
  for (int pass = 0; pass < PASSES; pass++) {
    b4_mark(&p, B4_MARK_PASS | (uint32_t)pass);
    b4_counters_begin(&p, SMG_SR_MAC_OPS);
    kernel(&p, body);
    b4_counters_end(&p, SMG_SR_MAC_OPS, pass);
  }
  b4_mark(&p, B4_MARK_DONE);
  smg_gen_end(&p);

  int rc = smg_prog_finish(&p);
  smg_gen_load(img, &p);
  smg_prog_free(&p);
  return rc;
}
