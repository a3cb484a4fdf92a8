#include "smg_model.h"

typedef unsigned __int128 u128;

enum { FP_ZERO, FP_FIN, FP_INF, FP_QNAN, FP_SNAN };

typedef struct {
  int cls;
  int sign;
  uint32_t m;
  int e;
} fpv_t;

static fpv_t unpack(uint32_t x) {
  fpv_t v;
  uint32_t exp = (x >> 23) & 0xFF;
  uint32_t frac = x & 0x7FFFFF;
  v.sign = (int)(x >> 31);
  v.m = 0;
  v.e = 0;
  if (exp == 0xFF) {
    v.cls = frac ? ((frac & 0x400000) ? FP_QNAN : FP_SNAN) : FP_INF;
  } else if (exp == 0) {
    v.cls = frac ? FP_FIN : FP_ZERO;
    v.m = frac;
    v.e = -149;
  } else {
    v.cls = FP_FIN;
    v.m = frac | 0x800000;
    v.e = (int)exp - 150;
  }
  return v;
}

static int is_nan(const fpv_t *v) { return v->cls == FP_QNAN || v->cls == FP_SNAN; }

static int bitlen(u128 m) {
  int n = 0;
  uint64_t hi = (uint64_t)(m >> 64);
  if (hi) {
    n = 64;
    m = hi;
  }
  uint64_t lo = (uint64_t)m;
  return lo ? n + 64 - __builtin_clzll(lo) : n;
}

/* m * 2^-sh rounded to an integer; sh may be 0 or negative */
static u128 shift_round(u128 m, int sh, int sign, int rm, int *inexact) {
  if (sh <= 0) {
    *inexact = 0;
    return m << -sh;
  }
  u128 q = sh >= 128 ? 0 : m >> sh;
  u128 rem = sh >= 128 ? m : m - (q << sh);
  int above_half;
  int at_half;
  if (sh - 1 >= 128) {
    above_half = 0;
    at_half = 0;
  } else {
    u128 half = (u128)1 << (sh - 1);
    above_half = rem > half;
    at_half = rem == half;
  }
  int inc = 0;
  switch (rm) {
    case SMG_RM_RTZ: break;
    case SMG_RM_RDN: inc = rem != 0 && sign; break;
    case SMG_RM_RUP: inc = rem != 0 && !sign; break;
    case SMG_RM_RMM: inc = above_half || at_half; break;
    default: inc = above_half || (at_half && (q & 1)); break;
  }
  *inexact = rem != 0;
  return q + (u128)inc;
}

static uint32_t overflow_result(int sign, int rm) {
  int to_inf;
  switch (rm) {
    case SMG_RM_RTZ: to_inf = 0; break;
    case SMG_RM_RDN: to_inf = sign; break;
    case SMG_RM_RUP: to_inf = !sign; break;
    default: to_inf = 1; break;
  }
  return ((uint32_t)sign << 31) | (to_inf ? 0x7F800000u : 0x7F7FFFFFu);
}

/* value (-1)^sign * m * 2^e, m nonzero, rounded once to binary32 */
static uint32_t round_pack(int sign, u128 m, int e, int rm, unsigned *fl) {
  int etop = e + bitlen(m) - 1;
  int lsb = etop - 23;
  if (lsb < -149) lsb = -149;
  int inexact;
  u128 sig = shift_round(m, lsb - e, sign, rm, &inexact);
  if (sig >> 24) {
    sig >>= 1;
    lsb++;
  }
  if (sig >= 0x800000 && lsb + 150 >= 255) {
    *fl |= SMG_FP_OF | SMG_FP_NX;
    return overflow_result(sign, rm);
  }

  // tininess after rounding, unbounded exponent
  if (inexact) {
    *fl |= SMG_FP_NX;
    if (etop < -126) {
      int inexact_u;
      u128 sig_u = shift_round(m, etop - 23 - e, sign, rm, &inexact_u);
      int tiny = !((sig_u >> 24) && etop + 1 >= -126);
      if (tiny) *fl |= SMG_FP_UF;
    }
  }
  return ((uint32_t)sign << 31) + ((uint32_t)(lsb + 149) << 23) + (uint32_t)sig;
}

static uint32_t zero_sum(int s1, int s2, int rm) {
  if (s1 == s2) return (uint32_t)s1 << 31;
  return rm == SMG_RM_RDN ? 0x80000000u : 0;
}

