#include <string.h>

#include "smg_cases.h"

#define RESULT_EQUAL 1
#define RESULT_AT_MOST 2

#define MFS_T0 10
#define MFS_T1 11
#define DIFF 12

/* an interrupt handler of the case's own in place of the frame's vector of src; loaded over the
   frame after the main program */
smg_prog_t *handler_begin(case_t *c, int src) {
  smg_prog_t *h = &c->handler[c->handlers++];
  smg_prog_init(h, SMG_IVEC_PC + 16u * (uint32_t)src);
  return h;
}

void line_const(smg_prog_t *p, int unit, int reg, uint32_t v) {
  smg_emit_const(p, unit, reg, v);
  smg_endl(p);
}

void store_j(smg_prog_t *p, int reg, int ptr, int post_bytes) {
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, reg, ptr, post_bytes ? SMG_AM_POST : SMG_AM_OFF, post_bytes / 2));
}

void mark(smg_prog_t *p, uint32_t v) {
  line_const(p, SMG_J, R_MARK, v);
  store_j(p, R_MARK, R_MARK_PTR, 0);
}

void nops(smg_prog_t *p, int n) {
  for (int i = 0; i < n; i++) smg_line1(p, smg_e_nop());
}

void set_sysreg(smg_prog_t *p, int sysreg, uint32_t v) {
  line_const(p, SMG_J, R_T2, v);
  smg_line1(p, smg_e_mts(sysreg, R_T2));
}

/* a LOOP line placed so that the body starts on a 16-byte boundary */
void loop_begin(smg_prog_t *p, int num, int count, int end_label) {
  while ((smg_here(p) + 4u) & 15u) smg_line1(p, smg_e_nop());
  smg_emit_loop(p, num, 0, count, end_label);
  smg_endl(p);
}

static void setup(case_t *c) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, R_MARK_PTR, MARK_ADDR);
  line_const(p, SMG_J, R_RES_PTR, RESULT_ADDR + 4u);
  line_const(p, SMG_J, R_RES_COUNT, 0);
  line_const(p, SMG_J, R_ZERO, 0);
  line_const(p, SMG_J, R_IRQ_COUNT, 0);
  for (int r = 0; r < 64; r += 4) smg_line1(p, smg_e_movi(SMG_BLK_XY, r, r + 1, SMG_SZ_4));
}

/* one result triple: kind, expected or limit, measured (a J register) */
static void result(smg_prog_t *p, int kind, uint32_t want, int measured) {
  line_const(p, SMG_J, R_T0, (uint32_t)kind);
  line_const(p, SMG_J, R_T1, want);
  store_j(p, R_T0, R_RES_PTR, 4);
  store_j(p, R_T1, R_RES_PTR, 4);
  store_j(p, measured, R_RES_PTR, 4);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_RES_COUNT, R_RES_COUNT, 1));
}

static void finish(case_t *c) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, R_T0, RESULT_ADDR);
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, R_RES_COUNT, R_T0, SMG_AM_OFF, 0));
  smg_gen_end(p);
}

/* edge-mode sources with their priorities, all enabled, then STATUS.IE */
void irq_setup(smg_prog_t *p, const int *src, const int *prio, int n) {
  uint32_t mode = 0, prio_reg[8] = {0};
  for (int i = 0; i < n; i++) {
    mode |= 1u << src[i];
    prio_reg[src[i] / 8] |= (uint32_t)prio[i] << (4 * (src[i] % 8));
  }
  set_sysreg(p, SMG_SR_IMODE0, mode);
  for (int i = 0; i < 8; i++)
    if (prio_reg[i]) set_sysreg(p, SMG_SR_IPRIO0 + i, prio_reg[i]);
  set_sysreg(p, SMG_SR_IEN0, mode);
  set_sysreg(p, SMG_SR_STATUS, SMG_STATUS_IE);
}

void alu_pair(smg_prog_t *p) {
  smg_line2(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 40, 1, SMG_SZ_1), smg_e_alu(SMG_BLK_Y, SMG_XOR, 41, 41, 2, SMG_SZ_1));
}


/* J registers the testbench reads from the records: CYCLE_LO before the interrupt, and in the
   handler's first line */
#define R_CYCLE_REF 10
#define R_CYCLE_HANDLER 12

static void case_irq_latency(case_t *c) {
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
  smg_line1(p, smg_e_mfs(R_CYCLE_REF, SMG_SR_CYCLE_LO));
  mark(p, 1);
  loop_begin(p, 0, 1000, end);
  alu_pair(p);
  smg_line1(p, smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 42, 42, 3, SMG_SZ_1));
  smg_bind_last(p, end);
  mark(p, 2);
  for (int i = 0; i < 3; i++) {
    smg_line1(p, smg_e_idle());
    nops(p, 4);
  }
}

static void case_irq_nested_loop(case_t *c) {
  smg_prog_t *p = c->p;
  static const int src[1] = {5}, prio[1] = {2};
  irq_setup(p, src, prio, 1);
  line_const(p, SMG_J, 5, 0);
  for (uint32_t r = 1; r <= 12; r++) {
    int outer = smg_new_label(p), inner = smg_new_label(p);
    mark(p, r);
    loop_begin(p, 0, 3, outer);
    smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 44, 44, 5, SMG_SZ_1));
    loop_begin(p, 1, 4, inner);
    smg_line2(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 45, 45, 5, SMG_SZ_1), smg_e_agui(SMG_J, SMG_A_ADD, 5, 5, 1));
    smg_bind_last(p, inner);
    smg_line1(p, smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 46, 46, 5, SMG_SZ_1));
    smg_bind_last(p, outer);
    nops(p, 2);
  }
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, 5, R_RES_PTR, SMG_AM_OFF, 0));
}

