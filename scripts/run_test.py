#!/usr/bin/env python3
"""Run one testbench in its own build folder and record PASS or FAIL.

usage: run_test.py DIR [SIMULATOR]   (DIR is dv/unit/<name> or dv/top/<name>; SIMULATOR is
                                      verilator, or by default the simulator of tools/tools.mk)

The simulator's command comes from the environment (SIM_TEMPLATE and its parts, set
by tools/tools.mk through make) and writes build/test/<name>/. Verilator builds the
testbench with assertions and line and branch coverage in build/test/<name>/verilator/
(through ccache where installed, with the extra options of VERILATOR_FLAGS, and the per-cycle
code at the optimization level of VERILATOR_OPT_FAST, -O1 by default) and writes
its coverage data there. Every run marks its start with the rtl/ folder it reads in started,
writes the wall-clock and CPU seconds of its generators, build and run to times, and those of
the whole job to wall and cpu. Generator files are kept in build/gen_cache/<name>/ under a digest
of dv/, scripts/, doc/, sw/, the seed and the Python, and taken from there while those are unchanged.
Both start the design under test from a random state drawn from the test's seed
(Verilator randomizes every variable that has no initial value, testbench included).
TEST_OUT moves build/test and TEST_WALL_LIMIT sets the wall-clock limit. A test passes when the simulator exits 0,
the log holds "TEST PASSED" and no line reports an error.
"""
import hashlib
import os
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
# a mutant run points RTL_ROOT at a changed copy of rtl/ and TEST_OUT at its own folder
RTL_ROOT = Path(os.environ.get("RTL_ROOT", ROOT / "rtl")).resolve()
TEST_OUT = Path(os.environ.get("TEST_OUT", ROOT / "build/test")).resolve()
DEFAULT_SEED = 1
# The wall-clock limits guard against a hang and are no target, because each testbench's cycle
# watchdog ends a stuck test. A top-level test under Verilator compiles the whole block and runs
# several times its simulator time, and a loaded machine stretches that to hours.
WALL_LIMIT_S = int(os.environ.get("TEST_WALL_LIMIT", "1800"))
TOP_VERILATOR_LIMIT_S = int(os.environ.get("TEST_WALL_LIMIT", "14400"))

VERILATOR = os.environ.get("VERILATOR", "verilator")
# Only the code that runs every cycle is optimized, because the start-up code is large and runs
# once. Generated functions are split at 1,000 statements, because the compiler's time grows
# faster than a function's size.
VERILATOR_BUILD = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
                   "--x-initial", "unique", "--x-assign", "unique", "--timescale", "1ns/1ps",
                   "--output-split-cfuncs", "1000",
                   "-Wno-fatal", "-Wno-lint", "-Wno-style", "-j", os.environ.get("VERILATOR_JOBS", "2"),
                   "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O1"]
VERILATOR_OPT_FAST = os.environ.get("VERILATOR_OPT_FAST", "-O1")
VERILATOR_ERROR_RE = r"^%(Error|Fatal)\b|^\[\d+\] %(Error|Fatal)|^ERROR\b|^FATAL\b"


def source(item):
    """A path of a file list: rtl/ lines follow RTL_ROOT, the rest are taken from the repository."""
    return RTL_ROOT / item[4:] if item.startswith("rtl/") or item == "rtl" else ROOT / item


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
            out += expand(source(line[3:].strip()), seen)
        elif line.startswith("+incdir+"):
            out.append(f"+incdir+{source(line[8:])}")
        elif line.startswith("-I"):
            out.append(f"+incdir+{source(line[2:].strip())}")
        elif line.startswith(("-", "+")):
            sys.exit(f"{path}: only files, -f lists and include folders may stand in a file list: {line}")
        else:
            full = source(line)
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


def first_match(text, pattern):
    return next((l.strip() for l in text.splitlines() if re.search(pattern, l)), "")


def child_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def run(cmd, cwd, log, shell=False, env=None, limit=WALL_LIMIT_S):
    """Exit code of one command with its output in log, or None after the wall-clock limit."""
    # the command runs in a session of its own, so a time-out stops the simulator behind a shell too
    with open(log, "w") as handle:
        proc = subprocess.Popen(cmd, shell=shell, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                env=env, start_new_session=True)
        try:
            return proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def generator_key(python, seed):
    """Digest of everything a generator may read (dv/, scripts/, doc/ and sw/), the seed and the Python."""
    digest = hashlib.sha256(f"{python} {seed}".encode())
    for folder in ("dv", "scripts", "doc", "sw"):
        for path in sorted((ROOT / folder).rglob("*")):
            if path.is_file() and "__pycache__" not in path.parts:
                digest.update(str(path.relative_to(ROOT)).encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()[:20]


def compiler_cache():
    """Environment of a Verilator build: ccache, where installed, compiles the C++ through a cache in build/."""
    env = dict(os.environ)
    if shutil.which("ccache") and "OBJCACHE" not in env:
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))
        env.setdefault("CCACHE_MAXSIZE", "8G")
    return env


