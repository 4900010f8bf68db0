#!/usr/bin/env python3
"""Band sample generator for the csh_gnss top-level testbench.

Reads a case description (JSON) and writes, into an output folder, one
sample file per band (8-bit I and Q, interleaved, 40.92 Msps), the code
configuration of every satellite as the testbench commits it, the channel
plan, and the chip sequences of every code for the reference model's
self-check. The chip sequences come from galois LFSRs; the register
settings are derived from them separately, so the model's LFSR arithmetic
is checked against an independent sequence.
"""

import argparse
import json
import os
import sys

import galois
import numpy as np

SAMPLE_RATE = 40.92e6
GF2 = galois.GF(2)

# Compass E2 I-channel generator polynomials, from "Towards Navigation Based
# on 120 Satellites", chapter 4, section 4.3 (table 4.3)
E2_POLYS = ([11, 10, 9, 8, 7, 1, 0], [11, 9, 8, 5, 4, 3, 2, 1, 0])
# GPS C/A G1 and G2
CA_POLYS = ([10, 3, 0], [10, 9, 8, 6, 3, 2, 0])
# Compass E6 I-channel segment polynomials, same source, tables 4.1 and 4.2
E6_POLYS = ([13, 12, 10, 9, 7, 6, 5, 1, 0], [13, 4, 3, 1, 0])
# GPS C/A phase selector stages (PRN 1 to 10)
CA_SELECT = {1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9),
             6: (2, 10), 7: (1, 8), 8: (2, 9), 9: (3, 10), 10: (2, 3)}


def m_sequence(degrees, length):
    """Output stream of a Fibonacci LFSR with feedback polynomial degrees."""
    poly = galois.Poly.Degrees(degrees)
    if not poly.is_primitive():
        raise ValueError(f"polynomial {poly} is not primitive")
    lfsr = galois.FLFSR(poly)
    return np.array(lfsr.step(length), dtype=np.uint8)


def fib_taps(degrees):
    """Block tap word of a Fibonacci register: stage i sits at bit i-1."""
    n = max(degrees)
    taps = 0
    for d in degrees:
        if 1 <= d <= n:
            taps |= 1 << (d - 1)
    return taps


def galois_taps(degrees):
    """Block tap word of a Galois register producing the same recurrence."""
    n = max(degrees)
    taps = 0
    for d in degrees:
        if 1 <= d <= n:
            taps |= 1 << (n - d)
    return taps


def state_word(bits):
    """Register state with bits[0] at the top stage (bit n-1)."""
    n = len(bits)
    word = 0
    for i, b in enumerate(bits):
        word |= int(b) << (n - 1 - i)
    return word


def galois_init(n, taps, outputs):
    """Galois register state whose first n top-stage outputs are outputs."""
    step = np.zeros((n, n), dtype=np.uint8)
    for j in range(n):
        if j > 0:
            step[j, j - 1] = 1
        if (taps >> j) & 1:
            step[j, n - 1] ^= 1
    step = GF2(step)
    rows = []
    power = GF2(np.eye(n, dtype=np.uint8))
    for _ in range(n):
        rows.append(power[n - 1, :])
        power = step @ power
    system = GF2(np.array(rows))
    state = np.linalg.solve(system, GF2(np.array(outputs, dtype=np.uint8)))
    return sum(int(state[j]) << j for j in range(n))


def spec_register(form, n, taps, state, count):
    """Top-stage outputs of a block register, as an independent Python check."""
    out = np.zeros(count, dtype=np.uint8)
    mask = (1 << n) - 1
    for k in range(count):
        out[k] = (state >> (n - 1)) & 1
        if form == "fib":
            fb = bin(state & taps).count("1") & 1
            state = ((state << 1) | fb) & mask
        else:
            top = (state >> (n - 1)) & 1
            state = ((state << 1) & mask) ^ (taps if top else 0)
    return out


