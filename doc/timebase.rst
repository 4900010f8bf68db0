Time base
=========

``csh_timebase`` counts slots and rounds and broadcasts them to every unit on
``round_o``. It also schedules the measurement epochs and the 1PPS output and
timestamps event marks. Everything runs on the core clock.

Ports
-----

=====================  =====  ==========  ==================================================
Port                   Dir    Type        Description
=====================  =====  ==========  ==================================================
clk_i                  in     logic       Core clock
rst_ni                 in     logic       Core reset, active low, released synchronously
reg_req_i              in     reg_req_t   Register request, window 0x01000
reg_rsp_o              out    reg_rsp_t   Register response
round_o                out    round_t     Index, slot, start and measurement epoch flag
epoch_count_o          out    32 bits     Number of the last measurement epoch
event_mark_i           in     logic       Event mark, asynchronous
pps_o                  out    logic       1PPS output
irq_pps_o              out    logic       One-cycle pulse when ``pps_o`` rises
irq_event_mark_o       out    logic       One-cycle pulse per stored event mark
irq_event_overflow_o   out    logic       One-cycle pulse per lost event mark
=====================  =====  ==========  ==================================================

Every field of ``round_o`` comes from a register. The first cycle after the
core reset is released is slot 0 of round 0.

Round counter
-------------

The slot counter runs from 0 to 13 and ``round_o.start`` is high in slot 0.
The 48-bit index changes only into slot 0 and is constant over a round. The
next index is built one 16-bit part per cycle in slots 0, 1 and 2, each part
taking the carry registered by the part below, so no carry chain is longer
than 16 bits. In slot 12 the next index, or the preset value when a preset is
armed, is registered, and in slot 13 it is loaded.

Preset
~~~~~~

PRESET_LO and PRESET_HI hold a 48-bit value, and writing CTRL with PRESET set
arms it. An armed preset becomes the index of the next round when it is armed
by slot 11 of the current round, that is when the CTRL write request is first
presented to the unit in slots 0 to 11. A write presented in slot 12 or 13
takes effect one round later. CTRL.PRESET reads 1 until then. The value
loaded is the one PRESET_LO and PRESET_HI hold in slot 12. An arming write
presented in slot 13 of the round that takes a preset is kept, so the next
round takes the preset value again.

The preset is meant for tests that start near a carry (2^24 or 2^47) and for
aligning the index to an outside time. It moves only the round index. Start
and apply indices, SWAP_INDEX, ACQ_START and START_INDEX keep their values, and
the epoch and 1PPS schedules keep counting rounds once they have found their
first round. The interface specification gives the effect on running channels,
waiting records and the other units (Registers, Preset of the round index).

Measurement epochs
------------------

While CTRL.EPOCH_EN is set, the round with index EPOCH_FIRST is the first
epoch, and from then on every EPOCH_PERIOD-th round is an epoch. The first
epoch is found by comparing the next index with EPOCH_FIRST in slot 12, and
later epochs by a down-counter of rounds that is reloaded at each epoch, so
there is no division. ``round_o.meas_epoch`` is high for all 14 cycles of an
epoch round. ``epoch_count_o`` changes into slot 0 of each epoch round, holds
the number of that epoch (0 for the first) and stays until the next epoch.

EPOCH_FIRST must be at least two rounds after the round in which EPOCH_EN is
set. An EPOCH_FIRST that has already passed gives no epoch until the index
wraps at 2^48. An EPOCH_PERIOD write that acts by slot 13 of the round before
an epoch sets the period that starts at that epoch, and a later one the
period after the next epoch.

1PPS
----

The 1PPS schedule works the same way with PPS_FIRST and PPS_PERIOD. A
PPS_PERIOD write that acts by slot 13 of the round before a 1PPS round sets the
period that starts at that round, and a later one the period after the next
1PPS round. In every
scheduled round, ``pps_o`` rises in the cycle whose slot is PPS_SLOT, that is
the cycle in which ``round_o.slot`` equals PPS_SLOT, and stays high for
PPS_WIDTH core cycles. ``irq_pps_o`` pulses in that same cycle. A rise while
``pps_o`` is still high restarts the width and pulses the interrupt again, so
PPS_WIDTH should be shorter than the period. With the reset values the pulse
is 100 ms wide once per second (40,920,000 rounds), and PPS_FIRST must be set
before PPS_EN.

Event marks
-----------

``event_mark_i`` passes through ``csh_sync2`` and a rising edge is detected
in the core domain. The mark is stamped with ``round_o.index`` and
``round_o.slot`` of the cycle in which the edge is detected and stored in a
four-entry queue, and ``irq_event_mark_o`` pulses. When the queue is full the
mark is lost, EVENT_STATUS.OVERFLOW is set and ``irq_event_overflow_o`` pulses.

The stamp is two core cycles after the cycle during which the input rose, that
is the cycle that ends with the first clock edge that samples it high.
Subtracting two slots from the stamp, with a borrow from the index past slot
0, gives that cycle. As with any synchronizer, an edge that arrives close to
a clock edge can be stamped one cycle later. The input must stay high and low
for at least two core cycles each for every edge to be seen.

For a mark stamped in cycle ``d``, EVENT_STATUS counts it from ``d + 1`` and
``irq_event_mark_o`` pulses in ``d + 1``, so the host interface shows it in
IRQ_PENDING from ``d + 2`` and on ``irq_o[4]`` from ``d + 3`` when it is
enabled. A mark lost in cycle ``d`` sets EVENT_STATUS.OVERFLOW from ``d + 1``
and pulses ``irq_event_overflow_o`` in ``d + 1``. Counted from the cycle
during which the input rose, the event-mark interrupt pulse is three cycles
later.

Verification
------------

The time base testbench (``make test-timebase``) compares ``round_o``,
``meas_epoch``, ``epoch_count_o``, ``pps_o`` and ``irq_pps_o`` with a reference
of its own in every cycle. It presets the index across the carries at 2^16,
2^24, 2^32, 2^47 and 2^48 and presents a preset in each of the 14 slots. It
runs epochs near the 2^47 carry with periods of 3, 1 (acting as 2) and 41, and
1PPS in slots 0, 13 and 6 with widths of 1, 40 and 9 cycles. A restarted
epoch schedule must read the old EPOCH_COUNT before its first epoch and number
from 0. EPOCH_PERIOD and PPS_PERIOD writes are presented in slot 12 and in
slot 13 of the round before a scheduled round, and the reference takes the
new period from that round and from the next scheduled round. It reads back
event marks raised in the middle of a cycle, across a round boundary, and six
marks into the queue of four, and checks that the interrupt of every mark,
stored or lost, pulses in the cycle after its stamp.
