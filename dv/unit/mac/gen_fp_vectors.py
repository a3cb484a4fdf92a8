#!/usr/bin/env python3
"""FP32 reference vectors for the MAC unit testbench, computed with softfloatpy.

Each line is one instruction: op rm sz a0..a3 b0..b3 c0..c3 r0..r3 fflags cmp, in hex.
Words past the group size are random and their results are written as 0.
fflags is {nv, dz, of, uf, nx} ORed over the lanes, cmp is {un, le, lt, eq}.
"""

import argparse
import random
import struct
import sys

import softfloatpy as sf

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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=1500, help="instructions per operation")
    args = parser.parse_args()

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    ops = Operands(random.Random(args.seed))
    lines = [f"# generated by gen_fp_vectors.py --seed {args.seed} --count {args.count}"]
    for op in OPS:
        for index in range(args.count):
            lines.append(instruction(ops, op, index % len(MODES)))
    with open(args.out, "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
