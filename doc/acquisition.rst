Acquisition engine
==================

The acquisition engine is not built yet. This chapter holds the rules that it
must follow, so that the register map, the ring format and the tests can be
planned around them. Nothing here is implemented or tested.

Snapshot and search
-------------------

The capture selects one band, mixes its round samples to a programmable centre
frequency, decimates them by integrate-and-dump to two samples per chip (four
for BOC codes) and writes them into the 128 KiB snapshot RAM together with the
sample index of the first sample. The sample width is chosen per code rate so
that 20 noncoherent milliseconds plus one extra millisecond fit.

A search splits one coherent millisecond into 32 segments. The MAC array forms
the partial correlations of all 32 segments for a block of code-phase
hypotheses (32 on the large build, 8 on the small), and a zero-padded 128-point
FFT of the 32 partials gives 250 Hz bins, of which those within 10 kHz are
kept. Magnitudes accumulate noncoherently for up to 20 ms. The peak search
keeps the largest cell, the largest cell more than one chip away and the mean,
and a detection compares the peak with a programmable multiple of the mean
without division.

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

Code memory
-----------

The acquisition code memory holds one whole code period of up to 10,230 chips,
and the replica memory holds 20,460 samples at two samples per chip. Address and
code-length fields are sized for those values, so a 10,230-chip code made of
8,190- and 2,040-chip segments is searched over its full period.

Code Doppler
------------

Where the code drift at a bin's Doppler over the noncoherent sum exceeds half a
hypothesis step, the accumulation address of that bin follows the drift of each
millisecond and hypothesis blocks overlap by the largest shift. A 10.23 Mcps
code at 10 kHz drifts 1.3 chips over 20 ms, while the 2,046-chip target case
drifts 0.13 chip over 10 ms and needs no shift.

Handoff
-------

With handoff enabled and a detection, the engine propagates the code phase from
the snapshot's start sample to a start sample a fixed margin in the future
(multiplication by the code rate including Doppler aiding, then a reduction
modulo the code length by subtraction steps), sets the carrier frequency and
starts the chosen idle channel in pre-roll through the channel manager. A
handoff to a channel that is not idle is refused and reported.
