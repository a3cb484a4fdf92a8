#include <stdio.h>
#include <string.h>

#include "smg_cases.h"

/* Each case keeps its own copy of the cache's tags, valid and LRU bits, updated as its lines are
   emitted, and checks DC_REFILL against it at every checkpoint. */

#define SR_DCCTL SMG_SR_DCCTL
#define SR_DC_REFILL SMG_SR_DC_REFILL
#define DCCTL_EN SMG_DCCTL_EN
#define DCCTL_INV SMG_DCCTL_INV

#define DC_SETS SMG_DCACHE_SETS
#define DC_LINE SMG_DCACHE_LINE
#define DC_WAY_STRIDE (DC_SETS * DC_LINE)

/* windows of the cases: cacheable lines, device words, lines that answer with an error and
   data-memory words */
#define CACHED 0x40000000u
#define DEVICE 0x90000000u
#define CACHED_ERR SMG_CERR_LO
#define DEVICE_ERR SMG_ERR_LO
#define LOCAL 0x00002000u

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
  uint32_t reads;
  uint32_t ptr[2][32];
  int timed;
  int exceptions;
  uint32_t filled[8];
  int nfilled;
} dc_t;

static dc_t dc;

static int npending;

static void dc_begin(void) {
  memset(&dc, 0, sizeof(dc));
  npending = 0;
}

/* the cache in program order */

static int cacheable(uint32_t a) {
  if (a < SMG_DMEM_BASE + SMG_DMEM_SIZE) return 0;
  if (a - SMG_PTCM_BASE < SMG_PTCM_SIZE) return 0;
  return a < SMG_DEVICE_BASE;
}

static uint32_t set_of(uint32_t a) { return (a / DC_LINE) % DC_SETS; }
static uint32_t tag_of(uint32_t a) { return a / DC_WAY_STRIDE; }

static int way_of(uint32_t a) {
  uint32_t s = set_of(a);
  for (int w = 0; w < 2; w++)
    if (dc.valid[s][w] && dc.tag[s][w] == tag_of(a)) return w;
  return -1;
}

static int refill(uint32_t a) {
  uint32_t set = set_of(a);
  int w = !dc.valid[set][0] ? 0 : !dc.valid[set][1] ? 1 : dc.lru[set];
  dc.valid[set][w] = 1;
  dc.tag[set][w] = tag_of(a);
  dc.lru[set] = (uint8_t)(1 - w);
  dc.refills++;
  dc.reads++;
  if (dc.nfilled < 8) dc.filled[dc.nfilled++] = a & ~(DC_LINE - 1u);
  return w;
}

/* The accesses of the line being built, taken as the line's steps in E4: cached loads port 0 first,
   each hitting or refilling, then the store, then at commit the hits make their ways most recent. */
typedef struct {
  int unit;
  int store;
  uint32_t addr;
} access_t;

static access_t pending[2];

static void queue(int unit, int store, uint32_t a) {
  if (npending < 2) pending[npending++] = (access_t){unit, store, a};
}

static void line_steps(void) {
  int hit_way[2] = {-1, -1};
  uint32_t hit_set[2] = {0, 0};
  for (int port = 0; port < 2; port++) {
    for (int i = 0; i < npending; i++) {
      const access_t *x = &pending[i];
      if (x->unit != port || x->store || !dc.en || !cacheable(x->addr)) continue;
      int w = way_of(x->addr);
      if (w >= 0) {
        hit_way[port] = w;
        hit_set[port] = set_of(x->addr);
      } else {
        refill(x->addr);
      }
    }
  }
  for (int i = 0; i < npending; i++) {
    const access_t *x = &pending[i];
    if (!x->store || !dc.en || !cacheable(x->addr)) continue;
    int w = way_of(x->addr);
    if (w >= 0) dc.lru[set_of(x->addr)] = (uint8_t)(1 - w);
  }
  for (int port = 0; port < 2; port++)
    if (hit_way[port] >= 0) dc.lru[hit_set[port]] = (uint8_t)(1 - hit_way[port]);
  npending = 0;
}

static void line1(smg_prog_t *p, uint32_t a) {
  smg_line1(p, a);
  line_steps();
}

static void line2(smg_prog_t *p, uint32_t a, uint32_t b) {
  smg_line2(p, a, b);
  line_steps();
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
  queue(unit, 0, dc.ptr[unit][ptr] + (uint32_t)offset);
  return smg_e_ld(unit, words, route, reg, ptr, SMG_AM_OFF, offset / 2);
}

static uint32_t ldd(int unit, int words, int route, int reg, int ptr, int offset) {
  queue(unit, 0, dc.ptr[unit][ptr] + (uint32_t)offset);
  return smg_e_ldd(unit, words, route, reg, ptr, SMG_AM_OFF, offset / 2);
}

static uint32_t st(int unit, int words, int route, int reg, int ptr, int offset) {
  queue(unit, 1, dc.ptr[unit][ptr] + (uint32_t)offset);
  return smg_e_st(unit, words, route, reg, ptr, SMG_AM_OFF, offset / 2);
}

static void load_line(smg_prog_t *p, int unit, int ptr, int offset) {
  line1(p, ld(unit, 8, unit == SMG_J ? SMG_RT_X : SMG_RT_Y, 0, ptr, offset));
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
  line1(p, smg_e_nop());
  smg_bind_last(p, end);
}

static void expect(smg_prog_t *p, int kind, uint32_t want, int measured) {
  line_const(p, SMG_J, R_T0, (uint32_t)kind);
  line_const(p, SMG_J, R_T1, want);
  store_j(p, R_T0, R_RES_PTR, 4);
  store_j(p, R_T1, R_RES_PTR, 4);
  store_j(p, measured, R_RES_PTR, 4);
  line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_RES_COUNT, R_RES_COUNT, 1));
}

static void refills_are(smg_prog_t *p) {
  line1(p, smg_e_mfs(R_VALUE, SR_DC_REFILL));
  expect(p, RESULT_EQUAL, dc.refills, R_VALUE);
}

static void info_store(smg_prog_t *p, int word, int reg) {
  line_const(p, SMG_J, R_INFO, DC_INFO + 4u * (uint32_t)word);
  store_j(p, reg, R_INFO, 0);
}

/* a refill that the copy cannot enter, answered with an error or made by a handler */
static void refill_read(void) {
  dc.refills++;
  dc.reads++;
}

/* the refill reads for the bus check and the exceptions the case raised, last in every case */
static void close_case(smg_prog_t *p) {
  refills_are(p);
  line_const(p, SMG_J, R_VALUE, dc.reads);
  info_store(p, INFO_REFILLS, R_VALUE);
  line_const(p, SMG_J, R_VALUE, (uint32_t)dc.exceptions);
  info_store(p, INFO_EXCEPTIONS, R_VALUE);
  line_const(p, SMG_J, R_VALUE, (uint32_t)dc.timed);
  info_store(p, INFO_TIMED, R_VALUE);
}

/* a line in a 16-byte slot of its own, which the frame's handler skips when it faults */
static void faulting(smg_prog_t *p, uint32_t a, uint32_t b) {
  fault_line(p, a, b);
  npending = 0;
  dc.exceptions++;
}

static void timed_begin(smg_prog_t *p) {
  nops(p, 6);
  line1(p, smg_e_mfs(R_T_BEGIN, SMG_SR_CYCLE_LO));
}

/* the cycles since timed_begin into the next timing word */
static void timed_end(smg_prog_t *p) {
  line1(p, smg_e_mfs(R_T_END, SMG_SR_CYCLE_LO));
  line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T_END, R_T_END, R_T_BEGIN));
  if (dc.timed < TIMED_MAX) info_store(p, INFO_TIMES + dc.timed++, R_T_END);
}

/* loads the given lines one at a time, checking the refills after each, so that a difference in
   a set's contents or LRU bit shows */
static void probe(smg_prog_t *p, const uint32_t *lines, int n) {
  for (int i = 0; i < n; i++) {
    point(p, SMG_J, 9, lines[i]);
    load_line(p, SMG_J, 9, 0);
    refills_are(p);
  }
}

/* DC1, DC2, DC3: a hit, a miss into an empty set and a miss that replaces the LRU way, then
   DC31: DAB loads served from the cache at halfword offsets */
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

  // DC2 twice, then DC1 on every word
  load_line(p, SMG_J, 1, 0);
  refills_are(p);
  load_line(p, SMG_J, 2, 0);
  for (int off = 0; off < 32; off += 4) {
    line1(p, ld(SMG_J, 1, SMG_RT_X, 8, 1, off));
    line1(p, ld(SMG_K, 1, SMG_RT_Y, 8, 1, off));
  }
  line1(p, ld(SMG_J, 2, SMG_RT_SPLIT, 10, 2, 24));
  refills_are(p);

  // DC3 again and again
  load_line(p, SMG_J, 1, 0);
  load_line(p, SMG_J, 3, 0);
  refills_are(p);
  load_line(p, SMG_J, 1, 0);
  load_line(p, SMG_J, 2, 0);
  load_line(p, SMG_J, 3, 0);
  load_line(p, SMG_J, 1, 0);
  refills_are(p);

  // DC31, a hit and a miss
  point(p, SMG_J, 4, CACHED + 0x200u);
  line1(p, ldd(SMG_J, 4, SMG_RT_X, 12, 1, 2));
  line1(p, ldd(SMG_J, 4, SMG_RT_Y, 12, 4, 10));
  line1(p, ldd(SMG_J, 8, SMG_RT_SPLIT, 16, 4, 0));
  line1(p, ld(SMG_J, 1, SMG_RT_X, 20, 4, 28));
  line1(p, ldd(SMG_K, 4, SMG_RT_SPLIT, 24, 1, 6));
  refills_are(p);

  // one line hit in a loop
  int end = smg_new_label(p);
  loop_begin(p, 0, 16, end);
  line1(p, ld(SMG_K, 4, SMG_RT_Y, 28, 1, 16));
  smg_bind_last(p, end);
  refills_are(p);
  close_case(p);
}

/* A hit has result delay 3 and its post-modified pointer delay 1. DC4, DC6: two cached loads of
   one set run at a line a cycle, and of two sets port 1 waits a cycle in E2. */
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
    line1(p, ld(SMG_J, 1, SMG_RT_X, 7, 5, 4));
    nops(p, k);
    line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 8, 7, 3, SMG_SZ_1));
    line1(p, smg_e_mfs(R_T_END, SMG_SR_CYCLE_LO));
    line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T_END, R_T_END, R_T_BEGIN));
    expect(p, RESULT_EQUAL, (uint32_t)(k + 3 + (stall > 0 ? stall : 0)), R_T_END);
  }

  point(p, SMG_K, 6, a);
  timed_begin(p);
  queue(SMG_K, 0, a);
  line1(p, smg_e_ld(SMG_K, 1, SMG_RT_Y, 7, 6, SMG_AM_POST, 2));
  line1(p, smg_e_agui(SMG_K, SMG_A_ADD, 7, 6, 0));
  line1(p, smg_e_mfs(R_T_END, SMG_SR_CYCLE_LO));
  line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T_END, R_T_END, R_T_BEGIN));
  expect(p, RESULT_EQUAL, 3, R_T_END);

  // sixteen lines of two hits in one cache line, then in two sets
  for (int sets = 1; sets <= 2; sets++) {
    timed_begin(p);
    for (int i = 0; i < 16; i++) {
      uint32_t x = ld(SMG_J, 4, SMG_RT_X, 16, sets == 1 ? 5 : 6, 0);
      uint32_t y = ld(SMG_K, 4, SMG_RT_Y, 16, 5, 16);
      line2(p, x, y);
    }
    line1(p, smg_e_mfs(R_T_END, SMG_SR_CYCLE_LO));
    line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T_END, R_T_END, R_T_BEGIN));
    expect(p, RESULT_EQUAL, sets == 1 ? 17u : 33u, R_T_END);
  }
  refills_are(p);
  close_case(p);
}

/* Both ports of one line, each row on a set of its own that holds L in way 0 (least recent) and
   M in way 1; N and P are two more cache lines of the set and Q a line of another set. */
enum { TWO_DC4, TWO_DC5, TWO_DC7, TWO_DC8, TWO_DC9, TWO_DC10, TWO_DC11, TWO_ROWS };

void case_dc_two_ports(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  for (int row = 0; row < TWO_ROWS; row++) {
    uint32_t l = CACHED + 0x800u + 0x20u * (uint32_t)row, m = l + DC_WAY_STRIDE, n = l + 2u * DC_WAY_STRIDE;
    uint32_t pl = l + 3u * DC_WAY_STRIDE, q = CACHED + 0xF00u + 0x20u * (uint32_t)row;
    point2(p, 1, l, m);
    point2(p, 2, n, pl);
    point2(p, 3, q, n);
    point(p, SMG_K, 4, q);
    load_line(p, SMG_J, 1, 0);
    load_line(p, SMG_K, 1, 0);
    nops(p, 3);
    uint32_t x, y;
    switch (row) {
      case TWO_DC4: x = ld(SMG_J, 4, SMG_RT_X, 8, 1, 0); y = ld(SMG_K, 4, SMG_RT_Y, 8, 1, 0); break;
      case TWO_DC5: x = ld(SMG_J, 8, SMG_RT_X, 8, 1, 0); y = ld(SMG_K, 8, SMG_RT_Y, 8, 1, 0); break;
      case TWO_DC7: x = ld(SMG_J, 4, SMG_RT_X, 8, 2, 0); y = ld(SMG_K, 4, SMG_RT_Y, 8, 3, 16); break;
      case TWO_DC8: x = ld(SMG_J, 8, SMG_RT_X, 8, 2, 0); y = ld(SMG_K, 8, SMG_RT_Y, 8, 2, 0); break;
      case TWO_DC9: x = ld(SMG_J, 8, SMG_RT_X, 8, 2, 0); y = ld(SMG_K, 8, SMG_RT_Y, 8, 4, 0); break;
      case TWO_DC10: x = ld(SMG_J, 8, SMG_RT_X, 8, 1, 0); y = ld(SMG_K, 8, SMG_RT_Y, 8, 3, 0); break;
      default: x = ld(SMG_J, 8, SMG_RT_X, 8, 2, 0); y = ld(SMG_K, 2, SMG_RT_Y, 8, 1, 24); break;
    }
    // DC7 also reads the same words on both ports
    if (row == TWO_DC7) {
      line2(p, x, y);
      x = ld(SMG_J, 2, SMG_RT_X, 16, 2, 8);
      y = ld(SMG_K, 2, SMG_RT_Y, 16, 3, 8);
    }
    line2(p, x, y);
    refills_are(p);
    const uint32_t order[4] = {n, l, m, pl};
    probe(p, order, 4);
  }
  close_case(p);
}

