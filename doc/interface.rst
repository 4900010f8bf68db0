Interface specification
=======================

csh_gnss is the baseband of a multi-constellation GNSS receiver. It takes complex
8-bit samples from up to three RF bands, correlates them in time-multiplexed
correlator lanes against locally generated codes, closes the carrier and code
tracking loops in hardware, and writes measurement records and prompt dumps into
rings in system memory. Software configures it through an AXI4-Lite slave.

This chapter specifies everything that can be seen at the ports and registers.
The unit chapters describe how each unit is built and give the arithmetic of
the units whose outputs are checked bit for bit.

Builds
------

The block has one top module, ``csh_gnss``, with the parameter ``LargeBuild``.

=========================  ==============  ==============
Item                       Large build     Small build
=========================  ==============  ==============
``LargeBuild``             1               0
Bands                      A, B, C         A, B
Correlator lanes           6               2
Channels                   84              28
Acquisition MAC lanes      1,024           256
FFT pipelines              4               1
=========================  ==============  ==============

Channel ``c`` is served by lane ``c / 14`` in slot ``c mod 14``.

Ports
-----

===================  =====  =====  ===============  ==============================================
Port                 Dir    Width  Clock            Description
===================  =====  =====  ===============  ==============================================
clk_i                in     1      core             Core clock, 572.88 MHz
rst_ni               in     1      async            Core reset, active low
band_clk_i[b]        in     1      band b           Sample clock of band b, 40.92 MHz
band_rst_ni[b]       in     1      async            Reset of band b's sample domain, active low
band_valid_i[b]      in     1      band b           A sample is present on this edge
band_i_i[b]          in     8      band b           In-phase sample, two's complement
band_q_i[b]          in     8      band b           Quadrature sample, two's complement
band_agc_o[b]        out    6      band b           AGC word to the RF front end
s_axil_*             both   \-     core             AXI4-Lite slave, 20-bit address, 32-bit data
m_axi_aw*/w*/b*      both   \-     core             AXI4 write master, 40-bit address, 64-bit data
event_mark_i         in     1      async            Event mark, rising edge is timestamped
pps_o                out    1      core             One pulse per second output
irq_o                out    5      core             Level interrupts, one per group
===================  =====  =====  ===============  ==============================================

Band ``b`` numbers 0 for band A (L1/E1 and B1/E2), 1 for band B (L5/E5a) and 2 for
band C (E5b/B2).

The AXI4 master has write channels only. ``m_axi_awid_o`` is always 0,
``m_axi_awsize_o`` is 3 (8 bytes), ``m_axi_awburst_o`` is INCR,
``m_axi_awcache_o`` is 0011 and ``m_axi_awprot_o`` is 000. ``m_axi_wstrb_o`` is
all ones. ``s_axil_awprot_i`` and ``s_axil_arprot_i`` are ignored.

The core clock and every band clock must be derived from one reference, so they
are frequency-locked with an unknown phase. The sample FIFOs absorb phase and
jitter. Jitter must never bring two rising edges of a band clock closer than
one core clock period (1.746 ns), so every band clock period is longer than a
core clock period. A band that gains or loses samples against the core by more than its
FIFO can hold is re-centred, which moves it against the time base by a counted
number of samples (see Time base and rounds).

Clock and reset domains
-----------------------

=============  ==============  ===================  ==================================================
Domain         Clock           Reset                Contents
=============  ==============  ===================  ==================================================
core           ``clk_i``       ``rst_ni``           everything except the items below
band b         ``band_clk_i``  ``band_rst_ni[b]``   FIFO write side, sequence counter, AGC output register
=============  ==============  ===================  ==================================================

Both resets are asserted asynchronously and released synchronously inside the
block. The core reset is released two core cycles after ``rst_ni`` rises.

A core reset alone returns every core register to its reset value, stops every
channel, clears the rings' hardware state and drops every outstanding AXI
transaction of the master. While it is asserted the AXI4-Lite slave accepts
nothing (all ready outputs are low) and the master drives no valid. Each band's
FIFO write side closes on the second band clock edge after the assertion and is
flushed, so no sample taken before or during the core reset reaches the core.
The AGC words keep their last values, except that a word that a band's AGC
handshake accepted just before the reset is either delivered whole within three
band clocks of the assertion or lost. When the core reset is released, the time
base restarts at round 0 and each band waits until its FIFO is half full before
it delivers samples. The first sample stored is the one on the third band clock
edge after the band clock edge that follows the end of the read side's request.
That request ends on the fifth core clock edge after the release, or on the
third core clock edge after the band side has answered (the third band clock
edge after the assertion) if that is later.

A reset of band ``b`` alone clears that band's FIFO and its write-side sequence
counter and sets ``band_agc_o[b]`` to its reset value (0x20). Samples presented
while it is asserted are not stored, and the first sample stored is the one on
the eighth band clock edge after the release. The core domain sees the reset
from the second core clock edge after its assertion. From the next round start
on, the band delivers invalid samples until its FIFO is half full again. It
counts one fault of cause reset and takes a new ``START_INDEX``. Every other
band and every channel on other bands are unaffected.

Time base and rounds
--------------------

The core works in rounds of 14 core cycles. A round is never stalled. Cycle
``k`` of a round is slot ``k``. The first cycle after the core reset is released
is slot 0 of round 0. The round index is a 48-bit counter, and the sample index
of a sample is the index of the round that carries it.

Every band delivers exactly one sample to every round: the FIFO entry that
belongs to that round, or an invalid sample. Each entry carries a tag that
counts every band clock edge, and each round expects one tag. A missing sample
(``band_valid_i`` low on an edge), a sample dropped at a full FIFO and a sample
that reaches the FIFO after its round are each replaced by one invalid sample in
their own round, and every later sample keeps its round. The latency from a
band's FIFO to the correlators is the same for every band, so all bands in one
round carry the same sample index.

Only when a band's FIFO stays at the top (12 or more entries seen) or at the
bottom (no entry seen that is not late) at more than ``LIMIT`` consecutive round starts
(band register ``RECENTRE``, 63 after reset) is the band re-centred. The two
conditions are counted apart, and the band interface chapter gives both in
cycles (Read side and Recentring). One round gets an invalid sample, the FIFO
is emptied, and the band waits until the FIFO holds 8 entries at a round start.
The shift in samples, positive when the band had run ahead, is exact for any
run-off of less than 2^47 samples. It is added to the band's read-only ``SLIP``
register (16-bit two's complement, saturating at -32768 and +32767), whose
``SATURATED`` bit is set when a sum saturates and stays set until a core reset.
It is also subtracted from ``START_INDEX`` (48 bits, modulo 2^48 like every
round index) and counted as a fault. The round of a re-centring and its shift follow the synchronizers'
timing, which on silicon can differ by a core or band clock edge from a
simulation of the same inputs, so software takes the shift from ``SLIP`` and
``START_INDEX`` and never from the round.

Every fault event raises the ``band_fault`` interrupt source in slot 0 of the
round that presents the event's first substitute, which is 34 rounds after the
round start that decided the event. Its ``IRQ_PENDING`` bit is set from slot 1
of that round and, with the source enabled, ``irq_o[3]`` is high from slot 2.
The band's fault counters change 34 rounds earlier (band interface chapter,
Faults). Invalid samples are reported in the band's bit of the measurement
header's ``band_fault``, in the entry flag ``band_fault`` of the channels that
take them and in the dump flag ``invalid`` (see Measurement entries and Code
epochs and dumps).

Round samples are requantized to 3 bits. The three bits ``{s, m1, m0}`` stand
for the value ``(s ? -1 : 1) * (2 * m + 1)``, so the levels are ±1, ±3, ±5 and
±7. A sample carries two flags: ``valid`` is low for a substitute sample during
a band fault, and ``blanked`` is high for a sample removed by pulse blanking in
bands B and C (its I and Q codes are then 0). Neither kind of sample
contributes to a correlation, and every channel counts the blanked samples it
takes. Band A is requantized directly. Bands B and C pass through their
mitigation unit, which in its reset mode (bypass) gives exactly the band A
requantization, and otherwise blanks or notches as its chapter specifies.

Every band path has the same fixed latency of 34 rounds from the pop of a FIFO
entry to the round that presents it, in every mitigation mode, so all bands in
one round carry the same sample index. ``START_INDEX`` and a band's fault
flag in the measurement header refer to the presenting round.

Each band returns a 6-bit AGC word to its front end, where a higher word asks
for more gain. In the reset mode the word is the host's AGC register. In loop
mode the band interface integrates, over windows of ``2^WINDOW`` valid
samples, the difference between a target and the mean ``|I| + |Q|`` of the
samples outside pulses, and sends the new word at the end of each window
(band interface chapter, AGC). A window in which more than ``LOCKOUT`` samples
were flagged as pulse is a lockout window: the AGC and the blanker's noise
floor then take every sample of that window, and the ``agc_lockout`` interrupt
source is raised.

Each band interface has a read-only 48-bit register ``START_INDEX``. After the
band starts (after either reset) it holds the index of the round that carried
the first valid sample, and every re-centring moves it by minus its shift. A
testbench or a software receiver that starts its samples after both resets are
released uses it to tie every input sample to its sample index. The ``k``-th
band clock edge after the edge of that first sample is carried by round
``START_INDEX + k``. It rides as a valid sample, or as an invalid one when the
sample was missing, dropped or late.

