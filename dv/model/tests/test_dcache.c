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

/* The table of cache cases in the memory chapter: set s holds L in way 0 and M in way 1 with the LRU
   bit naming way 0; N and P are other lines of s, and Q is a line of another set, not present. */
#define L A
#define M B
#define N C
#define P (A + 3u * 256u * 32u)
#define Q (A + 32u)

static uint32_t refills0;

static void table_start(void) {
  build(1, 256);
  dcctl(SMG_DCCTL_EN);
  ptrs(L, 0);
  line1(ld(0, 1));
  ptrs(M, 0);
  line1(ld(0, 1));
  refills0 = S.sr[SMG_SR_DC_REFILL];
}

static int lru_names(int way) { return S.dc.lru[set_of(L)] == way; }
static uint32_t refills(void) { return S.sr[SMG_SR_DC_REFILL] - refills0; }

static void test_table_loads(void) {
  table_start();
  CHECK("table start: L in way 0, M in way 1, LRU way 0", holds(L, 0) && holds(M, 1) && lru_names(0));

  ptrs(L + 4u, 0);
  line1(ld(0, 2));
  CHECK("DC1 hit, no transfer, LRU names way 1", I.nbus == 0 && S.cb[0][9] == smg_rd32(&S, L + 8u) && lru_names(1));

  table_start();
  ptrs(Q, 0);
  line1(ld(0, 1));
  CHECK("DC2 refill Q into way 0 of an empty set", bus_is(0, 0, Q, 5) && I.nbus == 1 && holds(Q, 0) &&
                                                       S.dc.lru[set_of(Q)] == 1 && refills() == 1);

  table_start();
  ptrs(N + 12u, 0);
  line1(ld(0, 1));
  CHECK("DC3 refill N into way 0, replacing L", bus_is(0, 0, N, 5) && holds(N, 0) && smg_dcache_way(&S, L) < 0 &&
                                                    lru_names(1) && refills() == 1);

  table_start();
  ptrs(L, L + 16u);
  line2(ld(0, 1), ld(1, 4));
  CHECK("DC4 both ports hit L", I.nbus == 0 && lru_names(1));

  table_start();
  ptrs(L, M);
  line2(ld(0, 1), ld(1, 1));
  CHECK("DC5 hits on both ways, port 1 most recent last", I.nbus == 0 && lru_names(0));

  table_start();
  ptrs(Q, 0);
  line1(ld(0, 1));
  ptrs(L, Q + 8u);
  line2(ld(0, 1), ld(1, 1));
  CHECK("DC6 hits in two sets", I.nbus == 0 && I.dc_hits == 2);

  table_start();
  ptrs(N, N + 4u);
  line2(ld(0, 1), ld(1, 2));
  CHECK("DC7 one refill of N serves both ports", I.nbus == 1 && bus_is(0, 0, N, 5) && holds(N, 0) && lru_names(1) &&
                                                     refills() == 1);

  table_start();
  ptrs(N, P);
  line2(ld(0, 1), ld(1, 1));
  CHECK("DC8 refill N into way 0, then P into way 1", I.nbus == 2 && bus_is(0, 0, N, 5) && bus_is(1, 0, P, 5) &&
                                                          holds(N, 0) && holds(P, 1) && lru_names(0) && refills() == 2);

  table_start();
  ptrs(N, Q);
  line2(ld(0, 1), ld(1, 1));
  CHECK("DC9 refill N, then Q", I.nbus == 2 && bus_is(0, 0, N, 5) && bus_is(1, 0, Q, 5) && refills() == 2);

  table_start();
  ptrs(L, N);
  line2(ld(0, 1), ld(1, 1));
  CHECK("DC10 port 1's refill replaces the line port 0 hit", I.nbus == 1 && bus_is(0, 0, N, 5) && holds(N, 0) &&
                                                                 holds(M, 1) && lru_names(1) && refills() == 1 &&
                                                                 S.cb[0][8] == smg_rd32(&S, L));

  table_start();
  ptrs(N, L);
  line2(ld(0, 1), ld(1, 1));
  CHECK("DC11 port 1's stale lookup refills L", I.nbus == 2 && bus_is(0, 0, N, 5) && bus_is(1, 0, L, 5) &&
                                                    holds(N, 0) && holds(L, 1) && lru_names(0) && refills() == 2 &&
                                                    I.dc_stale == 1);
}

