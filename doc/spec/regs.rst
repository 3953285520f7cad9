Registers and gates
===================

The register unit sits between the controller's gates and APB4 port and the
rest of the channel. ``mk_gates`` applies the gate rules of the interface
description and turns accepted edges into one-cycle events. ``mk_regs`` is the
APB4 slave. It holds the control registers, the statistics and write status
FIFOs, the erasure FIFO in ``mk_regs_erase``, the 16 zone sets with their working copies in ``mk_regs_zone``, and
the code loader ``mk_code_loader``. Two small shared blocks come with it: ``mk_fifo``, a
synchronous FIFO, and ``mk_zone_hold``, which every unit uses to keep its zone
rows.

In this section *t* is the cycle of a gate's rising edge at the pins and *f*
is the first cycle in which an accepted gate is low again.

Gate events
-----------

``mk_gates`` samples the three gate levels, the set and the tag at the pins
and decides each rising edge in its own cycle. Every event leaves one
register later.

.. list-table:: ``mk_gates`` outputs
   :header-rows: 1

   * - Port
     - Cycle
     - Meaning
   * - ``o_rd_start``, ``o_wr_start``, ``o_sv_start``
     - *t* + 1
     - Accepted rising edge
   * - ``o_wr_ignore``
     - *t* + 1
     - Ignored or refused write gate, whose packet the write path drains
   * - ``o_set``, ``o_tag``
     - *t* + 1, held
     - Set and tag of the last start or ignored write gate
   * - ``o_rd_stop``, ``o_wr_stop``, ``o_sv_stop``
     - *f* + 1
     - Accepted gate fell
   * - ``o_overlap``, ``o_close``, ``o_refused``
     - *t* + 1
     - Rule that rejected the edge, one cycle pulse into ``ERRORS``
   * - ``o_edge``
     - *t*
     - A read or write edge is accepted in this cycle (combinational)
   * - ``o_open``
     - *t* + 1 to *f*
     - An accepted read or write gate is high

A cycle counter restarts at every accepted edge and saturates at 64. An edge
that arrives while it is below 64 breaks the close rule. Reset holds the
previous gate levels at zero until the cycle after the cycle reset rises, so
a gate that is already high is seen rising in the first cycle after reset.
The read gate's start event also starts the scheduler's record
allocation.

The code loader is busy while ``o_edge`` or ``o_open`` is high, while the
write path reports ``o_busy``, and while the read path reports ``o_busy``
(a read gate in the scheduler, or a sector in a slot, a recovery slot or an
engine). A ``LOAD`` therefore never meets an edge accepted under the old code, and a gate can never be accepted under a code that is
being replaced, because an accepted ``LOAD`` clears ``VALID`` for the next
cycle.

APB timing
----------

An access has its setup cycle *S*, a first access cycle *S* + 1 and a second
access cycle *S* + 2 in which ``o_pready`` is high. The block decodes the
address and takes every side effect in *S* + 1 (register writes, list
entries, FIFO removals, ``LOAD`` and ``COMMIT``). ``o_pready``,
``o_pslverr`` and ``o_prdata`` come from registers, except the data of a zone
read that had to wait for the broadcast, described below. A flag that
follows reset keeps the block from taking an access in the cycle reset rises.
The access is also qualified with ``i_rst_n``, so nothing is taken in the
first cycle of a reset either. Without it a zone write in that cycle would
reach the programmed copy, which reset does not clear, while every register
write beside it is lost.

``ID``, ``CONFIG`` and ``VERSION`` are constants of the build. ``CONFIG`` is
formed from the parameters, and ``VERSION`` holds ``VERSION_MAJOR`` in bits
31:16 and ``VERSION_MINOR`` in bits 15:0, both from ``mk_regs_pkg``. This
release reads 1.0 (``0x00010000``).

An access to ``0x1000`` to ``0x1FFF`` that is aligned and, for a write, has
every strobe bit set goes to the recovery unit in *S* + 1 (``o_rec_valid``
with the write flag, the low 12 address bits and the data). The unit answers
in *S* + 2, and ``o_prdata`` and ``o_pslverr`` take its data and error in
that cycle. ``CREDIT_CAP`` drives ``o_credit_cap`` from its register, and a
read of ``CREDIT`` returns ``i_credit`` of *S* + 1, sign-extended.

Zone set storage
----------------

The programmed copy sits in eight ``mk_ram_1r1w`` of 32 bits by 256 words,
one per row parity and APB word, so an APB word write is one RAM write and no
read-modify-write is needed. The working copy exists only for the row pairs
that hold an adaptive row (``ZROW_ADAPTIVE`` in ``mk_pkg``), seven pairs per
set, in two ``mk_ram_1r1w`` of 128 bits by 112 words, one per row parity. The
working address is *set* · 7 plus the pair's index from a constant table.