static void case_irq_one_line_loop(case_t *c) {
  smg_prog_t *p = c->p;
  static const int src[1] = {5}, prio[1] = {2};
  irq_setup(p, src, prio, 1);
  line_const(p, SMG_J, 5, 0);
  for (uint32_t r = 1; r <= 16; r++) {
    int end = smg_new_label(p);
    mark(p, r);
    loop_begin(p, 1, 40, end);
    smg_line2(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 45, 45, 5, SMG_SZ_1), smg_e_agui(SMG_J, SMG_A_ADD, 5, 5, 1));
    smg_bind_last(p, end);
  }
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, 5, R_RES_PTR, SMG_AM_OFF, 0));
}

/* the source fires around a line that disables it, ahead of a critical section */
static void case_irq_disable(case_t *c) {
  smg_prog_t *p = c->p;
  static const int src[1] = {7}, prio[1] = {2};
  irq_setup(p, src, prio, 1);
  line_const(p, SMG_J, R_T0, 1u << 7);
  line_const(p, SMG_J, R_T1, SMG_STATUS_IE);
  for (uint32_t r = 1; r <= 12; r++) {
    mark(p, r);
    for (int i = 0; i < 6; i++) alu_pair(p);
    smg_line1(p, smg_e_mts((r & 1) ? SMG_SR_IEN0 : SMG_SR_STATUS, R_ZERO));
    smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 47, 47, 5, SMG_SZ_1));
    smg_line1(p, smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 47, 47, 5, SMG_SZ_1));
    smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, R_IRQ_COUNT, R_RES_PTR, SMG_AM_OFF, 0));
    smg_line1(p, smg_e_mts((r & 1) ? SMG_SR_IEN0 : SMG_SR_STATUS, (r & 1) ? R_T0 : R_T1));
    nops(p, 8);
  }
}

/* halted by a breakpoint inside the handler of source 9 */
static void case_dbg_halt_irq(case_t *c) {
  smg_prog_t *p = c->p;
  static const int src[1] = {9}, prio[1] = {4};
  int end = smg_new_label(p);
  irq_setup(p, src, prio, 1);
  mark(p, 1);
  loop_begin(p, 0, 600, end);
  alu_pair(p);
  smg_line1(p, smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 42, 42, 3, SMG_SZ_1));
  smg_bind_last(p, end);
}

/* a level-mode source held high: pending while high, so the handler is entered again after RTI */
static void case_irq_level(case_t *c) {
  smg_prog_t *p = c->p;
  int end = smg_new_label(p);
  set_sysreg(p, SMG_SR_IPRIO0 + 1, 1u << 16);
  set_sysreg(p, SMG_SR_IEN0, 1u << 12);
  set_sysreg(p, SMG_SR_STATUS, SMG_STATUS_IE);
  mark(p, 1);
  loop_begin(p, 0, 400, end);
  alu_pair(p);
  smg_bind_last(p, end);
}

/* halts, steps, breakpoints and a store watchpoint in halt mode */
static void case_dbg_step(case_t *c) {
  smg_prog_t *p = c->p;
  int end = smg_new_label(p);
  line_const(p, SMG_J, 4, 0x2000);
  line_const(p, SMG_J, 5, 0x11110000u);
  line_const(p, SMG_K, 5, 0);
  mark(p, 1);
  loop_begin(p, 0, 300, end);
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, 5, 4, SMG_AM_POST, 2));
  smg_line2(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 40, 1, SMG_SZ_1), smg_e_agui(SMG_K, SMG_A_ADD, 5, 5, 1));
  smg_bind_last(p, end);
}

/* a faulting load beside a store: the store, the pointer updates and every write are dropped */
void fault_line(smg_prog_t *p, uint32_t a, uint32_t b) {
  smg_align16(p);
  uint32_t start = smg_here(p);
  smg_line2(p, a, b);
  smg_pad_to(p, start + 16u);
}

static void case_store_fault(case_t *c) {
  smg_prog_t *p = c->p;
  smg_emit_const(p, SMG_J, 1, 0x2000);
  smg_emit_const(p, SMG_K, 1, 0x2003);
  smg_endl(p);
  smg_emit_const(p, SMG_J, 2, 0x2102);
  smg_emit_const(p, SMG_K, 2, SMG_PTCM_BASE + 0x100u);
  smg_endl(p);
  smg_emit_const(p, SMG_J, 3, 0x2200);
  smg_emit_const(p, SMG_K, 3, 0x2300);
  smg_endl(p);
  smg_emit_const(p, SMG_K, 4, 0xE0000040u);
  smg_emit_const(p, SMG_J, 4, 0x2400);
  smg_endl(p);
  smg_emit_const(p, SMG_K, 5, 0x0003FFF0u);
  smg_endl(p);

  /* store port 0, misaligned load port 1, both post-modified */
  fault_line(p, smg_e_st(SMG_J, 8, SMG_RT_X, 0, 1, SMG_AM_POST, 16), smg_e_ld(SMG_K, 1, SMG_RT_Y, 8, 1, SMG_AM_POST, 2));
  /* misaligned load port 0, store port 1 */
  fault_line(p, smg_e_ld(SMG_J, 2, SMG_RT_X, 8, 2, SMG_AM_POST, 4), smg_e_st(SMG_K, 4, SMG_RT_Y, 4, 3, SMG_AM_POST, 8));
  /* store port 0, load of the program TCM on port 1 */
  fault_line(p, smg_e_st(SMG_J, 4, SMG_RT_Y, 0, 3, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 4, SMG_RT_X, 16, 2, SMG_AM_OFF, 0));
  /* store port 0, external load answered with an error on port 1 */
  fault_line(p, smg_e_st(SMG_J, 2, SMG_RT_X, 2, 4, SMG_AM_POST, 4), smg_e_ld(SMG_K, 1, SMG_RT_X, 20, 4, SMG_AM_OFF, 0));
  /* store port 0, load leaving the data memory on port 1 */
  fault_line(p, smg_e_st(SMG_J, 1, SMG_RT_Y, 6, 1, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 24, 5, SMG_AM_OFF, 0));
  /* store port 1, misaligned store port 0 */
  fault_line(p, smg_e_st(SMG_J, 1, SMG_RT_X, 0, 2, SMG_AM_OFF, 0), smg_e_st(SMG_K, 2, SMG_RT_Y, 8, 3, SMG_AM_OFF, 0));

  /* the words the faulting lines would have written */
  smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 32, 1, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 32, 3, SMG_AM_OFF, 0));
  smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 40, 4, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 40, 3, SMG_AM_OFF, -16));
}

