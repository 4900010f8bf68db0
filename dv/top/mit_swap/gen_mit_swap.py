#!/usr/bin/env python3
"""Writes the swap test's case, with pulse pairs placed on code epochs, and its sample files.

The code epochs of the tracked satellite are found from its code frequency word
and start phase, as the generator computes them. Each listed epoch gets a pulse
pair whose first pulse is centred a few samples after it, and swap_points.txt
gives the file sample of every such epoch for the testbench's swap indices.
"""

import json
import subprocess
import sys
from pathlib import Path

SAMPLE_RATE = 40.92e6

root = Path(sys.argv[1])
seed = sys.argv[2]
case = json.loads((root / "dv/tests/cases/mit_swap.json").read_text())

band = case["bands"]["B"]
sat = band["satellites"][0]
length = 10230
code_word = int(round(sat["chip_rate"] * (1.0 + sat["code_doppler_ppm"] * 1e-6) / SAMPLE_RATE * 2**32))
phase0 = int(round(sat["code_phase"] * 2**32)) % (length * 2**32)
points = []
for period in case["swap_periods"]:
    target = period * length * 2**32
    epoch = -(-(target - phase0) // code_word)
    points.append(epoch)
band["dme"].append({"freq_hz": 2.2e6, "amplitude_sigma": 60,
                    "pairs_at_us": [(k + 5) / SAMPLE_RATE * 1e6 for k in points]})
Path("case.json").write_text(json.dumps(case, indent=1))
Path("swap_points.txt").write_text("".join(f"{k}\n" for k in points))
subprocess.run([sys.executable, str(root / "dv/top/gen/csh_siggen.py"), "--case", "case.json",
                "--seed", seed, "--out", "."], check=True)
