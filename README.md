# Menkent-RDC

Menkent-RDC is a digital read/write channel for nearline hard disk drives,
written in SystemVerilog. It takes eight 6-bit ADC samples per cycle at
360 MHz and delivers decoded 4 KiB sectors on a 64-bit AXI4-Stream. It has a
write path with an LDPC encoder, a servo demodulator, 16 zone parameter sets
and APB4 registers.
The design is specified in `doc/`, starting with `doc/interface.rst`.

```
            +---------------------------- mk_channel ----------------------------------------+
 ADC ------>| mk_cond -> mk_itr -> mk_eq (LMS) -> mk_frame -> mk_det (line) -> mk_slot_store |
            |    |                                mk_det_adapt                      ^  |     |
            |    |                                                                  |  v     |
            |    |        mk_sched, mk_recovery -> mk_engine x2 (mk_fir, mk_det, mk_ldpc)    |
            |    |                                                                     |     |
            |    |                                                      mk_commit <----+     |--> read stream
            |    +--> mk_servo                                                               |--> servo stream
 write ---->| mk_wpath (CRC, scrambler, encoder, media sequencer, precompensation)           |--> writer driver
 APB4 ----->| mk_regs, mk_regs_zone, mk_gates, mk_code_loader (zone sets, code lists)        |
            +--------------------------------------------------------------------------------+
```


## Status

The SR and TDMR builds run end to end, from ADC pins to read stream and from
write stream to writer-driver pins, and both pass lint and elaboration. The
corners of the size range (one engine with four slots, four engines with 16
slots, and the TDMR build with four engines) pass lint and elaboration in
CI and run at the top level against the back-end model outside CI
(`make test-range`). Two
engines decode, sectors that do not converge on the first pass get global
iterations funded from the shared credit pool, and 48 back-to-back sectors at
the fastest zone are delivered in order as the model decides
(`make test-rt_throughput`). Equalizer and detector adaptation, erasure
detection with its statistics, recovery and servo are built and compared with
the C model at the top level. The TDMR build reads two readers through the
whole chain, with erasure detection, adaptation, servo, back-end runs and
recovery, and its runs equal the two-reader model sector by sector.
The table gives each unit and its verification.

