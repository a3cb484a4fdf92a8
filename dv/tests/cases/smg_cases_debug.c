#include "smg_cases.h"

/* words for the testbench: PCs of the case and the addresses it uses */
#define INFO_ADDR 0x00000400u

/* the word that the IDLE line of case_dbg_idle_watch loads */
#define WATCH_WORD 0x00002040u

/* an external word below the device range, uncached while DCCTL.EN is clear */
#define FROZEN_WORD 0x40000100u

/* case_dbg_rst_watch: the data-memory word under watchpoint 0 and the device word */
#define WATCHED_WORD 0x00002000u
#define DEVICE_WORD 0x90000000u

#define R_INFO 13
#define R_PTR 14
#define R_IDLE_COUNT 4
#define R_SPIN 5

static void info_word(smg_prog_t *p, uint32_t v) {
  line_const(p, SMG_J, R_T0, v);
  store_j(p, R_T0, R_INFO, 4);
}

static void info_label(smg_prog_t *p, int label) {
  smg_emit_addr(p, SMG_J, R_T0, label);
  smg_endl(p);
  store_j(p, R_T0, R_INFO, 4);
}

/* A loop that only the debugger leaves. The IDLE block behind it is reached only by a write of
   DPC: the IDLE line (with a load when watched), a K4 increment, and the line that the testbench
   sets breakpoint 0 on, which jumps back to the program. Info words: the PCs of the IDLE line,
   the K4 line, the end line and the program after the block, then the word loaded. */
static void idle_block(case_t *c, int with_load) {
  smg_prog_t *p = c->p;
  int idle_line = smg_new_label(p), k4_line = smg_new_label(p), end_line = smg_new_label(p);
  int after = smg_new_label(p), spin = smg_new_label(p);
  line_const(p, SMG_J, R_INFO, INFO_ADDR);
  info_label(p, idle_line);
  info_label(p, k4_line);
  info_label(p, end_line);
  info_label(p, after);
  info_word(p, WATCH_WORD);
  line_const(p, SMG_J, R_PTR, WATCH_WORD);
  line_const(p, SMG_K, R_IDLE_COUNT, 0);
  line_const(p, SMG_K, R_SPIN, 0);
  mark(p, 1);

  smg_align16(p);
  smg_bind(p, spin);
  smg_line2(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 40, 1, SMG_SZ_1), smg_e_agui(SMG_K, SMG_A_ADD, R_SPIN, R_SPIN, 1));
  smg_emit_jump(p, spin);
  smg_endl(p);

  smg_align16(p);
  smg_bind(p, idle_line);
  if (with_load)
    smg_line2(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 50, R_PTR, SMG_AM_OFF, 0), smg_e_idle());
  else
    smg_line1(p, smg_e_idle());
  smg_bind(p, k4_line);
  smg_line1(p, smg_e_agui(SMG_K, SMG_A_ADD, R_IDLE_COUNT, R_IDLE_COUNT, 1));
  smg_bind(p, end_line);
  smg_emit_jump(p, after);
  smg_endl(p);

  smg_align16(p);
  smg_bind(p, after);
  mark(p, 2);
}

void case_dbg_idle(case_t *c) { idle_block(c, 0); }

void case_dbg_idle_watch(case_t *c) { idle_block(c, 1); }

/* A loop of four lines that only the debugger leaves, for steps cut by a debug reset, and an
   uncached load in the loop when frozen. Info words: the loop's first PC, its last PC, the PC
   after it. */
static void reset_loop(case_t *c, int frozen) {
  smg_prog_t *p = c->p;
  int top = smg_new_label(p), last = smg_new_label(p), after = smg_new_label(p);
  line_const(p, SMG_J, R_INFO, INFO_ADDR);
  info_label(p, top);
  info_label(p, last);
  info_label(p, after);
  smg_emit_const(p, SMG_J, R_PTR, FROZEN_WORD);
  smg_emit_const(p, SMG_K, R_SPIN, 0);
  smg_endl(p);
  mark(p, 1);

  smg_align16(p);
  smg_bind(p, top);
  alu_pair(p);
  if (frozen)
    smg_line2(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 50, R_PTR, SMG_AM_OFF, 0), smg_e_agui(SMG_K, SMG_A_ADD, R_SPIN, R_SPIN, 1));
  else
    smg_line1(p, smg_e_agui(SMG_K, SMG_A_ADD, R_SPIN, R_SPIN, 1));
  smg_line1(p, smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 42, 42, 3, SMG_SZ_1));
  smg_bind(p, last);
  smg_emit_jump(p, top);
  smg_endl(p);

  smg_align16(p);
  smg_bind(p, after);
  mark(p, 2);
}

void case_dbg_rst_step(case_t *c) { reset_loop(c, 0); }

void case_dbg_rst_halt_frozen(case_t *c) { reset_loop(c, 1); }

/* A block behind the spin loop, reached only by a write of DPC: two constant lines, a line with a
   device load, line W with a load of the watched word, a second load of it, then a loop that counts
   in K8 and that only the debugger leaves. Every load line is 16 bytes on a 16-byte boundary, so
   the exception handler, which returns to the next 16-byte slot, resumes at the line after the one
   that faulted. Info words: the PCs of the
   block, of W, of the line after W, of the loop and of the program after it, the watched and the
   device word, and the PC of the spin loop. */
