#!/usr/bin/env python3
"""Prompt dumps and expected results for the lock and C/N0 unit test.

Every dump is a 1 ms prompt (40,920 samples) whose arms carry Gaussian noise of
50 * sqrt(samples) and, for a C/N0 given in dB-Hz, a signal of amplitude
sqrt(2 * sigma^2 * C/N0 * T) at a carrier phase error and a data sign that
changes with a probability of 1/20 per dump. Each run draws from a stream of
its own, spawned from SEED, so the runs are independent and every simulator
sees the same numbers.

lock_runs.txt holds LOCK_RUNS sequences for the lock flags (windows of 16
dumps, LOCK_COUNT 3, thresholds at their reset values): noise alone, a locked
signal at 45 dB-Hz, the same with a 120 Hz frequency error, locked again, and
noise alone again. After each segment it gives every channel's update records
(C/N0 and lock flags), computed here in exact integer arithmetic from the lock
and C/N0 chapter of the specification.

accuracy.txt holds the accuracy points. For every window it gives the exact
fixed-point C/N0, as above, and the floating-point estimate of the same
formula on the same normalized prompts. The bound between the two follows
from the chapter's logarithm table and the 8.8 rounding and is written in the
file. The floating-point estimator on the raw prompts, and over POPULATION
windows of ideal Gaussian dumps, is given as figures only.
"""
import math
import sys

import numpy as np

CHANNELS = 84
SAMPLES = 40920
SAMPLE_RATE = 40.92e6
NOISE_PER_SAMPLE = 50.0
SIGN_CHANGE = 1.0 / 20.0
SYNC_CHANCE = 0.25

# constants of the lock and C/N0 chapter (C/N0 section) and their definitions
LFS = 1657163
GAIN = 12330
TABLE = [round(65536 * math.log2(1 + (j + 0.5) / 256)) for j in range(256)]
assert LFS == round(65536 * math.log2(SAMPLE_RATE))
assert GAIN == round(2 ** 12 * 10 * math.log10(2))
assert TABLE[0] == 184 and TABLE[255] == 65444

# register values of the lock runs (LOCK_CTRL and the thresholds at reset, window of 16)
LOCK_WINDOW_LOG2 = 4
LOCK_COUNT = 3
CN0_THRESH = 0x1C00
CARR_THRESH = 64
FREQ_THRESH = 64
LOCK_RUNS = 16
# name, windows, C/N0 in dB-Hz (None for noise alone), frequency error in Hz
LOCK_SEGMENTS = [
    ("noise", 4, None, 0.0),
    ("locked", 4, 45.0, 0.0),
    ("offset", 5, 45.0, 120.0),
    ("locked_again", 4, 45.0, 0.0),
    ("noise_again", 12, None, 0.0),
]

# true C/N0, WINDOW_LOG2, windows per channel
ACCURACY_POINTS = [(30, 5, 8), (35, 5, 8), (40, 5, 8), (45, 5, 8), (50, 5, 8), (30, 7, 2)]
POPULATION = 200_000


def msb(x):
    return x.bit_length() - 1


def log_fixed(x):
    e = msb(x)
    return e * 65536 + TABLE[((x << 8) >> e) - 256]


def shift_of(samples):
    return msb(samples) // 2


def normalize(prompt, shift):
    return np.clip(prompt >> shift, -32767, 32767)


def cn0_fixed(si, sq, ns, k):
    if si <= sq:
        return 0
    if sq == 0:
        return 65535
    d = log_fixed(si - sq) - log_fixed(sq) - log_fixed(ns) + (k - 1) * 65536 + LFS
    return min(max((d * GAIN + (1 << 19)) >> 20, 0), 65535)


def cn0_float(si, sq, ns, k):
    """the estimator in floating point, None when the window has no signal above the noise"""
    if si <= sq:
        return None
    if sq == 0:
        return math.inf
    return 10 * math.log10((si - sq) / (2 * sq) / (ns / (2 ** k * SAMPLE_RATE)))


