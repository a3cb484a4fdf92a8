#!/usr/bin/env python3
"""Writes FP16 and BF16 lane vectors for the reference model's half-precision layer.

Each line is: format op rm a b c result flags, in hex. FP16 arithmetic, every
conversion and the widening forms come from SoftFloat (softfloatpy). Packed
BF16 arithmetic comes from the exact rational reference half_ref, which is
checked here against SoftFloat on every vector that SoftFloat computes. Results follow the
programming model: every NaN result is the default NaN of its format and
tininess is detected after rounding. A cmp result is the relation UN 0, LT 1,
EQ 2, GT 3.

Per group and rounding mode, the generator counts ties, subnormal operands and
results, overflow, underflow, results just below the smallest normal that round
up to it (where tininess after rounding differs from before), and NaN operands
of both kinds. It exits non-zero when an expected bin is empty or the two
references disagree.
"""

import random
import sys
from collections import defaultdict
from fractions import Fraction

import softfloatpy as sf

import half_ref

RMS = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
HALVES = ("fp16", "bf16")
ARITH = ("add", "sub", "mul", "fma", "fms", "fnma", "fnms")
FMA_OPS = ("fma", "fms", "fnma", "fnms")
OPS = ARITH + ("min", "max", "abs", "neg", "cmp", "from32", "to32", "fmaw", "fmsw")
CMP_RELATION = {half_ref.CMP_UN: 0, half_ref.CMP_LT | half_ref.CMP_LE: 1, half_ref.CMP_EQ | half_ref.CMP_LE: 2, 0: 3}


class Fmt:
    def __init__(self, name, exp_bits, frac_bits):
        self.name = name
        self.exp_bits = exp_bits
        self.frac_bits = frac_bits
        self.width = 1 + exp_bits + frac_bits
        self.sign = 1 << (self.width - 1)
        self.exp_ones = (1 << exp_bits) - 1
        self.bias = (1 << (exp_bits - 1)) - 1
        self.emin = 1 - self.bias
        self.quiet = 1 << (frac_bits - 1)
        self.inf = self.exp_ones << frac_bits
        self.dnan = self.inf | self.quiet

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_bits) | frac


FMTS = {"fp16": Fmt("fp16", 5, 10), "bf16": Fmt("bf16", 8, 7), "fp32": Fmt("fp32", 8, 23)}


def pow2(n):
    return Fraction(2) ** n


def is_nan(f, x):
    return (x & f.inf) == f.inf and (x & ((1 << f.frac_bits) - 1)) != 0


def is_snan(f, x):
    return is_nan(f, x) and not (x & f.quiet)


def is_sub(f, x):
    return (x & f.inf) == 0 and (x & ((1 << f.frac_bits) - 1)) != 0


def floor_log2(v):
    mag = abs(v)
    top = mag.numerator.bit_length() - mag.denominator.bit_length()
    return top if mag >= pow2(top) else top - 1


def ulp_exp(f, v):
    return max(floor_log2(v), f.emin) - f.frac_bits


def value(f, x):
    """Exact value of a finite operand, None for infinity and NaN."""
    exp = (x >> f.frac_bits) & f.exp_ones
    frac = x & ((1 << f.frac_bits) - 1)
    if exp == f.exp_ones:
        return None
    if exp == 0:
        v = frac * pow2(f.emin - f.frac_bits)
    else:
        v = (frac | (1 << f.frac_bits)) * pow2(exp - f.bias - f.frac_bits)
    return -v if x & f.sign else v


def encode(f, v):
    """Bits of an exactly representable finite value, else None."""
    if v == 0:
        return 0
    sig = abs(v) / pow2(ulp_exp(f, v))
    if sig.denominator != 1 or floor_log2(v) > f.bias:
        return None
    return nearest_bits(f, v)


