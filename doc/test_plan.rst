Test plan
=========

Every unit with state of its own has a unit test in ``dv/unit/<name>/``, and the
block has top-level tests in ``dv/top/<name>/`` that compare the rings with the
transaction-level reference model. ``make test`` runs all of them in the
simulator and in Verilator, with assertions on, on fixed seeds and from a
random start state, and fails when either fails. ``make test-<name>`` runs one
in the simulator, and ``make test-<name> SIMULATOR=verilator`` in Verilator. Each test prints ``TEST PASSED`` only after its
checks ran and compared a counted, non-zero number of results. The top-level
tests are described in ``dv/top/README.rst`` and the proofs in the formal
chapter.

Unit tests
----------

===================  ===================================================================
Test                 Scope
===================  ===================================================================
prim_fifo            Band FIFO under random clock ratios, drops, resets of each side
prim_ram             RAM wrappers in flops and in macros against a reference array
prim_sync            Handshake crossing of the AGC word under resets of each side
band_if              Tag alignment, faults, re-centring, requantizer, statistics, resets
timebase             Round counter carries, epochs, 1PPS, event marks
chan_mgr             Shadow rows, commits and their refusal, slews, counters
update_arb           Delivery of every record once to its lane, progress
code_gen             Gold, two-segment and C/A codes against galois, secondary codes,
                     BOC(1,1), re-seeds, Berlekamp-Massey recovery of the polynomials
corr_lane            All 14 slots against a lane model, commits, slews, updates, dumps
                     and measurement entries, resets
corr_lane_mutants    Commit window of the lane control block
dump_mgr             Collection of 84 dumps, prompt path, integration control, isolation
lock_cn0             Bit-exact C/N0 and lock flags, C/N0 accuracy from 30 to 50 dB-Hz
loop_engine          Bit-exact discriminators and loops, 84 dumps in one round
loop_engine_mutants  Late rule of the loop engine's output queue
loop_recip           Reciprocal over every seed bin against the loop model
loop_accuracy        Closed-loop jitter, cycle slips and bump-jump on the engine alone
host_if              AXI4-Lite responses, orderings, backpressure, interrupts
ring_dma             Bursts, ring wrap, full rings, error stop, measurement hold and skip
formal_sva           The formal properties as concurrent assertions in simulation
===================  ===================================================================

Memory codes and the code RAM
-----------------------------

These top-level cases compare every record with the reference model
(``dv/top/README.rst``).

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
A 4,092-chip memory code with BOC(1,1), a 5,115-chip and an     ``memory_codes``
8,192-chip memory code, all from galois sequences, tracked,
and two pages read back
A channel re-coded from an LFSR code to a memory code and back  ``memory_codes``
A page loaded while the other 13 slots of its lane track        ``code_ram_load``
Writes to the pages of tracking channels refused with SLVERR    ``code_ram_load``
while every channel's records stay on the model, a read of a
running page, a write with partial strobes, a page past the
last channel
==============================================================  ==========================

Mitigation and AGC
------------------

These top-level cases compare every record, including the blanked count of
every measurement entry, with the reference model, which follows each band
from its pop through mitigation and the AGC loop.

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
Band B channels tracking through three DME/TACAN beacons and a  ``mit_dme``
CW tone in blanking, hybrid and notch modes, with the unit's
counters and floor
A pulse pair straddling a code epoch on the sample of a swap    ``mit_swap``
that changes the mode and the coefficients together, twice
A level step of 14 dB in blanking and in hybrid mode, with the  ``mit_step``
AGC loop closed through the front end: lockout, floor and AGC
recovery
The AGC step response of bands A and B, every word at           ``agc_step``
``band_agc_o`` against the model
Band A channels identical with band B in bypass and in hybrid   ``mit_isolation``
mode (two copies of the block)

A reset of band A and one of band B in mid traffic, with the    ``mit_band_reset``
AGC loops closed and band B in hybrid mode, an AGC read and a
FLOOR write in the first core cycle after each
==============================================================  ==========================

Each band is stopped for 45 band clocks before its reset, so that the model
knows every sample that the band delivered. A reset that cuts off a band while
it delivers samples is covered by the unit tests and ``reset_domains`` only.

Synchronization
---------------

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
A 2,046-chip code with the 20-bit secondary code starting in    ``sync_secondary``
the middle of the sequence with inverted polarity
A 1,023-chip code with 50 bit/s data, bit sync, then 20 ms      ``sync_bits``
integrations with the coefficient set switch and no cycle slip
10,230-chip codes with a 10-bit and a 20-bit secondary code     ``sync_e6``
The segment switch on the epoch wrap at the highest code rate   ``sync_seg_wrap``
with a secondary code running
==============================================================  ==========================

Acquisition
-----------