/* rows with a younger line B: in program order the model serves A and then B */
static void test_table_lines(void) {
  table_start();
  ptrs(N, 0);
  line1(ld(0, 1));
  ptrs(L, 0);
  line1(ld(0, 1));
  CHECK("DC12 B refills L into way 1 after A's refill of N", I.nbus == 1 && bus_is(0, 0, L, 5) && holds(N, 0) &&
                                                                  holds(L, 1) && lru_names(0) && refills() == 2);

  table_start();
  ptrs(N, 0);
  line1(ld(0, 1));
  ptrs(N + 8u, 0);
  line1(ld(0, 1));
  CHECK("DC13 B hits N after A's refill", I.nbus == 0 && refills() == 1 && lru_names(1));

  table_start();
  ptrs(N, 0);
  line1(ld(0, 1));
  ptrs(P, 0);
  line1(ld(0, 1));
  CHECK("DC14 B refills P into way 1", bus_is(0, 0, P, 5) && holds(N, 0) && holds(P, 1) && lru_names(0) && refills() == 2);

  table_start();
  ptrs(N, 0);
  line1(ld(0, 1));
  S.cb[0][16] = 0xB0B0B0B0u;
  ptrs(L, 0);
  line1(st(0, 1));
  CHECK("DC15 B's store finds no L and updates no way", I.nbus == 1 && bus_is(0, 1, L, 2) && holds(N, 0) &&
                                                            smg_dcache_way(&S, L) < 0);
  ptrs(L, 0);
  line1(ld(0, 1));
  CHECK("DC15 a later load of L refills B's data", bus_is(0, 0, L, 5) && S.cb[0][8] == 0xB0B0B0B0u);

  table_start();
  ptrs(N, 0);
  line1(ld(0, 1));
  S.cb[0][16] = 0x16161616u;
  ptrs(N + 4u, 0);
  line1(st(0, 1));
  CHECK("DC16 B's store updates N in way 0", I.nbus == 1 && holds(N, 0) && lru_names(1));
  ptrs(N + 4u, 0);
  line1(ld(0, 1));
  CHECK("DC16 a later load hits B's data", I.nbus == 0 && S.cb[0][8] == 0x16161616u);
}

