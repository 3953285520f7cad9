Decoding engine
===============

``mk_engine`` decodes one sector at a time. The scheduler dispatches it on a
record, and the engine works on the slot buffer that the owner map gives it.
It reads the sector's parameter area and first-pass LLRs, runs ``mk_ldpc``,
and when the decoder ends without convergence it can run global iterations.
A global iteration re-equalizes the slot's baud samples with the engine's own
``mk_fir``, runs the engine's own ``mk_det`` over the codeword and the pad
with the LDPC extrinsics as a priori, and resumes LDPC with the new channel
LLRs and the kept check messages. At the end the engine writes the
information bits back into the buffer and reports the result with the record
number and generation bit of its dispatch.

Every parameter the engine uses comes from the sector's parameter area (Slot
store, "Parameter area"), so a later zone write or adaptation never reaches a
sector in flight. The code comes from the loader's decoder-list bus, which the
engine passes to its decoder. The engine registers the word, column and beat
counts it derives from the code's *MB* and *NB*, so they follow a load one
cycle later. A load is refused while an engine is busy, so no dispatch sees
the difference.

Sequence
--------

Cycle numbers below count from the dispatch cycle *t*\ :sub:`0`, the cycle in
which ``i_dispatch_valid`` is high. *K* = *NB* − *MB* is the first parity
column, and the transmitted sector is *N* = 4,101 + 32 · *MB* beats long: the
4,100 payload beats, 32 beats per parity column and the pad beat.

.. list-table:: Phases of a sector
   :header-rows: 1

   * - Phase
     - Work
     - Cycles
   * - Area
     - Requests area words 0 to 7, one per cycle
     - *t*\ :sub:`0` + 1 to *t*\ :sub:`0` + 8
   * - Load
     - Requests LLR words 0 to 128 + *MB*, one per cycle, and loads each
       response into the decoder and the channel memory two cycles later, then
       loads zeros into the shortened columns 129 to *K* − 1
     - *t*\ :sub:`0` + 1 to *t*\ :sub:`0` + *NB* + 2
   * - Decode
     - Runs ``mk_ldpc`` with ``ITER_LIMIT`` from the area
     - ``i_start`` at *t*\ :sub:`0` + *NB* + 3, *C* cycles to the decoder's
       ``o_done``
   * - Global pass
     - Detector pass and channel update, see below
     - *N* + 136 cycles from the decoder's ``o_done`` to its next ``i_start``
   * - Write
     - Reads the hard decisions of columns 0 to 128 and writes decoded words
       0 to 128
     - 133 cycles from the decoder's last ``o_done`` to ``o_done``

The area is read in parallel with the LLR words, so it adds no cycles to a
normal dispatch. Each area word arrives two cycles after its request, and the
engine holds the whole area in registers from *t*\ :sub:`0` + 11 to the end
of the sector.

Slot word *w* holds column *w* for *w* ≤ 128 and parity column
*K* + *w* − 129 above. The information columns 129 to *K* − 1 are shortened
entirely, so the engine loads them with zeros in the cycles after the last
response, and the decoder replaces every shortened bit with a known zero in
any case. The decoder starts in the cycle after the last load.

Global iterations
-----------------

In the cycle of the decoder's ``o_done`` the engine decides what follows. If
the decoder converged, the engine writes back. If not, it starts a global
iteration when both

* ``i_global_ok`` is high in that cycle, and
* the number *G* of global iterations already run on this dispatch is below
  ``GLOBAL_LIMIT`` from the area,

