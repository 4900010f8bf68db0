Channel manager
===============

``csh_chan_mgr`` keeps the shadow row of every channel, sends commits to the
lanes, shows each channel's state and generation, turns host slew writes into
update records and counts the lanes' error events. It serves one register
access at a time. ``csh_update_arb``, described at the end of this chapter,
merges its update records with those of the other units.

Ports
-----

====================  =====  ======================  ===========================================
Port                  Dir    Type                    Description
====================  =====  ======================  ===========================================
clk_i                 in     logic                   Core clock
rst_ni                in     logic                   Core reset, active low
round_i               in     round_t                 Round broadcast, only the index is used
reg_req_i             in     reg_req_t               Requests for 0x08000 and the shadow rows
reg_rsp_o             out    reg_rsp_t               Register response
commit_valid_o        out    [NumLanes]              A commit is offered to that lane
commit_o              out    commit_req_t            Slot, command and row of the commit
commit_ready_i        in     [NumLanes]              The lane takes the commit
slot_status_i         in     slot_status_t [L][14]   State, generation and pending flag per slot
lane_event_i          in     lane_event_t [L]        One-cycle event pulses of each lane
upd_valid_o           out    logic                   A host update record is offered
upd_o                 out    update_t                The record
upd_ready_i           in     logic                   The update arbiter takes the record
irq_commit_error_o    out    logic                   Pulse when any lane reports ``late_start``
irq_loop_late_o       out    logic                   Pulse when any lane reports ``late_update``
irq_dump_overflow_o   out    logic                   Pulse when any lane reports ``dump_overflow``
handoff_valid_i       in     logic                   The acquisition engine offers a handoff
handoff_i             in     handoff_req_t           Channel, start fields and frequency words
handoff_ready_o       out    logic                   One-cycle answer to the handoff
handoff_status_o      out    handoff_status_e        Started, busy or refused, with the answer
====================  =====  ======================  ===========================================

Channel ``c`` is lane ``c / 14``, slot ``c mod 14``. The lane and slot are
found by comparing the channel with the constants 14, 28 and so on.

Shadow rows
-----------

The rows are stored in one ``csh_ram_sp`` of one 592-bit ``chan_cfg_t`` per
channel (84 rows in the large build, 28 in the small one), which maps to RAM
macros. The RAM has no write mask, so every host access reads the whole row.

==========  ==================================================================
Cycle       Step
==========  ==================================================================
0           Request decoded, row read from the RAM
1           Row registered
2           Read: word selected and answered. Write: the strobed bytes of the
            word are merged into the row, the row is written back and the
            write is answered
3           Response on ``reg_rsp_o``
==========  ==================================================================

The write enable of cycle 2 is decoded in cycle 1 and registered, so the
write enable pins of the RAM macros are driven from a flop and the next state
does not wait for their load (assertion ``RamWriteAhead``).

A flag per channel, cleared by reset, records whether the row has been
written since reset. Until it is set the row reads as 0 and a write merges
into zeros, so the contents of the RAM after power-up are never seen.

Commits
-------

A write to COMMIT reads the row of the channel once, in the same three cycles
as a shadow access, and then drives ``commit_valid_o`` of the channel's lane
with the slot, the command and the row on ``commit_o``. ``commit_o`` holds
until the lane raises ``commit_ready_i``, and the write is answered in the
following cycle. ``commit_valid_o`` is therefore high from the third cycle
after the request, and the answer comes four cycles plus the lane's wait after
the request. To meet the specification's bound of 40 cycles the lane must take
a commit within 36 cycles of ``commit_valid_o`` rising. An assertion checks
the bound.

A commit of a row that the interface specification refuses (Configuration
banks and commits) is answered with SLVERR instead of being sent. The code period test
``(len_m1 + 1) * 2^32 < 255 * code_freq`` is made as
``(len_m1 + 1) * 2^32 + code_freq < 256 * code_freq``, whose two sides are
bit fields, so it needs a comparator and no adder. It is taken from the row
as it is read and registered with it. The test for a row with ``load_freq``
clear and ``len_m1`` below 254 is a compare with a constant, made and
registered beside it. Assertion ``CommitKeptWordShortCode`` checks that no
such row reaches a lane.

Because accesses are served one at a time, a shadow write that follows a
COMMIT is never mixed into that commit. Applying the commit, arming the slot
and replacing an earlier commit are the lane's job. The command ``disable
now`` sends the row as well, which has no meaning for that command.

Handoffs
--------

