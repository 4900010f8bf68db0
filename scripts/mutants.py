#!/usr/bin/env python3
"""Deliberate one-line test bugs (mutants): draw them into a table, or run them.

draw: picks lines with shuf from a fixed random source across the units' RTL,
      gives each one fault from a fixed list of operators, and appends rows to the
      table. Existing rows are never rewritten.
one:  judges one row. It takes the unchanged design's run of the row's test from
      build/test/<test>/result, which make runs first, copies rtl/ to
      build/mutants/<id>/, applies the fault there, runs that test against the copy
      and writes the outcome to build/mutants/<id>/outcome. make runs the rows as
      targets of their own, longest first with the tests. A failed check, an
      assertion or the testbench's watchdog kills the mutant; a build error or a
      wall-clock time-out does not. A survivor passes only with a proof,
      formal/mutants/<id>.eqy, that ends in PASS, or with a written waiver in the
      table. A row whose line moved is run at its new line; a row whose line is gone
      or that does not build fails until it leaves the table.
summary: prints the outcome of every row and closes with "N passed, M failed",
      where killed, proved and waived rows pass.
"""
import argparse
import hashlib
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COLUMNS = ["id", "file", "line", "old", "new", "operator", "unit", "test", "kind", "waiver"]
HEADER = ("# Deliberate one-line test bugs. Each is applied only to a copy of rtl/ under "
          "build/mutants/ and run against the named test; the design itself is never changed.\n")

CONTROL_RE = re.compile(r"\b(if|else|case|unique|priority)\b|valid|ready|state|_en\b|en_|empty|full|"
                        r"pop|push|req|ack|rst|busy|pending|armed|commit|_sel\b|grant|ptr|gray|count|_cnt")
SKIP_RE = re.compile(r"^\s*($|//|`|module\b|endmodule|import\b|package\b|typedef\b|localparam\b|parameter\b|"
                     r"input\b|output\b|logic\b|[a-z_]+_t\b|[a-z_]+_e\b|begin\b|end\b|endcase|"
                     r"always|assign\s+unused|function|endfunction|return\b|\)|\.\w+\s*\()")


def swap(pattern, table):
    def apply(line):
        match = re.search(pattern, line)
        if not match:
            return None
        return line[:match.start()] + table[match.group(0)] + line[match.end():]
    return apply


def invert_condition(line):
    match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", line)
    if not match:
        return None
    return line[:match.start()] + f"if (!({match.group(1)})) " + (match.group(2) or "") + "\n"


def off_by_one(line):
    match = re.search(r"(?<![\w'])(\d+'[dh])?(\d+)(?![\w'.])", line.split("//")[0])
    if not match or "[" in line[max(0, match.start() - 1):match.start()]:
        return None
    prefix, digits = match.group(1) or "", match.group(2)
    value = int(digits, 16 if prefix.endswith("h") else 10) + 1
    text = prefix + (format(value, "x") if prefix.endswith("h") else str(value))
    return line[:match.start()] + text + line[match.end():]


def drop_term(line):
    match = re.search(r"\s*(&&|\|\|)\s*!?[\w.]+(\[[^\]]*\])?", line)
    if not match:
        return None
    return line[:match.start()] + line[match.end():]


def force_reset(line):
    match = re.search(r"<=\s*('0|'1|1'b0|1'b1)\s*;", line)
    if not match:
        return None
    other = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}[match.group(1)]
    return line[:match.start(1)] + other + line[match.end(1):]


def swap_dq(line, text):
    for match in re.finditer(r"\b(\w+)_(d|q)\b", line):
        if "<=" in line and match.start() < line.index("<="):
            continue
        other = match.group(1) + ("_q" if match.group(2) == "d" else "_d")
        if re.search(rf"\b{other}\b", text):
            return line[:match.start()] + other + line[match.end():]
    return None


