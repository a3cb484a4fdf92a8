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

/* Loops closed by a taken conditional branch, each run twice from a fresh site with a short and a
   long count. Fetch reads one 16-byte block a cycle, and a BTB hit on a taken branch costs one
   fetch cycle, so a body of n lines over k blocks takes k + 1 fetch cycles a pass and issues in n.
   The alignment buffer hides the bubble once fetch runs ahead of issue, so a pass costs
   max(n, k + 1) cycles: lines + 1 for lines of 12 or 16 bytes, lines for lines short enough. The
   warm-up cancels in the difference of the two runs. Each run misses the BTB on its first pass and
   mispredicts the exit, for which the entry predicts taken: 2 mispredicts. */
#define SHORT_PASSES 8
#define LONG_PASSES 40
#define SHIFT_SHORT_PASSES 6
#define SHIFT_LONG_PASSES 30
#define LOOP_MISPREDICTS 2
#define PENALTY 5
#define READ_GAP 3
#define MAX_BODY 8

#define R_PASSES 1
#define X_PASSES 41
#define W_CYCLE0 10
#define W_CYCLE1 11
#define W_SCRATCH 12
#define W_MISS0 13
#define W_MISS1 14
#define W_SHORT_CYCLES 15
#define W_SHORT_MISSES 16
#define W_LONG_CYCLES 17
#define W_LONG_MISSES 18
#define W_DIFF 19

typedef struct {
  int lines;
  int words[MAX_BODY];
  int top_word;
  int cycles_per_pass;
} loop_shape_t;

/* independent filler: reads only registers that the setup wrote */
static uint32_t filler(int slot, int line) {
  int reg = 48 + (line & 7);
  switch (slot) {
    case 0: return smg_e_alu(SMG_BLK_X, SMG_ADD_W, reg, 4, 8, SMG_SZ_1);
    case 1: return smg_e_alu(SMG_BLK_Y, SMG_SUB_W, reg, 12, 4, SMG_SZ_1);
    case 2: return smg_e_shfi(SMG_BLK_X, SMG_SHLI_W, reg + 8, 16, line + 1, SMG_SZ_1);
    default: return smg_e_agui(SMG_K, SMG_A_MOV, 2 + (line & 7), 0, 100 + line);
  }
}

static void fillers(smg_prog_t *p, int count, int line) {
  for (int slot = 0; slot < count; slot++) smg_emit(p, filler(slot, line));
}

/* J1 counts the passes: the first line compares it with 1, the line with the J slot free before the
   branch decrements it, and the branch is taken while it was not 1 */
static void counted_body(smg_prog_t *p, const loop_shape_t *s) {
  int top = smg_new_label(p);
  int last = s->lines - 1;
  int decrement = s->words[last] >= 2 ? last : last - 1;
  smg_bind(p, top);
  for (int line = 0; line < s->lines; line++) {
    int used = 0;
    if (line == 0) {
      smg_emit(p, smg_e_agui(SMG_J, SMG_A_CMP, 0, R_PASSES, 1));
      used++;
    }
    if (line == decrement) used++;
    if (line == last) used++;
    fillers(p, s->words[line] - used, line);
    if (line == decrement) smg_emit(p, smg_e_agui(SMG_J, SMG_A_ADD, R_PASSES, R_PASSES, -1));
    if (line == last) smg_emit_br(p, SMG_C_JEQ, 1, top);
    smg_endl(p);
  }
}

/* One 16-byte line. No line can both count and compare with an address-unit result, so the
   shifter halves X41 and the ALU compares it with 1 (X0); each pass then waits one cycle on the
   last, which gives the same 2 cycles as the bubble. The branch tests the compare of the pass
   before, so the run clears XF.EQ first and starts X41 at 2^(passes - 2). */
static void shifted_body(smg_prog_t *p) {
  int top = smg_new_label(p);
  smg_bind(p, top);
  smg_emit(p, smg_e_shfi(SMG_BLK_X, SMG_SHRI_W, X_PASSES, X_PASSES, 1, SMG_SZ_1));
  smg_emit(p, smg_e_alu(SMG_BLK_X, SMG_CMP_W, 0, X_PASSES, 0, SMG_SZ_1));
  smg_emit(p, filler(3, 0));
  smg_emit_br(p, SMG_C_XEQ, 1, top);
  smg_endl(p);
}

/* one run between reads of MISPRED and CYCLE_LO, with the loop's first line at word top_word of a
   block */
