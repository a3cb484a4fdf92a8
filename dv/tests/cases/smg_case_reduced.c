#include <string.h>

#include "smg_enc.h"
#include "smg_gen.h"
#include "smg_model.h"

#define RESULT_ADDR 0x00000100u
#define RESULT_EQUAL 1

/* register roles (J28 to J31 belong to the frame, the end and calls) */
#define R_LOG_EPC 10
#define R_LOG_CAUSE 11
#define R_LOG_ADDR 12
#define R_RESUME 13
#define R_FAULTS 14
#define R_PASSES 15
#define R_RES_PTR 22
#define R_RES_COUNT 23
#define R_T0 24
#define R_T1 25
#define R_T2 26

/* the log registers hold this until the handler writes them */
#define NO_FAULT 0x0BADF00Du

/* the last 16 bytes that the program TCM builds hold the fetch cases at the edge of its hole */
#define EDGE_BYTES 16u

typedef struct {
  smg_prog_t *p;
  uint32_t built;      /* bytes built of each data memory bank */
  uint32_t tcm_built;  /* bytes built of the program TCM */
  int faults;
} reduced_t;

static void line_const(smg_prog_t *p, int unit, int reg, uint32_t v) {
  smg_emit_const(p, unit, reg, v);
  smg_endl(p);
}

static void store_j(smg_prog_t *p, int reg, int ptr, int post_bytes) {
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, reg, ptr, post_bytes ? SMG_AM_POST : SMG_AM_OFF, post_bytes / 2));
}

static void result(smg_prog_t *p, uint32_t want, int measured) {
  line_const(p, SMG_J, R_T0, RESULT_EQUAL);
  line_const(p, SMG_J, R_T1, want);
  store_j(p, R_T0, R_RES_PTR, 4);
  store_j(p, R_T1, R_RES_PTR, 4);
  store_j(p, measured, R_RES_PTR, 4);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_RES_COUNT, R_RES_COUNT, 1));
}

/* the log registers back to NO_FAULT and the handler's return address to the resume label */
static void arm(smg_prog_t *p, int resume) {
  line_const(p, SMG_J, R_LOG_EPC, NO_FAULT);
  line_const(p, SMG_J, R_LOG_CAUSE, NO_FAULT);
  line_const(p, SMG_J, R_LOG_ADDR, NO_FAULT);
  smg_emit_addr(p, SMG_J, R_RESUME, resume);
  smg_endl(p);
}

/* what the handler logged against what the specification gives */
static void logged(reduced_t *r, uint32_t pc, int cause, int detail, uint32_t addr) {
  smg_prog_t *p = r->p;
  result(p, pc, R_LOG_EPC);
  result(p, (uint32_t)cause | ((uint32_t)detail << 8), R_LOG_CAUSE);
  result(p, addr, R_LOG_ADDR);
  r->faults++;
}

/* one data line of one or two instructions that faults */
static void data_fault(reduced_t *r, uint32_t a, uint32_t b, int cause, int port, uint32_t addr) {
  smg_prog_t *p = r->p;
  int resume = smg_new_label(p);
  arm(p, resume);
  smg_align16(p);
  uint32_t pc = smg_here(p);
  smg_emit(p, a);
  if (b) smg_emit(p, b);
  smg_endl(p);
  smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 63, 63, 1, SMG_SZ_1));
  smg_bind(p, resume);
  logged(r, pc, cause, port, addr);
}

/* a jump whose target line cannot be fetched */
static void fetch_fault(reduced_t *r, uint32_t jump, uint32_t target) {
  smg_prog_t *p = r->p;
  int resume = smg_new_label(p);
  arm(p, resume);
  smg_line1(p, jump);
  smg_bind(p, resume);
  logged(r, target, SMG_EXC_FETCH, 0, target);
}

static void jump_to(reduced_t *r, uint32_t target) {
  line_const(r->p, SMG_J, R_T2, target);
  fetch_fault(r, smg_e_jumpr(0, R_T2), target);
}