/* DC17 a store to a present line, DC19 a load of the stored words right behind it, also when the
   line was refilled by the line ahead of the store, DC18 a store to an absent line, DC20 a store
   and a load of one word of a missing line in one line, and two stores to cacheable lines in one
   line (DC27) */
void case_dc_store_policy(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  const uint32_t present = CACHED + 0x1000u, absent = CACHED + 0x1040u, both = CACHED + 0x1080u;
  const uint32_t refilled = CACHED + 0x10C0u;
  dcctl(p, DCCTL_EN);
  point2(p, 1, present, present);
  point2(p, 2, absent, absent);
  point2(p, 3, both, both);
  point2(p, 4, refilled, refilled);
  for (int r = 0; r < 8; r += 4) line1(p, smg_e_movi(SMG_BLK_XY, 32 + r, 0x5A0 + r, SMG_SZ_4));
  load_line(p, SMG_J, 1, 0);
  refills_are(p);

  // DC17 and DC19
  line1(p, st(SMG_J, 1, SMG_RT_X, 32, 1, 8));
  line1(p, ld(SMG_K, 4, SMG_RT_Y, 40, 1, 0));
  line1(p, st(SMG_K, 4, SMG_RT_Y, 36, 1, 16));
  nops(p, 1);
  line1(p, ld(SMG_J, 8, SMG_RT_X, 40, 1, 0));
  line1(p, st(SMG_J, 8, SMG_RT_SPLIT, 32, 1, 0));
  line1(p, ld(SMG_K, 8, SMG_RT_Y, 48, 1, 0));
  refills_are(p);

  // DC18
  line1(p, st(SMG_J, 1, SMG_RT_X, 33, 2, 4));
  line1(p, st(SMG_K, 2, SMG_RT_Y, 34, 2, 24));
  line1(p, ld(SMG_J, 8, SMG_RT_X, 40, 2, 0));
  refills_are(p);

  // DC20: the refill first, port 1's load returns the old word, then the store updates the line
  uint32_t x = st(SMG_J, 1, SMG_RT_X, 35, 3, 12);
  uint32_t y = ld(SMG_K, 1, SMG_RT_Y, 50, 3, 12);
  line2(p, x, y);
  line1(p, ld(SMG_J, 8, SMG_RT_X, 56, 3, 0));
  refills_are(p);

  // DC19 behind a refill: the load is held in E2 through the refill and the store
  x = ld(SMG_J, 4, SMG_RT_X, 40, 4, 0);
  y = ld(SMG_K, 4, SMG_RT_Y, 40, 4, 16);
  line2(p, x, y);
  line1(p, st(SMG_J, 1, SMG_RT_X, 38, 4, 20));
  line1(p, ld(SMG_K, 1, SMG_RT_Y, 50, 4, 20));
  refills_are(p);

  // DC27
  faulting(p, st(SMG_J, 1, SMG_RT_X, 32, 1, 0), st(SMG_K, 1, SMG_RT_Y, 32, 2, 0));
  line1(p, ld(SMG_J, 8, SMG_RT_X, 40, 1, 0));
  line1(p, ld(SMG_K, 8, SMG_RT_Y, 40, 2, 0));
  refills_are(p);
  close_case(p);
}

/* Error responses from the error region of the cacheable window and of the device window: DC23 a
   refill answered with an error, twice; DC24 on both ports; DC25 an OKAY refill and an erroring
   one; DC26 a refill beside a device access, the refill failing and then the device access; DC22
   a store answered with an error; DC28 a miss beside a misaligned access. */
void case_dc_errors(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  const uint32_t good = CACHED + 0x1800u;
  dcctl(p, DCCTL_EN);
  point2(p, 1, CACHED_ERR, CACHED_ERR + 0x20u);
  point2(p, 2, good, CACHED_ERR + 0x40u);
  point2(p, 3, DEVICE + 0x200u, CACHED_ERR + 0x60u);
  point2(p, 4, DEVICE_ERR + 0x10u, good + 0x20u);
  point2(p, 5, CACHED_ERR + 0x80u, LOCAL + 2u);
  point(p, SMG_J, 6, good + 0x40u);
  refills_are(p);

  // DC23
  for (int k = 0; k < 2; k++) {
    faulting(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 0, 1, SMG_AM_OFF, 0), smg_e_nop());
    refill_read();
  }
  refills_are(p);

  // DC24
  faulting(p, smg_e_ld(SMG_J, 4, SMG_RT_X, 0, 1, SMG_AM_OFF, 16), smg_e_ld(SMG_K, 4, SMG_RT_Y, 0, 1, SMG_AM_OFF, 0));
  refill_read();
  refills_are(p);

  // DC25
  faulting(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 0, 2, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 0, 2, SMG_AM_OFF, 0));
  refill(good);
  refill_read();
  load_line(p, SMG_J, 2, 0);
  refills_are(p);

  // DC26, the refill failing and then the device access
  faulting(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 8, 3, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 8, 3, SMG_AM_OFF, 0));
  refill_read();
  faulting(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 8, 4, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 8, 4, SMG_AM_OFF, 0));
  refill(good + 0x20u);
  load_line(p, SMG_K, 4, 0);
  refills_are(p);

  // DC22, then DC28
  faulting(p, smg_e_st(SMG_J, 1, SMG_RT_X, 32, 5, SMG_AM_OFF, 0), smg_e_nop());
  faulting(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 16, 6, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 1, SMG_RT_Y, 16, 5, SMG_AM_OFF, 0));
  refills_are(p);
  load_line(p, SMG_J, 6, 0);
  refills_are(p);
  close_case(p);
}

/* DC29: device loads are never cached. DC26: a refill and a device load in one line, the refill
   first either way round. DC27: two accesses with side effects in one line fault, among them
   two cacheable loads with EN clear. */
void case_dc_device(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  point2(p, 1, DEVICE + 0x100u, DEVICE + 0x140u);
  point2(p, 2, CACHED + 0x3000u, CACHED + 0x3020u);
  point2(p, 3, CACHED + 0x3040u, CACHED + 0x3040u);
  for (int i = 0; i < 3; i++) {
    line1(p, ld(SMG_J, 4, SMG_RT_X, 0, 1, 0));
    line1(p, ld(SMG_K, 8, SMG_RT_Y, 0, 1, 0));
    line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 4, 0, 1, SMG_SZ_1));
  }
  refills_are(p);

  uint32_t x = ld(SMG_J, 8, SMG_RT_X, 8, 2, 0);
  uint32_t y = ld(SMG_K, 1, SMG_RT_Y, 8, 1, 4);
  line2(p, x, y);
  x = ld(SMG_J, 1, SMG_RT_X, 9, 1, 8);
  y = ld(SMG_K, 8, SMG_RT_Y, 16, 2, 0);
  line2(p, x, y);
  refills_are(p);

  faulting(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 24, 1, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 1, SMG_RT_Y, 24, 1, SMG_AM_OFF, 0));
  faulting(p, smg_e_st(SMG_J, 1, SMG_RT_X, 24, 3, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 1, SMG_RT_Y, 24, 1, SMG_AM_OFF, 0));
  faulting(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 24, 1, SMG_AM_OFF, 0), smg_e_st(SMG_K, 1, SMG_RT_Y, 25, 3, SMG_AM_OFF, 2));
  faulting(p, smg_e_st(SMG_J, 1, SMG_RT_X, 24, 2, SMG_AM_OFF, 0), smg_e_st(SMG_K, 1, SMG_RT_Y, 25, 3, SMG_AM_OFF, 2));

  // a missing cached load beside a device store
  x = ld(SMG_J, 8, SMG_RT_X, 24, 3, 0);
  y = st(SMG_K, 1, SMG_RT_Y, 26, 1, 0);
  line2(p, x, y);

  dcctl(p, 0);
  faulting(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 24, 2, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 1, SMG_RT_Y, 24, 2, SMG_AM_OFF, 0));
  dcctl(p, DCCTL_EN);
  x = ld(SMG_J, 1, SMG_RT_X, 24, 2, 0);
  y = ld(SMG_K, 1, SMG_RT_Y, 24, 2, 0);
  line2(p, x, y);
  refills_are(p);
  close_case(p);
}

/* DC32: INV with loads of the set right behind it. DC33: a missing load and INV in one line.
   DC34: EN written while set, INV clear. DC37: a load beside the MTS that clears EN, and one
   beside the MTS that sets it. */
void case_dc_inv_refill(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  line_const(p, SMG_J, 9, DCCTL_EN | DCCTL_INV);
  line_const(p, SMG_J, 10, DCCTL_EN);
  line_const(p, SMG_J, 11, 0);
  for (uint32_t i = 0; i < 3; i++) {
    uint32_t line = CACHED + 0x1800u + 0x20u * i;
    point(p, SMG_J, 1, line);
    point(p, SMG_K, 1, line + DC_WAY_STRIDE);
    load_line(p, SMG_K, 1, 0);
    if (i == 1) {
      uint32_t x = ld(SMG_J, 8, SMG_RT_X, 0, 1, 0);
      line2(p, x, smg_e_mts(SR_DCCTL, 9));
    } else {
      load_line(p, SMG_J, 1, 0);
      nops(p, (int)i / 2);
      line1(p, smg_e_mts(SR_DCCTL, 9));
    }
    shadow_invalidate();
    load_line(p, SMG_J, 1, 0);
    load_line(p, SMG_K, 1, 0);
    refills_are(p);
  }

  // EN written again while set invalidates nothing
  line1(p, smg_e_mts(SR_DCCTL, 10));
  load_line(p, SMG_J, 1, 0);
  load_line(p, SMG_K, 1, 0);
  refills_are(p);
  line1(p, smg_e_mfs(R_VALUE, SR_DCCTL));
  expect(p, RESULT_EQUAL, DCCTL_EN, R_VALUE);

  // the load beside the MTS uses EN as it was before the line
  uint32_t x = ld(SMG_J, 8, SMG_RT_X, 8, 1, 0);
  line2(p, x, smg_e_mts(SR_DCCTL, 11));
  dc.en = 0;
  x = ld(SMG_J, 4, SMG_RT_X, 8, 1, 16);
  line2(p, x, smg_e_mts(SR_DCCTL, 10));
  shadow_invalidate();
  dc.en = 1;
  load_line(p, SMG_J, 1, 0);
  refills_are(p);

  // INV with EN clear, then EN set
  dcctl(p, DCCTL_INV);
  line1(p, smg_e_mfs(R_VALUE, SR_DCCTL));
  expect(p, RESULT_EQUAL, 0, R_VALUE);
  line1(p, ld(SMG_J, 4, SMG_RT_X, 0, 1, 0));
  dcctl(p, DCCTL_EN);
  load_line(p, SMG_J, 1, 0);
  load_line(p, SMG_J, 1, 0);
  refills_are(p);
  close_case(p);
}

/* DC30 among others: EN changed every few lines among cached and device loads and stores, with
   the AXI memory's backpressure heavy */
static void en_from(smg_prog_t *p, int reg, int on) {
  line1(p, smg_e_mts(SR_DCCTL, reg));
  if (on && !dc.en) shadow_invalidate();
  dc.en = on;
}

void case_dc_en_traffic(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 8, DCCTL_EN);
  line_const(p, SMG_J, 9, 0);
  point2(p, 4, DEVICE, DEVICE + 0x40u);
  for (int r = 0; r < 8; r += 4) line1(p, smg_e_movi(SMG_BLK_XY, 32 + r, 0x300 + r, SMG_SZ_4));
  for (uint32_t i = 0; i < 12; i++) {
    uint32_t line = CACHED + 0x2000u + 0x20u * (i % 5);
    point2(p, 1, line, line + DC_WAY_STRIDE * (1 + i % 2));
    en_from(p, 8, 1);
    uint32_t x = ld(SMG_J, 8, SMG_RT_X, 0, 1, 0);
    uint32_t y = ld(SMG_K, 4, SMG_RT_Y, 0, 1, 16);
    line2(p, x, y);
    line1(p, ld(SMG_J, 1, SMG_RT_X, 8, 4, 4 * (int)(i % 4)));
    line1(p, st(SMG_K, 1, SMG_RT_Y, 32 + (int)(i % 8), 1, 4 * (int)(i % 8)));
    line1(p, ld(SMG_J, 4, SMG_RT_X, 12, 1, 16));
    if (i % 3 != 2) {
      en_from(p, 9, 0);
      en_from(p, 8, 1);
    }

    // EN cleared right behind a store, then the same lines uncached
    line1(p, st(SMG_J, 1, SMG_RT_X, 36, 1, 0));
    en_from(p, 9, 0);
    line1(p, st(SMG_J, 1, SMG_RT_X, 37, 1, 4));
    line1(p, ld(SMG_K, 4, SMG_RT_Y, 20, 1, 0));
    line1(p, ldd(SMG_K, 4, SMG_RT_Y, 24, 1, 2 + 2 * (int)(i % 4)));
    line1(p, st(SMG_K, 1, SMG_RT_Y, 38, 4, 0));
  }
  dcctl(p, DCCTL_EN);
  for (uint32_t i = 0; i < 5; i++) {
    point(p, SMG_J, 1, CACHED + 0x2000u + 0x20u * i);
    load_line(p, SMG_J, 1, 0);
  }
  refills_are(p);
  close_case(p);
}

/* one miss after each mark on a line of its own set; the testbench raises an interrupt (DC41),
   asks for a halt (DC42) or resets the core (DC43) while the refill is on the bus */
static void marked_misses(case_t *c, int reps) {
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  for (int r = 1; r <= reps; r++) {
    uint32_t line = CACHED + 0x4000u + 0x20u * (uint32_t)r;
    point2(p, 1, line, line);
    mark(p, (uint32_t)r);
    pause(p, 4);
    uint32_t x = ld(SMG_J, 8, SMG_RT_X, 0, 1, 0);
    if (r & 1)
      line2(p, x, ld(SMG_K, 4, SMG_RT_Y, 0, 1, 4 * (r % 5)));
    else
      line1(p, x);
    line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 8, 0, 4, SMG_SZ_4));
    line1(p, ld(SMG_J, 1, SMG_RT_X, 12, 1, 28));
    pause(p, 40);
  }
  mark(p, 100);
}

