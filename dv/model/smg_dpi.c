#include "smg_dpi.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "smg_gen.h"

/* directed programs of the top-level testbench; linked in when the testbench is, and
   otherwise no case name is known */
__attribute__((weak)) int smg_case_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en,
                                         int icache_en) {
  (void)test;
  (void)img;
  (void)seed;
  (void)fpu_en;
  (void)icache_en;
  return 1;
}
#include "smg_model.h"

enum { T_RANDOM, T_FIR_FP32, T_FIR_Q15, T_FFT256 };

static struct {
  char test[64];
  int seed;
  int kind;
  smg_state_t *img;
  smg_state_t *st;
  smg_rec_t seen;
  int done;
  long mismatches;
  smg_kernel_t kern;
  double max_rel_err;
  double bound;
  int exact_mismatches;
  int checked;
  long dc_hits;
  long dc_misses;
  long dc_stale;
  long bus_checked;
} D;

/* data transfers seen on the AXI master and not yet matched to a line or a debug access. A record
   may reach the monitor a cycle or two after its line committed, when the next line's transfer can
   already be seen, so only a transfer older than that lag is taken as made by no line. */
#define BUS_SEEN_MAX 64
#define BUS_RECORD_LAG 4

static struct {
  smg_bus_t t[BUS_SEEN_MAX];
  long long cycle[BUS_SEEN_MAX];
  int head;
  int n;
} B;

/* the debug unit as the debugger set it: kept across a core reset, cleared by the debug reset */
enum { R_NONE, R_REQ, R_STEP, R_BREAK, R_WATCH, R_DOUBLE, R_RESET };

/* lines in flight: 16 in the alignment buffer, 8 in F1 and F2, 6 from DE to E4 */
#define DBG_ALT_RECORDS 30

static struct {
  uint32_t bp[4];
  uint32_t bpctrl;
  uint32_t bp_alt[4];
  uint32_t bpctrl_alt;
  smg_watch_t watch;
  smg_watch_t watch_alt;
  int alt_left;
  int halt_on_reset;
  uint32_t regsel;
  uint32_t memaddr;
  int regsel_known;
  int memaddr_known;
  int halted;
  int reason;
  int reason_alt;
  uint32_t dlevel;
  int halt_req;
  int step;
  int skip_bp;
  int expect;
  int expect_alt;
  int expect_either;
  int first;
  int in_reset;
  uint32_t dpc_either;
  int dpc_either_on;
} G;

/* registers written since the core reset; the others hold whatever the flip-flops or RAMs held */
static struct {
  uint8_t cb[SMG_BLOCKS_MAX][64];
  uint8_t ag[2][32];
  uint8_t bl[2][2][8];
  uint8_t acc[SMG_BLOCKS_MAX][2][8];
} K;

static void known_from(const smg_rec_t *r) {
  for (int e = 0; e < r->nwr; e++) {
    const smg_wr_t *w = &r->wr[e];
    for (int i = 0; i < w->count; i++) {
      int idx = w->index + i;
      if (w->file <= SMG_RF_Y) K.cb[w->file][idx & 63] = 1;
      if (w->file == SMG_RF_Z || w->file == SMG_RF_W) K.cb[2 + w->file - SMG_RF_Z][idx & 63] = 1;
      if (w->file == SMG_RF_J || w->file == SMG_RF_K) K.ag[w->file - SMG_RF_J][idx & 31] = 1;
      if (w->file == SMG_RF_JB || w->file == SMG_RF_JL) K.bl[w->kbank & 1][w->file - SMG_RF_JB][idx & 7] = 1;
    }
  }
  for (int b = 0; b < SMG_BLOCKS_MAX; b++)
    for (int i = 0; i < 8; i++)
      if ((r->acc[b].mask >> i) & 1) K.acc[b][0][i] = K.acc[b][1][i] = 1;
}

/* REGSEL files */
enum { F_X, F_Y, F_J, F_K, F_BL, F_XA, F_YA, F_SYS, F_Z, F_W, F_ZA, F_WA };

static int sel_file(uint32_t sel) { return (int)(sel & 15u); }

/* the block of a register file or accumulator file of REGSEL, or -1 */
static int sel_block(int file) {
  switch (file) {
    case F_X:
    case F_XA: return 0;
    case F_Y:
    case F_YA: return 1;
    case F_Z:
    case F_ZA: return 2;
    case F_W:
    case F_WA: return 3;
    default: return -1;
  }
}

static int sel_acc(int file) { return file == F_XA || file == F_YA || file == F_ZA || file == F_WA; }

/* files 12 to 15, and Z, W, ZA and WA in the two-block build, end a REGDATA access with PSLVERR */
static int sel_refused(uint32_t sel, int blocks) {
  return sel_file(sel) >= 12 || (blocks != 4 && sel_file(sel) >= F_Z);
}

static uint8_t *known_flag(uint32_t sel) {
  int file = sel_file(sel), index = (int)((sel >> 8) & 0xFFu), b = sel_block(file);
  static uint8_t always = 1;
  if (b >= 0 && sel_acc(file)) return &K.acc[b][(index >> 3) & 1][index & 7];
  if (b >= 0) return &K.cb[b][index & 63];
  switch (file) {
    case F_J:
    case F_K: return &K.ag[file - F_J][index & 31];
    case F_BL: return &K.bl[(index >> 4) & 1][(index >> 3) & 1][index & 7];
    default: always = 1; return &always;
  }
}

static int bp_hit(const uint32_t *bp, uint32_t ctrl, uint32_t pc) {
  for (int i = 0; i < 4; i++)
    if (((ctrl >> i) & 1u) && bp[i] == pc) return 1;
  return 0;
}

/* a setting changed while the core runs may or may not meet the lines already in flight */
static void dbg_settings_change(void) {
  if (G.halted) return;
  if (G.alt_left == 0) {
    memcpy(G.bp_alt, G.bp, sizeof(G.bp));
    G.bpctrl_alt = G.bpctrl;
    G.watch_alt = G.watch;
  }
  G.alt_left = DBG_ALT_RECORDS;
}

static void dbg_core_reset(void) {
  G.halted = 0;
  G.reason = R_NONE;
  G.reason_alt = R_NONE;
  G.halt_req = 0;
  G.step = 0;
  G.skip_bp = 0;
  G.expect = R_NONE;
  G.expect_alt = R_NONE;
  G.expect_either = 0;
  G.first = 1;
  G.dpc_either_on = 0;
}

/* data addresses of the last lines, for debug tests that aim watchpoints */
#define RECENT_ACCESSES 64
static uint32_t recent_access[RECENT_ACCESSES];
static unsigned recent_next;

