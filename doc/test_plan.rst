Test plan
=========

Every unit with state of its own has a unit test in ``dv/unit/<name>/``, and the
block has top-level tests in ``dv/top/<name>/`` that compare the rings with the
transaction-level reference model. ``make test`` runs every test in the
simulator and every unit test in Verilator as well, with assertions on, on
fixed seeds and from a random start state, and fails when any run fails. The
top-level tests run in Verilator under ``make test-verilator``, outside CI,
because each takes minutes to build there and several times its simulator time
to run, and ``make coverage`` runs the few of them that its figures need.
``make test-<name>`` runs one test in the simulator, and
``make test-<name> SIMULATOR=verilator`` in Verilator. Each test prints
``TEST PASSED`` only after its checks ran and compared a counted, non-zero
number of results. The top-level tests are described in ``dv/top/README.rst``
and the proofs in the formal chapter.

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
mitigation           Every output sample, AGC word and lockout round of 37,100 rounds
                     against the unit model: pulses in bypass and blank mode, swaps, an
                     adapting notch, hybrid mode, a late swap, a 12 dB level step,
                     register reads and two core resets. Writes in chosen slots, among
                     them a disarm acting in slot 2 and in slot 3 of the round that
                     decides a swap, and AGC settings acting in slots 4 to 9 of a
                     window's last round, each against the same write a slot off
mitigation_cascade   The same cases with three more swaps after the first reset that
                     load all four notches, the last on a sample where every notch steps
mitigation_loss      Post-correlation SNR loss of blank and hybrid mode against two
                     units without pulses, three DME/TACAN beacons at 3,000 pulse pairs
                     a second and 100 times the noise, 1,000,000 samples
timebase             Round counter carries, epochs, 1PPS, event marks
chan_mgr             Shadow rows, commits and their refusal, slews, counters
chan_handoff         Handoffs against stand-in lanes: idle channels of both lanes
                     started with the handoff's fields in the shadow row, busy in every
                     other state and with a commit pending, refused rows, a host request
                     first in the same cycle. On a real lane, handoffs after a disable
                     now swept over cycles, the answer against the lane's state
update_arb           Delivery of every record once to its lane, progress
code_gen             Gold, two-segment and C/A codes against galois, secondary codes,
                     BOC(1,1), re-seeds, Berlekamp-Massey recovery of the polynomials
corr_lane            All 14 slots against a lane model, commits, slews, updates, dumps
                     and measurement entries, resets
corr_lane_period     The lane at the code period bound of 255 samples: code words and
                     code slews taken and refused at the bound
corr_lane_mutants    Commit window of the lane control block
dump_mgr             Collection of 84 dumps, prompt path, integration control, isolation,
                     the prompt FIFO's offer and drop cycles in every cycle, INTCFG
                     written to act a cycle before, in and after a dump reads it
lock_cn0             Bit-exact C/N0 and lock flags, C/N0 accuracy from 30 to 50 dB-Hz,
                     WINDOW_LOG2, CARR_THRESH and CN0_THRESH written to act a cycle
                     before, in and after the cycle in which a dump reads them
loop_engine          Bit-exact discriminators and loops, 84 dumps in one round
loop_engine_mutants  Late rule of the loop engine's output queue
loop_recip           Reciprocal over every seed bin against the loop model
loop_accuracy        Closed-loop jitter, cycle slips and bump-jump on the engine alone
host_if              AXI4-Lite responses, orderings, backpressure, interrupts
ring_dma             Bursts, ring wrap, full rings, error stop, measurement hold and skip,
                     a record admitted a cycle before a failing response's handshake
                     issued and one admitted in its cycle dropped without a burst, the
                     cycle of every epoch's decision, with RD writes of ring 0 reaching
                     it one and two cycles before an epoch round and in its first cycle
acq                  Acquisition engine of the small build between stand-ins for the
                     channel manager and the ring: registers, refused starts, aborts in
                     each phase, STATE read in the one cycle of state 7 after an abort
                     in states 1 and 2 and in the cycle after it, ACQ_CAP_INDEX read in
                     slots 3 and 4 of the capture's first round, a core reset in
                     mid-search, eight searches whose
                     capture, record, handoff (started, busy, refused, late) and timing
                     are checked against the testbench's models, and the gated capture
                     against a free-running one
acq_search           Search core with the large build's 32 hypotheses and 4 FFT
                     pipelines: full and windowed searches, BOC(1,1), 10,230 chips with
                     the drift shift over 4 and 20 ms, abort, reset, a slow capture, a
                     drift span too large and a short capture. Every result field
                     against the unit model, the gated core against a free-running
                     one, and the cycles of every search against the search timing
                     rule (so also in acq_search_small, acq_detect and acq_perf)
acq_search_small     The same cases without the full 1 ms search and the 20 ms drift,
                     with the small build's 8 hypotheses and 1 FFT pipeline
acq_detect           200 windowed searches at 39 dB-Hz and 200 noise-only windows on the
                     large build's core: at least 90 % detected, under 2 % false
                     detections, and at most 5 % behind the floating-point reference