A broadcast reads one row pair in each cycle *t* + 1 + 2\ *p* for pairs
*p* = 0 to 15, from all ten RAMs at once. Row 2\ *p* leaves straight from the
RAM output in cycle *t* + 2 + 2\ *p* and row 2\ *p* + 1 from a holding
register one cycle later, which gives row *k* in cycle *t* + 2 + *k*. The read port is therefore free in every other cycle. An APB zone
read uses the port in its setup cycle, or in its first access cycle when the
setup cycle meets a broadcast read. The two reads can never both meet the
broadcast.

.. list-table:: Broadcast timing for an edge in cycle *t*
   :header-rows: 1

   * - Cycle
     - Action
   * - *t* + 1
     - Start event, read of pair 0, choice of copy for rows 0 and 1, their
       software-write marks cleared
   * - *t* + 2 + 2\ *p*
     - Row 2\ *p* on ``zrow``, programmed copy of pair *p* written to the
       working copy where it was chosen
   * - *t* + 3 + 2\ *p*
     - Row 2\ *p* + 1 on ``zrow``, read of pair *p* + 1 (up to pair 15)
   * - *t* + 33
     - Row 31, the last

The choice of copy for an adaptive row and the software-write marks are as
in the interface description. The marks are flip-flops, one per adaptive row
and set. A software write in the cycle of a pair's read keeps the mark set.

Write-back port
---------------

The equalizer and the detector adaptation write their adapted rows through
one port. A write-back is taken in a cycle with ``i_wb_valid`` and
``o_wb_ready`` high. It writes the working copy of the row unless the row is
fixed or marked as written by software (a software write to the row in the
same cycle does not count), in which case it is dropped. ``o_wb_ready`` is
low from the start event to the last row of a broadcast, so write-back never
meets the broadcast's copy. ``o_zrow_work`` is high with a broadcast row that
was sent from the working copy. ``ADAPT_CTRL`` leaves on ``o_adapt_eq`` and
``o_adapt_det``.

.. list-table:: Write-back port
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_wb_valid``, ``o_wb_ready``
     - in, out
     - 1, 1
     - Handshake
   * - ``i_wb_set``, ``i_wb_row``
     - in
     - 4, 5
     - Set and row
   * - ``i_wb_data``
     - in
     - 128
     - Adapted row

Code loader
-----------

The loader keeps, for the load in progress, the shape registers, an entry
count per list, the decoder's layer count, a 152-bit column mask and a block
count of the current layer, 3-bit saturating block counts per information
column for both lists, 8-bit saturating block counts per layer for both
lists, the state of the dual-diagonal check (shift *x*, middle layer *m*,
and one flag per parity block seen) and a single checksum. Decoder terms are
added to the checksum and encoder terms subtracted, so check 8 passes when it
is zero. Each term goes through a four-stage pipeline: the block index
*r* · 152 + *c*, two 10-bit by 32-bit partial products with the constant,
their sum, and the accumulation, which first mixes the product *p* into
*p* XOR rotl(*p*, 13) XOR rotl(*p*, 27). A plain sum of the products would
check only the sum of the block keys, so a list in which two blocks trade
their shifts would pass. The mix is invertible, so a single changed block
still fails check 8.

``COMMIT`` sets ``CHECKING`` for seven cycles. The per-column and per-layer
comparisons are registered, then reduced to one flag per check, and the
first failing check is taken in the seventh cycle. ``VALID`` and ``ERROR``
change in the eighth cycle after the cycle that takes the ``COMMIT`` write.
The saturating counts cannot hide a failure, because a decoder count above
5 already fails check 6 and a decoder layer count is at most 152.

Check 9 holds the decoder to its ``DEG_MAX`` of 64 blocks per layer
(``LAYER_BLOCKS_MAX`` in ``mk_regs_pkg``). The block count of the current
layer clears at each layer end and saturates at 64, and an entry that arrives
while it is 64 sets a sticky flag. The two values must be kept equal, because
a longer layer would overrun the decoder's block FIFO.

Every accepted list entry is forwarded one cycle later on the code store
write bus, with its index. The test of bits 7:5 of an encoder entry sets the
same per-entry flag as the layer range test, so check 5 catches it in the
existing stage. Encoder entries are forwarded with bits 7:5 cleared, because
a failed list is still written to the code store and the write path asserts
that its encoder list never holds those bits. A decoder entry has no zero
bits below bit 17. ``o_code_mb``, ``o_code_nb``, ``o_code_k``,
``o_code_x`` and ``o_code_m`` hold the loaded code's parameters while
``o_code_valid`` is high.

Erasure statistics
------------------

The erased-bit count of a sector is taken in the read line chain
(``mk_read_line``), from the beats that framing hands to the line detector.
The flags on those beats are already the OR of both readers in TDMR, because
the line chain merges them ahead of the equalizer. A 16-bit counter loads
the popcount of a beat's eight flags on a first-beat flag, adds it on every
later codeword beat, and ignores the pad beat (last-beat flag). In the cycle
in which framing signals that the pad beat was emitted (``o_done``), the
counter and framing's event tag are registered, and in the next cycle the
line chain presents the entry to ``mk_regs`` on ``o_erase_valid``,
``o_erase_tag`` and ``o_erase_count``, the count saturated at 32,767. Framing
emits the pad beat only for a sector that kept its sync mark to the end, so
the closing beats of a truncated sector never make an entry. A replaced sync
candidate restarts the count with its own first beat.

