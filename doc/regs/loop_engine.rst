Loop engine
~~~~~~~~~~~

Channel ``c`` has a 512-byte block at ``0x20000 + 0x200*c``. Blocks of channels
that the build does not have are not decoded and return DECERR. Unlisted
offsets inside a channel's block return SLVERR. Reserved bits
read as 0 and ignore writes. A write of CTRL, AID or NOM takes effect for the
channel's dumps issued in the cycle of the unit's answer or later. A
coefficient write is carried out in the issue phase (Register access timing),
and a read returns the value last written.

================  ==========  ======  ==================================================
Offset            Name        Access  Fields
================  ==========  ======  ==================================================
0x000             CTRL        RW      ``ENABLE`` [0], ``CARR_MODE`` [2:1], ``CODE_EN`` [3],
                                      ``COSTAS`` [4], ``SET`` [6:5], ``BUMP_COUNT`` [15:8],
                                      ``LONG_SET`` [17:16], ``LONG_EN`` [18]
0x004             AID         RW      Aiding scale, code rate over carrier frequency times
                                      2^22 [15:0]
0x008             NOM         RW      Nominal code rate word, chips per sample times 2^32
                                      [31:0]
0x100 + 0x20*s    COEF[s][j]  RW      Coefficient ``j`` (0 to 6) of set ``s`` (0 to 3) at
+ 4*j                                 ``+4*j``: mantissa [15:0], shift [20:16]
================  ==========  ======  ==================================================

``CTRL`` resets to 0. ``CARR_MODE`` is 0 for open, 1 for PLL, 2 for FLL-assisted
PLL and 3 for FLL. ``SET`` is the coefficient set of dumps of one code period,
and ``LONG_SET`` that of longer dumps while ``LONG_EN`` is set (the rule is in
the loop engine chapter, Coefficients). The coefficients ``j`` are ``K1``, ``K2``, ``K3``, ``KF1``,
``KF2``, ``KC1`` and ``KC2`` in that order. Offset ``0x11C + 0x20*s`` is unused.
``AID``, ``NOM`` and the coefficients have no reset value.

The global registers are at ``0x2F000``. Other offsets in that page return SLVERR.

======  ==========  ======  ============================================================
Offset  Name        Access  Fields
======  ==========  ======  ============================================================
0x000   STATUS      RO      Input queue entries [6:0], dumps in the pipeline [12:8],
                            output queue entries [20:16]
0x004   ERROR       W1C     ``LATE`` [0], set by a late update
0x008   UPDATES     RO      Update records sent, modulo 2^32
0x00C   SKIPPED     RO      Dumps consumed without an update record, modulo 2^32
0x010   LATE_COUNT  RO      Late update records, modulo 2^32
0x014   JUMPS       RO      Bump-jump slews sent, modulo 2^32
0x018   SLACK_MIN   RW      Smallest ``apply_index - round_i.index`` of a sent update,
                            signed [15:0], computed modulo 2^16. Resets to 0x7FFF, and
                            any write sets it to 0x7FFF
0x01C   QUEUE_MAX   RW      Largest input queue occupancy [6:0]. Resets to 0, and any
                            write sets it to 0
======  ==========  ======  ============================================================

The counters reset to 0 and keep counting while they are read. UPDATES,
LATE_COUNT and JUMPS count a record that the update arbiter takes in cycle
``e`` from cycle ``e + 2``, and ``ERROR.LATE`` is set from ``e + 2`` too.
SKIPPED counts a dump that sends no record (loop engine chapter, Updates)
from cycle ``i + 50``, where ``i`` is the cycle in which the dump is issued
(interface specification, Delivery of update records). A read returns the
counts of the cycle in which it samples (``U`` under Register access timing). When a host
write and a hardware update meet on ``SLACK_MIN`` or ``QUEUE_MAX`` in one cycle,
the host write wins. When a late update sets ``ERROR.LATE`` in the cycle of a
write of 1 to it, the bit stays set.