/* a DAB load, a store into the bytes it read, and a second DAB load of the same bytes
   zero to three lines later: the second load must return the stored value, whether the
   store drains while the first load's fill is still in flight or after it */
static void case_dab_clear(case_t *c) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 1, 0x3102);
  line_const(p, SMG_K, 2, 0x3104);
  for (int gap = 0; gap < 4; gap++) {
    for (int shift = 0; shift < 2; shift++) {
      smg_line1(p, smg_e_movi(SMG_BLK_Y, 0, 0x123 + 0x111 * (gap * 2 + shift), SMG_SZ_1));
      nops(p, 2);
      smg_line1(p, smg_e_ldd(SMG_J, 4, SMG_RT_X, 8, 1, SMG_AM_OFF, 0));
      nops(p, shift);
      smg_line1(p, smg_e_st(SMG_K, 1, SMG_RT_Y, 0, 2, SMG_AM_OFF, 0));
      nops(p, gap);
      smg_line1(p, smg_e_ldd(SMG_J, 4, SMG_RT_X, 12, 1, SMG_AM_OFF, 0));
      nops(p, 4);
    }
  }
}

/* unaligned octet DAB loads, split to both blocks, as the circular pointer wraps */
static void case_dab_circ(case_t *c) {
  smg_prog_t *p = c->p;
  int end = smg_new_label(p);
  line_const(p, SMG_J, 0, 0x3002);
  line_const(p, SMG_J, R_T0, 0x3000);
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_MOVB, 0, 0, R_T0));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_MOVL, 0, 0, 72));
  line_const(p, SMG_K, 0, 0x4456);
  line_const(p, SMG_K, R_T0, 0x4440);
  smg_line1(p, smg_e_agu(SMG_K, SMG_A_MOVB, 0, 0, R_T0));
  smg_line1(p, smg_e_agui(SMG_K, SMG_A_MOVL, 0, 0, 100));
  smg_line1(p, smg_e_agui(SMG_K, SMG_A_MOV, 8, 0, 26));
  loop_begin(p, 0, 24, end);
  smg_line2(p, smg_e_ldd(SMG_J, 8, SMG_RT_SPLIT, 8, 0, SMG_AM_CIRC, 10),
            smg_e_ldd(SMG_K, 8, SMG_RT_SPLIT, 16, 0, SMG_AM_CIRCR, 8));
  smg_line2(p, smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 24, 8, 16, SMG_SZ_4), smg_e_ldd(SMG_J, 4, SMG_RT_BCAST, 28, 0, SMG_AM_CIRC, 3));
  smg_bind_last(p, end);
}

/* both ports on the even half-bank of bank 3 every line, with DMA in the same bank */
static void case_bank_contend(case_t *c) {
  smg_prog_t *p = c->p;
  int outer = smg_new_label(p), inner = smg_new_label(p);
  line_const(p, SMG_J, 1, 0x30000);
  line_const(p, SMG_K, 1, 0x30040);
  line_const(p, SMG_J, 2, 0x33000);
  line_const(p, SMG_K, 2, 0x40000000u);
  loop_begin(p, 0, 20, outer);
  smg_line1(p, smg_e_ld(SMG_K, 1, SMG_RT_X, 60, 2, SMG_AM_POST, 2));
  loop_begin(p, 1, 10, inner);
  smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 0, 1, SMG_AM_POST, 16), smg_e_ld(SMG_K, 8, SMG_RT_Y, 0, 1, SMG_AM_POST, 16));
  smg_line3(p, smg_e_st(SMG_J, 8, SMG_RT_X, 0, 2, SMG_AM_POST, 16), smg_e_ld(SMG_K, 4, SMG_RT_X, 8, 1, SMG_AM_OFF, 0),
            smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 16, 16, 0, SMG_SZ_4));
  smg_bind_last(p, inner);
  smg_bind_last(p, outer);
}

/* a one-line loop stores one word every cycle while DMA reads and writes it */
static void case_dma_word(case_t *c) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 4, 0x30100);
  mark(p, 1);
  for (uint32_t r = 0; r < 4; r++) {
    int end = smg_new_label(p);
    line_const(p, SMG_J, R_T0, 0x50000000u + r);
    smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_MOVJ, 5, R_T0, 0, SMG_SZ_1));
    nops(p, 2);
    loop_begin(p, 1, 200, end);
    smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_X, 5, 4, SMG_AM_OFF, 0));
    smg_bind_last(p, end);
  }
  mark(p, 2);
}