static void setup(smg_prog_t *p) {
  line_const(p, SMG_J, R_RES_PTR, RESULT_ADDR + 4u);
  line_const(p, SMG_J, R_RES_COUNT, 0);
  line_const(p, SMG_J, R_FAULTS, 0);
  line_const(p, SMG_J, R_PASSES, 0);
  for (int reg = 0; reg < 64; reg += 4) smg_line1(p, smg_e_movi(SMG_BLK_XY, reg, reg + 1, SMG_SZ_4));
}

static void handler(smg_prog_t *p, int label) {
  smg_align16(p);
  smg_bind(p, label);
  smg_line1(p, smg_e_mfs(R_LOG_EPC, SMG_SR_EPC));
  smg_line1(p, smg_e_mfs(R_LOG_CAUSE, SMG_SR_ECAUSE));
  smg_line1(p, smg_e_mfs(R_LOG_ADDR, SMG_SR_EADDR));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_FAULTS, R_FAULTS, 1));
  smg_line1(p, smg_e_mts(SMG_SR_EPC, R_RESUME));
  smg_line1(p, smg_e_rte());
}

static void pointers(smg_prog_t *p, int jreg, uint32_t jval, int kreg, uint32_t kval) {
  smg_emit_const(p, SMG_J, jreg, jval);
  smg_emit_const(p, SMG_K, kreg, kval);
  smg_endl(p);
}

/* loads and stores up to the last rows built, which must not fault */
static void data_inside(reduced_t *r) {
  smg_prog_t *p = r->p;
  uint32_t top = r->built;

  /* the last row pair of banks 0 and 1, stored and read back at once */
  pointers(p, 1, top - 32u, 1, 0x10000u + top - 64u);
  smg_line2(p, smg_e_st(SMG_J, 8, SMG_RT_X, 8, 1, SMG_AM_OFF, 0), smg_e_st(SMG_K, 8, SMG_RT_Y, 16, 1, SMG_AM_OFF, 0));
  smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_Y, 40, 1, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_X, 40, 1, SMG_AM_OFF, 0));

  /* unaligned across the last two rows of bank 2, its last word, and the first row of bank 1 */
  pointers(p, 2, 0x20000u + top - 36u, 2, 0x20000u + top - 4u);
  pointers(p, 3, 0x30000u + top - 4u, 3, 0x10000u);
  smg_line2(p, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, 24, 2, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 1, SMG_RT_K, 5, 2, SMG_AM_OFF, 0));
  smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 48, 2, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 48, 3, SMG_AM_OFF, 0));
  smg_line2(p, smg_e_ld(SMG_J, 1, SMG_RT_J, 5, 3, SMG_AM_OFF, 0), smg_e_st(SMG_K, 4, SMG_RT_X, 4, 3, SMG_AM_OFF, 0));

  /* a DAB load that ends six bytes short of the hole */
  pointers(p, 4, top - 22u, 4, 0);
  smg_line1(p, smg_e_ldd(SMG_J, 4, SMG_RT_X, 56, 4, SMG_AM_OFF, 0));
}

