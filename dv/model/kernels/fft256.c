#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "smg_gen.h"

#define POINTS 256
#define STAGES 8
#define GROUPS 16
#define BUTTERFLIES (POINTS / 2 * STAGES)

/* real parts in bank 0, imaginary parts one bank above, twiddles in bank 2; every array is 1 KB aligned */
#define REAL_IN 0x00004000u
#define REAL_WORK 0x00005000u
#define REAL_OUT 0x00006000u
#define IMAG 0x00010000u
#define TWIDDLE 0x00020000u
#define PARAMS 0x00021000u

/* the K block of the parameters sits five rows above the J block, so that the two ports, which read
   them in the same lines, always meet opposite half-banks */
#define PARAMS_K 0x000000A0u

/* group anchors walk 248 samples circularly, so that a stride of two blocks wraps onto the next group */
#define RING (4 * 248)

/* compute registers of one set, the same in X and Y; the second set is 32 above */
#define A_RE 0
#define A_IM 4
#define B_RE 8
#define B_IM 12
#define P_RE 16
#define P_IM 20
#define W_RE 24
#define W_IM 28
#define SET 32

/* address registers: J0..J7 hold the load anchors and K0..K7 the store anchors of stages 0..7;
   the modifiers are indexed by the size z of the stage, half-span d = 128 >> z */
#define M_STEP 8
#define M_LOW 13
#define M_HALF 18
#define M_REAL 23
#define P_TW 24
#define P_SRC 25
#define P_DST 26
#define R_ZERO 27
#define R_PARAM 28

#define TIMELINE 2048
#define STAGE_LINES (8 * GROUPS)
#define PERM_LINES 10

enum { U_J = 1, U_K = 2, U_SEQ = 4, U_ALU = 8, U_MAC = 16 };

typedef struct {
  uint32_t w[4];
  int n;
  unsigned units;
  int loop;
} fline_t;

typedef struct {
  fline_t line[TIMELINE];
  int used;
  struct {
    int start;
    int len;
    int count;
  } roll[STAGES + 1];
  int nroll;
  int error;
} timeline_t;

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

static int rev(int v, int bits) {
  int r = 0;
  for (int i = 0; i < bits; i++) r |= ((v >> i) & 1) << (bits - 1 - i);
  return r;
}

/* W^e with W = exp(-2 pi i / 256), rounded once to FP32 */
static void twiddle(int e, float *wr, float *wi) {
  const double two_pi = 6.28318530717958647692528676655900577;
  *wr = (float)cos(two_pi * e / POINTS);
  *wi = (float)-sin(two_pi * e / POINTS);
}

/* stages 0..4 run on the natural layout with half-span 128 >> s; the permutation then puts the data in
   natural index order and stages 5..7 pair samples 2^s apart */
static int stage_size(int stage) { return stage < 5 ? stage : 7 - stage; }
static int half_span(int stage) { return 128 >> stage_size(stage); }

/* group g of a stage covers sample n (lanes n..n+7) and its partner n + d; blocks of 2d samples are
   visited in the inner loop */
static int group_sample(int stage, int g) {
  int d = half_span(stage), blocks = 128 / d;
  return 8 * (g / blocks) + 2 * d * (g % blocks);
}

/* timeline */

static int fits(const timeline_t *tl, int t, unsigned unit, int words) {
  if (t < 0 || t >= TIMELINE) return 0;
  return !(tl->line[t].units & unit) && tl->line[t].n + words <= 4;
}

static void put(timeline_t *tl, int t, unsigned unit, int words, const uint32_t *w) {
  if (!fits(tl, t, unit, words)) {
    tl->error = 1;
    return;
  }
  fline_t *l = &tl->line[t];
  l->units |= unit;
  for (int i = 0; i < words; i++) l->w[l->n++] = w[i];
  if (t + 1 > tl->used) tl->used = t + 1;
}

static void put1(timeline_t *tl, int t, unsigned unit, uint32_t w) { put(tl, t, unit, 1, &w); }

/* move of a 32-bit constant into an address register, with an extension when it needs one */
static int constant(uint32_t *w, int unit, int reg, uint32_t value) {
  int32_t v = (int32_t)value;
  if (v >= -1024 && v < 1024) {
    w[0] = smg_e_agui(unit, SMG_A_MOV, reg, 0, v & 0x7FF);
    return 1;
  }
  w[0] = smg_e_immx(value >> 11);
  w[1] = smg_e_agui(unit, SMG_A_MOV, reg, 0, (int)(value & 0x7FF));
  return 2;
}

