#!/usr/bin/env python3
"""Print one line per test and simulator and the closing count; known failures do not fail the run.

usage: test_summary.py [--closing-only] [--simulators "SIM verilator"] NAME...
       test_summary.py [--closing-only] --results build/test/NAME[/verilator]/result...
       test_summary.py --write-times dv/test_times.txt --results build/test/NAME[/verilator]/result...

A line of dv/known_failures.txt names a test, or a test in one simulator as
NAME/verilator or NAME/ and the simulator's name, then the reason.

--write-times rewrites the list of expected CPU seconds that orders the runs of make ci, most
first: one line per run, NAME for the simulator or NAME/verilator, formal/NAME/TASK for a proof
task and mutant/ID for a row of the mutant table, then its CPU seconds from the last results.
A run without a time of its own keeps its listed time, and the runs of a removed test leave.
"""
import argparse
import os
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TEST_OUT = Path(os.environ.get("TEST_OUT", ROOT / "build/test")).resolve()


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


TIMES_HEADER = """\
# CPU seconds of each run of make ci, most first: NAME for the simulator, NAME/verilator for
# Verilator, formal/NAME/TASK for a proof task and mutant/ID for a mutant. make starts the runs
# in this order, and a run missing here before all of them. make test-times rewrites the list.
"""


def read_times(path):
    times = {}
    if path.is_file():
        for raw in path.read_text().splitlines():
            fields = raw.split("#")[0].split()
            if len(fields) == 2:
                times[fields[0]] = float(fields[1])
    return times


def still_there(key):
    kind, _, rest = key.partition("/")
    if kind == "formal":
        return (ROOT / "formal" / f"{rest.split('/')[0]}.sby").is_file()
    if kind == "mutant":
        return f"\n{rest}\t" in (ROOT / "dv/mutants.tsv").read_text()
    return any((ROOT / "dv" / level / kind).is_dir() for level in ("unit", "top"))


def measured_cpu(pairs):
    """CPU seconds of the named test runs, of every proof task and of every mutant in build/."""
    found = {}
    for name, simulator in pairs:
        cpu = TEST_OUT / name / ("verilator" if simulator == "verilator" else "") / "cpu"
        if cpu.is_file():
            found[f"{name}/verilator" if simulator == "verilator" else name] = float(cpu.read_text().split()[0])
    for log in (ROOT / "build/formal").glob("*/*/logfile.txt"):
        match = re.search(r"Elapsed process time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log.read_text(errors="replace"))
        if match:
            found[f"formal/{log.parent.parent.name}/{log.parent.name}"] = float(match.group(1))
    for cpu in (ROOT / "build/mutants").glob("M*/cpu"):
        found[f"mutant/{cpu.parent.name}"] = float(cpu.read_text().split()[0])
    return found


def write_times(path, pairs):
    times = {key: seconds for key, seconds in read_times(path).items() if still_there(key)}
    times.update(measured_cpu(pairs))
    lines = [f"{key} {seconds:.0f}\n" for key, seconds in sorted(times.items(), key=lambda kv: (-kv[1], kv[0]))]
    path.write_text(TIMES_HEADER + "".join(lines))
    print(f"{len(lines)} run times written to {path.relative_to(ROOT) if path.is_relative_to(ROOT) else path}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--closing-only", action="store_true")
    parser.add_argument("--simulators", default="simulator verilator")
    parser.add_argument("--results", action="store_true", help="the arguments are result files")
    parser.add_argument("--write-times", type=Path, help="rewrite this list of expected run times")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    known = known_failures()
    passed = failed = known_failed = 0
    cpu_total = {}
    lines = []
    if args.results:
        pairs = []
        for item in args.names:
            parts = Path(item).parts
            if len(parts) < 4 or parts[:2] != ("build", "test") or parts[-1] != "result":
                sys.exit(f"test_summary.py: not a result file of build/test: {item}")
            pairs.append((parts[2], "verilator" if parts[3] == "verilator" else args.simulators.split()[0]))
    else:
        pairs = [(name, simulator) for name in args.names for simulator in args.simulators.split()]
    if args.write_times:
        write_times((ROOT / args.write_times).resolve(), pairs)
        return
    for name, simulator in pairs:
        folder = TEST_OUT / name / ("verilator" if simulator == "verilator" else "")
        label = f"{name} [{simulator}]"
        reason_known = known.get(f"{name}/{simulator}", known.get(name))
        verdict, reason = "FAIL", "no result written"
        if (folder / "result").is_file():
            verdict, _, reason = (folder / "result").read_text().strip().partition(" ")
        if (folder / "cpu").is_file():
            cpu = float((folder / "cpu").read_text().split()[0])
            cpu_total[simulator] = cpu_total.get(simulator, 0.0) + cpu
            reason += f", {cpu:.1f} s cpu in all"
        if verdict == "PASS":
            passed += 1
            extra = "  (listed as a known failure, remove it from dv/known_failures.txt)" if reason_known else ""
            lines.append(f"PASS        {label}: {reason}{extra}")
        elif reason_known:
            known_failed += 1
            lines.append(f"KNOWN FAIL  {label}: {reason} [known issue: {reason_known}]")
        else:
            failed += 1
            log = folder / "sim.log"
            log = log.relative_to(ROOT) if log.is_relative_to(ROOT) else log
            lines.append(f"FAIL        {label}: {reason}  (log: {log})")
    if known_failed:
        lines.append(f"{known_failed} known failures, listed in dv/known_failures.txt, do not fail the run")
    if cpu_total:
        lines.append("cpu seconds: " + ", ".join(f"{seconds:.0f} in {sim}" for sim, seconds in cpu_total.items()))
    if not args.closing_only:
        print("\n".join(lines))
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
