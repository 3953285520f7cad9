Interface
=========

Menkent-RDC runs on one clock (``i_clk``, 360 MHz) with one synchronous
active-low reset (``i_rst_n``). Every port is sampled or driven on the rising
edge of ``i_clk``. The block has no other clock domain, so the reset described
under `Reset`_ is the reset of the whole block.

The channel is built as ``mk_channel``. Two builds ship.

.. list-table::
   :header-rows: 1

   * - Parameter
     - SR build
     - TDMR build
     - Range
     - Meaning
   * - ``READERS``
     - 1
     - 2
     - 1, 2
     - Readers combined ahead of detection
   * - ``ENGINES``
     - 2
     - 2
     - 1 to 4
     - Iterative decoding engines
   * - ``SLOTS``
     - 8
     - 8
     - 4 to 16
     - Sector slots for normal sectors
   * - ``RECOVERY_SLOTS``
     - 2
     - 2
     - 1, 2
     - Slots owned by the recovery unit
   * - ``Z``
     - 256
     - 256
     - 256
     - Circulant size

Elaboration stops with ``$fatal`` when ``READERS``, ``ENGINES``, ``SLOTS`` or
``RECOVERY_SLOTS`` is outside its range. A simulation stops at time zero when
``Z`` is not 256, because the write path encoder supports that size only.
Besides the two builds, lint and elaboration also cover the size corners
``ENGINES`` = 1 with ``SLOTS`` = 4, ``ENGINES`` = 4 with ``SLOTS`` = 16, and
the TDMR build with ``ENGINES`` = 4, and the two SR corners also run
top-level tests. No channel build uses ``RECOVERY_SLOTS`` = 1, which only the
scheduler's own proof and unit test exercise.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_adc_data``
     - in
     - READERS x 8 x 6
     - Eight ADC samples per reader and cycle, two's complement, lane 0 first
       in time
   * - ``i_rd_gate``
     - in
     - 1
     - Read gate (level)
   * - ``i_wr_gate``
     - in
     - 1
     - Write gate (level)
   * - ``i_sv_gate``
     - in
     - 1
     - Servo gate (level)
   * - ``i_gate_set``
     - in
     - 4
     - Zone parameter set, sampled at a gate's rising edge
   * - ``i_gate_tag``
     - in
     - 16
     - Sector tag, sampled at a gate's rising edge
   * - ``o_rs_tvalid``, ``i_rs_tready``
     - out, in
     - 1, 1
     - Read stream handshake (AXI4-Stream)
   * - ``o_rs_tdata``
     - out
     - 64
     - Read data, or the status beat
   * - ``o_rs_tuser``
     - out
     - 1
     - Marks the status beat
   * - ``o_rs_tlast``
     - out
     - 1
     - Last beat of a sector (the status beat)
   * - ``i_ws_tvalid``, ``o_ws_tready``
     - in, out
     - 1, 1
     - Write stream handshake (AXI4-Stream)
   * - ``i_ws_tdata``
     - in
     - 64
     - Write data
   * - ``i_ws_tuser``
     - in
     - 16
     - Sector tag, valid on the first beat of a packet
   * - ``i_ws_tlast``
     - in
     - 1
     - Last beat of a packet
   * - ``o_ss_tvalid``, ``i_ss_tready``
     - out, in
     - 1, 1
     - Servo stream handshake (AXI4-Stream)
   * - ``o_ss_tdata``
     - out
     - 32
     - Servo frame word
   * - ``o_ss_tlast``
     - out
     - 1
     - Last word of a servo frame
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``i_paddr``
     - in
     - 16
     - APB4 byte address, word aligned
   * - ``i_pwdata``, ``i_pstrb``, ``i_pprot``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes, protection
   * - ``o_prdata``, ``o_pready``, ``o_pslverr``
     - out
     - 32, 1, 1
     - APB4 read data, ready, error
   * - ``o_wr_enable``
     - out
     - 1
     - Write current on, from the first preamble bit to the last pad bit
   * - ``o_wr_bits``
     - out
     - 8
     - Bits to write this cycle, bit 0 first in time
   * - ``o_wr_count``
     - out
     - 4
     - Number of valid bits in ``o_wr_bits`` (3 to 8 while enabled, 0 otherwise)
   * - ``o_wr_precomp``
     - out
     - 8 x 4
     - Precompensation code for each bit of ``o_wr_bits``
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, high while any enabled cause is set