/* exact sum of two nonzero finite terms, rounded once */
static uint32_t add_terms(int s1, u128 m1, int e1, int s2, u128 m2, int e2, int rm, unsigned *fl) {
  int t1 = e1 + bitlen(m1);
  int t2 = e2 + bitlen(m2);
  if (t1 < t2) {
    int ts = s1;
    s1 = s2;
    s2 = ts;
    u128 tm = m1;
    m1 = m2;
    m2 = tm;
    int te = e1;
    e1 = e2;
    e2 = te;
    te = t1;
    t1 = t2;
    t2 = te;
  }

  // a term far below the rounding point only acts as a sticky bit
  if (t1 - t2 > 60) {
    m2 = 1;
    e2 = t1 - 100;
  }
  int e = e1 < e2 ? e1 : e2;
  u128 a = m1 << (e1 - e);
  u128 b = m2 << (e2 - e);
  u128 m;
  int sign;
  if (s1 == s2) {
    m = a + b;
    sign = s1;
  } else if (a >= b) {
    m = a - b;
    sign = s1;
  } else {
    m = b - a;
    sign = s2;
  }
  if (m == 0) return rm == SMG_RM_RDN ? 0x80000000u : 0;
  return round_pack(sign, m, e, rm, fl);
}

uint32_t smg_fp_fma(uint32_t a, uint32_t b, uint32_t c, int rm, unsigned *fl) {
  fpv_t va = unpack(a);
  fpv_t vb = unpack(b);
  fpv_t vc = unpack(c);
  int zero_inf = (va.cls == FP_INF && vb.cls == FP_ZERO) || (va.cls == FP_ZERO && vb.cls == FP_INF);
  if (va.cls == FP_SNAN || vb.cls == FP_SNAN || vc.cls == FP_SNAN) *fl |= SMG_FP_NV;
  if (is_nan(&va) || is_nan(&vb) || is_nan(&vc)) {
    if (zero_inf) *fl |= SMG_FP_NV;
    return SMG_FP_DNAN;
  }
  if (zero_inf) {
    *fl |= SMG_FP_NV;
    return SMG_FP_DNAN;
  }
  int ps = va.sign ^ vb.sign;
  if (va.cls == FP_INF || vb.cls == FP_INF) {
    if (vc.cls == FP_INF && vc.sign != ps) {
      *fl |= SMG_FP_NV;
      return SMG_FP_DNAN;
    }
    return ((uint32_t)ps << 31) | 0x7F800000u;
  }
  if (vc.cls == FP_INF) return c;
  if (va.cls == FP_ZERO || vb.cls == FP_ZERO) {
    if (vc.cls == FP_ZERO) return zero_sum(ps, vc.sign, rm);
    return c;
  }
  u128 pm = (u128)va.m * vb.m;
  int pe = va.e + vb.e;
  if (vc.cls == FP_ZERO) return round_pack(ps, pm, pe, rm, fl);
  return add_terms(ps, pm, pe, vc.sign, vc.m, vc.e, rm, fl);
}

uint32_t smg_fp_add(uint32_t a, uint32_t b, int rm, unsigned *fl) {
  fpv_t va = unpack(a);
  fpv_t vb = unpack(b);
  if (va.cls == FP_SNAN || vb.cls == FP_SNAN) *fl |= SMG_FP_NV;
  if (is_nan(&va) || is_nan(&vb)) return SMG_FP_DNAN;
  if (va.cls == FP_INF && vb.cls == FP_INF && va.sign != vb.sign) {
    *fl |= SMG_FP_NV;
    return SMG_FP_DNAN;
  }
  if (va.cls == FP_INF) return a;
  if (vb.cls == FP_INF) return b;
  if (va.cls == FP_ZERO && vb.cls == FP_ZERO) return zero_sum(va.sign, vb.sign, rm);
  if (va.cls == FP_ZERO) return b;
  if (vb.cls == FP_ZERO) return a;
  return add_terms(va.sign, va.m, va.e, vb.sign, vb.m, vb.e, rm, fl);
}

