#include <string.h>

#include "smg_cases.h"

/* data-memory code registers and fields, as the specification numbers them */
#define SR_ECCCTL 0x31
#define SR_ECCSTAT 0x32
#define ECC_EN 0x1u
#define ECC_SCRUB 0x2u
#define ECC_INIT 0x4u
#define ECC_ILOG(n) ((uint32_t)(n) << 8)
#define STAT_BUSY 0x1u
#define STAT_CE 0x2u

#define RESULT_AT_MOST 2

/* A sweep ends within 4/3 x 1,024 rows plus 2 cycles of its start, and the start waits for the
   store queue and for the locks in flight. The poll loop adds up to one pass of its own. */
#define SWEEP_LIMIT 1400

/* with DMA beats of partial words the sweep can take 2 x 1,024 rows plus 2 cycles */
#define SWEEP_LIMIT_DMA 2110

/* FIR-like buffers in bank 0 and the rows the cases fill in bank 1 (64 rows of both half-banks) */
#define FIR_X 0x00001000u
#define FIR_H 0x00001800u
#define FIR_WORDS 512
#define FILL_BASE 0x00010000u
#define FILL_BYTES 0x1000u

/* the word the race case stores to, in bank 3 where the model leaves DMA alone */
#define RACE_WORD 0x00032040u

#define R_CYCLE0 10
#define R_CYCLE1 11
#define R_SWEEP 12
#define R_STAT 13
#define R_RACE_PTR 14
#define R_POLL R_T0

static void scrub_setup(smg_prog_t *p) {
  line_const(p, SMG_J, R_MARK_PTR, MARK_ADDR);
  line_const(p, SMG_J, R_RES_PTR, RESULT_ADDR + 4u);
  line_const(p, SMG_J, R_RES_COUNT, 0);
  line_const(p, SMG_J, R_ZERO, 0);
  for (int r = 0; r < 64; r += 4) smg_line1(p, smg_e_movi(SMG_BLK_XY, r, r + 1, SMG_SZ_4));
}

static void scrub_result(smg_prog_t *p, int kind, uint32_t want, int measured) {
  line_const(p, SMG_J, R_T0, (uint32_t)kind);
  line_const(p, SMG_J, R_T1, want);
  store_j(p, R_T0, R_RES_PTR, 4);
  store_j(p, R_T1, R_RES_PTR, 4);
  store_j(p, measured, R_RES_PTR, 4);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_RES_COUNT, R_RES_COUNT, 1));
}

/* MFS of ECCSTAT until the bits of mask read as want (0 or mask) */
static void poll_stat(smg_prog_t *p, uint32_t mask, int set) {
  int top = smg_new_label(p);
  smg_bind(p, top);
  smg_line1(p, smg_e_mfs(R_POLL, SR_ECCSTAT));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_AND, R_POLL, R_POLL, (int)mask));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_CMP, 0, R_POLL, set ? (int)mask : 0));
  smg_emit_br(p, SMG_C_JEQ, 1, top);
  smg_endl(p);
}

/* INIT, timed by CYCLE_LO around the wait for INIT_BUSY to fall */
static void sweep(smg_prog_t *p, int ilog) {
  smg_line1(p, smg_e_mfs(R_CYCLE0, SMG_SR_CYCLE_LO));
  set_sysreg(p, SR_ECCCTL, ECC_INIT | ECC_ILOG(ilog));
  poll_stat(p, STAT_BUSY, 0);
  smg_line1(p, smg_e_mfs(R_CYCLE1, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_SWEEP, R_CYCLE1, R_CYCLE0));
}

static void code_on(smg_prog_t *p, int ilog) {
  sweep(p, ilog);
  scrub_result(p, RESULT_AT_MOST, SWEEP_LIMIT, R_SWEEP);
  set_sysreg(p, SR_ECCCTL, ECC_EN | ECC_SCRUB | ECC_ILOG(ilog));
}

/* 8-word stores of the X registers over [base, base + bytes) */
static void fill(smg_prog_t *p, uint32_t base, uint32_t bytes) {
  int end = smg_new_label(p);
  line_const(p, SMG_J, 1, base);
  loop_begin(p, 1, (int)(bytes / 32u), end);
  smg_line1(p, smg_e_st(SMG_J, 8, SMG_RT_X, 0, 1, SMG_AM_POST, 16));
  smg_bind_last(p, end);
}

/* two 8-word loads a line from the sample and tap buffers, summed in both blocks */
static void fir_loop(smg_prog_t *p, int passes) {
  int outer = smg_new_label(p), inner = smg_new_label(p);
  loop_begin(p, 0, passes, outer);
  line_const(p, SMG_J, 1, FIR_X);
  line_const(p, SMG_K, 1, FIR_H);
  loop_begin(p, 1, FIR_WORDS / 8, inner);
  smg_line3(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 0, 1, SMG_AM_POST, 16), smg_e_ld(SMG_K, 8, SMG_RT_Y, 0, 1, SMG_AM_POST, 16),
            smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 16, 16, 8, SMG_SZ_4));
  smg_bind_last(p, inner);
  smg_bind_last(p, outer);
}

