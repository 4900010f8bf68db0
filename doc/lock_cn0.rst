Lock and C/N0 unit
==================

``csh_lock_cn0`` estimates the carrier-to-noise density ratio of every channel
and sets its lock flags. It sees every dump that the loop engine takes, one per
cycle, and keeps the state of each channel's current window in a RAM. A window
is a programmable number of used dumps. When a window completes, the unit sends
one update record with the new C/N0 and lock flags to the lanes, where they
appear in the measurement entries, and the same values can be read from its
registers.

The estimator works on the prompt correlator only. It assumes that the carrier
phase is tracked, so the signal lies in the in-phase arm and the quadrature arm
holds noise. Data bit transitions do not matter, because only squares and sign
corrected products of the prompt are summed.

Ports
-----

=====================  =====  ==============  ==================================================
Port                   Dir    Type            Description
=====================  =====  ==============  ==================================================
clk_i                  in     logic           Core clock
rst_ni                 in     logic           Core reset, active low
round_i                in     round_t         Round broadcast (not used)
reg_req_i              in     reg_req_t       Register request, window 0x06000
reg_rsp_o              out    reg_rsp_t       Register response
dump_valid_i           in     logic           A dump is taken by the loop engine in this cycle
dump_i                 in     dump_t          The dump
dump_ready_o           out    logic           Always 1
upd_valid_o            out    logic           An update record is offered
upd_o                  out    update_t        The update record
upd_ready_i            in     logic           The update arbiter takes the record
irq_lock_change_o      out    logic           One-cycle pulse when a channel's lock flags change
=====================  =====  ==============  ==================================================

``dump_ready_o`` is tied to 1, in reset as well, and the unit never stalls.
The loop engine, which decides the flow, takes no dump in reset. Two dumps of one
channel must be at least three cycles apart, because each of the channel's two
window words is written back two cycles after it is read (see Pipeline). The
dump manager forwards the dumps of one channel at least six cycles apart (see
its chapter), and an assertion checks the three cycles here.

Dump classes
------------

Every dump is first classified.

* A dump with ``flags.first`` or ``flags.reseed`` set, or the first dump that
  the unit sees for a channel after reset, is a restart. A restart clears the
  channel's window, its lock counters, its lock flags and its C/N0.
* A dump with ``flags.truncated`` or ``flags.invalid`` set is skipped. It adds
  nothing to the window and the next used dump has no previous prompt.
  A skipped dump does not restart the window unless it is also a restart.
* Every other dump is used.

A restart that is also skipped leaves an empty window. A restart that is used
becomes the first dump of the new window.

Prompt normalization
--------------------

The first used dump of a window fixes the window's shift and length:

* ``sh = floor(msb(samples) / 2)``, where ``msb(x)`` is the bit position of
  the leading one of ``x``. ``samples`` is at least 1, so ``sh`` is 0 to 9.
* ``k`` is ``WINDOW_LOG2`` as it stands in cycle 1 of that dump (see
  Pipeline), and the window holds ``K = 2^k`` used dumps. A later change of
  ``WINDOW_LOG2`` applies from the next window.

For every used dump of the window, the prompt sums are scaled and saturated to
16 bits::

    i = sat(P.i >>> sh)        q = sat(P.q >>> sh)
    sat(x) = min(max(x, -32767), 32767)

``>>>`` is an arithmetic shift (rounding toward minus infinity). The shift
depends on the integration length, so the noise in ``i`` and ``q`` has about
the same size for 1 to 20 ms dumps (70 to 90 at the noise level of the
accuracy measurement below).

Window sums
-----------

The channel's RAM entry holds the sums of the current window. Every used dump
adds to them as follows, all in exact integer arithmetic.

============  ===========  =====================================================
Sum           Width        Added per used dump
============  ===========  =====================================================
``n``         8 bits       1 (used dumps in the window so far)
``SI``        37 bits      ``i * i``
``SQ``        37 bits      ``q * q``
``NS``        27 bits      ``samples``
``FC``        39 bits      ``dot >= 0 ? cross : -cross``, signed
``FD``        38 bits      ``|dot|``
============  ===========  =====================================================

``dot`` and ``cross`` are formed with the previous used dump's ``i`` and
``q`` (``ip`` and ``qp``), as 32-bit signed values::

    dot   = ip * i + qp * q
    cross = ip * q - qp * i

