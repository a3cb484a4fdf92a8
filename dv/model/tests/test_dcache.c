#include <stdio.h>
#include <string.h>

#include "smg_dpi.h"
#include "smg_gen.h"

static int passed, failed;

#define CHECK(name, cond)                                   \
  do {                                                      \
    if (cond) {                                             \
      passed++;                                             \
    } else {                                                \
      failed++;                                             \
      printf("FAIL %s (%s:%d)\n", name, __FILE__, __LINE__); \
    }                                                       \
  } while (0)

/* one line at a time from the main slot, with pointers set directly */

static smg_state_t S;
static smg_rec_t R;
static smg_info_t I;

static void build(int en, uint32_t sets) {
  smg_set_blocks(&S, 2);
  smg_set_dcache(&S, en, sets, SMG_DEVICE_BASE);
  smg_reset(&S, SMG_BOOT_PC, 1, 1);
}

static int line(int n, const uint32_t *w) {
  S.pc = SMG_MAIN_PC;
  S.sr[SMG_SR_STATUS] &= ~SMG_STATUS_EXC;
  for (int i = 0; i < n; i++) smg_wr32(&S, SMG_MAIN_PC + 4u * (uint32_t)i, w[i] | (i == n - 1 ? 0x80000000u : 0u));
  return smg_step(&S, NULL, &R, &I);
}

static int line1(uint32_t a) { return line(1, &a); }

static int line2(uint32_t a, uint32_t b) {
  uint32_t w[2] = {a, b};
  return line(2, w);
}

static void ptrs(uint32_t j, uint32_t k) {
  S.ag[0][1] = j;
  S.ag[1][1] = k;
}

static uint32_t ld(int unit, int words) { return smg_e_ld(unit, words, unit ? SMG_RT_Y : SMG_RT_X, 8, 1, SMG_AM_OFF, 0); }
static uint32_t st(int unit, int words) { return smg_e_st(unit, words, unit ? SMG_RT_Y : SMG_RT_X, 16, 1, SMG_AM_OFF, 0); }

static void dcctl(uint32_t v) {
  S.ag[0][2] = v;
  line1(smg_e_mts(SMG_SR_DCCTL, 2));
}

static uint32_t mfs(int sysreg) {
  line1(smg_e_mfs(3, sysreg));
  return S.ag[0][3];
}

static uint32_t set_of(uint32_t a) { return (a / 32u) & (S.dcache_sets - 1u); }

static int bus_is(int k, int write, uint32_t addr, int size) {
  return k < I.nbus && I.bus[k].write == write && I.bus[k].addr == addr && I.bus[k].size == size;
}

static int holds(uint32_t a, int way) { return smg_dcache_way(&S, a) == way; }

/* addresses: three lines of one set, and one of another */
#define A 0x40000100u
#define B (A + 256u * 32u)
#define C (A + 2u * 256u * 32u)
#define E (A + 32u)
#define DEV 0x90000040u

static void test_reset_and_registers(void) {
  build(1, 256);
  CHECK("CORE_ID bit 3 with the cache", (mfs(SMG_SR_CORE_ID) & SMG_CORE_ID_DCACHE) != 0);
  CHECK("DCCTL resets to 0", mfs(SMG_SR_DCCTL) == 0);
  CHECK("DC_REFILL resets to 0", mfs(SMG_SR_DC_REFILL) == 0);
  dcctl(SMG_DCCTL_EN | SMG_DCCTL_INV | 0xF0u);
  CHECK("MTS of DCCTL recorded with INV as 0", R.nwr == 1 && R.wr[0].file == SMG_RF_SYS &&
                                                 R.wr[0].index == SMG_SR_DCCTL && R.wr[0].data[0] == SMG_DCCTL_EN);
  CHECK("DCCTL reads EN alone", mfs(SMG_SR_DCCTL) == SMG_DCCTL_EN);
  CHECK("DC_REFILL is not volatile", !smg_sr_volatile(SMG_SR_DC_REFILL));

  build(0, 256);
  CHECK("CORE_ID bit 3 clear without the cache", (mfs(SMG_SR_CORE_ID) & SMG_CORE_ID_DCACHE) == 0);
  dcctl(SMG_DCCTL_EN);
  CHECK("without the cache an MTS of DCCTL writes nothing", R.kind == SMG_REC_COMMIT && R.nwr == 0);
  CHECK("without the cache DCCTL reads 0", mfs(SMG_SR_DCCTL) == 0);
}