| Unit | Module | Built | Verified by |
| --- | --- | --- | --- |
| Registers, gates, code loader | `mk_regs`, `mk_regs_zone`, `mk_regs_erase`, `mk_gates`, `mk_code_loader` | yes, with the erasure statistics FIFO, the 64-blocks-per-layer check, a mixed checksum that catches blocks trading shifts, encoder entries with reserved bits refused, and a `VERSION` register that reads 1.0 | `test-top_regs`, `test-top_regmap` (every register against the register map, expected values from the documents), `test-top_gates`, `test-top_gate_servo`, `test-top_loader`, `test-wside_top_loader`, `test-top_credit`, `test-rt_erase_stat`, gate proof |
| Write path | `mk_wpath` | yes | `test-write_basic`, `test-write_errors`, `test-write_random`, `test-write_drop` against the C model, in the SR build and in the write-side build (`test-wside_write_*`), `test-rt_write_model`, intake and rate proofs |
| Conditioning | `mk_cond` | baseline, asymmetry, AGC, asperity and drop-out flags | `test-front_cond`, `test-front_cond_erase` against the C model, `test-cond_erase`, `test-rt_dropout`, `test-rt_asperity` |
| Timing recovery | `mk_itr` | yes, six-window acquisition that leaves erased samples out, phase correction on the laid positions two cycles after the detector, gains with a mantissa, a pair of acquisition gains for a programmed span after the step, both readers in the estimator and the loop when `BOTH_READERS` is set | `test-itr_acq`, `test-itr_sector`, `test-itr_b2b`, `test-itr_tdmr`, `test-itr_track`, `test-itr_model` and its variants (`test-itr_model_erased`, `test-itr_model_tdmr` and `test-itr_model_clamp` among them) against the C model, `test-rt_ratio_bands` (round trips in each ratio band with both offset signs), elastic-buffer proof |
| Equalizer | `mk_eq`, `mk_eq_lms`, `mk_fir` | FIR, slicer, LMS of taps and target, error energy, capture at the close or at a request before the line end | `test-eq_model` (SR and TDMR), `test-eq_model_request`, `test-eq_model_first_beat` and `test-front_chain` against the C model, `test-rt_eq_late_close`, `test-eq_lms`, `test-eq_energy`, `test-rt_adapt_converge`, `test-rt_adapt_rules`, `test-rt_adapt_switch` |
| Framing | `mk_frame` | yes, preamble qualification with up to `QUAL_BREAKS` breaks in a window of 32 + `QUAL_EXT` bits | `test-front_chain`, `test-front_chain_tdmr` against the C model, `test-frame_sm2`, `test-frame_qual`, `test-rt_false_sync` |
| Soft detector | `mk_det` | yes | `test-det_model` and `test-det_chain` (channel-generator samples) against the C model, `test-det_ideal`, schedule proof, datapath assertions shown to fail on planted bugs (`make planted-datapath`) |
| Detector adaptation | `mk_det_adapt` | predictors, biases, weights and offsets | `test-det_adapt_model`, `test-det_adapt_model_seed7`, `test-det_adapt_model_weights` against the C model, `test-det_adapt`, `test-rt_adapt_converge`, `test-rt_adapt_global`, `test-rt_weight_adapt` |
| LDPC decoder | `mk_ldpc` | yes, with the APP read port addressed from registers per group of 32 lanes | `test-ldpc_codes`, `test-ldpc_small`, `test-ldpc_resume`, `test-ldpc_z8` (the layout size) against the C model, hazard proof (k-induction), stop-rule proof (bounded), read-stage and rotator assertions shown to fail on planted bugs (`make planted-datapath`) |
| Engine | `mk_engine` | first pass, global iterations, dispatch from samples | `test-engine_global` (SR and TDMR) and `test-ldpc_engine` against the C model, `test-rt_global`, `test-rt_adapt_global` |
| Scheduler | `mk_sched` | yes, for 1 to 4 engines and 4 to 16 slots | `test-sched_directed`, `test-sched_random`, `test-sched_odd`, `test-sched_replay`, `test-sched_replay_held`, `test-sched_replay_abort`, `test-sched_replay_global` and `test-sched_replay_rjob` against the C model, ordering and ownership proofs, commit-in-time proof (`proof-sched_live`) and its assertions in `test-sched_live` and `test-sched_live_wide`, picker and output assertions shown to fail on planted bugs (`make planted`), `test-rt_global_limit` and `test-rt_held_full` against the back-end model, `test-rt_range_wide`, `test-rt_range_global` and `test-rt_range_forced` at the corners of the range (outside CI) |
| Slot store | `mk_slot_store` | yes | top-level round trips compared with the C model (`test-rt_*`, `test-rec_*`), reader-ownership assertions shown to fail on planted bugs (`make planted`) |
| Commit | `mk_commit` | yes | `test-commit_timing`, `test-rt_nosync_held`, top-level round trips compared with the C model |
| Recovery | `mk_recovery` | yes | `test-recovery`, `test-model_rec`, and `test-rec_redecode`, `test-rec_b2b`, `test-rec_reset`, `test-rt_tdmr_rec_redecode` against the C model |
| Servo | `mk_servo` | yes | `test-servo_model_*` against the C model, `test-servo_*`, `test-rt_servo`, `test-rt_servo_offset` |
| Two readers (TDMR build) | `mk_channel` with `READERS = 2` | yes | `test-rt_tdmr_write_read`, `test-rt_tdmr_switch`, `test-rt_tdmr_reset`, `test-rt_tdmr_combine`, `test-rt_tdmr_gain`, `test-rt_tdmr_erase`, `test-rt_tdmr_adapt`, `test-rt_tdmr_servo`, `test-rt_tdmr_back_global`, `test-rt_tdmr_rec_redecode` against the two-reader C model, `test-front_chain_tdmr`, `test-eq_model_tdmr`, `test-engine_global_tdmr`, `test-itr_tdmr`, `test-itr_model_tdmr` |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput, fastest zone (ratio 1.02, +0.3%), two engines, 48 back-to-back sectors at the design SNR of 19 dB | every sector the model decodes within the same budget delivered in order, no overrun | met: 38 of the 38 sectors the model decodes delivered `OK` in order, 33 global iterations (the model's 33), no force-end, no status or field mismatch (35 sectors and 45 global iterations with the earlier timing loop) | `make test-rt_throughput` |
| Four engines, 16 slots, 48 back-to-back sectors at 19 dB, budget of one sector time per engine | every sector the model decodes delivered in order, no overrun, all four engines in a global iteration at once | delivered: 38 of the 38 sectors the model decodes `OK` in order, 43 global iterations (the model's 43), no force-end; the model never has more than three engines busy at once in this run, so its four-at-once check fails (known failure). That RTL run predates later model changes: for the same stimulus the present model gives 38 `OK` and 33 global iterations, and the RTL was not run again. A search of 40 further seeds at 19 dB, by a rule committed before it ran, found none with four engines in a global iteration at once (at most three in 30 seeds, two in 10), so no design-SNR test shows it. At 18 dB with a global limit of 3 all four engines run a global iteration at once (24 sectors, 57 global iterations as in the model) | `make test-rt_range_wide`, `make range-wide-search` (model only), `make test-rt_range_global` (outside CI) |
| One engine, 4 slots, 16 back-to-back sectors at 18 dB with the read stream held off | force-ends, failed statuses and recovery moves equal the model's, the stream never stalls | equal: 3 force-ends, 2 refused gates, 2 buffers passed to recovery, no status mismatch | `make test-rt_range_forced` (outside CI) |
| Hard sectors at 18 dB with the controller reading (finding R7) | no force-end | none, 26 of 32 sectors ended at their deadline as the model decides (23 with the earlier timing loop) | `make test-rt_deadline` |
| Acquisition, rms timing error after 96 preamble bits, ratios 1.02 to 2.4 at ±0.3%, every gate | under 4% | not met after four attempts, the last two redesigned loops: worst gate 4.23%, 1 of 448 gates (32 per point) at or above 4%, 1 of 14 points missed (1.02 with −0.3%) in the double-precision loop model with acquisition gains; a second untouched seed set has every gate under 4% (worst 3.70%). The first redesigned loop gave 4.55% and 3 gates, the loop before it 6.01% and 8 gates | `make itr-acq-model` |
| Acquisition in RTL, every gate, 32 gates per point at 7 ratios and ±0.3%, channel without erasure flags as the timing specification states it | under 4% | not met: worst gate 4.83% (2.4 with +0.3%), 1 of 448 gates at or above 4%, 1 of 14 points missed. The bit-exact model gives the same figures (`make itrx-acq-sr`). The first redesigned loop gave 5.09% and 2 gates, the loop before it 8.28% and 6 gates | `make itr-acq-rtl ITR_RTL_FLAGS=+clean` |
| Acquisition in RTL as above with the testbench's random erasure flags (extra row) | | worst gate 4.69% (1.02 with −0.3%), 1 of 448 gates, 1 point (4.98% and 3 gates with the first redesigned loop, 10.46% and 22 gates before it) | `make itr-acq-rtl` |
| Acquisition in RTL, whole sector at ratio 1.02, +0.3% | under 4% | 2.27% over bits 96 to 1,119 | `make test-itr_sector` |
| Preamble estimator against the Cramér-Rao bound of the 96-bit preamble at the specification's channel (extra row) | | rms frequency error 1.2 to 1.4 times the bound (0.038% against 0.031% at 1.02), phase error 1.3 to 1.7 times, at ratios 1.02 to 2.4 | `make itr-est-bound` |
| LDPC cycles per iteration, loaded order | 600 to 800 | 478 (23 x 152), 558 (17 x 152), with stops inside an iteration counted as whole iterations | `make test-ldpc_codes` |
| LDPC cycles to convergence, loaded order | | 2,981 (23 x 152), 4,204 (17 x 152) | `make test-ldpc_codes` |
| Accuracy over the whole chain, bit-exact against double precision (conditioning, timing recovery, both adaptive loops, detector, LDPC with one global iteration per sector), 2,000 sectors per point at a sector failure rate of 1e-2 | within 0.25 dB | met with the first redesigned timing loop (the present loop with `ACQ_LEN` = 0, which the bit-exact model shows to give identical results): 0.228 dB (23 x 152) and −0.053 dB (17 x 152), spread of the gap about 0.11 dB over resampled sectors, each sector with its own noise. Earlier loops gave 0.286 and 0.200 dB, and 0.483 and 0.449 dB, with sectors that shared one noise sequence | `make accuracy` (outside CI, `doc/spec/model.rst`) |
| Fixed point against double precision, decoder alone, 2,000 frames per point at FER 1e-2 (extra row) | within 0.25 dB | 0.047 dB (23 x 152), 0.047 dB (17 x 152) | `make model-ldpc-gap` |
| Fixed point against double precision, detector and decoder, first pass, 1,000 sectors per point at 1e-2 (extra row) | within 0.25 dB over 2,000 sectors | 0.034 dB (23 x 152), 0.069 dB (17 x 152) | `make model-chain-gap` with the sector count, failure rate and SNR points given in `doc/spec/model.rst` |
| Write-read round trip, both codes, ratios 1.02, 1.5 and 2.4 with ±0.3%, 23 and 30 dB | decoded data and status beats equal to the written data and the model | equal | `make test-rt_write_read`, `test-rt_offset`, `test-rt_noisy`, `test-rt_write_model` |
| TDMR, combined readers against reader 0 alone, same sector at 19.5 dB, channel seed 2 (chosen on the model by `make tdmr-gain-search`) | | both readers `OK` in 3 iterations, reader 0 alone `ITER` after 20, equal to the model | `make test-rt_tdmr_combine` |
| TDMR back end with both readers driving timing, rescue run at 17 dB, seed 6100 (chosen on the model by `make tdmr-rescue-search`) | | 9 of 12 `OK`, tag 0x6100 rescued by one global iteration, 7 global iterations, no force-end, every record equal to the model; the run at 22 dB decodes 11 of 12 | `make test-rt_tdmr_back_global` |
| Back end commits every record in time (2 engines, 4 slots, 2 recovery slots, bounded environment) | | proved: every record commits by its deadline plus the commit time, k-induction of length 1 with eight helper invariants | `make proof-sched_live` (in `make formal`) |
| Servo position error against the generator's true offset (test tolerance 0.03, not a requirement) | | worst 0.0115 (`test-servo_drift`, 22 dB), at most 0.0009 from the exact DFT of the same samples | `make test-servo_drift`, `test-servo_offsets` and the other `test-servo_*` targets |
| Full-size SR synthesis, ASAP7 slow corner, 2,778 ps, before placement | no negative slack | met, with each engine timed in its own run and taken by the channel as one cell of its boundary model: +411.7 ps, 0 of 364,709 endpoints failing, paths across the engine ports at least +1,014.5 ps; 7,094,517 cells, 1,584,335 µm², 2,362 macros with the parts counted per instance, on the RTL before the short phase path of timing recovery, the qualification window and the RAM read change, and not re-run since | `make synth-engine`, then `make synth-channel` (`doc/spec/synthesis.rst`, Channel) |
| Detector alone, same conditions | no negative slack | met after two attempts: +411.7 ps, 0 of 220,856 endpoints failing, 1,695,427 cells, 268,853 µm², 512 macros (−1,105.2 ps after the first attempt, −7,217.8 ps before it) | `make synth-det` |
| Engine with its decoder and detector netlists, same conditions | no negative slack | met after two attempts: +394.5 ps, 0 of 291,349 endpoints failing, 2,153,386 cells, 386,138 µm², 841 macros (−68.7 ps after the first attempt, −226.4 ps before it) | `make synth-engine` |
| LDPC decoder and branch-metric lane, same conditions | no negative slack | met: decoder +404.3 ps, 0 failing endpoints, 256,218 cells (26,511 flops), 73,928 µm², 230 macros, with the APP read address and enable in registers per group of 32 lanes. It missed by 232.0 ps after the RAM wrappers lost their hold registers, when one gate drove the read address of all 64 APP tiles, and met with +394.5 ps before that change. Lane +942.0 ps, 102,578 cells | `make synth-ldpc`, `make synth-det_lane` |
| LDPC decoder at its layout size (`Z` 8, 16 columns, 4 layers, 64 entries, `DEG_MAX` 16), same conditions (extra row) | | +1,767.2 ps, 30,004 cells, 4,182 µm², no macros; simulated at exactly these sizes against the C model by `make test-ldpc_z8` | `make synth-ldpc_small` |
| Timing recovery with the short phase path, same conditions | no negative slack | met with acquisition gains: +128.3 ps, 107,320 cells, 13,528 µm², 4 macros (SR), the gain choice adding about 86 ps to the worst path (+214.8 ps before) | `make synth-itr` |
| Framing with the qualification window, servo demodulator, commit unit and write path, same conditions | no negative slack | met: framing +1,165.6 ps (14,952 cells), servo +1,104.7 ps (30,578 cells), commit +1,350.6 ps (14,970 cells), write path +1,660.5 ps (49,084 cells) | `make synth-frame`, `make synth-servo`, `make synth-commit`, `make synth-wpath` |
| Gate-level check of the servo, write path and commit netlists on the ASAP7 cell models, started from X | every control output known after reset | met for all three; the nine servo unit tests pass on the servo netlist, the four write tests on the write path netlist, and the SR round trips `rt_write_read` and `rt_write_model` on a channel with the write path and commit netlists | `make gate-x-servo`, `make gate-x-wpath`, `make gate-x-commit`, `make gate-servo`, `make gate-wpath`, `make gate-top` (outside CI) |
| Layout of the commit unit, ASAP7, 360 MHz, slow and fast corners | every net routed, no DRC, no negative setup or hold slack | met at the second attempt: 14,908 cells, 41.9% utilization, setup +757.3 ps (WC) and +1,837.1 ps (BC), hold +98.5 ps (WC) and +49.3 ps (BC), 0 DRC, 0 antenna, 4.68 mW (WC) | `make pnr UNIT=commit` (outside CI) |
| Layout of the servo demodulator, same conditions | every net routed, no DRC, no negative setup or hold slack | met at the first complete attempt: 29,213 cells, 40.4% utilization, setup +627.1 ps (WC) and +1,754.7 ps (BC), hold +59.4 ps (WC) and +27.1 ps (BC), 0 DRC, 0 antenna, 3.51 mW (WC), 2 h 35 min on 3 threads of a shared machine | `make pnr UNIT=servo` (outside CI) |
| Line coverage per unit over 107 of the 121 tests (the TDMR top-level tests not run with coverage) | 90% in every unit | met after the written waivers: every unit at 97.3% or more before them except `common` (55.9%) and `wpath` (89.9%), whose waived lines are constant functions, 98.2% of 3,329 lines in all (99.8% after them), branches 95.2% (96.9%) | `make coverage` (outside CI, `doc/spec/testbench.rst`, "Coverage") |
| Functional coverage of the requirements' cases at the top level | every bin hit or listed | 89 of 96 bins counted over two runs: 78 from the last full run over the 37 older SR top-level tests, and 11 more from the six tests written for the missing bins; 81 of 96 in one merge of 19 SR tests. No single run measured 89. The seven bins left are listed with the test they need; the TDMR top-level tests have not run with coverage | `make coverage`, `make coverage-func` (outside CI) |
| Register map against the documents | every register as documented | 31,347 checks, 0 mismatches: reset values, access types, reserved bits, refused accesses and the `VERSION` register | `make test-top_regmap` |

## Test command

```
make ci
```

`make ci` starts `formal` (SymbiYosys, the longest proof first) and `elab`
(Yosys on all five shipped builds, the corners of the size range included,
one at a time; no latch, loop or driver fault) at once. Beside them it runs
`lint` (Verilator `-Wall`, slang and Verible formatting on every build and
on every unit) and then one `make test` that holds every build, every
registered test and the mutants: each test starts when its own build is
done, and the mutants start once the unit and write-side builds are done,
while the SR and TDMR configurations still build. `test` closes with a
`N passed, N failed` line and `mutants` with its counts (rows killed,
proved equivalent, waived, known and failed), and the summaries are
repeated at the end. Top-level tests share one Verilator build per
configuration and pick their test with `+test=NAME`, and the Verilator
builds go through ccache where it is installed (`doc/spec/testbench.rst`).
CI calls it from `.ci/run`, which installs the Debian packages the build
needs and checks that the HDL tools and solvers of the machine are present.
`make formal` prints each proof's depth or induction length and its run
time. The corners of the size range run their top-level tests outside CI
(`make test-range`).

The last `.ci/run` before this landing ran on a clean clone of the landed
tree with an empty `HOME` (so a cold compiler cache), on 8 cores shared for
its first 40 minutes with a layout run of 3 threads, and passed in
49 min 36 s: lint and the five elaborations clean, 12 proofs, 145 tests with
142 passes and the 3 listed known failures, and all 50 mutant rows as
classified (41 killed, 9 proved equivalent, none waived or known; mutant
stage 544 s, against 2,491 s for 30 rows in the run before). Only this
README, the proof times of the testbench guide and the layout table of the
synthesis specification were changed after it.

### Proofs in CI

Run times are wall-clock seconds from the last `.ci/run` of this landing,
on 8 cores shared with the rest of that run.

| Proof | What it shows | Depth or induction length | Time |
| --- | --- | --- | --- |
| `sched_e1`, `sched_e2`, `sched_e3` | every synced sector committed exactly once and in order, no slot reused before commit or release (1, 2 and 3 engines) | unbounded, k-induction length 6 | 101 s, 144 s, 112 s |
| `sched_live` | every record committed by its deadline plus the commit time, in a bounded environment | unbounded, k-induction length 1 | 59 s |
| `elastic` | the elastic buffer neither overflows nor underflows, and loses, repeats or reorders nothing | unbounded, abc pdr | 103 s |
| `ldpc_hazard` | no layer reads a column sum before the previous layer writes it (Z = 4) | unbounded, k-induction length 8 (Bitwuzla) | 56 s |
| `ldpc_hazard_cover` | the hazard harness reaches its bypass cases | cover, depth 24 | 100 s |
| `ldpc_stop` | the stop rule and the shortened bits | bounded, depth 32 | 1,242 s |
| `det_sched` | the detector's window schedule | unbounded, abc pdr | 7 s |
| `gates` | gate rules | unbounded, abc pdr | 25 s |
| `wpath_intake`, `wpath_rate` | write path intake and rate | unbounded, abc pdr and k-induction length 3 | 18 s, 18 s |

The nine mutant proofs run inside `make mutants` of the same CI
(`doc/spec/testbench.rst`, "Proofs of surviving rows", gives each one's
method and length).

| Proof | Row | Time |
| --- | --- | --- |
| `eqy-M02` | scheduler credit loop bound | 28 s |
| `miter-M06` | write path intake fill reset value | 57 s |
| `eqy-M10` | conditioning loop bound | 135 s |
| `eqy-M16` | rotator loop bound | 181 s |
| `miter-M21` | slot store info-branch beat | 129 s |
| `miter-M22` | slot store LLR read enable | 103 s |
| `miter-M24` | commit request reset value | 132 s |
| `eqy-M32` | detector error clamp | 252 s |
| `miter-M47` | engine abort flag reset value | 31 s |

## Release notes, version 1.0

The `VERSION` register at offset 0x0C of the control block reads
0x0001_0000, major 1 in bits 31:16 and minor 0 in bits 15:0. The table gives
each of the customer's requirements in their order with its state in this
release: met (with the figure and its make target), missed (with the best
figure), built (present and tested, with no figure of its own), or not
built. The register map, the register specification and the interface
description were compared with the RTL field by field for this release, and
`test-top_regmap` checks every register against the documents. Known issues
and the tests that fail are listed under "Known issues" below.

| Requirement | State | Figure or evidence | Make target |
| --- | --- | --- | --- |
| Channel rates 1.2 to 2.8 Gb/s and 4 KiB sectors under a run-time-loaded QC-LDPC code of rate 0.84 to 0.89 | built | Write-read round trip: "equal" | `make test-rt_write_read`, `test-rt_offset`, `test-rt_noisy`, `test-rt_write_model`, `make test-top_loader` |
| 16-state data-dependent noise-predictive detection with soft outputs, up to four engines feeding one in-order sector stream | built; four engines in a global iteration at once not shown at the design SNR | Four engines, 16 slots, 48 sectors at 19 dB: every sector the model decodes delivered `OK` in order, no force-end; neither this seed nor 40 further seeds searched on the model by a committed rule have four engines in a global iteration at once (known failure `test-rt_range_wide`). At 18 dB with a global limit of 3 all four run at once, as the model does | `make test-rt_range_wide`, `make range-wide-search`, `make test-rt_range_global` (outside CI) |
| ADC input of eight 6-bit samples per cycle at 2.88 GS/s | built | No figure in Measured results. Port `i_adc_data` (interface description, Ports) | round trips above |
| Controller interfaces: 64-bit read and write AXI4-Stream with tags and status, gates with a set select, APB4, 32-bit servo AXI4-Stream | built | No figure in Measured results. Ports in the interface description | `make test-top_regs`, `make test-top_gates`, round trips, `test-rt_servo` |
| Preamp, writer driver and ADC as testbench models | built (testbench side) | No figure in Measured results |  |
| Two variants, SR and TDMR | built | TDMR combining: "both readers `OK` in 3 iterations, reader 0 alone `ITER` after 20, equal to the model" | `make test-rt_tdmr_combine` |
| Registers: APB4, 16 shadowed zone sets switched at gate edges, per-sector statistics | built | No figure in Measured results (README Status table) | `make test-top_regs`, `test-top_gates`, `test-top_loader`, `test-top_credit`, `test-rt_erase_stat`, gate proof |
| Conditioning: baseline restore, MR asymmetry, AGC, thermal-asperity and drop-out erasure flags | built | No figure in Measured results (README Status table) | `make test-front_cond`, `test-front_cond_erase`, `test-cond_erase`, `test-rt_dropout`, `test-rt_asperity` |
| Interpolated timing recovery, 1.02 to 2.4 samples per bit, 3 to 8 baud samples per cycle, elastic buffer, zero-phase start, DD phase detector, second-order loop | built, acquisition target missed (row 23) | No figure of its own beyond the acquisition rows | `make test-itr_acq`, `test-itr_sector`, `test-itr_model` |
| Equalizer: 16-tap FIR on eight phases, two inputs per tap in TDMR, LMS of FIR and monic 3-tap target, freeze and restore per gate | built, two LMS tests are known failures | No figure in Measured results. `test-eq_lms_joint` and `test-eq_lms_tdmr` fail (Known issues) | `make test-eq_model`, `test-eq_lms`, `test-rt_adapt_switch` |
| Framing: preamble qualification, sync mark with error tolerance, second sync mark, pad | built | No figure in Measured results (README Status table) | `make test-front_chain`, `test-frame_sm2`, `test-frame_qual`, `test-rt_false_sync` |
| Soft detector: max-log-MAP, 32 noise conditions, adaptive 3-tap predictors and biases, eight overlapping sub-detectors, line instance and one per engine | built | Detector synthesis: "met after two attempts: +411.7 ps, 0 of 220,856 endpoints failing, 1,695,427 cells, 268,853 µm², 512 macros (−1,105.2 ps after the first attempt, −7,217.8 ps before it)" | `make synth-det`, `make test-det_model` |
| LDPC engines: layered normalized min-sum, 256-wide circulants, one per cycle, base matrix up to 24 x 152 loaded over APB, hazard bypass, early stop | built | Cycles per iteration: "478 (23 x 152), 558 (17 x 152), with stops inside an iteration counted as whole iterations" (requirements budget 600 to 800) | `make test-ldpc_codes`, `make test-ldpc_z8` |
| Sector scheduler: 8 slots (4 to 16), global-iteration dispatch, borrowed budgets, in-order commit after CRC | built | "none, 26 of 32 sectors ended at their deadline as the model decides (23 with the earlier timing loop)" | `make test-rt_deadline` |
| Recovery: two slots re-decoding kept samples on command with altered settings | built | No figure in Measured results (README Status table) | `make test-recovery`, `test-rec_redecode`, `test-rec_b2b`, `test-rec_reset` |
| Servo demodulator: SAM, Gray track number by a small Viterbi, sector number, time-stamped PES from burst DFTs | built | "worst 0.0115 (`test-servo_drift`, 22 dB), at most 0.0009 from the exact DFT of the same samples" | `make test-servo_drift`, `test-servo_offsets` and the other `test-servo_*` targets |
| Write path: systematic encoding for dual-diagonal codes, scrambling, preamble and sync insertion, precompensation codes | built | No figure of its own beyond the round trip (row 1) | `make test-write_basic`, `test-write_errors`, `test-write_random`, `test-write_drop`, `test-rt_write_model` |
| The media never stalls: a sync mark with no free slot force-ends the oldest sector, which commits as failed in its place | met | "equal: 3 force-ends, 2 refused gates, 2 buffers passed to recovery, no status mismatch" | `make test-rt_range_forced` (outside CI) |
| Scheduler follows the task-level reorder scheme (in-order issue, tagged out-of-order completion, in-order commit) | built | See the ordering proofs (rows 25 and 26) | `make formal` |
| Open reference flow on ASAP7 at 360 MHz, one clock, eight ADC samples per cycle | met for every part timed; channel totals not re-run | Each part before placement at the slow corner: decoder +404.3 ps, detector +411.7 ps, engine +394.5 ps, timing recovery +128.3 ps, framing, servo, commit and write path +1,104.7 ps or more; channel with the engines as boundary-model cells +411.7 ps, 7,094,517 cells, on RTL before the timing recovery short path, the qualification window and the RAM read change. `make synth` has not run from start to end in one go, and the four-engine corner (`make synth-range`) has not run | `make synth-ldpc`, `make synth-det`, `make synth-engine`, `make synth-itr`, `make synth-channel` |
| Target, accuracy: bit-exact within 0.25 dB of double precision at SFR 1e-2, 2,000 sectors per point, two codes | met | "met with the first redesigned timing loop (the present loop with `ACQ_LEN` = 0, which the bit-exact model shows to give identical results): 0.228 dB (23 x 152) and −0.053 dB (17 x 152), spread of the gap about 0.11 dB over resampled sectors, each sector with its own noise. Earlier loops gave 0.286 and 0.200 dB, and 0.483 and 0.449 dB, with sectors that shared one noise sequence" | `make accuracy` (outside CI, `doc/spec/model.rst`) |
| Target, throughput: fastest zone, two engines, 48 back-to-back sectors at the design SNR, every sector the model decodes delivered in order, no overrun | met | "met: 38 of the 38 sectors the model decodes delivered `OK` in order, 33 global iterations (the model's 33), no force-end, no status or field mismatch (35 sectors and 45 global iterations with the earlier timing loop)" | `make test-rt_throughput` |
| Target, acquisition: rms timing error under 4% after 96 preamble bits at ±0.3%, ratios 1.02 to 2.4 | missed | Double-precision model: "not met after four attempts, the last two redesigned loops: worst gate 4.23%, 1 of 448 gates (32 per point) at or above 4%, 1 of 14 points missed (1.02 with −0.3%) in the double-precision loop model with acquisition gains; a second untouched seed set has every gate under 4% (worst 3.70%). The first redesigned loop gave 4.55% and 3 gates, the loop before it 6.01% and 8 gates". RTL: "not met: worst gate 4.83% (2.4 with +0.3%), 1 of 448 gates at or above 4%, 1 of 14 points missed. The bit-exact model gives the same figures (`make itrx-acq-sr`). The first redesigned loop gave 5.09% and 2 gates, the loop before it 8.28% and 6 gates" | `make itr-acq-model`, `make itr-acq-rtl ITR_RTL_FLAGS=+clean` |
| C transaction-level model, bit-exact fixed point and double precision, and a NumPy channel generator | built | Decoder alone: "0.047 dB (23 x 152), 0.047 dB (17 x 152)" | `make model-ldpc-gap` |
| Proof: every synced sector committed exactly once and in order | met | `sched_e1`, `sched_e2`, `sched_e3`: unbounded, k-induction length 6, 72 s, 115 s, 85 s | `make formal` |
| Proof: no slot reused before commit or release | met | `sched_e1`, `sched_e2`, `sched_e3`: unbounded, k-induction length 6, 72 s, 115 s, 85 s | `make formal` |
| Proof: the elastic buffer neither overflows nor underflows | met | `elastic`: unbounded, abc pdr, 68 s | `make formal` |
| Proof: no LDPC layer reads a column sum before the previous layer writes it | met | `ldpc_hazard`: unbounded, k-induction length 8 on Bitwuzla, 56 s in the last CI | `make formal` |
| Directed SystemVerilog tests compare RTL with the model sector by sector | met | "equal" | `make test-rt_write_read`, `test-rt_offset`, `test-rt_noisy`, `test-rt_write_model` |
| Corner case: ratio 1.02 with positive offset, elastic buffer nearly full for a whole sector | met | "2.27% over bits 96 to 1,119" | `make test-itr_sector` |
| Corner case: a false sync mark inside the preamble | built | No figure in Measured results (test plan row "False sync mark before and inside the window") | `make test-front_chain`, `test-rt_false_sync` |
| Corner case: an asperity spanning two sectors | built | No figure in Measured results (test plan row "An asperity spanning two sectors") | `make test-rt_asperity` |
| Corner case: a zone switch between back-to-back gates | built | No figure in Measured results (test plan row "Zone switch between back-to-back gates with adaptation on") | `make test-rt_adapt_switch`, `test-rt_tdmr_switch` |
| Corner case: a sync mark with every slot busy | met | "equal: 3 force-ends, 2 refused gates, 2 buffers passed to recovery, no status mismatch" | `make test-rt_range_forced` (outside CI), `make test-rt_held` |
| CI: lint, test and elab, aimed at ten minutes | met, time missed | Lint, test, elaboration, formal and mutants in one `make ci`; the last clean `.ci/run` passed in 49 min 36 s with a cold compiler cache on a shared 8-core machine (142 of 145 tests, the 3 listed known failures) | `make ci` |
| CI: coverage, 90% of lines and branches, every exclusion with a reason, and the test plan's cover points | met for lines and branches; 7 cover points listed | Lines: every unit 90% or more after the written waivers (98.2% of 3,329 lines before them, 99.8% after), branches 95.2% (96.9%). Cover points: 89 of 96 bins hit over two runs of the SR tests, the other 7 listed with the test each needs; the TDMR top-level tests have not run with coverage | `make coverage` (outside CI, `doc/spec/testbench.rst`, "Coverage") |
| CI: formal, SymbiYosys at small sizes, each property also a concurrent assertion | met | 12 proofs in the last CI run, every one unbounded except `ldpc_stop` (bounded, depth 32), and the nine mutant proofs; the properties are concurrent assertions in the units | `make formal` |
| CI: mutants, 30 one-line faults, at most two waived | met | 50 rows (30 of the first draw and 20 of a second), 41 killed and 9 proved equivalent by eqy or a miter in the same CI run, none waived | `make mutants` |
| Release: make pnr on every block, every net routed, no DRC, no negative setup or hold slack at both corners | not met: two units laid out, both passing | Commit unit and servo demodulator met: commit 14,908 cells, setup +757.3 ps (WC), hold +49.3 ps (BC); servo 29,213 cells, setup +627.1 ps (WC), hold +27.1 ps (BC); both 0 DRC, 0 antenna. Scheduler, write path, LDPC decoder at its layout size and timing recovery not laid out | `make pnr UNIT=commit` (outside CI) |
| Release: synthesized netlist passes one top-level test and leaves reset from X with every control output known | built for three units | "met for all three; the nine servo unit tests pass on the servo netlist, the four write tests on the write path netlist, and the SR round trips `rt_write_read` and `rt_write_model` on a channel with the write path and commit netlists" | `make gate-x-servo`, `make gate-x-wpath`, `make gate-x-commit`, `make gate-servo`, `make gate-wpath`, `make gate-top` (outside CI) |
| Release: full-size design synthesized and timed (make synth) | met for every part timed; channel totals not re-run | Each part before placement at the slow corner: decoder +404.3 ps, detector +411.7 ps, engine +394.5 ps, timing recovery +128.3 ps, framing, servo, commit and write path +1,104.7 ps or more; channel with the engines as boundary-model cells +411.7 ps, 7,094,517 cells, on RTL before the timing recovery short path, the qualification window and the RAM read change. `make synth` has not run from start to end in one go, and the four-engine corner (`make synth-range`) has not run | `make synth-ldpc`, `make synth-det`, `make synth-engine`, `make synth-itr`, `make synth-channel` |
| Reset: the specification states what reset does, and each reset is tested alone, in mid-traffic, and with an access in the first cycle after it | built | No figure in Measured results. One clock domain, so one reset | `make test-top_regs`, `test-rt_reset`, `test-rec_reset`, `test-rt_tdmr_reset` |
| Design review kept as a table in doc/design_review.rst | built | No figure in Measured results |  |
| Deliverable: rtl/ with .f lists, dv/, doc/ with interface.rst, syn/, register header, Makefile, README | built | No figure in Measured results |  |

## Known issues

Features not built yet:

- Layout of every unit but the commit unit and the servo demodulator.
  `make pnr UNIT=<unit>` (config `syn/pnr.mk`, report script
  `syn/pnr_report.py`) has laid out those two (see the results). The
  scheduler's earlier run was stopped unfinished in detailed routing after
  about two hours on a shared machine, and the write path (49,084 cells) and
  the LDPC decoder at its layout size (`Z` 8, 30,004 cells,
  `make synth-ldpc_small`) were not started, because one layout takes two to
  three hours beside the other work here.
  Timing recovery has 107,320 cells, also more than one run routes on a
  24 GB machine. The scheduler and commit unit have no module of their own
  that holds just the two, so they are laid out as two runs.
- Synthesis of the four-engine, 16-slot corner (`make synth-range`) is
  written but has not run, and the SR channel totals after the RAM wrappers
  lost their hold registers were not measured, because the full `make synth`
  started for them was stopped in the detector's step to leave the machine
  to the layout and CI. Only the decoder, branch-metric lane and slot store
  steps finished, and the decoder's step was run again after its fix. The
  whole chain of `make synth` and `make synth-range` needs about five hours
  of this machine alone, by the step times of that run, which did not fit
  beside the layouts.
- The top-level functional coverage has 7 of its 96 bins not hit, each
  listed with the test it needs in `doc/spec/testbench.rst`, "Functional
  coverage": reader 1's asperity and drop-out bins (a TDMR round trip with one
  detector enabled; the TDMR top-level tests have not run with coverage,
  because their coverage build needs about two hours here), a force-end at
  the sector's own sync mark, SM2 (the model has no SM2) and the recovery
  error `CODE`, which cannot occur at the channel. The 89 hit bins were
  counted over two runs, not one, and `make coverage` was run in parts, not
  as one command. The line coverage figures predate the six new tests.

Tests that fail, listed in `KNOWN_FAIL` so that they do not fail CI:

- `test-eq_lms_joint`: taps and target adapted together do not reach the
  joint least-squares fit within 8,000 beats (taps 66.5 LSB off, target
  (34, 10) against (55.4, 23.9)), because the joint cost is nearly flat in
  that direction. A floating-point LMS with the same steps ends at the same
  place, so neither update precision nor error normalization changes it
  (a study outside the repository, no make target).
- `test-eq_lms_tdmr`: the sum of the two readers' taps matches the fit but
  the split between readers does not (centre taps 183 and 20 against 101
  and 102). A floating-point LMS gives the same split, which only the
  readers' independent noise drives. The test's starting taps were changed
  once after a run, because the first start failed the test's own distance
  precondition; the tolerance was not changed.
- `test-det_adapt_fit`: predictor jitter at the tested step is 5.57 LSB
  against a tolerance of 4 (biases are within 0.87 of 1.5). A floating-point
  LMS at the same step gives 4.68 LSB.
- `test-rt_range_wide` (outside CI): every sector the model decodes is
  delivered in order with the model's global iterations, but at the design
  SNR the model itself never has more than three of the four engines busy at
  once, so the check that all four run a global iteration at once fails.
  `test-rt_range_global` shows four at once at 18 dB. No other seed shows it
  at 19 dB either: `make range-wide-search` ran 40 candidate seeds on the
  model by a rule committed before it ran (at most three engines in a
  global iteration at once in 30 of them, two in 10), so the requirement of
  four at once at the design SNR is not met by any test, and no new test was
  added.

Targets and checks not met or not yet run:

- Acquisition misses 4% when each gate is judged on its own, after two
  attempts at a redesigned loop (four attempts in all). The second design
  runs the loop on a pair of acquisition gains for a programmed span after
  the step (`ACQ_LEN`), chosen on tuning seeds by a rule written before any
  held-out run. One gate of the 448 remains at or above 4%: 4.23% in the
  double-precision model (`make itr-acq-model`), 4.83% in RTL and in the
  bit-exact model on the channel without erasure flags
  (`make itr-acq-rtl ITR_RTL_FLAGS=+clean`, `make itrx-acq-sr`). The failing
  gates start tracking with a frequency error of about 0.07% to 0.12% from
  the preamble fit, which is within 1.2 to 1.4 times the Cramér-Rao bound
  (`make itr-est-bound`). Below a ratio of 1.35 the best acquisition span is
  narrow: four units either way moved the worst tuning gate by up to 0.4%
  (`doc/spec/itr.rst`, "Acquisition performance").
- Two-reader acquisition on the TDMR tests' channel (cross-track offsets of
  ±0.15 with 0.05 side reading, 26 dB) misses 4% at all 14 points in the
  bit-exact model: 155 of 448 gates with both readers driving the loop and
  235 with reader 0 alone, worst gates about 35% (`make itrx-acq-tdmr`,
  32 gates per point). The adjacent track's read-back lies in the preamble's
  band and raises the preamble fit's frequency error (worst 0.22% to 0.30%)
  past the loop's pull-in of about 0.1%; with the true frequency and phase
  both readers still leave 23 gates over 4% (worst 10.03%). Zone settings
  do not repair it (`make itrx-acq-tdmr-probe`, `itrx-acq-tdmr-check`,
  `itrx-acq-tdmr-gains`); it needs an estimator or detector change that is
  described in `doc/spec/itr.rst`, "Known limitations", and not built.
