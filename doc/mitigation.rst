Interference mitigation
=======================

``csh_mitigation`` removes DME/TACAN pulses and narrowband interference from
the samples of bands B and C before they reach the lanes. One instance sits
between each of those band interfaces and the round sample bus. It takes the
8-bit sample that its band interface popped in a round, delays it by a fixed
32 rounds so that blanking can start before a detection, passes it through a
cascade of four adaptive notches, selects the raw or the notched value by mode,
blanks it where required and requantizes it to 3 bits. It also returns the
delayed sample with its pulse flag to the band interface, whose AGC statistic
leaves pulses out (see the band interface chapter).

The pulse blanker and the hybrid mode follow "Towards Navigation Based on 120
Satellites: Analyzing the New Signals", chapter 7, section 7.3. The notches
have the form of SciPy's ``iirnotch``.

===================  ====================================================================
Module               Contents
===================  ====================================================================
csh_mitigation       Output select, blanking, requantizer, round output
csh_mit_blanker      Envelope, full-scale test, detection, guard stretch, pre-guard delay
                     line, noise floor
csh_mit_notch        Time-shared notch cascade, live coefficient set, gradient adaptation
csh_mit_regs         Registers, the two coefficient banks, swap scheduling
csh_mit_pkg          Modes, bank and detector types, widths
===================  ====================================================================

Ports
-----

=============  =====  ============  ==================================================
Port           Dir    Type          Description
=============  =====  ============  ==================================================
clk_i          in     logic         Core clock
rst_ni         in     logic         Core reset, active low
round_i        in     round_t       Round broadcast of the time base
reg_req_i      in     reg_req_t     Register request, window ``0x03000`` (band B) or
                                    ``0x03800`` (band C)
reg_rsp_o      out    reg_rsp_t     Register response
sample_i       in     sample8_t     8-bit sample popped in this round, held from slot 1
                                    to slot 0 of the next round
requant_i      in     24 bits       REQUANT thresholds of the band interface
seed_valid_i   in     logic         Floor seed from a lockout window, slot 6
seed_i         in     16 bits       Floor seed, same format as FLOOR
agc_o          out    agc_sample_t  Delayed sample and its pulse flag, slots 3 to 2
sample_o       out    sample3_t     Sample presented to the lanes in this round
=============  =====  ============  ==================================================

Latency
-------

The entry that a band interface pops at the start of round ``r`` is presented
on the round sample bus for the whole of round ``r + 34``, on every band and in
every mode. Band A has no mitigation, and its band interface delays its own
requantized sample by the same amount. ``START_INDEX`` of every band holds the
round that presents the first sample, so the rule that band clock edge ``k``
after the first sample rides round ``START_INDEX + k`` is unchanged.

Within a band with mitigation the 34 rounds are spent as follows.

==============  ================================================================
Round           Step
==============  ================================================================
r               Detection of the new sample, write into the delay line
r + 32          Read from the delay line with its guard flags, floor update, AGC
                statistic, swap decision, first three notches
r + 33          Last notch, output select, blanking, requantizer
r + 34          Presented on ``sample_o``
==============  ================================================================

The sample index of a sample is the round that presents it, so the sample that
enters the notches in round ``p`` has the index ``p + 2``.

Detection and guards
--------------------

For each popped sample ``n`` with components ``I`` and ``Q`` the envelope is
``e = |I| + |Q|`` (9 bits, ``|-128|`` is 128). The sample is full scale when it
is valid and ``|I|`` or ``|Q|`` is at least ``DETECT.FULL``. It is detected
when it is valid and ``e * 2^11 > F * DETECT.MULT`` or it is full scale, where
``F`` is the noise floor (unsigned, 7 fraction bits) and ``MULT`` is unsigned
with 4 fraction bits, so the threshold is ``MULT/16`` times the floor. An
invalid sample is never detected.

Two guard counters of 9 bits, one for every detection and one for the full-scale
detections alone, stretch each flag over the guards. With ``G = PRE + POST``
(the GUARD fields), in every round:

* ``stretched = detected or count != 0``,
* ``count`` becomes ``G`` when the sample is detected, else ``count - 1`` when
  it is not 0.

