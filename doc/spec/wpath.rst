Write path
==========

The write path ``mk_wpath`` turns one packet from the write stream into one
sector on the media. It takes the 512 data words from an intake FIFO a fixed
lead ahead of the media, computes the CRC, scrambles the payload and
accumulates the LDPC parity as the data passes. The media sequencer then
writes the preamble, the sync marks, the codeword and the pad at the zone's
bit rate, 3 to 8 bits per cycle, each bit with its precompensation code.

The sector format, the CRC, the scrambler and the code convention are those
of the interface description ("Sector format" and "Code lists"). This
specification adds what the write path decides. Cycle numbers are clock cycles at the
``mk_channel`` pins. *t* is the cycle of the write gate's rising edge and
*f* is the first cycle in which an accepted write gate is low again.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_start``
     - in
     - 1
     - Accepted write gate, high in cycle *t* + 1
   * - ``i_stop``
     - in
     - 1
     - Accepted write gate fell, high in cycle *f* + 1
   * - ``i_ignore``
     - in
     - 1
     - Ignored or refused write gate, high in cycle *t* + 1
   * - ``i_set``, ``i_tag``
     - in
     - 4, 16
     - Set and tag, valid with ``i_start`` (tag also with ``i_ignore``)
   * - ``i_zrow``
     - in
     - ``zrow_t``
     - Zone rows, row *k* in cycle *t* + 2 + *k*
   * - ``i_enc_we``, ``i_enc_addr``, ``i_enc_entry``
     - in
     - 1, 10, 17
     - Encoder list write from the code loader
   * - ``i_code_mb``, ``i_code_nb``, ``i_code_x``, ``i_code_m``
     - in
     - 5, 8, 8, 5
     - Shape of the loaded code, stable while ``o_busy`` is high
   * - ``i_ws_*``, ``o_ws_tready``
     - in, out
     -
     - Write stream
   * - ``o_wr_enable``, ``o_wr_bits``, ``o_wr_count``, ``o_wr_precomp``
     - out
     - 1, 8, 4, 8 x 4
     - Writer driver, equal to the ``mk_channel`` pins
   * - ``o_status_valid``, ``o_status``
     - out
     - 1, 21
     - Write status entry (``write_status_t``) to the registers
   * - ``o_busy``
     - out
     - 1
     - A write gate is still being served
   * - ``o_dropped``
     - out
     - 1
     - A write gate event was dropped, high in cycle *t* + 2

Every output comes from a register.

Sector on the media
-------------------

A sector is the following sequence of NRZ bits. Sector bit 0 is the first
bit written.

.. list-table::
   :header-rows: 1

   * - Field
     - Length
     - Bit *i* of the field
   * - Preamble
     - ``PRE_LEN``
     - 1 if *i* mod 4 < 2, else 0
   * - SM1
     - ``SM1_LEN``
     - ``SM1_PATTERN`` bit *i* mod 32
   * - Gap
     - ``GAP_LEN``
     - 1 if *i* mod 4 < 2, else 0
   * - SM2
     - ``SM2_LEN`` if ``SM2_EN``, else 0
     - ``SM2_PATTERN`` bit *i* mod 32
   * - Codeword
     - 32,800 + 256 · *MB*
     - Transmitted codeword bit *i*
   * - Pad
     - ``PAD_LEN``, then up to 7 more bits
     - ``PAD_PATTERN`` bit *i* mod 16

The header length *H* is the sum of the first four lengths, and the sector
length is *S* = *H* + 32,800 + 256 · *MB* + ``PAD_LEN``. The pad runs on past
``PAD_LEN`` to the end of the cycle that carries bit *S* − 1, so the last
cycle is full.

Bit rate
--------

The write path places bit instants the way the read path's NCO does, at the
zone's ``RATIO`` ADC samples per bit. *R* is ``RATIO`` (row 0, Q2.22) taken
as an integer and clamped to ``0x400000`` to ``0xA00000`` (1.0 to 2.5). A
cycle spans eight ADC samples, so sector bit *b* is written in sector cycle

   *c*\ (*b*) = ⌊ *b* · *R* / 2\ :sup:`25` ⌋.