Every output is driven from a register, with two exceptions. ``o_prdata``,
``o_pready`` and ``o_pslverr`` are valid in the APB access phase only. The
read stream outputs leave the commit unit's four-entry output FIFO through its
head multiplexer. ``o_rs_tvalid`` is the FIFO's level compared with zero, and
``o_rs_tuser`` and ``o_rs_tlast`` are gated with it.

Gates
-----

Gates are levels. A rising edge is a cycle in which a gate is high and was low
in the previous cycle. After reset every gate counts as low, so a gate that is
high in the first cycle after reset rises in that cycle. ``i_gate_set`` and
``i_gate_tag`` are sampled in the cycle of the rising edge and are ignored at
every other time.

Read, write and servo gates are exclusive. A gate that rises while another gate
is high is ignored until it falls, and the sticky error bit ``GATE_OVERLAP``
is set. A gate that rises fewer than 64 cycles after the previous accepted
gate's rising edge is ignored in the same way and sets ``GATE_CLOSE``. The
servo gate obeys this rule too, because every accepted edge starts a zone row
broadcast that lasts 34 cycles (see `Zone sets`_). A read or write gate that
rises while the loaded code is not valid is refused and sets
``GATE_REFUSED``. An edge that breaks several rules sets only the first of
``GATE_OVERLAP``, ``GATE_CLOSE`` and ``GATE_REFUSED``. An ignored or refused
write gate still consumes its packet from the write stream (see
`Write stream`_). A write gate that rises while the write path already holds
eight write gates, or while an earlier dropped gate still waits for its
packet, is dropped. It writes nothing, sets ``WGATE_DROPPED`` and still
consumes its packet. Up to 255 dropped gates can wait for their packets. A
write gate that is dropped while 255 wait is lost. It sets ``WGATE_DROPPED``
but consumes no packet and pushes no write status. The write path
specification gives the exact cycles.

The ADC word of the rising-edge cycle is the gate's first sample. The ADC
word of the cycle in which the gate is seen low again is the first sample
after the gate.

Zone sets
---------

Software programs 16 parameter sets. A gate's ``i_gate_set`` selects the set
that every unit uses for that gate's sector, from the first sample of the gate
to the sector's last output. Sets are never read by a unit at any other time,
so software can rewrite any set that no gate is using without stopping the
channel.

Each set is 32 rows of 128 bits. Rows are written and read over APB as four
32-bit words, word 0 holding bits 31 to 0. A row is adaptive or fixed. An
adaptive row has a programmed copy, which only software writes, and a working
copy, which adaptation writes back at the end of a gate. A fixed row has the
programmed copy only.

.. list-table:: Row allocation
   :header-rows: 1

   * - Rows
     - Unit
     - Adaptive
     - Fields
   * - 0
     - Timing recovery
     - no
     - :ref:`zone-itr`
   * - 1
     - Conditioning
     - no
     - :ref:`zone-cond`
   * - 2, 3
     - Framing and sector format
     - no
     - :ref:`zone-frame`
   * - 4 to 6
     - Equalizer taps
     - yes
     - :ref:`zone-eq`
   * - 7
     - Equalizer target
     - yes
     - :ref:`zone-eq`
   * - 8
     - Equalizer control
     - no
     - :ref:`zone-eq`
   * - 12 to 21
     - Detector predictors, biases and weights
     - yes
     - :ref:`zone-det`
   * - 22
     - Detector control
     - no
     - :ref:`zone-det`
   * - 23
     - Detector adaptation control
     - no
     - :ref:`zone-det`
   * - 24, 25
     - Back end (iteration limits, budget, scrambler)
     - no
     - :ref:`zone-back`
   * - 26, 27
     - Write path
     - no
     - :ref:`zone-write`
   * - 28, 29
     - Servo
     - no
     - :ref:`zone-servo`
   * - 9 to 11, 30, 31
     - none
     - no
     - Reserved, read as written

