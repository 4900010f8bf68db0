Time base registers
~~~~~~~~~~~~~~~~~~~

Offsets are from 0x01000. Offsets not listed answer with SLVERR. Bits not
listed read as 0 and ignore writes. A write to a read-only register returns
SLVERR and changes nothing.

===============  ======  =====  ===========  =======================================================
Register         Offset  Bits   Reset        Meaning
===============  ======  =====  ===========  =======================================================
INDEX_LO         0x000   31:0   0            Round index bits 31:0, read only. A read latches the
                                             high word
INDEX_HI         0x004   15:0   0            Round index bits 47:32 as latched, read only
CTRL             0x008   0      0            EPOCH_EN, measurement epochs enabled
\                        1      0            PPS_EN, 1PPS enabled
\                        2      0            PRESET, writing 1 arms a preset of the round index.
                                             Reads 1 until the preset is taken
PRESET_LO        0x00C   31:0   0            Preset index bits 31:0
PRESET_HI        0x010   15:0   0            Preset index bits 47:32
EPOCH_FIRST_LO   0x014   31:0   0            Index of the first epoch, bits 31:0
EPOCH_FIRST_HI   0x018   15:0   0            Index of the first epoch, bits 47:32
EPOCH_PERIOD     0x01C   31:0   4,092,000    Rounds between epochs. Values below 2 act as 2
EPOCH_COUNT      0x020   31:0   0            Number of the last epoch, the first is 0, read only
PPS_FIRST_LO     0x024   31:0   0            Index of the round of the first 1PPS edge, bits 31:0
PPS_FIRST_HI     0x028   15:0   0            Index of the round of the first 1PPS edge, bits 47:32
PPS_SLOT         0x02C   3:0    0            Slot of the 1PPS edge. Values above 13 never fire
PPS_PERIOD       0x030   31:0   40,920,000   Rounds between 1PPS edges. Values below 2 act as 2
PPS_WIDTH        0x034   31:0   57,288,000   High time of ``pps_o`` in core cycles. 0 acts as 1
EVENT_STATUS     0x038   3:0    0            Event marks waiting in the queue, read only
\                        8      0            OVERFLOW, a mark was lost, write 1 to clear
EVENT_LO         0x03C   31:0   0            Index bits 31:0 of the oldest mark, read only. A read
                                             removes the mark and latches EVENT_HI
EVENT_HI         0x040   15:0   0            Index bits 47:32 of the mark latched by EVENT_LO
\                        19:16  0            Slot of that mark
\                        31     0            VALID, the queue held a mark when EVENT_LO was read
===============  ======  =====  ===========  =======================================================

Writing CTRL with EPOCH_EN or PPS_EN set while it is clear starts that schedule
again from its FIRST index. A restarted epoch schedule numbers its epochs from
0 again, and EPOCH_COUNT keeps its value until the first epoch of the new
schedule. Writing it set while it is already set changes
nothing, and writing it clear stops the schedule from the next round.

When a mark is lost in the cycle in which software clears OVERFLOW, the flag
stays set. A read of EVENT_LO in the cycle in which a new mark is stored
returns the oldest mark and the new one stays queued.
