#include <string.h>

#include "smg_model.h"

int smg_is_ext(uint32_t a) {
  return a - SMG_DMEM_BASE >= SMG_DMEM_SIZE && a - SMG_PTCM_BASE >= SMG_PTCM_SIZE;
}

void smg_set_dcache(smg_state_t *s, int en, uint32_t sets, uint32_t device_base) {
  s->dcache_en = en != 0;
  s->dcache_sets = sets >= 1 && sets <= SMG_DCACHE_SETS_MAX && !(sets & (sets - 1)) ? sets : SMG_DCACHE_SETS;
  s->device_base = device_base;
  s->sr[SMG_SR_CORE_ID] = (s->sr[SMG_SR_CORE_ID] & ~SMG_CORE_ID_DCACHE) | (s->dcache_en ? SMG_CORE_ID_DCACHE : 0u);
}

int smg_cacheable(const smg_state_t *s, uint32_t a) { return smg_is_ext(a) && a < s->device_base; }

int smg_cached(const smg_state_t *s, uint32_t a) {
  return s->dcache_en && (s->sr[SMG_SR_DCCTL] & SMG_DCCTL_EN) && smg_cacheable(s, a);
}

static uint32_t set_of(const smg_state_t *s, uint32_t a) { return (a / SMG_DCACHE_LINE) & (s->dcache_sets - 1u); }

/* the way that holds the line of a, or -1 */
int smg_dcache_way(const smg_state_t *s, uint32_t a) {
  uint32_t set = set_of(s, a);
  for (int w = 0; w < SMG_DCACHE_WAYS; w++)
    if (s->dc.valid[set][w] && s->dc.line[set][w] == a / SMG_DCACHE_LINE) return w;
  return -1;
}

void smg_dcache_invalidate(smg_state_t *s) { memset(s->dc.valid, 0, sizeof(s->dc.valid)); }

/* AxSIZE of a data transfer: the smallest aligned block of 4 to 32 bytes that holds it */
int smg_bus_size(uint32_t a, uint32_t bytes) {
  int k = 2;
  while (k < 5 && (a >> k) != ((a + bytes - 1u) >> k)) k++;
  return k;
}

/* A debug write is made as a store: with EN set, an OKAY writes a present line and makes it the
   most recent, and an error invalidates it. */
void smg_dbg_ext_write(smg_state_t *s, uint32_t a, uint32_t value, int error) {
  if (smg_cached(s, a)) {
    int w = smg_dcache_way(s, a);
    uint32_t set = set_of(s, a);
    if (w >= 0 && error)
      s->dc.valid[set][w] = 0;
    else if (w >= 0)
      s->dc.lru[set] = (uint8_t)(w ^ 1);
  }
  if (!error) smg_wr32(s, a, value);
}