class Register:
    """One code register and the stream of its output mask."""

    def __init__(self, degrees, form, offset, stages=None):
        self.n = max(degrees)
        self.form = form
        self.degrees = degrees
        self.offset = offset
        self.stages = stages if stages else (self.n,)
        self.stream = m_sequence(degrees, offset + 20000 + self.n)
        self.taps = fib_taps(degrees) if form == "fib" else galois_taps(degrees)

    def init_at(self, offset):
        window = self.stream[offset:offset + self.n]
        if self.form == "fib":
            state = state_word(window)
        else:
            if self.stages != (self.n,):
                raise ValueError("a Galois register takes the top stage only")
            state = galois_init(self.n, self.taps, window)
        check = spec_register(self.form, self.n, self.taps, state, 4 * self.n)
        if not np.array_equal(check, self.stream[offset:offset + 4 * self.n]):
            raise RuntimeError("register settings do not reproduce the sequence")
        return state

    def out_mask(self):
        mask = 0
        for stage in self.stages:
            mask |= 1 << (stage - 1)
        return mask

    def chips(self, offset, count):
        """Masked output for chips 0 to count-1 from a state at offset."""
        out = np.zeros(count, dtype=np.uint8)
        for stage in self.stages:
            base = offset + self.n - stage
            out ^= self.stream[base:base + count]
        return out


def build_code(spec):
    family = spec["family"]
    seg_en = 0
    seg_chip = 0
    if family == "e2":
        length = 2046
        regs = [Register(E2_POLYS[0], spec.get("form_a", "fib"), spec.get("offset_a", 0)),
                Register(E2_POLYS[1], spec.get("form_b", "fib"), spec["offset_b"])]
        inits = [(r.init_at(r.offset), 0) for r in regs]
        chips = regs[0].chips(regs[0].offset, length) ^ regs[1].chips(regs[1].offset, length)
    elif family == "ca":
        length = 1023
        prn = spec["prn"]
        regs = [Register(CA_POLYS[0], spec.get("form_a", "fib"), 0),
                Register(CA_POLYS[1], "fib", 0, stages=CA_SELECT[prn])]
        inits = [(r.init_at(0), 0) for r in regs]
        chips = regs[0].chips(0, length) ^ regs[1].chips(0, length)
    elif family == "e6":
        length = 10230
        seg_en = 1
        seg_chip = length - 1 if spec.get("seg_last", 0) else 8190
        regs = [Register(E6_POLYS[0], "fib", spec.get("offset_a", 0)),
                Register(E6_POLYS[1], "fib", spec["offset_b"])]
        second = [spec.get("offset_a1", 100), spec.get("offset_b1", 200)]
        inits = [(r.init_at(r.offset), r.init_at(o)) for r, o in zip(regs, second)]
        head = regs[0].chips(regs[0].offset, seg_chip) ^ regs[1].chips(regs[1].offset, seg_chip)
        tail_len = length - seg_chip
        tail = regs[0].chips(second[0], tail_len) ^ regs[1].chips(second[1], tail_len)
        chips = np.concatenate([head, tail])
    elif family == "memory":
        return memory_code(spec)
    else:
        raise ValueError(f"unknown code family {family}")

    # the register pair must reach the code's linear complexity
    span = chips[: min(length, 200)].astype(np.uint8)
    complexity = galois.berlekamp_massey(GF2(span)).degree
    if complexity != regs[0].n + regs[1].n:
        raise RuntimeError(f"code {spec} has linear complexity {complexity}")

    return {
        "len_m1": length - 1,
        "seg_en": seg_en,
        "seg_chip": seg_chip,
        "regs": [
            {
                "galois": 1 if r.form == "galois" else 0,
                "len_m1": r.n - 1,
                "taps": r.taps,
                "out_mask": r.out_mask(),
                "init0": i0,
                "init1": i1,
            }
            for r, (i0, i1) in zip(regs, inits)
        ],
        "chips": chips,
    }


def memory_code(spec):
    """Chip table of a memory code: the sum of two m-sequences, cut to its length.

    Memory codes have no register settings; the testbench writes the chips into
    the code RAM, and Berlekamp-Massey confirms the pair of polynomials.
    """
    length = spec["length"]
    poly_a = spec.get("poly_a", E6_POLYS[0])
    poly_b = spec.get("poly_b", E6_POLYS[1])
    offset_a = spec.get("offset_a", 0)
    offset_b = spec["offset_b"]
    stream_a = m_sequence(poly_a, offset_a + length)
    stream_b = m_sequence(poly_b, offset_b + length)
    chips = stream_a[offset_a:offset_a + length] ^ stream_b[offset_b:offset_b + length]
    degree = max(poly_a) + max(poly_b)
    found = galois.berlekamp_massey(GF2(chips[: min(length, 4 * degree)].astype(np.uint8)))
    expected = galois.Poly.Degrees(poly_a) * galois.Poly.Degrees(poly_b)
    if found.degree != degree or found not in (expected, expected.reverse()):
        raise RuntimeError(f"memory code {spec} has minimal polynomial {found}")
    return {
        "len_m1": length - 1,
        "seg_en": 0,
        "seg_chip": 0,
        "memory": 1,
        "regs": [{"galois": 0, "len_m1": 0, "taps": 0, "out_mask": 0, "init0": 0, "init1": 0}
                 for _ in range(2)],
        "chips": chips,
    }