The full-scale counter follows the same rule with "full scale" for "detected".
A stretched flag is therefore set from a detection in sample ``d`` through
sample ``d + G``. Both stretched flags enter a 32-entry history, and the
delayed sample ``m`` takes as its guard flags the stretched flags of sample
``m + PRE``. A sample is thus flagged when a detection lies in
``m - POST .. m + PRE``. ``pulse`` is the flag from every detection and
``full`` the flag from the full-scale detections. PRE may be 0 to 31 and POST
0 to 255. The delay line and both histories start empty (invalid, unflagged)
after a reset.

Noise floor
-----------

The floor ``F`` is 16 bits, unsigned, with 7 fraction bits, and is 16.0
(0x0800) after a reset. It is updated from the delayed samples at the output of
the delay line that are valid and not flagged:

``F = F + (((e_m << 7) - F) >>> DETECT.SHIFT)``

where ``e_m`` is the envelope of the delayed sample and ``>>>`` is an arithmetic
shift of the 18-bit signed difference (rounding toward minus infinity).
Detection in round ``r`` uses the floor as it stands in slot 0 of round ``r``,
which includes the update and any seed of round ``r - 1``.

When more than a programmable number of samples of an AGC window are flagged,
the window is a lockout window. The floor is then replaced by the mean envelope
of every sample of that window, ``(S_all << 7) >> W`` with ``S_all`` the sum of
their envelopes and ``2^W`` the window length, the AGC takes every sample of
the window (see the band interface chapter) and the lockout is counted and
raised as the interrupt source ``agc_lockout``. Without this rule a level step
larger than the threshold would flag every sample for good, the floor would
never rise and the AGC would never lower its gain. The seed replaces the floor
after the update of the sample that closed the window.

The update of a round is made in slot 5 from the floor as it stands then, and
takes effect from slot 6. A seed takes effect from slot 7. A FLOOR write that
acts by slot 5 therefore has that round's update formed from the written value,
one that acts in slot 6 wins over the update, and one that acts in slot 7 wins
over a seed.

Notches
-------

Each notch ``j`` is the second-order section

``H(z) = g (1 - 2c z^-1 + z^-2) / (1 - 2gc z^-1 + (2g - 1) z^-2)``,

which is SciPy's ``iirnotch`` with ``g = 1 / (1 + tan(bw/2))``, ``c = cos(w0)``
and pole radius ``sqrt(2g - 1)``. The hardware keeps ``G = g * 2^15``
(unsigned, 15 bits, so ``g < 1``) and the centre coefficient ``K = -2gc * 2^14``
(signed, 16 bits), which is
both ``b1`` and ``a1`` of the section, so ``G = round(b0 * 2^15)`` and
``K = round(b1 * 2^14)`` of an ``iirnotch`` design. Samples inside the cascade
are signed 16-bit values with 5 fraction bits (Q10.5), and an 8-bit input ``x``
enters as ``x * 32``.

For each component (I and Q separately, with their own state) notch ``j``
keeps its last two inputs ``x1``, ``x2`` and outputs ``y1``, ``y2``, and
computes from its input ``x``:

1. ``s1 = sat16(x + x2 - 2*y2)`` and ``s2 = sat16(x1 - y1)``
2. ``t = G*s1 + 2*K*s2`` (exact)
3. ``y = sat16((t >>> 15) + y2 + t[14])``
4. The notch output is ``y`` when the notch is enabled and ``x`` when it is not.
   The state becomes ``x2 = x1``, ``x1 = x``, ``y2 = y1``, ``y1 = output``.

``sat16`` saturates to -32768 .. 32767. The input of notch 0 is the delayed
sample, or 0 when the sample is invalid or, in hybrid mode, flagged ``full``.
The input of notch ``j + 1`` is the output of notch ``j``. The notches run on
every sample in every mode, so their state is continuous across mode changes.

Adaptation
~~~~~~~~~~

After both components of a sample, notch ``j`` steps its centre coefficient
by the sign of the gradient of its output power:

``K = sat16(K - (sgn(y_I)*sgn(s2_I) + sgn(y_Q)*sgn(s2_Q)) * 2^STEP)``

where ``y`` is the value of step 3 before the enable, ``s2`` that of step 1,
``sgn`` is -1, 0 or +1, and STEP is the bank's step field. A notch adapts on a
sample only when it is enabled, its ADAPT bit is set and the mode allows it:
in notch mode every valid sample, in hybrid mode every valid sample flagged
``pulse`` and not ``full``, in bypass and blank mode none.

