Code generator
==============

``csh_code_gen`` produces the five code taps (VE, E, P, L and VL) of every
pass of a correlator lane. Each lane instantiates one generator, shared by its
14 slots in time. For each slot the generator holds the two code banks, a
window of three chips around the prompt chip and the two shift registers that
produce the next chip. The lane sends at most one request per cycle and one
request per slot per round, and the generator answers each request exactly
``CODEGEN_LAT`` (3) cycles later with the taps of the request's sample. The
same request updates the slot's state for the next sample.

The chip sequence, the tap rule and the moments at which the window is seeded
are specified in the interface specification ("Code sequence and taps" and
"Code epochs and dumps"). This chapter describes how the generator implements
them and the rules it adds where the specification is silent.

Ports
-----

============  =====  ==============  ==========================================================
Port          Dir    Type            Description
============  =====  ==============  ==========================================================
clk_i         in     logic           Core clock
rst_ni        in     logic           Core reset, active low
wr_valid_i    in     logic           Bank write
wr_i          in     codegen_wr_t    Slot, bank and the code part of the configuration
req_valid_i   in     logic           Request of one pass
req_i         in     codegen_req_t   Slot, bank, advance, epoch, start, reseed, chip, fraction
rsp_valid_o   out    logic           ``req_valid_i`` of three cycles before
rsp_o         out    codegen_rsp_t   Slot of the request and its five taps
============  =====  ==============  ==========================================================

The module has no parameters. A bank write stores the whole code part of one
bank of one slot in one cycle. The lane must not write a bank of slot ``k`` in
the cycle of a request of slot ``k``, in which the request reads the banks, or
in the cycle after it. The correlator lane
takes commits 12 and 13 cycles after a slot's head read and sends the slot's
request 6 cycles after it, so its writes never meet a request of the same
slot.

Request fields
~~~~~~~~~~~~~~

==========  ========================================================================
Field       Use
==========  ========================================================================
slot        Slot of the pass, also returned in ``rsp_o.slot``
bank        Active bank after this pass. New chips are generated from it.
advance     The code NCO carried into the next chip, so the window shifts
epoch       The prompt enters chip 0 at ``r + 1``. Not used by the generator.
start       Epoch that ends pre-roll: seed the window, chip ``n-1`` unknown
reseed      Epoch at which a commit applies: seed the window, keep the old chip ``n``
chip        Prompt chip index of sample ``r + 1``
frac        ``code_frac[31:24]`` of sample ``r``
==========  ========================================================================

The generator keeps no chip counter. The index of every new lookahead chip is
derived from ``chip``: it is ``chip + 1``, or 0 when ``chip`` equals
``len_m1`` of the active bank. ``epoch`` carries nothing the generator needs,
because the lookahead chip 0 of the next period is generated one chip ahead
of its epoch from the same bank. Where a commit applies, ``reseed`` replaces
it.

Pipeline
--------

=======  ============  =========================================================================
Stage    Cycle         Work
=======  ============  =========================================================================
0        ``t``         Read of the slot's window and registers and of both banks of the slot,
                       registered with the request
1        ``t + 1``     Selection of the request's bank. Index of the next chip and whether it
                       loads ``init0`` or ``init1``. Secondary index and the two secondary bits.
                       Tap offsets of the bank of chip ``n``, clamped.
2        ``t + 2``     Register step or load, chip value, new window. Write-back of the slot
                       state at the end of the cycle. The five taps from the old window.
out      ``t + 3``     ``rsp_valid_o`` and ``rsp_o`` from registers
=======  ============  =========================================================================

Stage 0 holds only the register-file reads, because the request's bank is
known late in the lane's cycle and the arrays are therefore read for both
banks by slot alone. Stage 1 holds the bank selection and small compares. The
secondary bit is looked up for both possible indices while the chip index
settles. Stage 2
holds one register step, a reload multiplexer, a 25-bit parity for the output
and the tap adds. A seed needs two chips, chip 0 and chip 1, but only one
step: chip 0 is the output of ``init0`` itself, and chip 1 is one step (or an
``init1`` load when ``seg_chip`` is 1) from ``init0``.

