Code generator
==============

``csh_code_gen`` produces the five code taps (VE, E, P, L and VL) of every
pass of a correlator lane. Each lane instantiates one generator, shared by its
14 slots in time. For each slot the generator holds the two code banks, a
window of three chips around the prompt chip and the two shift registers that
produce the next chip. Memory codes are read from the lane's code RAM
(``csh_lane_code_ram``), one word per chip step in the slot's own RAM cycle. The lane sends at most one request per cycle and one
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
req_i         in     codegen_req_t   Slot, bank, advance, epoch, start, reseed, alignment,
                                     chip, fraction
rsp_valid_o   out    logic           ``req_valid_i`` of three cycles before
rsp_o         out    codegen_rsp_t   Slot of the request and its five taps
ram_rd_o      out    logic           Code RAM read in stage 1
ram_slot_o    out    slot_t          Slot of the read, the slot of stage 1
ram_word_o    out    code_word_t     Word of the read, bits 12:5 of the next chip index
ram_rdata_i   in     code_chips_t    Word read, one cycle after ``ram_rd_o``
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
align       Epoch at which a secondary alignment applies: the period starting at
            ``r + 1`` gets the index ``sec_index``
sec_index   Secondary index of the alignment, used only with ``align``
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
0        ``t``         Read of the slot's window and registers, of the request's bank and of
                       the tap offsets of both banks, registered with the request
1        ``t + 1``     Index of the next chip and whether it loads ``init0`` or ``init1``.
                       Secondary index, the two secondary bits and the prompt's correction
                       for an alignment. Tap offsets of the bank
                       of chip ``n``, clamped. Code RAM read of the next chip's word for a
                       memory code.
2        ``t + 2``     Register step or load, or the chip's bit of the word read, chip value,
                       new window. Write-back of the slot state at the end of the cycle. The
                       five taps from the old window.
out      ``t + 3``     ``rsp_valid_o`` and ``rsp_o`` from registers
=======  ============  =========================================================================

Stage 0 holds only the register-file reads. The lane forms the request's bank
from flops of its stage 6, so the code fields are read for that bank alone.
The tap offsets belong to the bank of chip ``n``, which is known only from the
window read in the same cycle, so both banks of them are read and stage 1
selects one. Stage 1 holds that selection and small compares. Every compare
and increment of the stage starts from its registers, and the results are
selected last, so none waits for another. The next chip index is ``chip + 1``,
1 after a seed or 0 at the end of the code, and the segment compare tests
``seg_chip`` against ``chip + 1`` bit by bit without an adder. The secondary
index has three candidates (0, the alignment's ``sec_index`` and the window's
index), and the secondary bits of each candidate and of its successor are
looked up from the code and from a rotated copy of it while the chip index
settles. Stage 2 holds one register step, a reload multiplexer, a 25-bit
parity for the output and the tap adds. A seed needs two chips, chip 0 and
chip 1, but only one step: chip 0 is the output of ``init0`` itself, and
chip 1 is one step (or an ``init1`` load when ``seg_chip`` is 1) from
``init0``.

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
have 28 entries, addressed by ``{slot, bank}``, and one read port at the
request's bank, except ``u_cfg_tap``, which has one read port for each bank.
The slot arrays have 14 entries and one read port. The read data of stage 0
is held in 546 flops (one bank of the code fields, both banks of the tap
offsets, the window and the registers).

================  =======  =====  ======  =====================================================
Array             Entries  Bits   Total   Contents
================  =======  =====  ======  =====================================================
u_cfg_lfsr_a      28       106    2,968   Register A: form, length, taps, mask, init0, init1
u_cfg_lfsr_b      28       106    2,968   Register B, the same fields
u_cfg_seq         28       38     1,064   src, len_m1, seg_en, seg_chip, sec_en, sec_len_m1
u_cfg_sec         28       128    3,584   sec_code
u_cfg_tap         28       51     1,428   boc and the five tap offsets
u_window          14       16     224     Chips n-1, n, n+1 (known, bank, value), secondary
                                          index of the lookahead chip's period. Reset to 0.
u_regs            14       50     700     Registers A and B of the lookahead chip
================  =======  =====  ======  =====================================================

The arrays and the pipeline sit in three modules below ``csh_code_gen``, which
holds only their connections and the checks of its ports.

