#include <string.h>

#include "smg_cases.h"

/* Directed cases of the data cache. Each keeps a copy of the cache's tags, valid and LRU bits,
   updated in program order as its accesses are emitted, and checks DC_REFILL against it at every
   checkpoint; the lockstep checks every loaded value, store and fault against the model. */

#define SR_DCCTL 0x34
#define SR_DC_REFILL 0x4C
#define DCCTL_EN 0x1u
#define DCCTL_INV 0x2u
#define CORE_ID_DCACHE (1u << 3)

#define DC_SETS 256u
#define DC_LINE 32u
#define DC_WAY_STRIDE (DC_SETS * DC_LINE)
#define DC_DEVICE_BASE 0x80000000u

/* windows of the cases: cacheable lines, device words and data-memory words */
#define CACHED 0x40000000u
#define DEVICE 0x90000000u
#define LOCAL 0x00002000u
#define JUMP_TABLE 0x00003000u

/* words shared with smg_tb_cases_dcache.sv */
#define DC_INFO 0x00000D00u
#define INFO_REFILLS 0
#define INFO_EXCEPTIONS 1
#define INFO_TIMED 2
#define INFO_TIMES 4
#define TIMED_MAX 32

#define RESULT_EQUAL 1
#define RESULT_AT_MOST 2

/* J registers of the measurements */
#define R_T_BEGIN 13
#define R_T_END 14
#define R_VALUE 15
#define R_INFO 16

typedef struct {
  uint32_t tag[DC_SETS][2];
  uint8_t valid[DC_SETS][2];
  uint8_t lru[DC_SETS];
  int en;
  uint32_t refills;
  uint32_t ptr[2][32];
  int timed;
  int exceptions;
} dc_t;

static dc_t dc;

static void dc_begin(void) { memset(&dc, 0, sizeof(dc)); }

/* the cache in program order */

static int cacheable(uint32_t a) {
  if (a < SMG_DMEM_BASE + SMG_DMEM_SIZE) return 0;
  if (a - SMG_PTCM_BASE < SMG_PTCM_SIZE) return 0;
  return a < DC_DEVICE_BASE;
}

static uint32_t set_of(uint32_t a) { return (a / DC_LINE) % DC_SETS; }
static uint32_t tag_of(uint32_t a) { return a / DC_WAY_STRIDE; }

static int way_of(uint32_t a) {
  uint32_t s = set_of(a);
  for (int w = 0; w < 2; w++)
    if (dc.valid[s][w] && dc.tag[s][w] == tag_of(a)) return w;
  return -1;
}

static void shadow_load(uint32_t a) {
  if (!dc.en || !cacheable(a)) return;
  uint32_t s = set_of(a);
  int w = way_of(a);
  if (w < 0) {
    w = !dc.valid[s][0] ? 0 : !dc.valid[s][1] ? 1 : dc.lru[s];
    dc.valid[s][w] = 1;
    dc.tag[s][w] = tag_of(a);
    dc.refills++;
  }
  dc.lru[s] = (uint8_t)(1 - w);
}

static void shadow_store(uint32_t a) {
  if (!dc.en || !cacheable(a)) return;
  int w = way_of(a);
  if (w >= 0) dc.lru[set_of(a)] = (uint8_t)(1 - w);
}

static void shadow_invalidate(void) { memset(dc.valid, 0, sizeof(dc.valid)); }

/* program pieces */

static void point(smg_prog_t *p, int unit, int reg, uint32_t a) {
  line_const(p, unit, reg, a);
  dc.ptr[unit][reg] = a;
}

static void point2(smg_prog_t *p, int reg, uint32_t j_addr, uint32_t k_addr) {
  smg_emit_const(p, SMG_J, reg, j_addr);
  smg_emit_const(p, SMG_K, reg, k_addr);
  smg_endl(p);
  dc.ptr[SMG_J][reg] = j_addr;
  dc.ptr[SMG_K][reg] = k_addr;
}

/* a load or store at a byte offset from a pointer, entered in the copy of the cache */
static uint32_t ld(int unit, int words, int route, int reg, int ptr, int offset) {
  shadow_load(dc.ptr[unit][ptr] + (uint32_t)offset);
  return smg_e_ld(unit, words, route, reg, ptr, SMG_AM_OFF, offset / 2);
}

static uint32_t ldd(int unit, int words, int route, int reg, int ptr, int offset) {
  shadow_load(dc.ptr[unit][ptr] + (uint32_t)offset);
  return smg_e_ldd(unit, words, route, reg, ptr, SMG_AM_OFF, offset / 2);
}

static uint32_t st(int unit, int words, int route, int reg, int ptr, int offset) {
  shadow_store(dc.ptr[unit][ptr] + (uint32_t)offset);
  return smg_e_st(unit, words, route, reg, ptr, SMG_AM_OFF, offset / 2);
}

static void load_line(smg_prog_t *p, int unit, int ptr, int offset) {
  smg_line1(p, ld(unit, 8, unit == SMG_J ? SMG_RT_X : SMG_RT_Y, 0, ptr, offset));
}

