Primitives
==========

Every synchronizer, clock gate, FIFO and memory of the block is an instance of
one of the wrappers in ``rtl/prim``. The units never code these structures
themselves, so a change of kit or of crossing style touches this folder only.
All resets are active low and asynchronous, and every wrapper carries its own
assertions.

Synchronizers
-------------

``csh_sync2`` is a two-flop synchronizer. A multi-bit instance is only correct
for a Gray-coded or quasi-static value, because its bits may arrive in
different cycles.

==========  =========  ====================================================
Parameter   Default    Meaning
==========  =========  ====================================================
Width       1          bits synchronized
ResetValue  ``'0``     value of both stages in reset
==========  =========  ====================================================

``csh_rst_sync`` asserts its output asynchronously with ``rst_ni`` and releases
it on the second rising edge of ``clk_i`` after ``rst_ni`` rises. The block's
core reset passes through one of these, so it is released two core cycles
after ``rst_ni`` rises. The output is the AND of the second flop and
``rst_ni``, so it is low whenever ``rst_ni`` is low, also before the first
clock edge and whatever state the flops start in. A synchronizer fed by
another one (the FIFO and the handshake synchronizer behind the core reset)
therefore holds its domain in reset as soon as the first one's input falls,
in a simulation that starts from a random state as in silicon.

=========  =====  =========================================
Port       Dir    Meaning
=========  =====  =========================================
clk_i      in     clock of the domain that takes the reset
rst_ni     in     asynchronous reset, active low
rst_no     out    reset for the domain, active low
=========  =====  =========================================

Handshake synchronizer
----------------------

``csh_handshake_sync`` carries a word from one clock domain to another with a
two-phase toggle handshake. The block uses it for the 6-bit AGC word of each
band. The source takes a word when ``src_valid_i`` and ``src_ready_o`` are both
high, toggles its request and holds the word in its own register until the
acknowledge returns. The destination sees the request through two flops,
copies the word, and raises ``dst_valid_o`` for one cycle together with the new
``dst_data_o``. The request and the acknowledge each cross through two
synchronizer flops and one more register. A transfer takes about four
destination cycles plus four source cycles, and ``src_ready_o`` is low for that
time.

=============  =====  ======  ===========================================
Port           Dir    Width   Meaning
=============  =====  ======  ===========================================
src_clk_i      in     1       source clock
src_rst_ni     in     1       source reset
src_valid_i    in     1       a word is offered
src_data_i     in     Width   the word
src_ready_o    out    1       the word is taken when valid is high
dst_clk_i      in     1       destination clock
dst_rst_ni     in     1       destination reset
dst_valid_o    out    1       one-cycle pulse for each word delivered
dst_data_o     out    Width   last word delivered, held between transfers
=============  =====  ======  ===========================================

Each reset is asserted asynchronously only in its own side and reaches the
other side through the reset handshake described under the asynchronous FIFO,
with the request toggle in place of the pointers. ``src_ready_o`` is low while
the source is in reset, from at most two source clock edges after a
destination reset is asserted, and until both sides have finished. The source
word register has no reset, because the destination may be copying it when the
source reset arrives. It is only ever copied after an accept has loaded it.

A word in flight when the destination is reset is lost. A word in flight when
the source is reset is either delivered whole within three destination clocks
of the assertion or lost. Nothing else reaches ``dst_data_o`` during a source
reset. ``dst_data_o`` follows the destination reset alone and returns to
``ResetValue`` (0x20 for the AGC word), so a reset of the source side leaves
the last delivered word in place.

Asynchronous FIFO
-----------------

``csh_async_fifo`` is the band sample FIFO. Its storage is a flop array of
``Depth`` entries, written in the write domain and read without a register in
the read domain. The write and read pointers are ``$clog2(Depth) + 1`` bits,
cross in Gray code through ``csh_sync2`` and are compared in the destination
domain. ``rd_data_o``, ``rd_gap_o`` and ``rd_drop_count_o`` show the oldest
entry whenever ``rd_empty_o`` is low, and ``rd_pop_i`` removes it at the next
read clock edge. The read side holds its incremented pointer, that pointer's
Gray form and a one-hot select of the oldest entry in registers, so a pop only
selects them and the read mux is an AND-OR of the entries with no decode of
the pointer. ``rd_level_o`` is a register, loaded with the difference of the
next cycle's pointers, with the pop selecting between the difference after a
pop and the one without.

