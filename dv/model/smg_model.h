#ifndef SMG_MODEL_H
#define SMG_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SMG_DMEM_BASE 0x00000000u
#define SMG_DMEM_SIZE 0x00040000u
#define SMG_PTCM_BASE 0x00080000u
#define SMG_PTCM_SIZE 0x00010000u
#define SMG_ERR_LO 0xE0000000u
#define SMG_ERR_HI 0xEFFFFFFFu
/* error region of the cacheable window, for refill and store errors */
#define SMG_CERR_LO 0x70000000u
#define SMG_CERR_HI 0x7FFFFFFFu

/* data cache */
#define SMG_DEVICE_BASE 0x80000000u
#define SMG_DCACHE_SETS 256u
#define SMG_DCACHE_SETS_MAX 1024u
#define SMG_DCACHE_WAYS 2
#define SMG_DCACHE_LINE 32u
#define SMG_DCCTL_EN 0x1u
#define SMG_DCCTL_INV 0x2u
#define SMG_CORE_ID_DCACHE 0x8u

#define SMG_REC_WR_MAX 32

/* register files of the commit record (rf_file_e); Z and W in the four-block build */
enum { SMG_RF_X, SMG_RF_Y, SMG_RF_J, SMG_RF_K, SMG_RF_JB, SMG_RF_JL, SMG_RF_FLAGS, SMG_RF_SYS, SMG_RF_Z, SMG_RF_W };

/* compute blocks X, Y, Z and W */
#define SMG_BLOCKS_MAX 4

/* record kinds (rec_kind_e) */
enum { SMG_REC_COMMIT, SMG_REC_EXCEPTION, SMG_REC_INTERRUPT, SMG_REC_HALT };

/* exception causes (exc_cause_e) */
enum {
  SMG_EXC_NONE,
  SMG_EXC_FETCH,
  SMG_EXC_ILLEGAL,
  SMG_EXC_WATCH,
  SMG_EXC_MISALIGN,
  SMG_EXC_ACCESS,
  SMG_EXC_FP,
  SMG_EXC_TRAP,
  SMG_EXC_AXI,
  SMG_EXC_MEMERR
};

/* fp flags, FPSR order */
#define SMG_FP_NX 0x01u
#define SMG_FP_UF 0x02u
#define SMG_FP_OF 0x04u
#define SMG_FP_DZ 0x08u
#define SMG_FP_NV 0x10u
#define SMG_FP_DNAN 0x7FC00000u

/* rounding modes */
enum { SMG_RM_RNE, SMG_RM_RTZ, SMG_RM_RDN, SMG_RM_RUP, SMG_RM_RMM };

/* system registers */
enum {
  SMG_SR_STATUS = 0x00,
  SMG_SR_FPCR = 0x01,
  SMG_SR_FPSR = 0x02,
  SMG_SR_EPC = 0x03,
  SMG_SR_ECAUSE = 0x04,
  SMG_SR_EADDR = 0x05,
  SMG_SR_EVEC = 0x06,
  SMG_SR_IVBASE = 0x07,
  SMG_SR_RETI0 = 0x08,
  SMG_SR_LC0 = 0x10,
  SMG_SR_LC1 = 0x11,
  SMG_SR_LS0 = 0x12,
  SMG_SR_LS1 = 0x13,
  SMG_SR_LE0 = 0x14,
  SMG_SR_LE1 = 0x15,
  SMG_SR_FLAGS = 0x16,
  SMG_SR_IEN0 = 0x20,
  SMG_SR_IEN1 = 0x21,
  SMG_SR_IMODE0 = 0x22,
  SMG_SR_IMODE1 = 0x23,
  SMG_SR_IPEND0 = 0x24,
  SMG_SR_IPEND1 = 0x25,
  SMG_SR_IPRIO0 = 0x28,
  SMG_SR_ICCTL = 0x30,
  SMG_SR_ECCCTL = 0x31,
  SMG_SR_ECCSTAT = 0x32,
  SMG_SR_ECCADDR = 0x33,
  SMG_SR_DCCTL = 0x34,
  SMG_SR_CYCLE_LO = 0x40,
  SMG_SR_CYCLE_HI = 0x41,
  SMG_SR_LINES = 0x42,
  SMG_SR_INSTRS = 0x43,
  SMG_SR_STALL_IL = 0x44,
  SMG_SR_STALL_WAIT = 0x45,
  SMG_SR_STALL_FRZ = 0x46,
  SMG_SR_BANK_DMA = 0x47,
  SMG_SR_MISPRED = 0x48,
  SMG_SR_FMA_OPS = 0x49,
  SMG_SR_MAC_OPS = 0x4A,
  SMG_SR_HFMA_OPS = 0x4B,
  SMG_SR_DC_REFILL = 0x4C,
  SMG_SR_CORE_ID = 0x7F
};

