Band interface
==============

``csh_band_if`` moves one band's samples from its sample clock into the core
clock and hands exactly one requantized sample to every round. One instance
serves each band. The band domain holds only the FIFO write side, a sequence
counter and the AGC output register, and everything else runs on the core
clock.

The unit is built from these modules.

===============  ======================================================================
Module           Contents
===============  ======================================================================
csh_band_if      Write side, read side, START_INDEX, requantization, padding, fault counters
csh_band_stats   Power statistics over a window of valid samples
csh_band_agc     AGC statistic window, lockout decision, floor seed and integrator
csh_band_regs    Register decode, host registers, read data and the AGC crossing
csh_band_if_pkg  Register widths, sample types, AGC settings, magnitude and envelope
===============  ======================================================================

Ports
-----

=============  =====  ==========  =======================================================
Port           Dir    Type        Description
=============  =====  ==========  =======================================================
clk_i          in     logic       Core clock
rst_ni         in     logic       Core reset, active low, released synchronously
band_clk_i     in     logic       Sample clock of the band
band_rst_ni    in     logic       Reset of the band domain, active low, asynchronous
band_valid_i   in     logic       A sample is present on this band clock edge
band_i_i       in     8 bits      In-phase sample, two's complement
band_q_i       in     8 bits      Quadrature sample, two's complement
band_agc_o     out    6 bits      AGC word, band domain
round_i        in     round_t     Round broadcast of the time base
reg_req_i      in     reg_req_t   Register request, window ``0x02000 + 0x100*BandIndex``
reg_rsp_o      out    reg_rsp_t   Register response
mit_sample_o   out    sample8_t   8-bit sample popped in this round, slots 1 to 0
requant_o      out    24 bits     REQUANT thresholds, for the band's mitigation unit
mit_agc_i      in     agc_sam..   Delayed sample and pulse flag from mitigation
seed_valid_o   out    logic       Floor seed of a lockout window, slot 6
seed_o         out    16 bits     Floor seed
sample_o       out    sample3_t   Sample of the current round (band A only, else 0)
fault_o        out    logic       One-cycle pulse per fault event
lockout_o      out    logic       One-cycle pulse per lockout window
=============  =====  ==========  =======================================================

The parameter ``BandIndex`` only appears in STATUS. With ``HasMitigation``
set (bands B and C) the unit hands its popped sample to ``csh_mitigation``,
takes the AGC statistic from it, and drives ``sample_o`` with 0. Without it
(band A) the unit requantizes and pads its own sample and its AGC statistic
takes the popped samples, none of them flagged.

Write side
----------

Every band clock edge advances a 48-bit sequence tag, whether ``band_valid_i``
is high or not. A valid sample is written into a 16-entry ``csh_async_fifo``
together with the tag of its edge. The write side counts the entries it holds
as the entries written less the pops it has seen, and drops a valid sample
while that count is 16. The next entry that is stored carries the FIFO's gap
flag and a count of the dropped samples that saturates at 15.

The read pointer reaches the write side through three flops, so the write side
sees a pop from the third band clock edge after the core clock edge that made
it, and the sample of the fourth band clock edge is the first that can use the
freed entry. With one pop a round near the nominal clock ratio, the last two
or three pops are unseen, and drops begin when the FIFO holds 13 or 14 entries,
which the read side counts as 14 or 15 with the head register (Read side).

The tag numbers the band's samples, so the read side can tell where every entry
belongs. A missing sample (``band_valid_i`` low for an edge) shows as a tag
that skips one value, and a run of dropped samples as a tag that skips the
length of the run. The gap flag only tells a drop from a missing sample. The
read side places entries by the low 16 bits of the tag, which is without
ambiguity while the band is less than 32,768 samples ahead of or behind its
rounds. A band that runs further off is recentred, and only the shift of a
recentring uses the whole tag.

Read side
---------

The write pointer reaches the read side through three flops, so the read side
sees an entry from the third core clock edge after the band clock edge that
wrote it.

