#include "smg_model.h"

typedef unsigned __int128 u128;

enum { HALF_ZERO, HALF_FIN, HALF_INF, HALF_QNAN, HALF_SNAN };

/* binary32 shares the rounding code, so it is a third format here */
enum { FORMAT_FP32 = 2 };

typedef struct {
  int frac_bits;
  int exp_bits;
  int bias;
} format_t;

static const format_t formats[3] = {
    [SMG_HALF_FP16] = {10, 5, 15},
    [SMG_HALF_BF16] = {7, 8, 127},
    [FORMAT_FP32] = {23, 8, 127},
};

typedef struct {
  int cls;
  int sign;
  uint32_t m;
  int e;
} value_t;

static int sign_shift(const format_t *f) { return f->frac_bits + f->exp_bits; }

static uint32_t exp_ones(const format_t *f) { return (1u << f->exp_bits) - 1; }

static uint32_t inf_bits(const format_t *f) { return exp_ones(f) << f->frac_bits; }

static uint32_t default_nan(const format_t *f) { return inf_bits(f) | (1u << (f->frac_bits - 1)); }

/* exponent of the lsb of the smallest subnormal */
static int lsb_min(const format_t *f) { return 1 - f->bias - f->frac_bits; }

static value_t unpack(const format_t *f, uint32_t x) {
  value_t v;
  uint32_t frac_mask = (1u << f->frac_bits) - 1;
  uint32_t exp = (x >> f->frac_bits) & exp_ones(f);
  uint32_t frac = x & frac_mask;
  v.sign = (int)((x >> sign_shift(f)) & 1);
  v.m = 0;
  v.e = 0;
  if (exp == exp_ones(f)) {
    v.cls = frac ? ((frac >> (f->frac_bits - 1)) ? HALF_QNAN : HALF_SNAN) : HALF_INF;
  } else if (exp == 0) {
    v.cls = frac ? HALF_FIN : HALF_ZERO;
    v.m = frac;
    v.e = lsb_min(f);
  } else {
    v.cls = HALF_FIN;
    v.m = frac | (frac_mask + 1);
    v.e = (int)exp + lsb_min(f) - 1;
  }
  return v;
}

