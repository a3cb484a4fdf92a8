#include <string.h>

#include "../../model/kernels/kernels_b4.h"
#include "smg_cases.h"

#define RESULT_EQUAL 1

/* J registers of the timed sequences */
#define T0 10
#define T1 11
#define DIFF 12
#define DIFF_X 13

/* quarter loads: words in memory, pointer, destination and consumer registers */
#define QUARTER_DATA 0x00002800u
#define QUARTER_PTR 5
#define QUARTER_REG 36
#define QUARTER_USE 38

/* data words the testbench reads: exceptions the case must raise, the PC of the line it stops
   on, and the word the debugger writes to let the program go on */
#define CASE_EXCEPTIONS 0x00000C00u
#define CASE_BREAK_PC 0x00000C04u
#define CASE_GO 0x00000C08u

static void pline1(smg_prog_t *p, uint32_t a, int fa) { smg_line_pair(p, 1, &a, &fa); }

static void pline2(smg_prog_t *p, uint32_t a, int fa, uint32_t b, int fb) {
  const uint32_t w[2] = {a, b};
  const int f[2] = {fa, fb};
  smg_line_pair(p, 2, w, f);
}

/* register reg of block b (0 X, 1 Y, 2 Z, 3 W) */
static void bset(smg_prog_t *p, int b, int reg, uint32_t v) {
  pline2(p, smg_e_immx(v >> 12), 0, smg_e_movi(1 + (b & 1), reg, (int)(v & 0xFFFu), 0), b >= 2 ? SMG_PF_ZW : SMG_PF_XY);
}

/* every register of Z and W, as the frame's setup does for X and Y */
static void init_zw(smg_prog_t *p) {
  for (int r = 0; r < 64; r += 4) pline1(p, smg_e_movi(SMG_BLK_XY, r, r + 101, SMG_SZ_4), SMG_PF_ZW);
}

static void b4_result(smg_prog_t *p, uint32_t want, int measured) {
  line_const(p, SMG_J, R_T0, RESULT_EQUAL);
  line_const(p, SMG_J, R_T1, want);
  store_j(p, R_T0, R_RES_PTR, 4);
  store_j(p, R_T1, R_RES_PTR, 4);
  store_j(p, measured, R_RES_PTR, 4);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_RES_COUNT, R_RES_COUNT, 1));
}

/* the program waits here until the debugger writes a word other than 0 to CASE_GO */
static void wait_for_debugger(case_t *c) {
  smg_prog_t *p = c->p;
  smg_wr32(c->img, CASE_GO, 0);
  line_const(p, SMG_J, 14, CASE_GO);
  smg_align16(p);
  uint32_t top = smg_here(p);
  smg_line1(p, smg_e_ld(SMG_J, 1, SMG_RT_J, 15, 14, SMG_AM_OFF, 0));
  nops(p, 3);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_CMP, 0, 15, 0));
  smg_line1(p, smg_e_br(SMG_C_JEQ, 0, (int32_t)(top - smg_here(p)) / 4));
}

/* a line in its own 16-byte slot, where the frame's handler resumes after a fault */
static void slot_line(smg_prog_t *p, int n, const uint32_t *w) {
  smg_align16(p);
  uint32_t start = smg_here(p);
  smg_line(p, n, w);
  smg_pad_to(p, start + 16u);
}

static void compute_classes(case_t *c) {
  smg_prog_t *p = c->p;
  for (int pf = 0; pf < 3; pf++) {
    for (int blk = 1; blk <= 3; blk++) {
      pline1(p, smg_e_alu(blk, SMG_ADD_W, 40, 1, 2, SMG_SZ_1), pf);
      pline1(p, smg_e_shfi(blk, SMG_SHLI_W, 41, 3, 2, SMG_SZ_1), pf);
      pline1(p, smg_e_mac(blk, SMG_MPY_SS, 0, 4, 5, SMG_SZ_1), pf);
      pline1(p, smg_e_mac(blk, SMG_MAC_SS, 0, 6, 7, SMG_SZ_1), pf);
      pline1(p, smg_e_mac(blk, SMG_EXTS_W, 42, 0, 0, SMG_SZ_2), pf);
      if (c->fpu_en) {
        pline1(p, smg_e_mac(blk, SMG_FADD, 43, 8, 9, SMG_SZ_1), pf);
        pline1(p, smg_e_hfp(blk, SMG_FMUL_HF, 44, 10, 11, SMG_SZ_1), pf);
      }
      pline1(p, smg_e_alu(blk, SMG_MOVXY, 45, 12, 0, SMG_SZ_1), pf);
      pline1(p, smg_e_alu(blk, SMG_MOVP, 46, 13, 0, SMG_SZ_1), pf);
    }
  }

  // one operation of a unit on each pair in one line
  pline2(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 47, 1, 2, SMG_SZ_1), SMG_PF_XY, smg_e_alu(SMG_BLK_X, SMG_SUB_W, 47, 1, 2, SMG_SZ_1),
         SMG_PF_ZW);
  pline2(p, smg_e_alu(SMG_BLK_XY, SMG_AND, 48, 2, 4, SMG_SZ_2), SMG_PF_XY, smg_e_alu(SMG_BLK_XY, SMG_OR, 48, 2, 4, SMG_SZ_2),
         SMG_PF_ZW);
  pline2(p, smg_e_shfi(SMG_BLK_XY, SMG_SHRI_W, 50, 5, 3, SMG_SZ_1), SMG_PF_ZW,
         smg_e_shfi(SMG_BLK_Y, SMG_SARI_W, 50, 6, 1, SMG_SZ_1), SMG_PF_XY);
  pline2(p, smg_e_mac(SMG_BLK_XY, SMG_MPY_SS, 2, 8, 9, SMG_SZ_1), SMG_PF_XY,
         smg_e_mac(SMG_BLK_XY, SMG_MPY_UU, 2, 10, 11, SMG_SZ_1), SMG_PF_ZW);

  // exchanges in one line: X with Y and Z with W, then the pairs, then quads of the pairs
  pline1(p, smg_e_alu(SMG_BLK_XY, SMG_MOVXY, 51, 51, 0, SMG_SZ_1), SMG_PF_BOTH);
  pline1(p, smg_e_alu(SMG_BLK_XY, SMG_MOVP, 52, 52, 0, SMG_SZ_1), SMG_PF_BOTH);
  pline1(p, smg_e_alu(SMG_BLK_XY, SMG_MOVP, 56, 56, 0, SMG_SZ_4), SMG_PF_BOTH);
  pline2(p, smg_e_alu(SMG_BLK_XY, SMG_MOVP, 60, 60, 0, SMG_SZ_2), SMG_PF_XY, smg_e_alu(SMG_BLK_XY, SMG_MOVXY, 60, 62, 0, SMG_SZ_2),
         SMG_PF_ZW);
  smg_line1(p, smg_e_alu(SMG_BLK_Y, SMG_MOVP, 53, 14, 0, SMG_SZ_1));
}

