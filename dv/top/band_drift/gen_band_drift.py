#!/usr/bin/env python3
"""Writes the band drift case, then its sample files and code table, into the test's build folder.

usage: gen_band_drift.py ROOT SEED [phase]   (phase starts every channel 100 us earlier, for band_phase)
"""

import json
import subprocess
import sys
from pathlib import Path

root = Path(sys.argv[1])
seed = sys.argv[2]
early = len(sys.argv) > 3 and sys.argv[3] == "phase"

# codes of 0.25 and 0.5 ms at 4.092 Mcps, so every channel dumps several times in the run
case = {
    "duration_ms": 2.2,
    "codes": {
        "ca_3": {"family": "ca", "prn": 3},
        "ca_5": {"family": "ca", "prn": 5, "form_a": "galois"},
        "ca_8": {"family": "ca", "prn": 8},
        "ca_9": {"family": "ca", "prn": 9, "form_a": "galois"},
        "e2_a": {"family": "e2", "offset_a": 0, "offset_b": 37},
        "e2_b": {"family": "e2", "offset_a": 0, "offset_b": 411, "form_a": "galois"}
    },
    "bands": {
        "A": {
            "noise_sigma": 18.0,
            "satellites": [
                {"name": "a0", "code": "ca_3", "chip_rate": 4.092e6, "doppler_hz": 1250.0,
                 "code_doppler_ppm": 0.79, "code_phase": 300.25, "cn0_dbhz": 52},
                {"name": "a1", "code": "ca_5", "chip_rate": 4.092e6, "doppler_hz": -2730.0,
                 "code_doppler_ppm": -1.73, "code_phase": 800.6, "cn0_dbhz": 50},
                {"name": "a2", "code": "e2_a", "chip_rate": 4.092e6, "doppler_hz": 3410.0,
                 "code_doppler_ppm": 2.16, "code_phase": 1500.1, "cn0_dbhz": 50}
            ]
        },
        "B": {
            "noise_sigma": 18.0,
            "satellites": [
                {"name": "b0", "code": "ca_8", "chip_rate": 4.092e6, "doppler_hz": -480.0,
                 "code_doppler_ppm": -0.3, "code_phase": 730.9, "cn0_dbhz": 52},
                {"name": "b1", "code": "ca_9", "chip_rate": 4.092e6, "doppler_hz": 2200.0,
                 "code_doppler_ppm": 1.4, "code_phase": 90.7, "cn0_dbhz": 50},
                {"name": "b2", "code": "e2_b", "chip_rate": 4.092e6, "doppler_hz": -4100.0,
                 "code_doppler_ppm": -2.6, "code_phase": 1420.3, "cn0_dbhz": 50}
            ]
        }
    },
    "channels": [
        {"chan": 0, "sat": "a0", "start_us": 120},
        {"chan": 1, "sat": "a1", "start_us": 125},
        {"chan": 14, "sat": "a2", "start_us": 130},
        {"chan": 15, "sat": "a0", "start_us": 135, "tap_off": [200, 100, 0, -100, -200]},
        {"chan": 2, "sat": "b0", "start_us": 122},
        {"chan": 3, "sat": "b1", "start_us": 127},
        {"chan": 16, "sat": "b2", "start_us": 132},
        {"chan": 17, "sat": "b0", "start_us": 137, "tap_off": [200, 100, 0, -100, -200]}
    ]
}

if early:
    for channel in case["channels"]:
        channel["start_us"] -= 100

with open("band_drift.json", "w", encoding="utf-8") as handle:
    json.dump(case, handle, indent=1)
subprocess.run([sys.executable, str(root / "dv/top/gen/csh_siggen.py"), "--case", "band_drift.json",
                "--seed", seed, "--out", "."], check=True)