acq_perf             A full search of a 2,046-chip code over ±10 kHz, 1 ms by 10
                     noncoherent, on the large build's core: result against the unit
                     model, under 2,000,000 cycles
formal_sva           The formal properties as concurrent assertions in simulation
===================  ===================================================================

Main path and block-wide cases
------------------------------

These top-level cases run the small build (``model_codes`` runs the model
alone), and every record read from the rings is compared with the reference
model.

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
Six channels on band A with 2,046- and 1,023-chip codes, three  ``main_path``
in closed loop (PLL, Costas, FLL-assisted PLL, carrier-aided
DLL), two with longer integrations, host code and carrier
slews of both signs
The model's LFSR sequences for seven codes against galois       ``model_codes``
sequences, and its logarithm, angle and reciprocal tables
against their formulas, without the block
Two copies of the block, one with a re-code, a spacing-only     ``isolation``
commit and a disable of one channel. Every other channel's
records identical between the copies
Six to ten random channels on both lanes and both bands with    ``random_mix``
random loops, integrations, taps, BOC(1,1) and secondary
codes, missing samples on band B, and 8 to 14 random commits,
slews, disables, restarts and setting changes
All 28 channels in closed loop, started in one round, so that   ``full_load``
every lane dumps all its slots in one round. No late update,
and the loop engine's slack at least its reserve of 16 rounds
Commits taken in pre-roll (a re-code, a disable and a           ``corners``
frequency load), bump-jump from half a chip on either side of
a BOC(1,1) signal, the segment chip on the last chip at the
highest code rate, a stalled ring master, and band B gaps in a
written and in a skipped interval
Reset values, DECERR, unaligned and reserved addresses,         ``irq_and_regs``
refused register values and channel rows, and the interrupt
registers and pins against the testbench's own bits with an
event mark and a 1PPS edge as sources. The register package
must match the register header
1PPS edges in slots 0, 5, 7, 12 and 13 with widths and periods  ``pps_event``
at and past their limits, cycle by cycle against the time base
chapter, and event marks in six slots with their stamps, a
full queue, two lost marks and the interrupts
SLVERR on the prompt ring and DECERR on the measurement ring    ``ring_errors``
while the other goes on, a restart, and a prompt ring left
unread until it drops. Written, dropped and skipped records
must add up
A start index already past (``late_start`` in exactly one       ``disable_cases``
entry and the ``commit_error`` interrupt), and disable now on
an armed channel, in pre-roll, on a tracking channel and on
one held by ``code_freq`` 0, each tracking one closed by a
single truncated dump, then a restart without a core reset
==============================================================  ==========================

Commits
-------

These top-level cases place each COMMIT write handshake on a chosen cycle and
compare every record with the reference model, which applies each commit at
the pass that the interface chapter gives for that cycle.

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
Re-code commits whose handshakes sweep the 18 cycles from 34    ``commit_epoch``
to 17 cycles before the pass on the first sample of a code
period, across the last cycle that applies at that epoch, in a
round where both neighbours dump
The same re-code commits with handshakes 16 to 7 cycles before  ``commit_epoch_late``
the pass, each applying at the next epoch
A commit replaced by a second one, both handshakes swept over   ``commit_replace``
the 28 cycles up to the passes of two epoch rounds one period
apart (784 pairs), and the second sweep on the first and last
slot of a round
Commits at the largest code word whose period is not below      ``short_code``
255 samples (codes of 1, 2, 7 and 15 chips and a 7-chip memory
code) and at 128 chips with 2^31 - 1, started and tracked
between running neighbours, every dump as long as the code NCO
gives. One code word faster (a period just below 255 samples,
or 2^31 at 128 chips) and 127 chips at 2^31 - 1 refused with
SLVERR and nothing changed
Eight spacing-only commits back to back, five times, the first  ``commit_latency``
2 to 30 cycles before the pass of its channel's epoch. Each
must apply at the epoch that the commit rule gives for its
handshake cycle, within 1 ms plus 100 cycles (572,980 cycles)
Eight re-code commits back to back, the first six cycles        ``reconfig``
before the pass of its channel's epoch, each applied within
572,980 cycles of its handshake
A commit to a code absent from the signal, replaced 60 and 30   ``replace_commit``
cycles before the pass of the epoch. The replacement applies
at that epoch, the generation steps once, and every new record
keeps the signal's power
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
Band A channels identical with band B in bypass and in hybrid   ``isolation``
mode (two copies of the block)

A reset of band A and one of band B in mid traffic, with the    ``mit_band_reset``
AGC loops closed and band B in hybrid mode, an AGC read and a
FLOOR write in the first core cycle after each
FLOOR written to act in slots 0, 3, 5, 6, 7 and 12 of a round   ``mit_write_timing``
with a floor update and SHIFT in slots 4 and 5, each read
back in that round. DETECT writes that change only FULL or
only MULT, acting in slots 1, 0 and 13 and restored six
rounds later from slots 7, 0 and 6 (SHIFT 15, no guard), and
POST 5 acting in slots 0 to 3 of a detection's round, with
PULSES and BLANKED after each case. REQUANT from slots 0 to 2
on band A and 12 and 13 on band B, STAT_WINDOW from slots 1,
3 and 4, AGC in host mode, AGC in slots 9 and 10 of a
window's last round with band A's loop on, and SWAP.ARM in
slots 2 and 3 of the round that decides the swap
==============================================================  ==========================