The read side keeps the oldest entry it sees in a head register and reads the
entry behind it at the FIFO's port. In this chapter ``R`` is the entry in the
head register and ``F`` is the first entry that the FIFO shows, which is the
head when the register is empty and the entry behind the head when it is not.
In every cycle in which the register is empty or gives up ``R``, ``F`` moves
into the register, unless that cycle delivers ``F``. An entry leaves the FIFO
when it moves into the register or is delivered from the FIFO, and these are
the pops that the write side sees. The read side therefore sees at most 17
entries, ``R`` and the FIFO's level, and the Wait threshold, the top condition
and STATUS.LEVEL all use this count. In every cycle in which the FIFO's read
side is in reset the register counts as empty and is emptied.

The read side holds an expected tag of 48 bits, the tag of the sample that
belongs to the next round start. The expected tag changes at the end of every round start
cycle, so a round start compares with the tag of its own round and slots 1 to
13 compare with the tag of the next round. It advances by one, except at a
round start that delivers an entry in Wait, which sets it to the delivered tag
plus one. An entry is behind when the low 16 bits of its tag less those of the
expected tag are negative in 16 bits, equal when the difference is zero and
ahead when it is positive.

In Run, ``R`` is discarded in every cycle in which it is behind, round starts
included. An entry that moves into the register in cycle ``c`` is thus
discarded in cycle ``c + 1`` if it is behind, and late entries leave at one a
cycle. Nothing is delivered outside a round start.

At a round start in Run the read side looks at ``R`` and ``F`` only, and
``F`` only when the register is empty or ``R`` is behind.

=================================================  ==========================================================
Entries at the round start                         Action
=================================================  ==========================================================
``R`` equal                                        ``R`` is delivered as a valid sample, and ``F`` moves
                                                   into the register
Register empty or ``R`` behind, and ``F`` equal    ``F`` is delivered as a valid sample from the FIFO, and
                                                   ``R`` is discarded, so the register is empty in the next
                                                   cycle
Any other                                          The round gets a substitute. ``R`` is discarded if it is
                                                   behind, and ``F`` moves into the register if the
                                                   register is empty or ``R`` leaves
=================================================  ==========================================================

A round that recentres gets a substitute even when ``R`` or ``F`` is equal,
and its entries are handled as in the last row. A substitute sample is invalid
and zero.

The first entry of a round is ``R`` when the register holds an entry that is
not behind, and otherwise ``F`` when the FIFO shows one that is not behind. A
round without a first entry holds nothing for the round, which is the underflow
cause of Faults and the bottom condition of Recentring. A first entry that is
not delivered is ahead, and the cause is then an overflow when it carries the
gap flag and a missing sample when it does not. Only the delivery uses the
equality with the expected tag, and the cause and the bottom condition use the
full compare of ``F``.

The interface specification requires every band clock period to be longer than
a core clock period (Ports). The read side then sees at most one
new entry a cycle, so a late entry has left by the cycle after the one in which
it was first seen, and at a round start at most one entry that is behind stands
before the entry of the round, always as ``R``. Every sample that the read
side sees by the round start of its own round is then delivered in that round,
whatever the phase of the band clock, and the first entry is the oldest entry
seen that is not behind. A band clock with two edges in one core clock period
is outside that requirement. It can leave two late entries ahead of the entry
of a round, which then rides its round as a substitute, because the read side
looks no further than ``F``. A front end at the nominal 40.92 MHz would need a
period error of more than 12 core cycles (about 21 ns) for that.

The ``k``-th band clock edge after the edge of the first sample of a start is
therefore carried by round ``START_INDEX + k``. A missing or dropped sample,
and a sample that reached the FIFO after its round, rides its own round as a
substitute, and every later sample keeps its round. This holds as long as the
FIFO can hold the band's lead or lag, and only a recentring (below) moves the
band against the time base.

In the state Wait the band delivers substitutes and no tag is compared. At a
round start at which the register holds an entry and the read side sees at
least 8 entries, it delivers ``R``, makes its tag the expected tag of that round
and goes to Run, and ``F`` moves into the register. In the other cycles of a
round it discards ``R`` in every cycle in which it sees more than 8 entries. A
core reset and a band reset both leave the read side in Wait. A round start
that takes a reset fault (Faults) delivers and discards nothing, ends a discard
for a recentring and goes to Wait, in either state.

