#include "smg_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

enum { CLS_SEQ, CLS_ALU, CLS_SHF, CLS_MAC, CLS_AGU, CLS_MEM, CLS_HFP, CLS_IMMX };

/* units of the slot rules, the compute units one per block */
enum { U_ALU = 0, U_SHF = 4, U_MAC = 8, U_AG_J = 12, U_AG_K, U_SEQ, U_NUM };

#define BITS(w, hi, lo) (((w) >> (lo)) & ((1u << ((hi) - (lo) + 1)) - 1u))

#define SEQ_PAIR 14

/* record file and flag register of block b (X, Y, Z, W) */
static int blk_file(int b) { return b < 2 ? SMG_RF_X + b : SMG_RF_Z + b - 2; }
static int blk_flags(int b) { return b < 2 ? b : 4 + b - 2; }

static int ext_volatile;

void smg_set_ext_volatile(int on) { ext_volatile = on; }

/* memory */

uint32_t smg_ext_default(uint32_t addr) {
  uint32_t x = (addr & ~3u) * 0x9E3779B1u;
  x ^= x >> 15;
  x *= 0x85EBCA77u;
  x ^= x >> 13;
  return x;
}

int smg_ext_error(uint32_t addr) {
  return (addr >= SMG_ERR_LO && addr <= SMG_ERR_HI) || (addr >= SMG_CERR_LO && addr <= SMG_CERR_HI);
}

static int ext_find(const smg_ext_t *e, uint32_t tag) {
  for (int i = 0; i < e->n; i++)
    if (e->tag[i] == tag) return i;
  return -1;
}

uint8_t smg_ext_rd8(const smg_ext_t *e, uint32_t addr) {
  int i = ext_find(e, addr >> 12);
  if (i >= 0) return e->page[i][addr & 0xFFF];
  return (uint8_t)(smg_ext_default(addr) >> (8 * (addr & 3)));
}

void smg_ext_wr8(smg_ext_t *e, uint32_t addr, uint8_t v) {
  int i = ext_find(e, addr >> 12);
  if (i < 0) {
    if (e->n == e->cap) {
      e->cap = e->cap ? 2 * e->cap : 16;
      e->tag = (uint32_t *)realloc(e->tag, sizeof(uint32_t) * (size_t)e->cap);
      e->page = (uint8_t **)realloc(e->page, sizeof(uint8_t *) * (size_t)e->cap);
    }
    i = e->n++;
    e->tag[i] = addr >> 12;
    e->page[i] = (uint8_t *)malloc(4096);
    uint32_t base = addr & ~0xFFFu;
    for (uint32_t k = 0; k < 4096; k++) e->page[i][k] = (uint8_t)(smg_ext_default(base + k) >> (8 * (k & 3)));
  }
  e->page[i][addr & 0xFFF] = v;
}

static int in_range(uint32_t a, uint32_t base, uint32_t size) { return a - base < size; }

/* a byte past the rows that a reduced depth builds: each bank keeps its first HB_ROWS times 64
   bytes and the program TCM its first PTCM_ROWS times 32 */
int smg_in_hole(const smg_state_t *s, uint32_t a) {
  if (s->hb_rows && in_range(a, SMG_DMEM_BASE, SMG_DMEM_SIZE)) return ((a - SMG_DMEM_BASE) & 0xFFFFu) >= 64u * s->hb_rows;
  if (s->ptcm_rows && in_range(a, SMG_PTCM_BASE, SMG_PTCM_SIZE)) return a - SMG_PTCM_BASE >= 32u * s->ptcm_rows;
  return 0;
}

static uint8_t rd8(const smg_state_t *s, uint32_t a) {
  if (in_range(a, SMG_DMEM_BASE, SMG_DMEM_SIZE)) return s->dmem[a - SMG_DMEM_BASE];
  if (in_range(a, SMG_PTCM_BASE, SMG_PTCM_SIZE)) return s->ptcm[a - SMG_PTCM_BASE];
  return smg_ext_rd8(&s->ext, a);
}

static void wr8(smg_state_t *s, uint32_t a, uint8_t v) {
  if (in_range(a, SMG_DMEM_BASE, SMG_DMEM_SIZE)) {
    s->dmem[a - SMG_DMEM_BASE] = v;
    if (s->ecc.flips) smg_ecc_clear(s, a);
  } else if (in_range(a, SMG_PTCM_BASE, SMG_PTCM_SIZE))
    s->ptcm[a - SMG_PTCM_BASE] = v;
  else if (!smg_ext_error(a))
    smg_ext_wr8(&s->ext, a, v);
}

uint32_t smg_rd32(const smg_state_t *s, uint32_t a) {
  return (uint32_t)rd8(s, a) | ((uint32_t)rd8(s, a + 1) << 8) | ((uint32_t)rd8(s, a + 2) << 16) |
         ((uint32_t)rd8(s, a + 3) << 24);
}

void smg_wr32(smg_state_t *s, uint32_t a, uint32_t v) {
  for (int i = 0; i < 4; i++) wr8(s, a + (uint32_t)i, (uint8_t)(v >> (8 * i)));
}

/* state */

static void ext_clear(smg_ext_t *e) {
  for (int i = 0; i < e->n; i++) free(e->page[i]);
  free(e->tag);
  free(e->page);
  memset(e, 0, sizeof(*e));
}

static void ext_clone(smg_ext_t *dst, const smg_ext_t *src) {
  dst->n = src->n;
  dst->cap = src->n;
  dst->tag = NULL;
  dst->page = NULL;
  if (!src->n) return;
  dst->tag = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)src->n);
  dst->page = (uint8_t **)malloc(sizeof(uint8_t *) * (size_t)src->n);
  for (int i = 0; i < src->n; i++) {
    dst->tag[i] = src->tag[i];
    dst->page[i] = (uint8_t *)malloc(4096);
    memcpy(dst->page[i], src->page[i], 4096);
  }
}

/* keeps the page of a store to external memory as it was at the last invalidate */
static void ext_keep_old(smg_state_t *s, uint32_t addr) {
  if (ext_find(&s->fetch_old, addr >> 12) >= 0) return;
  uint32_t base = addr & ~0xFFFu;
  for (uint32_t k = 0; k < 4096; k++) smg_ext_wr8(&s->fetch_old, base + k, smg_ext_rd8(&s->ext, base + k));
}

void smg_icache_invalidate(smg_state_t *s) { ext_clear(&s->fetch_old); }

int smg_blocks(const smg_state_t *s) { return s->blocks == 4 ? 4 : 2; }

static uint32_t core_id(const smg_state_t *s) {
  return (s->fpu_en ? 1u : 0u) | (s->icache_en ? 2u : 0u) | (smg_blocks(s) == 4 ? 4u : 0u) |
         (s->dcache_en ? SMG_CORE_ID_DCACHE : 0u);
}

void smg_set_blocks(smg_state_t *s, int blocks) {
  s->blocks = blocks == 4 ? 4 : 2;
  s->sr[SMG_SR_CORE_ID] = core_id(s);
}

void smg_reset(smg_state_t *s, uint32_t boot_pc, int fpu_en, int icache_en) {
  uint32_t hb_rows = s->hb_rows, ptcm_rows = s->ptcm_rows;
  int blocks = s->blocks;
  int dcache_en = s->dcache_en;
  uint32_t dcache_sets = s->dcache_sets, device_base = s->device_base;
  ext_clear(&s->ext);
  ext_clear(&s->fetch_old);
  free(s->ecc.flips);
  memset(s, 0, sizeof(*s));
  s->sr[SMG_SR_ECCCTL] = SMG_ECCCTL_RESET;
  s->ecc.addr_known = 1;
  s->hb_rows = hb_rows;
  s->ptcm_rows = ptcm_rows;
  s->sr[SMG_SR_EVEC] = 0x00080040u;
  s->sr[SMG_SR_IVBASE] = 0x00080100u;
  s->pc = boot_pc;
  s->fpu_en = fpu_en;
  s->icache_en = icache_en;
  s->blocks = blocks;
  s->dcache_en = dcache_en;
  s->dcache_sets = dcache_sets;
  s->device_base = device_base;
  s->sr[SMG_SR_CORE_ID] = core_id(s);
}

void smg_copy(smg_state_t *dst, const smg_state_t *src) {
  ext_clear(&dst->ext);
  ext_clear(&dst->fetch_old);
  free(dst->ecc.flips);
  memcpy(dst, src, sizeof(*dst));
  ext_clone(&dst->ext, &src->ext);
  ext_clone(&dst->fetch_old, &src->fetch_old);
  dst->ecc.flips = NULL;
  if (src->ecc.flips) {
    dst->ecc.flips = (uint64_t *)malloc(SMG_DMEM_WORDS * sizeof(uint64_t));
    memcpy(dst->ecc.flips, src->ecc.flips, SMG_DMEM_WORDS * sizeof(uint64_t));
  }
}

void smg_free(smg_state_t *s) {
  ext_clear(&s->ext);
  ext_clear(&s->fetch_old);
  free(s->ecc.flips);
  s->ecc.flips = NULL;
}

int smg_sr_volatile(int i) {
  return i == SMG_SR_IPEND0 || i == SMG_SR_IPEND1 || i == SMG_SR_ECCSTAT || i == SMG_SR_ECCADDR ||
         (i >= SMG_SR_CYCLE_LO && i <= SMG_SR_HFMA_OPS);
}

/* writable mask of a system register; 0 means not writable (not listed, read only or volatile) */
static uint32_t sr_mask(int i) {
  switch (i) {
    case SMG_SR_STATUS: return 0xFF03u;
    case SMG_SR_FPCR: return 0xFFu;
    case SMG_SR_FPSR: return 0x1Fu;
    case SMG_SR_EPC: return 0xFFFFFFFFu;
    case SMG_SR_ECAUSE: return 0xFF0Fu;
    case SMG_SR_EADDR: return 0xFFFFFFFFu;
    case SMG_SR_EVEC: return 0xFFFFFFFCu;
    case SMG_SR_IVBASE: return 0xFFFFFFF0u;
    case SMG_SR_ECCCTL: return 0x00001F03u;
    case SMG_SR_DCCTL: return SMG_DCCTL_EN;
    case SMG_SR_DC_REFILL: return 0xFFFFFFFFu;
    case SMG_SR_IEN0:
    case SMG_SR_IEN1:
    case SMG_SR_IMODE0:
    case SMG_SR_IMODE1: return 0xFFFFFFFFu;
    default: break;
  }
  if (i >= SMG_SR_RETI0 && i <= SMG_SR_RETI0 + 7) return 0xFFFFFFFFu;
  if (i >= SMG_SR_LC0 && i <= SMG_SR_LE1) return 0xFFFFFFFFu;
  if (i >= SMG_SR_IPRIO0 && i <= SMG_SR_IPRIO0 + 7) return 0x77777777u;
  return 0;
}

static uint32_t sr_read(const smg_state_t *s, int i) {
  if (i == SMG_SR_FLAGS) {
    uint32_t v = 0;
    for (int k = 0; k < 6; k++) v |= (uint32_t)(s->flags[k] & 0xFu) << (4 * k);
    return v;
  }
  if (i == SMG_SR_CORE_ID) return s->sr[SMG_SR_CORE_ID];
  return s->sr[i] & sr_mask(i);
}

uint32_t smg_sr_read(const smg_state_t *s, int index) { return sr_read(s, index & 0xFF); }