/* every data access that touches a hole in any byte faults with ACCESS, and MISALIGN outranks it */
static void data_holes(reduced_t *r) {
  smg_prog_t *p = r->p;
  uint32_t top = r->built;
  uint32_t hole1 = 0x10000u + top, hole2 = 0x20000u + top, hole3 = 0x30000u + top;

  /* the first byte of the hole of bank 0, and a store of the same line to a built row */
  pointers(p, 6, top, 6, 0x2000u);
  data_fault(r, smg_e_ld(SMG_J, 1, SMG_RT_X, 0, 6, SMG_AM_OFF, 0), smg_e_st(SMG_K, 1, SMG_RT_Y, 0, 6, SMG_AM_OFF, 0),
             SMG_EXC_ACCESS, 0, top);

  /* a post-modified store in the hole of bank 1, and one that runs from the last built row into the
     hole of bank 0: port 0 is reported */
  pointers(p, 16, hole1 + 32u, 7, top - 16u);
  data_fault(r, smg_e_st(SMG_J, 4, SMG_RT_X, 0, 16, SMG_AM_POST, 16), smg_e_st(SMG_K, 8, SMG_RT_Y, 8, 7, SMG_AM_OFF, 0),
             SMG_EXC_ACCESS, 0, hole1 + 32u);

  /* from the top of the hole of bank 0 into the first row of bank 1 */
  pointers(p, 7, 0, 8, 0x10000u - 16u);
  data_fault(r, smg_e_ld(SMG_K, 8, SMG_RT_Y, 0, 8, SMG_AM_OFF, 0), 0, SMG_EXC_ACCESS, 1, 0x10000u - 16u);

  /* the top word of bank 3 on port 0 and another hole on port 1 */
  pointers(p, 7, 0x40000u - 4u, 9, hole1 + 0x4000u);
  data_fault(r, smg_e_ld(SMG_J, 1, SMG_RT_X, 0, 7, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 1, SMG_RT_Y, 0, 9, SMG_AM_OFF, 0),
             SMG_EXC_ACCESS, 0, 0x40000u - 4u);

  /* a hole on port 0 and a misaligned load of a built row on port 1 */
  pointers(p, 8, 0x28000u, 10, 0x2002u);
  data_fault(r, smg_e_ld(SMG_J, 1, SMG_RT_X, 0, 8, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 1, SMG_RT_Y, 0, 10, SMG_AM_OFF, 0),
             SMG_EXC_MISALIGN, 1, 0x2002u);

  /* misaligned inside the hole, and an offset that carries a pointer to the last built row into it */
  pointers(p, 9, top + 2u, 11, top - 32u);
  data_fault(r, smg_e_ld(SMG_J, 2, SMG_RT_X, 0, 9, SMG_AM_OFF, 0), 0, SMG_EXC_MISALIGN, 0, top + 2u);
  data_fault(r, smg_e_ld(SMG_K, 4, SMG_RT_Y, 0, 11, SMG_AM_OFF, 16), 0, SMG_EXC_ACCESS, 1, top);

  /* a store beside a load of the hole of bank 3 */
  pointers(p, 17, 0x2100u, 12, hole3);
  data_fault(r, smg_e_st(SMG_J, 8, SMG_RT_X, 8, 17, SMG_AM_POST, 16), smg_e_ld(SMG_K, 1, SMG_RT_Y, 0, 12, SMG_AM_OFF, 0),
             SMG_EXC_ACCESS, 1, hole3);

  /* a DAB load that runs into the hole of bank 2, and a store to its first row */
  pointers(p, 18, hole2 - 6u, 13, hole2);
  data_fault(r, smg_e_ldd(SMG_J, 4, SMG_RT_X, 0, 18, SMG_AM_OFF, 0), 0, SMG_EXC_ACCESS, 0, hole2 - 6u);
  data_fault(r, smg_e_st(SMG_K, 4, SMG_RT_X, 0, 13, SMG_AM_OFF, 0), 0, SMG_EXC_ACCESS, 1, hole2);

  /* the faulting lines changed nothing: no post-modify, and no store (the lockstep compares the
     loads with the model) */
  result(p, hole1 + 32u, 16);
  result(p, 0x2100u, 17);
  pointers(p, 1, top - 32u, 1, 0x2000u);
  smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 32, 1, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 32, 1, SMG_AM_OFF, 0));
  smg_line1(p, smg_e_ld(SMG_J, 8, SMG_RT_Y, 56, 17, SMG_AM_OFF, 0));
}