The entry delivered at the start of round ``r``, its pop round, is presented to
the correlators for the whole of round ``r + 34`` on every band
(``BAND_LATENCY``). Band A requantizes it in round ``r`` and delays the result
through 33 more rounds, and bands B and C take 34 rounds through mitigation.
``sample_o`` is registered and changes only into the cycle in which
``round_i.start`` is high. ``fault_o`` is delayed with the samples, so it
pulses in the first cycle of the round that presents the first substitute of an
event, and START_INDEX is the round that presents the first sample (the pop
round plus 34).

Recentring
----------

The FIFO normally sits at about 8 entries at a round start. A band that runs
ahead of the core by more than the FIFO can absorb keeps the FIFO near the top,
and a band that runs behind keeps it at the bottom. The read side keeps a count
for each of the two conditions below. At every round start in Run a count is
incremented when its condition holds and cleared when it does not, and both
can hold at one round start. Both counts are cleared at every round start in
Wait, at a round start that recentres or takes a reset fault, and by a core
reset.

=========  ==================================================================
Condition  At the round start
=========  ==================================================================
Top        The read side sees 12 or more entries
Bottom     The read side holds nothing for the round (Read side)
=========  ==================================================================

The top lies below the level at which the write side starts to drop.

The band is recentred at a round start in Run at which a condition holds and
its count is already ``RECENTRE.LIMIT`` or more, that is when the condition has
held at more than LIMIT consecutive round starts (64 with the reset value of
63). A LIMIT written below a running count therefore recentres at the next
round start that meets the condition. A RECENTRE write whose request arrives by
slot 12 of a round applies from the next round start, and one that arrives in
slot 13 from the round start after.

The recentring round gets a substitute, even when an entry carries the expected
tag, and the read side goes to Wait, discards every entry it holds, and then
waits as after a reset until it sees 8 entries at a round start. The entries of
the recentring round start are handled as in the last row of the table in Read
side. From the cycle after it on, ``R`` is discarded in every cycle, round
starts included, and ``F`` moves into the register, so the entries held and
those written meanwhile leave at one a cycle. The discard ends in the first
cycle in which the read side sees no entry, and nothing is delivered before.
Outside round starts, Wait then discards one entry a cycle while it sees more
than 8. Emptying the FIFO first also removes the gap left by samples dropped
while the band waited at the top. The write side sees the pops of these entries
late, as it sees every pop, so it can still drop samples just after the
discard, which adds them to DROP_COUNT. The expected tag keeps advancing during
the wait.

The sample that ends the wait carries tag ``h`` where the old alignment
expected tag ``e`` at that round start. The shift ``h - e`` (48-bit two's
complement, positive when the band had run ahead) is exact while the band is
less than 2^47 samples off. It is subtracted from ``START_INDEX`` modulo 2^48
and added to SLIP, which saturates at -32,768 and +32,767. A sum that saturates
sets SLIP.SATURATED, which only a core reset clears, so software knows that
the 16-bit SLIP no longer holds the sum of the shifts and takes the band's
position from ``START_INDEX``. The rule for ``START_INDEX + k`` then holds again with ``k``
still counted from the first sample of the start. A recentring is counted as a
fault of its own.

Every edge count in this chapter holds in simulation, where no synchronizer
flop goes metastable, and assumes that no band clock edge falls at the same
instant as a core clock edge. On silicon a band clock edge close to a core clock
edge can be seen one core clock edge later, and a pop close to a band clock
edge one band clock edge later. An entry can then miss a round start by one
cycle, which can move a recentring or the end of its wait by a round and its
shift by one sample. Software must take the shift from SLIP and START_INDEX and
must not rely on the exact round of a recentring.

Faults
------

A fault is counted once per event, in FAULT_COUNT and in the field of its
cause, and ``fault_o`` pulses in the first cycle of the round that presents the
first substitute of the event. A run of substitutes in Run is one event,
whatever happens during it, and its cause is decided by its first round. A
recentring and a band reset are always events of their own, also in the middle
of a run. The substitutes of Wait belong to the event that led to Wait.

