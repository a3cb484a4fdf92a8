#include <string.h>

#include "smg_cases.h"

#define EXPECT_AT_MOST 2

/* ECCCTL value that starts a sweep with EN clear, and the INIT_BUSY bit of ECCSTAT */
#define ECC_INIT_CTL 0x00000804u
#define STAT_BUSY 0x1u

/* rows that the testbench writes by DMA at each mark, and where each sequence leaves its loaded
   words for the testbench; the table below is repeated in smg_tb_cases_flow.sv */
#define DAB_ROW_BANK0 0x000013C0u
#define DAB_ROW_BANK2 0x000213C0u
#define DAB_CHECK_BASE 0x00000200u
#define DAB_STORE_VALUE 0x5A5A3C3Cu
#define DAB_DELAY_PASSES 200

/* the program that DMA loads over the old one, staged in data memory as base, word count, words */
#define CODE_STAGE 0x00028000u
#define CODE_STAGE_MAX 256
#define NEW_CODE_BASE 0x00080880u
#define STALE_PC 0x00080910u
#define SPIN_PC 0x00080C00u
#define SUB_PC 0x00080C40u
#define LOOP_PASSES 20
#define BODY_LINES 4
#define MISPREDICT_PENALTY 6
#define STALE_MISPREDICTS 2
#define RUNS 2

#define R_PTR0 1
#define R_CHECK 2
#define R_INIT 3
#define R_STORE 5
#define R_MIS0 10
#define R_CYC0 11
#define R_CYC1 12
#define R_MIS1 13
#define R_PASSES 14
#define R_RUNS 15
#define R_MIS_LIMIT 17
#define R_CYC_LIMIT 18
#define R_POLL R_T0

static void flow_setup(smg_prog_t *p) {
  line_const(p, SMG_J, R_MARK_PTR, MARK_ADDR);
  line_const(p, SMG_J, R_RES_PTR, RESULT_ADDR + 4u);
  line_const(p, SMG_J, R_RES_COUNT, 0);
  line_const(p, SMG_J, R_ZERO, 0);
  for (int r = 0; r < 64; r += 4) smg_line1(p, smg_e_movi(SMG_BLK_XY, r, r + 1, SMG_SZ_4));
}

static void flow_finish(smg_prog_t *p) {
  line_const(p, SMG_J, R_T0, RESULT_ADDR);
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, R_RES_COUNT, R_T0, SMG_AM_OFF, 0));
  smg_gen_end(p);
}

static void alu_x(smg_prog_t *p) { smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 40, 1, SMG_SZ_1)); }

/* MFS of ECCSTAT until INIT_BUSY reads 0 */
static void wait_sweep(smg_prog_t *p) {
  int top = smg_new_label(p);
  smg_bind(p, top);
  smg_line1(p, smg_e_mfs(R_POLL, SMG_SR_ECCSTAT));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_AND, R_POLL, R_POLL, (int)STAT_BUSY));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_CMP, 0, R_POLL, 0));
  smg_emit_br(p, SMG_C_JEQ, 1, top);
  smg_endl(p);
}

/* DAB loads around an INIT line */

enum { STORE_NONE, STORE_OLDER, STORE_YOUNGER };

typedef struct {
  uint32_t row;
  int gap;
  int two_loads;
  int store;
} dab_seq_t;

/* gap: lines between the INIT line and the line that loads again */
static const dab_seq_t dab_seqs[] = {
  {DAB_ROW_BANK0, 0, 1, STORE_NONE},
  {DAB_ROW_BANK2, 0, 1, STORE_NONE},
  {DAB_ROW_BANK0, 1, 0, STORE_NONE},
  {DAB_ROW_BANK0, 2, 0, STORE_NONE},
  {DAB_ROW_BANK0, 0, 1, STORE_OLDER},
  {DAB_ROW_BANK0, 1, 1, STORE_YOUNGER},
};

#define DAB_SEQS (int)(sizeof(dab_seqs) / sizeof(dab_seqs[0]))