and writes back its best decisions (the hard decisions of the last
iteration) otherwise. ``i_global_ok`` comes from the scheduler's credit pool
and deadline (see the scheduler's specification, "Credit pool"). When the
engine starts a global iteration it raises ``o_global_start`` for one cycle,
the cycle after the decoder's ``o_done``, whatever ``i_global_ok`` is in
that cycle. That cycle is cycle *P* = 0 of the pass.

The pass streams one beat per cycle with no stall. In the pass cycles below,
beat *b* runs from 0 to *N* − 1, and beat *N* − 1 is the pad beat.

.. list-table:: Pass timing, in cycles after *P*
   :header-rows: 1

   * - Event
     - Cycle
   * - Sample word *b* requested
     - *b*
   * - Sample word *b* returned
     - *b* + 2
   * - Detector reset
     - 4
   * - FIR input for output beat *b* (words *b* − 1, *b*, *b* + 1)
     - *b* + 3
   * - Detector input beat *b*
     - *b* + 6
   * - Detector output beat *b*
     - *b* + 135
   * - Column *c* written to the decoder and the channel memory, *l*\ :sub:`c`
       being the last beat of the column
     - *l*\ :sub:`c` + 136
   * - Decoder ``i_start`` with ``i_resume``
     - *N* + 135

The detector is reset in pass cycle 4, so beat 0 is its slot 0 and every pass
is one detector case in the sense of the detector's test vectors: beats back
to back from slot 0, the start beat first and the stop beat last, and
nothing after. The output of the pad beat is not used.

Equalization
~~~~~~~~~~~~

The FIR input word of beat *b* is the sample word *b* of the slot for 0 ≤ *b*
< *N*, and zero for *b* = −1 and *b* = *N*. So the FIR is the FIR of the
equalizer specification with the sector's taps from the area, applied to the
kept baud samples of every reader, with samples before the codeword and after
the pad beat taken as zero. The first seven codeword bits and the pad beat are
therefore equalized differently from the line pass, whose FIR saw the
preceding and following samples.

Detector inputs
~~~~~~~~~~~~~~~

The detector takes ``det_param_t`` from the area (``G1``, ``G2``,
``HEAD_KNOWN``, ``PAD_KNOWN``, ``HEAD``, ``PAD`` and the 32 conditions), the
start flag on beat 0 and the stop flag on beat *N* − 1.

Lane *l* of beat *b* carries transmitted bit *t* = 8\ *b* + *l*, which is
codeword bit *j* = *t* for *b* < 4,100 and *j* = *t* + *K* · 256 − 32,800
above (the pad beat then gives *j* = *NB* · 256 + *l*). Its erasure flag
follows ``ERASE_MODE``:

.. list-table::
   :header-rows: 1

   * - ``ERASE_MODE``
     - Mode
     - Erasure flag of bit *j*
   * - 0, 3
     - Normal
     - The flag kept in sample word *b*
   * - 1
     - Ignore flags
     - 0
   * - 2
     - Forced window
     - 1 when ``ERASE_START`` ≤ *j* < ``ERASE_START`` + ``ERASE_LENGTH``,
       else 0, whatever the kept flag

Its a priori LLR is

  *A*\ (*j*) = clamp(*P*\ (*j*) − *L*\ (*j*), −32, 31)

with *P*\ (*j*) the decoder's APP value of bit *j* and *L*\ (*j*) the
channel LLR of bit *j* in the engine's channel memory, both as they stand
when the decoder ended. The pad beat's a priori is 0. A dispatch from samples
uses a zero a priori on every beat.

Channel and APP update
~~~~~~~~~~~~~~~~~~~~~~

The engine's channel memory holds one 256-lane word of 6-bit LLRs per column
and is written at the load and by every pass. For each transmitted column
*c* (0 to 128, then *K* to *NB* − 1, in that order) the pass collects the
detector's output LLRs *L'* of the column's beats. Lanes that no beat covers
(lanes 32 to 255 of column 128) are +31, a known zero, as in the slot. When
the column is complete, in pass cycle *l*\ :sub:`c` + 136, the engine writes

  *P'*\ (*j*) = clamp(*P*\ (*j*) − *L*\ (*j*) + *L'*\ (*j*), −127, 127)

to every lane of the column through the decoder's APP write port and *L'* to
the channel memory. The difference *P* − *L* is the one taken for the a priori
of the same column before its first beat entered the detector, unsaturated.
Shortened bits stay known zeros because *P* = 127 and *L* = *L'* = 31 on them.
The fully shortened columns 129 to *K* − 1 are neither read nor written.

Then the decoder starts with ``i_resume`` high, so it keeps the check
messages of the previous run and begins with *R*\ :sub:`old` from them. Its
iteration limit is again ``ITER_LIMIT``.

Dispatch from samples
---------------------

