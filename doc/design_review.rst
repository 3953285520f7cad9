Design review
=============

The architecture was reviewed before design work by reviewers who took part
in neither the plan nor the design and worked from the requirements and the
plan alone. Each finding below was shown with a concrete failing case. A
second review of the plan added the cases S1 to S5. The table keeps the
result, the fix now in the design, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The read stream is held off while eight sectors decode, so every slot
       holds a decided sector when a ninth sync mark arrives. No undecided
       record can be ended, and in the back-to-back case the sector still in
       the line detector is chosen and its tail lands in the new buffer.
     - high
     - The victim is the oldest record that holds a slot, has ended its line
       pass and has not started commit. Victim choice and commit start use
       one registered head state. Slot writes carry the record number and are
       dropped when the record no longer owns the buffer. A truncated sector
       frees its slot only after the line detector drains.
     - ``make formal`` (``sched_e1``, ``sched_e2``, ``sched_e3``),
       ``test-sched_directed``, ``test-sched_random`` and
       ``test-sched_replay_held`` (the model's run with the read stream held
       off for nine sector times, at the scheduler alone), and
       ``test-rt_held`` (the same run through the whole channel, both
       force-ends and every record equal to the model).
   * - R2
     - An engine reports completion for a sector in the cycle it is
       force-ended, or a new sector is dispatched to an engine still draining
       an aborted one, and the stale events are taken as the new sector's.
     - high
     - Dispatches carry the record number and a generation bit, and
       mismatching completions are discarded. Force-end wins a same-cycle
       tie. An aborted engine stays busy until abort-done with its pipeline
       and scoreboard empty.
     - ``test-sched_directed`` (same-cycle tie, dispatch after abort),
       ``test-ldpc_codes`` and ``test-ldpc_engine`` (abort in mid-layer,
       dispatch in the cycle after abort-done), ``make formal``.
   * - R3
     - A sector waiting for an engine is re-detected with the taps of a later
       sector on the same set, or after firmware reprograms the set.
     - high
     - A sector's back-end parameters are written into its slot's parameter
       area, and engines and commit read only that.
     - ``test-rt_zone_write`` (12 back-to-back sectors on one set with both
       engines busy and the set rewritten after each gate, every record
       equal to the model), ``test-engine_global`` (every parameter taken
       from the area).
   * - R4
     - With a 128-bit preamble and tolerance 2, a false SM1 ending at bit 80
       falls inside the window and shifts the codeword by 48 bits.
     - high
     - The window opens a programmed count after the gate, a margin before
       the nominal SM1. A match stays tentative for the margin plus one mark
       length, and a better later match replaces it and restarts the slot
       write.
     - ``test-front_chain`` (a false mark before and after the window
       opens, a true mark at the end of the tentative span).
   * - R5
     - Back-to-back gates on one set keep live values although firmware set
       restore or wrote fresh taps during the first gate, and write-back
       then overwrites the software write.
     - medium
     - A per-set software-write flag. Live values are kept only when neither
       restore nor that flag is set, and write-back skips the rows software
       wrote during the gate. The broadcast flags each adaptive row with the
       copy it came from, and a unit drops its queued write-back once a later
       broadcast of the same set reaches it.
     - ``test-top_regs`` (flags, restore, write-back skipping, copy flag of
       every row), ``test-eq_lms`` and ``test-det_adapt`` (live values kept,
       programmed copy reloaded, superseded write-back dropped) and
       ``test-rt_adapt_rules`` (back-to-back gates on one set with restore
       and with a software write in mid-gate).
   * - R6
     - Correcting phase at the first estimate and loading the integrator at
       the second leaves 26% timing error at bit 96 at ratio 1.02.
     - high
     - One combined phase and frequency correction after the second
       preamble estimate, stepped in the delay direction, with a short
       estimator path and a tracking detector of at most 8 cycles.
     - ``make itr-acq-model``, ``test-itr_acq``, ``test-itr_sector``.
   * - R7
     - A pool capped at SLOTS budgets funds about eleven global iterations
       for one sector, but in-order commit leaves time for about four before
       the slots wrap, so a run of hard sectors force-ends the head.
     - high
     - A per-record deadline, a global iteration only when it can end before
       it, and a pool cap of SLOTS − ENGINES − 2 budgets by default.
     - ``test-sched_directed`` (deadline expiry while decoding and while
       waiting), ``test-sched_random`` (global iterations held back by the
       pool, the deadline and the limit, each alone), ``test-rt_throughput``
       (48 back-to-back sectors, no force-end) and ``test-rt_deadline`` (a
       run of hard sectors at 18 dB with the controller reading, sectors
       ended at their deadlines and no force-end).
   * - R8
     - The encoder must find each arriving column's blocks in a layer-ordered
       list, which is a RAM search, or wait for all data.
     - high
     - Software loads a second, column-ordered list for the encoder. The
       loader checks counts and an order-independent checksum against the
       decoder's list.
     - ``test-top_loader`` (a mismatched list marks the code invalid),
       ``test-write_basic`` (encoder against the model for both codes, parity
       checked as H times the codeword).
   * - R9
     - The last data beat may arrive 12 cycles before the first parity bit,
       too late for the parity.
     - high
     - The encoder intake runs at least 40 cycles ahead of the media and
       decides underrun there, zeroing data for both encoder and media.
     - ``test-write_basic`` (every beat at its latest legal cycle) and
       ``test-write_errors`` (underruns at several points).
   * - R10
     - Engine capacity was computed at 7.78 bits per cycle instead of 7.867.
     - medium
     - The budget table uses 7.867 bits per cycle, and the per-sector credit
       is derived from the zone's sector cycles at +0.3%.
     - ``test-rt_throughput`` (48 sectors at ratio 1.02 with +0.3%, budget
       9,902 cycles per sector from the zone's sector time).
   * - R11
     - A recovery job with six global iterations holds an engine for about
       eight sector times during back-to-back reads.
     - high
     - A running recovery job is aborted and requeued whenever a normal
       sector is ready and no engine is free.
     - ``test-sched_directed`` (a job yields its engine to a ready sector and
       runs again), ``test-sched_random``, the job ownership in
       ``make formal``, and ``test-rec_b2b`` (recovery commanded during
       back-to-back reads, no force-end, the result delivered once).
   * - S1
     - After a late write word, the intake shifts every later word and every
       later sector by one word, with good parity, CRC and status. An
       ignored or refused write gate leaves its packet in the stream for the
       next gate.
     - high
     - Every write gate consumes exactly one packet through TLAST. A late
       word is replaced by zeros and discarded when it arrives. The packet of
       an ignored or refused gate is discarded whole.
     - ``test-write_errors`` (underrun, ignored gate, short and long
       packets).
   * - S2
     - The CRC covered the read tag, so a sector read under a new request tag
       always failed.
     - high
     - The CRC covers the 4,096 data bytes only.
     - ``test-write_basic`` (one payload written under two tags gives the
       same sector).
   * - S3
     - A code load while a write or a decode was in progress mixed two codes
       in one sector with a good status.
     - high
     - A load is refused while a write gate, an engine or any slot is busy.
       An accepted load clears the valid flag at once, and a commit sets it
       only when every check passes.
     - ``test-top_loader`` and ``test-write_errors`` (a load during a write
       is refused and the sector is written correctly).
   * - S4
     - A sector's parameter area was written when its end left the line
       detector, after the equalizer had switched to the next sector's set.
     - high
     - Each unit copies its fields to holding registers when the sector's
       last bit passes it, and the parameter area is written from those
       copies.
     - ``test-rt_zone_write`` and ``test-rt_adapt_switch``. Seed and limits
       come from each record's own broadcast, the detector fields from the
       detector adaptation's capture at the sector's stop beat, and the taps
       and target from the equalizer's capture at the gate's close, so the
       read gate must close before the sector's stop beat leaves the line
       detector (an assertion checks it).
   * - S5
     - The acquisition latency omitted the interpolator's pipeline, so the
       second correction landed after bit 96 at ratio 1.02 and the first
       step disturbed the second estimate at ratio 2.4.
     - high
     - The estimator reads the samples 34 cycles ahead of the interpolator,
       the first step is gone, and one combined correction from a line fit
       over six windows (bits 0 to 95) is issued 21 cycles after the last
       window.
     - ``make itr-acq-review`` (the reviewed scheme misses), ``make
       itr-acq-model``, ``make itr-acq-rtl``, ``test-itr_acq``,
       ``test-itr_model_erased``, ``test-itr_acq_tail``. Judged per gate the
       target is still missed at 1.02 with −0.3% in the model and at 2.4
       with +0.3% in RTL without erasure flags (Timing recovery, "Known
       limitations").