def q32(value):
    return int(round(value * 2**32))


def satellite_signal(sat, code, count, rng):
    """Complex baseband of one satellite, before noise."""
    chip_rate = sat["chip_rate"] * (1.0 + sat.get("code_doppler_ppm", 0.0) * 1e-6)
    code_word = sat.get("code_word", q32(chip_rate / SAMPLE_RATE))
    carr_word = q32(sat["doppler_hz"] / SAMPLE_RATE)
    if carr_word < 0:
        carr_word += 2**32
    carr_signed = carr_word - 2**32 if carr_word >= 2**31 else carr_word
    length = code["len_m1"] + 1
    phase0 = int(round(sat.get("code_phase", 0.0) * 2**32)) % (length * 2**32)

    k = np.arange(count, dtype=np.int64)
    code_q32 = (phase0 + k * code_word) % (length * 2**32)
    chip_index = code_q32 >> 32
    chips = code["chips"][chip_index].astype(np.int8)
    symbols = 1.0 - 2.0 * chips
    if sat.get("boc", 0):
        half = ((code_q32 >> 31) & 1).astype(np.int8)
        symbols = symbols * (1.0 - 2.0 * half)
    period_index = (phase0 + k * code_word) // (length * 2**32)
    if sat.get("data_ms", 0) and "data_phase" not in sat and "secondary" not in sat:
        bits = rng.integers(0, 2, size=int(period_index[-1]) // sat["data_ms"] + 2)
        symbols = symbols * (1.0 - 2.0 * bits[period_index // sat["data_ms"]])
    modulation = period_modulation(sat, int(period_index[-1]) + 1)
    if modulation is not None:
        symbols = symbols * (1.0 - 2.0 * modulation["bits"][period_index])
    carrier_cycles = (k * carr_signed).astype(np.float64) / 2**32 + sat.get("carrier_phase", 0.0)
    signal = symbols * np.exp(2j * np.pi * carrier_cycles)
    return signal, code_word, carr_word, phase0


def period_modulation(sat, periods):
    """Secondary code and data bit of every code period of a satellite.

    Period 0 is the code period that holds the first sample of the file. The
    secondary code starts at bit sec_start there, inverted when sec_invert is
    set, and data bits of data_ms periods have their first edge data_phase
    periods into the file. Data bits repeat data_pattern or come from their own
    generator, so a case with data draws the same noise as one without. A slip
    makes both run slip_periods ahead from code period slip_period on.
    """
    if "secondary" not in sat and "data_phase" not in sat:
        return None
    bits = np.zeros(periods, dtype=np.uint8)
    slip_period = sat.get("slip_period", 0)
    slip_periods = sat.get("slip_periods", 0)
    index = np.arange(periods)
    index = index + np.where(index >= slip_period, slip_periods, 0)
    info = {"sec_len": 0, "sec_code": 0, "sec_start": 0, "sec_invert": 0,
            "data_ms": 0, "data_phase": 0, "data": [],
            "slip_period": slip_period, "slip_periods": slip_periods}
    if "secondary" in sat:
        code = np.array([int(c) for c in sat["secondary"]], dtype=np.uint8)
        start = sat.get("sec_start", 0)
        invert = sat.get("sec_invert", 0)
        bits ^= code[(index + start) % len(code)] ^ np.uint8(invert)
        info.update(sec_len=len(code), sec_start=start, sec_invert=invert,
                    sec_code=sum(int(c) << i for i, c in enumerate(code)))
    if "data_phase" in sat:
        span = sat["data_ms"]
        phase = sat["data_phase"] % span
        data_rng = np.random.default_rng(sat.get("data_seed", 1))
        bit_of = (index - phase + span) // span
        data = data_rng.integers(0, 2, size=int(bit_of[-1]) + 1).astype(np.uint8)
        if "data_pattern" in sat:
            pattern = np.array([int(c) for c in sat["data_pattern"]], dtype=np.uint8)
            data = pattern[np.arange(len(data)) % len(pattern)]
        bits ^= data[bit_of]
        info.update(data_ms=span, data_phase=phase, data=data)
    info["bits"] = bits
    return info


def pair_times(beacon, duration, rng, index):
    """First-pulse centres of a beacon's pairs, in seconds from the file start.

    Listed times (pairs_at_us) are taken as they are. A beacon with first_us
    starts there and repeats at its rate, regularly or with exponential gaps
    from a generator of its own. Any other beacon draws from the case's
    generator, as earlier cases did.
    """
    if "pairs_at_us" in beacon:
        return [t * 1e-6 for t in beacon["pairs_at_us"]]
    rate = beacon["pairs_per_s"]
    times = []
    if "first_us" in beacon:
        own = np.random.default_rng(beacon.get("seed", 1000 + index))
        when = beacon["first_us"] * 1e-6
        while when < duration:
            times.append(when)
            when += 1.0 / rate if beacon.get("regular", 0) else own.exponential(1.0 / rate)
        return times
    when = rng.random() / rate
    while when < duration:
        times.append(when)
        when += rng.exponential(1.0 / rate)
    return times


def add_interference(samples, band, sigma, rng):
    """CW tones and DME/TACAN pulse pairs; returns the pairs as (sample, beacon, peak)."""
    count = len(samples)
    t = np.arange(count) / SAMPLE_RATE
    pairs = []
    for tone in band.get("cw", []):
        amplitude = tone["amplitude_sigma"] * sigma
        phase = tone["phase"] if "phase" in tone else rng.random()
        samples += amplitude * np.exp(2j * np.pi * (tone["freq_hz"] * t + phase))
    for index, beacon in enumerate(band.get("dme", [])):
        # Gaussian pulses of 3.5 us half-amplitude width, 12 us apart (X channel)
        amplitude = beacon["amplitude_sigma"] * sigma
        width = beacon.get("width_us", 3.5) * 1e-6 / (2.0 * np.sqrt(2.0 * np.log(2.0)))
        spacing = beacon.get("spacing_us", 12.0) * 1e-6
        span = int(6 * width * SAMPLE_RATE)
        for when in pair_times(beacon, count / SAMPLE_RATE, rng, index):
            pairs.append((when * SAMPLE_RATE, index, amplitude))
            for offset in (0.0, spacing):
                centre = (when + offset) * SAMPLE_RATE
                first = max(0, int(centre) - span)
                last = min(count, int(centre) + span)
                if first < last:
                    n = np.arange(first, last)
                    envelope = np.exp(-0.5 * ((n - centre) / (width * SAMPLE_RATE)) ** 2)
                    samples[first:last] += amplitude * envelope * np.exp(
                        2j * np.pi * beacon["freq_hz"] * n / SAMPLE_RATE)
    return samples, pairs


def apply_steps(samples, band):
    """Level steps of the whole band input (front-end gain changes) from a given time on."""
    for step in band.get("steps", []):
        first = int(round(step["at_us"] * 1e-6 * SAMPLE_RATE))
        samples[first:] *= 10.0 ** (step["gain_db"] / 20.0)
    return samples


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.case, encoding="utf-8") as handle:
        case = json.load(handle)
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    count = int(round(case["duration_ms"] * 1e-3 * SAMPLE_RATE))

    codes = {name: build_code(spec) for name, spec in case["codes"].items()}
    code_ids = {name: i for i, name in enumerate(sorted(codes))}
    sat_lines = []
    sat_ids = {}
    sat_mods = {}

    for band_name, band in sorted(case["bands"].items()):
        band_index = "ABC".index(band_name)
        sigma = band.get("noise_sigma", 20.0)
        samples = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        for sat in band.get("satellites", []):
            code = codes[sat["code"]]
            signal, code_word, carr_word, phase0 = satellite_signal(sat, code, count, rng)
            # C/N0 relative to the noise density of sigma per component
            noise_density = 2.0 * sigma**2 / SAMPLE_RATE
            amplitude = np.sqrt(10.0 ** (sat["cn0_dbhz"] / 10.0) * noise_density)
            samples += amplitude * signal
            sat_ids[sat["name"]] = len(sat_lines)
            sat_lines.append((sat["name"], band_index, code_ids[sat["code"]], code_word,
                              carr_word, phase0, sat.get("boc", 0)))
            periods = (phase0 + (count - 1) * code_word) // ((code["len_m1"] + 1) * 2**32) + 1
            modulation = period_modulation(sat, int(periods))
            if modulation is not None:
                sat_mods[sat_ids[sat["name"]]] = modulation
        samples, pairs = add_interference(samples, band, sigma, rng)
        samples = apply_steps(samples, band)
        # pulse pairs: first-pulse centre in file samples, beacon, peak amplitude per component
        with open(os.path.join(args.out, f"pulses_{band_index}.txt"), "w",
                  encoding="utf-8") as handle:
            for centre, beacon, peak in sorted(pairs):
                handle.write(f"{centre:.3f} {beacon} {peak:.3f}\n")
        if band.get("wide", 0):
            # the front end's input before its gain, in 1/16 LSB, for a testbench
            # that applies the gain asked for by band_agc_o
            wide = np.empty(2 * count, dtype=np.int16)
            wide[0::2] = np.clip(np.round(samples.real * 16), -32768, 32767).astype(np.int16)
            wide[1::2] = np.clip(np.round(samples.imag * 16), -32768, 32767).astype(np.int16)
            wide.astype("<i2").tofile(os.path.join(args.out, f"band_{band_index}_wide.bin"))
        quantized = np.empty(2 * count, dtype=np.int8)
        quantized[0::2] = np.clip(np.round(samples.real), -128, 127).astype(np.int8)
        quantized[1::2] = np.clip(np.round(samples.imag), -128, 127).astype(np.int8)
        quantized.tofile(os.path.join(args.out, f"band_{band_index}.bin"))

    # code table: one line per code, fields in the order the testbench reads them
    with open(os.path.join(args.out, "codes.txt"), "w", encoding="utf-8") as handle:
        for name in sorted(codes):
            code = codes[name]
            fields = [code_ids[name], code["len_m1"], code["seg_en"], code["seg_chip"]]
            for reg in code["regs"]:
                fields += [reg["galois"], reg["len_m1"], reg["taps"], reg["out_mask"],
                           reg["init0"], reg["init1"]]
            handle.write(" ".join(f"{v:x}" for v in fields) + "\n")
            with open(os.path.join(args.out, f"chips_{code_ids[name]}.txt"), "w",
                      encoding="utf-8") as chip_file:
                chip_file.write("".join(str(int(c)) for c in code["chips"]) + "\n")

    # satellites: id band code code_word carr_word phase0(hex, chip.q32) boc
    with open(os.path.join(args.out, "sats.txt"), "w", encoding="utf-8") as handle:
        for sat_id, (name, band, code_id, code_word, carr_word, phase0, boc) in enumerate(sat_lines):
            handle.write(f"{sat_id:x} {band:x} {code_id:x} {code_word:x} {carr_word:x} "
                         f"{phase0:x} {boc:x}\n")

    # channel plan: chan sat start_us, then tap offsets VE, E, P, L, VL (early taps positive)
    with open(os.path.join(args.out, "chans.txt"), "w", encoding="utf-8") as handle:
        for chan in case.get("channels", []):
            offsets = chan.get("tap_off", [128, 64, 0, -64, -128])
            handle.write(f"{chan['chan']} {sat_ids[chan['sat']]} {int(chan['start_us'])} "
                         + " ".join(str(o) for o in offsets) + "\n")

    # memory codes: id and length; their chips are in chips_<id>.txt
    with open(os.path.join(args.out, "memcodes.txt"), "w", encoding="utf-8") as handle:
        for name in sorted(codes):
            if codes[name].get("memory", 0):
                handle.write(f"{code_ids[name]:x} {codes[name]['len_m1'] + 1:x}\n")

    # period modulation: id sec_len sec_code sec_start sec_invert data_ms data_phase
    # slip_period slip_periods (hex), with the data bits of each satellite in data_<id>.txt
    with open(os.path.join(args.out, "sat_mod.txt"), "w", encoding="utf-8") as handle:
        for sat_id, info in sorted(sat_mods.items()):
            handle.write(f"{sat_id:x} {info['sec_len']:x} {info['sec_code']:x} "
                         f"{info['sec_start']:x} {info['sec_invert']:x} {info['data_ms']:x} "
                         f"{info['data_phase']:x} {info['slip_period']:x} "
                         f"{info['slip_periods']:x}\n")
            with open(os.path.join(args.out, f"data_{sat_id}.txt"), "w",
                      encoding="utf-8") as data_file:
                data_file.write("".join(str(int(b)) for b in info["data"]) + "\n")

    with open(os.path.join(args.out, "samples.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"{count}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
