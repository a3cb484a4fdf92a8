#!/usr/bin/env python3
import argparse
import sys
from collections import namedtuple
from fractions import Fraction

RNE, RTZ, RDN, RUP, RMM = range(5)
NX, UF, OF, DZ, NV = 0x01, 0x02, 0x04, 0x08, 0x10
ZERO, FINITE, INF, QNAN, SNAN = range(5)
UN, LT, EQ, GT = range(4)
CMP_EQ, CMP_LT, CMP_LE, CMP_UN = 0x1, 0x2, 0x4, 0x8

HALF = Fraction(1, 2)

# negate product, negate addend
FMA_SIGNS = {
    "fma": (0, 0),
    "fms": (1, 0),
    "fnma": (1, 1),
    "fnms": (0, 1),
}

Operand = namedtuple("Operand", "cls sign value")


class Format:
    def __init__(self, name, exp_bits, frac_bits):
        self.name = name
        self.exp_bits = exp_bits
        self.frac_bits = frac_bits
        self.width = 1 + exp_bits + frac_bits
        self.sign_bit = 1 << (self.width - 1)
        self.exp_ones = (1 << exp_bits) - 1
        self.bias = (1 << (exp_bits - 1)) - 1
        self.emin = 1 - self.bias
        self.quiet_bit = 1 << (frac_bits - 1)
        self.inf = self.exp_ones << frac_bits
        self.max_finite = self.inf - 1
        self.default_nan = self.inf | self.quiet_bit


FP16 = Format("fp16", 5, 10)
BF16 = Format("bf16", 8, 7)
FP32 = Format("fp32", 8, 23)
FORMATS = {fmt.name: fmt for fmt in (FP16, BF16, FP32)}


def pow2(n):
    return Fraction(1 << n) if n >= 0 else Fraction(1, 1 << -n)


def floor_log2(x):
    top = x.numerator.bit_length() - x.denominator.bit_length()
    return top if x >= pow2(top) else top - 1


def get_format(fmt):
    return FORMATS[fmt] if isinstance(fmt, str) else fmt


def decode(fmt, bits):
    sign = (bits >> (fmt.width - 1)) & 1
    exp = (bits >> fmt.frac_bits) & fmt.exp_ones
    frac = bits & (fmt.quiet_bit * 2 - 1)
    if exp == fmt.exp_ones:
        if frac == 0:
            return Operand(INF, sign, None)
        return Operand(QNAN if frac & fmt.quiet_bit else SNAN, sign, None)
    if exp == 0 and frac == 0:
        return Operand(ZERO, sign, Fraction(0))
    if exp == 0:
        mag = frac * pow2(fmt.emin - fmt.frac_bits)
    else:
        mag = (frac | fmt.quiet_bit * 2) * pow2(exp - fmt.bias - fmt.frac_bits)
    return Operand(FINITE, sign, -mag if sign else mag)


def is_nan(x):
    return x.cls in (QNAN, SNAN)


def round_integer(x, sign, rm):
    whole = x.numerator // x.denominator
    rem = x - whole
    if rem == 0:
        return whole, False
    if rm == RTZ:
        up = False
    elif rm == RDN:
        up = bool(sign)
    elif rm == RUP:
        up = not sign
    elif rm == RMM:
        up = rem >= HALF
    else:
        up = rem > HALF or (rem == HALF and whole & 1 == 1)
    return whole + up, True


def overflow_bits(fmt, sign, rm):
    if rm == RTZ:
        to_inf = False
    elif rm == RDN:
        to_inf = bool(sign)
    elif rm == RUP:
        to_inf = not sign
    else:
        to_inf = True
    return sign * fmt.sign_bit | (fmt.inf if to_inf else fmt.max_finite)


def round_value(fmt, value, rm):
    """Bits and flags of a nonzero exact value rounded once to fmt."""
    sign = 1 if value < 0 else 0
    mag = -value if sign else value
    fb = fmt.frac_bits
    top = floor_log2(mag)
    lsb = max(top, fmt.emin) - fb
    sig, inexact = round_integer(mag * pow2(-lsb), sign, rm)
    if sig >> (fb + 1):
        sig >>= 1
        lsb += 1
    if sig >> fb and lsb + fb + fmt.bias >= fmt.exp_ones:
        return overflow_bits(fmt, sign, rm), OF | NX

    flags = NX if inexact else 0
    if inexact and top < fmt.emin:
        # tininess after rounding, unbounded exponent
        wide, _ = round_integer(mag * pow2(fb - top), sign, rm)
        if wide * pow2(top - fb) < pow2(fmt.emin):
            flags |= UF

    if sig >> fb:
        bits = (lsb + fb + fmt.bias) << fb | (sig - (1 << fb))
    else:
        bits = sig
    return sign * fmt.sign_bit | bits, flags


