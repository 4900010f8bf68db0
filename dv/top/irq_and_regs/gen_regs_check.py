#!/usr/bin/env python3
"""Fails when the testbench's register package no longer matches the register header."""
import subprocess
import sys
from pathlib import Path

root = Path(sys.argv[1])
sys.exit(subprocess.run([sys.executable, str(root / "scripts/gen_tb_regs.py"), "--check"]).returncode)