Each band is stopped for 45 band clocks before its reset, so that the model
knows every sample that the band delivered. ``reset_domains`` resets band A 24
band clocks after stopping it and compares every record over the reset with
the model. It cuts band B off while it delivers samples and compares that
band exactly too. Its samples end at the round whose start takes the reset
fault, the first round start cycle that begins on or after the second core
clock edge after the assertion (band interface chapter, Resets), and the
entries still in the FIFO are flushed. A reset that cuts off a band while it
delivers samples with mitigation or the AGC loop on is covered by the unit
tests only.

Synchronization
---------------

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
A 2,046-chip code with the 20-bit secondary code starting in    ``sync_secondary``
the middle of the sequence with inverted polarity
A 1,023-chip code with 50 bit/s data, bit sync, then 20 ms      ``sync_bits``
integrations with the coefficient set switch and no cycle slip
10,230-chip codes with a 10-bit and a 20-bit secondary code     ``sync_secondary``
The segment switch on the epoch wrap at the highest code rate   ``sync_secondary``
with a secondary code running
Loss of sync by a half-cycle slew and its recovery, and a       ``sync_secondary``
commit's restart, with ``LONG_SET`` given up and taken again
Bit sync with ``PERIODS`` equal to the 20-period bit, on codes  ``sync_verify``
of 300 and 255 samples: a verification after every 8 long
dumps, bit edges moved by half a bit, the loss in the first
verification after the move, a new search and long
integrations on the moved edges, with ``LONG_SET`` given up
at every verification and taken again
A verification's first dump truncated after two periods when    ``sync_verify``
the period after the long dump has 255 samples
The 10-bit secondary code with data and 10-period               ``sync_verify``
integrations, code and data moved by one period: the loss in
the first verification after the move, the new alignment and
long integrations on the moved cycle
==============================================================  ==========================

``sync_verify`` runs its three channels on codes of 120 and 127 chips, whose
periods of 255 to 301 samples bring the first verification within 1.5 ms.
The rule is stated in code periods, so these behave as the 20 ms setting of
50 bit/s data on 1 ms codes, where one verification takes 180 ms.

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
A windowed search on band A while eight channels track,         ``isolation``
against a copy of the block without the search: every prompt
record and measurement entry identical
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
Four windowed searches of signals whose code epochs lie 1.5 to  ``acq_accuracy``
3.5 rounds from a hypothesis and whose carriers lie 40 to
95 Hz from a bin. Every record must detect at the hypothesis
of the signal's epoch and agree with the floating-point search
of the same samples
ABORT acting in slot 4 of the last round of snapshot sample 2   ``acq_abort_sample``
to 6 of a capture started with NOW, each followed by a START
in slot 12 of the same round: the capture index of every
START, no search counted and no ``acq_done``, and the record
of the last capture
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
The band interface model run on the recorded band clock edges   ``band_recentre``
after the test: the rounds, sides and shifts of both
recentrings, the registers read and the three ``band_fault``
pulses
==============================================================  ==========================

Disabling commits, stale slews and late lock records
----------------------------------------------------

These top-level cases compare every record with the reference model, and each
also checks the block's own records against the rule it covers.

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
A commit with ``disable_ch`` seen inside a code period of 255   ``commit_disable``
samples, then a plain commit whose handshake sweeps the 55
cycles from 27 before to 27 after the head cycle of the pass
that ends the period, with start indices at the epoch, 10
rounds before it and 30 after it, on slot 9 (165 trials) and
with the start at the epoch on slots 0 and 13 (110 trials)
The second commit replaces the first when that pass sees it.    ``commit_disable``
Otherwise the channel is idle from the epoch, and the second
starts it at the first pass from the epoch on that sees it
and has reached its start index, so a commit seen by the
epoch pass with its start index at the epoch starts on time
there. ``commit_error`` rises for exactly the late starts
Entries latched at the epoch pass of such a trial and one and   ``commit_disable``
two passes later, with a lock record waiting: the state
(armed at the epoch pass when that pass sees the second
commit), the generation, and the ``discarded`` flag of the
record dropped at the epoch pass
A host code slew added to a waiting bump-jump slew, and a       ``slew_stale``
commit with ``loop_reset`` applied while the sum waits, one
round before its index on a code of 255 samples. The
bump-jump slew is discarded and counted, and the host slew
alone applies at the bump-jump slew's index: the dump that
holds that index is the first slewed one, and the slew count
rises by one
A host code slew held across a preset that takes the index      ``slew_stale``
back 300 rounds, a bump-jump slew added to it, and a commit
with ``loop_reset`` applied while the sum waits. The bump-jump
slew of the older generation is discarded and counted, and
the host slew alone applies at its own index, so the slew
count rises by one
A loop code word exactly at the code period bound of 255        ``code_bound``
samples on a 25-chip code, which applies, and one word above,
which is refused while the word at the bound stays. At that
word a rising host code slew is refused without a slew count
and a falling one applies. On a 100-chip code a rising slew
applies at the largest word ``w`` with ``short(w + 2^30)``
false and is refused one word above. Commits that load the
other of those two words then place a rising slew on the pass
that applies the commit, where the running word above the
bound refuses it, and on the first pass after it, where the
committed word decides (refused, then applied). A slew at
the pass of a re-code from 25 chips at the bound to 100 chips
is refused under the old length. ``REFUSED`` rises by one for
each refusing pass and equals the model's count
Commits with ``load_freq`` clear, which keep the running code   ``code_bound``
word. A re-code of the 100-chip channel at ``w`` to 25 chips
with the bound word in its row is refused with SLVERR, as is
one to 254 chips, and one to 255 chips applies. With
``load_freq`` set, a 25-chip row one word above the bound is
refused and one at the bound applies. After each refused
commit ``CHAN_STATUS`` shows no commit pending and the same
generation, and the channel keeps its bank and records
A lock record on its way to its lane when a forward preset of   ``late_lock``
5,000 rounds lands. It applies late: ``LATE_UPDATE`` 1, the
``loop_late`` interrupt and ``late_update`` in one entry of
that channel only, with ``LATE_COUNT`` at 0
A lock record waiting in its lane across a forward preset that  ``late_lock``
skips its apply index, applied at the first pass after it and
not late
==============================================================  ==========================