- In `make tdmr-gain-search` (reader 0 driving timing, plain gains 12 and 20)
  7 of 24 sectors are not delivered, 6 of them slips; with the first
  redesigned loop's gains (12 3 20 3) 13 (6 slips), and with both readers at
  13 3 21 3 none (`make tdmr-gain-search-both`). With the present
  recommended tracking and acquisition gains, one step higher for two
  readers, the joint set slips on `rt_tdmr_gain`'s sector (19.5 dB, seed 1),
  which the earlier both-reader gains decoded (`make tdmr-gain-search-both-acq`).
- The accuracy target is met, but it was measured with the first redesigned
  timing loop's gains (12 3 20 3, no acquisition gains), which the present
  loop reproduces exactly with `ACQ_LEN` = 0, and not with the present
  recommended gains. The double-precision chain has no acquisition gains.
  The 23 x 152 gap of 0.228 dB lies within
  the sampling noise of the 0.25 dB limit (5% to 95% of the resampled gap:
  0.013 to 0.357 dB). The run stopped the 23 x 152 code after its first
  three points and ran the 17 x 152 code on 19.5 to 21.0 dB, to fit the time
  available; both crossings are bracketed by the points run, and the rule
  cannot be changed by the points left out. Before this run the accuracy
  driver gave sector *i* + 1 the noise of sector *i* shifted by one draw, so
  every earlier accuracy and slip figure rests on one noise realization;
  each sector now draws its own noise.
