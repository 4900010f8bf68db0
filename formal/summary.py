#!/usr/bin/env python3
"""Table of the formal results under OUT for the named proof files.

usage: summary.py OUT NAME...

A task passes only when sby wrote PASS to its status file. A missing task, a
missing status, FAIL, UNKNOWN (an undecided induction), TIMEOUT and ERROR all
count as failures, and the script exits 1 when any task failed.
"""
import re
import subprocess
import sys
from pathlib import Path


def tasks_of(name):
    sby = Path(__file__).resolve().parent / f"{name}.sby"
    done = subprocess.run(["sby", "--dumptasks", sby.name], cwd=sby.parent,
                          capture_output=True, text=True)
    return done.stdout.split() if done.returncode == 0 else None


def result_of(folder):
    status = folder / "status"
    if not status.is_file():
        return "NOT RUN", "", ""
    verdict = status.read_text().split()[0] if status.read_text().split() else "EMPTY"
    log = folder / "logfile.txt"
    wall = ""
    detail = ""
    if log.is_file():
        text = log.read_text(errors="replace")
        match = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
        wall = match.group(1) if match else ""
        failed = re.findall(r"failed assertion \S+\.\\?(\S+) at", text)
        if failed:
            detail = ", ".join(sorted(set(failed)))
    return verdict, wall, detail


def main():
    out = Path(sys.argv[1])
    rows = []
    for name in sys.argv[2:]:
        tasks = tasks_of(name)
        if tasks is None:
            rows.append((name, "-", "ERROR", "", "could not list the tasks"))
            continue
        for task in tasks:
            verdict, wall, detail = result_of(out / name / task)
            rows.append((name, task, verdict, wall, detail))
    width = max(len(f"{r[0]}/{r[1]}") for r in rows)
    for name, task, verdict, wall, detail in rows:
        print(f"{name + '/' + task:<{width}}  {verdict:<8} {wall:>5} s  {detail}")
    passed = sum(1 for r in rows if r[2] == "PASS")
    failed = len(rows) - passed
    print(f"formal: {passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
