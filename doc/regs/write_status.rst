Write status
~~~~~~~~~~~~

Every accepted, ignored, refused or dropped write gate pushes exactly one
write status entry, in the order of the gates, once its packet has been
consumed and, for an accepted gate, its sector has ended on the media. A lost
write gate (see `Gates`_) pushes none. The registers keep the entries in the
write status FIFO. The exact push cycle is given in the write path
specification.

.. list-table:: Write status entry
   :header-rows: 1

   * - Bits
     - Field
     - Set when
   * - 15:0
     - ``TAG``
     - Tag of the write gate
   * - 16
     - ``UNDERRUN``
     - A data word was not in the FIFO when it was due and was written as
       zeros
   * - 17
     - ``EARLY_END``
     - The gate fell before the last pad bit was written
   * - 18
     - ``LENGTH``
     - ``i_ws_tlast`` was not on beat 511 of the packet
   * - 19
     - ``TAG_MISMATCH``
     - ``i_ws_tuser`` on the first beat differed from the gate's tag
   * - 20
     - ``REFUSED``
     - The gate was ignored or refused, and its whole packet was discarded
   * - 21
     - ``DROPPED``
     - The gate arrived while the write path held eight gates or an earlier
       dropped gate still waited for its packet, so it was dropped (see the
       write path specification, "Limits and reset"). ``REFUSED`` is set as
       well

An entry with none of bits 21:16 set is a sector written completely from its
own packet. ``LENGTH`` and ``TAG_MISMATCH`` are checked on every packet,
including the packet of a refused gate. The data of a sector with
``TAG_MISMATCH`` alone is written normally. The entry of a dropped gate
carries in ``TAG`` the ``i_ws_tuser`` value of its packet's first beat,
because the gate's own tag is not kept, and never has ``TAG_MISMATCH``.
