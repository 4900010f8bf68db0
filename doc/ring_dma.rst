Ring DMA
========

``csh_ring_dma`` writes three rings in system memory through one AXI4 write
master: ring 0 takes measurement records, ring 1 prompt records and ring 2
acquisition records. The formats of the records are given in the interface
specification. Parameters are ``NumBands`` and ``NumLanes`` of the build.

=====================  =============================================================
Submodule              Contents
=====================  =============================================================
``csh_ring_ptr``       Configuration, pointers, free space, stop and drop count of one ring
``csh_ring_meas``      Epoch decision, lane buffer hold, header and entry reads
``csh_ring_burst``     Splitting of one record into bursts, address channel
``csh_ring_fifo``      Queues for prompt and acquisition records, data words, bursts
=====================  =============================================================

Rings and free space
--------------------

A ring is the byte range from its base to base plus SIZE. WR is the offset
after the last record written completely, RD the offset after the last record
software has read. Inside the block a third offset, the reservation, marks the
end of the records that have been admitted. Free space is
``SIZE - 8 - ((reservation - RD) mod SIZE)``, so one 8-byte word always stays
empty and a full ring differs from an empty one. The modulo is done with a
compare and a subtraction.

A record is admitted when its ring is enabled, is not stopped and has free
space for the whole record. Its start is the reservation, which then moves on
by the record length and wraps at SIZE. A record that cannot be admitted is
dropped and counted in DROPS. Nothing is ever written over data between RD and
WR. A record can wrap at the ring end and continues at the base.

The free space and the next reservation are computed in two pipeline stages
from registered offsets. Every sum is split into a low part of 15 bits and a
high part, which the first stage adds apart, and the second stage resolves the
carry of the low part. A ring has a pointer change in every cycle in which it
admits a record, restarts (Error responses) or an RD or SIZE write reaches it
(Register access), whether or not the value changes. In the two cycles after
a pointer change the ring takes no record, neither to admit nor to drop it.

Software reads records from RD up to WR, then writes RD past them. RD must only
move forward over records that the ring has written.

Record sources
--------------

Prompt and acquisition records arrive with a valid and ready handshake. A
record is taken when it will be dropped or when the ring's queue (four prompt
records, two acquisition records) has room, so a record never waits for ring
space. ``prompt_ready_o`` and ``acq_ready_o`` are low in the two cycles after
a pointer change of their ring and otherwise high unless the ring would
admit the record and its queue is full. A record is taken in the cycle of its
handshake, and it is admitted or dropped in that cycle by the ring's CTRL,
stop flag, pointers and SIZE as they stand in it.

The measurement record is decided at the round where ``round_i.start`` and
``round_i.meas_epoch`` are high. If ``meas_hold_o`` is high at that round, the
lanes keep the previous epoch's entries and the epoch is skipped: it is counted
in MEAS_SKIPS and in the skip count of the next header, and
``irq_meas_skipped_o`` pulses. Otherwise the record is admitted or dropped by
the rules above, in the cycle of the decision, which is the record's take. The
decision is taken in the first cycle, from the epoch round's first cycle on,
that is not one of the two cycles after a pointer change of ring 0. A pointer
change in the cycle before the epoch round therefore delays it by two cycles,
and one two cycles before by one.
An admitted record raises ``meas_hold_o`` in the cycle after the decision. A
dropped one leaves it low.

The header takes ``round_i.index`` and ``epoch_count_i`` of the epoch round.
Its band fault bit ``b`` is set when ``band_fault_i[b]`` pulsed in any cycle
after the previous epoch round, up to and including this one, and the
collection restarts at every epoch round, skipped or not. Its skip count holds
the epochs skipped since the last admitted record (16 bits, saturating) and
restarts from 0 when a record is admitted.

The entries are read no earlier than the round with index epoch plus 2. A read
drives ``meas_rd_en_o`` with a slot on ``meas_rd_slot_o``, and every lane
returns that slot's entry on ``meas_rd_data_i`` in the next cycle. Only the
entry of the lane being written is kept, so the reads go lane by lane and
slot by slot, in channel order, one read per five words. ``meas_hold_o`` falls
in the second cycle after the last read. An AXI stall slows the reads and can
make later epochs skip, but never stalls the lanes.

Writing
-------

Admitted records are written one at a time, with the measurement record first
once its entries may be read, then acquisition, then prompt records. A record
whose ring has stopped since it was admitted is dropped at this point and
counted.

Each record is split into INCR bursts of 8-byte beats. A burst ends at the end
of the record, after 16 beats, at a 4 KiB boundary or at the ring end,
whichever comes first, and the next burst of the record starts at the ring base
after the ring end. Up to eight bursts are outstanding. The write data of a
burst is sent only after its address handshake, in address order, with all
strobes on. ``m_axi_bready_o`` is high while any burst is outstanding.

Responses come back in address order because every burst uses ID 0. WR moves
to the end of a record when its last burst answers OKAY, provided the ring has
not stopped, and ``irq_meas_written_o`` or ``irq_prompt_written_o`` pulses for
rings 0 and 1 (an acquisition record raises no interrupt).

Error responses
---------------

