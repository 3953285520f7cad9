Commit
======

``mk_commit`` streams the head record of the scheduler onto the read stream.
A record with data reads the sector's 129 decoded words from its slot,
removes the scrambler, checks the CRC, counts the corrected bits and sends
512 data beats followed by the status beat. A record without data sends the
status beat alone.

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
until it is taken. Without backpressure a sector of 513 beats takes about 520
cycles.