static void memory_routes(case_t *c) {
  smg_prog_t *p = c->p;
  line_const(p, SMG_J, 0, 0x2000u);
  line_const(p, SMG_K, 0, 0x2400u);
  line_const(p, SMG_J, 1, 0x2800u);
  line_const(p, SMG_K, 1, 0x2C00u);
  for (int pf = 0; pf < 3; pf++) {
    pline1(p, smg_e_ld(SMG_J, 4, SMG_RT_X, 16, 0, SMG_AM_OFF, 4 * pf), pf);
    pline1(p, smg_e_ld(SMG_K, 2, SMG_RT_Y, 18, 0, SMG_AM_OFF, 2 * (1 + pf)), pf);
    pline1(p, smg_e_ld(SMG_J, 8, SMG_RT_SPLIT, 20, 0, SMG_AM_OFF, 2 * (4 + pf)), pf);
    pline1(p, smg_e_ld(SMG_K, 1, SMG_RT_BCAST, 28, 0, SMG_AM_OFF, 2 * (3 + pf)), pf);
    pline1(p, smg_e_ld(SMG_J, 2, SMG_RT_SPLIT, 30, 0, SMG_AM_OFF, 2 * pf), pf);
    pline1(p, smg_e_ldd(SMG_J, 8, SMG_RT_SPLIT, 32, 0, SMG_AM_OFF, 1 + 2 * pf), pf);
    pline1(p, smg_e_ldd(SMG_K, 4, SMG_RT_X, 36, 0, SMG_AM_OFF, 3 + pf), pf);
    pline1(p, smg_e_ldd(SMG_K, 8, SMG_RT_BCAST, 40, 0, SMG_AM_OFF, 5 + pf), pf);
  }

  // the quarter route, plain and through the alignment buffer
  pline1(p, smg_e_ld(SMG_J, 8, SMG_RT_QUARTER, 48, 0, SMG_AM_OFF, 16), SMG_PF_BOTH);
  pline1(p, smg_e_ld(SMG_K, 4, SMG_RT_QUARTER, 50, 0, SMG_AM_POST, 8), SMG_PF_BOTH);
  pline1(p, smg_e_ldd(SMG_J, 8, SMG_RT_QUARTER, 52, 0, SMG_AM_OFF, 7), SMG_PF_BOTH);
  pline1(p, smg_e_ldd(SMG_K, 4, SMG_RT_QUARTER, 54, 0, SMG_AM_OFF, 1), SMG_PF_BOTH);

  // two loads of one line into the two pairs, and into one block from both ports
  pline2(p, smg_e_ld(SMG_J, 4, SMG_RT_X, 56, 0, SMG_AM_OFF, 0), SMG_PF_XY, smg_e_ld(SMG_K, 4, SMG_RT_Y, 56, 0, SMG_AM_OFF, 0),
         SMG_PF_ZW);
  pline2(p, smg_e_ld(SMG_J, 2, SMG_RT_X, 60, 0, SMG_AM_OFF, 0), SMG_PF_ZW, smg_e_ld(SMG_K, 2, SMG_RT_X, 62, 0, SMG_AM_OFF, 0),
         SMG_PF_ZW);

  // stores from each pair, and one from each pair in one line
  for (int pf = 0; pf < 2; pf++) {
    pline1(p, smg_e_st(SMG_J, 4, SMG_RT_X, 16, 1, SMG_AM_POST, 8), pf);
    pline1(p, smg_e_st(SMG_K, 2, SMG_RT_Y, 18, 1, SMG_AM_POST, 4), pf);
    pline1(p, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, 20, 1, SMG_AM_POST, 16), pf);
    pline1(p, smg_e_st(SMG_K, 1, SMG_RT_X, 28, 1, SMG_AM_POST, 2), pf);
  }
  pline2(p, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, 32, 1, SMG_AM_POST, 16), SMG_PF_XY, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, 32, 1, SMG_AM_POST, 16),
         SMG_PF_ZW);
}

/* branches on each flag of ZF and WF, both ways, after compares that set and clear it */
static void zw_branches(case_t *c) {
  smg_prog_t *p = c->p;
  const uint32_t zw[3][4] = {{5, 6, 7, 7}, {7, 7, 9, 3}, {0x7FC00000u, 0x3F800000u, 0x3F800000u, 0x3F800000u}};
  line_const(p, SMG_J, 6, 0);
  for (int set = 0; set < (c->fpu_en ? 3 : 2); set++) {
    bset(p, 2, 54, zw[set][0]);
    bset(p, 2, 55, zw[set][1]);
    bset(p, 3, 54, zw[set][2]);
    bset(p, 3, 55, zw[set][3]);
    nops(p, 2);
    if (set < 2)
      pline1(p, smg_e_alu(SMG_BLK_XY, SMG_CMP_W, 0, 54, 55, SMG_SZ_1), SMG_PF_ZW);
    else
      pline1(p, smg_e_mac(SMG_BLK_XY, SMG_FCMP, 0, 54, 55, SMG_SZ_1), SMG_PF_ZW);
    smg_line1(p, smg_e_mfs(7, SMG_SR_FLAGS));
    for (int cond = SMG_C_ZEQ; cond <= SMG_C_WUN; cond++) {
      for (int inv = 0; inv < 2; inv++) {
        int skip = smg_new_label(p);
        smg_emit(p, smg_e_pair(SMG_PF_ZW, 0, 0));
        smg_emit_br(p, cond, inv, skip);
        smg_endl(p);
        smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, 6, 6, 1 + cond));
        smg_bind(p, skip);
      }
    }
    smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, 6, 2, SMG_AM_POST, 2));
    smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, 7, 2, SMG_AM_POST, 2));
  }
}

/* one line raises a counter by the peak of the four-block build */
static void counter_peaks(case_t *c) {
  smg_prog_t *p = c->p;
  struct {
    int sysreg;
    uint32_t line;
    uint32_t rise;
    int fp;
  } peaks[] = {
      {SMG_SR_FMA_OPS, smg_e_mac(SMG_BLK_XY, SMG_FMA, 24, 16, 20, SMG_SZ_4), 16, 1},
      {SMG_SR_MAC_OPS, smg_e_mac(SMG_BLK_XY, SMG_MAC_SS, 0, 16, 20, SMG_SZ_4), 32, 0},
      {SMG_SR_MAC_OPS, smg_e_mac(SMG_BLK_XY, SMG_CMAC, 0, 16, 20, SMG_SZ_2), 32, 0},
      {SMG_SR_HFMA_OPS, smg_e_hfp(SMG_BLK_XY, SMG_FMA_HF, 24, 16, 20, SMG_SZ_4), 32, 1},
  };
  for (size_t i = 0; i < sizeof(peaks) / sizeof(peaks[0]); i++) {
    if (peaks[i].fp && !c->fpu_en) continue;
    smg_line1(p, smg_e_mfs(T0, peaks[i].sysreg));
    pline1(p, peaks[i].line, SMG_PF_BOTH);
    smg_line1(p, smg_e_mfs(T1, peaks[i].sysreg));
    smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, DIFF, T1, T0));
    b4_result(p, peaks[i].rise, DIFF);
  }
}

