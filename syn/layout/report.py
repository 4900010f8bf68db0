#!/usr/bin/env python3
"""Summary of the layout runs from the reports of the OpenROAD flow scripts.

usage: report.py BUILD RUNS_FILE [RUN...]

Every figure must be found, or the run fails: a missing report, an unparsed line or a
clock without a figure is a failure, never a zero.
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
MACRO_RE = re.compile(r"^\s*(fake(?:ram7|regfile)_\w+)\s+\S+\s*\(", re.M)
BAND_PORT_RE = re.compile(r"^\s*input\s+(?:\[[^]]*\]\s*)?band_clk_i\b", re.M)


class Missing(Exception):
    pass


def read_runs(path):
    runs = {}
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].split()
        if not line:
            continue
        if len(line) < 3:
            raise SystemExit(f"{path}: a run needs a name, a top and a utilization: {line}")
        runs[line[0]] = {"top": line[1], "utilization": line[2], "params": line[3:]}
    return runs


def need(path):
    if not path.is_file():
        raise Missing(f"no {path}")
    return path.read_text()


def step_times(text):
    steps = {}
    for line in text.splitlines():
        match = re.fullmatch(r"(\w+) exit (\d+) seconds ([0-9.]+)", line)
        if match:
            steps[match[1]] = (int(match[2]), float(match[3]))
        elif not line.startswith("failed "):
            raise Missing(f"unparsed status line: {line}")
    return steps


def eq_status(path):
    fields = {}
    for line in need(path).splitlines():
        key, _, value = line.partition(" ")
        fields[key] = value
    if "exit" not in fields or "seconds" not in fields:
        raise Missing(f"{path} has no exit code or time")
    return int(fields["exit"]), float(fields["seconds"])


def layout_checks(text):
    figures = {"slack": {}, "crossing": {}}
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ("signal_nets", "unrouted_nets") and len(words) == 2:
            figures[words[0]] = int(words[1])
        elif words[0] == "unrouted_net":
            continue
        elif words[0] == "slack" and len(words) == 5:
            corner, clock, check, value = words[1:]
            figures["slack"][(corner, clock, check)] = None if value == "none" else float(value)
        elif words[0] == "crossing" and len(words) == 5:
            corner, source, target, value = words[1:]
            figures["crossing"][(corner, source, target)] = None if value == "none" else float(value)
        else:
            raise Missing(f"unparsed line of the layout checks: {line}")
    if "unrouted_nets" not in figures:
        raise Missing("no count of unrouted nets")
    return figures


def judge(build, name, run):
    out = build / name
    row = {"name": name, "top": run["top"], "params": " ".join(run["params"]) or "-", "faults": []}
    faults = row["faults"]
    try:
        steps = step_times(need(out / "status"))
        for step in ("synth", "flow"):
            if step not in steps:
                raise Missing(f"step {step} did not run")
            if steps[step][0] != 0:
                faults.append(f"{step} exit {steps[step][0]}")
        row["seconds"] = sum(seconds for _, seconds in steps.values())
        cells = re.search(r"^cells (\d+)$", need(out / "syn" / "results.txt"), re.M)
        if not cells:
            raise Missing("no cell count in the synthesis results")
        row["cells"] = int(cells[1])

        base = out / "flow" / "results" / "asap7" / name / "base"
        reports = out / "flow" / "reports" / "asap7" / name / "base"
        logs = out / "flow" / "logs" / "asap7" / name / "base"
        netlist = need(base / "6_final.v")
        row["macros"] = len(MACRO_RE.findall(netlist))

        route = json.loads(need(logs / "5_2_route.json"))
        if "detailedroute__route__drc_errors" not in route:
            raise Missing("no DRC count in the route metrics")
        row["drc"] = int(route["detailedroute__route__drc_errors"])
        if row["drc"]:
            faults.append(f"{row['drc']} DRC violations")

        checks = layout_checks(need(reports / "6_layout_checks.rpt"))
        row["unrouted"] = checks["unrouted_nets"]
        if row["unrouted"]:
            faults.append(f"{row['unrouted']} unrouted nets")

        clocks = ["core_clk"]
        bands = sorted({clock for _, clock, _ in checks["slack"] if clock.startswith("band_clk")})
        if BAND_PORT_RE.search(netlist) and not bands:
            raise Missing("the unit has a band clock port but no band clock figures")
        clocks += bands
        row["band_clocks"] = len(bands)
        slack = {}
        for corner in CORNERS:
            for check in CHECKS:
                for group, members in (("core", ["core_clk"]), ("band", bands)):
                    if not members:
                        slack[(corner, group, check)] = None
                        continue
                    values = []
                    for clock in members:
                        key = (corner, clock, check)
                        if key not in checks["slack"] or checks["slack"][key] is None:
                            raise Missing(f"no {check} slack of {clock} at {corner}")
                        values.append(checks["slack"][key])
                    worst = min(values)
                    slack[(corner, group, check)] = worst
                    if worst < 0:
                        faults.append(f"{group} {check} {worst:.1f} ps at {corner}")
        row["slack"] = slack

        # a unit with a band clock crosses both ways, under the bounds of the constraints
        crossing = {}
        for corner in CORNERS:
            values = []
            for band in bands:
                for source, target in (("core_clk", band), (band, "core_clk")):
                    value = checks["crossing"].get((corner, source, target))
                    if value is None:
                        raise Missing(f"no crossing slack from {source} to {target} at {corner}")
                    values.append(value)
            crossing[corner] = min(values) if values else None
            if values and crossing[corner] < 0:
                faults.append(f"crossing {crossing[corner]:.1f} ps at {corner}")
        row["crossing"] = crossing

        code, seconds = eq_status(out / "eq" / "status")
        row["eq"] = "equal" if code == 0 else f"exit {code}"
        row["seconds"] += seconds
        if code != 0:
            faults.append(f"equivalence exit {code}")
    except (Missing, ValueError, json.JSONDecodeError) as error:
        faults.append(f"missing figure: {error}")
    return row


def cell(value):
    return "-" if value is None else f"{value:.1f}"


def main():
    if len(sys.argv) < 3:
        raise SystemExit(__doc__)
    build = Path(sys.argv[1])
    runs = read_runs(sys.argv[2])
    names = sys.argv[3:] or list(runs)
    for name in names:
        if name not in runs:
            raise SystemExit(f"no run {name} in {sys.argv[2]}")

    rows = [judge(build, name, runs[name]) for name in names]
    header = ["run", "top", "parameters", "cells", "macros", "unrouted", "drc"]
    for corner in CORNERS:
        for group in ("core", "band"):
            header += [f"{group}_{corner}_setup", f"{group}_{corner}_hold"]
    header += [f"crossing_{corner}" for corner in CORNERS]
    header += ["equivalence", "seconds", "result"]
    lines = ["\t".join(header)]
    for row in rows:
        fields = [row["name"], row["top"], row["params"]]
        fields += [str(row.get(key, "?")) for key in ("cells", "macros", "unrouted", "drc")]
        for corner in CORNERS:
            for group in ("core", "band"):
                for check in CHECKS:
                    value = row.get("slack", {}).get((corner, group, check), "?")
                    fields.append(value if value == "?" else cell(value))
        for corner in CORNERS:
            value = row.get("crossing", {}).get(corner, "?")
            fields.append(value if value == "?" else cell(value))
        fields += [row.get("eq", "?"), f"{row.get('seconds', 0):.0f}"]
        fields.append("passed" if not row["faults"] else "FAILED: " + "; ".join(row["faults"]))
        lines.append("\t".join(fields))
    text = "\n".join(lines) + "\n"
    (build / "summary.txt").write_text(text)
    sys.stdout.write(text)
    failed = [row["name"] for row in rows if row["faults"]]
    print(f"pnr: {len(rows) - len(failed)} of {len(rows)} runs passed"
          + (f", failed: {' '.join(failed)}" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
