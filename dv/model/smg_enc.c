#include "smg_enc.h"

#include <stdlib.h>
#include <string.h>

static uint32_t f(uint32_t v, int lo, int width) { return (v & ((1u << width) - 1u)) << lo; }

static uint32_t cmp_fmt(int cls, int blk, int op, int rd, int rs1, int rs2, int sz) {
  return f((uint32_t)cls, 28, 3) | f((uint32_t)blk, 26, 2) | f((uint32_t)op, 20, 6) | f((uint32_t)rd, 14, 6) |
         f((uint32_t)rs1, 8, 6) | f((uint32_t)rs2, 2, 6) | f((uint32_t)sz, 0, 2);
}

uint32_t smg_e_alu(int blk, int op, int rd, int rs1, int rs2, int sz) { return cmp_fmt(1, blk, op, rd, rs1, rs2, sz); }

uint32_t smg_e_movi(int blk, int rd, int imm12, int sz) {
  return f(1, 28, 3) | f((uint32_t)blk, 26, 2) | f(0x35, 20, 6) | f((uint32_t)rd, 14, 6) |
         f((uint32_t)imm12, 2, 12) | f((uint32_t)sz, 0, 2);
}

uint32_t smg_e_shf(int blk, int op, int rd, int rs1, int rs2, int sz) { return cmp_fmt(2, blk, op, rd, rs1, rs2, sz); }

uint32_t smg_e_shfi(int blk, int op, int rd, int rs1, int amount, int sz) {
  return cmp_fmt(2, blk, op, rd, rs1, amount, sz);
}

uint32_t smg_e_mac(int blk, int op, int rd, int rs1, int rs2, int sz) { return cmp_fmt(3, blk, op, rd, rs1, rs2, sz); }

uint32_t smg_e_hfp(int blk, int op, int rd, int rs1, int rs2, int sz) { return cmp_fmt(6, blk, op, rd, rs1, rs2, sz); }

uint32_t smg_e_agu(int unit, int op, int rd, int rs1, int rs2) {
  return f(4, 28, 3) | f((uint32_t)unit, 27, 1) | f((uint32_t)op, 22, 5) | f((uint32_t)rd, 17, 5) |
         f((uint32_t)rs1, 12, 5) | f((uint32_t)rs2, 0, 11);
}

uint32_t smg_e_agui(int unit, int op, int rd, int rs1, int imm11) {
  return smg_e_agu(unit, op, rd, rs1, 0) | f(1, 11, 1) | f((uint32_t)imm11, 0, 11);
}

static int words_code(int words) { return words >= 8 ? 3 : words >= 4 ? 2 : words >= 2 ? 1 : 0; }

uint32_t smg_e_mem(int unit, int store, int words, int route, int dab, int reg, int ptr, int mode, int imm6) {
  return f(5, 28, 3) | f((uint32_t)unit, 27, 1) | f((uint32_t)store, 26, 1) | f((uint32_t)words_code(words), 24, 2) |
         f((uint32_t)route, 21, 3) | f((uint32_t)dab, 20, 1) | f((uint32_t)reg, 14, 6) | f((uint32_t)ptr, 9, 5) |
         f((uint32_t)mode, 6, 3) | f((uint32_t)imm6, 0, 6);
}

uint32_t smg_e_ld(int unit, int words, int route, int reg, int ptr, int mode, int imm6) {
  return smg_e_mem(unit, 0, words, route, 0, reg, ptr, mode, imm6);
}

uint32_t smg_e_ldd(int unit, int words, int route, int reg, int ptr, int mode, int imm6) {
  return smg_e_mem(unit, 0, words, route, 1, reg, ptr, mode, imm6);
}

uint32_t smg_e_st(int unit, int words, int route, int reg, int ptr, int mode, int imm6) {
  return smg_e_mem(unit, 1, words, route, 0, reg, ptr, mode, imm6);
}

uint32_t smg_e_seq(int op, uint32_t payload) { return f(0, 28, 3) | f((uint32_t)op, 24, 4) | f(payload, 0, 24); }
uint32_t smg_e_nop(void) { return smg_e_seq(SMG_S_NOP, 0); }
uint32_t smg_e_jump(int32_t off) { return smg_e_seq(SMG_S_JUMP, (uint32_t)off); }
uint32_t smg_e_call(int32_t off) { return smg_e_seq(SMG_S_CALL, (uint32_t)off); }
uint32_t smg_e_jumpr(int file, int reg) { return smg_e_seq(SMG_S_JUMPR, f((uint32_t)file, 5, 1) | f((uint32_t)reg, 0, 5)); }
uint32_t smg_e_callr(int file, int reg) { return smg_e_seq(SMG_S_CALLR, f((uint32_t)file, 5, 1) | f((uint32_t)reg, 0, 5)); }
uint32_t smg_e_ret(void) { return smg_e_seq(SMG_S_RET, 0); }

