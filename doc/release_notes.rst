Release notes
=============

These notes give the state of the design as it stands. The ``VERSION``
register at offset 0x0C of the control block reads 0x0001_0000, major 1 in
bits 31:16 and minor 0 in bits 15:0. Release 1.0 is not declared yet, because
the layouts, the synthesis runs and the timing fix listed under "Open items"
remain. The register map, the register specification and the interface
description were compared with the RTL field by field for this version, and
``make test-top_regmap`` checks every register against the documents.

Requirements
------------

The table gives each of the customer's requirements in their order with its
state: met (with the figure and its make target), missed (with the best
figure), built (present and tested, with no figure of its own), or not built.
Each figure names the make target that measured it, and the README repeats
the main ones.

.. list-table::
   :header-rows: 1

   * - Requirement
     - State
     - Figure or evidence
     - Make target
   * - Channel rates 1.2 to 2.8 Gb/s and 4 KiB sectors under a
       run-time-loaded QC-LDPC code of rate 0.84 to 0.89
     - Built
     - Write-read round trips of both codes equal the written data and the
       model
     - ``make test-rt_write_read``, ``test-rt_offset``, ``test-rt_noisy``,
       ``test-rt_write_model``, ``test-top_loader``
   * - 16-state data-dependent noise-predictive detection with soft outputs,
       up to four engines feeding one in-order sector stream
     - Built. Four engines in a global iteration at once is not shown at
       the design SNR
     - Four engines and 16 slots at 19 dB deliver every sector the model
       decodes, in order, but the model never has four engines busy at once
       there (known failure ``test-rt_range_wide``). At 18 dB with a global
       limit of 3 all four run at once, as in the model
     - ``make test-rt_range_wide``, ``make range-wide-search``,
       ``make test-rt_range_global`` (outside CI)
   * - ADC input of eight 6-bit samples per cycle at 2.88 GS/s
     - Built
     - Port ``i_adc_data`` (Interface, Ports)
     - Round trips above
   * - Controller interfaces: 64-bit read and write AXI4-Stream with tags
       and status, gates with a set select, APB4, 32-bit servo AXI4-Stream
     - Built
     - Ports in the interface description
     - ``make test-top_regs``, ``test-top_gates``, round trips,
       ``test-rt_servo``
   * - Preamp, writer driver and ADC as testbench models
     - Built (testbench side)
     - No figure
     -
   * - Two variants, SR and TDMR
     - Built. In the TDMR build the acquisition target and 360 MHz in timing
       recovery are missed
     - Combined readers decode a sector in 3 iterations that reader 0 alone
       fails after 20, as in the model. Two-reader timing recovery misses
       360 MHz by 148.7 ps on 26 endpoints, and two-reader acquisition
       misses 4% at every point (see the acquisition rows)
     - ``make test-rt_tdmr_combine``, ``make synth-itr_tdmr``,
       ``make itr-acq-rtl-tdmr``
   * - Registers: APB4, 16 shadowed zone sets switched at gate edges,
       per-sector statistics
     - Built
     - No figure (see "Units and their tests")
     - ``make test-top_regs``, ``test-top_gates``, ``test-top_loader``,
       ``test-top_credit``, ``test-rt_erase_stat``, gate proof
   * - Conditioning: baseline restore, MR asymmetry, AGC, thermal-asperity
       and drop-out erasure flags
     - Built
     - No figure
     - ``make test-front_cond``, ``test-front_cond_erase``,
       ``test-cond_erase``, ``test-rt_dropout``, ``test-rt_asperity``
   * - Interpolated timing recovery, 1.02 to 2.4 samples per bit, 3 to 8 baud
       samples per cycle, elastic buffer, zero-phase start, DD phase detector,
       second-order loop
     - Built, with the weighted two-reader stream. The acquisition target
       is missed with one and with two readers
     - No figure of its own beyond the acquisition rows
     - ``make test-itr_acq``, ``test-itr_sector``, ``test-itr_model``,
       ``test-itr_model_weights``
   * - Equalizer: 16-tap FIR on eight phases, two inputs per tap in TDMR, LMS
       of FIR and monic 3-tap target, freeze and restore per gate
     - Built. Two LMS tests are known failures
     - ``test-eq_lms_joint`` and ``test-eq_lms_tdmr`` fail (see "Known
       failing tests")
     - ``make test-eq_model``, ``test-eq_lms``, ``test-rt_adapt_switch``
   * - Framing: preamble qualification, sync mark with error tolerance,
       second sync mark, pad
     - Built
     - No figure
     - ``make test-front_chain``, ``test-frame_sm2``, ``test-frame_qual``,
       ``test-frame_replace``, ``test-rt_false_sync``
   * - Soft detector: max-log-MAP, 32 noise conditions, adaptive 3-tap
       predictors and biases, eight overlapping sub-detectors, a line
       instance and one per engine
     - Built
     - Detector synthesis +921.2 ps, 1,623,227 cells, with its lanes and
       sub-detectors as boundary models (+411.7 ps in an earlier run that
       linked the lanes' netlists)
     - ``make synth-det``, ``make test-det_model``
   * - LDPC engines: layered normalized min-sum, 256-wide circulants, one per
       cycle, base matrix up to 24 x 152 loaded over APB, hazard bypass,
       early stop
     - Built
     - 478 (23 x 152) and 558 (17 x 152) cycles per iteration. Every
       decoder RAM port is driven from registers per lane group, and the
       largest net drives 12 macro pins. Decoder synthesis +1,335.5 ps, 0 of
       45,115 endpoints failing
     - ``make test-ldpc_codes``, ``make test-ldpc_z8``, ``make synth-ldpc``
   * - Sector scheduler: 8 slots (4 to 16), global-iteration dispatch,
       borrowed budgets, in-order commit after CRC
     - Built
     - Hard sectors at 18 dB: no force-end, 26 of 32 ended at their deadline
       as the model decides
     - ``make test-rt_deadline``
   * - Recovery: two slots re-decoding kept samples on command with altered
       settings
     - Built
     - No figure
     - ``make test-recovery``, ``test-rec_redecode``, ``test-rec_b2b``,
       ``test-rec_reset``
   * - Servo demodulator: SAM, Gray track number by a small Viterbi, sector
       number, time-stamped PES from burst DFTs
     - Built
     - Worst position error 0.0115 at 22 dB
     - ``make test-servo_drift``, ``test-servo_offsets`` and the other
       ``test-servo_*`` targets
   * - Write path: systematic encoding for dual-diagonal codes, scrambling,
       preamble and sync insertion, precompensation codes
     - Built
     - No figure of its own beyond the round trips
     - ``make test-write_basic``, ``test-write_errors``,
       ``test-write_random``, ``test-write_drop``, ``test-rt_write_model``
   * - Sector time budget: one detector pass plus 600 to 800 cycles per LDPC
       iteration for a global iteration, slots borrowing across sectors
     - Met
     - 478 and 558 cycles per LDPC iteration, and the throughput target below
     - ``make test-ldpc_codes``, ``make test-rt_throughput``
   * - The media never stalls: a sync mark with no free slot force-ends the
       oldest sector, which commits as failed in its place
     - Met
     - 3 force-ends, 2 refused gates and 2 buffers passed to recovery, equal
       to the model
     - ``make test-rt_range_forced`` (outside CI)
   * - Scheduler follows the task-level reorder scheme (in-order issue,
       tagged out-of-order completion, in-order commit)
     - Built
     - Ordering proofs below
     - ``make formal``
   * - Open reference flow on ASAP7 at 360 MHz, one clock, eight ADC samples
       per cycle
     - Missed for two-reader timing recovery. Met for every other part
       timed. The channel total is not measured on the present RTL
     - Two-reader timing recovery −148.7 ps on 26 endpoints, 182,908 cells.
       Worst part that meets +116.2 ps (single-reader timing recovery, 108,882
       cells, present RTL). Decoder +1,335.5 ps on the present RTL. Engine
       +978.9 ps, detector +921.2 ps, slot store +970.5 ps on the RTL before
       the decoder's port registers and the weighted stream. The channel step
       of that run had not finished
     - ``make synth-itr_tdmr``, ``make synth-itr``, ``make synth-ldpc``,
       ``make synth-engine``, ``make synth-det``, ``make synth-slot``,
       ``make synth-channel``
   * - Target, accuracy: bit-exact within 0.25 dB of double precision at SFR
       1e-2, 2,000 sectors per point, two codes
     - Met
     - −0.240 dB (23 x 152) and +0.121 dB (17 x 152), bit-exact minus
       double precision, with the recommended tracking and acquisition
       gains in both chains. Both lie within the sampling noise of the limit
     - ``make accuracy`` (outside CI)
   * - Target, throughput: fastest zone, two engines, 48 back-to-back sectors
       at the design SNR, every sector the model decodes delivered in order,
       no overrun
     - Met
     - 38 of the 38 sectors the model decodes delivered ``OK`` in order, 33
       global iterations as in the model, no force-end, no status or field
       mismatch
     - ``make test-rt_throughput``
   * - Target, acquisition: rms timing error under 4% after 96 preamble bits
       at ±0.3%, ratios 1.02 to 2.4
     - Missed with one reader
     - Worst gate 4.23% in the double-precision model and 4.83% in RTL
       (2.4, +0.3%), 1 of 448 gates and 1 of 14 points each. The bit-exact
       model gives the same 4.83%. With the testbench's erasure flags the
       RTL gives 4.69% (1.02, −0.3%, 1 gate). On the second seed set the RTL
       gives 4.51% (1 gate) and the model 3.70%. The frequency re-estimate was
       rejected by its rule and not built
     - ``make itr-acq-model``, ``make itr-acq-rtl ITR_RTL_FLAGS=+clean``,
       ``make itr-acq-rtl``, ``make itrx-acq-sr``,
       ``make itr-acq-reest-search``
   * - Target, acquisition, two readers (TDMR build), on the two-reader
       acquisition channel
     - Missed
     - Combined stream in RTL, 448 gates per row: sector row 198 gates at or
       above 4% (worst 29.94%, 10 slipped), data row 71 gates (worst
       31.69%, 1 slipped), every one of the 14 points of both rows missed.
       The bit-exact model gives the same figures. The design without the
       weights gives 271 and 148 gates
     - ``make itr-acq-rtl-tdmr``, ``make itrx-acq-tdmr-rows``
   * - C transaction-level model, bit-exact fixed point and double
       precision, and a NumPy channel generator
     - Built
     - Decoder alone 0.047 dB from double precision for both codes
     - ``make model-ldpc-gap``
   * - Proof: every synced sector committed exactly once and in order
     - Met
     - ``sched_e1``, ``sched_e2``, ``sched_e3`` unbounded, k-induction of
       length 6
     - ``make formal``
   * - Proof: no slot reused before commit or release
     - Met
     - ``sched_e1``, ``sched_e2``, ``sched_e3`` unbounded, k-induction of
       length 6
     - ``make formal``
   * - Proof: the elastic buffer neither overflows nor underflows
     - Met
     - ``elastic`` unbounded, abc pdr
     - ``make formal``
   * - Proof: no LDPC layer reads a column sum before the previous layer
       writes it
     - Met
     - ``ldpc_hazard`` unbounded, k-induction of length 8 on Bitwuzla
     - ``make formal``
   * - Directed SystemVerilog tests compare RTL with the model sector by
       sector
     - Met
     - Round trips equal to the model
     - ``make test-rt_write_read``, ``test-rt_offset``, ``test-rt_noisy``,
       ``test-rt_write_model``
   * - Corner case: ratio 1.02 with positive offset, elastic buffer nearly
       full for a whole sector
     - Met
     - 2.27% over bits 96 to 1,119
     - ``make test-itr_sector``
   * - Corner case: a false sync mark inside the preamble
     - Built
     - Test plan row "False sync mark before and inside the window"
     - ``make test-front_chain``, ``test-rt_false_sync``
   * - Corner case: an asperity spanning two sectors
     - Built
     - Test plan row "An asperity spanning two sectors"
     - ``make test-rt_asperity``
   * - Corner case: a zone switch between back-to-back gates
     - Built
     - Test plan row "Zone switch between back-to-back gates with adaptation
       on"
     - ``make test-rt_adapt_switch``, ``test-rt_tdmr_switch``
   * - Corner case: a sync mark with every slot busy
     - Met
     - 3 force-ends, 2 refused gates and 2 buffers passed to recovery, equal
       to the model
     - ``make test-rt_range_forced`` (outside CI), ``make test-rt_held``
   * - Later work: track-level outer parity, three-reader combining,
       precompensation calibration, noise-state-aware LLR scaling, power
       gating of idle engines
     - Not built
     - Outside this version
     -
   * - House style, hand-written RTL formatted with Verible
     - Built
     - Verible formatting is checked by lint on every unit
     - ``make lint``
   * - Test inputs written here in ``tests/cases/``, files from elsewhere in
       ``tests/fixtures/``
     - Built
     - No figure
     -
   * - Reset: the specification states what reset does, and each reset is
       tested alone, in mid-traffic, and with an access in the first cycle
       after it
     - Built
     - One clock domain, so one reset (Interface, Reset)
     - ``make test-top_regs``, ``test-rt_reset``, ``test-rec_reset``,
       ``test-rt_tdmr_reset``
   * - Design review kept as a table
     - Built
     - Design review
     -
   * - CI: lint, test and elab, aimed at ten minutes, then at half an hour
       with coverage, formal and mutants
     - Built. The time is missed
     - A clean ``.ci/run`` on 2 cores of an earlier tree passed in 2 h 02
       min 51 s, over the 120-minute limit of a CI run, and the present tree
       has not run on 2 cores. On 8 cores it took 22 min (see "Continuous
       integration")
     - ``make ci``
   * - CI: coverage, 90% of lines and branches, every exclusion with a
       reason, and the test plan's cover points
     - Met for lines and branches. 7 cover points listed
     - Every unit at 90% or more after the written waivers. 89 of 96 bins
       hit over two runs, the other 7 listed
     - ``make coverage``, ``make coverage-func`` (outside CI)
   * - CI: formal, SymbiYosys at small sizes, each property also a
       concurrent assertion
     - Met
     - 11 proofs in CI, every one unbounded except the cover run
       ``ldpc_hazard_cover`` (depth 24), and the nine mutant proofs. The
       bounded stop-rule proof ``ldpc_stop`` passes to depth 32 outside CI
       (1,272 s of processor time)
     - ``make formal``, ``make formal-long`` (outside CI)
   * - CI: mutants, 30 one-line faults, at most two waived
     - Met
     - 50 rows (30 of the first draw and 20 of a second), 41 killed and 9
       proved equivalent by eqy or a miter, none waived
     - ``make mutants``
   * - Release: make pnr on every block, every net routed, no DRC, no
       negative setup or hold slack at both corners, both delays on every
       port
     - Missed. 13 targets pass, 9 were not run on the present
       flow and 18 modules have no layout target
     - The targets that pass used the present flow and the 62 ps minimum
       input delay (Synthesis, "Layout"): ``servo``, ``frame``, ``commit``,
       ``det_llr``, ``read_area``,
       ``recovery``, ``itr_track``, ``det_fwd``, ``det_bwd``, ``itr_nco``,
       ``itr_elastic``, ``det_sched`` and ``gates``. Not run on it: ``wpath``,
       ``det_adapt_weight``, ``ldpc_small``, ``regs``, ``engine_update``,
       ``eq_fir4``, ``cond``, ``sched`` and ``det_feed``. The modules without
       a target are listed under "Open items"
     - ``make pnr`` (outside CI)
   * - Release: synthesized netlist passes one top-level test and leaves
       reset from X with every control output known
     - Met for three units, on the RTL before the decoder's port registers
       and the weighted stream
     - Servo, write path and commit netlists leave reset with every control
       output known, and the servo netlist passes 9 of 9 servo tests
     - ``make gate-x-servo``, ``make gate-x-wpath``, ``make gate-x-commit``,
       ``make gate-servo``, ``make gate-wpath``, ``make gate-top`` (outside
       CI)
   * - Release: full-size design synthesized and timed (make synth)
     - Built. Not run from start to end
     - Every part up to the engine meets 2,778 ps, in 120.1 min of wall time
       and 90.4 min of processor time on a shared machine. The channel step
       had not finished, and the TDMR build and the four-engine corner have
       not been started
     - ``make synth``, ``make synth-tdmr``, ``make synth-range``
   * - Deliverable: rtl/ with .f lists, dv/, doc/ with the interface
       description, syn/, register header, Makefile, README
     - Built
     - No figure
     -

Units and their tests
---------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Built
     - Verified by
   * - Registers, gates, code loader
     - ``mk_regs``, ``mk_regs_zone``, ``mk_regs_erase``, ``mk_gates``,
       ``mk_code_loader``
     - Yes, with the erasure statistics FIFO, the 64-blocks-per-layer check,
       a mixed checksum that catches blocks trading shifts, encoder entries
       with reserved bits refused, and a ``VERSION`` register that reads 1.0
     - ``test-top_regs``, ``test-top_regmap`` (every register against the
       register map, expected values from the documents), ``test-top_gates``,
       ``test-top_gate_servo``, ``test-top_loader``,
       ``test-wside_top_loader``, ``test-top_credit``, ``test-rt_erase_stat``,
       gate proof
   * - Write path
     - ``mk_wpath``
     - Yes
     - ``test-write_basic``, ``test-write_errors``, ``test-write_random``,
       ``test-write_drop`` against the C model, in the SR build and in the
       write-side build (``test-wside_write_*``), ``test-rt_write_model``,
       intake and rate proofs
   * - Conditioning
     - ``mk_cond``
     - Baseline, asymmetry, AGC, asperity and drop-out flags
     - ``test-front_cond``, ``test-front_cond_erase`` against the C model,
       ``test-cond_erase``, ``test-rt_dropout``, ``test-rt_asperity``
   * - Timing recovery
     - ``mk_itr``
     - Yes, with six-window acquisition that leaves erased samples out, phase
       correction on the laid positions two cycles after the detector, gains
       with a mantissa, a pair of acquisition gains for a programmed span
       after the step, and both readers in the estimator and the loop when
       ``BOTH_READERS`` is set. Reader 0's short path then takes the weighted
       two-reader stream set by the zone fields ``WEIGHT0`` and ``WEIGHT1``
     - ``test-itr_acq``, ``test-itr_sector``, ``test-itr_b2b``,
       ``test-itr_tdmr``, ``test-itr_track``, ``test-itr_model`` and its
       variants (``test-itr_model_erased``, ``test-itr_model_tdmr`` and
       ``test-itr_model_clamp`` among them) against the C model,
       ``test-itr_model_weights`` (the weighted stream against the C model,
       22 gates), ``test-itr_acq_tail`` and ``test-itr_tdmr_combine`` (both
       known failures), ``test-itr_model_shared`` (gates whose markers
       share one beat, against the C model),
       ``test-rt_ratio_bands`` (round trips in each ratio band with both
       offset signs), elastic-buffer proof
   * - Equalizer
     - ``mk_eq``, ``mk_eq_lms``, ``mk_fir``
     - FIR, slicer, LMS of taps and target, error energy, capture at the
       close or at a request before the line end
     - ``test-eq_model`` (SR and TDMR), ``test-eq_model_request``,
       ``test-eq_model_first_beat`` and ``test-front_chain`` against the C
       model, ``test-eq_model_one_beat`` and ``test-eq_one_beat_gate`` (a
       start beat that carries its own stop), ``test-rt_eq_late_close``,
       ``test-eq_lms``, ``test-eq_energy``, ``test-rt_adapt_converge``,
       ``test-rt_adapt_rules``, ``test-rt_adapt_switch``,
       ``test-rt_adapt_gate_short`` (SR and TDMR)
   * - Framing
     - ``mk_frame``
     - Yes, with preamble qualification of up to ``QUAL_BREAKS`` breaks in a
       window of 32 + ``QUAL_EXT`` bits
     - ``test-front_chain``, ``test-front_chain_tdmr`` against the C model,
       ``test-frame_sm2``, ``test-frame_qual``, ``test-frame_short`` (beats
       with both markers or a prior stop), ``test-frame_replace`` (a candidate
       kept or replaced on consecutive beats), ``test-rt_false_sync``,
       ``test-rt_gate_short_pair``, ``test-rt_gate_short_sector`` and
       ``test-rt_gate_short_gap`` (SR and TDMR)
   * - Soft detector
     - ``mk_det``
     - Yes
     - ``test-det_model`` and ``test-det_chain`` (channel-generator samples)
       against the C model, ``test-det_ideal``, schedule proof, datapath
       assertions shown to fail on planted bugs (``make planted-datapath``)
   * - Detector adaptation
     - ``mk_det_adapt``
     - Predictors, biases, weights and offsets
     - ``test-det_adapt_model``, ``test-det_adapt_model_seed7``,
       ``test-det_adapt_model_weights`` against the C model,
       ``test-det_adapt``, ``test-rt_adapt_converge``,
       ``test-rt_adapt_global``, ``test-rt_weight_adapt``
   * - LDPC decoder
     - ``mk_ldpc``
     - Yes, with every RAM port (APP, check messages, signs, block FIFO)
       driven from registers per lane group, and an APP read enable that
       stays low in a stall
     - ``test-ldpc_codes``, ``test-ldpc_small``, ``test-ldpc_resume``,
       ``test-ldpc_z8`` (the layout size) against the C model, hazard proof
       (k-induction), stop-rule proof (bounded), read-stage and rotator
       assertions shown to fail on planted bugs (``make planted-datapath``)
   * - Engine
     - ``mk_engine``
     - First pass, global iterations, dispatch from samples
     - ``test-engine_global`` (SR and TDMR) and ``test-ldpc_engine`` against
       the C model, ``test-rt_global``, ``test-rt_adapt_global``
   * - Scheduler
     - ``mk_sched``
     - Yes, for 1 to 4 engines and 4 to 16 slots
     - ``test-sched_directed``, ``test-sched_random``, ``test-sched_odd``,
       ``test-sched_replay``, ``test-sched_replay_held``,
       ``test-sched_replay_abort``, ``test-sched_replay_global`` and
       ``test-sched_replay_rjob`` against the C model, ordering and ownership
       proofs, commit-in-time proof (``proof-sched_live``) and its assertions
       in ``test-sched_live`` and ``test-sched_live_wide``, picker and output
       assertions shown to fail on planted bugs (``make planted``),
       ``test-rt_global_limit`` and ``test-rt_held_full`` against the
       back-end model, ``test-rt_range_wide``, ``test-rt_range_global`` and
       ``test-rt_range_forced`` at the corners of the range (outside CI)
   * - Slot store
     - ``mk_slot_store``
     - Yes
     - Top-level round trips compared with the C model (``test-rt_*``,
       ``test-rec_*``), reader-ownership assertions shown to fail on planted
       bugs (``make planted``)
   * - Commit
     - ``mk_commit``
     - Yes
     - ``test-commit_timing``, ``test-rt_nosync_held``, top-level round
       trips compared with the C model
   * - Recovery
     - ``mk_recovery``
     - Yes
     - ``test-recovery``, ``test-recovery_offer``, ``test-model_rec``, and
       ``test-rec_redecode``, ``test-rec_b2b``, ``test-rec_reset``,
       ``test-rt_tdmr_rec_redecode``, ``test-rec_gate_short`` (SR and TDMR)
       against the C model, ``test-rec_result_order`` (SR and TDMR)
   * - Servo
     - ``mk_servo``
     - Yes
     - ``test-servo_model_*`` against the C model, ``test-servo_*``,
       ``test-rt_servo``, ``test-rt_servo_offset``
   * - Two readers (TDMR build)
     - ``mk_channel`` with ``READERS`` = 2
     - Yes, with erasure detection, adaptation, servo, back-end runs and
       recovery through the whole chain
     - ``test-rt_tdmr_write_read``, ``test-rt_tdmr_switch``,
       ``test-rt_tdmr_reset``, ``test-rt_tdmr_combine``,
       ``test-rt_tdmr_gain``, ``test-rt_tdmr_erase``, ``test-rt_tdmr_adapt``,
       ``test-rt_tdmr_servo``, ``test-rt_tdmr_back_global``,
       ``test-rt_tdmr_rec_redecode`` against the two-reader C model,
       ``test-front_chain_tdmr``, ``test-eq_model_tdmr``,
       ``test-engine_global_tdmr``, ``test-itr_tdmr``,
       ``test-itr_model_tdmr``

Both builds and the corners of the size range (one engine with four slots,
four engines with 16 slots, and the TDMR build with four engines) pass lint
and elaboration in CI. The corners run their top-level tests against the
back-end model outside CI (``make test-range``).

Continuous integration
----------------------

``make ci`` runs four stages side by side: ``lint`` (Verilator ``-Wall``,
slang and Verible formatting on every build and on every unit), ``elab``
(Yosys on all five shipped builds, the corners of the size range included,
one at a time, finding no latch, loop or driver fault), ``formal``
(SymbiYosys) and one ``make test`` that holds every build, every registered
test and the mutants. Inside ``make test`` the SR and TDMR top-level builds
start first, each in a job slot of its own. The test data of the top-level
tests follows, then the unit builds and the mutants that wait for them, and
then the unit tests (Testbenches, "Continuous integration"). Every machine
runs the same checks, and only the job counts follow ``nproc``. The bounded
stop-rule proof ``ldpc_stop`` runs outside CI under ``make formal-long``.

``test`` closes with an ``N passed, N failed`` line and ``mutants`` with its
counts (rows killed, proved equivalent, waived, known and failed). At the end
``make ci`` repeats both summaries and prints the wall-clock and processor
time of each stage. Top-level tests share one Verilator build per
configuration and pick their test with ``+test=NAME`` (Testbenches,
"Top-level harness"), and the Verilator builds go through ccache where it is
installed. CI calls ``make ci`` from ``.ci/run``, which installs the Debian
packages the build needs and checks that the HDL tools and solvers of the
machine are present. ``make formal`` prints each proof's depth or induction
length and its run time (Testbenches, "Proofs", which also gives the time of
each proof). Each proof is described with its unit: ``sched_e1``,
``sched_e2`` and ``sched_e3`` (one, two and three engines) in Scheduler,
"Proofs", ``sched_live`` in Scheduler, "Commit in time", ``elastic``
(nothing lost, repeated or reordered) in Timing recovery, "Elastic buffer",
``ldpc_hazard``, ``ldpc_hazard_cover`` and ``ldpc_stop`` in LDPC decoder,
"Hazard and stop proof", ``det_sched`` (the window schedule) in Soft
detector, "Verification", ``gates`` in Registers and gates, "Verification",
and ``wpath_intake`` and ``wpath_rate`` in Write path, "Verification".

A clean ``.ci/run`` on 8 cores (a clean clone and an empty ``HOME``, so a
cold compiler cache) of commit 5fc4b90 took 58 min 15 s on a machine that
was running four layouts at the same time. Lint was clean, four of the five
elaborations were clean, the 11 proofs passed, 161 tests passed and 5
failed, all listed in ``KNOWN_FAIL``, and all 50 mutant rows were killed
(41) or proved (9). The elaboration of the TDMR build with four engines was
ended by the kernel when the machine ran out of memory beside the layouts,
which failed the run. Run again alone on the same clone
(``make elab-tdmr_e4``), it was clean in 2 min 51 s with a peak of 6.0 GB.
The run's processor time was 12,187 s: lint 167, elab 815, formal 215, the
SR and TDMR builds 1,326 and 1,393, the write-side build 169, the unit
builds 1,187, the test runs and their data 4,630 and the mutants 2,285. The
commits after 5fc4b90 change documents only.

A clean ``.ci/run`` on 2 cores (a clean clone and an empty ``HOME``, so a
cold compiler cache) passed on commit 9a16cc4 in 2 h 02 min 51 s, with
14,645 s of processor time. Lint and the five elaborations were clean, 142
tests passed beside the 3 known failures of that commit, and all 50 mutant
rows were classified as before (41 killed, 9 proved equivalent). That run is
over the 120-minute limit of a CI run, so a 2-core machine could not land
that tree. The run is bound by processor time. The 8-core run of commit
5fc4b90 above took 12,187 s of processor time on a loaded machine, and the
present tree has not run on 2 cores, so whether it lands there is not
known.

.. list-table:: Processor time of the 2-core run
   :header-rows: 1

   * - Stage
     - Processor time (s)
   * - lint
     - 224
   * - elab
     - 1,142
   * - formal
     - 341
   * - SR build
     - 1,628
   * - TDMR build
     - 1,656
   * - Write-side build
     - 226
   * - Mutants
     - 2,188
   * - Unit builds, test data and test runs
     - 7,226

The nine mutant proofs took these wall-clock times inside ``make mutants``
of the 8-core run on commit 7d6e633 (Testbenches, "Proofs of surviving
rows", gives each one's method and length).

.. list-table::
   :header-rows: 1

   * - Proof
     - Row
     - Time
   * - ``eqy-M02``
     - Scheduler credit loop bound
     - 28 s
   * - ``miter-M06``
     - Write path intake fill reset value
     - 57 s
   * - ``eqy-M10``
     - Conditioning loop bound
     - 135 s
   * - ``eqy-M16``
     - Rotator loop bound
     - 181 s
   * - ``miter-M21``
     - Slot store info-branch beat
     - 129 s
   * - ``miter-M22``
     - Slot store LLR read enable
     - 103 s
   * - ``miter-M24``
     - Commit request reset value
     - 132 s
   * - ``eqy-M32``
     - Detector error clamp
     - 252 s
   * - ``miter-M47``
     - Engine abort flag reset value
     - 31 s

Open items
----------

These items stand between this version and release 1.0.

* ``make pnr`` fails. The slot store has no layout at any size of the range
  (99,965 cells, 250,416 um2 and 78 macros at four slots and one engine). The
  equalizer's LMS (109,778 cells), the detector's branch metric lanes (102,578
  cells each) and adaptation gradients (202,760 cells) and the engine's pass
  feed have no size parameter that brings them within one run. The logic of the
  timing recovery, equalizer, detector, detector adaptation, engine and read
  path top modules outside their laid-out children is in no target, and the
  timing recovery's estimator (49,637 cells) and interpolator (46,629) were not
  laid out, for time. Of the layout targets, ``wpath``, ``det_adapt_weight``,
  ``ldpc_small``, ``regs``, ``engine_update``, ``eq_fir4``, ``cond``,
  ``sched`` and ``det_feed`` were not run on the present flow and its 62 ps
  minimum input delay. The write path's run
  and the engine update stage's run were ended by the kernel in detailed
  routing when the machine ran out of memory with several runs at once (peaks
  12.0 GB and 13.3 GB), and the decoder's run at *Z* = 8 was spoiled by a
  second run started in the same folder and was discarded. The scheduler and
  the commit unit have no module of their own that holds just the two, so they
  are laid out as two runs (Synthesis, "Sizes").
* Timing recovery in the TDMR build misses 360 MHz (``make synth-itr_tdmr``,
  −148.7 ps on 26 endpoints, 182,908 cells) on the path from ``THRESHOLD``
  through the detector terms and the phase gain to the phase correction.
  On the RTL before the weighted stream the same target gives +42.8 ps on
  the same path, so the stream's extra bit causes the miss. A register for
  the combined-stream select was tried and did not close it. The fixes that
  would are given in Timing recovery, "Known limitations", and have not
  been made.
* ``make synth`` has not run from start to end. Its parts up to the engine
  ran in 120.1 min of wall time and 90.4 min of processor time on a shared
  machine, with every repeated block synthesized once and taken as one
  boundary-model cell. The channel step had not finished when these notes
  were written, so the SR build has no channel total on the present RTL.
  Those parts ran on the RTL before the decoder's port registers and the
  weighted stream, and only the decoder was run again on the present RTL.
  ``make synth-tdmr`` and ``make synth-range`` have not been started
  (Synthesis, "TDMR build" and "Four engines and 16 slots"), so the time of
  the whole synthesis is not known.
* The whole channel has not been timed flat with both engines' netlists
  linked, because that step ran out of memory on a 24 GB machine, and the
  channel is timed with each engine as one cell of a boundary model
  (Synthesis, "Boundary models"). Before placement ``repair_design`` resizes
  drivers but inserts no buffers.
* Removing the RAM wrappers' hold registers saves 115,680 flops (about
  42,000 µm² of flop area) in the SR build by the macro mapping table
  (Synthesis, "Hold registers"). That saving is computed from the table, not
  measured.
* A clean CI run on 2 cores took 2 h 02 min 51 s on an earlier tree, over
  the 120-minute limit of a CI run. The present tree took 12,187 s of
  processor time on 8 cores shared with four layouts and has not run on 2
  cores (see "Continuous integration").

Known failing tests
-------------------

These tests are listed in ``KNOWN_FAIL``, so that they do not fail CI.

.. list-table::
   :header-rows: 1

   * - Test
     - Failure
     - Reason
   * - ``test-eq_lms_joint``
     - Taps 66.5 LSB off and target (34, 10) against the fit's (55.4, 23.9)
       after 8,000 beats
     - The joint cost is nearly flat in that direction (Equalizer,
       "Verification")
   * - ``test-eq_lms_tdmr``
     - The sum of the two readers' taps matches the fit, the split does not
       (centre taps 183 and 20 against 101 and 102)
     - Only the readers' independent noise drives the split (Equalizer,
       "Verification")
   * - ``test-det_adapt_fit``
     - Predictor jitter 5.57 LSB against a tolerance of 4, biases within
       0.87 of 1.5
     - The jitter at the tested step exceeds the tolerance (Detector
       adaptation, "Predictor jitter")
   * - ``test-itr_acq_tail``
     - Gate 6 of the RTL acquisition sweep at 2.4 with +0.3%, without
       erasure flags, measures 4.83% against 4%
     - The preamble fit's frequency error and the loop's wander on that
       gate's channel reach their tails together (Timing recovery, "The gate
       that misses at 2.4")
   * - ``test-itr_tdmr_combine``
     - Three gates of the sector row of the two-reader acquisition channel
       with the combined stream measure 5.83%, 3.44% and 3.61% against 4%
     - The weighted stream lowers the gates over 4% but stays far from the
       target, because the three tracks' signatures at two readers are
       nearly linearly dependent (Timing recovery, "Choice of the two-reader
       loop")
   * - ``test-rt_range_wide`` (outside CI)
     - At the design SNR the model never has more than three of the four
       engines busy at once, so the check that all four run a global
       iteration at once fails
     - Every sector the model decodes is delivered in order with the model's
       global iterations. ``make range-wide-search`` ran 40 candidate seeds
       on the model by a rule committed before it ran and found none with
       four at once at 19 dB (at most three in 30 seeds, two in 10), so no
       test meets the requirement of four at once at the design SNR and no
       new test was added. ``test-rt_range_global`` shows four at once at
       18 dB

The RTL run of ``test-rt_range_wide`` predates later model changes. For the
same stimulus the present model gives 38 ``OK`` sectors and 33 global
iterations, against the 43 of the run, and the RTL was not run again.

Known issues
------------

Targets missed and checks not run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Acquisition misses 4% when each gate is judged on its own, after four
  attempts, the last two redesigned loops. The second design runs the loop on
  a pair of acquisition gains for a programmed span after the step
  (``ACQ_LEN``), chosen on tuning seeds by a rule written before any held-out
  run. The failing gates start tracking with a frequency error of about
  0.07% to 0.12% from the preamble fit, within 1.2 to 1.4 times the
  Cramér-Rao bound (``make itr-est-bound``). Timing recovery, "Acquisition
  performance" and "Known limitations", gives the figures and the narrow
  optimum of the acquisition span below a ratio of 1.35. The RTL's gate at
  2.4 (4.83%) was traced to the Gaussian tail of the preamble fit's
  frequency error (0.087%, 2.9 times its rms at that ratio) and the loop's
  wander on that gate's channel. No word saturates or wraps. The one attempt
  of this version, a frequency re-estimate over the acquisition span, was
  judged on the tuning seeds by a rule written before the run and rejected in
  both gain bands (3.46% without and 3.72% at best with it from 1.02 to 1.20,
  3.11% and 3.14% from 1.35 to 2.4, ``make itr-acq-reest-search``), so it
  is not built (Timing recovery, "Frequency re-estimate").
* Two-reader acquisition misses 4% at every point. Of three candidates
  compared on tuning seeds in a double-precision two-reader model by a rule
  written before any run (``make itrx-tdmr-candidates``), the weighted
  stream was taken and built. On the two-reader acquisition channel it
  leaves 198 of 448 sector-row gates and 71 data-row gates at or above 4% in
  RTL, with 10 and 1 gates that slip (``make itr-acq-rtl-tdmr``). On the
  TDMR tests' channel the bit-exact model leaves 88 gates over with the
  weighted stream (worst 32.15%), against 155 with both readers summed and
  235 with reader 0 alone (``make itrx-acq-tdmr``). Zone settings alone do
  not repair it (``make itrx-acq-tdmr-probe``, ``itrx-acq-tdmr-check``,
  ``itrx-acq-tdmr-gains``). No second attempt was made, because no
  candidate came near the target on the tuning gates (Timing recovery,
  "Choice of the two-reader loop" and "Known limitations").
* In ``make tdmr-gain-search`` with reader 0 driving timing at plain gains 12
  and 20, 7 of 24 sectors are not delivered, 6 of them slips. With the first
  redesigned loop's gains (12 3 20 3) 13 are not delivered (6 slips), and
  with both readers at 13 3 21 3 none (``make tdmr-gain-search-both``). With
  the present recommended gains, one step higher for two readers, the joint
  set slips on the sector of ``rt_tdmr_gain`` (19.5 dB, seed 1), which the
  earlier both-reader gains decoded (``make tdmr-gain-search-both-acq``,
  Testbenches, "Two-reader runs"), so 1 of 24 sectors fails. That search was
  not run again after the weights were added, because its rows set both
  weights to zero and the summed stream is then unchanged.
* Single channel seeds of ``make tdmr-gain-search`` fail with both readers
  where their neighbours decode in 3 iterations, and this was not pursued.
  ``test-rt_tdmr_gain`` keeps its first case (seed 1) as a comparison with
  the model, because since the six-window acquisition the model fails that
  sector with both readers too. Only ``test-rt_tdmr_adapt``,
  ``test-rt_tdmr_back_global``, ``test-rt_tdmr_rec_redecode`` and the
  both-reader gates of ``test-itr_tdmr`` and ``test-itr_model_tdmr`` set
  ``BOTH_READERS``. The other two-reader tests keep timing on reader 0.
* The accuracy target is met with the recommended tracking and acquisition
  gains in both chains, but both gaps lie within the sampling noise of the
  limit. The 5% to 95% range of the resampled gap is −0.472 to +0.164 dB for
  23 x 152 and −0.206 to +0.389 dB for 17 x 152. With these gains the
  failure rate of both chains falls slowly with SNR, and the extra failures
  of the double-precision chain at 21.0 dB were not explained (Reference
  model, "Accuracy").
* The LDPC stop-rule assertions are proved only to depth 32, because an
  unbounded attempt ended undecided and a k-induction attempt fails its step
  (LDPC decoder, "Hazard and stop proof"). The proof runs outside CI
  (``make formal-long``) and passed on the present RTL in 1,272 s of
  processor time. The LDPC helper invariants are left
  out of ``RAM_MACROS=1`` simulations, because they read the behavioural RAM
  arrays.
* Commit in time is proved only in a bounded environment, and a full ring is
  not reached in it (Scheduler, "Commit in time").
* The top-level functional coverage has 7 of its 96 bins not hit, each listed
  with the test it needs (Testbenches, "Functional coverage"). The TDMR
  top-level tests have not run with coverage, because their coverage build
  needs about two hours here. The 89 hit bins were counted over two runs, not
  one, and ``make coverage`` was run in parts, not as one command. The line
  coverage figures predate the six new tests (Testbenches, "Coverage").
* CI on 2 cores took 2 h 02 min 51 s on an earlier tree, against the half
  hour aimed for and over the 120-minute limit of a CI run (see "Continuous
  integration").

Gaps in the tests
~~~~~~~~~~~~~~~~~

* The scheduler testbench's cycle-by-cycle reference was written by the
  scheduler's designer. The replays against the C model also cover aborts in
  every engine phase, global-iteration grants and refusals by pool, deadline
  and limit, and recovery jobs (``test-sched_replay_abort``,
  ``test-sched_replay_global``, ``test-sched_replay_rjob``).
* Single-gate round trips compare status, iterations and corrected bits with
  the read chain model but never the error energy, because the model runs
  each gate alone from reset and cannot know the equalizer's history. Gates
  played in pairs (``test-rt_b2b``, ``test-rt_servo``,
  ``test-rt_adapt_rules``, ``test-rt_adapt_switch``) are not compared with the
  model. ``read_chain`` does not model SM2, a gap after SM1, zone writes
  during a run, ``RESTORE``, detector adaptation over a truncated sector, or
  recovery commands inside a back-end run. The cycle at which write-back rows
  reach the registers is not specified, so the model takes one row per cycle
  after the capture.
* The first gate after reset cannot be adapted deterministically, because its
  first errors use decisions made with undefined taps. The tests leave
  ``ADAPT_CTRL`` at 0 for that gate.
* The recovery tests compare status, iterations, corrected bits and data of
  every result with the model, but not the cycle in which a result leaves,
  which the interface description bounds but does not state. The model starts
  a result only when no record is in the ring, no commit runs and no gate is
  open, a reading stricter than the interface text.
* ``test-rt_tdmr_adapt`` drives timing from both readers (its three ``ITER``
  sectors at 30 dB came from reader 0 reading the adjacent track at 0.20
  against 0.85 of its own, not from adaptation) and requires every adapted
  gate to decode in the model, which the RTL must then equal. Its first gate
  is read before ``ADAPT_CTRL`` is set, with mistuned taps, and is not
  required to decode.
* The servo wedge is about 684 cells long (128-word burst windows), and the
  servo amplitude words carry the CORDIC gain of about 1.647. At 22 dB the
  worst measured position error is 0.0115, and an unlucky seed could still
  pass the test tolerance of 0.03, which is not a requirement.
* All 50 mutant rows of both draws run in ``make mutants``, which ``make ci``
  calls. No row was ever dropped, redrawn or given another fault
  (Testbenches, "History of the table"). The kill of M14 by a ``front_chain``
  gate with a false mark in lane 0 of the beat in which the SM1 window opens
  rests on how Verilator evaluates the mutant's read outside the array (it
  reads element 0). A four-state simulator returns X there and a netlist may
  return anything, so the kill does not carry over to them (Testbenches,
  "Framing row M14"). The eqy proofs hold at the modules' default sizes only
  (M02 at 10 buffers, not the 6 or 18 of the range corners, and M16 at ``Z``
  256 with 8-bit words, as the decoder uses it). The M22 miter's two reader
  rules are also assertions in ``mk_slot_store``, each shown to fail on a
  planted bug (P14, P15). Rows M05, M19 and M20 run first in the write-side
  build (the SR channel with an idle stand-in for the read path), and M09,
  M12 and M17 on unit tests first.
* In ``test-rt_tdmr_gate_short_sector`` the whole-gate control read at 2.4
  gives 4 corrected bits in RTL and 6 in the two-reader model (30 dB, reader
  delay 1.25), so that control compares the status alone. The difference is
  not explained.
* ``test-rt_gate_short_sector`` passed at 2.0 on the RTL before the mends of
  one-beat gates, although four of its gates must share a beat. Only its 2.4
  part fails there, and the reason was not looked into.
* A stop held over a timing window without instants (a phase gain far above
  the recommended one) is not reached by any test, so that path of the timing
  recovery model is not compared with the RTL.
* The ninth-write-gate rule of the write-path model was written by the
  designer of the RTL change, from the specification text, so it is not an
  independent check of that rule.
* The macro shapes 64 x 256, 256 x 32 and 512 x 8 are not used by the SR
  build, so no simulation exercises their models.
* The write-side build replaces the read path with an idle stand-in, so the
  tests that run there (``test-wside_*``) say nothing about the read path.
  Each of them also runs in the SR build.
* Until this version the top-level harness built every automatic write
  packet after the first with 512 extra beats, so ``test-top_gates`` and
  ``test-top_loader`` sent oversized packets before. Both pass with the fix.
* Several testbench parts repeat each other. The equalizer fits share
  ``dv/gen/eq_fit.py``, both double-precision decoders one layered min-sum,
  and the round-trip environments one record search (``rt_record.svh``) and
  one result reader (``model_result.svh``). The duplicates tool still pairs
  the record search of the model and recovery environments and the gate-line
  parse of the recovery and two-reader environments with those includes, the
  players of the two-reader tests, the servo and erasure scenarios of the SR
  and TDMR tests, and RTL modules of the same shape (the two RAM wrappers'
  macro choice, parts of the scheduler's submodules). Because both min-sum
  users call one loop, the accuracy chain's min-sum check covers only its
  kept-state setup. The slip counter (``dv/model/tools/itr_slip.c``) repeats
  the accuracy driver's write and render functions, and the three gate-level
  reset benches share their clocking and checks. Neither was merged. The
  slot-store miters of M21 and M22 are two near copies, the miters' stand-ins
  repeat the port lists of the modules they replace, and the commit-in-time
  harness repeats parts of the scheduler's proof harness and testbench. The
  write-side build's idle read path repeats the port list and parts of the
  read back end of ``mk_read_path``, the write path miter repeats the commit
  miter's harness, and the round trips ``rt_held_full``, ``rt_ratio_bands``
  and ``top_gate_servo`` repeat parts of ``rt_range_forced``, ``rt_held``,
  ``rt_write_read`` and ``top_gates``. The framing benches ``frame_short`` and
  ``frame_replace`` repeat the unit's instance and beat driver of ``frame_sm2``
  and ``frame_qual``, and ``frame_replace`` the event and beat checks of
  ``frame_short``, the
  equalizer bench ``eq_one_beat_gate`` parts of ``eq_energy`` and
  ``eq_model``, and ``rec_gate_short`` the recovery set-up of
  ``rt_tdmr_rec_redecode``.

Weaknesses of the design
~~~~~~~~~~~~~~~~~~~~~~~~

* The LDPC stop rule ends a decode at the earliest *MB* − 1 layers after the
  last layer that flipped a decision, so a converging sector can still run
  most of an iteration past its first codeword (LDPC decoder, "Stop rule and
  iteration limit").
* The third predictor tap of the detector leaves out the *G2* term of its
  noise level, because that bit is not on a 5-bit branch.
* The timing tracking detector uses its own fixed 3-tap filter and slicer,
  and tracking still uses erased samples, because leaving them out raised
  ``test-itr_acq`` at ratio 1.8 above 4% (Timing recovery, "Known
  limitations").
* The conditioning loops' steps are specified as floors, which biases each
  loop by half a step (about 8 LSB below the gain target at shift 15).
* Round trips and most tests leave ``QUAL_BREAKS`` and ``QUAL_EXT`` at 0, the
  run of 32 bits with no break. Only the framing tests, the front-chain
  comparison and the accuracy run set the recommended 4 breaks in 48 bits. In
  ``make accuracy-kinds`` (2,000 sectors at the two points around each code's
  crossing, before the timing redesign) no sync mark was missed with or
  without the tolerance, and every bit-exact failure was a timing slip.
* A global iteration equalizes with the samples before the codeword and
  after the pad beat taken as zero, so its first 7 bits and the pad beat
  differ from the line pass. The loss is not measured.
* A read gate may close at any time after the pad. A sector whose gate is
  still open two cycles before its line end takes the equalizer values of
  that cycle (``test-rt_eq_late_close``). The top-level tests check the area
  through the records of sectors that take global iterations, and the
  request's exact cycle only at unit level (``test-eq_model_request``).
  Captures are kept per record, but no top-level test plays a short gate
  right after a sector.
* Samples before the first input beat after reset are zero for the
  equalizer, but no test that can fail shows it, and no adapting gate that
  starts on that beat is compared with the model.
* The line detector always starts from the broadcast values, so back-to-back
  sectors on one set run on values from before the previous sector adapted.
* The erasure detectors see three words ahead, so an event's leading
  extension is cut to 4 − count words when ``ERASE_PRE`` + count exceeds 4.
  For the first three words of a gate the drop-out test uses the previous
  gate's gain. An asperity near the threshold across a gate start can be
  learned by the restarted baseline loop, which then holds the flag, and the
  baseline, for the rest of the gate. With both detectors switched off while
  a trailing count runs, the specification states two readings, and the
  model and the RTL follow the one that carries the state across gates.
* The back-end model raises an engine's global-start pulse in the cycle of
  its decision, one cycle before the engine and scheduler specifications
  place it. No compared output depends on that cycle.
* Conditioning is not restarted for servo gates, so the servo sees the last
  read zone's gain loop.
* The write path queues at most eight write gates whose packets have not
  arrived. A further gate is dropped with ``WGATE_DROPPED`` and a
  ``DROPPED`` write status and still consumes its packet
  (``make test-write_drop``). Up to 255 dropped gates can wait, and a gate
  beyond that is lost without a status or a packet, a limit no test reaches
  (Interface, "Gates").
* If no victim exists at a sync mark (more than ``SLOTS`` − 2 sectors in
  their line pass at once), the new sector ends itself as ``FORCED``.
* A recovery result starts on the read stream only while no gate is open and
  no sector is on its way to the stream, but a record that becomes ready
  while a result streams (a short gate without a sync mark, or a long hold
  of ``TREADY``) waits for the result's status beat.
* The servo position-error assertions check pair or burst 0 only.
* With ``SLOTS`` at most ``ENGINES`` + 2 the default credit cap is zero, so
  no global iteration is granted unless software writes ``CREDIT_CAP``.
* The four-engine corners need 5.6 to 5.8 GB each for the elaboration check,
  so ``make elab`` runs its five builds one at a time.
* Some RAM ports outside the decoder are still driven from logic or from
  one register across many tiles (Synthesis, "Macro-pin fan-out"). The
  detector stores' enables (58 tiles each) are the schedule register gated
  with reset, with at least 2,090.6 ps of slack, and splitting them would add
  48 tiles in the SR build. The slot store's sample write data drives 30
  macro pins per bit in the SR build and 54 at four engines and 16 slots
  from framing's output register, and a fix would add a cycle and 720 flops.
  The addresses and enables of the engine's channel LLR store (48 tiles) and
  extrinsic store (51 tiles) come from logic. None of these was changed.
* The decoder no longer reads the APP memory in a stall, but the power this
  saves was not measured.
* Framing compares the last 32 bits of a sync mark (framing specification,
  "Sync mark search"), while the C model counts mismatches over every
  ``SM1_LEN`` or ``SM2_LEN`` bit. For a mark longer than 32 bits with errors
  in its first ``SM1_LEN`` − 32 bits, the RTL and the model can disagree.
  The model's row decoder (``front_rows.c``) also shifts a 32-bit word by up
  to ``SM1_LEN`` − 1, which C leaves undefined past 31.
  ``test-front_chain`` is the only framing test with marks longer than 32
  bits (SM1 of 40 bits, SM2 of 36), and it puts errors only in the last 22
  bits of SM1, so no test has a long mark with errors in its first bits.
* When a gate keeps the equalizer's live values, the RTL writes back the
  non-tap bits of the rows as the previous gate loaded them, and the C model
  those of the new broadcast. They differ only if the two broadcasts differ
  in those bits, which no test does.
* The equalizer holds the rows of a one-beat gate that closes while the
  previous gate's rows are still queued, and an assertion requires them to
  leave before the next load. That holds only while the registers take rows
  fast enough during the 34-cycle broadcast, which is not proved.
* A re-broadcast of the live set clears the write-back queue, also of another
  set's rows still waiting. The 64-cycle spacing of gates is expected to
  prevent it, but this was not checked.
* The control registers say when a ``WSTAT`` read first sees a write status
  entry, but not when a ``STATS_LO`` read first sees a statistics entry.
* ``RERROR`` code ``CODE`` cannot occur in the channel, because a code load
  is refused while a recovery slot holds a buffer. Only ``test-recovery``
  reaches it.

Earlier figures
---------------

The README gives the present figures. The table keeps the figures of earlier
designs that no specification holds. The first redesigned timing loop's
acquisition figures are in Timing recovery, "Acquisition performance", the
earlier accuracy figures in Reference model, "Accuracy", and the earlier
synthesis attempts in Synthesis, "Failing paths".

.. list-table::
   :header-rows: 1

   * - Figure
     - Earlier figures
     - Make target
   * - Throughput, two engines, 48 sectors at 19 dB
     - 35 sectors and 45 global iterations with the earlier timing loop
     - ``make test-rt_throughput``
   * - Hard sectors at 18 dB, ended at their deadline
     - 23 of 32 with the earlier timing loop
     - ``make test-rt_deadline``
   * - Acquisition, double-precision model, worst gate
     - 6.01% and 8 gates over with the loop before the first redesign
     - ``make itr-acq-model``
   * - Acquisition in RTL without erasure flags, worst gate
     - 8.28% and 6 gates over with the loop before the first redesign
     - ``make itr-acq-rtl ITR_RTL_FLAGS=+clean``
   * - Acquisition in RTL with the testbench's erasure flags, worst gate
     - 10.46% and 22 gates over with the loop before the first redesign
     - ``make itr-acq-rtl``
   * - Acquisition, two readers, on the two-reader acquisition channel
     - Before the weighted stream, bit-exact model: sector row 271 of 448
       gates at or above 4% (worst 36.59%, 37 slipped), data row 148 (worst
       33.51%, 12 slipped)
     - ``make itrx-acq-tdmr-rows``
   * - Accuracy, bit-exact minus double precision at SFR 1e-2
     - 0.228 dB (23 x 152) and −0.053 dB (17 x 152) with the first
       redesigned timing loop's gains (12 3 20 3, no acquisition gains) and
       no acquisition gains in the double-precision chain
     - ``make accuracy``
   * - Detector synthesis
     - −7,217.8 ps before the first attempt, which gave −1,105.2 ps. Later
       +411.7 ps and 1,695,427 cells with the lanes' netlists linked
     - ``make synth-det``
   * - Channel synthesis, engines as boundary-model cells
     - +411.7 ps, 7,094,517 cells, on RTL before the RAM wrappers lost their
       hold registers
     - ``make synth-channel``
   * - Timing recovery synthesis
     - +214.8 ps before the acquisition gains, which add about 86 ps to the
       worst path. Later +128.3 ps and 107,320 cells
     - ``make synth-itr``
   * - LDPC decoder synthesis
     - +394.5 ps before the RAM wrappers lost their hold registers. Then
       +404.3 ps and 256,218 cells before the RAM ports moved to registers
       per lane group, with the write enable of the 95 check-message tiles,
       driven by one gate, as the worst path
     - ``make synth-ldpc``
   * - Clean ``.ci/run`` on 8 cores
     - 49 min 36 s on commit 7d6e633, with a 3-thread layout run sharing the
       first 40 minutes, when ``ldpc_stop`` still ran in CI (1,242 s). The
       runs before took 68 min 40 s and 39 min 27 s
     - ``make ci``
   * - Proof times in an earlier run
     - ``sched_e1``, ``sched_e2``, ``sched_e3`` 72 s, 115 s and 85 s,
       ``elastic`` 68 s
     - ``make formal``