These top-level cases run the small build. Every acquisition record is
compared bit for bit with the reference model, which captures, searches and
hands off from the round samples it computes itself, and the peak of every
record is compared with the floating-point acquisition of the same samples: the
code epoch of ``peak_hyp`` within ``D/2`` rounds and the bin within 125 Hz.

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
A detection handed off to an idle channel, which then tracks    ``acq_handoff``
with its prompt records compared, within a quarter chip and
125 Hz of the signal at its start
A 2,046-chip B1I signal at 0 Hz with its code epoch in the      ``acq_secondary``
middle of the capture's first millisecond and the secondary
code 00000100110101001110 over bits 4 to 14, 10 noncoherent
milliseconds. The search must report bin 0
A BPSK search of a BOC(1,1) signal, which peaks half a chip     ``acq_boc``
from the epoch, handed off to a channel with the BOC replica
on that side peak. Bump-jump must slew once and end within a
quarter chip of the signal
Handoffs to a tracking channel (busy), with a code frequency    ``acq_busy``
word of 2^31 or more (refused) and with a margin of 0 (late),
each reported with ``acq_handoff`` and nothing changed
A windowed search on band A while six channels track, against   ``acq_isolation``
a copy of the block without the search: every prompt record
and measurement entry identical
A full-period search of the 10,230-chip code made of 8,190-     ``acq_e6_full``
and 2,040-chip segments at 10.23 Mcps, 1-bit snapshot storage
A 10.23 Mcps code at +10 kHz over 20 noncoherent milliseconds   ``acq_drift``
with the drift shift, peak in bin 40 at the expected
hypothesis, and a higher peak than the model gives without
the shift on the same snapshot
A 64-byte acquisition ring left unread (second record           ``acq_ring``
dropped), a SLVERR that stops it while the measurement ring
goes on, a record dropped at the stopped ring, a restart, and
``acq_done`` for all five searches
A core reset in STATE 3, a read of ACQ_STATUS presented with    ``acq_reset``
the rise of ``rst_ni``, the registers at their reset values,
no record, then a search that runs normally
==============================================================  ==========================

Top-level assumptions
---------------------

Where the specification leaves a detail open, the top-level tests assume the
following. Each row names what the tests check.

==========================================  ======================================================
Question                                    Assumption in the tests
==========================================  ======================================================
Which sample is the first one stored        The band interface chapter: the samples on the first
after a band reset                          three band clock edges after the release are lost and
                                            the fourth is stored. ``reset_domains`` ties the model
                                            to the fourth, and a tie to the third fails it.
What ``band_agc_o[b]`` shows after a band   0x20 while the reset is asserted, and the AGC register
reset ends                                  value within 40 band clocks of the release.
When an access presented with the rise of   Accepted at the fourth core clock edge after ``rst_ni``
``rst_ni`` completes                        rises at the latest (``reset_domains``).
Whether an epoch whose record was dropped   No. ``skipped`` is compared only where no record is
counts in the next header's ``skipped``     dropped, and ``ring_recovery`` saw 0 after four lost
                                            records.
Which side of the epoch's own invalid       Either side is accepted for ``band_fault``. The
sample ``band_fault`` counts it on          entry's ``blanked`` counts it toward the next epoch.
Which sample a slew counts for              The sample of the pass that applies it, because updates
                                            (step 4) come before the code advance (step 6).
When a waiting integration-control record   At the record's apply pass, like every other record,
is checked against the generation           while the new length waits for the epoch.
Whether ``STATUS.RESP`` of a ring keeps     Not checked.
its value after ``ERR_CLEAR``
Whether ``CHAN_STATUS`` bit 16 is set       Not checked. It is checked set for a commit waiting for
while a channel is armed for a later start  the epoch of a tracking channel.
Whether the dump that restarts              It is. The sets are refilled, then the dump filters
synchronization is used by the search       them, and the confirm count is 1 after it. A sync is
                                            declared only with exactly one candidate left.
Which secondary bit the chips of the        Chip n-1 keeps the bit of the previous period's own
period where ``sec_index`` applies carry    index, and every chip of the new period, chip 0
                                            included, carries ``sec[sec_index]``.
Where a bit search restarts after a loss    With cleared bins and position 0 for the period that
                                            starts at the next dump's index (no test loses a bit
                                            sync).
When a ``SYNCCFG`` or ``SECCODE`` write     Not checked. The tests write them while the channel
restarts a channel                          is idle.
In which cycle the lane takes a handoff,    20 core cycles before ``irq_o[2]`` rises for the
since the search core's length is given     search's ``acq_done``. Only the state (idle or armed)
only approximately                          of a measurement entry latched within about a round
                                            of that cycle depends on it.
==========================================  ======================================================

The following are not tested at the top level: a measurement ring left full
(only the prompt ring is filled), a unit register access that times out (no
unit can be made to stay silent), and a replacing commit whose handshake lands
on the channel's pass (``replace_commit`` lands it 60 and 30 cycles before).