/* INV, or EN set while it was clear, invalidates every line; without the cache the write is ignored */
static void dcctl_write(smg_state_t *s, uint32_t value) {
  if (!s->dcache_en) return;
  int was_en = (s->sr[SMG_SR_DCCTL] & SMG_DCCTL_EN) != 0;
  if ((value & SMG_DCCTL_INV) || ((value & SMG_DCCTL_EN) && !was_en)) smg_dcache_invalidate(s);
  s->sr[SMG_SR_DCCTL] = value & SMG_DCCTL_EN;
}

/* a write as by MTS: reserved bits cleared, read-only, unlisted and volatile registers unchanged */
void smg_sr_write(smg_state_t *s, int index, uint32_t value) {
  index &= 0xFF;
  if (index == SMG_SR_ECCCTL)
    smg_ecc_ctl_write(s, s->sr[index], value);
  else if (index == SMG_SR_ECCSTAT)
    smg_ecc_stat_write(s, value);
  else if (index == SMG_SR_DCCTL)
    dcctl_write(s, value);
  else if (!smg_sr_volatile(index))
    s->sr[index] = value & sr_mask(index);
}

/* line context */

typedef struct {
  smg_state_t *s;
  const smg_rec_t *seen;
  smg_rec_t *r;
  int illegal;
  unsigned fpfl;
  int has_fp;
  uint32_t keys[96];
  int nkeys;
  int fcause;
  int fport;
  uint32_t faddr;
  int transfer;
  uint32_t target;
  int idle;
  int trap;
  int trap_code;
  int icache_inv;
  int ext_n;
  int ext_valid[2];
  uint32_t ext_addr[2];
  int ext_store[2];
  int ext_cached[2];
  uint32_t ext_bytes[2];
  /* the way each port's cached load hit, made most recent at commit */
  int hit_way[2];
  /* record entry of an MFS of DC_REFILL plus one, and the refills the line made */
  int refill_mfs;
  uint32_t refills;
  int dcctl_wr;
  uint32_t dcctl_val;
  smg_info_t *info;
  uint32_t pc;
  int count;
  int rm;
  uint64_t fma_ops;
  uint64_t hfma_ops;
  uint64_t mac_ops;
  /* per port: CE (1 possible, 2 certain) and UE with the word each logs */
  int ecc_ce[2];
  int ecc_ue[2];
  uint32_t ecc_ce_addr[2];
  uint32_t ecc_ue_addr[2];
  uint8_t ecc_ce_syn[2];
  uint8_t ecc_ue_syn[2];
  int ecc_ctl_wr;
  uint32_t ecc_ctl_val;
  int ecc_stat_wr;
  uint32_t ecc_stat_val;
} line_t;

static void key_add(line_t *l, int file, int kbank, int idx) {
  uint32_t k = ((uint32_t)file << 16) | ((uint32_t)kbank << 8) | (uint32_t)idx;
  for (int i = 0; i < l->nkeys; i++)
    if (l->keys[i] == k) l->illegal = 1;
  if (l->nkeys < 96) l->keys[l->nkeys++] = k;
}

/* adds a register write to the record; instr marks writes that count for the slot rules */
static smg_wr_t *wr_add(line_t *l, int file, int kbank, int idx, int count, int instr) {
  smg_rec_t *r = l->r;
  if (r->nwr >= SMG_REC_WR_MAX) {
    l->illegal = 1;
    return &r->wr[SMG_REC_WR_MAX - 1];
  }
  smg_wr_t *w = &r->wr[r->nwr++];
  memset(w, 0, sizeof(*w));
  w->file = (uint8_t)file;
  w->kbank = (uint8_t)(file == SMG_RF_JB || file == SMG_RF_JL ? kbank : 0);
  w->index = (uint8_t)idx;
  w->count = (uint8_t)count;
  if (instr)
    for (int i = 0; i < count; i++) key_add(l, file, w->kbank, idx + i);
  return w;
}

static void fault(line_t *l, int cause, int port, uint32_t addr) {
  if (l->fcause == 0 || cause < l->fcause || (cause == l->fcause && port < l->fport)) {
    l->fcause = cause;
    l->fport = port;
    l->faddr = addr;
  }
}

/* looks up a register value in the seen record (volatile values) */
static int seen_value(const line_t *l, int file, int idx, uint32_t *v) {
  if (!l->seen) return 0;
  for (int i = 0; i < l->seen->nwr; i++) {
    const smg_wr_t *w = &l->seen->wr[i];
    if (w->file == file && idx >= w->index && idx < w->index + w->count) {
      *v = w->data[idx - w->index];
      return 1;
    }
  }
  return 0;
}

/* integer lanes */

static uint32_t lmask(int lw) { return lw == 32 ? 0xFFFFFFFFu : (1u << lw) - 1u; }

static int64_t sx(uint32_t v, int lw) {
  if (lw == 32) return (int32_t)v;
  uint32_t m = 1u << (lw - 1);
  v &= lmask(lw);
  return (int64_t)(int32_t)((v ^ m) - m);
}

static uint32_t ssat(int64_t v, int lw) {
  int64_t hi = ((int64_t)1 << (lw - 1)) - 1;
  int64_t lo = -((int64_t)1 << (lw - 1));
  if (v > hi) v = hi;
  if (v < lo) v = lo;
  return (uint32_t)v & lmask(lw);
}

static uint32_t usat(int64_t v, int lw) {
  int64_t hi = (int64_t)lmask(lw);
  if (v > hi) v = hi;
  if (v < 0) v = 0;
  return (uint32_t)v;
}

enum {
  AK_ADD,
  AK_ADDS,
  AK_ADDU,
  AK_SUB,
  AK_SUBS,
  AK_SUBU,
  AK_ABS,
  AK_NEG,
  AK_MIN,
  AK_MAX,
  AK_MINU,
  AK_MAXU,
  AK_AVG,
  AK_CMP,
  AK_CMPU
};

static uint32_t alu_lane(int k, uint32_t a, uint32_t b, int lw) {
  int64_t sa = sx(a, lw), sb = sx(b, lw);
  int64_t ua = a & lmask(lw), ub = b & lmask(lw);
  switch (k) {
    case AK_ADD: return (uint32_t)(ua + ub) & lmask(lw);
    case AK_ADDS: return ssat(sa + sb, lw);
    case AK_ADDU: return usat(ua + ub, lw);
    case AK_SUB: return (uint32_t)(ua - ub) & lmask(lw);
    case AK_SUBS: return ssat(sa - sb, lw);
    case AK_SUBU: return usat(ua - ub, lw);
    case AK_ABS: return ssat(sa < 0 ? -sa : sa, lw);
    case AK_NEG: return ssat(-sa, lw);
    case AK_MIN: return (uint32_t)(sa < sb ? sa : sb) & lmask(lw);
    case AK_MAX: return (uint32_t)(sa > sb ? sa : sb) & lmask(lw);
    case AK_MINU: return (uint32_t)(ua < ub ? ua : ub);
    case AK_MAXU: return (uint32_t)(ua > ub ? ua : ub);
    case AK_AVG: return (uint32_t)((sa + sb + 1) >> 1) & lmask(lw);
    default: return 0;
  }
}

static uint32_t lanes2(int k, uint32_t a, uint32_t b, int lw) {
  uint32_t r = 0;
  for (int i = 0; i < 32 / lw; i++) {
    uint32_t la = (a >> (i * lw)) & lmask(lw);
    uint32_t lb = (b >> (i * lw)) & lmask(lw);
    r |= (alu_lane(k, la, lb, lw) & lmask(lw)) << (i * lw);
  }
  return r;
}

/* compare flags over every lane: EQ, LT, LE all-lane; UN cleared */
static void cmp_acc(int *eq, int *lt, int *le, uint32_t a, uint32_t b, int lw, int uns) {
  for (int i = 0; i < 32 / lw; i++) {
    uint32_t la = (a >> (i * lw)) & lmask(lw);
    uint32_t lb = (b >> (i * lw)) & lmask(lw);
    int64_t va = uns ? (int64_t)la : sx(la, lw);
    int64_t vb = uns ? (int64_t)lb : sx(lb, lw);
    if (va != vb) *eq = 0;
    if (!(va < vb)) *lt = 0;
    if (!(va <= vb)) *le = 0;
  }
}

static uint32_t shf_lane(int k, uint32_t a, uint32_t amt, int lw) {
  uint32_t m = lmask(lw);
  a &= m;
  switch (k) {
    case 0: return amt >= (uint32_t)lw ? 0 : (a << amt) & m;
    case 1: return amt >= (uint32_t)lw ? 0 : a >> amt;
    case 2: {
      int64_t v = sx(a, lw);
      if (amt >= (uint32_t)lw) amt = (uint32_t)lw - 1;
      return (uint32_t)(v >> amt) & m;
    }
    case 3: {
      amt %= (uint32_t)lw;
      if (amt == 0) return a;
      return ((a << amt) | (a >> (lw - (int)amt))) & m;
    }
    default: {
      int64_t v = sx(a, lw);
      if (v == 0) return 0;
      if (amt >= (uint32_t)lw) return v < 0 ? (1u << (lw - 1)) : m >> 1;
      return ssat(v * ((int64_t)1 << amt), lw);
    }
  }
}

static int clz_lane(uint32_t v, int lw) {
  int n = 0;
  for (int i = lw - 1; i >= 0 && !((v >> i) & 1); i--) n++;
  return n;
}

static int cls_lane(uint32_t v, int lw) {
  int sign = (v >> (lw - 1)) & 1;
  int n = 0;
  for (int i = lw - 2; i >= 0 && (int)((v >> i) & 1) == sign; i--) n++;
  return n;
}

/* compute classes */

static int grp_ok(int idx, int n) { return idx % n == 0; }

static void flags_wr(line_t *l, int file_idx, int eq, int lt, int le, int un) {
  smg_wr_t *w = wr_add(l, SMG_RF_FLAGS, 0, file_idx, 1, 1);
  w->data[0] = (uint32_t)(eq | (lt << 1) | (le << 2) | (un << 3));
}