uint32_t smg_fp_mul(uint32_t a, uint32_t b, int rm, unsigned *fl) {
  fpv_t va = unpack(a);
  fpv_t vb = unpack(b);
  int zero_inf = (va.cls == FP_INF && vb.cls == FP_ZERO) || (va.cls == FP_ZERO && vb.cls == FP_INF);
  if (va.cls == FP_SNAN || vb.cls == FP_SNAN) *fl |= SMG_FP_NV;
  if (is_nan(&va) || is_nan(&vb)) return SMG_FP_DNAN;
  if (zero_inf) {
    *fl |= SMG_FP_NV;
    return SMG_FP_DNAN;
  }
  int ps = va.sign ^ vb.sign;
  if (va.cls == FP_INF || vb.cls == FP_INF) return ((uint32_t)ps << 31) | 0x7F800000u;
  if (va.cls == FP_ZERO || vb.cls == FP_ZERO) return (uint32_t)ps << 31;
  return round_pack(ps, (u128)va.m * vb.m, va.e + vb.e, rm, fl);
}

/* total order of numbers with -0 below +0; both operands are numbers */
static int num_less(uint32_t a, uint32_t b) {
  int sa = (int)(a >> 31);
  int sb = (int)(b >> 31);
  uint32_t ma = a & 0x7FFFFFFF;
  uint32_t mb = b & 0x7FFFFFFF;
  if (sa != sb) return sa;
  return sa ? ma > mb : ma < mb;
}

static uint32_t minmax(uint32_t a, uint32_t b, int want_max, unsigned *fl) {
  fpv_t va = unpack(a);
  fpv_t vb = unpack(b);
  if (va.cls == FP_SNAN || vb.cls == FP_SNAN) *fl |= SMG_FP_NV;
  if (is_nan(&va) && is_nan(&vb)) return SMG_FP_DNAN;
  if (is_nan(&va)) return b;
  if (is_nan(&vb)) return a;
  int a_less = num_less(a, b);
  if (want_max) return a_less ? b : a;
  return a_less ? a : b;
}

uint32_t smg_fp_min(uint32_t a, uint32_t b, unsigned *fl) { return minmax(a, b, 0, fl); }

uint32_t smg_fp_max(uint32_t a, uint32_t b, unsigned *fl) { return minmax(a, b, 1, fl); }

int smg_fp_cmp(uint32_t a, uint32_t b, unsigned *fl) {
  fpv_t va = unpack(a);
  fpv_t vb = unpack(b);
  if (va.cls == FP_SNAN || vb.cls == FP_SNAN) *fl |= SMG_FP_NV;
  if (is_nan(&va) || is_nan(&vb)) return SMG_FCMP_UN;
  if (va.cls == FP_ZERO && vb.cls == FP_ZERO) return SMG_FCMP_EQ;
  if (a == b) return SMG_FCMP_EQ;
  return num_less(a, b) ? SMG_FCMP_LT : SMG_FCMP_GT;
}

/* a x 2^scale rounded to int32 by rm */
uint32_t smg_fp_to_int(uint32_t a, int scale, int rm, unsigned *fl) {
  fpv_t v = unpack(a);
  if (is_nan(&v)) {
    *fl |= SMG_FP_NV;
    return 0x7FFFFFFFu;
  }
  if (v.cls == FP_INF) {
    *fl |= SMG_FP_NV;
    return v.sign ? 0x80000000u : 0x7FFFFFFFu;
  }
  if (v.cls == FP_ZERO) return 0;
  int e = v.e + scale;
  u128 q;
  int inexact = 0;
  if (e > 40) {
    *fl |= SMG_FP_NV;
    return v.sign ? 0x80000000u : 0x7FFFFFFFu;
  }
  q = shift_round(v.m, -e, v.sign, rm, &inexact);
  if ((!v.sign && q > 0x7FFFFFFF) || (v.sign && q > 0x80000000u)) {
    *fl |= SMG_FP_NV;
    return v.sign ? 0x80000000u : 0x7FFFFFFFu;
  }
  if (inexact) *fl |= SMG_FP_NX;
  uint32_t r = (uint32_t)q;
  return v.sign ? (uint32_t)(0u - r) : r;
}

/* int32 a x 2^scale rounded once */
uint32_t smg_fp_from_int(uint32_t a, int scale, int rm, unsigned *fl) {
  if (a == 0) return 0;
  int sign = (int)(a >> 31);
  uint32_t mag = sign ? 0u - a : a;
  return round_pack(sign, mag, scale, rm, fl);
}