void case_pair_blocks(case_t *c) {
  smg_prog_t *p = c->p;
  smg_wr32(c->img, CASE_EXCEPTIONS, 0);
  init_zw(p);
  line_const(p, SMG_J, 2, 0x2F00u);
  pline1(p, smg_e_mac(SMG_BLK_XY, SMG_MPY_SS, 0, 4, 8, SMG_SZ_4), SMG_PF_BOTH);
  smg_line1(p, smg_e_mfs(8, SMG_SR_CORE_ID));
  smg_line1(p, smg_e_mfs(9, SMG_SR_FLAGS));
  compute_classes(c);
  memory_routes(c);
  zw_branches(c);
  counter_peaks(c);

  // a lone prefix, and the prefix beside a sequencer and an address unit instruction
  smg_line1(p, smg_e_pair(0, 0, 0));
  pline2(p, smg_e_mfs(8, SMG_SR_INSTRS), 0, smg_e_agui(SMG_K, SMG_A_MOV, 9, 0, 77), 0);
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, 8, 2, SMG_AM_POST, 2));
}

#define ST_MARK smg_e_st(SMG_K, 1, SMG_RT_X, 1, 20, SMG_AM_OFF, 0)
#define ALU_40 smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 1, 1, 0)
#define SHF_41 smg_e_shfi(SMG_BLK_X, SMG_SHLI_W, 41, 1, 1, 0)
#define PAIR0 smg_e_pair(0, 0, 0)

/* every rule of the pair prefix broken once, each line also storing */
void case_pair_illegal(case_t *c) {
  smg_prog_t *p = c->p;
  const struct {
    uint32_t w[4];
    int n;
  } lines[] = {
      {{ALU_40, PAIR0, ST_MARK}, 3},
      {{ALU_40, SHF_41, ST_MARK, PAIR0}, 4},
      {{ST_MARK, ALU_40, PAIR0}, 3},
      {{PAIR0, PAIR0, ST_MARK}, 3},
      {{PAIR0 | 1u << 6, ST_MARK}, 2},
      {{PAIR0 | 1u << 15, ST_MARK}, 2},
      {{PAIR0 | 1u << 23, ST_MARK}, 2},
      {{PAIR0 | 3u, ALU_40, ST_MARK}, 3},
      {{PAIR0 | 3u << 2, ALU_40, ST_MARK}, 3},
      {{PAIR0 | 3u << 4, ALU_40, SHF_41, ST_MARK}, 4},
      {{PAIR0 | 1u << 4, ALU_40, ST_MARK}, 3},
      {{PAIR0 | 2u << 2, ALU_40}, 2},
      {{PAIR0 | 2u}, 1},
      {{PAIR0 | 2u, smg_e_st(SMG_K, 1, SMG_RT_X, 1, 20, SMG_AM_OFF, 0)}, 2},
      {{PAIR0 | 2u, smg_e_st(SMG_K, 2, SMG_RT_SPLIT, 0, 20, SMG_AM_OFF, 0)}, 2},
      {{PAIR0 | 2u, smg_e_st(SMG_K, 1, SMG_RT_Y, 1, 20, SMG_AM_OFF, 0)}, 2},
      {{PAIR0 | 2u << 2, ST_MARK, smg_e_br(SMG_C_XEQ, 0, 4)}, 3},
      {{PAIR0 | 2u << 2, ST_MARK, smg_e_br(SMG_C_WUN, 1, 4)}, 3},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_br(SMG_C_JEQ, 0, 4)}, 3},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_br(SMG_C_KLE, 1, 4)}, 3},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_br(SMG_C_ALWAYS, 0, 4)}, 3},
      {{PAIR0, ST_MARK, smg_e_ld(SMG_J, 4, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 3},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_ld(SMG_J, 8, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 3},
      {{ST_MARK, smg_e_ld(SMG_J, 4, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 2},
      {{PAIR0 | 2u << 2, ST_MARK, smg_e_ld(SMG_J, 2, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 3},
      {{PAIR0 | 2u << 2, ST_MARK, smg_e_ld(SMG_J, 1, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 3},
      {{PAIR0 | 2u << 2, ST_MARK, smg_e_st(SMG_J, 4, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 3},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_ld(SMG_J, 1, SMG_RT_J, 24, 0, SMG_AM_OFF, 0)}, 3},
      {{PAIR0 | 2u << 2, ST_MARK, smg_e_ld(SMG_J, 1, SMG_RT_K, 24, 0, SMG_AM_OFF, 0)}, 3},
      {{PAIR0 | 2u, smg_e_st(SMG_K, 1, SMG_RT_K, 3, 20, SMG_AM_OFF, 0)}, 2},
      {{PAIR0 | 1u, smg_e_st(SMG_J, 1, SMG_RT_J, 3, 0, SMG_AM_OFF, 0)}, 2},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_agui(SMG_J, SMG_A_ADD, 24, 24, 1)}, 3},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_immx(0), smg_e_agui(SMG_J, SMG_A_MOV, 24, 0, 1)}, 4},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_nop()}, 3},
      {{PAIR0 | 2u << 2, ST_MARK, smg_e_mfs(24, SMG_SR_FLAGS)}, 3},
      {{PAIR0 | 1u << 2, ST_MARK, smg_e_trap(3)}, 3},
      {{PAIR0 | 2u | 1u << 2, ALU_40, smg_e_alu(SMG_BLK_X, SMG_SUB_W, 42, 1, 1, 0), ST_MARK}, 4},
      {{PAIR0 | 2u | 2u << 2, smg_e_mac(SMG_BLK_XY, SMG_MPY_SS, 0, 1, 1, 0), smg_e_mac(SMG_BLK_Y, SMG_MPY_SS, 2, 1, 1, 0),
        ST_MARK},
       4},
      {{PAIR0 | 1u | 1u << 2, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 42, 1, 1, 0), smg_e_ld(SMG_J, 1, SMG_RT_X, 42, 0, SMG_AM_OFF, 0),
        ST_MARK},
       4},
      {{PAIR0 | 1u | 1u << 2, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 42, 1, 1, 0), smg_e_mac(SMG_BLK_X, SMG_EXTS_W, 42, 0, 0, 0),
        ST_MARK},
       4},
      {{PAIR0 | 2u | 1u << 2, smg_e_alu(SMG_BLK_XY, SMG_CMP_W, 0, 1, 1, 0), smg_e_mac(SMG_BLK_X, SMG_FCMP, 0, 1, 1, 0), ST_MARK},
       4},
      {{PAIR0 | 1u, smg_e_alu(SMG_BLK_X, SMG_MOVP, 40, 1, 0, 3), ST_MARK}, 3},
      {{PAIR0 | 1u, smg_e_alu(SMG_BLK_XY, SMG_MOVP, 41, 2, 0, SMG_SZ_2), ST_MARK}, 3},
  };
  int n = (int)(sizeof(lines) / sizeof(lines[0]));
  smg_wr32(c->img, 0x3000u, 0x55u);
  smg_wr32(c->img, CASE_EXCEPTIONS, (uint32_t)n);
  init_zw(p);
  line_const(p, SMG_J, 0, 0x2000u);
  line_const(p, SMG_K, 20, 0x3000u);
  for (int i = 0; i < n; i++) slot_line(p, lines[i].n, lines[i].w);

  // the registers the lines would have written, unchanged
  smg_line1(p, smg_e_mfs(8, SMG_SR_FLAGS));
  pline2(p, smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 43, 40, 41, SMG_SZ_1), SMG_PF_BOTH, smg_e_st(SMG_J, 1, SMG_RT_J, 8, 0, SMG_AM_OFF, 4), 0);
  pline1(p, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, 40, 0, SMG_AM_OFF, 16), SMG_PF_ZW);
}

