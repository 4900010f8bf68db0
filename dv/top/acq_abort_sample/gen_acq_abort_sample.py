#!/usr/bin/env python3
"""Writes the sample files of the acquisition abort test, one 1,023-chip satellite on band A."""

import subprocess
import sys
from pathlib import Path

root = Path(sys.argv[1])
seed = sys.argv[2]
subprocess.run([sys.executable, str(root / "dv/top/gen/csh_acq_gen.py"),
                "--case", str(root / "dv/tests/cases/acq_abort_sample.json"),
                "--seed", seed], check=True)
