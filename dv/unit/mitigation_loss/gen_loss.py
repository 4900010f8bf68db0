#!/usr/bin/env python3
"""Signal, noise and DME/TACAN pulse pairs for the mitigation loss runs.

usage: gen_loss.py ROOT SEED, run in the test's build folder. Writes
loss.txt, one line a sample: I and Q without pulses, I and Q with pulses
(8-bit, hexadecimal) and the signal replica (I and Q times 100, decimal).
Also writes notches.txt, the notch words the testbench programs for the
three beacons, from SciPy's iirnotch design.
"""
import sys

import numpy as np
from scipy import signal

FS = 40.92e6
COUNT = 1_000_000
SIGMA = 8.0
SNR_DB = -20.0
# beacons: offset from the band centre in Hz and pulse pairs a second (3,000 in all)
BEACONS = ((-6.45e6, 1200), (1.55e6, 1000), (8.55e6, 800))
AMPLITUDE = 100.0
NOTCH_BW = 500e3


def main():
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)
    n = np.arange(COUNT)

    # BPSK code at 10.23 Mcps on a slow carrier, 20 dB below the noise in the band
    chips = rng.integers(0, 2, size=int(COUNT * 10.23e6 / FS) + 2) * 2 - 1
    code = chips[(n * 10.23e6 / FS).astype(int)]
    amp = np.sqrt(2 * SIGMA ** 2 * 10 ** (SNR_DB / 10))
    s = amp * code * np.exp(2j * np.pi * (1234.5 * n / FS + 0.1))
    clean = s + SIGMA * (rng.standard_normal(COUNT) + 1j * rng.standard_normal(COUNT))

    # Gaussian pulses of 3.5 us half-amplitude width, pairs 12 us apart, random pair times
    pulsed = clean.copy()
    peak = AMPLITUDE * SIGMA * np.sqrt(2.0)
    width = 3.5e-6 / (2 * np.sqrt(2 * np.log(2))) * FS
    pairs = 0
    for freq, rate in BEACONS:
        # the beacon's own count of pairs for the run, at uniform random times
        for t in np.sort(rng.random(int(round(rate * COUNT / FS)))) * COUNT / FS:
            phase = rng.random()
            for offset in (0.0, 12e-6):
                c = (t + offset) * FS
                lo, hi = max(0, int(c - 6 * width)), min(COUNT, int(c + 6 * width) + 1)
                k = np.arange(lo, hi)
                pulsed[lo:hi] += peak * np.exp(-0.5 * ((k - c) / width) ** 2) * np.exp(
                    2j * np.pi * (freq * k / FS + phase))
            pairs += 1

    def adc(x):
        return (np.clip(np.round(x.real), -128, 127).astype(int) & 0xFF,
                np.clip(np.round(x.imag), -128, 127).astype(int) & 0xFF)

    ci, cq = adc(clean)
    pi, pq = adc(pulsed)
    si = np.round(s.real * 100).astype(int)
    sq = np.round(s.imag * 100).astype(int)
    with open("loss.txt", "w") as f:
        for k in range(COUNT):
            f.write(f"{ci[k]:02x} {cq[k]:02x} {pi[k]:02x} {pq[k]:02x} {si[k]} {sq[k]}\n")

    # notch words from SciPy: b = g [1, -2 cos w0, 1], so G = b0 and K = b1 = a1
    with open("notches.txt", "w") as f:
        for freq, _ in BEACONS:
            b, a = signal.iirnotch(abs(freq), abs(freq) / NOTCH_BW, fs=FS)
            g_word = int(round(b[0] * 32768))
            k_word = int(round(b[1] * 16384)) & 0xFFFF
            assert abs(a[1] - b[1]) < 1e-12
            f.write(f"{k_word:04x} {g_word:04x}\n")
    print(f"{COUNT} samples, {pairs} pulse pairs ({pairs * FS / COUNT:.0f} a second)")


if __name__ == "__main__":
    main()
