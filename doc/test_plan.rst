Test plan
=========

Every unit with state of its own has a unit test in ``dv/unit/<name>/``, and the
block has top-level tests in ``dv/top/<name>/`` that compare the rings with the
transaction-level reference model. ``make test`` runs all of them with
assertions on, on fixed seeds and from a random start state, and
``make test-<name>`` runs one. Each test prints ``TEST PASSED`` only after its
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

Cases waiting for units not built
---------------------------------

These cases are part of the plan and have no test, because the unit they
exercise does not exist yet.

==============================================================  ==========================
Case                                                            Unit
==============================================================  ==========================
A 2,046-chip B1I signal at 0 Hz with its code epoch in the      acquisition
middle of the coherent window and the secondary code
00000100110101001110 over bits 4 to 14. The search must report
0 Hz, compared with the floating-point NumPy acquisition.
A full search of a 10,230-chip two-segment code over its whole  acquisition
period, and a 10.23 Mcps code at the Doppler limit with 20
noncoherent milliseconds.
A handoff onto a BOC side peak from a real detection            acquisition
(emulated today by a commit at a side peak in
``make test-corners``).
A 12 dB input step in blanking and hybrid modes, and a pulse    mitigation
straddling a code epoch during a coefficient swap.
Secondary-code synchronization starting in the middle of the    dump manager
sequence with inverted polarity.
Code RAM writes to a slot that is not idle (SLVERR, nothing     channel manager
written) and memory codes of 8,192 chips.
==============================================================  ==========================
