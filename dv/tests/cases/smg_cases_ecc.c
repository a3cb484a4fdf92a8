#include "smg_cases.h"

/* Directed cases of the data-memory code. The testbench flips bits by backdoor when a mark
   commits; each mark is followed by a pause long enough for it to act before the next access. The
   model checks every load, fault, MFS of ECCSTAT and ECCADDR, and debug answer in lockstep. */

/* words shared with smg_tb_cases_ecc.sv */
#define LOAD_ROW 0x4000u
#define UE_ROW 0x4040u
#define DAB_ROW 0x5000u
#define S1_ROW 0x6000u
#define S1_COLD_ROW 0x7000u
#define STORE_ROW 0x8000u
#define DEBUG_ROW 0x9000u
#define TOGGLE_ROW 0xA000u
#define NEXT_ROW 0xB000u

#define CTL_ON 0x801u
#define CTL_OFF 0x800u

static void pause(smg_prog_t *p, int lines) {
  int end = smg_new_label(p);
  loop_begin(p, 1, lines, end);
  smg_line1(p, smg_e_nop());
  smg_bind_last(p, end);
}

static void mark_pause(smg_prog_t *p, uint32_t v) {
  mark(p, v);
  pause(p, 80);
}

static void read_stat(smg_prog_t *p, int stat_reg, int addr_reg) {
  smg_line1(p, smg_e_mfs(stat_reg, SMG_SR_ECCSTAT));
  smg_line1(p, smg_e_mfs(addr_reg, SMG_SR_ECCADDR));
}

/* a line of its own 16-byte slot, which the frame's handler skips when it faults */
static void slot(smg_prog_t *p, uint32_t a, uint32_t b) { fault_line(p, a, b); }

static void slot1(smg_prog_t *p, uint32_t a) {
  smg_align16(p);
  uint32_t start = smg_here(p);
  smg_line1(p, a);
  smg_pad_to(p, start + 16u);
}

static void fault_record(smg_prog_t *p) {
  smg_line1(p, smg_e_mfs(7, SMG_SR_ECAUSE));
  smg_line1(p, smg_e_mfs(8, SMG_SR_EADDR));
}

/* loads from the RAM on both ports: CE in data and check bits, UE of two data bits, two check
   bits and one of each, both ports at once, then EN clear and a rewritten word */
void case_ecc_load(case_t *c) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 1, LOAD_ROW);
  line_const(p, SMG_K, 1, LOAD_ROW + 0x20u);
  line_const(p, SMG_J, 2, UE_ROW);
  line_const(p, SMG_K, 2, UE_ROW + 0x20u);
  set_sysreg(p, SMG_SR_ECCCTL, CTL_ON);
  mark_pause(p, 1);

  smg_line2(p, smg_e_ld(SMG_J, 4, SMG_RT_X, 0, 1, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 4, SMG_RT_Y, 0, 1, SMG_AM_OFF, 0));
  read_stat(p, 5, 6);
  set_sysreg(p, SMG_SR_ECCSTAT, 6);
  read_stat(p, 5, 6);
  mark_pause(p, 2);

  slot1(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 8, 2, SMG_AM_OFF, 0));
  fault_record(p);
  slot1(p, smg_e_ld(SMG_K, 8, SMG_RT_Y, 8, 2, SMG_AM_OFF, 0));
  fault_record(p);
  slot(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 16, 2, SMG_AM_OFF, 2), smg_e_ld(SMG_K, 4, SMG_RT_Y, 16, 2, SMG_AM_OFF, 4));
  fault_record(p);
  read_stat(p, 5, 6);

  set_sysreg(p, SMG_SR_ECCCTL, CTL_OFF);
  smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 24, 2, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 24, 2, SMG_AM_OFF, 0));
  smg_line1(p, smg_e_ld(SMG_J, 4, SMG_RT_X, 32, 1, SMG_AM_OFF, 0));
  read_stat(p, 5, 6);
  set_sysreg(p, SMG_SR_ECCCTL, CTL_ON);
  smg_line1(p, smg_e_st(SMG_J, 8, SMG_RT_X, 0, 2, SMG_AM_OFF, 0));
  nops(p, 2);
  smg_line1(p, smg_e_ld(SMG_J, 8, SMG_RT_Y, 32, 2, SMG_AM_OFF, 0));
  read_stat(p, 5, 6);
  mark(p, 3);
}

