Scheduler
=========

``mk_sched`` keeps one record per admitted read gate and moves each sector
through its line pass, its decode and its commit. It follows the reorder
buffer of MP-Tomasulo (section 5.3, Processing Flow): records are issued in
gate order into a bounded ring, engines finish them out of order and report
with a tag, and the head of the ring commits in order. Unlike the processor
in that paper, the scheduler can never stall its input, because the media
keeps turning. A full ring therefore refuses the gate, and a sync mark that
finds every slot held ends an older sector instead of waiting.

The unit is built from nine modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mk_sched``
     - Victim choice, dispatch and job choice and commit sequencing
   * - ``mk_sched_out``
     - Registered outputs to the line writer, slot store, engines, commit
       and recovery
   * - ``mk_sched_check``
     - Ghost admission serials and the ring, ownership and engine
       invariants that the proofs and simulations check (not synthesized)
   * - ``mk_sched_records``
     - Record ring, its pointers and the record next-state rules
   * - ``mk_sched_owner``
     - Buffer owner map, pending recovery jobs, buffer counts and the
       choice of a free buffer and of the next job
   * - ``mk_sched_engines``
     - Engine table (state, record or job, buffer, generation bit, global
       iteration count) and the matching of completions, deadlines,
       force-ends and job aborts to engines
   * - ``mk_sched_credit``
     - Cycle count, per-buffer deadlines, credit pool and the global
       iteration decision
   * - ``mk_sched_pick``
     - Oldest-first picker over the ring, used for the victim and for
       dispatch
   * - ``mk_sched_pkg``
     - Field widths and the record, owner and engine state types

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Meaning
   * - ``SLOTS``
     - 4 to 16
     - Buffers that normal sectors may hold at once
   * - ``RECOVERY_SLOTS``
     - 1 to 2
     - Buffers that recovery may hold at once
   * - ``ENGINES``
     - 1 to 4
     - Decoding engines

The ring holds 2 x ``SLOTS`` records. There are ``SLOTS`` +
``RECOVERY_SLOTS`` physical buffers, numbered from 0, and any buffer can
serve either kind of owner.

The record number limits ``SLOTS`` from above. The gate marker that carries a
sector through the line path holds the record in ``RECORD_W`` = 5 bits
(``mk_pkg``), so the ring can have at most 32 records, and the ``CONFIG``
register reports ``SLOTS`` in five bits. ``ENGINES`` and ``RECOVERY_SLOTS``
are limited by the requirement and by the back-end model, which holds at most
four engines and two recovery slots. The lower bound of four slots is the
requirement's. Both ``mk_sched`` and ``mk_channel`` stop elaboration with
``$fatal`` in a generate block when a parameter is outside the table, and
Verilator, slang and Yosys all honour it.

.. list-table:: Widths at the corners of the range
   :header-rows: 1

   * - Quantity
     - ``SLOTS`` 4, ``ENGINES`` 1
     - ``SLOTS`` 8, ``ENGINES`` 2
     - ``SLOTS`` 16, ``ENGINES`` 4
   * - Records, record number
     - 8, 3 bits
     - 16, 4 bits
     - 32, 5 bits
   * - Buffers, buffer number
     - 6, 3 bits
     - 10, 4 bits
     - 18, 5 bits
   * - Engine number
     - 1 bit
     - 1 bit
     - 2 bits
   * - Largest deadline offset, (``SLOTS`` - 1) x 65,535
     - 196,605
     - 458,745
     - 983,025 (20-bit product)
   * - Default cap in budgets, ``SLOTS`` - ``ENGINES`` - 2
     - 1
     - 4
     - 10

Timing convention
-----------------

Every decision is taken in the cycle *t* in which its input is presented,
from the registered state at *t* and the inputs of *t*. The new state and
every output pulse appear in cycle *t* + 1. All outputs are registers. A
record or engine freed in cycle *t* is therefore first seen free by a
decision in cycle *t* + 1.

Buffers have one exception. A buffer that leaves its record in cycle *t*
by ``i_commit_done`` or by a truncated line end is already free for a sync
mark of cycle *t*, so a sector is never force-ended while a buffer is being
freed. Every other release (``i_recovery_release``) is seen from *t* + 1.
The victim choice and the commit start still come only from the registered
head state of cycle *t*.

Ports
-----

Record numbers are ``$clog2(2 x SLOTS)`` bits wide and buffer numbers
``$clog2(SLOTS + RECOVERY_SLOTS)`` bits. An event whose record is not in
the state the event expects is ignored, and so is every field of a port
whose valid bit is low.