static void dcctl(smg_prog_t *p, uint32_t v) {
  set_sysreg(p, SR_DCCTL, v);
  if ((v & DCCTL_EN) && !dc.en) shadow_invalidate();
  if (v & DCCTL_INV) shadow_invalidate();
  dc.en = (v & DCCTL_EN) != 0;
}

static void pause(smg_prog_t *p, int lines) {
  int end = smg_new_label(p);
  loop_begin(p, 1, lines, end);
  smg_line1(p, smg_e_nop());
  smg_bind_last(p, end);
}

static void expect(smg_prog_t *p, int kind, uint32_t want, int measured) {
  line_const(p, SMG_J, R_T0, (uint32_t)kind);
  line_const(p, SMG_J, R_T1, want);
  store_j(p, R_T0, R_RES_PTR, 4);
  store_j(p, R_T1, R_RES_PTR, 4);
  store_j(p, measured, R_RES_PTR, 4);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_RES_COUNT, R_RES_COUNT, 1));
}

static void refills_are(smg_prog_t *p) {
  smg_line1(p, smg_e_mfs(R_VALUE, SR_DC_REFILL));
  expect(p, RESULT_EQUAL, dc.refills, R_VALUE);
}

static void info_store(smg_prog_t *p, int word, int reg) {
  line_const(p, SMG_J, R_INFO, DC_INFO + 4u * (uint32_t)word);
  store_j(p, reg, R_INFO, 0);
}

/* the refill count for the bus check and the exceptions the case raised, last in every case */
static void close_case(smg_prog_t *p) {
  refills_are(p);
  info_store(p, INFO_REFILLS, R_VALUE);
  line_const(p, SMG_J, R_VALUE, (uint32_t)dc.exceptions);
  info_store(p, INFO_EXCEPTIONS, R_VALUE);
  line_const(p, SMG_J, R_VALUE, (uint32_t)dc.timed);
  info_store(p, INFO_TIMED, R_VALUE);
}

/* a line in a 16-byte slot of its own, which the frame's handler skips when it faults */
static void faulting(smg_prog_t *p, uint32_t a, uint32_t b) {
  fault_line(p, a, b);
  dc.exceptions++;
}

static void timed_begin(smg_prog_t *p) {
  nops(p, 6);
  smg_line1(p, smg_e_mfs(R_T_BEGIN, SMG_SR_CYCLE_LO));
}

/* the cycles since timed_begin, less the lines in between, into the next timing word */
static void timed_end(smg_prog_t *p) {
  smg_line1(p, smg_e_mfs(R_T_END, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T_END, R_T_END, R_T_BEGIN));
  if (dc.timed < TIMED_MAX) info_store(p, INFO_TIMES + dc.timed++, R_T_END);
}

/* fills, hits and victims: two ways of one set, the LRU way evicted, DAB loads from the cache */
void case_dc_fill_lru(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  const uint32_t a = CACHED + 0x100u, b = a + DC_WAY_STRIDE, d = a + 2u * DC_WAY_STRIDE;
  dcctl(p, DCCTL_EN);
  point(p, SMG_J, 1, a);
  point(p, SMG_J, 2, b);
  point(p, SMG_J, 3, d);
  point(p, SMG_K, 1, a);
  refills_are(p);

  // two misses fill both ways, then every word of each hits
  load_line(p, SMG_J, 1, 0);
  load_line(p, SMG_J, 2, 0);
  for (int off = 0; off < 32; off += 4) {
    smg_line1(p, ld(SMG_J, 1, SMG_RT_X, 8, 1, off));
    smg_line1(p, ld(SMG_K, 1, SMG_RT_Y, 8, 1, off));
  }
  smg_line1(p, ld(SMG_J, 2, SMG_RT_SPLIT, 10, 2, 24));
  refills_are(p);

  // a third line evicts the least recently used way, again and again
  load_line(p, SMG_J, 1, 0);
  load_line(p, SMG_J, 3, 0);
  load_line(p, SMG_J, 1, 0);
  load_line(p, SMG_J, 2, 0);
  load_line(p, SMG_J, 3, 0);
  load_line(p, SMG_J, 1, 0);
  refills_are(p);

  // DAB loads at halfword offsets inside one line, a hit and a miss
  point(p, SMG_J, 4, CACHED + 0x200u);
  smg_line1(p, ldd(SMG_J, 4, SMG_RT_X, 12, 1, 2));
  smg_line1(p, ldd(SMG_J, 4, SMG_RT_Y, 12, 4, 10));
  smg_line1(p, ldd(SMG_J, 8, SMG_RT_SPLIT, 16, 4, 0));
  smg_line1(p, ld(SMG_J, 1, SMG_RT_X, 20, 4, 28));
  refills_are(p);

  // one line hit in a loop
  int end = smg_new_label(p);
  loop_begin(p, 0, 16, end);
  smg_line1(p, ld(SMG_K, 4, SMG_RT_Y, 24, 1, 16));
  smg_bind_last(p, end);
  refills_are(p);
  close_case(p);
}

/* a hit has result delay 3 and the post-modified pointer delay 1; two cached accesses of one set
   run at a line a cycle and of two sets at two cycles a line */
