Tracking-loop engine
====================

The loop engine (``csh_loop_engine``) closes the carrier and code loops of every
channel. It takes each dump from the dump manager, computes the discriminators
and loop filters of the dump's channel and sends one update record to the lanes
with the new carrier and code frequency words. One pipelined datapath serves all
channels. Each channel keeps its loop state (integrators, previous prompt and
bump-jump counter) in a state RAM, the period count of its last dump in
flops, and its settings and four coefficient sets in registers.

The arithmetic below is exact. Every value is an integer, every product and sum
is formed at full width unless a width is given, ``>>>`` is an arithmetic right
shift (rounding toward minus infinity), ``<<`` a left shift, and ``sat_n(x)``
clamps ``x`` to the range of an ``n``-bit two's complement number. A reference
model written from this chapter must match the update records bit for bit.

Datapath
--------

=====================  ==============================================================
Step                   Size or latency
=====================  ==============================================================
Input normalization    2 cycles, one dump per cycle
Input queue            96 entries
Issue                  at most one dump in each even round slot, 16 output credits
State and registers    read at issue, discriminators start 2 cycles later
Discriminators         30 cycles
Loop filters           16 cycles, integrators and coefficients read 1 cycle before
Write-back             48 cycles after issue
Output queue           16 entries, a record offered 49 cycles after issue
=====================  ==============================================================

Dumps are normalized as they arrive (one per cycle, without stalls) and written
to the input queue. ``dump_ready_o`` is low only while the queue and the two
normalization stages together hold 96 dumps, and during reset. A dump holds
one of 16 credits from the cycle after its issue up to the cycle in which the
update arbiter takes its record from the output queue, or up to its
write-back when it sends no record. With the update port ready the engine
drains about one dump every 3 cycles, and records leave more slowly while the
update arbiter serves its other sources.

The engine issues at most one dump in each issue phase, which is every cycle
of an even round slot except the first cycle after the core reset. In the other
cycles the datapath reads the coefficient RAM, and host accesses to it take the
issue phase. A dump is issued when the queue is not empty, a credit is free and,
unless the dump is truncated, its channel has no dump in the pipeline that is
not truncated. The channel at the head of the queue
is looked up in the cycle before each issue phase, so that the issue decision
starts from registers. A dump taken in cycle ``f`` is written to the queue in
cycle ``f + 2`` and can be issued from cycle ``f + 3``. Issue reads the
channel's tracking state (previous prompt and bump-jump counter) and its
control, aiding and nominal code registers. The integrators and the active
coefficient set are read 31 cycles after issue, in a cycle that is not an issue
phase, and both state rows are written back 48 cycles after issue. A channel's
next dump normally comes at least one code period later. A disable now soon
after an epoch dump brings a truncated dump of the channel to the head of the
queue while the epoch dump is still in the pipeline. A truncated dump writes
no state row, so it is issued without waiting, and a flag per channel marks
the stored prompt stale from the truncated dump's first cycle after issue until
the channel's next dump that is not truncated, which then takes the prompt as
invalid. A full dump of a channel that is still in the pipeline would wait
for its write-back, with every dump behind it, but the input queue bound
below keeps every dump's wait far shorter than a code period, so this does
not happen with legal codes. The initiation interval is therefore 2 cycles,
and updates leave in the order in which their dumps were accepted.

A host write to a per-channel register is used by every dump that reads the
register in the cycle in which the engine answers the write or later. CTRL,
AID and NOM are read in the issue cycle and nowhere else, and the coefficients
31 cycles after issue, from the set that the CTRL read at issue selects. A
dump already in the pipeline keeps the values it has read, so a coefficient
write can still reach a dump issued up to 28 cycles before the host's read of
the set (interface specification, Register access timing).

Input queue
~~~~~~~~~~~

The queue never fills, so the dump manager is never held by the engine, and
the interface specification counts no such stall in its bounds (Delivery of
update records, rule 3). The bound of 72 waiting dumps follows from three
rates, each stated in the interface specification.

* Code periods. Every code period lasts at least 255 samples, 3,570 cycles.
  The commit check holds the committed word to it and the lane refuses every
  later code word and code slew that would shorten a period below it
  (Configuration banks and commits).
* Commits. The register slave launches at most one ``COMMIT`` write every 7
  cycles, and each gives at most one truncated dump (a disable now).