static int rolled_away(const timeline_t *tl, int t) {
  for (int r = 0; r < tl->nroll; r++)
    if (t >= tl->roll[r].start + tl->roll[r].len && t < tl->roll[r].start + tl->roll[r].len * tl->roll[r].count)
      return 1;
  return 0;
}

static int inside_roll(const timeline_t *tl, int t) {
  for (int r = 0; r < tl->nroll; r++)
    if (t >= tl->roll[r].start && t < tl->roll[r].start + tl->roll[r].len * tl->roll[r].count) return 1;
  return 0;
}

typedef struct {
  uint32_t w[2];
  int n;
  unsigned unit;
  int before;
} setup_t;

/* base or length of a circular pointer, from a constant so that it need not wait for the pointer */
static void set_ring(setup_t *s, int unit, int op, int reg, uint32_t value, int before) {
  s->n = constant(s->w, unit, reg, value);
  s->w[s->n - 1] = (s->w[s->n - 1] & ~(0x1Fu << 22)) | ((uint32_t)op << 22);
  s->unit = unit == SMG_J ? U_J : U_K;
  s->before = before;
}

typedef struct {
  int stage[STAGES];
  int perm;
} plan_t;

/* address registers of unit u as loaded from the parameter block */
static void parameters(uint32_t *v, int u) {
  int j = u == SMG_J;
  memset(v, 0, sizeof(uint32_t) * 32);
  for (int s = 0; s < STAGES; s++) {
    uint32_t real = s == 0 && j ? REAL_IN : s < 5 ? REAL_WORK : REAL_OUT;
    v[s] = real + IMAG + (j ? 4u * (uint32_t)half_span(s) : 0u);
  }
  for (int z = 0; z < 5; z++) {
    uint32_t d = 128u >> z;
    v[M_STEP + z] = z == 0 ? 32u : 8u * d;
    v[M_LOW + z] = (j ? -4u : 4u) * d - IMAG;
    v[M_HALF + z] = (j ? -4u : 4u) * d;
  }
  v[M_REAL] = 0u - IMAG;
  v[P_TW] = j ? TWIDDLE : 0u;
  v[P_SRC] = REAL_WORK + (j ? 0u : IMAG);
  v[P_DST] = REAL_OUT + (j ? 0u : IMAG);
}

/* the address registers of each unit come in through the other port, three octets and a quad that stops
   short of the parameter pointer. Ring bases and lengths need an instruction of their own unit, so each
   goes into a free slot of the straight code before its stage. */
static void setup(timeline_t *tl, const plan_t *pl) {
  setup_t list[4 * STAGES];
  uint32_t w[2];
  int n = 0;
  for (int u = 0; u < 2; u++) {
    int other = u ^ 1, route = u == SMG_J ? SMG_RT_J : SMG_RT_K;
    unsigned port = other == SMG_J ? U_J : U_K;
    for (int i = 0; i < 4; i++)
      put1(tl, i + 1, port, smg_e_ld(other, i < 3 ? 8 : 4, route, 8 * i, R_PARAM, SMG_AM_POST, 16));
    put(tl, 0, port, constant(w, other, R_PARAM, PARAMS + (u == SMG_J ? 0u : PARAMS_K)), w);
    uint32_t v[32];
    parameters(v, u);
    for (int s = 0; s < STAGES; s++) {
      int before = pl->stage[s] + (u == SMG_J ? -8 : 8);
      set_ring(&list[n++], u, SMG_A_MOVB, s, v[s], before);
      set_ring(&list[n++], u, SMG_A_MOVL, s, RING, before);
    }
  }

  // round to nearest even, whatever state the core starts from
  int at = 5;
  while (!fits(tl, at, U_SEQ, 1)) at++;
  put1(tl, at, U_SEQ, smg_e_mts(SMG_SR_FPCR, R_ZERO));

  // earliest deadline first, each into the first line with room
  for (int done = 0; done < n; done++) {
    int best = -1;
    for (int i = 0; i < n; i++)
      if (list[i].n && (best < 0 || list[i].before < list[best].before)) best = i;
    setup_t *o = &list[best];
    int t = 0;
    while (t < o->before && (inside_roll(tl, t) || !fits(tl, t, o->unit, o->n))) t++;
    if (t < o->before)
      put(tl, t, o->unit, o->n, o->w);
    else
      tl->error = 1;
    o->n = 0;
  }
}

