#!/usr/bin/env python3
"""Checks the outputs of the four-block kernels against NumPy.

A dump starts with a header line and then holds one hexadecimal word a line, tagged h, x and y
for a FIR and a, b and c for the matrix product (A and C by rows).

fir q15 TAPS SAMPLES: every output within half an LSB of sum_k h_k x_(i+k) / 2**15, because the
40-bit accumulation is exact and only the final rounding adds error.

fir fp32 TAPS SAMPLES R and matmul N R: every output within (R + 1) * 2**-24 * sum |terms| of the
float64 result, R being the roundings in the longest chain of an output as the kernel is written.
"""

import sys

import numpy as np


def load(path):
    header = None
    words = {}
    with open(path) as f:
        for line in f:
            if line.startswith("#"):
                continue
            parts = line.split()
            if header is None:
                header = parts
                continue
            words.setdefault(parts[0], []).append(int(parts[1], 16))
    return header, words


def as_f32(values):
    return np.array(values, dtype=np.uint32).view(np.float32).astype(np.float64)


def as_q15(values):
    return np.array(values, dtype=np.uint32).astype(np.uint16).view(np.int16).astype(np.float64)


def within(name, out, ref, mag, roundings):
    bound = (roundings + 1) * 2.0**-24
    err = np.abs(out - ref) / np.where(mag > 0, mag, 1.0)
    worst = float(err.max())
    print(f"{name}: max |out - numpy| / sum |terms| = {worst:.3e}, bound {bound:.3e}")
    return bool(np.all(np.isfinite(out))) and worst <= bound


def check_fir(path, header, words):
    kind, taps, samples = header[1], int(header[2]), int(header[3])
    h, x, y = words.get("h", []), words.get("x", []), words.get("y", [])
    if len(h) != taps or len(x) != samples + taps - 1 or len(y) != samples:
        print(f"{path}: malformed dump")
        return False
    conv = as_f32 if kind == "fp32" else as_q15
    hv, xv, yv = conv(h), conv(x), conv(y)
    windows = np.lib.stride_tricks.sliding_window_view(xv, taps)
    ref = windows @ hv
    if kind == "fp32":
        return within("fir_fp32_b4", yv, ref, np.abs(windows) @ np.abs(hv), int(header[4]))
    worst = float(np.abs(yv - ref / 2.0**15).max())
    print(f"fir_q15_b4: max |y - numpy| = {worst:.4f} LSB, bound 0.5 LSB")
    return worst <= 0.5


def check_matmul(path, header, words):
    n = int(header[1])
    a, b, c = words.get("a", []), words.get("b", []), words.get("c", [])
    if len(a) != n * n or len(b) != n * n or len(c) != n * n:
        print(f"{path}: malformed dump")
        return False
    av, bv, cv = (as_f32(v).reshape(n, n) for v in (a, b, c))
    return within("matmul_fp32_b4", cv, av @ bv, np.abs(av) @ np.abs(bv), int(header[2]))


def check(path):
    header, words = load(path)
    if header is None:
        print(f"{path}: empty dump")
        return False
    if header[0] == "fir":
        return check_fir(path, header, words)
    if header[0] == "matmul":
        return check_matmul(path, header, words)
    print(f"{path}: unknown kernel {header[0]}")
    return False


def main():
    ok = len(sys.argv) > 1 and all([check(p) for p in sys.argv[1:]])
    print("numpy check " + ("passed" if ok else "failed"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