void case_dc_hit_delay(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  const uint32_t a = CACHED + 0x400u, b = CACHED + 0x440u;
  dcctl(p, DCCTL_EN);
  point(p, SMG_J, 5, a);
  point(p, SMG_K, 5, a);
  point(p, SMG_J, 6, b);
  load_line(p, SMG_J, 5, 0);
  load_line(p, SMG_J, 6, 0);
  refills_are(p);

  for (int k = 0; k <= 3; k++) {
    int stall = 3 - 1 - k;
    timed_begin(p);
    smg_line1(p, ld(SMG_J, 1, SMG_RT_X, 7, 5, 4));
    nops(p, k);
    smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 8, 7, 3, SMG_SZ_1));
    smg_line1(p, smg_e_mfs(R_T_END, SMG_SR_CYCLE_LO));
    smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T_END, R_T_END, R_T_BEGIN));
    expect(p, RESULT_EQUAL, (uint32_t)(k + 3 + (stall > 0 ? stall : 0)), R_T_END);
  }

  // the pointer of a post-modified hit is ready in the next line
  point(p, SMG_K, 6, a);
  dc.ptr[SMG_K][6] = a;
  timed_begin(p);
  shadow_load(a);
  smg_line1(p, smg_e_ld(SMG_K, 1, SMG_RT_Y, 7, 6, SMG_AM_POST, 2));
  smg_line1(p, smg_e_agui(SMG_K, SMG_A_ADD, 7, 6, 0));
  smg_line1(p, smg_e_mfs(R_T_END, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T_END, R_T_END, R_T_BEGIN));
  expect(p, RESULT_EQUAL, 3, R_T_END);

  // sixteen lines of two hits in one line, then in two sets
  for (int sets = 1; sets <= 2; sets++) {
    timed_begin(p);
    for (int i = 0; i < 16; i++) {
      uint32_t x = ld(SMG_J, 4, SMG_RT_X, 16, sets == 1 ? 5 : 6, 0);
      uint32_t y = ld(SMG_K, 4, SMG_RT_Y, 16, 5, 16);
      smg_line2(p, x, y);
    }
    smg_line1(p, smg_e_mfs(R_T_END, SMG_SR_CYCLE_LO));
    smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T_END, R_T_END, R_T_BEGIN));
    expect(p, RESULT_EQUAL, sets == 1 ? 17u : 33u, R_T_END);
  }
  refills_are(p);
  close_case(p);
}

/* both ports missing on one line take one refill; on two lines, port 0's goes first */
void case_dc_two_ports(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  for (uint32_t i = 0; i < 4; i++) {
    uint32_t line = CACHED + 0x800u + 0x20u * i;
    point2(p, 1, line, line);
    uint32_t x = ld(SMG_J, 4, SMG_RT_X, 0, 1, 0);
    uint32_t y = ld(SMG_K, 4, SMG_RT_Y, 0, 1, 16);
    smg_line2(p, x, y);
    refills_are(p);
  }

  // the same words from one row, and split loads of both halves
  point2(p, 2, CACHED + 0x900u, CACHED + 0x900u);
  uint32_t x = ld(SMG_J, 2, SMG_RT_X, 4, 2, 8);
  uint32_t y = ld(SMG_K, 2, SMG_RT_Y, 4, 2, 8);
  smg_line2(p, x, y);
  x = ld(SMG_J, 8, SMG_RT_SPLIT, 8, 2, 0);
  y = ld(SMG_K, 1, SMG_RT_X, 16, 2, 28);
  smg_line2(p, x, y);
  refills_are(p);

  // two lines of two sets, then two lines of one set, each pair missing together
  for (uint32_t i = 0; i < 4; i++) {
    uint32_t first = CACHED + 0xA00u + 0x40u * i;
    uint32_t second = (i & 1) ? first + 0x20u : first + DC_WAY_STRIDE;
    point2(p, 3, first, second);
    x = ld(SMG_J, 8, SMG_RT_X, 0, 3, 0);
    y = ld(SMG_K, 8, SMG_RT_Y, 0, 3, 0);
    smg_line2(p, x, y);
    refills_are(p);
  }

  // the set of the third pair: port 1's line is the most recent, so a third line evicts port 0's
  point(p, SMG_J, 4, CACHED + 0xA80u + 2u * DC_WAY_STRIDE);
  point2(p, 5, CACHED + 0xA80u, CACHED + 0xA80u + DC_WAY_STRIDE);
  load_line(p, SMG_J, 4, 0);
  load_line(p, SMG_K, 5, 0);
  load_line(p, SMG_J, 5, 0);
  refills_are(p);
  close_case(p);
}

/* write-through without allocation: a store updates a present line at its response and leaves
   an absent one absent; a load of the stored line waits for the store */
