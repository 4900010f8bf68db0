#!/usr/bin/env python3
"""Writes the band drift case with its channels started early, its sample files and code table into the test's build folder."""

import subprocess
import sys
from pathlib import Path

root = Path(sys.argv[1])
seed = sys.argv[2]
subprocess.run([sys.executable, str(root / "dv/top/band_drift/gen_band_drift.py"), str(root), seed, "phase"], check=True)
