#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the test plan's cover points, from the Verilator runs of make test.

usage: coverage.py [--goal PERCENT] [--logs "NAME..."] NAME...

Every named test must have passed under Verilator and written coverage.dat in
build/test/<name>/verilator/ (make coverage runs them first; TEST_OUT moves that folder,
and the results then go beside it instead of build/coverage). A census build of
the large build's top, run without a clock, adds every point of the product at
a count of zero. The data is merged with verilator_coverage, the points are
kept only for files of rtl/ outside rtl/prim/models/ and outside the ranges of
dv/coverage_exclusions.txt, and the hierarchy key and the parameter suffix of the
module name (csh_corr_lane__L1) are dropped so that a point counts once over its
instances and parameter sets. verilator_coverage then counts the line and
branch points. The run fails on a missing test result, a census that does not
build, an exclusion that is malformed or matches nothing, or a figure under the goal.

The cover points are the labelled cover properties of the testbench's cover files
(COVER_FILES), and each prints "cover: MODULE.LABEL COUNT INSTANCE" at the end of a run.
A point's count is the sum of its user points in the merged Verilator data and of its
lines in build/test/<name>/sim.log of every test of --logs that passed in the simulator.
The run fails when a point is missing from both, its count is 0, it is not in the cover
point table of doc/test_plan.rst or the table names a point without a cover property, or
when a passed test's log lacks a line of a cover file in its file list or holds an
unparsed one. The runs that hit each point are written to cover_points.txt.
"""
import argparse
import os
import re
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv/coverage_exclusions.txt"
COVER_FILES = sorted((ROOT / "dv/cover").glob("*.sv")) + [ROOT / "dv/top/csh_tb_cover.sv"]
TEST_PLAN = ROOT / "doc/test_plan.rst"
sys.path.insert(0, str(ROOT / "scripts"))
import run_test  # noqa: E402  build options and file lists shared with make test

OUT = run_test.TEST_OUT.parent / "coverage"


def exclusions():
    rules = []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"(rtl/\S+):(\d+)-(\d+)\s+(\S.{20,})", line)
        if not match or not (ROOT / match.group(1)).is_file():
            sys.exit(f"coverage: FAILED: {EXCLUSIONS.name}:{number}: not rtl/FILE:FIRST-LAST and a reason")
        rules.append([match.group(1), int(match.group(2)), int(match.group(3)), 0, number])
    return rules


def points(path):
    """Coverage points of one data file as (keys, count)."""
    for raw in path.read_text(errors="replace").splitlines():
        if raw.startswith("C '"):
            keys = dict(f.split("\x02", 1) for f in raw[3:raw.rindex("'")].split("\x01") if "\x02" in f)
            yield keys, int(raw[raw.rindex("'") + 1:].strip() or 0)


def cover_points(with_files=False):
    """(module, label) of every cover property in the cover files, or (file, (module, label))."""
    found = []
    for path in COVER_FILES:
        if not path.is_file():
            sys.exit(f"coverage: FAILED: the cover file {path.relative_to(ROOT)} is missing")
        text = path.read_text()
        modules = [(m.start(), m.group(1)) for m in re.finditer(r"^\s*module\s+(\w+)", text, re.M)]
        for match in re.finditer(r"^\s*(\w+)\s*:\s*cover\s+property\b", text, re.M):
            owner = [name for start, name in modules if start < match.start()]
            if owner:
                found.append((path, (owner[-1], match.group(1))) if with_files else (owner[-1], match.group(1)))
    if not found:
        sys.exit("coverage: FAILED: no cover property in the cover files")
    return found


def plan_points():
    """Labels of the cover point table of the test plan."""
    text = TEST_PLAN.read_text()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text, re.M | re.S)
    labels = re.findall(r"^``(\w+)`` {2,}\S", match.group(1), re.M) if match else []
    if not labels:
        sys.exit(f"coverage: FAILED: no cover point table in {TEST_PLAN.name}")
    return labels


def log_points(test, problems):
    """Counts of the cover lines in the simulator log of a passed test, by (module, label)."""
    folder = run_test.TEST_OUT / test
    result = (folder / "result").read_text().strip() if (folder / "result").is_file() else ""
    if not result.startswith("PASS"):
        if not result:
            problems.append(f"{test} has no simulator result")
        else:
            print(f"note: {test} did not pass in the simulator ({result}), its log is left out")
        return {}
    counts = {}
    with open(folder / "sim.log", errors="replace") as log:
        lines = [line for line in log if line.startswith("cover:")]
    for line in lines:
        match = re.fullmatch(r"cover: (\w+)\.(\w+) (\d+) (\S+)", line.strip())
        if not match:
            problems.append(f"{test}: unparsed cover line in the simulator log: {line.strip()}")
            continue
        name = (match.group(1), match.group(2))
        counts[name] = counts.get(name, 0) + int(match.group(3))
    test_dir = next(d for d in (ROOT / "dv/unit" / test, ROOT / "dv/top" / test) if (d / "files.f").is_file())
    listed = set(run_test.expand(test_dir / "files.f", set()))
    for path, point in cover_points(with_files=True):
        if str(path) in listed and point not in counts:
            problems.append(f"{test}: the simulator log lacks the cover line of {point[0]}.{point[1]}")
    return counts


def check_cover(expected, runs, merged, log_tests):
    """Problems of the cover points, and the runs that hit each into cover_points.txt."""
    def key(keys):
        page = re.sub(r"__.*$", "", keys.get("page", ""))
        return (page[len("v_user/"):], keys.get("o", "")) if page.startswith("v_user/") else None

    problems = []
    found = set()
    totals = {"Verilator": {}, "simulator": {}}
    hitters = {name: [] for name in expected}
    for keys, count in points(merged):
        name = key(keys)
        if name:
            totals["Verilator"][name] = totals["Verilator"].get(name, 0) + count
    for test, data in runs:
        hit = {key(keys) for keys, count in points(data) if count > 0}
        for name in expected:
            if name in hit:
                hitters[name].append(f"{test} (Verilator)")
    for test in log_tests:
        for name, count in log_points(test, problems).items():
            totals["simulator"][name] = totals["simulator"].get(name, 0) + count
            if name in hitters and count > 0:
                hitters[name].append(f"{test} (simulator)")
    plan = plan_points()
    problems += [f"cover point {label} of the test plan has no cover property"
                 for label in plan if label not in [name[1] for name in expected]]
    lines = [f"{'cover point':42} {'Verilator':>9} {'simulator':>9}  runs that hit it"]
    for name in expected:
        label = f"{name[0]}.{name[1]}"
        counts = [totals[source].get(name) for source in ("Verilator", "simulator")]
        if counts == [None, None]:
            problems.append(f"cover point {label} is missing from the Verilator data and the simulator logs")
        elif sum(c or 0 for c in counts) == 0:
            problems.append(f"cover point {label} is not hit")
        else:
            found.add(name)
        if name[1] not in plan:
            problems.append(f"cover point {label} is not in the cover point table of {TEST_PLAN.name}")
        shown = ["missing" if c is None else str(c) for c in counts]
        lines.append(f"{label:42} {shown[0]:>9} {shown[1]:>9}  {' '.join(hitters[name]) or '-'}")
    (OUT / "cover_points.txt").write_text("\n".join(lines) + "\n")
    return problems, len(found)


def census():
    """Every point of csh_gnss at its default parameters, at a count of zero."""
    folder = OUT / "census"
    folder.mkdir(parents=True, exist_ok=True)
    files = run_test.expand(run_test.RTL_ROOT / "csh_gnss_large.f", set())
    models = [f"-v {m}" for m in sorted((run_test.RTL_ROOT / "prim/models").glob("*.sv"))]
    (folder / "files.f").write_text("\n".join(files + models) + "\n")
    # the census never runs a clock, so it is built without timing, user points or optimization; its
    # line and branch points must stay those of the test builds' options (coverage chapter, Measurement)
    flags = ["--binary", "--no-timing", "--coverage-line", "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint",
             "-Wno-style", "-j", os.environ.get("VERILATOR_JOBS", "2"), "-MAKEFLAGS", "OPT_FAST=-O0",
             "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O0"]
    flags += shlex.split(os.environ.get("VERILATOR_FLAGS", ""))
    build = [run_test.VERILATOR] + flags + [f"-I{run_test.RTL_ROOT}", "--top-module", "csh_gnss", "-Mdir", "obj",
                                           "-f", "files.f"]
    cpu = run_test.child_cpu()
    if run_test.run(build, folder, folder / "build.log", env=run_test.compiler_cache()) != 0:
        sys.exit(f"coverage: FAILED: the census does not build, see {folder / 'build.log'}")
    data = folder / "coverage.dat"
    run_test.run([str(folder / "obj/Vcsh_gnss"), "+verilator+rand+reset+0",
                  f"+verilator+coverage+file+{data}"], folder, folder / "sim.log")
    if not data.is_file():
        sys.exit("coverage: FAILED: the census wrote no coverage data")
    (folder / "times").write_text(f"build and run {run_test.child_cpu() - cpu:.1f} s cpu\n")
    return data


def by_file(rtl_data):
    """Line and branch points per file of rtl/, most missed first, into by_file.txt."""
    counts = {}
    for raw in rtl_data.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        keys = dict(f.split("\x02", 1) for f in raw[3:raw.rindex("'")].split("\x01") if "\x02" in f)
        kind = keys.get("t", "")
        if kind not in ("line", "branch"):
            continue
        entry = counts.setdefault(Path(keys["f"]).name, {"line": [0, 0], "branch": [0, 0]})
        entry[kind][1] += 1
        entry[kind][0] += int(raw[raw.rindex("'") + 1:].strip() or 0) > 0
    rows = sorted(counts.items(), key=lambda item: -sum(v[1] - v[0] for v in item[1].values()))
    lines = [f"{'file':32} {'lines hit/all':>15} {'branches hit/all':>17} {'missed':>7}"]
    for name, entry in rows:
        missed = sum(v[1] - v[0] for v in entry.values())
        lines.append(f"{name:32} {entry['line'][0]:>7}/{entry['line'][1]:<7} {entry['branch'][0]:>8}/"
                     f"{entry['branch'][1]:<8} {missed:>7}")
    (OUT / "by_file.txt").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--logs", default="", help="tests whose simulator logs add their cover lines")
    parser.add_argument("names", nargs="+")
    args = parser.parse_args()
    OUT.mkdir(parents=True, exist_ok=True)
    problems = []
    expected = cover_points()
    data = [census()]
    runs = []
    for name in args.names:
        folder = run_test.TEST_OUT / name / "verilator"
        result = (folder / "result").read_text().strip() if (folder / "result").is_file() else "no result"
        if not result.startswith("PASS") or not (folder / "coverage.dat").is_file():
            problems.append(f"{name} has no passing Verilator run ({result}), its data is left out")
        else:
            data.append(folder / "coverage.dat")
            runs.append((name, folder / "coverage.dat"))

    merged = OUT / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data], check=True)
    rules = exclusions()
    kept = []
    for raw in merged.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        keys = dict(f.split("\x02", 1) for f in raw[3:raw.rindex("'")].split("\x01") if "\x02" in f)
        path = keys.get("f", "")
        relative = path[len(str(ROOT)) + 1:] if path.startswith(str(ROOT) + "/") else path
        if not relative.startswith("rtl/") or relative.startswith("rtl/prim/models/"):
            continue
        rule = next((r for r in rules if r[0] == relative and r[1] <= int(keys["l"]) <= r[2]), None)
        if rule:
            rule[3] += 1
            continue
        point = re.sub("\x01h\x02[^\x01']*", "", raw)
        kept.append(re.sub("(\x01page\x02[^\x01/]*/[^\x01']*?)__[^\x01']*", r"\1", point))
    problems += [f"{EXCLUSIONS.name}:{r[4]}: the exclusion matches no point" for r in rules if r[3] == 0]
    cover_problems, cover_hit = check_cover(expected, runs, merged, args.logs.split())
    problems += cover_problems
    rtl_data = OUT / "rtl.dat"
    rtl_data.write_text("# SystemC::Coverage-3\n" + "\n".join(kept) + "\n")
    # rewriting merges the points that were equal but for their hierarchy and parameters
    subprocess.run(["verilator_coverage", "--write", str(rtl_data), str(rtl_data)], check=True)

    done = subprocess.run(["verilator_coverage", "--annotate", str(OUT / "annotated"), "--annotate-min", "1",
                           str(rtl_data)], capture_output=True, text=True, check=True)
    (OUT / "summary.txt").write_text(done.stdout)
    by_file(rtl_data)
    figures = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)", done.stdout, re.M)
        if not match or int(match.group(3)) == 0:
            sys.exit(f"coverage: FAILED: no {kind} figure in the output of verilator_coverage")
        figures[kind] = (float(match.group(1)), int(match.group(2)), int(match.group(3)))
        if figures[kind][0] < args.goal:
            problems.append(f"{kind} coverage {figures[kind][0]:.1f}% is under the goal of {args.goal:.0f}%")
    for problem in problems:
        print(f"FAILED: {problem}")
    print(f"coverage of rtl/: lines {figures['line'][0]:.1f}% ({figures['line'][1]}/{figures['line'][2]}), "
          f"branches {figures['branch'][0]:.1f}% ({figures['branch'][1]}/{figures['branch'][2]}), "
          f"{len(data) - 1} of {len(args.names)} tests; annotated sources in {OUT / 'annotated'}")
    print(f"cover points hit: {cover_hit} of {len(expected)}, tests of each in {OUT / 'cover_points.txt'}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