/* the FIR-like loop with a store of a fresh value to the race word every line */
static void race_loop(smg_prog_t *p, int passes) {
  int outer = smg_new_label(p), inner = smg_new_label(p);
  line_const(p, SMG_J, R_RACE_PTR, RACE_WORD);
  loop_begin(p, 0, passes, outer);
  line_const(p, SMG_K, 1, FIR_H);
  loop_begin(p, 1, FIR_WORDS / 8, inner);
  smg_line3(p, smg_e_st(SMG_J, 1, SMG_RT_X, 40, R_RACE_PTR, SMG_AM_OFF, 0),
            smg_e_ld(SMG_K, 8, SMG_RT_Y, 0, 1, SMG_AM_POST, 16), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 40, 1, SMG_SZ_1));
  smg_bind_last(p, inner);
  smg_bind_last(p, outer);
}

static void stat_to_result(smg_prog_t *p) {
  smg_line1(p, smg_e_mfs(R_STAT, SR_ECCSTAT));
  store_j(p, R_STAT, R_RES_PTR, 4);
}

/* patrol at INTERVAL 16 under the loop; the testbench flips a word no line touches */
static void case_ecc_patrol_fir(smg_prog_t *p) {
  code_on(p, 4);
  fill(p, FIR_X, 2u * FIR_WORDS * 4u);
  mark(p, 1);
  fir_loop(p, 800);
  mark(p, 2);
  stat_to_result(p);
}

/* stores to the race word under patrol, then loads only while DMA and the debugger write it */
static void case_ecc_repair_race(smg_prog_t *p) {
  code_on(p, 4);
  fill(p, FIR_X, 2u * FIR_WORDS * 4u);
  mark(p, 1);
  race_loop(p, 450);
  mark(p, 2);
  fir_loop(p, 700);
  mark(p, 3);
  stat_to_result(p);
}

/* INIT while the testbench streams DMA into bank 3 from mark 1 to mark 3 */
static void case_ecc_init_dma(smg_prog_t *p) {
  mark(p, 1);
  fir_loop(p, 4);
  sweep(p, 8);
  scrub_result(p, RESULT_AT_MOST, SWEEP_LIMIT_DMA, R_SWEEP);
  mark(p, 2);
  fir_loop(p, 8);
  mark(p, 3);
  set_sysreg(p, SR_ECCCTL, ECC_EN | ECC_ILOG(8));
  fir_loop(p, 2);
}

/* INIT as soon as patrol has found a CE in the filled rows, whose every word the testbench flips */
static void case_ecc_init_repair(smg_prog_t *p) {
  code_on(p, 4);
  fill(p, FILL_BASE, FILL_BYTES);
  mark(p, 1);
  poll_stat(p, STAT_CE, 1);
  set_sysreg(p, SR_ECCCTL, ECC_INIT | ECC_EN | ECC_SCRUB | ECC_ILOG(4));
  poll_stat(p, STAT_BUSY, 0);
  mark(p, 2);
  fir_loop(p, 8);
  stat_to_result(p);
}

/* the same rows under repair when the testbench resets the core; the run starts again from boot */
static void case_ecc_reset_repair(smg_prog_t *p) {
  code_on(p, 4);
  fill(p, FILL_BASE, FILL_BYTES);
  mark(p, 1);
  fir_loop(p, 60);
  mark(p, 2);
}

/* filled rows, then a sweep that the testbench cuts short by a core reset */
static void case_ecc_reset_sweep(smg_prog_t *p) {
  fill(p, FILL_BASE, FILL_BYTES);
  mark(p, 1);
  code_on(p, 8);
  fir_loop(p, 8);
  mark(p, 2);
}

typedef struct {
  const char *name;
  void (*build)(smg_prog_t *p);
} scrub_entry_t;

static const scrub_entry_t scrub_cases[] = {
  {"case_ecc_patrol_fir", case_ecc_patrol_fir},
  {"case_ecc_repair_race", case_ecc_repair_race},
  {"case_ecc_init_dma", case_ecc_init_dma},
  {"case_ecc_init_repair", case_ecc_init_repair},
  {"case_ecc_reset_repair", case_ecc_reset_repair},
  {"case_ecc_reset_sweep", case_ecc_reset_sweep},
};

/* Builds a scrub case into img as smg_case_build does, over an all-zero data image so that a sweep
   leaves the memory the image gives; 1 for a name it does not know. */
int smg_scrub_case_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en) {
  (void)seed;
  for (size_t i = 0; i < sizeof(scrub_cases) / sizeof(scrub_cases[0]); i++) {
    if (strcmp(test, scrub_cases[i].name)) continue;
    smg_prog_t p;
    int main_label;
    smg_reset(img, SMG_BOOT_PC, fpu_en, icache_en);
    for (uint32_t a = 0; a < SMG_DMEM_SIZE; a += 4) smg_wr32(img, a, 0);
    smg_prog_init(&p, SMG_BOOT_PC);
    main_label = smg_new_label(&p);
    smg_gen_frame(&p, main_label);
    smg_bind(&p, main_label);
    scrub_setup(&p);
    scrub_cases[i].build(&p);
    line_const(&p, SMG_J, R_T0, RESULT_ADDR);
    smg_line1(&p, smg_e_st(SMG_J, 1, SMG_RT_J, R_RES_COUNT, R_T0, SMG_AM_OFF, 0));
    smg_gen_end(&p);
    int rc = smg_prog_finish(&p);
    smg_gen_load(img, &p);
    smg_prog_free(&p);
    return rc;
  }
  return 1;
}