#define SMG_STATUS_IE 0x1u
#define SMG_STATUS_EXC 0x2u
#define SMG_ICCTL_INV 0x1u

/* data-memory code */
#define SMG_ECCCTL_EN 0x1u
#define SMG_ECCCTL_SCRUB 0x2u
#define SMG_ECCCTL_INIT 0x4u
#define SMG_ECCCTL_RESET 0x00000800u
#define SMG_DMEM_WORDS (SMG_DMEM_SIZE / 4u)
#define SMG_CE_MAX 0xFFFFu
#define SMG_UE_MAX 0xFFu

/* consumer's view of a word */
enum { SMG_ECC_CLEAN, SMG_ECC_CE, SMG_ECC_UE };

/* flip mask of a word: data bits in 31:0, check bits in 38:32 */
#define SMG_FLIP_BITS 0x7FFFFFFFFFull
/* a repair may have cleared the word's single flip */
#define SMG_FLIP_MAYBE (1ull << 63)

typedef struct {
  uint8_t file;
  uint8_t kbank;
  uint8_t index;
  uint8_t count;
  uint32_t data[8];
} smg_wr_t;

typedef struct {
  uint8_t mask;
  uint64_t data[8];
} smg_accw_t;

typedef struct {
  uint8_t valid;
  uint8_t uncached;
  uint8_t count;
  uint32_t addr;
  uint32_t data[8];
} smg_st_t;

typedef struct {
  int kind;
  uint32_t pc;
  uint32_t next_pc;
  int count;
  int cause;
  int detail;
  uint32_t fault_addr;
  int irq_src;
  int irq_level;
  long long cycle;
  int nwr;
  smg_wr_t wr[SMG_REC_WR_MAX];
  smg_accw_t acc[SMG_BLOCKS_MAX];
  smg_st_t st[2];
} smg_rec_t;

/* sparse external memory, 4 KB pages */
typedef struct {
  int n;
  int cap;
  uint32_t *tag;
  uint8_t **page;
} smg_ext_t;

/* Bits flipped by the testbench, and what ECCSTAT and ECCADDR may read. Patrol and repairs run on
   their own timing, so the counts are kept as bounds: lo counts the events that certainly happened,
   hi those that may have, and pend the DMA events not yet resolved. */
typedef struct {
  uint64_t *flips;
  uint32_t ce_lo, ce_hi, ue_lo, ue_hi;
  uint32_t pend_ce, pend_ue;
  int patrol_ce, patrol_ue;
  int addr_known;
  uint32_t addr;
  int epoch;
  int inits;
  int stat_read;
  uint32_t stat_value;
  /* what the last line or debug access did to each class (bit 0 CE, bit 1 UE), for the check of
     ecc_ce_o and ecc_ue_o: events certainly reported, classes surely clear before them, classes
     cleared by a write, and classes with any event */
  int note_rep;
  int note_quiet;
  int note_clr;
  int note_seen;
  char why[200];
} smg_ecc_t;

/* tags, valid and LRU bits of the data cache; lru names the least recently used way. The data are
   those of external memory, because the cache is written through and nothing but the core writes
   the cacheable window. */
typedef struct {
  uint8_t valid[SMG_DCACHE_SETS_MAX][SMG_DCACHE_WAYS];
  uint32_t line[SMG_DCACHE_SETS_MAX][SMG_DCACHE_WAYS];
  uint8_t lru[SMG_DCACHE_SETS_MAX];
} smg_dcache_t;

/* a data transfer on the AXI master: AxSIZE as log2 of the bytes */
typedef struct {
  int write;
  int refill;
  uint32_t addr;
  int size;
} smg_bus_t;

#define SMG_BUS_MAX 4

/* data watchpoints as the debugger set them (WPnLO, WPnHI, WPCTRL) */
typedef struct {
  uint32_t lo[2];
  uint32_t hi[2];
  uint32_t ctrl;
} smg_watch_t;