OPERATORS = [
    ("eq-ne", swap(r"==|!=", {"==": "!=", "!=": "=="})),
    ("and-or", swap(r"&&|\|\|", {"&&": "||", "||": "&&"})),
    ("bit-and-or", swap(r"(?<![&|])[&|](?![&|=])", {"&": "|", "|": "&"})),
    ("plus-minus", swap(r"(?<![+\-])[+\-](?![+\-:=])", {"+": "-", "-": "+"})),
    ("invert-condition", invert_condition),
    ("off-by-one", off_by_one),
    ("compare-bound", swap(r"<=?|>=?", {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})),
    ("drop-term", drop_term),
    ("force-reset-value", force_reset),
    ("swap-d-q", None),
]


def mutations(line, text):
    """Every (operator, new line) that changes the line, in the fixed order."""
    out = []
    for name, apply in OPERATORS:
        new = swap_dq(line, text) if name == "swap-d-q" else apply(line)
        if name == "compare-bound" and "<=" in line and re.search(r"\w\s*<=\s*", line):
            continue
        if new is not None and new != line:
            out.append((name, new))
    return out


def read_table(path):
    rows = []
    for raw in path.read_text().splitlines() if path.is_file() else []:
        if raw and not raw.startswith(("#", "id\t")):
            fields = raw.split("\t")
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def test_for(rtl_file):
    """The unit test whose file list names this file, preferring the unit's own name, then a prim_ test."""
    stem = Path(rtl_file).stem.removeprefix("csh_")
    found = [f.parent.name for f in sorted((ROOT / "dv/unit").glob("*/files.f"))
             if re.search(rf"^\s*{re.escape(rtl_file)}\s*$", f.read_text(), re.M)]
    ranked = [n for n in found if stem.startswith(n) or n.startswith(stem)]
    ranked += [n for n in found if rtl_file.startswith("rtl/prim/") and n.startswith("prim_")]
    return (ranked + found + [""])[0]