At every accepted gate's rising edge in cycle *t*, the registers read the
selected set and broadcast its rows to every unit, row *k* in cycle
*t* + 2 + *k*. For an adaptive row the working copy is sent, unless the set's
``RESTORE`` bit is set or software wrote that row since it was last
broadcast, in which case the programmed copy is sent and also copied into the
working copy. Reset marks every adaptive row as written, so the first gate on
a set after reset sends and loads its programmed copy. ``SW_WRITTEN`` shows
the marks per set. Each unit keeps the rows it uses as a next copy and makes it
current when the gate's first sample reaches the pipeline stage that uses the
field. The ADC input is delayed so that the first sample reaches every unit
after its rows have arrived.

An APB write to a set takes effect at the next gate that selects the set. If
it lands while that set is being broadcast, each row carries either its old or
its new value, so software must not write a set during the 40 cycles after a
gate that selects it rises.

The equalizer (rows 4 to 7) and the detector adaptation (rows 12 to 21)
adapt during a read gate when ``ADAPT_CTRL`` enables them, and write their
rows back into the working copy when the gate closes at the unit. Each row of
the broadcast is flagged as sent from the working copy or from the programmed
copy. A unit whose live values belong to the same set as the new gate keeps
its live values instead of loading a row group that came entirely from the
working copy, so back-to-back gates on one set continue adapting even when
the previous gate's write-back has not landed yet. A row group with any row
sent from the programmed copy (``RESTORE`` or a software write) is loaded.

Write-back never overwrites a software write. A unit drops its queued rows
once a later broadcast of the same set reaches it, because that gate either
keeps the live values or loads the programmed copy, and the registers drop a
write-back to a row that is marked as written in the cycle they take it.
Write-back waits while a broadcast runs. A fixed row read from the working
copy region returns its programmed copy.

A sector's parameter area receives the equalizer values captured when its
gate closes at the equalizer, or two cycles before the sector's stop beat
leaves the line detector if the gate is still open then, and the detector
values captured when its stop beat leaves the line detector (see the
equalizer specification, Capture outputs). The read gate can therefore fall
at any time after the pad.

The line detector always starts a sector from its gate's broadcast values.
The detector rows of a gate are written back after its last codeword beat
leaves the line detector, so a gate on the same set whose edge comes earlier
(back-to-back sectors) broadcasts the values from before that write-back.

Register map
------------

Registers are 32 bits wide. Every access has exactly one wait state, so
``o_pready`` is high in the second cycle of the access phase. ``i_pstrb`` must
be all ones on a write; a write with any other strobe is completed with
``o_pslverr`` and changes nothing. ``i_pprot`` is ignored. An access to an
address outside the map or with ``i_paddr[1:0]`` not zero, a write to a
read-only register, or a read of a write-only register completes with
``o_pslverr`` and changes nothing. A code list entry at index 768 or above is
outside the map.

.. list-table:: Address regions
   :header-rows: 1

   * - Range
     - Contents
   * - ``0x0000`` to ``0x00FF``
     - Control and status registers
   * - ``0x1000`` to ``0x1FFF``
     - Recovery slots and commands (see `Recovery`_)
   * - ``0x2000`` to ``0x3FFF``
     - Zone sets, programmed copy, set *s* row *r* word *w* at
       ``0x2000 + 0x200*s + 0x10*r + 4*w``
   * - ``0x4000`` to ``0x5FFF``
     - Zone sets, working copy, same layout, read only
   * - ``0x8000`` to ``0x8BFF``
     - Decoder code list, entry *i* at ``0x8000 + 4*i``, write only
   * - ``0xA000`` to ``0xABFF``
     - Encoder code list, entry *i* at ``0xA000 + 4*i``, write only

.. include:: regs/control.rst

Code lists
----------

The channel holds one quasi-cyclic LDPC code with circulant size *Z* = 256,
*MB* block rows (layers) and *NB* block columns, of which the first
*K* = *NB* − *MB* carry information. A non-zero block at layer *r*,
column *c* with shift *s* connects check *i* of layer *r* with codeword bit
*c* · *Z* + ((*i* + *s*) mod *Z*).

The decoder list holds every non-zero block, layer by layer in processing
order. Within a layer, entries may come in any order, which is the order in
which the decoder reads and writes their columns.

