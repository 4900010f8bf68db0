Ring DMA registers
~~~~~~~~~~~~~~~~~~

Offsets are from 0x04000. Ring ``r`` (0 measurement, 1 prompt, 2 acquisition)
has its block of eight registers at ``0x40*r``. Other offsets answer with SLVERR.
Bits not listed read as 0 and ignore writes. Byte strobes apply to every
writable register, and the checks below are made on the value after the merge.

==============  ===========  =====  =====  ==========================================================
Register        Offset       Bits   Reset  Meaning
==============  ===========  =====  =====  ==========================================================
BASE_LO         0x40*r+0x00  31:3   0      Ring base address, bits 31:3
BASE_HI         0x40*r+0x04  7:0    0      Ring base address, bits 39:32
SIZE            0x40*r+0x08  31:3   0      Ring size in bytes, at least 64
WR              0x40*r+0x0C  31:3   0      Write offset in bytes, read only
RD              0x40*r+0x10  31:3   0      Read offset in bytes, written by software
CTRL            0x40*r+0x14  0      0      ENABLE, records are taken while set
\                            1      0      ERR_CLEAR, writing 1 restarts a stopped ring, reads 0
STATUS          0x40*r+0x18  0      0      STOPPED, the ring took an error response, read only
\                            2:1    0      RESP, the response that stopped the ring, read only
\                            3      0      CLEAR_PENDING, a restart waits for BUSY to fall, read only
\                            4      0      BUSY, records of the ring are admitted and not finished,
                                           read only
DROPS           0x40*r+0x1C  31:0   0      Records not written, read only, saturates
MEAS_SKIPS      0x0C0        31:0   0      Measurement epochs skipped, read only, saturates
==============  ===========  =====  =====  ==========================================================

Bits 2:0 of BASE_LO, SIZE and RD are ignored on a write and read as 0.

BASE_LO, BASE_HI and SIZE can be written only while ENABLE is clear and BUSY is
clear. A write at another time returns SLVERR and changes nothing. A SIZE write
below 64 returns SLVERR. A SIZE write that is taken also sets WR, RD and the
internal reservation offset to 0. An RD write of a value not below SIZE returns
SLVERR. Writes to WR, STATUS, DROPS and MEAS_SKIPS return SLVERR.

A write reaches the ring two cycles after its request reaches the unit, and the
unit answers a cycle later. A record taken by the ring in the cycle in which
the write reaches it, or earlier, sees the old value of RD, SIZE or CTRL.
After an RD or SIZE write the ring takes no record for two cycles, and every
later record sees the new value (Register access timing). An ERR_CLEAR written while the ring is not stopped is ignored.