static int is_nan(const value_t *v) { return v->cls == HALF_QNAN || v->cls == HALF_SNAN; }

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
  int above_half = 0;
  int at_half = 0;
  if (sh - 1 < 128) {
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

static uint32_t overflow_result(const format_t *f, int sign, int rm) {
  int to_inf;
  switch (rm) {
    case SMG_RM_RTZ: to_inf = 0; break;
    case SMG_RM_RDN: to_inf = sign; break;
    case SMG_RM_RUP: to_inf = !sign; break;
    default: to_inf = 1; break;
  }
  uint32_t mag = to_inf ? inf_bits(f) : inf_bits(f) - 1;
  return ((uint32_t)sign << sign_shift(f)) | mag;
}

/* value (-1)^sign * m * 2^e, m nonzero, rounded once to format f */
static uint32_t round_pack(const format_t *f, int sign, u128 m, int e, int rm, unsigned *fl) {
  int p = f->frac_bits;
  int emin = 1 - f->bias;
  int etop = e + bitlen(m) - 1;
  int lsb = etop - p;
  if (lsb < lsb_min(f)) lsb = lsb_min(f);
  int inexact;
  u128 sig = shift_round(m, lsb - e, sign, rm, &inexact);
  if (sig >> (p + 1)) {
    sig >>= 1;
    lsb++;
  }
  if ((sig >> p) && lsb + p + f->bias >= (int)exp_ones(f)) {
    *fl |= SMG_FP_OF | SMG_FP_NX;
    return overflow_result(f, sign, rm);
  }

  // tininess after rounding, unbounded exponent
  if (inexact) {
    *fl |= SMG_FP_NX;
    if (etop < emin) {
      int inexact_unbounded;
      u128 sig_unbounded = shift_round(m, etop - p - e, sign, rm, &inexact_unbounded);
      int tiny = !((sig_unbounded >> (p + 1)) && etop + 1 >= emin);
      if (tiny) *fl |= SMG_FP_UF;
    }
  }
  return ((uint32_t)sign << sign_shift(f)) + ((uint32_t)(lsb - lsb_min(f)) << p) + (uint32_t)sig;
}

static uint32_t zero_sum(const format_t *f, int s1, int s2, int rm) {
  if (s1 == s2) return (uint32_t)s1 << sign_shift(f);
  return rm == SMG_RM_RDN ? 1u << sign_shift(f) : 0;
}

/* exact sum of two nonzero finite terms, rounded once */
static uint32_t add_terms(const format_t *f, int s1, u128 m1, int e1, int s2, u128 m2, int e2, int rm,
                          unsigned *fl) {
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
  if (m == 0) return zero_sum(f, 0, 1, rm);
  return round_pack(f, sign, m, e, rm, fl);
}

static uint32_t fma_any(const format_t *f, uint32_t a, uint32_t b, uint32_t c, int rm, unsigned *fl) {
  value_t va = unpack(f, a);
  value_t vb = unpack(f, b);
  value_t vc = unpack(f, c);
  int zero_inf = (va.cls == HALF_INF && vb.cls == HALF_ZERO) || (va.cls == HALF_ZERO && vb.cls == HALF_INF);
  if (va.cls == HALF_SNAN || vb.cls == HALF_SNAN || vc.cls == HALF_SNAN) *fl |= SMG_FP_NV;
  if (is_nan(&va) || is_nan(&vb) || is_nan(&vc)) {
    if (zero_inf) *fl |= SMG_FP_NV;
    return default_nan(f);
  }
  if (zero_inf) {
    *fl |= SMG_FP_NV;
    return default_nan(f);
  }
  int ps = va.sign ^ vb.sign;
  if (va.cls == HALF_INF || vb.cls == HALF_INF) {
    if (vc.cls == HALF_INF && vc.sign != ps) {
      *fl |= SMG_FP_NV;
      return default_nan(f);
    }
    return ((uint32_t)ps << sign_shift(f)) | inf_bits(f);
  }
  if (vc.cls == HALF_INF) return c;
  if (va.cls == HALF_ZERO || vb.cls == HALF_ZERO) {
    if (vc.cls == HALF_ZERO) return zero_sum(f, ps, vc.sign, rm);
    return c;
  }
  u128 pm = (u128)va.m * vb.m;
  int pe = va.e + vb.e;
  if (vc.cls == HALF_ZERO) return round_pack(f, ps, pm, pe, rm, fl);
  return add_terms(f, ps, pm, pe, vc.sign, vc.m, vc.e, rm, fl);
}

/* total order of numbers with -0 below +0; both operands are numbers */
static int num_less(uint16_t a, uint16_t b) {
  int sa = a >> 15;
  int sb = b >> 15;
  uint16_t ma = a & 0x7FFF;
  uint16_t mb = b & 0x7FFF;
  if (sa != sb) return sa;
  return sa ? ma > mb : ma < mb;
}

static uint16_t minmax(int fmt, uint16_t a, uint16_t b, int want_max, unsigned *fl) {
  const format_t *f = &formats[fmt];
  value_t va = unpack(f, a);
  value_t vb = unpack(f, b);
  if (va.cls == HALF_SNAN || vb.cls == HALF_SNAN) *fl |= SMG_FP_NV;
  if (is_nan(&va) && is_nan(&vb)) return (uint16_t)default_nan(f);
  if (is_nan(&va)) return b;
  if (is_nan(&vb)) return a;
  int a_less = num_less(a, b);
  if (want_max) return a_less ? b : a;
  return a_less ? a : b;
}

uint16_t smg_half_add(int fmt, uint16_t a, uint16_t b, int rm, unsigned *fl) {
  const format_t *f = &formats[fmt];
  value_t va = unpack(f, a);
  value_t vb = unpack(f, b);
  if (va.cls == HALF_SNAN || vb.cls == HALF_SNAN) *fl |= SMG_FP_NV;
  if (is_nan(&va) || is_nan(&vb)) return (uint16_t)default_nan(f);
  if (va.cls == HALF_INF && vb.cls == HALF_INF && va.sign != vb.sign) {
    *fl |= SMG_FP_NV;
    return (uint16_t)default_nan(f);
  }
  if (va.cls == HALF_INF) return a;
  if (vb.cls == HALF_INF) return b;
  if (va.cls == HALF_ZERO && vb.cls == HALF_ZERO) return (uint16_t)zero_sum(f, va.sign, vb.sign, rm);
  if (va.cls == HALF_ZERO) return b;
  if (vb.cls == HALF_ZERO) return a;
  return (uint16_t)add_terms(f, va.sign, va.m, va.e, vb.sign, vb.m, vb.e, rm, fl);
}

uint16_t smg_half_sub(int fmt, uint16_t a, uint16_t b, int rm, unsigned *fl) {
  return smg_half_add(fmt, a, b ^ 0x8000u, rm, fl);
}

uint16_t smg_half_mul(int fmt, uint16_t a, uint16_t b, int rm, unsigned *fl) {
  const format_t *f = &formats[fmt];
  value_t va = unpack(f, a);
  value_t vb = unpack(f, b);
  int zero_inf = (va.cls == HALF_INF && vb.cls == HALF_ZERO) || (va.cls == HALF_ZERO && vb.cls == HALF_INF);
  if (va.cls == HALF_SNAN || vb.cls == HALF_SNAN) *fl |= SMG_FP_NV;
  if (is_nan(&va) || is_nan(&vb)) return (uint16_t)default_nan(f);
  if (zero_inf) {
    *fl |= SMG_FP_NV;
    return (uint16_t)default_nan(f);
  }
  int ps = va.sign ^ vb.sign;
  if (va.cls == HALF_INF || vb.cls == HALF_INF) return (uint16_t)(((uint32_t)ps << 15) | inf_bits(f));
  if (va.cls == HALF_ZERO || vb.cls == HALF_ZERO) return (uint16_t)((uint32_t)ps << 15);
  return (uint16_t)round_pack(f, ps, (u128)va.m * vb.m, va.e + vb.e, rm, fl);
}

uint16_t smg_half_fma(int fmt, uint16_t a, uint16_t b, uint16_t c, int rm, unsigned *fl) {
  return (uint16_t)fma_any(&formats[fmt], a, b, c, rm, fl);
}

uint16_t smg_half_fms(int fmt, uint16_t a, uint16_t b, uint16_t c, int rm, unsigned *fl) {
  return (uint16_t)fma_any(&formats[fmt], a ^ 0x8000u, b, c, rm, fl);
}

uint16_t smg_half_fnma(int fmt, uint16_t a, uint16_t b, uint16_t c, int rm, unsigned *fl) {
  return (uint16_t)fma_any(&formats[fmt], a ^ 0x8000u, b, c ^ 0x8000u, rm, fl);
}

uint16_t smg_half_fnms(int fmt, uint16_t a, uint16_t b, uint16_t c, int rm, unsigned *fl) {
  return (uint16_t)fma_any(&formats[fmt], a, b, c ^ 0x8000u, rm, fl);
}

uint16_t smg_half_min(int fmt, uint16_t a, uint16_t b, unsigned *fl) { return minmax(fmt, a, b, 0, fl); }

uint16_t smg_half_max(int fmt, uint16_t a, uint16_t b, unsigned *fl) { return minmax(fmt, a, b, 1, fl); }

uint16_t smg_half_abs(uint16_t a) { return a & 0x7FFFu; }

uint16_t smg_half_neg(uint16_t a) { return a ^ 0x8000u; }

int smg_half_cmp(int fmt, uint16_t a, uint16_t b, unsigned *fl) {
  const format_t *f = &formats[fmt];
  value_t va = unpack(f, a);
  value_t vb = unpack(f, b);
  if (va.cls == HALF_SNAN || vb.cls == HALF_SNAN) *fl |= SMG_FP_NV;
  if (is_nan(&va) || is_nan(&vb)) return SMG_FCMP_UN;
  if (va.cls == HALF_ZERO && vb.cls == HALF_ZERO) return SMG_FCMP_EQ;
  if (a == b) return SMG_FCMP_EQ;
  return num_less(a, b) ? SMG_FCMP_LT : SMG_FCMP_GT;
}

uint16_t smg_half_from_fp32(int fmt, uint32_t a, int rm, unsigned *fl) {
  const format_t *f = &formats[fmt];
  value_t v = unpack(&formats[FORMAT_FP32], a);
  uint32_t sign = (uint32_t)v.sign << 15;
  if (v.cls == HALF_SNAN) *fl |= SMG_FP_NV;
  if (is_nan(&v)) return (uint16_t)default_nan(f);
  if (v.cls == HALF_INF) return (uint16_t)(sign | inf_bits(f));
  if (v.cls == HALF_ZERO) return (uint16_t)sign;
  return (uint16_t)round_pack(f, v.sign, v.m, v.e, rm, fl);
}

/* a signalling NaN stays signalling, for the fused operation to raise NV */
static uint32_t widen(int fmt, uint16_t a) {
  const format_t *w = &formats[FORMAT_FP32];
  value_t v = unpack(&formats[fmt], a);
  uint32_t sign = (uint32_t)v.sign << 31;
  unsigned exact = 0;
  if (v.cls == HALF_SNAN) return sign | inf_bits(w) | 1u;
  if (v.cls == HALF_QNAN) return SMG_FP_DNAN;
  if (v.cls == HALF_INF) return sign | inf_bits(w);
  if (v.cls == HALF_ZERO) return sign;
  return round_pack(w, v.sign, v.m, v.e, SMG_RM_RNE, &exact);
}

uint32_t smg_half_to_fp32(int fmt, uint16_t a, unsigned *fl) {
  uint32_t w = widen(fmt, a);
  if (unpack(&formats[FORMAT_FP32], w).cls == HALF_SNAN) {
    *fl |= SMG_FP_NV;
    return SMG_FP_DNAN;
  }
  return w;
}

uint32_t smg_half_fma_wide(int fmt, uint16_t a, uint16_t b, uint32_t c, int rm, unsigned *fl) {
  return smg_fp_fma(widen(fmt, a), widen(fmt, b), c, rm, fl);
}

uint32_t smg_half_fms_wide(int fmt, uint16_t a, uint16_t b, uint32_t c, int rm, unsigned *fl) {
  return smg_fp_fma(widen(fmt, a) ^ 0x80000000u, widen(fmt, b), c, rm, fl);
}