static void exec_alu(line_t *l, uint32_t w, int b, uint32_t immx, int has_immx) {
  const smg_state_t *s = l->s;
  int op = (int)BITS(w, 25, 20), rd = (int)BITS(w, 19, 14), rs1 = (int)BITS(w, 13, 8);
  int rs2 = (int)BITS(w, 7, 2), sz = (int)BITS(w, 1, 0);
  int n = 1 << sz;
  if (sz == 3 || op > (smg_blocks(s) == 4 ? 0x39 : 0x38)) {
    l->illegal = 1;
    return;
  }
  const uint32_t *a = s->cb[b];
  if (op < 0x27) {
    int k = op / 3, lw = 32 >> (op % 3);
    static const int kinds[] = {AK_ADD, AK_ADDS, AK_ADDU, AK_SUB, AK_SUBS, AK_SUBU, AK_ABS,
                                AK_NEG, AK_MIN,  AK_MAX,  AK_MINU, AK_MAXU, AK_AVG};
    int unary = kinds[k] == AK_ABS || kinds[k] == AK_NEG;
    if (!grp_ok(rd, n) || !grp_ok(rs1, n) || (!unary && !grp_ok(rs2, n))) {
      l->illegal = 1;
      return;
    }
    smg_wr_t *wr = wr_add(l, blk_file(b), 0, rd, n, 1);
    for (int i = 0; i < n; i++) wr->data[i] = lanes2(kinds[k], a[rs1 + i], unary ? 0 : a[rs2 + i], lw);
    return;
  }
  if (op <= 0x2C) {
    int uns = op >= 0x2A, lw = 32 >> ((op - 0x27) % 3);
    if (!grp_ok(rs1, n) || !grp_ok(rs2, n)) {
      l->illegal = 1;
      return;
    }
    int eq = 1, lt = 1, le = 1;
    for (int i = 0; i < n; i++) cmp_acc(&eq, &lt, &le, a[rs1 + i], a[rs2 + i], lw, uns);
    flags_wr(l, blk_flags(b), eq, lt, le, 0);
    return;
  }
  if (op == 0x2D || op == 0x2E) {
    if (sz > 1 || !grp_ok(rd, 2 * n) || !grp_ok(rs1, n) || !grp_ok(rs2, n)) {
      l->illegal = 1;
      return;
    }
    smg_wr_t *wr = wr_add(l, blk_file(b), 0, rd, 2 * n, 1);
    for (int i = 0; i < n; i++) {
      if (op == 0x2D) {
        wr->data[i] = a[rs1 + i] + a[rs2 + i];
        wr->data[n + i] = a[rs1 + i] - a[rs2 + i];
      } else {
        wr->data[i] = lanes2(AK_ADDS, a[rs1 + i], a[rs2 + i], 16);
        wr->data[n + i] = lanes2(AK_SUBS, a[rs1 + i], a[rs2 + i], 16);
      }
    }
    return;
  }
  if (op == 0x35) {
    if (!grp_ok(rd, n)) {
      l->illegal = 1;
      return;
    }
    uint32_t imm12 = BITS(w, 13, 2);
    uint32_t v = has_immx ? (immx << 12) | imm12 : (uint32_t)sx(imm12, 12);
    smg_wr_t *wr = wr_add(l, blk_file(b), 0, rd, n, 1);
    for (int i = 0; i < n; i++) wr->data[i] = v;
    return;
  }
  if (op == 0x36 || op == 0x37) {
    if (sz != 0 || (rs1 & 0x20)) {
      l->illegal = 1;
      return;
    }
    smg_wr_t *wr = wr_add(l, blk_file(b), 0, rd, 1, 1);
    wr->data[0] = s->ag[op - 0x36][rs1 & 31];
    return;
  }
  // MOVXY reads the other block of the pair, MOVP the same block of the other pair
  if (op == 0x38 || op == 0x39) {
    if (!grp_ok(rd, n) || !grp_ok(rs1, n)) {
      l->illegal = 1;
      return;
    }
    int from = op == 0x38 ? b ^ 1 : b ^ 2;
    smg_wr_t *wr = wr_add(l, blk_file(b), 0, rd, n, 1);
    for (int i = 0; i < n; i++) wr->data[i] = s->cb[from][rs1 + i];
    return;
  }

  // logic group 2F-34
  int unary = op == 0x33 || op == 0x34;
  if (!grp_ok(rd, n) || !grp_ok(rs1, n) || (!unary && !grp_ok(rs2, n))) {
    l->illegal = 1;
    return;
  }
  smg_wr_t *wr = wr_add(l, blk_file(b), 0, rd, n, 1);
  for (int i = 0; i < n; i++) {
    uint32_t x = a[rs1 + i], y = unary ? 0 : a[rs2 + i], v;
    switch (op) {
      case 0x2F: v = x & y; break;
      case 0x30: v = x | y; break;
      case 0x31: v = x ^ y; break;
      case 0x32: v = x & ~y; break;
      case 0x33: v = ~x; break;
      default: v = x; break;
    }
    wr->data[i] = v;
  }
}

static uint32_t field_ext(uint32_t a, uint32_t b, int sgn) {
  uint32_t pos = b & 31, len = (b >> 8) & 31;
  if (len == 0) len = 32;
  uint64_t f = ((uint64_t)a >> pos) & (len == 32 ? 0xFFFFFFFFull : ((1ull << len) - 1));
  if (sgn && len < 32 && ((f >> (len - 1)) & 1)) f |= ~((1ull << len) - 1);
  return (uint32_t)f;
}

static uint32_t field_dep(uint32_t a, uint32_t b, uint32_t c) {
  uint32_t pos = b & 31, len = (b >> 8) & 31;
  if (len == 0) len = 32;
  uint64_t m = (len == 32 ? 0xFFFFFFFFull : ((1ull << len) - 1)) << pos;
  m &= 0xFFFFFFFFull;
  return (uint32_t)(((uint64_t)c & ~m) | (((uint64_t)a << pos) & m));
}

static void exec_shf(line_t *l, uint32_t w, int b) {
  const smg_state_t *s = l->s;
  int op = (int)BITS(w, 25, 20), rd = (int)BITS(w, 19, 14), rs1 = (int)BITS(w, 13, 8);
  int rs2 = (int)BITS(w, 7, 2), sz = (int)BITS(w, 1, 0);
  int n = 1 << sz;
  const uint32_t *a = s->cb[b];
  if (sz == 3 || op > 0x29) {
    l->illegal = 1;
    return;
  }
  int uses_b = !(op < 0x0C || op == 0x18 || op == 0x19 || (op >= 0x1F && op <= 0x22) || op == 0x26 || op == 0x27);
  if (op == 0x26 || op == 0x27) {
    if (sz > 1 || !grp_ok(rd, 2 * n) || !grp_ok(rs1, n)) {
      l->illegal = 1;
      return;
    }
    smg_wr_t *wr = wr_add(l, blk_file(b), 0, rd, 2 * n, 1);
    for (int i = 0; i < n; i++) {
      uint32_t x = a[rs1 + i];
      wr->data[2 * i] = op == 0x26 ? (uint32_t)sx(x & 0xFFFF, 16) : (x & 0xFFFF);
      wr->data[2 * i + 1] = op == 0x26 ? (uint32_t)sx(x >> 16, 16) : (x >> 16);
    }
    return;
  }
  if (!grp_ok(rd, n) || !grp_ok(rs1, n) || (uses_b && !grp_ok(rs2, n))) {
    l->illegal = 1;
    return;
  }
  smg_wr_t *wr = wr_add(l, blk_file(b), 0, rd, n, 1);
  for (int i = 0; i < n; i++) {
    uint32_t x = a[rs1 + i], y = uses_b ? a[rs2 + i] : 0, c = a[rd + i], v = 0;
    if (op < 0x18) {
      int k = (op / 3) % 4, lw = 32 >> (op % 3);
      for (int j = 0; j < 32 / lw; j++) {
        uint32_t amt = op < 0x0C ? ((uint32_t)rs2 & (uint32_t)(lw - 1)) : ((y >> (j * lw)) & lmask(lw));
        v |= shf_lane(k, x >> (j * lw), amt, lw) << (j * lw);
      }
    } else if (op <= 0x1B) {
      int lw = (op & 1) ? 16 : 32;
      for (int j = 0; j < 32 / lw; j++) {
        uint32_t amt = op <= 0x19 ? ((uint32_t)rs2 & (uint32_t)(lw - 1)) : ((y >> (j * lw)) & lmask(lw));
        v |= shf_lane(4, x >> (j * lw), amt, lw) << (j * lw);
      }
    } else {
      switch (op) {
        case 0x1C: v = field_ext(x, y, 0); break;
        case 0x1D: v = field_ext(x, y, 1); break;
        case 0x1E: v = field_dep(x, y, c); break;
        case 0x1F: v = (uint32_t)clz_lane(x, 32); break;
        case 0x20: v = (uint32_t)clz_lane(x & 0xFFFF, 16) | ((uint32_t)clz_lane(x >> 16, 16) << 16); break;
        case 0x21: v = (uint32_t)cls_lane(x, 32); break;
        case 0x22: v = (uint32_t)cls_lane(x & 0xFFFF, 16) | ((uint32_t)cls_lane(x >> 16, 16) << 16); break;
        case 0x23: v = (x & 0xFFFF) | (y << 16); break;
        case 0x24: v = (x >> 16) | (y & 0xFFFF0000u); break;
        case 0x25: v = ssat((int32_t)x, 16) | (ssat((int32_t)y, 16) << 16); break;
        case 0x28: v = (x & y) | (c & ~y); break;
        default: v = (x & 0xFF) | (((x >> 16) & 0xFF) << 8) | ((y & 0xFF) << 16) | (((y >> 16) & 0xFF) << 24); break;
      }
    }
    wr->data[i] = v;
  }
}

static uint64_t acc40(int64_t v) { return (uint64_t)v & 0xFFFFFFFFFFull; }

static int64_t acc_s(uint64_t a) {
  a &= 0xFFFFFFFFFFull;
  return (a >> 39) ? (int64_t)(a | 0xFFFFFF0000000000ull) : (int64_t)a;
}