/* the handler's load misses on its first entry and hits after; its set is used by no other line */
void case_dc_irq_refill(case_t *c) {
  dc_begin();
  static const int src[1] = {5}, prio[1] = {2};
  smg_prog_t *h = handler_begin(c, src[0]);
  smg_line1(h, smg_e_ld(SMG_K, 8, SMG_RT_Y, 56, 9, SMG_AM_OFF, 0));
  smg_line1(h, smg_e_agui(SMG_J, SMG_A_ADD, R_IRQ_COUNT, R_IRQ_COUNT, 1));
  smg_line1(h, smg_e_rti());
  irq_setup(c->p, src, prio, 1);
  point(c->p, SMG_K, 9, CACHED + 0x7FE0u);
  marked_misses(c, 12);
  refill_read();
  refills_are(c->p);
  close_case(c->p);
}

void case_dc_halt_refill(case_t *c) {
  dc_begin();
  marked_misses(c, 8);
  refills_are(c->p);
  close_case(c->p);
}

void case_dc_reset_refill(case_t *c) {
  dc_begin();
  marked_misses(c, 6);
  refills_are(c->p);
  close_case(c->p);
}

/* DC38, DC39, DC40: while halted at mark 1 the debugger reads a present line and an absent one,
   writes a word of a present line and of an absent one, and writes an erroring cacheable word */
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

  // the written word from the cache, then the read and the written absent lines refilled
  line1(p, ld(SMG_J, 8, SMG_RT_X, 0, 1, 0));
  line1(p, ld(SMG_K, 8, SMG_RT_Y, 0, 1, 0));
  refills_are(p);
  line1(p, ld(SMG_J, 8, SMG_RT_X, 8, 2, 0));
  line1(p, ld(SMG_K, 8, SMG_RT_Y, 8, 2, 0));
  refills_are(p);
  mark(p, 2);
  close_case(p);
}

/* DC46: an MFS of DC_REFILL in the line of a missing load. CORE_ID shows the cache, a write sets
   DC_REFILL, and STALL_FRZ counts the cycles of the freeze. */
void case_dc_counters(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  line1(p, smg_e_mfs(R_VALUE, SMG_SR_CORE_ID));
  line1(p, smg_e_agui(SMG_J, SMG_A_AND, R_VALUE, R_VALUE, (int)SMG_CORE_ID_DCACHE));
  expect(p, RESULT_EQUAL, SMG_CORE_ID_DCACHE, R_VALUE);
  dcctl(p, DCCTL_EN);
  point(p, SMG_J, 1, CACHED + 0x5800u);
  uint32_t x = ld(SMG_J, 8, SMG_RT_X, 0, 1, 0);
  line2(p, x, smg_e_mfs(R_VALUE, SR_DC_REFILL));
  expect(p, RESULT_EQUAL, dc.refills, R_VALUE);
  set_sysreg(p, SR_DC_REFILL, 1000);
  dc.refills = 1000;
  refills_are(p);

  // frozen cycles of one miss: at least one, and no more than the cycles of its line
  point(p, SMG_J, 2, CACHED + 0x5820u);
  line1(p, smg_e_mfs(R_T1, SMG_SR_STALL_FRZ));
  timed_begin(p);
  load_line(p, SMG_J, 2, 0);
  timed_end(p);
  line1(p, smg_e_mfs(R_T2, SMG_SR_STALL_FRZ));
  line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T2, R_T2, R_T1));
  line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_VALUE, R_ZERO, R_T2));
  expect(p, RESULT_AT_MOST, (uint32_t)-1, R_VALUE);
  line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_VALUE, R_T2, R_T_END));
  expect(p, RESULT_AT_MOST, 0, R_VALUE);
  refills_are(p);
  close_case(p);
}

/* Pairs of timings around one line, first missing and then hitting; the testbench takes the
   difference less the bus's own cycles from AR to R. Eight lines miss on one port and eight on
   both ports at once. */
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
        line2(p, x, y);
      }
      timed_end(p);
    }
  }
  refills_are(p);
  close_case(p);
}

/* DC44, review D1: a loop that loads cached data every line. A misses on N of set s, which holds
   L (least recent) and M, and the lines behind it each load from the cache. One of them, one to
   four lines behind A, loads from L, stores to L, stores to N or loads from N; the others hit
   lines of other sets, so one of them is granted the cache as the freeze starts. */
enum { FREEZE_LOAD_L, FREEZE_STORE_L, FREEZE_STORE_N, FREEZE_LOAD_N, FREEZE_KINDS };

void case_dc_busy_freeze(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  for (int r = 0; r < 8; r += 4) line1(p, smg_e_movi(SMG_BLK_XY, 32 + r, 0x700 + r, SMG_SZ_4));

  // four hot lines of sets of their own, reached from both ports
  const uint32_t hot = CACHED + 0x8000u;
  for (uint32_t i = 0; i < 4; i++) {
    point2(p, 1 + (int)i, hot + 0x20u * i, hot + 0x20u * i);
    load_line(p, SMG_K, 1 + (int)i, 0);
  }
  refills_are(p);

  int v = 0;
  for (int kind = 0; kind < FREEZE_KINDS; kind++) {
    for (int behind = 1; behind <= 4; behind++, v++) {
      uint32_t l = CACHED + 0x9000u + 0x20u * (uint32_t)v, m = l + DC_WAY_STRIDE, n = l + 2u * DC_WAY_STRIDE;
      point2(p, 5, n, l);
      point(p, SMG_J, 6, l);
      point(p, SMG_K, 6, m);
      load_line(p, SMG_J, 6, 0);
      load_line(p, SMG_K, 6, 0);
      nops(p, 2);

      line1(p, ld(SMG_J, 8, SMG_RT_X, 0, 5, 0));
      for (int k = 1; k <= 6; k++) {
        int hot_j = 1 + (k + v) % 4, hot_k = 1 + (k + 1) % 4;
        uint32_t x, y;
        if (k == behind && kind == FREEZE_LOAD_L) {
          x = ld(SMG_J, 4, SMG_RT_X, 8, 6, 16);
          y = ld(SMG_K, 2, SMG_RT_Y, 16, hot_k, 8);
        } else if (k == behind && kind == FREEZE_STORE_L) {
          x = ld(SMG_J, 4, SMG_RT_X, 8, hot_j, 0);
          y = st(SMG_K, 1, SMG_RT_Y, 32 + k, 5, 4 * k);
        } else if (k == behind && kind == FREEZE_STORE_N) {
          x = st(SMG_J, 1, SMG_RT_X, 32 + k, 5, 4 * k);
          y = ld(SMG_K, 4, SMG_RT_Y, 8, hot_k, 0);
        } else if (k == behind) {
          x = ld(SMG_J, 4, SMG_RT_X, 12, 5, 16);
          y = ld(SMG_K, 2, SMG_RT_Y, 16, hot_k, 8);
        } else {
          x = ld(SMG_J, 4, SMG_RT_X, 16 + 4 * (k & 1), hot_j, 0);
          y = ld(SMG_K, 2, SMG_RT_Y, 16, hot_k, 8);
        }
        line2(p, x, y);
      }
      refills_are(p);
      const uint32_t order[3] = {n, l, m};
      probe(p, order, 3);
    }
  }

  // A stale miss meets a younger grant. Line 1 refills C with port 1 waiting in E2 for D, which
  // makes line 2's lookup of A stale, and line 3 is granted in line 1's commit cycle. The
  // testbench checks the rise of STALL_FRZ against a plain miss, a stale miss and a stale hit.
  const uint32_t set_c = CACHED + 0x9400u, set_a = set_c + DC_WAY_STRIDE, other = CACHED + 0x9420u;
  point2(p, 5, set_c, other);
  point2(p, 6, set_a, set_a);
  load_line(p, SMG_K, 5, 0);
  refills_are(p);
  nops(p, 2);
  line1(p, smg_e_mfs(R_T_BEGIN, SMG_SR_STALL_FRZ));
  nops(p, 4);
  uint32_t x = ld(SMG_J, 8, SMG_RT_X, 0, 5, 0);
  uint32_t y = ld(SMG_K, 4, SMG_RT_Y, 0, 5, 0);
  line2(p, x, y);
  line1(p, ld(SMG_J, 1, SMG_RT_X, 8, 6, 4));
  nops(p, 1);
  line1(p, ld(SMG_K, 1, SMG_RT_Y, 9, 6, 12));
  nops(p, 6);
  line1(p, smg_e_mfs(R_T_END, SMG_SR_STALL_FRZ));
  line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T_END, R_T_END, R_T_BEGIN));
  info_store(p, INFO_TIMES + dc.timed++, R_T_END);
  refills_are(p);
  close_case(p);
}

/* DC35, DC36, review D2: EN cleared and set again around a store and, at the marks, around a
   debug write to a cached line; the load after EN is set again must return the new word. */
void case_dc_en_toggle(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 8, DCCTL_EN);
  for (int r = 0; r < 8; r += 4) line1(p, smg_e_movi(SMG_BLK_XY, 32 + r, 0x1D0 + r, SMG_SZ_4));
  dcctl(p, DCCTL_EN);
  for (uint32_t i = 0; i < 6; i++) {
    uint32_t line = CACHED + 0xA000u + 0x20u * i;
    point2(p, 1, line, line);
    load_line(p, SMG_J, 1, 0);
    if (i == 5) {
      // the store while EN is still set, then EN cleared and set again
      line1(p, st(SMG_K, 1, SMG_RT_Y, 33, 1, 8));
      dcctl(p, 0);
    } else {
      dcctl(p, 0);
      nops(p, (int)(i % 3));
      line1(p, st(SMG_K, 1 << (i % 3), SMG_RT_Y, 32, 1, 4 * (int)i));
    }
    nops(p, (int)(i / 3));
    line1(p, smg_e_mts(SR_DCCTL, 8));
    shadow_invalidate();
    dc.en = 1;
    line1(p, ld(SMG_J, 8, SMG_RT_X, 8, 1, 0));
    refills_are(p);
  }

  // the debugger writes the line while EN is clear
  for (uint32_t m = 1; m <= 2; m++) {
    point(p, SMG_J, 2, CACHED + 0xA400u + 0x20u * m);
    load_line(p, SMG_J, 2, 0);
    dcctl(p, 0);
    mark(p, m);
    pause(p, 500);
    if (m == 2) line1(p, ld(SMG_J, 4, SMG_RT_X, 24, 2, 0));
    dcctl(p, DCCTL_EN);
    line1(p, ld(SMG_J, 8, SMG_RT_X, 16, 2, 0));
    refills_are(p);
  }
  mark(p, 3);
  close_case(p);
}

/* DC45, review D3: a consumer in E1 of a missing load, the pipeline frozen on its refill, as an
   ALU operand, as store data, as the compare of a branch and as the pointer of the next load.
   Between producer and consumer sit plain lines (n), lines whose two loads share a half-bank
   (w) and lines that load a present line of the producer's set and one of another set (c); w and
   c wait in E2, and "nw" and "nc" hold the consumer in E1 in the cycle in which the missing line
   commits. */
enum { USE_ALU, USE_STORE, USE_BRANCH, USE_POINTER, USES };

static void between(smg_prog_t *p, char kind) {
  if (kind == 'n') {
    line1(p, smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 44, 44, 1, SMG_SZ_1));
  } else if (kind == 'c') {
    line2(p, ld(SMG_J, 1, SMG_RT_Y, 45, 8, 0), ld(SMG_K, 1, SMG_RT_Y, 46, 8, 0));
  } else {
    uint32_t x = smg_e_ld(SMG_J, 1, SMG_RT_Y, 45, 7, SMG_AM_OFF, 0);
    uint32_t y = smg_e_ld(SMG_K, 1, SMG_RT_Y, 46, 7, SMG_AM_OFF, 0);
    line2(p, x, y);
  }
}

void case_dc_operand_wait(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  static const char *const patterns[] = {"", "n", "nn", "w", "nw", "wn", "nnw", "nwn", "ww", "nww", "nnn", "nnnw",
                                         "c", "nc", "nnc"};
  const int count = (int)(sizeof(patterns) / sizeof(patterns[0]));
  dcctl(p, DCCTL_EN);

  // two data-memory words of one half-bank for the waiting lines, local words for the pointers
  smg_emit_const(p, SMG_J, 7, LOCAL);
  smg_emit_const(p, SMG_K, 7, LOCAL + 0x40u);
  smg_endl(p);
  point(p, SMG_K, 2, LOCAL + 0x100u);
  line_const(p, SMG_J, 6, 0x5EED);
  line_const(p, SMG_J, 11, 0);
  point(p, SMG_K, 8, CACHED + 0xBFE0u);
  load_line(p, SMG_K, 8, 0);

  int v = 0;
  for (int use = 0; use < USES; use++) {
    for (int n = 0; n < count; n++, v++) {
      uint32_t word = CACHED + 0xC000u + 0x20u * (uint32_t)v + 4u * (uint32_t)(v % 8);
      int skip = smg_new_label(p);

      // the branch is taken on every other case; the pointer names a local word
      if (use == USE_BRANCH) smg_wr32(c->img, word, (v & 1) ? 0x5EEDu : (uint32_t)v);
      if (use == USE_POINTER) smg_wr32(c->img, word, LOCAL + 0x200u + 4u * (uint32_t)v);
      point(p, SMG_J, 1, word);
      if (strchr(patterns[n], 'c')) {
        point(p, SMG_J, 8, (word & ~(DC_LINE - 1u)) + DC_WAY_STRIDE);
        line1(p, ld(SMG_J, 8, SMG_RT_Y, 48, 8, 0));
      }
      nops(p, 4);

      if (use == USE_BRANCH || use == USE_POINTER)
        line1(p, ld(SMG_J, 1, SMG_RT_J, 5, 1, 0));
      else
        line1(p, ld(SMG_J, 1, SMG_RT_X, 3, 1, 0));
      for (const char *k = patterns[n]; *k; k++) between(p, *k);

      switch (use) {
        case USE_ALU: line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 10, 3, 1, SMG_SZ_1)); break;
        case USE_STORE: line1(p, smg_e_st(SMG_K, 1, SMG_RT_X, 3, 2, SMG_AM_POST, 2)); break;
        case USE_BRANCH:
          line1(p, smg_e_agu(SMG_J, SMG_A_CMP, 0, 5, 6));
          smg_emit_br(p, SMG_C_JEQ, 0, skip);
          smg_endl(p);
          line1(p, smg_e_agui(SMG_J, SMG_A_ADD, 11, 11, 1));
          break;
        default: line1(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 12, 5, SMG_AM_OFF, 0)); break;
      }
      smg_bind(p, skip);
    }
  }
  refills_are(p);
  close_case(p);
}