/* an uncorrectable load beside a store in one line, on either port: the store is dropped */
void case_ecc_load_store(case_t *c) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 1, STORE_ROW);
  line_const(p, SMG_K, 1, STORE_ROW + 0x40u);
  set_sysreg(p, SMG_SR_ECCCTL, CTL_ON);
  mark_pause(p, 1);

  slot(p, smg_e_st(SMG_J, 4, SMG_RT_X, 0, 1, SMG_AM_POST, 8), smg_e_ld(SMG_K, 4, SMG_RT_Y, 8, 1, SMG_AM_OFF, 0));
  fault_record(p);
  slot(p, smg_e_ld(SMG_J, 2, SMG_RT_Y, 12, 1, SMG_AM_OFF, 8), smg_e_st(SMG_K, 2, SMG_RT_X, 4, 1, SMG_AM_POST, 8));
  fault_record(p);
  smg_line1(p, smg_e_mfs(9, SMG_SR_EPC));

  /* an uncorrectable load stops the uncached store and the uncached load of the error region on
     the other port: the line raises MEMERR, not AXI, and the external word keeps its value */
  line_const(p, SMG_K, 2, 0x60000400u);
  line_const(p, SMG_K, 3, SMG_ERR_LO);
  slot(p, smg_e_ld(SMG_J, 1, SMG_RT_Y, 16, 1, SMG_AM_OFF, 16), smg_e_st(SMG_K, 1, SMG_RT_X, 4, 2, SMG_AM_OFF, 0));
  fault_record(p);
  slot(p, smg_e_ld(SMG_J, 1, SMG_RT_Y, 17, 1, SMG_AM_OFF, 18), smg_e_ld(SMG_K, 1, SMG_RT_Y, 30, 3, SMG_AM_OFF, 0));
  fault_record(p);
  smg_line1(p, smg_e_ld(SMG_K, 1, SMG_RT_Y, 18, 2, SMG_AM_OFF, 0));

  /* the words the dropped stores would have written */
  smg_line2(p, smg_e_ld(SMG_J, 4, SMG_RT_X, 20, 1, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 2, SMG_RT_Y, 20, 1, SMG_AM_OFF, 0));
  read_stat(p, 5, 6);
  mark(p, 2);
}

/* DAB loads that read their rows from the RAM, on a half-word offset across both half-banks */
void case_ecc_dab(case_t *c) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 1, DAB_ROW + 0x12u);
  line_const(p, SMG_K, 1, DAB_ROW + 0x82u);
  set_sysreg(p, SMG_SR_ECCCTL, CTL_ON);
  mark_pause(p, 1);

  smg_line1(p, smg_e_ldd(SMG_J, 8, SMG_RT_X, 0, 1, SMG_AM_OFF, 0));
  read_stat(p, 5, 6);
  slot1(p, smg_e_ldd(SMG_K, 8, SMG_RT_Y, 0, 1, SMG_AM_OFF, 0));
  fault_record(p);
  read_stat(p, 5, 6);
  mark(p, 2);
}

/* Review S1: the first DAB load keeps both rows and uses words 4 to 7 of the even row and 0 to 3
   of the odd one; the next takes words 4 to 7 of the odd row from the DAB, where the flips were
   before the fill. Then the same with the rows filled while EN was clear. */
void case_ecc_dab_flip(case_t *c) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 1, S1_ROW + 0x10u);
  line_const(p, SMG_J, 2, S1_ROW + 0x30u);
  line_const(p, SMG_K, 1, S1_COLD_ROW + 0x10u);
  line_const(p, SMG_K, 2, S1_COLD_ROW + 0x30u);
  set_sysreg(p, SMG_SR_ECCCTL, CTL_ON);
  mark_pause(p, 1);

  smg_line1(p, smg_e_ldd(SMG_J, 8, SMG_RT_X, 0, 1, SMG_AM_OFF, 0));
  smg_line1(p, smg_e_ldd(SMG_J, 2, SMG_RT_X, 8, 2, SMG_AM_OFF, 0));
  read_stat(p, 5, 6);
  slot1(p, smg_e_ldd(SMG_J, 4, SMG_RT_X, 12, 2, SMG_AM_OFF, 0));
  fault_record(p);
  read_stat(p, 5, 6);

  set_sysreg(p, SMG_SR_ECCCTL, CTL_OFF);
  smg_line1(p, smg_e_ldd(SMG_K, 8, SMG_RT_Y, 0, 1, SMG_AM_OFF, 0));
  set_sysreg(p, SMG_SR_ECCCTL, CTL_ON);
  smg_line1(p, smg_e_ldd(SMG_K, 2, SMG_RT_Y, 8, 2, SMG_AM_OFF, 0));
  slot1(p, smg_e_ldd(SMG_K, 4, SMG_RT_Y, 12, 2, SMG_AM_OFF, 0));
  fault_record(p);
  read_stat(p, 5, 6);
  mark(p, 2);
}