.. list-table:: Gate and line events
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``i_gate_start``, ``i_gate_set``, ``i_gate_tag``
     - in
     - Accepted read gate edge with its set and tag
   * - ``o_gate_admit``, ``o_gate_refuse``, ``o_gate_record``
     - out
     - Result of the gate in the next cycle, with the record number that the
       line path must carry with the gate. The register block counts
       refusals in ``OVERRUN`` from the read path's copy of
       ``o_gate_refuse``.
   * - ``i_sync``, ``i_sync_record``
     - in
     - Sync mark found for a record, or found again (a replaced tentative
       match)
   * - ``i_nosync``, ``i_nosync_record``
     - in
     - Gate ended or window closed without a sync mark
   * - ``i_trunc``, ``i_trunc_record``
     - in
     - Gate fell inside the codeword
   * - ``i_line_end``, ``i_line_end_record``
     - in
     - The record's end marker left the line detector
   * - ``o_line_valid``, ``o_line_record``, ``o_line_has_buffer``,
       ``o_line_buffer``
     - out
     - Buffer that the line writer fills for the record, or none
   * - ``o_param_valid``, ``o_param_record``, ``o_param_buffer``,
       ``o_param_set``
     - out
     - Request to write the sector's parameter area
   * - ``i_param_done``, ``i_param_done_record``
     - in
     - The parameter area is complete

.. list-table:: Zone and register fields
   :header-rows: 1

   * - Port
     - Bits
     - Sampled
     - Meaning
   * - ``i_budget``
     - 20
     - sync cycle
     - Credit a sector adds to the pool, in engine cycles
   * - ``i_sector_time``
     - 16
     - two cycles before the sync
     - Zone sector time in cycles
   * - ``i_commit_time``
     - 16
     - two cycles before the sync
     - Cycles reserved for the commit of a sector
   * - ``i_global_cost``
     - 16
     - sync cycle
     - Estimated cycles of one global iteration
   * - ``i_global_limit``
     - 3
     - sync cycle
     - Global iterations allowed per sector
   * - ``i_credit_cap``
     - 23
     - every cycle
     - Pool cap, zero selects the default

The zone fields must hold the sector's values from two cycles before its
sync mark through the sync cycle. Because the zone rows of a gate arrive
some 30 cycles after its edge and the sync mark follows at least the
96-bit preamble, this holds without extra buffering.

.. list-table:: Engines, commit and recovery
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``o_dispatch_valid[e]``, ``o_dispatch_record``, ``o_dispatch_buffer``,
       ``o_dispatch_gen[e]``, ``o_dispatch_recovery``
     - out
     - Start engine *e* on a record, with its generation bit, or on a
       recovery job (``o_dispatch_recovery`` high, record 0)
   * - ``o_abort[e]``
     - out
     - Stop engine *e* without writing
   * - ``i_abort_done[e]``
     - in
     - Engine *e* is empty after an abort
   * - ``i_done[e]``, ``i_done_record[e]``, ``i_done_gen[e]``,
       ``i_done_status[e]``, ``i_done_iterations[e]``, ``i_done_cycles[e]``
     - in
     - Completion of engine *e*
   * - ``i_global_start[e]``
     - in
     - Engine *e* starts a global iteration
   * - ``o_global_ok[e]``
     - out
     - Engine *e* may start a global iteration
   * - ``o_commit_valid`` with ``o_commit_record``, ``o_commit_buffer``,
       ``o_commit_status``, ``o_commit_has_data``, ``o_commit_decoded``,
       ``o_commit_tag``, ``o_commit_set``, ``o_commit_iterations``,
       ``o_commit_globals``, ``o_commit_cycles``
     - out
     - Commit start of the head record
   * - ``i_commit_done``, ``i_commit_crc_fail``
     - in
     - The status beat is queued, and whether the CRC failed
   * - ``o_recovery_valid``, ``o_recovery_buffer``, ``o_recovery_tag``,
       ``o_recovery_status``
     - out
     - A buffer passes to a recovery slot
   * - ``i_recovery_release``, ``i_recovery_release_buffer``
     - in
     - Recovery gives a buffer back
   * - ``i_rjob_request``, ``i_rjob_buffer``
     - in
     - Recovery asks for a re-decode of a buffer it holds
   * - ``o_rjob_done[e]``, ``o_rjob_buffer[e]``, ``o_rjob_status[e]``,
       ``o_rjob_iterations[e]``, ``o_rjob_globals[e]``, ``o_rjob_cycles[e]``
     - out
     - Engine *e* finished a recovery job on that buffer, with its results
   * - ``o_owner[b]``, ``o_owner_record[b]``, ``o_owner_engine[b]``
     - out
     - Owner map, one entry per buffer
   * - ``o_forced``
     - out
     - One pulse per force-ended sector, for the ``FORCED`` counter
   * - ``o_busy``
     - out
     - A record is open, a buffer is held or an engine is not idle
   * - ``o_credit``
     - out
     - Credit pool, 24-bit signed

``o_commit_decoded`` is high when an engine wrote decoded bits for the
record. A record with data but without decoded bits (a deadline) is
committed from the first-pass signs.

Records
-------