/* DC12 to DC16, review D4: an older refill replaces the line that a younger load or store hit, or
   fills the set that a younger load or store missed on, one to three lines behind it. */
/* DC12 to DC16 in order */
enum { STALE_LOAD_HIT, STALE_LOAD_MISS_SAME, STALE_LOAD_MISS_OTHER, STALE_STORE_HIT, STALE_STORE_MISS, STALES };

void case_dc_stale_hit(case_t *c) {
  dc_begin();
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  for (int r = 0; r < 8; r += 4) line1(p, smg_e_movi(SMG_BLK_XY, 32 + r, 0x4D0 + r, SMG_SZ_4));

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
      line1(p, ld(SMG_J, 8, SMG_RT_X, 0, 2, 0));
      nops(p, behind - 1);
      switch (kind) {
        case STALE_LOAD_HIT: line1(p, ld(SMG_J, 8, SMG_RT_X, 8, 1, 0)); break;
        case STALE_LOAD_MISS_SAME: line1(p, ld(SMG_J, 4, SMG_RT_X, 8, 2, 16)); break;
        case STALE_LOAD_MISS_OTHER: line1(p, ld(SMG_K, 8, SMG_RT_Y, 8, 2, 0)); break;
        case STALE_STORE_HIT: line1(p, st(SMG_J, 1, SMG_RT_X, 32 + v % 8, 1, 4)); break;
        default: line1(p, st(SMG_J, 1, SMG_RT_X, 32 + v % 8, 2, 8)); break;
      }

      // what the set holds now, read in an order that shows any difference in its contents
      nops(p, 2);
      line1(p, ld(SMG_J, 8, SMG_RT_X, 16, 2, 0));
      refills_are(p);
      line1(p, ld(SMG_J, 8, SMG_RT_X, 24, 1, 0));
      refills_are(p);
      line1(p, ld(SMG_K, 8, SMG_RT_Y, 24, 1, 0));
      refills_are(p);
      line1(p, ld(SMG_K, 8, SMG_RT_Y, 16, 2, 0));
      refills_are(p);
    }
  }
  close_case(p);
}


/* The miss goal on plain and stale misses, at the fixed latencies that the testbench sets at each
   mark. Each variant has a set of its own, with L in way 0 (least recent) and M in way 1. Line A
   loads N on port 0 or on both ports. The line behind it loads L on port 1 or on both ports
   (DC12), loads another word of N (DC13) or is an ALU line. Line C, two lines behind the last
   load, hits Q and is granted the cache in the first frozen cycle of that load, or is an ALU line.
   The kinds with a grant are the odd ones. */
enum {
  FRZ_PLAIN,
  FRZ_PLAIN_GRANT,
  FRZ_BOTH,
  FRZ_BOTH_GRANT,
  FRZ_STALE_MISS,
  FRZ_STALE_MISS_GRANT,
  FRZ_STALE_BOTH,
  FRZ_STALE_BOTH_GRANT,
  FRZ_STALE_HIT,
  FRZ_STALE_HIT_GRANT,
  FRZ_KINDS
};

/* words shared with smg_tb_cases_dcache.sv: the count of figures, then the rise of STALL_FRZ and
   the PCs of A and of the line behind it (0 for an ALU line) for each */
#define FREEZE_INFO 0x00003000u
#define FREEZE_LATENCIES 6
#define FREEZE_LINES (CACHED + 0x1000u)
#define FREEZE_Q (CACHED + 0x0F00u)

static void freeze_word(smg_prog_t *p, int word, int reg) {
  line_const(p, SMG_J, R_INFO, FREEZE_INFO + 4u * (uint32_t)word);
  store_j(p, reg, R_INFO, 0);
}

static void freeze_const(smg_prog_t *p, int word, uint32_t value) {
  line_const(p, SMG_J, R_VALUE, value);
  freeze_word(p, word, R_VALUE);
}

/* ALU lines that write a different register in turn, so that none waits for the one before */
static int alu_turn;

static void alu_line(smg_prog_t *p) {
  int rd = 40 + alu_turn++ % 8;
  smg_line1(p, smg_e_alu(SMG_BLK_Y, SMG_ADD_W, rd, rd, 1, SMG_SZ_1));
}

void case_dc_stale_freeze(case_t *c) {
  dc_begin();
  alu_turn = 0;
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  point2(p, 4, FREEZE_Q, FREEZE_Q);
  load_line(p, SMG_K, 4, 0);
  refills_are(p);

  int figure = 0;
  for (int section = 0; section < FREEZE_LATENCIES; section++) {
    mark(p, (uint32_t)section + 1);
    pause(p, 8);
    for (int kind = 0; kind < FRZ_KINDS; kind++, figure++) {
      uint32_t l = FREEZE_LINES + 0x20u * (uint32_t)figure, m = l + DC_WAY_STRIDE, n = l + 2u * DC_WAY_STRIDE;
      int both = kind == FRZ_BOTH || kind == FRZ_BOTH_GRANT;
      int stale = kind >= FRZ_STALE_MISS;
      int grant = kind & 1;

      // L in way 0 and least recent, M in way 1, Q present
      point2(p, 1, n, l);
      point2(p, 2, m, n);
      point(p, SMG_J, 3, l);
      load_line(p, SMG_K, 1, 0);
      load_line(p, SMG_J, 2, 0);
      for (int i = 0; i < 4; i++) alu_line(p);
      line1(p, smg_e_mfs(R_T_BEGIN, SMG_SR_STALL_FRZ));
      uint32_t pc_a = smg_here(p), pc_b = 0;
      if (both)
        line2(p, ld(SMG_J, 4, SMG_RT_X, 8, 1, 0), ld(SMG_K, 4, SMG_RT_Y, 8, 2, 16));
      else
        line1(p, ld(SMG_J, 8, SMG_RT_X, 8, 1, 0));
      if (stale) {
        pc_b = smg_here(p);
        if (kind == FRZ_STALE_MISS || kind == FRZ_STALE_MISS_GRANT)
          line1(p, ld(SMG_K, 8, SMG_RT_Y, 16, 1, 0));
        else if (kind == FRZ_STALE_BOTH || kind == FRZ_STALE_BOTH_GRANT)
          line2(p, ld(SMG_J, 4, SMG_RT_X, 16, 3, 0), ld(SMG_K, 4, SMG_RT_Y, 16, 1, 16));
        else
          line1(p, ld(SMG_K, 4, SMG_RT_Y, 16, 2, 16));
      }
      alu_line(p);
      if (grant)
        line1(p, ld(SMG_J, 1, SMG_RT_X, 24, 4, 4));
      else
        alu_line(p);
      for (int i = 0; i < 4; i++) alu_line(p);
      line1(p, smg_e_mfs(R_T_END, SMG_SR_STALL_FRZ));
      line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T_END, R_T_END, R_T_BEGIN));
      freeze_word(p, 1 + 3 * figure, R_T_END);
      freeze_const(p, 2 + 3 * figure, pc_a);
      freeze_const(p, 3 + 3 * figure, pc_b);

      // DC_REFILL, and the set's contents and LRU bit shown by the misses of loads in this order
      const uint32_t order[3] = {n, l, m};
      probe(p, order, 3);
    }
  }
  freeze_const(p, 0, (uint32_t)figure);
  close_case(p);
}

/* DC47 and its neighbours at the fixed latencies that the testbench sets at each mark. Each figure
   has a set of its own, with L in way 0 (least recent) and M in way 1; N and P are two other lines
   of the set and R a line of another set, all absent, and Q a present line of a set of its own.
   Line A loads N on port 0 and, on port 1, M (DC47), P (DC8), L (DC11) or other words of N (DC7),
   or stores a word on port 0 that port 1 loads, of M (present) or of N (DC20), or hits L on port 0
   while port 1 misses N (DC10). The odd kinds among these have a younger line two lines behind A
   that hits Q and is granted the cache in A's first frozen cycle. In the last kinds A misses N
   alone and B, right behind it, misses R on port 0 while port 1 loads other words of N or L,
   whose lookup A's refill makes stale; the lines one and two behind B hit Q or R, or do nothing. */
enum {
  OWN_PLAIN,
  OWN_PLAIN_GRANT,
  OWN_OTHER_WAY,
  OWN_OTHER_WAY_GRANT,
  OWN_OTHER_MISS,
  OWN_OTHER_MISS_GRANT,
  OWN_VICTIM,
  OWN_VICTIM_GRANT,
  OWN_SAME_LINE,
  OWN_SAME_LINE_GRANT,
  OWN_STORE_HIT,
  OWN_STORE_HIT_GRANT,
  OWN_STORE_MISS,
  OWN_STORE_MISS_GRANT,
  OWN_HIT_VICTIM,
  OWN_HIT_VICTIM_GRANT,
  OWN_HOLD,
  OWN_HOLD_NEXT_Q,
  OWN_HOLD_SECOND_Q,
  OWN_HOLD_SECOND_R,
  OWN_HOLD_BOTH,
  OWN_HOLD_MISS,
  OWN_HOLD_MISS_SECOND_R,
  OWN_KINDS
};

/* the rises of STALL_FRZ and STALL_WAIT of each figure, two words each, which
   smg_tb_cases_dcache.sv reads beside the PCs and refills below */
#define OWN_INFO 0x00004000u
#define OWN_LATENCIES 3
#define OWN_LINES (CACHED + 0x1000u)
#define OWN_OTHER_SET (CACHED + 0x1800u)
#define OWN_Q (CACHED + 0x0F00u)
#define OWN_MARK 0x100u

/* J registers of the STALL_WAIT reads */
#define R_W_BEGIN 11
#define R_W_END 12

/* per figure: the PCs of A and B (0 without B), and the refills that the copy of the cache gives
   for the measured lines (phase 0) and for the loads that follow them (phase 1), in order */
typedef struct {
  uint32_t pc[2];
  int nfilled[2];
  uint32_t filled[2][8];
} own_figure_t;

/* room for the 69 figures of the own-refill case and the 90 of the set-hits case */
#define OWN_TABLE 96

static own_figure_t own[OWN_TABLE];
static int nown;

int smg_dc_own_count(void) { return nown; }
unsigned int smg_dc_own_pc(int i, int line) { return i >= 0 && i < nown && (line & ~1) == 0 ? own[i].pc[line] : 0u; }
int smg_dc_own_refills(int i, int phase) { return i >= 0 && i < nown && (phase & ~1) == 0 ? own[i].nfilled[phase] : -1; }
unsigned int smg_dc_own_refill_line(int i, int phase, int k) {
  if (i < 0 || i >= nown || (phase & ~1) != 0 || k < 0 || k >= own[i].nfilled[phase]) return 0u;
  return own[i].filled[phase][k];
}

static void own_filled(int figure, int phase) {
  own[figure].nfilled[phase] = dc.nfilled;
  memcpy(own[figure].filled[phase], dc.filled, sizeof(dc.filled));
}

static void own_rise(smg_prog_t *p, int figure, int word, int end, int begin) {
  line1(p, smg_e_agu(SMG_J, SMG_A_SUB, end, end, begin));
  line_const(p, SMG_J, R_INFO, OWN_INFO + 4u * (uint32_t)(2 * figure + word));
  store_j(p, end, R_INFO, 0);
}