* Service. The update arbiter grants the engine at least once in every four
  cycles in which it offers a record.

Count cycles from the first forward after a cycle in which the engine is
empty. Let ``A(T)`` be the dumps forwarded in cycles 1 to ``T`` and ``I(T)``
the dumps issued in them. Each channel forwards at most one epoch dump until
the engine is empty again, because that happens long before 3,570 cycles
(below), so

* ``A(T) <= min(T, 84 + ceil(T / 7))``, one dump a cycle at most.
* ``I(T) >= 0`` for ``T < 4``, ``min(16, floor((T - 4) / 2) + 1)`` up to
  cycle 57, and ``17 + floor((T - 58) / 4)`` from cycle 58 on. The first 16
  dumps take the 16 credits in the issue phases of cycles 4 to 34, the first
  record is offered 49 cycles after its issue and granted by cycle 56, and
  from then on every grant frees a credit for the next issue phase.

A dump forwarded in cycle ``T`` waits at the end of that cycle unless it was
issued before, so the queue holds at most ``Q(T) = A(T) - I(T - 1)``. Up to
``T = 98`` the first term of ``A`` is the smaller one, and ``A`` grows by one
a cycle while ``I`` grows by at most one in two cycles, so ``Q`` grows to
``Q(98) = 98 - I(97) = 98 - 26 = 72``. From ``T = 98`` on ``A`` grows by one
in seven cycles and ``I`` by one in four, so ``Q`` stays at 72 up to
``T = 106`` and never exceeds it again, and ``A(T) <= I(T)`` from
``T = 762`` on, when the engine is empty again, far inside the 3,570 cycles
of the shortest period. The queue holds 96 dumps, so with the two
normalization stages a forward is never held, which the ``ForwardNeverHeld``
assertion checks in every cycle. The unit test runs the
largest ``A(T)`` against the smallest ``I(T)`` (Verification). With 32-sample
codes, epochs 448 cycles apart and a disable now every 7 cycles would bring
dumps faster than the engine's least service, and no queue size would do.

Pipeline
~~~~~~~~

Every stage is built for the 572.88 MHz core clock at the slow corner,
with the carries and wide loads kept off the long paths. The arithmetic is the
same as below, bit for bit.

===================  ================================================================
Operation            Implementation
===================  ================================================================
16 by 16 product     Four byte partial products in one cycle, summed in the next
                     (2 cycles), each operand registered twice so that every
                     bit loads one partial product
Saturating add       Three inputs at most, through one carry-save step, summed in
                     three carry-select segments and clamped in the second cycle
                     (2 cycles)
Aiding term          Inputs registered, two 16 by 16 products, then the carry into
                     the top half taken by selection (4 cycles)
CORDIC iteration     One cycle, steered by ten registered copies of the sign of
                     ``y``, one for each 5-bit group of the ``x`` and ``y``
                     adders, one for ``z`` and one for the shifted ``y``. The
                     ``x`` and ``y`` adds form their upper halves for both
                     carries and select one, with the halves kept apart in
                     synthesis. The ``z`` add is formed both ways and the
                     sign selects one
===================  ================================================================

The discriminators take 30 cycles. The prompt angle and the five magnitudes
leave the CORDICs after 17 cycles. The reciprocal of the code discriminator
starts from the magnitudes at once and takes 12 cycles, and one more cycle keeps
the reads of the loop filter on the cycles that are not issue phases. The FLL
products take 5 cycles (operands registered once for each product, the
products, the cross and dot sums) before their normalization and CORDIC. The
discriminators (``csh_loop_disc``) are built from two modules:
``csh_loop_disc_envelope`` holds the five tap CORDICs, the reciprocal and the
bump-jump compares, and ``csh_loop_disc_fll`` the FLL products, their
normalization and CORDIC. The loop filters take 16 cycles: 4 to the terms, 6 for the three integrator adds,
4 for the aiding term and 2 for the code word.

Registers that only split a load are copies of one value, and synthesis must
keep them apart (``keep``), because it would otherwise join them into one
register with the full load.

Dump handling
-------------

Every dump is consumed. Its handling depends on the channel's ``enable`` bit, on
its flags and on the channel's seeded bit. The seeded bit is a per-channel flag,
cleared by reset and by every dump of a disabled channel, and set when the
channel's integrators are seeded.

