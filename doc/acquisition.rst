Acquisition engine
==================

``csh_acq`` finds the code phase and the Doppler of a signal in a snapshot of
one band. It mixes and decimates the band's round samples into the snapshot,
runs the search core ``csh_acq_search`` over it, decides whether the peak is a
detection, writes one record to the acquisition ring and, when asked, starts a
tracking channel on the result through the channel manager with no host step.
The capture only reads the round sample bus, so every tracking channel goes
on tracking while a search runs. One search runs at a time. The parameter
``LargeBuild`` sets the core's size (32 hypotheses and four FFT pipelines, or 8
and one), and ``NumBands`` and ``NumChannels`` those of the build.

=====================  ==============================================================
Submodule              Contents
=====================  ==============================================================
``csh_acq_regs``       Registers, code memory writes, checks of a start
``csh_acq_capture``    Band select, mixing, integrate and dump, requantization
``csh_acq_search``     Search core: snapshot, MAC array, FFTs, accumulation, peak search
``csh_acq_detect``     Detection decision
``csh_acq_handoff``    Handoff arithmetic and the request to the channel manager
``csh_acq_mul``        Pipelined unsigned multiplier of 8-bit digits, one product (or
                       two 8 by 4 bit products, then their add) or one 32-bit add per
                       stage
=====================  ==============================================================

Ports
-----

====================  =====  ======================  ============================================
Port                  Dir    Type                    Description
====================  =====  ======================  ============================================
clk_i                 in     logic                   Core clock
rst_ni                in     logic                   Core reset, active low
round_i               in     round_t                 Round broadcast
samples_i             in     sample3_t [NumBands]    Round sample bus of every band
reg_req_i             in     reg_req_t               Requests for the window at 0x07000
reg_rsp_o             out    reg_rsp_t               Register response
rec_valid_o           out    logic                   A record is offered to the ring DMA
rec_o                 out    acq_rec_t               The record
rec_ready_i           in     logic                   The ring DMA takes the record
handoff_valid_o       out    logic                   A handoff is offered to the channel manager
handoff_o             out    handoff_req_t           Channel, start index, code phase, frequencies
handoff_ready_i       in     logic                   The channel manager has served the handoff
handoff_status_i      in     handoff_status_e        Its outcome, valid with ``handoff_ready_i``
irq_done_o            out    logic                   Pulse, source ``acq_done``
irq_handoff_o         out    logic                   Pulse, source ``acq_handoff``
====================  =====  ======================  ============================================

Both handshakes hold their valid and data until ready is high.

Supported codes
---------------

A code period is one coherent millisecond. The snapshot holds 2 samples per
chip (4 with BOC), so ``spms`` snapshot samples make a millisecond and each
snapshot sample stands for ``D = 40,920 / spms`` rounds. ACQ_CODE must hold one
of these cases.

==========  =====  ================  =======  ====  ===============
Chips       BOC    Samples per chip  spms     D     Storage
==========  =====  ================  =======  ====  ===============
1,023       no     2                 2,046    20    4-bit I and Q
2,046       no     2                 4,092    10    4-bit I and Q
1,023       yes    4                 4,092    10    4-bit I and Q
10,230      no     2                 20,460   2     1-bit I and Q
5,115       yes    4                 20,460   2     1-bit I and Q
==========  =====  ================  =======  ====  ===============

Capture
-------

A START that the unit answers in cycle ``A`` arms the capture. Every round
whose slot 0 falls in cycle ``A + 1`` or later is compared with the start index
``S`` (ACQ_START), and the capture begins with the first compared round ``r0``
for which ``r0 - S``, a 48-bit two's complement difference, is 0 or more. With
NOW set it begins with the first compared round, whatever ``S`` is. When
``r0`` is not ``S`` and NOW is clear, the index had passed before the START and
the record flag ``late_start`` is set.

The capture then takes the rounds ``r0`` to ``r0 + N*D - 1``, with
``N = (NONCOH_M1 + 2) * spms`` snapshot samples. Snapshot sample ``n`` is made
from the rounds ``r0 + n*D`` to ``r0 + n*D + D - 1``, so its sample index is
``r0 + n*D``. The record's ``index`` is ``r0``.

Every captured round ``r0 + m`` is mixed with the phase
``theta_m = (m * CENTRE) mod 2^32``, so the first captured round has phase 0 and
a signal at the carrier word CENTRE comes out at 0 Hz. With
``p = theta_m[31:26]``, ``C`` and ``S`` the carrier table values of the
correlator lanes (``round(15 * cos(2*pi*(p + 0.5)/64))`` and the same with
``sin``, rounded half away from zero), and ``I``, ``Q`` the 3-bit levels of
the band's round sample:

* ``Iw = I*C + Q*S`` and ``Qw = Q*C - I*S``,
* ``Iw = Qw = 0`` when the round sample is invalid or blanked,
* ``SI`` and ``SQ`` are the sums of ``Iw`` and ``Qw`` over the ``D`` rounds of
  one snapshot sample (at most 4,200 in magnitude),
* each sum ``X`` is requantized with ``s = SHIFT`` to
  ``v = floor((X + 2^(s-1)) / 2^s)`` (``v = X`` when ``s`` is 0) and clamped to
  -8 to +7, which gives the 4-bit two's complement components of
  ``acq_sample_t``.

An invalid round sample (``valid`` low, which a band fault always gives) sets
the record flag ``invalid``, which stops a handoff. A blanked round sample is
counted in ACQ_CAP_BLANKED and sets the record flag ``blanked``. Neither stops
the capture, and both contribute 0. The mixer advances in every captured round.

A START clears ACQ_CAP_INDEX, ACQ_CAP_BLANKED and the capture flags. The round
sample is taken in slot 0 of its round, the start decision is made in slot 3,
ACQ_CAP_INDEX takes ``r0`` at the end of that slot, so a read that samples it
in slot 3 of round ``r0`` returns 0 and one that samples it in slot 4 or later
returns ``r0``, ``cap_start_i`` of the core is high
in slot 4 of round ``r0``, and snapshot sample ``n`` is offered on
``cap_valid_i`` in slot 9 of round ``r0 + n*D + D - 1``. A blanked round
sample is counted in ACQ_CAP_BLANKED at the end of slot 3 of its round, so a
read answered in slot 5 of that round or later returns it.

Search core
-----------

``csh_acq_search`` runs one search over the captured snapshot. It has two
parameters, the number of hypotheses per block ``H`` (NumHyp, 32 on the large
build and 8 on the small) and the number of FFT pipelines ``P`` (NumFft, 4 and
1). The MAC array has 32 segments by ``H`` hypotheses.

With ``spms`` from the configuration, the segment length is
``L = 32 * ceil(spms / 1024)`` snapshot samples, so ``L`` is 64 for an
``spms`` of 2,046, 128 for 4,092 and 640 for 20,460. Segment ``j`` (0 to 31)
covers the replica samples ``j*L`` to ``j*L + L - 1``. Replica samples at
``spms`` or beyond are zero, which masks the tail of the last segment (2, 4 and
20 samples in the three cases).

The core supports ``spms`` up to 20,480, and up to 4,096 when ``snap_narrow``
is clear. ``hyp_first`` and ``hyp_count_m1`` must both be below ``spms``.

Snapshot layout and sample width
--------------------------------

``cap_start_i`` sets the captured count ``K`` to 0 and takes ``snap_narrow``,
which sets the storage width of the capture. Every later cycle with
``cap_valid_i`` stores ``cap_sample_i`` as snapshot sample ``K`` and
increments ``K``. A sample offered in the cycle of ``cap_start_i`` is dropped.
The core takes one sample in every cycle, so any spacing of at least one cycle
is accepted. Samples beyond the capacity are dropped and leave ``K`` at the
capacity. While ``busy_o`` is high the capture ports are ignored, including
``cap_start_i``. An ``rst_ni`` reset sets ``K`` to 0, so the capture must be
repeated after it.

===============  ===================  ===============  ===================
``snap_narrow``  Stored per sample    Samples a word   Capacity (samples)
===============  ===================  ===============  ===================
0                4-bit I and Q        32               131,072
1                sign of I and of Q   128              524,288
===============  ===================  ===============  ===================

With ``snap_narrow`` set, a component is stored as 1 when the 4-bit value is
negative and reads back as -1, otherwise as +1. Sample ``n`` is held in word
``n / 32`` (or ``n / 128``), in slot ``n mod 32`` (or ``n mod 128``), at bits
``8*slot`` (Q) and ``8*slot + 4`` (I), or at bits ``2*slot`` (Q) and
``2*slot + 1`` (I). Word ``w`` is in bank ``w mod 2`` at address ``w / 2``.
Each bank is a ``csh_ram_sp`` of 2,048 words of 256 bits. Because the capture
keeps the word being filled in a register and writes it whole, no read is
needed.

For the search, snapshot sample ``t`` is written ``x[t]``. It is the stored
sample for ``0 <= t < K`` and 0 for any other ``t``. The largest supported
capture, ``(noncoh_m1 + 2) * spms`` samples, is 85,932 samples at 4,092 and
429,660 at 20,460, which fits at the widths above.

Code memory and replica
-----------------------

