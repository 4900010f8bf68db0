#!/usr/bin/env python3
"""Run one testbench of dv/netlist/ against a synthesized netlist in Verilator.

usage: run_netlist.py TESTDIR NETLIST OUT [--seed N] [--limit SECONDS] [--jobs N]

The netlist is copied to OUT with every standard cell written as its function in the Liberty
files that synthesis read (NETLIST_LIBS, by scripts/netlist_liberty.py), because Verilator
needed over 10 GiB to read the 840,000 cell instances of the small build with the kit's Verilog
models, before elaborating them. The copy's top is renamed to csh_gnss_netlist, because the
testbenches instantiate csh_gnss with its build parameter and dv/netlist/csh_gnss_netlist_top.sv
stands in for it. The RAM macros come from rtl/prim/models. Verilator starts every flop, latch
and macro word from a random value drawn from the seed. OUT/result holds PASS or FAIL with its reason, OUT/times the wall and CPU
seconds of each step (Verilator, the C++ compiler and the run), and OUT/memory the peak resident
memory of each, summed over every process of the step. The whole run fails once SECONDS of wall time
(7200 by default) have passed since it started.
"""
import argparse
import os
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

import netlist_liberty

ROOT = Path(__file__).resolve().parent.parent
VERILATOR = os.environ.get("VERILATOR", "verilator")
# Verilator writes the C++ and make compiles it in a second step, so that Verilator's own memory
# (about 11 GiB for the small build) is freed before the compiler jobs start. The code is split
# into files of about 20,000 statements, each compiled alone against the precompiled header,
# because the files that Verilator joins for a parallel build each took over 2.5 GiB and grew.
VERILATOR_BUILD = ["--main", "--exe", "--timing", "--assert", "--x-initial", "unique", "--x-assign", "unique",
                   "--timescale", "1ns/1ps", "--output-split", "20000", "--output-split-cfuncs", "1000",
                   "-Wno-fatal", "-Wno-lint", "-Wno-style"]
ERROR_RE = r"^%(Error|Fatal)\b|^\[\d+\] %(Error|Fatal)|^ERROR\b|^FATAL\b"
PAGE = os.sysconf("SC_PAGE_SIZE")


def session_rss(sid):
    """Resident bytes of every process of one session."""
    total = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            stat = Path(f"/proc/{entry}/stat").read_text()
            fields = stat[stat.rindex(")") + 2:].split()
            if int(fields[3]) != sid:
                continue
            total += int(Path(f"/proc/{entry}/statm").read_text().split()[1]) * PAGE
        except (OSError, ValueError, IndexError):
            continue
    return total


def child_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def run(cmd, cwd, log, limit, env=None):
    """Exit code (None after the wall-clock limit), wall and CPU seconds and peak memory of one step."""
    peak = [0]
    wall, cpu = time.time(), child_cpu()
    with open(log, "w") as handle:
        # a session of its own, so the sampler finds the compiler jobs and a time-out stops them all
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, env=env,
                                start_new_session=True)
        done = threading.Event()

        def sample():
            while not done.wait(1.0):
                peak[0] = max(peak[0], session_rss(proc.pid))

        sampler = threading.Thread(target=sample, daemon=True)
        sampler.start()
        try:
            code = proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            code = None
        done.set()
        sampler.join()
    return code, time.time() - wall, child_cpu() - cpu, peak[0]