/* one group of eight butterflies, lanes 0..3 in X and 4..7 in Y: its FP work sits at t0 .. t0 + 7, its
   loads in the eight lines before and its stores four lines after */
static void group(timeline_t *tl, int t0, int stage, int g) {
  int set = (g & 1) * SET, z = stage_size(stage), vec = stage >= 5;
  int ar = set + A_RE, ai = set + A_IM, br = set + B_RE, bi = set + B_IM;
  int pr = set + P_RE, pi = set + P_IM, wr = set + W_RE, wi = vec ? set + W_IM : set + W_RE + 1;
  int fma = vec ? SMG_FMA : SMG_FMA_B, fms = vec ? SMG_FMS : SMG_FMS_B;

  // twiddles in group order: one pair for all lanes, or a vector of eight
  if (vec) {
    put1(tl, t0 - 8, U_J, smg_e_ld(SMG_J, 8, SMG_RT_SPLIT, wr, P_TW, SMG_AM_POST, 16));
    put1(tl, t0 - 7, U_J, smg_e_ld(SMG_J, 8, SMG_RT_SPLIT, wi, P_TW, SMG_AM_POST, 16));
  } else {
    put1(tl, t0 - 8, U_J, smg_e_ld(SMG_J, 2, SMG_RT_BCAST, wr, P_TW, SMG_AM_POST, 4));
  }

  // the anchor is b imaginary, the last load, which steps it
  put1(tl, t0 - 4, U_J, smg_e_ld(SMG_J, 8, SMG_RT_SPLIT, ar, stage, SMG_AM_OFFR, M_LOW + z));
  put1(tl, t0 - 3, U_J, smg_e_ld(SMG_J, 8, SMG_RT_SPLIT, br, stage, SMG_AM_OFFR, M_REAL));
  put1(tl, t0 - 2, U_J, smg_e_ld(SMG_J, 8, SMG_RT_SPLIT, ai, stage, SMG_AM_OFFR, M_HALF + z));
  put1(tl, t0 - 1, U_J, smg_e_ld(SMG_J, 8, SMG_RT_SPLIT, bi, stage, SMG_AM_CIRCR, M_STEP + z));
  put1(tl, t0 - 1, U_ALU, smg_e_alu(SMG_BLK_XY, SMG_MOV, pr, ar, 0, SMG_SZ_4));
  put1(tl, t0 + 1, U_ALU, smg_e_alu(SMG_BLK_XY, SMG_MOV, pi, ai, 0, SMG_SZ_4));

  // a' = a + w b in the copies P, b' = a - w b in place of a
  put1(tl, t0 + 0, U_MAC, smg_e_mac(SMG_BLK_XY, fms, ar, br, wr, SMG_SZ_4));
  put1(tl, t0 + 1, U_MAC, smg_e_mac(SMG_BLK_XY, fma, pr, br, wr, SMG_SZ_4));
  put1(tl, t0 + 2, U_MAC, smg_e_mac(SMG_BLK_XY, fms, ai, bi, wr, SMG_SZ_4));
  put1(tl, t0 + 3, U_MAC, smg_e_mac(SMG_BLK_XY, fma, pi, bi, wr, SMG_SZ_4));
  put1(tl, t0 + 4, U_MAC, smg_e_mac(SMG_BLK_XY, fma, ar, bi, wi, SMG_SZ_4));
  put1(tl, t0 + 5, U_MAC, smg_e_mac(SMG_BLK_XY, fms, pr, bi, wi, SMG_SZ_4));
  put1(tl, t0 + 6, U_MAC, smg_e_mac(SMG_BLK_XY, fms, ai, br, wi, SMG_SZ_4));
  put1(tl, t0 + 7, U_MAC, smg_e_mac(SMG_BLK_XY, fma, pi, br, wi, SMG_SZ_4));

  // stores in the order the results are ready; the anchor is a' imaginary
  put1(tl, t0 + 8, U_K, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, ar, stage, SMG_AM_OFFR, M_LOW + z));
  put1(tl, t0 + 9, U_K, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, pr, stage, SMG_AM_OFFR, M_REAL));
  put1(tl, t0 + 10, U_K, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, ai, stage, SMG_AM_OFFR, M_HALF + z));
  put1(tl, t0 + 11, U_K, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, pi, stage, SMG_AM_CIRCR, M_STEP + z));
}