A record is in one of eight states. Its fields (tag, set, buffer, status,
has-data, decoded, iterations, global iterations, cycles) are set by the
transitions below and read at commit.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Holds a buffer
   * - ``REC_EMPTY``
     - Not in the ring
     - no
   * - ``REC_WAIT``
     - Admitted, waiting for the sync mark
     - no
   * - ``REC_LINE``
     - Line pass running
     - yes, unless ended at the sync (see `Sync mark with every slot held`_)
   * - ``REC_PARAM``
     - Line pass ended, parameter area being written
     - yes
   * - ``REC_READY``
     - Waiting for an engine
     - yes
   * - ``REC_DECODE``
     - Running on one engine
     - yes
   * - ``REC_DECIDED``
     - Status known, waiting for commit
     - only with data
   * - ``REC_COMMIT``
     - Commit started
     - only with data

Normal operation
----------------

A gate edge in cycle *t* opens the record at the ring tail if fewer than
2 x ``SLOTS`` records are open at *t*. ``o_gate_admit`` and the record
number follow in *t* + 1. The line path must carry that number with the
gate and with every event and write of the sector.

A sync mark for a waiting record takes the lowest-numbered free buffer,
provided fewer than ``SLOTS`` buffers are held by records. Both the count
and the free set of cycle *t* include the buffer that a commit done or a
truncated line end of cycle *t* returns to the free list, and the count
leaves out the buffer that a commit done hands to recovery. The record
enters its line pass, the buffer's owner becomes the line writer and the
deadline is armed. ``o_line_valid`` names the buffer in the next cycle.

A line end for a record in its line pass hands the buffer to the parameter
writer and raises ``o_param_valid``. ``i_param_done`` makes the record
ready. If your parameter writer finishes in the cycle of the request, tie
``i_param_done`` to the write strobe.

In every cycle without a force-end, the oldest ready record whose deadline
has not expired is dispatched to the lowest-numbered idle engine. At most
one record is dispatched per cycle, so with two idle engines and two ready
records the second dispatch follows one cycle after the first. The
engine's generation bit toggles at each dispatch (it is 0 after reset, so
the first dispatch carries 1). The buffer's owner becomes that engine.

Engines work on different records at once and finish in any order. A
completion from engine *e* is applied when *e* is busy, its record and
generation bit match the dispatch, and the record is not force-ended in the
same cycle. Completions of several engines in one cycle are all applied.
The record takes the reported status, iterations and cycles and the
engine's global iteration count, and is marked as having decoded data.
The engine is idle from the next cycle and can be dispatched then. A
record decided out of order waits in ``REC_DECIDED`` until every older
record has committed.

When the head record is decided and no commit is in progress, its commit
starts. ``o_commit_valid`` follows in the next cycle and the buffer's owner
becomes the commit unit. ``i_commit_done`` retires the head. A buffer with
data goes to a free recovery slot when the status is not ``OK`` or the CRC
failed, and back to the free list otherwise. The next commit can start in
the cycle after ``i_commit_done``, so two commits are at least two cycles
apart.

.. list-table:: Outcomes
   :header-rows: 1

   * - Outcome
     - Status
     - Data
     - Buffer
   * - Decoded
     - from the engine
     - decoded bits
     - freed at commit (to recovery unless ``OK`` with a good CRC)
   * - Deadline while decoding or waiting
     - ``DEADLINE``
     - first-pass signs
     - to recovery at commit if a recovery slot is free
   * - Force-ended
     - ``FORCED``
     - none
     - to recovery at once if a recovery slot is free, else to the new
       sector
   * - No sync mark
     - ``NOSYNC``
     - none
     - none taken
   * - Truncated
     - ``TRUNC``
     - none
     - freed at the line end
   * - Ended at its own sync
     - ``FORCED``
     - none
     - none taken

Sync mark with every slot held
------------------------------

If ``SLOTS`` buffers are held by records when a sync mark arrives, the
victim is the oldest record that holds a buffer, whose line pass has ended
(``REC_PARAM``, ``REC_READY``, ``REC_DECODE`` or ``REC_DECIDED``), and
whose commit has not started. The head record is excluded when its commit
starts in the same cycle. Both choices come from the same registered state,
so they can never name the same record.

The victim is decided as ``FORCED`` without data, and its engine, if any,
is aborted. When a recovery slot is free, the victim's buffer passes to
recovery (``o_recovery_valid``) and the new sector takes the lowest free
buffer. Otherwise the new sector takes the victim's buffer in the same
cycle. Writes that the victim's line, parameter or engine path still makes
are dropped by the slot store, because the owner map no longer names the
victim.

If no record qualifies, which needs more than ``SLOTS`` - 2 sectors in
their line pass at once (several short gates within one detector latency),
the new sector itself is ended. It enters its line pass without a buffer
and with status ``FORCED``, and it is decided at its line end. Its line
writes are dropped. ``o_forced`` pulses for both kinds of force-end.

Deadlines
---------

The scheduler counts cycles from reset (*now*, 24 bits, 0 in the first
cycle after reset). A sync mark in cycle *s* arms the deadline of the
record's buffer,

  *D* = *now*\ (*s*) + max(0, (``SLOTS`` - 1) x *sector time* - *commit time*),

