LDPC decoder
============

``mk_ldpc`` decodes one codeword of the loaded quasi-cyclic code by layered
normalized min-sum. Every cycle it reads one column of column sums (APP
values) from its APP memory, rotates it by the block's shift, subtracts the
check messages that this layer sent in the previous iteration, and folds the
result into per-lane minimum finders. When a layer's last block has passed,
the new check messages are added back and the columns are written in the
order in which they were read. Layers overlap in the pipeline. A scoreboard
holds every column whose write is still pending, and a read of such a column
waits until the write happens (stall), or takes the written value in the
cycle of the write (bypass). The result is identical to processing the layers
strictly one after another. The decoder stops as soon as its per-layer
checks show that the hard decisions form a codeword. Between decodes you can
read and rewrite the APP values and then resume with the check messages kept,
which is how an engine continues a sector after a global iteration.

The code convention is the one of the decoder list in the interface
specification: a block of layer *r*, column *c* and shift *s* connects check
*i* of layer *r* with codeword bit *c* · *Z* + ((*i* + *s*) mod *Z*). Lane *i*
of the rotated column therefore holds codeword bit *c* · *Z* + ((*i* + *s*)
mod *Z*), and lane *i* of every rotated column of a layer belongs to check
*i* of that layer.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``Z``
     - 256
     - Circulant size, a power of two from 4
   * - ``NB_MAX``
     - 152
     - Block columns the APP memory and the scoreboard hold
   * - ``MB_MAX``
     - 24
     - Layers the check-message memory holds
   * - ``NNZ_MAX``
     - 768
     - Entries of the code store
   * - ``DEG_MAX``
     - 64
     - Blocks per layer, a power of two
   * - ``INFO_BITS``
     - 32,800
     - First shortened codeword bit

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_code_we``
     - in
     - 1
     - Decoder list entry write
   * - ``i_code_addr``
     - in
     - 10
     - Entry index
   * - ``i_code_entry``
     - in
     - 17
     - Entry, bit fields of the decoder list entry
   * - ``i_code_mb``, ``i_code_nb``
     - in
     - 5, 8
     - Layers *MB* and block columns *NB* of the loaded code
   * - ``i_load_valid``
     - in
     - 1
     - Channel LLR column write
   * - ``i_load_column``
     - in
     - 8
     - Column of the LLRs
   * - ``i_load_llr``
     - in
     - *Z* x 6
     - Channel LLRs, lane *i* in bits 6 *i* + 5 to 6 *i*
   * - ``i_start``
     - in
     - 1
     - Start decoding (one-cycle pulse)
   * - ``i_resume``
     - in
     - 1
     - Keep the stored check messages, sampled with ``i_start``
   * - ``i_iter_limit``
     - in
     - 8
     - Iteration limit of this start, sampled with ``i_start``
   * - ``i_abort``
     - in
     - 1
     - Abort (one-cycle pulse)
   * - ``o_busy``
     - out
     - 1
     - High from the cycle after ``i_start`` to the cycle before ``o_done``
       or ``o_abort_done``
   * - ``o_done``
     - out
     - 1
     - Decoding ended (one-cycle pulse)
   * - ``o_converged``
     - out
     - 1
     - The decoder stopped on the stop rule, valid from ``o_done`` to the
       next start
   * - ``o_iterations``
     - out
     - 8
     - Iterations of this start, valid from ``o_done`` to the next start
   * - ``o_abort_done``
     - out
     - 1
     - Abort finished with the pipeline and the scoreboard empty (one-cycle
       pulse)
   * - ``i_hd_re``, ``i_hd_column``
     - in
     - 1, 8
     - Hard-decision read of one column
   * - ``o_hd_valid``, ``o_hd_data``
     - out
     - 1, *Z*
     - Hard decisions two cycles after the request, lane *i* in bit *i*
   * - ``i_app_re``, ``i_app_column``
     - in
     - 1, 8
     - APP read of one column
   * - ``o_app_valid``, ``o_app_data``
     - out
     - 1, *Z* x 8
     - APP values two cycles after the request, lane *i* in bits
       8 *i* + 7 to 8 *i*
   * - ``i_app_we``, ``i_app_wcolumn``
     - in
     - 1, 8
     - APP write of one column
   * - ``i_app_wdata``
     - in
     - *Z* x 8
     - APP values to write, lane *i* in bits 8 *i* + 7 to 8 *i*

Column and entry ports are 8 bits wide at the default size. A build with a
smaller ``NB_MAX`` or ``Z`` uses the low bits of the column and shift fields.