A measurement epoch is a round whose index is ``EPOCH_FIRST + k * EPOCH_PERIOD``
for ``k >= 0`` while epochs are enabled. Every lane latches every channel in
that round. ``EPOCH_FIRST`` must lie at least two rounds after the write that
enables epochs, because the schedule counts down from it. A value already in
the past gives no epoch until the round index wraps.

Channels
--------

Channel state
~~~~~~~~~~~~~

Every channel is in one of four states.

=========  =====  ==========================================================================
State      Code   Behaviour
=========  =====  ==========================================================================
Idle       0      NCOs hold, nothing is accumulated, updates are discarded
Armed      1      Waiting for the start sample of a committed configuration
Pre-roll   2      NCOs advance, the code NCO counts to the first code epoch, nothing accumulates
Tracking   3      NCOs advance, correlations accumulate, dumps are produced at code epochs
=========  =====  ==========================================================================

Configuration banks and commits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each channel has a shadow row of registers and two configuration banks in its
lane. Software writes the shadow row, then writes the channel number to the
``COMMIT`` register. The commit copies the whole row into the channel's standby
bank in one operation and arms the channel. The ``COMMIT`` write is answered
when the lane has taken the commit, at most 40 core cycles after the write
handshake. Shadow writes after that belong to the next commit. A commit whose
row has ``start_chip`` above ``code.len_m1``, a ``code_freq`` of 2^31 or
more, a code period below 255 samples, or ``load_freq`` clear with a code of
fewer than 255 chips (``code.len_m1`` below 254) is refused with SLVERR and
nothing is sent to the lane. The code period is below 255 samples when
``(code.len_m1 + 1) * 2^32 < 255 * code_freq``, which can only hold for codes
of fewer than 128 chips. A channel starts with one-period integrations and
keeps its integration length across a commit until the dump manager changes
it. Loop and lock records apply 256 rounds after their dump, and with a
shorter period the records of the next one-period dump would reach the lane
first and replace them, so the channel's loops would never update (see
Delivery of update records). The period check uses the committed
``code_freq``. Without ``load_freq`` a running channel keeps its own code
word, which the check cannot see and which can be any value below 2^32 after
loop updates. Only a code of 255 chips or more has periods of at least 255
samples at every such word. The refusal of shorter codes without
``load_freq`` does not depend on the channel's state or on ``disable_ch``,
so a commit that starts an idle channel or disables one on such a code must
set ``load_freq`` too. A disable now is not checked against the row. The lane applies
the same bound to every later code word and code slew. At a pass, with ``len``
the code length of the bank active at the head of the pass and ``short(x)``
meaning ``len * 2^32 < 255 * x``, the
lane refuses the code word ``w`` of a due frequency record when ``short(w)``
holds, or when ``short(w + 2^30)`` holds and the slew remainder is above zero
at the head of the pass or a code slew sum that is not negative applies at it.
It refuses a due code slew sum that is not negative when ``short(f + 2^30)``
holds, ``f`` being the code word in force after that decision, and always
applies a negative one. At the pass that applies a commit, ``len`` is still
that of the old bank and ``f`` is ``w`` or the code word read at the head of
the pass, never the committed word, because the new bank and frequency words
take over from the next pass. A refused word or sum is taken as if applied and
changes nothing else (the record's carrier word still applies, and a refused
slew adds nothing to the slew count), and each pass that refuses anything
counts once in the channel manager's ``REFUSED`` register. The code step is
never above ``code_freq + 2^30`` while a slew is applied, so every code period
lasts 255 samples or more. A commit that loads a code word ``f`` with
``short(f + 2^30)`` must not apply while a code slew of the channel is still
being applied, because the commit is not refused for it (correlator lane
chapter, Updates).

The pass that first sees a commit is fixed in cycles. Let ``t0`` be the core
cycle of the later of the AW and W handshakes of the ``COMMIT`` write. The
register slave launches the write in the first cycle ``L >= t0 + 1`` in which
it has no access in progress (an access is in progress from its launch to the
cycle of its response handshake), and when a read waits at the same time the
two alternate, starting with the kind that was not launched last. The channel
manager offers the commit to the lane from cycle ``L + 4`` when it is serving
no acquisition handoff in cycle ``L + 1``, and otherwise four cycles after the
cycle in which it returns from the handoff to its idle state. The lane of channel
``c`` takes it in the first cycle ``t >= L + 4`` whose slot ``s`` has
``(s - c mod 14) mod 14`` equal to 12 or 13. The first pass of the channel
whose head cycle is later than ``t`` sees it. The pass of channel ``c`` in
round ``r`` has its head cycle in slot ``c mod 14`` of round ``r`` and processes
sample ``r``. A commit seen by the pass of sample ``r`` applies at the epoch of
sample ``r + 1`` when that pass ends a code period, and at a later epoch
otherwise. With the slave idle, ``L = t0 + 1``.

An armed commit applies as follows.