void case_dc_own_refill(case_t *c) {
  dc_begin();
  alu_turn = 0;
  nown = 0;
  memset(own, 0, sizeof(own));
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  for (int r = 0; r < 8; r += 4) line1(p, smg_e_movi(SMG_BLK_XY, 32 + r, 0x3C0 + r, SMG_SZ_4));
  point2(p, 4, OWN_Q, OWN_Q);
  load_line(p, SMG_K, 4, 0);
  refills_are(p);

  int figure = 0;
  for (int section = 0; section < OWN_LATENCIES; section++) {
    mark(p, (uint32_t)section + 1);
    pause(p, 8);
    for (int kind = 0; kind < OWN_KINDS; kind++, figure++) {
      uint32_t l = OWN_LINES + 0x20u * (uint32_t)figure, m = l + DC_WAY_STRIDE, n = l + 2u * DC_WAY_STRIDE;
      uint32_t pl = l + 3u * DC_WAY_STRIDE, r = OWN_OTHER_SET + 0x20u * (uint32_t)figure;
      int hold = kind >= OWN_HOLD;
      int grant = !hold && (kind & 1);
      int store = kind / 2 == OWN_STORE_HIT / 2 || kind / 2 == OWN_STORE_MISS / 2;

      // L in way 0 and least recent, M in way 1
      point2(p, 1, n, n);
      point2(p, 2, l, l);
      point2(p, 3, m, m);
      point2(p, 5, r, r);
      point2(p, 6, pl, pl);
      load_line(p, SMG_J, 2, 0);
      load_line(p, SMG_K, 3, 0);

      // the measured lines
      mark(p, OWN_MARK + 3u * (uint32_t)figure);
      dc.nfilled = 0;
      for (int i = 0; i < 4; i++) alu_line(p);
      line1(p, smg_e_mfs(R_T_BEGIN, SMG_SR_STALL_FRZ));
      line1(p, smg_e_mfs(R_W_BEGIN, SMG_SR_STALL_WAIT));
      uint32_t pc_a = smg_here(p), pc_b = 0;
      switch (hold ? OWN_PLAIN : kind & ~1) {
        case OWN_OTHER_WAY: line2(p, ld(SMG_J, 8, SMG_RT_X, 8, 1, 0), ld(SMG_K, 8, SMG_RT_Y, 8, 3, 0)); break;
        case OWN_OTHER_MISS: line2(p, ld(SMG_J, 8, SMG_RT_X, 8, 1, 0), ld(SMG_K, 8, SMG_RT_Y, 8, 6, 0)); break;
        case OWN_VICTIM: line2(p, ld(SMG_J, 8, SMG_RT_X, 8, 1, 0), ld(SMG_K, 8, SMG_RT_Y, 8, 2, 0)); break;
        case OWN_SAME_LINE: line2(p, ld(SMG_J, 4, SMG_RT_X, 8, 1, 0), ld(SMG_K, 4, SMG_RT_Y, 8, 1, 16)); break;
        case OWN_STORE_HIT:
          line2(p, st(SMG_J, 1, SMG_RT_X, 32 + figure % 8, 3, 12), ld(SMG_K, 1, SMG_RT_Y, 8, 3, 12));
          break;
        case OWN_STORE_MISS:
          line2(p, st(SMG_J, 1, SMG_RT_X, 32 + figure % 8, 1, 12), ld(SMG_K, 1, SMG_RT_Y, 8, 1, 12));
          break;
        case OWN_HIT_VICTIM: line2(p, ld(SMG_J, 8, SMG_RT_X, 8, 2, 0), ld(SMG_K, 8, SMG_RT_Y, 8, 1, 0)); break;
        default: line1(p, ld(SMG_J, 8, SMG_RT_X, 8, 1, 0)); break;
      }
      if (hold) {
        pc_b = smg_here(p);
        if (kind >= OWN_HOLD_MISS)
          line2(p, ld(SMG_J, 8, SMG_RT_X, 16, 5, 0), ld(SMG_K, 8, SMG_RT_Y, 16, 2, 0));
        else
          line2(p, ld(SMG_J, 8, SMG_RT_X, 16, 5, 0), ld(SMG_K, 4, SMG_RT_Y, 16, 1, 16));
        if (kind == OWN_HOLD_NEXT_Q || kind == OWN_HOLD_BOTH)
          line1(p, ld(SMG_J, 1, SMG_RT_X, 24, 4, 4));
        else
          alu_line(p);
        if (kind == OWN_HOLD_SECOND_Q)
          line1(p, ld(SMG_K, 1, SMG_RT_Y, 24, 4, 8));
        else if (kind == OWN_HOLD_SECOND_R || kind == OWN_HOLD_BOTH || kind == OWN_HOLD_MISS_SECOND_R)
          line1(p, ld(SMG_K, 2, SMG_RT_Y, 26, 5, 8));
        else
          alu_line(p);
      } else {
        alu_line(p);
        if (grant)
          line1(p, ld(SMG_J, 1, SMG_RT_X, 24, 4, 4));
        else
          alu_line(p);
      }
      for (int i = 0; i < 5; i++) alu_line(p);
      line1(p, smg_e_mfs(R_T_END, SMG_SR_STALL_FRZ));
      line1(p, smg_e_mfs(R_W_END, SMG_SR_STALL_WAIT));
      refills_are(p);
      mark(p, OWN_MARK + 3u * (uint32_t)figure + 1u);
      own_rise(p, figure, 0, R_T_END, R_T_BEGIN);
      own_rise(p, figure, 1, R_W_END, R_W_BEGIN);
      own[figure].pc[0] = pc_a;
      own[figure].pc[1] = pc_b;
      own_filled(figure, 0);

      // the stored word first when there is one, then R, and P ahead of the lines of the set, so
      // that P's refill shows the LRU bit and the loads after it the contents
      dc.nfilled = 0;
      if (store) load_line(p, SMG_K, kind / 2 == OWN_STORE_HIT / 2 ? 3 : 1, 0);
      if (hold) load_line(p, SMG_K, 5, 0);
      const uint32_t order[4] = {pl, n, l, m};
      for (int i = 0; i < 4; i++) {
        point(p, SMG_J, 9, order[i]);
        load_line(p, SMG_J, 9, 0);
      }
      refills_are(p);
      mark(p, OWN_MARK + 3u * (uint32_t)figure + 2u);
      own_filled(figure, 1);
      nown = figure + 1;
    }
  }
  close_case(p);
}

/* Two stale lookups in one line B, right behind a line A that refills, at the fixed latencies that
   the testbench sets at each mark. Every figure has sets of its own, each holding L in way 0 (least
   recent) and M in way 1, with N and P absent. In one set, A misses N on port 0 and B loads N and L,
   either way round: one second read hits A's refill and the other misses L, which that refill
   replaced. In two sets, A misses N of the first set on port 0 and of the second on port 1, and B
   loads M of one set and P of the other, either way round. B with one access shows by the freeze
   of a stale hit that a lookup made there is stale. The grant kinds have a younger line two lines
   behind B that hits Q. The figures go into the own-refill case's table and words. */
enum {
  PAIR_PLAIN,
  PAIR_PORT0_HIT,
  PAIR_PORT1_HIT,
  PAIR_HIT_MISS,
  PAIR_HIT_MISS_GRANT,
  PAIR_MISS_HIT,
  PAIR_MISS_HIT_GRANT,
  PAIR_KINDS
};

#define PAIR_LATENCIES 5
#define PAIR_LINES (CACHED + 0x1000u)

static void stale_pair(case_t *c, int two_sets) {
  dc_begin();
  alu_turn = 0;
  nown = 0;
  memset(own, 0, sizeof(own));
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  point2(p, 4, OWN_Q, OWN_Q);
  load_line(p, SMG_K, 4, 0);
  refills_are(p);

  int figure = 0;
  for (int section = 0; section < PAIR_LATENCIES; section++) {
    mark(p, (uint32_t)section + 1);
    pause(p, 8);
    for (int kind = 0; kind < PAIR_KINDS; kind++, figure++) {
      uint32_t first = PAIR_LINES + (two_sets ? 0x40u : 0x20u) * (uint32_t)figure;
      uint32_t second = two_sets ? first + 0x20u : first;
      uint32_t set_lines[2] = {first, second};
      uint32_t hit[2], miss[2];
      for (int port = 0; port < 2; port++) {
        hit[port] = set_lines[port] + (two_sets ? 1u : 2u) * DC_WAY_STRIDE;
        miss[port] = set_lines[port] + (two_sets ? 3u : 0u) * DC_WAY_STRIDE;
      }
      int grant = kind == PAIR_HIT_MISS_GRANT || kind == PAIR_MISS_HIT_GRANT;

      // L least recent in way 0 and M in way 1 of each set
      point2(p, 1, first + 2u * DC_WAY_STRIDE, second + 2u * DC_WAY_STRIDE);
      int port0_misses = kind == PAIR_MISS_HIT || kind == PAIR_MISS_HIT_GRANT;
      int port1_misses = kind == PAIR_HIT_MISS || kind == PAIR_HIT_MISS_GRANT;
      point2(p, 2, port0_misses ? miss[0] : hit[0], port1_misses ? miss[1] : hit[1]);
      for (int s = 0; s < (two_sets ? 2 : 1); s++) {
        point2(p, 3, set_lines[s] + DC_WAY_STRIDE, set_lines[s]);
        line1(p, ld(SMG_K, 1, SMG_RT_Y, 8, 3, 0));
        line1(p, ld(SMG_J, 1, SMG_RT_X, 8, 3, 0));
      }

      // the measured lines
      mark(p, OWN_MARK + 3u * (uint32_t)figure);
      dc.nfilled = 0;
      for (int i = 0; i < 4; i++) alu_line(p);
      line1(p, smg_e_mfs(R_T_BEGIN, SMG_SR_STALL_FRZ));
      line1(p, smg_e_mfs(R_W_BEGIN, SMG_SR_STALL_WAIT));
      alu_line(p);
      uint32_t pc_a = smg_here(p), pc_b = 0;
      if (two_sets)
        line2(p, ld(SMG_J, 1, SMG_RT_X, 8, 1, 0), ld(SMG_K, 1, SMG_RT_Y, 8, 1, 0));
      else
        line1(p, ld(SMG_J, 1, SMG_RT_X, 8, 1, 0));
      if (kind != PAIR_PLAIN) {
        pc_b = smg_here(p);
        if (kind == PAIR_PORT0_HIT)
          line1(p, ld(SMG_J, 1, SMG_RT_X, 16, 2, 8));
        else if (kind == PAIR_PORT1_HIT)
          line1(p, ld(SMG_K, 1, SMG_RT_Y, 16, 2, 12));
        else
          line2(p, ld(SMG_J, 1, SMG_RT_X, 16, 2, 8), ld(SMG_K, 1, SMG_RT_Y, 16, 2, 12));
      }
      alu_line(p);
      if (grant)
        line1(p, ld(SMG_J, 1, SMG_RT_X, 24, 4, 4));
      else
        alu_line(p);
      for (int i = 0; i < 2; i++) alu_line(p);
      line1(p, smg_e_mfs(R_T_END, SMG_SR_STALL_FRZ));
      line1(p, smg_e_mfs(R_W_END, SMG_SR_STALL_WAIT));
      refills_are(p);
      mark(p, OWN_MARK + 3u * (uint32_t)figure + 1u);
      own_rise(p, figure, 0, R_T_END, R_T_BEGIN);
      own_rise(p, figure, 1, R_W_END, R_W_BEGIN);
      own[figure].pc[0] = pc_a;
      own[figure].pc[1] = pc_b;
      own_filled(figure, 0);

      // P first in each set, whose refill shows the LRU bit, then the set's other lines
      dc.nfilled = 0;
      for (int s = 0; s < (two_sets ? 2 : 1); s++) {
        const uint32_t order[4] = {3, 2, 0, 1};
        for (int i = 0; i < 4; i++) {
          point(p, SMG_J, 9, set_lines[s] + order[i] * DC_WAY_STRIDE);
          load_line(p, SMG_J, 9, 0);
        }
      }
      refills_are(p);
      mark(p, OWN_MARK + 3u * (uint32_t)figure + 2u);
      own_filled(figure, 1);
      nown = figure + 1;
    }
  }
  close_case(p);
}

void case_dc_stale_pair(case_t *c) { stale_pair(c, 0); }

void case_dc_stale_two_sets(case_t *c) { stale_pair(c, 1); }

/* Two stale lookups in one line B, right behind a line A that refills, that both hit, at the fixed
   latencies of the stale-pair cases. Each section holds the kinds below in one set and then in two.
   Every set holds L in way 0 (least recent) and M in way 1 before A. In one set, A misses N on port
   0, replacing L, and B loads N on port 0 and M on port 1, or M on port 0 and N on port 1. In two
   sets, A misses N of the first set on port 0 and N of the second on port 1, and B loads M of the
   first set on port 0 and N of the second on port 1, or N of the second on port 0 and M of the
   first on port 1. B with one of its two accesses shows that a lookup made there is stale. A
   younger line, right behind B or one line further, hits Q. The figures go into the own-refill
   case's table and words. */
enum {
  HITS_PLAIN,
  HITS_PORT0,
  HITS_PORT1,
  HITS_BOTH,
  HITS_BOTH_NEXT,
  HITS_BOTH_SECOND,
  HITS_SWAPPED,
  HITS_SWAPPED_NEXT,
  HITS_SWAPPED_SECOND,
  HITS_KINDS
};

#define HITS_LAYOUTS 2

/* the first line of a figure's sets, which take 32 bytes of set bits in one set and 64 in two */
static uint32_t hits_base(int section, int two_sets, int kind) {
  uint32_t at = (uint32_t)section * HITS_KINDS * 0x60u;
  if (two_sets) at += HITS_KINDS * 0x20u;
  return PAIR_LINES + at + (two_sets ? 0x40u : 0x20u) * (uint32_t)kind;
}

void case_dc_stale_set_hits(case_t *c) {
  dc_begin();
  alu_turn = 0;
  nown = 0;
  memset(own, 0, sizeof(own));
  smg_prog_t *p = c->p;
  dcctl(p, DCCTL_EN);
  point2(p, 4, OWN_Q, OWN_Q);
  load_line(p, SMG_K, 4, 0);
  refills_are(p);

  int figure = 0;
  for (int section = 0; section < PAIR_LATENCIES; section++) {
    mark(p, (uint32_t)section + 1);
    pause(p, 8);
    for (int two_sets = 0; two_sets < HITS_LAYOUTS; two_sets++) {
      for (int kind = 0; kind < HITS_KINDS; kind++, figure++) {
        uint32_t first = hits_base(section, two_sets, kind);
        uint32_t second = two_sets ? first + 0x20u : first;
        uint32_t set_lines[2] = {first, second};
        int sets = two_sets ? 2 : 1;
        int swapped = kind >= HITS_SWAPPED;
        int next = kind == HITS_BOTH_NEXT || kind == HITS_SWAPPED_NEXT;
        int later = kind == HITS_BOTH_SECOND || kind == HITS_SWAPPED_SECOND;

        // B's lines: N and M of one set, or M of the first set and N of the second
        uint32_t line_n = second + 2u * DC_WAY_STRIDE, line_m = first + DC_WAY_STRIDE;
        uint32_t port0 = swapped ? line_m : line_n, port1 = swapped ? line_n : line_m;
        if (two_sets) {
          port0 = swapped ? line_n : line_m;
          port1 = swapped ? line_m : line_n;
        }

        // L least recent in way 0 and M in way 1 of each set
        point2(p, 1, first + 2u * DC_WAY_STRIDE, second + 2u * DC_WAY_STRIDE);
        point2(p, 2, port0, port1);
        for (int s = 0; s < sets; s++) {
          point2(p, 3, set_lines[s] + DC_WAY_STRIDE, set_lines[s]);
          line1(p, ld(SMG_K, 1, SMG_RT_Y, 8, 3, 0));
          line1(p, ld(SMG_J, 1, SMG_RT_X, 8, 3, 0));
        }

        // the measured lines
        mark(p, OWN_MARK + 3u * (uint32_t)figure);
        dc.nfilled = 0;
        for (int i = 0; i < 4; i++) alu_line(p);
        line1(p, smg_e_mfs(R_T_BEGIN, SMG_SR_STALL_FRZ));
        line1(p, smg_e_mfs(R_W_BEGIN, SMG_SR_STALL_WAIT));
        alu_line(p);
        uint32_t pc_a = smg_here(p), pc_b = 0;
        if (two_sets)
          line2(p, ld(SMG_J, 1, SMG_RT_X, 8, 1, 0), ld(SMG_K, 1, SMG_RT_Y, 8, 1, 0));
        else
          line1(p, ld(SMG_J, 1, SMG_RT_X, 8, 1, 0));
        if (kind != HITS_PLAIN) {
          pc_b = smg_here(p);
          if (kind == HITS_PORT0)
            line1(p, ld(SMG_J, 1, SMG_RT_X, 16, 2, 8));
          else if (kind == HITS_PORT1)
            line1(p, ld(SMG_K, 1, SMG_RT_Y, 16, 2, 12));
          else
            line2(p, ld(SMG_J, 1, SMG_RT_X, 16, 2, 8), ld(SMG_K, 1, SMG_RT_Y, 16, 2, 12));
        }
        if (next)
          line1(p, ld(SMG_J, 1, SMG_RT_X, 24, 4, 4));
        else
          alu_line(p);
        if (later)
          line1(p, ld(SMG_J, 1, SMG_RT_X, 24, 4, 4));
        else
          alu_line(p);
        for (int i = 0; i < 2; i++) alu_line(p);
        line1(p, smg_e_mfs(R_T_END, SMG_SR_STALL_FRZ));
        line1(p, smg_e_mfs(R_W_END, SMG_SR_STALL_WAIT));
        refills_are(p);
        mark(p, OWN_MARK + 3u * (uint32_t)figure + 1u);
        own_rise(p, figure, 0, R_T_END, R_T_BEGIN);
        own_rise(p, figure, 1, R_W_END, R_W_BEGIN);
        own[figure].pc[0] = pc_a;
        own[figure].pc[1] = pc_b;
        own_filled(figure, 0);

        // P first in each set, whose refill shows the LRU bit that B's hits left, then the set's
        // other lines
        dc.nfilled = 0;
        for (int s = 0; s < sets; s++) {
          const uint32_t order[4] = {3, 2, 0, 1};
          for (int i = 0; i < 4; i++) {
            point(p, SMG_J, 9, set_lines[s] + order[i] * DC_WAY_STRIDE);
            load_line(p, SMG_J, 9, 0);
          }
        }
        refills_are(p);
        mark(p, OWN_MARK + 3u * (uint32_t)figure + 2u);
        own_filled(figure, 1);
        nown = figure + 1;
      }
    }
  }
  close_case(p);
}

