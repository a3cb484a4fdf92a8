#include <math.h>
#include <string.h>

#include "kernels_b4.h"

#define N 64
#define ROWS 4
#define COLS 16
#define TILE_LINES (N * ROWS)
#define ROW_BYTES (4u * N)
#define GROUPS (N / COLS)
#define TILE_PAIRS (N / ROWS / 2)

/* A is held transposed (word k * 64 + i is A[i][k]), B and C by rows; the kilobyte below C takes
   the stores of the tile before the first of each column group */
#define AT_ADDR 0x00004000u
#define B_ADDR 0x00010000u
#define C_ADDR 0x00020400u
#define SCRATCH_BYTES (ROWS * ROW_BYTES)

/* registers, the same in every block: two sets of four output quads, then B and A twice each */
#define CSET(s) (16 * (s))
#define BQ(b) (32 + 4 * (b))
#define AQ(b) (40 + 4 * (b))

/* pointers: J0 columns of A, J1 and K1 rows of B, J2 and K2 rows of C; J3, K3, J4 and K4 the
   column group's B and C; J8 and K8 one row, J9 and J10, K10 the steps back after row 63 */
#define P_A 0
#define P_B 1
#define P_C 2
#define G_B 3
#define G_C 4
#define M_ROW 8
#define M_A_END 9
#define M_B_END 10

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

/* A tile is 4 rows by 16 columns of C, 16 words a block: X, Y, Z and W take 4 columns each. Line
   4k + r runs one FMA.B on all four blocks for row r and step k, from the B quad of step k and
   word r of the A quad. The loads of step k + 1 come in lines 4k and 4k + 1, and lines 4k + 2
   of steps 2 to 5 store the rows of the tile before, held in the other set. */
static void tile(b4_line_t *lines, int set) {
  memset(lines, 0, sizeof(b4_line_t) * TILE_LINES);
  for (int k = 0; k < N; k++) {
    int next = (k + 1) % N, b = k % 2, nb = next % 2;
    for (int r = 0; r < ROWS; r++) {
      int op = k == 0 ? SMG_FMUL_B : SMG_FMA_B;
      b4_add(&lines[4 * k + r], smg_e_mac(SMG_BLK_XY, op, CSET(set) + 4 * r, BQ(b), AQ(b) + r, SMG_SZ_4), SMG_PF_BOTH);
    }
    int m_b = next == N - 1 ? M_B_END : M_ROW, m_a = next == N - 1 ? M_A_END : M_ROW;
    b4_add(&lines[4 * k], smg_e_ld(SMG_J, 8, SMG_RT_SPLIT, BQ(nb), P_B, SMG_AM_POSTR, m_b), SMG_PF_XY);
    b4_add(&lines[4 * k], smg_e_ld(SMG_K, 8, SMG_RT_SPLIT, BQ(nb), P_B, SMG_AM_POSTR, m_b), SMG_PF_ZW);
    b4_add(&lines[4 * k + 1], smg_e_ld(SMG_J, 4, SMG_RT_BCAST, AQ(nb), P_A, SMG_AM_POSTR, m_a), SMG_PF_BOTH);
    if (k >= 2 && k < 2 + ROWS) {
      int row = CSET(1 - set) + 4 * (k - 2);
      b4_add(&lines[4 * k + 2], smg_e_st(SMG_J, 8, SMG_RT_SPLIT, row, P_C, SMG_AM_POSTR, M_ROW), SMG_PF_XY);
      b4_add(&lines[4 * k + 2], smg_e_st(SMG_K, 8, SMG_RT_SPLIT, row, P_C, SMG_AM_POSTR, M_ROW), SMG_PF_ZW);
    }
  }
}