.. list-table:: Decoder list entry
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - Column *c*
   * - 15:8
     - Shift *s*
   * - 16
     - Last entry of its layer
   * - 31:17
     - Zero

The encoder list holds the blocks of the information columns only, column by
column from column 0, in any order within a column.

.. list-table:: Encoder list entry
   :header-rows: 1

   * - Bits
     - Field
   * - 4:0
     - Layer *r*
   * - 7:5
     - Zero
   * - 15:8
     - Shift *s*
   * - 16
     - Last entry of its column
   * - 31:17
     - Zero

The parity part must be dual-diagonal. Column *K* has exactly three blocks: at
layers 0 and *MB* − 1 with one shift *x* ≠ 0, and at one layer *m* with
0 < *m* < *MB* − 1 and shift 0. Column *K* + *j*, for *j* from 1 to *MB* − 1,
has exactly two blocks, at layers *j* − 1 and *j*, both with shift 0.

Software loads a code by writing ``CODE_CTRL.LOAD``, then ``CODE_SHAPE``,
then the decoder and encoder lists in any interleaving, each list from entry
0 upward, then ``CODE_CTRL.COMMIT``. ``COMMIT`` ends the load, so list and
``CODE_SHAPE`` writes and a further ``COMMIT`` complete with ``o_pslverr``
until the next accepted ``LOAD``. The load is refused and
``CODE_LOAD_REFUSED`` is set if a read or write gate is open or rises in the
cycle in which the ``LOAD`` write takes effect, if the write path is still
writing a sector or draining a packet, or if any engine or slot, recovery
slots included, holds a sector. A refused ``LOAD`` completes without
``o_pslverr`` and leaves the loaded code valid. An accepted ``LOAD`` clears
``CODE_STATUS.VALID`` at once, so every read and write gate is refused until a
commit passes.

A list write outside a load or while the checks of a ``COMMIT`` run, a write
to any entry other than the next one of its list, and a ``CODE_SHAPE`` write
after the first entry or while the checks run complete with ``o_pslverr`` and
change nothing. A read of either list completes with ``o_pslverr``. Bits 31:17
of an entry are ignored. The loader checks each entry as it arrives and keeps
counts, flags and a running checksum, so ``COMMIT`` takes a fixed time.
``CODE_STATUS.CHECKING`` is set while the checks run, and ``VALID`` and
``ERROR`` change 7 cycles after the cycle in which the ``COMMIT`` write
completes. ``VALID`` is set only if all of the following hold. Otherwise
``CODE_STATUS.ERROR`` is set with the number of the first failing check. The
limit of 768 entries in check 2 holds by the address map.

.. list-table:: Loader checks
   :header-rows: 1

   * - Number
     - Check
   * - 1
     - 1 ≤ *MB* ≤ 24, *NB* ≤ 152 and *K* · 256 ≥ 32,800
   * - 2
     - The decoder list has at most 768 entries, exactly *MB* layer ends, the
       last entry ends a layer, and every column is below *NB*
   * - 3
     - No column appears twice in one layer
   * - 4
     - The parity part is dual-diagonal as stated above
   * - 5
     - The encoder list has exactly *K* column ends, the last entry ends a
       column, every layer is below *MB* and bits 7:5 of every entry are zero
   * - 6
     - Every information column has 3 to 5 blocks in the decoder list
   * - 7
     - Both lists give the same block count per information column and per
       layer
   * - 8
     - Both lists give the same checksum, the sum modulo 2\ :sup:`32` over the
       information blocks of *p* XOR rotl(*p*, 13) XOR rotl(*p*, 27), where
       *p* = (((*r* · 152 + *c*) · 256 + *s*) · 2654435761) modulo
       2\ :sup:`32` and rotl rotates a 32-bit word left
   * - 9
     - No layer of the decoder list has more than 64 blocks, parity blocks
       included

Sector format
-------------

A sector on the media is, in order of writing: the preamble, SM1, the gap,
SM2 (if enabled), the codeword and the pad. Field lengths and patterns come
from the zone set (:ref:`zone-frame`). The preamble and the gap repeat the
pattern 1, 1, 0, 0. Bits are NRZ, a 1 being one write-current polarity.