===================  =====  ===========  ====================================================
Port                 Dir    Width        Meaning
===================  =====  ===========  ====================================================
wr_clk_i             in     1            write clock
wr_rst_ni            in     1            write-side reset
wr_valid_i           in     1            a sample is presented
wr_data_i            in     Width        the sample
wr_full_o            out    1            a write in this cycle will be dropped
wr_drop_o            out    1            the write in this cycle was dropped because the FIFO was full
wr_in_reset_o        out    1            the write side is held in reset
rd_clk_i             in     1            read clock
rd_rst_ni            in     1            read-side reset
rd_pop_i             in     1            remove the oldest entry, only while not empty
rd_data_o            out    Width        oldest sample
rd_gap_o             out    1            samples were dropped just before this one
rd_drop_count_o      out    DropW        samples dropped just before this one, saturating
rd_empty_o           out    1            nothing to read
rd_level_o           out    AddrW + 1    entries held, as seen through the synchronized write pointer
rd_in_reset_o        out    1            the read side is held in reset
===================  =====  ===========  ====================================================

A write into a full FIFO is dropped. The write side then counts the dropped
samples, saturating at ``2**DropW - 1``, and stores the next accepted sample
with ``gap`` set and that count, after which the count restarts from zero.
With the default ``DropW`` of 4, a drop of 1 sample reads back as gap 1 and
count 1, and drops of 15, 16, 17 and 32 samples all read back as gap 1 and
count 15. A drop of any length is therefore seen, even one that is a whole
multiple of the depth.

``rd_level_o`` lags the write side by the two synchronizer flops and the
register behind them. It never counts an entry that has not been written, so a
reader can rely on it as a lower bound. The write side in turn sees a pop three
write clock edges late, so a steady stream fills the FIFO to fewer than
``Depth`` entries as seen from the read side before the first write is
dropped.

Resets
~~~~~~

Each side's reset is synchronized into that side with ``csh_rst_sync`` and
asserted asynchronously there only. It reaches the other side through a reset
handshake, so every flop of one side sees the other side's reset on its own
clock.

A side in reset raises its request flag. The other side sees the flag through a
``csh_sync2``, clears its pointer (and, on the write side, the drop count) on
its next clock edge and raises its busy flag. The requesting side holds its
request until it sees that busy flag. A side is open only while neither side
requests and the other side is not busy, and it then opens one clock edge
after its own busy flag has fallen.

=========================  ==================================================================
Event                      Effect
=========================  ==================================================================
Own reset asserted         The side closes and clears its pointer at once
Other side's reset         The side closes within two of its own clock edges and clears its
asserted                   pointer on its next edge
Both sides finished        Both pointers are zero, and each side opens once it sees the other
                           side neither requesting nor busy
=========================  ==================================================================

The pointers cross through one flop more than the flags. A pointer that a reset
clears at once is therefore never seen by the other side before the flag that
closes that side, so no side acts on a pointer that is changing under a reset.
A reset of either side alone empties the FIFO and clears the drop count.
Samples that the write side stores in its last open edges after a read reset
are flushed. Entries that the read side pops in its last open edges after a
write reset were stored before that reset and are delivered whole. The counts
of edges in this section assume that no synchronizer flop goes metastable, and
every first flop that does can add one edge of its clock.

While the write side is closed, ``wr_in_reset_o`` and ``wr_full_o`` are high,
``wr_drop_o`` is low and every write is ignored. While the read side is closed,
``rd_in_reset_o`` and ``rd_empty_o`` are high and ``rd_level_o`` is zero. Every
output changes only at an edge of its own side's clock, except at the
assertion of that side's own reset. A write in the first open cycle is stored.
The read side shows that entry once its synchronizer has carried the write
pointer across.

