.. _zone-cond:

Conditioning (row 1)
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 3:0
     - ``BLR_SHIFT``, baseline loop step 2\ :sup:`−BLR_SHIFT` of the word mean
     - Unsigned
   * - 4
     - ``BLR_EN``, baseline restore on
     - Bit
   * - 15:8
     - ``ASYM``, MR asymmetry coefficient *A*
     - Q0.7 two's complement
   * - 23:16
     - ``AGC_GAIN0``, gain at the start of a gate
     - Unsigned Q2.6
   * - 30:24
     - ``AGC_TARGET``, mean absolute output the AGC holds
     - Unsigned, output LSBs
   * - 35:32
     - ``AGC_SHIFT``, gain loop step
     - Unsigned
   * - 36
     - ``AGC_EN``, gain loop on
     - Bit
   * - 47:40
     - ``TA_THRESHOLD``, thermal-asperity threshold on the word mean of *x*
     - Unsigned
   * - 55:48
     - ``DROP_THRESHOLD``, drop-out amplitude as a fraction of ``AGC_TARGET``
     - Unsigned Q0.8
   * - 56
     - ``TA_EN``, thermal-asperity detector on
     - Bit
   * - 57
     - ``DROP_EN``, drop-out detector on
     - Bit
   * - 59:58
     - ``TA_COUNT``, hit words before an asperity is declared, minus one
     - Unsigned
   * - 61:60
     - ``DROP_COUNT``, hit words before a drop-out is declared, minus one
     - Unsigned
   * - 63:62
     - ``ERASE_PRE``, words flagged ahead of an event
     - Unsigned
   * - 71:64
     - ``ERASE_POST``, words flagged after an event
     - Unsigned