def zero_bits(fmt, sign):
    return sign * fmt.sign_bit


def inf_bits(fmt, sign):
    return sign * fmt.sign_bit | fmt.inf


def signed_zero_sum(fmt, sign_a, sign_b, rm):
    if sign_a == sign_b:
        return zero_bits(fmt, sign_a)
    return zero_bits(fmt, 1 if rm == RDN else 0)


def finish_sum(fmt, value, rm):
    if value == 0:
        return zero_bits(fmt, 1 if rm == RDN else 0), 0
    return round_value(fmt, value, rm)


def negate(x):
    return Operand(x.cls, x.sign ^ 1, None if x.value is None else -x.value)


def op_add(fmt, a, b, rm):
    flags = NV if SNAN in (a.cls, b.cls) else 0
    if is_nan(a) or is_nan(b):
        return fmt.default_nan, flags
    if a.cls == INF and b.cls == INF and a.sign != b.sign:
        return fmt.default_nan, NV
    if INF in (a.cls, b.cls):
        return inf_bits(fmt, a.sign if a.cls == INF else b.sign), 0
    if a.cls == ZERO and b.cls == ZERO:
        return signed_zero_sum(fmt, a.sign, b.sign, rm), 0
    return finish_sum(fmt, a.value + b.value, rm)


def op_mul(fmt, a, b, rm):
    zero_inf = {a.cls, b.cls} == {ZERO, INF}
    flags = NV if SNAN in (a.cls, b.cls) else 0
    if is_nan(a) or is_nan(b):
        return fmt.default_nan, flags
    if zero_inf:
        return fmt.default_nan, NV
    sign = a.sign ^ b.sign
    if INF in (a.cls, b.cls):
        return inf_bits(fmt, sign), 0
    if ZERO in (a.cls, b.cls):
        return zero_bits(fmt, sign), 0
    return round_value(fmt, a.value * b.value, rm)


def op_fma(fmt, a, b, c, rm):
    zero_inf = {a.cls, b.cls} == {ZERO, INF}
    flags = NV if SNAN in (a.cls, b.cls, c.cls) else 0

    # 0 x inf raises NV even with a quiet NaN addend, as softfloat does
    if is_nan(a) or is_nan(b) or is_nan(c):
        return fmt.default_nan, flags | (NV if zero_inf else 0)
    if zero_inf:
        return fmt.default_nan, NV

    sign = a.sign ^ b.sign
    if INF in (a.cls, b.cls):
        if c.cls == INF and c.sign != sign:
            return fmt.default_nan, NV
        return inf_bits(fmt, sign), 0
    if c.cls == INF:
        return inf_bits(fmt, c.sign), 0
    if ZERO in (a.cls, b.cls) and c.cls == ZERO:
        return signed_zero_sum(fmt, sign, c.sign, rm), 0
    return finish_sum(fmt, a.value * b.value + c.value, rm)


def order_key(x):
    if x.cls == INF:
        return (1 - 2 * x.sign, 0)
    return (0, x.value)


def less(a, b):
    return order_key(a) < order_key(b) or (order_key(a) == order_key(b) and a.sign > b.sign)


def op_minmax(fmt, a, b, a_bits, b_bits, want_max):
    flags = NV if SNAN in (a.cls, b.cls) else 0
    if is_nan(a) and is_nan(b):
        return fmt.default_nan, flags
    if is_nan(a):
        return b_bits, flags
    if is_nan(b):
        return a_bits, flags
    a_less = less(a, b)
    if want_max:
        return (b_bits if a_less else a_bits), flags
    return (a_bits if a_less else b_bits), flags


def op_compare(a, b, signaling):
    """Relation UN, LT, EQ or GT and its flags; quiet unless signaling."""
    unordered = is_nan(a) or is_nan(b)
    if SNAN in (a.cls, b.cls) or (signaling and unordered):
        flags = NV
    else:
        flags = 0
    if unordered:
        return UN, flags
    if order_key(a) == order_key(b):
        return EQ, flags
    return (LT if order_key(a) < order_key(b) else GT), flags