def resolution_bound(largest_db):
    """Largest difference in dB between the 8.8 value and the floating-point estimate of the
    same sums: three logarithms from the table, the scale G and the rounding to 2^-8 dB."""
    worst = 0.0
    for j, value in enumerate(TABLE):
        for edge in (j, j + 1):
            worst = max(worst, abs(value / 65536 - math.log2(1 + edge / 256)))
    log_db = 3 * worst * GAIN / 4096
    gain_db = largest_db * abs(GAIN / 4096 / (10 * math.log10(2)) - 1)
    return log_db + gain_db + 0.5 / 256, worst


def make_dumps(rng, dumps, cn0_db, freq_hz):
    """prompt sums of every channel, shape (CHANNELS, dumps), and the sync flags"""
    sigma = NOISE_PER_SAMPLE * math.sqrt(SAMPLES)
    amp = 0.0 if cn0_db is None else math.sqrt(2 * sigma ** 2 * 10 ** (cn0_db / 10) * SAMPLES / SAMPLE_RATE)
    flips = rng.random((CHANNELS, dumps)) < SIGN_CHANGE
    sign = np.where(np.cumsum(flips, axis=1) % 2 == 1, -1.0, 1.0)
    step = 2 * math.pi * freq_hz * SAMPLES / SAMPLE_RATE
    phase = step * np.arange(1, dumps + 1)[None, :]
    noise_i = rng.standard_normal((CHANNELS, dumps))
    noise_q = rng.standard_normal((CHANNELS, dumps))
    prompt_i = np.rint(sign * amp * np.cos(phase) + sigma * noise_i).astype(np.int64)
    prompt_q = np.rint(sign * amp * np.sin(phase) + sigma * noise_q).astype(np.int64)
    sync = (rng.random((CHANNELS, dumps)) < SYNC_CHANCE).astype(np.int64)
    return prompt_i, prompt_q, sync


def write_rounds(out, rng, prompt_i, prompt_q, sync):
    """one line per dump, channels shuffled within each round"""
    dumps = prompt_i.shape[1]
    order = np.argsort(rng.random((dumps, CHANNELS)), axis=1)
    rounds = np.arange(dumps)[:, None]
    rows = zip(order.ravel().tolist(), prompt_i.T[rounds, order].ravel().tolist(),
               prompt_q.T[rounds, order].ravel().tolist(), sync.T[rounds, order].ravel().tolist())
    out.write("".join(f"{c} {i} {q} {s}\n" for c, i, q, s in rows))


def window_sums(i, q, previous, k):
    """SI, SQ, FC and FD of each window of one channel's used dumps, previous being the last
    used prompt before them or None after a restart"""
    si = (i * i).reshape(-1, 2 ** k).sum(axis=1)
    sq = (q * q).reshape(-1, 2 ** k).sum(axis=1)
    ip = np.concatenate(([0 if previous is None else previous[0]], i[:-1]))
    qp = np.concatenate(([0 if previous is None else previous[1]], q[:-1]))
    dot = ip * i + qp * q
    cross = ip * q - qp * i
    fc = np.where(dot >= 0, cross, -cross).reshape(-1, 2 ** k).sum(axis=1)
    fd = np.abs(dot).reshape(-1, 2 ** k).sum(axis=1)
    return [[int(v) for v in sums] for sums in (si, sq, fc, fd)]


class LockState:
    """counters and flags of one channel after a restart"""

    def __init__(self):
        self.count = [0, 0, 0]
        self.flag = [0, 0, 0]

    def window(self, si, sq, ns, fc, fd, k, sync):
        cn0 = cn0_fixed(si, sq, ns, k)
        code = cn0 >= CN0_THRESH
        carr = code and 256 * (si - sq) >= CARR_THRESH * (si + sq)
        freq = code and fd > 0 and 256 * abs(fc) <= FREQ_THRESH * fd
        for f, passed in enumerate((carr, freq, code)):
            held = min(self.count[f], LOCK_COUNT)
            self.count[f] = min(held + 1, LOCK_COUNT) if passed else max(held - 1, 0)
            if self.count[f] == LOCK_COUNT:
                self.flag[f] = 1
            elif self.count[f] == 0:
                self.flag[f] = 0
        return cn0, sync << 3 | self.flag[2] << 2 | self.flag[1] << 1 | self.flag[0]


