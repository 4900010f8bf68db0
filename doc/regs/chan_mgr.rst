Channel manager registers
~~~~~~~~~~~~~~~~~~~~~~~~~

Offsets are from 0x08000. Channel ``c`` has its status register at
``0x400 + 4*c`` and its slew registers at ``0x800 + 8*c`` and
``0x804 + 8*c``, for ``c`` below the build's channel count. Other offsets,
and channels at or above the channel count, answer with SLVERR. Bits not
listed read as 0 and ignore writes. A write to a read-only register or a read
of a write-only register returns SLVERR and changes nothing.

=================  ========  =====  =====  ==================================================
Register           Offset    Bits   Reset  Meaning
=================  ========  =====  =====  ==================================================
COMMIT             0x000     6:0    \-     CHANNEL, the channel to commit, write only
\                            8      \-     CMD, 0 commit, 1 disable now
CHANNELS           0x004     31:0   84/28  Channels of the build, read only
LATE_START         0x010     31:0   0      ``late_start`` events of all lanes, read only, wraps
DUMP_OVERFLOW      0x014     31:0   0      ``dump_overflow`` events, read only, wraps
DISCARDED          0x018     31:0   0      ``discarded`` events, read only, wraps
LATE_UPDATE        0x01C     31:0   0      ``late_update`` events, read only, wraps
REFUSED            0x020     31:0   0      ``refused`` events, passes that refused a code word or
                                           a code slew for a code period below 255 samples, read
                                           only, wraps
CHAN_STATUS[c]     0x400     1:0    0      State of channel ``c``, read only
\                  + 4*c     15:8   0      Generation of channel ``c``
\                            16     0      A commit is pending for channel ``c``
CODE_SLEW[c]       0x800     31:0   \-     Code slew of channel ``c``, signed, units of 2^-24
                   + 8*c                   chip, write only
CARR_SLEW[c]       0x804     31:0   \-     Carrier slew of channel ``c``, signed, units of
                   + 8*c                   2^-32 cycle, write only
=================  ========  =====  =====  ==================================================

Bytes of COMMIT, CODE_SLEW and CARR_SLEW that a write does not strobe count as
0. A COMMIT write with a channel at or above the channel count returns SLVERR
and sends nothing. So does a commit (CMD 0) whose row has ``start_chip`` above
``code.len_m1``, bit 31 of ``code_freq`` set, a code period below 255
samples (``(code.len_m1 + 1) * 2^32 < 255 * code_freq``), or ``load_freq``
clear with ``code.len_m1`` below 254, after the row has been read. A
running channel keeps its code word at a commit without ``load_freq``, and
the period test cannot check that word. A COMMIT write is answered once the
lane has taken the commit, and a slew write once the update arbiter has taken
the update record.
A refused slew access (a read, or a channel at or above the channel count)
sends nothing and is answered as fast as a CHAN_STATUS read.
CHAN_STATUS shows the lane's slot status in the cycle in which the channel
manager serves the read (cycle ``S`` under Register access timing).

The five counters add the events of every lane. A lane reports the events of
a pass in cycle ``e = h + 12``, where ``h`` is the head cycle of the pass
(correlator lane chapter, Pass pipeline). A pass counts once, however many of
its records are discarded, late or refused, and the passes of several lanes in
one cycle count one each. A counter counts an event of cycle ``e`` from cycle
``e + 2``, so a read that samples in cycle ``S`` (Register access timing)
returns the events of the passes whose head cycle is ``S - 14`` or earlier.

=============  ===================================================================
Counter        Pass that reports the event in cycle ``h + 12``
=============  ===================================================================
LATE_START     A pass that starts a channel after its start index
DUMP_OVERFLOW  A pass whose dump finds the lane's dump buffer full
DISCARDED      A pass that discards waiting records, and the first pass of the
               channel whose head cycle follows a loop slew dropped by the lane
               when it was taken or at the write-back of a pass that moved the
               reseed generation
LATE_UPDATE    A pass that applies records first seen in a round past their
               apply index
REFUSED        A pass that refuses a code word, a code slew sum or both
=============  ===================================================================

The shadow rows are at ``0x10000 + 0x100*c`` (see Shadow row). Words 0 to 18
are read and written with byte strobes. The upper half of word 18 reads as 0
and ignores writes. Words 19 to 63 read as 0, and a write to them returns
SLVERR. Every row reads as 0 after a core reset. Host accesses to this unit
are served one at a time, so a shadow write never meets a COMMIT.