=========================  ==============================================================
Module                     Contents
=========================  ==============================================================
csh_code_gen_lfsr_cfg      ``u_cfg_lfsr_a`` and ``u_cfg_lfsr_b`` with their stage 1 copies
csh_code_gen_seq_cfg       ``u_cfg_seq``, ``u_cfg_sec`` and ``u_cfg_tap`` with their stage 1 copies
csh_code_gen_step          ``u_window``, ``u_regs``, stages 1 and 2 and the response register
csh_code_gen_pkg           Bank count and the sequence and tap field types
=========================  ==============================================================

Memory codes
------------

A bank with ``src`` set takes its chips from the slot's page of the lane's code
RAM instead of from the registers. In stage 1 the generator reads the word that
holds the next lookahead chip, ``{slot, ahead[12:5]}``, whenever the request
advances or seeds. Stage 2 takes bit ``ahead[4:0]`` of the word as the new
lookahead chip, and at a seed bit 0 as chip 0, because a seed reads word 0,
which holds chips 0 and 1. The secondary bit, the bank tag and the window update
are those of an LFSR code, and the registers still step and are written back,
but their output is not used. A commit between an LFSR bank and a memory bank
changes the source at the re-seed, since stage 1 selects ``src`` from the
request's bank.

Stage 1 of slot ``k`` is the slot's RAM cycle, in which the code RAM serves
slot ``k`` alone (see the correlator lane chapter). The read needs no
arbitration and never waits. Slots that are idle send no advancing request, so
a host access that the RAM carries out in their cycle never meets a read, which
the RAM checks with ``HostMeetsRead``.

The registers of a slot hold the state that produced the lookahead chip
``n + 1``. An advance computes the chip after it from that state, by a step or
by a load of ``init0`` (chip 0) or ``init1`` (the segment chip), and stores
the new state. The secondary index stored with the window is the period
index of the lookahead chip. It advances when a chip 0 is generated, wrapping
after ``sec_len_m1``, and restarts at 0 at every seed.

An alignment sets the index of the period that starts at its epoch. At that
request the lookahead chip, chip 0 of the new period, has already been made
under the counted index, one chip before the epoch. Stage 1 reads the
secondary bits of the counted index and of ``sec_index`` and stage 2 inverts
the chip's value as it becomes chip ``n`` when the two differ. Chip 1 and
later chips are made from ``sec_index`` onward, and chip ``n-1`` keeps the
value of its own period. The taps of the samples before the epoch that read
chip 0 as chip ``n+1`` keep the counted index, as the correlator lane
chapter states.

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
* A seed (``start`` or ``reseed``) restarts the secondary index at 0 and
  ignores ``align`` in the same request.
* An alignment whose ``sec_index`` is above ``sec_len_m1`` of the request's
  bank sets the index to 0.
* The taps of a slot in pre-roll or idle are computed from whatever window the
  slot holds and have no meaning. A slot not seeded since reset reads all taps
  as 0.
* Bank contents are not reset.
* A memory code with ``len_m1`` above 8,191 reads chip ``k`` from bit
  ``k mod 32`` of word ``(k / 32) mod 256``, so its page repeats.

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
AlignAtEpoch             ``align`` comes with ``epoch``
EpochAtChipZero          On an advance, ``epoch`` is set exactly when ``chip`` is 0
AheadChipInCode          On an advance, ``chip`` is within ``len_m1`` of the active bank
WindowKnownInOrder       A known chip ``n-1`` implies a known chip ``n``, and ``n`` implies ``n+1``
SeedFillsWindow          A seed leaves chips ``n`` and ``n+1`` known and of the request's bank
ReseedKeepsOldChip       A reseed keeps the old chip ``n``, with its bank, as chip ``n-1``
=======================  =======================================================================

The known-value checks (``ReqKnown``, ``WrKnown``, ``RspKnown`` and the valid
bits), the slot range checks and four covers (start, reseed, segment chip at
the end of the code, an alignment that inverts the prompt chip) complete the
list.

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

