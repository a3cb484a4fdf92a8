#include "smg_cases.h"

/* words for the testbench: PCs of the case and the counts it expects */
#define INFO_ADDR 0x00000400u

/* external words that the testbench memory changes on every read, as a peripheral FIFO would */
#define POP_BASE 0x60000000u

#define R_INFO 13
#define R_EXT 14
#define R_EPC 16
#define R_STORE 15

#define FPCR_EN_OF (1u << 5)

static void info_word(smg_prog_t *p, uint32_t v) {
  line_const(p, SMG_J, R_T0, v);
  store_j(p, R_T0, R_INFO, 4);
}

static void info_label(smg_prog_t *p, int label) {
  smg_emit_addr(p, SMG_J, R_T0, label);
  smg_endl(p);
  store_j(p, R_T0, R_INFO, 4);
}

static void set_sysreg_label(smg_prog_t *p, int sysreg, int label) {
  smg_emit_addr(p, SMG_J, R_T2, label);
  smg_endl(p);
  smg_line1(p, smg_e_mts(sysreg, R_T2));
}

/* J and K pointers into the external window */
static void ext_ptrs(smg_prog_t *p, uint32_t j_addr, uint32_t k_addr) {
  smg_emit_const(p, SMG_J, R_EXT, j_addr);
  smg_emit_const(p, SMG_K, R_EXT, k_addr);
  smg_endl(p);
}

static uint32_t ld_j(int route, int reg) { return smg_e_ld(SMG_J, 1, route, reg, R_EXT, SMG_AM_OFF, 0); }
static uint32_t ld_k(int route, int reg) { return smg_e_ld(SMG_K, 1, route, reg, R_EXT, SMG_AM_OFF, 0); }
static uint32_t st_j(void) { return smg_e_st(SMG_J, 1, SMG_RT_J, R_STORE, R_EXT, SMG_AM_OFF, 0); }
static uint32_t st_k(int reg) { return smg_e_st(SMG_K, 1, SMG_RT_Y, reg, R_EXT, SMG_AM_OFF, 0); }

/* Uncached accesses beside a late fault: an FMA that overflows with OF unmasked, a TRAP in the line
   ahead, and a second uncached access in the same line. None of these lines may reach the AXI
   master. The FP lines are run again once the handler has masked OF, and every external word
   that a faulting line named is loaded once afterwards, so a read made too early shows as a
   changed value in the lockstep. */