Code store
----------

The code store is a 1R1W memory of ``NNZ_MAX`` entries that the loader fills
through ``i_code_we``, ``i_code_addr`` and ``i_code_entry`` with the decoder
list, layer by layer in processing order. Bits 7 to 0 of an entry are the
column, bits 15 to 8 the shift and bit 16 marks the last entry of a layer.
The decoder walks the list from entry 0 and counts layer ends, so
``i_code_mb`` must equal the number of entries with bit 16 set, and the last
of these must be the last entry. A layer must hold at most ``DEG_MAX`` blocks
and no column twice. You must not write the store while ``o_busy`` is high or
in the cycle of ``i_start``.

The decoder holds the entry at its list pointer in a register and reads the
store in every cycle out of reset one entry ahead of it, so the next entry is
on the store's output when the current one is issued, and a stall keeps both.
Entry 0 also has a register of its own, loaded from the write port whenever
entry 0 is written. A start and every return to entry 0 take the entry from
that register, because a start may follow the write of entry 0 by one cycle,
before the store could return the new value.

Number formats
--------------

Every value below is two's complement unless it is a magnitude.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Range
   * - Channel LLR *L*
     - 6
     - −32 to 31 (the first pass delivers −31 to 31)
   * - APP value *P*
     - 8
     - −127 to 127, saturating
   * - Variable-to-check value *q* = *P* − *R*\ :sub:`old`
     - 9
     - −150 to 150, never saturated
   * - Check-node input magnitude *m* = min(\|*q*\|, 31)
     - 5
     - 0 to 31
   * - Check message magnitude *n*
     - 5
     - 0 to 23
   * - Check message *R*
     - 6
     - −23 to 23

Loading and shortened bits
--------------------------

Before ``i_start`` you write every column 0 to *NB* − 1 once through
``i_load_valid``. Lane *i* of column *c* is codeword bit *c* · *Z* + *i*. The
APP value of a bit is its LLR, sign-extended to 8 bits, except for the
shortened bits *j* with ``INFO_BITS`` ≤ *j* < *K* · *Z* and *K* = *NB* − *MB*.
These are known zeros, so they are loaded as +127 whatever the input holds,
and every later write of their column writes +127 to them again. Their APP
value is therefore +127 at all times. ``i_start`` may be asserted at the
earliest in the cycle after the last load, and you must not load while
``o_busy`` is high or in the cycle of ``i_start``.

Layered update
--------------

An iteration processes the layers 0 to *MB* − 1 in order, and within a layer
the blocks in list order. Blocks are numbered *k* = 0 to *d* − 1 in their
layer, *d* being its block count. For one layer and every lane *i* the decoder
computes the following, bit-exact.

1. Read. For each block *k* take *P*\ :sub:`k`, lane *i* of the APP column
   rotated by the block's shift, and its hard decision
   *h*\ :sub:`k` = 1 when *P*\ :sub:`k` < 0.
2. Old message. If the layer holds no kept message, *R*\ :sub:`old,k` = 0.
   Otherwise it is rebuilt from what the layer stored at its last written
   visit: the magnitude is *n2* if *k* equals the stored index and *n1*
   otherwise, and the sign is the stored total sign XOR the stored sign bit
   *s*\ :sub:`k`.
3. Variable-to-check value. *q*\ :sub:`k` = *P*\ :sub:`k` −
   *R*\ :sub:`old,k`, with sign bit *s*\ :sub:`k` (1 when *q*\ :sub:`k` < 0)
   and magnitude *m*\ :sub:`k` = min(\|*q*\ :sub:`k`\|, 31).
4. Minimum search. Start with *min1* = *min2* = 31 and index 0, then for
   *k* = 0 to *d* − 1 in order: if *m*\ :sub:`k` < *min1*, then *min2*
   becomes *min1*, *min1* becomes *m*\ :sub:`k` and the index becomes *k*.
   Otherwise, if *m*\ :sub:`k` < *min2*, *min2* becomes *m*\ :sub:`k`. Ties
   keep the earlier block. The total sign *S* is the XOR of every
   *s*\ :sub:`k`.
5. Normalization by 0.75 with rounding half up:
   *n1* = (3 · *min1* + 2) >> 2 and *n2* = (3 · *min2* + 2) >> 2.
6. New message. *R*\ :sub:`new,k` has magnitude *n2* if *k* equals the index
   and *n1* otherwise, and is negative when *S* XOR *s*\ :sub:`k` is 1.
