.. _zone-servo:

Servo (rows 28 and 29)
~~~~~~~~~~~~~~~~~~~~~~

Word numbers count the servo words from the gate's first word, and offsets
count words after the word of the mark. The servo specification gives the
use of each field.

.. list-table::
   :header-rows: 1

   * - Row
     - Bits
     - Field
     - Format
   * - 28
     - 15:0
     - ``SAM_PATTERN``, transition flags of the mark, bit 0 oldest
     - 16 flags
   * - 28
     - 19:16
     - ``SAM_TOL``, most mismatches accepted in the mark
     - Unsigned
   * - 28
     - 23:20
     - ``BURST_SHIFT``, right shift of the burst magnitude
     - Unsigned
   * - 28
     - 31:24
     - ``ACQ_DELAY``, start of the acquisition window after word 24
     - Unsigned, words
   * - 28
     - 41:32
     - ``THRESHOLD``, smallest boundary sample taken as a transition
     - Unsigned
   * - 28
     - 57:48
     - ``REFERENCE``, boundary sample of one transition for the Viterbi
       detector
     - Unsigned
   * - 28
     - 73:64
     - ``SAM_LIMIT``, last word tested for the mark
     - Unsigned, words
   * - 29
     - 9:0
     - ``A_OFFSET``, first word of the burst A window
     - Unsigned, words
   * - 29
     - 25:16
     - ``B_OFFSET``, first word of the burst B window
     - Unsigned, words
   * - 29
     - 41:32
     - ``C_OFFSET``, first word of the burst C window
     - Unsigned, words
   * - 29
     - 57:48
     - ``D_OFFSET``, first word of the burst D window
     - Unsigned, words
   * - 29
     - 71:64
     - ``BURST_LEN``, words in each burst window
     - Unsigned, 0 to 255

All other bits of rows 28 and 29 are reserved.
