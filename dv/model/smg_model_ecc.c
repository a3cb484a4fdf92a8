#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "smg_model.h"

/* Hsiao (39,32): parity-check column of each data bit, bit 0 first; check bit j has column 1 << j */
static const uint8_t col[32] = {0x07, 0x0B, 0x0D, 0x0E, 0x13, 0x15, 0x16, 0x19, 0x1A, 0x1C, 0x23,
                                0x25, 0x29, 0x2A, 0x2C, 0x31, 0x32, 0x34, 0x38, 0x43, 0x45, 0x46,
                                0x49, 0x4A, 0x4C, 0x51, 0x52, 0x54, 0x62, 0x64, 0x68, 0x70};

uint8_t smg_ecc_encode(uint32_t data) {
  uint8_t c = 0;
  for (int i = 0; i < 32; i++)
    if ((data >> i) & 1u) c ^= col[i];
  return c;
}

int smg_ecc_decode(int en, uint32_t data, uint8_t check, uint32_t *data_out, uint8_t *check_out, uint8_t *syn) {
  uint8_t s = (uint8_t)((smg_ecc_encode(data) ^ check) & 0x7Fu);
  if (syn) *syn = s;
  if (data_out) *data_out = data;
  if (check_out) *check_out = check & 0x7Fu;
  if (!en || s == 0) return SMG_ECC_CLEAN;
  for (int i = 0; i < 32; i++) {
    if (s != col[i]) continue;
    if (data_out) *data_out = data ^ (1u << i);
    return SMG_ECC_CE;
  }
  for (int j = 0; j < 7; j++) {
    if (s != (1u << j)) continue;
    if (check_out) *check_out = (check ^ (1u << j)) & 0x7Fu;
    return SMG_ECC_CE;
  }
  return SMG_ECC_UE;
}

static int word_index(uint32_t addr, uint32_t *w) {
  if (addr - SMG_DMEM_BASE >= SMG_DMEM_SIZE) return 0;
  *w = (addr - SMG_DMEM_BASE) >> 2;
  return 1;
}

static int popcount64(uint64_t v) { return __builtin_popcountll(v); }

int smg_ecc_en(const smg_state_t *s) { return (s->sr[SMG_SR_ECCCTL] & SMG_ECCCTL_EN) != 0; }

static int patrol_on(const smg_state_t *s) {
  uint32_t c = s->sr[SMG_SR_ECCCTL];
  return (c & SMG_ECCCTL_EN) && (c & SMG_ECCCTL_SCRUB);
}

uint64_t smg_ecc_mask(const smg_state_t *s, uint32_t addr) {
  uint32_t w;
  if (!s->ecc.flips || !word_index(addr, &w)) return 0;
  return s->ecc.flips[w];
}

void smg_ecc_clear(smg_state_t *s, uint32_t addr) {
  uint32_t w;
  if (s->ecc.flips && word_index(addr, &w)) s->ecc.flips[w] = 0;
}

/* A second flip over a single flip that a repair may have cleared leaves the word's class unknown.
   The model then takes the flip as made over the unrepaired word and says so, because the tests
   are meant to avoid it. */
void smg_ecc_flip(smg_state_t *s, uint32_t addr, int bit) {
  uint32_t w;
  if (!word_index(addr, &w) || bit < 0 || bit > 38) return;
  if (!s->ecc.flips) s->ecc.flips = (uint64_t *)calloc(SMG_DMEM_WORDS, sizeof(uint64_t));
  uint64_t m = s->ecc.flips[w];
  if ((m & SMG_FLIP_MAYBE) && popcount64(m & SMG_FLIP_BITS) == 1 && !((m >> bit) & 1u))
    fprintf(stderr, "smg_ecc_flip: word %08x may have been repaired before this flip\n", addr & ~3u);
  m = (m & SMG_FLIP_BITS) ^ (1ull << bit);
  if (popcount64(m) == 1 && patrol_on(s)) m |= SMG_FLIP_MAYBE;
  s->ecc.flips[w] = m;
}