unsigned int smg_dpi_recent_access(int k) {
  if (k < 0 || (unsigned)k >= recent_next || k >= RECENT_ACCESSES) return 0;
  return recent_access[(recent_next - 1u - (unsigned)k) % RECENT_ACCESSES];
}

static uint32_t bits_at(const svBitVecVal *v, int lo, int width) {
  uint64_t x = 0;
  for (int i = 0; i < width; i++) {
    int b = lo + i;
    x |= (uint64_t)((v[b / 32] >> (b % 32)) & 1u) << i;
  }
  return (uint32_t)x;
}

/* memory depths of the core under test; 0 is the full depth */
static uint32_t depth_hb_rows, depth_ptcm_rows;

void smg_dpi_depths(int hb_rows, int ptcm_rows) {
  depth_hb_rows = hb_rows > 0 ? (uint32_t)hb_rows : 0u;
  depth_ptcm_rows = ptcm_rows > 0 ? (uint32_t)ptcm_rows : 0u;
}

/* BLOCKS of the core under test */
static int build_blocks = 2;

void smg_dpi_blocks(int blocks) { build_blocks = blocks; }

/* data cache of the core under test, by default that of the core's defaults */
static int build_dcache_en = 1;
static uint32_t build_dcache_sets = SMG_DCACHE_SETS;
static uint32_t build_device_base = SMG_DEVICE_BASE;

void smg_dpi_dcache(int en, int sets, unsigned int device_base) {
  build_dcache_en = en;
  build_dcache_sets = sets > 0 ? (uint32_t)sets : SMG_DCACHE_SETS;
  build_device_base = device_base;
}

void smg_dpi_bus(int write, unsigned int addr, int size, long long cycle) {
  if (B.n == BUS_SEEN_MAX) {
    fprintf(stderr, "MISMATCH test %s seed %d cycle %lld: more than %d AXI data transfers belong to no line\n", D.test,
            D.seed, cycle, BUS_SEEN_MAX);
    D.mismatches++;
    B.head = (B.head + 1) % BUS_SEEN_MAX;
    B.n--;
  }
  int i = (B.head + B.n++) % BUS_SEEN_MAX;
  B.t[i].write = write;
  B.t[i].refill = 0;
  B.t[i].addr = addr;
  B.t[i].size = size;
  B.cycle[i] = cycle;
}

static void bus_name(const smg_bus_t *t, char *buf, size_t len) {
  snprintf(buf, len, "%s %08x size %d", t->write ? "write" : t->refill ? "refill read" : "read", t->addr, t->size);
}

/* matches the transfers a line or debug access made against the oldest ones seen; a transfer seen
   before the record's cycle and left over was made by no line */
static int bus_match(const smg_bus_t *want, int n, long long before, char *msg, size_t len) {
  char a[64], b[64];
  for (int k = 0; k < n; k++) {
    bus_name(&want[k], a, sizeof(a));
    if (!B.n) {
      snprintf(msg, len, "AXI data transfer %d of %d (%s) was not made", k + 1, n, a);
      return 1;
    }
    const smg_bus_t *t = &B.t[B.head];
    if (t->write != want[k].write || t->addr != want[k].addr || t->size != want[k].size) {
      bus_name(t, b, sizeof(b));
      snprintf(msg, len, "AXI data transfer %d of %d: made %s, expected %s", k + 1, n, b, a);
      return 1;
    }
    B.head = (B.head + 1) % BUS_SEEN_MAX;
    B.n--;
    D.bus_checked++;
  }
  if (B.n && B.cycle[B.head] < before) {
    bus_name(&B.t[B.head], b, sizeof(b));
    snprintf(msg, len, "AXI data transfer (%s in cycle %lld) belongs to no line", b, B.cycle[B.head]);
    return 1;
  }
  return 0;
}

int smg_dpi_bus_left(void) {
  if (B.n) {
    char b[64];
    bus_name(&B.t[B.head], b, sizeof(b));
    fprintf(stderr, "MISMATCH test %s seed %d: %d AXI data transfers belong to no line, the first %s in cycle %lld\n",
            D.test, D.seed, B.n, b, B.cycle[B.head]);
  }
  return B.n;
}

int smg_dpi_init(const char *test, int seed, int fpu_en, int icache_en) {
  smg_gen_stats_t gs;
  int rc = -1;
  const char *ev = getenv("SMG_EXT_VOLATILE");
  smg_set_ext_volatile(ev && ev[0] == '1');
  if (!D.img) {
    D.img = (smg_state_t *)calloc(1, sizeof(smg_state_t));
    D.st = (smg_state_t *)calloc(1, sizeof(smg_state_t));
  }
  D.img->hb_rows = depth_hb_rows;
  D.img->ptcm_rows = depth_ptcm_rows;
  if (build_blocks != 2 && build_blocks != 4) {
    fprintf(stderr, "smg_dpi_init: BLOCKS %d is neither 2 nor 4\n", build_blocks);
    return -1;
  }
  smg_set_blocks(D.img, build_blocks);
  smg_set_dcache(D.img, build_dcache_en, build_dcache_sets, build_device_base);
  D.dc_hits = D.dc_misses = D.dc_stale = D.bus_checked = 0;
  memset(&B, 0, sizeof(B));
  snprintf(D.test, sizeof(D.test), "%s", test);
  D.seed = seed;
  D.done = 0;
  D.mismatches = 0;
  D.checked = 0;
  D.max_rel_err = 0;
  D.bound = 0;
  D.exact_mismatches = 0;
  memset(&D.kern, 0, sizeof(D.kern));
  D.kind = T_RANDOM;
  if (!strcmp(test, "smoke"))
    rc = smg_gen_random(D.img, (uint32_t)seed, 200, fpu_en, icache_en, 0, &gs);
  else if (!strcmp(test, "random"))
    rc = smg_gen_random(D.img, (uint32_t)seed, 2000, fpu_en, icache_en, 0, &gs);
  else if (!strcmp(test, "random_long"))
    rc = smg_gen_random(D.img, (uint32_t)seed, 12000, fpu_en, icache_en, 0, &gs);
  else if (!strcmp(test, "random_irq"))
    rc = smg_gen_random(D.img, (uint32_t)seed, 2000, fpu_en, icache_en, 1, &gs);
  else if (!strcmp(test, "random_compat"))
    rc = smg_gen_random_compat(D.img, (uint32_t)seed, 2000, fpu_en, icache_en, 0, &gs);
  else if (!strcmp(test, "random_long_compat"))
    rc = smg_gen_random_compat(D.img, (uint32_t)seed, 12000, fpu_en, icache_en, 0, &gs);
  else if (!strcmp(test, "random_irq_compat"))
    rc = smg_gen_random_compat(D.img, (uint32_t)seed, 2000, fpu_en, icache_en, 1, &gs);
  else if (!strncmp(test, "random_dcache", 13)) {
    const char *mode = test + 13;
    int compat = strlen(mode) >= 7 && !strcmp(mode + strlen(mode) - 7, "_compat");
    int lines = !strncmp(mode, "_long", 5) ? 12000 : 2000;
    rc = smg_gen_random_dcache(D.img, (uint32_t)seed, lines, fpu_en, icache_en, !strncmp(mode, "_irq", 4), compat, &gs);
  } else if ((!strcmp(test, "fir_fp32") || !strcmp(test, "fir_fp32_dma")) && fpu_en) {
    D.kind = T_FIR_FP32;
    smg_reset(D.img, SMG_BOOT_PC, fpu_en, icache_en);
    rc = smg_fir_fp32_build(D.img, (uint32_t)seed, &D.kern);
  } else if (!strcmp(test, "fir_q15") || !strcmp(test, "fir_q15_dma")) {
    D.kind = T_FIR_Q15;
    smg_reset(D.img, SMG_BOOT_PC, fpu_en, icache_en);
    rc = smg_fir_q15_build(D.img, (uint32_t)seed, &D.kern);
  } else if (!strcmp(test, "fft256") && fpu_en) {
    D.kind = T_FFT256;
    smg_reset(D.img, SMG_BOOT_PC, fpu_en, icache_en);
    rc = smg_fft256_build(D.img, (uint32_t)seed, &D.kern);
  } else if (!strncmp(test, "case_", 5)) {
    rc = smg_case_build(test, D.img, (uint32_t)seed, fpu_en, icache_en);
    if (rc == 1) rc = -1;
  }
  if (rc) {
    fprintf(stderr, "smg_dpi_init: cannot build test %s (seed %d, fpu %d, icache %d)\n", test, seed, fpu_en,
            icache_en);
    return rc ? rc : -1;
  }
  smg_copy(D.st, D.img);
  memset(&K, 0, sizeof(K));
  dbg_core_reset();
  smg_icache_invalidate(D.st);
  return 0;
}

