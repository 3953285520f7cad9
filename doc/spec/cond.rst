Conditioning
============

Each reader has its own ``mk_cond``. It takes the eight ADC samples of a cycle
(one word), removes the baseline, corrects MR asymmetry and scales the word
with a gain that holds the mean absolute output at a programmed target. Both
loops update once per cycle from one whole word. They restart at the first
word of every gate and run freely between gates.

Datapath
--------

For word *n* with ADC samples *d*\ :sub:`i` (lane *i*, 6-bit) the unit
computes, lane by lane:

.. list-table::
   :header-rows: 1

   * - Step
     - Value
     - Width
   * - Scale
     - *s*\ :sub:`i` = 4 · *d*\ :sub:`i`
     - 8-bit signed
   * - Baseline
     - *x*\ :sub:`i` = *s*\ :sub:`i` − ((*B*\ (*n*) + 32) >> 6)
     - 10-bit signed
   * - Square
     - *q*\ :sub:`i` = *x*\ :sub:`i` · *x*\ :sub:`i`
     - 16-bit unsigned
   * - Asymmetry
     - *y*\ :sub:`i` = sat10(*x*\ :sub:`i` + ((*A* · *q*\ :sub:`i` + 2\ :sup:`13`) >> 14))
     - 10-bit signed
   * - Gain
     - *z*\ :sub:`i` = sat8((*y*\ :sub:`i` · *G*\ (*n*) + 2\ :sup:`11`) >> 12)
     - 8-bit signed

All shifts are arithmetic. sat10 and sat8 clamp to the two's complement range
of 10 and 8 bits. *B* is the baseline estimate in Q8.6 (14-bit signed, the
integer part in output LSBs of *s*), and *G* is the gain in Q4.12 (16-bit
unsigned). *z* leaves as the conditioned sample.

Loops
-----

The baseline step of word *n* is
Δ\ *B*\ (*n*) = (64 · Σ\ :sub:`i` *x*\ :sub:`i`) >> (3 + ``BLR_SHIFT``),
and the gain step is
Δ\ *G*\ (*n*) = (256 · Σ\ :sub:`i` (``AGC_TARGET`` − \|\ *z*\ :sub:`i`\ \|)) >> ``AGC_SHIFT``.
The baseline loop has a latency of two words and the gain loop of three:

* *B*\ (*n*) = clamp(*B*\ (*n* − 1) + Δ\ *B*\ (*n* − 2), −8192, 8191)
* *G*\ (*n*) = clamp(*G*\ (*n* − 1) + Δ\ *G*\ (*n* − 3), 0, 65535)

A disabled loop (``BLR_EN`` or ``AGC_EN`` clear) holds its value. At a gate's
first word *g* the loops restart with *B*\ (*g*) = 0 and
*G*\ (*g*) = 64 · ``AGC_GAIN0``, and steps of words before *g* are dropped, so
*B*\ (*g* + 1) = *B*\ (*g*) and *G*\ (*g* + 1) = *G*\ (*g* + 2) = *G*\ (*g*).
The fields of the gate's set take effect at word *g*. After reset, and until
the first gate, *B* is 0 and *G* is 4096 (a gain of 1.0) with both loops
held.

Timing
------

Word *n* presented on the unit's input in cycle *c* leaves on its output in
cycle *c* + 7, with the gate marker that entered with it. The output is valid
in every cycle after reset.

Erasure flags
-------------

The thermal-asperity and drop-out detectors are not built. The unit carries
an erasure flag per sample, and every flag is zero.
