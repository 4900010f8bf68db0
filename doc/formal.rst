Formal proofs
=============

The formal proofs cover the properties that simulation misses most easily:
commit atomicity and one pass per slot in the correlator lane, commits taken
whole by the channel manager, and ordering, nothing lost or duplicated and
progress within a bound in the update arbiter, the sample FIFO and the dump
manager. They run in SymbiYosys on Yosys, which reads the RTL through its
SystemVerilog front end. ``make formal`` runs them all, and so does CI, where
every proof task is a target of the same make graph as the tests and any result
but a pass fails the formal step.

Checkers
--------

Each unit with a proof has a checker module in ``formal/``, bound onto the
unit. The checker keeps the ghost state a property needs, such as the slots
read in the last cycles, the last commit of a slot or the entries pushed, and
states every property twice:

* as immediate assertions, assumptions and covers under ``FORMAL``, the only
  forms that the prover reads, and
* as concurrent assertions with the ``CSH_ASSERT`` macros, which the proofs
  leave out (``CSH_NO_SVA``) and simulation checks.

=================  ================================  ====================================
Checker            Bound onto                        Proof file
=================  ================================  ====================================
csh_corr_lane_fv   ``csh_corr_lane``                 ``formal/corr_lane.sby``
csh_update_arb_fv  ``csh_update_arb``                ``formal/update_arb.sby``
csh_async_fifo_fv  ``csh_async_fifo``                ``formal/async_fifo.sby``
csh_dump_mgr_fv    ``csh_dump_mgr``                  ``formal/dump_mgr.sby``
csh_chan_mgr_fv    ``csh_chan_mgr``                  ``formal/chan_mgr.sby``
=================  ================================  ====================================

Every property group of a unit is one task of its proof file, so a failing
group leaves the others decided. Inputs are free, and assumptions only state
the input protocol that the specification gives and, for the FIFO, its start
state. A checker that needs one slot or one FIFO entry picks it with a free
constant (a register that holds its unknown initial value), so a proof holds
for every choice.
Properties named ``inv_`` are invariants that make a proof inductive at a
small depth. They are proved in every task that uses them, never assumed.

Every proof task is in ``prove`` mode and is a full proof: k-induction with
``smtbmc``, which passes only when both the base case and the induction step of
the stated depth pass. No property is bounded. A ``cover`` task shows that the
assumptions still allow the cases the proofs are about, within its depth. Any
result other than a pass, an undecided induction or a timeout included, fails
``make formal``.

Sizes
-----

=================  ===================================================================
Unit               Size proved
=================  ===================================================================
Correlator lane    One lane of 14 slots (the package fixes the slot count), two bands
Update arbiter     6 lanes (large build) and 2 lanes (small build)
Sample FIFO        Width 1, Depth 4, DropW 2, with two free-running clocks
Dump manager       3 lanes
Channel manager    1 lane (14 channels), the shadow RAM cut
=================  ===================================================================

Correlator lane
---------------

A pass of slot ``k`` is read at the head in the cycle where ``round_i.slot``
equals ``k`` and written back 11 cycles later (the correlator lane chapter,
"Pass pipeline"). The checker records the slot and the arm bit seen at every
head read and every code generator request. The tracked slot is free.

The outputs of the NCO, the update unit, the correlator, the measurement
buffer, the dump buffer and the code generator are cut, so they take any value
in every cycle. The properties must therefore hold for every code phase, every
epoch pattern and every update outcome, which covers the real ones. The code
generator is checked at its ports.

==============================  ============================================================
Property                        Statement
==============================  ============================================================
slot_pipe_reads                 Stage ``n`` of the pass pipeline holds the slot read ``n``
                                cycles earlier, and is valid exactly when that read was
slot_single                     No two stages and no stage and the head hold the same slot
slot_writeback                  The write-back slot is the slot read 11 cycles earlier
slot_request                    The code generator request of stage 6 is the slot read 6
                                cycles earlier
atomic_write_lane_idle          A bank of a slot is written only while no pass of the slot
                                is between its head read and its write-back
