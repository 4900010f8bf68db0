#!/usr/bin/env python3
"""Directed cases of the mitigation unit and their expected outputs from mit_model.

usage: gen_cases.py ROOT SEED, run in the test's build folder. Writes
stimulus.txt (valid, I, Q of every round), ops.txt (register and port
operations, one round each, some of them register accesses in a chosen slot of
the next round) and expected.txt (presented sample, AGC word and
lockout flag of every round). The mitigation_cascade test calls main() with the
cascade case, which adds three swaps that load all four notches after the first reset.
"""
import copy
import sys
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mit_model as mm  # noqa: E402

FS = 40.92e6
SIGMA = 8.0
BASE = 0x03000
FIRST_RESET = 30000
SECOND_RESET = 35100
# the 12 dB level step, which must lock out a window within two windows of 1,024 samples
LEVEL_STEP = 24000
# indices of the two swaps after the second reset, counted from the reset
RESET_SWAPS = (60, 155)
# writes and reads in chosen slots, on noise alone after a third reset
THIRD_RESET = 36000
SLOT_ROUNDS = 900
SLOT_SIGMA = 10.0
# more noise after them for the cases of a disarm and of AGC settings written after the update
EXTRA_ROUNDS = 200


def k_word(g_word, freq):
    """Centre coefficient -2 g cos(w0) in Q2.14 for a G word (Q1.15)."""
    g = g_word / 32768.0
    return int(round(-2.0 * g * np.cos(2.0 * np.pi * freq / FS) * 16384.0)) & 0xFFFF


def g_word(bandwidth):
    """G word of SciPy's iirnotch for a notch bandwidth in Hz."""
    beta = np.tan(np.pi * bandwidth / FS)
    return int(round(32768.0 / (1.0 + beta)))


def pulse(x, centre, amplitude, freq, phase):
    width = 3.5e-6 / (2.0 * np.sqrt(2.0 * np.log(2.0))) * FS
    lo, hi = max(0, int(centre - 6 * width)), min(len(x), int(centre + 6 * width) + 1)
    n = np.arange(lo, hi)
    x[lo:hi] += amplitude * np.exp(-0.5 * ((n - centre) / width) ** 2) * np.exp(
        2j * np.pi * (freq * n / FS + phase))