/* The freeze sweep. Each measurement runs three times at the same code alignment: with the cache
   line absent, with it present, and with the access taken out of its line. The rise of STALL_FRZ of
   the last run is that of the lines around the access, so the differences are the freezes of the
   miss and of the hit. An older miss inside a measurement takes a fresh line in every run. */

#define SWEEP_TABLE 0x00008000u
#define SWEEP_STORES 0x00006000u
#define SWEEP_POINTERS 0x00006800u
#define SWEEP_HALF_BANK 0x00002000u
#define SWEEP_LINES (CACHED + 0x08000000u)
#define SWEEP_SAME_SET 0x04000000u
#define SWEEP_NEAR_SETS (CACHED + 0x0A000000u)
#define SWEEP_DEVICE (DEVICE + 0x800u)
#define SWEEP_MAX 1024
#define SWEEP_WHAT 192
#define SWEEP_CODE_END (SMG_PTCM_BASE + SMG_PTCM_SIZE - 64u)
#define SWEEP_EXTERNAL_CODE (SMG_EXT_CODE + 0x00030000u)

/* J registers of the sweep beside the measurement's own */
#define R_TABLE 17
#define R_LOOP_COUNT 18
#define R_SCRATCH 12

enum { PORT0 = 1, PORT1 = 2, BOTH = 3 };

typedef struct {
  int ports;
  int words;
  int offset[2];
  int route[2];
  int dab;
} shape_t;

/* the first twelve rotate through the positions: port 0, port 1 and both ports in turn, each
   width on each */
static const shape_t shapes[] = {
    {PORT0, 8, {0, 0}, {SMG_RT_X, SMG_RT_Y}, 0}, {PORT1, 8, {0, 0}, {SMG_RT_X, SMG_RT_Y}, 0},
    {BOTH, 4, {0, 4}, {SMG_RT_X, SMG_RT_Y}, 0},  {PORT0, 1, {5, 0}, {SMG_RT_X, SMG_RT_Y}, 0},
    {PORT1, 2, {0, 6}, {SMG_RT_X, SMG_RT_Y}, 0}, {BOTH, 2, {2, 2}, {SMG_RT_X, SMG_RT_Y}, 0},
    {PORT0, 4, {4, 0}, {SMG_RT_X, SMG_RT_Y}, 0}, {PORT1, 1, {0, 3}, {SMG_RT_X, SMG_RT_Y}, 0},
    {BOTH, 8, {0, 0}, {SMG_RT_X, SMG_RT_Y}, 0},  {PORT0, 2, {6, 0}, {SMG_RT_X, SMG_RT_Y}, 0},
    {PORT1, 4, {0, 4}, {SMG_RT_X, SMG_RT_Y}, 0}, {BOTH, 1, {7, 0}, {SMG_RT_X, SMG_RT_Y}, 0},
    {PORT0, 8, {0, 0}, {SMG_RT_SPLIT, SMG_RT_Y}, 0}, {PORT1, 4, {0, 0}, {SMG_RT_X, SMG_RT_BCAST}, 0},
    {PORT0, 1, {2, 0}, {SMG_RT_J, SMG_RT_Y}, 0}, {PORT1, 8, {0, 0}, {SMG_RT_X, SMG_RT_Y}, 1},
    {BOTH, 4, {4, 0}, {SMG_RT_SPLIT, SMG_RT_BCAST}, 0}};
#define SHAPES_ROTATING 12
#define SHAPES_ALL ((int)(sizeof(shapes) / sizeof(shapes[0])))

/* positions among the lines before the miss, and what follows it */
enum {
  AT_PLAIN,
  AT_JUMP,
  AT_CALL,
  AT_PREDICTED,
  AT_NOT_TAKEN,
  AT_LOOP_EXIT,
  AT_LOOP_BACK,
  AT_LOOP_END,
  AT_MTS,
  AT_HIT,
  AT_MISS,
  AT_MISS_POINTER,
  AT_STORE,
  AT_DEVICE,
  AT_LOCAL,
  AT_MFS,
  AT_BEHIND,
  AT_STALL,
  AT_LONG_LINES,
  AT_BESIDE,
  AT_OWN
};

typedef struct {
  int at;
  int variant;
  int gap;
  const shape_t *shape;
  int align;
  int fill;
  int passes;
  char what[SWEEP_WHAT];
  /* lines and state of the run being emitted */
  uint32_t line;
  uint32_t prior;
  uint32_t other;
  int ptr[2];
  uint32_t extra;
  uint32_t beside;
  int immx;
  int branch;
  int target;
  int run;
  int post;
  int manual;
  int pad;
  uint32_t miss_pc;
} scene_t;

typedef struct {
  uint32_t line;
  uint32_t prior;
  int reference;
  int present;
  int quiet;
  char what[SWEEP_WHAT + 24];
} sweep_entry_t;

static sweep_entry_t sweep[SWEEP_MAX];
static int nsweep;
static uint32_t sweep_next;
static int sweep_slot;
static uint32_t sweep_tag;

int smg_dc_sweep_count(void) { return nsweep; }
unsigned int smg_dc_sweep_line(int i) { return i >= 0 && i < nsweep ? sweep[i].line : 0u; }
unsigned int smg_dc_sweep_prior(int i) { return i >= 0 && i < nsweep ? sweep[i].prior : 0u; }
int smg_dc_sweep_reference(int i) { return i >= 0 && i < nsweep ? sweep[i].reference : -1; }
int smg_dc_sweep_present(int i) { return i >= 0 && i < nsweep ? sweep[i].present : -1; }
int smg_dc_sweep_quiet(int i) { return i >= 0 && i < nsweep ? sweep[i].quiet : 0; }
const char *smg_dc_sweep_what(int i) { return i >= 0 && i < nsweep ? sweep[i].what : ""; }

/* consecutive cache lines never used before, so each lies in a set of its own */
static uint32_t fresh(int n) {
  uint32_t a = sweep_next;
  sweep_next += DC_LINE * (uint32_t)n;
  return a;
}

/* a line never used before in the set that differs from that of line in one set bit */
static uint32_t near_set(uint32_t line, int bit) {
  uint32_t set = set_of(line) ^ (1u << bit);
  return SWEEP_NEAR_SETS + DC_WAY_STRIDE * sweep_tag++ + DC_LINE * set;
}

static uint32_t filler(int k) {
  switch (k) {
    case 0: return smg_e_alu(SMG_BLK_X, SMG_ADD_W, 46, 44, 45, SMG_SZ_1);
    case 1: return smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 46, 44, 45, SMG_SZ_1);
    default: return smg_e_shfi(SMG_BLK_X, SMG_SHLI_W, 47, 44, 1, SMG_SZ_1);
  }
}

static void mfs_begin(smg_prog_t *p) { line1(p, smg_e_mfs(R_T_BEGIN, SMG_SR_STALL_FRZ)); }

static void loop_at(smg_prog_t *p, int num, int count, int end) {
  smg_emit_loop(p, num, 0, count, end);
  smg_endl(p);
}

/* the measured line: the loads of the shape, then its extra word and fillers */
static void miss(smg_prog_t *p, scene_t *s) {
  uint32_t w[4];
  int n = 0;
  s->miss_pc = smg_here(p);
  if (s->immx) w[n++] = smg_e_immx(0);
  for (int port = 0; port < 2; port++) {
    if (!(s->shape->ports & (1 << port))) continue;
    int route = s->shape->route[port];
    int reg = port ? 8 : route == SMG_RT_J ? 19 : 0;
    int mode = s->post ? SMG_AM_POST : SMG_AM_OFF;
    int imm = s->post ? (int)DC_LINE / 2 : 2 * s->shape->offset[port];
    if (s->run == 2) {
      // the pointer is read, and moved as the load would move it
      if (s->post)
        w[n++] = smg_e_agui(port, SMG_A_ADD, s->ptr[port], s->ptr[port], (int)DC_LINE);
      else
        w[n++] = smg_e_agui(port, SMG_A_ADD, 19, s->ptr[port], 0);
      continue;
    }
    w[n++] = smg_e_mem(port, 0, s->shape->words, route, s->shape->dab, reg, s->ptr[port], mode, imm);
    if (!s->post && !s->manual) queue(port, 0, dc.ptr[port][s->ptr[port]] + 4u * (uint32_t)s->shape->offset[port]);
  }
  if (s->beside) w[n++] = s->beside;
  if (s->extra) w[n++] = s->extra;
  int room = s->branch ? 3 : 4;
  for (int k = 0; k < s->fill && n < room; k++) w[n++] = filler(k);
  for (int k = 0; k < n; k++) smg_emit(p, w[k]);
  if (s->branch < 0) smg_emit_jump(p, s->target);
  if (s->branch > 0) smg_emit_br(p, SMG_C_JEQ, 0, s->target);
  smg_endl(p);
  line_steps();
}

/* the copy of the cache for the misses of a loop, pass by pass */
static void loop_shadow(const scene_t *s, int passes) {
  if (s->run == 2) return;
  for (int k = 0; k < passes; k++) {
    for (int port = 0; port < 2; port++)
      if (s->shape->ports & (1 << port))
        queue(port, 0, s->line + 4u * (uint32_t)s->shape->offset[port] + DC_LINE * (uint32_t)k);
    line_steps();
  }
}

static void record(scene_t *s, uint32_t line, uint32_t prior, int quiet, int pass) {
  if (nsweep == SWEEP_MAX) return;
  sweep_entry_t *e = &sweep[nsweep++];
  e->line = line;
  e->prior = prior;
  e->reference = -1;
  e->present = -1;
  e->quiet = quiet;
  if (s->passes > 1)
    snprintf(e->what, sizeof(e->what), "%s, pass %d", s->what, pass + 1);
  else
    snprintf(e->what, sizeof(e->what), "%s", s->what);
}

static void measure_end(smg_prog_t *p) {
  line1(p, smg_e_mfs(R_T_END, SMG_SR_STALL_FRZ));
  line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_T_END, R_T_END, R_T_BEGIN));
  store_j(p, R_T_END, R_TABLE, 4);
}

static void tail(smg_prog_t *p, scene_t *s, int quiet) {
  nops(p, 3);
  measure_end(p);
  record(s, s->line, s->prior, quiet, 0);
}

/* pointers and present lines of one run */
static void scene_setup(case_t *c, scene_t *s) {
  smg_prog_t *p = c->p;
  uint32_t base[2] = {s->line, s->line};
  s->ptr[0] = s->ptr[1] = 1;
  s->extra = 0;
  s->post = s->at == AT_PREDICTED || s->at == AT_LOOP_BACK || s->at == AT_LOOP_END;
  if (s->post)
    for (int port = 0; port < 2; port++) base[port] += 4u * (uint32_t)s->shape->offset[port];
  point2(p, 1, base[0], base[1]);

  switch (s->at) {
    case AT_HIT:
      if (s->variant == 5) s->other = near_set(s->line, 0);
      if (s->variant == 3) {
        point2(p, 4, s->line + SWEEP_SAME_SET, s->line + SWEEP_SAME_SET);
        load_line(p, SMG_J, 4, 0);
      } else {
        point2(p, 3, s->other, s->other);
        load_line(p, SMG_J, 3, 0);
      }
      if (s->variant == 4) {
        point(p, SMG_K, 4, s->other + DC_LINE);
        load_line(p, SMG_K, 4, 0);
      }
      break;
    case AT_MISS:
      if (s->variant >= 3) s->prior = near_set(s->line, s->variant - 3);
      point2(p, 2, s->prior, s->variant == 2 ? s->other : s->prior);
      break;
    case AT_MISS_POINTER:
      point2(p, 2, s->prior, s->prior);
      smg_wr32(c->img, s->prior, s->line);
      dc.ptr[SMG_J][10] = dc.ptr[SMG_K][10] = s->line;
      if (s->shape->ports & PORT0)
        s->ptr[0] = 10;
      else
        s->ptr[1] = 10;
      break;
    case AT_STORE:
      if (s->variant >= 5) s->other = s->line + SWEEP_SAME_SET;
      point2(p, 3, s->other, s->other);
      if (s->variant <= 1 || s->variant >= 5) load_line(p, SMG_J, 3, 0);
      break;
    case AT_BEHIND:
      point2(p, 8, s->other, s->other);
      load_line(p, SMG_J, 8, 0);
      break;
    case AT_BESIDE:
      if (s->variant == 5) s->other = s->line + SWEEP_SAME_SET;
      if (s->variant <= 1 || s->variant == 5) {
        point2(p, 3, s->other, s->other);
        load_line(p, SMG_J, 3, 0);
      }
      break;
    case AT_STALL:
      if (s->variant <= 2) {
        uint32_t words = SWEEP_POINTERS + 8u * (uint32_t)(sweep_slot++ % 256);
        smg_wr32(c->img, words, s->line);
        smg_wr32(c->img, words + 4u, s->line);
        point2(p, 11, words, words + 4u);
        dc.ptr[SMG_J][9] = dc.ptr[SMG_K][9] = s->line;
        s->ptr[0] = s->ptr[1] = 9;
      }
      break;
    case AT_LOOP_EXIT:
      if (s->variant == 3) line_const(p, SMG_J, R_LOOP_COUNT, 3);
      break;
    default: break;
  }
}

