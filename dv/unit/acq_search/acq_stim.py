"""Stimulus for the acquisition search tests: codes, capture streams and the case file."""
import numpy as np

import acq_model


def gold_2046(phase):
    """a truncated 11-stage Gold code of 2,046 chips, 1 for a chip of -1"""
    def mseq(taps):
        state = [0, 1] * 5 + [0]
        out = []
        for _ in range(2047):
            out.append(state[-1])
            fb = 0
            for t in taps:
                fb ^= state[t - 1]
            state = [fb] + state[:-1]
        return np.array(out, dtype=np.int64)
    g1 = mseq([1, 7, 8, 9, 10, 11])
    g2 = mseq([1, 2, 3, 4, 5, 8, 9, 11])
    return (g1 ^ np.roll(g2, phase))[:2046]


def random_code(rng, chips):
    return rng.integers(0, 2, chips, dtype=np.int64)


def code_words(code):
    words = []
    for w in range((len(code) + 31) // 32):
        value = 0
        for k in range(32):
            n = 32 * w + k
            if n < len(code):
                value |= int(code[n]) << k
        words.append(value)
    return words


def baseband(rng, code, spc, boc, length, code_phase, doppler_hz, chip_rate, carrier_hz,
             amplitude, noise_sigma):
    """complex samples at spc samples per chip: a code of the given phase (in samples at the
    snapshot start), carrier Doppler and the matching code Doppler, plus complex noise"""
    fs = chip_rate * spc
    n = np.arange(length)
    code_rate = chip_rate * (1 + doppler_hz / carrier_hz)
    # chip position of every sample, the epoch at code_phase samples
    chips = (n - code_phase) * code_rate / fs
    index = np.floor(chips).astype(np.int64) % len(code)
    value = 1 - 2 * code[index]
    if boc:
        half = np.floor(chips * 2).astype(np.int64) & 1
        value = value * (1 - 2 * half)
    phase = 2 * np.pi * doppler_hz * n / fs + rng.uniform(0, 2 * np.pi)
    signal = amplitude * value * np.exp(1j * phase)
    noise = noise_sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    return signal + noise


def quantize4(x):
    i = np.clip(np.floor(x.real + 0.5), -8, 7).astype(np.int64)
    q = np.clip(np.floor(x.imag + 0.5), -8, 7).astype(np.int64)
    return i, q


def write_case(handle, name, cfg, code, cap_i, cap_q, expect, action=0, action_cycle=0, gap=0):
    words = code_words(code)
    handle.write(f"case {name} {cfg['narrow']} {cfg['boc']} {cfg['spms']} {len(code) - 1} "
                 f"{cfg['noncoh_m1']} {cfg['hyp_first']} {cfg['hyp_count_m1']} {cfg['drift_en']} "
                 f"{cfg['drift']} {len(cap_i)} {len(words)} {action} {action_cycle} {gap}\n")
    for w in words:
        handle.write(f"{w:08x}\n")
    packed = ((np.asarray(cap_i) & 15) << 4) | (np.asarray(cap_q) & 15)
    for start in range(0, len(packed), 32):
        handle.write(" ".join(f"{v:02x}" for v in packed[start:start + 32]) + "\n")
    e = expect
    handle.write(f"{e['peak_mag']} {e['peak_hyp']} {e['peak_bin']} {e['second_mag']} "
                 f"{e['second_hyp']} {e['second_bin']} {e['cell_sum']} {e['cell_count']}\n")