def build(seed, case):
    rng = np.random.default_rng(seed)
    total = 36000
    n = np.arange(total)
    x = SIGMA * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
    noise_amp = SIGMA * np.sqrt(2.0)
    beacons = (-6.45e6, 1.55e6, 8.55e6)

    # pulse pairs of three beacons, with pairs placed across the swap samples
    centres = []
    for b, rate in enumerate((1200, 1000, 800)):
        t = rng.random() / rate * FS
        while t < total:
            amp = noise_amp * rng.uniform(5, 100)
            centres.append((t, amp, beacons[b]))
            t += rng.exponential(1.0 / rate) * FS
    for swap_sample in (2000, 14000, 20500):
        centres.append((swap_sample - mm.LATENCY - 40.0, noise_amp * 100, beacons[0]))
    for t, amp, f in centres:
        phase = rng.random()
        for offset in (0.0, 12e-6 * FS):
            pulse(x, t + offset, amp, f, phase)

    # CW tone for the adapting notch, then a 12 dB level step
    tone = (n >= 6000) & (n < 14000)
    x[tone] += 5 * noise_amp * np.exp(2j * np.pi * (3.1e6 * n[tone] / FS + 0.3))
    x[n >= LEVEL_STEP] *= 10 ** (12 / 20)

    # pulses across the swaps after the second reset, so that notch 0 filters them
    for index in RESET_SWAPS:
        pulse(x, SECOND_RESET + 1 + index - mm.LATENCY, noise_amp * 6, beacons[1], 0.0)

    xi = np.clip(np.round(x.real), -128, 127).astype(int)
    xq = np.clip(np.round(x.imag), -128, 127).astype(int)
    valid = np.ones(total, dtype=int)
    valid[rng.choice(total, 60, replace=False)] = 0
    xi[valid == 0] = 0
    xq[valid == 0] = 0

    # noise alone for the slot cases, every sample valid
    slot_rng = np.random.default_rng(seed + 11)
    noise = SLOT_SIGMA * (slot_rng.standard_normal(SLOT_ROUNDS) +
                          1j * slot_rng.standard_normal(SLOT_ROUNDS))
    xi = np.concatenate([xi, np.clip(np.round(noise.real), -128, 127).astype(int)])
    xq = np.concatenate([xq, np.clip(np.round(noise.imag), -128, 127).astype(int)])
    valid = np.concatenate([valid, np.ones(SLOT_ROUNDS, dtype=int)])
    total += SLOT_ROUNDS
    extra_rng = np.random.default_rng(seed + 12)
    noise = SLOT_SIGMA * (extra_rng.standard_normal(EXTRA_ROUNDS) +
                          1j * extra_rng.standard_normal(EXTRA_ROUNDS))
    xi = np.concatenate([xi, np.clip(np.round(noise.real), -128, 127).astype(int)])
    xq = np.concatenate([xq, np.clip(np.round(noise.imag), -128, 127).astype(int)])
    valid = np.concatenate([valid, np.ones(EXTRA_ROUNDS, dtype=int)])
    total += EXTRA_ROUNDS

    g200 = g_word(200e3)
    g500 = g_word(500e3)
    ops = {}

    def op(r, *fields):
        while r in ops:
            r += 1
        ops[r] = fields

    def wr(r, off, data, err=0):
        op(r, "w", BASE + off, data, err)

    def rd(r, off):
        op(r, "r", BASE + off)

    # bypass with pulses, blanking from sample 2000 by a swap
    op(0, "requant", 5, 9, 14)
    op(1, "agc", 1, 10, 13, 64, 512)
    wr(3, 0x10, 0x08_7F_40)
    wr(4, 0x14, 0x10_10)
    wr(5, 0x40, 0x0001)
    wr(6, 0x08, 2000)
    wr(7, 0x0C, 0)
    wr(8, 0x04, 1)
    wr(9, 0x44, 0x1234, 1)
    rd(10, 0x00)
    rd(1990, 0x00)
    rd(2100, 0x00)
    rd(2101, 0x24)
    rd(2102, 0x1C)
    rd(2103, 0x20)

    # notch mode from sample 8000: notch 0 adapts onto the tone from 600 kHz away
    wr(2200, 0x40, 0x1_1_1_3_0 | 0x2)
    wr(2201, 0x44, k_word(g200, 2.5e6))
    wr(2202, 0x48, g200)
    wr(2203, 0x08, 8000)
    wr(2204, 0x04, 1)
    wr(2205, 0x14, 0x20_08)
    for r in range(8100, 14000, 500):
        rd(r, 0x30)

    # hybrid from sample 14000, with a pulse across it: notch 0 keeps its adapted K
    wr(9000, 0x40, 0xE_F_F_2_3)
    for j, f in enumerate((3.1e6, *beacons)):
        wr(9001 + 2 * j, 0x44 + 8 * j, k_word(g500, f))
        wr(9002 + 2 * j, 0x48 + 8 * j, g500)
    wr(9010, 0x08, 14000)
    wr(9011, 0x04, 1)
    wr(9012, 0x48, 0x4000, 1)
    rd(13990, 0x00)
    rd(14100, 0x00)
    rd(14101, 0x80)
    rd(14102, 0x30)
    rd(14103, 0x34)

    # a swap armed late takes the next sample and sets LATE; back to blank mode
    wr(20000, 0x40, 0x0001)
    wr(20001, 0x08, 20100)
    wr(20499, 0x04, 1)
    rd(20600, 0x00)
    rd(20601, 0x24)
    rd(20602, 0x18)

    # the 12 dB step at 24000 in blank mode, then hybrid from 28000
    for r in range(23900, 27000, 97):
        rd(r, 0x18)
    wr(26000, 0x40, 0xF_F_F_2_3)
    wr(26001, 0x08, 28000)
    wr(26002, 0x04, 1)
    rd(28100, 0x00)

    # the high word of SWAP_INDEX as latched by a read of the low word
    wr(28200, 0x0C, 0x5A5A)
    rd(28201, 0x0C)
    rd(28202, 0x08)
    rd(28203, 0x0C)

    # reset in mid traffic, then blank mode again from a fresh start
    op(FIRST_RESET, "reset")
    op(30001, "requant", 5, 9, 14)
    op(30002, "agc", 1, 10, 13, 64, 512)
    wr(30003, 0x40, 0x0001)
    wr(30004, 0x08, 100)
    wr(30005, 0x04, 1)
    rd(30006, 0x0C)
    rd(30200, 0x00)
    rd(30201, 0x18)
    if case == "cascade":
        cascade_ops(wr, rd, g500, beacons)
    rd(35000, 0x1C)
    rd(35001, 0x20)
    reset_ops(op, wr, rd, g500, beacons)
    slot_ops(op, wr, rd, ops)
    extra_ops(op, wr, rd, ops)
    return total, valid, xi, xq, ops