==========  ====================================================================
Cause       First round of the event
==========  ====================================================================
reset       The FIFO went into reset since the previous round start
recentre    A top or bottom condition passed the limit
underflow   Run, and the read side holds nothing for the round (Read side)
overflow    Run, and the first entry of the round is ahead and carries the gap
            flag
missing     Run, and the first entry of the round is ahead without the gap flag
==========  ====================================================================

The causes are tested in this order, so an event has one cause. A band that
misses samples for a long time empties the FIFO, which is an underflow and, once
the limit passes, a recentring with a shift of 0 when the band comes back on
time.

An overflow is counted when the entry stored after the dropped samples is read
at a round start, not when the write side drops them. Its drop count is added
to DROP_COUNT when that entry leaves the FIFO, which need not be in the cycle of
that round start.

The registers follow the pop rounds, 34 rounds ahead of the rounds that present
the samples and pulse ``fault_o``. The table gives the cycle from which each
register holds its new value. A register read returns the value of the cycle
after its request arrives (Pipeline), so a read that arrives one cycle earlier
already sees it. A read taken in the cycle before the one given misses the
change.

==========================  ===============================================  ================
Register                    Changes in                                       New value from
==========================  ===============================================  ================
FAULT_COUNT, FAULT_CAUSE    The pop round whose start decided the event      Slot 2
RECENTRES                   The recentring round                             Slot 2
SLIP, SLIP.SATURATED        The round whose start ends the wait              Slot 2
START_INDEX, recentring     The round whose start ends the wait              Slot 4
START_INDEX, start          The round after the one whose start ends the     Slot 2
                            wait
STATUS.RUNNING              The round whose start changes the state          Slot 1
DROP_COUNT                  The cycle ``c`` in which the entry with the      Cycle ``c + 2``
                            gap flag leaves the FIFO, in any slot
STAT_SEQ                    The round whose sample completes the window      Slot 4
LOCKOUTS                    The round that closes a lockout window           Slot 7
                            (``lockout_o`` in slot 6)
==========================  ===============================================  ================

Between a recentring and the end of its wait, RECENTRES has already counted it
while SLIP and START_INDEX still hold the old alignment.

The band interface testbench measured these cases at the nominal clock ratio
(``make test-band_if``). In each case the testbench ties every valid sample to
its band clock edge and checks that the band moved only where a recentring was
counted, by exactly SLIP.

===================================================  ================  ===================  =========
Event                                                Invalid rounds    Faults               Shift
===================================================  ================  ===================  =========
One missing sample                                   1                 missing              0
Drop of 1, 15, 16, 17 or 32 samples                  1 per drop        overflow             0
Band clock stopped for 14 rounds, then run at        16                underflow            0
twice the rate until it has caught up
Band clock stopped for 45 rounds                     71                underflow, recentre  -47
Band clock 5000 ppm fast for 3,200 rounds            9 per recentring  4 recentres          +4 each
Band clock 5000 ppm slow, ``LIMIT`` 20               28                underflow, recentre  -8
Reads held for 20,000 band clocks, twice             57 each           overflow, recentre   +19,998,
                                                                                            +19,999
Band clock stopped for 20,000 rounds                 20,000            underflow, recentre  -20,000
Band clock stopped for 32,765, 32,768 and 40,000     as long           underflow, recentre  as long
rounds
Reads held for 36,000 band clocks                    71                underflow, recentre  +35,999
Band reset of 5 band clocks                          19                reset                none
Core reset                                           14 from the       none                 none
                                                     release
===================================================  ================  ===================  =========

The two long holds of the reads took SLIP to +32,767 and set SATURATED, and
the long stop then brought it to +12,767. Stops of 32,765, 32,768 and 40,000
rounds and a hold of the reads for 36,000 band clocks then moved the band by
exactly those amounts (-32,765, -32,768, -40,000 and +35,999 samples), seen
in START_INDEX, while SLIP saturated at -32,768 and then read 3,231. The
testbench also checks that the FIFO's read side and the AGC output change only
at edges of their own clocks through both resets, and that ``band_agc_o``
holds through a core reset. With the band clock 100 ppm
fast or slow for 25,000 rounds no fault was seen.