/* the two-block build refuses the prefix, MOVP and the quarter route; the testbench then tries
   REGSEL files 8 to 15 */
void case_pair_two_block(case_t *c) {
  smg_prog_t *p = c->p;
  const struct {
    uint32_t w[4];
    int n;
  } lines[] = {
      {{PAIR0}, 1},
      {{PAIR0, ST_MARK}, 2},
      {{PAIR0 | 1u, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 40, 1, 1, 0)}, 2},
      {{PAIR0 | 2u | 2u << 2, ALU_40, ST_MARK}, 3},
      {{ALU_40, PAIR0}, 2},
      {{ST_MARK, smg_e_alu(SMG_BLK_X, SMG_MOVP, 40, 1, 0, 0)}, 2},
      {{ST_MARK, smg_e_alu(SMG_BLK_XY, SMG_MOVP, 40, 4, 0, SMG_SZ_4)}, 2},
      {{ST_MARK, smg_e_ld(SMG_J, 4, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 2},
      {{ST_MARK, smg_e_ld(SMG_J, 8, SMG_RT_QUARTER, 12, 0, SMG_AM_OFF, 0)}, 2},
      {{ST_MARK, smg_e_ldd(SMG_K, 8, SMG_RT_QUARTER, 16, 20, SMG_AM_POST, 3)}, 2},
  };
  int n = (int)(sizeof(lines) / sizeof(lines[0]));
  smg_wr32(c->img, 0x3000u, 0x55u);
  smg_wr32(c->img, CASE_EXCEPTIONS, (uint32_t)n);
  line_const(p, SMG_J, 0, 0x2000u);
  line_const(p, SMG_K, 20, 0x3000u);
  smg_line1(p, smg_e_mfs(8, SMG_SR_CORE_ID));
  for (int i = 0; i < n; i++) slot_line(p, lines[i].n, lines[i].w);
  smg_line1(p, smg_e_alu(SMG_BLK_X, SMG_CMP_W, 0, 1, 2, SMG_SZ_1));
  smg_line1(p, smg_e_mfs(9, SMG_SR_FLAGS));
  store_j(p, 8, R_RES_PTR, 4);
  store_j(p, 9, R_RES_PTR, 4);
  mark(p, 1);
  wait_for_debugger(c);
  smg_line1(p, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, 0, 0, SMG_AM_OFF, 16));
}

/* one timed sequence: producer, k lines between, consumer; the cycles from the first read of
   CYCLE_LO to the second are the lines plus the wait that the delay table gives */
static void timed(smg_prog_t *p, const uint32_t *prod, int prod_pf, const uint32_t *cons, int cons_pf, int k, int diff_reg) {
  nops(p, 6);
  smg_line1(p, smg_e_mfs(T0, SMG_SR_CYCLE_LO));
  if (prod_pf)
    pline1(p, *prod, prod_pf);
  else
    smg_line1(p, *prod);
  nops(p, k);
  if (cons_pf)
    pline1(p, *cons, cons_pf);
  else
    smg_line1(p, *cons);
  smg_line1(p, smg_e_mfs(T1, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, diff_reg, T1, T0));
}

/* the same dependence on Z or W and on X or Y at distances 1 to 5: both take the cycles of the
   delay table, and so each other's */
static void dep_pair(smg_prog_t *p, int delay, uint32_t prod, uint32_t cons, int zw_pf) {
  int branch = (cons >> 24 & 0x7Fu) == SMG_S_BR;
  uint32_t cons_zw = branch ? (cons & ~0x7FFFFu) | (zw_pf ? 2u : 1u) : cons;
  uint32_t cons_x = branch ? (cons & ~0x7FFFFu) | 1u : cons;
  for (int k = 0; k <= 4; k++) {
    int stall = delay - 1 - k;
    uint32_t want = (uint32_t)(k + 3 + (stall > 0 ? stall : 0));
    timed(p, &prod, zw_pf, &cons_zw, zw_pf, k, DIFF);
    timed(p, &prod, 0, &cons_x, 0, k, DIFF_X);
    b4_result(p, want, DIFF);
    b4_result(p, want, DIFF_X);
  }
}

/* ADD.W on block b (0 X, 1 Y, 2 Z, 3 W) and its pair field, 0 for a plain line on X or Y */
static uint32_t block_add(int b, int rd, int rs1) {
  return smg_e_alu(b & 1 ? SMG_BLK_Y : SMG_BLK_X, SMG_ADD_W, rd, rs1, 3, SMG_SZ_1);
}

static int block_pair(int b) { return b >= 2 ? SMG_PF_ZW : 0; }

/* quarter loads of 4 and 8 words, plain and DAB, each read on X, Y, Z and W at distances 1 to 5.
   The destination is given a new value before every load, so a consumer that reads it early
   sees a value that the model does not. */