==============================  ================================================================
Dump                            Handling
==============================  ================================================================
Channel disabled                No update, state RAM not written, seeded bit cleared
``truncated``                   No update, integrators and bump-jump counter unchanged,
                                previous prompt marked invalid
``invalid``, not truncated      No update. When the dump re-seeds (below) the integrators and
                                counter are seeded. The previous prompt is marked invalid
Otherwise                       Processed: discriminators, loop filters, one update record
==============================  ================================================================

A dump that is not truncated re-seeds when its ``reseed`` flag is set or the
channel's seeded bit is clear. Re-seeding happens before the dump is processed
and sets

* ``A = 0``, ``F = sext48(dump.carr_freq) << 16``,
* ``C = sat_32(dump.code_freq - NOM - aid(dump.carr_freq)) << 16`` (``code_freq``
  and ``NOM`` taken as unsigned 32-bit values),
* the bump-jump counter to 0 and the previous prompt to invalid.

A truncated dump never re-seeds, even with ``reseed`` set. The lane keeps the
flag set on every dump until one that is not truncated has been produced, so the
re-seed happens on the first dump that is not truncated.

Normalization
-------------

The ten sums of a dump are scaled to 16 bits with one shift for all ten. With
``v`` ranging over the ten 32-bit sums,

* ``mask = OR over v of (v XOR (v >>> 31))`` (32 bits),
* ``n`` is the bit length of ``mask`` (0 for zero, else one more than the
  position of its highest set bit),
* ``s = n - 15`` when ``n > 15``, else 0,
* each normalized sum is ``v >>> s``, which lies in -32768 to 32767.

The same rule, applied to two 33-bit values, normalizes the FLL products below.
The shift itself is not kept, since every discriminator is a ratio or an angle.
The stored previous prompt is the normalized prompt of its own dump.

CORDIC
------

Every magnitude and angle comes from one CORDIC in vectoring mode, given two
16-bit inputs ``(x0, y0)`` and a mode (four-quadrant or two-quadrant). It works
on 20-bit two's complement ``x`` and ``y`` and a 20-bit angle ``z`` in units of
2^-20 cycle.

1. Pre-rotation. ``x = x0 << 2``, ``y = y0 << 2``, ``z = 0``. When ``x0 < 0``,
   ``x = -x`` and ``y = -y``, and in four-quadrant mode ``z = 2^19`` (half a
   cycle).
2. Iterations ``i = 0`` to ``15``. When ``y >= 0``: ``x' = x + (y >>> i)``,
   ``y' = y - (x >>> i)``, ``z' = z + a[i]``. Otherwise ``x' = x - (y >>> i)``,
   ``y' = y + (x >>> i)``, ``z' = z - a[i]``. The sum for ``z`` wraps modulo 2^20.
