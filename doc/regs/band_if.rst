Band interface registers
~~~~~~~~~~~~~~~~~~~~~~~~

Offsets are from ``0x02000 + 0x100*b`` for band ``b``. Offsets not listed
answer with SLVERR. Bits not listed read as 0 and ignore writes. A write to a
read-only register returns SLVERR and changes nothing.

==============  ======  =====  ==========  =========================================================
Register        Offset  Bits   Reset       Meaning
==============  ======  =====  ==========  =========================================================
STATUS          0x00    0      0           RUNNING, the read side is in Run, read only
\                       1      1           IN_RESET, the FIFO's read side is closed by a reset of
                                           either side
\                       12:8   0           LEVEL, FIFO entries seen by the read side
\                       31:30  b           BAND, the band index
FAULT_COUNT     0x04    31:0   0           Fault events of every cause, recentrings included, read
                                           only, wraps
FAULT_CAUSE     0x08    7:0    0           Underflow faults, read only, wraps
\                       15:8   0           Overflow faults
\                       23:16  0           Missing-sample faults
\                       31:24  0           Band reset faults
DROP_COUNT      0x0C    31:0   0           Samples dropped at a full FIFO, read only, wraps. Each gap
                                           adds its own count, which saturates at 15
AGC             0x10    5:0    0x20        AGC word sent to ``band_agc_o[b]``. A read returns the
                                           current word, a write sets the word and the integrator
REQUANT         0x14    7:0    16          Requantizer threshold T1
\                       15:8   32          Requantizer threshold T2
\                       23:16  48          Requantizer threshold T3
STAT_WINDOW     0x18    15:0   4091        Window length in valid samples, minus one
STAT_SEQ        0x1C    31:0   0           Windows completed, read only, wraps. A read captures the
                                           three sums of the last completed window
STAT_MAG        0x20    24:0   0           Sum of ``|I| + |Q|`` of the captured window, read only
STAT_POW        0x24    31:0   0           Sum of ``I^2 + Q^2`` of the captured window, read only
STAT_FULL       0x28    16:0   0           Full-scale samples of the captured window, read only
START_LO        0x2C    31:0   0           START_INDEX bits 31:0, read only. A read latches the
                                           high word
START_HI        0x30    15:0   0           START_INDEX bits 47:32 as latched, read only
SLIP            0x34    15:0   0           Sum of the recentring shifts in samples, two's
                                           complement, saturating at -32768 and +32767, read only
\                       16     0           SATURATED, a sum saturated since the core reset, so
                                           bits 15:0 no longer hold the sum of the shifts
\                       31:24  0           RECENTRES, recentrings, wraps
RECENTRE        0x38    7:0    63          LIMIT, a top or bottom condition at more than LIMIT
                                           consecutive round starts recentres the band
AGC_CTRL        0x3C    0      0           LOOP, 1 runs the AGC loop, 0 leaves the word to the host
\                       11:8   12          WINDOW, the AGC window is ``2^WINDOW`` valid samples
\                       23:16  16          GAIN, integrator gain per unit of error
AGC_TARGET      0x40    8:0    40          TARGET, mean ``|I| + |Q|`` the loop aims at
LOCKOUT         0x44    15:0   2048        LIMIT, a window with more flagged samples locks out
LOCKOUTS        0x48    31:0   0           Lockout windows, read only, wraps
AGC_ACC         0x4C    17:0   0x20000     AGC integrator, the word is bits 17:12, read only
==============  ======  =====  ==========  =========================================================

STAT_MAG, STAT_POW and STAT_FULL return the values captured by the last read
of STAT_SEQ, so software reads STAT_SEQ first and the three sums of that window
after it. A sample is full scale when its I or its Q is -128 or +127.

A write to STAT_WINDOW restarts the window and clears the running sums. When it
falls in the cycle in which a window completes, the write wins and that window
is not captured. A write to AGC is sent to the band domain even when it repeats
the current value.

START_INDEX is set when the first sample after a start is presented and moves
only by recentrings, by minus their shift. SLIP and RECENTRES count only
recentrings. A band reset restarts the band and sets START_INDEX afresh, and
leaves both unchanged. A RECENTRE write applies from the next round start, and
a write of 0 recentres at the first round start that meets a condition.
