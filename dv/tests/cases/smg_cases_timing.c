#include "smg_cases.h"

/* result kinds as the testbench reads them */
#define EXPECT_EQUAL 1
#define EXPECT_AT_MOST 2

/* one result triple: kind, expected or limit, measured (a J register) */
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

static void circular(smg_prog_t *p, int unit, int ptr, uint32_t base, int length) {
  line_const(p, unit, ptr, base);
  line_const(p, unit, R_T0, base);
  smg_line1(p, smg_e_agu(unit, SMG_A_MOVB, ptr, 0, R_T0));
  smg_line1(p, smg_e_agui(unit, SMG_A_MOVL, ptr, 0, length));
}

/* Interrupt latency against a loop of 8-word stores into the even half-bank of bank 1, two a
   line, with a load of the row the first store line wrote. The store queue stays full, lines
   freeze in E4 and the load waits on a queued store when the interrupt arrives. The testbench
   measures as for case_irq_latency. */
#define STORE_RING0 0x00010000u
#define STORE_RING1 0x00010400u
#define STORE_RING_LENGTH 0x300
#define ROW_BYTES 64
#define R_CYCLE_HANDLER 12

void case_irq_latency_stores(case_t *c) {
  smg_prog_t *p = c->p;
  static const int src[2] = {5, 6}, prio[2] = {3, 3};
  int end = smg_new_label(p);
  for (int i = 0; i < 2; i++) {
    smg_prog_t *h = handler_begin(c, src[i]);
    smg_line1(h, smg_e_mfs(R_CYCLE_HANDLER, SMG_SR_CYCLE_LO));
    smg_line1(h, smg_e_agui(SMG_J, SMG_A_ADD, R_IRQ_COUNT, R_IRQ_COUNT, 1));
    smg_line1(h, smg_e_rti());
  }
  irq_setup(p, src, prio, 2);

  /* rings: J1 and K1 store, J2 loads what J1 stored three rows back */
  circular(p, SMG_J, 1, STORE_RING0, STORE_RING_LENGTH);
  circular(p, SMG_J, 2, STORE_RING0, STORE_RING_LENGTH);
  circular(p, SMG_K, 1, STORE_RING1, STORE_RING_LENGTH);
  line_const(p, SMG_J, 8, ROW_BYTES);
  line_const(p, SMG_J, 9, 3 * ROW_BYTES);
  line_const(p, SMG_K, 8, ROW_BYTES);

  smg_line1(p, smg_e_mfs(14, SMG_SR_STALL_FRZ));
  smg_line1(p, smg_e_mfs(15, SMG_SR_STALL_WAIT));
  smg_line1(p, smg_e_mfs(10, SMG_SR_CYCLE_LO));
  mark(p, 1);
  loop_begin(p, 0, 300, end);
  for (int r = 0; r < 3; r++) {
    smg_line2(p, smg_e_st(SMG_J, 8, SMG_RT_X, 8 * r, 1, SMG_AM_CIRCR, 8),
              smg_e_st(SMG_K, 8, SMG_RT_Y, 8 * r + 8, 1, SMG_AM_CIRCR, 8));
  }
  smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 48, 2, SMG_AM_CIRCR, 9), smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 56, 56, 1, SMG_SZ_1));
  smg_bind_last(p, end);

  /* the loop froze on a full queue and its loads waited */
  smg_line1(p, smg_e_mfs(16, SMG_SR_STALL_FRZ));
  smg_line1(p, smg_e_mfs(17, SMG_SR_STALL_WAIT));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, 16, 16, 14));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, 17, 17, 15));
  expect_at_least(p, 300, 16, 18);
  expect_at_least(p, 300, 17, 18);
  mark(p, 2);
  for (int i = 0; i < 3; i++) {
    smg_line1(p, smg_e_idle());
    nops(p, 4);
  }
}

/* Branch, jump and loop timing. Each window reads MISPRED and CYCLE_LO, runs a few lines and reads
   them again. Every line costs one cycle, an interlock its stall and each mispredict the penalty,
   so the cycles less the penalties must equal the lines plus one exactly, and the mispredicts are
   checked on their own. Every site runs once, so it meets the BTB empty: a taken branch or jump
   and the exit of a loop counted from a register mispredict, a branch that falls through does
   not. Old flags or registers give the other direction or target, which the lockstep would show. */