static void stage_body(timeline_t *tl, int t0, int stage) {
  for (int g = 0; g < GROUPS; g++) group(tl, t0 + 8 * g, stage, g);
  tl->roll[tl->nroll].start = t0 + 8;
  tl->roll[tl->nroll].len = 16;
  tl->roll[tl->nroll].count = (GROUPS - 2) / 2;
  tl->nroll++;
}

/* bit-reversal permutation of WORK into OUT: a two-word split load takes sample p to X and p + 1 to Y,
   whose places are q and q + 128, so window m gathers eight places of each half and stores them as octets */
static void permutation(timeline_t *tl, int t0) {
  for (int m = 0; m < GROUPS; m++) {
    int t = t0 + PERM_LINES * m, set = (m & 1) * 16;
    for (int k = 0; k < 8; k++) {
      put1(tl, t + k, U_J, smg_e_ld(SMG_J, 2, SMG_RT_SPLIT, set + k, P_SRC, SMG_AM_BREV, M_STEP + 1));
      put1(tl, t + k, U_K, smg_e_ld(SMG_K, 2, SMG_RT_SPLIT, set + 8 + k, P_SRC, SMG_AM_BREV, M_STEP + 1));
    }
    t += m == GROUPS - 1 ? PERM_LINES : PERM_LINES + 8;
    put1(tl, t, U_J, smg_e_st(SMG_J, 8, SMG_RT_Y, set, P_DST, SMG_AM_OFFR, M_STEP + 1));
    put1(tl, t, U_K, smg_e_st(SMG_K, 8, SMG_RT_Y, set + 8, P_DST, SMG_AM_OFFR, M_STEP + 1));
    put1(tl, t + 1, U_J, smg_e_st(SMG_J, 8, SMG_RT_X, set, P_DST, SMG_AM_POST, 16));
    put1(tl, t + 1, U_K, smg_e_st(SMG_K, 8, SMG_RT_X, set + 8, P_DST, SMG_AM_POST, 16));
  }
  tl->roll[tl->nroll].start = t0 + PERM_LINES;
  tl->roll[tl->nroll].len = 2 * PERM_LINES;
  tl->roll[tl->nroll].count = (GROUPS - 2) / 2;
  tl->nroll++;
}

static int same_line(const fline_t *a, const fline_t *b) {
  return a->n == b->n && !memcmp(a->w, b->w, sizeof(uint32_t) * (size_t)a->n);
}

/* every rolled region must repeat its first window exactly; the loop instruction goes in the line before */
static void check_rolls(timeline_t *tl) {
  for (int r = 0; r < tl->nroll; r++) {
    int s = tl->roll[r].start, len = tl->roll[r].len;
    for (int i = 1; i < tl->roll[r].count; i++)
      for (int j = 0; j < len; j++)
        if (!same_line(&tl->line[s + j], &tl->line[s + i * len + j])) tl->error = 1;
    if (!fits(tl, s - 1, U_SEQ, 1)) tl->error = 1;
    tl->line[s - 1].units |= U_SEQ;
    tl->line[s - 1].loop = r + 1;
  }
}

/* loop bodies must start on a 16-byte boundary to run at one line a cycle, so NOPs go into free
   sequencer slots of the straight code before each loop rather than into lines of their own. */
static void align_loops(timeline_t *tl, uint32_t base) {
  uint32_t addr = base;
  int last = 0;
  for (int t = 0; t < tl->used; t++) {
    if (rolled_away(tl, t)) continue;
    fline_t *l = &tl->line[t];
    if (l->loop) {
      int words = l->n + 1;
      int need = (int)((16 - ((addr + 4u * (uint32_t)words) & 15)) & 15) / 4;
      for (int u = t; u >= last && need > 0; u--) {
        fline_t *p = &tl->line[u];
        if (inside_roll(tl, u) || p->n == 0 || p->n == 4 || (p->units & U_SEQ)) continue;
        p->w[p->n++] = smg_e_nop();
        p->units |= U_SEQ;
        need--;
        if (u < t) addr += 4;
      }
      if (need) tl->error = 1;
      words = l->n + 1;
      addr += 4u * (uint32_t)words;
      last = t + 1;
      continue;
    }
    addr += 4u * (uint32_t)l->n;
  }
}