Assertions check that no pop is made while the FIFO is empty, that each
pointer changes in one Gray bit per step except when it is flushed and matches
its binary copy, that the incremented read pointer, its Gray form, the one-hot
select and the registered level match the pointers they are kept from, that a busy side holds a zero pointer, that a request is held
until it is answered, that the level never exceeds the depth, and that the
open write side is full only with ``Depth`` entries outstanding.

Register file
-------------

``csh_regfile`` is a flop array with one write port and ``ReadPorts``
combinational read ports. A write takes effect at the clock edge, so a read of
the address being written in the same cycle returns the old word. With
``ResetContents`` set, every word is reset to zero. Slot state that must be
reset uses this setting, and data arrays leave it clear.

=============  =========  ==========================================================
Parameter      Default    Meaning
=============  =========  ==========================================================
Depth          14         words
Width          32         bits per word
ReadPorts      1          combinational read ports
ResetContents  0          reset every word to zero when set
=============  =========  ==========================================================

=========  =====  ======================  ==============================
Port       Dir    Width                   Meaning
=========  =====  ======================  ==============================
clk_i      in     1                       clock
rst_ni     in     1                       reset, used with ResetContents
we_i       in     1                       write enable
waddr_i    in     AddrW                   write address
wdata_i    in     Width                   write data
raddr_i    in     ReadPorts x AddrW       read addresses
rdata_o    out    ReadPorts x Width       read data, same cycle
=========  =====  ======================  ==============================

The array must hold at most 4,096 bits, the largest array that synthesis
builds from flops. A static assertion stops elaboration of a larger one, so a
larger array must use a RAM wrapper instead.

RAM wrappers
------------

``csh_ram_sp`` is a single-port RAM and ``csh_ram_1r1w`` a RAM with one read
and one write port on one clock. Both have a registered read with one cycle of
latency. An array of 4,096 bits or fewer is built from flops. A larger array is
tiled from the ASAP7 macros by depth and by width.

=========  =====  ======  ==============================================
Port       Dir    Width   Meaning (``csh_ram_sp``)
=========  =====  ======  ==============================================
clk_i      in     1       clock
en_i       in     1       access in this cycle
we_i       in     1       the access is a write
addr_i     in     AddrW   address
wdata_i    in     Width   write data
rdata_o    out    Width   word read by the last access
=========  =====  ======  ==============================================

=========  =====  ======  ==============================================
Port       Dir    Width   Meaning (``csh_ram_1r1w``)
=========  =====  ======  ==============================================
clk_i      in     1       clock of both ports
we_i       in     1       write in this cycle
waddr_i    in     AddrW   write address
wdata_i    in     Width   write data
re_i       in     1       read in this cycle
raddr_i    in     AddrW   read address
rdata_o    out    Width   word read by the last read
=========  =====  ======  ==============================================

Both wrappers are read-first. A write access of ``csh_ram_sp`` also reads, and
``rdata_o`` then holds the old word at that address. A read of
``csh_ram_1r1w`` at the address written in the same cycle returns the old
word. ``rdata_o`` holds its value until the next access (``csh_ram_sp``) or the
next read (``csh_ram_1r1w``). The contents are not reset.

Macro tiling
~~~~~~~~~~~~

The single-port wrapper tiles ``fakeram7`` macros, which have one port and no
write mask. The 1R1W wrapper tiles ``fakeregfile`` macros and ties their write
mask high. A constant function picks the macro whose tiling has the smallest
total footprint, with a 2 um placement halo on each side of every macro, and
takes the one with fewer tiles on a tie. Rows of tiles are selected by the
upper address bits and columns split the word, with the last column padded.

==================  ====================  ======================
Macro               Shape (words x bits)  Footprint with halo
==================  ====================  ======================
fakeram7_256x256    256 x 256             3,278 um2
fakeram7_2048x39    2,048 x 39            4,151 um2
fakeram7_256x32     256 x 32              569 um2
fakeram7_64x256     64 x 256              1,892 um2
fakeram7_128x64     128 x 64              530 um2
fakeram7_256x34     256 x 34              595 um2
fakeram7_64x21      64 x 21               145 um2
fakeram7_64x25      64 x 25               171 um2
fakeram7_64x28      64 x 28               186 um2
fakeregfile_128x64  128 x 64              465 um2
fakeregfile_64x64   64 x 64               396 um2
fakeregfile_32x46   32 x 46               210 um2
==================  ====================  ======================