* Idle or armed channel: the channel becomes armed and waits for
  ``start_index``. At the first pass in a round ``r`` with ``r - start_index >= 0``
  (48-bit two's complement difference), the bank becomes active, the
  generation increments, the code phase is set to ``start_chip`` and
  ``start_frac``, both frequency words are loaded from the bank, and the channel
  enters pre-roll with sample ``r`` as its first sample. When ``r`` is later
  than ``start_index`` (the index had already passed when the commit arrived)
  the channel starts at ``r`` all the same, the measurement flag
  ``late_start`` is set and a ``commit_error`` interrupt is raised.
* Pre-roll or tracking channel: the commit applies at the channel's next code
  epoch. The bank becomes active from the first sample of the new code period,
  the generation increments, an open integration is closed there, and the
  frequency words are loaded only when ``load_freq`` is set. When ``disable_ch``
  is set, the generation still increments and the channel becomes idle at that
  epoch. A commit to a channel in pre-roll applies at the epoch that ends
  pre-roll, and tracking starts there under the new bank without a dump.

A second commit to a channel whose first commit has not applied replaces it.
The first never applies and the generation increments once. A commit to a
pre-roll or tracking channel is applied by the pass that ends the code period
before its epoch (the pass of sample ``r`` for the epoch of sample ``r + 1``).
A second commit that the lane takes after the head cycle of that pass is
therefore a commit of its own: the first applies at that epoch, and the second
is seen by the pass of sample ``r + 1`` and applies at the epoch after. The standby bank
is never written while a pass of the same slot is in the lane pipeline, so a
bank is never half one commit and half another.

The command ``disable now`` (``COMMIT`` with the command bit set) acts at the
channel's next pass in any state. An open integration is closed as a truncated
dump with the current sample as its index, any armed commit is dropped, and the
channel becomes idle. The generation does not change.

An acquisition handoff (see the acquisition chapter) is served by the channel
manager like a COMMIT of the channel's shadow row in which ``start_index``,
``start_chip``, ``start_frac``, ``carr_freq`` and ``code_freq`` are replaced by
the handoff's values, ``load_freq`` is set and ``disable_ch`` is cleared. The
shadow row itself is not changed. It is sent to the lane only when the channel
is idle with no commit pending at the check, and otherwise it is answered
busy and changes nothing. A row that a COMMIT would refuse is answered refused
and changes nothing. The channel manager serves host accesses and handoffs one
at a time, a host request first when both wait in the same cycle, so a host
access that arrives while a handoff is served waits for it, at most 16 core
cycles. That wait adds to the 40 cycles of a COMMIT answer.

The check is made in cycle ``k + 2``, where ``k`` is the first cycle in which
``handoff_valid`` is high, the channel manager serves nothing and no host
request is new. A host access launched in cycle ``L`` is new in cycle
``L + 1``. It is served up to the cycle in which the channel manager answers
it, two cycles before its earliest response handshake, and a COMMIT is
answered in the cycle in which the lane takes it. The check reads the state and pending flag that ``CHAN_STATUS`` shows in that
cycle. A commit or disable now taken by the lane in cycle ``t`` sets the
pending flag (commits only) from cycle ``t + 1``, and a pass changes the state
and clears the pending flag from the twelfth cycle after its head cycle. The
lane takes a commit or disable now only in the two cycles before a head cycle
of its channel, so a commit or handoff sent after a disable now is always taken
after the pass that carries out the disable now, and never dropped by it. A
disable now of an idle channel therefore changes nothing, and a handoff checked
after it starts the channel. After a disable now of an armed, pre-roll or
tracking channel, a handoff checked before the twelfth cycle after that pass's
head cycle is answered busy, and one checked later starts the channel.

The generation is an 8-bit counter per channel, reset to 0, incremented by
every applied commit. It is stamped into every dump, update and measurement
entry.

The carrier phase and carrier cycle count are never written by a commit. They
hold while a channel is idle or armed and continue from their last value when
the channel starts again. Only carrier slews jump them.

Per-sample processing
~~~~~~~~~~~~~~~~~~~~~

After a core reset every channel is idle with its generation, carrier phase,
cycle count, code phase, period count, frequency words and slew remainder at 0.

A channel in pre-roll or tracking processes one sample per round, from the band
selected by its active bank. Its live state holds, for the current sample
``r``, the carrier phase ``{carr_cycles, carr_frac}`` (a 64-bit two's complement
value in carrier cycles with 32 fractional bits), the code phase ``chip`` (0 to
``len_m1``) and ``code_frac`` (32 fractional bits of a chip), the frequency words
``carr_freq`` (signed, cycles per sample times 2^32) and ``code_freq`` (unsigned,
chips per sample times 2^32, less than 2^31), and the slew remainder.

1. Carrier wipeoff. With ``p = carr_frac[31:26]``, ``C = round(15 * cos(2*pi*(p + 0.5)/64))``
   and ``S = round(15 * sin(2*pi*(p + 0.5)/64))`` (rounding half away from zero),
   ``Iw = I*C + Q*S`` and ``Qw = Q*C - I*S``, where ``I`` and ``Q`` are the
   3-bit sample values. ``Iw = Qw = 0`` when the sample is invalid or blanked.
2. Code taps. The code generator supplies the value ``t_k`` in {-1, 0, +1} of each
   tap ``k`` (VE, E, P, L, VL) at the code phase of sample ``r``, as given in the
   code generator chapter.
3. Accumulation, in tracking only: ``acc_k.i += t_k * Iw`` and
   ``acc_k.q += t_k * Qw``, 32-bit signed.
4. Updates that apply at this pass (below) take effect.
5. Carrier advance: ``{carr_cycles, carr_frac} += sign_extend(carr_freq) + slew``,
   where ``slew`` is a carrier slew applied at this pass, else 0.
6. Code advance by ``code_freq + extra - reduce`` (see slews): ``code_frac`` takes
   the low 32 bits and the carry increments ``chip``. When ``chip`` passes
   ``len_m1`` it becomes 0, and the next sample ``r + 1`` is the first sample of a
   new code period. This is a code epoch at ``r + 1``.

Code sequence and taps
~~~~~~~~~~~~~~~~~~~~~~

The code of a bank is the chip sequence ``c[0]`` to ``c[L-1]`` with
``L = len_m1 + 1``. Two registers, A (``lfsr[0]``) and B (``lfsr[1]``), each of
``n = lfsr[i].len_m1 + 1`` bits (at most 25), are loaded with their ``init0`` values at
chip 0. At chip ``seg_chip``, when ``seg_en`` is set and ``seg_chip`` is not 0, both
are loaded with their ``init1`` values instead of stepping into that chip. Chip ``k`` is
``parity(A & out_mask_A) ^ parity(B & out_mask_B)``, and then both registers
step. A register whose output mask is zero contributes nothing, so a single
register code leaves the other mask at zero.

A register ``s[n-1:0]`` steps as follows. Bits at and above ``n`` are always 0.

* Fibonacci (``galois = 0``): ``s = {s[n-2:0], parity(s & taps)}``. Stage ``i`` of a
  textbook register numbered from 1 is bit ``i-1``, so the GPS C/A G1 register
  (1 + x^3 + x^10) has taps at bits 2 and 9 and its output at bit 9.
* Galois (``galois = 1``): ``s = {s[n-2:0], 0} ^ (s[n-1] ? taps : 0)``.

A chip value ``v`` is ``c[k]`` XOR the secondary bit ``sec_code[j]`` of its code
period when ``sec_en`` is set, where ``j`` counts code periods from 0 at the
start of tracking or at the epoch where a commit applied, modulo
``sec_len_m1 + 1``. Bit value 0 stands for +1 and 1 for -1.

The code generator keeps three chips around the prompt chip ``n``: ``n-1``, ``n``
and ``n+1``, each tagged with the bank it came from. For sample ``r`` with
fraction ``f = code_frac[31:24]`` and tap offset ``o_k`` (signed, clamped to
-256 to +256), let ``x = f + o_k`` as a signed integer. The tap reads chip
``n + floor(x / 256)`` (so -1, 0 or +1), and with BOC(1,1) its sign is inverted
when bit 7 of ``x`` is set (the second half of the chip). The tap is 0 when
that chip is not known (chip ``n-1`` at the first sample of tracking) or when
its bank differs from the bank of chip ``n``. The tap offsets are those of the
bank of chip ``n``.

At the epoch that ends pre-roll, and at an epoch where a commit applies, the
three chips are replaced by chip ``L-1`` of the old sequence (unknown at a
start), chip 0 and chip 1 of the active bank. At every other epoch chip 0 of
the next period comes from the same bank, because the lookahead chip was
generated from it.

A bank with ``code.src = 1`` holds a memory code. Chip ``k`` of it is bit
``k mod 32`` of word ``(k / 32) mod 256`` of the channel's code RAM page (see
Code RAM windows), so a code of 1 to 8,192 chips is stored whole and a longer
``len_m1`` repeats the page from chip 8,192 on. The register fields
(``lfsr``, ``seg_en`` and ``seg_chip``) are not used. Everything else is the
same as for an LFSR code: the secondary code, BOC(1,1), the tap rule, the bank
of every window chip, and the replacement of the window at the epoch that ends
pre-roll and at an epoch where a commit applies. A commit can therefore change a
channel from an LFSR code to a memory code or back, at the epoch where it
applies. The page is read while the channel runs and can only be written while
the channel is idle, so it must hold the code before the commit that starts the
channel on it or re-codes the channel to it.

Code epochs and dumps
~~~~~~~~~~~~~~~~~~~~~

The code epoch that ends pre-roll starts tracking: the code generator seeds
from the active bank, the period count is set to 0, and the first integration
starts at that epoch with the flag ``first``. Each later epoch increments the
32-bit period count.

An integration holds ``int_periods`` code periods (1 after a start, then set by
integration-control updates, 1 to 20). A dump closes it at a code epoch when
the number of periods reaches ``int_periods``, when a commit applies there, when
an integration-control update applies there, or when the channel is disabled.
The dump's index is the sample index of the epoch (the first sample that is not
part of the dump), so a dump of samples ``a`` to ``r`` has index ``r + 1``.
The flags ``invalid`` and ``slew`` and the count ``samples`` cover exactly
these samples. The last sample of a code period belongs to the dump closed at
the epoch that follows it, and the epoch's own sample is the first sample of
the next integration. The samples of pre-roll, including the start sample and
the sample that ends pre-roll, belong to no dump, and a disable now takes no
sample at its pass, so its truncated dump with index ``r`` ends at sample
``r - 1``.

===============  ===========================================================================
Dump field       Meaning
===============  ===========================================================================
chan, gen        Channel and the generation under which every sample of the dump was taken
index            Sample index of the closing epoch
samples          Number of samples in the dump, invalid and blanked ones included
period_count     Period count of the code period starting at ``index``
carr_freq        Carrier frequency word used for the last sample of the dump
code_freq        Code frequency word used for the last sample of the dump
acc[k]           The ten sums
truncated        Closed by a commit, an integration-control update or a disable with fewer
                 periods than ``int_periods``
invalid          At least one sample of the dump was invalid (band fault)
first            First dump after the start of tracking
slew             A code slew remainder was non-zero for at least one sample of the dump
reseed           The loop integrators must be re-seeded (see Updates)
===============  ===========================================================================

Updates
~~~~~~~

The loop engine, the lock unit, the dump manager and the host (through the
channel manager) send update records to the lanes. A record names a channel, a
generation and an apply sample index. Each field group applies only where its
valid bit is set.

========================  ==================================================================
Field group               Effect at the applying pass
========================  ==================================================================
carr_freq, code_freq      Replace the frequency words, used from the advance of this pass on
code_slew                 Added to the slew remainder (signed, units of 2^-24 chip)
carr_slew                 Added to the carrier phase at this pass (signed, units of 2^-32 cycle)
cn0, lock                 Replace the values reported in measurement entries
int_periods, sec_index    Apply at the first code epoch at or after the apply index
                          (``intctl_vld`` and ``sec_vld`` each valid alone, see Synchronization)
========================  ==================================================================

A record applies at the channel's first pass in a round whose index is
``apply_index`` or later. A record that reaches the lane after the channel's
pass in such a round applies at the next pass and sets the measurement flag
``late_update``, and the ``loop_late`` interrupt is raised. A record that waits
at the lane while a preset of the round index skips its apply round is
therefore applied at the first pass after the preset and is not late.
Integration-control fields wait for a code epoch, so they are never late.
The loop engine and the lock unit set ``apply_index`` to the dump index plus
T_apply, and T_apply is 256 rounds. A host write to ``CODE_SLEW`` or
``CARR_SLEW`` builds a record with ``host`` set and ``apply_index`` equal to
the round index of the cycle that presents the write request plus 2, and the
record reaches the lane after that request and before the write response. The
cycle in which each record reaches its lane is given under Delivery of update
records.

A preset of the round index (time base chapter, Preset) changes the index of
the later rounds only. Waiting records keep their apply indices, and the epoch
and 1PPS schedules count rounds, so the epoch after a preset falls
``EPOCH_PERIOD`` rounds after the one before it.

Every applied carrier or code slew increments the channel's 8-bit slew count.
A code slew is carried out through the code NCO, so the code phase never steps
back and never advances more than one chip per round. While the remainder is
positive, ``extra = min(remainder, 2^30)`` in units of 2^-32 chip is added to the
advance. While it is negative, ``reduce = min(-remainder, code_freq)`` is taken
from it, so a backward slew holds the code phase. The remainder moves toward
zero by the same amount. A code slew value (units of 2^-24 chip) is multiplied
by 256 when it is added to the remainder. The dump flag ``slew`` and the
measurement flag ``slew_active`` count the sample of the pass where a code slew
applies and every later sample while the remainder is not zero.

