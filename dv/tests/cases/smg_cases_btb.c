#include "smg_cases.h"

/* result kinds as the testbench reads them */
#define EXPECT_EQUAL 1
#define EXPECT_AT_MOST 2

/* Fetch blocks whose addresses agree in bits 9:4 share a BTB set, so sites 1 KB apart alias. No
   taken branch ahead of the measured loop lies in this set. */
#define ALIAS_SET 0x2C
#define SET_STRIDE 0x400u
#define BTB_WAYS 4
#define INNER_PASSES 6
#define OUTER_PASSES 4

#define M_START 10
#define M_END 11
#define M_COUNT 12
#define M_SCRATCH 13

static void expect(smg_prog_t *p, int kind, int32_t want, int measured) {
  line_const(p, SMG_J, R_T0, (uint32_t)kind);
  line_const(p, SMG_J, R_T1, (uint32_t)want);
  store_j(p, R_T0, R_RES_PTR, 4);
  store_j(p, R_T1, R_RES_PTR, 4);
  store_j(p, measured, R_RES_PTR, 4);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_RES_COUNT, R_RES_COUNT, 1));
}

/* measured >= floor, as floor - measured <= 0 */
static void expect_at_least(smg_prog_t *p, int32_t floor, int measured, int scratch) {
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, scratch, R_ZERO, measured));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, scratch, scratch, floor));
  expect(p, EXPECT_AT_MOST, 0, scratch);
}

/* first block of the aliased set at least 64 bytes ahead */
static uint32_t first_alias_block(const smg_prog_t *p) {
  uint32_t block = (smg_here(p) + 64u + 15u) & ~15u;
  while (((block >> 4) & 63u) != ALIAS_SET) block += 16u;
  return block;
}

/* An inner loop whose first line, at the start of the aliased block, is a taken branch over three
   lines to the loop end in the next block. After the first miss the branch's block is fetched again
   right after the loop end's block, so an allocation that reaches the RAM late shows as a second
   miss. The skipped
   lines write registers that nothing else writes, so running one breaks the lockstep. */
static void branch_site(smg_prog_t *p, uint32_t block) {
  int end = smg_new_label(p);
  smg_pad_to(p, block - 4u);
  smg_emit_loop(p, 1, 0, INNER_PASSES, end);
  smg_endl(p);
  smg_emit_br(p, SMG_C_ALWAYS, 0, end);
  smg_endl(p);
  for (int i = 0; i < 3; i++) smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40 + i, 40 + i, 1, SMG_SZ_1));
  smg_line1(p, smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 44, 44, 1, SMG_SZ_1));
  smg_bind_last(p, end);
}

/* the same loop with a taken branch to the next sequential line, which is the loop end */
static void sequential_site(smg_prog_t *p, uint32_t block) {
  int next = smg_new_label(p), end = smg_new_label(p);
  smg_pad_to(p, block - 4u);
  smg_emit_loop(p, 1, 0, INNER_PASSES, end);
  smg_endl(p);
  smg_emit_br(p, SMG_C_ALWAYS, 0, next);
  smg_endl(p);
  smg_bind(p, next);
  smg_line1(p, smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 45, 45, 1, SMG_SZ_1));
  smg_bind_last(p, end);
}

/* An outer loop over the sites, one per 1 KB, with MISPRED read before and after into M_COUNT.
   Between the sites fetch runs through nop lines, which hold no branch. */
static void alias_loop(smg_prog_t *p, int branches, int sequential) {
  int outer = smg_new_label(p);
  uint32_t block;
  nops(p, 8);
  smg_line1(p, smg_e_mfs(M_START, SMG_SR_MISPRED));
  loop_begin(p, 0, OUTER_PASSES, outer);
  block = first_alias_block(p);
  for (int i = 0; i < branches; i++) branch_site(p, block + (uint32_t)i * SET_STRIDE);
  if (sequential) sequential_site(p, block + (uint32_t)branches * SET_STRIDE);

  /* outer end in a block of its own, after the last inner end */
  smg_align16(p);
  smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 46, 46, 1, SMG_SZ_1));
  smg_bind_last(p, outer);
  smg_line1(p, smg_e_mfs(M_END, SMG_SR_MISPRED));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, M_COUNT, M_END, M_START));
}

/* Four taken branches in one set of four ways. Each misses once, in the first inner pass of the
   first outer pass, and mispredicts, and its allocation takes a way of its own. From then on the
   set holds all four, every lookup hits and predicts the branch taken to its target, and the loops
   with counts in the instruction exit without a mispredict: 4 in all. This assumes that an
   allocation takes an invalid way while the set has one. A branch that held two entries would
   evict another, which would miss again in the next outer pass. */
void case_btb_alias4(case_t *c) {
  smg_prog_t *p = c->p;
  alias_loop(p, BTB_WAYS, 0);
  expect(p, EXPECT_EQUAL, BTB_WAYS, M_COUNT);
}

/* The same four branches, then a fifth taken branch in the set whose target is the next sequential
   line. Fetch predicts that line on a miss, so the branch never mispredicts and allocates nothing,
   the four entries stay, and the count is that of case_btb_alias4. */
void case_btb_seq_target(case_t *c) {
  smg_prog_t *p = c->p;
  alias_loop(p, BTB_WAYS, 1);
  expect(p, EXPECT_EQUAL, BTB_WAYS, M_COUNT);
}

/* Five taken branches in one set. The specification gives no victim choice for the BTB, so only
   bounds are checked. The first outer pass misses all five. A later pass in which all five hit
   would allocate nothing and leave five entries in four ways, so every later pass misses at least
   once. The inner passes after a miss hit, so no pass misses more than five times. */
void case_btb_alias5(case_t *c) {
  smg_prog_t *p = c->p;
  const int branches = BTB_WAYS + 1;
  alias_loop(p, branches, 0);
  expect_at_least(p, branches + OUTER_PASSES - 1, M_COUNT, M_SCRATCH);
  expect(p, EXPECT_AT_MOST, branches * OUTER_PASSES, M_COUNT);
}