atomic_write_codegen_idle       The code generator's bank of a slot is written only outside
                                that window and outside the generator's own latency after
                                a request of the slot
atomic_write_codegen_copy       The code generator's bank is written in the same cycle as
                                the lane's, for the same slot and bank, with the code part
                                of the same commit
atomic_flip_clean               The active bank select of the tracked slot never changes
                                at the edge where one of its banks is written
atomic_flip_armed               A flip happens only at the write-back of a pass of the
                                slot whose head read saw the arm bit set
atomic_flip_codegen_bank        The code generator request carries the bank that the pass
                                leaves active
atomic_bank_standby_last        While the slot is armed, its standby bank holds the last
                                commit taken for it, field by field from the shadow row
atomic_bank_active_last         After a flip and until the next commit, the active bank
                                holds the last commit taken
reset_no_commit                 No commit is taken while ``rst_ni`` is low
==============================  ============================================================

The last two bank properties together give the rule of the design review
(row 1): after two commits to a slot before its epoch, the bank that becomes
active holds the second, and the first never applies.

Assumptions: reset in the first cycle; ``round_i.slot`` is 0 in reset and in
the first cycle after it and then counts 0 to 13 without a stall, with
``round_i.start`` in slot 0; a commit names a slot below 14 and holds its
request until it is taken.

Update arbiter
--------------

===========================  ===============================================================
Property                     Statement
===========================  ===============================================================
delivery_once                ``lane_valid_o`` is one-hot on lane ``chan / 14`` exactly in the
                             cycle after a record was taken, and zero otherwise
delivery_unchanged           The delivered record equals the record taken
delivery_one_taken           At most one source is taken in a cycle
delivery_taken_offered       Only a source that offers a record is taken
progress_work_conserving     A record is taken in every cycle in which one is offered
progress_served_in_bound     A source waits at most 3 cycles
reset_nothing_taken          No source is taken while ``rst_ni`` is low
===========================  ===============================================================

Assumptions: reset in the first cycle; a source holds its record until it is
taken; every channel is below ``NumLanes * 14``.

The cover task of each build (``large_reach``, ``small_reach``) must reach a
delivery after reset (``reach_delivery``), a delivery to the last lane
(``reach_last_lane``) and a source that has waited the full bound of 3 cycles
(``reach_longest_wait``), which shows that the assumptions leave traffic and
contention possible.

Sample FIFO
-----------

The checker counts pushes and pops and, for the tracked push number, keeps
the sample and the gap flag and drop count that the write side must store with
it. In simulation it keeps every entry of the last 32 pushes instead. Both
clocks run free and independently (``multiclock on``), and in each step of a
run either clock, both or neither may change.

===========================  ===============================================================
Property                     Statement
===========================  ===============================================================
order_no_overflow            Entries held never exceed ``Depth`` and never fall below zero
order_data                   The entry popped as number ``n`` is the sample pushed as
                             number ``n``
gray_write_step              The write pointer changes by at most one Gray bit per write
                             clock edge
gray_read_step               The same for the read pointer and the read clock
gap_flag, gap_count          An entry pushed after dropped writes reads back with the gap
                             flag and the saturated count of those drops, and any other
                             entry with neither
gap_drop_port                ``wr_drop_o`` is high exactly for a write that is not stored
progress_visible             A stored entry is shown to the reader within 3 read clock
                             edges (the primitives chapter, "Asynchronous FIFO")
===========================  ===============================================================

Assumptions: both resets stay released, and a run starts from the open, empty
FIFO that the reset handshake leaves, because the handshake alone takes some 25
steps; a pop is asked for only while ``rd_empty_o`` is low.

Dump manager
------------

===========================  ===============================================================
Property                     Statement
===========================  ===============================================================
forward_once                 The output register holds a dump exactly when one was taken
                             and not yet forwarded, and a dump is never taken into a full
                             register
forward_unchanged            The dump forwarded equals the dump taken from the lane
forward_one_taken            At most one lane is taken in a cycle
forward_taken_offered        Only a lane that offers a dump is taken
forward_channel_spacing      Two dumps of one channel are forwarded, and taken, at least
                             six cycles apart
