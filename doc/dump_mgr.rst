Dump manager
============

``csh_dump_mgr`` collects the dumps of every correlator lane and forwards them
as one stream to the loop engine and the lock unit. For every dump it forwards,
it can write a prompt record for the prompt ring, and it keeps each channel's
integration length and alignment in step with its register by posting
integration-control updates to the lanes.

Secondary-code and bit synchronization follow the rules of the interface
specification (section Synchronization). A channel whose ``SYNCCFG.MODE`` is 0
takes its integration length and phase from ``INTCFG`` alone.

The unit is built from these modules.

=================  ====================================================================
Module             Contents
=================  ====================================================================
csh_dump_mgr       Lane collection, output register, registers, ``INTCFG`` file, counters
csh_dump_prompt    Prompt records, the prompt FIFO and the drop interrupt
csh_dump_intctl    Integration-control pipeline, remembered channel state, update queue
csh_dump_sync      Synchronization pipeline, its settings, codes and state rows
csh_dump_mgr_pkg   ``INTCFG`` type and the longest integration
=================  ====================================================================

Ports
-----

======================  =====  ===============  ===================================================
Port                    Dir    Type             Description
======================  =====  ===============  ===================================================
clk_i                   in     logic            Core clock
rst_ni                  in     logic            Core reset, active low
round_i                 in     round_t          Round broadcast (not used)
reg_req_i               in     reg_req_t        Register request, window 0x05000
reg_rsp_o               out    reg_rsp_t        Register response
lane_dump_valid_i[l]    in     logic            Lane ``l`` offers a dump
lane_dump_i[l]          in     dump_t           The dump of lane ``l``
lane_dump_ready_o[l]    out    logic            The dump of lane ``l`` is taken in this cycle
dump_valid_o            out    logic            A dump is offered to the loop engine and lock unit
dump_o                  out    dump_t           The dump
dump_sync_o             out    logic            Sync flag of the dump's channel after its previous dump
dump_ready_i            in     logic            The loop engine takes the dump
prompt_valid_o          out    logic            A prompt record is offered to the ring DMA
prompt_o                out    prompt_rec_t     The prompt record
prompt_ready_i          in     logic            The ring DMA takes the record
upd_valid_o             out    logic            An integration-control update is offered
upd_o                   out    update_t         The update record
upd_ready_i             in     logic            The update arbiter takes the record
irq_prompt_dropped_o    out    logic            One-cycle pulse for every prompt record dropped
======================  =====  ===============  ===================================================

A lane must hold its dump stable until it is taken. Nothing is taken from a
lane in reset or in the first cycle after it. The lock unit sees every
dump that the loop engine takes, so ``dump_ready_i`` alone decides the flow.
A register request is registered before it is decoded and is answered in the
second cycle after it is presented. The ``INTCFG`` or ``SYNCCFG`` row that it
addresses is read in the cycle in which it is presented, so the merge and check
of a write start at flops. The host holds a request until it is answered, so
no write comes between that read and the access that uses it (assertion
``ConfigReadAhead``).

Collection
----------

The unit has one output register. A dump is taken from a lane in every cycle
in which that register is empty or being emptied and at least one lane offers
a dump, so the stream runs at one dump per cycle while ``dump_ready_i`` stays
high. When every lane holds all 14 of its dumps, the 84 dumps of the large
build leave in 84 consecutive cycles.

The lanes are served round robin. A pointer, reset to lane 0, names the lane
served first. The unit takes the first eligible lane at or after the pointer,
counting upward and wrapping, and the pointer then moves to the lane after the
one taken. A lane's own dumps leave in the order it offers them. A dump is
forwarded one cycle after it is taken and is not changed on its way.