Each channel has a reseed generation. An applied commit that loads the
frequency words (``load_freq``), asks for a loop reset (``loop_reset``) or starts
the channel sets the reseed generation to the new generation and sets the
channel's reseed flag. Every dump carries the flag, and it is cleared when a
dump that is not truncated has been produced, because that is the dump from
which the loop engine re-seeds its integrators. A record with ``host`` low whose
generation is older than the reseed generation (8-bit modular compare) is
discarded whole and counted. The generation of every waiting record is checked
at every pass of a running channel, whether or not the record is due, so a
record of an old generation is discarded at the first such pass at which it
waits and the reseed generation is newer than its own. An integration-control record is checked the same way until its apply
pass, after which its length waits for the epoch. A record waiting for a channel that
is idle or
armed at one of its passes, or whose pass starts it or disables it now, is
discarded at that pass whether or not it is due, and counted like a record of
an old generation. Commits without those bits leave the loop running, and its updates are
applied as usual.

When several records of one field group are waiting for the same channel, the
newer replaces the older, except for slews. A carrier or code slew that
arrives while a slew of the same kind waits for the same channel is added to
it (modulo 2^32), the sum applies at the pass where the waiting one would have
applied, and the slew count increments once for every record in the sum. No
commanded slew is lost. A record with ``host`` low that is of an old
generation when it arrives is discarded and counted, and never joins a sum.
Each loop record of a waiting sum is judged by its own generation. When the
reseed generation moves past some of them, those alone are discarded and
counted, whatever the order in which the records arrived, and the other
records of the sum (its host slews and the loop slews that are not old) still
apply at the pass where the sum would have applied, counted once each. The
correlator lane chapter gives the passes (Updates).

The reseed generation never trails the generation by more than 64. An applied
commit that would leave it 65 behind moves it up by one, so records of the
current generation are never taken for old ones however many commits pass
without a reseed.

Delivery of update records
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every update record reaches its lane through the update arbiter, which grants
at most one record per cycle. A record granted in cycle ``g`` is taken by the
lane of its channel in cycle ``g + 1`` and is seen by the first pass of the
channel whose head cycle is later than ``g + 1``. Whether a slew meets a
waiting slew of its kind, the pass at which a record of an old generation is
discarded and whether a record is replaced before it applies all follow from
that pass. The cycle of the grant is set by the latencies and queue rules
below. It depends on the dumps and records of other channels, which share the
dump manager, the loop engine, the lock unit's queue and the arbiter, so a
model has to run these rules for all channels together. Cycles are counted
from 0, the first cycle after the core reset is released.

The closing pass of a dump made at a code epoch with index ``x`` is the pass of
round ``x - 1``, which ends the last period of the integration, and that of a
dump made by a disable now is the disabling pass. A pass first applies its own
commit and epoch decisions and then takes the records it sees, so a record
first seen by an epoch pass takes no part in that epoch's decisions, as the
correlator lane chapter gives them.

===================================================================  ======
Step                                                                 Cycles
===================================================================  ======
Head cycle of the closing pass to the write into the dump buffer     11
Write into an empty dump buffer to the dump offered                  1
Dump taken by the dump manager to its earliest forward               1
Forward to the write into the loop engine's input queue              2
Issue in the loop engine to the record offered                       49
Forward to the write into the lock unit's queue                      20
Dump taken by the dump manager to an integration-control write       6
Write into a lock or integration-control queue to its earliest move  3
Move to the output register to the record offered                    1
Cycle in which a host slew write is served to the record offered     2
Grant to the take by the lane                                        1
===================================================================  ======

The shared steps follow these rules.

1. Dump buffer. A lane keeps its dumps in pass order. The oldest is offered to
   the dump manager from the cycle after it was written, and each later one
   from the cycle after the one before it was taken.
2. Collection. From cycle 1 on, the dump manager takes at most one dump per
   cycle, and only when its output register is empty or is forwarded in that
   cycle. It takes the dump of the first lane, counting from the lane after
   the one it last took from (lane 0 after reset) and wrapping, whose offered
   dump belongs neither to the channel of the dump in the output register nor
   to a channel whose dump was forwarded in one of the four previous cycles.
   A dump taken in cycle ``a`` is in the output register from cycle ``a + 1``.
3. Forward. The dump in the output register is forwarded in the first cycle
   ``t`` in which fewer than 96 of the dumps forwarded before ``t`` have not
   been issued by the loop engine before ``t``. The loop engine and the lock
   unit both take it in that cycle. While every code period lasts at least
   255 samples, at most 72 dumps are ever waiting (loop engine chapter, Input
   queue), so every dump is forwarded in the cycle after it is taken and the
   loop engine never stalls the collection.
4. Issue. The loop engine issues dumps in the order in which they were
   forwarded, only in cycles whose round slot is even, from cycle 2 on. The
   oldest dump not yet issued, forwarded in cycle ``f``, is issued in the first
   such cycle ``t >= f + 3`` in which fewer than 16 issued dumps hold a credit
   and, unless the dump is truncated, no dump of its channel that is not
   truncated was issued in cycles ``t - 48`` to ``t - 1``.
   A dump issued in cycle ``i`` holds a credit from cycle ``i + 1`` up to cycle
   ``i + 48`` when it sends no record, and otherwise up to the cycle in which
   its record is granted, both included. Records are offered from cycle
   ``i + 49`` in the order of issue. Which dumps send a record is given in the
   loop engine chapter (Updates).
5. Lock and integration-control queues. The lock unit writes the record of a
   dump that restarts or completes a window (lock chapter) in cycle ``f + 20``,
   where ``f`` is the dump's forward. The dump manager writes an
   integration-control record, when it posts one (dump manager chapter), in
   cycle ``a + 6``, where ``a`` is the cycle in which it took the dump. Each
   queue holds at most one record per channel. A record written in cycle
   ``w`` replaces, in place, a record of its channel that is still in the
   queue at the end of cycle ``w - 1`` and keeps the cycle in which that
   record joined, and otherwise joins the end of the queue. The record at the head moves to the output register in cycle ``t``
   when it joined the queue in cycle ``t - 3`` or earlier, the output register
   is empty or granted in cycle ``t``, and no record of its channel is written
   in cycle ``t``. It is offered from cycle ``t + 1`` until it is granted.
6. Host records. The channel manager holds one host slew record at a time and
   offers it from cycle ``S + 2`` until it is granted, where ``S`` is the cycle
   in which the channel manager serves the write (Register access timing),
   which is ``L + 1`` for a write launched in cycle ``L`` unless the channel
   manager is then serving an acquisition handoff.
7. Arbiter. The sources are, in this order, the loop engine, the lock unit,
   the integration control and the host. In each cycle the arbiter grants the
   first source that offers a record, searching from the source after the one
   it granted last and wrapping, and from the loop engine after reset.

With no other dump and no other record in flight, the loop engine's record of
a dump closed by the pass with head cycle ``h`` is granted in cycle ``h + 65``
when the channel's slot is even and in ``h + 66`` when it is odd. The lock
unit's record is granted in ``h + 37`` and an integration-control record in
``h + 22``. The channel's passes first see them five, three and two rounds
after the closing pass.

A loop or lock record of a dump with index ``x`` applies at the pass of round
``x + 256``. The loop and lock records of the channel's next dump, with index
``x'``, are first seen no earlier than the passes of rounds ``x' + 4`` and
``x' + 2``. The loop record is therefore replaced before it applies only when
``x' - x`` is 252 samples or less, and the lock record only when it is 254 or
less. The commit check keeps every one-period dump at 255 samples or more, so
every loop and lock record applies.

Synchronization
~~~~~~~~~~~~~~~

The dump manager can synchronize a channel to its secondary code or to its
data bits, and then lengthen the channel's coherent integrations to
``INTCFG.PERIODS`` code periods that start where a secondary code cycle or a
data bit starts. It is set per channel in ``SYNCCFG`` (mode, cycle length
``K = LEN_M1 + 1`` and thresholds) and ``SECCODE`` (the secondary code, bit
``i`` for position ``i``). With ``MODE`` 0 the channel behaves as described
under Code epochs and dumps and in the dump manager's posting rule, bit for
bit. ``INTCFG.PHASE`` is not used while ``MODE`` is not 0.

Every dump taken of a channel is handled in order. From the dump the manager
takes the prompt sign ``b`` (bit 31 of ``acc[2].i``) and the number of code
periods ``n`` it covers (the difference of the low 8 bits of its
``period_count`` and those of the channel's previous dump, 1 for a dump with
``first``). The dump restarts synchronization when it has ``first``, when its
generation differs from that of the channel's previous dump, when it is the
channel's first dump since reset, or when ``SYNCCFG`` or a ``SECCODE`` word of
the channel was written since the previous dump. A restart clears ``sync``
without counting a loss. A dump is usable when ``n = 1`` and it has neither
``invalid`` nor ``truncated``.

