"""Bit-exact model of the acquisition search core, written from the
acquisition chapter of the specification (search core sections)."""
import numpy as np

SEGMENTS = 32
FFT_N = 128
BIN_HALF = 40
TW_FRAC = 13
POW_SHIFT = 6
WIDE_CAPACITY = 4096 * 32
NARROW_CAPACITY = 4096 * 128
MAG_MASK = (1 << 32) - 1
SUM_MASK = (1 << 48) - 1


def twiddles():
    n = np.arange(FFT_N // 2)
    wr = np.array([int(round(8192 * np.cos(2 * np.pi * k / FFT_N))) for k in n], dtype=np.int64)
    wi = np.array([int(round(-8192 * np.sin(2 * np.pi * k / FFT_N))) for k in n], dtype=np.int64)
    return wr, wi


TW_RE, TW_IM = twiddles()


def bitrev7(k):
    return int(f"{k:07b}"[::-1], 2)


def segment_len(spms):
    return 32 * ((spms + 1023) >> 10)


def replica(code_bits, spms, boc):
    """replica sample values (+1, -1, or 0 where masked) for n < 32 L"""
    length = segment_len(spms) * SEGMENTS
    n = np.arange(length)
    shift = 2 if boc else 1
    chip = n >> shift
    bits = np.zeros(length, dtype=np.int64)
    inside = n < spms
    bits[inside] = np.asarray(code_bits, dtype=np.int64)[chip[inside]]
    if boc:
        bits ^= (n >> 1) & 1
    value = 1 - 2 * bits
    value[~inside] = 0
    return value


def snapshot(cap_i, cap_q, narrow):
    capacity = NARROW_CAPACITY if narrow else WIDE_CAPACITY
    i = np.asarray(cap_i[:capacity], dtype=np.int64)
    q = np.asarray(cap_q[:capacity], dtype=np.int64)
    if narrow:
        i = np.where(i < 0, -1, 1)
        q = np.where(q < 0, -1, 1)
    return i, q


def shift_of(b, m, drift_en, drift):
    if not drift_en:
        return 0
    return (b * m * drift + 32768) >> 16


def span_of(cfg):
    if not cfg["drift_en"]:
        return 0
    last = cfg["noncoh_m1"]
    return max(abs(shift_of(40, last, 1, cfg["drift"])), abs(shift_of(-40, last, 1, cfg["drift"])))


def fft_rounded(re, im):
    """radix-2 decimation in frequency, rounding after each twiddle product,
    result in natural bin order; re, im are (rows, 128) int64"""
    re = re.copy()
    im = im.copy()
    rows = re.shape[0]
    for stage in range(7):
        span = 64 >> stage
        re = re.reshape(rows, FFT_N // (2 * span), 2, span)
        im = im.reshape(rows, FFT_N // (2 * span), 2, span)
        ar, ai = re[:, :, 0, :], im[:, :, 0, :]
        br, bi = re[:, :, 1, :], im[:, :, 1, :]
        sr, si = ar + br, ai + bi
        dr, di = ar - br, ai - bi
        idx = np.arange(span) << stage
        wr, wi = TW_RE[idx], TW_IM[idx]
        pr = (dr * wr - di * wi + (1 << (TW_FRAC - 1))) >> TW_FRAC
        pi = (dr * wi + di * wr + (1 << (TW_FRAC - 1))) >> TW_FRAC
        re = np.stack([sr, pr], axis=2).reshape(rows, FFT_N)
        im = np.stack([si, pi], axis=2).reshape(rows, FFT_N)
        assert np.all(np.abs(re) < (1 << 17)) and np.all(np.abs(im) < (1 << 17))
    order = np.array([bitrev7(k) for k in range(FFT_N)])
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    out_re[:, order] = re
    out_im[:, order] = im
    return out_re, out_im


def powers(xi, xq, rep, spms, length, hyps, m):
    """bin powers (rows, 81) for MAC hypotheses hyps at millisecond m"""
    seg = segment_len(spms)
    span = seg * SEGMENTS
    hyps = np.asarray(hyps, dtype=np.int64)
    starts = hyps + m * spms
    pos = starts[:, None] + np.arange(span)[None, :]
    ok = (pos >= 0) & (pos < length)
    safe = np.clip(pos, 0, max(length - 1, 0))
    si = np.where(ok, xi[safe], 0) * rep[None, :]
    sq = np.where(ok, xq[safe], 0) * rep[None, :]
    pi = si.reshape(len(hyps), SEGMENTS, seg).sum(axis=2)
    pq = sq.reshape(len(hyps), SEGMENTS, seg).sum(axis=2)
    assert np.all(np.abs(pi) < 4096) and np.all(np.abs(pq) < 4096)
    re = np.zeros((len(hyps), FFT_N), dtype=np.int64)
    im = np.zeros((len(hyps), FFT_N), dtype=np.int64)
    re[:, :SEGMENTS] = pi
    im[:, :SEGMENTS] = pq
    fr, fi = fft_rounded(re, im)
    power = (fr * fr + fi * fi) >> POW_SHIFT
    bins = np.arange(-BIN_HALF, BIN_HALF + 1) % FFT_N
    return power[:, bins]


def cells(cfg, cap_i, cap_q, code_bits):
    """final cell values, shape (count, 81), and the hypothesis of each row"""
    spms = cfg["spms"]
    xi, xq = snapshot(cap_i, cap_q, cfg["narrow"])
    length = len(xi)
    rep = replica(code_bits, spms, cfg["boc"])
    count = cfg["hyp_count_m1"] + 1
    hyp = (cfg["hyp_first"] + np.arange(count)) % spms
    total = np.zeros((count, 2 * BIN_HALF + 1), dtype=np.int64)
    bins = np.arange(-BIN_HALF, BIN_HALF + 1)
    for m in range(cfg["noncoh_m1"] + 1):
        shifts = np.array([shift_of(b, m, cfg["drift_en"], cfg["drift"]) for b in bins])
        lo, hi = shifts.min(), shifts.max()
        base = hyp.min()
        # every needed MAC hypothesis, computed once per millisecond
        needed = np.unique((hyp[:, None] + np.arange(lo, hi + 1)[None, :]).ravel())
        table = {}
        for start in range(0, len(needed), 512):
            part = needed[start:start + 512]
            pw = powers(xi, xq, rep, spms, length, part, m)
            for row, g in enumerate(part):
                table[int(g)] = pw[row]
        for col, b in enumerate(bins):
            s = int(shifts[col])
            total[:, col] += np.array([table[int(g) + s][col] for g in hyp])
        del base
    return total & MAG_MASK, hyp


def result(cfg, cap_i, cap_q, code_bits, num_hyp):
    """the result record of one search, as a dict"""
    zero = dict(peak_mag=0, peak_hyp=0, peak_bin=0, second_mag=0, second_hyp=0, second_bin=0,
                cell_sum=0, cell_count=0)
    if 2 * span_of(cfg) >= num_hyp:
        return zero, None
    total, hyp = cells(cfg, cap_i, cap_q, code_bits)
    count, nbins = total.shape
    spms = cfg["spms"]
    spc = 4 if cfg["boc"] else 2
    # per hypothesis maximum, ties to the lower bin
    best_bin = np.argmax(total, axis=1)
    best = total[np.arange(count), best_bin]
    # largest, ties to the earlier window position
    order = sorted(range(count), key=lambda k: (-int(best[k]), k))
    peak = order[0]
    out = dict(zero)
    out.update(peak_mag=int(best[peak]), peak_hyp=int(hyp[peak]), peak_bin=int(best_bin[peak]) - BIN_HALF)
    for k in order[1:]:
        d = abs(int(hyp[k]) - int(hyp[peak]))
        if min(d, spms - d) > spc:
            out.update(second_mag=int(best[k]), second_hyp=int(hyp[k]),
                       second_bin=int(best_bin[k]) - BIN_HALF)
            break
    out["cell_sum"] = int(total.sum()) & SUM_MASK
    out["cell_count"] = count * nbins
    return out, total