With ``i_dispatch_from_samples`` high in the dispatch cycle the engine does
not read the first-pass LLRs. It reads the area in cycles *t*\ :sub:`0` + 1
to *t*\ :sub:`0` + 8 and starts a pass at *P* = *t*\ :sub:`0` + 9 with a zero
a priori. In pass cycles 0 to *K* − 130 it loads zeros into the shortened
columns 129 to *K* − 1. Each transmitted column is loaded into the decoder's
LLR load port and written to the channel memory in pass cycle
*l*\ :sub:`c` + 136, with the lanes that no beat covers at +31. The decoder
then starts without ``i_resume`` in pass cycle *N* + 135, and the sector goes
on as after a normal load. ``o_global_start`` is not raised for this pass and
*G* does not count it.

Completion
----------

``o_done`` is high 133 cycles after the decoder's last ``o_done``, and the
engine takes a new dispatch from that cycle on. With *C*\ :sub:`0` to
*C*\ :sub:`G` the decoder's cycles from each ``i_start`` to its ``o_done``:

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - ``o_done_cycles``
     - *NB* + 136 + *C*\ :sub:`0` + Σ\ :sub:`g=1..G` (*N* + 136 +
       *C*\ :sub:`g`), or *N* + 277 + *C*\ :sub:`0` + Σ\ :sub:`g=1..G`
       (*N* + 136 + *C*\ :sub:`g`) from samples, saturating at 65,535
   * - ``o_done_iterations``
     - Sum of the decoder's ``o_iterations`` over its *G* + 1 runs,
       saturating at 255
   * - ``o_done_globals``
     - *G*
   * - ``o_done_status``
     - ``OK`` when the last run converged, else ``ITER``

With *MB* = 23 a global iteration costs *N* + 136 = 4,973 cycles plus the
LDPC iterations that follow it.

Abort
-----

``i_abort`` is accepted in every phase, also after ``o_done`` and while idle.
From the abort cycle *A* on the engine makes no slot request, no slot write,
no APP or channel write and no decoder load, and ``o_done`` and
``o_global_start`` are not raised for the aborted dispatch. The decoder
receives the same abort, and the detector is reset in cycle *A* + 1, which
drops every beat in it. The slot, area and sample reads, the FIR and the APP
reads in flight are empty by cycle *A* + 3. ``o_abort_done`` is high two
cycles after the decoder's ``o_abort_done``, which comes in cycle *A* + 2
when the decoder is idle (area, load, pass and write phases) and at most a
layer's reads plus ten cycles later while it decodes (see the decoder's
specification, "Pipeline and schedule"). So the engine is empty of every
pipeline and scoreboard entry when the scheduler sees ``o_abort_done``, and
it answers an abort outside the decode phase in cycle *A* + 4.

The engine takes a dispatch again from the cycle of ``o_abort_done``. A
dispatch in the cycle of an abort is ignored.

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
   * - ``i_dispatch_from_samples``
     - in
     - 1
     - Begin with a detector pass instead of the first-pass LLRs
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
   * - ``i_global_ok``
     - in
     - 1
     - The scheduler allows a global iteration
   * - ``o_global_start``
     - out
     - 1
     - A global iteration starts (one-cycle pulse, the cycle after the
       decision)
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
     - ``OK`` when the last run met the stop rule, else ``ITER``
   * - ``o_done_iterations``
     - out
     - 8
     - LDPC iterations of every run
   * - ``o_done_globals``
     - out
     - 3
     - Global iterations run
   * - ``o_done_cycles``
     - out
     - 16
     - The ``o_done`` cycle minus the dispatch cycle, saturating
   * - ``o_prd_valid``, ``o_prd_addr``
     - out
     - 1, 3
     - Parameter area word read
   * - ``i_prd_data``
     - in
     - 256
     - Area word, two cycles after the read
   * - ``o_rd_valid``, ``o_rd_addr``
     - out
     - 1, 8
     - LLR word read from the owned buffer
   * - ``i_rd_data``
     - in
     - 256 x 6
     - LLR word, two cycles after the read
   * - ``o_srd_valid``, ``o_srd_addr``
     - out
     - 1, 13
     - Sample word read
   * - ``i_srd_data``
     - in
     - ``READERS`` x 64 + 8
     - Sample word, two cycles after the read
   * - ``o_wr_valid``, ``o_wr_record``, ``o_wr_addr``, ``o_wr_data``
     - out
     - 1, ``REC_W``, 8, 256
     - Decoded word write, bit *i* being codeword bit 256 · *c* + *i* of word
       *c*