/* Line 1 fills both DABs from the row that DMA has just written (port 0 one word, port 1 two words,
   both at halfword offsets), line 2 is an ALU line, line 3 writes INIT, and the loads that follow
   must see the swept row. The loaded words are stored for the testbench after the sweep. */
static void dab_sequence(smg_prog_t *p, int s, const dab_seq_t *q) {
  line_const(p, SMG_J, R_PTR0, q->row + 2u);
  line_const(p, SMG_K, R_PTR0, q->row + 6u);
  line_const(p, SMG_K, 2, q->row + 4u);
  line_const(p, SMG_J, R_CHECK, DAB_CHECK_BASE + 32u * (uint32_t)s);
  line_const(p, SMG_J, R_INIT, ECC_INIT_CTL);
  line_const(p, SMG_J, R_STORE, DAB_STORE_VALUE);
  smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_MOVJ, 20, R_STORE, 0, SMG_SZ_1));

  // the testbench writes the row by DMA while the loop runs
  int wait_end = smg_new_label(p);
  mark(p, (uint32_t)s + 1u);
  loop_begin(p, 1, DAB_DELAY_PASSES, wait_end);
  alu_x(p);
  smg_bind_last(p, wait_end);
  nops(p, 2);

  smg_line2(p, smg_e_ldd(SMG_J, 1, SMG_RT_X, 8, R_PTR0, SMG_AM_OFF, 0),
            smg_e_ldd(SMG_K, 2, SMG_RT_X, 10, R_PTR0, SMG_AM_OFF, 0));
  if (q->store == STORE_OLDER)
    smg_line2(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 40, 1, SMG_SZ_1), smg_e_st(SMG_K, 1, SMG_RT_X, 20, 2, SMG_AM_OFF, 0));
  else
    alu_x(p);
  smg_line1(p, smg_e_mts(SMG_SR_ECCCTL, R_INIT));
  for (int g = 0; g < q->gap; g++) {
    if (g == 0 && q->store == STORE_YOUNGER)
      smg_line1(p, smg_e_st(SMG_K, 1, SMG_RT_X, 20, 2, SMG_AM_OFF, 0));
    else
      alu_x(p);
  }
  if (q->two_loads)
    smg_line2(p, smg_e_ldd(SMG_J, 1, SMG_RT_X, 12, R_PTR0, SMG_AM_OFF, 0),
              smg_e_ldd(SMG_K, 2, SMG_RT_X, 14, R_PTR0, SMG_AM_OFF, 0));
  else
    smg_line1(p, smg_e_ldd(SMG_J, 1, SMG_RT_X, 12, R_PTR0, SMG_AM_OFF, 0));

  wait_sweep(p);
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_X, 8, R_CHECK, SMG_AM_POST, 2));
  smg_line1(p, smg_e_st(SMG_J, 2, SMG_RT_X, 10, R_CHECK, SMG_AM_POST, 4));
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_X, 12, R_CHECK, SMG_AM_POST, 2));
  smg_line1(p, smg_e_st(SMG_J, 2, SMG_RT_X, 14, R_CHECK, SMG_AM_POST, 4));
}

static int case_dab_after_init(smg_state_t *img, smg_prog_t *p) {
  (void)img;
  for (int s = 0; s < DAB_SEQS; s++) dab_sequence(p, s, &dab_seqs[s]);
  mark(p, (uint32_t)DAB_SEQS + 1u);
  flow_finish(p);
  return 0;
}

/* a BTB entry left by code that DMA has since replaced */

enum { OLD_BRANCH, OLD_CALL };
enum { STALE_IN_BODY, STALE_AT_END };

/* Old code: a loop whose closing BR at STALE_PC is taken three times, or a zero-overhead loop of
   three passes whose body calls a routine from STALE_PC. Either leaves one entry for STALE_PC with
   a counter of 2 or 3. The program then marks 1 and waits at SPIN_PC for the debugger, with no
   other control transfer in the range that the new code takes. */
