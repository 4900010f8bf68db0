#!/usr/bin/env python3
"""Recover the minimal polynomial of each chip stream captured from the generator.

usage: check_bm.py FOLDER

FOLDER holds bm_expect.txt (name, chip count, exponents of the polynomial that
the programmed taps give) and capture_<name>.txt written by the testbench. Every
stream must be complete and galois.berlekamp_massey must return exactly the
expected polynomial. Exit status 0 only when every stream passed.
"""
import sys
from pathlib import Path

import galois

GF2 = galois.GF(2)


def main():
    folder = Path(sys.argv[1])
    failed = checked = 0
    for line in (folder / "bm_expect.txt").read_text().splitlines():
        if not line.strip():
            continue
        name, count, degrees = line.split()
        expected = galois.Poly.Degrees([int(d) for d in degrees.split(",")], field=GF2)
        capture = folder / f"capture_{name}.txt"
        text = capture.read_text().strip() if capture.is_file() else ""
        checked += 1
        if len(text) != int(count) or set(text) - {"0", "1"}:
            print(f"BM FAIL {name}: capture holds {len(text)} chips, expected {count}")
            failed += 1
            continue
        found = galois.berlekamp_massey(GF2([int(c) for c in text]))
        if found != expected:
            print(f"BM FAIL {name}: recovered {found}, programmed {expected}")
            failed += 1
        else:
            print(f"BM ok   {name}: degree {found.degree}, {found}")
    if checked == 0:
        print("BM FAIL: no streams listed")
        failed += 1
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
