#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from every unit and top-level test, run under Verilator.

usage: coverage.py [--jobs N] [--goal PERCENT] [TEST_DIR ...]

Every test is built with line and user coverage and run on its own seed, from a
start state of zeros. A census build of all RTL with no stimulus adds every
coverage point at a count of zero, so code that no test builds still counts.
The passing runs are merged with verilator_coverage and summarized per file,
per unit and over rtl/ (simulation models of the kit macros left out).

The run fails when a test does not build or pass, the census does not build,
an exclusion is malformed or matches nothing, a line of coverage data cannot be
parsed, or the line or branch total is under the goal.
"""
import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_test  # noqa: E402  file list expansion and seed rules shared with make test

ROOT = run_test.ROOT
RTL = ROOT / "rtl"
MODELS = RTL / "prim/models"
OUT = Path(os.environ.get("COVERAGE_OUT", ROOT / "build/coverage")).resolve()
EXCLUSIONS = ROOT / "dv/coverage_exclusions.txt"
WALL_LIMIT_S = int(os.environ.get("TEST_WALL_LIMIT", "600"))
VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")

# Verilator point types: 't' is line (blocks, case items, lone if/else arms) or branch
# (if/else pairs and ?: arms); user points are cover properties and covergroup bins
LINE, BRANCH, USER = "line", "branch", "user"

BUILD_FLAGS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-initial", "unique",
    "--timescale", "1ns/1ps",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
]

# the census never runs a clock, so it is compiled unoptimized; in the tests only the code
# that runs every cycle is optimized, because the start-up code is large and runs once
CENSUS_OPT = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
TEST_OPT = "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# unit of each RTL file, first match wins
UNITS = [
    ("band_if", r"csh_band_if\.sv$"),
    ("chan_mgr", r"csh_chan_mgr\.sv$"),
    ("code_gen", r"csh_code_gen\.sv$"),
    ("corr_lane", r"csh_(corr_lane|lane_\w+)\.sv$"),
    ("dump_mgr", r"csh_dump_mgr\.sv$"),
    ("rec_fifo", r"csh_rec_fifo\.sv$"),
    ("lock_cn0", r"csh_lock_\w+\.sv$"),
    ("loop_engine", r"csh_(loop_\w+|cordic|recip)\.sv$"),
    ("ring_dma", r"csh_ring_\w+\.sv$"),
    ("host_if", r"csh_host_if\.sv$"),
    ("timebase", r"csh_timebase\.sv$"),
    ("update_arb", r"csh_update_arb\.sv$"),
    ("top", r"csh_gnss\.sv$"),
    ("prim", r"^rtl/prim/"),
    ("packages", r"_pkg\.sv$|\.svh$"),
]


def unit_of(rel):
    for unit, pattern in UNITS:
        if re.search(pattern, rel):
            return unit
    return "other"


def rel(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def measured(path):
    """RTL files count, the kit macro models and testbench files do not."""
    r = rel(path)
    return r.startswith("rtl/") and not r.startswith("rtl/prim/models/")


def models():
    return [w for m in sorted(MODELS.glob("*.sv")) for w in ("-v", str(m))]


def verilator_args(files):
    """Absolute include folders; sources as given."""
    args = [f"-I{RTL}"]
    for item in files:
        if item.startswith("+incdir+"):
            args.append(f"-I{ROOT / item[len('+incdir+'):]}")
        elif item.startswith("-I"):
            args.append(f"-I{ROOT / item[2:].strip()}")
        else:
            args.append(item)
    return args


def first_line(text, pattern):
    for line in text.splitlines():
        if re.search(pattern, line):
            return line.strip()
    return ""


def build(top, sources, folder, jobs, optimize):
    """Verilate and compile one top; the result is the binary or an error string."""
    cmd = [VERILATOR] + BUILD_FLAGS + ["-j", str(jobs), "--top-module", top, "-Mdir", "obj"]
    cmd += ["-MAKEFLAGS", optimize] + sources + models()
    (folder / "build_command").write_text(" ".join(cmd) + "\n")
    done = subprocess.run(cmd, cwd=folder, capture_output=True, text=True)
    (folder / "build.log").write_text(done.stdout + done.stderr)
    binary = folder / "obj" / f"V{top}"
    if done.returncode != 0 or not binary.is_file():
        error = first_line(done.stdout + done.stderr, r"%Error") or f"exit {done.returncode}"
        return None, f"does not build under Verilator: {error}"
    return binary, ""


def run_one(test_dir, jobs):
    """Generators, build and run of one test; returns (name, passed, reason, dat, seconds)."""
    start = time.time()
    try:
        return run_steps(test_dir, jobs)
    except Exception as err:  # a crash of the script is a failed test, named as such
        return test_dir.name, False, f"could not run: {type(err).__name__}: {err}", None, time.time() - start


def run_steps(test_dir, jobs):
    start = time.time()
    name = test_dir.name
    folder = OUT / "tests" / name
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)

    def fail(reason):
        (folder / "result").write_text(f"FAIL {reason}\n")
        return name, False, reason, None, time.time() - start

    tb = test_dir / f"tb_{name}.sv"
    flist = test_dir / "files.f"
    if not tb.is_file() or not flist.is_file():
        return fail(f"needs tb_{name}.sv and files.f")
    try:
        files = run_test.expand(flist, set())
    except (FileNotFoundError, SystemExit) as err:
        return fail(str(err))
    if str(tb) not in files:
        files.append(str(tb))

    seed_file = test_dir / "seed"
    seed = int(seed_file.read_text().split()[0]) if seed_file.is_file() else run_test.DEFAULT_SEED

    python = shutil.which(os.environ.get("PYTHON", sys.executable)) or os.environ.get("PYTHON")
    python = str(Path(python).resolve()) if Path(python).exists() else python
    for gen in sorted(test_dir.glob("gen*.py")):
        done = subprocess.run([python, str(gen), str(ROOT), str(seed)], cwd=folder,
                              capture_output=True, text=True)
        (folder / f"{gen.stem}.log").write_text(done.stdout + done.stderr)
        if done.returncode != 0:
            return fail(f"generator {gen.name} exited {done.returncode}")

    binary, error = build(f"tb_{name}", verilator_args(files), folder, jobs, TEST_OPT)
    if binary is None:
        return fail(error)

    dat = folder / "coverage.dat"
    # Every variable starts at zero. Verilator can only randomize the whole model, testbench
    # included, and a flop whose asynchronous reset is already low at time zero sees no edge
    # there, so it keeps its random value until its first clock edge, where assertions sample it.
    cmd = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+0",
           "+verilator+error+limit+100", f"+verilator+coverage+file+{dat}"]
    (folder / "command").write_text(" ".join(cmd) + "\n")
    log = folder / "sim.log"
    try:
        with open(log, "w") as handle:
            code = subprocess.run(cmd, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=WALL_LIMIT_S).returncode
    except subprocess.TimeoutExpired:
        return fail(f"wall-clock limit of {WALL_LIMIT_S} s")
    text = log.read_text(errors="replace")
    error = first_line(text, r"%(Error|Fatal)\b")
    if code != 0:
        return fail(f"exit {code}" + (f": {error}" if error else ""))
    if error:
        return fail(error)
    if not re.search(r"^TEST PASSED\s*$", text, re.M):
        return fail("no TEST PASSED line")
    if not dat.is_file():
        return fail("no coverage data written")
    took = time.time() - start
    (folder / "result").write_text(f"PASS seed {seed}, {took:.1f} s\n")
    return name, True, f"seed {seed}", dat, took


def census(jobs):
    """Every RTL file in one build with no stimulus, for the full list of points."""
    start = time.time()
    folder = OUT / "census"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    listed = run_test.expand(RTL / "csh_gnss_large.f", set())
    rest = sorted(str(p) for p in RTL.rglob("*.sv") if measured(p) and str(p) not in listed)
    sources = listed + rest
    wrapper = folder / "csh_coverage_census.sv"
    tops = sorted(module_names(sources) - instantiated(sources))
    wrapper.write_text("module csh_coverage_census;\n"
                       + "".join(f"  {top} u_{top} ();\n" for top in tops)
                       + "endmodule\n")
    binary, error = build("csh_coverage_census", verilator_args(sources) + [str(wrapper)], folder, jobs,
                          CENSUS_OPT)
    if binary is None:
        return None, f"census {error}", time.time() - start
    dat = folder / "coverage.dat"
    done = subprocess.run([str(binary), "+verilator+error+limit+1000000", f"+verilator+coverage+file+{dat}"], cwd=folder,
                          capture_output=True, text=True, timeout=WALL_LIMIT_S)
    (folder / "sim.log").write_text(done.stdout + done.stderr)
    if not dat.is_file():
        return None, f"census wrote no coverage data (exit {done.returncode})", time.time() - start
    return dat, "", time.time() - start


def module_names(sources):
    names = set()
    for src in sources:
        if src.endswith(".sv") and Path(src).is_file():
            names.update(re.findall(r"^\s*module\s+(\w+)", Path(src).read_text(), re.M))
    return names


def instantiated(sources):
    """Modules that some listed file instantiates, by name and parameter or instance list."""
    found = set()
    names = module_names(sources)
    for src in sources:
        if src.endswith(".sv") and Path(src).is_file():
            text = Path(src).read_text()
            for name in names:
                if re.search(rf"^\s*{name}\s*(#|\w+\s*[\(\[])", text, re.M):
                    found.add(name)
    return found


def parse_dat(path):
    """Points of a coverage file as dicts of their keys, with the count under 'count'."""
    points = []
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed coverage line: {raw[:120]!r}")
        keys = {}
        for field in match.group(1).split("\x01"):
            if not field:
                continue
            key, sep, value = field.partition("\x02")
            if not sep:
                raise ValueError(f"{path}:{number}: unparsed coverage field: {field!r}")
            keys[key] = value
        for need in ("f", "l", "t"):
            if need not in keys:
                raise ValueError(f"{path}:{number}: coverage point without '{need}': {raw[:120]!r}")
        keys["count"] = int(match.group(2))
        points.append(keys)
    return points


def span(point):
    """Source lines of a point: its S list where given, else its own line."""
    text = point.get("S", "")
    if not text:
        return [int(point["l"])]
    lines = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines += range(int(low), int(high or low) + 1)
    return lines


def read_exclusions():
    """file:first[-last] reason, one a line; returns the list and the problems found."""
    rules, problems = [], []
    if not EXCLUSIONS.is_file():
        return rules, problems
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(.*)", line)
        where = f"{rel(EXCLUSIONS)}:{number}"
        if not match:
            problems.append(f"{where}: not of the form file:first[-last] reason")
            continue
        path, first, last, reason = match.group(1), int(match.group(2)), int(match.group(3) or match.group(2)), match.group(4).strip()
        source = ROOT / path
        if not source.is_file() or not measured(source):
            problems.append(f"{where}: {path} is not an RTL file")
            continue
        length = len(source.read_text().splitlines())
        if first > last or last > length:
            problems.append(f"{where}: lines {first}-{last} are outside {path} ({length} lines)")
            continue
        if len(reason.split()) < 4:
            problems.append(f"{where}: the reason is missing or too short")
            continue
        rules.append({"file": path, "first": first, "last": last, "reason": reason, "where": where, "used": 0})
    return rules, problems


def excluded(rules, path, line):
    for rule in rules:
        if rule["file"] == path and rule["first"] <= line <= rule["last"]:
            return rule
    return None


def summarize(points, rules):
    """Merge over instances by source position, then count lines and branches per file."""
    merged = {}
    for p in points:
        path = rel(p["f"])
        if not measured(path):
            continue
        key = (path, int(p["l"]), p.get("n", ""), p["t"], p.get("o", ""), p.get("S", ""))
        if key not in merged:
            merged[key] = dict(p, file=path, count=0)
        merged[key]["count"] += p["count"]

    lines = defaultdict(lambda: defaultdict(list))
    branches = defaultdict(list)
    users = []
    for (path, line, _, kind, comment, _), p in sorted(merged.items()):
        if kind == LINE:
            for number in span(p):
                rule = excluded(rules, path, number)
                if rule:
                    rule["used"] += 1
                    continue
                lines[path][number].append(p["count"] > 0)
        elif kind == BRANCH:
            rule = excluded(rules, path, line)
            if rule:
                rule["used"] += 1
                continue
            branches[path].append((line, comment, p["count"]))
        elif kind == USER:
            users.append((path, line, p.get("o", ""), p["count"]))
        else:
            raise ValueError(f"unknown coverage point type {kind!r} at {path}:{line}")

    files = {}
    for path in sorted(set(lines) | set(branches)):
        covered = {n for n, hits in lines[path].items() if all(hits)}
        missed = sorted(set(lines[path]) - covered)
        bmiss = [(l, c) for l, c, n in branches[path] if n == 0]
        files[path] = {
            "unit": unit_of(path),
            "lines": len(lines[path]),
            "lines_hit": len(covered),
            "branches": len(branches[path]),
            "branches_hit": len(branches[path]) - len(bmiss),
            "missed_lines": missed,
            "missed_branches": bmiss,
        }
    return files, users


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    out = []
    for n in numbers:
        if out and n == out[-1][1] + 1:
            out[-1][1] = n
        else:
            out.append([n, n])
    return out


def source_line(path, number):
    try:
        return (ROOT / path).read_text().splitlines()[number - 1].strip()
    except (OSError, IndexError):
        return ""


def write_summary(results, files, users, rules, problems, goal, wall):
    total = {k: sum(f[k] for f in files.values()) for k in ("lines", "lines_hit", "branches", "branches_hit")}
    line_pct = percent(total["lines_hit"], total["lines"])
    branch_pct = percent(total["branches_hit"], total["branches"])

    units = defaultdict(lambda: defaultdict(int))
    for f in files.values():
        for k in ("lines", "lines_hit", "branches", "branches_hit"):
            units[f["unit"]][k] += f[k]

    out = []
    out.append("Line and branch coverage of rtl/ (make coverage), Verilator line and user coverage")
    out.append(f"goal {goal:.0f}% of lines and of branches; rtl/prim/models/ is not counted")
    out.append("lines: source lines spanned by Verilator points of type line (block, case item, lone if,")
    out.append("else or elsif arm); a line is hit when every such point on it was hit in some instance")
    out.append("branches: Verilator points of type branch (if/else pairs, ?: arms), merged over instances")
    out.append(f"wall time {wall:.0f} s")
    out.append("")
    out.append("tests")
    for name, passed, reason, _, took in results:
        out.append(f"  {'PASS' if passed else 'FAIL'}  {name:18s} {took:6.1f} s  {reason}")
    out.append("")
    out.append(f"{'file':40s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    for path, f in files.items():
        out.append(f"{path:40s} {f['lines_hit']:6d}/{f['lines']:<6d} {percent(f['lines_hit'], f['lines']):6.1f} "
                   f"{f['branches_hit']:6d}/{f['branches']:<6d} {percent(f['branches_hit'], f['branches']):6.1f}")
    out.append("")
    out.append(f"{'unit':40s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    for unit in [u for u, _ in UNITS] + ["other"]:
        if unit in units:
            u = units[unit]
            out.append(f"{unit:40s} {u['lines_hit']:6d}/{u['lines']:<6d} {percent(u['lines_hit'], u['lines']):6.1f} "
                       f"{u['branches_hit']:6d}/{u['branches']:<6d} {percent(u['branches_hit'], u['branches']):6.1f}")
    out.append(f"{'total rtl/':40s} {total['lines_hit']:6d}/{total['lines']:<6d} {line_pct:6.1f} "
               f"{total['branches_hit']:6d}/{total['branches']:<6d} {branch_pct:6.1f}")
    out.append("")
    out.append("cover properties (hits summed over tests and instances)")
    if not users:
        out.append("  none")
    for path, line, comment, count in sorted(users):
        out.append(f"  {'HIT ' if count else 'MISS'} {count:9d}  {path}:{line}  {comment}")
    out.append("")
    out.append("exclusions")
    if not rules:
        out.append("  none")
    for rule in rules:
        out.append(f"  {rule['file']}:{rule['first']}-{rule['last']}  {rule['used']} points  {rule['reason']}")
    out.append("")
    out.append("uncovered lines, largest first")
    areas = []
    for path, f in files.items():
        for low, high in ranges(f["missed_lines"]):
            areas.append((high - low + 1, path, low, high))
    for size, path, low, high in sorted(areas, key=lambda a: (-a[0], a[1], a[2])):
        out.append(f"  {path}:{low}-{high}  ({size})  {source_line(path, low)[:70]}")
    out.append("")
    out.append("uncovered branches")
    for path, f in files.items():
        for line, comment in f["missed_branches"]:
            out.append(f"  {path}:{line}  {comment}  {source_line(path, line)[:70]}")
    out.append("")
    failed = [r for r in results if not r[1]]
    verdicts = []
    for name, _, reason, _, _ in failed:
        verdicts.append(f"FAILED: {name}: {reason}")
    verdicts += [f"FAILED: {p}" for p in problems]
    for rule in rules:
        if not rule["used"]:
            verdicts.append(f"FAILED: {rule['where']}: exclusion matches no coverage point")
    if line_pct < goal:
        verdicts.append(f"FAILED: line coverage {line_pct:.1f}% is under the goal of {goal:.0f}%")
    if branch_pct < goal:
        verdicts.append(f"FAILED: branch coverage {branch_pct:.1f}% is under the goal of {goal:.0f}%")
    if failed:
        verdicts.append("note: the figures above leave out the tests that failed")
    out += verdicts
    out.append(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
               f"{len(results) - len(failed)} of {len(results)} tests ran")
    (OUT / "summary.txt").write_text("\n".join(out) + "\n")
    (OUT / "summary.json").write_text(json.dumps({
        "lines_percent": line_pct, "branches_percent": branch_pct, "total": total,
        "files": files, "units": units, "cover": users,
        "tests": [{"name": r[0], "passed": r[1], "reason": r[2], "seconds": r[4]} for r in results],
        "wall_seconds": wall,
    }, indent=1, default=list) + "\n")
    return out, any(v.startswith("FAILED") for v in verdicts)


def main():
    parser = argparse.ArgumentParser(description="line and branch coverage under Verilator")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    start = time.time()

    if shutil.which(VERILATOR) is None or shutil.which(VERILATOR_COVERAGE) is None:
        sys.exit(f"coverage: FAILED: {VERILATOR} or {VERILATOR_COVERAGE} is not on PATH")
    dirs = [ROOT / t for t in args.tests] if args.tests else sorted(
        p.parent for p in list(ROOT.glob("dv/unit/*/files.f")) + list(ROOT.glob("dv/top/*/files.f"))
        if (p.parent / f"tb_{p.parent.name}.sv").is_file())
    if not dirs:
        sys.exit("coverage: FAILED: no tests found")
    OUT.mkdir(parents=True, exist_ok=True)

    # the top-level builds are the longest, so they start first
    dirs.sort(key=lambda d: (d.parent.name != "top", d.name))
    workers = args.jobs
    with ThreadPoolExecutor(max_workers=workers) as pool:
        census_job = pool.submit(census, 4)
        jobs = [pool.submit(run_one, d, 4 if d.parent.name == "top" else 2) for d in dirs]
        results = [j.result() for j in jobs]
        census_dat, census_error, census_took = census_job.result()
    for name, passed, reason, _, took in results:
        print(f"{'PASS' if passed else 'FAIL'}  {name}: {reason} ({took:.1f} s)", flush=True)

    problems = []
    dats = [r[3] for r in results if r[1]]
    if census_dat is None:
        problems.append(census_error)
    else:
        dats.insert(0, census_dat)
    rules, bad = read_exclusions()
    problems += bad

    merged = OUT / "merged.dat"
    if merged.exists():
        merged.unlink()
    files, users = {}, []
    if dats:
        done = subprocess.run([VERILATOR_COVERAGE, "--write", str(merged)] + [str(d) for d in dats],
                              capture_output=True, text=True)
        (OUT / "merge.log").write_text(done.stdout + done.stderr)
        if done.returncode != 0 or not merged.is_file():
            problems.append(f"verilator_coverage could not merge the data, see {rel(OUT / 'merge.log')}")
        else:
            annotated = OUT / "annotated"
            shutil.rmtree(annotated, ignore_errors=True)
            done = subprocess.run([VERILATOR_COVERAGE, "--annotate", str(annotated), "--annotate-min", "1",
                                   str(merged)], capture_output=True, text=True)
            (OUT / "annotate.log").write_text(done.stdout + done.stderr)
            if done.returncode != 0:
                problems.append(f"verilator_coverage could not annotate, see {rel(OUT / 'annotate.log')}")
            try:
                files, users = summarize(parse_dat(merged), rules)
            except ValueError as err:
                problems.append(str(err))
    else:
        problems.append("no coverage data to merge")
    if not files:
        problems.append("no RTL coverage points were found")

    out, failed = write_summary(results, files, users, rules, problems, args.goal, time.time() - start)
    # the unit table and the verdicts; the file table and the lists stay in the summary file
    start_units = next((i for i, line in enumerate(out) if line.startswith("unit ")), len(out))
    end_units = next((i for i, line in enumerate(out) if line.startswith("total rtl/")), len(out) - 1)
    print("\n".join(out[start_units:end_units + 1]))
    print("\n".join(line for line in out[end_units + 1:] if line.startswith(("FAILED", "note", "coverage:"))))
    print(f"summary in {rel(OUT / 'summary.txt')}, annotated sources in {rel(OUT / 'annotated')}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