with both fields taken from cycle *s* - 2. The buffer's expired flag is set
in cycle *c* + 1 when *now*\ (*c*) - *D*, modulo 2\ :sup:`24`, is below
2\ :sup:`23`, and stays set until the buffer is armed again. A deadline
therefore acts first in cycle *s* + max(*offset*, 1) + 1. A restart of the
sync mark re-arms the deadline, and the global iteration fields, from the
restart cycle.

In a cycle in which the flag is set:

* a record waiting for an engine is decided as ``DEADLINE`` with data and
  is never dispatched, and
* a record on an engine is decided as ``DEADLINE`` with data, its engine
  gets ``o_abort`` and stays busy until ``i_abort_done``.

A record in its line pass or parameter write is not affected until it
becomes ready, and is then decided at once.

Credit pool
-----------

The pool is a signed 24-bit register, 0 after reset. In every cycle

  *pool*\ (*t* + 1) = min(*cap*\ (*t*), max(-2\ :sup:`23`, *pool*\ (*t*)
  + *budget* x [new sync mark at *t*] - *busy*\ (*t*)))

where *busy*\ (*t*) counts the engines that are busy on a record in cycle
*t* (an aborting engine and an engine on a recovery job do not count). An engine is busy from the cycle after
its dispatch decision through the cycle in which its completion, deadline
or force-end is taken. The pool gains the budget at the sync mark rather than at the
gate edge, because the zone fields of a gate reach the back end only after
its edge. A gate without a sync mark adds nothing, and neither does a
restarted sync mark of a record already in its line pass. *cap*\ (*t*) is
``i_credit_cap`` of cycle *t* - 1 when that is not zero, and otherwise
(``SLOTS`` - ``ENGINES`` - 2) x ``i_budget`` of cycle *t* - 1, limited to
2\ :sup:`23` - 1 (zero when ``SLOTS`` ≤ ``ENGINES`` + 2).

A zero default cap (for example ``SLOTS`` 4 with two to four engines, or
``SLOTS`` 6 with four) holds the pool at or below zero. Such a build then
grants a global iteration on a record only at a global cost of zero, and
software must write ``CREDIT_CAP`` to lend credit across sectors. Dispatch,
deadlines, force-ends and commit never depend on the pool, so only global
iterations are affected. With one engine and four slots the default cap is
one sector's budget.

``o_global_ok[e]`` in cycle *t* + 1 is high when, in cycle *t*, engine *e*
runs a recovery job, or when engine *e* is busy on a record, its buffer's deadline has not expired, the pool is at least the
global cost, *D* - *now* is below 2\ :sup:`23` and at least the global cost,
and the engine has started fewer global iterations than the limit. Cost and
limit are latched per buffer at the sync mark. The engine's count of
``i_global_start`` pulses restarts at each dispatch and saturates at 7.
Pulses from an engine that is not busy are ignored.