progress_work_conserving     From the second cycle after reset, a dump is taken in every
                             cycle in which an eligible lane offers one and the output
                             register is free
progress_lane_bound          While an eligible lane waits, at most 2 dumps of other lanes
                             are taken
reset_nothing_taken          No dump is taken in reset or in the first cycle after it
===========================  ===============================================================

A lane is eligible unless the channel of its dump is in the output register
or was forwarded in one of the last four cycles (the dump manager chapter,
"Collection"). The checker decides eligibility from its own record of the
channels forwarded. The register files that hold the prompt records are black
boxes, because no property reads the prompt or integration-control paths.

Assumptions: reset in the first cycle; a lane holds its dump until it is taken.

The cover task ``reach`` must reach a forwarded dump (``reach_forward``), an
offered dump held back because its channel is in the output register or was
just forwarded (``reach_spacing_hold``), and a lane passed over by 2 dumps of
other lanes, the bound of ``progress_lane_bound`` (``reach_lane_bound``).

Channel manager
---------------

A commit reaches a lane as one ``commit_o`` word with the slot, the command
and the whole row, so a bank swap in the lane can only be as whole as that
word. The checker keeps the host's view of the shadow row of a free channel:
zero after reset, and a write merged under its strobes once it is answered.
A commit is the handoff's when ``handoff_ready_o`` answers ``HandoffStarted``
in the cycle the lane takes it, and the host's otherwise.

===========================  ===============================================================
Property                     Statement
===========================  ===============================================================
whole_row                    A commit of the channel carries every field of its shadow row,
                             or for a handoff that row with the handoff's start and
                             frequency fields, ``load_freq`` set and ``disable_ch`` cleared
whole_slot_cmd               A commit goes to the lane and slot of its channel with the
                             command written
whole_held                   An offered commit stays unchanged, lane and fields, until a
                             lane takes it
whole_kept_word              A commit (CMD 0) with ``load_freq`` clear carries a code of
                             255 chips or more
once_host_request            A host commit is taken only while a COMMIT write waits, and
                             at most once for it
once_answer                  A COMMIT write is answered OKAY exactly when its commit was
                             taken, and SLVERR otherwise
reset_nothing_offered        No commit is offered while ``rst_ni`` is low
===========================  ===============================================================

The shadow RAM is cut, so its read data are free. The checker assumes only
that a read of the tracked channel returns, one cycle later, the row last
written there since reset, and the properties must hold for any data of the
other channels. Assumptions: reset in the first cycle; a register request and a
handoff are held until answered; a handoff names a channel of the build.

The cover task ``reach`` must reach a host commit and a handoff of the tracked
channel after a shadow write to it (``reach_host_commit``, ``reach_handoff``)
and a refused commit (``reach_refused``). It reaches the handoff at step 7,
and the refused commit and the host commit at step 8.

Results
-------

Every proof file was run on its own with ``FORMAL_JOBS=2 make formal-<name>``
on commit ``b12ae61``, in SymbiYosys 0.68 on Yosys 0.69 with Yices 2.7.0 and
Bitwuzla 0.8.2. The sources that each task copied into its folder were
compared with that commit and matched. The lane's proofs were run in an export
of the commit, because the working tree held an uncommitted change to the code
generator at the time. The machine has 8 cores and carried other work, with a
load average between 5 and 19. The time of a task is the wall time that the
prover reports for it, and the time of a proof file is the wall time of its
make target with two tasks at once.

The channel manager's tasks were run one at a time with ``sby`` on the tree
that added them, under a load average of about 45 from other work, so their
wall times are several times the prover's process times of 50 s (``whole``),
48 s (``once``), 3 s (``reset``) and 29 s (``reach``). In CI every task of every
proof file runs, with the depths of the table below, and any result but a pass
fails the formal step.

The update arbiter and the dump manager were run again in the same way on
commit ``eb7a9ef``, after their cover tasks were added and the arbiter's
delivery and reset depths were raised from 3 to 4, and their rows give that
run. The RTL that their tasks copied matched that commit. The load average was
between 10 and 17.