The model runs the delivery of loop, lock, integration-control and host
records cycle by cycle, as the interface chapter gives it (Delivery of update
records), so the pass that first sees each record follows from the rules.
Every host slew written by the environment's slew task goes through the
model's arbiter, with the handshake cycle that the bus gave it, so
``main_path``, ``random_mix``, ``sync_secondary`` (its ``sync_loss`` case) and ``slew_mix`` write their
slews at any cycle, and ``random_mix`` and ``slew_mix`` place them at random
slots. ``update_delivery`` also sweeps host slews and disables across record
grants. ``late_update`` and ``slew_stale`` place their host slews at a first
pass that they give themselves.
``late_lock`` relies on the lower bound that the chapters give. The lane offers a dump 12 cycles after the
head of its pass and the lock unit queues its record 20 cycles after the dump,
so a preset that takes effect in the round after the dump's pass precedes the
record. Its model places the record at the earliest pass after the preset, and
no entry is latched until 60 rounds later. ``commit_disable`` sets lock windows
of 32 dumps and moves a trial by a period where its epoch would end a window,
so that no lock record is on its way when the channel stops.

A record on its way from the loop engine when a forward preset lands is not
tested. The loop engine chapter makes such a record fail the engine's
``UpdateLate`` assertion in simulation, so no passing test can send one.

Register timing and presets
---------------------------