- The whole channel has not been timed flat with both engines' netlists
  linked, because that timing step ran out of memory on a 24 GB machine
  (20.8 GB resident). `make synth` times each engine in its own run and the
  channel with the engine as one cell of the boundary model that run writes
  (OpenSTA `write_timing_model`), so a path inside an engine is never timed
  together with the channel logic around it. The channel figure above comes
  from the steps of `make synth-engine` and `make synth-channel` run one at a
  time on the part netlists of this RTL; `make synth` itself has not been run
  from start to end in one go.
  The channel is synthesized as separately mapped decoder, branch-metric
  lane, slot store, engine and detector netlists, not flat, because a flat
  run exceeds 12 GB.
  Before placement `repair_design` resizes drivers but inserts no buffers.
  The decoder now reads its code store one entry ahead and drives each
  group of APP tiles from its own address and enable registers, which
  brought it from −232.0 ps back to +404.3 ps (`make synth-ldpc`). Its worst
  path is now the write enable of the 95 check-message tiles, driven by one
  gate (475 fF), which meets before placement only because the repair sizes
  that gate; wire delay is not counted yet, so that net is the decoder's
  main risk in a layout. Synthesis merged the entry register's column with
  one group's read-column register, and while a decode runs the APP memory
  is read in every cycle, stalls included, which costs power that was not
  measured.
  Every RAM user now takes its word in the cycle after the read and the
  wrappers keep no hold registers, which removes 115,680 flops (about
  42,000 µm² of flop area) from the SR build by the macro mapping table of
  the synthesis specification. That saving is computed from the table, not
  measured, and the synthesis figures above predate it.
