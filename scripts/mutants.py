#!/usr/bin/env python3
"""Deliberate one-line test bugs (mutants): draw them into a table, or run them.

draw: picks lines with shuf from a fixed random source across the units' RTL,
      gives each one fault from a fixed list of operators, and appends rows to the
      table. Existing rows are never rewritten.
run:  for each row whose test passes on the unchanged design, copies rtl/ to
      build/mutants/<id>/, applies the fault there and runs that test against the
      copy. A failed check or the testbench's watchdog kills the mutant; a build
      error or a wall-clock time-out does not.
"""
import argparse
import hashlib
import os
import re
import shutil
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
    if path.is_file():
        for raw in path.read_text().splitlines():
            if not raw or raw.startswith("#") or raw.startswith("id\t"):
                continue
            fields = raw.split("\t")
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def unescape(text):
    return text.replace("\\t", "\t").replace("\\\\", "\\")


def test_for(rtl_file):
    """The unit test whose file list names this file, preferring the unit's own name."""
    stem = Path(rtl_file).stem.removeprefix("csh_")
    found = []
    for flist in sorted((ROOT / "dv/unit").glob("*/files.f")):
        if re.search(rf"^\s*{re.escape(rtl_file)}\s*$", flist.read_text(), re.M):
            found.append(flist.parent.name)
    for name in found:
        if stem.startswith(name) or name.startswith(stem):
            return name
    # a primitive is caught first by its own prim_ test
    for name in found:
        if rtl_file.startswith("rtl/prim/") and name.startswith("prim_"):
            return name
    return found[0] if found else ""


def random_source(seed, folder):
    """A fixed byte stream for shuf, from the seed alone."""
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"random_source_{seed}"
    block, data = str(seed).encode(), bytearray()
    while len(data) < 1 << 20:
        block = hashlib.sha256(block).digest()
        data += block
    path.write_bytes(bytes(data))
    return path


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
                in_assert = line.rstrip().endswith(",") or line.rstrip().endswith("(")
                continue
            if SKIP_RE.match(line) or (name, str(number)) in taken:
                continue
            if mutations(line, text):
                candidates.append(f"{name}:{number}")
    if not candidates:
        sys.exit("mutants: no candidate lines")
    source = random_source(args.seed, ROOT / "build/mutants")
    picked = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(candidates) + "\n",
                            capture_output=True, text=True, check=True).stdout.split()

    quota = {"control": args.count - args.count // 2, "data": args.count // 2}
    next_id = max([int(r["id"][1:]) for r in rows if r["id"][1:].isdigit()] + [0]) + 1
    new_rows = []
    for item in picked:
        if sum(quota.values()) == 0:
            break
        name, number = item.rsplit(":", 1)
        text = (ROOT / name).read_text()
        line = text.splitlines(keepends=True)[int(number) - 1]
        kind = "control" if CONTROL_RE.search(line) else "data"
        if quota[kind] == 0:
            continue
        options = mutations(line, text)
        index = int(hashlib.sha256(item.encode()).hexdigest(), 16) % len(options)
        operator, new = options[index]
        quota[kind] -= 1
        new_rows.append({"id": f"M{next_id:03d}", "file": name, "line": number, "old": line.rstrip("\n"),
                         "new": new.rstrip("\n"), "operator": operator, "unit": Path(name).stem,
                         "test": test_for(name), "kind": kind, "waiver": ""})
        next_id += 1
    if not table.is_file():
        table.write_text(HEADER + "\t".join(COLUMNS) + "\n")
    with table.open("a") as handle:
        for row in new_rows:
            handle.write("\t".join(escape(row[c]) for c in COLUMNS) + "\n")
    print(f"mutants: {len(new_rows)} rows added to {args.table}"
          + (f", {sum(quota.values())} short of the count" if sum(quota.values()) else ""))


def run(args):
    table = ROOT / args.table
    if not table.is_file():
        sys.exit(f"mutants: no table {args.table}")
    rows = read_table(table)
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    counts = {"killed": 0, "survived": 0, "waived": 0, "build error": 0, "time-out": 0, "not run": 0}
    lines = []
    for row in rows:
        rid, test = row["id"], row["test"]
        source = ROOT / row["file"]
        old, new = unescape(row["old"]), unescape(row["new"])
        base = ROOT / "build/test" / test / "result"
        if not test:
            verdict = ("not run", "no unit test names this file")
        elif not source.is_file() or source.read_text().splitlines()[int(row["line"]) - 1:][:1] != [old]:
            verdict = ("not run", "the line is gone; the row leaves the table")
        elif not base.is_file() or not base.read_text().startswith("PASS"):
            verdict = ("not run", f"test {test} does not pass on the unchanged design (run make test first)")
        else:
            verdict = run_one(row, test, old, new)
        kind = verdict[0]
        if kind == "survived" and row["waiver"]:
            kind = "waived"
        counts[kind] += 1
        lines.append(f"{rid}\t{kind}\t{verdict[1]}")
        print(f"{rid} {row['file']}:{row['line']} {row['operator']} -> {kind.upper()}: {verdict[1]}")
    (ROOT / "build/mutants").mkdir(parents=True, exist_ok=True)
    (ROOT / "build/mutants/results.tsv").write_text("\n".join(lines) + "\n")
    print("mutants: " + ", ".join(f"{v} {k}" for k, v in counts.items()))
    sys.exit(1 if counts["survived"] or counts["time-out"] else 0)


def run_one(row, test, old, new):
    folder = ROOT / "build/mutants" / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    target = folder / row["file"]
    text = target.read_text().splitlines(keepends=True)
    text[int(row["line"]) - 1] = new + "\n"
    target.write_text("".join(text))
    test_dir = next(d for d in (ROOT / "dv/unit", ROOT / "dv/top") if (d / test).is_dir()) / test
    env = dict(os.environ, RTL_ROOT=str(folder / "rtl"), TEST_OUT=str(folder / "test"))
    subprocess.run([sys.executable, str(ROOT / "scripts/run_test.py"), str(test_dir.relative_to(ROOT))],
                   cwd=ROOT, env=env, check=True)
    verdict, _, reason = (folder / "test" / test / "result").read_text().strip().partition(" ")
    if verdict == "PASS":
        return ("survived", f"{test} passed")
    if reason.startswith("build error"):
        return ("build error", reason)
    if reason.startswith("wall-clock"):
        return ("time-out", reason)
    return ("killed", reason)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--table", default="dv/mutants.tsv")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=1)
    p_draw.add_argument("--files", nargs="*")
    p_run = sub.add_parser("run")
    p_run.add_argument("--table", default="dv/mutants.tsv")
    p_run.add_argument("--only", nargs="*")
    args = parser.parse_args()
    draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    main()
