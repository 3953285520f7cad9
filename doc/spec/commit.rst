Commit
======

``mk_commit`` streams the head record of the scheduler onto the read stream.
A record with data reads the sector's 129 decoded words from its slot,
removes the scrambler, checks the CRC, counts the corrected bits and sends
512 data beats followed by the status beat. A record without data sends the
status beat alone, with a corrected-bit count of zero.

Job
---

A job (``commit_job_t``) carries the tag, the status decided by the
scheduler, whether the record has data, the recovery flag, the iteration
counts, the error energy and the scrambler seed of the sector's parameter
area. A record with data that no engine decoded (a sector failed at its
deadline while it waited) is sent from the first-pass signs, and its
corrected-bit count is zero. The unit takes a job only when the previous one has sent its status
beat.

Data
----

The unit requests words 0 to 128 from the slot store in order, keeping at
most four requests and responses outstanding. A response holds the 256
decoded bits of a word and the 256 signs of the same word's first-pass LLRs
(1 for a negative LLR). The payload is cut into 513 chunks of 64 bits, the
last chunk holding the 32 CRC bits. Each chunk is descrambled with the LFSR of
the interface description, loaded with the job's seed.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
   * - Data beat *k*
     - Descrambled chunk *k*, for *k* from 0 to 511
   * - CRC check
     - The CRC-32 of the 512 data beats equals the descrambled low 32 bits of
       chunk 512
   * - Corrected bits
     - The number of the 32,800 payload bits whose decoded value differs from
       the first-pass sign, counted before descrambling, saturating at 65,535
   * - Status
     - ``CRC`` when the job's status is ``OK`` and the CRC check fails, else the
       job's status

The status beat follows the last data beat, with the fields of the interface
description. The same 64 bits go to the registers' statistics FIFO, and the
final status goes back to the scheduler in the cycle the status beat is
queued, so that the slot can be freed or passed to recovery.

Stream
------

Beats leave through a four-entry queue, so the unit holds its data under any
pattern of ``i_rs_tready``, and a beat once valid stays valid and unchanged
until it is taken.

Timing
------

The unit takes a job in a cycle *J* in which ``i_job_valid`` is high and it
is idle. Word requests start in *J* + 1, and at most four words are
requested or waiting at a time. When the slot store answers every request
two cycles later and ``i_rs_tready`` is high in every cycle, the cycles are
fixed:

.. list-table::
   :header-rows: 1

   * - Event
     - With data
     - Status only
   * - Chunk *k* (0 to 512) descrambled
     - *J* + 4 + *k*
     - none
   * - Data beat *k* (0 to 511) first valid on the stream
     - *J* + 6 + *k*
     - none
   * - ``o_done``, the scheduler's ``i_commit_done``
     - *J* + 518
     - *J* + 1
   * - Status beat first valid on the stream
     - *J* + 519
     - *J* + 2
   * - Next job taken, at the earliest
     - *J* + 519
     - *J* + 2

Because the scheduler starts the next commit one cycle after
``i_commit_done`` and raises ``o_commit_valid`` one cycle later, consecutive
sectors with data reach the stream 520 cycles apart. Under backpressure
every event comes later, by an amount that depends on the pattern of
``i_rs_tready``. ``make test-commit_timing`` checks the cycles of this
table for single jobs and for a next job offered 20, 400 and 516 cycles into
a sector with data and held until it is taken, together with the word
requests 0 to 128 in order from *J* + 1 and the beat count of every job.
