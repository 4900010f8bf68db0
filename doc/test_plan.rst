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
prim_sync            Handshake crossing of the AGC word under resets of each side, and
                     chained reset synchronizers from a reset low at time zero
prim_reset           FIFO and handshake behind a chained core reset from a random start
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

Commits
-------

These top-level cases place each COMMIT write handshake on a chosen cycle and
compare every record with the reference model, which applies each commit at
the pass that the interface chapter gives for that cycle.

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
Re-code commits whose handshakes sweep 28 cycles before the     ``commit_epoch``
pass on the first sample of a code period, in a round where
both neighbours dump
A commit replaced by a second one, both handshakes swept over   ``commit_replace``
the 28 cycles up to the passes of two epoch rounds one period
apart (784 pairs), and the second sweep on the first and last
slot of a round
Commits at exactly 32 samples a code period (codes of 1, 2, 7   ``short_code``
and 15 chips and a 7-chip memory code) and at 16 chips with
2^31 - 1, started and tracked between running neighbours, and
one code word faster refused with SLVERR and nothing changed
==============================================================  ==========================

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
Loss of sync by a half-cycle slew and its recovery, and a       ``sync_loss``
commit's restart, with ``LONG_SET`` given up and taken again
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
A disable now of an idle channel served just before the         ``handoff_disable``
handoff of a search to that channel, which starts the channel
==============================================================  ==========================

Late updates and recentring
---------------------------

These top-level cases compare every record with the reference model.

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
A host slew first seen by its channel in the round of its       ``late_update``
apply index (on time), and slews first seen one and 5,001
rounds after it (late), after forward presets of the index
Records whose apply index a preset skips, a host slew and a     ``late_update``
closed loop's record, applied at the first pass after the
jump without being late, beside the late ones
``LATE_UPDATE``, the ``loop_late`` interrupt and the            ``late_update``
``late_update`` flag for exactly the late records, and
``LATE_COUNT`` at 0
A host carrier and a host code slew written to one channel      ``slew_mix``
in consecutive rounds, in both orders, both waiting at once
and both applied
Two host code slews of opposite sign, and two host carrier      ``slew_mix``
slews whose sum wraps modulo 2^32, each pair applied as one
sum at the first one's index and counted twice
A host code slew written while a bump-jump slew waits for the   ``slew_mix``
same channel, added to it and applied at the bump-jump
slew's index
A band clock held for 20 edges, so the band underflows, is      ``band_recentre``
recentred after ``LIMIT`` (30) and waits for 8 entries, with
channels tracking on that band and on the other one
Four extra band clock pulses, so the FIFO stays at 12 entries   ``band_recentre``
and the band is recentred from the top, with no invalid
sample before the recentring
``START_INDEX``, ``SLIP``, ``RECENTRES``, ``FAULT_COUNT``,      ``band_recentre``
``FAULT_CAUSE`` and ``band_fault`` after the recentring, and
the other band unchanged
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
When a record whose apply index a preset    At the first pass with ``r - apply_index >= 0``, and
skipped applies, and whether it is late     late only when the first pass that sees it is past its
                                            apply index (correlator lane chapter). ``late_update``
                                            checks both.
In which cycle a host slew record reaches   After the request and before the write response
its lane                                    (channel manager chapter). ``late_update`` places its
                                            slews where both ends give the same pass.
Whether measurement epochs move with a      No. They keep counting rounds, so the epoch after a
preset of the index                         jump comes ``EPOCH_PERIOD`` rounds after the last one.
Which samples fill the FIFO in the wait     Those written after the FIFO has been emptied, one
after a recentring                          entry a cycle from the recentring round's start, and
                                            a sample is seen three cycles after its band clock
                                            edge. With edges in the seventh cycle of a round, the
                                            wait ends 8 rounds after a recentring from the bottom
                                            and 9 after one from the top (12 entries).
                                            ``band_recentre`` checks both, and the band interface
                                            chapter's measured 9 invalid rounds per recentring of
                                            a fast band agree.
How many cycles a search takes              The same for searches with the same settings.
                                            ``handoff_disable`` places each disable now from the
                                            first search's ``acq_done`` and fails when a later
                                            ``acq_done`` comes sooner than that predicts.
In which cycle the lane takes a handoff,    20 core cycles before ``irq_o[2]`` rises for the
since the search core's length is given     search's ``acq_done``. Only the state (idle or armed)
only approximately                          of a measurement entry latched within about a round
                                            of that cycle depends on it.
==========================================  ======================================================

The following are not tested at the top level: a measurement ring left full
(only the prompt ring is filled) and a unit register access that times out (no
unit can be made to stay silent).