The testbench carries a model of the write side and of the rules in Read side
and Recentring, stepped once a core cycle from the band clock edges. It
compares the count of entries seen in every cycle, and the sample and cause of
every round start, with the model, except from the assertion of the band reset
to the end of the round that takes its reset fault. The model starts again
after that round. After a core reset it places band clock edges in chosen
slots, so that a late entry is seen in any slot from 6 to 13 with the entry of
the round seen after it in any later slot up to slot 1, and a missing sample is
followed by an entry that is first seen in any slot from 9 to 2. It then runs
the band clock at periods from 1.05 to 35.5 core cycles per sample (1.05 and
1.1 at the edge of the requirement on the band clock period), each from a
random phase after a stop, with missing samples, and checks every presented
sample, the fault counters, SLIP and DROP_COUNT against the model. In these
runs no sample that was seen by the round start of its round was lost, and no
cause differed from the one that the entries seen at the round start give.

The testbench also checks the edge on which the other side closes for one band
reset and one core reset, and the edge from which the read side opens and the
first sample stored after those resets and after the first core reset of the
test, as the table in Resets gives them. It reads FAULT_COUNT, the underflow,
overflow and missing fields of FAULT_CAUSE, RECENTRES, DROP_COUNT, STAT_SEQ and
LOCKOUTS at events of theirs, once in the last cycle before the change that the
register table gives and once in its first cycle, against the model's events
or the window rules. Band A never flags a sample, so for LOCKOUTS the testbench
forces the AGC samples flagged, with windows of 4 samples and LOCKOUT 0. The
reset field of FAULT_CAUSE is only read long after its event. Four REQUANT
writes act in slot 1 or slot 2, and every presented sample around them is
compared with the thresholds that the Requantizer rule gives its entry.

Resets
------

A band reset clears the FIFO's write side, the tag counter and the AGC output
(0x20) at once. A core reset clears the FIFO's read side and every core
register at once. Each reset reaches the other domain only through the reset
handshakes of ``csh_async_fifo`` and ``csh_handshake_sync``, which assert it
there on that domain's own clock. No core flop therefore sees ``rd_empty``,
``rd_level``, the head entry or ``rd_in_reset`` change between core clock
edges when the band is reset, and no band flop sees the AGC handshake change
between band clock edges when the core is reset.

Each side of the FIFO leaves its reset through a handshake. A side in reset
raises a request. The other side closes on its second clock edge after the
assertion, and flushes itself and answers on its third. The request ends on
the fifth clock edge of its own side after the release, or on the third clock
edge of its own side after the answer if that is later. Both sides then open
as the table gives, with the edge on which the request ends called ``R``.
Edges are counted from the first edge after the event, and the table holds for
a reset of one side while the other side runs.

=========================  ==============================================  ==============================================
Step                       Band reset                                      Core reset
=========================  ==============================================  ==============================================
Other side closed          From the second core clock edge after the       From the second band clock edge after the
                           assertion                                       assertion
Answer                     Third core clock edge after the assertion       Third band clock edge after the assertion
Request ends (``R``)       Fifth band clock edge after the release, or     Fifth core clock edge after the release, or
                           third band clock edge after the answer          third core clock edge after the answer
Read side open             From the third core clock edge after ``R``      From the second core clock edge after the
                                                                           third band clock edge after ``R``
First sample stored        Third band clock edge after the core clock      Fourth band clock edge after ``R``
                           edge that opens the read side
=========================  ==============================================  ==============================================

At the nominal clock ratio a band reset of a few band clocks thus stores its
first sample on the eighth band clock edge after the release. The samples that
the write side stores on the first two band clock edges of a core reset are
flushed with the rest and never reach the read side.

The read side sees the band reset as a fault of cause reset, once per
assertion, at the first round start from the core clock edge that closes its
side, that is in the first round start cycle that begins on that edge or
later, and goes to Wait. A FIFO that is already in reset when the core leaves
reset is not counted. After either reset the read side delivers again at the
first round start at which the head register holds an entry and it sees at
least 8 entries (Read side).

Each count assumes that no synchronizer flop goes metastable and that no edge
of one clock falls at the same instant as an edge of the other. Every first
flop that does go metastable can add one edge of its clock.

Requantizer
-----------