unsigned int smg_dpi_boot(void) { return SMG_BOOT_PC; }

unsigned int smg_dpi_tcm_word(unsigned int off) {
  if (!D.img || off >= SMG_PTCM_SIZE) return 0;
  return smg_rd32(D.img, SMG_PTCM_BASE + (off & ~3u));
}

unsigned int smg_dpi_dmem_word(unsigned int a) {
  if (!D.img || a - SMG_DMEM_BASE >= SMG_DMEM_SIZE) return 0;
  return smg_rd32(D.img, a & ~3u);
}

void smg_dpi_dma_written(unsigned int a, unsigned int value) {
  if (D.st) smg_wr32(D.st, a & ~3u, value);
}

unsigned int smg_dpi_ext_word(unsigned int a) {
  if (!D.img) return smg_ext_default(a);
  a &= ~3u;
  return (uint32_t)smg_ext_rd8(&D.img->ext, a) | ((uint32_t)smg_ext_rd8(&D.img->ext, a + 1) << 8) |
         ((uint32_t)smg_ext_rd8(&D.img->ext, a + 2) << 16) | ((uint32_t)smg_ext_rd8(&D.img->ext, a + 3) << 24);
}

int smg_dpi_ext_error(unsigned int a) { return smg_ext_error(a); }

unsigned int smg_dpi_ext_now(unsigned int a) { return D.st ? smg_rd32(D.st, a & ~3u) : smg_dpi_ext_word(a); }

void smg_dpi_rec_begin(long long cycle, int kind, unsigned int pc, unsigned int next_pc, int count, int cause,
                       int detail, unsigned int fault_addr, int irq_src, int irq_level) {
  memset(&D.seen, 0, sizeof(D.seen));
  D.seen.cycle = cycle;
  D.seen.kind = kind;
  D.seen.pc = pc;
  D.seen.next_pc = next_pc;
  D.seen.count = count;
  D.seen.cause = cause;
  D.seen.detail = detail;
  D.seen.fault_addr = fault_addr;
  D.seen.irq_src = irq_src;
  D.seen.irq_level = irq_level;
}

void smg_dpi_rec_wr(int file, int kbank, int index, int count, const svBitVecVal *data) {
  if (D.seen.nwr >= SMG_REC_WR_MAX) return;
  smg_wr_t *w = &D.seen.wr[D.seen.nwr++];
  w->file = (uint8_t)(file & 15);
  w->kbank = (uint8_t)(kbank & 1);
  w->index = (uint8_t)index;
  w->count = (uint8_t)(count > 8 ? 8 : count < 0 ? 0 : count);
  for (int i = 0; i < 8; i++) w->data[i] = data[i];
}

void smg_dpi_rec_acc(int block, int mask, const svBitVecVal *data) {
  smg_accw_t *a = &D.seen.acc[block & 3];
  a->mask = (uint8_t)mask;
  for (int i = 0; i < 8; i++)
    a->data[i] = (uint64_t)bits_at(data, 40 * i, 32) | ((uint64_t)bits_at(data, 40 * i + 32, 8) << 32);
}

void smg_dpi_rec_st(int port, unsigned int addr, int count, const svBitVecVal *data, int uncached) {
  smg_st_t *s = &D.seen.st[port & 1];
  s->valid = 1;
  s->addr = addr;
  s->count = (uint8_t)(count > 8 ? 8 : count);
  s->uncached = (uint8_t)(uncached != 0);
  for (int i = 0; i < 8; i++) s->data[i] = data[i];
}

static void report(const char *what, const smg_rec_t *exp, const uint32_t *words, int nwords) {
  static char a[4096], b[4096];
  fprintf(stderr, "MISMATCH test %s seed %d cycle %lld pc %08x: %s\n", D.test, D.seed, D.seen.cycle, D.seen.pc, what);
  fprintf(stderr, "  line:");
  for (int i = 0; i < nwords; i++) fprintf(stderr, " %08x", words[i]);
  fprintf(stderr, "\n");
  if (exp) {
    smg_rec_print(exp, a, sizeof(a));
    fprintf(stderr, "  expected %s\n", a);
  }
  smg_rec_print(&D.seen, b, sizeof(b));
  fprintf(stderr, "  seen     %s\n", b);
}

static void finish_check(void) {
  if (D.checked) return;
  D.checked = 1;
  if (D.kind == T_FIR_FP32) D.max_rel_err = smg_fir_fp32_check(D.st, &D.kern, &D.bound);
  if (D.kind == T_FIR_Q15) D.max_rel_err = smg_fir_q15_check(D.st, &D.kern, &D.exact_mismatches);
  if (D.kind == T_FFT256) D.max_rel_err = smg_fft256_check(D.st, &D.kern, &D.bound, &D.exact_mismatches);
}