void case_unc_late_fault(case_t *c) {
  smg_prog_t *p = c->p;
  int fix = smg_new_label(p), skip = smg_new_label(p), over = smg_new_label(p);
  int reads = 0, writes = 0, faults = 0;
  uint32_t fma_x = smg_e_mac(SMG_BLK_X, SMG_FMA, 52, 50, 51, SMG_SZ_1);
  uint32_t fma_y = smg_e_mac(SMG_BLK_Y, SMG_FMA, 52, 50, 51, SMG_SZ_1);
  /* a second FMA into the infinity of the first would be exact, so each line has its own sum */
  uint32_t fma_x2 = smg_e_mac(SMG_BLK_X, SMG_FMA, 54, 50, 51, SMG_SZ_1);
  static const uint32_t checked[] = {0xA0, 0xC0, 0x100, 0x120, 0xE0, 0x140, 0x160, 0x180};
  if (!c->fpu_en) {
    p->error = 1;
    return;
  }

  /* handlers: mask OF and run the line again, or resume at the next 16-byte slot */
  smg_emit_jump(p, over);
  smg_endl(p);
  smg_align16(p);
  smg_bind(p, fix);
  smg_line1(p, smg_e_mts(SMG_SR_FPCR, R_ZERO));
  smg_line1(p, smg_e_rte());
  smg_align16(p);
  smg_bind(p, skip);
  smg_line1(p, smg_e_mfs(R_EPC, SMG_SR_EPC));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_AND, R_EPC, R_EPC, 0x7F0));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_EPC, R_EPC, 16));
  smg_line1(p, smg_e_mts(SMG_SR_EPC, R_EPC));
  smg_line1(p, smg_e_rte());
  smg_bind(p, over);

  /* operands whose product overflows binary32 */
  line_const(p, SMG_J, R_T0, 0x7F000000u);
  smg_line1(p, smg_e_alu(SMG_BLK_XY, SMG_MOVJ, 50, R_T0, 0, SMG_SZ_1));
  smg_line1(p, smg_e_alu(SMG_BLK_XY, SMG_MOVJ, 51, R_T0, 0, SMG_SZ_1));
  smg_line1(p, smg_e_alu(SMG_BLK_XY, SMG_MOVJ, 52, R_ZERO, 0, SMG_SZ_1));
  line_const(p, SMG_J, R_STORE, 0x5A5A0001u);
  line_const(p, SMG_J, R_INFO, INFO_ADDR);
  set_sysreg_label(p, SMG_SR_EVEC, fix);
  set_sysreg(p, SMG_SR_FPCR, FPCR_EN_OF);
  mark(p, 1);

  /* FP overflow beside an uncached load on port 0, on port 1, and beside an uncached store */
  ext_ptrs(p, POP_BASE, POP_BASE + 0x20u);
  fault_line(p, fma_x, ld_j(SMG_RT_X, 53));
  set_sysreg(p, SMG_SR_FPCR, FPCR_EN_OF);
  fault_line(p, ld_k(SMG_RT_Y, 53), fma_y);
  set_sysreg(p, SMG_SR_FPCR, FPCR_EN_OF);
  ext_ptrs(p, POP_BASE + 0x300u, POP_BASE + 0x40u);
  fault_line(p, fma_x2, st_k(54));
  reads += 2;
  writes++;
  faults += 3;

  /* a TRAP line ahead of an uncached load, then ahead of an uncached store */
  set_sysreg(p, SMG_SR_FPCR, 0);
  set_sysreg_label(p, SMG_SR_EVEC, skip);
  ext_ptrs(p, POP_BASE + 0x60u, POP_BASE + 0x300u);
  fault_line(p, smg_e_trap(1), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 40, 1, SMG_SZ_1));
  smg_line1(p, ld_j(SMG_RT_X, 55));
  ext_ptrs(p, POP_BASE + 0x80u, POP_BASE + 0x300u);
  fault_line(p, smg_e_trap(2), smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 40, 40, 1, SMG_SZ_1));
  smg_line1(p, st_j());
  reads++;
  writes++;
  faults += 2;

  /* two uncached accesses in one line: load and load, store and load, load and store, store and store */
  ext_ptrs(p, POP_BASE + 0xA0u, POP_BASE + 0xC0u);
  fault_line(p, ld_j(SMG_RT_X, 56), ld_k(SMG_RT_Y, 56));
  ext_ptrs(p, POP_BASE + 0xE0u, POP_BASE + 0x100u);
  fault_line(p, st_j(), ld_k(SMG_RT_Y, 57));
  ext_ptrs(p, POP_BASE + 0x120u, POP_BASE + 0x140u);
  fault_line(p, ld_j(SMG_RT_X, 57), st_k(58));
  ext_ptrs(p, POP_BASE + 0x160u, POP_BASE + 0x180u);
  fault_line(p, st_j(), st_k(58));
  faults += 4;

  /* every word those lines named still holds its first value */
  for (size_t i = 0; i < sizeof(checked) / sizeof(checked[0]); i++) {
    ext_ptrs(p, POP_BASE + checked[i], POP_BASE + 0x300u);
    smg_line1(p, ld_j(SMG_RT_X, 60 + (int)(i & 3)));
    reads++;
  }

  set_sysreg(p, SMG_SR_EVEC, SMG_EVEC_PC);
  info_word(p, (uint32_t)reads);
  info_word(p, (uint32_t)writes);
  info_word(p, (uint32_t)faults);
  mark(p, 2);
}