/* jumps into the hole of the program TCM, a line that runs into it, and lines just before it */
static void fetch_holes(reduced_t *r) {
  smg_prog_t *p = r->p;
  uint32_t hole = SMG_PTCM_BASE + r->tcm_built;
  uint32_t edge = hole - EDGE_BYTES;
  uint32_t far = SMG_PTCM_BASE + 0x8000u, off_grid = hole + 0x2004u, last = SMG_PTCM_BASE + SMG_PTCM_SIZE - 4u;

  /* the first byte of the hole by JUMPR, a later row by JUMP, a word off the 16-byte grid by BR and
     the top word of the range by CALLR */
  jump_to(r, hole);

  int resume = smg_new_label(p);
  arm(p, resume);
  smg_line1(p, smg_e_jump((int32_t)(far - smg_here(p)) / 4));
  smg_bind(p, resume);
  logged(r, far, SMG_EXC_FETCH, 0, far);

  resume = smg_new_label(p);
  arm(p, resume);
  smg_line1(p, smg_e_br(SMG_C_ALWAYS, 0, (int32_t)(off_grid - smg_here(p)) / 4));
  smg_bind(p, resume);
  logged(r, off_grid, SMG_EXC_FETCH, 0, off_grid);

  line_const(p, SMG_J, R_T2, last);
  fetch_fault(r, smg_e_callr(0, R_T2), last);

  /* the two lines before the edge run and come back while fetch may run ahead into the hole */
  resume = smg_new_label(p);
  arm(p, resume);
  line_const(p, SMG_J, R_T2, edge);
  smg_line1(p, smg_e_jumpr(0, R_T2));
  smg_bind(p, resume);
  result(p, NO_FAULT, R_LOG_EPC);
  result(p, 1, R_PASSES);

  /* a line that starts in the last built row and ends in the hole */
  jump_to(r, edge + 8u);
}

static int build(smg_state_t *img) {
  reduced_t r;
  smg_prog_t p, tail;
  memset(&r, 0, sizeof(r));
  r.p = &p;
  r.built = 64u * img->hb_rows;
  r.tcm_built = 32u * img->ptcm_rows;

  /* the cases need holes of at least half of each range, and the program and its data must fit
     below them */
  if (img->hb_rows < 256u || img->hb_rows > 512u || img->ptcm_rows < 256u || img->ptcm_rows > 1024u) return -1;

  for (uint32_t bank = 0; bank < 4; bank++)
    for (uint32_t a = 0; a < r.built; a += 4) smg_wr32(img, bank * 0x10000u + a, a * 0x9E3779B1u + 0x7F4A7C15u + bank);
  smg_wr32(img, SMG_RESULT_ADDR, 0);

  smg_prog_init(&p, SMG_BOOT_PC);
  int main_label = smg_new_label(&p), handler_label = smg_new_label(&p);
  smg_gen_frame(&p, main_label);
  smg_bind(&p, main_label);
  setup(&p);
  smg_emit_addr(&p, SMG_J, R_T2, handler_label);
  smg_endl(&p);
  smg_line1(&p, smg_e_mts(SMG_SR_EVEC, R_T2));

  data_inside(&r);
  data_holes(&r);
  fetch_holes(&r);
  result(&p, (uint32_t)r.faults, R_FAULTS);

  line_const(&p, SMG_J, R_T0, RESULT_ADDR);
  smg_line1(&p, smg_e_st(SMG_J, 1, SMG_RT_J, R_RES_COUNT, R_T0, SMG_AM_OFF, 0));
  smg_gen_end(&p);
  handler(&p, handler_label);
  int rc = smg_prog_finish(&p);
  if (smg_here(&p) > SMG_PTCM_BASE + r.tcm_built - EDGE_BYTES) rc = -1;
  smg_gen_load(img, &p);
  smg_prog_free(&p);

  /* at the edge: a line that counts, a jump back, and two words without the last bit that leave
     the line open into the hole */
  smg_prog_init(&tail, SMG_PTCM_BASE + r.tcm_built - EDGE_BYTES);
  smg_line1(&tail, smg_e_agui(SMG_J, SMG_A_ADD, R_PASSES, R_PASSES, 1));
  smg_line1(&tail, smg_e_jumpr(0, R_RESUME));
  smg_emit(&tail, smg_e_nop());
  smg_emit(&tail, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 62, 62, 1, SMG_SZ_1));
  smg_gen_load(img, &tail);
  smg_prog_free(&tail);
  return rc;
}

/* The reduced-depth testbench links this file in place of the other directed cases, so it defines
   their entry point. Builds the program into img at the depths the model was given; 0 when built,
   1 for a name it does not know, -1 on failure. */
int smg_case_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en) {
  (void)seed;
  if (strcmp(test, "case_reduced_depth")) return 1;
  smg_reset(img, SMG_BOOT_PC, fpu_en, icache_en);
  return build(img);
}