/* Data a consumer reads from a word whose true value is value, with its class. alt is the value
   returned if a repair has cleared a single flip (the same as data unless EN is clear). */
int smg_ecc_view(uint64_t mask, uint32_t value, int en, uint32_t *data, uint32_t *alt, uint8_t *syn) {
  uint32_t fd = (uint32_t)mask;
  uint8_t fc = (uint8_t)((mask >> 32) & 0x7Fu);
  int cls = smg_ecc_decode(en, value ^ fd, (uint8_t)(smg_ecc_encode(value) ^ fc), data, NULL, syn);
  *alt = *data;
  if ((mask & SMG_FLIP_MAYBE) && popcount64(mask & SMG_FLIP_BITS) == 1) *alt = value;
  return cls;
}

/* a CE in a row queues its repair, which rewrites every single flip of the row */
void smg_ecc_row_found(smg_state_t *s, uint32_t addr) {
  uint32_t w;
  if (!s->ecc.flips || !word_index(addr, &w)) return;
  w &= ~7u;
  for (uint32_t k = w; k < w + 8u; k++)
    if (popcount64(s->ecc.flips[k] & SMG_FLIP_BITS) == 1) s->ecc.flips[k] |= SMG_FLIP_MAYBE;
}

static uint32_t sat_add(uint32_t a, uint32_t b, uint32_t max) { return a + b > max ? max : a + b; }

static int ce_surely_clear(const smg_state_t *s) { return !s->ecc.patrol_ce && s->ecc.ce_hi + s->ecc.pend_ce == 0; }

static int ue_surely_clear(const smg_state_t *s) { return !s->ecc.patrol_ue && s->ecc.ue_hi + s->ecc.pend_ue == 0; }

static int flags_surely_clear(const smg_state_t *s) { return ce_surely_clear(s) && ue_surely_clear(s); }

static int flags_surely_set(const smg_state_t *s) { return s->ecc.ce_lo > 0 || s->ecc.ue_lo > 0; }

void smg_ecc_note_clear(smg_state_t *s) {
  s->ecc.note_rep = 0;
  s->ecc.note_quiet = 0;
  s->ecc.note_clr = 0;
  s->ecc.note_seen = 0;
  s->ecc.stat_read = 0;
}

/* a class is quiet when its flag was surely clear before the first event of the line or access */
static void note_event(smg_state_t *s, int ce, int ce_certain, int ue, int ue_certain) {
  smg_ecc_t *e = &s->ecc;
  int fresh = ((ce ? 1 : 0) | (ue ? 2 : 0)) & ~e->note_seen;
  if ((fresh & 1) && ce_surely_clear(s)) e->note_quiet |= 1;
  if ((fresh & 2) && ue_surely_clear(s)) e->note_quiet |= 2;
  e->note_seen |= (ce ? 1 : 0) | (ue ? 2 : 0);
  if (ce && ce_certain) e->note_rep |= 1;
  if (ue && ue_certain) e->note_rep |= 2;
}

/* One access with a CE, a UE or both (certain or possible). addr and syn name the word it logs. */
void smg_ecc_event(smg_state_t *s, int ce, int ce_certain, int ue, int ue_certain, uint32_t addr, uint8_t syn) {
  smg_ecc_t *e = &s->ecc;
  if (!ce && !ue) return;
  note_event(s, ce, ce_certain, ue, ue_certain);
  if (flags_surely_clear(s) && (ue ? ue_certain : ce_certain)) {
    e->addr_known = 1;
    e->addr = (addr & 0x3FFFCu) | ((uint32_t)(syn & 0x7Fu) << 18) | (ue ? 0x80000000u : 0u);
  } else if (!flags_surely_set(s)) {
    e->addr_known = 0;
  }
  if (ce) {
    e->ce_hi = sat_add(e->ce_hi, 1, SMG_CE_MAX);
    if (ce_certain) e->ce_lo = sat_add(e->ce_lo, 1, SMG_CE_MAX);
  }
  if (ue) {
    e->ue_hi = sat_add(e->ue_hi, 1, SMG_UE_MAX);
    if (ue_certain) e->ue_lo = sat_add(e->ue_lo, 1, SMG_UE_MAX);
  }
}