/* debug reads (mark 1) and debug writes (mark 2) while halted, then loads of the written words */
static void debug_case(case_t *c) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 1, DEBUG_ROW);
  set_sysreg(p, SMG_SR_ECCCTL, CTL_ON);
  mark(p, 1);
  pause(p, 400);
  read_stat(p, 5, 6);
  set_sysreg(p, SMG_SR_ECCSTAT, 6);
  mark(p, 2);
  pause(p, 400);
  smg_line1(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 0, 1, SMG_AM_OFF, 0));
  smg_line1(p, smg_e_ld(SMG_J, 8, SMG_RT_Y, 0, 1, SMG_AM_OFF, 16));
  read_stat(p, 5, 6);
  mark(p, 3);
}

void case_ecc_debug_read(case_t *c) { debug_case(c); }
void case_ecc_debug_write(case_t *c) { debug_case(c); }

/* EN set while the testbench drives DMA into bank 3; the model follows the DMA events */
void case_ecc_dma(case_t *c) {
  smg_prog_t *p = c->p;
  set_sysreg(p, SMG_SR_ECCCTL, CTL_ON);
  mark(p, 1);
  pause(p, 1500);
  read_stat(p, 5, 6);
  mark(p, 2);
}

/* EN changed every few lines while loads of flipped words and DMA run */
void case_ecc_en_toggle(case_t *c) {
  smg_prog_t *p = c->p;
  int end = smg_new_label(p);
  line_const(p, SMG_J, 1, TOGGLE_ROW);
  line_const(p, SMG_K, 1, TOGGLE_ROW + 0x40u);
  line_const(p, SMG_J, 3, CTL_ON);
  line_const(p, SMG_J, 4, CTL_OFF);
  set_sysreg(p, SMG_SR_ECCCTL, CTL_ON);
  mark_pause(p, 1);
  loop_begin(p, 0, 40, end);
  smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 0, 1, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 0, 1, SMG_AM_OFF, 0));
  smg_line1(p, smg_e_mts(SMG_SR_ECCCTL, 4));
  smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 8, 1, SMG_AM_OFF, 0), smg_e_ld(SMG_K, 8, SMG_RT_Y, 8, 1, SMG_AM_OFF, 0));
  smg_line1(p, smg_e_ldd(SMG_J, 4, SMG_RT_X, 16, 1, SMG_AM_OFF, 1));
  smg_line1(p, smg_e_mts(SMG_SR_ECCCTL, 3));
  smg_line1(p, smg_e_ldd(SMG_K, 4, SMG_RT_Y, 16, 1, SMG_AM_OFF, 1));
  smg_line1(p, smg_e_mfs(5, SMG_SR_ECCSTAT));
  smg_bind_last(p, end);
  read_stat(p, 5, 6);
  mark(p, 2);
}

/* The line right after a load that corrected a word reads ECCSTAT, reads ECCADDR, or clears CE; each
   load uses a row of its own, so that no repair of an earlier row meets its word. The testbench then
   reads and clears the flags through the debugger, and the last pair of loads has CE set by the
   first when the second reports, with the clear in the line after the second. */
void case_ecc_mfs_after_load(case_t *c) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 1, NEXT_ROW + 0x004u);
  line_const(p, SMG_J, 2, NEXT_ROW + 0x048u);
  line_const(p, SMG_J, 3, NEXT_ROW + 0x08Cu);
  line_const(p, SMG_J, 4, NEXT_ROW + 0x100u);
  line_const(p, SMG_J, 7, NEXT_ROW + 0x144u);
  line_const(p, SMG_J, 9, 2u);
  line_const(p, SMG_J, 10, 6u);
  set_sysreg(p, SMG_SR_ECCCTL, CTL_ON);
  mark_pause(p, 1);

  // ECCSTAT in the next line
  smg_line1(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 0, 1, SMG_AM_OFF, 0));
  smg_line1(p, smg_e_mfs(5, SMG_SR_ECCSTAT));
  smg_line1(p, smg_e_mfs(6, SMG_SR_ECCADDR));
  smg_line1(p, smg_e_mts(SMG_SR_ECCSTAT, 10));
  nops(p, 4);

  // ECCADDR in the next line
  smg_line1(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 1, 2, SMG_AM_OFF, 0));
  smg_line1(p, smg_e_mfs(6, SMG_SR_ECCADDR));
  smg_line1(p, smg_e_mfs(5, SMG_SR_ECCSTAT));
  smg_line1(p, smg_e_mts(SMG_SR_ECCSTAT, 10));
  nops(p, 4);

  // CE cleared in the next line, then both read
  smg_line1(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 2, 3, SMG_AM_OFF, 0));
  smg_line1(p, smg_e_mts(SMG_SR_ECCSTAT, 9));
  read_stat(p, 5, 6);
  mark(p, 2);
  pause(p, 400);
  read_stat(p, 5, 6);

  // ECCADDR keeps the first load's word: the second reports while CE is set
  smg_line1(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 3, 4, SMG_AM_OFF, 0));
  nops(p, 4);
  smg_line1(p, smg_e_ld(SMG_J, 1, SMG_RT_X, 4, 7, SMG_AM_OFF, 0));
  smg_line1(p, smg_e_mts(SMG_SR_ECCSTAT, 9));
  read_stat(p, 5, 6);
  mark(p, 3);
}

