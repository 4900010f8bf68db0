#!/usr/bin/env python3
"""Writes the effect-cycles sample files and code table into the test's build folder."""

import subprocess
import sys
from pathlib import Path

root = Path(sys.argv[1])
seed = sys.argv[2]
subprocess.run([sys.executable, str(root / "dv/top/gen/csh_siggen.py"),
                "--case", str(root / "dv/tests/cases/effect_cycles.json"),
                "--seed", seed, "--out", "."], check=True)