int smg_dpi_rec_end(void) {
  smg_state_t *s = D.st;
  smg_rec_t exp;
  smg_info_t info;
  static char msg[2048];
  uint32_t words[4];
  int nwords = 0;
  if (!s) return 1;
  smg_ecc_note_clear(s);

  // the first record after a cut DPC write shows whether the write took effect
  if (G.dpc_either_on) {
    G.dpc_either_on = 0;
    if (D.seen.pc == G.dpc_either) s->pc = G.dpc_either;
  }
  for (int i = 0; i < 4; i++) {
    words[i] = smg_rd32(s, s->pc + 4u * (uint32_t)i);
    nwords++;
    if (words[i] >> 31) break;
  }

  if (G.alt_left > 0 && --G.alt_left == 0) s->watch_alt_on = 0;
  s->watch = G.watch;
  if (G.alt_left > 0) {
    s->watch_alt = G.watch_alt;
    s->watch_alt_on = 1;
  }
  int bp_now = bp_hit(G.bp, G.bpctrl, s->pc) && !G.skip_bp;
  int bp_old = G.alt_left > 0 && bp_hit(G.bp_alt, G.bpctrl_alt, s->pc) && !G.skip_bp;

  if (D.seen.kind == SMG_REC_HALT) {
    int reason = R_NONE, alt = R_NONE;
    if (D.seen.pc != s->pc) {
      report("halt at a PC other than the next line", NULL, words, nwords);
      D.mismatches++;
      return 1;
    }
    if (G.halted) {
      report("halt while already halted", NULL, words, nwords);
      D.mismatches++;
      return 1;
    }
    if (s->halted)
      reason = R_DOUBLE;
    else if (G.expect)
      reason = G.expect, alt = G.expect_alt;
    else if (G.first && G.halt_on_reset)
      reason = R_RESET;
    else if (bp_now || bp_old)
      reason = R_BREAK;
    else if (G.halt_req)
      reason = R_REQ;
    if (G.halt_req && reason != R_REQ && !alt) alt = R_REQ;
    // a halt already under way when dbg_rst_ni fell may still be taken; the reset ends it
    if (reason == R_NONE && G.in_reset) reason = R_REQ;
    if (reason == R_NONE) {
      report("halt with no request, step, breakpoint or watchpoint due", NULL, words, nwords);
      D.mismatches++;
      return 1;
    }
    G.halted = 1;
    G.reason = reason;
    G.reason_alt = alt;
    G.dlevel = (s->sr[SMG_SR_STATUS] >> 8) & 0xFFu;
    G.halt_req = 0;
    G.step = 0;
    G.skip_bp = 0;
    G.expect = R_NONE;
    G.expect_alt = R_NONE;
    G.expect_either = 0;
    G.first = 0;

    // a debug halt ends a wait in IDLE; the core resumes at DPC
    s->idle = 0;
    return 0;
  }

  if (G.halted && G.in_reset) {
    G.halted = 0;
    G.skip_bp = 1;
  }
  if (G.halted) {
    report("record while the core is halted for debug", NULL, words, nwords);
    D.mismatches++;
    return 1;
  }
  if (G.expect && !G.expect_either) {
    static const char *why[] = {"", "request", "step", "breakpoint", "watchpoint", "double fault", "reset"};
    static char msg_halt[128];
    snprintf(msg_halt, sizeof(msg_halt), "expected a halt (reason %s) before this record", why[G.expect]);
    report(msg_halt, NULL, words, nwords);
    D.mismatches++;
    return 1;
  }
  G.expect = R_NONE;
  G.expect_alt = R_NONE;
  G.expect_either = 0;
  if (G.first && G.halt_on_reset) {
    report("expected a halt on reset before the first line", NULL, words, nwords);
    D.mismatches++;
    return 1;
  }
  G.first = 0;
  if (D.seen.kind != SMG_REC_INTERRUPT) {
    if (bp_now && !bp_old && G.alt_left == 0) {
      report("breakpoint not taken before this line", NULL, words, nwords);
      D.mismatches++;
      return 1;
    }
    G.skip_bp = 0;
  }

  if (D.seen.kind == SMG_REC_INTERRUPT) {
    int level;
    uint32_t vector;
    int ok = smg_irq_check(s, D.seen.irq_src & 63, &level, &vector);
    const char *why = !ok ? "interrupt does not qualify under the committed state"
                      : level != D.seen.irq_level ? "interrupt level is not the source priority"
                      : D.seen.pc != s->pc        ? "return PC is not the next line"
                      : D.seen.next_pc != vector  ? "vector differs"
                                                  : NULL;
    if (why) {
      memset(&exp, 0, sizeof(exp));
      exp.kind = SMG_REC_INTERRUPT;
      exp.pc = s->pc;
      exp.next_pc = vector;
      exp.irq_src = D.seen.irq_src;
      exp.irq_level = level;
      report(why, &exp, words, nwords);
      D.mismatches++;
      return 1;
    }
    smg_irq_enter(s, D.seen.irq_src & 63, level);
    if (G.step) {
      G.step = 0;
      G.expect = R_STEP;
    }
    return 0;
  }

  if (s->idle) {
    report("line committed while the core waits in IDLE", NULL, words, nwords);
    D.mismatches++;
    return 1;
  }
  if (s->halted) {
    report("line committed after a double fault", NULL, words, nwords);
    D.mismatches++;
    return 1;
  }
  if (D.seen.pc != s->pc) {
    memset(&exp, 0, sizeof(exp));
    exp.kind = D.seen.kind;
    exp.pc = s->pc;
    report("line PC differs", &exp, words, nwords);
    D.mismatches++;
    return 1;
  }

  uint32_t pc = s->pc;
  smg_step(s, &D.seen, &exp, &info);
  for (int k = 0; k < info.nacc; k++) recent_access[recent_next++ % RECENT_ACCESSES] = info.acc[k].addr;
  if (exp.kind == SMG_REC_COMMIT) known_from(&exp);
  int bad = smg_compare(&exp, &D.seen, msg, sizeof(msg));
  if (!bad) bad = bus_match(info.bus, info.nbus, D.seen.cycle - BUS_RECORD_LAG, msg, sizeof(msg));
  D.dc_hits += info.dc_hits;
  D.dc_misses += info.dc_misses;
  D.dc_stale += info.dc_stale;
  if (!bad && s->fetch_undefined) {
    snprintf(msg, sizeof(msg),
             "fetch of external word %08x, which a store changed after the last cache invalidate "
             "(undefined)",
             s->fetch_undefined_addr);
    bad = 1;
  }
  if (!bad && s->ecc.why[0]) {
    snprintf(msg, sizeof(msg), "%s", s->ecc.why);
    bad = 1;
  }
  if (bad) {
    report(msg, &exp, info.words, info.count);
    D.mismatches++;
  }
  if (exp.kind == SMG_REC_COMMIT && exp.next_pc == pc && info.count == 1 &&
      (info.words[0] & 0x7FFFFFFFu) == 0x01000000u) {
    D.done = smg_rd32(s, SMG_RESULT_ADDR) == SMG_PASS_WORD ? 1 : 2;
    finish_check();
  }
  if (s->halted) D.done = 2;

  // halts due after this record
  if (s->halted) {
    G.expect = R_DOUBLE;
    if (G.step) G.expect_alt = R_STEP;
  } else if (G.step) {
    G.expect = R_STEP;
    if (exp.kind == SMG_REC_COMMIT && info.watch_halt) G.expect_alt = R_WATCH;
  } else if (exp.kind == SMG_REC_COMMIT && info.watch_halt) {
    G.expect = R_WATCH;
    G.expect_either = info.watch_halt_either;
  } else if (exp.kind == SMG_REC_COMMIT && info.watch_halt_either) {
    G.expect = R_WATCH;
    G.expect_either = 1;
  }
  G.step = 0;
  return bad;
}