An engine decides to start a global iteration in a cycle *D* in which its
``o_global_ok`` is high, and it raises ``i_global_start`` in cycle *D* + 1,
whatever the grant is in that cycle (the engine's specification, "Global
iterations"). The pulse is counted from cycle *D* + 2 and first reaches
``o_global_ok`` in cycle *D* + 3, so the grant can stay high for three
cycles after a decision. The engine must therefore leave at least three
cycles between two decisions, which any real global iteration does. The
grant reserves no credit. Engines spend the pool only through their busy
cycles, so two engines may be granted on the same pool in the same cycle.

Recovery jobs
-------------

Recovery re-decodes a buffer it holds by pulsing ``i_rjob_request`` with
the buffer. The request is taken when the buffer's owner is
``OWN_RECOVERY`` and is kept as a pending job until the job finishes or
the buffer is released. Requests for other buffers are ignored, and so is
a repeated request.

A job is dispatched in a cycle in which no ready record is waiting (see
`Normal operation`_), an engine is idle and no force-end takes place.
The lowest-numbered buffer with a pending job whose owner is
``OWN_RECOVERY`` goes to the lowest-numbered idle engine. The buffer's
owner becomes ``OWN_RJOB`` with that engine, the engine's generation bit
toggles as for a record, and ``o_dispatch_valid`` follows in the next cycle
with ``o_dispatch_recovery`` high, ``o_dispatch_record`` 0 and the buffer.
The engine takes its settings from the buffer's parameter area, which
recovery rewrites before it requests the job, and it starts from the kept
samples.

A completion from an engine on a job is applied when its generation bit
matches, whatever its record number. The buffer returns to
``OWN_RECOVERY``, the pending job is cleared, and ``o_rjob_done[e]`` follows
in the next cycle with the buffer, the reported status, iterations and
cycles, and the engine's count of ``i_global_start`` pulses. The engine is
idle from the next cycle.

In a cycle in which a ready record is waiting, no engine is idle and no
engine is aborting, the lowest-numbered engine that runs a job is aborted
(``o_abort``). Its buffer returns to ``OWN_RECOVERY`` with the job still
pending, so the job starts again from the kept samples once no normal
sector waits. The engine drains as after any abort, and the ready record
takes it after ``i_abort_done``. At most one job is aborted for each engine
that frees up, because an aborting engine holds back further aborts.

Jobs are outside the budget. An engine on a job is not counted in
*busy* of the credit pool, its buffer has no deadline and is never a
victim, and its ``o_global_ok`` is high for the whole job, so the job's
own global iteration limit in the parameter area decides.

``i_recovery_release`` takes effect only on a buffer whose owner is
``OWN_RECOVERY`` and whose job is not dispatched in the same cycle. A
release of a buffer whose job runs or starts is ignored, and recovery
must release it again after ``o_rjob_done``.

Events in one cycle
-------------------

.. list-table::
   :header-rows: 1

   * - Events
     - Outcome
   * - Force-end and completion of the victim
     - Force-end wins, the completion is discarded and the engine aborted
   * - Force-end and the victim's deadline or parameter done
     - Force-end wins
   * - Force-end and a dispatch
     - No dispatch in that cycle
   * - Completion and the record's deadline
     - Completion wins, no abort
   * - Sync mark and commit start
     - Commit start is decided first, and its record is not a victim
   * - Sync mark and no-sync for one record
     - Sync mark wins
   * - Truncation and line end for one record
     - Truncated
   * - Commit done of a record with data and a sync mark with every slot
       held
     - No victim is ended. The sector takes the committed buffer when it
       returns to the free list, or the lowest free buffer when it passes
       to recovery
   * - Truncated line end and a sync mark with every slot held
     - No victim is ended, and the sector may take the freed buffer
   * - Completions of two engines
     - Both are applied
   * - Gate edge and commit done with a full ring
     - The gate is refused
   * - Abort-done and a ready record
     - The engine is idle in the next cycle and is dispatched then
   * - Job request and release of the same buffer
     - The release wins and no job is pending
   * - Job dispatch and release of its buffer
     - The job starts and the release is ignored
   * - Job completion and an abort of that job for a ready record
     - The abort wins, the completion is discarded and the job stays
       pending
   * - Ready record and a pending job with one idle engine
     - The record is dispatched

Owner map
---------

Each buffer has exactly one owner.

.. list-table::
   :header-rows: 1

   * - ``o_owner``
     - Owner
     - Accepted writer
   * - ``OWN_FREE``
     - Free list
     - none
   * - ``OWN_LINE``
     - Line writer of ``o_owner_record``
     - line writes with that record
   * - ``OWN_PARAM``
     - Parameter writer of ``o_owner_record``
     - parameter write with that record
   * - ``OWN_HELD``
     - Record ``o_owner_record``, ready or decided
     - none
   * - ``OWN_ENGINE``
     - Engine ``o_owner_engine`` running ``o_owner_record``
     - that engine's writes with that record
   * - ``OWN_COMMIT``
     - Commit unit
     - none, reads only
   * - ``OWN_RECOVERY``
     - Recovery
     - recovery
   * - ``OWN_RJOB``
     - Engine ``o_owner_engine`` running a recovery job
     - that engine's writes

``o_owner_record`` is meaningful only for the owners that name a record.
A buffer leaves a record only at its commit done, at a truncated line end,
or when the record is force-ended. It leaves recovery only at
``i_recovery_release``.

Reset
-----

Reset clears every record, the ring pointers, the owner map (every buffer
free), the pending recovery jobs, the engine states and generation bits,
the pool, the cycle count and the expired flags.
Deadlines, record fields, the engines' record, buffer and job flags and the
cap register are not reset. They are written before they are used. The
units around the scheduler must be reset with it, because events and
completions that refer to records from before the reset are ignored only
if no new record has taken their number.

Proofs
------

SymbiYosys proves every assertion of ``mk_sched`` by k-induction with the
``smtbmc`` engine and Bitwuzla, from a reset state with unconstrained
inputs. All three runs are complete proofs, not bounded checks. The third
puts two recovery jobs on two engines at once.

.. list-table::
   :header-rows: 1

   * - Run
     - ``SLOTS``
     - ``ENGINES``
     - ``RECOVERY_SLOTS``
     - Ring
     - Induction depth
   * - ``dv/formal/sched_e1.sby``
     - 4
     - 1
     - 2
     - 8
     - 6
   * - ``dv/formal/sched_e2.sby``
     - 5
     - 2
     - 1
     - 10
     - 6
   * - ``dv/formal/sched_e3.sby``
     - 4
     - 2
     - 2
     - 8
     - 6

.. list-table:: Proved properties
   :header-rows: 1

   * - Assertion
     - Property
   * - ``order_commit_next``
     - Every commit start is for the admission with the next serial number, so
       commits are in gate order and no record commits twice or is skipped
   * - ``order_ring``, ``order_serials``
     - Open records fill the ring from the head, only the head can be
       committing, and the serials of open records count up from the next
       commit (helper invariants)
   * - ``slot_owners``
     - Each buffer has one owner, at most one record claims it, the claim
       and the owner agree in record, state and engine, and at most
       ``SLOTS`` buffers are held by records and ``RECOVERY_SLOTS`` by
       recovery (its running jobs included)
   * - ``slot_alloc_from_free``, ``slot_free_exists``
     - A new sector takes a free buffer, a buffer that a commit done or a
       truncated line end frees in the same cycle, or the buffer of the
       victim ended in the same cycle
   * - ``slot_victim_line_ended``
     - A victim has finished its line pass
   * - ``slot_engines``
     - A busy engine runs exactly the record that names it, or the
       recovery job whose buffer names it
   * - ``slot_commit_owned``, ``slot_dispatch_owned``
     - A commit or dispatch pulse names a buffer owned by its receiver
   * - ``credit_cap_held``
     - The pool never exceeds the cap it was last clamped to
   * - ``owner_freeing_held``
     - A buffer freed for a sync mark of the same cycle is one that a
       record holds
   * - ``owner_pending_recovery``
     - Only recovery buffers carry a pending job, and a running job has one
   * - ``records_finish_open``
     - Only an open record retires
   * - ``pick_valid``, ``pick_onehot``, ``pick_requested``, ``pick_index``
     - Each picker names one requesting record, by its one-hot bit and its
       index, exactly when a record requests
   * - ``pick_oldest``
     - No requesting record is nearer the head, in ring order, than the
       winner
   * - ``out_gate_one``
     - A gate is admitted or refused, never both
   * - ``out_dispatch_one``, ``out_dispatch_not_aborted``
     - At most one engine is dispatched per cycle, and never one that gets
       ``o_abort`` in the same cycle
   * - ``out_dispatch_job_record``
     - A recovery job is dispatched with record 0
   * - ``out_commit_spaced``
     - Two commit starts are at least two cycles apart
   * - ``out_recovery_failed``
     - A buffer passes to recovery only with a status other than ``OK``
   * - ``out_self_forced``
     - A line grant without a buffer comes with ``o_forced``
   * - ``out_busy``
     - ``o_busy`` is high with every dispatch, commit start and line grant

Each property is a concurrent assertion in the RTL, so it also runs in
every simulation. The assertions that check the engines' and the commit
unit's handshakes (a completion only from a busy engine, abort-done only
after an abort, commit done only during a commit) are left out of the
proofs, which leave those inputs free, and run in simulation only. The serial numbers are ghost state that exists only
outside synthesis. These three proofs show safety only. The fourth proof,
below, shows that every record commits in time when the units around the
scheduler answer within fixed bounds.