3. The angle is ``z`` (two's complement, -2^19 to 2^19 - 1) and the magnitude is
   the final ``x``, which is the input magnitude times 4 times the CORDIC gain
   (about 1.6468).

The angle table is ``a[i] = round(2^20 * atan(2^-i) / (2*pi))``.

=====  ========  =====  ========  =====  ========  =====  ========
i      a[i]      i      a[i]      i      a[i]      i      a[i]
=====  ========  =====  ========  =====  ========  =====  ========
0      131072    4      10417     8      652       12     41
1      77376     5      5213      9      326       13     20
2      40884     6      2607      10     163       14     10
3      20753     7      1304      11     81        15     5
=====  ========  =====  ========  =====  ========  =====  ========

Every magnitude carries the same gain and guard bits, so they compare and divide
directly. A zero input gives the angle ``a[0] + ... + a[15]`` (290924) and a
magnitude of 0.

Discriminators
--------------

The taps are VE, E, P, L and VL in ``acc[0]`` to ``acc[4]`` of the dump. The
engine takes the early taps (VE and E) to be ahead of the prompt, which is the
case for positive tap offsets, and the late taps behind it. The normalized sums
are written ``VEi, VEq, ..., VLi, VLq``.

Carrier phase
~~~~~~~~~~~~~

The phase error is ``ep = z >>> 4`` (16 bits, units of 2^-16 cycle), where ``z``
is the CORDIC angle of ``(Pi, Pq)``. With ``costas = 0`` the CORDIC is
four-quadrant (atan2, range ±0.5 cycle). With ``costas = 1`` it is two-quadrant
(atan of Q/I, range ±0.25 cycle), which is insensitive to data bits.

Frequency
~~~~~~~~~

The FLL compares the prompt of this dump (``Ic, Qc``) with the stored prompt of
the channel's previous processed dump (``Ip, Qp``):

* ``cross = Ip * Qc - Qp * Ic`` and ``dot = Ip * Ic + Qp * Qc`` (33 bits),
* both are normalized together to 16 bits (see Normalization),
* ``ef = z >>> 4``, where ``z`` is the CORDIC angle of ``(dot, cross)`` in the same
  mode as the phase discriminator.

``ef`` is the phase advance over one dump in units of 2^-16 cycle. It is 0 when
the previous prompt is invalid. After every processed dump the stored prompt is
replaced by the current one and marked valid.

Code
~~~~

With ``mE`` and ``mL`` the CORDIC magnitudes of E and L (each below 2^19),
``S = mE + mL`` and ``D = mE - mL``, the code error is ``ec = 2^15 * D / S`` in
Q1.15, computed without a divider as follows. When ``S = 0``, ``ec = 0``.

1. ``p`` is the position of the highest set bit of ``S`` (0 to 19),
   ``Sn = S << (19 - p)`` and ``Dn = D << (19 - p)``.
2. ``m = Sn >> 4`` (16 bits, 2^15 to 2^16 - 1) and ``d16 = Dn >>> 5`` (16 bits,
   signed).
3. Seed ``y0 = R[(m >> 9) & 63]`` with ``R[k] = round(2^16 / (1 + (2k + 1) / 128))``.
4. One Newton-Raphson step: ``t = m * y0`` (32 bits),
   ``e16 = ((2^32 - t) mod 2^32) >> 16`` and ``y1 = (y0 * e16) >> 15``. ``y1``
   approximates ``2^31 / m`` to within 1.1 x 10^-4 and is below 2^16 for every
   ``m``.
5. ``ec = sat_16((d16 * y1) >>> 15)``.

``ec`` is forced to 0 when the dump's ``slew`` flag is set or the code loop is
off. A positive ``ec`` means the received code is ahead of the prompt.

=====  ======  ======  ======  ======  ======  ======  ======  ======
k      +0      +1      +2      +3      +4      +5      +6      +7
=====  ======  ======  ======  ======  ======  ======  ======  ======
0      65028   64035   63072   62138   61231   60350   59494   58662
8      57852   57065   56299   55554   54828   54120   53431   52759
16     52103   51464   50840   50231   49637   49056   48489   47935
24     47393   46864   46346   45839   45344   44859   44384   43919
32     43464   43019   42582   42154   41734   41323   40920   40525
40     40137   39756   39383   39017   38657   38304   37958   37617
48     37283   36954   36631   36314   36003   35696   35395   35099
56     34808   34521   34239   33962   33689   33421   33157   32897
=====  ======  ======  ======  ======  ======  ======  ======  ======

Bump-jump
~~~~~~~~~

With the CORDIC magnitudes ``mVE``, ``mP`` and ``mVL`` and the signed counter
``b`` of the channel, a processed dump moves the counter:

* up by one when ``mVE > mP`` and ``mVE >= mVL``,
* otherwise down by one when ``mVL > mP``,
* otherwise one step toward 0.

When the counter then reaches ``+N`` or more, a code slew of +2^23 (half a chip
forward, in units of 2^-24 chip) is sent and the counter is cleared. When it
reaches ``-N`` or less, a slew of -2^23 is sent and the counter is cleared.
``N`` is the channel's ``BUMP_COUNT``. With ``N = 0`` the counter is held at 0
and no slew is sent, and a dump with the ``slew`` flag leaves the counter
unchanged and sends no slew.

Loop filters
------------

Coefficients
~~~~~~~~~~~~

A coefficient is a 16-bit unsigned mantissa ``k`` and a 5-bit shift ``s``. Its
term for an error ``e`` is ``T(k, s, e) = (k * e) >>> s`` (32 bits). The
integrators are 48-bit two's complement values in units of 2^-16 of a
frequency word, so a term adds ``k * 2^-(s+16)`` words per unit of error. The
unit of ``ep`` and ``ef`` is 2^-16 cycle and the unit of ``ec`` is 2^-15, so a
carrier coefficient gives ``k * 2^-s`` words per cycle and a code coefficient
``k * 2^-(s+1)`` words per unit of the normalized discriminator.

====  ==========  =========================================================
Set   Name        Term
====  ==========  =========================================================
0     ``K1``      PLL proportional, into the output
1     ``K2``      PLL, into the frequency integrator ``F``
2     ``K3``      PLL, into the frequency-rate integrator ``A``
3     ``KF1``     FLL, into ``F``
4     ``KF2``     FLL, into ``A``
5     ``KC1``     DLL proportional, into the output
6     ``KC2``     DLL, into the code integrator ``C``
====  ==========  =========================================================

Each channel holds four coefficient sets. ``SET`` in ``CTRL`` selects the set
for dumps of one code period and ``LONG_SET`` the set for longer dumps when
``LONG_EN`` is set, so software loads a set for each integration length and
the engine switches between them as the dump manager lengthens and shortens
the integrations. Changing the set changes only the coefficients, and every
integrator carries over.

The engine keeps the low 8 bits of the period count of each channel's last
dump and a valid bit, both cleared by reset. Every dump, processed or not,
stores its ``period_count[7:0]`` and sets the valid bit when the channel is
enabled, or clears it when the channel is disabled. A dump uses ``LONG_SET``
when all of these hold, and ``SET`` otherwise:

* ``LONG_EN`` is set,
* the dump does not have ``first``,
* the valid bit was set before the dump,
* ``(period_count[7:0] - stored) mod 256`` is greater than 1.

A channel that gains sync therefore takes ``LONG_SET`` from its first long
dump on. After a loss of sync, a commit or the start of a verification of
sync (interface specification, Synchronization) the dump manager returns it to
one-period integrations, and the first one-period dump takes ``SET`` again.
The long integration cut short there is truncated and is not processed, and
a long dump of a new generation that comes before the return still takes
``LONG_SET``, because it spans more than one period.

Carrier loop
~~~~~~~~~~~~

The carrier mode selects the terms. With ``ep'`` equal to ``ep`` in the PLL and
FLL-assisted PLL modes and 0 otherwise, and ``ef'`` equal to ``ef`` in the
FLL-assisted PLL and FLL modes when the previous prompt is valid and 0
otherwise, a processed dump computes, from the integrators ``A`` and ``F``
(after any re-seed):

* ``A' = sat_48(A + T(K3, ep') + T(KF2, ef'))``
* ``G = sat_48(F + T(K2, ep') + T(KF1, ef'))``
* ``F' = sat_48(G + A')``
* ``W = sat_48(F' + T(K1, ep'))``
* ``carr_freq = W >>> 16`` (32 bits, the new carrier word).

