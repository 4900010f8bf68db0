#!/usr/bin/env python3
"""Cases of the acquisition search unit test on the small build's parameters."""
import runpy
import sys
from pathlib import Path

sys.argv = sys.argv[:3] + ["small"]
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "acq_search"))
runpy.run_path(str(Path(__file__).resolve().parent.parent / "acq_search" / "gen_cases.py"),
               run_name="__main__")