# DETECT with SHIFT 15, FULL 127 and MULT 0xFF, under which noise is never detected
QUIET = 0x0F_7F_FF


def slot_ops(op, wr, rd, ops):
    """Writes that act, and reads that are taken, in chosen slots of a round.

    A timed operation on line L is requested in cycle c of round L + 1, counted from its slot 0
    (c = -2 and -1 are slots 12 and 13 of round L). A write acts in cycle c + 2 and a read is
    taken in cycle c + 1. Each case names the outcome that the mitigation chapter gives it.
    """
    # a request from slot 12 of round L to slot 7 of round L + 1 ends before the requests of
    # lines L - 1 and L + 1 are made
    def timed(r, kind, off, data, cycle, **check):
        assert r not in ops and -2 <= cycle <= 7, (r, cycle)
        op(r, kind, BASE + off, data, 0, cycle, check)

    start = THIRD_RESET
    # the requantizer thresholds and the AGC settings are ports of the unit, kept by a reset
    op(start, "reset")
    op(start + 1, "requant", 5, 9, 14)
    op(start + 2, "agc", 0, 10, 13, 64, 512)
    wr(start + 3, 0x14, 0x00_00)
    wr(start + 4, 0x10, QUIET)
    # blank mode from index 10, so that the detections below are blanked too
    wr(start + 5, 0x40, 0x0001)
    wr(start + 6, 0x08, 10)
    wr(start + 7, 0x04, 1)

    # FULL 1 acting in slot 1 reaches detections from the next round on (6 detections), as
    # MULT 1 does; the restoring write acts in slot 7, after the detection of its round
    a = start + 100
    timed(a, "ws", 0x10, 0x0F_01_FF, -1, pulses=(6, a + 60))
    timed(a + 6, "ws", 0x10, QUIET, 5)
    # PULSES counts a delayed sample from slot 5 of the round that reads it from the line
    timed(a + 34, "rs", 0x1C, None, 3, edge="last")
    timed(a + 36, "rs", 0x1C, None, 4, edge="first")
    # BLANKED counts a presented sample from slot 0 of the round that presents it
    timed(a + 38, "rs", 0x20, None, -2, edge="last")
    timed(a + 40, "rs", 0x20, None, -1, edge="first")
    rd(a + 60, 0x1C)
    rd(a + 61, 0x20)

    # FULL 1 acting in slot 0 reaches the detection of its own round with MULT (7 detections)
    b = start + 150
    timed(b, "ws", 0x10, 0x0F_01_FF, -2, pulses=(7, b + 60))
    timed(b + 6, "ws", 0x10, QUIET, 5)
    rd(b + 60, 0x1C)

    # the reference: MULT 1 acting in slot 1
    c = start + 220
    timed(c, "ws", 0x10, 0x0F_7F_01, -1, pulses=(6, c + 60))
    timed(c + 6, "ws", 0x10, QUIET, 5)
    rd(c + 60, 0x1C)

    # GUARD.PRE 3 acting in slot 2 flags the delayed sample of that round from the one detection
    # three samples later; acting in slot 3 it misses it, and flags nothing
    for base, cycle, pulses in ((start + 290, 0, 1), (start + 350, 1, 0)):
        timed(base, "ws", 0x10, 0x0F_01_FF, -2)
        timed(base + 1, "ws", 0x10, QUIET, -2)
        timed(base + 29, "ws", 0x14, 0x00_03, cycle, pulses=(pulses, base + 50))
        wr(base + 45, 0x14, 0x00_00)
        rd(base + 50, 0x1C)

    # SHIFT 1, so that the floor follows the noise; FLOOR writes acting in slots 4 and 5 have the
    # update of their round formed from the written value, and one acting in slot 6 wins over it
    wr(start + 410, 0x10, 0x01_7F_FF)
    for base, cycle, rule in ((start + 430, 3, "update"), (start + 440, 2, "update"),
                              (start + 450, 4, "written")):
        timed(base, "ws", 0x18, 0xF000, cycle, floor=rule)
        rd(base + 1, 0x18)
    # the floor update shows from slot 6
    timed(start + 460, "rs", 0x18, None, 4, edge="last")
    timed(start + 462, "rs", 0x18, None, 5, edge="first")
    # SHIFT 4 acting in slot 4 applies to the update of its round, and in slot 5 to the next
    for base, cycle, rule in ((start + 470, 2, 4), (start + 480, 3, 1)):
        timed(base, "ws", 0x10, 0x04_7F_FF, cycle, shift=rule)
        rd(base + 1, 0x18)
        wr(base + 2, 0x10, 0x01_7F_FF)

    # SWAPS counts a swap from slot 7 of the round of its flip: the swap from index 10 flips in
    # the round of line start + 10, and a second one from index 560 in that of line start + 560
    timed(start + 9, "rs", 0x24, None, 5, edge="last")
    wr(start + 540, 0x40, 0x0001)
    wr(start + 541, 0x08, 560)
    wr(start + 542, 0x04, 1)
    timed(start + 559, "rs", 0x24, None, 6, edge="first")
    rd(start + 570, 0x24)

    # The AGC loop with windows of 8 samples, every delayed sample valid, so that a window closes
    # in every eighth round from the restart. A word write acting in slot 9 of a closing round
    # has the update added, and one acting in slot 10 wins. A settings write acting in slot 4
    # restarts the window before the round's sample joins, one acting in slot 5 drops the
    # sample and the update, and one acting in slot 6 comes after the update. Each is checked
    # against the same write one slot off, which must change the AGC words that follow.
    fast = (1, 3, 40, 255, 512)
    p = start + 600
    op(p, "agc", *fast)
    for line, kind, payload, slot, other in ((p + 23, "agcw", 0x30, 9, 10),
                                             (p + 39, "agcw", 0x10, 10, 9),
                                             (p + 55, "agcs", fast, 4, 5),
                                             (p + 70, "agcs", fast, 5, 6),
                                             (p + 86, "agcs", fast, 6, 5)):
        assert line not in ops
        ops[line] = (kind, payload, slot, {"other": other})
    op(p + 120, "agc", 0, 10, 13, 64, 512)

    # Lockout seeds: windows of 8 samples with LOCKOUT 0, and FULL 1 for 24 detections, so that
    # the windows closing 48, 56, 64 and 72 rounds after the restart lock out. A seed shows from
    # slot 7 of its round, and a FLOOR write acting in slot 7 wins over it.
    q = start + 740
    op(q, "agc", 0, 3, 40, 255, 0)
    timed(q + 10, "ws", 0x10, 0x01_01_FF, -2)
    timed(q + 34, "ws", 0x10, 0x01_7F_FF, -2)
    timed(q + 47, "rs", 0x18, None, 5, edge="last")
    timed(q + 55, "rs", 0x18, None, 6, edge="first")
    timed(q + 63, "ws", 0x18, 0x1234, 5, floor="written", lockout=True)
    rd(q + 64, 0x18)
    op(q + 100, "agc", 0, 10, 13, 64, 512)