The unit test measured this convergence on a tone 5 times the noise amplitude
at 3.1 MHz, with notch 0 started at 2.5 MHz, G for a 200 kHz bandwidth and
STEP 3 (``make test-mitigation``): K came within 128 of its
ideal value within 348 samples of the swap that started it and stayed within
191 while the tone lasted. The test requires within 128 after at most 1,024
samples and within 256 afterwards. The same test checks the fixed-point notch
against SciPy's ``lfilter`` with an ``iirnotch`` design at 4 MHz and 500 kHz
bandwidth, where the RMS difference was 0.21% of the output (limit 1%).

Time sharing
~~~~~~~~~~~~

One datapath serves all eight notch-component pairs of a sample. It reads the
state of an item and its ``K`` a cycle before the item's input arrives, so the
terms that do not depend on the input (``x2 - 2*y2``, ``s2`` and the product
``K*s2``) are formed beside the input path. The input then takes five cycles:

==========  ================================================================
Stage       Work
==========  ================================================================
1           ``s1``, the multiples ``G``, ``3G`` and ``-G``
2           ``G`` times each nibble of ``s1``, as two radix-4 digits
3           The partial products, ``2*K*s2``, ``y2 * 2^15`` and the rounding
            bit, summed as two byte-aligned halves
4           The low 18 bits of the total and their carry
5           The high bits, saturation, enable and state update
==========  ================================================================

The output of a notch is therefore ready five cycles after its input, in time
for the next notch. Counted from slot 0 of the round that reads the sample from
the delay line, notches 0 to 3 take their I component in cycles 4, 9, 14 and 20
and their Q component a cycle later, so notches 2 and 3 run in the next round.
The adaptation of notch ``j`` is formed in the cycle after its Q output and
written in the cycle after that (cycles 11, 16, 21 and 27), before the notch
reads ``K`` for the next sample. A swap loads notch ``j`` in the cycle before
its I item (cycles 3, 8, 13 and 19), so no item of the previous sample sees the
new set and every item of the swap sample does. The I item reads ``K`` in that
same cycle, and takes it from the standby bank when the notch loads.

Every notch loads exactly once per swap. The swap is held from cycle 3 to
cycle 20, which also spans slot 5 of the round of the decision and slot 3 of
the round after it. A load of notch 3 in that slot 5 would filter the previous
sample with the new set, and a second load of notch 0 in that slot 3 would
discard the step that notch 0 took on the swap sample, so neither is made.

A read of K_LIVE returns ``K`` as it stands in the cycle in which the read is
taken, the cycle after its request reaches the unit. A step or a load written
in cycle ``c`` is read from cycle ``c + 1`` on. A read taken in slot 12 of the
round that reads sample ``n`` from the delay line therefore shows the step of
sample ``n`` on notch 0, the step of sample ``n - 1`` on notches 1 and 2, and
the step of sample ``n - 2`` on notch 3.

Modes and output
----------------

=======  ======  ===========================  ==========================================
Mode     Code    Value requantized            Blanked
=======  ======  ===========================  ==========================================
bypass   0       Delayed sample               Never
blank    1       Delayed sample               When flagged ``pulse``
notch    2       Output of notch 3            Never
hybrid   3       Output of notch 3 when       When flagged ``full``
                 flagged ``pulse``, else the
                 delayed sample
=======  ======  ===========================  ==========================================

An invalid sample leaves the unit invalid and zero. A blanked sample is valid,
has ``blanked`` set and I and Q codes of 0, and contributes nothing to any
correlator. Every other valid sample is requantized: a Q10.5 value ``v`` (the
delayed sample counts as ``x * 32``) gives the code ``{s, m}`` with ``s`` the
sign bit of ``v`` and ``m`` the number of thresholds T1 to T3 of the band's
REQUANT register for which ``|v| >= T * 32``. For the delayed sample this is
exactly the requantizer of band A. REQUANT is read in slot 12 of the round
after the notches started the sample.

After a reset the mode is bypass, so bands B and C behave as band A until a
swap selects another mode. The flags still reach the AGC statistic in bypass
mode.

Coefficient banks and swap
--------------------------

The unit holds two banks of the mode, STEP and per-notch EN, ADAPT, LOAD, K and
G. One bank is active and the other is standby. The host writes the standby
bank only. It then writes SWAP_INDEX and sets SWAP.ARM. While a swap is armed,
writes to the standby bank and to SWAP_INDEX return SLVERR and change nothing.