The slot side has no handshake because the owner of a buffer never shares
it, so reads are answered after a fixed two cycles and writes are always
taken. The slot store drops a write whose record no longer owns the buffer.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``mk_engine``
     - Sequencer, area registers, load and write-back, the channel and
       extrinsic memories, decoder
   * - ``mk_engine_pass``
     - Sample reads, FIR window, erasure modes, a priori feeder, detector
   * - ``mk_engine_update``
     - Column collection and the APP, load and channel writes

The a priori of a column is taken from one APP read and one channel read in
the cycles before its first beat reaches the detector, and the difference
*P* − *L* of every lane is kept in an 8-word extrinsic memory until the
column's update, so the update needs no second read of either memory.
The read enable and address of that memory and the flag of the pass's last
cycle are decoded from the pass counter a cycle early and come straight from
flops, because the read enable drives every tile of the memory.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Check
     - Result
   * - ``make test-engine_global``
     - The model's engine vectors (``make engine-vectors``, 16 sectors of the
       read chain model at 19 dB on the 23 x 152 code): decoded words,
       status, iterations, global iterations and ``o_done_cycles`` of every
       case, and the ``o_abort_done`` cycle of the aborted ones
     - 15 cases, all equal
   * - ``make test-engine_global``
     - 24 cases per target code built from codewords of the model's encoder,
       with samples on a known target and an identity FIR: a first-pass
       decode, one and two global iterations from garbage first-pass LLRs,
       no grant, the global limit reached, a dispatch from samples, an abort
       in the area, load, decode, pass (three points) and write-back phases,
       each followed by a dispatch in the cycle of ``o_abort_done``, and the
       three erasure modes with a forced window across the payload end and
       one at the first parity bit
     - 48 cases, no mismatch
   * - ``make test-engine_global_tdmr``
     - The same model vectors and encoder cases on a two-reader engine. In
       the model vectors the second reader has zero taps and carries random
       samples, and in the encoder cases both readers carry the sector's
       samples with half the centre tap each
     - 15 and 48 cases, no mismatch
   * - ``make test-rt_global``
     - Two written sectors (one per target code) read back at 23 dB at the
       top level with an iteration limit of 1 and a global limit of 7: the
       payload, status OK, at least one global iteration and one iteration
       per decoder run
     - 2 sectors, each decoded after 1 global iteration
   * - ``make test-ldpc_engine``
     - The decoder's vector files for both target codes through the engine
       with a model of the slot buffer and no grant, as a first-pass decode
     - 24 cases, all equal
   * - ``make lint``
     - Verilator ``-Wall`` and slang on ``mk_engine``, ``mk_engine_pass``
       and ``mk_engine_update`` and in both builds
     - Clean

The encoder cases need no model of the engine. They check every decoded
word against the encoded codeword wherever the engine reports convergence,
and require convergence where the stimulus allows it. They check the
sequence rules of this specification against the decoder's own port timing:
the first decoder start, ``o_global_start`` one cycle after each
unconverged ``o_done`` while a grant and the limit allow it, the resumed
start *N* + 135 cycles later, ``o_done_cycles``, ``o_done_iterations``,
``o_done_globals`` and the status. They check that every transmitted bit
receives a channel LLR in every pass, that erased bits get a zero LLR in the
normal and forced-window modes, that flagged bits do not in the
ignore-flags and forced-window modes and that no whole beat outside the
window is erased, that no slot word is written after an abort and that
``o_abort_done`` follows the decoder's by two cycles, and four cycles after
an abort outside decoding. The number of global iterations of the two
global-iteration cases is checked as a lower bound only, because it depends
on the detector and decoder values, which the model vectors compare
bit-exactly.

Not verified
~~~~~~~~~~~~

The model vectors have one reader and abort only while the decoder runs, so
aborts in the other phases are checked against the stated cycle rules only.
The top-level test runs one global iteration per sector on a single reader
and does not compare the engine's fields with the model. The scheduler's
``o_dispatch_recovery`` drives ``i_dispatch_from_samples``, so only recovery
jobs dispatch from samples.