The first bit sits on the first sample of sector cycle 0 (start phase zero),
and the instants are exact, with no rounding. Sector cycle *c* is pin cycle
*T*\ :sub:`0` + *c*, with *T*\ :sub:`0` = *t* + 94.

In sector cycle *c*, ``o_wr_enable`` is high, ``o_wr_count`` is the number
*n* of bits *b* with *c*\ (*b*) = *c*, and ``o_wr_bits[j]`` for *j* < *n* is
the sector bit *p* + *j*, where *p* is the number of bits in earlier cycles.
The clamp keeps *n* between 3 and 8. Unused lanes of ``o_wr_bits`` and
``o_wr_precomp`` are zero. The sector ends with sector cycle
*c*\ (*S* − 1), pin cycle *T*\ :sub:`last`. In every other cycle
``o_wr_enable`` is low and ``o_wr_count`` is zero.

The hardware computes the eight candidate instants of a cycle in parallel
from a 25-bit phase register (three integer and 22 fraction bits, in
samples), which holds the first instant of the cycle. It counts the
candidates below 8.0 and subtracts 8.0 from the first instant past the
window. A second copy of this accumulator runs 64 cycles ahead of the media
for the intake.

Precompensation
---------------

``o_wr_precomp[j]`` is ``PRECOMP[x]`` from row 26, where *x* is the pattern
index of the bit in lane *j* (zone field ``PRECOMP``). The history of the
three previous bits runs across cycles and starts at zero with sector bit 0.

Intake
------

The intake lead is *E* = 64 cycles. Word *k* of the sector (write-stream beat
*k* of the packet, *k* = 0 to 511) is due in pin cycle

   *D*\ :sub:`k` = *T*\ :sub:`0` + *c*\ (*H* + 64 *k*) − 64.

A word is on time if its beat was transferred in a cycle before
*D*\ :sub:`k`. The intake then takes it from the FIFO in cycle
*D*\ :sub:`k`, scrambles it and passes it to the CRC, the encoder and the
media. A word that is not on time is late. The write path replaces it by 64
zeros for the CRC, the encoder and the media, sets ``UNDERRUN``, and discards
the beat when it arrives. Later words keep their places, so beat *k* + 1
always becomes word *k* + 1.

Packets
~~~~~~~

Every write gate consumes exactly one packet, the beats up to and including
the first one with ``i_ws_tlast``. Packets are consumed in the order of the
gates. The write path holds the gates whose status is not yet pushed in a
queue of eight entries, and the head of the queue owns the stream.

.. list-table::
   :header-rows: 1

   * - Beat of the head packet
     - Action
   * - Beat *k* ≤ 511 of a sector still being written, on time
     - Pushed into the FIFO
   * - Beat *k* ≤ 511, late, or transferred in or after the sector's end
       cycle *e* (see `Write status`_)
     - Discarded
   * - Beat 512 or later
     - Discarded, ``LENGTH`` set
   * - Any beat of an ignored or refused gate
     - Discarded, the status has ``REFUSED``
   * - First beat
     - ``i_ws_tuser`` compared with the gate's tag, ``TAG_MISMATCH`` if
       they differ
   * - ``i_ws_tlast`` on beat *k* < 511
     - ``LENGTH`` set

A beat transferred in the cycle in which its word is due is late. A late word
due in the cycle in which the packet's last beat is transferred sets
``UNDERRUN``. A late word due after that cycle is written as zeros without it,
because the packet was short. If the head of the queue is an earlier gate
whose packet is still arriving when a word of the current sector is due, that
word is late as well.

``o_ws_tready`` is high in a cycle exactly when, at the start of that cycle,
the queue is not empty, the head packet has not yet delivered its last beat,
and either the head is not a sector still being written or the FIFO holds
fewer than 16 words. A gate enters the queue in cycle *t* + 2, so its packet
can start in that cycle if the queue was empty. The next gate's packet can
start in the cycle in which the previous gate's status is pushed.

Payload
~~~~~~~

The CRC-32 runs 64 bits per cycle over the 512 words as written, zeros
included. If any word was replaced by zeros, through ``UNDERRUN`` or a
short packet, the write path inverts the CRC (XOR ``0xFFFFFFFF``) before
scrambling. You can then rely on such a sector failing its CRC check when it
is read back, rather than returning the zeros as good data. The scrambler
runs 64 payload bits per cycle and covers the 32 CRC bits.