int smg_matmul_fp32_b4_build(smg_state_t *img, uint32_t seed) {
  uint64_t s = 0x5DEECE66Dull ^ ((uint64_t)seed << 23) ^ 0xB4AA;
  static b4_line_t body[2][TILE_LINES];
  smg_prog_t p;

  // A and B in [-1, 1), C and the scratch rows cleared
  for (int i = 0; i < N * N; i++) {
    smg_wr32(img, AT_ADDR + 4u * (uint32_t)i, f2u((float)((int32_t)rng_next(&s)) / 2147483648.0f));
    smg_wr32(img, B_ADDR + 4u * (uint32_t)i, f2u((float)((int32_t)rng_next(&s)) / 2147483648.0f));
  }
  for (uint32_t a = C_ADDR - SCRATCH_BYTES; a < C_ADDR + N * ROW_BYTES; a += 4) smg_wr32(img, a, 0);
  smg_wr32(img, SMG_RESULT_ADDR, 0);
  b4_info_init(img, B4_KIND_MATMUL, N, N, AT_ADDR, B_ADDR, C_ADDR, N * N * N, 16, 1);

  smg_prog_init(&p, SMG_BOOT_PC);
  int main_label = smg_new_label(&p);
  int group_end = smg_new_label(&p);
  int pairs_end = smg_new_label(&p);
  smg_gen_frame(&p, main_label);
  smg_bind(&p, main_label);
  b4_mark(&p, B4_MARK_PASS);
  b4_counters_begin(&p, SMG_SR_FMA_OPS);

  // steps, column group bases, rounding to nearest, the set stored by the first tile cleared
  smg_emit_const(&p, SMG_J, M_A_END, 16u - (N - 1) * ROW_BYTES);
  smg_emit(&p, smg_e_agui(SMG_K, SMG_A_MOV, M_ROW, 0, (int)ROW_BYTES));
  smg_endl(&p);
  smg_emit_const(&p, SMG_J, M_B_END, 0u - (N - 1) * ROW_BYTES);
  smg_emit_const(&p, SMG_K, M_B_END, 0u - (N - 1) * ROW_BYTES);
  smg_endl(&p);
  smg_emit_const(&p, SMG_J, G_B, B_ADDR);
  smg_emit_const(&p, SMG_K, G_B, B_ADDR + 32u);
  smg_endl(&p);
  smg_emit_const(&p, SMG_J, G_C, C_ADDR - SCRATCH_BYTES);
  smg_emit_const(&p, SMG_K, G_C, C_ADDR - SCRATCH_BYTES + 32u);
  smg_endl(&p);
  smg_line1(&p, smg_e_agui(SMG_J, SMG_A_MOV, M_ROW, 0, (int)ROW_BYTES));
  smg_line1(&p, smg_e_agui(SMG_J, SMG_A_MOV, 5, 0, 0));
  smg_line1(&p, smg_e_mts(SMG_SR_FPCR, 5));
  for (int r = 0; r < ROWS; r++) {
    const uint32_t w[1] = {smg_e_movi(SMG_BLK_XY, CSET(1) + 4 * r, 0, SMG_SZ_4)};
    const int pf[1] = {SMG_PF_BOTH};
    smg_line_pair(&p, 1, w, pf);
  }

  tile(body[0], 0);
  tile(body[1], 1);

  // one column group a pass of the outer loop
  b4_line_t start;
  memset(&start, 0, sizeof(start));
  b4_emit_with_loop(&p, &start, 0, GROUPS, group_end);
  smg_emit_const(&p, SMG_J, P_A, AT_ADDR);
  smg_emit(&p, smg_e_agu(SMG_K, SMG_A_MOV, P_B, 0, G_B));
  smg_endl(&p);
  smg_line2(&p, smg_e_agu(SMG_J, SMG_A_MOV, P_B, 0, G_B), smg_e_agu(SMG_K, SMG_A_MOV, P_C, 0, G_C));
  smg_line2(&p, smg_e_agu(SMG_J, SMG_A_MOV, P_C, 0, G_C), smg_e_agui(SMG_K, SMG_A_ADD, G_B, G_B, 4 * COLS));
  smg_line2(&p, smg_e_agui(SMG_J, SMG_A_ADD, G_B, G_B, 4 * COLS), smg_e_agui(SMG_K, SMG_A_ADD, G_C, G_C, 4 * COLS));
  smg_line1(&p, smg_e_agui(SMG_J, SMG_A_ADD, G_C, G_C, 4 * COLS));

  // step 0 of the first tile, then the tiles two at a time so that the sets alternate
  b4_line_t pre;
  memset(&pre, 0, sizeof(pre));
  b4_add(&pre, smg_e_ld(SMG_J, 8, SMG_RT_SPLIT, BQ(0), P_B, SMG_AM_POSTR, M_ROW), SMG_PF_XY);
  b4_add(&pre, smg_e_ld(SMG_K, 8, SMG_RT_SPLIT, BQ(0), P_B, SMG_AM_POSTR, M_ROW), SMG_PF_ZW);
  b4_emit(&p, &pre);
  memset(&pre, 0, sizeof(pre));
  b4_add(&pre, smg_e_ld(SMG_J, 4, SMG_RT_BCAST, AQ(0), P_A, SMG_AM_POSTR, M_ROW), SMG_PF_BOTH);
  b4_emit(&p, &pre);
  smg_line1(&p, smg_e_nop());
  memset(&pre, 0, sizeof(pre));
  b4_emit_with_loop(&p, &pre, 1, TILE_PAIRS, pairs_end);
  for (int h = 0; h < 2; h++)
    for (int i = 0; i < TILE_LINES; i++) b4_emit(&p, &body[h][i]);
  smg_bind_last(&p, pairs_end);

  // rows of the last tile
  for (int r = 0; r < ROWS; r++) {
    b4_line_t st;
    memset(&st, 0, sizeof(st));
    b4_add(&st, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, CSET(1) + 4 * r, P_C, SMG_AM_POSTR, M_ROW), SMG_PF_XY);
    b4_add(&st, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, CSET(1) + 4 * r, P_C, SMG_AM_POSTR, M_ROW), SMG_PF_ZW);
    b4_emit(&p, &st);
  }
  smg_bind_last(&p, group_end);

  b4_counters_end(&p, SMG_SR_FMA_OPS, 0);
  b4_mark(&p, B4_MARK_DONE);
  smg_gen_end(&p);

  int rc = smg_prog_finish(&p);
  smg_gen_load(img, &p);
  smg_prog_free(&p);
  return rc;
}

/* C against a long double product, within (r + 1) units of 2^-24 of sum |a b| with r = 64, since
   each output takes its 64 products in one chain of an FMUL and 63 FMAs */
int smg_matmul_fp32_b4_check(const smg_state_t *s, double *worst, double *bound_used) {
  int bad = 0;
  *bound_used = (N + 1) * ldexp(1.0, -24);
  *worst = 0;
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      long double ref = 0, mag = 0;
      for (int k = 0; k < N; k++) {
        long double a = u2f(smg_rd32(s, AT_ADDR + 4u * (uint32_t)(k * N + i)));
        long double b = u2f(smg_rd32(s, B_ADDR + 4u * (uint32_t)(k * N + j)));
        ref += a * b;
        mag += fabsl(a * b);
      }
      double c = u2f(smg_rd32(s, C_ADDR + 4u * (uint32_t)(i * N + j)));
      double e = mag > 0 ? (double)(fabsl((long double)c - ref) / mag) : fabs(c);
      if (!(e <= *worst)) *worst = e;
      if (!(e <= *bound_used)) bad++;
    }
  }
  return bad;
}
