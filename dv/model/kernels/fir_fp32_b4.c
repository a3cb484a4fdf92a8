#include <math.h>
#include <string.h>

#include "kernels_b4.h"

#define TAPS 50
#define HALF (TAPS / 2)
#define SAMPLES 1024
#define GROUP 8
#define GROUPS (SAMPLES / GROUP)
#define CHAINS 4
#define ROUNDS (GROUPS / CHAINS + 1)
#define FMA_LINES (CHAINS * HALF)
#define ROUND_LINES (FMA_LINES + CHAINS)
#define PAD 128u

/* The samples are held twice, one copy a bank, so that the two ports never meet on a half-bank.
   Pair 0 reads the copy in bank 0 and pair 1 the copy in bank 1. */
#define X0_ADDR 0x00004000u
#define X1_ADDR 0x00014000u
#define H_ADDR 0x00024000u
#define Y_ADDR 0x00020080u

/* registers, the same in every block */
#define DATA 0
#define CHAIN 16
#define COEF 32

/* pointers: J0 and K0 the samples of pair 0 and pair 1, K1 the outputs, J2 and K2 the taps; J8 and
   K8 the step to the next tap, J9 and K9 the step to the next round */
#define P_X 0
#define P_Y 1
#define P_H 2
#define M_TAP 8
#define M_ROUND 9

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

/* Pair 0 holds taps 0 to 24 and pair 1 taps 25 to 49 at the same registers. Chain c of round R
   takes group 4R + c in pair 1 and group 4R + c - 4 in pair 0, one FMA.B every four lines, so
   no chain waits. At the end of the round pair 0 stores its finished group, takes pair 1's
   partial sums by MOVP, and pair 1 starts again from zero. */
static void round_lines(b4_line_t *lines) {
  memset(lines, 0, sizeof(b4_line_t) * ROUND_LINES);
  for (int k = 0; k < FMA_LINES; k++) {
    int c = k % CHAINS;
    b4_add(&lines[k], smg_e_mac(SMG_BLK_XY, SMG_FMA_B, CHAIN + 4 * c, DATA + 4 * c, COEF + k / CHAINS, SMG_SZ_4),
           SMG_PF_BOTH);
    int at = k < 3 ? FMA_LINES - 3 + k : k - 3;
    int mode = c != CHAINS - 1 ? SMG_AM_POST : SMG_AM_POSTR;
    int step = c != CHAINS - 1 ? 16 : k == FMA_LINES - 1 ? M_ROUND : M_TAP;
    b4_add(&lines[at], smg_e_ld(SMG_J, 8, SMG_RT_SPLIT, DATA + 4 * c, P_X, mode, step), SMG_PF_XY);
    b4_add(&lines[at], smg_e_ld(SMG_K, 8, SMG_RT_SPLIT, DATA + 4 * c, P_X, mode, step), SMG_PF_ZW);
  }
  for (int c = 0; c < CHAINS; c++) {
    b4_line_t *l = &lines[FMA_LINES + c];
    b4_add(l, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, CHAIN + 4 * c, P_Y, SMG_AM_POST, 16), SMG_PF_XY);
    b4_add(l, smg_e_alu(SMG_BLK_XY, SMG_MOVP, CHAIN + 4 * c, CHAIN + 4 * c, 0, SMG_SZ_4), SMG_PF_XY);
    b4_add(l, smg_e_movi(SMG_BLK_XY, CHAIN + 4 * c, 0, SMG_SZ_4), SMG_PF_ZW);
  }
}