The code memory is a ``csh_ram_sp`` of 320 words of 32 bits. Word ``w`` holds
chips ``32*w`` to ``32*w + 31``, chip ``32*w + k`` in bit ``k``, and a set bit
is a chip of -1. A write with ``busy_o`` high, or to an address of 320 or more,
is dropped, so acq_ctrl must refuse code writes during a search. The core
never changes the memory.

With ``c[i]`` the chip bits and ``h = 2`` when ``boc`` is set (``h = 1``
otherwise), replica sample ``n`` for ``n < 32*L`` is

* ``r[n] = 1 - 2 * (c[n >> h] XOR (boc AND bit 1 of n))`` when ``n < spms``,
* ``r[n] = 0`` when ``n >= spms``.

The BOC(1,1) term inverts the second half of every chip. The replica is never
stored. The MAC array expands 32 replica samples from one code word read per
cycle.

MAC array
---------

The partial correlation of segment ``j`` for the code-phase hypothesis ``g``
in millisecond ``m`` is

``p[g, m, j] = sum over k = 0 .. L-1 of r[j*L + k] * x[g + m*spms + j*L + k]``

formed separately for I and Q as signed integers. ``g`` may be below 0 or at
``spms`` or more (see the drift shift), and every sample outside the capture
counts as 0. For the supported cases no partial exceeds 1,024 in magnitude,
and partials are kept in 13 bits.

A block item is ``H`` consecutive hypotheses ``g0`` to ``g0 + H - 1`` in one
millisecond. The array takes one chunk of 32 replica samples per cycle for all
``H`` hypotheses, from a window of ``H + 31`` snapshot samples, and adds the
``L / 32`` chunks of a segment into its partials. An item therefore takes
``32 * L / 32 + 1`` cycles (129 at 4,092, 641 at 20,460), and the 32 rows of
partials go to one half of a double-buffered row memory (``csh_ram_1r1w``, 64
rows of ``26 * H`` bits) that the FFT pipelines read.

FFT arithmetic
--------------

Each pipeline is a radix-2 single-delay feedback FFT of 128 points that takes
one input per cycle. The input of hypothesis ``g`` in millisecond ``m`` is
``y[n] = p[g, m, n]`` (real part I, imaginary part Q) for ``n < 32`` and 0 for
``32 <= n < 128``. Data are 18-bit two's complement throughout, which holds
every value of the supported cases without overflow.

The twiddle ``W[k]`` for ``k = 0 .. 63`` has the real part
``round(8192 * cos(2*pi*k/128))`` and the imaginary part
``round(-8192 * sin(2*pi*k/128))``, 15 bits each. The table is generated by
``scripts/gen_acq_twiddle.py``. The seven stages ``s = 0 .. 6`` decimate in
frequency with the span ``D = 64 >> s``. For every block of ``2*D`` positions
starting at ``b`` and every ``n < D``, with ``u = y[b + n]`` and
``v = y[b + n + D]``:

* ``y'[b + n] = u + v``,
* ``y'[b + n + D] = R((u - v) * W[n << s])``.

The complex product ``(dr + j*di) * (wr + j*wi)`` is formed exactly, and ``R``
rounds each part as ``floor((e + 4096) / 8192)``. After stage 6, position ``k``
holds the bin ``bitrev7(k)``. Bin ``b`` (-40 to +40) is position
``bitrev7(b mod 128)`` and stands for ``+250*b`` Hz, so a residual carrier of
``exp(+j*2*pi*f*t)`` peaks at ``b = f / 250``. Its power is

``P[g, m, b] = floor((Re^2 + Im^2) / 64)``.

Each stage has a latency of ``D + 6`` cycles, so a frame leaves the pipeline
169 cycles after it enters, followed by five cycles for the power.
Each stage is a ``csh_acq_fft_stage`` with its index as a parameter, and the
power is formed in ``csh_acq_fft_power``. The pipeline ``csh_acq_fft`` only
connects them.

Noncoherent accumulation and drift shift
----------------------------------------

With ``N = noncoh_m1 + 1`` and ``d = drift_per_bin``, the drift shift of bin
``b`` in millisecond ``m`` is

``s(b, m) = floor((b * m * d + 32768) / 65536)`` when ``drift_en`` is set, and
0 otherwise.

The cell of hypothesis ``h`` and bin ``b`` is

``C[h, b] = (sum over m = 0 .. N-1 of P[h + s(b, m), m, b]) mod 2^32``.

``drift_per_bin`` is the move of the code epoch, in snapshot samples per
millisecond per bin, times ``2^16``. A positive carrier Doppler raises the
code rate, so the epoch comes earlier and ``d`` is negative. With ``q``
samples per chip and a carrier to chip-rate ratio ``R``, ``d`` is about
``-16384 * q / R`` (for example -285 for E5a at ``q = 2``). A 10.23 Mcps code
at 10 kHz drifts 1.3 chips over 20 ms, while the 2,046-chip target case drifts
0.13 chip over 10 ms and needs no shift.