static void exec_mac(line_t *l, uint32_t w, int b) {
  smg_state_t *s = l->s;
  int op = (int)BITS(w, 25, 20), rd = (int)BITS(w, 19, 14), rs1 = (int)BITS(w, 13, 8);
  int rs2 = (int)BITS(w, 7, 2), sz = (int)BITS(w, 1, 0);
  int n = 1 << sz;
  const uint32_t *a = s->cb[b];
  smg_accw_t *aw = &l->r->acc[b];
  if (sz == 3 || op > 0x3B) {
    l->illegal = 1;
    return;
  }

  // fp
  if (op <= 0x14) {
    if (!s->fpu_en) {
      l->illegal = 1;
      return;
    }
    int unary = op == 0x0E || op == 0x0F || op >= 0x11;
    int bcast = op >= 0x07 && op <= 0x0B;
    if (!grp_ok(rs1, n) || (op != 0x10 && !grp_ok(rd, n)) || (!unary && !bcast && !grp_ok(rs2, n))) {
      l->illegal = 1;
      return;
    }
    l->has_fp = 1;
    unsigned fl = 0;
    if (op == 0x10) {
      int eq = 1, lt = 1, le = 1, un = 0;
      for (int i = 0; i < n; i++) {
        int c = smg_fp_cmp(a[rs1 + i], a[rs2 + i], &fl);
        if (c != SMG_FCMP_EQ) eq = 0;
        if (c != SMG_FCMP_LT) lt = 0;
        if (c != SMG_FCMP_LT && c != SMG_FCMP_EQ) le = 0;
        if (c == SMG_FCMP_UN) un = 1;
      }
      flags_wr(l, blk_flags(b), eq, lt, le, un);
      l->fpfl |= fl;
      return;
    }
    smg_wr_t *wr = wr_add(l, blk_file(b), 0, rd, n, 1);
    int base_op = bcast ? op - 5 : op;
    for (int i = 0; i < n; i++) {
      uint32_t x = a[rs1 + i], y = bcast ? a[rs2] : (unary ? 0 : a[rs2 + i]), c = a[rd + i], v;
      switch (base_op) {
        case 0x00: v = smg_fp_add(x, y, l->rm, &fl); break;
        case 0x01: v = smg_fp_add(x, y ^ 0x80000000u, l->rm, &fl); break;
        case 0x02: v = smg_fp_mul(x, y, l->rm, &fl); break;
        case 0x03: v = smg_fp_fma(x, y, c, l->rm, &fl); break;
        case 0x04: v = smg_fp_fma(x ^ 0x80000000u, y, c, l->rm, &fl); break;
        case 0x05: v = smg_fp_fma(x ^ 0x80000000u, y, c ^ 0x80000000u, l->rm, &fl); break;
        case 0x06: v = smg_fp_fma(x, y, c ^ 0x80000000u, l->rm, &fl); break;
        case 0x0C: v = smg_fp_min(x, y, &fl); break;
        case 0x0D: v = smg_fp_max(x, y, &fl); break;
        case 0x0E: v = x & 0x7FFFFFFFu; break;
        case 0x0F: v = x ^ 0x80000000u; break;
        case 0x11: v = smg_fp_to_int(x, 0, l->rm, &fl); break;
        case 0x12: v = smg_fp_from_int(x, 0, l->rm, &fl); break;
        case 0x13: v = smg_fp_to_int(x, 31, l->rm, &fl); break;
        default: v = smg_fp_from_int(x, -31, l->rm, &fl); break;
      }
      wr->data[i] = v;
    }
    if (base_op >= 0x02 && base_op <= 0x06) l->fma_ops += (uint64_t)n;
    l->fpfl |= fl;
    return;
  }

  // complex
  if (op >= 0x15 && op <= 0x1A) {
    int base = rd & 7;
    if (sz > 1 || (rd >> 3) || base % (2 * n) || !grp_ok(rs1, n) || !grp_ok(rs2, n)) {
      l->illegal = 1;
      return;
    }
    int conj = op >= 0x18, act = (op - 0x15) % 3;
    for (int k = 0; k < n; k++) {
      int64_t ar = sx(a[rs1 + k], 16), ai = sx(a[rs1 + k] >> 16, 16);
      int64_t br = sx(a[rs2 + k], 16), bi = sx(a[rs2 + k] >> 16, 16);
      int64_t re = conj ? 2 * (ar * br + ai * bi) : 2 * (ar * br - ai * bi);
      int64_t im = conj ? 2 * (ai * br - ar * bi) : 2 * (ar * bi + ai * br);
      int64_t p[2] = {re, im};
      for (int h = 0; h < 2; h++) {
        int idx = base + 2 * k + h;
        int64_t old = acc_s(s->acc[b][idx]);
        int64_t v = act == 0 ? p[h] : act == 1 ? old + p[h] : old - p[h];
        aw->mask |= (uint8_t)(1u << idx);
        aw->data[idx] = acc40(v);
      }
    }
    l->mac_ops += 4u * (uint64_t)n;
    return;
  }

  // accumulator reads and write
  if (op >= 0x1B && op <= 0x1F) {
    int base = op == 0x1F ? (rd & 7) : (rs1 & 7);
    int lanes = (op <= 0x1C) ? 2 * n : n;
    if (base % lanes || !grp_ok(op == 0x1F ? rs1 : rd, n) || (op == 0x1F && ((rd >> 3) || !grp_ok(rs2, n)))) {
      l->illegal = 1;
      return;
    }
    if (op == 0x1F) {
      for (int k = 0; k < n; k++) {
        aw->mask |= (uint8_t)(1u << (base + k));
        aw->data[base + k] = ((uint64_t)(a[rs2 + k] & 0xFF) << 32) | a[rs1 + k];
      }
      return;
    }
    smg_wr_t *wr = wr_add(l, blk_file(b), 0, rd, n, 1);
    for (int k = 0; k < n; k++) {
      uint32_t v;
      if (op <= 0x1C) {
        uint32_t h[2];
        for (int j = 0; j < 2; j++) {
          int64_t A = acc_s(s->acc[b][base + 2 * k + j]);
          if (op == 0x1B) A += 1 << 15;
          h[j] = ssat(A >> 16, 16);
        }
        v = h[0] | (h[1] << 16);
      } else if (op == 0x1D) {
        v = ssat(acc_s(s->acc[b][base + k]), 32);
      } else {
        v = (uint32_t)sx((uint32_t)(s->acc[b][base + k] >> 32) & 0xFF, 8);
      }
      wr->data[k] = v;
    }
    return;
  }
  if (op == 0x3B) {
    int base = rs1 & 7;
    if (base % n || !grp_ok(rd, n)) {
      l->illegal = 1;
      return;
    }
    smg_wr_t *wr = wr_add(l, blk_file(b), 0, rd, n, 1);
    for (int k = 0; k < n; k++) wr->data[k] = (uint32_t)s->acc[b][base + k];
    return;
  }

  // 16-bit macs
  int k = op - 0x20, bsel = k / 9, kind = (k % 9) / 3, act = k % 3;
  int base = rd & 7, lanes = 2 * n;
  if ((rd >> 3) || base % lanes || !grp_ok(rs1, n) || (bsel == 0 && !grp_ok(rs2, n))) {
    l->illegal = 1;
    return;
  }
  for (int j = 0; j < lanes; j++) {
    uint32_t ah = (a[rs1 + j / 2] >> (16 * (j % 2))) & 0xFFFF;
    uint32_t bh = bsel == 0 ? (a[rs2 + j / 2] >> (16 * (j % 2))) & 0xFFFF : (a[rs2] >> (16 * (bsel - 1))) & 0xFFFF;
    int64_t p;
    if (kind == 1)
      p = (int64_t)ah * (int64_t)bh;
    else
      p = sx(ah, 16) * sx(bh, 16) * (kind == 2 ? 2 : 1);
    int idx = base + j;
    int64_t old = acc_s(s->acc[b][idx]);
    int64_t v = act == 0 ? p : act == 1 ? old + p : old - p;
    aw->mask |= (uint8_t)(1u << idx);
    aw->data[idx] = acc40(v);
  }
  l->mac_ops += (uint64_t)lanes;
}

/* half-precision fp */

static uint16_t half_of(uint32_t w, int h) { return (uint16_t)(w >> (16 * h)); }

static uint16_t hfp_lane(int k, int fmt, uint16_t x, uint16_t y, uint16_t c, int rm, unsigned *fl) {
  switch (k) {
    case 0x0: return smg_half_add(fmt, x, y, rm, fl);
    case 0x1: return smg_half_sub(fmt, x, y, rm, fl);
    case 0x2: return smg_half_mul(fmt, x, y, rm, fl);
    case 0x3: return smg_half_fma(fmt, x, y, c, rm, fl);
    case 0x4: return smg_half_fms(fmt, x, y, c, rm, fl);
    case 0x5: return smg_half_fnma(fmt, x, y, c, rm, fl);
    case 0x6: return smg_half_fnms(fmt, x, y, c, rm, fl);
    case 0xC: return smg_half_min(fmt, x, y, fl);
    case 0xD: return smg_half_max(fmt, x, y, fl);
    case 0xE: return smg_half_abs(x);
    default: return smg_half_neg(x);
  }
}

static void exec_hfp(line_t *l, uint32_t w, int b) {
  const smg_state_t *s = l->s;
  int op = (int)BITS(w, 25, 20), rd = (int)BITS(w, 19, 14), rs1 = (int)BITS(w, 13, 8);
  int rs2 = (int)BITS(w, 7, 2), sz = (int)BITS(w, 1, 0);
  int n = 1 << sz;
  const uint32_t *a = s->cb[b];
  if (!s->fpu_en || sz == 3 || op >= 0x38) {
    l->illegal = 1;
    return;
  }

  // operand shape
  int k = op & 0xF;
  int packed = op < 0x20, wide = op >= 0x20 && op < 0x30, cmp = op == 0x30 || op == 0x31;
  int to_half = op == 0x32 || op == 0x33, to_single = op >= 0x34;
  int fmt = packed ? op >> 4 : wide ? (op >> 3) & 1 : to_single ? (op >> 1) & 1 : op & 1;
  int bcast = (packed && k >= 0x7 && k <= 0xB) || (wide && ((op >> 2) & 1));
  int a_only = (packed && k >= 0xE) || to_single;
  if (!grp_ok(rs1, n) || (!cmp && !grp_ok(rd, n)) || (!bcast && !a_only && !grp_ok(rs2, n))) {
    l->illegal = 1;
    return;
  }
  l->has_fp = 1;
  unsigned fl = 0;

  if (cmp) {
    int eq = 1, lt = 1, le = 1, un = 0;
    for (int j = 0; j < 2 * n; j++) {
      int c = smg_half_cmp(fmt, half_of(a[rs1 + j / 2], j % 2), half_of(a[rs2 + j / 2], j % 2), &fl);
      if (c != SMG_FCMP_EQ) eq = 0;
      if (c != SMG_FCMP_LT) lt = 0;
      if (c != SMG_FCMP_LT && c != SMG_FCMP_EQ) le = 0;
      if (c == SMG_FCMP_UN) un = 1;
    }
    flags_wr(l, blk_flags(b), eq, lt, le, un);
    l->fpfl |= fl;
    return;
  }

  smg_wr_t *wr = wr_add(l, blk_file(b), 0, rd, n, 1);
  for (int i = 0; i < n; i++) {
    uint32_t x = a[rs1 + i], y = a_only ? 0 : bcast ? a[rs2] : a[rs2 + i], c = a[rd + i], v = 0;
    if (packed) {
      int base_k = bcast ? k - 5 : k;
      for (int h = 0; h < 2; h++) {
        uint16_t yb = half_of(y, bcast ? 0 : h);
        v |= (uint32_t)hfp_lane(base_k, fmt, half_of(x, h), yb, half_of(c, h), l->rm, &fl) << (16 * h);
      }
    } else if (wide) {
      int h = (op >> 1) & 1;
      if (op & 1)
        v = smg_half_fms_wide(fmt, half_of(x, h), half_of(y, h), c, l->rm, &fl);
      else
        v = smg_half_fma_wide(fmt, half_of(x, h), half_of(y, h), c, l->rm, &fl);
    } else if (to_half) {
      v = smg_half_from_fp32(fmt, x, l->rm, &fl) | ((uint32_t)smg_half_from_fp32(fmt, y, l->rm, &fl) << 16);
    } else {
      v = smg_half_to_fp32(fmt, half_of(x, op & 1), &fl);
    }
    wr->data[i] = v;
  }

  // counted events
  if (packed && k >= 0x2 && k <= 0xB) l->hfma_ops += 2u * (uint64_t)n;
  if (wide) l->fma_ops += (uint64_t)n;
  l->fpfl |= fl;
}

/* address units */

static void exec_agu(line_t *l, uint32_t w, uint32_t immx, int has_immx) {
  const smg_state_t *s = l->s;
  int u = (int)BITS(w, 27, 27), op = (int)BITS(w, 26, 22), rd = (int)BITS(w, 21, 17);
  int rs1 = (int)BITS(w, 16, 12), i = (int)BITS(w, 11, 11);
  uint32_t imm11 = BITS(w, 10, 0);
  const uint32_t *g = s->ag[u];
  uint32_t v = i ? (has_immx ? (immx << 11) | imm11 : (uint32_t)sx(imm11, 11)) : g[imm11 & 31];
  uint32_t x = g[rs1], r = 0;
  int file = SMG_RF_J + u;
  switch (op) {
    case 0: r = x + v; break;
    case 1: r = x - v; break;
    case 2: r = x & v; break;
    case 3: r = x | v; break;
    case 4: r = x ^ v; break;
    case 5: r = x << (v & 31); break;
    case 6: r = x >> (v & 31); break;
    case 7: r = (uint32_t)((int32_t)x >> (v & 31)); break;
    case 8: r = (int32_t)x < (int32_t)v ? x : v; break;
    case 9: r = (int32_t)x > (int32_t)v ? x : v; break;
    case 10:
    case 11: {
      if (rd != 0) {
        l->illegal = 1;
        return;
      }
      int lt = op == 10 ? (int32_t)x < (int32_t)v : x < v;
      flags_wr(l, 2 + u, x == v, lt, lt || x == v, 0);
      return;
    }
    case 12: r = v; break;
    case 13:
    case 14: {
      if (rd >> 3) {
        l->illegal = 1;
        return;
      }
      smg_wr_t *wr = wr_add(l, op == 13 ? SMG_RF_JB : SMG_RF_JL, u, rd & 7, 1, 1);
      wr->data[0] = v;
      return;
    }
    case 15: r = s->base[u][rs1 & 7]; break;
    case 16: r = s->len[u][rs1 & 7]; break;
    case 17:
    case 18:
      if (i) {
        l->illegal = 1;
        return;
      }
      r = s->cb[op - 17][imm11 & 63];
      break;
    case 19: r = s->ag[u ^ 1][rs1]; break;
    default: l->illegal = 1; return;
  }
  smg_wr_t *wr = wr_add(l, file, 0, rd, 1, 1);
  wr->data[0] = r;
}

