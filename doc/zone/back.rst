.. _zone-back:

Back end (rows 24 and 25)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Row
     - Bits
     - Field
     - Format
   * - 24
     - 15:0
     - ``SCRAMBLER_SEED``, LFSR value at payload bit 0 (0 is replaced by
       ``0xFFFF``)
     - Bit pattern
   * - 25
     - 7:0
     - ``ITER_LIMIT``, LDPC iterations of a sector's decode (0 is taken as
       1)
     - Unsigned
   * - 25
     - 27:8
     - ``BUDGET``, engine cycles credited to the pool for each sector
     - Unsigned
   * - 25
     - 43:28
     - ``SECTOR_TIME``, cycles of one sector at the zone's fastest rate
     - Unsigned
   * - 25
     - 59:44
     - ``COMMIT_TIME``, cycles that commit needs for one sector
     - Unsigned
   * - 25
     - 75:60
     - ``GLOBAL_COST``, estimated cycles of one global iteration
     - Unsigned
   * - 25
     - 78:76
     - ``GLOBAL_LIMIT``, global iterations of a sector
     - Unsigned

The write path scrambles with this seed, and commit descrambles a sector with
the seed kept in its slot. The scheduler's specification gives the use of the
budget and time fields. Each read gate keeps the values of its set at the
gate's edge, so a later write to the set does not reach a sector that is
already in flight.