The span ``S`` is the largest ``|s(b, m)|``, which is reached at ``b = +40`` or
``-40`` and ``m = N - 1``. The core splits the window into blocks of at most
``H - 2*S`` cells. A block of ``n`` cells starting at hypothesis ``h0`` runs the
MAC array over ``g0 = h0 - S`` to ``g0 + H - 1`` in every millisecond, so the
shifted hypothesis of every reported cell is inside the block. A block never
crosses the wrap from ``spms - 1`` to 0. When ``2*S >= H`` no block can hold
a cell, and the search reports no cells.

The sums are held in one ``csh_ram_1r1w`` bank per FFT pipeline, of
``H / P * 128`` words of 32 bits. Block hypothesis ``i`` goes through pipeline
``i mod P`` in frame ``i / P``, and its bin ``b`` is added to cell
``u = i - s(b, m)`` of the block, held in bank ``u mod P``. All pipelines run in
lockstep, so the four cells of a cycle always fall in four different banks.
Millisecond 0 writes the cells, later milliseconds read, add and write them,
and the last millisecond passes them to the peak search.

Peak search
-----------

The window position of hypothesis ``h`` is ``(h - hyp_first) mod spms``. Cells
are ordered by value, then by the lower window position, then by the lower
bin, and the result is

* ``peak``: the first cell in this order,
* ``second``: the first cell whose hypothesis is more than one chip (2
  samples, 4 with BOC) from the peak's hypothesis, measured as
  ``min(|dh|, spms - |dh|)``; all zero when no cell qualifies,
* ``cell_sum``: the sum of all cells modulo ``2^48``,
* ``cell_count``: 81 times the number of hypotheses in the window, or 0 when
  no block can hold a cell (then every field is 0).

The hardware keeps the best bin of each hypothesis of the open block, then
inserts the block's hypotheses one every three cycles into a sorted list of the
10 best. Every hypothesis within one chip of the peak is among at most 9, so
the list always holds the second, and the result is exact. ``cell_sum`` is
accumulated in three 16-bit segments.

Search timing
-------------

``busy_o`` rises in the cycle after ``search_start_i`` and stays high up to and
including the cycle of the one-cycle ``done_o`` pulse. ``result_o`` is valid
with ``done_o`` and held until the next ``done_o``. ``search_start_i`` while
``busy_o`` is high is ignored.

``abort_i`` ends a search: ``busy_o`` is low in the next cycle, no ``done_o``
follows, and all pipelines are cleared, so ``search_start_i`` is accepted in
that next cycle. An abort in the cycle of a ``search_start_i`` wins and no
search starts.

A search takes seven set-up cycles, then runs its items (every block over every
millisecond) through the MAC array, which fills one half of the row memory
while the FFT pipelines read the other. Each item occupies the pipelines for
``H / P`` frames of 128 cycles, and frames follow back to back because an item
of the MAC array (at most 641 cycles) is shorter than the 1,024 cycles of FFT
work. For ``B`` blocks the search takes ``B * N * H / P * 128`` cycles plus
a fixed part, counted from the cycle of ``search_start_i`` to that of
``done_o``, both included. The fixed part
holds the set-up, the first item's MAC time, the fill of the FFT, accumulation
and peak pipelines, and the list insertion of the last block. The first frame
enters the FFT pipelines at the first 128-cycle boundary after the first item
is done, and the hypotheses of the last block are inserted three cycles apart.
With ``c`` the number of cells in the last block (at most ``H - 2*S``), the
fixed part is as follows. A search with no cells takes 11 cycles, counted the
same way, so ``done_o`` is high 10 cycles after ``search_start_i``.

=======  ===========  ==================  ==================
spms     Fixed part   Bound, large build  Bound, small build
=======  ===========  ==================  ==================
2,046    318 + 3c     414                 342
4,092    446 + 3c     542                 470
20,460   958 + 3c     1,054               982
=======  ===========  ==================  ==================

The testbench of the search core computes the search time of every search
from this rule, with the blocks of its window, and fails a search that takes
another number of cycles. That covers every case of ``make test-acq_search``,
``make test-acq_search_small``, ``make test-acq_perf`` and ``make
test-acq_detect``. The full search of a
2,046-chip code, 1 ms by 10 noncoherent, on the large build is measured by
``make test-acq_perf``, from ``search_start_i`` to ``done_o`` with the capture
(which runs in real time) excluded. The specification's limit is 2.0 million
cycles.

