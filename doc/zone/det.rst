.. _zone-det:

Detector (rows 12 to 23)
~~~~~~~~~~~~~~~~~~~~~~~~

Rows 12 to 21 hold the fields of the 32 noise conditions. Read the ten rows as
one 1,280-bit vector *V*, with bit 128\ *r* + *i* of *V* at bit *i* of row
12 + *r*. Condition *c* occupies bits 40\ *c* + 39 to 40\ *c* of *V*, so a
condition can straddle two rows. The condition index and the meaning of each
field are given in the soft detector specification.

.. list-table:: Condition *c*, bits relative to 40\ *c*
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 6:0
     - ``P1``, predictor tap 1
     - Two's complement, LSB 1/64
   * - 13:7
     - ``P2``, predictor tap 2
     - Two's complement, LSB 1/64
   * - 20:14
     - ``P3``, predictor tap 3
     - Two's complement, LSB 1/64
   * - 26:21
     - ``BIAS``, mean offset of the sample
     - Two's complement, LSB 1/16 (one LSB of *y*)
   * - 34:27
     - ``WEIGHT``, branch metric weight
     - Unsigned
   * - 39:35
     - ``OFFSET``, branch metric offset
     - Unsigned, metric LSBs

.. list-table:: Row 22
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 0
     - ``HEAD_KNOWN``, start the trellis in the state of the four bits before
       the codeword
     - Bit
   * - 1
     - ``PAD_KNOWN``, force the first eight pad bits
     - Bit

.. list-table:: Row 23, detector adaptation
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 3:0
     - ``MU_PRED``, step of the predictor taps, shift 15 − ``MU_PRED``
     - Unsigned
   * - 7:4
     - ``MU_BIAS``, step of the biases, shift 15 − ``MU_BIAS``
     - Unsigned
   * - 8
     - ``FREEZE_PRED``, hold the predictor taps
     - Bit
   * - 9
     - ``FREEZE_BIAS``, hold the biases
     - Bit
   * - 13:10
     - ``MU_WEIGHT``, step of the power estimates, shift 15 − ``MU_WEIGHT``
     - Unsigned
   * - 14
     - ``WEIGHT_ADAPT``, adapt the weights and offsets
     - Bit
