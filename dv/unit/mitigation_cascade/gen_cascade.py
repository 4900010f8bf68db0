#!/usr/bin/env python3
"""The mitigation unit's directed cases with the cascade swaps added after the reset.

usage: gen_cascade.py ROOT SEED, run in the test's build folder; writes the same files
as the mitigation test's generator.
"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "mitigation"))
import gen_cases  # noqa: E402

if __name__ == "__main__":
    gen_cases.main(case="cascade")
