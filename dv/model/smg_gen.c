#include "smg_gen.h"

#include <stdlib.h>
#include <string.h>

/* register roles in generated programs */
#define R_MOD 8
#define R_BREV 15
#define R_SCR 16
#define R_SCR_END 22
#define R_CNT 23
#define R_SINK 24
#define R_IRQ 28
#define R_TMP 29
#define R_EXC 30
#define TABLE_ADDR SMG_WIN_LO

/* units: X and Y of each compute unit, J, K and the sequencer, then Z and W of each compute unit */
enum { U_ALU, U_SHF = 2, U_MAC = 4, U_J = 6, U_K = 7, U_SEQ = 8, U_ZW = 9, U_NUM = 15 };

typedef struct {
  int n;
  uint8_t file[16];
  uint8_t idx[16];
} hist_t;

typedef struct {
  uint64_t rng;
  smg_prog_t *p;
  smg_prog_t *xp;
  smg_state_t *sim;
  smg_state_t *snap;
  int fpu;
  int icache;
  int irq;
  int blocks;
  int compat;
  int dcache;
  int dc_way;
  int dc_set;
  uint8_t safe[SMG_PTCM_SIZE / 16];
  hist_t hist[6];
  int hpos;
  hist_t cur;
  uint64_t wcb[SMG_BLOCKS_MAX];
  uint32_t wag[2];
  int wflags;
  int used[U_NUM];
  uint32_t lb[8];
  int nlb;
  /* the line starts with a pair prefix, and the pair field of each word */
  int pair;
  uint8_t pf[8];
  int pf_next;
  int subs[8];
  int nsubs;
  uint32_t xsubs[4];
  int nxsubs;
  smg_gen_stats_t *st;
  int sim_lines;
} gen_t;

typedef struct {
  int n;
  int nfix;
  int nlabels;
  int xn;
  int xnfix;
  int xnlabels;
  int nsubs;
  hist_t hist[6];
  int hpos;
} seg_t;

static uint32_t rnd32(gen_t *g) {
  g->rng ^= g->rng >> 12;
  g->rng ^= g->rng << 25;
  g->rng ^= g->rng >> 27;
  return (uint32_t)((g->rng * 0x2545F4914F6CDD1Dull) >> 32);
}

static int rnd(gen_t *g, int n) { return n > 0 ? (int)(rnd32(g) % (uint32_t)n) : 0; }
static int chance(gen_t *g, int pct) { return rnd(g, 100) < pct; }
static void cov(gen_t *g, int i) { g->st->cov[i]++; }

static const char *cov_names[SMG_COV_NUM] = {
    "alu", "shf", "mac", "fp", "hfp_hf", "hfp_bf", "hfp_wide", "hfp_cmp", "hfp_cvt", "agu", "load", "store", "dab",
    "simd", "immx", "seq", "line1", "line2", "line3", "line4", "dep0", "dep1", "dep2", "dep3", "dep4", "dep5",
    "route_x", "route_y", "route_split", "route_bcast", "route_j", "route_k", "mode_post", "mode_postr", "mode_circ",
    "mode_circr", "mode_brev", "mode_off", "mode_offr", "n1", "n2", "n4", "n8", "loop", "loop_nested", "branch",
    "call", "ext_call", "back_loop", "ext_load", "ext_store", "sysreg", "idle", "f_trap", "f_illegal", "f_misalign",
    "f_access", "f_fp", "f_fp_half", "f_illegal_hfp", "f_axi", "retry", "pair", "pair_alone", "pair_p1_0",
    "pair_p1_1", "pair_p1_2", "pair_p1_3", "pair_p2_0", "pair_p2_1", "pair_p2_2", "pair_p2_3", "pair_p3_0",
    "pair_p3_1", "pair_p3_2", "pair_p3_3", "movp", "quarter", "load_zw", "store_zw", "br_zw", "f_pair_pos",
    "f_pair_second", "f_pair_bits", "f_pair_field3", "f_pair_past_end", "f_pair_store2", "f_pair_br2",
    "f_pair_br_jk", "f_pair_quarter", "f_pair_other", "ext_pair_load", "ext_pair_store", "ext_quarter"};

const char *smg_gen_cov_name(int i) { return i >= 0 && i < SMG_COV_NUM ? cov_names[i] : "?"; }

static const char *dc_cov_names[SMG_DC_COV_NUM] = {
    "dc_same_line", "dc_same_set", "dc_two_sets", "dc_one_port", "dc_device", "dc_load_store", "dc_dab", "dc_en_set",
    "dc_en_clear", "dc_inv", "dc_mts_in_line", "dc_refill_write", "dc_f_refill", "dc_f_refill_p1", "dc_f_write",
    "dc_f_device", "dc_f_two_side"};

const char *smg_gen_dc_cov_name(int i) { return i >= 0 && i < SMG_DC_COV_NUM ? dc_cov_names[i] : "?"; }

/* line assembly */

static void line_begin(gen_t *g) {
  g->nlb = 0;
  memset(g->wcb, 0, sizeof(g->wcb));
  g->wag[0] = g->wag[1] = 0;
  g->wflags = 0;
  memset(g->used, 0, sizeof(g->used));
  g->cur.n = 0;
  g->pair = 0;
  memset(g->pf, 0, sizeof(g->pf));
  g->pf_next = 0;
}

static void put(gen_t *g, uint32_t w) {
  g->pf[g->nlb] = 0;
  g->lb[g->nlb++] = w;
}

/* a word with the pair field chosen with its blocks */
static void put_pf(gen_t *g, uint32_t w) {
  g->pf[g->nlb] = (uint8_t)g->pf_next;
  g->lb[g->nlb++] = w;
  g->pf_next = 0;
}

static void pair_cov(gen_t *g, uint32_t pair) {
  cov(g, SMG_COV_PAIR);
  for (int k = 0; k < 3; k++) cov(g, SMG_COV_PF1_0 + 4 * k + (int)((pair >> (2 * k)) & 3));
}

/* the pair prefix takes position 0, and its fields are filled in when the line is complete */
static void pair_begin(gen_t *g) {
  g->pair = 1;
  put(g, 0);
}

static uint32_t pair_word(gen_t *g) {
  uint32_t w = smg_e_pair(g->pf[1], g->pf[2], g->pf[3]);
  pair_cov(g, w);
  return w;
}

static void line_end(gen_t *g, smg_prog_t *p) {
  if (g->pair) g->lb[0] = pair_word(g);
  if (g->pair && g->nlb == 1) cov(g, SMG_COV_PAIR_ALONE);
  smg_line(p, g->nlb, g->lb);
  g->hpos = (g->hpos + 1) % 6;
  g->hist[g->hpos] = g->cur;
  cov(g, SMG_COV_LINE1 + (g->nlb > 4 ? 3 : g->nlb - 1));
  g->st->lines++;
}

static void hist_add(gen_t *g, int file, int idx, int cnt) {
  for (int i = 0; i < cnt && g->cur.n < 16; i++) {
    g->cur.file[g->cur.n] = (uint8_t)file;
    g->cur.idx[g->cur.n++] = (uint8_t)(idx + i);
  }
}

static uint64_t gmask(int base, int cnt) { return (cnt >= 64 ? ~0ull : ((1ull << cnt) - 1)) << base; }

/* blk arguments below are masks of blocks X, Y, Z, W from bit 0 */
static int cb_free(gen_t *g, int blk, int base, int cnt) {
  for (int b = 0; b < SMG_BLOCKS_MAX; b++)
    if (((blk >> b) & 1) && (g->wcb[b] & gmask(base, cnt))) return 0;
  return 1;
}

static void cb_mark(gen_t *g, int blk, int base, int cnt) {
  for (int b = 0; b < SMG_BLOCKS_MAX; b++)
    if ((blk >> b) & 1) {
      g->wcb[b] |= gmask(base, cnt);
      hist_add(g, b, base, cnt);
    }
}

/* a free destination group of cnt registers aligned to al, or -1 */
static int pick_dst(gen_t *g, int blk, int cnt, int al) {
  for (int t = 0; t < 10; t++) {
    int base = rnd(g, 64 / al) * al;
    if (base + cnt <= 64 && cb_free(g, blk, base, cnt)) {
      cb_mark(g, blk, base, cnt);
      return base;
    }
  }
  return -1;
}

/* a source group aligned to n, often a recent destination */
static int pick_src(gen_t *g, int blk, int n) {
  int b = __builtin_ctz((unsigned)blk);
  if (chance(g, 55)) {
    int d = rnd(g, 6);
    const hist_t *h = d == 0 ? &g->cur : &g->hist[(g->hpos - (d - 1) + 6) % 6];
    for (int t = 0; t < 4 && h->n; t++) {
      int k = rnd(g, h->n);
      if (h->file[k] == b) {
        cov(g, SMG_COV_DEP0 + d);
        return (h->idx[k] / n) * n;
      }
    }
  }
  return rnd(g, 64 / n) * n;
}

static int unit_of(int unit, int b) { return b < 2 ? unit + b : U_ZW + unit + b - 2; }

/* the blocks that a block field names under a pair field */
static int named(int blk, int pf) { return pf == 0 ? blk : pf == 1 ? blk << 2 : blk | (blk << 2); }

static int pick_blk(gen_t *g, int unit) {
  int x = !g->used[unit], y = !g->used[unit + 1];
  int r = rnd(g, 10);
  if (x && y && r < 4) return 3;
  if (x && (r < 7 || !y)) return 1;
  if (y) return 2;
  return 0;
}

/* block field and pair field in a line with a pair prefix */
static int pick_pair_blk(gen_t *g, int unit, int *pf) {
  int p = rnd(g, 3);
  for (int t = 0; t < 3; t++, p = (p + 1) % 3) {
    int x = 1, y = 1;
    for (int b = 0; b < SMG_BLOCKS_MAX; b++) {
      if ((p == 0 && b >= 2) || (p == 1 && b < 2) || !g->used[unit_of(unit, b)]) continue;
      if (b & 1)
        y = 0;
      else
        x = 0;
    }
    if (!x && !y) continue;
    int r = rnd(g, 10);
    *pf = p;
    if (x && y && r < 4) return 3;
    if (x && (r < 7 || !y)) return 1;
    return 2;
  }
  return 0;
}

/* block field of a compute instruction, and in names the blocks it runs in */
static int choose_blk(gen_t *g, int unit, int *names) {
  int pf = 0;
  int blk = g->pair ? pick_pair_blk(g, unit, &pf) : pick_blk(g, unit);
  g->pf_next = pf;
  *names = named(blk, pf);
  return blk;
}

static void take_blk(gen_t *g, int unit, int blk, int names) {
  for (int b = 0; b < SMG_BLOCKS_MAX; b++)
    if ((names >> b) & 1) g->used[unit_of(unit, b)] = 1;
  if (blk == 3) cov(g, SMG_COV_SIMD);
}