/* a load's view of a data-memory word with the EN of the line; alt is the value a repair that may
   have happened gives instead */
static uint32_t ecc_word(line_t *l, int u, uint32_t a, uint32_t *alt) {
  uint32_t v = smg_rd32(l->s, a), d;
  uint64_t m = smg_ecc_mask(l->s, a);
  uint8_t syn;
  *alt = v;
  if (!m) return v;
  int cls = smg_ecc_view(m, v, smg_ecc_en(l->s), &d, alt, &syn);
  if (cls == SMG_ECC_UE && (!l->ecc_ue[u] || a < l->ecc_ue_addr[u])) {
    l->ecc_ue[u] = 1;
    l->ecc_ue_addr[u] = a;
    l->ecc_ue_syn[u] = syn;
  }
  if (cls == SMG_ECC_CE) {
    int certain = !(m & SMG_FLIP_MAYBE);
    if (!l->ecc_ce[u] || a < l->ecc_ce_addr[u]) {
      l->ecc_ce_addr[u] = a;
      l->ecc_ce_syn[u] = syn;
    }
    l->ecc_ce[u] = l->ecc_ce[u] == 0 ? 1 + certain : (l->ecc_ce[u] == 2 && certain ? 2 : 1);
  }
  return d;
}

/* a word of a load, which a DAB load may place on a half-word boundary */
static uint32_t ecc_load32(line_t *l, int u, uint32_t a, uint32_t *alt) {
  uint32_t k = a & 3u, alt0, alt1;
  if (!k) return ecc_word(l, u, a, alt);
  uint32_t lo = ecc_word(l, u, a - k, &alt0), hi = ecc_word(l, u, a - k + 4u, &alt1);
  *alt = (alt0 >> (8u * k)) | (alt1 << (32u - 8u * k));
  return (lo >> (8u * k)) | (hi << (32u - 8u * k));
}

/* a register of the load takes the repaired value when the core returned it */
static void take_alt(line_t *l, smg_wr_t *w, int k, uint32_t alt) {
  uint32_t v;
  if (w->data[k] != alt && seen_value(l, w->file, w->index + k, &v) && v == alt) w->data[k] = alt;
}

static uint32_t rev32(uint32_t x) {
  x = ((x >> 1) & 0x55555555u) | ((x & 0x55555555u) << 1);
  x = ((x >> 2) & 0x33333333u) | ((x & 0x33333333u) << 2);
  x = ((x >> 4) & 0x0F0F0F0Fu) | ((x & 0x0F0F0F0Fu) << 4);
  x = ((x >> 8) & 0x00FF00FFu) | ((x & 0x00FF00FFu) << 8);
  return (x >> 16) | (x << 16);
}

static uint32_t circ(uint32_t q, uint32_t b, uint32_t len) {
  if (q >= b + len) return q - len;
  if (q < b) return q + len;
  return q;
}

/* writes words first .. first + count - 1 of a load to a register group */
static void load_wr(line_t *l, int file, int reg, const uint32_t *data, const uint32_t *alt, int first, int count) {
  smg_wr_t *wr = wr_add(l, file, 0, reg, count, 1);
  memcpy(wr->data, data + first, sizeof(uint32_t) * (size_t)count);
  for (int i = 0; i < count; i++) take_alt(l, wr, i, alt[first + i]);
}

static void exec_mem(line_t *l, uint32_t w, int pf, uint32_t immx, int has_immx) {
  smg_state_t *s = l->s;
  int u = (int)BITS(w, 27, 27), st = (int)BITS(w, 26, 26), n = 1 << BITS(w, 25, 24);
  int route = (int)BITS(w, 23, 21), dab = (int)BITS(w, 20, 20), reg = (int)BITS(w, 19, 14);
  int ptr = (int)BITS(w, 13, 9), mode = (int)BITS(w, 8, 6);
  uint32_t imm6 = BITS(w, 5, 0);
  int quarter = route == 6, agr = route == 4 || route == 5;

  // encoding rules
  int bad = route == 7 || mode == 7 || (st && route == 3) || (route == 2 && n < 2) ||
            (dab && (st || agr)) || ((mode == 2 || mode == 3) && ptr >= 8);
  if (quarter && (smg_blocks(s) != 4 || st || n < 4)) bad = 1;
  int half = route == 2 ? n / 2 : quarter ? n / 4 : n;
  if (agr && (reg & 0x20)) bad = 1;
  if (st && agr && route - 4 != u) bad = 1;
  /* a post-modified pointer that is also a load target is written twice */
  if (!st && mode <= 4 && agr && route - 4 == u && ptr >= (reg & 31) && ptr < (reg & 31) + n) bad = 1;
  if (!bad && !grp_ok(reg, half)) bad = 1;

  // pair fields allowed by route and direction
  if (pf == 3 || (agr && pf) || (quarter && pf != 2) || (st && pf == 2)) bad = 1;
  if (bad) {
    l->illegal = 1;
    return;
  }

  uint32_t p = s->ag[u][ptr];
  uint32_t m = s->ag[u][imm6 & 31];
  uint32_t off = has_immx ? ((immx << 6) | imm6) * 2u : (uint32_t)(sx(imm6, 6) * 2);
  uint32_t addr = p, np = p;
  int post = 1;
  switch (mode) {
    case 0: np = p + off; break;
    case 1: np = p + m; break;
    case 2: np = circ(p + off, s->base[u][ptr], s->len[u][ptr]); break;
    case 3: np = circ(p + m, s->base[u][ptr], s->len[u][ptr]); break;
    case 4: np = rev32(rev32(p) + rev32(m)); break;
    case 5: addr = p + off; post = 0; break;
    default: addr = p + m; post = 0; break;
  }
  uint32_t bytes = 4u * (uint32_t)n;

  // info for the generator
  if (l->info && l->info->nacc < 2) {
    int k = l->info->nacc++;
    l->info->acc[k].port = u;
    l->info->acc[k].store = st;
    l->info->acc[k].addr = addr;
    l->info->acc[k].bytes = bytes;
    l->info->acc[k].ext = 0;
  }

  // alignment and range
  int faulted = 0;
  if (dab ? (addr & 1) : (addr & 3)) {
    fault(l, SMG_EXC_MISALIGN, u, addr);
    faulted = 1;
  }
  uint64_t lo = addr, hi = (uint64_t)addr + bytes;
  int in_dmem = lo - SMG_DMEM_BASE < SMG_DMEM_SIZE && hi - SMG_DMEM_BASE <= SMG_DMEM_SIZE;
  int touch_dmem = lo < (uint64_t)SMG_DMEM_BASE + SMG_DMEM_SIZE && hi > SMG_DMEM_BASE;
  int touch_ptcm = lo < (uint64_t)SMG_PTCM_BASE + SMG_PTCM_SIZE && hi > SMG_PTCM_BASE;
  int ext = 0;
  int hole = 0;
  for (uint32_t b = 0; in_dmem && b < bytes; b++) hole |= smg_in_hole(s, addr + b);
  if (hole) {
    fault(l, SMG_EXC_ACCESS, u, addr);
    faulted = 1;
  }
  if (!in_dmem) {
    if (touch_dmem || touch_ptcm || (lo >> 5) != ((hi - 1) >> 5)) {
      fault(l, SMG_EXC_ACCESS, u, addr);
      faulted = 1;
    } else {
      ext = 1;
      if (l->info) l->info->acc[l->info->nacc - 1].ext = 1;
      l->ext_n++;
      l->ext_valid[u] = 1;
      l->ext_addr[u] = addr;
      l->ext_store[u] = st;
      l->ext_cached[u] = smg_cached(s, addr);
      l->ext_bytes[u] = bytes;
    }
  }

  if (post) {
    smg_wr_t *wr = wr_add(l, SMG_RF_J + u, 0, ptr, 1, 1);
    wr->data[0] = np;
  }
  /* a faulting load still names its targets, so that a second write to one of them is illegal */
  if (faulted && st) return;

  uint32_t data[8];
  int pair = pf == 1 ? 2 : 0;
  if (st) {
    switch (route) {
      case 0:
      case 1:
        for (int i = 0; i < n; i++) data[i] = s->cb[pair + route][reg + i];
        break;
      case 2:
        for (int i = 0; i < n / 2; i++) {
          data[i] = s->cb[pair][reg + i];
          data[n / 2 + i] = s->cb[pair + 1][reg + i];
        }
        break;
      default:
        for (int i = 0; i < n; i++) data[i] = s->ag[route - 4][reg + i];
        break;
    }
    smg_st_t *sr = &l->r->st[u];
    sr->valid = 1;
    sr->uncached = (uint8_t)ext;
    sr->count = (uint8_t)n;
    sr->addr = addr;
    for (int i = 0; i < n; i++) sr->data[i] = data[i];
    return;
  }

  // load from the state before the line, through the code
  uint32_t alt[8];
  for (int i = 0; i < n; i++) {
    uint32_t a = addr + 4u * (uint32_t)i;
    alt[i] = 0;
    data[i] = faulted ? 0u : ext ? smg_rd32(s, a) : ecc_load32(l, u, a, &alt[i]);
    if (faulted || ext) alt[i] = data[i];
  }
  // pair field 0 names pair 0, 1 pair 1 and 2 both
  int first = l->r->nwr;
  for (int q = 0; q < 2 && !agr && !quarter; q++) {
    if (pf != 2 && 2 * q != pair) continue;
    switch (route) {
      case 0:
      case 1: load_wr(l, blk_file(2 * q + route), reg, data, alt, 0, n); break;
      case 2:
        load_wr(l, blk_file(2 * q), reg, data, alt, 0, n / 2);
        load_wr(l, blk_file(2 * q + 1), reg, data, alt, n / 2, n / 2);
        break;
      default:
        load_wr(l, blk_file(2 * q), reg, data, alt, 0, n);
        load_wr(l, blk_file(2 * q + 1), reg, data, alt, 0, n);
        break;
    }
  }
  if (quarter)
    for (int b = 0; b < 4; b++) load_wr(l, blk_file(b), reg, data, alt, b * n / 4, n / 4);
  if (agr) load_wr(l, SMG_RF_J + route - 4, reg, data, alt, 0, n);

  // external loads may be taken from the record
  if (ext && !faulted && ext_volatile && l->seen) {
    for (int e = first; e < l->r->nwr; e++) {
      smg_wr_t *x = &l->r->wr[e];
      for (int i = 0; i < x->count; i++) {
        uint32_t v;
        if (seen_value(l, x->file, x->index + i, &v)) x->data[i] = v;
      }
    }
  }
}

/* sequencer */

/* pair 1 tests ZF and WF in place of XF and YF */
static int cond_true(const smg_state_t *s, int c, int pair1) {
  int f;
  if (c < 4)
    f = (s->flags[pair1 ? 4 : 0] >> c) & 1;
  else if (c < 8)
    f = (s->flags[pair1 ? 5 : 1] >> (c - 4)) & 1;
  else if (c < 11)
    f = (s->flags[2] >> (c - 8)) & 1;
  else if (c < 14)
    f = (s->flags[3] >> (c - 11)) & 1;
  else
    f = 1;
  return f;
}