- CI is over the 25 minutes aimed for: 49 min 36 s for a clean `.ci/run`
  with a cold compiler cache on 8 cores, shared with a 3-thread layout for
  most of it (68 min 40 s in the run before, 39 min 27 s unloaded before
  that). The mutants now take 544 s and the proofs end after 1,242 s
  (`ldpc_stop`); the tail is the two top-level configurations, whose
  Verilator compile shares the jobs of `make test` with the unit builds and
  the test data of the top-level tests that are queued first (27 minutes
  into the run each was seen compiling one file at a time), and the
  longest top-level tests (`rt_throughput` 570 s, `rt_deadline` 505 s) run
  after them. The unloaded time was not measured.
- The LDPC stop-rule assertions (`a_stop_syndrome`, `a_shortened_positive`)
  are proved only to depth 32 (`make proof-ldpc_stop`, 22 min 20 s of
  processor time with the read-ahead code store). An unbounded abc pdr attempt ended undecided after 20
  minutes, and a k-induction attempt (length 8, Z = 4, the hazard proof's
  assertions as hypotheses) fails its step, because no invariant ties the
  streak of satisfied layers to the stored signs. Its counterexample also
  holds `mb_r` above `MB_MAX`, which no helper invariant bounds. The hazard proof itself is complete (k-induction of
  length 8 at Z = 4, `make proof-ldpc_hazard`). It now runs on Bitwuzla,
  because with Yices its base case did not finish within 25 minutes once the
  code store was read one entry ahead. The LDPC helper invariants
  are left out of `RAM_MACROS=1` simulations, because they read the
  behavioural RAM arrays.
