Acquisition registers
~~~~~~~~~~~~~~~~~~~~~

Offsets are from 0x07000. CODE_MEM[w] is at ``0x800 + 4*w`` for ``w`` below
320. Other offsets answer with SLVERR. Bits not listed read as 0 and ignore
writes. A write to a read-only register or a read of a write-only register
returns SLVERR and changes nothing. The unit answers every access in the cycle
after the request reaches it, and a read returns the register as it stands in
the cycle in which the request reaches the unit.

================  ======  =====  ======  ==========================================================
Register          Offset  Bits   Reset   Meaning
================  ======  =====  ======  ==========================================================
ACQ_CMD           0x000   0      \-      START, 1 starts a search, write only
\                         1      \-      ABORT, 1 ends the running search, write only
ACQ_STATUS        0x004   2:0    0       STATE of the engine (table below), read only
\                         3      0       BUSY, STATE is not 0
\                         4      0       DETECTED of the last record
\                         5      0       INVALID of the last record
\                         8:6    0       HANDOFF, handoff result of the last record
\                         31:16  0       SEARCHES, records offered to the ring, wraps
ACQ_CODE          0x008   13:0   1022    LEN_M1, code length in chips minus one
\                         16     0       BOC, the code has BOC(1,1) shaping
ACQ_SEARCH        0x00C   4:0    0       NONCOH_M1, noncoherent milliseconds minus one, 0 to 19
\                         8      0       WINDOWED, search HYP_FIRST to HYP_FIRST + HYP_COUNT_M1
\                         9      0       HANDOFF, hand a detection off to HANDOFF_CHAN
\                         10     0       DRIFT, code drift compensation of the search core
\                         11     0       NOW, the capture starts without waiting for ACQ_START
\                         17:16  0       BAND, band of the capture
\                         27:24  6       SHIFT, right shift of the requantization, 0 to 15
ACQ_WINDOW        0x010   15:0   0       HYP_FIRST, first hypothesis of a windowed search
\                         31:16  0       HYP_COUNT_M1, hypotheses of a windowed search minus one
ACQ_DRIFT         0x014   15:0   0       DRIFT_PER_BIN, signed, passed to the search core
ACQ_CENTRE        0x018   31:0   0       Centre frequency word, signed, cycles per sample times 2^32
ACQ_THRESHOLD     0x01C   15:0   0x0100  Detection threshold, unsigned 12.4 fixed point (16.0)
ACQ_START_LO      0x020   31:0   0       Sample index of the capture start, bits 31:0
ACQ_START_HI      0x024   15:0   0       Sample index of the capture start, bits 47:32
ACQ_CODE_FREQ     0x028   31:0   0       Nominal code frequency word, chips per sample times 2^32
ACQ_AID           0x02C   31:0   0       Code to carrier frequency ratio, unsigned, times 2^32
ACQ_HANDOFF_CHAN  0x030   6:0    0       Channel that a handoff starts
ACQ_MARGIN        0x034   23:0   0       Rounds from the end of the capture to the handoff start
ACQ_CAP_INDEX_LO  0x040   31:0   0       Sample index of snapshot sample 0, bits 31:0, read only
ACQ_CAP_INDEX_HI  0x044   15:0   0       Bits 47:32, latched by the read of ACQ_CAP_INDEX_LO
ACQ_CAP_BLANKED   0x048   19:0   0       Blanked round samples taken by the capture, read only
ACQ_HO_INDEX_LO   0x050   31:0   0       Start index of the last handoff, bits 31:0, read only
ACQ_HO_INDEX_HI   0x054   15:0   0       Bits 47:32, latched by the read of ACQ_HO_INDEX_LO
ACQ_HO_CHIP       0x058   13:0   0       Start chip of the last handoff, read only
ACQ_HO_FRAC       0x05C   31:0   0       Start chip fraction of the last handoff, read only
ACQ_HO_CARR       0x060   31:0   0       Carrier frequency word of the last handoff, read only
ACQ_HO_CODE       0x064   31:0   0       Code frequency word of the last handoff, read only
CODE_MEM[w]       0x800   31:0   \-      Chips ``32*w`` to ``32*w + 31`` of the search code, chip
                  + 4*w                  ``32*w + k`` in bit ``k``, 1 for -1, write only
================  ======  =====  ======  ==========================================================

======  ============  ===========================================================
STATE   Name          Engine
======  ============  ===========================================================
0       idle          No search. START and CODE_MEM writes are accepted
1       wait          Capture armed, waiting for its first round
2       capture       Taking round samples into the snapshot
3       search        The search core runs
4       detect        Detection decision
5       handoff       Handoff values computed and sent to the channel manager
6       record        Record offered to the acquisition ring
7       abort         Waiting for the search core to stop after ABORT
======  ============  ===========================================================

Bytes of ACQ_CMD and CODE_MEM that a write does not strobe count as 0. The
other read-write registers take only the strobed bytes. A START write while
STATE is not 0 returns SLVERR. So does a START write whose configuration is
refused, with any of:

* BAND at or above the build's band count,
* ACQ_CODE other than the five supported cases of the search table,
* NONCOH_M1 above 19,
* WINDOWED set and HYP_FIRST or HYP_COUNT_M1 at or above the snapshot samples
  per millisecond (a window may wrap from the last hypothesis to 0),
* HANDOFF set and HANDOFF_CHAN at or above the build's channel count.

A refused START changes nothing. A write with ABORT set is never refused and
ignores START. It ends the search when STATE is 1, 2 or 3, and has no effect
in the other states. A CODE_MEM write while STATE is not 0 returns SLVERR and
changes nothing.

The read-write registers are never written by the hardware. A START takes a
copy of all of them, so a write during a search applies to the next search.
The read-only registers change only at the events given in the acquisition
chapter (ACQ_STATUS when a record is taken or the state moves, ACQ_CAP_*
when a capture is armed and while it runs, ACQ_HO_* when a handoff is
computed). ACQ_START_HI reads the register directly, because the hardware
never changes ACQ_START.