The sums inside each ``sat_48`` are exact. In the open mode ``A`` and ``F`` are
kept and no carrier word is sent. The third-order PLL is the PLL mode. The
FLL-assisted PLL adds a second-order FLL whose terms enter one integrator below
the PLL's. The FLL mode is that FLL alone.

Code loop
~~~~~~~~~

The code loop is carrier-aided. The aiding term of a carrier word ``f`` is
``aid(f) = (f * AID) >>> 22`` with the channel's 16-bit unsigned ``AID`` scale
(the ratio of code rate to carrier frequency, times 2^22). With ``fc`` the new
carrier word, or ``dump.carr_freq`` in the open carrier mode:

* ``C' = sat_48(C + T(KC2, ec))``
* ``Z = sat_48(C' + T(KC1, ec))``
* ``code_freq = min(max(NOM + aid(fc) + (Z >>> 16), 0), 2^31 - 1)``, where ``NOM``
  is the channel's nominal code rate word (unsigned) and the sum is exact.

With the code loop off, ``C`` is kept and no code word is sent. ``KC2 = 0`` makes
a first-order DLL.

Stored state
~~~~~~~~~~~~

The state row of a processed dump receives ``A'``, ``F'``, ``C'``, the counter and
the current prompt. A skipped dump writes back what it read, with the changes
given under Dump handling.

Updates
-------

A processed dump sends one update record when at least one of its three valid
bits is set.

==================  =================================================================
Field               Value
==================  =================================================================
chan, gen           From the dump
apply_index         ``dump.index + 256`` (T_apply) modulo 2^48
host                0
carr_freq_vld       1 when the carrier mode is not open
carr_freq           The new carrier word, else 0
code_freq_vld       1 when the code loop is on
code_freq           The new code word, else 0
code_slew_vld       1 when bump-jump sends a slew
code_slew           +2^23 or -2^23, else 0
other fields        0
==================  =================================================================

The update must reach the lanes early enough for the update arbiter and the lane
to apply it in round ``apply_index``. The engine reserves 16 rounds for them. An
update is late when, in the cycle it is taken (``upd_valid_o`` and
``upd_ready_i``), ``round_i.index`` is after ``apply_index - 16``, that is when
``round_i.index - (apply_index - 16)`` is positive as a 48-bit two's
complement number, so the check holds across the wrap of the index. A late
update is still sent. It sets ``ERROR.LATE``, increments ``LATE_COUNT``, pulses
``irq_loop_late_o`` for one cycle and fails an assertion in simulation.

The engine meets T_apply when every channel of the large build dumps in the
same round. With the update port always ready, the last record of that burst
leaves 22 rounds after its dump index in ``make test-loop_engine`` (a margin of
218 rounds over the reserve, results table below), against the 240 rounds
available. In the whole design the other sources of the update arbiter and the
dump collection add to that delay, and the worst burst of the input queue
bound still leaves a margin of 213 rounds over the reserve. The cycle in which
each record reaches its lane is given by the rule in the interface
specification (Updates, Delivery of update records).

Ports
-----

=================  =====  ==========  =============================================
Port               Dir    Type        Description
=================  =====  ==========  =============================================
clk_i              in     logic       Core clock
rst_ni             in     logic       Core reset, active low
round_i            in     round_t     Round index, for the late check
reg_req_i          in     reg_req_t   Register requests in the window 0x20000
reg_rsp_o          out    reg_rsp_t   Register responses
dump_valid_i       in     logic       A dump is offered
dump_i             in     dump_t      The dump
dump_ready_o       out    logic       The dump is taken when valid and ready
upd_valid_o        out    logic       An update is offered
upd_o              out    update_t    The update
upd_ready_i        in     logic       The update is taken when valid and ready
irq_loop_late_o    out    logic       One-cycle pulse for each late update
=================  =====  ==========  =============================================

``NumLanes`` sets the number of channels (``NumLanes * 14``).

Registers
---------

The registers are listed in the interface specification under Registers. The
control register is reset to 0, so every channel starts disabled. The aiding,
nominal code and coefficient registers are RAM and have no reset value, and
software must write those that a channel uses before it enables the channel.

Choosing coefficients
---------------------

For a third-order PLL with ``a3 = 1.1`` and ``b3 = 2.4``, ``K1 = a3 * w0``,
``K2 = b3 * w0^2 * T`` and ``K3 = w0^3 * T^2`` (in words per cycle, with ``T``
the dump length). The noise bandwidth of this loop is ``1.153 * w0``, found by
integrating its closed-loop response. The figure of ``0.7845 * w0`` often quoted
for these constants gives a loop about 1.5 times wider than intended. For a
first-order carrier-aided DLL with early-late spacing ``d`` chips,
``KC1 = 4 * Bn * (2 - d) / 2`` chips per second per unit of the normalized
discriminator, converted to words.

Verification
------------

``make test-loop_engine`` checks the engine against a reference model written
from this chapter in the testbench. The model and the engine agree bit for bit
on every update record of about 900 dumps with random sums (from zero to full
32-bit scale), random flags, random period counts (one period, 2 to 20 periods or a jump), random
carrier and code modes, Costas and PLL discriminators, random coefficient sets
and long-integration sets, including integrator and output
saturation. Directed cases cover coefficient set switches on a tracking channel
(every integrator kept), the long-integration set taken at the first dump of
four periods and given up at the first one-period dump after a truncated dump
(loss of sync) and after a commit with re-seed, a start of tracking, a
disabled channel and ``LONG_EN`` clear, re-seeding through a truncated dump, skipped truncated
and invalid dumps, disabled channels, bump-jump slews of both signs, the
register map (reset values, byte strobes, SLVERR cases) and the global counters
against the model's counts. Two dumps of a disabled channel are each followed
by a read of SKIPPED served 49 and 50 cycles after the dump's issue, which
must return the count without and with that dump. A burst of 84 dumps in one round, one per cycle, is
run with the update port always ready and with it ready 30% of the time. The
worst burst of the input queue bound is run as 84 epoch dumps and 14
disable-now dumps in 98 consecutive cycles, each disable-now dump six cycles
after its channel's epoch dump, with the update port granted only in the
fourth cycle of each offer, as when the three other sources of the update
arbiter are served first every time. No forward may be held and the queue
peak (``QUEUE_MAX``) may not exceed 72. Six channels in FLL and FLL-assisted
PLL modes get a disable-now dump six cycles after each epoch dump and, every
other time, a full dump six cycles after that, so that the truncated dump is
issued while its channel is in the pipeline (36 times) and the full dump
behind it must find the prompt invalid. Every cycle of every case is checked
against rules 3 and 4 of the interface specification (Delivery of update
records): ``dump_ready_o`` against the count of dumps waiting, and the
engine's issue against the head dump, its channel's earlier issues and the
credits held by the dumps issued before. A late
update is forced by holding the update port for 300 rounds, with the
``UpdateLate`` assertion switched off for that case only, and the sticky bit,
counter and interrupt pulses are checked.

``make test-loop_accuracy`` closes the loops of 14 simulated channels around
the engine. The testbench keeps each channel's carrier and code NCOs as the lane
would (words applied 256 samples into the next dump, slews from bump-jump), and
forms the ten sums of each 1 ms dump from the true signal over 20 sub-blocks
plus Gaussian noise correlated between taps as the chip shape dictates, from a
seeded generator. The thermal-noise formulas are taken at the noise bandwidth
of the sampled loop, computed from the programmed coefficients:
``sigma^2 = Bn / (C/N0) * (1 + 1 / (2 T C/N0))`` rad^2 for the PLL and
``sigma^2 = Bn d / (2 C/N0) * (1 + 2 / ((2 - d) T C/N0))`` chip^2 for the DLL. Each
channel settles for 1,500 updates and is measured over the next 2,000.

Results
~~~~~~~

=============================================  ====================================  =========================
Target                                         Measured                              Make target
=============================================  ====================================  =========================
Every update on time, 84 dumps in one round    worst margin 218 rounds over the      make test-loop_engine
                                               16-round reserve (214 with the port
                                               ready 30%), queue peak 52 (61)
Input queue never full, worst burst of 98      no forward held, queue peak 69 of     make test-loop_engine
dumps with the arbiter's least share           96 (bound 72), margin 213 rounds
PLL jitter within 1 dB at 35 dB-Hz             +0.23 dB (6 runs pooled), runs        make test-loop_accuracy
                                               -0.75 to +1.36 dB
PLL jitter within 1 dB at 45 dB-Hz             -0.72 dB pooled, runs -1.66 to +0.58  make test-loop_accuracy
DLL jitter within 1 dB at 35 dB-Hz             -0.94 dB pooled, runs -1.64 to +0.25  make test-loop_accuracy
DLL jitter within 1 dB at 45 dB-Hz             -0.21 dB pooled, runs -1.92 to +0.65  make test-loop_accuracy
At most 2 cycle slips in 1,000 bandwidth       0 slips (sets at 15.5 and 5.1 Hz,     make test-loop_accuracy
switches at 40 dB-Hz                           switched every 2 updates)
Handoff onto a BOC side peak                   0.45 chip off, one slew at update 7,  make test-loop_accuracy
                                               mean error -0.0013 chip at the end
=============================================  ====================================  =========================

The loops ran at ``Bn = 15.5`` Hz (PLL) and 5.05 Hz (DLL, ``d = 0.5``). The
loop error is correlated over tens of updates, so a single run of 2,000 updates
scatters by about 1 dB around the formula. The test checks the figure pooled
over six runs of 2,000 updates each, and one of six runs at 35 dB-Hz and four of
six at 45 dB-Hz fall within 1 dB on both loops alone.

The engine is synthesized and timed on its own and in the whole design by
``make synth``, and its figures are listed with the other units in the
synthesis chapter.

Known issues
~~~~~~~~~~~~

* Between two issued dumps the pipeline carries a copy of the earlier dump,
  because the queue and state RAMs hold their read data. A stage that reads its
  input one cycle early or late therefore still gives the right result in
  ``make test-loop_engine``, and such a slip is not caught by the testbench.
  A copy of the engine that inverts its pipeline inputs in the cycles without a
  dump did catch a deliberate one-cycle slip, but that check is not part of the
  tests.