/* a loop counted down in K, with one ALU instruction a pass */
static void countdown(smg_prog_t *p, int kreg, int count, int blk) {
  int top = smg_new_label(p);
  line_const(p, SMG_K, kreg, (uint32_t)count);
  smg_align16(p);
  smg_bind(p, top);
  smg_line2(p, smg_e_alu(blk, SMG_ADD_W, 44, 44, 1, SMG_SZ_1), smg_e_agui(SMG_K, SMG_A_SUB, kreg, kreg, 1));
  smg_line1(p, smg_e_agui(SMG_K, SMG_A_CMP, 0, kreg, 0));
  smg_emit_br(p, SMG_C_KEQ, 1, top);
  smg_endl(p);
}

/* Nested handlers of levels 2 and 7, each a counted loop that marks its start. The testbench
   halts the core inside the level-7 handler and resumes it. Info words: the level-7 body, then
   the level-2 body, each as first and end PC. */
#define SRC_LOW 20
#define SRC_TOP 21

void case_dbg_halt_l7(case_t *c) {
  smg_prog_t *p = c->p;
  static const int src[2] = {SRC_LOW, SRC_TOP}, prio[2] = {2, 7};
  int over = smg_new_label(p), end = smg_new_label(p);
  int body[2] = {smg_new_label(p), smg_new_label(p)}, body_end[2] = {smg_new_label(p), smg_new_label(p)};
  static const uint32_t marks[2] = {0x72, 0x77};
  static const int counts[2] = {80, 600};

  irq_setup(p, src, prio, 2);
  line_const(p, SMG_J, R_INFO, INFO_ADDR);
  info_label(p, body[1]);
  info_label(p, body_end[1]);
  info_label(p, body[0]);
  info_label(p, body_end[0]);

  smg_emit_jump(p, over);
  smg_endl(p);
  for (int k = 0; k < 2; k++) {
    smg_align16(p);
    smg_bind(p, body[k]);
    line_const(p, SMG_J, 17 + k, marks[k]);
    store_j(p, 17 + k, R_MARK_PTR, 0);
    countdown(p, 16 + k, counts[k], k ? SMG_BLK_Y : SMG_BLK_X);
    smg_line1(p, smg_e_rti());
    smg_bind(p, body_end[k]);
  }
  smg_bind(p, over);

  for (int k = 0; k < 2; k++) {
    smg_prog_t *h = handler_begin(c, src[k]);
    smg_line1(h, smg_e_jump((int32_t)(smg_label_addr(p, body[k]) - smg_here(h)) / 4));
  }

  mark(p, 1);
  loop_begin(p, 0, 400, end);
  alu_pair(p);
  smg_line1(p, smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 42, 42, 3, SMG_SZ_1));
  smg_bind_last(p, end);
  mark(p, 3);
}

/* A loop of one-instruction lines, longer than the lines that can be in flight, so that the
   testbench's breakpoint on one of them must hit within a pass. Info words: first PC of the body
   and its number of lines. */
#define BP_BODY_LINES 36

void case_bp_running(case_t *c) {
  smg_prog_t *p = c->p;
  int end = smg_new_label(p), first = smg_new_label(p);
  line_const(p, SMG_J, R_INFO, INFO_ADDR);
  info_label(p, first);
  info_word(p, BP_BODY_LINES);
  line_const(p, SMG_K, 9, 0);
  mark(p, 1);
  loop_begin(p, 0, 300, end);
  smg_bind(p, first);
  for (int i = 0; i < BP_BODY_LINES; i++) {
    if (i % 6 == 5)
      smg_line1(p, smg_e_agui(SMG_K, SMG_A_ADD, 9, 9, 1));
    else
      smg_line1(p, smg_e_alu((i & 1) ? SMG_BLK_Y : SMG_BLK_X, SMG_ADD_W, 48 + (i & 7), 1, 2, SMG_SZ_1));
  }
  smg_bind_last(p, end);
  mark(p, 2);
}
