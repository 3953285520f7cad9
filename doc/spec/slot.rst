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
(``o_valid`` of framing), and the LLR beats in the cycle in which they leave
the line detector. `Read path timing`_ gives both cycles.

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

The area is written at the sector's line end from the captures described in
`Adapted captures`_. The head and pad fields of the detector parameters are
taken from a four-entry queue, which the read path fills when the sector's
stop beat leaves framing and empties once the area is written.

The scheduler's parameter request (``o_param_valid``) in cycle *p* writes
words 0 to 7 in cycles *p* to *p* + 7, and ``i_param_done`` is high in cycle
*p* + 7. A line end without a request discards its captures.

An engine reads the area of the buffer it owns through its own port, one word
per request, and the word returns two cycles later. Commit takes ``SEED`` from
a register beside each buffer's area, written together with word 0.

Read path timing
----------------

The read path (``mk_read_path`` with ``mk_read_line``, ``mk_read_area`` and
``mk_read_back``) connects its units without registers between them, so the
latency from an ADC word to the back end is the sum of the unit latencies
that the unit specifications state, plus the fixed input delay below. The
rules hold for every gate, ratio and zone, with or without adaptation, and
for both builds (``READERS`` = 1 and 2). They are written in channel cycles.
An input presented in cycle *c* is sampled at the edge that ends cycle *c*,
so a single register has a latency of one.

Every unit takes the channel's ``i_rst_n`` directly. Let *R* be the cycle
in which reset rises, the first cycle with ``i_rst_n`` high (see the
interface description, Reset). Every unit of the read path sees reset rise
in the same cycle *R*.

Front end
~~~~~~~~~

The ADC words are delayed by four registers so that the scheduler's answer
to a read gate, and the first rows of the gate's broadcast, reach the
conditioning unit ahead of the gate's first word.

.. list-table:: Front-end timing of the ADC word presented at the pins in cycle *p*
   :header-rows: 1

   * - Event
     - Cycle
   * - Word on the conditioning unit's input, with its gate marker
     - *p* + 4
   * - Conditioned word on the timing recovery unit's ``i_data``
     - *p* + 11
   * - Window of the word laid by the timing recovery NCO
     - *p* + 46

The start marker rides on the word of the cycle in which the read gate rises
at the pins, and the stop marker on the word of the cycle in which the gate
is first seen low again, as the interface description states for the gate's
samples. A gate that the scheduler refuses (overrun) gets neither marker, so
the front end treats its words as words outside any gate. The marker carries
the record number that the scheduler gives the gate one cycle after the gate
event, which is two cycles after the rising edge at the pins.

Zone row *k* of a gate that rises in cycle *t* is on the row bus in cycle
*t* + 2 + *k* (see the interface description, Zone sets). The gate's first
word reaches the conditioning unit in cycle *t* + 4, and each later unit
takes its rows when that word's marker reaches it, as its own specification
states.

From timing recovery onward every unit's output drives the next unit's input
in the same cycle: the timing recovery beats (``o_valid``) are the
equalizer's input beats, the equalizer's output beats are framing's input
beats, and framing's codeword beats are the line detector's input beats. The
erasure flag of a baud sample at the equalizer is the OR of the readers'
flags. With the equalizer's latency of six cycles after the input beat that
completes an output beat, and framing's five, a codeword beat or a framing
event leaves framing 11 cycles after the cycle in which timing recovery
presents the beat that completes it.

Framing to the back end
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Back-end events of a sector, from the cycles at framing's outputs
   :header-rows: 1

   * - Event
     - Cycle
   * - Framing presents ``o_sync``, ``o_nosync`` or ``o_trunc`` with its record
     - *s*
   * - Scheduler's ``i_sync``, ``i_nosync`` or ``i_trunc`` with the same record
     - *s*
   * - Scheduler names the sector's buffer (``o_line_valid``)
     - *s* + 1
   * - Framing presents codeword beat *b* (``o_cw_valid``)
     - *c*\ :sub:`b`
   * - Sample word *b* written to the buffer
     - *c*\ :sub:`b`
   * - Line detector input slot of beat *b*
     - *c*\ :sub:`b` − *R* − 1
   * - LLR beat *b* leaves the line detector
     - *c*\ :sub:`b` + 129
   * - Scheduler's ``i_line_end``, when beat *b* is a stop beat
     - *e* = *c*\ :sub:`b` + 129
   * - Detector adaptation capture (``o_cap_valid`` of ``mk_det_adapt``)
     - *e* + 3
   * - Scheduler's parameter request (``o_param_valid``)
     - *e* + 1
   * - Area word *w* written, for *w* = 0 to 7
     - *e* + 1 + *w*
   * - Scheduler's ``i_param_done``
     - *e* + 8

The first codeword beat always leaves framing at least one cycle after the
sync event, because it ends on a later input beat than the sync mark, so the
buffer is known by the time the first sample word is written.

Every stop beat that framing presents makes a line end 129 cycles later,
including the closing stop beat that framing emits after a truncation. The
line end carries the record of the sector whose start beat opened the
detector's run. A line end for a record that is no longer in its line pass
makes no parameter request, and its captures are dropped.

Slot phase of the line detector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The line detector counts slots from the channel reset and never restarts the
count at a gate. The beat that framing presents in cycle *c* is therefore
detector slot *c* − *R* − 1 (the detector specification puts slot 0 at the
second edge after reset with ``i_rst_n`` high), and it lies at phase
(*c* − *R* − 1) mod 4 of a four-slot segment. The first-pass LLRs of a sector
depend on this phase through the warm-up windows, so a model must place the
sector's first codeword beat at that phase, with one hole for every cycle in
which framing presents no beat. Beats of neighbouring sectors, and beats
between a stop beat and the next start beat, do not change the sector's
LLRs, because the restarts at the start and stop beats replace whatever the
warm-up carried across them.

The detectors of the engines do not share this count. An engine resets its
own detector at the start of each pass, so the sector's beat 0 is always its
slot 0 (see the engine specification).

Adapted captures
~~~~~~~~~~~~~~~~

The area receives the equalizer capture of the sector's own gate and the
detector adaptation capture of the sector. When framing presents a stop beat
in cycle *c*\ :sub:`b`, the read path queues a capture request with the
sector's record and sends it to the equalizer in cycle *c*\ :sub:`b` + 127,
which is *e* − 2. The equalizer presents the gate's capture two cycles after
the cycle in which its input beat that carries the gate's close marker is
presented, or in cycle *e* − 1 with its values of cycle *e* − 2 if the gate
is still open then (see the equalizer specification, Capture outputs). So
the read gate can fall at any time after the pad, and a sector whose gate
closes late takes the values that the equalizer held two cycles before the
line end.

The read path writes every equalizer capture into a store of one entry per
record (``mk_ram_1r1w``), because a later gate can close at the equalizer
before this sector's line end. The store is read at the line end, and words
0 to 2 of the area (the target taps and the FIR taps) are written from its
output in cycles *e* + 1 to *e* + 3.

The detector adaptation presents its capture in cycle *e* + 3 and holds it
until its next capture. Words 3 to 7 of the area hold the conditions, and the
area writer takes them from the detector adaptation's capture outputs in
cycles *e* + 4 to *e* + 8. The read path checks the record of each capture
with an assertion while the words that use it are written. The gate energy
of the sector reaches the back end with the equalizer's energy report and is
read only at commit.
