Data formats
============

These conventions hold in every unit, in the C model and in the testbenches.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - ADC sample
     - 6-bit two's complement, lane 0 first in time
   * - Conditioned and baud sample
     - 8-bit two's complement, full ADC scale at ±128
   * - Equalized sample *y*
     - 8-bit two's complement, Q3.4, so an ideal bit amplitude of 1.0 is 16
   * - Target *g1*, *g2*
     - 8-bit two's complement, Q1.6, so 1.0 is 64 (zone row 7)
   * - Channel and first-pass LLR
     - 6-bit two's complement, saturating at ±31
   * - Bit and symbol
     - Bit *b* is written as symbol *a* = 2 · *b* − 1, so a 1 is +1
   * - LLR sign
     - ln(P(*b* = 0) / P(*b* = 1)), so a negative LLR decides 1

The ideal noiseless equalizer output for symbols *a* is
16 · (*a*\ :sub:`k` + *g1* · *a*\ :sub:`k−1` + *g2* · *a*\ :sub:`k−2`), with
*g1* and *g2* taken as their real values.

Arithmetic in every unit rounds by adding half an LSB and truncating
(round half up) and saturates to the stated width unless its own section
says otherwise. Shifts of signed values are arithmetic.