Two dumps of one channel are never forwarded less than six cycles apart
(``HazardCycles``), and never taken less than six cycles apart. The lock unit
reads a channel's window in the cycle of a dump and writes it back five cycles
later, so it needs six, and the integration-control pipeline checks the same
spacing at its input. A lane that offers a dump is not eligible while the
dump's channel is in the output register or was forwarded in one of the last
four cycles. The lane keeps its dump and the other lanes are served meanwhile,
so no dump is lost, and the dumps of a channel keep their order. A channel can
only come back this quickly when a lane buffer has queued two of its dumps, for
example a code epoch and a disable-now dump one pass later. Dumps of
different channels are never held, so 84 dumps of 84 channels still leave in
84 cycles. The loop engine's input queue never holds the output register
while every code period lasts at least 255 samples, which the channel
manager checks at every commit (loop engine chapter, Input queue).

Prompt records
--------------

A dump produces one prompt record when ``PROMPT_EN`` and its channel's
``PROMPT_MASK`` bit are set in the cycle after it is taken. The record has the
format of the prompt record in the specification and enters the prompt FIFO two
cycles after the dump is taken. The FIFO keeps 32 records in RAM and up to two more in its output stage.
Records leave it in the order in which their dumps were taken.

The cycles of a record are fixed. For a dump taken in cycle ``a`` the record
is written into the RAM in ``a + 2``, when the RAM then holds fewer than 32
records. It is read from the RAM in the first cycle ``r >= a + 3`` in which
it is the oldest record there and the output stage holds at most one record,
counting a record read in ``r - 1`` and not counting one that the ring DMA
takes in ``r``. It is offered from ``r + 2``, or from the cycle after the
ring DMA takes the record ahead of it if that is later, until it is taken.
With the FIFO empty, the record of a dump taken in ``a`` is offered from
``a + 5``.

The prompt path never holds up collection. A record that finds the FIFO full
is dropped, ``PROMPT_DROPS`` is incremented and ``irq_prompt_dropped_o``
pulses in the next cycle. Records already in the FIFO are kept, so after a
stall the ring sees the oldest records and the newest are lost.

Integration control
-------------------

Each channel has an ``INTCFG`` register with a length ``N`` (1 to 20 code
periods), a phase (0 to ``N - 1``) and an enable. An enabled channel is to
close its integrations at the code epochs whose period count ``p`` satisfies
``p mod N = phase``. A lane starts every channel with one-period integrations
and changes the length only when an integration-control update applies, at the
first code epoch at or after the update's apply index.

For every channel the unit remembers what the lane runs, as far as it knows: a
known bit, the generation, and a length and phase. All are reset to unknown,
generation 0. Every dump taken (channel ``c``, generation ``g``, index ``r``,
``samples``, period count ``p0``) is handled in order:

1. A dump with ``flags.first`` makes the state known with length 1 and phase 0.
   Otherwise a dump whose generation differs from the remembered one makes the
   state unknown. The generation is set to ``g``.
2. No length is posted when ``ENABLE`` is clear, or when the state is known
   and equal to the configured length and phase. With ``ENABLE`` clear the
   alignment record of a sync declaration is still posted, with
   ``intctl_vld`` clear, and ``INTCTL_POSTS`` counts it.
3. When the state is known with length 1, the configured ``(N, phase)`` is
   posted if ``p0 mod N = (phase - 1) mod N``, and nothing is posted otherwise.
4. In every other case a length of 1 is posted.

A posted record has ``chan = c``, ``gen = g``, ``host = 0``, ``intctl_vld = 1``,
the posted length in ``int_periods``, every other valid bit 0, and::

    apply_index = r + min(max(floor(samples / 2), 1), 256)

A post makes the state known with the posted length and phase (phase 0 for a
length of 1). Every post is accepted, so whether and when a channel posts
depends on its own dumps and configuration alone, never on other channels.