void case_dc_store_policy(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  const uint32_t present = CACHED + 0x1000u, absent = CACHED + 0x1040u, both = CACHED + 0x1080u;
  dcctl(p, DCCTL_EN);
  point2(p, 1, present, present);
  point2(p, 2, absent, absent);
  point2(p, 3, both, both);
  for (int r = 0; r < 8; r += 4) smg_line1(p, smg_e_movi(SMG_BLK_XY, 32 + r, 0x5A0 + r, SMG_SZ_4));
  load_line(p, SMG_J, 1, 0);
  refills_are(p);

  // a present line: the next line, and the one after, load what was stored
  smg_line1(p, st(SMG_J, 1, SMG_RT_X, 32, 1, 8));
  smg_line1(p, ld(SMG_K, 4, SMG_RT_Y, 40, 1, 0));
  smg_line1(p, st(SMG_K, 4, SMG_RT_Y, 36, 1, 16));
  nops(p, 1);
  smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 40, 1, 0));
  smg_line1(p, st(SMG_J, 8, SMG_RT_SPLIT, 32, 1, 0));
  smg_line1(p, ld(SMG_K, 8, SMG_RT_Y, 48, 1, 0));
  refills_are(p);

  // an absent line stays absent, and its first load returns the stored word
  smg_line1(p, st(SMG_J, 1, SMG_RT_X, 33, 2, 4));
  smg_line1(p, st(SMG_K, 2, SMG_RT_Y, 34, 2, 24));
  smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 40, 2, 0));
  refills_are(p);

  // one line that misses on the line it stores to: refill first, the load sees the old words
  uint32_t x = ld(SMG_J, 8, SMG_RT_X, 48, 3, 0);
  uint32_t y = st(SMG_K, 1, SMG_RT_Y, 35, 3, 12);
  smg_line2(p, x, y);
  smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 56, 3, 0));
  refills_are(p);

  // two stores to external lines in one line fault before either is made
  faulting(p, st(SMG_J, 1, SMG_RT_X, 32, 1, 0), st(SMG_K, 1, SMG_RT_Y, 32, 2, 0));
  smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 40, 1, 0));
  smg_line1(p, ld(SMG_K, 8, SMG_RT_Y, 40, 2, 0));
  refills_are(p);
  close_case(p);
}

/* INV beside a refill: in the line after a missing load, in the same line, with EN clear, and
   DCCTL read back */
void case_dc_inv_refill(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  line_const(p, SMG_J, 9, DCCTL_EN | DCCTL_INV);
  for (uint32_t i = 0; i < 3; i++) {
    uint32_t line = CACHED + 0x1800u + 0x20u * i;
    point(p, SMG_J, 1, line);
    point(p, SMG_K, 1, line + DC_WAY_STRIDE);
    load_line(p, SMG_K, 1, 0);
    if (i == 0) {
      load_line(p, SMG_J, 1, 0);
      smg_line1(p, smg_e_mts(SR_DCCTL, 9));
    } else if (i == 1) {
      uint32_t x = ld(SMG_J, 8, SMG_RT_X, 0, 1, 0);
      smg_line2(p, x, smg_e_mts(SR_DCCTL, 9));
    } else {
      load_line(p, SMG_J, 1, 0);
      nops(p, 1);
      smg_line1(p, smg_e_mts(SR_DCCTL, 9));
    }
    shadow_invalidate();
    load_line(p, SMG_J, 1, 0);
    load_line(p, SMG_K, 1, 0);
    refills_are(p);
  }

  // INV with EN clear, then EN set
  smg_line1(p, smg_e_mfs(R_VALUE, SR_DCCTL));
  expect(p, RESULT_EQUAL, DCCTL_EN, R_VALUE);
  smg_line1(p, ld(SMG_J, 4, SMG_RT_X, 0, 1, 16));
  dcctl(p, DCCTL_INV);
  smg_line1(p, smg_e_mfs(R_VALUE, SR_DCCTL));
  expect(p, RESULT_EQUAL, 0, R_VALUE);
  smg_line1(p, ld(SMG_J, 4, SMG_RT_X, 0, 1, 0));
  dcctl(p, DCCTL_EN);
  load_line(p, SMG_J, 1, 0);
  load_line(p, SMG_J, 1, 0);
  refills_are(p);
  close_case(p);
}

/* EN changed every few lines among cached and device loads and stores, under backpressure */
static void en_from(smg_prog_t *p, int reg, int on) {
  smg_line1(p, smg_e_mts(SR_DCCTL, reg));
  if (on && !dc.en) shadow_invalidate();
  dc.en = on;
}