int smg_dpi_done(void) { return D.done; }

int smg_dpi_result(const char *key, double *value) {
  if (!D.st) return 1;
  if (!strcmp(key, "lines"))
    *value = (double)D.st->lines;
  else if (!strcmp(key, "instrs"))
    *value = (double)D.st->instrs;
  else if (!strcmp(key, "mismatches"))
    *value = (double)D.mismatches;
  else if (!strcmp(key, "fma_ops"))
    *value = (double)D.st->fma_ops;
  else if (!strcmp(key, "hfma_ops"))
    *value = (double)D.st->hfma_ops;
  else if (!strcmp(key, "mac_ops"))
    *value = (double)D.st->mac_ops;
  else if (!strcmp(key, "dc_hits"))
    *value = (double)D.dc_hits;
  else if (!strcmp(key, "dc_misses"))
    *value = (double)D.dc_misses;
  else if (!strcmp(key, "dc_stale"))
    *value = (double)D.dc_stale;
  else if (!strcmp(key, "bus_checked"))
    *value = (double)D.bus_checked;
  else if (!strcmp(key, "useful_ops") && D.kind != T_RANDOM)
    *value = (double)D.kern.useful_ops;
  else if (!strcmp(key, "peak_per_cycle") && D.kind != T_RANDOM)
    *value = D.kern.peak_per_cycle;
  else if (!strcmp(key, "target") && D.kind != T_RANDOM)
    *value = D.kern.target;
  else if (!strcmp(key, "fir_max_rel_err") && D.kind == T_FIR_FP32 && D.checked)
    *value = D.max_rel_err;
  else if (!strcmp(key, "fir_max_err_lsb") && D.kind == T_FIR_Q15 && D.checked)
    *value = D.max_rel_err;
  else if (!strcmp(key, "fir_bound") && D.kind == T_FIR_FP32 && D.checked)
    *value = D.bound;
  else if (!strcmp(key, "fir_exact_mismatches") && D.kind == T_FIR_Q15 && D.checked)
    *value = D.exact_mismatches;
  else if (!strcmp(key, "fft_rel_err") && D.kind == T_FFT256 && D.checked)
    *value = D.max_rel_err;
  else if (!strcmp(key, "fft_bound") && D.kind == T_FFT256 && D.checked)
    *value = D.bound;
  else if (!strcmp(key, "fft_exact_mismatches") && D.kind == T_FFT256 && D.checked)
    *value = D.exact_mismatches;
  else if (!strcmp(key, "imag_offset") && D.kind == T_FFT256)
    *value = D.kern.imag_offset;
  else if (!strcmp(key, "taps") && D.kind != T_RANDOM)
    *value = D.kern.taps;
  else if (!strcmp(key, "samples") && D.kind != T_RANDOM)
    *value = D.kern.samples;
  else if (!strcmp(key, "x_addr") && D.kind != T_RANDOM)
    *value = D.kern.x_addr;
  else if (!strcmp(key, "h_addr") && D.kind != T_RANDOM)
    *value = D.kern.h_addr;
  else if (!strcmp(key, "y_addr") && D.kind != T_RANDOM)
    *value = D.kern.y_addr;
  else
    return 1;
  return 0;
}

/* debug port */

enum {
  A_CTRL = 0x000,
  A_STATUS = 0x004,
  A_DPC = 0x008,
  A_DLEVEL = 0x00C,
  A_BPADDR0 = 0x010,
  A_BPCTRL = 0x020,
  A_WP0LO = 0x030,
  A_WPCTRL = 0x040,
  A_REGSEL = 0x050,
  A_REGDATA = 0x054,
  A_MEMADDR = 0x060,
  A_MEMDATA = 0x064,
  A_PERF0 = 0x080,
  A_PERF_LAST = 0x0AC
};

/* data-memory bank 3 and the top of the program TCM belong to DMA traffic, which the model does
   not see */
static int dma_owned(uint32_t a) {
  return (a >= 0x00030000u && a < 0x00040000u) || (a >= 0x0008FC00u && a < 0x00090000u);
}

/* register selected by REGSEL; 0 when the model cannot know its value */
static int reg_ref(smg_state_t *s, uint32_t sel, uint32_t **word, uint64_t **acc, int *high) {
  int file = sel_file(sel), index = (int)((sel >> 8) & 0xFFu), b = sel_block(file);
  *word = NULL;
  *acc = NULL;
  *high = 0;
  if (sel_refused(sel, smg_blocks(s))) return 0;
  if (b >= 0 && sel_acc(file)) {
    if (index >= 16) return 0;
    *acc = &s->acc[b][index & 7];
    *high = index >= 8;
    return 1;
  }
  if (b >= 0) {
    if (index >= 64) return 0;
    *word = &s->cb[b][index];
    return 1;
  }
  switch (file) {
    case F_J:
    case F_K:
      if (index >= 32) return 0;
      *word = &s->ag[file - F_J][index];
      return 1;
    case F_BL:
      if (index >= 32) return 0;
      *word = index & 8 ? &s->len[index >> 4][index & 7] : &s->base[index >> 4][index & 7];
      return 1;
    case F_SYS: return !smg_sr_volatile(index);
    default: return 0;
  }
}

static int dbg_mismatch(const char *what, int addr, uint32_t seen, uint32_t want) {
  fprintf(stderr, "MISMATCH test %s seed %d debug port %03x: %s, read %08x, model %08x\n", D.test, D.seed, addr,
          what, seen, want);
  D.mismatches++;
  return 1;
}