They are added only when a previous prompt exists. It does not exist after a
restart or a skipped dump. It does exist across the boundary between two
windows, even when the two windows have different shifts. Every used dump
stores its own ``i`` and ``q`` as the previous prompt for the next one.

The window completes with the used dump that makes ``n`` equal to ``K``. Its
sums are evaluated as below, and the sums are then cleared for the next window.
The previous prompt is kept.

Logarithm
---------

``L(x)`` is the base-2 logarithm of an unsigned integer ``x >= 1`` in unsigned
fixed point with 16 fractional bits. It is formed without division from the
position of the leading one and a 256-entry table::

    e    = msb(x)
    j    = the 8 bits of x below its leading one, zero-filled on the right
           when e < 8 (j = floor(x * 2^(8-e)) - 256 for every e)
    L(x) = e * 65536 + TBL[j]
    TBL[j] = round(65536 * log2(1 + (j + 0.5) / 256))

The table is computed at each midpoint, so the largest error of ``L`` is about
0.0028 (0.008 dB). No entry lies within 0.0002 of a rounding tie. The entries
run from ``TBL[0] = 184`` to ``TBL[255] = 65444``. The table is generated by
the script named in the RTL file that holds it.

C/N0
----

The estimate is the ratio of signal power to noise power in one dump, divided
by the mean integration time::

    C/N0 = (SI - SQ) / (2 * SQ) / (NS / (K * fs))

with ``fs = 40.92 MHz``. In the log domain, with ``SS = SI - SQ``::

    D   = L(SS) - L(SQ) - L(NS) + (k - 1) * 65536 + LFS
    cn0 = min(max(floor((D * G + 2^19) / 2^20), 0), 65535)

``D`` is a signed value in units of 2^-16 of log2 and fits in 24 bits.
The constants are:

=========  ===========  ==========================================================
Constant   Value        Definition
=========  ===========  ==========================================================
``LFS``    1,657,163    ``round(65536 * log2(40.92e6))``
``G``      12,330       ``round(2^12 * 10 * log10(2))``, the scale from 2^-16 log2
                        units to 2^-8 dB
=========  ===========  ==========================================================

``D * G`` is a signed product and the floor rounds toward minus infinity.
``cn0`` is C/N0 in dB-Hz in unsigned 8.8 fixed point. Two cases bypass the
formula:

* ``SI <= SQ`` (no signal above the noise): ``cn0 = 0``.
* ``SQ = 0`` and ``SI > 0``: ``cn0 = 65535``.

The estimate reads low when the carrier phase is not tracked, because signal
power then leaks into ``SQ``. It is not meant for a channel that runs on its
frequency loop alone.

Lock detectors
--------------

Each completed window gives three detector results, with thresholds read from
the registers in the cycles of the completing dump given under Pipeline:

=========  ======================================================================
Detector   Passes when
=========  ======================================================================
code       ``cn0 >= CN0_THRESH``
carrier    ``256 * (SI - SQ) >= CARR_THRESH * (SI + SQ)`` and the code detector passes
frequency  ``FD > 0`` and ``256 * |FC| <= FREQ_THRESH * FD`` and the code detector passes
=========  ======================================================================

The carrier detector compares the narrowband power difference ``SI - SQ``
with a fraction ``CARR_THRESH / 256`` of the wideband power. At a phase error
``phi`` and a dump signal-to-noise ratio ``s`` its ratio tends to
``s * cos(2 * phi) / (s + 1)``. The frequency detector compares the mean phase
change per dump, corrected for data signs, with ``atan(FREQ_THRESH / 256)``.
Both are scale-free, so they would also pass on noise alone. They only count
when the C/N0 is above the code threshold.

