#!/usr/bin/env python3
"""Write the code generator test inputs into the current folder.

usage: gen_codes.py ROOT SEED

Every sequence is built twice, by stepping the registers as the interface
specification describes them and from finite-field arithmetic in galois, and
nothing is written unless the two agree.
"""
import sys
from pathlib import Path

import galois
import numpy as np

GF2 = galois.GF(2)
CHIP_W = 14
MAX_CHIPS = 1 << CHIP_W
TAP_OFF_W = 10

# 20-bit Neuman-Hoffman secondary code of the Compass (BeiDou) B1I signal, bit i on period i
NH20 = [0, 0, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1, 0, 1, 0, 0, 1, 1, 1, 0]

# polynomials from "Towards Navigation Based on 120 Satellites: Analyzing the New
# Signals", chapter 4 (Compass E2 and E6 generators), as sets of exponents
E2_P1 = (11, 10, 9, 8, 7, 1, 0)
E2_P2 = (11, 9, 8, 5, 4, 3, 2, 1, 0)
E6_P1 = (13, 12, 10, 9, 7, 6, 5, 1, 0)
E6_P2 = (13, 4, 3, 1, 0)

# GPS C/A registers, G2 output stages and the first ten chips of PRN 1 to 3 in octal, from the
# code phase assignments of the GPS interface specification IS-GPS-200
GPS_G1 = (10, 3, 0)
GPS_G2 = (10, 9, 8, 6, 3, 2, 0)
GPS_FIRST_CHIPS = {1: (2, 6, 0o1440), 2: (3, 7, 0o1620), 3: (4, 8, 0o1710)}

RATE = 1 << 32


def bits(value, count):
    return [(value >> i) & 1 for i in range(count)]


def stage_taps(poly):
    """Fibonacci taps for a polynomial written by stages: x^k feeds back from stage k, bit k-1."""
    return sum(1 << (k - 1) for k in poly if k > 0)


def char_taps(poly):
    """Galois taps for a characteristic polynomial: every term below x^n."""
    n = max(poly)
    return sum(1 << k for k in poly if k < n)


class Reg:
    def __init__(self, n, taps, out_mask, init0, init1=None, galois_form=False):
        self.n = n
        self.taps = taps
        self.out_mask = out_mask
        self.init0 = init0
        self.init1 = init0 if init1 is None else init1
        self.galois = galois_form

    @staticmethod
    def off():
        return Reg(1, 0, 0, 0)


class Code:
    def __init__(self, name, a, b, length, seg_chip=None, sec=None, boc=False, taps=(0, 0, 0, 0, 0),
                 stray_seg_chip=0, stray_sec=0, memory=False):
        self.name = name
        self.memory = memory
        self.stray_seg_chip = stray_seg_chip
        self.stray_sec = stray_sec
        self.a = a
        self.b = b
        self.length = length
        self.seg_chip = seg_chip
        self.sec = sec
        self.boc = boc
        self.taps = taps


def spec_sequence(code):
    """The registers stepped as the specification text says."""
    def mask(n):
        return (1 << n) - 1

    def step(reg, s):
        n = reg.n
        if reg.galois:
            msb = (s >> (n - 1)) & 1
            s = ((s << 1) ^ (reg.taps if msb else 0)) & mask(n)
        else:
            fb = bin(s & reg.taps).count("1") & 1
            s = ((s << 1) | fb) & mask(n)
        return s

    chips = []
    sa = sb = 0
    for k in range(code.length):
        if k == 0:
            sa, sb = code.a.init0 & mask(code.a.n), code.b.init0 & mask(code.b.n)
        elif code.seg_chip is not None and k == code.seg_chip:
            sa, sb = code.a.init1 & mask(code.a.n), code.b.init1 & mask(code.b.n)
        else:
            sa, sb = step(code.a, sa), step(code.b, sb)
        value = bin(sa & code.a.out_mask).count("1") + bin(sb & code.b.out_mask).count("1")
        chips.append(value & 1)
    return np.array(chips, dtype=np.uint8)


