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
     - ``TA_THRESHOLD``, thermal-asperity threshold (not built)
     - Unsigned
   * - 55:48
     - ``DROP_THRESHOLD``, drop-out threshold (not built)
     - Unsigned