.. list-table::
   :header-rows: 1
   :widths: 28 14 10 12 10

   * - Task
     - Mode
     - Depth
     - Result
     - Time (s)
   * - corr_lane/slot
     - prove
     - 4
     - pass
     - 72
   * - corr_lane/atomic_write
     - prove
     - 4
     - pass
     - 76
   * - corr_lane/atomic_flip
     - prove
     - 16
     - pass
     - 232
   * - corr_lane/atomic_bank
     - prove
     - 4
     - pass
     - 188
   * - corr_lane/reset
     - prove
     - 4
     - pass
     - 69
   * - corr_lane/reach
     - cover
     - 18
     - pass
     - 105
   * - update_arb/large_delivery
     - prove
     - 4
     - pass
     - 6
   * - update_arb/large_progress
     - prove
     - 20
     - pass
     - 4
   * - update_arb/large_reset
     - prove
     - 4
     - pass
     - 2
   * - update_arb/small_delivery
     - prove
     - 4
     - pass
     - 6
   * - update_arb/small_progress
     - prove
     - 20
     - pass
     - 4
   * - update_arb/small_reset
     - prove
     - 4
     - pass
     - 3
   * - update_arb/large_reach
     - cover
     - 10
     - pass
     - 3
   * - update_arb/small_reach
     - cover
     - 10
     - pass
     - 2
   * - async_fifo/order
     - prove
     - 8
     - pass
     - 1
   * - async_fifo/gap
     - prove
     - 8
     - pass
     - 1
   * - async_fifo/gray
     - prove
     - 8
     - pass
     - 1
   * - async_fifo/progress
     - prove
     - 8
     - pass
     - 1
   * - async_fifo/reach
     - cover
     - 40
     - pass
     - 7
   * - dump_mgr/forward
     - prove
     - 7
     - pass
     - 59
   * - dump_mgr/progress
     - prove
     - 7
     - pass
     - 19
   * - dump_mgr/reset
     - prove
     - 7
     - pass
     - 18
   * - dump_mgr/reach
     - cover
     - 12
     - pass
     - 10
   * - chan_mgr/whole
     - prove
     - 6
     - pass
     - 354
   * - chan_mgr/once
     - prove
     - 6
     - pass
     - 342
   * - chan_mgr/reset
     - prove
     - 4
     - pass
     - 39
   * - chan_mgr/reach
     - cover
     - 14
     - pass
     - 209

=====================  ==========  ======
Make target            Tasks       Time
=====================  ==========  ======
``formal-corr_lane``   6 of 6      417 s
``formal-update_arb``  8 of 8      25 s
``formal-async_fifo``  5 of 5      14 s
``formal-dump_mgr``    4 of 4      74 s
=====================  ==========  ======

Every prove task passed both the base case and the induction step. The cover
tasks reached every cover statement. From its start state the FIFO is full at
step 7, reads back a gap entry with a count of 2 at step 20 and wraps its
pointers at step 22 (``async_fifo/reach``). The lane flips the tracked slot at
step 15 and applies a commit that replaced an armed one at step 16
(``corr_lane/reach``). In both builds the arbiter delivers its first record
after reset, and delivers to the last lane, at step 3, and a source has waited
3 cycles at step 6. The delivery and reset tasks check step 3 in their base
case, and the cover task run with a depth of 3 reaches no delivery. The dump
manager forwards a dump and holds one back for its channel at step 3, and a
lane is passed over twice at step 5 (``dump_mgr/reach``). ``make formal`` as a
whole, with its default of 8 jobs, was not run on this commit. The table's
channel manager rows predate ``whole_kept_word``. With it,
``make formal-chan_mgr FORMAL_JOBS=1`` passed all four tasks, in 40 s
(``whole``), 38 s (``once``), 3 s (``reset``) and 22 s (``reach``) on a
shared machine.

The reset tasks found that the update arbiter and the lane took a record or a
commit offered while ``rst_ni`` was low. Both ports now stay closed until the
first clock edge after the reset (the design review chapter, row 21), and the
progress tasks of the arbiter count their bound from that edge.

Faults planted in copies
~~~~~~~~~~~~~~~~~~~~~~~~

