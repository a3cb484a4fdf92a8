#include "smg_model.h"

/* operation codes shared with tb_fma_half */
enum {
  HOP_ADD,
  HOP_SUB,
  HOP_MUL,
  HOP_FMA,
  HOP_FMS,
  HOP_FNMA,
  HOP_FNMS,
  HOP_MIN,
  HOP_MAX,
  HOP_ABS,
  HOP_NEG,
  HOP_CMP,
  HOP_NARROW
};

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif
unsigned smg_half_tb_ref(int op, int fmt, unsigned a, unsigned b, unsigned c, unsigned w, int rm,
                         unsigned *flags);
#ifdef __cplusplus
}
#endif

/* the expected half result, or the SMG_FCMP_* code of a compare; flags as in FPSR */
unsigned smg_half_tb_ref(int op, int fmt, unsigned a, unsigned b, unsigned c, unsigned w, int rm,
                         unsigned *flags) {
  uint16_t ha = (uint16_t)a;
  uint16_t hb = (uint16_t)b;
  uint16_t hc = (uint16_t)c;
  unsigned fl = 0;
  unsigned result = 0;
  switch (op) {
    case HOP_ADD: result = smg_half_add(fmt, ha, hb, rm, &fl); break;
    case HOP_SUB: result = smg_half_sub(fmt, ha, hb, rm, &fl); break;
    case HOP_MUL: result = smg_half_mul(fmt, ha, hb, rm, &fl); break;
    case HOP_FMA: result = smg_half_fma(fmt, ha, hb, hc, rm, &fl); break;
    case HOP_FMS: result = smg_half_fms(fmt, ha, hb, hc, rm, &fl); break;
    case HOP_FNMA: result = smg_half_fnma(fmt, ha, hb, hc, rm, &fl); break;
    case HOP_FNMS: result = smg_half_fnms(fmt, ha, hb, hc, rm, &fl); break;
    case HOP_MIN: result = smg_half_min(fmt, ha, hb, &fl); break;
    case HOP_MAX: result = smg_half_max(fmt, ha, hb, &fl); break;
    case HOP_ABS: result = smg_half_abs(ha); break;
    case HOP_NEG: result = smg_half_neg(ha); break;
    case HOP_CMP: result = (unsigned)smg_half_cmp(fmt, ha, hb, &fl); break;
    case HOP_NARROW: result = smg_half_from_fp32(fmt, w, rm, &fl); break;
    default: fl = 0xFFFFFFFFu; break;
  }
  *flags = fl;
  return result;
}