#define MISPREDICT_PENALTY 5
#define W_CYCLE0 10
#define W_CYCLE1 11
#define W_CYCLES 12
#define W_MISS0 13
#define W_MISS1 14
#define W_MISSES 15
#define W_SCRATCH 16

static void window_open(smg_prog_t *p) {
  smg_line1(p, smg_e_mfs(W_MISS0, SMG_SR_MISPRED));
  smg_line1(p, smg_e_mfs(W_CYCLE0, SMG_SR_CYCLE_LO));
}

static void window_close(smg_prog_t *p, int lines, int stall, int mispredicts) {
  smg_line1(p, smg_e_mfs(W_CYCLE1, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_mfs(W_MISS1, SMG_SR_MISPRED));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, W_CYCLES, W_CYCLE1, W_CYCLE0));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, W_MISSES, W_MISS1, W_MISS0));
  line_const(p, SMG_J, W_SCRATCH, 0);
  for (int i = 0; i < MISPREDICT_PENALTY; i++)
    smg_line1(p, smg_e_agu(SMG_J, SMG_A_ADD, W_SCRATCH, W_SCRATCH, W_MISSES));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, W_CYCLES, W_CYCLES, W_SCRATCH));
  expect(p, EXPECT_EQUAL, lines + 1 + stall, W_CYCLES);
  expect(p, EXPECT_EQUAL, mispredicts, W_MISSES);
}

/* J1 -= 1, a compare of J1, then a branch on JF after gap lines */
static void branch_on_j(smg_prog_t *p, int gap, int taken) {
  int target = smg_new_label(p), away = smg_new_label(p);
  smg_bind(p, away);
  line_const(p, SMG_J, 1, 5);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_CMP, 0, 1, taken ? 0 : 5));
  nops(p, 6);
  window_open(p);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, 1, 1, -1));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_CMP, 0, 1, taken ? 4 : 3));
  nops(p, gap);
  smg_emit_br(p, SMG_C_JEQ, 0, taken ? target : away);
  smg_endl(p);
  if (taken) {
    nops(p, 3);
    smg_bind(p, target);
  }
  window_close(p, 3 + gap, 0, taken);
}

/* the same on KF, with the compare right before the branch */
static void branch_on_k(smg_prog_t *p) {
  int target = smg_new_label(p);
  line_const(p, SMG_K, 1, 9);
  smg_line1(p, smg_e_agui(SMG_K, SMG_A_CMP, 0, 1, 0));
  nops(p, 6);
  window_open(p);
  smg_line1(p, smg_e_agui(SMG_K, SMG_A_CMP, 0, 1, 9));
  smg_emit_br(p, SMG_C_KEQ, 0, target);
  smg_endl(p);
  nops(p, 3);
  smg_bind(p, target);
  window_close(p, 2, 0, 1);
}

/* an ALU compare into XF has a delay of 2, so the branch right after it waits one cycle */
static void branch_on_x(smg_prog_t *p, int gap, int taken) {
  int target = smg_new_label(p), away = smg_new_label(p);
  smg_bind(p, away);
  smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_CMP_W, 0, 4, taken ? 8 : 4, SMG_SZ_1));
  nops(p, 6);
  window_open(p);
  smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_CMP_W, 0, 4, taken ? 4 : 8, SMG_SZ_1));
  nops(p, gap);
  smg_emit_br(p, SMG_C_XEQ, 0, taken ? target : away);
  smg_endl(p);
  if (taken) {
    nops(p, 3);
    smg_bind(p, target);
  }
  window_close(p, 2 + gap, gap == 0 ? 1 : 0, taken);
}

/* JUMPR through J7, set gap lines before; J7 held the line after the jump */
static void jump_register(smg_prog_t *p, int gap) {
  int target = smg_new_label(p), next = smg_new_label(p);
  smg_emit_addr(p, SMG_J, 7, next);
  smg_endl(p);
  nops(p, 6);
  window_open(p);
  smg_emit_addr(p, SMG_J, 7, target);
  smg_endl(p);
  nops(p, gap);
  smg_line1(p, smg_e_jumpr(0, 7));
  smg_bind(p, next);
  nops(p, 3);
  smg_bind(p, target);
  window_close(p, 2 + gap, 0, 1);
}

