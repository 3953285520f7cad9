Control and status registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The control block occupies ``0x0000`` to ``0x00FF``. Every word of the block
that the table below does not list is a gap, and any access to it completes
with ``o_pslverr``. Access types are:

* RO, read only. A write completes with ``o_pslverr`` and changes nothing.
* RW, read and write. Bits outside the listed fields read as zero and ignore
  writes.
* W1C, read, and write 1 to clear. A cause that fires in the cycle of the
  clear stays set.
* WO, write only. A read completes with ``o_pslverr``.
* RC, read only, and a read removes the entry it returns.

.. list-table:: Control register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00``
     - ``ID``
     - RO
     - ``0x4D4B5244``
     - Block identifier ("MKRD")
   * - ``0x04``
     - ``CONFIG``
     - RO
     - ``0x08020821`` (SR), ``0x08020822`` (TDMR)
     - 3:0 ``READERS``, 7:4 ``ENGINES``, 12:8 ``SLOTS``, 19:16
       ``RECOVERY_SLOTS``, 27:24 ``LOG2_Z``
   * - ``0x08``
     - ``SCRATCH``
     - RW
     - 0
     - 31:0 free for software
   * - ``0x0C``
     - ``VERSION``
     - RO
     - ``0x00010000``
     - 15:0 ``MINOR``, 31:16 ``MAJOR`` of the release (1.0)
   * - ``0x10``
     - ``CODE_CTRL``
     - WO
     - 0
     - 0 ``LOAD``, 1 ``COMMIT``
   * - ``0x14``
     - ``CODE_SHAPE``
     - RW, written only during a load
     - 0
     - 4:0 ``MB``, 15:8 ``NB``
   * - ``0x18``
     - ``CODE_STATUS``
     - RO
     - 0
     - 0 ``VALID``, 1 ``LOADING``, 2 ``CHECKING``, 7:4 ``ERROR``, 17:8
       ``DEC_COUNT``, 27:18 ``ENC_COUNT``
   * - ``0x1C``
     - ``CODE_PARAM``
     - RO
     - 0
     - 7:0 ``K``, 15:8 ``X``, 20:16 ``M``
   * - ``0x20``
     - ``ERRORS``
     - W1C
     - 0
     - 0 ``GATE_OVERLAP``, 1 ``GATE_CLOSE``, 2 ``GATE_REFUSED``, 3
       ``CODE_LOAD_REFUSED``, 4 ``OVERRUN``, 5 ``STATS_OVERFLOW``, 6
       ``WSTAT_OVERFLOW``, 7 ``WGATE_DROPPED``, 10 ``ERASE_OVERFLOW``
   * - ``0x24``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - 7:0 and 10 one enable per ``ERRORS`` bit, 8 ``STATS_READY``, 9
       ``WSTAT_READY``, 11 ``ERASE_READY``
   * - ``0x28``
     - ``IRQ_STATUS``
     - RO
     - 0
     - Interrupt causes before the enables, bits as in ``IRQ_ENABLE``
   * - ``0x30``
     - ``OVERRUN``
     - RO
     - 0
     - 15:0 ``COUNT`` of read gates refused because the record ring was
       full (saturating), 31:16 ``TAG`` of the last one
   * - ``0x34``
     - ``FORCED``
     - RO
     - 0
     - 15:0 ``COUNT`` of force-ended sectors (saturating)
   * - ``0x38``
     - ``CREDIT_CAP``
     - RW
     - 0
     - 22:0 ``CAP``, the credit pool's cap in engine cycles, 0 for the
       default cap
   * - ``0x3C``
     - ``CREDIT``
     - RO
     - 0
     - 31:0 the credit pool in engine cycles, two's complement (the 24-bit
       pool sign-extended)
   * - ``0x40``
     - ``RESTORE``
     - RW
     - 0
     - 15:0 one restore bit per zone set
   * - ``0x44``
     - ``SW_WRITTEN``
     - RO
     - ``0x0000FFFF``
     - 15:0 one bit per zone set, set while any adaptive row of the set was
       written since it was last broadcast
   * - ``0x48``
     - ``ADAPT_CTRL``
     - RW
     - 0
     - 0 ``EQ``, adapt the equalizer, 1 ``DET``, adapt the detector
       parameters. A unit samples its bit when it loads a gate
   * - ``0x50``
     - ``WSTAT``
     - RC
     - 0
     - 21:0 the oldest write status entry (see `Write status`_), 31 ``VALID``
   * - ``0x54``
     - ``WSTAT_LEVEL``
     - RO
     - 0
     - 3:0 entries in the write status FIFO (at most 8)
   * - ``0x60``
     - ``STATS_LO``
     - RO
     - 0
     - Bits 31:0 of the oldest statistics entry
   * - ``0x64``
     - ``STATS_HI``
     - RC
     - 0
     - Bits 63:32 of the oldest statistics entry
   * - ``0x68``
     - ``STATS_LEVEL``
     - RO
     - 0
     - 4:0 entries in the statistics FIFO (at most 16)
   * - ``0x70``
     - ``SERVO_DROP``
     - RO
     - 0
     - 15:0 servo frames dropped at a full servo FIFO (saturating)
   * - ``0x74``
     - ``SERVO_MISS``
     - RO
     - 0
     - 15:0 servo gates without a mark, 31:16 servo gates that fell before
       the frame's last word (both saturating)
   * - ``0x80``
     - ``ERASE_STAT``
     - RC
     - 0
     - 15:0 ``TAG``, 30:16 ``COUNT`` of erased codeword bits (saturating at
       32,767), 31 ``VALID``
   * - ``0x84``
     - ``ERASE_LEVEL``
     - RO
     - 0
     - 4:0 entries in the erasure FIFO (at most 16)