7. Write. *P'*\ :sub:`k` = *q*\ :sub:`k` + *R*\ :sub:`new,k`, saturated to
   −127 and 127. Block *k* flips lane *i* when the hard decision of
   *P'*\ :sub:`k` differs from *h*\ :sub:`k`. The value goes back to lane
   (*i* + *s*) mod *Z* of the block's column, or +127 for a shortened bit.
8. Layer checks. Check *i* of the layer is even when the XOR over *k* of
   the hard decisions of *P'*\ :sub:`k` is 0. The layer is satisfied when
   all *Z* of its checks are even, and it flipped when any block flipped
   any lane.

The next layer reads the columns as this layer wrote them. When a layer's
writes are made, the layer also stores *n1*, *n2*, the index and *S* of every
lane and the *s*\ :sub:`k` of every block, and it holds a kept message from
then on. A layer whose writes are squashed by a stop or an abort (see the
schedule below) stores nothing. A shortened bit reads +127 and the two
messages are at most 23 in magnitude, so its *P'*\ :sub:`k` is at least 81.
Its hard decision is therefore 0 both before and after the value is forced to
+127, and it never flips.

``i_start`` with ``i_resume`` low clears the kept message of every layer, so
each layer's first visit uses *R*\ :sub:`old,k` = 0. ``i_start`` with
``i_resume`` high keeps them, and the decode continues from the stored
messages of every layer (see Resume below).

Stop rule and iteration limit
-----------------------------

The decoder keeps a run count *N*, set to 0 by every start. When a layer's
writes are made, *N* is updated from the layer checks of step 8.

.. list-table::
   :header-rows: 1

   * - Layer
     - New *N*
   * - Not satisfied
     - 0
   * - Satisfied and flipped
     - 1
   * - Satisfied and not flipped
     - *N* + 1

The decoder stops with ``o_converged`` = 1 at the layer that brings *N* to
*MB*. It also stops, with ``o_converged`` = 0, at the last layer of iteration
*limit* if *N* is below *MB* there. A limit of 0 is taken as 1, and the limit
counts the iterations of this start. ``o_iterations`` is the iteration,
counted from 1 at this start, of the layer at which the decoder stopped.
A stop in the middle of an iteration therefore counts that iteration as a
whole one. The hard decisions and APP values that you read after ``o_done``
are those written by the stopping layer and the layers before it, because
no write of a later layer reaches the APP memory. Shortened bits read back
as +127 and as decision 0.

The rule never stops on a word that is not a codeword, for the following
reason. The hazard rules make every read return the value of the last
earlier write of its column, so the values are those of a decoder that runs
the layers strictly one after another, and a flip of a bit in a layer's
write means that its decision after the write differs from its decision just
before it. Let *L*\ :sub:`1` to *L*\ :sub:`MB` be the layers of the run that
ends the decode, in write order. The layers are visited cyclically, so these
are *MB* different layers and every check of the code belongs to exactly one
of them. A bit of a check of layer *L*\ :sub:`m` holds the decision that
*L*\ :sub:`m` wrote, because only *L*\ :sub:`m+1` to *L*\ :sub:`MB` can
write it later and none of them flips a decision. *L*\ :sub:`m` was
satisfied, so the check is even. The pipeline overlap does not weaken this.
A later layer reads a column of *L*\ :sub:`MB` either after its write or by
bypass in the cycle of the write, and every write of a later layer has its
new-message cycle after the stop decision (see the schedule), so it is
squashed. The APP memory at ``o_done`` therefore holds exactly the values
after the write phase of *L*\ :sub:`MB`.

A decode stops at the earliest *MB* − 1 layers after the last layer that
flipped a decision, and never later than a rule that waits for a whole
iteration without a flip, because such an iteration brings *N* to *MB* at
its last layer at the latest.

Pipeline and schedule
---------------------

The C model reproduces the cycle of every read and write, and with it
``o_done`` and ``o_abort_done``, from the rules of this section. Cycle 0 is
the cycle in which ``i_start`` is high. The decoder reads the list as one
endless sequence of reads, entry 0 to the last entry and again from entry 0,
with a new iteration at every return to entry 0. Read *n* happens in cycle
*t*\ :sub:`n`. A layer's last read is written *t*\ :sub:`L`.