static void test_en_clear(void) {
  build(1, 256);
  ptrs(A + 4u, 0);
  line1(ld(0, 2));
  CHECK("EN clear: a cacheable load is one read of its bytes", I.nbus == 1 && bus_is(0, 0, A + 4u, 4));
  CHECK("EN clear: nothing filled", smg_dcache_way(&S, A) < 0 && I.dc_misses == 0);
  ptrs(A, E);
  CHECK("EN clear: two cacheable loads fault on port 1",
        line2(ld(0, 1), ld(1, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_ACCESS && R.detail == 1 &&
            R.fault_addr == E && I.nbus == 0);
}

static void test_hits_misses_victims(void) {
  build(1, 256);
  dcctl(SMG_DCCTL_EN);

  // first load of A misses and fills way 0
  ptrs(A + 8u, 0);
  line1(ld(0, 1));
  CHECK("miss: one line-aligned read of 32 bytes", I.nbus == 1 && bus_is(0, 0, A, 5) && I.bus[0].refill);
  CHECK("miss: fills way 0 and makes it most recent", holds(A, 0) && S.dc.lru[set_of(A)] == 1);
  CHECK("miss: loads the memory word", S.cb[0][8] == smg_rd32(&S, A + 8u));
  CHECK("miss: DC_REFILL counts it", mfs(SMG_SR_DC_REFILL) == 1);

  // hit: no transfer
  ptrs(A + 28u, 0);
  line1(ld(0, 1));
  CHECK("hit: no transfer", I.nbus == 0 && I.dc_hits == 1 && S.cb[0][8] == smg_rd32(&S, A + 28u));

  // B fills way 1, then A hits and C evicts B
  ptrs(B, 0);
  line1(ld(0, 8));
  CHECK("second line of the set fills way 1", holds(B, 1) && holds(A, 0) && S.dc.lru[set_of(A)] == 0);
  ptrs(A, 0);
  line1(ld(0, 1));
  CHECK("a hit on way 0 makes way 1 least recent", S.dc.lru[set_of(A)] == 1 && I.nbus == 0);
  ptrs(C, 0);
  line1(ld(0, 4));
  CHECK("third line evicts the least recent way", holds(C, 1) && smg_dcache_way(&S, B) < 0 && holds(A, 0) &&
                                                      bus_is(0, 0, C, 5) && S.dc.lru[set_of(A)] == 0);
  ptrs(B, 0);
  line1(ld(0, 1));
  CHECK("B again evicts A", holds(B, 0) && holds(C, 1) && smg_dcache_way(&S, A) < 0);
  CHECK("DC_REFILL counts four refills", mfs(SMG_SR_DC_REFILL) == 4);
}

static void test_stores(void) {
  build(1, 256);
  dcctl(SMG_DCCTL_EN);
  ptrs(A, B);
  line2(ld(0, 1), ld(1, 1));
  CHECK("two lines of one set fill both ways, port 0 first", I.nbus == 2 && bus_is(0, 0, A, 5) && bus_is(1, 0, B, 5) &&
                                                                holds(A, 0) && holds(B, 1) && I.dc_stale == 1);
  CHECK("way 0 least recent after port 1's fill", S.dc.lru[set_of(A)] == 0);

  // store hit: written through, the way becomes most recent
  S.cb[0][16] = 0x11223344u;
  S.cb[0][17] = 0x55667788u;
  ptrs(A + 8u, 0);
  line1(st(0, 2));
  CHECK("store hit: one write of its bytes", I.nbus == 1 && bus_is(0, 1, A + 8u, 3));
  CHECK("store hit: line kept and most recent", holds(A, 0) && S.dc.lru[set_of(A)] == 1);
  CHECK("store hit: memory written", smg_rd32(&S, A + 12u) == 0x55667788u);
  ptrs(A + 8u, 0);
  line1(ld(0, 2));
  CHECK("load after the store hits the new data", I.nbus == 0 && S.cb[0][9] == 0x55667788u);

  // store miss allocates nothing
  ptrs(C + 4u, 0);
  line1(st(0, 1));
  CHECK("store miss: a write and no fill", I.nbus == 1 && bus_is(0, 1, C + 4u, 2) && smg_dcache_way(&S, C) < 0 &&
                                              holds(A, 0) && holds(B, 1));

  // a load and a store of one line: the refill first, then the store
  ptrs(E, E + 16u);
  line2(ld(0, 1), st(1, 4));
  CHECK("load miss and store of one line: refill then write", I.nbus == 2 && bus_is(0, 0, E, 5) &&
                                                                   bus_is(1, 1, E + 16u, 4) && holds(E, 0));
  CHECK("the load reads memory before the line's store", S.cb[0][8] == smg_rd32(&S, E) && R.kind == SMG_REC_COMMIT);

  // the store of port 0 still goes after port 1's refill
  ptrs(DEV, C);
  line2(st(0, 1), ld(1, 1));
  CHECK("refill of port 1 before the device store of port 0", I.nbus == 2 && bus_is(0, 0, C, 5) &&
                                                                   bus_is(1, 1, DEV, 2));
}

static void test_side_effects(void) {
  build(1, 256);
  dcctl(SMG_DCCTL_EN);

  ptrs(DEV, 0);
  line1(ld(0, 8));
  CHECK("device load: one read, nothing filled", I.nbus == 1 && bus_is(0, 0, DEV, 5) && smg_dcache_way(&S, DEV) < 0);
  ptrs(A, DEV);
  CHECK("cached load beside a device load is legal", line2(ld(0, 1), ld(1, 1)) == SMG_REC_COMMIT && I.nbus == 2 &&
                                                           bus_is(0, 0, A, 5) && bus_is(1, 0, DEV, 2));
  ptrs(A, B);
  CHECK("two cached loads are legal", line2(ld(0, 1), ld(1, 1)) == SMG_REC_COMMIT);
  ptrs(A, DEV);
  CHECK("cached store and device load fault before either",
        line2(st(0, 1), ld(1, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_ACCESS && R.detail == 1 &&
            R.fault_addr == DEV && I.nbus == 0);
  ptrs(A, B);
  CHECK("two cached stores fault", line2(st(0, 1), st(1, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_ACCESS);
}

static void test_shared_and_errors(void) {
  build(1, 256);
  dcctl(SMG_DCCTL_EN);

  // both ports miss on one line: one refill
  ptrs(A, A + 16u);
  line2(ld(0, 1), ld(1, 2));
  CHECK("both ports on one missing line: one refill", I.nbus == 1 && bus_is(0, 0, A, 5) && I.dc_misses == 1);
  CHECK("one shared refill counts once", mfs(SMG_SR_DC_REFILL) == 1);

  // refill errors in the cacheable error region, port 0 and then port 1
  uint32_t bad = SMG_CERR_LO + 0x40u;
  ptrs(bad + 4u, B);
  CHECK("refill error on port 0 faults with cause AXI",
        line2(ld(0, 1), ld(1, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_AXI && R.detail == 0 &&
            R.fault_addr == bad + 4u && I.nbus == 1 && bus_is(0, 0, bad, 5));
  CHECK("no fill from an error and port 1 never refilled", smg_dcache_way(&S, bad) < 0 && smg_dcache_way(&S, B) < 0);
  ptrs(B, bad);
  CHECK("refill error on port 1 after port 0's fill",
        line2(ld(0, 1), ld(1, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_AXI && R.detail == 1 &&
            R.fault_addr == bad && I.nbus == 2 && smg_dcache_way(&S, B) >= 0);
  CHECK("refills with errors are counted", mfs(SMG_SR_DC_REFILL) == 4);

  // a store error invalidates a present line; the line is put there by hand, as no fill can be
  S.dc.valid[set_of(bad)][1] = 1;
  S.dc.line[set_of(bad)][1] = bad / 32u;
  uint8_t lru = S.dc.lru[set_of(bad)];
  ptrs(bad, 0);
  CHECK("store error faults", line1(st(0, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_AXI && bus_is(0, 1, bad, 2));
  CHECK("store error invalidates the line and leaves the LRU bit",
        smg_dcache_way(&S, bad) < 0 && S.dc.lru[set_of(bad)] == lru);

  // device errors keep the old region
  ptrs(SMG_ERR_LO + 8u, 0);
  CHECK("device error region", line1(ld(0, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_AXI && bus_is(0, 0, SMG_ERR_LO + 8u, 2));
}

static void test_counter_in_line(void) {
  build(1, 256);
  dcctl(SMG_DCCTL_EN);
  ptrs(A, 0);
  line2(ld(0, 1), smg_e_mfs(3, SMG_SR_DC_REFILL));
  CHECK("an MFS of DC_REFILL sees its own line's refill", S.ag[0][3] == 1);
  S.ag[0][2] = 100;
  ptrs(B, 0);
  line2(ld(0, 1), smg_e_mts(SMG_SR_DC_REFILL, 2));
  CHECK("a write in the refill's line sets the count", mfs(SMG_SR_DC_REFILL) == 100);
}

static void test_maintenance(void) {
  build(1, 256);
  dcctl(SMG_DCCTL_EN);
  ptrs(A, B);
  line2(ld(0, 1), ld(1, 1));
  uint8_t lru = S.dc.lru[set_of(A)];
  dcctl(SMG_DCCTL_EN);
  CHECK("EN written again while set keeps the lines", holds(A, 0) && holds(B, 1));
  dcctl(SMG_DCCTL_EN | SMG_DCCTL_INV);
  CHECK("INV clears every valid bit and leaves LRU", smg_dcache_way(&S, A) < 0 && smg_dcache_way(&S, B) < 0 &&
                                                         S.dc.lru[set_of(A)] == lru);

  // a line's own load comes before its MTS
  ptrs(A, 0);
  S.ag[0][2] = SMG_DCCTL_EN | SMG_DCCTL_INV;
  line2(ld(0, 1), smg_e_mts(SMG_SR_DCCTL, 2));
  CHECK("the line's refill, then its INV", I.nbus == 1 && smg_dcache_way(&S, A) < 0);

  // EN cleared and set again invalidates
  ptrs(A, 0);
  line1(ld(0, 1));
  dcctl(0);
  CHECK("EN clear keeps the lines", holds(A, 0));
  ptrs(A, 0);
  line1(st(0, 1));
  CHECK("a store with EN clear touches nothing", I.nbus == 1 && holds(A, 0));
  dcctl(SMG_DCCTL_EN);
  CHECK("setting EN invalidates", smg_dcache_way(&S, A) < 0);

  // debug access: a write updates a present line, a read never fills
  ptrs(A, B);
  line2(ld(0, 1), ld(1, 1));
  smg_dbg_ext_write(&S, A + 4u, 0xCAFE0001u);
  CHECK("debug write of a present line keeps it and makes it most recent",
        holds(A, 0) && S.dc.lru[set_of(A)] == 1 && smg_rd32(&S, A + 4u) == 0xCAFE0001u);
  smg_dbg_ext_write(&S, C, 0xCAFE0002u);
  CHECK("debug write of a missing line fills nothing", smg_dcache_way(&S, C) < 0);
  ptrs(A + 4u, 0);
  line1(ld(0, 1));
  CHECK("load after the debug write hits its value", I.nbus == 0 && S.cb[0][8] == 0xCAFE0001u);

  // core reset
  smg_reset(&S, SMG_BOOT_PC, 1, 1);
  CHECK("core reset clears valid and LRU bits and EN",
        smg_dcache_way(&S, A) < 0 && S.dc.lru[set_of(A)] == 0 && !(S.sr[SMG_SR_DCCTL] & SMG_DCCTL_EN));
  CHECK("core reset keeps the build", S.dcache_en && S.dcache_sets == 256);
}

static void test_same_set_one_line(void) {
  build(1, 256);
  dcctl(SMG_DCCTL_EN);
  ptrs(A, 0);
  line1(ld(0, 1));
  ptrs(B, 0);
  line1(ld(0, 1));
  ptrs(A, 0);
  line1(ld(0, 1));

  // A in way 0 is most recent; B in way 1 is the victim of C on port 1, and port 0 hits B
  ptrs(B, C);
  line2(ld(0, 1), ld(1, 1));
  CHECK("port 0 hits the way that port 1's refill takes", I.nbus == 1 && bus_is(0, 0, C, 5) && holds(C, 1) &&
                                                               holds(A, 0) && I.dc_hits == 1);
  CHECK("the hit makes its way most recent at commit", S.dc.lru[set_of(A)] == 0);

  // port 1 looked up before port 0's refill of its set, and misses on the re-read
  ptrs(B, A);
  line2(ld(0, 1), ld(1, 1));
  CHECK("a stale lookup of port 1 re-reads and refills", I.nbus == 2 && bus_is(0, 0, B, 5) && bus_is(1, 0, A, 5) &&
                                                              holds(B, 0) && holds(A, 1) && I.dc_stale == 1);
}

static void test_sets(void) {
  build(1, 128);
  dcctl(SMG_DCCTL_EN);
  ptrs(A, 0);
  line1(ld(0, 1));
  ptrs(A + 128u * 32u, 0);
  line1(ld(0, 1));
  CHECK("128 sets: the set index wraps at 4 KB", holds(A, 0) && holds(A + 128u * 32u, 1));
  ptrs(A + 256u * 32u, 0);
  line1(ld(0, 1));
  CHECK("128 sets: a third line of the set evicts", smg_dcache_way(&S, A) < 0);
}

/* the DPI checks the transfers of each record in order */
static void test_dpi_bus(void) {
  smg_dpi_blocks(2);
  smg_dpi_dcache(1, 256, SMG_DEVICE_BASE);
  CHECK("smoke builds with the cache", smg_dpi_init("smoke", 9, 1, 1) == 0);
  smg_dpi_dbg_access(1, 0x000, 1, 0, 0, 0, 1);
  smg_dpi_rec_begin(10, SMG_REC_HALT, SMG_BOOT_PC, 0, 0, 0, 0, 0, 0, 0);
  CHECK("halt accepted", smg_dpi_rec_end() == 0);
  smg_dpi_dbg_access(1, 0x060, A, 0, 0, 0, 1);
  smg_dpi_bus(0, A, 2, 11);
  CHECK("debug read of an external word as one transfer", smg_dpi_dbg_access(0, 0x064, 0, smg_dpi_ext_word(A), 0, 0, 1) == 0);
  smg_dpi_bus(0, A, 5, 12);
  CHECK("a refill read in place of the debug read is refused",
        smg_dpi_dbg_access(0, 0x064, 0, smg_dpi_ext_word(A), 0, 0, 1) != 0);
  CHECK("the refused transfer is left over", smg_dpi_bus_left() == 1);
  smg_dpi_init("smoke", 9, 1, 1);
  smg_dpi_dbg_access(1, 0x000, 1, 0, 0, 0, 1);
  smg_dpi_rec_begin(10, SMG_REC_HALT, SMG_BOOT_PC, 0, 0, 0, 0, 0, 0, 0);
  smg_dpi_rec_end();
  smg_dpi_dbg_access(1, 0x060, DEV, 0, 0, 0, 1);
  CHECK("a debug write with no transfer is refused", smg_dpi_dbg_access(1, 0x064, 5, 0, 0, 0, 1) != 0);
  CHECK("a new program starts with no transfer left", smg_dpi_bus_left() == 0);
  smg_dpi_dcache(0, 256, SMG_DEVICE_BASE);
}

/* runs a generated program to its end; hits, misses, stale lookups, transfers and exceptions summed */
static long totals[5];

static int run_program(smg_state_t *img) {
  static smg_state_t s;
  smg_copy(&s, img);
  for (long n = 0; n < 400000 && !s.halted; n++) {
    smg_rec_t r;
    smg_info_t in;
    uint32_t pc = s.pc;
    smg_step(&s, NULL, &r, &in);
    totals[0] += in.dc_hits;
    totals[1] += in.dc_misses;
    totals[2] += in.dc_stale;
    totals[3] += in.nbus;
    totals[4] += r.kind == SMG_REC_EXCEPTION && r.cause == SMG_EXC_AXI;
    if (r.kind == SMG_REC_COMMIT && r.next_pc == pc && in.count == 1 && (in.words[0] & 0x7FFFFFFFu) == 0x01000000u)
      return smg_rd32(&s, SMG_RESULT_ADDR) == SMG_PASS_WORD;
  }
  return 0;
}

static void test_generator(void) {
  static smg_state_t img, other;
  smg_gen_stats_t st, total;
  char name[96];
  memset(&total, 0, sizeof(total));
  memset(totals, 0, sizeof(totals));
  for (int seed = 1; seed <= 12; seed++) {
    int irq = seed % 3 == 0, compat = seed % 4 == 0;
    smg_set_blocks(&img, seed % 2 ? 2 : 4);
    smg_set_dcache(&img, 1, 256, SMG_DEVICE_BASE);
    int rc = smg_gen_random_dcache(&img, (uint32_t)seed, 2000, 1, 1, irq, compat, &st);
    snprintf(name, sizeof(name), "data-cache program seed %d ends with the pass word", seed);
    CHECK(name, rc == 0 && run_program(&img));
    for (int i = 0; i < SMG_DC_COV_NUM; i++) total.dc_cov[i] += st.dc_cov[i];
  }
  printf("data-cache generator points over 12 programs:");
  for (int i = 0; i < SMG_DC_COV_NUM; i++) printf("%s%s=%ld", i % 6 ? " " : "\n  ", smg_gen_dc_cov_name(i), total.dc_cov[i]);
  printf("\nmodel: %ld hits, %ld misses, %ld lookups after a fill of their set, %ld transfers, %ld AXI faults\n", totals[0],
         totals[1], totals[2], totals[3], totals[4]);
  for (int i = 0; i < SMG_DC_COV_NUM; i++) CHECK(smg_gen_dc_cov_name(i), total.dc_cov[i] > 0);
  CHECK("programs hit, miss, look up stale sets and fault on the bus",
        totals[0] > 1000 && totals[1] > 500 && totals[2] > 20 && totals[4] > 50);

  // the mode for both builds gives one program to two and four blocks
  smg_set_blocks(&img, 2);
  smg_set_dcache(&img, 1, 256, SMG_DEVICE_BASE);
  smg_set_blocks(&other, 4);
  smg_set_dcache(&other, 1, 256, SMG_DEVICE_BASE);
  int a = smg_gen_random_dcache(&img, 5, 2000, 1, 1, 1, 1, &st);
  int b = smg_gen_random_dcache(&other, 5, 2000, 1, 1, 1, 1, &st);
  CHECK("both-build program is the same on two and four blocks",
        a == 0 && b == 0 && !memcmp(img.ptcm, other.ptcm, SMG_PTCM_SIZE) && !memcmp(img.dmem, other.dmem, SMG_DMEM_SIZE));

  // without the cache the same seeds keep one access with side effects a line
  for (int seed = 1; seed <= 3; seed++) {
    smg_set_blocks(&img, 2);
    smg_set_dcache(&img, 0, 256, SMG_DEVICE_BASE);
    int rc = smg_gen_random_dcache(&img, (uint32_t)seed, 2000, 1, 1, 0, 0, &st);
    snprintf(name, sizeof(name), "data-cache program seed %d ends without the cache", seed);
    CHECK(name, rc == 0 && run_program(&img));
  }
  smg_free(&img);
  smg_free(&other);
}

int main(void) {
  test_reset_and_registers();
  test_en_clear();
  test_hits_misses_victims();
  test_stores();
  test_side_effects();
  test_shared_and_errors();
  test_counter_in_line();
  test_maintenance();
  test_same_set_one_line();
  test_sets();
  test_dpi_bus();
  test_generator();
  smg_free(&S);
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
