#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../kernels/kernels_b4.h"
#include "smg_dpi.h"

/* directed programs of the testbench */
int smg_case_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en);

static int passed, failed;

#define CHECK(name, cond)                    \
  do {                                       \
    if (cond) {                              \
      passed++;                              \
    } else {                                 \
      failed++;                              \
      printf("FAIL %s (line %d)\n", name, __LINE__); \
    }                                        \
  } while (0)

typedef struct {
  long lines;
  long exceptions;
  long pass_lines[2];
  int measured;
  int ended;
} run_t;

static int is_mfs_cycle(uint32_t w) { return (w >> 24 & 0x7Fu) == SMG_S_MFS && (w >> 16 & 0xFFu) == SMG_SR_CYCLE_LO; }

/* runs the model alone to the end line; the lines between the reads of CYCLE_LO of a pass are the
   cycles a core without stalls takes */
static run_t run(smg_state_t *s, long max) {
  run_t r;
  long open_at = -1;
  memset(&r, 0, sizeof(r));
  for (long n = 0; n < max; n++) {
    smg_rec_t rec;
    smg_info_t in;
    uint32_t pc = s->pc;
    smg_step(s, NULL, &rec, &in);
    if (s->halted) return r;
    if (rec.kind == SMG_REC_EXCEPTION) {
      r.exceptions++;
      if (getenv("B4_TRACE")) printf("  exception at %08x cause %d detail %d addr %08x\n", pc, rec.cause, rec.detail, rec.fault_addr);
    }
    if (rec.kind != SMG_REC_COMMIT) continue;
    r.lines++;
    if (in.count == 1 && is_mfs_cycle(in.words[0])) {
      if (open_at < 0) {
        open_at = r.lines;
      } else if (r.measured < 2) {
        r.pass_lines[r.measured++] = r.lines - open_at;
        open_at = -1;
      }
    }
    if (rec.next_pc == pc && in.count == 1 && (in.words[0] & 0x7FFFFFFFu) == 0x01000000u) {
      r.ended = smg_rd32(s, SMG_RESULT_ADDR) == SMG_PASS_WORD;
      return r;
    }
  }
  return r;
}

static smg_state_t *fresh(int blocks) {
  smg_state_t *s = calloc(1, sizeof(smg_state_t));
  smg_set_blocks(s, blocks);
  smg_reset(s, SMG_BOOT_PC, 1, 1);
  return s;
}

static uint32_t info(const smg_state_t *s, int i) { return smg_rd32(s, B4_INFO_ADDR + 4u * (uint32_t)i); }

static void dump_words(FILE *f, const char *tag, const smg_state_t *s, uint32_t base, int step, int n) {
  for (int i = 0; i < n; i++) {
    uint32_t a = base + (uint32_t)(step * i), w = smg_rd32(s, a & ~3u);
    if (step == 2) w = (w >> (8 * (a & 2))) & 0xFFFFu;
    fprintf(f, "%s %08x\n", tag, w);
  }
}

/* the same dump as the testbench writes, for check_b4.py */
static void dump(const smg_state_t *s, const char *path) {
  FILE *f = fopen(path, "w");
  if (!f) return;
  uint32_t kind = info(s, B4_INFO_KIND), n1 = info(s, B4_INFO_SIZE1), n2 = info(s, B4_INFO_SIZE2);
  fprintf(f, "# written by test_b4 from the model's memory\n");
  if (kind == B4_KIND_MATMUL) {
    fprintf(f, "matmul %u 64\n", n1);
    for (uint32_t i = 0; i < n1; i++)
      for (uint32_t k = 0; k < n1; k++)
        fprintf(f, "a %08x\n", smg_rd32(s, info(s, B4_INFO_IN1) + 4u * (k * n1 + i)));
    dump_words(f, "b", s, info(s, B4_INFO_IN2), 4, (int)(n1 * n1));
    dump_words(f, "c", s, info(s, B4_INFO_OUT), 4, (int)(n1 * n1));
  } else {
    int q15 = kind == B4_KIND_FIR_Q15;
    fprintf(f, "fir %s %u %u %d\n", q15 ? "q15" : "fp32", n1, n2, q15 ? 0 : 50);
    dump_words(f, "h", s, info(s, B4_INFO_IN2), 4, (int)n1);
    dump_words(f, "x", s, info(s, B4_INFO_IN1), q15 ? 2 : 4, (int)(n1 + n2 - 1));
    dump_words(f, "y", s, info(s, B4_INFO_OUT), q15 ? 2 : 4, (int)n2);
  }
  fclose(f);
}

