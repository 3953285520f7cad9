Decoding engine
===============

``mk_engine`` decodes one sector at a time. The scheduler dispatches it on a
record, and the engine reads the sector's first-pass LLRs from the slot
buffer that the owner map gives it, runs ``mk_ldpc`` on them, writes the
information bits back into the same buffer and reports the result with the
record number and generation bit of its dispatch. Every parameter the engine
uses comes from the dispatch, which carries the sector's parameter area, so a
later zone write never reaches a sector in flight. The code comes from the
loader's decoder-list bus, which the engine passes to its decoder.

Global iterations (re-equalization, a detector pass with the LDPC extrinsics
as a priori, and more LDPC iterations with the kept check messages) are not
built. They belong between the decode and the write of the sequence below,
where the engine would ask the scheduler with ``i_global_start`` and follow
``o_global_ok``.

Sequence
--------

.. list-table::
   :header-rows: 1

   * - State
     - Work
     - Ends
   * - Read
     - Requests LLR words 0 to 128 + *MB*, one per cycle
     - After the last request
   * - Fill
     - Loads the columns that the read responses do not cover
     - When every column is loaded
   * - Decode
     - Runs ``mk_ldpc`` with the dispatch's iteration limit
     - At the decoder's ``o_done``
   * - Write
     - Writes decoded words 0 to 128, one per cycle
     - After the last write, with ``o_done``

The dispatch is taken in the cycle of ``i_dispatch_valid`` and the first LLR
request follows in the next cycle. Each response arrives two cycles after its
request and is loaded into the decoder in that cycle. Slot word *w* holds
column *w* for *w* ≤ 128 and parity column *K* + *w* − 129 above, where
*K* = *NB* − *MB*, as the slot store writes them. The information columns 129
to *K* − 1 (six of them in the 17 x 152 code) are shortened entirely, so the
engine loads them with zeros in the cycles after the responses, and the
decoder replaces every shortened bit with a known zero in any case. The
decoder starts in the cycle after the last load.

After the decode the engine reads the hard decisions of columns 0 to 128 and
writes each as decoded word *c* two cycles after its read, with the record
number of the dispatch. ``o_done`` is high two cycles after the last write,
and the engine takes a new dispatch from that cycle on. A sector therefore
reports *NB* + 136 + *C* cycles in ``o_done_cycles``, where *C* is the
decoder's count from its ``i_start`` to its ``o_done``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_code_we``, ``i_code_addr``, ``i_code_entry``
     - in
     - 1, 10, 17
     - Decoder list write from the loader
   * - ``i_code_mb``, ``i_code_nb``
     - in
     - 5, 8
     - Shape of the loaded code
   * - ``i_dispatch_valid``
     - in
     - 1
     - Start on a record (only while ``o_busy`` is low)
   * - ``i_dispatch_record``, ``i_dispatch_gen``
     - in
     - ``REC_W``, 1
     - Record number and generation bit of the dispatch
   * - ``i_dispatch_limit``
     - in
     - 8
     - LDPC iteration limit from the sector's parameter area (0 is taken as 1)
   * - ``i_abort``
     - in
     - 1
     - Stop without writing (one-cycle pulse)
   * - ``o_abort_done``
     - out
     - 1
     - The engine is empty after an abort (one-cycle pulse)
   * - ``o_busy``
     - out
     - 1
     - From the cycle after a dispatch or an abort to the cycle before
       ``o_done`` or ``o_abort_done``
   * - ``o_done``
     - out
     - 1
     - Completion (one-cycle pulse)
   * - ``o_done_record``, ``o_done_gen``
     - out
     - ``REC_W``, 1
     - Record number and generation bit of the dispatch, with ``o_done``
   * - ``o_done_status``
     - out
     - 4
     - ``OK`` when the last iteration met the stop rule, else ``ITER``
   * - ``o_done_iterations``
     - out
     - 8
     - LDPC iterations run
   * - ``o_done_cycles``
     - out
     - 16
     - The ``o_done`` cycle minus the dispatch cycle, saturating
   * - ``o_rd_valid``, ``o_rd_addr``
     - out
     - 1, 8
     - LLR word read from the owned buffer
   * - ``i_rd_data``
     - in
     - 256 x 6
     - LLR word, two cycles after the read
   * - ``o_wr_valid``, ``o_wr_record``, ``o_wr_addr``, ``o_wr_data``
     - out
     - 1, ``REC_W``, 8, 256
     - Decoded word write, bit *i* being codeword bit 256 · *c* + *i* of word
       *c*

The slot side has no handshake because the owner of a buffer never shares
it, so reads are answered after a fixed two cycles and writes are always
taken. The slot store drops a write whose record no longer owns the buffer.

Abort
-----

``i_abort`` is accepted in every state, also after ``o_done`` and while
idle. From the abort cycle on the engine makes no slot request and no write,
and ``o_done`` is not raised for the aborted dispatch. The decoder receives
the same abort and finishes the layer it has begun with its writes squashed.
``o_abort_done`` follows the decoder's ``o_abort_done`` by two cycles, or
later while a slot read or a hard-decision read is still outstanding, so the
engine is empty when the scheduler sees it. The engine
takes a dispatch again from the cycle of ``o_abort_done``. A dispatch in the
cycle of an abort is ignored.

Verification
------------

``make lint`` checks ``mk_engine`` with Verilator and slang
(``UNIT_LINT``). ``make test-ldpc_engine`` runs the decoder's vector files
for both target codes through the engine with a model of the slot buffer. It
compares every decoded word, the status, the iteration count, the record and
generation bit and ``o_done_cycles`` with the model's results, aborts
decodes at the model's abort points and checks that no word is written after
an abort, and aborts the idle engine. The abort-done cycle of the engine is
not compared with a model.
