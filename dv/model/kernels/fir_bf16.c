#include <string.h>

#include "smg_gen.h"

#define TAPS 50
#define SAMPLES 1024
#define BLOCKS (SAMPLES / 16)
#define PERIOD 102
#define X_ADDR 0x00004000u
#define H_ADDR 0x00010000u
#define YE_ADDR 0x00020020u
#define YO_ADDR 0x00021020u

/* words the testbench reads: the layout and the expected counts, then the counters the program
   measured; the program stores the done word at the mark address last */
#define INFO_ADDR 0x00000800u
#define INFO_MEASURED 9
#define INFO_BF16 2u
#define FIR_MARK_ADDR 0x00000080u
#define KERNEL_DONE 0x4B1Du

/* Registers, the same in X and Y. A partial set holds four binary32 quads: even outputs of even
   taps, odd outputs of even taps, then the same for odd taps. */
#define PART_A 0
#define PART_B 16
#define EVEN0 0
#define ODD0 4
#define EVEN1 8
#define ODD1 12
#define DATA 32
#define COEF 48
#define YE 52
#define YO 56

/* pointers: J0 samples, K0 coefficients (circular), K1 even outputs, J1 odd outputs, J8 block step */
#define P_X 0
#define P_H 0
#define P_YE 1
#define P_YO 1
#define M_STEP 8

#define R_CNT0 20
#define R_CNT1 23
#define R_INFO 26

static uint32_t rng_next(uint64_t *s) {
  *s ^= *s >> 12;
  *s ^= *s << 25;
  *s ^= *s >> 27;
  return (uint32_t)((*s * 0x2545F4914F6CDD1Dull) >> 32);
}

/* samples below 1 and down to 2^-8, with some zeros; taps from 2^-9 up to 2^-5 */
static uint32_t sample(uint64_t *s) {
  uint32_t r = rng_next(s);
  uint32_t sign = (r >> 31) << 15;
  if ((r & 31u) == 0) return sign;
  return sign | ((119u + (r >> 16) % 8u) << 7) | ((r >> 4) & 0x7Fu);
}

static uint32_t tap(uint64_t *s) {
  uint32_t r = rng_next(s);
  return ((r >> 31) << 15) | ((118u + (r >> 16) % 4u) << 7) | ((r >> 4) & 0x7Fu);
}

/* tap t takes two lines, half 0 then half 1; lines 2 and 3 reduce the previous block */
static int tap_line(int t) { return t == 0 ? 0 : 2 * t + 2; }

typedef struct {
  uint32_t w[4];
  int n;
} kline_t;

static void add(kline_t *l, uint32_t w) { l->w[l->n++] = w; }

/* One period of 16 outputs. A DAB load gives each block 8 consecutive samples, and lane i of the
   half-0 form takes sample 2i and the half-1 form sample 2i + 1, so the even and odd outputs of a
   block build up in separate quads. */