Each checker was run against a copy of the RTL of commit ``b12ae61`` with one
deliberate test bug, running only the task named in the proof column. These
faults were never in the design. The simulation column was measured on an
earlier tree and has not been rerun.

==================  ================================================  ===========================  ==============================
Unit                Deliberate test bug                               Simulation (formal_sva)      Proof
==================  ================================================  ===========================  ==============================
Correlator lane     Commit window opens at distance 11 instead of 12  LaneWriteIdle and four more  atomic_write undecided
Update arbiter      Lane decode takes channel 14 into lane 0          ArbDeliveredOnce             small_delivery undecided
Dump manager        Round-robin pointer never moves                   DumpLaneBound                progress fails at step 3 on
                                                                                                     ``inv_lane_ahead``
Sample FIFO         Gap flag stored as 0                              FifoGapFlag                  gap undecided
Channel manager     A handoff's commit keeps the shadow row's         CommitWholeRow               whole fails at step 3 on
                    ``code_freq`` instead of the handoff's            (``chan_handoff``)           ``inv_row``
==================  ================================================  ===========================  ==============================

The channel manager's fault was applied to a copy of the present tree under
``build/`` and run with the task ``whole``. Its base case fails at step 3 on
``inv_row``, the row register of a handoff's commit, and with the invariants
left out it fails at step 4 on ``whole_row``, when the lane takes the commit.
The handoff unit test on the same copy fails on ``CommitWholeRow`` and on its
own check of the committed row.

A second copy of the present tree, outside the repository, drops the refusal
of a row with ``load_freq`` clear and a code under 255 chips. The task
``whole`` fails in its base case at step 4 on ``whole_kept_word``, and the
channel manager test fails on ``CommitKeptWordShortCode`` and on its own
check of the COMMIT answer.

An undecided proof fails ``make formal`` as a counterexample would. The lane
fault first bites 11 cycles after reset, beyond the base case of depth 4, and
its induction fails on ``atomic_write_lane_idle`` and
``atomic_write_codegen_idle``. The same task run as a bounded check of 14
cycles gives the trace, failing in cycle 12. The FIFO fault needs some 20 steps
to read back a gap entry, beyond the base case of depth 8, and its induction
fails on ``inv_pick_stored``. The arbiter takes its first record in step 2,
because its port opens at the first edge after the reset, and delivers it in
step 3, one step past the base case of depth 3 that the fault was run with.
The delivery fault therefore left the induction failing on ``delivery_once``
and gave no trace. The fault has not been run against the depth of 4.

Simulation
----------

The test ``formal_sva`` (``make test-formal_sva``) binds the four checkers
onto the units and drives random legal traffic for 40,000 core cycles: four
update sources that hold each record until it is taken, a FIFO whose read
clock runs slower and then faster than its write clock, three lanes of dumps
under random backpressure, and a lane with commits to random slots (some
replacing an armed commit, some disable-now), short codes and a fast code NCO,
random samples and host updates, and two core resets in mid-traffic. In
simulation the lane checker tracks all 14 slots. The testbench fails unless
each unit saw enough traffic for its checker, for example at least 50 bank
flips and 10 replacing commits.

The channel manager's checker is bound in the channel manager and handoff unit
tests (``make test-chan_mgr``, ``make test-chan_handoff``), where it tracks
every channel. The first drives host commits and shadow writes, the second
handoffs and host commits side by side.

What is left out
----------------

* The lane proofs do not cover the datapath that is cut (NCO phase and epoch
  timing, updates, correlation, dumps and measurement entries), which the lane
  unit test checks against its model. The code generator is proved only at
  its ports, and its own response timing only by its assertions.
* The FIFO proofs assume no reset after the start, so the reset handshake and
  a reset of one side in mid-traffic are left to the FIFO unit test, and the
  simulation test runs the FIFO without them too.
* The update arbiter proofs assume channels in range. A record for a channel
  of no lane is dropped without notice.
* The dump manager proofs cover collection and forwarding only, not the
  prompt FIFO or the integration-control posts.
* The reset properties cannot be shown in simulation, because legal traffic
  offers nothing in reset.