uint32_t smg_e_br(int cond, int invert, int32_t off) {
  return smg_e_seq(SMG_S_BR, f((uint32_t)invert, 23, 1) | f((uint32_t)cond, 19, 4) | f((uint32_t)off, 0, 19));
}

uint32_t smg_e_loop(int num, int count_reg, int count, int end_off) {
  uint32_t c = count_reg ? f((uint32_t)count, 17, 5) : f((uint32_t)count, 12, 10);
  return smg_e_seq(SMG_S_LOOP, f((uint32_t)num, 23, 1) | f((uint32_t)count_reg, 22, 1) | c | f((uint32_t)end_off, 0, 12));
}

uint32_t smg_e_mts(int sysreg, int jreg) { return smg_e_seq(SMG_S_MTS, f((uint32_t)sysreg, 16, 8) | f((uint32_t)jreg, 0, 5)); }
uint32_t smg_e_mfs(int jreg, int sysreg) { return smg_e_seq(SMG_S_MFS, f((uint32_t)sysreg, 16, 8) | f((uint32_t)jreg, 0, 5)); }
uint32_t smg_e_idle(void) { return smg_e_seq(SMG_S_IDLE, 0); }
uint32_t smg_e_trap(int code) { return smg_e_seq(SMG_S_TRAP, (uint32_t)code & 0xFF); }
uint32_t smg_e_rti(void) { return smg_e_seq(SMG_S_RTI, 0); }
uint32_t smg_e_rte(void) { return smg_e_seq(SMG_S_RTE, 0); }
uint32_t smg_e_immx(uint32_t hi) { return f(7, 28, 3) | (hi & 0x0FFFFFFFu); }

uint32_t smg_e_pair(int p1, int p2, int p3) {
  return smg_e_seq(SMG_S_PAIR, f((uint32_t)p3, 4, 2) | f((uint32_t)p2, 2, 2) | f((uint32_t)p1, 0, 2));
}

/* builder */

void smg_prog_init(smg_prog_t *p, uint32_t base) {
  memset(p, 0, sizeof(*p));
  p->base = base;
  p->cap = 1024;
  p->words = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)p->cap);
}

void smg_prog_free(smg_prog_t *p) {
  free(p->words);
  p->words = NULL;
}

uint32_t smg_here(const smg_prog_t *p) { return p->base + 4u * (uint32_t)p->n; }

uint32_t smg_line_pc(const smg_prog_t *p) { return p->base + 4u * (uint32_t)p->line_start; }

void smg_emit(smg_prog_t *p, uint32_t w) {
  if (p->n == p->cap) {
    p->cap *= 2;
    p->words = (uint32_t *)realloc(p->words, sizeof(uint32_t) * (size_t)p->cap);
  }
  p->words[p->n++] = w & 0x7FFFFFFFu;
}

void smg_endl(smg_prog_t *p) {
  if (p->n > p->line_start) p->words[p->n - 1] |= 0x80000000u;
  p->line_start = p->n;
}

void smg_line(smg_prog_t *p, int n, const uint32_t *w) {
  for (int i = 0; i < n; i++) smg_emit(p, w[i]);
  smg_endl(p);
}

void smg_line1(smg_prog_t *p, uint32_t a) {
  smg_emit(p, a);
  smg_endl(p);
}

void smg_line2(smg_prog_t *p, uint32_t a, uint32_t b) {
  smg_emit(p, a);
  smg_emit(p, b);
  smg_endl(p);
}

void smg_line3(smg_prog_t *p, uint32_t a, uint32_t b, uint32_t c) {
  smg_emit(p, a);
  smg_emit(p, b);
  smg_emit(p, c);
  smg_endl(p);
}

void smg_line4(smg_prog_t *p, uint32_t a, uint32_t b, uint32_t c, uint32_t d) {
  smg_emit(p, a);
  smg_emit(p, b);
  smg_emit(p, c);
  smg_emit(p, d);
  smg_endl(p);
}

/* a line of a pair prefix and n words, word i with pair field fields[i] */
void smg_line_pair(smg_prog_t *p, int n, const uint32_t *w, const int *fields) {
  int pf[3] = {0, 0, 0};
  for (int i = 0; i < n && i < 3; i++) pf[i] = fields[i];
  smg_emit(p, smg_e_pair(pf[0], pf[1], pf[2]));
  smg_line(p, n, w);
}

