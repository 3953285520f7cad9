Slot store
==========

``mk_slot_store`` holds SLOTS + RECOVERY_SLOTS sector buffers. Each buffer
has four single-port memories, one of them the parameter area, and each
buffer is routed, as a whole, to the one owner that the scheduler's owner map
names.
Because an owner never shares a buffer, single-port memories suffice and no
two requests ever meet on one memory.

.. list-table:: Memories of one buffer
   :header-rows: 1

   * - Memory
     - Words
     - Word
     - Writer
     - Readers
   * - Samples
     - 4,837
     - Eight baud samples per reader and eight erasure flags of one codeword
       beat
     - Line writer
     - Engine (global iterations and dispatches from samples)
   * - First-pass LLRs
     - 152
     - 256 LLRs of one circulant column
     - Line writer
     - Engine, commit (signs)
   * - Decoded bits
     - 129
     - 256 bits of one information column
     - Engine
     - Commit
   * - Parameter area
     - 8
     - 256 bits of the sector's parameters (see `Parameter area`_)
     - Parameter writer
     - Engine

Line writes
-----------

Sample beats are written from address 0 at the beat flagged first, one
address per beat, so a replaced sync match restarts the buffer. Sample word
*b* holds codeword beat *b*, the pad beat included: the pre-equalizer baud
sample of reader *r* and lane *l* at bits 8 (8 *r* + *l*) + 7 to
8 (8 *r* + *l*), and the erasure flag of lane *l* at bit 64 · ``READERS`` +
*l*. LLR beats are
collected 32 at a time into one column word and written whole, because the
memories have no write mask. Beat *b* of the codeword (counted from the
first beat) belongs to column word *b* / 32 while *b* < 4,100, and to word
129 + (*b* − 4,100) / 32 after that. Word 128 holds only four beats, the 32
payload bits of the partly shortened column, and its other 224 LLRs are set
to +31, a known zero. The LLR beat of the pad is never written.

The line writer takes the beats in the cycle in which framing presents them
(``o_valid`` of framing), and framing's ``o_sync`` reaches the scheduler as
``i_sync`` in the same cycle. The line detector is reset only with the
channel, so its slot count, and with it the segment phase of a sector's
first codeword beat, runs from the channel reset as the detector's
specification states. A stop beat that framing presents in cycle *c* leaves
the line detector in cycle *c* + 129, and that cycle is the scheduler's
``i_line_end``.

Ownership
---------

.. list-table::
   :header-rows: 1

   * - Owner in the map
     - Ports routed to the buffer
   * - ``OWN_LINE``
     - Sample and LLR writes of the line writer
   * - ``OWN_PARAM``
     - Parameter area write
   * - ``OWN_ENGINE``
     - LLR, sample and area reads, decoded writes of the engine the map names
   * - ``OWN_COMMIT``
     - Decoded-word reads with the LLR signs of the same column
   * - other
     - Nothing

Every write carries the record number. A write is dropped, and counted on
``o_dropped``, when the map does not give its buffer to that record and
writer. This keeps the tail of a force-ended sector out of the buffer that a
new sector has taken over.

Reads return their data two cycles after the request, from the buffer that
the reader owned when it made the request.

Parameter area
--------------

The parameter area holds every value the back end needs of a sector, so the
engines and commit never read the live zone table. It is a single-port memory
of eight 256-bit words per buffer. Area bit *k* is bit *k* mod 256 of word
*k* / 256, and reserved bits are written as zeros.

.. list-table:: Area layout (``area_t`` in ``mk_slot_pkg``)
   :header-rows: 1

   * - Bits
     - Field
     - Source at the line end
   * - 15:0
     - ``SEED``, scrambler seed
     - Zone row 24 of the gate's set
   * - 23:16
     - ``ITER_LIMIT``, LDPC iterations of each decoder run (0 is taken as 1)
     - Zone row 25
   * - 26:24
     - ``GLOBAL_LIMIT``, global iterations of the sector
     - Zone row 25
   * - 31:28
     - ``SET``, the gate's parameter set
     - Gate
   * - 47:32
     - ``TAG``, the gate's tag
     - Gate
   * - 49:48
     - ``ERASE_MODE``: 0 normal, 1 ignore flags, 2 forced window, 3 as 0
     - 0
   * - 79:64
     - ``ERASE_START``, first erased codeword bit of the forced window
     - 0
   * - 95:80
     - ``ERASE_LENGTH``, codeword bits in the forced window
     - 0
   * - 103:96
     - ``G1``, target tap, Q1.6
     - Equalizer capture
   * - 111:104
     - ``G2``, target tap, Q1.6
     - Equalizer capture
   * - 112
     - ``HEAD_KNOWN``, as ``det_param_t``
     - Detector capture
   * - 113
     - ``PAD_KNOWN``, as ``det_param_t``
     - Detector capture
   * - 119:116
     - ``HEAD``, as ``det_param_t``
     - Detector capture
   * - 127:120
     - ``PAD``, as ``det_param_t``
     - Detector capture
   * - 256 + 12 (16 *r* + *j*) + 11 to 256 + 12 (16 *r* + *j*)
     - FIR tap *j* of reader *r* (*r* = 0, 1), as in zone rows 4 to 6, zero
       for reader 1 in SR
     - Equalizer capture
   * - 768 + 40 *c* + 39 to 768 + 40 *c*
     - Condition *c* (``det_cond_t``: predictors, bias, weight and offset)
     - Detector capture

The erasure fields are zero for a sector of the read path. A recovery job
rewrites the area of the buffer it holds with its own settings.

Each unit's values are captured when the sector's own last bit passes that
unit, and the area is written from these captures at the line end. By then
the equalizer may already be working on the next sector's set, so the read
path keeps the captures in a four-entry queue that is filled when the
sector's stop beat leaves framing, which is when it enters the line detector,
and emptied once the area is written after the line end. The equalizer's
values are therefore taken a few cycles after the sector's last bit left the
equalizer. Its adapted values, once built, must be the ones it held for that
bit, which the read path keeps in the register that today holds the gate's
loaded taps and target. The equalizer capture holds the taps and the
target, and the detector capture holds the predictors, biases, weights,
offsets and the head and pad fields. The area receives the values that the
equalizer and the detector adaptation hold when the sector's last bit passes
them. Until adaptation is built these are the gate's loaded values, the
same ones that the line equalizer and line detector used for the sector.

The scheduler's parameter request (``o_param_valid``) in cycle *p* writes
words 0 to 7 in cycles *p* to *p* + 7, and ``i_param_done`` is high in cycle
*p* + 7. A line end without a request discards its captures.

An engine reads the area of the buffer it owns through its own port, one word
per request, and the word returns two cycles later. Commit takes ``SEED`` from
a register beside each buffer's area, written together with word 0.