static void exec_seq(line_t *l, uint32_t w, int pf, uint32_t immx, int has_immx) {
  smg_state_t *s = l->s;
  int op = (int)BITS(w, 27, 24);
  uint32_t pay = BITS(w, 23, 0);
  uint32_t next = l->pc + 4u * (uint32_t)l->count;

  // only a BR on XF or YF takes a pair field, and then only 1
  if (pf && (op != 6 || pf != 1 || BITS(w, 22, 19) >= 8)) {
    l->illegal = 1;
    return;
  }
  switch (op) {
    case 0:
      if (pay) l->illegal = 1;
      break;
    case 1:
    case 2: {
      uint32_t off = has_immx ? (immx << 24) | pay : (uint32_t)sx(pay, 24);
      l->transfer = 1;
      l->target = l->pc + 4u * off;
      if (op == 2) wr_add(l, SMG_RF_J, 0, 31, 1, 1)->data[0] = next;
      break;
    }
    case 3:
    case 4: {
      l->transfer = 1;
      l->target = s->ag[(pay >> 5) & 1][pay & 31] & ~3u;
      if (op == 4) wr_add(l, SMG_RF_J, 0, 31, 1, 1)->data[0] = next;
      break;
    }
    case 5:
      l->transfer = 1;
      l->target = s->ag[0][31] & ~3u;
      break;
    case 6: {
      int c = (int)BITS(w, 22, 19), inv = (int)BITS(w, 23, 23);
      uint32_t off19 = BITS(w, 18, 0);
      if (c == 15) {
        l->illegal = 1;
        break;
      }
      if (cond_true(s, c, pf == 1) ^ inv) {
        uint32_t off = has_immx ? (immx << 19) | off19 : (uint32_t)sx(off19, 19);
        l->transfer = 1;
        l->target = l->pc + 4u * off;
      }
      break;
    }
    case 7: {
      int num = (int)BITS(w, 23, 23), creg = (int)BITS(w, 22, 22);
      uint32_t count;
      if (creg)
        count = s->ag[0][BITS(w, 21, 17)];
      else
        count = has_immx ? (immx << 10) | BITS(w, 21, 12) : BITS(w, 21, 12);
      if (count == 0) count = 1;
      wr_add(l, SMG_RF_SYS, 0, SMG_SR_LC0 + num, 1, 1)->data[0] = count;
      wr_add(l, SMG_RF_SYS, 0, SMG_SR_LS0 + num, 1, 1)->data[0] = next;
      wr_add(l, SMG_RF_SYS, 0, SMG_SR_LE0 + num, 1, 1)->data[0] = l->pc + 4u * BITS(w, 11, 0);
      break;
    }
    case 8: {
      int idx = (int)BITS(w, 23, 16);
      uint32_t v = s->ag[0][pay & 31];
      uint32_t mk = sr_mask(idx);
      if (idx == SMG_SR_ECCSTAT) {
        l->ecc_stat_wr = 1;
        l->ecc_stat_val = v;
      }
      if (idx == SMG_SR_ECCCTL) {
        uint32_t ilog = (v >> 8) & 0x1Fu;
        ilog = ilog < 4 ? 4 : ilog > 16 ? 16 : ilog;
        l->ecc_ctl_wr = 1;
        l->ecc_ctl_val = v;
        wr_add(l, SMG_RF_SYS, 0, idx, 1, 1)->data[0] = (v & (SMG_ECCCTL_EN | SMG_ECCCTL_SCRUB)) | (ilog << 8);
      } else if (smg_sr_volatile(idx))
        wr_add(l, SMG_RF_SYS, 0, idx, 1, 1)->data[0] = v;
      else if (idx == SMG_SR_ICCTL && s->icache_en) {
        wr_add(l, SMG_RF_SYS, 0, idx, 1, 1)->data[0] = v & SMG_ICCTL_INV;
        l->icache_inv = (v & SMG_ICCTL_INV) != 0;
      } else if (idx == SMG_SR_DCCTL) {
        if (!s->dcache_en) break;
        wr_add(l, SMG_RF_SYS, 0, idx, 1, 1)->data[0] = v & SMG_DCCTL_EN;
        l->dcctl_wr = 1;
        l->dcctl_val = v;
      } else if (mk)
        wr_add(l, SMG_RF_SYS, 0, idx, 1, 1)->data[0] = v & mk;
      break;
    }
    case 9: {
      int idx = (int)BITS(w, 23, 16);
      uint32_t v = sr_read(s, idx);
      if (smg_sr_volatile(idx)) {
        v = 0;
        int seen = seen_value(l, SMG_RF_J, (int)(pay & 31), &v);
        if (seen && idx == SMG_SR_ECCSTAT) {
          smg_ecc_stat_check(s, v);
          s->ecc.stat_read = 1;
          s->ecc.stat_value = v;
        }
        if (seen && idx == SMG_SR_ECCADDR) smg_ecc_addr_check(s, v);
      }
      if (idx == SMG_SR_DC_REFILL) l->refill_mfs = l->r->nwr + 1;
      wr_add(l, SMG_RF_J, 0, (int)(pay & 31), 1, 1)->data[0] = v;
      break;
    }
    case 10: l->idle = 1; break;
    case 11:
      l->trap = 1;
      l->trap_code = (int)(pay & 0xFF);
      break;
    case 12: {
      uint32_t act = (s->sr[SMG_SR_STATUS] >> 8) & 0xFF;
      if (!act) {
        l->illegal = 1;
        break;
      }
      int p = 31 - __builtin_clz(act);
      l->transfer = 1;
      l->target = s->sr[SMG_SR_RETI0 + p];
      wr_add(l, SMG_RF_SYS, 0, SMG_SR_STATUS, 1, 1)->data[0] = sr_read(s, SMG_SR_STATUS) & ~(1u << (8 + p));
      break;
    }
    case 13:
      if (!(s->sr[SMG_SR_STATUS] & SMG_STATUS_EXC)) {
        l->illegal = 1;
        break;
      }
      l->transfer = 1;
      l->target = s->sr[SMG_SR_EPC];
      wr_add(l, SMG_RF_SYS, 0, SMG_SR_STATUS, 1, 1)->data[0] = sr_read(s, SMG_SR_STATUS) & ~SMG_STATUS_EXC;
      break;
    default: l->illegal = 1; break;
  }
}

/* line */

static int is_pair(uint32_t w) { return BITS(w, 30, 28) == CLS_SEQ && BITS(w, 27, 24) == SEQ_PAIR; }

static int has_imm_field(uint32_t w) {
  int cls = (int)BITS(w, 30, 28);
  switch (cls) {
    case CLS_ALU: return BITS(w, 25, 20) == 0x35;
    case CLS_AGU: return BITS(w, 11, 11) == 1;
    case CLS_MEM: {
      uint32_t mode = BITS(w, 8, 6);
      return mode == 0 || mode == 2 || mode == 5;
    }
    case CLS_SEQ: {
      uint32_t op = BITS(w, 27, 24);
      return op == 1 || op == 2 || op == 6 || (op == 7 && !BITS(w, 22, 22));
    }
    default: return 0;
  }
}

static int fetch_word(smg_state_t *s, uint32_t a, uint32_t *w) {
  if (in_range(a, SMG_PTCM_BASE, SMG_PTCM_SIZE)) {
    if (smg_in_hole(s, a)) return 0;
    *w = smg_rd32(s, a);
    return 1;
  }
  if (!s->icache_en || smg_ext_error(a) || in_range(a, SMG_DMEM_BASE, SMG_DMEM_SIZE)) return 0;
  *w = smg_rd32(s, a);
  if (ext_find(&s->fetch_old, a >> 12) >= 0) {
    uint32_t old = 0;
    for (uint32_t i = 0; i < 4; i++) old |= (uint32_t)smg_ext_rd8(&s->fetch_old, a + i) << (8 * i);
    if (old != *w && !s->fetch_undefined) {
      s->fetch_undefined = 1;
      s->fetch_undefined_addr = a;
    }
    *w = old;
  }
  return 1;
}

static void apply(smg_state_t *s, const smg_rec_t *r) {
  for (int e = 0; e < r->nwr; e++) {
    const smg_wr_t *w = &r->wr[e];
    for (int i = 0; i < w->count; i++) {
      int idx = w->index + i;
      uint32_t v = w->data[i];
      switch (w->file) {
        case SMG_RF_X:
        case SMG_RF_Y: s->cb[w->file][idx & 63] = v; break;
        case SMG_RF_Z:
        case SMG_RF_W: s->cb[2 + w->file - SMG_RF_Z][idx & 63] = v; break;
        case SMG_RF_J:
        case SMG_RF_K: s->ag[w->file - SMG_RF_J][idx & 31] = v; break;
        case SMG_RF_JB: s->base[w->kbank][idx & 7] = v; break;
        case SMG_RF_JL: s->len[w->kbank][idx & 7] = v; break;
        case SMG_RF_FLAGS:
          if (idx < 6) s->flags[idx] = (uint8_t)(v & 0xF);
          break;
        default:
          if (!smg_sr_volatile(idx)) s->sr[idx & 0xFF] = v & sr_mask(idx);
          break;
      }
    }
  }
  for (int b = 0; b < SMG_BLOCKS_MAX; b++)
    for (int i = 0; i < 8; i++)
      if ((r->acc[b].mask >> i) & 1) s->acc[b][i] = r->acc[b].data[i] & 0xFFFFFFFFFFull;

  // port 1 lands after port 0 when both stores hit one byte
  for (int p = 0; p < 2; p++) {
    const smg_st_t *st = &r->st[p];
    if (!st->valid) continue;
    for (int i = 0; i < st->count; i++) {
      uint32_t a = st->addr + 4u * (uint32_t)i;
      if (st->uncached && !smg_ext_error(a)) ext_keep_old(s, a);
      smg_wr32(s, a, st->data[i]);
    }
  }
}

/* 1 when a fault-mode watchpoint matches; the lowest port wins. halt is set by a halt-mode match */
static int watch_eval(const smg_watch_t *w, const smg_info_t *info, int *port, uint32_t *addr, int *halt) {
  int hit = 0;
  *halt = 0;
  for (int k = 0; k < info->nacc; k++) {
    uint64_t lo = info->acc[k].addr;
    uint64_t hi = lo + info->acc[k].bytes - 1u;
    for (int n = 0; n < 2; n++) {
      uint32_t c = (w->ctrl >> (4 * n)) & 0xFu;
      if (!(c & 1u) || !(c & (info->acc[k].store ? 4u : 2u))) continue;
      if (hi < w->lo[n] || lo > w->hi[n]) continue;
      if (c & 8u) {
        *halt = 1;
      } else if (!hit || info->acc[k].port < *port) {
        hit = 1;
        *port = info->acc[k].port;
        *addr = info->acc[k].addr;
      }
    }
  }
  return hit;
}

/* The errors of a line's loads are reported as it leaves E4, by a commit or any exception, after a
   write-1-to-clear of ECCSTAT in the same line. A line stopped by another cause may or may not have
   read memory, so its events are only possible. */