``make synth SYN_TOPS=csh_acq_search`` synthesizes the core alone at the slow
corner of the reference flow, with the large build's parameters and the core
clock of 572.88 MHz. Slacks are by netlist timing (ideal clocks, wires by
fan-out alone, before any repair), and no timing exception applies to the core.

=========================  ==========================================
Figure                     Result
=========================  ==========================================
Worst slack                +58.1 ps
Failing data endpoints     0 of 75,029
Cells                      259,316
Registers                  62,073
Area                       95,759 um2, of which 56,505 um2 in 63 macros
=========================  ==========================================

The FFT forms each twiddle product from sub-products of a 9 or 10-bit data
half by unsigned parts of the twiddle (two 4-bit nibbles and the next 6 bits),
one stage for the sub-products and one for their sums, in which the twiddle's
sign bit subtracts a shifted copy of the data half. It splits the complex sums
at bit 17 with the carry of the lower part added a stage later. The power is formed from
partial products of 9-bit halves by 4 or 5-bit parts, summed in the next stage. The drift products
are formed from halves of the drift, the new sum of a cell is formed in two
16-bit halves with the upper one ready for both carries, and the peak search
sums its cells in 16-bit segments and makes its wide compares in 16-bit digits
that are joined afterwards. The snapshot holds the slot of the next sample
one-hot, so placing a sample in the staged word needs no decode of the count. Operands that load many gates (the FFT twiddles and positions,
the cells and bins entering the peak search, its block end flags) are
registered in copies that carry the ``keep`` attribute, because synthesis would
otherwise join equal registers and restore the load.

The search sequencer registers the decodes that steer the FFT feed one cycle
ahead, from the values that the position, the frame count and the state take
next, so the frame control starts from registers rather than from comparators.
These decode registers are set in every cycle rather than held. The row
memory's read address and the tag select are driven by their own copies of the
position and the read half.

Clock gating
------------

The search core and the capture run on gated clocks, so their registers and
memories see no clock edge while the engine is idle. Each clock comes from a
``csh_clock_gate`` on the core clock. Its enable is sampled while the clock is
low, so a register behind a gate takes the edge at the end of a cycle exactly
when the enable is high in that cycle.

=================  ===========================================  ===============================================
Clock              Registers and memories                       Enabled in a cycle in which
=================  ===========================================  ===============================================
Core clock         MAC array, row memory, FFT pipelines,        ``search_start_i``, ``abort_i`` or ``busy_o``
                   accumulation banks, peak search              is high, ``rst_ni`` is low, or the cycle is
                                                                one of the 255 after ``busy_o`` falls or
                                                                ``rst_ni`` rises
Snapshot clock     Snapshot banks, staged word, captured        the core clock is enabled, or ``cap_start_i``
                   count, storage width, slot                   or ``cap_valid_i`` is high
Capture clock      All of ``csh_acq_capture`` except the        the capture is armed by a START, waiting or
                   round pipeline                               active, ``rst_ni`` is low, or the cycle is
                                                                one of the 15 after the capture stops or
                                                                ``rst_ni`` rises
=================  ===========================================  ===============================================

The registers, the engine's state, its configuration and results, the search
sequencer (which takes ``search_start_i``), the code memory, the detection, the
handoff, the round pipeline of the capture (the step counter behind each round
start) and the counters that hold each clock on after its unit goes idle all
run on the free core clock.

The 255 cycles after a search or an abort are longer than the deepest path
through the core's pipelines, the 174 cycles of the FFT and its power and the
accumulation and peak stages behind them. The 15 cycles after a capture cover
the steps that follow the last round's decision and the output registers.
Every register behind a gate has therefore reached the value that it would
hold with a free clock before its clock stops, and it keeps that value while
the inputs of the unit are still. The exceptions are pipeline registers that
copy the configuration or the captured count in every cycle (the window limits
of the MAC array, for example). They may hold older values while the clock is
stopped and are loaded again in the set-up cycles of the next search, before
any item enters the MAC array. The snapshot changes only on a capture strobe
or a read of the MAC array, and its clock runs in every such cycle. The
outputs and results of the core and the capture are the same, cycle for cycle,
as with free clocks.

A round that starts while the capture clock is stopped is not loaded into the
round sample registers. Their old contents are never compared, because only
rounds that start after the START are compared, and those are loaded. An
ABORT in state 1 or 2 clears the capture's record that a round started after
the START, so the rule holds for a START that follows in the same round.

``csh_acq_search`` and ``csh_acq_capture`` each have a ``test_en_i`` input that
holds their gated clocks on. ``csh_acq`` ties both to 0, because the block has
no scan chains.

Synthesis builds each gate from its model, a latch open while the clock is low
and an AND gate, because the synthesis settings bar the kit's integrated clock
gate cells. The gated clocks need no constraint of their own, since timing
follows the core clock through the AND gate, and the registers behind the gates
and the latch inputs are timed against it.

