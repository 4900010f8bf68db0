#!/usr/bin/env python3
"""Sample files of an acquisition test and the floating-point search of each of its captures.

Runs the sample generator on the case, then the floating-point acquisition on
the samples of every search in the case's "searches" list, and writes
searches.txt for the testbench: one line per search with the capture offset
from the band's first sample, the code id, the noncoherent milliseconds, and
the floating-point epoch lag (rounds from the capture start, fractional) and
Doppler (Hz) of the peak.
"""

import argparse
import json
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", required=True)
    args = parser.parse_args()

    subprocess.run([sys.executable, str(HERE / "csh_siggen.py"), "--case", args.case,
                    "--seed", args.seed, "--out", "."], check=True)
    with open(args.case, encoding="utf-8") as handle:
        case = json.load(handle)
    code_ids = {name: i for i, name in enumerate(sorted(case["codes"]))}

    lines = []
    for k, search in enumerate(case.get("searches", [])):
        band = "ABC".index(search["band"])
        out = f"float_{k}.json"
        command = [sys.executable, str(HERE / "csh_acq_float.py"),
                   "--band", f"band_{band}.bin",
                   "--chips", f"chips_{code_ids[search['code']]}.txt",
                   "--first", str(search["offset"]),
                   "--chip-rate", str(search["chip_rate"]),
                   "--centre", str(search.get("centre_hz", 0.0)),
                   "--noncoherent", str(search["noncoherent"]),
                   "--out", out]
        if search.get("rf_hz"):
            command += ["--rf-hz", str(search["rf_hz"])]
        if search.get("boc"):
            command += ["--boc"]
        subprocess.run(command, check=True)
        with open(out, encoding="utf-8") as handle:
            result = json.load(handle)
        lines.append(f"{search['offset']} {code_ids[search['code']]} {search['noncoherent']} "
                     f"{result['lag_fine']:.6f} {result['doppler_fine_hz']:.6f}")
    with open("searches.txt", "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
