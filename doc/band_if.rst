Band interface
==============

``csh_band_if`` moves one band's samples from its sample clock into the core
clock and hands exactly one requantized sample to every round. One instance
serves each band. The band domain holds only the FIFO write side, a sequence
counter and the AGC output register, and everything else runs on the core
clock.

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
sample_o       out    sample3_t   Sample of the current round
fault_o        out    logic       One-cycle pulse per fault event
=============  =====  ==========  =======================================================

The parameter ``BandIndex`` only appears in STATUS.

Write side
----------

Every band clock edge advances a 5-bit sequence tag, whether ``band_valid_i``
is high or not. A valid sample is written into a 16-entry ``csh_async_fifo``
together with the tag of its edge. When the FIFO is full the sample is dropped,
and the next entry that is stored carries the FIFO's gap flag and a count of
the dropped samples that saturates at 15.

A missing sample (``band_valid_i`` low for an edge) therefore shows as a tag
that skips one value, and a drop of any length shows as a gap flag. The tag
alone would miss a drop of 32 samples, which is why the gap flag decides
overflows. A run of 16 or more missing samples empties the FIFO and is seen as
an underflow before the tag could wrap.

Read side
---------

The read side is in one of two states.

=====  =======================================================================
State  Behaviour
=====  =======================================================================
Wait   Delivers invalid samples. In a cycle that is not a round start it pops
       and discards one entry while the FIFO holds more than 8. At a round start
       with at least 8 entries it pops the head, delivers it as a valid sample
       and goes to Run. The popped entry sets the expected tag.
Run    At every round start it pops one entry. The entry is delivered when it
       has no gap flag and its tag is the expected tag, and the expected tag
       then advances by one. Otherwise the round has a fault.
=====  =======================================================================

A core reset and a band reset both leave the read side in Wait. Nothing is
popped in Run outside a round start, so a running band takes exactly one entry
per round and never stalls the round.

The entry popped at the start of round ``r`` is presented on ``sample_o`` for
the whole of round ``r + 1``. ``sample_o`` is registered and changes only into
the cycle in which ``round_i.start`` is high. The latency from the pop to the
correlators is one round for every band.

The 48-bit ``START_INDEX`` register takes the index of the round that presents
the first valid sample after a Wait. The ``k``-th sample stored after that
sample is presented in round ``START_INDEX + k`` until the next fault.

Faults and recentring
---------------------

A fault is decided at a round start and counted once, in FAULT_COUNT and in
the field of its cause. The round's sample is invalid, ``fault_o`` pulses in
the first cycle of the round that presents that invalid sample, and the read
side goes to Wait. Only one cause is counted per event, in this order.

==========  ============================================================  =====================
Cause       Condition at the round start                                  Entry
==========  ============================================================  =====================
reset       The FIFO went into reset since the previous round start       none
underflow   Run, and the FIFO is empty                                    none
overflow    Run, and the head entry carries the gap flag                  popped and discarded
missing     Run, and the head entry's tag is not the expected tag         popped and discarded
==========  ============================================================  =====================

Recentring is the Wait state. After an overflow the FIFO holds close to 16
entries, and Wait discards down to 8 within the same round, so the band
resumes at the next round start with one invalid sample. After a missing
sample or an underflow the FIFO holds fewer than 8 entries, and Wait delivers
invalid samples until the FIFO has filled to 8 at a round start. Samples are
never held back or repeated to re-align the band, so every fault moves the
band against the time base and the affected epoch must be treated as invalid.

The band interface testbench measured these runs of invalid samples at the
nominal clock ratio (``make test-band_if``).

=================================================  ==========================
Event                                              Invalid rounds
=================================================  ==========================
One missing sample                                 2
Drop of 1, 15, 16, 17 or 32 samples                1
Band clock stopped for 12 rounds                   12, counted from the
                                                   underflow
Band reset of 5 band clocks                        16
Core reset                                         13 from the release
=================================================  ==========================

In each case one fault was counted, and no valid sample moved against its
round without a fault. With the band clock 100 ppm fast or slow for 25,000
rounds no fault was seen.

Resets
------

A band reset clears the FIFO, the tag counter and the AGC output (0x20). The
FIFO holds both of its sides in reset while either reset is asserted, so no
sample is stored while the band domain or the core is in reset. The read side
sees the band reset as a fault of cause reset, once per assertion, and then
waits for the FIFO to fill again. A FIFO that is already in reset when the core
leaves reset is not counted.

After either reset is released, the first sample stored is the one on the
fourth band clock edge after the release. The first three edges fall in the
write side's reset synchronizer and the FIFO's start-up cycle.

Requantizer
-----------

The requantizer maps each 8-bit component ``x`` to a 3-bit code ``{s, m}``.
``s`` is the sign bit of ``x``, and ``m`` counts the thresholds T1, T2 and T3 of
REQUANT that are at or below ``|x|`` (``|-128|`` is 128). The code stands for
``(s ? -1 : 1) * (2*m + 1)``. The thresholds should be ascending, but the rule
holds for any values. The same path is used on every band until mitigation
exists, and the ``blanked`` flag of ``sample_o`` is always 0. A new REQUANT
value applies to the entry popped at the next round start after the write.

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
STAT_WINDOW write in slots 0 to 2 of a round makes that round's sample the
first of the new window, and a write in a later slot makes it the sample of
the next round.

AGC
---

The AGC register is carried to ``band_agc_o`` through ``csh_handshake_sync``.
A write to AGC, a band reset and the end of a core reset each send the
register's value again, so ``band_agc_o`` returns to the register value a few
band clocks after either reset. During a core reset ``band_agc_o`` keeps its
value. The AGC loop is not built: the word changes only when software writes
it.

Pipeline
--------

=====  ===========================================================
Slot   Step
=====  ===========================================================
0      Fault decision and pop, entry captured
1      Requantization, magnitudes, squares, full-scale flags
2      Power ``I^2 + Q^2``
3      Window sums
13     ``sample_o`` and ``fault_o`` loaded for the next round
=====  ===========================================================

Discards in Wait can happen in any slot but 0.
