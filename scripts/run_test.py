#!/usr/bin/env python3
"""Run one testbench in its own build folder and record PASS or FAIL.

usage: run_test.py DIR   (DIR is dv/unit/<name> or dv/top/<name>)

The simulator command comes from the environment (SIM_TEMPLATE and its parts,
set by tools/tools.mk through make). A test passes when the simulator exits 0,
the log holds "TEST PASSED" and no line matches SIM_ERROR_RE.
"""
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
# a mutant run points RTL_ROOT at a changed copy of rtl/ and TEST_OUT at its own folder
RTL_ROOT = Path(os.environ.get("RTL_ROOT", ROOT / "rtl")).resolve()
TEST_OUT = Path(os.environ.get("TEST_OUT", ROOT / "build/test")).resolve()
DEFAULT_SEED = 1
WALL_LIMIT_S = int(os.environ.get("TEST_WALL_LIMIT", "600"))


def expand(path, seen):
    """Lines of a file list with paths made absolute; nested -f lists are read in place."""
    out = []
    if path in seen:
        sys.exit(f"file list included twice: {path}")
    seen.add(path)
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            out += expand(ROOT / line[3:].strip(), seen)
        elif line.startswith(("+incdir+", "-I")):
            out.append(line)
        elif line.startswith(("-", "+")):
            sys.exit(f"{path}: only files, -f lists and include folders may stand in a file list: {line}")
        else:
            full = RTL_ROOT / line[4:] if line.startswith("rtl/") else ROOT / line
            if not full.is_file():
                raise FileNotFoundError(f"{path.relative_to(ROOT)} names a missing file: {line}")
            out.append(str(full))
    return out


def dut_modules(test_dir, tb):
    """Modules started from a random state: the dut file, or the first csh_ module the testbench instantiates."""
    listed = test_dir / "dut"
    if listed.is_file():
        return listed.read_text().split()
    match = re.search(r"^\s*(csh_\w+)\s*(#|\w+\s*\()", tb.read_text(), re.M)
    return [match.group(1)] if match else []


def main():
    test_dir = (ROOT / sys.argv[1]).resolve()
    name = test_dir.name
    out = TEST_OUT / name
    out.mkdir(parents=True, exist_ok=True)
    result = out / "result"
    log = out / "sim.log"
    if result.exists():
        result.unlink()

    def finish(verdict, reason):
        result.write_text(f"{verdict} {reason}\n")
        sys.exit(0)

    tb = test_dir / f"tb_{name}.sv"
    flist = test_dir / "files.f"
    if not tb.is_file() or not flist.is_file():
        finish("FAIL", f"needs tb_{name}.sv and files.f")
    try:
        files = expand(flist, set())
    except FileNotFoundError as err:
        finish("FAIL", str(err))
    if str(tb) not in files:
        files.append(str(tb))
    models = sorted((RTL_ROOT / "prim/models").glob("*.sv"))
    abs_list = out / "files.f"
    lines = files + [os.environ["SIM_LIBRARY_FILE"].format(file=m) for m in models]
    abs_list.write_text("\n".join(lines) + "\n")

    seed_file = test_dir / "seed"
    seed = int(seed_file.read_text().split()[0]) if seed_file.is_file() else DEFAULT_SEED

    # test generators run first, in the build folder
    python = os.environ.get("PYTHON", sys.executable)
    for gen in sorted(test_dir.glob("gen*.py")):
        done = subprocess.run([python, str(gen), str(ROOT), str(seed)], cwd=out,
                              capture_output=True, text=True)
        (out / f"{gen.stem}.log").write_text(done.stdout + done.stderr)
        if done.returncode != 0:
            finish("FAIL", f"generator {gen.name} exited {done.returncode}")

    duts = dut_modules(test_dir, tb)
    random_init = ""
    if duts:
        random_init = os.environ["SIM_RANDOM_INIT"].format(seed=seed)
        random_init += "".join(" " + os.environ["SIM_RANDOM_MODULE"].format(module=m) for m in duts)
    cmd = os.environ["SIM_TEMPLATE"].format(incdir=RTL_ROOT, files=abs_list, top=f"tb_{name}",
                                            seed=seed, random_init=random_init)
    (out / "command").write_text(cmd + "\n")
    start = time.time()
    try:
        with open(log, "w") as handle:
            code = subprocess.run(cmd, shell=True, cwd=out, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=WALL_LIMIT_S).returncode
    except subprocess.TimeoutExpired:
        finish("FAIL", f"wall-clock limit of {WALL_LIMIT_S} s")
    took = time.time() - start
    text = log.read_text(errors="replace")
    errors = [l for l in text.splitlines() if re.search(os.environ["SIM_ERROR_RE"], l)]
    passed_line = re.search(r"^TEST PASSED\s*$", text, re.M)
    build_errors = [l for l in text.splitlines() if re.search(os.environ["SIM_BUILD_ERROR_RE"], l)]
    if code != 0 and build_errors and not errors:
        finish("FAIL", f"build error: {build_errors[0]}")
    if code != 0:
        finish("FAIL", f"simulator exit {code}" + (f": {errors[0]}" if errors else ""))
    if errors:
        finish("FAIL", errors[0])
    if not passed_line:
        finish("FAIL", "no TEST PASSED line")
    note = "" if duts else ", no random start state"
    finish("PASS", f"seed {seed}, {took:.1f} s{note}")


if __name__ == "__main__":
    main()