static void ecc_line_events(smg_state_t *s, line_t *l, int reads_sure) {
  if (l->ecc_stat_wr && !l->fcause) smg_ecc_stat_write(s, l->ecc_stat_val);
  for (int u = 0; u < 2; u++) {
    int ce = l->ecc_ce[u] != 0, ue = l->ecc_ue[u];
    if (!ce && !ue) continue;
    uint32_t a = ue ? l->ecc_ue_addr[u] : l->ecc_ce_addr[u];
    uint8_t syn = ue ? l->ecc_ue_syn[u] : l->ecc_ce_syn[u];
    smg_ecc_event(s, ce, reads_sure && l->ecc_ce[u] == 2, ue, reads_sure, a, syn);
    if (ce) smg_ecc_row_found(s, l->ecc_ce_addr[u]);
  }
}

/* data cache and bus */

static uint32_t dc_set(const smg_state_t *s, uint32_t a) { return (a / SMG_DCACHE_LINE) & (s->dcache_sets - 1u); }

static void bus_add(line_t *l, int write, int refill, uint32_t addr, uint32_t bytes) {
  smg_info_t *in = l->info;
  if (in->nbus >= SMG_BUS_MAX) return;
  smg_bus_t *b = &in->bus[in->nbus++];
  b->write = write;
  b->refill = refill;
  b->addr = addr;
  b->size = smg_bus_size(addr, bytes);
}

/* A line's transfers in the order E4 makes them: the refills of its cached loads, port 0 first, then
   its one access with side effects. A fill stays when a later transfer of the line faults. */
static int bus_line(line_t *l) {
  smg_state_t *s = l->s;
  int filled = -1;
  uint32_t filled_line = 0;
  for (int u = 0; u < 2; u++) {
    if (!l->ext_valid[u] || l->ext_store[u] || !l->ext_cached[u]) continue;
    uint32_t a = l->ext_addr[u], set = dc_set(s, a), line = a / SMG_DCACHE_LINE;
    if (filled >= 0) {
      if (line == filled_line) continue;
      if ((uint32_t)filled == set) l->info->dc_stale++;
    }
    int w = smg_dcache_way(s, a);
    if (w >= 0) {
      l->hit_way[u] = w;
      l->info->dc_hits++;
      continue;
    }

    // miss: one line-aligned read of 32 bytes, counted whatever its response
    l->info->dc_misses++;
    bus_add(l, 0, 1, line * SMG_DCACHE_LINE, SMG_DCACHE_LINE);
    l->refills++;
    s->sr[SMG_SR_DC_REFILL]++;
    if (smg_ext_error(a)) {
      fault(l, SMG_EXC_AXI, u, a);
      return 1;
    }
    int v = !s->dc.valid[set][0] ? 0 : !s->dc.valid[set][1] ? 1 : s->dc.lru[set];
    s->dc.valid[set][v] = 1;
    s->dc.line[set][v] = line;
    s->dc.lru[set] = (uint8_t)(v ^ 1);
    filled = (int)set;
    filled_line = line;
  }

  for (int u = 0; u < 2; u++) {
    if (!l->ext_valid[u] || (!l->ext_store[u] && l->ext_cached[u])) continue;
    uint32_t a = l->ext_addr[u];
    bus_add(l, l->ext_store[u], 0, a, l->ext_bytes[u]);
    int w = l->ext_store[u] && l->ext_cached[u] ? smg_dcache_way(s, a) : -1;
    if (smg_ext_error(a)) {
      if (w >= 0) s->dc.valid[dc_set(s, a)][w] = 0;
      fault(l, SMG_EXC_AXI, u, a);
      return 1;
    }
    if (w >= 0) s->dc.lru[dc_set(s, a)] = (uint8_t)(w ^ 1);
  }
  return 0;
}

static void enter_exception(smg_state_t *s, smg_rec_t *r) {
  if (s->sr[SMG_SR_STATUS] & SMG_STATUS_EXC) {
    r->next_pc = r->pc;
    s->halted = 1;
    return;
  }
  s->sr[SMG_SR_EPC] = r->pc;
  s->sr[SMG_SR_ECAUSE] = (uint32_t)r->cause | ((uint32_t)r->detail << 8);
  s->sr[SMG_SR_EADDR] = r->fault_addr;
  s->sr[SMG_SR_STATUS] |= SMG_STATUS_EXC;
  s->pc = s->sr[SMG_SR_EVEC] & ~3u;
  r->next_pc = s->pc;
}

int smg_step(smg_state_t *s, const smg_rec_t *seen, smg_rec_t *r, smg_info_t *info) {
  line_t l;
  smg_info_t own;
  if (!info) info = &own;
  memset(&l, 0, sizeof(l));
  memset(r, 0, sizeof(*r));
  memset(info, 0, sizeof(*info));
  l.s = s;
  l.seen = seen;
  l.r = r;
  l.info = info;
  l.pc = s->pc;
  l.rm = (int)(s->sr[SMG_SR_FPCR] & 7);
  s->fetch_undefined = 0;
  s->ecc.why[0] = 0;
  s->ecc.stat_read = 0;
  if (l.rm > 4) l.rm = 0;
  r->kind = SMG_REC_COMMIT;
  r->pc = s->pc;

  // fetch up to the last bit
  uint32_t words[4];
  int count = 0, fetch_err = 0, too_long = 1;
  for (int i = 0; i < 4; i++) {
    uint32_t w = 0;
    if (!fetch_word(s, s->pc + 4u * (uint32_t)i, &w)) {
      fetch_err = 1;
      break;
    }
    words[count++] = w;
    if (w >> 31) {
      too_long = 0;
      break;
    }
  }
  l.count = count;
  r->count = count;
  if (info) {
    info->count = count;
    memcpy(info->words, words, sizeof(uint32_t) * (size_t)count);
  }

  if (fetch_err) {
    fault(&l, SMG_EXC_FETCH, 0, s->pc);
  } else {
    if (too_long) l.illegal = 1;

    // pair fields of the line, from a pair prefix at its start
    int pf[4] = {0, 0, 0, 0};
    if (smg_blocks(s) == 4 && count && is_pair(words[0]))
      for (int k = 1; k < 4; k++) {
        pf[k] = (int)BITS(words[0], 2 * k - 1, 2 * k - 2);
        if (k >= count && pf[k]) l.illegal = 1;
      }

    // slot rules and execution
    int used[U_NUM] = {0};
    for (int i = 0; i < count; i++) {
      uint32_t w = words[i];
      int cls = (int)BITS(w, 30, 28);
      uint32_t immx = 0;
      int has_immx = 0;
      if (i > 0 && BITS(words[i - 1], 30, 28) == CLS_IMMX) {
        immx = BITS(words[i - 1], 27, 0);
        has_immx = 1;
        if (!has_imm_field(w)) l.illegal = 1;
      }
      if (is_pair(w)) {
        if (smg_blocks(s) != 4 || i || BITS(w, 23, 6)) l.illegal = 1;
        continue;
      }
      if (cls == CLS_IMMX) {
        if (i == count - 1 || pf[i]) l.illegal = 1;
        continue;
      }
      if ((cls >= CLS_ALU && cls <= CLS_MAC) || cls == CLS_HFP) {
        int blk = (int)BITS(w, 27, 26);
        if (blk == 0 || pf[i] == 3) {
          l.illegal = 1;
          continue;
        }
        int named = pf[i] == 0 ? blk : pf[i] == 1 ? blk << 2 : blk | (blk << 2);
        for (int b = 0; b < 4; b++) {
          if (!((named >> b) & 1)) continue;
          int unit = (cls == CLS_HFP ? U_MAC : U_ALU + 4 * (cls - CLS_ALU)) + b;
          if (used[unit]++) l.illegal = 1;
          if (cls == CLS_ALU) exec_alu(&l, w, b, immx, has_immx);
          if (cls == CLS_SHF) exec_shf(&l, w, b);
          if (cls == CLS_MAC) exec_mac(&l, w, b);
          if (cls == CLS_HFP) exec_hfp(&l, w, b);
        }
        continue;
      }
      if (cls == CLS_AGU || cls == CLS_MEM) {
        int u = (int)BITS(w, 27, 27);
        if (used[U_AG_J + u]++) l.illegal = 1;
        if (cls == CLS_AGU) {
          if (pf[i]) l.illegal = 1;
          exec_agu(&l, w, immx, has_immx);
        } else {
          exec_mem(&l, w, pf[i], immx, has_immx);
        }
        continue;
      }
      if (used[U_SEQ]++) l.illegal = 1;
      exec_seq(&l, w, pf[i], immx, has_immx);
    }

    if (l.illegal) fault(&l, SMG_EXC_ILLEGAL, 0, 0);
    unsigned en = (s->sr[SMG_SR_FPCR] >> 3) & 0x1F;
    if (l.fpfl & en) fault(&l, SMG_EXC_FP, 0, 0);
    if (l.trap) fault(&l, SMG_EXC_TRAP, 0, 0);
  }
  if (info) info->fp_flags = (int)l.fpfl;

  // data watchpoints. A setting changed while the core ran may still meet lines already in flight,
  // so the outcome of the previous setting is accepted when the core reports it.
  {
    int wport = 0, whalt = 0, aport = 0, ahalt = 0;
    uint32_t waddr = 0, aaddr = 0;
    int wf = watch_eval(&s->watch, info, &wport, &waddr, &whalt);
    if (s->watch_alt_on) {
      int af = watch_eval(&s->watch_alt, info, &aport, &aaddr, &ahalt);
      int seen_watch = seen && seen->kind == SMG_REC_EXCEPTION && seen->cause == SMG_EXC_WATCH;
      int seen_match = seen_watch && seen->detail == aport && seen->fault_addr == aaddr;
      if (af != wf && (af ? seen_match : !seen_watch)) {
        wf = af;
        wport = aport;
        waddr = aaddr;
        whalt = ahalt;
      }
    }
    if (wf) fault(&l, SMG_EXC_WATCH, wport, waddr);
    info->watch_halt = whalt;
    info->watch_halt_either = s->watch_alt_on && ahalt != whalt;
  }

  // a second access with side effects faults on port 1; cached loads have none
  int side = 0;
  for (int u = 0; u < 2; u++) side += l.ext_valid[u] && (l.ext_store[u] || !l.ext_cached[u]);
  if (side >= 2) fault(&l, SMG_EXC_ACCESS, 1, l.ext_addr[1]);

  // an uncorrectable word ranks below every other cause, port 0 first, and stops the line's
  // external access, so it never meets an AXI fault
  int memerr_only = !l.fcause;
  for (int u = 0; u < 2 && memerr_only; u++)
    if (l.ecc_ue[u]) fault(&l, SMG_EXC_MEMERR, u, l.ecc_ue_addr[u]);
  ecc_line_events(s, &l, memerr_only);

  // the bus is used only when nothing else faults
  l.hit_way[0] = l.hit_way[1] = -1;
  if (!l.fcause) bus_line(&l);
  if (l.refill_mfs) r->wr[l.refill_mfs - 1].data[0] += l.refills;

  if (l.fcause) {
    int cause = l.fcause;
    r->nwr = 0;
    memset(r->acc, 0, sizeof(r->acc));
    memset(r->st, 0, sizeof(r->st));
    r->kind = SMG_REC_EXCEPTION;
    r->cause = cause;
    r->detail = 0;
    r->fault_addr = 0;
    if (cause == SMG_EXC_FETCH) r->fault_addr = s->pc;
    if (cause == SMG_EXC_TRAP) r->detail = l.trap_code;
    if (cause == SMG_EXC_FP) r->detail = (int)(l.fpfl & ((s->sr[SMG_SR_FPCR] >> 3) & 0x1F));
    if (cause == SMG_EXC_WATCH || cause == SMG_EXC_MISALIGN || cause == SMG_EXC_ACCESS || cause == SMG_EXC_AXI ||
        cause == SMG_EXC_MEMERR) {
      r->detail = l.fport;
      r->fault_addr = l.faddr;
    }
    enter_exception(s, r);
    return r->kind;
  }

  // fp status
  // an MTS of FPSR in the same line sets the value that the line's flags are ORed into
  if (l.has_fp) {
    smg_wr_t *w = NULL;
    for (int e = 0; e < r->nwr; e++)
      if (r->wr[e].file == SMG_RF_SYS && r->wr[e].index == SMG_SR_FPSR) w = &r->wr[e];
    if (w)
      w->data[0] |= l.fpfl;
    else
      wr_add(&l, SMG_RF_SYS, 0, SMG_SR_FPSR, 1, 0)->data[0] = sr_read(s, SMG_SR_FPSR) | l.fpfl;
  }

  // next line and loop counting
  uint32_t next = s->pc + 4u * (uint32_t)count;
  if (l.transfer) {
    next = l.target;
  } else {
    uint32_t last = s->pc + 4u * (uint32_t)(count - 1);
    int redirected = 0;
    for (int n = 1; n >= 0 && !redirected; n--) {
      uint32_t lc = s->sr[SMG_SR_LC0 + n];
      if (lc == 0 || last != s->sr[SMG_SR_LE0 + n]) continue;
      smg_wr_t *w = NULL;
      for (int e = 0; e < r->nwr; e++)
        if (r->wr[e].file == SMG_RF_SYS && r->wr[e].index == SMG_SR_LC0 + n) w = &r->wr[e];
      if (w) continue;
      w = wr_add(&l, SMG_RF_SYS, 0, SMG_SR_LC0 + n, 1, 0);
      if (lc > 1) {
        w->data[0] = lc - 1;
        next = s->sr[SMG_SR_LS0 + n];
        redirected = 1;
      } else {
        w->data[0] = 0;
      }
    }
  }
  r->next_pc = next;

  uint32_t ctl_old = s->sr[SMG_SR_ECCCTL];
  uint32_t ctl_dc_old = s->sr[SMG_SR_DCCTL];
  apply(s, r);
  for (int u = 0; u < 2; u++)
    if (l.hit_way[u] >= 0) s->dc.lru[dc_set(s, l.ext_addr[u])] = (uint8_t)(l.hit_way[u] ^ 1);
  if (l.dcctl_wr) {
    s->sr[SMG_SR_DCCTL] = ctl_dc_old;
    dcctl_write(s, l.dcctl_val);
  }
  if (l.ecc_ctl_wr) smg_ecc_ctl_write(s, ctl_old, l.ecc_ctl_val);
  if (l.icache_inv) smg_icache_invalidate(s);
  s->pc = next;
  s->idle = l.idle;
  s->lines++;
  s->instrs += (uint64_t)count;
  s->fma_ops += l.fma_ops;
  s->hfma_ops += l.hfma_ops;
  s->mac_ops += l.mac_ops;
  return r->kind;
}