The state of a slot is read in stage 0 and written back at the edge that ends
stage 2, so the read-to-write depth is three cycles. The next request of the
slot comes at least 14 cycles after the last one and reads the written state,
and no bypass exists. The assertions ``WriteBackOwnSlot`` and
``SlotTwiceInRound`` check both halves of this.

Stage 2 works from copies of the bank fields it needs, taken in stage 1. A
bank write is therefore allowed in stages 1 and 2 of a request of the same
slot, although the lane keeps to the stricter rule above.

Storage
-------

All arrays are ``csh_regfile`` instances with one write port. The bank arrays
have 28 entries, addressed by ``{slot, bank}``, and two read ports, one for each
bank. The slot arrays have 14 and one read port. The read data of stage 0 is
held in 922 flops (both banks of every bank array, the window and the
registers).

================  =======  =====  ======  =====================================================
Array             Entries  Bits   Total   Contents
================  =======  =====  ======  =====================================================
u_cfg_lfsr_a      28       106    2,968   Register A: form, length, taps, mask, init0, init1
u_cfg_lfsr_b      28       106    2,968   Register B, the same fields
u_cfg_seq         28       37     1,036   len_m1, seg_en, seg_chip, sec_en, sec_len_m1
u_cfg_sec         28       128    3,584   sec_code
u_cfg_tap         28       51     1,428   boc and the five tap offsets
u_window          14       16     224     Chips n-1, n, n+1 (known, bank, value), secondary
                                          index of the lookahead chip's period. Reset to 0.
u_regs            14       50     700     Registers A and B of the lookahead chip
================  =======  =====  ======  =====================================================

``code.src`` is not stored. Memory codes are not built, and a bank with
``src = 1`` runs as an LFSR code, as the interface specification states.

The registers of a slot hold the state that produced the lookahead chip
``n + 1``. An advance computes the chip after it from that state, by a step or
by a load of ``init0`` (chip 0) or ``init1`` (the segment chip), and stores
the new state. The secondary index stored with the window is the period
index of the lookahead chip. It advances when a chip 0 is generated, wrapping
after ``sec_len_m1``, and restarts at 0 at every seed.

Window and taps
---------------

Each window chip carries ``known``, ``bank`` and its value, which already
includes the secondary bit of its period. The three cases of an update are:

=========  =====================  =====================  =============================
Update     Chip n-1               Chip n                 Chip n+1
=========  =====================  =====================  =============================
start      old chip n, unknown    ``c[0]``, req bank     ``c[1]``, req bank
reseed     old chip n, old tag    ``c[0]``, req bank     ``c[1]``, req bank
advance    old chip n             old chip n+1           next chip, req bank
=========  =====================  =====================  =============================

Without ``advance``, ``start`` or ``reseed`` the state is not written. A new
lookahead chip made by an advance is known only when the old lookahead chip
was, so a slot that has not been seeded since reset never shows a known chip.

For tap ``k`` the offset of the bank of chip ``n`` is clamped to -256 to +256
and added to ``frac`` as an 11-bit signed sum ``x``. The sign bit of ``x``
selects chip ``n-1``, otherwise bit 8 selects chip ``n+1``, otherwise chip
``n`` is read. The tap is on when that chip is known and its bank equals the
bank of chip ``n``. Its sign is the chip value, inverted when the bank of chip
``n`` has ``boc`` set and bit 7 of ``x`` is set. ``tap_val_t`` gives ``on`` and
``neg``, and ``neg`` is 0 whenever ``on`` is 0.

The offsets and ``boc`` are taken from the bank of chip ``n``, not from
``req_i.bank``. The two differ only in the last sample of a period at whose
end a commit applies, whose taps still belong to the old code.

