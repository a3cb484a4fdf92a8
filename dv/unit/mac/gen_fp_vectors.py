#!/usr/bin/env python3
"""FP reference vectors for the MAC unit testbench.

Each line is one instruction: op rm sz a0..a3 b0..b3 c0..c3 r0..r3 fflags cmp, in hex.
Words past the group size are random and their results are written as 0.
fflags is {nv, dz, of, uf, nx} ORed over the lanes, cmp is {un, le, lt, eq}.
Binary32 and FP16 operations, every conversion and the widening forms are computed with
softfloatpy. Packed BF16 arithmetic, which softfloat lacks, comes from the exact rational
reference of the model tests. The run fails when a class-HFP operation has no vector for one of
its required cases (ties, overflow, underflow, NaNs, subnormals) in a rounding mode.
"""

import argparse
import os
import random
import struct
import sys
from fractions import Fraction

import softfloatpy as sf

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model",
                                "tests"))
import half_ref as ref  # noqa: E402

OPS = {
    "FADD": 0x00, "FSUB": 0x01, "FMUL": 0x02, "FMA": 0x03, "FMS": 0x04, "FNMA": 0x05,
    "FNMS": 0x06, "FMUL_B": 0x07, "FMA_B": 0x08, "FMS_B": 0x09, "FNMA_B": 0x0A,
    "FNMS_B": 0x0B, "FMIN": 0x0C, "FMAX": 0x0D, "FABS": 0x0E, "FNEG": 0x0F, "FCMP": 0x10,
    "FTOI": 0x11, "ITOF": 0x12, "FTOQ": 0x13, "QTOF": 0x14,
}

# RNE, RTZ, RDN, RUP, RMM in FPCR.RM order
MODES = [
    sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
    sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG,
]

DEFAULT_NAN = 0x7FC00000
NV = 0x10
ONE = 0x3F800000
MASK32 = 0xFFFFFFFF


def to_f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def from_f32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0


def is_snan(bits):
    return is_nan(bits) and not bits & 0x400000


def neg(bits):
    return bits ^ 0x80000000


def fields(sign, exp, frac):
    return (sign << 31) | (exp << 23) | frac


class Operands:
    """Operand sources biased toward the cases that break FP datapaths."""

    def __init__(self, rng):
        self.rng = rng

    def qnan(self):
        return fields(self.rng.getrandbits(1), 0xFF, 0x400000 | self.rng.getrandbits(22))

    def snan(self):
        return fields(self.rng.getrandbits(1), 0xFF, self.rng.randint(1, 0x3FFFFF))

    def special(self):
        rng = self.rng
        pick = rng.randrange(12)
        sign = rng.getrandbits(1)
        if pick == 0:
            return fields(sign, 0, 0)
        if pick == 1:
            return fields(sign, 0xFF, 0)
        if pick == 2:
            return self.qnan()
        if pick == 3:
            return self.snan()
        if pick == 4:
            return fields(sign, 0, 1)
        if pick == 5:
            return fields(sign, 0, 0x7FFFFF)
        if pick == 6:
            return fields(sign, 1, 0)
        if pick == 7:
            return fields(sign, 0xFE, 0x7FFFFF)
        if pick == 8:
            return fields(sign, 127, 0)
        if pick == 9:
            return fields(sign, 0, rng.getrandbits(23))
        if pick == 10:
            return fields(sign, rng.choice([1, 2, 0xFD, 0xFE]), rng.getrandbits(23))
        return fields(sign, 0x7F, rng.choice([0, 1, 0x7FFFFF, 0x400000]))

    def normal(self, emin=1, emax=254):
        rng = self.rng
        frac = rng.getrandbits(23)
        shape = rng.randrange(4)
        if shape == 0:
            frac &= ~((1 << rng.randrange(23)) - 1)
        elif shape == 1:
            frac |= (1 << rng.randrange(23)) - 1
        return fields(rng.getrandbits(1), rng.randint(emin, emax), frac)

    def any(self):
        rng = self.rng
        roll = rng.random()
        if roll < 0.15:
            return self.special()
        if roll < 0.25:
            return fields(rng.getrandbits(1), 0, rng.getrandbits(23))
        if roll < 0.6:
            return self.normal(100, 154)
        return self.normal()

    def near(self, bits, spread=4):
        """bits moved by a few units in the last place, staying finite"""
        moved = bits + self.rng.randint(-spread, spread)
        if moved < 0 or (moved & 0x7FFFFFFF) >= 0x7F800000 or (moved ^ bits) >> 31:
            return bits
        return moved


def product_f32(a, b, rm):
    sf.set_rounding_mode(rm)
    return from_f32(sf.f32_mul(to_f32(a), to_f32(b)))


def arith_lane(ops, op, rm):
    """operands (a, b, c) for one lane of an add, multiply or multiply-add"""
    rng = ops.rng
    roll = rng.random()
    if roll < 0.10:
        return ops.special(), ops.any(), ops.any()
    if roll < 0.15:
        # zero product beside an addend of any size
        x, y = ops.normal(), fields(rng.getrandbits(1), 0, 0)
        x, y = (x, y) if rng.getrandbits(1) else (y, x)
        if op in ("FADD", "FSUB"):
            return y, ops.any(), 0
        return x, y, ops.any() if rng.getrandbits(1) else fields(rng.getrandbits(1), 0, rng.getrandbits(23))
    if roll < 0.22 and op not in ("FADD", "FSUB"):
        # products just below the smallest normal, where tininess after rounding decides UF
        a = fields(0, 127, rng.getrandbits(23))
        target = 2.0**-126 * (1.0 - rng.choice([2.0**-24, 2.0**-25, 1.5 * 2.0**-25, 2.0**-26]))
        quotient = struct.unpack(">I", struct.pack(">f", target / struct.unpack(">f", struct.pack(">I", a))[0]))[0]
        b = ops.near(quotient, 2) | rng.getrandbits(1) << 31
        c = 0 if rng.random() < 0.6 else fields(rng.getrandbits(1), 0, rng.randint(1, 3))
        return a, b, c
    if roll < 0.30:
        # massive cancellation
        a, b = ops.normal(90, 160), ops.normal(90, 160)
        if op in ("FADD", "FSUB"):
            return a, ops.near(a if op == "FSUB" else neg(a), 3), ops.any()
        p = product_f32(a, b, MODES[rng.randrange(5)])
        if is_nan(p) or (p & 0x7FFFFFFF) >= 0x7F800000:
            return a, b, ops.any()
        c = ops.near(p, 3)
        if op in ("FMA", "FMA_B", "FNMA", "FNMA_B"):
            c = neg(c)
        return a, b, c
    if roll < 0.45:
        # results near and below the smallest normal
        if op in ("FADD", "FSUB"):
            return (fields(rng.getrandbits(1), rng.randint(0, 2), rng.getrandbits(23)),
                    fields(rng.getrandbits(1), rng.randint(0, 2), rng.getrandbits(23)), 0)
        ea = rng.randint(1, 126)
        eb = max(1, min(254, 127 - ea + rng.randint(-26, 2)))
        a = fields(rng.getrandbits(1), ea, rng.getrandbits(23))
        b = fields(rng.getrandbits(1), eb, rng.getrandbits(23))
        if rng.random() < 0.3:
            a = fields(rng.getrandbits(1), 0, rng.getrandbits(23))
            b = fields(rng.getrandbits(1), rng.randint(127, 180), rng.getrandbits(23))
        c = fields(rng.getrandbits(1), rng.randint(0, 3), rng.getrandbits(23))
        if rng.random() < 0.3:
            c = 0
        return a, b, c
    if roll < 0.55:
        # results near the largest finite value
        if op in ("FADD", "FSUB"):
            return ops.normal(252, 254), ops.normal(240, 254), 0
        ea = rng.randint(127, 254)
        eb = max(1, min(254, 127 + 254 - ea + rng.randint(-3, 2)))
        a = fields(rng.getrandbits(1), ea, rng.getrandbits(23))
        b = fields(rng.getrandbits(1), eb, rng.getrandbits(23))
        return a, b, ops.normal(240, 254) if rng.random() < 0.5 else 0
    if roll < 0.70:
        # addend far above or below the product
        a, b = ops.normal(100, 154), ops.normal(100, 154)
        ec = (a >> 23 & 0xFF) + (b >> 23 & 0xFF) - 127 + rng.choice([-1, 1]) * rng.randint(20, 60)
        c = fields(rng.getrandbits(1), max(0, min(254, ec)), rng.getrandbits(23))
        if op in ("FADD", "FSUB"):
            return a, c, 0
        return a, b, c
    return ops.any(), ops.any(), ops.any()