/* LOOP counted by J5, which the line before sets; J5 held another count */
static void loop_register(smg_prog_t *p, int count, int body) {
  int end = smg_new_label(p);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_MOV, 5, 0, count + 4));
  nops(p, 6);
  smg_align16(p);
  window_open(p);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_MOV, 5, 0, count));
  smg_emit_loop(p, 0, 1, 5, end);
  smg_endl(p);
  for (int i = 0; i < body; i++)
    smg_line1(p, smg_e_alu(i & 1 ? SMG_BLK_Y : SMG_BLK_X, SMG_ADD_W, 48 + i, 1, 2, SMG_SZ_1));
  smg_bind_last(p, end);
  window_close(p, 2 + count * body, 0, 1);
}

void case_branch_delays(case_t *c) {
  smg_prog_t *p = c->p;
  for (int gap = 0; gap < 3; gap++)
    for (int taken = 0; taken < 2; taken++) branch_on_j(p, gap, taken);
  branch_on_k(p);
  for (int gap = 0; gap < 2; gap++)
    for (int taken = 0; taken < 2; taken++) branch_on_x(p, gap, taken);
  for (int gap = 0; gap < 2; gap++) jump_register(p, gap);
  loop_register(p, 3, 2);
  loop_register(p, 2, 1);
  loop_register(p, 1, 2);
}

/* Stall-cause counters around known stalls. Each window reads the four counters, runs its lines
   between idle lines, so that no stall is in flight at either read, and reads them again. The
   expected counts follow from the result delays, the two-port rule of a half-bank, the store
   queue (four entries, one drained a cycle) and the DMA arbitration. */
#define STALL_COUNTERS 4
#define C_START 10
#define C_DELTA 14
#define C_IL (C_DELTA + 0)
#define C_WAIT (C_DELTA + 1)
#define C_FRZ (C_DELTA + 2)
#define C_DMA (C_DELTA + 3)
#define C_SAVED 18
#define C_SCRATCH 19

static const int stall_counter[STALL_COUNTERS] = {SMG_SR_STALL_IL, SMG_SR_STALL_WAIT, SMG_SR_STALL_FRZ,
                                                  SMG_SR_BANK_DMA};

static void counters_open(smg_prog_t *p) {
  nops(p, 8);
  for (int i = 0; i < STALL_COUNTERS; i++) smg_line1(p, smg_e_mfs(C_START + i, stall_counter[i]));
  nops(p, 6);
}

static void counters_close(smg_prog_t *p) {
  nops(p, 8);
  for (int i = 0; i < STALL_COUNTERS; i++) smg_line1(p, smg_e_mfs(C_DELTA + i, stall_counter[i]));
  for (int i = 0; i < STALL_COUNTERS; i++)
    smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, C_DELTA + i, C_DELTA + i, C_START + i));
}

/* counters that the window must leave unchanged */
static void expect_unchanged(smg_prog_t *p, int il, int wait, int frz, int dma) {
  if (il) expect(p, EXPECT_EQUAL, 0, C_IL);
  if (wait) expect(p, EXPECT_EQUAL, 0, C_WAIT);
  if (frz) expect(p, EXPECT_EQUAL, 0, C_FRZ);
  if (dma) expect(p, EXPECT_EQUAL, 0, C_DMA);
}

/* interlocks: stall = delay - distance for each dependent line closer than its delay */
static void interlock_window(case_t *c) {
  smg_prog_t *p = c->p;
  int stalls = 0;
  line_const(p, SMG_J, 3, 0x2000);
  line_const(p, SMG_J, C_SCRATCH, 0);
  counters_open(p);

  /* accumulator read (delay 4) used by the next line, then by the line after next */
  for (int i = 0; i < 4; i++) {
    smg_line1(p, smg_e_mac(SMG_BLK_X, SMG_EXTS_W, 48, 0, 0, SMG_SZ_1));
    smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 49, 48, 1, SMG_SZ_1));
    stalls += 3;
  }
  for (int i = 0; i < 2; i++) {
    smg_line1(p, smg_e_mac(SMG_BLK_Y, SMG_EXTS_W, 48, 0, 0, SMG_SZ_1));
    nops(p, 1);
    smg_line1(p, smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 49, 48, 1, SMG_SZ_1));
    stalls += 2;
  }

  /* ALU chain (delay 2) */
  for (int i = 0; i < 4; i++) smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 50, 50, 1, SMG_SZ_1));
  stalls += 3;

  /* load (delay 3) used by the next line */
  for (int i = 0; i < 2; i++) {
    smg_line1(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 52, 3, SMG_AM_OFF, 0));
    smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 53, 52, 1, SMG_SZ_1));
    stalls += 2;
  }

  /* address-unit chain (delay 1) */
  for (int i = 0; i < 4; i++) smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, C_SCRATCH, C_SCRATCH, 1));

  /* FP chain (delay 4) */
  if (c->fpu_en) {
    for (int i = 0; i < 4; i++) smg_line1(p, smg_e_mac(SMG_BLK_Y, SMG_FADD, 54, 54, 55, SMG_SZ_1));
    stalls += 9;
  }

  counters_close(p);
  expect(p, EXPECT_EQUAL, stalls, C_IL);
  expect_unchanged(p, 0, 1, 1, 1);
}