def field_register(reg, init, count):
    """Output of one register over `count` chips, from galois."""
    if reg.out_mask == 0:
        return np.zeros(count, dtype=np.uint8)
    n = reg.n
    stages = [b for b in range(n) if (reg.out_mask >> b) & 1]
    if reg.galois:
        poly = galois.Poly.Degrees([n] + [b for b in range(n) if (reg.taps >> b) & 1], field=GF2)
        field = galois.GF(2**n, irreducible_poly=poly)
        states = field(init & ((1 << n) - 1)) * field(2) ** np.arange(count)
        states = np.array(states, dtype=np.int64)
        out = np.zeros(count, dtype=np.uint8)
        for b in stages:
            out ^= ((states >> b) & 1).astype(np.uint8)
        return out
    # stage b of a Fibonacci register holds the output of n-1-b chips later
    feedback = galois.Poly.Degrees([0] + [b + 1 for b in range(n) if (reg.taps >> b) & 1], field=GF2)
    lfsr = galois.FLFSR(feedback, state=GF2(bits(init, n)))
    stream = np.array(lfsr.step(count + n), dtype=np.uint8)
    out = np.zeros(count, dtype=np.uint8)
    for b in stages:
        out ^= stream[n - 1 - b:n - 1 - b + count]
    return out


def field_sequence(code):
    seg = code.length if code.seg_chip is None else code.seg_chip
    head = field_register(code.a, code.a.init0, seg) ^ field_register(code.b, code.b.init0, seg)
    if seg == code.length:
        return head
    tail_len = code.length - seg
    tail = field_register(code.a, code.a.init1, tail_len) ^ field_register(code.b, code.b.init1, tail_len)
    return np.concatenate([head, tail])


def reg_poly(reg):
    """Characteristic polynomial that the programmed taps give the register."""
    n = reg.n
    if reg.galois:
        return galois.Poly.Degrees([n] + [b for b in range(n) if (reg.taps >> b) & 1], field=GF2)
    return galois.Poly.Degrees([n] + [n - 1 - b for b in range(n) if (reg.taps >> b) & 1], field=GF2)


def twos(value, width):
    return value & ((1 << width) - 1)


def config_line(index, code):
    fields = [str(index)]
    for reg in (code.a, code.b):
        fields += [f"{int(reg.galois):x}", f"{reg.n - 1:x}", f"{reg.taps:x}", f"{reg.out_mask:x}",
                   f"{reg.init0:x}", f"{reg.init1:x}"]
    sec = code.sec or []
    sec_value = sum(bit << i for i, bit in enumerate(sec)) | (code.stray_sec << len(sec))
    fields += [f"{code.length - 1:x}", f"{int(code.seg_chip is not None):x}",
               f"{code.stray_seg_chip if code.seg_chip is None else code.seg_chip:x}",
               f"{int(bool(sec)):x}", f"{max(len(sec), 1) - 1:x}", f"{sec_value:x}", f"{int(code.boc):x}"]
    fields += [f"{twos(t, TAP_OFF_W):x}" for t in code.taps]
    fields += [f"{int(code.memory):x}"]
    return " ".join(fields)


def freq(chips_per_sample):
    return int(round(chips_per_sample * RATE)) & (RATE - 1)


