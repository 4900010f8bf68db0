Host interface
==============

``csh_host_if`` is the AXI4-Lite slave of the block. It decodes each access to
one unit window, runs it on that unit's register bus, holds the global
registers and builds the interrupt outputs. It performs one access at a time.

Parameters are ``NumBands`` and ``NumLanes`` of the build. The acquisition MAC
lanes and FFT pipelines reported in BUILD follow the build that has
``NumLanes`` lanes.

Accepting an access
-------------------

The address, data and read address channels each have a one-entry holding
register, and each ready output is high while its register is empty. The
address and data of a write can arrive in either order or together. A write
starts once both are held, and a read once its address is held. Starting an
access empties its holding registers, so the next address and data can be taken
while the current access runs.

When a complete write and a read are both waiting as the slave becomes free,
the kind other than the previous access goes first. After a reset the write
goes first. Two writes, or two reads, are always done in the order they were
accepted.

The ready outputs come from registers that are low in reset. They rise at the
first clock edge after the core reset is released, so a master that presents
an access in the first cycle after reset sees it accepted one cycle later.
Nothing is accepted while the core reset is asserted, and a reset drops an
access in progress without a response.

The response is held on B or R until the master takes it. Read data is 0 in
every response other than an OKAY read.

Decode and responses
--------------------

The decode looks only at the address. An unmapped address answers DECERR
whatever its alignment and whatever the access. A mapped address that is not
4-byte aligned answers SLVERR. A write to a mapped, aligned address with all
strobes low answers OKAY, changes nothing and is not passed to the unit.

=================================  ============  ===================================
Address range                      Target        Mapped part
=================================  ============  ===================================
0x00000 to 0x00FFF                 global        all
0x01000 to 0x01FFF                 TgtTimebase   all
0x02000 + 0x100*b                  TgtBand0 + b  ``b`` below the build's band count
0x03000 to 0x037FF                 TgtMitB       all
0x03800 to 0x03FFF                 TgtMitC       large build only
0x04000 to 0x04FFF                 TgtRing       all
0x05000 to 0x05FFF                 TgtDump       all
0x06000 to 0x06FFF                 TgtLock       all
0x07000 to 0x07FFF                 TgtAcq        all
0x08000 to 0x08FFF                 TgtChan       all
0x10000 + 0x100*c                  TgtChan       ``c`` below the build's channel count
0x20000 + 0x200*c                  TgtLoop       ``c`` below the build's channel count
0x2F000 to 0x2FFFF                 TgtLoop       all
0x40000 + 0x400*c                  TgtCodeRam    ``c`` below the build's channel count
=================================  ============  ===================================

Everything else is unmapped, including band windows beyond the build, 0x02300
to 0x02FFF and the shadow, loop engine and code RAM windows of channels beyond
the build.

A unit access drives ``valid`` on that unit's request with the full byte
address and holds it until the unit answers with ``ready``. The request is
withdrawn in the cycle after the answer. An answer with ``err`` gives SLVERR.
A unit must answer in one of the first 64 cycles of ``valid``. Otherwise the
request is withdrawn after the 64th cycle, the access answers SLVERR and
REG_TIMEOUTS counts one. With ``valid`` first high in cycle ``U``, the last
cycle in which an answer counts is ``U + 63``, and a timed-out access drops
``valid`` in ``U + 64``, shows its SLVERR response from ``U + 64`` and is
counted in REG_TIMEOUTS from ``U + 64``. An answer that arrives after the request was withdrawn
is ignored, so it must not come while a later request to the same unit is
valid.

An access launched in cycle ``L`` is carried out in cycle ``L + 1``. A local
access reads or writes its register in that cycle and shows its response from
``L + 2``. A unit access drives ``valid`` from ``L + 1`` and shows its
response from the cycle after the unit's answer. An access answered at its
launch (DECERR, an unaligned address or a write without strobes) shows its
response from ``L + 1``. With the slave idle, ``L`` is the cycle after the one
in which the slave accepts the last of the access's channels. The cycles in
which each unit takes a write and samples a read are given in the interface
specification (Registers, Register access timing).

Interrupts
----------

Each source of ``irq_src_i`` sets its pending bit with a one-cycle pulse.
Software clears pending bits by writing ones to IRQ_PENDING and can set them
through IRQ_SET. ``irq_o[g]`` is the OR, over the sources of group ``g``, of
pending and enabled, taken from a register. A source pulse in cycle ``t``
therefore shows in IRQ_PENDING from cycle ``t+1`` and on ``irq_o`` from cycle
``t+2``.

.. include:: regs/host_if.rst

Assertions
----------

The module checks that every AXI valid is held with stable payload until
ready, that B and R stay valid and stable until taken, that at most one unit
request is valid, that a request is held until its answer and dropped after
it, and that B and R are never valid together.

Verification
------------

The unit test (``make test-host_if``) drives the slave from a testbench master
with random channel order and response backpressure, and answers every unit
window with a register model that replies after a random delay of 0 to 6
cycles. In every 256-byte block of a unit window, the last word answers with
``err``, the word below it never answers, the word below that answers in the
64th cycle and the next one down in the 65th. Expected responses and read data
come from a decode and a global register model written in the testbench from
the tables of this chapter.

The test covers the reset behaviour (no ready and no request in reset, a read
and a write presented in the first cycle after reset, a reset during an
access), every global register with byte strobes, each SLVERR case, DECERR at
every unmapped region including the windows beyond the build, the timeout and
its count, address before data, data before address and both together, B and R
backpressure, 200 random and 150 back-to-back accesses, the cycles of every
timed-out request (``valid`` for 64 cycles and the response in the next), ten writes and ten reads
issued ahead of their responses, a write stream and a read stream at once, the
read and write order in both cases, and the interrupt pending, enable, status,
set and clear paths with the source pulse in the same cycle as a clearing write.
The run is from a random initial state with assertions on and a cycle watchdog.
CI runs the large build. The small build was run by hand with the testbench
parameter ``LargeBuild=0`` and passed.