def draw(args):
    table = ROOT / args.table
    rows = read_table(table)
    taken = {(r["file"], r["line"]) for r in rows}
    files = args.files or sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").glob("csh_*.sv")
                                 if p.name not in ("csh_pkg.sv", "csh_gnss.sv"))
    candidates = []
    for name in files:
        text = (ROOT / name).read_text()
        in_assert = False
        for number, line in enumerate(text.splitlines(keepends=True), 1):
            if "`CSH_" in line or "assert" in line or in_assert:
                in_assert = line.rstrip().endswith((",", "("))
            elif not SKIP_RE.match(line) and (name, str(number)) not in taken and mutations(line, text):
                candidates.append(f"{name}:{number}")
    if not candidates:
        sys.exit("mutants: no candidate lines")
    # shuf reads a fixed byte stream made from the seed alone
    source = ROOT / "build/mutants" / f"random_source_{args.seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    block, data = str(args.seed).encode(), bytearray()
    while len(data) < 1 << 20:
        block = hashlib.sha256(block).digest()
        data += block
    source.write_bytes(bytes(data))
    picked = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(candidates) + "\n",
                            capture_output=True, text=True, check=True).stdout.split()

    quota = {"control": args.count - args.count // 2, "data": args.count // 2}
    if args.kind != "both":
        quota = {"control": 0, "data": 0, args.kind: args.count}
    next_id = max([int(r["id"][1:]) for r in rows if r["id"][1:].isdigit()] + [0]) + 1
    new_rows = []
    for item in picked:
        name, number = item.rsplit(":", 1)
        text = (ROOT / name).read_text()
        line = text.splitlines(keepends=True)[int(number) - 1]
        kind = "control" if CONTROL_RE.search(line) else "data"
        if quota[kind] == 0:
            continue
        options = mutations(line, text)
        operator, new = options[int(hashlib.sha256(item.encode()).hexdigest(), 16) % len(options)]
        quota[kind] -= 1
        new_rows.append([f"M{next_id:03d}", name, number, line.rstrip("\n"), new.rstrip("\n"), operator,
                         Path(name).stem, test_for(name), kind, ""])
        next_id += 1
    if not table.is_file():
        table.write_text(HEADER + "\t".join(COLUMNS) + "\n")
    with table.open("a") as handle:
        for row in new_rows:
            handle.write("\t".join(f.replace("\\", "\\\\").replace("\t", "\\t") for f in row) + "\n")
    short = sum(quota.values())
    print(f"mutants: {len(new_rows)} rows added to {args.table}" + (f", {short} short of the count" if short else ""))


def baseline_of(test):
    """(verdict, reason) of the unchanged design's run of the test, which make runs before the row."""
    folder = Path(os.environ.get("TEST_OUT", ROOT / "build/test")).resolve() / test
    started, result = folder / "started", folder / "result"
    if not result.is_file() or not started.is_file():
        return ("FAIL", "no result of the unchanged design")
    if started.read_text().strip() != str((ROOT / "rtl").resolve()):
        return ("FAIL", "the result was not run against rtl/")
    verdict, _, reason = result.read_text().strip().partition(" ")
    return (verdict, reason)


def run_test(test, rtl, out):
    """One run of a test against the given rtl/ folder; returns (verdict, reason)."""
    test_dir = next((d / test for d in (ROOT / "dv/unit", ROOT / "dv/top") if (d / test).is_dir()), None)
    if test_dir is None:
        return ("FAIL", f"no test folder for {test}")
    env = dict(os.environ, RTL_ROOT=str(rtl), TEST_OUT=str(out),
               TEST_WALL_LIMIT=os.environ.get("MUTANT_WALL_LIMIT", "600"))
    done = subprocess.run([sys.executable, str(ROOT / "scripts/run_test.py"), str(test_dir.relative_to(ROOT))],
                          cwd=ROOT, env=env, capture_output=True, text=True)
    result = out / test / "result"
    if done.returncode != 0 or not result.is_file():
        return ("FAIL", f"test runner exited {done.returncode}: {(done.stderr or done.stdout).strip()[-300:]}")
    verdict, _, reason = result.read_text().strip().partition(" ")
    return (verdict, reason)


def prove(row, folder, test):
    """The row's equivalence proof, formal/mutants/<id>.eqy, if there is one; (proved, reason). The proof
    reads gold.f and gate.f, the rtl/ files of the test's list from rtl/ and from the changed copy."""
    script = ROOT / "formal/mutants" / f"{row['id']}.eqy"
    if not script.is_file():
        return (False, "")
    flist = next(d / test / "files.f" for d in (ROOT / "dv/unit", ROOT / "dv/top") if (d / test).is_dir())
    names = [line[4:] for line in dict.fromkeys(l.split("//")[0].strip() for l in flist.read_text().splitlines())
             if line.startswith("rtl/")]
    models = sorted(str(m.relative_to(ROOT / "rtl")) for m in (ROOT / "rtl/prim/models").glob("*.sv"))
    for side, base in (("gold", ROOT / "rtl"), ("gate", folder / "rtl")):
        (folder / f"{side}.f").write_text("\n".join([f"-I{base}"] + [str(base / n) for n in models + names]) + "\n")
    work = folder / "eqy"
    shutil.rmtree(work, ignore_errors=True)
    limit = int(os.environ.get("MUTANT_PROOF_LIMIT", "900"))
    proc = subprocess.Popen(["eqy", "-j", os.environ.get("MUTANT_PROOF_JOBS", "2"), "-d", str(work.relative_to(ROOT)), str(script.relative_to(ROOT))],
                            cwd=ROOT, env=dict(os.environ, TMPDIR="/tmp"), text=True, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return (False, f"proof formal/mutants/{script.name} ran past {limit} s, undecided")
    (folder / "eqy.log").write_text(output)
    verdict = next((v for v in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT") if (work / v).exists()), "")
    if proc.returncode == 0 and verdict == "PASS" and "DONE (PASS" in output:
        return (True, f"equivalence proved by formal/mutants/{script.name}")
    return (False, f"proof formal/mutants/{script.name} did not pass ({verdict or 'exit ' + str(proc.returncode)})")


def judge(row):
    """Outcome of one row: (outcome, reason); only killed, proved equivalent and waived pass."""
    test = row["test"]
    old = row["old"].replace("\\t", "\t").replace("\\\\", "\\")
    new = row["new"].replace("\\t", "\t").replace("\\\\", "\\")
    if not test:
        return ("not run", "no unit test is named")
    source = ROOT / row["file"]
    lines = source.read_text().splitlines() if source.is_file() else []
    # a line moved by edits above it is the nearest line that still holds exactly the old text
    found = [n for n, line in enumerate(lines, 1) if line == old]
    if not found:
        return ("line gone", "the line is no longer in the design; the row leaves the table")
    number = min(found, key=lambda n: (abs(n - int(row["line"])), n))
    moved = "" if number == int(row["line"]) else f" (line moved to {number})"
    baseline = baseline_of(test)
    if baseline[0] != "PASS":
        return ("not run", f"{test} does not pass on the unchanged design: {baseline[1]}")
    folder = ROOT / "build/mutants" / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    target = folder / row["file"]
    text = target.read_text().splitlines(keepends=True)
    text[number - 1] = new + "\n"
    target.write_text("".join(text))
    verdict, reason = run_test(test, folder / "rtl", folder / "test")
    if verdict != "PASS":
        if reason.startswith("build error"):
            return ("does not build", reason + "; the row leaves the table" + moved)
        if reason.startswith(("wall-clock", "test runner")):
            return ("not run", reason + moved)
        return ("killed", reason + moved)
    proved, why = prove(row, folder, test)
    if proved:
        return ("proved equivalent", why + moved)
    if row["waiver"]:
        return ("waived", row["waiver"] + (f"; {why}" if why else "") + moved)
    return ("survived", f"{test} passed" + (f"; {why}" if why else "") + moved)


def one(args):
    rows = [r for r in read_table(ROOT / args.table) if r["id"] == args.id]
    if len(rows) != 1:
        sys.exit(f"mutants: {args.id} is not one row of {args.table}")
    outcome = ROOT / "build/mutants" / args.id / "outcome"
    outcome.unlink(missing_ok=True)
    verdict, reason = judge(rows[0])
    outcome.parent.mkdir(parents=True, exist_ok=True)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    (outcome.parent / "cpu").write_text(f"{usage.ru_utime + usage.ru_stime:.1f}\n")
    outcome.write_text(f"{verdict}\t{reason}\n")


def summary(args):
    table = ROOT / args.table
    if not table.is_file():
        sys.exit(f"mutants: no table {args.table}")
    rows = read_table(table)
    counts, lines = {}, []
    for row in rows:
        path = ROOT / "build/mutants" / row["id"] / "outcome"
        outcome, _, reason = path.read_text().strip().partition("\t") if path.is_file() else ("not run", "", "no outcome written")
        counts[outcome] = counts.get(outcome, 0) + 1
        lines.append(f"{row['id']}\t{outcome}\t{reason}\n")
        print(f"{row['id']} {row['file']}:{row['line']} {row['operator']} ({row['test']}): {outcome}, {reason}")
    (ROOT / "build/mutants").mkdir(parents=True, exist_ok=True)
    (ROOT / "build/mutants/results.tsv").write_text("".join(lines))
    passed = sum(counts.get(k, 0) for k in ("killed", "proved equivalent", "waived"))
    print("mutants: " + ", ".join(f"{v} {k}" for k, v in sorted(counts.items())))
    print(f"{passed} passed, {len(rows) - passed} failed")
    sys.exit(1 if passed < len(rows) else 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--table", default="dv/mutants.tsv")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=1)
    p_draw.add_argument("--files", nargs="*")
    p_draw.add_argument("--kind", choices=["both", "control", "data"], default="both",
                        help="draw only control or only data lines, to restore the half split")
    p_one = sub.add_parser("one")
    p_one.add_argument("--table", default="dv/mutants.tsv")
    p_one.add_argument("id")
    p_summary = sub.add_parser("summary")
    p_summary.add_argument("--table", default="dv/mutants.tsv")
    args = parser.parse_args()
    {"draw": draw, "one": one, "summary": summary}[args.command](args)


if __name__ == "__main__":
    main()