def extra_ops(op, wr, rd, ops):
    """A disarm in the round that decides a swap, and AGC settings written after an update.

    Round index k after the third reset runs on line THIRD_RESET + 1 + k, and a swap for
    index k + 2 is decided in slot 2 of round k.
    """
    def timed(r, off, data, cycle, **check):
        assert r not in ops and -2 <= cycle <= 7, (r, cycle)
        op(r, "ws", BASE + off, data, 0, cycle, check)

    start = THIRD_RESET + SLOT_ROUNDS
    # A disarm requested in slot 0 acts in slot 2, before the decision, and the swap is not
    # made. One requested in slot 1 is carried out in slot 2, the decision's own cycle, and acts
    # in slot 3, so the swap is made and ARM stays set up to the flip in slot 6 of the next
    # round: STATUS shows it armed and a standby write is refused in between.
    for first, cycle, swapped, after in ((start, 0, 0, "status"), (start + 20, 1, 1, "status"),
                                         (start + 40, 1, 1, "standby")):
        decided = first + 10
        wr(first, 0x08, decided - THIRD_RESET - 1 + 2)
        wr(first + 1, 0x04, 1)
        timed(decided - 1, 0x04, 0, cycle, swapped=swapped)
        if after == "status":
            rd(decided, 0x00)
        else:
            wr(decided, 0x44, 0x1234, swapped)
        rd(decided + 1, 0x00)
        rd(decided + 2, 0x24)

    # Settings writes acting in slots 7, 8 and 9 of a round that closes a window come after the
    # update, which keeps the gain of its window, and the next window runs on the written gain.
    # Each is checked against the same write acting in slot 5, which drops the update, and
    # against an update made with the written gain.
    p = start + 70
    op(p, "agc", 1, 3, 40, 255, 512)
    for line, gain, slot in ((p + 23, 100, 7), (p + 39, 200, 8), (p + 55, 255, 9)):
        assert line not in ops
        ops[line] = ("agcs", (1, 3, 40, gain, 512), slot, {"other": 5, "gain": gain})
    op(p + 80, "agc", 0, 10, 13, 64, 512)