void case_dc_en_traffic(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 8, DCCTL_EN);
  line_const(p, SMG_J, 9, 0);
  point2(p, 4, DEVICE, DEVICE + 0x40u);
  for (int r = 0; r < 8; r += 4) smg_line1(p, smg_e_movi(SMG_BLK_XY, 32 + r, 0x300 + r, SMG_SZ_4));
  for (uint32_t i = 0; i < 12; i++) {
    uint32_t line = CACHED + 0x2000u + 0x20u * (i % 5);
    point2(p, 1, line, line + DC_WAY_STRIDE * (1 + i % 2));
    en_from(p, 8, 1);
    uint32_t x = ld(SMG_J, 8, SMG_RT_X, 0, 1, 0);
    uint32_t y = ld(SMG_K, 4, SMG_RT_Y, 0, 1, 16);
    smg_line2(p, x, y);
    smg_line1(p, ld(SMG_J, 1, SMG_RT_X, 8, 4, 4 * (int)(i % 4)));
    smg_line1(p, st(SMG_K, 1, SMG_RT_Y, 32 + (int)(i % 8), 1, 4 * (int)(i % 8)));
    smg_line1(p, ld(SMG_J, 4, SMG_RT_X, 12, 1, 16));
    if (i % 3 != 2) {
      en_from(p, 9, 0);
      en_from(p, 8, 1);
    }

    // EN cleared right behind a store, then stores and loads made uncached
    smg_line1(p, st(SMG_J, 1, SMG_RT_X, 36, 1, 0));
    en_from(p, 9, 0);
    smg_line1(p, st(SMG_J, 1, SMG_RT_X, 37, 1, 4));
    smg_line1(p, ld(SMG_K, 4, SMG_RT_Y, 20, 1, 0));
    smg_line1(p, st(SMG_K, 1, SMG_RT_Y, 38, 4, 0));
  }
  dcctl(p, DCCTL_EN);
  for (uint32_t i = 0; i < 5; i++) {
    point(p, SMG_J, 1, CACHED + 0x2000u + 0x20u * i);
    load_line(p, SMG_J, 1, 0);
  }
  refills_are(p);
  close_case(p);
}

/* device addresses are never cached; a line may make one access with side effects, after its
   refills */
void case_dc_device(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  point2(p, 1, DEVICE + 0x100u, DEVICE + 0x140u);
  point2(p, 2, CACHED + 0x3000u, CACHED + 0x3020u);
  point2(p, 3, CACHED + 0x3040u, CACHED + 0x3040u);
  for (int i = 0; i < 3; i++) {
    smg_line1(p, ld(SMG_J, 4, SMG_RT_X, 0, 1, 0));
    smg_line1(p, ld(SMG_K, 8, SMG_RT_Y, 0, 1, 0));
  }
  refills_are(p);

  // a refill and a device load in one line, either way round
  uint32_t x = ld(SMG_J, 8, SMG_RT_X, 8, 2, 0);
  uint32_t y = ld(SMG_K, 1, SMG_RT_Y, 8, 1, 4);
  smg_line2(p, x, y);
  x = ld(SMG_J, 1, SMG_RT_X, 9, 1, 8);
  y = ld(SMG_K, 8, SMG_RT_Y, 16, 2, 0);
  smg_line2(p, x, y);
  refills_are(p);

  // two device accesses, a cached store beside a device load, two cached stores: each faults
  faulting(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 24, 1, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 1, SMG_RT_Y, 24, 1, SMG_AM_OFF, 0));
  faulting(p, smg_e_st(SMG_J, 1, SMG_RT_X, 24, 3, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 1, SMG_RT_Y, 24, 1, SMG_AM_OFF, 0));
  faulting(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 24, 1, SMG_AM_OFF, 0), smg_e_st(SMG_K, 1, SMG_RT_Y, 25, 3, SMG_AM_OFF, 2));

  // a cached load (missing) beside a store with side effects
  x = ld(SMG_J, 8, SMG_RT_X, 24, 3, 0);
  y = st(SMG_K, 1, SMG_RT_Y, 26, 1, 0);
  smg_line2(p, x, y);

  // with EN clear two cacheable loads in one line fault as before
  dcctl(p, 0);
  faulting(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 24, 2, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 1, SMG_RT_Y, 24, 2, SMG_AM_OFF, 0));
  dcctl(p, DCCTL_EN);
  x = ld(SMG_J, 1, SMG_RT_X, 24, 2, 0);
  y = ld(SMG_K, 1, SMG_RT_Y, 24, 2, 0);
  smg_line2(p, x, y);
  refills_are(p);
  close_case(p);
}

/* one miss after each mark on lines of their own sets; the testbench raises an interrupt, asks
   for a halt or resets the core while the refill is on the bus */
static void marked_misses(case_t *c, int reps, int handler_load) {
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  if (handler_load) point(p, SMG_K, 9, CACHED + 0x7FE0u);
  for (int r = 1; r <= reps; r++) {
    uint32_t line = CACHED + 0x4000u + 0x20u * (uint32_t)r;
    point2(p, 1, line, line);
    mark(p, (uint32_t)r);
    pause(p, 4);
    uint32_t x = ld(SMG_J, 8, SMG_RT_X, 0, 1, 0);
    uint32_t y = ld(SMG_K, 4, SMG_RT_Y, 0, 1, 4 * (r % 5));
    if (r & 1)
      smg_line2(p, x, y);
    else
      smg_line1(p, x);
    smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 8, 0, 4, SMG_SZ_4));
    smg_line1(p, ld(SMG_J, 1, SMG_RT_X, 12, 1, 28));
    pause(p, 40);
  }
}

/* the handler's load misses once and then hits; its set is used by no other line */
void case_dc_irq_refill(case_t *c) {
  dc_begin();
  static const int src[1] = {5}, prio[1] = {2};
  smg_prog_t *h = handler_begin(c, src[0]);
  smg_line1(h, smg_e_ld(SMG_K, 8, SMG_RT_Y, 56, 9, SMG_AM_OFF, 0));
  smg_line1(h, smg_e_agui(SMG_J, SMG_A_ADD, R_IRQ_COUNT, R_IRQ_COUNT, 1));
  smg_line1(h, smg_e_rti());
  irq_setup(c->p, src, prio, 1);
  marked_misses(c, 12, 1);
  if (dc.en) dc.refills++;
  mark(c->p, 100);
  refills_are(c->p);
  close_case(c->p);
}