void smg_dpi_dbg_reset(void) {
  if (!G.halted) {
    if (G.alt_left == 0) {
      memcpy(G.bp_alt, G.bp, sizeof(G.bp));
      G.bpctrl_alt = G.bpctrl;
      G.watch_alt = G.watch;
    }
    G.alt_left = DBG_ALT_RECORDS;
  }
  memset(G.bp, 0, sizeof(G.bp));
  G.bpctrl = 0;
  memset(&G.watch, 0, sizeof(G.watch));
  G.halt_on_reset = 0;
  G.halt_req = 0;
  G.step = 0;
  G.regsel_known = 0;
  G.memaddr_known = 0;

  // a halted core resumes at DPC
  if (G.halted) G.skip_bp = 1;
  G.halted = 0;

  // a step or watchpoint halt due after a line that has committed may be taken or cancelled
  if (G.expect == R_STEP || G.expect == R_WATCH) G.expect_either = 1;
  G.in_reset = 1;
}

void smg_dpi_dbg_release(void) {
  G.in_reset = 0;
  if (G.halted) G.skip_bp = 1;
  G.halted = 0;

  // no halt of the cleared controls comes after the release
  if (G.expect == R_STEP || G.expect == R_WATCH) {
    G.expect = R_NONE;
    G.expect_alt = R_NONE;
    G.expect_either = 0;
  }
}

void smg_dpi_dbg_dpc_either(unsigned int pc) {
  if (!G.halted) return;
  G.dpc_either = pc;
  G.dpc_either_on = 1;
}

