Mutants
=======

The mutants are deliberate test bugs. Each one changes a single line of the
RTL, and it is applied only to a copy of ``rtl/`` under
``build/mutants/<id>/``, never to the design itself. A mutant is run against
the unit test named for it, and that test must fail. The mutants are listed in
``dv/mutants.tsv``, one row each, with the file, the line, the old and the new
text, the operator, the unit, the test, the kind and a waiver column.

Drawing
-------

``scripts/mutants.py draw --seed 20261220`` drew the table once. Candidate
lines come from every ``rtl/csh_*.sv`` file except ``csh_pkg.sv`` and
``csh_gnss.sv``. Comments, declarations, ports, parameters, assertions and
lines that no operator can change are skipped. The candidates are shuffled by
``shuf`` with a random source made from the seed alone (a chain of SHA-256
digests), and the first 15 control lines and the first 15 data lines in that
order are kept. A line counts as control when it holds a condition, a
handshake, a state, a pointer or a counter. The fault of each line is one of
the operators below that changes it, picked by a hash of the file name and
line number.

=====================  ===============================================================
Operator               Change
=====================  ===============================================================
eq-ne                  ``==`` and ``!=`` swapped
and-or                 ``&&`` and ``||`` swapped
bit-and-or             ``&`` and ``|`` swapped
plus-minus             ``+`` and ``-`` swapped
invert-condition       the condition of an ``if`` negated
off-by-one             the first integer literal plus one
compare-bound          ``<`` and ``<=``, or ``>`` and ``>=``, swapped
drop-term              the first ``&&`` or ``||`` term removed
force-reset-value      a reset or clear value of all zeros or ones inverted
swap-d-q               a ``_d`` name read as ``_q`` or the other way round
=====================  ===============================================================

A second draw with the same seed into a scratch table, on the design as it
stood when the table was drawn, gave the same lines and faults. Rows are never redrawn. A row leaves the table only when its mutant
does not build or its line is no longer in the file it names, and a later draw
only adds rows.

Running
-------

Each row is a make target of its own, ``build/mutants/<id>/outcome``, made by
``scripts/mutants.py one`` after the run of the row's test on the unchanged
design, which is the same target that ``make test`` makes. A row whose test
fails on the design is not run and counts as failed. ``make -j8 mutants`` runs
the rows as many at a time as make is allowed, each in its own folder, and
``scripts/mutants.py summary`` then prints the outcomes. In ``make ci`` the rows
are targets of the same graph as the tests, so each test runs once on the
unchanged design for both steps. A row is judged as follows.

==================  ========================================================================
Outcome             Meaning
==================  ========================================================================
killed              A check of the testbench, an assertion or the testbench watchdog failed
proved equivalent   The test passed and ``formal/mutants/<id>.eqy`` proved the mutant equal
                    to the design
waived              The test passed and the row has a written waiver
survived            The test passed with neither proof nor waiver
does not build      The copy did not compile, which is no kill
line gone           The old text is no longer in the file
not run             No test is named, the test fails on the design, or the run timed out
==================  ========================================================================

Killed, proved and waived rows pass, and every other outcome fails the target.
The output gives one line per row and closes with ``N passed, M failed``. When
edits above a line have moved it, the line is found by its text, and among
several lines of the same text the one whose neighbours best match those of
the drawn line in the commit that added the row is taken. The output then
names the new line number.

An equivalence proof is run only for a row whose test passed. It reads the
module from ``rtl/`` and from the changed copy, with the RTL files of the
test's own file list, and proves them equal with eqy. Arrays are mapped to
registers and registers without reset start at zero on both sides, because
eqy's SAT strategy takes an undefined value on the design side as a match and
would otherwise pass faults in such registers. An undecided or failed proof
leaves the row survived.

A proof runs two eqy jobs at a time (``MUTANT_PROOF_JOBS``), and a proof that
has not ended after 900 s (``MUTANT_PROOF_LIMIT``) is undecided. The limit
guards against a hang and is sized for a CI run held to two cores.
The proofs of M002 and M032 put every matched net into one partition and prove
it with ABC's PDR engine, because their thousands of one-bit partitions each
started a process of their own and together ran past that limit under the
load of a full run. Both were also run by hand on a copy with a real fault at
or next to the mutant, an inverted low bit of the first shift stage for M002
and ``>=`` for ``>`` for M032, and both of those proofs failed.