void case_dc_halt_refill(case_t *c) {
  dc_begin();
  marked_misses(c, 8, 0);
  mark(c->p, 100);
  refills_are(c->p);
  close_case(c->p);
}

/* the testbench resets the core in mid-refill and runs the program again from boot */
void case_dc_reset_refill(case_t *c) {
  dc_begin();
  marked_misses(c, 6, 0);
  mark(c->p, 100);
  refills_are(c->p);
  close_case(c->p);
}

/* While halted at mark 1 the debugger reads a present line and an absent one, and writes a word
   of a present line and one of an absent line; none of these fills. */
void case_dc_debug_access(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  const uint32_t present = CACHED + 0x5000u;
  dcctl(p, DCCTL_EN);
  point2(p, 1, present, present + 0x20u);
  point2(p, 2, present + 0x40u, present + 0x60u);
  load_line(p, SMG_J, 1, 0);
  load_line(p, SMG_K, 1, 0);
  refills_are(p);
  mark(p, 1);
  pause(p, 600);

  // after the resume: the written word from the cache, the read and written absent lines refilled
  smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 0, 1, 0));
  smg_line1(p, ld(SMG_K, 8, SMG_RT_Y, 0, 1, 0));
  refills_are(p);
  smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 8, 2, 0));
  smg_line1(p, ld(SMG_K, 8, SMG_RT_Y, 8, 2, 0));
  refills_are(p);
  mark(p, 2);
  close_case(p);
}

/* counters: CORE_ID shows the cache, DC_REFILL is set by a write, STALL_FRZ counts the freeze */
void case_dc_counters(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  smg_line1(p, smg_e_mfs(R_VALUE, SMG_SR_CORE_ID));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_AND, R_VALUE, R_VALUE, (int)CORE_ID_DCACHE));
  expect(p, RESULT_EQUAL, CORE_ID_DCACHE, R_VALUE);
  dcctl(p, DCCTL_EN);
  point(p, SMG_J, 1, CACHED + 0x5800u);
  load_line(p, SMG_J, 1, 0);
  refills_are(p);
  set_sysreg(p, SR_DC_REFILL, 1000);
  dc.refills = 1000;
  refills_are(p);

  // frozen cycles of one miss: at least one, and no more than the cycles of its line
  point(p, SMG_J, 2, CACHED + 0x5820u);
  smg_line1(p, smg_e_mfs(R_T1, SMG_SR_STALL_FRZ));
  timed_begin(p);
  load_line(p, SMG_J, 2, 0);
  timed_end(p);
  smg_line1(p, smg_e_mfs(R_T2, SMG_SR_STALL_FRZ));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T2, R_T2, R_T1));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_VALUE, R_ZERO, R_T2));
  expect(p, RESULT_AT_MOST, (uint32_t)-1, R_VALUE);
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_VALUE, R_T2, R_T_END));
  expect(p, RESULT_AT_MOST, 0, R_VALUE);
  refills_are(p);
  close_case(p);
}

/* Pairs of timings around one line, the first on a miss and the second on the same line hitting;
   the testbench takes the difference less the bus's own AR-to-R cycles. Eight lines miss on one
   port and eight on both ports at once. */
void case_dc_miss_latency(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  for (uint32_t i = 0; i < 16; i++) {
    uint32_t line = CACHED + 0x6000u + 0x20u * i;
    point2(p, 1, line, line);
    for (int pass = 0; pass < 2; pass++) {
      timed_begin(p);
      if (i < 8) {
        load_line(p, SMG_J, 1, 0);
      } else {
        uint32_t x = ld(SMG_J, 4, SMG_RT_X, 0, 1, 0);
        uint32_t y = ld(SMG_K, 4, SMG_RT_Y, 0, 1, 16);
        smg_line2(p, x, y);
      }
      timed_end(p);
    }
  }
  refills_are(p);
  close_case(p);
}

/* Review D1: a loop that loads cached data every line. A line misses while the lines behind it
   are granted the cache, with hits of other sets, a hit of its own line, and a store to its set
   whose lookup the fill makes stale, so that the store re-reads its tags in E4 with younger
   grants behind it. */
