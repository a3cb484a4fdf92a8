#!/usr/bin/env python3
"""Checks the FIR kernel outputs of the reference model against NumPy.

FP32: every output must satisfy |y - y_ref| <= 16 * 2**-24 * sum_k |h_k x_(i+k)|,
where y_ref is the float64 sum. Each output is rounded at most 15 times on its
longest path (13 multiply-adds of one partial sum, then two additions), and
16 u bounds the accumulated error of that recursive sum.

Q15: every output must lie within half an LSB of sum_k h_k x_(i+k) / 2**15,
because the 40-bit accumulation is exact and only the final rounding adds
error (rounding half up, so at most 2**-16 in Q15 units).
"""

import sys

import numpy as np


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


def as_f32(words):
    return np.array(words, dtype=np.uint32).view(np.float32).astype(np.float64)


def as_q15(words):
    return np.array(words, dtype=np.uint32).astype(np.uint16).view(np.int16).astype(np.float64)


def check(path):
    kind, taps, samples, h, x, y = load(path)
    if len(h) != taps or len(x) != samples + taps - 1 or len(y) != samples:
        print(f"{path}: malformed dump")
        return False
    conv = as_f32 if kind == "fp32" else as_q15
    hv, xv, yv = conv(h), conv(x), conv(y)
    windows = np.lib.stride_tricks.sliding_window_view(xv, taps)
    ref = windows @ hv
    if kind == "fp32":
        mag = np.abs(windows) @ np.abs(hv)
        err = np.abs(yv - ref) / np.where(mag > 0, mag, 1.0)
        bound = 16 * 2.0**-24
        worst = float(err.max())
        print(f"fir_fp32: max |y - numpy| / sum|h x| = {worst:.3e}, bound {bound:.3e}")
        return bool(np.all(np.isfinite(yv))) and worst <= bound
    err = np.abs(yv - ref / 2.0**15)
    worst = float(err.max())
    print(f"fir_q15: max |y - numpy| = {worst:.4f} LSB, bound 0.5 LSB")
    return worst <= 0.5


def main():
    ok = all([check(p) for p in sys.argv[1:]]) and len(sys.argv) > 1
    print("numpy check " + ("passed" if ok else "failed"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