static void old_code(smg_prog_t *p, int kind) {
  int spin = smg_new_label(p), sub = smg_new_label(p);
  if (kind == OLD_BRANCH) {
    int top = smg_new_label(p);
    line_const(p, SMG_J, R_PASSES, 4);
    smg_pad_to(p, STALE_PC - 0x20u);
    smg_bind(p, top);
    smg_line1(p, smg_e_agui(SMG_J, SMG_A_SUB, R_PASSES, R_PASSES, 1));
    for (int i = 0; i < 6; i++) alu_x(p);
    smg_line1(p, smg_e_agui(SMG_J, SMG_A_CMP, 0, R_PASSES, 0));
    smg_emit_br(p, SMG_C_JEQ, 1, top);
    smg_endl(p);
  } else {
    int end = smg_new_label(p);
    smg_pad_to(p, STALE_PC - 0x20u);
    loop_begin(p, 0, 3, end);
    for (int i = 0; i < 4; i++) alu_x(p);
    smg_emit_call(p, sub);
    smg_endl(p);
    alu_x(p);
    smg_bind_last(p, end);
  }
  mark(p, 1);
  smg_pad_to(p, SPIN_PC);
  smg_bind(p, spin);
  smg_emit_jump(p, spin);
  smg_endl(p);
  smg_pad_to(p, SUB_PC);
  smg_bind(p, sub);
  smg_line1(p, smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 41, 41, 1, SMG_SZ_1));
  smg_line1(p, smg_e_ret());
}

static void result_limit(smg_prog_t *p, int limit, int measured) {
  line_const(p, SMG_J, R_T0, EXPECT_AT_MOST);
  store_j(p, R_T0, R_RES_PTR, 4);
  store_j(p, limit, R_RES_PTR, 4);
  store_j(p, measured, R_RES_PTR, 4);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_RES_COUNT, R_RES_COUNT, 1));
}

/* New code: MISPRED and CYCLE_LO around a four-line zero-overhead loop of 20 passes whose body
   starts on a 16-byte boundary at STALE_PC - 16, where STALE_PC is an ALU line, run twice. The
   cycles from the first MFS of CYCLE_LO to the second span the MFS, the LOOP line and the 80 body
   lines. The loop costs no cycle beyond its lines, and a mispredict at most 6, so a stale entry
   that is weakened on each wrong prediction costs at most two mispredicts and 12 cycles in the
   first run and nothing in the second. */
static void new_code(smg_prog_t *p, int stale_at) {
  const int lines = 2 + BODY_LINES * LOOP_PASSES;
  int run = smg_new_label(p), end = smg_new_label(p);
  line_const(p, SMG_J, R_RUNS, RUNS);
  line_const(p, SMG_J, R_MIS_LIMIT, STALE_MISPREDICTS);
  line_const(p, SMG_J, R_CYC_LIMIT, (uint32_t)(lines + STALE_MISPREDICTS * MISPREDICT_PENALTY));
  smg_pad_to(p, STALE_PC - 0x1Cu);
  smg_bind(p, run);
  smg_line1(p, smg_e_mfs(R_MIS0, SMG_SR_MISPRED));
  smg_line1(p, smg_e_mfs(R_CYC0, SMG_SR_CYCLE_LO));
  smg_emit_loop(p, 1, 0, LOOP_PASSES, end);
  smg_endl(p);
  smg_line2(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 40, 1, SMG_SZ_1), smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 41, 41, 1, SMG_SZ_1));
  if (stale_at == STALE_IN_BODY) {
    smg_line2(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 42, 42, 1, SMG_SZ_1), smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 43, 43, 1, SMG_SZ_1));
    alu_x(p);
    smg_line1(p, smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 44, 44, 1, SMG_SZ_1));
  } else {
    smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 42, 42, 1, SMG_SZ_1));
    smg_line1(p, smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 43, 43, 1, SMG_SZ_1));
    /* not X40, which the first body line reads one line later and would wait for */
    smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 44, 44, 1, SMG_SZ_1));
  }
  smg_bind_last(p, end);
  smg_line1(p, smg_e_mfs(R_CYC1, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_mfs(R_MIS1, SMG_SR_MISPRED));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_CYC1, R_CYC1, R_CYC0));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_MIS1, R_MIS1, R_MIS0));
  result_limit(p, R_MIS_LIMIT, R_MIS1);
  result_limit(p, R_CYC_LIMIT, R_CYC1);

  // the second run, through the same lines once the entry has been weakened
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_MOV, R_MIS_LIMIT, 0, 0));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_MOV, R_CYC_LIMIT, 0, lines));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_SUB, R_RUNS, R_RUNS, 1));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_CMP, 0, R_RUNS, 0));
  smg_emit_br(p, SMG_C_JEQ, 1, run);
  smg_endl(p);
  flow_finish(p);
}