/* loads from bank 0 every line for about 8,000 cycles, while the testbench drives DMA into bank 3 */
static void case_dma_busy(case_t *c) {
  smg_prog_t *p = c->p;
  int outer = smg_new_label(p), inner = smg_new_label(p);
  mark(p, 1);
  loop_begin(p, 0, 64, outer);
  line_const(p, SMG_J, 1, 0x1000);
  loop_begin(p, 1, 128, inner);
  smg_line1(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 0, 1, SMG_AM_POST, 16));
  smg_bind_last(p, inner);
  smg_bind_last(p, outer);
  mark(p, 2);
}

/* taken branches that miss the BTB, against a line that falls through */
static void case_mispredict(case_t *c) {
  smg_prog_t *p = c->p;
  for (int kind = 0; kind < 3; kind++) {
    int target = smg_new_label(p);
    nops(p, 6);
    smg_align16(p);
    smg_line1(p, smg_e_mfs(MFS_T0, SMG_SR_CYCLE_LO));
    if (kind == 0) {
      smg_line1(p, smg_e_nop());
    } else {
      smg_emit_br(p, SMG_C_ALWAYS, 0, target);
      smg_endl(p);
      nops(p, 5);
      smg_align16(p);
      if (kind == 2) nops(p, 3);
    }
    smg_bind(p, target);
    if (kind == 2) {
      smg_line2(p, smg_e_mfs(MFS_T1, SMG_SR_CYCLE_LO), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 40, 1, SMG_SZ_1));
    } else {
      smg_line1(p, smg_e_mfs(MFS_T1, SMG_SR_CYCLE_LO));
    }
    smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, DIFF, MFS_T1, MFS_T0));
    if (kind == 0) {
      result(p, RESULT_EQUAL, 2, DIFF);
    } else {
      smg_line1(p, smg_e_agui(SMG_J, SMG_A_SUB, DIFF, DIFF, 2));
      result(p, RESULT_AT_MOST, 6, DIFF);
    }
  }
}

/* a dependent line k lines after its producer waits exactly for the result delay */
typedef struct {
  int delay;
  uint32_t producer;
  uint32_t consumer;
  int fp;
} dep_t;

static void case_delays(case_t *c) {
  smg_prog_t *p = c->p;
  const dep_t deps[] = {
    {1, smg_e_agui(SMG_J, SMG_A_ADD, 1, 1, 1), smg_e_agui(SMG_J, SMG_A_ADD, 2, 1, 0), 0},
    {1, smg_e_ld(SMG_J, 1, SMG_RT_X, 20, 3, SMG_AM_POST, 2), smg_e_agui(SMG_J, SMG_A_ADD, 4, 3, 0), 0},
    {2, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 1, 2, 3, SMG_SZ_1), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 4, 1, 3, SMG_SZ_1), 0},
    {2, smg_e_shfi(SMG_BLK_Y, SMG_SHLI_W, 5, 2, 1, SMG_SZ_1), smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 6, 5, 3, SMG_SZ_1), 0},
    {3, smg_e_ld(SMG_J, 1, SMG_RT_X, 7, 5, SMG_AM_OFF, 0), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 8, 7, 3, SMG_SZ_1), 0},
    {4, smg_e_mac(SMG_BLK_X, SMG_EXTS_W, 9, 0, 0, SMG_SZ_1), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 10, 9, 3, SMG_SZ_1), 0},
    {4, smg_e_mac(SMG_BLK_Y, SMG_FADD, 11, 2, 3, SMG_SZ_1), smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 12, 11, 3, SMG_SZ_1), 1},
    {4, smg_e_mfs(6, SMG_SR_FPCR), smg_e_agui(SMG_J, SMG_A_ADD, 7, 6, 0), 0},
  };
  line_const(p, SMG_J, 1, 0);
  line_const(p, SMG_J, 3, 0x2000);
  line_const(p, SMG_J, 5, 0x2100);
  smg_line1(p, smg_e_mac(SMG_BLK_XY, SMG_ACCWR, 0, 2, 3, SMG_SZ_1));
  for (size_t d = 0; d < sizeof(deps) / sizeof(deps[0]); d++) {
    if (deps[d].fp && !c->fpu_en) continue;
    for (int k = 0; k <= deps[d].delay; k++) {
      int stall = deps[d].delay - 1 - k;
      nops(p, 6);
      smg_line1(p, smg_e_mfs(MFS_T0, SMG_SR_CYCLE_LO));
      smg_line1(p, deps[d].producer);
      nops(p, k);
      smg_line1(p, deps[d].consumer);
      smg_line1(p, smg_e_mfs(MFS_T1, SMG_SR_CYCLE_LO));
      smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, DIFF, MFS_T1, MFS_T0));
      result(p, RESULT_EQUAL, (uint32_t)(k + 3 + (stall > 0 ? stall : 0)), DIFF);
    }
  }
}

/* a predicted jump in external code whose target line straddles two cache lines, the second of
   which was evicted, so that the jump is fetched while that line refills */
#define EXT_T 0x2000007Cu
#define EXT_WAY 0x2000u