def main():
    root = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).resolve().parents[3]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)
    out = Path.cwd()

    e2_init = 0b01010101010
    wide = (-128, -64, 0, 64, 128)
    chip = (-256, -128, 0, 128, 256)

    def e2(prn_stages, init_b=e2_init, **kw):
        mask = sum(1 << (s - 1) for s in prn_stages)
        return Code(kw.pop("name"), Reg(11, stage_taps(E2_P1), 1 << 10, e2_init),
                    Reg(11, stage_taps(E2_P2), mask, init_b), 2046, **kw)

    def e6(init_a, init_b, flip_a, flip_b, **kw):
        return Code(kw.pop("name"),
                    Reg(13, stage_taps(E6_P1), 1 << 12, init_a, init_a ^ flip_a),
                    Reg(13, stage_taps(E6_P2), 1 << 12, init_b, init_b ^ flip_b),
                    10230, seg_chip=8190, **kw)

    def gps(prn, **kw):
        s1, s2, _ = GPS_FIRST_CHIPS[prn]
        return Code(kw.pop("name"), Reg(10, stage_taps(GPS_G1), 1 << 9, 0x3FF),
                    Reg(10, stage_taps(GPS_G2), (1 << (s1 - 1)) | (1 << (s2 - 1)), 0x3FF), 1023, **kw)

    def random_sec(count):
        return [int(v) for v in rng.integers(0, 2, count)]

    wide25 = galois.primitive_poly(2, 25, method="max")
    wide25_taps = sum(1 << int(k) for k in wide25.nonzero_degrees if k < 25)

    codes = {
        "e2_prn1": e2((1, 3), name="e2_prn1", sec=NH20, taps=wide),
        "e6_a": e6(0x0AB5, 0x1C3A, 1 << 4, 0, name="e6_a", sec=NH20, taps=(-256, -128, 0, 128, 256)),
        # seg_chip is ignored while seg_en is clear
        "gps_prn1": gps(1, name="gps_prn1", taps=chip, stray_seg_chip=500),
        "gps_prn2_nh": gps(2, name="gps_prn2_nh", sec=NH20, taps=(-200, -100, 0, 100, 200)),
        "e2_boc": e2((1, 4), name="e2_boc", boc=True, taps=(-64, -32, 0, 32, 64)),
        "e2_segwrap": Code("e2_segwrap", Reg(11, stage_taps(E2_P1), 1 << 10, e2_init, 0x155),
                           Reg(11, stage_taps(E2_P2), 0b10001, e2_init, 0x4F1), 2046, seg_chip=2045,
                           sec=NH20, taps=wide),
        "e2_prn3": e2((1, 5), name="e2_prn3", sec=NH20, taps=wide),
        "e2_prn3_binit": e2((1, 5), init_b=0x5C3, name="e2_prn3_binit", sec=NH20, taps=wide),
        "e2_prn3_spaced": e2((1, 5), name="e2_prn3_spaced", sec=NH20, boc=True,
                             taps=(-240, -120, 8, 120, 240)),
        "e6_b": e6(0x1234, 0x0F0F, 1 << 7, 1 << 2, name="e6_b", taps=wide),
        "e6_b_seginit": Code("e6_b_seginit", Reg(13, stage_taps(E6_P1), 1 << 12, 0x1234, 0x1B34),
                             Reg(13, stage_taps(E6_P2), 1 << 12, 0x0F0F, 0x0A0B), 10230, seg_chip=8190,
                             taps=wide),
        "galois13": Code("galois13", Reg(13, char_taps(E6_P2), 1 << 12, 0x0001, galois_form=True),
                         Reg.off(), 8191, taps=(-96, -48, 0, 48, 96)),
        "fib11": Code("fib11", Reg(11, stage_taps(E2_P1), 1 << 10, 0x4B1), Reg.off(), 2047,
                      taps=(-160, -80, 0, 80, 160)),
        "wide25": Code("wide25", Reg(25, stage_taps((25, 3, 0)), 1 << 24, 0x1ABCDEF),
                       Reg(25, wide25_taps, (1 << 24) | (1 << 7), 0x0123457, galois_form=True),
                       MAX_CHIPS, sec=[0] + random_sec(127), taps=(-230, -115, 0, 115, 230)),
        # bits at and above the register length must have no effect
        "restart_x": Code("restart_x", Reg(11, stage_taps(E2_P1) | (1 << 15), (1 << 10) | (1 << 20),
                                           e2_init | (1 << 13)),
                          Reg(11, stage_taps(E2_P2) | (1 << 24), 0b100010 | (1 << 11), e2_init | (1 << 24)),
                          2046, sec=NH20, taps=wide),
        "restart_y": gps(3, name="restart_y", sec=random_sec(20), taps=chip),
        "clamp_boc": gps(3, name="clamp_boc", boc=True, taps=(-512, -300, 0, 300, 511)),
        "clamp_plain": gps(1, name="clamp_plain", taps=(-400, -257, 0, 257, 400)),
        "short_seg1": Code("short_seg1", Reg(5, stage_taps((5, 2, 0)), 1 << 4, 0x13, 0x0E),
                           Reg(4, stage_taps((4, 1, 0)), 1 << 1, 0x9, 0x6), 20, seg_chip=1,
                           sec=random_sec(128), taps=(-255, -129, 0, 129, 255)),
        "gps_prn2_after": gps(2, name="gps_prn2_after", taps=(-256, -1, 0, 1, 256)),
        # bits of sec_code past the secondary length are never used
        "short_sec5": Code("short_sec5", Reg(5, stage_taps((5, 2, 0)), 1 << 4, 0x13, 0x0E),
                           Reg(4, stage_taps((4, 1, 0)), 1 << 1, 0x9, 0x6), 20, seg_chip=7,
                           sec=[1, 0, 1, 1, 0], stray_sec=int(rng.integers(1, 1 << 62)),
                           taps=(-200, -100, 0, 100, 200)),
    }

    # Memory codes hold the chips of the registers given here in the code RAM. The bank itself
    # carries other register fields, which the generator must ignore for a memory code.
    decoy = Reg(11, stage_taps(E2_P2), 0b100101, 0x2A5)
    memory = {
        "mem_4092_boc": Code("mem_4092_boc", Reg(12, stage_taps((12, 6, 4, 1, 0)), 1 << 11, 0x9C3),
                             Reg.off(), 4092, boc=True, taps=(-64, -32, 0, 32, 64)),
        "mem_5115": Code("mem_5115", Reg(13, stage_taps(E6_P1), 1 << 12, 0x0AB5),
                         Reg(13, stage_taps(E6_P2), 1 << 12, 0x1C3A), 5115, taps=wide),
        "mem_8192": Code("mem_8192", Reg(14, stage_taps((14, 5, 3, 1, 0)), 1 << 13, 0x2F0D),
                         Reg.off(), 8192, sec=NH20, taps=(-256, -128, 0, 128, 256)),
        "mem_2046": Code("mem_2046", Reg(11, stage_taps(E2_P1), 1 << 10, 0x3C5),
                         Reg(11, stage_taps(E2_P2), 0b1001, 0x0F1), 2046, sec=NH20, taps=wide),
        "mem_37": Code("mem_37", Reg(6, stage_taps((6, 1, 0)), 1 << 5, 0x2D), Reg.off(), 37,
                       sec=[1, 0, 1, 1, 0], taps=(-200, -100, 0, 100, 200)),
    }
    for name, code in memory.items():
        codes[name] = code
    names = list(codes)
    index = {name: i for i, name in enumerate(names)}

    # both builds of every sequence agree before anything is written
    for name in names:
        code = codes[name]
        spec = spec_sequence(code)
        field = field_sequence(code)
        if not np.array_equal(spec, field):
            first = int(np.argmax(spec != field))
            sys.exit(f"{name}: register model and galois disagree from chip {first}")

    # the C/A settings reproduce the published first chips
    for prn, (_, _, octal) in GPS_FIRST_CHIPS.items():
        first = spec_sequence(gps(prn, name="check"))[:10]
        value = int("".join(str(int(b)) for b in first), 2)
        if value != octal:
            sys.exit(f"GPS PRN {prn}: first chips {value:o}, expected {octal:o}")

    for name in names:
        for reg in (codes[name].a, codes[name].b):
            if reg.out_mask and not reg_poly(reg).is_primitive():
                sys.exit(f"{name}: register polynomial {reg_poly(reg)} is not primitive")

    with open(out / "codes.txt", "w") as handle:
        for name in names:
            code = codes[name]
            if name in memory:
                code = Code(name, decoy, decoy, code.length, seg_chip=7, sec=code.sec, boc=code.boc,
                            taps=code.taps, memory=True)
            handle.write(config_line(index[name], code) + "\n")
    for name in names:
        seq = spec_sequence(codes[name])
        (out / f"seq_{index[name]}.mem").write_text("\n".join(str(int(v)) for v in seq) + "\n")

    # lane schedule in rounds: start SLOT CODE BANK ROUND CHIP FRAC FREQ
    plan = []

    def start(slot, name, bank, at, start_chip, rate, frac=0):
        plan.append(f"start {slot} {index[name]} {bank} {at} {start_chip} {frac:x} {freq(rate):x}")

    def commit(slot, name, at):
        plan.append(f"commit {slot} {index[name]} {at}")

    def load(slot, name, at):
        plan.append(f"load {slot} {index[name]} {at}")

    # alignment of the secondary index at the first epoch from a round: align SLOT ROUND INDEX
    def align(slot, at, sec_index):
        plan.append(f"align {slot} {at} {sec_index}")

    start(0, "e2_prn1", 0, 3, 2040, 0.45, 0x8000_0000)
    start(1, "e6_a", 1, 5, 10200, 0.49)
    start(2, "gps_prn1", 0, 7, 1000, 1.023 / 40.92)
    start(3, "gps_prn2_nh", 0, 9, 1020, 0.49)
    start(4, "e2_boc", 0, 11, 2000, 0.3, 0x1234_5678)
    # segment switch on the last chip, at the highest rate the lane's code NCO allows
    plan.append(f"start 5 {index['e2_segwrap']} 0 13 2040 0 {(1 << 31) - 1:x}")
    start(6, "e2_prn3", 0, 15, 2030, 0.4)
    commit(6, "e2_prn3_binit", 12000)
    # back to the first code with other tap offsets and BOC, so the last sample before the
    # epoch must still use the offsets of the old bank
    commit(6, "e2_prn3_spaced", 22000)
    start(7, "e6_b", 1, 17, 10000, 0.75)
    commit(7, "e6_b_seginit", 2000)
    commit(7, "e6_b", 32000)
    start(8, "galois13", 0, 19, 8180, 0.45)
    start(9, "fib11", 1, 21, 2040, 0.3)
    # one chip on most samples, as a forward slew drives it
    plan.append(f"start 10 {index['wide25']} 0 23 16370 0 f0000000")
    start(11, "restart_x", 0, 25, 2000, 0.45)
    plan.append("stop 11 7000")
    start(11, "restart_y", 1, 7400, 300, 0.33)
    start(12, "clamp_plain", 0, 27, 1015, 0.01)
    # re-coded in pre-roll, so the start seeds from the new bank
    commit(12, "clamp_boc", 200)
    start(13, "short_seg1", 1, 29, 5, 0.9)

    # alignments on the 128-bit secondary code, the last index among them, on the 20-bit one
    # with taps half a chip out, on the BOC code, and one meeting a commit at its epoch
    align(13, 3000, 77)
    align(13, 9000, 127)
    align(13, 15000, 5)
    align(0, 20000, 17)
    align(6, 12000, 11)
    align(6, 30000, 13)

    # captures for the minimal polynomial: capture SLOT NAME CHIPS
    captures = [(9, "fib11", 64), (8, "galois13", 64), (10, "wide25", 160), (0, "e2_prn1", 96),
                (2, "gps_prn1", 96), (1, "mem_4092_boc", 96), (2, "mem_5115", 128),
                (3, "mem_8192", 64)]
    for slot, name, count in captures:
        plan.append(f"capture {slot} {name} {count} {index[name]}")

    # reset in mid-traffic, then fresh starts from the first round after it
    reset_at = 46000
    plan.append(f"reset {reset_at}")
    after = reset_at + 1
    start(0, "gps_prn2_after", 1, after + 4, 1000, 0.49)
    start(5, "e2_segwrap", 1, after + 6, 2040, 0.49)
    start(13, "short_sec5", 0, after + 8, 17, 0.6)

    # Code RAM pages are written while their slots are idle and the slots above keep running.
    # Probes write and read running slots, which must be refused, and read idle pages back.
    load(1, "mem_4092_boc", after + 10)
    load(2, "mem_5115", after + 10)
    load(3, "mem_8192", after + 10)
    load(4, "mem_2046", after + 10)
    load(6, "mem_37", after + 10)
    plan.append(f"probe 0 {after + 300}")
    plan.append(f"probe 7 {after + 400}")
    start(1, "mem_4092_boc", 0, after + 1300, 4000, 0.3)
    start(2, "mem_5115", 1, after + 1310, 5100, 0.49)
    start(3, "mem_8192", 0, after + 1320, 8180, 0.49)
    # an LFSR code re-coded to a memory code and back, each at an epoch
    start(4, "e2_prn3", 0, after + 1330, 2040, 0.49)
    commit(4, "mem_2046", after + 3000)
    commit(4, "e2_prn3_spaced", after + 9000)
    start(6, "mem_37", 1, after + 1340, 30, 0.9)
    # one meets the start at the end of pre-roll, one is past the 5-bit code's length
    align(13, after + 8, 3)
    align(13, after + 2050, 9)
    align(6, after + 5000, 2)
    plan.append(f"probe 3 {after + 3000}")
    plan.append(f"probe 6 {after + 3100}")
    plan.append(f"probe 4 {after + 6000}")
    plan.append(f"end {after + 19000}")
    (out / "plan.txt").write_text("\n".join(plan) + "\n")

    with open(out / "bm_expect.txt", "w") as handle:
        for slot, name, count in captures:
            code = codes[name]
            poly = reg_poly(code.a) if code.a.out_mask else galois.Poly.One(GF2)
            if code.b.out_mask:
                poly = poly * reg_poly(code.b)
            if code.sec and code.sec[0]:
                poly = poly * galois.Poly.Degrees([1, 0], field=GF2)
            degrees = ",".join(str(int(d)) for d in poly.nonzero_degrees)
            handle.write(f"{name} {count} {degrees}\n")

    python = sys.executable
    check = Path(root) / "dv/unit/code_gen/check_bm.py"
    (out / "bm_command").write_text(f"{python} {check} .\n")
    print(f"{len(names)} codes, {len(plan)} plan lines written to {out}")


if __name__ == "__main__":
    main()
