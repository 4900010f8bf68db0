"""Sample-exact model of csh_mitigation and the AGC window of csh_band_agc.

Written from the mitigation and band interface chapters of the documentation.
One call of Model.round() is one round: it takes the sample popped in that
round and returns what the unit presents to the lanes in that round, with the
AGC word and the events of the round.
"""

DELAY = 32          # rounds in the pre-guard delay line
LATENCY = 34        # pop round to presented round
NOTCHES = 4
MODE_BYPASS, MODE_BLANK, MODE_NOTCH, MODE_HYBRID = range(4)
MASK48 = (1 << 48) - 1
# FLOOR, PULSES, BLANKED and SWAPS, which reads in any slot can take
COUNTERS = (0x18, 0x1C, 0x20, 0x24)


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def sgn(value):
    return (value > 0) - (value < 0)


def magnitude8(value):
    return -value if value < 0 else value


def requantize(value, thresholds):
    """3-bit code {s, m} of a Q10.5 value against 8-bit thresholds."""
    mag = -value if value < 0 else value
    level = sum(1 for t in thresholds if mag >= (t << 5))
    return ((1 if value < 0 else 0) << 2) | level


def sample3(valid, blanked, code_i, code_q):
    """Packed sample3_t: {valid, blanked, i[2:0], q[2:0]}."""
    return (valid << 7) | (blanked << 6) | (code_i << 3) | code_q


class Bank:
    def __init__(self):
        self.mode = MODE_BYPASS
        self.step = 4
        self.en = 0
        self.adapt = 0
        self.load = 0xF
        self.k = [0] * NOTCHES
        self.g = [0x7E00] * NOTCHES

    def copy(self):
        other = Bank()
        other.mode, other.step, other.en = self.mode, self.step, self.en
        other.adapt, other.load = self.adapt, self.load
        other.k, other.g = list(self.k), list(self.g)
        return other


class Agc:
    """Window statistic, lockout decision and integrator of csh_band_agc."""

    def __init__(self):
        self.loop = 0
        self.window = 12
        self.target = 40
        self.gain = 16
        self.limit = 2048
        self.word = 0x20
        self.acc = 0x20 << 12
        self.restart()
        self.lockouts = 0

    def configure(self, loop, window, target, gain, limit):
        """A write of the settings, which restarts the window."""
        self.loop, self.window, self.target, self.gain, self.limit = loop, window, target, gain, limit
        self.restart()

    def restart(self):
        self.pos = 0
        self.sum_all = 0
        self.sum_incl = 0
        self.count_incl = 0
        self.count_flag = 0

    def write_word(self, word):
        self.word = word & 0x3F
        self.acc = self.word << 12

    def take(self, valid, i, q, pulse):
        """One sample of the statistic; returns the floor seed when the window locks out."""
        if not valid:
            return None
        mag = magnitude8(i) + magnitude8(q)
        self.pos += 1
        self.sum_all += mag
        if pulse:
            self.count_flag += 1
        else:
            self.sum_incl += mag
            self.count_incl += 1
        if self.pos < (1 << self.window):
            return None
        lockout = self.count_flag > self.limit
        if lockout:
            total, count = self.sum_all, 1 << self.window
        else:
            total, count = self.sum_incl, self.count_incl
        seed = ((self.sum_all << 7) >> self.window) if lockout else None
        if self.loop:
            err = self.target * count - total
            step = (err >> self.window) * self.gain
            self.acc = max(0, min((1 << 18) - 1, self.acc + step))
            self.word = self.acc >> 12
        if lockout:
            self.lockouts += 1
        self.restart()
        return seed