/* interrupts */

int smg_irq_check(const smg_state_t *s, int src, int *level, uint32_t *vector) {
  uint32_t st = s->sr[SMG_SR_STATUS];
  int prio = (int)((s->sr[SMG_SR_IPRIO0 + src / 8] >> (4 * (src % 8))) & 7);
  uint32_t act = (st >> 8) & 0xFF;
  int cur = act ? 31 - __builtin_clz(act) : -1;
  *level = prio;
  *vector = (s->sr[SMG_SR_IVBASE] & ~15u) + 16u * (uint32_t)src;
  if (!(st & SMG_STATUS_IE) || (st & SMG_STATUS_EXC) || s->halted) return 0;
  if (!((s->sr[SMG_SR_IEN0 + src / 32] >> (src % 32)) & 1)) return 0;
  return prio > cur;
}

void smg_irq_enter(smg_state_t *s, int src, int level) {
  uint32_t vector = (s->sr[SMG_SR_IVBASE] & ~15u) + 16u * (uint32_t)src;
  s->sr[SMG_SR_RETI0 + level] = s->pc;
  s->sr[SMG_SR_STATUS] |= 1u << (8 + level);
  s->pc = vector;
  s->idle = 0;
}

/* record compare */

typedef struct {
  uint32_t key;
  uint32_t val;
} kv_t;

static int kv_cmp(const void *a, const void *b) {
  const kv_t *x = (const kv_t *)a, *y = (const kv_t *)b;
  if (x->key != y->key) return x->key < y->key ? -1 : 1;
  if (x->val != y->val) return x->val < y->val ? -1 : 1;
  return 0;
}

static int flatten(const smg_rec_t *r, kv_t *kv) {
  int n = 0;
  for (int e = 0; e < r->nwr; e++) {
    const smg_wr_t *w = &r->wr[e];
    for (int i = 0; i < w->count && i < 8; i++) {
      int idx = w->index + i;
      if (w->file == SMG_RF_SYS && smg_sr_volatile(idx)) continue;
      int kb = (w->file == SMG_RF_JB || w->file == SMG_RF_JL) ? w->kbank : 0;
      kv[n].key = ((uint32_t)w->file << 16) | ((uint32_t)kb << 8) | (uint32_t)(idx & 0xFF);
      kv[n].val = w->file == SMG_RF_FLAGS ? (w->data[i] & 0xF) : w->data[i];
      n++;
    }
  }
  qsort(kv, (size_t)n, sizeof(kv_t), kv_cmp);
  int m = 0;
  for (int i = 0; i < n; i++)
    if (m == 0 || kv[m - 1].key != kv[i].key || kv[m - 1].val != kv[i].val) kv[m++] = kv[i];
  return m;
}

static const char *file_name(int f) {
  static const char *names[] = {"X", "Y", "J", "K", "B", "L", "F", "SR", "Z", "W"};
  return f >= 0 && f <= SMG_RF_W ? names[f] : "?";
}

#define APPEND(...)                                                     \
  do {                                                                  \
    if (pos < len) pos += (size_t)snprintf(buf + pos, len - pos, __VA_ARGS__); \
  } while (0)

void smg_rec_print(const smg_rec_t *r, char *buf, size_t len) {
  size_t pos = 0;
  static const char *kinds[] = {"COMMIT", "EXCEPTION", "INTERRUPT", "HALT"};
  APPEND("%s pc=%08x next=%08x", kinds[r->kind & 3], r->pc, r->next_pc);
  if (r->kind == SMG_REC_EXCEPTION) APPEND(" cause=%d detail=%d addr=%08x", r->cause, r->detail, r->fault_addr);
  if (r->kind == SMG_REC_INTERRUPT) APPEND(" src=%d level=%d", r->irq_src, r->irq_level);
  if (r->kind != SMG_REC_COMMIT) return;
  APPEND(" count=%d", r->count);
  for (int e = 0; e < r->nwr; e++) {
    const smg_wr_t *w = &r->wr[e];
    APPEND("\n    %s%s%d", w->file == SMG_RF_JB || w->file == SMG_RF_JL ? (w->kbank ? "K" : "J") : "",
           file_name(w->file), w->index);
    for (int i = 0; i < w->count && i < 8; i++) APPEND(" %08x", w->data[i]);
  }
  for (int b = 0; b < SMG_BLOCKS_MAX; b++)
    for (int i = 0; i < 8; i++)
      if ((r->acc[b].mask >> i) & 1)
        APPEND("\n    %cA%d %010llx", "XYZW"[b], i, (unsigned long long)(r->acc[b].data[i] & 0xFFFFFFFFFFull));
  for (int p = 0; p < 2; p++) {
    const smg_st_t *st = &r->st[p];
    if (!st->valid) continue;
    APPEND("\n    st%d%s %08x:", p, st->uncached ? " uncached" : "", st->addr);
    for (int i = 0; i < st->count && i < 8; i++) APPEND(" %08x", st->data[i]);
  }
}

int smg_compare(const smg_rec_t *x, const smg_rec_t *y, char *buf, size_t len) {
  size_t pos = 0;
  int bad = 0;
  if (len) buf[0] = 0;
  if (x->kind != y->kind) {
    APPEND("kind differs; ");
    return 1;
  }
  if (x->pc != y->pc) {
    APPEND("pc differs; ");
    bad = 1;
  }
  if (x->next_pc != y->next_pc) {
    APPEND("next_pc differs; ");
    bad = 1;
  }
  if (x->kind == SMG_REC_EXCEPTION) {
    if (x->cause != y->cause || x->detail != y->detail || x->fault_addr != y->fault_addr) {
      APPEND("fault differs; ");
      bad = 1;
    }
    return bad;
  }
  if (x->kind == SMG_REC_INTERRUPT) {
    if (x->irq_src != y->irq_src || x->irq_level != y->irq_level) {
      APPEND("interrupt differs; ");
      bad = 1;
    }
    return bad;
  }
  if (x->kind != SMG_REC_COMMIT) return bad;
  if (x->count != y->count) {
    APPEND("count differs; ");
    bad = 1;
  }
  kv_t a[SMG_REC_WR_MAX * 8], b[SMG_REC_WR_MAX * 8];
  int na = flatten(x, a), nb = flatten(y, b);
  int i = 0, j = 0;
  while (i < na || j < nb) {
    if (j >= nb || (i < na && a[i].key < b[j].key)) {
      APPEND("missing %s%d=%08x; ", file_name((int)(a[i].key >> 16)), (int)(a[i].key & 0xFF), a[i].val);
      bad = 1;
      i++;
    } else if (i >= na || b[j].key < a[i].key) {
      APPEND("extra %s%d=%08x; ", file_name((int)(b[j].key >> 16)), (int)(b[j].key & 0xFF), b[j].val);
      bad = 1;
      j++;
    } else {
      if (a[i].val != b[j].val) {
        APPEND("%s%d %08x vs %08x; ", file_name((int)(a[i].key >> 16)), (int)(a[i].key & 0xFF), a[i].val, b[j].val);
        bad = 1;
      }
      if (j + 1 < nb && b[j + 1].key == b[j].key) {
        APPEND("conflicting %s%d; ", file_name((int)(b[j].key >> 16)), (int)(b[j].key & 0xFF));
        bad = 1;
        j++;
      }
      i++;
      j++;
    }
  }
  for (int k = 0; k < SMG_BLOCKS_MAX; k++) {
    if (x->acc[k].mask != y->acc[k].mask) {
      APPEND("acc%d mask %02x vs %02x; ", k, x->acc[k].mask, y->acc[k].mask);
      bad = 1;
      continue;
    }
    for (int e = 0; e < 8; e++)
      if (((x->acc[k].mask >> e) & 1) && ((x->acc[k].data[e] ^ y->acc[k].data[e]) & 0xFFFFFFFFFFull)) {
        APPEND("acc%d.%d differs; ", k, e);
        bad = 1;
      }
  }
  for (int p = 0; p < 2; p++) {
    const smg_st_t *s1 = &x->st[p], *s2 = &y->st[p];
    if (s1->valid != s2->valid) {
      APPEND("store %d %s; ", p, s1->valid ? "missing" : "extra");
      bad = 1;
      continue;
    }
    if (!s1->valid) continue;
    int d = s1->addr != s2->addr || s1->count != s2->count || s1->uncached != s2->uncached;
    for (int e = 0; e < s1->count && e < 8 && !d; e++) d = s1->data[e] != s2->data[e];
    if (d) {
      APPEND("store %d differs; ", p);
      bad = 1;
    }
  }
  return bad;
}