def is_tie(f, v):
    """The exact nonzero value lies halfway between two neighbours of format f."""
    if v is None or v == 0:
        return False
    scaled = abs(v) / pow2(ulp_exp(f, v))
    return scaled - (scaled.numerator // scaled.denominator) == Fraction(1, 2)


def specials(f):
    top = f.exp_ones - 1
    one = f.pack(0, f.bias, 0)
    pool = [
        0, f.sign, f.inf, f.sign | f.inf, f.dnan, f.sign | f.dnan | 1, f.inf | 1, f.sign | f.inf | (f.quiet >> 1),
        1, f.sign | 1, (1 << f.frac_bits) - 1, f.sign | ((1 << f.frac_bits) - 1), 1 << f.frac_bits,
        f.pack(0, top, (1 << f.frac_bits) - 1), f.pack(1, top, (1 << f.frac_bits) - 1), one, one | f.sign, one + 1,
        f.pack(0, f.bias - 1, 0), f.pack(0, f.bias + 1, 1 << (f.frac_bits - 1)), f.pack(1, top, 0),
    ]
    if f.name == "bf16":
        pool += [0x7000, 0x0C80, 0x8C80]
    return pool


def operand(rng, f):
    k = rng.random()
    sign = rng.getrandbits(1)
    if k < 0.12:
        return rng.choice(specials(f))
    if k < 0.27:
        return f.pack(sign, 0, rng.getrandbits(f.frac_bits))
    if k < 0.42:
        top = f.exp_ones - 1
        exp = rng.choice([1, 2, 3, f.bias - 1, f.bias, f.bias + 1, top - 2, top - 1, top])
        return f.pack(sign, exp, rng.getrandbits(f.frac_bits))
    if k < 0.75:
        exp = f.bias + rng.randint(-8, 8)
        return f.pack(sign, exp, rng.getrandbits(f.frac_bits))
    return rng.getrandbits(f.width)


def random_finite(rng, f, lo, hi):
    return f.pack(rng.getrandbits(1), rng.randint(lo, hi), rng.getrandbits(f.frac_bits))


def lsb_of(f, x):
    exp = (x >> f.frac_bits) & f.exp_ones
    return max(exp, 1) - f.bias - f.frac_bits


def low_bit(v):
    num = abs(v.numerator)
    return (num & -num).bit_length() - 1 - (v.denominator.bit_length() - 1)


def few_bits(rng, f):
    """A nonzero finite operand whose significand is an odd number below 16."""
    while True:
        v = rng.choice([1, 3, 5, 7, 9, 11, 13, 15]) * pow2(rng.randint(f.emin - f.frac_bits, f.bias - 4))
        x = encode(f, v * rng.choice([-1, 1]))
        if x:
            return x


def tie_operands(rng, f, op, rf):
    """Operands whose exact result lies halfway between two neighbours in rf."""
    w = FMTS["fp32"]
    for _ in range(200):
        b = c = 0
        if op in ("add", "sub"):
            a = random_finite(rng, f, 1, f.exp_ones - 2)
            b = encode(f, rng.choice([-1, 1]) * (2 * rng.randint(0, 3) + 1) * pow2(lsb_of(f, a) - 1))
            if b is None:
                continue
            exact = value(f, a) + value(f, b) * (-1 if op == "sub" else 1)
        elif op == "mul":
            a = random_finite(rng, f, 0, f.exp_ones - 1) | 1
            b = f.pack(rng.getrandbits(1), rng.randint(f.bias - 12, f.bias + 12), rng.randint(1, 7) << (f.frac_bits - 3))
            exact = value(f, a) * value(f, b)
        elif op == "from32":
            h = random_finite(rng, f, 0, f.exp_ones - 1)
            exact = value(f, h) + rng.choice([-1, 1]) * pow2(lsb_of(f, h) - 1)
            a = encode(w, exact)
            if a is None:
                continue
        elif rng.random() < 0.5:
            # small product against a wide addend whose lsb is twice the product's
            a, b = few_bits(rng, f), few_bits(rng, f)
            lsb = low_bit(value(f, a) * value(f, b)) + 1
            cf = w if op in ("fmaw", "fmsw") else f
            c = encode(cf, rng.choice([-1, 1]) * ((1 << cf.frac_bits) | rng.getrandbits(cf.frac_bits)) * pow2(lsb))
            if c is None:
                continue
            exact = exact_result(f.name, op, a, b, c)
        else:
            # exact product plus an odd multiple of its half ulp
            if op in ("fmaw", "fmsw"):
                a, b = random_finite(rng, f, 0, f.exp_ones - 1), random_finite(rng, f, 0, f.exp_ones - 1)
            else:
                a, b = few_bits(rng, f), few_bits(rng, f)
            product = value(f, a) * value(f, b)
            if product == 0 or encode(rf, product) is None:
                continue
            cf = w if op in ("fmaw", "fmsw") else f
            c = encode(cf, rng.choice([-1, 1]) * (2 * rng.randint(0, 3) + 1) * pow2(ulp_exp(rf, product) - 1))
            if c is None:
                continue
            exact = exact_result(f.name, op, a, b, c)
        if is_tie(rf, exact):
            return a, b, c
    return None


def rounds_up(rmi, negative, whole, rem):
    if rem == 0 or rmi == 1:
        return False
    if rmi == 2:
        return negative
    if rmi == 3:
        return not negative
    if rmi == 4:
        return rem >= Fraction(1, 2)
    return rem > Fraction(1, 2) or (rem == Fraction(1, 2) and whole & 1 == 1)


def tiny_edge(f, v, rmi):
    """Tiny before rounding, but not after rounding to the precision of f with unbounded exponent."""
    if v is None or v == 0 or abs(v) >= pow2(f.emin):
        return False
    scale = pow2(floor_log2(v) - f.frac_bits)
    scaled = abs(v) / scale
    whole = scaled.numerator // scaled.denominator
    up = rounds_up(rmi, v < 0, whole, scaled - whole)
    return (whole + up) * scale >= pow2(f.emin)


def edge_operands(rng, f, op, rf, rmi):
    """Operands whose exact result lies just below the smallest normal of rf and rounds up to it."""
    w = FMTS["fp32"]
    low = pow2(rf.emin)
    for _ in range(400):
        b = c = 0
        if op == "from32":
            a = encode(w, low - rng.randint(1, 64) * pow2(rf.emin - rf.frac_bits - 8))
        elif op == "mul":
            a = f.pack(0, f.bias - rng.randint(0, 3), rng.getrandbits(f.frac_bits))
            b = nearest_bits(f, low / value(f, a))
            b = b + rng.randint(0, 1) if b else None
        else:
            cf = w if op in ("fmaw", "fmsw") else f
            gap = rng.randint(1, 4) * pow2(cf.emin - cf.frac_bits)
            c = encode(cf, low - gap)
            a = f.pack(0, f.bias - rng.randint(0, min(40, f.bias - 1)), rng.getrandbits(f.frac_bits))
            b = nearest_bits(f, gap / value(f, a))
            b = b + rng.randint(0, 1) if b else None
        if a is None or b is None:
            continue

        # each sign of the product, and the whole result negated
        for product_flip, result_flip in ((0, 0), (1, 0), (0, 1), (1, 1)):
            if op == "from32":
                ta, tc = a ^ (w.sign * result_flip), c
            else:
                ta = a ^ (f.sign * (product_flip ^ result_flip))
                tc = c ^ (rf.sign * result_flip) if c else c
            if tiny_edge(rf, exact_result(f.name, op, ta, b, tc), rmi):
                return ta, b, tc
    return None


def cancel_operands(rng, f, op, a, b, rf):
    """An addend near minus the product, for massive cancellation."""
    va, vb = value(f, a), value(f, b)
    if va is None or vb is None or va * vb == 0:
        return rng.getrandbits(rf.width)
    target = va * vb if op in ("fms", "fnms", "fmsw") else -va * vb
    nearest = nearest_bits(rf, target)
    if nearest is None:
        return rng.getrandbits(rf.width)
    return nearest ^ rng.getrandbits(rng.choice([1, 2, 4, rf.frac_bits]))


def nearest_bits(f, v):
    """Bits of v rounded toward zero into f, None past the finite range."""
    if v == 0:
        return 0
    top = floor_log2(v)
    if top > f.bias:
        return None
    lsb = max(top, f.emin) - f.frac_bits
    sig = int(abs(v) / pow2(lsb))
    if sig >> f.frac_bits:
        return f.pack(int(v < 0), lsb + f.frac_bits + f.bias, sig - (1 << f.frac_bits))
    return f.pack(int(v < 0), 0, sig)


def far_operands(rng, f):
    """BF16 operands whose product and addend lie hundreds of binades apart."""

    def small():
        if rng.random() < 0.5:
            return f.pack(rng.getrandbits(1), 0, rng.getrandbits(f.frac_bits) | 1)
        return random_finite(rng, f, 1, 30)

    if rng.random() < 0.5:
        return small(), small(), random_finite(rng, f, 200, f.exp_ones - 1)
    return random_finite(rng, f, 200, f.exp_ones - 1), random_finite(rng, f, 100, 160), small()


# softfloat oracle


def sf_half(fmt, x):
    if fmt == "fp16":
        return sf.Float16.from_bytes(x.to_bytes(2, "big"))
    return sf.BFloat16.from_bytes(x.to_bytes(2, "big"))


def sf_f32(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def bits(v):
    return int.from_bytes(v.to_bytes(), "big")


def run(fn):
    sf.set_exception_flags(0)
    r = fn()
    return r, int(sf.get_exception_flags())


def fix_nan(f, r):
    return f.dnan if is_nan(f, r) else r


def sf_widen(fmt, x):
    if fmt == "fp16":
        return sf.f16_to_f32(sf_half(fmt, x))
    return sf.bf16_to_f32(sf_half(fmt, x))


def softfloat(fmt, op, a, b, c):
    f = FMTS[fmt]
    w = FMTS["fp32"]
    h = sf_half
    if op == "from32":
        conv = sf.f32_to_f16 if fmt == "fp16" else sf.f32_to_bf16
        r, fl = run(lambda: conv(sf_f32(a)))
        return fix_nan(f, bits(r)), fl
    if op == "to32":
        r, fl = run(lambda: sf_widen(fmt, a))
        return fix_nan(w, bits(r)), fl
    if op in ("fmaw", "fmsw"):
        sf.set_exception_flags(0)
        wa = bits(sf_widen(fmt, a)) ^ (0x80000000 if op == "fmsw" else 0)
        wb = bits(sf_widen(fmt, b))
        r = sf.f32_mul_add(sf_f32(wa), sf_f32(wb), sf_f32(c))
        return fix_nan(w, bits(r)), int(sf.get_exception_flags())
    assert fmt == "fp16"
    na, nc = a ^ f.sign, c ^ f.sign
    if op == "add":
        r, fl = run(lambda: sf.f16_add(h(fmt, a), h(fmt, b)))
    elif op == "sub":
        r, fl = run(lambda: sf.f16_sub(h(fmt, a), h(fmt, b)))
    elif op == "mul":
        r, fl = run(lambda: sf.f16_mul(h(fmt, a), h(fmt, b)))
    elif op == "fma":
        r, fl = run(lambda: sf.f16_mul_add(h(fmt, a), h(fmt, b), h(fmt, c)))
    elif op == "fms":
        r, fl = run(lambda: sf.f16_mul_add(h(fmt, na), h(fmt, b), h(fmt, c)))
    elif op == "fnma":
        r, fl = run(lambda: sf.f16_mul_add(h(fmt, na), h(fmt, b), h(fmt, nc)))
    elif op == "fnms":
        r, fl = run(lambda: sf.f16_mul_add(h(fmt, a), h(fmt, b), h(fmt, nc)))
    elif op == "neg":
        r, fl = run(lambda: sf.f16_neg(h(fmt, a)))
        return bits(r), fl
    elif op == "abs":
        return a & ~f.sign, 0
    elif op == "cmp":
        sf.set_exception_flags(0)
        eq = sf.f16_eq(h(fmt, a), h(fmt, b))
        lt = sf.f16_lt_quiet(h(fmt, a), h(fmt, b))
        le = sf.f16_le_quiet(h(fmt, a), h(fmt, b))
        fl = int(sf.get_exception_flags())
        unordered = not (eq or lt or le) and (is_nan(f, a) or is_nan(f, b))
        return (2 if eq else 1 if lt else 0 if unordered else 3), fl
    elif op in ("min", "max"):
        sf.set_exception_flags(0)
        lt = sf.f16_lt_quiet(h(fmt, a), h(fmt, b))
        eq = sf.f16_eq(h(fmt, a), h(fmt, b))
        fl = int(sf.get_exception_flags())
        if is_nan(f, a) and is_nan(f, b):
            return f.dnan, fl
        if is_nan(f, a):
            return b, fl
        if is_nan(f, b):
            return a, fl
        a_less = lt or (eq and a >> 15 > b >> 15)
        if op == "max":
            return (b if a_less else a), fl
        return (a if a_less else b), fl
    return fix_nan(f, bits(r)), fl


def rational(fmt, op, rmi, a, b, c):
    if op == "from32":
        return half_ref.evaluate("fp32", "cvt", rmi, [a], fmt)
    if op == "to32":
        return half_ref.evaluate(fmt, "cvt", rmi, [a], "fp32")
    if op in ("fmaw", "fmsw"):
        return half_ref.evaluate(fmt, op[:-1], rmi, [a, b, c], "fp32")
    r, fl = half_ref.evaluate(fmt, op, rmi, [a, b, c])
    if op == "cmp":
        r = CMP_RELATION[r]
    return r, fl


# coverage bins


def exact_result(fmt, op, a, b, c):
    f = FMTS[fmt]
    if op in ("to32", "abs", "neg", "min", "max", "cmp"):
        return None
    if op == "from32":
        return value(FMTS["fp32"], a)
    va, vb = value(f, a), value(f, b)
    if va is None or vb is None:
        return None
    if op == "add":
        return va + vb
    if op == "sub":
        return va - vb
    if op == "mul":
        return va * vb
    cf = FMTS["fp32"] if op in ("fmaw", "fmsw") else f
    vc = value(cf, c)
    if vc is None:
        return None
    product = -va * vb if op in ("fms", "fnma", "fmsw") else va * vb
    return product - vc if op in ("fnma", "fnms") else product + vc


def bins_of(fmt, op, rmi, a, b, c, r, fl):
    f = FMTS[fmt]
    af = FMTS["fp32"] if op == "from32" else f
    rf = FMTS["fp32"] if op in ("to32", "fmaw", "fmsw") else f
    srcs = [(af, a)]
    if op not in ("abs", "neg", "to32", "from32"):
        srcs.append((f, b))
    if op in FMA_OPS:
        srcs.append((f, c))
    if op in ("fmaw", "fmsw"):
        srcs.append((FMTS["fp32"], c))
    out = set()
    for sf_, x in srcs:
        if is_snan(sf_, x):
            out.add("snan_in")
        elif is_nan(sf_, x):
            out.add("qnan_in")
        if is_sub(sf_, x):
            out.add("sub_in")
    if op != "cmp" and is_sub(rf, r):
        out.add("sub_out")
    if fl & 0x04:
        out.add("overflow")
    if fl & 0x02:
        out.add("underflow")
    exact = exact_result(fmt, op, a, b, c)
    if is_tie(rf, exact):
        out.add("tie")
    if tiny_edge(rf, exact, rmi):
        out.add("tiny_edge")
    return out


def expected_bins(fmt, op, rmi):
    if not rounds(op):
        return {"snan_in", "qnan_in", "sub_in"}
    bins = {"snan_in", "qnan_in", "sub_in", "sub_out", "overflow", "underflow", "tie"}

    # a sum of halves is exact when tiny, a binary32 above the BF16 range stays finite
    # toward zero, and an FP16 product (2^-48 to 2^32) can neither underflow binary32
    # nor carry it past its largest number except when rounding away from it
    if rmi != 1:
        bins.add("tiny_edge")
    if op in ("add", "sub"):
        bins -= {"underflow", "tiny_edge"}
    if fmt == "bf16" and op == "from32" and rmi == 1:
        bins.discard("overflow")
    if fmt == "fp16" and op in ("fmaw", "fmsw"):
        bins -= {"underflow", "tiny_edge"}
        if rmi not in (2, 3):
            bins.discard("overflow")
    return bins


def rounds(op):
    return op in ARITH or op in ("from32", "fmaw", "fmsw")


def vectors(rng, fmt, op, count):
    """Directed operands first, then random ones; every rounding mode in turn."""
    f = FMTS[fmt]
    w = FMTS["fp32"]
    rf = w if op in ("fmaw", "fmsw") else f
    pool = specials(f)
    out = []
    if op in ("from32",):
        for x in specials(w) + [0x3F808000, 0x3F818000, 0x007F8000, 0x007FC000, 0x38800000, 0x387FE000, 0x33000000,
                                0x33000001, 0x477FF000, 0x477FEFFF, 0x7F7FFFFF, 0x00008000, 0x00018000]:
            for rmi in range(5):
                out.append((rmi, x, 0, 0))
    elif op in ("to32", "abs", "neg"):
        for x in pool:
            for rmi in range(5):
                out.append((rmi, x, 0, 0))
    elif op in FMA_OPS or op in ("fmaw", "fmsw"):
        cpool = specials(w) if op in ("fmaw", "fmsw") else pool
        for x in pool:
            for y in pool:
                out.append((rng.randrange(5), x, y, rng.choice(cpool)))
    else:
        for x in pool:
            for y in pool:
                for rmi in range(5) if rounds(op) else [rng.randrange(5)]:
                    out.append((rmi, x, y, 0))
    if fmt == "bf16" and op == "mul":
        for rmi in range(5):
            out += [(rmi, 0x7000, 0x7000, 0), (rmi, 0xF000, 0x7000, 0), (rmi, 0x0C80, 0x0C80, 0), (rmi, 0x0C80, 0x8C81, 0)]

    for i in range(count):
        rmi = i % 5
        k = rng.random()
        if op == "from32":
            lo = max(1, 127 + f.emin - f.frac_bits - 2)
            if k < 0.3:
                a = operand(rng, w)
            elif k < 0.5:
                a = random_finite(rng, w, lo, lo + 20)
            elif k < 0.8:
                a = random_finite(rng, w, lo, min(254, 127 + f.bias + 1))
            elif k < 0.9 or rmi == 1:
                tie = tie_operands(rng, f, op, f)
                a = tie[0] if tie else rng.getrandbits(32)
            else:
                edge = edge_operands(rng, f, op, f, rmi)
                a = edge[0] if edge else rng.getrandbits(32)
            out.append((rmi, a, 0, 0))
            continue
        if op == "to32":
            out.append((rmi, operand(rng, f), 0, 0))
            continue
        a, b = operand(rng, f), operand(rng, f)
        c = operand(rng, w) if op in ("fmaw", "fmsw") else operand(rng, f)
        if rounds(op) and k < 0.2:
            t = tie_operands(rng, f, op, rf)
            if t:
                a, b, c = t
        elif rounds(op) and "tiny_edge" in expected_bins(fmt, op, rmi) and k < 0.25:
            t = edge_operands(rng, f, op, rf, rmi)
            if t:
                a, b, c = t
        elif op in ("add", "sub") and k < 0.35:
            b = (a ^ (f.sign if op == "add" else 0)) ^ rng.getrandbits(rng.choice([1, 3, f.frac_bits]))
        elif (op in FMA_OPS or op in ("fmaw", "fmsw")) and k < 0.4:
            c = cancel_operands(rng, f, op, a, b, rf)
        elif fmt == "bf16" and op in FMA_OPS + ("add", "sub", "mul") and k < 0.5:
            a, b, c = far_operands(rng, f)
        elif op in ("min", "max", "cmp") and k < 0.4:
            b = rng.choice([a, a ^ f.sign, a ^ 1, a ^ (1 << f.frac_bits)])
        out.append((rmi, a, b, c))
    return out


def main():
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 5000
    report = open(sys.argv[2], "w") if len(sys.argv) > 2 else sys.stderr
    rng = random.Random(20240)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    out = sys.stdout
    out.write("# generated by gen_half_vectors.py from SoftFloat (softfloatpy) and half_ref\n")
    coverage = defaultdict(int)
    totals = defaultdict(int)
    disagree = []
    checked = 0
    for fmt in HALVES:
        for op in OPS:
            for rmi, a, b, c in vectors(rng, fmt, op, count):
                sf.set_rounding_mode(RMS[rmi])
                if fmt == "bf16" and op not in ("from32", "to32", "fmaw", "fmsw"):
                    r, fl = rational(fmt, op, rmi, a, b, c)
                else:
                    r, fl = softfloat(fmt, op, a, b, c)
                    checked += 1
                    if rational(fmt, op, rmi, a, b, c) != (r, fl):
                        disagree.append((fmt, op, rmi, a, b, c, r, fl))
                totals[(fmt, op)] += 1
                for name in bins_of(fmt, op, rmi, a, b, c, r, fl):
                    coverage[(fmt, op, rmi if rounds(op) else 0, name)] += 1
                out.write(f"{fmt} {op} {rmi} {a:x} {b:x} {c:x} {r:x} {fl:02x}\n")

    # coverage report
    empty = 0
    for fmt in HALVES:
        for op in OPS:
            report.write(f"{fmt} {op}: {totals[(fmt, op)]} vectors\n")
            for rmi in range(5) if rounds(op) else [0]:
                names = sorted(expected_bins(fmt, op, rmi))
                line = ", ".join(f"{name} {coverage[(fmt, op, rmi, name)]}" for name in names)
                report.write(f"  rm {rmi}: {line}\n" if rounds(op) else f"  {line}\n")
                for name in names:
                    if coverage[(fmt, op, rmi, name)] == 0:
                        print(f"empty coverage bin: {fmt} {op} rm {rmi} {name}", file=sys.stderr)
                        empty += 1

    print(f"half_ref checked against softfloat on {checked} vectors, {len(disagree)} disagree", file=sys.stderr)
    for fmt, op, rmi, a, b, c, r, fl in disagree[:10]:
        theirs = rational(fmt, op, rmi, a, b, c)
        print(f"  {fmt} {op} {rmi} {a:x} {b:x} {c:x}: softfloat {r:x} {fl:02x}, half_ref {theirs[0]:x} {theirs[1]:02x}",
              file=sys.stderr)
    sys.exit(1 if disagree or empty else 0)


if __name__ == "__main__":
    main()