static void quarter_deps(smg_prog_t *p, uint32_t *preset) {
  for (int dab = 0; dab < 2; dab++) {
    for (int words = 4; words <= 8; words += 4) {
      int offset = 2 * words + dab;
      uint32_t load = dab ? smg_e_ldd(SMG_J, words, SMG_RT_QUARTER, QUARTER_REG, QUARTER_PTR, SMG_AM_OFF, offset)
                          : smg_e_ld(SMG_J, words, SMG_RT_QUARTER, QUARTER_REG, QUARTER_PTR, SMG_AM_OFF, offset);
      for (int b = 0; b < 4; b++) {
        uint32_t use = block_add(b, QUARTER_USE, QUARTER_REG + words / 8);
        for (int k = 0; k <= 4; k++) {
          int stall = 2 - k;
          pline1(p, smg_e_movi(SMG_BLK_XY, QUARTER_REG, (int)(*preset)++, SMG_SZ_2), SMG_PF_BOTH);
          timed(p, &load, SMG_PF_BOTH, &use, block_pair(b), k, DIFF);
          b4_result(p, (uint32_t)(k + 3 + (stall > 0 ? stall : 0)), DIFF);
        }
      }
    }
  }
}

/* a quarter load whose word on block b is written again by an ALU operation in the next line,
   then read on all four blocks. The ALU line waits for nothing, and the reads wait one line for
   the ALU result on b and for the load on the other three. */
static void quarter_overwrite(smg_prog_t *p, uint32_t *preset) {
  uint32_t load = smg_e_ld(SMG_J, 4, SMG_RT_QUARTER, QUARTER_REG, QUARTER_PTR, SMG_AM_OFF, 0);
  uint32_t use = smg_e_alu(SMG_BLK_XY, SMG_ADD_W, QUARTER_USE, QUARTER_REG, 3, SMG_SZ_1);
  for (int b = 0; b < 4; b++) {
    uint32_t over = smg_e_alu(b & 1 ? SMG_BLK_Y : SMG_BLK_X, SMG_SUB_W, QUARTER_REG, 1, 3, SMG_SZ_1);
    pline1(p, smg_e_movi(SMG_BLK_XY, QUARTER_REG, (int)(*preset)++, SMG_SZ_2), SMG_PF_BOTH);
    nops(p, 6);
    smg_line1(p, smg_e_mfs(T0, SMG_SR_CYCLE_LO));
    pline1(p, load, SMG_PF_BOTH);
    if (block_pair(b))
      pline1(p, over, block_pair(b));
    else
      smg_line1(p, over);
    pline1(p, use, SMG_PF_BOTH);
    smg_line1(p, smg_e_mfs(T1, SMG_SR_CYCLE_LO));
    smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, DIFF, T1, T0));
    b4_result(p, 5, DIFF);
  }
}

void case_pair_scoreboard(case_t *c) {
  smg_prog_t *p = c->p;
  smg_wr32(c->img, CASE_EXCEPTIONS, 0);
  init_zw(p);
  line_const(p, SMG_J, 3, 0x2000u);
  smg_line1(p, smg_e_mac(SMG_BLK_XY, SMG_ACCWR, 0, 2, 3, SMG_SZ_1));
  pline1(p, smg_e_mac(SMG_BLK_XY, SMG_ACCWR, 0, 2, 3, SMG_SZ_1), SMG_PF_ZW);

  // accumulating MAC lines on all four blocks, one a cycle
  for (int form = 0; form < 2; form++) {
    int lines = 16;
    nops(p, 6);
    smg_line1(p, smg_e_mfs(T0, SMG_SR_CYCLE_LO));
    for (int i = 0; i < lines; i++) {
      int op = form == 0 ? SMG_MAC_SS : i % 2 ? SMG_MACH_SS : SMG_MACL_SS;
      if (i == 0) op = form == 0 ? SMG_MPY_SS : SMG_MPYL_SS;
      pline1(p, smg_e_mac(SMG_BLK_XY, op, 0, 4 * (i % 8), form == 0 ? 32 + 4 * (i % 8) : 32 + i % 8, SMG_SZ_4), SMG_PF_BOTH);
    }
    smg_line1(p, smg_e_mfs(T1, SMG_SR_CYCLE_LO));
    smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, DIFF, T1, T0));
    b4_result(p, (uint32_t)(lines + 1), DIFF);
  }

  // an accumulator read right after the MAC line that writes it
  nops(p, 6);
  smg_line1(p, smg_e_mfs(T0, SMG_SR_CYCLE_LO));
  pline1(p, smg_e_mac(SMG_BLK_XY, SMG_MAC_SS, 0, 4, 8, SMG_SZ_4), SMG_PF_BOTH);
  pline1(p, smg_e_mac(SMG_BLK_XY, SMG_EXTR_H, 40, 0, 0, SMG_SZ_4), SMG_PF_BOTH);
  smg_line1(p, smg_e_mfs(T1, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, DIFF, T1, T0));
  b4_result(p, 3, DIFF);

  // compares into ZF and WF, then a branch on the flag, not taken
  dep_pair(p, 2, smg_e_alu(SMG_BLK_X, SMG_CMP_W, 0, 1, 2, SMG_SZ_1), smg_e_br(SMG_C_XEQ, 0, 1), SMG_PF_ZW);
  dep_pair(p, 2, smg_e_alu(SMG_BLK_Y, SMG_CMP_W, 0, 1, 2, SMG_SZ_1), smg_e_br(SMG_C_YLT, 1, 1), SMG_PF_ZW);
  if (c->fpu_en) dep_pair(p, 4, smg_e_mac(SMG_BLK_Y, SMG_FCMP, 0, 1, 2, SMG_SZ_1), smg_e_br(SMG_C_YUN, 0, 1), SMG_PF_ZW);

  // ALU, shifter, load, MAC and FP results into Z or W, then their consumers
  dep_pair(p, 2, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 1, 2, 3, SMG_SZ_1), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 4, 1, 3, SMG_SZ_1), SMG_PF_ZW);
  dep_pair(p, 2, smg_e_shfi(SMG_BLK_Y, SMG_SHLI_W, 5, 2, 1, SMG_SZ_1), smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 6, 5, 3, SMG_SZ_1),
           SMG_PF_ZW);
  dep_pair(p, 2, smg_e_alu(SMG_BLK_X, SMG_MOVP, 7, 9, 0, SMG_SZ_1), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 8, 7, 3, SMG_SZ_1),
           SMG_PF_ZW);
  dep_pair(p, 3, smg_e_ld(SMG_J, 1, SMG_RT_X, 7, 3, SMG_AM_OFF, 0), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 8, 7, 3, SMG_SZ_1),
           SMG_PF_ZW);
  dep_pair(p, 3, smg_e_ld(SMG_J, 2, SMG_RT_Y, 10, 3, SMG_AM_OFF, 2), smg_e_alu(SMG_BLK_Y, SMG_SUB_W, 12, 11, 3, SMG_SZ_1),
           SMG_PF_ZW);
  dep_pair(p, 4, smg_e_mac(SMG_BLK_X, SMG_EXTS_W, 9, 0, 0, SMG_SZ_1), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 10, 9, 3, SMG_SZ_1),
           SMG_PF_ZW);
  if (c->fpu_en)
    dep_pair(p, 4, smg_e_mac(SMG_BLK_Y, SMG_FADD, 11, 2, 3, SMG_SZ_1), smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 12, 11, 3, SMG_SZ_1),
             SMG_PF_ZW);

  // quarter loads and their consumers on every block
  uint32_t preset = 0x400u;
  for (uint32_t i = 0; i < 24; i++) smg_wr32(c->img, QUARTER_DATA + 4u * i, 0x5A3C0000u + 0x01010101u * i);
  line_const(p, SMG_J, QUARTER_PTR, QUARTER_DATA);
  quarter_deps(p, &preset);
  quarter_overwrite(p, &preset);
}

