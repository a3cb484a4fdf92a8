#include "kernels_b4.h"

/* J registers of the measurement, clear of the kernels' pointers and of the frame's J28 to J31 */
#define R_BEGIN 16
#define R_END 20
#define R_INFO 24
#define R_MARK 25
#define R_MARK_PTR 26

void b4_add(b4_line_t *l, uint32_t w, int pf) {
  l->w[l->n] = w;
  l->pf[l->n] = pf;
  l->n++;
}

static int has_pair(const b4_line_t *l) {
  for (int i = 0; i < l->n; i++)
    if (l->pf[i] != 0) return 1;
  return 0;
}

void b4_emit(smg_prog_t *p, const b4_line_t *l) {
  if (l->n == 0)
    smg_line1(p, smg_e_nop());
  else if (has_pair(l))
    smg_line_pair(p, l->n, l->w, l->pf);
  else
    smg_line(p, l->n, l->w);
}

/* the line that starts a loop, padded so that the body starts on a 16-byte boundary */
void b4_emit_with_loop(smg_prog_t *p, const b4_line_t *l, int num, int count, int end_label) {
  int words = l->n + 1 + has_pair(l);
  while ((smg_here(p) + 4u * (uint32_t)words) & 15u) smg_line1(p, smg_e_nop());
  if (has_pair(l)) smg_emit(p, smg_e_pair(l->pf[0], l->n > 1 ? l->pf[1] : 0, l->n > 2 ? l->pf[2] : 0));
  for (int i = 0; i < l->n; i++) smg_emit(p, l->w[i]);
  smg_emit_loop(p, num, 0, count, end_label);
  smg_endl(p);
}

void b4_info_init(smg_state_t *img, uint32_t kind, uint32_t size1, uint32_t size2, uint32_t in1, uint32_t in2,
                  uint32_t out, uint32_t useful, uint32_t peak, int passes) {
  const uint32_t head[B4_INFO_PASS0] = {kind, size1, size2, in1, in2, out, useful, peak, (uint32_t)passes};
  for (int i = 0; i < B4_INFO_WORDS; i++)
    smg_wr32(img, B4_INFO_ADDR + 4u * (uint32_t)i, i < B4_INFO_PASS0 ? head[i] : 0xFFFFFFFFu);
  smg_wr32(img, B4_MARK_ADDR, 0);
}

// the cycle counter is read last before the kernel and first after it
void b4_counters_begin(smg_prog_t *p, int ops_sysreg) {
  smg_line1(p, smg_e_mfs(R_BEGIN + 1, SMG_SR_LINES));
  smg_line1(p, smg_e_mfs(R_BEGIN + 2, ops_sysreg));
  smg_line1(p, smg_e_mfs(R_BEGIN, SMG_SR_CYCLE_LO));
}

void b4_counters_end(smg_prog_t *p, int ops_sysreg, int pass) {
  smg_line1(p, smg_e_mfs(R_END, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_mfs(R_END + 1, SMG_SR_LINES));
  smg_line1(p, smg_e_mfs(R_END + 2, ops_sysreg));
  smg_emit_const(p, SMG_J, R_INFO, B4_INFO_ADDR + 4u * (uint32_t)(B4_INFO_PASS0 + B4_INFO_PASS_WORDS * pass));
  smg_endl(p);
  for (int i = 0; i < 3; i++) smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_END + i, R_END + i, R_BEGIN + i));
  for (int i = 0; i < 3; i++) smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, R_END + i, R_INFO, SMG_AM_POST, 2));
}

void b4_mark(smg_prog_t *p, uint32_t value) {
  smg_emit_const(p, SMG_J, R_MARK, value);
  smg_endl(p);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_MOV, R_MARK_PTR, 0, (int)B4_MARK_ADDR));
  smg_line1(p, smg_e_st(SMG_J, 1, SMG_RT_J, R_MARK, R_MARK_PTR, SMG_AM_OFF, 0));
}

/* a one-line loop of about the given number of cycles */
void b4_wait(smg_prog_t *p, int cycles) {
  int end = smg_new_label(p);
  while ((smg_here(p) + 4u) & 15u) smg_line1(p, smg_e_nop());
  smg_emit_loop(p, 0, 0, cycles, end);
  smg_endl(p);
  smg_line1(p, smg_e_nop());
  smg_bind_last(p, end);
}