static void case_refill_straddle(case_t *c) {
  smg_prog_t *p = c->p;
  smg_prog_t x, ev;
  smg_prog_init(&x, SMG_EXT_CODE);
  smg_line1(&x, smg_e_agui(SMG_J, SMG_A_MOV, 6, 0, 4));
  uint32_t top = smg_here(&x);
  smg_line1(&x, smg_e_agui(SMG_J, SMG_A_CMP, 0, 6, 0));
  smg_line1(&x, smg_e_br(SMG_C_JEQ, 0, (int32_t)((EXT_T + 12u - smg_here(&x)) / 4u)));
  smg_line1(&x, smg_e_jump((int32_t)((EXT_T - smg_here(&x)) / 4u)));
  smg_pad_to(&x, EXT_T);
  smg_line2(&x, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 48, 48, 1, SMG_SZ_1), smg_e_agui(SMG_J, SMG_A_SUB, 6, 6, 1));
  smg_line1(&x, smg_e_jump((int32_t)(top - smg_here(&x)) / 4));
  smg_line1(&x, smg_e_ret());
  if (smg_prog_finish(&x) == 0) smg_gen_load(c->img, &x);
  else p->error = 1;
  smg_prog_free(&x);

  /* one RET line in every way of the set of the line after the target */
  for (uint32_t k = 1; k <= 16; k++) {
    smg_prog_init(&ev, (EXT_T + 4u) + EXT_WAY * k);
    smg_line1(&ev, smg_e_ret());
    smg_gen_load(c->img, &ev);
    smg_prog_free(&ev);
  }

  for (int pass = 0; pass < 3; pass++) {
    line_const(p, SMG_J, 7, SMG_EXT_CODE);
    smg_line1(p, smg_e_callr(0, 7));
    for (uint32_t k = 1; k <= 16; k++) {
      line_const(p, SMG_J, 7, (EXT_T + 4u) + EXT_WAY * k);
      smg_line1(p, smg_e_callr(0, 7));
    }
  }
}


/* return stack across flushes from E4: a call or a return sits in E2 or E3 when the line ahead
   of it traps, or when an interrupt is cut in front of it, and is fetched again afterwards.
   The passes run one call site, so each of the eight control transfers mispredicts once, when
   the branch target buffer first meets it, and never again. J19 holds the caller's link inside
   the callees. */
#define R_SAVE 19
#define RAS_SITES 8

static void ras_leaf(smg_prog_t *p, int leaf) {
  smg_align16(p);
  smg_bind(p, leaf);
  alu_pair(p);
  smg_line1(p, smg_e_ret());
}

/* four words, so that the line after it starts the next 16-byte slot, where the exception
   handler resumes */
static void trap_line(smg_prog_t *p) {
  smg_align16(p);
  smg_line4(p, smg_e_trap(1), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 40, 1, SMG_SZ_1),
            smg_e_alu(SMG_BLK_Y, SMG_XOR, 41, 41, 2, SMG_SZ_1), smg_e_agui(SMG_K, SMG_A_ADD, 9, 9, 1));
}

/* a call that is discarded and fetched again, then the caller's own return */
static void ras_call_twice(smg_prog_t *p, int self, int leaf, int trap) {
  smg_align16(p);
  smg_bind(p, self);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_SAVE, 31, 0));
  if (trap) trap_line(p);
  smg_emit_call(p, leaf);
  smg_endl(p);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, 31, R_SAVE, 0));
  smg_line1(p, smg_e_ret());
}

/* a return that is discarded and fetched again */
static void ras_ret_twice(smg_prog_t *p, int self, int trap) {
  smg_align16(p);
  smg_bind(p, self);
  alu_pair(p);
  if (trap) trap_line(p);
  smg_line1(p, smg_e_ret());
}

static void ras_measured(case_t *c, int trap, int reps) {
  smg_prog_t *p = c->p;
  int first = smg_new_label(p), second = smg_new_label(p), leaf = smg_new_label(p);
  int pass = smg_new_label(p), body = smg_new_label(p), end = smg_new_label(p);
  smg_emit_jump(p, body);
  smg_endl(p);
  ras_leaf(p, leaf);
  ras_call_twice(p, first, leaf, trap);
  ras_ret_twice(p, second, trap);

  /* one pass: J18 keeps the link of the pass across the two calls */
  smg_align16(p);
  smg_bind(p, pass);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, 18, 31, 0));
  smg_emit_call(p, first);
  smg_endl(p);
  smg_emit_call(p, second);
  smg_endl(p);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, 31, 18, 0));
  smg_line1(p, smg_e_ret());

  smg_bind(p, body);
  line_const(p, SMG_J, R_MARK, 0);
  smg_line1(p, smg_e_mfs(MFS_T0, SMG_SR_MISPRED));
  nops(p, 4);
  loop_begin(p, 0, reps, end);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_MARK, R_MARK, 1));
  store_j(p, R_MARK, R_MARK_PTR, 0);
  smg_emit_call(p, pass);
  smg_endl(p);
  nops(p, trap ? 1 : 48);
  smg_bind_last(p, end);
  nops(p, 4);
  smg_line1(p, smg_e_mfs(MFS_T1, SMG_SR_MISPRED));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, DIFF, MFS_T1, MFS_T0));
  result(p, RESULT_EQUAL, RAS_SITES, DIFF);
}

static void case_ras_exception(case_t *c) { ras_measured(c, 1, 4); }

static void case_ras_irq(case_t *c) {
  static const int src[1] = {5}, prio[1] = {2};
  irq_setup(c->p, src, prio, 1);
  ras_measured(c, 0, 24);
}


/* two nested zero-overhead loops, with their own end lines or sharing one, between two reads
   of CYCLE and LINES; the front end must deliver a line every cycle, so the cycles between the
   two CYCLE reads equal the lines that commit in between */
#define ZOL_CYCLES 13
#define ZOL_LINES0 14
#define ZOL_LINES1 15
#define ZOL_SLIP 16

static void zol_line(smg_prog_t *p, int n) {
  smg_line1(p, smg_e_alu((n & 1) ? SMG_BLK_Y : SMG_BLK_X, SMG_ADD_W, 48 + (n & 7), 1, 2, SMG_SZ_1));
}

