#include "smg_cases.h"

/* The testbench flips bits by backdoor at marks 1 and 2 and tells the model. Each load reads a row
   of its own, so that no repair of an earlier row meets its word, and ECCSTAT is cleared after
   each, so that ECCADDR logs the next. */

/* the words each load reads, shared with smg_tb_cases_ecc_b4.sv */
#define QUARTER_CE 0x0000C000u
#define ZW_CE 0x0000C040u
#define QUARTER_LINE_CE 0x0000C080u
#define W_LINE_CE 0x0000C0C0u
#define DAB_CE 0x0000C100u
#define SPLIT_CE 0x0000C140u
#define QUARTER_UE 0x0000C400u
#define Z_UE 0x0000C440u
#define W_UE 0x0000C480u
#define DAB_UE 0x0000C4C0u
#define STORE_WORD 0x0000C800u

#define CTL_ON 0x801u
#define STAT_CLEAR 6u

/* J registers of the reads and the clear */
#define STAT 5
#define ADDR 6
#define CAUSE 7
#define FAULT_ADDR 8
#define CLEAR 10

static void pair1(smg_prog_t *p, uint32_t a, int fa) { smg_line_pair(p, 1, &a, &fa); }

static void pair2(smg_prog_t *p, uint32_t a, int fa, uint32_t b, int fb) {
  const uint32_t w[2] = {a, b};
  const int f[2] = {fa, fb};
  smg_line_pair(p, 2, w, f);
}

/* a line with the prefix in its own 16-byte slot, which the frame's handler skips when it faults */
static void pair_slot(smg_prog_t *p, int n, const uint32_t *w, const int *f) {
  smg_align16(p);
  uint32_t start = smg_here(p);
  smg_line_pair(p, n, w, f);
  smg_pad_to(p, start + 16u);
}

static void pause(smg_prog_t *p, int lines) {
  int end = smg_new_label(p);
  loop_begin(p, 1, lines, end);
  smg_line1(p, smg_e_nop());
  smg_bind_last(p, end);
}

static void read_and_clear(smg_prog_t *p) {
  smg_line1(p, smg_e_mfs(STAT, SMG_SR_ECCSTAT));
  smg_line1(p, smg_e_mfs(ADDR, SMG_SR_ECCADDR));
  smg_line1(p, smg_e_mts(SMG_SR_ECCSTAT, CLEAR));
}

static void fault_record(smg_prog_t *p) {
  smg_line1(p, smg_e_mfs(CAUSE, SMG_SR_ECAUSE));
  smg_line1(p, smg_e_mfs(FAULT_ADDR, SMG_SR_EADDR));
}

/* Corrected words on the quarter route and into pair 1 (mark 1), then uncorrectable ones (mark 2),
   each faulting with MEMERR. The store in the line of the third is dropped. */
void case_ecc_pair(case_t *c) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 1, QUARTER_CE);
  line_const(p, SMG_J, 2, ZW_CE);
  line_const(p, SMG_J, 3, QUARTER_LINE_CE);
  line_const(p, SMG_K, 1, W_LINE_CE);
  line_const(p, SMG_K, 2, DAB_CE);
  line_const(p, SMG_K, 3, SPLIT_CE);
  line_const(p, SMG_J, 4, QUARTER_UE);
  line_const(p, SMG_J, 9, Z_UE);
  line_const(p, SMG_J, 11, STORE_WORD);
  line_const(p, SMG_K, 4, W_UE);
  line_const(p, SMG_K, 5, DAB_UE);
  line_const(p, SMG_J, CLEAR, STAT_CLEAR);
  set_sysreg(p, SMG_SR_ECCCTL, CTL_ON);
  mark(p, 1);
  pause(p, 80);

  // quarter load of 8 words, a data bit of word 5 (Z)
  pair1(p, smg_e_ld(SMG_J, 8, SMG_RT_QUARTER, 40, 1, SMG_AM_OFF, 0), SMG_PF_BOTH);
  read_and_clear(p);

  // into Z alone, a check bit of word 2
  pair1(p, smg_e_ld(SMG_J, 4, SMG_RT_X, 44, 2, SMG_AM_OFF, 0), SMG_PF_ZW);
  read_and_clear(p);

  // one line: a quarter load on port 0 (word 3 on W) and a load into W on port 1, both corrected
  pair2(p, smg_e_ld(SMG_J, 4, SMG_RT_QUARTER, 48, 3, SMG_AM_OFF, 0), SMG_PF_BOTH,
        smg_e_ld(SMG_K, 2, SMG_RT_Y, 50, 1, SMG_AM_OFF, 0), SMG_PF_ZW);
  read_and_clear(p);

  // DAB quarter load on a half-word offset across both half-banks, the bad half on W
  pair1(p, smg_e_ldd(SMG_K, 8, SMG_RT_QUARTER, 52, 2, SMG_AM_OFF, 1), SMG_PF_BOTH);
  read_and_clear(p);

  // split into both pairs, the bad word on Y and W
  pair1(p, smg_e_ld(SMG_K, 8, SMG_RT_SPLIT, 56, 3, SMG_AM_OFF, 0), SMG_PF_BOTH);
  read_and_clear(p);
  mark(p, 2);
  pause(p, 80);

  // quarter load with two data bits of word 3 (W)
  {
    const uint32_t w[1] = {smg_e_ld(SMG_J, 4, SMG_RT_QUARTER, 40, 4, SMG_AM_OFF, 0)};
    const int f[1] = {SMG_PF_BOTH};
    pair_slot(p, 1, w, f);
  }
  fault_record(p);
  read_and_clear(p);

  // into Z, a CE in word 1 and a UE of a data and a check bit in word 5
  {
    const uint32_t w[1] = {smg_e_ld(SMG_J, 8, SMG_RT_X, 40, 9, SMG_AM_OFF, 0)};
    const int f[1] = {SMG_PF_ZW};
    pair_slot(p, 1, w, f);
  }
  fault_record(p);
  read_and_clear(p);

  // a store from Z beside a load into W whose word has two check bits flipped
  {
    const uint32_t w[2] = {smg_e_st(SMG_J, 4, SMG_RT_X, 44, 11, SMG_AM_OFF, 0),
                           smg_e_ld(SMG_K, 2, SMG_RT_Y, 60, 4, SMG_AM_OFF, 0)};
    const int f[2] = {SMG_PF_ZW, SMG_PF_ZW};
    pair_slot(p, 2, w, f);
  }
  fault_record(p);
  read_and_clear(p);

  // DAB quarter load, the UE word on X and a CE word on Y and Z
  {
    const uint32_t w[1] = {smg_e_ldd(SMG_K, 8, SMG_RT_QUARTER, 52, 5, SMG_AM_OFF, 1)};
    const int f[1] = {SMG_PF_BOTH};
    pair_slot(p, 1, w, f);
  }
  fault_record(p);
  read_and_clear(p);

  // the words the dropped store would have written
  smg_line1(p, smg_e_ld(SMG_J, 4, SMG_RT_Y, 60, 11, SMG_AM_OFF, 0));
  mark(p, 3);
}
