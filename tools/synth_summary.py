#!/usr/bin/env python3
"""Summary of make synth: one line per design, then the worst path of each failing group.

usage: synth_summary.py BUILD_DIR TOP [TOP...]

Reads the reports that tools/synth.tcl writes under BUILD_DIR/<top>/ and writes
BUILD_DIR/summary.txt and BUILD_DIR/paths.txt. A missing report, a line of a
report that is not understood or a failed run stops the summary with exit 1, and
so does a design with a failing data endpoint or a read that can pass the end of
an array, after both files are written.
"""
import re
import sys
from pathlib import Path

RESULTS_KEYS = {
    "cells": "cells",
    "registers": "registers",
    "area": "area",
    "worst slack": "netlist_wns",
    "total negative slack": "netlist_tns",
    "cpu": "cpu",
    "peak memory": "memory",
}
# tops that hold the whole design, whose paths are given by unit; csh_gnss_small is the small build
WHOLE_DESIGNS = ("csh_gnss", "csh_gnss_small")
TIMING_KEYS = ("data_endpoints", "data_failing", "data_worst_slack", "data_total_negative_slack")
MACRO_RE = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+(fakeram\w+|fakeregfile\w+)\s*$")
ESTIMATE_RE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*)$")
MET_RE = re.compile(r"the clock of \d+ ps is met with (\d+) ps to spare")
MISSED_RE = re.compile(r"the clock of \d+ ps is missed by (\d+) ps")


class ReportError(Exception):
    pass


