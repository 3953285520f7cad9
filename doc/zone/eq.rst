.. _zone-eq:

Equalizer (rows 4 to 8)
~~~~~~~~~~~~~~~~~~~~~~~

Rows 4 to 6 form one 384-bit value, row 4 in bits 127 to 0. Tap *j* of reader
*r* is 12-bit two's complement with LSB 1/256 at bits
12 · (16 · *r* + *j*) + 11 to 12 · (16 · *r* + *j*) of that value, so the SR
build uses rows 4 and part of 5 and the TDMR build all three.

Timing recovery places the baud sample of each bit at the centre of the bit,
half a bit after the transition that begins it, so fit the taps for samples
at the bit centres.

.. list-table::
   :header-rows: 1

   * - Row
     - Bits
     - Field
     - Format
   * - 4 to 6
     - 383:0
     - ``TAP``\ [*r*][*j*], FIR taps
     - Two's complement, LSB 1/256
   * - 7
     - 7:0
     - ``G1``, target tap 1
     - Q1.6 two's complement
   * - 7
     - 15:8
     - ``G2``, target tap 2
     - Q1.6 two's complement
   * - 8
     - 3:0
     - ``MU_FIR``, LMS step of the taps, shift 15 − ``MU_FIR``
     - Unsigned
   * - 8
     - 7:4
     - ``MU_TARGET``, LMS step of the target, shift 15 − ``MU_TARGET``
     - Unsigned
   * - 8
     - 8
     - ``FREEZE_FIR``, hold the taps
     - Bit
   * - 8
     - 9
     - ``FREEZE_TARGET``, hold the target
     - Bit
   * - 8
     - 16:10
     - ``G1_LIMIT``, bound of \|\ *g1*\ \|
     - Unsigned, LSB 1/64
   * - 8
     - 23:17
     - ``G2_LIMIT``, bound of \|\ *g2*\ \|
     - Unsigned, LSB 1/64
