.. _zone-write:

Write path (rows 26 and 27)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Row
     - Bits
     - Field
     - Format
   * - 26
     - 4 *j* + 3 : 4 *j*, *j* = 0 to 15
     - ``PRECOMP[j]``, precompensation code for pattern index *j*
     - 4-bit code, passed to the writer driver as it is

The pattern index of the bit written at sector bit *k* is
*b*\ :sub:`k` + 2 *b*\ :sub:`k−1` + 4 *b*\ :sub:`k−2` + 8 *b*\ :sub:`k−3`,
where *b* are the NRZ bits of the sector and bits before the first preamble
bit count as 0. A table of zeros turns precompensation off. Bits 127:64 of
row 26 and all of row 27 are reserved.