Code epochs inside the coherent window
--------------------------------------

Every hypothesis block starts its coherent window at its own assumed code
epoch. The replica is never rotated. Instead the snapshot read address is
offset by the block's code phase, so a secondary-code or data sign change can
only fall on a window boundary. The capture takes one millisecond more than
the noncoherent length to leave room for the largest offset.

Without this rule a 2,046-chip B1I signal at 0 Hz with its epoch in mid-window
and the secondary code 00000100110101001110 changes sign inside the window in 8
of 10 milliseconds. The 0 Hz bin then collects a power of 2.0 of 10 while the
bins at ±750 Hz collect 4.4 each, so the search reports a Doppler error of
750 Hz even without noise.

Search sequencing
-----------------

STATE in ACQ_STATUS follows one search. A START is accepted only in state 0
(idle), and its configuration is copied whole, so the registers can be written
for the next search at any time.

======  ===========  ========================================================  =====================
STATE   Name         Work                                                      Leaves when
======  ===========  ========================================================  =====================
0       idle         Nothing                                                   START accepted
1       wait         Compares every round with the start index                 ``cap_start_i``
2       capture      Takes ``N*D`` rounds into ``N`` snapshot samples          last sample offered
3       search       The core runs on the snapshot                             core ``done_o``
4       detect       Detection decision                                        decision ready
5       handoff      Handoff values computed, then sent                        handoff answered
6       record       Record offered to the ring DMA                            ring takes it
7       abort        Waits until the core is not busy                          core not busy
======  ===========  ========================================================  =====================

The engine is idle from the cycle after the first cycle of state 7 in which
the core is not busy. The core is idle in states 1 and 2 and stops in the
cycle after an abort in state 3 (Search timing), so the engine is in state 7
for exactly one cycle after every ABORT that ends a search. For an ABORT write
with its request in cycle ``U`` (interface specification, Register access
timing), a read of ACQ_STATUS that samples it in ``U + 2`` returns STATE 7 and
one that samples it in ``U + 3`` or later returns 0.

``search_start_i`` pulses in the cycle after the last snapshot sample. The core
gets this configuration, held from the START until the engine is idle again:

================  =============================================================
Core field        Value
================  =============================================================
code_len_m1, boc  LEN_M1 and BOC
spms              From the supported codes table
snap_narrow       Set when ``spms`` is 20,460
noncoh_m1         NONCOH_M1
hyp_first         HYP_FIRST when WINDOWED is set, else 0
hyp_count_m1      HYP_COUNT_M1 when WINDOWED is set, else ``spms - 1``
drift_en          DRIFT
drift_per_bin     DRIFT_PER_BIN
================  =============================================================

When the core's ``done_o`` is high in cycle ``T`` its result is registered, and
the detection decision is ready in cycle ``T + 7``. Without a handoff the record
is offered from cycle ``T + 8``. With a handoff the steps below take fixed
cycles up to the request, and the record is offered three cycles after the
channel manager answers. The record stays offered until the ring DMA takes
it. When the ring DMA takes the record in cycle ``k``, ``acq_done`` pulses
in ``k + 1``, and from ``k + 1`` the engine is idle and ACQ_STATUS shows the
record's DETECTED, INVALID and HANDOFF and SEARCHES counts the record. A read
of ACQ_STATUS answered in ``k + 2`` or later returns these values, and one
answered in ``k + 1`` still returns the earlier ones.

The ring DMA takes the record at once, whether it writes or drops it, unless
the acquisition ring had a pointer change in one of the two cycles before or
would admit the record into its full queue (ring DMA chapter, Record
sources). A record dropped at a full, disabled or
stopped acquisition ring is counted in that ring's drop count, and
``acq_done`` pulses all the same. The handoff has already been made by then,
so a full ring never stops one.

Detection
---------

With the core's ``peak_mag``, ``cell_count`` and ``cell_sum`` and the
threshold ``t`` (ACQ_THRESHOLD, unsigned with 4 fractional bits), a search
detects when

``peak_mag * cell_count * 16 >= t * cell_sum``

as unsigned integers and ``cell_count`` is not 0, that is when the peak is at
least ``t / 16`` times the mean of all cells. A search that reports no cells
never detects. Both products are formed exactly by pipelined multipliers of
8-bit digits, each digit product split into two 8 by 4 bit products, and
compared as 64-bit values in one stage, so no division is made. The
decision is made for every search, also when the capture was invalid.

Record
------

One record of five words is offered per search that is not aborted. Its
fields and the handoff results are given in the interface specification
(Acquisition record). ``acq_handoff`` pulses together with ``acq_done`` when
the handoff result is busy, refused or late.

Handoff
-------