static void zol_nest(smg_prog_t *p, int shared, int inner_lines, int outer, int inner) {
  int outer_end = smg_new_label(p), inner_end = shared ? outer_end : smg_new_label(p);
  nops(p, 6);
  smg_line1(p, smg_e_mfs(MFS_T0, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_mfs(ZOL_LINES0, SMG_SR_LINES));
  loop_begin(p, 0, outer, outer_end);
  zol_line(p, 0);
  loop_begin(p, 1, inner, inner_end);
  for (int i = 0; i < inner_lines; i++) zol_line(p, i + 1);
  if (shared) {
    smg_bind_last(p, outer_end);
  } else {
    smg_bind_last(p, inner_end);
    zol_line(p, 7);
    smg_bind_last(p, outer_end);
  }
  smg_line1(p, smg_e_mfs(MFS_T1, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_mfs(ZOL_LINES1, SMG_SR_LINES));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, ZOL_CYCLES, MFS_T1, MFS_T0));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, DIFF, ZOL_LINES1, ZOL_LINES0));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, ZOL_SLIP, ZOL_CYCLES, DIFF));
  result(p, RESULT_AT_MOST, 100000, ZOL_CYCLES);
  result(p, RESULT_EQUAL, 0, ZOL_SLIP);
}

static void case_loop_nest(case_t *c) {
  for (int shared = 0; shared < 2; shared++)
    for (int lines = 1; lines <= 3; lines++) zol_nest(c->p, shared, lines, 6, 5);
}

/* external routines whose code the program changes with uncached stores */
#define EXT_INV 0x20001000u
#define EXT_INV_T 0x20002000u
#define EXT_INV_L2 (EXT_INV_T + 0x40u)
#define EXT_LRU 0x20010000u
#define EXT_SET_STRIDE 0x2000u

static int load_ext(case_t *c, smg_prog_t *x) {
  int rc = smg_prog_finish(x);
  if (rc == 0) smg_gen_load(c->img, x);
  return rc;
}

/* stores every word that differs between two builds of the code at one address */
static void rewrite_code(smg_prog_t *p, const smg_prog_t *now, const smg_prog_t *next) {
  line_const(p, SMG_J, 15, next->base);
  for (int i = 0; i < next->n && i < 16; i++) {
    if (now->words[i] == next->words[i]) continue;
    line_const(p, SMG_J, 11, next->words[i]);
    smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, 11, 15, SMG_AM_OFF, 2 * i));
  }
}

static void call_ext(smg_prog_t *p, uint32_t addr) {
  line_const(p, SMG_J, 7, addr);
  smg_line1(p, smg_e_callr(0, 7));
}

/* two lines that count into J10 by amounts that differ between the two variants */
static void inv_routine(smg_prog_t *x, int variant) {
  smg_prog_init(x, EXT_INV);
  smg_line1(x, smg_e_agui(SMG_J, SMG_A_ADD, 10, 10, variant ? 0x100 : 1));
  smg_line2(x, smg_e_agui(SMG_J, SMG_A_ADD, 10, 10, variant ? 0x200 : 2),
            smg_e_alu(SMG_BLK_X, SMG_ADD_W, 48, 48, 1, SMG_SZ_1));
  smg_line1(x, smg_e_ret());
}

/* a cached routine is rewritten and run again after an invalidate */
static void case_icache_inv(case_t *c) {
  smg_prog_t *p = c->p;
  smg_prog_t now, next;
  inv_routine(&now, 0);
  inv_routine(&next, 1);
  if (load_ext(c, &now) || smg_prog_finish(&next)) p->error = 1;
  line_const(p, SMG_J, 10, 0);
  for (int k = 0; k < 3; k++) call_ext(p, EXT_INV);
  rewrite_code(p, &now, &next);
  set_sysreg(p, SMG_SR_ICCTL, SMG_ICCTL_INV);
  for (int k = 0; k < 3; k++) call_ext(p, EXT_INV);
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, 10, R_RES_PTR, SMG_AM_OFF, 0));
  smg_prog_free(&now);
  smg_prog_free(&next);
}

/* External code that rewrites the line after its own MTS and the first line of the next cache
   line, which is refilling while the MTS commits. J11 and J12 hold the new words, J15 and J16
   their addresses, J17 the INV bit. */
static void inv_refill_routine(smg_prog_t *x, int variant) {
  smg_prog_init(x, EXT_INV_T);
  smg_line1(x, smg_e_st(SMG_J, 1, SMG_RT_J, 11, 15, SMG_AM_OFF, 0));
  smg_line1(x, smg_e_st(SMG_J, 1, SMG_RT_J, 12, 16, SMG_AM_OFF, 0));
  smg_line1(x, smg_e_mts(SMG_SR_ICCTL, 17));
  smg_line1(x, smg_e_agui(SMG_J, SMG_A_ADD, 10, 10, variant ? 0x10 : 1));
  smg_pad_to(x, EXT_INV_L2);
  smg_line1(x, smg_e_agui(SMG_J, SMG_A_ADD, 10, 10, variant ? 0x20 : 2));
  smg_line1(x, smg_e_ret());
}

static void case_icache_inv_refill(case_t *c) {
  smg_prog_t *p = c->p;
  smg_prog_t now, next;
  const int after_mts = 3, l2 = (int)((EXT_INV_L2 - EXT_INV_T) / 4u);
  inv_refill_routine(&now, 0);
  inv_refill_routine(&next, 1);
  if (load_ext(c, &now) || smg_prog_finish(&next)) p->error = 1;
  line_const(p, SMG_J, 10, 0);
  line_const(p, SMG_J, 11, next.words[after_mts]);
  line_const(p, SMG_J, 12, next.words[l2]);
  line_const(p, SMG_J, 15, EXT_INV_T + 4u * after_mts);
  line_const(p, SMG_J, 16, EXT_INV_L2);
  line_const(p, SMG_J, 17, SMG_ICCTL_INV);
  call_ext(p, EXT_INV_T);
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, 10, R_RES_PTR, SMG_AM_OFF, 0));
  smg_prog_free(&now);
  smg_prog_free(&next);
}

