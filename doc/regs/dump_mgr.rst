Dump manager registers
~~~~~~~~~~~~~~~~~~~~~~

Offsets are from 0x05000. Channel ``c`` has its integration control register
at ``0x100 + 4*c`` for ``c`` below the build's channel count. Other offsets
answer with SLVERR. Bits not listed read as 0 and ignore writes.

=================  ======  =====  ==========  ==========================================================
Register           Offset  Bits   Reset       Meaning
=================  ======  =====  ==========  ==========================================================
DUMP_CTRL          0x000   0      0           PROMPT_EN, prompt records are written
\                          31     0           CLEAR_STATS, writing 1 clears the six counters, reads 0
DUMP_STATUS        0x004   6:0    0           Records in the prompt FIFO, read only
DUMPS_FORWARDED    0x008   31:0   0           Dumps taken by the loop engine, read only, wraps
PROMPT_DROPS       0x00C   31:0   0           Prompt records dropped at a full FIFO, read only, wraps
INTCTL_POSTS       0x010   31:0   0           Integration-control records posted, read only, wraps
INTCTL_DEFERRED    0x014   31:0   0           Waiting records replaced by a newer post, read only, wraps
SYNC_GAINED        0x018   31:0   0           Synchronizations declared, read only, wraps
SYNC_LOST          0x01C   31:0   0           Synchronizations lost by the sign check, read only, wraps
PROMPT_MASK0       0x020   31:0   all ones    Prompt records of channels 0 to 31
PROMPT_MASK1       0x024   31:0   all ones    Prompt records of channels 32 to 63
PROMPT_MASK2       0x028   31:0   all ones    Prompt records of channels 64 to 95
INTCFG[c]          0x100   4:0    1           PERIODS, integration length in code periods, 1 to 20
\                  + 4*c   12:8   0           PHASE, period count modulo PERIODS at which
                                              integrations close, below PERIODS
\                          16     0           ENABLE, integration-control updates are posted
SYNCCFG[c]         0x300   1:0    0           MODE, 0 off, 1 secondary code, 2 data bits
\                  + 4*c   2      0           DATA, a secondary code cycle may be inverted by data
\                          7:4    0           CONFIRM, periods with one candidate left, 1 to 15
\                          14:8   0           LEN_M1, secondary code length or periods per bit,
                                              minus one
\                          19:16  0           LOSS, net mismatches that lose the sync, 1 to 15
\                          25:20  0           BITS, bits counted before the bins are judged
\                          31:26  0           THRESH, smallest largest bin that declares bit sync
SYNC_STATUS[c]     0x500   0      0           SYNCED, read only
\                  + 4*c   1      0           POL, polarity of the synced signal (1 inverted),
                                              read only
SECCODE[c][w]      0x800   31:0   none        Bits 32*w to 32*w + 31 of the secondary code,
\                  + 16*c                     write only, word 0 to 3
\                  + 4*w
=================  ======  =====  ==========  ==========================================================

A write of SYNCCFG is refused with SLVERR and changes nothing when MODE is 3,
when MODE is 1 and LEN_M1, CONFIRM or LOSS is 0, or when MODE is 2 and LEN_M1
is 0 or above 19, or LOSS, BITS or THRESH is 0. A read of SECCODE, and a write
of it without all four byte strobes, return SLVERR. A write of SYNCCFG or
SECCODE answered in cycle ``A`` applies to every dump taken in cycle ``A - 1``
or later and restarts that channel's synchronization at its first such dump.
Synchronization is specified in the interface chapter.

Mask bits of channels that the build does not have read as 0 and ignore
writes. A write of INTCFG whose result would have PERIODS outside 1 to 20 or
PHASE not below PERIODS returns SLVERR and changes nothing. A write to a
read-only register returns SLVERR. When a CLEAR_STATS write and a counter
increment fall in the same cycle, the counter reads 0 afterwards. Like a
SYNCCFG write, an INTCFG write answered in cycle ``A`` applies to every dump
taken in cycle ``A - 1`` or later.

The counters count an event of cycle ``e`` as the interface specification
gives under Register access timing. For a dump taken from its lane in cycle
``t``, the event cycle of each counter is this.

=================  =========================================================================
Counter            Event cycle ``e``
=================  =========================================================================
DUMPS_FORWARDED    The cycle in which the loop engine takes the dump (``dump_valid_o`` and
                   ``dump_ready_i`` high), ``t + 1`` at the earliest
PROMPT_DROPS       ``t + 2``, when the dump's prompt record finds the FIFO full
INTCTL_POSTS       ``t + 6``, when the dump's post is decided
INTCTL_DEFERRED    ``t + 6``, when the dump's post replaces a waiting record
SYNC_GAINED        ``t + 6``, when the dump declares sync
SYNC_LOST          ``t + 6``, when the dump loses sync
=================  =========================================================================