``reg_timing`` drives the AXI4-Lite ports cycle by cycle and takes every
expected cycle from Register access timing and Preset of the round index in the
interface chapter. The launch cycle of every access is computed from its
handshake and the response handshake of the access before it, with a waiting
read and write alternating. ``preset_running`` compares every prompt record and
measurement entry with the reference model.

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
The first response cycle of every row of the timing table, for  ``reg_timing``
accesses whose U falls in five round slots (all 14 for the
coefficient, code RAM, COMMIT and shadow rows), refused
accesses of each row (a start chip past the code, a 254-sample
period and ``load_freq`` clear on a 15-chip code among them),
DECERR windows, and unaligned
and strobe-free accesses answered from U
A write and a read presented in the same cycle, a write and a   ``reg_timing``
read waiting together behind a slower access, and six runs of
twelve accesses presented back to back, so that about a
hundred accesses launch later than the cycle after their
handshake
INDEX_LO with U in every slot. A preset armed with U in each    ``reg_timing``
slot 0 to 13, forward, backward and to 2^48 - 1, with INDEX_LO
and CTRL.PRESET read around the preset round. PRESET_LO
written with U in slot 11 and in slot 12 of the round before
it, and a second arming write in slot 13 of that round
PPS_EN written with U in slot 11 and slot 12, the 1PPS rises    ``reg_timing``
that follow, IRQ_PENDING and IRQ_OUT read with U from one
cycle before to three after the source pulse, a clearing write
with U in the pulse's cycle and one cycle later, and ``irq_o``
after IRQ_SET, IRQ_ENABLE and IRQ_PENDING writes
EPOCH_COUNT read with U from two cycles before to one after     ``reg_timing``
slot 0 of an epoch round, after an EPOCH_EN write in slot 11.
Four event marks raised in the middle of a cycle: EVENT_STATUS
read with U from one cycle before to two after the stamp
cycle, and the index and slot of every stamp
CHAN_STATUS read with U from two cycles before to one after     ``reg_timing``
the twelfth cycle after the head cycle of the pass that starts
an armed channel, a code RAM read decided in the last code RAM
cycle before a disable now takes effect and in the first after
it, and DUMPS_FORWARDED read around the forward of a lone
channel's dump
CLEAR_STATS of the dump manager with U one and two cycles       ``reg_timing``
before the forward of a lone channel's dump, and of the lock
unit with U in the cycle in which the lock unit skips a dump
of invalid samples and one cycle before
The measurement ring's CTRL cleared with U two and three        ``reg_timing``
cycles before slot 0 of an epoch round, and RD written past
the only record of a ring of two records with U one to four
cycles before it: WR and DROPS show whether the epoch's
record was taken with the old or the new value
Presets with U in each slot 0 to 13, forward by 1,500 to        ``preset_running``
2,761 rounds and backward by 150 to 319, while seven channels
track on both lanes, three in closed loop, and a channel on a
256-sample code integrates two periods. ``START_INDEX`` must
not move, the first 1PPS edge must come in the preset round
that reaches PPS_FIRST and the later ones every PPS_PERIOD
rounds, and ``LATE_COUNT``, ``ERROR`` and ``LATE_UPDATE`` must
stay 0
An armed channel whose start index a forward preset passes,     ``preset_running``
started in the preset round with ``late_start``,
``LATE_START`` 1 and ``commit_error``, and one whose start a
backward preset delays
An integration-control record posted by a two-period dump for   ``preset_running``
the epoch one period later, once at an index whose low 16 bits
are not 0 and once, after a preset, at 327,680 (5 * 2^16): the
dump closed there must be truncated with 256 samples
A forward preset that puts a closed loop's dump 100 rounds      ``preset_running``
before the 48-bit wrap. ``UPDATES`` must equal the model's
records across the wrap, every loop's records after the wrap
must match the model, and ``LATE_COUNT``, ``ERROR.LATE`` and
``loop_late`` must stay clear
A second jump to just below the wrap, backward as a 48-bit      ``preset_running``
difference, with a channel on a 255-sample code integrating
three periods. Its dump at index 2^48 - 128 posts one period
with apply index 128, past its next epoch at 127, so no dump
may close at 127 and the dump at the epoch after it must be
truncated with two periods. A channel armed before the wrap
with start index 300 starts there, not late
Writes of the loop engine's CTRL (coefficient set), AID and     ``effect_cycles``
NOM acting one cycle before, in and one cycle after the issue
of a dump, on a channel in an even and one in an odd slot, and
of a coefficient of the active set acting one cycle before and
one after its read 31 cycles after issue (the read lies in an
odd slot, where no coefficient write acts). Every prompt
record and measurement entry is compared with the model, and
the model must find each dump taken, forwarded and issued in
the cycles that the placement assumed
INTCFG, SYNCCFG and SECCODE writes acting one cycle before, in  ``effect_cycles``
and one cycle after the cycle after a dump's take, in which
the dump manager reads them: INTCFG from two periods to one on
a channel running two-period integrations, and SYNCCFG and
word 0 of SECCODE, unchanged, on a channel synced to a
four-bit secondary code with four-period integrations, whose
restart must post one period at that dump or at the next
WINDOW_LOG2 (0 and 1), CARR_THRESH, FREQ_THRESH and             ``effect_cycles``
CN0_THRESH acting one cycle before, in and one cycle after the
cycle in which the lock unit reads them for a one-dump window
(1, 12 and 19 cycles after the forward), with the flags and
C/N0 of every lock record seen in the measurement entries
LOCK_COUNT from 3 to 1 acting one cycle before, in and one      ``effect_cycles``
cycle after its read 19 cycles after the forward of a window
that fails after one failing window, so that the code lock
flag falls at that window with the new limit and stays set
with the old one
==============================================================  ==========================

Measurement records written after the jump to the wrap are read but not
compared, because the scoreboard places a record by its index.

The cycle from which a write acts is tested at the top for the time base, the
interrupt registers, the channel manager, the band interface (REQUANT,
STAT_WINDOW, AGC), the mitigation unit (FLOOR, DETECT, GUARD, SWAP.ARM), the
measurement ring (CTRL, RD), CLEAR_STATS of the dump manager and the lock unit,
the acquisition START and ABORT, the loop engine's CTRL, AID, NOM and
coefficients, the dump manager's INTCFG, SYNCCFG and SECCODE, and the lock
unit's WINDOW_LOG2, CARR_THRESH, FREQ_THRESH, CN0_THRESH and LOCK_COUNT. The
following are not tested at the top. A ring's SIZE can be written only while
the ring is disabled, when every record is dropped whatever its size, so its
cycle against an admission shows in no record. RECENTRE, AGC_TARGET and LOCKOUT
are not written while the block runs, and AGC_CTRL only in slot 0, away from
the slot 5 rule of a window's end.

``effect_cycles`` fails with a copy of the reference model that reads CTRL,
AID and NOM, or INTCFG, or SYNCCFG and SECCODE, or any one of the five lock
settings one cycle before the unit does. For the coefficients it fails with a
copy that reads them two cycles early or one cycle late. One cycle early gives
the same records, because the read lies in an odd round slot and a coefficient
write acts only in an even one.
The acquisition registers that a START copies, and CODE_MEM, can only be
written before the START, because the register slave serves one access at a
time.

