#!/usr/bin/env python3
"""Print one line per test and the closing count; known failures do not fail the run.

usage: test_summary.py NAME...
"""
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def known_failures():
    known = {}
    path = ROOT / "dv/known_failures.txt"
    if path.is_file():
        for raw in path.read_text().splitlines():
            line = raw.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip() or "no reason given"
    return known


def main():
    closing_only = "--closing-only" in sys.argv
    names = [a for a in sys.argv[1:] if a != "--closing-only"]
    known = known_failures()
    passed = failed = known_failed = 0
    lines = []
    for name in names:
        result = ROOT / "build/test" / name / "result"
        verdict, reason = "FAIL", "no result written"
        if result.is_file():
            verdict, _, reason = result.read_text().strip().partition(" ")
        if verdict == "PASS":
            passed += 1
            extra = "  (listed as a known failure, remove it from dv/known_failures.txt)" if name in known else ""
            lines.append(f"PASS        {name}: {reason}{extra}")
        elif name in known:
            known_failed += 1
            lines.append(f"KNOWN FAIL  {name}: {reason} [known issue: {known[name]}]")
        else:
            failed += 1
            lines.append(f"FAIL        {name}: {reason}  (log: build/test/{name}/sim.log)")
    if known_failed:
        lines.append(f"{known_failed} known failures, listed in dv/known_failures.txt, do not fail the run")
    if not closing_only:
        print("\n".join(lines))
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