int smg_dpi_dbg_access(int write, int addr, unsigned int wdata, unsigned int rdata, int err, int core_reset,
                       int check) {
  smg_state_t *s = D.st;
  int listed, read_only, needs_core, want_err = -1, bad = 0;
  addr &= 0xFFF;
  if (s) smg_ecc_note_clear(s);
  listed = addr == A_CTRL || addr == A_STATUS || addr == A_DPC || addr == A_DLEVEL ||
           (addr >= A_BPADDR0 && addr <= A_BPCTRL && !(addr & 3)) || (addr >= A_WP0LO && addr <= A_WPCTRL && !(addr & 3)) ||
           addr == A_REGSEL || addr == A_REGDATA || addr == A_MEMADDR || addr == A_MEMDATA ||
           (addr >= A_PERF0 && addr <= A_PERF_LAST && !(addr & 3));
  if (addr > A_BPADDR0 + 12 && addr < A_BPCTRL) listed = 0;
  read_only = addr == A_STATUS || addr == A_DLEVEL || (addr >= A_PERF0 && addr <= A_PERF_LAST);
  needs_core = addr == A_DPC || addr == A_DLEVEL || addr == A_REGDATA || addr == A_MEMDATA ||
               (addr >= A_PERF0 && addr <= A_PERF_LAST) || (addr == A_CTRL && write && (wdata & 7u));

  // the expected PSLVERR, -1 where it cannot be known
  if (!listed || (write && read_only))
    want_err = 1;
  else if (needs_core && core_reset == 1)
    want_err = 1;
  else if (needs_core && core_reset != 0)
    want_err = -1;
  else if ((addr == A_REGDATA || addr == A_MEMDATA) && check && s)
    want_err = G.halted ? 0 : 1;
  else if (addr != A_REGDATA && addr != A_MEMDATA && addr != A_DPC)
    want_err = 0;
  if (addr == A_REGDATA && G.regsel_known && sel_refused(G.regsel, s ? smg_blocks(s) : build_blocks)) want_err = 1;
  if (want_err == 0 && addr == A_MEMDATA && G.memaddr_known) {
    uint32_t a = G.memaddr & ~3u;
    int internal = a - SMG_DMEM_BASE < SMG_DMEM_SIZE || a - SMG_PTCM_BASE < SMG_PTCM_SIZE;
    if (!internal && smg_ext_error(a)) want_err = 1;
    if (s && smg_in_hole(s, a)) want_err = 1;
  }
  // a debug read of a data-memory word through the code
  int ecc_cls = SMG_ECC_CLEAN, ecc_certain = 1;
  uint32_t ecc_data = 0, ecc_alt = 0;
  uint8_t ecc_syn = 0;
  if (!write && want_err == 0 && addr == A_MEMDATA && G.memaddr_known && G.halted && s &&
      G.memaddr - SMG_DMEM_BASE < SMG_DMEM_SIZE) {
    uint64_t m = smg_ecc_mask(s, G.memaddr);
    ecc_cls = smg_ecc_view(m, smg_rd32(s, G.memaddr), smg_ecc_en(s), &ecc_data, &ecc_alt, &ecc_syn);
    ecc_certain = !(m & SMG_FLIP_MAYBE);
    if (ecc_cls == SMG_ECC_UE) want_err = 1;
  }
  if (ecc_cls != SMG_ECC_CLEAN) {
    smg_ecc_event(s, ecc_cls == SMG_ECC_CE, ecc_certain, ecc_cls == SMG_ECC_UE, 1, G.memaddr, ecc_syn);
    if (ecc_cls == SMG_ECC_CE) smg_ecc_row_found(s, G.memaddr);
  }
  if (want_err >= 0 && err != want_err) {
    fprintf(stderr, "MISMATCH test %s seed %d debug port %s %03x: PSLVERR %d, model %d\n", D.test, D.seed,
            write ? "write" : "read", addr, err, want_err);
    D.mismatches++;
    bad = 1;
  }
  // an access of an external word while halted is one transfer of its 4 bytes, and never a refill
  if (addr == A_MEMDATA && check && s && G.halted && G.memaddr_known && core_reset == 0 && smg_is_ext(G.memaddr)) {
    smg_bus_t t = {write, 0, G.memaddr, 2};
    char m[256];
    if (bus_match(&t, 1, 0, m, sizeof(m))) {
      fprintf(stderr, "MISMATCH test %s seed %d debug port %s %08x: %s\n", D.test, D.seed, write ? "write" : "read",
              G.memaddr, m);
      D.mismatches++;
      bad = 1;
    }
  }
  if (err && write && addr == A_MEMDATA && s && G.halted && G.memaddr_known && smg_is_ext(G.memaddr))
    smg_dbg_ext_write(s, G.memaddr, wdata, 1);
  if (err) return bad;

  if (write) {
    uint32_t *word;
    uint64_t *acc;
    int high;
    if (addr == A_CTRL) {
      G.halt_on_reset = (int)((wdata >> 3) & 1u);
      if ((wdata & 1u) && !G.halted) G.halt_req = 1;
      if (G.halted && (wdata & 6u)) {
        G.halted = 0;
        G.skip_bp = 1;
        G.step = (wdata & 4u) != 0;
      }
    } else if (addr >= A_BPADDR0 && addr < A_BPADDR0 + 16) {
      dbg_settings_change();
      G.bp[(addr - A_BPADDR0) / 4] = wdata;
    } else if (addr == A_BPCTRL) {
      dbg_settings_change();
      G.bpctrl = wdata & 0xFu;
    } else if (addr >= A_WP0LO && addr < A_WPCTRL) {
      int n = (addr - A_WP0LO) / 8;
      dbg_settings_change();
      if (addr & 4)
        G.watch.hi[n] = wdata;
      else
        G.watch.lo[n] = wdata;
    } else if (addr == A_WPCTRL) {
      dbg_settings_change();
      G.watch.ctrl = wdata & 0xFFu;
    } else if (addr == A_REGSEL) {
      G.regsel = wdata;
      G.regsel_known = 1;
    } else if (addr == A_MEMADDR) {
      G.memaddr = wdata & ~3u;
      G.memaddr_known = 1;
    } else if (s && G.halted && addr == A_DPC) {
      s->pc = wdata;
    } else if (s && G.halted && addr == A_REGDATA && G.regsel_known) {
      *known_flag(G.regsel) = 1;
      if (sel_file(G.regsel) == F_SYS)
        smg_sr_write(s, (int)((G.regsel >> 8) & 0xFFu), wdata);
      else if (reg_ref(s, G.regsel, &word, &acc, &high) && word)
        *word = wdata;
      else if (acc && high)
        *acc = (*acc & 0xFFFFFFFFull) | ((uint64_t)(wdata & 0xFFu) << 32);
      else if (acc)
        *acc = (*acc & 0xFF00000000ull) | wdata;
    } else if (s && G.halted && addr == A_MEMDATA && G.memaddr_known) {
      if (smg_is_ext(G.memaddr))
        smg_dbg_ext_write(s, G.memaddr, wdata, 0);
      else
        smg_wr32(s, G.memaddr, wdata);
    }
    return bad;
  }

  // reads
  switch (addr) {
    case A_CTRL:
      if ((rdata & 0xFu) != ((uint32_t)G.halt_on_reset << 3)) bad |= dbg_mismatch("DCTRL", addr, rdata, (uint32_t)G.halt_on_reset << 3);
      break;
    case A_STATUS:
      if (!(rdata & 1u) && (rdata & 0xEu)) bad |= dbg_mismatch("DSTATUS reason while running", addr, rdata, 0);
      if (check && s && G.halted && (rdata & 1u) && ((rdata >> 1) & 7u) != (uint32_t)G.reason &&
          ((rdata >> 1) & 7u) != (uint32_t)G.reason_alt)
        bad |= dbg_mismatch("DSTATUS halt reason", addr, rdata, 1u | ((uint32_t)G.reason << 1));
      break;
    case A_DPC:
      if (check && s && G.halted && rdata != s->pc) bad |= dbg_mismatch("DPC", addr, rdata, s->pc);
      break;
    case A_DLEVEL:
      if (check && s && G.halted && (rdata & 0xFFu) != G.dlevel) bad |= dbg_mismatch("DLEVEL", addr, rdata, G.dlevel);
      break;
    case A_BPCTRL:
      if ((rdata & 0xFu) != G.bpctrl) bad |= dbg_mismatch("BPCTRL", addr, rdata, G.bpctrl);
      break;
    case A_WPCTRL:
      if ((rdata & 0xFFu) != G.watch.ctrl) bad |= dbg_mismatch("WPCTRL", addr, rdata, G.watch.ctrl);
      break;
    case A_REGSEL:
      if (G.regsel_known && (rdata & 0xFF0Fu) != (G.regsel & 0xFF0Fu))
        bad |= dbg_mismatch("REGSEL", addr, rdata, G.regsel & 0xFF0Fu);
      break;
    case A_MEMADDR:
      if (G.memaddr_known && rdata != G.memaddr) bad |= dbg_mismatch("MEMADDR", addr, rdata, G.memaddr);
      break;
    case A_REGDATA:
      if (check && s && G.halted && G.regsel_known) {
        uint32_t *word;
        uint64_t *acc;
        int high;
        if (sel_file(G.regsel) == F_SYS && ((G.regsel >> 8) & 0xFFu) == SMG_SR_ECCSTAT) {
          if (smg_ecc_stat_check(s, rdata)) bad |= dbg_mismatch(s->ecc.why, addr, rdata, rdata);
          s->ecc.stat_read = 1;
          s->ecc.stat_value = rdata;
          break;
        }
        if (sel_file(G.regsel) == F_SYS && ((G.regsel >> 8) & 0xFFu) == SMG_SR_ECCADDR) {
          if (smg_ecc_addr_check(s, rdata)) bad |= dbg_mismatch(s->ecc.why, addr, rdata, s->ecc.addr);
          break;
        }
        if (!reg_ref(s, G.regsel, &word, &acc, &high) || !*known_flag(G.regsel)) break;
        if (sel_file(G.regsel) == F_SYS) {
          uint32_t want = smg_sr_read(s, (int)((G.regsel >> 8) & 0xFFu));

          if (rdata != want) bad |= dbg_mismatch("system register", addr, rdata, want);
        } else if (word) {
          if (rdata != *word) bad |= dbg_mismatch("register", addr, rdata, *word);
        } else if (high) {
          if ((rdata & 0xFFu) != (uint32_t)((*acc >> 32) & 0xFFu))
            bad |= dbg_mismatch("accumulator bits 39:32", addr, rdata, (uint32_t)((*acc >> 32) & 0xFFu));
        } else if (rdata != (uint32_t)*acc) {
          bad |= dbg_mismatch("accumulator bits 31:0", addr, rdata, (uint32_t)*acc);
        }
      }
      break;
    case A_MEMDATA:
      if (check && s && G.halted && G.memaddr_known && !dma_owned(G.memaddr)) {
        uint32_t want = smg_rd32(s, G.memaddr);
        if (G.memaddr - SMG_DMEM_BASE < SMG_DMEM_SIZE) want = rdata == ecc_alt ? ecc_alt : ecc_data;
        if (rdata != want) bad |= dbg_mismatch("memory word", addr, rdata, want);
      }
      break;
    default:
      if (addr >= A_BPADDR0 && addr < A_BPADDR0 + 16 && rdata != G.bp[(addr - A_BPADDR0) / 4])
        bad |= dbg_mismatch("BPADDR", addr, rdata, G.bp[(addr - A_BPADDR0) / 4]);
      if (addr >= A_WP0LO && addr < A_WPCTRL) {
        int n = (addr - A_WP0LO) / 8;
        uint32_t want = addr & 4 ? G.watch.hi[n] : G.watch.lo[n];
        if (rdata != want) bad |= dbg_mismatch("watchpoint range", addr, rdata, want);
      }
      break;
  }
  return bad;
}

