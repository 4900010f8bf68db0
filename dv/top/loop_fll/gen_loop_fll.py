#!/usr/bin/env python3
"""Writes the FLL loop sample files and code table into the test's build folder, and
fll_cases.txt: FLL products with the shift, normalized pair and angle that the loop engine
chapter (Normalization, CORDIC, Frequency) gives for them, worked here apart from the model.
Each line holds dot, cross, costas, shift, normalized dot, normalized cross and angle."""

import random
import subprocess
import sys
from pathlib import Path

ANGLES = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5]


def norm_shift(values, width):
    mask = 0
    for v in values:
        mask |= (v ^ (v >> (width - 1))) & ((1 << width) - 1)
    n = mask.bit_length()
    return n - 15 if n > 15 else 0


def cordic_angle(x0, y0, four_quadrant):
    x, y, z = x0 << 2, y0 << 2, 0
    if x0 < 0:
        x, y = -x, -y
        if four_quadrant:
            z = 1 << 19
    for i in range(16):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLES[i]
        z &= (1 << 20) - 1
    return z - (1 << 20) if z >= 1 << 19 else z


def fll_line(dot, cross, costas):
    shift = norm_shift([dot, cross], 33)
    angle = cordic_angle(dot >> shift, cross >> shift, not costas)
    return f"{dot} {cross} {costas} {shift} {dot >> shift} {cross >> shift} {angle}\n"


def main():
    root = Path(sys.argv[1])
    seed = sys.argv[2]
    subprocess.run([sys.executable, str(root / "dv/top/gen/csh_siggen.py"),
                    "--case", str(root / "dv/top/loop_fll/loop_fll.json"),
                    "--seed", seed, "--out", "."], check=True)

    # the extremes of 33 bits, small and sign-only pairs, then products of random prompts
    pairs = [(-(1 << 31), -(1 << 31)), ((1 << 31) - 1, 0), (-(1 << 32), 0), (-1, -65536),
             (1 << 31, -(1 << 31)), (0, 0), (-1, 0), (30000, 100), (920847627, -150212356)]
    rng = random.Random(int(seed))
    for _ in range(400):
        scale = 1 << rng.randint(1, 15)
        ip, qp, ic, qc = (rng.randint(-scale, scale - 1) for _ in range(4))
        pairs.append((ip * ic + qp * qc, ip * qc - qp * ic))
    with open("fll_cases.txt", "w") as handle:
        for k, (dot, cross) in enumerate(pairs):
            handle.write(fll_line(dot, cross, k % 2))


if __name__ == "__main__":
    main()