Band drift
----------

``band_drift`` runs the clock of band A 400 ppm fast and then 400 ppm slow
against 1/14 of the core clock, with runs of missing samples (``band_valid_i``
low), a stretch at 4 % fast and stretches in which single edges are placed in
chosen core cycles, while band B runs at the nominal rate. Eight channels track
on the two bands, three of them in closed loops. A model of the band
interface's write and read sides (``dv/top/model/csh_model_band_pkg.sv``) takes
the core cycle of every band clock edge and applies the rules of the band
interface chapter cycle by cycle: the drop level of the write side with the
pops it has seen, the head register and the first entry of the FIFO behind it,
the discard of a late entry in the register in every cycle, the round start's
choice between the two, the first entry of a round that decides the bottom
condition and the cause, the separate top and bottom counts, the recentring
discard and wait, and the cycle from which each register holds its new value.
The reference model's band map follows the rounds the model gives, so every
prompt record, measurement entry and header is compared exactly.

The band clock is planned four edges ahead, with each sample fixed when its
edge is planned, so the model runs about 50 cycles ahead of the block and the
test can place a read or a ``RECENTRE`` write in a chosen cycle. Every rising
band clock edge is kept at least 3 ps from a rising core clock edge, so the
order in which the simulator takes events of one time step never decides which
core clock edge first sees a write, and the test fails if an edge falls in
another core cycle than the one planned.

======================================================================  ==============
Case                                                                    Test
======================================================================  ==============
Band A 400 ppm fast, recentred twice from the top with a shift of +4,   ``band_drift``
with the channels of both bands tracking
Three missing samples (a missing-sample fault), and runs of missing     ``band_drift``
samples that leave the FIFO empty at 30 and at exactly ``LIMIT`` (63)
round starts, each an underflow without a recentring
``LIMIT`` 255 and band A 4 % fast until the write side drops samples    ``band_drift``
(three overflow faults and ``DROP_COUNT``), then ``LIMIT`` 20 written
to reach the band in slot 13, which recentres from the top at the
round start after next. Samples dropped after that discard add to
``DROP_COUNT``
Band A 400 ppm slow, a run of missing samples that leaves the FIFO      ``band_drift``
empty at ``LIMIT + 1`` round starts (recentred from the bottom)
Every sample seen in slot 0 of the round before its own, then one       ``band_drift``
missing sample, so the next sample first reaches the FIFO in the
missing sample's round start, ahead of it (a missing-sample fault),
and is delivered in its own round
Samples seen in slot 13 of their own round (late in the head register   ``band_drift``
at the next round start and discarded there) and in slot 0 of the next
round (behind at the round start, moved into the head register and
discarded in slot 1), with ``STATUS.LEVEL`` read in slots 0, 1 and 2
of each. Then ``LIMIT`` 10 written to reach the band in slot 12, which
recentres from the bottom at the next round start and discards the
late entry in it
Band A 400 ppm slow again, until it runs off the bottom by itself       ``band_drift``
``STATUS`` with ``LEVEL``, ``FAULT_COUNT``, ``FAULT_CAUSE``,            ``band_drift``
``DROP_COUNT``, ``START_INDEX``, ``SLIP`` with ``RECENTRES`` and
``RECENTRE`` of both bands every 3,000 rounds, and reads taken in the
last cycle before a change of each and in its first cycle, each
against the model in the cycle the read is taken
``band_fault`` on ``irq_o[3]`` from slot 2 of the round that presents   ``band_drift``
each fault's first substitute
Band B and its channels unchanged                                       ``band_drift``
Band A at 13 core cycles per sample for 3,000 rounds, with its phase    ``band_phase``
passing through every slot: the write side drops samples (overflow
faults and ``DROP_COUNT``) and the band is recentred from the top
Band A at 15 core cycles per sample for 3,000 rounds: samples first     ``band_phase``
seen late in every slot, late entries in the head register at round
starts, underflows and recentrings from the bottom
A period that wanders between 13 and 15 core cycles for 8,000 rounds,   ``band_phase``
with one missing sample every 97 rounds
Six times, a sample first seen in slot 13 of its own round and the      ``band_phase``
next one 1.5 core cycles later, in its own round start, which finds a
late entry in the head register and the equal one in the FIFO and
delivers the latter
Six times, two late samples and the sample of a round, the last two     ``band_phase``
first seen together in its round start (edges half a core cycle
apart), so both entries the round start looks at are behind and the
round gets a substitute although its sample is there
Six times, every sample first seen in slot 0 of the round before its    ``band_phase``
own, then one missing sample, so the next entry first reaches the FIFO
in the missing sample's round start: a missing-sample fault, not an
underflow
Every record, the band registers every 500 rounds and on both sides     ``band_phase``
of each change, and ``band_fault`` on ``irq_o[3]``, as in
``band_drift``, with band B and its channels unchanged
======================================================================  ==============