/* data-memory code */

unsigned int smg_dpi_ecc_encode(unsigned int data) { return smg_ecc_encode(data); }

void smg_dpi_ecc_flip(unsigned int addr, int bit, int sure) {
  if (!D.st) return;
  smg_ecc_flip(D.st, addr, bit);
  if (!sure) smg_ecc_row_found(D.st, addr);
}

int smg_dpi_ecc_note(int *quiet, int *cleared) {
  if (!D.st) return 0;
  *quiet = D.st->ecc.note_quiet;
  *cleared = D.st->ecc.note_clr;
  return D.st->ecc.note_rep;
}

int smg_dpi_ecc_stat_read(unsigned int *value) {
  if (!D.st || !D.st->ecc.stat_read) return 0;
  *value = D.st->ecc.stat_value;
  return 1;
}

unsigned long long smg_dpi_ecc_mask(unsigned int addr) { return D.st ? smg_ecc_mask(D.st, addr) : 0; }

void smg_dpi_ecc_written(unsigned int addr) {
  if (D.st) smg_ecc_clear(D.st, addr);
}

int smg_dpi_ecc_view(unsigned int addr, int en, unsigned int value, unsigned int *data, unsigned int *alt, int *syn,
                     int *certain) {
  uint8_t sy = 0;
  uint64_t m = D.st ? smg_ecc_mask(D.st, addr) : 0;
  int cls = smg_ecc_view(m, value, en, data, alt, &sy);
  *syn = sy;
  *certain = !(m & SMG_FLIP_MAYBE);
  return cls;
}

int smg_dpi_ecc_ctl(void) { return D.st ? (int)D.st->sr[SMG_SR_ECCCTL] : (int)SMG_ECCCTL_RESET; }

int smg_dpi_ecc_inits(void) { return D.st ? D.st->ecc.inits : 0; }

int smg_dpi_ecc_dma_issue(int ce, int ue) {
  if (!D.st) return 0;
  smg_ecc_t *e = &D.st->ecc;
  e->pend_ce += (uint32_t)ce;
  e->pend_ue += (uint32_t)ue;
  if ((ce || ue) && e->ce_lo == 0 && e->ue_lo == 0) e->addr_known = 0;
  return e->epoch;
}

void smg_dpi_ecc_dma_done(int epoch, int pend_ce, int pend_ue, int ce, int ce_certain, int ue, unsigned int row) {
  if (!D.st) return;
  smg_ecc_t *e = &D.st->ecc;
  e->pend_ce -= (uint32_t)pend_ce > e->pend_ce ? e->pend_ce : (uint32_t)pend_ce;
  e->pend_ue -= (uint32_t)pend_ue > e->pend_ue ? e->pend_ue : (uint32_t)pend_ue;
  int same = epoch == e->epoch;
  int was_set = e->ce_lo > 0 || e->ue_lo > 0;
  int rep = e->note_rep, quiet = e->note_quiet, seen = e->note_seen;

  // a DMA beat is reported at no cycle the testbench knows, so it leaves the notes of lines alone
  smg_ecc_event(D.st, ce, ce_certain && same, ue, same, 0, 0);
  e->note_rep = rep;
  e->note_quiet = quiet;
  e->note_seen = seen;
  if ((ce || ue) && !was_set) e->addr_known = 0;
  if (ce) smg_ecc_row_found(D.st, row);
}

int smg_dpi_ecc_stat_check(unsigned int value) {
  if (!D.st || !smg_ecc_stat_check(D.st, value)) return 0;
  fprintf(stderr, "MISMATCH test %s seed %d: %s\n", D.test, D.seed, D.st->ecc.why);
  return 1;
}

/* words that quarter loads will read into Z or W, found by running a copy of the model on from
   the committed state. The copy takes no interrupts, so the list is only a likely one. */
#define AHEAD_LINES_MAX 4096
#define AHEAD_WORDS_MAX 64

static uint32_t ahead_word[AHEAD_WORDS_MAX];
static int ahead_words;

static int ahead_listed(uint32_t a) {
  for (int i = 0; i < ahead_words; i++)
    if (ahead_word[i] == a) return 1;
  return 0;
}

int smg_dpi_ahead_quarter(int lines) {
  static smg_state_t *look;
  static struct {
    uint32_t addr;
    uint32_t bytes;
  } stores[2 * AHEAD_LINES_MAX];
  int nstores = 0;
  ahead_words = 0;
  if (!D.st || build_blocks != 4) return 0;
  if (!look) look = (smg_state_t *)calloc(1, sizeof(smg_state_t));
  smg_copy(look, D.st);
  if (lines > AHEAD_LINES_MAX) lines = AHEAD_LINES_MAX;

  for (int n = 0; n < lines && ahead_words < AHEAD_WORDS_MAX; n++) {
    smg_rec_t rec;
    smg_info_t info;
    uint32_t pc = look->pc;
    int mem = 0;
    if (look->idle || look->halted) break;
    if (smg_step(look, NULL, &rec, &info) != SMG_REC_COMMIT) continue;
    if (rec.next_pc == pc && info.count == 1 && (info.words[0] & 0x7FFFFFFFu) == 0x01000000u) break;
    for (int i = 0; i < info.count; i++)
      if (((info.words[i] >> 28) & 7u) == 5u) mem++;
    if (mem != info.nacc) continue;

    /* the line's accesses are in the order of its memory instructions */
    mem = 0;
    for (int i = 0; i < info.count && ahead_words < AHEAD_WORDS_MAX; i++) {
      uint32_t w = info.words[i];
      uint32_t first;
      if (((w >> 28) & 7u) != 5u) continue;
      first = info.acc[mem].addr & ~3u;
      if (info.acc[mem].store) {
        stores[nstores].addr = first;
        stores[nstores].bytes = info.acc[mem].bytes;
        nstores++;
      } else if (((w >> 21) & 7u) == SMG_RT_QUARTER && !((w >> 20) & 1u) && !info.acc[mem].ext &&
                 first - SMG_DMEM_BASE < SMG_DMEM_SIZE) {
        for (uint32_t off = info.acc[mem].bytes / 2; off < info.acc[mem].bytes; off += 4) {
          uint32_t a = first + off;
          int written = 0;
          for (int k = 0; k < nstores && !written; k++) written = a - stores[k].addr < stores[k].bytes;
          if (!written && !ahead_listed(a) && ahead_words < AHEAD_WORDS_MAX) ahead_word[ahead_words++] = a;
        }
      }
      mem++;
    }
  }
  return ahead_words;
}

unsigned int smg_dpi_ahead_word(int k) { return k >= 0 && k < ahead_words ? ahead_word[k] : 0; }