Any response other than OKAY (EXOKAY, SLVERR or DECERR) stops the ring of its
burst. STATUS.STOPPED is set, STATUS.RESP keeps the response and
``irq_ring_error_o`` pulses. WR stays at the start of the failed record. The
record that failed and every record of that ring still in flight are not
written and are counted in DROPS when their last response arrives. Records
admitted earlier but not started are dropped when their turn comes, and
records that arrive while the ring is stopped are dropped. Bursts already
issued complete their handshakes, and a record already being split is issued
to its end. The other rings go on.

The stop reaches the writer in the cycle after the handshake of the failing
response. A record of that ring that the writer takes up to and including the
handshake cycle is therefore issued to its end, although its first address
follows no earlier than four cycles after it is taken. Such a record is
treated as in flight. WR does not move for it, and it is counted in DROPS when
its last response arrives. A record of that ring that reaches the writer from
the next cycle on is dropped without being issued.

The writer takes a prompt or acquisition record in the cycle after its
admission when it is idle then (no record being split or having its words
queued) and no measurement record, nor for a prompt record an acquisition
record, waits. With the writer idle, a record admitted to a ring before the
cycle of the handshake of a failing response of that ring is therefore issued,
and one admitted in that cycle is dropped without a burst.

Software restarts the ring by writing 1 to CTRL.ERR_CLEAR. The restart happens
once STATUS.BUSY is low. Until then STATUS.CLEAR_PENDING is set. The
reservation returns to WR, so writing continues at WR.

With these rules every record offered to a ring is either written or counted
once in DROPS, so the number of records offered equals the number written plus
DROPS (until DROPS saturates). A ring disabled after a record was admitted
still writes that record.

Reset
-----

A core reset clears every register, queue and outstanding burst. Responses to
bursts that were outstanding at the reset must not reach the block afterwards.

Register access
---------------

A register request is registered before it is decoded and is answered in the
third cycle after it is presented. A read returns the register as it stands in
the cycle after the request is presented, two cycles before the answer. The
decoded write is registered once more before it reaches the ring pointers, and
takes effect at the clock edge that raises the answer.

DROPS counts a record at the clock edge that ends the cycle after its drop, so
a read answered four or more cycles after the drop returns it. A record is
dropped in these cycles:

* a prompt or acquisition record that is not admitted, in the cycle of its
  handshake,
* a measurement epoch that is not admitted, in the cycle of its decision,
* an admitted record of a stopped ring, in the cycle in which the writer
  reaches it,
* a record lost in flight, in the cycle of its last response's handshake.

MEAS_SKIPS counts a skipped epoch at the clock edge that ends the first cycle
of the epoch round, so a read answered three or more cycles after that cycle
returns it.

.. include:: regs/ring_dma.rst

Assertions
----------

The modules check that the address and data channels hold their payload until
ready, that no burst has more than 16 beats, crosses a 4 KiB boundary or passes
the ring end, that every response has an outstanding burst with ID 0, that a
record is admitted only with free space and never takes space between RD and
WR (checked with a modulo that is not built), that a retiring record leaves WR
no further from RD than the ring allows, that the pointers stay inside the
ring, that lane reads happen only while ``meas_hold_o`` is high, and that
configuration never changes while the ring is enabled or busy.

Verification
------------

The unit test (``make test-ring_dma``) connects the block to an AXI memory
model with random address, data and response backpressure and injectable
SLVERR and DECERR on a chosen burst of a chosen ring, to fake lanes whose
entries are a hash of lane, slot and latched epoch (and garbage during the two
rounds after a latch), and to random prompt and acquisition sources. A model of
the admission rules, written in the testbench from this chapter, predicts
which records are written. The testbench plays software: it reads WR, checks
every record between RD and WR word by word against the records built from the
formats, and moves RD on. The memory model checks every burst's attributes,
4 KiB and ring-end limits, and that no beat lands between RD and the last WR
software read.

The phases are normal traffic, backpressure with slow software, rings left
full, back-to-back epochs (every second round) against a slave that is ready in
2 to 3 percent of cycles, errors (SLVERR and DECERR, on the first, second,
fourth and eighth burst of a record) on each ring while the others run, rings
disabled, and a reset in the middle of traffic followed by a register read in
the first cycle after it. After each phase DROPS, MEAS_SKIPS and the written
interrupt counts are compared with the model. Every read of MEAS_SKIPS, and
every read of DROPS while the rings are disabled, is also compared with the
events that the model counted up to the cycle given under Register access.
MEAS_SKIPS is read back to back while the stalled slave makes epochs skip, and
DROPS of each ring while every record is dropped, so that answers fall both in
the first cycle that returns an event and in the cycle before it. Every epoch
outside the error phase is checked for the cycle of its decision:
``meas_hold_o`` of an admitted record rises in the cycle after the cycle that
Record sources gives, from the RD and SIZE writes of ring 0. A directed case
places RD writes of ring 0 that reach it one and two cycles before an epoch
round's first cycle and in that cycle, twice each. A directed case holds the
failing response of a prompt record and admits the next prompt record one cycle
before its handshake and in its cycle, with the writer idle, and checks that
the first is issued and the second gives no burst. The rings are placed across
4 KiB boundaries with sizes that records do not divide, so records wrap
mid-record.
The run is from a random initial state with assertions on and a cycle watchdog.
CI runs the large build. The small build was run by hand with the testbench
parameter ``LargeBuild=0`` and passed.