static void test_table_stores(void) {
  table_start();
  S.cb[0][16] = 0x17171717u;
  S.cb[0][17] = 0x17171718u;
  ptrs(L + 8u, 0);
  line1(st(0, 2));
  CHECK("DC17 store hit: one write, way 0 most recent", I.nbus == 1 && bus_is(0, 1, L + 8u, 3) && holds(L, 0) &&
                                                             lru_names(1));
  ptrs(L + 12u, 0);
  line1(ld(0, 1));
  CHECK("DC17 a later load hits the new data", I.nbus == 0 && S.cb[0][8] == 0x17171718u);

  table_start();
  ptrs(Q + 4u, 0);
  line1(st(0, 1));
  CHECK("DC18 store miss allocates nothing", I.nbus == 1 && bus_is(0, 1, Q + 4u, 2) && smg_dcache_way(&S, Q) < 0);

  table_start();
  S.cb[0][16] = 0x19191919u;
  ptrs(L, 0);
  line1(st(0, 1));
  ptrs(L, 0);
  line1(ld(0, 1));
  CHECK("DC19 B hits A's data", I.nbus == 0 && S.cb[0][8] == 0x19191919u);

  table_start();
  uint32_t before = smg_rd32(&S, N + 8u);
  S.cb[0][16] = 0x20202020u;
  ptrs(N + 8u, N + 8u);
  line2(st(0, 1), ld(1, 1));
  CHECK("DC20 refill N, then the write; port 1 reads the word before A",
        I.nbus == 2 && bus_is(0, 0, N, 5) && bus_is(1, 1, N + 8u, 2) && S.cb[1][8] == before && holds(N, 0));

  // DC21 needs L in an error region, so the line is put there by hand, as no refill can bring it
  table_start();
  uint32_t bad = SMG_CERR_LO + 0x100u;
  S.dc.valid[set_of(bad)][0] = 1;
  S.dc.line[set_of(bad)][0] = bad / 32u;
  ptrs(bad + 4u, 0);
  CHECK("DC21 store error invalidates L and keeps the LRU bit",
        line1(st(0, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_AXI && R.detail == 0 && R.fault_addr == bad + 4u &&
            smg_dcache_way(&S, bad) < 0 && S.dc.lru[set_of(bad)] == 0);

  table_start();
  ptrs(SMG_CERR_LO + 0x20u, 0);
  CHECK("DC22 store error on a missing line changes nothing",
        line1(st(0, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_AXI && holds(L, 0) && holds(M, 1));
}

static void test_table_errors(void) {
  uint32_t bad = SMG_CERR_LO + 0x40u;

  table_start();
  ptrs(bad + 4u, 0);
  CHECK("DC23 refill error: one refill, no fill, AXI on the load's port",
        line1(ld(0, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_AXI && R.detail == 0 && R.fault_addr == bad + 4u &&
            I.nbus == 1 && bus_is(0, 0, bad, 5) && refills() == 1 && smg_dcache_way(&S, bad) < 0);

  table_start();
  ptrs(bad + 8u, bad);
  CHECK("DC24 one failing refill for both ports faults port 0",
        line2(ld(0, 1), ld(1, 1)) == SMG_REC_EXCEPTION && R.detail == 0 && R.fault_addr == bad + 8u && I.nbus == 1 &&
            refills() == 1);

  table_start();
  ptrs(N, bad);
  CHECK("DC25 refill N, then the failing refill on port 1",
        line2(ld(0, 1), ld(1, 1)) == SMG_REC_EXCEPTION && R.detail == 1 && R.fault_addr == bad && I.nbus == 2 &&
            refills() == 2 && holds(N, 0) && lru_names(1));

  table_start();
  ptrs(DEV, bad);
  CHECK("DC26 failing refill on port 1: no device access",
        line2(st(0, 1), ld(1, 1)) == SMG_REC_EXCEPTION && R.detail == 1 && I.nbus == 1 && bus_is(0, 0, bad, 5));
  ptrs(SMG_ERR_LO, N);
  CHECK("DC26 failing device access on port 0 after the refill",
        line2(ld(0, 1), ld(1, 1)) == SMG_REC_EXCEPTION && R.detail == 0 && R.fault_addr == SMG_ERR_LO && I.nbus == 2 &&
            bus_is(0, 0, N, 5) && bus_is(1, 0, SMG_ERR_LO, 2) && holds(N, 0));

  table_start();
  ptrs(DEV, DEV + 64u);
  CHECK("DC27 two device accesses", line2(ld(0, 1), ld(1, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_ACCESS &&
                                        R.detail == 1 && R.fault_addr == DEV + 64u && I.nbus == 0);
  ptrs(DEV, L);
  CHECK("DC27 a device access and a cacheable store",
        line2(ld(0, 1), st(1, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_ACCESS && I.nbus == 0);
  ptrs(L, M);
  CHECK("DC27 two cacheable stores", line2(st(0, 1), st(1, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_ACCESS);
  dcctl(0);
  ptrs(L, M);
  CHECK("DC27 two loads with EN clear", line2(ld(0, 1), ld(1, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_ACCESS &&
                                            R.fault_addr == M && I.nbus == 0);

  table_start();
  ptrs(N, 0x1002u);
  CHECK("DC28 a misaligned access on the other port: no refill",
        line2(ld(0, 1), ld(1, 1)) == SMG_REC_EXCEPTION && R.cause == SMG_EXC_MISALIGN && I.nbus == 0 && refills() == 0 &&
            holds(L, 0) && lru_names(0));
}

static void test_table_modes(void) {
  table_start();
  ptrs(DEV + 4u, 0);
  line1(ld(0, 1));
  CHECK("DC29 device load: one read, nothing changed", I.nbus == 1 && bus_is(0, 0, DEV + 4u, 2) && lru_names(0) &&
                                                          smg_dcache_way(&S, DEV) < 0);

  table_start();
  dcctl(0);
  ptrs(L + 4u, 0);
  line1(ld(0, 1));
  CHECK("DC30 EN clear: uncached read, L stays valid", I.nbus == 1 && bus_is(0, 0, L + 4u, 2) && holds(L, 0) &&
                                                           lru_names(0));

  table_start();
  ptrs(L + 2u, 0);
  line1(smg_e_mem(0, 0, 2, SMG_RT_X, 1, 8, 1, SMG_AM_OFF, 0));
  CHECK("DC31 DAB load of L hits", R.kind == SMG_REC_COMMIT && I.nbus == 0 && I.dc_hits == 1);

  table_start();
  dcctl(SMG_DCCTL_EN | SMG_DCCTL_INV);
  CHECK("DC32 INV clears every valid bit, LRU unchanged", smg_dcache_way(&S, L) < 0 && smg_dcache_way(&S, M) < 0 &&
                                                              lru_names(0));
  ptrs(L, 0);
  line1(ld(0, 1));
  CHECK("DC32 a load behind it refills", bus_is(0, 0, L, 5));

  table_start();
  ptrs(N, 0);
  S.ag[0][2] = SMG_DCCTL_EN | SMG_DCCTL_INV;
  line2(ld(0, 1), smg_e_mts(SMG_SR_DCCTL, 2));
  CHECK("DC33 the line's refill, then its INV", I.nbus == 1 && refills() == 1 && smg_dcache_way(&S, N) < 0 &&
                                                    smg_dcache_way(&S, M) < 0);

  table_start();
  dcctl(SMG_DCCTL_EN);
  CHECK("DC34 EN written while set invalidates nothing", holds(L, 0) && holds(M, 1));

  table_start();
  dcctl(0);
  S.cb[0][16] = 0x35353535u;
  ptrs(L, 0);
  line1(st(0, 1));
  CHECK("DC35 the store with EN clear does not change L", I.nbus == 1 && holds(L, 0));
  dcctl(SMG_DCCTL_EN);
  ptrs(L, 0);
  line1(ld(0, 1));
  CHECK("DC35 setting EN invalidates, so B refills the new data", bus_is(0, 0, L, 5) && S.cb[0][8] == 0x35353535u);

  table_start();
  dcctl(0);
  smg_dbg_ext_write(&S, L, 0x36363636u, 0);
  CHECK("DC36 a debug write with EN clear does not change L", holds(L, 0) && lru_names(0));
  dcctl(SMG_DCCTL_EN);
  ptrs(L, 0);
  line1(ld(0, 1));
  CHECK("DC36 B refills the debugger's word", bus_is(0, 0, L, 5) && S.cb[0][8] == 0x36363636u);

  table_start();
  ptrs(L, 0);
  S.ag[0][2] = 0;
  line2(ld(0, 1), smg_e_mts(SMG_SR_DCCTL, 2));
  CHECK("DC37 clearing EN: the line's load hits and L stays", I.nbus == 0 && holds(L, 0));
  ptrs(L, 0);
  S.ag[0][2] = SMG_DCCTL_EN;
  line2(ld(0, 1), smg_e_mts(SMG_SR_DCCTL, 2));
  CHECK("DC37 setting EN: the line's load is uncached, then every line is invalid",
        I.nbus == 1 && bus_is(0, 0, L, 2) && smg_dcache_way(&S, L) < 0 && smg_dcache_way(&S, M) < 0);

  table_start();
  smg_dbg_ext_write(&S, L + 4u, 0x39393939u, 0);
  CHECK("DC39 debug write OKAY: way 0 most recent", holds(L, 0) && lru_names(1) && smg_rd32(&S, L + 4u) == 0x39393939u);
  table_start();
  uint32_t old = smg_rd32(&S, L + 4u);
  smg_dbg_ext_write(&S, L + 4u, 0x39393939u, 1);
  CHECK("DC39 debug write error: L invalidated, memory kept", smg_dcache_way(&S, L) < 0 && smg_rd32(&S, L + 4u) == old);
  table_start();
  smg_dbg_ext_write(&S, Q, 0x40404040u, 0);
  CHECK("DC40 debug write of Q changes nothing", smg_dcache_way(&S, Q) < 0 && holds(L, 0) && holds(M, 1));

  table_start();
  ptrs(N, 0);
  line2(ld(0, 1), smg_e_mfs(3, SMG_SR_DC_REFILL));
  CHECK("DC46 an MFS of DC_REFILL sees its own line's refill", S.ag[0][3] == refills0 + 1);
  S.ag[0][2] = 100;
  ptrs(P, 0);
  line2(ld(0, 1), smg_e_mts(SMG_SR_DC_REFILL, 2));
  CHECK("a write in the refill's line sets the count", mfs(SMG_SR_DC_REFILL) == 100);

  table_start();
  smg_reset(&S, SMG_BOOT_PC, 1, 1);
  CHECK("DC43 core reset: no valid line, LRU way 0, EN and DC_REFILL clear",
        smg_dcache_way(&S, L) < 0 && smg_dcache_way(&S, M) < 0 && lru_names(0) && S.sr[SMG_SR_DC_REFILL] == 0 &&
            !(S.sr[SMG_SR_DCCTL] & SMG_DCCTL_EN) && S.dcache_en && S.dcache_sets == 256);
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
  printf("\nmodel: %ld hits, %ld misses, %ld port 1 lookups after port 0 refilled their set, %ld transfers, %ld AXI faults\n", totals[0],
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
  test_table_loads();
  test_table_lines();
  test_table_stores();
  test_table_errors();
  test_table_modes();
  test_sets();
  test_dpi_bus();
  test_generator();
  smg_free(&S);
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
