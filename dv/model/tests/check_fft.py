#!/usr/bin/env python3
"""Checks the 256-point FFT kernel output against NumPy.

The output must satisfy ||y - fft(x)||_2 <= 41 * 2**-24 * ||fft(x)||_2, with
fft(x) taken in float64 from the FP32 input. Each butterfly output is two
fused multiply-adds, so it carries two roundings and the rounding of its FP32
twiddle, at most u (2|a| + 3|b|) per component with u = 2**-24. Over the four
components of a butterfly that is at most eta = 2 sqrt(13) u times the norm of
its inputs, and a stage has norm sqrt(2), so eight stages give a relative error
of at most (1 + eta / sqrt(2))**8 - 1, about 40.8 u. The bit-reversal
permutation moves words and adds no error.
"""

import sys

import numpy as np

BOUND = 41 * 2.0**-24


def load(path):
    points, x, y = 0, [], []
    with open(path) as f:
        for line in f:
            if line.startswith("#"):
                continue
            parts = line.split()
            if parts[0] == "fft":
                points = int(parts[1])
                continue
            {"x": x, "y": y}[parts[0]].append((int(parts[1], 16), int(parts[2], 16)))
    return points, x, y


def as_complex(pairs):
    words = np.array(pairs, dtype=np.uint32).view(np.float32).astype(np.float64)
    return words[:, 0] + 1j * words[:, 1]


def check(path):
    points, x, y = load(path)
    if points == 0 or len(x) != points or len(y) != points:
        print(f"{path}: malformed dump")
        return False
    xv, yv = as_complex(x), as_complex(y)
    ref = np.fft.fft(xv)
    rel = float(np.linalg.norm(yv - ref) / np.linalg.norm(ref))
    worst_bin = float(np.max(np.abs(yv - ref)) / np.linalg.norm(ref))
    print(f"fft{points}: |y - numpy| / |numpy| = {rel:.3e} ({rel / 2.0**-24:.2f} u), "
          f"largest bin error / |numpy| = {worst_bin:.3e}, bound {BOUND:.3e}")
    return bool(np.all(np.isfinite(yv))) and rel <= BOUND


def main():
    ok = len(sys.argv) > 1 and all([check(p) for p in sys.argv[1:]])
    print("numpy check " + ("passed" if ok else "failed"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
