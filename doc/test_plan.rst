Test plan
=========

Each line below is a behaviour that a test must show. The make target names
the test that shows it, and an empty cell means that the test does not
exist yet. Units that are not built have their cases listed so that the test
is written with the unit.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Case
     - Make target
     - Source
   * - APB access rules, every register and gap, PSLVERR
     - ``test-top_regs``
     - interface
   * - Every register's reset value and access type, gaps and unmapped
       regions, checked from the documents without the RTL or the header
     - ``test-top_regmap``
     - interface
   * - ``VERSION`` reads release 1.0 and refuses writes
     - ``test-top_regs``
     - interface
   * - List and ``CODE_SHAPE`` writes refused while the loader checks run
     - ``test-top_loader``
     - interface
   * - Reset in mid-access and an access in the first cycle after reset
     - ``test-top_regs``
     - requirements
   * - Gate rules: overlap, 64-cycle spacing, refusal, first cycle after reset
     - ``test-top_gates``, ``test-top_gate_servo``
     - interface
   * - Loader accepts both target codes and rejects each failing check,
       a layer of 65 or more blocks included
     - ``test-top_loader``, ``test-model_w``
     - R8
   * - Written sector equals the model bit for bit, parity H · c = 0
     - ``test-write_basic``, ``test-write_random``
     - interface
   * - Last data beat at its latest legal cycle
     - ``test-write_basic``
     - R9
   * - Underruns, short and long packets, ignored and refused gates
     - ``test-write_errors``
     - S1
   * - CRC independent of the tag
     - ``test-write_basic``
     - S2
   * - Code load refused while a write or a sector is in flight
     - ``test-top_loader``, ``test-write_errors``
     - S3
   * - Timing recovery against the bit-exact model, ratios 1.02 to 2.4 at ±0.3%
     - ``test-itr_model``, ``test-itr_model_tdmr``
     - timing recovery
   * - Acquisition under 4% after 96 bits, whole sector at 1.02 with +0.3%
     - ``test-itr_acq``, ``test-itr_sector``, ``make itr-acq-model``,
       ``make itr-acq-rtl`` (both miss the target, listed in README),
       ``test-itr_acq_tail`` (the RTL gate that misses, a known failure)
     - R6, S5
   * - Acquisition with erased preamble windows, and gates that stop at the
       edges of the frequency load and the step, against the model
     - ``test-itr_model_erased``, ``test-itr_model_edge``
     - timing recovery
   * - Gate markers that share one beat at ratios of 2.0 and above, against
       the model
     - ``test-itr_model_shared``
     - timing recovery
   * - Acquisition with the first 32 samples of a gate erased
     - ``test-itr_erase_head``
     - erasure detection
   * - Elastic buffer never overflows or underflows
     - ``make formal`` (``elastic``)
     - requirements
   * - Conditioning, equalizer and framing against the model
     - ``test-front_cond``, ``test-front_chain``
     - front end
   * - False sync mark before and inside the window
     - ``test-front_chain``, ``test-rt_false_sync``
     - R4
   * - Preamble qualification with breaks below, at and above the tolerance,
       on the window edges, across a zone switch between back-to-back gates,
       and the zero fields against a run of 32 bits
     - ``test-frame_qual``
     - framing
   * - Framing of gates whose start and stop markers share a beat, and of a
       start beat with ``prior_stop`` that ends a hunting gate, a gate with
       codeword beats out and a gate between its match and its first
       codeword beat
     - ``test-frame_short``
     - framing
   * - A sync candidate kept against later matches with as many or more
       mismatches and replaced by one with fewer, in the next input beat and
       later, for SM1 and SM2, and a better match on and past the end of the
       tentative span
     - ``test-frame_replace``
     - framing
   * - Detector against the model at full rate and with valid gaps
     - ``test-det_model``
     - detector
   * - Detector on equalized samples from the channel generator, at full
       rate, with valid gaps, random a priori and erased bursts
     - ``test-det_chain``
     - detector
   * - LDPC against the model for both codes, stalls, bypass, early stop,
       iteration limit, abort in mid-layer, dispatch after abort-done
     - ``test-ldpc_codes``, ``test-ldpc_small``, ``test-ldpc_engine``
     - R2
   * - Engine global iterations, dispatch from samples and erasure modes
       against the engine model, and an abort in every engine phase followed
       by a dispatch in the cycle of abort-done
     - ``test-engine_global``, ``test-engine_global_tdmr``
     - R2
   * - Round trip through a global iteration with the parameter area of the
       read path
     - ``test-rt_global``
     - R3
   * - No layer reads a column before the previous layer writes it
     - ``make formal`` (``ldpc_hazard``, k-induction of length 8 at Z = 4)
     - requirements
   * - The decoder stops only on a zero syndrome and shortened bits stay
       positive
     - ``make formal-long`` (``ldpc_stop``, bounded at depth 32)
     - LDPC decoder
   * - Every synced sector committed once and in order, no slot reused early
     - ``make formal`` (``sched_e1``, ``sched_e2``, ``sched_e3``),
       ``test-sched_random``
     - R1
   * - Scheduler against the C back-end model: dispatch cycles, deadlines,
       pool values, force-ends and commit order of two model runs
     - ``test-sched_replay``, ``test-sched_replay_held``
     - R1, R7
   * - Scheduler against the C back-end model: deadline aborts in the load,
       LDPC, detector and write-back phases, each abort's cycle and its
       abort-done
     - ``test-sched_replay_abort``
     - R7
   * - Scheduler against the C back-end model: the grant at every global
       iteration decision, grants and refusals by the pool, the deadline and
       the limit alone
     - ``test-sched_replay_global``
     - R7
   * - Scheduler against the C back-end model: recovery jobs dispatched when
       no normal sector waits, aborted and dispatched again when one is ready
       and no engine is free, granted global iterations, results and releases
     - ``test-sched_replay_rjob``
     - R11
   * - Completion and force-end in one cycle, deadline expiry, ring full
     - ``test-sched_directed``
     - R2, R7
   * - Two engines finishing out of order and in one cycle, a sync mark that
       meets a buffer freed by commit or truncation, the global iteration
       grant by pool, deadline and limit
     - ``test-sched_directed``, ``test-sched_random``, ``test-sched_odd``
     - R1, R7
   * - Recovery jobs on idle engines, aborted and run again for a ready
       sector, releases that meet a running job
     - ``test-sched_directed``, ``test-sched_random``, ``make formal``
       (``sched_e1``, ``sched_e2``, ``sched_e3``)
     - R11
   * - Recovery slots, registers, every command outcome, area rewrite and
       results, with a reset in mid-traffic, and a result that finishes
       while the other slot's result is started
     - ``test-recovery``, ``test-recovery_offer``
     - R11, unit only
   * - Recovery at the top: a sector failed at the line and re-decoded, command
       outcomes, release and re-command, a job during back-to-back reads, reset
       in mid-job
     - ``test-rec_redecode``, ``test-rec_b2b``, ``test-rec_reset``
     - R11
   * - Credit pool cap and read-back registers
     - ``test-top_credit``
     - interface
   * - Commit cycle timing without backpressure, with the next job offered
       while a job streams and held until taken
     - ``test-commit_timing``
     - throughput model
   * - Write-read round trip for both codes
     - ``test-rt_write_read``, ``test-rt_offset``, ``test-rt_noisy``,
       ``test-rt_ratio_bands``
     - round trip
   * - No sync, truncated gate, backpressure, back-to-back gates with a zone
       switch, reset in mid-traffic
     - ``test-rt_nosync``, ``test-rt_trunc``, ``test-rt_backpressure``,
       ``test-rt_b2b``, ``test-rt_reset``, ``test-rt_nosync_held``
     - round trip
   * - One-cycle read gates at 2.0 and 2.4 whose start and stop share a
       beat, and gate pairs one or two low cycles apart whose stop and start
       share a beat, in both builds
     - ``test-rt_gate_short_sector``, ``test-rt_gate_short_gap``,
       ``test-rt_tdmr_gate_short_sector``, ``test-rt_tdmr_gate_short_gap``
     - interface
   * - Read runs compared with the C model sector by sector (written by the
       write path model, not through the RTL write path)
     - ``test-rt_throughput``, ``test-rt_zone_write``, ``test-rt_deadline``,
       ``test-rt_held``, ``test-rt_global_limit``, ``test-rt_held_full``
     - round trip
   * - Round trip through the RTL write path compared with the C model
       sector by sector, every written cycle and every status beat
     - ``test-rt_write_model``
     - round trip
   * - Status beat of every single-gate round trip equal to the read chain
       model (status, iterations, corrected bits)
     - ``test-rt_write_read``, ``test-rt_noisy``, ``test-rt_offset``,
       ``test-rt_nosync``, ``test-rt_trunc``, ``test-rt_false_sync``,
       ``test-rt_backpressure``, ``test-rt_reset``, ``test-rt_global``,
       ``test-rt_dropout``, ``test-rt_write_model``
     - slot store, read path timing
   * - Read stream held off for nine sector times during back-to-back reads
     - ``test-rt_held``
     - R1
   * - A sync mark with every slot busy at the top level
     - ``test-rt_held``, ``test-rt_held_full`` (both recovery slots taken)
     - requirements
   * - Zone write after each gate with both engines busy, compared sector by
       sector
     - ``test-rt_zone_write``
     - R3
   * - Back-to-back gates on one set with restore and a software write in
       mid-gate, adapted rows written back after a single gate
     - ``test-rt_adapt_rules``
     - R5
   * - Equalizer adaptation compared with the bit-exact model: every beat,
       capture, write-back row and energy report, keep-live, restore, freeze,
       limits, adaptation off, SR and TDMR
     - ``test-eq_model``, ``test-eq_model_tdmr``
     - equalizer
   * - Detector adaptation compared with the bit-exact model: every capture
       and write-back row, keep-live, restore, freeze, erasures, adaptation
       off
     - ``test-det_adapt_model``, ``test-det_adapt_model_seed7``
     - detector adaptation
   * - Detector weight and offset adaptation compared with the bit-exact
       model, every sector adapting its weights
     - ``test-det_adapt_model_weights``, ``test-det_adapt``
     - detector adaptation
   * - Equalizer error energy after convergence within the misadjustment bound
       of the least-squares minimum, target frozen and adapting, on the
       model at the steps of the unit tests and the round-trip cases
     - ``test-eq_lms_energy``, ``test-eq_lms_joint_energy``
     - equalizer
   * - Predictor jitter within the LMS steady-state bound on the model, at
       the steps of the unit tests and the round-trip cases
     - ``test-det_adapt_jitter``
     - detector adaptation
   * - Adaptation convergence at the top level from mistuned taps and target
       and from flat predictors, compared with the model sector by sector
     - ``test-rt_adapt_converge``
     - adaptation
   * - Zone switch between back-to-back gates with adaptation on
     - ``test-rt_adapt_switch``
     - requirements
   * - A sector that needs a global iteration after the next sector switched
       the equalizer to another set keeps its own taps
     - ``test-rt_adapt_global``
     - S4
   * - 48 back-to-back sectors at the design SNR with two engines
     - ``test-rt_throughput``
     - R7, R10, throughput target
   * - Hard sectors at low SNR with the controller reading: deadlines, no
       force-end
     - ``test-rt_deadline``
     - R7
   * - Recovery commanded during back-to-back reads, no force-end
     - ``test-rec_b2b``
     - R11
   * - Recovery results equal to the model's re-decode (status, iterations,
       data), and the records starved at the line
     - ``test-rec_redecode``, ``test-rec_b2b``, ``test-rec_reset``
     - R11
   * - Two recovery results that meet on a throttled read stream: one
       record per job with its own tag and payload, each slot in ``RESULT``
       until its own status beat and ``HELD`` after it, on both builds
     - ``test-rec_result_order``, ``test-rec_tdmr_result_order``
     - R11
   * - Recovery jobs in the back-end model: command outcomes, request cycles,
       abort and requeue, results after the reads
     - ``test-model_rec``
     - R11
   * - An asperity spanning two sectors
     - ``test-rt_asperity``
     - requirements
   * - Servo track and sector numbers at the ends of their ranges, time
       stamp at the mark
     - ``test-servo_tracks``
     - servo
   * - Servo PES and QPES within 0.03 of the generator's true offset across
       the track, random backpressure
     - ``test-servo_offsets``
     - servo
   * - A spike on the middle boundary of a Manchester bit that defeats a
       slicer, first, last and inner bits, corrected by the Viterbi detector
     - ``test-servo_viterbi``
     - servo
   * - No servo mark, and a servo gate that falls inside the bursts: no
       frame, counted
     - ``test-servo_missed``
     - servo
   * - Servo stream held while frames arrive: frames dropped whole and
       counted, the demodulator keeps decoding
     - ``test-servo_full``
     - servo
   * - Servo marks with flipped transitions up to and past ``SAM_TOL``,
       acquisition window moved by ``ACQ_DELAY``
     - ``test-servo_mark``
     - servo
   * - Servo cell rate 0.15% fast at 22 dB
     - ``test-servo_drift``
     - servo
   * - Reset inside a servo frame, and a servo gate in the first cycle after
       reset
     - ``test-servo_reset``, ``test-servo_reset_edge``
     - requirements
   * - Servo gate between back-to-back read gates at the top level, the
       frame compared with the model word for word, also at an offset with
       negative PES and positive QPES
     - ``test-rt_servo``, ``test-rt_servo_offset``
     - servo
   * - Every servo stream word, first-word cycle, drop, miss and truncation
       count compared with the bit-exact model, including weak signal, gates
       ending at the mark and at the frame end
     - ``test-servo_model_tracks`` and the other ``servo_model_*`` targets
     - servo
   * - A drop-out inside the codeword, flagged bits against the placement
     - ``test-rt_dropout``
     - erasure detection
   * - Erasure flags, extensions and loop hold against the placement
     - ``test-cond_erase``
     - erasure detection
   * - Erasure flags and conditioned words with both detectors on and both
       loops running, compared with the model word by word
     - ``test-front_cond_erase``
     - erasure detection
   * - Erased-bit count of each sector and the erasure FIFO (level, overflow,
       pop order, reset) against the model
     - ``test-rt_erase_stat``, ``test-top_regs``
     - erasure detection
   * - Accuracy over the whole chain, bit-exact against double precision,
       2,000 sectors per point, both codes
     - ``make accuracy`` (outside CI, result in README)
     - accuracy target
   * - Two-reader round trip for both codes, data and status beats equal to
       the two-reader model
     - ``test-rt_tdmr_write_read``
     - round trip, TDMR
   * - Zone switch between back-to-back gates in TDMR
     - ``test-rt_tdmr_switch``
     - requirements
   * - Reset in mid-sector in TDMR, then a clean read
     - ``test-rt_tdmr_reset``
     - requirements
   * - Combined readers decode a sector that reader 0 alone fails on, in RTL
       and in the model, the case chosen on the model by a written search
     - ``test-rt_tdmr_combine``, ``make tdmr-gain-search``
     - TDMR
   * - The first combining case, kept as a comparison with the model after
       the model stopped decoding it with both readers
     - ``test-rt_tdmr_gain``
     - TDMR
   * - TDMR with the erasure detectors on, events on one reader, the other
       and both, erased-bit counts and ``ERASE_STAT`` against the model
     - ``test-rt_tdmr_erase``
     - TDMR
   * - TDMR with equalizer LMS on both inputs and detector adaptation,
       back-to-back sectors against the model
     - ``test-rt_tdmr_adapt``
     - TDMR
   * - A servo gate between two TDMR read gates, the frame from reader 0
     - ``test-rt_tdmr_servo``
     - TDMR, servo
   * - TDMR back-end run on two engines with global iterations, sector by
       sector against the model, a sector rescued by a global iteration
     - ``test-rt_tdmr_back_global``
     - TDMR, global iterations
   * - TDMR recovery re-decodes from both readers' kept samples and from
       each reader alone
     - ``test-rt_tdmr_rec_redecode``
     - TDMR, recovery
   * - Detector weight and offset adaptation at the top level, working rows
       and records against the model
     - ``test-rt_weight_adapt``
     - detector adaptation
   * - Corrected bits of every recovery result against the model, zero for a
       result without data
     - ``test-rec_redecode``, ``test-rec_b2b``, ``test-rec_reset``
     - recovery
   * - Read gate that falls after its sector's line end, with the capture
       request before, at and after the close
     - ``test-rt_eq_late_close``, ``test-rt_eq_late_close_edge``
     - equalizer
   * - Equalizer capture request before, at and after a gate's close, or
       naming another record
     - ``test-eq_model_request``, ``test-eq_model_request_tdmr``
     - equalizer
   * - Equalizer gate whose start marker is on the first beat after reset
     - ``test-eq_model_first_beat``
     - equalizer
   * - Equalizer gate whose start beat carries its stop marker, after a
       closed gate on the same set and while a gate on another set is open
     - ``test-eq_one_beat_gate``, ``test-eq_energy``, ``test-eq_model_one_beat``
     - equalizer
   * - An APB access phase that begins in the cycle reset rises takes two
       wait states
     - ``test-top_regs``
     - interface
   * - Top-level functional coverage: gate kinds, overlaps and set switches,
       both codes, ratio bands and offsets, sync outcomes, global iterations,
       grants and refusals, force-ends, recovery commands and errors,
       backpressure, servo fields and erasures of each reader, every bin
       printed with its count (the bins not hit are listed in Testbenches,
       "Functional coverage", with the test each needs)
     - ``make coverage`` or ``make coverage-func`` (outside CI, 78 of 96
       bins over the 37 older ``sr`` top-level tests, and 11 of the 18 they
       missed hit by ``test-rt_ratio_bands``, ``test-rt_nosync_held``,
       ``test-rt_servo_offset``, ``test-top_gate_servo``,
       ``test-rt_global_limit`` and ``test-rt_held_full``)
     - requirements
   * - Line coverage of at least 90% in every unit under ``rtl/``, with
       branch and toggle figures beside it and every waived line listed with
       its reason
     - ``make coverage`` (outside CI)
     - requirements
   * - Sync found on SM2 at the top level (``cg_mark``, not hit), and a late
       preamble qualification (``cg_qual``, hit)
     - ``make coverage``
     - framing
   * - A force-end with both recovery slots held, at the top level
     - ``test-rt_held_full``
     - requirements
   * - A sector ended at its own sync mark, at the top level
     -
     - requirements
   * - A status-only record under read-stream backpressure
     - ``test-rt_nosync_held``
     - interface
   * - Loader check 8 with two encoder blocks of one column trading shifts
     - ``test-top_loader``, ``test-model_w``
     - R8