Commit in time
--------------

``dv/formal/sched_live.sby`` proves that every record that enters the ring
commits by its deadline plus the commit time, whatever its outcome (decoded,
failed at its deadline, force-ended, without sync mark or truncated), with
both engines and both recovery slots in use. The harness
``mk_sched_live_formal`` keeps an age per ring entry, cleared when the gate
opens the record and again at every sync mark that starts or restarts its
line pass, and asserts ``live_commit_bound``:

  *age* ≤ *offset* + *commit time*, with *offset* = (``SLOTS`` - 1) x
  *sector time* - *commit time*

for every open record. A record therefore receives ``i_commit_done`` no later
than its deadline plus the zone's commit time. A record without a sync mark
has no deadline, and its age counts from its gate.

The engines, recovery requests and releases, CRC results, budget, cap,
global cost and limit stay free, so engines may finish, fail, run jobs or
never finish, and every job may be aborted. The harness shapes the other
inputs into the environment below. Each bound is a parameter of the harness,
and elaboration stops when the parameters break the relations that the bound
needs.

.. list-table::
   :header-rows: 1

   * - Rule
     - Parameter
     - Proof value
   * - The zone's sector time and commit time are fixed
     - ``SECTOR_TIME``, ``COMMIT_TIME``
     - 7, 3
   * - Gate edges are at least ``SPACING`` cycles apart and at least
       ``SPACING`` cycles after a sync mark, and no gate starts while a
       record waits for its sync mark or in the cycle of a sync mark
     - ``SPACING``
     - 3
   * - Sync marks are at least ``SPACING`` cycles apart, name the newest
       record and do not come in the first two cycles after the start
     - ``SPACING``
     - 3
   * - A sync mark or a no-sync comes within ``SYNC_WINDOW`` cycles of the
       gate
     - ``SYNC_WINDOW``
     - 2
   * - The line end comes within ``LINE_TIME`` cycles of the last sync mark
     - ``LINE_TIME``
     - 3
   * - The parameter write ends within ``LINE_TIME`` + ``PARAM_TIME``
       cycles of the last sync mark
     - ``PARAM_TIME``
     - 2
   * - ``i_commit_done`` comes by the ``COMMIT_LATENCY``-th cycle of a
       commit
     - ``COMMIT_LATENCY``
     - 2
   * - Completions come only from an engine that is not idle, and
       abort-done only from an aborting engine (the scheduler ignores the
       others)
     -
     -