Each of the three flags has a 3-bit counter per channel. With
``N = LOCK_COUNT`` (1 to 7), a completed window updates every counter ``c``
and flag ``f``::

    c0 = min(c, N)
    c' = pass ? min(c0 + 1, N) : max(c0 - 1, 0)
    f' = (c' == N) ? 1 : (c' == 0) ? 0 : f

A flag is therefore set after ``N`` more passing than failing windows and
cleared after ``N`` more failing ones. ``sync`` is the dump manager's sync flag
that rode with the dump completing the window (``dump_sync_i``, see
Synchronization in the interface specification). It is 0 after a restart.

A restart sets every counter, every flag and ``cn0`` to 0 before the dump is
used. A restart with ``K = 1`` that is used completes its window at once.

Update records
--------------

Each restart and each completed window sends one update record, in dump order.
A used restart that completes its window sends one record, with the window's
results. The record is:

=================  =============================================================
Field              Value
=================  =============================================================
chan, gen          Channel and generation of the dump
apply_index        Dump index plus T_apply (256), modulo 2^48
host               0
cn0_vld, lock_vld  1
cn0                ``cn0`` after the window, or 0 after a restart
lock               ``{sync, code_lock, freq_lock, carr_lock}`` after the window, or 0
other valid bits   0
=================  =============================================================

The same values are written into the channel's ``LOCK_STATUS`` register.
``irq_lock_change_o`` pulses once for every record whose lock flags differ
from the channel's previous flags.

The records wait for the update arbiter in a queue that holds at most one
record per channel, built like the update queue of the dump manager: a RAM
word per channel, a waiting bit per channel and a FIFO of channel numbers. A
record of a channel that already has one waiting replaces it in place and
keeps its position, and ``LOCK_LOST`` counts it. The lanes would replace the
older record in the same way, because both records carry the apply index of
their dump plus T_apply and the older one cannot have applied before the
newer one arrives. Records leave in the order in which their channels joined
the FIFO. A record in the output register is no longer replaced. A record is
written to the queue in cycle 20 of its dump (see Pipeline). It replaces a
record of its channel that is still in the queue at the end of cycle 19, and
otherwise its channel joins the FIFO. The channel at the head moves to the
output register three or more cycles after it joined, in a cycle in which the
register is empty or taken by the arbiter and no record of the same channel is
written, and its record is offered from the next cycle. The interface
specification gives the whole path to the lane (Updates, Delivery of update
records). Nothing is ever dropped, and the queue cannot overflow, so no record
of one channel depends on how many other channels have records waiting. With
the arbiter serving this port at least one cycle in four, a record waits at
most 4 x 84 cycles, so a replacement in the queue needs windows that complete
faster than that, such as windows of one dump on codes shorter than 24
samples, which the channel manager refuses (codes under 255 samples), or a
held update port. At the lane a lock record applies 256 rounds after its
dump, and the record of a one-dump window on a code of 254 samples or less
would be replaced there by the next window's. The 255-sample limit of a
commit is set for that reason (interface specification, Delivery of update
records).

Pipeline
--------

The state of a channel's window is kept in two words. The control word holds
the used dump count, the window's length and shift, and the previous prompt,
in a flop array. The sums word holds ``SI``, ``SQ``, ``NS``, ``FC`` and ``FD``
in a RAM. The control word is read in the cycle of the dump and written back
two cycles later, before any product is formed. The products are formed
outside that loop, and the sums word is read in cycle 7 and written back in
cycle 9. The counters, flags and C/N0 of every channel sit in a flop register
file that is read in cycle 18 and written in cycle 20.

==========  ====================================================================================
Cycle       Work
==========  ====================================================================================
0           Dump presented, control word and known bit read
1           Restart and skip, ``WINDOW_LOG2`` read, prompt scaled and saturated, product operands
2           Count and window completion, control word written back, byte partial products
3 to 4      The six 32-bit products, each from its four byte partial products
5 to 6      ``dot``, ``cross`` and the sign of ``dot``
7           Sums word read
8 to 9      The five sums in two parts, sums word written back (cleared at completion)
10 to 11    ``SI - SQ`` and ``SI + SQ`` in two parts, zero tests
12          Leading ones, ``CARR_THRESH`` and ``FREQ_THRESH`` read into products of 4-bit by
            12-bit parts
13 to 15    Mantissa indices, table lookups and ``D``, detector margins in three 16-bit segments
16 to 18    ``D * G + 2^19`` in three 14-bit segments
19          Clamp, ``CN0_THRESH`` and ``LOCK_COUNT`` read, code detector, counters and flags
20          Counters and flags written, record queued
==========  ====================================================================================

A restart or a completed window therefore reaches the queue twenty cycles
after its dump. Every wide sum is split into parts whose carry is registered
between stages, so that no stage holds a long carry chain.
The detector margins ``256 * (SI - SQ) - CARR_THRESH * (SI + SQ)`` and
``FREQ_THRESH * FD - 256 * |FC|`` are summed in 48 bits from rows of partial
products, and a detector passes when its margin is not negative. ``D * G`` is
summed from ``D + 2^24``, which is never negative, with the offset taken back
in a constant row. All of these sums are exact, so the results are those of
the formulas above.

Each setting is read in one cycle of one dump, counted from cycle 0, the
cycle in which the loop engine takes the dump (its forward). Which write a
read sees follows from the write's cycle in the interface specification
(Register access timing).

=====================================  ==========  ==================================
Setting                                Read cycle  Dump
=====================================  ==========  ==================================
``WINDOW_LOG2``                        1           First used dump of a window
``CARR_THRESH``, ``FREQ_THRESH``       12          Dump that completes the window
``CN0_THRESH``, ``LOCK_COUNT``         19          Dump that completes the window
=====================================  ==========  ==================================

A restart that is used is the first used dump of its window. A skipped dump
reads nothing, so after a skipped restart the window takes ``WINDOW_LOG2`` in
cycle 1 of the next used dump. A window of one dump reads all three rows from
that dump.

Structure
---------

``csh_lock_cn0`` contains no logic of its own beyond ``dump_ready_o``. It
connects seven submodules, each in a file of its own, that follow the cycles
of the table above. A submodule holds the registers that carry a dump in the
cycles given below, together with the logic in front of them, so the byte
partial products listed under cycle 2, for example, belong to
``csh_lock_sums``.

=====================  ===========  ==============================================================
Module                 Cycles       Contents
=====================  ===========  ==============================================================
``csh_lock_window``    1 to 2       Restart and skip, prompt scaling, product operands, control
                                    word and known bits, window count and completion
``csh_lock_sums``      3 to 10      Products, ``dot`` and ``cross``, sums word
``csh_lock_eval``      11 to 16     ``SI - SQ`` and ``SI + SQ``, leading ones, table lookups and
                                    ``D``, detector margins
``csh_lock_scale``     17 to 19     ``D * G + 2^19``, and the channel whose counters are read in
                                    cycle 18
``csh_lock_detect``    19 to 20     Clamp, code detector, counters and flags in their register
                                    file, ``irq_lock_change_o``
``csh_lock_queue``     after 20     Update queue and its output register
``csh_lock_regs``      none         Registers, ``LOCK_STATUS`` decode, ``LOCK_UPDATES``,
                                    ``LOCK_SKIPPED`` and ``LOCK_LOST``
=====================  ===========  ==============================================================

The types that cross between submodules are declared in ``csh_lock_pkg``:
the tag that travels with every dump, the sums word, the channel's word of
counters, flags and C/N0, the update record, and two stage bundles. ``operands_t``
carries a dump from ``csh_lock_window`` to ``csh_lock_sums`` with its byte
operands and window completion. ``outcome_t`` carries the tag and the
detector results beside the C/N0 value from ``csh_lock_eval`` through
``csh_lock_scale`` to ``csh_lock_detect``. The record of cycle 19 is formed
by ``csh_lock_detect`` and registered by ``csh_lock_queue``, which reads the
channel's waiting bit in the same cycle.

Accuracy
--------

The unit testbench (``make test-lock_cn0``, seed 1) takes prompt sums for a
given C/N0 and integration time from its generator. The noise of each arm is
Gaussian with a standard deviation of ``50 * sqrt(samples)``, about the level
that the 3-bit samples and the wipeoff give, and the signal amplitude is
``sqrt(2 * sigma^2 * C/N0 * T)``. The carrier phase error is zero and the data
sign changes at random with a probability of 1/20 per dump. Every simulator
sees the same dumps. Each point below is taken over 84 channels of 1 ms dumps
(40,920 samples). The floating-point column is the C/N0 formula above
evaluated in floating point on the same windows of normalized prompts.

==========  ==========  ==========  ===========  ==========  ========  ==============  ==========
True C/N0   Window      Windows     Mean         Bias        Spread    Floating-point  Largest
                                                                       spread          difference
==========  ==========  ==========  ===========  ==========  ========  ==============  ==========
30 dB-Hz    32 dumps    672         29.83 dB-Hz  -0.17 dB    2.17 dB   2.17 dB         0.017 dB
35 dB-Hz    32 dumps    672         35.12 dB-Hz  +0.12 dB    1.38 dB   1.38 dB         0.015 dB
40 dB-Hz    32 dumps    672         40.14 dB-Hz  +0.14 dB    1.22 dB   1.22 dB         0.014 dB
45 dB-Hz    32 dumps    672         45.13 dB-Hz  +0.13 dB    1.17 dB   1.17 dB         0.015 dB
50 dB-Hz    32 dumps    672         50.10 dB-Hz  +0.10 dB    1.12 dB   1.12 dB         0.015 dB
30 dB-Hz    128 dumps   168         30.07 dB-Hz  +0.07 dB    1.06 dB   1.06 dB         0.014 dB
==========  ==========  ==========  ===========  ==========  ========  ==============  ==========

The spread is the standard deviation of the window estimates, and the largest
difference is that between the unit's value and the floating-point value of
one window. The table lookups and the rounding to 2^-8 dB allow at most
0.028 dB (three logarithms with an error of up to 0.00282 each, the rounding
of ``G`` and half a step of 2^-8 dB), and the testbench fails a window whose
value differs by more, or any window that differs from an exact evaluation of
this chapter by the generator.

The spread is set by the estimator and the window length, because ``SQ`` is a
sum of ``K`` squares. Over ideal Gaussian windows the floating-point estimator
itself has a spread of 2.24 dB at 30 dB-Hz with 32-dump windows (200,000
windows) and 1.03 dB with 128-dump windows (50,000 windows). The spread of 672
windows scatters around that value by about 0.13 dB from one noise sequence to
the next. The requirements give no accuracy figure for C/N0.

The normalization of the prompts to 16 bits is not covered by that bound. The
floating-point formula on the raw 32-bit prompts of the same windows differs
from the unit's value by up to 0.12 dB at 30 dB-Hz with 32-dump windows and by
up to 0.07 dB at the other points, with the same mean and spread to 0.01 dB.

Verification
------------

The unit testbench compares every update record, every ``LOCK_STATUS``
register, the three counters and the number of ``irq_lock_change_o`` pulses
with its own model of this chapter. The model computes the table from the
formula with the simulator's real arithmetic and shares no code with the RTL.
The comparison runs over 14 phases of random dumps, with windows of 1 to 128
dumps, random thresholds and lock counts, skipped and restart dumps, saturated
and near-zero prompts, sample counts from 1 to 1,048,575, and update
backpressure (ready 70% of the time). A channel's next dump is held back until
its previous record has left, so that every record is compared in order. A core reset in the middle of a burst
is followed by a register read in the first cycle after it and by more random
dumps, with the model started over.

The testbench then checks the lock flags of all 84 channels in 16 runs, each
with noise of its own from the generator, with windows of 16 dumps,
``LOCK_COUNT`` = 3 and the thresholds at their reset values. Every record of
these runs is compared with the generator's own exact evaluation of this
chapter.

=================================================  ====================================
Input, one after the other in every run            Flags with seed 1, every channel
=================================================  ====================================
Noise only, 4 windows                              all 0
45 dB-Hz, phase locked, 4 windows                  code, freq and carr lock set
45 dB-Hz, 120 Hz frequency error, 5 windows        all 0
45 dB-Hz, phase locked, 4 windows                  code, freq and carr lock set
Noise only, 12 windows                             all 0
=================================================  ====================================

Noise alone passes the code detector in a window of 16 dumps with a
probability of 0.056 at the reset threshold of 28 dB-Hz. A channel therefore
sets its code lock flag after four noise windows from a restart with a
probability of 3.5 x 10^-4, and still shows it after twelve noise windows that
follow a lock with a probability of 6.0 x 10^-4. About 0.5 and 0.8 such
channels are therefore expected among the 1,344 of each noise segment, and
seed 1 gives none.

A directed case writes WINDOW_LOG2 to act a cycle before, in and after the
cycle in which a restart dump reads it, and CN0_THRESH and CARR_THRESH the same
way around their reads in the completing dump (Pipeline). The model takes each value as the read cycle gives
it, and a read cycle one off fails the comparison of the records.

Two directed cases check the update queue. With one-dump windows and the
port held, two dumps of every channel give 168 records, of which 85 arrive:
the first, which was already in the output register, the second record of
every other channel in the order of the first, and the first channel's second
record last. ``LOCK_LOST`` counts 83. Six back-to-back bursts of 84 one-dump
windows with the port taking one record in three make 504 records. Every
channel receives a subsequence of its own records, in order and ending with
its newest, and ``LOCK_LOST`` counts the rest.

Known issues
------------

* The estimate needs the carrier phase to be tracked. A channel held by its
  frequency loop alone reads a low C/N0 and loses its code lock flag.