/* legal in both builds: the same records and cycles on each, CORE_ID aside */
void case_pair_compat(case_t *c) {
  smg_prog_t *p = c->p;
  smg_wr32(c->img, CASE_EXCEPTIONS, 0);
  line_const(p, SMG_J, 3, 0x2000u);
  smg_line1(p, smg_e_mac(SMG_BLK_XY, SMG_ACCWR, 0, 2, 3, SMG_SZ_1));
  smg_line1(p, smg_e_mfs(8, SMG_SR_CORE_ID));
  dep_pair(p, 2, smg_e_alu(SMG_BLK_X, SMG_CMP_W, 0, 1, 2, SMG_SZ_1), smg_e_br(SMG_C_XEQ, 0, 1), 0);
  dep_pair(p, 3, smg_e_ld(SMG_J, 1, SMG_RT_Y, 7, 3, SMG_AM_OFF, 0), smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 8, 7, 3, SMG_SZ_1), 0);
  dep_pair(p, 4, smg_e_mac(SMG_BLK_X, SMG_EXTS_W, 9, 0, 0, SMG_SZ_1), smg_e_alu(SMG_BLK_X, SMG_ADD_W, 10, 9, 3, SMG_SZ_1), 0);
  dep_pair(p, 2, smg_e_alu(SMG_BLK_XY, SMG_MOVXY, 20, 22, 0, SMG_SZ_2), smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 24, 20, 3, SMG_SZ_1), 0);

  // a loop of MAC lines and a split load each line
  int end = smg_new_label(p);
  line_const(p, SMG_J, 4, 0x2000u);
  smg_line1(p, smg_e_mac(SMG_BLK_XY, SMG_MPY_SS, 0, 4, 8, SMG_SZ_4));
  nops(p, 6);
  smg_line1(p, smg_e_mfs(T0, SMG_SR_CYCLE_LO));
  loop_begin(p, 0, 40, end);
  smg_line2(p, smg_e_mac(SMG_BLK_XY, SMG_MAC_SS, 0, 4, 8, SMG_SZ_4), smg_e_ldd(SMG_J, 8, SMG_RT_SPLIT, 12, 4, SMG_AM_POST, 1));
  smg_line1(p, smg_e_mac(SMG_BLK_XY, SMG_MACL_SS, 0, 12, 9, SMG_SZ_4));
  smg_bind_last(p, end);
  smg_line1(p, smg_e_mfs(T1, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, DIFF, T1, T0));
  line_const(p, SMG_J, 2, 0x2F00u);
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, DIFF, 2, SMG_AM_POST, 2));
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, 8, 2, SMG_AM_POST, 2));
}

/* debug access to Z, W, ZA and WA while halted, then a breakpoint and steps on lines that hold
   the prefix */
void case_pair_debug(case_t *c) {
  smg_prog_t *p = c->p;
  smg_wr32(c->img, CASE_EXCEPTIONS, 0);
  init_zw(p);
  line_const(p, SMG_J, 3, 0x2000u);
  line_const(p, SMG_J, 9, 0);
  line_const(p, SMG_K, 0, 0x2400u);
  pline1(p, smg_e_mac(SMG_BLK_XY, SMG_MPY_SS, 0, 4, 8, SMG_SZ_4), SMG_PF_BOTH);
  pline1(p, smg_e_mac(SMG_BLK_XY, SMG_MAC_SS, 0, 12, 16, SMG_SZ_4), SMG_PF_ZW);
  mark(p, 1);
  wait_for_debugger(c);

  // the values the debugger wrote, used and stored
  pline1(p, smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 60, 5, 6, SMG_SZ_1), SMG_PF_BOTH);
  pline1(p, smg_e_mac(SMG_BLK_XY, SMG_ACCRD_L, 56, 0, 0, SMG_SZ_4), SMG_PF_ZW);
  pline1(p, smg_e_mac(SMG_BLK_XY, SMG_ACCRD_H, 52, 4, 0, SMG_SZ_4), SMG_PF_ZW);
  pline1(p, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, 56, 3, SMG_AM_POST, 16), SMG_PF_ZW);
  pline1(p, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, 52, 3, SMG_AM_POST, 16), SMG_PF_ZW);
  pline1(p, smg_e_st(SMG_J, 2, SMG_RT_SPLIT, 60, 3, SMG_AM_POST, 16), SMG_PF_ZW);
  mark(p, 2);

  // the testbench stops at the first of these lines and steps through the rest
  smg_align16(p);
  smg_wr32(c->img, CASE_BREAK_PC, smg_here(p));
  pline2(p, smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 61, 61, 5, SMG_SZ_1), SMG_PF_BOTH, smg_e_agui(SMG_J, SMG_A_ADD, 9, 9, 1), 0);
  pline2(p, smg_e_alu(SMG_BLK_XY, SMG_MOVP, 62, 61, 0, SMG_SZ_1), SMG_PF_BOTH,
         smg_e_ld(SMG_K, 4, SMG_RT_QUARTER, 32, 0, SMG_AM_OFF, 0), SMG_PF_BOTH);
  pline2(p, smg_e_mac(SMG_BLK_XY, SMG_MAC_SS, 0, 32, 33, SMG_SZ_1), SMG_PF_ZW, smg_e_st(SMG_J, 1, SMG_RT_X, 62, 3, SMG_AM_OFF, 0),
         SMG_PF_ZW);
  pline1(p, smg_e_alu(SMG_BLK_ZW, SMG_MOVXY, 63, 62, 0, SMG_SZ_1), SMG_PF_ZW);
  nops(p, 2);
}