For example, a 4,096 x 256 single-port array becomes 16 rows of
``fakeram7_256x256``, a 512 x 72 array becomes 2 rows of 3
``fakeram7_256x32``, and a 200 x 100 1R1W array becomes 2 rows of 2
``fakeregfile_128x64``.

The kit's Liberty files give the pin names and timing of the macros but not
their function. The project's own simulation models in ``rtl/prim/models``
assume active-high enables (``ce_in``, ``we_in``, ``wen_in``, ``ren_in``), a
write mask bit of one for a written bit, a registered read, and the old word on
a read of the address being written. Each model reports an unknown enable or
address on an access as an error. The models are used in simulation only.
Synthesis and the elaboration check see the macros as black boxes.

Clock gate
----------

``csh_clock_gate`` gates ``clk_i`` with ``en_i | test_en_i``, the enable being
latched while the clock is low. Its behavioural model holds the one latch
intended in the design. The acquisition engine gates its search core, its
snapshot and its capture through it (acquisition chapter, Clock gating). The
elaboration check treats the module as a black box. Synthesis builds it from
a latch and an AND cell, because the platform's list of barred cells holds the
kit's integrated clock gates, and times the gated registers through the AND
cell.

===========  =====  =========================================
Port         Dir    Meaning
===========  =====  =========================================
clk_i        in     free-running clock
en_i         in     enable, sampled while the clock is low
test_en_i    in     forces the clock on in test
clk_o        out    gated clock
===========  =====  =========================================

Verification
------------

The unit tests below run in ``make test`` and start each wrapper from a random
two-state register and memory state.

===========  ================================================================================
Test         What it checks
===========  ================================================================================
prim_fifo    ``csh_async_fifo`` against a queue model at the nominal clocks (40.92 MHz
             write, 572.88 MHz read), the reverse and ten random ratios with random valid
             and pop gaps. Drops of 1, 15, 16, 17 and 32 samples, each checked for the gap
             flag and the saturated count. A reset of each side alone in mid-traffic, the
             flags of both sides during it (the other side closed within two of its clock
             edges), and a write in the first open cycle after it. Full, empty and level
             checked against the model once the pointers settle. Every output of each
             side checked to change only at that side's clock edges or own reset.
prim_ram     ``csh_ram_sp`` at 64 x 32 (flops), 512 x 72 and 4,096 x 256 (macros), and
             ``csh_ram_1r1w`` at 32 x 64 (flops) and 200 x 100 (macros), against a reference
             array with random enables and addresses, including reads of the word being
             written.
prim_sync    ``csh_handshake_sync`` data integrity and order at core-to-band, band-to-core
             and eight random clock ratios, a reset of each side alone in mid-traffic, the
             kept and restored output word, and a transfer in the first ready cycle after
             each reset. Source resets 0 to 5 destination clocks after an accept at two
             clock ratios, each leaving the last word or delivering the accepted one
             whole. Every output checked to change only at its own clock edges or own
             reset. Sixteen chained pairs of ``csh_rst_sync`` under a reset held low from
             time zero: both outputs low before the first clock edge and while their
             input is low, and each released on exactly the second edge of its own clock
             after its input rises.
prim_reset   Sixteen copies of the band path's crossings, each behind its own core reset
             synchronizer as in the block: a ``csh_async_fifo`` from a 40.92 MHz band
             clock that starts 3.1 ns late and a ``csh_handshake_sync`` to it. The
             outputs of each side in reset are checked at every edge of its clock, no
             wrapper assertion may fire, and after the releases 24 words pass each FIFO
             in order and one word each handshake.
===========  ================================================================================

The register file and the clock gate have no test of their own. They are
exercised through the units that use them, and the acquisition unit tests run
a gated and a free-running copy side by side and compare them every cycle.
