#!/usr/bin/env python3
"""Checks the half-precision FIR outputs of the core against NumPy.

Inputs are FP16 or BF16 values and the reference is their float64 sum
y_ref = sum_k h_k x_(i+k), exact to within 50 float64 roundings, far below
the bounds. Each output must satisfy

    |y - y_ref| <= n_r u / (1 - n_r u) * sum_k |h_k x_(i+k)| + a

where n_r is the number of roundings on an output's longest path, u the unit
roundoff of the format that rounds, and a an absolute term for roundings of
subnormal values, whose error is not relative.

FP16, packed FMA: each output is one of eight half lanes and sums its even
and its odd taps in two partial sums, which one FADD joins. The longest path
is the FMUL of tap 0 or 1, 24 FMAs and the FADD, so n_r = 26 with u = 2**-11,
and 26 u / (1 - 26 u) < 27 u. A rounding of a subnormal value (below 2**-14)
errs by at most 2**-25, and 26 of them, each grown by at most (1 + u)**26,
stay below 27 * 2**-25.

BF16 into binary32, widening FMA: a BF16 product has at most 16 significant
bits, so it is exact in binary32, and the first FMA of each partial sum adds it
to zero exactly. Each output is two partial sums of 25 taps, so the longest
path is 24 rounded FMAs and one FADD: n_r = 25 with u = 2**-24, bounded by
26 u. Samples and taps are at least 2**-9 in magnitude or zero, so no product
or partial sum is subnormal, and a = 0.
"""

import sys

import numpy as np

BOUNDS = {
    "fp16": (27 * 2.0**-11, 27 * 2.0**-25),
    "bf16": (26 * 2.0**-24, 0.0),
}


def load(path):
    kind, taps, samples = None, 0, 0
    h, x, y = [], [], []
    with open(path) as f:
        for line in f:
            if line.startswith("#"):
                continue
            parts = line.split()
            if kind is None:
                kind, taps, samples = parts[0], int(parts[1]), int(parts[2])
                continue
            {"h": h, "x": x, "y": y}[parts[0]].append(int(parts[1], 16))
    return kind, taps, samples, h, x, y


def as_fp16(words):
    return np.array(words, dtype=np.uint32).astype(np.uint16).view(np.float16).astype(np.float64)


def as_bf16(words):
    return (np.array(words, dtype=np.uint32) << 16).astype(np.uint32).view(np.float32).astype(np.float64)


def as_fp32(words):
    return np.array(words, dtype=np.uint32).view(np.float32).astype(np.float64)


def check(path):
    kind, taps, samples, h, x, y = load(path)
    if kind not in BOUNDS or len(h) != taps or len(x) != samples + taps - 1 or len(y) != samples:
        print(f"{path}: malformed dump")
        return False
    if kind == "fp16":
        hv, xv, yv = as_fp16(h), as_fp16(x), as_fp16(y)
    else:
        hv, xv, yv = as_bf16(h), as_bf16(x), as_fp32(y)
    windows = np.lib.stride_tricks.sliding_window_view(xv, taps)
    ref = windows @ hv
    mag = np.abs(windows) @ np.abs(hv)
    rel, absolute = BOUNDS[kind]
    limit = rel * mag + absolute
    err = np.abs(yv - ref)
    worst = int(np.argmax(err / limit))
    scaled = err / np.where(mag > 0, mag, 1.0)
    print(
        f"fir_{kind}: max |y - numpy| / sum|h x| = {float(scaled.max()):.3e}, bound {rel:.3e} "
        f"plus {absolute:.3e} absolute; closest to the bound: output {worst}, "
        f"error {float(err[worst]):.3e} of {float(limit[worst]):.3e}"
    )
    return bool(np.all(np.isfinite(yv))) and bool(np.all(err <= limit))


def main():
    ok = len(sys.argv) > 1 and all([check(p) for p in sys.argv[1:]])
    print("numpy check " + ("passed" if ok else "failed"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
