#include <string.h>

#include "kernels_b4.h"

#define TAPS 50
#define SAMPLES 1024
#define OUTS 32
#define PERIODS (SAMPLES / OUTS)
#define PERIOD 51
#define SETS 5
#define X_ADDR 0x00004000u
#define H_ADDR 0x00010000u
#define HP_ADDR 0x00010200u
#define Y_ADDR 0x00020040u

/* registers, the same in every block; accumulators 0-7 hold the 8 lanes of each block */
#define DATA 0
#define YQ 20
#define COEF 32

/* pointers: J0 and K0 the samples of pair 0 and pair 1, J1 and K1 the outputs, K2 the packed taps */
#define P_X 0
#define P_Y 1
#define P_HP 2
#define M_BLOCK 8
#define M_OUT 9

static uint32_t rng_next(uint64_t *s) {
  *s ^= *s >> 12;
  *s ^= *s << 25;
  *s ^= *s >> 27;
  return (uint32_t)((*s * 0x2545F4914F6CDD1Dull) >> 32);
}

static uint16_t rd16(const smg_state_t *s, uint32_t a) { return (uint16_t)(smg_rd32(s, a & ~3u) >> (8 * (a & 2))); }

static int tap_op(int t) {
  if (t == 0) return SMG_MPYL_Q;
  return t % 2 ? SMG_MACH_Q : SMG_MACL_Q;
}

/* One period gives 32 outputs: X, Y, Z and W take 8 each. Tap t is one MACL or MACH on all four
   blocks, with the tap pair t / 2 held in one register, and the samples come from a DAB split
   load on each port three lines ahead. Line 47 stores the outputs of the period before. */
static void period(b4_line_t *lines) {
  memset(lines, 0, sizeof(b4_line_t) * PERIOD);
  for (int t = 0; t < TAPS; t++)
    b4_add(&lines[t], smg_e_mac(SMG_BLK_XY, tap_op(t), 0, DATA + 4 * (t % SETS), COEF + t / 2, SMG_SZ_4),
           SMG_PF_BOTH);
  b4_add(&lines[TAPS], smg_e_mac(SMG_BLK_XY, SMG_EXTR_H, YQ, 0, 0, SMG_SZ_4), SMG_PF_BOTH);
  for (int t = 0; t < TAPS; t++) {
    int at = t < 3 ? PERIOD - 3 + t : t - 3;
    int last = t == TAPS - 1;
    int mode = last ? SMG_AM_POSTR : SMG_AM_POST, step = last ? M_BLOCK : 1;
    b4_add(&lines[at], smg_e_ldd(SMG_J, 8, SMG_RT_SPLIT, DATA + 4 * (t % SETS), P_X, mode, step), SMG_PF_XY);
    b4_add(&lines[at], smg_e_ldd(SMG_K, 8, SMG_RT_SPLIT, DATA + 4 * (t % SETS), P_X, mode, step), SMG_PF_ZW);
  }
  b4_add(&lines[PERIOD - 4], smg_e_st(SMG_J, 8, SMG_RT_SPLIT, YQ, P_Y, SMG_AM_POSTR, M_OUT), SMG_PF_XY);
  b4_add(&lines[PERIOD - 4], smg_e_st(SMG_K, 8, SMG_RT_SPLIT, YQ, P_Y, SMG_AM_POSTR, M_OUT), SMG_PF_ZW);
}