/* flag bits: XF 1, YF 2, JF 4, KF 8, ZF 16, WF 32 */
static int flag_bits(int names) { return (names & 3) | ((names & 12) << 2); }

static int flags_free(gen_t *g, int names) { return !(g->wflags & flag_bits(names)); }

/* instruction choice */

static int gen_alu(gen_t *g, int room) {
  int names, blk = choose_blk(g, U_ALU, &names);
  if (!blk) return 0;
  int op = rnd(g, g->blocks == 4 ? 0x3A : 0x39), sz = rnd(g, 3), n = 1 << sz, rd = 0, rs1, rs2;
  if (op == 0x2D || op == 0x2E) sz = rnd(g, 2), n = 1 << sz;
  if (op == 0x36 || op == 0x37) sz = 0, n = 1;
  if (op >= 0x27 && op <= 0x2C) {
    if (!flags_free(g, names)) return 0;
    g->wflags |= flag_bits(names);
  } else if (op == 0x2D || op == 0x2E) {
    if ((rd = pick_dst(g, names, 2 * n, 2 * n)) < 0) return 0;
  } else {
    if ((rd = pick_dst(g, names, n, n)) < 0) return 0;
  }
  // MOVXY reads the other block of its pair and MOVP the same block of the other pair
  int from = op == 0x38 ? 1 : op == 0x39 ? 2 : 0;
  rs1 = pick_src(g, from ? 1 << (__builtin_ctz((unsigned)names) ^ from) : names, n);
  rs2 = pick_src(g, names, n);
  if (op == 0x36 || op == 0x37) rs1 = rnd(g, 24);
  take_blk(g, U_ALU, blk, names);
  cov(g, op == 0x39 ? SMG_COV_MOVP : SMG_COV_ALU);
  if (op == 0x35) {
    int imm = (int)(rnd32(g) & 0xFFF);
    if (room >= 2 && chance(g, 30)) {
      put(g, smg_e_immx(rnd32(g)));
      cov(g, SMG_COV_IMMX);
    }
    put_pf(g, smg_e_movi(blk, rd, imm, sz));
    return 1;
  }
  put_pf(g, smg_e_alu(blk, op, rd, rs1, rs2, sz));
  return 1;
}

static int gen_shf(gen_t *g) {
  int names, blk = choose_blk(g, U_SHF, &names);
  if (!blk) return 0;
  int op = rnd(g, 0x2A), sz = rnd(g, 3), n = 1 << sz, rd;
  if (op == 0x26 || op == 0x27) {
    sz = rnd(g, 2);
    n = 1 << sz;
    if ((rd = pick_dst(g, names, 2 * n, 2 * n)) < 0) return 0;
  } else if ((rd = pick_dst(g, names, n, n)) < 0) {
    return 0;
  }
  int rs1 = pick_src(g, names, n);
  int imm_form = op < 0x0C || op == 0x18 || op == 0x19;
  int rs2 = imm_form ? rnd(g, 64) : pick_src(g, names, n);
  take_blk(g, U_SHF, blk, names);
  cov(g, SMG_COV_SHF);
  put_pf(g, smg_e_shf(blk, op, rd, rs1, rs2, sz));
  return 1;
}

static int gen_mac(gen_t *g) {
  int names, blk = choose_blk(g, U_MAC, &names);
  if (!blk) return 0;
  int op = g->fpu && chance(g, 45) ? rnd(g, 0x15) : 0x15 + rnd(g, 0x3C - 0x15);
  int sz = rnd(g, 3), n = 1 << sz, rd = 0, rs1 = pick_src(g, names, n), rs2 = pick_src(g, names, n);
  if (op <= 0x14) {
    if (op == 0x10) {
      if (!flags_free(g, names)) return 0;
      g->wflags |= flag_bits(names);
    } else if ((rd = pick_dst(g, names, n, n)) < 0) {
      return 0;
    }
    if (op >= 0x07 && op <= 0x0B) rs2 = rnd(g, 64);
    cov(g, SMG_COV_FP);
  } else if (op <= 0x1A) {
    sz = rnd(g, 2);
    n = 1 << sz;
    rs1 = pick_src(g, names, n);
    rs2 = pick_src(g, names, n);
    rd = rnd(g, 8 / (2 * n)) * 2 * n;
  } else if (op <= 0x1E || op == 0x3B) {
    int lanes = op <= 0x1C ? 2 * n : n;
    rs1 = rnd(g, 8 / lanes) * lanes;
    if ((rd = pick_dst(g, names, n, n)) < 0) return 0;
  } else if (op == 0x1F) {
    rd = rnd(g, 8 / n) * n;
  } else {
    rd = rnd(g, 8 / (2 * n)) * 2 * n;
    if (op >= 0x29) rs2 = rnd(g, 64);
  }
  take_blk(g, U_MAC, blk, names);
  cov(g, SMG_COV_MAC);
  put_pf(g, smg_e_mac(blk, op, rd, rs1, rs2, sz));
  return 1;
}

static int gen_hfp(gen_t *g) {
  int names, blk = choose_blk(g, U_MAC, &names);
  if (!blk) return 0;
  int r = rnd(g, 100), op;
  if (r < 55)
    op = rnd(g, 0x20);
  else if (r < 75)
    op = 0x20 + rnd(g, 0x10);
  else if (r < 85)
    op = SMG_FCMP_HF + rnd(g, 2);
  else
    op = SMG_FCVT_HF_S + rnd(g, 6);
  int sz = rnd(g, 3), n = 1 << sz, rd = 0, rs1 = pick_src(g, names, n), rs2 = pick_src(g, names, n);
  int k = op & 0xF;
  int bcast = (op < 0x20 && k >= 0x7 && k <= 0xB) || (op >= 0x20 && op < 0x30 && ((op >> 2) & 1));
  int a_only = (op < 0x20 && k >= 0xE) || op >= SMG_FCVT_S_HF_H0;
  if (op == SMG_FCMP_HF || op == SMG_FCMP_BF) {
    if (!flags_free(g, names)) return 0;
    g->wflags |= flag_bits(names);
    rd = rnd(g, 64);
  } else if ((rd = pick_dst(g, names, n, n)) < 0) {
    return 0;
  }
  if (bcast || a_only) rs2 = rnd(g, 64);
  take_blk(g, U_MAC, blk, names);
  if (op < 0x20)
    cov(g, op < 0x10 ? SMG_COV_HFP_HF : SMG_COV_HFP_BF);
  else if (op < 0x30)
    cov(g, SMG_COV_HFP_WIDE);
  else
    cov(g, op <= SMG_FCMP_BF ? SMG_COV_HFP_CMP : SMG_COV_HFP_CVT);
  put_pf(g, smg_e_hfp(blk, op, rd, rs1, rs2, sz));
  return 1;
}

static int gen_agu(gen_t *g, int u, int room) {
  if (g->used[U_J + u]) return 0;
  int op = rnd(g, 20);
  if (op == 13 || op == 14) op = 0;
  int rd = R_SCR + rnd(g, R_SCR_END - R_SCR + 1);
  if (op == 10 || op == 11) {
    if (g->wflags & (4 << u)) return 0;
    g->wflags |= 4 << u;
    rd = 0;
  } else {
    if (g->wag[u] & (1u << rd)) return 0;
    g->wag[u] |= 1u << rd;
  }
  int rs1 = rnd(g, 24), imm = op == 17 || op == 18 ? 0 : chance(g, 50);
  g->used[U_J + u] = 1;
  cov(g, SMG_COV_AGU);
  if (op == 17 || op == 18) {
    put(g, smg_e_agu(u, op, rd, rs1, rnd(g, 64)));
    return 1;
  }
  if (imm) {
    if (room >= 2 && chance(g, 25)) {
      put(g, smg_e_immx(rnd32(g)));
      cov(g, SMG_COV_IMMX);
    }
    put(g, smg_e_agui(u, op, rd, rs1, rnd(g, 2048)));
  } else {
    put(g, smg_e_agu(u, op, rd, rs1, rnd(g, 24)));
  }
  return 1;
}

static int gen_mem(gen_t *g, int u, int room) {
  if (g->used[U_J + u]) return 0;
  int st = chance(g, 35), wc = rnd(g, 4), n = 1 << wc;
  int route = rnd(g, 6), dab = 0, reg = 0, pf = 0;
  if (st && route == 3) route = rnd(g, 3);
  if (st && route >= 4) route = 4 + u;
  if (route == 2 && n < 2) n = 2, wc = 1;

  // quarter loads and the pair fields of routes 0 to 3 after a pair prefix
  if (g->pair && !st && route < 4 && chance(g, 20)) {
    route = SMG_RT_QUARTER;
    wc = 2 + rnd(g, 2);
    n = 1 << wc;
  }
  if (g->pair && route < 4) pf = rnd(g, st ? 2 : 3);
  if (route == SMG_RT_QUARTER) pf = SMG_PF_BOTH;
  int quarter = route == SMG_RT_QUARTER;
  if (!st && (route < 4 || quarter) && chance(g, 25)) dab = 1;
  int ptr = rnd(g, 8);
  int mode = rnd(g, 7);
  if (dab) mode = chance(g, 70) ? 5 : 6;
  if (mode == 4 && chance(g, 50)) mode = 1;
  int imm6;
  if (mode == 1 || mode == 3 || mode == 6)
    imm6 = R_MOD + rnd(g, 7);
  else if (mode == 4)
    imm6 = R_BREV;
  else
    imm6 = dab ? rnd(g, 64) : (rnd(g, 32) * 2) & 63;
  if (!st) {
    if (quarter) {
      if ((reg = pick_dst(g, 15, n / 4, n / 4)) < 0) return 0;
    } else if (route >= 4) {
      int rf = route - 4;
      if (n > 4) n = 4, wc = 2;
      reg = R_SCR;
      uint32_t m = ((1u << n) - 1) << reg;
      if (g->wag[rf] & m) return 0;
      g->wag[rf] |= m;
    } else {
      int half = route == 2 ? n / 2 : n;
      int blk = route == 0 ? 1 : route == 1 ? 2 : 3;
      if ((reg = pick_dst(g, named(blk, pf), half, half)) < 0) return 0;
    }
    cov(g, SMG_COV_LOAD);
    if (dab) cov(g, SMG_COV_DAB);
  } else {
    int half = route == 2 ? n / 2 : n;
    reg = route >= 4 ? rnd(g, 24 / n) * n : pick_src(g, named(route == 1 ? 2 : 1, pf), half);
    if (route >= 4 && reg + n > 24) reg = 0;
    cov(g, SMG_COV_STORE);
  }
  g->used[U_J + u] = 1;
  cov(g, quarter ? SMG_COV_QUARTER : SMG_COV_ROUTE0 + route);
  if (pf == SMG_PF_ZW) cov(g, st ? SMG_COV_STORE_ZW : SMG_COV_LOAD_ZW);
  cov(g, SMG_COV_MODE0 + mode);
  cov(g, SMG_COV_N1 + wc);
  if ((mode == 0 || mode == 2 || mode == 5) && room >= 2 && chance(g, 10)) {
    put(g, smg_e_immx((imm6 & 0x20) ? 0x0FFFFFFFu : 0));
    cov(g, SMG_COV_IMMX);
  }
  g->pf_next = pf;
  put_pf(g, smg_e_mem(u, st, n, route, dab, reg, ptr, mode, imm6));
  return 1;
}