.. list-table:: Stages of the read at cycle *t* and of block *k* of a layer whose last read is at *t*\ :sub:`L`
   :header-rows: 1

   * - Cycle
     - Stage
   * - *t*
     - Issue: the APP memory is read and the column is marked pending
   * - *t* + 1
     - Bypass select and coarse rotation
   * - *t* + 2
     - Fine rotation, sign store read and message store read (every block
       of a layer reads the layer's message again)
   * - *t* + 3
     - Old message and *q*
   * - *t* + 4
     - Minimum search, FIFO push
   * - *t*\ :sub:`L` + 5 + *k*
     - FIFO read, and for *k* = 0 the normalized result of the layer is
       taken over by the write phase
   * - *t*\ :sub:`L` + 6 + *k*
     - New message, *P'*, flips and layer checks, sign store write, for
       *k* = 0 the message store write, and for *k* = *d* − 1 the stop
       decision
   * - *t*\ :sub:`L` + 7 + *k*
     - Coarse inverse rotation
   * - *t*\ :sub:`L` + 8 + *k*
     - Fine inverse rotation
   * - *t*\ :sub:`L` + 9 + *k*
     - Shortened bits set, write of block *k*, pending mark cleared

A layer's writes are back to back, block *k* of the layer at
*w* = *t*\ :sub:`L` + 9 + *k*.

The APP memory is built as one RAM per group of 32 lanes (256 bits, eight
tiles at *Z* = 256), and each group has its own read address, write enable
and write address registers. While the decoder runs, every group addresses
the column of the entry at the list pointer in every cycle, with the address
registers loaded in the cycle before from the entry that the pointer will
hold, and it reads only in a cycle with an issue, so a stall reads nothing.
The issue decision reaches the read enable of each group through one gate
per group. It never reaches the address pins, which it would otherwise drive
from the code store through the hazard check. The read times follow from
these rules.

1. Read 0 is at cycle 1 at the earliest, and read *n* at
   *t*\ :sub:`n−1` + 1 at the earliest.
2. Hazard. If an earlier read of the same column has its write at cycle *w*,
   the read is at *w* at the earliest. A read in the cycle of the write takes
   the written value (bypass), and a later read finds it in the memory.
3. Spacing. The last read of a layer is at *t*\ :sub:`L'` + *d'* at the
   earliest, where *t*\ :sub:`L'` and *d'* are the last read and the block
   count of the previous layer in read order. This keeps the write phases
   of consecutive layers from overlapping. The first layer of a decode has
   no such bound.
4. Iteration limit. No read of iteration *limit* + 1 is made.
5. Stop and abort. The stop decision for a layer is taken in cycle
   *T* = *t*\ :sub:`L` + 5 + *d*, the new-message cycle of its last block.
   Every layer has one, not only the last layer of an iteration. If the
   decoder stops there, no read that begins a layer is made after *T*, and
   a layer already begun is read to its end under rules 1 to 3. If
   ``i_abort`` is high in cycle *A*, the same holds after *A*.
6. Squashed writes. A block whose new-message cycle is after *T* of a stop,
   or after *A* of an abort, writes neither the APP memory nor the sign and
   message stores. Its write cycle still clears the pending mark, and a read
   in that cycle takes the memory's old value. Rule 3 puts the first
   new-message cycle of the next layer at *T* + 1 or later, so a stop
   squashes whole layers. An abort can squash part of a layer.

Each read is made at the earliest cycle that the rules allow, so a stall
lasts exactly until the bound is met. With *W* the write cycle of the last
read made, ``o_done`` is high in cycle *W* + 2. When the stopping layer is
followed by a layer begun at or before *T*, *W* is the squashed write cycle
of that layer's last block, otherwise it is the write of the stopping
layer's last block, *t*\ :sub:`L` + 8 + *d*. After an abort in cycle *A*,
``o_done`` is never raised, and ``o_abort_done`` is high in cycle
max(*A* + 2, *W* + 2), where *W* counts only if a read was made. An abort
while the decoder is idle, or in the cycle of ``o_done`` or later, is
answered in cycle *A* + 2, and an ``o_done`` already raised stands. If
``i_abort`` and ``i_start`` are high in one cycle, the start is ignored.

Store port registers
--------------------

The APP memory, the check-message store, the sign store and the block FIFO
are split into RAMs by lane group. Every RAM has its own address registers
for both ports and its own enable registers, except for the APP read enable,
which is the issue decision described above. No register or gate then drives
the pins of more than one group's tiles.

.. list-table::
   :header-rows: 1

   * - Store
     - Lanes per RAM
     - Tiles per RAM at *Z* = 256
     - RAMs
   * - APP values
     - 32
     - 8
     - 8
   * - Check messages
     - 32
     - 12
     - 8
   * - Signs
     - 64
     - 6
     - 4
   * - Block FIFO
     - 32
     - 5, and 6 for the first RAM, which also holds the block's column,
       shift and list entry
     - 8

The registers are loaded in the cycle before the access, so the cycles of
the schedule above are unchanged. A write register takes the decision that
the write phase makes for the next cycle. The block read from the FIFO in
cycle *t*\ :sub:`L` + 5 + *k* writes its signs in the next cycle, and for
*k* = 0 also the layer's message, unless the stop and abort state that the
control registers take at the end of that cycle squashes the layer. The
sign store address is the block's list entry, which is the layer's last
entry minus *d* − 1 − *k*, because the entries of a layer are consecutive
in the list. The APP write registers take the load or APP port write of the
cycle, or else the write phase's block in its fine inverse rotation. The
read registers of the message and sign stores take the block one cycle
after its issue. The FIFO registers take the write and read pointers of the
next cycle, the write enable from the block in the old-message stage and the
read enable from the write phase's count of blocks left. The write data needs
no register of its own. The messages come from the register that holds the
layer's normalized result, and the signs, the FIFO words and the APP values
each drive one macro pin per bit.

In every cycle, ``a_msg_ports``, ``a_sign_ports``, ``a_fifo_ports`` and
``a_app_write_ports`` check that the registers of every group equal the
accesses that the write phase, the read pipeline and the FIFO pointers make in
that cycle, and they are part of the hazard proof. ``a_sign_entry`` checks that
the sign store address equals the list entry that the block carries through
the FIFO. It runs in simulation only, because its induction step would need
an invariant over the entries held in the FIFO, which the design does not
carry.

Cycles per iteration
--------------------

Without hazards an iteration takes one cycle per block, plus, for each
layer *L* whose predecessor in read order has more blocks, the difference
*d*\ :sub:`L−1` − *d*\ :sub:`L`. A column that layer *L* reads at position
*j* and the previous layer wrote at position *k* stalls the read until
*t*\ :sub:`L−1` + 9 + *k*, so software puts the columns that the next layer
shares first in each layer and the columns it shares with the previous layer
last. When the last read of a decode ends a layer of *d* blocks at cycle
*t*\ :sub:`L`, ``o_done`` follows at *t*\ :sub:`L` + 10 + *d*.

APP and hard-decision ports
---------------------------

While ``o_busy`` is low, and not in the cycle of ``i_start``, you can read
and write the APP memory one column per cycle. The two read ports share one
read path, so at most one of ``i_hd_re`` and ``i_app_re`` may be high in a
cycle.

``i_app_re`` in cycle *t* with ``i_app_column`` = *c* raises ``o_app_valid``
in cycle *t* + 2 with the APP values of column *c* on ``o_app_data``, lane *i*
holding codeword bit *c* · *Z* + *i* unrotated. ``i_hd_re`` works the same
way and returns on ``o_hd_data`` bit *i* = 1 when that APP value is negative.
The data is valid only in the cycle of its valid pulse.

``i_app_we`` in cycle *t* with ``i_app_wcolumn`` = *c* writes ``i_app_wdata``
to column *c*. It uses the load path, so it must not meet ``i_load_valid`` in
one cycle, and shortened lanes are written as +127 whatever the data holds.
Every value must lie in −127 to 127. A read in cycle *t* + 2 or later returns
the new values, while a read of column *c* in cycle *t* + 1 returns the old
ones. As with loads, ``i_start`` may follow the last write at the earliest in
the next cycle.

Resume
------

A global iteration continues a decode rather than starting a new one. The
engine reads every APP column, forms APP − old channel LLR + new channel LLR
itself, writes the result back through ``i_app_we`` and raises ``i_start``
with ``i_resume`` high. The decoder then runs layers 0 to *MB* − 1 again from
entry 0, and every layer subtracts the message it stored at its last written
visit, so the check messages carry over from the previous start.

Everything else belongs to the new start. The run count *N* starts at 0, the
limit and ``o_iterations`` count iterations of this start, and the schedule
restarts at cycle 0. A stop squashes whole layers, so the stored messages of
every layer always match the contribution that layer has left in the APP
values, even when the previous start stopped in mid-iteration. A layer that
was never written since the last start without ``i_resume`` still has no
kept message and uses *R*\ :sub:`old,k` = 0.

You may resume only when the last decode ended with ``o_done`` and neither a
reset nor a code store write came after it. An abort can squash part of a
layer, and a reset clears the kept flags, so after either of them you must
start without ``i_resume``. ``a_resume_after_done`` checks this rule in
simulation.

Hazard and stop proof
---------------------

The hazard and stop properties are concurrent assertions in ``mk_ldpc``, each
one expression over registers and the memory ports, so they run in every
simulation and are also what the proof checks. Ghost counters count, per
column, the reads whose write has not yet happened, a ghost copy of the APP
memory holds the last value written to each column, and a ghost copy of the
code store holds the decoder list.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_hazard_read``
     - A column is read only when no earlier read of it waits for its write,
       or when that write happens in the same cycle
   * - ``a_hazard_write``
     - Every write event goes to a column with a read waiting for it
   * - ``a_hazard_data``
     - The value after the bypass select equals the last value written to
       the column
   * - ``a_stop_syndrome``
     - At ``o_done`` with ``o_converged``, every check of the code is even
       on the ghost copy of the APP memory
   * - ``a_fifo_depth``
     - The block FIFO holds at most ``DEG_MAX`` blocks
   * - ``a_write_phase_overlap``
     - The write phases of two layers never overlap
   * - ``a_resume_after_done``
     - ``i_resume`` is used only after a decode that ended with ``o_done``
   * - ``a_port_idle``
     - APP and hard-decision port accesses and loads happen only while the
       decoder is idle

``a_stop_syndrome`` computes the syndrome in the cycle before ``o_done``
only, so it costs simulation time only at the end of a decode.

The read stage and the rotators carry simulation checks of their own, which
the proofs leave out.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_message_written`` (``mk_ldpc_read``)
     - A block that subtracts an old message read a layer whose message was
       written since reset
   * - ``a_signs_written`` (``mk_ldpc_read``)
     - A block that subtracts an old message read signs of its entry that
       were written since reset
   * - ``a_rotation`` (``mk_ldpc_rotate``)
     - Every output equals the input of two cycles earlier rotated lane by
       lane, from the second cycle after reset

``make formal`` runs two proofs on one harness, at *Z* = 4 with
``NB_MAX`` = 4, ``MB_MAX`` = 4, ``NNZ_MAX`` = 4 and ``DEG_MAX`` = 4. The
address checks of the RAM wrappers are not part of either. The code store
contents, *MB*, the loads, the APP port accesses, the limit, the resume flag,
the abort and the hard-decision reads are free inputs, constrained only by
the port rules of this specification, by the last entry ending a layer and by
the whole store and every column of the APP memory being written before the
first start. The new check messages are cut to free inputs, which lets the
stop rule end a decode at any layer, so the proofs cover more schedules than
the decoder can take. Free messages are at most 31 in magnitude, so a
shortened bit still never turns negative. The code shape is held by the
harness, so a column counts as loaded only when its load lands outside reset,
and *MB* and *NB* stay fixed for the whole run.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assertions
     - Method
   * - ``dv/formal/ldpc_hazard.sby``
     - Every assertion of ``mk_ldpc`` and its submodules except the two
       below, the helper invariants and four harness invariants
     - Unbounded, k-induction with ``smtbmc bitwuzla``, induction length 8
   * - ``dv/formal/ldpc_stop.sby``
     - ``a_stop_syndrome`` and ``a_shortened_positive``
     - Bounded, depth 32, ``abc bmc3``

The induction step holds because of the helper invariants below. Each is one
expression over registers and RAM contents in ``mk_ldpc``, and each also runs
as a concurrent assertion in every simulation on the behavioural RAM arrays.
A test run with ``RAM_MACROS=1`` leaves them out, because they read those
arrays. A ghost counter (``open_r``) counts the blocks of the layer in the
minimum search that are already in the block FIFO.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Property
   * - ``f_inflight``
     - Per column, the blocks between issue and write (read pipeline, live
       FIFO entries and write stages) number at most one, equal the ghost
       read count and match the scoreboard's pending bit
   * - ``f_fifo``
     - The FIFO count equals the pointer difference and the sum of the blocks
       left in the write phase, the ghost counter and the layer handed over
       in this cycle, and neither that count nor the first two together pass
       ``DEG_MAX``
   * - ``f_position``
     - Block positions in the read pipeline run on from the ghost counter to
       the issue position, ``first`` marks position 0, and no position passes
       its list entry
   * - ``f_idle``
     - An idle decoder has an empty pipeline, FIFO, write phase, scoreboard and
       ghost counter
   * - ``f_control``
     - The limit and *MB* registers are not zero, the iteration count and the
       streak of satisfied layers stay below the limit and *MB* until a stop,
       and no load lands while the decoder runs
   * - ``f_memory``
     - While the decoder runs, the entry register holds the entry at the
       issue pointer, the code store output the entry after it and the copy
       of entry 0 the store's entry 0, and every written APP column equals
       its ghost copy in every lane group

The harness adds four invariants of its own: the last code entry, once
written, ends a layer, the decoder's copy of entry 0 equals the store's once
entry 0 is written, a decode runs only on a fully written code, and its
resume flag equals the decoder's. The hazard proof runs on Bitwuzla because
Yices did not finish the base case within 25 minutes once the code store was
read one entry ahead, while Bitwuzla proves both the base case and the
induction step in about two minutes. ``a_stop_syndrome`` and
``a_shortened_positive`` stay bounded, because an induction step for them
needs invariants over the datapath (the stored signs and messages against the
APP values, and the shortened lanes through both rotators) that the design
does not carry. A k-induction of length 8 with ``smtbmc`` and Yices, at the
harness's Z of 4 and with the hazard proof's assertions as hypotheses, fails
its induction step in under a minute. The step starts from a decoder that has
stopped as converged with a full streak while the APP columns hold a word
with odd checks, because no invariant ties the streak of satisfied layers to
the stored signs, and from a layer count above ``MB_MAX``. A streak invariant
would have to follow the signs that the write pipeline has not yet written
back, so the proof stays bounded. Writing the store takes four cycles, so the first read is at
step 6 at the earliest, and depth 32 covers about two iterations of a code of
up to four blocks.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Time
   * - ``make proof-ldpc_hazard``
     - PASS (base case and induction step)
     - 1 min 10 s
   * - ``make proof-ldpc_stop``
     - PASS to depth 32
     - 91 min 51 s

The times are wall-clock times on a machine shared with other builds, after
every RAM port of the decoder moved to registers per lane group (the bounded
proof used 24 min 30 s of processor time, against 22 min 20 s before that
change and 12 min 41 s before the code store was read one entry ahead). Two
faults planted in copies of the RTL each stop the unbounded proof on
Bitwuzla with its induction step failing: issuing the last block of a layer
without waiting for the gap count (``a_write_phase_overlap`` fails), and a
scoreboard that clears a column after setting it when a read and a write of
that column meet (``f_inflight`` fails).

``dv/formal/ldpc_hazard_cover.sby`` (depth 24) shows that the harness reaches
the end of an abort (step 4), a hazard stall (step 9), a bypass read
(step 18), the end of a decode (step 19), a resumed decode (step 19) and a
converged stop in the middle of an iteration (step 23). These are the same
steps as before the RAM ports moved to registers per lane group
(``make proof-ldpc_hazard_cover``, 3 min 0 s on the shared machine).

Test vectors
------------

The vector tool writes one text file per code. Lines start with a keyword,
fields are separated by one space, and numbers are decimal unless stated.
Lines that begin with ``#`` are comments.

.. list-table::
   :header-rows: 1

   * - Line
     - Content
   * - ``code Z MB NB INFO_BITS BLOCKS``
     - The code, once at the top
   * - ``e ENTRY``
     - One decoder list entry in list order, 5 hex digits, ``BLOCKS`` lines
   * - ``case INDEX LIMIT ABORT``
     - A decode, with the abort cycle relative to the start or 0 for none
   * - ``l HEX``
     - The channel LLRs of one column, columns 0 to *NB* − 1 in order, as a
       *Z* · 6-bit number in *Z* · 6 / 4 hex digits, lane 0 in the least
       significant bits
   * - ``d HEX``
     - Expected hard decisions of columns 0 to *K* − 1 in order, as a *Z*-bit
       number in *Z* / 4 hex digits, lane 0 in the least significant bit
   * - ``r ITERATIONS CONVERGED CYCLES``
     - Expected result of a decode without abort, ``CYCLES`` being the cycle
       of ``o_done``
   * - ``v HEX``
     - Optional expected APP values of columns 0 to *NB* − 1 after the
       decode, as a *Z* · 8-bit number in *Z* · 2 hex digits, lane 0 in the
       least significant bits, placed after the ``d`` lines
   * - ``a CYCLES``
     - Expected cycle of ``o_abort_done`` of an aborted decode, which has no
       ``d`` lines
   * - ``resume LIMIT``
     - Optional continuation of the decode above with kept messages
   * - ``p HEX``
     - APP values written before the resume, columns 0 to *NB* − 1 in order,
       in the format of ``v``
   * - ``end CASES``
     - The number of cases, last line of the file

The testbench loads the code, then for each case loads the LLRs in column
order at one column per cycle, raises ``i_start`` in the cycle after the last
load, and raises ``i_abort`` in cycle ``ABORT`` if it is not 0. It checks the
result line, and reads and compares every ``d`` line. After an aborted case
the next case loads its first column in the cycle after ``o_abort_done``.

A ``resume`` line follows the ``r`` line of a decode without abort. The
testbench writes the ``p`` columns in order at one column per cycle, raises
``i_start`` with ``i_resume`` in the cycle after the last write, and checks
the ``d``, ``v`` and ``r`` lines that follow as for a case, ``CYCLES``
counting from the resume's start. A resume may follow another resume.

Results
-------

The testbench compares the decoder with the C model's vectors and, for every
decode, with a reference decoder of its own that follows the layered update
and the stop rule of this specification. It reads every column through both
ports after every decode and checks the APP values, the iteration count and
the converged flag against the reference, the decisions against the APP
signs, and, for a converged decode, every check of the code on the decisions
it read. With ``+resume_test=1`` each decode is followed by a resume, in which
the testbench changes every channel LLR by −4 to 4, writes
APP − old LLR + new LLR through the APP port and resumes with a limit of 1 to
4. With ``+replay_test=1`` each converged decode whose decisions pass the
parity check is followed by a fresh decode of that codeword, sent with
magnitudes 4 to 31 and one value in 64 replaced by a weak wrong sign, which
must converge to the same word.

With ``+stuck_test=1``, after each vector file, the testbench writes column 0
through the APP port and reads it one and two cycles later, expecting the old
and the new values. It then writes two words through the APP port and
decodes them with a limit of 3: the zero codeword at +127, which must
converge in one iteration, and the same word with one information bit at
−127. No check can flip that bit, so the decisions never change, and the
decode must run to its limit unconverged. It is the case in which a stop
rule that skipped the layer checks would end on a word that is not a
codeword.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``make test-ldpc_codes``
     - Both target codes in loaded order and the 23 x 152 code with reversed
       layers, with model resumes, self-checked resumes, replays,
       full-confidence words and a reset in mid-decode
   * - ``make test-ldpc_small``
     - Two random codes at *Z* = 16 against the model, with a reset in
       mid-decode
   * - ``make test-ldpc_resume``
     - The codes of ``test-ldpc_small`` with self-checked resumes, replays
       and full-confidence words
   * - ``make test-ldpc_z8``
     - The decoder at the layout size (*Z* = 8, ``NB_MAX`` = 16,
       ``MB_MAX`` = 4, ``NNZ_MAX`` = 64, ``DEG_MAX`` = 16) on two random
       codes against the model, one with reversed layers, with a reset in
       mid-decode, model resumes, self-checked resumes, replays and
       full-confidence words
   * - ``make test-ldpc_resume_rule``
     - The small build after reset and a code load, then three resumes that
       break the resume rule (before any decode, after an abort, after a
       code write that follows a done) and one legal resume right after a
       done. ``a_resume_after_done`` must fail in exactly the three illegal
       start cycles, and no other assertion may fail

A cycles-per-iteration figure is the difference in cycles between the
converged decodes with the most and the fewest iterations of a vector file,
divided by the difference in iterations. Cycles to convergence is the mean
of the ``o_done`` cycle over the converged decodes of a vector file, and its
iterations are the mean of ``o_iterations`` over the same decodes. Resumed
decodes are not counted. A stop inside an iteration counts that iteration as
a whole one, so the cycles-per-iteration figure now also depends on where in
their last iterations the two decodes stopped.

.. list-table::
   :header-rows: 1

   * - Code and order
     - Cycles per iteration
     - Cycles to convergence
     - Iterations
     - Measured by
   * - 23 x 152, loaded order
     - 478
     - 2,981
     - 5.62
     - ``make test-ldpc_codes``
   * - 17 x 152, loaded order
     - 558
     - 4,204
     - 7.62
     - ``make test-ldpc_codes``
   * - 23 x 152, every layer reversed
     - 932
     - 6,676
     - 5.75
     - ``make test-ldpc_codes``

In every decode that the vectors of these tests describe, the RTL matches
the C model in decisions, APP values where the vectors carry them, iteration
count, converged flag and the cycle of ``o_done`` or ``o_abort_done``. In
every decode, including the self-checked resumes and replays, it matches the
testbench's reference decoder in every APP value, iteration count and
converged flag.
