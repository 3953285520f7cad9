Slot store
==========

``mk_slot_store`` holds SLOTS + RECOVERY_SLOTS sector buffers. Each buffer
has three single-port memories and a parameter area, and each buffer is
routed, as a whole, to the one owner that the scheduler's owner map names.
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
     - Engine (global iterations, not built yet)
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

Line writes
-----------

Sample beats are written from address 0 at the beat flagged first, one
address per beat, so a replaced sync match restarts the buffer. LLR beats are
collected 32 at a time into one column word and written whole, because the
memories have no write mask. Beat *b* of the codeword (counted from the
first beat) belongs to column word *b* / 32 while *b* < 4,100, and to word
129 + (*b* − 4,100) / 32 after that. Word 128 holds only four beats, the 32
payload bits of the partly shortened column, and its other 224 LLRs are set
to +31, a known zero. The LLR beat of the pad is never written.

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
     - LLR and sample reads, decoded writes of the engine the map names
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

The parameter area holds what the back end needs of the sector's zone set:
the scrambler seed, the LDPC iteration limit, the global iteration limit, the
set and the tag. The read path keeps these fields for every record from the
rows broadcast at the record's own gate edge, and writes them into the area
when the scheduler asks for it at the line end. A later write to the set, or
the next gate on another set, cannot reach a sector that is already in
flight.

The fields that adapt during a gate (equalizer taps and target, detector
predictors and biases) will join the area with global iterations. Each unit
will then copy them into holding registers when the sector's last bit passes
that unit, and the area will be written from those copies, because by the
line end the equalizer may already be working on the next sector's set.