static int gen_seq(gen_t *g) {
  if (g->used[U_SEQ]) return 0;
  int sink = R_SINK + rnd(g, 4);
  if (g->wag[0] & (1u << sink)) return 0;
  g->used[U_SEQ] = 1;
  cov(g, SMG_COV_SEQ);
  if (chance(g, 40)) {
    put(g, smg_e_nop());
    return 1;
  }
  static const int regs[] = {0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07, 0x08, 0x10, 0x11, 0x12, 0x14,
                             0x16, 0x20, 0x22, 0x24, 0x28, 0x40, 0x42, 0x43, 0x48, 0x49, 0x4A, 0x4B, 0x7F, 0x30};
  g->wag[0] |= 1u << sink;
  int nregs = (int)(sizeof(regs) / sizeof(regs[0]));
  int pick = rnd(g, nregs + (g->dcache ? 2 : 0));
  int r = pick < nregs ? regs[pick] : pick == nregs ? SMG_SR_DCCTL : SMG_SR_DC_REFILL;
  while (g->compat && r == SMG_SR_CORE_ID) r = regs[rnd(g, (int)(sizeof(regs) / sizeof(regs[0])))];
  put(g, smg_e_mfs(sink, r));
  return 1;
}

/* one random legal line; no control transfer */
static void gen_line_words(gen_t *g, int target) {
  for (int t = 0; t < 16 && g->nlb < target; t++) {
    int room = target - g->nlb;
    switch (rnd(g, 11)) {
      case 0:
      case 1: gen_alu(g, room); break;
      case 2:
      case 3: gen_shf(g); break;
      case 4:
      case 5: g->fpu && chance(g, 35) ? gen_hfp(g) : gen_mac(g); break;
      case 6:
      case 7:
      case 8: gen_mem(g, rnd(g, 2), room); break;
      case 9: gen_agu(g, rnd(g, 2), room); break;
      default: gen_seq(g); break;
    }
  }
}

static int line_size(gen_t *g) {
  int r = rnd(g, 100);
  return r < 15 ? 1 : r < 40 ? 2 : r < 65 ? 3 : 4;
}

static void gen_line(gen_t *g, smg_prog_t *p) {
  line_begin(g);
  int size = line_size(g);
  if (g->blocks == 4 && chance(g, 35)) pair_begin(g);
  gen_line_words(g, size);
  if (g->nlb == 0) put(g, smg_e_nop());
  line_end(g, p);
}

/* segments with rollback */

static void load_code(gen_t *g) {
  smg_prog_resolve(g->p);
  memcpy(g->sim->ptcm + (g->p->base - SMG_PTCM_BASE), g->p->words, 4u * (size_t)g->p->n);
  if (g->xp) {
    smg_prog_resolve(g->xp);
    for (int i = 0; i < g->xp->n; i++) smg_wr32(g->sim, g->xp->base + 4u * (uint32_t)i, g->xp->words[i]);
  }
}

static void seg_begin(gen_t *g, seg_t *s) {
  s->n = g->p->n;
  s->nfix = g->p->nfix;
  s->nlabels = g->p->nlabels;
  s->xn = g->xp ? g->xp->n : 0;
  s->xnfix = g->xp ? g->xp->nfix : 0;
  s->xnlabels = g->xp ? g->xp->nlabels : 0;
  s->nsubs = g->nsubs;
  memcpy(s->hist, g->hist, sizeof(s->hist));
  s->hpos = g->hpos;
  smg_copy(g->snap, g->sim);
}

static int is_safe(gen_t *g, uint32_t pc) {
  if ((pc & 15) || pc - SMG_PTCM_BASE >= SMG_PTCM_SIZE) return 0;
  return g->safe[(pc - SMG_PTCM_BASE) >> 4];
}

static void mark_safe(gen_t *g, uint32_t pc) { g->safe[(pc - SMG_PTCM_BASE) >> 4] = 1; }

static void rollback(gen_t *g, const seg_t *s) {
  uint32_t here;
  smg_prog_truncate(g->p, s->n, s->nfix, s->nlabels);
  if (g->xp) smg_prog_truncate(g->xp, s->xn, s->xnfix, s->xnlabels);
  g->nsubs = s->nsubs;
  memcpy(g->hist, s->hist, sizeof(s->hist));
  g->hpos = s->hpos;
  here = smg_here(g->p);
  for (uint32_t a = (here + 15) & ~15u; a < SMG_PTCM_BASE + SMG_PTCM_SIZE; a += 16) g->safe[(a - SMG_PTCM_BASE) >> 4] = 0;
  smg_copy(g->sim, g->snap);
  cov(g, SMG_COV_RETRY);
}

static int in_window(uint32_t a, uint32_t b, uint32_t lo, uint32_t size) { return a - lo < size && a - lo + b <= size; }

static int access_ok(const gen_t *g, const smg_info_t *in) {
  for (int k = 0; k < in->nacc; k++) {
    uint32_t a = in->acc[k].addr, b = in->acc[k].bytes;
    if (in->acc[k].ext) {
      int ok = in_window(a, b, SMG_EXT_DATA, SMG_EXT_DATA_SIZE);
      if (g->dcache)
        ok |= in_window(a, b, SMG_DC_WIN, SMG_DC_WIN_LINES * SMG_DC_WAY_STRIDE) ||
              in_window(a, b, SMG_DEV_WIN, SMG_DEV_WIN_SIZE);
      if (!ok) return 0;
    } else if (a < SMG_WIN_LO || a + b > SMG_WIN_HI) {
      return 0;
    }
  }
  return 1;
}

/* runs the new code from the current state until the end of the program */
static int seg_end_at(gen_t *g, seg_t *s, uint32_t end, int final) {
  load_code(g);
  smg_rec_t rec;
  smg_info_t info;
  int steps = 0;
  while (g->sim->pc != end) {
    uint32_t pc = g->sim->pc;
    if (++steps > 4000 || g->sim->halted) break;
    int kind = smg_step(g->sim, NULL, &rec, &info);
    if (kind == SMG_REC_EXCEPTION) {
      if (g->sim->halted || !is_safe(g, pc)) {
        steps = 1 << 30;
        break;
      }
      continue;
    }
    if (!final && !access_ok(g, &info)) {
      steps = 1 << 30;
      break;
    }
  }
  if (g->sim->pc != end) {
    rollback(g, s);
    return 0;
  }
  g->sim_lines += steps;
  return 1;
}

static int seg_end(gen_t *g, seg_t *s) { return seg_end_at(g, s, smg_here(g->p), 0); }

/* segment kinds */

static void seg_straight(gen_t *g) {
  int n = 1 + rnd(g, 6);
  for (int i = 0; i < n; i++) gen_line(g, g->p);
}

/* pads so that a line of len words ends on a 16-byte boundary */
static void pad_before(gen_t *g, int len) {
  while ((smg_here(g->p) + 4u * (uint32_t)len) & 15) smg_line1(g->p, smg_e_nop());
}

static void loop_head(gen_t *g, int num, int end_label) {
  int count = rnd(g, 5);
  int creg = chance(g, 25);
  if (creg) {
    line_begin(g);
    put(g, smg_e_agui(SMG_J, SMG_A_MOV, R_CNT, 0, count));
    line_end(g, g->p);
    gen_line(g, g->p);
  }
  int immx = !creg && chance(g, 15);
  pad_before(g, immx ? 2 : 1);
  if (immx) smg_emit(g->p, smg_e_immx(0));
  smg_emit_loop(g->p, num, creg, creg ? R_CNT : count, end_label);
  smg_endl(g->p);
}

static void seg_loop(gen_t *g) {
  int outer_end = smg_new_label(g->p);
  int nested = chance(g, 35);
  cov(g, SMG_COV_LOOP);
  loop_head(g, nested ? 0 : rnd(g, 2), outer_end);
  int pre = rnd(g, 3);
  for (int i = 0; i < pre; i++) gen_line(g, g->p);
  if (nested) {
    int inner_end = smg_new_label(g->p);
    int shared = chance(g, 30);
    cov(g, SMG_COV_NEST);
    loop_head(g, 1, inner_end);
    int body = 1 + rnd(g, 3);
    for (int i = 0; i < body; i++) gen_line(g, g->p);
    smg_bind_last(g->p, inner_end);
    if (shared) {
      smg_bind_last(g->p, outer_end);
      return;
    }
  }
  int body = 1 + rnd(g, 3);
  for (int i = 0; i < body; i++) gen_line(g, g->p);
  smg_bind_last(g->p, outer_end);
}

static void seg_back_loop(gen_t *g) {
  int top = smg_new_label(g->p);
  cov(g, SMG_COV_BACKLOOP);
  line_begin(g);
  put(g, smg_e_agui(SMG_J, SMG_A_MOV, R_CNT, 0, 1 + rnd(g, 4)));
  line_end(g, g->p);
  smg_bind(g->p, top);
  int body = 1 + rnd(g, 3);
  for (int i = 0; i < body; i++) gen_line(g, g->p);
  smg_line1(g->p, smg_e_agui(SMG_J, SMG_A_SUB, R_CNT, R_CNT, 1));
  smg_line1(g->p, smg_e_agui(SMG_J, SMG_A_CMP, 0, R_CNT, 0));
  smg_emit_br(g->p, SMG_C_JEQ, 1, top);
  smg_endl(g->p);
}

static void seg_branch(gen_t *g) {
  int skip = smg_new_label(g->p);
  cov(g, SMG_COV_BRANCH);
  gen_line(g, g->p);
  line_begin(g);
  g->used[U_SEQ] = 1;
  if (g->blocks == 4 && chance(g, 50)) pair_begin(g);
  gen_line_words(g, rnd(g, 3) + g->pair);
  int kind = rnd(g, 4);

  // after a pair prefix a branch on XF or YF may test ZF or WF instead
  int c = -1, invert = 0;
  if (g->pair) {
    if (kind) {
      c = rnd(g, 15);
      invert = chance(g, 50);
      g->pf[g->nlb] = (uint8_t)(c < 8 ? rnd(g, 2) : 0);
      if (g->pf[g->nlb]) cov(g, SMG_COV_BR_ZW);
    }
    g->lb[0] = pair_word(g);
  }
  for (int i = 0; i < g->nlb; i++) smg_emit(g->p, g->lb[i]);
  if (kind == 0) {
    smg_emit_jump(g->p, skip);
  } else {
    if (c < 0) c = rnd(g, 15), invert = chance(g, 50);
    smg_emit_br(g->p, c, invert, skip);
  }
  smg_endl(g->p);
  int n = 1 + rnd(g, 3);
  for (int i = 0; i < n; i++) gen_line(g, g->p);
  smg_bind(g->p, skip);
}

