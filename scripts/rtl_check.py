#!/usr/bin/env python3
"""Lint (Verilator and slang) or elaborate (the synthesis command given as ELAB) both builds.

Each build's top, csh_gnss with its file list, is checked whole, and so are the
RAM wrappers at settings that take their macro branches. A module that the top
instantiates and no listed file defines, a listed file that is missing and a
source under rtl/ that no list names each fail the run.
"""
import os
import re
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILDS = {"large": ("rtl/csh_gnss_large.f", "1"), "small": ("rtl/csh_gnss_small.f", "0")}
TOP = "csh_gnss"

# wrapper settings that take the macro branch, checked beside the defaults
EXTRA = [
    ("csh_ram_sp", {"Depth": "4096", "Width": "256"}),
    ("csh_ram_sp", {"Depth": "1000", "Width": "100"}),
    ("csh_ram_1r1w", {"Depth": "256", "Width": "100"}),
]


def read_list(path):
    """Files of a list, nested -f lists expanded, paths from the repository root."""
    files = []
    for raw in (ROOT / path).read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            files += read_list(line[3:].strip())
            continue
        if line.startswith(("-", "+")):
            sys.exit(f"{path}: options are not allowed in a file list: {line}")
        files.append(line)
    return files


def modules_in(files):
    found = {}
    for name in files:
        path = ROOT / name
        if path.is_file():
            for match in re.finditer(r"^\s*module\s+(\w+)", path.read_text(), re.M):
                found[match.group(1)] = name
    return found


def run(cmd, log):
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    text = result.stdout + result.stderr
    log.write_text(" ".join(cmd) + "\n" + text)
    return result.returncode, text


def excerpt(text, pattern):
    lines = [l for l in text.splitlines() if re.search(pattern, l)]
    more = f"\n  ... {len(lines) - 12} more" if len(lines) > 12 else ""
    return "\n".join("  " + l for l in lines[:12]) + more


def slang_waivers():
    args = []
    for line in (ROOT / "lint/slang.args").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            args += line.split()
    return args


def tag_of(top, params):
    return top + "".join(f".{k}{v}" for k, v in params.items())


def lint(top, files, params, out, models):
    """Verilator twice (assertions out with every warning, assertions in) and slang."""
    problems = []
    tag = tag_of(top, params)
    gparams = [f"-G{k}={v}" for k, v in params.items()]
    lib = [w for m in models for w in ("-v", m)]
    base = ["verilator", "--lint-only", "-Wall", "-Irtl", "lint/verilator.vlt", "--top-module", top]
    passes = {
        "verilator_nosva": base + ["-DCSH_NO_SVA", "-Wno-UNUSED"] + gparams + files + lib,
        "verilator_sva": base + ["-Wno-SYNCASYNCNET"] + gparams + files + lib,
    }
    for name, cmd in passes.items():
        code, text = run(cmd, out / f"{tag}.{name}.log")
        if code != 0 or "%Warning" in text or "%Error" in text:
            problems.append(f"{name}, see {out.relative_to(ROOT)}/{tag}.{name}.log\n" + excerpt(text, r"^%"))
    sparams = [w for k, v in params.items() for w in ("-G", f"{k}={v}")]
    cmd = ["slang", "-Irtl", "--top", top, "--quiet"] + slang_waivers() + sparams + files + lib
    code, text = run(cmd, out / f"{tag}.slang.log")
    if code != 0 or re.search(r"\b(warning|error):", text):
        problems.append(f"slang, see {out.relative_to(ROOT)}/{tag}.slang.log\n" + excerpt(text, r"\b(warning|error):"))
    return problems


def elab(top, files, params, out, models):
    """The synthesis read of one top; its command comes from the make variable ELAB."""
    tag = tag_of(top, params)
    folder = out / tag
    folder.mkdir(parents=True, exist_ok=True)
    flist = folder / "files.f"
    flist.write_text("\n".join(files) + "\n")
    cmd = shlex.split(os.environ["ELAB"]) + [str(ROOT), str(folder), top, str(flist)]
    cmd += [f"{k}={v}" for k, v in params.items()]
    code, text = run(cmd, folder / "run.log")
    log = folder / "elab.log"
    detail = log.read_text() if log.is_file() else text
    if code != 0:
        return [f"synthesis read failed, see {log.relative_to(ROOT)}\n" + excerpt(detail, r"\S")]
    return []


def main():
    mode = sys.argv[1] if len(sys.argv) > 1 else ""
    if mode not in ("lint", "elab"):
        sys.exit("usage: rtl_check.py lint|elab")
    if mode == "elab" and not os.environ.get("ELAB"):
        sys.exit("rtl_check.py: ELAB is not set; run it through make elab")
    check = lint if mode == "lint" else elab
    out = ROOT / "build" / mode
    out.mkdir(parents=True, exist_ok=True)
    models = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl/prim/models").glob("*.sv"))
    sources = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").rglob("*.sv"))
    sources = [s for s in sources if s not in models]
    everywhere = modules_in(sources)
    failures, listed = [], set()

    for build, (flist, large) in BUILDS.items():
        files = read_list(flist)
        listed.update(files)
        absent = [f for f in files if not (ROOT / f).is_file()]
        if absent:
            failures.append(f"{build}: {flist} lists missing files: {', '.join(absent)}")
            continue
        bout = out / build
        bout.mkdir(exist_ok=True)
        params = {"LargeBuild": large}
        probe = ["slang", "-Irtl", "--top", TOP, "--quiet", "-G", f"LargeBuild={large}"] + files
        probe += [w for m in models for w in ("-v", m)]
        _, text = run(probe, bout / "modules.log")
        missing = sorted(set(re.findall(r"unknown module '(\w+)'", text)))
        unlisted = [m for m in missing if m in everywhere]
        for m in unlisted:
            failures.append(f"{build}: {m} is written ({everywhere[m]}) but not in {flist}")
        missing = [m for m in missing if m not in everywhere]
        if unlisted:
            continue
        if missing:
            failures.append(f"{build}: {TOP} instantiates modules that no listed file defines: "
                            f"{', '.join(missing)}")
            continue
        problems = check(TOP, files, params, bout, models)
        failures += [f"{build}: {TOP}: {p}" for p in problems]
        print(f"{mode} {build} build: {TOP} {'FAILED' if problems else 'clean'}")
        for module, extra in EXTRA:
            problems = check(module, files, extra, bout, models)
            failures += [f"{build}: {tag_of(module, extra)}: {p}" for p in problems]
            print(f"{mode} {build} build: {tag_of(module, extra)} {'FAILED' if problems else 'clean'}")

    # a source that no list names would never be checked
    for name in sorted(set(sources) - listed):
        failures.append(f"{name} is in no file list")

    for line in failures:
        print(f"{mode.upper()} FAILED: {line}")
    print(f"{mode}: {len(failures)} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