def reset_ops(op, wr, rd, g500, beacons):
    """A reset in the round of a swap decision, then two hybrid swaps soon after it."""
    # round indices restart at 0 in the round after a reset
    decided = SECOND_RESET - (FIRST_RESET + 1) + 2
    wr(35010, 0x40, 0xF_F_F_4_2)
    for j, f in enumerate((3.0e6, *beacons)):
        wr(35011 + 2 * j, 0x44 + 8 * j, k_word(g500, f))
        wr(35012 + 2 * j, 0x48 + 8 * j, g500)
    wr(35020, 0x08, decided)
    wr(35021, 0x04, 1)
    op(SECOND_RESET, "reset")

    # the first swap after it: hybrid mode, notch 0 adapting and every LOAD bit set. FULL is
    # above any component, so the pulses are notched rather than blanked.
    start = SECOND_RESET + 1
    first, second = RESET_SWAPS
    op(start, "requant", 5, 9, 14)
    op(start + 1, "agc", 1, 10, 13, 64, 512)
    wr(start + 2, 0x10, 0x08_FF_40)
    wr(start + 3, 0x40, 0xF_1_1_3_3)
    wr(start + 4, 0x44, 0x8412)
    wr(start + 5, 0x48, 32272)
    wr(start + 6, 0x08, first)
    wr(start + 7, 0x04, 1)
    rd(start + first - 3, 0x00)
    rd(start + first + 2, 0x30)
    rd(start + first + 3, 0x00)

    # the same bank with a new K: notch 0 now runs enabled, so it steps on the swap sample
    # and a second load in the next round would lose that step
    wr(start + first + 10, 0x40, 0xF_1_1_3_3)
    wr(start + first + 11, 0x44, 0x8300)
    wr(start + first + 12, 0x48, 32272)
    wr(start + first + 13, 0x08, second)
    wr(start + first + 14, 0x04, 1)
    rd(start + second + 2, 0x30)
    rd(start + second + 3, 0x00)
    rd(start + second + 4, 0x24)
    rd(start + second + 5, 0x30)