The manager follows the generator's secondary index ``j`` (see Code sequence
and taps). It is known from a dump with ``first`` or a new generation (the
dump's first period has ``j = 0``) and then advances by ``n`` modulo ``K`` at
every dump. It is unknown after a settings write until the next start or
commit, so synchronization that is enabled on a tracking channel begins at
its next commit. The raw sign of a usable dump is ``r = b XOR sec[j]`` in
secondary mode, where ``j`` is the index of the dump's period, and ``r = b``
in bit mode. The bank of a channel in secondary mode must have ``sec_en`` set
and the same code and length as ``SECCODE`` and ``LEN_M1``.

Secondary-code search (``MODE`` 1). The manager keeps two sets of candidate
positions ``0`` to ``K - 1``, one per polarity. A restart puts every position
in both sets. A usable dump with a known ``j`` keeps position ``k`` in the
positive set when ``sec[k] = r`` and in the negative set when ``sec[k] != r``,
then moves every candidate from ``k`` to ``k + 1``, and position ``K - 1`` to 0.
With ``DATA`` set, a candidate that moves from ``K - 1`` to 0 enters both
sets, because a data bit may invert the next code cycle. Any other dump puts
every position back in both sets. When no candidate is left, every position
is put back. A restart clears the confirm count, which becomes one more (at
most 15) after every usable dump after which exactly one position is left in
the two sets together, the restarting dump included, and 0 after any other
dump. Sync is declared at
the dump where the count reaches ``CONFIRM`` and ``j`` is known. The
remaining position ``k`` is that of the period that starts at the dump's
index, and the polarity is negative when ``k`` is only in the negative set.

At the declaring dump the manager posts an integration-control record with
``sec_vld`` set and ``sec_index = (k + 1) mod K``. It applies at the next code
epoch, one period after the dump's index, and the generator's index of the
period that starts there becomes ``sec_index``, so from then on ``j`` is the
received position. The NCO phases are not touched. The lane applies such a
record only when its generation equals the channel's generation at that epoch.
A commit applied at the same epoch restarts ``j`` at 0 instead.

Bit search (``MODE`` 2, ``K`` from 2 to 20 periods per bit). The manager counts
sign changes at each of the ``K`` positions of a bit, in 6-bit saturating
bins. A restart, or a dump that is not usable, clears the bins and the round
count and gives the period that starts at the dump's index position 0. A
usable dump whose previous dump was usable and had the other sign adds one to
the bin of the dump's position. After the dump at position ``K - 1`` the round
count increments, and when it reaches ``BITS`` the bins are judged: with ``M``
the largest bin and ``e`` its lowest position, sync is declared when
``M >= THRESH`` and every other bin is at most ``M / 2`` (``2 * bin <= M``). The
bins and the round count are then cleared whether or not sync is declared.
Data bits start at the periods of position ``e``, so the period that starts
at the declaring dump's index is at position ``(K - e) mod K`` of its bit, and
the polarity is ``b``.

Synced channels. Each dump moves the position by ``n`` modulo ``K``. A dump is
checked when it has neither ``invalid`` nor ``truncated`` and no alignment
record is waiting to apply in it. Its relative sign is ``b XOR sec[j] XOR sec[m]``
in secondary mode (``m`` the position of its first period) and ``b`` in bit
mode. In bit mode, and in secondary mode with ``DATA`` (the data modes), a
dump whose first period has position 0 is a bit start. A bit start with
neither ``invalid`` nor a waiting alignment takes its relative sign as the new
polarity, also when it is truncated. Every other checked dump is compared,
and it is a mismatch when its relative sign differs from the polarity. A
mismatch adds one to the loss count, and every other checked dump, a bit
start included, takes one off (not below 0). When a mismatch brings the count
to ``LOSS`` the sync is lost: ``SYNC_LOST`` counts it, and the next dump starts
a new search with every candidate in both sets or with cleared bins. A lost
secondary alignment is not undone, because ``j`` stays known.

Verification. A long integration that starts a bit can only set the
polarity, so with ``PERIODS`` equal to ``K`` in a data mode no dump would be
compared. A synced channel therefore counts the checked bit starts since its
last compared dump, in a count that every compared dump clears and that is 0
when sync is declared or lost. A checked bit start that finds the count at 7
clears it and starts a verification, so the eighth checked bit start in a row
starts one. A dump that is not checked leaves the count as it is, and a loss
of sync, a restart or a declaration clears the count and ends a
verification. From that dump on, the channel targets one period until the
first later dump after which the period that starts at the dump's index has
position ``K - 1``. That dump ends the verification and targets ``PERIODS``
again, so the posting rule lengthens the integrations on the cycle as after a
declaration. In between the channel runs one cycle of one-period dumps: the
first, at position 0, is closed by the length change as a truncated dump and
sets the polarity, and those at positions 1 to ``K - 1`` are compared. With
a code period of 255 samples the length applies one epoch later, because the
apply index lies 256 samples after the long dump, so the truncated dump
covers positions 0 and 1 and the compared dumps start at position 2. A
verification changes neither the sync flag nor ``SYNC_STATUS``. A channel in
secondary mode without ``DATA`` compares every checked dump, so it never
verifies. With ``K = PERIODS = 20`` the channel runs 8 dumps of 20 periods and
then 20 dumps of one period, 180 periods in all, and a slip of the data bits
or of the code is found in the first verification whose compared dumps bring
the loss count to ``LOSS``.

Integration length. With ``MODE`` not 0 and ``INTCFG.ENABLE`` set, the target
is one period while the channel is not synced or verifies, and ``PERIODS``
otherwise.
The posting rule of the dump manager applies with phase 0, except that a
channel that runs one-period integrations posts ``PERIODS`` at the dump after
which the period that starts at the dump's index has position ``K - 1``, so
that the first long integration starts a secondary code cycle or a bit.
``PERIODS`` should divide ``K``, or later integrations move off the cycle. A
length and an alignment posted at the same dump travel in one record. The loop
engine uses the channel's long-integration coefficient set (``CTRL.LONG_SET``
with ``CTRL.LONG_EN``) for every dump that covers more than one code period,
so it changes sets on the first long dump and changes back on the first
one-period dump after a loss of sync, a commit or the start of a
verification (see the loop engine chapter, Coefficients).

The ``sync`` lock flag of a channel is its sync state after the previous
dump, carried with each dump to the lock unit and reported by the windows
that complete there (see the lock chapter). ``SYNC_STATUS`` shows the state
after the channel's last dump.

==========================================  ================================================
Event                                       Effect on synchronization
==========================================  ================================================
Start of tracking, commit (new generation)  Restart, ``j = 0`` at the epoch where it applied
``SYNCCFG`` or ``SECCODE`` write            Restart at the next dump, ``j`` unknown
``invalid`` or ``truncated`` dump           Search starts over, a synced channel is not checked
                                            (a truncated bit start sets the polarity)
Disable now                                 None until the channel starts again
==========================================  ================================================

Integration-control delay
~~~~~~~~~~~~~~~~~~~~~~~~~

An integration-control record posted for a dump of one code period must be in
the lane before the head read of the pass that ends the next period, which
comes ``14 * S`` cycles after the head read of the pass that closed the dump,
for a code period of ``S`` samples. The worst case counts every other channel
ahead of the record at each shared step.

=================================================  ======
Step                                               Cycles
=================================================  ======
Head read to the dump offered by the lane           12
Dumps of the 83 other channels taken first          83
Dump taken to the post decision                     6
Post to the record offered on the update port       4
83 records ahead, each taken within 4 cycles        332
Own record taken by the update arbiter              3
Arbiter register to the lane, seen at a head read   2
Total                                               442
=================================================  ======

The dump manager forwards dumps of different channels without holding any,
and the loop engine's input queue never holds a forward while every code
period lasts at least 255 samples (Delivery of update records, rule 3), so
no step of the table waits for the loop engine. A period of 32 samples would
already give 448 cycles, and the shortest period a commit accepts, 255
samples, gives 3,570, so no other channel can delay the record past its
epoch. A channel's code epochs are at least 3,570 cycles apart, so a waiting
record is never replaced by one posted at its next epoch.

Measurement entries
~~~~~~~~~~~~~~~~~~~

In a measurement epoch round every channel writes its entry at its pass, unless
the ring DMA still holds the previous epoch's entries, in which case the epoch
is skipped for every channel. The entry shows the state at the start of the
pass, before the updates and the advance of that pass, so a commit that applies
at the code epoch of sample ``r + 1`` shows from the entry of pass ``r + 1`` on.
During pre-roll the period count keeps its previous value. ``blanked`` counts the
blanked samples taken by the channel since the last latched epoch (the epoch's
own sample counts toward the next one), and the flags are those seen since the
last latched epoch. A skipped epoch is not latched, so its counts and flags
carry over to the next entry.

The entry flag ``band_fault`` is set by an invalid sample taken at a pass in
pre-roll or tracking, from the band of the bank that the pass uses. The pass
that starts a channel takes its sample from the new bank's band, and so does
the first pass of the period where a commit applies. The pass that ends the
old period uses the old bank. Like ``blanked``, an epoch round's own sample
counts toward the next entry. Every other pass of an idle or armed channel,
and a pass that disables the channel now, take no sample.

The header's ``band_fault`` bit of band ``b`` covers every round from the
previous epoch that was not skipped up to this epoch, both epoch rounds
included. An invalid sample in the round of an epoch that is not skipped is
therefore reported in the header of that epoch and again in the header of the
next epoch that is not skipped. The first epoch after a core reset covers every
round from round 0, and a dropped record's epoch counts as not skipped.

Registers
---------