The bound needs *offset* ≥ ``LINE_TIME`` + ``PARAM_TIME`` + 1, ``COMMIT_TIME``
≥ ``COMMIT_LATENCY`` + 1 and ``SPACING`` ≥ ``COMMIT_LATENCY`` + 1, and the
harness also needs ``SYNC_WINDOW`` below ``SPACING`` and a bound that fits its
``AGE_W``-bit counters. At the
proof values the offset is 18 cycles and the bound 21 cycles. Sync marks can
find every slot held, and the simulation below ends sectors that way. The
bound is exact at these values, and the simulation commits records at an age
of 21 cycles.

The proof is a k-induction of length 1 with the ``smtbmc`` engine and
Bitwuzla at ``SLOTS`` 4, ``ENGINES`` 2 and ``RECOVERY_SLOTS`` 2. The
scheduler's own assertions are assumptions here, because ``sched_e3.sby``
proves them at the same sizes with every input free, which includes every
input sequence of this harness. The proof runs in ``make formal`` and took
22 s to 84 s of wall-clock time on a machine shared with other builds. Its helper
invariants are listed below. Each holds in the cycle it is checked, and the
harness also assumes all of them for the previous cycle, so a single
invariant can be proved alone by removing the others with ``chformal``.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Invariant
   * - ``live_stages``
     - A waiting record is the newest and at most ``SYNC_WINDOW`` cycles old,
       a record in its line pass at most ``LINE_TIME``, in its parameter
       write at most ``LINE_TIME`` + ``PARAM_TIME``, and a ready or decoding
       record at most the offset
   * - ``live_armed``
     - For each buffer armed since reset, the scheduler's elapsed time is
       the harness's count since the arming plus 1 minus the offset, and the
       expired flag is set exactly when that count reaches the offset
   * - ``live_holders``, ``live_expired``
     - A record's buffer was armed at the record's last sync mark, so its
       count equals the record's age, and the expired flag follows the age
   * - ``live_chain``
     - Each open record is at least ``SPACING`` cycles younger than the one
       ahead of it in the ring, and the newest is no younger than the last
       gate edge or sync mark
   * - ``live_head``
     - A decided head is at least ``COMMIT_LATENCY`` cycles inside the
       bound, and a committing head finishes inside it
   * - ``live_offset``
     - The deadline offset pipeline holds the fixed zone fields from the
       second cycle on

The same assertions are concurrent assertions in simulation.
``make test-sched_live`` drives the harness at the proof's sizes with random
inputs for 200,000 cycles, with a reset in mid-traffic, and
``make test-sched_live_wide`` at ``SLOTS`` 8 with a sector time of 40
cycles, a commit time of 12, a spacing of 12, a sync window of 8, a line time
of 30, a parameter time of 5 and a commit latency of 10 (offset 268, bound
280) for 400,000 cycles with slow engines. Each run fails unless it commits
sectors with each of the statuses ``DEADLINE``, ``FORCED`` and ``NOSYNC``,
hands a force-ended buffer to recovery, dispatches a recovery job, aborts an
engine at a deadline and commits a sector at the largest age the
environment allows (*offset* + ``COMMIT_LATENCY`` + 1). The run at the
proof's sizes must also see a ready record reach its deadline.
``make proof-sched_live_cover`` (outside CI, 751 s on a loaded machine)
shows with covers to depth 30 that the proof's environment reaches a
recovery job beside three open records (step 19), a deadline abort (step
25), a force-end handed to recovery (step 27) and a commit at the bound
(step 28).

The proof does not reach a full ring. Under its rules a ninth gate would
find the oldest record past the bound, so no gate is refused. Zone fields
that change between sectors, sync marks closer than the spacing and sync
marks for an older record are outside the environment as well.

Tests
-----

The testbench ``dv/tb/sched`` drives the scheduler from an event queue and
compares every registered output, in every cycle, with a reference model of
the rules above (``mk_sched_model_pkg``). That package belongs to the
testbench and was written together with the RTL, so the replay test below
also compares the scheduler with the C back-end model in ``dv/model``. A scoreboard also checks that the
committed tags are exactly the admitted tags in gate order. Idle input
fields carry random values.