static void kernel(smg_prog_t *p, const b4_line_t *body) {
  int end_label = smg_new_label(p);

  // pointers and steps
  smg_emit_const(p, SMG_J, P_X, X_ADDR);
  smg_emit_const(p, SMG_K, P_X, X_ADDR + 2u * (OUTS / 2));
  smg_endl(p);
  smg_emit_const(p, SMG_J, P_Y, Y_ADDR - 2u * OUTS);
  smg_emit_const(p, SMG_K, P_Y, Y_ADDR - OUTS);
  smg_endl(p);
  smg_emit_const(p, SMG_K, P_HP, HP_ADDR);
  smg_endl(p);
  smg_line2(p, smg_e_agui(SMG_J, SMG_A_MOV, M_BLOCK, 0, (2 * OUTS - 2 * (TAPS - 1)) & 0x7FF),
            smg_e_agui(SMG_K, SMG_A_MOV, M_BLOCK, 0, (2 * OUTS - 2 * (TAPS - 1)) & 0x7FF));
  smg_line2(p, smg_e_agui(SMG_J, SMG_A_MOV, M_OUT, 0, 2 * OUTS), smg_e_agui(SMG_K, SMG_A_MOV, M_OUT, 0, 2 * OUTS));

  // the 25 tap pairs into every block, and the outputs stored in the first period cleared
  for (int i = 0; i < 4; i++) {
    const uint32_t w[2] = {smg_e_ld(SMG_K, 8, SMG_RT_BCAST, COEF + 8 * i, P_HP, SMG_AM_POST, 16),
                           smg_e_movi(SMG_BLK_XY, YQ + (i & 1) * 2, 0, SMG_SZ_2)};
    const int pf[2] = {SMG_PF_BOTH, SMG_PF_BOTH};
    smg_line_pair(p, 2, w, pf);
  }

  // loads of taps 0 to 2 of the first period, the last with the loop
  for (int i = PERIOD - 3; i < PERIOD; i++) {
    b4_line_t pre;
    memset(&pre, 0, sizeof(pre));
    for (int j = 0; j < body[i].n; j++)
      if ((body[i].w[j] >> 28 & 7) == 5) b4_add(&pre, body[i].w[j], body[i].pf[j]);
    if (i < PERIOD - 1)
      b4_emit(p, &pre);
    else
      b4_emit_with_loop(p, &pre, 0, PERIODS, end_label);
  }
  for (int i = 0; i < PERIOD; i++) b4_emit(p, &body[i]);
  smg_bind_last(p, end_label);

  // outputs of the last period
  b4_line_t last;
  memset(&last, 0, sizeof(last));
  b4_add(&last, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, YQ, P_Y, SMG_AM_POSTR, M_OUT), SMG_PF_XY);
  b4_add(&last, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, YQ, P_Y, SMG_AM_POSTR, M_OUT), SMG_PF_ZW);
  b4_emit(p, &last);
}

int smg_fir_q15_b4_build(smg_state_t *img, uint32_t seed, int passes) {
  uint64_t s = 0x2545F491ull ^ ((uint64_t)seed << 21) ^ 0xB415;
  smg_prog_t p;
  b4_line_t body[PERIOD];
  uint16_t h[TAPS + 14];

  // samples in Q15 below 0.5, taps whose magnitudes sum below 1, two taps a word in the packed copy
  for (int i = 0; i < SAMPLES + TAPS + 64; i += 2) {
    uint32_t lo = (uint32_t)((int32_t)(rng_next(&s) % 32768u) - 16384) & 0xFFFF;
    uint32_t hi = (uint32_t)((int32_t)(rng_next(&s) % 32768u) - 16384) & 0xFFFF;
    smg_wr32(img, X_ADDR + 2u * (uint32_t)i, lo | (hi << 16));
  }
  memset(h, 0, sizeof(h));
  for (int i = 0; i < TAPS; i++) {
    h[i] = (uint16_t)((int32_t)(rng_next(&s) % 1301u) - 650);
    smg_wr32(img, H_ADDR + 4u * (uint32_t)i, h[i]);
  }
  for (int i = 0; i < 32; i++) smg_wr32(img, HP_ADDR + 4u * (uint32_t)i, (uint32_t)h[2 * i] | ((uint32_t)h[2 * i + 1] << 16));
  for (int i = -16; i < SAMPLES / 2; i++) smg_wr32(img, Y_ADDR + 4u * (uint32_t)i, 0);
  smg_wr32(img, SMG_RESULT_ADDR, 0);
  b4_info_init(img, B4_KIND_FIR_Q15, TAPS, SAMPLES, X_ADDR, H_ADDR, Y_ADDR, TAPS * SAMPLES, 32, passes);

  smg_prog_init(&p, SMG_BOOT_PC);
  int main_label = smg_new_label(&p);
  smg_gen_frame(&p, main_label);
  smg_bind(&p, main_label);
  period(body);
  for (int pass = 0; pass < passes; pass++) {
    if (pass > 0) {
      b4_mark(&p, B4_MARK_DMA_ON);
      b4_wait(&p, 400);
    }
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

/* outputs against the integer reference, bit for bit */
int smg_fir_q15_b4_check(const smg_state_t *s) {
  int bad = 0;
  for (int i = 0; i < SAMPLES; i++) {
    int64_t acc = 0;
    for (int t = 0; t < TAPS; t++) {
      int64_t h = (int16_t)rd16(s, H_ADDR + 4u * (uint32_t)t);
      int64_t x = (int16_t)rd16(s, X_ADDR + 2u * (uint32_t)(i + t));
      acc += 2 * h * x;
    }
    int64_t r = (acc + 32768) >> 16;
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    if ((int16_t)rd16(s, Y_ADDR + 2u * (uint32_t)i) != r) bad++;
  }
  return bad;
}