void case_dc_busy_freeze(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  for (int r = 0; r < 8; r += 4) smg_line1(p, smg_e_movi(SMG_BLK_XY, 32 + r, 0x700 + r, SMG_SZ_4));

  // four hot lines of sets of their own, reached from both ports
  const uint32_t hot = CACHED + 0x8000u;
  for (uint32_t i = 0; i < 4; i++) {
    point2(p, 1 + (int)i, hot + 0x20u * i, hot + 0x20u * i);
    load_line(p, SMG_K, 1 + (int)i, 0);
  }
  refills_are(p);

  for (uint32_t v = 0; v < 16; v++) {
    uint32_t set_line = CACHED + 0x9000u + 0x20u * v;
    int store_at = (int)(v % 4), store_kind = (int)(v / 4);
    point2(p, 5, set_line + DC_WAY_STRIDE * (1 + v % 3), set_line);
    point(p, SMG_J, 6, set_line + DC_WAY_STRIDE * 4u);
    load_line(p, SMG_K, 5, 0);
    if (v & 1) load_line(p, SMG_J, 6, 0);
    nops(p, 2);

    // the missing line, then six lines that each load from the cache
    smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 0, 5, 0));
    for (int k = 0; k < 6; k++) {
      int hot_j = 1 + (k + (int)v) % 4, hot_k = 1 + k % 4;
      uint32_t x, y;
      if (k == store_at && !(store_kind & 1)) {
        x = ld(SMG_J, 4, SMG_RT_X, 8, hot_j, 0);
        y = st(SMG_K, 1, SMG_RT_Y, 32 + k, 5, 4 * k);
      } else if (k == store_at) {
        x = st(SMG_J, 1, SMG_RT_X, 32 + k, 6, 4 * k);
        y = ld(SMG_K, 4, SMG_RT_Y, 8, hot_k, 0);
      } else if (k == store_at + 1 && (store_kind & 2)) {
        x = ld(SMG_J, 4, SMG_RT_X, 12, 5, 16);
        y = ld(SMG_K, 2, SMG_RT_Y, 16, hot_k, 8);
      } else {
        x = ld(SMG_J, 4, SMG_RT_X, 16 + 4 * (k & 1), hot_j, 0);
        y = ld(SMG_K, 2, SMG_RT_Y, 16, hot_k, 8);
      }
      smg_line2(p, x, y);
    }

    // every line of the set read back
    load_line(p, SMG_J, 5, 0);
    load_line(p, SMG_K, 5, 0);
    load_line(p, SMG_J, 6, 0);
    refills_are(p);
  }
  close_case(p);
}

/* Review D2: EN cleared and set again around a store and, at the marks, around a debug write
   to a cached line; the load after EN is set again must return the new word. */
void case_dc_en_toggle(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 8, DCCTL_EN);
  for (int r = 0; r < 8; r += 4) smg_line1(p, smg_e_movi(SMG_BLK_XY, 32 + r, 0x1D0 + r, SMG_SZ_4));
  dcctl(p, DCCTL_EN);
  for (uint32_t i = 0; i < 6; i++) {
    uint32_t line = CACHED + 0xA000u + 0x20u * i;
    point2(p, 1, line, line);
    load_line(p, SMG_J, 1, 0);
    if (i == 5) {
      // the store while EN is still set, then EN cleared and set again
      smg_line1(p, st(SMG_K, 1, SMG_RT_Y, 33, 1, 8));
      dcctl(p, 0);
    } else {
      dcctl(p, 0);
      nops(p, (int)(i % 3));
      smg_line1(p, st(SMG_K, 1 << (i % 3), SMG_RT_Y, 32, 1, 4 * (int)i));
    }
    nops(p, (int)(i / 3));
    smg_line1(p, smg_e_mts(SR_DCCTL, 8));
    shadow_invalidate();
    dc.en = 1;
    smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 8, 1, 0));
    refills_are(p);
  }

  // the debugger writes the line while EN is clear
  for (uint32_t m = 1; m <= 2; m++) {
    point(p, SMG_J, 2, CACHED + 0xA400u + 0x20u * m);
    load_line(p, SMG_J, 2, 0);
    dcctl(p, 0);
    mark(p, m);
    pause(p, 500);
    if (m == 2) smg_line1(p, ld(SMG_J, 4, SMG_RT_X, 24, 2, 0));
    dcctl(p, DCCTL_EN);
    smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 16, 2, 0));
    refills_are(p);
  }
  mark(p, 3);
  close_case(p);
}

/* Review D3: a consumer in E1 of a missing load, the pipeline frozen on its refill, as an ALU
   operand, as store data, as the compare of a branch and as the pointer of the next load. Between
   producer and consumer sit plain lines (n) and lines whose two loads share a half-bank (w), which
   wait in E2; "nw" and "nnw" hold the consumer in E1 in the cycle in which the missing line
   commits. */
enum { USE_ALU, USE_STORE, USE_BRANCH, USE_POINTER, USES };

static void between(smg_prog_t *p, char kind) {
  if (kind == 'n') {
    smg_line1(p, smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 44, 44, 1, SMG_SZ_1));
  } else {
    uint32_t x = smg_e_ld(SMG_J, 1, SMG_RT_Y, 45, 7, SMG_AM_OFF, 0);
    uint32_t y = smg_e_ld(SMG_K, 1, SMG_RT_Y, 46, 7, SMG_AM_OFF, 0);
    smg_line2(p, x, y);
  }
}