``band_phase`` runs the ``band_drift`` testbench with another scenario and
its channels started 100 us earlier. The scenario starts 1,000 rounds after the
band's first sample, after the set-up whose host accesses take random times, so
both simulators drive the same band clock. The wandering period is
``14 + sin(2 pi n / 700)`` core cycles for edge ``n`` plus a jitter of up to
0.3 cycles, kept within 13 and 15, and the jitter comes from a generator of the
testbench's own, so both simulators drive the same clock. A late entry in the
head register at a round start with the round's own entry behind it needs two
edges in consecutive core cycles. With periods of 13 to 15 core cycles an entry
seen in slot 13 and the next one are at least 13 cycles apart, so the test
places those edges itself.

A band register read is taken in the cycle after its request reaches the band
interface (band interface chapter, Pipeline). The test takes the request to
arrive two cycles after the read's AR handshake, as the interface specification
states for a host access to the channel manager (launched in the cycle after
the handshake and new in the cycle after that), and checks every band read's R
response in the fifth cycle after the handshake, which that timing gives. The
host chapter does not give the arrival cycle for the other units. A
``RECENTRE`` write is placed the same way. Only ``band_fault`` is enabled in
interrupt group 3, and its pending bit is cleared whenever the next pulse is at
least 150 cycles away, so every pulse that follows a clear must raise
``irq_o[3]`` in exactly the cycle the model gives.

A top round start next to a bottom one, or both conditions at one round
start, cannot be reached with band clocks of 13 to 15 core cycles per sample,
and neither test reaches one. A round start
in Run that sees 12 entries leaves no late entry behind it, and a bottom round
start cannot be followed by 12 entries one round later. The test therefore
cannot tell two counts from one shared count, and a copy of the model with one
shared count passes it.

Top-level assumptions
---------------------

Where the specification leaves a detail open, the top-level tests assume the
following. Each row names what the tests check.

==========================================  ======================================================
Question                                    Assumption in the tests
==========================================  ======================================================
Which sample is the first one stored        The band interface chapter (Resets): the sample of the
after a band reset                          eighth band clock edge after the release.
                                            ``reset_domains`` ties the model to it.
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
                                            starts at the next dump's index (``sync_verify``
                                            loses a bit sync on two channels).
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
Whether a loss of sync or a restart ends a  Yes. The records cannot tell, because a channel that
sync verification                           is not synced targets one period and the posting rule
                                            then waits for position ``K - 1`` as at the end of a
                                            verification.
Whether a dump that is not checked breaks   No. Only a compared dump clears the count of bit
"the eighth checked bit start in a row"     starts. No test places an invalid, truncated or
                                            aligning dump among the bit starts that a
                                            verification counts.
Which samples fill the FIFO in the wait     Those written after the read side has been emptied,
after a recentring                          one entry a cycle from the cycle after the recentring
                                            round start, and a sample is seen three cycles after
                                            its band clock edge. With edges in the seventh cycle
                                            of a round, the wait ends 8 rounds after a recentring
                                            from the bottom and 9 after one from the top (12
                                            entries). ``band_recentre`` checks both, by hand and
                                            with the band interface model, and the band interface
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

Delivery of update records
--------------------------

``update_delivery`` runs 24 channels on both lanes, six on each of four
satellites whose code epochs lie five rounds apart, so that every 4,092 rounds
their dumps, their lock records (one-dump windows) and their loop records meet
in one burst at the dump manager, the loop engine and the update arbiter. On
each satellite one channel runs half a chip behind the signal with bump-jump
at ``BUMP_COUNT`` 1 and an open carrier loop, three run closed carrier loops,
and two run closed carrier loops and are disabled and started again in turn.
Two channels have their ``INTCFG`` length changed every period. Every prompt
record and measurement entry is compared with the reference model, whose
delivery of update records follows the interface chapter cycle by cycle.

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
A host code slew of minus half a chip to a bump-jump channel,   ``update_delivery``
its handshake at every cycle from 14 before to 14 after the
first cycle in which that channel's loop record, which carries
a bump-jump slew, is offered to the arbiter, and two writes
further before. The host slew joins the waiting bump-jump
slew, is joined by it, or applies before it arrives, as the
passes that see the two records give
A disable now with its handshake at every cycle from 14 before  ``update_delivery``
to 14 after the grant of the channel's loop record, and two
further before, so that the record is discarded at the
disabling pass or at the idle pass after it. ``DISCARDED`` is
read in a quiet round of every period and must equal the
model's count of passes that discarded a record
``DUMPS_FORWARDED``, ``UPDATES``, ``JUMPS``, ``LOCK_UPDATES``,  ``update_delivery``
``INTCTL_POSTS``, ``DISCARDED``, ``LATE_UPDATE`` and
``LATE_COUNT`` at the end, against the model's dumps and
records
A re-committed channel whose dump at the next epoch posts one   ``queue_replace``
period in a burst of posts from every channel, with a disable
now at the pass after that epoch whose dump posts two periods
and replaces the first post in the integration-control queue.
A commit with ``loop_reset`` and a disable now at the pass
after its epoch, whose two dumps send lock records into a
burst, the second replacing the first in the lock queue.
``INTCTL_DEFERRED`` and ``LOCK_LOST`` equal the model's
replacements, at least one in each queue
==============================================================  ==========================