/* both ports of a line in one half-bank wait one cycle; in the two halves, none */
static void wait_window(smg_prog_t *p) {
  const int lines = 6;
  line_const(p, SMG_J, 3, 0x00011000u);
  line_const(p, SMG_K, 3, 0x00011040u);
  line_const(p, SMG_K, 4, 0x00011020u);
  counters_open(p);
  for (int i = 0; i < lines; i++) {
    smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 56, 3, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 56, 3, SMG_AM_OFF, 0));
    nops(p, 3);
  }
  for (int i = 0; i < lines; i++) {
    smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 56, 3, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 56, 4, SMG_AM_OFF, 0));
    nops(p, 3);
  }
  counters_close(p);
  expect(p, EXPECT_EQUAL, lines, C_WAIT);
  expect_unchanged(p, 1, 0, 1, 1);
}

/* store lines in a row: one store a line keeps pace with the drain, two a line freeze */
static void store_lines(smg_prog_t *p, int lines, int both) {
  for (int i = 0; i < lines; i++) {
    uint32_t port0 = smg_e_st(SMG_J, 1, SMG_RT_X, 0, 4, SMG_AM_POST, 2);
    if (both)
      smg_line2(p, port0, smg_e_st(SMG_K, 1, SMG_RT_Y, 0, 5, SMG_AM_POST, 2));
    else
      smg_line1(p, port0);
  }
}

/* Two runs of double-store lines that differ by a number of lines: in the steady state every
   line adds two entries and the queue drains one a cycle, so each extra line adds exactly one
   frozen cycle. A line commits only when its stores fit at the start of the cycle, so no more than
   the first two lines of a run can commit unfrozen. */
#define FREEZE_SHORT 8
#define FREEZE_LONG 16

static void freeze_window(smg_prog_t *p) {
  line_const(p, SMG_J, 4, 0x00020000u);
  line_const(p, SMG_K, 5, 0x00021000u);

  counters_open(p);
  store_lines(p, 12, 0);
  counters_close(p);
  expect_unchanged(p, 1, 1, 1, 1);

  counters_open(p);
  store_lines(p, FREEZE_SHORT, 1);
  counters_close(p);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, C_SAVED, C_FRZ, 0));
  expect_at_least(p, FREEZE_SHORT - 2, C_FRZ, C_SCRATCH);
  expect_unchanged(p, 1, 1, 0, 1);

  counters_open(p);
  store_lines(p, FREEZE_LONG, 1);
  counters_close(p);
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, C_SCRATCH, C_FRZ, C_SAVED));
  expect(p, EXPECT_EQUAL, FREEZE_LONG - FREEZE_SHORT, C_SCRATCH);
  expect_at_least(p, FREEZE_LONG - 2, C_FRZ, C_SCRATCH);
  expect_unchanged(p, 1, 1, 0, 1);
}

/* Loads from the even half-bank of bank 3 every cycle while the testbench streams DMA writes into
   its upper half (marks 1 and 2). A request lost to a DMA beat makes its line wait one cycle in E2,
   and the next request wins because the next beat has not waited yet, so the two counts match. */
#define DMA_LOADS 128