/* A loop over three hot lines of one set, each pass with a miss in that set and one in
   another: the hot lines must stay cached. */
static void case_icache_plru(case_t *c) {
  smg_prog_t *p = c->p;
  smg_prog_t x;
  const int passes = 24;
  for (uint32_t h = 0; h < 3; h++) {
    uint32_t at = EXT_LRU + EXT_SET_STRIDE * h;
    smg_prog_init(&x, at);
    smg_line1(&x, smg_e_agui(SMG_J, SMG_A_ADD, 10, 10, 1));
    if (h < 2)
      smg_line1(&x, smg_e_jump((int32_t)(EXT_SET_STRIDE / 4u) - 1));
    else
      smg_line1(&x, smg_e_ret());
    if (load_ext(c, &x)) p->error = 1;
    smg_prog_free(&x);
  }
  for (int i = 0; i < passes; i++) {
    uint32_t other[2] = {EXT_LRU + EXT_SET_STRIDE * (uint32_t)(3 + i),
                         EXT_LRU + 0x40u * (uint32_t)(1 + i % 7) + EXT_SET_STRIDE * (uint32_t)(i / 7)};
    for (int k = 0; k < 2; k++) {
      smg_prog_init(&x, other[k]);
      smg_line1(&x, smg_e_ret());
      if (load_ext(c, &x)) p->error = 1;
      smg_prog_free(&x);
    }
  }
  line_const(p, SMG_J, 10, 0);
  mark(p, 1);
  for (int i = 0; i < passes; i++) {
    call_ext(p, EXT_LRU);
    call_ext(p, EXT_LRU + EXT_SET_STRIDE * (uint32_t)(3 + i));
    call_ext(p, EXT_LRU + 0x40u * (uint32_t)(1 + i % 7) + EXT_SET_STRIDE * (uint32_t)(i / 7));
  }
  mark(p, 2);
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, 10, R_RES_PTR, SMG_AM_OFF, 0));
}

/* a RET at the start of seven lines of one set, called in a fixed pseudo-random order; the
   testbench predicts each line's refills from its own model of the set */
#define EXT_ORDER 0x20040000u
#define ORDER_LINES 7
#define ORDER_CALLS 128

static void case_icache_plru_order(case_t *c) {
  smg_prog_t *p = c->p;
  smg_prog_t x;
  uint32_t draw = 1u;
  for (uint32_t k = 0; k < ORDER_LINES; k++) {
    smg_prog_init(&x, EXT_ORDER + EXT_SET_STRIDE * k);
    smg_line1(&x, smg_e_ret());
    if (load_ext(c, &x)) p->error = 1;
    smg_prog_free(&x);
  }
  mark(p, 1);
  for (int i = 0; i < ORDER_CALLS; i++) {
    draw = draw * 1103515245u + 12345u;
    call_ext(p, EXT_ORDER + EXT_SET_STRIDE * ((draw >> 16) % ORDER_LINES));
  }
  mark(p, 2);
}

typedef struct {
  const char *name;
  void (*build)(case_t *c);
} case_entry_t;