def cascade_ops(wr, rd, g500, beacons):
    """All four notches in notch mode from index 2000 after the reset, then new K for all four."""
    wr(30300, 0x40, 0xF_0_F_4_2)
    for j, f in enumerate((3.1e6, *beacons)):
        wr(30301 + 2 * j, 0x44 + 8 * j, k_word(g500, f))
        wr(30302 + 2 * j, 0x48 + 8 * j, g500)
    wr(30310, 0x08, 2000)
    wr(30311, 0x04, 1)

    # the notches are running, so a stale K on the first item of index 4000 shows
    wr(32100, 0x40, 0xF_0_F_4_2)
    for j, f in enumerate((4.0e6, -2.0e6, 6.0e6, -9.0e6)):
        wr(32101 + 2 * j, 0x44 + 8 * j, k_word(g500, f))
        wr(32102 + 2 * j, 0x48 + 8 * j, g500)
    wr(32110, 0x08, 4000)
    wr(32111, 0x04, 1)
    rd(34100, 0x00)
    rd(34101, 0x24)
    rd(34102, 0x30)

    # the same with adaptation on: every notch steps on the swap sample itself (checked below),
    # and that step must survive into the next sample
    wr(34200, 0x40, 0xF_F_F_3_2)
    for j, f in enumerate((3.0e6, -6.4e6, 1.6e6, 8.5e6)):
        wr(34201 + 2 * j, 0x44 + 8 * j, k_word(g500, f))
        wr(34202 + 2 * j, 0x48 + 8 * j, g500)
    wr(34210, 0x08, 4603)
    wr(34211, 0x04, 1)
    for j in range(4):
        rd(34606 + j, 0x30 + 4 * j)


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def envelope(r, xi, xq):
    return abs(int(xi[r])) + abs(int(xq[r]))


def timed_round(model, r, xi, xq, ops, before):
    """Checks of the timed operation of line r - 1 against the rules, after round r.

    before holds the floor and the slot values of the round before. Returns the value of a read.
    """
    fields = ops[r - 1]
    kind, addr, data, _, cycle, check = fields
    value = None
    if kind == "rs":
        slot = cycle + 1
        values = [before["slots"][13]] + list(model.slot_values)
        index = mm.COUNTERS.index(addr & 0x7FF)
        seen = values[slot + 1][index]
        other = values[slot + 2][index] if check["edge"] == "last" else values[slot][index]
        if seen == other:
            sys.exit(f"line {r - 1}: a read taken in slot {slot} does not tell the count's cycle")
        value = seen
    e_m = envelope(r - mm.DELAY, xi, xq)
    if "floor" in check:
        written, shift, old = data, model.floor_shift, before["floor"]
        step = lambda f: (f + ((((e_m << 7) - f)) >> shift)) & 0xFFFF  # noqa: E731
        expected = step(written) if check["floor"] == "update" else written
        if model.floor != expected:
            sys.exit(f"line {r - 1}: model floor {model.floor:#x}, rule {expected:#x}")
        stale = (written + (((e_m << 7) - old) >> shift)) & 0xFFFF
        if cycle == 3 and stale == expected:
            sys.exit(f"line {r - 1}: the step of the old floor gives the same floor")
    if "shift" in check:
        old = before["floor"]
        diff = (e_m << 7) - old
        expected = (old + (diff >> check["shift"])) & 0xFFFF
        if model.floor != expected or (diff >> 1) == (diff >> 4):
            sys.exit(f"line {r - 1}: model floor {model.floor:#x}, rule {expected:#x}, "
                     f"difference {diff}")
    return value


AGC_CHECK_ROUNDS = 12


def agc_round(model, r, ops, valid, xi, xq, word_checks):
    """The timed AGC write of line r - 1 for round r, and the words of the same write one slot off.

    The write must meet a round that closes a window, and no other operation the rounds in which
    the two are compared.
    """
    fields = ops.get(r - 1)
    if fields is None or fields[0] not in ("agcw", "agcs"):
        return []
    kind, payload, slot, check = fields
    name = "word" if kind == "agcw" else "agc"
    if model.agc.pos != (1 << model.agc.window) - 1:
        sys.exit(f"line {r - 1}: the AGC write does not meet the end of a window")
    assert not any(line in ops for line in range(r, r + AGC_CHECK_ROUNDS)), r
    alternatives = [copy.deepcopy(model)]
    if "gain" in check:
        # the update of the closing window made with the written gain instead of its own
        alternatives.append(copy.deepcopy(model))
        alternatives[-1].agc.gain = check["gain"]
    runs = []
    for n, other in enumerate(alternatives):
        words = []
        for k in range(r, r + AGC_CHECK_ROUNDS):
            at = check["other"] if n == 0 else slot
            moved = [(at, name, payload)] if k == r else []
            words.append(other.round(bool(valid[k]), int(xi[k]), int(xq[k]), (), moved)[1])
        runs.append(words)
    word_checks[r + AGC_CHECK_ROUNDS - 1] = runs
    return [(slot, name, payload)]