/* words of bank 0 and bank 2 that the sweep case reads through both DABs */
#define INIT_ROW_LO 0x000013C0u
#define INIT_ROW_HI 0x000213C0u
#define CTL_INIT 0x804u

static void poll_init_done(smg_prog_t *p) {
  int top = smg_new_label(p);
  smg_bind(p, top);
  smg_line1(p, smg_e_mfs(R_T0, SMG_SR_ECCSTAT));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_AND, R_T0, R_T0, 1));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_CMP, 0, R_T0, 0));
  smg_emit_br(p, SMG_C_JEQ, 1, top);
  smg_endl(p);
}

/* Both DABs hold a row when an INIT line commits, and the same two loads follow it zero to three
   lines later: they wait for the sweep of their half-bank and read zero, never the held row. */
void case_ecc_init_dab(case_t *c) {
  smg_prog_t *p = c->p;
  static const uint32_t rows[2] = {INIT_ROW_LO, INIT_ROW_HI};
  line_const(p, SMG_J, R_T2, CTL_INIT);
  for (int b = 0; b < 2; b++) {
    for (int gap = 0; gap < 4; gap++) {
      line_const(p, SMG_J, 3, rows[b]);
      line_const(p, SMG_J, 1, rows[b] + 0x02u);
      line_const(p, SMG_K, 1, rows[b] + 0x06u);
      smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 16, 16, 4, SMG_SZ_4));
      smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 20, 20, 8, SMG_SZ_4));
      smg_line1(p, smg_e_st(SMG_J, 8, SMG_RT_X, 16, 3, SMG_AM_OFF, 0));
      nops(p, 2);
      smg_line2(p, smg_e_ldd(SMG_J, 1, SMG_RT_X, 8, 1, SMG_AM_OFF, 0), smg_e_ldd(SMG_K, 2, SMG_RT_Y, 8, 1, SMG_AM_OFF, 0));
      alu_pair(p);
      smg_line1(p, smg_e_mts(SMG_SR_ECCCTL, R_T2));
      nops(p, gap);
      smg_line2(p, smg_e_ldd(SMG_J, 1, SMG_RT_X, 12, 1, SMG_AM_OFF, 0),
                smg_e_ldd(SMG_K, 2, SMG_RT_Y, 12, 1, SMG_AM_OFF, 0));
      smg_line1(p, smg_e_ldd(SMG_J, 1, SMG_RT_X, 13, 1, SMG_AM_OFF, 2));
      poll_init_done(p);
    }
  }

  /* a store to bank 3 in the INIT line, then loads of banks 0 and 2 at once: the sweep starts
     only once that store has drained, and the loads must still wait for it (the model leaves
     bank 3 unchecked) */
  line_const(p, SMG_J, 5, 0x00033000u);
  for (int b = 0; b < 2; b++) {
    for (int gap = 0; gap < 2; gap++) {
      line_const(p, SMG_J, 4, rows[b] + 0x40u);
      line_const(p, SMG_J, 1, rows[b] + 0x42u);
      line_const(p, SMG_K, 1, rows[b] + 0x62u);
      smg_line1(p, smg_e_st(SMG_J, 8, SMG_RT_X, 16, 4, SMG_AM_OFF, 0));
      nops(p, 2);
      smg_line1(p, smg_e_ldd(SMG_J, 4, SMG_RT_X, 8, 1, SMG_AM_OFF, 0));
      smg_line2(p, smg_e_st(SMG_J, 8, SMG_RT_X, 16, 5, SMG_AM_OFF, 0), smg_e_mts(SMG_SR_ECCCTL, R_T2));
      nops(p, gap);
      smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 24, 4, SMG_AM_OFF, 0), smg_e_ldd(SMG_K, 2, SMG_RT_Y, 12, 1, SMG_AM_OFF, 0));
      smg_line1(p, smg_e_ldd(SMG_J, 4, SMG_RT_Y, 24, 1, SMG_AM_OFF, 0));
      poll_init_done(p);
    }
  }
}