- Commit in time is proved only in a bounded environment (fixed zone
  fields, gates and sync marks at least 3 cycles apart, sync marks for the
  newest record, bounded line, parameter and commit latencies,
  `make proof-sched_live`), and a full ring is not reached in it. The
  scheduler testbench's
  cycle-by-cycle reference was written by the scheduler's designer; the
  replays against the C model now also cover aborts in every engine phase,
  global-iteration grants and refusals by pool, deadline and limit, and
  recovery jobs (`test-sched_replay_abort`, `test-sched_replay_global`,
  `test-sched_replay_rjob`).
- Single-gate round trips compare status, iterations and corrected bits with
  the read chain model but never the error energy, because the model runs
  each gate alone from reset and cannot know the equalizer's history.
  Gates played in pairs (`test-rt_b2b`, `test-rt_servo`, `test-rt_adapt_rules`,
  `test-rt_adapt_switch`) are not compared with the model. `read_chain` does
  not model SM2, a gap after SM1, zone writes during a run, `RESTORE`,
  detector adaptation over a truncated sector, or recovery commands inside a
  back-end run. The cycle at which write-back rows reach the registers is not
  specified, so the model takes one row per cycle after the capture.
- The first gate after reset cannot be adapted deterministically, because its
  first errors use decisions made with undefined taps. The tests leave
  `ADAPT_CTRL` at 0 for that gate.
