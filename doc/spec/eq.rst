Equalizer
=========

``mk_eq`` filters each beat of eight baud samples with a 16-tap FIR, decides
the eight bits with a decision-feedback slicer on the monic target
[1, *g1*, *g2*], and measures the slicer error energy of every gate. The FIR
datapath is ``mk_fir``, which the engines share. Downstream units take the
equalized samples, the tentative bits, the input samples of the same beat and
the erasure flags from one output beat.

FIR
---

Beats arrive with ``i_valid``. Number the baud samples of one reader *x*\ (*n*)
across beats, lane *l* of beat *b* being *n* = 8 · *b* + *l*. The output for
sample *n* is

*y*\ (*n*) = sat8((Σ\ :sub:`r` Σ\ :sub:`j=0..15` *h*\ :sub:`r,j` · *x*\ :sub:`r`\ (*n* + 8 − *j*) + 128) >> 8)

with the taps of :ref:`zone-eq`, so tap 8 is the centre and the filter looks
eight samples ahead. Output beat *b* therefore needs input beat *b* + 1. It
leaves six cycles after the cycle in which input beat *b* + 1 is presented,
whatever the gaps between input beats.

Slicer
------

Bit *k* is decided 1 (symbol *a*\ :sub:`k` = +1) when
4 · *y*\ (*k*) ≥ *g1* · *a*\ :sub:`k−1` + *g2* · *a*\ :sub:`k−2`, with *g1* and
*g2* as the integers of row 7. The comparison is exact, so no rounding is
involved. Lane 0 of a beat uses the last two decisions of the previous output
beat. After reset both are 0 (symbol −1). The decisions never restart at a
gate.

Error energy
------------

The slicer error of bit *k* in 1/64 of the bit amplitude is
*e*\ (*k*) = 4 · *y*\ (*k*) − 64 · *a*\ :sub:`k` − *g1* · *a*\ :sub:`k−1` − *g2* · *a*\ :sub:`k−2`.
From the output beat that carries a gate's start marker, the unit sums
*e*\ (*k*)\ :sup:`2` over 4,096 beats, or until the beat that carries the
gate's stop marker (that beat excluded), or until the next start marker.
It then reports ``o_energy`` = min(65,535, Σ *e*\ :sup:`2` >> 15) with the
tag and the record number of the gate's start marker, one cycle after the
last counted beat's error is squared. For a full window the report is the mean squared error times 4,096, relative to a
bit amplitude of 1.0.

Fields and timing
-----------------

The taps of a gate take effect for the output beat that carries the gate's
start marker, and the target one stage later for the same beat, so every
beat of a sector is equalized and sliced with its own set. LMS adaptation of
the taps and the target, with freeze and restore, is not built. The error
energy is not yet carried into the statistics.