def main():
    test_dir = (ROOT / sys.argv[1]).resolve()
    simulator = sys.argv[2] if len(sys.argv) > 2 else "simulator"
    name = test_dir.name
    out = TEST_OUT / name / ("verilator" if simulator == "verilator" else "")
    out.mkdir(parents=True, exist_ok=True)
    result = out / "result"
    log = out / "sim.log"
    for stale in (result, log, out / "coverage.dat", out / "wall", out / "cpu", out / "times"):
        if stale.exists():
            stale.unlink()
    # the mutant runs take a result as their baseline only if it was started after the last
    # change to rtl/ and dv/ and ran against rtl/ itself
    job_start, job_cpu = time.time(), child_cpu()
    (out / "started").write_text(f"{RTL_ROOT}\n")
    stages = []

    def timed(stage, *args, **kwargs):
        wall, cpu = time.time(), child_cpu()
        code = run(*args, **kwargs)
        stages.append(f"{stage} {time.time() - wall:.1f} s wall, {child_cpu() - cpu:.1f} s cpu\n")
        return code

    def finish(verdict, reason):
        (out / "times").write_text("".join(stages))
        (out / "wall").write_text(f"{time.time() - job_start:.1f}\n")
        (out / "cpu").write_text(f"{child_cpu() - job_cpu:.1f}\n")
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

    seed_file = test_dir / "seed"
    seed = int(seed_file.read_text().split()[0]) if seed_file.is_file() else DEFAULT_SEED

    # test generators run first, in the build folder, unless the same sources and seed left their
    # files in the cache, as the other simulator's run or a mutant run of the test does
    python = os.environ.get("PYTHON", sys.executable)
    gens = sorted(test_dir.glob("gen*.py"))
    cache = ROOT / "build/gen_cache" / name / generator_key(python, seed) if gens else None
    if cache and not cache.is_dir():
        staging = cache.with_name(f"{cache.name}.{os.getpid()}")
        shutil.rmtree(staging, ignore_errors=True)
        staging.mkdir(parents=True)
        for gen in gens:
            code = timed(gen.stem, [python, str(gen), str(ROOT), str(seed)], staging, out / f"{gen.stem}.log")
            if code != 0:
                finish("FAIL", f"generator {gen.name} " + ("over the wall-clock limit" if code is None else f"exited {code}"))
        try:
            staging.rename(cache)
        except OSError:
            shutil.rmtree(staging, ignore_errors=True)
    elif cache:
        stages.append(f"generators taken from {cache.relative_to(ROOT)}\n")
    if cache:
        shutil.copytree(cache, out, dirs_exist_ok=True)

    duts = dut_modules(test_dir, tb)
    top = f"tb_{name}"
    abs_list = out / "files.f"
    start = time.time()
    if simulator != "verilator":
        lines = files + [os.environ["SIM_LIBRARY_FILE"].format(file=m) for m in models]
        abs_list.write_text("\n".join(lines) + "\n")
        random_init = ""
        if duts:
            random_init = os.environ["SIM_RANDOM_INIT"].format(seed=seed)
            random_init += "".join(" " + os.environ["SIM_RANDOM_MODULE"].format(module=m) for m in duts)
        cmd = os.environ["SIM_TEMPLATE"].format(incdir=RTL_ROOT, files=abs_list, top=top,
                                                seed=seed, random_init=random_init)
        (out / "command").write_text(cmd + "\n")
        limit = WALL_LIMIT_S
        code = timed("simulator", cmd, out, log, shell=True)
        error_re, build_re = os.environ["SIM_ERROR_RE"], os.environ["SIM_BUILD_ERROR_RE"]
    else:
        abs_list.write_text("\n".join(files + [f"-v {m}" for m in models]) + "\n")
        build = [VERILATOR] + VERILATOR_BUILD + ["-MAKEFLAGS", f"OPT_FAST={VERILATOR_OPT_FAST}"] + \
            shlex.split(os.environ.get("VERILATOR_FLAGS", "")) + [
            f"-I{RTL_ROOT}", "--top-module", top, "-Mdir", "obj", "-f", str(abs_list)]
        sim = [str(out / "obj" / f"V{top}"), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               "+verilator+error+limit+100", f"+verilator+coverage+file+{out / 'coverage.dat'}"]
        (out / "command").write_text(shlex.join(build) + "\n" + shlex.join(sim) + "\n")
        limit = TOP_VERILATOR_LIMIT_S if test_dir.parent.name == "top" else WALL_LIMIT_S
        build_start = time.time()
        code = timed("build", build, out, out / "build.log", env=compiler_cache(), limit=limit)
        build_took = time.time() - build_start
        if code is None:
            finish("FAIL", f"Verilator build over the wall-clock limit of {limit} s")
        if code != 0:
            text = (out / "build.log").read_text(errors="replace")
            finish("FAIL", f"build error: {first_match(text, r'%Error') or f'exit {code}'}")
        start = time.time()
        code = timed("run", sim, out, log, limit=limit)
        error_re, build_re = VERILATOR_ERROR_RE, r"^%Error"
    if code is None:
        finish("FAIL", f"wall-clock limit of {limit} s")
    took = time.time() - start
    # the log is read line by line, because a test that fails an assertion every cycle can write
    # a log of gigabytes, and reading it whole ran the machine out of memory
    errors, build_errors, passed_line = [], [], False
    with open(log, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not errors and re.search(error_re, line):
                errors.append(line)
            if not build_errors and re.search(build_re, line):
                build_errors.append(line)
            passed_line = passed_line or re.match(r"TEST PASSED\s*$", line) is not None
    if code != 0 and build_errors and not errors:
        finish("FAIL", f"build error: {build_errors[0]}")
    if code != 0:
        finish("FAIL", f"simulator exit {code}" + (f": {errors[0]}" if errors else ""))
    if errors:
        finish("FAIL", errors[0])
    if not passed_line:
        finish("FAIL", "no TEST PASSED line")
    if simulator == "verilator" and not (out / "coverage.dat").is_file():
        finish("FAIL", "no coverage data written")
    note = "" if duts or simulator == "verilator" else ", no random start state"
    if simulator == "verilator":
        note = f" after a build of {build_took:.1f} s"
    finish("PASS", f"seed {seed}, {took:.1f} s{note}")


if __name__ == "__main__":
    main()