/* ECCCTL after a write of value: ILOG kept within 4 to 16, INIT started and read as 0 */
void smg_ecc_ctl_write(smg_state_t *s, uint32_t old, uint32_t value) {
  uint32_t ilog = (value >> 8) & 0x1Fu;
  if (ilog < 4) ilog = 4;
  if (ilog > 16) ilog = 16;
  s->sr[SMG_SR_ECCCTL] = (value & (SMG_ECCCTL_EN | SMG_ECCCTL_SCRUB)) | (ilog << 8);
  if (value & SMG_ECCCTL_INIT) {
    memset(s->dmem, 0, sizeof(s->dmem));
    if (s->ecc.flips) memset(s->ecc.flips, 0, SMG_DMEM_WORDS * sizeof(uint64_t));
    s->ecc.inits++;
  }

  // patrol may run from here on: every single flip may be repaired and the counts have no top
  if (patrol_on(s) && s->ecc.flips) {
    for (uint32_t w = 0; w < SMG_DMEM_WORDS; w++)
      if (popcount64(s->ecc.flips[w] & SMG_FLIP_BITS) == 1) s->ecc.flips[w] |= SMG_FLIP_MAYBE;
  }
  if (patrol_on(s)) {
    s->ecc.patrol_ce = 1;
    s->ecc.patrol_ue = 1;
    if (!flags_surely_set(s)) s->ecc.addr_known = 0;
  }
  (void)old;
}

/* write 1 to clear CE (bit 1) or UE (bit 2), with its count */
void smg_ecc_stat_write(smg_state_t *s, uint32_t value) {
  smg_ecc_t *e = &s->ecc;
  if (value & 2u) {
    e->ce_lo = e->ce_hi = 0;
    e->patrol_ce = patrol_on(s);
  }
  if (value & 4u) {
    e->ue_lo = e->ue_hi = 0;
    e->patrol_ue = patrol_on(s);
  }
  if (value & 6u) e->epoch++;
  e->note_clr |= (int)((value >> 1) & 3u);
}

/* an ECCSTAT value read by MFS or the debugger against the bounds; 0 when within them */
int smg_ecc_stat_check(smg_state_t *s, uint32_t v) {
  smg_ecc_t *e = &s->ecc;
  uint32_t ce = v >> 16, ue = (v >> 8) & 0xFFu;
  uint32_t ce_top = e->patrol_ce ? SMG_CE_MAX : sat_add(e->ce_hi, e->pend_ce, SMG_CE_MAX);
  uint32_t ue_top = e->patrol_ue ? SMG_UE_MAX : sat_add(e->ue_hi, e->pend_ue, SMG_UE_MAX);
  const char *why = NULL;
  if (ce < e->ce_lo || ce > ce_top)
    why = "CECNT outside the model's bounds";
  else if (ue < e->ue_lo || ue > ue_top)
    why = "UECNT outside the model's bounds";
  else if (((v >> 1) & 1u) != (ce != 0))
    why = "CE flag disagrees with CECNT";
  else if (((v >> 2) & 1u) != (ue != 0))
    why = "UE flag disagrees with UECNT";
  else if ((v & 1u) && e->inits == 0)
    why = "INIT_BUSY set with no sweep started";
  else if (v & 0xF8u)
    why = "reserved ECCSTAT bits set";
  if (!why) return 0;
  snprintf(e->why, sizeof(e->why), "ECCSTAT %08x: %s (CE %u to %u, UE %u to %u)", v, why, e->ce_lo, ce_top, e->ue_lo,
           ue_top);
  return 1;
}

int smg_ecc_addr_check(smg_state_t *s, uint32_t v) {
  smg_ecc_t *e = &s->ecc;
  if (!e->addr_known || v == e->addr) return 0;
  snprintf(e->why, sizeof(e->why), "ECCADDR %08x, expected %08x", v, e->addr);
  return 1;
}