/* faults on lines that hold the prefix, then interrupts on a loop of such lines */
void case_pair_irq(case_t *c) {
  smg_prog_t *p = c->p;
  static const int src[1] = {5}, prio[1] = {2};
  init_zw(p);
  smg_wr32(c->img, CASE_EXCEPTIONS, 3);
  line_const(p, SMG_J, 0, 0x2002u);
  line_const(p, SMG_K, 20, 0x3000u);
  line_const(p, SMG_K, 21, 0x0003FFF0u);
  const uint32_t f0[3] = {PAIR0 | 1u | 1u << 2, smg_e_ld(SMG_J, 4, SMG_RT_X, 16, 0, SMG_AM_OFF, 0), ST_MARK};
  const uint32_t f1[4] = {PAIR0 | 2u | 2u << 2, smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 40, 1, 1, 0),
                          smg_e_ld(SMG_K, 8, SMG_RT_SPLIT, 16, 21, SMG_AM_OFF, 0), ST_MARK};
  const uint32_t f2[3] = {PAIR0 | 2u, smg_e_ld(SMG_K, 8, SMG_RT_QUARTER, 16, 20, SMG_AM_OFF, 1), ST_MARK};
  slot_line(p, 3, f0);
  slot_line(p, 4, f1);
  slot_line(p, 3, f2);

  pline1(p, smg_e_mac(SMG_BLK_XY, SMG_MPY_SS, 0, 4, 8, SMG_SZ_4), SMG_PF_BOTH);
  irq_setup(p, src, prio, 1);
  line_const(p, SMG_J, 5, 0);
  for (uint32_t r = 1; r <= 16; r++) {
    int end = smg_new_label(p);
    mark(p, r);
    loop_begin(p, 1, 12, end);
    pline2(p, smg_e_alu(SMG_BLK_XY, SMG_ADD_W, 45, 45, 5, SMG_SZ_1), SMG_PF_BOTH, smg_e_agui(SMG_J, SMG_A_ADD, 5, 5, 1), 0);
    pline2(p, smg_e_mac(SMG_BLK_XY, SMG_MAC_SS, 0, 4, 8, SMG_SZ_4), SMG_PF_BOTH,
           smg_e_alu(SMG_BLK_XY, SMG_MOVP, 46, 45, 0, SMG_SZ_1), SMG_PF_ZW);
    smg_bind_last(p, end);
  }
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, 5, R_RES_PTR, SMG_AM_OFF, 0));
}

/* uncached loads into pair 1: J and K pointers into external memory and into the data memory, the
   area the consumers' results are stored to, and the count of uncached loads for the testbench */
#define UNC_EXT_PTR 5
#define UNC_DATA_PTR 6
#define UNC_OUT_PTR 7
#define UNC_DATA 0x00002A00u
#define UNC_OUT 0x00002E00u
#define UNC_PASSES 4
#define CASE_UNC_LOADS 0x00000C0Cu

/* one access of 1 to 8 words, the pointer moving on by 32 bytes so that no access crosses a
   32-byte boundary */
static uint32_t unc_ext(int unit, int words, int route, int reg) {
  return smg_e_ld(unit, words, route, reg, UNC_EXT_PTR, SMG_AM_POST, 16);
}

static uint32_t unc_dm(int unit, int words, int route, int reg) {
  return smg_e_ld(unit, words, route, reg, UNC_DATA_PTR, SMG_AM_POST, 16);
}

static uint32_t unc_use(int blk, int rd, int rs1, int rs2) { return smg_e_alu(blk, SMG_ADD_W, rd, rs1, rs2, SMG_SZ_1); }

/* a new value in four registers of every block before a load, so that a consumer that reads
   early sees a value the model does not */
static void unc_preset(smg_prog_t *p, int reg, uint32_t *preset) {
  pline1(p, smg_e_movi(SMG_BLK_XY, reg, (int)(*preset)++, SMG_SZ_4), SMG_PF_BOTH);
}