Results
-------

Ten rows left the table after the first run: four did not build and six had
lost their line, three of them because their module was split into several
files. A later split took M010's line into another file, so it left the table
as well. Two later draws, ``draw --count 7 --kind control --seed 20261221`` and
``draw --count 3 --kind data --seed 20261222``, then one more data row with
``--seed 20261223``, brought the table back to 30 rows, 15 of them control.
M032 survived and was proved equivalent, and M039 and M041 survived their first
run. M039 is killed by the assertion ``CaptureOnlyRunning`` of the measurement
reader, and M041 by the reciprocal test ``loop_recip``, which was written for
it and is now the row's test.

The first 30 rows of the table below are the outcome of ``make mutants`` on the
final design: 25 killed, 3 proved equivalent and 2 waived, so 30 passed and 0
failed, in 143 s of wall time on 8 cores while other work shared the machine.
Line numbers are those of the draw.

A later draw over the mitigation, band interface, dump synchronization, lane
code RAM and acquisition units added M042 to M056. M042 does not build and has
left the table. M043 survived the mitigation test and is killed by the SWAP_HI
reads added to it. M044, M046, M053, M054 and M055 survived and are proved
equivalent. ``make mutants`` on these 14 rows alone gave 9 killed and 5 proved
equivalent, so 14 passed and 0 failed, in 214 s of wall time on 6 jobs while
other work shared the machine. The whole table of 44 rows then ran in CI on a
clean clone (``make ci``): 34 killed, 8 proved equivalent and 2 waived, so 44
passed and 0 failed, in 261 s of wall time on 8 jobs. The rows of the later
draw were run once before the commit that holds them.

After the later changes to the lane, the loop engine and the band interface,
the table of 44 rows ran on a clean clone with 4 jobs (483 s): 32 killed, 8
proved equivalent, 2 waived, M012's line gone, and M035 survived. M012 has
left the table, because its line went with the modular late check, and M035
is waived, because its copy reads past the end of an array (Waivers). The
table of 43 rows then ran in CI on a clean clone (``make ci``): 32 killed, 8
proved equivalent and 3 waived, so 43 passed and 0 failed, in 279 s of wall
time on 8 jobs, with the baseline of its 14 unit tests taken from the test
step of the same run.

M005 has since been proved equivalent (Equivalent mutants), which leaves M023
and M035 as the two waivers of the table. Only that row was judged again
(``make build/mutants/M005/outcome``, which first runs ``chan_mgr`` on the
unchanged design), with the outcome proved equivalent in 108 CPU seconds for
the test and the proof. The other rows were not run again for this change.

