#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kernels/kernels_b4.h"
#include "smg_gen.h"
#include "smg_model.h"
#include "svdpi.h"

/* debug port register files (REGSEL bits 3:0) */
enum { DREG_X, DREG_Y, DREG_J, DREG_K, DREG_BL, DREG_XA, DREG_YA, DREG_SYS, DREG_Z, DREG_W, DREG_ZA, DREG_WA };

#define LINE_LIMIT 2000000L
#define EXT_MAX 4096

static struct {
  smg_state_t *img;
  smg_state_t *fin;
  smg_state_t *probe;
  uint32_t end_pc;
  uint32_t info_addr;
  int passed;
  long lines;
  uint8_t dmem_written[SMG_DMEM_SIZE / 4];
  uint8_t cb_written[SMG_BLOCKS_MAX][64];
  uint8_t ag_written[2][32];
  uint8_t base_written[2][8];
  uint8_t len_written[2][8];
  uint8_t acc_written[SMG_BLOCKS_MAX][8];
  uint32_t ext_addr[EXT_MAX];
  int ext_n;
} B;

static void note_ext(uint32_t addr) {
  for (int i = 0; i < B.ext_n; i++)
    if (B.ext_addr[i] == addr) return;
  if (B.ext_n < EXT_MAX) B.ext_addr[B.ext_n++] = addr;
}

static void mark(uint8_t *flags, int size, int index, int count) {
  for (int i = 0; i < count && index + i < size; i++) flags[index + i] = 1;
}

static void note_record(const smg_rec_t *r) {
  for (int i = 0; i < r->nwr; i++) {
    const smg_wr_t *w = &r->wr[i];
    int bank = w->kbank & 1;
    switch (w->file) {
      case SMG_RF_X: mark(B.cb_written[0], 64, w->index, w->count); break;
      case SMG_RF_Y: mark(B.cb_written[1], 64, w->index, w->count); break;
      case SMG_RF_Z: mark(B.cb_written[2], 64, w->index, w->count); break;
      case SMG_RF_W: mark(B.cb_written[3], 64, w->index, w->count); break;
      case SMG_RF_J: mark(B.ag_written[0], 32, w->index, w->count); break;
      case SMG_RF_K: mark(B.ag_written[1], 32, w->index, w->count); break;
      case SMG_RF_JB: mark(B.base_written[bank], 8, w->index, w->count); break;
      case SMG_RF_JL: mark(B.len_written[bank], 8, w->index, w->count); break;
      default: break;
    }
  }
  for (int b = 0; b < SMG_BLOCKS_MAX; b++)
    for (int i = 0; i < 8; i++)
      if (r->acc[b].mask >> i & 1) B.acc_written[b][i] = 1;
  for (int p = 0; p < 2; p++) {
    const smg_st_t *st = &r->st[p];
    if (!st->valid) continue;
    for (uint32_t k = 0; k < st->count; k++) {
      uint32_t a = (st->addr & ~3u) + 4u * k;
      if (st->uncached)
        note_ext(a);
      else if (a - SMG_DMEM_BASE < SMG_DMEM_SIZE)
        B.dmem_written[(a - SMG_DMEM_BASE) / 4] = 1;
    }
  }
}

/* the jump-to-self line that closes every program */
static int is_end_line(const smg_rec_t *r, const smg_info_t *info, uint32_t pc) {
  return r->kind == SMG_REC_COMMIT && r->next_pc == pc && info->count == 1 &&
         (info->words[0] & 0x7FFFFFFFu) == 0x01000000u;
}

/* The four-block kernels run under their directed-case names, as in the top-level testbench. The
   lockstep model builds them through this hook, because the directed cases are not linked in. */
int smg_case_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en) {
  if (strcmp(test, "case_fir_q15_b4")) return 1;
  if (smg_blocks(img) != 4) return -1;
  smg_reset(img, SMG_BOOT_PC, fpu_en, icache_en);
  return smg_fir_q15_b4_build(img, seed, 1);
}

/* a counter read as the probe run sees it: a different value in every line and register */
static void probe_record(smg_rec_t *seen, long line) {
  memset(seen, 0, sizeof(*seen));
  seen->kind = SMG_REC_COMMIT;
  for (int i = 0; i < 4; i++) {
    smg_wr_t *w = &seen->wr[seen->nwr++];
    w->file = SMG_RF_J;
    w->index = (uint8_t)(8 * i);
    w->count = 8;
    for (int k = 0; k < 8; k++) w->data[k] = (uint32_t)line * 7919u + (uint32_t)(8 * i + k) * 131u + 1u;
  }
}