.. list-table::
   :header-rows: 1

   * - Target
     - Size
     - Contents
   * - ``make test-sched_directed``
     - defaults
     - Gate in the first cycle after reset, ring full (three refusals),
       sync mark with every slot held with the victim's completion
       in the same cycle, dispatch in the cycle after abort-done, deadline
       while decoding and while waiting, completion in the deadline cycle,
       completion with a stale generation bit, two engines finishing out of
       order and then in the same cycle (with the two dispatches that follow
       one cycle apart), a sync mark with every slot held that meets a
       commit done (buffer freed, and buffer to recovery) or a truncated
       line end, and two recovery jobs on both engines with a release in
       the cycle of a job's dispatch, a release of a running job, an abort
       of the lower engine's job for a ready record and the job's second
       run, and the grant around a global start at a limit of one (high in
       the decision cycle and the two after it, low from the third)
   * - ``make test-sched_random``
     - defaults
     - 400,000 cycles of random gates, sync marks, no-sync gates,
       truncations, restarts, engine latencies, aborts, CRC failures,
       commit stalls and recovery releases, with a reset in mid-traffic and
       a gate in the first cycle after it
   * - ``make test-sched_odd``
     - ``SLOTS`` 5, ``ENGINES`` 3, ``RECOVERY_SLOTS`` 1
     - 150,000 cycles of the same traffic on a ring of ten records, which
       also ends sectors at their own sync mark
   * - ``make test-sched_replay``
     - defaults
     - Replays the gates, line events, completions and commit ends of a
       40-sector run of the C back-end model (``dv/tests/cases/sched``,
       two engines, gates 1,500 cycles apart) and checks every dispatch
       cycle and engine, every deadline, the pool at every commit start,
       the owner after every release, and the commit order and status
       against the model
   * - ``make test-sched_replay_held``
     - defaults
     - The same replay of the model's 48-sector run with the read stream
       held off for nine sector times (``dv/tests/cases/backend``), which
       also checks which sectors are force-ended and the pool at each
       force-end
   * - ``make test-sched_replay_abort``
     - defaults
     - Four sectors with kept samples whose deadlines abort the engine in
       its load, LDPC, detector (of a granted global iteration) and
       write-back phases, with ``i_abort_done`` in the model's cycle
   * - ``make test-sched_replay_global``
     - defaults
     - Global iterations granted, and refused by the pool, by the deadline
       and by the limit, each alone, with ``i_global_start`` one cycle after
       each granted decision
   * - ``make test-sched_replay_rjob``
     - defaults
     - Two recovery jobs from kept samples during back-to-back reads:
       requested, dispatched on idle engines, aborted for ready sectors
       and dispatched again, granted global iterations, finished with
       ``o_rjob_done`` and released

Every replay takes the zone fields, line ends, completions, abort-done
cycles, global starts, job requests and releases from the model's trace
(see the model's specification, "Engine and back-end model"). It fails on any
``o_abort``, dispatch, job result or grant at a decision that differs from
the model, and at the end unless it saw every abort, decision, job dispatch
and job result of the trace. Each case also names the kinds of event that it
is meant to show (``+need``, for example ``refuse_pool`` or
``abort_deadline_detector``), and fails when one of them never occurs. The
grant is compared only in the cycles in which the model's engine decides.

In the random runs recovery asks for a re-decode of four in ten of the
buffers it receives and releases every buffer later, the engines decide on
global iterations only on ``o_global_ok`` and raise the start one cycle
later, the parameter writer stalls now and then, and some completions and
commit ends are moved onto the cycle of another engine's completion or of a
pending sync mark. A random run fails when it does not reach each of these
at least once: a refused gate, a force-end of a decided, a decoding and a
waiting sector, a deadline while decoding and while waiting, a recovery
handover, a dispatch in the cycle after abort-done, a sync mark in a
commit-start cycle, a truncation, a gate without sync, a sync restart, a
sync mark that takes a buffer freed in its own cycle, a recovery job
dispatched, aborted for a normal sector, run again and finished, a grant on
a recovery job, a release of a running job, two engines busy at once, a
completion ahead of an older decode, completions of two engines in one
cycle, a granted global iteration, a completion after granted global
iterations, and a global iteration held back by each of the pool, the
deadline and the limit alone. The run of ``test-sched_odd`` must also end a
sector at its own sync mark.

Top-level runs at the corners of the range
------------------------------------------

Two top-level configurations run the scheduler at the corners of its range
against the read chain model (``read_chain --backend SLOTS ENGINES 2``), each
with a zone budget of one sector time (4,951 cycles) per engine. They are
described in Testbenches, "Size-range configurations".

.. list-table::
   :header-rows: 1

   * - Target
     - Size
     - Contents
   * - ``make test-rt_range_wide``
     - ``SLOTS`` 16, ``ENGINES`` 4
     - The 48-sector throughput run at the design SNR. Every sector that the
       model decodes must be delivered ``OK`` in order, with no force-end,
       and all four engines must be in a global iteration at once at least
       once
   * - ``make test-rt_range_global``
     - ``SLOTS`` 16, ``ENGINES`` 4
     - 24 back-to-back sectors at 18 dB with a global limit of 3, with the
       same checks
   * - ``make test-rt_range_forced``
     - ``SLOTS`` 4, ``ENGINES`` 1
     - Back-to-back sectors at 18 dB with the read stream held off, so that
       sync marks find every slot held. Force-ends, refused gates, every
       status and the buffers passed to recovery must equal the model's