void case_dc_operand_wait(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  static const char *const patterns[] = {"", "n", "nn", "w", "nw", "wn", "nnw", "nwn", "ww", "nww", "nnn", "nnnw"};
  const int count = (int)(sizeof(patterns) / sizeof(patterns[0]));
  dcctl(p, DCCTL_EN);

  // two data-memory words of one half-bank for the waiting lines, local words for the pointers
  smg_emit_const(p, SMG_J, 7, LOCAL);
  smg_emit_const(p, SMG_K, 7, LOCAL + 0x40u);
  smg_endl(p);
  point(p, SMG_K, 2, LOCAL + 0x100u);
  line_const(p, SMG_J, 6, 0x5EED);
  line_const(p, SMG_J, 11, 0);

  int v = 0;
  for (int use = 0; use < USES; use++) {
    for (int n = 0; n < count; n++, v++) {
      uint32_t word = CACHED + 0xC000u + 0x20u * (uint32_t)v + 4u * (uint32_t)(v % 8);
      int skip = smg_new_label(p);

      // the branch is taken on every other case; the pointer names a local word
      if (use == USE_BRANCH) smg_wr32(c->img, word, (v & 1) ? 0x5EEDu : (uint32_t)v);
      if (use == USE_POINTER) smg_wr32(c->img, word, LOCAL + 0x200u + 4u * (uint32_t)v);
      point(p, SMG_J, 1, word);
      nops(p, 4);

      if (use == USE_BRANCH || use == USE_POINTER)
        smg_line1(p, ld(SMG_J, 1, SMG_RT_J, 5, 1, 0));
      else
        smg_line1(p, ld(SMG_J, 1, SMG_RT_X, 3, 1, 0));
      for (const char *k = patterns[n]; *k; k++) between(p, *k);

      switch (use) {
        case USE_ALU: smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 10, 3, 1, SMG_SZ_1)); break;
        case USE_STORE: smg_line1(p, smg_e_st(SMG_K, 1, SMG_RT_X, 3, 2, SMG_AM_POST, 2)); break;
        case USE_BRANCH:
          smg_line1(p, smg_e_agu(SMG_J, SMG_A_CMP, 0, 5, 6));
          smg_emit_br(p, SMG_C_JEQ, 0, skip);
          smg_endl(p);
          smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, 11, 11, 1));
          break;
        default: smg_line1(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 12, 5, SMG_AM_OFF, 0)); break;
      }
      smg_bind(p, skip);
    }
  }
  refills_are(p);
  close_case(p);
}

/* Review D4: an older refill evicts the line that a younger load or store hit, or fills the set
   that a younger load or store missed on, one or two lines behind it. */
enum { STALE_LOAD_HIT, STALE_LOAD_MISS_SAME, STALE_LOAD_MISS_OTHER, STALE_STORE_HIT, STALE_STORE_MISS, STALES };

void case_dc_stale_hit(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  for (int r = 0; r < 8; r += 4) smg_line1(p, smg_e_movi(SMG_BLK_XY, 32 + r, 0x4D0 + r, SMG_SZ_4));

  int v = 0;
  for (int kind = 0; kind < STALES; kind++) {
    for (int behind = 1; behind <= 3; behind++, v++) {
      uint32_t base = CACHED + 0xE000u + 0x20u * (uint32_t)v;
      uint32_t l = base, m = base + DC_WAY_STRIDE, n = base + 2u * DC_WAY_STRIDE, o = base + 3u * DC_WAY_STRIDE;

      // L in way 0 and least recent, M in way 1
      point2(p, 1, l, m);
      point2(p, 2, n, o);
      load_line(p, SMG_J, 1, 0);
      load_line(p, SMG_K, 1, 0);
      nops(p, 3);

      // line 1 misses on N; the younger access comes behind it
      smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 0, 2, 0));
      nops(p, behind - 1);
      switch (kind) {
        case STALE_LOAD_HIT: smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 8, 1, 0)); break;
        case STALE_LOAD_MISS_SAME: smg_line1(p, ld(SMG_J, 4, SMG_RT_X, 8, 2, 16)); break;
        case STALE_LOAD_MISS_OTHER: smg_line1(p, ld(SMG_K, 8, SMG_RT_Y, 8, 2, 0)); break;
        case STALE_STORE_HIT: smg_line1(p, st(SMG_J, 1, SMG_RT_X, 32 + v % 8, 1, 4)); break;
        default: smg_line1(p, st(SMG_J, 1, SMG_RT_X, 32 + v % 8, 2, 8)); break;
      }

      // what the set holds now, read in an order that shows any difference in its contents
      nops(p, 2);
      smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 16, 2, 0));
      refills_are(p);
      smg_line1(p, ld(SMG_J, 8, SMG_RT_X, 24, 1, 0));
      refills_are(p);
      smg_line1(p, ld(SMG_K, 8, SMG_RT_Y, 24, 1, 0));
      refills_are(p);
      smg_line1(p, ld(SMG_K, 8, SMG_RT_Y, 16, 2, 0));
      refills_are(p);
    }
  }
  close_case(p);
}


int smg_fir_q15_dcache_build(smg_state_t *img, uint32_t seed);

int smg_dcache_kernel_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en) {
  if (strcmp(test, "case_fir_q15_dcache")) return 1;
  smg_reset(img, SMG_BOOT_PC, fpu_en, icache_en);
  return smg_fir_q15_dcache_build(img, seed);
}