A handoff is tried when HANDOFF is set, the search detected and the capture was
not invalid. Let ``h`` be ``peak_hyp``, ``b`` be ``peak_bin``,
``L = LEN_M1 + 1``, ``c`` the samples per chip (2, or 4 with BOC) and ``r0``
the record index. The handoff values are, with every step exact unless it
says otherwise:

1. ``carr_freq = (CENTRE + b * 26,240) mod 2^32``. The constant is 250 Hz in
   carrier word units, 250 / 40.92 MHz * 2^32 = 26,240.03, rounded.
2. ``aid = floor((carr_freq_s * AID + 2^31) / 2^32)``, where ``carr_freq_s`` is
   ``carr_freq`` read as a signed value and AID is unsigned. This is the only
   rounding (to nearest, halves up).
3. ``code_freq = (CODE_FREQ + aid) mod 2^32``.
4. ``delta = (NONCOH_M1 + 2) * 40,920 + MARGIN`` rounds, and
   ``start_index = (r0 + delta) mod 2^48``, which is MARGIN rounds after the
   last captured round.
5. ``phi = (spms - h) * 2^32 / c + delta * code_freq``, an integer in units of
   2^-32 chip, then ``start_chip = floor(phi / 2^32) mod L`` and
   ``start_frac = phi mod 2^32``.

Hypothesis ``h`` puts the code epoch at round ``r0 + h*D``, the first round of
snapshot sample ``h``. A signal whose epoch falls within ``D/2`` rounds of
that round peaks at ``h``, because the integrate and dump is centred there. At
round ``r0`` the code is then ``L - h/c`` chips into its period, which is the
first term of ``phi``, and the code advances ``code_freq`` in units of 2^-32
chip per round. The modulo of step 5 is made by 17 conditional subtractions of
``L * 2^k`` for ``k`` from 16 down to 0, one per cycle.

