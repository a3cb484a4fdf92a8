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
} D;

static uint32_t bits_at(const svBitVecVal *v, int lo, int width) {
  uint64_t x = 0;
  for (int i = 0; i < width; i++) {
    int b = lo + i;
    x |= (uint64_t)((v[b / 32] >> (b % 32)) & 1u) << i;
  }
  return (uint32_t)x;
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
  else if ((!strcmp(test, "fir_fp32") || !strcmp(test, "fir_fp32_dma")) && fpu_en) {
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

unsigned int smg_dpi_ext_word(unsigned int a) {
  if (!D.img) return smg_ext_default(a);
  a &= ~3u;
  return (uint32_t)smg_ext_rd8(&D.img->ext, a) | ((uint32_t)smg_ext_rd8(&D.img->ext, a + 1) << 8) |
         ((uint32_t)smg_ext_rd8(&D.img->ext, a + 2) << 16) | ((uint32_t)smg_ext_rd8(&D.img->ext, a + 3) << 24);
}

int smg_dpi_ext_error(unsigned int a) { return smg_ext_error(a); }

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
  w->file = (uint8_t)(file & 7);
  w->kbank = (uint8_t)(kbank & 1);
  w->index = (uint8_t)index;
  w->count = (uint8_t)(count > 8 ? 8 : count < 0 ? 0 : count);
  for (int i = 0; i < 8; i++) w->data[i] = data[i];
}

void smg_dpi_rec_acc(int block, int mask, const svBitVecVal *data) {
  smg_accw_t *a = &D.seen.acc[block & 1];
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
  for (int i = 0; i < 4; i++) {
    words[i] = smg_rd32(s, s->pc + 4u * (uint32_t)i);
    nwords++;
    if (words[i] >> 31) break;
  }

  if (D.seen.kind == SMG_REC_HALT) {
    if (D.seen.pc != s->pc) {
      report("halt at a PC other than the next line", NULL, words, nwords);
      D.mismatches++;
      return 1;
    }

    // a debug halt ends a wait in IDLE; the core resumes at DPC
    s->idle = 0;
    return 0;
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
  int bad = smg_compare(&exp, &D.seen, msg, sizeof(msg));
  if (!bad && s->fetch_undefined) {
    snprintf(msg, sizeof(msg),
             "fetch of external word %08x, which a store changed after the last cache invalidate "
             "(undefined)",
             s->fetch_undefined_addr);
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