- The recovery tests compare status, iterations, corrected bits and data of
  every result with the model, but not the cycle in which a result leaves,
  which the interface description bounds but does not state. The model
  starts a result only when no record is in the ring, no commit runs and no
  gate is open, a reading stricter than the interface text.
- Single channel seeds of `make tdmr-gain-search` fail with both readers
  where their neighbours decode in 3 iterations; this was not pursued.
  `test-rt_tdmr_gain` keeps its first case (seed 1) as a comparison with the
  model, because since the six-window acquisition the model fails that sector
  with both readers too. Only `test-rt_tdmr_adapt`, `test-rt_tdmr_back_global`,
  `test-rt_tdmr_rec_redecode` and the both-reader gates of `test-itr_tdmr` and `test-itr_model_tdmr` set
  `BOTH_READERS`; the other two-reader tests keep timing on reader 0.
- `test-rt_tdmr_adapt` now drives timing from both readers (its three `ITER`
  sectors at 30 dB came from reader 0 reading the adjacent track at 0.20
  against 0.85 of its own, not from adaptation) and requires every adapted
  gate to decode in the model, which the RTL must then equal. Its first gate
  is read before `ADAPT_CTRL` is set, with mistuned taps, and is not
  required to decode.
- The servo wedge is about 684 cells long (128-word burst windows), and the
  servo amplitude words carry the CORDIC gain of about 1.647. At 22 dB the
  worst measured position error is 0.0115, and an unlucky seed could still
  pass 0.03.