Rules added to the specification
--------------------------------

* A register of ``len_m1 + 1`` stages ignores ``taps``, ``out_mask``,
  ``init0`` and ``init1`` bits at and above its length. A ``len_m1`` above 24
  gives 25 stages.
* ``init0`` takes precedence at chip 0, so ``seg_chip = 0`` has no effect, and
  a ``seg_chip`` above ``len_m1`` is never reached. ``seg_chip`` is ignored
  while ``seg_en`` is clear.
* Bits of ``sec_code`` above ``sec_len_m1`` are never used.
* A code of one chip (``len_m1 = 0``) generates chip 0 on every advance and
  advances the secondary index on each.
* A request with both ``start`` and ``reseed`` (a commit armed during
  pre-roll) acts as a start from the request's bank.
* The taps of a slot in pre-roll or idle are computed from whatever window the
  slot holds and have no meaning. A slot not seeded since reset reads all taps
  as 0.
* Bank contents are not reset.

Assertions
----------

=======================  =======================================================================
Assertion                Checks
=======================  =======================================================================
RspValidFollowsReq       ``rsp_valid_o`` equals ``req_valid_i`` of three cycles before
RspSlotFollowsReq        ``rsp_o.slot`` equals the request's slot of three cycles before
RspIdleAfterReset        No response in the first three cycles after reset
SlotTwiceInRound         No slot is requested twice within 14 cycles
WriteBackOwnSlot         State is written back only for the slot requested two cycles before
WriteToSlotInFlight      No bank write to a slot in its request cycle or the cycle after
SeedAtEpoch              ``start`` and ``reseed`` come with ``advance`` and ``epoch``
EpochOnAdvance           ``epoch`` comes with ``advance``
EpochAtChipZero          On an advance, ``epoch`` is set exactly when ``chip`` is 0
AheadChipInCode          On an advance, ``chip`` is within ``len_m1`` of the active bank
WindowKnownInOrder       A known chip ``n-1`` implies a known chip ``n``, and ``n`` implies ``n+1``
SeedFillsWindow          A seed leaves chips ``n`` and ``n+1`` known and of the request's bank
ReseedKeepsOldChip       A reseed keeps the old chip ``n``, with its bank, as chip ``n-1``
=======================  =======================================================================

The known-value checks (``ReqKnown``, ``WrKnown``, ``RspKnown`` and the valid
bits), the slot range checks and three covers (start, reseed, segment chip at
the end of the code) complete the list.

Verification
------------

The unit test ``dv/unit/code_gen`` (``make test-code_gen``) drives the
generator as a lane does, one slot per cycle, with a code NCO per slot in the
testbench, and compares every response with a model of the taps written from
the interface specification. The model reads each chip from the expected
sequence of the bank's code, so it holds no register state of its own. The
test also checks the response slot and timing of every request and that every
slot not started since reset reads zero taps, including the request in the
first cycle after each reset.

The generator script ``gen_codes.py`` builds every sequence twice, once by
stepping the registers as the specification describes and once with galois
(Fibonacci registers as ``galois.FLFSR`` streams read at the masked stages,
Galois registers as powers of ``x`` in GF(2^n)), and stops when the two
differ. It also checks the GPS C/A settings against the published first ten
chips of PRN 1 to 3 (octal 1440, 1620 and 1710). The E2 and E6 polynomials
are those of "Towards Navigation Based on 120 Satellites: Analyzing the New
Signals", chapter 4. The initial states are chosen by the script, because
that document's tables do not give them in a usable form.

==============  ================================================  ===========================
Slot            Code                                              Checks
==============  ================================================  ===========================
0               E2-style, 2,046 chips of two 11-stage registers   20-bit secondary code,
                with phase-selected output                        captured for its polynomial
1               E6-style, 10,230 chips: 8,190 then 2,040 chips    Segment switch, taps of
                of two 13-stage registers, ``init1`` one bit      ±1 chip
                apart in register A