void smg_align16(smg_prog_t *p) {
  while (smg_here(p) & 15) smg_line1(p, smg_e_nop());
}

void smg_pad_to(smg_prog_t *p, uint32_t addr) {
  while (smg_here(p) < addr) smg_line1(p, smg_e_nop());
}

int smg_new_label(smg_prog_t *p) {
  if (p->nlabels == SMG_LABEL_MAX) {
    p->error = 1;
    return 0;
  }
  p->label[p->nlabels] = 0xFFFFFFFFu;
  return p->nlabels++;
}

void smg_bind(smg_prog_t *p, int label) { p->label[label] = smg_here(p); }

void smg_bind_last(smg_prog_t *p, int label) { p->label[label] = smg_here(p) - 4u; }

uint32_t smg_label_addr(const smg_prog_t *p, int label) { return p->label[label]; }

static void fix_add(smg_prog_t *p, int kind, int label) {
  if (p->nfix == SMG_FIX_MAX) {
    p->error = 1;
    return;
  }
  p->fix[p->nfix].kind = kind;
  p->fix[p->nfix].at = p->n - 1;
  p->fix[p->nfix].label = label;
  p->fix[p->nfix].line_pc = smg_line_pc(p);
  p->nfix++;
}

void smg_emit_jump(smg_prog_t *p, int label) {
  smg_emit(p, smg_e_jump(0));
  fix_add(p, SMG_FIX_OFF24, label);
}

void smg_emit_call(smg_prog_t *p, int label) {
  smg_emit(p, smg_e_call(0));
  fix_add(p, SMG_FIX_OFF24, label);
}

void smg_emit_br(smg_prog_t *p, int cond, int invert, int label) {
  smg_emit(p, smg_e_br(cond, invert, 0));
  fix_add(p, SMG_FIX_OFF19, label);
}

void smg_emit_loop(smg_prog_t *p, int num, int count_reg, int count, int end_label) {
  smg_emit(p, smg_e_loop(num, count_reg, count, 0));
  fix_add(p, SMG_FIX_LOOP, end_label);
}

/* IMMX + MOV of a label address into J or K reg; two instructions of the current line */
void smg_emit_addr(smg_prog_t *p, int unit, int reg, int label) {
  smg_emit(p, smg_e_immx(0));
  smg_emit(p, smg_e_agui(unit, SMG_A_MOV, reg, 0, 0));
  fix_add(p, SMG_FIX_ABS, label);
}

void smg_emit_const(smg_prog_t *p, int unit, int reg, uint32_t value) {
  smg_emit(p, smg_e_immx(value >> 11));
  smg_emit(p, smg_e_agui(unit, SMG_A_MOV, reg, 0, (int)(value & 0x7FF)));
}

/* resolves every fixup whose label is bound; returns the number left */
int smg_prog_resolve(smg_prog_t *p) {
  int left = 0;
  for (int i = 0; i < p->nfix; i++) {
    uint32_t t = p->label[p->fix[i].label];
    int at = p->fix[i].at;
    if (t == 0xFFFFFFFFu) {
      left++;
      continue;
    }
    int32_t off = (int32_t)(t - p->fix[i].line_pc) / 4;
    uint32_t *w = &p->words[at];
    switch (p->fix[i].kind) {
      case SMG_FIX_OFF24:
        if (off < -(1 << 23) || off >= (1 << 23)) p->error = 1;
        *w = (*w & ~0xFFFFFFu) | ((uint32_t)off & 0xFFFFFFu);
        break;
      case SMG_FIX_OFF19:
        if (off < -(1 << 18) || off >= (1 << 18)) p->error = 1;
        *w = (*w & ~0x7FFFFu) | ((uint32_t)off & 0x7FFFFu);
        break;
      case SMG_FIX_LOOP:
        if (off < 0 || off > 0xFFF) p->error = 1;
        *w = (*w & ~0xFFFu) | ((uint32_t)off & 0xFFFu);
        break;
      default:
        p->words[at - 1] = (p->words[at - 1] & 0x80000000u) | smg_e_immx(t >> 11);
        *w = (*w & ~0x7FFu) | (t & 0x7FFu);
        break;
    }
  }
  return left;
}

int smg_prog_finish(smg_prog_t *p) {
  if (smg_prog_resolve(p)) p->error = 1;
  return p->error ? -1 : 0;
}

void smg_prog_truncate(smg_prog_t *p, int n, int nfix, int nlabels) {
  p->n = n;
  p->line_start = n;
  p->nfix = nfix;
  p->nlabels = nlabels;
}