def run_model(total, valid, xi, xq, ops):
    model = mm.Model()
    lines = []
    pulse_checks = {}
    # the adapting notch: K within 128 of the ideal value within 1,024 samples of the swap,
    # then within 256 while the tone lasts (the testbench reads K from the unit meanwhile)
    ideal = signed16(k_word(g_word(200e3), 3.1e6))
    converged = None
    worst = 0
    swap_steps = []
    words = []
    word_checks = {}
    for r in range(total):
        timed = ops.get(r - 1)
        timed = timed if timed is not None and timed[0] in ("ws", "rs") else None
        before = {"floor": model.floor, "slots": model.slot_values}
        writes = [(timed[4] + 2, timed[1], timed[2])] if timed and timed[0] == "ws" else []
        agc = agc_round(model, r, ops, valid, xi, xq, word_checks)
        swap_other = None
        if writes and (writes[0][1] & 0x7FF) == 0x04:
            # the same SWAP write a slot off must give the other outcome
            moved = writes[0][0] + (1 if writes[0][0] <= 2 else -1)
            swap_other = copy.deepcopy(model).round(bool(valid[r]), int(xi[r]), int(xq[r]),
                                                    [(moved,) + writes[0][1:]])[3]
        if timed and timed[0] == "ws" and timed[5].get("floor") == "written":
            # the same write a slot earlier meets the update or the seed, and must not win
            earlier = copy.deepcopy(model)
            earlier.round(bool(valid[r]), int(xi[r]), int(xq[r]), [(timed[4] + 1,) + timed[1:3]])
            if earlier.floor == timed[2]:
                sys.exit(f"line {r - 1}: the FLOOR write a slot earlier also leaves it written")
        out, word, lockout, swapped = model.round(bool(valid[r]), int(xi[r]), int(xq[r]), writes,
                                                  agc)
        if timed and timed[0] == "ws" and timed[5].get("lockout") and not lockout:
            sys.exit(f"line {r - 1}: the FLOOR write meets no lockout seed")
        if swap_other is not None:
            if swapped != timed[5]["swapped"] or swap_other == swapped:
                sys.exit(f"line {r - 1}: SWAP write makes swap {swapped}, rule "
                         f"{timed[5]['swapped']}, a slot off {swap_other}")
        words.append(word)
        if r in word_checks:
            for other in word_checks.pop(r):
                if words[-len(other):] == other:
                    sys.exit(f"round {r}: the AGC write one slot off, or the update with the "
                             f"written gain, gives the same words")
        if timed:
            value = timed_round(model, r, xi, xq, ops, before)
            if value is not None:
                ops[r - 1] = timed[:2] + (value,) + timed[3:]
        if r in pulse_checks:
            count, first = pulse_checks.pop(r)
            if model.pulses - first != count:
                sys.exit(f"round {r}: {model.pulses - first} pulses counted, "
                         f"the rule gives {count}")
        if swapped:
            swap_steps.append((r, [a - b for a, b in zip(model.k_after[0], model.k_before[0])]))
        if 8000 <= r + 2 < 14000 - mm.LATENCY:
            error = abs(model.live.k[0] - ideal)
            if converged is None and error <= 128:
                converged = r + 2
            if converged is not None:
                worst = max(worst, error)
        fields = ops.get(r)
        skip_word = 0
        if fields is not None:
            kind = fields[0]
            if kind == "w":
                err = model.write(fields[1], fields[2])
                assert err == fields[3], (r, fields, err)
            elif kind == "r":
                value, err = model.read(fields[1])
                ops[r] = ("r", fields[1], value, err)
            elif kind == "requant":
                model.thresholds = tuple(fields[1:4])
            elif kind == "agc":
                agc = model.agc
                agc.loop, agc.window, agc.target, agc.gain, agc.limit = fields[1:6]
                agc.restart()
            elif kind == "reset":
                model.reset()
                skip_word = 1
            elif kind == "ws" and "pulses" in fields[5]:
                count, until = fields[5]["pulses"]
                pulse_checks[until] = (count, model.pulses)
        lines.append(f"{out:02x} {word:02x} {int(lockout)} {skip_word}")
    if converged is None or converged - 8000 > 1024 or worst > 256:
        sys.exit(f"notch did not converge as specified: at {converged}, worst error {worst}")
    print(f"notch 0 within 128 of K {ideal} after {converged - 8000} samples, "
          f"then within {worst}")
    return lines, model, swap_steps