The requantizer maps each 8-bit component ``x`` to a 3-bit code ``{s, m}``.
``s`` is the sign bit of ``x``, and ``m`` counts the thresholds T1, T2 and T3
of REQUANT that are at or below ``|x|`` (``|-128|`` is 128). The code stands
for ``(s ? -1 : 1) * (2*m + 1)``. The thresholds should be ascending, but the
rule holds for any values. The ``blanked`` flag of ``sample_o`` is always 0.
Band A requantizes in slot 1, so a REQUANT write that acts by slot 1 of a round
applies to the entry popped at that round's start, and a later one to the entry
of the next round. Bands B and C use the same REQUANT thresholds in their
mitigation unit, where they apply to the output selected in the next slot 12
(see the mitigation chapter).

Power statistics
----------------

The statistics run on the 8-bit values of the valid samples only. Over a
window of ``STAT_WINDOW + 1`` valid samples the unit sums ``|I| + |Q|``,
``I^2 + Q^2`` and the number of full-scale samples, and at the end of the
window it copies the three sums into a second set of registers and increments
STAT_SEQ. A read of STAT_SEQ captures that set for the following reads, so the
three sums read by software always belong to one window. The mean magnitude
and mean power are the sums divided by the window length in software.

The sample popped at the start of a round is added in slot 3 of that round. A
STAT_WINDOW write whose request arrives in slots 0 to 1 of a round makes that
round's sample the first of the new window, and a later one makes it the
sample of the next round, because the register takes the write a cycle after
the request.

AGC
---

The AGC word is carried to ``band_agc_o`` through ``csh_handshake_sync``. A
higher word asks the front end for more gain. A change of the word, a band
reset and the end of a core reset each send the current word again, so
``band_agc_o`` returns to the current word a few band clocks after either
reset. During a core reset ``band_agc_o`` keeps its value. The one exception is
a word that the handshake took just before the core reset, which is either
delivered whole within three band clocks of the assertion or lost. A word that
changes while the handshake is busy is sent when it is free, so only the
latest word is delivered.

The AGC statistic takes one sample a round in slot 3: the popped sample on
band A, and on bands B and C the delayed sample with its ``pulse`` flag from
mitigation (the sample popped 32 rounds earlier). Only valid samples count.
With ``W = AGC_CTRL.WINDOW``, a window closes on its ``2^W``-th valid sample,
and over it the unit sums the envelopes ``e = |I| + |Q|`` of all samples
(``S_all``), the envelopes and the count of the samples not flagged
(``S_in``, ``N_in``), and the count of the flagged samples (``N_p``). At the
end of the window:

1. The window locks out when ``N_p > LOCKOUT.LIMIT``. It is then counted in
   LOCKOUTS, ``lockout_o`` pulses, and the floor seed ``(S_all << 7) >> W``
   goes to the mitigation unit in slot 6 of that round.
2. ``S, N`` are ``S_all, 2^W`` for a lockout window and ``S_in, N_in``
   otherwise.
3. ``E = (TARGET * N - S) >>> W`` (arithmetic shift, rounding toward minus
   infinity), so ``E`` is the error of the mean weighted by the share of
   samples taken.
4. In loop mode (``AGC_CTRL.LOOP``) the 18-bit integrator becomes
   ``clamp(ACC + E * GAIN, 0, 2^18 - 1)`` and the word is ``ACC[17:12]``.
   In host mode the integrator and the word hold.

The integrator is written at the end of slot 9, so the new word is in place
from slot 10 of the round that closed the window. A write to AGC sets the word
and the integrator to ``word * 2^12`` in both modes. A write that acts in slot
10 of that round wins over the update, and one that acts earlier in the round
has the update's step added to the written integrator. A write to AGC_CTRL,
AGC_TARGET or LOCKOUT restarts the window and clears its sums. Such a write
that acts by slot 4 of the round whose sample would complete the window
restarts it before that sample joins. One that acts in slot 5 meets the window
end and wins, so that window makes no update and its last sample joins no
window. One that acts in slots 6 to 9 of that round comes after the window has
closed: the update is still made at the end of slot 9, with the LOOP, WINDOW,
TARGET, GAIN and LIMIT in force when its window closed, and the next window
starts empty with the next valid sample under the written settings. Every
update uses the settings in force when its window closed. Band A never locks
out.