class Model:
    def __init__(self):
        self.reset()

    def reset(self):
        # live blanker registers
        self.mult = 0x40
        self.full = 127
        self.floor_shift = 8
        self.pre = 16
        self.post = 16
        self.thresholds = (16, 32, 48)
        self.floor = 0x0800
        # blanker state
        self.count_any = 0
        self.count_full = 0
        self.hist_any = [0] * DELAY
        self.hist_full = [0] * DELAY
        self.line = [(0, 0, 0)] * DELAY
        self.line_ptr = 0
        # banks and swap
        self.banks = [Bank(), Bank()]
        self.active = 0
        self.armed = 0
        self.late = 0
        self.swap_index = 0
        self.swap_hi = 0
        self.swaps = 0
        self.live = self.banks[0].copy()
        # K of each notch before and after its adaptation in this round and the last, for K_LIVE
        self.k_before = [[0] * NOTCHES, [0] * NOTCHES]
        self.k_after = [[0] * NOTCHES, [0] * NOTCHES]
        # notch state per notch and component: x1, x2, y1, y2
        self.state = [[[0, 0, 0, 0] for _ in range(2)] for _ in range(NOTCHES)]
        # output of the engine round, requantized in the next round, presented in the one after
        self.pending = None
        self.presented = sample3(0, 0, 0, 0)
        self.flip_pending = False
        self.round_index = 0
        self.pulses = 0
        self.blanked = 0
        self.agc = Agc()
        # floor, PULSES, BLANKED and SWAPS as a read taken in each slot of the last round
        # returns them
        self.flipped = False
        self.slot_values = [(self.floor, 0, 0, 0)] * 14

    # host writes, applied between rounds
    def standby(self):
        return self.banks[self.active ^ 1]

    def arm(self, index):
        self.swap_index = index & MASK48
        self.armed = 1
        self.late = 0

    def write(self, addr, data):
        """Host write at slot 12 of the round just run; returns the error flag."""
        off = addr & 0x7FF
        if off >= 0x100 or off & 3:
            return 1
        if off == 0x04:
            if data & 1 and not self.armed:
                self.armed, self.late = 1, 0
            elif not data & 1 and not self.flip_pending:
                self.armed = 0
            return 0
        if off in (0x08, 0x0C):
            if self.armed:
                return 1
            if off == 0x08:
                self.swap_index = (self.swap_index & ~0xFFFFFFFF) | (data & 0xFFFFFFFF)
            else:
                self.swap_index = (self.swap_index & 0xFFFFFFFF) | ((data & 0xFFFF) << 32)
            return 0
        if off == 0x10:
            self.mult, self.full, self.floor_shift = data & 0xFF, (data >> 8) & 0xFF, (data >> 16) & 0xF
            return 0
        if off == 0x14:
            self.pre, self.post = data & 0x1F, (data >> 8) & 0xFF
            return 0
        if off == 0x18:
            self.floor = data & 0xFFFF
            return 0
        if 0x40 <= off <= 0x60:
            if self.armed:
                return 1
            bank = self.standby()
            rel = off - 0x40
            if rel == 0:
                bank.mode, bank.step = data & 3, (data >> 4) & 0xF
                bank.en, bank.adapt, bank.load = (data >> 8) & 0xF, (data >> 12) & 0xF, (data >> 16) & 0xF
            elif rel % 8 == 4:
                value = data & 0xFFFF
                bank.k[(rel - 4) // 8] = value - 0x10000 if value & 0x8000 else value
            else:
                bank.g[(rel - 8) // 8] = data & 0x7FFF
            return 0
        return 1

    def read(self, addr):
        """Host read at slot 12 of the round just run; returns (value, error)."""
        off = addr & 0x7FF
        if off >= 0x100 or off & 3:
            return 0, 1
        if off == 0x00:
            return (self.live.mode << 4) | (self.late << 2) | (self.armed << 1) | self.active, 0
        if off == 0x04:
            return self.armed, 0
        if off == 0x08:
            self.swap_hi = (self.swap_index >> 32) & 0xFFFF
            return self.swap_index & 0xFFFFFFFF, 0
        if off == 0x0C:
            return self.swap_hi, 0
        if off == 0x10:
            return self.mult | (self.full << 8) | (self.floor_shift << 16), 0
        if off == 0x14:
            return self.pre | (self.post << 8), 0
        if off == 0x18:
            return self.floor, 0
        if off == 0x1C:
            return self.pulses & 0xFFFFFFFF, 0
        if off == 0x20:
            return self.blanked & 0xFFFFFFFF, 0
        if off == 0x24:
            return self.swaps & 0xFFFFFFFF, 0
        if 0x30 <= off < 0x40:
            # K as it stands in slot 12: a notch's step is written in cycle 11, 16, 21 or 27
            # and a swap's K in cycle 3, 8, 13 or 19 of the round that reads its sample
            j = (off - 0x30) // 4
            shown = (self.k_after[0][0], self.k_before[0][1],
                     self.k_after[1][2], self.k_before[1][3])
            return shown[j] & 0xFFFF, 0
        for base, bank in ((0x40, self.standby()), (0x80, self.banks[self.active])):
            if base <= off <= base + 0x20:
                rel = off - base
                if rel == 0:
                    return (bank.mode | (bank.step << 4) | (bank.en << 8) | (bank.adapt << 12)
                            | (bank.load << 16)), 0
                if rel % 8 == 4:
                    return bank.k[(rel - 4) // 8] & 0xFFFF, 0
                return bank.g[(rel - 8) // 8], 0
        return 0, 1

    # the count of a swap shows from slot 7 of the round of its flip
    def counted(self, slot):
        swaps = self.swaps - (1 if self.flipped and slot < 7 else 0)
        return (self.floor, self.pulses & 0xFFFFFFFF, self.blanked & 0xFFFFFFFF,
                swaps & 0xFFFFFFFF)

    def read_in_slot(self, addr, slot):
        """A counter or FLOOR as a read taken in this slot of the last round returns it."""
        return self.slot_values[slot][COUNTERS.index(addr & 0x7FF)]

    # one round; timed holds the DETECT, GUARD and FLOOR writes that act in a given slot of it
    # as (slot, addr, data). A write acting in slot s holds its register from slot s on. The
    # detection takes MULT, FULL and the floor in slot 0, the guards take GUARD in slot 2, the
    # floor update takes SHIFT in slot 4 and the floor in slot 5 and shows from slot 6, a seed
    # shows from slot 7, and PULSES counts the delayed sample from slot 5 and BLANKED the
    # presented sample from slot 0. agc holds AGC word writes (slot, "word", word) and settings
    # writes (slot, "agc", settings) acting in a slot: a settings write acting by slot 4
    # restarts the window before the round's sample joins it, one acting in slot 5 drops that
    # sample and the window end it may bring, and a word write acting by slot 9 has the round's
    # update added to it while one acting later wins over it. A settings write acting in slots 6
    # to 13 comes after the update, which keeps the settings of its window. timed may also hold
    # SWAP writes: one acting by slot 2 comes before the swap decision of the round, and one
    # acting later after it, where a disarm finds the swap decided and changes nothing.
    def round(self, valid, i, q, timed=(), agc=()):
        r = self.round_index
        self.round_index += 1
        swap_writes = sorted((w for w in timed if (w[1] & 0x7FF) == 0x04), key=lambda w: w[0])
        writes = sorted((w for w in timed if (w[1] & 0x7FF) != 0x04), key=lambda w: w[0])
        for slot, addr, _ in writes + swap_writes:
            assert 0 <= slot < 14 and (addr & 0x7FF) in (0x04, 0x10, 0x14, 0x18), (slot, hex(addr))
        values = [None] * 14
        done = [-1]

        # apply the writes that act up to slot last, and note what a read sees in those slots
        def advance(last):
            for slot, addr, data in writes:
                if done[0] < slot <= last:
                    self.write(addr, data)
            for k in range(done[0] + 1, last + 1):
                values[k] = self.counted(k)
            done[0] = last

        # the bank flip of a swap lands in the round after its decision
        self.flipped = self.flip_pending
        if self.flip_pending:
            self.active ^= 1
            self.armed = 0
            self.swaps += 1
            self.flip_pending = False

        # requantizer of the previous engine round, with this round's thresholds
        presented = self.presented
        if presented == sample3(1, 1, 0, 0):
            self.blanked += 1
        if self.pending is None:
            self.presented = sample3(0, 0, 0, 0)
        else:
            p_valid, blank, value = self.pending
            if not p_valid:
                self.presented = sample3(0, 0, 0, 0)
            elif blank:
                self.presented = sample3(1, 1, 0, 0)
            else:
                self.presented = sample3(1, 0, requantize(value[0], self.thresholds),
                                         requantize(value[1], self.thresholds))

        # input side: detection of the sample popped in this round
        advance(0)
        env = magnitude8(i) + magnitude8(q)
        full = valid and (magnitude8(i) >= self.full or magnitude8(q) >= self.full)
        det_any = valid and ((env << 11) > self.floor * self.mult or full)
        advance(2)
        reload = self.pre + self.post
        stretched_any = 1 if (det_any or self.count_any != 0) else 0
        stretched_full = 1 if (full or self.count_full != 0) else 0
        self.count_any = reload if det_any else max(0, self.count_any - 1)
        self.count_full = reload if full else max(0, self.count_full - 1)

        # output side of the delay line, read before this round's write
        m_valid, m_i, m_q = self.line[self.line_ptr]
        g_any = self.hist_any[DELAY - 1 - self.pre]
        g_full = self.hist_full[DELAY - 1 - self.pre]
        self.line[self.line_ptr] = (1 if valid else 0, i, q)
        self.line_ptr = (self.line_ptr + 1) % DELAY
        self.hist_any = [stretched_any] + self.hist_any[:-1]
        self.hist_full = [stretched_full] + self.hist_full[:-1]

        # floor from samples outside pulses
        advance(4)
        shift = self.floor_shift
        if m_valid and g_any:
            self.pulses += 1
        advance(5)
        if m_valid and not g_any:
            m_env = magnitude8(m_i) + magnitude8(m_q)
            diff = (m_env << 7) - self.floor
            self.floor = (self.floor + (diff >> shift)) & 0xFFFF
        advance(6)

        # AGC window; a lockout re-seeds the floor
        # settings act before the sample joins by slot 5, and words before the update by slot 9
        def agc_writes(before):
            for slot, kind, payload in sorted(agc, key=lambda e: e[0]):
                if (slot <= (9 if kind == "word" else 5)) != before:
                    continue
                if kind == "word":
                    self.agc.write_word(payload)
                else:
                    self.agc.configure(*payload)

        agc_writes(True)
        dropped = any(slot == 5 and kind == "agc" for slot, kind, _ in agc)
        seed = None if dropped else self.agc.take(m_valid, m_i, m_q, g_any)
        agc_writes(False)
        lockout = seed is not None
        if lockout:
            self.floor = seed
        advance(13)
        self.slot_values = values

        # swap on the sample that enters the notches, decided in slot 2
        for slot, addr, data in swap_writes:
            if slot <= 2:
                self.write(addr, data)
        index = (r + 2) & MASK48
        swapped = 0
        if self.armed and not self.flip_pending and ((index - self.swap_index) & MASK48) < (1 << 47):
            bank = self.banks[self.active ^ 1]
            live = self.live
            live.mode, live.step, live.en, live.adapt = bank.mode, bank.step, bank.en, bank.adapt
            live.load, live.g = bank.load, list(bank.g)
            for j in range(NOTCHES):
                if (bank.load >> j) & 1:
                    live.k[j] = bank.k[j]
            self.late = 1 if index != self.swap_index else 0
            self.flip_pending = True
            swapped = 1
        for slot, addr, data in swap_writes:
            if slot > 2:
                self.write(addr, data)

        # notch cascade
        live = self.live
        mode = live.mode
        x = [(m_i << 5) if m_valid else 0, (m_q << 5) if m_valid else 0]
        if mode == MODE_HYBRID and g_full:
            x = [0, 0]
        if mode == MODE_NOTCH:
            adapt_gate = m_valid
        elif mode == MODE_HYBRID:
            adapt_gate = m_valid and g_any and not g_full
        else:
            adapt_gate = False
        self.k_before = [list(live.k), self.k_before[0]]
        for j in range(NOTCHES):
            en = (live.en >> j) & 1
            inc = 0
            y_out = [0, 0]
            for c in range(2):
                x1, x2, y1, y2 = self.state[j][c]
                s1 = sat(x[c] + x2 - 2 * y2, 16)
                s2 = sat(x1 - y1, 16)
                t = live.g[j] * s1 + 2 * live.k[j] * s2
                y = sat((t >> 15) + y2 + ((t >> 14) & 1), 16)
                y_out[c] = y if en else x[c]
                inc += sgn(y) * sgn(s2)
                self.state[j][c] = [x[c], x1, y_out[c], y1]
            if en and (live.adapt >> j) & 1 and adapt_gate:
                live.k[j] = sat(live.k[j] - inc * (1 << live.step), 16)
            x = y_out
        self.k_after = [list(live.k), self.k_after[0]]

        # output mux and blanking
        if not m_valid:
            self.pending = (0, 0, None)
        else:
            raw = [m_i << 5, m_q << 5]
            if mode == MODE_BYPASS:
                value, blank = raw, 0
            elif mode == MODE_BLANK:
                value, blank = raw, g_any
            elif mode == MODE_NOTCH:
                value, blank = x, 0
            else:
                value, blank = (x if g_any else raw), g_full
            self.pending = (1, blank, value)
        return presented, self.agc.word, lockout, swapped