The payload is the 4,096 data bytes followed by a CRC-32, 32,800 bits. Data
byte *k* bit *j* (bit 0 the least significant) is payload bit 8 · *k* + *j*,
and write-stream beat *m* carries bytes 8 · *m* to 8 · *m* + 7, byte 8 · *m*
in ``tdata[7:0]``. The CRC is the IEEE 802.3 CRC-32 (polynomial
``0x04C11DB7``, reflected, initial value and final XOR ``0xFFFFFFFF``) over
the 4,096 data bytes only, so a sector can be read under any tag. CRC bit *j*
is payload bit 32,768 + *j*. If any of the 512 data words was not taken from
the write stream (an underrun or a short packet), the write path inverts the
CRC before scrambling, so the sector fails its CRC check when it is read.

The scrambler is a 16-bit Fibonacci LFSR with polynomial
*x*\ :sup:`16` + *x*\ :sup:`15` + *x*\ :sup:`13` + *x*\ :sup:`4` + 1, loaded
with the zone's seed at payload bit 0 (a zero seed is replaced by
``0xFFFF``). For each payload bit the LFSR output bit (the register's bit 15)
is XORed into the bit, then the register shifts left by one with the
feedback (the XOR of bits 15, 14, 12 and 3) entering bit 0. Scrambling covers
the CRC.

Codeword bits 0 to 32,799 are the scrambled payload and bits 32,800 to
*K* · 256 − 1 are shortened zeros, which are neither written nor read.
Parity bits follow at *K* · 256 onward. Transmitted bit *t* is codeword bit
*t* for *t* < 32,800 and codeword bit *t* + *K* · 256 − 32,800 above. The
transmitted codeword is *NB* · 256 − (*K* · 256 − 32,800) bits long.

Write stream
------------

Every accepted, ignored, refused or dropped write gate consumes exactly one
packet from the write stream, the beats up to and including the first one
with ``i_ws_tlast``, and a lost write gate (see `Gates`_) consumes none. A
packet has 512 beats. ``i_ws_tuser`` on its first beat carries the tag, which
is compared with the gate's tag. The write path specification gives the
packet rules and the cycle timing of ``o_ws_tready``.

.. include:: regs/write_status.rst

Read stream
-----------

Every admitted read gate yields exactly one record on the read stream, in the
order of the gates. A record with data is 512 data beats followed by one
status beat. A record without data is the status beat alone. ``o_rs_tuser``
and ``o_rs_tlast`` are high on the status beat and low on data beats.
``o_rs_tdata`` holds every value stable while ``o_rs_tvalid`` is high and
``i_rs_tready`` is low.

.. list-table:: Status beat
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - Tag of the read gate
   * - 19:16
     - Status code
   * - 20
     - Recovery result
   * - 23:21
     - Global iterations, zero in a ``NOSYNC`` or ``TRUNC`` record, free in a
       ``FORCED`` record
   * - 31:24
     - LDPC iterations, all passes, zero in a ``NOSYNC`` or ``TRUNC`` record,
       free in a ``FORCED`` record
   * - 47:32
     - Corrected bits, saturating at 65,535, zero in a record without data
   * - 63:48
     - Error energy of the equalizer (mean squared slicer error over the
       gate's first 4,096 beats, relative to a bit amplitude of 1.0, times
       4,096, saturating at 65,535), zero in a record without data

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Name
     - Data beats
     - Meaning
   * - 0
     - ``OK``
     - 512
     - Decoded, CRC good
   * - 1
     - ``ITER``
     - 512
     - Iteration or budget limit reached without a zero syndrome
   * - 2
     - ``DEADLINE``
     - 512
     - Ended at the sector's deadline
   * - 3
     - ``CRC``
     - 512
     - Zero syndrome, CRC failed
   * - 4
     - ``FORCED``
     - 0
     - Force-ended to free a slot
   * - 5
     - ``NOSYNC``
     - 0
     - No sync mark found in the gate
   * - 6
     - ``TRUNC``
     - 0
     - Gate fell before the codeword ended

Recovery
--------

A sector whose record has data but is not ``OK`` with a good CRC, and a
force-ended sector, keep its buffer in a recovery slot when one of the
``RECOVERY_SLOTS`` slots is empty, and its record still goes out in its place
on the read stream. Otherwise the buffer is freed at once. A held buffer
stays in its slot until you release it, so it is not available to new
sectors, and with both slots held the next failed sector's buffer is freed.
The recovery registers at ``0x1000 + 0x100*s`` (slot *s*) give the held
sector's tag and first status, take the settings to change and take the
commands. Their layout, the command outcomes in ``RERROR`` and the rewrite of
the buffer's parameter area are given in the recovery specification
("Registers", "Commands"). An access to any other word of the region, a
write to a read-only register and a read of ``RCMD`` complete with
``o_pslverr``.

A re-decode runs on an engine that no normal sector needs. It starts from
the buffer's kept samples with the area's settings, and it is aborted and
later restarted from the samples whenever a normal sector waits for an
engine, so it never delays a normal sector's decoding and it never causes a
force-end.

Each finished re-decode yields exactly one result record on the read stream,
in the same format as a normal record: 512 data beats and a status beat when
the result's status is ``OK``, else the status beat alone. The status beat
carries the held sector's tag, the job's status, ``Recovery result`` set, the
job's LDPC and global iterations, the corrected bits against the sector's
first-pass signs (zero for a result without data), and an energy of zero. The CRC is checked as for a normal
record, so a result whose job ended ``OK`` but whose CRC fails comes out with
its data beats and ``CRC``. The status beat also enters the statistics FIFO.

A result record is started only in a cycle in which no read gate is open, no
buffer is held by a sector on its way to the read stream (line pass,
parameter write, waiting, decoding or committing) and no record waits for
commit. It is never placed inside another record. A record that becomes
ready while a result is on the stream follows the result's status beat, so
it waits at most for one result record. With back-to-back reads, results
therefore come out once the reads stop. Results of the two slots come out in
the order in which their jobs finished, slot 0 first when both finished in
the same cycle. A slot returns to ``HELD`` in the cycle after its own
result's status beat is queued, and you can then command the slot again or
release it.

At the channel level a re-decode never sees ``CODE`` in ``RERROR``, because
a code load is refused while any recovery slot holds a buffer (see `Code
lists`_).

Servo stream
------------

Every servo gate in which the servo address mark is found yields one frame of
six words on the servo stream, unless the gate falls before the frame's
last burst word or the frame finds the two-frame servo FIFO full. A dropped
frame is counted in ``SERVO_DROP``, and a gate without a frame is counted in
``SERVO_MISS``. Backpressure on the servo stream never holds up the
demodulator. ``o_ss_tlast`` is high on word 5, and ``o_ss_tdata`` and
``o_ss_tlast`` hold their values while ``o_ss_tvalid`` is high and
``i_ss_tready`` is low. The servo field, the detection rules, the frame
timing and the time stamp are given in the servo specification.

.. list-table:: Servo frame
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0, 19:16
     - Tag and set of the servo gate, bits 31:20 zero
   * - 1
     - 31:0
     - Time stamp, the number of the ADC word at the mark counted from the
       cycle in which reset rises
   * - 2
     - 15:0, 23:16
     - Track number, sector number, bits 31:24 zero
   * - 3
     - 15:0, 31:16
     - Burst amplitudes A and B
   * - 4
     - 15:0, 31:16
     - Burst amplitudes C and D
   * - 5
     - 15:0, 31:16
     - PES = (A − B) / (A + B) and QPES = (C − D) / (C + D), Q1.14 two's
       complement

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - No sync mark before the window closes or the gate falls
     - Status-only record, ``NOSYNC``
   * - False sync match before the sync window opens
     - Ignored
   * - Read gate falls inside the codeword
     - Status-only record, ``TRUNC``
   * - No free slot at a sync mark
     - The oldest slot-holding record whose line pass has ended and whose
       commit has not started is force-ended, ``FORCED``
   * - Record ring full at a read gate
     - Gate refused, counted in ``OVERRUN``, tag latched
   * - Write stream empty when data is needed
     - Zeros written, write status ``UNDERRUN``
   * - Gate rises while another gate is high
     - Later gate ignored, ``GATE_OVERLAP`` set
   * - No servo address mark in a servo gate
     - No frame, counted in ``SERVO_MISS`` bits 15:0
   * - Servo gate falls before the frame's last word
     - No frame, counted in ``SERVO_MISS`` bits 31:16
   * - Servo frame finds the servo FIFO full
     - Frame dropped whole, counted in ``SERVO_DROP``
   * - Write gate rises while eight write gates or a dropped gate wait for
       their statuses
     - Gate dropped, ``WGATE_DROPPED`` set, packet consumed, write status
       ``REFUSED`` and ``DROPPED``
   * - Write gate dropped while 255 dropped gates wait for their packets
     - Gate lost, ``WGATE_DROPPED`` set, no packet consumed, no write status
   * - Code fails the loader's checks
     - Code invalid, read and write gates refused until a valid code is loaded
   * - APB access outside the map
     - ``o_pslverr``

Reset
-----

Reset is synchronous, so it acts from the cycle after ``i_rst_n`` is first
sampled low. From that cycle up to and including the cycle in which it rises,
``o_pready``, ``o_ws_tready``, ``o_rs_tvalid``, ``o_ss_tvalid``,
``o_wr_enable`` and ``o_irq`` are low, ``o_wr_count`` is zero and every gate
is ignored, so no port accepts a transfer. The cycle it rises is the first
cycle in which ``i_rst_n`` is high, and the first cycle after reset is the
one after it. One cycle of reset is enough. The
block takes an APB access, with its side effects, in the first cycle of the
access phase in which ``i_rst_n`` is high and was high in the cycle before,
and raises ``o_pready`` in the next cycle. Nothing is taken while reset lasts,
so an access phase that begins in the cycle reset rises gets one extra wait
state. Reset clears every control register, FIFO, counter, record and
slot, marks the code invalid, and marks every adaptive zone row as written by
software. It does not clear the zone sets or the code lists, which are RAMs,
so software reloads a code after every reset and must program a set before a
gate selects it. An APB access that starts in the first cycle after reset
completes normally.

Meeting requests
----------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - APB write to a set while a gate uses it
     - Written at once. The gate keeps the values broadcast at its edge
   * - APB write to a set while it is being broadcast
     - Each row carries its old or its new value, order free
   * - APB write to a code list outside a load
     - ``o_pslverr``, nothing written
   * - ``CODE_CTRL.LOAD`` while a write gate, an engine or a slot is busy
     - Refused, ``CODE_LOAD_REFUSED`` set, old code stays valid
   * - Write gate and read gate rise in one cycle
     - Both ignored, ``GATE_OVERLAP`` set
   * - Software write and adaptation write-back to one row
     - The row software wrote after the gate's broadcast is skipped by
       write-back, because its mark is set. In the same cycle both requests
       are taken: the software
       value enters the programmed copy, the adapted value the working copy,
       and the row stays marked, so the next gate on the set loads the
       software value
   * - Software write to a row in the cycle its broadcast reads it
     - The old value is broadcast and the row stays marked as written, so
       the next gate on the set sends the new value
   * - Adaptation write-back while a broadcast runs
     - Write-back waits until the broadcast has ended
   * - ``CODE_CTRL.LOAD`` in the cycle of a read or write gate edge
     - Load refused, ``CODE_LOAD_REFUSED`` set, the gate is accepted under
       the old code
   * - Servo frame offered in the cycle the FIFO's head frame leaves, FIFO
       full
     - Frame dropped, the leaving frame does not make room
   * - ``ERRORS`` clear in the cycle its cause fires again
     - The bit stays set
   * - FIFO entry arrives in the cycle software removes one
     - Both take effect, unless the FIFO was full. Then the entry is
       dropped and its overflow bit set, and the removal does not make room

Zone set fields
---------------

Field positions are bit positions within the row. Unlisted bits are
reserved, read as written and ignored by the units.

.. include:: zone/itr.rst
.. include:: zone/cond.rst
.. include:: zone/frame.rst
.. include:: zone/eq.rst
.. include:: zone/det.rst
.. include:: zone/back.rst
.. include:: zone/write.rst
.. include:: zone/servo.rst