def compare_lane(ops, mode):
    rng = ops.rng
    a = ops.any()
    if mode == "eq":
        if rng.random() < 0.3 and a & 0x7FFFFFFF == 0:
            return a, neg(a)
        return a, a
    if mode == "lt":
        a = ops.normal()
        b = ops.near(a, 3)
        if b == a:
            b = a + 1 if not a >> 31 else a - 1
        return (a, b) if from_f32_less(a, b) else (b, a)
    if rng.random() < 0.2:
        return fields(rng.getrandbits(1), 0, 0), fields(rng.getrandbits(1), 0, 0)
    return a, ops.any()


def from_f32_less(a, b):
    return sf.f32_lt_quiet(to_f32(a), to_f32(b))


def f2i_lane(ops, fixed):
    rng = ops.rng
    roll = rng.random()
    if roll < 0.15:
        return ops.special()
    if fixed:
        if roll < 0.5:
            return fields(rng.getrandbits(1), rng.randint(96, 127), rng.getrandbits(23))
        if roll < 0.6:
            return rng.choice([0x3F800000, 0xBF800000, 0x3F7FFFFF, 0xBF7FFFFF, 0x30000000,
                               0xB0000000, 0x30000001, 0x2F800000, 0xAF800000])
    else:
        if roll < 0.5:
            # small integers plus exact halves and quarters
            whole = rng.randint(-70000, 70000)
            frac = rng.choice([0.0, 0.25, 0.5, 0.75, 0.5])
            value = struct.unpack(">I", struct.pack(">f", whole + frac))[0]
            return value
        if roll < 0.65:
            return rng.choice([0x4F000000, 0xCF000000, 0x4EFFFFFF, 0xCEFFFFFF, 0xCF000001,
                               0x4F000001, 0x3F000000, 0xBF000000, 0x3FC00000, 0xBFC00000])
    return ops.normal(100, 170)


def i2f_lane(ops):
    rng = ops.rng
    roll = rng.random()
    if roll < 0.15:
        return rng.choice([0, 1, MASK32, 0x7FFFFFFF, 0x80000000, 0x80000001, 0x01000001,
                           0x01000003, 0x02000002, 0x02000006, 0xFEFFFFFF, 0x00FFFFFF])
    if roll < 0.5:
        width = rng.randint(1, 32)
        value = rng.getrandbits(width)
        return (-value) & MASK32 if rng.getrandbits(1) else value
    return rng.getrandbits(32)


def fmin_fmax(a, b, is_max):
    flags = NV if is_snan(a) or is_snan(b) else 0
    if is_nan(a) and is_nan(b):
        return DEFAULT_NAN, flags
    if is_nan(a):
        return b, flags
    if is_nan(b):
        return a, flags

    def key(x):
        return -(x & 0x7FFFFFFF) - 1 if x >> 31 else x & 0x7FFFFFFF

    a_less = key(a) < key(b)
    return (b if a_less else a) if is_max else (a if a_less else b), flags


def lane_result(op, rm, a, b, c):
    """expected (result, flags, (eq, lt, le, un)) of one lane"""
    mode = MODES[rm]
    sf.set_rounding_mode(mode)
    sf.set_exception_flags(0)
    fa, fb, fc = to_f32(a), to_f32(b), to_f32(c)
    cmp = (False, False, False, False)
    base = op.replace("_B", "")
    if base == "FADD":
        result = from_f32(sf.f32_add(fa, fb))
    elif base == "FSUB":
        result = from_f32(sf.f32_sub(fa, fb))
    elif base == "FMUL":
        result = from_f32(sf.f32_mul(fa, fb))
    elif base == "FMA":
        result = from_f32(sf.f32_mul_add(fa, fb, fc))
    elif base == "FMS":
        result = from_f32(sf.f32_mul_add(to_f32(neg(a)), fb, fc))
    elif base == "FNMA":
        result = from_f32(sf.f32_mul_add(to_f32(neg(a)), fb, to_f32(neg(c))))
    elif base == "FNMS":
        result = from_f32(sf.f32_mul_add(fa, fb, to_f32(neg(c))))
    elif base in ("FMIN", "FMAX"):
        return fmin_fmax(a, b, base == "FMAX") + (cmp,)
    elif base == "FABS":
        return a & 0x7FFFFFFF, 0, cmp
    elif base == "FNEG":
        return neg(a), 0, cmp
    elif base == "FCMP":
        eq = sf.f32_eq(fa, fb)
        lt = sf.f32_lt_quiet(fa, fb)
        le = sf.f32_le_quiet(fa, fb)
        flags = sf.get_exception_flags()
        return 0, flags, (eq, lt, le, is_nan(a) or is_nan(b))
    elif base in ("FTOI", "FTOQ"):
        if base == "FTOI":
            value = sf.f32_to_i32(fa, mode, True).to_int()
        else:
            scaled = sf.f64_mul(sf.f32_to_f64(fa), sf.Float64.from_float(2.0**31))
            sf.set_exception_flags(0)
            value = sf.f64_to_i32(scaled, mode, True).to_int()
        flags = sf.get_exception_flags()
        if flags & NV:
            value = 0x7FFFFFFF if is_nan(a) or not a >> 31 else -0x80000000
        return value & MASK32, flags, cmp
    elif base in ("ITOF", "QTOF"):
        signed = a - (1 << 32) if a >> 31 else a
        value = sf.i32_to_f32(sf.Int32.from_int(signed))
        flags = sf.get_exception_flags()
        if base == "QTOF":
            value = sf.f32_mul(value, to_f32(0x30000000))
            if sf.get_exception_flags() != flags:
                raise RuntimeError("QTOF scaling was not exact")
        return from_f32(value), flags, cmp
    else:
        raise ValueError(op)
    flags = sf.get_exception_flags()
    if is_nan(result):
        result = DEFAULT_NAN
    return result, flags, cmp