def file_list(test_dir):
    """Repository files of the test's list, one per line, made absolute."""
    files = []
    for raw in (test_dir / "files.f").read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith(("-", "+")):
            raise ValueError(f"only files may stand in {test_dir / 'files.f'}: {line}")
        path = ROOT / line
        if not path.is_file():
            raise FileNotFoundError(f"files.f names a missing file: {line}")
        files.append(str(path))
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test_dir")
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--limit", type=int, default=7200)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("VERILATOR_JOBS", "2")))
    args = parser.parse_args()
    deadline = time.time() + args.limit

    def left():
        return max(1.0, deadline - time.time())

    test_dir = (ROOT / args.test_dir).resolve()
    name = test_dir.name
    netlist = Path(args.netlist).resolve()
    out = Path(args.out).resolve()
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    stages, memory = [], []

    def verdict(word, reason):
        (out / "times").write_text("".join(stages))
        (out / "memory").write_text("".join(memory))
        (out / "result").write_text(f"{word} {reason}\n")
        print(f"netlist: {name} {word} {reason}")
        sys.exit(0 if word == "PASS" else 1)

    tb = test_dir / f"tb_{name}.sv"
    if not tb.is_file() or not (test_dir / "files.f").is_file():
        verdict("FAIL", f"needs tb_{name}.sv and files.f")
    if not netlist.is_file():
        verdict("FAIL", f"missing netlist {netlist}")
    libs = os.environ.get("NETLIST_LIBS", "").split()
    if not libs:
        verdict("FAIL", "NETLIST_LIBS is empty")
    for path in libs:
        if not Path(path).is_file():
            verdict("FAIL", f"missing library {path}")
    try:
        files = file_list(test_dir)
    except (ValueError, FileNotFoundError) as err:
        verdict("FAIL", str(err))

    # the testbench's csh_gnss is a stand-in with the build parameter, so the netlist's top is renamed
    begin, cpu = time.time(), time.process_time()
    try:
        counts = netlist_liberty.convert(netlist, out / "netlist.v", libs, {"csh_gnss": "csh_gnss_netlist"})
    except (ValueError, OSError) as err:
        verdict("FAIL", f"netlist not converted: {err}")
    stages.append(f"cells {time.time() - begin:.1f} s wall, {time.process_time() - cpu:.1f} s cpu, "
                  f"{counts['cells']} cells, {counts['states']} flops and latches, "
                  f"{counts['kept']} macros\n")
    if counts["renamed"] != 1:
        verdict("FAIL", f"netlist has {counts['renamed']} csh_gnss modules")

    # test generators, as for the RTL tests
    python = os.environ.get("PYTHON", sys.executable)
    for gen in sorted(test_dir.glob("gen*.py")):
        code, wall, cpu, _ = run([python, str(gen), str(ROOT), str(args.seed)], out,
                                 out / f"{gen.stem}.log", left())
        stages.append(f"{gen.stem} {wall:.1f} s wall, {cpu:.1f} s cpu\n")
        if code != 0:
            verdict("FAIL", f"generator {gen.name} " + ("over the wall-clock limit" if code is None
                                                         else f"exited {code}"))

    models = sorted((ROOT / "rtl/prim/models").glob("*.sv"))
    lines = files + [str(out / "netlist.v")] + [f"-v {m}" for m in models]
    lines.append(str(tb))
    (out / "files.f").write_text("\n".join(lines) + "\n")

    top = f"tb_{name}"
    verilate = [VERILATOR] + VERILATOR_BUILD + [
        f"-I{ROOT / 'rtl'}", "--top-module", top, "-Mdir", "obj", "-f", str(out / "files.f")]
    compile_cpp = ["make", "-C", "obj", "-f", f"V{top}.mk", "-j", str(args.jobs), "OPT_SLOW=-O0",
                   "OPT_GLOBAL=-O1", "OPT_FAST=-O1"]
    sim = [str(out / "obj" / f"V{top}"), f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2",
           "+verilator+error+limit+100"]
    (out / "command").write_text("\n".join(shlex.join(c) for c in (verilate, compile_cpp, sim)) + "\n")

    build_wall = 0.0
    for stage, cmd in (("verilate", verilate), ("compile", compile_cpp)):
        code, wall, cpu, peak = run(cmd, out, out / f"{stage}.log", left())
        stages.append(f"{stage} {wall:.1f} s wall, {cpu:.1f} s cpu\n")
        memory.append(f"{stage} {peak / 2**30:.2f} GiB\n")
        build_wall += wall
        if code is None:
            verdict("FAIL", f"Verilator {stage} step past the wall-clock limit of {args.limit} s")
        if code != 0:
            with open(out / f"{stage}.log", errors="replace") as handle:
                first = next((l.strip() for l in handle if re.search(r"%Error|error:", l)), f"exit {code}")
            verdict("FAIL", f"build error: {first}")

    code, wall, cpu, peak = run(sim, out, out / "sim.log", left())
    stages.append(f"run {wall:.1f} s wall, {cpu:.1f} s cpu\n")
    memory.append(f"run {peak / 2**30:.2f} GiB\n")
    if code is None:
        verdict("FAIL", f"run past the wall-clock limit of {args.limit} s")

    # read line by line, because a run that fails a check every cycle can write a very long log
    error, passed = "", False
    with open(out / "sim.log", errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not error and re.search(ERROR_RE, line):
                error = line
            passed = passed or re.match(r"TEST PASSED\s*$", line) is not None
    if code != 0:
        verdict("FAIL", f"exit {code}" + (f": {error}" if error else ""))
    if error:
        verdict("FAIL", error)
    if not passed:
        verdict("FAIL", "no TEST PASSED line")
    verdict("PASS", f"seed {args.seed}, run {wall:.1f} s after a build of {build_wall:.1f} s")


if __name__ == "__main__":
    main()