def noise_lock_chance(windows, locked):
    """chance that a channel shows code lock after windows of noise alone, from a restart or
    from a held lock (counter at LOCK_COUNT, flag set)"""
    # noise alone passes when SI / SQ reaches ratio, and SI / SQ is F-distributed with K and K
    # degrees of freedom, whose tail is a binomial sum for even K
    ratio = 1 + 2 * 10 ** (CN0_THRESH / 256 / 10) * SAMPLES / SAMPLE_RATE
    half = 2 ** (LOCK_WINDOW_LOG2 - 1)
    x = 1 / (1 + ratio)
    per_window = sum(math.comb(2 * half - 1, j) * x ** j * (1 - x) ** (2 * half - 1 - j)
                     for j in range(half, 2 * half))
    # state: (count, flag)
    chance = {(LOCK_COUNT, 1): 1.0} if locked else {(0, 0): 1.0}
    for _ in range(windows):
        nxt = {}
        for (count, flag), p in chance.items():
            for passed, q in ((True, per_window), (False, 1 - per_window)):
                c = min(count + 1, LOCK_COUNT) if passed else max(count - 1, 0)
                f = 1 if c == LOCK_COUNT else 0 if c == 0 else flag
                nxt[(c, f)] = nxt.get((c, f), 0.0) + p * q
        chance = nxt
    return per_window, sum(p for (c, f), p in chance.items() if f)


def lock_runs(streams):
    shift = shift_of(SAMPLES)
    ns = SAMPLES * 2 ** LOCK_WINDOW_LOG2
    chance_locks = {name: 0 for name, _, cn0, _ in LOCK_SEGMENTS if cn0 is None}
    with open("lock_runs.txt", "w") as out:
        out.write(f"{LOCK_RUNS} {len(LOCK_SEGMENTS)}\n")
        for run, rng in enumerate(streams):
            out.write(f"run {run}\n")
            states = [LockState() for _ in range(CHANNELS)]
            previous = [None] * CHANNELS
            for name, windows, cn0_db, freq_hz in LOCK_SEGMENTS:
                dumps = windows * 2 ** LOCK_WINDOW_LOG2
                prompt_i, prompt_q, sync = make_dumps(rng, dumps, cn0_db, freq_hz)
                out.write(f"segment {name} {dumps}\n")
                write_rounds(out, rng, prompt_i, prompt_q, sync)
                out.write("expect\n")
                for c in range(CHANNELS):
                    i = normalize(prompt_i[c], shift)
                    q = normalize(prompt_q[c], shift)
                    # the previous prompt carries over from the segment before
                    si, sq, fc, fd = window_sums(i, q, previous[c], LOCK_WINDOW_LOG2)
                    previous[c] = (int(i[-1]), int(q[-1]))
                    records = []
                    for w in range(windows):
                        last = (w + 1) * 2 ** LOCK_WINDOW_LOG2 - 1
                        records.append(states[c].window(si[w], sq[w], ns, fc[w], fd[w],
                                                        LOCK_WINDOW_LOG2, int(sync[c, last])))
                    if name in chance_locks and records[-1][1] & 0b0111:
                        chance_locks[name] += 1
                    out.write(f"{c} {windows} " + " ".join(f"{v} {l}" for v, l in records) + "\n")
    for name, windows, cn0, _ in LOCK_SEGMENTS:
        if cn0 is None:
            locked = name != "noise"
            per_window, chance = noise_lock_chance(windows, locked)
            where = "after a lock" if locked else "from a restart"
            print(f"lock runs, {name}: {chance_locks[name]} of {LOCK_RUNS * CHANNELS} channels with a "
                  f"lock flag after {windows} windows of noise {where}; a noise window passes the code "
                  f"detector with p = {per_window:.4f}, so a channel shows code lock with p = {chance:.2e}")


