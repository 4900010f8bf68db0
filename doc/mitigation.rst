Interference mitigation
=======================

Mitigation for bands B and C is not built yet, so those bands pass through the
same requantizer as band A. This chapter holds the rules the unit must follow.
Nothing here is implemented or tested.

The unit works on one sample per band per round. A pulse blanker compares the
sample envelope with a programmable multiple of a running noise floor, and the
floor is updated only from samples outside pulses. Guard windows extend the
blanking before and after a detection, and the pre-guard is made by delaying
the signal. Four adaptive second-order IIR notches (the form of SciPy's
iirnotch, applied to I and Q) adapt their centre coefficient by a gradient
rule. The modes are bypass, blank, notch and hybrid. Hybrid uses the notch
output only while a pulse and its guards are detected, and blanks samples at
full scale. Host coefficient sets are double-buffered and swap for all four
notches on one programmed sample index. The output is requantized to 3 bits and
carries the blanked flag.

When more than a programmable fraction of a window is flagged as pulse, the
floor is re-seeded from every sample of that window, the AGC takes every sample
of that window and an event is raised. Without this rule a level step larger
than the threshold would flag every sample, the floor would never rise and the
AGC would never lower its gain, so the band would stay blanked for good.

The latency of every band path is the same in every mode, and band A is padded
to match it.