The apply index lies after the dump's own epoch and, for a dump of one code
period, before the next epoch. That next epoch starts period ``p0 + 1``, which
satisfies ``(p0 + 1) mod N = phase``, so the first ``N``-period integration
starts and every later one ends on the configured phase. A channel that runs
one-period integrations therefore starts its aligned integrations within ``N``
periods. A channel that runs longer integrations is first returned to one
period. Its next dump, up to 20 periods later, posts the length of 1, which
applies at the following epoch and may close that integration early as a
truncated dump.

A commit gives the channel a new generation. The lane may then have discarded
an earlier record, so the unit treats the state as unknown and aligns the
channel again from one-period integrations. On a channel configured for more
than one period, every commit therefore costs a possibly truncated dump and up
to ``N + 1`` one-period dumps.

The period count modulo ``N`` is formed without division. Bit ``b`` of the
32-bit count has the weight ``2^b mod N``, taken from a constant table. The
weights of the set bits are added, and the sum, below ``32 * N``, is reduced by
conditional subtraction of ``16 * N``, ``8 * N``, ``4 * N``, ``2 * N`` and
``N``. The count wraps at 2^32, which is not a multiple of ``N``, so the phase
of a channel moves once when its count wraps (after 49 days of 1 ms periods).

The decision takes a pipeline of seven stages after the dump is taken. The
first stage reads the configuration, looks up the weights and forms the apply
index, the second adds the weights of each half of the count in a tree of
pairs, and the next three make one, two and two of the subtractions. The
remembered state of the channel is read in the fifth of these stages and
written back in the last, which decides the post. No other dump of the channel
can write it in between, because dumps of one channel are at least six cycles
apart. The remembered state and the configuration sit in flop register files.

Synchronization pipeline
------------------------

``csh_dump_sync`` runs beside the integration-control pipeline and hands it
its result for each dump in the last of the seven stages. The channel's state
row (candidate sets or bins, positions, counts, polarity and flags, 313 bits)
is read from a 1R1W RAM in the cycle after the dump is taken and written back
five cycles later, before the channel's next dump can read it. The settings
sit in a flop register file and the codes in four word-wide RAMs, both read
in the same cycle as the state. A flag per channel marks the rows written
since reset, and another marks channels whose settings were written, so no
state relies on RAM contents after reset.

The stages after the read remove candidates and move them by one position,
count sign changes, check synced dumps and count bit starts toward a
verification (stage 2), find whether exactly
one candidate is left and its position, and the largest bin (stage 3), judge
the bins and decide (stage 4), and write back (stage 5). Positions advance by
up to 20 periods modulo the cycle length through five conditional
subtractions, so no divider is used. The sync flag that is forwarded with a
dump is read from a flop per channel, which the channel's previous dump wrote
at least six cycles earlier.

Update queue
------------

Posted records wait in a queue that holds at most one record per channel. It
is made of a RAM with one word per channel, a waiting bit per channel and a
FIFO of channel numbers. A post writes the channel's word. When the channel has
no record waiting, its number joins the FIFO. When it has one, the newer
record replaces it in place and keeps its position, and ``INTCTL_DEFERRED`` is
incremented. This matches the lanes, where a newer record of one field group
replaces an older one that has not applied. Records leave in the order in
which their channels joined the FIFO. A record is read into the output
register as soon as that register is free, and from then on it is no longer
replaced, so a later post of its channel joins the FIFO again. The FIFO holds
one entry per waiting bit, so it never overflows, and nothing is deferred or
dropped. Assertions check both.

With the update arbiter serving this port at least one cycle in four, a record
waits at most 4 x 84 cycles behind the other channels. The interface
specification (section Integration-control delay) adds the other steps, 442
cycles from the head read of the closing pass to the lane in all. The
channel manager refuses commits of codes shorter than 255 samples, whose
periods of 3,570 cycles leave a wide margin. A replacement therefore only
happens while the update port is held.

Verification
------------

The unit testbench drives six lanes, the large build. It checks the following
against its own model of the lanes and of the posting rule above
(``make test-dump_mgr``):

* 84 dumps offered at once leave in 84 consecutive cycles, each exactly once and
  unchanged, every run of six from six different lanes.