static void seg_jumpr(gen_t *g) {
  int skip = smg_new_label(g->p);
  cov(g, SMG_COV_BRANCH);
  smg_emit_addr(g->p, SMG_J, R_TMP, skip);
  smg_endl(g->p);
  smg_line1(g->p, smg_e_jumpr(0, R_TMP));
  gen_line(g, g->p);
  smg_bind(g->p, skip);
}

static void seg_call(gen_t *g) {
  if (!g->nsubs) return;
  cov(g, SMG_COV_CALL);
  int sub = g->subs[rnd(g, g->nsubs)];
  if (chance(g, 60)) {
    line_begin(g);
    g->used[U_SEQ] = 1;
    gen_line_words(g, rnd(g, 3));
    for (int i = 0; i < g->nlb; i++) smg_emit(g->p, g->lb[i]);
    smg_emit_call(g->p, sub);
    smg_endl(g->p);
  } else {
    smg_emit_addr(g->p, SMG_J, R_TMP, sub);
    smg_endl(g->p);
    smg_line1(g->p, smg_e_callr(0, R_TMP));
  }
}

static void seg_ext_call(gen_t *g) {
  if (!g->nxsubs) return;
  cov(g, SMG_COV_EXTCALL);
  uint32_t a = g->xsubs[rnd(g, g->nxsubs)];
  smg_emit(g->p, smg_e_immx(a >> 11));
  smg_emit(g->p, smg_e_agui(SMG_K, SMG_A_MOV, R_TMP, 0, (int)(a & 0x7FF)));
  smg_endl(g->p);
  smg_line1(g->p, smg_e_callr(1, R_TMP));
}

static void set_tmp(gen_t *g, int unit, uint32_t v) {
  smg_emit_const(g->p, unit, R_TMP, v);
  smg_endl(g->p);
}

static uint32_t win_addr(gen_t *g, uint32_t align) {
  return (SMG_WIN_LO + 0x1000u + (uint32_t)rnd(g, (int)(SMG_WIN_HI - SMG_WIN_LO - 0x2000u))) & ~(align - 1u);
}

static void seg_ext(gen_t *g) {
  int u = rnd(g, 2), st = chance(g, 50), wc = rnd(g, 4), n = 1 << wc;

  // with four blocks some accesses take a pair prefix, and some of those loads the quarter route
  int pair = g->blocks == 4 && chance(g, 50);
  int quarter = pair && !st && chance(g, 30);
  if (quarter) wc = 2 + rnd(g, 2), n = 1 << wc;
  uint32_t a = SMG_EXT_DATA + 32u * (uint32_t)rnd(g, SMG_EXT_DATA_SIZE / 32) + 4u * (uint32_t)rnd(g, 9 - n);
  cov(g, st ? SMG_COV_EXT_ST : SMG_COV_EXT_LD);
  set_tmp(g, u, a);
  line_begin(g);
  if (pair) pair_begin(g);
  g->used[U_J + u] = 1;
  int route = rnd(g, st ? 2 : 4), reg, pf = 0;
  if (route == 2 && n < 2) route = 0;
  if (pair) {
    if (st && n >= 2 && chance(g, 30)) route = 2;
    pf = quarter ? SMG_PF_BOTH : rnd(g, st ? 2 : 3);
    if (quarter) route = SMG_RT_QUARTER;
    cov(g, quarter ? SMG_COV_EXT_QUARTER : st ? SMG_COV_EXT_PAIR_ST : SMG_COV_EXT_PAIR_LD);
  }
  if (st) {
    reg = rnd(g, 64 / n) * n;
  } else if (quarter) {
    reg = pick_dst(g, 15, n / 4, n / 4);
  } else {
    int half = route == 2 ? n / 2 : n;
    reg = pick_dst(g, named(route == 0 ? 1 : route == 1 ? 2 : 3, pf), half, half);
  }
  if (reg < 0) reg = 0;
  g->pf_next = pf;
  put_pf(g, smg_e_mem(u, st, n, route, 0, reg, R_TMP, SMG_AM_OFF, 0));
  gen_line_words(g, 1 + rnd(g, 4));
  line_end(g, g->p);
}

static void fault_slot(gen_t *g) {
  smg_align16(g->p);
  mark_safe(g, smg_here(g->p));
}

static void fault_close(gen_t *g, uint32_t start) { smg_pad_to(g->p, start + 16u); }

/* a pair prefix with random legal fields */
static uint32_t any_pair(gen_t *g) {
  int f[3];
  for (int k = 0; k < 3; k++) f[k] = rnd(g, 3);
  return smg_e_pair(f[0], f[1], f[2]);
}

/* A line that breaks a rule of the pair prefix, in the four-block build. Its other words are legal,
   on units of their own, and one of them stores, so that a line that committed would show. */
static void pair_fault(gen_t *g) {
  int v = SMG_COV_F_PAIR_POS + rnd(g, SMG_COV_F_PAIR_OTHER - SMG_COV_F_PAIR_POS + 1);
  int blk = 1 + rnd(g, 3), m = 1 + rnd(g, 3);
  int at = 1 + rnd(g, m), lead = 1;
  uint32_t filler[3], line[4], extra = 0;
  int own[4] = {0, 0, 0, 0}, pf[4] = {0, 0, 0, 0};
  filler[0] = smg_e_alu(blk, SMG_ADD_W, 40 + 2 * rnd(g, 4), 0, 2, 0);
  filler[1] = smg_e_st(SMG_J, 1 << rnd(g, 4), SMG_RT_Y, 0, rnd(g, 8), SMG_AM_OFF, 0);
  filler[2] = smg_e_shf(blk, SMG_SHLI_W, 48 + rnd(g, 8), 1, 3, 0);
  cov(g, v);

  // the word that breaks the rule goes to position at, of m after the prefix
  switch (v) {
    case SMG_COV_F_PAIR_POS:
      lead = 0;
      line[at] = any_pair(g);
      break;
    case SMG_COV_F_PAIR_SECOND: line[at] = any_pair(g); break;
    case SMG_COV_F_PAIR_BITS:
      extra = 1u << (6 + rnd(g, 18));
      at = 0;
      break;
    case SMG_COV_F_PAIR_FIELD3:
      pf[at] = 3;
      at = 0;
      break;
    case SMG_COV_F_PAIR_PAST_END:
      m = rnd(g, 3);
      at = m + 1 + rnd(g, 3 - m);
      pf[at] = 1 + rnd(g, 3);
      at = 0;
      break;
    case SMG_COV_F_PAIR_STORE2: {
      int route = rnd(g, 3), words = 2 << rnd(g, 3);
      line[at] = smg_e_st(SMG_K, words, route, route == 2 ? 0 : 8, rnd(g, 8), SMG_AM_OFF, 0);
      pf[at] = SMG_PF_BOTH;
      break;
    }
    case SMG_COV_F_PAIR_BR2:
    case SMG_COV_F_PAIR_BR_JK: {
      int jk = v == SMG_COV_F_PAIR_BR_JK;
      int c = jk ? SMG_C_JEQ + rnd(g, 7) : rnd(g, 15);
      line[at] = smg_e_br(c, rnd(g, 2), 4);
      pf[at] = jk ? SMG_PF_ZW : SMG_PF_BOTH;
      break;
    }
    case SMG_COV_F_PAIR_QUARTER:
      line[at] = smg_e_ld(SMG_K, 4 << rnd(g, 2), SMG_RT_QUARTER, 8, rnd(g, 8), SMG_AM_OFF, 0);
      pf[at] = rnd(g, 2);
      if (chance(g, 30)) lead = 0, pf[at] = 0;
      break;
    default: {
      // a field other than 0 on a word that takes none
      int k = rnd(g, 5), ptr = rnd(g, 8);
      uint32_t imm = (uint32_t)rnd(g, 2048);
      uint32_t none[5] = {smg_e_ld(SMG_K, 2, SMG_RT_K, R_SCR, ptr, SMG_AM_OFF, 0),
                          smg_e_st(SMG_K, 2, SMG_RT_K, R_SCR, ptr, SMG_AM_OFF, 0),
                          smg_e_agui(SMG_K, SMG_A_ADD, R_SCR, R_SCR, (int)imm), smg_e_nop(), smg_e_immx(imm)};
      if (k == 4 && at == 3) at = 2;
      line[at] = none[k];
      pf[at] = 1 + rnd(g, 2);
      if (k == 4) {
        line[at + 1] = smg_e_agui(SMG_K, SMG_A_ADD, R_SCR, R_SCR, (int)imm);
        own[at + 1] = 1;
        if (m < at + 1) m = at + 1;
      }
      break;
    }
  }
  if (at) own[at] = 1;

  // the other positions take the fillers in order
  for (int i = 1, f = 0; i <= m; i++)
    if (!own[i]) line[i] = filler[f++];
  if (lead) {
    line[0] = smg_e_pair(pf[1], pf[2], pf[3]) | extra;
    pair_cov(g, line[0]);
  } else {
    line[0] = filler[2];
  }

  fault_slot(g);
  uint32_t start = smg_here(g->p);
  smg_line(g->p, m + 1, line);
  fault_close(g, start);
}

