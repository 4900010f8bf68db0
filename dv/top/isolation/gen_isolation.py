#!/usr/bin/env python3
"""Writes the isolation test's sample files and the floating-point search of its capture."""

import subprocess
import sys
from pathlib import Path

root = Path(sys.argv[1])
seed = sys.argv[2]
subprocess.run([sys.executable, str(root / "dv/top/gen/csh_acq_gen.py"),
                "--case", str(root / "dv/tests/cases/isolation.json"),
                "--seed", seed], check=True)