void case_dbg_rst_watch(case_t *c) {
  smg_prog_t *p = c->p;
  int start = smg_new_label(p), watched = smg_new_label(p), next = smg_new_label(p);
  int loop = smg_new_label(p), after = smg_new_label(p), spin = smg_new_label(p);
  line_const(p, SMG_J, R_INFO, INFO_ADDR);
  info_label(p, start);
  info_label(p, watched);
  info_label(p, next);
  info_label(p, loop);
  info_label(p, after);
  info_word(p, WATCHED_WORD);
  info_word(p, DEVICE_WORD);
  info_label(p, spin);
  line_const(p, SMG_K, R_SPIN, 0);
  for (int k = 8; k <= 11; k++) line_const(p, SMG_K, k, 0);
  mark(p, 1);

  smg_align16(p);
  smg_bind(p, spin);
  smg_line1(p, smg_e_agui(SMG_K, SMG_A_ADD, R_SPIN, R_SPIN, 1));
  smg_emit_jump(p, spin);
  smg_endl(p);

  smg_align16(p);
  smg_bind(p, start);
  line_const(p, SMG_J, 5, WATCHED_WORD);
  line_const(p, SMG_J, 3, DEVICE_WORD);
  smg_align16(p);
  smg_line4(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 10, 3, SMG_AM_OFF, 0), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 40, 1, SMG_SZ_1),
            smg_e_alu(SMG_BLK_Y, SMG_XOR, 41, 41, 2, SMG_SZ_1), smg_e_agui(SMG_K, SMG_A_ADD, 9, 9, 1));
  smg_bind(p, watched);
  smg_line4(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 11, 5, SMG_AM_OFF, 0), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 42, 42, 3, SMG_SZ_1),
            smg_e_alu(SMG_BLK_Y, SMG_XOR, 43, 43, 4, SMG_SZ_1), smg_e_agui(SMG_K, SMG_A_ADD, 10, 10, 1));
  smg_bind(p, next);
  smg_line4(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 12, 5, SMG_AM_OFF, 0), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 44, 44, 5, SMG_SZ_1),
            smg_e_alu(SMG_BLK_Y, SMG_XOR, 45, 45, 6, SMG_SZ_1), smg_e_agui(SMG_K, SMG_A_ADD, 11, 11, 1));

  smg_align16(p);
  smg_bind(p, loop);
  smg_emit(p, smg_e_agui(SMG_K, SMG_A_ADD, 8, 8, 1));
  smg_emit_jump(p, loop);
  smg_endl(p);

  smg_align16(p);
  smg_bind(p, after);
  mark(p, 2);
}

/* A loop of five lines for the debug resets that cut APB writes, run inside the handler of an
   interrupt, so that DLEVEL is not 0 at its halts. The handler never returns; the testbench leaves
   the loop by writing DPC. The loop loads one word and stores STATUS to another each pass. Info
   words: the PCs of the five lines and of the program after the loop, then the two words. */
#define APB_SRC 9
#define APB_PRIO 5
#define APB_LOAD_WORD 0x00002000u
#define APB_STORE_WORD 0x00002100u

void case_dbg_rst_apb(case_t *c) {
  smg_prog_t *p = c->p;
  static const int src[1] = {APB_SRC}, prio[1] = {APB_PRIO};
  int line[5], after = smg_new_label(p), spin = smg_new_label(p);
  for (int i = 0; i < 5; i++) line[i] = smg_new_label(p);
  irq_setup(p, src, prio, 1);
  line_const(p, SMG_J, R_INFO, INFO_ADDR);
  for (int i = 0; i < 5; i++) info_label(p, line[i]);
  info_label(p, after);
  info_word(p, APB_LOAD_WORD);
  info_word(p, APB_STORE_WORD);
  line_const(p, SMG_J, R_PTR, APB_LOAD_WORD);
  line_const(p, SMG_J, 15, APB_STORE_WORD);
  line_const(p, SMG_J, 7, 0);
  line_const(p, SMG_K, 8, 0);
  line_const(p, SMG_K, R_SPIN, 0);
  mark(p, 1);

  smg_align16(p);
  smg_bind(p, spin);
  smg_line1(p, smg_e_agui(SMG_K, SMG_A_ADD, R_SPIN, R_SPIN, 1));
  smg_emit_jump(p, spin);
  smg_endl(p);

  smg_align16(p);
  smg_bind(p, line[0]);
  alu_pair(p);
  smg_bind(p, line[1]);
  smg_line2(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 30, R_PTR, SMG_AM_OFF, 0), smg_e_agui(SMG_K, SMG_A_ADD, 8, 8, 1));
  smg_bind(p, line[2]);
  smg_line1(p, smg_e_mfs(7, SMG_SR_STATUS));
  smg_bind(p, line[3]);
  smg_line2(p, smg_e_st(SMG_J, 1, SMG_RT_J, 7, 15, SMG_AM_OFF, 0), smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 42, 42, 3, SMG_SZ_1));
  smg_bind(p, line[4]);
  smg_emit_jump(p, line[0]);
  smg_endl(p);

  smg_align16(p);
  smg_bind(p, after);
  mark(p, 2);

  smg_prog_t *h = handler_begin(c, APB_SRC);
  smg_line1(h, smg_e_jump((int32_t)(smg_label_addr(p, line[0]) - smg_here(h)) / 4));
}