typedef struct {
  uint32_t cb[SMG_BLOCKS_MAX][64];
  uint32_t ag[2][32];
  uint32_t base[2][8];
  uint32_t len[2][8];
  uint64_t acc[SMG_BLOCKS_MAX][8];
  /* XF, YF, JF, KF, ZF and WF, in the index order of RF_FLAGS */
  uint8_t flags[6];
  uint32_t sr[256];
  uint32_t pc;
  int idle;
  int halted;
  int fpu_en;
  int icache_en;
  /* BLOCKS of the build, set by smg_set_blocks and kept by smg_reset (0 reads as 2) */
  int blocks;
  /* data cache of the build: DCACHE_EN, DCACHE_SETS and DEVICE_BASE, kept by smg_reset */
  int dcache_en;
  uint32_t dcache_sets;
  uint32_t device_base;
  smg_dcache_t dc;
  /* rows built at a reduced memory depth (HB_ROWS, PTCM_ROWS), kept by smg_reset; 0 is the full depth */
  uint32_t hb_rows;
  uint32_t ptcm_rows;
  uint64_t lines;
  uint64_t instrs;
  uint64_t fma_ops;
  uint64_t mac_ops;
  uint64_t hfma_ops;
  uint8_t dmem[SMG_DMEM_SIZE];
  uint8_t ptcm[SMG_PTCM_SIZE];
  smg_ext_t ext;
  smg_watch_t watch;
  smg_watch_t watch_alt;
  int watch_alt_on;
  /* fetch sees external memory as at the last cache invalidate: each page that a store has
     changed since then, as it was at the invalidate */
  smg_ext_t fetch_old;
  /* the last line fetched a word changed since the last invalidate, whose value is undefined */
  int fetch_undefined;
  uint32_t fetch_undefined_addr;
  smg_ecc_t ecc;
} smg_state_t;

/* what a line did, for the generator and the tests */
typedef struct {
  int nacc;
  struct {
    int port;
    int store;
    int ext;
    uint32_t addr;
    uint32_t bytes;
  } acc[2];
  int count;
  uint32_t words[4];
  int fp_flags;
  int watch_halt;
  int watch_halt_either;
  /* data transfers on the AXI master in order, and the data cache's hits and misses */
  int nbus;
  smg_bus_t bus[SMG_BUS_MAX];
  int dc_hits;
  int dc_misses;
  int dc_stale;
} smg_info_t;

/* model */
void smg_reset(smg_state_t *s, uint32_t boot_pc, int fpu_en, int icache_en);
void smg_set_blocks(smg_state_t *s, int blocks);
int smg_blocks(const smg_state_t *s);
void smg_copy(smg_state_t *dst, const smg_state_t *src);
void smg_free(smg_state_t *s);
int smg_step(smg_state_t *s, const smg_rec_t *seen, smg_rec_t *exp, smg_info_t *info);
int smg_irq_check(const smg_state_t *s, int src, int *level, uint32_t *vector);
void smg_irq_enter(smg_state_t *s, int src, int level);
int smg_compare(const smg_rec_t *exp, const smg_rec_t *seen, char *msg, size_t len);
void smg_rec_print(const smg_rec_t *r, char *buf, size_t len);
int smg_sr_volatile(int index);
uint32_t smg_sr_read(const smg_state_t *s, int index);
void smg_sr_write(smg_state_t *s, int index, uint32_t value);
void smg_icache_invalidate(smg_state_t *s);

/* data cache */
void smg_set_dcache(smg_state_t *s, int en, uint32_t sets, uint32_t device_base);
int smg_cacheable(const smg_state_t *s, uint32_t addr);
int smg_cached(const smg_state_t *s, uint32_t addr);
int smg_dcache_way(const smg_state_t *s, uint32_t addr);
void smg_dcache_invalidate(smg_state_t *s);
int smg_bus_size(uint32_t addr, uint32_t bytes);
void smg_dbg_ext_write(smg_state_t *s, uint32_t addr, uint32_t value, int error);

/* memory */
uint32_t smg_ext_default(uint32_t addr);
uint8_t smg_ext_rd8(const smg_ext_t *e, uint32_t addr);
void smg_ext_wr8(smg_ext_t *e, uint32_t addr, uint8_t v);
uint32_t smg_rd32(const smg_state_t *s, uint32_t addr);
void smg_wr32(smg_state_t *s, uint32_t addr, uint32_t v);
int smg_ext_error(uint32_t addr);
int smg_is_ext(uint32_t addr);
int smg_in_hole(const smg_state_t *s, uint32_t addr);
void smg_set_ext_volatile(int on);