/* one pass; returns the uncached loads it holds */
static int unc_pass(case_t *c, uint32_t *preset) {
  smg_prog_t *p = c->p;
  int loads = 0;

  // quarter loads of 4 words from port 0 and 8 from port 1, read on Z and W in the next line
  unc_preset(p, 36, preset);
  pline1(p, unc_ext(SMG_J, 4, SMG_RT_QUARTER, 36), SMG_PF_BOTH);
  pline1(p, unc_use(SMG_BLK_ZW, 60, 36, 3), SMG_PF_ZW);
  smg_line1(p, unc_use(SMG_BLK_XY, 60, 36, 3));
  unc_preset(p, 40, preset);
  pline1(p, unc_ext(SMG_K, 8, SMG_RT_QUARTER, 40), SMG_PF_BOTH);
  pline1(p, unc_use(SMG_BLK_W, 61, 41, 40), SMG_PF_ZW);
  pline1(p, unc_use(SMG_BLK_Z, 62, 40, 41), SMG_PF_ZW);
  smg_line1(p, unc_use(SMG_BLK_XY, 63, 41, 40));
  loads += 2;

  // an uncached and a data-memory quarter load in one line, each port taking each role
  unc_preset(p, 44, preset);
  pline2(p, unc_ext(SMG_J, 4, SMG_RT_QUARTER, 44), SMG_PF_BOTH, unc_dm(SMG_K, 8, SMG_RT_QUARTER, 46), SMG_PF_BOTH);
  pline1(p, unc_use(SMG_BLK_XY, 60, 44, 47), SMG_PF_BOTH);
  unc_preset(p, 48, preset);
  pline2(p, unc_dm(SMG_J, 4, SMG_RT_QUARTER, 48), SMG_PF_BOTH, unc_ext(SMG_K, 8, SMG_RT_QUARTER, 50), SMG_PF_BOTH);
  pline1(p, unc_use(SMG_BLK_ZW, 61, 51, 48), SMG_PF_ZW);
  smg_line1(p, unc_use(SMG_BLK_XY, 61, 50, 48));
  loads += 2;

  // a data-memory quarter load in the line after an uncached one, into other registers, then
  // into the same ones either way round
  unc_preset(p, 52, preset);
  pline1(p, unc_ext(SMG_J, 8, SMG_RT_QUARTER, 52), SMG_PF_BOTH);
  pline1(p, unc_dm(SMG_K, 4, SMG_RT_QUARTER, 54), SMG_PF_BOTH);
  pline1(p, unc_use(SMG_BLK_XY, 62, 52, 54), SMG_PF_BOTH);
  pline1(p, unc_use(SMG_BLK_ZW, 63, 53, 3), SMG_PF_ZW);
  unc_preset(p, 56, preset);
  pline1(p, unc_ext(SMG_K, 4, SMG_RT_QUARTER, 56), SMG_PF_BOTH);
  pline1(p, unc_dm(SMG_J, 4, SMG_RT_QUARTER, 56), SMG_PF_BOTH);
  pline1(p, unc_use(SMG_BLK_XY, 62, 56, 3), SMG_PF_BOTH);
  pline1(p, unc_dm(SMG_J, 8, SMG_RT_QUARTER, 56), SMG_PF_BOTH);
  pline1(p, unc_ext(SMG_K, 4, SMG_RT_QUARTER, 56), SMG_PF_BOTH);
  pline1(p, unc_use(SMG_BLK_XY, 63, 56, 57), SMG_PF_BOTH);
  loads += 3;

  // plain uncached loads into Z and W under the prefix, beside a data-memory load into the other
  // pair, and the other way round
  unc_preset(p, 24, preset);
  unc_preset(p, 28, preset);
  pline2(p, unc_ext(SMG_J, 2, SMG_RT_X, 24), SMG_PF_ZW, unc_dm(SMG_K, 2, SMG_RT_X, 24), SMG_PF_XY);
  pline1(p, unc_use(SMG_BLK_X, 60, 24, 25), SMG_PF_BOTH);
  pline2(p, unc_ext(SMG_K, 4, SMG_RT_Y, 28), SMG_PF_ZW, unc_dm(SMG_J, 4, SMG_RT_Y, 28), SMG_PF_XY);
  pline1(p, unc_use(SMG_BLK_Y, 61, 28, 31), SMG_PF_BOTH);
  unc_preset(p, 32, preset);
  unc_preset(p, 12, preset);
  pline2(p, unc_ext(SMG_J, 8, SMG_RT_SPLIT, 32), SMG_PF_ZW, unc_dm(SMG_K, 4, SMG_RT_BCAST, 32), SMG_PF_XY);
  pline1(p, unc_use(SMG_BLK_XY, 62, 32, 35), SMG_PF_BOTH);
  pline2(p, unc_ext(SMG_K, 4, SMG_RT_BCAST, 12), SMG_PF_ZW, unc_dm(SMG_J, 4, SMG_RT_SPLIT, 12), SMG_PF_XY);
  pline1(p, unc_use(SMG_BLK_XY, 63, 15, 12), SMG_PF_ZW);
  unc_preset(p, 16, preset);
  unc_preset(p, 20, preset);
  pline2(p, unc_ext(SMG_J, 1, SMG_RT_X, 16), SMG_PF_BOTH, unc_dm(SMG_K, 1, SMG_RT_Y, 16), SMG_PF_ZW);
  pline1(p, unc_use(SMG_BLK_XY, 60, 16, 3), SMG_PF_BOTH);
  pline2(p, unc_ext(SMG_K, 4, SMG_RT_SPLIT, 20), SMG_PF_XY, unc_dm(SMG_J, 4, SMG_RT_SPLIT, 20), SMG_PF_ZW);
  pline1(p, unc_use(SMG_BLK_XY, 61, 20, 21), SMG_PF_BOTH);
  loads += 6;

  // the consumers' results of all four blocks
  pline1(p, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, 60, UNC_OUT_PTR, SMG_AM_POST, 16), SMG_PF_ZW);
  smg_line1(p, smg_e_st(SMG_K, 8, SMG_RT_SPLIT, 60, UNC_OUT_PTR, SMG_AM_POST, 16));
  return loads;
}

/* uncached loads into Z and W, plain and on the quarter route, beside data-memory loads and
   followed by their consumers, in passes that the testbench runs with other AXI latency and
   backpressure; in the last pass it raises an interrupt while an uncached load is held */
void case_pair_uncached(case_t *c) {
  smg_prog_t *p = c->p;
  static const int src[1] = {5}, prio[1] = {2};
  uint32_t preset = 0x300u;
  uint32_t loads = 0;
  init_zw(p);
  irq_setup(p, src, prio, 1);
  for (uint32_t pass = 0; pass < UNC_PASSES; pass++) {
    line_const(p, SMG_J, UNC_EXT_PTR, SMG_EXT_DATA + 0x400u * pass);
    line_const(p, SMG_K, UNC_EXT_PTR, SMG_EXT_DATA + 0x400u * pass + 0x200u);
    line_const(p, SMG_J, UNC_DATA_PTR, UNC_DATA);
    line_const(p, SMG_K, UNC_DATA_PTR, UNC_DATA + 0x200u);
    line_const(p, SMG_J, UNC_OUT_PTR, UNC_OUT + 0x80u * pass);
    line_const(p, SMG_K, UNC_OUT_PTR, UNC_OUT + 0x80u * pass + 0x20u);
    mark(p, pass + 1);
    loads += (uint32_t)unc_pass(c, &preset);
  }

  // a quarter load and a load into W answered with an error: each faults with cause AXI and
  // leaves its destinations as they were
  const uint32_t quarter[2] = {smg_e_pair(SMG_PF_BOTH, 0, 0), unc_ext(SMG_J, 8, SMG_RT_QUARTER, 36)};
  const uint32_t to_w[2] = {smg_e_pair(SMG_PF_ZW, 0, 0), unc_ext(SMG_K, 4, SMG_RT_Y, 40)};
  line_const(p, SMG_J, UNC_EXT_PTR, SMG_ERR_LO + 0x40u);
  line_const(p, SMG_K, UNC_EXT_PTR, SMG_ERR_LO + 0x80u);
  unc_preset(p, 36, &preset);
  unc_preset(p, 40, &preset);
  slot_line(p, 2, quarter);
  slot_line(p, 2, to_w);
  pline1(p, unc_use(SMG_BLK_XY, 60, 37, 43), SMG_PF_BOTH);
  pline1(p, smg_e_st(SMG_J, 8, SMG_RT_SPLIT, 60, UNC_OUT_PTR, SMG_AM_POST, 16), SMG_PF_ZW);
  smg_wr32(c->img, CASE_EXCEPTIONS, 2);
  loads += 2;

  mark(p, UNC_PASSES + 1);
  smg_wr32(c->img, CASE_UNC_LOADS, loads);
}

/* the four-block kernels run under directed-case names */
int smg_b4_kernel_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en) {
  int q15 = !strcmp(test, "case_fir_q15_b4"), dma = !strcmp(test, "case_fir_q15_dma_b4");
  int fp32 = !strcmp(test, "case_fir_fp32_b4"), matmul = !strcmp(test, "case_matmul_fp32_b4");
  if (!q15 && !dma && !fp32 && !matmul) return 1;
  if ((fp32 || matmul) && !fpu_en) return -1;
  smg_reset(img, SMG_BOOT_PC, fpu_en, icache_en);
  if (q15 || dma) return smg_fir_q15_b4_build(img, seed, dma ? 2 : 1);
  return fp32 ? smg_fir_fp32_b4_build(img, seed) : smg_matmul_fp32_b4_build(img, seed);
}
