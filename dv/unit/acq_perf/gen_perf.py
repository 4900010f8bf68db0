#!/usr/bin/env python3
"""Full search of a 2,046-chip code at two samples per chip, 1 ms by 10
noncoherent, on the large build's parameters, with its bit-exact result."""
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "acq_search"))
import acq_model  # noqa: E402
import acq_stim  # noqa: E402
import gen_cases  # noqa: E402


def main():
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)
    cfg, code, cap_i, cap_q = gen_cases.make(rng, 4092, 0, 0, 2046, 9, 0, 4091, amplitude=0.5)
    expect, _ = acq_model.result(cfg, cap_i, cap_q, code, 32)
    print(expect)
    with open("cases.txt", "w") as handle:
        handle.write("1\n")
        acq_stim.write_case(handle, "full_4092_10ms", cfg, code, cap_i, cap_q, expect)


if __name__ == "__main__":
    main()