/* data-memory code */
uint8_t smg_ecc_encode(uint32_t data);
int smg_ecc_decode(int en, uint32_t data, uint8_t check, uint32_t *data_out, uint8_t *check_out, uint8_t *syn);
uint64_t smg_ecc_mask(const smg_state_t *s, uint32_t addr);
void smg_ecc_flip(smg_state_t *s, uint32_t addr, int bit);
void smg_ecc_clear(smg_state_t *s, uint32_t addr);
int smg_ecc_view(uint64_t mask, uint32_t value, int en, uint32_t *data, uint32_t *alt, uint8_t *syn);
int smg_ecc_en(const smg_state_t *s);
void smg_ecc_row_found(smg_state_t *s, uint32_t addr);
void smg_ecc_event(smg_state_t *s, int ce, int ce_certain, int ue, int ue_certain, uint32_t addr, uint8_t syn);
void smg_ecc_ctl_write(smg_state_t *s, uint32_t old, uint32_t value);
void smg_ecc_stat_write(smg_state_t *s, uint32_t value);
int smg_ecc_stat_check(smg_state_t *s, uint32_t value);
int smg_ecc_addr_check(smg_state_t *s, uint32_t value);
void smg_ecc_note_clear(smg_state_t *s);

/* fp32 */
uint32_t smg_fp_fma(uint32_t a, uint32_t b, uint32_t c, int rm, unsigned *fl);
uint32_t smg_fp_add(uint32_t a, uint32_t b, int rm, unsigned *fl);
uint32_t smg_fp_mul(uint32_t a, uint32_t b, int rm, unsigned *fl);
uint32_t smg_fp_min(uint32_t a, uint32_t b, unsigned *fl);
uint32_t smg_fp_max(uint32_t a, uint32_t b, unsigned *fl);
int smg_fp_cmp(uint32_t a, uint32_t b, unsigned *fl);
uint32_t smg_fp_to_int(uint32_t a, int scale, int rm, unsigned *fl);
uint32_t smg_fp_from_int(uint32_t a, int scale, int rm, unsigned *fl);

/* fp compare results */
enum { SMG_FCMP_UN, SMG_FCMP_LT, SMG_FCMP_EQ, SMG_FCMP_GT };

/* fp16 and bf16 lanes, one half a call (cmp returns SMG_FCMP_*) */
enum { SMG_HALF_FP16, SMG_HALF_BF16 };
#define SMG_FP16_DNAN 0x7E00u
#define SMG_BF16_DNAN 0x7FC0u

uint16_t smg_half_add(int fmt, uint16_t a, uint16_t b, int rm, unsigned *fl);
uint16_t smg_half_sub(int fmt, uint16_t a, uint16_t b, int rm, unsigned *fl);
uint16_t smg_half_mul(int fmt, uint16_t a, uint16_t b, int rm, unsigned *fl);
uint16_t smg_half_fma(int fmt, uint16_t a, uint16_t b, uint16_t c, int rm, unsigned *fl);
uint16_t smg_half_fms(int fmt, uint16_t a, uint16_t b, uint16_t c, int rm, unsigned *fl);
uint16_t smg_half_fnma(int fmt, uint16_t a, uint16_t b, uint16_t c, int rm, unsigned *fl);
uint16_t smg_half_fnms(int fmt, uint16_t a, uint16_t b, uint16_t c, int rm, unsigned *fl);
uint16_t smg_half_min(int fmt, uint16_t a, uint16_t b, unsigned *fl);
uint16_t smg_half_max(int fmt, uint16_t a, uint16_t b, unsigned *fl);
uint16_t smg_half_abs(uint16_t a);
uint16_t smg_half_neg(uint16_t a);
int smg_half_cmp(int fmt, uint16_t a, uint16_t b, unsigned *fl);
uint16_t smg_half_from_fp32(int fmt, uint32_t a, int rm, unsigned *fl);
uint32_t smg_half_to_fp32(int fmt, uint16_t a, unsigned *fl);
uint32_t smg_half_fma_wide(int fmt, uint16_t a, uint16_t b, uint32_t c, int rm, unsigned *fl);
uint32_t smg_half_fms_wide(int fmt, uint16_t a, uint16_t b, uint32_t c, int rm, unsigned *fl);

#ifdef __cplusplus
}
#endif

#endif