The values are ready 40 cycles after ``T``. In that cycle (``T + 40``) the
index ``R`` of the current round is read, and when ``start_index - R`` (48-bit
two's complement) is less than 8 the handoff is late: nothing is sent, and the
record is offered from ``T + 45``. Otherwise ``handoff_valid_o`` is high from
``T + 42`` with ``chan`` = ACQ_HANDOFF_CHAN and the five values, until the
channel manager answers. ACQ_HO_INDEX, ACQ_HO_CHIP, ACQ_HO_FRAC, ACQ_HO_CARR
and ACQ_HO_CODE take the values of every handoff that was tried, late ones
included, two cycles after the answer.

The multipliers form 8 by 8-bit digit products in their first stage, because
synthesis closes every product with a ripple adder, and add them in 16-bit
columns in the second. Their operands, the capture's shift and rounding term
and the snapshot's narrow flag are registered in copies that carry the
``keep`` attribute, each copy loading only part of the gates. The reduction step and the lateness test
split their subtractions in two halves and form the upper half for both
borrows of the lower one. The round index is registered in the cycle it is
read (``T + 40``) and compared in the next.

The channel manager serves the handoff like a COMMIT of the channel's shadow
row in which ``start_index``, ``start_chip``, ``start_frac``, ``carr_freq`` and
``code_freq`` are replaced by the handoff's, ``load_freq`` is set and
``disable_ch`` is cleared, but only when the channel is idle with no commit
pending (see the channel manager chapter). The shadow row itself is not
changed. The channel then starts in pre-roll at ``start_index`` with those
values, as any commit does, and its carrier phase is not written.

The channel's state and pending flag are checked in a cycle that the interface
chapter fixes (Configuration banks and commits), and the answer always agrees
with the lane. A handoff answered started is taken by the lane after every
pass that carries out an earlier disable now, so it arms the channel and
starts it. A handoff answered busy or refused sends nothing. A disable now of
an idle channel changes nothing, so a handoff that follows it starts the
channel.

Errors, aborts and resets
-------------------------

==================================================  ===========================================
Case                                                Outcome
==================================================  ===========================================
START while STATE is not 0                          SLVERR, nothing changes
START with a refused configuration                  SLVERR, nothing changes (see the registers)
CODE_MEM write while STATE is not 0                 SLVERR, nothing changes
Band fault or invalid sample during the capture     Record flag ``invalid``, no handoff
Blanked sample during the capture                   Counted, contributes 0, flag ``blanked``
Start index already passed at the START             Capture starts at once, flag ``late_start``
ABORT in STATE 1 or 2                               Capture stops at once. The core's
                                                    ``abort_i`` pulses and the engine waits in
                                                    STATE 7 until the core is not busy, then is
                                                    idle. No record, no interrupt
ABORT in STATE 3                                    As above, unless the core reports done in
                                                    the same cycle, when the search completes
ABORT in STATE 0, 4, 5, 6 or 7                      No effect, the write is answered OKAY
Handoff channel busy, row refused or start late     Record ``ho_result`` 2, 3 or 4,
                                                    ``acq_handoff`` with ``acq_done``
Acquisition ring full when the record is ready      Record dropped and counted by the ring DMA,
                                                    handoff already made
Core reset in mid-search                            Everything of the unit returns to its reset
                                                    values, the search is lost, no record
Register access in the first cycle after reset      Served normally, answered in the next cycle
==================================================  ===========================================

A core reset also resets the channel manager and the lanes, so a channel that a
handoff had armed is idle afterwards.

Verification
------------

The unit testbench (``make test-acq``) runs the small build. It drives the
round sample bus with a random code at a chosen code epoch and Doppler, plus
noise, and checks every snapshot sample offered to the core against a model
of the capture arithmetic above (carrier table computed from
its definition, requantization, blanked and invalid samples). It checks the
record word by word against the core's result and the configuration, the
second peak's bin also at its bits of word 4 with the rest of that word 0, the
detection flag against the rule computed from the record's numbers, the peak
against the signal's hypothesis and bin, and the handoff request and the
ACQ_HO registers against a model of the handoff arithmetic. It also checks the
cycles stated above: ``cap_start_i`` in slot 4 and every sample in slot 9, the
record offered at ``T + 8`` without a handoff and at ``T + 45`` after a late
one, the request at ``T + 42`` and the record three cycles after the answer,
the late decision from the round index at ``T + 40``, STATE 7 read two cycles
after an ABORT request in states 1 and 2 and STATE 0 read three cycles after
it, and ACQ_CAP_INDEX read in slot 3 (0) and slot 4 (``r0``) of the capture's
first round. The cases are a
detection handed off to an idle channel, busy and refused answers, a late
handoff in a window that wraps to hypothesis 0, a full search without
detection over a capture with invalid and blanked samples (the cell count of
every search is checked against the hypotheses searched), late and immediate
starts, a stalled ring, aborts in states 1, 2 and 3, aborts in every slot of
the last round of a snapshot sample (slot 4 for snapshot samples 2 to 6, and
every slot for sample 3) after which no sample and no done may follow, a BOC
code at ``D`` of
10, a 10,230-chip code at ``D`` of 2 in 1-bit storage, three noncoherent
milliseconds, every refused START, the register resets, strobes and illegal
accesses, and a core reset in mid-search followed by an access in the first
cycle after it. Every read of SEARCHES and ACQ_CAP_BLANKED is compared with
the records taken and the blanked rounds counted up to the cycle given above.
SEARCHES is read with the answer one and two cycles after the ring takes a
record, and ACQ_CAP_BLANKED back to back across the blanked rounds. The search
core is the real one, and the channel manager and the ring DMA are stand-ins in
the testbench that answer after random waits.
The 2,046-chip and 5,115-chip cases, DRIFT and noncoherent sums beyond three
milliseconds are not run by this test.

The search core's testbenches (``make test-acq_search`` on the large build and
``make test-acq_search_small`` on the small one) check every result field
against the model for each case. Beside the core under test, whose clocks are
gated, they run a second core with ``test_en_i`` high, whose clocks never stop,
on the same inputs, and compare ``busy_o``, ``done_o`` and ``result_o`` of the
two in every cycle. They fail on any difference, and also when the core clock
of the first never stopped. ``make test-acq`` runs a second capture in the
same way, with ``test_en_i`` high and the engine's own arm, stop and
configuration, and compares every output of the two captures in every cycle,
with the same two failures.

The channel manager's side of the handoff has its own testbench (``make
test-chan_handoff``). With fake lanes that take commits after 0 to 12 cycles,
it checks handoffs to idle channels in both lanes (the committed row equals
the shadow row with the handoff's fields, the answer comes in the cycle the
lane takes the commit, and the shadow row reads back unchanged), busy answers
for channels in each other state and with a commit pending, refused answers
for a start chip past the code and a code rate of 2^31, a row never written,
a host COMMIT and a handoff in the same cycle (the COMMIT goes first), and a
host read that arrives during a handoff and is served after it. Alongside, it
joins the host interface, a one-lane channel manager and a real lane. A disable
now of an idle, an armed and a tracking channel is written at handshake cycles
spread over two rounds before the channel's pass, and a handoff to the same
channel is offered 2 to 30 cycles after each, 450 cases in all. The answer is
compared with the one that the check cycle and the status rule of the
interface chapter give, and the channel's state and generation afterwards with
the answer. Every idle case started, and the armed and tracking cases were
answered busy when checked before the status change (108 each) and started
after it (42 each), always as the lane did.