2               GPS C/A PRN 1 (G2 output mask), 1,023 chips       Real chip rate, captured
3               GPS C/A PRN 2 with the 20-bit secondary code      Full secondary cycle
4               E2-style with BOC(1,1)                            Half-chip sign
5               2,046 chips with ``seg_chip = len_m1``, code      Segment chip next to the
                frequency 2^31 - 1                                wrap at the highest rate
6               E2-style, re-coded with only register B's         Re-seed, late taps across
                ``init0`` changed, then back to the first code    the bank change, offsets of
                with other offsets and BOC                        the old bank at the epoch
7               E6-style, re-coded with only the segment          Re-seed of a segmented code
                initial states changed, then back
8               One 13-stage Galois register, 8,191 chips         Galois form, captured
9               One 11-stage Fibonacci register, 2,047 chips      Captured
10              25-stage Fibonacci and Galois registers,          Full width, 128-bit
                16,384 chips, advance on 15 of 16 samples         secondary code, captured
11              2,046-chip code with stray bits above the         Stop and restart on another
                register length, then a C/A code                  bank from a stale window
12              C/A PRN 1 re-coded in pre-roll to PRN 3 with      Start and reseed together,
                BOC and offsets of -512 to 511                    clamping, slow code rate
13              20-chip code of 5 and 4 stages, ``seg_chip = 1``  Segment load in a seed, many
                                                                  periods
==============  ================================================  ===========================

After 46,000 rounds the test resets the generator in the middle of a round,
sends a request in the first cycle after the reset and restarts three slots,
one of them on a 20-chip code with a 5-bit secondary code and stray
``sec_code`` bits above it. The run checks about 650,000 tracked samples.

For five slots the testbench records the prompt tap of the first sample of
each of the first 64 to 160 chips of the first period after the start, as
returned by the generator. ``check_bm.py`` recovers the minimal polynomial of
each stream with ``galois.berlekamp_massey`` and requires it to equal the
characteristic polynomial that the programmed taps give: the single registers
of slots 8 and 9, the product of both registers for slots 0, 2 and 10 (degrees
22, 20 and 50). The testbench runs this script at the end and fails when it
fails.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

The following one-line faults were applied by hand to copies of the RTL and
run against the unit test. They are deliberate test bugs, kept out of the
product and out of the project's mutant table.

======================================================  ==================================
Fault                                                   Result
======================================================  ==================================
Window read from the next slot                          Caught, most samples fail
Registers read from the next slot                       Caught
Window written back to the next slot                    Caught
Banks read from the other bank                          Caught
Reseed treated as an advance                            Caught
Secondary index never advances                          Caught
Secondary index wraps at 128 instead of its length      Caught
Seeded chip 0 without its secondary bit                 Caught
BOC sign from bit 6 instead of bit 7                    Caught
Offsets not clamped                                     Caught
Chip n+1 selected by bit 9 instead of bit 8             Caught
Galois feedback from bit 24 instead of the top stage    Caught
Offsets taken from the request's bank                   Caught, one sample
Segment load skipped in a seed                          Caught
Segment load without ``seg_en``                         Caught
No bank comparison in the tap                           Caught
Register bits above the length not cleared              Caught
Reseed marks chip n-1 unknown                           Not seen at the taps, because that
                                                        tap reads 0 either way. The
                                                        assertion ReseedKeepsOldChip fails.
New lookahead chip always known                         Not seen, because it changes only
                                                        the taps of slots that are not
                                                        tracking
======================================================  ==================================

Limits of the test
~~~~~~~~~~~~~~~~~~

The test does not check the taps of slots in pre-roll or idle, whose values
have no meaning. It does not cover ``len_m1 = 0``, ``seg_chip = 0`` or a
``len_m1`` of a register above 24. The lane's own use of the generator is
tested with the lane.
