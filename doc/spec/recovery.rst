Recovery
========

``mk_recovery`` keeps the buffers of failed and force-ended sectors in two
recovery slots, so that you can decode them again with other settings.
The scheduler hands a buffer over when a sector fails at commit or is
force-ended (its ``o_recovery_valid``), and the unit places it in the
lowest empty slot. You read the slot's tag and first status, write the
settings you want, and command a re-decode. The unit rewrites the
buffer's parameter area with the selected settings, asks the scheduler for
a job, and keeps the job's result in the slot. The buffer stays in the slot
until you release it, and a slot can be re-decoded any number of times.

The scheduler runs a job only on an engine that no normal sector needs,
and it aborts and later restarts a job when a normal sector waits (see the
scheduler's specification, "Recovery jobs"). A job therefore never delays
a normal sector, and its result can come many sector times after the
command.

Slot states
-----------

.. list-table::
   :header-rows: 1

   * - ``STATE``
     - Value
     - Meaning
   * - ``EMPTY``
     - 0
     - No buffer
   * - ``HELD``
     - 1
     - A buffer is held and no command runs
   * - ``SETUP``
     - 2
     - The parameter area is being rewritten
   * - ``JOB``
     - 3
     - The job is requested, waiting for an engine or running
   * - ``RESULT``
     - 4
     - The job finished and its result waits for the read stream

Registers
---------

Slot *s* (0 or 1) occupies ``0x1000 + 0x100*s`` to ``0x10FF + 0x100*s`` of
the register map. The offsets below are relative to the slot's base. Every
other address of the region is unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x00``
     - ``RSTATUS``
     - RO
     - ``STATE`` [2:0], ``TAG`` [31:16] of the held sector
   * - ``0x04``
     - ``RFIRST``
     - RO
     - ``FIRST`` [3:0], the sector's status at the handover; ``LAST``
       [7:4], ``LAST_ITERATIONS`` [15:8] and ``LAST_GLOBALS`` [18:16] of
       the latest finished job; ``HAS_RESULT`` [19], a job finished since
       the handover
   * - ``0x08``
     - ``RCMD``
     - WO
     - ``OP`` [1:0] (1 re-decode, 2 release); ``SET_FIR`` [8],
       ``SET_TARGET`` [9], ``SET_ERASE`` [10], ``SET_LIMITS`` [11]
   * - ``0x0C``
     - ``RERROR``
     - RO
     - ``CODE`` [2:0], outcome of the latest write to ``RCMD``
   * - ``0x10``
     - ``RLIMITS``
     - RW
     - ``ITER_LIMIT`` [7:0], ``GLOBAL_LIMIT`` [10:8]
   * - ``0x14``
     - ``RERASE``
     - RW
     - ``ERASE_MODE`` [1:0] (0 normal, 1 ignore flags, 2 forced window)
   * - ``0x18``
     - ``RWINDOW``
     - RW
     - ``ERASE_START`` [15:0], ``ERASE_LENGTH`` [31:16], in codeword bits
   * - ``0x1C``
     - ``RTARGET``
     - RW
     - ``G1`` [7:0], ``G2`` [15:8], Q1.6
   * - ``0x40 + 4*(16r + j)``
     - ``RTAP``
     - RW
     - FIR tap *j* of reader *r* [11:0], as in zone rows 4 to 6. Both
       readers' taps are mapped in both builds, and the SR build keeps
       reader 1's taps without using them

The settings registers are reset to zero and keep their values across
commands, so you write only what changes. A read returns zeros in the bits
that no field uses, and an empty slot reads zero in ``TAG`` and in every
field of ``RFIRST``.

Commands
--------

A write to ``RCMD`` is a command for its slot. It is decided in the cycle
of the write and its outcome is in ``RERROR`` from the next cycle.

.. list-table::
   :header-rows: 1

   * - ``CODE``
     - Name
     - Cause
   * - 0
     - ``NONE``
     - The command was accepted
   * - 1
     - ``EMPTY``
     - The slot holds no buffer
   * - 2
     - ``BUSY``
     - The slot is in ``SETUP``, ``JOB`` or ``RESULT``, so a re-decode or a
       release must wait
   * - 3
     - ``CODE``
     - A re-decode while the loaded code is not valid
   * - 4
     - ``OP``
     - ``OP`` is 0 or 3

The checks are made in this order and the first that applies decides. A
refused command changes nothing else, and the register write itself
always completes without ``PSLVERR``. A release is accepted in ``HELD``
also while the code is invalid.

An accepted release empties the slot and gives the buffer back to the
scheduler (``o_release``) in the next cycle.

An accepted re-decode enters ``SETUP``. The parameter area of the buffer
keeps every field whose ``SET_*`` bit is clear. A set bit replaces these
fields with the slot's registers:

.. list-table::
   :header-rows: 1

   * - Bit
     - Area fields
   * - ``SET_FIR``
     - FIR taps of both readers (area bits 256 to 639)
   * - ``SET_TARGET``
     - ``G1``, ``G2``
   * - ``SET_ERASE``
     - ``ERASE_MODE``, ``ERASE_START``, ``ERASE_LENGTH``
   * - ``SET_LIMITS``
     - ``ITER_LIMIT``, ``GLOBAL_LIMIT``

One sequence at a time rewrites an area. A sequence starts in the cycle
after its command, or, while the other slot's sequence runs, in the cycle in
which that sequence raises its job request. The lower slot starts first
when both wait. With the sequence starting in cycle *q*:

* when ``SET_TARGET``, ``SET_ERASE`` or ``SET_LIMITS`` is set, area word 0
  is read in cycle *q* + 1, its data returns in *q* + 3, and the merged
  word is written in *q* + 4,
* when ``SET_FIR`` is set, words 1 and 2 are written in the two cycles
  after word 0, or in *q* + 1 and *q* + 2 when word 0 is not rewritten
  (bits of word 2 above area bit 639 are written as zeros), and
* ``o_rjob_request`` is raised in the cycle after the last write, or in
  *q* + 1 when no bit is set, and the slot shows ``JOB`` from that cycle.

Each word takes the settings registers as they are in the cycle before
its write, so you should not write a slot's settings while it is in
``SETUP``. The engine starts from the buffer's kept samples, so a re-decode
never depends on the buffer's old LLRs or decoded bits.

The scheduler's ``o_rjob_done`` for the slot's buffer moves the slot to
``RESULT`` and sets ``LAST``, ``LAST_ITERATIONS``, ``LAST_GLOBALS`` and
``HAS_RESULT``. The unit then offers the result to the read stream
(``o_result_valid`` with the buffer, tag, status, iteration counts and
whether data beats follow, which is when the status is ``OK``). A new offer
goes to the lowest slot in ``RESULT`` and stays on that slot until
``i_result_taken``, even when a lower slot finishes meanwhile, because the
read path starts a result without naming its slot. ``i_result_taken``
returns the offered slot to ``HELD`` in the next cycle.

Handover
--------

``i_hand_valid`` places the buffer, tag and status in the lowest empty
slot, which enters ``HELD`` in the next cycle with ``HAS_RESULT`` clear.
The scheduler hands over a buffer only while fewer than
``RECOVERY_SLOTS`` buffers are in recovery, counting a buffer released in
the same cycle as still held, so an empty slot always exists.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``i_reg_valid``, ``i_reg_write``, ``i_reg_addr`` [11:0],
       ``i_reg_wdata`` [31:0]
     - in
     - One register access of the region, as an offset from ``0x1000``
   * - ``o_reg_ready``, ``o_reg_rdata``, ``o_reg_error``
     - out
     - Response in the cycle after the access. ``o_reg_error`` is high for
       an unmapped offset, a write to a read-only register or a read of
       ``RCMD``, which change nothing
   * - ``i_code_valid``
     - in
     - The loaded code is valid
   * - ``i_hand_valid``, ``i_hand_buffer``, ``i_hand_tag``,
       ``i_hand_status``
     - in
     - A buffer passes to recovery (the scheduler's ``o_recovery_*``)
   * - ``o_release``, ``o_release_buffer``
     - out
     - A buffer goes back to the scheduler
   * - ``o_area_rd_valid``, ``o_area_rd_buffer``, ``o_area_rd_word``,
       ``i_area_rd_data``
     - out, in
     - Parameter area read, data two cycles after the request
   * - ``o_area_wr_valid``, ``o_area_wr_buffer``, ``o_area_wr_word``,
       ``o_area_wr_data``
     - out
     - Parameter area write of a whole 256-bit word
   * - ``o_rjob_request``, ``o_rjob_buffer``
     - out
     - Job request (the scheduler's ``i_rjob_*``)
   * - ``i_rjob_done[e]``, ``i_rjob_buffer[e]``, ``i_rjob_status[e]``,
       ``i_rjob_iterations[e]``, ``i_rjob_globals[e]``
     - in
     - Job results (the scheduler's ``o_rjob_*``)
   * - ``o_result_valid``, ``o_result_buffer``, ``o_result_beat``,
       ``o_result_has_data``
     - out
     - Result offered to the read stream, held until taken
   * - ``i_result_taken``
     - in
     - The read stream took the result
   * - ``o_slot_state[s]``
     - out
     - Slot states, for status and tests

Reset
-----

Reset empties both slots, clears ``RERROR``, the settings registers and the
results, and drops every output pulse. The scheduler must be reset with the
unit, because a buffer that recovery held before the reset is free again
in the scheduler's owner map after it.

Channel connection
------------------

In the read path the unit takes the scheduler's handovers, releases, job
requests and results directly. Its area port reaches the slot store, which
gives it the area of every buffer whose owner is ``OWN_RECOVERY``, and the
engine that runs a job reads the buffer (area, samples) and writes its
decoded bits as it does for a record, through ``OWN_RJOB``. The scheduler's
``o_dispatch_recovery`` drives the engine's ``i_dispatch_from_samples``.
``mk_regs`` forwards every access of ``0x1000`` to ``0x1FFF`` that passes its
alignment and strobe checks, and answers with the unit's data and error.

The read path offers a result to ``mk_commit`` as a job with the recovery
flag, has-data and decoded set when the status is ``OK``, and the seed of the
buffer's area. It starts a result only when commit is idle, no record waits
and the normal path holds no buffer and no open gate. A record that the
scheduler starts while a result is on the stream is held in a one-entry
register until commit is idle, and the commit's done of a result goes to
``i_result_taken`` instead of the scheduler. The read stream rules are in the
interface description, "Recovery".

Tests
-----

``make test-recovery`` drives the unit alone against a reference model of
the rules above: handovers, register reads and writes, every command
outcome, the area read, merge and writes of each ``SET_*`` combination,
job results, result hand-off and releases, with random access timing and a
reset in mid-traffic. ``make test-recovery_offer`` starts slot 1's result,
finishes slot 0's job behind it and checks that each result is taken once,
slot 1's first, and that each taken pulse returns its own slot to ``HELD``.

At the top, ``make test-rec_redecode`` fails a sector at the line by
limiting its set to one LDPC iteration, then re-decodes it twice with the
usual limit, checking the result records against the written payload, the
slot registers, every command outcome that the channel can produce, the
refused code load and the release. It also re-decodes with every tap at zero,
which must fail, and with the set's own taps and target, which must decode,
so that ``SET_FIR`` and ``SET_TARGET`` reach the engine. ``make test-rec_b2b`` commands a
re-decode during back-to-back reads and checks that every normal record
comes out in order, with no force-end, and the result exactly once.
``make test-rec_reset`` resets the channel in mid-job and checks that the
slots are cleared, that no result appears, and that recovery works again.
``make test-rec_result_order`` (and ``make test-rec_tdmr_result_order`` on the
two-reader build) ends one slot's job while the other slot's result is on a
throttled read stream, and checks that each result carries its own slot's tag
and data and that each slot reads ``RESULT`` until its own status beat.
The expected data is the written payload, and this test does not compare
the job's iteration count with the C model.