BENIGN = {"FTOI": ONE, "FTOQ": 0x3F000000, "ITOF": 1, "QTOF": 1}


def instruction(ops, op, rm):
    rng = ops.rng
    sz = rng.choice([0, 0, 1, 2, 2])
    lanes = 1 << sz
    a = [rng.getrandbits(32) for _ in range(4)]
    b = [rng.getrandbits(32) for _ in range(4)]
    c = [rng.getrandbits(32) for _ in range(4)]
    focus = rng.randrange(lanes) if lanes > 1 and rng.random() < 0.4 else None
    cmp_mode = rng.choice(["eq", "lt", "any", "any"])
    base = op.replace("_B", "")
    for lane in range(lanes):
        if focus is not None and lane != focus and base != "FCMP":
            a[lane] = BENIGN.get(base, ONE)
            b[lane] = ONE
            c[lane] = 0
            continue
        if base in ("FADD", "FSUB", "FMUL", "FMA", "FMS", "FNMA", "FNMS"):
            a[lane], b[lane], c[lane] = arith_lane(ops, base, rm)
        elif base in ("FMIN", "FMAX", "FCMP"):
            a[lane], b[lane] = compare_lane(ops, cmp_mode if base == "FCMP" else "any")
        elif base in ("FABS", "FNEG"):
            a[lane] = ops.any()
        elif base in ("FTOI", "FTOQ"):
            a[lane] = f2i_lane(ops, base == "FTOQ")
        else:
            a[lane] = i2f_lane(ops)
    if op.endswith("_B"):
        b[0] = b[focus] if focus is not None else b[rng.randrange(lanes)]

    results = [0, 0, 0, 0]
    flags = 0
    eq = lt = le = True
    un = False
    for lane in range(lanes):
        lane_b = b[0] if op.endswith("_B") else b[lane]
        results[lane], lane_flags, (l_eq, l_lt, l_le, l_un) = lane_result(op, rm, a[lane], lane_b,
                                                                          c[lane])
        flags |= lane_flags
        eq, lt, le, un = eq and l_eq, lt and l_lt, le and l_le, un or l_un
    cmp = (un << 3) | (le << 2) | (lt << 1) | eq if base == "FCMP" else 0
    words = [OPS[op], rm, sz] + a + b + c + results + [flags, cmp]
    return " ".join(f"{w:08x}" for w in words)


# half precision

FP16, BF16, FP32 = ref.FP16, ref.BF16, ref.FP32
SOFT_KIND = {FP16: sf.Float16, BF16: sf.BFloat16}
SUFFIX = {FP16: "HF", BF16: "BF"}

PACKED = ["FADD", "FSUB", "FMUL", "FMA", "FMS", "FNMA", "FNMS", "FMUL_B", "FMA_B", "FMS_B",
          "FNMA_B", "FNMS_B", "FMIN", "FMAX", "FABS", "FNEG"]
SUMS = ("FADD", "FSUB")
PRODUCTS = ("FMUL", "FMA", "FMS", "FNMA", "FNMS")

# negated product, negated addend (FSUB negates b)
NEGATIONS = {"FADD": (0, 0), "FSUB": (0, 1), "FMUL": (0, 0), "FMA": (0, 0), "FMS": (1, 0),
             "FNMA": (1, 1), "FNMS": (0, 1)}
REF_OPS = {"FADD": "add", "FSUB": "sub", "FMUL": "mul", "FMA": "fma", "FMS": "fms", "FNMA": "fnma",
           "FNMS": "fnms", "FMIN": "min", "FMAX": "max", "FABS": "abs", "FNEG": "neg", "FCMP": "cmp"}


def half_operations():
    """class-HFP operation names in mac_op_e spelling and their codes"""
    codes = {}
    for f, fmt in enumerate((FP16, BF16)):
        for k, name in enumerate(PACKED):
            codes[f"{name}_{SUFFIX[fmt]}"] = 0x40 + 16 * f + k
    for code in range(16):
        name = "FMSW" if code & 1 else "FMAW"
        bcast = "_B" if code & 4 else ""
        fmt = BF16 if code & 8 else FP16
        codes[f"{name}{bcast}_{SUFFIX[fmt]}_H{code >> 1 & 1}"] = 0x60 + code
    codes.update({"FCMP_HF": 0x70, "FCMP_BF": 0x71, "FCVT_HF_S": 0x72, "FCVT_BF_S": 0x73,
                  "FCVT_S_HF_H0": 0x74, "FCVT_S_HF_H1": 0x75, "FCVT_S_BF_H0": 0x76,
                  "FCVT_S_BF_H1": 0x77})
    return codes


HALF_OPS = half_operations()


def half_form(op):
    """kind, format, base operation, broadcast and source half of a class-HFP operation"""
    fmt = BF16 if "_BF" in op else FP16
    if op.startswith("FCVT_S_"):
        return "widen", fmt, None, False, int(op[-1])
    if op.startswith("FCVT_"):
        return "narrow", fmt, None, False, 0
    if op.startswith(("FMAW", "FMSW")):
        return "wide_fma", fmt, "FMS" if op.startswith("FMSW") else "FMA", "_B_" in op, int(op[-1])
    base = op[:-3]
    return "packed", fmt, base.replace("_B", ""), base.endswith("_B"), 0


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def soft(fmt, bits):
    return SOFT_KIND[fmt].from_bytes(bits.to_bytes(2, "big"))


def half_of_word(word, index):
    return word >> (16 * index) & 0xFFFF


def with_half(word, index, value):
    return word & ~(0xFFFF << (16 * index)) | value << (16 * index)


def frac_mask(fmt):
    return fmt.quiet_bit * 2 - 1


def fmt_is_nan(fmt, bits):
    return bits & fmt.inf == fmt.inf and bits & frac_mask(fmt) != 0


def fmt_is_snan(fmt, bits):
    return fmt_is_nan(fmt, bits) and not bits & fmt.quiet_bit


def dyadic(fmt, bits):
    """finite bits as (m, e) with value m x 2^e, None for an infinity or NaN"""
    exp = bits >> fmt.frac_bits & fmt.exp_ones
    if exp == fmt.exp_ones:
        return None
    significand = bits & frac_mask(fmt) | (1 << fmt.frac_bits if exp else 0)
    scale = max(exp, 1) - fmt.bias - fmt.frac_bits
    return (-significand if bits & fmt.sign_bit else significand), scale


def dyadic_sum(x, y):
    low = min(x[1], y[1])
    return (x[0] << (x[1] - low)) + (y[0] << (y[1] - low)), low