static void kernel(const char *name, int which, int passes, const char *dir) {
  smg_state_t *s = fresh(4);
  int rc = which == 0 ? smg_fir_q15_b4_build(s, 1, passes) : which == 1 ? smg_fir_fp32_b4_build(s, 1) : smg_matmul_fp32_b4_build(s, 1);
  CHECK(name, rc == 0);
  run_t r = run(s, 200000);
  CHECK(name, r.ended && r.exceptions == 0 && r.measured == passes);
  double useful = info(s, B4_INFO_USEFUL), peak = info(s, B4_INFO_PEAK);
  for (int p = 0; p < r.measured; p++)
    printf("%s pass %d: %ld lines, %.0f useful lane operations, %.1f%% of %.0f a line\n", name, p, r.pass_lines[p], useful,
           100.0 * useful / (peak * (double)r.pass_lines[p]), peak);
  if (which == 0) {
    int bad = smg_fir_q15_b4_check(s);
    printf("%s: %d outputs differ from the integer reference\n", name, bad);
    CHECK(name, bad == 0);
  } else {
    double worst, bound;
    int bad = which == 1 ? smg_fir_fp32_b4_check(s, &worst, &bound) : smg_matmul_fp32_b4_check(s, &worst, &bound);
    printf("%s: largest error %.3e of sum |terms|, bound %.3e, %d outputs outside\n", name, worst, bound, bad);
    CHECK(name, bad == 0);
  }
  char path[512];
  snprintf(path, sizeof(path), "%s/%s.txt", dir, name);
  dump(s, path);

  // the program holds the pair prefix, so it faults on a two-block build
  smg_state_t *t = fresh(2);
  rc = which == 0 ? smg_fir_q15_b4_build(t, 1, passes) : which == 1 ? smg_fir_fp32_b4_build(t, 1) : smg_matmul_fp32_b4_build(t, 1);
  run_t r2 = run(t, 200000);
  CHECK(name, rc == 0 && r2.exceptions > 0);
  free(s);
  free(t);
}

/* directed cases of the four-block build run to their end in the model */
static void directed(const char *name, int blocks, int fpu) {
  smg_state_t *s = fresh(blocks);
  int rc = smg_case_build(name, s, 1, fpu, 1);
  CHECK(name, rc == 0);

  // the debugger lets the program go on at once, and the exceptions the case states must come
  uint32_t want = smg_rd32(s, 0xC00u);
  smg_wr32(s, 0xC08u, 1);
  run_t r = run(s, 400000);
  printf("%s (%d blocks): %ld lines, %ld exceptions, %s\n", name, blocks, r.lines, r.exceptions,
         r.ended ? "ends with the pass word" : "does not end");
  CHECK(name, r.ended);
  CHECK(name, r.exceptions == (long)want);
  free(s);
}

int main(int argc, char **argv) {
  const char *dir = argc > 1 ? argv[1] : ".";
  kernel("fir_q15_b4", 0, 1, dir);
  kernel("fir_q15_dma_b4", 0, 2, dir);
  kernel("fir_fp32_b4", 1, 1, dir);
  kernel("matmul_fp32_b4", 2, 1, dir);
  for (int i = 2; i < argc; i++) {
    int blocks = strstr(argv[i], "two_block") ? 2 : 4;
    directed(argv[i], blocks, 1);
    if (strstr(argv[i], "compat")) directed(argv[i], 2, 1);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