static void seg_fault(gen_t *g) {
  int kind = rnd(g, g->blocks == 4 ? 8 : 7);
  uint32_t start;
  uint32_t fpcr_old = g->sim->sr[SMG_SR_FPCR];
  switch (kind) {
    case 0: {
      cov(g, SMG_COV_F_TRAP);
      fault_slot(g);
      start = smg_here(g->p);
      line_begin(g);
      g->used[U_SEQ] = 1;
      gen_line_words(g, rnd(g, 3));
      put(g, smg_e_trap(rnd(g, 255)));
      line_end(g, g->p);
      fault_close(g, start);
      break;
    }
    case 1: {
      int u = rnd(g, 2), dab = chance(g, 30), wc = rnd(g, 4);
      cov(g, SMG_COV_F_MISALIGN);
      int st = dab ? 0 : chance(g, 40), reg = 0;
      set_tmp(g, u, win_addr(g, 4) + (dab ? 1u : 2u));
      fault_slot(g);
      start = smg_here(g->p);
      line_begin(g);
      g->used[U_J + u] = 1;
      if (!st && (reg = pick_dst(g, 1, 1 << wc, 1 << wc)) < 0) reg = 0;
      put(g, smg_e_mem(u, st, 1 << wc, 0, dab, reg, R_TMP, SMG_AM_OFF, 0));
      if (chance(g, 50)) {
        g->used[U_J + (u ^ 1)] = 1;
        put(g, smg_e_st(u ^ 1, 1 << rnd(g, 4), SMG_RT_Y, 0, rnd(g, 8), SMG_AM_OFF, 0));
      }
      gen_line_words(g, 4);
      line_end(g, g->p);
      fault_close(g, start);
      break;
    }
    case 2: {
      int u = rnd(g, 2), v = rnd(g, 4);
      uint32_t a = v == 0 ? SMG_PTCM_BASE + 4u * (uint32_t)rnd(g, 1000) : v == 1 ? SMG_DMEM_SIZE - 16u
                   : v == 2 ? SMG_EXT_DATA + 16u : SMG_EXT_DATA + 64u;
      cov(g, SMG_COV_F_ACCESS);
      set_tmp(g, u, a);
      if (v == 3) set_tmp(g, u ^ 1, SMG_EXT_DATA + 128u);
      fault_slot(g);
      start = smg_here(g->p);
      line_begin(g);
      put(g, smg_e_mem(u, chance(g, 40), v == 0 ? 1 : 8, 0, 0, 0, R_TMP, SMG_AM_OFF, 0));
      if (v == 3) put(g, smg_e_mem(u ^ 1, 0, 1, 1, 0, 8, R_TMP, SMG_AM_OFF, 0));
      line_end(g, g->p);
      fault_close(g, start);
      break;
    }
    case 3: {
      int u = rnd(g, 2), st = chance(g, 50);
      cov(g, SMG_COV_F_AXI);
      set_tmp(g, u, SMG_ERR_LO + 32u * (uint32_t)rnd(g, 1 << 20));
      fault_slot(g);
      start = smg_here(g->p);
      line_begin(g);
      g->used[U_J + u] = 1;
      put(g, smg_e_mem(u, st, 1 << rnd(g, 4), 1, 0, 16, R_TMP, SMG_AM_OFF, 0));
      gen_line_words(g, 1 + rnd(g, 3));
      line_end(g, g->p);
      fault_close(g, start);
      break;
    }
    case 7: pair_fault(g); break;
    case 4: {
      if (!g->fpu) return;
      int half = chance(g, 50);
      cov(g, half ? SMG_COV_F_FP_HALF : SMG_COV_F_FP);
      set_tmp(g, SMG_J, (uint32_t)(rnd(g, 5) | ((1 + rnd(g, 31)) << 3)));
      smg_line1(g->p, smg_e_mts(SMG_SR_FPCR, R_TMP));
      fault_slot(g);
      start = smg_here(g->p);
      line_begin(g);
      if (half)
        put(g, smg_e_hfp(SMG_BLK_XY, rnd(g, 0x38), 0, 8 * rnd(g, 8), 4 * rnd(g, 16), SMG_SZ_4));
      else
        put(g, smg_e_mac(SMG_BLK_XY, rnd(g, 0x15), 0, 8 * rnd(g, 8), 4 * rnd(g, 16), SMG_SZ_4));
      line_end(g, g->p);
      fault_close(g, start);
      set_tmp(g, SMG_J, fpcr_old);
      smg_line1(g->p, smg_e_mts(SMG_SR_FPCR, R_TMP));
      break;
    }
    default: {
      int v = rnd(g, 14);
      cov(g, v >= 12 ? SMG_COV_F_ILLEGAL_HFP : SMG_COV_F_ILLEGAL);
      fault_slot(g);
      start = smg_here(g->p);
      switch (v) {
        case 0: smg_line2(g->p, smg_e_alu(1, SMG_ADD_W, 0, 1, 2, 0), smg_e_alu(1, SMG_SUB_W, 4, 5, 6, 0)); break;
        case 1: smg_line2(g->p, smg_e_alu(1, SMG_ADD_W, 7, 1, 2, 0), smg_e_shf(1, SMG_SHLI_W, 7, 3, 2, 0)); break;
        case 2: {
          // class 6 is illegal as a whole without the FPU, and ops 38 to 3F are illegal with it
          uint32_t w = 0x60000000u | (rnd32(g) & 0x0FFFFFFFu);
          if (g->fpu) w = (w & ~(0x3Fu << 20)) | ((0x38u + (uint32_t)rnd(g, 8)) << 20);
          smg_line1(g->p, w);
          break;
        }
        case 3:
          for (int i = 0; i < 4; i++) smg_emit(g->p, smg_e_alu(1 + (i & 1), SMG_ADD_W + 9 * i, 8 + i, 1, 2, 0));
          g->p->line_start = g->p->n;
          smg_line1(g->p, smg_e_nop());
          break;
        case 4: smg_line1(g->p, smg_e_alu(2, SMG_ADD_W, 1 + 2 * rnd(g, 31), 0, 2, 1)); break;
        case 5: smg_line2(g->p, smg_e_immx(5), smg_e_alu(1, SMG_ADD_W, 3, 4, 5, 0)); break;
        case 6: smg_line2(g->p, smg_e_alu(1, SMG_AND, 3, 4, 5, 0), smg_e_immx(5)); break;
        case 7: {
          uint32_t bad[] = {smg_e_alu(1, 0x39, 0, 0, 0, 0),
                            smg_e_shf(2, 0x2A, 0, 0, 0, 0),
                            smg_e_agu(0, 20, R_SCR, 0, 0),
                            smg_e_mem(0, 0, 1, 6, 0, 0, 0, SMG_AM_OFF, 0),
                            smg_e_mem(1, 0, 1, 0, 0, 0, 0, 7, 0),
                            smg_e_br(15, 0, 4),
                            smg_e_alu(1, SMG_ADD_W, 0, 0, 0, 3),
                            smg_e_alu(0, SMG_ADD_W, 0, 0, 0, 0),
                            smg_e_seq(SMG_S_NOP, 1),
                            smg_e_seq(14, 0),
                            g->fpu ? smg_e_mac(1, 0x3C, 0, 0, 0, 0) : smg_e_mac(1, SMG_FADD, 0, 0, 0, 0),
                            smg_e_st(0, 1, SMG_RT_SPLIT, 0, 0, SMG_AM_OFF, 0),
                            smg_e_st(1, 2, SMG_RT_BCAST, 0, 0, SMG_AM_OFF, 0),
                            smg_e_mem(0, 1, 2, SMG_RT_X, 1, 0, 0, SMG_AM_OFF, 0),
                            smg_e_mem(1, 0, 2, SMG_RT_J, 1, R_SCR, 0, SMG_AM_OFF, 0),
                            smg_e_ld(0, 1, SMG_RT_X, 0, 9, SMG_AM_CIRC, 2),
                            smg_e_ld(0, 4, SMG_RT_X, 2, 0, SMG_AM_OFF, 0),
                            smg_e_mac(2, SMG_CMAC, 0, 0, 0, SMG_SZ_4),
                            smg_e_agui(0, SMG_A_CMP, 3, 0, 0),
                            smg_e_agui(1, SMG_A_MOVX, R_SCR, 0, 0)};
          // MOVP and a lone pair prefix are legal with four blocks, so other encodings stand in
          if (g->blocks == 4) {
            bad[0] = smg_e_alu(1, SMG_MOVP + 1, 0, 0, 0, 0);
            bad[9] = smg_e_pair(0, 0, 0) | 1u << 6;
          }

          // a program for both builds holds none of the new encodings, even as an illegal line
          if (g->compat) {
            bad[0] = smg_e_alu(1, SMG_MOVP + 1, 0, 0, 0, 0);
            bad[3] = smg_e_mem(0, 0, 1, 7, 0, 0, 0, SMG_AM_OFF, 0);
            bad[9] = smg_e_seq(15, 0);
          }
          smg_line1(g->p, bad[rnd(g, (int)(sizeof(bad) / sizeof(bad[0])))]);
          break;
        }
        case 8: smg_line1(g->p, smg_e_rte()); break;
        case 9: smg_line1(g->p, smg_e_rti()); break;
        case 10: smg_line1(g->p, smg_e_ld(SMG_J, 1, SMG_RT_J, 2, 2, SMG_AM_POST, 2)); break;
        case 11: smg_line2(g->p, smg_e_mac(1, SMG_MAC_SS, 9, 0, 0, 0), smg_e_mac(2, SMG_MPY_SS, 1, 0, 0, 1)); break;
        case 12: {
          uint32_t bad[] = {smg_e_hfp(2, SMG_FADD_HF + 16 * rnd(g, 2), 1 + 2 * rnd(g, 31), 0, 0, SMG_SZ_2),
                            smg_e_hfp(1, SMG_FMA_BF, 0, 4 * rnd(g, 16) + 2, 0, SMG_SZ_4),
                            smg_e_hfp(3, SMG_FMAW_H1_HF + 8 * rnd(g, 2), 0, 0, 4 * rnd(g, 16) + 1, SMG_SZ_4),
                            smg_e_hfp(1, SMG_FCVT_HF_S + rnd(g, 2), 0, 0, 2, SMG_SZ_4),
                            smg_e_hfp(1, SMG_FCMP_HF + rnd(g, 2), 0, 1, 0, SMG_SZ_2),
                            smg_e_hfp(2, SMG_FCVT_S_HF_H0 + rnd(g, 4), 2, 0, 0, SMG_SZ_4),
                            smg_e_hfp(1 + rnd(g, 3), rnd(g, 0x38), 0, 0, 0, 3),
                            smg_e_hfp(0, rnd(g, 0x38), 0, 0, 0, 0)};
          smg_line1(g->p, bad[rnd(g, (int)(sizeof(bad) / sizeof(bad[0])))]);
          break;
        }
        default: {
          int blk = 1 + rnd(g, 3);
          switch (rnd(g, 3)) {
            case 0: {
              uint32_t hfp = smg_e_hfp(blk, rnd(g, 0x20), 0, 0, 0, 0);
              smg_line2(g->p, hfp, smg_e_mac(1 + (blk == 2), SMG_FADD, 4, 0, 0, 0));
              break;
            }
            case 1:
              smg_line2(g->p, smg_e_hfp(blk, SMG_FMUL_HF, 0, 0, 0, 0), smg_e_hfp(blk, SMG_FMUL_BF, 4, 0, 0, 0));
              break;
            default: smg_line2(g->p, smg_e_immx(1), smg_e_hfp(blk, SMG_FADD_BF, 0, 0, 0, 0)); break;
          }
          break;
        }
      }
      fault_close(g, start);
      break;
    }
  }
}