def compare_mask(relation):
    mask = {UN: CMP_UN, LT: CMP_LT | CMP_LE, EQ: CMP_EQ | CMP_LE, GT: 0}
    return mask[relation]


def fcmp_lanes(masks):
    """FCMP flag word: EQ, LT and LE when every lane holds them, UN when any lane is unordered."""
    every = CMP_EQ | CMP_LT | CMP_LE
    for mask in masks:
        every &= mask
    return every | (CMP_UN if any(mask & CMP_UN for mask in masks) else 0)


def op_convert(dst, a, rm):
    if is_nan(a):
        return dst.default_nan, NV if a.cls == SNAN else 0
    if a.cls == INF:
        return inf_bits(dst, a.sign), 0
    if a.cls == ZERO:
        return zero_bits(dst, a.sign), 0
    return round_value(dst, a.value, rm)


def evaluate(fmt, op, rm, operands, dst=None):
    """Result bits and flags of op on operand bits in fmt, rounded by FPCR.RM rm.

    cvt rounds the operand to dst. A fma-class op with dst takes a and b in fmt
    and the addend and result in dst, as the widening forms do. cmp and cmps
    (quiet and signalling) return the compare mask EQ 1, LT 2, LE 4, UN 8.
    """
    fmt = get_format(fmt)
    dst = get_format(dst) if dst is not None else fmt
    rm = rm if 0 <= rm <= RMM else RNE  # FPCR.RM 5 to 7 act as nearest even
    bits = [int(x) & ((1 << fmt.width) - 1) for x in operands[:2]]
    values = [decode(fmt, x) for x in bits]

    if op == "add":
        return op_add(fmt, values[0], values[1], rm)
    if op == "sub":
        return op_add(fmt, values[0], negate(values[1]), rm)
    if op == "mul":
        return op_mul(fmt, values[0], values[1], rm)
    if op in FMA_SIGNS:
        neg_product, neg_addend = FMA_SIGNS[op]
        a = negate(values[0]) if neg_product else values[0]
        c = decode(dst, int(operands[2]) & ((1 << dst.width) - 1))
        c = negate(c) if neg_addend else c
        return op_fma(dst, a, values[1], c, rm)
    if op == "min":
        return op_minmax(fmt, values[0], values[1], bits[0], bits[1], False)
    if op == "max":
        return op_minmax(fmt, values[0], values[1], bits[0], bits[1], True)
    if op == "abs":
        return bits[0] & ~fmt.sign_bit, 0
    if op == "neg":
        return bits[0] ^ fmt.sign_bit, 0
    if op in ("cmp", "cmps"):
        relation, flags = op_compare(values[0], values[1], op == "cmps")
        return compare_mask(relation), flags
    if op == "cvt":
        return op_convert(dst, values[0], rm)
    raise ValueError(f"unknown operation {op}")


def run_line(fields):
    fmt, op, rm = fields[0], fields[1], int(fields[2], 0)
    rest = fields[3:]
    dst = None
    if rest and rest[-1] in FORMATS:
        dst = rest.pop()
    result, flags = evaluate(fmt, op, rm, [int(x, 16) for x in rest], dst)
    digits = 1 if op in ("cmp", "cmps") else get_format(dst or fmt).width // 4
    return f"{result:0{digits}x} {flags:02x}"


def main():
    parser = argparse.ArgumentParser(
        description="Exact FP16, BF16 and binary32 lane reference. Prints the result bits and the flags "
        "(NX 01, UF 02, OF 04, DZ 08, NV 10) in hex.",
        epilog="examples: 'bf16 fma 4 3f80 3c00 bf81', 'fp32 cvt 0 3f808000 --dst bf16'; "
        "a --batch line holds the same fields with the destination format as an optional last field",
    )
    parser.add_argument("--batch", action="store_true", help="read one operation a line from stdin")
    parser.add_argument("--dst", choices=sorted(FORMATS), help="result format of cvt or a widening fma")
    parser.add_argument("fields", nargs="*", help="format op rm operand...")
    args = parser.parse_args()
    if args.batch:
        for line in sys.stdin:
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                print(run_line(fields))
        return
    if len(args.fields) < 4:
        parser.error("need format, op, rm and at least one operand")
    print(run_line(args.fields + ([args.dst] if args.dst else [])))


if __name__ == "__main__":
    main()