def need(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def parse_status(folder):
    status = {}
    for line in need(folder / "status"):
        match = re.fullmatch(r"(exit|seconds) (\S+)", line.strip())
        if not match:
            raise ReportError(f"{folder}/status: unparsed line: {line!r}")
        status[match.group(1)] = match.group(2)
    if set(status) != {"exit", "seconds"}:
        raise ReportError(f"{folder}/status: incomplete")
    return int(status["exit"]), float(status["seconds"])


def parse_results(folder):
    figures = {}
    for line in need(folder / "results.txt"):
        if not line.strip() or line.startswith("#") or line.startswith("slacks are by"):
            continue
        match = re.fullmatch(r"(cells|registers|area|worst slack|total negative slack|cpu|peak memory) (\S+)( s| MB)?", line.strip())
        if not match:
            raise ReportError(f"{folder}/results.txt: unparsed line: {line!r}")
        figures[RESULTS_KEYS[match.group(1)]] = match.group(2)
    missing = [k for k in RESULTS_KEYS.values() if k not in figures]
    if missing:
        raise ReportError(f"{folder}/results.txt: no {', '.join(missing)}")
    return figures


def parse_timing(folder):
    timing = {}
    for line in need(folder / "timing.txt"):
        if not line.strip():
            continue
        match = re.fullmatch(r"(\w+) (\S+)", line.strip())
        if not match or match.group(1) not in TIMING_KEYS:
            raise ReportError(f"{folder}/timing.txt: unparsed line: {line!r}")
        timing[match.group(1)] = float(match.group(2))
    missing = [k for k in TIMING_KEYS if k not in timing]
    if missing:
        raise ReportError(f"{folder}/timing.txt: no {', '.join(missing)}")
    if timing["data_endpoints"] == 0:
        raise ReportError(f"{folder}/timing.txt: no data endpoint was timed")
    return timing


def parse_macros(folder):
    count, area = 0, 0.0
    lines = need(folder / "cells.txt")
    if not any(re.search(r"\bcells\s*$", l) for l in lines):
        raise ReportError(f"{folder}/cells.txt: no cell total")
    for line in lines:
        match = MACRO_RE.match(line)
        if match:
            count += int(match.group(1))
            area += float(match.group(2))
    return count, area


def parse_log(folder):
    estimate, relaxed = None, False
    for line in need(folder / "synth.log"):
        if "[FLOW-042]" in line:
            relaxed = True
        match = ESTIMATE_RE.search(line)
        if not match:
            continue
        rest = match.group(4)
        met, missed = MET_RE.search(rest), MISSED_RE.search(rest)
        if met:
            estimate = float(met.group(1))
        elif missed:
            estimate = -float(missed.group(1))
        else:
            raise ReportError(f"{folder}/synth.log: unparsed estimate: {line!r}")
    if estimate is None:
        raise ReportError(f"{folder}/synth.log: no layout estimate of the clock")
    return estimate, relaxed


def unit_of(top, name):
    """The unit that holds a register of the whole design, from its instance path."""
    if top not in WHOLE_DESIGNS:
        return top
    for part in name.split("."):
        match = re.fullmatch(r"u_(\w+)", part)
        if match:
            return "csh_" + match.group(1)
    return "csh_gnss"


def group_of(name):
    return re.sub(r"\[\d+\]|\$\S*|/\S*$", "", name)


def parse_paths(folder, top):
    """The worst path of each failing group, with its logic levels."""
    cases = []
    current = None
    for line in need(folder / "paths.txt"):
        head = re.match(r"^Endpoint (\S+), slack (\S+)$", line)
        if head:
            current = {"end": head.group(1), "slack": float(head.group(2)), "levels": 0, "start": None}
            continue
        if current is None or not line.strip():
            continue
        start = re.match(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$", line)
        if start:
            current["start"] = start.group(1)
            current["clock"] = start.group(3)
            continue
        arc = re.search(r"\s(\S+) -> \S+ \((\S+)\)", line)
        if arc:
            if arc.group(1) != current["start"]:
                current["levels"] += 1
            fanout = re.match(r"^\s*[\d.]+\s+[\d.]+\s+[v^]\s+(\d+)\s", line)
            if not fanout:
                raise ReportError(f"{folder}/paths.txt: no fan-out in line: {line!r}")
            current["fanout"] = max(current.get("fanout", 0), int(fanout.group(1)))
            continue
        done = re.match(r"^\s+(\S+)\s+slack \((met|violated)\)$", line)
        if done:
            if current["start"] is None:
                raise ReportError(f"{folder}/paths.txt: path to {current['end']} has no startpoint")
            current["unit"] = unit_of(top, current["end"])
            cases.append(current)
            current = None
            continue
        known = (
            r"^\s+delay\s+time\s+fanout|input delay|output delay|\(port\)|arrival at|required$"
            r"|^\s+[\d.-]+\s+required|^\s+[\d.-]+\s+arrival|^#"
        )
        if not re.search(known, line):
            raise ReportError(f"{folder}/paths.txt: unparsed line: {line!r}")
    if current is not None:
        raise ReportError(f"{folder}/paths.txt: path to {current['end']} is cut off")
    return cases


def parse_estimate(folder, top):
    """Paths that miss the clock by the estimate after layout.

    The report times each path against the aimed share of the period; the share that the aim
    leaves unused, given in its first line, is added back so that slacks are against the period."""
    cases = []
    lines = need(folder / "estimate.txt")
    unused = re.match(r"^Module \S+: period \S+, of which the aim leaves (\S+) unused$", lines[0] if lines else "")
    if not unused:
        raise ReportError(f"{folder}/estimate.txt: no period line")
    for line in lines:
        match = re.match(r"^Path from (\S+) to (\S+): starts at \S+, arrives at \S+, is needed at \S+, slack (\S+)$", line)
        if match and float(match.group(3)) + float(unused.group(1)) < 0:
            cases.append({"start": match.group(1), "end": match.group(2).rstrip(":"),
                          "slack": float(match.group(3)) + float(unused.group(1)),
                          "unit": unit_of(top, match.group(2))})
    return cases


def fmt(value, digits=1):
    return f"{value:.{digits}f}"


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    build = Path(sys.argv[1])
    tops = sys.argv[2:]
    rows, cases, estimates, problems, missed = [], [], [], [], []

    for top in tops:
        folder = build / top
        try:
            code, seconds = parse_status(folder)
            if code != 0:
                raise ReportError(f"synthesis of {top} ended with exit {code}, see {folder}/synth.log")
            results = parse_results(folder)
            timing = parse_timing(folder)
            macros, macro_area = parse_macros(folder)
            estimate, relaxed = parse_log(folder)
            top_cases = parse_paths(folder, top)
            late = parse_estimate(folder, top)
        except ReportError as error:
            problems.append(str(error))
            rows.append((top, "failed", "", "", "", "", "", "", "", "", ""))
            continue
        # SV-276: a read that can pass the end of an array, which a netlist resolves to any value
        past_end = [line for line in (folder / "synth.log").read_text(errors="replace").splitlines()
                    if "[SV-276]" in line]
        if past_end:
            problems.append(f"{folder}/synth.log: {len(past_end)} reads can pass the end of an array, "
                            f"first: {past_end[0]}")
        if timing["data_failing"] and not top_cases:
            problems.append(f"{folder}/paths.txt: {int(timing['data_failing'])} failing endpoints but no path")
        if timing["data_worst_slack"] < 0 or estimate < 0:
            missed.append(top)
        cases += [dict(case, top=top) for case in top_cases]
        estimates += [dict(case, top=top) for case in late]
        rows.append((
            top,
            fmt(timing["data_worst_slack"]),
            fmt(timing["data_total_negative_slack"]),
            str(int(timing["data_failing"])),
            fmt(estimate, 0) + (" relaxed" if relaxed else ""),
            results["cells"],
            results["registers"],
            str(macros),
            fmt(float(results["area"])),
            fmt(macro_area),
            fmt(seconds),
        ))

    header = ("design", "wns ps", "tns ps", "failing", "estimate ps", "cells", "registers",
              "macros", "area um2", "macro um2", "wall s")
    widths = [max(len(str(r[i])) for r in rows + [header]) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)), rule]
    lines += ["  ".join(str(v).ljust(w) for v, w in zip(row, widths)) for row in rows]
    lines.append(rule)
    summary = "\n".join(lines) + "\n"
    (build / "summary.txt").write_text(summary)

    out = []
    for case in sorted(cases, key=lambda c: (c["top"], c["slack"])):
        out.append(
            f"netlist\t{case['top']}\t{case['unit']}\t{group_of(case['start'])}\t{group_of(case['end'])}\t"
            f"{case['slack']:.1f}\t{case['levels']}\t{case.get('fanout', 0)}\t{case['start']}\t{case['end']}"
        )
    for case in sorted(estimates, key=lambda c: (c["top"], c["slack"])):
        out.append(
            f"estimate\t{case['top']}\t{case['unit']}\t{group_of(case['start'])}\t{group_of(case['end'])}\t"
            f"{case['slack']:.1f}\t-\t-\t{case['start']}\t{case['end']}"
        )
    head = "timing\ttop\tunit\tfrom\tto\tslack_ps\tlevels\tmax_fanout\tstart_pin\tend_pin\n"
    (build / "paths.txt").write_text(head + "\n".join(out) + ("\n" if out else ""))

    print(summary, end="")
    print(f"synth: {len(cases)} failing path groups by netlist timing and {len(estimates)} "
          f"failing paths by the layout estimate in {build / 'paths.txt'}")
    for problem in problems:
        print(f"synth: FAILED: {problem}")
    if missed:
        print(f"synth: timing missed in {', '.join(missed)}")
    if problems or missed:
        sys.exit(1)


if __name__ == "__main__":
    main()