static void emit(const timeline_t *tl, smg_prog_t *p) {
  int end_label[STAGES + 1];
  for (int t = 0; t < tl->used; t++) {
    if (rolled_away(tl, t)) continue;
    const fline_t *l = &tl->line[t];
    for (int r = 0; r < tl->nroll; r++)
      if (t == tl->roll[r].start + tl->roll[r].len - 1) {
        for (int i = 0; i < l->n; i++) smg_emit(p, l->w[i]);
        smg_endl(p);
        smg_bind_last(p, end_label[r]);
        l = NULL;
        break;
      }
    if (!l) continue;
    if (l->n == 0 && !l->loop) continue;
    for (int i = 0; i < l->n; i++) smg_emit(p, l->w[i]);
    if (l->loop) {
      int r = l->loop - 1;
      end_label[r] = smg_new_label(p);
      smg_emit_loop(p, 0, 0, tl->roll[r].count, end_label[r]);
    }
    smg_endl(p);
  }
}

static void tables(smg_state_t *img, uint64_t *seed) {
  uint32_t a = TWIDDLE;
  for (int i = 0; i < POINTS; i++) {
    float re = (float)((int32_t)rng_next(seed)) / 2147483648.0f;
    float im = (float)((int32_t)rng_next(seed)) / 2147483648.0f;
    smg_wr32(img, REAL_IN + 4u * (uint32_t)i, f2u(re));
    smg_wr32(img, REAL_IN + IMAG + 4u * (uint32_t)i, f2u(im));
    smg_wr32(img, REAL_WORK + 4u * (uint32_t)i, 0);
    smg_wr32(img, REAL_WORK + IMAG + 4u * (uint32_t)i, 0);
    smg_wr32(img, REAL_OUT + 4u * (uint32_t)i, 0);
    smg_wr32(img, REAL_OUT + IMAG + 4u * (uint32_t)i, 0);
  }

  // address registers, J block then K block
  for (int u = 0; u < 2; u++) {
    uint32_t v[32];
    parameters(v, u);
    for (int r = 0; r < R_PARAM; r++) smg_wr32(img, PARAMS + (u == SMG_J ? 0u : PARAMS_K) + 4u * (uint32_t)r, v[r]);
  }

  // twiddles in the order the groups read them
  for (int s = 0; s < STAGES; s++) {
    int d = half_span(s), blocks = 128 / d;
    for (int g = 0; g < GROUPS; g++) {
      float wr[8], wi[8];
      int lanes = s < 5 ? 1 : 8;
      for (int l = 0; l < lanes; l++) {
        int e = s < 5 ? rev(g % blocks, 7) : (8 * (g / blocks) + l) * (128 / d);
        twiddle(e, &wr[l], &wi[l]);
      }
      for (int l = 0; l < lanes; l++, a += 4) smg_wr32(img, a, f2u(wr[l]));
      for (int l = 0; l < lanes; l++, a += 4) smg_wr32(img, a, f2u(wi[l]));
    }
  }
}

/* stages 0..4 run back to back, each one's first loads inside the last lines of the one before; the
   permutation waits for the last stores of stage 4, and stage 5 for the permutation's last register reads */
static void plan(plan_t *pl, int lead) {
  int t = lead + 8;
  for (int s = 0; s < 5; s++, t += STAGE_LINES) pl->stage[s] = t;
  pl->perm = t + 4;
  t = pl->perm + PERM_LINES * GROUPS + 2 + 8;
  for (int s = 5; s < STAGES; s++, t += STAGE_LINES) pl->stage[s] = t;
}

static void lay_out(timeline_t *tl, const plan_t *pl) {
  memset(tl, 0, sizeof(*tl));
  for (int s = 0; s < STAGES; s++) {
    stage_body(tl, pl->stage[s], s);
    if (s == 4) permutation(tl, pl->perm);
  }
  setup(tl, pl);
  check_rolls(tl);
  align_loops(tl, SMG_MAIN_PC);
}

int smg_fft256_build(smg_state_t *img, uint32_t seed, smg_kernel_t *k) {
  uint64_t s = 0x5DEECE66Dull ^ ((uint64_t)seed << 17) ^ 0xFF7;
  timeline_t *tl = (timeline_t *)malloc(sizeof(timeline_t));
  smg_prog_t p;
  plan_t pl;
  if (!tl) return -1;

  tables(img, &s);
  smg_wr32(img, SMG_RESULT_ADDR, 0);

  // the shortest lead-in that leaves room for the setup
  int lead = 2;
  for (; lead < 64; lead++) {
    plan(&pl, lead);
    lay_out(tl, &pl);
    if (!tl->error) break;
  }
  if (tl->error) {
    free(tl);
    return -1;
  }

  smg_prog_init(&p, SMG_BOOT_PC);
  int main_label = smg_new_label(&p);
  smg_gen_frame(&p, main_label);
  smg_bind(&p, main_label);
  if (smg_here(&p) != SMG_MAIN_PC) tl->error = 1;
  emit(tl, &p);
  smg_gen_end(&p);

  int rc = smg_prog_finish(&p) || tl->error ? -1 : 0;
  smg_gen_load(img, &p);
  smg_prog_free(&p);
  free(tl);
  memset(k, 0, sizeof(*k));
  k->samples = POINTS;
  k->x_addr = REAL_IN;
  k->h_addr = TWIDDLE;
  k->y_addr = REAL_OUT;
  k->imag_offset = IMAG;
  k->useful_ops = 8L * BUTTERFLIES;
  k->peak_per_cycle = 8;
  k->target = 0;
  return rc;
}