``mk_regs_erase`` holds the 16-entry ``mk_fifo`` of 31-bit entries (tag in
bits 15:0, count in bits 30:16) and decodes its two registers. Its read data
and hit flag join the control block's read multiplexer. A read of
``ERASE_STAT`` in the first access cycle *S* + 1 returns the head entry of
that cycle with ``VALID`` set and removes it. An entry presented while the
FIFO is full is dropped and pulses ``ERASE_OVERFLOW`` into ``ERRORS``, and
a removal in the same cycle does not make room. An entry presented in cycle
*e* is visible to a read whose first access cycle is *e* + 1 or later.

Shared blocks
-------------

``mk_fifo`` has parameters ``WIDTH`` and ``DEPTH`` and a valid/ready
handshake on both sides. Data leaves from the head register array with no
latency, ``o_ready`` is high while the FIFO is not full, and ``o_level`` gives
the entries held. The storage is flip-flops, so keep it to small depths.

``mk_zone_hold`` has parameters ``ROW_FIRST`` and ``ROWS``. It copies the
rows ``ROW_FIRST`` to ``ROW_FIRST`` + ``ROWS`` − 1 from the ``zrow`` bus into a
next copy, and makes the next copy current in the cycle after ``i_mark``. The
marker must not arrive in a cycle in which one of the unit's own rows is on
the bus. ``o_set`` gives the set of the current copy.

Assertions
----------

Each module ends with concurrent assertions: at most one open accepted gate,
no two events in one cycle, accepted edges at least 64 cycles apart, a gate
high in the first cycle after reset rising in that cycle, exactly one wait
state (two for an access phase that begins in the cycle reset rises), one
erasure entry removed per read at most, no broadcast restart while one runs, a deferred zone read
never meeting a broadcast read, rows leaving in order, write-back never
meeting a broadcast copy, list entries only inside a load, a refused load
leaving the code unchanged, the checksum pipeline drained when the result is
taken, and the FIFO level matching its pointers.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``make test-top_regs``
     - Every register of ``sw/mk_regs.h`` (reset value, writable bits,
       ``o_pslverr`` on writes to read-only registers and on partial strobes),
       ``VERSION`` against the release in the register map, all 37 gaps of
       the control block, unmapped regions, zone sets read and
       written over APB, the broadcast of every row and its copy flag against a
       model of the copy choice, ``ADAPT_CTRL``, write-back, ``RESTORE``, software-write marks, zone reads
       during a broadcast, ``mk_zone_hold`` on the bus, back-to-back accesses,
       the statistics, write status and erasure FIFOs with overflow, an
       erasure entry and a statistics entry that meet the removal of an
       entry from a full FIFO,
       the counters, the interrupt, an access held through reset, an access
       cut by reset in its setup cycle and a zone write cut in its first
       access cycle, an access in the first cycle after reset, an access
       phase that begins in the cycle reset rises, and a broadcast cut by reset
   * - ``make test-top_gates``
     - Start, stop and ignore events with their cycles, set and tag, the
       close rule at 63 and 64 cycles, overlap, two gates rising together, a
       read gate under a servo gate, refusal without a code and during a
       load, gates high through reset and rising with reset
   * - ``make test-top_gate_servo``
     - A servo gate rising in an open read gate and in an open write gate:
       no start event for it, ``GATE_OVERLAP`` set, the outer gate's start
       and stop unchanged, the servo gate still ignored after the outer gate
       falls, and its next edge accepted once it has fallen
   * - ``make test-top_loader``
     - Both target codes accepted with *K*, *x*, *m* and the code store
       writes checked, 21 damaged codes each failing its expected check
       with ``VALID`` never set (including encoder lists that differ from the
       decoder list in layer counts, block count or shift, and encoder
       entries with bit 5 or bit 7 set), a generated 23 x 152 code whose layer 5
       holds 64 blocks accepted and the same code with 65 and 131 blocks in
       that layer failing check 9, list write errors, a list write and a
       ``CODE_SHAPE`` write refused while the checks run, and a load refused
       while a read gate is open, while a write is in progress, in the cycle
       of a write-gate edge and while the write path drains a packet, and
       reset in the middle of a load and during the checks

``make formal`` proves ``dv/formal/gates.sby`` on ``mk_gates`` with free gate,
set, tag and code inputs from reset, unbounded (abc pdr): at most one accepted
gate is open, no two events share a cycle, start events are at least 64
cycles apart, and a read or write start follows a cycle with a valid code.

The write-back port, the statistics FIFO, the write status FIFO and erasure
FIFO inputs and the scheduler counters are driven by ``force`` in
``top_regs``, so that test does not check the erased-bit count.
``make test-rt_erase_stat`` compares the count with the read chain model at
the top level.