/* runs s from its image to the end line; with probe set, every counter read takes a made-up value */
static int run_to_end(smg_state_t *s, int probe, int note, uint32_t *end_pc, long *lines) {
  for (*lines = 0; *lines < LINE_LIMIT; (*lines)++) {
    smg_rec_t r;
    smg_rec_t seen;
    smg_info_t info;
    uint32_t pc = s->pc;
    if (s->idle || s->halted) break;
    if (probe) probe_record(&seen, *lines);
    smg_step(s, probe ? &seen : NULL, &r, &info);
    if (note) note_record(&r);
    if (is_end_line(&r, &info, pc)) {
      *end_pc = pc;
      return 0;
    }
  }
  return -1;
}

/* int smg_boot_build(string test, int seed, int fpu_en, int icache_en, int blocks); builds the
   program and runs the model alone to its end line; 0 when it got there */
int smg_boot_build(const char *test, int seed, int fpu_en, int icache_en, int blocks) {
  smg_gen_stats_t stats;
  smg_kernel_t kernel;
  uint32_t probe_end = 0;
  long probe_lines = 0;
  int rc = -1;
  if (!B.img) {
    B.img = (smg_state_t *)calloc(1, sizeof(smg_state_t));
    B.fin = (smg_state_t *)calloc(1, sizeof(smg_state_t));
    B.probe = (smg_state_t *)calloc(1, sizeof(smg_state_t));
  }
  memset(B.dmem_written, 0, sizeof(B.dmem_written));
  memset(B.cb_written, 0, sizeof(B.cb_written));
  memset(B.ag_written, 0, sizeof(B.ag_written));
  memset(B.base_written, 0, sizeof(B.base_written));
  memset(B.len_written, 0, sizeof(B.len_written));
  memset(B.acc_written, 0, sizeof(B.acc_written));
  B.ext_n = 0;
  B.lines = 0;
  B.passed = 0;
  B.end_pc = 0;
  B.info_addr = 0;
  if (blocks != 2 && blocks != 4) {
    fprintf(stderr, "smg_boot_build: BLOCKS %d is neither 2 nor 4\n", blocks);
    return -1;
  }
  smg_set_blocks(B.img, blocks);

  if (!strcmp(test, "random"))
    rc = smg_gen_random(B.img, (uint32_t)seed, 2000, fpu_en, icache_en, 0, &stats);
  else if (!strcmp(test, "fir_q15")) {
    smg_reset(B.img, SMG_BOOT_PC, fpu_en, icache_en);
    rc = smg_fir_q15_build(B.img, (uint32_t)seed, &kernel);
  } else if (!strncmp(test, "case_", 5)) {
    rc = smg_case_build(test, B.img, (uint32_t)seed, fpu_en, icache_en);
    B.info_addr = B4_INFO_ADDR;
  }
  if (rc) {
    fprintf(stderr, "smg_boot_build: cannot build %s (seed %d, BLOCKS %d)\n", test, seed, blocks);
    return -1;
  }

  smg_copy(B.fin, B.img);
  if (run_to_end(B.fin, 0, 1, &B.end_pc, &B.lines)) {
    fprintf(stderr, "smg_boot_build: %s did not reach its end line (%ld lines, idle %d, halted %d)\n", test,
            B.lines, B.fin->idle, B.fin->halted);
    return -1;
  }
  B.passed = smg_rd32(B.fin, SMG_RESULT_ADDR) == SMG_PASS_WORD;

  // Run the program again with other counter values, so that the words and registers that hold
  // values derived from the counters can be told apart. The core's counters are its own.
  smg_copy(B.probe, B.img);
  if (run_to_end(B.probe, 1, 0, &probe_end, &probe_lines) || probe_end != B.end_pc || probe_lines != B.lines) {
    fprintf(stderr, "smg_boot_build: the path of %s depends on counter values (%ld lines to %08x, %ld to %08x)\n",
            test, B.lines, B.end_pc, probe_lines, probe_end);
    return -1;
  }
  return 0;
}

unsigned int smg_boot_start_pc(void) { return SMG_BOOT_PC; }

unsigned int smg_boot_end_pc(void) { return B.end_pc; }

long long smg_boot_lines(void) { return B.lines; }

int smg_boot_passed(void) { return B.passed; }

/* the info block of a four-block kernel, 0 for other programs */
unsigned int smg_boot_info_addr(void) { return B.info_addr; }