static void seg_sysreg(gen_t *g) {
  static const int regs[] = {SMG_SR_FPCR, SMG_SR_FPSR, SMG_SR_EPC, SMG_SR_ECAUSE, SMG_SR_EADDR,
                             SMG_SR_IEN0, SMG_SR_IEN1, SMG_SR_IPRIO0, SMG_SR_IPRIO0 + 5, SMG_SR_IMODE1,
                             SMG_SR_IPEND0, SMG_SR_CYCLE_HI, SMG_SR_MISPRED, SMG_SR_STATUS, SMG_SR_LC1};
  int r = regs[rnd(g, (int)(sizeof(regs) / sizeof(regs[0])))];
  uint32_t v = rnd32(g);
  cov(g, SMG_COV_SYSREG);
  if (r == SMG_SR_FPCR) v &= g->fpu && chance(g, 10) ? 0xFFu : 7u;
  if (r == SMG_SR_STATUS) v = g->irq ? (uint32_t)rnd(g, 2) : 0;
  if (r == SMG_SR_LC1) v = 0;
  if ((r == SMG_SR_IMODE1 || r == SMG_SR_IEN0 || r == SMG_SR_IEN1) && g->irq) v = ~0u;
  set_tmp(g, SMG_J, v);
  line_begin(g);
  g->used[U_SEQ] = 1;
  if (r == SMG_SR_FPSR) g->used[U_MAC] = g->used[U_MAC + 1] = 1;
  put(g, smg_e_mts(r, R_TMP));
  gen_line_words(g, 1 + rnd(g, 4));
  line_end(g, g->p);
  if (r == SMG_SR_FPCR && (v >> 3)) {
    fault_slot(g);
    uint32_t start = smg_here(g->p);
    line_begin(g);
    if (chance(g, 50))
      put(g, smg_e_hfp(SMG_BLK_XY, chance(g, 50) ? SMG_FMA_HF : SMG_FMA_BF, 0, 8, 16, SMG_SZ_4));
    else
      put(g, smg_e_mac(SMG_BLK_XY, SMG_FMA, 0, 8, 16, SMG_SZ_4));
    line_end(g, g->p);
    fault_close(g, start);
    set_tmp(g, SMG_J, v & 7u);
    smg_line1(g->p, smg_e_mts(SMG_SR_FPCR, R_TMP));
  }
}

static void seg_recenter(gen_t *g) {
  int u = rnd(g, 2), i = rnd(g, 8);
  uint32_t p = win_addr(g, 4), len = 4u * (uint32_t)(32 + rnd(g, 96)), b = p - 4u * (uint32_t)rnd(g, 32);
  smg_emit_const(g->p, u, i, p);
  smg_endl(g->p);
  smg_emit(g->p, smg_e_immx(b >> 11));
  smg_emit(g->p, smg_e_agui(u, SMG_A_MOVB, i, 0, (int)(b & 0x7FF)));
  smg_endl(g->p);
  smg_line2(g->p, smg_e_agui(u, SMG_A_MOVL, i, 0, (int)len), smg_e_agui(u ^ 1, SMG_A_MOV, R_MOD + rnd(g, 7), 0,
                                                                           (4 * (1 + rnd(g, 16)) * (chance(g, 50) ? 1 : -1)) & 0x7FF));
}

static void seg_idle(gen_t *g) {
  cov(g, SMG_COV_IDLE);
  smg_line1(g->p, smg_e_idle());
}

/* data-cache segments */

static void dc_cov(gen_t *g, int i) { g->st->dc_cov[i]++; }

/* EN as the committed lines left it; the segments run once, outside loops and subroutines */
static int dc_on(gen_t *g) { return g->sim->dcache_en && (g->sim->sr[SMG_SR_DCCTL] & SMG_DCCTL_EN); }

static uint32_t dc_line(int way, int set) {
  return SMG_DC_WIN + SMG_DC_WAY_STRIDE * (uint32_t)way + SMG_DCACHE_LINE * (uint32_t)set;
}

static int dc_hot_set(gen_t *g) { return chance(g, 75) ? rnd(g, 2) : rnd(g, SMG_DC_WIN_SETS); }

/* often the line of the last access, else mostly three lines of a hot set, so that hits, misses and
   evictions all stay common */
static void dc_pick(gen_t *g, int *way, int *set) {
  if (!chance(g, 35)) {
    g->dc_way = chance(g, 70) ? rnd(g, 3) : rnd(g, SMG_DC_WIN_LINES);
    g->dc_set = dc_hot_set(g);
  }
  *way = g->dc_way;
  *set = g->dc_set;
}

/* n words inside a line, at a halfword past a word for a DAB load */
static uint32_t dc_addr(gen_t *g, uint32_t line, int n, int dab) {
  if (dab) return line + 2u + 4u * (uint32_t)rnd(g, 8 - n);
  return line + 4u * (uint32_t)rnd(g, 9 - n);
}

static uint32_t dev_addr(gen_t *g, int n) {
  return SMG_DEV_WIN + SMG_DCACHE_LINE * (uint32_t)rnd(g, SMG_DEV_WIN_SIZE / SMG_DCACHE_LINE) + 4u * (uint32_t)rnd(g, 9 - n);
}

/* a load or store of port u through its R_TMP */
static void dc_access(gen_t *g, int u, int st, int n, int dab) {
  int route = st ? rnd(g, 2) : rnd(g, 4), reg;
  if (st && n >= 2 && chance(g, 30)) route = SMG_RT_SPLIT;
  if (route == SMG_RT_SPLIT && n < 2) route = SMG_RT_X;
  if (st) {
    int half = route == SMG_RT_SPLIT ? n / 2 : n;
    reg = pick_src(g, route == SMG_RT_Y ? 2 : 1, half);
  } else {
    int half = route == SMG_RT_SPLIT ? n / 2 : n;
    reg = pick_dst(g, route == SMG_RT_X ? 1 : route == SMG_RT_Y ? 2 : 3, half, half);
    if (reg < 0) reg = 0;
  }
  g->used[U_J + u] = 1;
  put(g, smg_e_mem(u, st, n, route, dab, reg, R_TMP, SMG_AM_OFF, 0));
}

static void dc_fill_line(gen_t *g) {
  int target = g->nlb + rnd(g, 3);
  gen_line_words(g, target > 4 ? 4 : target);
}

/* both ports, or one, on lines of the window: one line, one set, two sets, or beside a device access */
static void seg_dcache(gen_t *g) {
  int en = dc_on(g), pattern = rnd(g, 5), way0, set0;
  dc_pick(g, &way0, &set0);
  int way1 = way0, set1 = set0, two = 1, dev = 0;
  switch (pattern) {
    case 0: dc_cov(g, SMG_DC_COV_SAME_LINE); break;
    case 1:
      way1 = (way0 + 1 + rnd(g, SMG_DC_WIN_LINES - 1)) % SMG_DC_WIN_LINES;
      dc_cov(g, SMG_DC_COV_SAME_SET);
      break;
    case 2:
      way1 = rnd(g, SMG_DC_WIN_LINES);
      set1 = (set0 + 1 + rnd(g, SMG_DC_WIN_SETS - 1)) % SMG_DC_WIN_SETS;
      dc_cov(g, SMG_DC_COV_TWO_SETS);
      break;
    case 3:
      two = 0;
      dc_cov(g, SMG_DC_COV_ONE_PORT);
      break;
    default:
      dev = 1;
      dc_cov(g, SMG_DC_COV_DEVICE);
      break;
  }

  // with EN clear every access has side effects, so a line holds one
  if (!en) two = 0;
  int first = rnd(g, 2), n[2], st[2] = {0, 0}, dab[2] = {0, 0};
  uint32_t a[2];
  for (int k = 0; k < 2; k++) n[k] = 1 << rnd(g, 4);
  if (two && !dev && chance(g, 40)) {
    st[rnd(g, 2)] = 1;
    dc_cov(g, SMG_DC_COV_LOAD_STORE);
  }
  if (!two) st[0] = chance(g, 40);
  if (dev) st[1] = chance(g, 40);
  for (int k = 0; k < 2; k++)
    if (en && !st[k] && n[k] < 8 && !(dev && k == 1) && chance(g, 15)) {
      dab[k] = 1;
      dc_cov(g, SMG_DC_COV_DAB);
    }
  a[0] = dc_addr(g, dc_line(way0, set0), n[0], dab[0]);
  a[1] = dev ? dev_addr(g, n[1]) : dc_addr(g, dc_line(way1, set1), n[1], dab[1]);
  if (dev && !two) a[0] = a[1], st[0] = st[1];

  // access k goes on port first ^ k
  for (int k = 0; k < 1 + two; k++) set_tmp(g, first ^ k, a[k]);
  line_begin(g);
  for (int k = 0; k < 1 + two; k++) dc_access(g, first ^ k, st[k], n[k], dab[k]);
  dc_fill_line(g);
  line_end(g, g->p);
  if (chance(g, 60)) gen_line(g, g->p);
}

/* EN and INV by MTS, now and then beside a load of the same line, and reads of DCCTL and DC_REFILL */
static void seg_dcctl(gen_t *g) {
  static const uint32_t values[] = {SMG_DCCTL_EN, SMG_DCCTL_EN, SMG_DCCTL_EN, SMG_DCCTL_EN | SMG_DCCTL_INV,
                                    SMG_DCCTL_EN | SMG_DCCTL_INV, 0, 0, SMG_DCCTL_INV};
  uint32_t v = values[rnd(g, 8)];
  int load = dc_on(g) && chance(g, 40);
  dc_cov(g, (v & SMG_DCCTL_INV) ? SMG_DC_COV_INV : v ? SMG_DC_COV_EN_SET : SMG_DC_COV_EN_CLEAR);
  set_tmp(g, SMG_J, v);
  if (load) set_tmp(g, SMG_K, dc_addr(g, dc_line(rnd(g, SMG_DC_WIN_LINES), dc_hot_set(g)), 1, 0));
  line_begin(g);
  g->used[U_SEQ] = 1;
  put(g, smg_e_mts(SMG_SR_DCCTL, R_TMP));
  if (load) {
    dc_access(g, SMG_K, 0, 1, 0);
    dc_cov(g, SMG_DC_COV_MTS_IN_LINE);
  }
  dc_fill_line(g);
  line_end(g, g->p);
  if (g->sim->dcache_en && chance(g, 15)) {
    dc_cov(g, SMG_DC_COV_REFILL_WRITE);
    set_tmp(g, SMG_J, (uint32_t)rnd(g, 1000));
    smg_line1(g->p, smg_e_mts(SMG_SR_DC_REFILL, R_TMP));
  }
  if (chance(g, 40)) smg_line1(g->p, smg_e_mfs(R_SINK + rnd(g, 2), SMG_SR_DC_REFILL));
  if (chance(g, 20)) smg_line1(g->p, smg_e_mfs(R_SINK + 2 + rnd(g, 2), SMG_SR_DCCTL));
}