int smg_fir_fp32_b4_build(smg_state_t *img, uint32_t seed) {
  uint64_t s = 0x5DEECE66Dull ^ ((uint64_t)seed << 17) ^ 0xB4F1;
  smg_prog_t p;
  b4_line_t body[ROUND_LINES];
  int end_label;

  // samples after a cleared pad, in both copies, and the taps with a cleared tail
  for (uint32_t a = 0; a < PAD; a += 4) {
    smg_wr32(img, X0_ADDR - PAD + a, 0);
    smg_wr32(img, X1_ADDR - PAD + a, 0);
  }
  for (int i = 0; i < SAMPLES + 4 * GROUP * CHAINS + TAPS; i++) {
    uint32_t v = f2u((float)((int32_t)rng_next(&s)) / 2147483648.0f);
    smg_wr32(img, X0_ADDR + 4u * (uint32_t)i, v);
    smg_wr32(img, X1_ADDR + 4u * (uint32_t)i, v);
  }
  for (int i = 0; i < TAPS + 32; i++) {
    float v = i < TAPS ? (float)((int32_t)rng_next(&s)) / 4294967296.0f : 0.0f;
    smg_wr32(img, H_ADDR + 4u * (uint32_t)i, f2u(v));
  }
  for (uint32_t a = Y_ADDR - PAD; a < Y_ADDR + 4u * SAMPLES; a += 4) smg_wr32(img, a, 0);
  smg_wr32(img, SMG_RESULT_ADDR, 0);
  b4_info_init(img, B4_KIND_FIR_FP32, TAPS, SAMPLES, X0_ADDR, H_ADDR, Y_ADDR, TAPS * SAMPLES, 16, 1);

  smg_prog_init(&p, SMG_BOOT_PC);
  int main_label = smg_new_label(&p);
  end_label = smg_new_label(&p);
  smg_gen_frame(&p, main_label);
  smg_bind(&p, main_label);
  b4_mark(&p, B4_MARK_PASS);
  b4_counters_begin(&p, SMG_SR_FMA_OPS);

  // pointers, steps and rounding to nearest
  smg_emit_const(&p, SMG_J, P_X, X0_ADDR - PAD);
  smg_emit_const(&p, SMG_K, P_X, X1_ADDR + 4u * HALF);
  smg_endl(&p);
  smg_emit_const(&p, SMG_J, P_H, H_ADDR);
  smg_emit_const(&p, SMG_K, P_H, H_ADDR + 4u * HALF);
  smg_endl(&p);
  smg_emit_const(&p, SMG_K, P_Y, Y_ADDR - PAD);
  smg_emit(&p, smg_e_agui(SMG_J, SMG_A_MOV, 5, 0, 0));
  smg_endl(&p);
  smg_line3(&p, smg_e_agui(SMG_J, SMG_A_MOV, M_TAP, 0, (4 - 32 * (CHAINS - 1)) & 0x7FF),
            smg_e_agui(SMG_K, SMG_A_MOV, M_TAP, 0, (4 - 32 * (CHAINS - 1)) & 0x7FF), smg_e_mts(SMG_SR_FPCR, 5));
  smg_line2(&p, smg_e_agui(SMG_J, SMG_A_MOV, M_ROUND, 0, (4 * (GROUP - (HALF - 1))) & 0x7FF),
            smg_e_agui(SMG_K, SMG_A_MOV, M_ROUND, 0, (4 * (GROUP - (HALF - 1))) & 0x7FF));

  // taps 0 to 24 into pair 0 and 25 to 49 into pair 1, chains cleared in every block
  for (int i = 0; i < 4; i++) {
    const uint32_t w[3] = {smg_e_ld(SMG_J, 8, SMG_RT_BCAST, COEF + 8 * i, P_H, SMG_AM_POST, 16),
                           smg_e_ld(SMG_K, 8, SMG_RT_BCAST, COEF + 8 * i, P_H, SMG_AM_POST, 16),
                           smg_e_movi(SMG_BLK_XY, CHAIN + 4 * i, 0, SMG_SZ_4)};
    const int pf[3] = {SMG_PF_XY, SMG_PF_ZW, SMG_PF_BOTH};
    smg_line_pair(&p, 3, w, pf);
  }

  // loads of the first three lines, the last with the loop
  round_lines(body);
  for (int i = FMA_LINES - 3; i < FMA_LINES; i++) {
    b4_line_t pre;
    memset(&pre, 0, sizeof(pre));
    for (int j = 0; j < body[i].n; j++)
      if ((body[i].w[j] >> 28 & 7) == 5) b4_add(&pre, body[i].w[j], body[i].pf[j]);
    if (i < FMA_LINES - 1)
      b4_emit(&p, &pre);
    else
      b4_emit_with_loop(&p, &pre, 0, ROUNDS, end_label);
  }
  for (int i = 0; i < ROUND_LINES; i++) b4_emit(&p, &body[i]);
  smg_bind_last(&p, end_label);

  b4_counters_end(&p, SMG_SR_FMA_OPS, 0);
  b4_mark(&p, B4_MARK_DONE);
  smg_gen_end(&p);

  int rc = smg_prog_finish(&p);
  smg_gen_load(img, &p);
  smg_prog_free(&p);
  return rc;
}

/* outputs within (r + 1) units of 2^-24 of sum |h x|, r = 50 roundings in the chain of an output */
int smg_fir_fp32_b4_check(const smg_state_t *s, double *worst, double *bound_used) {
  int bad = 0;
  *bound_used = (TAPS + 1) * ldexp(1.0, -24);
  *worst = 0;
  for (int i = 0; i < SAMPLES; i++) {
    long double ref = 0, mag = 0;
    for (int t = 0; t < TAPS; t++) {
      long double h = u2f(smg_rd32(s, H_ADDR + 4u * (uint32_t)t));
      long double x = u2f(smg_rd32(s, X0_ADDR + 4u * (uint32_t)(i + t)));
      ref += h * x;
      mag += fabsl(h * x);
    }
    double y = u2f(smg_rd32(s, Y_ADDR + 4u * (uint32_t)i));
    double e = mag > 0 ? (double)(fabsl((long double)y - ref) / mag) : fabs(y);
    if (!(e <= *worst)) *worst = e;
    if (!(e <= *bound_used)) bad++;
  }
  return bad;
}