static void period(kline_t *lines, int cur, int prev, int first_tap_global) {
  memset(lines, 0, sizeof(kline_t) * PERIOD);
  add(&lines[2], smg_e_mac(SMG_BLK_XY, SMG_FADD, YE, prev + EVEN0, prev + EVEN1, SMG_SZ_4));
  add(&lines[3], smg_e_mac(SMG_BLK_XY, SMG_FADD, YO, prev + ODD0, prev + ODD1, SMG_SZ_4));
  for (int t = 0; t < TAPS; t++) {
    int g = first_tap_global + t;
    int set = t % 2 ? EVEN1 : EVEN0;
    add(&lines[tap_line(t)],
        smg_e_hfp(SMG_BLK_XY, SMG_FMAW_B_H0_BF, cur + set, DATA + 4 * (g % 4), COEF + g % 4, SMG_SZ_4));
    add(&lines[tap_line(t) + 1],
        smg_e_hfp(SMG_BLK_XY, SMG_FMAW_B_H1_BF, cur + set + ODD0, DATA + 4 * (g % 4), COEF + g % 4, SMG_SZ_4));
  }

  /* the previous set starts again from zero once its sums are read */
  for (int i = 0; i < 4; i++) add(&lines[10 + i], smg_e_alu(SMG_BLK_XY, SMG_MOVI, prev + 4 * i, 0, 0, SMG_SZ_4));

  /* loads three lines ahead of their tap; tap 0 of the next block at the end */
  for (int t = 1; t <= TAPS; t++) {
    int at = t < TAPS ? tap_line(t) - 3 : PERIOD - 3;
    int g = first_tap_global + t;
    int last = t == TAPS - 1;
    add(&lines[at], smg_e_ldd(SMG_J, 8, SMG_RT_SPLIT, DATA + 4 * (g % 4), P_X, last ? SMG_AM_POSTR : SMG_AM_POST,
                              last ? M_STEP : 1));
    add(&lines[at], smg_e_ld(SMG_K, 1, SMG_RT_BCAST, COEF + g % 4, P_H, SMG_AM_CIRC, 2));
  }
  add(&lines[8], smg_e_st(SMG_K, 8, SMG_RT_SPLIT, YE, P_YE, SMG_AM_POST, 16));
  add(&lines[8], smg_e_st(SMG_J, 8, SMG_RT_SPLIT, YO, P_YO, SMG_AM_POST, 16));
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

int smg_fir_bf16_build(smg_state_t *img, uint32_t seed, smg_kernel_t *k) {
  uint64_t s = 0xD1B54A32D192ED03ull ^ ((uint64_t)seed << 23) ^ 0xBF16;
  smg_prog_t p;
  kline_t body[2][PERIOD];
  const uint32_t info[INFO_MEASURED] = {
      INFO_BF16, TAPS, SAMPLES, X_ADDR, H_ADDR, YE_ADDR, YO_ADDR, 0, (uint32_t)TAPS * SAMPLES};

  // data: BF16 samples two to a word, each tap in both halves of its word
  for (int i = 0; i < SAMPLES + TAPS + 64; i += 2)
    smg_wr32(img, X_ADDR + 2u * (uint32_t)i, sample(&s) | (sample(&s) << 16));
  for (int i = 0; i < TAPS; i++) {
    uint32_t h = tap(&s);
    smg_wr32(img, H_ADDR + 4u * (uint32_t)i, h | (h << 16));
  }
  for (int i = -8; i < SAMPLES / 2; i++) {
    smg_wr32(img, YE_ADDR + 4u * (uint32_t)i, 0);
    smg_wr32(img, YO_ADDR + 4u * (uint32_t)i, 0);
  }
  for (int i = 0; i < 16; i++) smg_wr32(img, INFO_ADDR + 4u * (uint32_t)i, i < INFO_MEASURED ? info[i] : 0xFFFFFFFFu);
  smg_wr32(img, FIR_MARK_ADDR, 0);
  smg_wr32(img, SMG_RESULT_ADDR, 0);

  smg_prog_init(&p, SMG_BOOT_PC);
  int main_label = smg_new_label(&p);
  int end_label = smg_new_label(&p);
  smg_gen_frame(&p, main_label);
  smg_bind(&p, main_label);
  read_counters(&p, R_CNT0, 0);

  // pointers, the coefficient ring, and both partial sets at zero
  smg_emit_const(&p, SMG_J, P_X, X_ADDR);
  smg_emit_const(&p, SMG_K, P_H, H_ADDR);
  smg_endl(&p);
  smg_emit_const(&p, SMG_K, P_YE, YE_ADDR - 32u);
  smg_emit(&p, smg_e_agui(SMG_J, SMG_A_MOV, M_STEP, 0, (32 - 2 * (TAPS - 1)) & 0x7FF));
  smg_endl(&p);
  smg_emit_const(&p, SMG_J, P_YO, YO_ADDR - 32u);
  smg_emit_const(&p, SMG_K, 2, H_ADDR);
  smg_endl(&p);
  smg_line2(&p, smg_e_agui(SMG_K, SMG_A_MOVL, P_H, 0, 4 * TAPS), smg_e_agui(SMG_J, SMG_A_MOV, 9, 0, 0));
  smg_line1(&p, smg_e_agu(SMG_K, SMG_A_MOVB, P_H, 0, 2));
  smg_line1(&p, smg_e_mts(SMG_SR_FPCR, 9));
  for (int i = 0; i < 8; i++) smg_line1(&p, smg_e_alu(SMG_BLK_XY, SMG_MOVI, PART_A + 4 * i, 0, 0, SMG_SZ_4));

  // loads of tap 0 of the first block with the loop setup
  period(body[0], PART_A, PART_B, 0);
  period(body[1], PART_B, PART_A, TAPS);
  kline_t pre;
  pre.n = 0;
  for (int i = 0; i < body[1][PERIOD - 3].n; i++)
    if ((body[1][PERIOD - 3].w[i] >> 28 & 7) == 5) add(&pre, body[1][PERIOD - 3].w[i]);
  add(&pre, smg_e_loop(0, 0, BLOCKS / 2, 0));
  while ((smg_here(&p) + 4u * (uint32_t)pre.n) & 15) smg_line1(&p, smg_e_nop());
  for (int i = 0; i < pre.n - 1; i++) smg_emit(&p, pre.w[i]);
  smg_emit_loop(&p, 0, 0, BLOCKS / 2, end_label);
  smg_endl(&p);

  // two periods a pass, so that the partial sets alternate
  for (int h = 0; h < 2; h++)
    for (int i = 0; i < PERIOD; i++) emit(&p, &body[h][i]);
  smg_bind_last(&p, end_label);

  // last block
  smg_line1(&p, smg_e_mac(SMG_BLK_XY, SMG_FADD, YE, PART_B + EVEN0, PART_B + EVEN1, SMG_SZ_4));
  smg_line1(&p, smg_e_mac(SMG_BLK_XY, SMG_FADD, YO, PART_B + ODD0, PART_B + ODD1, SMG_SZ_4));
  smg_line2(&p, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, YE, P_YE, SMG_AM_POST, 16),
            smg_e_st(SMG_J, 8, SMG_RT_SPLIT, YO, P_YO, SMG_AM_POST, 16));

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
  k->y_addr = YE_ADDR;
  k->useful_ops = (long)TAPS * SAMPLES;
  k->peak_per_cycle = 8;
  k->target = 0;
  return rc;
}
