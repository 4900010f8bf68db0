#!/usr/bin/env python3
"""Cases of the acquisition search unit test: stimulus and bit-exact expected results
from the model, written into the build folder as cases.txt."""
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import acq_model  # noqa: E402
import acq_stim  # noqa: E402

LARGE = (32, 4)
SMALL = (8, 1)


def make(rng, spms, boc, narrow, chips, noncoh_m1, first, count_m1, drift_en=0, drift=0,
         phase=None, doppler=None, carrier=1561.098e6, amplitude=1.2, sigma=2.2, extra=0):
    code = acq_stim.random_code(rng, chips)
    spc = spms // chips
    length = (noncoh_m1 + 2) * spms + extra
    if phase is None:
        phase = (first + rng.integers(0, count_m1 + 1)) % spms
    if doppler is None:
        doppler = rng.uniform(-9500, 9500)
    x = acq_stim.baseband(rng, code, spc, boc, length, phase, doppler, chips * 1000.0,
                          carrier, amplitude, sigma)
    cap_i, cap_q = acq_stim.quantize4(x)
    cfg = dict(narrow=narrow, boc=boc, spms=spms, noncoh_m1=noncoh_m1, hyp_first=first,
               hyp_count_m1=count_m1, drift_en=drift_en, drift=drift)
    return cfg, code, cap_i, cap_q


def cases(build, rng):
    hyp = LARGE[0] if build == "large" else SMALL[0]
    out = []
    # full search of a 1,023-chip code at two samples per chip, one millisecond
    if build == "large":
        out.append(("full_2046_1ms",) + make(rng, 2046, 0, 0, 1023, 0, 0, 2045) + (0, 0, 0))
    # window across the code wrap, 2,046 chips, two milliseconds
    out.append(("wrap_4092_2ms",) + make(rng, 4092, 0, 0, 2046, 1, 4070, 63) + (0, 0, 0))
    # BOC(1,1) at four samples per chip, 20 milliseconds
    n_boc = 19 if build == "large" else 1
    out.append(("boc_4092",) + make(rng, 4092, 1, 0, 1023, n_boc, 1000, 39) + (0, 0, 0))
    # 10,230 chips, narrow samples, drift compensation on, window across the wrap
    drift = 1500 if build == "large" else 700
    out.append(("narrow_drift_20460",) + make(rng, 20460, 0, 1, 10230, 3, 20440, 47,
                                              drift_en=1, drift=drift, amplitude=0.9,
                                              carrier=1176.45e6) + (0, 0, 0))
    # 10.23 Mcps code at the Doppler limit over 20 noncoherent ms, drift compensated
    if build == "large":
        review = make(rng, 20460, 0, 1, 10230, 19, 20000, 63, drift_en=1, drift=-285,
                      doppler=9900.0, phase=20030, amplitude=0.5, carrier=1176.45e6)
        out.append(("drift_20460_20ms",) + review + (0, 0, 0))
    # abort mid-search, then the same search again
    out.append(("abort_2046",) + make(rng, 2046, 0, 0, 1023, 1, 100, 63) + (1, 1500, 0))
    # reset mid-search, capture again, search again
    out.append(("reset_2046",) + make(rng, 2046, 0, 0, 1023, 0, 1900, 63) + (2, 1200, 0))
    # capture at one sample every 28 cycles
    out.append(("slow_capture_2046",) + make(rng, 2046, 0, 0, 1023, 0, 500, 31) + (0, 0, 27))
    # drift span too large for the block, no cells
    out.append(("span_too_large",) + make(rng, 2046, 0, 0, 1023, 1, 0, 15, drift_en=1,
                                          drift=32767) + (0, 0, 0))
    # a capture shorter than the search reads, samples past it read as zero
    out.append(("short_capture",) + make(rng, 2046, 0, 0, 1023, 1, 2000, 40, extra=-3000) +
               (0, 0, 0))
    return out, hyp


def main():
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    # the build comes from the caller, because the generators may run in a cache folder
    build = sys.argv[3] if len(sys.argv) > 3 else "large"
    rng = np.random.default_rng(seed)
    items, hyp = cases(build, rng)
    with open("cases.txt", "w") as handle:
        handle.write(f"{len(items)}\n")
        for name, cfg, code, cap_i, cap_q, action, action_cycle, gap in items:
            expect, _ = acq_model.result(cfg, cap_i, cap_q, code, hyp)
            print(name, expect)
            # the drift case must find the signal where it was placed
            if name == "drift_20460_20ms":
                assert abs(expect["peak_hyp"] - 20030) <= 2 and abs(expect["peak_bin"] - 40) <= 1
                plain = dict(cfg, drift_en=0)
                print("without the drift shift", acq_model.result(plain, cap_i, cap_q, code, hyp)[0])
            acq_stim.write_case(handle, name, cfg, code, cap_i, cap_q, expect, action,
                                action_cycle, gap)


if __name__ == "__main__":
    main()