In every round ``p`` an armed unit compares the index ``i = p + 2`` of the
sample entering the notches with SWAP_INDEX. When ``i - SWAP_INDEX`` (48-bit
two's complement) is 0 or more, the swap applies to sample ``i``: the live set
takes the standby bank's mode, STEP, EN, ADAPT and G, and K for every notch
whose LOAD bit is set, while a notch with LOAD clear keeps its adapted K. The
notch histories are kept. Sample ``i`` and every later sample are filtered,
adapted, selected and blanked under the new bank, and every earlier sample
under the old one, on all four notches. STATUS.LATE is set when ``i`` is after
SWAP_INDEX and cleared when it is equal. The bank pointer flips and ARM clears
in slot 6 of round ``p + 1``, after notch 3 has taken the new set, and SWAPS
counts the swap.

Because the mode is a field of the bank, a mode change is a swap. A mode change
and a coefficient change requested for the same sample are one swap and take
effect together on that sample. Detection, the guards and the floor do not
depend on the bank, so a pulse that straddles the swap sample is flagged as one
pulse, and the samples before the swap are treated by the old mode and the
samples from the swap on by the new mode.

=============================================  ======================================================
Requests that meet                             Outcome
=============================================  ======================================================
Standby or SWAP_INDEX write while armed        SLVERR, nothing changes
ARM = 1 while armed                            No effect. Written in the cycle of the flip, it arms
                                               the next swap
ARM = 0 while armed                            Disarms, unless the swap has been decided: a write
                                               that acts from slot 3 of round ``p`` on, which
                                               includes one carried out in the decision's own
                                               cycle (slot 2), changes nothing, the swap completes
                                               and ARM stays set up to the flip. One that acts by
                                               slot 2 disarms before the decision
FLOOR write and a floor update or seed         A write that acts by slot 5 has the update formed from
                                               the written floor. One that acts in slot 6 wins over
                                               the update and one that acts in slot 7 over a seed.
                                               An update and a seed never meet
DETECT write                                   Acting by slot 0 of a round, it applies to that
                                               round's detection (MULT and FULL), and acting by slot
                                               4, its SHIFT applies to that round's floor update. A
                                               later write applies from the next round
GUARD write                                    Acting by slot 2 of a round, it applies to that
                                               round's guard stretch and to the flags of the sample
                                               read from the delay line in that round. A later
                                               write applies from the next round
REQUANT write                                  Applies to the output selected in the next slot 12
=============================================  ======================================================

A register request is registered before it is decoded, so a write is made and a
read is taken in the cycle after the request reaches the unit. The register
holds a written value from the second cycle after the request, and this chapter
says that the write acts in that cycle.

Reset
-----

A core reset clears the delay line, the guard counters and histories, the notch
state, the live set (bypass, notches disabled, K 0), both banks, the swap and
the counters, and sets the floor to 16.0. The unit presents invalid samples
until the first sample popped after the reset has crossed it. The unit has no
clock of its own and no band reset. A band reset reaches it only as invalid
samples from its band interface, which are never detected and leave the floor
and the notch adaptation alone.

Measured results
----------------

``make test-mitigation_loss`` runs four units for 1,000,000 samples each (24.4
ms): blank mode and hybrid mode, each on the same signal and noise with and
without pulses. The signal is a 10.23 Mcps BPSK code 20 dB below the noise, the
noise has a standard deviation of 8 LSB per component, and three beacons at
-6.45, +1.55 and +8.55 MHz send 3,000 pulse pairs a second in all (Gaussian
pulses of 3.5 us half-amplitude width, 12 us apart, 100 times the noise
amplitude, clipped by the 8-bit converter). The units detect at 4 times the
floor with guards of 16 samples, requantize at 5, 9 and 14, and in hybrid mode
notch the three beacons with ``iirnotch`` designs of 500 kHz bandwidth. The
testbench correlates each output with the signal and takes the post-correlation
SNR as ``C^2 / sum(c^2) - 1``.

=============  ============================  ===========  =========
Mode           Blanked samples with pulses   SNR loss     Target
=============  ============================  ===========  =========
blank          5.5%                          0.27 dB      1.0 dB
hybrid         4.2%                          0.34 dB      1.5 dB
=============  ============================  ===========  =========

``make test-mitigation`` compares every output sample, AGC word and lockout of
37,100 rounds with a model written from this chapter. Its cases are pulses of
5 to 100 times the noise amplitude in bypass and blank mode, a swap into blank
mode on a pulse, the adapting notch on a tone, a swap into hybrid mode with a
pulse across the swap sample and notch 0 keeping its adapted K, a late swap, a
12 dB level step in blank and then hybrid mode with the AGC loop on (the first
window after the step locks out and the floor recovers from 11.9 to about 50
within two windows), register reads of every counter, refused writes while
armed, and a core reset in mid traffic. A second core reset falls in the round
of a swap decision, and two swaps into hybrid mode follow in the first 160
rounds after it, with notch 0 enabled and adapting and every LOAD bit set. The
second of them lands on a sample on which notch 0 steps, so a second load of
notch 0 in the round after the decision would change K_LIVE0.

A third core reset starts 900 rounds of noise alone (standard deviation 10 LSB
per component) in blank mode, with GUARD 0 and a DETECT value under which no
sample is detected. In them, writes that act in chosen slots and reads taken in
chosen slots check the rules of the requests-that-meet table and of the
counters. A FULL of 1 acting in slot 1 of a round and restored in slot 7 six
rounds later gives 6 pulses, as MULT 1 does, and one acting in slot 0 gives 7.
PRE 3 acting in slot 2 flags the delayed sample three samples before a single
detection, and acting in slot 3 it flags none. With SHIFT 1, a FLOOR write of
0xF000 acting in slot 4 or 5 reads back as the update of the written value, and
one acting in slot 6 as the written value, and SHIFT 4 acting in slot 4 applies
to the round's update and acting in slot 5 does not. PULSES, BLANKED, SWAPS and
FLOOR are each read in the last cycle before a change and in its first cycle.
The model applies each timed write at its slot, and the generator checks each
floor against the update rule computed from the delayed sample's envelope.

The AGC loop then runs with windows of 8 samples, and writes meet the rounds
that close a window: an AGC word write acting in slot 9 and one acting in slot
10, and settings writes that restart the window acting in slots 4, 5 and 6, as
the band interface chapter gives them (AGC). The testbench drives the AGC's
write and restart inputs in the cycle before the write acts, as the band
interface's registers do. For each write, the generator checks that the same
write one slot off changes the AGC words of the next 12 rounds. Then four
windows lock out with LOCKOUT 0.

The last 200 rounds hold three swaps decided in slot 2 of their round, each
with a disarm requested in slot 0 (acting in slot 2, so the swap is not made)
or in slot 1 (carried out in the decision's cycle, so the swap is made).
STATUS is read and a standby write is refused before the flip, and STATUS and
SWAPS are read after it. The generator checks that the same disarm a slot off
gives the other outcome. Then settings writes that change GAIN act in slots 7,
8 and 9 of rounds that close a window, and the generator checks that the same
write acting in slot 5, and an update made with the written gain, change the
AGC words that follow. FLOOR is read in slot 6 and slot 7 of two of
their rounds, and a FLOOR write acting in slot 7 of a third reads back as the
written value, where the same write acting in slot 6 would leave the seed.

``make test-mitigation_cascade`` runs the same stimulus and checks with three
more swaps after the first reset. The first enables and loads all four notches in
notch mode. The second loads new values of K into all four while they are
running, so a stale K on the first item of the swap sample changes the output.
The third does the same with adaptation on, at a sample on which every notch
steps, and K_LIVE of every notch is read a few rounds after it.

Timing
------

``make synth SYN_TOPS=csh_mitigation`` synthesizes ``csh_mitigation`` on its
own at the ASAP7 slow corner against the core clock (1.746 ns), with the unit's
inputs and outputs given a fifth of the period. The netlist slack is the worst
over every data endpoint without wires, and the estimate is the synthesis
tool's own estimate of the laid-out path. The figures are those of the blanker
that takes FULL with MULT and forms the floor step from a write in its slot,
and of the swap that drops a disarm meeting its decision.

==============  =============  ========  ======  =========  ========
Top             Netlist slack  Estimate  Cells   Registers  Area um2
==============  =============  ========  ======  =========  ========
csh_mitigation  140.1 ps       140 ps    11,641  2,897      1,960.8
==============  =============  ========  ======  =========  ========

The swap reaches the coefficient read of the notch through one gate, because
the load slot of each notch, with its round, and the standby bank's LOAD bit
are registered a cycle ahead.