static void timed_run(smg_prog_t *p, const loop_shape_t *s, int passes, int cycles, int misses) {
  int shifted = s->lines == 1;
  if (shifted) {
    line_const(p, SMG_J, R_T0, 1u << (passes - 2));
    smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_MOVJ, X_PASSES, R_T0, 0, SMG_SZ_1));
    smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_CMP_W, 0, 4, 8, SMG_SZ_1));
  } else {
    smg_line1(p, smg_e_agui(SMG_J, SMG_A_MOV, R_PASSES, 0, passes));
  }
  nops(p, 4);
  while (((smg_here(p) + 4u * READ_GAP + 8u) & 15u) != 4u * (uint32_t)s->top_word) smg_line1(p, smg_e_nop());

  /* MISPRED is read at commit but counts in E1, so the read is kept READ_GAP lines ahead of the
     first branch to keep its first miss out of the start value */
  smg_line1(p, smg_e_mfs(W_MISS0, SMG_SR_MISPRED));
  nops(p, READ_GAP);
  smg_line1(p, smg_e_mfs(W_CYCLE0, SMG_SR_CYCLE_LO));
  if (shifted)
    shifted_body(p);
  else
    counted_body(p, s);
  smg_line1(p, smg_e_mfs(W_CYCLE1, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_mfs(W_MISS1, SMG_SR_MISPRED));

  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, cycles, W_CYCLE1, W_CYCLE0));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, misses, W_MISS1, W_MISS0));
  nops(p, 4);
}

/* every line a cycle, each mispredict its penalty and every predicted pass but the last its
   share of the bubble that issue does not hide; the warm-up can only add to this */
static int32_t run_floor(const loop_shape_t *s, int passes) {
  return passes * s->lines + 1 + LOOP_MISPREDICTS * PENALTY + (passes - 2) * (s->cycles_per_pass - s->lines);
}

static void measure_loop(smg_prog_t *p, const loop_shape_t *s) {
  int shifted = s->lines == 1;
  int short_passes = shifted ? SHIFT_SHORT_PASSES : SHORT_PASSES;
  int long_passes = shifted ? SHIFT_LONG_PASSES : LONG_PASSES;
  if (s->lines > MAX_BODY || (s->lines == 2 && s->words[1] < 2)) {
    p->error = 1;
    return;
  }
  timed_run(p, s, short_passes, W_SHORT_CYCLES, W_SHORT_MISSES);
  timed_run(p, s, long_passes, W_LONG_CYCLES, W_LONG_MISSES);

  expect(p, EXPECT_EQUAL, LOOP_MISPREDICTS, W_SHORT_MISSES);
  expect(p, EXPECT_EQUAL, LOOP_MISPREDICTS, W_LONG_MISSES);
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, W_DIFF, W_LONG_CYCLES, W_SHORT_CYCLES));
  expect(p, EXPECT_EQUAL, (long_passes - short_passes) * s->cycles_per_pass, W_DIFF);
  expect_at_least(p, run_floor(s, short_passes), W_SHORT_CYCLES, W_SCRATCH);
  expect_at_least(p, run_floor(s, long_passes), W_LONG_CYCLES, W_SCRATCH);
}

/* bodies from the block start; cycles a pass as max(lines, blocks + 1) */
void case_btb_taken_bubble(case_t *c) {
  static const loop_shape_t shapes[] = {
      {1, {4}, 0, 2},                      /* one 16-byte line, 1 block */
      {2, {3, 3}, 0, 3},                   /* two 12-byte lines, 2 blocks */
      {3, {3, 3, 3}, 0, 4},                /* three 12-byte lines, 3 blocks */
      {4, {4, 4, 4, 4}, 0, 5},             /* four 16-byte lines, 4 blocks */
      {4, {2, 2, 2, 2}, 0, 4},             /* four 8-byte lines, 2 blocks, hidden */
      {8, {1, 1, 1, 1, 1, 1, 1, 1}, 0, 8}, /* eight 4-byte lines, 2 blocks, hidden */
  };
  for (size_t i = 0; i < sizeof(shapes) / sizeof(shapes[0]); i++) measure_loop(c->p, &shapes[i]);
}

/* Loops whose branch targets its own fetch block. The refetch after the allocating mispredict
   reads the set that the redirect has just written, so a write that reaches the RAM late shows as a
   second miss and a third mispredict. */
void case_btb_self_block(case_t *c) {
  static const loop_shape_t shapes[] = {
      {2, {1, 2}, 0, 2},    /* 12 bytes from the block start */
      {2, {1, 2}, 1, 2},    /* the same from word 1, behind a line of the run's own reads */
      {1, {4}, 0, 2},       /* one line branching to itself */
      {3, {1, 1, 2}, 0, 3}, /* the whole block, hidden */
  };
  for (size_t i = 0; i < sizeof(shapes) / sizeof(shapes[0]); i++) measure_loop(c->p, &shapes[i]);
}