Every register is 32 bits wide at a 4-byte aligned byte address. An access to
an address that no unit decodes returns DECERR. An illegal access (a write to a
read-only register, a read of a write-only register, an unaligned address, an
unused offset inside a unit's window or a unit that does not answer within 64
cycles) returns SLVERR and changes nothing. A 48-bit value is read low word
first, and reading the low word latches the high word.

===================  ==================  ================================================
Base                 Size                Contents
===================  ==================  ================================================
0x00000              4 KiB               Global registers and interrupt controller
0x01000              4 KiB               Time base
0x02000              256 B per band      Band interface of band b at 0x02000 + 0x100*b
0x03000              2 KiB per band      Mitigation of band B at 0x03000 and band C at 0x03800
                                         (DECERR in the small build)
0x04000              4 KiB               Ring DMA
0x05000              4 KiB               Dump manager
0x06000              4 KiB               Lock and C/N0
0x07000              4 KiB               Acquisition
0x08000              4 KiB               Channel manager
0x10000              256 B per channel   Shadow row of channel c at 0x10000 + 0x100*c
0x20000              512 B per channel   Loop engine, channel c at 0x20000 + 0x200*c
0x2F000              4 KiB               Loop engine global registers
0x40000              1 KiB per channel   Code RAM page of channel c at 0x40000 + 0x400*c
===================  ==================  ================================================

A write changes only the bytes that it strobes, in every register of every
unit, except where a register page says otherwise (COMMIT and the slews,
ACQ_CMD and CODE_MEM, SECCODE, the code RAM pages, SLACK_MIN and QUEUE_MAX).
A check that refuses a write uses the merged value.

The register tables of each unit follow.

.. include:: regs/host_if.rst
.. include:: regs/timebase.rst
.. include:: regs/band_if.rst
.. include:: regs/mitigation.rst
.. include:: regs/ring_dma.rst
.. include:: regs/dump_mgr.rst
.. include:: regs/lock_cn0.rst
.. include:: regs/acq.rst
.. include:: regs/chan_mgr.rst
.. include:: regs/loop_engine.rst

Shadow row
~~~~~~~~~~

Word ``k`` of a shadow row (offset ``4*k``) holds bits ``[32*k+31:32*k]`` of the
channel configuration record. Words 19 to 63 are reserved and read as 0.

=====================  ===========  ========================================================
Field                  Bits         Meaning
=====================  ===========  ========================================================
code.src               591          0 LFSR code, 1 memory code from the channel's code RAM page
lfsr[1].galois         590          Register B form, 0 Fibonacci, 1 Galois
lfsr[1].len_m1         589:585      Register B length minus one
lfsr[1].taps           584:560      Register B feedback taps
lfsr[1].out_mask       559:535      Register B output mask
lfsr[1].init0          534:510      Register B initial state, first segment
lfsr[1].init1          509:485      Register B initial state, second segment
lfsr[0].galois         484          Register A form
lfsr[0].len_m1         483:479      Register A length minus one
lfsr[0].taps           478:454      Register A feedback taps
lfsr[0].out_mask       453:429      Register A output mask
lfsr[0].init0          428:404      Register A initial state, first segment
lfsr[0].init1          403:379      Register A initial state, second segment
code.len_m1            378:365      Code length in chips minus one
code.seg_en            364          Second segment enabled
code.seg_chip          363:350      First chip of the second segment
code.sec_en            349          Secondary code enabled
code.sec_len_m1        348:342      Secondary code length minus one
code.sec_code          341:214      Secondary code, bit i is applied to period i
code.boc               213          BOC(1,1) shaping
tap_off[4] (VL)        212:203      Tap offset, signed, units of 1/256 chip
tap_off[3] (L)         202:193
tap_off[2] (P)         192:183
tap_off[1] (E)         182:173
tap_off[0] (VE)        172:163
band                   162:161      Band of the channel
disable_ch             160          The commit returns the channel to idle
load_freq              159          The commit loads both frequency words
loop_reset             158          The commit re-seeds the loops
carr_freq              157:126      Carrier frequency word
code_freq              125:94       Code frequency word
start_index            93:46        Start sample index
start_chip             45:32        Start chip
start_frac             31:0         Start chip fraction
=====================  ===========  ========================================================

Code RAM windows
~~~~~~~~~~~~~~~~

Each channel has a page of 8,192 chips in its lane's code RAM, at
``0x40000 + 0x400*c``. Word ``k`` (offset ``4*k``) holds chips ``32*k`` to
``32*k + 31``, chip ``32*k + i`` in bit ``i``, and a bit of 1 stands for the
chip value -1. Pages of channels at or above the build's channel count return
DECERR. The RAM is not reset, so a word holds unknown chips until it is
written.

A page is read and written only while its channel is idle.

==================================  =========================  =========================
Access                              Channel idle               Channel not idle
==================================  =========================  =========================
Write with all four byte strobes    Word written, OKAY         SLVERR, nothing changes
Write with some byte strobes        SLVERR, nothing changes    SLVERR, nothing changes
Read                                The word, OKAY             SLVERR, read data 0
==================================  =========================  =========================

Slot ``s = c mod 14`` owns its lane's code RAM in the core cycles of round slot
``(s + 7) mod 14``. The running channel's code is read in that cycle, and a host
access to the page is carried out in it, so host accesses never delay a code
read and never reach another channel's page. An access is decided in the first
such cycle after the first cycle of the unit request, on the channel state that
``CHAN_STATUS`` shows in that cycle, and answered in the cycle after that, so
2 to 15 core cycles after the unit request starts.

A channel leaves idle in the cycle after its lane takes a commit, and the lane
takes a commit for slot ``s`` only in the cycles of round slots
``(s + 12) mod 14`` and ``(s + 13) mod 14``, never in the slot's code RAM
cycle. An access decided before the commit is taken is carried out, and the
committed code reads what it wrote. An access decided after it returns SLVERR.
A channel that returns to idle accepts accesses decided from the first cycle in
which ``CHAN_STATUS`` shows it idle. The host interface serves one register
access at a time, so a code RAM access issued after a ``COMMIT`` write to the
same channel has been answered is refused.

Register access timing
~~~~~~~~~~~~~~~~~~~~~~

Every access is timed from its launch. Let ``t0`` be the cycle of the AR
handshake of a read, or of the later of the AW and W handshakes of a write. The
register slave launches the access in the first cycle ``L >= t0 + 1`` in which
it has no access in progress, and a read and a write that wait together
alternate as given in Configuration banks and commits. With the slave idle,
``L = t0 + 1``. A global register is read or written in cycle ``U = L + 1``,
and a unit request is presented from cycle ``U`` until the unit answers. A
unit that answers in cycle ``A`` has BVALID or RVALID high from cycle
``A + 1``. An unmapped, unaligned or strobe-free access is answered without a
unit, with its response from cycle ``U``.

The table gives, for every unit or register group, the first cycle in which a
write holds its new value and acts in the unit, the cycle in which a read
samples its register, and the first cycle of the response. A read returns the
register as it stands during that cycle, so a change made by the clock edge at
the end of the cycle is not returned. A refused access (SLVERR) follows the
row of its register. The timing is the same for every register of a row and
depends on no traffic other than the cycles named below.

=================================  ===============  ===============  ===============
Unit or register group             Write acts from  Read samples in  Response from
=================================  ===============  ===============  ===============
Global registers                   U + 1            U                U + 1
Time base                          U + 1            U                U + 2
Band interface                     U + 2            U + 1            U + 3
Mitigation                         U + 2            U + 1            U + 3
Ring DMA                           U + 3            U + 1            U + 4
Dump manager                       U + 2            U + 1            U + 3
Lock and C/N0                      U + 1            U                U + 2
Acquisition                        U + 1            U                U + 2
Loop engine, other registers       U + 1            U                U + 2
Loop engine, coefficients          W + 2            W                W + 3
Channel manager, status            \-               S                S + 2
Channel manager, shadow rows       S + 3            S                S + 4
Channel manager, COMMIT            T + 1            \-               T + 2
Channel manager, slews             G + 1            \-               G + 2
Channel manager, refused slews     \-               \-               S + 2
Code RAM pages                     C + 1            C                C + 2
=================================  ===============  ===============  ===============

A step that a unit chapter's pipeline table places in slot ``N`` is made in
that slot and takes effect from slot ``N + 1``. A write takes effect from its
"Write acts from" cycle, and a write and a step meet when they take effect in
the same cycle. A unit that reads a setting for a dump or a record in cycle
``T`` (its take, given below for each unit) uses a write that acts from ``T``
or earlier and not one that acts from ``T + 1`` or later.

The status group of the channel manager is CHANNELS, the five event counters
and CHAN_STATUS. The cycles other than ``U`` are these.

* ``S`` is ``U`` when the channel manager serves no acquisition handoff in
  cycle ``U``, and otherwise the cycle after the one in which it answers the
  handoff.
* ``T`` is the cycle in which the lane takes the commit or disable now, the
  first cycle ``T >= S + 3`` that Configuration banks and commits allows. A
  commit refused for its row has its response from ``S + 4``, and a COMMIT
  with a channel at or above the channel count from ``S + 2``.
* ``G`` is the cycle in which the update arbiter grants the slew record
  (Delivery of update records), never before ``S + 2``.
* ``W`` is the first cycle at or after ``U + 1`` whose round slot is even, so
  ``U + 1`` or ``U + 2``.
* ``C`` is the first cycle at or after ``U + 1`` in round slot
  ``(s + 7) mod 14``, for channel slot ``s`` (Code RAM windows).