/* the new code into the data image at CODE_STAGE, in whole 32-byte rows */
static int stage_code(smg_state_t *img, int stale_at) {
  smg_prog_t n;
  smg_prog_init(&n, NEW_CODE_BASE);
  new_code(&n, stale_at);
  while (n.n % 8) smg_emit(&n, smg_e_nop());
  int rc = smg_prog_finish(&n);
  if (n.n > CODE_STAGE_MAX) rc = -1;
  if (smg_label_addr(&n, 0) != STALE_PC - 0x1Cu) rc = -1;
  smg_wr32(img, CODE_STAGE, NEW_CODE_BASE);
  smg_wr32(img, CODE_STAGE + 4u, (uint32_t)n.n);
  for (int i = 0; i < n.n; i++) smg_wr32(img, CODE_STAGE + 8u + 4u * (uint32_t)i, n.words[i]);
  smg_prog_free(&n);
  return rc;
}

static int btb_stale(smg_state_t *img, smg_prog_t *p, int kind, int stale_at) {
  old_code(p, kind);
  return stage_code(img, stale_at);
}

static int case_btb_stale_entry(smg_state_t *img, smg_prog_t *p) { return btb_stale(img, p, OLD_BRANCH, STALE_IN_BODY); }

static int case_btb_stale_loop_end(smg_state_t *img, smg_prog_t *p) { return btb_stale(img, p, OLD_BRANCH, STALE_AT_END); }

static int case_btb_stale_call(smg_state_t *img, smg_prog_t *p) { return btb_stale(img, p, OLD_CALL, STALE_IN_BODY); }

typedef struct {
  const char *name;
  int (*build)(smg_state_t *img, smg_prog_t *p);
} flow_entry_t;

static const flow_entry_t flow_cases[] = {
  {"case_dab_after_init", case_dab_after_init},
  {"case_btb_stale_entry", case_btb_stale_entry},
  {"case_btb_stale_loop_end", case_btb_stale_loop_end},
  {"case_btb_stale_call", case_btb_stale_call},
};

/* Builds a flow case into img as smg_case_build does; 1 for a name it does not know. */
int smg_flow_case_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en) {
  (void)seed;
  for (size_t i = 0; i < sizeof(flow_cases) / sizeof(flow_cases[0]); i++) {
    if (strcmp(test, flow_cases[i].name)) continue;
    smg_prog_t p;
    int main_label;
    smg_reset(img, SMG_BOOT_PC, fpu_en, icache_en);
    for (uint32_t a = 0; a < SMG_DMEM_SIZE; a += 4) smg_wr32(img, a, a * 0x9E3779B1u + 0x7F4A7C15u);
    smg_wr32(img, SMG_RESULT_ADDR, 0);
    smg_prog_init(&p, SMG_BOOT_PC);
    main_label = smg_new_label(&p);
    smg_gen_frame(&p, main_label);
    smg_bind(&p, main_label);
    flow_setup(&p);
    int rc = flow_cases[i].build(img, &p);
    if (smg_prog_finish(&p) != 0) rc = -1;
    smg_gen_load(img, &p);
    smg_prog_free(&p);
    return rc;
  }
  return 1;
}