``CODE_CTRL.LOAD`` starts a load (see `Code lists`_). A write with ``LOAD``
set ignores ``COMMIT``. ``COMMIT`` written outside a load, or while the checks
of the previous ``COMMIT`` run, completes with ``o_pslverr``. ``CODE_SHAPE``
can be written only during a load and before the first list entry, and any
other write to it completes with ``o_pslverr``. A read of ``CODE_SHAPE``
returns the shape written since the last accepted ``LOAD``, or zero if none
was written. ``CODE_STATUS.ERROR`` holds the number of the first failing
loader check and is cleared by ``LOAD``. ``DEC_COUNT`` and ``ENC_COUNT`` are
the entries written since ``LOAD``. ``CODE_PARAM`` gives *K* = *NB* − *MB*,
the shift *x* of the first parity column and its middle layer *m*, as found
by the checks.

The write status FIFO holds 8 entries and the statistics FIFO holds 16. An
entry that arrives at a full FIFO is dropped and sets ``WSTAT_OVERFLOW`` or
``STATS_OVERFLOW``, even if a read removes an entry in the same cycle. A read
of ``WSTAT`` returns the oldest entry with ``VALID`` set and removes it, or
zero when the FIFO is empty. An entry pushed in cycle *P* is visible to a read
of ``WSTAT`` whose first access cycle is *P* + 1 or later. A statistics entry
is one status beat (see `Read stream`_), so the entry of a recovery result has
``Recovery result`` set. Read ``STATS_LO`` first and then ``STATS_HI``, which
removes the entry. Both read as zero when the FIFO is empty.

The erasure FIFO holds 16 entries. Every read gate whose codeword passes
framing in full gives one entry, in the order of the gates. These are the
records that end ``OK``, ``ITER``, ``DEADLINE``, ``CRC`` or ``FORCED``, and
no entry is made for ``NOSYNC``, ``TRUNC``, a refused gate or a recovery
result. ``COUNT`` is the number of transmitted codeword bits (the
32,800 + 256 · *MB* bits from codeword bit 0 up to the pad, pad excluded)
whose erasure flag was set as the bit was handed to the line detector. In
the TDMR build a bit counts once when either reader flagged it. If framing
replaces its sync candidate, the count starts again from the new codeword
bit 0. The entry enters the FIFO before the sector's line pass ends, so it
is there before the record's status beat is presented on the read stream.

A read of ``ERASE_STAT`` returns the oldest entry with ``VALID`` set and
removes it, or zero when the FIFO is empty. An entry that arrives at a full
FIFO is dropped and sets ``ERASE_OVERFLOW``, even if a read removes an entry
in the same cycle. ``ERASE_READY`` is high while the FIFO holds an entry.

``o_irq`` is high while any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` is set
in the same position. It follows a cause with one cycle of delay.
``STATS_READY`` and ``WSTAT_READY`` are high while the matching FIFO holds an
entry. ``ERRORS`` bits 8 and 9 read as zero, and the same bits of
``IRQ_ENABLE`` are the ready enables.

The read-gate refusals counted in ``OVERRUN`` and the force-ends counted in
``FORCED`` come from the scheduler, and the statistics entries come from the
commit unit.

``CREDIT_CAP`` drives the scheduler's pool cap. A nonzero value replaces
the default cap of (``SLOTS`` − ``ENGINES`` − 2) times the zone's ``BUDGET``
(see the scheduler specification, "Credit pool"). The pool obeys a written
cap from the second cycle after the write completes, so a pool above the new
cap is brought down to it then, and a ``CREDIT`` read that follows the write
already sees the result. ``CREDIT`` reads the pool as it is in the first
access cycle, one cycle before ``o_pready``. It is 0 after reset and stays
within −2\ :sup:`23` and the cap.
