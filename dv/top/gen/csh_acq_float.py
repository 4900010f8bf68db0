#!/usr/bin/env python3
"""Floating-point acquisition, the accuracy reference of the acquisition tests.

It searches the band samples at the full sample rate with double-precision
arithmetic and shares no code with the bit-exact model. Each hypothesis
starts its coherent millisecond at its own code epoch, as the acquisition
chapter of the specification requires, so a linear correlation over two
milliseconds of samples gives every epoch lag of one millisecond. With a
carrier frequency given, the replica follows the code Doppler of each bin.
"""

import argparse
import json
import sys

import numpy as np
from scipy import fft as sfft

SAMPLE_RATE = 40.92e6


def load_band(path, first, count):
    """Complex samples first to first+count-1 of an interleaved 8-bit file."""
    raw = np.fromfile(path, dtype=np.int8, count=2 * count, offset=2 * first)
    if len(raw) != 2 * count:
        raise ValueError(f"{path} holds fewer than {first + count} samples")
    return raw[0::2].astype(np.float64) + 1j * raw[1::2].astype(np.float64)


def replica(chips, chip_rate, count, delay, boc):
    """Code of chip rate chip_rate starting its chip 0 at sample delay (fractional)."""
    t = (np.arange(count) - delay) * chip_rate / SAMPLE_RATE
    t = np.mod(t, len(chips))
    symbols = 1.0 - 2.0 * chips[t.astype(np.int64)]
    if boc:
        symbols *= 1.0 - 2.0 * (np.floor(2.0 * t).astype(np.int64) & 1)
    return symbols


def search(samples, chips, chip_rate, dopplers, noncoherent, rf_hz=None, boc=False):
    """Power grid [bin, lag] summed over noncoherent milliseconds.

    Lag d is the sample (from the first sample) at which the hypothesis puts a
    code epoch, 0 <= d < one code period. Window k of lag d covers samples
    d + k * period to d + (k + 1) * period, so samples must hold noncoherent + 1
    periods. With rf_hz the code rate of each bin is chip_rate * (1 + f / rf_hz)
    and the epochs of later windows move with it.
    """
    length = len(chips)
    period = int(round(length * SAMPLE_RATE / chip_rate))
    size = sfft.next_fast_len(2 * period)
    if len(samples) < (noncoherent + 1) * period:
        raise ValueError("too few samples for the noncoherent length")
    samples = np.concatenate([samples, np.zeros(2 * period, dtype=samples.dtype)])
    n = np.arange(2 * period)
    grid = np.zeros((len(dopplers), period))
    for b, f in enumerate(dopplers):
        scale = 1.0 + (f / rf_hz if rf_hz else 0.0)
        rate = chip_rate * scale
        step = period / scale
        for k in range(noncoherent):
            start_exact = k * step
            start = int(np.floor(start_exact))
            frac = start_exact - start
            block = samples[start:start + 2 * period]
            wiped = block * np.exp(-2j * np.pi * f * (n + start) / SAMPLE_RATE)
            code = replica(chips, rate, period, -frac, boc)
            spectrum = sfft.fft(wiped, size) * np.conj(sfft.fft(code, size))
            corr = sfft.ifft(spectrum)[:period]
            grid[b] += np.abs(corr) ** 2
    return grid, period


def peak(grid, period, dopplers, chip_rate, length):
    """Largest cell, refined by a parabola over lags and over bins."""
    b, d = np.unravel_index(np.argmax(grid), grid.shape)

    def vertex(left, mid, right):
        den = left - 2.0 * mid + right
        return 0.0 if den == 0 else 0.5 * (left - right) / den

    lag = d + vertex(grid[b, (d - 1) % period], grid[b, d], grid[b, (d + 1) % period])
    spacing = dopplers[1] - dopplers[0] if len(dopplers) > 1 else 0.0
    shift = 0.0
    if 0 < b < len(dopplers) - 1:
        shift = vertex(grid[b - 1, d], grid[b, d], grid[b + 1, d])
    # chip at the first sample, when chip 0 starts at sample lag
    phase = np.mod(-lag * chip_rate / SAMPLE_RATE, length)
    return {
        "bin": int(b),
        "doppler_hz": float(dopplers[b]),
        "doppler_fine_hz": float(dopplers[b] + shift * spacing),
        "lag": int(d),
        "lag_fine": float(lag),
        "code_phase": float(phase),
        "peak": float(grid[b, d]),
        "mean": float(np.mean(grid)),
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--band", required=True, help="interleaved 8-bit sample file")
    parser.add_argument("--chips", required=True, help="chip file of the code, one line of 0 and 1")
    parser.add_argument("--first", type=int, required=True, help="file sample of the window start")
    parser.add_argument("--chip-rate", type=float, required=True)
    parser.add_argument("--centre", type=float, default=0.0, help="centre frequency in Hz")
    parser.add_argument("--bin-hz", type=float, default=250.0)
    parser.add_argument("--span-hz", type=float, default=10000.0)
    parser.add_argument("--noncoherent", type=int, required=True)
    parser.add_argument("--rf-hz", type=float, default=None, help="carrier for code Doppler")
    parser.add_argument("--boc", action="store_true")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.chips, encoding="utf-8") as handle:
        chips = np.array([int(c) for c in handle.read().strip()], dtype=np.int64)
    period = int(round(len(chips) * SAMPLE_RATE / args.chip_rate))
    # a few samples past the capture, for bins whose code Doppler stretches the windows
    samples = load_band(args.band, args.first, (args.noncoherent + 1) * period + 256)
    count = int(round(args.span_hz / args.bin_hz))
    dopplers = args.centre + args.bin_hz * np.arange(-count, count + 1)
    grid, period = search(samples, chips, args.chip_rate, dopplers, args.noncoherent,
                          args.rf_hz, args.boc)
    result = peak(grid, period, dopplers, args.chip_rate, len(chips))
    result.update({"first": args.first, "noncoherent": args.noncoherent,
                   "chip_rate": args.chip_rate, "length": len(chips)})
    with open(args.out, "w", encoding="utf-8") as handle:
        json.dump(result, handle, indent=1)
        handle.write("\n")
    print(json.dumps(result))
    return 0


if __name__ == "__main__":
    sys.exit(main())