/* refill, write and device errors, and lines with two accesses with side effects */
static void seg_dcache_fault(gen_t *g) {
  int kind = rnd(g, 5), u = rnd(g, 2), n0 = 1 << rnd(g, 4), n1 = 1 << rnd(g, 4);
  uint32_t bad = SMG_CERR_LO + SMG_DCACHE_LINE * (uint32_t)rnd(g, 1 << 16);
  uint32_t a0 = 0, a1 = 0;
  int st0 = 0, st1 = 0, two = 1;
  switch (kind) {
    case 0:
      a0 = dc_addr(g, bad, n0, 0);
      two = 0;
      dc_cov(g, SMG_DC_COV_F_REFILL);
      break;
    case 1:
      a0 = dc_addr(g, dc_line(rnd(g, SMG_DC_WIN_LINES), dc_hot_set(g)), n0, 0);
      a1 = dc_addr(g, bad, n1, 0);
      dc_cov(g, SMG_DC_COV_F_REFILL_P1);
      break;
    case 2:
      a0 = dc_addr(g, bad, n0, 0);
      st0 = 1;
      a1 = dc_addr(g, dc_line(rnd(g, SMG_DC_WIN_LINES), dc_hot_set(g)), n1, 0);
      two = chance(g, 50);
      dc_cov(g, SMG_DC_COV_F_WRITE);
      break;
    case 3:
      a0 = SMG_ERR_LO + SMG_DCACHE_LINE * (uint32_t)rnd(g, 1 << 16) + 4u * (uint32_t)rnd(g, 9 - n0);
      st0 = chance(g, 50);
      a1 = dc_addr(g, dc_line(rnd(g, SMG_DC_WIN_LINES), dc_hot_set(g)), n1, 0);
      two = chance(g, 50);
      dc_cov(g, SMG_DC_COV_F_DEVICE);
      break;
    default:
      a0 = chance(g, 50) ? dev_addr(g, n0) : dc_addr(g, dc_line(rnd(g, SMG_DC_WIN_LINES), dc_hot_set(g)), n0, 0);
      a1 = chance(g, 50) ? dev_addr(g, n1) : dc_addr(g, dc_line(rnd(g, SMG_DC_WIN_LINES), dc_hot_set(g)), n1, 0);
      st0 = a0 < SMG_DEVICE_BASE || chance(g, 50);
      st1 = a1 < SMG_DEVICE_BASE || chance(g, 50);
      dc_cov(g, SMG_DC_COV_F_TWO_SIDE);
      break;
  }
  set_tmp(g, u, a0);
  if (two) set_tmp(g, u ^ 1, a1);
  fault_slot(g);
  uint32_t start = smg_here(g->p);
  line_begin(g);
  dc_access(g, u, st0, n0, 0);
  if (two) dc_access(g, u ^ 1, st1, n1, 0);
  dc_fill_line(g);
  line_end(g, g->p);
  fault_close(g, start);
}

/* frame, prologue, end */

void smg_gen_frame(smg_prog_t *p, int main_label) {
  smg_emit_jump(p, main_label);
  smg_endl(p);
  smg_pad_to(p, SMG_EVEC_PC);

  // exception handler: resume at the next 16-byte slot after the faulting line
  smg_line1(p, smg_e_mfs(R_EXC, SMG_SR_EPC));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_AND, R_EXC, R_EXC, 0x7F0));
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_EXC, R_EXC, 16));
  smg_line1(p, smg_e_mts(SMG_SR_EPC, R_EXC));
  smg_line1(p, smg_e_rte());
  smg_pad_to(p, SMG_IVEC_PC);

  // interrupt vectors
  for (int s = 0; s < 64; s++) {
    smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_IRQ, R_IRQ, 1));
    smg_line1(p, smg_e_rti());
    smg_pad_to(p, SMG_IVEC_PC + 16u * (uint32_t)(s + 1));
  }
  smg_pad_to(p, SMG_MAIN_PC);
}

void smg_gen_end(smg_prog_t *p) {
  smg_emit_const(p, SMG_K, R_TMP, SMG_PASS_WORD);
  smg_endl(p);
  smg_line1(p, smg_e_agui(SMG_K, SMG_A_MOV, R_SINK, 0, (int)SMG_RESULT_ADDR));
  smg_line1(p, smg_e_st(SMG_K, 1, SMG_RT_K, R_TMP, R_SINK, SMG_AM_OFF, 0));
  smg_line1(p, smg_e_jump(0));
}

void smg_gen_load(smg_state_t *img, const smg_prog_t *p) {
  for (int i = 0; i < p->n; i++) smg_wr32(img, p->base + 4u * (uint32_t)i, p->words[i]);
}

/* one FP16 or BF16 value, often at the edges of its format */
static uint32_t half_value(gen_t *g) {
  static const uint16_t specials[] = {
      0x0000u, 0x8000u, 0x0001u, 0x8001u, 0x0200u, 0x03FFu, 0x0400u, 0x0401u, 0x7BFFu, 0xFBFFu, 0x7BFEu,
      0x7C00u, 0xFC00u, 0x7E00u, 0xFE01u, 0x7C01u, 0xFD00u, 0x3C00u, 0xBC00u, 0x3C01u, 0x3800u, 0x1000u,
      0x007Fu, 0x0080u, 0x8081u, 0x7F7Fu, 0xFF7Fu, 0x7F80u, 0xFF80u, 0x7FC0u, 0xFFC1u, 0x7F81u, 0xFFA0u,
      0x3F80u, 0xBF80u, 0x3F81u, 0x7000u, 0x7F00u, 0x0C00u, 0x0100u, 0x2000u, 0x5F80u};
  uint32_t sign = (uint32_t)rnd(g, 2) << 15;
  int bf = chance(g, 50);
  switch (rnd(g, 5)) {
    case 0: return specials[rnd(g, (int)(sizeof(specials) / sizeof(specials[0])))];
    case 1: {
      // exponent at either end of the range or around 1
      static const int ends16[] = {0, 1, 2, 13, 14, 15, 16, 28, 29, 30};
      static const int ends8[] = {0, 1, 2, 3, 62, 63, 64, 65, 125, 126, 127, 128, 190, 191, 192, 252, 253, 254};
      if (bf) return sign | ((uint32_t)ends8[rnd(g, 18)] << 7) | (uint32_t)rnd(g, 128);
      return sign | ((uint32_t)ends16[rnd(g, 10)] << 10) | (uint32_t)rnd(g, 1024);
    }
    case 2: {
      // few significand bits, so that sums and products land on ties
      uint32_t m = ((uint32_t)rnd(g, 4) << 2) | (uint32_t)rnd(g, 2);
      if (bf) return sign | ((uint32_t)(112 + rnd(g, 32)) << 7) | (m << 3);
      return sign | ((uint32_t)(8 + rnd(g, 16)) << 10) | (m << 6) | (uint32_t)rnd(g, 2);
    }
    default: return rnd32(g) & 0xFFFFu;
  }
}

/* a binary32 value near the ranges of FP16 and BF16, or on a rounding tie of either */
static uint32_t narrowing_value(gen_t *g) {
  uint32_t sign = (uint32_t)rnd(g, 2) << 31;
  uint32_t e = chance(g, 50) ? (uint32_t)(100 + rnd(g, 45)) : (uint32_t)rnd(g, 256);
  uint32_t low = rnd32(g) & 0xFFFFu;
  switch (rnd(g, 4)) {
    case 0: low = 0x8000u; break;
    case 1: low = (low & ~0x1FFFu) | 0x1000u; break;
    case 2: low = chance(g, 50) ? 0x7FFFu : 0x8001u; break;
    default: break;
  }
  return sign | (e << 23) | (rnd32(g) & 0x007F0000u) | low;
}

static uint32_t table_value(gen_t *g) {
  static const uint32_t specials[] = {0x00000000u, 0x80000000u, 0x7F800000u, 0xFF800000u, 0x7FC00000u,
                                      0x7F800001u, 0x00000001u, 0x007FFFFFu, 0x00800000u, 0x7F7FFFFFu,
                                      0x3F800000u, 0xBF800000u, 0x7FFFFFFFu, 0x80000001u, 0xFFFFFFFFu,
                                      0x00007FFFu, 0x80008000u, 0x7FFF7FFFu};
  switch (rnd(g, 8)) {
    case 0: return specials[rnd(g, 18)];
    case 1: return (uint32_t)(rnd(g, 201) - 100);
    case 2: return ((uint32_t)rnd(g, 2) << 31) | ((uint32_t)(118 + rnd(g, 20)) << 23) | (rnd32(g) & 0x7FFFFF);
    case 3: return (rnd32(g) & 0x00FF00FFu) ^ (chance(g, 50) ? 0xFF00FF00u : 0);
    case 4:
    case 5: return half_value(g) | (half_value(g) << 16);
    case 6: return narrowing_value(g);
    default: return rnd32(g);
  }
}