Encoder
-------

The parity part is dual-diagonal (interface description, "Code lists"), so
the parity columns *p*\ :sub:`0` to *p*\ :sub:`MB−1` (column *K* + *j* is
*p*\ :sub:`j`) are the unique solution of *H* · *c* = 0 for the info part.
With rot(*v*, *s*)[*i*] = *v*\ [(*i* + *s*) mod 256] and
λ\ :sub:`r` the XOR of rot(info column *c*, *s*) over the blocks (*r*, *c*,
*s*) of layer *r*:

.. list-table::
   :header-rows: 1

   * - Parity column
     - Value
   * - *p*\ :sub:`0`
     - XOR of λ\ :sub:`r` over all layers
   * - *p*\ :sub:`1`
     - λ\ :sub:`0` XOR rot(*p*\ :sub:`0`, *x*)
   * - *p*\ :sub:`j+1`, 1 ≤ *j* ≤ *MB* − 2
     - λ\ :sub:`j` XOR *p*\ :sub:`j`, XOR *p*\ :sub:`0` when *j* = *m*

The encoder takes each info column when its fourth word has passed the
intake and walks that column's entries of the encoder list, one per cycle.
For each entry it rotates the column in a two-stage barrel rotator, reads
λ\ :sub:`r` from a 24 x 256 one-read one-write RAM, XORs and writes it
back, and also XORs the rotated column into a running *p*\ :sub:`0`. A
per-row valid bit, cleared at each sector's start, makes the first read of a
row return zero. Info column 128 holds the 32 scrambled CRC bits and zeros,
and columns 129 to *K* − 1 are shortened, so their entries are skipped.

After column 128 the back-substitution reads λ\ :sub:`0` to
λ\ :sub:`MB−2`, one per cycle. The parity overwrites λ in the same RAM:
*p*\ :sub:`0` goes to row *MB* − 1, whose λ is never needed, and
*p*\ :sub:`j+1` to row *j*.

The last data word is due 64 cycles before the media writes its first bit,
and the media reaches the scrambled CRC at least 8 cycles after that. By
count of the pipeline, the encoder finishes columns 127 and 128 and the
back-substitution, and the media loads the first two parity rows, about
25 + *MB* cycles after the last word is due. That leaves at least 20 cycles
of margin at ``RATIO`` 1.0 with *MB* = 23. An assertion in the media
sequencer fires in simulation if a codeword word is not in its window when a
lane needs it.

Memories
--------

Every memory sits behind ``mk_ram_1r1w``.

.. list-table::
   :header-rows: 1

   * - Memory
     - Shape
     - Use
   * - Intake FIFO
     - 16 x 64
     - Beats waiting for their due cycle
   * - Word buffer
     - 16 x 64
     - Scrambled words waiting for the media, word *k* at *k* mod 16
   * - Encoder list
     - 768 x 14
     - Layer, shift and column end of each list entry
   * - Layer parities
     - 24 x 256
     - λ\ :sub:`r` during accumulation, then the parity columns

Write status
------------

The status entry is described under "Write status" in the interface
description. It is pushed on ``o_status_valid`` for one cycle, at the head of
the queue, in cycle max(*a*, *e*) + 2, where *a* is the cycle in which the
packet's last beat was transferred. For an ignored or refused gate *e* is
*a*. For an accepted gate *e* is *T*\ :sub:`last` if the sector was written
to the end, or *f* + 1 if the gate fell early.

Early gate fall
~~~~~~~~~~~~~~~

When the gate falls in cycle *f* and *T*\ :sub:`last` ≥ *f* + 2, the sector
ends early. ``o_wr_enable`` is low from cycle *f* + 2, and the status has
``EARLY_END``. The FIFO is emptied, the encoder stops, and every remaining
beat of the packet up to ``i_ws_tlast`` is discarded. Words due from cycle
*f* + 1 on are not taken and do not set ``UNDERRUN``. In cycle *f* + 1 the rule
for ``o_ws_tready`` still counts the sector as being written. From cycle
*f* + 2 it does not, and the FIFO is empty. The cycles written are
*T*\ :sub:`0` to *f* + 1, so a gate that falls in cycle *T*\ :sub:`0` − 2 or
earlier writes nothing, and one that falls in *T*\ :sub:`0` − 1 writes one
cycle. A gate that stays high past *T*\ :sub:`last` writes nothing more.

