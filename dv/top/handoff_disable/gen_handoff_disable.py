#!/usr/bin/env python3
"""Writes the disable-now handoff test's sample files and the floating-point search of each capture."""

import subprocess
import sys
from pathlib import Path

root = Path(sys.argv[1])
seed = sys.argv[2]
subprocess.run([sys.executable, str(root / "dv/top/gen/csh_acq_gen.py"),
                "--case", str(root / "dv/tests/cases/handoff_disable.json"),
                "--seed", seed], check=True)