.. list-table::
   :header-rows: 1
   :widths: 6 14 18 26 26 7 14 19

   * - Id
     - Unit
     - File and line
     - Old text
     - New text
     - Kind
     - Test
     - Outcome
   * - M002
     - csh_loop_filter
     - csh_loop_filter.sv:83
     - ``for (int j = 0; j < COEFS; j++) begin``
     - ``for (int j = 0; j <= COEFS; j++) begin``
     - data
     - loop_engine
     - proved equivalent
   * - M004
     - csh_loop_regs
     - csh_loop_regs.sv:121
     - ``assign accept = reg_req_i.valid && !rsp_ready_q && ...``
     - ``assign accept = reg_req_i.valid || !rsp_ready_q && ...``
     - control
     - loop_engine
     - killed (assertion OnePulse)
   * - M005
     - csh_chan_mgr
     - csh_chan_mgr.sv:326
     - ``slot_q <= '0;``
     - ``slot_q <= '1;``
     - data
     - chan_mgr
     - proved equivalent
   * - M006
     - csh_lane_corr
     - csh_lane_corr.sv:156
     - ``if (!use_q[WipeStages] || !taps_i[k].on) begin``
     - ``if (!use_q[WipeStages] && !taps_i[k].on) begin``
     - control
     - corr_lane
     - killed (dump check)
   * - M007
     - csh_ring_burst
     - csh_ring_burst.sv:140
     - ``assign busy_o = state_q != BurstIdle;``
     - ``assign busy_o = state_q == BurstIdle;``
     - control
     - ring_dma
     - killed (records on every ring)
   * - M009
     - csh_ring_burst
     - csh_ring_burst.sv:69
     - ``if (ring_left_q < 29'(beats)) begin``
     - ``if (!(ring_left_q < 29'(beats))) begin``
     - control
     - ring_dma
     - killed (burst length check)
   * - M013
     - csh_timebase
     - csh_timebase.sv:221
     - ``SchedFirst: epoch_hit_q <= (...) == epoch_first_q;``
     - ``SchedFirst: epoch_hit_q <= (...) != epoch_first_q;``
     - control
     - timebase
     - killed (epoch flag check)
   * - M014
     - csh_timebase
     - csh_timebase.sv:382
     - ``assign wr_preset_lo = req_write && req_off == OffPresetLo;``
     - ``assign wr_preset_lo = req_write || req_off == OffPresetLo;``
     - control
     - timebase
     - killed (round check)
   * - M015
     - csh_host_if
     - csh_host_if.sv:431
     - ``if (launch) begin``
     - ``if (!(launch)) begin``
     - control
     - host_if
     - killed (read response check)
   * - M016
     - csh_lane_nco
     - csh_lane_nco.sv:181
     - ``code_frac_o <= s5_code_sum[NCO_W-1:0];``
     - ``code_frac_o <= s5_code_sum[NCO_W+1:0];``
     - data
     - corr_lane
     - proved equivalent
   * - M017
     - csh_lock_log2_rom
     - csh_lock_log2_rom.sv:29
     - ``8'd19: value_o = 16'd6941;``
     - ``8'd20: value_o = 16'd6941;``
     - data
     - lock_cn0
     - killed (C/N0 against the model)
   * - M018
     - csh_lane_ctrl
     - csh_lane_ctrl.sv:117
     - ``ctl_d[wb_slot_i].dnow = 1'b0;``
     - ``ctl_q[wb_slot_i].dnow = 1'b0;``
     - data
     - corr_lane_mutants
     - killed (slot status and head read checks)
   * - M020
     - csh_loop_disc_envelope
     - csh_loop_disc_envelope.sv:24
     - ``for (genvar k = 0; k < TAPS; k++) begin : g_tap``
     - ``for (genvar k = 1; k < TAPS; k++) begin : g_tap``
     - data
     - loop_engine
     - killed (update against the model)
   * - M022
     - csh_corr_lane
     - csh_corr_lane.sv:441
     - ``... = pipe_q[IncStage].misc.samples + DUMP_LEN_W'(1);``
     - ``... = pipe_q[IncStage].misc.samples + DUMP_LEN_W'(2);``
     - data
     - corr_lane
     - killed (dump check)
   * - M023
     - csh_lane_update_pass
     - csh_lane_update_pass.sv:612
     - ``take_tag_q <= '0;``
     - ``take_tag_q <= '1;``
     - data
     - corr_lane
     - waived
   * - M024
     - csh_lane_carrier_table
     - csh_lane_carrier_table.sv:181
     - ``cos_o = -5'sd8;``
     - ``cos_o = +5'sd8;``
     - data
     - corr_lane
     - killed (dump check)
   * - M028
     - csh_timebase
     - csh_timebase.sv:265
     - ``irq_pps_q <= 1'b0;``
     - ``irq_pps_q <= 1'b1;``
     - data
     - timebase
     - killed (1PPS interrupt check)
   * - M030
     - csh_host_if
     - csh_host_if.sv:523
     - ``state_q <= state_d;``
     - ``state_q <= state_q;``
     - control
     - host_if
     - killed (watchdog)
   * - M031
     - csh_lane_update_slew
     - csh_lane_update_slew.sv:260
     - ``if (write) begin``
     - ``if (!(write)) begin``
     - control
     - corr_lane
     - killed
   * - M032
     - csh_lane_ctrl
     - csh_lane_ctrl.sv:66
     - ``assign commit_slot_free = commit_distance > (SLOT_W + 1) ...``
     - ``assign commit_slot_free = commit_distance > (SLOT_W + 2) ...``
     - control
     - corr_lane
     - proved equivalent
   * - M033
     - csh_lock_detect
     - csh_lock_detect.sv:160
     - ``&& result_i.tag.chan == $past(read_chan_i), clk_i, rst_ni)``
     - ``&& result_i.tag.chan != $past(read_chan_i), clk_i, rst_ni)``
     - control
     - lock_cn0
     - killed
   * - M034
     - csh_lane_meas
     - csh_lane_meas.sv:54
     - ``if (!rst_ni) begin``
     - ``if (!(!rst_ni)) begin``
     - control
     - corr_lane
     - killed
   * - M035
     - csh_corr_lane
     - csh_corr_lane.sv:504
     - ``late_start: pipe_q[LANE_WB].valid && pipe_q[LANE_WB].eve ...``
     - ``late_start: pipe_d[LANE_WB].valid && pipe_q[LANE_WB].eve ...``
     - control
     - corr_lane
     - waived (reads past the end of ``pipe_d``)
   * - M036
     - csh_lock_eval
     - csh_lock_eval.sv:78
     - ``s11_valid_q <= 1'b0;``
     - ``s11_valid_q <= 1'b1;``
     - control
     - lock_cn0
     - killed
   * - M037
     - csh_ring_meas
     - csh_ring_meas.sv:216
     - ``if (words_q == 3'd1 && !reads_left_q) begin``
     - ``if (words_q == 3'd1) begin``
     - control
     - ring_dma
     - killed
   * - M038
     - csh_lock_sums
     - csh_lock_sums.sv:306
     - ``s9_dot_low_q <= (SumLowW + 1)'(s8_base.sum_dot[SumLowW-1 ...``
     - ``s9_dot_low_q <= (SumLowW - 1)'(s8_base.sum_dot[SumLowW-1 ...``
     - data
     - lock_cn0
     - killed
   * - M039
     - csh_ring_meas
     - csh_ring_meas.sv:188
     - ``capture_q      <= 1'b0;``
     - ``capture_q      <= 1'b1;``
     - data
     - ring_dma
     - killed
   * - M040
     - csh_lock_log2_rom
     - csh_lock_log2_rom.sv:50
     - ``8'd40: value_o = 16'd13886;``
     - ``8'd41: value_o = 16'd13886;``
     - data
     - lock_cn0
     - killed
   * - M041
     - csh_recip
     - csh_recip.sv:20
     - ``16'd32897,``
     - ``16'd32898,``
     - data
     - loop_recip
     - killed
   * - M043
     - csh_mit_regs
     - csh_mit_regs.sv:229
     - ``swap_hi_latch_q <= '0;``
     - ``swap_hi_latch_q <= '1;``
     - data
     - mitigation
     - killed (SWAP_HI read check)
   * - M044
     - csh_mit_blanker
     - csh_mit_blanker.sv:163
     - ``ptr_q         <= ptr_q + PRE_W'(1);``
     - ``ptr_q         <= ptr_q - PRE_W'(1);``
     - control
     - mitigation
     - proved equivalent
   * - M045
     - csh_mit_regs
     - csh_mit_regs.sv:66
     - ``if (off == '0) begin``
     - ``if (!(off == '0)) begin``
     - control
     - mitigation
     - killed (active bank read check)
   * - M046
     - csh_band_agc
     - csh_band_agc.sv:200
     - ``c_valid_q <= 1'b0;``
     - ``c_valid_q <= 1'b1;``
     - control
     - band_if
     - proved equivalent
   * - M047
     - csh_dump_sync
     - csh_dump_sync.sv:455
     - ``assign s3_alive = s3_pos_mask_q | s3_neg_mask_q;``
     - ``assign s3_alive = s3_pos_mask_q & s3_neg_mask_q;``
     - data
     - dump_mgr
     - killed (update check)
   * - M048
     - csh_dump_sync
     - csh_dump_sync.sv:122
     - ``s0_valid_q <= 1'b0;``
     - ``s0_valid_q <= 1'b1;``
     - control
     - dump_mgr
     - killed (assertion SyncResultInStep)
   * - M049
     - csh_dump_sync
     - csh_dump_sync.sv:370
     - ``s2_bit_start = (s2_ctx_q.cfg.mode == SyncBit || s2_ctx_q.cfg.data) ...``
     - ``s2_bit_start = (s2_ctx_q.cfg.mode != SyncBit || s2_ctx_q.cfg.data) ...``
     - control
     - dump_mgr
     - killed (sync update count check)
   * - M050
     - csh_lane_code_ram
     - csh_lane_code_ram.sv:39
     - ``assign req_offset = req_chan - chan_t'(ChanLo);``
     - ``assign req_offset = req_chan + chan_t'(ChanLo);``
     - control
     - code_gen
     - killed (code RAM answer check)
   * - M051
     - csh_lane_code_ram
     - csh_lane_code_ram.sv:73
     - ``pend_q <= 1'b1;``
     - ``pend_q <= 1'b0;``
     - data
     - code_gen
     - killed (code RAM answer check)
   * - M052
     - csh_lane_code_ram
     - csh_lane_code_ram.sv:63
     - ``assign allowed = idle_padded[pend_slot_q] && (...);``
     - ``assign allowed = idle_padded[pend_slot_q] || (...);``
     - control
     - code_gen
     - killed (code RAM write error check)
   * - M053
     - csh_acq_seq
     - csh_acq_seq.sv:316
     - ``read_frame_q <= '0;``
     - ``read_frame_q <= '1;``
     - data
     - acq
     - proved equivalent
   * - M054
     - csh_acq_seq
     - csh_acq_seq.sv:114
     - ``abs_drift_q <= '0;``
     - ``abs_drift_q <= '1;``
     - data
     - acq
     - proved equivalent
   * - M055
     - csh_acq_accum
     - csh_acq_accum.sv:185
     - ``s3_valid_q <= 1'b0;``
     - ``s3_valid_q <= 1'b1;``
     - control
     - acq
     - proved equivalent
   * - M056
     - csh_acq_accum
     - csh_acq_accum.sv:47
     - ``if (!rst_ni) begin``
     - ``if (!(!rst_ni)) begin``
     - control
     - acq
     - killed (assertion TagMissing)

Eleven of the thirty rows drawn have left the table. Seven were control
lines, so 8 of the 19 rows now in it are control lines.

======  ===================  ===============================================================
Id      Kind                 Reason
======  ===================  ===============================================================
M001    control              Line gone, the lane NCO's slew step was rewritten
M003    data                 Line gone, the dump manager's period weights became a tree
M008    data                 Line gone, the window statistics moved to csh_band_stats.sv
M011    control              Does not build, the fault leaves an expression as a statement
M019    control              Line gone, the decision stage moved to csh_lane_decide.sv
M021    data                 Does not build, StCommit takes the value of StIndex
M025    control              Does not build, aw_valid_q gets a second writer
M026    control              Line gone, the integration-control pipeline moved to
                             csh_dump_intctl.sv
M027    control              Line gone after the dump manager's register decode was retimed
M012    data                 Line gone after the loop engine's late check became modular
M029    control              Does not build, the fault leaves an expression as a statement
M042    data                 Does not build, ``<<<`` becomes ``<=<<``
======  ===================  ===============================================================

Equivalent mutants
------------------

M002 lets the loop run one index past the coefficient array. The extra
iteration writes outside the array, which changes nothing. M010 starts the
search for the leading one at bit 1, which gives the same position, because a
value whose only set bit is bit 0 gives position 0 either way. M016 selects two
bits past the top of the sum, which the assignment to ``code_frac_o`` cuts off
again. Each proof was also run by hand on a copy with a real fault on the same
or the next line (a start at bit 2 for M010, one bit fewer for M016 and an
inverted shift bit for M002) at commit 0469a80, and each of those proofs
failed.

M044 walks the pre-guard delay line of the mitigation blanker downwards. The
line holds exactly 2^PRE_W entries and each entry is read in the slot that
writes it again, so a sample leaves the line MIT_DELAY rounds after it entered,
whichever way the pointer turns. The proof leaves the line and its pointer
unmatched and lets PDR find the invariant that pairs entry a of the design with
entry -a of the copy. Both sides are mapped to single-bit cells first, so that
each output bit is proved with its own column of the line.

M046, M053, M054 and M055 set a register in reset that is either loaded again
before it is read or read only together with a flag that still holds its own
reset value. In M046 the step pipeline of the AGC is valid once after a reset,
but ``c_loop_q`` is 0 then, so the integrator is left alone. In M053
``read_frame_q`` is loaded on the first clock after reset, and the feed
registers take it only while ``read_q`` is set, which resets to 0. In M054
``abs_drift_q`` is read only in SetupScale, and the sequencer reaches that
state only from Idle through the start that loads it. In M055 stage 4 is valid
once after a reset while ``s4_keep_q`` is still 0, and every reader of the
valid flag also needs the keep flag. Each proof leaves the changed register and
the flags that decide whether it is read unmatched, so that one partition
carries their reset values to the readers. The proof of M054 also takes the
next-state logic of ``state_q`` into the partitions that read ``abs_drift_q``.
Each of these five proofs was also run by hand on a copy with a real fault
added at or next to the mutant, and each of those proofs failed: a pointer step
of 2 for M044, stage d valid and looping with a step of -1 in reset for M046,
``read_q`` set in reset for M053, no load of ``abs_drift_q`` at start for M054
and ``s3_keep_q`` set in reset for M055.

M005 sets the commit slot register of the channel manager to all ones in
reset. The register is loaded in every idle cycle and the manager leaves reset
idle, so the two slots differ only until the first clock after a reset, while
no commit is offered. A lane reads ``commit_o`` only while its bit of
``commit_valid_o`` is set. The proof therefore reads both sides through
``formal/mutants/csh_chan_mgr_taken_view.sv``, which passes every port
unchanged but gives ``commit_o.slot`` as 0 while no lane is offered a commit.
The slot, state, idle and operation registers and the handoff decode are left
unmatched, the logic of ``commit_valid_o`` is added to the partitions that
read it, and ABC's PDR engine proves every partition. The shadow RAM is the
same on both sides and stays a black box, and each wide bus is one partition.
The same proof without the mask of the slot failed on ``commit_o``, and the
proof of a copy whose handoff also loads the slot of the host's commit channel
failed on ``commit_o``, ``handoff_ready_o`` and ``handoff_status_o``.

Waivers
-------

M035 is not a real fault. ``pipe_d`` has ``LANE_WB`` entries, so the copy
reads ``pipe_d[LANE_WB]`` past its end, and the value of that read is
undefined. The simulator's two-state start draws it from the seed. At seed 1
it is 1, and the line then equals the design, because a pass's ``late_start``
bit is set only while the pass is valid. At seed 2 in the simulator and in
Verilator it is 0, every late start is lost, and ``corr_lane``, which compares
the ``late_start`` event of every pass with its model, fails on the copy.
The simulator draws such a read afresh for each seed and for each place that
makes it, as a small probe of a packed array read past its end showed (1, 0,
0, 1 and 1 at seeds 1 to 5), so the kill depends on the seed, not on a rule.
In four states the language gives the read the value X, and by reasoning the
lane's assertion ``EventKnown`` would then fire on the copy whatever the seed.
This was not run, because the lane test does not pass in four states on the
unchanged design: the
code RAM's macro models see unknown control or address bits on enabled
accesses, so no deterministic run exists and the row stays waived.

M023 changes only the reset value of a register that is loaded before it is
ever used. The take-tag pipeline of the lane's update block is flushed by the
first passes after reset, because the pass pipeline resets to empty and
no integration-control take reaches the decision stage before a pass read
after reset has shifted its own tag through every stage. No eqy proof of the
whole lane was attempted.

Tests written for survivors
---------------------------

Two rows survived their first test and are now killed by tests of their own,
and a third is killed by a case added to its unit test.

``dv/unit/loop_engine_mutants`` (``make test-loop_engine_mutants``) takes
2,005 updates through the output queue of the loop engine, with the round
index at or around ``apply_index - 16`` and with the apply index near the
split of the 48-bit compare at bit 24 or near the wrap of the index. An update
is expected late exactly when the round index is after ``apply_index - 16``
modulo 2^48, as the loop engine chapter gives it. It was written for M012,
whose line left the table when the check became modular. The loop engine test keeps the round index below 2^24, which
is why M012 survived there.

``dv/unit/corr_lane_mutants`` (``make test-corr_lane_mutants``) drives the
lane control block with the head slot counting through the lane, gives every
slot a disable-now command and writes it back in the cycle where the head
reads the same slot. It expects the command to be taken only with the head 12
slots past the slot, the disable-now request to be set by the command and
cleared by the write-back, and the head read and the slot status to change
only after the clock edge. The lane never writes back the slot it reads at the
head, so the lane test cannot see M018.

The mitigation test (``make test-mitigation``) writes SWAP_HI, reads it before
and after a read of SWAP_LO, and reads it again after the reset in mid
traffic. SWAP_HI is expected to return the high word that the last read of
SWAP_LO latched, and 0 before any such read after a reset. The test read
neither register before, which is why M043 survived there.
