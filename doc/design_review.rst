Design review
=============

The plan of the block was reviewed before design by reviewers who had no part
in it. They worked concrete cases through the plan and reported the faults they
could show. A second reading of the plan added six more cases (rows 9 to 14),
and a review of the finished RTL and its formal proofs added the rest. Each
fault below was fixed in the plan or in the design, and the last column names
the tests, proofs or runs that exercise the failing case. A row whose test does
not exist says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - Row
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - 1
     - A second commit to an armed channel is still being copied into the
       standby bank when the channel's epoch arrives, so the slot flips to a
       bank that is half one commit and half the other.
     - high
     - The standby bank is written in one wide write, in a cycle where no pass
       of that slot is in the lane, and the arm bit is set in that same cycle.
       A replaced commit never applies.
     - ``make test-corr_lane`` (second commit raised in the head cycle of the pass that
       applies an armed one), ``make test-replace_commit`` at the top (a replacing commit
       60 and 30 cycles before the epoch pass, the first commit never applied), and the
       proofs ``corr_lane/atomic_write``, ``atomic_flip`` and
       ``atomic_bank`` of ``make formal``
   * - 2
     - A serial copy of about 100 cycles, one round of slot granularity, code
       Doppler and commits queued on one shadow port push the apply point past
       1 ms plus 100 cycles.
     - high
     - One wide shadow row per channel. A commit is taken by the lane within 28
       cycles of the request, so commits never queue.
     - ``make test-commit_latency`` (eight commits back to back in each of five
       trials) and ``make test-reconfig`` (eight re-code commits, the first six
       cycles before its epoch), each latency against the requirement of 572,980
       core cycles
   * - 3
     - Re-coding a tracking channel reloads chip 0 of the next period from the
       old bank, so the first period after the commit correlates the old code
       under the new generation, and the late taps read the old code's last
       chip.
     - high
     - At the epoch where a commit applies the generator re-seeds chip 0 and
       chip 1 from the new bank. Every window chip carries its bank, and a tap
       on a chip of another bank reads 0.
     - ``make test-code_gen`` (re-seed with only register B's initial state changed,
       then only the segment states), ``make test-corr_lane`` (re-code commit) and
       ``make test-isolation``
   * - 4
     - A commit that only changes tap spacing copies a stale carrier frequency
       into the active bank, the NCO jumps and the PLL slips.
     - high
     - Frequency words, phases, integration control and slew state are live
       state. A commit loads the frequency words only with ``load_freq``.
     - ``make test-corr_lane`` (spacing-only commit, updates applied on both sides)
       and ``make test-isolation``
   * - 5
     - A backward code slew cannot be made by a forward-only generator, and near
       chip 0 the prompt re-crosses the same epoch, dumping twice and applying an
       armed commit twice.
     - high
     - Slews act through the code NCO. A backward slew holds the code phase, a
       forward slew adds at most a quarter chip per sample, and the phase never
       moves backward.
     - ``make test-corr_lane`` (half-chip and host slews of both signs across chip 0,
       merged slews) and the bump-jump case of ``make test-corners``
   * - 6
     - A level step larger than the blanking threshold flags every sample, so
       the noise floor never rises and the AGC never lowers its gain.
     - high
     - The floor is re-seeded from all samples of a window in which more than a
       programmable fraction was flagged, and an event is raised.
     - ``make test-mitigation`` (a 12 dB step in blanking and then hybrid mode,
       floor re-seed and lockout against the unit model) and ``make test-mit_step`` at
       the top (lockout count and every AGC word against the model)
   * - 7
     - The 4-bit FIFO sequence tag wraps every 16 samples, so a drop of exactly
       16 samples passes unnoticed.
     - medium
     - The write side marks the next stored entry with a gap flag and a
       saturating drop count, and a 16-bit tag counts every band clock, so a
       dropped sample rides as an invalid sample in its own round.
     - ``make test-band_if`` and ``make test-prim_fifo``: drops of 1, 15, 16, 17 and 32
       samples, each riding as exactly that many invalid samples
   * - 8
     - Noncoherent sums of a 10.23 Mcps code at the Doppler limit drift 1.3
       chips over 20 ms, and 20 ms of that code do not fit 128 KiB at 4 bits.
     - medium
     - Accumulation addresses follow the drift where it exceeds half a
       hypothesis step, and the sample width is set per code rate.
     - ``make test-acq_search`` (20 noncoherent ms at 20,460 samples per ms with
       the drift shift, every result field against the unit model and the peak
       where the signal was placed) and ``make test-acq_drift`` at the top (a
       higher peak than the model gives without the shift); the sample width per
       code rate is stated in the acquisition chapter
   * - 9
     - A pass of a slot has read arm=1 and will write back its bank flip up to
       13 cycles later, while a second commit clears arm, writes the standby
       bank and sets arm again. One dump mixes two configurations and the
       surviving arm bit flips the channel back to the old bank.
     - high
     - The lane takes a commit only between a slot's write-back and its next
       read, and does the whole update in that cycle.
     - ``make test-corr_lane`` (second commit timed onto the epoch pass),
       ``make test-commit_replace`` (the second handshake swept over the 28
       cycles up to the pass that applies the armed first) and the proofs
       ``corr_lane/atomic_flip`` and ``corr_lane/atomic_bank`` of ``make formal``
   * - 10
     - A band sample that is never written (valid low for one band clock) lets
       the FIFO level fall by one with no fault, so every channel of the band
       shifts by one sample in measurements marked valid.
     - high
     - The sequence tag counts every band clock, and the read side compares each
       entry's tag with the expected one. A head register holds the oldest entry
       with its compare, so a round start can pass over a late head to the entry
       behind it.
     - ``make test-band_if``: one missing sample rides as one invalid sample and no
       later sample moves, and every round of a sweep of band clock phase and
       period is compared with the testbench's model of the read side
   * - 11
     - Secondary-code sign changes inside the coherent millisecond of an
       acquisition make the search report a Doppler 750 Hz off.
     - high
     - Each hypothesis block starts its coherent window at its assumed code
       epoch by offsetting the snapshot read address, and one extra
       millisecond is captured.
     - ``make test-acq_secondary``: 2,046-chip code with the 20-bit secondary
       code and its epoch mid-window, bin 0 against the floating-point search
   * - 12
     - Commit A loads a frequency and asks for a loop reset, and its only dump is
       truncated by a spacing-only commit B. The loop engine skips the
       truncated dump and never re-seeds, so the NCO returns to the old
       Doppler.
     - high
     - The lane keeps a reseed flag set by any commit that loads the frequency
       words or resets the loops, and clears it only after a dump that is not
       truncated. The loop engine re-seeds on that flag.
     - ``make test-loop_engine`` (re-seed carried through a truncated dump) and
       ``make test-corr_lane`` (reseed flag kept until a dump that is not truncated)
   * - 13
     - A channel armed for a start index that has already passed waits 2^48
       samples, and a disable never applies because no code epoch comes.
     - high
     - A start index in the past starts the channel at its next pass with a
       late-start flag and interrupt. Disable now acts at the next pass in any
       state.
     - ``make test-disable_cases`` (late start, disable now on an armed channel and
       on channels at code rate 0) and ``make test-corr_lane``
   * - 14
     - The acquisition code memory holds 8,192 chips, so a 10,230-chip code
       cannot be searched over a full period.
     - medium
     - The code memory holds 10,230 chips and the replica 20,460 samples.
     - ``make test-acq_e6_full``: all 20,460 hypotheses of the 10,230-chip
       two-segment code, record against the model
   * - 15
     - After 128 commits without a reseed, the 8-bit modular compare takes
       records of the current generation for old ones and every loop, lock and
       integration-control record is discarded.
     - high
     - The reseed generation never trails the generation by more than 64.
     - ``make test-corr_lane`` (200 plain commits with the loop running)
   * - 16
     - Two host slews two rounds apart: the second replaces the waiting first
       and one commanded slew is lost without a count.
     - medium
     - Waiting slews of one kind add up, and the slew count counts every record.
     - ``make test-corr_lane`` (two and three slews back to back, host and
       bump-jump slews meeting)
   * - 17
     - A full integration-control queue defers a channel's post, so whether it
       lengthens its integrations depends on how many other channels posted.
     - medium
     - One waiting record per channel, in the dump manager and the lock unit.
     - ``make test-dump_mgr`` (two runs differing in one channel's setting)
   * - 18
     - Two dumps of one channel reach the lock unit three cycles apart after a
       disable now right behind an epoch.
     - medium
     - The dump manager keeps two dumps of one channel six cycles apart.
     - ``make test-dump_mgr`` and ``dump_mgr/forward`` of ``make formal``
   * - 19
     - Every band fault slips the band against the time base for good.
     - medium
     - Samples keep their rounds by tag. Only a band that runs off by more than
       its FIFO holds is re-centred, and the shift is counted in SLIP.
     - ``make test-band_if`` (no-slip cases, forced re-centring, and recentrings
       in the sweep of band clock period, each shift against the model)
   * - 20
     - A reset of one clock domain changes FIFO and handshake outputs in the
       other domain between its clock edges.
     - medium
     - Each side is reset by its own reset and learns of the other side's reset
       through a synchronized handshake.
     - ``make test-prim_fifo``, ``make test-prim_sync`` and ``make test-band_if``
       (outputs change only on their own clock edges)
   * - 21
     - The update arbiter and the lane's commit port take a transfer while the
       core reset is asserted.
     - medium
     - Both ports stay closed until the first clock edge after reset.
     - ``update_arb/*_reset`` and ``corr_lane/reset`` of ``make formal``
   * - 22
     - Reads of 14-, 28- and 84-entry arrays and of RAM rows can pass the end
       of the array, so a netlist started from X or compared for equivalence
       sees arbitrary values where simulation sees X.
     - medium
     - The RAM and register-file wrappers read through arrays padded to the
       address range with zeros, and the lane, loop engine, lock unit and dump
       manager select by compare or pad their arrays.
     - ``make synth``: no unit log and no whole-design log reports a read past
       the end of an array
   * - 23
     - A code period shorter than about 24 samples lets other channels' traffic
       delay an integration-control record past the epoch it was posted for,
       so one channel's integration edges depend on the others.
     - medium
     - A commit whose code period is below 32 samples is refused with SLVERR.
       The bound follows from the worst delay of such a record, 442 cycles.
     - ``make test-chan_mgr`` (codes of 1, 2, 7, 12 and 15 chips at exactly 32
       samples, one word below and one word above)
   * - 24
     - The specification did not say which pass first sees a commit, so the
       reference model accepted either of two epochs for a commit written close
       to one and could not tell a commit applied an epoch early or late.
     - medium
     - The interface chapter states the take in cycles from the write
       handshake, and the model follows it with no fork.
     - ``make test-commit_epoch`` and ``make test-commit_epoch_late`` (28
       consecutive handshake cycles around the epoch pass between them, every
       record compared)
   * - 25
     - A coefficient swap of the notch bank loaded notch 3 a round early and
       notch 0 twice, so the last sample of the old set ran with the new
       coefficient and notch 0 lost the adaptation step of the swap sample.
     - high
     - The swap is carried into the next round by a flag, and each notch loads
       once, in cascade order, in the cycle before its first item.
     - ``make test-mitigation_cascade`` (swaps into running notches) and the
       assertions ``LoadsInCascadeOrder`` and ``SwapLoadsEveryNotch``
   * - 26
     - A refused host access to a code RAM page steered the RAM address away
       from the generator's read in that slot's cycle, so a running channel
       read a wrong chip.
     - high
     - The address follows the host only for an access that is carried out.
     - ``make test-code_gen`` and ``make test-corr_lane`` (refused reads and
       writes to running pages with every dump compared)
   * - 27
     - Operand registers with wide fan-out in the loop engine, the band
       interface, the ring DMA and the time base leave the whole design short
       of 572.88 MHz by netlist timing, although each unit meets on its own.
     - medium
     - Operands are duplicated as kept copies, register decodes are registered
       before they fan out, and wide adds and multiplies are split over
       stages.
     - ``make synth``; the design still misses, see the known issues
   * - 28
     - Commits of the commit sweep run back to back (channel 9, handshakes 19
       and then 18 cycles before the epoch pass) looked as if a replacing
       commit taken in the two slots before the epoch pass applied at that
       epoch, one epoch before the commit rule.
     - none
     - None needed. The first commit is seen by the pass that starts a period
       and applies at the end of it, and the second, taken after that pass,
       applies at the next epoch. The hand run had read the generation before
       the first commit applied, so it counted the first commit's change for
       the second. The block follows the rule for every pair of handshakes.
     - ``make test-chan_mgr`` (host interface, channel manager and a lane:
       1,148 pairs of COMMIT handshakes over two rounds around the epoch pass,
       and around the next epoch's pass for the second, with and without a
       new row between them, every dump compared with the rule)
   * - 29
     - A handoff just after a disable now of an idle channel was said to be
       answered started and then dropped by the lane.
     - none
     - None needed. The lane takes a commit only in the two cycles before a
       head cycle of its channel, so a handoff sent after a disable now is
       taken after the pass that carries it out. The interface chapter now
       gives the cycle of the handoff check and the cycle in which a pass
       changes the status, so busy or started is known in advance.
     - ``make test-chan_handoff`` (disable now of an idle, armed and tracking
       channel swept over two rounds in steps of three cycles, a handoff 2 to
       30 cycles after it in steps of two, the
       answer compared with the rule and the channel's state and generation
       with the answer)
   * - 30
     - A reset synchronizer fed by another one (the sample FIFO and the AGC
       handshake behind the core reset) was cleared only by its flops'
       edge-triggered reset. Started from a random state, the upstream output can
       be low from time zero with no falling edge, so the downstream output
       kept its start value while its input was low, and the FIFO's and the
       handshake's assertions sampled random pointers at the first clock
       edge. Silicon clears these flops by level, so only simulation saw it.
     - medium
     - The synchronizer's output is the AND of its second flop and its input,
       so it is low whenever the input is low.
     - ``make test-prim_sync`` (16 chained pairs under a reset held low from
       time zero: both levels low before the first clock edge and while the
       input is low, and released on exactly the second edge of their own
       clock), and ``make test-prim_reset`` (sixteen FIFOs and handshakes
       behind their own core reset synchronizers from a random start, where
       ``RdGrayMatchesBin`` fired at the first core edge in Verilator before
       the fix). ``acq_reset`` also passes in Verilator from a random start
       state (``+verilator+rand+reset+2``). Which other top-level tests have
       run in Verilator on the present tree is given in the coverage chapter,
       "Results"
   * - 31
     - A lane kept one generation and one host bit for a waiting slew sum. A
       host slew that joined a waiting loop slew of an older generation was
       discarded with it, and a loop slew of an older generation that arrived
       while a host slew waited was applied with it.
     - high
     - Each slot holds the host part and the loop part of a sum apart, the loop
       part with the generation of its newest record. A loop slew that is old
       on arrival is dropped at the port, and the write-back of a pass that
       moves the reseed generation drops an old loop part while the host part
       still applies.
     - ``make test-slew_stale`` (both cases at the top, against the model),
       ``make test-corr_lane`` (directed commits that re-seed the loops while a
       sum waits, and old loop slews taken in and around the write-back cycle)
   * - 32
     - A late band head seen in the last slot of a round hid the on-time entry
       behind it, so a sample that reached the FIFO in time became a
       substitute, and a missing sample counted as an underflow when its next
       entry first appeared in a round start cycle.
     - medium
     - A head register holds the oldest entry with its compare, so a round
       start delivers the entry behind a late head, and the cause follows from
       the round's first entry that is not late.
     - ``make test-band_if`` (late entries seen in slots 6 to 13 with the
       on-time entry behind them, missing samples whose next entry appears in
       slots 9 to 2, and a sweep of band clock period and phase), and
       ``make test-band_phase`` at the top (band clocks of 13, 15 and wandering
       core cycles, and placed late pairs and round-start arrivals)
   * - 33
     - The loop engine's input queue could fill under a burst of dumps and hold
       the dump manager's forward for a time no one had bounded, so the bound
       of an integration-control record rested on an assumption.
     - medium
     - The queue holds 96 dumps, and a truncated dump no longer waits for its
       channel's earlier dump, so with every code period of at least 255
       samples at most 72 dumps wait and a forward is never held. An assertion
       fires on a held forward.
     - ``make test-loop_engine`` (84 epoch dumps and 14 disables now in 98
       cycles with the update port granted one cycle in four, and a cycle
       checker of the forward and issue rules on every case)
   * - 34
     - With one-period integrations on codes of under about 230 samples, every
       loop and lock record was replaced by the next dump's before it applied,
       so such loops never updated.
     - medium
     - A commit whose code period is under 255 samples is refused with SLVERR.
     - ``make test-chan_mgr`` (both sides of the boundary for codes of 1, 2,
       17, 64 and 127 chips) and ``make test-short_code`` at the top
   * - 35
     - The loop engine compared the round index with a record's late bound as
       unsigned 48-bit numbers, so records of dumps within 240 rounds of the
       wrap of the round index were counted late and failed the engine's
       assertion, about 80 days after reset or at once after a preset.
     - medium
     - The late check is modular. The high halves are subtracted and the low
       halves compared, which is exact while the indices lie within 2^47
       rounds of each other.
     - ``make test-preset_running`` (tracking loops across the wrap after a
       preset near 2^48)
   * - 36
     - A lane tested whether an integration-control record was due at the next
       pass with a split compare that missed apply indices whose low 16 bits
       are 0, so such a record became due one pass late and could miss the
       epoch at its apply index.
     - medium
     - The head cycle forms the next round index in three 16-bit parts and the
       due test uses the same compare as every other index compare.
     - ``make test-corr_lane`` (scenario ``index_boundary``: apply indices with
       low 16 and low 32 bits of 0 and at the wrap, each on an epoch)
   * - 37
     - A lane kept one generation, of the newest record, for the loop part of
       a waiting slew sum. A loop slew of the reseed generation and a current
       one, both taken before the write-back of a plain commit's pass that
       moves the reseed generation by one step, were applied together when the
       old one came first, and both discarded when the current one came
       first.
     - medium
     - The loop part is split into a base part (records of the reseed
       generation they were compared with) and an ahead part that keeps the
       generation of its oldest record, and the write-back drops each part
       that the new reseed generation has passed. The interface rule judges
       every loop slew by its own generation.
     - ``make test-corr_lane`` (scenario ``generation``: both orders, taken
       before the head read of the commit pass and between its head read and
       write-back; all four fail on the lane before the change)
   * - 38
     - The commit check held only the committed code word to the 255-sample
       bound. Loop code words and code slews that later shortened a period
       below it were applied, after which loop and lock records could be
       replaced before they applied and the loop engine's input queue could
       fill.
     - high
     - The lane refuses a code word whose period is below 255 samples, or
       below it at the largest slew step while a positive slew drains or
       applies, and a code slew sum that is not negative whose period at the
       word in force plus that step is below it.
       The record's carrier word still applies, and each refusing pass counts
       in the new ``REFUSED`` register.
     - ``make test-corr_lane_period`` (the largest word of a 25-chip code and
       one above it, a bump-jump slew on it, a word while a 50-chip slew
       drains, and slews at the largest slewing word of a 100-chip code and
       one above, every dump compared with the model; the cases fail on the
       earlier lane, which applies both words and every slew) and
       ``make test-chan_mgr`` (the ``REFUSED`` counter)
   * - 39
     - The bound of 72 waiting dumps in the loop engine's input queue was a
       count by hand that rested on code periods of 255 samples, which loop
       words and slews could break.
     - medium
     - The loop engine chapter derives the bound from the three rates the
       interface specification states (shortest period, ``COMMIT`` rate and
       the arbiter's least service): at most ``A(T) - I(T - 1)`` dumps wait,
       largest at 72 from cycle 98 to 106, and the engine is empty again by
       cycle 762. The lane's refusals (row 38) make the period rate hold.
     - ``make test-loop_engine`` (84 epoch dumps and 14 disable-now dumps in
       98 cycles with the update port granted one cycle in four, queue peak
       at most 72, and ``ForwardNeverHeld`` on every case)
   * - 40
     - A band that ran off by more than 32,767 samples, for example a band
       clock stopped for 40,000 rounds, was recentred with a 16-bit shift, so
       ``SLIP`` and ``START_INDEX`` were wrong by a multiple of 65,536 and
       nothing showed it.
     - high
     - The band tag has 48 bits. Placement still compares its low 16 bits, and
       the shift of a recentring is the 48-bit difference, so ``START_INDEX``
       is exact modulo 2^48. SLIP keeps 16 bits and saturates, and its new
       bit SATURATED tells software that it no longer holds the sum.
     - ``make test-band_if`` (band clock stopped for 32,765, 32,768 and 40,000
       rounds and reads held for 36,000 band clocks, each checked on
       START_INDEX against the band edges and on SLIP and SATURATED; the
       40,000-round stop fails on the earlier RTL)
   * - 41
     - A band clock with two edges in one core clock period can leave two late
       entries ahead of the entry of a round, which then rides as a
       substitute.
     - low
     - None needed in the RTL. A front end locked to the nominal 40.92 MHz
       would need a period error of more than 12 core cycles. The interface
       specification now requires every band clock period to be longer than
       a core clock period, which is the condition under which the read side
       sees at most one new entry a cycle.
     - ``make test-band_if`` (sweep with band clock periods of 1.05 and 1.1
       core cycles, after stops that leave the band behind, with the model's
       check that every sample seen by its round start is delivered)
   * - 42
     - With ``PERIODS`` equal to the cycle length ``K`` in bit mode or in
       secondary mode with ``DATA`` (20 ms integrations on 50 bit/s data),
       every checked dump starts a bit and only sets the polarity, so a slip
       of the bit edges or of the code was never found and the channel kept
       integrating across bit edges until a commit.
     - high
     - A synced channel counts the bit starts since its last compared dump.
       The eighth starts a verification of one cycle of one-period dumps,
       whose truncated first dump sets the polarity and whose other dumps are
       compared, and the integrations then lengthen on the cycle again.
     - ``make test-dump_mgr`` (bit sync at 20 periods and a 10-bit code with
       data at 10 periods, a slip of half a bit and of one code period, the
       loss found in the first verification and the sync found again), and
       ``make test-sync_verify`` at the top (bit sync at 20 periods on codes of
       300 and 255 samples a period and a 10-bit code with data at 10
       periods, the loss in the first verification after a slip and the sync
       found again, every record against the model).
   * - 43
     - The acquisition record had no field for the second peak's Doppler bin,
       so software could not tell a second peak in another bin, such as a
       cross-correlation peak, from a side peak of the first.
     - low
     - The record has a fifth word whose bits 6:0 hold ``second_bin``. The
       ring DMA writes acquisition records of five words and prompt records
       of four.
     - ``make test-acq`` (word 4 of every record against the core's result and
       the bin range), ``make test-ring_dma`` (five-word acquisition records
       written and wrapped at the ring end), ``make test-acq_search`` (the
       core's ``second_bin`` against the model) and ``make test-acq_ring``
       (every record's fifth word against the top-level model, a record
       wrapped at the ring end)
   * - 44
     - The register header defined the record offsets of ``second_mag``,
       ``cell_count``, ``ho_result``, ``noncoh_m1`` and ``second_hyp`` with no
       space between name and value, so each became an empty macro with the
       value in its name, and software using them did not compile.
     - low
     - The five definitions are separated, and the testbench package generated
       from the header now carries them.
     - ``scripts/gen_tb_regs.py --check`` on the committed header and package.
       No software test compiles the header.
   * - 45
     - A FLOOR write acting in slot 5 of a round whose floor update is made
       gets the update's step formed in slot 4 from the floor before the
       write, so the floor reads the written value plus the old floor's step,
       which moves the threshold of later rounds and can wrap the 16-bit
       floor.
     - medium
     - The step is formed from the written value when a write lands in the
       step's slot. Assertion ``StepFromFloorInPlace``.
     - ``make test-mitigation`` (FLOOR writes acting in slots 4, 5, 6 and 7
       against the rule, failing on the old blanker), ``make
       test-mit_write_timing`` at the top (a FLOOR write acting in slot 5
       against the model)
   * - 46
     - A DETECT write acting in slot 1 reaches one detection with its FULL
       field and not its MULT field, because MULT enters the threshold product
       in slot 0 while FULL was compared with the live register in slot 1.
     - low
     - FULL is taken in slot 0 with MULT. Assertion ``FullTakenWithMult``.
     - ``make test-mitigation`` (FULL changes acting in slots 0 and 1 against
       the same change of MULT, pulse and blanked counts, failing on the old
       blanker), ``make test-mit_write_timing`` at the top (a FULL
       change from slot 1 against a MULT change, PULSES, BLANKED and the
       records against the model)
   * - 47
     - An ABORT acting in slot 4 of the last round of a snapshot sample left
       the capture's round use set, because the stop was a branch behind the
       cosine load, so a sample was offered in slot 9 with the engine idle.
     - medium
     - A stop clears the round's use in every cycle, ahead of the stage
       branches.
     - ``make test-acq`` (an ABORT in slot 4 for five snapshot samples and in
       every slot of one, failing on the old capture), ``make
       test-acq_abort_sample`` at the top, where the stray sample fails only
       the block's own assertion ``CaptureOnlyWhenRunning``, because the next
       capture start clears it before it reaches a port
   * - 48
     - A commit with ``load_freq`` clear that re-codes a running channel to a
       shorter code keeps the lane's running code word, while the commit check
       looked only at the row's ``code_freq``. A 100-chip code at word
       610,559,076 re-coded to 25 chips runs periods of about 176 samples, so
       loop and lock records are replaced before they apply and the loop
       engine's input queue can fill.
     - high
     - A commit with ``load_freq`` clear and a code of fewer than 255 chips is
       refused with SLVERR, because a code of 255 chips or more has periods of
       at least 255 samples at every code word. Assertion
       ``CommitKeptWordShortCode``.
     - ``make test-chan_mgr`` (1, 25, 254 and 255 chips with ``load_freq``
       clear and set, failing on the old channel manager), ``make
       formal-chan_mgr`` (``whole_kept_word``), ``make test-code_bound`` at
       the top
   * - 49
     - The top-level ring readers stepped RD one record at a time until it
       equalled WR, so a record length that differed between the block and
       the testbench spun the reader in zero simulated time, past the cycle
       watchdog.
     - medium
     - Each reader counts the records from the distance of RD to WR and fails,
       and stops reading that ring, when WR lies outside the ring or not a
       whole number of records past RD.
     - ``make test-main_path``, ``make test-ring_errors``, ``make
       test-ring_recovery``, ``make test-acq_ring``; the failure was shown on
       copies of the testbench with wrong record lengths
   * - 50
     - The constraints cut every clock-domain crossing, so nothing checked that
       the Gray bits of a band FIFO's read pointer, which can step on two
       consecutive core cycles, reach the band-side synchronizer within a core
       period of each other, that a FIFO entry reaches the core registers
       before its write pointer has crossed, or that the AGC handshake word
       arrives while it is held. A sample could then be taken twice or lost.
     - medium
     - Each crossing has a maximum delay that does not count clock latency
       (half a core period for the pointer bits, a core period for the other
       synchronizer inputs, two for the FIFO entries, one band period for the
       handshake word), and the layout checks the pointer bits' skew from one
       launching edge (synthesis chapter, Crossing bounds).
     - ``make synth`` (every crossing path with its slack in
       ``crossings.txt``) and ``make pnr`` (the crossing columns of
       ``band_if_a`` and ``band_if_b`` at WC and BC)
   * - 51
     - Every port had input and output delays and nothing else, so port paths
       were timed with the output cell driving no load and an ideal input
       edge, against a budget that includes the SoC side's route.
     - low
     - Outputs drive 18 fF at the block's ports and 4 fF at a unit boundary,
       and every input is driven by a BUFx4 cell (synthesis chapter, Port
       budgets).
     - ``make synth`` and ``make pnr``
   * - 52
     - A SWAP.ARM disarm carried out in slot 2 of the round that decides a
       swap cleared ARM while the swap went on to its flip, so ARMED read 0,
       the standby bank took writes while the swap loaded from it, and an arm
       written before the flip was lost.
     - medium
     - A disarm carried out in the decision's cycle is dropped, and ARM clears
       at the flip (mitigation chapter, Coefficient banks and swap).
     - ``make test-mitigation`` (disarms in slots 0 and 1 of decision rounds,
       STATUS and a refused standby write before the flip), which fails on
       the old RTL and fires ``StandbyHeldForLoad``
   * - 53
     - The reference model made the loop record and the integration decision
       when a dump closed, so the cycle from which a write of the loop
       engine's, dump manager's or lock unit's settings acts on a dump was
       untested at the top level.
     - medium
     - The specification states the cycle in which each unit reads each
       setting for a dump (issue, 31 cycles after issue, the cycle after the
       take, and 1, 12 and 19 cycles after the lock unit's forward), and the
       model takes each there.
     - ``make test-effect_cycles`` (61 writes placed one cycle before, at and
       after the read, every record compared), which fails with the model
       reading one cycle early for each unit
   * - 54
     - Three units synthesized alone missed the clock by netlist timing from
       their unit boundary ports: the lane by 4.5 ps, the search core by
       16.3 ps and the loop engine by 1.7 ps.
     - low
     - The lane loads its first host or ahead index a cycle late from the
       registered port index, the search core copies its drift step at the
       start of a search, and the loop engine decodes each register write
       apart from the response select and keeps the nominal word by byte,
       with no change of cycle timing (synthesis chapter, Measured results).
     - ``make synth SYN_TOPS="csh_corr_lane csh_acq_search
       csh_loop_engine"``; ``make test-corr_lane`` and ``make
       test-loop_engine`` reach the new late load and byte writes
   * - 55
     - The band FIFO's read pointer closed a loop of 20 levels in one core
       cycle, from the read pointer through the entry read, the band
       interface's pop decision and the increment back into the pointer, so
       the small build missed the clock by 26.6 ps and the margin moved across
       zero between synthesis runs.
     - medium
     - The band interface pops whenever the FIFO shows an entry and its head
       register is empty or gives up its entry, and the FIFO keeps the next
       pointer, its Gray form, a one-hot select of the oldest entry and its
       level in registers, with no change at any port (band interface
       chapter, Read side).
     - ``make synth SYN_TOPS="csh_gnss csh_gnss_small"``; ``make
       test-band_if``, ``make test-prim_fifo`` and ``make
       formal-async_fifo`` on the new read side