Busy
~~~~

``o_busy`` is high in a cycle exactly when the queue holds a gate or a
dropped gate waits at the start of that cycle. It rises in cycle *t* + 2 and
falls in the cycle in which the last gate's status is pushed. It covers the sector on the media, because an accepted gate leaves
the queue only after its sector has ended. The code loader refuses a load
while it is high.

Limits and reset
----------------

The queue holds eight gates. A write gate event (``i_start`` or
``i_ignore`` in cycle *t* + 1) is dropped when, among the earlier gates whose
status is pushed after cycle *t* + 2, there are eight queued gates or at
least one dropped gate. A gate whose status is pushed in cycle *t* + 2 has
left the queue in time, so it does not count. A dropped gate is treated as
an ignored gate that never enters the queue:

* it writes nothing, so ``o_wr_enable`` stays low as for an ignored gate,
  even when the gate unit accepted it;
* ``o_dropped`` is high in cycle *t* + 2, and the registers set the sticky
  error bit ``WGATE_DROPPED``;
* it consumes exactly one packet, in the order of the gates, after the
  packets of every earlier gate, and discards every beat of it;
* its status is pushed in cycle *a* + 2, where *a* is the cycle in which the
  packet's last beat was transferred, with ``REFUSED`` and ``DROPPED`` set,
  ``LENGTH`` as for any packet, ``TAG_MISMATCH`` clear, ``UNDERRUN`` and
  ``EARLY_END`` clear, and ``TAG`` equal to ``i_ws_tuser`` on the packet's
  first beat.

Dropped gates wait in a counter, not in the queue. Because every gate that
arrives while a dropped gate waits is dropped as well, the dropped gates are
always the last gates in the order, and their packets follow those of the
queued gates. ``o_ws_tready`` treats a waiting dropped gate as the head of
the queue once the queue is empty. Up to 255 dropped gates can wait. A gate
event that arrives while 255 wait (none of them pushing its status in cycle
*t* + 2) is lost: it raises ``o_dropped`` but consumes no packet and pushes
no status. The controller avoids all of this by sending each packet before
raising further write gates.

Reset clears the queue, the FIFO, the sector state and every output. It does
not clear the encoder list RAM, which the code loader writes after reset.
``o_ws_tready`` and ``o_wr_enable`` are low in reset and in the first cycle
after it, because the queue is empty.

Verification
------------

The top-level write tests check the pins against the write path model
bit for bit and precompensation code for code, TREADY included, and check
*H* · *c* = 0 on the codeword taken from ``o_wr_bits``.
``make test-write_basic`` covers both target codes, slow and fast ratios,
zone switches between sectors, stream pacing and the tag independence of the
CRC.
``make test-write_errors`` covers late words, short, long and one-beat
packets, tag mismatches, refused, ignored and early-ended gates, a code load
during a write and reset. ``make test-write_random`` runs sectors with drawn
fields and pacing from named seeds. ``make test-write_drop`` fills the queue
with eight short gates and no packets, then raises a ninth gate, an ignored
tenth and an eleventh held for 6,000 cycles, which are dropped and write
nothing. It raises a twelfth gate once three queued gates have left, which is
dropped because dropped gates still wait, then sends every packet (one of a
dropped gate with a first-beat tag unlike its gate's, and one of three beats)
and checks each status, the pins and ``ERRORS`` against the model before a
normal sector is written.

``make formal`` proves the intake invariants of ``mk_wpath_intake`` with
``dv/formal/wpath_intake.sby`` at 8 beats, a FIFO of 4 words, a queue of
4 gates and room for 3 dropped gates, with gate events in any cycle
(abc pdr, unbounded). A gate is never queued while a dropped gate waits. The FIFO never holds more than its depth, it
holds words only for the sector being written, and those words are exactly
the beats from the due count up to the next beat to arrive, so no word is
lost, repeated or shifted. ``dv/formal/wpath_rate.sby`` proves by
induction, for every ratio from ``0x400000`` to ``0xA00000``, that the
bit-rate accumulator's phase stays below the ratio and that every cycle
carries 3 to 8 bits. The same properties run as assertions in every
simulation at full size.