/* reference */

static void butterfly(float *x, float *y, int a, int b, float wr, float wi) {
  float qr = fmaf(-x[b], wr, x[a]), pr = fmaf(x[b], wr, x[a]);
  float qi = fmaf(-y[b], wr, y[a]), pi = fmaf(y[b], wr, y[a]);
  qr = fmaf(y[b], wi, qr);
  pr = fmaf(-y[b], wi, pr);
  qi = fmaf(-x[b], wi, qi);
  pi = fmaf(x[b], wi, pi);
  x[a] = pr;
  y[a] = pi;
  x[b] = qr;
  y[b] = qi;
}

/* the kernel's own order of roundings, in C */
static void fft_same_order(float *x, float *y) {
  float wr, wi, u[POINTS], v[POINTS];
  for (int s = 0; s < 5; s++) {
    int d = 128 >> s;
    for (int g = 0; g < GROUPS; g++) {
      int n = group_sample(s, g);
      twiddle(rev(n / (2 * d), 7), &wr, &wi);
      for (int l = 0; l < 8; l++) butterfly(x, y, n + l, n + l + d, wr, wi);
    }
  }
  for (int q = 0; q < POINTS; q++) {
    u[q] = x[rev(q, 8)];
    v[q] = y[rev(q, 8)];
  }
  for (int s = 5; s < STAGES; s++) {
    int h = 1 << s;
    for (int i = 0; i < POINTS; i++)
      if (!(i & h)) {
        twiddle((i % h) * (128 / h), &wr, &wi);
        butterfly(u, v, i, i + h, wr, wi);
      }
  }
  memcpy(x, u, sizeof(u));
  memcpy(y, v, sizeof(v));
}

/* |y - dft(x)| / |dft(x)| over all bins, against a long double DFT; also counts output words that differ
   from the same algorithm in C */
double smg_fft256_check(const smg_state_t *s, const smg_kernel_t *k, double *bound_used, int *exact_mismatches) {
  float xr[POINTS], xi[POINTS], yr[POINTS], yi[POINTS];
  long double c[POINTS], sn[POINTS];
  const long double two_pi = 6.28318530717958647692528676655900577L;
  for (int i = 0; i < POINTS; i++) {
    xr[i] = u2f(smg_rd32(s, k->x_addr + 4u * (uint32_t)i));
    xi[i] = u2f(smg_rd32(s, k->x_addr + k->imag_offset + 4u * (uint32_t)i));
    c[i] = cosl(two_pi * i / POINTS);
    sn[i] = sinl(two_pi * i / POINTS);
  }
  memcpy(yr, xr, sizeof(xr));
  memcpy(yi, xi, sizeof(xi));
  fft_same_order(yr, yi);

  long double err = 0, norm = 0;
  *exact_mismatches = 0;
  for (int b = 0; b < POINTS; b++) {
    long double re = 0, im = 0;
    for (int i = 0; i < POINTS; i++) {
      int e = (b * i) % POINTS;
      re += xr[i] * c[e] + xi[i] * sn[e];
      im += xi[i] * c[e] - xr[i] * sn[e];
    }
    uint32_t gr = smg_rd32(s, k->y_addr + 4u * (uint32_t)b);
    uint32_t gi = smg_rd32(s, k->y_addr + k->imag_offset + 4u * (uint32_t)b);
    *exact_mismatches += (gr != f2u(yr[b])) + (gi != f2u(yi[b]));
    long double dr = u2f(gr) - re, di = u2f(gi) - im;
    err += dr * dr + di * di;
    norm += re * re + im * im;
  }
  *bound_used = 41.0 * ldexp(1.0, -24);
  double rel = norm > 0 ? (double)sqrtl(err / norm) : 1.0;
  return rel == rel ? rel : 1.0;
}
