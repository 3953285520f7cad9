.. _zone-frame:

Framing and sector format (rows 2 and 3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These rows set the sector format, which the write path writes and framing
reads. The sector sequence is given under "Sector format" above, and the
write path's use of each field is given in the write path specification.
Lengths are in bits.

.. list-table::
   :header-rows: 1

   * - Row
     - Bits
     - Field
     - Format
   * - 2
     - 11:0
     - ``PRE_LEN``, preamble length
     - Unsigned, 96 to 4,095
   * - 2
     - 21:16
     - ``SM1_LEN``, SM1 length
     - Unsigned, 1 to 63
   * - 2
     - 31:24
     - ``GAP_LEN``, gap length between SM1 and SM2
     - Unsigned, 0 to 255
   * - 2
     - 63:32
     - ``SM1_PATTERN``, bit *i* is the *i*-th SM1 bit written
     - Bit pattern
   * - 2
     - 71:64
     - ``PAD_LEN``, pad length
     - Unsigned, 0 to 255
   * - 2
     - 95:80
     - ``PAD_PATTERN``, pad bit *i* is bit *i* mod 16
     - Bit pattern
   * - 3
     - 5:0
     - ``SM2_LEN``, SM2 length
     - Unsigned, 1 to 63
   * - 3
     - 7
     - ``SM2_EN``, SM2 is written and searched
     - 1 enables
   * - 3
     - 63:32
     - ``SM2_PATTERN``, bit *i* is the *i*-th SM2 bit written
     - Bit pattern
   * - 3
     - 79:64
     - ``SYNC_START``, bits after the read gate's first sample at which the
       sync window opens
     - Unsigned
   * - 3
     - 95:80
     - ``SYNC_LEN``, sync window length
     - Unsigned
   * - 3
     - 103:96
     - ``SYNC_MARGIN``, bits by which the window opens ahead of the nominal
       end of SM1
     - Unsigned
   * - 3
     - 107:104
     - ``SM1_TOL``, Hamming tolerance of an SM1 match
     - Unsigned, 0 to 15
   * - 3
     - 111:108
     - ``SM2_TOL``, Hamming tolerance of an SM2 match
     - Unsigned, 0 to 15
   * - 3
     - 115:112
     - ``QUAL_BREAKS``, breaks accepted in a preamble qualification window
     - Unsigned, 0 to 15
   * - 3
     - 124:120
     - ``QUAL_EXT``, bits by which the qualification window exceeds 32
     - Unsigned, 0 to 31

The write path ignores ``SYNC_START``, ``SYNC_LEN``, ``SYNC_MARGIN``,
``SM1_TOL``, ``SM2_TOL``, ``QUAL_BREAKS`` and ``QUAL_EXT``, which only framing
uses. A mark length above 32
repeats the pattern, so mark bit *i* is pattern bit *i* mod 32, and framing
then compares only the last 32 bits of the mark. A preamble
shorter than 96 bits is written as programmed, but the read path needs at
least 96 bits to acquire.

``QUAL_BREAKS`` and ``QUAL_EXT`` set how many tentative-bit breaks of the 2T
pattern framing accepts before it qualifies the preamble. Like every zone
field they have no reset value, because the zone sets are RAM. Writing 0 to
both gives a 32-bit window with no break. For reads near the design SNR you
should use ``QUAL_BREAKS`` = 4 and ``QUAL_EXT`` = 16. A 48-bit window with at
most four breaks then passes with two tentative decision errors in it (an
isolated error breaks two bits), while a window of random data passes with a
probability of 7.6e-10, about three times that of a clean 32-bit run. The
window must fit between the end of acquisition and ``SYNC_START``.
