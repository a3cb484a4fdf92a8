#!/usr/bin/env python3
import argparse
import os
import random
import sys
from collections import Counter
from fractions import Fraction

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import half_ref as ref  # noqa: E402

try:
    import softfloatpy as sf
except ImportError as err:
    print(f"softfloatpy cannot be imported ({err}), so the reference is unchecked")
    print("0 passed, 1 failed")
    sys.exit(1)

FP16, BF16, FP32 = ref.FP16, ref.BF16, ref.FP32
SF_MODES = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
FLAG_MASK = ref.NX | ref.UF | ref.OF | ref.DZ | ref.NV
SHOWN_MISMATCHES = 25


def pack(kind, bits):
    return kind.from_bytes(bits.to_bytes(kind.size() // 8, "big"))


def unpack(value):
    return int.from_bytes(value.to_bytes(), "big")


def flags_now():
    return int(sf.get_exception_flags()) & FLAG_MASK


def call(function, *args):
    sf.set_exception_flags(0)
    result = function(*args)
    return result, flags_now()


def is_nan_bits(fmt, bits):
    return (bits & fmt.inf) == fmt.inf and bits & (fmt.quiet_bit * 2 - 1) != 0


def is_snan_bits(fmt, bits):
    return is_nan_bits(fmt, bits) and not bits & fmt.quiet_bit


class Tally:
    def __init__(self):
        self.passed = Counter()
        self.failed = Counter()
        self.skipped = Counter()
        self.shown = 0

    def record(self, group, ok, text):
        if ok:
            self.passed[group] += 1
            return
        self.failed[group] += 1
        if self.shown < SHOWN_MISMATCHES:
            self.shown += 1
            print(f"MISMATCH {group}: {text}")

    def result(self, group, text, fmt, got, sf_bits, sf_flags, keep_payload=False):
        bits, flags = got

        # softfloat keeps its own NaN payload, the lanes give the default NaN
        if is_nan_bits(fmt, sf_bits) and not keep_payload:
            ok = bits == fmt.default_nan
        else:
            ok = bits == sf_bits
        ok = ok and flags == sf_flags
        digits = fmt.width // 4
        text += f": reference {bits:0{digits}x}/{flags:02x}, softfloat {sf_bits:0{digits}x}/{sf_flags:02x}"
        self.record(group, ok, text)


def hexes(*values):
    return " ".join(f"{value:x}" for value in values)


# operand sources


def special_values(fmt):
    fb = fmt.frac_bits
    one = fmt.bias << fb
    frac_mask = (1 << fb) - 1
    magnitudes = [
        0, 1, 2, frac_mask, frac_mask - 1, fmt.quiet_bit, 1 << fb, (1 << fb) | 1, (2 << fb) | frac_mask,
        fmt.max_finite, fmt.max_finite - 1, fmt.inf, fmt.default_nan, fmt.default_nan | 1, fmt.inf | 1,
        fmt.inf | (fmt.quiet_bit >> 1), fmt.inf | (fmt.quiet_bit - 1), one, one + 1, one - 1, one | frac_mask,
        (fmt.bias + 1) << fb,
    ]
    return magnitudes + [magnitude | fmt.sign_bit for magnitude in magnitudes]


def with_trailing_zeros(rng, frac_bits, zeros):
    """A significand with its hidden bit and its lowest set bit at position zeros."""
    sig = (1 << frac_bits) | rng.getrandbits(frac_bits)
    return (sig >> zeros << zeros) | (1 << zeros)


def field_bits(fmt, sign, exp, frac):
    return sign * fmt.sign_bit | exp << fmt.frac_bits | frac


def random_operand(rng, fmt, specials):
    fb = fmt.frac_bits
    sign = rng.getrandbits(1)
    pick = rng.random()
    if pick < 0.12:
        return rng.choice(specials)
    if pick < 0.24:
        return field_bits(fmt, sign, 0, rng.randrange(1, 1 << fb))
    if pick < 0.40:
        exp = rng.choice([1, 2, 3, fmt.exp_ones - 3, fmt.exp_ones - 2, fmt.exp_ones - 1])
        return field_bits(fmt, sign, exp, rng.getrandbits(fb))
    if pick < 0.85:
        exp = fmt.bias + rng.randint(-6, 6)
        return field_bits(fmt, sign, exp, rng.getrandbits(fb))
    return rng.getrandbits(fmt.width)


def normal_with_exponent(rng, fmt, exponent):
    exponent = min(max(exponent, fmt.emin), fmt.bias)
    return field_bits(fmt, rng.getrandbits(1), exponent + fmt.bias, rng.getrandbits(fmt.frac_bits))


def product_pair(rng, fmt, target):
    """Two normal operands whose product has an exponent near target."""
    low = max(fmt.emin, target - fmt.bias)
    high = min(fmt.bias, target - fmt.emin)
    exp_a = rng.randint(low, high) if low <= high else rng.randint(fmt.emin, fmt.bias)
    return normal_with_exponent(rng, fmt, exp_a), normal_with_exponent(rng, fmt, target - exp_a)


def product_targets(fmt):
    emin = fmt.emin
    fb = fmt.frac_bits
    near_one = [0, 3, -3]
    near_overflow = [fmt.bias - 1, fmt.bias, fmt.bias + 1]
    near_tiny = [emin - 2, emin - 1, emin]
    near_smallest = [emin - fb - 2, emin - fb - 1, emin - fb]
    return near_one + near_overflow + near_tiny + near_smallest


def boundaries(fmt):
    """Exact values where rounding, tininess or overflow changes."""
    fb = fmt.frac_bits
    emin = ref.pow2(fmt.emin)
    ulp_min = ref.pow2(fmt.emin - fb)
    top = ref.pow2(fmt.bias)
    return [
        (2 - ref.pow2(-fb)) * top,
        (2 - ref.pow2(-fb - 1)) * top,
        2 * top,
        emin,
        emin * (1 - ref.pow2(-fb - 1)),
        emin * (1 - ref.pow2(-fb - 2)),
        emin - ulp_min,
        ulp_min,
        ulp_min / 2,
        ulp_min * Fraction(3, 2),
        ulp_min / 4,
    ]


def near_value(rng, fmt, target):
    """Representable neighbours of a jittered boundary, as bits."""
    fb = fmt.frac_bits
    jitter = 1 + Fraction(rng.randint(-64, 64), 1 << (fb + rng.randint(2, 14)))
    value = target * jitter * (-1 if rng.getrandbits(1) else 1)
    below, _ = ref.round_value(fmt, value, ref.RTZ)
    above, _ = ref.round_value(fmt, value, ref.RUP if value > 0 else ref.RDN)
    return [bits for bits in (below, above) if not is_nan_bits(fmt, bits) and (bits & fmt.inf) != fmt.inf]


def value_of(fmt, bits):
    return ref.decode(fmt, bits).value


def is_tie(fmt, value):
    if value is None or value == 0:
        return False
    magnitude = abs(value)
    quantum = ref.pow2(max(ref.floor_log2(magnitude), fmt.emin) - fmt.frac_bits)
    return (magnitude / quantum).denominator == 2


def finite(fmt, bits):
    return (bits & fmt.inf) != fmt.inf


class Vectors:
    def __init__(self, rng, fmt):
        self.rng = rng
        self.fmt = fmt
        self.specials = special_values(fmt)

    def operand(self):
        return random_operand(self.rng, self.fmt, self.specials)

    def special_triples(self):
        fmt = self.fmt
        one = fmt.bias << fmt.frac_bits
        classes = [0, fmt.sign_bit, fmt.inf, fmt.inf | fmt.sign_bit, fmt.default_nan, fmt.inf | 1, one, 1]
        classes.append(fmt.max_finite | fmt.sign_bit)
        return [(a, b, c) for a in classes for b in classes for c in classes]

    def special_pairs(self):
        return [(a, b) for a in self.specials for b in self.specials]

    def random_pairs(self, count):
        return [(self.operand(), self.operand()) for _ in range(count)]

    def product_pairs(self, count):
        targets = product_targets(self.fmt)
        return [product_pair(self.rng, self.fmt, self.rng.choice(targets)) for _ in range(count)]

    def near_products(self, count):
        fmt, rng = self.fmt, self.rng
        pairs = []
        while len(pairs) < count:
            target = rng.choice(boundaries(fmt))
            exp_target = ref.floor_log2(target)
            a, _ = product_pair(rng, fmt, exp_target)
            for b in near_value(rng, fmt, target / abs(value_of(fmt, a))):
                pairs.append((a, b))
        return pairs

    def near_sums(self, count):
        fmt, rng = self.fmt, self.rng
        pairs = []
        while len(pairs) < count:
            target = rng.choice(boundaries(fmt))
            for a in near_value(rng, fmt, target * (1 + Fraction(rng.randint(-8, 8), 16))):
                for b in near_value(rng, fmt, target - abs(value_of(fmt, a))):
                    pairs.append((a ^ (fmt.sign_bit if value_of(fmt, a) < 0 else 0), b))
        return pairs

    def tie_product(self):
        """Significands whose product ends in a one followed by zeros just below the result quantum."""
        fmt, rng = self.fmt, self.rng
        fb = fmt.frac_bits
        drop = rng.choice([fb, fb + 1, fb + 1 + rng.randint(1, 4)])
        zeros_a = rng.randint(max(0, drop - 1 - fb), min(fb, drop - 1))
        sig_a = with_trailing_zeros(rng, fb, zeros_a)
        sig_b = with_trailing_zeros(rng, fb, drop - 1 - zeros_a)
        if drop > fb + 1:
            exp_sum = fmt.emin + fb - drop
        else:
            exp_sum = rng.choice([0, 2, -2, fmt.bias - 1, fmt.bias, fmt.emin, fmt.emin + 1])
        exp_a = rng.randint(max(fmt.emin, exp_sum - fmt.bias), min(fmt.bias, exp_sum - fmt.emin))
        a = field_bits(fmt, rng.getrandbits(1), exp_a + fmt.bias, sig_a - (1 << fb))
        b = field_bits(fmt, rng.getrandbits(1), exp_sum - exp_a + fmt.bias, sig_b - (1 << fb))
        return a, b

    def tie_sum(self):
        """A normal a and a b whose lowest set bit is half an ulp of a."""
        fmt, rng = self.fmt, self.rng
        fb = fmt.frac_bits
        exp_a = rng.randint(fmt.emin + 1, fmt.bias)
        a = normal_with_exponent(rng, fmt, exp_a)
        exp_b = rng.randint(max(fmt.emin, exp_a - fb - 1), exp_a - 1)
        sig_b = with_trailing_zeros(rng, fb, exp_a - exp_b - 1)
        return a, field_bits(fmt, rng.getrandbits(1), exp_b + fmt.bias, sig_b - (1 << fb))

    def tie_pairs(self, count, combine):
        fmt = self.fmt
        pairs = []
        for _ in range(count * 8):
            if len(pairs) >= count:
                break
            if combine == "mul":
                a, b = self.tie_product()
                exact = value_of(fmt, a) * value_of(fmt, b)
            else:
                a, b = self.tie_sum()
                exact = value_of(fmt, a) + value_of(fmt, b)
            if is_tie(fmt, exact):
                pairs.append((a, b))
        return pairs

    def addend_for(self, a, b, mode):
        fmt, rng = self.fmt, self.rng
        product = None
        if finite(fmt, a) and finite(fmt, b):
            product = value_of(fmt, a) * value_of(fmt, b)
        if product is None or mode == "random":
            return self.operand()
        if mode == "cancel" and product != 0:
            near = near_value(rng, fmt, -product * (1 + Fraction(rng.randint(-4, 4), 1 << fmt.frac_bits)))
            return rng.choice(near) if near else self.operand()
        target = rng.choice(boundaries(fmt)) * (-1 if rng.getrandbits(1) else 1)
        near = near_value(rng, fmt, abs(target - product)) if target != product else []
        if not near:
            return self.operand()
        c = rng.choice(near)
        return c | fmt.sign_bit if target - product < 0 else c & ~fmt.sign_bit

    def triples(self, count):
        rng = self.rng
        triples = []
        for i in range(count):
            kind = i % 4
            if kind == 0:
                a, b = self.operand(), self.operand()
                triples.append((a, b, self.addend_for(a, b, "random")))
            elif kind == 1:
                a, b = self.product_pairs(1)[0]
                triples.append((a, b, self.addend_for(a, b, "cancel")))
            elif kind == 2:
                a, b = self.product_pairs(1)[0]
                triples.append((a, b, self.addend_for(a, b, "boundary")))
            else:
                triples.append(tuple(rng.choice(self.specials) for _ in range(3)))
        return triples

    def tie_triples(self, count):
        """A tie product plus an addend that is a multiple of the product's quantum."""
        fmt, rng = self.fmt, self.rng
        fb = fmt.frac_bits
        triples = []
        for _ in range(count * 8):
            if len(triples) >= count:
                break
            a, b = self.tie_product()
            product = value_of(fmt, a) * value_of(fmt, b)
            top = ref.floor_log2(abs(product))
            exp_c = rng.randint(top - 3, top - 1)
            if top <= fmt.emin or exp_c < fmt.emin:
                continue
            sig_c = with_trailing_zeros(rng, fb, top - exp_c)
            c = field_bits(fmt, rng.getrandbits(1), exp_c + fmt.bias, sig_c - (1 << fb))
            if is_tie(fmt, product + value_of(fmt, c)):
                triples.append((a, b, c))
        return triples


def fp32_from_value(value):
    bits, _ = ref.round_value(FP32, value, ref.RTZ)
    return bits


def conversion_sources(rng, dst, count):
    """binary32 operands near the destination format's boundaries, ties and range."""
    drop = 23 - dst.frac_bits
    vectors = Vectors(rng, FP32)
    sources = []
    for i in range(count):
        kind = i % 5
        if kind == 0:
            sources.append(vectors.operand())
        elif kind == 1:
            target = rng.choice(boundaries(dst)) * (1 + Fraction(rng.randint(-512, 512), 1 << 24))
            sources.append(fp32_from_value(target) ^ rng.getrandbits(1) << 31)
        elif kind == 2:
            exp = rng.randint(dst.emin - dst.frac_bits - 3, dst.bias + 2)
            sources.append(normal_with_exponent(rng, FP32, exp))
        elif kind == 3:
            exp = rng.randint(dst.emin - dst.frac_bits - 1, dst.bias)
            tie_bit = max(exp, dst.emin) - max(exp, FP32.emin) + drop - 1
            if exp < FP32.emin:
                base = field_bits(FP32, rng.getrandbits(1), 0, rng.getrandbits(23))
            else:
                base = normal_with_exponent(rng, FP32, exp)
            if 0 <= tie_bit < 23:
                base = (base & ~((2 << tie_bit) - 1)) | (1 << tie_bit) | (rng.getrandbits(1) << (tie_bit + 1))
            sources.append(base)
        else:
            sources.append(rng.choice(special_values(FP32)))
    return sources


# binary16 arithmetic


# negated product operand, negated addend, as in the ISA's FP operation table
FORMS = {
    "fma": (0, 0),
    "fms": (1, 0),
    "fnma": (1, 1),
    "fnms": (0, 1),
}


def form_operands(form, a, b, c, product_sign, addend_sign):
    negate_a, negate_c = FORMS[form]
    return a ^ negate_a * product_sign, b, c ^ negate_c * addend_sign


def check_arithmetic(tally, rng, rm, fmt, kind, count, with_specials):
    functions = {
        FP16: (sf.f16_add, sf.f16_sub, sf.f16_mul, sf.f16_mul_add),
        FP32: (sf.f32_add, sf.f32_sub, sf.f32_mul, sf.f32_mul_add),
    }
    add, sub, mul, mul_add = functions[fmt]
    vectors = Vectors(rng, fmt)
    name = fmt.name

    sum_pairs = vectors.random_pairs(count) + vectors.near_sums(count // 6)
    sum_pairs += vectors.tie_pairs(count // 8, "add")
    product_pairs = vectors.random_pairs(count // 2) + vectors.product_pairs(count // 2)
    product_pairs += vectors.near_products(count // 4) + vectors.tie_pairs(count // 8, "mul")
    if with_specials:
        sum_pairs += vectors.special_pairs()
        product_pairs += vectors.special_pairs()

    binary_ops = [("add", add, sum_pairs), ("sub", sub, sum_pairs), ("mul", mul, product_pairs)]
    for op, function, pairs in binary_ops:
        for a, b in pairs:
            result, flags = call(function, pack(kind, a), pack(kind, b))
            got = ref.evaluate(fmt, op, rm, [a, b])
            tally.result(f"{name} {op}", f"rm {rm} {hexes(a, b)}", fmt, got, unpack(result), flags)

    triples = vectors.triples(count) + vectors.tie_triples(count // 20)
    if with_specials:
        triples += vectors.special_triples()
    for a, b, c in triples:
        for op in FORMS:
            operands = form_operands(op, a, b, c, fmt.sign_bit, fmt.sign_bit)
            result, flags = call(mul_add, *(pack(kind, x) for x in operands))
            got = ref.evaluate(fmt, op, rm, [a, b, c])
            tally.result(f"{name} {op}", f"rm {rm} {hexes(a, b, c)}", fmt, got, unpack(result), flags)


def check_compare(tally, rng, rm, count):
    vectors = Vectors(rng, FP16)
    pairs = vectors.special_pairs() + vectors.random_pairs(count)
    pairs += [(a, a ^ rng.choice([0, 0x8000, 1])) for a, _ in vectors.random_pairs(count // 4)]
    predicates = {
        "cmp": [(ref.CMP_EQ, sf.f16_eq), (ref.CMP_LT, sf.f16_lt_quiet), (ref.CMP_LE, sf.f16_le_quiet)],
        "cmps": [(ref.CMP_EQ, sf.f16_eq_signaling), (ref.CMP_LT, sf.f16_lt), (ref.CMP_LE, sf.f16_le)],
    }
    lanes = []
    for a, b in pairs:
        fa, fb = pack(sf.Float16, a), pack(sf.Float16, b)
        unordered = sf.f16_is_nan(fa) or sf.f16_is_nan(fb)
        for op, tests in predicates.items():
            mask, flags = ref.evaluate(FP16, op, rm, [a, b])
            group = "fp16 compare quiet" if op == "cmp" else "fp16 compare signalling"
            outcomes = []
            for bit, function in tests:
                holds, sf_flags = call(function, fa, fb)
                outcomes.append(holds)
                ok = bool(mask & bit) == holds and flags == sf_flags
                text = f"{function.__name__} {hexes(a, b)}: reference {mask:x}/{flags:02x}"
                text += f", softfloat {holds}/{sf_flags:02x}"
                tally.record(group, ok, text)
            text = f"unordered {hexes(a, b)}: reference {mask:x}, softfloat {unordered}"
            tally.record(group, bool(mask & ref.CMP_UN) == unordered, text)
            if op == "cmp":
                lanes.append((mask, outcomes + [unordered]))

    # packed FCMP over groups of 2, 4 and 8 lanes
    start = 0
    while start < len(lanes):
        group = lanes[start : start + rng.choice([2, 4, 8])]
        start += len(group)
        expected = 0
        for bit, index in ((ref.CMP_EQ, 0), (ref.CMP_LT, 1), (ref.CMP_LE, 2)):
            expected |= bit if all(outcome[index] for _, outcome in group) else 0
        expected |= ref.CMP_UN if any(outcome[3] for _, outcome in group) else 0
        got = ref.fcmp_lanes([mask for mask, _ in group])
        text = f"lane masks {[mask for mask, _ in group]}: reference {got:x}, softfloat {expected:x}"
        tally.record("fp16 compare over lanes", got == expected, text)


def check_negate(tally, rng, rm, count):
    vectors = Vectors(rng, FP16)
    for a in vectors.specials + [vectors.operand() for _ in range(count)]:
        result, flags = call(sf.f16_neg, pack(sf.Float16, a))
        got = ref.evaluate(FP16, "neg", rm, [a])
        tally.result("fp16 neg", f"{a:x}", FP16, got, unpack(result), flags, keep_payload=True)


# conversions


def check_conversions(tally, rng, rm, count):
    for a in conversion_sources(rng, FP16, count):
        result, flags = call(sf.f32_to_f16, pack(sf.Float32, a))
        got = ref.evaluate(FP32, "cvt", rm, [a], FP16)
        tally.result("fp32 to fp16", f"rm {rm} {a:08x}", FP16, got, unpack(result), flags)

    for a in conversion_sources(rng, BF16, count):
        result, flags = call(sf.f32_to_bf16, pack(sf.Float32, a))
        got = ref.evaluate(FP32, "cvt", rm, [a], BF16)
        tally.result("fp32 to bf16", f"rm {rm} {a:08x}", BF16, got, unpack(result), flags)

    half_vectors = Vectors(rng, FP16)
    for a in half_vectors.specials + [half_vectors.operand() for _ in range(count // 4)]:
        result, flags = call(sf.f16_to_f32, pack(sf.Float16, a))
        got = ref.evaluate(FP16, "cvt", rm, [a], FP32)
        tally.result("fp16 to fp32", f"rm {rm} {a:04x}", FP32, got, unpack(result), flags)

        # binary32 holds every FP16 value, so the second step is the only rounding
        sf.set_exception_flags(0)
        result = sf.f32_to_bf16(sf.f16_to_f32(pack(sf.Float16, a)))
        got = ref.evaluate(FP16, "cvt", rm, [a], BF16)
        tally.result("fp16 to bf16 via fp32", f"rm {rm} {a:04x}", BF16, got, unpack(result), flags_now())

    brain_vectors = Vectors(rng, BF16)
    sources = brain_vectors.specials + [brain_vectors.operand() for _ in range(count // 4)]
    sources += [bits >> 16 for bits in conversion_sources(rng, FP16, count // 4)]
    for a in sources:
        result, flags = call(sf.bf16_to_f32, pack(sf.BFloat16, a))
        got = ref.evaluate(BF16, "cvt", rm, [a], FP32)
        tally.result("bf16 to fp32", f"rm {rm} {a:04x}", FP32, got, unpack(result), flags)

        sf.set_exception_flags(0)
        result = sf.f32_to_f16(sf.bf16_to_f32(pack(sf.BFloat16, a)))
        got = ref.evaluate(BF16, "cvt", rm, [a], FP16)
        tally.result("bf16 to fp16 via fp32", f"rm {rm} {a:04x}", FP16, got, unpack(result), flags_now())


# widening forms and BF16 arithmetic through exact softfloat steps


def widen(fmt, bits):
    if fmt is FP16:
        return sf.f16_to_f32(pack(sf.Float16, bits))
    return sf.bf16_to_f32(pack(sf.BFloat16, bits))


def check_widening(tally, rng, rm, fmt, count):
    vectors = Vectors(rng, fmt)
    wide = Vectors(rng, FP32)
    for i in range(count):
        a, b = vectors.product_pairs(1)[0] if i % 2 else (vectors.operand(), vectors.operand())
        c = wide.operand()
        if i % 3 == 0 and finite(fmt, a) and finite(fmt, b):
            c = fp32_from_value(-value_of(fmt, a) * value_of(fmt, b))
            c ^= rng.getrandbits(rng.choice([1, 4, 10]))
        for op in FORMS:
            na, nb, nc = form_operands(op, a, b, c, fmt.sign_bit, FP32.sign_bit)

            # the conversions raise NV for a signalling NaN, so flags gather across both steps
            sf.set_exception_flags(0)
            result = sf.f32_mul_add(widen(fmt, na), widen(fmt, nb), pack(sf.Float32, nc))
            got = ref.evaluate(fmt, op, rm, [a, b, c], FP32)
            text = f"rm {rm} {hexes(a, b, c)}"
            tally.result(f"{fmt.name} widening {op}", text, FP32, got, unpack(result), flags_now())


def check_brain_arithmetic(tally, rng, rm, count):
    """BF16 ops where binary64 holds the exact result, rounded once by f32_to_bf16."""
    vectors = Vectors(rng, BF16)
    to_double = lambda bits: sf.f32_to_f64(sf.bf16_to_f32(pack(sf.BFloat16, bits)))  # noqa: E731
    sums = vectors.random_pairs(count) + vectors.near_sums(count // 4)
    differences = vectors.random_pairs(count // 2) + vectors.tie_pairs(count // 8, "add")
    products = vectors.product_pairs(count) + vectors.near_products(count // 4)
    products += vectors.tie_pairs(count // 8, "mul") + [(0x7000, 0x7000), (0xF000, 0x7000)]
    triples = vectors.triples(count) + vectors.tie_triples(count // 20)
    cases = [("add", pair) for pair in sums] + [("sub", pair) for pair in differences]
    cases += [("mul", pair) for pair in products] + [(op, triple) for triple in triples for op in FORMS]

    for op, operands in cases:
        group = f"bf16 {op} via binary64"
        if any(is_snan_bits(BF16, x) for x in operands):
            tally.skipped[group + " (signalling NaN operand)"] += 1
            continue
        if op in FORMS:
            doubles = [to_double(x) for x in form_operands(op, *operands, BF16.sign_bit, BF16.sign_bit)]
            exact, flags = call(sf.f64_mul_add, *doubles)
        else:
            doubles = [to_double(x) for x in operands]
            function = {"add": sf.f64_add, "sub": sf.f64_sub, "mul": sf.f64_mul}[op]
            exact, flags = call(function, *doubles)
        if flags:
            tally.skipped[group + " (binary64 step not exact)"] += 1
            continue

        # an overflow here ends in the same BF16 result, so only underflow is refused
        single, flags = call(sf.f64_to_f32, exact)
        if flags not in (0, ref.OF | ref.NX):
            tally.skipped[group + " (binary32 step underflows)"] += 1
            continue
        result = sf.f32_to_bf16(single)
        got = ref.evaluate(BF16, op, rm, list(operands))
        tally.result(group, f"rm {rm} {hexes(*operands)}", BF16, got, unpack(result), flags_now())


def main():
    parser = argparse.ArgumentParser(description="checks half_ref against softfloat")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=600, help="random vectors per group and mode")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    tally = Tally()
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    for rm, mode in enumerate(SF_MODES):
        sf.set_rounding_mode(mode)
        check_arithmetic(tally, rng, rm, FP16, sf.Float16, args.count, True)
        check_arithmetic(tally, rng, rm, FP32, sf.Float32, args.count // 4, False)
        check_compare(tally, rng, rm, args.count // 2)
        check_negate(tally, rng, rm, args.count // 4)
        check_conversions(tally, rng, rm, args.count * 2)
        check_widening(tally, rng, rm, FP16, args.count // 2)
        check_widening(tally, rng, rm, BF16, args.count // 2)
        check_brain_arithmetic(tally, rng, rm, args.count)

    print("not checked: min, max and abs, because softfloat has no such operation for any format")
    for group in sorted(set(tally.passed) | set(tally.failed)):
        print(f"{group:34s} {tally.passed[group]:7d} passed {tally.failed[group]:5d} failed")
    for group in sorted(tally.skipped):
        print(f"skipped {group}: {tally.skipped[group]}")
    passed = sum(tally.passed.values())
    failed = sum(tally.failed.values())
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