A host record offered in the cycle of the loop record's grant can take that
grant, so the slew sweep is placed against the loop record's first offer. The
offsets are taken from the model's grants, the sweep goes on until every
offset has been reached, and the test fails unless each sweep reached all 29
and each of its outcomes at least once.

FLL loop records
----------------

``loop_fll`` runs the 28 channels of the small build on four satellites at
64 dB-Hz with 4,092-sample code periods, seven channels on each. They use the
FLL (carrier mode 3) with the Costas and the four-quadrant discriminator, the
FLL-assisted PLL (mode 2) with both, and a wider FLL in either mode that
starts 100 Hz or 30 Hz off the signal. Two of the seven kinds close the code
loop as well.
Measurement epochs come every 1,001 rounds, so every carrier and code word is
seen in an entry. Every prompt record and measurement entry of 37 updates of
each channel is compared with the reference model, and ``UPDATES`` with the
model's count of loop records.

==============================================================  ==========================
Case                                                            Test
==============================================================  ==========================
FLL updates whose cross or dot product is negative, where the   ``loop_fll``
33-bit normalization of the two products sets the last bit of
the carrier word, in both modes and with both discriminators.
Before the run, 409 product pairs (the 33-bit extremes, small
and zero pairs, and products of random prompts) are normalized
and angled by the model and checked against the loop engine
chapter's arithmetic, which the test's generator works out
apart from the model
==============================================================  ==========================

Cover points
------------

The cover points are cover properties bound into the design by the
testbench, in ``dv/cover/`` (each bound to the unit it watches and listed in
the unit tests ``corr_lane``, ``chan_mgr``, ``chan_handoff`` and ``dump_mgr``
and in every top-level test) and in ``dv/top/csh_tb_cover.sv`` (bound to
``csh_gnss`` and listed in the top-level tests). They watch the design's ports
and internal signals and change nothing. Each counts its hits and prints the
count at the end of a run in either simulator. ``make coverage`` adds the
Verilator data of the coverage set to the printed counts of every test that
passed in the simulator, and fails when a point is missing from both, when its
count is 0, or when it is missing from this table. The first five are the
corner cases of the requirements. The columns name the test whose run hits the
point in each simulator, where a dash means that no run of the coverage set
hits it there (``build/coverage/cover_points.txt`` lists every run that does).

=============================  =================================================================  ================  ================
Cover point                    Hit when                                                           Simulator         Verilator
=============================  =================================================================  ================  ================
``CommitEpochNeighbourDump``   A lane applies a commit at a channel's code epoch in the round in  ``corr_lane``     ``corr_lane``
                               which the lane took that commit, and a neighbouring slot dumps in
                               the same round
``PulseStraddlesEpochAtSwap``  A band B pulse flagged by the blanker covers the code epoch of a   ``mit_swap``      -
                               band B channel and the sample of a coefficient swap, with two
                               flagged samples before the earlier and after the later of the two
``SegmentAtWrapFastCode``      The code generator loads the second segment on the last chip of    ``corners``       -
                               the code, so that the next chip wraps to the epoch, for a channel
                               whose code word is within 2^20 of the largest, 2^31 - 1
``HandoffOntoBocSidePeak``     A handoff from a BPSK search starts a channel whose replica is     ``acq_boc``       -
                               BOC(1,1)
``SecondarySyncMidInverted``   Secondary sync is declared with inverted polarity at a position    ``dump_mgr``      ``dump_mgr``
                               other than the replica's secondary index, which starts at 0
``SecondarySyncUpright``       Secondary sync is declared with upright polarity                   ``dump_mgr``      ``dump_mgr``
``BitSyncDeclared``            Bit sync is declared                                               ``dump_mgr``      ``dump_mgr``
``SyncLost``                   A channel in sync loses it                                         ``dump_mgr``      ``dump_mgr``
``CommitReplaced``             A lane takes a commit for a slot whose earlier commit still waits  ``chan_mgr``      ``chan_mgr``
``CommitInPreroll``            A lane takes a commit for a slot in pre-roll                       ``corners``       -
``DisableNowTracking``         A lane takes a disable now for a tracking slot                     ``corr_lane``     ``corr_lane``
``LateStart``                  A lane reports a late start                                        ``corr_lane``     ``corr_lane``
``LateUpdate``                 A lane reports a late update record                                ``corr_lane``     ``corr_lane``
``RecordDiscarded``            A lane discards an update record                                   ``corr_lane``     ``corr_lane``
``HandoffStartedSeen``         The channel manager answers a handoff as started                   ``chan_handoff``  ``chan_handoff``
``HandoffBusySeen``            The channel manager answers a handoff as busy                      ``chan_handoff``  ``chan_handoff``
``HandoffRefusedSeen``         The channel manager answers a handoff as refused                   ``chan_handoff``  ``chan_handoff``
``CommitRefused``              The channel manager refuses a commit of an illegal row             ``chan_mgr``      ``chan_mgr``
=============================  =================================================================  ================  ================