/* the lines of one run from the first MFS to the store of the rise */
static void scene_body(case_t *c, scene_t *s) {
  smg_prog_t *p = c->p;
  int quiet = 1;
  nops(p, s->pad);

  switch (s->at) {
    case AT_PLAIN:
      mfs_begin(p);
      nops(p, s->gap);
      miss(p, s);
      tail(p, s, 1);
      return;

    case AT_JUMP: {
      int target = smg_new_label(p);
      mfs_begin(p);
      nops(p, 1);
      if (s->variant == 3) line1(p, smg_e_agu(SMG_J, SMG_A_CMP, 0, R_ZERO, R_ZERO));
      if (s->variant == 1) smg_emit(p, filler(0));
      if (s->variant <= 1)
        smg_emit_jump(p, target);
      else
        smg_emit_br(p, s->variant == 2 ? SMG_C_ALWAYS : SMG_C_JEQ, 0, target);
      smg_endl(p);
      nops(p, 2);
      smg_bind(p, target);
      miss(p, s);
      tail(p, s, 1);
      return;
    }

    case AT_CALL: {
      int callee = smg_new_label(p), done = smg_new_label(p);
      mfs_begin(p);
      nops(p, 1);
      smg_emit_call(p, callee);
      smg_endl(p);
      if (s->variant == 1) miss(p, s);
      tail(p, s, 1);
      smg_emit_jump(p, done);
      smg_endl(p);
      smg_bind(p, callee);
      if (s->variant == 0) miss(p, s);
      nops(p, 1);
      line1(p, smg_e_ret());
      smg_bind(p, done);
      return;
    }

    case AT_PREDICTED: {
      int end = smg_new_label(p), target = smg_new_label(p);
      loop_at(p, 0, s->passes, end);
      mfs_begin(p);
      nops(p, 1);
      smg_emit_br(p, SMG_C_ALWAYS, 0, target);
      smg_endl(p);
      nops(p, 1);
      smg_bind(p, target);
      miss(p, s);
      nops(p, 3);
      measure_end(p);
      smg_bind_last(p, end);
      loop_shadow(s, s->passes);
      for (int k = 0; k < s->passes; k++) record(s, s->line + DC_LINE * (uint32_t)k, 0, 1, k);
      return;
    }

    case AT_NOT_TAKEN: {
      int skip = smg_new_label(p);
      mfs_begin(p);
      line1(p, smg_e_agu(SMG_J, SMG_A_CMP, 0, R_ZERO, R_TABLE));
      smg_emit_br(p, SMG_C_JEQ, 0, skip);
      smg_endl(p);
      miss(p, s);
      tail(p, s, 1);
      smg_bind(p, skip);
      return;
    }

    case AT_LOOP_EXIT: {
      int end = smg_new_label(p), inner = smg_new_label(p);
      mfs_begin(p);
      if (s->variant == 3) {
        smg_emit_loop(p, 0, 1, R_LOOP_COUNT, end);
        smg_endl(p);
      } else {
        loop_at(p, 0, s->variant == 2 ? 2 : 3, end);
      }
      if (s->variant == 2) loop_at(p, 1, 2, inner);
      if (s->variant == 1) line1(p, filler(1));
      line1(p, filler(0));
      smg_bind_last(p, end);
      smg_bind_last(p, inner);
      miss(p, s);
      tail(p, s, 1);
      return;
    }

    case AT_LOOP_BACK: {
      int end = smg_new_label(p);
      mfs_begin(p);
      loop_at(p, 0, s->passes, end);
      miss(p, s);
      nops(p, 3);
      measure_end(p);
      mfs_begin(p);
      line1(p, filler(0));
      smg_bind_last(p, end);
      loop_shadow(s, s->passes);
      for (int k = 0; k < s->passes; k++) record(s, s->line + DC_LINE * (uint32_t)k, 0, 1, k);
      return;
    }

    case AT_LOOP_END: {
      int end = smg_new_label(p);
      loop_at(p, 0, 2, end);
      mfs_begin(p);
      nops(p, 1);
      miss(p, s);
      smg_bind_last(p, end);
      loop_shadow(s, 2);
      nops(p, 3);
      measure_end(p);
      record(s, s->line + DC_LINE, 0, 1, 0);
      return;
    }

    case AT_MTS:
      mfs_begin(p);
      nops(p, 1);
      line1(p, smg_e_mts(SMG_SR_FPCR, R_ZERO));
      miss(p, s);
      tail(p, s, 1);
      return;

    case AT_HIT:
      mfs_begin(p);
      nops(p, 1);
      switch (s->variant) {
        case 2: line2(p, ld(SMG_J, 4, SMG_RT_X, 32, 3, 0), ld(SMG_K, 4, SMG_RT_Y, 36, 3, 16)); break;
        case 3: line1(p, ld(SMG_J, 8, SMG_RT_X, 32, 4, 0)); break;
        case 4: line2(p, ld(SMG_J, 4, SMG_RT_X, 32, 3, 0), ld(SMG_K, 4, SMG_RT_Y, 36, 4, 0)); break;
        default: line1(p, ld(SMG_J, 8, SMG_RT_X, 32, 3, 0)); break;
      }
      break;

    case AT_MISS:
      quiet = 0;
      mfs_begin(p);
      nops(p, 1);
      if (s->variant == 0 || s->variant >= 3)
        line1(p, ld(SMG_J, 8, SMG_RT_X, 16, 2, 0));
      else
        line2(p, ld(SMG_J, 4 << (s->variant - 1), SMG_RT_X, 16, 2, 0),
              ld(SMG_K, 4 << (s->variant - 1), SMG_RT_Y, 24, 2, s->variant == 1 ? 16 : 0));
      break;

    case AT_MISS_POINTER:
      quiet = 0;
      mfs_begin(p);
      nops(p, 1);
      if (s->shape->ports & PORT0)
        line1(p, ld(SMG_J, 1, SMG_RT_J, 10, 2, 0));
      else
        line1(p, ld(SMG_K, 1, SMG_RT_K, 10, 2, 0));
      break;

    case AT_STORE:
      quiet = 0;
      mfs_begin(p);
      nops(p, 1);
      if (s->variant == 3 || s->variant == 4)
        line1(p, st(SMG_J, 1, SMG_RT_X, 48, 1, 28));
      else
        line1(p, st(SMG_J, 1, SMG_RT_X, 48, 3, 8));
      break;

    case AT_DEVICE:
      quiet = 0;
      mfs_begin(p);
      nops(p, 1);
      if (s->variant <= 2)
        line1(p, st(SMG_J, 1, SMG_RT_X, 48, 5, 0));
      else
        line1(p, ld(SMG_J, 1, SMG_RT_X, 49, 5, 4));
      break;

    case AT_LOCAL: {
      static const int store_lines[] = {1, 1, 3, 1, 6};
      quiet = s->variant >= 5;
      mfs_begin(p);
      nops(p, 1);
      if (s->variant == 0) {
        line1(p, st(SMG_J, 1, SMG_RT_X, 48, 6, 0));
      } else if (s->variant <= 4) {
        for (int k = 0; k < store_lines[s->variant]; k++)
          line2(p, st(SMG_J, 1, SMG_RT_X, 48, 6, 4 * k), st(SMG_K, 1, SMG_RT_Y, 48, 6, 4 * k));
      } else if (s->variant == 5) {
        line1(p, ld(SMG_J, 1, SMG_RT_X, 56, 6, 0));
      } else {
        line2(p, ld(SMG_J, 1, SMG_RT_X, 56, 7, 0), ld(SMG_K, 1, SMG_RT_Y, 56, 7, 0));
      }
      break;
    }

    case AT_MFS:
      mfs_begin(p);
      if (s->variant == 0) break;
      nops(p, 1);
      if (s->variant == 3) {
        s->extra = smg_e_mfs(R_SCRATCH, SR_DC_REFILL);
        break;
      }
      line1(p, smg_e_mfs(R_SCRATCH, s->variant == 1 ? SR_DC_REFILL : SMG_SR_CYCLE_LO));
      break;

    case AT_BEHIND:
      mfs_begin(p);
      nops(p, 2);
      miss(p, s);
      if (s->variant == 0) {
        line1(p, ld(SMG_J, 4, SMG_RT_X, 32, 8, 0));
        line2(p, ld(SMG_J, 2, SMG_RT_X, 34, 8, 16), ld(SMG_K, 2, SMG_RT_Y, 34, 8, 8));
        line1(p, ld(SMG_K, 4, SMG_RT_Y, 36, 8, 0));
      } else if (s->variant == 1) {
        nops(p, 1);
        line1(p, ld(SMG_J, 4, SMG_RT_X, 32, 8, 0));
      } else {
        nops(p, 5);
      }
      tail(p, s, 1);
      return;

    case AT_STALL:
      mfs_begin(p);
      nops(p, 2);
      switch (s->variant) {
        case 0:
          line2(p, smg_e_agui(SMG_J, SMG_A_ADD, 9, 1, 0), smg_e_agui(SMG_K, SMG_A_ADD, 9, 1, 0));
          break;
        case 1:
        case 2:
          line2(p, smg_e_ld(SMG_J, 1, SMG_RT_J, 9, 11, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 1, SMG_RT_K, 9, 11, SMG_AM_OFF, 0));
          if (s->variant == 2) nops(p, 1);
          break;
        case 3:
          line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 50, 44, 45, SMG_SZ_1));
          s->extra = smg_e_alu(SMG_BLK_X, SMG_ADD_W, 51, 50, 44, SMG_SZ_1);
          break;
        case 4:
          line1(p, smg_e_mac(SMG_BLK_X, SMG_FMUL, 52, 44, 45, SMG_SZ_1));
          s->extra = smg_e_alu(SMG_BLK_X, SMG_ADD_W, 53, 52, 44, SMG_SZ_1);
          break;
        default:
          line1(p, smg_e_mfs(R_SCRATCH, SMG_SR_CYCLE_LO));
          s->extra = smg_e_alu(SMG_BLK_X, SMG_MOVJ, 54, R_SCRATCH, 0, SMG_SZ_1);
          break;
      }
      miss(p, s);
      tail(p, s, 1);
      return;

    case AT_OWN:
      mfs_begin(p);
      nops(p, 1);
      line1(p, smg_e_agu(SMG_J, SMG_A_CMP, 0, R_ZERO, R_TABLE));
      s->target = smg_new_label(p);
      switch (s->variant) {
        case 0: s->extra = smg_e_mac(SMG_BLK_X, SMG_FMUL, 55, 44, 45, SMG_SZ_1); break;
        case 1: s->extra = smg_e_mac(SMG_BLK_Y, SMG_MAC_SS, 0, 44, 45, SMG_SZ_1); break;
        case 2: s->branch = -1; break;
        case 3: s->branch = 1; break;
        default: s->immx = 1; break;
      }
      miss(p, s);
      if (s->branch < 0) nops(p, 2);
      smg_bind(p, s->target);
      tail(p, s, 1);
      return;

    case AT_BESIDE: {
      int port = s->shape->ports == PORT0 ? SMG_K : SMG_J;
      mfs_begin(p);
      nops(p, 2);
      if (s->variant <= 1 || s->variant == 5)
        s->beside = ld(port, 4, port ? SMG_RT_Y : SMG_RT_X, 32, 3, 0);
      else if (s->variant <= 3)
        s->beside = ld(port, 2, port ? SMG_RT_Y : SMG_RT_X, 56, 6, 8);
      else
        s->beside = st(port, 1, port ? SMG_RT_Y : SMG_RT_X, 48, 6, 12);
      miss(p, s);
      tail(p, s, 1);
      return;
    }

    default:
      mfs_begin(p);
      nops(p, 1);
      for (int k = 0; k < s->variant; k++) {
        smg_emit_const(p, SMG_J, R_SCRATCH, 0x12345u * (uint32_t)(k + 1));
        smg_emit_const(p, SMG_K, R_SCRATCH, 0x54321u * (uint32_t)(k + 1));
        smg_endl(p);
      }
      break;
  }

  nops(p, s->gap);
  miss(p, s);
  tail(p, s, quiet);
}

typedef struct {
  int n, nfix, nlabels;
  dc_t dc;
  int npending;
  access_t pending[2];
  int nsweep;
} sweep_mark_t;

static void sweep_save(const smg_prog_t *p, sweep_mark_t *m) {
  m->n = p->n;
  m->nfix = p->nfix;
  m->nlabels = p->nlabels;
  m->dc = dc;
  m->npending = npending;
  memcpy(m->pending, pending, sizeof(pending));
  m->nsweep = nsweep;
}

static void sweep_restore(smg_prog_t *p, const sweep_mark_t *m) {
  smg_prog_truncate(p, m->n, m->nfix, m->nlabels);
  dc = m->dc;
  npending = m->npending;
  memcpy(pending, m->pending, sizeof(pending));
  nsweep = m->nsweep;
}