Global registers. A source pulse in cycle ``U`` is not in the IRQ_PENDING
value read in ``U`` and is kept against a clearing write in ``U``. A write of
IRQ_PENDING, IRQ_SET or IRQ_ENABLE changes ``irq_o`` from cycle ``U + 2``.

Time base. A read of INDEX_LO returns the index of the round that contains
``U`` and latches INDEX_HI in ``U``, and a read of EVENT_LO removes its mark in
``U``. A CTRL write that sets EPOCH_EN or PPS_EN from clear makes the first
compare with EPOCH_FIRST or PPS_FIRST in the first slot 12 at or after
``U + 1``, against the index of the next round. For ``U`` in slots 0 to 11 of
round ``r``, round ``r + 1`` can therefore be the first epoch or 1PPS round,
and for ``U`` in slot 12 or 13, round ``r + 2``. A preset is timed under
Preset of the round index.

Band interface and mitigation. The request is registered in ``U`` and decoded
in ``U + 1``. A written AGC word reaches ``band_agc_o`` through the crossing
into the band domain, which has no fixed number of core cycles.

Ring DMA. A write is checked against the ring's state in ``U + 1`` and reaches
the ring in ``U + 2``. A prompt or acquisition record is taken by the ring DMA
in the cycle of its handshake and a measurement record in the cycle of its
epoch's decision, and it is admitted or dropped in that cycle (ring DMA
chapter, Record sources). A record taken by the ring DMA in ``U + 2`` or earlier
sees the old CTRL, RD or SIZE value. One taken from ``U + 3`` sees the new
CTRL. After an RD or SIZE write the ring takes no record in ``U + 3`` and
``U + 4``, and records taken from ``U + 5`` see the new value.

Dump manager. An INTCFG, SYNCCFG or SECCODE write applies to every dump that
the dump manager takes in cycle ``U + 1`` or later (Delivery of update
records, rule 2), and a dump taken in ``U`` or earlier uses the old value. The
unit reads INTCFG, SYNCCFG, SECCODE, PROMPT_EN and PROMPT_MASK for a dump
taken in cycle ``a`` in ``a + 1`` and in no other cycle, and a write acts
from ``U + 2``, so the dump taken in ``U + 1`` is the first to use it. A
SYNCCFG or SECCODE write restarts the synchronization of its channel at the
channel's first dump taken in ``U + 1`` or later. A counter counts an event
of cycle ``e`` from cycle ``e + 1``, and the dump manager's register page gives
``e`` for each counter. A CLEAR_STATS write makes the counters
read 0 in ``U + 2``, with every event up to cycle ``U + 1`` cleared and every
event from ``U + 2`` counted.

Lock and C/N0. A counter counts an event of cycle ``e`` from cycle ``e + 2``. A
CLEAR_STATS write makes the counters read 0 in ``U + 2``, with every event up
to cycle ``U`` cleared and every event from ``U + 1`` counted. For a dump
forwarded in cycle ``f`` (Delivery of update records, rule 3), the unit reads
WINDOW_LOG2 in ``f + 1`` when the dump is the first used dump of a window,
and CARR_THRESH and FREQ_THRESH in ``f + 12`` and CN0_THRESH and LOCK_COUNT
in ``f + 19`` when it completes a window (lock chapter, Pipeline).

Acquisition. A START or ABORT write acts in the engine in ``U + 1``, so
ACQ_STATUS.STATE changes from ``U + 2``, and a START copies the read-write
registers as they stand in ``U + 1``. A CODE_MEM word is written in ``U + 1``.

Loop engine. A dump reads CTRL, AID and NOM only in the cycle of its issue
(Delivery of update records, rule 4), so a dump issued in ``U + 1`` or later
reads the new values and one issued in ``U`` or earlier the old ones. The
coefficient set that the dump uses, ``SET`` or ``LONG_SET``, is chosen from
the CTRL read at issue. A coefficient write reads its set in ``W``, which the
host takes from the issue phase, and writes it in ``W + 1``. A dump issued in
cycle ``i`` reads its coefficients in ``i + 31`` and uses the new coefficient
when ``i + 31`` is ``W + 2`` or later. Issue cycles and ``W`` lie in even
round slots, so a dump issued in ``W - 28`` or later uses the new value and
one issued in ``W - 30`` or earlier the old one.

Channel manager. The five event counters count a lane event of cycle ``e``
from cycle ``e + 2``, and the channel manager's register page gives ``e`` for
each counter. An access to shadow words 19 to 63 is answered like the
status group, with its response from ``S + 2``. A shadow write is merged into the row as it stands in
``S`` and written in ``S + 2``, so a COMMIT launched after its response carries
it. A slew write builds a record whose ``apply_index`` is the round index of
cycle ``S`` plus 2 and whose generation is the one CHAN_STATUS shows in ``S``,
and offers it to the update arbiter from ``S + 2``. The record reaches the
lane in ``G + 1``. A refused slew access (a read of CODE_SLEW or CARR_SLEW,
or a write for a channel at or above the channel count) builds no record and
has its SLVERR response from ``S + 2``, like the status group.

Code RAM pages. A write is carried out in ``C`` and a read samples the word in
``C``, both decided on the channel state in ``C``.

Preset of the round index
~~~~~~~~~~~~~~~~~~~~~~~~~

A preset is allowed in every state of the block. It changes the round index
and nothing else, so every unit that compares an index with the round index
sees the jump.

A CTRL write with PRESET set arms a preset from ``U + 1``. When ``U`` lies in
slots 0 to 11 of round ``r``, the preset round ``P`` is ``r + 1``, and when it
lies in slot 12 or 13, ``P`` is ``r + 2``. Round ``P`` carries the PRESET value
held in slot 12 of round ``P - 1``, and the rounds after it count on from it.
CTRL.PRESET reads 1 up to slot 13 of round ``P - 1``. A second arming write
whose request reaches the time base in slot 13 of round ``P - 1`` arms a new
preset, so round ``P + 1`` also takes the PRESET value held in slot 12 of
round ``P``.

Let ``D`` be the PRESET value minus the index that round ``P`` would have had,
as a 48-bit two's complement number. Every round from ``P`` on carries an index
``D`` larger than without the preset, until the next preset. The preset is
forward for ``D > 0`` and backward for ``D < 0``. Every compare of two indices
in the lanes, the acquisition engine and the mitigation units takes their
48-bit two's complement difference.

==============================  ===============================================================
Item                            Effect
==============================  ===============================================================
Running channels                Pre-roll and tracking channels are unchanged: NCOs, code
                                epochs, dumps, integrations, synchronization, and commits,
                                which apply at code epochs. A lane reads the index only to
                                stamp dumps and to compare it with start and apply indices.
Dump index                      The index of the closing pass's round plus 1 (the current
                                index for a disable now). A dump closed in round ``P - 1``
                                therefore carries an index ``D`` less than that of round
                                ``P``, and so does its prompt record.
Round stamps                    INDEX_LO, event marks and the measurement header take the
                                round's own index, new from slot 0 of round ``P``.
Epochs and 1PPS                 Both schedules count rounds. The next epoch or 1PPS edge comes
                                EPOCH_PERIOD or PPS_PERIOD rounds after the previous one, and
                                EPOCH_COUNT counts on. A schedule still waiting for
                                EPOCH_FIRST or PPS_FIRST compares it with the new index from
                                slot 12 of round ``P - 1``, so round ``P`` can be the first. A
                                first index that the jump passes gives nothing until the index
                                wraps.
Armed channel                   Starts at its first pass in a round ``r`` with
                                ``r - start_index >= 0`` in the new numbering. A forward
                                preset past ``start_index`` starts it at its pass in round
                                ``P`` with ``late_start`` and ``commit_error``. A backward
                                preset starts it ``-D`` rounds later than without the preset.
Seen record                     A record in a lane that a pass before round ``P`` has seen
                                applies at the channel's first pass in a round ``r`` with
                                ``r - apply_index >= 0``. A forward preset past
                                ``apply_index`` applies it at the channel's pass in round
                                ``P``, not late. After a backward preset it waits ``-D``
                                rounds longer, unless a newer record of its group replaces it
                                first. A replaced record is not counted. Integration-control
                                fields then wait for their code epoch as usual.
Unseen record                   A dump or record on its way to a lane, or a record in a lane
                                that no pass before round ``P`` has seen, keeps the index or
                                apply index it was given before round ``P``. When the first
                                pass that sees it is in a round whose index is past its apply
                                index, it applies there with ``late_update`` and ``loop_late``.
                                Otherwise it waits like a seen record.
Slew sum                        A slew sum waiting in a lane keeps the apply index of its
                                first record, and every later slew of its kind for the
                                channel joins it, from the host or from the loop engine.
                                After a backward preset no slew of that kind applies to the
                                channel until the new index reaches that apply index, ``-D``
                                rounds later than without the preset.
Loop engine late check          A loop-engine record is counted late (ERROR.LATE,
                                LATE_COUNT, ``loop_late``) when, in the cycle the update
                                arbiter grants it, the round index less its dump index plus
                                240 is positive as a 48-bit two's complement number, so the
                                check holds across the wrap of the index. After a forward
                                preset this holds for every
                                record of a dump closed before round ``P`` whose grant comes
                                when the new index has passed that bound. SLACK_MIN takes the
                                difference modulo 2^16 and follows the jump.