/* initial image: program TCM by offset, data memory by address */
unsigned int smg_boot_tcm_word(unsigned int offset) {
  if (!B.img || offset >= SMG_PTCM_SIZE) return 0;
  return smg_rd32(B.img, SMG_PTCM_BASE + (offset & ~3u));
}

unsigned int smg_boot_dmem_word(unsigned int addr) {
  if (!B.img || addr - SMG_DMEM_BASE >= SMG_DMEM_SIZE) return 0;
  return smg_rd32(B.img, addr & ~3u);
}

/* final state: data memory or external memory */
unsigned int smg_boot_final_word(unsigned int addr) {
  if (!B.fin) return 0;
  return smg_rd32(B.fin, addr & ~3u);
}

/* a word of the final state that holds a value derived from the counters */
int smg_boot_counter_word(unsigned int addr) {
  if (!B.fin || !B.probe) return 0;
  return smg_rd32(B.fin, addr & ~3u) != smg_rd32(B.probe, addr & ~3u);
}

int smg_boot_written(unsigned int addr) {
  if (addr - SMG_DMEM_BASE >= SMG_DMEM_SIZE) return 0;
  return B.dmem_written[(addr - SMG_DMEM_BASE) / 4];
}

/* a 32-byte data-memory row that the program needs: nonzero in the image or written */
int smg_boot_row_used(unsigned int row_addr) {
  for (unsigned int a = row_addr & ~31u; a < (row_addr & ~31u) + 32u; a += 4)
    if (smg_boot_dmem_word(a) != 0 || smg_boot_written(a)) return 1;
  return 0;
}

int smg_boot_ext_count(void) { return B.ext_n; }

unsigned int smg_boot_ext_addr(int i) { return i >= 0 && i < B.ext_n ? B.ext_addr[i] : 0; }

static int sysreg_compared(int index) {
  return (index >= SMG_SR_STATUS && index <= SMG_SR_FLAGS) || (index >= SMG_SR_IEN0 && index <= SMG_SR_IMODE1) ||
         (index >= SMG_SR_IPRIO0 && index < SMG_SR_IPRIO0 + 8);
}

/* the block of a register or accumulator file, or -1 */
static int reg_block(int file) {
  switch (file) {
    case DREG_X:
    case DREG_XA: return 0;
    case DREG_Y:
    case DREG_YA: return 1;
    case DREG_Z:
    case DREG_ZA: return 2;
    case DREG_W:
    case DREG_WA: return 3;
    default: return -1;
  }
}

static int reg_value(const smg_state_t *s, int file, int index, unsigned int *value) {
  int block = reg_block(file);
  *value = 0;
  if (index < 0 || (block >= 2 && smg_blocks(s) != 4)) return 0;
  switch (file) {
    case DREG_X:
    case DREG_Y:
    case DREG_Z:
    case DREG_W:
      if (index >= 64 || !B.cb_written[block][index]) return 0;
      *value = s->cb[block][index];
      return 1;
    case DREG_J:
    case DREG_K:
      if (index >= 32 || !B.ag_written[file - DREG_J][index]) return 0;
      *value = s->ag[file - DREG_J][index];
      return 1;
    case DREG_BL: {
      int bank = index >> 4, i = index & 7, is_len = index >> 3 & 1;
      if (index >= 32) return 0;
      if (is_len ? !B.len_written[bank][i] : !B.base_written[bank][i]) return 0;
      *value = is_len ? s->len[bank][i] : s->base[bank][i];
      return 1;
    }
    case DREG_XA:
    case DREG_YA:
    case DREG_ZA:
    case DREG_WA: {
      int i = index & 7;
      if (index >= 16 || !B.acc_written[block][i]) return 0;
      *value = index < 8 ? (unsigned int)s->acc[block][i] : (unsigned int)(s->acc[block][i] >> 32) & 0xFFu;
      return 1;
    }
    case DREG_SYS:
      if (index >= 256 || !sysreg_compared(index)) return 0;
      *value = index == SMG_SR_FLAGS ? smg_sr_read(s, index) : s->sr[index];
      return 1;
    default: return 0;
  }
}

/* int smg_boot_reg(int file, int index, output int unsigned value); 1 when the register is compared:
   the program wrote it, or it is a non-volatile system register, all of which have a reset value;
   2 when it holds a value derived from the counters, which is read but not compared */
int smg_boot_reg(int file, int index, unsigned int *value) {
  unsigned int other;
  if (!B.fin || !reg_value(B.fin, file, index, value)) return 0;
  reg_value(B.probe, file, index, &other);
  return other == *value ? 1 : 2;
}