def check_against_scipy(seed):
    """The model's notch against SciPy's iirnotch filtering the same samples."""
    rng = np.random.default_rng(seed + 7)
    count = 6000
    raw_i = np.clip(np.round(rng.normal(0, 20, count)), -128, 127).astype(int)
    raw_q = np.clip(np.round(rng.normal(0, 20, count)), -128, 127).astype(int)
    freq = 4.0e6
    b, a = signal.iirnotch(freq, freq / 500e3, fs=FS)
    model = mm.Model()
    bank = model.standby()
    bank.mode, bank.en, bank.adapt, bank.load = mm.MODE_NOTCH, 0x2, 0, 0xF
    bank.g[1] = int(round(b[0] * 32768))
    bank.k[1] = int(round(b[1] * 16384))
    model.arm(0)
    out = []
    for r in range(count + mm.DELAY):
        v = r < count
        model.round(v, int(raw_i[r]) if v else 0, int(raw_q[r]) if v else 0)
        if r >= mm.DELAY:
            out.append(model.state[1][0][2] / 32.0)
    out = np.array(out[100:])
    ref = signal.lfilter(b, a, raw_i.astype(float))[100:]
    error = np.sqrt(np.mean((out - ref) ** 2)) / np.sqrt(np.mean(ref ** 2))
    if error > 0.01:
        sys.exit(f"notch differs from iirnotch by {error:.4f} of its output")
    print(f"notch against iirnotch at {freq / 1e6} MHz: relative error {error:.5f}")


def main(case="base"):
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    check_against_scipy(seed)
    total, valid, xi, xq, ops = build(seed, case)
    lines, model, swap_steps = run_model(total, valid, xi, xq, ops)
    steps = dict(swap_steps)
    if case == "cascade":
        last = [step for r, step in swap_steps if r < SECOND_RESET][-1]
        if not all(last):
            sys.exit(f"a notch does not step on the last cascade swap sample: {last}")
    lockouts = [r for r, line in enumerate(lines) if line.split()[2] == "1"]
    if not any(LEVEL_STEP <= r < LEVEL_STEP + 2048 for r in lockouts):
        sys.exit(f"the level step locks out no window: lockouts in rounds {lockouts}")
    print(f"lockouts in rounds {lockouts}")
    reset_swap = steps.get(SECOND_RESET + 1 + RESET_SWAPS[1] - 2)
    if reset_swap is None or reset_swap[0] == 0:
        sys.exit(f"notch 0 does not step on the last swap sample: {swap_steps}")
    with open("stimulus.txt", "w") as f:
        for r in range(total):
            f.write(f"{valid[r]} {xi[r] & 0xFF:02x} {xq[r] & 0xFF:02x}\n")
    with open("ops.txt", "w") as f:
        for r in sorted(ops):
            fields = ops[r]
            if fields[0] in ("w", "r"):
                f.write(f"{r} {fields[0]} {fields[1]:05x} {fields[2] & 0xFFFFFFFF:08x} {fields[3]}\n")
            elif fields[0] == "agcw":
                f.write(f"{r} agcw {fields[1]} {fields[2]}\n")
            elif fields[0] == "agcs":
                f.write(f"{r} agcs " + " ".join(str(v) for v in fields[1]) + f" {fields[2]}\n")
            elif fields[0] in ("ws", "rs"):
                f.write(f"{r} {fields[0]} {fields[1]:05x} {fields[2] & 0xFFFFFFFF:08x} {fields[3]} "
                        f"{fields[4]}\n")
            else:
                f.write(f"{r} {fields[0]} " + " ".join(str(v) for v in fields[1:]) + "\n")
    with open("expected.txt", "w") as f:
        f.write("\n".join(lines) + "\n")
    print(f"{total} rounds, {len(ops)} operations, {model.agc.lockouts} lockouts after the reset, "
          f"{model.swaps} swaps after the reset, live K {model.live.k}")


if __name__ == "__main__":
    main()