Acquisition                     ACQ_START is compared with the new index. A capture that
                                started before round ``P`` keeps ACQ_CAP_INDEX and the
                                handoff's start index in the old numbering. The handoff
                                compares that start index with the new index, and a channel
                                it starts takes the code phase and carrier propagated for
                                sample ``start_index`` at the round whose new index is
                                ``start_index``, ``D`` samples before that sample.
Mitigation swap                 SWAP_INDEX is compared with the new index. A forward preset
                                past it swaps at the next decision with STATUS.LATE set, and
                                a backward one delays the swap by ``-D`` rounds.
Band START_INDEX and SLIP       SLIP is not changed. A START_INDEX that a band took from the
                                index of a round before ``P`` is not moved, so from round
                                ``P`` on the ``k``-th band clock edge after that band's first
                                sample is carried by the round whose index is ``D`` larger
                                than the one given in Time base and rounds.
==============================  ===============================================================

A host slew or commit written after round ``P`` takes the new index like any
other. To keep a running channel's slews flowing, a backward preset must be
made only while no slew waits for any running channel.

Ring records
------------

Each ring is a circular buffer of 64-bit words in system memory. Word ``k`` of
a record is bits ``[64*k+63:64*k]`` of its record structure and is written at
byte offset ``8*k`` from the record's start (little-endian).

Measurement record
~~~~~~~~~~~~~~~~~~

Two header words, then one five-word entry per channel in channel order.

===========  ======  =========  ================================================
Field        Word    Bits       Meaning
===========  ======  =========  ================================================
index        0       47:0       Sample index of the measurement epoch
rtype        0       63:56      0x01
skipped      1       15:0       Epochs skipped while the previous record was read, since the
                                last admitted record (records dropped at a full, disabled or
                                stopped ring count in that ring's DROPS instead)
band_fault   1       23:16      Bit b set when band b delivered an invalid sample in a round
                                from the previous epoch that was not skipped to this one, both
                                included (see Measurement entries)
channels     1       31:24      Number of entries
epoch_count  1       63:32      Number of the epoch, counting from 0
===========  ======  =========  ================================================

=============  ======  =========  ================================================
Entry field    Word    Bits       Meaning
=============  ======  =========  ================================================
carr_frac      0       31:0       Carrier phase fraction
carr_cycles    0       63:32      Carrier cycle count
chip_frac      1       31:0       Code phase fraction of a chip
period_count   1       63:32      Code period count
code_freq      2       31:0       Code frequency word
carr_freq      2       63:32      Carrier frequency word
blanked        3       31:0       Blanked samples since the last latched epoch
cn0            3       47:32      C/N0 in dB-Hz, unsigned 8.8 fixed point
chip           3       61:48      Chip index
chan           4       6:0        Channel number
state          4       35:34      Channel state
lock           4       39:36      Lock flags: carr_lock, freq_lock, code_lock, sync (bit 39)
flags          4       47:40      late_start (47), slew_active, band_fault, late_update, discarded (43)
slew_count     4       55:48      Slews applied, modulo 256
gen            4       63:56      Generation
=============  ======  =========  ================================================

Prompt record
~~~~~~~~~~~~~

=============  ======  =========  ================================================
Field          Word    Bits       Meaning
=============  ======  =========  ================================================
index          0       47:0       Dump index
gen            0       55:48      Generation
rtype          0       63:56      0x02
samples        1       19:0       Samples in the dump
flags          1       52:48      reseed (52), slew, first, invalid, truncated (48)
chan           1       62:56      Channel
p_q            2       31:0       Prompt quadrature sum
p_i            2       63:32      Prompt in-phase sum
period_count   3       63:32      Period count
=============  ======  =========  ================================================

Acquisition record
~~~~~~~~~~~~~~~~~~

One record per search that was not aborted, five words (40 bytes). The
arithmetic behind the fields is given in the acquisition chapter.

===========  ======  =========  ==========================================================
Field        Word    Bits       Meaning
===========  ======  =========  ==========================================================
index        0       47:0       Sample index of snapshot sample 0 (the capture's first round)
flags        0       55:48      detected (48), invalid, late_start, blanked, windowed,
                                handoff_en, narrow (54); bit 55 is 0
rtype        0       63:56      0x03
peak_mag     1       31:0       Largest accumulated cell
peak_hyp     1       47:32      Its hypothesis, the snapshot sample of the code epoch
peak_bin     1       54:48      Its Doppler bin, signed, in 250 Hz steps
ho_chan      1       63:57      ACQ_HANDOFF_CHAN of the search
second_mag   2       31:0       Largest cell more than one chip from the peak
cell_count   2       55:32      Cells in the mean
ho_result    2       58:56      Handoff result (table below)
noncoh_m1    2       63:59      NONCOH_M1 of the search
cell_sum     3       47:0       Sum of all cells
second_hyp   3       63:48      Hypothesis of ``second_mag``
second_bin   4       6:0        Doppler bin of ``second_mag``, signed, in 250 Hz steps
===========  ======  =========  ==========================================================

The flags are ``detected`` (the detection rule held), ``invalid`` (an invalid
round sample was captured), ``late_start`` (the capture began after its start
index), ``blanked`` (a blanked round sample was captured), ``windowed``,
``handoff_en`` (HANDOFF of the search) and ``narrow`` (1-bit snapshot
storage). Bits 56 and 55 of word 1 and bits 63 to 7 of word 4 are 0.

==========  ========  ===========================================================
ho_result   Name      Meaning
==========  ========  ===========================================================
0           none      No handoff was tried: HANDOFF clear, no detection, or an
                      invalid capture
1           started   The channel was idle with no commit pending and has been
                      armed to start
2           busy      The channel was not idle or had a commit pending, nothing
                      changed
3           refused   The row would be refused as a COMMIT is (see Configuration
                      banks and commits), nothing changed
4           late      The start index was less than 8 rounds ahead, nothing was
                      sent
==========  ========  ===========================================================

Interrupts
----------

Every source sets its pending bit in ``IRQ_PENDING`` with a one-cycle pulse.
``irq_o[g]`` is high while any pending and enabled source of group ``g`` is set.

=====  ===============  ======  =====================================================
Bit    Source           Group   Event
=====  ===============  ======  =====================================================
0      meas_written     0       A measurement record was written (all beats OKAY)
1      meas_skipped     0       A measurement epoch was skipped
2      prompt_written   1       A prompt record was written
3      prompt_dropped   1       A prompt record was dropped because its FIFO was full
4      acq_done         2       The ring DMA took an acquisition record
5      ring_error       3       A ring stopped on an AXI error response
6      band_fault       3       A band delivered substitute samples
7      loop_late        3       An update applied after its apply index
8      dump_overflow    3       A lane dump buffer overflowed
9      commit_error     3       A channel started late
10     pps              4       The 1PPS output rose
11     event_mark       4       An event mark was timestamped
12     lock_change      4       A lock flag of a channel changed
13     event_overflow   4       An event mark was lost because its FIFO was full
14     acq_handoff      2       A handoff was busy, refused or late
15     agc_lockout      4       An AGC window of a band locked out (more samples
                                flagged as pulse than its LOCKOUT limit)
=====  ===============  ======  =====================================================

Requests that meet
------------------

=============================================================  ==============================================================
Case                                                           Outcome
=============================================================  ==============================================================
A commit arms a channel on the same sample as its code epoch   The commit applies at that epoch when the lane took it before
                                                               the head cycle of the pass that ends the code period, and at
                                                               the next epoch otherwise (see Configuration banks and
                                                               commits for the cycle of the take). It never applies half.
A commit and a neighbour's dump on the same sample             Independent. The neighbour's dump is unaffected.
A replacing commit before the first applies                    The first never applies. The generation increments once.
A commit and a loop update on the same sample                  The update applies first (step 4), then the commit at the
                                                               epoch. Updates older than a frequency-loading commit are
                                                               discarded.
Disable now while a commit is armed                            The commit is dropped and the channel becomes idle.
A measurement epoch while the previous record is being read    The epoch is skipped for every channel and counted.
Ring full                                                      The record is dropped and counted, nothing is overwritten.
AXI error response on a ring                                   That ring stops, the others go on.
Two update records of one group for one channel                The newer replaces the older. Two slews of one kind add up.
A host register write and a hardware update of one field       Stated in each unit's register table.
A code RAM access and a commit or disable of its channel       Decided on the channel state in the slot's code RAM cycle
                                                               (see Code RAM windows). The two never fall in one cycle.
A handoff and a host COMMIT to the same channel                Served in turn. A COMMIT served first leaves a commit pending,
                                                               so the handoff is answered busy. A handoff served first arms
                                                               the channel, and the COMMIT replaces it as a second commit
                                                               does, so the handoff's start never applies although its
                                                               record says started.
A handoff and a shadow write to the same channel               Served in turn. A write served first is part of the row the
                                                               handoff sends. A write served later belongs to the next
                                                               commit. The handoff never writes the shadow row.
A disable now, then a handoff or COMMIT of the same channel    The second is taken after the pass that carries out the
                                                               disable now and is never dropped by it. A handoff is busy or
                                                               starts the channel by the status at its check (see
                                                               Configuration banks and commits).
A START or a CODE_MEM write while a search runs                SLVERR, nothing changes.
=============================================================  ==============================================================