static void prologue(gen_t *g, smg_state_t *img) {
  smg_prog_t *p = g->p;

  // register values
  for (int i = 0; i < 128; i++) smg_wr32(img, TABLE_ADDR + 4u * (uint32_t)i, table_value(g));
  for (int i = 0; i < 8; i++) {
    uint32_t ptr[2], len[2], base[2];
    for (int u = 0; u < 2; u++) {
      ptr[u] = win_addr(g, 4);
      len[u] = 4u * (uint32_t)(32 + rnd(g, 96));
      base[u] = ptr[u] - 4u * (uint32_t)rnd(g, 32);
    }
    smg_emit_const(p, SMG_J, i, ptr[0]);
    smg_emit_const(p, SMG_K, i, ptr[1]);
    smg_endl(p);
    smg_emit(p, smg_e_immx(base[0] >> 11));
    smg_emit(p, smg_e_agui(SMG_J, SMG_A_MOVB, i, 0, (int)(base[0] & 0x7FF)));
    smg_emit(p, smg_e_immx(base[1] >> 11));
    smg_emit(p, smg_e_agui(SMG_K, SMG_A_MOVB, i, 0, (int)(base[1] & 0x7FF)));
    smg_endl(p);
    smg_line2(p, smg_e_agui(SMG_J, SMG_A_MOVL, i, 0, (int)len[0]), smg_e_agui(SMG_K, SMG_A_MOVL, i, 0, (int)len[1]));
  }
  for (int r = R_MOD; r < 32; r++) {
    uint32_t v[2];
    for (int u = 0; u < 2; u++) {
      if (r < R_BREV)
        v[u] = (uint32_t)(4 * (1 + rnd(g, 16)) * (chance(g, 50) ? 1 : -1));
      else if (r == R_BREV)
        v[u] = 4u << rnd(g, 5);
      else if (r < R_SINK)
        v[u] = rnd32(g);
      else
        v[u] = 0;
    }
    if (r == R_CNT) v[0] = v[1] = 2;
    smg_emit_const(p, SMG_J, r, v[0]);
    smg_emit_const(p, SMG_K, r, v[1]);
    smg_endl(p);
  }
  smg_emit_const(p, SMG_J, R_TMP, TABLE_ADDR);
  smg_emit_const(p, SMG_K, R_TMP, TABLE_ADDR + 256u);
  smg_endl(p);
  for (int i = 0; i < 8; i++)
    smg_line2(p, smg_e_ld(SMG_J, 8, SMG_RT_X, 8 * i, R_TMP, SMG_AM_POST, 16),
              smg_e_ld(SMG_K, 8, SMG_RT_Y, 8 * i, R_TMP, SMG_AM_POST, 16));
  smg_line1(p, smg_e_mac(SMG_BLK_XY, SMG_ACCWR, 0, 0, 4, SMG_SZ_4));
  smg_line1(p, smg_e_mac(SMG_BLK_XY, SMG_ACCWR, 4, 8, 12, SMG_SZ_4));
  smg_line3(p, smg_e_alu(SMG_BLK_XY, SMG_CMP_W, 0, 0, 1, 0), smg_e_agui(SMG_J, SMG_A_CMP, 0, R_SCR, 5),
            smg_e_agu(SMG_K, SMG_A_CMPU, 0, R_SCR, R_SCR + 1));

  // Z from table words 32 to 95 and W from words 0 to 63, then ZA, WA, ZF and WF
  if (g->blocks == 4) {
    static const int zw[3] = {SMG_PF_ZW, SMG_PF_ZW, SMG_PF_ZW};
    smg_emit_const(p, SMG_J, R_TMP, TABLE_ADDR + 128u);
    smg_emit_const(p, SMG_K, R_TMP, TABLE_ADDR);
    smg_endl(p);
    for (int i = 0; i < 8; i++) {
      uint32_t w[2] = {smg_e_ld(SMG_J, 8, SMG_RT_X, 8 * i, R_TMP, SMG_AM_POST, 16),
                       smg_e_ld(SMG_K, 8, SMG_RT_Y, 8 * i, R_TMP, SMG_AM_POST, 16)};
      smg_line_pair(p, 2, w, zw);
    }
    uint32_t acc[3] = {smg_e_mac(SMG_BLK_ZW, SMG_ACCWR, 0, 0, 4, SMG_SZ_4),
                       smg_e_mac(SMG_BLK_ZW, SMG_ACCWR, 4, 8, 12, SMG_SZ_4),
                       smg_e_alu(SMG_BLK_ZW, SMG_CMP_W, 0, 0, 1, 0)};
    for (int i = 0; i < 3; i++) smg_line_pair(p, 1, &acc[i], zw);
  }

  // fp control and interrupts
  set_tmp(g, SMG_J, (uint32_t)rnd(g, 8));
  smg_line1(p, smg_e_mts(SMG_SR_FPCR, R_TMP));
  smg_line1(p, smg_e_mts(SMG_SR_FPSR, R_SINK));
  if (g->irq) {
    set_tmp(g, SMG_J, ~0u);
    smg_line1(p, smg_e_mts(SMG_SR_IMODE0, R_TMP));
    smg_line1(p, smg_e_mts(SMG_SR_IMODE1, R_TMP));
    smg_line1(p, smg_e_mts(SMG_SR_IEN0, R_TMP));
    smg_line1(p, smg_e_mts(SMG_SR_IEN1, R_TMP));
    for (int i = 0; i < 8; i++) {
      set_tmp(g, SMG_J, rnd32(g) & 0x77777777u);
      smg_line1(p, smg_e_mts(SMG_SR_IPRIO0 + i, R_TMP));
    }
    set_tmp(g, SMG_J, SMG_STATUS_IE);
    smg_line1(p, smg_e_mts(SMG_SR_STATUS, R_TMP));
  }
}

static void subroutines(gen_t *g) {
  int over = smg_new_label(g->p);
  smg_emit_jump(g->p, over);
  smg_endl(g->p);
  g->nsubs = 3;
  for (int i = 0; i < g->nsubs; i++) {
    g->subs[i] = smg_new_label(g->p);
    if (chance(g, 50)) smg_align16(g->p);
    smg_bind(g->p, g->subs[i]);
    int n = 1 + rnd(g, 4);
    for (int k = 0; k < n; k++) gen_line(g, g->p);
    line_begin(g);
    g->used[U_SEQ] = 1;
    gen_line_words(g, rnd(g, 3));
    put(g, smg_e_ret());
    line_end(g, g->p);
  }
  smg_bind(g->p, over);

  // code in external memory, reached through the instruction cache
  if (g->xp) {
    g->nxsubs = 3;
    for (int i = 0; i < g->nxsubs; i++) {
      smg_pad_to(g->xp, smg_here(g->xp) + 4u * (uint32_t)rnd(g, 24));
      g->xsubs[i] = smg_here(g->xp);
      int n = 2 + rnd(g, 8);
      for (int k = 0; k < n; k++) gen_line(g, g->xp);
      line_begin(g);
      put(g, smg_e_ret());
      line_end(g, g->xp);
    }
  }
}

static int gen_random(smg_state_t *img, uint32_t seed, int lines, int fpu_en, int icache_en, int irq, int compat,
                      int dcache, smg_gen_stats_t *st) {
  static gen_t g;
  smg_prog_t p, xp;
  memset(&g, 0, sizeof(g));
  memset(st, 0, sizeof(*st));
  g.rng = 0x9E3779B97F4A7C15ull ^ ((uint64_t)seed * 0xD1B54A32D192ED03ull);
  if (!g.rng) g.rng = 1;
  g.fpu = fpu_en;
  g.icache = icache_en;
  g.irq = irq;
  g.compat = compat;
  g.dcache = dcache;
  g.st = st;
  smg_reset(img, SMG_BOOT_PC, fpu_en, icache_en);
  g.blocks = compat ? 2 : smg_blocks(img);
  for (uint32_t a = 0; a < SMG_DMEM_SIZE; a += 4) smg_wr32(img, a, chance(&g, 30) ? table_value(&g) : rnd32(&g));
  smg_wr32(img, SMG_RESULT_ADDR, 0);

  smg_prog_init(&p, SMG_BOOT_PC);
  smg_prog_init(&xp, SMG_EXT_CODE);
  g.p = &p;
  g.xp = icache_en ? &xp : NULL;
  g.sim = (smg_state_t *)calloc(1, sizeof(smg_state_t));
  g.snap = (smg_state_t *)calloc(1, sizeof(smg_state_t));

  int main_label = smg_new_label(&p);
  smg_gen_frame(&p, main_label);
  smg_bind(&p, main_label);
  prologue(&g, img);
  if (g.dcache) {
    set_tmp(&g, SMG_J, SMG_DCCTL_EN);
    smg_line1(&p, smg_e_mts(SMG_SR_DCCTL, R_TMP));
  }
  subroutines(&g);

  smg_copy(g.sim, img);
  seg_t s;
  seg_begin(&g, &s);
  int ok = seg_end(&g, &s);

  while (ok && g.st->lines < lines && smg_here(&p) < SMG_PTCM_BASE + SMG_PTCM_SIZE - 0x800u) {
    int k = rnd(&g, 100);
    int dk = g.dcache && chance(&g, 40) ? rnd(&g, 100) : -1;
    int done = 0;
    for (int t = 0; t < 12 && !done; t++) {
      seg_begin(&g, &s);
      if (dk >= 0) {
        if (dk < 60)
          for (int i = 1 + rnd(&g, 4); i > 0; i--) seg_dcache(&g);
        else if (dk < 75)
          seg_dcctl(&g);
        else
          seg_dcache_fault(&g);
      } else if (k < 30)
        seg_straight(&g);
      else if (k < 44)
        seg_loop(&g);
      else if (k < 50)
        seg_branch(&g);
      else if (k < 53)
        seg_back_loop(&g);
      else if (k < 57)
        seg_call(&g);
      else if (k < 59)
        seg_jumpr(&g);
      else if (k < 62)
        g.xp ? seg_ext_call(&g) : seg_straight(&g);
      else if (k < 66)
        seg_ext(&g);
      else if (k < 75)
        seg_fault(&g);
      else if (k < 80)
        seg_sysreg(&g);
      else if (k < 84)
        seg_recenter(&g);
      else if (k < 86 && g.irq && (g.sim->sr[SMG_SR_STATUS] & SMG_STATUS_IE) &&
               (g.sim->sr[SMG_SR_IEN0] | g.sim->sr[SMG_SR_IEN1]))
        seg_idle(&g);
      // four-block programs make more uncached accesses, so that each pair field is common on each port
      else if (k < 92 && g.blocks == 4)
        seg_ext(&g);
      else
        seg_straight(&g);
      done = seg_end(&g, &s);
      if (!done && t >= 8) k = 0, dk = -1;
    }
    if (!done) {
      seg_begin(&g, &s);
      seg_recenter(&g);
      ok = seg_end(&g, &s);
    }
  }

  seg_begin(&g, &s);

  // clear the MFS sinks, because a counter read into one is known only from the record of its line
  for (int i = 0; i < 4; i++) smg_line1(&p, smg_e_agui(SMG_J, SMG_A_MOV, R_SINK + i, 0, 0));
  smg_gen_end(&p);
  int end_ok = seg_end_at(&g, &s, smg_here(&p) - 4u, 1);
  int fin = smg_prog_finish(&p);
  if (g.xp && smg_prog_finish(&xp)) fin = -1;
  smg_gen_load(img, &p);
  if (g.xp) smg_gen_load(img, &xp);
  st->words = p.n + xp.n;
  st->sim_lines = g.sim_lines;
  smg_free(g.sim);
  smg_free(g.snap);
  free(g.sim);
  free(g.snap);
  smg_prog_free(&p);
  smg_prog_free(&xp);
  return ok && end_ok && fin == 0 ? 0 : -1;
}

int smg_gen_random(smg_state_t *img, uint32_t seed, int lines, int fpu_en, int icache_en, int irq,
                   smg_gen_stats_t *st) {
  return gen_random(img, seed, lines, fpu_en, icache_en, irq, 0, 0, st);
}

int smg_gen_random_compat(smg_state_t *img, uint32_t seed, int lines, int fpu_en, int icache_en, int irq,
                          smg_gen_stats_t *st) {
  return gen_random(img, seed, lines, fpu_en, icache_en, irq, 1, 0, st);
}

int smg_gen_random_dcache(smg_state_t *img, uint32_t seed, int lines, int fpu_en, int icache_en, int irq, int compat,
                          smg_gen_stats_t *st) {
  return gen_random(img, seed, lines, fpu_en, icache_en, irq, compat, 1, st);
}