A handoff from the acquisition engine is taken in an idle cycle of the
sequencer in which no new host request is present, so a host request that
waits in the same cycle goes first. Its request is registered, and it runs
through the same cycles as a COMMIT: cycle 0 reads the channel's shadow row,
cycle 1 registers it with ``start_index``, ``start_chip``, ``start_frac``,
``carr_freq`` and ``code_freq`` replaced by the handoff's, ``load_freq`` set
and ``disable_ch`` cleared, and cycle 2 checks the channel's ``slot_status_i``
and the row. When the channel is idle with no commit pending and the row
passes the checks of a COMMIT, ``commit_valid_o`` rises in cycle 3 and
``handoff_ready_o`` pulses with ``HandoffStarted`` in the cycle the lane takes
the commit. Otherwise ``handoff_ready_o`` pulses in cycle 2 with
``HandoffBusy`` (channel not idle or a commit pending) or ``HandoffRefused``
(row refused), and nothing is sent. The shadow row is never written by a
handoff, and no register response is made for it. A host request that arrives
while a handoff is served waits at most 16 cycles, because the lane takes a
commit within 12 cycles.

Status, slews and counters
--------------------------

CHAN_STATUS of a channel reads the lane's ``slot_status_i`` of that slot in
the cycle of the request.

A write to CODE_SLEW or CARR_SLEW of channel ``c`` builds one update record
with ``host`` set, ``chan`` = ``c``, ``gen`` = the channel's generation from
``slot_status_i`` in the cycle of the request, ``apply_index`` = the round
index in that cycle plus 2, and only ``code_slew`` or ``carr_slew`` valid with
the written value. Every other field is 0. The index is added in two 24-bit
halves over two cycles. The record is offered on ``upd_valid_o`` two cycles
after the request and the write is answered in the cycle after the arbiter
takes it, so the record reaches the lanes well inside the two rounds.

The five counters add the events of all lanes in each cycle, so events of
several lanes in one cycle are all counted. The sums are registered before
they are added, so a counter shows an event two cycles after it. Each interrupt output is high in
the cycle after any lane reported its event. A counter adds in two 16-bit
halves. The upper half's next two values are held in registers, so the carry of
the lower half only selects, and at most six events a cycle keep two carries
more than a cycle apart (assertions ``CountCarriesApart`` and
``CountHighStepReady``).

Update arbiter
--------------

``csh_update_arb`` takes update records from four sources (in order of the
``src`` index: loop engine, lock unit, dump manager, channel manager) and
passes at most one per cycle to the lanes. Sources are served round robin,
starting after the source served last, so a waiting source is served within
three cycles. The record is registered and appears one cycle after it was
taken on ``lane_upd_o``, shared by all lanes, with ``lane_valid_o`` high for
the lane of its channel only. Lanes always accept, so no record is held back.
Assertions check that ``lane_valid_o`` is one-hot or zero, that every record
taken is delivered in the next cycle and that a source holds its record until
it is taken.

Verification
------------

The channel manager testbench (``make test-chan_mgr``) runs the large build
with fake lanes that take each commit after 0 to 34 cycles. It checks 600
strobed shadow writes against a reference row store, the reserved words and
every illegal access, 145 commits (every channel at least once) for the lane,
slot, command and row and for an answer only after the lane took the commit
(the longest answer was 38 cycles), the status of every channel, commits of
codes of 1, 2, 17, 64 and 127 chips at the fastest code word that gives a
period of at least 255 samples and at the word below it (accepted) and above
it (refused) with ``load_freq`` set, commits with ``load_freq`` clear of
codes of 1, 25 and 254 chips (refused) and 255 chips (accepted) at words that
pass the period test, the same three short codes with ``load_freq`` set
(accepted), 150 host slews across the 2^24 index carry, the five counters
and three interrupts against random lane events, a read of each counter served
one and two cycles after a single event (counted only by the second), and a
core reset while a commit waits.

Alongside, the same testbench joins the host interface, a one-lane channel
manager and a real lane, and sweeps two COMMIT writes to a tracking channel.
The rows set ``load_freq`` and reload the code word the channel runs at.
Each handshake is swept over 28 consecutive cycles (two rounds) before the
head cycle of the channel's pass on a code epoch. With the second handshake
after the first around that pass, every pair runs once with both commits
sending the same row and once with a new code length written to the shadow
row between them (756 pairs). With the second handshake around the pass of
the following epoch, at every other cycle, the new length is always written
between them (392 pairs). The testbench computes the take cycle, the first pass that sees
each commit and the epoch where it applies from the handshake and response
cycles on the AXI4-Lite port by the rule of the interface chapter, and
compares the index, generation and sample count of every dump of the channel.
Every pair matched, replacements and commits applied one after the other
alike. After the sweep, a COMMIT of a row that holds only ``load_freq``,
with a start index long past, a positive code slew to that channel in
pre-roll (refused, because its code of one chip at a code word of 0 would be
short at the slew step) and a
code slew to an idle channel must raise the lane's ``late_start``,
``refused`` and ``discarded`` pulses exactly 12 cycles after the head cycle of
the pass that the interface rules give, and no other pulse.

The update arbiter testbench (``make test-update_arb``) runs both builds with
random traffic from all four sources and a reset in mid traffic. Every record
carries a unique tag, and the testbench checks that each one is delivered
once, unchanged, to the lane of its channel, and that the count of records
sent equals the count delivered plus the record lost in the output register
at reset.
