Global registers
~~~~~~~~~~~~~~~~

Offsets are from 0x00000. Other offsets in the 4 KiB window answer with SLVERR.
Bits not listed read as 0 and ignore writes. A write to a read-only register and
a read of IRQ_SET return SLVERR and change nothing.

==============  ======  =====  ===========  ========================================================
Register        Offset  Bits   Reset        Meaning
==============  ======  =====  ===========  ========================================================
ID              0x000   31:0   0x43534847   Block identifier, read only
VERSION         0x004   31:0   0x00010000   Major version (31:16) and minor version (15:0), read only
BUILD           0x008   3:0    build        Bands, read only
\                       7:4    build        Correlator lanes, read only
\                       15:8   build        Channels, read only
\                       19:16  build        FFT pipelines, read only
\                       31:20  build        Acquisition MAC lanes, read only
SCRATCH         0x00C   31:0   0            Free for software
IRQ_PENDING     0x010   15:0   0            Pending bit per source, write 1 to clear
IRQ_ENABLE      0x014   15:0   0            Enable bit per source
IRQ_STATUS      0x018   15:0   0            IRQ_PENDING and IRQ_ENABLE, read only
IRQ_SET         0x01C   15:0   \-           Writing 1 sets the pending bit, write only
IRQ_OUT         0x020   4:0    0            Levels of ``irq_o``, read only
REG_TIMEOUTS    0x024   15:0   0            Unit accesses ended by the timeout, read only, saturates
==============  ======  =====  ===========  ========================================================

BUILD reads 0x40045463 in the large build and 0x10011C22 in the small build.
The source bits of IRQ_PENDING, IRQ_ENABLE, IRQ_STATUS and IRQ_SET follow the
interrupt table. Byte strobes apply to every writable register, so a clearing
or setting write touches only the bits of its enabled bytes.

A source pulse in the same cycle as a write that clears its pending bit leaves
the bit set. A pulse and an IRQ_SET write in the same cycle both set their bits.