static const case_entry_t cases[] = {
  {"case_irq_latency", case_irq_latency},
  {"case_irq_nested_loop", case_irq_nested_loop},
  {"case_irq_one_line_loop", case_irq_one_line_loop},
  {"case_irq_disable", case_irq_disable},
  {"case_dbg_halt_irq", case_dbg_halt_irq},
  {"case_store_fault", case_store_fault},
  {"case_dab_circ", case_dab_circ},
  {"case_dab_clear", case_dab_clear},
  {"case_bank_contend", case_bank_contend},
  {"case_dma_word", case_dma_word},
  {"case_mispredict", case_mispredict},
  {"case_delays", case_delays},
  {"case_refill_straddle", case_refill_straddle},
  {"case_irq_level", case_irq_level},
  {"case_dbg_step", case_dbg_step},
  {"case_dma_stream", case_dma_busy},
  {"case_dma_limit", case_dma_busy},
  {"case_ras_exception", case_ras_exception},
  {"case_ras_irq", case_ras_irq},
  {"case_loop_nest", case_loop_nest},
  {"case_loop_nest_single", case_loop_nest_single},
  {"case_loop_nest_control", case_loop_nest_control},
  {"case_fetch_past_end", case_fetch_past_end},
  {"case_loop_follow_late", case_loop_follow_late},
  {"case_icache_inv", case_icache_inv},
  {"case_icache_inv_refill", case_icache_inv_refill},
  {"case_icache_plru", case_icache_plru},
  {"case_icache_plru_order", case_icache_plru_order},
  {"case_unc_late_fault", case_unc_late_fault},
  {"case_dbg_halt_l7", case_dbg_halt_l7},
  {"case_bp_running", case_bp_running},
  {"case_dbg_idle_step", case_dbg_idle},
  {"case_dbg_idle_halt", case_dbg_idle},
  {"case_dbg_idle_watch", case_dbg_idle_watch},
  {"case_dbg_rst_step", case_dbg_rst_step},
  {"case_dbg_rst_halt_frozen", case_dbg_rst_halt_frozen},
  {"case_dbg_rst_watch", case_dbg_rst_watch},
  {"case_dbg_rst_apb", case_dbg_rst_apb},
  {"case_irq_latency_stores", case_irq_latency_stores},
  {"case_branch_delays", case_branch_delays},
  {"case_stall_counters", case_stall_counters},
  {"case_dma_order", case_dma_order},
  {"case_btb_alias4", case_btb_alias4},
  {"case_btb_seq_target", case_btb_seq_target},
  {"case_btb_alias5", case_btb_alias5},
  {"case_btb_taken_bubble", case_btb_taken_bubble},
  {"case_btb_self_block", case_btb_self_block},
  {"case_hfp_fp_exc", case_hfp_fp_exc},
  {"case_hfp_mixed", case_hfp_mixed},
  {"case_hfp_fcmp", case_hfp_fcmp},
  {"case_hfp_bcast", case_hfp_bcast},
  {"case_hfp_illegal", case_hfp_illegal},
  {"case_ecc_load", case_ecc_load},
  {"case_ecc_load_store", case_ecc_load_store},
  {"case_ecc_dab", case_ecc_dab},
  {"case_ecc_dab_flip", case_ecc_dab_flip},
  {"case_ecc_debug_read", case_ecc_debug_read},
  {"case_ecc_debug_write", case_ecc_debug_write},
  {"case_ecc_dma_read", case_ecc_dma},
  {"case_ecc_dma_partial", case_ecc_dma},
  {"case_ecc_en_toggle", case_ecc_en_toggle},
  {"case_ecc_mfs_after_load", case_ecc_mfs_after_load},
  {"case_ecc_init_dab", case_ecc_init_dab},
  {"case_ecc_pair", case_ecc_pair},
  {"case_pair_blocks", case_pair_blocks},
  {"case_pair_illegal", case_pair_illegal},
  {"case_pair_two_block", case_pair_two_block},
  {"case_pair_scoreboard", case_pair_scoreboard},
  {"case_pair_compat", case_pair_compat},
  {"case_pair_debug", case_pair_debug},
  {"case_pair_irq", case_pair_irq},
  {"case_pair_uncached", case_pair_uncached},
  {"case_dc_fill_lru", case_dc_fill_lru},
  {"case_dc_hit_delay", case_dc_hit_delay},
  {"case_dc_two_ports", case_dc_two_ports},
  {"case_dc_store_policy", case_dc_store_policy},
  {"case_dc_inv_refill", case_dc_inv_refill},
  {"case_dc_en_traffic", case_dc_en_traffic},
  {"case_dc_device", case_dc_device},
  {"case_dc_irq_refill", case_dc_irq_refill},
  {"case_dc_halt_refill", case_dc_halt_refill},
  {"case_dc_reset_refill", case_dc_reset_refill},
  {"case_dc_debug_access", case_dc_debug_access},
  {"case_dc_counters", case_dc_counters},
  {"case_dc_miss_latency", case_dc_miss_latency},
  {"case_dc_busy_freeze", case_dc_busy_freeze},
  {"case_dc_en_toggle", case_dc_en_toggle},
  {"case_dc_operand_wait", case_dc_operand_wait},
  {"case_dc_stale_hit", case_dc_stale_hit},
  {"case_dc_stale_freeze", case_dc_stale_freeze},
  {"case_dc_own_refill", case_dc_own_refill},
  {"case_dc_stale_pair", case_dc_stale_pair},
  {"case_dc_stale_two_sets", case_dc_stale_two_sets},
  {"case_dc_stale_set_hits", case_dc_stale_set_hits},
  {"case_dc_errors", case_dc_errors},
  {"case_dc_freeze_flow", case_dc_freeze_flow},
  {"case_dc_freeze_lines", case_dc_freeze_lines},
};

/* builds a directed program into img; 0 when built, 1 for a name it does not know, -1 on failure */
int smg_case_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en) {
  int kernel = hfp_kernel_build(test, img, seed, fpu_en, icache_en);
  if (kernel != 1) return kernel;
  int scrub = smg_scrub_case_build(test, img, seed, fpu_en, icache_en);
  if (scrub != 1) return scrub;
  int flow = smg_flow_case_build(test, img, seed, fpu_en, icache_en);
  if (flow != 1) return flow;
  int b4 = smg_b4_kernel_build(test, img, seed, fpu_en, icache_en);
  if (b4 != 1) return b4;
  int dcache = smg_dcache_kernel_build(test, img, seed, fpu_en, icache_en);
  if (dcache != 1) return dcache;
  int loops = smg_loops_case_build(test, img, seed, fpu_en, icache_en);
  if (loops != 1) return loops;
  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    if (strcmp(test, cases[i].name)) continue;
    smg_prog_t p;
    case_t c;
    memset(&c, 0, sizeof(c));
    c.p = &p;
    c.img = img;
    c.fpu_en = fpu_en;
    int main_label;
    if (!strcmp(test, "case_refill_straddle") && !icache_en) return -1;
    if (!strncmp(test, "case_icache_", 12) && !icache_en) return -1;
    if (!strcmp(test, "case_loop_follow_late") && !icache_en) return -1;
    smg_reset(img, SMG_BOOT_PC, fpu_en, icache_en);
    for (uint32_t a = 0; a < SMG_DMEM_SIZE; a += 4) smg_wr32(img, a, a * 0x9E3779B1u + 0x7F4A7C15u);
    smg_wr32(img, SMG_RESULT_ADDR, 0);
    smg_prog_init(&p, SMG_BOOT_PC);
    main_label = smg_new_label(&p);
    smg_gen_frame(&p, main_label);
    smg_bind(&p, main_label);
    setup(&c);
    cases[i].build(&c);
    finish(&c);
    int rc = smg_prog_finish(&p);
    smg_gen_load(img, &p);
    smg_prog_free(&p);
    for (int h = 0; h < c.handlers; h++) {
      if (smg_prog_finish(&c.handler[h]) != 0 || c.handler[h].n > 4) rc = -1;
      smg_gen_load(img, &c.handler[h]);
      smg_prog_free(&c.handler[h]);
    }
    return rc;
  }
  return 1;
}