Memory codes run on five slots after the reset. The testbench writes each
page through the code RAM's register port while its slot is idle and the
other slots run, then starts the slot on the memory code. The bank of a memory
code carries register fields of another code, which the generator must
ignore. The model reads memory code chips from its own copy of the pages,
written by the window rule of the interface specification (an access is
decided in the slot's RAM cycle and carried out only when the slot is idle).
Probes write and read running slots, which must be refused and leave every
code unchanged, write and read back a word of an idle page, and write it with
two byte strobes, which must be refused. The testbench checks the answer and
read data of every access.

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

Secondary alignments are sent with the first epoch of a slot after a planned
round. The model gives the period that starts there the aligned index and
keeps the counted index for the late taps of the samples before it. Every
applied alignment moves the index away from the one counted, and the test
requires seven of them and two that meet a seed.

==============  ===========================================  ================================
Slot            Alignment                                    Checks
==============  ===========================================  ================================
13              Indices 77, 127 and 5 of the 128-bit         Last index, taps of ±1 chip
                secondary code                               across the epoch
0               Index 17 of the 20-bit code                  Taps of half a chip
6               Index 11 at the epoch of the commit to       Re-seed wins, index 0
                register B's new ``init0``
6               Index 13 on the BOC code                     Half-chip sign across the epoch
13 (after       Index 3 at the epoch that ends pre-roll,     Start wins, index past the
reset)          then 9 of the 5-bit code                     length gives 0
6 (after        Index 2 of the 5-bit code of the 37-chip     Memory code
reset)          memory code
==============  ===========================================  ================================

After the reset the memory codes below run beside slots 0, 5 and 13.

==============  ================================================  ===========================
Slot            Memory code                                       Checks
==============  ================================================  ===========================
1               4,092 chips of a 12-stage m-sequence, BOC(1,1)    Captured with the half-chip
                                                                  sign
2               5,115 chips of two 13-stage registers             Captured, degree 26
3               8,192 chips of a 14-stage m-sequence, 20-bit      Whole page, captured
                secondary code
4               E2-style LFSR code re-coded by commits to a       LFSR to memory code and
                2,046-chip memory code and back                   back at epochs
6               37 chips with a 5-bit secondary code              Word boundary in every
                                                                  period, many periods
==============  ================================================  ===========================

After 46,000 rounds the test resets the generator in the middle of a round,
sends a request in the first cycle after the reset and restarts three slots,
one of them on a 20-chip code with a 5-bit secondary code and stray
``sec_code`` bits above it. The run checks about 780,000 tracked samples.

For five slots the testbench records the prompt tap of the first sample of
each of the first 64 to 160 chips of the first period after the start, as
returned by the generator. ``check_bm.py`` recovers the minimal polynomial of
each stream with ``galois.berlekamp_massey`` and requires it to equal the
characteristic polynomial that the programmed taps give: the single registers
of slots 8 and 9, the product of both registers for slots 0, 2 and 10 (degrees
22, 20 and 50). The memory codes of slots 1, 2 and 3 after the reset are
captured in the same way (degrees 12, 26 and 14), so the chips that the
generator reads from the code RAM are checked against galois as well as
against the model. The testbench runs this script at the end and fails when it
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
Code RAM word of the prompt chip instead of the next    Caught
Seed chip 0 taken from bit 1 of word 0                  Caught
Code fields read from bank 0, not the request's         Caught, on an assertion first
Refused host access still steering the RAM address      Caught
Host access allowed for a running slot                  Caught on the access answer
Write allowed without every byte strobe                 Caught on the access answer
Channel of the next lane decoded as this lane's         Not seen, because the test
                                                        addresses only its lane's pages.
                                                        The lane's test catches it.
Alignment without the prompt chip's correction          Caught
Alignment taking precedence over a seed                 Caught
``sec_index`` past the length used as it is             Caught
Alignment with a seed setting ``prompt_flip``           Not seen, and equivalent: a seed
                                                        replaces chip ``n`` whatever
                                                        ``prompt_flip`` holds
======================================================  ==================================

Limits of the test
~~~~~~~~~~~~~~~~~~

The test does not check the taps of slots in pre-roll or idle, whose values
have no meaning. It does not cover ``len_m1 = 0``, ``seg_chip = 0`` or a
``len_m1`` of a register above 24, nor a memory code longer than 8,192 chips.
The code RAM's slot count is driven by the testbench here, and the lane's own
count is tested with the lane. The lane's own use of the generator is
tested with the lane.
