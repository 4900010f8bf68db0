Mitigation registers
~~~~~~~~~~~~~~~~~~~~

Offsets are from ``0x03000`` for band B and ``0x03800`` for band C. The small
build has no band C, and its half of the window answers DECERR. Offsets not
listed answer with SLVERR. Bits not listed read as 0 and ignore writes. A write
to a read-only register returns SLVERR and changes nothing. A register access
is answered two cycles after the request reaches the unit.

==============  ======  =====  ==========  =========================================================
Register        Offset  Bits   Reset       Meaning
==============  ======  =====  ==========  =========================================================
STATUS          0x00    0      0           ACTIVE, the bank that is active, read only
\                       1      0           ARMED, a swap is armed
\                       2      0           LATE, the last swap applied after SWAP_INDEX
\                       5:4    0           MODE of the samples entering the notches
SWAP            0x04    0      0           ARM. Writing 1 arms a swap at SWAP_INDEX and clears LATE,
                                           writing 0 disarms
SWAP_LO         0x08    31:0   0           SWAP_INDEX bits 31:0. A read latches the high word.
                                           SLVERR while armed
SWAP_HI         0x0C    15:0   0           SWAP_INDEX bits 47:32 as latched. SLVERR on a write while
                                           armed
DETECT          0x10    7:0    0x40        MULT, detection threshold over the floor, 4 fraction bits
\                       15:8   127         FULL, a component at or above it in magnitude is full scale
\                       19:16  8           SHIFT, floor update shift
GUARD           0x14    4:0    16          PRE, samples blanked before a detection
\                       15:8   16          POST, samples blanked after a detection
FLOOR           0x18    15:0   0x0800      Noise floor, mean ``|I| + |Q|`` with 7 fraction bits.
                                           A write replaces it
PULSES          0x1C    31:0   0           Valid samples flagged as pulse, read only, wraps
BLANKED         0x20    31:0   0           Samples presented blanked, read only, wraps
SWAPS           0x24    31:0   0           Swaps applied, read only, wraps
K_LIVE0..3      0x30    15:0   0           K of notch 0 to 3 as it stands in the cycle of the read,
                                           4 bytes apart, read only
BANK_CTRL       0x40    1:0    0           Standby bank: MODE, 0 bypass, 1 blank, 2 notch, 3 hybrid
\                       7:4    4           STEP, adaptation step is ``2^STEP``
\                       11:8   0           EN, notch enables
\                       15:12  0           ADAPT, notch adaptation enables
\                       19:16  0xF         LOAD, a swap loads K of these notches
BANK_K0..3      0x44    15:0   0           Standby bank: K of notch 0 to 3, 8 bytes apart, signed,
                                           14 fraction bits
BANK_G0..3      0x48    14:0   0x7E00      Standby bank: G of notch 0 to 3, 8 bytes apart, 15
                                           fraction bits
ACTIVE_CTRL     0x80    19:0               Active bank, same layout as 0x40 to 0x60, read only
ACTIVE_K0..3    0x84    15:0
ACTIVE_G0..3    0x88    14:0
==============  ======  =====  ==========  =========================================================

While a swap is armed, writes to the standby bank, SWAP_LO and SWAP_HI return
SLVERR. K_LIVE shows the adapted values, and a bank's K is only the value a
swap loads. The cycles in which a step or a load changes K_LIVE are given in
the mitigation chapter, section Time sharing.

A read is taken in the cycle after its request reaches the unit and returns the
values of that cycle. The counters change as follows, and a read taken in the
cycle before the one given misses the change.

==========  ===================================================  =====================
Counter     Counts                                               New value from
==========  ===================================================  =====================
PULSES      A valid sample flagged ``pulse``, in the round that  Slot 5 of that round
            reads it from the delay line
BLANKED     A blanked sample, at the end of the round before     Slot 0 of the round
            the one that presents it                             that presents it
SWAPS       A swap, at the bank flip in slot 6 of the round      Slot 7 of that round
            after its decision
==========  ===================================================  =====================