def dyadic_tie(fmt, value):
    """(m, e) lies exactly halfway between two neighbours in fmt"""
    significand, exp = value
    if significand == 0:
        return False
    magnitude = abs(significand)
    lowest = exp + (magnitude & -magnitude).bit_length() - 1
    top = exp + magnitude.bit_length() - 1
    return lowest == max(top, fmt.emin) - fmt.frac_bits - 1


def value_of(fmt, bits):
    """exact value of finite bits, None for an infinity or NaN"""
    parts = dyadic(fmt, bits)
    if parts is None:
        return None
    significand, scale = parts
    return Fraction(significand << scale) if scale >= 0 else Fraction(significand, 1 << -scale)


def is_tie(fmt, value):
    return dyadic_tie(fmt, (value.numerator, 1 - value.denominator.bit_length()))


def lowest_bit(value):
    """exponent of the lowest set bit of a nonzero dyadic value"""
    num = abs(value.numerator)
    return (num & -num).bit_length() - value.denominator.bit_length()


def exact_bits(fmt, value):
    """bits of a value that fmt holds exactly, None otherwise"""
    if value == 0:
        return 0
    bits, flags = ref.round_value(fmt, value, ref.RTZ)
    return None if flags else bits


def toward_zero(fmt, value):
    return 0 if value == 0 else ref.round_value(fmt, value, ref.RTZ)[0]