static void describe(char *what, const char *where, const shape_t *shape, int added, int align) {
  char words[32], route[32];
  if (shape->ports == BOTH)
    snprintf(words, sizeof(words), "words %d and %d", shape->offset[0], shape->offset[1]);
  else
    snprintf(words, sizeof(words), "word %d", shape->offset[shape->ports - 1]);
  snprintf(route, sizeof(route), "%s%s%s%s", shape->dab ? ", DAB" : "",
           shape->route[0] == SMG_RT_SPLIT && shape->ports & PORT0 ? ", split" : "",
           shape->route[1] == SMG_RT_BCAST && shape->ports & PORT1 ? ", broadcast" : "",
           shape->route[0] == SMG_RT_J && shape->ports & PORT0 ? ", to J" : "");
  int length = (shape->ports == BOTH ? 2 : 1) + added;
  if (length > 4) length = 4;
  snprintf(what, SWEEP_WHAT, "%s; %s, %d word%s at %s%s, a line of %d word%s at word %d of its block", where,
           shape->ports == BOTH ? "both ports" : shape->ports == PORT0 ? "port 0" : "port 1", shape->words,
           shape->words > 1 ? "s" : "", words, route, length, length > 1 ? "s" : "", align);
}

/* one position in its three runs */
static void scene(case_t *c, int at, int variant, int gap, const shape_t *shape, int align, int fill,
                  const char *where) {
  static sweep_mark_t mark_before;
  smg_prog_t *p = c->p;
  scene_t s;
  memset(&s, 0, sizeof(s));
  s.at = at;
  s.variant = variant;
  s.gap = gap;
  s.shape = shape;
  s.align = align;
  s.fill = fill;
  s.passes = at == AT_PREDICTED || at == AT_LOOP_BACK ? 3 : 1;
  s.line = fresh(at == AT_LOOP_END ? 2 : s.passes);
  int extra_words = at == AT_BESIDE || at == AT_OWN || (at == AT_STALL && variant >= 3) || (at == AT_MFS && variant == 3);
  describe(s.what, where, shape, extra_words + fill, align);

  int first = nsweep, per_run = 0;
  for (int run = 0; run < 3; run++) {
    s.run = run;
    s.prior = at == AT_MISS || at == AT_MISS_POINTER ? fresh(1) : 0;
    s.other = fresh(2);
    scene_setup(c, &s);
    nops(p, 4);
    sweep_save(p, &mark_before);
    uint32_t extra = s.extra;
    for (s.pad = 0; s.pad < 4; s.pad++) {
      s.extra = extra;
      s.beside = 0;
      s.immx = 0;
      s.branch = 0;
      scene_body(c, &s);
      if (((s.miss_pc >> 2) & 3u) == (uint32_t)align) break;
      sweep_restore(p, &mark_before);
    }
    if (s.pad == 4 || nsweep == SWEEP_MAX) p->error = 1;
    if (run == 0) per_run = nsweep - first;
  }
  for (int k = 0; k < per_run; k++) {
    sweep[first + k].present = first + per_run + k;
    sweep[first + k].reference = first + 2 * per_run + k;
  }
}

/* The miss in a routine of external code, fetched through the instruction cache. A first call
   misses on a line of its own and warms the cache, the second misses on the measured line and the
   third finds it present. */
static uint32_t external_next;

static void external_scene(case_t *c, const shape_t *shape, int align, const char *where) {
  smg_prog_t *p = c->p, x;
  scene_t s;
  memset(&s, 0, sizeof(s));
  s.at = AT_PLAIN;
  s.shape = shape;
  s.align = align;
  s.passes = 1;
  s.manual = 1;
  s.ptr[0] = s.ptr[1] = 1;
  s.line = fresh(1);
  uint32_t warm = fresh(1);
  describe(s.what, where, shape, 0, align);

  smg_prog_init(&x, external_next);
  uint32_t routine = external_next;
  external_next += 0x100u;
  nops(&x, (align + 1) % 4);
  mfs_begin(&x);
  nops(&x, 2);
  miss(&x, &s);
  nops(&x, 3);
  measure_end(&x);
  smg_line1(&x, smg_e_ret());
  if (smg_prog_finish(&x) == 0 && ((s.miss_pc >> 2) & 3u) == (uint32_t)align)
    smg_gen_load(c->img, &x);
  else
    p->error = 1;
  smg_prog_free(&x);

  for (int call = 0; call < 3; call++) {
    uint32_t line = call == 0 ? warm : s.line;
    point2(p, 1, line, line);
    nops(p, 4);
    line_const(p, SMG_J, R_SCRATCH, routine);
    smg_line1(p, smg_e_callr(0, R_SCRATCH));
    for (int port = 0; port < 2; port++)
      if (shape->ports & (1 << port)) queue(port, 0, line + 4u * (uint32_t)shape->offset[port]);
    line_steps();
    record(&s, line, 0, 1, 0);
  }
  sweep[nsweep - 2].reference = nsweep - 1;
}

static int rotation;

static void sweep_begin(case_t *c) {
  smg_prog_t *p = c->p;
  dc_begin();
  nsweep = 0;
  sweep_next = SWEEP_LINES;
  sweep_slot = 0;
  sweep_tag = 0;
  rotation = 0;
  external_next = SWEEP_EXTERNAL_CODE;
  dcctl(p, DCCTL_EN);
  line_const(p, SMG_J, R_TABLE, SWEEP_TABLE);
  point2(p, 5, SWEEP_DEVICE, SWEEP_DEVICE);
  point2(p, 6, SWEEP_STORES, SWEEP_STORES + 0x100u);
  point2(p, 7, SWEEP_HALF_BANK, SWEEP_HALF_BANK + 0x40u);
  refills_are(p);
}

static void sweep_close(case_t *c) {
  refills_are(c->p);
  close_case(c->p);
  if (smg_here(c->p) > SWEEP_CODE_END) c->p->error = 1;
}

static void checkpoint(case_t *c) {
  if (++rotation % 16 == 0) refills_are(c->p);
}

/* a position with the miss on port 0, on port 1 and on both ports, the width, the word of the
   line in its fetch block and the fillers of the line turning from one position to the next */
static void three_ways(case_t *c, int at, int variant, int gap, const char *where) {
  for (int k = 0; k < 3; k++) {
    int turn = rotation / SHAPES_ROTATING;
    int fill = at == AT_STALL ? 0 : (rotation + turn) % 3;
    scene(c, at, variant, gap, &shapes[rotation % SHAPES_ROTATING], (rotation + turn) % 4, fill, where);
    checkpoint(c);
  }
}

/* control flow, loops, interlocks and the fetch of the missing line */
void case_dc_freeze_flow(case_t *c) {
  static const char *const exits[] = {"after the exit of a loop of one line", "after the exit of a loop of two lines",
                                      "after the exit of two loops that share their end line",
                                      "after the exit of a loop counted by a J register"};
  static const char *const stalls[] = {"pointer from an AGU operation of the line before",
                                       "pointer loaded from the data memory by the line before",
                                       "pointer loaded from the data memory, one line between",
                                       "an operand from an ALU operation of the line before",
                                       "an operand from an FMUL of the line before",
                                       "an operand from an MFS of the line before"};
  static const char *const own[] = {"an FMUL in its own line", "a MAC in its own line", "a jump in its own line",
                                    "a branch not taken in its own line", "its offset extended by an IMMX"};
  sweep_begin(c);
  three_ways(c, AT_PLAIN, 0, 2, "two empty lines after the first MFS");
  three_ways(c, AT_JUMP, 0, 0, "target of a jump");
  three_ways(c, AT_JUMP, 1, 0, "target of a jump beside an ALU operation");
  three_ways(c, AT_JUMP, 2, 0, "target of an unconditional branch");
  three_ways(c, AT_JUMP, 3, 0, "target of a branch on JF, taken");
  three_ways(c, AT_CALL, 0, 0, "first line of a called routine");
  three_ways(c, AT_CALL, 1, 0, "return address of a call");
  three_ways(c, AT_PREDICTED, 0, 0, "target of a branch in a loop, predicted from the second pass");
  three_ways(c, AT_NOT_TAKEN, 0, 0, "after a branch not taken");
  for (int v = 0; v < 4; v++) three_ways(c, AT_LOOP_EXIT, v, 0, exits[v]);
  three_ways(c, AT_LOOP_BACK, 0, 0, "first line of a loop body, behind the loop end from the second pass");
  three_ways(c, AT_LOOP_END, 0, 0, "loop end line of the last of two passes");
  three_ways(c, AT_MTS, 0, 0, "after an MTS, which refetches it");
  for (int v = 0; v < 6; v++) three_ways(c, AT_STALL, v, 0, stalls[v]);
  three_ways(c, AT_LONG_LINES, 1, 0, "after a line of four words");
  three_ways(c, AT_LONG_LINES, 3, 0, "after three lines of four words");
  for (int v = 0; v < 5; v++) three_ways(c, AT_OWN, v, 0, own[v]);

  // every word of the fetch block with every length of line
  for (int align = 0; align < 4; align++) {
    for (int fill = 0; fill < 4; fill++) {
      scene(c, AT_PLAIN, 0, 2, &shapes[3 * (fill & 1) + (align & 1) + 3 * (align & 2)], align, fill,
            "two empty lines after the first MFS");
      checkpoint(c);
    }
    for (int fill = 0; fill < 3; fill++) {
      scene(c, AT_PLAIN, 0, 2, &shapes[2 + 3 * ((align + fill) % 4)], align, fill, "two empty lines after the first MFS");
      checkpoint(c);
    }
  }
  for (int k = 0; k < SHAPES_ALL; k++) {
    scene(c, AT_PLAIN, 0, 1, &shapes[k], k % 4, 0, "one empty line after the first MFS");
    checkpoint(c);
  }
  if (c->img->icache_en) {
    for (int k = 0; k < 6; k++) {
      external_scene(c, &shapes[k], (k + 1) % 4, "in external code, the instruction cache warm");
      checkpoint(c);
    }
  }
  sweep_close(c);
}

/* the lines in front of the miss: hits, misses, stores, uncached accesses, MFS, and hits behind it */
void case_dc_freeze_lines(case_t *c) {
  static const char *const stores[] = {"a store to a present line right before", "a store to a present line, one line between",
                                       "a store to an absent line right before", "a store to its own line right before",
                                       "a store to its own line, one line between",
                                       "a store to a present line of its own set right before",
                                       "a store to a present line of its own set, one line between"};
  static const char *const device[] = {"a device store right before", "a device store, one line between",
                                       "a device store, three lines between", "a device load right before",
                                       "a device load, two lines between"};
  static const int device_gaps[] = {0, 1, 3, 0, 2};
  static const char *const local[] = {"a data-memory store right before", "two data-memory stores right before",
                                      "three lines of two data-memory stores before",
                                      "two data-memory stores, one line between", "six lines of two data-memory stores before",
                                      "a data-memory load right before",
                                      "two data-memory loads on one half-bank right before",
                                      "two data-memory loads on one half-bank, one line between"};
  static const char *const mfs[] = {"the first MFS right before", "an MFS of DC_REFILL right before",
                                    "an MFS of CYCLE_LO right before", "an MFS of DC_REFILL in its own line"};
  static const char *const behind[] = {"hits of other sets on the three lines behind",
                                       "a hit of another set two lines behind", "eight empty lines behind"};
  static const char *const beside[] = {"port 0 hitting another set in its own line",
                                       "port 1 hitting another set in its own line",
                                       "port 1 loading from the data memory in its own line",
                                       "port 0 loading from the data memory in its own line",
                                       "port 1 storing to the data memory in its own line",
                                       "port 0 hitting its own set in its own line"};
  char where[64];
  sweep_begin(c);
  three_ways(c, AT_HIT, 0, 0, "a hit of another set right before");
  three_ways(c, AT_HIT, 1, 1, "a hit of another set, one line between");
  three_ways(c, AT_HIT, 2, 0, "a hit on both ports right before");
  three_ways(c, AT_HIT, 3, 0, "a hit of its own set right before");
  three_ways(c, AT_HIT, 4, 0, "hits of two sets right before, port 1 waiting");
  three_ways(c, AT_HIT, 5, 0, "a hit of the next set right before");
  for (int gap = 0; gap <= 4; gap++) {
    snprintf(where, sizeof(where), "a miss on port 0, %d lines between", gap);
    three_ways(c, AT_MISS, 0, gap, where);
  }
  three_ways(c, AT_MISS, 1, 0, "a miss on both ports of one line right before");
  three_ways(c, AT_MISS, 1, 2, "a miss on both ports of one line, two lines between");
  three_ways(c, AT_MISS, 2, 0, "misses of two sets in one line right before");
  for (int bit = 0; bit < 8; bit++) {
    snprintf(where, sizeof(where), "a miss right before in the set across set bit %d", bit);
    three_ways(c, AT_MISS, 3 + bit, 0, where);
  }
  for (int gap = 0; gap <= 2; gap++) {
    snprintf(where, sizeof(where), "its pointer loaded by a miss, %d lines between", gap);
    three_ways(c, AT_MISS_POINTER, 0, gap, where);
  }
  for (int v = 0; v < 7; v++) three_ways(c, AT_STORE, v, v == 1 || v == 4 || v == 6 ? 1 : 0, stores[v]);
  for (int v = 0; v < 5; v++) three_ways(c, AT_DEVICE, v, device_gaps[v], device[v]);
  for (int v = 0; v < 8; v++) three_ways(c, AT_LOCAL, v, v == 3 || v == 7 ? 1 : 0, local[v]);
  for (int v = 0; v < 4; v++) three_ways(c, AT_MFS, v, 0, mfs[v]);
  for (int v = 0; v < 3; v++) three_ways(c, AT_BEHIND, v, 0, behind[v]);

  // the other port of the line hits another set, loads from or stores to the data memory
  for (int v = 0; v < 6; v++) {
    for (int k = 0; k < 2; k++) {
      int missing = v == 0 || v == 3 || v == 5 ? 1 : 0;
      scene(c, AT_BESIDE, v, 0, &shapes[missing + 3 * ((v + 2 * k) % 4)], (v + k) % 4, k, beside[v]);
      checkpoint(c);
    }
  }
  sweep_close(c);
}

int smg_fir_q15_dcache_build(smg_state_t *img, uint32_t seed);

int smg_dcache_kernel_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en) {
  if (strcmp(test, "case_fir_q15_dcache")) return 1;
  smg_reset(img, SMG_BOOT_PC, fpu_en, icache_en);
  return smg_fir_q15_dcache_build(img, seed);
}