* 600 dumps with ``dump_ready_i`` high 35% of the time arrive once each, in
  lane order, and ``DUMPS_FORWARDED`` counts them.
* Prompt records match their dumps and the mask. With the ring held, a burst of
  84 keeps 34 records and drops and counts 50, the collection still takes 84
  cycles, and the kept records are the oldest.
* In every cycle of every test, ``prompt_valid_o`` and the drop pulse follow a
  model of the prompt FIFO's cycles written from Prompt records above, and
  every record enters the FIFO two cycles after a take.
* An ``INTCFG`` write that sets ``ENABLE`` acts a cycle before, in and after
  the cycle in which a first dump reads it, and the dump posts two periods in
  the first two cases and nothing in the third. The counter cases give every
  dump a new generation, so that each one posts.
* Over 260 code periods of 84 channels, with starts, commits with and without
  reseed, and three rounds of new configurations, every update matches the
  model. A lane model applies the records, and every change to a longer
  integration starts on the configured phase, within ``20 + N + 4`` periods of
  the change that caused it.
* Start dumps with random and nearly all-ones period counts, for every length,
  give the posts of the model. The apply index is checked for dumps of 0, 1,
  3, 600 and 100,000 samples.
* 84 posts into a held update port are all kept and delivered in order.
  A second post of every channel while the port is held replaces the first,
  except for the record already in the output register, and 83 replacements
  are counted.
* Two runs from reset, 84 first dumps with a period count of 1, ``INTCFG`` of
  two periods at phase 0 and the update port taking one record in three, with
  and without ``INTCFG.ENABLE`` of channel 0. Every dump and record of
  channels 1 to 83 is the same in both runs over six code periods.
* Every forwarded dump is at least six cycles after the previous dump of its
  channel. This is checked in every test, among them 28 channels on one
  40-round code with a disable-now dump of channel 13 one pass after its
  epoch (at full speed and with ``dump_ready_i`` high 35% of the time) and
  400 rounds of short codes on all lanes with ``dump_ready_i`` high 60% of
  the time.
* Synchronization over 420 code periods against a lane and signal model and
  a model of the synchronization rules, every update record and every
  forwarded sync flag compared: the 20-bit code 00000100110101001110 starting
  at position 13 with inverted polarity, a 10-bit code with data, two 128-bit
  codes of both polarities, bit sync on 50 bit/s data over 20-period bits with
  20-period integrations, a commit in the middle of a search, and a polarity
  inversion that loses the sync and finds it again, beside a channel with
  synchronization off. Two channels integrate over whole cycles (bit sync at
  20 periods per bit and 20-period integrations, and the 10-bit code with
  data at 10 periods) until their bit edges move by half a bit and their
  code by one period. Each verifies its sync every 8 long dumps, loses it at
  the first verification after the slip (within 180 and 90 periods) and is
  synced again at the end. At the end every synced secondary channel's generator
  index equals the received position, every channel runs its configured
  length, and every long dump ends on a multiple of its length within the
  cycle. ``SYNC_GAINED``, ``SYNC_LOST`` and ``SYNC_STATUS`` match the model.
* The event cycle of four counters against their table, with reads
  presented 0 to 8 cycles after a dump is taken: ``DUMPS_FORWARDED``,
  ``INTCTL_POSTS``, ``INTCTL_DEFERRED`` (the third post of a channel into a
  held update port) and ``PROMPT_DROPS`` (records into a full FIFO).
  ``SYNC_GAINED`` and ``SYNC_LOST`` share the stage of ``INTCTL_POSTS`` and
  are compared in count only.
* Register reset values, masks, refused ``INTCFG`` and ``SYNCCFG`` writes,
  write-only secondary codes, read-only registers, unaligned and unused
  offsets.
* A core reset in the middle of a burst: no handshake while it lasts, a
  register read in the first cycle after it, then a full burst again.