- All 50 mutant rows of the table, both draws, run in `make mutants`, which
  `make ci` calls: 41 are killed and 9 proved equivalent by a tool in the
  same run (`make eqy-M02 eqy-M10 eqy-M16 eqy-M32 miter-M06 miter-M21
  miter-M22 miter-M24 miter-M47`), none waived and none known. No row was
  ever dropped, redrawn or given another fault: two IDs used on parallel
  branches were renumbered at their merge, and three faults followed their
  logic to a new file or line (`doc/spec/testbench.rst`, "History of the
  table"). M02 and M06 moved from waived to proved, and M14 is killed by a
  new `front_chain` gate with a false mark in lane 0 of the beat in which
  the SM1 window opens. That kill rests on how Verilator evaluates the
  mutant's read outside the array (it reads element 0); a four-state
  simulator returns X there and a netlist may return anything, so the kill
  does not carry over to them. The eqy proofs hold at the modules' default
  sizes only (M02 at 10 buffers, not the 6 or 18 of the range corners; M16 at
  `Z` 256 with 8-bit words, as the decoder uses it). The M22 miter's two
  reader rules are now assertions in `mk_slot_store`, each shown to fail on a
  planted bug (P14, P15). Rows M05, M19 and M20 run first in the write-side
  build (the SR channel with an idle stand-in for the read path), and M09,
  M12 and M17 on unit tests first.
- The ninth-write-gate rule of the write-path model was written by the
  designer of the RTL change, from the specification text, so it is not an
  independent check of that rule.
- The macro shapes 64 x 256, 256 x 32 and 512 x 8 are not used by the SR
  build, so no simulation exercises their models.

Weaknesses found and left:

- The LDPC stop rule ends a decode at the earliest MB − 1 layers after the
  last layer that flipped a decision, so a converging sector can still run
  most of an iteration past its first codeword.
- The third predictor tap of the detector leaves out the *G2* term of its
  noise level, because that bit is not on a 5-bit branch.
- The timing tracking detector uses its own fixed 3-tap filter and slicer,
  and tracking still uses erased samples (leaving them out raised
  `test-itr_acq` at ratio 1.8 above 4%).
- The conditioning loops' steps are specified as floors, which biases each
  loop by half a step (about 8 LSB below the gain target at shift 15).
  Round trips and most tests leave `QUAL_BREAKS` and `QUAL_EXT` at 0, the
  run of 32 bits with no break; only the framing tests, the front-chain
  comparison and the accuracy run set the recommended 4 breaks in 48 bits.
  In `make accuracy-kinds` (2,000 sectors at the two points around each
  code's crossing, before the timing redesign) no sync mark was missed with
  or without the tolerance, and every bit-exact failure was a timing slip.
- A global iteration equalizes with the samples before the codeword and
  after the pad beat taken as zero, so its first 7 bits and the pad beat
  differ from the line pass. The loss is not measured.
- A read gate may close at any time after the pad. A sector whose gate is
  still open two cycles before its line end takes the equalizer values of
  that cycle (`test-rt_eq_late_close`); the top-level tests check the area
  through the records of sectors that take global iterations, and the
  request's exact cycle only at unit level (`test-eq_model_request`).
  Captures are kept per record, but no top-level test plays a short gate
  right after a sector.
- Samples before the first input beat after reset are zero for the
  equalizer, but no test that can fail shows it, and no adapting gate that
  starts on that beat is compared with the model.
- The line detector always starts from the broadcast values, so back-to-back
  sectors on one set run on values from before the previous sector adapted.
- The erasure detectors see three words ahead, so an event's leading
  extension is cut to 4 − count words when `ERASE_PRE` + count exceeds 4.
  For the first three words of a gate the drop-out test uses the previous
  gate's gain. An asperity near the threshold across a gate start can be
  learned by the restarted baseline loop, which then holds the flag, and the
  baseline, for the rest of the gate. With both detectors switched off while
  a trailing count runs, the specification states two readings; the model
  and the RTL follow the one that carries the state across gates.
- The back-end model raises an engine's global-start pulse in the cycle of
  its decision, one cycle before the engine and scheduler specifications
  place it. No compared output depends on that cycle.
- Conditioning is not restarted for servo gates, so the servo sees the last
  read zone's gain loop.
- The write path queues at most eight write gates whose packets have not
  arrived. A further gate is dropped with `WGATE_DROPPED` and a `DROPPED`
  write status and still consumes its packet (`make test-write_drop`). Up to
  255 dropped gates can wait; a gate beyond that is lost without a status or
  a packet, a limit no test reaches.
- If no victim exists at a sync mark (more than SLOTS − 2 sectors in their
  line pass at once), the new sector ends itself as `FORCED`.
- A recovery result starts on the read stream only while no gate is open and
  no sector is on its way to the stream, but a record that becomes ready
  while a result streams (a short gate without a sync mark, or a long hold
  of `TREADY`) waits for the result's status beat.
- The equalizer fits share `dv/gen/eq_fit.py`, both double-precision
  decoders one layered min-sum, and the round-trip environments one record
  search (`rt_record.svh`) and one result reader (`model_result.svh`). The
  duplicates tool still pairs the record search of the model and recovery
  environments and the gate-line parse of the recovery and two-reader
  environments with those includes, the players of the two-reader tests, the
  servo and erasure scenarios of the SR and TDMR tests, and RTL modules of
  the same shape (the two RAM wrappers' macro choice, parts of the
  scheduler's submodules). Because both min-sum users now call one loop, the
  accuracy chain's min-sum check covers only its kept-state setup. The slip
  counter (`dv/model/tools/itr_slip.c`) repeats the accuracy driver's write
  and render functions, and the three gate-level reset benches share their
  clocking and checks; neither was merged. The slot-store miters of M21 and
  M22 are two near copies, the miters' stand-ins repeat the port lists of
  the modules they replace, and the commit-in-time harness repeats parts of
  the scheduler's proof harness and testbench. The write-side build's idle
  read path repeats the port list and parts of the read back end of
  `mk_read_path`, the write path miter repeats the commit miter's harness,
  and the new round trips `rt_held_full`, `rt_ratio_bands` and
  `top_gate_servo` repeat parts of `rt_range_forced`, `rt_held`,
  `rt_write_read` and `top_gates`.
- The servo position-error assertions check pair or burst 0 only.
- The write-side build replaces the read path with an idle stand-in, so the
  tests that run there (`test-wside_*`) say nothing about the read path;
  each of them also runs in the SR build.
- The top-level harness built every automatic write packet after the first
  with 512 extra beats until this landing, so `test-top_gates` and
  `test-top_loader` sent oversized packets before; both pass with the fix.
- With `SLOTS` at most `ENGINES` + 2 the default credit cap is zero, so no
  global iteration is granted unless software writes `CREDIT_CAP`. The
  four-engine corners need 5.6 to 5.8 GB each for the elaboration check, so
  `make elab` runs its five builds one at a time.
- `RERROR` code `CODE` cannot occur in the channel, because a code load is
  refused while a recovery slot holds a buffer. Only `test-recovery` reaches
  it.