static void dma_window(smg_prog_t *p) {
  int end = smg_new_label(p);
  line_const(p, SMG_J, 6, 0x00030000u);
  line_const(p, SMG_J, 9, ROW_BYTES);
  mark(p, 1);
  nops(p, 40);
  counters_open(p);
  loop_begin(p, 0, DMA_LOADS, end);
  smg_line1(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 56, 6, SMG_AM_POSTR, 9));
  smg_bind_last(p, end);
  counters_close(p);
  mark(p, 2);
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, C_SCRATCH, C_WAIT, C_DMA));
  expect(p, EXPECT_EQUAL, 0, C_SCRATCH);
  expect_at_least(p, 1, C_DMA, C_SCRATCH);
  expect_unchanged(p, 1, 0, 1, 0);
}

void case_stall_counters(case_t *c) {
  smg_prog_t *p = c->p;
  smg_line1(p, smg_e_mac(SMG_BLK_XY, SMG_ACCWR, 0, 2, 3, SMG_SZ_1));
  interlock_window(c);
  wait_window(p);
  freeze_window(p);
  dma_window(p);
}

/* DMA against the core on one word of bank 3.
   First, with the lockstep on: the program stores a new value to the word, makes an uncached
   doorbell store and waits in IDLE; the testbench reads the word by DMA after the doorbell, checks
   it, and raises the interrupt that ends the wait.
   Then, after mark 2 and with the lockstep off (the loaded values come from DMA): the testbench
   writes an increasing sequence to the word by DMA, with reads between, while the program loads
   the word four times, stores the last value with bit 0 set back to it, and logs every loaded
   value. A last doorbell ends the traffic; the testbench halts the core and checks the log. */
#define ORDER_WORD 0x00031000u
#define ORDER_LOG 0x00004000u
#define ORDER_LOG_WORDS 256
#define ORDER_LOADS_PER_STORE 4
#define ORDER_DOORBELLS 8
#define ORDER_STORED 0x5E000000u
#define ORDER_IRQ 20

void case_dma_order(case_t *c) {
  smg_prog_t *p = c->p;
  static const int src[1] = {ORDER_IRQ}, prio[1] = {1};
  int end = smg_new_label(p);
  irq_setup(p, src, prio, 1);
  line_const(p, SMG_J, 4, ORDER_WORD);
  line_const(p, SMG_K, 4, SMG_EXT_DATA);
  line_const(p, SMG_K, 6, ORDER_LOG);

  for (int j = 1; j <= ORDER_DOORBELLS; j++) {
    line_const(p, SMG_J, 5, ORDER_STORED + (uint32_t)j);
    store_j(p, 5, 4, 0);
    smg_line1(p, smg_e_agui(SMG_K, SMG_A_MOV, 5, 0, j));
    smg_line1(p, smg_e_st(SMG_K, 1, SMG_RT_K, 5, 4, SMG_AM_OFF, 2 * j));
    smg_line1(p, smg_e_idle());
    nops(p, 2);
  }

  mark(p, 2);
  nops(p, 8);
  loop_begin(p, 0, ORDER_LOG_WORDS / ORDER_LOADS_PER_STORE, end);
  for (int i = 1; i < ORDER_LOADS_PER_STORE; i++) {
    smg_line1(p, smg_e_ld(SMG_J, 1, SMG_RT_J, 7, 4, SMG_AM_OFF, 0));
    smg_line1(p, smg_e_agu(SMG_K, SMG_A_XFER, 7, 7, 0));
    smg_line1(p, smg_e_st(SMG_K, 1, SMG_RT_K, 7, 6, SMG_AM_POST, 2));
  }
  smg_line1(p, smg_e_ld(SMG_J, 1, SMG_RT_J, 7, 4, SMG_AM_OFF, 0));
  smg_line2(p, smg_e_agui(SMG_J, SMG_A_OR, 8, 7, 1), smg_e_agu(SMG_K, SMG_A_XFER, 7, 7, 0));
  smg_line2(p, smg_e_st(SMG_J, 1, SMG_RT_J, 8, 4, SMG_AM_OFF, 0), smg_e_st(SMG_K, 1, SMG_RT_K, 7, 6, SMG_AM_POST, 2));
  smg_bind_last(p, end);
  smg_line1(p, smg_e_agui(SMG_K, SMG_A_MOV, 5, 0, 0x100));
  smg_line1(p, smg_e_st(SMG_K, 1, SMG_RT_K, 5, 4, SMG_AM_OFF, 2 * (ORDER_DOORBELLS + 1)));
  nops(p, 4);
}
