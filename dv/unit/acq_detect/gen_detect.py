#!/usr/bin/env python3
"""Detection and false-alarm runs of the acquisition search core.

Stream model: complex baseband at 40.92 Msps carrying the 2,046-chip code at
2.046 Mcps with carrier Doppler f (uniform in +/-10 kHz), the matching code
Doppler (f / 763, the B1 carrier to chip-rate ratio) and C/N0 of 39 dB-Hz, plus
complex white noise of 2.5 units per component. Each component is quantized to
3 bits (odd levels -7 .. 7, as the band path delivers), summed over 10 samples
(integrate and dump to 4.092 Msps, two samples per chip), and requantized to
4 bits as (sum + 2) >> 2, saturated to -8 .. 7. Capture starts at a random
code phase, so the code epoch falls at a uniform snapshot sample.

Signal runs: 200 captures of 11 ms, each searched over a 64-phase window that
holds the true code phase at a uniform place, 10 noncoherent ms. Noise runs:
50 captures of noise alone, each searched over 4 disjoint 64-phase windows.
The floating-point reference runs the same search (32 segment partials, a
zero-padded 128-point FFT, |X|^2 summed over 10 ms) in float64 on the same
4-bit samples and applies the same decision.
"""
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "acq_search"))
import acq_model  # noqa: E402
import acq_stim  # noqa: E402

HYP = 32
SPMS = 4092
CHIPS = 2046
NONCOH = 10
WINDOW = 64
THRESHOLD = 52
CN0_DBHZ = 39.0
BAND_RATE = 40.92e6
DECIMATION = 10
SIGMA = 2.5
RATIO = 763.0
SIGNAL_RUNS = 200
NOISE_CAPTURES = 50
NOISE_WINDOWS = 4


def band_stream(rng, code, phase, doppler, with_signal):
    """capture samples: phase is the code epoch in capture samples"""
    length = (NONCOH + 1) * SPMS * DECIMATION
    n = np.arange(length)
    noise = SIGMA * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    x = noise
    if with_signal:
        amplitude = SIGMA * np.sqrt(2 * 10 ** (CN0_DBHZ / 10) / BAND_RATE)
        code_rate = 2.046e6 + doppler / RATIO
        chips = (n - phase * DECIMATION) * code_rate / BAND_RATE
        value = 1 - 2 * code[np.floor(chips).astype(np.int64) % CHIPS]
        carrier = np.exp(1j * (2 * np.pi * doppler * n / BAND_RATE + rng.uniform(0, 2 * np.pi)))
        x = x + amplitude * value * carrier

    def q3(v):
        return np.clip(2 * np.floor(v / 2) + 1, -7, 7).astype(np.int64)

    i = q3(x.real).reshape(-1, DECIMATION).sum(axis=1)
    q = q3(x.imag).reshape(-1, DECIMATION).sum(axis=1)
    i = np.clip((i + 2) >> 2, -8, 7)
    q = np.clip((q + 2) >> 2, -8, 7)
    return i, q


def float_search(cap_i, cap_q, code, first):
    """floating-point reference: returns (peak ratio, peak hyp, peak bin)"""
    rep = acq_model.replica(code, SPMS, 0).astype(np.float64)
    seg = acq_model.segment_len(SPMS)
    x = cap_i.astype(np.float64) + 1j * cap_q.astype(np.float64)
    hyps = (first + np.arange(WINDOW)) % SPMS
    total = np.zeros((WINDOW, 81))
    bins = np.arange(-40, 41) % 128
    for m in range(NONCOH):
        pos = hyps[:, None] + m * SPMS + np.arange(seg * 32)[None, :]
        ok = pos < len(x)
        win = np.where(ok, x[np.clip(pos, 0, len(x) - 1)], 0) * rep[None, :]
        partial = win.reshape(WINDOW, 32, seg).sum(axis=2)
        spec = np.fft.fft(partial, n=128, axis=1)
        total += np.abs(spec[:, bins]) ** 2
    k, b = np.unravel_index(np.argmax(total), total.shape)
    return total.max() / total.mean(), int(hyps[k]), int(b) - 40


def main():
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)
    code = acq_stim.gold_2046(123)
    cases = []
    for run in range(SIGNAL_RUNS):
        phase = int(rng.integers(0, SPMS))
        doppler = float(rng.uniform(-10000, 10000))
        cap_i, cap_q = band_stream(rng, code, phase, doppler, True)
        offset = int(rng.integers(2, WINDOW - 2))
        first = (phase - offset) % SPMS
        cases.append((f"signal_{run}", cap_i, cap_q, first, 1, phase, round(doppler / 250), True))
    for run in range(NOISE_CAPTURES):
        cap_i, cap_q = band_stream(rng, code, 0, 0.0, False)
        base = int(rng.integers(0, SPMS))
        for w in range(NOISE_WINDOWS):
            first = (base + w * 1000) % SPMS
            cases.append((f"noise_{run}_{w}", cap_i, cap_q, first, 0, 0, 0, w == 0))
    float_hits = [0, 0]
    with open("cases.txt", "w") as handle, open("truth.txt", "w") as truth:
        handle.write(f"{len(cases)}\n")
        truth.write(f"{THRESHOLD}\n")
        for name, cap_i, cap_q, first, kind, phase, dbin, fresh in cases:
            cfg = dict(narrow=0, boc=0, spms=SPMS, noncoh_m1=NONCOH - 1, hyp_first=first,
                       hyp_count_m1=WINDOW - 1, drift_en=0, drift=0)
            expect, _ = acq_model.result(cfg, cap_i, cap_q, code, HYP)
            ratio, fhyp, fbin = float_search(cap_i, cap_q, code, first)
            fdet = ratio * 16 >= THRESHOLD
            if kind:
                d = abs(fhyp - phase)
                fdet = fdet and min(d, SPMS - d) <= 2 and abs(fbin - dbin) <= 1
            float_hits[kind] += int(fdet)
            empty = np.zeros(0, dtype=np.int64)
            acq_stim.write_case(handle, name, cfg, code, cap_i if fresh else empty,
                                cap_q if fresh else empty, expect)
            truth.write(f"{kind} {phase} {dbin} {int(fdet)}\n")
    print(f"float reference: {float_hits[1]} of {SIGNAL_RUNS} detected, "
          f"{float_hits[0]} of {NOISE_CAPTURES * NOISE_WINDOWS} false")


if __name__ == "__main__":
    main()