A band reset makes the band deliver invalid samples, which the window does not
count, so the loop holds until the band runs again. An update in progress
completes, and the word it produces is sent once the band side is out of
reset. A core reset returns the integrator to 0x20000, the word to 0x20 and the
window to empty, and the word 0x20 is sent after the release.

Pipeline
--------

=====  ===========================================================
Slot   Step
=====  ===========================================================
0      Fault decision and pop, entry captured
1      Requantization, magnitudes, squares, full-scale flags, fault counters,
       SLIP
2      Power ``I^2 + Q^2``, START_INDEX parts summed for a recentring
3      Window sums, AGC sample taken, START_INDEX moved by a recentring
4      AGC window sums, window end, lockout decision
5, 6   Target times count in four parts of the count, floor seed (slot 6)
7..9   AGC error (the parts summed in a low and a high half in slot 7, the
       carry and the shift in slot 8), step and integrator
13     Padding and fault delay advance, ``sample_o`` and ``fault_o`` loaded
=====  ===========================================================

A register request is registered before it is decoded, so a write takes effect
and a read is taken in the cycle after the request arrives, and the response
follows a cycle later. The register holds a written value from the second cycle
after the request arrives, and this chapter says that the write acts in that
cycle.

Late entries in Run are discarded in any slot, surplus entries in Wait in any
slot but 0, and the FIFO is emptied for a recentring in any slot.

Timing
------

``make synth SYN_TOPS=csh_band_if`` synthesizes ``csh_band_if`` on its own at
the ASAP7 slow corner against the core clock (1.746 ns), with the unit's inputs
and outputs given a fifth of the period. The netlist slack is the worst over
every data endpoint without wires, and the estimate is the synthesis tool's own
estimate of the laid-out path.

==============  =============  ========  ======  =========  ========
Top             Netlist slack  Estimate  Cells   Registers  Area um2
==============  =============  ========  ======  =========  ========
csh_band_if     174.9 ps       177 ps    11,875  2,993      1,892.2
==============  =============  ========  ======  =========  ========

The 48-bit tag adds 32 bits to each of the 16 FIFO entries, the band
domain's counter and the expected tag, which accounts for most of the
registers added since the 16-bit tag (2,293 registers and 58.1 ps of slack).
The shift of a recentring is one 48-bit subtract from registers in slot 0, and
its saturated sum into SLIP one 49-bit add in slot 1. The upper 32 bits of the
expected tag take the carry out of the lower 16 in the cycle after the round
start, so the Wait delivery only selects between registers at the round start.
This holds because only the round start reads them and round starts are a
round apart, which an assertion checks.

The STAT_WINDOW write and the STAT_SEQ read are decoded from the incoming
request and registered beside it, because they enable wide registers of the
statistics. The power sum adds only its low 17 bits in the cycle of a sample
and takes the high bits from a copy incremented in advance, which is ready
because a sample comes at most once a round. The window count of STAT_SEQ is
incremented in advance in the same way, so the window end only selects it.

The read side decides a delivery from the equality of a tag with the expected
tag and from the compare that the head register holds, because the full
compare of the FIFO's first entry comes late through the FIFO's read mux. That
compare only feeds registers, the cause, the bottom condition and the compare
of an entry moving into the head register, and it is built from two 8-bit
halves, the upper half subtracted with and without the borrow of the lower.

The pop does not wait for the entry. ``F`` is delivered only in a cycle in
which the register is empty or gives up ``R``, and ``F`` moves into the
register in every such cycle that does not deliver it, so the FIFO pops
whenever it shows an entry in such a cycle. The register's entry is loaded on
every pop, and after a delivery from the FIFO the register is empty, so that
copy is never used. The FIFO holds its incremented read pointer, its Gray form
and a one-hot select of the first entry in registers, so a pop only selects
them and the read mux needs no decode of the pointer, and it registers its
level. The pop thus follows only registers, through the FIFO's empty compare,
the level and the head register's compare, and the round input. The Wait threshold, the top and the surplus are
compared with the FIFO's own level, one lower when the register holds an
entry, so the sum shown in STATUS.LEVEL stays off the pop.