class HalfOperands:
    """Operand sources of one half format, biased toward the cases that break FP datapaths."""

    def __init__(self, rng, fmt):
        self.rng = rng
        self.fmt = fmt
        self.one = fmt.bias << fmt.frac_bits

    def bits(self, sign, exp, frac):
        return sign * self.fmt.sign_bit | exp << self.fmt.frac_bits | frac

    def sign(self):
        return self.rng.getrandbits(1)

    def qnan(self):
        fmt = self.fmt
        sign = self.sign()
        return self.bits(sign, fmt.exp_ones, fmt.quiet_bit | self.rng.getrandbits(fmt.frac_bits - 1))

    def snan(self):
        return self.bits(self.sign(), self.fmt.exp_ones, self.rng.randint(1, self.fmt.quiet_bit - 1))

    def subnormal(self):
        return self.bits(self.sign(), 0, self.rng.randint(1, frac_mask(self.fmt)))

    def special(self):
        fmt, rng = self.fmt, self.rng
        top = fmt.exp_ones - 1
        sign = self.sign()
        choices = [
            lambda: self.bits(sign, 0, 0),
            lambda: self.bits(sign, fmt.exp_ones, 0),
            self.qnan,
            self.snan,
            lambda: self.bits(sign, 0, 1),
            lambda: self.bits(sign, 0, frac_mask(fmt)),
            lambda: self.bits(sign, 1, 0),
            lambda: self.bits(sign, top, frac_mask(fmt)),
            lambda: self.bits(sign, fmt.bias, 0),
            self.subnormal,
            lambda: self.bits(sign, rng.choice([1, 2, top - 1, top]), rng.getrandbits(fmt.frac_bits)),
            lambda: self.bits(sign, fmt.bias, rng.choice([1, frac_mask(fmt), fmt.quiet_bit])),
        ]
        return rng.choice(choices)()

    def normal(self, low=1, high=None):
        fmt, rng = self.fmt, self.rng
        high = fmt.exp_ones - 1 if high is None else high
        frac = rng.getrandbits(fmt.frac_bits)
        shape = rng.randrange(4)
        if shape == 0:
            frac &= ~((1 << rng.randrange(fmt.frac_bits)) - 1)
        elif shape == 1:
            frac |= (1 << rng.randrange(fmt.frac_bits)) - 1
        return self.bits(self.sign(), rng.randint(max(1, low), min(fmt.exp_ones - 1, high)), frac)

    def with_exponent(self, exp):
        """a normal value of unbiased exponent exp, clamped to the normal range"""
        exp = min(max(exp, self.fmt.emin), self.fmt.bias)
        return self.normal(exp + self.fmt.bias, exp + self.fmt.bias)

    def any(self):
        roll = self.rng.random()
        if roll < 0.15:
            return self.special()
        if roll < 0.25:
            return self.subnormal()
        if roll < 0.6:
            return self.normal(self.fmt.bias - 8, self.fmt.bias + 8)
        return self.normal()

    def near(self, bits, spread=4):
        """bits moved by a few units in the last place, staying finite and of the same sign"""
        fmt = self.fmt
        moved = bits + self.rng.randint(-spread, spread)
        if moved < 0 or moved & ~fmt.sign_bit >= fmt.inf or (moved ^ bits) & fmt.sign_bit:
            return bits
        return moved

    def signed(self, bits):
        return bits ^ self.sign() * self.fmt.sign_bit

    def product_pair(self, target):
        """two normal operands whose product has an exponent near target"""
        fmt = self.fmt
        low = max(fmt.emin, target - fmt.bias)
        high = min(fmt.bias, target - fmt.emin)
        exp_a = self.rng.randint(low, high) if low <= high else self.rng.randint(fmt.emin, fmt.bias)
        return self.with_exponent(exp_a), self.with_exponent(target - exp_a)

    def scaled(self, significand, exp):
        """signed bits of significand x 2^exp, None when the format cannot hold it"""
        bits = exact_bits(self.fmt, significand * ref.pow2(exp))
        return None if bits is None else self.signed(bits)

    def tie_product(self, top):
        """a and b whose exact product lies halfway between two neighbours, led by bit 2^top"""
        fmt, rng = self.fmt, self.rng
        fb = fmt.frac_bits
        for _ in range(64):
            ma = rng.randrange(1 << rng.randint(1, fb), 1 << (fb + 1)) | 1
            low = -(-(1 << (fb + 1)) // ma)
            high = min(((1 << (fb + 2)) - 1) // ma, (1 << (fb + 1)) - 1)
            if low > high:
                continue
            mb = rng.randint(low, high) | 1
            if (ma * mb).bit_length() != fb + 2:
                continue
            shift = top - fb - 1
            exp_a = rng.randint(fmt.emin - fb, fmt.bias)
            a, b = self.scaled(ma, exp_a), self.scaled(mb, shift - exp_a)
            if a is not None and b is not None and is_tie(fmt, value_of(fmt, a) * value_of(fmt, b)):
                return a, b
        return self.product_pair(top)

    def tie_subnormal(self):
        """a and b whose exact product is a tie between two subnormals"""
        fmt, rng = self.fmt, self.rng
        fb = fmt.frac_bits
        for _ in range(64):
            ma = rng.randrange(1, 1 << rng.randint(1, 5)) | 1
            mb = rng.randrange(1, max(2, (1 << (fb + 1)) // ma)) | 1
            exp_a = rng.randint(fmt.emin - fb, fmt.bias)
            a, b = self.scaled(ma, exp_a), self.scaled(mb, fmt.emin - fb - 1 - exp_a)
            if a is not None and b is not None and is_tie(fmt, value_of(fmt, a) * value_of(fmt, b)):
                return a, b
        return self.subnormal(), self.normal()

    def tie_sum(self):
        """a normal a and a smaller b whose lowest set bit is half a unit in the last place of a"""
        fmt, rng = self.fmt, self.rng
        fb = fmt.frac_bits
        for _ in range(64):
            exp_a = rng.randint(fmt.emin + 1, fmt.bias)
            a = self.with_exponent(exp_a)
            mb = rng.randrange(1, 1 << rng.randint(1, fb + 1)) | 1
            b = self.scaled(mb, exp_a - fb - 1)
            if b is not None and is_tie(fmt, value_of(fmt, a) + value_of(fmt, b)):
                return a, b
        return self.normal(), self.normal()

    def tie_fma(self):
        """a, b and c with c + a x b exactly halfway between two neighbours"""
        fmt, rng = self.fmt, self.rng
        fb = fmt.frac_bits
        for _ in range(64):
            exp_a, exp_b = rng.randint(-4, 4), rng.randint(-4, 4)
            a = self.scaled(rng.randrange(1, 1 << rng.randint(1, fb + 1)) | 1, exp_a - fb)
            b = self.scaled(rng.randrange(1, 1 << rng.randint(1, fb + 1)) | 1, exp_b - fb)
            if a is None or b is None:
                continue
            product = value_of(fmt, a) * value_of(fmt, b)
            c = self.with_exponent(lowest_bit(product) + fb + 1)
            if is_tie(fmt, product + value_of(fmt, c)):
                return a, b, c
        return self.normal(), self.normal(), self.normal()

    def extremes(self):
        """products out of range, far below it, and addends far from them"""
        fmt = self.fmt
        big = 0x7000 if fmt is BF16 else 0x5C00
        tiny = self.bits(0, 0, 1)
        least_normal = self.bits(0, 1, 0)
        largest = fmt.max_finite
        top_power = self.bits(0, fmt.exp_ones - 1, 0)
        two = self.bits(0, fmt.bias + 1, 0)
        return [
            (big, big, 0),
            (tiny, tiny, 0),
            (tiny, tiny, largest),
            (tiny, tiny, tiny),
            (tiny, tiny ^ fmt.sign_bit, tiny),
            (largest, largest, largest ^ fmt.sign_bit),
            (top_power, two, largest ^ fmt.sign_bit),
            (top_power, top_power, tiny),
            (largest, largest, tiny),
            (least_normal, least_normal, tiny),
            (self.one, tiny, tiny ^ fmt.sign_bit),
            (largest, tiny, 0),
            (top_power, tiny, largest),
        ]


def orient(base, a, b, c, sign_bit):
    """operands built for a + b or c + a x b, negated as the operation negates them"""
    neg_first, neg_second = NEGATIONS[base]
    if base in SUMS:
        return a, b ^ neg_second * sign_bit, c
    return a ^ neg_first * sign_bit, b, c ^ neg_second * sign_bit


def packed_arith_lane(ops, base):
    """operands (a, b, c) of one half lane of an add, multiply or multiply-add"""
    fmt, rng = ops.fmt, ops.rng
    sums = base in SUMS
    roll = rng.random()
    c = 0
    if roll < 0.10:
        a, b, c = ops.special(), ops.any(), ops.any()
    elif roll < 0.15:
        # zero product beside an addend of any size
        a, b = ops.normal(), ops.signed(0)
        a, b = (a, b) if rng.getrandbits(1) else (b, a)
        c = ops.any() if rng.getrandbits(1) else ops.subnormal()
        if sums:
            a, b = ops.signed(0), c
    elif roll < 0.27:
        # ties, normal and subnormal
        pick = rng.randrange(4)
        if sums:
            a, b = ops.tie_sum()
        elif pick == 0:
            a, b, c = ops.tie_fma()
        elif pick == 1:
            a, b = ops.tie_subnormal()
            c = ops.signed(0)
        else:
            top = rng.choice([0, 1, -1, 3, -3, fmt.bias - 1, fmt.bias, fmt.emin, fmt.emin + 1])
            a, b = ops.tie_product(top)
            c = ops.signed(0)
    elif roll < 0.35:
        # massive cancellation
        a, b = ops.normal(fmt.bias - 10, fmt.bias + 10), ops.normal(fmt.bias - 10, fmt.bias + 10)
        if sums:
            b = ops.near(a, 3) ^ fmt.sign_bit
        else:
            c = ops.near(toward_zero(fmt, value_of(fmt, a) * value_of(fmt, b)), 3) ^ fmt.sign_bit
    elif roll < 0.47:
        # results near and below the smallest normal
        if sums:
            a = ops.bits(ops.sign(), rng.randint(0, 2), rng.getrandbits(fmt.frac_bits))
            b = ops.bits(ops.sign(), rng.randint(0, 2), rng.getrandbits(fmt.frac_bits))
        elif rng.random() < 0.4:
            a = ops.bits(0, fmt.bias, rng.getrandbits(fmt.frac_bits))
            ulp = ref.pow2(-fmt.frac_bits)
            eps = rng.choice([ulp / 2, ulp / 4, ulp * 3 / 8, ulp / 8])
            target = ref.pow2(fmt.emin) * (1 - eps)
            b = ops.signed(ops.near(toward_zero(fmt, target / value_of(fmt, a)), 2))
            c = ops.signed(0) if rng.random() < 0.6 else ops.bits(ops.sign(), 0, rng.randint(1, 3))
        else:
            if rng.random() < 0.3:
                a, b = ops.subnormal(), ops.normal(fmt.bias, fmt.bias + fmt.frac_bits + 2)
            else:
                a, b = ops.product_pair(fmt.emin + rng.randint(-fmt.frac_bits - 2, 1))
            c = ops.bits(ops.sign(), rng.randint(0, 2), rng.getrandbits(fmt.frac_bits))
            if rng.random() < 0.3:
                c = ops.signed(0)
    elif roll < 0.57:
        # results near the largest finite value
        if sums:
            a = ops.normal(fmt.exp_ones - 2, fmt.exp_ones - 1)
            b = ops.normal(fmt.exp_ones - 4, fmt.exp_ones - 1)
            if rng.random() < 0.7:
                b = b & ~fmt.sign_bit | a & fmt.sign_bit
        else:
            a, b = ops.product_pair(fmt.bias + rng.randint(-2, 1))
            c = ops.normal(fmt.exp_ones - 6, fmt.exp_ones - 1) if rng.random() < 0.5 else 0
    elif roll < 0.64 and sums:
        # sums past the largest finite value
        a = ops.normal(fmt.exp_ones - 1, fmt.exp_ones - 1)
        b = ops.normal(fmt.exp_ones - 2, fmt.exp_ones - 1) & ~fmt.sign_bit | a & fmt.sign_bit
    elif roll < 0.64:
        # product past the largest finite value, brought back by the addend
        a, b = ops.product_pair(fmt.bias + rng.randint(1, 2))
        a, b = a & ~fmt.sign_bit, b & ~fmt.sign_bit
        c = ops.near(fmt.max_finite, 1 << rng.randint(0, fmt.frac_bits)) | fmt.sign_bit
    elif roll < 0.74:
        # addend far above or below the product
        if sums:
            a = ops.normal(fmt.exp_ones - 8, fmt.exp_ones - 1)
            b = ops.normal(1, 8) if rng.getrandbits(1) else ops.subnormal()
        else:
            target = rng.choice([fmt.emin - fmt.frac_bits - rng.randint(0, fmt.bias),
                                 fmt.bias - rng.randint(0, 2)])
            a, b = ops.product_pair(target)
            if target < fmt.emin - fmt.frac_bits and rng.getrandbits(1):
                a, b = ops.subnormal(), ops.subnormal()
            c = ops.normal(fmt.exp_ones - 4, fmt.exp_ones - 1) if target < 0 else ops.subnormal()
    elif roll < 0.80:
        # products far out of range
        a, b, c = rng.choice(ops.extremes())
        a, b, c = ops.signed(a), ops.signed(b), ops.signed(c)
        if sums:
            b = c if rng.getrandbits(1) else b
    else:
        a, b, c = ops.any(), ops.any(), ops.any()
    return orient(base, a, b, c, fmt.sign_bit)


def half_compare_lane(ops, mode):
    fmt, rng = ops.fmt, ops.rng
    if mode == "eq":
        a = ops.any()
        if rng.random() < 0.3:
            return ops.signed(0), ops.signed(0)
        return a, a
    if mode == "lt":
        a = ops.normal()
        b = ops.near(a, 3)
        if b == a:
            b = a - 1
        return (a, b) if value_of(fmt, a) < value_of(fmt, b) else (b, a)
    roll = rng.random()
    if roll < 0.15:
        pair = [rng.choice([ops.qnan, ops.snan])(), ops.any()]
        rng.shuffle(pair)
        return tuple(pair)
    if roll < 0.3:
        return ops.signed(0), ops.signed(0)
    if roll < 0.45:
        a = ops.normal()
        return a, ops.signed(ops.near(a & ~fmt.sign_bit, 2))
    return ops.any(), ops.any()


def widening_lane(ops, ops32):
    """half sources a and b and binary32 addend c of one word of a widening FMA"""
    fmt, rng = ops.fmt, ops.rng
    roll = rng.random()
    if roll < 0.12:
        return ops.special(), ops.any(), ops32.any() if rng.getrandbits(1) else ops32.special()
    if roll < 0.15:
        a, b = ops.normal(), ops.signed(0)
        return (a, b, ops32.any()) if rng.getrandbits(1) else (b, a, ops32.any())
    if roll < 0.50:
        a, b = ops.product_pair(rng.randint(-12, 12))
        if fmt is BF16 and rng.random() < 0.4:
            target = rng.choice([FP32.emin + rng.randint(-3, 1), FP32.emin - rng.randint(1, 20),
                                 FP32.bias + rng.randint(-1, 1)])
            a, b = ops.product_pair(target)
        product = value_of(fmt, a) * value_of(fmt, b)
        if roll < 0.28:
            # cancellation against the exact product
            near = exact_bits(FP32, -product)
            return a, b, ops32.near(near, 3) if near is not None else ops32.any()
        # binary32 tie of the sum
        exp = lowest_bit(product) + 24 + FP32.bias
        for _ in range(16 if 1 <= exp <= 254 else 0):
            c = ops32.normal(exp, exp)
            if is_tie(FP32, product + value_of(FP32, c)):
                return a, b, c
        return a, b, ops32.any()
    if roll < 0.62 and fmt is BF16:
        # products out of binary32 range, far below it, and addends far from them
        a, b, c16 = rng.choice(ops.extremes())
        c = c16 << 16 if rng.random() < 0.7 else ops32.special()
        return ops.signed(a), ops.signed(b), c ^ rng.getrandbits(1) << 31
    if roll < 0.86 and fmt is BF16:
        # products just past the binary32 range or in its subnormals
        if rng.random() < 0.3:
            a, b = ops.product_pair(FP32.bias + rng.randint(1, 2))
            return a, b, ops32.any()
        # most of them too deep for the binary32 subnormals to hold exactly
        a, b = ops.product_pair(FP32.emin - rng.randint(1 if rng.random() < 0.3 else 9, 22))
        return a, b, 0 if rng.getrandbits(1) else fields(rng.getrandbits(1), 0, rng.getrandbits(23))
    if roll < 0.90:
        # tiny results and tiny addends
        a, b = ops.subnormal(), ops.any() if fmt is FP16 else ops.with_exponent(rng.randint(-24, 0))
        return a, b, fields(rng.getrandbits(1), rng.randint(0, 2), rng.getrandbits(23))
    return ops.any(), ops.any(), ops32.any()


def narrow_source(ops32, dst):
    """binary32 operand near the ties, boundaries and range of the destination format"""
    rng = ops32.rng
    fb = dst.frac_bits
    roll = rng.random()
    if roll < 0.12:
        return ops32.special()
    if roll < 0.50:
        # exactly halfway between two neighbours of the destination, or a few binary32 ulps away
        low = rng.randrange(0, dst.max_finite + 1) if rng.random() < 0.5 else rng.choice(
            [0, 1, frac_mask(dst), frac_mask(dst) + 1, dst.max_finite, dst.max_finite - 1,
             dst.bias << fb, (dst.bias << fb) - 1])
        above = ref.pow2(dst.bias + 1) if low == dst.max_finite else value_of(dst, low + 1)
        word = exact_bits(FP32, (value_of(dst, low) + above) / 2)
        if roll >= 0.40:
            word = max(1, word + rng.randint(-3, 3))
        return word | rng.getrandbits(1) << 31
    if roll < 0.62:
        # tininess and overflow boundaries
        edges = [ref.pow2(dst.emin) * (1 - ref.pow2(-fb - rng.randint(1, 3))),
                 ref.pow2(dst.emin - fb - 1), ref.pow2(dst.emin - fb - 2),
                 ref.pow2(dst.bias) * (2 - ref.pow2(-fb - rng.randint(1, 3)))]
        word = toward_zero(FP32, rng.choice(edges) * (1 + Fraction(rng.randint(-64, 64), 1 << 24)))
        return word | rng.getrandbits(1) << 31
    if roll < 0.82:
        exp = rng.randint(dst.emin - fb - 3, dst.bias + 2) + FP32.bias
        return fields(rng.getrandbits(1), max(0, min(254, exp)), rng.getrandbits(23))
    return ops32.any()


def fp16_lane(base, rm, a, b, c):
    """(result, flags, compare mask) of one FP16 lane from softfloat"""
    sf.set_rounding_mode(MODES[rm])
    sf.set_exception_flags(0)
    sign = FP16.sign_bit
    fa, fb = soft(FP16, a), soft(FP16, b)
    if base == "FADD":
        result = sf.f16_add(fa, fb)
    elif base == "FSUB":
        result = sf.f16_sub(fa, fb)
    elif base == "FMUL":
        result = sf.f16_mul(fa, fb)
    elif base in ("FMA", "FMS", "FNMA", "FNMS"):
        neg_product, neg_addend = NEGATIONS[base]
        result = sf.f16_mul_add(soft(FP16, a ^ neg_product * sign), fb,
                                soft(FP16, c ^ neg_addend * sign))
    elif base in ("FMIN", "FMAX"):
        flags = NV if fmt_is_snan(FP16, a) or fmt_is_snan(FP16, b) else 0
        if fmt_is_nan(FP16, a) and fmt_is_nan(FP16, b):
            return FP16.default_nan, flags, 0
        if fmt_is_nan(FP16, a) or fmt_is_nan(FP16, b):
            return (b if fmt_is_nan(FP16, a) else a), flags, 0
        a_less = sf.f16_lt_quiet(fa, fb) or (a == sign and b == 0)
        return (b if a_less == (base == "FMAX") else a), flags, 0
    elif base == "FABS":
        return a & ~sign, 0, 0
    elif base == "FNEG":
        return a ^ sign, 0, 0
    elif base == "FCMP":
        eq, lt, le = sf.f16_eq(fa, fb), sf.f16_lt_quiet(fa, fb), sf.f16_le_quiet(fa, fb)
        unordered = fmt_is_nan(FP16, a) or fmt_is_nan(FP16, b)
        return 0, sf.get_exception_flags(), eq | lt << 1 | le << 2 | unordered << 3
    else:
        raise ValueError(base)
    flags = sf.get_exception_flags()
    bits = bits_of(result)
    return (FP16.default_nan if fmt_is_nan(FP16, bits) else bits), flags, 0


def half_lane(fmt, base, rm, a, b, c):
    """(result, flags, compare mask) of one half lane: FP16 from softfloat, BF16 from the
    rational reference"""
    if fmt is FP16:
        return fp16_lane(base, rm, a, b, c)
    result, flags = ref.evaluate(BF16, REF_OPS[base], rm, [a, b, c])
    if base == "FCMP":
        return 0, flags, result
    return result, flags, 0


def widen(fmt, bits):
    """exact binary32 of a half value; a NaN keeps its sign, kind and payload"""
    if fmt_is_nan(fmt, bits):
        sign = bits >> (fmt.width - 1)
        return sign << 31 | 0x7F800000 | (bits & frac_mask(fmt)) << (23 - fmt.frac_bits)
    convert = sf.f16_to_f32 if fmt is FP16 else sf.bf16_to_f32
    sf.set_exception_flags(0)
    wide = bits_of(convert(soft(fmt, bits)))
    if sf.get_exception_flags():
        raise RuntimeError(f"widening {bits:04x} was not exact")
    return wide


def convert_lane(kind, fmt, rm, bits):
    """(result, flags) of one conversion between binary32 and a half format"""
    sf.set_rounding_mode(MODES[rm])
    sf.set_exception_flags(0)
    if kind == "narrow":
        convert = sf.f32_to_f16 if fmt is FP16 else sf.f32_to_bf16
        result = bits_of(convert(to_f32(bits)))
        nan = fmt_is_nan(fmt, result)
        return (fmt.default_nan if nan else result), sf.get_exception_flags()
    convert = sf.f16_to_f32 if fmt is FP16 else sf.bf16_to_f32
    result = bits_of(convert(soft(fmt, bits)))
    return (DEFAULT_NAN if is_nan(result) else result), sf.get_exception_flags()


def exact_packed(fmt, base, a, b, c):
    """exact (m, e) of a packed add, multiply or multiply-add, None for a non-finite operand"""
    values = [dyadic(fmt, x) for x in (a, b, c)]
    if None in values:
        return None
    x, y, z = values
    if base in SUMS:
        return dyadic_sum(x, (-y[0], y[1]) if base == "FSUB" else y)
    product = (x[0] * y[0], x[1] + y[1])
    if base == "FMUL":
        return product
    neg_product, neg_addend = NEGATIONS[base]
    return dyadic_sum((-product[0] if neg_product else product[0], product[1]),
                      (-z[0] if neg_addend else z[0], z[1]))


FLAG_EVENTS = ((NV, "nv"), (0x04, "of"), (0x02, "uf"), (0x01, "nx"))


def lane_events(dst, result, flags, exact, operands):
    """what one lane exercised: its flags, a tie, subnormal and NaN operands, a subnormal result"""
    events = {name for bit, name in FLAG_EVENTS if flags & bit}
    if exact is not None and dyadic_tie(dst, exact):
        events.add("tie")
    for fmt, bits in operands:
        if bits & fmt.inf == 0 and bits & frac_mask(fmt):
            events.add("subnormal operand")
        if fmt_is_nan(fmt, bits):
            events.add("snan operand" if fmt_is_snan(fmt, bits) else "qnan operand")
    if result & dst.inf == 0 and result & frac_mask(dst):
        events.add("subnormal result")
    return events


def required_events(op):
    """events that every rounding mode, and the operation over all modes, must see"""
    kind, fmt, base, bcast, _ = half_form(op)
    nans = {"qnan operand", "snan operand", "nv"}
    if kind == "packed" and base == "FCMP":
        return set(), nans | {"subnormal operand", "eq", "lt", "le", "un"}
    if kind == "packed" and base not in SUMS + PRODUCTS:
        return set(), nans - ({"nv"} if base in ("FABS", "FNEG") else set()) | {"subnormal operand"}
    if kind == "widen":
        return set(), nans | {"subnormal operand"}
    if kind == "packed":
        # tiny sums are exact and never underflow
        rounding = {"tie", "of", "nx"} | (set() if base in SUMS else {"uf"})
        overall = nans | {"subnormal operand", "subnormal result"}
    elif kind == "wide_fma":
        rounding = {"tie", "nx"} | ({"of", "uf"} if fmt is BF16 else set())
        overall = nans | {"subnormal operand"}
    else:
        # truncating a binary32 value never leaves the BF16 range, which rules out OF in RTZ
        rounding = {"tie", "uf", "nx", "subnormal result"} | ({"of"} if fmt is FP16 else set())
        overall = nans | {"of"}

    # a broadcast form rounds as its plain form does, and only its b operand differs
    if bcast:
        return {"nx"}, overall | rounding
    return rounding, overall | rounding


def half_instruction(ops32, halves, op, rm, seen, preset=None):
    """one instruction of random lanes, or a quad of the preset lanes (a, b, c) when given"""
    rng = ops32.rng
    kind, fmt, base, bcast, source = half_form(op)
    ops = halves[fmt]
    sz = 2 if preset else rng.choice([0, 0, 1, 2, 2])
    words = 1 << sz
    a = [rng.getrandbits(32) for _ in range(4)]
    b = [rng.getrandbits(32) for _ in range(4)]
    c = [rng.getrandbits(32) for _ in range(4)]
    results = [0, 0, 0, 0]
    flags = 0
    masks = []
    events = set()
    lanes = 2 * words if kind == "packed" else words
    focus = rng.randrange(lanes) if lanes > 1 and rng.random() < 0.4 and base != "FCMP" else None
    focus = None if preset else focus
    cmp_mode = rng.choice(["eq", "lt", "any", "any"])

    if kind == "packed":
        for lane in range(lanes):
            word, index = lane // 2, lane % 2
            if focus is not None and lane != focus:
                x, y, z = ops.one, ops.one, 0
            elif preset:
                x, y, z = orient(base, *preset[lane % len(preset)], fmt.sign_bit)
            elif base in SUMS + PRODUCTS:
                x, y, z = packed_arith_lane(ops, base)
            elif base in ("FMIN", "FMAX", "FCMP"):
                x, y = half_compare_lane(ops, cmp_mode if base == "FCMP" else "any")
                z = rng.getrandbits(16)
            else:
                x, y, z = ops.any(), rng.getrandbits(16), rng.getrandbits(16)
            a[word] = with_half(a[word], index, x)
            b[word] = with_half(b[word], index, y)
            c[word] = with_half(c[word], index, z)
        if bcast:
            pick = focus if focus is not None else 0 if preset else rng.randrange(lanes)
            b[0] = with_half(b[0], 0, half_of_word(b[pick // 2], pick % 2))
        for lane in range(lanes):
            word, index = lane // 2, lane % 2
            x, z = half_of_word(a[word], index), half_of_word(c[word], index)
            y = half_of_word(b[0], 0) if bcast else half_of_word(b[word], index)
            result, lane_flags, mask = half_lane(fmt, base, rm, x, y, z)
            results[word] |= result << (16 * index)
            flags |= lane_flags
            masks.append(mask)
            if base in ("FABS", "FNEG"):
                sources = [x]
            elif base in PRODUCTS[1:]:
                sources = [x, y, z]
            else:
                sources = [x, y]
            exact = exact_packed(fmt, base, x, y, z) if base in SUMS + PRODUCTS else None
            events |= lane_events(fmt, result, lane_flags, exact, [(fmt, v) for v in sources])
    elif kind == "wide_fma":
        for word in range(words):
            if focus is not None and word != focus:
                x, y, c[word] = ops.one, ops.one, 0
            elif preset:
                x, y, c[word] = orient(base, *preset[word % len(preset)], fmt.sign_bit)
            else:
                x, y, c[word] = orient(base, *widening_lane(ops, ops32), fmt.sign_bit)
            a[word] = with_half(a[word], source, x)
            b[word] = with_half(b[word], source, y)
        if bcast:
            pick = focus if focus is not None else 0 if preset else rng.randrange(words)
            b[0] = with_half(b[0], source, half_of_word(b[pick], source))
        for word in range(words):
            x, y = half_of_word(a[word], source), half_of_word(b[0] if bcast else b[word], source)
            results[word], lane_flags, _ = lane_result(base, rm, widen(fmt, x), widen(fmt, y), c[word])
            flags |= lane_flags
            values = [dyadic(fmt, x), dyadic(fmt, y), dyadic(FP32, c[word])]
            exact = None
            if None not in values:
                product = values[0][0] * values[1][0] * (-1 if base == "FMS" else 1)
                exact = dyadic_sum((product, values[0][1] + values[1][1]), values[2])
            events |= lane_events(FP32, results[word], lane_flags, exact,
                                  [(fmt, x), (fmt, y), (FP32, c[word])])
    elif kind == "narrow":
        for word in range(words):
            if focus is not None and word != focus:
                a[word], b[word] = ONE, ONE
            else:
                a[word], b[word] = narrow_source(ops32, fmt), narrow_source(ops32, fmt)
            low, low_flags = convert_lane(kind, fmt, rm, a[word])
            high, high_flags = convert_lane(kind, fmt, rm, b[word])
            results[word] = high << 16 | low
            flags |= low_flags | high_flags
            for word_in, half_out, half_flags in ((a[word], low, low_flags), (b[word], high, high_flags)):
                events |= lane_events(fmt, half_out, half_flags, dyadic(FP32, word_in), [(FP32, word_in)])
    else:
        for word in range(words):
            x = ops.one if focus is not None and word != focus else (
                ops.special() if rng.random() < 0.25 else ops.any())
            a[word] = with_half(a[word], source, x)
            results[word], lane_flags = convert_lane(kind, fmt, rm, x)
            flags |= lane_flags
            events |= lane_events(FP32, results[word], lane_flags, None, [(fmt, x)])

    cmp = ref.fcmp_lanes(masks) if base == "FCMP" else 0
    if base == "FCMP":
        events |= {name for bit, name in ((1, "eq"), (2, "lt"), (4, "le"), (8, "un")) if cmp & bit}
    seen.setdefault(op, set()).update((rm, event) for event in events)
    words_out = [HALF_OPS[op], rm, sz] + a + b + c + results + [flags, cmp]
    return " ".join(f"{w:08x}" for w in words_out)


def extreme_presets(ops, op):
    """the format's extreme lanes, as given and with random signs, in quads of instructions"""
    kind, fmt, base, _, _ = half_form(op)
    lanes = ops.extremes()
    lanes += [(ops.signed(x), ops.signed(y), ops.signed(z)) for x, y, z in lanes]
    if kind == "packed" and base in SUMS:
        lanes = [(x, z, 0) for x, _, z in lanes] + [(x, y, 0) for x, y, _ in lanes]
    elif kind == "wide_fma":
        tiny, largest = ops.bits(0, 0, 1), fmt.max_finite
        lanes = [(x, y, widen(fmt, z)) for x, y, z in lanes]
        lanes += [(tiny, tiny, 1), (largest, largest, 0x80000001), (tiny, tiny, 0x7F7FFFFF)]
    elif kind != "packed" or base not in PRODUCTS:
        return []
    width = 8 if kind == "packed" else 4
    return [lanes[start:start + width] for start in range(0, len(lanes), width)]


def missing_events(seen):
    missing = []
    for op in HALF_OPS:
        per_mode, overall = required_events(op)
        events = seen.get(op, set())
        for rm in range(len(MODES)):
            found = {event for mode, event in events if mode == rm}
            missing += [f"{op} rm {rm} {event}" for event in sorted(per_mode - found)]
        missing += [f"{op} {event}" for event in sorted(overall - {e for _, e in events})]
    return missing


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=1500, help="instructions per binary32 operation")
    parser.add_argument("--half-count", type=int, default=300,
                        help="instructions per class-HFP operation")
    args = parser.parse_args()

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    ops = Operands(random.Random(args.seed))
    lines = [f"# generated by gen_fp_vectors.py --seed {args.seed} --count {args.count} "
             f"--half-count {args.half_count}"]
    for op in OPS:
        for index in range(args.count):
            lines.append(instruction(ops, op, index % len(MODES)))

    halves = {fmt: HalfOperands(ops.rng, fmt) for fmt in (FP16, BF16)}
    seen = {}
    for op in HALF_OPS:
        for index in range(args.half_count):
            lines.append(half_instruction(ops, halves, op, index % len(MODES), seen))
        for preset in extreme_presets(halves[half_form(op)[1]], op):
            for rm in range(len(MODES)):
                lines.append(half_instruction(ops, halves, op, rm, seen, preset))
    missing = missing_events(seen)
    for text in missing:
        print(f"gen_fp_vectors: no vector covers {text}")

    with open(args.out, "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
