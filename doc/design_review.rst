Design review
=============

The plan of the block was reviewed before design by reviewers who had no part
in it. They worked concrete cases through the plan and reported the faults they
could show. A second reading of the plan added six more cases. Each fault below
was fixed in the plan or in the design, and the last column names the test or
run that covers it. A row whose test does not exist says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A second commit to an armed channel is still being copied into the
       standby bank when the channel's epoch arrives, so the slot flips to a
       bank that is half one commit and half the other.
     - high
     - The standby bank is written in one wide write, in a cycle where no pass
       of that slot is in the lane, and the arm bit is set in that same cycle.
       A replaced commit never applies.
     - PENDING
   * - 2
     - A serial copy of about 100 cycles, one round of slot granularity, code
       Doppler and commits queued on one shadow port push the apply point past
       1 ms plus 100 cycles.
     - high
     - One wide shadow row per channel. A commit is taken by the lane within 28
       cycles of the request, so commits never queue.
     - PENDING
   * - 3
     - Re-coding a tracking channel reloads chip 0 of the next period from the
       old bank, so the first period after the commit correlates the old code
       under the new generation, and the late taps read the old code's last
       chip.
     - high
     - At the epoch where a commit applies the generator re-seeds chip 0 and
       chip 1 from the new bank. Every window chip carries its bank, and a tap
       on a chip of another bank reads 0.
     - PENDING
   * - 4
     - A commit that only changes tap spacing copies a stale carrier frequency
       into the active bank, the NCO jumps and the PLL slips.
     - high
     - Frequency words, phases, integration control and slew state are live
       state. A commit loads the frequency words only with ``load_freq``.
     - PENDING
   * - 5
     - A backward code slew cannot be made by a forward-only generator, and near
       chip 0 the prompt re-crosses the same epoch, dumping twice and applying an
       armed commit twice.
     - high
     - Slews act through the code NCO. A backward slew holds the code phase, a
       forward slew adds at most a quarter chip per sample, and the phase never
       moves backward.
     - PENDING
   * - 6
     - A level step larger than the blanking threshold flags every sample, so
       the noise floor never rises and the AGC never lowers its gain.
     - high
     - The floor is re-seeded from all samples of a window in which more than a
       programmable fraction was flagged, and an event is raised.
     - Not built. Mitigation does not exist yet, so there is no test.
   * - 7
     - The 4-bit FIFO sequence tag wraps every 16 samples, so a drop of exactly
       16 samples passes unnoticed.
     - medium
     - The write side marks the next stored entry with a gap flag and a
       saturating drop count.
     - PENDING
   * - 8
     - Noncoherent sums of a 10.23 Mcps code at the Doppler limit drift 1.3
       chips over 20 ms, and 20 ms of that code do not fit 128 KiB at 4 bits.
     - medium
     - Accumulation addresses follow the drift where it exceeds half a
       hypothesis step, and the sample width is set per code rate.
     - Not built. The acquisition engine does not exist yet.
   * - 9
     - A pass of a slot has read arm=1 and will write back its bank flip up to
       13 cycles later, while a second commit clears arm, writes the standby
       bank and sets arm again. One dump mixes two configurations and the
       surviving arm bit flips the channel back to the old bank.
     - high
     - The lane takes a commit only between a slot's write-back and its next
       read, and does the whole update in that cycle.
     - PENDING
   * - 10
     - A band sample that is never written (valid low for one band clock) lets
       the FIFO level fall by one with no fault, so every channel of the band
       shifts by one sample in measurements marked valid.
     - high
     - The sequence tag counts every band clock, and the read side compares each
       entry's tag with the expected one.
     - PENDING
   * - 11
     - Secondary-code sign changes inside the coherent millisecond of an
       acquisition make the search report a Doppler 750 Hz off.
     - high
     - Each hypothesis block starts its coherent window at its assumed code
       epoch by offsetting the snapshot read address, and one extra
       millisecond is captured.
     - Not built. The rule is in the acquisition chapter and the test plan.
   * - 12
     - Commit A loads a frequency and asks for a loop reset, and its only dump is
       truncated by a spacing-only commit B. The loop engine skips the
       truncated dump and never re-seeds, so the NCO returns to the old
       Doppler.
     - high
     - The lane keeps a reseed flag set by any commit that loads the frequency
       words or resets the loops, and clears it only after a dump that is not
       truncated. The loop engine re-seeds on that flag.
     - PENDING
   * - 13
     - A channel armed for a start index that has already passed waits 2^48
       samples, and a disable never applies because no code epoch comes.
     - high
     - A start index in the past starts the channel at its next pass with a
       late-start flag and interrupt. Disable now acts at the next pass in any
       state.
     - PENDING
   * - 14
     - The acquisition code memory holds 8,192 chips, so a 10,230-chip code
       cannot be searched over a full period.
     - medium
     - The code memory holds 10,230 chips and the replica 20,460 samples.
     - Not built. The rule is in the acquisition chapter and the test plan.
