Lock and C/N0 registers
~~~~~~~~~~~~~~~~~~~~~~~

Offsets are from 0x06000. Channel ``c`` has its status register at
``0x100 + 4*c`` for ``c`` below the build's channel count. Other offsets answer
with SLVERR. Bits not listed read as 0 and ignore writes.

==============  ======  =====  ======  ==========================================================
Register        Offset  Bits   Reset   Meaning
==============  ======  =====  ======  ==========================================================
LOCK_CTRL       0x000   2:0    5       WINDOW_LOG2, a window holds 2^WINDOW_LOG2 used dumps
\                       10:8   3       LOCK_COUNT, hysteresis count of the lock flags, 1 to 7
\                       31     0       CLEAR_STATS, writing 1 clears the three counters, reads 0
CN0_THRESH      0x004   15:0   0x1C00  Code lock threshold, dB-Hz in unsigned 8.8 (28.0)
CARR_THRESH     0x008   7:0    64      Carrier lock fraction, in 1/256
FREQ_THRESH     0x00C   7:0    64      Frequency lock threshold, tangent in 1/256
LOCK_UPDATES    0x010   31:0   0       Update records made, read only, wraps
LOCK_SKIPPED    0x014   31:0   0       Dumps skipped as truncated or invalid, read only, wraps
LOCK_LOST       0x018   31:0   0       Waiting records replaced by a newer one, read only, wraps
LOCK_STATUS[c]  0x100   15:0   0       C/N0 of channel c, dB-Hz in unsigned 8.8, read only
\               + 4*c   19:16  0       Lock flags of channel c, read only: carr_lock (16), freq_lock,
                                       code_lock, sync (19)
==============  ======  =====  ======  ==========================================================

A write of LOCK_CTRL with LOCK_COUNT equal to 0 returns SLVERR and changes
nothing. A write to a read-only register returns SLVERR. A CLEAR_STATS write
clears every event up to the cycle in which its request reaches the unit, and
the counters count every later event (Register access timing). For a dump
presented to the unit in cycle ``f`` (cycle 0 of the pipeline, the cycle in
which the loop engine takes it), a skipped dump is an event of cycle
``f + 2`` for LOCK_SKIPPED, and a record queued, with the waiting record it
replaces, is an event of cycle ``f + 20`` for LOCK_UPDATES and LOCK_LOST.
LOCK_STATUS shows the values of the channel's last update record, or 0 after a restart.