def population(rng, cn0_db, k, group):
    """mean and spread in dB of the floating-point estimator over ideal Gaussian windows, and
    the standard deviation of the spread of groups of windows as large as a point's"""
    windows = POPULATION * 32 // 2 ** k
    s = 10 ** (cn0_db / 10) * SAMPLES / SAMPLE_RATE
    si = ((math.sqrt(2 * s) + rng.standard_normal((windows, 2 ** k))) ** 2).sum(axis=1)
    sq = (rng.standard_normal((windows, 2 ** k)) ** 2).sum(axis=1)
    ratio = (si - sq) / (2 * sq) * SAMPLE_RATE / SAMPLES
    value = np.where(ratio > 1, 10 * np.log10(np.maximum(ratio, 1)), 0.0)
    groups = value[:windows // group * group].reshape(-1, group).std(axis=1)
    return value.mean(), value.std(), windows, groups.std()


def accuracy_points(streams, population_rng):
    shift = shift_of(SAMPLES)
    with open("accuracy.txt", "w") as out:
        out.write(f"{len(ACCURACY_POINTS)}\n")
        for (cn0_db, k, windows), rng in zip(ACCURACY_POINTS, streams):
            dumps = windows * 2 ** k
            ns = SAMPLES * 2 ** k
            prompt_i, prompt_q, sync = make_dumps(rng, dumps, float(cn0_db), 0.0)
            exact, norm, raw = [], [], []
            for c in range(CHANNELS):
                i = normalize(prompt_i[c], shift)
                q = normalize(prompt_q[c], shift)
                si, sq, _, _ = window_sums(i, q, None, k)
                raw_i = prompt_i[c].astype(np.float64).reshape(-1, 2 ** k)
                raw_q = prompt_q[c].astype(np.float64).reshape(-1, 2 ** k)
                raw_si = (raw_i ** 2).sum(axis=1)
                raw_sq = (raw_q ** 2).sum(axis=1)
                exact.append([cn0_fixed(si[w], sq[w], ns, k) for w in range(windows)])
                norm.append([cn0_float(float(si[w]), float(sq[w]), ns, k) for w in range(windows)])
                raw.append([cn0_float(raw_si[w], raw_sq[w], ns, k) for w in range(windows)])
            largest = max(abs(v) for row in norm for v in row if v is not None and math.isfinite(v))
            bound, worst_log = resolution_bound(largest)
            clamped = [[0.0 if v is None else min(max(v, 0.0), 65535 / 256) for v in row] for row in norm]
            flat = np.array(clamped).ravel()
            exact_flat = np.array(exact).ravel() / 256
            raw_flat = np.array([[0.0 if v is None else min(max(v, 0.0), 65535 / 256) for v in row]
                                 for row in raw]).ravel()
            pop_mean, pop_spread, pop_windows, scatter = population(population_rng, float(cn0_db), k,
                                                                    CHANNELS * windows)
            out.write(f"point {cn0_db} {k} {dumps} {round(bound * 1e6)} "
                      f"{round(raw_flat.mean() * 1e6)} {round(raw_flat.std() * 1e6)} "
                      f"{round(pop_mean * 1e6)} {round(pop_spread * 1e6)} {pop_windows}\n")
            write_rounds(out, rng, prompt_i, prompt_q, sync)
            out.write("expect\n")
            for c in range(CHANNELS):
                # a window without signal above the noise is given as -1, the unit must give 0
                values = " ".join(f"{exact[c][w]} {-1 if norm[c][w] is None else round(clamped[c][w] * 1e6)}"
                                  for w in range(windows))
                out.write(f"{c} {windows} {values}\n")
            print(f"accuracy {cn0_db} dB-Hz, window {2 ** k}: floating point on the normalized prompts "
                  f"mean {flat.mean():.3f} spread {flat.std():.3f} dB, on the raw prompts mean "
                  f"{raw_flat.mean():.3f} spread {raw_flat.std():.3f} dB, largest normalized-raw "
                  f"difference {np.abs(flat - raw_flat).max():.4f} dB, largest exact-raw difference "
                  f"{np.abs(exact_flat - raw_flat).max():.4f} dB; over {pop_windows} ideal windows "
                  f"mean {pop_mean:.3f} spread {pop_spread:.3f} dB, spread of {CHANNELS * windows} windows "
                  f"scattering by {scatter:.3f} dB; bound {bound:.4f} dB "
                  f"(logarithm error {worst_log:.5f})")


def main():
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    streams = np.random.SeedSequence(seed).spawn(LOCK_RUNS + len(ACCURACY_POINTS) + 1)
    rngs = [np.random.default_rng(s) for s in streams]
    lock_runs(rngs[:LOCK_RUNS])
    accuracy_points(rngs[LOCK_RUNS:-1], rngs[-1])


if __name__ == "__main__":
    main()
